// Sparse AXI4 memory model

#ifndef MFRB_AXI_MEM_H
#define MFRB_AXI_MEM_H

#include <array>
#include <cstdint>
#include <deque>
#include <ostream>
#include <random>
#include <string>
#include <unordered_map>
#include <utility>
#include <vector>

#include "../model/mfrb_state.h"

struct AxiMemConfig {
  uint32_t read_latency_min = 80;
  uint32_t read_latency_max = 160;
  uint32_t write_stall_percent = 20;
  uint32_t max_write_stall = 64;
  uint64_t seed = 1;
  bool out_of_order = true;
};

// Manager outputs, sampled just before a rising edge
struct AxiReq {
  bool awvalid;
  uint32_t awid;
  uint64_t awaddr;
  uint32_t awlen;
  uint32_t awsize;
  uint32_t awburst;
  bool wvalid;
  uint32_t wdata[16];
  uint64_t wstrb;
  bool wlast;
  bool bready;
  bool arvalid;
  uint32_t arid;
  uint64_t araddr;
  uint32_t arlen;
  uint32_t arsize;
  uint32_t arburst;
  bool rready;
};

// Manager inputs, driven after that edge
struct AxiRsp {
  bool awready;
  bool wready;
  bool bvalid;
  uint32_t bid;
  uint32_t bresp;
  bool arready;
  bool rvalid;
  uint32_t rid;
  uint32_t rresp;
  bool rlast;
  uint32_t rdata[16];
};

class AxiMem {
 public:
  static constexpr uint32_t kBeatBytes = 64;
  static constexpr uint32_t kPageBytes = 4096;
  static constexpr uint32_t kMaxBurstBeats = 16;
  static constexpr uint32_t kMaxReads = 64;
  static constexpr uint32_t kBurstIncr = 1;
  static constexpr uint32_t kSizeBeat = 6;
  static constexpr uint32_t kRespOkay = 0;
  static constexpr uint32_t kRespSlverr = 2;
  static constexpr uint32_t kRespDecerr = 3;

  explicit AxiMem(const AxiMemConfig& config);

  AxiRsp step(const AxiReq& req);
  void reset();

  uint8_t peek(uint64_t addr) const;
  void poke(uint64_t addr, uint8_t value);
  bool written(uint64_t addr) const;

  uint64_t read_bursts() const { return read_bursts_; }
  uint64_t read_beats() const { return read_beats_; }
  uint64_t write_bursts() const { return write_bursts_; }
  uint64_t write_beats() const { return write_beats_; }
  uint32_t max_outstanding_reads() const { return max_outstanding_reads_; }
  uint64_t protocol_errors() const { return protocol_errors_; }
  const std::string& first_error() const { return first_error_; }

  uint32_t reads_outstanding() const { return reads_outstanding_; }
  size_t writes_waiting() const { return write_data_queue_.size() + write_resp_queue_.size(); }

  // Hold awready and wready low, or start no read data, while set
  bool hold_writes = false;
  bool hold_reads = false;

  // Draw every write response latency from low to high cycles after the last
  // W beat, in place of the random stalls of the configuration
  void set_write_latency(uint32_t low, uint32_t high);
  // Keep bvalid low from cycle first up to, not including, cycle last
  void hold_write_responses(uint64_t first, uint64_t last);
  // Start no read beat from cycle first up to, not including, cycle last, also
  // inside a burst. A beat already shown stays valid until it is taken.
  void hold_read_data(uint64_t first, uint64_t last = UINT64_MAX);
  // End every read data hold that is still open at cycle last
  void end_read_holds(uint64_t last);
  uint64_t cycle() const { return cycle_; }

  // Answer the next read beat or write burst that covers addr, or that
  // overlaps first to last (not included), with resp in place of OKAY
  void inject_read_error(uint64_t addr, uint32_t resp = kRespSlverr);
  void inject_write_error(uint64_t addr, uint32_t resp = kRespSlverr);
  void inject_read_error_in(uint64_t first, uint64_t last, uint32_t resp);
  void inject_write_error_in(uint64_t first, uint64_t last, uint32_t resp);
  // Store the data of a write burst that gets an error response all the same
  bool keep_failed_writes = false;
  // Error responses taken by the manager
  uint64_t read_error_beats() const { return read_error_beats_; }
  uint64_t write_error_bursts() const { return write_error_bursts_; }
  size_t errors_armed() const { return read_errors_.size() + write_errors_.size(); }

  struct ArmedError {
    uint64_t first = 0;
    uint64_t last = 0;
    uint32_t resp = kRespSlverr;
    bool write = false;
    // Address of the beat or burst that took it, and the cycle
    uint64_t hit = 0;
    uint64_t cycle = 0;

    void checkpoint(StateFile& file) { transfer_all(file, first, last, resp, write, hit, cycle); }
  };
  const std::vector<ArmedError>& errors_taken() const { return errors_taken_; }

  // Value of a byte that nothing has written
  static uint8_t fill_pattern(uint64_t addr);

  // Every page that has been touched, in address order
  void write_image(std::ostream& out) const;

  void checkpoint(StateFile& file) {
    transfer_all(file, hold_writes, hold_reads, config_, rng_, cycle_, pages_, rsp_, last_req_,
                 aw_pending_, w_pending_, ar_pending_, reads_, reads_outstanding_, read_order_,
                 read_active_, read_active_id_, write_data_queue_, write_resp_queue_, bresp_index_,
                 write_latency_low_, write_latency_high_, bresp_holds_, read_holds_, read_errors_,
                 write_errors_, read_bursts_, read_beats_, write_bursts_, write_beats_,
                 max_outstanding_reads_, protocol_errors_, first_error_, keep_failed_writes,
                 read_error_beats_, write_error_bursts_, errors_taken_);
  }

 private:
  struct Page {
    std::array<uint8_t, kPageBytes> data;
    std::array<uint64_t, kPageBytes / 64> written;
  };

  struct ReadBurst {
    uint32_t id;
    uint64_t addr;
    uint32_t beats;
    uint32_t sent;
    uint64_t ready_cycle;
    uint64_t order;
  };

  struct WriteBurst {
    uint32_t id;
    uint64_t addr;
    uint32_t beats;
    uint32_t received;
    uint32_t resp;
    std::vector<uint8_t> data;
    std::vector<uint64_t> strobes;
    uint64_t ready_cycle;

    void checkpoint(StateFile& file) {
      transfer_all(file, id, addr, beats, received, resp, data, strobes, ready_cycle);
    }
  };

  void error(const std::string& message);
  void check_address(const char* channel, uint64_t addr, uint32_t len,
                     uint32_t size, uint32_t burst);
  void check_stable(const AxiReq& req);
  void accept_read(const AxiReq& req);
  void accept_write_address(const AxiReq& req);
  void accept_write_data(const AxiReq& req);
  void retire_write(const WriteBurst& burst);
  uint32_t take_error(std::vector<ArmedError>& armed, uint64_t first, uint64_t last);
  void present_read(AxiRsp& rsp);
  void present_write_response(AxiRsp& rsp);
  bool chance(uint32_t percent);
  uint32_t uniform(uint32_t low, uint32_t high);
  Page& page_for(uint64_t addr);

  AxiMemConfig config_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;

  std::unordered_map<uint64_t, Page> pages_;

  AxiRsp rsp_{};
  AxiReq last_req_{};
  bool aw_pending_ = false;
  bool w_pending_ = false;
  bool ar_pending_ = false;

  // Reads in flight, one queue per ID
  std::unordered_map<uint32_t, std::deque<ReadBurst>> reads_;
  uint32_t reads_outstanding_ = 0;
  uint64_t read_order_ = 0;
  bool read_active_ = false;
  uint32_t read_active_id_ = 0;

  // Writes waiting for data, then for their response
  std::deque<WriteBurst> write_data_queue_;
  std::deque<WriteBurst> write_resp_queue_;
  size_t bresp_index_ = 0;
  uint32_t write_latency_low_ = 0;
  uint32_t write_latency_high_ = 0;
  std::vector<std::pair<uint64_t, uint64_t>> bresp_holds_;
  std::vector<std::pair<uint64_t, uint64_t>> read_holds_;

  std::vector<ArmedError> read_errors_;
  std::vector<ArmedError> write_errors_;
  std::vector<ArmedError> errors_taken_;
  uint64_t read_error_beats_ = 0;
  uint64_t write_error_bursts_ = 0;

  uint64_t read_bursts_ = 0;
  uint64_t read_beats_ = 0;
  uint64_t write_bursts_ = 0;
  uint64_t write_beats_ = 0;
  uint32_t max_outstanding_reads_ = 0;
  uint64_t protocol_errors_ = 0;
  std::string first_error_;
};

#endif
