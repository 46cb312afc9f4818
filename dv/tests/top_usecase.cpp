// Use-case tests at the top level

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <filesystem>
#include <fstream>
#include <functional>
#include <map>
#include <memory>
#include <numeric>
#include <random>
#include <string>
#include <vector>

#include "../../sw/mfrb_regs.h"
#include "Vmfrb_top.h"
#include "mfrb_model_inj.h"
#include "mfrb_search_model.h"
#include "tb_top.h"
#include "verilated.h"

namespace {

using mfrb::Record;
using mfrb::seq_add;
using mfrb::seq_diff;

constexpr uint32_t kPace = 300;
// RFI seed of mean 64.0 and scale 4.0, near the statistics of the noise
constexpr uint32_t kSeedWord = 0x04004000;
constexpr double kNoiseMean = 64.0;
constexpr double kNoiseSigma = 5.0;
// Software never releases a slot in these tests, so the ring is as long as it
// can be and the trigger rates keep admissions below it. Which beam took the
// last free slot would otherwise depend on timing.
constexpr uint32_t kSlots = 256;
constexpr uint32_t kSlotPages = 12;
constexpr uint32_t kLatencyLimit = 512;
constexpr double kRecallTarget = 0.95;
constexpr double kSnrFraction = 0.8;

// Normalized noise sigma at the reset gain, for sizing injected amplitudes
constexpr double kNormSigma = 3.75;
// Reset value of SH_RFI_CLIP with the zero-DM enable cleared
constexpr uint32_t kClipNoZeroDm = 0x00036A50;

uint64_t bits(uint64_t word, unsigned low, unsigned count) {
  return (word >> low) & ((uint64_t(1) << count) - 1);
}

double snr_of(const Record& r) { return double(bits(r.words[1], 32, 16)) / 256.0; }

std::string binary_dir() {
  return std::filesystem::read_symlink("/proc/self/exe").parent_path().string();
}

// Dispersed boxcar on the track of one DM trial, timed at the bottom of the band
struct Pulse {
  uint32_t id = 0;
  uint32_t beam = 0;
  uint64_t arrival = 0;
  uint32_t trial = 0;
  uint32_t width = 1;
  uint32_t sweep = 0;
  // ADC counts for a pulse in the stimulus, normalized LSB for an injected one
  double amplitude = 0;
  bool injected = false;
  bool counted = true;

  uint64_t first() const { return arrival - sweep; }
  uint64_t tail() const { return arrival + width - 1; }
  uint64_t window_start() const { return first() - 24; }
  uint64_t window_end() const { return tail() + 25; }
};

struct Taken {
  Record record;
  uint64_t cycle = 0;
  uint64_t newest = 0;
  int match = -1;
};

enum class Act { kSend, kSkip, kFlag, kSaturate };

class Bench {
 public:
  explicit Bench(TopHarness& h)
      : h_(h),
        beams_(h.model.sizes().num_beams),
        channels_(h.model.sizes().num_channels),
        tracks_(h.model.sizes()) {
    setup_.slots = kSlots;
    setup_.slot_pages = kSlotPages;
    shift.assign(beams_, 0);
    sent_.assign(beams_, 0);
    skipped_.assign(beams_, 0);
    first_seq_.assign(beams_, UINT64_MAX);
    restarts.assign(beams_, {});
    restart_chain();
  }

  std::vector<Pulse> pulses;
  uint64_t next_seq = 1000;
  uint32_t pace = kPace;
  std::function<Rfi(uint64_t)> storm;
  // Reshapes a stimulus spectrum before the pulses are added
  std::function<void(uint32_t, uint64_t, std::vector<uint8_t>&)> shape;
  std::function<Act(uint32_t, uint64_t)> plan;
  // Called once a period's packets are queued, before the period runs
  std::function<void(uint64_t)> during_period;
  // Polled through the pace of each period; feeding stops when it holds
  std::function<bool()> stop_when;
  std::vector<Taken> taken;
  // Sequence number of each beam ahead of next_seq, for beams that jumped
  std::vector<int64_t> shift;
  // Release every slot once its completion is taken, as software would
  bool release_on_completion = false;
  // Send the beams of a period in ascending order instead of a shuffled one
  bool in_order = false;
  // Epoch starts of each beam's later restarts, oldest first. Candidate peaks
  // may step back once at each, because a new epoch counts time again.
  std::vector<std::vector<uint64_t>> restarts;

  const mfrb::InjectorModel& tracks() const { return tracks_; }
  mfrb::SearchModel& chain() { return *chain_; }

  void noise(double mean, double sigma) {
    for (uint32_t beam = 0; beam < beams_; beam++) {
      h_.beamformer.noise(beam).mean = mean;
      h_.beamformer.noise(beam).sigma = sigma;
    }
  }

  // Load the slot ring, the seed and a shadow set into bank 0 through a search reset
  void configure(const std::map<uint32_t, uint32_t>& shadow, uint32_t seed = kSeedWord) {
    h_.write(MFRB_CONTROL, 0);
    h_.write(MFRB_CUTOUT_SLOTS, setup_.slots);
    h_.write(MFRB_CUTOUT_SLOT_SIZE, setup_.slot_pages);
    h_.write(MFRB_RFI_SEED, seed);
    for (const auto& entry : shadow) h_.write(entry.first, entry.second);
    h_.search_reset();
    restart_chain();
    cutout_base_ = uint64_t(h_.read(MFRB_CUTOUT_BASE)) << MFRB_PAGE_SHIFT;
  }

  // Fresh search model, as after a reset, with the slot setup of the registers
  void restart_chain() {
    chain_ = std::make_unique<mfrb::SearchModel>(h_.model.sizes());
    chain_->set_cutout(setup_);
  }

  // Slot ring only, while the block is still idle after power-on
  void set_slots() {
    h_.write(MFRB_CONTROL, 0);
    h_.write(MFRB_CUTOUT_SLOTS, setup_.slots);
    h_.write(MFRB_CUTOUT_SLOT_SIZE, setup_.slot_pages);
    h_.write(MFRB_CONTROL, MFRB_CONTROL_ENABLE);
  }

  void set_slot_setup(uint32_t slots, uint32_t pages) {
    setup_.slots = slots;
    setup_.slot_pages = pages;
  }
  uint32_t slots() const { return setup_.slots; }
  uint32_t slot_pages() const { return setup_.slot_pages; }

  Pulse& add(uint32_t beam, uint64_t arrival, uint32_t trial, uint32_t width, double amplitude,
             bool injected) {
    Pulse p;
    p.id = uint32_t(pulses.size());
    p.beam = beam;
    p.arrival = arrival;
    p.trial = trial;
    p.width = width;
    p.amplitude = amplitude;
    p.injected = injected;
    p.sweep = tracks_.offset(trial, channels_);
    pulses.push_back(p);
    return pulses.back();
  }

  uint64_t newest() const {
    return h_.model.ingest().newest_valid() ? h_.model.ingest().newest() - 1 : 0;
  }

  void step(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; i++) {
      h_.tick();
      pump();
      if (release_on_completion && released_ != release_written_) release_slots();
      if ((h_.cycle() & 127) == 0) poll();
    }
  }

  // Released slots counted from the segment start, and the register value then
  void set_release_origin(uint32_t origin) {
    release_origin_ = origin & 0xFF;
    released_ = 0;
    release_written_ = 0;
    chain_->set_release(0);
  }

  void poll() {
    chain_->poll(h_.model.frontend().rings(), h_.model.banks());
    if (chain_->errors() && !chain_error_shown_) {
      h_.check(false, "search model: %s", chain_->first_error().c_str());
      chain_error_shown_ = true;
    }
  }

  void pump() {
    for (uint8_t kind : {Record::kCandidate, Record::kTrigger, Record::kCutout}) {
      auto& queue = h_.sink.received(kind);
      while (!queue.empty()) {
        Taken t;
        t.record = queue.front();
        t.cycle = h_.cycle();
        t.newest = newest();
        queue.pop_front();
        if (kind == Record::kCutout) {
          check_cutout(t.record);
          released_++;
        }
        taken.push_back(t);
      }
    }
  }

  uint32_t read(uint32_t addr) {
    uint32_t value = h_.read(addr);
    pump();
    return value;
  }

  // Spectrum of the stimulus with every pulse in it that is not injected
  std::vector<uint8_t> spectrum(uint32_t beam, uint64_t seq, Rfi rfi) {
    std::vector<uint8_t> data = h_.beamformer.spectrum(beam, rfi);
    if (shape) shape(beam, seq, data);
    for (const Pulse& p : pulses) {
      if (p.injected || p.beam != beam || seq < p.first() || seq > p.tail()) continue;
      for (uint32_t c = 0; c < channels_; c++) {
        int64_t since = seq_diff(seq, p.arrival - tracks_.offset(p.trial, c));
        if (since < 0 || since >= int64_t(p.width)) continue;
        data[c] = uint8_t(std::clamp<long>(std::lround(data[c] + p.amplitude), 0, 255));
      }
    }
    return data;
  }

  // A spectrum already sent, again
  void resend(uint32_t beam, uint64_t seq) {
    h_.send(h_.beamformer.packet(beam, seq, spectrum(beam, seq, Rfi::kNone)));
    duplicates_++;
  }

  // Send periods at the pace, without letting the input queue build up
  bool feed(uint64_t periods) {
    std::vector<uint32_t> order(beams_);
    std::iota(order.begin(), order.end(), 0);
    for (uint64_t period = 0; period < periods; period++) {
      uint64_t begin = h_.cycle();
      while (h_.stream.queued() > beams_) step(16);

      if (in_order) {
        std::iota(order.begin(), order.end(), 0);
      } else {
        std::shuffle(order.begin(), order.end(), h_.beamformer.rng());
      }
      Rfi rfi = storm ? storm(next_seq) : Rfi::kNone;
      for (uint32_t beam : order) {
        uint64_t seq = mfrb::seq_add(next_seq, shift[beam]);
        Act act = plan ? plan(beam, seq) : Act::kSend;
        if (act == Act::kSkip) {
          skipped_[beam]++;
          continue;
        }
        Rfi kind = act == Act::kSaturate ? Rfi::kSaturate : rfi;
        std::vector<uint8_t> data = spectrum(beam, seq, kind);
        uint16_t flags = act == Act::kFlag ? MFRB_UFLAG_BAD : 0;
        h_.send(h_.beamformer.packet(beam, seq, data, flags));
        if (first_seq_[beam] == UINT64_MAX) first_seq_[beam] = seq;
        sent_[beam]++;
      }
      if (during_period) during_period(next_seq);
      next_seq++;

      // Hold the period to its pace
      bool stop = false;
      while (h_.cycle() - begin < pace && !stop) {
        stop = stop_when && stop_when();
        if (!stop) step(stop_when ? 1 : pace - (h_.cycle() - begin));
      }
      if (stop) {
        stop_when = nullptr;
        return true;
      }
      if (next_seq % 500 == 0) {
        h_.progress("sample %llu sent, %zu model blocks, %zu records taken",
                    (unsigned long long)next_seq, chain_->blocks().size(), taken.size());
      }
    }
    return false;
  }

  // Send until the last pulse has passed and the search has seen it
  void feed_to_end(uint64_t tail_margin = 400) {
    uint64_t end = next_seq;
    for (const Pulse& p : pulses) {
      end = std::max(end, mfrb::seq_add(p.tail() + tail_margin, -shift[p.beam]));
    }
    feed(end - next_seq);
  }

  // Wait until the stream has drained and every durable block has run
  void wait_idle() {
    uint64_t start = h_.cycle();
    while (!h_.stream.idle() && h_.cycle() - start < 4000000) step(64);
    const uint32_t idle = MFRB_STATUS_FRONT_END_IDLE | MFRB_STATUS_SEARCH_IDLE |
                          MFRB_STATUS_MM_IDLE;
    while ((read(MFRB_STATUS) & idle) != idle) {
      if (h_.cycle() - start > 6000000) {
        h_.check(false, "search not idle after %llu cycles, STATUS 0x%02x",
                 (unsigned long long)(h_.cycle() - start), read(MFRB_STATUS));
        break;
      }
      step(256);
    }
    poll();
  }

  // Wait until the stream has taken every queued packet, and give the model its samples
  void wait_taken() {
    uint64_t start = h_.cycle();
    while (!h_.stream.idle() && h_.cycle() - start < 400000) step(16);
    h_.check(h_.stream.idle(), "input not taken after %llu cycles",
             (unsigned long long)(h_.cycle() - start));
    poll();
  }

  // Wait for the search and the cut-out DMA to finish what is due
  void settle() {
    h_.progress("waiting for the search to go idle");
    uint64_t start = h_.cycle();
    wait_idle();

    // Let the output run free until the model's completions are in
    h_.sink.ready_percent = 100;
    uint64_t quiet_from = h_.cycle();
    size_t seen = taken.size();
    while (h_.cycle() - quiet_from < 20000) {
      step(500);
      if (taken.size() != seen) {
        seen = taken.size();
        quiet_from = h_.cycle();
      }
      if (count(Record::kCutout) >= chain_->completions() && h_.cycle() - quiet_from > 4000) break;
    }
    poll();
    h_.progress("search idle after %llu cycles, %zu records taken",
                (unsigned long long)(h_.cycle() - start), taken.size());
  }

  size_t count(uint8_t kind) const {
    size_t n = 0;
    for (const Taken& t : taken) n += t.record.kind() == kind;
    return n;
  }

  // Compare the records taken with the model; a cut short segment may miss its tail
  void compare(bool whole) {
    uint64_t full_drops[5] = {0, 0, 0, 0, 0};
    for (uint32_t beam = 0; beam < beams_; beam++) {
      std::vector<Record> cands;
      std::vector<Record> trigs;
      std::vector<Record> dones;
      for (size_t i = 0; i < chain_->candidates(beam); i++) {
        cands.push_back(chain_->candidate(beam, i));
      }
      for (size_t i = 0; i < chain_->triggers(beam); i++) trigs.push_back(chain_->trigger(beam, i));
      for (const auto& cut : chain_->backend().cutouts()) {
        if (cut.beam == beam) dones.push_back(mfrb::completion_record(cut, cut.status, channels_));
      }
      full_drops[Record::kCandidate] += match(Record::kCandidate, beam, cands, whole);
      full_drops[Record::kTrigger] += match(Record::kTrigger, beam, trigs, whole);
      uint64_t lost = match(Record::kCutout, beam, dones, whole);
      h_.check(!whole || lost == 0, "beam %u: %llu cut-out completions missing", beam,
               (unsigned long long)lost);
      check_time_order(beam);
    }
    check_slots();
    if (!whole) {
      h_.progress("segment compared: %zu records taken, every one as the model has it",
                  taken.size());
      return;
    }

    // Back-end counters
    const mfrb::be::Counts& counts = chain_->backend().counts();
    struct Expected {
      uint32_t addr;
      const char* name;
      uint64_t value;
    };
    const Expected expected[] = {
        {MFRB_CNT_CANDIDATES, "CNT_CANDIDATES", count(Record::kCandidate)},
        {MFRB_CNT_TRIGGERS, "CNT_TRIGGERS", count(Record::kTrigger)},
        {MFRB_CNT_CAND_DROP_RATE, "CNT_CAND_DROP_RATE", counts.cand_drop_rate},
        {MFRB_CNT_CAND_DROP_FULL, "CNT_CAND_DROP_FULL", full_drops[Record::kCandidate]},
        {MFRB_CNT_TRIG_DROP_RATE, "CNT_TRIG_DROP_RATE", counts.trig_drop_rate},
        {MFRB_CNT_TRIG_DROP_FULL, "CNT_TRIG_DROP_FULL", full_drops[Record::kTrigger]},
        {MFRB_CNT_CLUSTER_EVICT, "CNT_CLUSTER_EVICT", counts.evict},
        {MFRB_CNT_LATE_DROP, "CNT_LATE_DROP", counts.late_drop},
        {MFRB_CNT_CUTOUT_DONE, "CNT_CUTOUT_DONE", counts.admitted - counts.cut_incomplete -
                                                      counts.cut_timeout},
        {MFRB_CNT_CUTOUT_REFUSED, "CNT_CUTOUT_REFUSED", counts.refused_time + counts.refused_slot},
        {MFRB_CNT_CUTOUT_INCOMPLETE, "CNT_CUTOUT_INCOMPLETE", counts.cut_incomplete},
        {MFRB_CNT_CUTOUT_TIMEOUT, "CNT_CUTOUT_TIMEOUT", counts.cut_timeout},
        {MFRB_CNT_BLOCKS, "CNT_BLOCKS", chain_->blocks().size()},
    };
    for (const Expected& e : expected) {
      uint32_t value = read(e.addr);
      h_.check(value == e.value, "%s reads %u, model %llu", e.name, value,
               (unsigned long long)e.value);
    }
    uint32_t fill = (read(MFRB_CUTOUT_FILL) - fill_base_) & 0xFF;
    h_.check(fill == chain_->backend().fill(), "CUTOUT_FILL grew by %u, model %u", fill,
             chain_->backend().fill());
    h_.progress("compared %zu candidates, %zu triggers, %zu completions, %llu cut-out bytes; "
                "full-queue drops %llu candidates and %llu triggers, rate drops %llu and %llu, "
                "evictions %llu, late drops %llu",
                count(Record::kCandidate), count(Record::kTrigger), count(Record::kCutout),
                (unsigned long long)cutout_bytes_,
                (unsigned long long)full_drops[Record::kCandidate],
                (unsigned long long)full_drops[Record::kTrigger],
                (unsigned long long)counts.cand_drop_rate,
                (unsigned long long)counts.trig_drop_rate,
                (unsigned long long)counts.evict, (unsigned long long)counts.late_drop);
    last_full_drops_ = full_drops[Record::kCandidate] + full_drops[Record::kTrigger];
  }

  uint64_t last_full_drops() const { return last_full_drops_; }

  uint64_t slot_address(uint32_t slot) const {
    return cutout_base_ + uint64_t(slot) * setup_.slot_pages * 4096;
  }

  // Every plane slot the model has written equals memory, so the row statistics that
  // normalized it agree. Call it with the search idle.
  void check_plane(const char* when) {
    const mfrb::be::Model& model = chain_->backend();
    const uint32_t rows = model.dims().rows();
    uint64_t compared = 0;
    uint64_t wrong = 0;
    for (uint32_t beam = 0; beam < beams_; beam++) {
      for (uint32_t slot = 0; slot < 4; slot++) {
        for (uint32_t u = 0; u < rows; u++) {
          if (model.plane_block(beam, slot, u) < 0) continue;
          const auto& want = model.plane_slot(beam, slot, u);
          uint64_t addr = model.plane_addr(beam, slot, u);
          for (uint32_t j = 0; j < want.size(); j++) {
            uint8_t have = h_.mem.peek(addr + j);
            compared++;
            if (have != want[j] && wrong++ < 4) {
              h_.check(false, "plane %s: beam %u slot %u trial %u sample %u (block %lld): 0x%02x, "
                       "model 0x%02x", when, beam, slot, u, j,
                       (long long)model.plane_block(beam, slot, u), have, want[j]);
            }
          }
        }
      }
    }
    h_.check(wrong == 0, "plane %s: %llu of %llu bytes differ", when, (unsigned long long)wrong,
             (unsigned long long)compared);
    h_.progress("plane %s: compared %llu bytes", when, (unsigned long long)compared);
  }

  // Every spectrum sent is counted once, as data, flagged, or dropped as a duplicate
  void check_consumed() {
    uint64_t sent = 0;
    uint64_t span = 0;
    uint64_t holes = 0;
    for (uint32_t beam = 0; beam < beams_; beam++) {
      const mfrb::BeamTrack& t = h_.model.ingest().track(beam);
      sent += sent_[beam];
      holes += skipped_[beam];
      if (t.started && first_seq_[beam] != UINT64_MAX) span += t.expected - first_seq_[beam];
    }
    uint64_t spectra = read(MFRB_CNT_SPECTRA);
    uint64_t flagged = read(MFRB_CNT_FLAGGED);
    uint64_t gaps = read(MFRB_CNT_GAP_SAMPLES);
    uint64_t lag = read(MFRB_CNT_LAG_SAMPLES);
    uint64_t dups = read(MFRB_CNT_DUP);
    h_.progress("sent %llu spectra, %llu missing and %llu duplicates; block took %llu with data, "
                "%llu flagged, %llu gap and %llu lag samples, %llu duplicates",
                (unsigned long long)sent, (unsigned long long)holes,
                (unsigned long long)duplicates_, (unsigned long long)spectra,
                (unsigned long long)flagged, (unsigned long long)gaps, (unsigned long long)lag,
                (unsigned long long)dups);
    h_.check(spectra + flagged == sent, "%llu spectra sent, %llu taken with data or flagged",
             (unsigned long long)sent, (unsigned long long)(spectra + flagged));
    h_.check(dups == duplicates_, "%llu duplicates sent, CNT_DUP %llu",
             (unsigned long long)duplicates_, (unsigned long long)dups);
    h_.check(spectra + flagged + gaps + lag == span,
             "sequence numbers covered %llu, spectra and missing samples %llu",
             (unsigned long long)span, (unsigned long long)(spectra + flagged + gaps + lag));
  }

  // Best candidate near a pulse, null when there is none
  const Taken* best_candidate(const Pulse& p) const {
    const Taken* best = nullptr;
    for (const Taken& t : taken) {
      if (t.record.kind() == Record::kCandidate && near(p, t.record) &&
          (!best || snr_of(t.record) > snr_of(best->record))) {
        best = &t;
      }
    }
    return best;
  }

  const Taken* first_trigger(const Pulse& p) const {
    for (const Taken& t : taken) {
      if (t.record.kind() == Record::kTrigger && near(p, t.record)) return &t;
    }
    return nullptr;
  }

  double model_snr(const Pulse& p) const {
    double best = 0;
    for (size_t i = 0; i < chain_->candidates(p.beam); i++) {
      Record r = chain_->candidate(p.beam, i);
      if (near(p, r)) best = std::max(best, snr_of(r));
    }
    return best;
  }

  // Model candidate of the pulse's beam nearest to its arrival, for the list of misses
  std::string nearest_model_candidate(const Pulse& p) const {
    std::string best = "none";
    uint64_t best_distance = UINT64_MAX;
    for (size_t i = 0; i < chain_->candidates(p.beam); i++) {
      Record r = chain_->candidate(p.beam, i);
      int64_t distance = seq_diff(r.seq(), p.arrival);
      uint64_t magnitude = uint64_t(distance < 0 ? -distance : distance);
      if (magnitude < best_distance) {
        best_distance = magnitude;
        best = r.text();
      }
    }
    return best;
  }

  static bool near(const Pulse& p, const Record& r) {
    int64_t from_arrival = seq_diff(r.seq(), p.arrival);
    return r.beam() == p.beam && from_arrival >= -32 && from_arrival <= int64_t(p.width) + 96;
  }

  // Start a new segment after a reset; the records so far are checked.
  // A search reset keeps CUTOUT_FILL, so the segment counts from its value.
  void new_segment(uint32_t fill_base) {
    taken.clear();
    restart_chain();
    chain_error_shown_ = false;
    fill_base_ = fill_base;
  }

  void set_fill_base(uint32_t fill_base) { fill_base_ = fill_base; }

 private:
  // Slot indices are given by admission order across beams, so they are checked apart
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

  // Match in order; a model record passed over counts as dropped on a full queue
  uint64_t match(uint8_t kind, uint32_t beam, const std::vector<Record>& want, bool whole) {
    size_t next = 0;
    uint64_t passed = 0;
    for (Taken& t : taken) {
      if (t.record.kind() != kind || t.record.beam() != beam) continue;
      size_t k = next;
      while (k < want.size() && !same(kind, want[k], t.record)) k++;
      if (k == want.size()) {
        h_.check(false, "beam %u kind %u record at cycle %llu: got %s, model next %s", beam, kind,
                 (unsigned long long)t.cycle, t.record.text().c_str(),
                 next < want.size() ? want[next].text().c_str() : "none");
        continue;
      }
      passed += k - next;
      t.match = int(k);
      next = k + 1;
    }
    if (whole) {
      passed += want.size() - next;
      for (size_t k = next; k < want.size() && k < next + 2; k++) {
        h_.progress("beam %u kind %u: model record not seen %s", beam, kind,
                    want[k].text().c_str());
      }
    }
    return passed;
  }

  void check_time_order(uint32_t beam) {
    const Taken* last = nullptr;
    size_t epoch = 0;
    for (const Taken& t : taken) {
      if (t.record.beam() != beam || t.record.kind() != Record::kCandidate) continue;
      bool back = last && seq_diff(t.record.seq(), last->record.seq()) < 0;
      if (back && epoch < restarts[beam].size() &&
          seq_diff(t.record.seq(), restarts[beam][epoch]) >= 0) {
        epoch++;
      } else if (last) {
        h_.check(!back,
                 "beam %u: candidate peak %llu at cycle %llu after peak %llu", beam,
                 (unsigned long long)t.record.seq(), (unsigned long long)t.cycle,
                 (unsigned long long)last->record.seq());
      }
      last = &t;
    }
  }

  // Completions leave in admission order, so their slots count up from the first
  void check_slots() {
    int64_t expect = -1;
    for (const Taken& t : taken) {
      if (t.record.kind() != Record::kCutout) continue;
      uint32_t slot = uint32_t(bits(t.record.words[1], 48, 8));
      if (expect >= 0) {
        h_.check(slot == uint32_t(expect), "completion at cycle %llu in slot %u, admission order "
                 "gives %lld", (unsigned long long)t.cycle, slot, (long long)expect);
      }
      expect = (slot + 1) % setup_.slots;
    }
  }

  // Every byte of a completed cut-out equals the model's normalized filterbank
  void check_cutout(const Record& r) {
    if (r.words.size() != 3 || bits(r.words[1], 56, 8) != 0) return;
    uint32_t slot = uint32_t(bits(r.words[1], 48, 8));
    uint64_t first = bits(r.words[1], 0, 48);
    uint64_t bytes = bits(r.words[2], 0, 32);
    uint64_t base = cutout_base_ + uint64_t(slot) * setup_.slot_pages * 4096;
    const mfrb::RingImage& rings = h_.model.frontend().rings();
    const mfrb::RingTrack& track = rings.track(r.beam(), 0);
    uint64_t valid_from = rings.valid_from(r.beam(), 0);
    uint64_t wrong = 0;
    uint64_t unchecked = 0;
    for (uint64_t k = 0; k < bytes; k++) {
      uint64_t sample = first + k / channels_;
      uint32_t channel = uint32_t(k % channels_);
      if (sample >= track.next || (sample >= track.epoch && sample < valid_from)) {
        unchecked++;
        continue;
      }
      uint8_t want = 0;
      if (sample >= track.epoch) want = uint8_t(rings.sample(r.beam(), 0, sample, channel));
      uint8_t have = h_.mem.peek(base + k);
      if (want != have && wrong++ < 3) {
        h_.check(false, "cut-out of beam %u slot %u byte %llu (sample %llu): 0x%02x, model 0x%02x",
                 r.beam(), slot, (unsigned long long)k, (unsigned long long)sample, have, want);
      }
    }
    h_.check(unchecked == 0, "cut-out of beam %u from %llu: %llu bytes outside the model ring",
             r.beam(), (unsigned long long)first, (unsigned long long)unchecked);
    cutout_bytes_ += bytes - unchecked;
  }

  void release_slots() {
    release_written_ = released_;
    chain_->set_release(released_);
    h_.write(MFRB_CUTOUT_RELEASE, (release_origin_ + released_) & 0xFF);
  }

  TopHarness& h_;
  uint32_t beams_;
  uint32_t channels_;
  mfrb::InjectorModel tracks_;
  mfrb::CutoutSetup setup_;
  std::unique_ptr<mfrb::SearchModel> chain_;
  uint64_t cutout_base_ = uint64_t(0x31000) << MFRB_PAGE_SHIFT;
  uint64_t cutout_bytes_ = 0;
  uint64_t last_full_drops_ = 0;
  uint64_t duplicates_ = 0;
  uint32_t fill_base_ = 0;
  uint32_t release_origin_ = 0;
  uint32_t released_ = 0;
  uint32_t release_written_ = 0;
  bool chain_error_shown_ = false;
  std::vector<uint64_t> sent_;
  std::vector<uint64_t> skipped_;
  std::vector<uint64_t> first_seq_;
};

// Warm-up covers the row-statistics seeding of pass 2
uint64_t warm_up(const TopHarness& h) {
  return std::max<uint64_t>(1200, (h.model.sizes().num_delays / 32 + 6) * 128);
}

// Trials of a pass: pass 0 from D/4, pass 1 across its range and pass 2 in the
// lower half of its range, which keeps the sweeps and the run time short
uint32_t draw_trial(std::mt19937_64& rng, uint32_t pass, uint32_t delays) {
  const uint32_t low[] = {delays / 4, delays, delays * 3 / 2};
  const uint32_t high[] = {delays - 1, delays * 3 / 2 - 1, delays * 7 / 4 - 1};
  return std::uniform_int_distribution<uint32_t>(low[pass], high[pass])(rng);
}

// Samples after the start of traffic at which a pass reports detections
uint64_t pass_ready(const TopHarness& h, uint32_t pass) {
  return (h.model.sizes().num_delays / 32 + 6) * (uint64_t(32) << pass);
}

// Raw amplitude in ADC counts for an S/N over the whole band
double raw_amplitude(const TopHarness& h, double snr, uint32_t width) {
  return snr * kNoiseSigma / std::sqrt(double(h.model.sizes().num_channels) * width);
}

void report_latency(TopHarness& h, Bench& bench, const std::vector<uint32_t>& ids) {
  uint64_t worst = 0;
  double total = 0;
  uint32_t measured = 0;
  for (uint32_t id : ids) {
    const Pulse& p = bench.pulses[id];
    const Taken* trigger = bench.first_trigger(p);
    h.check(trigger != nullptr, "pulse %u in beam %u raised no trigger", p.id, p.beam);
    if (!trigger) continue;
    int64_t latency = seq_diff(trigger->newest, p.tail());
    h.progress("pulse %u beam %u trial %u width %u sweep %u: trigger at trial %llu, %lld periods "
               "after the tail",
               p.id, p.beam, p.trial, p.width, p.sweep,
               (unsigned long long)bits(trigger->record.words[1], 52, 12), (long long)latency);
    h.check(latency <= int64_t(kLatencyLimit), "pulse %u: trigger %lld periods after the tail",
            p.id, (long long)latency);
    worst = std::max<uint64_t>(worst, uint64_t(std::max<int64_t>(latency, 0)));
    total += double(latency);
    measured++;
  }
  h.progress("trigger latency: mean %.1f, worst %llu periods over %u pulses (limit %u)",
             measured ? total / measured : 0.0, (unsigned long long)worst, measured,
             kLatencyLimit);
}

// Tests

void test_bad_input(TopHarness& h) {
  Bench bench(h);
  bench.noise(kNoiseMean, kNoiseSigma);
  bench.configure({{MFRB_SH_CLUS_LINK, 0}, {MFRB_SH_RATE, 0x0010FFFF}});
  std::mt19937_64 rng(h.seed() * 37 + 11);
  const uint32_t beams = h.model.sizes().num_beams;
  const uint32_t delays = h.model.sizes().num_delays;

  // Candidate flood: short pulses in passes 0 and 1 every few samples in every beam
  uint64_t flood_from = bench.next_seq + pass_ready(h, 1);
  for (uint32_t beam = 0; beam < beams; beam++) {
    for (uint32_t k = 0; k < 120; k++) {
      uint32_t trial = draw_trial(rng, k % 2, delays);
      uint32_t width = 1u << (k % 3);
      double snr = std::uniform_real_distribution<double>(15, 40)(rng);
      uint64_t arrival = flood_from + 6 * k + rng() % 5 + 260;
      bench.add(beam, arrival, trial, width, raw_amplitude(h, snr, width), false);
    }
  }

  // Storms in every beam at once, saturation, missing, flagged and duplicated spectra
  uint64_t storm_from = flood_from + 100;
  bench.storm = [storm_from](uint64_t seq) {
    if (seq < storm_from || seq >= storm_from + 300) return Rfi::kNone;
    const Rfi kinds[] = {Rfi::kNarrowband, Rfi::kBroadband, Rfi::kZeroDm};
    return kinds[(seq - storm_from) / 100];
  };
  uint64_t faults_from = storm_from + 300;
  bench.plan = [faults_from](uint32_t beam, uint64_t seq) {
    if (seq < faults_from || seq >= faults_from + 400) return Act::kSend;
    uint64_t at = seq - faults_from;
    if (at % 37 == beam * 3) return Act::kSkip;
    if (at % 53 == beam * 5 + 1) return Act::kFlag;
    if (at >= 200 + 20 * beam && at < 210 + 20 * beam) return Act::kSaturate;
    return Act::kSend;
  };
  bench.during_period = [&](uint64_t seq) {
    if (seq < faults_from + 10 || seq >= faults_from + 400 || seq % 29 != 0) return;
    uint32_t beam = uint32_t(seq / 29) % beams;
    bench.resend(beam, seq - 2 - seq % 7);
  };
  h.progress("RFI storms, faults and a flood of %zu pulses in every beam", bench.pulses.size());
  bench.feed(flood_from + 260 - bench.next_seq);

  // Hold the output stream while the flood runs
  h.progress("output stream held for 500 periods");
  h.sink.ready_percent = 0;
  bench.feed(500);
  h.sink.ready_percent = 70;
  bench.feed_to_end();
  bench.settle();
  bench.compare(true);
  bench.check_consumed();
  h.check(bench.last_full_drops() > 0, "the flood never filled a queue");
}

// Injected pulses, one program a beam, committed round by round while the stream runs
struct Round {
  uint64_t eff = 0;
  std::vector<uint32_t> pulse_ids;
};

void program_pulse(TopHarness& h, uint32_t program, const Pulse& p, uint32_t amplitude) {
  h.write(MFRB_SH_INJ_CTRL(program), 1 | (p.beam << 8));
  h.write(MFRB_SH_INJ_START_LO(program), uint32_t(p.arrival));
  h.write(MFRB_SH_INJ_START_HI(program), uint32_t(p.arrival >> 32) & 0xFFFF);
  h.write(MFRB_SH_INJ_SHAPE(program), p.trial | (p.width << 12) | (amplitude << 24));
}

// Normalized spectra of one beam and sample, without and with the injected pulses
using Tap = std::pair<std::vector<int8_t>, std::vector<int8_t>>;
using TapMap = std::map<std::pair<uint32_t, uint64_t>, Tap>;

// Ideal S/N of each injected pulse from the normalized spectra without and with it
std::map<uint32_t, double> ideal_snr(TopHarness& h, Bench& bench, const TapMap& taps,
                                     bool zero_dm) {
  const uint32_t channels = h.model.sizes().num_channels;
  std::string stem = binary_dir() + "/" + h.test() + "_" + std::to_string(h.seed());
  {
    std::ofstream meta(stem + "_meta.csv");
    std::ofstream data(stem + "_data.bin", std::ios::binary);
    meta << "pulse,trial,width,start,window\n";
    for (const Pulse& p : bench.pulses) {
      if (!p.injected || !p.counted) continue;
      uint64_t window = p.window_end() - p.window_start();
      meta << p.id << "," << p.trial << "," << p.width << "," << (p.arrival - p.window_start())
           << "," << window << "\n";
      std::vector<int8_t> zeros(channels, 0);
      for (int side = 0; side < 2; side++) {
        for (uint64_t seq = p.window_start(); seq < p.window_end(); seq++) {
          auto it = taps.find({p.beam, seq});
          const std::vector<int8_t>& row =
              it == taps.end() ? zeros : (side == 0 ? it->second.first : it->second.second);
          data.write(reinterpret_cast<const char*>(row.data()), channels);
        }
      }
    }
  }
  std::string command = "python3 dv/tests/usecase_snr.py --channels " + std::to_string(channels) +
                        " --delays " + std::to_string(h.model.sizes().num_delays) +
                        (zero_dm ? " --zero-dm " : " ") + stem + "_meta.csv " + stem + "_data.bin";
  h.progress("running %s", command.c_str());
  std::map<uint32_t, double> ideal;
  FILE* pipe = popen(command.c_str(), "r");
  h.check(pipe != nullptr, "could not start usecase_snr.py");
  if (pipe) {
    unsigned id = 0;
    double value = 0;
    while (std::fscanf(pipe, "%u %lf", &id, &value) == 2) ideal[id] = value;
    int status = pclose(pipe);
    h.check(status == 0, "usecase_snr.py failed with status %d", status);
  }
  return ideal;
}

void run_reconfig(TopHarness& h, bool zero_dm) {
  Bench bench(h);
  bench.noise(kNoiseMean, kNoiseSigma);

  // Turn zero-DM off, keeping clipping and the automatic mask
  std::map<uint32_t, uint32_t> shadow = {{MFRB_SH_RATE, 0x00400040}};
  if (!zero_dm) shadow[MFRB_SH_RFI_CLIP] = kClipNoZeroDm;
  bench.configure(shadow);
  std::mt19937_64 rng(h.seed() * 41 + 13);
  const uint32_t beams = h.model.sizes().num_beams;
  const uint32_t delays = h.model.sizes().num_delays;

  // Keep the normalized spectra around every injected pulse for the ideal S/N
  TapMap taps;
  h.model.set_frontend_tap([&](uint32_t beam, uint64_t seq, const std::vector<int8_t>& before,
                               const std::vector<int8_t>& after) {
    for (const Pulse& p : bench.pulses) {
      if (p.injected && p.beam == beam && seq >= p.window_start() && seq < p.window_end()) {
        taps[{beam, seq}] = {before, after};
        return;
      }
    }
  });

  // Rounds of one pulse a beam. Rounds 3 and 4 leave pass 2 out, because it is
  // disabled in round 3 and starts again without row statistics in round 4.
  const uint32_t rounds = 5;
  std::vector<Round> plan(rounds);
  uint64_t at = bench.next_seq + warm_up(h);
  for (uint32_t r = 0; r < rounds; r++) {
    plan[r].eff = at;
    uint64_t end = at;
    for (uint32_t beam = 0; beam < beams; beam++) {
      uint32_t pass = r >= 3 ? (beam + r) % 2 : (beam + r) % 3;
      uint32_t trial = draw_trial(rng, pass, delays);
      uint32_t width = std::min<uint32_t>(32, (1u << (rng() % 4)) << pass);
      double snr = std::uniform_real_distribution<double>(18, 45)(rng);
      double band = std::sqrt(double(h.model.sizes().num_channels) * width);
      double amplitude = std::max(1.0, std::round(snr * kNormSigma / band));
      uint32_t sweep = bench.tracks().offset(trial, h.model.sizes().num_channels);
      uint64_t arrival = at + 30 + 20 * beam + sweep;
      const Pulse& p = bench.add(beam, arrival, trial, width, amplitude, true);
      plan[r].pulse_ids.push_back(p.id);
      end = std::max(end, p.window_end());
    }
    at = end + 60;
  }
  uint64_t last_sample = at + 250;

  // Changes that land inside a pulse: mask, thresholds, amplitude, pass enable
  struct Change {
    uint64_t eff;
    std::map<uint32_t, uint32_t> writes;
    const char* what;
  };
  auto middle = [&](uint32_t round, uint32_t beam) {
    const Pulse& p = bench.pulses[plan[round].pulse_ids[beam]];
    return p.first() + (p.tail() - p.first()) / 2;
  };
  const Pulse& grown = bench.pulses[plan[2].pulse_ids[1]];
  std::vector<Change> changes = {
      {middle(0, 0), {{MFRB_SH_MASK(0), 0x0000F000}}, "mask channels 12 to 15"},
      {middle(1, 2), {{MFRB_SH_TRIAL_THRESH, 0x0700}, {MFRB_SH_TRIG_THRESH, 0x0A00}},
       "thresholds to 7 and 10"},
      {middle(2, 1),
       {{MFRB_SH_INJ_SHAPE(1), grown.trial | (grown.width << 12) |
                                   (uint32_t(grown.amplitude + 2) << 24)}},
       "amplitude of program 1 up by 2"},
      {middle(3, 0), {{MFRB_SH_PASS_EN, 0x3}}, "pass 2 disabled"},
      {plan[4].eff, {{MFRB_SH_PASS_EN, 0x7}}, "pass 2 enabled again"},
  };

  // Shadow writes of every commit, in order of the effective sample
  std::vector<std::pair<uint64_t, std::function<void()>>> actions;
  for (uint32_t r = 0; r < rounds; r++) {
    actions.push_back({plan[r].eff, [&, r] {
                         for (uint32_t beam = 0; beam < beams; beam++) {
                           const Pulse& p = bench.pulses[plan[r].pulse_ids[beam]];
                           program_pulse(h, beam, p, uint32_t(p.amplitude));
                         }
                         for (const Change& c : changes) {
                           if (c.eff == plan[r].eff) {
                             for (const auto& w : c.writes) h.write(w.first, w.second);
                           }
                         }
                       }});
  }
  for (const Change& c : changes) {
    if (c.eff == plan[4].eff) continue;
    actions.push_back({c.eff, [&h, &c] {
                         for (const auto& w : c.writes) h.write(w.first, w.second);
                       }});
  }
  std::sort(actions.begin(), actions.end(),
            [](const auto& a, const auto& b) { return a.first < b.first; });

  bool refused_done = false;
  bool staged = false;
  size_t next_action = 0;
  uint32_t commits = 0;
  // A commit waits for a header of its own period. Write the shadow set one
  // period ahead, because those writes outlast a period's packets and would
  // leave no header to wait for.
  bench.during_period = [&](uint64_t seq) {
    if (staged) {
      uint64_t eff = actions[next_action].first;
      mfrb::CommitDecision d = h.commit_live(eff, uint32_t(rng() % 40));
      commits++;
      h.progress("commit for %llu %s", (unsigned long long)eff, d.refused ? "refused" : "accepted");

      // A refused program injects nothing, so its pulses leave the count
      if (d.refused) {
        for (Pulse& p : bench.pulses) {
          if (p.injected && p.window_end() > eff && p.first() < eff + 600) p.counted = false;
        }
      }
      staged = false;
      next_action++;
    } else if (next_action < actions.size() && seq + 25 >= actions[next_action].first) {
      actions[next_action].second();
      staged = true;
    } else if (!refused_done && next_action == 2) {
      // Refuse one commit, at a sample already taken
      uint64_t eff = bench.newest() - 5;
      mfrb::CommitDecision late = h.commit_live(eff, 3);
      h.progress("commit for %llu %s", (unsigned long long)eff,
                 late.refused ? "refused" : "accepted");
      h.check(late.refused, "commit for a sample already taken was accepted");
      refused_done = true;
    }
  };
  for (const Change& c : changes) {
    h.progress("change at %llu: %s", (unsigned long long)c.eff, c.what);
  }
  h.progress("%zu injected pulses in %u rounds, %zu commits planned", bench.pulses.size(), rounds,
             actions.size());
  bench.feed(last_sample - bench.next_seq);
  h.check(next_action == actions.size(), "%zu of %zu commits placed", next_action, actions.size());
  h.check(refused_done, "the late commit was never placed");
  bench.settle();
  h.model.set_frontend_tap(nullptr);
  bench.compare(true);

  // Recovered pulses against the ideal S/N
  std::map<uint32_t, double> ideal = ideal_snr(h, bench, taps, zero_dm);
  uint32_t counted = 0;
  uint32_t good = 0;
  uint32_t model_good = 0;
  std::vector<std::string> misses;
  for (const Pulse& p : bench.pulses) {
    if (!p.counted) continue;
    counted++;
    if (ideal.count(p.id) && bench.model_snr(p) >= kSnrFraction * ideal[p.id]) model_good++;
    const Taken* best = bench.best_candidate(p);
    double reported = best ? snr_of(best->record) : 0.0;
    double target = ideal.count(p.id) ? ideal[p.id] : 0.0;
    double ratio = target > 0 ? reported / target : 0.0;
    char line[200];
    std::snprintf(line, sizeof line,
                  "pulse %u beam %u trial %u width %u arrival %llu: ideal %.1f reported %.2f "
                  "(%.2f), model %.2f",
                  p.id, p.beam, p.trial, p.width, (unsigned long long)p.arrival, target, reported,
                  ratio, bench.model_snr(p));
    h.progress("%s", line);
    if (ratio >= kSnrFraction) {
      good++;
    } else {
      misses.push_back(line);
    }
  }
  h.progress("misses (%zu):", misses.size());
  for (const std::string& miss : misses) std::printf("  %s\n", miss.c_str());
  for (const Pulse& p : bench.pulses) {
    const Taken* best = bench.best_candidate(p);
    if (p.counted && !best) {
      h.progress("pulse %u: nearest model candidate of beam %u is %s", p.id, p.beam,
                 bench.nearest_model_candidate(p).c_str());
    }
  }
  double recall = counted ? double(good) / counted : 0.0;
  h.progress("recall: %u of %u injected pulses at 80%% of the ideal S/N or above (%.1f%%), "
             "%u commits; the model alone has %u",
             good, counted, 100.0 * recall, commits, model_good);
  h.check(ideal.size() == counted, "ideal S/N of %zu of %u pulses", ideal.size(), counted);
  h.check(recall >= kRecallTarget, "recall %.1f%% below 95%%", 100.0 * recall);
}

void test_cutouts(TopHarness& h) {
  Bench bench(h);
  bench.noise(kNoiseMean, kNoiseSigma);
  bench.configure({{MFRB_SH_RATE, 0x00400040}});
  std::mt19937_64 rng(h.seed() * 43 + 17);
  const uint32_t beams = h.model.sizes().num_beams;
  const uint32_t delays = h.model.sizes().num_delays;

  // One pulse a pass in each beam, each placed once its pass reports
  std::vector<uint32_t> ids;
  uint64_t origin = bench.next_seq;
  for (uint32_t beam = 0; beam < beams; beam++) {
    uint64_t start = origin + 30 * beam;
    for (uint32_t pass = 0; pass < 3; pass++) {
      start = std::max(start, origin + pass_ready(h, pass) + 80 + 30 * beam);
      uint32_t trial = draw_trial(rng, pass, delays);
      uint32_t width = (1u << (rng() % 4)) << pass;
      double snr = std::uniform_real_distribution<double>(30, 60)(rng);
      uint32_t sweep = bench.tracks().offset(trial, h.model.sizes().num_channels - 1);
      double amplitude = raw_amplitude(h, snr, width);
      const Pulse& p = bench.add(beam, start + sweep, trial, width, amplitude, false);
      ids.push_back(p.id);
      start = p.tail() + 200;
    }
  }

  // A broadband pulse at the top trial in every beam at once
  uint64_t last = 0;
  for (const Pulse& p : bench.pulses) last = std::max(last, p.tail());
  uint32_t top = 2 * delays - 1;
  uint32_t sweep = bench.tracks().offset(top, h.model.sizes().num_channels - 1);
  for (uint32_t beam = 0; beam < beams; beam++) {
    const Pulse& p = bench.add(beam, last + 150 + sweep, top, 8, raw_amplitude(h, 50, 8), false);
    ids.push_back(p.id);
  }
  h.progress("%zu pulses, the last %u together at trial %u with a sweep of %u samples",
             bench.pulses.size(), beams, top, sweep);
  bench.feed_to_end(400);
  bench.settle();
  bench.compare(true);
  report_latency(h, bench, ids);

  // Every beam asked for its largest cut-out at once
  uint32_t admitted = 0;
  uint32_t refused = 0;
  for (uint32_t beam = 0; beam < beams; beam++) {
    const Pulse& p = bench.pulses[ids[ids.size() - beams + beam]];
    const Taken* trigger = bench.first_trigger(p);
    if (!trigger) continue;
    uint32_t flags = uint32_t(bits(trigger->record.words[1], 24, 8));
    admitted += flags & 1;
    refused += (flags >> 1) & 3 ? 1 : 0;
    h.progress("beam %u: cut-out of %llu samples from %llu, flags 0x%x", beam,
               (unsigned long long)bits(trigger->record.words[2], 48, 16),
               (unsigned long long)bits(trigger->record.words[2], 0, 48), flags);
  }
  h.progress("largest cut-outs: %u admitted, %u refused", admitted, refused);
  h.check(admitted + refused == beams, "%u of %u beams asked for the largest cut-out",
          admitted + refused, beams);
  h.check(bench.count(Record::kCutout) > 0, "no cut-out completed");
}

// Repeating dispersed interferer in one beam, with real pulses behind it
void test_interferer(TopHarness& h) {
  // A short window limit gives several closings within the run. The time
  // link keeps its reset value of 64, above the interferer's period.
  constexpr uint32_t kWindow = 256;
  constexpr uint32_t kPeriod = 40;
  constexpr uint32_t kRepeats = 40;
  constexpr uint32_t kTrial = 40;
  constexpr uint32_t kNear = 24;
  // A closing block ends at most one pass-0 block after the block before it,
  // whose watermark lies at most 127 samples behind its end
  constexpr uint32_t kSpanLimit = kWindow + 127 + 32;

  Bench bench(h);
  bench.noise(kNoiseMean, kNoiseSigma);
  bench.configure({{MFRB_SH_CLUS_WINDOW, kWindow}, {MFRB_SH_RATE, 0x00400040}});
  std::mt19937_64 rng(h.seed() * 53 + 23);
  const uint32_t beams = h.model.sizes().num_beams;
  const uint32_t delays = h.model.sizes().num_delays;
  const uint32_t noisy = uint32_t(h.seed() % beams);

  // Place the interferer after the row warm-up
  uint64_t start = bench.next_seq + warm_up(h);
  for (uint32_t k = 0; k < kRepeats; k++) {
    bench.add(noisy, start + uint64_t(k) * kPeriod, kTrial, 2, raw_amplitude(h, 20, 2), false);
  }
  uint64_t end = start + uint64_t(kRepeats) * kPeriod;

  // Place pass-1 pulses inside its span and one pulse in each other beam
  std::vector<uint32_t> real;
  for (uint32_t k = 0; k < 3; k++) {
    uint32_t trial = draw_trial(rng, 1, delays);
    uint64_t arrival = start + 300 + 400 * uint64_t(k);
    real.push_back(bench.add(noisy, arrival, trial, 4, raw_amplitude(h, 40, 4), false).id);
  }
  for (uint32_t beam = 0; beam < beams; beam++) {
    if (beam == noisy) continue;
    uint32_t trial = draw_trial(rng, 0, delays);
    real.push_back(bench.add(beam, start + 500 + 100 * beam, trial, 2, raw_amplitude(h, 30, 2),
                             false).id);
  }
  h.progress("interferer in beam %u at trial %u every %u samples from %llu to %llu, window %u, "
             "%zu real pulses",
             noisy, kTrial, kPeriod, (unsigned long long)start, (unsigned long long)end, kWindow,
             real.size());
  bench.feed_to_end(400);
  bench.settle();
  bench.compare(true);

  // Check the interferer's clusters against the window limit
  uint32_t windowed = 0;
  uint32_t interferer = 0;
  for (const Taken& t : bench.taken) {
    const Record& r = t.record;
    if (r.kind() != Record::kCandidate || r.beam() != noisy) continue;
    uint32_t trial = uint32_t(bits(r.words[1], 52, 12));
    if (trial + kNear < kTrial || trial > kTrial + kNear) continue;
    interferer++;
    uint32_t flags = uint32_t(bits(r.words[1], 8, 8));
    uint64_t first = bits(r.words[2], 0, 48);
    uint64_t last = bits(r.words[3], 0, 48);
    windowed += (flags >> 2) & 1;
    h.progress("interferer candidate: peak %llu, span %llu to %llu (%llu samples), %u members, "
               "flags 0x%x",
               (unsigned long long)r.seq(), (unsigned long long)first, (unsigned long long)last,
               (unsigned long long)(last - first), uint32_t(bits(r.words[1], 16, 16)), flags);
    h.check(last - first <= kSpanLimit, "interferer cluster spans %llu samples, limit %u",
            (unsigned long long)(last - first), kSpanLimit);
  }
  uint32_t expected = uint32_t((end - start) / kSpanLimit) - 1;
  h.progress("%u interferer candidates, %u closed by the window limit (at least %u expected)",
             interferer, windowed, expected);
  h.check(windowed >= expected, "%u interferer clusters closed by the window limit, expected %u",
          windowed, expected);

  // Check that the pulses leave within the window plus the latency limit
  uint64_t worst = 0;
  for (uint32_t id : real) {
    const Pulse& p = bench.pulses[id];
    const Taken* found = nullptr;
    for (const Taken& t : bench.taken) {
      uint32_t trial = uint32_t(bits(t.record.words[1], 52, 12));
      if (t.record.kind() == Record::kCandidate && Bench::near(p, t.record) &&
          trial + kNear >= p.trial && trial <= p.trial + kNear) {
        found = &t;
        break;
      }
    }
    h.check(found != nullptr, "pulse %u in beam %u at trial %u: no candidate", p.id, p.beam,
            p.trial);
    if (!found) continue;
    int64_t latency = seq_diff(found->newest, p.tail());
    worst = std::max<uint64_t>(worst, uint64_t(std::max<int64_t>(latency, 0)));
    h.progress("pulse %u beam %u trial %u: candidate at trial %llu, %lld periods after the tail",
               p.id, p.beam, p.trial, (unsigned long long)bits(found->record.words[1], 52, 12),
               (long long)latency);
    h.check(latency <= int64_t(kWindow + kLatencyLimit),
            "pulse %u: candidate %lld periods after the tail, limit %u", p.id, (long long)latency,
            kWindow + kLatencyLimit);
  }
  h.progress("real pulses: worst candidate latency %llu periods (limit %u)",
             (unsigned long long)worst, kWindow + kLatencyLimit);
}

// Hard reset with reads outstanding and a write burst open
void hard_reset_in_traffic(TopHarness& h, Bench& bench) {
  h.progress("traffic until reads are outstanding and a write burst is open");
  uint32_t reads = 0;
  bench.stop_when = [&] {
    reads = bench.read(MFRB_MM_STATUS) & 0x7F;
    return reads >= 2 && h.open_write_bursts() > 0;
  };
  h.check(bench.feed(2000), "no moment with reads and a write burst open");
  int64_t open_bursts = h.open_write_bursts();
  bench.poll();
  bench.compare(false);
  h.assert_reset();
  h.progress("hard reset with %u reads outstanding and %lld write bursts with data open", reads,
             (long long)open_bursts);
  h.run(4);
  h.stream.clear();

  // Write the slot setup in the first cycle after release, with a packet waiting
  uint32_t valid_gap = h.stream.valid_gap_percent;
  h.stream.valid_gap_percent = 0;
  h.send(h.beamformer.packet(0, bench.next_seq, bench.spectrum(0, bench.next_seq, Rfi::kNone)));
  uint64_t beats = h.stream.beats_sent();
  h.release_reset();
  h.tick();
  h.write(MFRB_CUTOUT_SLOTS, bench.slots());
  h.write(MFRB_CUTOUT_SLOT_SIZE, bench.slot_pages());
  h.expect_reg(MFRB_CUTOUT_SLOTS, bench.slots(), 0x1FF, "CUTOUT_SLOTS written in the first cycle");
  h.write(MFRB_CONTROL, MFRB_CONTROL_ENABLE);
  uint64_t enabled = h.cycle();
  h.wait_for([&] { return h.stream.beats_sent() != beats; }, 100, "the first beat after reset");
  h.progress("first beat taken %llu cycles after the ENABLE write",
             (unsigned long long)(h.cycle() - enabled));
  h.stream.valid_gap_percent = valid_gap;
  bench.next_seq++;
  bench.new_segment(0);
}

// Search reset with bursts open; intake must resume in the first cycle after it.
// Returns false when the reset never finished.
bool search_reset_in_traffic(TopHarness& h, Bench& bench) {
  h.progress("traffic until reads and writes are outstanding");
  uint32_t mm = 0;
  bench.stop_when = [&] {
    mm = bench.read(MFRB_MM_STATUS);
    return (mm & 0x7F) >= 2 && (mm >> 8 & 0xFF) >= 1;
  };
  h.check(bench.feed(2000), "no moment with reads and writes outstanding");
  h.stream.paused = true;
  h.write(MFRB_CONTROL, MFRB_CONTROL_ENABLE | MFRB_CONTROL_SEARCH_RESET);
  uint64_t written = h.cycle();
  h.progress("search reset written with %u reads and %u write bursts outstanding", mm & 0x7F,
             mm >> 8 & 0xFF);
  h.wait_for([&] { return !h.stream.in_packet(); }, 20000, "the open packet to finish");
  h.stream.clear();
  bench.step(64);
  bench.poll();
  bench.compare(false);

  // No more input reaches the model until intake resumes, so clear it now
  h.check_records(false);
  h.model.search_reset();
  bench.new_segment(0);

  // Keep a header shown so that it is taken in the first cycle intake resumes
  uint32_t valid_gap = h.stream.valid_gap_percent;
  uint32_t packet_gap = h.stream.packet_gap_max;
  h.stream.valid_gap_percent = 0;
  h.stream.packet_gap_max = 0;
  h.send(h.beamformer.packet(1, bench.next_seq, bench.spectrum(1, bench.next_seq, Rfi::kNone)));
  h.stream.paused = false;
  uint64_t last_busy = 0;
  uint64_t first_done = 0;
  uint64_t first_beat = 0;
  uint64_t beats = h.stream.beats_sent();
  for (uint32_t polls = 0; polls < 40000 && !first_done; polls++) {
    uint32_t control = h.read(MFRB_CONTROL);
    if (h.stream.beats_sent() != beats && !first_beat) first_beat = h.cycle();
    if (control & MFRB_CONTROL_SEARCH_RESET) {
      last_busy = h.cycle();
    } else {
      first_done = h.cycle();
    }
  }

  // The clear lies between the last busy read and the first done read
  for (uint32_t edge = 0; edge < 100 && !first_beat; edge++) {
    h.tick();
    if (h.stream.beats_sent() != beats) first_beat = h.cycle();
  }
  h.progress("search reset busy until edge %llu, done at edge %llu, first beat at edge %llu",
             (unsigned long long)last_busy, (unsigned long long)first_done,
             (unsigned long long)first_beat);
  h.check(first_done != 0, "search reset written at edge %llu still busy at edge %llu",
          (unsigned long long)written, (unsigned long long)last_busy);
  if (!first_done) return false;
  // A read shows the register of its setup cycle, and intake resumes in the cycle after the
  // bit reads 0, so no beat is taken at the edge that completes the last busy read
  h.check(first_beat > last_busy, "a beat was taken while the search reset ran");
  h.check(first_beat != 0 && first_beat <= first_done + 1,
          "intake resumed at edge %llu, CONTROL read done at edge %llu",
          (unsigned long long)first_beat, (unsigned long long)first_done);
  h.expect_reg(MFRB_EVENT, MFRB_EVT_SEARCH_RESET_DONE, MFRB_EVT_SEARCH_RESET_DONE,
               "EVENT after the search reset");
  bench.set_fill_base(h.read(MFRB_CUTOUT_FILL) & 0xFF);
  h.stream.valid_gap_percent = valid_gap;
  h.stream.packet_gap_max = packet_gap;
  bench.next_seq++;

  // Counters keep their values, so the back end's are cleared for the next segment
  for (uint32_t addr = MFRB_CNT_CANDIDATES; addr <= MFRB_CNT_CUTOUT_TIMEOUT; addr += 4) {
    h.write(addr, 0);
  }
  return true;
}

void test_reset_traffic(TopHarness& h) {
  Bench bench(h);
  bench.noise(128.0, 12.0);
  bench.set_slots();
  std::mt19937_64 rng(h.seed() * 47 + 19);
  const uint32_t beams = h.model.sizes().num_beams;
  const uint32_t delays = h.model.sizes().num_delays;
  auto pulses_from = [&](uint64_t from, uint32_t per_beam) {
    for (uint32_t beam = 0; beam < beams; beam++) {
      uint64_t start = from + 40 * beam;
      for (uint32_t k = 0; k < per_beam; k++) {
        uint32_t trial = draw_trial(rng, (beam + k) % 2, delays);
        uint32_t width = 2u << (rng() % 3);
        uint32_t sweep = bench.tracks().offset(trial, h.model.sizes().num_channels - 1);
        double amplitude = 40.0 * 12.0 / std::sqrt(double(h.model.sizes().num_channels) * width);
        const Pulse& p = bench.add(beam, start + sweep, trial, width, amplitude, false);
        start = p.tail() + 300;
      }
    }
  };

  // Traffic with the search running, then a hard reset inside it
  h.progress("search under traffic with the reset shadow set");
  bench.feed(200);
  hard_reset_in_traffic(h, bench);

  // Traffic after the hard reset, then a search reset inside it
  bench.feed(200);
  if (!search_reset_in_traffic(h, bench)) {
    // End with a hard reset, so that the end-of-test checks can still run
    h.progress("hard reset to leave the unfinished search reset");
    h.stream.clear();
    h.assert_reset();
    h.run(4);
    h.release_reset();
    h.run(4);
    h.write(MFRB_CONTROL, MFRB_CONTROL_ENABLE);
    return;
  }

  // Traffic after the search reset, with pulses, compared in full
  pulses_from(bench.next_seq + pass_ready(h, 1) + 60, 1);
  h.progress("%zu pulses after the search reset", bench.pulses.size());
  bench.feed_to_end();
  bench.settle();
  bench.compare(true);
  uint32_t found = 0;
  for (const Pulse& p : bench.pulses) found += bench.best_candidate(p) != nullptr;
  h.progress("%u of %zu pulses found after both resets", found, bench.pulses.size());
  h.check(found == bench.pulses.size(), "%u of %zu pulses found after both resets", found,
          bench.pulses.size());
}


// Interface decisions and trial-unit gap cases

// Trigger records of one beam, as taken from the output
std::vector<const Taken*> triggers_of(const Bench& bench, uint32_t beam) {
  std::vector<const Taken*> out;
  for (const Taken& t : bench.taken) {
    if (t.record.kind() == Record::kTrigger && t.record.beam() == beam) out.push_back(&t);
  }
  return out;
}

// Back-end counters keep their values over a search reset, so a new segment clears them
void clear_backend_counters(TopHarness& h) {
  for (uint32_t addr = MFRB_CNT_CANDIDATES; addr <= MFRB_CNT_CUTOUT_TIMEOUT; addr += 4) {
    h.write(addr, 0);
  }
}

// A CUTOUT_RELEASE write is taken when its access cycle is the first after a hard
// reset, like every other register, and not when the access cycle is still in reset
void test_release_first_cycle(TopHarness& h) {
  Bench bench(h);
  bench.noise(kNoiseMean, kNoiseSigma);
  const uint32_t release = 0x5A;
  auto expect_release = [&](const char* when) {
    uint32_t value = h.read(MFRB_CUTOUT_RELEASE) & 0xFF;
    h.check(value == h.model.cutout_release(), "CUTOUT_RELEASE 0x%02x %s, model 0x%02x", value,
            when, h.model.cutout_release());
    h.progress("CUTOUT_RELEASE 0x%02x %s", value, when);
  };

  // Write with the setup cycle in reset and the access cycle just after it
  h.assert_reset();
  h.run(4);
  h.release_reset();
  uint64_t release_edge = h.cycle();
  h.tick();
  h.write(MFRB_CUTOUT_RELEASE, release);
  h.check(h.cycle() == release_edge + 3, "write ended at edge %llu, release at %llu",
          (unsigned long long)h.cycle(), (unsigned long long)release_edge);
  expect_release("after a write with its setup cycle in reset");
  h.check(h.model.cutout_release() == release, "write in the first cycle not taken by the model");

  // Write with the access cycle still in reset, which writes nothing
  h.assert_reset();
  h.run(4);
  h.release_reset();
  release_edge = h.cycle();
  h.write(MFRB_CUTOUT_RELEASE, release);
  h.check(h.cycle() == release_edge + 2, "early write ended at edge %llu, release at %llu",
          (unsigned long long)h.cycle(), (unsigned long long)release_edge);
  expect_release("after a write with its access cycle in reset");
  h.check(h.model.cutout_release() == 0, "write in reset taken by the model");

  // Return the count to CUTOUT_FILL, as software would, and run a pulse through
  h.write(MFRB_CUTOUT_RELEASE, 0);
  h.write(MFRB_CONTROL, MFRB_CONTROL_ENABLE);
  bench.configure({});
  const uint32_t trial = h.model.sizes().num_delays / 2;
  uint32_t sweep = bench.tracks().offset(trial, h.model.sizes().num_channels - 1);
  bench.add(0, bench.next_seq + pass_ready(h, 0) + 60 + sweep, trial, 4, raw_amplitude(h, 40, 4),
            false);
  bench.feed_to_end();
  bench.settle();
  bench.compare(true);
  expect_release("at the end");
}

// Pass-0 pulses in the beams of a mask, one a beam
void pulse_round(TopHarness& h, Bench& bench, std::mt19937_64& rng, uint64_t at, uint32_t mask) {
  const uint32_t delays = h.model.sizes().num_delays;
  for (uint32_t beam = 0; beam < h.model.sizes().num_beams; beam++) {
    if (!(mask >> beam & 1)) continue;
    uint32_t trial = draw_trial(rng, 0, delays);
    uint32_t width = 1u << (rng() % 3);
    double snr = std::uniform_real_distribution<double>(25, 40)(rng);
    uint32_t sweep = bench.tracks().offset(trial, h.model.sizes().num_channels - 1);
    bench.add(beam, at + 40 * beam + sweep, trial, width, raw_amplitude(h, snr, width), false);
  }
}

// Completion slots of a segment, in the order they left
std::vector<uint32_t> completion_slots(const Bench& bench) {
  std::vector<uint32_t> slots;
  for (const Taken& t : bench.taken) {
    if (t.record.kind() == Record::kCutout) slots.push_back(uint32_t(bits(t.record.words[1], 48, 8)));
  }
  return slots;
}

// Slots follow the DMA's pointer, which wraps at CUTOUT_SLOTS and not at the wrap of
// CUTOUT_FILL, keeps its place over a search reset and starts again at slot 0 when
// the count changes
void test_cutout_slot_wrap(TopHarness& h) {
  h.watchdog_cycles = 16000000;
  Bench bench(h);
  bench.noise(kNoiseMean, kNoiseSigma);
  // One page a slot cuts every cut-out to 64 samples, which keeps the copies short
  const uint32_t slots = 255;
  const uint32_t pages = 1;
  bench.set_slot_setup(slots, pages);

  // Make every detection its own cluster and trigger, without a rate limit
  bench.configure({{MFRB_SH_CLUS_LINK, 0}, {MFRB_SH_RATE, 0xFFFFFFFF}, {MFRB_SH_TRIG_THRESH, 0x0800}});
  bench.set_release_origin(h.read(MFRB_CUTOUT_RELEASE));
  bench.release_on_completion = true;
  std::mt19937_64 rng(h.seed() * 53 + 23);

  // Rounds of pulses in two beams until the model has admitted well past 256 cut-outs.
  // Each round waits for its copies, so that the slot rule never meets a slot still held.
  uint64_t at = bench.next_seq + pass_ready(h, 0) + 60;
  for (uint32_t round = 0; round < 40 && bench.chain().backend().counts().admitted < 280; round++) {
    pulse_round(h, bench, rng, at, round % 2 ? 0xC : 0x3);
    bench.feed_to_end(120);
    uint64_t wait_from = h.cycle();
    while (bench.count(Record::kCutout) < bench.chain().completions() &&
           h.cycle() - wait_from < 400000) {
      bench.step(256);
    }
    at = bench.next_seq + 20;
    h.progress("round %u: model admitted %llu cut-outs", round,
               (unsigned long long)bench.chain().backend().counts().admitted);
  }
  bench.settle();
  bench.compare(true);
  std::vector<uint32_t> done = completion_slots(bench);
  uint64_t admitted = bench.chain().backend().counts().admitted;
  h.progress("%zu completions of %llu admitted cut-outs in %u slots", done.size(),
             (unsigned long long)admitted, slots);
  h.check(done.size() > 256, "only %zu completions, so CUTOUT_FILL never wrapped", done.size());
  uint32_t wrong = 0;
  for (size_t k = 0; k < done.size(); k++) {
    if (done[k] != k % slots && wrong++ < 4) {
      h.check(false, "completion %zu in slot %u, the pointer gives %zu", k, done[k], k % slots);
    }
  }
  h.check(wrong == 0, "%u completions off the slot pointer", wrong);
  h.expect_reg(MFRB_CUTOUT_FILL, uint32_t(admitted & 0xFF), 0xFF, "CUTOUT_FILL after the wrap");
  uint32_t pointer = uint32_t(done.size() % slots);

  // Check that a search reset keeps the pointer
  bench.release_on_completion = false;
  h.expect_reg(MFRB_CUTOUT_RELEASE, uint32_t(admitted & 0xFF), 0xFF, "CUTOUT_RELEASE with every slot released");
  h.progress("search reset with the slot pointer at %u", pointer);
  const std::map<uint32_t, uint32_t> reset_set = {
      {MFRB_SH_CLUS_LINK, 0x30100040}, {MFRB_SH_RATE, 0x00080040}, {MFRB_SH_TRIG_THRESH, 0x0C00}};
  bench.configure(reset_set);
  bench.new_segment(h.read(MFRB_CUTOUT_FILL) & 0xFF);
  bench.chain().set_slot_pointer(pointer);
  bench.set_release_origin(h.read(MFRB_CUTOUT_RELEASE));
  bench.release_on_completion = true;
  clear_backend_counters(h);
  at = bench.next_seq + pass_ready(h, 0) + 60;
  pulse_round(h, bench, rng, at, 0xF);
  bench.feed_to_end(200);
  bench.settle();
  bench.compare(true);
  done = completion_slots(bench);
  h.check(!done.empty() && done[0] == pointer, "first slot after the search reset %d, pointer %u",
          done.empty() ? -1 : int(done[0]), pointer);
  for (size_t k = 0; k < done.size(); k++) {
    h.check(done[k] == (pointer + k) % slots, "completion %zu after the search reset in slot %u",
            k, done[k]);
  }
  pointer = uint32_t((pointer + done.size()) % slots);

  // Check that a new count starts again at slot 0, here one below the pointer
  const uint32_t lowered = 3;
  h.progress("CUTOUT_SLOTS lowered to %u with the pointer at %u", lowered, pointer);
  if (pointer < lowered) h.progress("pointer below the new count, so only the restart is tested");
  bench.release_on_completion = false;
  bench.set_slot_setup(lowered, pages);
  bench.configure(reset_set);
  bench.new_segment(h.read(MFRB_CUTOUT_FILL) & 0xFF);
  bench.set_release_origin(h.read(MFRB_CUTOUT_RELEASE));
  bench.release_on_completion = true;
  clear_backend_counters(h);
  at = bench.next_seq + pass_ready(h, 0) + 60;
  const uint32_t delays = h.model.sizes().num_delays;
  for (uint32_t k = 0; k < 3; k++) {
    uint32_t trial = delays / 2 + 8 * k;
    uint32_t sweep = bench.tracks().offset(trial, h.model.sizes().num_channels - 1);
    const Pulse& p = bench.add(0, at + sweep, trial, 4, raw_amplitude(h, 40, 4), false);
    at = p.tail() + 150;
  }
  bench.feed_to_end(300);
  bench.settle();
  bench.compare(true);
  done = completion_slots(bench);
  for (size_t k = 0; k < done.size(); k++) {
    h.check(done[k] == k % lowered, "completion %zu after the count was lowered in slot %u, "
            "expected %zu", k, done[k], k % lowered);
  }
  h.check(done.size() >= 2, "only %zu completions after the count was lowered", done.size());
  h.progress("slots after the count was lowered: %zu completions, first in slot %d", done.size(),
             done.empty() ? -1 : int(done[0]));
}

// Cluster peak of a pulse as the model has it, false when there is none
bool model_peak(Bench& bench, uint32_t beam, uint64_t near, mfrb::be::Detection& peak) {
  bool have = false;
  for (const mfrb::be::Detection& d : bench.chain().backend().detections()) {
    if (d.beam != beam || std::llabs((long long)seq_diff(d.time, near)) > 64) continue;
    bool better = !have || d.snr > peak.snr || (d.snr == peak.snr && seq_diff(d.time, peak.time) < 0) ||
                  (d.snr == peak.snr && d.time == peak.time && d.dm < peak.dm);
    if (better) {
      peak = d;
      have = true;
    }
  }
  return have;
}

// A forward resync makes the flush raise an owed trigger one span-time later. The
// new epoch of beam 0 puts the trigger just inside the time rule of Back-end rules,
// and that of beam 1 one block past it.
void test_cutout_time_refused(TopHarness& h) {
  Bench bench(h);
  bench.noise(kNoiseMean, kNoiseSigma);
  bench.configure({});
  const uint32_t delays = h.model.sizes().num_delays;
  const uint32_t channels = h.model.sizes().num_channels;

  // Place one bright pass-0 pulse in beams 0 and 1
  uint64_t at = bench.next_seq + pass_ready(h, 0) + 100;
  uint64_t stop = 0;
  for (uint32_t beam = 0; beam < 2; beam++) {
    uint32_t trial = delays / 2 + 12 * beam;
    uint32_t sweep = bench.tracks().offset(trial, channels - 1);
    const Pulse& p = bench.add(beam, at + sweep + 20 * beam, trial, 4, raw_amplitude(h, 40, 4), false);
    stop = std::max(stop, ((p.tail() + 8) | 31) + 1);
  }

  // Stop every beam after the pass-0 block that holds each tail, before the watermark
  // passes the peak plus the time link
  bench.feed(stop - bench.next_seq);
  bench.wait_idle();
  const int64_t limit = mfrb::be::kHistDepth - mfrb::be::kCutLag;
  std::vector<uint64_t> epoch(2);
  std::vector<int64_t> margin(2);
  for (uint32_t beam = 0; beam < 2; beam++) {
    const Pulse& p = bench.pulses[beam];
    mfrb::be::Detection peak{};
    bool found = model_peak(bench, beam, p.tail(), peak);
    h.check(found && peak.trig, "beam %u: no detection at the trigger threshold near the pulse", beam);
    h.check(bench.chain().triggers(beam) == 0, "beam %u: trigger raised before the resync", beam);
    if (!found) return;
    uint64_t first = 0;
    uint32_t len = 0;
    mfrb::be::Model::span_of(bench.chain().backend().dims(), peak.time, peak.dm, peak.width, first, len);
    int64_t cost = int64_t(bench.chain().backend().span_cost(len));

    // The flush comes at the first pass-0 block of the new epoch, which ends 31 samples
    // after an aligned epoch, so finish - first = epoch + 32 + cost - first
    int64_t target = int64_t(first) + limit - 32 - cost;
    uint64_t aligned = uint64_t(target) & ~uint64_t(31);
    epoch[beam] = aligned + 32 * beam;
    margin[beam] = int64_t(epoch[beam]) + 32 + cost - int64_t(first) - limit;
    h.progress("beam %u: peak %llu trial %u width %u, span %llu + %u costs %lld periods; epoch %llu "
               "puts finish - first at %+lld from %lld",
               beam, (unsigned long long)peak.time, peak.dm, peak.width, (unsigned long long)first,
               len, (long long)cost, (unsigned long long)epoch[beam], (long long)margin[beam],
               (long long)limit);
  }

  // Resynchronize beams 0 and 1 forward, a held packet and the one after it; the others stop
  for (uint32_t beam = 0; beam < 2; beam++) bench.shift[beam] = seq_diff(epoch[beam] - 1, bench.next_seq);
  bench.plan = [](uint32_t beam, uint64_t) { return beam < 2 ? Act::kSend : Act::kSkip; };
  bench.feed(200);
  bench.settle();
  bench.compare(true);

  for (uint32_t beam = 0; beam < 2; beam++) {
    std::vector<const Taken*> trigs = triggers_of(bench, beam);
    uint32_t flags = trigs.empty() ? 0 : uint32_t(bits(trigs.back()->record.words[1], 24, 8));
    uint32_t want = margin[beam] > 0 ? 2 : 1;
    h.progress("beam %u: trigger flags 0x%x at %+lld from the time limit", beam, flags,
               (long long)margin[beam]);
    h.check(trigs.size() == 1 && flags == want, "beam %u: %zu triggers, flags 0x%x, expected 0x%x",
            beam, trigs.size(), flags, want);
  }
  h.expect_reg(MFRB_CNT_CUTOUT_REFUSED, 1, 0xFFFFFFFF, "CNT_CUTOUT_REFUSED");
  h.expect_reg(MFRB_EVENT, MFRB_EVT_CUTOUT_REFUSED, MFRB_EVT_CUTOUT_REFUSED, "EVENT");
}

// Every pass off through a commit while every beam misses 63 of each 64 samples for
// more than 2^15 samples, then every pass on again inside the gaps
void test_gap_passes_off(TopHarness& h) {
  h.watchdog_cycles = 30000000;
  Bench bench(h);
  bench.noise(kNoiseMean, kNoiseSigma);
  bench.configure({});
  std::mt19937_64 rng(h.seed() * 59 + 29);
  const uint32_t beams = h.model.sizes().num_beams;
  const uint64_t stride = 64;
  std::string off_arg = Verilated::commandArgsPlusMatch("off=");
  const uint64_t off_span = off_arg.empty() ? 33792 : std::strtoull(off_arg.c_str() + 5, nullptr, 0);

  // Warm up with every pass on, then commit both changes ahead of the stream
  bench.feed(100);
  const uint64_t eff_off = (bench.next_seq + 200) & ~(stride - 1);
  const uint64_t eff_on = eff_off + off_span;
  h.write(MFRB_SH_PASS_EN, 0);
  h.commit(eff_off);
  h.write(MFRB_SH_PASS_EN, 0x7);
  h.commit(eff_on);
  h.progress("every pass off from %llu to %llu (%llu samples), one sample in %llu sent",
             (unsigned long long)eff_off, (unsigned long long)eff_on,
             (unsigned long long)off_span, (unsigned long long)stride);
  bench.feed(eff_off + 1 - bench.next_seq);

  // Send one sample in 64 through the off stretch and four blocks past the re-enable
  const uint64_t sparse_end = eff_on + 4 * stride;
  for (uint64_t seq = eff_off + stride; seq <= sparse_end; seq += stride) {
    for (uint32_t beam = 0; beam < beams; beam++) {
      h.send(h.beamformer.packet(beam, seq, bench.spectrum(beam, seq, Rfi::kNone)));
    }
    while (h.stream.queued() > 0) bench.step(16);
    bench.step(32);
    if ((seq - eff_off) % 4096 == 0) {
      h.progress("sparse sample %llu sent, %llu to go", (unsigned long long)seq,
                 (unsigned long long)(sparse_end - seq));
    }
  }
  bench.next_seq = sparse_end + 1;
  bench.wait_idle();
  bench.check_plane("at the end of the gaps");

  // Resume full traffic with a pass-0 pulse in every beam once its rows report again. Passes
  // 1 and 2 are still warming up at the end, and the plane shows their statistics.
  const uint32_t delays = h.model.sizes().num_delays;
  const uint32_t channels = h.model.sizes().num_channels;
  for (uint32_t beam = 0; beam < beams; beam++) {
    uint32_t trial = draw_trial(rng, 0, delays);
    uint32_t width = 1u << (rng() % 3);
    uint32_t sweep = bench.tracks().offset(trial, channels - 1);
    bench.add(beam, bench.next_seq + 500 + 30 * beam + sweep, trial, width,
              raw_amplitude(h, 40, width), false);
  }
  h.progress("%zu pulses after the passes returned", bench.pulses.size());
  bench.feed_to_end(300);
  bench.settle();
  bench.compare(true);
  bench.check_plane("at the end");
  uint32_t found = 0;
  for (const Pulse& p : bench.pulses) found += bench.best_candidate(p) != nullptr;
  h.progress("%u of %zu pulses found after the passes returned", found, bench.pulses.size());
  h.check(found == bench.pulses.size(), "%u of %zu pulses found", found, bench.pulses.size());
}

// Beam 0 misses 40 samples, then restarts 1,400 samples back and passes the same
// sequence numbers again with data
void test_restart_backward(TopHarness& h) {
  h.watchdog_cycles = 12000000;
  Bench bench(h);
  bench.noise(kNoiseMean, kNoiseSigma);
  bench.configure({});
  bench.next_seq = 10000;
  std::mt19937_64 rng(h.seed() * 61 + 31);
  const uint32_t beams = h.model.sizes().num_beams;
  const uint32_t delays = h.model.sizes().num_delays;
  const uint32_t channels = h.model.sizes().num_channels;
  const uint64_t back = 1400;
  const uint64_t gap_from = bench.next_seq + 100;
  const uint64_t gap_to = gap_from + 40;
  bool restarted = false;
  bench.plan = [&](uint32_t beam, uint64_t seq) {
    return !restarted && beam == 0 && seq >= gap_from && seq < gap_to ? Act::kSkip : Act::kSend;
  };
  h.progress("beam 0 misses samples %llu to %llu", (unsigned long long)gap_from,
             (unsigned long long)(gap_to - 1));
  bench.feed(gap_to + 200 - bench.next_seq);
  bench.wait_idle();

  // Send a held packet 1,401 samples back, then the one after it
  restarted = true;
  const uint64_t epoch = bench.next_seq - back;
  bench.shift[0] = -int64_t(back) - 1;
  h.progress("beam 0 restarts at %llu, %llu samples ahead of its old gap", (unsigned long long)epoch,
             (unsigned long long)(gap_from - epoch));

  // Place pulses in passes 0 and 1 of beam 0 ahead of the old gap and one in pass 2 behind it
  uint64_t start = epoch;
  for (uint32_t pass = 0; pass < 2; pass++) {
    start = std::max(start, epoch + pass_ready(h, pass) + 60);
    uint32_t trial = draw_trial(rng, pass, delays);
    uint32_t width = 2u << pass;
    uint32_t sweep = bench.tracks().offset(trial, channels - 1);
    const Pulse& p = bench.add(0, start + sweep, trial, width, raw_amplitude(h, 40, width), false);
    h.check(p.tail() + 64 < gap_from, "pulse of pass %u reaches the old gap", pass);
    start = p.tail() + 200;
  }
  uint32_t trial = draw_trial(rng, 2, delays);
  uint32_t sweep = bench.tracks().offset(trial, channels - 1);
  start = std::max(gap_to + 100, epoch + pass_ready(h, 2) + 60);
  bench.add(0, start + sweep, trial, 8, raw_amplitude(h, 40, 8), false);

  // Place one pulse in each other beam
  for (uint32_t beam = 1; beam < beams; beam++) {
    uint32_t pass = beam % 3;
    uint32_t other = draw_trial(rng, pass, delays);
    uint32_t width = 2u << pass;
    uint32_t other_sweep = bench.tracks().offset(other, channels - 1);
    bench.add(beam, bench.next_seq + 300 + 40 * beam + other_sweep, other, width,
              raw_amplitude(h, 40, width), false);
  }

  // Stop short of the old gap and compare, then pass it
  bench.feed(gap_from - 80 - epoch);
  bench.wait_idle();
  bench.check_plane("ahead of the old gap");
  bench.feed_to_end();
  bench.settle();
  bench.compare(true);
  bench.check_plane("at the end");
  uint32_t found = 0;
  for (const Pulse& p : bench.pulses) {
    bool seen = bench.best_candidate(p) != nullptr;
    found += seen;
    h.progress("pulse %u beam %u trial %u arrival %llu: %s", p.id, p.beam, p.trial,
               (unsigned long long)p.arrival, seen ? "found" : "missed");
  }
  h.check(found == bench.pulses.size(), "%u of %zu pulses found", found, bench.pulses.size());
}

// Time link of 600 and a window of 4,000 keep a pulse's cluster open, so its
// trigger is still owed when the beam starts a new epoch
const std::map<uint32_t, uint32_t> kOwedTriggerSet = {
    {MFRB_SH_CLUS_LINK, 600u | 16u << 16 | 3u << 28}, {MFRB_SH_CLUS_WINDOW, 4000}};

// Every cut-out that the model marks incomplete left with status 1 and its slot
// zero from the first unread sample on
void check_incomplete_cutouts(TopHarness& h, Bench& bench) {
  const uint32_t channels = h.model.sizes().num_channels;
  uint32_t modeled = 0;
  uint32_t seen = 0;
  for (const mfrb::be::Cutout& cut : bench.chain().backend().cutouts()) {
    if (cut.status != mfrb::be::kCutIncomplete) continue;
    modeled++;
    h.progress("model: cut-out of beam %u peak %llu, span %llu + %u, incomplete from sample %u",
               cut.beam, (unsigned long long)cut.peak, (unsigned long long)cut.span_start,
               cut.span_len, cut.zero_from);
    for (const Taken& t : bench.taken) {
      const Record& r = t.record;
      if (r.kind() != Record::kCutout || r.beam() != cut.beam || r.seq() != cut.peak) continue;
      uint32_t status = uint32_t(bits(r.words[1], 56, 8));
      uint32_t slot = uint32_t(bits(r.words[1], 48, 8));
      uint64_t bytes = bits(r.words[2], 0, 32);
      h.progress("completion of beam %u peak %llu at cycle %llu: status %u, slot %u",
                 r.beam(), (unsigned long long)r.seq(), (unsigned long long)t.cycle, status, slot);
      h.check(status == mfrb::be::kCutIncomplete, "cut-out of beam %u peak %llu: status %u, model 1",
              r.beam(), (unsigned long long)r.seq(), status);
      seen++;

      // Check the zeros
      uint64_t base = bench.slot_address(slot);
      uint64_t nonzero = 0;
      for (uint64_t k = uint64_t(std::min(cut.zero_from, cut.samples)) * channels; k < bytes; k++) {
        nonzero += h.mem.peek(base + k) != 0;
      }
      h.check(nonzero == 0, "slot %u of the incomplete cut-out holds %llu bytes other than zero",
              slot, (unsigned long long)nonzero);
    }
  }
  h.check(modeled > 0, "the model has no incomplete cut-out, so the stimulus missed the case");
  h.check(seen == modeled, "%u completions of the %u incomplete cut-outs of the model", seen,
          modeled);
  h.expect_reg(MFRB_CNT_CUTOUT_INCOMPLETE, modeled, 0xFFFFFFFF, "CNT_CUTOUT_INCOMPLETE");
  h.expect_reg(MFRB_EVENT, MFRB_EVT_CUTOUT_INCOMPLETE, MFRB_EVT_CUTOUT_INCOMPLETE, "EVENT");
}

// Beam 0 resynchronizes 1,100 samples back while its pulse's trigger is owed, so the
// flush at the first block of the new epoch raises it
void test_cutout_old_epoch(TopHarness& h) {
  Bench bench(h);
  bench.noise(kNoiseMean, kNoiseSigma);
  bench.configure(kOwedTriggerSet);
  bench.plan = [](uint32_t beam, uint64_t) { return beam == 0 ? Act::kSend : Act::kSkip; };

  // Send the pulse and stop with its cluster open
  bench.next_seq = 20000;
  bench.add(0, 20400, 20, 4, 14.0, false);
  h.progress("beam 0 from 20000, pulse at trial 20 width 4 arriving at 20400");
  bench.feed(520);
  bench.wait_idle();
  h.check(bench.chain().triggers(0) == 0, "trigger raised before the resync");

  // Send a held spectrum at 19,419, then noise from 19,420 on
  bench.pulses.clear();
  bench.shift[0] = 19419 - int64_t(bench.next_seq);
  h.progress("beam 0 resynchronizes at 19420");
  bench.feed(1251);
  bench.settle();
  bench.compare(true);
  check_incomplete_cutouts(h, bench);
}

// Spectra with constant, saturated, stepped and outlier channels trigger on noise.
// Every beam then restarts 5,000 samples ahead with triggers owed.
void test_cutout_restart_forward(TopHarness& h) {
  Bench bench(h);
  bench.noise(kNoiseMean, kNoiseSigma);
  bench.configure(kOwedTriggerSet);
  std::mt19937_64 rng(h.seed() * 67 + 41);
  bench.shape = [&](uint32_t beam, uint64_t seq, std::vector<uint8_t>& data) {
    for (uint32_t c = 0; c < 4; c++) data[c] = 70;
    for (uint32_t c = 4; c < 8; c++) data[c] = 255;
    for (uint32_t c = 8; c < 12; c++) data[c] = uint8_t(40 + 30 * ((seq / (97 + 13 * beam)) % 4));
    for (uint32_t c = 12; c < 16; c++) {
      if (rng() % 50 == 0) data[c] = 250;
    }
  };
  bench.next_seq = 0;
  h.progress("1,200 periods of every beam from 0");
  bench.feed(1200);
  bench.wait_idle();

  // Send a held spectrum of every beam 5,000 ahead, then the next
  for (uint32_t beam = 0; beam < h.model.sizes().num_beams; beam++) bench.shift[beam] = 5000;
  h.progress("every beam restarts at %llu", (unsigned long long)(bench.next_seq + 5001));
  bench.feed(400);
  bench.settle();
  bench.compare(true);
  check_incomplete_cutouts(h, bench);
}

// Owed pulse of beam 0 at trial 20 and width 4, arriving at the bottom of the band at 20,400
constexpr uint64_t kOwedStart = 20000;
constexpr uint64_t kOwedArrival = 20400;
constexpr uint64_t kOwedEnd = 20520;

// Configure for an owed trigger and send only beam 0, with its pulse at 20,400
Pulse owed_pulse(TopHarness& h, Bench& bench) {
  // Halve the pace, because one beam leaves the search a quarter of its load
  bench.pace = kPace / 2;
  bench.noise(kNoiseMean, kNoiseSigma);
  bench.configure(kOwedTriggerSet);
  bench.plan = [](uint32_t beam, uint64_t) { return beam == 0 ? Act::kSend : Act::kSkip; };
  Pulse pulse = bench.add(0, kOwedArrival, 20, 4, 14.0, false);
  h.progress("beam 0 pulse at trial 20 width 4 arriving at %llu",
             (unsigned long long)kOwedArrival);
  return pulse;
}

// Send the pulse and stop with its cluster open
Pulse send_owed_pulse(TopHarness& h, Bench& bench) {
  Pulse pulse = owed_pulse(h, bench);
  bench.next_seq = kOwedStart;
  bench.feed(kOwedEnd - kOwedStart);
  bench.wait_idle();
  h.check(bench.chain().triggers(0) == 0, "trigger raised while the cluster should be open");
  bench.pulses.clear();
  return pulse;
}

// Send a held spectrum of beam 0, then the spectra after it from the next sequence number
void restart_beam(TopHarness& h, Bench& bench, size_t number, uint64_t held, uint64_t periods) {
  uint64_t expected = mfrb::seq_add(bench.next_seq, bench.shift[0]);
  h.progress("restart %zu: beam 0 held at %llu (%+lld from %llu), %llu spectra from %llu",
             number, (unsigned long long)held, (long long)seq_diff(held, expected),
             (unsigned long long)expected, (unsigned long long)(periods - 1),
             (unsigned long long)mfrb::seq_add(held, 1));
  bench.shift[0] = seq_diff(held, bench.next_seq);
  bench.feed(periods);
}

// Restart beam 0 once at each held sequence number. After each pair the search goes idle,
// or, while the search is held up, the pair is only taken.
void restart_pairs(TopHarness& h, Bench& bench, const std::vector<uint64_t>& held,
                   bool wait_search = true) {
  for (size_t k = 0; k < held.size(); k++) {
    restart_beam(h, bench, k + 1, held[k], 2);
    if (wait_search) {
      bench.wait_idle();
    } else {
      bench.wait_taken();
    }
  }
  h.check(bench.chain().triggers(0) == 0, "trigger raised during the restart pairs");
}

std::vector<uint64_t> far_pairs(uint32_t count) {
  std::vector<uint64_t> held;
  for (uint64_t k = 1; k <= count; k++) held.push_back(kOwedEnd + 100000 * k);
  return held;
}

bool near_pulse(const Pulse& pulse, uint64_t peak) {
  int64_t from_arrival = seq_diff(peak, pulse.arrival);
  return from_arrival >= -32 && from_arrival <= int64_t(pulse.width) + 96;
}

// Check that the pulse's one cut-out leaves with status 1 and a slot of zeros, in the model
// and at the ports
void check_stale_cutout(TopHarness& h, Bench& bench, const Pulse& pulse) {
  const std::vector<mfrb::be::Cutout>& cuts = bench.chain().backend().cutouts();
  h.check(cuts.size() == 1, "model: %zu cut-outs, expected the one of the owed trigger",
          cuts.size());
  for (const mfrb::be::Cutout& cut : cuts) {
    h.progress("model: cut-out of beam %u peak %llu, status %u, zeros from sample %u of %u",
               cut.beam, (unsigned long long)cut.peak, cut.status, cut.zero_from, cut.samples);
    h.check(cut.beam == 0 && near_pulse(pulse, cut.peak),
            "model: cut-out of beam %u peak %llu is not the pulse's", cut.beam,
            (unsigned long long)cut.peak);
    h.check(cut.status == mfrb::be::kCutIncomplete && cut.zero_from == 0,
            "model: status %u and zeros from sample %u, expected status 1 and zeros throughout",
            cut.status, cut.zero_from);
  }
  check_incomplete_cutouts(h, bench);
  h.expect_reg(MFRB_CNT_CUTOUT_DONE, 0, 0xFFFFFFFF, "CNT_CUTOUT_DONE");
}

// Check that the pulse's one cut-out leaves with status 0. Its slot is compared with the ring
// as the completion is taken.
void check_current_cutout(TopHarness& h, Bench& bench, const Pulse& pulse) {
  const std::vector<mfrb::be::Cutout>& cuts = bench.chain().backend().cutouts();
  h.check(cuts.size() == 1, "model: %zu cut-outs, expected the one of the pulse", cuts.size());
  for (const mfrb::be::Cutout& cut : cuts) {
    h.progress("model: cut-out of beam %u peak %llu, status %u", cut.beam,
               (unsigned long long)cut.peak, cut.status);
    h.check(cut.beam == 0 && near_pulse(pulse, cut.peak) && cut.status == mfrb::be::kCutComplete,
            "model: cut-out of beam %u peak %llu has status %u, expected the pulse's with "
            "status 0", cut.beam, (unsigned long long)cut.peak, cut.status);
  }
  uint32_t seen = 0;
  for (const Taken& t : bench.taken) {
    if (t.record.kind() != Record::kCutout) continue;
    uint32_t status = uint32_t(bits(t.record.words[1], 56, 8));
    h.progress("completion of beam %u peak %llu at cycle %llu: status %u", t.record.beam(),
               (unsigned long long)t.record.seq(), (unsigned long long)t.cycle, status);
    h.check(status == mfrb::be::kCutComplete, "cut-out of peak %llu: status %u, expected 0",
            (unsigned long long)t.record.seq(), status);
    seen++;
  }
  h.check(seen == 1, "%u completions, expected 1", seen);
  h.expect_reg(MFRB_CNT_CUTOUT_DONE, 1, 0xFFFFFFFF, "CNT_CUTOUT_DONE");
  h.expect_reg(MFRB_CNT_CUTOUT_INCOMPLETE, 0, 0xFFFFFFFF, "CNT_CUTOUT_INCOMPLETE");
}

// Restart beam 0 in pairs while its trigger is owed, then once more with the periods
// given, so that the flush at the first block of the last epoch raises the trigger
void run_stale(TopHarness& h, const std::vector<uint64_t>& held, uint64_t last, uint64_t periods,
               const std::function<void(Bench&)>& check_span = nullptr) {
  Bench bench(h);
  Pulse pulse = send_owed_pulse(h, bench);
  restart_pairs(h, bench, held);
  restart_beam(h, bench, held.size() + 1, last, periods);
  bench.settle();
  bench.compare(true);
  if (check_span) check_span(bench);
  check_stale_cutout(h, bench, pulse);
}

// Restart far ahead in pairs, then resynchronize 1,100 samples back over the pulse
void run_stale_back(TopHarness& h, uint32_t pairs) { run_stale(h, far_pairs(pairs), 19420, 1251); }

void test_stale_15(TopHarness& h) { run_stale_back(h, 15); }
void test_stale_16(TopHarness& h) { run_stale_back(h, 16); }
void test_stale_31(TopHarness& h) { run_stale_back(h, 31); }
void test_stale_32(TopHarness& h) { run_stale_back(h, 32); }

// Every restart moves beam 0 forward by about 2^44, so that sixteen of them come round
// the 48-bit range to 21,000, just after the span and inside the time rule
void test_stale_forward(TopHarness& h) {
  const uint64_t step = uint64_t(1) << 44;
  const uint64_t last = 20999;
  std::vector<uint64_t> held;
  for (uint64_t k = 1; k <= 15; k++) held.push_back(mfrb::seq_add(kOwedEnd, int64_t(k * step)));
  h.check(seq_diff(last, mfrb::seq_add(held.back(), 2)) > int64_t(mfrb::kGapMax),
          "the last restart is not forward");
  run_stale(h, held, last, 401, [&](Bench& bench) {
    for (const mfrb::be::Cutout& cut : bench.chain().backend().cutouts()) {
      h.check(seq_diff(mfrb::seq_add(cut.span_start, cut.span_len), last + 1) <= 0,
              "span %llu + %u reaches the new epoch", (unsigned long long)cut.span_start,
              cut.span_len);
    }
  });
}

// Restarts alternate between 120,521 and one start, and the sixteenth returns to
// that start and runs over the pulse again
void run_stale_alternate(TopHarness& h, uint64_t start) {
  std::vector<uint64_t> held;
  for (uint32_t k = 1; k <= 15; k++) held.push_back(k % 2 ? kOwedEnd + 100000 : start - 1);
  run_stale(h, held, start - 1, 1251);
}

void test_stale_same_start(TopHarness& h) { run_stale_alternate(h, 19421); }
void test_stale_own_start(TopHarness& h) { run_stale_alternate(h, kOwedStart); }

// The sixteenth restart admits the trigger, and a seventeenth comes while the
// copy still waits for the span to become durable
void test_stale_copy_restart(TopHarness& h) {
  Bench bench(h);
  Pulse pulse = send_owed_pulse(h, bench);
  restart_pairs(h, bench, far_pairs(15));

  // Stop about 400 samples short of the span
  restart_beam(h, bench, 16, 19420, 501);
  h.progress("%zu completions taken with %zu cut-outs admitted", bench.count(Record::kCutout),
             bench.chain().completions());

  restart_beam(h, bench, 17, 1000000, 401);
  bench.settle();
  bench.compare(true);
  check_stale_cutout(h, bench, pulse);
}

// Send the pulse in an epoch that begins at 20,000, after the restart pairs given when
// there are any, so that its trigger follows the time link and its cut-out is complete
void run_current(TopHarness& h, uint32_t pairs) {
  Bench bench(h);
  Pulse pulse = owed_pulse(h, bench);
  if (pairs == 0) {
    bench.next_seq = kOwedStart;
    bench.feed(1770);
  } else {
    bench.next_seq = 15000;
    bench.feed(2);
    bench.wait_idle();
    restart_pairs(h, bench, far_pairs(pairs));
    restart_beam(h, bench, pairs + 1, kOwedStart - 1, 1771);
  }
  bench.settle();
  bench.compare(true);
  check_current_cutout(h, bench, pulse);
}

void test_owed_no_restart(TopHarness& h) { run_current(h, 0); }
void test_owed_after_restarts(TopHarness& h) { run_current(h, 15); }

// Beams 0 and 1 each owe the trigger of the same pulse. Beam 1 alone restarts,
// 15 times far ahead in pairs and a sixteenth time at 20,300 (held at 20,299),
// so that its new epoch runs over the span again, while beam 0 sends on. The
// flush at the first block of beam 1 raises a stale trigger, and the time link
// raises that of beam 0 about 600 periods later, with the restart counts of the
// two beams 16 apart.
void test_stale_two_beams(TopHarness& h) {
  Bench bench(h);
  bench.pace = kPace / 2;
  bench.noise(kNoiseMean, kNoiseSigma);
  bench.configure(kOwedTriggerSet);
  bench.plan = [](uint32_t beam, uint64_t) { return beam < 2 ? Act::kSend : Act::kSkip; };
  Pulse kept = bench.add(0, kOwedArrival, 20, 4, 14.0, false);
  Pulse moved = bench.add(1, kOwedArrival, 20, 4, 14.0, false);
  h.progress("beams 0 and 1 from %llu, pulse at trial 20 width 4 arriving at %llu",
             (unsigned long long)kOwedStart, (unsigned long long)kOwedArrival);
  bench.next_seq = kOwedStart;
  bench.feed(kOwedEnd - kOwedStart);
  bench.wait_idle();
  h.check(bench.chain().triggers(0) + bench.chain().triggers(1) == 0,
          "trigger raised while the clusters should be open");
  bench.pulses.clear();

  // Restart beam 1 only
  for (uint64_t k = 1; k <= 15; k++) {
    uint64_t held = kOwedEnd + 100000 * k;
    bench.shift[1] = seq_diff(held, bench.next_seq);
    bench.feed(2);
    bench.wait_idle();
  }
  h.progress("beam 1 held at 20299 after 15 restarts, beam 0 at %llu",
             (unsigned long long)bench.next_seq);
  bench.shift[1] = seq_diff(20299, bench.next_seq);
  bench.feed(700);
  bench.settle();
  bench.compare(true);

  // Check the model's verdicts, then the block's
  const std::vector<mfrb::be::Cutout>& cuts = bench.chain().backend().cutouts();
  h.check(cuts.size() == 2, "model: %zu cut-outs, expected one a beam", cuts.size());
  for (const mfrb::be::Cutout& cut : cuts) {
    h.progress("model: cut-out of beam %u peak %llu, status %u, zeros from sample %u of %u",
               cut.beam, (unsigned long long)cut.peak, cut.status, cut.zero_from, cut.samples);
    const Pulse& pulse = cut.beam == 0 ? kept : moved;
    uint32_t status = cut.beam == 0 ? mfrb::be::kCutComplete : mfrb::be::kCutIncomplete;
    h.check(cut.beam < 2 && near_pulse(pulse, cut.peak) && cut.status == status,
            "model: cut-out of beam %u peak %llu has status %u, expected %u", cut.beam,
            (unsigned long long)cut.peak, cut.status, status);
  }
  check_incomplete_cutouts(h, bench);
  uint32_t complete = 0;
  for (const Taken& t : bench.taken) {
    if (t.record.kind() != Record::kCutout) continue;
    uint32_t status = uint32_t(bits(t.record.words[1], 56, 8));
    h.progress("completion of beam %u peak %llu at cycle %llu: status %u", t.record.beam(),
               (unsigned long long)t.record.seq(), (unsigned long long)t.cycle, status);
    if (t.record.beam() == 0) {
      h.check(status == mfrb::be::kCutComplete, "cut-out of beam 0: status %u, expected 0",
              status);
      complete++;
    }
  }
  h.check(complete == 1, "%u completions of beam 0, expected 1", complete);
  h.expect_reg(MFRB_CNT_CUTOUT_DONE, 1, 0xFFFFFFFF, "CNT_CUTOUT_DONE");
}

// Held sequence numbers one ring depth apart from 21,430 on
std::vector<uint64_t> ring_pairs(TopHarness& h, uint32_t count) {
  const uint64_t depth = h.model.sizes().ring_depth(0);
  std::vector<uint64_t> held;
  for (uint64_t k = 1; k <= count; k++) held.push_back(21430 + depth * k);
  return held;
}

// Hold the input while the search is more than two blocks behind the model
void follow_search(Bench& bench) {
  bench.pace = 1;
  bench.during_period = [&bench](uint64_t) {
    bench.poll();
    while (bench.chain().blocks().size() > size_t(bench.read(MFRB_CNT_BLOCKS)) + 2) {
      bench.step(32);
      bench.poll();
    }
  };
}

// Cycle from which uc_cutout_stale_flight_* hold read data off, about 320 cycles
// after the pulse segment has been taken
constexpr uint64_t kFlightHold = 20576;

// Read data is held off with blocks of beam 0 in flight, beam 0 restarts far
// ahead in pairs and then once back over its pulse, and read data returns. The
// flush at the first block of the last epoch raises the owed trigger, whose
// cluster is then as many epochs old as there were restarts. A hold cycle of 0
// starts the hold as soon as the pulse segment has been taken. Without the drain,
// read data returns 2,000 cycles after the last restart is taken, while the
// front end may still be working through the restarts.
void run_stale_flight(TopHarness& h, uint32_t pairs, uint64_t hold_from = kFlightHold,
                      bool drain = true) {
  Bench bench(h);
  Pulse pulse = owed_pulse(h, bench);
  bench.noise(100, 8);
  h.mem.set_write_latency(4, 40);
  h.write(MFRB_IRQ_ENABLE, MFRB_EVT_CUTOUT_INCOMPLETE);
  uint64_t irq_edge = 0;
  h.on_edge = [&](const EdgeSample& e) {
    if (e.irq && irq_edge == 0) irq_edge = e.edge;
  };
  if (hold_from != 0) h.mem.hold_read_data(hold_from);

  // Send the pulse as fast as the search follows
  follow_search(bench);
  bench.next_seq = kOwedStart;
  bench.feed(430);
  bench.wait_taken();
  bench.during_period = nullptr;
  h.progress("pulse segment taken at cycle %llu", (unsigned long long)h.mem.cycle());
  if (hold_from == 0) {
    hold_from = h.mem.cycle();
    h.mem.hold_read_data(hold_from);
  }
  h.check(h.mem.cycle() <= hold_from, "read data held off from cycle %llu, before the pulse was "
          "taken", (unsigned long long)hold_from);

  // Hold read data off and check that blocks are still due
  if (h.mem.cycle() < hold_from) bench.step(hold_from - h.mem.cycle());
  h.progress("read data held off from cycle %llu", (unsigned long long)hold_from);
  bench.step(3000);
  const uint32_t done = bench.read(MFRB_CNT_BLOCKS);
  const size_t due = bench.chain().blocks().size();
  h.progress("CNT_BLOCKS %u with %zu blocks due", done, due);
  h.check(done < due, "every due block is done, so no block is in flight across the restarts");

  // Restart far ahead, then back over the pulse
  restart_pairs(h, bench, ring_pairs(h, pairs), false);
  restart_beam(h, bench, pairs + 1, 19330, 2);
  bench.wait_taken();

  // Wait for the front end to pass on every restart before read data returns.
  // Restarts queue up in the input FIFO, and the blocks in flight must reach
  // clustering only after the last of them.
  const uint64_t taken = h.cycle();
  while (drain && !(bench.read(MFRB_STATUS) & MFRB_STATUS_FRONT_END_IDLE) &&
         h.cycle() - taken < 400000) {
    bench.step(64);
  }
  bool idle = bench.read(MFRB_STATUS) & MFRB_STATUS_FRONT_END_IDLE;
  h.check(idle || !drain, "front end not idle %llu cycles after the last restart was taken",
          (unsigned long long)(h.cycle() - taken));
  h.progress("front end %s %llu cycles after the last restart was taken",
             idle ? "idle" : "busy", (unsigned long long)(h.cycle() - taken));
  bench.step(2000);
  h.mem.end_read_holds(h.mem.cycle());
  h.progress("read data returns after %llu cycles",
             (unsigned long long)(h.mem.cycle() - hold_from));

  // Send the last epoch on and check the cut-out
  follow_search(bench);
  bench.feed(1249);
  bench.settle();
  bench.compare(true);
  check_stale_cutout(h, bench, pulse);
  h.on_edge = nullptr;
  h.progress("irq first high at edge %llu", (unsigned long long)irq_edge);
  h.check(irq_edge != 0 && h.last_edge().irq, "irq not high with CUTOUT_INCOMPLETE enabled");
}

void test_stale_flight_63(TopHarness& h) { run_stale_flight(h, 62); }
void test_stale_flight_64(TopHarness& h) { run_stale_flight(h, 63); }
void test_stale_flight_128(TopHarness& h) { run_stale_flight(h, 127); }
void test_stale_flight_early(TopHarness& h) { run_stale_flight(h, 62, 0, false); }

// The owed pulse of uc_cutout_owed_no_restart, with beam 0 moved 100,000 samples
// ahead (a held packet and the next) as soon as the first sample of its span
// has come back from memory. The restart then lands while the copy still has
// reads to issue or in flight, with the memory model's random read latency.
// Samples that return after the epoch change must be written as zeros.
void test_restart_in_copy(TopHarness& h) {
  Bench bench(h);
  Pulse pulse = owed_pulse(h, bench);
  const uint64_t channels = h.model.sizes().num_channels;
  const uint64_t depth = h.model.sizes().ring_depth(0);
  const uint64_t hist = h.ring_bases()[0];

  // Follow every read burst, and note when each sample of the span comes back
  struct Burst {
    uint64_t addr;
    uint32_t beats;
    uint32_t done;
  };
  std::map<uint32_t, std::deque<Burst>> bursts;
  uint64_t span_first = 0;
  uint32_t span_len = 0;
  std::vector<uint64_t> returned;
  uint64_t new_epoch_slot = UINT64_MAX;
  uint64_t new_epoch_edge = UINT64_MAX;
  auto span_index = [&](uint64_t addr) -> int64_t {
    if (span_len == 0 || addr < hist || addr >= hist + depth * channels) return -1;
    if ((addr - hist) % channels != channels - AxiMem::kBeatBytes) return -1;
    uint64_t k = ((addr - hist) / channels - span_first) & (depth - 1);
    return k < span_len ? int64_t(k) : -1;
  };
  h.on_edge = [&](const EdgeSample& e) {
    if (e.req.arvalid && e.rsp.arready) {
      bursts[e.req.arid].push_back({e.req.araddr, e.req.arlen + 1, 0});
    }
    if (e.rsp.rvalid && e.req.rready && !bursts[e.rsp.rid].empty()) {
      Burst& b = bursts[e.rsp.rid].front();
      int64_t k = span_index(b.addr + uint64_t(b.done) * AxiMem::kBeatBytes);
      if (++b.done == b.beats) bursts[e.rsp.rid].pop_front();
      if (k >= 0 && returned[size_t(k)] == UINT64_MAX) returned[size_t(k)] = e.edge;
    }
    if (new_epoch_slot != UINT64_MAX && new_epoch_edge == UINT64_MAX && e.req.awvalid &&
        e.rsp.awready && e.req.awaddr == hist + new_epoch_slot * channels) {
      new_epoch_edge = e.edge;
    }
  };

  // Feed until the model has admitted the cut-out and its first sample is back
  bench.next_seq = kOwedStart;
  bench.stop_when = [&] {
    if (span_len == 0 && !bench.chain().backend().cutouts().empty()) {
      const mfrb::be::Cutout& cut = bench.chain().backend().cutouts().front();
      span_first = cut.span_start;
      span_len = cut.samples;
      returned.assign(span_len, UINT64_MAX);
      h.progress("model admitted the cut-out of peak %llu, span %llu + %u",
                 (unsigned long long)cut.peak, (unsigned long long)span_first, span_len);
    }
    return std::any_of(returned.begin(), returned.end(),
                       [](uint64_t edge) { return edge != UINT64_MAX; });
  };
  if (!bench.feed(1770)) {
    h.on_edge = nullptr;
    h.check(false, "no read of the span came back");
    return;
  }

  // Keep the span's ring bytes, then restart beam 0
  std::vector<int8_t> want(span_len * channels);
  for (uint64_t k = 0; k < want.size(); k++) {
    want[k] = h.model.frontend().rings().sample(0, 0, seq_add(span_first, int64_t(k / channels)),
                                                uint32_t(k % channels));
  }
  const uint64_t held = seq_add(bench.next_seq, 100000);
  new_epoch_slot = seq_add(held, 1) & (depth - 1);
  const uint64_t restart_edge = h.cycle();
  h.progress("beam 0 held at %llu and restarted at the next packet", (unsigned long long)held);
  h.send(h.beamformer.spectrum_packet(0, held));
  h.send(h.beamformer.spectrum_packet(0, seq_add(held, 1)));
  bench.shift[0] = seq_diff(seq_add(held, 2), bench.next_seq);
  bench.feed(300);
  bench.settle();
  h.on_edge = nullptr;

  // Samples back before the restart was sent, and before the new epoch's first write
  uint32_t before_restart = 0;
  uint32_t before_epoch = 0;
  while (before_restart < span_len && returned[before_restart] <= restart_edge) before_restart++;
  while (before_epoch < span_len && returned[before_epoch] < new_epoch_edge) before_epoch++;
  h.progress("span samples back at the ports: %u before the restart was sent, %u before the new "
             "epoch's first ring write at edge %llu, of %u",
             before_restart, before_epoch, (unsigned long long)new_epoch_edge, span_len);
  h.check(before_epoch < span_len, "every read of the span was back before the new epoch began, "
          "so the restart missed the copy");

  // The slot holds the ring up to a sample and zeros from there on
  const Taken* done = nullptr;
  for (const Taken& t : bench.taken) {
    if (t.record.kind() == Record::kCutout && t.record.beam() == 0) done = &t;
  }
  h.check(done != nullptr, "no completion of beam 0");
  if (!done) return;
  uint32_t status = uint32_t(bits(done->record.words[1], 56, 8));
  uint64_t base = bench.slot_address(uint32_t(bits(done->record.words[1], 48, 8)));
  uint32_t data_end = 0;
  while (data_end < span_len) {
    bool zero = true;
    for (uint64_t c = 0; c < channels; c++) {
      zero = zero && h.mem.peek(base + data_end * channels + c) == 0;
    }
    if (zero) break;
    data_end++;
  }
  uint64_t wrong = 0;
  for (uint64_t k = 0; k < want.size(); k++) {
    uint8_t expect = k < data_end * channels ? uint8_t(want[k]) : 0;
    wrong += h.mem.peek(base + k) != expect;
  }
  h.progress("completion at cycle %llu: status %u, ring data in samples 0 to %u, zeros after",
             (unsigned long long)done->cycle, status, data_end);
  h.check(status == mfrb::be::kCutIncomplete, "cut-out status %u, expected 1", status);
  h.check(wrong == 0, "%llu slot bytes are neither the ring's nor zeros after it",
          (unsigned long long)wrong);
  h.check(data_end <= before_epoch, "sample %u came back after the new epoch began but holds data",
          data_end > 0 ? data_end - 1 : 0);

  // Give the model the sample the copy stopped at, then compare as usual
  bench.chain().cutout_epoch_changed(0, seq_add(span_first, data_end));
  bench.compare(true);
  check_incomplete_cutouts(h, bench);
  h.check(near_pulse(pulse, bench.chain().backend().cutouts().front().peak),
          "the cut-out is not the pulse's");
}

void test_reconfig(TopHarness& h) { run_reconfig(h, true); }

void test_reconfig_no_zero_dm(TopHarness& h) { run_reconfig(h, false); }

// Output order, memory errors and a search reset behind a held record

// Kinds of the records taken from m_axis, in order
class OrderLog {
 public:
  explicit OrderLog(TopHarness& h) : h_(h) {
    h_.on_edge = [this](const EdgeSample&) {
      if (h_.sink.records() == seen_) return;
      seen_ = h_.sink.records();
      kinds.push_back(h_.sink.last_kind());
    };
  }
  ~OrderLog() { h_.on_edge = nullptr; }

  std::vector<uint8_t> kinds;

  void restart() {
    kinds.clear();
    seen_ = h_.sink.records();
  }

 private:
  TopHarness& h_;
  uint64_t seen_ = 0;
};

std::string kind_letters(const std::vector<uint8_t>& kinds) {
  const char letters[] = "?cTRD";
  std::string text;
  for (uint8_t kind : kinds) text += kind <= 4 ? letters[kind] : '?';
  return text;
}

// A record already shown or half sent when the output opens leaves first
bool output_started(TopHarness& h) {
  return h.sink.mid_record() || (h.last_edge().m_tvalid && !h.last_edge().m_tready);
}

// Records queued behind a held output leave by kind once it opens. The search is
// idle, so no trigger, resync or candidate joins them, and a cut-out that has
// finished its copy is ready from the start.
void check_release_order(TopHarness& h, const std::vector<uint8_t>& kinds, bool started,
                         bool completion_ready, const char* when) {
  size_t from = started && !kinds.empty() ? 1 : 0;
  size_t last_trigger = SIZE_MAX;
  size_t first_completion = SIZE_MAX;
  size_t first_resync = SIZE_MAX;
  size_t last_resync = SIZE_MAX;
  size_t first_candidate = SIZE_MAX;
  for (size_t i = from; i < kinds.size(); i++) {
    if (kinds[i] == Record::kTrigger) last_trigger = i;
    if (kinds[i] == Record::kCutout && first_completion == SIZE_MAX) first_completion = i;
    if (kinds[i] == Record::kResync) {
      if (first_resync == SIZE_MAX) first_resync = i;
      last_resync = i;
    }
    if (kinds[i] == Record::kCandidate && first_candidate == SIZE_MAX) first_candidate = i;
  }
  size_t lower = std::min(first_resync, first_candidate);
  h.progress("%s: %zu records after the release%s: %s", when, kinds.size(),
             started ? ", the first already started" : "", kind_letters(kinds).c_str());
  h.check(last_trigger == SIZE_MAX || last_trigger < lower,
          "%s: trigger at position %zu after a resync or candidate at %zu", when, last_trigger,
          lower);
  h.check(last_resync == SIZE_MAX || first_candidate == SIZE_MAX || last_resync < first_candidate,
          "%s: resync at position %zu after the candidate at %zu", when, last_resync,
          first_candidate);
  if (completion_ready) {
    h.check(first_completion != SIZE_MAX && first_completion < lower,
            "%s: first completion at position %zu, resync or candidate at %zu", when,
            first_completion, lower);
  }
}

// Pass-0 pulses in every beam, one after another
void pass0_pulses(TopHarness& h, Bench& bench, std::mt19937_64& rng, uint64_t from,
                  uint32_t per_beam, double snr) {
  const uint32_t delays = h.model.sizes().num_delays;
  for (uint32_t beam = 0; beam < h.model.sizes().num_beams; beam++) {
    uint64_t start = from + 20 * beam;
    for (uint32_t k = 0; k < per_beam; k++) {
      uint32_t trial = draw_trial(rng, 0, delays);
      uint32_t width = 1u << (rng() % 4);
      uint32_t sweep = bench.tracks().offset(trial, h.model.sizes().num_channels - 1);
      const Pulse& p =
          bench.add(beam, start + sweep, trial, width, raw_amplitude(h, snr, width), false);
      start = p.tail() + 150;
    }
  }
}

// Hold the output over a run of pulses, then let it drain with the search idle
void hold_over_pulses(TopHarness& h, Bench& bench, OrderLog& log, const char* when) {
  h.sink.ready_percent = 0;
  bench.feed_to_end(400);
  bench.wait_idle();
  // Give the DMA time to finish the copy it can make while the output is held
  bench.step(20000);
  bool started = output_started(h);
  size_t due = bench.chain().completions();
  size_t taken = bench.count(Record::kCutout);
  log.restart();
  bench.settle();
  check_release_order(h, log.kinds, started, due > taken, when);
}

void test_output_priority(TopHarness& h) {
  Bench bench(h);
  bench.noise(kNoiseMean, kNoiseSigma);
  bench.configure({{MFRB_SH_RATE, 0x00400040}});
  OrderLog log(h);
  std::mt19937_64 rng(h.seed() * 53 + 23);
  const uint32_t beams = h.model.sizes().num_beams;

  // Five pulses a beam behind a held output, more triggers than the queue of 16
  pass0_pulses(h, bench, rng, bench.next_seq + pass_ready(h, 0) + 80, 5, 40);
  h.progress("%zu pass-0 pulses with the output held", bench.pulses.size());
  bench.feed(20);
  hold_over_pulses(h, bench, log, "first hold");
  bench.compare(true);

  // Five restarts of every beam behind the held output, beams 0 and 1 back to back
  h.progress("every beam restarts five times with the output held");
  h.sink.ready_percent = 0;
  uint32_t drops_before = h.read(MFRB_CNT_RESYNC_DROP);
  uint64_t target = bench.next_seq;
  for (uint32_t round = 0; round < 5; round++) {
    target += 5000;
    for (uint32_t beam = 0; beam < beams; beam++) {
      h.send(h.beamformer.packet(beam, target, bench.spectrum(beam, target, Rfi::kNone)));
    }
    for (uint32_t beam = 0; beam < beams; beam++) {
      h.send(h.beamformer.packet(beam, target + 1, bench.spectrum(beam, target + 1, Rfi::kNone)));
    }
    bench.wait_taken();
    bench.wait_idle();
  }
  bench.next_seq = target + 2;
  uint32_t drops = h.read(MFRB_CNT_RESYNC_DROP) - drops_before;
  h.progress("%u resync records dropped behind the held output", drops);
  // The queue holds 16, and one more may wait at the output
  h.check(drops == 5 * beams - 16 || drops == 5 * beams - 17,
          "%u resync records dropped of %u raised behind the held output", drops, 5 * beams);

  // The model cannot tell when the queue was full, so the event is checked and cleared here
  h.check(h.read(MFRB_EVENT) & MFRB_EVT_RESYNC_DROP, "RESYNC_DROP not set after %u drops", drops);
  h.write(MFRB_EVENT, MFRB_EVT_RESYNC_DROP);

  // Pulses in the new epochs, still held
  pass0_pulses(h, bench, rng, bench.next_seq + pass_ready(h, 0) + 80, 1, 40);
  hold_over_pulses(h, bench, log, "second hold");
  bench.compare(true);
  uint32_t found = 0;
  for (const Pulse& p : bench.pulses) found += bench.best_candidate(p) != nullptr;
  h.check(found == bench.pulses.size(), "%u of %zu pulses found", found, bench.pulses.size());
}

// Region of memory that a test arms errors in
struct ErrorRegion {
  const char* name;
  uint64_t first;
  uint64_t last;
  bool read;
};

void test_mem_errors(TopHarness& h) {
  Bench bench(h);
  bench.noise(kNoiseMean, kNoiseSigma);
  bench.configure({{MFRB_SH_RATE, 0x00400040}});
  h.mem.keep_failed_writes = true;
  h.write(MFRB_IRQ_ENABLE, MFRB_EVT_MEM_ERR);
  std::mt19937_64 rng(h.seed() * 59 + 29);
  const mfrb::Sizes& sizes = h.model.sizes();

  // Regions from the base registers
  auto base = [&](uint32_t addr) { return uint64_t(h.read(addr)) << MFRB_PAGE_SHIFT; };
  const uint64_t hist = base(MFRB_HIST_BASE);
  const uint64_t p1 = base(MFRB_P1_BASE);
  const uint64_t p2 = base(MFRB_P2_BASE);
  const uint64_t fdmt = base(MFRB_FDMT_BASE);
  const uint64_t plane = base(MFRB_PLANE_BASE);
  const uint64_t cutout = base(MFRB_CUTOUT_BASE);
  auto ring_bytes = [&](unsigned pass) {
    return uint64_t(sizes.num_beams) * sizes.ring_depth(pass) * sizes.num_channels;
  };
  const std::vector<ErrorRegion> regions = {
      {"pass-0 ring", hist, hist + ring_bytes(0), true},
      {"pass-1 ring", p1, p1 + ring_bytes(1), true},
      {"pass-2 ring", p2, p2 + ring_bytes(2), true},
      {"FDMT rings", fdmt, plane, true},
      {"plane", plane, cutout, true},
      {"cut-out slots", cutout, cutout + uint64_t(bench.slots()) * bench.slot_pages() * 4096,
       false},
  };

  // Every region is armed three times, before and between the pulses
  uint32_t round = 0;
  auto arm_round = [&]() {
    for (const ErrorRegion& region : regions) {
      uint32_t resp = (round + uint32_t(&region - &regions[0])) % 2 ? AxiMem::kRespDecerr
                                                                   : AxiMem::kRespSlverr;
      if (region.read) h.mem.inject_read_error_in(region.first, region.last, resp);
      h.mem.inject_write_error_in(region.first, region.last, resp ^ 1);
    }
    h.progress("error round %u armed", round);
    round++;
  };

  // The count can only follow the responses that have been taken
  uint32_t last_count = 0;
  bench.during_period = [&](uint64_t seq) {
    uint64_t taken = h.mem.read_error_beats() + h.mem.write_error_bursts();
    uint32_t count = bench.read(MFRB_CNT_MEM_ERR);
    h.check(count >= last_count && count <= taken,
            "CNT_MEM_ERR reads %u at sample %llu, %llu error responses taken, %u before", count,
            (unsigned long long)seq, (unsigned long long)taken, last_count);
    last_count = count;
  };

  uint64_t origin = bench.next_seq;
  pass0_pulses(h, bench, rng, origin + pass_ready(h, 1) + 300, 2, 40);
  h.progress("%zu pass-0 pulses, errors on reads and writes of every region",
             bench.pulses.size());
  bench.feed(100);
  arm_round();
  bench.feed(300);
  arm_round();

  // Clear the event once no error has been answered for a while, and see irq fall.
  // Only the slot writes of each round can still be armed, as no cut-out has run.
  bench.stop_when = [&] { return h.mem.errors_armed() <= round; };
  h.check(bench.feed(400), "%zu errors still armed", h.mem.errors_armed());
  bench.wait_taken();
  auto quiet = [&] {
    const auto& hits = h.mem.errors_taken();
    return !hits.empty() && h.mem.cycle() - hits.back().cycle > 500;
  };
  for (uint32_t i = 0; i < 400 && !quiet(); i++) bench.step(100);
  h.check(quiet(), "no quiet stretch after %zu errors", h.mem.errors_taken().size());
  h.check(h.top().irq, "irq low with MEM_ERR set and enabled");
  uint64_t before = h.mem.read_error_beats() + h.mem.write_error_bursts();
  h.write(MFRB_EVENT, MFRB_EVT_MEM_ERR);
  h.run(2);
  if (h.mem.read_error_beats() + h.mem.write_error_bursts() == before) {
    h.check(!h.top().irq, "irq high two cycles after MEM_ERR was cleared");
  }
  arm_round();
  bench.feed_to_end(400);
  bench.settle();
  bench.compare(true);
  bench.check_plane("at the end");

  // Every region took an error in each direction it is used in
  for (const ErrorRegion& region : regions) {
    uint32_t reads = 0;
    uint32_t writes = 0;
    for (const AxiMem::ArmedError& e : h.mem.errors_taken()) {
      if (e.first != region.first) continue;
      (e.write ? writes : reads)++;
    }
    h.progress("%s: %u read and %u write errors taken", region.name, reads, writes);
    h.check(writes > 0 && (reads > 0 || !region.read), "%s took %u read and %u write errors",
            region.name, reads, writes);
  }
  uint64_t taken = h.mem.read_error_beats() + h.mem.write_error_bursts();
  uint32_t count = h.read(MFRB_CNT_MEM_ERR);
  h.progress("%llu read beats and %llu write bursts answered with an error, %zu still armed, "
             "CNT_MEM_ERR %u",
             (unsigned long long)h.mem.read_error_beats(),
             (unsigned long long)h.mem.write_error_bursts(), h.mem.errors_armed(), count);
  h.check(count == taken, "CNT_MEM_ERR %u, %llu error responses taken", count,
          (unsigned long long)taken);
  h.check(h.read(MFRB_EVENT) & MFRB_EVT_MEM_ERR, "MEM_ERR not set after the last round");
  h.check(h.top().irq, "irq low with MEM_ERR set and enabled");
  uint32_t found = 0;
  for (const Pulse& p : bench.pulses) found += bench.best_candidate(p) != nullptr;
  h.check(found == bench.pulses.size(), "%u of %zu pulses found", found, bench.pulses.size());
}

void test_reset_held_record(TopHarness& h) {
  Bench bench(h);
  bench.noise(kNoiseMean, kNoiseSigma);
  bench.configure({{MFRB_SH_RATE, 0x00400040}});
  std::mt19937_64 rng(h.seed() * 61 + 31);

  // Pulses behind a held output, so that triggers, completions and candidates queue
  pass0_pulses(h, bench, rng, bench.next_seq + pass_ready(h, 0) + 80, 3, 40);
  h.progress("%zu pass-0 pulses with the output held", bench.pulses.size());
  bench.feed(20);
  h.sink.ready_percent = 0;
  bench.feed_to_end(400);
  bench.wait_idle();
  bench.step(20000);
  const uint32_t fill = bench.read(MFRB_CUTOUT_FILL) & 0xFF;
  const uint32_t done = bench.read(MFRB_CNT_CUTOUT_DONE);
  const uint32_t incomplete = bench.read(MFRB_CNT_CUTOUT_INCOMPLETE);
  const uint32_t timeout = bench.read(MFRB_CNT_CUTOUT_TIMEOUT);
  size_t owed = bench.chain().completions() - bench.count(Record::kCutout);
  h.progress("CUTOUT_FILL %u, %zu completions owed", fill, owed);
  h.check(owed > 0, "no cut-out queued or being copied when the reset is written");

  // Let one word of the next record out
  h.sink.ready_percent = 100;
  for (uint32_t i = 0; i < 2000 && !h.sink.mid_record(); i++) bench.step(1);
  h.sink.ready_percent = 0;
  h.check(h.sink.mid_record(), "no record started on m_axis");
  const uint8_t kind = h.sink.partial().kind();
  const size_t words = h.sink.partial().words.size();
  const uint64_t records = h.sink.records();

  // The clear waits for the record that has started
  h.stream.paused = true;
  h.start_search_reset();
  uint64_t written = h.cycle();
  uint32_t early = 0;
  while (h.cycle() - written < 20000) {
    early += !(bench.read(MFRB_CONTROL) & MFRB_CONTROL_SEARCH_RESET);
    bench.step(200);
  }
  h.check(early == 0, "SEARCH_RESET read 0 %u times while a record of kind %u was half sent",
          early, kind);
  h.check(h.sink.records() == records && h.sink.mid_record(),
          "record of kind %u cut or ended while the output was held", kind);

  // Open the output: the record completes and no other one starts
  h.progress("record of kind %u held after %zu words for 20,000 cycles, output opened", kind,
             words);
  h.sink.ready_percent = 100;
  uint64_t opened = h.cycle();
  uint64_t cleared = 0;
  while (!cleared && h.cycle() - opened < 100000) {
    if (!(bench.read(MFRB_CONTROL) & MFRB_CONTROL_SEARCH_RESET)) cleared = h.cycle();
    bench.step(8);
  }
  h.check(cleared != 0, "search reset still busy %llu cycles after the output opened",
          (unsigned long long)(h.cycle() - opened));
  bench.step(20000);
  h.progress("search reset done %llu cycles after the output opened, %llu records after it",
             (unsigned long long)(cleared - opened),
             (unsigned long long)(h.sink.records() - records));
  h.check(h.sink.records() == records + 1 && !h.sink.mid_record(),
          "%llu records completed after the output opened, the held one only expected",
          (unsigned long long)(h.sink.records() - records));
  h.check(h.sink.last_kind() == kind, "last record of kind %u, the held one was %u",
          h.sink.last_kind(), kind);

  // Dropped cut-outs keep their slots and send no completion
  h.expect_reg(MFRB_CUTOUT_FILL, fill, 0xFF, "CUTOUT_FILL after the search reset");
  h.expect_reg(MFRB_CNT_CUTOUT_DONE, done, 0xFFFFFFFF, "CNT_CUTOUT_DONE after the search reset");
  h.expect_reg(MFRB_CNT_CUTOUT_INCOMPLETE, incomplete, 0xFFFFFFFF,
               "CNT_CUTOUT_INCOMPLETE after the search reset");
  h.expect_reg(MFRB_CNT_CUTOUT_TIMEOUT, timeout, 0xFFFFFFFF,
               "CNT_CUTOUT_TIMEOUT after the search reset");
  h.expect_reg(MFRB_EVENT, MFRB_EVT_SEARCH_RESET_DONE, MFRB_EVT_SEARCH_RESET_DONE,
               "EVENT after the search reset");
  bench.poll();
  bench.compare(false);

  // A new search from the slot pointer that the reset kept
  h.finish_search_reset();
  bench.new_segment(fill);
  clear_backend_counters(h);
  h.stream.paused = false;
  bench.next_seq += 2000;
  bench.pulses.clear();
  pass0_pulses(h, bench, rng, bench.next_seq + pass_ready(h, 0) + 80, 1, 40);
  bench.feed_to_end(400);
  bench.settle();
  bench.compare(true);
  const Taken* first = nullptr;
  for (const Taken& t : bench.taken) {
    if (t.record.kind() == Record::kCutout && !first) first = &t;
  }
  h.check(first != nullptr, "no cut-out completed after the search reset");
  if (first) {
    uint32_t slot = uint32_t(bits(first->record.words[1], 48, 8));
    h.check(slot == fill % bench.slots(), "first cut-out after the reset in slot %u, pointer %u",
            slot, fill % bench.slots());
  }
  uint32_t found = 0;
  for (const Pulse& p : bench.pulses) found += bench.best_candidate(p) != nullptr;
  h.check(found == bench.pulses.size(), "%u of %zu pulses found after the reset", found,
          bench.pulses.size());
}


// Counter reads and clears while spectra and records flow
void test_counters_live(TopHarness& h) {
  Bench bench(h);
  bench.noise(kNoiseMean, kNoiseSigma);
  bench.configure({{MFRB_SH_RATE, 0x00400040}});
  std::mt19937_64 rng(h.seed() * 67 + 37);
  const uint32_t beams = h.model.sizes().num_beams;

  // Single missing, flagged and repeated spectra, so that each counter moves by at
  // most one a packet. They keep away from the pulses, because a block with a
  // missing sample leaves the row statistics alone.
  const uint64_t start = bench.next_seq;
  pass0_pulses(h, bench, rng, bench.next_seq + pass_ready(h, 0) + 80, 3, 40);
  bench.plan = [&](uint32_t beam, uint64_t seq) {
    if (seq < start + 10 || seq % 7 != 3) return Act::kSend;
    for (const Pulse& p : bench.pulses) {
      if (p.beam == beam && seq + 400 > p.first() && seq < p.tail() + 100) return Act::kSend;
    }
    uint32_t draw = uint32_t(rng() % 100);
    if (draw < 8) return Act::kSkip;
    if (draw < 16) return Act::kFlag;
    return Act::kSend;
  };
  const uint64_t end = [&] {
    uint64_t last = 0;
    for (const Pulse& p : bench.pulses) last = std::max(last, p.tail() + 400);
    return last;
  }();
  const uint64_t clear_from = bench.next_seq + (end - bench.next_seq) / 3;
  h.progress("%zu pulses, counters read every period and cleared from sample %llu",
             bench.pulses.size(), (unsigned long long)clear_from);

  // Front-end counters are cleared after their read, so the sum of the reads
  // before each clear and the last value must stay within the events that fell
  // between a read's setup cycle and the clear's access cycle
  struct Live {
    uint32_t addr;
    const char* name;
    uint64_t block_sum = 0;
    uint64_t model_sum = 0;
    uint32_t last = 0;
    uint32_t clears = 0;
  };
  std::vector<Live> cleared = {{MFRB_CNT_SPECTRA, "CNT_SPECTRA"},
                               {MFRB_CNT_GAP_SAMPLES, "CNT_GAP_SAMPLES"},
                               {MFRB_CNT_FLAGGED, "CNT_FLAGGED"},
                               {MFRB_CNT_DUP, "CNT_DUP"}};
  uint32_t last_candidates = 0;
  uint32_t last_triggers = 0;
  uint32_t last_blocks = 0;
  uint32_t periods_read = 0;
  uint32_t live_errors = 0;
  auto live_check = [&](bool ok, const char* format, auto... args) {
    if (!ok && live_errors++ < 5) h.check(false, format, args...);
  };

  bench.during_period = [&](uint64_t seq) {
    // Repeat an old spectrum now and then
    if (seq % 11 == 5) bench.resend(uint32_t(rng() % beams), seq - 1 - rng() % 40);

    // The model counts a packet as its beats are taken, so none may be taken
    // between the model's value and the clear
    bool clear = seq >= clear_from && seq % 3 == 0;
    if (clear) {
      h.stream.paused = true;
      h.wait_for([&] { return !h.stream.in_packet(); }, 20000, "the open packet to finish");
    }
    for (Live& c : cleared) {
      uint32_t value = bench.read(c.addr);
      uint64_t model_now = h.model.counter(c.addr);
      live_check(value >= c.last, "%s went back from %u to %u at sample %llu", c.name, c.last,
                 value, (unsigned long long)seq);
      live_check(c.block_sum + value <= c.model_sum + model_now,
                 "%s: %llu counted so far, %llu events taken", c.name,
                 (unsigned long long)(c.block_sum + value),
                 (unsigned long long)(c.model_sum + model_now));
      c.last = value;
      if (!clear) continue;
      c.model_sum += h.model.counter(c.addr);
      c.block_sum += value;
      c.clears++;
      h.write(c.addr, uint32_t(rng()));
      c.last = 0;
    }
    h.stream.paused = false;

    // Back-end counters count a record before its first word leaves
    size_t candidates = bench.count(Record::kCandidate);
    size_t triggers = bench.count(Record::kTrigger);
    uint32_t cand_count = bench.read(MFRB_CNT_CANDIDATES);
    uint32_t trig_count = bench.read(MFRB_CNT_TRIGGERS);
    uint32_t blocks = bench.read(MFRB_CNT_BLOCKS);
    live_check(cand_count >= last_candidates && cand_count >= candidates,
               "CNT_CANDIDATES %u at sample %llu, %zu candidates taken, %u before", cand_count,
               (unsigned long long)seq, candidates, last_candidates);
    live_check(trig_count >= last_triggers && trig_count >= triggers,
               "CNT_TRIGGERS %u at sample %llu, %zu triggers taken, %u before", trig_count,
               (unsigned long long)seq, triggers, last_triggers);
    live_check(blocks >= last_blocks, "CNT_BLOCKS went back from %u to %u", last_blocks, blocks);
    last_candidates = cand_count;
    last_triggers = trig_count;
    last_blocks = blocks;
    periods_read++;
  };
  bench.feed(end - bench.next_seq);
  bench.during_period = nullptr;
  bench.plan = nullptr;
  bench.wait_taken();
  bench.wait_idle();

  // The last values, and a clear with the front end idle so that the model agrees
  for (Live& c : cleared) {
    uint32_t value = bench.read(c.addr);
    uint64_t model_total = c.model_sum + h.model.counter(c.addr);
    uint64_t block_total = c.block_sum + value;
    h.progress("%s: %llu counted over %u clears, %llu events", c.name,
               (unsigned long long)block_total, c.clears, (unsigned long long)model_total);
    h.check(block_total <= model_total && block_total + c.clears >= model_total,
            "%s: %llu counted over %u clears, %llu events", c.name,
            (unsigned long long)block_total, c.clears, (unsigned long long)model_total);
    h.check(c.clears > 100, "%s cleared only %u times", c.name, c.clears);
    h.write(c.addr, 0);
  }
  bench.settle();
  bench.compare(true);

  // The reads never ran ahead of the final counts
  uint32_t final_candidates = bench.read(MFRB_CNT_CANDIDATES);
  uint32_t final_triggers = bench.read(MFRB_CNT_TRIGGERS);
  uint32_t final_blocks = bench.read(MFRB_CNT_BLOCKS);
  h.check(last_candidates <= final_candidates && last_triggers <= final_triggers &&
              last_blocks <= final_blocks,
          "live reads %u, %u and %u above the final %u, %u and %u", last_candidates,
          last_triggers, last_blocks, final_candidates, final_triggers, final_blocks);
  h.check(live_errors == 0, "%u live counter reads out of bounds", live_errors);
  h.progress("%u periods read live, final CNT_CANDIDATES %u, CNT_TRIGGERS %u, CNT_BLOCKS %u",
             periods_read, final_candidates, final_triggers, final_blocks);
  uint32_t found = 0;
  for (const Pulse& p : bench.pulses) found += bench.best_candidate(p) != nullptr;
  h.check(found == bench.pulses.size(), "%u of %zu pulses found", found, bench.pulses.size());
}

// Beam 1 is quiet, so a lowest scale of 2.5 masks every one of its channels
// through the automatic mask and leaves the other beams alone
constexpr uint32_t kQuietBeam = 1;
constexpr double kQuietSigma = 1.5;
constexpr uint32_t kScaleMaskQuiet = 0x40000280;
constexpr uint32_t kScaleReset = 0x40000010;

// Raw amplitude for an S/N over the whole band in a beam of the given noise
double beam_amplitude(const TopHarness& h, double snr, uint32_t width, double sigma) {
  return snr * sigma / std::sqrt(double(h.model.sizes().num_channels) * width);
}

// Pulse of one pass in a beam, its sweep starting at a given sample
const Pulse& pulse_from(TopHarness& h, Bench& bench, std::mt19937_64& rng, uint32_t beam,
                        uint64_t from, uint32_t pass, double sigma) {
  const uint32_t delays = h.model.sizes().num_delays;
  const uint32_t channels = h.model.sizes().num_channels;
  uint32_t trial = draw_trial(rng, pass, delays);
  uint32_t width = (1u << (rng() % 3)) << pass;
  uint32_t sweep = bench.tracks().offset(trial, channels - 1);
  double snr = std::uniform_real_distribution<double>(25, 40)(rng);
  return bench.add(beam, from + sweep, trial, width, beam_amplitude(h, snr, width, sigma), false);
}

// Every channel of the quiet beam is masked by one commit and unmasked by the
// next, with pulses in every beam before, during and after the masked stretch
void test_mask_beam_commit(TopHarness& h) {
  Bench bench(h);
  bench.noise(kNoiseMean, kNoiseSigma);
  h.beamformer.noise(kQuietBeam).sigma = kQuietSigma;
  bench.configure({{MFRB_SH_RATE, 0x00400040}});
  std::mt19937_64 rng(h.seed() * 71 + 41);
  const uint32_t beams = h.model.sizes().num_beams;
  auto sigma_of = [](uint32_t beam) { return beam == kQuietBeam ? kQuietSigma : kNoiseSigma; };

  // Place the stretch off the block grid, so that blocks straddle both edges
  const uint64_t eff_mask = bench.next_seq + pass_ready(h, 1) + 93;
  const uint64_t eff_unmask = eff_mask + 400;
  h.progress("beam %u masked from %llu to %llu", kQuietBeam, (unsigned long long)eff_mask,
             (unsigned long long)(eff_unmask - 1));

  // Place three pulses a beam, the middle one inside the stretch
  std::vector<uint32_t> masked_ids;
  for (uint32_t beam = 0; beam < beams; beam++) {
    const Pulse& before = pulse_from(h, bench, rng, beam, bench.next_seq + pass_ready(h, 0) + 60 +
                                     30 * beam, 0, sigma_of(beam));
    h.check(before.tail() + 100 < eff_mask, "pulse %u reaches the masked stretch", before.id);
    const Pulse& during = pulse_from(h, bench, rng, beam, eff_mask + 30 + 20 * beam, 0,
                                     sigma_of(beam));
    h.check(during.tail() + 100 < eff_unmask, "pulse %u leaves the masked stretch", during.id);
    if (beam == kQuietBeam) masked_ids.push_back(during.id);
    pulse_from(h, bench, rng, beam, eff_unmask + 150 + 30 * beam, (beam + 1) % 2, sigma_of(beam));
  }
  for (const Pulse& p : bench.pulses) {
    h.progress("pulse %u beam %u trial %u width %u from %llu to %llu", p.id, p.beam, p.trial,
               p.width, (unsigned long long)p.first(), (unsigned long long)p.tail());
  }

  // Count the normalized spectra of every beam that come out all zero
  std::vector<uint64_t> zero_inside(beams, 0);
  std::vector<uint64_t> zero_outside(beams, 0);
  std::vector<uint64_t> inside(beams, 0);
  h.model.set_frontend_tap([&](uint32_t beam, uint64_t seq, const std::vector<int8_t>&,
                               const std::vector<int8_t>& after) {
    bool zero = std::all_of(after.begin(), after.end(), [](int8_t v) { return v == 0; });
    bool masked = seq >= eff_mask && seq < eff_unmask;
    inside[beam] += masked;
    (masked ? zero_inside : zero_outside)[beam] += zero;
  });

  // Write each shadow set a period ahead of its commit, so that a header is left to follow
  struct Step {
    uint64_t eff;
    uint32_t scale;
    bool staged;
    bool done;
  };
  std::vector<Step> steps = {{eff_mask, kScaleMaskQuiet, false, false},
                             {eff_unmask, kScaleReset, false, false}};
  bench.during_period = [&](uint64_t seq) {
    for (Step& step : steps) {
      if (step.done || seq + 30 < step.eff) continue;
      if (!step.staged) {
        h.write(MFRB_SH_RFI_SCALE, step.scale);
        step.staged = true;
        return;
      }
      mfrb::CommitDecision d = h.commit_live(step.eff, uint32_t(rng() % 40));
      h.progress("commit of lowest scale 0x%04x for %llu %s", step.scale & 0xFFFF,
                 (unsigned long long)step.eff, d.refused ? "refused" : "accepted");
      h.check(!d.refused, "commit for %llu refused with reason %u", (unsigned long long)step.eff,
              d.reason);
      step.done = true;
      return;
    }
  };
  bench.feed_to_end();
  bench.during_period = nullptr;
  h.check(steps[0].done && steps[1].done, "a commit was never placed");
  bench.settle();
  h.model.set_frontend_tap(nullptr);
  bench.compare(true);

  // Check the model's spectra: the quiet beam zero throughout the stretch, and nowhere else
  for (uint32_t beam = 0; beam < beams; beam++) {
    h.progress("beam %u: %llu of %llu spectra zero in the stretch, %llu zero outside it", beam,
               (unsigned long long)zero_inside[beam], (unsigned long long)inside[beam],
               (unsigned long long)zero_outside[beam]);
    bool quiet = beam == kQuietBeam;
    h.check(inside[beam] == eff_unmask - eff_mask, "beam %u: %llu spectra in the stretch", beam,
            (unsigned long long)inside[beam]);
    h.check(zero_inside[beam] == (quiet ? inside[beam] : 0),
            "beam %u: %llu spectra zero in the stretch", beam,
            (unsigned long long)zero_inside[beam]);
    h.check(zero_outside[beam] == 0, "beam %u: %llu spectra zero outside the stretch", beam,
            (unsigned long long)zero_outside[beam]);
  }

  // Check that only the masked pulse went unseen
  uint32_t found = 0;
  for (const Pulse& p : bench.pulses) {
    bool masked = std::find(masked_ids.begin(), masked_ids.end(), p.id) != masked_ids.end();
    bool seen = bench.best_candidate(p) != nullptr;
    h.progress("pulse %u beam %u arrival %llu: %s%s", p.id, p.beam, (unsigned long long)p.arrival,
               seen ? "found" : "missed", masked ? " (masked)" : "");
    h.check(seen != masked, "pulse %u of beam %u %s", p.id, p.beam,
            masked ? "found while its beam was masked" : "missed");
    found += seen;
  }
  h.progress("%u of %zu pulses found", found, bench.pulses.size());
}

// Restart offsets of the two beams, one far ahead and one behind the lag-fill reach
constexpr uint32_t kForwardBeam = 0;
constexpr uint32_t kBackwardBeam = 1;
constexpr int64_t kForwardJump = 3000;
constexpr int64_t kBackwardJump = -1400;

// Beams 0 and 1 restart in consecutive packets while the search runs behind
// the input, with pulses before and after in every beam
void test_restart_two_beams(TopHarness& h) {
  h.watchdog_cycles = 8000000;
  Bench bench(h);
  bench.noise(kNoiseMean, kNoiseSigma);
  bench.configure({{MFRB_SH_RATE, 0x00400040}});
  bench.next_seq = 10000;
  std::mt19937_64 rng(h.seed() * 73 + 43);
  const uint32_t beams = h.model.sizes().num_beams;

  // Place a pulse in every beam well ahead of the restarts
  const uint64_t start = bench.next_seq;
  for (uint32_t beam = 0; beam < beams; beam++) {
    pulse_from(h, bench, rng, beam, start + pass_ready(h, 0) + 60 + 40 * beam, 0, kNoiseSigma);
  }
  const uint64_t fast_from = start + 700;
  const uint64_t restart_at = fast_from + 160;

  // Pulse in beam 2 whose blocks are still due at the restarts
  const Pulse& across = pulse_from(h, bench, rng, 2, restart_at - 120, 0, kNoiseSigma);
  h.progress("beam 2 pulse %u from %llu to %llu, restarts at %llu", across.id,
             (unsigned long long)across.first(), (unsigned long long)across.tail(),
             (unsigned long long)restart_at);
  bench.feed(fast_from - bench.next_seq);
  bench.wait_idle();

  // Send as fast as the input takes it, so that the search falls behind
  h.progress("input at full rate from %llu", (unsigned long long)bench.next_seq);
  bench.pace = 1;
  bench.feed(restart_at - bench.next_seq);
  bench.wait_taken();
  const uint32_t done = bench.read(MFRB_CNT_BLOCKS);
  const size_t due = bench.chain().blocks().size();
  h.progress("CNT_BLOCKS %u with %zu blocks due at the restarts", done, due);
  h.check(done < due, "the search caught up with the input before the restarts");

  // Hold both beams in one period and resynchronize them in the next, back to back
  const uint64_t held_forward = mfrb::seq_add(bench.next_seq, kForwardJump);
  const uint64_t held_backward = mfrb::seq_add(bench.next_seq, kBackwardJump - 1);
  bench.shift[kForwardBeam] = kForwardJump;
  bench.shift[kBackwardBeam] = kBackwardJump - 1;
  bench.in_order = true;
  bench.feed(2);
  bench.in_order = false;
  const uint64_t epoch_forward = held_forward + 1;
  const uint64_t epoch_backward = held_backward + 1;
  bench.restarts[kForwardBeam].push_back(epoch_forward);
  bench.restarts[kBackwardBeam].push_back(epoch_backward);
  h.progress("beam %u restarts at %llu and beam %u at %llu", kForwardBeam,
             (unsigned long long)epoch_forward, kBackwardBeam,
             (unsigned long long)epoch_backward);

  // Place a pulse in each restarted beam once its new epoch reports, and one in each other beam
  for (uint32_t beam : {kForwardBeam, kBackwardBeam}) {
    uint64_t epoch = beam == kForwardBeam ? epoch_forward : epoch_backward;
    pulse_from(h, bench, rng, beam, epoch + pass_ready(h, 0) + 40 + 20 * beam, 0, kNoiseSigma);
  }
  for (uint32_t beam = 2; beam < beams; beam++) {
    pulse_from(h, bench, rng, beam, bench.next_seq + 150 + 40 * beam, 0, kNoiseSigma);
  }

  // Return to the real pace and run every pulse through
  bench.pace = kPace;
  bench.feed_to_end(300);
  bench.settle();
  bench.compare(true);

  uint32_t found = 0;
  for (const Pulse& p : bench.pulses) {
    bool seen = bench.best_candidate(p) != nullptr;
    found += seen;
    h.progress("pulse %u beam %u trial %u arrival %llu: %s", p.id, p.beam, p.trial,
               (unsigned long long)p.arrival, seen ? "found" : "missed");
  }
  h.check(found == bench.pulses.size(), "%u of %zu pulses found", found, bench.pulses.size());
}

}  // namespace

const std::vector<TestEntry>& usecase_test_list() {
  static const std::vector<TestEntry> tests = {
      {"uc_bad_input", "RFI storms, faults and a candidate flood with the output held",
       test_bad_input},
      {"uc_reconfig", "masks, thresholds, pass enables and injector programs changed mid-pulse",
       test_reconfig},
      {"uc_reconfig_no_zdm", "uc_reconfig with zero-DM subtraction off", test_reconfig_no_zero_dm},
      {"uc_cutouts", "trigger latency and cut-outs, the largest in every beam at once",
       test_cutouts},
      {"uc_reset_traffic", "hard reset and search reset under full traffic", test_reset_traffic},
      {"uc_interferer", "a repeating interferer held to the cluster window, pulses behind it",
       test_interferer},
      {"uc_release_first_cycle", "CUTOUT_RELEASE written in the first cycle after a hard reset",
       test_release_first_cycle},
      {"uc_cutout_slot_wrap", "slot pointer across the wrap of CUTOUT_FILL, a search reset and a lowered count",
       test_cutout_slot_wrap},
      {"uc_cutout_time_refused", "cut-outs on both sides of the time rule after a forward resync",
       test_cutout_time_refused},
      {"uc_gap_passes_off", "every pass off over 2^15 samples of gaps, then on inside a gap",
       test_gap_passes_off},
      {"uc_restart_backward", "a beam restarts 1,400 samples back, behind its own earlier gap",
       test_restart_backward},
      {"uc_cutout_old_epoch", "owed trigger raised after a resync 1,100 samples back",
       test_cutout_old_epoch},
      {"uc_cutout_restart_forward", "owed noise triggers raised after every beam restarts ahead",
       test_cutout_restart_forward},
      {"uc_cutout_stale_15", "owed trigger raised after 15 restart pairs and a resync back",
       test_stale_15},
      {"uc_cutout_stale_16", "owed trigger raised after 16 restart pairs and a resync back",
       test_stale_16},
      {"uc_cutout_stale_31", "owed trigger raised after 31 restart pairs and a resync back",
       test_stale_31},
      {"uc_cutout_stale_32", "owed trigger raised after 32 restart pairs and a resync back",
       test_stale_32},
      {"uc_cutout_stale_forward", "owed trigger raised after 16 forward restarts round the wrap",
       test_stale_forward},
      {"uc_cutout_stale_same_start",
       "owed trigger raised after 16 restarts, 8 of them back to 19,421", test_stale_same_start},
      {"uc_cutout_stale_own_start",
       "owed trigger raised after 16 restarts, 8 of them back to its own epoch start",
       test_stale_own_start},
      {"uc_cutout_stale_copy_restart", "a restart while the copy of a 16-epoch-old trigger waits",
       test_stale_copy_restart},
      {"uc_cutout_stale_two_beams",
       "owed triggers of two beams, one of which restarts 16 times", test_stale_two_beams},
      {"uc_cutout_stale_flight_63",
       "owed trigger raised after 63 restarts with blocks in flight", test_stale_flight_63},
      {"uc_cutout_stale_flight_64",
       "owed trigger raised after 64 restarts with blocks in flight", test_stale_flight_64},
      {"uc_cutout_stale_flight_128",
       "owed trigger raised after 128 restarts with blocks in flight", test_stale_flight_128},
      {"uc_cutout_stale_flight_early",
       "63 restarts with blocks in flight, read data back while restarts still queue",
       test_stale_flight_early},
      {"uc_cutout_restart_in_copy", "a restart while the cut-out of its beam is being read",
       test_restart_in_copy},
      {"uc_cutout_owed_no_restart", "owed trigger raised by the time link, cut-out complete",
       test_owed_no_restart},
      {"uc_cutout_owed_after_restarts",
       "owed trigger of a pulse after 16 restarts, cut-out complete", test_owed_after_restarts},
      {"uc_output_priority", "records queued behind a held output leave by kind, restarts behind it",
       test_output_priority},
      {"uc_mem_errors", "SLVERR and DECERR on reads and writes of every region during a search",
       test_mem_errors},
      {"uc_reset_held_record", "search reset with a record half sent and cut-outs queued",
       test_reset_held_record},
      {"uc_counters_live", "counters read every period and cleared while traffic flows",
       test_counters_live},
      {"uc_mask_beam_commit", "every channel of one beam masked and unmasked by commits, pulses "
       "around", test_mask_beam_commit},
      {"uc_restart_two_beams", "two beams restart back to back with the search behind the input",
       test_restart_two_beams},
  };
  return tests;
}
