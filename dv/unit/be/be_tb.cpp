// Back-end unit testbench

#include <algorithm>
#include <array>
#include <cinttypes>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vmfrb_be_tb.h"
#include "axi_mem.h"
#include "be_model.h"
#include "be_sky.h"
#include "verilated.h"

namespace {

using namespace mfrb::be;

constexpr uint64_t kWatchdogCycles = 200000;
constexpr uint64_t kDefaultCycleLimit = 40000000;
constexpr uint64_t kWarmUp = 2048;
constexpr int64_t kRingLead = 256;
constexpr uint32_t kIdleAll = 0x3F;
constexpr uint32_t kQuietCycles = 64;
constexpr uint32_t kQueuedBlocks = 2;
constexpr uint32_t kRecordWords[5] = {0, 4, 3, 2, 3};
constexpr int64_t kGapLead = 256;
constexpr int64_t kGapLeadAll = INT64_MAX / 2;
constexpr uint64_t kCopyBufferBeats = 32;

template <std::size_t N>
void put_bits(VlWide<N>& wide, uint32_t lsb, uint32_t width, uint64_t value) {
  while (width > 0) {
    const uint32_t word = lsb / 32;
    const uint32_t offset = lsb % 32;
    const uint32_t count = std::min<uint32_t>(width, 32 - offset);
    const uint32_t mask = (count == 32 ? 0xFFFFFFFFu : ((1u << count) - 1)) << offset;
    wide[word] = (wide[word] & ~mask) | ((uint32_t(value) << offset) & mask);
    value >>= count;
    lsb += count;
    width -= count;
  }
}

// The bench counts positions without a wrap, and the design gets them
// reduced to the range of their pass
uint64_t pass_wrap(uint64_t position, uint32_t pass) {
  return position & ((uint64_t(1) << (kSeqBits - pass)) - 1);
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

uint64_t field(uint64_t word, uint32_t lsb, uint32_t width) {
  return (word >> lsb) & (width == 64 ? ~uint64_t(0) : ((uint64_t(1) << width) - 1));
}

std::string hex(uint64_t value) {
  char text[32];
  std::snprintf(text, sizeof text, "0x%" PRIx64, value);
  return text;
}

// One block as fed, with the plane bytes it must leave
struct FedBlock {
  uint32_t beam = 0;
  uint32_t pass = 0;
  uint64_t start = 0;
  bool first = false;
  uint32_t epoch_count = 0;
  int64_t previous = -1;
  bool checked = false;
  std::vector<std::array<uint8_t, kBlock>> plane;
};

// Expected item of the detection stream
struct ExpectedDet {
  bool block_end = false;
  Detection det{};
  uint32_t beam = 0;
  uint32_t pass = 0;
  uint64_t end_seq = 0;
  bool first = false;
  CfgSet cfg{};
};

// Missing full-rate samples of a beam, end exclusive
struct GapSpan {
  uint64_t first = 0;
  uint64_t end = 0;
};

struct BeamFeed {
  bool started = false;
  // Starts and restarts, whose low bit is the ring's generation
  uint32_t starts = 0;
  uint64_t epoch = 0;
  uint64_t end = 0;
  std::array<uint64_t, kPasses> next{};
  std::array<bool, kPasses> first{};
  uint64_t fed_end = 0;
  uint64_t durable = 0;
  int64_t durable_cap = INT64_MAX;
  uint64_t written = 0;
  bool have_peak = false;
  uint64_t last_peak = 0;
  uint64_t peak_epoch_count = 0;

  // Gaps still to be reported, those reported since the beam last started,
  // and how far ahead of the fed blocks the ring writer reports them
  std::deque<GapSpan> gap_plan;
  std::vector<GapSpan> gaps;
  int64_t gap_lead = kGapLead;
  bool gap_on_first_row = false;
};

struct Received {
  uint64_t position;
  uint32_t index;
};

// Span offsets of a cut-out that the DMA may read, end exclusive
struct Readable {
  uint64_t from = 0;
  uint64_t to = 0;
};

struct Events {
  uint64_t block_done = 0;
  uint64_t evict = 0;
  uint64_t late_drop = 0;
  uint64_t candidate = 0;
  uint64_t trigger = 0;
  uint64_t cand_drop_rate = 0;
  uint64_t cand_drop_full = 0;
  uint64_t trig_drop_rate = 0;
  uint64_t trig_drop_full = 0;
  uint64_t cutout_done = 0;
  uint64_t cutout_refused = 0;
  uint64_t cutout_incomplete = 0;
  uint64_t cutout_timeout = 0;
};

class Bench {
 public:
  Bench(const std::string& test, uint64_t seed, uint64_t cycle_limit, int argc, char** argv);
  // Run the final blocks, so checkers report and coverage is written
  ~Bench() { top_->final(); }
  int run();
  void trace() { trace_ = true; }

 private:
  void fail(const std::string& message);

  // Set-up
  void apply_reset();
  void start_beam(uint32_t beam, uint64_t epoch, uint64_t end);
  void resume_beam(uint32_t beam, uint64_t at, uint64_t end);
  void plan_gap(uint32_t beam, uint64_t first, uint64_t count);
  void plan_random_gaps(uint32_t beam, uint64_t from, uint64_t to);
  bool gaps_reported() const;
  bool beam_queued() const;
  void set_release(uint32_t release);

  // Clocking
  void drive();
  void sample();
  void clock();

  // Harness steps
  void feed_step();
  bool queue_block();
  void ring_step();
  void gap_step();
  void flag_gapped(RowBlock& block) const;
  void write_ring(uint32_t beam, uint64_t upto);
  void on_word(uint64_t word, bool last);
  void on_record(const std::vector<uint64_t>& words);
  void on_candidate(const std::vector<uint64_t>& words);
  void on_trigger(const std::vector<uint64_t>& words);
  void on_cutout(const std::vector<uint64_t>& words);
  void on_det();
  void on_block_done();
  void check_plane(FedBlock& block, const char* when);
  void note_history_read();
  void check_history_read();
  void check_read_beats(size_t index);
  Readable readable(size_t index) const;
  void cut_wait_step();
  uint64_t next_unread(size_t index) const;

  bool feeding() const;
  bool quiet() const;
  bool run_until(uint64_t limit, bool (Bench::*done)() const);
  bool fed_and_quiet() const { return !feeding() && quiet(); }
  bool all_done() const;
  bool settled() const { return fed_and_quiet() && all_done(); }
  void final_checks();
  int finish(const std::string& figures);

  // Tests
  int test_noise();
  int test_pulses();
  int test_straddle();
  int test_wide();
  int test_masked();
  int test_flood();
  int test_cutout();
  int test_cutout_wait();
  int test_cutout_epoch();
  int test_cutout_restarts();
  int test_cutout_upper();
  int test_gap_stats();
  int test_gap_off();
  int test_gap_restart();
  int test_wrap();

  std::vector<Candidate> received_candidates(uint32_t beam) const;
  std::vector<Candidate> near(uint32_t beam, uint64_t time, int64_t reach) const;

  std::string test_;
  uint64_t seed_;
  uint64_t cycle_limit_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vmfrb_be_tb> top_;
  std::unique_ptr<AxiMem> mem_;
  std::mt19937_64 rng_;
  Dims dims_;
  Model model_;
  Sky sky_;
  CfgSet cfg_;
  MemCfg mem_cfg_;
  uint32_t release_ = 0;

  uint64_t cycle_ = 0;
  uint64_t last_progress_ = 0;
  uint64_t failures_ = 0;
  std::string first_failure_;
  bool in_reset_ = false;
  bool checked_ = false;
  bool stalled_ = false;
  bool trace_ = false;

  // Feed and row stream
  std::vector<BeamFeed> beams_;
  std::vector<FedBlock> fed_;
  std::deque<std::pair<size_t, std::vector<RowWords>>> row_queue_;
  uint32_t row_index_ = 0;
  bool row_valid_ = false;
  // Issue report of the block queued at this edge, as the scheduler gives it
  bool issue_valid_ = false;
  uint32_t issue_beam_ = 0;
  uint32_t row_gap_percent_ = 10;
  uint64_t rows_sent_ = 0;

  // Gap reports to the trial unit
  bool gap_valid_ = false;
  uint32_t gap_beam_ = 0;
  GapSpan gap_{};
  uint32_t gap_turn_ = 0;
  int first_row_beam_ = -1;
  uint64_t gaps_sent_ = 0;
  uint64_t gapped_blocks_ = 0;
  uint64_t gap_sensitive_blocks_ = 0;
  std::unique_ptr<Model> shadow_;

  // Output stream
  bool hold_output_ = false;
  uint32_t ready_percent_ = 70;
  bool tready_ = false;
  std::vector<uint64_t> words_;
  uint64_t records_ = 0;
  uint64_t hold_cycles_ = 0;

  // Expected and received
  std::deque<ExpectedDet> det_queue_;
  uint64_t dets_seen_ = 0;
  std::array<uint64_t, kWidths> det_width_{};
  uint64_t blocks_done_ = 0;
  std::vector<uint32_t> cand_next_;
  std::vector<uint32_t> trig_next_;
  std::vector<uint64_t> cand_skipped_;
  std::vector<uint64_t> trig_skipped_;
  std::vector<std::vector<Received>> cand_received_;
  std::vector<std::vector<Received>> trig_received_;
  uint32_t cutouts_received_ = 0;
  uint64_t cutouts_complete_ = 0;
  uint64_t cutout_bytes_checked_ = 0;
  uint64_t order_errors_ = 0;
  Events events_;

  // Cut-out DMA progress seen on the port
  std::map<size_t, uint64_t> read_end_;
  std::vector<uint64_t> durable_before_;
  CutWait cut_wait_;
  size_t cut_wait_index_ = SIZE_MAX;
  uint64_t cut_wait_read_end_ = 0;
  uint64_t cut_wait_began_ = 0;
  uint64_t cut_wait_limit_cycle_ = 0;
  uint64_t cutout_done_cycle_ = 0;

  // History-ring reads of each cut-out, as span offsets, and the cut-out
  // being copied
  std::map<size_t, std::vector<uint8_t>> samples_read_;
  std::map<size_t, uint64_t> beats_read_;
  size_t copy_index_ = 0;
  uint64_t history_beats_ = 0;
  std::set<size_t> cut_short_;

  // Sampled before the edge
  AxiReq req_{};
  AxiRsp rsp_{};
  bool row_fire_ = false;
  bool det_fire_ = false;
  bool out_fire_ = false;
  uint64_t out_word_ = 0;
  bool out_last_ = false;
  uint32_t idle_ = 0;
  uint32_t idle_run_ = 0;
};

Bench::Bench(const std::string& test, uint64_t seed, uint64_t cycle_limit, int argc, char** argv)
    : test_(test),
      seed_(seed),
      cycle_limit_(cycle_limit),
      rng_(seed * 0x9E3779B97F4A7C15ull + 3),
      dims_(small_dims()),
      model_(dims_),
      sky_(model_.tables(), seed * 7919 + 1),
      beams_(dims_.beams),
      cand_next_(dims_.beams),
      trig_next_(dims_.beams),
      cand_skipped_(dims_.beams),
      trig_skipped_(dims_.beams),
      cand_received_(dims_.beams),
      trig_received_(dims_.beams),
      durable_before_(dims_.beams, 0),
      cut_wait_(dims_.cut_wait_cycles) {
  context_ = std::make_unique<VerilatedContext>();
  context_->commandArgs(argc, argv);
  context_->fatalOnError(false);
  top_ = std::make_unique<Vmfrb_be_tb>(context_.get());
  AxiMemConfig config;
  config.seed = seed * 31 + 7;
  mem_ = std::make_unique<AxiMem>(config);
  mem_cfg_.cutout_slots = 256;
}

void Bench::fail(const std::string& message) {
  if (failures_ == 0) first_failure_ = "cycle " + std::to_string(cycle_) + ": " + message;
  if (failures_ < 20) std::printf("  error at cycle %" PRIu64 ": %s\n", cycle_, message.c_str());
  ++failures_;
}

void Bench::apply_reset() {
  in_reset_ = true;
  top_->rst_n = 0;
  drive();
  for (int i = 0; i < 5; ++i) clock();
  in_reset_ = false;
  top_->rst_n = 1;
  mem_->reset();
  rsp_ = AxiRsp{};

  // Load bank 0 as the control unit does after a reset
  model_.banks().valid = {true, false, false, false};
  model_.banks().eff = {0, 0, 0, 0};
  model_.banks().set[0] = cfg_;
  model_.set_mem(mem_cfg_);
  model_.set_release(release_);
  top_->tb_commit_valid = 1;
  top_->tb_commit_bank = 0;
  top_->tb_commit_pass_en = cfg_.pass_en;
  top_->tb_commit_trial_thresh = cfg_.trial_thresh;
  top_->tb_commit_trig_thresh = cfg_.trig_thresh;
  top_->tb_commit_time_link = cfg_.time_link;
  top_->tb_commit_dm_link = cfg_.dm_link;
  top_->tb_commit_width_link = cfg_.width_link;
  top_->tb_commit_max_window = cfg_.max_window;
  top_->tb_commit_cand_rate = cfg_.cand_rate;
  top_->tb_commit_trig_rate = cfg_.trig_rate;
  top_->tb_commit_rate_window = cfg_.rate_window;
  drive();
  clock();
  top_->tb_commit_valid = 0;
  top_->tb_bank_valid = 1;
  drive();
  for (int i = 0; i < 4; ++i) clock();
}

void Bench::set_release(uint32_t release) {
  release_ = release & 0xFF;
  model_.set_release(release_);
}

void Bench::start_beam(uint32_t beam, uint64_t epoch, uint64_t end) {
  BeamFeed& feed = beams_[beam];

  // Cut short the admitted cut-outs of a beam that restarts
  if (feed.started) {
    const std::vector<Cutout>& cutouts = model_.cutouts();
    for (size_t i = cutouts_received_; i < cutouts.size(); ++i) {
      if (cutouts[i].beam != beam) continue;
      if (cutouts[i].status == kCutComplete) cut_short_.insert(i);
      model_.cutout_epoch_changed(i, next_unread(i));
    }
  }
  feed.started = true;
  ++feed.starts;
  feed.epoch = epoch;
  feed.end = end;
  feed.have_peak = false;

  // A restart forgets the gaps of the old run
  feed.gap_plan.clear();
  feed.gaps.clear();
  for (uint32_t p = 0; p < kPasses; ++p) {
    feed.next[p] = (epoch >> p) / kBlock * kBlock;
    feed.first[p] = true;
  }
  feed.fed_end = epoch;
  feed.durable = epoch;
  feed.written = epoch;
  sky_.set_epoch(beam, epoch);
  model_.set_epoch(beam, epoch);
  if (shadow_) shadow_->set_epoch(beam, epoch);

  // Show the new generation at the next edge, the edge that also takes the
  // issue report of a block queued before the restart
  drive();
}

// Start every pass of a beam again at a later block, as after its passes were
// off, keeping the epoch and the gaps
void Bench::resume_beam(uint32_t beam, uint64_t at, uint64_t end) {
  BeamFeed& feed = beams_[beam];
  for (uint32_t p = 0; p < kPasses; ++p) {
    feed.next[p] = (at >> p) / kBlock * kBlock;
    feed.first[p] = true;
  }
  feed.end = end;
}

void Bench::plan_gap(uint32_t beam, uint64_t first, uint64_t count) {
  BeamFeed& feed = beams_[beam];
  if (!feed.gap_plan.empty() && first < feed.gap_plan.back().end) throw std::runtime_error("gap plan out of order");
  feed.gap_plan.push_back({first, first + count});
}

// Gaps of 1 to 1,024 samples, 100 to 700 samples apart
void Bench::plan_random_gaps(uint32_t beam, uint64_t from, uint64_t to) {
  static const uint64_t lengths[] = {1, 1, 2, 3, 7, 20, 33, 64, 150, 400, 1024};
  uint64_t at = from;
  for (;;) {
    const uint64_t count = lengths[rng_() % (sizeof lengths / sizeof lengths[0])];
    if (at + count > to) break;
    plan_gap(beam, at, count);
    at += count + 100 + rng_() % 600;
  }
}

// Every block of beam 0 is queued and one is still waiting, or nothing is left
bool Bench::beam_queued() const {
  const BeamFeed& feed = beams_[0];
  for (uint32_t p = 0; p < kPasses; ++p) {
    if (((feed.next[p] + kBlock) << p) - 1 <= feed.end) return false;
  }
  for (const auto& entry : row_queue_) {
    if (fed_[entry.first].beam == 0) return true;
  }
  return fed_and_quiet();
}

bool Bench::gaps_reported() const {
  for (const BeamFeed& feed : beams_) {
    if (!feed.gap_plan.empty() && int64_t(feed.gap_plan.front().first) <= int64_t(feed.fed_end) + feed.gap_lead) {
      return false;
    }
  }
  return !gap_valid_;
}

void Bench::drive() {
  Vmfrb_be_tb& t = *top_;
  t.tb_halt = 0;
  t.tb_clear = 0;
  t.tb_bank_rank = 0;
  t.tb_hist_base = mem_cfg_.hist_base;
  t.tb_plane_base = mem_cfg_.plane_base;
  t.tb_cutout_base = mem_cfg_.cutout_base;
  t.tb_cutout_slots = mem_cfg_.cutout_slots;
  t.tb_cutout_slot_size = mem_cfg_.cutout_slot_size;
  t.tb_cutout_release = release_;

  // Pass-0 ring state
  t.tb_ring_started = 0;
  t.tb_ring_generation = 0;
  for (uint32_t beam = 0; beam < dims_.beams; ++beam) {
    const BeamFeed& feed = beams_[beam];
    if (feed.started) t.tb_ring_started |= 1u << beam;
    if (feed.starts & 1) t.tb_ring_generation |= 1u << beam;
    const int64_t from = std::max<int64_t>(int64_t(feed.epoch), int64_t(feed.durable) - kHistDepth);
    put_bits(t.tb_ring_epoch, beam * kSeqBits, kSeqBits, feed.epoch);
    put_bits(t.tb_ring_durable, beam * kSeqBits, kSeqBits, feed.durable);
    put_bits(t.tb_ring_valid_from, beam * kSeqBits, kSeqBits, uint64_t(from));
  }

  // Issue report
  t.tb_issue_valid = issue_valid_;
  t.tb_issue_beam = issue_beam_;

  // Row stream
  t.tb_row_valid = row_valid_;
  if (row_valid_) {
    const FedBlock& block = fed_[row_queue_.front().first];
    const RowWords& words = row_queue_.front().second[row_index_];
    t.tb_row_beam = block.beam;
    t.tb_row_pass = block.pass;
    t.tb_row_start = pass_wrap(block.start, block.pass);
    t.tb_row_first = block.first;
    t.tb_row_epoch_count = block.epoch_count & 0xFF;
    t.tb_row_bank = 0;
    t.tb_row_index = first_row(dims_, block.pass) + row_index_;
    t.tb_row_last = row_index_ + 1 == row_count(dims_, block.pass);
    for (uint32_t j = 0; j < kBlock; ++j) put_bits(t.tb_row_data, 16 * j, 16, uint16_t(words[j]));
  }

  // Gap report
  t.tb_gap_valid = gap_valid_;
  t.tb_gap_beam = gap_beam_;
  t.tb_gap_seq = seq_wrap(int64_t(gap_.first));
  t.tb_gap_next = seq_wrap(int64_t(gap_.end));

  t.m_axis_tready = tready_;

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

void Bench::sample() {
  Vmfrb_be_tb& t = *top_;
  t.clk = 0;
  t.eval();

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
  if ((req_.arvalid && rsp_.arready) || (req_.wvalid && rsp_.wready) || (rsp_.rvalid && req_.rready)) {
    last_progress_ = cycle_;
  }

  // Print the bursts on request
  if (trace_ && req_.arvalid && rsp_.arready) {
    std::printf("    %" PRIu64 " AR %s len %u\n", cycle_, hex(req_.araddr).c_str(), req_.arlen + 1);
  }
  if (trace_ && req_.awvalid && rsp_.awready) {
    std::printf("    %" PRIu64 " AW %s len %u id %u\n", cycle_, hex(req_.awaddr).c_str(), req_.awlen + 1, req_.awid);
  }
  if (trace_ && rsp_.bvalid && req_.bready) std::printf("    %" PRIu64 " B id %u\n", cycle_, rsp_.bid);
  if (!in_reset_ && req_.arvalid && rsp_.arready) {
    note_history_read();
    check_history_read();
  }

  row_fire_ = !in_reset_ && row_valid_ && t.tb_row_ready;
  det_fire_ = !in_reset_ && t.tb_det_fire;
  out_fire_ = !in_reset_ && t.m_axis_tvalid && tready_;
  out_word_ = t.m_axis_tdata;
  out_last_ = t.m_axis_tlast;
  idle_ = t.tb_idle;
}

void Bench::clock() {
  sample();
  Vmfrb_be_tb& t = *top_;

  // Events of this edge
  if (!in_reset_) {
    const bool any = t.tb_ev_block_done || t.tb_ev_evict || t.tb_ev_late_drop || t.tb_ev_candidate ||
                     t.tb_ev_trigger || t.tb_ev_cand_drop_rate || t.tb_ev_cand_drop_full ||
                     t.tb_ev_trig_drop_rate || t.tb_ev_trig_drop_full || t.tb_ev_cutout_done ||
                     t.tb_ev_cutout_refused || t.tb_ev_cutout_incomplete || t.tb_ev_cutout_timeout;
    events_.evict += t.tb_ev_evict;
    events_.late_drop += t.tb_ev_late_drop;
    events_.candidate += t.tb_ev_candidate;
    events_.trigger += t.tb_ev_trigger;
    events_.cand_drop_rate += t.tb_ev_cand_drop_rate;
    events_.cand_drop_full += t.tb_ev_cand_drop_full;
    events_.trig_drop_rate += t.tb_ev_trig_drop_rate;
    events_.trig_drop_full += t.tb_ev_trig_drop_full;
    events_.cutout_done += t.tb_ev_cutout_done;
    events_.cutout_refused += t.tb_ev_cutout_refused;
    events_.cutout_incomplete += t.tb_ev_cutout_incomplete;
    events_.cutout_timeout += t.tb_ev_cutout_timeout;
    if (t.tb_ev_block_done) {
      if (trace_) std::printf("    %" PRIu64 " block done %" PRIu64 "\n", cycle_, blocks_done_);
      on_block_done();
    }
    if (det_fire_) on_det();
    if (any || det_fire_) last_progress_ = cycle_;
  }

  rsp_ = in_reset_ ? AxiRsp{} : mem_->step(req_);
  t.clk = 1;
  t.eval();
  ++cycle_;
  if (context_->gotError()) {
    fail("design assertion failed");
    context_->gotError(false);
  }

  if (!in_reset_) {
    // Row accepted
    first_row_beam_ = -1;
    if (row_fire_) {
      if (row_index_ == 0) first_row_beam_ = int(fed_[row_queue_.front().first].beam);
      ++rows_sent_;
      last_progress_ = cycle_;
      if (++row_index_ == row_queue_.front().second.size()) {
        row_queue_.pop_front();
        row_index_ = 0;
      }
    }

    // Output word accepted
    if (out_fire_) {
      last_progress_ = cycle_;
      on_word(out_word_, out_last_);
    }
    idle_run_ = idle_ == kIdleAll ? idle_run_ + 1 : 0;
    if (hold_output_) ++hold_cycles_;

    feed_step();
    ring_step();
    gap_step();
    cut_wait_step();

    // Next row valid and output ready
    if (!(row_valid_ && !row_fire_)) {
      row_valid_ = !row_queue_.empty() && uint32_t(rng_() % 100) >= row_gap_percent_;
    }
    tready_ = !hold_output_ && uint32_t(rng_() % 100) < ready_percent_;
  }
  drive();
  t.eval();

  if (!in_reset_ && cycle_ - last_progress_ > kWatchdogCycles && !(fed_and_quiet() && all_done())) {
    std::string where = "no row waiting";
    if (!row_queue_.empty()) {
      const FedBlock& block = fed_[row_queue_.front().first];
      where = "row " + std::to_string(row_index_) + " of beam " + std::to_string(block.beam) + " pass " +
              std::to_string(block.pass) + " block " + std::to_string(block.start / kBlock) +
              (row_valid_ ? " offered" : " not offered") + (top_->tb_row_ready ? ", ready" : ", not ready");
    }
    fail("watchdog: no progress for " + std::to_string(kWatchdogCycles) + " cycles, " +
         std::to_string(fed_.size() - blocks_done_) + " blocks not done, " + std::to_string(det_queue_.size()) +
         " detection stream items expected, idle flags " + hex(idle_) + ", " + where);
    stalled_ = true;
  }
}

bool Bench::feeding() const {
  if (!row_queue_.empty()) return true;
  for (const BeamFeed& feed : beams_) {
    if (!feed.started) continue;
    for (uint32_t p = 0; p < kPasses; ++p) {
      if (((feed.next[p] + kBlock) << p) - 1 <= feed.end) return true;
    }
  }
  return false;
}

bool Bench::queue_block() {
  // Choose a beam at random among those with a block to feed
  std::vector<uint32_t> ready;
  for (uint32_t beam = 0; beam < dims_.beams; ++beam) {
    const BeamFeed& feed = beams_[beam];
    if (!feed.started) continue;
    // The head block waits until every gap that starts inside it is reported
    uint64_t head_end = UINT64_MAX;
    for (uint32_t p = 0; p < kPasses; ++p) head_end = std::min(head_end, ((feed.next[p] + kBlock) << p) - 1);
    if (head_end > feed.end) continue;
    if (!feed.gap_plan.empty() && feed.gap_plan.front().first <= head_end) continue;
    ready.push_back(beam);
  }
  if (ready.empty()) return false;
  const uint32_t beam = ready[rng_() % ready.size()];
  BeamFeed& feed = beams_[beam];

  // Take the pass with the smallest key
  int pass = -1;
  uint64_t end = 0;
  for (uint32_t p = 0; p < kPasses; ++p) {
    const uint64_t block_end = ((feed.next[p] + kBlock) << p) - 1;
    if (block_end > feed.end) continue;
    if (pass < 0 || block_end < end) {
      pass = int(p);
      end = block_end;
    }
  }

  RowBlock block;
  block.beam = beam;
  block.pass = uint32_t(pass);
  block.start = feed.next[pass];
  block.first = feed.first[pass];
  block.bank = 0;
  block.rows = sky_.block_rows(beam, block.pass, block.start);
  feed.next[pass] += kBlock;
  feed.first[pass] = false;
  feed.fed_end = std::max(feed.fed_end, end);

  // Run the model and note what the design must produce
  flag_gapped(block);
  const size_t before = model_.detections().size();
  model_.process(block);
  const CfgSet& cfg = model_.banks().set[block.bank];
  for (size_t i = before; i < model_.detections().size(); ++i) {
    ExpectedDet expected;
    expected.det = model_.detections()[i];
    expected.beam = beam;
    expected.pass = block.pass;
    expected.cfg = cfg;
    det_queue_.push_back(expected);
  }
  ExpectedDet marker;
  marker.block_end = true;
  marker.beam = beam;
  marker.pass = block.pass;
  marker.end_seq = block.end();
  marker.first = block.first;
  marker.cfg = cfg;
  det_queue_.push_back(marker);

  FedBlock fed;
  fed.beam = beam;
  fed.pass = block.pass;
  fed.start = block.start;
  fed.first = block.first;
  fed.epoch_count = feed.starts;
  issue_valid_ = true;
  issue_beam_ = beam;
  const int64_t n = int64_t(block.start / kBlock);
  const uint32_t base = first_row(dims_, block.pass);
  for (uint32_t r = 0; r < row_count(dims_, block.pass); ++r) {
    fed.plane.push_back(model_.plane_slot(beam, uint32_t(n % kPlaneSlots), base + r));
  }
  if (!block.first) {
    for (int64_t i = int64_t(fed_.size()) - 1; i >= 0; --i) {
      if (fed_[i].beam == beam && fed_[i].pass == block.pass) {
        if (int64_t(fed_[i].start / kBlock) == n - 1) fed.previous = i;
        break;
      }
    }
  }

  // Count the blocks whose plane a design that ignored gaps would get wrong
  if (shadow_) {
    RowBlock plain = block;
    plain.gapped.clear();
    shadow_->process(plain);
    for (uint32_t r = 0; r < row_count(dims_, block.pass); ++r) {
      if (shadow_->plane_slot(beam, uint32_t(n % kPlaneSlots), base + r) != fed.plane[r]) {
        ++gap_sensitive_blocks_;
        break;
      }
    }
  }
  fed_.push_back(std::move(fed));
  row_queue_.emplace_back(fed_.size() - 1, std::move(block.rows));
  return true;
}

// Flag the row groups whose span of full-rate samples holds a reported gap
void Bench::flag_gapped(RowBlock& block) const {
  const std::vector<GapSpan>& gaps = beams_[block.beam].gaps;
  if (gaps.empty()) return;
  const uint64_t end = block.end();
  const uint32_t groups = row_count(dims_, block.pass) / kGroupRows;
  const uint32_t first_group = first_row(dims_, block.pass) / kGroupRows;
  block.gapped.assign(groups, 0);
  bool any = false;
  for (uint32_t k = 0; k < groups; ++k) {
    const int64_t reach = int64_t(kBlock + model_.tables().group_delay(first_group + k)) << block.pass;
    const int64_t span_first = int64_t(end) + 1 - reach;
    for (const GapSpan& gap : gaps) {
      if (int64_t(gap.end) > span_first && gap.first <= end) {
        block.gapped[k] = 1;
        any = true;
        break;
      }
    }
  }
  if (any) ++const_cast<Bench*>(this)->gapped_blocks_;
}

// Report one gap a cycle, in order within a beam, once the fed blocks come
// within the lead of its first sample
void Bench::gap_step() {
  gap_valid_ = false;
  for (uint32_t k = 0; k < dims_.beams; ++k) {
    const uint32_t beam = (gap_turn_ + k) % dims_.beams;
    BeamFeed& feed = beams_[beam];
    if (!feed.started || feed.gap_plan.empty()) continue;
    const GapSpan gap = feed.gap_plan.front();
    if (int64_t(gap.first) > int64_t(feed.fed_end) + feed.gap_lead) continue;

    // A test can hold the next gap until a block of the beam has just opened
    if (feed.gap_on_first_row && first_row_beam_ != int(beam)) continue;
    feed.gap_on_first_row = false;
    feed.gap_plan.pop_front();
    feed.gaps.push_back(gap);
    gap_valid_ = true;
    gap_beam_ = beam;
    gap_ = gap;
    ++gaps_sent_;
    gap_turn_ = beam + 1;
    if (trace_) std::printf("    %" PRIu64 " gap beam %u %" PRIu64 " to %" PRIu64 "\n", cycle_, beam, gap.first, gap.end);
    return;
  }
}

// Queue one block a cycle at most, because the cluster unit takes one issue
// report a cycle
void Bench::feed_step() {
  issue_valid_ = false;
  if (row_queue_.size() < kQueuedBlocks) queue_block();
}

void Bench::write_ring(uint32_t beam, uint64_t upto) {
  BeamFeed& feed = beams_[beam];
  std::vector<int8_t> spectrum(dims_.channels);
  for (uint64_t s = feed.written; s < upto; ++s) {
    sky_.spectrum(beam, s, spectrum.data());
    const uint64_t addr = mem_cfg_.hist_base * kPageBytes +
                          (uint64_t(beam) * kHistDepth + s % kHistDepth) * dims_.channels;
    for (uint32_t c = 0; c < dims_.channels; ++c) mem_->poke(addr + c, uint8_t(spectrum[c]));
  }
  feed.written = std::max(feed.written, upto);
}

void Bench::ring_step() {
  const std::vector<Cutout>& cutouts = model_.cutouts();
  for (uint32_t beam = 0; beam < dims_.beams; ++beam) {
    BeamFeed& feed = beams_[beam];
    if (!feed.started) continue;
    int64_t target = int64_t(feed.fed_end) + 1 + kRingLead;

    // Cover pending spans, but never overwrite one; a span may start before sample 0
    int64_t cap = INT64_MAX;
    for (size_t i = cutouts_received_; i < cutouts.size(); ++i) {
      if (cutouts[i].beam != beam) continue;
      const int64_t first = seq_diff(cutouts[i].span_start, 0);
      target = std::max(target, first + int64_t(cutouts[i].span_len));
      cap = std::min(cap, std::max(first, int64_t(feed.epoch)) + kHistDepth);
    }
    target = std::min({target, cap, feed.durable_cap});
    if (target > int64_t(feed.durable)) {
      write_ring(beam, uint64_t(target));
      feed.durable = uint64_t(target);
    }
  }
}

// Attribute a history-ring read to the pending cut-out whose span holds it
void Bench::note_history_read() {
  const uint64_t base = mem_cfg_.hist_base * kPageBytes;
  const uint64_t beam_bytes = uint64_t(kHistDepth) * dims_.channels;
  if (req_.araddr < base || req_.araddr >= base + beam_bytes * dims_.beams) return;
  const uint64_t offset = req_.araddr - base;
  const uint32_t beam = uint32_t(offset / beam_bytes);
  const uint64_t last = (offset % beam_bytes + uint64_t(req_.arlen + 1) * 64 - 1) / dims_.channels;
  const std::vector<Cutout>& cutouts = model_.cutouts();
  for (size_t i = cutouts_received_; i < cutouts.size(); ++i) {
    const Cutout& cutout = cutouts[i];
    if (cutout.beam != beam) continue;
    const uint64_t k = (last - cutout.span_start % kHistDepth + kHistDepth) % kHistDepth;
    if (k >= cutout.samples) continue;
    const uint64_t end = seq_wrap(int64_t(cutout.span_start + k + 1));
    auto found = read_end_.find(i);
    if (found == read_end_.end() || seq_less(found->second, end)) read_end_[i] = end;
    return;
  }
}

// Find the first sample of a cut-out that the DMA has not asked for, counting none before the epoch
uint64_t Bench::next_unread(size_t index) const {
  const Cutout& cutout = model_.cutouts().at(index);
  uint64_t next = seq_less(cutout.span_start, cutout.epoch) ? cutout.epoch : cutout.span_start;
  const auto found = read_end_.find(index);
  if (found != read_end_.end() && seq_less(next, found->second)) next = found->second;
  return next;
}

// Take the samples from the epoch on. A stale cut-out reads none, and one that
// timed out stops at its last request. A copy cut short by a restart may still
// issue the requests it had made, which the copy buffer bounds to 32 beats.
Readable Bench::readable(size_t index) const {
  const Cutout& cutout = model_.cutouts().at(index);
  const uint64_t spec_beats = (dims_.channels + 63) / 64;
  uint64_t to = cutout.samples;
  if (cut_short_.count(index) != 0) {
    to = std::min<uint64_t>(to, uint64_t(cutout.zero_from) + (kCopyBufferBeats + spec_beats - 1) / spec_beats);
  } else if (cutout.status != kCutComplete) {
    to = std::min<uint64_t>(to, cutout.zero_from);
  }
  const uint64_t before =
      seq_less(cutout.span_start, cutout.epoch) ? uint64_t(seq_diff(cutout.epoch, cutout.span_start)) : 0;
  return Readable{std::min(before, to), to};
}

// Check a history-ring read against the cut-outs still to complete
// Cut-outs are copied one at a time in admission order, so a read never goes
// to a cut-out before the one that took the last read. Within a cut-out every
// sample is read at most once.
void Bench::check_history_read() {
  const uint64_t base = mem_cfg_.hist_base * kPageBytes;
  const uint64_t beam_bytes = uint64_t(kHistDepth) * dims_.channels;
  if (req_.araddr < base || req_.araddr >= base + beam_bytes * dims_.beams) return;
  const uint64_t offset = req_.araddr - base;
  const uint32_t beam = uint32_t(offset / beam_bytes);
  const uint64_t beats = uint64_t(req_.arlen) + 1;
  const uint64_t first_slot = offset % beam_bytes / dims_.channels;
  const uint64_t count = (offset % beam_bytes + beats * 64 - 1) / dims_.channels - first_slot + 1;
  history_beats_ += beats;

  // Give the read to the first cut-out that can take it
  const std::vector<Cutout>& cutouts = model_.cutouts();
  for (size_t i = std::max(copy_index_, size_t(cutouts_received_)); i < cutouts.size(); ++i) {
    const Cutout& cutout = cutouts[i];
    if (cutout.beam != beam) continue;
    const uint64_t k = (first_slot + kHistDepth - cutout.span_start % kHistDepth) % kHistDepth;
    const Readable part = readable(i);
    if (k < part.from || k + count > part.to) continue;
    std::vector<uint8_t>& seen = samples_read_[i];
    seen.resize(cutout.samples);
    if (std::any_of(seen.begin() + k, seen.begin() + k + count, [](uint8_t read) { return read != 0; })) continue;
    std::fill(seen.begin() + k, seen.begin() + k + count, 1);
    beats_read_[i] += beats;
    copy_index_ = i;
    return;
  }

  // Name the first sample of the read
  std::string what = "history read of beam " + std::to_string(beam) + ", ring slots " + std::to_string(first_slot) +
                     " to " + std::to_string(first_slot + count - 1);
  for (size_t i = cutouts_received_; i < cutouts.size(); ++i) {
    const Cutout& cutout = cutouts[i];
    if (cutout.beam != beam) continue;
    const uint64_t k = (first_slot + kHistDepth - cutout.span_start % kHistDepth) % kHistDepth;
    if (k >= cutout.samples) continue;
    const uint64_t sample = seq_wrap(int64_t(cutout.span_start + k));
    const Readable part = readable(i);
    if (seq_less(sample, cutout.epoch)) {
      fail(what + ": sample " + std::to_string(sample) + " lies below the epoch " + std::to_string(cutout.epoch) +
           " of cut-out " + std::to_string(i));
    } else if (part.from == part.to && cut_short_.count(i) == 0) {
      fail(what + ": sample " + std::to_string(sample) + " belongs to cut-out " + std::to_string(i) +
           ", which reads nothing");
    } else {
      fail(what + ": sample " + std::to_string(sample) + " of cut-out " + std::to_string(i) +
           " is read twice or after the copy stopped");
    }
    return;
  }
  fail(what + " outside the span of every cut-out still to complete");
}

// Compare the beats read with the samples from the epoch on. A copy cut short
// by a restart is left out, because the requests it still had are not known.
void Bench::check_read_beats(size_t index) {
  samples_read_.erase(index);
  if (cut_short_.count(index) != 0) return;
  const Readable part = readable(index);
  const uint64_t want = (part.to - part.from) * ((dims_.channels + 63) / 64);
  const uint64_t got = beats_read_[index];
  if (got != want) {
    fail("cut-out " + std::to_string(index) + " of beam " + std::to_string(model_.cutouts()[index].beam) + " read " +
         std::to_string(got) + " beats of the history ring, expected " + std::to_string(want) + " for span samples " +
         std::to_string(part.from) + " to " + std::to_string(part.to));
  }
}

// Count the cycles spent waiting on durable data
// Only a next chunk above the durable position counts. A chunk ends on a 16-beat
// boundary of the ring. A cut-out held up by anything else does not count.
void Bench::cut_wait_step() {
  const std::vector<Cutout>& cutouts = model_.cutouts();
  size_t current = cutouts_received_;
  while (current < cutouts.size()) {
    const Cutout& cutout = cutouts[current];
    const uint64_t end = seq_wrap(int64_t(cutout.span_start + cutout.samples));
    if (cutout.status == kCutComplete && seq_less(next_unread(current), end)) break;
    ++current;
  }
  if (current < cutouts.size()) {
    const Cutout& cutout = cutouts[current];
    const uint64_t durable = beams_[cutout.beam].durable;
    const uint64_t read_end = next_unread(current);
    const bool moved = durable != durable_before_[cutout.beam] || current != cut_wait_index_ ||
                       read_end != cut_wait_read_end_;
    cut_wait_index_ = current;
    cut_wait_read_end_ = read_end;
    const uint64_t span_end = seq_wrap(int64_t(cutout.span_start + cutout.samples));
    const uint64_t spec_beats = (dims_.channels + 63) / 64;
    const uint64_t chunk = spec_beats >= 16 ? 1 : 16 / spec_beats;
    uint64_t chunk_end = seq_wrap(int64_t(read_end + chunk - read_end % chunk));
    if (seq_less(span_end, chunk_end)) chunk_end = span_end;
    const bool waiting = seq_less(read_end, span_end) && seq_less(durable, chunk_end);
    if (waiting && !moved && cut_wait_.count() == 0) cut_wait_began_ = cycle_;
    if (cut_wait_.step(waiting, moved)) {
      model_.cutout_timed_out(current, read_end);
      cut_wait_limit_cycle_ = cycle_;
      std::printf("  cycle %" PRIu64 ": cut-out %zu of beam %u has read nothing for %" PRIu64
                  " cycles, next sample %" PRIu64 ", durable %" PRIu64 "\n",
                  cycle_, current, cutout.beam, dims_.cut_wait_cycles, read_end, durable);
    }
  } else {
    cut_wait_.restart();
  }
  for (uint32_t beam = 0; beam < dims_.beams; ++beam) durable_before_[beam] = beams_[beam].durable;
}

void Bench::on_word(uint64_t word, bool last) {
  words_.push_back(word);
  const uint32_t kind = uint32_t(field(words_.front(), 56, 8));
  const uint32_t expected = kind < 5 ? kRecordWords[kind] : 0;
  if (expected == 0) {
    fail("record of unknown kind " + std::to_string(kind));
    words_.clear();
    return;
  }
  if (last != (words_.size() == expected) && (last || words_.size() >= expected)) {
    fail("tlast on word " + std::to_string(words_.size()) + " of a record of kind " + std::to_string(kind));
    words_.clear();
    return;
  }
  if (!last) return;
  on_record(words_);
  words_.clear();
  ++records_;
}

void Bench::on_record(const std::vector<uint64_t>& words) {
  const uint32_t kind = uint32_t(field(words[0], 56, 8));
  if (kind == 1) on_candidate(words);
  if (kind == 2) on_trigger(words);
  if (kind == 3) fail("resync record from a back end without resync input");
  if (kind == 4) on_cutout(words);
}

std::string describe(const Candidate& c) {
  char text[256];
  std::snprintf(text, sizeof text,
                "beam %u peak %" PRIu64 " u %u w %u snr %u members %u flags %u passes %u dm %u..%u time %" PRIu64
                "..%" PRIu64,
                c.beam, c.peak, c.dm, c.width, c.snr, c.members, c.flags, c.passes, c.dm_min, c.dm_max, c.first,
                c.last);
  return text;
}

std::string describe(const Trigger& t) {
  char text[256];
  std::snprintf(text, sizeof text,
                "beam %u peak %" PRIu64 " u %u w %u snr %u flags %u slot %u span %" PRIu64 " +%u", t.beam, t.peak,
                t.dm, t.width, t.snr, t.flags, t.slot, t.span_start, t.span_len);
  return text;
}

void Bench::on_candidate(const std::vector<uint64_t>& words) {
  Candidate got{};
  got.beam = uint32_t(field(words[0], 48, 8));
  got.peak = field(words[0], 0, 48);
  got.dm = uint32_t(field(words[1], 52, 12));
  got.width = uint32_t(field(words[1], 48, 4));
  got.snr = uint32_t(field(words[1], 32, 16));
  got.members = uint32_t(field(words[1], 16, 16));
  got.flags = uint32_t(field(words[1], 8, 8));
  got.passes = uint32_t(field(words[1], 0, 8));
  got.dm_min = uint32_t(field(words[2], 48, 12));
  got.first = field(words[2], 0, 48);
  got.dm_max = uint32_t(field(words[3], 48, 12));
  got.last = field(words[3], 0, 48);
  if (field(words[2], 60, 4) != 0 || field(words[3], 60, 4) != 0) fail("candidate reserved bits set");
  if (got.beam >= dims_.beams) {
    fail("candidate of beam " + std::to_string(got.beam));
    return;
  }

  // Match the next model candidate of the beam, allowing for queue-full drops
  const std::vector<Candidate>& expected = model_.candidates(got.beam);
  auto same = [&](const Candidate& c) {
    return c.peak == got.peak && c.dm == got.dm && c.width == got.width && c.snr == got.snr &&
           c.members == got.members && c.flags == got.flags && c.passes == got.passes && c.dm_min == got.dm_min &&
           c.dm_max == got.dm_max && c.first == got.first && c.last == got.last;
  };
  uint32_t& next = cand_next_[got.beam];
  uint32_t at = next;
  while (at < expected.size() && !same(expected[at])) ++at;
  if (at == expected.size()) {
    fail("candidate not expected: " + describe(got) +
         (next < expected.size() ? "; next expected " + describe(expected[next]) : "; none expected"));
    return;
  }
  cand_skipped_[got.beam] += at - next;
  next = at + 1;
  cand_received_[got.beam].push_back(Received{records_, at});

  // Time order per beam and epoch. A flush can release clusters of the old
  // epoch after the beam has already restarted.
  BeamFeed& feed = beams_[got.beam];
  const uint64_t epoch_count = expected[at].epoch_count;
  if (feed.have_peak && epoch_count == feed.peak_epoch_count && seq_less(got.peak, feed.last_peak)) {
    ++order_errors_;
    fail("candidate peak " + std::to_string(got.peak) + " of beam " + std::to_string(got.beam) +
         " before the previous " + std::to_string(feed.last_peak));
  }
  feed.have_peak = true;
  feed.last_peak = got.peak;
  feed.peak_epoch_count = epoch_count;
}

void Bench::on_trigger(const std::vector<uint64_t>& words) {
  Trigger got{};
  got.beam = uint32_t(field(words[0], 48, 8));
  got.peak = field(words[0], 0, 48);
  got.dm = uint32_t(field(words[1], 52, 12));
  got.width = uint32_t(field(words[1], 48, 4));
  got.snr = uint32_t(field(words[1], 32, 16));
  got.flags = uint32_t(field(words[1], 24, 8));
  got.slot = uint32_t(field(words[1], 16, 8));
  got.span_len = uint32_t(field(words[2], 48, 16));
  got.span_start = field(words[2], 0, 48);
  if (field(words[1], 0, 16) != 0) fail("trigger reserved bits set");
  if (got.beam >= dims_.beams) {
    fail("trigger of beam " + std::to_string(got.beam));
    return;
  }
  const std::vector<Trigger>& expected = model_.triggers(got.beam);
  auto same = [&](const Trigger& t) {
    return t.peak == got.peak && t.dm == got.dm && t.width == got.width && t.snr == got.snr &&
           t.flags == got.flags && t.slot == got.slot && t.span_len == got.span_len &&
           t.span_start == got.span_start;
  };
  uint32_t& next = trig_next_[got.beam];
  uint32_t at = next;
  while (at < expected.size() && !same(expected[at])) ++at;
  if (at == expected.size()) {
    fail("trigger not expected: " + describe(got) +
         (next < expected.size() ? "; next expected " + describe(expected[next]) : "; none expected"));
    return;
  }
  trig_skipped_[got.beam] += at - next;
  next = at + 1;
  trig_received_[got.beam].push_back(Received{records_, at});
}

void Bench::on_cutout(const std::vector<uint64_t>& words) {
  const uint32_t beam = uint32_t(field(words[0], 48, 8));
  const uint64_t peak = field(words[0], 0, 48);
  const uint32_t status = uint32_t(field(words[1], 56, 8));
  const uint32_t slot = uint32_t(field(words[1], 48, 8));
  const uint64_t span_start = field(words[1], 0, 48);
  const uint32_t span_len = uint32_t(field(words[2], 48, 16));
  const uint64_t bytes = field(words[2], 0, 32);
  const std::vector<Cutout>& expected = model_.cutouts();
  if (cutouts_received_ >= expected.size()) {
    fail("cut-out completion not expected: beam " + std::to_string(beam) + " peak " + std::to_string(peak));
    return;
  }
  const Cutout& want = expected[cutouts_received_++];
  cutouts_complete_ += status == kCutComplete;
  const uint64_t want_bytes = uint64_t(want.samples) * dims_.channels;
  cutout_done_cycle_ = cycle_;
  if (beam != want.beam || peak != want.peak || status != want.status || slot != want.slot ||
      span_start != want.span_start || span_len != want.span_len || bytes != want_bytes) {
    char text[320];
    std::snprintf(text, sizeof text,
                  "cut-out completion beam %u peak %" PRIu64 " status %u slot %u span %" PRIu64 " +%u bytes %" PRIu64
                  ", expected beam %u peak %" PRIu64 " status %u slot %u span %" PRIu64 " +%u bytes %" PRIu64,
                  beam, peak, status, slot, span_start, span_len, bytes, want.beam, want.peak, want.status,
                  want.slot, want.span_start, want.span_len, want_bytes);
    fail(text);
    return;
  }

  // Compare every byte of the slot with the ring
  const uint64_t base = (mem_cfg_.cutout_base + uint64_t(want.slot) * mem_cfg_.cutout_slot_size) * kPageBytes;
  std::vector<int8_t> spectrum(dims_.channels);
  uint64_t wrong = 0;
  for (uint32_t k = 0; k < want.samples; ++k) {
    const uint64_t s = seq_wrap(int64_t(want.span_start) + k);
    if (seq_less(s, want.epoch) || k >= want.zero_from) {
      std::fill(spectrum.begin(), spectrum.end(), 0);
    } else {
      sky_.spectrum(beam, s, spectrum.data(), want.epoch);
    }
    for (uint32_t c = 0; c < dims_.channels; ++c) {
      const uint64_t addr = base + uint64_t(k) * dims_.channels + c;
      if (mem_->peek(addr) != uint8_t(spectrum[c])) {
        if (wrong == 0) {
          fail("cut-out slot " + std::to_string(want.slot) + " sample " + std::to_string(s) + " channel " +
               std::to_string(c) + " holds " + hex(mem_->peek(addr)) + ", expected " + hex(uint8_t(spectrum[c])));
        }
        ++wrong;
      }
    }
  }
  cutout_bytes_checked_ += want_bytes;
  check_read_beats(cutouts_received_ - 1);
}

void Bench::on_det() {
  Vmfrb_be_tb& t = *top_;
  ++dets_seen_;
  if (det_queue_.empty()) {
    fail("detection stream item not expected");
    return;
  }
  const ExpectedDet want = det_queue_.front();
  det_queue_.pop_front();
  const bool block_end = t.tb_det_block_end;
  const uint64_t end_seq = t.tb_det_block_end_seq;
  const uint64_t time = t.tb_det_time;
  char text[400];
  if (block_end != want.block_end || t.tb_det_beam != want.beam || t.tb_det_pass != want.pass) {
    std::snprintf(text, sizeof text,
                  "detection stream: block_end %u beam %u pass %u u %u time %" PRIu64
                  ", expected block_end %u beam %u pass %u u %u time %" PRIu64,
                  unsigned(block_end), unsigned(t.tb_det_beam), unsigned(t.tb_det_pass), unsigned(t.tb_det_dm), time,
                  unsigned(want.block_end), want.beam, want.pass, want.det.dm, want.det.time);
    fail(text);
    return;
  }
  if (t.tb_det_time_link != want.cfg.time_link || t.tb_det_cand_rate != want.cfg.cand_rate) {
    fail("detection stream: block settings differ from the block's bank");
  }
  if (block_end) {
    if (end_seq != want.end_seq || bool(t.tb_det_first) != want.first) {
      std::snprintf(text, sizeof text,
                    "block end of beam %u pass %u: end %" PRIu64 " first %u, expected end %" PRIu64 " first %u",
                    want.beam, want.pass, end_seq, unsigned(t.tb_det_first), want.end_seq, unsigned(want.first));
      fail(text);
    }
    return;
  }
  ++det_width_[want.det.width];
  if (t.tb_det_dm != want.det.dm || t.tb_det_width != want.det.width || time != want.det.time ||
      t.tb_det_snr != want.det.snr || t.tb_det_trig_thresh != want.det.trig_thresh) {
    std::snprintf(text, sizeof text,
                  "detection beam %u pass %u: u %u w %u time %" PRIu64 " snr %u trig_thresh %u, expected u %u w %u time "
                  "%" PRIu64 " snr %u trig_thresh %u",
                  want.beam, want.pass, unsigned(t.tb_det_dm), unsigned(t.tb_det_width), time,
                  unsigned(t.tb_det_snr), unsigned(t.tb_det_trig_thresh), want.det.dm, want.det.width,
                  want.det.time, want.det.snr, want.det.trig_thresh);
    fail(text);
  }
}

void Bench::check_plane(FedBlock& block, const char* when) {
  block.checked = true;
  const int64_t n = int64_t(block.start / kBlock);
  const uint32_t base = first_row(dims_, block.pass);
  for (uint32_t r = 0; r < block.plane.size(); ++r) {
    const uint64_t addr = model_.plane_addr(block.beam, uint32_t(n % kPlaneSlots), base + r);
    for (uint32_t j = 0; j < kBlock; ++j) {
      const uint8_t got = mem_->peek(addr + j);
      if (got != block.plane[r][j]) {
        char text[256];
        std::snprintf(text, sizeof text,
                      "plane %s: beam %u pass %u block %" PRId64 " trial %u sample %u holds %s, expected %s", when,
                      block.beam, block.pass, n, base + r, j, hex(got).c_str(), hex(block.plane[r][j]).c_str());
        fail(text);
        return;
      }
    }
  }
}

void Bench::on_block_done() {
  if (blocks_done_ >= fed_.size()) {
    fail("block done strobe without a block");
    return;
  }
  FedBlock& block = fed_[blocks_done_++];

  // The slot of the block before has its write completion by now
  if (block.previous >= 0 && !fed_[block.previous].checked) check_plane(fed_[block.previous], "at the next block");
}

bool Bench::quiet() const {
  return row_queue_.empty() && det_queue_.empty() && blocks_done_ == fed_.size() && idle_run_ >= kQuietCycles &&
         words_.empty();
}

bool Bench::all_done() const { return cutouts_received_ == model_.cutouts().size(); }

bool Bench::run_until(uint64_t limit, bool (Bench::*done)() const) {
  const uint64_t stop = cycle_ + limit;
  while (!(this->*done)()) {
    if (cycle_ >= stop || cycle_ >= cycle_limit_) {
      fail("cycle limit reached, " + std::to_string(fed_.size() - blocks_done_) + " blocks not done");
      return false;
    }
    if (failures_ > 50 || stalled_) return false;
    clock();
  }
  return true;
}

void Bench::final_checks() {
  if (checked_) return;
  checked_ = true;

  // Drain everything still under way
  hold_output_ = false;
  run_until(4000000, &Bench::fed_and_quiet);
  const uint64_t stop = cycle_ + 2000000;
  while ((!all_done() || !quiet()) && cycle_ < stop && cycle_ < cycle_limit_ && failures_ <= 50 && !stalled_) clock();
  if (!all_done()) {
    fail(std::to_string(model_.cutouts().size() - cutouts_received_) + " cut-out completions missing");
  }
  if (stalled_) std::printf("  test stalled, checks of records and counters are partial\n");

  // Plane slots that no later block overwrote
  std::map<std::pair<uint32_t, uint32_t>, uint32_t> seen;
  for (int64_t i = int64_t(fed_.size()) - 1; i >= 0; --i) {
    FedBlock& block = fed_[i];
    const uint32_t slot_bit = 1u << ((block.start / kBlock) % kPlaneSlots);
    uint32_t& mask = seen[{block.beam, block.pass}];
    if (mask & slot_bit) continue;
    mask |= slot_bit;
    if (!block.checked && size_t(i) < blocks_done_) check_plane(block, "at the end");
  }

  // Records not received are queue-full drops
  uint64_t cand_skipped = 0;
  uint64_t trig_skipped = 0;
  for (uint32_t beam = 0; beam < dims_.beams; ++beam) {
    cand_skipped += cand_skipped_[beam] + (model_.candidates(beam).size() - cand_next_[beam]);
    trig_skipped += trig_skipped_[beam] + (model_.triggers(beam).size() - trig_next_[beam]);
  }
  const Counts& counts = model_.counts();
  uint64_t cand_received = 0;
  uint64_t trig_received = 0;
  for (uint32_t beam = 0; beam < dims_.beams; ++beam) {
    cand_received += cand_received_[beam].size();
    trig_received += trig_received_[beam].size();
  }
  auto compare = [&](const char* name, uint64_t got, uint64_t want) {
    if (got != want) fail(std::string(name) + " " + std::to_string(got) + ", expected " + std::to_string(want));
  };
  compare("block done strobes", blocks_done_, fed_.size());
  compare("candidate strobes", events_.candidate, cand_received);
  compare("trigger strobes", events_.trigger, trig_received);
  compare("cand_drop_rate strobes", events_.cand_drop_rate, counts.cand_drop_rate);
  compare("trig_drop_rate strobes", events_.trig_drop_rate, counts.trig_drop_rate);
  compare("cand_drop_full strobes", events_.cand_drop_full, cand_skipped);
  compare("trig_drop_full strobes", events_.trig_drop_full, trig_skipped);
  compare("cluster_evict strobes", events_.evict, counts.evict);
  compare("late_drop strobes", events_.late_drop, counts.late_drop);
  compare("cutout_refused strobes", events_.cutout_refused, counts.refused_time + counts.refused_slot);
  compare("cutout_done strobes", events_.cutout_done, cutouts_complete_);
  compare("cutout_incomplete strobes", events_.cutout_incomplete, counts.cut_incomplete);
  if (top_->tb_cutout_timeout_wired) compare("cutout_timeout strobes", events_.cutout_timeout, counts.cut_timeout);
  compare("CUTOUT_FILL", top_->tb_cutout_fill, model_.fill());

  // A trigger leaves before the candidate of its cluster
  for (uint32_t beam = 0; beam < dims_.beams; ++beam) {
    std::map<uint32_t, uint64_t> trigger_at;
    for (const Received& r : trig_received_[beam]) trigger_at[r.index] = r.position;
    for (const Received& r : cand_received_[beam]) {
      for (uint32_t index : model_.candidates(beam)[r.index].triggers) {
        const auto found = trigger_at.find(index);
        if (found != trigger_at.end() && found->second > r.position) {
          ++order_errors_;
          fail("candidate of beam " + std::to_string(beam) + " left before the trigger of its cluster");
        }
      }
    }
  }
  if (mem_->protocol_errors() != 0) fail("AXI4 protocol: " + mem_->first_error());
}

int Bench::finish(const std::string& figures) {
  final_checks();
  const Counts& counts = model_.counts();
  uint64_t cand_received = 0;
  uint64_t trig_received = 0;
  for (uint32_t beam = 0; beam < dims_.beams; ++beam) {
    cand_received += cand_received_[beam].size();
    trig_received += trig_received_[beam].size();
  }
  char text[768];
  std::snprintf(text, sizeof text,
                "cycles %" PRIu64 ", blocks %zu, rows %" PRIu64 ", detections %" PRIu64 "/%" PRIu64
                ", candidates %" PRIu64 "/%" PRIu64 ", triggers %" PRIu64 "/%" PRIu64 ", cut-outs %u/%zu (%" PRIu64
                " bytes compared), drops rate %" PRIu64 "+%" PRIu64 " full %" PRIu64 "+%" PRIu64
                ", evictions %" PRIu64 ", late %" PRIu64 ", refused time %" PRIu64 " slot %" PRIu64,
                cycle_, fed_.size(), rows_sent_, dets_seen_ - blocks_done_, counts.detections, cand_received,
                counts.candidates, trig_received, counts.triggers, cutouts_received_, model_.cutouts().size(),
                cutout_bytes_checked_, events_.cand_drop_rate, events_.trig_drop_rate, events_.cand_drop_full,
                events_.trig_drop_full, events_.evict, events_.late_drop, counts.refused_time, counts.refused_slot);
  std::printf("  %s\n", text);
  if (!figures.empty()) std::printf("  %s\n", figures.c_str());
  if (failures_ == 0) {
    std::printf("PASS be_%s\n", test_.c_str());
    return 0;
  }
  std::printf("FAIL be_%s: %" PRIu64 " errors, first at %s\n", test_.c_str(), failures_, first_failure_.c_str());
  return 1;
}

std::vector<Candidate> Bench::received_candidates(uint32_t beam) const {
  std::vector<Candidate> found;
  for (const Received& r : cand_received_[beam]) found.push_back(model_.candidates(beam)[r.index]);
  return found;
}

std::vector<Candidate> Bench::near(uint32_t beam, uint64_t time, int64_t reach) const {
  std::vector<Candidate> found;
  for (const Candidate& c : received_candidates(beam)) {
    if (std::abs(seq_diff(c.peak, time)) <= reach) found.push_back(c);
  }
  return found;
}

// Noise in every beam from unaligned epochs
int Bench::test_noise() {
  model_.collect_noise_from(kWarmUp + 512);
  apply_reset();
  for (uint32_t beam = 0; beam < dims_.beams; ++beam) start_beam(beam, 41 * beam, kWarmUp + 2048 + 511);
  std::printf("  4 beams of noise, 4,608 samples each\n");
  run_until(cycle_limit_, &Bench::fed_and_quiet);
  std::printf("  fed at cycle %" PRIu64 "\n", cycle_);
  final_checks();

  // Expect Gaussian false alarms over every boxcar value that may report
  const double threshold = cfg_.trial_thresh / 256.0;
  const double evaluations = double(model_.counts().evaluations);
  const double expected = evaluations * 0.5 * std::erfc(threshold / std::sqrt(2.0));
  std::printf("  Gaussian false-alarm expectation at S/N %.2f over %.4g boxcar values: %.3g\n", threshold,
              evaluations, expected);

  std::array<uint64_t, kWidths> per_width{};
  uint64_t received = 0;
  for (uint32_t beam = 0; beam < dims_.beams; ++beam) {
    for (const Candidate& c : received_candidates(beam)) {
      ++per_width[c.width];
      ++received;
    }
  }
  const uint64_t found = std::max<uint64_t>(received, model_.counts().candidates);
  std::string figures = "candidates per width:";
  for (uint64_t count : per_width) figures += " " + std::to_string(count);
  figures += "; detections per width:";
  for (uint64_t count : det_width_) figures += " " + std::to_string(count);
  figures += "; boxcar noise sigma per width:";
  bool unit = true;
  for (const WidthStats& stats : model_.noise()) {
    char text[16];
    std::snprintf(text, sizeof text, " %.2f", stats.sigma() / 256.0);
    figures += text;
    unit = unit && stats.sigma() > 0.8 * 256 && stats.sigma() < 1.2 * 256;
  }
  if (double(found) > expected) {
    char text[160];
    std::snprintf(text, sizeof text, "%" PRIu64 " candidates from noise alone, Gaussian expectation %.3g", found,
                  expected);
    fail(text);
  }
  if (!unit) fail("boxcar noise sigma outside 0.8 to 1.2");
  return finish(figures);
}

// Pulses of S/N 12 to 200 and widths 1 to 64, dispersed and in single rows
int Bench::test_pulses() {
  apply_reset();
  struct Plan {
    uint32_t beam;
    bool dispersed;
    uint64_t time;
    uint32_t dm;
    uint32_t width;
    double snr;
  };
  std::vector<Plan> plans;
  const double snrs[] = {12, 25, 50, 100, 200};
  const uint32_t widths[] = {1, 4, 16, 64, 2, 8, 32, 3, 12, 48};
  for (uint32_t i = 0; i < 10; ++i) {
    plans.push_back(Plan{i % 2, true, kWarmUp + 400 + 900 * (i / 2), 20 + 23 * i, widths[i], snrs[i % 5]});
    plans.push_back(Plan{2 + i % 2, false, 200 + 300 * (i / 2), 5 + 25 * i, std::min<uint32_t>(widths[i], 32),
                         snrs[(i + 2) % 5]});
  }
  sky_.set_mode(2, BeamMode::rows);
  sky_.set_mode(3, BeamMode::rows);
  for (const Plan& plan : plans) {
    if (plan.dispersed) {
      const double amplitude = sky_.dispersed_amplitude_for(plan.snr, plan.dm, plan.width);
      sky_.add_pulse(Pulse{plan.beam, plan.time, plan.dm, plan.width, amplitude});
    } else {
      const Trial trial = trial_of(dims_, plan.dm);
      const double amplitude = sky_.row_amplitude_for(plan.snr, plan.dm, plan.width);
      sky_.add_row_pulse(RowPulse{plan.beam, plan.dm, plan.time >> trial.pass, plan.width, amplitude});
    }
  }
  const uint64_t end_dispersed = kWarmUp + 400 + 900 * 5 + 600;
  start_beam(0, 0, end_dispersed);
  start_beam(1, 0, end_dispersed);
  start_beam(2, 0, 200 + 300 * 5 + 400);
  start_beam(3, 0, 200 + 300 * 5 + 400);
  std::printf("  10 dispersed pulses in beams 0 and 1, 10 single-row pulses in beams 2 and 3\n");
  run_until(cycle_limit_, &Bench::fed_and_quiet);
  final_checks();

  // Judge each pulse against the ideal S/N of what was injected
  std::string figures = "pulse ideal->found(candidates):";
  std::string misses;
  std::string over;
  uint32_t recovered = 0;
  for (const Plan& plan : plans) {
    // A boxcar's time is its last sample, so look from the pulse start to past its end
    const int64_t extent = int64_t(plan.width) << trial_of(dims_, plan.dm).pass;
    const int64_t reach = (plan.dispersed ? 400 : 100) + extent / 2;
    const std::vector<Candidate> found = near(plan.beam, plan.time + extent / 2, reach);
    double best = 0;
    for (const Candidate& c : found) best = std::max(best, c.snr / 256.0);
    double ideal = 0;
    if (plan.dispersed) {
      ideal = sky_.ideal_snr(Pulse{plan.beam, plan.time, plan.dm, plan.width, 0});
    } else {
      const Trial trial = trial_of(dims_, plan.dm);
      const double amplitude = sky_.row_amplitude_for(plan.snr, plan.dm, plan.width);
      ideal = sky_.ideal_snr(RowPulse{plan.beam, plan.dm, plan.time >> trial.pass, plan.width, amplitude});
    }
    char text[96];
    std::snprintf(text, sizeof text, " %c%u/W%u %.1f->%.1f(%zu)", plan.dispersed ? 'd' : 'r', plan.dm, plan.width,
                  ideal, best, found.size());
    figures += text;
    if (best >= 0.8 * ideal) {
      ++recovered;
    } else {
      std::snprintf(text, sizeof text, "\n    beam %u trial %u width %u at %" PRIu64 ": ideal %.2f, found %.2f (%.0f%%)",
                    plan.beam, plan.dm, plan.width, plan.time, ideal, best, 100.0 * best / ideal);
      misses += text;
    }
    if (best > 1.25 * ideal) {
      std::snprintf(text, sizeof text, " beam %u trial %u width %u ideal %.2f found %.2f", plan.beam, plan.dm,
                    plan.width, ideal, best);
      over += text;
    }
  }

  const double share = double(recovered) / double(plans.size());
  std::printf("  %u of %zu pulses reach 80%% of their ideal S/N (%.0f%%, 95%% needed)\n", recovered, plans.size(),
              100.0 * share);
  if (!misses.empty()) std::printf("  misses:%s\n", misses.c_str());
  if (share < 0.95) fail(std::to_string(plans.size() - recovered) + " pulses below 80% of their ideal S/N");
  if (!over.empty()) fail("pulses reported above 1.25 of their ideal S/N:" + over);
  return finish(figures);
}

// One pulse across the pass-0 and pass-1 boundary
int Bench::test_straddle() {
  apply_reset();
  const uint64_t time = kWarmUp + 500;
  sky_.add_pulse(Pulse{0, time, dims_.delays - 1, 4, sky_.amplitude_for(40, 4)});
  sky_.add_pulse(Pulse{1, time + 37, dims_.delays, 6, sky_.amplitude_for(30, 6)});
  start_beam(0, 0, kWarmUp + 1535);
  start_beam(1, 0, kWarmUp + 1535);
  std::printf("  pulses at trials %u and %u\n", dims_.delays - 1, dims_.delays);
  run_until(cycle_limit_, &Bench::fed_and_quiet);
  final_checks();
  std::string figures;
  for (uint32_t beam = 0; beam < 2; ++beam) {
    const std::vector<Candidate> found = near(beam, time, 400);
    figures += "beam " + std::to_string(beam) + ": " + std::to_string(found.size()) + " candidates";
    for (const Candidate& c : found) figures += " [" + describe(c) + "]";
    figures += "; ";
    uint32_t across = 0;
    for (const Candidate& c : found) {
      if (c.dm_min <= dims_.delays - 1 && c.dm_max >= dims_.delays) across += (c.passes & 3) == 3 ? 1 : 100;
    }
    if (across != 1) fail("beam " + std::to_string(beam) + ": the pulse is not one candidate with passes 0 and 1");
  }
  return finish(figures);
}

// A pulse of 200 samples, wider than the widest boxcar of pass 0
int Bench::test_wide() {
  apply_reset();
  const uint64_t time = kWarmUp + 500;
  sky_.add_pulse(Pulse{0, time, 60, 200, sky_.amplitude_for(50, 200)});
  start_beam(0, 0, kWarmUp + 2047);
  std::printf("  pulse of 200 samples at trial 60\n");
  run_until(cycle_limit_, &Bench::fed_and_quiet);
  final_checks();
  const std::vector<Candidate> found = near(0, time + 100, 500);
  std::string figures = std::to_string(found.size()) + " candidates:";
  for (const Candidate& c : found) figures += " [" + describe(c) + "]";
  if (found.empty()) {
    fail("wide pulse not found");
  } else {
    const Candidate* best = &found[0];
    for (const Candidate& c : found) {
      if (c.snr > best->snr) best = &c;
    }
    const uint32_t pass = trial_of(dims_, best->dm).pass;
    if (width_code(pass, best->width) < 12 || !(best->passes & 4)) {
      fail("the brightest candidate of the wide pulse has no width above 64 samples or no pass-2 member");
    }
  }
  return finish(figures);
}

// Every channel of beam 1 masked, so its rows are zero
int Bench::test_masked() {
  apply_reset();
  sky_.set_mode(1, BeamMode::zero);
  for (uint32_t beam = 0; beam < dims_.beams; ++beam) {
    sky_.add_pulse(Pulse{beam, kWarmUp + 300, 50, 8, sky_.amplitude_for(40, 8)});
    start_beam(beam, 0, kWarmUp + 1023);
  }
  std::printf("  beam 1 all zero, pulses of S/N 40 in every beam\n");
  run_until(cycle_limit_, &Bench::fed_and_quiet);
  final_checks();
  uint64_t masked_dets = 0;
  for (const Detection& det : model_.detections()) masked_dets += det.beam == 1;
  const size_t masked_cands = received_candidates(1).size();
  std::string figures = "beam 1: " + std::to_string(masked_dets) + " detections, " + std::to_string(masked_cands) +
                        " candidates; other beams:";
  for (uint32_t beam : {0u, 2u, 3u}) figures += " " + std::to_string(near(beam, kWarmUp + 300, 400).size());
  if (masked_dets != 0 || masked_cands != 0) fail("detections from the masked beam");
  for (uint32_t u = 0; u < dims_.rows(); ++u) {
    if (model_.stat_scale(1, u) != kScaleFloor || model_.stat_mean(1, u) != 0) {
      fail("model statistics of the masked beam are not at the floor");
      break;
    }
  }
  return finish(figures);
}

// Spikes in every other row of every beam, output held for 200 sample periods
int Bench::test_flood() {
  cfg_.time_link = 0;
  cfg_.dm_link = 0;
  cfg_.width_link = 0;
  cfg_.cand_rate = 0xFFFF;
  cfg_.trig_rate = 0xFFFF;
  mem_cfg_.cutout_slots = 16;
  apply_reset();
  const uint64_t flood_start = 256;
  const uint64_t flood_end = flood_start + 320;
  for (uint32_t beam = 0; beam < dims_.beams; ++beam) {
    sky_.set_mode(beam, BeamMode::rows);
    for (uint32_t u = 0; u < dims_.rows(); u += 2) {
      const uint32_t pass = trial_of(dims_, u).pass;
      for (uint64_t t = flood_start; t < flood_end; t += 32) {
        const uint64_t at = (t + rng_() % 32) >> pass;
        const double snr = 9 + double(rng_() % 16);
        sky_.add_row_pulse(RowPulse{beam, u, at, 1, snr * sky_.row_sigma(u)});
      }
    }
    start_beam(beam, 0, flood_end + 511);
  }
  std::printf("  spikes in every other trial of every beam from sample %" PRIu64 " to %" PRIu64 "\n", flood_start,
              flood_end);

  // Hold the output while the back end processes 200 sample periods of the flood
  auto reached = [&](uint64_t seq) {
    for (uint32_t beam = 0; beam < dims_.beams; ++beam) {
      if (beams_[beam].fed_end < seq) return false;
    }
    return true;
  };
  while (!reached(flood_start) && cycle_ < cycle_limit_ && failures_ <= 50 && !stalled_) clock();
  hold_output_ = true;
  const uint64_t held_from = cycle_;
  while (!reached(flood_start + 200 + 128) && cycle_ < cycle_limit_ && failures_ <= 50 && !stalled_) clock();
  while (blocks_done_ < fed_.size() && cycle_ < cycle_limit_ && failures_ <= 50 && !stalled_) clock();
  hold_output_ = false;
  const uint64_t held = cycle_ - held_from;
  std::printf("  output held for %" PRIu64 " cycles\n", held);
  run_until(cycle_limit_, &Bench::fed_and_quiet);
  final_checks();
  char text[160];
  std::snprintf(text, sizeof text, "output held %" PRIu64 " cycles; order errors %" PRIu64, held, order_errors_);
  if (events_.cand_drop_full == 0) fail("the flood did not fill the candidate queue");
  return finish(text);
}

// Cut-outs admitted, refused by the slot rule and the time rule, slots released late
int Bench::test_cutout() {
  cfg_.trig_rate = 9;
  cfg_.rate_window = 0x8000;
  mem_cfg_.cutout_slots = 4;
  mem_cfg_.cutout_slot_size = 4;
  apply_reset();
  sky_.set_mode(0, BeamMode::rows);
  sky_.set_mode(1, BeamMode::rows);
  const uint64_t epoch = 500;

  // Bright single-row pulses in beam 0, one every 300 samples once every group of pass 2 reports
  const uint32_t dms[] = {100, 10, 200, 60, 150, 30, 250, 90, 5};
  std::vector<uint64_t> times;
  for (uint32_t i = 0; i < 9; ++i) {
    const uint64_t time = epoch + 1140 + 300 * i;
    const Trial trial = trial_of(dims_, dms[i]);
    sky_.add_row_pulse(RowPulse{0, dms[i], time >> trial.pass, 2, 40 * sky_.row_sigma(dms[i])});
    times.push_back(time);
  }

  // Pulses 0 to 4 fill the four slots and meet the slot rule
  start_beam(0, epoch, times[4] + 290);
  run_until(cycle_limit_, &Bench::fed_and_quiet);
  std::printf("  phase 1 at cycle %" PRIu64 ": fill %u, admitted %" PRIu64 ", refused by slot %" PRIu64 "\n", cycle_,
              model_.fill(), model_.counts().admitted, model_.counts().refused_slot);
  run_until(2000000, &Bench::settled);

  // Release the slots late, then pulses 5 to 8 reuse them until the rate limit
  set_release(model_.fill());
  beams_[0].end = times[8] + 290;
  run_until(cycle_limit_, &Bench::fed_and_quiet);
  run_until(2000000, &Bench::settled);
  std::printf("  phase 2 at cycle %" PRIu64 ": fill %u, admitted %" PRIu64 ", rate drops %" PRIu64 "\n", cycle_,
              model_.fill(), model_.counts().admitted, model_.counts().trig_drop_rate);

  // Beam 1 owes a trigger when it restarts 15,000 samples later, so the time rule refuses it
  set_release(model_.fill());
  const uint64_t pulse = 1000;
  sky_.add_row_pulse(RowPulse{1, 40, pulse, 2, 40 * sky_.row_sigma(40)});
  start_beam(1, 0, pulse + 31);
  run_until(cycle_limit_, &Bench::fed_and_quiet);
  start_beam(1, pulse + 15000, pulse + 15000 + 255);
  run_until(cycle_limit_, &Bench::fed_and_quiet);
  std::printf("  phase 3 at cycle %" PRIu64 ": refused by time %" PRIu64 "\n", cycle_,
              model_.counts().refused_time);
  final_checks();

  const Counts& counts = model_.counts();
  char text[200];
  std::snprintf(text, sizeof text,
                "admitted %" PRIu64 " (truncated %" PRIu64 "), refused by slot %" PRIu64 ", by time %" PRIu64
                ", rate drops %" PRIu64,
                counts.admitted, counts.truncated, counts.refused_slot, counts.refused_time, counts.trig_drop_rate);
  if (counts.refused_slot == 0 || counts.refused_time == 0 || counts.trig_drop_rate == 0 || counts.truncated == 0 ||
      counts.admitted < 5) {
    fail("the test did not reach every admission outcome");
  }
  return finish(text);
}

// A span that never becomes durable times out, and a beam that restarts cuts its copy short
int Bench::test_cutout_wait() {
  cfg_.trig_rate = 1;
  apply_reset();
  sky_.set_mode(0, BeamMode::rows);
  sky_.set_mode(1, BeamMode::rows);
  const uint64_t pulse = 600;
  const uint32_t trial = 40;
  for (uint32_t beam = 0; beam < 2; ++beam) {
    sky_.add_row_pulse(RowPulse{beam, trial, pulse, 2, 40 * sky_.row_sigma(trial)});
  }

  // Hold the durable position of beam 0 inside the span
  std::printf("  beam 0: pulse at %" PRIu64 ", durable position held there\n", pulse);
  beams_[0].durable_cap = int64_t(pulse);
  start_beam(0, 0, 1023);
  run_until(4000000, &Bench::settled);
  if (model_.cutouts().size() != 1) fail("beam 0 did not admit exactly one cut-out");
  if (!model_.cutouts().empty()) {
    const Cutout& held = model_.cutouts()[0];
    std::printf("  span %" PRIu64 " +%u, status %u at cycle %" PRIu64 ", wait began at %" PRIu64 "\n",
                held.span_start, held.span_len, held.status, cutout_done_cycle_, cut_wait_began_);
    if (held.status != kCutTimedOut) fail("the harness did not see the DMA wait out CUT_WAIT_CYCLES");
    const int64_t waited = int64_t(cutout_done_cycle_) - int64_t(cut_wait_began_);
    if (cutouts_received_ == 1 && (waited < int64_t(dims_.cut_wait_cycles) - 256 ||
                                   waited > int64_t(dims_.cut_wait_cycles) + 8192)) {
      fail("timed-out completion " + std::to_string(waited) + " cycles after the wait began, expected " +
           std::to_string(dims_.cut_wait_cycles));
    }
  }
  beams_[0].durable_cap = INT64_MAX;

  // Hold beam 1 likewise, then restart it while the DMA waits
  std::printf("  beam 1: pulse at %" PRIu64 ", restarted while the DMA waits\n", pulse);
  beams_[1].durable_cap = int64_t(pulse);
  start_beam(1, 0, 1023);
  const size_t index = model_.cutouts().size();
  auto waited = [&]() {
    return model_.cutouts().size() > index && cut_wait_index_ == index && cut_wait_.count() >= 2000;
  };
  while (!waited() && cycle_ < cycle_limit_ && failures_ <= 50 && !stalled_) clock();
  if (!waited()) fail("the DMA did not stop reading beam 1 at the held position");
  std::printf("  restart of beam 1 at cycle %" PRIu64 ", wait counter %" PRIu64 "\n", cycle_, cut_wait_.count());
  beams_[1].durable_cap = INT64_MAX;
  start_beam(1, 20000, 20000 + 255);
  run_until(4000000, &Bench::settled);
  final_checks();

  const Counts& counts = model_.counts();
  char text[160];
  std::snprintf(text, sizeof text, "admitted %" PRIu64 ", timed out %" PRIu64 ", incomplete %" PRIu64
                ", timeout strobes %" PRIu64 "%s",
                counts.admitted, counts.cut_timeout, counts.cut_incomplete, events_.cutout_timeout,
                top_->tb_cutout_timeout_wired ? "" : " (no timeout port)");
  if (counts.cut_timeout != 1 || counts.cut_incomplete != 1) fail("the test did not reach both outcomes");
  if (!top_->tb_cutout_timeout_wired) fail("the cut-out unit has no timeout event, CNT_CUTOUT_TIMEOUT is not checked");
  return finish(text);
}

// A trigger still owed when its beam restarts comes from a cluster of the old
// epoch, so its slot is all zeros and it completes as incomplete. Beam 0 goes
// back 1,100 samples before its pulse, and then 5,000 samples ahead of the next.
int Bench::test_cutout_epoch() {
  cfg_.time_link = 600;
  cfg_.max_window = 4000;
  apply_reset();
  sky_.set_mode(0, BeamMode::rows);
  const uint32_t trial = 40;
  const uint64_t first_pulse = 1500;
  const uint64_t back = first_pulse - 1100;
  const uint64_t second_pulse = back + 1800;
  const uint64_t ahead = second_pulse + 5000;
  for (const uint64_t pulse : {first_pulse, second_pulse}) {
    sky_.add_row_pulse(RowPulse{0, trial, pulse, 2, 40 * sky_.row_sigma(trial)});
  }

  // Stop each run while the time link still holds the trigger back
  std::printf("  pulse at %" PRIu64 ", then a restart back to %" PRIu64 "\n", first_pulse, back);
  start_beam(0, 0, first_pulse + 300);
  run_until(cycle_limit_, &Bench::fed_and_quiet);
  start_beam(0, back, second_pulse + 300);
  run_until(cycle_limit_, &Bench::fed_and_quiet);
  std::printf("  pulse at %" PRIu64 ", then a restart ahead to %" PRIu64 " at cycle %" PRIu64 "\n", second_pulse, ahead,
              cycle_);
  start_beam(0, ahead, ahead + 255);
  run_until(4000000, &Bench::settled);
  final_checks();

  // Find a cut-out of an earlier epoch at each pulse
  bool stale_back = false;
  bool stale_ahead = false;
  for (const Cutout& cutout : model_.cutouts()) {
    const bool stale = cutout.status == kCutIncomplete && cutout.zero_from == 0;
    std::printf("  cut-out peak %" PRIu64 " span %" PRIu64 " +%u status %u%s\n", cutout.peak, cutout.span_start,
                cutout.span_len, cutout.status, stale ? ", cluster of an earlier epoch" : "");
    if (stale && std::abs(seq_diff(cutout.peak, first_pulse)) <= 64) stale_back = true;
    if (stale && std::abs(seq_diff(cutout.peak, second_pulse)) <= 64) stale_ahead = true;
  }
  const Counts& counts = model_.counts();
  char text[160];
  std::snprintf(text, sizeof text, "admitted %" PRIu64 ", incomplete %" PRIu64 ", restart back %s, restart ahead %s",
                counts.admitted, counts.cut_incomplete, stale_back ? "seen" : "missed",
                stale_ahead ? "seen" : "missed");
  if (!stale_back || !stale_ahead) fail("a restart did not leave a cut-out of an earlier epoch at its pulse");
  return finish(text);
}

// Beams 0, 1 and 2 owe a trigger when they restart 16, 17 and 32 times with no
// block between, the last time back before the pulse, so the cut-out comes
// from a cluster of an earlier epoch. Beam 3 restarts at its own start sample
// while the DMA waits inside its span, so the rest of that copy is zeros.
int Bench::test_cutout_restarts() {
  cfg_.time_link = 600;
  cfg_.max_window = 4000;
  apply_reset();
  const uint32_t trial = 40;
  const uint64_t pulse = 1500;
  const uint64_t back = pulse - 1100;
  const uint32_t restarts[] = {16, 17, 32};
  for (uint32_t beam = 0; beam < 4; ++beam) {
    sky_.set_mode(beam, BeamMode::rows);
    sky_.add_row_pulse(RowPulse{beam, trial, pulse, 2, 40 * sky_.row_sigma(trial)});
  }

  // Stop each run while the time link still holds the trigger back
  std::printf("  beams 0 to 2: pulse at %" PRIu64 ", run stopped with the trigger owed\n", pulse);
  for (uint32_t beam = 0; beam < 3; ++beam) start_beam(beam, 0, pulse + 300);
  run_until(cycle_limit_, &Bench::fed_and_quiet);

  // Restart far ahead with no complete block, a few cycles apart
  for (uint32_t k = 1; k < 32; ++k) {
    for (uint32_t beam = 0; beam < 3; ++beam) {
      if (k < restarts[beam]) start_beam(beam, pulse + 100000 * uint64_t(k), pulse + 100000 * uint64_t(k));
    }
    for (int cycle = 0; cycle < 8; ++cycle) clock();
  }
  std::printf("  restarts with no block: beam 0 %u, beam 1 %u, beam 2 %u, then back to %" PRIu64 "\n",
              restarts[0] - 1, restarts[1] - 1, restarts[2] - 1, back);
  for (uint32_t beam = 0; beam < 3; ++beam) start_beam(beam, back, pulse + 900);
  run_until(cycle_limit_, &Bench::fed_and_quiet);
  run_until(4000000, &Bench::settled);

  // Hold beam 3 inside its span, then restart it at the same start sample
  std::printf("  beam 3: pulse at %" PRIu64 ", restarted at its own start while the DMA waits\n", pulse);
  beams_[3].durable_cap = int64_t(pulse);
  start_beam(3, 0, pulse + 900);
  const size_t index = model_.cutouts().size();
  auto waited = [&]() {
    return model_.cutouts().size() > index && cut_wait_index_ == index && cut_wait_.count() >= 2000;
  };
  while (!waited() && cycle_ < cycle_limit_ && failures_ <= 50 && !stalled_) clock();
  if (!waited()) fail("the DMA did not stop reading beam 3 at the held position");
  beams_[3].durable_cap = INT64_MAX;
  start_beam(3, 0, pulse + 900);
  run_until(cycle_limit_, &Bench::fed_and_quiet);
  run_until(4000000, &Bench::settled);
  final_checks();

  // Every beam leaves one cut-out of the pulse that is not complete
  uint32_t stale_beams = 0;
  bool cut_short = false;
  for (size_t i = 0; i < model_.cutouts().size(); ++i) {
    const Cutout& cutout = model_.cutouts()[i];
    const bool stale = cutout.status == kCutIncomplete && cutout.zero_from == 0;
    std::printf("  cut-out beam %u peak %" PRIu64 " span %" PRIu64 " +%u status %u%s\n", cutout.beam, cutout.peak,
                cutout.span_start, cutout.span_len, cutout.status, stale ? ", cluster of an earlier epoch" : "");
    if (cutout.beam < 3 && stale && std::abs(seq_diff(cutout.peak, pulse)) <= 64) stale_beams |= 1u << cutout.beam;
    if (i == index && cutout.beam == 3 && cutout.status == kCutIncomplete) cut_short = true;
  }
  const Counts& counts = model_.counts();
  char text[160];
  std::snprintf(text, sizeof text, "admitted %" PRIu64 ", incomplete %" PRIu64 ", earlier epoch in beams %s, copy %s",
                counts.admitted, counts.cut_incomplete, stale_beams == 7 ? "0 to 2" : "missed",
                cut_short ? "cut short" : "not cut short");
  if (stale_beams != 7) fail("a beam did not leave a cut-out of an earlier epoch at its pulse");
  if (!cut_short) fail("the restart of beam 3 did not cut its copy short");
  return finish(text);
}

// Cut-outs past sample 2^47, where sample 0 counts as later than the span
// under the modulo-2^48 compare, so only the beam's own epoch places the span.
// Beam 0 starts at 2^47 + 4,127 and beam 1 at 8,175 samples before the wrap.
// Beam 2 owes the trigger of a pulse when it restarts 20 samples before it,
// inside the span, so its stale cut-out straddles the new epoch.
int Bench::test_cutout_upper() {
  cfg_.time_link = 600;
  cfg_.max_window = 4000;
  apply_reset();
  const uint64_t half = uint64_t(1) << (kSeqBits - 1);
  const uint64_t epochs[] = {half + 4096 + 31, (uint64_t(1) << kSeqBits) - 8192 + 17, half + 60000 + 5};
  for (uint32_t beam = 0; beam < 3; ++beam) sky_.set_mode(beam, BeamMode::rows);

  // End a 64-sample pulse in trial 31 on the first sample that row group 0
  // reports. Its span then starts 2 samples after the epoch, as near as the
  // warm-up of a row group allows.
  const uint64_t block = epochs[0] / kBlock * kBlock;
  const uint64_t early = block + kBlock * (uint64_t(model_.tables().seed_wait(0)) + kTrialWarmBlocks + 1);
  sky_.add_row_pulse(RowPulse{0, 31, early - 63, 64, 8 * sky_.row_sigma(31)});

  // Add bright pulses in passes 0 and 2 of beams 0 and 1
  struct Plan {
    uint32_t beam;
    uint32_t trial;
    uint64_t time;
  };
  const Plan plans[] = {{0, 90, epochs[0] + 1300}, {0, 200, epochs[0] + 2600}, {1, 100, epochs[1] + 1200},
                        {1, 230, epochs[1] + 2500}};
  for (const Plan& plan : plans) {
    const Trial trial = trial_of(dims_, plan.trial);
    sky_.add_row_pulse(RowPulse{plan.beam, plan.trial, plan.time >> trial.pass, 2, 40 * sky_.row_sigma(plan.trial)});
  }
  const uint64_t pulse = epochs[2] + 1500;
  sky_.add_row_pulse(RowPulse{2, 40, pulse, 2, 40 * sky_.row_sigma(40)});

  // Stop beam 2 while the time link still holds its trigger back
  std::printf("  beam 0 from 2^47 + %" PRIu64 ", beam 1 from 2^48 - %" PRIu64 ", beam 2 pulse at 2^47 + %" PRIu64 "\n",
              epochs[0] - half, (uint64_t(1) << kSeqBits) - epochs[1], pulse - half);
  start_beam(0, epochs[0], epochs[0] + 3700);
  start_beam(1, epochs[1], epochs[1] + 3700);
  start_beam(2, epochs[2], pulse + 300);
  run_until(cycle_limit_, &Bench::fed_and_quiet);
  std::printf("  restart of beam 2 at 2^47 + %" PRIu64 " at cycle %" PRIu64 "\n", pulse - 20 - half, cycle_);
  start_beam(2, pulse - 20, pulse + 900);
  run_until(4000000, &Bench::settled);
  final_checks();

  // List every cut-out against its epoch
  uint32_t complete = 0;
  bool straddle = false;
  int64_t nearest = INT64_MAX;
  for (size_t i = 0; i < model_.cutouts().size(); ++i) {
    const Cutout& cutout = model_.cutouts()[i];
    const int64_t after = seq_diff(cutout.span_start, cutout.epoch);
    const bool stale = cutout.status == kCutIncomplete && cutout.zero_from == 0;
    std::printf("  cut-out beam %u trial %u span epoch %+" PRId64 " +%u status %u, %" PRIu64 " beats read%s\n",
                cutout.beam, model_.triggers(cutout.beam)[cutout.trigger].dm, after, cutout.span_len, cutout.status,
                beats_read_[i], stale ? ", cluster of an earlier epoch" : "");
    if (cutout.status == kCutComplete) {
      ++complete;
      nearest = std::min(nearest, after);
    }
    if (stale && cutout.beam == 2 && after < 0) straddle = true;
  }
  char text[200];
  std::snprintf(text, sizeof text,
                "complete %u, nearest span start %" PRId64 " samples after its epoch, stale span across the epoch %s, "
                "history beats read %" PRIu64,
                complete, nearest, straddle ? "seen" : "missed", history_beats_);
  if (complete < 4) fail("fewer than four complete cut-outs past sample 2^47");
  if (!straddle) fail("beam 2 did not leave a stale cut-out whose span starts before its epoch");
  return finish(text);
}

// Gaps of 1 to 1,024 samples in every beam, reported ahead of the blocks. A
// gapped row block must leave its statistics as they were.
int Bench::test_gap_stats() {
  apply_reset();
  shadow_ = std::make_unique<Model>(dims_);
  shadow_->banks() = model_.banks();
  shadow_->set_mem(mem_cfg_);
  shadow_->set_release(release_);
  const uint64_t end = kWarmUp + 4095;
  for (uint32_t beam = 0; beam < dims_.beams; ++beam) {
    start_beam(beam, 29 * beam, end);
    plan_random_gaps(beam, 300 + 97 * beam, end + 200);
  }
  std::printf("  4 beams of noise with gaps, 6,144 samples each\n");
  run_until(cycle_limit_, &Bench::fed_and_quiet);
  final_checks();
  char text[200];
  std::snprintf(text, sizeof text,
                "gaps reported %" PRIu64 ", blocks with a gapped row group %" PRIu64
                ", blocks whose plane changes if gaps are ignored %" PRIu64,
                gaps_sent_, gapped_blocks_, gap_sensitive_blocks_);
  if (gap_sensitive_blocks_ == 0) fail("no block depends on the gap handling, the test checks nothing");
  return finish(text);
}

// Every pass of beam 0 off for 40,000 samples while gaps arrive 64 to 90
// samples apart, more than the trial unit's queue holds, then on again inside
// the gapped stretch while more gaps arrive
int Bench::test_gap_off() {
  apply_reset();
  const uint64_t stop = 3071;
  for (uint32_t beam = 0; beam < 2; ++beam) {
    start_beam(beam, 0, stop);
    plan_random_gaps(beam, 300, stop);
  }
  std::printf("  beams 0 and 1 to sample %" PRIu64 "\n", stop);
  run_until(cycle_limit_, &Bench::fed_and_quiet);

  // Report the gaps of the stretch with the passes off
  BeamFeed& feed = beams_[0];
  uint64_t at = stop + 200;
  uint32_t count = 0;
  while (at < stop + 40000) {
    const uint64_t length = 1 + rng_() % 8;
    plan_gap(0, at, length);
    at += length + 63 + rng_() % 20;
    ++count;
  }
  const uint64_t last = at;
  feed.gap_lead = kGapLeadAll;
  std::printf("  %u gaps while the passes of beam 0 are off, samples %" PRIu64 " to %" PRIu64 "\n", count, stop + 200,
              last);
  run_until(cycle_limit_, &Bench::gaps_reported);

  // Turn the passes on 1,500 samples before the newest gap. Forty more gaps
  // reach the full queue while the first block walks it, then gaps go on at
  // the usual lead.
  const uint64_t resume = (last - 1500) / 128 * 128;
  resume_beam(0, resume, resume + 6143);
  const uint64_t burst = last + 150;
  for (uint32_t k = 0; k < 40; ++k) plan_gap(0, burst + 64 * k, 2);
  std::printf("  passes of beam 0 on at sample %" PRIu64 ", 40 gaps from %" PRIu64 " reported at once\n", resume,
              burst);
  run_until(cycle_limit_, &Bench::gaps_reported);
  feed.gap_lead = kGapLead;
  plan_random_gaps(0, burst + 64 * 40 + 100, resume + 6000);
  run_until(cycle_limit_, &Bench::fed_and_quiet);
  final_checks();
  char text[160];
  std::snprintf(text, sizeof text, "gaps reported %" PRIu64 ", blocks with a gapped row group %" PRIu64, gaps_sent_,
                gapped_blocks_);
  if (gapped_blocks_ == 0) fail("no gapped block after the passes came back");
  return finish(text);
}

// Beam 0 restarts twice at an earlier sample. The first restart comes while
// blocks of the old run are still queued, and gaps of the new run are reported
// before its first block, the first of them in the cycle after a block of the
// beam opens, while the trial unit looks that block up. The second comes after the old run has drained,
// with no gap of the new run before its first blocks. Gaps of the old run,
// reported and not yet reached, lie ahead of the new blocks.
int Bench::test_gap_restart() {
  apply_reset();
  start_beam(1, 0, 3071);
  plan_random_gaps(1, 250, 3071);
  start_beam(0, 0, 4095);
  plan_random_gaps(0, 300, 3300);
  plan_gap(0, 4200, 10);
  std::printf("  beam 0 to sample 4095 with gaps, the last at 4200 reported ahead\n");
  run_until(cycle_limit_, &Bench::beam_queued);

  start_beam(0, 1000, 3999);
  plan_gap(0, 1040, 5);
  plan_gap(0, 1200, 3);
  beams_[0].gap_on_first_row = true;
  plan_random_gaps(0, 1500, 3900);
  plan_gap(0, 4100, 10);
  std::printf("  restart at 1000 with old blocks queued, gaps at 1040 and 1200\n");
  run_until(cycle_limit_, &Bench::fed_and_quiet);
  run_until(cycle_limit_, &Bench::gaps_reported);

  start_beam(0, 2000, 4991);
  plan_gap(0, 2600, 30);
  plan_random_gaps(0, 3000, 4900);
  std::printf("  restart at 2000 after the old run drained, first gap at 2600\n");
  run_until(cycle_limit_, &Bench::fed_and_quiet);
  final_checks();
  char text[160];
  std::snprintf(text, sizeof text, "gaps reported %" PRIu64 ", blocks with a gapped row group %" PRIu64, gaps_sent_,
                gapped_blocks_);
  return finish(text);
}

// Pulses in every pass just after the 48-bit wrap, with epochs 96 to 576
// samples before it. The bench keeps counting past 2^48 and the
// design sees every position reduced to the range of its pass. Triggers are
// off, because the cut-out checks of the bench do not follow the wrap.
int Bench::test_wrap() {
  const uint64_t wrap = uint64_t(1) << kSeqBits;
  cfg_.trig_thresh = 0xFFFF;
  apply_reset();
  const uint32_t trials[] = {dims_.delays - 1, dims_.delays, 3 * dims_.delays / 2 + 20, 2 * dims_.delays - 1};
  for (uint32_t beam = 0; beam < dims_.beams; ++beam) {
    const uint64_t time = wrap + 1200 + 150 * beam;
    sky_.add_pulse(Pulse{beam, time, trials[beam % 4], 4, sky_.amplitude_for(40, 4)});
  }
  for (uint32_t beam = 0; beam < dims_.beams; ++beam) {
    const uint64_t epoch = wrap - 96 - 160 * beam;
    start_beam(beam, epoch, wrap + kWarmUp + 1535);
    std::printf("  beam %u: epoch 2^48 - %" PRIu64 ", pulse at trial %u\n", beam, wrap - epoch, trials[beam % 4]);
  }
  run_until(cycle_limit_, &Bench::fed_and_quiet);
  final_checks();

  std::string figures;
  for (uint32_t beam = 0; beam < dims_.beams; ++beam) {
    const uint64_t time = seq_wrap(int64_t(wrap + 1200 + 150 * beam));
    const std::vector<Candidate> found = near(beam, time, 400);
    figures += "beam " + std::to_string(beam) + ": " + std::to_string(found.size()) + " candidates";
    for (const Candidate& c : found) figures += " [" + describe(c) + "]";
    figures += "; ";
    if (found.empty()) fail("beam " + std::to_string(beam) + ": no candidate near the pulse after the wrap");
  }
  return finish(figures);
}

int Bench::run() {
  std::printf("be_%s seed=%" PRIu64 "\n", test_.c_str(), seed_);
  top_->clk = 0;
  top_->rst_n = 1;
  drive();
  top_->eval();
  try {
    if (test_ == "noise") return test_noise();
    if (test_ == "pulses") return test_pulses();
    if (test_ == "straddle") return test_straddle();
    if (test_ == "wide") return test_wide();
    if (test_ == "masked") return test_masked();
    if (test_ == "flood") return test_flood();
    if (test_ == "cutout") return test_cutout();
    if (test_ == "cutout_wait") return test_cutout_wait();
    if (test_ == "cutout_epoch") return test_cutout_epoch();
    if (test_ == "cutout_restarts") return test_cutout_restarts();
    if (test_ == "cutout_upper") return test_cutout_upper();
    if (test_ == "gap_stats") return test_gap_stats();
    if (test_ == "gap_off") return test_gap_off();
    if (test_ == "gap_restart") return test_gap_restart();
    if (test_ == "wrap") return test_wrap();
  } catch (const std::exception& error) {
    std::printf("FAIL be_%s: harness stopped: %s\n", test_.c_str(), error.what());
    return 1;
  }
  std::printf("FAIL be_%s: unknown test (noise pulses straddle wide masked flood cutout cutout_wait cutout_epoch cutout_restarts cutout_upper gap_stats gap_off gap_restart wrap)\n", test_.c_str());
  return 2;
}

}  // namespace

int main(int argc, char** argv) {
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  std::string test = "noise";
  uint64_t seed = 1;
  uint64_t cycles = kDefaultCycleLimit;
  for (int i = 1; i < argc; ++i) {
    const std::string arg = argv[i];
    if (arg.rfind("+test=", 0) == 0) test = arg.substr(6);
    if (arg.rfind("+seed=", 0) == 0) seed = std::stoull(arg.substr(6));
    if (arg.rfind("+cycles=", 0) == 0) cycles = std::stoull(arg.substr(8));
  }
  Bench bench(test, seed, cycles, argc, argv);
  for (int i = 1; i < argc; ++i) {
    if (std::string(argv[i]) == "+trace") bench.trace();
  }
  const int status = bench.run();
  return status;
}
