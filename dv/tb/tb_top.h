// Top-level harness

#ifndef MFRB_TB_TOP_H
#define MFRB_TB_TOP_H

#include <chrono>
#include <cstdint>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "axi_mem.h"
#include "mfrb_model.h"
#include "mfrb_state.h"
#include "tb_beamformer.h"
#include "tb_sink.h"

class Vmfrb_top;
class VerilatedContext;

// Sizes and table name of the build the harness is compiled against
mfrb::Sizes harness_sizes();
const char* harness_config();

// What a commit under traffic met at the ports
struct LiveCommit {
  uint64_t access_edge = 0;
  // Edges from the last header taken to the access edge, 0 when a header was shown at the access edge
  int64_t header_position = -1;
  bool predicted_refused = false;
  uint32_t predicted_reason = 0;
  // Bit r set for every refusal reason r that the model finds
  uint32_t predicted_reasons = 0;
  // A bank that the model could not yet free may have been freed in the meantime
  bool retire_window = false;
  bool refused = false;
  uint32_t reason = 0;
  uint32_t bank = 0;
  uint32_t valid_before = 0;
};

// Ports as sampled ahead of one rising edge
struct EdgeSample {
  uint64_t edge = 0;
  bool irq = false;
  bool s_tvalid = false;
  bool s_tready = false;
  bool s_tlast = false;
  bool m_tvalid = false;
  bool m_tready = false;
  bool pready = false;
  bool pslverr = false;
  bool in_reset = false;
  AxiReq req{};
  AxiRsp rsp{};
};

class TopHarness {
 public:
  TopHarness(const std::string& test, int argc, char** argv);
  ~TopHarness();

  const std::string& test() const { return test_; }
  uint64_t seed() const { return seed_; }
  uint64_t cycle() const { return cycle_; }
  Vmfrb_top& top() { return *top_; }

  mfrb::MfrbModel model;
  Beamformer beamformer;
  StreamDriver stream;
  RecordSink sink;
  AxiMem mem;

  // Clock
  void tick();
  void run(uint64_t cycles);
  bool wait_for(const std::function<bool()>& done, uint64_t limit, const std::string& what);

  // Resets
  void power_on();
  void assert_reset();
  void release_reset();
  void search_reset();
  // Search reset written now and left running: the model takes it ahead of the
  // first header that the block accepts afterwards, or at finish_search_reset()
  void start_search_reset();
  void finish_search_reset();
  bool search_reset_armed() const { return model_reset_armed_; }
  // Called by the control probe when CONTROL.SEARCH_RESET changes
  void probe_search_reset(bool busy);
  // Edge that ended the first cycle in which CONTROL.SEARCH_RESET read 0 again
  uint64_t search_reset_done_edge() const { return search_reset_done_edge_; }
  bool in_reset() const { return reset_guard_ > 0; }

  // APB
  uint32_t read(uint32_t addr, bool* slverr = nullptr);
  void write(uint32_t addr, uint32_t data, uint32_t strb = 0xF, bool* slverr = nullptr);

  // Traffic
  void send(const Packet& packet) { stream.push(packet); }
  void send_period(uint64_t seq, uint32_t beam_mask = 0xFFFFFFFF, Rfi rfi = Rfi::kNone);
  void drain_stream(uint64_t limit = 2000000);
  void wait_front_end_idle(uint64_t limit = 4000000, uint64_t settle = 0);

  // Configuration
  mfrb::CommitDecision commit(uint64_t eff, const Packet* race = nullptr);
  // Commit while the stream runs, with the COMMIT access phase some cycles after a shown header
  mfrb::CommitDecision commit_live(uint64_t eff, uint32_t delay, LiveCommit* seen = nullptr);
  // Take over banks the block has freed, after checking that the model lets them go
  uint32_t sync_banks();
  std::vector<uint64_t> ring_bases() const { return bases_; }

  // Checking
  void check(bool ok, const char* format, ...) __attribute__((format(printf, 3, 4)));
  void expect_reg(uint32_t addr, uint32_t expected, uint32_t mask, const char* name);
  void progress(const char* format, ...) __attribute__((format(printf, 2, 3)));
  void check_records(bool final_check);
  void check_rings();
  void final_check();
  int finish();
  uint64_t errors() const { return errors_; }
  // Simulated cycles a second of wall-clock time since the harness was built
  double cycle_rate() const;

  uint64_t watchdog_cycles = 4000000;
  // Cycles without a transfer on any port before the test fails as hung
  uint64_t transfer_timeout = 200000;
  // Cycles between a BEAM_SEL write and the BEAM_EXP reads of the final check
  uint32_t beam_sel_delay = 4;

  // Write bursts whose data is incomplete, and writes without a response
  int64_t open_write_bursts() const { return int64_t(aw_taken_) - int64_t(wlast_taken_); }
  uint64_t writes_outstanding() const { return aw_taken_ - b_taken_; }
  // Read bursts whose last beat has not returned
  uint64_t reads_outstanding() const { return ar_taken_ - rlast_taken_; }
  // Edge at which the last packet header was taken
  uint64_t header_taken_edge() const { return header_taken_edge_; }

  // Called after every rising edge with what the ports showed ahead of it
  std::function<void(const EdgeSample&)> on_edge;
  const EdgeSample& last_edge() const { return last_edge_; }

  // Checkpoints of the whole run between two edges. The RTL goes to path.rtl
  // and the testbench to path, and the test adds its own state through bench.
  using BenchState = std::function<void(StateFile&)>;
  bool save_checkpoint(const std::string& path, const BenchState& bench);
  bool restore_checkpoint(const std::string& path, const BenchState& bench);
  void checkpoint(StateFile& file);

 private:
  void drive_apb(bool sel, bool enable, bool write, uint32_t addr, uint32_t data, uint32_t strb);
  void sample_reset_outputs();
  void apply_rsp(const AxiRsp& rsp);
  AxiReq collect_req() const;

  std::string test_;
  uint64_t seed_ = 1;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vmfrb_top> top_;
  uint64_t cycle_ = 0;
  uint64_t last_progress_ = 0;
  uint64_t errors_ = 0;
  uint32_t reset_guard_ = 0;
  bool rst_low_ = false;
  uint64_t stall_cycles_ = 0;
  std::vector<uint64_t> bases_;
  std::chrono::steady_clock::time_point started_ = std::chrono::steady_clock::now();
  uint64_t resumed_cycle_ = 0;

  // Values sampled ahead of the last edge
  uint32_t prdata_ = 0;
  bool pslverr_ = false;
  bool pready_ = true;
  bool tready_ = false;
  bool sink_ready_ = false;

  AxiRsp last_rsp_{};
  uint64_t aw_taken_ = 0;
  uint64_t wlast_taken_ = 0;
  uint64_t b_taken_ = 0;
  uint64_t ar_taken_ = 0;
  uint64_t rlast_taken_ = 0;
  EdgeSample last_edge_{};

  // Beats held back from the model while a commit is being decided
  bool hold_model_ = false;
  bool pass_open_packet_ = false;
  std::vector<StreamBeat> held_beats_;
  uint64_t header_shown_edge_ = UINT64_MAX;
  uint64_t header_taken_edge_ = UINT64_MAX;

  // Search reset the model has not yet taken
  bool model_reset_armed_ = false;
  bool model_mid_packet_ = false;

  // Search reset window
  bool watch_halt_ = false;
  std::vector<uint64_t> halt_ready_cycles_;

  // CONTROL.SEARCH_RESET of the last cycle as the probe reports it, and the
  // packet state at s_axis
  bool search_reset_bit_ = false;
  uint64_t search_reset_done_edge_ = 0;
  bool port_open_packet_ = false;
  bool early_intake_seen_ = false;
};

// Test entry points
using TestBody = std::function<void(TopHarness&)>;
struct TestEntry {
  const char* name;
  const char* summary;
  TestBody body;
};
const std::vector<TestEntry>& test_list();

#endif
