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
  kStageZeroDm,
  kStageDecimation,
  kStageTrack,
  kStageRounding,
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

  // Keep every pass-0 spectrum as it would be with zero-DM off
  void take_spectrum(uint32_t beam, uint64_t seq, const std::vector<int8_t>& without);

  // Dedisperse the rings of every pulse whose samples have all arrived
  void take_rings(const SearchModel& chain);

  // Best back-end detection and reported S/N, once the run has ended
  void finish(const SearchModel& chain, const std::vector<double>& reported);

  // Median and 5th percentile of every stage over ideal, per pass
  std::string table(const std::map<uint32_t, double>& ideal) const;

  // Row samples where the recomputed FDMT track differs from the chain's row
  uint64_t track_faults() const { return track_faults_; }
  uint32_t track_fault_pulses() const { return track_fault_pulses_; }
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
    // The same rows recomputed along their tracks: exact, with the rounding
    // shifts, and with the rounding shifts and the companded code
    std::array<std::vector<std::vector<int64_t>>, 3> tracks;
    bool rings_done = false;
    std::array<double, kStages> snr{};
  };

  // One FDMT node of a track, a channel's running sum or a combine of two halves
  struct TrackNode {
    int32_t channel = -1;
    uint32_t length = 0;
    uint32_t offset = 0;
    uint32_t iteration = 0;
  };

  double ring_snr(const SearchModel& chain, const SkyPulse& pulse, uint32_t pass,
                  const std::vector<uint32_t>& widths, bool without_zero_dm) const;
  void build_track(const fdmt::Tables& tables, uint32_t pass, uint32_t iteration, uint32_t sub,
                   uint32_t delay, uint32_t offset, std::vector<TrackNode>& program) const;
  void take_tracks(const SearchModel& chain, const SkyPulse& pulse, Probe& probe);
  static double series_snr(const std::vector<double>& series, size_t noise_end, size_t peak_start,
                           const std::vector<uint32_t>& widths);

  Sizes sizes_;
  const std::vector<SkyPulse>& pulses_;
  std::vector<Probe> probes_;
  std::vector<double> channel_share_;
  size_t next_ring_ = 0;
  std::vector<uint32_t> by_arrival_;

  // Pass-0 spectra without zero-DM, a ring of kPlainDepth samples a beam
  std::vector<std::vector<int8_t>> plain_;
  std::vector<uint64_t> plain_next_;

  // Reported delay of every unified trial, by pass
  std::array<std::map<uint32_t, uint32_t>, 3> delay_of_trial_;
  uint64_t track_faults_ = 0;
  uint32_t track_fault_pulses_ = 0;
};

}  // namespace mfrb

#endif
