// Top-level harness

#include "tb_top.h"

#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <ctime>
#include <numeric>

#include "../../sw/mfrb_regs.h"
#include "Vmfrb_top.h"
#include "Vmfrb_top_mfrb_cfg_pkg.h"
#include "verilated.h"
#ifdef MFRB_TB_SAVABLE
#include "verilated_save.h"
#endif

namespace {

// Cycles for which the idle bits of STATUS must hold at the end of a test,
// well above the cycles in which the DMA takes up a queued cut-out
constexpr uint64_t kIdleSettle = 64;

uint64_t plusarg_u64(int argc, char** argv, const char* name, uint64_t fallback) {
  size_t length = std::strlen(name);
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], name, length) == 0) return std::strtoull(argv[i] + length, nullptr, 0);
  }
  return fallback;
}

// Harness that the control probe reports to
TopHarness* probe_harness = nullptr;

AxiMemConfig memory_config(uint64_t seed) {
  AxiMemConfig config;
  config.read_latency_min = 80;
  config.read_latency_max = 160;
  config.write_stall_percent = 20;
  config.max_write_stall = 64;
  config.seed = seed;
  config.out_of_order = true;
  return config;
}

}  // namespace

// Sizes of the build the harness is compiled against, read from its
// configuration package
mfrb::Sizes harness_sizes() {
  using Config = Vmfrb_top_mfrb_cfg_pkg;
  return mfrb::Sizes{Config::NUM_BEAMS, Config::NUM_CHANNELS, Config::NUM_DELAYS,
                     Config::IN_FIFO_DEPTH, Config::GAP_QUEUE_DEPTH};
}

const char* harness_config() {
#if defined(MFRB_TB_FULL)
  return "full";
#elif defined(MFRB_TB_FULL4)
  return "full4";
#else
  return "small";
#endif
}

TopHarness::TopHarness(const std::string& test, int argc, char** argv)
    : model(harness_sizes()),
      beamformer(harness_sizes().num_beams, harness_sizes().num_channels,
                 plusarg_u64(argc, argv, "+seed=", 1) * 3 + 1),
      stream(plusarg_u64(argc, argv, "+seed=", 1) * 5 + 2,
             [this](const StreamBeat& beat) {
               if (model_reset_armed_ && !model_mid_packet_) finish_search_reset();
               model_mid_packet_ = !beat.last;
               if (hold_model_ && !pass_open_packet_) {
                 held_beats_.push_back(beat);
               } else {
                 model.stream_beat(beat.bytes, beat.last);
                 if (beat.last) pass_open_packet_ = false;
               }
             }),
      sink(plusarg_u64(argc, argv, "+seed=", 1) * 7 + 3),
      mem(memory_config(plusarg_u64(argc, argv, "+seed=", 1) * 11 + 4)),
      test_(test) {
  seed_ = plusarg_u64(argc, argv, "+seed=", 1);
  watchdog_cycles = plusarg_u64(argc, argv, "+cycles=", watchdog_cycles);
  transfer_timeout = plusarg_u64(argc, argv, "+stall_cycles=", transfer_timeout);
  beam_sel_delay = uint32_t(plusarg_u64(argc, argv, "+beam_sel_delay=", beam_sel_delay));

  // Random initial state unless the command line says otherwise
  context_ = std::make_unique<VerilatedContext>();
  context_->randReset(2);
  context_->randSeed(int(seed_ & 0x7FFFFFFF));
  context_->fatalOnError(false);
  context_->commandArgs(argc, argv);
  top_ = std::make_unique<Vmfrb_top>(context_.get(), "top");
  probe_harness = this;

  bases_ = {uint64_t(0x00000) << MFRB_PAGE_SHIFT, uint64_t(0x20000) << MFRB_PAGE_SHIFT,
            uint64_t(0x22000) << MFRB_PAGE_SHIFT};

  // Quiet inputs
  // Start with reset high so that asserting it is an edge
  top_->clk = 0;
  top_->rst_n = 1;
  top_->s_axis_tvalid = 0;
  top_->s_axis_tlast = 0;
  top_->m_axis_tready = 0;
  drive_apb(false, false, false, 0, 0, 0);
  apply_rsp(AxiRsp{});
  top_->eval();
  std::printf("[%s] seed %llu\n", test_.c_str(), (unsigned long long)seed_);
}

TopHarness::~TopHarness() {
  top_->final();
  if (probe_harness == this) probe_harness = nullptr;
}

void TopHarness::probe_search_reset(bool busy) {
  search_reset_bit_ = busy;
  if (busy) early_intake_seen_ = false;

  // The probe reports at the edge that ends the cycle, before the count moves on
  if (!busy) search_reset_done_edge_ = cycle_ + 1;
}

extern "C" void tb_ctrl_search_reset(int busy) {
  if (probe_harness) probe_harness->probe_search_reset(busy != 0);
}

// Clock

void TopHarness::tick() {
  bool tvalid = false;
  bool tlast = false;
  uint32_t tdata[4];
  stream.drive(tvalid, tdata, tlast);
  bool header = stream.showing_header();
  top_->s_axis_tvalid = tvalid;
  for (int w = 0; w < 4; w++) top_->s_axis_tdata[w] = tdata[w];
  top_->s_axis_tlast = tlast;
  sink_ready_ = sink.drive();
  top_->m_axis_tready = sink_ready_;

  // Settle and sample ahead of the edge
  top_->clk = 0;
  top_->eval();
  context_->timeInc(1);
  tready_ = top_->s_axis_tready;
  bool mvalid = top_->m_axis_tvalid;
  uint64_t mdata = top_->m_axis_tdata;
  bool mlast = top_->m_axis_tlast;
  prdata_ = top_->prdata;
  pslverr_ = top_->pslverr;
  pready_ = top_->pready;
  bool irq = top_->irq;
  bool guarded = reset_guard_ > 0;
  bool apb_access = top_->psel && top_->penable;
  AxiReq req = collect_req();
  if (reset_guard_ > 0) sample_reset_outputs();
  if (watch_halt_ && tready_) halt_ready_cycles_.push_back(cycle_);

  // Check intake against the probed SEARCH_RESET bit
  if (tready_ && search_reset_bit_ && !port_open_packet_ && !early_intake_seen_) {
    early_intake_seen_ = true;
    check(false, "s_axis_tready high at a packet boundary in the cycle after SEARCH_RESET read 1");
  }

  // Rising edge
  top_->clk = 1;
  top_->eval();
  context_->timeInc(1);
  cycle_++;
  if (reset_guard_ > 0 && !rst_low_) reset_guard_--;

  // Account for the transfers of this edge
  if (header) header_shown_edge_ = cycle_;
  if (header && tready_) header_taken_edge_ = cycle_;
  stream.edge(tvalid, tready_);
  if (tvalid && tready_) port_open_packet_ = !tlast;
  if (tvalid && !tready_) stall_cycles_++;
  std::string stream_error = sink.edge(mvalid, sink_ready_, mdata, mlast);
  if (!stream_error.empty()) check(false, "%s", stream_error.c_str());
  if (req.awvalid && last_rsp_.awready) aw_taken_++;
  if (req.wvalid && last_rsp_.wready && req.wlast) wlast_taken_++;
  if (last_rsp_.bvalid && req.bready) b_taken_++;
  if (req.arvalid && last_rsp_.arready) ar_taken_++;
  if (last_rsp_.rvalid && req.rready && last_rsp_.rlast) rlast_taken_++;
  if (last_rsp_.rvalid && req.rready && last_rsp_.rresp != AxiMem::kRespOkay) model.memory_error();
  if (last_rsp_.bvalid && req.bready && last_rsp_.bresp != AxiMem::kRespOkay) model.memory_error();
  bool transfer = (tvalid && tready_) || (mvalid && sink_ready_) || apb_access ||
                  (req.awvalid && last_rsp_.awready) || (req.wvalid && last_rsp_.wready) ||
                  (req.arvalid && last_rsp_.arready) || (last_rsp_.rvalid && req.rready) ||
                  (last_rsp_.bvalid && req.bready);
  if (transfer || rst_low_) last_progress_ = cycle_;
  last_edge_.edge = cycle_;
  last_edge_.irq = irq;
  last_edge_.s_tvalid = tvalid;
  last_edge_.s_tready = tready_;
  last_edge_.s_tlast = tlast;
  last_edge_.m_tvalid = mvalid;
  last_edge_.m_tready = sink_ready_;
  last_edge_.pready = pready_;
  last_edge_.pslverr = pslverr_;
  last_edge_.in_reset = guarded;
  last_edge_.req = req;
  last_edge_.rsp = last_rsp_;
  last_rsp_ = mem.step(req);
  apply_rsp(last_rsp_);

  if (on_edge) on_edge(last_edge_);

  // Stop on a design assertion or a hang
  if (context_->gotError()) {
    std::printf("ERROR [%llu]: assertion failed in the design\n", (unsigned long long)cycle_);
    std::printf("FAIL %s\n", test_.c_str());
    std::fflush(stdout);
    std::exit(1);
  }
  if (cycle_ >= watchdog_cycles) {
    std::printf("ERROR [%llu]: watchdog expired\n", (unsigned long long)cycle_);
    std::printf("FAIL %s\n", test_.c_str());
    std::fflush(stdout);
    std::exit(1);
  }
  if (cycle_ - last_progress_ > transfer_timeout) {
    std::printf("ERROR [%llu]: no transfer on any port for %llu cycles\n", (unsigned long long)cycle_,
                (unsigned long long)transfer_timeout);
    std::printf("FAIL %s\n", test_.c_str());
    std::fflush(stdout);
    std::exit(1);
  }
}

void TopHarness::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; i++) tick();
}

bool TopHarness::wait_for(const std::function<bool()>& done, uint64_t limit,
                          const std::string& what) {
  for (uint64_t i = 0; i < limit; i++) {
    if (done()) return true;
    tick();
  }
  if (done()) return true;

  // The verdict is already a failure, and a stalled block would only run on to the watchdog
  check(false, "timed out after %llu cycles waiting for %s", (unsigned long long)limit, what.c_str());
  std::printf("FAIL %s\n", test_.c_str());
  std::fflush(stdout);
  std::exit(1);
}

AxiReq TopHarness::collect_req() const {
  AxiReq req{};
  req.awvalid = top_->m_axi_awvalid;
  req.awid = top_->m_axi_awid;
  req.awaddr = top_->m_axi_awaddr;
  req.awlen = top_->m_axi_awlen;
  req.awsize = top_->m_axi_awsize;
  req.awburst = top_->m_axi_awburst;
  req.wvalid = top_->m_axi_wvalid;
  for (int w = 0; w < 16; w++) req.wdata[w] = top_->m_axi_wdata[w];
  req.wstrb = top_->m_axi_wstrb;
  req.wlast = top_->m_axi_wlast;
  req.bready = top_->m_axi_bready;
  req.arvalid = top_->m_axi_arvalid;
  req.arid = top_->m_axi_arid;
  req.araddr = top_->m_axi_araddr;
  req.arlen = top_->m_axi_arlen;
  req.arsize = top_->m_axi_arsize;
  req.arburst = top_->m_axi_arburst;
  req.rready = top_->m_axi_rready;
  return req;
}

void TopHarness::apply_rsp(const AxiRsp& rsp) {
  top_->m_axi_awready = rsp.awready;
  top_->m_axi_wready = rsp.wready;
  top_->m_axi_bvalid = rsp.bvalid;
  top_->m_axi_bid = rsp.bid;
  top_->m_axi_bresp = rsp.bresp;
  top_->m_axi_arready = rsp.arready;
  top_->m_axi_rvalid = rsp.rvalid;
  top_->m_axi_rid = rsp.rid;
  top_->m_axi_rresp = rsp.rresp;
  top_->m_axi_rlast = rsp.rlast;
  for (int w = 0; w < 16; w++) top_->m_axi_rdata[w] = rsp.rdata[w];
}

// Resets

void TopHarness::sample_reset_outputs() {
  struct Named {
    const char* name;
    bool value;
  };
  const Named outputs[] = {
      {"s_axis_tready", bool(top_->s_axis_tready)}, {"m_axis_tvalid", bool(top_->m_axis_tvalid)},
      {"m_axi_awvalid", bool(top_->m_axi_awvalid)}, {"m_axi_wvalid", bool(top_->m_axi_wvalid)},
      {"m_axi_bready", bool(top_->m_axi_bready)},   {"m_axi_arvalid", bool(top_->m_axi_arvalid)},
      {"m_axi_rready", bool(top_->m_axi_rready)},   {"irq", bool(top_->irq)},
  };
  for (const Named& output : outputs) {
    check(!output.value, "%s high during reset", output.name);
  }
}

void TopHarness::assert_reset() {
  check_records(false);
  top_->rst_n = 0;
  top_->eval();
  rst_low_ = true;
  reset_guard_ = 2;
  mem.reset();
  last_rsp_ = AxiRsp{};
  apply_rsp(last_rsp_);
  aw_taken_ = wlast_taken_ = b_taken_ = 0;
  ar_taken_ = rlast_taken_ = 0;
  stream.abort_packet();
  sink.abort_record();
  hold_model_ = false;
  pass_open_packet_ = false;
  held_beats_.clear();
  model_reset_armed_ = false;
  model_mid_packet_ = false;
  search_reset_bit_ = false;
  port_open_packet_ = false;
  model.hard_reset();
  stall_cycles_ = 0;
}

void TopHarness::release_reset() {
  top_->rst_n = 1;
  rst_low_ = false;
  reset_guard_ = 2;
}

void TopHarness::power_on() {
  // Verilator applies an asynchronous reset only on an edge of the reset net. A
  // synchronized reset that starts low from the random initial state never falls,
  // so its flops keep random values until a clock edge. Hold rst_n through two
  // edges with assertions off before any output or checker is looked at.
  context_->assertOn(false);
  top_->rst_n = 0;
  top_->eval();
  for (int edge = 0; edge < 2; edge++) {
    top_->clk = 0;
    top_->eval();
    context_->timeInc(1);
    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
  }
  context_->assertOn(true);

  assert_reset();
  run(8);
  release_reset();
  run(4);
  write(MFRB_CONTROL, MFRB_CONTROL_ENABLE);
}

void TopHarness::search_reset() {
  progress("search reset");
  stream.paused = true;
  halt_ready_cycles_.clear();
  write(MFRB_CONTROL, MFRB_CONTROL_ENABLE | MFRB_CONTROL_SEARCH_RESET);

  // The packet under way must still be taken whole
  wait_for([&] { return !stream.in_packet(); }, 20000, "the open packet to finish");
  run(uint64_t(model.sizes().num_beams) + 8);
  watch_halt_ = true;
  uint64_t last_busy = cycle_;
  for (uint64_t polls = 0;; polls++) {
    uint32_t control = read(MFRB_CONTROL);
    if (!(control & MFRB_CONTROL_SEARCH_RESET)) break;
    last_busy = cycle_;
    if (polls % 2000 == 1999) {
      progress("search reset still busy, STATUS 0x%02x MM_STATUS 0x%05x", read(MFRB_STATUS),
               read(MFRB_MM_STATUS));
    }
    if (polls > 20000) {
      check(false, "search reset did not finish");
      break;
    }
    run(16);
  }
  watch_halt_ = false;
  for (uint64_t c : halt_ready_cycles_) {
    if (c < last_busy) {
      check(false, "s_axis_tready high at cycle %llu while the search reset ran",
            (unsigned long long)c);
      break;
    }
  }

  check_records(false);
  model.search_reset();
  stream.paused = false;
}

void TopHarness::start_search_reset() {
  progress("search reset left running");
  write(MFRB_CONTROL, MFRB_CONTROL_ENABLE | MFRB_CONTROL_SEARCH_RESET);
  model_reset_armed_ = true;
}

void TopHarness::finish_search_reset() {
  if (!model_reset_armed_) return;
  model_reset_armed_ = false;
  check_records(false);
  model.search_reset();
}

// APB

void TopHarness::drive_apb(bool sel, bool enable, bool write, uint32_t addr, uint32_t data,
                           uint32_t strb) {
  top_->psel = sel;
  top_->penable = enable;
  top_->pwrite = write;
  top_->paddr = addr;
  top_->pwdata = data;
  top_->pstrb = strb;
  top_->pprot = 0;
}

uint32_t TopHarness::read(uint32_t addr, bool* slverr) {
  drive_apb(true, false, false, addr, 0, 0);
  tick();
  drive_apb(true, true, false, addr, 0, 0);
  tick();
  check(pready_, "pready low on a read of 0x%03x", addr);
  drive_apb(false, false, false, 0, 0, 0);
  if (slverr) *slverr = pslverr_;
  return prdata_;
}

void TopHarness::write(uint32_t addr, uint32_t data, uint32_t strb, bool* slverr) {
  drive_apb(true, false, true, addr, data, strb);
  tick();
  drive_apb(true, true, true, addr, data, strb);
  bool taken = !in_reset();
  tick();
  check(pready_, "pready low on a write of 0x%03x", addr);
  drive_apb(false, false, false, 0, 0, 0);
  if (slverr) *slverr = pslverr_;
  if (!taken) return;
  model.apb_write(addr, data, strb);
  if (addr == MFRB_CNT_IN_STALL) stall_cycles_ = 0;
}

// Traffic

void TopHarness::send_period(uint64_t seq, uint32_t beam_mask, Rfi rfi) {
  std::vector<uint32_t> order(model.sizes().num_beams);
  std::iota(order.begin(), order.end(), 0);
  std::shuffle(order.begin(), order.end(), beamformer.rng());
  for (uint32_t beam : order) {
    if (beam_mask >> beam & 1) send(beamformer.spectrum_packet(beam, seq, rfi));
  }
}

void TopHarness::drain_stream(uint64_t limit) {
  wait_for([&] { return stream.idle(); }, limit, "the input stream to drain");
  run(2 * uint64_t(model.sizes().num_beams) + 16);
}

void TopHarness::wait_front_end_idle(uint64_t limit, uint64_t settle) {
  drain_stream(limit);
  uint64_t start = cycle_;
  const uint32_t idle_bits = MFRB_STATUS_FRONT_END_IDLE | MFRB_STATUS_SEARCH_IDLE |
                             MFRB_STATUS_MM_IDLE;
  bool idle_seen = false;
  uint64_t idle_since = 0;
  while (true) {
    // Restart the settle window on every read that is not idle
    bool idle = (read(MFRB_STATUS) & idle_bits) == idle_bits;
    if (idle && !idle_seen) idle_since = cycle_;
    idle_seen = idle;
    if (idle && cycle_ - idle_since >= settle) return;
    if (cycle_ - start > limit) {
      check(false, "front end not idle after %llu cycles", (unsigned long long)limit);
      return;
    }
    run(30);
  }
}

// Configuration

mfrb::CommitDecision TopHarness::commit(uint64_t eff, const Packet* race) {
  wait_front_end_idle();
  write(MFRB_COMMIT_SEQ_LO, uint32_t(eff));
  write(MFRB_COMMIT_SEQ_HI, uint32_t(eff >> 32) & 0xFFFF);

  // Take over banks that the block has freed, where the model allows it
  uint32_t status = read(MFRB_COMMIT_STATUS);
  uint32_t valid = MFRB_COMMIT_STATUS_VALID_BANKS(status);
  for (uint32_t k = 0; k < mfrb::kNumBanks; k++) {
    bool model_valid = model.banks().bank(k).valid;
    bool block_valid = valid >> k & 1;
    if (model_valid && !block_valid) {
      check(model.bank_use(k) != mfrb::BankUse::kInUse,
            "bank %u freed while a beam still needs it", k);
      model.free_bank(k);
    }
    check(model_valid || !block_valid, "bank %u valid in the block but never committed", k);
  }

  mfrb::CommitDecision decision = model.decide_commit();
  if (race == nullptr) {
    write(MFRB_COMMIT, 1);
  } else {
    // Show the header of the racing packet in the access cycle of the write
    uint32_t gap_percent = stream.valid_gap_percent;
    stream.valid_gap_percent = 0;
    stream.paused = true;
    send(*race);
    uint64_t beats_before = stream.beats_sent();
    drive_apb(true, false, true, MFRB_COMMIT, 1, 0xF);
    tick();
    stream.paused = false;
    drive_apb(true, true, true, MFRB_COMMIT, 1, 0xF);
    tick();
    drive_apb(false, false, false, 0, 0, 0);
    model.apb_write(MFRB_COMMIT, 1, 0xF);
    stream.valid_gap_percent = gap_percent;
    uint64_t write_cycle = cycle_;
    wait_for([&] { return stream.beats_sent() > beats_before; }, 1000, "the racing header");
    progress("COMMIT written at edge %llu, racing header taken at edge %llu",
             (unsigned long long)write_cycle, (unsigned long long)cycle_);
  }
  uint64_t start = cycle_;
  do {
    status = read(MFRB_COMMIT_STATUS);
  } while ((status & MFRB_COMMIT_STATUS_PENDING) && cycle_ - start < 2000);
  check(!(status & MFRB_COMMIT_STATUS_PENDING), "commit still being decided");

  bool refused = status & MFRB_COMMIT_STATUS_REFUSED;
  uint32_t bank = MFRB_COMMIT_STATUS_LAST_BANK(status);
  check(refused == decision.refused,
        "commit at %llu: block %s (status 0x%03x), model %s (reason %u, valid banks 0x%x)",
        (unsigned long long)eff, refused ? "refused" : "accepted", status,
        decision.refused ? "refuses" : "accepts", decision.reason, valid);
  if (refused != decision.refused) {
    // Follow the block from here on so that later checks stay meaningful
    decision.refused = refused;
    decision.reason = MFRB_COMMIT_STATUS_REASON(status);
  }
  if (decision.refused) {
    check(MFRB_COMMIT_STATUS_REASON(status) == decision.reason,
          "commit at %llu refused with reason %u, model gives %u", (unsigned long long)eff,
          MFRB_COMMIT_STATUS_REASON(status), decision.reason);
  } else if (model.banks().bank(bank).valid) {
    check(false, "commit took bank %u, which was in use", bank);
  }
  model.apply_commit(decision, bank);
  progress("commit at %llu %s%s", (unsigned long long)eff,
           decision.refused ? "refused, reason " : "accepted into bank ",
           std::to_string(decision.refused ? decision.reason : bank).c_str());
  return decision;
}

uint32_t TopHarness::sync_banks() {
  uint32_t status = read(MFRB_COMMIT_STATUS);
  uint32_t valid = MFRB_COMMIT_STATUS_VALID_BANKS(status);
  for (uint32_t k = 0; k < mfrb::kNumBanks; k++) {
    bool model_valid = model.banks().bank(k).valid;
    bool block_valid = valid >> k & 1;
    if (model_valid && !block_valid) {
      check(model.bank_use(k) != mfrb::BankUse::kInUse, "bank %u freed while a beam still needs it", k);
      model.free_bank(k);
    }
    check(model_valid || !block_valid, "bank %u valid in the block but never committed", k);
  }
  return valid;
}

mfrb::CommitDecision TopHarness::commit_live(uint64_t eff, uint32_t delay, LiveCommit* seen) {
  LiveCommit local;
  LiveCommit& live = seen ? *seen : local;
  live = LiveCommit{};
  write(MFRB_COMMIT_SEQ_LO, uint32_t(eff));
  write(MFRB_COMMIT_SEQ_HI, uint32_t(eff >> 32) & 0xFFFF);
  live.valid_before = sync_banks();

  // Stop at once when no header is left to show. Nothing is queued while the
  // caller sits in this wait, so it would only run into its time-out.
  bool header_left = header_shown_edge_ == cycle_ || stream.queued() > (stream.mid_packet() ? 1u : 0u);
  if (!header_left) {
    check(false, "commit at %llu has no packet header left in the stream queue to follow",
          (unsigned long long)eff);
    std::printf("FAIL %s\n", test_.c_str());
    std::fflush(stdout);
    std::exit(1);
  }

  // Place the access phase some edges after a header is shown
  wait_for([&] { return header_shown_edge_ == cycle_; }, 200000, "a packet header on the stream");
  run(delay);
  drive_apb(true, false, true, MFRB_COMMIT, 1, 0xF);
  tick();
  drive_apb(true, true, true, MFRB_COMMIT, 1, 0xF);

  // A header taken at the access edge or later waits in the input buffer, so the
  // model gets it after the commit, while an open packet finishes ahead of it
  pass_open_packet_ = stream.mid_packet();
  hold_model_ = true;
  tick();
  drive_apb(false, false, false, 0, 0, 0);
  live.access_edge = cycle_;
  model.apb_write(MFRB_COMMIT, 1, 0xF);

  // Note where the last header fell
  if (header_shown_edge_ == live.access_edge) {
    live.header_position = 0;
  } else if (header_taken_edge_ != UINT64_MAX) {
    live.header_position = int64_t(live.access_edge - header_taken_edge_);
  }

  uint32_t status = 0;
  uint64_t start = cycle_;
  do {
    status = read(MFRB_COMMIT_STATUS);
  } while ((status & MFRB_COMMIT_STATUS_PENDING) && cycle_ - start < 2000);
  check(!(status & MFRB_COMMIT_STATUS_PENDING), "commit still being decided");
  live.refused = status & MFRB_COMMIT_STATUS_REFUSED;
  live.reason = live.refused ? MFRB_COMMIT_STATUS_REASON(status) : 0;
  live.bank = MFRB_COMMIT_STATUS_LAST_BANK(status);
  check(!pass_open_packet_, "commit decided before the open packet ended");

  // Decide from every packet whose header was taken before the access edge
  mfrb::CommitDecision decision = model.decide_commit();
  live.predicted_refused = decision.refused;
  live.predicted_reason = decision.reason;
  live.predicted_reasons = decision.reasons;
  for (uint32_t k = 0; k < mfrb::kNumBanks; k++) {
    if (model.bank_use(k) == mfrb::BankUse::kUnknown) live.retire_window = true;
  }
  live.retire_window = live.retire_window && decision.refused && decision.reason == 3;

  // A bank retired after the last look may take the commit, but only one the model can spare
  if (!live.refused && model.banks().bank(live.bank).valid) {
    check(model.bank_use(live.bank) != mfrb::BankUse::kInUse,
          "commit at %llu took bank %u, which a beam still needs", (unsigned long long)eff, live.bank);
    model.free_bank(live.bank);
    if (live.retire_window) {
      decision.refused = false;
      decision.reason = 0;
    }
  }
  check(live.refused == decision.refused && live.reason == decision.reason,
        "commit at %llu with the access edge %lld after a header: block %s reason %u, model %s reason %u",
        (unsigned long long)eff, (long long)live.header_position, live.refused ? "refused" : "accepted",
        live.reason, decision.refused ? "refuses" : "accepts", decision.reason);
  decision.refused = live.refused;
  decision.reason = live.reason;
  model.apply_commit(decision, live.bank);

  // Hand the beats taken since the access edge to the model, after the commit
  hold_model_ = false;
  pass_open_packet_ = false;
  for (const StreamBeat& beat : held_beats_) model.stream_beat(beat.bytes, beat.last);
  held_beats_.clear();
  return decision;
}

// Checking

void TopHarness::check(bool ok, const char* format, ...) {
  if (ok) return;
  errors_++;
  if (errors_ > 40) return;
  std::printf("ERROR [%llu]: ", (unsigned long long)cycle_);
  va_list args;
  va_start(args, format);
  std::vprintf(format, args);
  va_end(args);
  std::printf("\n");
}

void TopHarness::progress(const char* format, ...) {
  std::printf("[%s] cycle %llu: ", test_.c_str(), (unsigned long long)cycle_);
  va_list args;
  va_start(args, format);
  std::vprintf(format, args);
  va_end(args);
  std::printf("\n");
  std::fflush(stdout);
}

void TopHarness::expect_reg(uint32_t addr, uint32_t expected, uint32_t mask, const char* name) {
  uint32_t value = read(addr) & mask;
  check(value == (expected & mask), "%s reads 0x%08x, expected 0x%08x", name, value,
        expected & mask);
}

void TopHarness::check_records(bool final_check) {
  uint32_t drops = final_check ? read(MFRB_CNT_RESYNC_DROP) : 0;
  for (uint8_t kind = 1; kind <= 4; kind++) {
    auto& expected = model.records(kind);
    auto& got = sink.received(kind);
    if (kind != mfrb::Record::kResync) {
      if (!got.empty()) progress("%zu records of kind %u seen, not modeled", got.size(), kind);
      got.clear();
      continue;
    }

    // Every record seen must be the next expected one, dropped ones aside
    size_t next = 0;
    size_t skipped = 0;
    for (const mfrb::Record& record : got) {
      size_t match = next;
      while (match < expected.size() && expected[match].words != record.words) match++;
      if (match == expected.size()) {
        check(false, "unexpected record %s", record.text().c_str());
        continue;
      }
      skipped += match - next;
      next = match + 1;
    }
    if (final_check) {
      skipped += expected.size() - next;
      check(skipped == drops, "%zu resync records missing, %u counted as dropped", skipped, drops);
      for (size_t i = next; i < expected.size() && i < next + 3; i++) {
        if (skipped != drops) std::printf("  missing %s\n", expected[i].text().c_str());
      }
    } else {
      check(skipped == 0, "%zu resync records skipped before a reset", skipped);
    }
    expected.clear();
    got.clear();
  }
}

void TopHarness::check_rings() {
  const mfrb::Sizes& sizes = model.sizes();
  const mfrb::RingImage& rings = model.frontend().rings();
  uint64_t compared = 0;
  uint64_t wrong = 0;
  for (uint32_t beam = 0; beam < sizes.num_beams; beam++) {
    for (unsigned pass = 0; pass < mfrb::kNumPasses; pass++) {
      const mfrb::RingTrack& track = rings.track(beam, pass);
      if (!track.started) continue;
      uint64_t depth = sizes.ring_depth(pass);
      uint64_t from = rings.valid_from(beam, pass);
      int64_t count = mfrb::pass_diff(track.next, from, pass);
      for (int64_t k = 0; k < count; k++) {
        uint64_t index = mfrb::pass_add(from, k, pass);
        uint64_t base = bases_[pass] + (beam * depth + (index & (depth - 1))) * sizes.num_channels;
        for (uint32_t c = 0; c < sizes.num_channels; c++) {
          uint8_t want = uint8_t(rings.sample(beam, pass, index, c));
          uint8_t have = mem.peek(base + c);
          compared++;
          if (have != want) {
            wrong++;
            if (wrong <= 8) {
              check(false, "ring beam %u pass %u sample %llu channel %u: 0x%02x, model 0x%02x",
                    beam, pass, (unsigned long long)index, c, have, want);
            }
          }
        }
      }
    }
  }
  check(wrong == 0, "%llu of %llu ring bytes differ", (unsigned long long)wrong,
        (unsigned long long)compared);
  progress("compared %llu ring bytes", (unsigned long long)compared);
}

void TopHarness::final_check() {
  // A cut-out waiting in the DMA's queue leaves the search idle bit set for a
  // few cycles before its first read, so the bits must hold for a while
  progress("waiting for the front end to go idle");
  wait_front_end_idle(4000000, kIdleSettle);

  // Let queued records out
  sink.ready_percent = 100;
  run(3000);

  // Counters
  for (uint32_t offset = MFRB_CNT_HDR_ERR; offset <= MFRB_CNT_CUTOUT_TIMEOUT; offset += 4) {
    uint32_t value = read(offset);
    if (offset == MFRB_CNT_RESYNC_DROP) {
      // Compared below with the resync records that did not arrive
      continue;
    } else if (offset == MFRB_CNT_IN_STALL) {
      check(value <= stall_cycles_, "CNT_IN_STALL %u above the %llu held cycles", value,
            (unsigned long long)stall_cycles_);
    } else if (model.counter_modeled(offset)) {
      check(value == model.counter(offset), "counter 0x%03x reads %u, model %u", offset, value,
            model.counter(offset));
    } else if (value != 0) {
      progress("counter 0x%03x reads %u, not modeled", offset, value);
    }
  }

  // Events, interrupt and status
  uint32_t events = read(MFRB_EVENT);
  check((events & model.event_mask()) == model.events(), "EVENT 0x%08x, model 0x%08x",
        events & model.event_mask(), model.events());
  uint32_t irq_enable = read(MFRB_IRQ_ENABLE);
  check(irq_enable == model.irq_enable(), "IRQ_ENABLE 0x%08x, model 0x%08x", irq_enable,
        model.irq_enable());
  run(2);
  check(bool(top_->irq) == ((events & irq_enable) != 0), "irq %u with EVENT 0x%08x enable 0x%08x",
        unsigned(top_->irq), events, irq_enable);
  uint32_t status = read(MFRB_STATUS);
  uint32_t want_status = MFRB_STATUS_MM_IDLE | MFRB_STATUS_FIFO_EMPTY |
                         MFRB_STATUS_FRONT_END_IDLE | MFRB_STATUS_SEARCH_IDLE |
                         (model.ingest().any_lost() ? MFRB_STATUS_BEAM_LOST : 0);
  check(status == want_status, "STATUS 0x%02x, model 0x%02x", status, want_status);
  expect_reg(MFRB_LAG_LIMIT, model.lag_limit(), 0x7FF, "LAG_LIMIT");
  expect_reg(MFRB_RFI_SEED, model.rfi_seed(), 0xFFFFFFFF, "RFI_SEED");

  // Input FIFO
  uint32_t level = read(MFRB_IN_FIFO_LEVEL);
  uint32_t hwm = read(MFRB_IN_FIFO_HWM);
  check(level == 0, "IN_FIFO_LEVEL %u after the front end went idle", level);
  check(hwm <= model.sizes().in_fifo_depth, "IN_FIFO_HWM %u above the depth %u", hwm,
        model.sizes().in_fifo_depth);
  progress("input FIFO high-water mark %u of %u", hwm, model.sizes().in_fifo_depth);

  // Beam tracking
  for (uint32_t beam = 0; beam < model.sizes().num_beams; beam++) {
    write(MFRB_BEAM_SEL, beam);
    run(beam_sel_delay);
    uint32_t lo = read(MFRB_BEAM_EXP_LO);
    uint32_t hi = read(MFRB_BEAM_EXP_HI);
    const mfrb::BeamTrack& t = model.ingest().track(beam);
    check(bool(hi & MFRB_BEAM_EXP_HI_STARTED) == t.started, "beam %u started %u, model %u", beam,
          unsigned(bool(hi & MFRB_BEAM_EXP_HI_STARTED)), unsigned(t.started));
    if (!t.started) continue;
    uint64_t expected = (uint64_t(hi & 0xFFFF) << 32) | lo;
    check(expected == t.expected, "beam %u E %llu, model %llu", beam, (unsigned long long)expected,
          (unsigned long long)t.expected);
    check(bool(hi & MFRB_BEAM_EXP_HI_LOST) == t.lost, "beam %u lost bit %u, model %u", beam,
          unsigned(bool(hi & MFRB_BEAM_EXP_HI_LOST)), unsigned(t.lost));
    check(bool(hi & MFRB_BEAM_EXP_HI_HELD) == t.held, "beam %u held bit %u, model %u", beam,
          unsigned(bool(hi & MFRB_BEAM_EXP_HI_HELD)), unsigned(t.held));
  }

  // Configuration banks
  uint32_t commit_status = read(MFRB_COMMIT_STATUS);
  uint32_t valid = MFRB_COMMIT_STATUS_VALID_BANKS(commit_status);
  check(bool(commit_status & MFRB_COMMIT_STATUS_REFUSED) == model.last_commit_refused(),
        "COMMIT_STATUS refused bit differs from the model");
  for (uint32_t k = 0; k < mfrb::kNumBanks; k++) {
    const mfrb::Bank& bank = model.banks().bank(k);
    bool block_valid = valid >> k & 1;
    if (bank.valid && model.bank_use(k) == mfrb::BankUse::kInUse) {
      check(block_valid, "bank %u freed while in use", k);
    }
    check(bank.valid || !block_valid, "bank %u valid, model has it free", k);
    if (!block_valid || !bank.valid) continue;
    uint64_t eff = read(MFRB_BANK_EFF_LO(k)) | (uint64_t(read(MFRB_BANK_EFF_HI(k)) & 0xFFFF) << 32);
    check(eff == bank.eff, "bank %u effective at %llu, model %llu", k, (unsigned long long)eff,
          (unsigned long long)bank.eff);
  }

  // Records, rings and the memory port
  check_records(true);
  check_rings();
  check(model.frontend().rings().order_errors() == 0, "model wrote a ring out of order");
  check(mem.protocol_errors() == 0, "%llu AXI protocol errors, first: %s",
        (unsigned long long)mem.protocol_errors(), mem.first_error().c_str());
}

// Checkpoints

void TopHarness::checkpoint(StateFile& file) {
  transfer_all(file, cycle_, last_progress_, errors_, reset_guard_, rst_low_, stall_cycles_, bases_,
               prdata_, pslverr_, pready_, tready_, sink_ready_, last_rsp_, aw_taken_, wlast_taken_,
               b_taken_, ar_taken_, rlast_taken_, last_edge_, hold_model_, pass_open_packet_,
               held_beats_, header_shown_edge_, header_taken_edge_, model_reset_armed_,
               model_mid_packet_, watch_halt_, halt_ready_cycles_, search_reset_bit_,
               port_open_packet_, early_intake_seen_, watchdog_cycles, transfer_timeout,
               beam_sel_delay);
  transfer_all(file, model, beamformer, stream, sink, mem);
}

namespace {

std::string checkpoint_label(const std::string& test, uint64_t seed) {
  return std::string("mfrb checkpoint ") + harness_config() + " " + test + " seed " +
         std::to_string(seed);
}

}  // namespace

bool TopHarness::save_checkpoint(const std::string& path, const BenchState& bench) {
#ifdef MFRB_TB_SAVABLE
  auto begin = std::chrono::steady_clock::now();

  // Write both files under temporary names first, so that a run stopped while
  // it writes leaves the last whole checkpoint in place
  std::string staged = path + ".part";
  VerilatedSave rtl;
  rtl.open(staged + ".rtl");
  if (!rtl.isOpen()) {
    check(false, "cannot write the checkpoint %s.rtl", staged.c_str());
    return false;
  }
  rtl << *top_;
  rtl << context_.get();
  rtl << cycle_;
  rtl.close();

  StateFile file(staged, true);
  file.mark(checkpoint_label(test_, seed_));
  checkpoint(file);
  if (bench) bench(file);
  file.mark("end");
  bool written = file.good();
  file.close();
  check(written, "cannot write the checkpoint %s", staged.c_str());
  if (!written) return false;

  if (std::rename((staged + ".rtl").c_str(), (path + ".rtl").c_str()) != 0 ||
      std::rename(staged.c_str(), path.c_str()) != 0) {
    check(false, "cannot move the checkpoint into place at %s", path.c_str());
    return false;
  }
  double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - begin).count();
  progress("checkpoint written to %s in %.1f s", path.c_str(), seconds);
  return true;
#else
  (void)bench;
  check(false, "checkpoint %s asked for, but the harness was built without --savable", path.c_str());
  return false;
#endif
}

bool TopHarness::restore_checkpoint(const std::string& path, const BenchState& bench) {
#ifdef MFRB_TB_SAVABLE
  auto begin = std::chrono::steady_clock::now();
  StateFile file(path, false);
  if (!file.good() || !file.mark(checkpoint_label(test_, seed_))) {
    check(false, "%s is not a checkpoint of %s on %s with seed %llu", path.c_str(), test_.c_str(),
          harness_config(), (unsigned long long)seed_);
    return false;
  }
  checkpoint(file);
  if (bench) bench(file);
  if (!file.mark("end")) {
    check(false, "checkpoint %s is cut short or does not fit this test", path.c_str());
    return false;
  }

  // The RTL file fails the run itself when it comes from another model
  VerilatedRestore rtl;
  rtl.open(path + ".rtl");
  if (!rtl.isOpen()) {
    check(false, "cannot read the checkpoint %s.rtl", path.c_str());
    return false;
  }
  uint64_t rtl_cycle = 0;
  rtl >> *top_;
  rtl >> context_.get();
  rtl >> rtl_cycle;
  rtl.close();
  if (rtl_cycle != cycle_) {
    check(false, "checkpoint %s holds the RTL at cycle %llu and the testbench at cycle %llu",
          path.c_str(), (unsigned long long)rtl_cycle, (unsigned long long)cycle_);
    return false;
  }

  // Measure the rate from here on
  started_ = std::chrono::steady_clock::now();
  resumed_cycle_ = cycle_;
  double seconds = std::chrono::duration<double>(started_ - begin).count();
  progress("resumed from %s in %.1f s", path.c_str(), seconds);
  return true;
#else
  (void)bench;
  check(false, "resume from %s asked for, but the harness was built without --savable", path.c_str());
  return false;
#endif
}

double TopHarness::cycle_rate() const {
  auto elapsed = std::chrono::steady_clock::now() - started_;
  double seconds = std::chrono::duration<double>(elapsed).count();
  return seconds > 0 ? double(cycle_ - resumed_cycle_) / seconds : 0.0;
}

int TopHarness::finish() {
  progress("%llu packets, %llu beats, %llu write bursts, %llu write beats, %llu errors",
           (unsigned long long)stream.packets_sent(), (unsigned long long)stream.beats_sent(),
           (unsigned long long)mem.write_bursts(), (unsigned long long)mem.write_beats(),
           (unsigned long long)errors_);
  progress("%.0f cycles a second, %.0f a CPU second", cycle_rate(),
           double(cycle_ - resumed_cycle_) * CLOCKS_PER_SEC /
               double(std::max<std::clock_t>(std::clock(), 1)));
  std::printf("%s %s\n", errors_ == 0 ? "PASS" : "FAIL", test_.c_str());
  std::fflush(stdout);
  return errors_ == 0 ? 0 : 1;
}
