// FDMT subsystem testbench

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <fstream>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <type_traits>
#include <vector>

#include "Vmfrb_fdmt_tb.h"
#include "axi_mem.h"
#include "fdmt_model.h"
#include "fdmt_tables.h"
#include "verilated.h"

namespace {

using namespace mfrb::fdmt;

// Configuration of the build, small unless the run script says otherwise
#ifndef MFRB_TB_CONFIG
#define MFRB_TB_CONFIG "small"
#endif
#ifndef MFRB_TB_BEAMS
#define MFRB_TB_BEAMS 4
#endif

// Sizes of mfrb_pkg and the configuration
constexpr uint32_t kBeams = MFRB_TB_BEAMS;
constexpr uint32_t kBanks = 4;
constexpr uint32_t kSeqBits = 48;
constexpr uint64_t kSeqMask = (uint64_t{1} << kSeqBits) - 1;
constexpr uint32_t kHistDepth = 16384;
constexpr uint32_t kDecDepth = 1024;
constexpr uint32_t kRowBits = 16;
constexpr uint32_t kOffContexts = 4;

// Reset values of the memory registers, in 4 KiB pages
constexpr uint64_t kHistBase = 0x00000;
constexpr uint64_t kP1Base = 0x20000;
constexpr uint64_t kP2Base = 0x22000;
constexpr uint64_t kFdmtBase = 0x24000;

constexpr uint64_t kWatchdogCycles = 200000;
constexpr uint64_t kPeriodCycles = 38400;
constexpr uint64_t kPeriodLimit = 30720;
constexpr double kTrafficLimit = 24.0;
constexpr uint32_t kStages = 3;
const char* const kStageNames[kStages] = {"reader", "on-chip", "off-chip"};

template <std::size_t N>
void put_bits(VlWide<N>& wide, uint32_t lsb, uint32_t width, uint64_t value) {
  while (width > 0) {
    const uint32_t word = lsb / 32;
    const uint32_t offset = lsb % 32;
    const uint32_t count = std::min<uint32_t>(width, 32 - offset);
    const uint32_t mask = (count == 32 ? 0xFFFFFFFFu : ((1u << count) - 1)) << offset;
    wide[word] = (wide[word] & ~mask) | ((static_cast<uint32_t>(value) << offset) & mask);
    value = count == 64 ? 0 : value >> count;
    lsb += count;
    width -= count;
  }
}

template <std::size_t N>
uint64_t get_bits(const VlWide<N>& wide, uint32_t lsb, uint32_t width) {
  uint64_t value = 0;
  uint32_t done = 0;
  while (done < width) {
    const uint32_t word = lsb / 32;
    const uint32_t offset = lsb % 32;
    const uint32_t count = std::min<uint32_t>(width - done, 32 - offset);
    const uint64_t chunk = (wide[word] >> offset) & (count == 32 ? 0xFFFFFFFFu : ((1u << count) - 1));
    value |= chunk << done;
    done += count;
    lsb += count;
  }
  return value;
}

template <typename T>
void put_bits(T& scalar, uint32_t lsb, uint32_t width, uint64_t value) {
  static_assert(std::is_integral<T>::value, "scalar port expected");
  const uint64_t mask = (width >= 64 ? ~uint64_t{0} : ((uint64_t{1} << width) - 1)) << lsb;
  scalar = static_cast<T>((uint64_t(scalar) & ~mask) | ((value << lsb) & mask));
}

template <typename T>
uint64_t get_bits(const T& scalar, uint32_t lsb, uint32_t width) {
  static_assert(std::is_integral<T>::value, "scalar port expected");
  const uint64_t mask = width >= 64 ? ~uint64_t{0} : ((uint64_t{1} << width) - 1);
  return (uint64_t(scalar) >> lsb) & mask;
}

uint64_t mix(uint64_t value) {
  value ^= value >> 33;
  value *= 0xff51afd7ed558ccdULL;
  value ^= value >> 33;
  value *= 0xc4ceb9fe1a85ec53ULL;
  value ^= value >> 33;
  return value;
}

uint32_t ring_depth(uint32_t pass) { return pass == 0 ? kHistDepth : kDecDepth; }

// Reduce a pass-p position as the design holds it, modulo 2^(48-p). The bench
// keeps positions without wrapping.
uint64_t pos_mask(uint32_t pass) { return kSeqMask >> pass; }

// Find the block number that places a block in the FDMT rings. A block after
// the sequence wrap counts on from 2^(43-p) while its run of blocks began before it.
uint64_t ring_index(uint32_t pass, uint64_t start, uint64_t since_first) {
  const uint64_t range = (pos_mask(pass) + 1) / kBlock;
  const uint64_t index = start / kBlock;
  const uint64_t first = index - since_first;
  return index % range + (index / range != first / range ? range : 0);
}

uint64_t ring_base(uint32_t pass) {
  const uint64_t pages[kPasses] = {kHistBase, kP1Base, kP2Base};
  return pages[pass] * kPageBytes;
}

// One expected block of one beam and pass
struct Block {
  uint32_t beam = 0;
  uint32_t pass = 0;
  uint64_t start = 0;
  bool first = false;
  uint32_t bank = 0;
  uint64_t since_first = 0;
  BlockResult result;
  bool started = false;
  uint32_t generation = 0;
  uint64_t start_cycle = 0;
  uint64_t done_cycle = 0;
  uint32_t rows_taken = 0;
  uint32_t write_beats = 0;
  uint32_t read_beats = 0;
  uint32_t read_repeats = 0;
  std::set<uint64_t> reads;
};

// Ring positions and scheduling of one beam and pass
struct Lane {
  uint64_t epoch = 0;
  uint64_t durable = 0;
  uint64_t valid_from = 0;
  uint64_t next_block = 0;
  bool first_pending = true;
  uint64_t first_index = 0;
  std::deque<Block> pending;
  uint64_t done = 0;
  uint64_t skipped = 0;
};

struct Beam {
  bool started = false;
  uint64_t epoch = 0;
  uint64_t written = 0;
  uint64_t end = 0;
  uint32_t generation = 0;

  // Key of the last block whose rows left, and whether that block is still open
  bool have_key = false;
  uint64_t key_end = 0;
  uint32_t key_pass = 0;
  uint32_t key_generation = 0;
  bool rows_open = false;
  uint32_t last_row = 0;
};

// One block seen entering and leaving a stage
struct StageVisit {
  uint32_t beam;
  uint32_t pass;
  uint64_t start;
  uint64_t enter;
  uint64_t leave;
};

struct Stage {
  std::deque<StageVisit> inside;
  std::vector<StageVisit> visits;
  uint64_t busy = 0;
};

struct BankEntry {
  bool valid = false;
  uint64_t eff = 0;
  uint32_t pass_en = 0;
};

struct BlockTiming {
  uint32_t beam;
  uint32_t pass;
  uint64_t start;
  uint64_t start_cycle;
  uint64_t done_cycle;
  uint32_t read_beats;
  uint32_t write_beats;
};

class Bench {
 public:
  Bench(const std::string& test, uint64_t seed, int argc, char** argv);
  // Run the final blocks, so checkers report and coverage is written
  ~Bench() { top_->final(); }
  int run();
  void take_stage(uint32_t stage, bool leave, uint32_t beam, uint32_t pass, uint64_t start);

 private:
  // Clocking and checks
  void clock();
  void sample();
  void drive();
  void fail(const std::string& message);
  void apply_reset(uint32_t cycles);
  void hold_step();

  // Ring writer and control stand-ins
  int8_t sample_value(uint32_t beam, uint32_t pass, uint64_t t) const;
  int8_t channel_value(uint32_t beam, uint32_t pass, uint64_t t, uint32_t c) const;
  void start_beam(uint32_t beam, uint64_t epoch);
  void write_to(uint32_t beam, uint64_t target);
  uint64_t write_limit(uint32_t beam) const;
  void writer_step();
  void schedule(uint32_t beam, uint32_t pass);
  bool pass_enabled(uint32_t pass, uint64_t start, uint32_t& bank) const;
  void commit(uint32_t bank, uint64_t eff, uint32_t pass_en);

  // Monitors
  void take_row();
  void check_order(const Block& block, uint32_t k, uint32_t row_index, bool last);
  void write_stages();
  void take_block_strobe(bool done);
  void take_ring_beat(uint64_t addr, bool write);
  void check_done(Block& block);
  Lane& lane(uint32_t beam, uint32_t pass) { return lanes_[beam * kPasses + pass]; }
  bool all_done() const;
  bool run_until_done(uint64_t limit);
  void run_cycles(uint64_t cycles);
  int finish();
  void report_blocks();
  void dump_pass0();
  bool beam_done(uint32_t beam) const;
  void run_until_beam_done(uint32_t beam, uint64_t limit);
  void report_coverage();

  // Tests
  int test_basic();
  int test_stream();
  int test_passes();
  int test_restart();
  int test_overrun();
  int test_throughput();
  int test_order();
  int test_full_rows();
  int test_load();
  int test_write_hold();
  int test_wrap();

  std::string test_;
  uint64_t seed_;
  std::string out_dir_ = "build/fdmt_verif";
  std::vector<std::string> args_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vmfrb_fdmt_tb> top_;
  std::unique_ptr<AxiMem> mem_;
  Tables tables_;
  Model model_;
  std::mt19937_64 rng_;

  uint64_t cycle_ = 0;
  uint64_t last_progress_ = 0;
  uint64_t cycle_limit_ = 40000000;
  uint32_t failures_ = 0;
  bool stalled_ = false;
  bool in_reset_ = false;
  AxiReq req_{};
  AxiRsp rsp_{};

  Beam beams_[kBeams];
  Lane lanes_[kBeams * kPasses];
  BankEntry banks_[kBanks];
  bool commit_valid_ = false;
  uint32_t commit_bank_ = 0;
  uint32_t commit_pass_en_ = 0;
  std::deque<std::pair<uint32_t, uint32_t>> commit_queue_;

  // Writer pacing
  uint32_t write_percent_ = 30;
  uint32_t write_step_max_ = 40;
  uint64_t lead_blocks_ = 12;

  // Write responses held for hold_cycles_ at the end of every hold_period_ cycles
  uint64_t hold_period_ = 0;
  uint64_t hold_cycles_ = 0;
  uint64_t hold_windows_ = 0;
  uint64_t hold_full_cycles_ = 0;
  uint64_t hold_full_windows_ = 0;
  bool holding_ = false;
  bool hold_full_seen_ = false;

  // Row back-pressure
  uint32_t ready_percent_ = 70;
  bool row_ready_ = false;
  bool row_held_ = false;
  std::vector<uint32_t> held_row_;

  // Figures
  uint64_t rows_taken_ = 0;
  uint64_t blocks_done_ = 0;
  uint64_t busy_cycles_ = 0;
  uint64_t fdmt_read_bursts_ = 0;
  uint64_t fdmt_read_beats_ = 0;
  uint64_t client_read_beats_ = 0;
  uint64_t input_read_beats_[kPasses] = {};
  uint64_t other_read_beats_ = 0;
  uint64_t axi_write_beats_ = 0;
  uint64_t client_write_beats_ = 0;
  uint64_t write_dones_ = 0;
  uint64_t write_marks_ = 0;
  uint64_t steady_blocks_[kPasses] = {};
  uint64_t steady_read_beats_[kPasses] = {};
  uint64_t steady_write_beats_[kPasses] = {};
  uint64_t oldest_faults_ = 0;
  uint64_t grace_until_ = 0;
  uint64_t seq_ahead_cycles_ = 0;
  uint64_t seq_ahead_run_ = 0;
  uint64_t seq_ahead_longest_ = 0;

  // Cases reached
  uint64_t first_blocks_ = 0;
  uint64_t first_with_overlap_ = 0;
  uint64_t epoch_inside_block_ = 0;
  uint64_t below_valid_from_ = 0;
  uint64_t input_wraps_ = 0;
  uint64_t saturated_codes_ = 0;
  uint64_t wide_code_blocks_ = 0;
  uint64_t deepest_since_first_ = 0;
  uint64_t deepest_by_pass_[kPasses] = {};
  uint64_t three_slot_rows_[kPasses] = {};
  uint64_t three_slot_lag_[kPasses] = {};
  uint64_t three_slot_blocks_[kPasses] = {};
  uint32_t wrap_passes_ = 0;
  std::vector<BlockTiming> timings_;

  // Block order and stage occupancy
  bool full_scale_ = false;
  uint64_t order_faults_ = 0;
  uint64_t order_blocks_ = 0;
  uint64_t order_epoch_steps_ = 0;
  uint64_t order_later_firsts_ = 0;
  Stage stages_[kStages];

  // Pass-0 dump of beam 0
  bool dump_ = false;
  std::vector<int8_t> dump_input_;
  std::vector<int16_t> dump_rows_;
  uint64_t dump_first_ = 0;
  uint32_t dump_blocks_ = 0;
};

Bench::Bench(const std::string& test, uint64_t seed, int argc, char** argv)
    : test_(test),
      seed_(seed),
      context_(new VerilatedContext),
      tables_(Tables::named(MFRB_TB_CONFIG)),
      model_(tables_, kBeams),
      rng_(seed * 0x9E3779B97F4A7C15ULL + 7) {
  context_->commandArgs(argc, argv);
  context_->fatalOnError(false);
  top_.reset(new Vmfrb_fdmt_tb(context_.get()));
  AxiMemConfig config;
  config.read_latency_min = 80;
  config.read_latency_max = 160;
  config.write_stall_percent = 20;
  config.seed = seed;
  mem_.reset(new AxiMem(config));

  // Ring rows that span three tile slots, and the tile lag a block needs to read all of them
  for (uint32_t p = 0; p < kPasses; ++p) {
    const Pass& pass = tables_.pass(p);
    for (uint32_t i = pass.onchip_last + 1; i < pass.iter.size(); ++i)
      for (const HighRow& row : pass.iter[i].high)
        if (row.slot_last >= row.slot_first + 2) {
          ++three_slot_rows_[p];
          three_slot_lag_[p] = std::max<uint64_t>(three_slot_lag_[p], row.slot_last);
        }
    if (!three_slot_rows_[p]) three_slot_lag_[p] = ~uint64_t{0};
  }

  for (int index = 1; index < argc; ++index) {
    const std::string arg = argv[index];
    if (arg.rfind("+cycles=", 0) == 0) cycle_limit_ = std::strtoull(arg.c_str() + 8, nullptr, 0);
    if (arg.rfind("+out=", 0) == 0) out_dir_ = arg.substr(5);
    args_.push_back(arg);
  }
}

void Bench::fail(const std::string& message) {
  if (failures_ < 20)
    std::printf("  error at cycle %llu: %s\n", static_cast<unsigned long long>(cycle_), message.c_str());
  ++failures_;
}

// Noise near the normalized level, with bright and full-scale stretches
int8_t Bench::channel_value(uint32_t beam, uint32_t pass, uint64_t t, uint32_t c) const {
  // Drive every channel to one rail in one stretch of eight, which saturates codes of the full table
  if (full_scale_ && (t >> 5) % 8 == 5) return ((t >> 8) & 1) ? int8_t(127) : int8_t(-128);

  const uint64_t key = (seed_ << 40) ^ (uint64_t{beams_[beam].generation} << 36) ^
                       (uint64_t{beam} << 32) ^ (uint64_t{pass} << 30);
  const uint32_t mode = mix(key ^ (t >> 5) ^ 0x5bd1e995) % 100;
  const uint64_t h = mix(key ^ (t << 7) ^ c);
  if (mode < 82) {
    const double u1 = ((h & 0xFFFFFFFF) + 0.5) / 4294967296.0;
    const double u2 = ((h >> 32) + 0.5) / 4294967296.0;
    const double g = std::sqrt(-2.0 * std::log(u1)) * std::cos(6.283185307179586 * u2) * kNormSigma;
    return static_cast<int8_t>(std::max(-128.0, std::min(127.0, std::nearbyint(g))));
  }
  if (mode < 90) return static_cast<int8_t>(h & 0xFF);
  if (mode < 95) return (h % 8 == 0) ? int8_t(-128) : int8_t(127);
  return (h % 8 == 0) ? int8_t(127) : int8_t(-128);
}

void Bench::start_beam(uint32_t beam, uint64_t epoch) {
  Beam& b = beams_[beam];
  b.started = true;
  b.epoch = epoch;
  b.written = epoch;
  ++b.generation;
  for (uint32_t p = 0; p < kPasses; ++p) {
    Lane& l = lane(beam, p);
    l.epoch = epoch >> p;
    l.durable = l.epoch;
    l.valid_from = l.epoch;
    l.next_block = l.epoch / kBlock;
    l.first_pending = true;
  }
  grace_until_ = cycle_ + 16;
  std::printf("  cycle %llu: beam %u starts at epoch %llu\n", static_cast<unsigned long long>(cycle_), beam,
              static_cast<unsigned long long>(epoch));
}

// Write full-rate samples up to target and publish the positions
void Bench::write_to(uint32_t beam, uint64_t target) {
  Beam& b = beams_[beam];
  const uint32_t channels = tables_.channels();
  for (uint32_t p = 0; p < kPasses; ++p) {
    Lane& l = lane(beam, p);
    const uint64_t from = std::max(l.durable, (target >> p) > ring_depth(p) ? (target >> p) - ring_depth(p) : 0);
    const uint64_t to = target >> p;
    for (uint64_t t = from; t < to; ++t) {
      const uint64_t addr = ring_base(p) + (uint64_t{beam} * ring_depth(p) + t % ring_depth(p)) * channels;
      for (uint32_t c = 0; c < channels; ++c) mem_->poke(addr + c, channel_value(beam, p, t, c));
    }
    if (to > l.durable) {
      l.durable = to;
      l.valid_from = std::max(l.epoch, to > ring_depth(p) ? to - ring_depth(p) : 0);
    }
    schedule(beam, p);
  }
  b.written = target;
}

// Keep the writer clear of every sample a pending block still needs
uint64_t Bench::write_limit(uint32_t beam) const {
  uint64_t limit = beams_[beam].end;
  for (uint32_t p = 0; p < kPasses; ++p) {
    const Lane& l = lanes_[beam * kPasses + p];
    uint64_t oldest = l.next_block * kBlock;
    if (!l.pending.empty()) oldest = l.pending.front().start;
    const uint64_t needed = oldest >= tables_.input_overlap() ? oldest - tables_.input_overlap() : 0;
    limit = std::min(limit, (needed + ring_depth(p) - 1) << p);
    limit = std::min(limit, (oldest + lead_blocks_ * kBlock) << p);
  }
  return limit;
}

void Bench::writer_step() {
  std::uniform_int_distribution<uint32_t> percent(0, 99);
  for (uint32_t beam = 0; beam < kBeams; ++beam) {
    Beam& b = beams_[beam];
    if (!b.started || b.written >= b.end) continue;
    if (percent(rng_) >= write_percent_) continue;
    const uint64_t step = 1 + rng_() % write_step_max_;
    const uint64_t target = std::min(b.written + step, write_limit(beam));
    if (target > b.written) write_to(beam, target);
  }
}

bool Bench::pass_enabled(uint32_t pass, uint64_t start, uint32_t& bank) const {
  const uint64_t sample = start << pass;
  int best = -1;
  int oldest = -1;
  for (uint32_t k = 0; k < kBanks; ++k) {
    if (!banks_[k].valid) continue;
    if (banks_[k].eff <= sample && (best < 0 || banks_[k].eff > banks_[best].eff)) best = int(k);
    if (oldest < 0 || banks_[k].eff < banks_[oldest].eff) oldest = int(k);
  }
  bank = uint32_t(best >= 0 ? best : oldest);
  return (banks_[bank].pass_en >> pass) & 1;
}

// Run the model on every block that has become durable
void Bench::schedule(uint32_t beam, uint32_t pass) {
  Lane& l = lane(beam, pass);
  const uint32_t channels = tables_.channels();
  const uint32_t overlap = tables_.input_overlap();
  while (l.durable >= (l.next_block + 1) * kBlock) {
    const uint64_t start = l.next_block * kBlock;
    Block block;
    block.beam = beam;
    block.pass = pass;
    block.start = start;
    ++l.next_block;
    if (!pass_enabled(pass, start, block.bank)) {
      l.first_pending = true;
      ++l.skipped;
      continue;
    }
    block.first = l.first_pending;
    block.generation = beams_[beam].generation;
    l.first_pending = false;
    if (block.first) l.first_index = start / kBlock;
    block.since_first = start / kBlock - l.first_index;

    std::vector<int8_t> input((overlap + kBlock) * channels, 0);
    bool zeroed = false;
    bool overlap_data = false;
    for (uint32_t k = 0; k < overlap + kBlock; ++k) {
      const int64_t t = int64_t(start) + k - overlap;
      if (t < int64_t(l.epoch)) continue;
      if (t < int64_t(l.valid_from)) {
        zeroed = true;
        continue;
      }
      if (k < overlap) overlap_data = true;
      for (uint32_t c = 0; c < channels; ++c) input[k * channels + c] = channel_value(beam, pass, t, c);
    }
    block.result = model_.run(beam, pass, start / kBlock, block.first, input);

    // Count the cases this block reaches
    if (block.first) ++first_blocks_;
    if (block.first && overlap_data) ++first_with_overlap_;
    if (block.first && l.epoch > start) ++epoch_inside_block_;
    if (zeroed) ++below_valid_from_;
    if ((start + kBlock - 1) / ring_depth(pass) != (start >= overlap ? start - overlap : 0) / ring_depth(pass))
      ++input_wraps_;
    if (!block.result.linear) ++wide_code_blocks_;
    for (const std::vector<uint8_t>& slot : block.result.slots)
      for (uint8_t code : slot) saturated_codes_ += (code & 0x7F) == 0x7F;
    deepest_since_first_ = std::max(deepest_since_first_, block.since_first);
    deepest_by_pass_[pass] = std::max(deepest_by_pass_[pass], block.since_first);
    if (block.since_first >= three_slot_lag_[pass]) ++three_slot_blocks_[pass];

    if (dump_ && beam == 0 && pass == 0) {
      if (dump_blocks_ == 0) dump_first_ = start;
      if (start == dump_first_ + uint64_t{dump_blocks_} * kBlock) {
        dump_input_.insert(dump_input_.end(), input.begin() + overlap * channels, input.end());
        ++dump_blocks_;
      }
    }
    l.pending.push_back(std::move(block));
  }
}

void Bench::commit(uint32_t bank, uint64_t eff, uint32_t pass_en) {
  banks_[bank].valid = true;
  banks_[bank].eff = eff;
  banks_[bank].pass_en = pass_en;
  commit_queue_.emplace_back(bank, pass_en);
  std::printf("  cycle %llu: bank %u committed, passes 0/1/2 enabled %u/%u/%u from sample %llu\n",
              static_cast<unsigned long long>(cycle_), bank, pass_en & 1, (pass_en >> 1) & 1,
              (pass_en >> 2) & 1, static_cast<unsigned long long>(eff));
}

void Bench::drive() {
  Vmfrb_fdmt_tb& t = *top_;

  // One commit pulse a cycle, with its bank entry in the same cycle
  if (!commit_valid_ && !commit_queue_.empty() && !in_reset_) {
    commit_valid_ = true;
    commit_bank_ = commit_queue_.front().first;
    commit_pass_en_ = commit_queue_.front().second;
    commit_queue_.pop_front();
  }
  std::vector<BankEntry> shown(banks_, banks_ + kBanks);
  for (const auto& queued : commit_queue_) shown[queued.first].valid = false;
  t.tb_halt = 0;
  t.tb_clear = 0;
  t.tb_commit_valid = commit_valid_;
  t.tb_commit_bank = commit_bank_;
  t.tb_commit_pass_en = commit_pass_en_;

  // Bank table, ranks ordered by effective sample
  uint32_t valid = 0;
  uint32_t ranks = 0;
  for (uint32_t k = 0; k < kBanks; ++k) {
    uint32_t rank = 0;
    for (uint32_t other = 0; other < kBanks; ++other)
      if (shown[other].valid && shown[k].valid && shown[other].eff < shown[k].eff) ++rank;
    if (shown[k].valid) valid |= 1u << k;
    ranks |= rank << (2 * k);
    put_bits(t.tb_bank_eff, k * kSeqBits, kSeqBits, shown[k].valid ? shown[k].eff & kSeqMask : 0);
  }
  t.tb_bank_valid = valid;
  t.tb_bank_rank = ranks;
  t.tb_hist_base = kHistBase;
  t.tb_p1_base = kP1Base;
  t.tb_p2_base = kP2Base;
  t.tb_fdmt_base = kFdmtBase;

  // Ring positions
  for (uint32_t beam = 0; beam < kBeams; ++beam) {
    for (uint32_t p = 0; p < kPasses; ++p) {
      const uint32_t index = beam * kPasses + p;
      const Lane& l = lane(beam, p);
      put_bits(t.tb_ring_started, index, 1, beams_[beam].started);
      put_bits(t.tb_ring_generation, index, 1, beams_[beam].generation & 1);
      put_bits(t.tb_ring_epoch, index * kSeqBits, kSeqBits, l.epoch & pos_mask(p));
      put_bits(t.tb_ring_durable, index * kSeqBits, kSeqBits, l.durable & pos_mask(p));
      put_bits(t.tb_ring_valid_from, index * kSeqBits, kSeqBits, l.valid_from & pos_mask(p));
    }
  }

  // Row back-pressure, in stretches
  if (rng_() % 64 == 0) ready_percent_ = (rng_() % 4 == 0) ? 5 : 60 + rng_() % 41;
  row_ready_ = !in_reset_ && (rng_() % 100) < ready_percent_;
  t.tb_row_ready = row_ready_;

  // AXI subordinate outputs
  t.m_axi_awready = rsp_.awready;
  t.m_axi_wready = rsp_.wready;
  t.m_axi_bvalid = rsp_.bvalid;
  t.m_axi_bid = rsp_.bid;
  t.m_axi_bresp = rsp_.bresp;
  t.m_axi_arready = rsp_.arready;
  t.m_axi_rvalid = rsp_.rvalid;
  t.m_axi_rid = rsp_.rid;
  t.m_axi_rresp = rsp_.rresp;
  t.m_axi_rlast = rsp_.rlast;
  for (uint32_t word = 0; word < 16; ++word) t.m_axi_rdata[word] = rsp_.rdata[word];
}

void Bench::take_row() {
  Vmfrb_fdmt_tb& t = *top_;
  const uint32_t beam = t.tb_row_beam;
  const uint32_t pass = t.tb_row_pass;
  const uint64_t start = t.tb_row_start;
  char where[96];
  std::snprintf(where, sizeof(where), "beam %u pass %u block %llu row %u", beam, pass,
                static_cast<unsigned long long>(start), uint32_t(t.tb_row_index));
  ++rows_taken_;
  last_progress_ = cycle_;
  if (beam >= kBeams || pass >= kPasses) {
    fail(std::string("row of an unknown lane: ") + where);
    return;
  }
  Lane& l = lane(beam, pass);
  if (l.pending.empty() || (l.pending.front().start & pos_mask(pass)) != start) {
    fail(std::string("row of an unexpected block: ") + where +
         (l.pending.empty() ? ", no block pending" : ", expected block " + std::to_string(l.pending.front().start)));
    return;
  }
  Block& block = l.pending.front();
  if (block.rows_taken >= block.result.rows.size()) {
    fail(std::string("row after the last row: ") + where);
    return;
  }
  const uint32_t k = block.rows_taken++;
  if (t.tb_row_first != block.first || t.tb_row_bank != block.bank)
    fail(std::string("row block fields: ") + where + " first " + std::to_string(t.tb_row_first) + " bank " +
         std::to_string(t.tb_row_bank) + ", expected first " + std::to_string(block.first) + " bank " +
         std::to_string(block.bank));
  if (t.tb_row_index != block.result.trial[k])
    fail(std::string("row index: ") + where + ", expected " + std::to_string(block.result.trial[k]));
  const bool last = k + 1 == block.result.rows.size();
  if (bool(t.tb_row_last) != last) fail(std::string("row last flag: ") + where);
  check_order(block, k, uint32_t(t.tb_row_index), bool(t.tb_row_last));
  uint32_t wrong = 0;
  for (uint32_t j = 0; j < kBlock; ++j) {
    const int16_t seen = static_cast<int16_t>(get_bits(t.tb_row_data, j * kRowBits, kRowBits));
    const int16_t expect = block.result.rows[k][j];
    if (seen != expect && wrong++ == 0)
      fail(std::string("row data: ") + where + " sample " + std::to_string(j) + " seen " + std::to_string(seen) +
           " expected " + std::to_string(expect));
    if (dump_ && beam == 0 && pass == 0) dump_rows_.push_back(seen);
  }
}

// Rows of one beam leave in increasing key (E, p), one block at a time, rows in order
void Bench::check_order(const Block& block, uint32_t k, uint32_t row_index, bool last) {
  Beam& b = beams_[block.beam];
  const uint64_t end = ((block.start + kBlock) << block.pass) - 1;
  char text[200];
  text[0] = 0;
  if (k == 0) {
    if (b.rows_open) {
      std::snprintf(text, sizeof(text), "order: beam %u pass %u block %llu begins before the last row of pass %u (E %llu)",
                    block.beam, block.pass, static_cast<unsigned long long>(block.start), b.key_pass,
                    static_cast<unsigned long long>(b.key_end));
    } else if (b.have_key) {
      const bool newer = end > b.key_end || (end == b.key_end && block.pass > b.key_pass);
      const bool new_epoch = block.first && block.generation != b.key_generation;
      if (!newer && new_epoch) ++order_epoch_steps_;
      if (!newer && !new_epoch)
        std::snprintf(text, sizeof(text), "order: beam %u pass %u block %llu has key (%llu, %u) after (%llu, %u)%s",
                      block.beam, block.pass, static_cast<unsigned long long>(block.start),
                      static_cast<unsigned long long>(end), block.pass, static_cast<unsigned long long>(b.key_end),
                      b.key_pass, block.first ? ", first set inside one epoch" : "");
      if (block.first && !new_epoch) ++order_later_firsts_;
    }
    ++order_blocks_;
    b.have_key = true;
    b.key_end = end;
    b.key_pass = block.pass;
    b.key_generation = block.generation;
  } else if (row_index <= b.last_row) {
    std::snprintf(text, sizeof(text), "order: beam %u pass %u block %llu row %u after row %u", block.beam, block.pass,
                  static_cast<unsigned long long>(block.start), row_index, b.last_row);
  }
  b.last_row = row_index;
  b.rows_open = !last;
  if (!text[0]) return;
  fail(text);
  ++order_faults_;
}

// A block enters or leaves the reader, the on-chip or the off-chip engine
void Bench::take_stage(uint32_t stage, bool leave, uint32_t beam, uint32_t pass, uint64_t start) {
  Stage& st = stages_[stage];
  if (!leave) {
    st.inside.push_back(StageVisit{beam, pass, start, cycle_, 0});
    return;
  }
  for (auto it = st.inside.begin(); it != st.inside.end(); ++it) {
    if (it->beam == beam && it->pass == pass && it->start == start) {
      it->leave = cycle_;
      st.visits.push_back(*it);
      st.inside.erase(it);
      return;
    }
  }
  char text[160];
  std::snprintf(text, sizeof(text), "%s stage: beam %u pass %u block %llu leaves without entering", kStageNames[stage],
                beam, pass, static_cast<unsigned long long>(start));
  fail(text);
}

void Bench::write_stages() {
  const std::string path = out_dir_ + "/" + test_ + "_" + std::to_string(seed_) + "_stages.txt";
  std::ofstream out(path);
  out << "stage beam pass start enter leave\n";
  for (uint32_t k = 0; k < kStages; ++k)
    for (const StageVisit& v : stages_[k].visits)
      out << kStageNames[k] << " " << v.beam << " " << v.pass << " " << v.start << " " << v.enter << " " << v.leave
          << "\n";
  std::printf("  stage visits written to %s\n", path.c_str());
}

void Bench::take_block_strobe(bool done) {
  Vmfrb_fdmt_tb& t = *top_;
  const uint32_t beam = t.tb_block_beam;
  const uint32_t pass = t.tb_block_pass;
  const uint64_t start = t.tb_block_seq;
  last_progress_ = cycle_;
  char where[80];
  std::snprintf(where, sizeof(where), "beam %u pass %u block %llu", beam, pass, static_cast<unsigned long long>(start));
  if (beam >= kBeams || pass >= kPasses) {
    fail(std::string("block strobe of an unknown lane: ") + where);
    return;
  }
  Lane& l = lane(beam, pass);
  Block* block = nullptr;
  for (Block& b : l.pending) {
    if ((b.start & pos_mask(pass)) == start) {
      block = &b;
      break;
    }
  }
  if (!block) {
    fail(std::string(done ? "done" : "start") + " strobe of an unexpected block: " + where);
    return;
  }
  if (t.tb_block_first != block->first || t.tb_block_bank != block->bank)
    fail(std::string("block strobe fields: ") + where);
  if (!done) {
    if (block->started) fail(std::string("second start strobe: ") + where);
    if (&l.pending.front() != block) fail(std::string("block started out of order: ") + where);
    for (const Block& other : l.pending)
      if (&other != block && other.started) fail(std::string("block started while another of its lane runs: ") + where);
    block->started = true;
    block->start_cycle = cycle_;
    return;
  }
  if (!block->started) fail(std::string("done strobe without start: ") + where);
  if (&l.pending.front() != block) fail(std::string("block done out of order: ") + where);
  block->done_cycle = cycle_;
  check_done(*block);
  timings_.push_back(BlockTiming{beam, pass, start, block->start_cycle, cycle_, block->read_beats, block->write_beats});
  ++blocks_done_;
  ++l.done;
  if (&l.pending.front() == block) l.pending.pop_front();
}

// Check the rows, ring beats and ring bytes of a finished block
void Bench::check_done(Block& block) {
  const Pass& pass = tables_.pass(block.pass);
  char where[80];
  std::snprintf(where, sizeof(where), "beam %u pass %u block %llu", block.beam, block.pass,
                static_cast<unsigned long long>(block.start));
  if (block.rows_taken != block.result.rows.size())
    fail(std::string("done before the last row left: ") + where + ", " + std::to_string(block.rows_taken) + " of " +
         std::to_string(block.result.rows.size()) + " rows");

  // Compare every written slot with the model
  const uint64_t region = kFdmtBase * kPageBytes + uint64_t{block.beam} * tables_.ring_beam_bytes();
  uint32_t bad_slots = 0;
  for (uint32_t i = pass.onchip_last + 1; i < pass.iter.size(); ++i) {
    const Iteration& it = pass.iter[i];
    const uint64_t slot = ring_index(block.pass, block.start, block.since_first) % it.ring_depth;
    const uint64_t base = region + it.ring_base + slot * it.ring_slot_bytes;
    const std::vector<uint8_t>& expect = block.result.slots[i];
    for (uint32_t byte = 0; byte < it.ring_slot_bytes; ++byte) {
      const uint8_t seen = mem_->peek(base + byte);
      if (seen != expect[byte]) {
        if (bad_slots++ == 0) {
          char text[160];
          std::snprintf(text, sizeof(text), "ring byte: %s iteration %u slot %llu row %u sample %u seen 0x%02x expected 0x%02x",
                        where, i, static_cast<unsigned long long>(slot), byte / kTileBytes, byte % kTileBytes, seen,
                        expect[byte]);
          fail(text);
        }
        break;
      }
    }
  }

  // Count the ring beats against the formulation figures
  if (block.write_beats != pass.write_beats)
    fail(std::string("ring write beats: ") + where + " " + std::to_string(block.write_beats) + ", expected " +
         std::to_string(pass.write_beats));
  if (block.read_repeats) fail(std::string("ring beat read twice: ") + where);
  uint32_t deepest = 0;
  for (uint32_t i = pass.onchip_last + 1; i < pass.iter.size(); ++i)
    for (const HighRow& row : pass.iter[i].high) deepest = std::max(deepest, row.slot_last);
  if (block.since_first >= deepest) {
    if (block.read_beats != pass.read_beats)
      fail(std::string("ring read beats: ") + where + " " + std::to_string(block.read_beats) + ", expected " +
           std::to_string(pass.read_beats));
    ++steady_blocks_[block.pass];
    steady_read_beats_[block.pass] += block.read_beats;
    steady_write_beats_[block.pass] += block.write_beats;
  } else if (block.read_beats > pass.read_beats) {
    fail(std::string("ring read beats after a first block: ") + where + " " + std::to_string(block.read_beats));
  }
}

// Place a client-2 beat in its ring and block
void Bench::take_ring_beat(uint64_t addr, bool write) {
  const uint64_t byte = addr * kBeatBytes;
  const uint64_t region = kFdmtBase * kPageBytes;
  char text[160];
  if (byte < region || byte >= region + uint64_t{kBeams} * tables_.ring_beam_bytes()) {
    std::snprintf(text, sizeof(text), "client 2 %s outside the FDMT region at 0x%llx", write ? "write" : "read",
                  static_cast<unsigned long long>(byte));
    fail(text);
    return;
  }
  const uint32_t beam = uint32_t((byte - region) / tables_.ring_beam_bytes());
  const uint32_t offset = uint32_t((byte - region) % tables_.ring_beam_bytes());
  for (uint32_t p = 0; p < kPasses; ++p) {
    const Pass& pass = tables_.pass(p);
    for (uint32_t i = pass.onchip_last + 1; i < pass.iter.size(); ++i) {
      const Iteration& it = pass.iter[i];
      if (offset < it.ring_base || offset >= it.ring_base + it.ring_bytes) continue;
      const uint32_t slot = (offset - it.ring_base) / it.ring_slot_bytes;
      const uint32_t beat = ((offset - it.ring_base) % it.ring_slot_bytes) / kBeatBytes;
      Lane& l = lane(beam, p);
      Block* block = nullptr;
      for (Block& b : l.pending)
        if (b.started) {
          block = &b;
          break;
        }
      if (!block) {
        std::snprintf(text, sizeof(text), "ring %s of beam %u pass %u iteration %u slot %u outside any running block",
                      write ? "write" : "read", beam, p, i, slot);
        fail(text);
        return;
      }
      const uint64_t index = ring_index(p, block->start, block->since_first);
      if (write) {
        if (slot != index % it.ring_depth) {
          std::snprintf(text, sizeof(text), "ring write of block %llu to slot %u, expected slot %llu",
                        static_cast<unsigned long long>(block->start), slot,
                        static_cast<unsigned long long>(index % it.ring_depth));
          fail(text);
        }
        ++block->write_beats;
        return;
      }

      // A read must hit a tile lag of one of the two rows of its beat
      bool wanted = false;
      for (uint32_t r = 2 * beat; r < std::min<uint32_t>(2 * beat + 2, it.high.size()); ++r)
        for (uint32_t j = it.high[r].slot_first; j <= it.high[r].slot_last; ++j)
          if (j <= index && (index - j) % it.ring_depth == slot) wanted = true;
      if (!wanted) {
        std::snprintf(text, sizeof(text), "ring read of block %llu (beam %u pass %u) iteration %u slot %u beat %u needed by no row",
                      static_cast<unsigned long long>(block->start), beam, p, i, slot, beat);
        fail(text);
      }
      const uint64_t key = (uint64_t{i} << 32) | (uint64_t{slot} << 16) | beat;
      if (!block->reads.insert(key).second) ++block->read_repeats;
      ++block->read_beats;
      return;
    }
  }
  std::snprintf(text, sizeof(text), "client 2 %s in ring padding at offset %u of beam %u", write ? "write" : "read",
                offset, beam);
  fail(text);
}

void Bench::sample() {
  Vmfrb_fdmt_tb& t = *top_;
  t.clk = 0;
  t.eval();

  // Collect the manager outputs
  req_.awvalid = t.m_axi_awvalid;
  req_.awid = t.m_axi_awid;
  req_.awaddr = t.m_axi_awaddr;
  req_.awlen = t.m_axi_awlen;
  req_.awsize = t.m_axi_awsize;
  req_.awburst = t.m_axi_awburst;
  req_.wvalid = t.m_axi_wvalid;
  for (uint32_t word = 0; word < 16; ++word) req_.wdata[word] = t.m_axi_wdata[word];
  req_.wstrb = t.m_axi_wstrb;
  req_.wlast = t.m_axi_wlast;
  req_.bready = t.m_axi_bready;
  req_.arvalid = t.m_axi_arvalid;
  req_.arid = t.m_axi_arid;
  req_.araddr = t.m_axi_araddr;
  req_.arlen = t.m_axi_arlen;
  req_.arsize = t.m_axi_arsize;
  req_.arburst = t.m_axi_arburst;
  req_.rready = t.m_axi_rready;
  if (in_reset_) return;

  // Count read beats by region, and every write beat
  const uint64_t region = kFdmtBase * kPageBytes;
  if (req_.arvalid && rsp_.arready) {
    bool input = false;
    for (uint32_t p = 0; p < kPasses; ++p) {
      const uint64_t first = ring_base(p);
      if (req_.araddr >= first && req_.araddr < first + uint64_t{kBeams} * ring_depth(p) * tables_.channels()) {
        input_read_beats_[p] += req_.arlen + 1;
        input = true;
      }
    }
    if (req_.araddr >= region && req_.araddr < region + uint64_t{kBeams} * tables_.ring_beam_bytes()) {
      ++fdmt_read_bursts_;
      fdmt_read_beats_ += req_.arlen + 1;
    } else if (!input) {
      other_read_beats_ += req_.arlen + 1;
    }
  }
  if (req_.wvalid && rsp_.wready) ++axi_write_beats_;

  // Rows, with the payload held while not taken
  if (t.tb_row_valid) {
    std::vector<uint32_t> now(t.tb_row_data.data(), t.tb_row_data.data() + 16);
    now.push_back(uint32_t(t.tb_row_index));
    now.push_back(uint32_t(t.tb_row_start));
    now.push_back(uint32_t(t.tb_row_beam) | uint32_t(t.tb_row_pass) << 8 | uint32_t(t.tb_row_last) << 16);
    if (row_held_ && now != held_row_) fail("row payload changed while not taken");
    row_held_ = !row_ready_;
    held_row_ = now;
    if (row_ready_) take_row();
  } else if (row_held_) {
    fail("row valid dropped while not taken");
    row_held_ = false;
  }

  // Client 2 traffic
  if (t.tb_off_rd_fire) {
    for (uint32_t beat = 0; beat <= t.tb_off_rd_len; ++beat) take_ring_beat(t.tb_off_rd_addr + beat, false);
    client_read_beats_ += t.tb_off_rd_len + 1;
  }
  if (t.tb_off_wr_fire) {
    take_ring_beat(t.tb_off_wr_addr, true);
    ++client_write_beats_;
    if (t.tb_off_wr_mark) ++write_marks_;
  }
  if (t.tb_off_wr_done) ++write_dones_;
  if (t.tb_off_wr_err) fail("write completion with an error");

  // The oldest sample for bank retirement must not pass any pending block
  if (t.tb_fdmt_oldest_valid && cycle_ > grace_until_) {
    bool any = false;
    uint64_t bound = 0;
    for (uint32_t beam = 0; beam < kBeams; ++beam) {
      if (!beams_[beam].started) continue;
      for (uint32_t p = 0; p < kPasses; ++p) {
        const Lane& l = lane(beam, p);
        uint64_t next = l.next_block * kBlock;
        uint32_t bank = 0;
        if (!l.pending.empty()) next = l.pending.front().start;
        else if (!pass_enabled(p, next, bank)) continue;
        const uint64_t sample = std::max(next << p, beams_[beam].epoch);
        bound = any ? std::min(bound, sample) : sample;
        any = true;
      }
    }
    const uint64_t ahead = (t.tb_fdmt_oldest_seq - bound) & kSeqMask;
    if (any && ahead != 0 && ahead < (uint64_t{1} << (kSeqBits - 1))) {
      ++seq_ahead_cycles_;
      seq_ahead_longest_ = std::max(seq_ahead_longest_, ++seq_ahead_run_);
      if (seq_ahead_run_ == 1 && oldest_faults_++ < 3) {
        char text[160];
        std::snprintf(text, sizeof(text), "fdmt_ctrl_oldest_seq %llu passes the oldest pending sample %llu",
                      static_cast<unsigned long long>(t.tb_fdmt_oldest_seq), static_cast<unsigned long long>(bound));
        fail(text);
      }
    } else {
      seq_ahead_run_ = 0;
    }
  }

  if (t.tb_block_start) take_block_strobe(false);
  if (t.tb_block_done) take_block_strobe(true);
  if (!t.tb_fdmt_idle) ++busy_cycles_;

  // The reader must still ask for the oldest sample of its next block
  for (uint32_t beam = 0; beam < kBeams; ++beam) {
    for (uint32_t p = 0; p < kPasses; ++p) {
      const uint32_t index = beam * kPasses + p;
      const Lane& l = lane(beam, p);
      if (!get_bits(t.tb_oldest_valid, index, 1) || !beams_[beam].started) continue;
      const uint64_t oldest = get_bits(t.tb_oldest, index * kSeqBits, kSeqBits);
      uint64_t next = l.next_block * kBlock;
      for (const Block& b : l.pending)
        if (!b.started) {
          next = b.start;
          break;
        }
      const uint64_t bound = next >= tables_.input_overlap() ? next - tables_.input_overlap() : 0;
      if (((oldest - bound) & pos_mask(p)) < (pos_mask(p) + 1) / 2 && oldest != (bound & pos_mask(p)) &&
          next >= l.epoch + kBlock) {
        if (oldest_faults_++ == 0) {
          char text[160];
          std::snprintf(text, sizeof(text), "rd_rw_oldest of beam %u pass %u is %llu, above %llu", beam, p,
                        static_cast<unsigned long long>(oldest), static_cast<unsigned long long>(bound));
          fail(text);
        }
      }
    }
  }
}

// Open the write-response holds, and count how long every context stays in use
void Bench::hold_step() {
  const uint64_t phase = cycle_ % hold_period_;
  const bool hold = !in_reset_ && phase >= hold_period_ - hold_cycles_;
  if (hold && !holding_) {
    mem_->hold_write_responses(mem_->cycle(), mem_->cycle() + hold_period_ - phase);
    ++hold_windows_;
    hold_full_seen_ = false;
    std::printf("  cycle %llu: write responses held for %llu cycles, %zu blocks in the off-chip engine\n",
                static_cast<unsigned long long>(cycle_), static_cast<unsigned long long>(hold_cycles_),
                stages_[2].inside.size());
  }
  if (hold && stages_[2].inside.size() >= kOffContexts) {
    ++hold_full_cycles_;
    if (!hold_full_seen_) ++hold_full_windows_;
    hold_full_seen_ = true;
  }
  holding_ = hold;
}

void Bench::clock() {
  sample();
  if (hold_period_) hold_step();
  rsp_ = in_reset_ ? AxiRsp{} : mem_->step(req_);
  top_->clk = 1;
  top_->eval();
  ++cycle_;
  for (Stage& stage : stages_)
    if (!stage.inside.empty()) ++stage.busy;
  if (context_->gotError()) {
    fail("design assertion failed");
    context_->gotError(false);
  }
  commit_valid_ = false;
  if (!in_reset_) writer_step();
  drive();
  top_->eval();

  if (cycle_ - last_progress_ > kWatchdogCycles && !all_done()) {
    fail("watchdog: no row or block strobe for " + std::to_string(kWatchdogCycles) + " cycles");
    for (uint32_t beam = 0; beam < kBeams; ++beam)
      for (uint32_t p = 0; p < kPasses; ++p) {
        const Lane& l = lane(beam, p);
        if (!l.pending.empty())
          std::printf("  beam %u pass %u: %zu blocks pending, oldest %llu %s, durable %llu\n", beam, p,
                      l.pending.size(), static_cast<unsigned long long>(l.pending.front().start),
                      l.pending.front().started ? "started" : "not started",
                      static_cast<unsigned long long>(l.durable));
      }
    last_progress_ = cycle_;

    // Stop the run loops, because a stalled engine does not recover and the
    // test has failed already
    stalled_ = true;
  }
}

void Bench::apply_reset(uint32_t cycles) {
  top_->rst_n = 0;
  top_->eval();
  in_reset_ = true;
  mem_->reset();
  rsp_ = AxiRsp{};
  drive();
  for (uint32_t count = 0; count < cycles; ++count) clock();
  in_reset_ = false;
  top_->rst_n = 1;
  top_->eval();

  // Load bank 0 as the control does after a reset
  for (BankEntry& bank : banks_) bank = BankEntry{};
  commit_queue_.clear();
  commit(0, 0, 7);
  drive();
  top_->eval();
}

bool Bench::all_done() const {
  for (uint32_t beam = 0; beam < kBeams; ++beam) {
    if (beams_[beam].started && beams_[beam].written < beams_[beam].end) return false;
    for (uint32_t p = 0; p < kPasses; ++p)
      if (!lanes_[beam * kPasses + p].pending.empty()) return false;
  }
  return true;
}

bool Bench::beam_done(uint32_t beam) const {
  if (beams_[beam].written < beams_[beam].end) return false;
  for (uint32_t p = 0; p < kPasses; ++p)
    if (!lanes_[beam * kPasses + p].pending.empty()) return false;
  return true;
}

void Bench::run_until_beam_done(uint32_t beam, uint64_t limit) {
  const uint64_t stop = cycle_ + limit;
  while (!beam_done(beam) && cycle_ < stop && cycle_ < cycle_limit_ && failures_ < 20 && !stalled_) clock();
  if (!beam_done(beam)) fail("work of beam " + std::to_string(beam) + " left at the cycle limit");
}

bool Bench::run_until_done(uint64_t limit) {
  const uint64_t stop = cycle_ + limit;
  while (!all_done() && cycle_ < stop && cycle_ < cycle_limit_ && failures_ < 20 && !stalled_) {
    clock();
    if (cycle_ % 250000 == 0)
      std::printf("  cycle %llu: %llu blocks done, %llu rows taken\n", static_cast<unsigned long long>(cycle_),
                  static_cast<unsigned long long>(blocks_done_), static_cast<unsigned long long>(rows_taken_));
  }
  if (!all_done()) {
    fail("work left at the cycle limit");
    return false;
  }
  return true;
}

void Bench::run_cycles(uint64_t cycles) {
  for (uint64_t count = 0; count < cycles && failures_ < 20 && !stalled_; ++count) clock();
}

void Bench::report_blocks() {
  const std::string path = out_dir_ + "/" + test_ + "_" + std::to_string(seed_) + "_blocks.txt";
  std::ofstream out(path);
  out << "beam pass start start_cycle done_cycle busy read_beats write_beats\n";
  uint64_t busy_sum[kPasses] = {};
  uint64_t busy_max[kPasses] = {};
  uint64_t count[kPasses] = {};
  for (const BlockTiming& b : timings_) {
    const uint64_t busy = b.done_cycle - b.start_cycle;
    out << b.beam << " " << b.pass << " " << b.start << " " << b.start_cycle << " " << b.done_cycle << " " << busy
        << " " << b.read_beats << " " << b.write_beats << "\n";
    busy_sum[b.pass] += busy;
    busy_max[b.pass] = std::max(busy_max[b.pass], busy);
    ++count[b.pass];
  }
  for (uint32_t p = 0; p < kPasses; ++p) {
    if (!count[p]) continue;
    std::printf("  pass %u: %llu blocks, start to done mean %.0f max %llu cycles", p,
                static_cast<unsigned long long>(count[p]), double(busy_sum[p]) / count[p],
                static_cast<unsigned long long>(busy_max[p]));
    if (steady_blocks_[p])
      std::printf(", ring beats per block %.1f read %.1f write (%llu steady blocks)",
                  double(steady_read_beats_[p]) / steady_blocks_[p], double(steady_write_beats_[p]) / steady_blocks_[p],
                  static_cast<unsigned long long>(steady_blocks_[p]));
    std::printf("\n");
  }
  std::printf("  block timing written to %s\n", path.c_str());
}

void Bench::dump_pass0() {
  const std::string stem = out_dir_ + "/" + test_ + "_" + std::to_string(seed_);
  const uint32_t rows = tables_.delays();
  const uint32_t blocks = std::min<uint32_t>(dump_blocks_, uint32_t(dump_rows_.size() / (rows * kBlock)));
  std::ofstream input(stem + "_pass0_input.bin", std::ios::binary);
  input.write(reinterpret_cast<const char*>(dump_input_.data()), std::streamsize(blocks) * kBlock * tables_.channels());
  std::ofstream out(stem + "_pass0_rows.bin", std::ios::binary);
  out.write(reinterpret_cast<const char*>(dump_rows_.data()), std::streamsize(blocks) * rows * kBlock * sizeof(int16_t));
  std::printf("  pass-0 rows of beam 0 from sample %llu, %u blocks, written to %s_pass0_*.bin\n",
              static_cast<unsigned long long>(dump_first_), blocks, stem.c_str());
}

int Bench::finish() {
  // Drain and settle
  run_cycles(400);
  if (!top_->tb_fdmt_idle) fail("fdmt_ctrl_idle low at the end");
  if (mem_->protocol_errors()) fail("AXI protocol: " + mem_->first_error());
  if (client_write_beats_ && write_dones_ != write_marks_)
    fail("write completions " + std::to_string(write_dones_) + " for " + std::to_string(write_marks_) + " marks");
  for (uint32_t beam = 0; beam < kBeams; ++beam)
    for (uint32_t p = 0; p < kPasses; ++p)
      if (!lane(beam, p).pending.empty()) fail("blocks left over");

  report_blocks();
  write_stages();
  const double mean_burst = fdmt_read_bursts_ ? double(fdmt_read_beats_) / fdmt_read_bursts_ : 0.0;
  std::printf("  FDMT region: %llu read bursts, mean %.2f beats; client 2: %llu read and %llu write beats\n",
              static_cast<unsigned long long>(fdmt_read_bursts_), mean_burst,
              static_cast<unsigned long long>(client_read_beats_), static_cast<unsigned long long>(client_write_beats_));
  if (fdmt_read_beats_ != client_read_beats_) fail("AXI read beats of the FDMT region differ from client 2 requests");
  if (fdmt_read_bursts_ && mean_burst < 8.0) fail("mean FDMT read burst below 8 beats");
  if (dump_) dump_pass0();

  std::printf("  cases: %llu first blocks (%llu with overlap data, %llu with the epoch inside), %llu blocks below "
              "valid_from, %llu across an input-ring wrap, %llu with codes beyond the linear range, %llu saturated "
              "codes, up to %llu blocks since a first block\n",
              static_cast<unsigned long long>(first_blocks_), static_cast<unsigned long long>(first_with_overlap_),
              static_cast<unsigned long long>(epoch_inside_block_), static_cast<unsigned long long>(below_valid_from_),
              static_cast<unsigned long long>(input_wraps_), static_cast<unsigned long long>(wide_code_blocks_),
              static_cast<unsigned long long>(saturated_codes_), static_cast<unsigned long long>(deepest_since_first_));

  std::printf("  order: %llu blocks, %llu faults, %llu steps back at a new epoch, %llu first blocks after another "
              "block of their epoch\n",
              static_cast<unsigned long long>(order_blocks_), static_cast<unsigned long long>(order_faults_),
              static_cast<unsigned long long>(order_epoch_steps_),
              static_cast<unsigned long long>(order_later_firsts_));

  if (seq_ahead_cycles_)
    std::printf("  fdmt_ctrl_oldest_seq ahead of a pending block in %llu cycles, at most %llu in a row\n",
                static_cast<unsigned long long>(seq_ahead_cycles_), static_cast<unsigned long long>(seq_ahead_longest_));

  uint64_t skipped = 0;
  for (const Lane& l : lanes_) skipped += l.skipped;
  char figures[256];
  std::snprintf(figures, sizeof(figures),
                "cycles=%llu blocks=%llu skipped=%llu rows=%llu busy=%llu busy_per_block=%.0f read_burst=%.2f",
                static_cast<unsigned long long>(cycle_), static_cast<unsigned long long>(blocks_done_),
                static_cast<unsigned long long>(skipped), static_cast<unsigned long long>(rows_taken_),
                static_cast<unsigned long long>(busy_cycles_),
                blocks_done_ ? double(busy_cycles_) / blocks_done_ : 0.0, mean_burst);
  if (blocks_done_ == 0) fail("no block finished");
  if (failures_) {
    std::printf("FAIL fdmt_%s seed=%llu errors=%u %s\n", test_.c_str(), static_cast<unsigned long long>(seed_),
                failures_, figures);
    return 1;
  }
  std::printf("PASS fdmt_%s seed=%llu %s\n", test_.c_str(), static_cast<unsigned long long>(seed_), figures);
  return 0;
}

// One beam from epoch 0, every pass, with a pass-0 dump for NumPy
int Bench::test_basic() {
  dump_ = true;
  start_beam(0, 0);
  beams_[0].end = 32 * 4 * 12;
  run_until_done(3000000);
  return finish();
}

// Every beam at its own pace, long enough for every ring to wrap
int Bench::test_stream() {
  const uint64_t base = (uint64_t{0x5A5} << 32) + kHistDepth - 700;
  for (uint32_t beam = 0; beam < kBeams; ++beam) {
    beams_[beam].end = base + 128 * 40 + 128 * beam;
  }
  for (uint32_t beam = 0; beam < kBeams; ++beam) {
    start_beam(beam, base + 37 * beam);
    run_cycles(500 + rng_() % 3000);
  }
  run_until_done(20000000);
  return finish();
}

// A pass disabled and enabled again, and pass 0 switched off for a while
int Bench::test_passes() {
  const uint64_t base = 4096;
  commit(1, base + 128 * 6 + 64, 0b101);
  run_cycles(2);
  commit(2, base + 128 * 14, 0b110);
  run_cycles(2);
  commit(3, base + 128 * 20 + 32, 0b111);
  run_cycles(2);
  for (uint32_t beam = 0; beam < kBeams; ++beam) {
    beams_[beam].end = base + 128 * 28;
    start_beam(beam, base + 200 * beam);
  }
  run_until_done(20000000);
  return finish();
}

// Every beam across the 48-bit sequence wrap, so that each pass crosses the
// wrap of its own positions with its rings already in use
int Bench::test_wrap() {
  const uint64_t wrap = kSeqMask + 1;
  for (uint32_t beam = 0; beam < kBeams; ++beam) {
    beams_[beam].end = wrap + 128 * (12 + beam);
    start_beam(beam, wrap - 128 * 10 - 37 * beam);
    run_cycles(500 + rng_() % 3000);
  }
  run_until_done(20000000);
  uint32_t crossed = 0;
  for (uint32_t beam = 0; beam < kBeams; ++beam) {
    for (uint32_t p = 0; p < kPasses; ++p) {
      const Lane& l = lane(beam, p);
      if (l.next_block * kBlock > pos_mask(p) + 1 && l.pending.empty()) ++crossed;
    }
  }
  std::printf("  %u of %u beams and passes finished their blocks past the sequence wrap\n", crossed,
              kBeams * kPasses);
  if (crossed != kBeams * kPasses) fail("a beam and pass did not finish its blocks past the wrap");
  return finish();
}

// Beams restarted at new epochs after their blocks are done
int Bench::test_restart() {
  for (uint32_t beam = 0; beam < kBeams; ++beam) {
    beams_[beam].end = 1024 + 128 * (6 + beam);
    start_beam(beam, 1024 + 13 * beam);
  }
  for (uint32_t round = 0; round < 3; ++round) {
    run_until_done(20000000);
    for (uint32_t beam = 0; beam < kBeams; ++beam) {
      if ((round + beam) % 2 == 0 && round > 0) continue;
      const uint64_t epoch = beams_[beam].written + 1025 + rng_() % 3000;
      start_beam(beam, epoch);
      beams_[beam].end = (epoch & ~uint64_t{127}) + 128 * (5 + rng_() % 4);
    }
  }
  run_until_done(20000000);
  return finish();
}

// Writer far ahead of the reader in the decimated rings
int Bench::test_overrun() {
  for (uint32_t beam = 0; beam < kBeams; ++beam) {
    beams_[beam].end = 128 * 24;
    start_beam(beam, 0);
  }
  run_until_done(20000000);

  // Jump beam 1 past two depths of the pass-1 ring and beam 2 past one of pass 2
  const uint64_t jumps[kBeams] = {0, 2 * kDecDepth * 2 + 96, 4 * kDecDepth + 200, 0};
  for (uint32_t beam = 1; beam <= 2; ++beam) {
    beams_[beam].end = beams_[beam].written + jumps[beam] + 128 * 4;
    write_to(beam, beams_[beam].written + jumps[beam]);
    std::printf("  cycle %llu: beam %u written ahead to %llu\n", static_cast<unsigned long long>(cycle_), beam,
                static_cast<unsigned long long>(beams_[beam].written));
  }
  run_until_done(40000000);
  return finish();
}

// Every beam written far ahead so that the engines never wait
int Bench::test_throughput() {
  write_percent_ = 100;
  write_step_max_ = 128;
  lead_blocks_ = 24;
  for (uint32_t beam = 0; beam < kBeams; ++beam) {
    beams_[beam].end = 128 * 32;
    start_beam(beam, 0);
  }
  run_until_done(20000000);
  return finish();
}

// Every pass, a pass enabled again mid-run and beams restarted, rows checked for key order
int Bench::test_order() {
  lead_blocks_ = 16;
  const uint64_t base = 8192;
  commit(1, base + 128 * 6 + 64, 0b101);
  run_cycles(2);
  commit(2, base + 128 * 12, 0b111);
  run_cycles(2);
  for (uint32_t beam = 0; beam < kBeams; ++beam) {
    beams_[beam].end = base + 128 * (20 + 2 * beam);
    start_beam(beam, base + 37 * beam);
  }

  // Restart beam 2 below its old epoch once its first stretch is done
  beams_[2].end = base + 128 * 9 + 40;
  run_until_beam_done(2, 20000000);
  const uint64_t back = 1000 + rng_() % 500;
  start_beam(2, back);
  beams_[2].end = (back & ~uint64_t{127}) + 128 * 10;

  // Restart beam 1 ahead of every other beam while they still run
  run_until_beam_done(1, 20000000);
  const uint64_t ahead = beams_[1].written + 1025 + rng_() % 3000;
  start_beam(1, ahead);
  beams_[1].end = (ahead & ~uint64_t{127}) + 128 * 6;

  run_until_done(20000000);
  return finish();
}

// Full channel and delay counts: one beam long enough that its rings wrap, three short ones
int Bench::test_full_rows() {
  bool every_ring = false;
  for (const std::string& arg : args_)
    if (arg == "+wrap=all") every_ring = true;
  full_scale_ = true;
  const uint64_t base = (uint64_t{0x2D} << 36) + 4 * kHistDepth - 300;
  const uint64_t aligned = (base + 127) & ~uint64_t{127};

  // Switch pass 0 and then pass 1 off once their rings have wrapped
  wrap_passes_ = every_ring ? 0b111 : 0b001;
  if (every_ring) {
    commit(1, aligned + 128 * 12, 0b110);
    run_cycles(2);
    commit(2, aligned + 128 * 24, 0b100);
    run_cycles(2);
  }
  beams_[0].end = aligned + 128 * (every_ring ? 45 : 11);
  start_beam(0, base);
  for (uint32_t beam = 1; beam < kBeams; ++beam) {
    run_cycles(3000 + rng_() % 3000);
    const uint64_t epoch = base + 1000 * beam + 11 * beam;
    beams_[beam].end = (epoch & ~uint64_t{127}) + 128 * 2;
    start_beam(beam, epoch);
  }
  run_until_done(40000000);
  report_coverage();
  return finish();
}

// Every beam of the full configuration paced at one sample a period once every ring has wrapped
int Bench::test_load() {
  uint64_t periods = 128;
  bool limit_given = false;
  for (const std::string& arg : args_) {
    if (arg.rfind("+periods=", 0) == 0) periods = std::strtoull(arg.c_str() + 9, nullptr, 0);
    if (arg.rfind("+cycles=", 0) == 0) limit_given = true;
  }
  if (!limit_given) cycle_limit_ = ~uint64_t{0};
  const uint64_t base = uint64_t{1} << 20;

  // Find the deepest ring of every pass
  uint64_t depth = 0;
  for (uint32_t p = 0; p < kPasses; ++p) {
    const Pass& pass = tables_.pass(p);
    for (uint32_t i = pass.onchip_last + 1; i < pass.iter.size(); ++i)
      depth = std::max<uint64_t>(depth, pass.iter[i].ring_depth);
  }

  // Enable pass 2 at the epoch, then pass 1 and pass 0, so that every lane has
  // run the same number of blocks, two past the deepest ring, when the paced
  // run starts. Running all three passes from the epoch would take more than
  // twice the simulated cycles to reach the same ring state.
  const uint64_t runs = depth + 2;
  const uint64_t fill = runs * (uint64_t{kBlock} << 2);
  const uint64_t pass1_from = base + fill - runs * (uint64_t{kBlock} << 1);
  const uint64_t pass0_from = base + fill - runs * kBlock;
  commit(1, base, 0b100);
  run_cycles(2);
  commit(2, pass1_from, 0b110);
  run_cycles(2);
  commit(3, pass0_from, 0b111);
  run_cycles(2);

  // Fill every beam as fast as the engines take it, offset by 4 samples a beam so that block ends spread over the periods
  write_percent_ = 100;
  write_step_max_ = 128;
  lead_blocks_ = 8;
  for (uint32_t beam = 0; beam < kBeams; ++beam) {
    beams_[beam].end = base + fill + 4 * beam;
    start_beam(beam, base);
  }
  std::printf("  cycle %llu: filling %llu samples a beam, pass 1 from sample %llu, pass 0 from %llu, deepest ring "
              "%llu slots\n",
              static_cast<unsigned long long>(cycle_), static_cast<unsigned long long>(fill),
              static_cast<unsigned long long>(pass1_from), static_cast<unsigned long long>(pass0_from),
              static_cast<unsigned long long>(depth));
  run_until_done(uint64_t{1} << 40);

  // Check that the last block of every lane has wrapped its rings
  uint64_t fewest = ~uint64_t{0};
  for (uint32_t beam = 0; beam < kBeams; ++beam)
    for (uint32_t p = 0; p < kPasses; ++p) {
      const Lane& l = lane(beam, p);
      fewest = std::min(fewest, l.next_block - 1 - l.first_index);
    }
  std::printf("  cycle %llu: fill done, every lane at least %llu blocks after its first block\n",
              static_cast<unsigned long long>(cycle_), static_cast<unsigned long long>(fewest));
  if (fewest < depth) fail("a ring had not wrapped when the paced run started");

  // Pace the writer, one sample of every beam a period
  write_percent_ = 0;
  const uint64_t origin = cycle_;
  uint64_t marks[kStages];
  for (uint32_t k = 0; k < kStages; ++k) marks[k] = stages_[k].busy;
  const size_t visits_before[kStages] = {stages_[0].visits.size(), stages_[1].visits.size(),
                                         stages_[2].visits.size()};
  const size_t timings_before = timings_.size();
  const uint64_t ring_reads_before = fdmt_read_beats_;
  const uint64_t other_reads_before = other_read_beats_;
  const uint64_t writes_before = axi_write_beats_;
  uint64_t input_reads_before[kPasses];
  for (uint32_t p = 0; p < kPasses; ++p) input_reads_before[p] = input_read_beats_[p];
  for (uint64_t period = 0; period < periods && failures_ < 20 && !stalled_; ++period) {
    for (uint32_t beam = 0; beam < kBeams; ++beam) {
      beams_[beam].end = beams_[beam].written + 1;
      if (write_limit(beam) <= beams_[beam].written) fail("writer held back, the engines fell behind");
      write_to(beam, beams_[beam].written + 1);
    }
    run_cycles(kPeriodCycles);
    if ((period + 1) % 8 == 0)
      std::printf("  cycle %llu: period %llu of %llu, off-chip busy %llu cycles so far\n",
                  static_cast<unsigned long long>(cycle_), static_cast<unsigned long long>(period + 1),
                  static_cast<unsigned long long>(periods),
                  static_cast<unsigned long long>(stages_[2].busy - marks[2]));
  }

  // Charge every block that fell due in the paced periods in full
  run_until_done(4000000);
  std::printf("  cycle %llu: the blocks of the paced periods are done, %llu cycles after the last period\n",
              static_cast<unsigned long long>(cycle_),
              static_cast<unsigned long long>(cycle_ - origin - periods * kPeriodCycles));

  // Every block of the paced periods must have read its full ring beats
  uint64_t short_blocks = 0;
  uint64_t ring_reads[kPasses] = {};
  uint64_t ring_writes[kPasses] = {};
  uint64_t blocks[kPasses] = {};
  for (size_t index = timings_before; index < timings_.size(); ++index) {
    const BlockTiming& b = timings_[index];
    ring_reads[b.pass] += b.read_beats;
    ring_writes[b.pass] += b.write_beats;
    ++blocks[b.pass];
    if (b.read_beats != tables_.pass(b.pass).read_beats) ++short_blocks;
  }
  if (short_blocks)
    fail(std::to_string(short_blocks) + " blocks of the paced periods read fewer ring beats than with full rings");
  if (periods % (4 * kBlock) == 0 &&
      (blocks[0] != kBeams * periods / kBlock || blocks[1] != kBeams * periods / (2 * kBlock) ||
       blocks[2] != kBeams * periods / (4 * kBlock)))
    fail("blocks of the paced periods differ from one pass-0, half a pass-1 and a quarter of a pass-2 block a beam "
         "every 32 periods");

  // Busy cycles per period of every stage against the limit
  std::printf("  stage     blocks p0/p1/p2   busy cycles   per period   limit   mean per block p0/p1/p2\n");
  uint64_t busiest = 0;
  uint32_t busiest_stage = 0;
  for (uint32_t k = 0; k < kStages; ++k) {
    uint64_t count[kPasses] = {};
    uint64_t cycles[kPasses] = {};
    for (size_t v = visits_before[k]; v < stages_[k].visits.size(); ++v) {
      const StageVisit& visit = stages_[k].visits[v];
      if (visit.enter < origin) continue;
      ++count[visit.pass];
      cycles[visit.pass] += visit.leave - visit.enter;
    }
    const uint64_t busy = stages_[k].busy - marks[k];
    const uint64_t per_period = busy / periods;
    if (per_period > busiest) {
      busiest = per_period;
      busiest_stage = k;
    }
    std::printf("  %-9s %4llu/%3llu/%3llu   %11llu   %10llu   %5llu   %.0f/%.0f/%.0f\n", kStageNames[k],
                static_cast<unsigned long long>(count[0]), static_cast<unsigned long long>(count[1]),
                static_cast<unsigned long long>(count[2]), static_cast<unsigned long long>(busy),
                static_cast<unsigned long long>(per_period), static_cast<unsigned long long>(kPeriodLimit),
                count[0] ? double(cycles[0]) / count[0] : 0.0, count[1] ? double(cycles[1]) / count[1] : 0.0,
                count[2] ? double(cycles[2]) / count[2] : 0.0);
  }
  std::printf("  busiest stage %s, %llu cycles per period over %llu periods, %.1f%% of the %llu-cycle period\n",
              kStageNames[busiest_stage], static_cast<unsigned long long>(busiest),
              static_cast<unsigned long long>(periods), 100.0 * double(busiest) / kPeriodCycles,
              static_cast<unsigned long long>(kPeriodCycles));
  if (busiest > kPeriodLimit) fail("busiest stage above " + std::to_string(kPeriodLimit) + " cycles per period");

  // Memory beats per period by pass, and GB/s at 64 bytes a beat and 64 us a period
  const double to_gbps = double(kBeatBytes) / 64e-6 / 1e9;
  std::printf("  pass   blocks   input read   ring read   ring written   beats per period   GB/s\n");
  uint64_t total_beats = 0;
  uint64_t ring_read_sum = 0;
  uint64_t ring_write_sum = 0;
  for (uint32_t p = 0; p < kPasses; ++p) {
    const uint64_t input = input_read_beats_[p] - input_reads_before[p];
    const uint64_t beats = input + ring_reads[p] + ring_writes[p];
    total_beats += beats;
    ring_read_sum += ring_reads[p];
    ring_write_sum += ring_writes[p];
    std::printf("  %4u   %6llu   %10.1f   %9.1f   %12.1f   %16.1f   %5.2f\n", p,
                static_cast<unsigned long long>(blocks[p]), double(input) / periods, double(ring_reads[p]) / periods,
                double(ring_writes[p]) / periods, double(beats) / periods, double(beats) / periods * to_gbps);
  }
  const uint64_t other = other_read_beats_ - other_reads_before;
  const uint64_t writes = axi_write_beats_ - writes_before;
  if (ring_read_sum != fdmt_read_beats_ - ring_reads_before)
    fail("ring read beats of the blocks differ from the AXI4 reads of the FDMT region");
  if (ring_write_sum != writes) fail("ring write beats of the blocks differ from the AXI4 write beats");
  if (other) fail(std::to_string(other) + " read beats outside the input rings and the FDMT region");
  const double gbps = double(total_beats) / periods * to_gbps;
  std::printf("  FDMT memory traffic %.1f beats per period, %.2f GB/s (read %.2f, written %.2f), instance limit %.0f "
              "GB/s\n",
              double(total_beats) / periods, gbps, double(total_beats - ring_write_sum) / periods * to_gbps,
              double(ring_write_sum) / periods * to_gbps, kTrafficLimit);
  if (gbps >= kTrafficLimit) fail("FDMT memory traffic alone at or above the instance limit");
  return finish();
}

// Write responses held back long enough that every off-chip context waits for its completions
int Bench::test_write_hold() {
  write_percent_ = 100;
  write_step_max_ = 128;
  lead_blocks_ = 16;
  hold_period_ = 9000;
  hold_cycles_ = 2500;
  for (uint32_t beam = 0; beam < kBeams; ++beam) {
    beams_[beam].end = 9000 + 128 * 20 + 32 * beam;
    start_beam(beam, 9000 + 32 * beam);
  }
  run_until_done(1000000);
  hold_period_ = 0;
  std::printf("  holds: %llu windows, %llu of them with all %u contexts in use, for %llu cycles in all\n",
              static_cast<unsigned long long>(hold_windows_), static_cast<unsigned long long>(hold_full_windows_),
              kOffContexts, static_cast<unsigned long long>(hold_full_cycles_));
  if (hold_full_windows_ < 3) fail("fewer than three holds kept every off-chip context in use");
  return finish();
}

// Print which parts of the table the run reached, and fail where the test needs more
void Bench::report_coverage() {
  const uint32_t top = tables_.delays() - 1;
  for (uint32_t p = 0; p < kPasses; ++p) {
    const Pass& pass = tables_.pass(p);
    uint32_t depth = 0;
    for (uint32_t i = pass.onchip_last + 1; i < pass.iter.size(); ++i) depth = std::max(depth, pass.iter[i].ring_depth);
    const bool wrapped = deepest_by_pass_[p] >= depth;
    std::printf("  coverage pass %u: %llu ring rows span three tile slots, %llu blocks read back to tile lag %llu; "
                "deepest ring %u slots, %llu blocks after a first block%s; row %u of the last iteration in every block\n",
                p, static_cast<unsigned long long>(three_slot_rows_[p]),
                static_cast<unsigned long long>(three_slot_blocks_[p]),
                static_cast<unsigned long long>(three_slot_rows_[p] ? three_slot_lag_[p] : 0), depth,
                static_cast<unsigned long long>(deepest_by_pass_[p]), wrapped ? ", every ring wrapped" : "",
                tables_.trial(p, top));
    if ((wrap_passes_ >> p) & 1) {
      if (!wrapped) fail("the rings of pass " + std::to_string(p) + " did not wrap");
      if (three_slot_rows_[p] && !three_slot_blocks_[p])
        fail("no block of pass " + std::to_string(p) + " read every three-slot row");
    }
  }
}

int Bench::run() {
  std::printf("fdmt_%s seed=%llu\n", test_.c_str(), static_cast<unsigned long long>(seed_));
  top_->clk = 0;
  top_->rst_n = 1;
  drive();
  top_->eval();
  apply_reset(5);

  try {
    if (test_ == "basic") return test_basic();
    if (test_ == "stream") return test_stream();
    if (test_ == "passes") return test_passes();
    if (test_ == "restart") return test_restart();
    if (test_ == "overrun") return test_overrun();
    if (test_ == "throughput") return test_throughput();
    if (test_ == "order") return test_order();
    if (test_ == "full_rows") return test_full_rows();
    if (test_ == "load") return test_load();
    if (test_ == "write_hold") return test_write_hold();
    if (test_ == "wrap") return test_wrap();
  } catch (const std::exception& error) {
    std::printf("FAIL fdmt_%s: model stopped: %s\n", test_.c_str(), error.what());
    return 1;
  }
  std::printf("FAIL fdmt_%s: unknown test (basic stream passes restart overrun throughput order full_rows load "
              "write_hold wrap)\n", test_.c_str());
  return 2;
}

Bench* current_bench = nullptr;

}  // namespace

extern "C" void tb_fdmt_stage(int stage, int leave, int beam, int pass, long long start) {
  if (current_bench)
    current_bench->take_stage(uint32_t(stage), leave != 0, uint32_t(beam), uint32_t(pass), uint64_t(start));
}

int main(int argc, char** argv) {
  // Print progress line by line, also into a log file
  std::setvbuf(stdout, nullptr, _IOLBF, 0);

  std::string test = "basic";
  uint64_t seed = 1;
  for (int index = 1; index < argc; ++index) {
    const std::string arg = argv[index];
    if (arg.rfind("+test=", 0) == 0) test = arg.substr(6);
    if (arg.rfind("+seed=", 0) == 0) seed = std::strtoull(arg.c_str() + 6, nullptr, 0);
  }
  Bench bench(test, seed, argc, argv);
  current_bench = &bench;
  const int status = bench.run();
  current_bench = nullptr;
  std::fflush(stdout);
  return status;
}
