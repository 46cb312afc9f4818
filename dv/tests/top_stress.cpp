// Combined stress tests at the top level

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <numeric>
#include <random>
#include <string>
#include <vector>

#include "../../sw/mfrb_regs.h"
#include "mfrb_model_inj.h"
#include "mfrb_search_model.h"
#include "tb_top.h"
#include "verilated.h"

namespace {

using mfrb::Record;
using mfrb::seq_add;
using mfrb::seq_diff;

constexpr double kNoiseMean = 128.0;
constexpr double kNoiseSigma = 12.0;
// No slot is released while the search runs, so the ring is as long as it can be
constexpr uint32_t kSlots = 256;
constexpr uint32_t kSlotPages = 12;
// Model blocks the block may fall behind before feeding waits for it
constexpr uint64_t kBacklog = 10;
// Samples after its last pulse that a beam is fed, so that every cut-out span is durable
constexpr uint64_t kTailMargin = 450;
const uint64_t kWrap = uint64_t(1) << mfrb::kSeqBits;

uint64_t plusarg(const char* name, uint64_t fallback) {
  std::string match = Verilated::commandArgsPlusMatch(name);
  if (match.empty()) return fallback;
  return std::strtoull(match.c_str() + 1 + std::strlen(name), nullptr, 0);
}

uint64_t bits(uint64_t word, unsigned low, unsigned count) {
  return (word >> low) & ((uint64_t(1) << count) - 1);
}

// What the random schedule of a test may do. A missing sample keeps every row
// block whose span holds it out of the warm-up, so faults come in episodes of
// one beam, and only once its passes 0 and 1 report.
struct Mix {
  uint64_t periods = 1200;
  // Periods between the starts of fault episodes
  uint32_t episode_min = 40;
  uint32_t episode_max = 120;
  uint32_t episode_length = 16;
  // Chance in percent per period of an episode's beam
  uint32_t gap_percent = 15;
  uint32_t gap_max = 12;
  uint32_t swap_percent = 15;
  uint32_t flag_percent = 10;
  uint32_t duplicate_percent = 20;
  // Chance in percent per episode that the beam goes silent for 200 to 600 periods
  uint32_t long_gap_percent = 10;
  // Times every beam loses 100 to 700 samples at once
  uint32_t common_gaps = 1;
  // Write-response holds, one at a time, with a chance in percent per period
  uint32_t hold_percent = 3;
  uint32_t hold_min = 300;
  uint32_t hold_max = 3000;
  // Output stream held, with a chance in percent per period, for 200 to 3,000 cycles
  uint32_t output_hold_percent = 0;
  uint32_t resyncs = 0;
  uint32_t commits = 0;
  bool search_reset = false;
  // Place the common loss 10 to 60 periods ahead of the search reset, so that
  // the reset meets the fills of every beam
  bool reset_in_fills = false;
  // Periods over which the beams start, after power-on and after the search reset
  uint32_t start_spread = 400;
};

// Dispersed boxcar on the track of one DM trial, timed at the bottom of the band
struct Pulse {
  uint32_t beam = 0;
  uint64_t arrival = 0;
  uint32_t trial = 0;
  uint32_t width = 1;
  uint32_t sweep = 0;
  double amplitude = 0;
  // Common time at which the tail is sent
  uint64_t tail_time = 0;
};

struct Taken {
  Record record;
  uint64_t cycle = 0;
};

// Schedule of one beam
struct BeamState {
  bool started = false;
  uint64_t start_time = 0;
  int64_t shift = 0;
  uint64_t silent_until = 0;
  bool skip_period = false;
  uint64_t epoch_time = 0;
  uint64_t pulse_time = 0;
  uint64_t resync_time = UINT64_MAX;
  uint32_t resync_tries = 0;
  uint64_t faults_until = 0;
  uint64_t last_tail_time = 0;
};

class StressBench {
 public:
  StressBench(TopHarness& h, const Mix& mix)
      : mix(mix),
        h_(h),
        rng_(h.seed() * 1009 + 71),
        beams_(h.model.sizes().num_beams),
        channels_(h.model.sizes().num_channels),
        delays_(h.model.sizes().num_delays),
        tracks_(h.model.sizes()),
        state_(beams_),
        back_moves_(beams_) {
    setup_.slots = kSlots;
    setup_.slot_pages = kSlotPages;
    restart_chain();
    for (uint32_t beam = 0; beam < beams_; beam++) {
      h.beamformer.noise(beam).mean = kNoiseMean;
      h.beamformer.noise(beam).sigma = kNoiseSigma;
    }
  }

  Mix mix;
  std::vector<Pulse> pulses;
  std::vector<Taken> taken;
  bool place_pulses = true;
  uint64_t time = 0;

  uint32_t uniform(uint32_t low, uint32_t high) {
    return std::uniform_int_distribution<uint32_t>(low, high)(rng_);
  }
  bool chance(uint32_t percent) { return uniform(0, 99) < percent; }

  // Slot ring while the block is idle after power-on
  void set_slots() {
    h_.write(MFRB_CONTROL, 0);
    h_.write(MFRB_CUTOUT_SLOTS, kSlots);
    h_.write(MFRB_CUTOUT_SLOT_SIZE, kSlotPages);
    h_.write(MFRB_CONTROL, MFRB_CONTROL_ENABLE);
    cutout_base_ = uint64_t(h_.read(MFRB_CUTOUT_BASE)) << MFRB_PAGE_SHIFT;
  }

  // Start every beam a few hundred periods apart with its first sample below the
  // wrap, so that the wrap reaches each pass of each beam at another point of its warm-up
  void start_near_wrap(uint32_t low, uint32_t high) {
    int64_t shift = int64_t(seq_add(kWrap - high, -int64_t(time)));
    for (uint32_t beam = 0; beam < beams_; beam++) {
      BeamState& s = state_[beam];
      s = BeamState{};
      s.shift = shift;
      s.start_time = time + high - uniform(low, high);
      h_.progress("beam %u starts at sequence %llu", beam,
                  (unsigned long long)seq_add(s.start_time, shift));
    }
  }

  void plan_resyncs(uint32_t count) { resyncs_left_ = count; }
  void plan_common_gap(uint64_t at) { common_gap_time_ = at; }

  // Clock with every record taken as it completes
  void step(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; i++) {
      end_output_hold();
      h_.tick();
      pump();
      if ((h_.cycle() & 127) == 0) poll();
    }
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
        queue.pop_front();
        if (kind == Record::kCutout) check_cutout(t.record);
        taken.push_back(t);
      }
    }
  }

  void end_output_hold() {
    if (!output_held_ || h_.cycle() < output_hold_end_) return;
    output_held_ = false;
    h_.sink.ready_percent = sink_ready_;
  }

  uint32_t read(uint32_t addr) {
    end_output_hold();
    uint32_t value = h_.read(addr);
    pump();
    return value;
  }

  uint64_t newest() const {
    return h_.model.ingest().newest_valid() ? seq_add(h_.model.ingest().newest(), -1) : 0;
  }

  // One period of every beam with the random faults of the mix
  void period() {
    uint64_t begin = h_.cycle();
    while (h_.stream.queued() > beams_) step(16);
    if (time % 4 == 0) {
      while (chain_->blocks().size() > read(MFRB_CNT_BLOCKS) + kBacklog) step(64);
    }
    maybe_hold();
    maybe_hold_output();
    maybe_common_gap();
    maybe_episode();
    for (uint32_t beam = 0; beam < beams_; beam++) {
      if (state_[beam].resync_time <= time) try_resync(beam);
    }

    if (commits_left_ > 0 && !commit_ready_ && time >= next_commit_time_) prepare_commit();

    std::vector<uint32_t> order(beams_);
    std::iota(order.begin(), order.end(), 0);
    std::shuffle(order.begin(), order.end(), rng_);
    uint32_t sent = 0;
    for (uint32_t beam : order) sent += beam_period(beam);

    // The commit is placed behind a header, so it waits for a period with packets still queued
    if (commit_ready_ && h_.stream.queued() >= 3) commit();
    if (resyncs_left_ > 0 && time >= next_resync_time_) {
      BeamState& s = state_[uniform(0, beams_ - 1)];
      if (s.started && s.resync_time == UINT64_MAX) {
        s.resync_time = time + 1;
        s.resync_tries = 0;
        resyncs_left_--;
      }
      next_resync_time_ = time + resync_spacing_;
    }
    time++;

    // A silent period takes no time, because the harness stops on a long stretch without a transfer
    uint64_t spent = h_.cycle() - begin;
    if (sent && spent < pace_) step(pace_ - spent);
    if (time % 250 == 0) {
      h_.progress("time %llu: %zu model blocks, %zu records taken, %u holds, %u resyncs, %u "
                  "commits", (unsigned long long)time, chain_->blocks().size(),
                  taken.size(), holds_, resyncs_done_, commits_done_);
    }
  }

  void run(uint64_t periods) {
    commits_left_ = mix.commits;
    next_commit_time_ = time + 300;
    resync_spacing_ = periods / (resyncs_left_ + 1);
    next_resync_time_ = time + resync_spacing_;
    for (uint64_t p = 0; p < periods; p++) period();
  }

  // Feed without new pulses or faults until every pulse's cut-out span is durable
  void run_out() {
    place_pulses = false;
    mix.common_gaps = 0;
    mix.output_hold_percent = 0;
    episode_time_ = UINT64_MAX;
    commits_left_ = 0;
    commit_ready_ = false;
    resyncs_left_ = 0;
    for (uint32_t beam = 0; beam < beams_; beam++) state_[beam].resync_time = UINT64_MAX;
    uint64_t end = time;
    for (const Pulse& p : pulses) end = std::max(end, p.tail_time + kTailMargin);
    h_.progress("running out to time %llu", (unsigned long long)end);
    while (time < end) period();
  }

  // Wait until the stream has drained and the block is idle
  void wait_idle() {
    uint64_t start = h_.cycle();
    while (!h_.stream.idle() && h_.cycle() - start < 4000000) step(64);
    const uint32_t idle = MFRB_STATUS_FRONT_END_IDLE | MFRB_STATUS_SEARCH_IDLE |
                          MFRB_STATUS_MM_IDLE;
    while ((read(MFRB_STATUS) & idle) != idle) {
      if (h_.cycle() - start > 4000000) {
        h_.check(false, "block not idle after %llu cycles, STATUS 0x%02x",
                 (unsigned long long)(h_.cycle() - start), read(MFRB_STATUS));
        break;
      }
      step(128);
    }
    poll();
  }

  // Let the output run free until the model's completions are in
  void settle() {
    h_.progress("waiting for the search to go idle");
    uint64_t start = h_.cycle();
    wait_idle();
    output_held_ = false;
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

  size_t completions_of(uint32_t beam) const {
    size_t n = 0;
    for (const auto& cut : chain_->backend().cutouts()) n += cut.beam == beam;
    return n;
  }

  size_t count(uint8_t kind, int beam = -1) const {
    size_t n = 0;
    for (const Taken& t : taken) {
      n += t.record.kind() == kind && (beam < 0 || t.record.beam() == uint32_t(beam));
    }
    return n;
  }

  // Compare the records taken with the model; a segment cut by a reset may miss its tail
  void compare(bool whole) {
    pump();
    poll();
    uint64_t full_drops[5] = {0, 0, 0, 0, 0};
    for (uint32_t beam = 0; beam < beams_; beam++) {
      std::vector<Record> cands;
      std::vector<Record> trigs;
      std::vector<Record> dones;
      for (size_t i = 0; i < chain_->candidates(beam); i++) cands.push_back(chain_->candidate(beam, i));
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
    totals_[0] += count(Record::kCandidate);
    totals_[1] += count(Record::kTrigger);
    totals_[2] += count(Record::kCutout);
    if (!whole) {
      h_.progress("segment compared: %zu records taken, each equal to the model", taken.size());
      return;
    }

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
        {MFRB_CNT_CUTOUT_DONE, "CNT_CUTOUT_DONE",
         counts.admitted - counts.cut_incomplete - counts.cut_timeout},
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
    h_.progress("compared %zu candidates, %zu triggers, %zu completions (%llu incomplete), %llu "
                "cut-out bytes; %llu blocks, %llu detections, %llu evictions, %llu late drops, %llu "
                "rate drops",
                count(Record::kCandidate), count(Record::kTrigger), count(Record::kCutout),
                (unsigned long long)counts.cut_incomplete, (unsigned long long)cutout_bytes_,
                (unsigned long long)chain_->blocks().size(), (unsigned long long)counts.detections,
                (unsigned long long)counts.evict,
                (unsigned long long)counts.late_drop,
                (unsigned long long)(counts.cand_drop_rate + counts.trig_drop_rate));
  }

  // Every plane slot the model has written equals memory. Call it with the search idle.
  void check_plane() {
    const mfrb::be::Model& model = chain_->backend();
    uint64_t compared = 0;
    uint64_t wrong = 0;
    for (uint32_t beam = 0; beam < beams_; beam++) {
      for (uint32_t slot = 0; slot < mfrb::be::kPlaneSlots; slot++) {
        for (uint32_t u = 0; u < model.dims().rows(); u++) {
          if (model.plane_block(beam, slot, u) < 0) continue;
          const auto& want = model.plane_slot(beam, slot, u);
          uint64_t addr = model.plane_addr(beam, slot, u);
          for (uint32_t j = 0; j < want.size(); j++) {
            uint8_t have = h_.mem.peek(addr + j);
            compared++;
            if (have != want[j] && wrong++ < 4) {
              h_.check(false, "plane beam %u slot %u trial %u sample %u (block %lld): 0x%02x, "
                       "model 0x%02x", beam, slot, u, j, (long long)model.plane_block(beam, slot, u),
                       have, want[j]);
            }
          }
        }
      }
    }
    h_.check(wrong == 0, "%llu of %llu plane bytes differ", (unsigned long long)wrong,
             (unsigned long long)compared);
    h_.progress("compared %llu plane bytes", (unsigned long long)compared);
  }

  // The stimulus must have reached the cases it is there for
  void report() {
    h_.progress("totals: %llu candidates, %llu triggers, %llu completions, %u write-response "
                "holds, %u output holds, %u fault episodes, %u resyncs, %u commits, %zu pulses",
                (unsigned long long)totals_[0], (unsigned long long)totals_[1],
                (unsigned long long)totals_[2], holds_, output_holds_, episodes_, resyncs_done_,
                commits_done_, pulses.size());
    h_.check(totals_[1] > 0 && totals_[2] > 0, "no trigger or no completion in the whole run");
    h_.check(holds_ > 0 || mix.hold_percent == 0, "no write-response hold was placed");
    h_.check(resyncs_done_ >= std::min<uint32_t>(mix.resyncs, 1), "no resync was placed");
    h_.check(commits_done_ >= std::min<uint32_t>(mix.commits, 1), "no commit was placed");
  }

  // Search reset written during a write-response hold with reads and write bursts
  // outstanding. A header waits on s_axis and must be taken in the first cycle of intake.
  void search_reset_in_traffic() {
    uint32_t mm = 0;
    for (uint32_t tries = 0;; tries++) {
      period();
      mm = read(MFRB_MM_STATUS);
      if ((mm & 0x7F) >= 1 && (mm >> 8 & 0xFF) >= 1) break;
      if (tries > 500) {
        h_.check(false, "no moment with reads and write bursts outstanding");
        return;
      }
    }
    uint64_t hold_from = h_.mem.cycle() + 1;
    uint64_t hold_to = hold_from + uniform(400, 2500);
    h_.mem.hold_write_responses(hold_from, hold_to);
    holds_++;
    hold_end_ = hold_to;
    h_.stream.paused = true;
    h_.write(MFRB_CONTROL, MFRB_CONTROL_ENABLE | MFRB_CONTROL_SEARCH_RESET);
    h_.progress("search reset written with %u reads and %u write bursts outstanding, write "
                "responses held until memory cycle %llu", mm & 0x7F, mm >> 8 & 0xFF,
                (unsigned long long)hold_to);
    h_.wait_for([&] { return !h_.stream.in_packet(); }, 20000, "the open packet to finish");
    h_.stream.clear();

    // The cycle after the access cycle may still take a header of the old search,
    // so the model is reset and the next header shown only after it
    step(2);
    pump();
    h_.check_records(false);
    h_.model.search_reset();

    // Restart every beam below the wrap, and show the first header from now on
    uint64_t old_time = time;
    pulses.clear();
    start_near_wrap(900 - mix.start_spread, 900);
    uint32_t first_beam = uniform(0, beams_ - 1);
    state_[first_beam].start_time = time;
    start_beam(first_beam);
    uint32_t valid_gap = h_.stream.valid_gap_percent;
    uint32_t packet_gap = h_.stream.packet_gap_max;
    h_.stream.valid_gap_percent = 0;
    h_.stream.packet_gap_max = 0;
    send(first_beam, seq_of(first_beam), 0);
    uint64_t beats = h_.stream.beats_sent();
    h_.stream.paused = false;

    // Poll CONTROL back to back and note each read's setup edge
    std::vector<std::pair<uint64_t, bool>> reads;
    while (true) {
      uint64_t setup = h_.cycle() + 1;
      bool busy = read(MFRB_CONTROL) & MFRB_CONTROL_SEARCH_RESET;
      reads.push_back({setup, busy});
      if (!busy) break;
      if (reads.size() > 60000) {
        h_.check(false, "search reset still busy after %zu reads", reads.size());
        return;
      }
    }
    uint64_t header_edge = UINT64_MAX;
    for (uint32_t edge = 0; edge < 64 && h_.stream.beats_sent() == beats; edge++) step(1);
    if (h_.stream.beats_sent() != beats) header_edge = h_.header_taken_edge();
    uint64_t done = h_.search_reset_done_edge();
    h_.progress("search reset done at edge %llu (memory cycle %llu), header taken at edge %llu, "
                "%zu CONTROL reads", (unsigned long long)done, (unsigned long long)h_.mem.cycle(),
                (unsigned long long)header_edge, reads.size());

    // SEARCH_RESET reads 0 from the first cycle after the clear, and intake resumes a cycle later
    for (const auto& r : reads) {
      bool after = r.first >= done;
      h_.check(r.second != after, "CONTROL read with setup at edge %llu shows SEARCH_RESET %u, "
               "the clear ended at edge %llu", (unsigned long long)r.first, unsigned(r.second),
               (unsigned long long)done);
    }
    h_.check(header_edge == done + 1, "header taken at edge %llu, intake due at edge %llu",
             (unsigned long long)header_edge, (unsigned long long)(done + 1));
    h_.stream.valid_gap_percent = valid_gap;
    h_.stream.packet_gap_max = packet_gap;

    // Close the old segment and start a fresh model with the kept slot pointer
    compare(false);
    h_.expect_reg(MFRB_EVENT, MFRB_EVT_SEARCH_RESET_DONE, MFRB_EVT_SEARCH_RESET_DONE, "EVENT");
    uint32_t fill = h_.read(MFRB_CUTOUT_FILL) & 0xFF;
    h_.write(MFRB_CUTOUT_RELEASE, fill);
    for (uint32_t addr = MFRB_CNT_CANDIDATES; addr <= MFRB_CNT_CUTOUT_TIMEOUT; addr += 4) {
      h_.write(addr, 0);
    }
    taken.clear();
    back_moves_.assign(beams_, {});
    restart_chain();
    chain_->set_slot_pointer(fill % kSlots);
    fill_base_ = fill;
    h_.progress("old segment ended at time %llu, CUTOUT_FILL %u released",
                (unsigned long long)old_time, fill);
    state_[first_beam].skip_period = true;
  }

 private:
  uint64_t seq_of(uint32_t beam) const { return seq_add(time, state_[beam].shift); }

  void restart_chain() {
    chain_ = std::make_unique<mfrb::SearchModel>(h_.model.sizes());
    chain_->set_cutout(setup_);
    chain_error_shown_ = false;
  }

  void start_beam(uint32_t beam) {
    BeamState& s = state_[beam];
    s.started = true;
    s.epoch_time = time;
    s.pulse_time = time + uniform(330, 420);
  }

  // Spectrum of the stimulus with the pulses that cover this sample
  std::vector<uint8_t> spectrum(uint32_t beam, uint64_t seq) {
    std::vector<uint8_t> data = h_.beamformer.spectrum(beam);
    for (const Pulse& p : pulses) {
      if (p.beam != beam) continue;
      int64_t from_arrival = seq_diff(seq, p.arrival);
      if (from_arrival < -int64_t(p.sweep) || from_arrival >= int64_t(p.width)) continue;
      for (uint32_t c = 0; c < channels_; c++) {
        int64_t since = seq_diff(seq, seq_add(p.arrival, -int64_t(tracks_.offset(p.trial, c))));
        if (since < 0 || since >= int64_t(p.width)) continue;
        data[c] = uint8_t(std::clamp<long>(std::lround(data[c] + p.amplitude), 0, 255));
      }
    }
    return data;
  }

  void send(uint32_t beam, uint64_t seq, uint16_t flags) {
    h_.send(h_.beamformer.packet(beam, seq & mfrb::kSeqMask, spectrum(beam, seq), flags));
  }

  // Trials of passes 0 and 1 across their range and of pass 2 in its lower half
  void place_pulse(uint32_t beam) {
    BeamState& s = state_[beam];
    uint64_t age = time - s.epoch_time;
    uint32_t pass = age > 1100 && chance(25) ? 2 : (age > 600 && chance(40) ? 1 : 0);
    const uint32_t low[] = {delays_ / 4, delays_, delays_ * 3 / 2};
    const uint32_t high[] = {delays_ - 1, delays_ * 3 / 2 - 1, delays_ * 7 / 4 - 1};
    Pulse p;
    p.beam = beam;
    p.trial = uniform(low[pass], high[pass]);
    p.width = 1u << uniform(0, 3 + pass);
    p.sweep = tracks_.offset(p.trial, channels_);
    double snr = 20.0 + uniform(0, 25);
    p.amplitude = snr * kNoiseSigma / std::sqrt(double(channels_) * p.width);
    p.arrival = seq_add(seq_of(beam), 4 + p.sweep);
    p.tail_time = time + 4 + p.sweep + p.width - 1;
    pulses.push_back(p);
    s.last_tail_time = p.tail_time;
    s.pulse_time = p.tail_time + uniform(150, 300);
    h_.progress("pulse in beam %u at %llu, trial %u, width %u, sweep %u, S/N %.0f", beam,
                (unsigned long long)p.arrival, p.trial, p.width, p.sweep, snr);

    // Aim some resyncs just after the arrival, while the trigger may be owed
    if (resyncs_left_ > 0 && chance(50) && s.resync_time == UINT64_MAX) {
      s.resync_time = time + 4 + p.sweep + uniform(0, 150);
      s.resync_tries = 0;
      resyncs_left_--;
    }
  }

  // One beam's share of the period; returns the packets queued
  uint32_t beam_period(uint32_t beam) {
    BeamState& s = state_[beam];
    if (!s.started) {
      if (time < s.start_time) return 0;
      start_beam(beam);
    }
    if (place_pulses && time >= s.pulse_time) place_pulse(beam);
    if (s.skip_period) {
      s.skip_period = false;
      return 0;
    }
    if (time < s.silent_until) return 0;
    uint64_t seq = seq_of(beam);
    if (time >= s.faults_until) {
      send(beam, seq, 0);
      return 1;
    }

    // Lose this and the next few samples
    if (chance(mix.gap_percent)) {
      s.silent_until = time + uniform(1, mix.gap_max);
      return 0;
    }

    // Send the next sample ahead of this one
    if (chance(mix.swap_percent)) {
      send(beam, seq_add(seq, 1), 0);
      send(beam, seq, 0);
      s.skip_period = true;
      return 2;
    }
    uint16_t flags = chance(mix.flag_percent) ? MFRB_UFLAG_BAD : 0;
    send(beam, seq, flags);
    uint64_t age = time - s.epoch_time;
    if (age > 2 && chance(mix.duplicate_percent)) {
      send(beam, seq_add(seq, -int64_t(uniform(1, uint32_t(std::min<uint64_t>(age, 200))))), 0);
      return 2;
    }
    return 1;
  }

  // Faults in one beam whose passes 0 and 1 already report
  void maybe_episode() {
    if (time < episode_time_) return;
    episode_time_ = time + uniform(mix.episode_min, mix.episode_max);
    uint32_t beam = uniform(0, beams_ - 1);
    BeamState& s = state_[beam];
    if (!s.started || time - s.epoch_time < 330 || time < s.silent_until) return;
    // A cut-out waiting for samples of a silent beam times out after a number of
    // cycles that the model does not follow, so silence only a beam that owes none
    bool quiet = time >= s.last_tail_time + kTailMargin &&
                 chain_->triggers(beam) == count(Record::kTrigger, int(beam)) &&
                 completions_of(beam) == count(Record::kCutout, int(beam));
    if (quiet && chance(mix.long_gap_percent)) {
      s.silent_until = time + uniform(200, 600);
      h_.progress("beam %u silent from time %llu to %llu", beam, (unsigned long long)time,
                  (unsigned long long)s.silent_until);
      return;
    }
    s.faults_until = time + mix.episode_length;
    episodes_++;
  }

  // Every beam loses the same stretch at once, so that every beam needs a fill
  void maybe_common_gap() {
    if (common_gaps_done_ >= mix.common_gaps || time < common_gap_time_) return;
    if (common_gap_time_ == 0) {
      common_gap_time_ = time + uniform(300, uint32_t(std::max<uint64_t>(mix.periods / 2, 301)));
      return;
    }
    int64_t length = uniform(100, 700);
    for (uint32_t beam = 0; beam < beams_; beam++) state_[beam].shift += length;
    common_gaps_done_++;
    h_.progress("every beam loses %lld samples at time %llu", (long long)length,
                (unsigned long long)time);
  }

  void maybe_hold_output() {
    if (output_held_ || !chance(mix.output_hold_percent)) return;
    output_held_ = true;
    sink_ready_ = h_.sink.ready_percent;
    h_.sink.ready_percent = 0;
    output_hold_end_ = h_.cycle() + uniform(200, 3000);
    output_holds_++;
  }

  void maybe_hold() {
    if (!mix.hold_percent || h_.mem.cycle() < hold_end_ + 500 || !chance(mix.hold_percent)) return;
    uint64_t from = h_.mem.cycle() + uniform(1, 200);
    hold_end_ = from + uniform(mix.hold_min, mix.hold_max);
    h_.mem.hold_write_responses(from, hold_end_);
    holds_++;
  }

  // Only a quiet block takes a resync with a defined outcome: blocks in flight at
  // a restart have no defined rows, and a copy cut by a new epoch stops where the
  // DMA happened to be. The resync waits for the block to go idle and is put off
  // while a cut-out is still owed.
  void try_resync(uint32_t beam) {
    BeamState& s = state_[beam];
    wait_idle();
    bool owed = chain_->completions() != count(Record::kCutout);
    for (uint32_t b = 0; b < beams_; b++) owed = owed || chain_->triggers(b) != count(Record::kTrigger, b);
    if (owed || !s.started) {
      s.resync_time = ++s.resync_tries < 12 ? time + 40 : UINT64_MAX;
      return;
    }
    s.resync_time = UINT64_MAX;

    // Take over the banks that the block frees before a beam moves back. A bank
    // whose next set every beam has passed is freed up to a settling time after
    // the last start or resync, and a move back would make it needed again.
    step(4 * uint64_t(h_.model.sizes().in_fifo_depth) + 1024 + 64);
    h_.sync_banks();

    // Back, forward with the other beams lag-filled, or every beam forward
    uint32_t kind = uniform(0, 2);
    uint64_t seq = seq_of(beam);
    if (kind == 0) {
      int64_t back = uniform(1300, 3000);
      send(beam, seq_add(seq, -back - 1), 0);
      send(beam, seq_add(seq, -back), 0);
      s.shift -= back;
      back_moves_[beam].push_back(h_.cycle());
      h_.progress("beam %u resyncs %lld samples back at %llu", beam, (long long)back,
                  (unsigned long long)seq);
    } else if (kind == 1) {
      int64_t ahead = uniform(1100, 1270);
      send(beam, seq_add(seq, ahead - 1), 0);
      send(beam, seq_add(seq, ahead), 0);
      for (uint32_t b = 0; b < beams_; b++) state_[b].shift += ahead;
      h_.progress("beam %u resyncs %lld samples ahead at %llu, the other beams follow", beam,
                  (long long)ahead, (unsigned long long)seq);
    } else {
      // Move the newest beam first. A beam that moved back earlier would otherwise
      // lag-fill the others just before their own resync, and whether the
      // block runs the blocks that such a fill completes is left to timing.
      int64_t ahead = uniform(1500, 6000);
      std::vector<uint32_t> order;
      for (uint32_t b = 0; b < beams_; b++) {
        if (state_[b].started) order.push_back(b);
      }
      std::sort(order.begin(), order.end(), [&](uint32_t a, uint32_t b) {
        return seq_diff(seq_of(a), seq_of(b)) > 0;
      });
      for (uint32_t b : order) {
        uint64_t own = seq_of(b);
        send(b, seq_add(own, ahead - 1), 0);
        send(b, seq_add(own, ahead), 0);
        state_[b].shift += ahead;
        state_[b].skip_period = true;
        state_[b].epoch_time = time;
        state_[b].pulse_time = std::max(state_[b].pulse_time, time + uniform(330, 420));
      }
      h_.progress("every beam resyncs %lld samples ahead at %llu", (long long)ahead,
                  (unsigned long long)seq);
    }
    s.epoch_time = time;
    s.pulse_time = std::max(s.pulse_time, time + uniform(330, 420));
    s.skip_period = true;
    resyncs_done_++;
  }

  // Write the shadow set of the next commit ahead of a period's packets
  void prepare_commit() {
    const uint32_t detect[] = {0x0700, 0x0800, 0x0900, 0x0A00};
    const uint32_t trigger[] = {0x0A00, 0x0C00, 0x1000};
    const uint32_t passes[] = {7, 7, 3, 5, 6, 1};
    shadow_[0] = detect[uniform(0, 3)];
    shadow_[1] = trigger[uniform(0, 2)];
    shadow_[2] = passes[uniform(0, 5)];
    h_.write(MFRB_SH_TRIAL_THRESH, shadow_[0]);
    h_.write(MFRB_SH_TRIG_THRESH, shadow_[1]);
    h_.write(MFRB_SH_PASS_EN, shadow_[2]);
    commit_ready_ = true;
  }

  // Change thresholds and pass enables with a commit placed behind a header in the stream
  void commit() {
    uint64_t eff = seq_add(newest(), uniform(10, 300));
    LiveCommit live;
    mfrb::CommitDecision decision = h_.commit_live(eff, uniform(0, 40), &live);
    h_.progress("commit at %llu (detect 0x%04x, trigger 0x%04x, passes 0x%x) %s %u",
                (unsigned long long)eff, shadow_[0], shadow_[1], shadow_[2],
                decision.refused ? "refused, reason" : "accepted into bank",
                decision.refused ? decision.reason : live.bank);
    commit_ready_ = false;
    commits_left_--;
    commits_done_++;
    next_commit_time_ = time + uniform(80, 250);
  }

  // Which beam's trigger takes a slot first is free, so slots are checked apart
  static bool same(uint8_t kind, Record want, const Record& got) {
    if (want.words.size() != got.words.size() || want.words.size() < 2) return false;
    const uint64_t trigger_slot = uint64_t(0xFF) << 16;
    const uint64_t done_slot = uint64_t(0xFF) << 48;
    if (kind == Record::kTrigger && (want.words[1] >> 24 & 1) && (got.words[1] >> 24 & 1)) {
      want.words[1] = (want.words[1] & ~trigger_slot) | (got.words[1] & trigger_slot);
    }
    if (kind == Record::kCutout) want.words[1] = (want.words[1] & ~done_slot) | (got.words[1] & done_slot);
    return want.words == got.words;
  }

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
      next = k + 1;
    }
    if (whole) {
      passed += want.size() - next;
      for (size_t k = next; k < want.size() && k < next + 2; k++) {
        h_.progress("beam %u kind %u: model record not seen %s", beam, kind, want[k].text().c_str());
      }
    }
    return passed;
  }

  // Completions leave in admission order, so their slots count up
  void check_slots() {
    int64_t expect = -1;
    for (const Taken& t : taken) {
      if (t.record.kind() != Record::kCutout) continue;
      uint32_t slot = uint32_t(bits(t.record.words[1], 48, 8));
      h_.check(expect < 0 || slot == uint32_t(expect), "completion at cycle %llu in slot %u, "
               "admission order gives %lld", (unsigned long long)t.cycle, slot, (long long)expect);
      expect = (slot + 1) % kSlots;
    }
  }

  // Peaks of one beam never go back, except once for each move of the beam back in time
  void check_time_order(uint32_t beam) {
    const Taken* last = nullptr;
    size_t allowed = 0;
    for (const Taken& t : taken) {
      if (t.record.beam() != beam || t.record.kind() != Record::kCandidate) continue;
      if (last && seq_diff(t.record.seq(), last->record.seq()) < 0) {
        size_t moves = 0;
        for (uint64_t cycle : back_moves_[beam]) moves += cycle < t.cycle;
        h_.check(moves > allowed, "beam %u: candidate peak %llu at cycle %llu after peak %llu",
                 beam, (unsigned long long)t.record.seq(), (unsigned long long)t.cycle,
                 (unsigned long long)last->record.seq());
        allowed++;
      }
      last = &t;
    }
  }

  // Every byte of a slot equals the model's history ring up to where the model
  // zeroes it, and is zero from there
  void check_cutout(const Record& r) {
    if (r.words.size() != 3) return;
    poll();
    uint32_t status = uint32_t(bits(r.words[1], 56, 8));
    uint32_t slot = uint32_t(bits(r.words[1], 48, 8));
    uint64_t first = bits(r.words[1], 0, 48);
    uint64_t bytes = bits(r.words[2], 0, 32);
    uint64_t zero_from = status == mfrb::be::kCutComplete ? UINT64_MAX : 0;
    for (const auto& cut : chain_->backend().cutouts()) {
      if (cut.beam == r.beam() && cut.peak == r.seq() && cut.status == status) {
        zero_from = uint64_t(std::min(cut.zero_from, cut.samples)) * channels_;
      }
    }
    uint64_t base = cutout_base_ + uint64_t(slot) * kSlotPages * 4096;
    uint64_t wrong = 0;
    for (uint64_t k = 0; k < bytes; k++) {
      uint64_t sample = seq_add(first, int64_t(k / channels_));
      uint8_t want = k >= zero_from ? 0
                                    : uint8_t(chain_->history(r.beam(), sample,
                                                              uint32_t(k % channels_)));
      uint8_t have = h_.mem.peek(base + k);
      if (want != have && wrong++ < 3) {
        h_.check(false, "cut-out of beam %u slot %u status %u byte %llu (sample %llu): 0x%02x, "
                 "model 0x%02x", r.beam(), slot, status, (unsigned long long)k,
                 (unsigned long long)sample, have, want);
      }
    }
    cutout_bytes_ += bytes;
  }

  TopHarness& h_;
  std::mt19937_64 rng_;
  uint32_t beams_;
  uint32_t channels_;
  uint32_t delays_;
  mfrb::InjectorModel tracks_;
  mfrb::CutoutSetup setup_;
  std::unique_ptr<mfrb::SearchModel> chain_;
  std::vector<BeamState> state_;
  // Cycles at which each beam was sent back in time, in this segment
  std::vector<std::vector<uint64_t>> back_moves_;
  uint64_t cutout_base_ = uint64_t(0x31000) << MFRB_PAGE_SHIFT;
  uint64_t cutout_bytes_ = 0;
  uint32_t fill_base_ = 0;
  bool chain_error_shown_ = false;
  uint64_t pace_ = 120;
  uint64_t hold_end_ = 0;
  uint64_t common_gap_time_ = 0;
  uint32_t common_gaps_done_ = 0;
  uint32_t holds_ = 0;
  bool output_held_ = false;
  uint64_t output_hold_end_ = 0;
  uint32_t sink_ready_ = 70;
  uint32_t output_holds_ = 0;
  uint32_t episodes_ = 0;
  uint64_t episode_time_ = 0;
  uint32_t resyncs_left_ = 0;
  uint64_t resync_spacing_ = 0;
  uint64_t next_resync_time_ = UINT64_MAX;
  uint32_t resyncs_done_ = 0;
  uint32_t commits_left_ = 0;
  uint32_t commits_done_ = 0;
  uint64_t next_commit_time_ = 0;
  bool commit_ready_ = false;
  uint32_t shadow_[3] = {0, 0, 0};
  uint64_t totals_[3] = {0, 0, 0};
};

// Run the mix from below the wrap, with an optional search reset halfway
void run_stress(TopHarness& h, Mix mix) {
  mix.periods = plusarg("periods=", mix.periods);
  h.watchdog_cycles = std::max<uint64_t>(h.watchdog_cycles, mix.periods * 2000);
  StressBench bench(h, mix);
  bench.set_slots();
  bench.start_near_wrap(900 - mix.start_spread, 900);
  bench.plan_resyncs(mix.resyncs);
  h.progress("%llu periods, fault episodes every %u to %u periods, holds at %u%% a period of "
             "%u to %u cycles, %u resyncs, %u commits%s", (unsigned long long)mix.periods,
             mix.episode_min, mix.episode_max, mix.hold_percent, mix.hold_min, mix.hold_max,
             mix.resyncs, mix.commits, mix.search_reset ? ", a search reset" : "");

  if (mix.search_reset) {
    if (mix.reset_in_fills) bench.plan_common_gap(bench.time + mix.periods / 2 - bench.uniform(10, 60));
    bench.run(mix.periods / 2);
    bench.search_reset_in_traffic();
    bench.plan_resyncs(mix.resyncs);
    bench.run(mix.periods - mix.periods / 2);
  } else {
    bench.run(mix.periods);
  }
  bench.run_out();
  bench.settle();
  bench.compare(true);
  bench.check_plane();
  bench.report();
}

// Long write-response holds, gaps, duplicates and swapped spectra across the wrap
void test_memory_wrap(TopHarness& h) {
  Mix mix;
  mix.periods = 1500;
  mix.hold_percent = 4;
  run_stress(h, mix);
}

// Resyncs while triggers are owed and commits of thresholds and pass enables
void test_resync_commit(TopHarness& h) {
  Mix mix;
  mix.periods = 1300;
  mix.resyncs = 3;
  mix.commits = 5;
  run_stress(h, mix);
}

// A search reset under traffic and a write-response hold, then the wrap again
void test_search_reset(TopHarness& h) {
  Mix mix;
  mix.periods = 1800;
  mix.commits = 2;
  mix.output_hold_percent = 1;
  mix.search_reset = true;
  run_stress(h, mix);
}

// Everything at once; +periods=N makes a longer soak
void test_mix(TopHarness& h) {
  Mix mix;
  mix.periods = 1400;
  mix.episode_min = 25;
  mix.episode_max = 80;
  mix.hold_max = 5000;
  mix.output_hold_percent = 1;
  mix.resyncs = 1;
  mix.commits = 4;
  mix.search_reset = true;
  mix.reset_in_fills = true;
  mix.start_spread = 150;
  run_stress(h, mix);
}

}  // namespace

const std::vector<TestEntry>& stress_test_list() {
  static const std::vector<TestEntry> tests = {
      {"stress_memory_wrap", "write-response holds, gaps, duplicates and swaps across the wrap",
       test_memory_wrap},
      {"stress_resync_commit", "resyncs with triggers owed and commits under memory stress",
       test_resync_commit},
      {"stress_search_reset", "a search reset under a write-response hold, then the wrap again",
       test_search_reset},
      {"stress_mix", "every stress at once, +periods=N for a longer soak", test_mix},
  };
  return tests;
}
