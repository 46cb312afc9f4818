// FDMT tests at the top level

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <map>
#include <numeric>
#include <random>
#include <stdexcept>
#include <utility>
#include <vector>

#include "../../sw/mfrb_regs.h"
#include "Vmfrb_top.h"
#include "fdmt/fdmt_model.h"
#include "fdmt/fdmt_tables.h"
#include "mfrb_search_model.h"
#include "svdpi.h"
#include "tb_top.h"

namespace {

using mfrb::pass_add;
using mfrb::pass_diff;
using mfrb::pass_seq;
using mfrb::seq_add;
using mfrb::seq_diff;
namespace fdmt = mfrb::fdmt;

struct Row {
  uint32_t index = 0;
  bool last = false;
  fdmt::RowSamples samples{};
};

// One block as the design reported it
struct Block {
  uint32_t beam = 0;
  uint32_t pass = 0;
  uint64_t start = 0;
  bool first = false;
  uint32_t bank = 0;
  uint64_t start_cycle = 0;
  uint64_t done_cycle = 0;
  bool done = false;
  std::vector<Row> rows;
};

// Input samples of one epoch, copied from the front-end model
struct Segment {
  uint64_t epoch = 0;
  uint64_t next = 0;
  std::vector<int8_t> bytes;
};

struct Lane {
  std::vector<Segment> segments;
  std::vector<Block> blocks;
  int open = -1;
  std::vector<std::pair<uint64_t, uint64_t>> epoch_changes;
};

struct PassSet {
  uint64_t eff;
  uint32_t bank;
  uint32_t pass_en;
};

// Everything seen between two hard resets
struct Life {
  std::vector<Lane> lanes;
  std::vector<PassSet> sets;
  bool cut_by_reset = false;
};

class FdmtMonitor;
FdmtMonitor* monitor = nullptr;

class FdmtMonitor {
 public:
  explicit FdmtMonitor(TopHarness& h)
      : h_(h), tables_(fdmt::Tables::named(harness_config())), model_(tables_, tables_.beams()) {
    beams_ = h.model.sizes().num_beams;
    channels_ = h.model.sizes().num_channels;
    order_.assign(beams_, Order{});
    new_life();
    monitor = this;
  }
  ~FdmtMonitor() { monitor = nullptr; }

  uint64_t reader_reads = 0;
  uint64_t engine_reads = 0;

  // Probe callbacks

  void cycle(int reader_issued, int reader_returned, int engine_issued, int engine_returned) {
    reader_reads += reader_issued;
    reader_reads -= std::min<uint64_t>(reader_reads, reader_returned);
    engine_reads += engine_issued;
    engine_reads -= std::min<uint64_t>(engine_reads, engine_returned);
    poll();
  }

  void block(bool done, uint32_t beam, uint32_t pass, uint64_t start, bool first, uint32_t bank) {
    Lane& lane = this_lane(beam, pass);
    last_activity_ = h_.cycle();
    if (!done) {
      h_.check(lane.open < 0, "block start of beam %u pass %u at %llu while another is in flight",
               beam, pass, (unsigned long long)start);
      Block b;
      b.beam = beam;
      b.pass = pass;
      b.start = start;
      b.first = first;
      b.bank = bank;
      b.start_cycle = h_.cycle();
      lane.blocks.push_back(b);
      lane.open = int(lane.blocks.size()) - 1;
      in_flight_++;
      return;
    }
    if (lane.open < 0) {
      h_.check(false, "block done of beam %u pass %u at %llu without a start", beam, pass,
               (unsigned long long)start);
      return;
    }
    Block& b = lane.blocks[lane.open];
    h_.check(b.start == start && b.first == first && b.bank == bank,
             "block done of beam %u pass %u at %llu differs from its start at %llu", beam, pass,
             (unsigned long long)start, (unsigned long long)b.start);
    b.done = true;
    b.done_cycle = h_.cycle();
    lane.open = -1;
    in_flight_--;
    blocks_done_++;
    busy_total_ += b.done_cycle - b.start_cycle;
    busy_max_ = std::max(busy_max_, b.done_cycle - b.start_cycle);
  }

  void row(uint32_t beam, uint32_t pass, uint64_t start, bool first, uint32_t bank, uint32_t index,
           bool last, const svBitVecVal* samples) {
    Lane& lane = this_lane(beam, pass);
    last_activity_ = h_.cycle();
    if (lane.open < 0) {
      h_.check(false, "row %u of beam %u pass %u block %llu outside a block", index, beam, pass,
               (unsigned long long)start);
      return;
    }
    Block& b = lane.blocks[lane.open];
    h_.check(b.start == start && b.first == first && b.bank == bank,
             "row %u of beam %u pass %u carries block %llu, block in flight is %llu", index, beam,
             pass, (unsigned long long)start, (unsigned long long)b.start);
    check_order(b, index, last);
    Row r;
    r.index = index;
    r.last = last;
    for (uint32_t j = 0; j < fdmt::kBlock; j++) {
      r.samples[j] = int16_t(samples[j / 2] >> (16 * (j % 2)));
    }
    b.rows.push_back(r);
    rows_seen_++;
  }

  void epoch(uint32_t beam, uint32_t pass, uint64_t value, bool started) {
    if (started) this_lane(beam, pass).epoch_changes.push_back({h_.cycle(), value});
  }

  void axi_read(uint64_t addr, uint32_t beats) {
    if (addr >= fdmt_low_ && addr < fdmt_high_) {
      fdmt_bursts_++;
      fdmt_beats_ += beats;
    }
  }

  // Test hooks

  void set_fdmt_region(uint64_t low, uint64_t high) {
    fdmt_low_ = low;
    fdmt_high_ = high;
  }

  void commit(uint64_t eff, uint32_t pass_en) {
    mfrb::CommitDecision decision = h_.commit(eff);
    if (!decision.refused) {
      lives_.back().sets.push_back({eff, h_.model.last_commit_bank(), pass_en});
    }
  }

  // Close the current life just ahead of a hard reset
  void before_reset() {
    poll();
    lives_.back().cut_by_reset = true;
    new_life();
    order_.assign(beams_, Order{});
    in_flight_ = 0;
    reader_reads = 0;
    engine_reads = 0;
  }

  // A block that was issued but not fully requested at a search reset stays
  // unfinished until the clear, so it has no done strobe
  void after_search_reset() {
    for (uint32_t beam = 0; beam < beams_; beam++) {
      for (uint32_t pass = 0; pass < fdmt::kPasses; pass++) {
        Lane& lane = this_lane(beam, pass);
        if (lane.open < 0) continue;
        h_.progress("block of beam %u pass %u at %llu dropped by the search reset", beam, pass,
                    (unsigned long long)lane.blocks[lane.open].start);
        lane.blocks.erase(lane.blocks.begin() + lane.open);
        lane.open = -1;
        in_flight_--;
      }
    }
    order_.assign(beams_, Order{});
  }

  void wait_settled() {
    h_.progress("waiting for the FDMT to finish every durable block");
    uint64_t begin = h_.cycle();
    last_activity_ = h_.cycle();
    h_.wait_for(
        [&] {
          return in_flight_ == 0 && h_.cycle() - last_activity_ > 4000;
        },
        2000000, "the FDMT to go quiet");
    h_.progress("FDMT quiet after %llu cycles", (unsigned long long)(h_.cycle() - begin));
  }

  void compare() {
    poll();
    uint64_t blocks = 0;
    uint64_t rows = 0;
    uint64_t undefined = 0;
    uint64_t wrong_rows = 0;
    for (size_t l = 0; l < lives_.size(); l++) {
      Life& life = lives_[l];
      model_.reset();
      for (uint32_t beam = 0; beam < beams_; beam++) {
        for (uint32_t pass = 0; pass < fdmt::kPasses; pass++) {
          compare_lane(life, l, beam, pass, blocks, rows, undefined, wrong_rows);
        }
      }
    }
    h_.check(wrong_rows == 0, "%llu reported rows differ from the FDMT model",
             (unsigned long long)wrong_rows);
    h_.progress("FDMT: %llu blocks and %llu rows compared, %llu blocks of an interrupted epoch "
                "left out",
                (unsigned long long)blocks, (unsigned long long)rows,
                (unsigned long long)undefined);
    h_.check(blocks > 0, "no FDMT block was compared");
  }

  // Every ring slot the model wrote in the last life equals memory. Call it after
  // compare() with the memory idle, so that every write has its response.
  void check_ring_tiles() {
    if (skipped_blocks_ > 0) {
      h_.check(false, "%llu blocks left out of the row compare, so the ring tiles cannot be "
               "predicted", (unsigned long long)skipped_blocks_);
      return;
    }
    uint64_t compared = 0;
    uint64_t wrong = 0;
    for (uint32_t beam = 0; beam < beams_; beam++) {
      const uint64_t region = fdmt_low_ + uint64_t(beam) * tables_.ring_beam_bytes();
      for (uint32_t pass = 0; pass < fdmt::kPasses; pass++) {
        const fdmt::Pass& geometry = tables_.pass(pass);
        for (uint32_t i = geometry.onchip_last + 1; i < geometry.iter.size(); i++) {
          const fdmt::Iteration& it = geometry.iter[i];
          for (uint32_t slot = 0; slot < it.ring_depth; slot++) {
            int64_t block = model_.slot_block(beam, pass, i, slot);
            if (block < 0) continue;
            const std::vector<uint8_t>& want = model_.slot(beam, pass, i, slot);
            const uint64_t base = region + it.ring_base + uint64_t(slot) * it.ring_slot_bytes;
            for (uint32_t byte = 0; byte < it.ring_slot_bytes; byte++) {
              uint8_t have = h_.mem.peek(base + byte);
              compared++;
              if (have != want[byte] && wrong++ < 6) {
                h_.check(false, "ring tile beam %u pass %u iteration %u slot %u (block %lld) row %u "
                         "sample %u at 0x%llx: 0x%02x, model 0x%02x",
                         beam, pass, i, slot, (long long)block, byte / fdmt::kTileBytes,
                         byte % fdmt::kTileBytes, (unsigned long long)(base + byte), have,
                         want[byte]);
              }
            }
          }
        }
      }
    }
    h_.check(wrong == 0, "%llu of %llu FDMT ring bytes differ", (unsigned long long)wrong,
             (unsigned long long)compared);
    h_.progress("compared %llu FDMT ring bytes", (unsigned long long)compared);
  }

  void report_figures() {
    double burst = fdmt_bursts_ ? double(fdmt_beats_) / double(fdmt_bursts_) : 0.0;
    double busy = blocks_done_ ? double(busy_total_) / double(blocks_done_) : 0.0;
    h_.progress("FDMT region reads: %llu bursts, %llu beats, mean burst %.2f beats",
                (unsigned long long)fdmt_bursts_, (unsigned long long)fdmt_beats_, burst);
    h_.progress("FDMT blocks: %llu done, busy cycles a block mean %.1f max %llu, %llu rows",
                (unsigned long long)blocks_done_, busy, (unsigned long long)busy_max_,
                (unsigned long long)rows_seen_);
  }

  uint64_t blocks_done() const { return blocks_done_; }

 private:
  // Bank 0 holds the reset shadow set, every pass enabled
  void new_life() {
    lives_.emplace_back();
    lives_.back().lanes.assign(beams_ * fdmt::kPasses, Lane{});
    lives_.back().sets = {{0, 0, 7}};
  }

  // A beam's rows leave block by block in increasing key (E, p), except at a block with first set
  void check_order(const Block& b, uint32_t index, bool last) {
    Order& o = order_[b.beam];
    const uint64_t end = seq_add(pass_seq(pass_add(b.start, fdmt::kBlock, b.pass), b.pass), -1);
    if (b.rows.empty()) {
      const bool newer =
          !o.have || seq_diff(end, o.end) > 0 || (end == o.end && b.pass > o.pass);
      h_.check(b.first || (!o.open && newer),
               "beam %u pass %u block %llu (E %llu) leaves after pass %u E %llu%s", b.beam, b.pass,
               (unsigned long long)b.start, (unsigned long long)end, o.pass, (unsigned long long)o.end,
               o.open ? " before that block's last row" : "");
      o.have = true;
      o.end = end;
      o.pass = b.pass;
    } else {
      h_.check(index > o.row, "beam %u pass %u block %llu row %u after row %u", b.beam, b.pass,
               (unsigned long long)b.start, index, o.row);
    }
    o.row = index;
    o.open = !last;
  }

  Lane& this_lane(uint32_t beam, uint32_t pass) {
    if (beam >= beams_ || pass >= fdmt::kPasses) {
      throw std::runtime_error("probe reported beam or pass out of range");
    }
    return lives_.back().lanes[beam * fdmt::kPasses + pass];
  }

  // Copy new ring samples from the front-end model, which writes in order
  void poll() {
    const mfrb::RingImage& rings = h_.model.frontend().rings();
    for (uint32_t beam = 0; beam < beams_; beam++) {
      for (uint32_t pass = 0; pass < fdmt::kPasses; pass++) {
        const mfrb::RingTrack& track = rings.track(beam, pass);
        if (!track.started) continue;
        Lane& lane = this_lane(beam, pass);
        if (lane.segments.empty() || lane.segments.back().epoch != track.epoch ||
            pass_diff(track.next, lane.segments.back().next, pass) < 0) {
          Segment segment;
          segment.epoch = track.epoch;
          segment.next = track.epoch;
          lane.segments.push_back(segment);
        }
        Segment& segment = lane.segments.back();
        if (track.next == segment.next) continue;
        int64_t depth = h_.model.sizes().ring_depth(pass);
        int64_t added = pass_diff(track.next, segment.next, pass);
        if (added > depth) {
          h_.check(false, "model ring of beam %u pass %u moved %lld samples between polls", beam,
                   pass, (long long)added);
        }
        for (int64_t k = 0; k < added; k++) {
          uint64_t index = pass_add(segment.next, k, pass);
          for (uint32_t c = 0; c < channels_; c++) {
            segment.bytes.push_back(rings.sample(beam, pass, index, c));
          }
        }
        segment.next = track.next;
      }
    }
  }

  // The first set is the one loaded by the reset, which comes before every
  // committed set and stays in the list
  static const PassSet& set_for(const std::vector<PassSet>& sets, uint64_t seq) {
    const PassSet* best = nullptr;
    for (size_t k = 1; k < sets.size(); k++) {
      const PassSet& set = sets[k];
      if (seq_diff(seq, set.eff) >= 0 && (!best || seq_diff(set.eff, best->eff) > 0)) best = &set;
    }
    return best ? *best : sets.front();
  }

  struct Expected {
    uint64_t start;
    bool first;
    uint32_t bank;
    size_t segment;
  };

  std::vector<Expected> expected_blocks(const Life& life, const Lane& lane, uint32_t pass) const {
    std::vector<Expected> list;
    for (size_t s = 0; s < lane.segments.size(); s++) {
      const Segment& segment = lane.segments[s];
      bool first = true;
      for (uint64_t start = segment.epoch & ~uint64_t(fdmt::kBlock - 1);
           pass_diff(segment.next, start, pass) >= fdmt::kBlock;
           start = pass_add(start, fdmt::kBlock, pass)) {
        const PassSet& set = set_for(life.sets, pass_seq(start, pass));
        if (!(set.pass_en >> pass & 1)) {
          first = true;
          continue;
        }
        list.push_back({start, first, set.bank, s});
        first = false;
      }
    }
    return list;
  }

  std::vector<int8_t> block_input(const Segment& segment, uint32_t pass, uint64_t start) const {
    uint32_t overlap = tables_.input_overlap();
    std::vector<int8_t> input((overlap + fdmt::kBlock) * channels_, 0);
    for (uint32_t k = 0; k < overlap + fdmt::kBlock; k++) {
      int64_t index = pass_diff(start, segment.epoch, pass) + k - overlap;
      if (index < 0) continue;
      uint64_t offset = uint64_t(index) * channels_;
      std::copy(segment.bytes.begin() + offset, segment.bytes.begin() + offset + channels_,
                input.begin() + size_t(k) * channels_);
    }
    return input;
  }

  // A block in flight when the ring writer moved to a new epoch has no defined rows
  bool interrupted(const Lane& lane, const Block& b) const {
    for (const auto& change : lane.epoch_changes) {
      if (change.first > b.start_cycle && change.first <= b.done_cycle) return true;
    }
    return false;
  }

  void compare_lane(const Life& life, size_t life_index, uint32_t beam, uint32_t pass,
                    uint64_t& blocks, uint64_t& rows, uint64_t& undefined, uint64_t& wrong_rows) {
    const Lane& lane = life.lanes[beam * fdmt::kPasses + pass];
    std::vector<Expected> expected = expected_blocks(life, lane, pass);
    bool last_life = life_index + 1 == lives_.size();
    size_t next = 0;
    uint64_t missing_tail = 0;

    for (const Block& b : lane.blocks) {
      if (!b.done) {
        h_.check(life.cut_by_reset, "beam %u pass %u block %llu never finished", beam, pass,
                 (unsigned long long)b.start);
        continue;
      }

      // Allow the unprocessed tail of an epoch that a resync ended
      size_t match = next;
      while (match < expected.size() && expected[match].start != b.start) match++;
      bool tail_only = match < expected.size();
      for (size_t k = next; tail_only && k < match; k++) {
        bool segment_ends = expected[k].segment < expected[match].segment;
        if (!segment_ends) tail_only = false;
      }
      if (match == expected.size() || !tail_only) {
        h_.check(false, "life %zu beam %u pass %u: block %llu first %u reported, model expects "
                 "block %lld next",
                 life_index, beam, pass, (unsigned long long)b.start, unsigned(b.first),
                 next < expected.size() ? (long long)expected[next].start : -1ll);
        continue;
      }
      missing_tail += match - next;
      const Expected& want = expected[match];
      next = match + 1;
      h_.check(b.first == want.first, "life %zu beam %u pass %u block %llu: first %u, model %u",
               life_index, beam, pass, (unsigned long long)b.start, unsigned(b.first),
               unsigned(want.first));
      h_.check(b.bank == want.bank, "life %zu beam %u pass %u block %llu: bank %u, model %u",
               life_index, beam, pass, (unsigned long long)b.start, b.bank, want.bank);

      const Segment& segment = lane.segments[want.segment];
      if (interrupted(lane, b)) {
        undefined++;
        skipped_blocks_++;
        continue;
      }
      fdmt::BlockResult result;
      try {
        result = model_.run(beam, pass, b.start / fdmt::kBlock, want.first,
                            block_input(segment, pass, b.start));
      } catch (const std::exception& error) {
        h_.check(false, "FDMT model on beam %u pass %u block %llu: %s", beam, pass,
                 (unsigned long long)b.start, error.what());
        continue;
      }
      blocks++;
      compare_rows(b, result, life_index, rows, wrong_rows);
    }

    // Durable blocks at the end must have run
    uint64_t left = expected.size() - next;
    if (left > 0 && last_life) {
      h_.check(false, "life %zu beam %u pass %u: %llu durable blocks not processed, first %llu",
               life_index, beam, pass, (unsigned long long)left,
               (unsigned long long)expected[next].start);
    }
    if (missing_tail > 0) {
      h_.progress("life %zu beam %u pass %u: %llu blocks at the end of an epoch not run",
                  life_index, beam, pass, (unsigned long long)missing_tail);
    }
  }

  void compare_rows(const Block& b, const fdmt::BlockResult& result, size_t life_index,
                    uint64_t& rows, uint64_t& wrong_rows) {
    if (b.rows.size() != result.rows.size()) {
      h_.check(false, "life %zu beam %u pass %u block %llu: %zu rows, model %zu", life_index,
               b.beam, b.pass, (unsigned long long)b.start, b.rows.size(), result.rows.size());
    }
    size_t count = std::min(b.rows.size(), result.rows.size());
    for (size_t k = 0; k < count; k++) {
      const Row& got = b.rows[k];
      rows++;
      bool ok = got.index == result.trial[k] && got.last == (k + 1 == result.rows.size()) &&
                got.samples == result.rows[k];
      if (ok) continue;
      wrong_rows++;
      if (wrong_rows > 6) continue;
      uint32_t j = 0;
      while (j + 1 < fdmt::kBlock && got.samples[j] == result.rows[k][j]) j++;
      h_.check(false,
               "life %zu beam %u pass %u block %llu row %zu: index %u last %u sample %u = %d, "
               "model index %u sample %d",
               life_index, b.beam, b.pass, (unsigned long long)b.start, k, got.index,
               unsigned(got.last), j, got.samples[j], result.trial[k], result.rows[k][j]);
    }
  }

  TopHarness& h_;
  fdmt::Tables tables_;
  fdmt::Model model_;
  uint32_t beams_ = 0;
  uint32_t channels_ = 0;
  std::vector<Life> lives_;

  struct Order {
    bool have = false;
    bool open = false;
    uint64_t end = 0;
    uint32_t pass = 0;
    uint32_t row = 0;
  };
  std::vector<Order> order_;

  uint64_t in_flight_ = 0;
  uint64_t last_activity_ = 0;
  uint64_t blocks_done_ = 0;
  uint64_t busy_total_ = 0;
  uint64_t busy_max_ = 0;
  uint64_t rows_seen_ = 0;
  uint64_t fdmt_low_ = 0;
  uint64_t fdmt_high_ = 0;
  uint64_t fdmt_bursts_ = 0;
  uint64_t fdmt_beats_ = 0;
  uint64_t skipped_blocks_ = 0;
};

// A run of pass-0 samples that a beam lost, with its fill beats seen on AW
struct Stretch {
  uint32_t beam = 0;
  uint64_t first = 0;
  uint64_t count = 0;
  uint64_t issued = 0;
  // Epochs of the beam are numbered in the order of the stream
  uint32_t epoch = 0;
  // Set once a restart or a search reset has ended that epoch at the ports
  bool ended = false;
  // Earlier stretches of the epoch still unfilled when the closing spectrum was written
  int64_t unfinished_before = -1;
};

// Periods of traffic with per-beam silences, jumps, restarts and lost stretches
class Feed {
 public:
  Feed(TopHarness& h, uint64_t first) : h_(h), beams_(h.model.sizes().num_beams) {
    next_.assign(beams_, first);
    quiet_.assign(beams_, 0);
    flaps_.assign(beams_, {});
    epochs_.assign(beams_, 0);
  }

  void run(uint64_t periods) {
    std::vector<uint32_t> order(beams_);
    std::iota(order.begin(), order.end(), 0);
    for (uint64_t p = 0; p < periods; p++) {
      std::shuffle(order.begin(), order.end(), h_.beamformer.rng());
      for (uint32_t beam : order) {
        if (quiet_[beam] > 0) {
          quiet_[beam]--;
          next_[beam] = seq_add(next_[beam], 1);
          continue;
        }
        send(beam);
        for (uint64_t samples : flaps_[beam]) {
          lose(beam, samples);
          send(beam);
        }
        flaps_[beam].clear();
      }
    }
  }

  void silence(uint32_t beam, uint64_t periods) { quiet_[beam] = periods; }
  void jump(uint32_t beam, int64_t samples) { next_[beam] = seq_add(next_[beam], samples); }
  // The packet at seq is held and the next one resynchronizes the beam. The
  // old epoch ends at the ports when that packet's spectrum is written.
  void restart(uint32_t beam, uint64_t seq) {
    next_[beam] = seq;
    resyncs_.push_back({beam, seq_add(seq, 1), epochs_[beam]});
    epochs_[beam]++;
  }
  uint64_t newest() const { return *std::max_element(next_.begin(), next_.end()); }
  uint64_t next(uint32_t beam) const { return next_[beam]; }

  // Lose at least the given number of samples, up to the next multiple of 4 so
  // that every pass has a gap. The beam's next spectrum closes the stretch.
  void lose(uint32_t beam, uint64_t samples) {
    uint64_t end = seq_add(next_[beam], int64_t(samples));
    Stretch s;
    s.beam = beam;
    s.epoch = epochs_[beam];
    s.first = next_[beam];
    s.count = samples + (4 - end % 4) % 4;
    stretches_.push_back(s);
    next_[beam] = seq_add(next_[beam], int64_t(s.count));
  }

  // In the next period the beam sends one more spectrum after each stretch given
  void flap(uint32_t beam, const std::vector<uint64_t>& stretches) { flaps_[beam] = stretches; }

  // A search reset has ended the epoch of the beam
  void forget(uint32_t beam) {
    end_epochs(beam, epochs_[beam]);
    epochs_[beam]++;
  }

  const std::vector<Stretch>& stretches() const { return stretches_; }

  bool resyncs_written() const {
    return std::all_of(resyncs_.begin(), resyncs_.end(), [](const Resync& r) { return r.seen; });
  }

  // Count fill beats, and note how many earlier fills of the epoch were
  // unfinished when the spectrum that closes a stretch reaches the ring. The
  // gap item goes ahead of that spectrum, so it has been placed by then.
  void observe(const EdgeSample& edge) {
    if (!(edge.req.awvalid && edge.rsp.awready)) return;
    const uint64_t depth = h_.model.sizes().ring_depth(0);
    const uint64_t channels = h_.model.sizes().num_channels;
    const uint64_t base = h_.ring_bases()[0];
    for (uint32_t beat = 0; beat <= edge.req.awlen; beat++) {
      uint64_t addr = edge.req.awaddr + uint64_t(beat) * AxiMem::kBeatBytes;
      if (addr < base || addr >= base + depth * channels * beams_) continue;
      if ((addr - base) % channels != 0) continue;
      uint32_t beam = uint32_t((addr - base) / (depth * channels));
      uint64_t slot = (addr - base) / channels % depth;
      for (Resync& r : resyncs_) {
        if (!r.seen && r.beam == beam && (r.seq & (depth - 1)) == slot) {
          r.seen = true;
          end_epochs(beam, r.epoch);
        }
      }
      for (size_t k = 0; k < stretches_.size(); k++) {
        Stretch& s = stretches_[k];
        if (s.beam != beam || s.ended) continue;
        if (((slot - s.first) & (depth - 1)) < s.count) s.issued++;
        bool closing = (seq_add(s.first, int64_t(s.count)) & (depth - 1)) == slot;
        if (s.unfinished_before < 0 && closing) {
          s.unfinished_before = 0;
          for (size_t j = 0; j < k; j++) {
            const Stretch& e = stretches_[j];
            if (e.beam == beam && e.epoch == s.epoch && e.issued < e.count) s.unfinished_before++;
          }
        }
      }
    }
  }

  void report() const {
    for (const Stretch& s : stretches_) {
      h_.progress("beam %u: %llu missing from %llu%s, %llu pass-0 fill beats, %lld earlier fills "
                  "unfinished at its close",
                  s.beam, (unsigned long long)s.count, (unsigned long long)s.first,
                  s.ended ? " (epoch ended)" : "", (unsigned long long)s.issued,
                  (long long)s.unfinished_before);
    }
  }

 private:
  struct Resync {
    uint32_t beam;
    uint64_t seq;
    uint32_t epoch;
    bool seen = false;
  };

  void send(uint32_t beam) {
    h_.send(h_.beamformer.spectrum_packet(beam, next_[beam]));
    next_[beam] = seq_add(next_[beam], 1);
  }

  void end_epochs(uint32_t beam, uint32_t last) {
    for (Stretch& s : stretches_) {
      if (s.beam == beam && s.epoch <= last) s.ended = true;
    }
  }

  TopHarness& h_;
  uint32_t beams_;
  std::vector<uint64_t> next_;
  std::vector<uint64_t> quiet_;
  std::vector<std::vector<uint64_t>> flaps_;
  std::vector<uint32_t> epochs_;
  std::vector<Stretch> stretches_;
  std::vector<Resync> resyncs_;
};

void noise_per_beam(TopHarness& h) {
  for (uint32_t beam = 0; beam < h.model.sizes().num_beams; beam++) {
    h.beamformer.noise(beam).mean = 70.0 + 25.0 * beam;
    h.beamformer.noise(beam).sigma = 5.0 + 5.0 * beam;
  }
}

void fdmt_region(TopHarness& h, FdmtMonitor& monitor) {
  uint64_t low = uint64_t(h.read(MFRB_FDMT_BASE)) << MFRB_PAGE_SHIFT;
  uint64_t high = uint64_t(h.read(MFRB_PLANE_BASE)) << MFRB_PAGE_SHIFT;
  monitor.set_fdmt_region(low, high);
}

// Let the front end and the FDMT finish, then compare
void finish(TopHarness& h, FdmtMonitor& monitor) {
  h.wait_front_end_idle();
  monitor.wait_settled();
  monitor.compare();
  monitor.report_figures();
}

// Search chain beside the FDMT monitor, for the records and the DM-time plane
class ChainCheck {
 public:
  explicit ChainCheck(TopHarness& h) : h_(h), chain_(h.model.sizes()) {
    chain_.set_cutout(mfrb::CutoutSetup{});
  }

  size_t blocks() const { return chain_.blocks().size(); }

  void poll() {
    chain_.poll(h_.model.frontend().rings(), h_.model.banks());
    h_.check(chain_.errors() == 0 || error_shown_, "search model: %s",
             chain_.first_error().c_str());
    if (chain_.errors()) error_shown_ = true;
  }

  // Take the search records off the sink before the harness discards them
  void pump() {
    for (uint8_t kind : {mfrb::Record::kCandidate, mfrb::Record::kTrigger, mfrb::Record::kCutout}) {
      auto& queue = h_.sink.received(kind);
      while (!queue.empty()) {
        taken_.push_back(queue.front());
        queue.pop_front();
      }
    }
  }

  void compare_records() {
    pump();
    poll();
    for (uint32_t beam = 0; beam < h_.model.sizes().num_beams; beam++) {
      std::vector<mfrb::Record> want;
      for (size_t i = 0; i < chain_.candidates(beam); i++) want.push_back(chain_.candidate(beam, i));
      for (size_t i = 0; i < chain_.triggers(beam); i++) want.push_back(chain_.trigger(beam, i));
      for (const auto& cut : chain_.backend().cutouts()) {
        if (cut.beam == beam) {
          want.push_back(mfrb::completion_record(cut, cut.status, h_.model.sizes().num_channels));
        }
      }
      std::vector<mfrb::Record> got;
      for (const mfrb::Record& r : taken_) {
        if (r.beam() == beam) got.push_back(r);
      }

      // Sort both by kind, keeping the order within a kind
      auto by_kind = [](const mfrb::Record& a, const mfrb::Record& b) { return a.kind() < b.kind(); };
      std::stable_sort(want.begin(), want.end(), by_kind);
      std::stable_sort(got.begin(), got.end(), by_kind);
      h_.check(got.size() == want.size(), "beam %u: %zu search records, model %zu", beam,
               got.size(), want.size());
      for (size_t k = 0; k < std::min(got.size(), want.size()); k++) {
        if (got[k].words == want[k].words) continue;
        h_.check(false, "beam %u record %zu: %s, model %s", beam, k, got[k].text().c_str(),
                 want[k].text().c_str());
        break;
      }
    }
    uint32_t blocks_done = h_.read(MFRB_CNT_BLOCKS);
    h_.check(blocks_done == blocks(), "CNT_BLOCKS reads %u, model %zu", blocks_done, blocks());
    h_.progress("compared %zu search records and %zu blocks", taken_.size(), blocks());
  }

  // Every plane slot the model wrote equals memory
  void check_plane() {
    const mfrb::be::Model& model = chain_.backend();
    uint64_t compared = 0;
    uint64_t wrong = 0;
    for (uint32_t beam = 0; beam < h_.model.sizes().num_beams; beam++) {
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

 private:
  TopHarness& h_;
  mfrb::SearchModel chain_;
  std::vector<mfrb::Record> taken_;
  bool error_shown_ = false;
};

// Beams 0 and 1 as fast as taken, held while the search is more than two blocks
// behind, with write responses within 4 to 40 cycles outside the held windows
void run_bresp_stall(TopHarness& h, uint64_t periods,
                     const std::vector<std::pair<uint64_t, uint64_t>>& holds) {
  h.mem.set_write_latency(4, 40);
  for (const auto& hold : holds) {
    h.mem.hold_write_responses(hold.first, hold.second);
    h.progress("bvalid held low from cycle %llu to %llu", (unsigned long long)hold.first,
               (unsigned long long)hold.second);
  }
  FdmtMonitor monitor(h);
  fdmt_region(h, monitor);
  ChainCheck chain(h);
  h.on_edge = [&](const EdgeSample& edge) {
    if ((edge.edge & 127) == 0) {
      chain.poll();
      chain.pump();
    }
  };
  for (uint32_t beam = 0; beam < 2; beam++) {
    h.beamformer.noise(beam).mean = 100.0;
    h.beamformer.noise(beam).sigma = 8.0;
  }
  h.stream.valid_gap_percent = 0;
  h.stream.packet_gap_max = 0;

  // Send one spectrum of each beam a period
  uint64_t held = 0;
  const uint64_t first = 9000;
  for (uint64_t seq = first; seq < first + periods; seq++) {
    for (;;) {
      chain.poll();
      if (chain.blocks() <= h.read(MFRB_CNT_BLOCKS) + 2) break;
      h.run(16);
      held += 18;
    }
    h.send(h.beamformer.spectrum_packet(0, seq));
    h.send(h.beamformer.spectrum_packet(1, seq));
    h.wait_for([&] { return h.stream.idle(); }, 400000, "the spectra to be taken");
    if ((seq - first) % 100 == 99) {
      h.progress("sample %llu sent, %zu model blocks, input held %llu cycles",
                 (unsigned long long)seq, chain.blocks(), (unsigned long long)held);
    }
  }

  // Compare rows, ring tiles, plane bytes and records
  h.wait_front_end_idle();
  monitor.wait_settled();
  h.wait_front_end_idle();
  monitor.compare();
  monitor.check_ring_tiles();
  chain.check_plane();
  chain.compare_records();
  monitor.report_figures();
  h.on_edge = nullptr;
}

// Tests

void test_bresp_stall(TopHarness& h) { run_bresp_stall(h, 500, {{15500, 17000}}); }

// Several long stalls at random over a longer run
void test_bresp_stall_random(TopHarness& h) {
  std::mt19937_64 rng(h.seed() * 71 + 37);
  std::vector<std::pair<uint64_t, uint64_t>> holds;
  uint64_t at = 6000;
  for (int k = 0; k < 5; k++) {
    at += std::uniform_int_distribution<uint64_t>(4000, 12000)(rng);
    uint64_t length = std::uniform_int_distribution<uint64_t>(600, 3000)(rng);
    holds.push_back({at, at + length});
    at += length;
  }
  run_bresp_stall(h, 1500, holds);
}

void test_normal(TopHarness& h) {
  FdmtMonitor monitor(h);
  fdmt_region(h, monitor);
  noise_per_beam(h);
  Feed feed(h, 4000);
  h.progress("400 periods with random valid gaps");
  feed.run(400);
  h.drain_stream();
  h.progress("200 periods back to back");
  h.stream.valid_gap_percent = 0;
  h.stream.packet_gap_max = 0;
  feed.run(200);
  h.drain_stream();
  finish(h, monitor);
}

void test_gaps(TopHarness& h) {
  FdmtMonitor monitor(h);
  fdmt_region(h, monitor);
  noise_per_beam(h);
  h.write(MFRB_LAG_LIMIT, 1024);
  Feed feed(h, 777);
  feed.run(100);
  h.drain_stream();

  h.progress("silent gaps of 1 and 60 samples");
  feed.silence(0, 1);
  feed.silence(1, 60);
  feed.run(120);
  h.drain_stream();

  h.progress("silent gap of 1,024 samples in beam 2");
  feed.silence(2, 1024);
  feed.run(1100);
  h.drain_stream();

  h.progress("jumps of 1, 60 and 1,024 samples");
  feed.jump(3, 1);
  feed.run(40);
  feed.jump(0, 60);
  feed.run(40);
  feed.jump(1, 1024);
  feed.run(150);
  h.drain_stream();
  finish(h, monitor);
}

void test_resync(TopHarness& h) {
  FdmtMonitor monitor(h);
  fdmt_region(h, monitor);
  noise_per_beam(h);
  Feed feed(h, 20000);
  feed.run(300);
  h.drain_stream();

  h.progress("beam 1 jumps 5,000 samples and beam 3 restarts from 100");
  feed.jump(1, 5000);
  feed.restart(3, 100);
  feed.run(300);
  h.drain_stream();
  finish(h, monitor);
}

void test_pass_enable(TopHarness& h) {
  FdmtMonitor monitor(h);
  fdmt_region(h, monitor);
  noise_per_beam(h);
  Feed feed(h, 3000);
  feed.run(200);
  h.drain_stream();

  h.progress("commits: pass 1 off, then passes 0 and 2 off, then every pass on");
  uint64_t base = feed.newest() + 40;
  h.write(MFRB_SH_PASS_EN, 0x5);
  monitor.commit(base, 0x5);
  h.write(MFRB_SH_PASS_EN, 0x2);
  monitor.commit(base + 256, 0x2);
  h.write(MFRB_SH_PASS_EN, 0x7);
  monitor.commit(base + 520, 0x7);
  h.progress("1,000 periods across the three sets");
  feed.run(1000);
  h.drain_stream();
  finish(h, monitor);
}

void test_hard_reset(TopHarness& h) {
  FdmtMonitor monitor(h);
  fdmt_region(h, monitor);
  noise_per_beam(h);
  Feed feed(h, 6000);
  feed.run(500);

  // Reset with FDMT reads in flight once some blocks have finished
  h.wait_for([&] { return monitor.blocks_done() >= 12; }, 600000, "12 FDMT blocks done");
  h.wait_for([&] { return monitor.reader_reads > 0 && monitor.engine_reads > 0; }, 600000,
             "reads in flight from the FDMT reader and the off-chip engine");
  h.progress("hard reset with %llu reader and %llu off-chip engine reads in flight",
             (unsigned long long)monitor.reader_reads, (unsigned long long)monitor.engine_reads);
  monitor.before_reset();
  h.assert_reset();
  h.run(5);

  // Drop the packets not yet sent and start again inside the first block, so
  // that stale ring and FDMT contents lie under the new epoch. Abort the open
  // packet first because StreamDriver::clear pops it from an emptied queue.
  h.stream.abort_packet();
  h.stream.clear();
  uint64_t resume = 6016;
  for (uint32_t beam = 0; beam < h.model.sizes().num_beams; beam++) feed.restart(beam, resume);

  // Access on every port in the first cycle after the synchronized release
  feed.run(1);
  h.sink.ready_percent = 100;
  h.release_reset();
  h.tick();
  h.write(MFRB_CONTROL, MFRB_CONTROL_ENABLE);
  h.expect_reg(MFRB_CONTROL, MFRB_CONTROL_ENABLE, 0xFFFFFFFF, "CONTROL written in the first cycle");
  h.sink.ready_percent = 70;

  h.progress("traffic after reset from sample %llu", (unsigned long long)resume);
  feed.run(400);
  h.drain_stream();
  finish(h, monitor);
}


// Beams that start at their own offsets below 2^48 and run on past the wrap
void test_wrap(TopHarness& h) {
  FdmtMonitor monitor(h);
  fdmt_region(h, monitor);
  noise_per_beam(h);
  const uint64_t first = seq_add(0, -700);
  Feed feed(h, first);
  const uint64_t delays[] = {0, 93, 262, 655};
  for (uint32_t beam = 0; beam < h.model.sizes().num_beams; beam++) {
    feed.silence(beam, delays[beam % 4] + beam / 4);
  }
  h.progress("beams start 700, 607, 438 and 45 samples below 2^48, 700 periods past the wrap");
  feed.run(1400);
  h.drain_stream();
  finish(h, monitor);
}

// Search on, LAG_LIMIT 1,024 so that only the lost stretches make gaps, and
// packets back to back so that stretches close long before their fills are written
void gap_queue_setup(TopHarness& h, Feed& feed) {
  noise_per_beam(h);
  h.write(MFRB_LAG_LIMIT, 1024);
  h.stream.valid_gap_percent = 0;
  h.stream.packet_gap_max = 0;
  feed.run(100);
  h.wait_front_end_idle();
}

// Index of the beam's stretch of that number, counted from 0 among its stretches
size_t nth_stretch(const Feed& feed, uint32_t beam, size_t number) {
  size_t seen = 0;
  for (size_t k = 0; k < feed.stretches().size(); k++) {
    if (feed.stretches()[k].beam == beam && seen++ == number) return k;
  }
  return SIZE_MAX;
}

// Check that the beam's stretch of that number found the active fill and both
// pending entries of its beam taken, so that it went to the overflow queue
void check_queued(TopHarness& h, const Feed& feed, uint32_t beam, size_t number,
                  const char* when) {
  size_t k = nth_stretch(feed, beam, number);
  if (k == SIZE_MAX) {
    h.check(false, "beam %u has no stretch %zu", beam, number);
    return;
  }
  int64_t unfinished = feed.stretches()[k].unfinished_before;
  h.progress("%s: beam %u stretch %zu closed with %lld earlier fills unfinished", when, beam,
             number, (long long)unfinished);
  h.check(unfinished >= 3, "%s: beam %u stretch %zu closed with %lld earlier fills unfinished, "
          "so it did not reach the overflow queue", when, beam, number, (long long)unfinished);
}

// Check that the beam's outage fill was cut short by the end of its epoch
void check_cut(TopHarness& h, const Feed& feed, uint32_t beam, size_t number, const char* by) {
  size_t k = nth_stretch(feed, beam, number);
  if (k == SIZE_MAX) return;
  const Stretch& s = feed.stretches()[k];
  h.progress("beam %u: %llu of %llu pass-0 beats of the outage filled before %s", beam,
             (unsigned long long)s.issued, (unsigned long long)s.count, by);
  h.check(s.issued < s.count, "beam %u: the outage fill finished before %s, so no gap was left "
          "in the queue", beam, by);
}

// Every beam loses 1,000 samples. In the next two periods beam 3 loses seven
// more stretches and beam 0 four, so that five gaps of beam 3 and two of beam 0
// wait in the overflow queue of every pass while the first fills run. A block
// over a queued gap that starts before the gap is filled reads the memory
// model's pattern of unwritten bytes, and its rows differ from the model's.
void test_gap_queue(TopHarness& h) {
  FdmtMonitor monitor(h);
  fdmt_region(h, monitor);
  ChainCheck chain(h);
  Feed feed(h, 12000);
  h.on_edge = [&](const EdgeSample& edge) {
    feed.observe(edge);
    if ((edge.edge & 127) == 0) {
      chain.poll();
      chain.pump();
    }
  };
  gap_queue_setup(h, feed);

  h.progress("every beam loses 1,000 samples, then beam 3 seven stretches and beam 0 four");
  for (uint32_t beam = 0; beam < h.model.sizes().num_beams; beam++) feed.lose(beam, 1000);
  feed.run(1);
  feed.flap(3, {4, 5, 6, 7});
  feed.flap(0, {4, 8});
  feed.run(1);
  feed.flap(3, {8, 4, 5});
  feed.flap(0, {6, 5});
  feed.run(1);
  h.progress("400 periods with every beam");
  feed.run(400);
  h.drain_stream();

  // Compare rows, ring tiles, plane bytes and records
  h.wait_front_end_idle();
  monitor.wait_settled();
  h.wait_front_end_idle();
  feed.report();
  check_queued(h, feed, 3, 7, "before the fills");
  check_queued(h, feed, 0, 4, "before the fills");
  monitor.compare();
  monitor.check_ring_tiles();
  chain.check_plane();
  chain.compare_records();
  monitor.report_figures();
  h.on_edge = nullptr;
}

// Every beam loses 600 samples. Beam 0 then loses four stretches of 50 and, a
// period later, beam 3 four of 50, so that two gaps of each wait in the
// overflow queue with those of beam 0 ahead. Beam 3 is then held at
// HIST_DEPTH + 8 samples before its outage and resynchronizes at its next
// packet while its fills wait, so that its queued gaps become leftovers behind
// those of beam 0. It loses three stretches at once in the new epoch, which
// queue behind the leftovers. The new epoch lies on the same slots of all three
// rings as the old one, so a dropped fill written late shows in the ring
// bytes.
void test_gap_queue_resync(TopHarness& h) {
  FdmtMonitor monitor(h);
  fdmt_region(h, monitor);
  Feed feed(h, 30000);
  h.on_edge = [&](const EdgeSample& edge) { feed.observe(edge); };
  gap_queue_setup(h, feed);

  h.progress("every beam loses 600 samples, beam 0 four stretches, then beam 3 four");
  const uint64_t outage = feed.next(3);
  for (uint32_t beam = 0; beam < h.model.sizes().num_beams; beam++) feed.lose(beam, 600);
  feed.run(1);
  feed.flap(0, {50, 50, 50, 50});
  feed.run(1);
  feed.flap(3, {50, 50, 50, 50});
  feed.run(1);

  // Hold a packet of beam 3 one ring depth back, and resynchronize at the next
  const uint64_t back = seq_add(outage, -int64_t(h.model.sizes().ring_depth(0)) - 8);
  h.progress("beam 3 restarts at %llu, three stretches at once in the new epoch",
             (unsigned long long)seq_add(back, 1));
  feed.restart(3, back);
  feed.run(1);
  feed.flap(3, {8, 8, 8});
  feed.run(1);
  h.progress("880 periods, so that beam 3 passes its old stretches");
  feed.run(880);
  h.drain_stream();

  h.wait_front_end_idle();
  monitor.wait_settled();
  h.wait_front_end_idle();
  feed.report();
  check_queued(h, feed, 0, 4, "before the resync");
  check_queued(h, feed, 3, 4, "before the resync");
  check_cut(h, feed, 3, 0, "the resync");
  monitor.compare();
  monitor.report_figures();
  h.on_edge = nullptr;
}

// As the start of fdmt_top_gap_queue_resync with a move back of 3,000 samples,
// and a search reset once the resync has been taken, while the queue holds the
// gaps of beam 0 and the leftovers of beam 3. In the first period after the
// reset, every beam starts and at once loses 600 samples, and beams 0 and 3
// four stretches of 50 more, so that the emptied queue takes their gaps again.
void test_gap_queue_clear(TopHarness& h) {
  const uint32_t beams = h.model.sizes().num_beams;
  FdmtMonitor monitor(h);
  fdmt_region(h, monitor);
  Feed feed(h, 50000);
  h.on_edge = [&](const EdgeSample& edge) { feed.observe(edge); };
  gap_queue_setup(h, feed);

  h.progress("every beam loses 600 samples, beam 0 four stretches, then beam 3 four");
  for (uint32_t beam = 0; beam < beams; beam++) feed.lose(beam, 600);
  feed.run(1);
  feed.flap(0, {50, 50, 50, 50});
  feed.run(1);
  feed.flap(3, {50, 50, 50, 50});
  feed.run(1);
  feed.restart(3, seq_add(feed.next(3), -3000));
  feed.run(2);

  // Clear with the queue holding gaps of beam 0 and leftovers of beam 3. The
  // reset drops whatever still waits in the input FIFO, so it follows the
  // first ring write of the new epoch.
  h.wait_for([&] { return feed.resyncs_written(); }, 400000,
             "the resync of beam 3 to reach the ring");
  h.search_reset();
  monitor.after_search_reset();
  for (uint32_t beam = 0; beam < beams; beam++) feed.forget(beam);
  h.progress("every beam starts and loses 600 samples at once, beams 0 and 3 four stretches more");
  for (uint32_t beam = 0; beam < beams; beam++) feed.flap(beam, {600});
  feed.flap(0, {600, 50, 50, 50, 50});
  feed.flap(3, {600, 50, 50, 50, 50});
  feed.run(1);
  feed.run(400);
  h.drain_stream();

  h.wait_front_end_idle();
  monitor.wait_settled();
  h.wait_front_end_idle();
  feed.report();
  check_queued(h, feed, 0, 4, "before the reset");
  check_queued(h, feed, 3, 4, "before the reset");
  check_cut(h, feed, 0, 0, "the search reset");
  check_cut(h, feed, 3, 0, "the resync");
  check_queued(h, feed, 0, 9, "after the reset");
  check_queued(h, feed, 3, 9, "after the reset");
  monitor.compare();
  monitor.report_figures();
  h.on_edge = nullptr;
}
}  // namespace

// Probe entry points

extern "C" void tb_fdmt_cycle(int reader_issued, int reader_returned, int engine_issued,
                              int engine_returned) {
  if (monitor) monitor->cycle(reader_issued, reader_returned, engine_issued, engine_returned);
}

extern "C" void tb_fdmt_block(int done, int beam, int pass, long long start, int first, int bank) {
  if (monitor) monitor->block(done, beam, pass, uint64_t(start), first, bank);
}

extern "C" void tb_fdmt_row(int beam, int pass, long long start, int first, int bank, int row,
                            int last, const svBitVecVal* samples) {
  if (monitor) monitor->row(beam, pass, uint64_t(start), first, bank, row, last, samples);
}

extern "C" void tb_fdmt_epoch(int beam, int pass, long long epoch, int started) {
  if (monitor) monitor->epoch(beam, pass, uint64_t(epoch), started);
}

extern "C" void tb_axi_read(long long addr, int beats) {
  if (monitor) monitor->axi_read(uint64_t(addr), beats);
}

const std::vector<TestEntry>& fdmt_test_list() {
  static const std::vector<TestEntry> tests = {
      {"fdmt_top_normal", "front end into the FDMT, normal traffic", test_normal},
      {"fdmt_top_gaps", "FDMT across gaps of 1, 60 and 1,024 samples", test_gaps},
      {"fdmt_top_resync", "FDMT across a resync and a restart", test_resync},
      {"fdmt_top_pass_enable", "passes disabled and enabled again by commits", test_pass_enable},
      {"fdmt_top_hard_reset", "hard reset with FDMT reads in flight", test_hard_reset},
      {"fdmt_bresp_stall", "write responses held for 1,500 cycles in the middle of a run",
       test_bresp_stall},
      {"fdmt_bresp_stall_random", "long write-response stalls at random over a longer run",
       test_bresp_stall_random},
      {"fdmt_top_wrap", "FDMT rows of every pass across the 48-bit sequence wrap", test_wrap},
      {"fdmt_top_gap_queue", "blocks over gaps of beams 0 and 3 that wait in the overflow queue",
       test_gap_queue},
      {"fdmt_top_gap_queue_resync",
       "a resync back with gaps in the queue, and new gaps behind the leftovers",
       test_gap_queue_resync},
      {"fdmt_top_gap_queue_clear",
       "a search reset with gaps and leftovers queued, and gaps at once after it",
       test_gap_queue_clear},
  };
  return tests;
}
