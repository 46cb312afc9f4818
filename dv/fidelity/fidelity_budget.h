// Fidelity loss budget

#ifndef MFRB_FIDELITY_BUDGET_H
#define MFRB_FIDELITY_BUDGET_H

#include <array>
#include <cstdint>
#include <map>
#include <string>
#include <vector>

#include "mfrb_model_sky.h"
#include "mfrb_search_model.h"

namespace mfrb {

// S/N of one pulse after each stage of the search, in the order of the chain
enum Stage : uint32_t {
  kStageFrontEnd,
  kStageDecimation,
  kStageFdmt,
  kStageWidthGrid,
  kStageTrial,
  kStageReported,
  kStages
};

const char* stage_name(uint32_t stage);

class LossBudget {
 public:
  LossBudget(const Sizes& sizes, const std::vector<SkyPulse>& pulses);

  // Keep the reported rows near every pulse as the chain runs its blocks
  void take_rows(const be::RowBlock& block);

  // Dedisperse the rings of every pulse whose samples have all arrived
  void take_rings(const SearchModel& chain);

  // Best back-end detection and reported S/N, once the run has ended
  void finish(const SearchModel& chain, const std::vector<double>& reported);

  // Median and 5th percentile of every stage over ideal, per pass
  std::string table(const std::map<uint32_t, double>& ideal) const;
  bool write_csv(const std::string& path, const std::map<uint32_t, double>& ideal) const;

 private:
  struct Probe {
    uint32_t pass = 0;
    uint32_t trial = 0;
    uint32_t trial_low = 0;
    uint32_t trial_high = 0;
    // Pass samples kept for each trial of the rows, from capture_start
    int64_t capture_start = 0;
    uint32_t capture_length = 0;
    std::vector<std::vector<int32_t>> rows;
    bool rings_done = false;
    std::array<double, kStages> snr{};
  };

  double ring_snr(const SearchModel& chain, const SkyPulse& pulse, uint32_t pass,
                  const std::vector<uint32_t>& widths) const;
  static double series_snr(const std::vector<double>& series, size_t noise_end, size_t peak_start,
                           const std::vector<uint32_t>& widths);

  Sizes sizes_;
  const std::vector<SkyPulse>& pulses_;
  std::vector<Probe> probes_;
  std::vector<double> channel_share_;
  size_t next_ring_ = 0;
  std::vector<uint32_t> by_arrival_;
};

}  // namespace mfrb

#endif
