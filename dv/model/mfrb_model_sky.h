// Survey sky stimulus

#ifndef MFRB_MODEL_SKY_H
#define MFRB_MODEL_SKY_H

#include <cstdint>
#include <random>
#include <string>
#include <vector>

#include "mfrb_model_types.h"

namespace mfrb {

// Boxcar pulse with a cold-plasma sweep, timed at the bottom of the band
struct SkyPulse {
  uint32_t id = 0;
  uint32_t beam = 0;
  uint64_t arrival = 0;
  uint32_t width = 1;
  double sweep = 0;
  double snr = 0;
  double amplitude = 0;
  // Samples by which each sub-band centre leads the bottom of the band, channel
  // after channel
  std::vector<uint32_t> lead;
  uint32_t longest = 0;

  uint64_t window_start() const { return arrival - longest - 16; }
  uint64_t window_end() const { return arrival + width + 16; }
};

// What one pulse added to the quantized spectra, sample offsets from its window start
struct PulseSignal {
  std::vector<uint16_t> offset;
  std::vector<uint16_t> channel;
  std::vector<int8_t> value;
};

// Gaussian spectra with dispersed pulses, quantized to 8 bits
class SurveySky {
 public:
  SurveySky(const Sizes& sizes, uint64_t seed);

  double mean = 64.0;
  double sigma = 5.0;
  double band_low = 1200.0;
  double band_high = 1600.0;
  // Sub-bands a channel is cut into, so that a pulse sweeps across each channel
  uint32_t subbands = 1;
  // Pulse-free spectra kept per beam, one in 16, for the noise level of the ideal
  uint32_t noise_keep = 512;

  std::mt19937_64& rng() { return rng_; }
  const Sizes& sizes() const { return sizes_; }

  SkyPulse& add(uint32_t beam, uint64_t arrival, uint32_t width, double sweep, double snr);

  // One pulse a beam for each listed pass, once its rows can report
  void place_by_pass(uint64_t epoch, const std::vector<uint32_t>& passes, double snr_low,
                     double snr_high);

  // Pulses of random trial, width and S/N, one after another in every beam,
  // each once its rows can report. A nonzero clear_window also holds each pulse
  // back by its own sweep plus that many samples after the previous one ends,
  // so that no two pulses of a beam meet in the DM-time plane. With parts above
  // 1, all count pulses are drawn and only every round of one pulse a beam
  // whose number modulo parts is part is placed.
  void place_survey(uint64_t epoch, uint32_t count, double snr_low, double snr_high,
                    uint32_t width_high, uint64_t clear_window = 0, uint32_t part = 0,
                    uint32_t parts = 1);

  const std::vector<SkyPulse>& pulses() const { return pulses_; }

  // Scale every pulse, 0 leaving the noise alone with the same random stream
  void scale_amplitudes(double factor) {
    for (SkyPulse& p : pulses_) p.amplitude *= factor;
  }
  const std::vector<PulseSignal>& signals() const { return signals_; }
  const std::vector<std::vector<uint8_t>>& kept_noise(uint32_t beam) const { return kept_[beam]; }
  uint64_t last_tail() const;

  // Spectra of every beam at one sample, beams in a shuffled order
  std::vector<uint32_t> period(uint64_t seq, std::vector<std::vector<uint8_t>>& spectra);

  // Files for the ideal S/N script: pulse table, signal entries and kept noise
  bool write_ideal_input(const std::string& stem) const;

 private:
  std::vector<uint8_t> spectrum(uint32_t beam, uint64_t seq);
  static uint8_t quantize(double level);

  Sizes sizes_;
  std::mt19937_64 rng_;
  std::normal_distribution<double> gauss_;
  std::vector<SkyPulse> pulses_;
  std::vector<PulseSignal> signals_;
  std::vector<std::vector<uint32_t>> by_beam_;
  std::vector<size_t> next_pending_;
  std::vector<std::vector<uint32_t>> active_;
  std::vector<std::vector<std::vector<uint8_t>>> kept_;
};

// Full-rate delay of a unified DM trial, fractional trials allowed
double sweep_of_trial(double trial, uint32_t delays);

// Unified DM trial nearest a full-rate sweep
uint32_t trial_of_sweep(double sweep, uint32_t delays);

// Expected count of noise candidates at or above a threshold in sigma over a
// stretch of full-rate samples, every row, sample and grid width taken as one
// independent Gaussian trial
double gaussian_false_alarms(uint32_t delays, uint64_t samples, uint32_t beams, double threshold);

// Smallest count that a Poisson draw of this mean exceeds with probability 0.1 % or less
uint32_t poisson_limit(double mean);

}  // namespace mfrb

#endif
