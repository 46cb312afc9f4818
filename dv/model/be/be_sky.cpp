// Stimulus of the back end: filterbank noise, pulses and FDMT rows

#include "be_sky.h"

#include <algorithm>
#include <cmath>

namespace mfrb::be {

namespace {

uint64_t mix(uint64_t value) {
  value += 0x9E3779B97F4A7C15ull;
  value = (value ^ (value >> 30)) * 0xBF58476D1CE4E5B9ull;
  value = (value ^ (value >> 27)) * 0x94D049BB133111EBull;
  return value ^ (value >> 31);
}

int32_t decimate(int32_t a, int32_t b) {
  const int32_t sum = 181 * (a + b) + 128;
  const int32_t shifted = sum >= 0 ? sum >> 8 : -((-sum + 255) >> 8);
  return std::min(std::max(shifted, -128), 127);
}

}  // namespace

Sky::Sky(const Tables& tables, uint64_t seed)
    : tables_(tables), dims_(tables.dims()), seed_(seed), beams_(tables.dims().beams) {
  tracks_.resize(dims_.delays);
  for (uint32_t d = 0; d < dims_.delays; ++d) tracks_[d] = tables.track(d);
}

double Sky::gaussian(uint64_t a, uint64_t b, uint64_t c) const {
  const uint64_t h1 = mix(seed_ ^ mix(a ^ mix(b ^ mix(c))));
  const uint64_t h2 = mix(h1 + 0x632BE59BD9B4E019ull);
  const double u1 = (double(h1 >> 11) + 0.5) / 9007199254740992.0;
  const double u2 = double(h2 >> 11) / 9007199254740992.0;
  return std::sqrt(-2.0 * std::log(u1)) * std::cos(2.0 * M_PI * u2);
}

double Sky::amplitude_for(double snr, uint32_t width) const {
  return snr * kSampleSigma / std::sqrt(double(dims_.channels) * double(width));
}

double Sky::row_sigma(uint32_t u) const {
  const Trial trial = trial_of(dims_, u);
  return kSampleSigma * std::sqrt(double(dims_.channels + trial.delay));
}

void Sky::set_epoch(uint32_t beam, uint64_t epoch) {
  BeamSky& sky = beams_[beam];
  sky.epoch = epoch;
  for (uint32_t p = 0; p < kPasses; ++p) {
    sky.series[p].origin = int64_t(epoch >> p);
    sky.series[p].cum.clear();
  }
}

int8_t Sky::raw_sample(uint32_t beam, int64_t seq, uint32_t channel) const {
  const BeamSky& sky = beams_[beam];
  if (sky.mode == BeamMode::zero || seq < int64_t(sky.epoch)) return 0;
  double value = gaussian(beam, uint64_t(seq), channel) * kSampleSigma;
  for (const Pulse& pulse : pulses_) {
    if (pulse.beam != beam) continue;
    const int64_t sweep = trial_of(dims_, pulse.dm).full_rate_delay;
    const int64_t offset = (sweep * int64_t(tables_.chan_frac(channel)) + (int64_t(1) << 19)) >> 20;
    const int64_t begin = int64_t(pulse.time) - offset;
    if (seq >= begin && seq < begin + int64_t(pulse.width)) value += pulse.amplitude;
  }
  return int8_t(std::min(std::max(std::lround(value), -128l), 127l));
}

void Sky::spectrum(uint32_t beam, uint64_t seq, int8_t* out) {
  for (uint32_t c = 0; c < dims_.channels; ++c) out[c] = raw_sample(beam, int64_t(seq), c);
}

int8_t Sky::pass_sample(uint32_t beam, uint32_t pass, int64_t sample, uint32_t channel) {
  if (pass == 0) return raw_sample(beam, sample, channel);
  const int64_t a = cum_at(beam, pass - 1, 2 * sample, channel) - cum_at(beam, pass - 1, 2 * sample - 1, channel);
  const int64_t b =
      cum_at(beam, pass - 1, 2 * sample + 1, channel) - cum_at(beam, pass - 1, 2 * sample, channel);
  return int8_t(decimate(int32_t(a), int32_t(b)));
}

void Sky::extend(uint32_t beam, uint32_t pass, int64_t last) {
  Series& series = beams_[beam].series[pass];
  const uint32_t nch = dims_.channels;
  int64_t next = series.origin + int64_t(series.cum.size() / nch);
  while (next <= last) {
    const size_t at = series.cum.size();
    series.cum.resize(at + nch);
    for (uint32_t c = 0; c < nch; ++c) {
      const int32_t before = at >= nch ? beams_[beam].series[pass].cum[at - nch + c] : 0;
      beams_[beam].series[pass].cum[at + c] = before + pass_sample(beam, pass, next, c);
    }
    ++next;
  }
}

int64_t Sky::cum_at(uint32_t beam, uint32_t pass, int64_t sample, uint32_t channel) {
  Series& series = beams_[beam].series[pass];
  if (sample < series.origin) return 0;
  extend(beam, pass, sample);
  return beams_[beam].series[pass].cum[size_t(sample - series.origin) * dims_.channels + channel];
}

std::vector<RowWords> Sky::block_rows(uint32_t beam, uint32_t pass, uint64_t start) {
  const uint32_t base = first_row(dims_, pass);
  const uint32_t count = row_count(dims_, pass);
  std::vector<RowWords> rows(count);
  const BeamSky& sky = beams_[beam];
  if (sky.mode == BeamMode::zero) return rows;

  for (uint32_t r = 0; r < count; ++r) {
    const uint32_t u = base + r;
    const Trial trial = trial_of(dims_, u);
    for (uint32_t j = 0; j < kBlock; ++j) {
      const int64_t t = int64_t(start) + j;
      double value = 0;
      if (sky.mode == BeamMode::filterbank) {
        int64_t total = 0;
        for (uint32_t c = 0; c < dims_.channels; ++c) {
          const ChannelRun& run = tracks_[trial.delay][c];
          total += cum_at(beam, pass, t - run.offset, c) - cum_at(beam, pass, t - run.offset - run.terms, c);
        }
        value = double(total);
      } else {
        value = std::round(gaussian(0x5157ull + beam, u, uint64_t(t)) * row_sigma(u));
        const auto found = row_pulses_.find({beam, u});
        if (found != row_pulses_.end()) {
          for (const RowPulse& pulse : found->second) {
            if (t >= int64_t(pulse.start) && t < int64_t(pulse.start + pulse.width)) value += std::round(pulse.amplitude);
          }
        }
      }
      rows[r][j] = int16_t(std::min(std::max(value, -32768.0), 32767.0));
    }
  }
  return rows;
}

}  // namespace mfrb::be
