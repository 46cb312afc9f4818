// Pulse injector model

#ifndef MFRB_MODEL_INJ_H
#define MFRB_MODEL_INJ_H

#include <cstdint>
#include <vector>

#include "mfrb_model_regs.h"
#include "mfrb_model_types.h"

namespace mfrb {

constexpr uint32_t kInjPrograms = 4;
constexpr uint32_t kInjFracBits = 20;
constexpr uint32_t kBandLowMhz = 1200;
constexpr uint32_t kBandHighMhz = 1600;

// Share of the sweep at the lower edge of every channel, 20 fraction bits
std::vector<uint32_t> injector_fractions(uint32_t channels, uint32_t low_mhz = kBandLowMhz,
                                         uint32_t high_mhz = kBandHighMhz);

// Full-rate delay of a unified DM trial, or -1 at or above 2 * delays
int64_t trial_delay(uint32_t trial, uint32_t delays);

class InjectorModel {
 public:
  explicit InjectorModel(const Sizes& sizes);

  // Samples by which the lower edge of channel c leads the bottom of the band;
  // channel C stands for the upper edge of the band and gives the whole sweep
  uint32_t offset(uint32_t trial, uint32_t channel) const;

  // Add the programs of the spectrum's bank
  void apply(uint32_t beam, uint64_t seq, const ConfigSet& set, std::vector<int8_t>& samples);

 private:
  Sizes sizes_;
  std::vector<uint32_t> fractions_;
  std::vector<int32_t> total_;
};

}  // namespace mfrb

#endif
