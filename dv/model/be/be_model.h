// Back-end transaction-level model

#ifndef MFRB_BE_MODEL_H
#define MFRB_BE_MODEL_H

#include <array>
#include <cstdint>
#include <vector>

#include "../mfrb_state.h"
#include "be_tables.h"

namespace mfrb::be {

// Fields of a configuration set that the back end uses, at their reset values
struct CfgSet {
  uint32_t pass_en = 0x7;
  uint32_t trial_thresh = 0x0800;
  uint32_t trig_thresh = 0x0C00;
  uint32_t time_link = 0x40;
  uint32_t dm_link = 0x10;
  uint32_t width_link = 0x3;
  uint32_t max_window = 0x800;
  uint32_t cand_rate = 0x40;
  uint32_t trig_rate = 0x8;
  uint32_t rate_window = 0x400;
};

struct BankTable {
  std::array<bool, kBanks> valid{};
  // Set loaded by a reset, earlier than every committed set
  std::array<bool, kBanks> from_reset{};
  std::array<uint64_t, kBanks> eff{};
  std::array<CfgSet, kBanks> set{};

  uint32_t choose(uint64_t seq) const;
};

// Memory registers, bases in 4 KiB pages
struct MemCfg {
  uint64_t hist_base = 0x00000;
  uint64_t plane_base = 0x30000;
  uint64_t cutout_base = 0x31000;
  uint32_t cutout_slots = 16;
  uint32_t cutout_slot_size = 0x900;
};

using RowWords = std::array<int16_t, kBlock>;

// Reported rows of one block, every row of the pass in increasing trial order
struct RowBlock {
  uint32_t beam = 0;
  uint32_t pass = 0;
  uint64_t start = 0;
  bool first = false;
  uint32_t bank = 0;
  std::vector<RowWords> rows;
  // One flag a row group of the pass, set when the group's span meets a gap;
  // empty when no group is gapped
  std::vector<uint8_t> gapped;

  uint64_t end() const { return seq_wrap(int64_t((start + kBlock) << pass) - 1); }
};

struct Detection {
  uint32_t beam;
  uint32_t pass;
  uint64_t block_end;
  uint64_t time;
  uint32_t dm;
  uint32_t width;
  uint32_t snr;
  bool trig;
  uint32_t trig_thresh;
};

struct Candidate {
  uint32_t beam;
  uint64_t peak;
  uint32_t dm;
  uint32_t width;
  uint32_t snr;
  uint32_t members;
  uint32_t flags;
  uint32_t passes;
  uint32_t dm_min;
  uint32_t dm_max;
  uint64_t first;
  uint64_t last;
  std::vector<uint32_t> triggers;
  // Epoch of the cluster, counted as the model counts starts
  uint64_t epoch_count = 0;

  void checkpoint(StateFile& file) {
    transfer_all(file, beam, peak, dm, width, snr, members, flags, passes, dm_min, dm_max, first,
                 last, triggers, epoch_count);
  }
};

struct Trigger {
  uint32_t beam;
  uint64_t peak;
  uint32_t dm;
  uint32_t width;
  uint32_t snr;
  uint32_t flags;
  uint32_t slot;
  uint64_t span_start;
  uint32_t span_len;
  uint64_t raised_end;
};

// Completion status of a cut-out
enum CutStatus : uint32_t { kCutComplete = 0, kCutIncomplete = 1, kCutTimedOut = 2 };

struct Cutout {
  uint32_t beam;
  uint64_t peak;
  uint32_t slot;
  uint64_t span_start;
  uint32_t span_len;
  uint32_t samples;
  uint64_t epoch;
  uint32_t trigger;
  uint32_t status = kCutComplete;
  // Samples of the span from this one on are written as zeros
  uint32_t zero_from = UINT32_MAX;
};

// Wait counter of the cut-out DMA while its span is not yet durable
class CutWait {
 public:
  explicit CutWait(uint64_t limit) : limit_(limit) {}

  void restart() { count_ = 0; }
  uint64_t count() const { return count_; }

  // Count one cycle, true when the count reaches the limit
  bool step(bool waiting, bool durable_moved) {
    if (durable_moved || !waiting) {
      count_ = 0;
      return false;
    }
    return ++count_ == limit_;
  }

 private:
  uint64_t limit_;
  uint64_t count_ = 0;
};

// Records and events of the model, queue-full drops excepted
struct Counts {
  uint64_t blocks = 0;
  uint64_t detections = 0;
  uint64_t candidates = 0;
  uint64_t triggers = 0;
  uint64_t cand_drop_rate = 0;
  uint64_t trig_drop_rate = 0;
  uint64_t evict = 0;
  uint64_t late_drop = 0;
  uint64_t refused_time = 0;
  uint64_t refused_slot = 0;
  uint64_t admitted = 0;
  uint64_t truncated = 0;
  uint64_t evaluations = 0;
  uint64_t cut_incomplete = 0;
  uint64_t cut_timeout = 0;
};

// Row-statistics state of one beam, pass and row group
enum class GroupState : uint8_t { empty, warm, valid };

// Noise figures of the boxcar S/N before the clamp
struct WidthStats {
  uint64_t count = 0;
  double sum = 0;
  double sum2 = 0;

  double sigma() const;
};

class Model {
 public:
  explicit Model(const Dims& dims);

  const Tables& tables() const { return tables_; }
  const Dims& dims() const { return dims_; }
  BankTable& banks() { return banks_; }
  // A new slot count starts the slot pointer again at slot 0
  void set_mem(const MemCfg& mem) {
    if (mem.cutout_slots != mem_.cutout_slots) slot_pointer_ = 0;
    mem_ = mem;
  }
  const MemCfg& mem() const { return mem_; }
  void set_release(uint32_t release) { release_ = release & 0xFF; }
  uint32_t fill() const { return fill_; }
  // Slot of the next admission, kept like CUTOUT_FILL across a search reset
  void set_slot_pointer(uint32_t slot) { slot_pointer_ = slot & 0xFF; }
  uint32_t slot_pointer() const { return slot_pointer_; }
  // Every call starts a new epoch, also at an unchanged first sample
  void set_epoch(uint32_t beam, uint64_t epoch) {
    beams_[beam].epoch = epoch;
    ++beams_[beam].epoch_count;
  }
  void collect_noise_from(uint64_t time) {
    collect_noise_ = true;
    noise_from_ = time;
  }

  void process(const RowBlock& block);

  // Results
  const Counts& counts() const { return counts_; }
  const std::vector<Detection>& detections() const { return detections_; }
  const std::vector<Candidate>& candidates(uint32_t beam) const { return beams_[beam].candidates; }
  const std::vector<Trigger>& triggers(uint32_t beam) const { return beams_[beam].triggers; }
  const std::vector<Cutout>& cutouts() const { return cutouts_; }
  const std::array<WidthStats, kWidths>& noise() const { return noise_; }
  std::array<uint64_t, kWidths> candidates_per_width() const;

  // Trial state
  int32_t stat_mean(uint32_t beam, uint32_t u) const { return beams_[beam].mean[u]; }
  uint32_t stat_scale(uint32_t beam, uint32_t u) const { return beams_[beam].scale[u]; }
  uint32_t stat_hold(uint32_t beam, uint32_t u) const { return beams_[beam].hold[u]; }
  GroupState group_state(uint32_t beam, uint32_t group) const { return beams_[beam].group_state[group]; }

  // Plane image, slot of the block that last wrote it
  uint64_t plane_addr(uint32_t beam, uint32_t slot, uint32_t u) const;
  const std::array<uint8_t, kBlock>& plane_slot(uint32_t beam, uint32_t slot, uint32_t u) const;
  int64_t plane_block(uint32_t beam, uint32_t slot, uint32_t u) const;

  // Cut-outs cut short: a span not durable for CUT_WAIT_CYCLES, or an epoch change after admission
  void cutout_timed_out(size_t index, uint64_t read_end);
  void cutout_epoch_changed(size_t index, uint64_t read_end);

  // Cut-out span and cost of a peak
  static void span_of(const Dims& dims, uint64_t peak, uint32_t dm, uint32_t width, uint64_t& first,
                      uint32_t& len);
  uint64_t span_cost(uint32_t len) const;
  uint32_t slot_samples() const;

  // Watermark after a block key
  static uint64_t watermark(uint64_t end, uint32_t pass);

  // The dimensions and tables come from the constructor
  void checkpoint(StateFile& file) {
    transfer_all(file, banks_, mem_, release_, fill_, slot_pointer_, beams_, detections_, cutouts_,
                 counts_, collect_noise_, noise_from_, noise_);
  }

 private:
  struct Peak {
    uint64_t time = 0;
    uint32_t dm = 0;
    uint32_t width = 0;
    uint32_t snr = 0;
    bool trig = false;
  };

  struct Entry {
    bool valid = false;
    bool closed = false;
    bool window = false;
    bool triggered = false;
    uint64_t first = 0;
    uint64_t last = 0;
    Peak peak;
    uint32_t dm_min = 0;
    uint32_t dm_max = 0;
    uint32_t x_min = 0;
    uint32_t x_max = 0;
    uint32_t members = 0;
    uint32_t passes = 0;
    std::vector<uint32_t> triggers;
    // Epochs the beam had begun when the cluster started
    uint64_t epoch_count = 0;

    void checkpoint(StateFile& file) {
      transfer_all(file, valid, closed, window, triggered, first, last, peak, dm_min, dm_max, x_min,
                   x_max, members, passes, triggers, epoch_count);
    }
  };

  struct RateWindow {
    bool open = false;
    uint64_t start = 0;
    uint32_t count = 0;
  };

  struct BeamState {
    std::vector<int32_t> mean;
    std::vector<uint32_t> scale;
    std::vector<uint8_t> hold;
    std::vector<GroupState> group_state;
    std::vector<uint8_t> warm_count;
    std::array<int64_t, kPasses> epoch_block{};
    std::vector<std::array<uint8_t, kBlock>> plane;
    std::vector<int64_t> plane_block;
    std::array<std::vector<int64_t>, kPasses> processed;

    std::array<Entry, kClusterEntries> table;
    bool floor_valid = false;
    uint64_t floor = 0;
    bool key_valid = false;
    uint64_t key_end = 0;
    uint32_t key_pass = 0;
    RateWindow cand_window;
    RateWindow trig_window;
    bool finish_valid = false;
    uint64_t finish = 0;
    uint64_t epoch = 0;
    // Epochs started so far
    uint64_t epoch_count = 0;

    std::vector<Candidate> candidates;
    std::vector<Trigger> triggers;

    void checkpoint(StateFile& file) {
      transfer_all(file, mean, scale, hold, group_state, warm_count, epoch_block, plane, plane_block,
                   processed, table, floor_valid, floor, key_valid, key_end, key_pass, cand_window,
                   trig_window, finish_valid, finish, epoch, epoch_count, candidates, triggers);
    }
  };

  // Block context seen by clustering and the queues
  struct Context {
    uint32_t beam;
    uint64_t end;
    CfgSet cfg;
  };

  void trial(const RowBlock& block, std::vector<Detection>& found);
  bool group_gapped(const RowBlock& block, uint32_t group) const {
    size_t index = group - first_row(dims_, block.pass) / kGroupRows;
    return index < block.gapped.size() && block.gapped[index];
  }
  void cluster_detection(const Context& ctx, const Detection& det);
  void cluster_block_end(const Context& ctx, uint32_t pass);
  void flush(const Context& ctx);
  void raise_owed(const Context& ctx, bool closed_only_rule, uint64_t mark);
  void raise_trigger(const Context& ctx, Entry& entry);
  void release(const Context& ctx, Entry& entry, bool evicted);
  void release_closed(const Context& ctx);
  int oldest_entry(const BeamState& state) const;
  bool rate_pass(RateWindow& window, uint64_t time, uint32_t limit, uint32_t length);
  static bool better(const Peak& a, const Peak& b);

  Dims dims_;
  Tables tables_;
  BankTable banks_;
  MemCfg mem_;
  uint32_t release_ = 0;
  uint32_t fill_ = 0;
  uint32_t slot_pointer_ = 0;
  std::vector<BeamState> beams_;
  std::vector<Detection> detections_;
  std::vector<Cutout> cutouts_;
  Counts counts_;
  bool collect_noise_ = false;
  uint64_t noise_from_ = 0;
  std::array<WidthStats, kWidths> noise_{};
};

}  // namespace mfrb::be

#endif
