// Fidelity loss budget

#include "fidelity_budget.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <fstream>
#include <numeric>

namespace mfrb {

namespace {

// Pass samples of noise ahead of the pulse, and the part of them that the
// noise figures use
constexpr uint32_t kLead = 512;
constexpr uint32_t kNoise = 448;
constexpr uint32_t kMargin = 16;
constexpr uint32_t kAfter = 160;

// Pass-0 spectra kept without zero-DM, enough for the longest sweep and the
// noise stretch ahead of the pulse
constexpr uint64_t kPlainDepth = 16384;

// Lags of the autocovariance that the boxcar noise takes into account, enough
// for the running sums of the first FDMT iteration and the decimators
constexpr uint32_t kLags = 8;

uint32_t pass_of(uint32_t trial, uint32_t delays) {
  if (trial < delays) return 0;
  return trial < delays + delays / 2 ? 1 : 2;
}

std::vector<uint32_t> true_widths(uint32_t width, uint32_t pass) {
  if (pass == 0) return {width};
  uint32_t low = std::max<uint32_t>(1, width >> pass);
  return {low, low + 1};
}

std::vector<uint32_t> grid_widths() {
  return std::vector<uint32_t>(be::kWidth.begin(), be::kWidth.end());
}

double quantile(std::vector<double> values, double q) {
  if (values.empty()) return std::nan("");
  std::sort(values.begin(), values.end());
  double at = q * double(values.size() - 1);
  size_t low = size_t(std::floor(at));
  size_t high = std::min(values.size() - 1, low + 1);
  return values[low] + (values[high] - values[low]) * (at - double(low));
}

}  // namespace

const char* stage_name(uint32_t stage) {
  static const char* names[kStages] = {"front end",  "zero-DM",    "decimation",
                                       "FDMT tracks", "rounding",   "FDMT rows",
                                       "width grid",  "trial norm.", "reported"};
  return stage < kStages ? names[stage] : "?";
}

LossBudget::LossBudget(const Sizes& sizes, const std::vector<SkyPulse>& pulses)
    : sizes_(sizes), pulses_(pulses), probes_(pulses.size()) {
  const uint32_t delays = sizes.num_delays;
  const uint32_t channels = sizes.num_channels;
  be::Dims dims = sizes.num_channels == small_sizes().num_channels ? be::small_dims()
                                                                     : be::full_dims();

  // Share of the sweep by which each channel centre leads the bottom of the band
  const double low = 1200.0;
  const double high = 1600.0;
  channel_share_.resize(channels);
  for (uint32_t c = 0; c < channels; c++) {
    double centre = low + (high - low) * (c + 0.5) / channels;
    channel_share_[c] = (1.0 / (low * low) - 1.0 / (centre * centre)) /
                        (1.0 / (low * low) - 1.0 / (high * high));
  }

  // Rows kept: two trials either side of the one nearest the sweep
  for (const SkyPulse& p : pulses) {
    Probe& probe = probes_[p.id];
    probe.trial = trial_of_sweep(p.sweep, delays);
    probe.pass = pass_of(probe.trial, delays);
    uint32_t first = be::first_row(dims, probe.pass);
    uint32_t last = first + be::row_count(dims, probe.pass) - 1;
    probe.trial_low = std::max(first, probe.trial < 2 ? 0 : probe.trial - 2);
    probe.trial_high = std::min(last, probe.trial + 2);
    uint32_t width = (p.width + (1u << probe.pass) - 1) >> probe.pass;
    probe.capture_start = int64_t(p.arrival >> probe.pass) - kLead;
    probe.capture_length = kLead + width + kAfter;
    probe.rows.assign(probe.trial_high - probe.trial_low + 1,
                      std::vector<int32_t>(probe.capture_length, 0));
    for (double& v : probe.snr) v = std::nan("");
  }
  plain_.assign(sizes.num_beams, std::vector<int8_t>(kPlainDepth * channels, 0));
  plain_next_.assign(sizes.num_beams, 0);
  by_arrival_.resize(pulses.size());
  std::iota(by_arrival_.begin(), by_arrival_.end(), 0);
  std::sort(by_arrival_.begin(), by_arrival_.end(),
            [&](uint32_t a, uint32_t b) { return pulses[a].arrival < pulses[b].arrival; });
}

void LossBudget::take_rows(const be::RowBlock& block) {
  be::Dims dims = sizes_.num_channels == small_sizes().num_channels ? be::small_dims()
                                                                      : be::full_dims();
  uint32_t first = be::first_row(dims, block.pass);
  int64_t start = int64_t(block.start);
  for (const SkyPulse& p : pulses_) {
    Probe& probe = probes_[p.id];
    if (p.beam != block.beam || probe.pass != block.pass) continue;
    int64_t from = std::max(start, probe.capture_start);
    int64_t to = std::min(start + int64_t(be::kBlock),
                          probe.capture_start + int64_t(probe.capture_length));
    if (from >= to) continue;
    for (uint32_t u = probe.trial_low; u <= probe.trial_high; u++) {
      const be::RowWords& words = block.rows[u - first];
      std::vector<int32_t>& kept = probe.rows[u - probe.trial_low];
      for (int64_t t = from; t < to; t++) kept[size_t(t - probe.capture_start)] = words[t - start];
    }
  }
}

void LossBudget::take_spectrum(uint32_t beam, uint64_t seq, const std::vector<int8_t>& without) {
  const uint32_t channels = sizes_.num_channels;
  std::copy(without.begin(), without.end(),
            plain_[beam].begin() + ptrdiff_t((seq % kPlainDepth) * channels));
  plain_next_[beam] = seq + 1;
}

double LossBudget::series_snr(const std::vector<double>& series, size_t noise_end,
                              size_t peak_start, const std::vector<uint32_t>& widths) {
  // Mean and autocovariance of the noise ahead of the pulse
  double mean = 0;
  for (size_t i = 0; i < noise_end; i++) mean += series[i];
  mean /= double(noise_end);
  std::array<double, kLags + 1> cov{};
  for (uint32_t k = 0; k <= kLags; k++) {
    double sum = 0;
    for (size_t i = 0; i + k < noise_end; i++) sum += (series[i] - mean) * (series[i + k] - mean);
    cov[k] = sum / double(noise_end - k);
  }

  // Best boxcar over the pulse, each width against its own noise
  double best = -1e30;
  for (uint32_t w : widths) {
    double variance = w * cov[0];
    for (uint32_t k = 1; k < std::min(w, kLags + 1); k++) variance += 2.0 * (w - k) * cov[k];
    if (variance <= 0) continue;
    size_t begin = peak_start >= w ? peak_start - w : 0;
    for (size_t i = begin; i + w <= series.size(); i++) {
      double box = 0;
      for (uint32_t k = 0; k < w; k++) box += series[i + k];
      best = std::max(best, (box - w * mean) / std::sqrt(variance));
    }
  }
  return best;
}

double LossBudget::ring_snr(const SearchModel& chain, const SkyPulse& pulse, uint32_t pass,
                            const std::vector<uint32_t>& widths, bool without_zero_dm) const {
  const uint32_t channels = sizes_.num_channels;
  uint32_t width = (pulse.width + (1u << pass) - 1) >> pass;
  uint32_t length = kLead + width + kAfter;
  int64_t start = int64_t(pulse.arrival >> pass) - kLead;
  double sweep = pulse.sweep / double(1u << pass);

  // Sum every channel along the true sweep, each at the lead of its centre
  std::vector<double> series(length, 0.0);
  for (uint32_t c = 0; c < channels; c++) {
    int64_t lead = std::lround(sweep * channel_share_[c]);
    for (uint32_t i = 0; i < length; i++) {
      int64_t index = start + i - lead;
      if (index < 0) continue;
      if (without_zero_dm) {
        uint64_t at = uint64_t(index);
        if (at + kPlainDepth < plain_next_[pulse.beam] || at >= plain_next_[pulse.beam]) continue;
        series[i] += plain_[pulse.beam][(at % kPlainDepth) * channels + c];
      } else {
        series[i] += chain.ring_sample(pulse.beam, pass, uint64_t(index), c);
      }
    }
  }
  return series_snr(series, kNoise, kLead - kMargin, widths);
}

void LossBudget::take_rings(const SearchModel& chain) {
  while (next_ring_ < by_arrival_.size()) {
    const SkyPulse& p = pulses_[by_arrival_[next_ring_]];
    Probe& probe = probes_[p.id];
    uint32_t width = (p.width + (1u << probe.pass) - 1) >> probe.pass;
    uint64_t need = (p.arrival >> probe.pass) + width + kAfter;
    if (chain.ring_next(p.beam, probe.pass) < need ||
        chain.ring_next(p.beam, 0) < p.arrival + p.width + kAfter) {
      return;
    }
    if (plain_next_[p.beam] < p.arrival + p.width + kAfter) return;
    probe.snr[kStageFrontEnd] = ring_snr(chain, p, 0, {p.width}, true);
    probe.snr[kStageZeroDm] = ring_snr(chain, p, 0, {p.width}, false);
    probe.snr[kStageDecimation] =
        probe.pass == 0 ? probe.snr[kStageZeroDm]
                        : ring_snr(chain, p, probe.pass, true_widths(p.width, probe.pass), false);
    take_tracks(chain, p, probe);
    probe.rings_done = true;
    next_ring_++;
  }
}

void LossBudget::finish(const SearchModel& chain, const std::vector<double>& reported) {
  take_rings(chain);
  for (const SkyPulse& p : pulses_) {
    Probe& probe = probes_[p.id];

    // Best trial of the kept rows, at the true width and on the width grid
    double fdmt = -1e30;
    double grid = -1e30;
    for (const std::vector<int32_t>& row : probe.rows) {
      std::vector<double> series(row.begin(), row.end());
      fdmt = std::max(fdmt, series_snr(series, kNoise, kLead - kMargin,
                                       true_widths(p.width, probe.pass)));
      grid = std::max(grid, series_snr(series, kNoise, kLead - kMargin, grid_widths()));
    }
    probe.snr[kStageFdmt] = fdmt;
    probe.snr[kStageWidthGrid] = grid;

    // Track sums exact and with the rounding shifts, and the recomputed rows
    // against the chain's own
    if (probe.rings_done) {
      for (uint32_t stage : {kStageTrack, kStageRounding}) {
        double best = -1e30;
        for (const std::vector<int64_t>& row : probe.tracks[stage - kStageTrack]) {
          std::vector<double> series(row.begin(), row.end());
          best = std::max(best, series_snr(series, kNoise, kLead - kMargin,
                                           true_widths(p.width, probe.pass)));
        }
        probe.snr[stage] = best;
      }
      uint64_t faults = 0;
      for (size_t r = 0; r < probe.rows.size(); r++) {
        for (size_t t = 0; t < probe.rows[r].size(); t++) {
          faults += probe.tracks[2][r][t] != probe.rows[r][t];
        }
      }
      track_faults_ += faults;
      track_fault_pulses_ += faults != 0;
    }

    // Best detection of the trial unit near the pulse, any trial
    double trial = 0;
    for (const be::Detection& d : chain.backend().detections()) {
      int64_t offset = seq_diff(d.time, p.arrival);
      if (d.beam != p.beam || offset < -32 || offset > int64_t(p.width) + 96) continue;
      trial = std::max(trial, d.snr / 256.0);
    }
    probe.snr[kStageTrial] = trial;
    probe.snr[kStageReported] = reported[p.id];
  }
}

void LossBudget::build_track(const fdmt::Tables& tables, uint32_t pass, uint32_t iteration,
                             uint32_t sub, uint32_t delay, uint32_t offset,
                             std::vector<TrackNode>& program) const {
  if (iteration == 0) {
    program.push_back({int32_t(sub), delay + 1, offset, 0});
    return;
  }
  uint32_t low = tables.split(iteration, sub, delay);
  build_track(tables, pass, iteration - 1, 2 * sub, low, offset, program);
  build_track(tables, pass, iteration - 1, 2 * sub + 1, delay - low, offset + low, program);
  program.push_back({-1, 0, 0, iteration});
}

void LossBudget::take_tracks(const SearchModel& chain, const SkyPulse& pulse, Probe& probe) {
  const fdmt::Tables& tables = chain.fdmt_tables();
  const fdmt::Pass& pass = tables.pass(probe.pass);
  const uint32_t channels = sizes_.num_channels;
  const uint32_t top = tables.iterations();

  // Map unified trials to reported delays once per pass
  std::map<uint32_t, uint32_t>& delay_of = delay_of_trial_[probe.pass];
  if (delay_of.empty()) {
    const fdmt::SubBand& last = pass.iter[top].subs[0];
    for (uint32_t k = 0; k < last.count; k++) {
      delay_of[tables.trial(probe.pass, last.first + k)] = last.first + k;
    }
  }

  // Node programs of the kept rows, halves before their combine
  std::vector<std::vector<TrackNode>> programs;
  uint32_t reach = 0;
  for (uint32_t u = probe.trial_low; u <= probe.trial_high; u++) {
    programs.emplace_back();
    build_track(tables, probe.pass, top, 0, delay_of.at(u), 0, programs.back());
    for (const TrackNode& node : programs.back()) {
      if (node.channel >= 0) reach = std::max(reach, node.offset + node.length);
    }
  }

  // Prefix sums of every channel over the span that the tracks read
  const int64_t base = probe.capture_start - int64_t(reach);
  const size_t span = size_t(reach) + probe.capture_length + 1;
  std::vector<int64_t> prefix(span * channels, 0);
  for (uint32_t c = 0; c < channels; c++) {
    int64_t* sums = &prefix[size_t(c) * span];
    for (size_t k = 1; k < span; k++) {
      int64_t index = base + int64_t(k) - 1;
      sums[k] = sums[k - 1] +
                (index < 0 ? 0 : chain.ring_sample(pulse.beam, probe.pass, uint64_t(index), c));
    }
  }

  // Evaluate each node program at every captured sample, three ways at once
  for (auto& variant : probe.tracks) {
    variant.assign(programs.size(), std::vector<int64_t>(probe.capture_length, 0));
  }
  std::array<std::vector<int64_t>, 3> stacks;
  for (size_t r = 0; r < programs.size(); r++) {
    for (uint32_t t = 0; t < probe.capture_length; t++) {
      for (auto& stack : stacks) stack.clear();
      for (const TrackNode& node : programs[r]) {
        if (node.channel >= 0) {
          const int64_t* sums = &prefix[size_t(node.channel) * span];
          int64_t end = int64_t(reach) + t - node.offset + 1;
          int64_t value = sums[end] - sums[end - node.length];
          for (auto& stack : stacks) stack.push_back(value);
          continue;
        }
        const fdmt::Iteration& it = pass.iter[node.iteration];
        for (uint32_t v = 0; v < 3; v++) {
          std::vector<int64_t>& stack = stacks[v];
          int64_t high = stack.back();
          stack.pop_back();
          int64_t value = stack.back() + high;
          if (!it.onchip && v == 2) {
            value = stack.back() + fdmt::decode(fdmt::encode(int32_t(high), it.code), it.code);
          }
          if (!it.onchip && v >= 1 && it.shift) value = (value + 1) >> 1;
          stack.back() = value;
        }
      }
      for (uint32_t v = 0; v < 3; v++) probe.tracks[v][r][t] = stacks[v].back();
    }
  }
}

std::string LossBudget::table(const std::map<uint32_t, double>& ideal) const {
  std::string text;
  char line[200];
  std::snprintf(line, sizeof line, "%-12s %4s %6s %14s %14s %14s\n", "stage", "pass", "pulses",
                "median", "5th pct", "at 80%");
  text += line;
  for (uint32_t stage = 0; stage < kStages; stage++) {
    for (uint32_t pass = 0; pass < 3; pass++) {
      std::vector<double> ratios;
      for (const SkyPulse& p : pulses_) {
        const Probe& probe = probes_[p.id];
        auto found = ideal.find(p.id);
        if (probe.pass != pass || !probe.rings_done || found == ideal.end()) continue;
        if (std::isnan(probe.snr[stage])) continue;
        ratios.push_back(probe.snr[stage] / found->second);
      }
      size_t good = size_t(std::count_if(ratios.begin(), ratios.end(),
                                         [](double r) { return r >= 0.8; }));
      std::snprintf(line, sizeof line, "%-12s %4u %6zu %14.3f %14.3f %8zu %5.1f%%\n",
                    stage_name(stage), pass, ratios.size(), quantile(ratios, 0.5),
                    quantile(ratios, 0.05), good,
                    ratios.empty() ? 0.0 : 100.0 * double(good) / double(ratios.size()));
      text += line;
    }
  }
  return text;
}

bool LossBudget::write_csv(const std::string& path, const std::map<uint32_t, double>& ideal) const {
  std::ofstream out(path);
  out << "pulse,pass,ideal";
  for (uint32_t stage = 0; stage < kStages; stage++) {
    std::string name = stage_name(stage);
    std::replace(name.begin(), name.end(), ' ', '_');
    out << "," << name;
  }
  out << "\n";
  for (const SkyPulse& p : pulses_) {
    const Probe& probe = probes_[p.id];
    auto found = ideal.find(p.id);
    out << p.id << "," << probe.pass << "," << (found == ideal.end() ? 0.0 : found->second);
    for (double v : probe.snr) out << "," << v;
    out << "\n";
  }
  return bool(out);
}

}  // namespace mfrb
