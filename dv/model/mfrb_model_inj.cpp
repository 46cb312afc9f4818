// Pulse injector model

#include "mfrb_model_inj.h"

#include <algorithm>

namespace mfrb {

std::vector<uint32_t> injector_fractions(uint32_t channels, uint32_t low_mhz, uint32_t high_mhz) {
  using Wide = unsigned __int128;

  // Work in units of 1/channels MHz, so every edge is an integer
  const Wide low = Wide(low_mhz) * channels;
  const Wide high = Wide(high_mhz) * channels;
  std::vector<uint32_t> out(channels);
  for (uint32_t c = 0; c < channels; c++) {
    Wide edge = low + Wide(c) * (high_mhz - low_mhz);

    // K = (edge^2 - low^2) high^2 / ((high^2 - low^2) edge^2), rounded half up
    Wide num = (edge * edge - low * low) * (high * high);
    Wide den = (high * high - low * low) * (edge * edge);
    Wide scaled = (num << (kInjFracBits + 1)) + den;
    out[c] = uint32_t(scaled / (den * 2));
  }
  return out;
}

int64_t trial_delay(uint32_t trial, uint32_t delays) {
  if (trial < delays) return trial;
  if (trial < delays * 3 / 2) return 2 * int64_t(trial) - delays;
  if (trial < delays * 2) return 4 * int64_t(trial) - 4 * int64_t(delays);
  return -1;
}

InjectorModel::InjectorModel(const Sizes& sizes)
    : sizes_(sizes), fractions_(injector_fractions(sizes.num_channels)),
      total_(sizes.num_channels, 0) {}

uint32_t InjectorModel::offset(uint32_t trial, uint32_t channel) const {
  int64_t delay = trial_delay(trial, sizes_.num_delays);
  if (delay < 0) return 0;
  uint64_t fraction = channel < sizes_.num_channels ? fractions_[channel] : 1u << kInjFracBits;
  uint64_t product = uint64_t(delay) * fraction;
  return uint32_t((product + (uint64_t(1) << (kInjFracBits - 1))) >> kInjFracBits);
}

void InjectorModel::apply(uint32_t beam, uint64_t seq, const ConfigSet& set,
                          std::vector<int8_t>& samples) {
  bool any = false;
  std::fill(total_.begin(), total_.end(), 0);

  // Sum the programs of this beam channel by channel
  for (unsigned p = 0; p < kInjPrograms; p++) {
    if (!set.inj_enable(p) || set.inj_beam(p) != beam) continue;
    uint32_t width = set.inj_width(p);
    uint32_t trial = set.inj_trial(p);
    if (width == 0 || trial_delay(trial, sizes_.num_delays) < 0) continue;
    uint64_t start = set.inj_start(p);
    for (uint32_t c = 0; c < sizes_.num_channels; c++) {
      // Cover the sweep across the channel, from its upper edge to its lower edge plus the width
      int64_t upper = offset(trial, c + 1);
      int64_t lower = offset(trial, c);
      int64_t since = seq_diff(seq, seq_add(start, -upper));
      if (since >= 0 && since < upper - lower + int64_t(width)) {
        total_[c] += int32_t(set.inj_amplitude(p));
        any = true;
      }
    }
  }

  if (!any) return;

  // Spread the spectrum's total over the channels when zero-DM is on, so the
  // pulse loses its channel mean as a real one does
  int64_t power = 0;
  if (set.zdm_en()) {
    for (int32_t t : total_) power += t;
  }
  const unsigned shift = sizes_.channel_shift();

  // Add once and clamp
  for (uint32_t c = 0; c < sizes_.num_channels; c++) {
    int64_t share = ((power * (c + 1)) >> shift) - ((power * c) >> shift);
    samples[c] = sat8(int64_t(samples[c]) + total_[c] - share);
  }
}

}  // namespace mfrb
