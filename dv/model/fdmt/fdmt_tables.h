// FDMT geometry and number formats

#ifndef MFRB_FDMT_TABLES_H
#define MFRB_FDMT_TABLES_H

#include <cstdint>
#include <string>
#include <vector>

namespace mfrb::fdmt {

constexpr uint32_t kPasses = 3;
constexpr uint32_t kBlock = 32;
constexpr uint32_t kTileBytes = 32;
constexpr uint32_t kBeatBytes = 64;
constexpr uint32_t kPageBytes = 4096;
constexpr uint32_t kFracBits = 20;
constexpr uint32_t kWordBits = 16;
constexpr uint32_t kHistWordBits = 16;
constexpr uint32_t kCodeMantBits = 4;
constexpr uint32_t kCodeExpMax = 7;
constexpr double kBandLowMhz = 1200.0;
constexpr double kBandHighMhz = 1600.0;
constexpr double kNormSigma = 3.75;
constexpr double kCodeSigma = 3.0;
constexpr int64_t kWordLimit = 32768;

// Rows of one sub-band and its delay split
struct SubBand {
  uint32_t first = 0;
  uint32_t count = 0;
  uint32_t row_base = 0;
  uint32_t high_base = 0;
  uint32_t ratio = 0;
  uint32_t start = 0;
  std::vector<uint32_t> terms;
};

// One high row that an iteration reads
struct HighRow {
  uint32_t lag_min = 0;
  uint32_t lag_max = 0;
  uint32_t terms = 0;
  uint32_t width = 0;
  uint32_t hist_offset = 0;
  uint32_t hist_words = 0;
  uint32_t slot_first = 0;
  uint32_t slot_last = 0;
  uint32_t ring_offset = 0;
};

struct Iteration {
  bool onchip = true;
  std::vector<SubBand> subs;
  std::vector<HighRow> high;
  uint32_t rows = 0;
  uint32_t adds = 0;
  uint32_t lag_max = 0;
  uint32_t width = 0;
  uint32_t shift = 0;
  uint32_t scale = 0;
  uint32_t code = 0;
  uint32_t sub_base = 0;
  uint32_t high_base = 0;
  uint32_t hist_words = 0;
  uint32_t ring_base = 0;
  uint32_t ring_depth = 0;
  uint32_t ring_slot_bytes = 0;
  uint32_t ring_bytes = 0;
  uint32_t read_beats = 0;
  uint32_t write_beats = 0;
  double code_sigma_min = 0.0;
  double code_sigma_max = 0.0;
};

struct Pass {
  uint32_t onchip_last = 0;
  uint32_t reported_first = 0;
  std::vector<Iteration> iter;
  uint32_t adds_onchip = 0;
  uint32_t adds_offchip = 0;
  uint32_t hist_beam_words = 0;
  uint32_t hist_beam_bits = 0;
  uint32_t ring_beam_bytes = 0;
  uint32_t read_beats = 0;
  uint32_t write_beats = 0;
  uint64_t bound_linear = 0;
  uint64_t bound_full = 0;
};

// Code error of a stored magnitude, in code scale G
uint64_t code_error(uint64_t magnitude, uint32_t code_scale);

class Tables {
 public:
  Tables(uint32_t beams, uint32_t channels, uint32_t delays);
  static Tables named(const std::string& config);

  uint32_t beams() const { return beams_; }
  uint32_t channels() const { return channels_; }
  uint32_t delays() const { return delays_; }
  uint32_t iterations() const { return iterations_; }
  uint32_t input_overlap() const { return input_overlap_; }
  uint32_t hist_beam_words() const { return hist_beam_words_; }
  uint32_t ring_beam_bytes() const { return ring_beam_bytes_; }
  uint32_t hist_rows() const { return hist_rows_; }
  uint32_t ring_rows() const { return ring_rows_; }
  uint32_t sub_bands() const { return sub_bands_; }
  const Pass& pass(uint32_t p) const { return passes_[p]; }

  uint32_t ratio(uint32_t i, uint32_t s) const { return ratio_[i][s]; }
  uint32_t split(uint32_t i, uint32_t s, uint32_t d) const;

  // Unified DM trial index of a reported delay
  uint32_t trial(uint32_t p, uint32_t d) const;

  // Every constant of the table package, one name and flat values a line
  std::string dump() const;

 private:
  void build_rows(uint32_t p);
  void build_lags(uint32_t p);
  void build_formats(uint32_t p);
  void build_layout();

  uint32_t beams_;
  uint32_t channels_;
  uint32_t delays_;
  uint32_t iterations_;
  uint32_t input_overlap_ = 0;
  uint32_t hist_beam_words_ = 0;
  uint32_t ring_beam_bytes_ = 0;
  uint32_t hist_rows_ = 0;
  uint32_t ring_rows_ = 0;
  uint32_t sub_bands_ = 0;
  std::vector<std::vector<uint32_t>> ratio_;
  Pass passes_[kPasses];
};

}  // namespace mfrb::fdmt

#endif
