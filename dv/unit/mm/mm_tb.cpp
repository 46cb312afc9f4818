// Memory manager unit testbench

#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <unordered_map>
#include <unordered_set>
#include <vector>

#include "Vmfrb_mm_tb.h"
#include "axi_mem.h"
#include "verilated.h"

namespace {

// Widths of mfrb_pkg, small and full configurations alike
constexpr int kClients = 5;
constexpr int kCutout = 4;
constexpr uint32_t kAddrW = 28;
constexpr uint32_t kLenW = 8;
constexpr uint32_t kDataW = 512;
constexpr uint32_t kStrbW = 64;
constexpr uint32_t kRdReqW = kAddrW + kLenW;
constexpr uint32_t kRdDataW = kDataW + 2;
constexpr uint32_t kWrBeatW = kAddrW + kDataW + kStrbW + 1;
constexpr uint32_t kBeatBytes = 64;
constexpr uint32_t kPageBeats = 64;
constexpr uint32_t kMaxBurst = 16;
constexpr uint32_t kMaxReads = 64;
constexpr uint16_t kDefaultWeights = 0x1482;

// Client address regions, in beats
constexpr uint64_t kRegionBeats = 4096;
constexpr uint64_t kSharedBase = 0x20000;
constexpr uint64_t kSharedBeats = 1024;

// Cycles without progress that count as a hang
constexpr uint64_t kWatchdogCycles = 20000;

// Cut-out guarantee of 2 GB/s, one beat per 19.2 cycles at 600 MHz
constexpr double kCutoutCyclesPerBeat = 19.2;
constexpr uint64_t kShareWindow = 4096;

// Gap fill of the fill test: 1,024 pass-0 and 2 x 512 decimated samples of
// the full configuration, 16 beats each, with a live sample every 256 cycles
constexpr uint32_t kSampleBeats = 16;
constexpr uint32_t kFillSamples = 2048;
constexpr uint64_t kLivePeriod = 256;
constexpr uint64_t kLiveWaitLimit = 512;

constexpr uint64_t kNone = UINT64_MAX;

using Beat = std::array<uint8_t, kBeatBytes>;

template <std::size_t N>
void put_bits(VlWide<N>& wide, uint32_t lsb, uint32_t width, uint64_t value) {
  while (width > 0) {
    const uint32_t word = lsb / 32;
    const uint32_t offset = lsb % 32;
    const uint32_t count = std::min<uint32_t>(width, 32 - offset);
    const uint32_t mask = (count == 32 ? 0xFFFFFFFFu : ((1u << count) - 1)) << offset;
    wide[word] = (wide[word] & ~mask) | ((static_cast<uint32_t>(value) << offset) & mask);
    value >>= count;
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

template <std::size_t N>
void put_beat(VlWide<N>& wide, uint32_t lsb, const Beat& beat) {
  for (uint32_t word = 0; word < kBeatBytes / 4; ++word) {
    uint32_t value;
    std::memcpy(&value, &beat[word * 4], 4);
    put_bits(wide, lsb + word * 32, 32, value);
  }
}

template <std::size_t N>
Beat get_beat(const VlWide<N>& wide, uint32_t lsb) {
  Beat beat;
  for (uint32_t word = 0; word < kBeatBytes / 4; ++word) {
    const uint32_t value = static_cast<uint32_t>(get_bits(wide, lsb + word * 32, 32));
    std::memcpy(&beat[word * 4], &value, 4);
  }
  return beat;
}

struct ExpectedBeat {
  uint64_t addr;
  bool last;
  bool error;
  Beat data;
};

struct WriteBeat {
  uint64_t addr;
  Beat data;
  uint64_t strobes;
  bool mark;
  bool fill;
};

struct Group {
  std::vector<WriteBeat> beats;
  bool error;
};

struct Traffic {
  uint32_t read_percent[kClients];
  uint32_t write_percent[kClients];
  uint32_t read_len_min;
  uint32_t read_len_max;
  uint32_t short_read_percent;
  uint32_t run_len_min;
  uint32_t run_len_max;
  uint32_t mark_percent;
  uint32_t partial_strobe_percent;
  uint32_t shared_read_percent;
  uint32_t read_beat_cap;
};

struct Client {
  int index = 0;
  uint64_t base = 0;

  bool rd_valid = false;
  uint64_t rd_addr = 0;
  uint32_t rd_beats = 0;
  std::deque<ExpectedBeat> rd_expect;
  std::unordered_map<uint64_t, int> rd_busy;

  bool wr_valid = false;
  WriteBeat wr_beat{};
  std::vector<WriteBeat> open_group;
  bool open_error = false;
  std::deque<Group> groups;
  std::unordered_set<uint64_t> wr_busy;
  uint64_t run_next = 0;
  uint32_t run_left = 0;

  uint64_t armed_read = kNone;
  bool armed_read_taken = false;
  uint64_t armed_write = kNone;

  uint64_t requests = 0;
  uint64_t requested_beats = 0;
  uint64_t read_beats = 0;
  uint64_t write_beats = 0;
  uint64_t dones = 0;

  bool idle() const {
    return !rd_valid && !wr_valid && rd_expect.empty() && groups.empty() && open_group.empty();
  }
};

class Bench {
 public:
  Bench(const std::string& test, uint64_t seed, int argc, char** argv);
  int run();

 private:
  void fail(const std::string& message);
  void note_progress() { last_progress_ = cycle_; }

  Beat shadow_beat(uint64_t addr) const;
  void preload();

  void drive_inputs();
  void sample_and_check();
  void clock();
  void apply_reset(uint32_t cycles);

  void client_read_data(Client& client, const Beat& data, bool error, bool last);
  void client_done(Client& client, bool error);
  void client_next(Client& client);
  bool pick_read(Client& client);
  bool pick_write(Client& client);
  bool pick_ring_sample(Client& client);
  bool write_free(const Client& client, uint64_t addr) const;
  void reset_clients();

  bool all_idle() const;
  void dump_state();
  bool halt_settled() const;
  bool drain(uint64_t limit);
  void run_traffic(uint64_t cycles);
  void report_progress();
  bool final_checks();

  int test_random();
  int test_outstanding();
  int test_bursts();
  int test_share();
  int test_fill();
  int test_halt();
  int test_error();
  int test_reset();
  int finish(const std::string& figures);

  std::string test_;
  uint64_t seed_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vmfrb_mm_tb> top_;
  std::unique_ptr<AxiMem> mem_;
  std::mt19937_64 rng_;

  Client clients_[kClients];
  Traffic traffic_{};
  bool generate_ = false;
  bool halt_ = false;
  bool in_reset_ = false;
  std::unordered_map<uint64_t, Beat> shadow_;

  uint64_t cycle_ = 0;
  uint64_t last_progress_ = 0;
  uint64_t failures_ = 0;
  std::string first_failure_;

  // Observed on the AXI port
  AxiRsp rsp_{};
  AxiReq req_{};
  uint64_t axi_reads_open_ = 0;
  uint64_t axi_writes_open_ = 0;
  uint32_t axi_w_in_burst_ = 0;
  uint64_t idle_mismatch_ = 0;

  // Counts since the last reset
  uint64_t base_read_beats_ = 0;
  uint64_t base_write_beats_ = 0;
  uint64_t requested_since_reset_ = 0;
  uint64_t written_since_reset_ = 0;

  uint64_t rd_err_strobes_ = 0;
  uint64_t wr_err_strobes_ = 0;
  uint64_t read_errors_seen_ = 0;
  uint64_t write_errors_seen_ = 0;

  // Burst bounds from the client requests
  uint64_t aligned_read_bursts_ = 0;
  uint64_t greedy_read_bursts_ = 0;

  // Cut-out share windows
  bool measure_share_ = false;
  uint64_t window_start_ = 0;
  uint64_t window_cutout_reads_ = 0;
  uint64_t window_cutout_writes_ = 0;
  double share_min_reads_ = 1e9;
  double share_min_writes_ = 1e9;
  double share_min_total_ = 1e9;
  uint64_t share_windows_ = 0;

  // Gap fill on the ring writer port
  bool fill_mode_ = false;
  uint32_t fill_samples_left_ = 0;
  uint32_t sample_beat_ = 0;
  bool sample_fill_ = false;
  uint64_t fill_next_ = 0;
  uint64_t sample_addr_ = 0;
  uint64_t live_next_ = 0;
  uint64_t live_due_ = 0;
  uint64_t live_offered_ = kNone;
  uint64_t live_wait_max_ = 0;
  uint64_t live_beats_ = 0;
  uint64_t fill_beats_ = 0;
  uint64_t fill_start_ = kNone;
  uint64_t fill_end_ = kNone;
  uint64_t fill_cutout_reads_ = 0;
  uint64_t fill_cutout_writes_ = 0;
};

uint64_t aligned_bursts(uint64_t addr, uint64_t beats) {
  uint64_t count = 0;
  while (beats > 0) {
    const uint64_t room = kMaxBurst - addr % kMaxBurst;
    const uint64_t take = std::min(room, beats);
    addr += take;
    beats -= take;
    ++count;
  }
  return count;
}

uint64_t greedy_bursts(uint64_t addr, uint64_t beats) {
  uint64_t count = 0;
  while (beats > 0) {
    const uint64_t room = kPageBeats - addr % kPageBeats;
    const uint64_t take = std::min<uint64_t>({room, beats, kMaxBurst});
    addr += take;
    beats -= take;
    ++count;
  }
  return count;
}

Bench::Bench(const std::string& test, uint64_t seed, int argc, char** argv)
    : test_(test), seed_(seed), rng_(seed * 0x9E3779B97F4A7C15ull + 17) {
  context_ = std::make_unique<VerilatedContext>();
  context_->commandArgs(argc, argv);
  context_->fatalOnError(false);
  top_ = std::make_unique<Vmfrb_mm_tb>(context_.get());

  AxiMemConfig config;
  config.seed = seed * 31 + 5;
  mem_ = std::make_unique<AxiMem>(config);

  for (int index = 0; index < kClients; ++index) {
    clients_[index].index = index;
    clients_[index].base = 0x1000 + uint64_t(index) * kRegionBeats * 2;
  }

  // Default traffic, changed by each test
  for (int index = 0; index < kClients; ++index) {
    traffic_.read_percent[index] = 10;
    traffic_.write_percent[index] = 20;
  }
  traffic_.read_len_min = 1;
  traffic_.read_len_max = 256;
  traffic_.short_read_percent = 30;
  traffic_.run_len_min = 1;
  traffic_.run_len_max = 48;
  traffic_.mark_percent = 5;
  traffic_.partial_strobe_percent = 20;
  traffic_.shared_read_percent = 15;
  traffic_.read_beat_cap = 1024;

  top_->ctrl_mm_weight = kDefaultWeights;
}

void Bench::fail(const std::string& message) {
  if (failures_ == 0) {
    first_failure_ = "cycle " + std::to_string(cycle_) + ": " + message;
    std::printf("  error at %s\n", first_failure_.c_str());
  }
  ++failures_;
}

Beat Bench::shadow_beat(uint64_t addr) const {
  auto found = shadow_.find(addr);
  if (found != shadow_.end()) return found->second;
  Beat beat;
  for (uint32_t byte = 0; byte < kBeatBytes; ++byte) {
    beat[byte] = AxiMem::fill_pattern(addr * kBeatBytes + byte);
  }
  return beat;
}

void Bench::preload() {
  // Fill the shared region and the first part of every client region
  auto fill = [&](uint64_t first, uint64_t count) {
    for (uint64_t addr = first; addr < first + count; ++addr) {
      Beat beat;
      for (auto& byte : beat) byte = static_cast<uint8_t>(rng_());
      for (uint32_t byte = 0; byte < kBeatBytes; ++byte) {
        mem_->poke(addr * kBeatBytes + byte, beat[byte]);
      }
      shadow_[addr] = beat;
    }
  };
  fill(kSharedBase, kSharedBeats);
  for (const Client& client : clients_) fill(client.base, kRegionBeats / 4);
}

void Bench::drive_inputs() {
  top_->cli_mm_rd_valid = 0;
  top_->cli_mm_wr_valid = 0;
  for (const Client& client : clients_) {
    const uint32_t c = client.index;
    if (client.rd_valid) {
      top_->cli_mm_rd_valid |= 1u << c;
      put_bits(top_->cli_mm_rd_req, c * kRdReqW, kLenW, client.rd_beats - 1);
      put_bits(top_->cli_mm_rd_req, c * kRdReqW + kLenW, kAddrW, client.rd_addr);
    }
    if (client.wr_valid) {
      const uint32_t lsb = c * kWrBeatW;
      top_->cli_mm_wr_valid |= 1u << c;
      put_bits(top_->cli_mm_wr_beat, lsb, 1, client.wr_beat.mark);
      put_bits(top_->cli_mm_wr_beat, lsb + 1, kStrbW, client.wr_beat.strobes);
      put_beat(top_->cli_mm_wr_beat, lsb + 1 + kStrbW, client.wr_beat.data);
      put_bits(top_->cli_mm_wr_beat, lsb + 1 + kStrbW + kDataW, kAddrW, client.wr_beat.addr);
    }
  }
  top_->rw_mm_wr_fill = clients_[0].wr_valid && clients_[0].wr_beat.fill;
  top_->ctrl_all_halt = halt_;

  top_->m_axi_awready = rsp_.awready;
  top_->m_axi_wready = rsp_.wready;
  top_->m_axi_bvalid = rsp_.bvalid;
  top_->m_axi_bid = rsp_.bid;
  top_->m_axi_bresp = rsp_.bresp;
  top_->m_axi_arready = rsp_.arready;
  top_->m_axi_rvalid = rsp_.rvalid;
  top_->m_axi_rid = rsp_.rid;
  top_->m_axi_rresp = rsp_.rresp;
  top_->m_axi_rlast = rsp_.rlast;
  for (uint32_t word = 0; word < 16; ++word) top_->m_axi_rdata[word] = rsp_.rdata[word];
}

bool Bench::write_free(const Client& client, uint64_t addr) const {
  if (client.wr_busy.count(addr) != 0) return false;
  auto busy = client.rd_busy.find(addr);
  if (busy != client.rd_busy.end() && busy->second > 0) return false;
  if (client.armed_read == addr) return false;
  return true;
}

bool Bench::pick_read(Client& client) {
  if (client.rd_expect.size() + traffic_.read_len_max > traffic_.read_beat_cap) return false;

  std::uniform_int_distribution<uint32_t> percent(0, 99);
  uint32_t beats;
  if (percent(rng_) < traffic_.short_read_percent) {
    beats = std::uniform_int_distribution<uint32_t>(traffic_.read_len_min,
                                                    std::min<uint32_t>(8, traffic_.read_len_max))(rng_);
  } else {
    beats = std::uniform_int_distribution<uint32_t>(traffic_.read_len_min, traffic_.read_len_max)(rng_);
  }

  // Aim at an armed error address, otherwise anywhere in the region
  uint64_t addr;
  const bool aim = client.armed_read != kNone && !client.armed_read_taken;
  if (aim) {
    const uint64_t back = std::uniform_int_distribution<uint64_t>(0, beats - 1)(rng_);
    addr = std::max(client.base, client.armed_read - back);
    if (addr + beats > client.base + kRegionBeats) addr = client.base + kRegionBeats - beats;
  } else if (percent(rng_) < traffic_.shared_read_percent) {
    addr = kSharedBase + std::uniform_int_distribution<uint64_t>(0, kSharedBeats - beats)(rng_);
  } else {
    addr = client.base + std::uniform_int_distribution<uint64_t>(0, kRegionBeats - beats)(rng_);
  }

  // Never read a beat with a write in flight, or the armed beat twice
  for (uint64_t beat = addr; beat < addr + beats; ++beat) {
    if (client.wr_busy.count(beat) != 0) return false;
    if (client.armed_read == beat && client.armed_read_taken) return false;
  }

  client.rd_valid = true;
  client.rd_addr = addr;
  client.rd_beats = beats;
  for (uint64_t beat = addr; beat < addr + beats; ++beat) ++client.rd_busy[beat];
  return true;
}

bool Bench::pick_write(Client& client) {
  if (client.run_left == 0 || !write_free(client, client.run_next) ||
      client.run_next >= client.base + kRegionBeats) {
    uint64_t start;
    if (client.armed_write != kNone && write_free(client, client.armed_write)) {
      start = client.armed_write;
    } else {
      start = client.base + std::uniform_int_distribution<uint64_t>(0, kRegionBeats - 1)(rng_);
    }
    if (!write_free(client, start)) return false;
    client.run_next = start;
    client.run_left = std::uniform_int_distribution<uint32_t>(traffic_.run_len_min, traffic_.run_len_max)(rng_);
  }

  WriteBeat beat{};
  beat.addr = client.run_next;
  for (auto& byte : beat.data) byte = static_cast<uint8_t>(rng_());
  std::uniform_int_distribution<uint32_t> percent(0, 99);
  beat.strobes = percent(rng_) < traffic_.partial_strobe_percent ? rng_() : ~uint64_t{0};

  ++client.run_next;
  --client.run_left;
  const bool run_end = client.run_left == 0 || client.run_next >= client.base + kRegionBeats;
  beat.mark = (run_end && percent(rng_) < 70) || percent(rng_) < traffic_.mark_percent;
  if (!generate_ || halt_) beat.mark = true;

  client.wr_valid = true;
  client.wr_beat = beat;
  client.wr_busy.insert(beat.addr);
  return true;
}

bool Bench::pick_ring_sample(Client& client) {
  const uint64_t half = kRegionBeats / 2;

  // Choose the next sample, live ones first as the ring writer does
  if (sample_beat_ == 0) {
    if (!generate_) return false;
    const bool live = cycle_ >= live_due_;
    if (!live && fill_samples_left_ == 0) return false;
    const uint64_t addr = live ? live_next_ : fill_next_;
    for (uint64_t beat = addr; beat < addr + kSampleBeats; ++beat) {
      if (!write_free(client, beat)) return false;
    }
    sample_addr_ = addr;
    sample_fill_ = !live;
    if (live) {
      live_next_ = client.base + half + (live_next_ - client.base - half + kSampleBeats) % half;
      live_due_ += kLivePeriod;
    } else {
      fill_next_ = client.base + (fill_next_ - client.base + kSampleBeats) % half;
      --fill_samples_left_;
      if (fill_start_ == kNone) fill_start_ = cycle_;
    }
  }

  // Send the sample beat by beat, marking its last beat
  WriteBeat beat{};
  beat.addr = sample_addr_ + sample_beat_;
  beat.fill = sample_fill_;
  if (!beat.fill) {
    for (auto& byte : beat.data) byte = static_cast<uint8_t>(rng_());
    live_offered_ = cycle_;
  }
  beat.strobes = ~uint64_t{0};
  beat.mark = sample_beat_ + 1 == kSampleBeats;
  sample_beat_ = (sample_beat_ + 1) % kSampleBeats;

  client.wr_valid = true;
  client.wr_beat = beat;
  client.wr_busy.insert(beat.addr);
  return true;
}

void Bench::client_read_data(Client& client, const Beat& data, bool error, bool last) {
  note_progress();
  ++client.read_beats;
  if (client.rd_expect.empty()) {
    fail("client " + std::to_string(client.index) + " got read data it never asked for");
    return;
  }
  const ExpectedBeat expect = client.rd_expect.front();
  client.rd_expect.pop_front();
  if (--client.rd_busy[expect.addr] == 0) client.rd_busy.erase(expect.addr);

  char where[96];
  std::snprintf(where, sizeof(where), "client %d read of beat 0x%llx", client.index,
                static_cast<unsigned long long>(expect.addr));
  if (data != expect.data) {
    int byte = 0;
    while (data[byte] == expect.data[byte]) ++byte;
    char detail[96];
    std::snprintf(detail, sizeof(detail), ": byte %d is 0x%02x, expected 0x%02x", byte, data[byte],
                  expect.data[byte]);
    fail(std::string(where) + detail);
  }
  if (last != expect.last) fail(std::string(where) + ": last flag " + (last ? "set" : "missing"));
  if (error != expect.error) fail(std::string(where) + ": err flag " + (error ? "set" : "missing"));
  if (error) ++read_errors_seen_;
  if (expect.error) {
    client.armed_read = kNone;
    client.armed_read_taken = false;
  }
}

void Bench::client_done(Client& client, bool error) {
  note_progress();
  ++client.dones;
  if (client.groups.empty()) {
    fail("client " + std::to_string(client.index) + " got a write completion with no marked beat");
    return;
  }
  Group group = std::move(client.groups.front());
  client.groups.pop_front();
  if (error != group.error) {
    fail("client " + std::to_string(client.index) + " write completion err flag " +
         (error ? "set" : "missing"));
  }
  if (error) ++write_errors_seen_;

  // Compare memory with the written bytes, then update the shadow
  for (const WriteBeat& beat : group.beats) {
    Beat now;
    for (uint32_t byte = 0; byte < kBeatBytes; ++byte) {
      now[byte] = mem_->peek(beat.addr * kBeatBytes + byte);
    }
    if (!group.error) {
      for (uint32_t byte = 0; byte < kBeatBytes; ++byte) {
        if (((beat.strobes >> byte) & 1) && now[byte] != beat.data[byte]) {
          char text[128];
          std::snprintf(text, sizeof(text),
                        "client %d write completion before beat 0x%llx byte %u reached memory",
                        client.index, static_cast<unsigned long long>(beat.addr), byte);
          fail(text);
          break;
        }
      }
    }
    shadow_[beat.addr] = now;
    client.wr_busy.erase(beat.addr);
  }
  if (group.error && client.armed_write != kNone) client.armed_write = kNone;
}

void Bench::client_next(Client& client) {
  std::uniform_int_distribution<uint32_t> percent(0, 99);
  const bool may_start = generate_ && !halt_ && !in_reset_;
  if (!client.rd_valid && may_start && percent(rng_) < traffic_.read_percent[client.index]) {
    pick_read(client);
  }
  if (fill_mode_ && client.index == 0) {
    if (!client.wr_valid && !in_reset_) pick_ring_sample(client);
    return;
  }
  if (!client.wr_valid && !in_reset_) {
    const bool close_group = !client.open_group.empty() && (!generate_ || halt_);
    const bool start = may_start && percent(rng_) < traffic_.write_percent[client.index];
    if (close_group || start) pick_write(client);
  }
}

void Bench::sample_and_check() {
  top_->clk = 0;
  top_->eval();

  // Collect the manager outputs
  req_.awvalid = top_->m_axi_awvalid;
  req_.awid = top_->m_axi_awid;
  req_.awaddr = top_->m_axi_awaddr;
  req_.awlen = top_->m_axi_awlen;
  req_.awsize = top_->m_axi_awsize;
  req_.awburst = top_->m_axi_awburst;
  req_.wvalid = top_->m_axi_wvalid;
  for (uint32_t word = 0; word < 16; ++word) req_.wdata[word] = top_->m_axi_wdata[word];
  req_.wstrb = top_->m_axi_wstrb;
  req_.wlast = top_->m_axi_wlast;
  req_.bready = top_->m_axi_bready;
  req_.arvalid = top_->m_axi_arvalid;
  req_.arid = top_->m_axi_arid;
  req_.araddr = top_->m_axi_araddr;
  req_.arlen = top_->m_axi_arlen;
  req_.arsize = top_->m_axi_arsize;
  req_.arburst = top_->m_axi_arburst;
  req_.rready = top_->m_axi_rready;

  if (in_reset_) {
    if (req_.awvalid || req_.wvalid || req_.arvalid || req_.bready || req_.rready) {
      fail("AXI valid or ready output high during reset");
    }
    if (top_->mm_cli_rd_ready || top_->mm_cli_wr_ready || top_->mm_cli_rd_valid ||
        top_->mm_cli_wr_done) {
      fail("client port active during reset");
    }
    return;
  }

  // Check that each burst stays in one client region
  const uint64_t ar_beat = req_.araddr / kBeatBytes;
  if (req_.arvalid && rsp_.arready) {
    bool inside = ar_beat >= kSharedBase && ar_beat + req_.arlen < kSharedBase + kSharedBeats;
    for (const Client& client : clients_) {
      inside |= ar_beat >= client.base && ar_beat + req_.arlen < client.base + kRegionBeats;
    }
    if (!inside) fail("read burst outside every client region");
    ++axi_reads_open_;
  }
  const bool fill_open = fill_start_ != kNone && fill_end_ == kNone;
  if (fill_open && req_.awvalid && rsp_.awready && req_.awid == kCutout) {
    fill_cutout_writes_ += req_.awlen + 1;
  }
  if (req_.awvalid && rsp_.awready) {
    const uint64_t aw_beat = req_.awaddr / kBeatBytes;
    const bool owner_ok = req_.awid < kClients && aw_beat >= clients_[req_.awid].base &&
                          aw_beat + req_.awlen < clients_[req_.awid].base + kRegionBeats;
    if (!owner_ok) fail("write burst with awid " + std::to_string(req_.awid) + " outside that client's region");
    ++axi_writes_open_;
  }
  if (req_.wvalid && rsp_.wready) {
    ++axi_w_in_burst_;
    if (req_.wlast) axi_w_in_burst_ = 0;
  }
  if (rsp_.rvalid && req_.rready && rsp_.rlast) --axi_reads_open_;
  if (rsp_.bvalid && req_.bready) --axi_writes_open_;

  // Check the idle status against the port
  const uint16_t status = top_->mm_ctrl_status;
  const bool idle = status & 1;
  if (idle && (axi_reads_open_ > 0 || axi_writes_open_ > 0 || axi_w_in_burst_ > 0)) {
    if (++idle_mismatch_ == 3) fail("status idle while AXI transactions are open");
  } else {
    idle_mismatch_ = 0;
  }

  // Client port outputs
  for (Client& client : clients_) {
    const uint32_t c = client.index;
    if ((top_->mm_cli_rd_valid >> c) & 1) {
      const uint32_t lsb = c * kRdDataW;
      const bool last = get_bits(top_->mm_cli_rd_data, lsb, 1);
      const bool error = get_bits(top_->mm_cli_rd_data, lsb + 1, 1);
      client_read_data(client, get_beat(top_->mm_cli_rd_data, lsb + 2), error, last);
      if (measure_share_ && c == kCutout) ++window_cutout_reads_;
      if (fill_open && c == kCutout) ++fill_cutout_reads_;
    }
    if ((top_->mm_cli_wr_done >> c) & 1) client_done(client, (top_->mm_cli_wr_done_err >> c) & 1);
    if (!((top_->mm_cli_wr_done >> c) & 1) && ((top_->mm_cli_wr_done_err >> c) & 1)) {
      fail("mm_cli_wr_done_err without mm_cli_wr_done");
    }

    // Take the accepted requests
    if (client.rd_valid && ((top_->mm_cli_rd_ready >> c) & 1)) {
      note_progress();
      for (uint32_t beat = 0; beat < client.rd_beats; ++beat) {
        ExpectedBeat expect{};
        expect.addr = client.rd_addr + beat;
        expect.last = beat + 1 == client.rd_beats;
        expect.data = shadow_beat(expect.addr);
        expect.error = client.armed_read == expect.addr && !client.armed_read_taken;
        if (expect.error) client.armed_read_taken = true;
        client.rd_expect.push_back(expect);
      }
      aligned_read_bursts_ += aligned_bursts(client.rd_addr, client.rd_beats);
      greedy_read_bursts_ += greedy_bursts(client.rd_addr, client.rd_beats);
      ++client.requests;
      client.requested_beats += client.rd_beats;
      requested_since_reset_ += client.rd_beats;
      client.rd_valid = false;
    }
    if (client.wr_valid && ((top_->mm_cli_wr_ready >> c) & 1)) {
      note_progress();
      client.open_group.push_back(client.wr_beat);
      if (client.wr_beat.addr == client.armed_write) client.open_error = true;
      if (client.wr_beat.mark) {
        client.groups.push_back(Group{std::move(client.open_group), client.open_error});
        client.open_group.clear();
        client.open_error = false;
      }
      ++client.write_beats;
      ++written_since_reset_;
      if (measure_share_ && c == kCutout) ++window_cutout_writes_;
      if (fill_mode_ && c == 0) {
        if (client.wr_beat.fill) {
          if (++fill_beats_ == uint64_t(kFillSamples) * kSampleBeats) fill_end_ = cycle_;
        } else {
          ++live_beats_;
          live_wait_max_ = std::max(live_wait_max_, cycle_ - live_offered_);
          live_offered_ = kNone;
        }
      }
      client.wr_valid = false;
    }
  }

  if (top_->mm_ctrl_rd_err) ++rd_err_strobes_;
  if (top_->mm_ctrl_wr_err) ++wr_err_strobes_;
}

void Bench::clock() {
  sample_and_check();
  if (in_reset_) {
    mem_->reset();
    rsp_ = AxiRsp{};
  } else {
    rsp_ = mem_->step(req_);
  }
  top_->clk = 1;
  top_->eval();
  ++cycle_;
  if (context_->gotError() && failures_ == 0) fail("design assertion failed");

  // Close a cut-out share window
  if (measure_share_ && cycle_ - window_start_ == kShareWindow) {
    const double reads = double(window_cutout_reads_) / kShareWindow;
    const double writes = double(window_cutout_writes_) / kShareWindow;
    share_min_reads_ = std::min(share_min_reads_, reads);
    share_min_writes_ = std::min(share_min_writes_, writes);
    share_min_total_ = std::min(share_min_total_, reads + writes);
    ++share_windows_;
    std::printf("  window %llu: cut-out %.4f read and %.4f write beats a cycle\n",
                static_cast<unsigned long long>(share_windows_), reads, writes);
    window_start_ = cycle_;
    window_cutout_reads_ = 0;
    window_cutout_writes_ = 0;
  }

  for (Client& client : clients_) client_next(client);
  drive_inputs();

  // Fail on a hang
  if (cycle_ - last_progress_ > kWatchdogCycles) {
    if (!all_idle()) {
      fail("watchdog: no progress for " + std::to_string(kWatchdogCycles) + " cycles");
      dump_state();
      last_progress_ = cycle_;
    } else {
      last_progress_ = cycle_;
    }
  }
}

void Bench::reset_clients() {
  for (Client& client : clients_) {
    // Resync the shadow where a write may or may not have landed
    auto resync = [&](uint64_t addr) {
      Beat now;
      for (uint32_t byte = 0; byte < kBeatBytes; ++byte) {
        now[byte] = mem_->peek(addr * kBeatBytes + byte);
      }
      shadow_[addr] = now;
    };
    for (uint64_t addr : client.wr_busy) resync(addr);

    client.rd_valid = false;
    client.rd_expect.clear();
    client.rd_busy.clear();
    client.wr_valid = false;
    client.open_group.clear();
    client.open_error = false;
    client.groups.clear();
    client.wr_busy.clear();
    client.run_left = 0;
    client.armed_read = kNone;
    client.armed_read_taken = false;
    client.armed_write = kNone;
  }
}

void Bench::apply_reset(uint32_t cycles) {
  // Assert the reset between edges, as the asynchronous reset would
  top_->rst_n = 0;
  top_->eval();
  in_reset_ = true;
  mem_->reset();
  rsp_ = AxiRsp{};
  reset_clients();
  drive_inputs();
  for (uint32_t count = 0; count < cycles; ++count) clock();

  // Release just after an edge
  in_reset_ = false;
  top_->rst_n = 1;
  axi_reads_open_ = 0;
  axi_writes_open_ = 0;
  axi_w_in_burst_ = 0;
  idle_mismatch_ = 0;
  base_read_beats_ = mem_->read_beats();
  base_write_beats_ = mem_->write_beats();
  requested_since_reset_ = 0;
  written_since_reset_ = 0;
  note_progress();
}

void Bench::dump_state() {
  std::printf("  AXI: %llu reads open, %llu writes open, %u W beats into a burst, status 0x%04x, "
              "halt %d\n",
              static_cast<unsigned long long>(axi_reads_open_),
              static_cast<unsigned long long>(axi_writes_open_), axi_w_in_burst_,
              top_->mm_ctrl_status, halt_);
  for (const Client& client : clients_) {
    std::printf("  client %d: read %s (0x%llx, %u beats, ready %d), %zu beats due, write %s "
                "(0x%llx, mark %d, ready %d), %zu beats unmarked, %zu completions due\n",
                client.index, client.rd_valid ? "waiting" : "none",
                static_cast<unsigned long long>(client.rd_addr), client.rd_beats,
                (top_->mm_cli_rd_ready >> client.index) & 1, client.rd_expect.size(),
                client.wr_valid ? "waiting" : "none",
                static_cast<unsigned long long>(client.wr_beat.addr), client.wr_beat.mark,
                (top_->mm_cli_wr_ready >> client.index) & 1, client.open_group.size(),
                client.groups.size());
  }
}

bool Bench::halt_settled() const {
  for (const Client& client : clients_) {
    if (!client.rd_expect.empty() || !client.groups.empty()) return false;
  }
  return true;
}

bool Bench::all_idle() const {
  for (const Client& client : clients_) {
    if (!client.idle()) return false;
  }
  return true;
}

bool Bench::drain(uint64_t limit) {
  const bool was = generate_;
  generate_ = false;
  const uint64_t start = cycle_;
  while (!all_idle() && failures_ == 0) {
    clock();
    if (cycle_ - start > limit) {
      fail("work still pending " + std::to_string(limit) + " cycles into the drain");
      break;
    }
  }
  generate_ = was;
  return all_idle();
}

void Bench::report_progress() {
  uint64_t beats = 0;
  uint64_t dones = 0;
  for (const Client& client : clients_) {
    beats += client.read_beats;
    dones += client.dones;
  }
  std::printf("  cycle %llu: %llu read beats, %llu write completions, %llu AXI read bursts\n",
              static_cast<unsigned long long>(cycle_), static_cast<unsigned long long>(beats),
              static_cast<unsigned long long>(dones),
              static_cast<unsigned long long>(mem_->read_bursts()));
  std::fflush(stdout);
}

void Bench::run_traffic(uint64_t cycles) {
  generate_ = true;
  for (uint64_t count = 0; count < cycles && failures_ == 0; ++count) {
    clock();
    if (cycle_ % 10000 == 0) report_progress();
  }
  generate_ = false;
}

bool Bench::final_checks() {
  drain(50000);
  for (int count = 0; count < 32; ++count) clock();

  if (mem_->protocol_errors() > 0) {
    fail("memory model saw " + std::to_string(mem_->protocol_errors()) +
         " AXI protocol errors, first at " + mem_->first_error());
  }
  const uint64_t read_beats = mem_->read_beats() - base_read_beats_;
  const uint64_t write_beats = mem_->write_beats() - base_write_beats_;
  if (read_beats != requested_since_reset_) {
    fail("AXI carried " + std::to_string(read_beats) + " read beats for " +
         std::to_string(requested_since_reset_) + " requested");
  }
  if (write_beats != written_since_reset_) {
    fail("AXI carried " + std::to_string(write_beats) + " write beats for " +
         std::to_string(written_since_reset_) + " taken from clients");
  }
  if (!(top_->mm_ctrl_status & 1)) fail("status not idle at the end");
  if (rd_err_strobes_ != read_errors_seen_) {
    fail("mm_ctrl_rd_err pulsed " + std::to_string(rd_err_strobes_) + " times for " +
         std::to_string(read_errors_seen_) + " failed beats");
  }
  if (wr_err_strobes_ != write_errors_seen_) {
    fail("mm_ctrl_wr_err pulsed " + std::to_string(wr_err_strobes_) + " times for " +
         std::to_string(write_errors_seen_) + " failed completions");
  }
  return failures_ == 0;
}

int Bench::finish(const std::string& figures) {
  final_checks();
  const double mean_read = mem_->read_bursts() ? double(mem_->read_beats()) / mem_->read_bursts() : 0;
  const double mean_write = mem_->write_bursts() ? double(mem_->write_beats()) / mem_->write_bursts() : 0;
  char common[256];
  std::snprintf(common, sizeof(common),
                "cycles=%llu read_bursts=%llu mean_read_burst=%.2f write_bursts=%llu "
                "mean_write_burst=%.2f max_outstanding_reads=%u",
                static_cast<unsigned long long>(cycle_),
                static_cast<unsigned long long>(mem_->read_bursts()), mean_read,
                static_cast<unsigned long long>(mem_->write_bursts()), mean_write,
                mem_->max_outstanding_reads());
  const bool pass = failures_ == 0;
  std::printf("%s mm_%s seed=%llu %s%s%s\n", pass ? "PASS" : "FAIL", test_.c_str(),
              static_cast<unsigned long long>(seed_), common, figures.empty() ? "" : " ",
              figures.c_str());
  if (!pass) {
    std::printf("  %llu errors, first at %s\n", static_cast<unsigned long long>(failures_),
                first_failure_.c_str());
    if (mem_->protocol_errors() > 0) {
      std::printf("  AXI protocol errors %llu, first at %s\n",
                  static_cast<unsigned long long>(mem_->protocol_errors()),
                  mem_->first_error().c_str());
    }
  }
  top_->final();
  return pass ? 0 : 1;
}

int Bench::test_random() {
  std::uniform_int_distribution<uint32_t> percent(5, 40);
  for (int index = 0; index < kClients; ++index) {
    traffic_.read_percent[index] = percent(rng_);
    traffic_.write_percent[index] = percent(rng_);
  }
  top_->ctrl_mm_weight = static_cast<uint16_t>(rng_());
  std::printf("  weights 0x%04x\n", top_->ctrl_mm_weight);
  run_traffic(60000);
  return finish("");
}

int Bench::test_outstanding() {
  // Single-beat reads from four clients fill every read ID
  for (int index = 0; index < kClients; ++index) {
    traffic_.read_percent[index] = index == 0 ? 0 : 100;
    traffic_.write_percent[index] = 5;
  }
  traffic_.read_len_min = 1;
  traffic_.read_len_max = 1;
  traffic_.short_read_percent = 100;
  run_traffic(20000);
  if (mem_->max_outstanding_reads() != kMaxReads) {
    fail("at most " + std::to_string(mem_->max_outstanding_reads()) + " reads outstanding, expected 64");
  }
  return finish("");
}

int Bench::test_bursts() {
  for (int index = 0; index < kClients; ++index) {
    traffic_.read_percent[index] = 60;
    traffic_.write_percent[index] = 100;
  }
  traffic_.read_len_min = 16;
  traffic_.read_len_max = 256;
  traffic_.short_read_percent = 0;
  traffic_.shared_read_percent = 0;
  traffic_.run_len_min = 16;
  traffic_.run_len_max = 128;
  traffic_.mark_percent = 0;
  run_traffic(40000);
  const double mean_read = double(mem_->read_beats()) / std::max<uint64_t>(1, mem_->read_bursts());
  if (mean_read < 8.0) fail("mean read burst below 8 beats");
  if (mem_->read_bursts() > aligned_read_bursts_) {
    fail("more read bursts than a split at 16-beat boundaries gives");
  }
  char figures[128];
  std::snprintf(figures, sizeof(figures), "greedy_read_bursts=%llu aligned_read_bursts=%llu",
                static_cast<unsigned long long>(greedy_read_bursts_),
                static_cast<unsigned long long>(aligned_read_bursts_));
  return finish(figures);
}

int Bench::test_share() {
  // Keep the weighted clients busy on both channels
  // The ring writer only writes, at a tenth of the port, because its strict
  // priority would otherwise starve everyone by design.
  for (int index = 0; index < kClients; ++index) {
    traffic_.read_percent[index] = 100;
    traffic_.write_percent[index] = 100;
  }
  traffic_.read_percent[0] = 0;
  traffic_.write_percent[0] = 10;
  traffic_.read_len_min = 32;
  traffic_.read_len_max = 256;
  traffic_.short_read_percent = 0;
  traffic_.run_len_min = 32;
  traffic_.run_len_max = 128;
  traffic_.mark_percent = 0;
  traffic_.read_beat_cap = 4096;
  run_traffic(kShareWindow);
  measure_share_ = true;
  window_start_ = cycle_;
  run_traffic(kShareWindow * 12);
  measure_share_ = false;

  const double needed = 1.0 / kCutoutCyclesPerBeat;
  for (const Client& client : clients_) {
    std::printf("  client %d: %llu read beats, %llu write beats\n", client.index,
                static_cast<unsigned long long>(client.read_beats),
                static_cast<unsigned long long>(client.write_beats));
  }
  if (share_min_reads_ < needed || share_min_writes_ < needed) dump_state();
  if (share_min_reads_ < needed) fail("cut-out read share below one beat per 19.2 cycles");
  if (share_min_writes_ < needed) fail("cut-out write share below one beat per 19.2 cycles");
  char figures[160];
  std::snprintf(figures, sizeof(figures),
                "windows=%llu cutout_min_read_beats_per_cycle=%.4f cutout_min_write_beats_per_cycle=%.4f "
                "needed=%.4f",
                static_cast<unsigned long long>(share_windows_), share_min_reads_, share_min_writes_,
                needed);
  return finish(figures);
}

int Bench::test_fill() {
  // Load every other client on both channels, the ring writer quiet
  for (int index = 0; index < kClients; ++index) {
    traffic_.read_percent[index] = 100;
    traffic_.write_percent[index] = 100;
  }
  traffic_.read_percent[0] = 0;
  traffic_.write_percent[0] = 0;
  traffic_.read_len_min = 32;
  traffic_.read_len_max = 256;
  traffic_.short_read_percent = 0;
  traffic_.run_len_min = 32;
  traffic_.run_len_max = 128;
  traffic_.mark_percent = 0;
  traffic_.read_beat_cap = 4096;
  run_traffic(kShareWindow);

  // Start the gap fill with live samples between its samples
  std::printf("  gap fill of %u samples starts at cycle %llu\n", kFillSamples,
              static_cast<unsigned long long>(cycle_));
  fill_mode_ = true;
  fill_samples_left_ = kFillSamples;
  fill_next_ = clients_[0].base;
  live_next_ = clients_[0].base + kRegionBeats / 2;
  live_due_ = cycle_;
  generate_ = true;
  const uint64_t start = cycle_;
  while (fill_end_ == kNone && failures_ == 0) {
    clock();
    if (cycle_ % 10000 == 0) report_progress();
    if (cycle_ - start > 400000) {
      fail("gap fill not finished 400000 cycles after its start");
      dump_state();
    }
  }
  generate_ = false;
  if (fill_end_ == kNone) return finish("");

  // Shares over the fill
  const double window = double(fill_end_ - fill_start_);
  const double reads = fill_cutout_reads_ / window;
  const double writes = fill_cutout_writes_ / window;
  const double fill_rate = fill_beats_ / window;
  const double needed = 1.0 / kCutoutCyclesPerBeat;
  std::printf("  gap fill took %.0f cycles: %.4f fill beats, %.4f cut-out read and %.4f cut-out "
              "write beats a cycle, %llu live beats, longest live wait %llu cycles\n",
              window, fill_rate, reads, writes, static_cast<unsigned long long>(live_beats_),
              static_cast<unsigned long long>(live_wait_max_));
  if (reads < needed) fail("cut-out read share below one beat per 19.2 cycles during the gap fill");
  if (writes < needed) fail("cut-out write share below one beat per 19.2 cycles during the gap fill");
  if (live_wait_max_ > kLiveWaitLimit) {
    fail("a live ring-writer beat waited " + std::to_string(live_wait_max_) + " cycles");
  }
  char figures[224];
  std::snprintf(figures, sizeof(figures),
                "fill_cycles=%.0f fill_beats_per_cycle=%.4f cutout_read_beats_per_cycle=%.4f "
                "cutout_write_beats_per_cycle=%.4f needed=%.4f live_wait_max=%llu",
                window, fill_rate, reads, writes, needed,
                static_cast<unsigned long long>(live_wait_max_));
  return finish(figures);
}

int Bench::test_halt() {
  uint64_t idle_latency_max = 0;
  for (int episode = 0; episode < 4 && failures_ == 0; ++episode) {
    run_traffic(8000);
    std::printf("  halt %d at cycle %llu\n", episode, static_cast<unsigned long long>(cycle_));
    halt_ = true;
    generate_ = true;

    // Wait for every accepted read and marked write, then for the status
    const uint64_t start = cycle_;
    while (!halt_settled() && failures_ == 0) {
      clock();
      if (cycle_ - start > 30000) fail("clients still waiting 30000 cycles into the halt");
    }
    const uint64_t settled = cycle_;
    while (!(top_->mm_ctrl_status & 1) && failures_ == 0) {
      clock();
      if (cycle_ - settled > 64) fail("status not idle 64 cycles after the last response");
    }
    idle_latency_max = std::max(idle_latency_max, cycle_ - settled);
    if ((top_->mm_ctrl_status >> 1) != 0) fail("outstanding counts not zero while idle");

    // Stay halted and quiet for a while
    for (int count = 0; count < 500 && failures_ == 0; ++count) {
      clock();
      if (req_.arvalid || req_.awvalid || req_.wvalid) fail("AXI request while halted and idle");
      if (!(top_->mm_ctrl_status & 1)) fail("status left idle while halted");
      if (!halt_settled()) fail("client work taken and left open while halted and idle");
    }
    halt_ = false;
  }
  run_traffic(4000);
  char figures[64];
  std::snprintf(figures, sizeof(figures), "halts=4 idle_after_drain_max=%llu",
                static_cast<unsigned long long>(idle_latency_max));
  return finish(figures);
}

int Bench::test_error() {
  uint64_t injected_reads = 0;
  uint64_t injected_writes = 0;
  generate_ = true;
  for (uint64_t count = 0; count < 60000 && failures_ == 0; ++count) {
    clock();
    if (cycle_ % 10000 == 0) report_progress();
    if (cycle_ % 1500 != 0) continue;

    // Arm one read error and one write error on a free beat
    Client& client = clients_[1 + (cycle_ / 1500) % (kClients - 1)];
    const uint64_t addr = client.base + std::uniform_int_distribution<uint64_t>(0, kRegionBeats - 1)(rng_);
    const bool read_free = client.rd_busy.count(addr) == 0 && client.wr_busy.count(addr) == 0;
    if (client.armed_read == kNone && read_free) {
      client.armed_read = addr;
      client.armed_read_taken = false;
      mem_->inject_read_error(addr * kBeatBytes + std::uniform_int_distribution<uint32_t>(0, 63)(rng_));
      ++injected_reads;
    }
    const uint64_t other = client.base + std::uniform_int_distribution<uint64_t>(0, kRegionBeats - 1)(rng_);
    if (client.armed_write == kNone && write_free(client, other) && other != client.armed_read) {
      client.armed_write = other;
      mem_->inject_write_error(other * kBeatBytes + std::uniform_int_distribution<uint32_t>(0, 63)(rng_));
      ++injected_writes;
    }
  }
  generate_ = true;

  // Let the armed errors reach their accesses
  for (uint64_t count = 0; count < 20000 && failures_ == 0; ++count) {
    bool armed = false;
    for (const Client& client : clients_) armed |= client.armed_read != kNone || client.armed_write != kNone;
    if (!armed) break;
    clock();
  }
  generate_ = false;
  for (const Client& client : clients_) {
    if (client.armed_read != kNone || client.armed_write != kNone) {
      fail("an injected error never reached its client");
      break;
    }
  }
  char figures[160];
  std::snprintf(figures, sizeof(figures),
                "read_errors_injected=%llu read_errors_seen=%llu write_errors_injected=%llu "
                "write_errors_seen=%llu",
                static_cast<unsigned long long>(injected_reads),
                static_cast<unsigned long long>(read_errors_seen_),
                static_cast<unsigned long long>(injected_writes),
                static_cast<unsigned long long>(write_errors_seen_));
  const int result = finish(figures);
  if (read_errors_seen_ != injected_reads || write_errors_seen_ != injected_writes) {
    std::printf("FAIL mm_error: injected and seen errors differ\n");
    return 1;
  }
  return result;
}

int Bench::test_reset() {
  uint32_t resets = 0;
  for (int episode = 0; episode < 3 && failures_ == 0; ++episode) {
    run_traffic(5000);

    // Wait for open reads and a half-sent write burst
    generate_ = true;
    uint64_t waited = 0;
    while (failures_ == 0 && !(axi_reads_open_ > 0 && axi_w_in_burst_ > 0)) {
      clock();
      if (++waited > 20000) {
        fail("no moment with reads outstanding and a write burst half sent");
        break;
      }
    }
    if (failures_ != 0) break;
    std::printf("  reset %d at cycle %llu with %llu reads open and %u beats of a write burst sent\n",
                episode, static_cast<unsigned long long>(cycle_),
                static_cast<unsigned long long>(axi_reads_open_), axi_w_in_burst_);
    apply_reset(4 + episode);
    ++resets;

    // Access every client in the first cycle after reset
    generate_ = true;
    for (Client& client : clients_) {
      pick_read(client);
      if (pick_write(client)) client.wr_beat.mark = true;
    }
    drive_inputs();
    clock();
    for (const Client& client : clients_) {
      if (client.rd_valid || client.wr_valid) {
        std::printf("  note: client %d %s not taken in the first cycle after reset\n", client.index,
                    client.rd_valid ? "read request" : "write beat");
      }
    }
  }
  run_traffic(5000);
  char figures[32];
  std::snprintf(figures, sizeof(figures), "resets=%u", resets);
  return finish(figures);
}

int Bench::run() {
  std::printf("mm_%s seed=%llu\n", test_.c_str(), static_cast<unsigned long long>(seed_));

  // Start in reset with a real falling edge, so asynchronous resets act
  top_->clk = 0;
  top_->rst_n = 1;
  drive_inputs();
  top_->eval();
  preload();
  apply_reset(5);

  if (test_ == "random") return test_random();
  if (test_ == "outstanding") return test_outstanding();
  if (test_ == "bursts") return test_bursts();
  if (test_ == "share") return test_share();
  if (test_ == "fill") return test_fill();
  if (test_ == "halt") return test_halt();
  if (test_ == "error") return test_error();
  if (test_ == "reset") return test_reset();
  std::printf("FAIL mm_%s: unknown test\n", test_.c_str());
  return 2;
}

}  // namespace

int main(int argc, char** argv) {
  std::string test = "random";
  uint64_t seed = 1;
  for (int index = 1; index < argc; ++index) {
    const std::string arg = argv[index];
    if (arg.rfind("+test=", 0) == 0) test = arg.substr(6);
    if (arg.rfind("+seed=", 0) == 0) seed = std::strtoull(arg.c_str() + 6, nullptr, 0);
  }
  Bench bench(test, seed, argc, argv);
  return bench.run();
}
