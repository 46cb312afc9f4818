// Search tests at the top level

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <filesystem>
#include <fstream>
#include <functional>
#include <map>
#include <numeric>
#include <random>
#include <string>
#include <vector>

#include "../../sw/mfrb_regs.h"
#include "Vmfrb_top.h"
#include "mfrb_model_inj.h"
#include "mfrb_model_sky.h"
#include "mfrb_search_model.h"
#include "tb_top.h"
#include "verilated.h"

namespace {

using mfrb::Record;
using mfrb::seq_add;
using mfrb::seq_diff;

constexpr double kBandLow = 1200.0;
constexpr double kBandHigh = 1600.0;
constexpr uint32_t kSlots = 256;
constexpr uint32_t kSlotPages = 16;
constexpr uint32_t kLatencyLimit = 512;

// Widest boxcar of the bank in full-rate samples (64 at pass 2)
constexpr uint32_t kWidestBox = 256;

// Highest S/N that a pulse after a gap may be reported at, as a gain on its best
// boxcar of any width, plus the noise allowance of its record window
constexpr double kCeilingGain = 1.25;

// Separate gaps in one beam, two more than the trial unit's queue of four
constexpr uint64_t kGapQueueProbe = 6;

// Front-end settings of the search tests
constexpr uint32_t kSeedWord = 0x04004000;  // mean 64.0, scale 4.0

// Run the search tests without clip or zero-DM and with channel statistics of
// weight 1/1024. At a weight of 1/256 a pulse of 60 samples pulls the mean and
// scale of its own channels, and loses up to a fifth of its S/N before
// dedispersion.
constexpr uint32_t kClipFidelity = 0x0002AA50;

constexpr uint32_t kSubbands = 16;

// Dispersed boxcar pulse, timed at the bottom of the band
struct Pulse {
  uint32_t id = 0;
  uint32_t beam = 0;
  uint64_t arrival = 0;
  uint32_t width = 1;
  double sweep = 0;
  double snr = 0;
  double amplitude = 0;
  uint32_t longest = 0;
  // Delay of every sub-band, channel after channel
  std::vector<uint32_t> offsets;
  std::vector<uint8_t> window_injected;
  std::vector<uint8_t> window_free;

  uint64_t first_sample() const { return arrival - longest; }
  uint64_t tail() const { return arrival + width - 1; }
  uint64_t window_start() const { return first_sample() - 16; }
  uint64_t window_end() const { return tail() + 17; }
};

// Gaussian spectra with dispersed pulses
class Sky {
 public:
  Sky(uint32_t beams, uint32_t channels, uint64_t seed)
      : flat(beams, false), beams_(beams), channels_(channels), rng_(seed) {}

  double mean = 64.0;
  double sigma = 5.0;
  bool keep_windows = false;
  std::vector<bool> flat;

  // Sub-band delays spread a pulse across each channel as the sky does
  std::vector<uint32_t> offsets(double sweep) const {
    std::vector<uint32_t> out(size_t(channels_) * kSubbands);
    double low = std::pow(kBandLow, -2.0);
    double span = low - std::pow(kBandHigh, -2.0);
    double step = (kBandHigh - kBandLow) / (double(channels_) * kSubbands);
    for (size_t k = 0; k < out.size(); k++) {
      double f = kBandLow + step * (double(k) + 0.5);
      out[k] = uint32_t(std::llround(sweep * (low - std::pow(f, -2.0)) / span));
    }
    return out;
  }

  Pulse& add(uint32_t beam, uint64_t arrival, uint32_t width, double sweep, double snr) {
    Pulse p;
    p.id = uint32_t(pulses_.size());
    p.beam = beam;
    p.arrival = arrival;
    p.width = width;
    p.sweep = sweep;
    p.snr = snr;
    p.offsets = offsets(sweep);
    p.longest = *std::max_element(p.offsets.begin(), p.offsets.end());
    p.amplitude = snr * sigma * std::sqrt(double(channels_) * width) / unit_peak(p);
    pulses_.push_back(p);
    return pulses_.back();
  }

  std::vector<Pulse>& pulses() { return pulses_; }

  // Matched-filter peak of a unit pulse, dedispersed at channel centres
  double unit_peak(const Pulse& p) const {
    std::vector<uint32_t> centre = offsets(p.sweep);
    int64_t span = int64_t(p.longest) + p.width + 2;
    std::vector<double> series(size_t(2 * span), 0.0);
    for (uint32_t c = 0; c < channels_; c++) {
      int64_t shift = (int64_t(centre[c * kSubbands + kSubbands / 2 - 1]) +
                       int64_t(centre[c * kSubbands + kSubbands / 2]) + 1) / 2;
      for (uint32_t k = 0; k < kSubbands; k++) {
        int64_t start = -int64_t(p.offsets[c * kSubbands + k]) + shift;
        for (uint32_t j = 0; j < p.width; j++) {
          int64_t index = start + j + span / 2;
          if (index >= 0 && index < int64_t(series.size())) {
            series[size_t(index)] += 1.0 / kSubbands;
          }
        }
      }
    }
    double best = 0;
    for (size_t end = p.width; end <= series.size(); end++) {
      double box = 0;
      for (size_t j = end - p.width; j < end; j++) box += series[j];
      best = std::max(best, box);
    }
    return best;
  }

  std::vector<double> noise(uint32_t beam) {
    std::vector<double> level(channels_, mean);
    if (flat[beam]) return level;
    std::normal_distribution<double> gauss(mean, sigma);
    for (double& v : level) v = gauss(rng_);
    return level;
  }

  // Add every pulse of the beam that covers this sample
  void add_pulses(uint32_t beam, uint64_t seq, std::vector<double>& level,
                  const std::vector<double>* free) {
    for (Pulse& p : pulses_) {
      if (p.beam != beam || seq < p.window_start() || seq >= p.window_end()) continue;
      std::vector<double> own = free ? *free : level;
      for (uint32_t c = 0; c < channels_; c++) {
        uint32_t hits = 0;
        for (uint32_t k = 0; k < kSubbands; k++) {
          uint64_t start = p.arrival - p.offsets[c * kSubbands + k];
          hits += seq >= start && seq < start + p.width;
        }
        level[c] += p.amplitude * hits / kSubbands;
        own[c] += p.amplitude * hits / kSubbands;
      }
      if (keep_windows && free) {
        std::vector<uint8_t> with = quantize(own);
        std::vector<uint8_t> without = quantize(*free);
        p.window_injected.insert(p.window_injected.end(), with.begin(), with.end());
        p.window_free.insert(p.window_free.end(), without.begin(), without.end());
      }
    }
  }

  std::vector<uint8_t> spectrum(uint32_t beam, uint64_t seq) {
    std::vector<double> free = noise(beam);
    std::vector<double> level = free;
    add_pulses(beam, seq, level, &free);
    return quantize(level);
  }

  static std::vector<uint8_t> quantize(const std::vector<double>& level) {
    std::vector<uint8_t> out(level.size());
    for (size_t c = 0; c < level.size(); c++) {
      out[c] = uint8_t(std::clamp<long>(std::lround(level[c]), 0, 255));
    }
    return out;
  }

 private:
  uint32_t beams_;
  uint32_t channels_;
  std::mt19937_64 rng_;
  std::vector<Pulse> pulses_;
};

// Record taken from m_axis, with the cycle and the newest sample accepted then
struct Arrival {
  Record record;
  uint64_t cycle = 0;
  uint64_t newest = 0;
  size_t order = 0;
  int match = -1;
};

uint64_t plusarg(const char* name, uint64_t fallback) {
  std::string match = Verilated::commandArgsPlusMatch(name);
  if (match.empty()) return fallback;
  return std::strtoull(match.c_str() + 1 + std::strlen(name), nullptr, 0);
}

bool plusflag(const char* name) {
  return !std::string(Verilated::commandArgsPlusMatch(name)).empty();
}

std::string binary_dir() {
  return std::filesystem::read_symlink("/proc/self/exe").parent_path().string();
}

uint64_t field(uint64_t word, unsigned low, unsigned bits) {
  return (word >> low) & ((uint64_t(1) << bits) - 1);
}

std::string words_text(const Record& r) {
  std::string text;
  char buf[24];
  for (uint64_t w : r.words) {
    std::snprintf(buf, sizeof buf, "%s%016llx", text.empty() ? "" : " ", (unsigned long long)w);
    text += buf;
  }
  return text;
}

class SearchBench {
 public:
  explicit SearchBench(TopHarness& h)
      : chain(h.model.sizes()),
        sky(h.model.sizes().num_beams, h.model.sizes().num_channels, h.seed() * 13 + 5),
        h_(h),
        beams_(h.model.sizes().num_beams),
        channels_(h.model.sizes().num_channels) {}

  mfrb::SearchModel chain;
  Sky sky;
  uint64_t next_seq = 1000;
  uint32_t pace = 300;
  std::function<bool(uint32_t, uint64_t)> skip;
  std::function<Rfi(uint64_t)> storm;
  std::vector<Arrival> arrivals;

  // Slot ring, shadow set and seed, loaded into bank 0 by a search reset
  void configure(const std::map<uint32_t, uint32_t>& shadow) {
    h_.write(MFRB_CONTROL, 0);
    h_.write(MFRB_CUTOUT_SLOTS, kSlots);
    h_.write(MFRB_CUTOUT_SLOT_SIZE, kSlotPages);
    h_.write(MFRB_RFI_SEED, kSeedWord);
    for (const auto& entry : shadow) h_.write(entry.first, entry.second);
    h_.search_reset();
    adopt();
  }

  // Take the block over after a search reset, with the slot ring of configure()
  void adopt() {
    mfrb::CutoutSetup setup;
    setup.slots = kSlots;
    setup.slot_pages = kSlotPages;
    chain.set_cutout(setup);
    cutout_base_ = uint64_t(h_.read(MFRB_CUTOUT_BASE)) << MFRB_PAGE_SHIFT;
    uint32_t pace_arg = uint32_t(plusarg("pace=", 0));
    if (pace_arg) pace = pace_arg;
  }

  uint64_t newest() const {
    return h_.model.ingest().newest_valid() ? seq_add(h_.model.ingest().newest(), -1) : 0;
  }

  // Cut-out slots and seed left at their reset values
  void attach() {
    chain.set_cutout(mfrb::CutoutSetup{});
    cutout_base_ = uint64_t(h_.read(MFRB_CUTOUT_BASE)) << MFRB_PAGE_SHIFT;
  }

  // Clock with every record taken as it completes
  void step(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; i++) {
      h_.tick();
      pump();
      if ((h_.cycle() & 127) == 0) poll();
    }
  }

  void poll() {
    chain.poll(h_.model.frontend().rings(), h_.model.banks());
    h_.check(chain.errors() == 0 || reported_chain_error_, "search model: %s",
             chain.first_error().c_str());
    if (chain.errors()) reported_chain_error_ = true;
  }

  void pump() {
    for (uint8_t kind : {Record::kCandidate, Record::kTrigger, Record::kCutout}) {
      auto& queue = h_.sink.received(kind);
      while (!queue.empty()) {
        Arrival a;
        a.record = queue.front();
        a.cycle = h_.cycle();
        a.newest = newest();
        a.order = arrivals.size();
        queue.pop_front();
        if (kind == Record::kCutout) check_slot_bytes(a);
        arrivals.push_back(a);
      }
    }
  }

  uint32_t read(uint32_t addr) {
    uint32_t value = h_.read(addr);
    pump();
    return value;
  }

  // Send periods at the pace, without letting the input queue build up
  void feed(uint64_t periods) {
    std::vector<uint32_t> order(beams_);
    std::iota(order.begin(), order.end(), 0);
    for (uint64_t p = 0; p < periods; p++) {
      uint64_t begin = h_.cycle();
      while (h_.stream.queued() > beams_) step(16);
      std::shuffle(order.begin(), order.end(), h_.beamformer.rng());
      Rfi rfi = storm ? storm(next_seq) : Rfi::kNone;
      uint32_t sent = 0;
      for (uint32_t beam : order) {
        if (skip && skip(beam, next_seq)) continue;
        sent++;
        std::vector<uint8_t> data;
        if (rfi == Rfi::kNone) {
          data = sky.spectrum(beam, next_seq);
        } else {
          std::vector<uint8_t> noisy = h_.beamformer.spectrum(beam, rfi);
          std::vector<double> level(noisy.begin(), noisy.end());
          sky.add_pulses(beam, next_seq, level, nullptr);
          data = Sky::quantize(level);
        }
        h_.send(h_.beamformer.packet(beam, next_seq & mfrb::kSeqMask, data));
      }
      next_seq++;

      // A period in which every beam is silent takes no time, because the
      // harness stops on a long stretch without any transfer
      uint64_t spent = h_.cycle() - begin;
      if (sent && spent < pace) step(pace - spent);
      if (next_seq % 500 == 0) {
        h_.progress("sample %llu sent, %zu model blocks, %zu records taken",
                    (unsigned long long)(next_seq & mfrb::kSeqMask), chain.blocks().size(),
                    arrivals.size());
      }
    }
  }

  // Wait for the search and the cut-out DMA to finish everything that is due
  void settle(uint64_t limit = 6000000) {
    h_.progress("waiting for the search to go idle");
    uint64_t start = h_.cycle();
    while (!h_.stream.idle() && h_.cycle() - start < 4000000) step(64);
    const uint32_t idle = MFRB_STATUS_FRONT_END_IDLE | MFRB_STATUS_SEARCH_IDLE |
                          MFRB_STATUS_MM_IDLE;
    while ((read(MFRB_STATUS) & idle) != idle) {
      if (h_.cycle() - start > limit) {
        h_.check(false, "search not idle after %llu cycles, STATUS 0x%02x",
                 (unsigned long long)(h_.cycle() - start), read(MFRB_STATUS));
        break;
      }
      step(256);
    }
    poll();

    // Let the output run free until the cut-outs the model admitted are done
    h_.sink.ready_percent = 100;
    uint64_t quiet_from = h_.cycle();
    size_t seen = arrivals.size();
    while (h_.cycle() - quiet_from < 20000) {
      step(500);
      if (arrivals.size() != seen) {
        seen = arrivals.size();
        quiet_from = h_.cycle();
      }
      if (completions() == chain.completions() && h_.cycle() - quiet_from > 4000) break;
    }
    poll();
    h_.progress("search idle after %llu cycles, %zu records taken",
                (unsigned long long)(h_.cycle() - start), arrivals.size());
  }

  size_t completions() const {
    size_t count = 0;
    for (const Arrival& a : arrivals) count += a.record.kind() == Record::kCutout;
    return count;
  }

  std::vector<Arrival*> taken(uint8_t kind, uint32_t beam) {
    std::vector<Arrival*> out;
    for (Arrival& a : arrivals) {
      if (a.record.kind() == kind && a.record.beam() == beam) out.push_back(&a);
    }
    return out;
  }

  // Compare every record with the model, per beam and kind in order
  void compare() {
    std::vector<uint64_t> skipped(5, 0);
    uint64_t first_cycle = 0;
    for (uint32_t beam = 0; beam < beams_; beam++) {
      std::vector<Record> cands;
      for (size_t i = 0; i < chain.candidates(beam); i++) cands.push_back(chain.candidate(beam, i));
      if (plusflag("dump_model")) {
        for (const Record& r : cands) {
          h_.progress("model candidate beam %u peak %llu trial %llu width %llu S/N %.2f members "
                      "%llu passes 0x%llx trials %llu to %llu samples %llu to %llu",
                      beam, (unsigned long long)r.seq(),
                      (unsigned long long)field(r.words[1], 52, 12),
                      (unsigned long long)field(r.words[1], 48, 4), snr_of(r),
                      (unsigned long long)field(r.words[1], 16, 16),
                      (unsigned long long)field(r.words[1], 0, 8),
                      (unsigned long long)field(r.words[2], 48, 12),
                      (unsigned long long)field(r.words[3], 48, 12),
                      (unsigned long long)field(r.words[2], 0, 48),
                      (unsigned long long)field(r.words[3], 0, 48));
        }
      }
      std::vector<Record> trigs;
      for (size_t i = 0; i < chain.triggers(beam); i++) trigs.push_back(chain.trigger(beam, i));
      std::vector<Record> dones;
      for (const auto& cut : chain.backend().cutouts()) {
        if (cut.beam == beam) dones.push_back(mfrb::completion_record(cut, 0, channels_));
      }
      skipped[1] += match(Record::kCandidate, beam, cands, first_cycle);
      skipped[2] += match(Record::kTrigger, beam, trigs, first_cycle);
      uint64_t lost = match(Record::kCutout, beam, dones, first_cycle);
      h_.check(lost == 0, "beam %u: %llu cut-out completions missing", beam,
               (unsigned long long)lost);
      check_order(beam);
    }
    check_slots();

    // Counters of the back end
    const mfrb::be::Counts& counts = chain.backend().counts();
    uint64_t cands = 0;
    uint64_t trigs = 0;
    for (const Arrival& a : arrivals) {
      cands += a.record.kind() == Record::kCandidate;
      trigs += a.record.kind() == Record::kTrigger;
    }
    struct Expected {
      uint32_t addr;
      const char* name;
      uint64_t value;
    };
    const Expected expected[] = {
        {MFRB_CNT_CANDIDATES, "CNT_CANDIDATES", cands},
        {MFRB_CNT_TRIGGERS, "CNT_TRIGGERS", trigs},
        {MFRB_CNT_CAND_DROP_RATE, "CNT_CAND_DROP_RATE", counts.cand_drop_rate},
        {MFRB_CNT_CAND_DROP_FULL, "CNT_CAND_DROP_FULL", skipped[1]},
        {MFRB_CNT_TRIG_DROP_RATE, "CNT_TRIG_DROP_RATE", counts.trig_drop_rate},
        {MFRB_CNT_TRIG_DROP_FULL, "CNT_TRIG_DROP_FULL", skipped[2]},
        {MFRB_CNT_CLUSTER_EVICT, "CNT_CLUSTER_EVICT", counts.evict},
        {MFRB_CNT_LATE_DROP, "CNT_LATE_DROP", counts.late_drop},
        {MFRB_CNT_CUTOUT_DONE, "CNT_CUTOUT_DONE", counts.admitted},
        {MFRB_CNT_CUTOUT_REFUSED, "CNT_CUTOUT_REFUSED", counts.refused_time + counts.refused_slot},
        {MFRB_CNT_CUTOUT_INCOMPLETE, "CNT_CUTOUT_INCOMPLETE", 0},
        {MFRB_CNT_BLOCKS, "CNT_BLOCKS", chain.blocks().size()},
    };
    for (const Expected& e : expected) {
      uint32_t value = read(e.addr);
      h_.check(value == e.value, "%s reads %u, model %llu", e.name, value,
               (unsigned long long)e.value);
    }
    uint32_t fill = read(MFRB_CUTOUT_FILL) & 0xFF;
    h_.check(fill == chain.backend().fill(), "CUTOUT_FILL %u, model %u", fill,
             chain.backend().fill());

    h_.progress("compared %llu candidates, %llu triggers, %zu completions; full drops %llu and "
                "%llu; model: %llu blocks, %llu detections, %llu evictions, %llu late drops, "
                "%llu rate drops",
                (unsigned long long)cands, (unsigned long long)trigs, completions(),
                (unsigned long long)skipped[1], (unsigned long long)skipped[2],
                (unsigned long long)counts.blocks, (unsigned long long)counts.detections,
                (unsigned long long)counts.evict, (unsigned long long)counts.late_drop,
                (unsigned long long)(counts.cand_drop_rate + counts.trig_drop_rate));
    h_.progress("compared %llu cut-out bytes with the history ring",
                (unsigned long long)slot_bytes_);
    if (first_cycle) h_.progress("first record that differs left at cycle %llu",
                                 (unsigned long long)first_cycle);
  }

  // Best candidate near a pulse, null when there is none
  const Arrival* best_candidate(const Pulse& p) const {
    const Arrival* best = nullptr;
    for (const Arrival& a : arrivals) {
      if (a.record.kind() == Record::kCandidate && near(p, a.record) &&
          (!best || snr_of(a.record) > snr_of(best->record))) {
        best = &a;
      }
    }
    return best;
  }

  // Best S/N of the model's candidates near a pulse, 0 when there is none
  double model_snr(const Pulse& p) const {
    double best = 0;
    for (size_t i = 0; i < chain.candidates(p.beam); i++) {
      Record r = chain.candidate(p.beam, i);
      if (near(p, r)) best = std::max(best, snr_of(r));
    }
    return best;
  }

  static bool near(const Pulse& p, const Record& r) {
    int64_t from_arrival = seq_diff(r.seq(), p.arrival);
    return r.beam() == p.beam && from_arrival >= -32 && from_arrival <= int64_t(p.width) + 96;
  }

  // Samples of the window that near() accepts
  static uint64_t near_span(const Pulse& p) { return uint64_t(p.width) + 129; }

  static double snr_of(const Record& r) { return double(field(r.words[1], 32, 16)) / 256.0; }

  const Arrival* first_trigger(const Pulse& p) const {
    for (const Arrival& a : arrivals) {
      if (a.record.kind() != Record::kTrigger || a.record.beam() != p.beam) continue;
      int64_t from_arrival = seq_diff(a.record.seq(), p.arrival);
      if (from_arrival >= -32 && from_arrival <= int64_t(p.width) + 96) return &a;
    }
    return nullptr;
  }

  // Model candidates of a beam, for checks that need no RTL
  size_t model_candidates(uint32_t beam) const { return chain.candidates(beam); }

 private:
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

  // Match in order, a skipped model record counting as a drop
  uint64_t match(uint8_t kind, uint32_t beam, const std::vector<Record>& want,
                 uint64_t& first_cycle) {
    std::vector<Arrival*> got = taken(kind, beam);
    size_t next = 0;
    uint64_t skipped = 0;
    for (Arrival* a : got) {
      size_t k = next;
      while (k < want.size() && !same(kind, want[k], a->record)) k++;
      if (k == want.size()) {
        if (!first_cycle) first_cycle = a->cycle;
        h_.check(false, "beam %u kind %u record %zu at cycle %llu: got %s, model next %s", beam,
                 kind, size_t(a - &arrivals[0]), (unsigned long long)a->cycle,
                 words_text(a->record).c_str(),
                 next < want.size() ? words_text(want[next]).c_str() : "none");
        continue;
      }
      skipped += k - next;
      a->match = int(k);
      next = k + 1;
    }
    skipped += want.size() - next;
    for (size_t k = next; k < want.size() && k < next + 2; k++) {
      h_.progress("beam %u kind %u: model record not seen %s", beam, kind,
                  words_text(want[k]).c_str());
    }
    return skipped;
  }

  // Peaks of one beam never go back, and a trigger leaves ahead of its candidate
  void check_order(uint32_t beam) {
    const Arrival* last = nullptr;
    for (const Arrival& a : arrivals) {
      if (a.record.beam() != beam || a.record.kind() != Record::kCandidate) continue;
      if (last) {
        h_.check(seq_diff(a.record.seq(), last->record.seq()) >= 0,
                 "beam %u: candidate peak %llu at cycle %llu after peak %llu", beam,
                 (unsigned long long)a.record.seq(), (unsigned long long)a.cycle,
                 (unsigned long long)last->record.seq());
      }
      last = &a;
      if (a.match < 0) continue;
      for (uint32_t t : chain.backend().candidates(beam)[a.match].triggers) {
        for (const Arrival& b : arrivals) {
          if (b.record.kind() != Record::kTrigger || b.record.beam() != beam ||
              b.match != int(t)) {
            continue;
          }
          h_.check(b.order < a.order, "beam %u: trigger of the candidate at %llu left after it",
                   beam, (unsigned long long)a.record.seq());
        }
      }
    }
  }

  // Completions leave in admission order, so their slots count up
  void check_slots() {
    uint32_t expect = 0;
    std::map<uint32_t, std::vector<uint32_t>> trigger_slots;
    std::map<uint32_t, std::vector<uint32_t>> done_slots;
    for (const Arrival& a : arrivals) {
      const Record& r = a.record;
      if (r.kind() == Record::kTrigger && (r.words[1] >> 24 & 1)) {
        trigger_slots[r.beam()].push_back(uint32_t(field(r.words[1], 16, 8)));
      }
      if (r.kind() != Record::kCutout) continue;
      uint32_t slot = uint32_t(field(r.words[1], 48, 8));
      h_.check(slot == expect % kSlots, "completion at cycle %llu in slot %u, admission order "
               "gives %u", (unsigned long long)a.cycle, slot, expect % kSlots);
      expect++;
      done_slots[r.beam()].push_back(slot);
    }
    for (const auto& entry : done_slots) {
      const std::vector<uint32_t>& triggers = trigger_slots[entry.first];
      if (triggers.size() != entry.second.size()) continue;
      h_.check(triggers == entry.second, "beam %u: completion slots differ from trigger slots",
               entry.first);
    }
  }

  // Every byte of a completed cut-out equals the history ring
  void check_slot_bytes(const Arrival& a) {
    const Record& r = a.record;
    if (r.words.size() != 3 || field(r.words[1], 56, 8) != 0) return;
    poll();
    uint32_t slot = uint32_t(field(r.words[1], 48, 8));
    uint64_t first = field(r.words[1], 0, 48);
    uint64_t bytes = field(r.words[2], 0, 32);
    uint64_t base = cutout_base_ + uint64_t(slot) * kSlotPages * 4096;
    uint64_t wrong = 0;
    for (uint64_t k = 0; k < bytes; k++) {
      uint64_t sample = seq_add(first, int64_t(k / channels_));
      uint8_t want = uint8_t(chain.history(r.beam(), sample, uint32_t(k % channels_)));
      uint8_t have = h_.mem.peek(base + k);
      if (want != have && wrong++ < 3) {
        h_.check(false, "cut-out of beam %u slot %u byte %llu (sample %llu): 0x%02x, model 0x%02x",
                 r.beam(), slot, (unsigned long long)k,
                 (unsigned long long)sample, have, want);
      }
    }
    slot_bytes_ += bytes;
  }

  TopHarness& h_;
  uint32_t beams_;
  uint32_t channels_;
  uint64_t cutout_base_ = 0;
  uint64_t slot_bytes_ = 0;
  bool reported_chain_error_ = false;
};

// Random pulse parameters
struct PulseDraw {
  std::mt19937_64 rng;
  explicit PulseDraw(uint64_t seed) : rng(seed) {}

  double log_uniform(double low, double high) {
    return std::exp(std::uniform_real_distribution<double>(std::log(low), std::log(high))(rng));
  }
  double uniform(double low, double high) {
    return std::uniform_real_distribution<double>(low, high)(rng);
  }
  uint32_t width(uint32_t low, uint32_t high) {
    return uint32_t(std::lround(log_uniform(low, high + 0.49)));
  }
};

// Pulses in every beam, one after another. A bright pulse leaves detections at
// distant trials for several hundred samples, so the quiet time after each
// pulse grows with its S/N to keep the next one out of its cluster.
void place_pulses(SearchBench& bench, PulseDraw& draw, uint64_t from, uint32_t per_beam,
                  uint64_t quiet, double snr_low, double snr_high, uint32_t width_high,
                  double sweep_high) {
  for (uint32_t beam = 0; beam < bench.chain.sizes().num_beams; beam++) {
    uint64_t start = from + uint64_t(draw.uniform(0, 100));
    for (uint32_t k = 0; k < per_beam; k++) {
      double sweep = draw.uniform(0, sweep_high);
      uint32_t width = draw.width(1, width_high);
      double snr = draw.log_uniform(snr_low, snr_high);
      const Pulse& p = bench.sky.add(beam, start + uint64_t(std::ceil(sweep)), width, sweep, snr);
      start = p.tail() + quiet + uint64_t(5.0 * snr);
    }
  }
}

uint64_t traffic_end(SearchBench& bench) {
  uint64_t end = bench.next_seq;
  for (const Pulse& p : bench.sky.pulses()) end = std::max(end, p.tail() + 400);
  return end;
}

// Report every pulse, and return how many have a candidate near them
uint32_t report_pulses(TopHarness& h, SearchBench& bench) {
  uint32_t found = 0;
  for (const Pulse& p : bench.sky.pulses()) {
    const Arrival* best = bench.best_candidate(p);
    if (best) found++;
    h.progress("pulse %u beam %u arrival %llu width %u sweep %.1f S/N %.1f: candidate S/N %.2f "
               "trial %d, model S/N %.2f",
               p.id, p.beam, (unsigned long long)p.arrival, p.width, p.sweep, p.snr,
               best ? SearchBench::snr_of(best->record) : 0.0,
               best ? int(field(best->record.words[1], 52, 12)) : -1, bench.model_snr(p));
  }
  return found;
}

std::map<uint32_t, uint32_t> fidelity_shadow() { return {{MFRB_SH_RFI_CLIP, kClipFidelity}}; }

// Warm-up covers the row-statistics seeding of pass 2, whose longest rows wait
// for their tracks to fill before they seed
uint64_t warm_up(const TopHarness& h) {
  return std::max<uint64_t>(1200, (h.model.sizes().num_delays / 32 + 6) * 128);
}

// Sweeps scale with the delay count, 3.9 times it reaching the top of pass 2
double sweep_scale(const TopHarness& h) { return h.model.sizes().num_delays / 128.0; }

// Tests

void test_normal(TopHarness& h) {
  SearchBench bench(h);
  bench.configure({});
  PulseDraw draw(h.seed() * 17 + 1);
  place_pulses(bench, draw, bench.next_seq + warm_up(h), 2, 200, 20, 50, 16, 480 * sweep_scale(h));
  h.progress("noise and %zu dispersed pulses in four beams", bench.sky.pulses().size());
  bench.feed(traffic_end(bench) - bench.next_seq);
  bench.settle();
  bench.compare();
  uint32_t found = report_pulses(h, bench);
  h.check(found == bench.sky.pulses().size(), "%u of %zu pulses found", found,
          bench.sky.pulses().size());
}

// Ideal S/N of every pulse from the stimulus, by brute-force dedispersion in NumPy
std::map<uint32_t, double> ideal_snr(TopHarness& h, SearchBench& bench, const std::string& tag,
                                     std::map<uint32_t, double>* ceiling = nullptr) {
  std::string stem = binary_dir() + "/" + tag + "_" + std::to_string(h.seed());
  {
    std::ofstream meta(stem + "_meta.csv");
    std::ofstream data(stem + "_data.bin", std::ios::binary);
    meta << "pulse,beam,sweep,width,window\n";
    for (const Pulse& p : bench.sky.pulses()) {
      size_t window = p.window_injected.size() / h.model.sizes().num_channels;
      meta << p.id << "," << p.beam << "," << p.sweep << "," << p.width << "," << window << "\n";
      data.write(reinterpret_cast<const char*>(p.window_injected.data()), p.window_injected.size());
      data.write(reinterpret_cast<const char*>(p.window_free.data()), p.window_free.size());
    }
  }
  std::string command = "python3 dv/ref/snr_ideal.py --channels " +
                        std::to_string(h.model.sizes().num_channels) +
                        (ceiling ? " --widest " + std::to_string(kWidestBox) : std::string()) +
                        " " + stem + "_meta.csv " + stem + "_data.bin";
  h.progress("running %s", command.c_str());
  std::map<uint32_t, double> ideal;
  FILE* pipe = popen(command.c_str(), "r");
  if (pipe) {
    char line[128];
    while (std::fgets(line, sizeof line, pipe)) {
      unsigned id = 0;
      double value = 0;
      double best = 0;
      int fields = std::sscanf(line, "%u %lf %lf", &id, &value, &best);
      if (fields < 2) continue;
      ideal[id] = value;
      if (ceiling && fields == 3) (*ceiling)[id] = best;
    }
    int status = pclose(pipe);
    h.check(status == 0, "snr_ideal.py failed with status %d", status);
  }
  h.check(ideal.size() == bench.sky.pulses().size(), "ideal S/N of %zu of %zu pulses", ideal.size(),
          bench.sky.pulses().size());
  return ideal;
}

void test_fidelity(TopHarness& h) {
  SearchBench bench(h);
  bench.configure(fidelity_shadow());
  bench.sky.keep_windows = true;
  PulseDraw draw(h.seed() * 19 + 2);
  uint32_t per_beam = uint32_t(plusarg("pulses=", 24)) / h.model.sizes().num_beams;
  place_pulses(bench, draw, bench.next_seq + warm_up(h), per_beam, 200, 12, 200, 64,
               500 * sweep_scale(h));
  h.progress("%zu pulses with S/N 12 to 200, widths 1 to 64", bench.sky.pulses().size());
  bench.feed(traffic_end(bench) - bench.next_seq);
  bench.settle();
  bench.compare();

  std::map<uint32_t, double> ideal = ideal_snr(h, bench, "fidelity");

  // Reported against ideal, pulse by pulse
  uint32_t good = 0;
  uint32_t model_good = 0;
  std::vector<std::string> misses;
  for (const Pulse& p : bench.sky.pulses()) {
    const Arrival* best = bench.best_candidate(p);
    double reported = best ? SearchBench::snr_of(best->record) : 0.0;
    double target = ideal.count(p.id) ? ideal[p.id] : 0.0;
    double ratio = target > 0 ? reported / target : 0.0;
    if (target > 0 && bench.model_snr(p) >= 0.8 * target) model_good++;
    char line[200];
    std::snprintf(line, sizeof line,
                  "pulse %u beam %u arrival %llu width %u sweep %.1f: ideal %.1f reported %.2f "
                  "(%.2f), model %.2f",
                  p.id, p.beam, (unsigned long long)p.arrival, p.width, p.sweep, target, reported,
                  ratio, bench.model_snr(p));
    h.progress("%s", line);
    if (ratio >= 0.8) {
      good++;
    } else {
      misses.push_back(line);
    }
  }
  double fraction = double(good) / double(std::max<size_t>(1, bench.sky.pulses().size()));
  h.progress("misses (%zu):", misses.size());
  for (const std::string& miss : misses) std::printf("  %s\n", miss.c_str());
  h.progress("fidelity: %u of %zu pulses at 80%% of the ideal S/N or above (%.1f%%, target 95%%)",
             good, bench.sky.pulses().size(), 100.0 * fraction);
  h.progress("model alone: %u pulses at 80%% of the ideal S/N or above", model_good);
  h.check(fraction >= 0.95, "fidelity %.1f%% below 95%%", 100.0 * fraction);
}

// Trials D - 1 and D have full-rate delays D - 1 and D
void test_straddle(TopHarness& h) {
  SearchBench bench(h);
  bench.configure(fidelity_shadow());
  double boundary = double(h.model.sizes().num_delays) - 0.5;
  uint64_t at = bench.next_seq + warm_up(h) + uint64_t(200 * sweep_scale(h));
  for (uint32_t beam = 0; beam < h.model.sizes().num_beams; beam++) {
    bench.sky.add(beam, at + 300 * beam, 2 + 2 * beam, boundary, 40);
  }
  h.progress("one pulse a beam at a sweep of %.1f samples", boundary);
  bench.feed(traffic_end(bench) - bench.next_seq);
  bench.settle();
  bench.compare();
  report_pulses(h, bench);

  // Exactly one candidate near each pulse, with passes 0 and 1
  uint32_t low = h.model.sizes().num_delays - 16;
  uint32_t high = h.model.sizes().num_delays + 15;
  for (const Pulse& p : bench.sky.pulses()) {
    uint32_t near = 0;
    uint32_t passes = 0;
    for (const Arrival& a : bench.arrivals) {
      if (a.record.kind() != Record::kCandidate || a.record.beam() != p.beam) continue;
      int64_t from_arrival = seq_diff(a.record.seq(), p.arrival);
      uint32_t dm_min = uint32_t(field(a.record.words[2], 48, 12));
      uint32_t dm_max = uint32_t(field(a.record.words[3], 48, 12));
      if (from_arrival < -64 || from_arrival > 96 || dm_max < low || dm_min > high) continue;
      near++;
      passes = uint32_t(field(a.record.words[1], 0, 8));
    }
    h.check(near == 1, "beam %u: %u candidates near the straddling pulse", p.beam, near);
    h.check(near != 1 || (passes & 3) == 3, "beam %u: straddling candidate has passes 0x%x",
            p.beam, passes);
  }
}

void test_wide(TopHarness& h) {
  SearchBench bench(h);
  bench.configure(fidelity_shadow());
  uint64_t at = bench.next_seq + warm_up(h) + uint64_t(500 * sweep_scale(h));
  const uint32_t widths[] = {80, 120, 160, 200};
  for (uint32_t beam = 0; beam < h.model.sizes().num_beams; beam++) {
    bench.sky.add(beam, at + 200 * beam, widths[beam], (300.0 + 40.0 * beam) * sweep_scale(h), 50);
  }
  h.progress("pulses of 80 to 200 samples, one a beam");
  bench.feed(traffic_end(bench) - bench.next_seq);
  bench.settle();
  bench.compare();
  report_pulses(h, bench);

  // The best candidate has a boxcar of 64 samples or more, within a factor of two of
  // the pulse, and a pass-2 member
  for (const Pulse& p : bench.sky.pulses()) {
    const Arrival* best = nullptr;
    for (const Arrival& a : bench.arrivals) {
      if (a.record.kind() != Record::kCandidate || a.record.beam() != p.beam) continue;
      int64_t from_arrival = seq_diff(a.record.seq(), p.arrival);
      if (from_arrival < -64 || from_arrival > int64_t(p.width) + 96) continue;
      if (!best || SearchBench::snr_of(a.record) > SearchBench::snr_of(best->record)) best = &a;
    }
    h.check(best != nullptr, "beam %u: no candidate near the pulse of %u samples", p.beam, p.width);
    if (!best) continue;
    uint32_t dm = uint32_t(field(best->record.words[1], 52, 12));
    uint32_t width = uint32_t(field(best->record.words[1], 48, 4));
    uint32_t delays = h.model.sizes().num_delays;
    uint32_t pass = dm < delays ? 0 : (dm < delays * 3 / 2 ? 1 : 2);
    uint32_t full_width = mfrb::be::kWidth[width] << pass;
    uint32_t passes = uint32_t(field(best->record.words[1], 0, 8));
    h.progress("beam %u: width %u found as %u samples in pass %u, passes 0x%x", p.beam, p.width,
               full_width, pass, passes);
    bool close = full_width >= 64 && 2 * full_width >= p.width && full_width <= 2 * p.width;
    h.check(close && (passes & 4), "beam %u: pulse of %u samples reported %u wide, passes 0x%x",
            p.beam, p.width, full_width, passes);
  }
}

void test_gap_sweep(TopHarness& h) {
  SearchBench bench(h);
  bench.configure(fidelity_shadow());
  h.write(MFRB_LAG_LIMIT, 1024);
  uint64_t at = bench.next_seq + warm_up(h) + uint64_t(500 * sweep_scale(h));
  const double sweeps[] = {400, 300, 100, 450};
  const uint64_t gaps[] = {30, 60, 1, 200};
  std::vector<std::pair<uint64_t, uint64_t>> holes(h.model.sizes().num_beams);
  for (uint32_t beam = 0; beam < h.model.sizes().num_beams; beam++) {
    double sweep = sweeps[beam] * sweep_scale(h);
    const Pulse& p = bench.sky.add(beam, at + 100 * beam, 8, sweep, 60);
    uint64_t middle = p.arrival - uint64_t(sweep / 2);
    holes[beam] = {middle, middle + gaps[beam]};
    h.progress("beam %u: gap of %llu samples from %llu inside a sweep of %.0f", beam,
               (unsigned long long)gaps[beam], (unsigned long long)middle, sweep);
  }
  bench.skip = [&](uint32_t beam, uint64_t seq) {
    return seq >= holes[beam].first && seq < holes[beam].second;
  };
  bench.feed(traffic_end(bench) - bench.next_seq);
  bench.settle();
  bench.compare();
  uint32_t found = report_pulses(h, bench);
  h.check(found == bench.sky.pulses().size(), "%u of %zu pulses found across their gaps", found,
          bench.sky.pulses().size());
}

// S/N that noise exceeds with probability 0.1 % over a stretch of samples, every
// row, sample and grid width taken as one trial, as in the Gaussian count
double noise_allowance(uint32_t delays, uint64_t samples) {
  double low = 0.0;
  double high = 20.0;
  for (int step = 0; step < 60; step++) {
    double middle = 0.5 * (low + high);
    if (mfrb::gaussian_false_alarms(delays, samples, 1, middle) > 1e-3) {
      low = middle;
    } else {
      high = middle;
    }
  }
  return high;
}

// Noise and pulses after a gap. Detections are counted as well as records,
// because a flood of detections can cluster into a few records.
void check_after_gap(TopHarness& h, SearchBench& bench, const std::vector<bool>& gapped,
                     uint64_t gap_start, std::map<uint32_t, double>& ideal,
                     std::map<uint32_t, double>& ceiling) {
  const uint32_t beams = h.model.sizes().num_beams;
  const uint32_t delays = h.model.sizes().num_delays;
  auto owned = [&](uint32_t beam, uint64_t seq) {
    for (const Pulse& p : bench.sky.pulses()) {
      if (p.beam == beam && seq_diff(seq, p.first_sample()) >= -80 &&
          seq_diff(seq, p.tail()) <= 160) {
        return true;
      }
    }
    return false;
  };

  // Count records and their members from the gap start on
  uint32_t noise = 0;
  uint64_t noise_members = 0;
  uint32_t gapped_beams = 0;
  for (uint32_t beam = 0; beam < beams; beam++) {
    if (!gapped[beam]) continue;
    gapped_beams++;
    for (const Arrival* a : bench.taken(Record::kCandidate, beam)) {
      const Record& r = a->record;
      if (seq_diff(r.seq(), gap_start) < 0) continue;
      uint64_t members = field(r.words[1], 16, 16);
      uint64_t first = field(r.words[2], 0, 48);
      uint64_t last = field(r.words[3], 0, 48);
      if (owned(beam, r.seq()) && owned(beam, first) && owned(beam, last)) continue;
      if (!owned(beam, r.seq())) noise++;
      noise_members += members;
      h.progress("beam %u: record %+lld samples from the gap, samples %+lld to %+lld, trial %llu, "
                 "S/N %.2f, %llu members, outside the pulse windows",
                 beam, (long long)seq_diff(r.seq(), gap_start),
                 (long long)seq_diff(first, gap_start), (long long)seq_diff(last, gap_start),
                 (unsigned long long)field(r.words[1], 52, 12), SearchBench::snr_of(r),
                 (unsigned long long)members);
    }
  }

  // Count the model's detections away from the pulses
  uint64_t model_noise = 0;
  for (const auto& d : bench.chain.backend().detections()) {
    if (d.beam < beams && gapped[d.beam] && seq_diff(d.time, gap_start) >= 0 &&
        !owned(d.beam, d.time)) {
      model_noise++;
    }
  }

  // Compare all three with the Gaussian count
  double threshold = double(0x0800) / 256.0;
  double expected =
      mfrb::gaussian_false_alarms(delays, bench.next_seq - gap_start, gapped_beams, threshold);
  uint32_t allowed = mfrb::poisson_limit(expected);
  h.progress("after the gap start: %u noise candidates, %llu detections in records outside the "
             "pulse windows, %llu model detections away from the pulses; Gaussian count %.3g, "
             "at most %u allowed",
             noise, (unsigned long long)noise_members, (unsigned long long)model_noise, expected,
             allowed);
  h.check(noise <= allowed, "%u noise candidates after the gap, at most %u allowed", noise,
          allowed);
  h.check(noise_members <= allowed, "%llu detections in records outside the pulse windows, at "
          "most %u allowed", (unsigned long long)noise_members, allowed);
  h.check(model_noise <= allowed, "%llu model detections away from the pulses, at most %u "
          "allowed", (unsigned long long)model_noise, allowed);

  // Bound every pulse after the gap from both sides. The ceiling starts from the best
  // boxcar of any width, because smear within a channel lets a wider boxcar than the
  // true width collect more, and the allowance covers the noise of the best trial.
  for (const Pulse& p : bench.sky.pulses()) {
    if (!gapped[p.beam]) continue;
    const Arrival* best = bench.best_candidate(p);
    double reported = best ? SearchBench::snr_of(best->record) : 0.0;
    double target = ideal.count(p.id) ? ideal[p.id] : 0.0;
    double top = ceiling.count(p.id) ? ceiling[p.id] : 0.0;
    uint64_t span = SearchBench::near_span(p);
    double allowance = noise_allowance(delays, span);
    double upper = kCeilingGain * top + allowance;
    h.progress("pulse %u beam %u sweep %.0f: noise allowance %.2f over the %llu samples of its "
               "record window, ceiling %.2f * %.2f + %.2f = %.2f",
               p.id, p.beam, p.sweep, allowance, (unsigned long long)span, kCeilingGain, top,
               allowance, upper);
    h.progress("pulse %u beam %u: ideal %.2f, any width %.2f, reported %.2f (%.2f of the ideal, "
               "%.2f of the ceiling)",
               p.id, p.beam, target, top, reported, target > 0 ? reported / target : 0.0,
               upper > 0 ? reported / upper : 0.0);
    h.check(target > 0 && reported >= 0.8 * target,
            "pulse in beam %u after the gap at %.2f of its ideal", p.beam,
            target > 0 ? reported / target : 0.0);
    h.check(top > 0 && reported <= upper,
            "pulse in beam %u after the gap reported at S/N %.2f, above %.2f", p.beam, reported,
            upper);
  }
}

// A gap of the longest filled length in one beam or in all of them, with noise
// before and after it and a pulse just after it in every gapped beam
void run_long_gap(TopHarness& h, bool every_beam) {
  SearchBench bench(h);
  bench.configure({});
  bench.sky.keep_windows = true;
  const uint32_t beams = h.model.sizes().num_beams;
  const uint32_t delays = h.model.sizes().num_delays;
  const uint64_t length = 1024;
  const uint64_t gap_start = bench.next_seq + warm_up(h) + 1024;
  const uint64_t gap_end = gap_start + length;
  const double sweeps[] = {6000, 3000, 2000, 1500};
  std::vector<bool> gapped(beams, false);
  for (uint32_t beam = 0; beam < beams; beam++) {
    if (!every_beam && beam != 0) continue;
    gapped[beam] = true;
    double sweep = sweeps[beam % 4] * delays / 2048.0;
    bench.sky.add(beam, gap_end + uint64_t(std::ceil(sweep)) + 48, 8, sweep, 20);
  }
  h.progress("gap of %llu samples from sample %llu in %s, one pulse after it in each",
             (unsigned long long)length, (unsigned long long)gap_start,
             every_beam ? "every beam" : "beam 0");
  bench.skip = [&](uint32_t beam, uint64_t seq) {
    return gapped[beam] && seq >= gap_start && seq < gap_end;
  };
  // Feed 16 times the delay count after the gap, four times the longest pass-2 sweep,
  // so that every pulse arrives and every row has left the gap well before the end
  bench.feed(gap_end + 16 * uint64_t(delays) - bench.next_seq);
  bench.settle();
  bench.compare();
  std::map<uint32_t, double> ceiling;
  std::map<uint32_t, double> ideal =
      ideal_snr(h, bench, every_beam ? "gap_all" : "gap_one", &ceiling);
  check_after_gap(h, bench, gapped, gap_start, ideal, ceiling);
}

void test_gap_one(TopHarness& h) { run_long_gap(h, false); }

void test_gap_all(TopHarness& h) { run_long_gap(h, true); }

// Six separate gaps of one sample in beam 0 while memory reads are held, so
// that the trial unit meets them all at once and its queue of four overflows
void test_gap_queue(TopHarness& h) {
  SearchBench bench(h);
  bench.configure({});
  const uint32_t beams = h.model.sizes().num_beams;
  const uint32_t idle =
      MFRB_STATUS_FRONT_END_IDLE | MFRB_STATUS_SEARCH_IDLE | MFRB_STATUS_MM_IDLE;

  // Warm up and let the search catch up
  h.progress("warm-up of %llu samples", (unsigned long long)(warm_up(h) + 512));
  bench.feed(warm_up(h) + 512);
  uint64_t from = h.cycle();
  while ((bench.read(MFRB_STATUS) & idle) != idle && h.cycle() - from < 400000) bench.step(256);
  h.check((bench.read(MFRB_STATUS) & idle) == idle, "search not idle before the reads were held");

  // Gaps three blocks apart, far enough that a low row group sees at most one
  const uint64_t hold_from = bench.next_seq;
  std::vector<uint64_t> holes;
  for (uint64_t k = 0; k < kGapQueueProbe; k++) holes.push_back(hold_from + 16 + 96 * k);
  bench.skip = [&](uint32_t beam, uint64_t seq) {
    return beam == 0 && std::find(holes.begin(), holes.end(), seq) != holes.end();
  };
  h.mem.hold_reads = true;
  h.progress("reads held from sample %llu, beam 0 misses samples %llu to %llu every 96",
             (unsigned long long)hold_from, (unsigned long long)holes.front(),
             (unsigned long long)holes.back());
  bench.feed(holes.back() + 64 - bench.next_seq);
  h.check((bench.read(MFRB_STATUS) & MFRB_STATUS_SEARCH_IDLE) == 0,
          "search idle with reads held, so the back end did not lag");
  h.mem.hold_reads = false;
  h.progress("reads released at sample %llu", (unsigned long long)bench.next_seq);

  // Pulses at low trials after the gaps, whose rows saw the merged span
  const double sweeps[] = {16, 40, 80};
  uint64_t start = bench.next_seq + 64;
  for (double sweep : sweeps) {
    for (uint32_t beam = 0; beam < beams; beam++) {
      bench.sky.add(beam, start + uint64_t(std::ceil(sweep)) + 8 * beam, 4, sweep, 15);
    }
    start += 200;
  }
  bench.feed(traffic_end(bench) - bench.next_seq);
  bench.settle();
  bench.compare();
  uint32_t found = report_pulses(h, bench);
  h.check(found == bench.sky.pulses().size(), "%u of %zu pulses found after the gaps", found,
          bench.sky.pulses().size());
}

void test_masked_beam(TopHarness& h) {
  SearchBench bench(h);
  bench.configure({});
  bench.sky.flat[1] = true;
  PulseDraw draw(h.seed() * 23 + 3);
  place_pulses(bench, draw, bench.next_seq + warm_up(h), 2, 200, 30, 60, 8, 400 * sweep_scale(h));
  h.progress("beam 1 flat and masked by the automatic mask, pulses in every beam");
  bench.feed(traffic_end(bench) - bench.next_seq);
  bench.settle();
  bench.compare();
  report_pulses(h, bench);

  uint64_t model_detections = 0;
  for (const auto& d : bench.chain.backend().detections()) model_detections += d.beam == 1;
  uint64_t records = 0;
  for (const Arrival& a : bench.arrivals) records += a.record.beam() == 1;
  h.check(model_detections == 0, "model raised %llu detections in the masked beam",
          (unsigned long long)model_detections);
  h.check(records == 0, "%llu records from the masked beam", (unsigned long long)records);
  for (const Pulse& p : bench.sky.pulses()) {
    if (p.beam != 1) h.check(bench.best_candidate(p) != nullptr, "pulse %u in beam %u missed",
                             p.id, p.beam);
  }
}

void test_storm_flood(TopHarness& h) {
  SearchBench bench(h);
  bench.configure({{MFRB_SH_CLUS_LINK, 0}, {MFRB_SH_RATE, 0x0040FFFF}});
  for (uint32_t beam = 0; beam < h.model.sizes().num_beams; beam++) {
    h.beamformer.noise(beam).mean = bench.sky.mean;
    h.beamformer.noise(beam).sigma = bench.sky.sigma;
  }
  PulseDraw draw(h.seed() * 29 + 4);
  uint64_t flood_from = bench.next_seq + warm_up(h);
  for (uint32_t beam = 0; beam < h.model.sizes().num_beams; beam++) {
    for (uint32_t k = 0; k < 80; k++) {
      double sweep = draw.uniform(0, 400 * sweep_scale(h));
      uint64_t arrival = flood_from + 8 * k + uint64_t(draw.uniform(0, 10)) + uint64_t(sweep) + 1;
      bench.sky.add(beam, arrival, draw.width(1, 4), sweep, draw.log_uniform(15, 40));
    }
  }

  // Narrowband, broadband and zero-DM storms in turn, every beam at once
  uint64_t storm_from = flood_from + 200;
  bench.storm = [storm_from](uint64_t seq) {
    if (seq < storm_from || seq >= storm_from + 300) return Rfi::kNone;
    const Rfi kinds[] = {Rfi::kNarrowband, Rfi::kBroadband, Rfi::kZeroDm};
    return kinds[(seq - storm_from) / 100];
  };
  h.progress("RFI storm and a candidate flood in every beam");
  bench.feed(warm_up(h) + 500);

  // Hold the output stream for 200 periods
  h.progress("output stream held for 200 periods");
  h.sink.ready_percent = 0;
  bench.feed(200);
  h.sink.ready_percent = 70;
  bench.feed(traffic_end(bench) - bench.next_seq);
  bench.settle();
  bench.compare();
}

// Periods from a pulse's tail at the bottom of the band to its trigger on m_axis
void test_trigger_latency(TopHarness& h) {
  SearchBench bench(h);
  bench.configure(fidelity_shadow());
  PulseDraw draw(h.seed() * 31 + 5);
  place_pulses(bench, draw, bench.next_seq + warm_up(h), 3, 200, 30, 60, 64, 500 * sweep_scale(h));
  h.progress("%zu pulses at %u cycles a period", bench.sky.pulses().size(), bench.pace);
  bench.feed(traffic_end(bench) - bench.next_seq);
  bench.settle();
  bench.compare();

  uint64_t worst = 0;
  double total = 0;
  uint32_t measured = 0;
  for (const Pulse& p : bench.sky.pulses()) {
    const Arrival* trigger = bench.first_trigger(p);
    h.check(trigger != nullptr, "pulse %u in beam %u raised no trigger", p.id, p.beam);
    if (!trigger) continue;
    int64_t latency = seq_diff(trigger->newest, p.tail());
    h.progress("pulse %u beam %u width %u sweep %.0f: trigger at trial %llu, %lld periods after "
               "the tail",
               p.id, p.beam, p.width, p.sweep,
               (unsigned long long)field(trigger->record.words[1], 52, 12), (long long)latency);
    worst = std::max<uint64_t>(worst, uint64_t(std::max<int64_t>(latency, 0)));
    total += double(latency);
    measured++;
    h.check(latency <= int64_t(kLatencyLimit), "pulse %u: trigger %lld periods after the tail",
            p.id, (long long)latency);
  }
  h.progress("trigger latency: mean %.1f, worst %llu periods over %u pulses (limit %u)",
             measured ? total / measured : 0.0, (unsigned long long)worst, measured,
             kLatencyLimit);
}

// Full-scale pulses in a quiet sky
void test_bright(TopHarness& h) {
  SearchBench bench(h);

  // Hold the channel statistics at the seed with shifts of 15, because a quiet
  // sky moves them by whole steps and a full-scale pulse would lift the scale
  // for thousands of samples. Mean 64.0 and scale 1.0 at a gain of 1.0 make
  // every normalized sample x - 64, so one channel spans about 120 sigma.
  const uint32_t statistics_held = 0x0000FF50;
  bench.configure({{MFRB_RFI_SEED, 0x01004000},
                   {MFRB_SH_RFI_CLIP, statistics_held},
                   {MFRB_SH_NORM_GAIN, 0x100}});
  bench.sky.sigma = 1.0;

  // Place widths 1, 2 and 64 in every beam, each channel of the track at 255
  const uint32_t widths[] = {1, 2, 64};
  const double sweeps[] = {30, 140, 250};
  uint64_t start = bench.next_seq + warm_up(h);
  for (uint32_t beam = 0; beam < h.model.sizes().num_beams; beam++) {
    uint64_t at = start + 40 * beam;
    for (uint32_t k = 0; k < 3; k++) {
      double sweep = (sweeps[k] + 80.0 * ((beam + k) % 4)) * sweep_scale(h);
      Pulse& p = bench.sky.add(beam, at + uint64_t(std::ceil(sweep)), widths[k], sweep, 1000);
      p.amplitude = 4000;
      at = p.tail() + 900;
    }
  }
  h.progress("%zu full-scale pulses in a sky of sigma %.1f", bench.sky.pulses().size(),
             bench.sky.sigma);

  bench.feed(traffic_end(bench) - bench.next_seq);
  bench.settle();
  bench.compare();
  report_pulses(h, bench);

  // Check that every pulse is reported at the top of the boxcar S/N
  const uint64_t top = 0xFFFF;
  uint32_t at_top = 0;
  for (const Pulse& p : bench.sky.pulses()) {
    uint64_t best = 0;
    uint64_t model_best = 0;
    for (const Arrival& a : bench.arrivals) {
      if (a.record.kind() != Record::kCandidate || a.record.beam() != p.beam) continue;
      int64_t from_start = seq_diff(a.record.seq(), p.first_sample());
      if (from_start < -64 || seq_diff(a.record.seq(), p.tail()) > 96) continue;
      best = std::max(best, field(a.record.words[1], 32, 16));
    }
    for (size_t i = 0; i < bench.model_candidates(p.beam); i++) {
      Record r = bench.chain.candidate(p.beam, i);
      if (seq_diff(r.seq(), p.first_sample()) < -64 || seq_diff(r.seq(), p.tail()) > 96) continue;
      model_best = std::max(model_best, field(r.words[1], 32, 16));
    }
    h.progress("pulse %u beam %u width %u sweep %.0f: best S/N 0x%04llx, model 0x%04llx", p.id,
               p.beam, p.width, p.sweep, (unsigned long long)best, (unsigned long long)model_best);
    h.check(best == top, "pulse %u in beam %u: best S/N 0x%04llx, not the top 0x%04llx", p.id,
            p.beam, (unsigned long long)best, (unsigned long long)top);
    at_top += best == top;
  }
  h.progress("%u of %zu pulses reported at S/N 0x%04llx", at_top, bench.sky.pulses().size(),
             (unsigned long long)top);
}


// Model blocks of every pass that start at or after sequence 0, past the wrap
std::array<uint64_t, mfrb::kNumPasses> blocks_past_wrap(const SearchBench& bench) {
  std::array<uint64_t, mfrb::kNumPasses> count{};
  for (const mfrb::ChainBlock& b : bench.chain.blocks()) {
    if (seq_diff(mfrb::pass_seq(b.start, b.pass), 0) >= 0) count[b.pass]++;
  }
  return count;
}

// Beam 0 alone across the sequence wrap, at reset register values, as fast as the stream takes it
void test_seq_wrap(TopHarness& h) {
  SearchBench bench(h);
  bench.attach();
  h.stream.valid_gap_percent = 0;

  // Queue 200 spectra from 2^48 - 100 through 99
  const uint64_t first = seq_add(0, -100);
  h.progress("beam 0: 200 spectra of noise from sequence %llu through 99",
             (unsigned long long)first);
  for (int64_t k = 0; k < 200; k++) h.send(h.beamformer.spectrum_packet(0, seq_add(first, k)));

  // Wait for the search to go idle
  bench.settle(400000);
  uint32_t status = bench.read(MFRB_STATUS);
  h.check(status & MFRB_STATUS_SEARCH_IDLE, "STATUS 0x%02x without search idle after the wrap",
          status);

  // Check that blocks went on past the wrap in every pass the input reaches
  std::array<uint64_t, mfrb::kNumPasses> past = blocks_past_wrap(bench);
  uint32_t counted = bench.read(MFRB_CNT_BLOCKS);
  h.progress("CNT_BLOCKS %u, model %zu blocks, past the wrap %llu, %llu and %llu by pass",
             counted, bench.chain.blocks().size(), (unsigned long long)past[0],
             (unsigned long long)past[1], (unsigned long long)past[2]);
  h.check(past[0] > 0 && past[1] > 0, "model ran no block past the wrap");
  bench.compare();
}

// Four beams from different offsets below 2^48, with dispersed pulses in every
// pass on both sides of the wrap and across it
void test_seq_wrap_search(TopHarness& h) {
  SearchBench bench(h);
  bench.configure(fidelity_shadow());

  // Start every beam at its own offset, so that its epoch, its first block and
  // its row-statistics warm-up meet the wrap at a different point in each pass
  const uint64_t wrap = uint64_t(1) << mfrb::kSeqBits;
  const uint64_t offsets[] = {1700, 1431, 1302, 45};
  std::vector<uint64_t> starts;
  for (uint32_t beam = 0; beam < h.model.sizes().num_beams; beam++) {
    starts.push_back(wrap - offsets[beam % 4] - 3 * (beam / 4));
    h.progress("beam %u starts at sequence %llu", beam, (unsigned long long)starts.back());
  }
  bench.next_seq = starts[0];
  bench.skip = [&](uint32_t beam, uint64_t seq) { return seq < starts[beam]; };

  // Place pulses of passes 0, 1 and 2 with sweeps across the wrap, and later ones past it
  const double scale = sweep_scale(h);
  bench.sky.add(0, wrap + 150, 4, 450 * scale, 40);
  bench.sky.add(1, wrap + 60, 2, 200 * scale, 40);
  bench.sky.add(2, wrap + 40, 1, 90 * scale, 40);
  bench.sky.add(0, wrap + 900, 8, 300 * scale, 30);
  bench.sky.add(1, wrap + 800, 16, 480 * scale, 30);
  bench.sky.add(2, wrap + 1000, 3, 160 * scale, 30);
  bench.sky.add(3, wrap + 800, 5, 150 * scale, 40);
  for (const Pulse& p : bench.sky.pulses()) {
    h.progress("pulse %u beam %u: sweep %.0f from sequence %llu to %llu, width %u, S/N %.0f",
               p.id, p.beam, p.sweep, (unsigned long long)(p.first_sample() & mfrb::kSeqMask),
               (unsigned long long)(p.arrival & mfrb::kSeqMask), p.width, p.snr);
  }

  // Feed up to 300 samples below the wrap
  uint64_t end = std::max<uint64_t>(traffic_end(bench), wrap + 1300);
  bench.feed(wrap - 300 - bench.next_seq);

  // Commit an injector program in beam 2, effective just past the wrap
  const uint64_t injected = 400;
  h.write(MFRB_SH_INJ_CTRL(0), MFRB_INJ_ENABLE | MFRB_INJ_BEAM(2));
  h.write(MFRB_SH_INJ_START_LO(0), uint32_t(injected));
  h.write(MFRB_SH_INJ_START_HI(0), 0);
  h.write(MFRB_SH_INJ_SHAPE(0),
          MFRB_INJ_TRIAL(200) | MFRB_INJ_WIDTH(8) | MFRB_INJ_AMPLITUDE(7));
  mfrb::CommitDecision decision = h.commit(100);
  h.check(!decision.refused, "commit effective at sequence 100 refused, reason %u",
          decision.reason);

  // Feed on past the wrap and compare every record
  bench.feed(end - bench.next_seq);
  bench.settle(1500000);
  bench.compare();

  // Check the passes past the wrap and every pulse
  std::array<uint64_t, mfrb::kNumPasses> past = blocks_past_wrap(bench);
  h.progress("model blocks past the wrap: %llu, %llu and %llu by pass",
             (unsigned long long)past[0], (unsigned long long)past[1],
             (unsigned long long)past[2]);
  h.check(past[2] >= 8, "model ran %llu pass-2 blocks past the wrap", (unsigned long long)past[2]);
  uint32_t found = report_pulses(h, bench);
  h.check(found == bench.sky.pulses().size(), "%u of %zu pulses found across the wrap", found,
          bench.sky.pulses().size());

  // Check the injected pulse, whose sweep starts after the commit
  Pulse probe;
  probe.beam = 2;
  probe.arrival = injected;
  probe.width = 8;
  const Arrival* best = bench.best_candidate(probe);
  h.progress("injected pulse at %llu: candidate S/N %.2f, model S/N %.2f",
             (unsigned long long)injected, best ? SearchBench::snr_of(best->record) : 0.0,
             bench.model_snr(probe));
  h.check(best != nullptr, "no candidate near the injected pulse at sequence %llu",
          (unsigned long long)injected);
}

// Injector program placed relative to the sequence wrap
struct WrapProgram {
  uint32_t beam;
  int64_t arrival;
  uint32_t trial;
  uint32_t width;
  uint32_t amplitude;
};

// Sweep offsets of every channel edge by the injector rule, worked out here from
// the band edges rather than taken from the model
std::vector<int64_t> edge_offsets(uint32_t channels, int64_t sweep) {
  std::vector<int64_t> out(channels + 1);
  const long double low = std::pow((long double)kBandLow, -2.0L);
  const long double span = low - std::pow((long double)kBandHigh, -2.0L);
  for (uint32_t c = 0; c <= channels; c++) {
    long double edge = kBandLow + (kBandHigh - kBandLow) * c / channels;
    long double share = (low - std::pow(edge, -2.0L)) / span;
    int64_t fraction = int64_t(std::floor(share * 1048576.0L + 0.5L));
    if (c == channels) fraction = int64_t(1) << 20;
    out[c] = (sweep * fraction + (int64_t(1) << 19)) >> 20;
  }
  return out;
}

// Full-rate sweep of a unified trial
int64_t trial_sweep(uint32_t trial, uint32_t delays) {
  if (trial < delays) return trial;
  if (trial < delays * 3 / 2) return 2 * int64_t(trial) - delays;
  return 4 * int64_t(trial) - 4 * int64_t(delays);
}

// Four beams with injected pulses whose footprints cross the wrap: three arrive
// just below 2^48 at trials of passes 0, 1 and 2, and one arrives just after it
// with its sweep starting before it
void test_seq_wrap_inject(TopHarness& h) {
  SearchBench bench(h);
  const uint64_t wrap = uint64_t(1) << mfrb::kSeqBits;
  const uint32_t delays = h.model.sizes().num_delays;
  const uint32_t channels = h.model.sizes().num_channels;
  const uint32_t beams = h.model.sizes().num_beams;

  // Place one program a beam
  const std::vector<WrapProgram> programs = {
      {0, -6, delays * 3 / 4, 16, 4},
      {1, -9, delays + delays * 3 / 8, 24, 4},
      {2, -17, delays * 3 / 2 + delays * 3 / 8, 40, 3},
      {3, 150, delays * 3 / 2 + delays / 4, 12, 6},
  };
  std::map<uint32_t, uint32_t> shadow = fidelity_shadow();
  for (uint32_t p = 0; p < programs.size(); p++) {
    const WrapProgram& w = programs[p];
    uint64_t start = seq_add(0, w.arrival);
    shadow[MFRB_SH_INJ_CTRL(p)] = MFRB_INJ_ENABLE | MFRB_INJ_BEAM(w.beam);
    shadow[MFRB_SH_INJ_START_LO(p)] = uint32_t(start);
    shadow[MFRB_SH_INJ_START_HI(p)] = uint32_t(start >> 32) & 0xFFFF;
    shadow[MFRB_SH_INJ_SHAPE(p)] = MFRB_INJ_TRIAL(w.trial) | MFRB_INJ_WIDTH(w.width) |
                                   MFRB_INJ_AMPLITUDE(w.amplitude);
    h.progress("program %u: beam %u, arrival %llu, trial %u (sweep %lld), width %u, amplitude %u",
               p, w.beam, (unsigned long long)start, w.trial,
               (long long)trial_sweep(w.trial, delays), w.width, w.amplitude);
  }

  // Load the programs into bank 0 by the search reset
  bench.configure(shadow);

  // Start every beam at its own distance from the wrap, off the block grid of every pass
  const uint64_t offsets[] = {1517, 1890, 2341, 2063};
  std::vector<uint64_t> starts;
  uint64_t earliest = wrap;
  for (uint32_t beam = 0; beam < beams; beam++) {
    starts.push_back(wrap - offsets[beam % 4] - 5 * (beam / 4));
    earliest = std::min(earliest, starts.back());
    h.progress("beam %u starts at sequence %llu", beam, (unsigned long long)starts.back());
  }
  bench.next_seq = earliest;
  bench.skip = [&](uint32_t beam, uint64_t seq) { return seq < starts[beam]; };

  // Feed up to 700 samples below the wrap, ahead of every injected sample
  bench.feed(wrap - 700 - bench.next_seq);

  // Commit the same programs effective before the wrap. The reset-loaded set in
  // bank 0 has no effective sequence number to be above, so it is accepted.
  const uint64_t early = seq_add(0, -600);
  mfrb::CommitDecision early_commit = h.commit(early);
  h.check(!early_commit.refused, "commit effective at %llu refused, reason %u",
          (unsigned long long)early, early_commit.reason);

  // Commit a brighter pulse in beam 3 effective at sequence 1, so that it changes
  // amplitude at the wrap
  const uint32_t changed = 3;
  const uint32_t brighter = 8;
  const WrapProgram& last = programs[changed];
  h.write(MFRB_SH_INJ_SHAPE(changed), MFRB_INJ_TRIAL(last.trial) | MFRB_INJ_WIDTH(last.width) |
                                          MFRB_INJ_AMPLITUDE(brighter));
  mfrb::CommitDecision decision = h.commit(1);
  h.check(!decision.refused, "commit effective at sequence 1 refused, reason %u",
          decision.reason);
  h.progress("program %u takes amplitude %u from sequence 1 on", changed, brighter);

  // Check the model's injector against the rule on both sides of the wrap
  mfrb::InjectorModel injector(h.model.sizes());
  for (uint32_t p = 0; p < programs.size(); p++) {
    const WrapProgram& w = programs[p];
    int64_t sweep = trial_sweep(w.trial, delays);
    std::vector<int64_t> off = edge_offsets(channels, sweep);
    uint64_t before = 0;
    uint64_t after = 0;
    uint64_t wrong = 0;
    for (int64_t s = w.arrival - sweep - 4; s < w.arrival + int64_t(w.width) + 4; s++) {
      uint64_t seq = seq_add(0, s);
      std::vector<int8_t> samples(channels, 0);
      injector.apply(w.beam, seq, h.model.banks().set_for(seq), samples);
      uint32_t amplitude = (p == changed && s >= 1) ? brighter : w.amplitude;
      bool touched = false;
      for (uint32_t c = 0; c < channels; c++) {
        bool inside = w.arrival - off[c + 1] <= s && s < w.arrival - off[c] + int64_t(w.width);
        int32_t want = inside ? int32_t(amplitude) : 0;
        touched |= inside;
        if (samples[c] != want && wrong++ < 3) {
          h.check(false, "model injector beam %u sample %llu channel %u adds %d, rule %d", w.beam,
                  (unsigned long long)seq, c, int(samples[c]), want);
        }
      }
      if (touched) (s < 0 ? before : after)++;
    }
    h.progress("beam %u: the injected pulse covers %llu samples before the wrap and %llu after it",
               w.beam, (unsigned long long)before, (unsigned long long)after);
    h.check(wrong == 0, "model injector differs from the rule at %llu channel samples of beam %u",
            (unsigned long long)wrong, w.beam);
    h.check(before > 0 && after > 0, "injected pulse of beam %u does not cross the wrap", w.beam);
  }

  // Feed on across the wrap and compare every record and cut-out
  bench.feed(wrap + 900 - bench.next_seq);
  bench.settle(1500000);
  bench.compare();

  // Check that every pass ran blocks past the wrap
  std::array<uint64_t, mfrb::kNumPasses> past = blocks_past_wrap(bench);
  for (unsigned pass = 0; pass < mfrb::kNumPasses; pass++) {
    h.progress("pass %u: %llu model blocks past the wrap", pass, (unsigned long long)past[pass]);
    h.check(past[pass] > 0, "pass %u ran no block past the wrap", pass);
  }

  // Check a candidate, a trigger and a cut-out for every injected pulse
  uint32_t straddling = 0;
  for (const WrapProgram& w : programs) {
    Pulse probe;
    probe.beam = w.beam;
    probe.arrival = seq_add(0, w.arrival);
    probe.width = w.width;
    const Arrival* best = bench.best_candidate(probe);
    const Arrival* trigger = bench.first_trigger(probe);
    h.progress("beam %u pulse at %llu: candidate S/N %.2f trial %d, model S/N %.2f, trigger %s",
               w.beam, (unsigned long long)probe.arrival,
               best ? SearchBench::snr_of(best->record) : 0.0,
               best ? int(field(best->record.words[1], 52, 12)) : -1, bench.model_snr(probe),
               trigger ? "raised" : "none");
    h.check(best != nullptr, "no candidate near the injected pulse of beam %u", w.beam);
    h.check(trigger != nullptr, "no trigger near the injected pulse of beam %u", w.beam);

    for (const auto& cut : bench.chain.backend().cutouts()) {
      if (cut.beam != w.beam) continue;
      int64_t from_wrap = seq_diff(cut.span_start, 0);
      bool crosses = from_wrap < 0 && from_wrap + int64_t(cut.samples) > 0;
      straddling += crosses;
      h.progress("beam %u model cut-out of %llu samples from %lld relative to the wrap%s", w.beam,
                 (unsigned long long)cut.samples, (long long)from_wrap,
                 crosses ? ", across it" : "");
    }
  }
  h.check(straddling > 0, "no model cut-out spans the wrap");
}

// Configuration set that blanks one quarter of the band, so that the history
// ring shows which set each sample took. Effective samples are on the bench's
// unwrapped axis, where 2^48 follows 2^48 - 1.
struct BandSet {
  uint64_t eff;
  int quarter;
  uint32_t trial_thresh;
};

constexpr int kNoQuarter = -1;
constexpr int kSeveralQuarters = 4;
constexpr uint32_t kThreshNormal = 0x0800;
// S/N 64, above every pulse of these tests
constexpr uint32_t kThreshNone = 0x4000;

std::map<uint32_t, uint32_t> band_shadow(const TopHarness& h, const BandSet& set) {
  const uint32_t channels = h.model.sizes().num_channels;
  std::map<uint32_t, uint32_t> shadow = fidelity_shadow();
  for (uint32_t word = 0; word < channels / 32; word++) shadow[MFRB_SH_MASK(word)] = 0;
  if (set.quarter != kNoQuarter) {
    const uint32_t first = uint32_t(set.quarter) * channels / 4;
    for (uint32_t c = first; c < first + channels / 4; c++) {
      shadow[MFRB_SH_MASK(c / 32)] |= 1u << (c % 32);
    }
  }
  shadow[MFRB_SH_TRIAL_THRESH] = set.trial_thresh;
  return shadow;
}

void write_band_set(TopHarness& h, const BandSet& set) {
  for (const auto& entry : band_shadow(h, set)) h.write(entry.first, entry.second);
}

// Commit once the search model has run every durable block, so that none of its
// blocks meets a bank that this commit finds freed
mfrb::CommitDecision commit_at(TopHarness& h, SearchBench& bench, uint64_t eff) {
  h.wait_front_end_idle();
  bench.poll();
  return h.commit(eff & mfrb::kSeqMask);
}

// Reason 0 for an accepted commit
void expect_outcome(TopHarness& h, const mfrb::CommitDecision& decision, uint64_t eff,
                    uint32_t reason) {
  bool ok = decision.refused == (reason != 0) && (!decision.refused || decision.reason == reason);
  h.check(ok, "commit effective at %llu %s (reason %u), expected %s %u",
          (unsigned long long)(eff & mfrb::kSeqMask), decision.refused ? "refused" : "accepted",
          decision.refused ? decision.reason : 0, reason ? "refusal for reason" : "acceptance",
          reason);
}

// Valid banks are compared only where care has a bit set
void expect_commit_status(TopHarness& h, bool refused, uint32_t reason, uint32_t bank,
                          uint32_t valid, uint32_t care, const char* when) {
  uint32_t want = (refused ? 1u | (reason << 1) : 0u) | (bank << 4) | (valid << 8);
  uint32_t mask = MFRB_COMMIT_STATUS_REFUSED | MFRB_COMMIT_STATUS_PENDING | (3u << 4) |
                  (care << 8) | (refused ? 3u << 1 : 0u);
  uint32_t status = h.read(MFRB_COMMIT_STATUS);
  h.check((status & mask) == (want & mask),
          "COMMIT_STATUS 0x%03x %s, expected 0x%03x in bits 0x%03x", status, when, want & mask,
          mask);
  h.progress("COMMIT_STATUS 0x%03x %s", status, when);
}

void expect_bank_eff(TopHarness& h, uint32_t bank, uint64_t eff) {
  uint64_t value = h.read(MFRB_BANK_EFF_LO(bank)) |
                   (uint64_t(h.read(MFRB_BANK_EFF_HI(bank)) & 0xFFFF) << 32);
  h.check(value == (eff & mfrb::kSeqMask), "BANK_EFF of bank %u reads %llu, expected %llu", bank,
          (unsigned long long)value, (unsigned long long)(eff & mfrb::kSeqMask));
}

// Let the stream run dry and wait for the block to free a bank
void wait_bank_free(TopHarness& h, SearchBench& bench, uint32_t bank) {
  h.wait_front_end_idle();
  uint64_t start = h.cycle();
  while (MFRB_COMMIT_STATUS_VALID_BANKS(h.read(MFRB_COMMIT_STATUS)) >> bank & 1) {
    if (h.cycle() - start > 200000) {
      h.check(false, "bank %u still valid %llu cycles after the search went idle", bank,
              (unsigned long long)(h.cycle() - start));
      return;
    }
    bench.step(256);
  }
  h.progress("bank %u freed", bank);
}

// Each set applies from its effective sample up to the next set's. The history
// ring of every beam must show exactly the blank quarter of that set.
void check_band_sets(TopHarness& h, const std::vector<BandSet>& sets, uint64_t from, uint64_t to) {
  const uint32_t channels = h.model.sizes().num_channels;
  const uint32_t width = channels / 4;
  const uint64_t depth = h.model.sizes().ring_depth(0);
  const uint64_t base = h.ring_bases()[0];
  uint64_t wrong = 0;
  for (uint32_t beam = 0; beam < h.model.sizes().num_beams; beam++) {
    std::vector<uint64_t> matched(sets.size(), 0);
    size_t k = 0;
    for (uint64_t seq = from; seq < to; seq++) {
      while (k + 1 < sets.size() && sets[k + 1].eff <= seq) k++;
      uint64_t index = seq & mfrb::kSeqMask;
      uint64_t address = base + (beam * depth + (index & (depth - 1))) * channels;

      // Find the quarter whose every channel reads zero
      int blank = kNoQuarter;
      for (uint32_t quarter = 0; quarter < 4; quarter++) {
        bool zero = true;
        for (uint32_t c = quarter * width; c < (quarter + 1) * width && zero; c++) {
          zero = h.mem.peek(address + c) == 0;
        }
        if (zero) blank = blank == kNoQuarter ? int(quarter) : kSeveralQuarters;
      }
      if (blank == sets[k].quarter) {
        matched[k]++;
      } else if (wrong++ < 6) {
        h.check(false, "beam %u sample %llu: blank quarter %d, the set effective at %llu blanks %d",
                beam, (unsigned long long)index, blank,
                (unsigned long long)(sets[k].eff & mfrb::kSeqMask), sets[k].quarter);
      }
    }
    std::string counts;
    for (size_t j = 0; j < sets.size(); j++) {
      counts += " " + std::to_string(matched[j]) + " from " +
                std::to_string(sets[j].eff & mfrb::kSeqMask);
    }
    h.progress("beam %u: samples that took the expected set:%s", beam, counts.c_str());
  }
  h.check(wrong == 0, "%llu ring samples took another set than the rule gives",
          (unsigned long long)wrong);
}

// A pulse is found exactly when the set in force at its arrival detects
void check_pulses(TopHarness& h, SearchBench& bench, const std::vector<BandSet>& sets) {
  for (const Pulse& p : bench.sky.pulses()) {
    size_t k = 0;
    while (k + 1 < sets.size() && sets[k + 1].eff <= p.arrival) k++;
    bool detects = sets[k].trial_thresh != kThreshNone;
    const Arrival* best = bench.best_candidate(p);
    h.progress("pulse %u beam %u at %llu, set from %llu: candidate %s, S/N %.2f, model S/N %.2f",
               p.id, p.beam, (unsigned long long)(p.arrival & mfrb::kSeqMask),
               (unsigned long long)(sets[k].eff & mfrb::kSeqMask), best ? "found" : "none",
               best ? SearchBench::snr_of(best->record) : 0.0, bench.model_snr(p));
    h.check((best != nullptr) == detects, "pulse %u at %llu: %s, the set in force %s it", p.id,
            (unsigned long long)(p.arrival & mfrb::kSeqMask), best ? "found" : "not found",
            detects ? "detects" : "does not detect");
  }
}

// Back-end counters that compare() reads, cleared so that it can run again
void clear_backend_counters(TopHarness& h) {
  for (uint32_t addr = MFRB_CNT_CANDIDATES; addr <= MFRB_CNT_CUTOUT_TIMEOUT; addr += 4) {
    h.write(addr, 0);
  }
}

// Beams from 2^48 - 3,000, with the reset-loaded set in bank 0 and sets
// committed before the wrap and after it
void test_bank_wrap_commit(TopHarness& h) {
  SearchBench bench(h);
  const uint64_t wrap = uint64_t(1) << mfrb::kSeqBits;
  const uint64_t start = wrap - 3000;
  const double scale = sweep_scale(h);
  const std::vector<BandSet> sets = {{start, kNoQuarter, kThreshNormal},
                                     {wrap - 1200, 1, kThreshNormal},
                                     {wrap + 200, 2, kThreshNone},
                                     {wrap + 900, 3, kThreshNormal}};
  bench.configure(band_shadow(h, sets[0]));
  bench.next_seq = start;
  h.progress("every beam from sequence %llu", (unsigned long long)start);

  // Place a pulse inside every set, one of them across the wrap
  bench.sky.add(0, wrap - 1500, 4, 60 * scale, 40);
  bench.sky.add(1, wrap - 700, 2, 80 * scale, 40);
  bench.sky.add(2, wrap + 40, 3, 90 * scale, 40);
  bench.sky.add(3, wrap + 550, 4, 70 * scale, 40);
  bench.sky.add(0, wrap + 1300, 2, 60 * scale, 40);

  // Check the registers with the reset-loaded set alone
  bench.feed(400);
  h.wait_front_end_idle();
  expect_commit_status(h, false, 0, 0, 0x1, 0xF, "with the reset-loaded set alone");
  expect_bank_eff(h, 0, 0);

  // Refuse a set behind the stream
  mfrb::CommitDecision behind = commit_at(h, bench, start + 100);
  expect_outcome(h, behind, start + 100, 1);

  // Commit a set before the wrap and one after it
  write_band_set(h, sets[1]);
  expect_outcome(h, commit_at(h, bench, sets[1].eff), sets[1].eff, 0);
  expect_commit_status(h, false, 0, 1, 0x3, 0xF, "after the set before the wrap");
  write_band_set(h, sets[2]);
  expect_outcome(h, commit_at(h, bench, sets[2].eff), sets[2].eff, 0);
  expect_commit_status(h, false, 0, 2, 0x7, 0xF, "after the set past the wrap");
  expect_bank_eff(h, 0, 0);
  expect_bank_eff(h, 1, sets[1].eff);
  expect_bank_eff(h, 2, sets[2].eff);

  // Refuse a set between the two for reason 2
  mfrb::CommitDecision between = commit_at(h, bench, wrap - 1300);
  expect_outcome(h, between, wrap - 1300, 2);
  expect_commit_status(h, true, 2, 2, 0x7, 0xF, "after a refusal for reason 2");

  // Check that bank 0 stays until every beam has passed the first committed set
  bench.feed(wrap - 1250 - bench.next_seq);
  h.wait_front_end_idle();
  expect_commit_status(h, true, 2, 2, 0x7, 0x1, "with every beam short of the first committed set");
  bench.feed(wrap + 500 - bench.next_seq);
  wait_bank_free(h, bench, 0);

  // Commit the last set, which takes bank 0 as an ordinary bank
  write_band_set(h, sets[3]);
  expect_outcome(h, commit_at(h, bench, sets[3].eff), sets[3].eff, 0);
  expect_commit_status(h, false, 0, 0, 0x5, 0x5, "after the set that took bank 0");
  expect_bank_eff(h, 0, sets[3].eff);

  // Feed on, then compare every record and the set of every sample
  bench.feed(wrap + 1700 - bench.next_seq);
  bench.settle(1500000);
  bench.compare();
  check_band_sets(h, sets, start, wrap + 1700);
  check_pulses(h, bench, sets);
}

// A run between 2^47 and 2^48, where 0 is ahead of every sample, then a search
// reset and a second run across the wrap
void test_bank_wrap_search_reset(TopHarness& h) {
  const uint64_t wrap = uint64_t(1) << mfrb::kSeqBits;
  const uint64_t half = wrap / 2;
  const double scale = sweep_scale(h);

  // Run from 2^47 + 10 with one set committed ahead of the stream
  {
    SearchBench first(h);
    const std::vector<BandSet> sets = {{half + 10, kNoQuarter, kThreshNormal},
                                       {half + 800, 1, kThreshNormal}};
    first.configure(band_shadow(h, sets[0]));
    first.next_seq = half + 10;
    h.progress("first run: every beam from sequence %llu", (unsigned long long)first.next_seq);
    first.feed(600);
    h.wait_front_end_idle();
    expect_commit_status(h, false, 0, 0, 0x1, 0xF, "with the reset-loaded set alone");
    write_band_set(h, sets[1]);
    expect_outcome(h, commit_at(h, first, sets[1].eff), sets[1].eff, 0);
    expect_outcome(h, commit_at(h, first, half + 700), half + 700, 2);
    expect_commit_status(h, true, 2, 1, 0x3, 0xF, "after a refusal for reason 2");
    expect_bank_eff(h, 1, sets[1].eff);
    first.feed(half + 1200 - first.next_seq);
    first.settle(1500000);
    first.compare();
    check_band_sets(h, sets, half + 10, half + 1200);
  }

  // Reset the search with the beams started and two sets in the banks
  SearchBench second(h);
  const uint64_t start = wrap - 2600;
  const std::vector<BandSet> sets = {{start, kNoQuarter, kThreshNormal},
                                     {wrap - 900, 2, kThreshNormal},
                                     {wrap + 300, 3, kThreshNone}};
  clear_backend_counters(h);
  write_band_set(h, sets[0]);
  h.search_reset();
  second.adopt();
  expect_commit_status(h, false, 0, 0, 0x1, 0xF, "after the search reset");
  expect_bank_eff(h, 0, 0);

  // Start the beams again below the wrap and commit on both sides of it
  second.next_seq = start;
  h.progress("second run: every beam from sequence %llu", (unsigned long long)start);
  second.sky.add(0, wrap - 1100, 4, 60 * scale, 40);
  second.sky.add(1, wrap - 400, 2, 80 * scale, 40);
  second.sky.add(2, wrap + 40, 3, 90 * scale, 40);
  second.sky.add(3, wrap + 600, 4, 70 * scale, 40);
  second.feed(300);
  write_band_set(h, sets[1]);
  expect_outcome(h, commit_at(h, second, sets[1].eff), sets[1].eff, 0);
  write_band_set(h, sets[2]);
  expect_outcome(h, commit_at(h, second, sets[2].eff), sets[2].eff, 0);
  expect_commit_status(h, false, 0, 2, 0x7, 0xF, "after the commits of the second run");
  expect_bank_eff(h, 1, sets[1].eff);
  expect_bank_eff(h, 2, sets[2].eff);

  // Feed across the wrap and compare
  second.feed(wrap + 1000 - second.next_seq);
  second.settle(1500000);
  second.compare();
  check_band_sets(h, sets, start, wrap + 1000);
  check_pulses(h, second, sets);
}

// Small sequence numbers, where the rule gives what it always gave
void test_bank_small_seq(TopHarness& h) {
  SearchBench bench(h);
  const std::vector<BandSet> sets = {{1000, kNoQuarter, kThreshNormal}, {1700, 1, kThreshNormal}};
  bench.configure(band_shadow(h, sets[0]));
  bench.next_seq = sets[0].eff;
  bench.feed(400);
  expect_outcome(h, commit_at(h, bench, 1300), 1300, 1);
  write_band_set(h, sets[1]);
  expect_outcome(h, commit_at(h, bench, sets[1].eff), sets[1].eff, 0);
  expect_outcome(h, commit_at(h, bench, 1600), 1600, 2);
  expect_outcome(h, commit_at(h, bench, 1700), 1700, 2);
  expect_commit_status(h, true, 2, 1, 0x3, 0xF, "after a refusal for reason 2");
  bench.feed(2100 - bench.next_seq);
  bench.settle(1500000);
  bench.compare();
  check_band_sets(h, sets, sets[0].eff, 2100);
}

// Every bank in use near the wrap, then bank 0 freed and taken again
void test_bank_wrap_no_free(TopHarness& h) {
  SearchBench bench(h);
  const uint64_t wrap = uint64_t(1) << mfrb::kSeqBits;
  const uint64_t start = wrap - 1400;
  const std::vector<BandSet> sets = {{start, kNoQuarter, kThreshNormal},
                                     {wrap - 900, 1, kThreshNormal},
                                     {wrap - 500, 2, kThreshNormal},
                                     {wrap + 100, 3, kThreshNormal},
                                     {wrap + 500, 0, kThreshNormal}};
  bench.configure(band_shadow(h, sets[0]));
  bench.next_seq = start;
  h.progress("every beam from sequence %llu", (unsigned long long)start);
  bench.sky.add(1, wrap + 30, 4, 80 * sweep_scale(h), 40);
  bench.feed(300);

  // Fill banks 1 to 3
  for (uint32_t k = 1; k <= 3; k++) {
    write_band_set(h, sets[k]);
    expect_outcome(h, commit_at(h, bench, sets[k].eff), sets[k].eff, 0);
  }
  expect_commit_status(h, false, 0, 3, 0xF, 0xF, "with every bank in use");

  // Refuse for reason 3 alone, then with reason 2 and with reason 1 as well
  write_band_set(h, sets[4]);
  expect_outcome(h, commit_at(h, bench, sets[4].eff), sets[4].eff, 3);
  expect_commit_status(h, true, 3, 3, 0xF, 0xF, "after a refusal for reason 3");
  expect_outcome(h, commit_at(h, bench, wrap - 950), wrap - 950, 2);
  expect_outcome(h, commit_at(h, bench, wrap - 1200), wrap - 1200, 1);
  for (uint32_t k = 0; k < 4; k++) expect_bank_eff(h, k, k ? sets[k].eff : 0);

  // Free bank 0 and commit the refused set into it
  bench.feed(wrap - 600 - bench.next_seq);
  wait_bank_free(h, bench, 0);
  expect_outcome(h, commit_at(h, bench, sets[4].eff), sets[4].eff, 0);
  expect_commit_status(h, false, 0, 0, 0xF, 0xF, "after the set that took bank 0");
  expect_bank_eff(h, 0, sets[4].eff);

  // Feed across the wrap and compare
  bench.feed(wrap + 800 - bench.next_seq);
  bench.settle(1500000);
  bench.compare();
  check_band_sets(h, sets, start, wrap + 800);
  check_pulses(h, bench, sets);
}
}  // namespace

const std::vector<TestEntry>& search_test_list() {
  static const std::vector<TestEntry> tests = {
      {"search_normal", "noise and dispersed pulses, every record compared", test_normal},
      {"search_fidelity", "reported S/N against the ideal matched filter", test_fidelity},
      {"search_straddle", "a pulse across the pass-0 and pass-1 boundary", test_straddle},
      {"search_wide", "pulses wider than 64 samples", test_wide},
      {"search_gap_sweep", "sequence gaps inside the sweeps of pulses", test_gap_sweep},
      {"search_gap_one", "a gap of 1,024 samples in one beam, noise after it", test_gap_one},
      {"search_gap_all", "a gap of 1,024 samples in every beam, noise after it", test_gap_all},
      {"search_gap_queue", "more separate gaps in one beam than the trial unit queues",
       test_gap_queue},
      {"search_masked_beam", "a beam with every channel masked", test_masked_beam},
      {"search_storm_flood", "RFI storm and candidate flood with the output held",
       test_storm_flood},
      {"search_trigger_latency", "trigger latency of paced pulses", test_trigger_latency},
      {"search_bright", "full-scale pulses in a quiet sky, S/N at the top of its range",
       test_bright},
      {"seq_wrap", "beam 0 across the 48-bit sequence wrap at reset values", test_seq_wrap},
      {"seq_wrap_search", "four beams and pulses in every pass across the sequence wrap",
       test_seq_wrap_search},
      {"seq_wrap_inject", "injected pulses of every pass whose footprints cross the sequence wrap",
       test_seq_wrap_inject},
      {"bank_wrap_commit", "sets committed on both sides of the wrap after the reset-loaded set",
       test_bank_wrap_commit},
      {"bank_wrap_search_reset", "commits above 2^47, a search reset, then commits across the wrap",
       test_bank_wrap_search_reset},
      {"bank_small_seq", "commits at small sequence numbers after a reset", test_bank_small_seq},
      {"bank_wrap_no_free", "every bank in use near the wrap, then bank 0 freed and taken",
       test_bank_wrap_no_free},
  };
  return tests;
}
