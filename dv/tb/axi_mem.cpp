// Sparse AXI4 memory model

#include "axi_mem.h"

#include <algorithm>
#include <cstring>
#include <sstream>

namespace {

// Chance in percent that a ready output drops for one cycle
constexpr uint32_t kReadyDropPercent = 10;

// Chance in percent of an idle cycle between two beats of one read burst
constexpr uint32_t kReadBubblePercent = 3;

// Fewest cycles from the last W beat to its B response
constexpr uint32_t kWriteRespLatency = 2;

bool same_address(uint64_t a_addr, uint32_t a_id, uint32_t a_len, uint32_t a_size,
                  uint32_t a_burst, uint64_t b_addr, uint32_t b_id, uint32_t b_len,
                  uint32_t b_size, uint32_t b_burst) {
  return a_addr == b_addr && a_id == b_id && a_len == b_len && a_size == b_size &&
         a_burst == b_burst;
}

}  // namespace

AxiMem::AxiMem(const AxiMemConfig& config) : config_(config), rng_(config.seed) {
  if (config_.read_latency_max < config_.read_latency_min) {
    config_.read_latency_max = config_.read_latency_min;
  }
  if (config_.read_latency_min == 0) {
    config_.read_latency_min = 1;
    config_.read_latency_max = std::max<uint32_t>(config_.read_latency_max, 1);
  }
}

uint8_t AxiMem::fill_pattern(uint64_t addr) {
  uint8_t value = 0xA5;
  for (int shift = 0; shift < 40; shift += 8) value ^= static_cast<uint8_t>(addr >> shift);
  return value;
}

AxiMem::Page& AxiMem::page_for(uint64_t addr) {
  const uint64_t number = addr / kPageBytes;
  auto found = pages_.find(number);
  if (found != pages_.end()) return found->second;

  // Fill a new page with the pattern of unwritten bytes
  Page& page = pages_[number];
  for (uint32_t offset = 0; offset < kPageBytes; ++offset) {
    page.data[offset] = fill_pattern(number * kPageBytes + offset);
  }
  page.written.fill(0);
  return page;
}

void AxiMem::write_image(std::ostream& out) const {
  std::vector<uint64_t> numbers;
  numbers.reserve(pages_.size());
  for (const auto& entry : pages_) numbers.push_back(entry.first);
  std::sort(numbers.begin(), numbers.end());
  for (uint64_t number : numbers) {
    const Page& page = pages_.at(number);
    out.write(reinterpret_cast<const char*>(&number), sizeof number);
    out.write(reinterpret_cast<const char*>(page.data.data()), page.data.size());
    out.write(reinterpret_cast<const char*>(page.written.data()),
              page.written.size() * sizeof(uint64_t));
  }
}

uint8_t AxiMem::peek(uint64_t addr) const {
  auto found = pages_.find(addr / kPageBytes);
  if (found == pages_.end()) return fill_pattern(addr);
  return found->second.data[addr % kPageBytes];
}

void AxiMem::poke(uint64_t addr, uint8_t value) {
  Page& page = page_for(addr);
  const uint32_t offset = addr % kPageBytes;
  page.data[offset] = value;
  page.written[offset / 64] |= uint64_t{1} << (offset % 64);
}

bool AxiMem::written(uint64_t addr) const {
  auto found = pages_.find(addr / kPageBytes);
  if (found == pages_.end()) return false;
  const uint32_t offset = addr % kPageBytes;
  return (found->second.written[offset / 64] >> (offset % 64)) & 1;
}

void AxiMem::set_write_latency(uint32_t low, uint32_t high) {
  write_latency_low_ = std::max(low, kWriteRespLatency);
  write_latency_high_ = std::max(high, write_latency_low_);
}

void AxiMem::hold_write_responses(uint64_t first, uint64_t last) {
  bresp_holds_.push_back({first, last});
}

void AxiMem::hold_read_data(uint64_t first, uint64_t last) { read_holds_.push_back({first, last}); }

void AxiMem::end_read_holds(uint64_t last) {
  for (auto& hold : read_holds_) {
    if (hold.second > last) hold.second = std::max(hold.first, last);
  }
}

void AxiMem::inject_read_error(uint64_t addr, uint32_t resp) {
  inject_read_error_in(addr, addr + 1, resp);
}

void AxiMem::inject_write_error(uint64_t addr, uint32_t resp) {
  inject_write_error_in(addr, addr + 1, resp);
}

void AxiMem::inject_read_error_in(uint64_t first, uint64_t last, uint32_t resp) {
  ArmedError armed;
  armed.first = first;
  armed.last = last;
  armed.resp = resp;
  read_errors_.push_back(armed);
}

void AxiMem::inject_write_error_in(uint64_t first, uint64_t last, uint32_t resp) {
  ArmedError armed;
  armed.first = first;
  armed.last = last;
  armed.resp = resp;
  armed.write = true;
  write_errors_.push_back(armed);
}

bool AxiMem::chance(uint32_t percent) {
  return std::uniform_int_distribution<uint32_t>(0, 99)(rng_) < percent;
}

uint32_t AxiMem::uniform(uint32_t low, uint32_t high) {
  return std::uniform_int_distribution<uint32_t>(low, high)(rng_);
}

void AxiMem::error(const std::string& message) {
  if (protocol_errors_ == 0) {
    std::ostringstream text;
    text << "cycle " << cycle_ << ": " << message;
    first_error_ = text.str();
  }
  ++protocol_errors_;
}

void AxiMem::reset() {
  rsp_ = AxiRsp{};
  last_req_ = AxiReq{};
  aw_pending_ = false;
  w_pending_ = false;
  ar_pending_ = false;
  reads_.clear();
  reads_outstanding_ = 0;
  read_active_ = false;
  write_data_queue_.clear();
  write_resp_queue_.clear();
}

void AxiMem::check_address(const char* channel, uint64_t addr, uint32_t len,
                           uint32_t size, uint32_t burst) {
  std::ostringstream where;
  where << channel << " burst at 0x" << std::hex << addr << std::dec << " len " << len;
  if (burst != kBurstIncr) error(where.str() + ": burst type is not INCR");
  if (size != kSizeBeat) error(where.str() + ": size is not 6 (64 bytes)");
  if (len >= kMaxBurstBeats) error(where.str() + ": longer than 16 beats");
  if (addr % kBeatBytes != 0) error(where.str() + ": address not aligned to a beat");
  if (addr % kPageBytes + uint64_t{len + 1} * kBeatBytes > kPageBytes) {
    error(where.str() + ": crosses a 4 KiB boundary");
  }
}

void AxiMem::check_stable(const AxiReq& req) {
  const AxiReq& old = last_req_;
  if (aw_pending_) {
    if (!req.awvalid) {
      error("awvalid dropped before awready");
    } else if (!same_address(req.awaddr, req.awid, req.awlen, req.awsize, req.awburst,
                             old.awaddr, old.awid, old.awlen, old.awsize, old.awburst)) {
      error("AW payload changed while waiting for awready");
    }
  }
  if (w_pending_) {
    if (!req.wvalid) {
      error("wvalid dropped before wready");
    } else if (std::memcmp(req.wdata, old.wdata, sizeof(req.wdata)) != 0 ||
               req.wstrb != old.wstrb || req.wlast != old.wlast) {
      error("W payload changed while waiting for wready");
    }
  }
  if (ar_pending_) {
    if (!req.arvalid) {
      error("arvalid dropped before arready");
    } else if (!same_address(req.araddr, req.arid, req.arlen, req.arsize, req.arburst,
                             old.araddr, old.arid, old.arlen, old.arsize, old.arburst)) {
      error("AR payload changed while waiting for arready");
    }
  }
}

uint32_t AxiMem::take_error(std::vector<ArmedError>& armed, uint64_t first, uint64_t last) {
  auto hit = std::find_if(armed.begin(), armed.end(), [&](const ArmedError& error) {
    return error.first < last && first < error.last;
  });
  if (hit == armed.end()) return kRespOkay;
  ArmedError taken = *hit;
  armed.erase(hit);
  taken.hit = first;
  taken.cycle = cycle_;
  errors_taken_.push_back(taken);
  return taken.resp;
}

void AxiMem::accept_read(const AxiReq& req) {
  check_address("AR", req.araddr, req.arlen, req.arsize, req.arburst);

  std::deque<ReadBurst>& queue = reads_[req.arid];
  if (!queue.empty()) {
    error("arid " + std::to_string(req.arid) + " reused while a read with it is outstanding");
  }
  if (reads_outstanding_ >= kMaxReads) error("more than 64 reads outstanding");

  ReadBurst burst{};
  burst.id = req.arid;
  burst.addr = req.araddr;
  burst.beats = req.arlen + 1;
  burst.sent = 0;
  burst.ready_cycle = cycle_ + uniform(config_.read_latency_min, config_.read_latency_max);
  burst.order = read_order_++;
  queue.push_back(burst);

  ++reads_outstanding_;
  ++read_bursts_;
  max_outstanding_reads_ = std::max(max_outstanding_reads_, reads_outstanding_);
}

void AxiMem::accept_write_address(const AxiReq& req) {
  check_address("AW", req.awaddr, req.awlen, req.awsize, req.awburst);

  WriteBurst burst{};
  burst.id = req.awid;
  burst.addr = req.awaddr;
  burst.beats = req.awlen + 1;
  burst.received = 0;
  burst.data.assign(size_t{burst.beats} * kBeatBytes, 0);
  burst.strobes.assign(burst.beats, 0);
  write_data_queue_.push_back(std::move(burst));
  ++write_bursts_;
}

void AxiMem::accept_write_data(const AxiReq& req) {
  ++write_beats_;
  if (write_data_queue_.empty()) {
    error("W beat with no write address accepted before or with it");
    return;
  }

  // Store the beat in the oldest burst still waiting for data
  WriteBurst& burst = write_data_queue_.front();
  std::memcpy(&burst.data[size_t{burst.received} * kBeatBytes], req.wdata, kBeatBytes);
  burst.strobes[burst.received] = req.wstrb;
  ++burst.received;

  const bool last = burst.received == burst.beats;
  if (req.wlast != last) {
    std::ostringstream text;
    text << "wlast " << (req.wlast ? "set" : "missing") << " on beat " << burst.received
         << " of a " << burst.beats << "-beat burst at 0x" << std::hex << burst.addr;
    error(text.str());
  }
  if (!last) return;

  // Schedule the response after a random stall
  if (write_latency_high_ > 0) {
    burst.ready_cycle = cycle_ + uniform(write_latency_low_, write_latency_high_);
  } else {
    uint32_t stall = 0;
    if (config_.max_write_stall > 0 && chance(config_.write_stall_percent)) {
      stall = uniform(1, config_.max_write_stall);
    }
    burst.ready_cycle = cycle_ + kWriteRespLatency + stall;
  }
  const uint64_t end = burst.addr + uint64_t{burst.beats} * kBeatBytes;
  burst.resp = take_error(write_errors_, burst.addr, end);
  write_resp_queue_.push_back(std::move(burst));
  write_data_queue_.pop_front();
}

void AxiMem::retire_write(const WriteBurst& burst) {
  if (burst.resp != kRespOkay && !keep_failed_writes) return;
  for (uint32_t beat = 0; beat < burst.beats; ++beat) {
    for (uint32_t byte = 0; byte < kBeatBytes; ++byte) {
      if ((burst.strobes[beat] >> byte) & 1) {
        poke(burst.addr + uint64_t{beat} * kBeatBytes + byte,
             burst.data[size_t{beat} * kBeatBytes + byte]);
      }
    }
  }
}

void AxiMem::present_read(AxiRsp& rsp) {
  rsp.rvalid = false;
  rsp.rlast = false;
  rsp.rid = 0;
  rsp.rresp = kRespOkay;
  std::memset(rsp.rdata, 0, sizeof(rsp.rdata));
  for (const auto& hold : read_holds_) {
    if (cycle_ >= hold.first && cycle_ < hold.second) return;
  }

  if (!read_active_) {
    if (hold_reads) return;

    // Pick a burst among the ID queue heads whose latency has passed
    std::vector<uint32_t> ready_ids;
    uint32_t oldest_id = 0;
    uint64_t oldest_order = UINT64_MAX;
    for (const auto& [id, queue] : reads_) {
      if (queue.empty()) continue;
      const ReadBurst& head = queue.front();
      if (head.order < oldest_order) {
        oldest_order = head.order;
        oldest_id = id;
      }
      if (head.ready_cycle <= cycle_) ready_ids.push_back(id);
    }
    if (config_.out_of_order) {
      if (ready_ids.empty()) return;
      std::sort(ready_ids.begin(), ready_ids.end());
      read_active_id_ = ready_ids[uniform(0, ready_ids.size() - 1)];
    } else {
      if (oldest_order == UINT64_MAX || reads_[oldest_id].front().ready_cycle > cycle_) return;
      read_active_id_ = oldest_id;
    }
    read_active_ = true;
  } else if (chance(kReadBubblePercent)) {
    return;
  }

  const ReadBurst& burst = reads_[read_active_id_].front();
  const uint64_t addr = burst.addr + uint64_t{burst.sent} * kBeatBytes;
  uint8_t bytes[kBeatBytes];
  for (uint32_t byte = 0; byte < kBeatBytes; ++byte) bytes[byte] = peek(addr + byte);
  std::memcpy(rsp.rdata, bytes, kBeatBytes);
  rsp.rvalid = true;
  rsp.rid = burst.id;
  rsp.rlast = burst.sent + 1 == burst.beats;
  rsp.rresp = take_error(read_errors_, addr, addr + kBeatBytes);
}

void AxiMem::present_write_response(AxiRsp& rsp) {
  rsp.bvalid = false;
  rsp.bid = 0;
  rsp.bresp = kRespOkay;
  for (const auto& hold : bresp_holds_) {
    if (cycle_ >= hold.first && cycle_ < hold.second) return;
  }

  // Only the oldest response of each ID may go
  std::vector<size_t> eligible;
  std::vector<uint32_t> seen_ids;
  for (size_t index = 0; index < write_resp_queue_.size(); ++index) {
    const WriteBurst& burst = write_resp_queue_[index];
    if (std::find(seen_ids.begin(), seen_ids.end(), burst.id) != seen_ids.end()) continue;
    seen_ids.push_back(burst.id);
    if (burst.ready_cycle <= cycle_) eligible.push_back(index);
    if (!config_.out_of_order) break;
  }
  if (eligible.empty()) return;

  bresp_index_ = config_.out_of_order ? eligible[uniform(0, eligible.size() - 1)] : eligible[0];
  const WriteBurst& burst = write_resp_queue_[bresp_index_];
  rsp.bvalid = true;
  rsp.bid = burst.id;
  rsp.bresp = burst.resp;
}

AxiRsp AxiMem::step(const AxiReq& req) {
  ++cycle_;
  check_stable(req);

  const bool aw_handshake = req.awvalid && rsp_.awready;
  const bool w_handshake = req.wvalid && rsp_.wready;
  const bool ar_handshake = req.arvalid && rsp_.arready;
  const bool b_handshake = rsp_.bvalid && req.bready;
  const bool r_handshake = rsp_.rvalid && req.rready;

  // Retire the response beats taken at this edge
  if (r_handshake) {
    ++read_beats_;
    if (rsp_.rresp != kRespOkay) ++read_error_beats_;
    ReadBurst& burst = reads_[read_active_id_].front();
    ++burst.sent;
    if (burst.sent == burst.beats) {
      reads_[read_active_id_].pop_front();
      read_active_ = false;
      --reads_outstanding_;
    }
  }
  if (b_handshake) {
    if (rsp_.bresp != kRespOkay) ++write_error_bursts_;
    retire_write(write_resp_queue_[bresp_index_]);
    write_resp_queue_.erase(write_resp_queue_.begin() + bresp_index_);
  }

  // Accept requests, an address ahead of data taken at the same edge
  if (ar_handshake) accept_read(req);
  if (aw_handshake) accept_write_address(req);
  if (w_handshake) accept_write_data(req);

  aw_pending_ = req.awvalid && !aw_handshake;
  w_pending_ = req.wvalid && !w_handshake;
  ar_pending_ = req.arvalid && !ar_handshake;
  last_req_ = req;

  // Hold a response that was not taken, otherwise present the next one
  AxiRsp next = rsp_;
  if (!(rsp_.rvalid && !r_handshake)) present_read(next);
  if (!(rsp_.bvalid && !b_handshake)) present_write_response(next);
  next.awready = !chance(kReadyDropPercent) && !hold_writes;
  next.wready = !chance(kReadyDropPercent) && !hold_writes;
  next.arready = !chance(kReadyDropPercent);

  rsp_ = next;
  return rsp_;
}
