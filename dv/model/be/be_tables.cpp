// Back-end constants and tables

#include "be_tables.h"

#include <algorithm>
#include <cmath>
#include <stdexcept>

namespace mfrb::be {

Dims small_dims() { return Dims{"small", 4, 64, 128, 6, uint64_t(1) << 14, 4}; }
Dims full_dims() { return Dims{"full", 32, 1024, 2048, 10, uint64_t(1) << 20, 32}; }

Dims dims_by_name(const std::string& name) {
  if (name == "small") return small_dims();
  if (name == "full") return full_dims();
  throw std::runtime_error("unknown configuration " + name);
}

uint8_t code_encode(int64_t value, int scale) {
  const uint64_t magnitude = uint64_t(value < 0 ? -value : value);
  uint32_t exponent = 7;
  uint32_t mantissa = 15;
  for (uint32_t e = 1; e <= 7; ++e) {
    // Round a tie to the even level, as the ring code does
    const int shift = scale + int(e) - 1;
    const uint64_t round = shift > 0 ? (uint64_t(1) << (shift - 1)) - 1 + ((magnitude >> shift) & 1) : 0;
    const uint64_t level = (magnitude + round) >> shift;
    if (level < 32) {
      if (e == 1 && level < 16) {
        exponent = 0;
        mantissa = uint32_t(level);
      } else {
        exponent = e;
        mantissa = uint32_t(level - 16);
      }
      break;
    }
  }
  const bool negative = value < 0 && (exponent != 0 || mantissa != 0);
  return uint8_t((negative ? 0x80 : 0) | (exponent << 4) | mantissa);
}

int32_t code_decode(uint8_t code, int scale) {
  const uint32_t exponent = (code >> 4) & 7;
  const uint32_t mantissa = code & 15;
  const int32_t magnitude = exponent == 0 ? int32_t(mantissa) : int32_t((16 + mantissa) << (exponent - 1));
  const int32_t word = (code & 0x80) ? -magnitude : magnitude;
  return word * (int32_t(1) << scale);
}

uint32_t recip(uint32_t mantissa) { return (65536 + mantissa / 2) / mantissa; }

int leading_one(uint64_t value) {
  int position = -1;
  while (value != 0) {
    value >>= 1;
    ++position;
  }
  return position;
}

Trial trial_of(const Dims& dims, uint32_t u) {
  const int64_t d = dims.delays;
  if (u < dims.delays) return Trial{0, u, int64_t(u)};
  if (u < 3 * dims.delays / 2) return Trial{1, uint32_t(u - d / 2), 2 * int64_t(u) - d};
  return Trial{2, uint32_t(u - d), 4 * int64_t(u) - 4 * d};
}

uint32_t first_row(const Dims& dims, uint32_t pass) {
  return pass == 0 ? 0 : (pass == 1 ? dims.delays : 3 * dims.delays / 2);
}

uint32_t row_count(const Dims& dims, uint32_t pass) { return pass == 0 ? dims.delays : dims.delays / 2; }

uint32_t width_code(uint32_t pass, uint32_t width) {
  const uint32_t full_rate = kWidth[width] << pass;
  for (uint32_t code = 0; code < kFullRateWidth.size(); ++code) {
    if (kFullRateWidth[code] == full_rate) return code;
  }
  throw std::runtime_error("width without a code");
}

uint64_t Tables::run_variance(uint64_t width, uint64_t terms) {
  const uint64_t a = width < terms ? width : terms;
  const uint64_t b = width < terms ? terms : width;
  return a * a * (b - a + 1) + a * (a - 1) * (2 * a - 1) / 3;
}

Tables::Tables(const Dims& dims) : dims_(dims) {
  const double df = (kBandHighMhz - kBandLowMhz) / dims.channels;

  // Split ratios of every sub-band, iteration 1 to L
  ratio_.resize(dims.iterations + 1);
  for (uint32_t i = 1; i <= dims.iterations; ++i) {
    const uint32_t subs = dims.channels >> i;
    ratio_[i].resize(subs);
    for (uint32_t s = 0; s < subs; ++s) {
      const double fa = kBandLowMhz + double(s) * double(1u << i) * df;
      const double fm = fa + double(1u << (i - 1)) * df;
      const double fb = fa + double(1u << i) * df;
      const double ratio = (1.0 / (fa * fa) - 1.0 / (fm * fm)) / (1.0 / (fa * fa) - 1.0 / (fb * fb));
      ratio_[i][s] = uint32_t(std::floor(ratio * double(1u << kFracBits) + 0.5));
    }
  }

  // Boxcar scale of the middle trial of every scale group
  box_scale_.resize(dims.box_groups() * kWidths);
  for (uint32_t g = 0; g < dims.box_groups(); ++g) {
    const Trial trial = trial_of(dims, g * dims.box_rows + dims.box_rows / 2);
    const std::vector<ChannelRun> runs = track(trial.delay);
    unsigned __int128 v1 = 0;
    for (const ChannelRun& run : runs) v1 += run.terms;
    for (uint32_t w = 0; w < kWidths; ++w) {
      unsigned __int128 vw = 0;
      for (const ChannelRun& run : runs) vw += run_variance(kWidth[w], run.terms);
      const unsigned __int128 limit = (unsigned __int128)v1 << 32;
      uint64_t x = uint64_t(std::sqrt(double(v1) / double(vw)) * 32768.0);
      auto fits = [&](uint64_t candidate) {
        const unsigned __int128 odd = 2 * (unsigned __int128)candidate - 1;
        return candidate == 0 || odd * odd * vw <= limit;
      };
      while (!fits(x)) --x;
      while (fits(x + 1)) ++x;
      box_scale_[g * kWidths + w] = uint32_t(x);
    }
  }

  // Count the blocks a group waits after an epoch, until its longest track reaches no sample before it
  seed_wait_.resize(dims.groups());
  group_delay_.resize(dims.groups());
  for (uint32_t g = 0; g < dims.groups(); ++g) {
    int64_t reach = 0;
    for (uint32_t u = g * kGroupRows; u < (g + 1) * kGroupRows; ++u) {
      reach = std::max(reach, track_reach(trial_of(dims, u).delay));
      group_delay_[g] = std::max(group_delay_[g], trial_of(dims, u).delay);
    }
    seed_wait_[g] = uint32_t((reach + kBlock - 1) / kBlock);
  }

  // Channel share of the sweep, exact rational rounded with a tie up
  chan_frac_.resize(dims.channels);
  const __int128 low = __int128(kBandLowMhz) * dims.channels;
  const __int128 high = __int128(kBandHighMhz) * dims.channels;
  const __int128 step = __int128(kBandHighMhz - kBandLowMhz);
  for (uint32_t c = 0; c < dims.channels; ++c) {
    const __int128 fc = low + step * c;
    const __int128 num = (fc * fc - low * low) * high * high;
    const __int128 den = fc * fc * (high * high - low * low);
    chan_frac_[c] = uint32_t((2 * num * (__int128(1) << kFracBits) + den) / (2 * den));
  }
}

uint32_t Tables::split_ratio(uint32_t iteration, uint32_t sub) const { return ratio_.at(iteration).at(sub); }

void Tables::walk(uint32_t iteration, uint32_t sub, uint32_t delay, int64_t offset,
                  std::vector<ChannelRun>& runs) const {
  if (iteration == 0) {
    runs[sub] = ChannelRun{offset, delay + 1};
    return;
  }
  const uint64_t ratio = ratio_[iteration][sub];
  const uint32_t low = uint32_t((uint64_t(delay) * ratio + (uint64_t(1) << (kFracBits - 1))) >> kFracBits);
  walk(iteration - 1, 2 * sub, low, offset, runs);
  walk(iteration - 1, 2 * sub + 1, delay - low, offset + low, runs);
}

int64_t Tables::track_reach(uint32_t delay) const {
  int64_t reach = 0;
  for (const ChannelRun& run : track(delay)) reach = std::max(reach, run.offset + int64_t(run.terms) - 1);
  return reach;
}

std::vector<ChannelRun> Tables::track(uint32_t delay) const {
  std::vector<ChannelRun> runs(dims_.channels);
  walk(dims_.iterations, 0, delay, 0, runs);
  return runs;
}

}  // namespace mfrb::be
