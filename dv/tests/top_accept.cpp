// Full-size acceptance runs

#include <algorithm>
#include <chrono>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <ctime>
#include <deque>
#include <filesystem>
#include <fstream>
#include <numeric>
#include <random>
#include <string>
#include <unordered_map>
#include <unordered_set>
#include <vector>

#include "../../sw/mfrb_regs.h"
#include "Vmfrb_top.h"
#include "mfrb_model_sky.h"
#include "mfrb_search_model.h"
#include "tb_top.h"
#include "verilated.h"

namespace {

using mfrb::Record;
using mfrb::seq_diff;

constexpr uint32_t kPeriodCycles = 38400;
constexpr uint32_t kWorkLimit = 30720;
constexpr uint32_t kWindow = 1024;
constexpr uint32_t kLatencyLimit = 512;
constexpr double kPeriodSeconds = 64e-6;
constexpr double kClockHz = 600e6;
constexpr double kTrafficLimit = 24.0;
constexpr double kBurstFloor = 8.0;
constexpr uint32_t kBeatBytes = 64;
constexpr uint32_t kBlock = 32;

constexpr uint32_t kSlots = 256;
constexpr uint32_t kSlotPages = 16;
constexpr uint32_t kSeedWord = 0x04004000;  // mean 64.0, scale 4.0
constexpr double kNoiseMean = 64.0;
constexpr double kNoiseSigma = 5.0;
constexpr double kBandLow = 1200.0;
constexpr double kBandHigh = 1600.0;

// Cycles between register polls
constexpr uint32_t kBlockPoll = 256;
constexpr uint32_t kStatusPoll = 64;

uint64_t option(const char* name, uint64_t fallback) {
  std::string match = Verilated::commandArgsPlusMatch(name);
  if (match.empty()) return fallback;
  return std::strtoull(match.c_str() + 1 + std::strlen(name), nullptr, 0);
}

std::string text_option(const char* name) {
  std::string match = Verilated::commandArgsPlusMatch(name);
  return match.empty() ? std::string() : match.substr(1 + std::strlen(name));
}

uint64_t field(uint64_t word, unsigned low, unsigned bits) {
  return (word >> low) & ((uint64_t(1) << bits) - 1);
}

double snr_of(const Record& r) { return double(field(r.words[1], 32, 16)) / 256.0; }

std::string words_text(const Record& r) {
  std::string text;
  char buf[24];
  for (uint64_t w : r.words) {
    std::snprintf(buf, sizeof buf, "%s%016llx", text.empty() ? "" : " ", (unsigned long long)w);
    text += buf;
  }
  return text;
}

// Boxcar pulse with a cold-plasma sweep, timed at the bottom of the band
struct Pulse {
  uint32_t beam = 0;
  uint64_t arrival = 0;
  uint32_t width = 1;
  uint32_t sweep = 0;
  double snr = 0;
  double amplitude = 0;
  // Samples by which each channel leads the bottom of the band
  std::vector<uint32_t> lead;
  // Spectra around the pulse with and without it, for the ideal S/N
  std::vector<uint8_t> window_injected;
  std::vector<uint8_t> window_free;

  uint64_t first() const { return arrival - sweep; }
  uint64_t tail() const { return arrival + width - 1; }
  uint64_t window_start() const { return first() - 16; }
  uint64_t window_end() const { return tail() + 17; }

  void checkpoint(StateFile& file) {
    transfer_all(file, beam, arrival, width, sweep, snr, amplitude, lead, window_injected,
                 window_free);
  }
};

Pulse make_pulse(uint32_t beam, uint64_t arrival, uint32_t width, uint32_t sweep, double snr,
                 uint32_t channels) {
  Pulse p;
  p.beam = beam;
  p.arrival = arrival;
  p.width = width;
  p.sweep = sweep;
  p.snr = snr;
  p.amplitude = snr * kNoiseSigma / std::sqrt(double(channels) * width);
  p.lead.resize(channels);
  double top = 1.0 - std::pow(kBandLow / kBandHigh, 2.0);
  for (uint32_t c = 0; c < channels; c++) {
    double f = kBandLow + (kBandHigh - kBandLow) * (c + 0.5) / channels;
    double part = (1.0 - std::pow(kBandLow / f, 2.0)) / top;
    p.lead[c] = uint32_t(std::lround(sweep * part));
  }
  return p;
}

// Record taken from m_axis, with the cycle and the newest sample taken in by then
struct Arrival {
  Record record;
  uint64_t cycle = 0;
  uint64_t newest = 0;

  void checkpoint(StateFile& file) { transfer_all(file, record, cycle, newest); }
};

// Completed FDMT blocks and memory beats at one register poll
struct BlockSample {
  uint64_t cycle;
  uint64_t blocks;
  uint64_t read_beats;
  uint64_t read_bursts;
  uint64_t write_beats;
};

// Work and traffic of one stretch of periods
struct Stretch {
  uint64_t first_period = 0;
  uint64_t periods = 0;
  uint64_t cycles = 0;
  uint64_t read_beats = 0;
  uint64_t read_bursts = 0;
  uint64_t write_beats = 0;
};

class AcceptBench {
 public:
  explicit AcceptBench(TopHarness& h)
      : chain(h.model.sizes()),
        h_(h),
        beams_(h.model.sizes().num_beams),
        channels_(h.model.sizes().num_channels),
        rng_(h.seed() * 37 + 11) {}

  mfrb::SearchModel chain;
  std::vector<Pulse> pulses;
  std::vector<Arrival> arrivals;
  std::vector<BlockSample> samples;
  uint64_t epoch = 4096;
  uint64_t next_seq = 4096;

  // Stage activity from STATUS, one sample every kStatusPoll cycles
  uint64_t status_samples = 0;
  uint64_t front_end_busy = 0;
  uint64_t search_busy = 0;
  uint64_t memory_busy = 0;

  void configure() {
    h_.write(MFRB_CONTROL, 0);
    h_.write(MFRB_CUTOUT_SLOTS, kSlots);
    h_.write(MFRB_CUTOUT_SLOT_SIZE, kSlotPages);
    h_.write(MFRB_RFI_SEED, kSeedWord);
    h_.search_reset();
    mfrb::CutoutSetup setup;
    setup.slots = kSlots;
    setup.slot_pages = kSlotPages;
    chain.set_cutout(setup);
    uint32_t base = h_.read(MFRB_CUTOUT_BASE);
    h_.check(base == setup.cutout_base, "CUTOUT_BASE 0x%x, model 0x%llx", base,
             (unsigned long long)setup.cutout_base);
  }

  // One pulse a beam for each listed pass, each once its rows can report: the
  // whole track after the epoch and the seed wait of its group over
  void place_by_pass(const std::vector<uint32_t>& passes, double snr_low, double snr_high) {
    std::uniform_real_distribution<double> unit(0.0, 1.0);
    uint64_t delays = h_.model.sizes().num_delays;
    for (uint32_t beam = 0; beam < beams_; beam++) {
      uint64_t at = epoch + 200 + 40 * beam;
      for (uint32_t pass : passes) {
        uint64_t low = pass == 0 ? 32 : (delays << (pass - 1)) + 32;
        uint64_t high = pass == 0 ? delays - 32 : std::min((delays << (pass - 1)) * 2 - 64, low + 400);
        uint32_t sweep = uint32_t(low + unit(rng_) * double(high - low));
        uint32_t width = uint32_t(std::lround(std::exp(unit(rng_) * std::log(64.0))));
        double snr = std::exp(std::log(snr_low) + unit(rng_) * std::log(snr_high / snr_low));
        uint64_t span = uint64_t(kBlock) << pass;
        uint64_t seeded = pass == 0 ? 0 : (delays / 64 + 3) * span;
        // Rows report five blocks after their seed wait and settle over the valid
        // blocks that follow, so a pulse any earlier lands in the warm-up
        uint64_t ready = epoch + std::max<uint64_t>(sweep, seeded) + 12 * span;
        uint64_t arrival = std::max(at, ready) + uint64_t(unit(rng_) * 100);
        pulses.push_back(make_pulse(beam, arrival, width, sweep, snr, channels_));
        at = arrival + width + 400;
      }
    }
  }

  // Place pulses of modest sweep in every beam, one after another
  void place_pulses(uint64_t from, uint64_t until, uint32_t sweep_max) {
    std::uniform_real_distribution<double> unit(0.0, 1.0);
    for (uint32_t beam = 0; beam < beams_; beam++) {
      uint64_t at = from + uint64_t(unit(rng_) * 64);
      for (;;) {
        uint32_t sweep = 16 + uint32_t(unit(rng_) * (sweep_max - 16));
        uint32_t width = uint32_t(std::lround(std::exp(unit(rng_) * std::log(16.0))));
        double snr = 25.0 + 25.0 * unit(rng_);
        uint64_t arrival = at + sweep;
        if (arrival + width + 64 > until) break;
        pulses.push_back(make_pulse(beam, arrival, width, sweep, snr, channels_));
        at = arrival + width + 300 + uint64_t(unit(rng_) * 200);
      }
    }
  }

  std::vector<uint8_t> spectrum(uint32_t beam, uint64_t seq) {
    std::vector<double> free(channels_);
    for (double& v : free) v = noise_(rng_) * kNoiseSigma + kNoiseMean;
    std::vector<double> level = free;
    for (Pulse& p : pulses) {
      if (p.beam != beam || seq < p.window_start() || seq >= p.window_end()) continue;
      std::vector<double> own = free;
      for (uint32_t c = 0; c < channels_; c++) {
        uint64_t start = p.arrival - p.lead[c];
        if (seq < start || seq >= start + p.width) continue;
        level[c] += p.amplitude;
        own[c] += p.amplitude;
      }
      if (keep_windows) {
        std::vector<uint8_t> with = quantize(own);
        std::vector<uint8_t> without = quantize(free);
        p.window_injected.insert(p.window_injected.end(), with.begin(), with.end());
        p.window_free.insert(p.window_free.end(), without.begin(), without.end());
      }
    }
    return quantize(level);
  }

  static std::vector<uint8_t> quantize(const std::vector<double>& level) {
    std::vector<uint8_t> out(level.size());
    for (size_t c = 0; c < level.size(); c++) {
      out[c] = uint8_t(std::clamp<long>(std::lround(level[c]), 0, 255));
    }
    return out;
  }

  bool keep_windows = false;
  // Takes the spectra from a survey sky instead when set
  mfrb::SurveySky* sky = nullptr;

  void send_period() {
    if (sky) {
      std::vector<std::vector<uint8_t>> spectra;
      for (uint32_t beam : sky->period(next_seq, spectra)) {
        h_.send(h_.beamformer.packet(beam, next_seq, spectra[beam]));
      }
      next_seq++;
      return;
    }
    std::vector<uint32_t> order(beams_);
    std::iota(order.begin(), order.end(), 0);
    std::shuffle(order.begin(), order.end(), rng_);
    for (uint32_t beam : order) h_.send(h_.beamformer.packet(beam, next_seq, spectrum(beam, next_seq)));
    next_seq++;
  }

  uint64_t newest() const {
    return h_.model.ingest().newest_valid() ? h_.model.ingest().newest() - 1 : 0;
  }

  // Clock, taking records as they complete and polling the model and registers
  void step(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; i++) {
      h_.tick();
      pump();

      // Decide every poll before the first register read moves the clock on
      uint64_t cycle = h_.cycle();
      if (cycle % 128 == 0) poll_model();
      if (cycle % kBlockPoll == 0) sample_blocks();
      if (watch_status && cycle % kStatusPoll == 0) sample_status();
    }
  }

  void poll_model() {
    chain.poll(h_.model.frontend().rings(), h_.model.banks());
    if (chain.errors() && !chain_error_reported_) {
      h_.check(false, "search model: %s", chain.first_error().c_str());
      chain_error_reported_ = true;
    }
  }

  void sample_blocks() {
    uint32_t blocks = h_.read(MFRB_CNT_BLOCKS);
    samples.push_back({h_.cycle(), blocks, h_.mem.read_beats(), h_.mem.read_bursts(),
                       h_.mem.write_beats()});
  }

  void sample_status() {
    uint32_t status = h_.read(MFRB_STATUS);
    status_samples++;
    front_end_busy += !(status & MFRB_STATUS_FRONT_END_IDLE);
    search_busy += !(status & MFRB_STATUS_SEARCH_IDLE);
    memory_busy += !(status & MFRB_STATUS_MM_IDLE);
  }

  void pump() {
    for (uint8_t kind : {Record::kCandidate, Record::kTrigger, Record::kCutout}) {
      auto& queue = h_.sink.received(kind);
      while (!queue.empty()) {
        arrivals.push_back({queue.front(), h_.cycle(), newest()});
        queue.pop_front();
      }
    }
  }

  uint64_t completed_blocks() const { return samples.empty() ? 0 : samples.back().blocks; }

  // Feed as fast as the block takes spectra, with the input at most `lead`
  // periods of blocks ahead of the blocks completed
  void feed_fast(uint64_t periods, uint64_t lead) {
    uint64_t lead_blocks = std::max<uint64_t>(1, lead * beams_ * 7 / 128);
    for (uint64_t p = 0; p < periods; p++) {
      if (!boundary()) return;
      while (h_.stream.queued() > beams_ ||
             chain.blocks().size() > completed_blocks() + lead_blocks) {
        step(16);
      }
      send_period();
      report_progress();
      report_windows();
    }
  }

  // Feed one period every `pace` cycles, all beams back to back at its start,
  // and hold the input when a `lead` other than 0 is reached
  void feed_paced(uint64_t periods, uint64_t pace, uint64_t lead = 0) {
    uint64_t lead_blocks = std::max<uint64_t>(1, lead * beams_ * 7 / 128);
    for (uint64_t p = 0; p < periods; p++) {
      if (!boundary()) return;
      while (lead && chain.blocks().size() > completed_blocks() + lead_blocks) {
        step(16);
        held_periods++;
      }
      uint64_t begin = h_.cycle();
      send_period();
      uint64_t due = due_blocks(next_seq);
      if (due > completed_blocks()) lag_blocks = std::max(lag_blocks, due - completed_blocks());
      // Step one cycle at a time, because register polls inside a step add cycles
      while (h_.cycle() - begin < pace) step(1);
      report_progress();
    }
  }

  // Blocks over every beam and pass that end at or before full-rate sample n
  uint64_t due_blocks(uint64_t n) const {
    uint64_t due = 0;
    for (uint32_t pass = 0; pass < 3; pass++) {
      uint64_t span = uint64_t(kBlock) << pass;
      uint64_t first = epoch / span;
      if (n / span > first) due += (n / span - first) * beams_;
    }
    return due;
  }

  // First sample at which the completed blocks reach `blocks`, null before then
  const BlockSample* completion(uint64_t blocks) const {
    auto it = std::lower_bound(samples.begin(), samples.end(), blocks,
                               [](const BlockSample& s, uint64_t b) { return s.blocks < b; });
    return it == samples.end() ? nullptr : &*it;
  }

  int64_t completion_cycle(uint64_t blocks) const {
    const BlockSample* at = completion(blocks);
    return at ? int64_t(at->cycle) : -1;
  }

  // Print each side-by-side window as soon as its last period completes, so
  // that a run stopped early still leaves its figures
  void report_windows() {
    while (window_periods && window_next + window_periods <= next_seq) {
      const BlockSample* begin = completion(due_blocks(window_next));
      const BlockSample* end = completion(due_blocks(window_next + window_periods));
      if (!begin || !end) return;
      double work = double(end->cycle - begin->cycle) / double(window_periods);
      double beats = double(end->read_beats - begin->read_beats + end->write_beats -
                            begin->write_beats);
      double rate = beats * kBeatBytes / double(window_periods) / kPeriodSeconds / 1e9;
      uint64_t bursts = end->read_bursts - begin->read_bursts;
      double burst = bursts ? double(end->read_beats - begin->read_beats) / double(bursts) : 0.0;
      h_.progress("window of %llu periods from sample %llu: %.0f cycles a period, %.2f GB/s at "
                  "the real rate, mean read burst %.2f beats",
                  (unsigned long long)window_periods, (unsigned long long)window_next, work, rate,
                  burst);
      window_next += window_periods;
    }
  }

  uint64_t window_next = 0;
  uint64_t window_periods = 0;

  Stretch mark() const {
    Stretch s;
    s.first_period = next_seq;
    s.cycles = h_.cycle();
    s.read_beats = h_.mem.read_beats();
    s.read_bursts = h_.mem.read_bursts();
    s.write_beats = h_.mem.write_beats();
    return s;
  }

  Stretch since(const Stretch& start) const {
    Stretch s = mark();
    s.periods = s.first_period - start.first_period;
    s.first_period = start.first_period;
    s.cycles -= start.cycles;
    s.read_beats -= start.read_beats;
    s.read_bursts -= start.read_bursts;
    s.write_beats -= start.write_beats;
    return s;
  }

  // Traffic per sample period, as it would flow at the real rate
  void report_traffic(const Stretch& s) {
    double periods = double(std::max<uint64_t>(1, s.periods));
    double bytes = double(s.read_beats + s.write_beats) * kBeatBytes;
    double rate = bytes / periods / kPeriodSeconds / 1e9;
    double burst = s.read_bursts ? double(s.read_beats) / double(s.read_bursts) : 0.0;
    h_.progress("memory traffic over %llu periods: %.1f read and %.1f written beats a period, "
                "%.2f GB/s at the real rate (limit %.0f), mean read burst %.2f beats (floor %.0f)",
                (unsigned long long)s.periods, double(s.read_beats) / periods,
                double(s.write_beats) / periods, rate, kTrafficLimit, burst, kBurstFloor);
    h_.check(s.read_bursts > 0, "no read burst in the measured periods");
    h_.check(rate < kTrafficLimit, "memory traffic %.2f GB/s at or above %.0f", rate,
             kTrafficLimit);
    h_.check(burst >= kBurstFloor, "mean read burst %.2f beats below %.0f", burst, kBurstFloor);
  }

  // Wait for every due block, record and cut-out
  void settle() {
    h_.progress("waiting for the search to go idle");
    uint64_t start = h_.cycle();
    while (!h_.stream.idle() && h_.cycle() - start < 8000000) step(64);
    const uint32_t idle = MFRB_STATUS_FRONT_END_IDLE | MFRB_STATUS_SEARCH_IDLE |
                          MFRB_STATUS_MM_IDLE;
    uint64_t shown = start;
    while ((h_.read(MFRB_STATUS) & idle) != idle) {
      if (h_.cycle() - start > 16000000) {
        h_.check(false, "search not idle after %llu cycles", (unsigned long long)(h_.cycle() - start));
        break;
      }
      step(256);
      if (h_.cycle() - shown >= 500000) {
        shown = h_.cycle();
        h_.progress("%llu of %zu model blocks done", (unsigned long long)completed_blocks(),
                    chain.blocks().size());
      }
    }
    poll_model();
    h_.sink.ready_percent = 100;
    uint64_t quiet_from = h_.cycle();
    size_t seen = arrivals.size();
    while (h_.cycle() - quiet_from < 20000) {
      step(500);
      if (arrivals.size() != seen) {
        seen = arrivals.size();
        quiet_from = h_.cycle();
      }
      if (count(Record::kCutout) == chain.completions() && h_.cycle() - quiet_from > 4000) break;
    }
    poll_model();
    h_.progress("search idle after %llu cycles, %zu records taken",
                (unsigned long long)(h_.cycle() - start), arrivals.size());
  }

  size_t count(uint8_t kind) const {
    size_t n = 0;
    for (const Arrival& a : arrivals) n += a.record.kind() == kind;
    return n;
  }

  // Compare every record with the model, per beam and kind in order
  void compare() {
    size_t compared = 0;
    for (uint32_t beam = 0; beam < beams_; beam++) {
      std::vector<Record> cands;
      for (size_t i = 0; i < chain.candidates(beam); i++) cands.push_back(chain.candidate(beam, i));
      std::vector<Record> trigs;
      for (size_t i = 0; i < chain.triggers(beam); i++) trigs.push_back(chain.trigger(beam, i));
      std::vector<Record> dones;
      for (const auto& cut : chain.backend().cutouts()) {
        if (cut.beam == beam) dones.push_back(mfrb::completion_record(cut, 0, channels_));
      }
      compared += match(Record::kCandidate, beam, cands);
      compared += match(Record::kTrigger, beam, trigs);
      compared += match(Record::kCutout, beam, dones);
    }
    uint32_t blocks = h_.read(MFRB_CNT_BLOCKS);
    h_.check(blocks == chain.blocks().size(), "CNT_BLOCKS %u, model %zu", blocks,
             chain.blocks().size());
    h_.progress("compared %zu records (%zu candidates, %zu triggers, %zu completions) and %u "
                "blocks with the model",
                compared, count(Record::kCandidate), count(Record::kTrigger),
                count(Record::kCutout), blocks);
  }

  static bool near(const Pulse& p, const Record& r) {
    int64_t offset = seq_diff(r.seq(), p.arrival);
    return r.beam() == p.beam && offset >= -32 && offset <= int64_t(p.width) + 96;
  }

  const Arrival* first_trigger(const Pulse& p) const {
    for (const Arrival& a : arrivals) {
      if (a.record.kind() == Record::kTrigger && near(p, a.record)) return &a;
    }
    return nullptr;
  }

  const Arrival* best_candidate(const Pulse& p) const {
    const Arrival* best = nullptr;
    for (const Arrival& a : arrivals) {
      if (a.record.kind() != Record::kCandidate || !near(p, a.record)) continue;
      if (!best || snr_of(a.record) > snr_of(best->record)) best = &a;
    }
    return best;
  }

  // Periods from each pulse's tail at the bottom of the band to its first trigger
  void report_latency(bool enforce, uint64_t pace) {
    uint64_t worst = 0;
    double total = 0;
    uint32_t measured = 0;
    uint32_t silent = 0;
    for (const Pulse& p : pulses) {
      const Arrival* trigger = first_trigger(p);
      if (!trigger) {
        silent++;
        continue;
      }
      int64_t latency = seq_diff(trigger->newest, p.tail());
      h_.progress("pulse beam %u arrival %llu width %u sweep %u S/N %.0f: trigger at S/N %.2f, "
                  "%lld periods after the tail (%lld cycles)",
                  p.beam, (unsigned long long)p.arrival, p.width, p.sweep, p.snr,
                  snr_of(trigger->record), (long long)latency, (long long)latency * int64_t(pace));
      worst = std::max<uint64_t>(worst, uint64_t(std::max<int64_t>(latency, 0)));
      total += double(latency);
      measured++;
      if (enforce) {
        h_.check(latency <= int64_t(kLatencyLimit), "trigger %lld periods after the tail",
                 (long long)latency);
      }
    }
    h_.progress("trigger latency: mean %.1f, worst %llu periods over %u pulses, %u pulses without "
                "a trigger (limit %u)",
                measured ? total / measured : 0.0, (unsigned long long)worst, measured, silent,
                kLatencyLimit);
  }

  void report_progress() {
    if (next_seq % progress_every != 0) return;
    size_t equal = compare_so_far();

    // Measure the simulation rate since the last report, in wall-clock and CPU time
    auto now = std::chrono::steady_clock::now();
    double seconds = std::chrono::duration<double>(now - rate_time_).count();
    double cpu = double(std::clock()) / CLOCKS_PER_SEC;
    double cycles = double(h_.cycle() - rate_cycle_);
    double wall_rate = seconds > 0 ? cycles / seconds : 0.0;
    double cpu_rate = cpu > rate_cpu_ ? cycles / (cpu - rate_cpu_) : 0.0;
    rate_time_ = now;
    rate_cycle_ = h_.cycle();
    rate_cpu_ = cpu;
    h_.progress("sample %llu sent, %zu model blocks, %llu blocks done, %zu records taken, %zu "
                "equal to the model so far, %.0f cycles a second (%.0f a CPU second)",
                (unsigned long long)next_seq, chain.blocks().size(),
                (unsigned long long)completed_blocks(), arrivals.size(), equal, wall_rate,
                cpu_rate);
  }

  // Compare the records that both sides have produced, so that a run stopped
  // at its time limit still shows how far the RTL followed the model
  size_t compare_so_far() {
    size_t equal = 0;
    for (uint32_t beam = 0; beam < beams_; beam++) {
      for (uint8_t kind : {Record::kCandidate, Record::kTrigger}) {
        size_t modeled = kind == Record::kCandidate ? chain.candidates(beam) : chain.triggers(beam);
        size_t k = 0;
        for (const Arrival& a : arrivals) {
          if (a.record.kind() != kind || a.record.beam() != beam) continue;
          if (k >= modeled) break;
          Record want = kind == Record::kCandidate ? chain.candidate(beam, k) : chain.trigger(beam, k);
          if (!same(kind, want, a.record)) {
            if (!early_mismatch_reported_) {
              h_.check(false, "beam %u kind %u record %zu at cycle %llu: got %s, model %s", beam,
                       kind, k, (unsigned long long)a.cycle, words_text(a.record).c_str(),
                       words_text(want).c_str());
              early_mismatch_reported_ = true;
            }
            break;
          }
          equal++;
          k++;
        }
      }
    }
    return equal;
  }

  uint64_t progress_every = 64;
  bool watch_status = false;
  uint64_t lag_blocks = 0;
  uint64_t held_periods = 0;

  // Write a checkpoint at every boundary of checkpoint_every periods after
  // first, and resume from one, with the test's own state in test_state
  void setup_checkpoints(const std::vector<uint64_t>& plan, uint64_t first,
                         TopHarness::BenchState test_state) {
    plan_ = plan;
    checkpoint_first_ = first;
    test_state_ = std::move(test_state);
    checkpoint_path_ = text_option("checkpoint=");
    resume_path_ = text_option("resume=");
    checkpoint_every_ = std::max<uint64_t>(1, option("checkpoint_every=", kWindow));
    stop_after_ = option("stop_after=", 0);
    if (!checkpoint_path_.empty()) {
      h_.progress("checkpoint to %s every %llu periods from sample %llu, stop after %llu (0 for "
                  "none)",
                  checkpoint_path_.c_str(), (unsigned long long)checkpoint_every_,
                  (unsigned long long)first, (unsigned long long)stop_after_);
    }
  }

  // Take the whole run from the checkpoint given by +resume, if there is one
  bool resume() {
    if (resume_path_.empty()) return false;
    bool plan_equal = true;
    TopHarness::BenchState state = [&](StateFile& file) {
      std::vector<uint64_t> plan = plan_;
      transfer(file, plan);
      plan_equal = plan == plan_;
      transfer_all(file, *this);
      if (test_state_) test_state_(file);
    };
    bool restored = h_.restore_checkpoint(resume_path_, state);
    if (restored && !plan_equal) {
      h_.check(false, "checkpoint %s was written with other test options", resume_path_.c_str());
    }
    if (!restored || !plan_equal) {
      std::printf("FAIL %s (cannot resume)\n", h_.test().c_str());
      std::fflush(stdout);
      std::exit(1);
    }
    resumed_at_ = next_seq;
    rate_time_ = std::chrono::steady_clock::now();
    rate_cycle_ = h_.cycle();
    rate_cpu_ = double(std::clock()) / CLOCKS_PER_SEC;
    h_.progress("resumed at sample %llu", (unsigned long long)next_seq);
    return true;
  }

  // End a run that has written its last checkpoint, without the final checks
  void stop_if_done() {
    if (!stopped_) return;
    h_.progress("stopped at sample %llu after %llu checkpoints, resume with +resume=%s",
                (unsigned long long)next_seq, (unsigned long long)checkpoints_written_,
                checkpoint_path_.c_str());
    std::printf("INCOMPLETE %s (stopped at a checkpoint)\n", h_.test().c_str());
    std::fflush(stdout);
    std::exit(h_.errors() == 0 ? 3 : 1);
  }

  void checkpoint(StateFile& file) {
    transfer_all(file, chain, pulses, arrivals, samples, epoch, next_seq, status_samples,
                 front_end_busy, search_busy, memory_busy, keep_windows, window_next,
                 window_periods, progress_every, watch_status, lag_blocks, held_periods, rng_,
                 noise_, chain_error_reported_, early_mismatch_reported_);
  }

  // Records and memory pages for a byte-wise comparison of two runs
  void dump(const std::string& path) {
    std::ofstream out(path, std::ios::binary | std::ios::trunc);
    for (const Arrival& a : arrivals) {
      uint64_t head[3] = {a.cycle, a.newest, a.record.words.size()};
      out.write(reinterpret_cast<const char*>(head), sizeof head);
      out.write(reinterpret_cast<const char*>(a.record.words.data()),
                std::streamsize(a.record.words.size() * sizeof(uint64_t)));
    }
    h_.mem.write_image(out);
    h_.check(bool(out), "cannot write %s", path.c_str());
    h_.progress("%zu records and the memory image written to %s", arrivals.size(), path.c_str());
  }

 private:
  // Write a checkpoint when the input has reached a boundary, and say whether the run goes on
  bool boundary() {
    if (stopped_) return false;
    if (checkpoint_path_.empty() || next_seq == resumed_at_ || next_seq <= checkpoint_first_ ||
        (next_seq - checkpoint_first_) % checkpoint_every_ != 0) {
      return true;
    }
    TopHarness::BenchState state = [&](StateFile& file) {
      transfer(file, plan_);
      transfer_all(file, *this);
      if (test_state_) test_state_(file);
    };
    if (!h_.save_checkpoint(checkpoint_path_, state)) return true;
    checkpoints_written_++;
    stopped_ = stop_after_ && checkpoints_written_ >= stop_after_;
    return !stopped_;
  }

  std::vector<uint64_t> plan_;
  TopHarness::BenchState test_state_;
  std::string checkpoint_path_;
  std::string resume_path_;
  uint64_t checkpoint_first_ = 0;
  uint64_t checkpoint_every_ = kWindow;
  uint64_t stop_after_ = 0;
  uint64_t checkpoints_written_ = 0;
  uint64_t resumed_at_ = UINT64_MAX;
  bool stopped_ = false;

  bool same(uint8_t kind, Record want, const Record& got) const {
    if (want.words.size() != got.words.size() || want.words.size() < 2) return false;
    const uint64_t trigger_slot = uint64_t(0xFF) << 16;
    const uint64_t done_slot = uint64_t(0xFF) << 48;
    if (kind == Record::kTrigger && (want.words[1] >> 24 & 1) && (got.words[1] >> 24 & 1)) {
      want.words[1] = (want.words[1] & ~trigger_slot) | (got.words[1] & trigger_slot);
    }
    if (kind == Record::kCutout) {
      want.words[1] = (want.words[1] & ~done_slot) | (got.words[1] & done_slot);
    }
    return want.words == got.words;
  }

  // Records of one beam and kind must equal the model's, one for one
  size_t match(uint8_t kind, uint32_t beam, const std::vector<Record>& want) {
    std::vector<const Arrival*> got;
    for (const Arrival& a : arrivals) {
      if (a.record.kind() == kind && a.record.beam() == beam) got.push_back(&a);
    }
    size_t n = std::min(got.size(), want.size());
    for (size_t k = 0; k < n; k++) {
      if (same(kind, want[k], got[k]->record)) continue;
      h_.check(false, "beam %u kind %u record %zu at cycle %llu: got %s, model %s", beam, kind, k,
               (unsigned long long)got[k]->cycle, words_text(got[k]->record).c_str(),
               words_text(want[k]).c_str());
      return k;
    }
    h_.check(got.size() == want.size(), "beam %u kind %u: %zu records, model %zu", beam, kind,
             got.size(), want.size());
    return n;
  }

  TopHarness& h_;
  uint32_t beams_;
  uint32_t channels_;
  std::mt19937_64 rng_;
  std::normal_distribution<double> noise_;
  bool chain_error_reported_ = false;
  bool early_mismatch_reported_ = false;
  std::chrono::steady_clock::time_point rate_time_ = std::chrono::steady_clock::now();
  uint64_t rate_cycle_ = 0;
  double rate_cpu_ = 0;
};

void start(TopHarness& h, AcceptBench& bench, uint64_t total_periods, uint64_t cycles_each) {
  h.watchdog_cycles = std::max<uint64_t>(h.watchdog_cycles,
                                         option("cycles=", total_periods * cycles_each + 40000000));
  h.stream.valid_gap_percent = 0;
  h.stream.packet_gap_max = 0;
  bench.configure();
  bench.next_seq = bench.epoch;
}

// Spectra offered as fast as the block takes them. Period n is complete when
// CNT_BLOCKS reaches the blocks of every beam and pass that end by sample n.
void test_throughput(TopHarness& h) {
  AcceptBench bench(h);
  const mfrb::Sizes& sizes = h.model.sizes();
  uint64_t warm = option("warmup=", uint64_t(sizes.num_delays) * 4);
  uint64_t window = option("window=", kWindow);
  uint64_t windows = option("windows=", 4);
  uint64_t lead = option("lead=", 512);
  uint64_t periods = warm + window * windows;
  uint64_t aligned = bench.epoch + warm;
  uint64_t last = bench.epoch + periods;
  bench.setup_checkpoints({warm, window, windows, lead}, aligned, nullptr);
  if (!bench.resume()) {
    start(h, bench, periods, 20000);
    bench.place_pulses(bench.epoch + std::min<uint64_t>(warm, 600), last, 400);
    h.progress("%u beams, warm-up %llu periods, %llu windows of %llu periods, lead %llu periods, "
               "%zu pulses",
               sizes.num_beams, (unsigned long long)warm, (unsigned long long)windows,
               (unsigned long long)window, (unsigned long long)lead, bench.pulses.size());
    bench.window_next = aligned;
    bench.window_periods = window;
  }

  bench.feed_fast(last - bench.next_seq, lead);
  bench.stop_if_done();
  bench.settle();
  bench.sample_blocks();
  bench.report_windows();

  // Cycles of work per period over every window of `window` periods
  double worst = 0;
  double best = 1e30;
  double sum = 0;
  uint64_t count = 0;
  for (uint64_t n = aligned; n + window <= last; n += 128) {
    int64_t begin = bench.completion_cycle(bench.due_blocks(n));
    int64_t end = bench.completion_cycle(bench.due_blocks(n + window));
    if (begin < 0 || end < 0) continue;
    double work = double(end - begin) / double(window);
    worst = std::max(worst, work);
    best = std::min(best, work);
    sum += work;
    count++;
  }
  h.check(count > 0, "no window of %llu periods completed after the warm-up",
          (unsigned long long)window);
  if (count) {
    h.progress("work per period over %llu windows of %llu periods: worst %.0f, mean %.0f, best "
               "%.0f cycles (limit %u)",
               (unsigned long long)count, (unsigned long long)window, worst, sum / count, best,
               kWorkLimit);
    h.check(worst <= kWorkLimit, "work per period %.0f cycles above %u", worst, kWorkLimit);
  }
  h.check(window == kWindow, "window of %llu periods, not %u", (unsigned long long)window,
          kWindow);

  // Traffic between the completions of the first and the last measured period,
  // because the input runs ahead of the work here
  const BlockSample* begin = bench.completion(bench.due_blocks(aligned));
  const BlockSample* end = bench.completion(bench.due_blocks(last));
  h.check(begin && end, "measured periods did not complete");
  if (begin && end) {
    Stretch measured;
    measured.periods = last - aligned;
    measured.cycles = end->cycle - begin->cycle;
    measured.read_beats = end->read_beats - begin->read_beats;
    measured.read_bursts = end->read_bursts - begin->read_bursts;
    measured.write_beats = end->write_beats - begin->write_beats;
    bench.report_traffic(measured);
  }
  h.progress("input held for %u cycles", h.read(MFRB_CNT_IN_STALL));
  bench.compare();
  std::string dump = text_option("dump=");
  if (!dump.empty()) bench.dump(dump);
}

// Spectra at the real rate, with the stages sampled through STATUS
void test_realtime(TopHarness& h) {
  AcceptBench bench(h);
  const mfrb::Sizes& sizes = h.model.sizes();
  uint64_t pace = option("pace=", kPeriodCycles);
  uint64_t warm = option("warmup=", 64);
  uint64_t periods = option("periods=", 4096);
  uint64_t measured_from = bench.epoch + warm;
  Stretch from;
  bench.setup_checkpoints({pace, warm, periods}, measured_from,
                          [&](StateFile& file) { transfer(file, from); });
  if (!bench.resume()) {
    start(h, bench, warm + periods, pace);
    bench.progress_every = pace >= kPeriodCycles ? 8 : 64;
    bench.place_pulses(measured_from, measured_from + periods, 400);
    h.progress("%u beams, %llu periods at %llu cycles after a warm-up of %llu, %zu pulses",
               sizes.num_beams, (unsigned long long)periods, (unsigned long long)pace,
               (unsigned long long)warm, bench.pulses.size());

    bench.feed_paced(warm, pace);
    h.write(MFRB_IN_FIFO_HWM, 0);
    h.write(MFRB_CNT_IN_STALL, 0);
    bench.watch_status = true;
    bench.lag_blocks = 0;
    from = bench.mark();
  }
  bench.feed_paced(measured_from + periods - bench.next_seq, pace);
  bench.stop_if_done();
  Stretch measured = bench.since(from);
  bench.watch_status = false;
  uint32_t hwm = h.read(MFRB_IN_FIFO_HWM);
  uint32_t stalls = h.read(MFRB_CNT_IN_STALL);

  double per_period = double(pace) / double(std::max<uint64_t>(1, bench.status_samples));
  h.progress("busy cycles a period from %llu STATUS samples: front end %.0f, search %.0f, memory "
             "manager %.0f",
             (unsigned long long)bench.status_samples, bench.front_end_busy * per_period,
             bench.search_busy * per_period, bench.memory_busy * per_period);
  h.progress("input FIFO high-water mark %u of %u entries, %u held cycles, largest backlog %llu "
             "blocks",
             hwm, sizes.in_fifo_depth, stalls, (unsigned long long)bench.lag_blocks);
  h.check(stalls == 0, "input held for %u cycles at the real rate", stalls);
  h.check(hwm < sizes.in_fifo_depth, "input FIFO reached %u of %u", hwm, sizes.in_fifo_depth);
  double cycles_rate = double(measured.read_beats + measured.write_beats) * kBeatBytes /
                       double(std::max<uint64_t>(1, measured.cycles)) * kClockHz / 1e9;
  h.progress("%.2f GB/s over %llu cycles at 600 MHz", cycles_rate,
             (unsigned long long)measured.cycles);
  bench.report_traffic(measured);

  bench.settle();
  bench.compare();
  bench.report_latency(pace >= kPeriodCycles, pace);
  std::string dump = text_option("dump=");
  if (!dump.empty()) bench.dump(dump);
}

// A gap of 1,000 samples in every beam, then input at the real rate. The passes
// are off, so the run ends once the ring writer has filled the gaps; the fills
// and the live spectra meet at the ring writer as they do with the search on.
void test_common_gap_realtime(TopHarness& h) {
  const mfrb::Sizes& sizes = h.model.sizes();
  const uint32_t beams = sizes.num_beams;
  const uint64_t periods = option("periods=", 8);
  const uint32_t level_limit = sizes.in_fifo_depth / 8;
  h.watchdog_cycles = std::max<uint64_t>(h.watchdog_cycles, (periods + 2) * kPeriodCycles + 8000000);
  h.stream.valid_gap_percent = 0;
  h.stream.packet_gap_max = 0;

  // Turn every pass off through bank 0
  h.write(MFRB_CONTROL, 0);
  h.write(MFRB_SH_PASS_EN, 0);
  h.search_reset();
  h.write(MFRB_CONTROL, MFRB_CONTROL_ENABLE);

  // Send one spectrum of every beam at 50,000 and 4,000 cycles later at 51,001
  h.progress("every beam at 50000, then at 51001 after 4,000 cycles");
  for (uint32_t beam = 0; beam < beams; beam++) h.send(h.beamformer.spectrum_packet(beam, 50000));
  h.run(4000);
  uint32_t worst_level = 0;
  uint32_t stalled = 0;
  for (uint64_t period = 0; period <= periods; period++) {
    uint64_t begin = h.cycle();
    for (uint32_t beam = 0; beam < beams; beam++) {
      h.send(h.beamformer.spectrum_packet(beam, 51001 + period));
    }
    // Read the FIFO in the last six cycles of the period
    h.run(kPeriodCycles - (h.cycle() - begin) - 6);
    uint32_t level = h.read(MFRB_IN_FIFO_LEVEL);
    stalled = h.read(MFRB_CNT_IN_STALL);
    uint32_t hwm = h.read(MFRB_IN_FIFO_HWM);
    worst_level = std::max(worst_level, level);
    h.progress("period %llu: IN_FIFO_LEVEL %u at its end, CNT_IN_STALL %u, IN_FIFO_HWM %u",
               (unsigned long long)period, level, stalled, hwm);
  }

  // Check the FIFO and the missing-sample counts
  h.check(stalled == 0, "input held for %u cycles at the real rate", stalled);
  h.check(worst_level <= level_limit, "IN_FIFO_LEVEL reached %u at the end of a period, limit %u",
          worst_level, level_limit);
  h.progress("waiting for the gap fills");
  h.wait_front_end_idle(8000000);
  uint32_t gaps = h.read(MFRB_CNT_GAP_SAMPLES);
  uint32_t lags = h.read(MFRB_CNT_LAG_SAMPLES);
  h.progress("CNT_GAP_SAMPLES %u, CNT_LAG_SAMPLES %u", gaps, lags);
  h.check(gaps + lags == 1000 * beams, "%u gap and lag samples, %u missing", gaps + lags,
          1000 * beams);
}

// Cycles from the last beat of each live spectrum to the pass-0 ring write of
// its sample, and the ring beats of missing samples
class LiveWait {
 public:
  explicit LiveWait(TopHarness& h) : h_(h) {
    const mfrb::Sizes& sizes = h_.model.sizes();
    for (unsigned pass = 0; pass < mfrb::kNumPasses; pass++) {
      fill_beats_[pass].assign(sizes.num_beams, 0);
    }
    h_.on_edge = [this](const EdgeSample& edge) { observe(edge); };
  }
  ~LiveWait() { h_.on_edge = nullptr; }

  // A decimated sample counts as live when any of its inputs is
  void send(uint32_t beam, uint64_t seq) {
    const mfrb::Sizes& sizes = h_.model.sizes();
    h_.send(h_.beamformer.spectrum_packet(beam, seq));
    sent_.push_back({beam, seq});
    for (unsigned pass = 0; pass < mfrb::kNumPasses; pass++) {
      live_.insert(slot_key(pass, beam, (seq >> pass) & (sizes.ring_depth(pass) - 1)));
    }
  }

  uint64_t longest = 0;
  uint32_t longest_beam = 0;
  uint64_t longest_seq = 0;
  uint64_t longest_taken = 0;
  size_t waiting() const { return pending_.size(); }

  // Fill beats of each pass and beam since the last call, as "beam:beats"
  std::string take_fills() {
    std::string text;
    char item[32];
    for (unsigned pass = 0; pass < mfrb::kNumPasses; pass++) {
      std::snprintf(item, sizeof item, "%spass %u", pass ? ", " : "", pass);
      text += item;
      size_t length = text.size();
      for (size_t beam = 0; beam < fill_beats_[pass].size(); beam++) {
        uint64_t& beats = fill_beats_[pass][beam];
        if (beats == 0) continue;
        std::snprintf(item, sizeof item, " %zu:%llu", beam, (unsigned long long)beats);
        text += item;
        beats = 0;
      }
      if (text.size() == length) text += " none";
    }
    return text;
  }

 private:
  struct Taken {
    uint64_t edge;
    uint32_t beam;
    uint64_t seq;
  };

  static uint64_t slot_key(unsigned pass, uint64_t beam, uint64_t slot) {
    return uint64_t(pass) << 56 | beam << 32 | slot;
  }

  void observe(const EdgeSample& edge) {
    const mfrb::Sizes& sizes = h_.model.sizes();
    if (edge.s_tvalid && edge.s_tready && edge.s_tlast && !sent_.empty()) {
      auto [beam, seq] = sent_.front();
      sent_.pop_front();
      uint64_t depth = sizes.ring_depth(0);
      uint64_t slot = beam * depth + (seq & (depth - 1));
      pending_[h_.ring_bases()[0] + slot * sizes.num_channels] = {edge.edge, beam, seq};
    }
    if (!(edge.req.awvalid && edge.rsp.awready)) return;

    for (uint32_t beat = 0; beat <= edge.req.awlen; beat++) {
      uint64_t addr = edge.req.awaddr + uint64_t(beat) * AxiMem::kBeatBytes;

      // Count a ring beat of no live sample as a fill beat
      for (unsigned pass = 0; pass < mfrb::kNumPasses; pass++) {
        uint64_t base = h_.ring_bases()[pass];
        uint64_t span = uint64_t(sizes.ring_depth(pass)) * sizes.num_channels;
        if (addr < base || addr >= base + span * sizes.num_beams) continue;
        uint64_t beam = (addr - base) / span;
        uint64_t slot = (addr - base) % span / sizes.num_channels;
        if (!live_.count(slot_key(pass, beam, slot))) fill_beats_[pass][beam]++;
      }

      // Time the first pass-0 beat of a live spectrum
      auto found = pending_.find(addr);
      if (found == pending_.end()) continue;
      uint64_t wait = edge.edge - found->second.edge;
      if (wait > longest) {
        longest = wait;
        longest_beam = found->second.beam;
        longest_seq = found->second.seq;
        longest_taken = found->second.edge;
      }
      pending_.erase(found);
    }
  }

  TopHarness& h_;
  std::deque<std::pair<uint32_t, uint64_t>> sent_;
  std::unordered_map<uint64_t, Taken> pending_;
  std::unordered_set<uint64_t> live_;
  std::vector<uint64_t> fill_beats_[mfrb::kNumPasses];
};

// Every beam loses samples 50,001 to 51,000, then 51,004 to 51,007 and 51,012
// to 51,015 while its fill is still being written. The second stretch becomes
// the pending gap of each beam and pass, and the third waits for the beam's
// fill, one beam after another. The passes are off, so the fills have the
// memory to themselves.
void gap_wait_beams(TopHarness& h, uint64_t default_pace, uint64_t default_periods,
                    uint32_t hwm_limit) {
  const mfrb::Sizes& sizes = h.model.sizes();
  const uint64_t pace = option("pace=", default_pace);
  const uint32_t beams = sizes.num_beams;
  const uint64_t periods = option("periods=", default_periods);
  const uint64_t first = 51001;
  const uint64_t outage = 1000;
  const uint64_t stretch = 4;
  const uint64_t second = 51004;
  const uint64_t third = 51012;
  h.watchdog_cycles = std::max<uint64_t>(h.watchdog_cycles, (periods + 2) * pace + 8000000);
  h.stream.valid_gap_percent = 0;
  h.stream.packet_gap_max = 0;

  // Turn every pass off through bank 0
  h.write(MFRB_CONTROL, 0);
  h.write(MFRB_SH_PASS_EN, 0);
  h.search_reset();
  h.write(MFRB_CONTROL, MFRB_CONTROL_ENABLE);

  // Start every beam at 50,000 and resume at 51,001 after 4,000 cycles
  LiveWait wait(h);
  h.progress("%u beams at 50000, at 51001 after 4,000 cycles, then one period every %llu cycles "
             "with 51004 to 51007 and 51012 to 51015 missing",
             beams, (unsigned long long)pace);
  for (uint32_t beam = 0; beam < beams; beam++) wait.send(beam, first - outage - 1);
  h.run(4000);

  // Send the periods, silent where a stretch is missing
  uint32_t worst_level = 0;
  uint32_t stalled = 0;
  uint32_t hwm = 0;
  uint64_t last_sent = 0;
  for (uint64_t period = 0; period < periods; period++) {
    uint64_t begin = h.cycle();
    uint64_t seq = first + period;
    bool missing =
        (seq >= second && seq < second + stretch) || (seq >= third && seq < third + stretch);
    if (!missing) {
      for (uint32_t beam = 0; beam < beams; beam++) wait.send(beam, seq);
      last_sent = seq;
    }

    // Read the FIFO in the last six cycles of the period
    uint64_t spent = h.cycle() - begin;
    if (pace > spent + 6) h.run(pace - spent - 6);
    uint32_t level = h.read(MFRB_IN_FIFO_LEVEL);
    stalled = h.read(MFRB_CNT_IN_STALL);
    hwm = h.read(MFRB_IN_FIFO_HWM);
    worst_level = std::max(worst_level, level);
    h.progress("period %llu, sample %llu%s: IN_FIFO_LEVEL %u, CNT_IN_STALL %u, IN_FIFO_HWM %u, "
               "%zu packets queued, fill beats by beam: %s",
               (unsigned long long)period, (unsigned long long)seq, missing ? " missing" : "",
               level, stalled, hwm, h.stream.queued(), wait.take_fills().c_str());
  }

  // Check the FIFO while the spectra came at the pace
  h.progress("input FIFO high-water mark %u of %u entries, highest level at a period end %u, "
             "%u held cycles", hwm, sizes.in_fifo_depth, worst_level, stalled);
  h.check(stalled == 0, "input held for %u cycles by a full FIFO", stalled);
  h.check(hwm <= hwm_limit, "IN_FIFO_HWM reached %u of %u, limit %u", hwm, sizes.in_fifo_depth,
          hwm_limit);

  // Wait for the fills and every live write
  h.progress("waiting for the gap fills");
  h.wait_front_end_idle(8000000);
  h.wait_for([&] { return wait.waiting() == 0; }, 400000, "the ring writes of every spectrum");
  h.progress("longest wait of a live spectrum %llu cycles (%.2f periods), beam %u sample %llu, "
             "taken at cycle %llu", (unsigned long long)wait.longest,
             double(wait.longest) / double(pace), wait.longest_beam,
             (unsigned long long)wait.longest_seq, (unsigned long long)wait.longest_taken);
  uint32_t gaps = h.read(MFRB_CNT_GAP_SAMPLES);
  uint32_t lags = h.read(MFRB_CNT_LAG_SAMPLES);

  // Count a stretch once a spectrum after it has arrived
  uint64_t missing_samples = outage * beams;
  for (uint64_t start : {second, third}) {
    if (start + stretch <= last_sent) missing_samples += stretch * beams;
  }
  h.progress("CNT_GAP_SAMPLES %u, CNT_LAG_SAMPLES %u", gaps, lags);
  h.check(gaps + lags == missing_samples, "%u gap and lag samples, %llu missing", gaps + lags,
          (unsigned long long)missing_samples);
}

// A period of 300 cycles gives the live spectra of the small build the same
// share of the write bandwidth as 32 beams at the real rate, so the fills are
// as far along when the third stretch ends. One wait for a beam's fill of
// 1,792 single-beat samples and a period back to back come to about 250
// entries at this pace, just below half the depth.
void test_gap_wait_beams(TopHarness& h) {
  gap_wait_beams(h, 300, 40, h.model.sizes().in_fifo_depth / 2);
}

// One wait and one period of input back to back need about 3,700 entries
void test_gap_wait_realtime(TopHarness& h) { gap_wait_beams(h, kPeriodCycles, 28, 3700); }

// Four beams at full size: pulses in every pass, the reported S/N against the
// ideal matched filter, and trigger latencies
void test_full_search(TopHarness& h) {
  AcceptBench bench(h);
  const mfrb::Sizes& sizes = h.model.sizes();
  uint64_t pace = option("pace=", 2400);
  uint64_t lead = option("lead=", 256);
  start(h, bench, 6000, pace);
  bench.keep_windows = true;
  bench.place_by_pass({0, 0, 1, 2}, 12, 100);
  // Run on until every pass-2 cluster has closed
  uint64_t end = bench.epoch;
  for (const Pulse& p : bench.pulses) end = std::max(end, p.tail() + 2500);
  h.progress("%u beams, %zu pulses with S/N 12 to 100 in passes 0, 0, 1 and 2, %llu periods at "
             "%llu cycles",
             sizes.num_beams, bench.pulses.size(), (unsigned long long)(end - bench.epoch),
             (unsigned long long)pace);
  for (const Pulse& p : bench.pulses) {
    h.progress("pulse beam %u arrival %llu width %u sweep %u S/N %.1f", p.beam,
               (unsigned long long)p.arrival, p.width, p.sweep, p.snr);
  }

  bench.feed_paced(end - bench.epoch, pace, lead);
  h.progress("input held for %llu steps by the lead of %llu periods",
             (unsigned long long)bench.held_periods, (unsigned long long)lead);
  bench.settle();
  bench.compare();

  // Ideal S/N by brute-force dedispersion in NumPy
  std::string stem = std::filesystem::read_symlink("/proc/self/exe").parent_path().string() +
                     "/full_search_" + std::to_string(h.seed());
  {
    std::ofstream meta(stem + "_meta.csv");
    std::ofstream data(stem + "_data.bin", std::ios::binary);
    meta << "pulse,beam,sweep,width,window\n";
    for (size_t k = 0; k < bench.pulses.size(); k++) {
      const Pulse& p = bench.pulses[k];
      meta << k << "," << p.beam << "," << p.sweep << "," << p.width << ","
           << p.window_injected.size() / sizes.num_channels << "\n";
      data.write(reinterpret_cast<const char*>(p.window_injected.data()),
                 std::streamsize(p.window_injected.size()));
      data.write(reinterpret_cast<const char*>(p.window_free.data()),
                 std::streamsize(p.window_free.size()));
    }
  }
  std::string command = "python3 dv/ref/snr_ideal.py --channels " +
                        std::to_string(sizes.num_channels) + " " + stem + "_meta.csv " + stem +
                        "_data.bin";
  h.progress("running %s", command.c_str());
  std::vector<double> ideal(bench.pulses.size(), 0.0);
  size_t answered = 0;
  FILE* pipe = popen(command.c_str(), "r");
  if (pipe) {
    unsigned id = 0;
    double value = 0;
    while (std::fscanf(pipe, "%u %lf", &id, &value) == 2) {
      if (id < ideal.size()) {
        ideal[id] = value;
        answered++;
      }
    }
    h.check(pclose(pipe) == 0, "snr_ideal.py failed");
  }
  h.check(answered == bench.pulses.size(), "ideal S/N of %zu of %zu pulses", answered,
          bench.pulses.size());

  // Reported S/N against the ideal
  uint32_t good = 0;
  std::vector<std::string> misses;
  for (size_t k = 0; k < bench.pulses.size(); k++) {
    const Pulse& p = bench.pulses[k];
    const Arrival* best = bench.best_candidate(p);
    double reported = best ? snr_of(best->record) : 0.0;
    double ratio = ideal[k] > 0 ? reported / ideal[k] : 0.0;
    char line[200];
    std::snprintf(line, sizeof line,
                  "pulse %zu beam %u arrival %llu width %u sweep %u: ideal %.1f, reported %.2f "
                  "(%.2f) at trial %d",
                  k, p.beam, (unsigned long long)p.arrival, p.width, p.sweep, ideal[k], reported,
                  ratio, best ? int(field(best->record.words[1], 52, 12)) : -1);
    h.progress("%s", line);
    if (ratio >= 0.8) {
      good++;
    } else {
      misses.push_back(line);
    }
  }
  h.progress("misses (%zu):", misses.size());
  for (const std::string& miss : misses) std::printf("  %s\n", miss.c_str());
  double fraction = double(good) / double(std::max<size_t>(1, bench.pulses.size()));
  h.progress("fidelity: %u of %zu pulses at 80%% of the ideal S/N or above (%.1f%%, target 95%%)",
             good, bench.pulses.size(), 100.0 * fraction);
  h.check(fraction >= 0.95, "fidelity %.1f%% below 95%%", 100.0 * fraction);
  bench.report_latency(true, pace);
}

// Survey of dispersed pulses over four beams at full size. The RTL runs the
// periods that fit the time at hand, and the pulses it covered are scored.
void test_fidelity_full(TopHarness& h) {
  AcceptBench bench(h);
  const mfrb::Sizes& sizes = h.model.sizes();
  uint64_t pace = option("pace=", 2400);
  uint64_t lead = option("lead=", 256);
  uint32_t count = uint32_t(option("pulses=", 2000));

  // Same sky as the model-only run of the same seed, clear unless +dense=1
  mfrb::SurveySky sky(sizes, h.seed() * 53 + 7);
  sky.subbands = 16;
  sky.place_survey(bench.epoch, count, 12.0, 100.0, 64, option("dense=", 0) ? 0 : 0x800);
  uint64_t total = sky.last_tail() + 2500 - bench.epoch;
  uint64_t periods = std::min(total, option("periods=", total));
  start(h, bench, periods, pace);
  bench.sky = &sky;
  h.progress("%u beams, %zu pulses, %llu of %llu periods at %llu cycles", sizes.num_beams,
             sky.pulses().size(), (unsigned long long)periods, (unsigned long long)total,
             (unsigned long long)pace);

  bench.feed_paced(periods, pace, lead);
  bench.settle();
  bench.compare();

  // Pulses whose clusters have closed inside the run
  uint64_t fed = bench.epoch + periods;
  std::vector<const mfrb::SkyPulse*> covered;
  for (const mfrb::SkyPulse& p : sky.pulses()) {
    if (p.arrival + p.width - 1 + 2500 <= fed) covered.push_back(&p);
  }
  h.progress("%zu pulses lie inside the %llu periods run", covered.size(),
             (unsigned long long)periods);
  h.check(!covered.empty(), "no pulse lies inside the periods run");

  // Ideal S/N by brute-force dedispersion in NumPy
  std::string stem = std::filesystem::read_symlink("/proc/self/exe").parent_path().string() +
                     "/fidelity_full_" + std::to_string(h.seed());
  h.check(sky.write_ideal_input(stem), "could not write %s", stem.c_str());
  std::string command = "python3 dv/fidelity/fidelity_ideal.py --channels " +
                        std::to_string(sizes.num_channels) + " --beams " +
                        std::to_string(sizes.num_beams) + " " + stem;
  h.progress("running %s", command.c_str());
  std::vector<double> ideal(sky.pulses().size(), 0.0);
  std::vector<double> matched(sky.pulses().size(), 0.0);
  FILE* pipe = popen(command.c_str(), "r");
  if (pipe) {
    unsigned id = 0;
    double value = 0;
    double best_boxcar = 0;
    while (std::fscanf(pipe, "%u %lf %lf", &id, &value, &best_boxcar) == 3) {
      if (id < ideal.size()) {
        ideal[id] = value;
        matched[id] = best_boxcar;
      }
    }
    h.check(pclose(pipe) == 0, "fidelity_ideal.py failed");
  }

  // Best RTL candidate near each covered pulse against its ideal
  uint32_t good = 0;
  uint32_t good_matched = 0;
  std::vector<std::string> misses;
  for (const mfrb::SkyPulse* p : covered) {
    const Arrival* best = nullptr;
    for (const Arrival& a : bench.arrivals) {
      if (a.record.kind() != Record::kCandidate || a.record.beam() != p->beam) continue;
      int64_t offset = seq_diff(a.record.seq(), p->arrival);
      if (offset < -32 || offset > int64_t(p->width) + 96) continue;
      if (!best || snr_of(a.record) > snr_of(best->record)) best = &a;
    }
    double reported = best ? snr_of(best->record) : 0.0;
    double ratio = ideal[p->id] > 0 ? reported / ideal[p->id] : 0.0;
    double matched_ratio = matched[p->id] > 0 ? reported / matched[p->id] : 0.0;
    if (matched_ratio >= 0.8) good_matched++;
    char line[240];
    std::snprintf(line, sizeof line,
                  "pulse %u beam %u arrival %llu width %u sweep %.1f: ideal %.1f, reported %.2f "
                  "(%.2f, %.2f of the matched filter) at trial %d",
                  p->id, p->beam, (unsigned long long)p->arrival, p->width, p->sweep,
                  ideal[p->id], reported, ratio, matched_ratio,
                  best ? int(field(best->record.words[1], 52, 12)) : -1);
    h.progress("%s", line);
    if (ratio >= 0.8) {
      good++;
    } else {
      misses.push_back(line);
    }
  }
  h.progress("misses (%zu):", misses.size());
  for (const std::string& miss : misses) std::printf("  %s\n", miss.c_str());
  double fraction = double(good) / double(std::max<size_t>(1, covered.size()));
  h.progress("fidelity: %u of %zu covered pulses at 80%% of the ideal S/N or above (%.1f%%, "
             "target 95%%)",
             good, covered.size(), 100.0 * fraction);
  h.progress("fidelity: %u of %zu covered pulses at 80%% of the matched-filter S/N or above",
             good_matched, covered.size());
  h.check(fraction >= 0.95, "fidelity %.1f%% below 95%%", 100.0 * fraction);
}

}  // namespace

const std::vector<TestEntry>& accept_test_list() {
  static const std::vector<TestEntry> tests = {
      {"accept_throughput", "work per period with spectra offered as fast as taken",
       test_throughput},
      {"accept_realtime", "stage load, input FIFO and memory traffic at the real rate",
       test_realtime},
      {"accept_common_gap_realtime", "a gap in every beam, then input at the real rate",
       test_common_gap_realtime},
      {"accept_gap_wait_realtime",
       "three gaps in every beam at the real rate, the third while the fills run",
       test_gap_wait_realtime},
      {"fe_gap_wait_beams", "three gaps in every beam, the third while the fills run, small pace",
       test_gap_wait_beams},
      {"full_search", "pulses in every pass at full size, fidelity and trigger latency",
       test_full_search},
      {"fidelity_full", "survey of dispersed pulses at full size against the ideal S/N",
       test_fidelity_full},
  };
  return tests;
}
