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

namespace {

// Largest window sum over the square root of its length, any start and length
double best_window(const std::vector<double>& signal) {
  std::vector<double> prefix(signal.size() + 1, 0.0);
  for (size_t i = 0; i < signal.size(); ++i) prefix[i + 1] = prefix[i] + signal[i];
  double best = 0;
  for (size_t a = 0; a < signal.size(); ++a) {
    for (size_t b = a + 1; b <= signal.size(); ++b) {
      best = std::max(best, (prefix[b] - prefix[a]) / std::sqrt(double(b - a)));
    }
  }
  return best;
}

// Rounding to integers adds a uniform error of variance 1/12
double rounded_sigma(double sigma) { return std::sqrt(sigma * sigma + 1.0 / 12.0); }

}  // namespace

int64_t Sky::edge_offset(int64_t sweep, uint32_t edge) const {
  const int64_t frac = edge < dims_.channels ? int64_t(tables_.chan_frac(edge)) : int64_t(1) << kFracBits;
  return (sweep * frac + (int64_t(1) << (kFracBits - 1))) >> kFracBits;
}

double Sky::window_sigma(uint32_t u, uint64_t length) const {
  const Trial trial = trial_of(dims_, u);
  uint64_t units = 0;
  for (const ChannelRun& run : tracks_[trial.delay]) units += Tables::run_variance(length, run.terms);
  return std::sqrt(channel_variance(trial.pass) * double(units));
}

double Sky::dispersed_amplitude_for(double snr, uint32_t dm, uint32_t width) const {
  const int64_t sweep = trial_of(dims_, dm).full_rate_delay;
  const int64_t smear = largest_smear(sweep);

  // Dedisperse a noise-free pulse of unit amplitude
  std::vector<double> signal(size_t(smear + width), 0.0);
  for (uint32_t c = 0; c < dims_.channels; ++c) {
    const int64_t spread = edge_offset(sweep, c + 1) - edge_offset(sweep, c);
    const double level = double(width) / double(spread + width);
    for (int64_t i = smear - spread; i < smear + int64_t(width); ++i) signal[size_t(i)] += level;
  }
  return snr * rounded_sigma(kSampleSigma) * std::sqrt(double(dims_.channels)) / best_window(signal);
}

double Sky::row_amplitude_for(double snr, uint32_t u, uint32_t width) const {
  return snr * window_sigma(u, width) / double(width);
}

int64_t Sky::largest_smear(int64_t sweep) const {
  int64_t smear = 0;
  for (uint32_t c = 0; c < dims_.channels; ++c) {
    smear = std::max(smear, edge_offset(sweep, c + 1) - edge_offset(sweep, c));
  }
  return smear;
}

double Sky::channel_variance(uint32_t pass) const {
  double variance = kSampleSigma * kSampleSigma + 1.0 / 12.0;
  for (uint32_t p = 0; p < pass; ++p) variance = 2.0 * (181.0 / 256.0) * (181.0 / 256.0) * variance + 1.0 / 12.0;
  return variance;
}

double Sky::ideal_snr(const Pulse& pulse) const {
  const Pulse* self = nullptr;
  for (const Pulse& p : pulses_) {
    if (p.beam == pulse.beam && p.time == pulse.time && p.dm == pulse.dm && p.width == pulse.width) self = &p;
  }
  if (self == nullptr) return 0;

  // Dedisperse the pulse's own share of the spectra along its exact sweep
  const int64_t sweep = trial_of(dims_, pulse.dm).full_rate_delay;
  const int64_t margin = 16;
  const int64_t smear = largest_smear(sweep);
  const int64_t first = int64_t(pulse.time) - margin - smear;
  std::vector<double> signal(size_t(pulse.width + 2 * margin + smear), 0.0);
  for (uint32_t c = 0; c < dims_.channels; ++c) {
    const int64_t offset = edge_offset(sweep, c);
    for (size_t i = 0; i < signal.size(); ++i) {
      const int64_t seq = first + int64_t(i) - offset;
      signal[i] += double(raw_sample(pulse.beam, seq, c)) - double(raw_sample(pulse.beam, seq, c, self));
    }
  }
  return best_window(signal) / (rounded_sigma(kSampleSigma) * std::sqrt(double(dims_.channels)));
}

double Sky::ideal_snr(const RowPulse& pulse) const {
  const int64_t margin = 16;
  std::vector<double> signal(size_t(pulse.width + 2 * margin), 0.0);
  for (uint32_t i = 0; i < pulse.width; ++i) signal[size_t(margin + i)] = std::round(pulse.amplitude);

  // Window sigma of the row noise, which is the FDMT row of white channel noise
  std::vector<double> sigma(signal.size() + 1, 0.0);
  for (size_t length = 1; length <= signal.size(); ++length) sigma[length] = window_sigma(pulse.dm, length);

  // Best boxcar window, any start and length
  std::vector<double> prefix(signal.size() + 1, 0.0);
  for (size_t i = 0; i < signal.size(); ++i) prefix[i + 1] = prefix[i] + signal[i];
  double best = 0;
  for (size_t a = 0; a < signal.size(); ++a) {
    for (size_t b = a + 1; b <= signal.size(); ++b) {
      best = std::max(best, (prefix[b] - prefix[a]) / sigma[b - a]);
    }
  }
  return best;
}

void Sky::set_epoch(uint32_t beam, uint64_t epoch) {
  BeamSky& sky = beams_[beam];
  sky.epoch = epoch;
  for (uint32_t p = 0; p < kPasses; ++p) {
    sky.series[p].origin = int64_t(epoch >> p);
    sky.series[p].cum.clear();
  }
}

int8_t Sky::raw_sample(uint32_t beam, int64_t seq, uint32_t channel, const Pulse* left_out) const {
  return epoch_sample(beam, seq, channel, int64_t(beams_[beam].epoch), left_out);
}

int8_t Sky::epoch_sample(uint32_t beam, int64_t seq, uint32_t channel, int64_t epoch, const Pulse* left_out) const {
  const BeamSky& sky = beams_[beam];
  if (sky.mode == BeamMode::zero || seq < epoch) return 0;
  double value = gaussian(beam, uint64_t(seq), channel) * kSampleSigma;
  for (const Pulse& pulse : pulses_) {
    if (pulse.beam != beam || &pulse == left_out) continue;
    // Smear the pulse over the sweep across the channel, keeping the channel's fluence
    const int64_t sweep = trial_of(dims_, pulse.dm).full_rate_delay;
    const int64_t begin = int64_t(pulse.time) - edge_offset(sweep, channel + 1);
    const int64_t end = int64_t(pulse.time) - edge_offset(sweep, channel) + int64_t(pulse.width);
    if (seq >= begin && seq < end) value += pulse.amplitude * double(pulse.width) / double(end - begin);
  }
  return int8_t(std::min(std::max(std::lround(value), -128l), 127l));
}

void Sky::spectrum(uint32_t beam, uint64_t seq, int8_t* out) {
  for (uint32_t c = 0; c < dims_.channels; ++c) out[c] = raw_sample(beam, int64_t(seq), c);
}

void Sky::spectrum(uint32_t beam, uint64_t seq, int8_t* out, uint64_t epoch) const {
  for (uint32_t c = 0; c < dims_.channels; ++c) out[c] = epoch_sample(beam, int64_t(seq), c, int64_t(epoch), nullptr);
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
      int64_t total = 0;
      for (uint32_t c = 0; c < dims_.channels; ++c) {
        const ChannelRun& run = tracks_[trial.delay][c];
        total += cum_at(beam, pass, t - run.offset, c) - cum_at(beam, pass, t - run.offset - run.terms, c);
      }
      double value = double(total);

      // Add single-row pulses on top of the FDMT row of the beam's noise
      if (sky.mode == BeamMode::rows) {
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
