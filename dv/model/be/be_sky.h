// Stimulus of the back end: filterbank noise, pulses and FDMT rows

#ifndef MFRB_BE_SKY_H
#define MFRB_BE_SKY_H

#include <cstdint>
#include <cstddef>
#include <map>
#include <utility>
#include <vector>

#include "be_model.h"
#include "be_tables.h"

namespace mfrb::be {

// Dispersed pulse in the filterbank, arriving at the bottom of the band at time
struct Pulse {
  uint32_t beam;
  uint64_t time;
  uint32_t dm;
  uint32_t width;
  double amplitude;
};

// Boxcar placed straight into one reported row, in pass samples
struct RowPulse {
  uint32_t beam;
  uint32_t dm;
  uint64_t start;
  uint32_t width;
  double amplitude;
};

enum class BeamMode { filterbank, rows, zero };

class Sky {
 public:
  static constexpr double kSampleSigma = 3.75;

  Sky(const Tables& tables, uint64_t seed);

  void set_mode(uint32_t beam, BeamMode mode) { beams_[beam].mode = mode; }
  void set_epoch(uint32_t beam, uint64_t epoch);
  void add_pulse(const Pulse& pulse) { pulses_.push_back(pulse); }
  void add_row_pulse(const RowPulse& pulse) { row_pulses_[{pulse.beam, pulse.dm}].push_back(pulse); }

  // Amplitude per channel-sample that gives an ideal boxcar this S/N
  double amplitude_for(double snr, uint32_t width) const;

  // Amplitude of a dispersed pulse, smeared in every channel, that gives this ideal S/N
  double dispersed_amplitude_for(double snr, uint32_t dm, uint32_t width) const;

  // Amplitude of a single-row boxcar that gives this S/N in the row's own correlated noise
  double row_amplitude_for(double snr, uint32_t u, uint32_t width) const;

  // Pass-0 spectrum as the history ring holds it, also as it was under an earlier epoch
  void spectrum(uint32_t beam, uint64_t seq, int8_t* out);
  void spectrum(uint32_t beam, uint64_t seq, int8_t* out, uint64_t epoch) const;

  // Reported rows of one block
  std::vector<RowWords> block_rows(uint32_t beam, uint32_t pass, uint64_t start);

  // Noise sigma of a row, nominal
  double row_sigma(uint32_t u) const;

  // Ideal matched-filter S/N of a pulse as the stimulus carries it
  double ideal_snr(const Pulse& pulse) const;
  double ideal_snr(const RowPulse& pulse) const;

 private:
  struct Series {
    int64_t origin = 0;
    std::vector<int32_t> cum;
  };

  struct BeamSky {
    BeamMode mode = BeamMode::filterbank;
    uint64_t epoch = 0;
    Series series[kPasses];
  };

  int8_t raw_sample(uint32_t beam, int64_t seq, uint32_t channel, const Pulse* left_out = nullptr) const;
  int8_t epoch_sample(uint32_t beam, int64_t seq, uint32_t channel, int64_t epoch, const Pulse* left_out) const;
  int8_t pass_sample(uint32_t beam, uint32_t pass, int64_t sample, uint32_t channel);
  void extend(uint32_t beam, uint32_t pass, int64_t last);
  int64_t cum_at(uint32_t beam, uint32_t pass, int64_t sample, uint32_t channel);
  double gaussian(uint64_t a, uint64_t b, uint64_t c) const;
  int64_t edge_offset(int64_t sweep, uint32_t edge) const;
  int64_t largest_smear(int64_t sweep) const;
  double channel_variance(uint32_t pass) const;
  double window_sigma(uint32_t u, uint64_t length) const;

  const Tables& tables_;
  Dims dims_;
  uint64_t seed_;
  std::vector<BeamSky> beams_;
  std::vector<Pulse> pulses_;
  std::map<std::pair<uint32_t, uint32_t>, std::vector<RowPulse>> row_pulses_;
  std::vector<std::vector<ChannelRun>> tracks_;
};

}  // namespace mfrb::be

#endif
