// Survey sky stimulus

#include "mfrb_model_sky.h"

#include <algorithm>
#include <cmath>
#include <fstream>
#include <numeric>

namespace mfrb {

namespace {

constexpr uint64_t kBlock = 32;

}  // namespace

double sweep_of_trial(double trial, uint32_t delays) {
  double d = delays;
  if (trial < d) return trial;
  if (trial < 1.5 * d) return 2 * trial - d;
  return 4 * trial - 4 * d;
}

uint32_t trial_of_sweep(double sweep, uint32_t delays) {
  double d = delays;
  double trial = sweep < d ? sweep : (sweep < 2 * d ? (sweep + d) / 2 : (sweep + 4 * d) / 4);
  return std::min<uint32_t>(uint32_t(std::lround(trial)), 2 * delays - 1);
}

double gaussian_false_alarms(uint32_t delays, uint64_t samples, uint32_t beams, double threshold) {
  const uint32_t widths[] = {1, 2, 3, 4, 6, 8, 12, 16, 24, 32, 48, 64};
  double tail = 0.5 * std::erfc(threshold / std::sqrt(2.0));
  double trials = 0;
  for (uint32_t pass = 0; pass < 3; pass++) {
    double rows = pass == 0 ? delays : delays / 2.0;
    for (uint32_t width : widths) trials += rows * double(samples >> pass) / double(width);
  }
  return trials * tail * beams;
}

uint32_t poisson_limit(double mean) {
  double term = std::exp(-mean);
  double below = term;
  uint32_t k = 0;
  while (1.0 - below > 1e-3 && k < 1000) {
    k++;
    term *= mean / k;
    below += term;
  }
  return k;
}

SurveySky::SurveySky(const Sizes& sizes, uint64_t seed)
    : sizes_(sizes),
      rng_(seed),
      by_beam_(sizes.num_beams),
      next_pending_(sizes.num_beams, 0),
      active_(sizes.num_beams),
      kept_(sizes.num_beams) {}

SkyPulse& SurveySky::add(uint32_t beam, uint64_t arrival, uint32_t width, double sweep,
                         double snr) {
  const uint32_t channels = sizes_.num_channels;
  SkyPulse p;
  p.id = uint32_t(pulses_.size());
  p.beam = beam;
  p.arrival = arrival;
  p.width = width;
  p.sweep = sweep;
  p.snr = snr;

  // Lead of every sub-band centre, rounded to a sample
  const uint32_t parts = channels * subbands;
  p.lead.resize(parts);
  double top = 1.0 - std::pow(band_low / band_high, 2.0);
  auto lead_at = [&](double f) {
    return uint32_t(std::lround(sweep * (1.0 - std::pow(band_low / f, 2.0)) / top));
  };
  for (uint32_t k = 0; k < parts; k++) {
    p.lead[k] = lead_at(band_low + (band_high - band_low) * (k + 0.5) / parts);
  }
  p.longest = *std::max_element(p.lead.begin(), p.lead.end());

  // Scale a smeared pulse by its own matched-filter peak at the channel centres,
  // so that its ideal S/N at the true sweep and width is the S/N asked for
  if (subbands == 1) {
    p.amplitude = snr * sigma / std::sqrt(double(channels) * width);
  } else {
    const int64_t reach = int64_t(p.longest) + 1;
    std::vector<double> step(size_t(2 * reach + width + 2), 0.0);
    for (uint32_t c = 0; c < channels; c++) {
      int64_t shift = lead_at(band_low + (band_high - band_low) * (c + 0.5) / channels);
      for (uint32_t k = 0; k < subbands; k++) {
        int64_t start = shift - int64_t(p.lead[size_t(c) * subbands + k]) + reach;
        if (start < 0 || start + width >= int64_t(step.size())) continue;
        step[size_t(start)] += 1.0 / subbands;
        step[size_t(start + width)] -= 1.0 / subbands;
      }
    }
    std::vector<double> series(step.size(), 0.0);
    double level = 0;
    for (size_t i = 0; i < step.size(); i++) series[i] = level += step[i];
    double peak = 0;
    double box = 0;
    for (size_t i = 0; i < series.size(); i++) {
      box += series[i] - (i >= width ? series[i - width] : 0.0);
      peak = std::max(peak, box);
    }
    p.amplitude = snr * sigma * std::sqrt(double(channels) * width) / peak;
  }

  // Keep each beam's list in order of window start
  std::vector<uint32_t>& list = by_beam_[beam];
  auto at = std::upper_bound(list.begin(), list.end(), p.window_start(),
                             [this](uint64_t start, uint32_t id) {
                               return start < pulses_[id].window_start();
                             });
  list.insert(at, p.id);
  pulses_.push_back(p);
  signals_.emplace_back();
  return pulses_.back();
}

void SurveySky::place_by_pass(uint64_t epoch, const std::vector<uint32_t>& passes,
                              double snr_low, double snr_high) {
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  const uint64_t delays = sizes_.num_delays;
  for (uint32_t beam = 0; beam < sizes_.num_beams; beam++) {
    uint64_t at = epoch + 200 + 40 * beam;
    for (uint32_t pass : passes) {
      uint64_t low = pass == 0 ? 32 : (delays << (pass - 1)) + 32;
      uint64_t high =
          pass == 0 ? delays - 32 : std::min((delays << (pass - 1)) * 2 - 64, low + 400);
      uint32_t sweep = uint32_t(low + unit(rng_) * double(high - low));
      uint32_t width = uint32_t(std::lround(std::exp(unit(rng_) * std::log(64.0))));
      double snr = std::exp(std::log(snr_low) + unit(rng_) * std::log(snr_high / snr_low));

      // Wait for the whole track, the seed and the warm-up of the pass
      uint64_t span = kBlock << pass;
      uint64_t seeded = pass == 0 ? 0 : (delays / 64 + 3) * span;
      uint64_t ready = epoch + std::max<uint64_t>(sweep, seeded) + 12 * span;
      uint64_t arrival = std::max(at, ready) + uint64_t(unit(rng_) * 100);
      add(beam, arrival, width, double(sweep), snr);
      at = arrival + width + 400;
    }
  }
}

void SurveySky::place_survey(uint64_t epoch, uint32_t count, double snr_low, double snr_high,
                             uint32_t width_high, uint64_t clear_window, uint32_t part,
                             uint32_t parts) {
  struct Draw {
    double sweep;
    uint32_t width;
    double snr;
    uint64_t ready;
  };
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  const uint32_t beams = sizes_.num_beams;
  const uint32_t delays = sizes_.num_delays;
  std::vector<std::vector<Draw>> draws(beams);

  // Draw trial, width and S/N, dealing the pulses to the beams in turn
  for (uint32_t k = 0; k < count; k++) {
    double trial = 32.0 + unit(rng_) * (2.0 * delays - 64.0);
    uint32_t pass = trial < delays ? 0 : (trial < 1.5 * delays ? 1 : 2);
    Draw d;
    d.sweep = sweep_of_trial(trial, delays);
    d.width = std::max<uint32_t>(
        1, uint32_t(std::lround(std::exp(unit(rng_) * std::log(double(width_high))))));
    d.snr = std::exp(std::log(snr_low) + unit(rng_) * std::log(snr_high / snr_low));

    // Wait for the whole track and the warm-up of the pass
    uint64_t span = kBlock << pass;
    uint64_t seeded = pass == 0 ? 0 : (delays / 64 + 3) * span;
    d.ready = epoch + std::max(uint64_t(std::ceil(d.sweep)) + 16, seeded) + 12 * span;
    if ((k / beams) % parts == part) draws[k % beams].push_back(d);
  }

  // Place each beam's pulses in order of readiness, one after another
  for (uint32_t beam = 0; beam < beams; beam++) {
    std::stable_sort(draws[beam].begin(), draws[beam].end(),
                     [](const Draw& a, const Draw& b) { return a.ready < b.ready; });
    uint64_t at = epoch + 200 + 40 * beam;
    for (const Draw& d : draws[beam]) {
      uint64_t earliest = at;
      if (clear_window) earliest += uint64_t(std::ceil(d.sweep)) + clear_window;
      const SkyPulse& p = add(beam, std::max(earliest, d.ready), d.width, d.sweep, d.snr);

      // Leave the tail of a bright pulse out of the next one's cluster
      if (clear_window) {
        at = p.arrival + d.width + uint64_t(unit(rng_) * 200);
      } else {
        at = p.arrival + d.width + 300 + uint64_t(4.0 * d.snr) + uint64_t(unit(rng_) * 200);
      }
    }
  }
}

uint64_t SurveySky::last_tail() const {
  uint64_t end = 0;
  for (const SkyPulse& p : pulses_) end = std::max(end, p.arrival + p.width - 1);
  return end;
}

uint8_t SurveySky::quantize(double level) {
  return uint8_t(std::clamp<long>(std::lround(level), 0, 255));
}

std::vector<uint8_t> SurveySky::spectrum(uint32_t beam, uint64_t seq) {
  const uint32_t channels = sizes_.num_channels;
  std::vector<double> free(channels);
  for (double& v : free) v = gauss_(rng_) * sigma + mean;
  std::vector<double> level = free;

  // Bring pulses whose window opens now into the active list
  std::vector<uint32_t>& list = by_beam_[beam];
  std::vector<uint32_t>& active = active_[beam];
  size_t& next = next_pending_[beam];
  while (next < list.size() && pulses_[list[next]].window_start() <= seq) {
    active.push_back(list[next]);
    next++;
  }

  // Add every open pulse and record its own signal
  for (uint32_t id : active) {
    const SkyPulse& p = pulses_[id];
    if (seq < p.window_start() || seq >= p.window_end()) continue;
    PulseSignal& signal = signals_[id];
    for (uint32_t c = 0; c < channels; c++) {
      const uint32_t* lead = &p.lead[size_t(c) * subbands];
      if (seq + lead[subbands - 1] < p.arrival || seq + lead[0] >= p.arrival + p.width) continue;
      uint32_t hits = 0;
      for (uint32_t k = 0; k < subbands; k++) {
        hits += seq + lead[k] >= p.arrival && seq + lead[k] < p.arrival + p.width;
      }
      if (hits == 0) continue;
      double added = p.amplitude * hits / subbands;
      level[c] += added;
      int step = int(quantize(free[c] + added)) - int(quantize(free[c]));
      if (step == 0) continue;
      signal.offset.push_back(uint16_t(seq - p.window_start()));
      signal.channel.push_back(uint16_t(c));
      signal.value.push_back(int8_t(step));
    }
  }
  active.erase(std::remove_if(active.begin(), active.end(),
                              [&](uint32_t id) { return seq + 1 >= pulses_[id].window_end(); }),
               active.end());

  std::vector<uint8_t> out(channels);
  for (uint32_t c = 0; c < channels; c++) out[c] = quantize(level[c]);
  if (seq % 16 == 0 && kept_[beam].size() < noise_keep) {
    std::vector<uint8_t> plain(channels);
    for (uint32_t c = 0; c < channels; c++) plain[c] = quantize(free[c]);
    kept_[beam].push_back(plain);
  }
  return out;
}

std::vector<uint32_t> SurveySky::period(uint64_t seq, std::vector<std::vector<uint8_t>>& spectra) {
  std::vector<uint32_t> order(sizes_.num_beams);
  std::iota(order.begin(), order.end(), 0);
  std::shuffle(order.begin(), order.end(), rng_);
  spectra.assign(sizes_.num_beams, {});
  for (uint32_t beam : order) spectra[beam] = spectrum(beam, seq);
  return order;
}

bool SurveySky::write_ideal_input(const std::string& stem) const {
  std::ofstream meta(stem + "_pulses.csv");
  meta << "pulse,beam,arrival,width,sweep,snr,entries\n";
  for (const SkyPulse& p : pulses_) {
    meta << p.id << "," << p.beam << "," << p.arrival << "," << p.width << "," << p.sweep << ","
         << p.snr << "," << signals_[p.id].value.size() << "\n";
  }

  // Entries as three arrays a pulse: offsets, channels, values
  std::ofstream data(stem + "_signal.bin", std::ios::binary);
  for (const PulseSignal& s : signals_) {
    data.write(reinterpret_cast<const char*>(s.offset.data()),
               std::streamsize(s.offset.size() * sizeof(uint16_t)));
    data.write(reinterpret_cast<const char*>(s.channel.data()),
               std::streamsize(s.channel.size() * sizeof(uint16_t)));
    data.write(reinterpret_cast<const char*>(s.value.data()), std::streamsize(s.value.size()));
  }

  std::ofstream noise(stem + "_noise.bin", std::ios::binary);
  for (const auto& beam : kept_) {
    for (const auto& row : beam) {
      noise.write(reinterpret_cast<const char*>(row.data()), std::streamsize(row.size()));
    }
  }
  return bool(meta) && bool(data) && bool(noise);
}

}  // namespace mfrb
