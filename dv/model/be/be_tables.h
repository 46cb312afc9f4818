// Back-end constants and tables

#ifndef MFRB_BE_TABLES_H
#define MFRB_BE_TABLES_H

#include <array>
#include <cstdint>
#include <string>
#include <vector>

namespace mfrb::be {

constexpr uint32_t kPasses = 3;
constexpr uint32_t kBlock = 32;
constexpr uint32_t kWidths = 12;
constexpr uint32_t kGroupRows = 32;
constexpr uint32_t kPlaneSlots = 4;
constexpr uint32_t kBanks = 4;
constexpr uint32_t kSeqBits = 48;
constexpr uint64_t kSeqMask = (uint64_t(1) << kSeqBits) - 1;

constexpr int kTrialMeanShift = 4;
constexpr int kTrialMeanLimit = 4;
constexpr int kTrialQuantShift = 9;
constexpr int64_t kTrialQuantTarget = 27;
constexpr uint32_t kTrialOutliers = 2;
constexpr int kTrialWideShift = 4;
constexpr uint32_t kTrialHoldMax = 15;
constexpr uint32_t kTrialWarmBlocks = 4;
constexpr int64_t kTrialClip = 4;
constexpr int64_t kScaleFloor = 16;
constexpr int64_t kScaleMax = 65535;
constexpr int64_t kSnrGain = 817;
constexpr uint32_t kClusterEntries = 16;
constexpr uint32_t kCandDepth = 256;
constexpr uint32_t kTrigDepth = 16;
constexpr int64_t kCutMargin = 64;
constexpr int64_t kCutLag = 2048;
constexpr uint64_t kCutBytes = 65536;
constexpr int64_t kHistDepth = 16384;
constexpr uint32_t kPageBytes = 4096;
constexpr uint32_t kMembersMax = 65535;

constexpr double kBandLowMhz = 1200.0;
constexpr double kBandHighMhz = 1600.0;
constexpr uint32_t kFracBits = 20;

constexpr std::array<uint32_t, kWidths> kWidth = {1, 2, 3, 4, 6, 8, 12, 16, 24, 32, 48, 64};
constexpr std::array<uint32_t, 16> kFullRateWidth = {1,  2,  3,  4,  6,   8,   12,  16,
                                                     24, 32, 48, 64, 96, 128, 192, 256};

// Sizes of one configuration
struct Dims {
  std::string name;
  uint32_t beams = 0;
  uint32_t channels = 0;
  uint32_t delays = 0;
  uint32_t iterations = 0;
  uint64_t cut_wait_cycles = 0;
  // Trials that share one boxcar scaling constant
  uint32_t box_rows = kGroupRows;

  uint32_t rows() const { return 2 * delays; }
  uint32_t groups() const { return rows() / kGroupRows; }
  uint32_t box_groups() const { return rows() / box_rows; }
};

Dims small_dims();
Dims full_dims();
Dims dims_by_name(const std::string& name);

// Sequence arithmetic modulo 2^48
inline uint64_t seq_wrap(int64_t value) { return uint64_t(value) & kSeqMask; }
inline int64_t seq_diff(uint64_t a, uint64_t b) {
  const uint64_t d = (a - b) & kSeqMask;
  return (d & (uint64_t(1) << (kSeqBits - 1))) ? int64_t(d) - (int64_t(1) << kSeqBits) : int64_t(d);
}
inline bool seq_less(uint64_t a, uint64_t b) { return seq_diff(a, b) < 0; }

// Block numbers of pass p wrap at 2^(43 - p)
inline uint64_t block_wrap(int64_t value, uint32_t pass) {
  return uint64_t(value) & (kSeqMask >> (5 + pass));
}
inline int64_t block_diff(uint64_t a, uint64_t b, uint32_t pass) {
  const uint64_t d = block_wrap(int64_t(a - b), pass);
  const uint64_t sign = uint64_t(1) << (kSeqBits - 6 - pass);
  return (d & sign) ? int64_t(d) - int64_t(sign << 1) : int64_t(d);
}

// Companded byte code of the FDMT rings and the plane
uint8_t code_encode(int64_t value, int scale);
int32_t code_decode(uint8_t code, int scale);

// Reciprocal of an 8-bit mantissa, 128 to 255
uint32_t recip(uint32_t mantissa);

// Position of the leading one
int leading_one(uint64_t value);

// Unified trial index to pass and delay
struct Trial {
  uint32_t pass;
  uint32_t delay;
  int64_t full_rate_delay;
};
Trial trial_of(const Dims& dims, uint32_t u);
uint32_t first_row(const Dims& dims, uint32_t pass);
uint32_t row_count(const Dims& dims, uint32_t pass);

// Width code of a width index in a pass
uint32_t width_code(uint32_t pass, uint32_t width);

// Per-channel track of one delay: offset and run length
struct ChannelRun {
  int64_t offset;
  uint32_t terms;
};

class Tables {
 public:
  explicit Tables(const Dims& dims);

  const Dims& dims() const { return dims_; }
  uint32_t split_ratio(uint32_t iteration, uint32_t sub) const;
  std::vector<ChannelRun> track(uint32_t delay) const;
  uint32_t box_scale(uint32_t scale_group, uint32_t width) const { return box_scale_[scale_group * kWidths + width]; }
  uint32_t box_group(uint32_t u) const { return u / dims_.box_rows; }
  const std::vector<uint32_t>& box_scale_table() const { return box_scale_; }
  uint32_t chan_frac(uint32_t channel) const { return chan_frac_[channel]; }
  uint32_t seed_wait(uint32_t group) const { return seed_wait_[group]; }
  uint32_t group_delay(uint32_t group) const { return group_delay_[group]; }
  const std::vector<uint32_t>& seed_wait_table() const { return seed_wait_; }

  // Oldest sample, in samples before the newest, that a track of this delay adds
  int64_t track_reach(uint32_t delay) const;

  // Noise variance of a boxcar over a row, in single-sample units
  static uint64_t run_variance(uint64_t width, uint64_t terms);

 private:
  void walk(uint32_t iteration, uint32_t sub, uint32_t delay, int64_t offset,
            std::vector<ChannelRun>& runs) const;

  Dims dims_;
  std::vector<std::vector<uint32_t>> ratio_;
  std::vector<uint32_t> box_scale_;
  std::vector<uint32_t> chan_frac_;
  std::vector<uint32_t> seed_wait_;
  std::vector<uint32_t> group_delay_;
};

}  // namespace mfrb::be

#endif
