// Register, counter, interrupt and reset tests

#include <algorithm>
#include <cmath>
#include <functional>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <utility>
#include <vector>

#include "../../sw/mfrb_regs.h"
#include "Vmfrb_top.h"
#include "mfrb_search_model.h"
#include "tb_top.h"

namespace {

using mfrb::seq_add;

constexpr uint32_t kEventBits = 0x03FF7FFF;
constexpr uint64_t kIrqWait = 200000;

enum class Access { kRw, kRo, kW1c, kWo, kRc };

struct RegSpec {
  uint32_t addr;
  std::string name;
  Access access;
  uint32_t reset;
  uint32_t mask;
};

uint32_t log2_of(uint32_t value) {
  uint32_t shift = 0;
  while ((1u << shift) < value) shift++;
  return shift;
}

std::vector<RegSpec> register_map(const mfrb::Sizes& sizes) {
  uint32_t hwcfg = (1u << 24) | (log2_of(sizes.num_delays) << 12) |
                   (log2_of(sizes.num_channels) << 8) | sizes.num_beams;
  std::vector<RegSpec> map = {
      {MFRB_ID, "ID", Access::kRo, MFRB_ID_VALUE, 0},
      {MFRB_HWCFG, "HWCFG", Access::kRo, hwcfg, 0},
      {MFRB_CONTROL, "CONTROL", Access::kRw, 0, 0x1},
      {MFRB_STATUS, "STATUS", Access::kRo, 0x36, 0},
      {MFRB_EVENT, "EVENT", Access::kW1c, 0, 0},
      {MFRB_IRQ_ENABLE, "IRQ_ENABLE", Access::kRw, 0, kEventBits},
      {MFRB_LAG_LIMIT, "LAG_LIMIT", Access::kRw, 256, 0x7FF},
      {MFRB_IN_FIFO_HWM, "IN_FIFO_HWM", Access::kRo, 0, 0},
      {MFRB_IN_FIFO_LEVEL, "IN_FIFO_LEVEL", Access::kRo, 0, 0},
      {MFRB_RFI_SEED, "RFI_SEED", Access::kRw, 0x0A008000, 0xFFFFFFFF},
      {MFRB_MM_WEIGHT, "MM_WEIGHT", Access::kRw, 0x1482, 0xFFFF},
      {MFRB_MM_STATUS, "MM_STATUS", Access::kRo, 0x10000, 0},
      {MFRB_BEAM_SEL, "BEAM_SEL", Access::kRw, 0, 0xFF},
      {MFRB_BEAM_EXP_LO, "BEAM_EXP_LO", Access::kRo, 0, 0},
      {MFRB_BEAM_EXP_HI, "BEAM_EXP_HI", Access::kRo, 0, 0},
      {MFRB_HIST_BASE, "HIST_BASE", Access::kRw, 0x00000, 0x3FFFFF},
      {MFRB_P1_BASE, "P1_BASE", Access::kRw, 0x20000, 0x3FFFFF},
      {MFRB_P2_BASE, "P2_BASE", Access::kRw, 0x22000, 0x3FFFFF},
      {MFRB_FDMT_BASE, "FDMT_BASE", Access::kRw, 0x24000, 0x3FFFFF},
      {MFRB_PLANE_BASE, "PLANE_BASE", Access::kRw, 0x30000, 0x3FFFFF},
      {MFRB_CUTOUT_BASE, "CUTOUT_BASE", Access::kRw, 0x31000, 0x3FFFFF},
      {MFRB_CUTOUT_SLOTS, "CUTOUT_SLOTS", Access::kRw, 16, 0x1FF},
      {MFRB_CUTOUT_SLOT_SIZE, "CUTOUT_SLOT_SIZE", Access::kRw, 0x900, 0xFFFFF},
      {MFRB_CUTOUT_RELEASE, "CUTOUT_RELEASE", Access::kRw, 0, 0xFF},
      {MFRB_CUTOUT_FILL, "CUTOUT_FILL", Access::kRo, 0, 0},
      {MFRB_COMMIT_SEQ_LO, "COMMIT_SEQ_LO", Access::kRw, 0, 0xFFFFFFFF},
      {MFRB_COMMIT_SEQ_HI, "COMMIT_SEQ_HI", Access::kRw, 0, 0xFFFF},
      {MFRB_COMMIT, "COMMIT", Access::kWo, 0, 0},
      {MFRB_COMMIT_STATUS, "COMMIT_STATUS", Access::kRo, 0x100, 0},
  };
  for (uint32_t k = 0; k < 4; k++) {
    map.push_back({MFRB_BANK_EFF_LO(k), "BANK_EFF_LO[" + std::to_string(k) + "]", Access::kRo, 0, 0});
    map.push_back({MFRB_BANK_EFF_HI(k), "BANK_EFF_HI[" + std::to_string(k) + "]", Access::kRo, 0, 0});
  }
  for (uint32_t offset = MFRB_CNT_HDR_ERR; offset <= MFRB_CNT_CUTOUT_TIMEOUT; offset += 4) {
    char name[32];
    std::snprintf(name, sizeof name, "counter 0x%03x", offset);
    map.push_back({offset, name, Access::kRc, 0, 0});
  }
  const RegSpec shadow[] = {
      {MFRB_SH_RFI_CLIP, "SH_RFI_CLIP", Access::kRw, 0x00076A50, 0x7FFFF},
      {MFRB_SH_RFI_SCALE, "SH_RFI_SCALE", Access::kRw, 0x40000010, 0xFFFFFFFF},
      {MFRB_SH_NORM_GAIN, "SH_NORM_GAIN", Access::kRw, 0x300, 0xFFF},
      {MFRB_SH_PASS_EN, "SH_PASS_EN", Access::kRw, 0x7, 0x7},
      {MFRB_SH_TRIAL_THRESH, "SH_TRIAL_THRESH", Access::kRw, 0x0800, 0xFFFF},
      {MFRB_SH_TRIG_THRESH, "SH_TRIG_THRESH", Access::kRw, 0x0C00, 0xFFFF},
      {MFRB_SH_CLUS_LINK, "SH_CLUS_LINK", Access::kRw, 0x30100040, 0xFFFFFFFF},
      {MFRB_SH_CLUS_WINDOW, "SH_CLUS_WINDOW", Access::kRw, 0x0800, 0xFFFF},
      {MFRB_SH_RATE, "SH_RATE", Access::kRw, 0x00080040, 0xFFFFFFFF},
      {MFRB_SH_RATE_WINDOW, "SH_RATE_WINDOW", Access::kRw, 0x0400, 0xFFFF},
  };
  map.insert(map.end(), std::begin(shadow), std::end(shadow));
  for (uint32_t p = 0; p < 4; p++) {
    std::string index = "[" + std::to_string(p) + "]";
    map.push_back({MFRB_SH_INJ_CTRL(p), "SH_INJ_CTRL" + index, Access::kRw, 0, 0x1F01});
    map.push_back({MFRB_SH_INJ_START_LO(p), "SH_INJ_START_LO" + index, Access::kRw, 0, 0xFFFFFFFF});
    map.push_back({MFRB_SH_INJ_START_HI(p), "SH_INJ_START_HI" + index, Access::kRw, 0, 0xFFFF});
    map.push_back({MFRB_SH_INJ_SHAPE(p), "SH_INJ_SHAPE" + index, Access::kRw, 0, 0xFF07FFFF});
  }
  for (uint32_t w = 0; w < sizes.num_channels / 32; w++) {
    map.push_back({MFRB_SH_MASK(w), "SH_MASK[" + std::to_string(w) + "]", Access::kRw, 0, 0xFFFFFFFF});
  }
  return map;
}

// Value a register reads after a full write, for the fields that clamp
uint32_t written_value(const RegSpec& reg, uint32_t data) {
  uint32_t value = data & reg.mask;
  if (reg.addr == MFRB_LAG_LIMIT) value = std::clamp<uint32_t>(value, 1, 1024);
  return value;
}

// Periods of traffic with a sequence number of its own in every beam
class Feed {
 public:
  Feed(TopHarness& h, uint64_t first) : h_(h), beams_(h.model.sizes().num_beams) {
    next_.assign(beams_, first);
  }

  void periods(uint64_t count, uint32_t mask = 0xFFFFFFFF) {
    for (uint64_t p = 0; p < count; p++) {
      for (uint32_t beam = 0; beam < beams_; beam++) {
        if (mask >> beam & 1) h_.send(h_.beamformer.spectrum_packet(beam, next_[beam]));
        next_[beam] = seq_add(next_[beam], 1);
      }
      if (h_.stream.queued() > 4 * beams_) {
        h_.wait_for([&] { return h_.stream.queued() <= beams_; }, 400000, "the input queue to drain");
      }
    }
  }

  // Take up a beam where the block expects it
  void follow(uint32_t beam) { next_[beam] = h_.model.ingest().track(beam).expected; }
  uint64_t& next(uint32_t beam) { return next_[beam]; }
  uint32_t beams() const { return beams_; }

 private:
  TopHarness& h_;
  uint32_t beams_;
  std::vector<uint64_t> next_;
};

// Checks irq at every edge against the rises and falls the test allows
class IrqWatch {
 public:
  explicit IrqWatch(TopHarness& h) : h_(h) {
    h_.on_edge = [this](const EdgeSample& sample) { look(sample); };
  }
  ~IrqWatch() { h_.on_edge = nullptr; }

  // An enabled event may raise irq from the next edge on
  void allow_rise() {
    state_ = State::kMayRise;
    rose_ = 0;
  }
  // A write at this access edge removed the only enabled source
  void expect_fall(uint64_t access) {
    state_ = State::kFalling;
    change_at_ = access + 2;
  }
  // A write at this access edge enabled an event that is already set
  void expect_rise(uint64_t access) {
    state_ = State::kRising;
    change_at_ = access + 2;
  }
  void expect_low() { state_ = State::kLow; }

  bool high() const { return state_ == State::kHigh; }
  uint64_t rose() const { return rose_; }

 private:
  enum class State { kLow, kMayRise, kHigh, kFalling, kRising };

  void look(const EdgeSample& sample) {
    if (sample.in_reset) return;
    switch (state_) {
      case State::kLow:
        h_.check(!sample.irq, "irq high at edge %llu with no enabled event",
                 (unsigned long long)sample.edge);
        break;
      case State::kMayRise:
        if (sample.irq) {
          state_ = State::kHigh;
          rose_ = sample.edge;
        }
        break;
      case State::kHigh:
        h_.check(sample.irq, "irq fell at edge %llu with its event still set and enabled",
                 (unsigned long long)sample.edge);
        break;
      case State::kFalling:
        if (sample.edge < change_at_) {
          h_.check(sample.irq, "irq fell at edge %llu, ahead of edge %llu",
                   (unsigned long long)sample.edge, (unsigned long long)change_at_);
        } else {
          h_.check(!sample.irq, "irq still high at edge %llu, one cycle after the write",
                   (unsigned long long)sample.edge);
          state_ = State::kLow;
        }
        break;
      case State::kRising:
        if (sample.edge < change_at_) {
          h_.check(!sample.irq, "irq rose at edge %llu, ahead of edge %llu",
                   (unsigned long long)sample.edge, (unsigned long long)change_at_);
        } else {
          h_.check(sample.irq, "irq still low at edge %llu, one cycle after the enable",
                   (unsigned long long)sample.edge);
          state_ = State::kHigh;
          rose_ = sample.edge;
        }
        break;
    }
  }

  TopHarness& h_;
  State state_ = State::kLow;
  uint64_t change_at_ = 0;
  uint64_t rose_ = 0;
};

void quiet_stream(TopHarness& h) {
  h.stream.valid_gap_percent = 0;
  h.stream.packet_gap_max = 0;
}

// Raise one event bit by its cause and clear it again, with irq checked at every edge
void raise_and_clear(TopHarness& h, IrqWatch& watch, uint32_t bit, const char* name,
                     const std::function<void()>& cause) {
  h.write(MFRB_EVENT, kEventBits);
  h.write(MFRB_IRQ_ENABLE, bit);
  watch.allow_rise();
  cause();
  h.wait_for([&] { return watch.high(); }, kIrqWait, std::string("irq from ") + name);
  uint32_t events = h.read(MFRB_EVENT);
  h.check(events & bit, "irq high but EVENT 0x%08x lacks %s", events, name);

  // Clear every other bit, then this one
  h.write(MFRB_EVENT, kEventBits & ~bit);
  h.write(MFRB_EVENT, bit);
  watch.expect_fall(h.cycle());
  h.run(4);
  events = h.read(MFRB_EVENT);
  h.check(!(events & bit), "%s still set after its clear (EVENT 0x%08x)", name, events);
  h.write(MFRB_IRQ_ENABLE, 0);
  h.progress("%s raised irq at edge %llu and cleared", name, (unsigned long long)watch.rose());
}

// Compare a counter with the model and with the amount the test caused
void expect_count(TopHarness& h, uint32_t offset, const char* name, uint32_t before,
                  uint32_t amount) {
  uint32_t value = h.read(offset);
  h.check(value == h.model.counter(offset), "%s reads %u, model %u", name, value,
          h.model.counter(offset));
  h.check(value - before == amount, "%s grew by %u, expected %u", name, value - before, amount);
}

// Memory manager client port as the probe saw it at the last edge
struct ClientPort {
  uint32_t read_requests = 0;
  uint32_t write_beats = 0;
  uint32_t read_returns = 0;
};
ClientPort client_port;

// Dispersed boxcar pulses added to the beamformer's noise
class PulseSky {
 public:
  struct Pulse {
    uint32_t beam;
    uint64_t arrival;
    uint32_t width;
    double sweep;
    double amplitude;
  };

  explicit PulseSky(TopHarness& h) : h_(h), channels_(h.model.sizes().num_channels) {}

  void add(uint32_t beam, uint64_t arrival, uint32_t width, double sweep, double amplitude) {
    pulses_.push_back({beam, arrival, width, sweep, amplitude});
  }

  // Channel 0 is the bottom of the 1,200 to 1,600 MHz band, where the arrival is timed
  uint64_t delay(const Pulse& p, uint32_t channel) const {
    double low = 1.0 / (1200.0 * 1200.0);
    double span = low - 1.0 / (1600.0 * 1600.0);
    double f = 1200.0 + 400.0 * (channel + 0.5) / channels_;
    return uint64_t(std::llround(p.sweep * (low - 1.0 / (f * f)) / span));
  }

  Packet packet(uint32_t beam, uint64_t seq) {
    std::vector<uint8_t> data = h_.beamformer.spectrum(beam);
    for (const Pulse& p : pulses_) {
      if (p.beam != beam) continue;
      for (uint32_t c = 0; c < channels_; c++) {
        uint64_t start = p.arrival - delay(p, c);
        if (seq >= start && seq < start + p.width) {
          data[c] = uint8_t(std::min(255.0, data[c] + p.amplitude));
        }
      }
    }
    return h_.beamformer.packet(beam, seq, data);
  }

 private:
  TopHarness& h_;
  uint32_t channels_;
  std::vector<Pulse> pulses_;
};

// Paced periods of pulses and noise, with every record kept as it arrives
class SearchFeed {
 public:
  SearchFeed(TopHarness& h, uint64_t first) : sky(h), h_(h), next_(first) {
    for (uint32_t beam = 0; beam < h.model.sizes().num_beams; beam++) {
      h.beamformer.noise(beam).mean = 128.0;
      h.beamformer.noise(beam).sigma = 10.0;
    }
  }

  PulseSky sky;
  uint32_t pace = 300;
  uint32_t mask = 0xFFFFFFFF;
  std::vector<mfrb::Record> triggers;
  std::vector<mfrb::Record> completions;

  void periods(uint64_t count, const std::function<bool()>& stop = nullptr) {
    for (uint64_t p = 0; p < count; p++) {
      uint64_t begin = h_.cycle();
      for (uint32_t beam = 0; beam < h_.model.sizes().num_beams; beam++) {
        if (mask >> beam & 1) h_.send(sky.packet(beam, next_));
      }
      next_++;
      while (h_.cycle() - begin < pace || h_.stream.queued() > 0) {
        h_.tick();
        take();
        if (stop && stop()) return;
      }
    }
  }

  void take() {
    for (uint8_t kind : {mfrb::Record::kTrigger, mfrb::Record::kCutout}) {
      auto& queue = h_.sink.received(kind);
      auto& into = kind == mfrb::Record::kTrigger ? triggers : completions;
      while (!queue.empty()) {
        into.push_back(queue.front());
        queue.pop_front();
      }
    }
  }

  uint64_t next() const { return next_; }
  void skip(uint64_t samples) { next_ += samples; }

 private:
  TopHarness& h_;
  uint64_t next_;
};

uint32_t trigger_flags(const mfrb::Record& r) { return uint32_t(r.words[1] >> 24) & 0xFF; }
uint32_t trigger_slot(const mfrb::Record& r) { return uint32_t(r.words[1] >> 16) & 0xFF; }
uint32_t completion_status(const mfrb::Record& r) { return uint32_t(r.words[1] >> 56) & 0xFF; }

// Slot setup and seed, loaded by a search reset with intake off
void configure_cutouts(TopHarness& h, uint32_t slots, uint32_t slot_pages) {
  h.write(MFRB_CONTROL, 0);
  h.write(MFRB_CUTOUT_SLOTS, slots);
  h.write(MFRB_CUTOUT_SLOT_SIZE, slot_pages);
  h.search_reset();
  h.write(MFRB_CONTROL, MFRB_CONTROL_ENABLE);
}

}  // namespace

extern "C" void tb_mm_cycle(int read_requests, int write_beats, int read_returns) {
  client_port.read_requests = uint32_t(read_requests);
  client_port.write_beats = uint32_t(write_beats);
  client_port.read_returns = uint32_t(read_returns);
}

namespace {

// Tests

void test_map(TopHarness& h) {
  const std::vector<RegSpec> map = register_map(h.model.sizes());

  // Dirty every writable register, then hard reset
  h.progress("every writable register written, then a hard reset");
  for (const RegSpec& reg : map) {
    if (reg.access != Access::kRw || reg.addr == MFRB_CONTROL) continue;
    h.write(reg.addr, reg.addr == MFRB_CUTOUT_SLOTS ? 5 : ~reg.reset);
  }
  h.assert_reset();
  h.run(5);
  h.release_reset();
  h.run(3);

  // Reset values
  h.progress("reset values of %zu registers", map.size());
  for (const RegSpec& reg : map) {
    bool slverr = true;
    uint32_t value = h.read(reg.addr, &slverr);
    h.check(value == reg.reset, "%s resets to 0x%08x, expected 0x%08x", reg.name.c_str(), value,
            reg.reset);
    h.check(!slverr, "%s read with pslverr", reg.name.c_str());
  }

  // Write masks and byte strobes of the plain read-write registers
  h.progress("write masks and strobes");
  for (const RegSpec& reg : map) {
    if (reg.access != Access::kRw) continue;
    if (reg.addr == MFRB_CONTROL || reg.addr == MFRB_CUTOUT_SLOTS) continue;
    for (uint32_t data : {0xFFFFFFFFu, 0u, 0xA5A5A5A5u, 0x5A5A5A5Au}) {
      bool slverr = true;
      h.write(reg.addr, data, 0xF, &slverr);
      uint32_t value = h.read(reg.addr);
      h.check(value == written_value(reg, data) && !slverr,
              "%s written 0x%08x reads 0x%08x, expected 0x%08x (pslverr %u)", reg.name.c_str(),
              data, value, written_value(reg, data), slverr);
    }
    if (reg.addr == MFRB_LAG_LIMIT) continue;
    h.write(reg.addr, 0);
    uint32_t bytes = 0;
    for (uint32_t lane = 0; lane < 4; lane++) {
      h.write(reg.addr, 0xFFFFFFFF, 1u << lane);
      bytes |= 0xFFu << (8 * lane);
      uint32_t value = h.read(reg.addr);
      h.check(value == (bytes & reg.mask), "%s after a write of byte %u reads 0x%08x, expected 0x%08x",
              reg.name.c_str(), lane, value, bytes & reg.mask);
    }
    h.write(reg.addr, reg.reset);
  }

  // Fields that clamp, and the two registers whose other bits act
  h.write(MFRB_LAG_LIMIT, 0x0C8);
  h.write(MFRB_LAG_LIMIT, 0x1FF, 0x2);
  h.expect_reg(MFRB_LAG_LIMIT, 0x1C8, 0xFFFFFFFF, "LAG_LIMIT after a write of byte 1");
  h.write(MFRB_LAG_LIMIT, 1025);
  h.expect_reg(MFRB_LAG_LIMIT, 1024, 0xFFFFFFFF, "LAG_LIMIT written 1,025");
  h.write(MFRB_LAG_LIMIT, 256);
  const std::pair<uint32_t, uint32_t> slots[] = {
      {0xFFFFFE80, 0x80}, {0x100, 0x100}, {1, 1}, {0, 1}, {0x1FF, 0x100}};
  for (const auto& [data, value] : slots) {
    h.write(MFRB_CUTOUT_SLOTS, data);
    h.expect_reg(MFRB_CUTOUT_SLOTS, value, 0xFFFFFFFF, "CUTOUT_SLOTS");
  }
  h.write(MFRB_CUTOUT_SLOTS, 0x80);
  h.write(MFRB_CUTOUT_SLOTS, 0x17F, 0x1);
  h.expect_reg(MFRB_CUTOUT_SLOTS, 0x7F, 0xFFFFFFFF, "CUTOUT_SLOTS after a write of byte 0");
  h.write(MFRB_CUTOUT_SLOTS, 16);
  h.write(MFRB_CONTROL, 0xFFFFFFFD);
  h.expect_reg(MFRB_CONTROL, 1, 0xFFFFFFFF, "CONTROL written with every bit but SEARCH_RESET");
  h.write(MFRB_CONTROL, 0xFFFFFFFD, 0xE);
  h.expect_reg(MFRB_CONTROL, 1, 0xFFFFFFFF, "CONTROL after a write without byte 0");
  h.write(MFRB_CONTROL, 0);
  h.expect_reg(MFRB_CONTROL, 0, 0xFFFFFFFF, "CONTROL written 0");

  // Writes that must change nothing
  h.progress("writes to read-only, W1C and counter registers");
  for (const RegSpec& reg : map) {
    if (reg.access == Access::kRw || reg.access == Access::kWo) continue;
    bool slverr = true;
    h.write(reg.addr, 0xFFFFFFFF, 0xF, &slverr);
    uint32_t value = h.read(reg.addr);
    h.check(value == reg.reset && !slverr, "%s written 0xffffffff reads 0x%08x (pslverr %u)",
            reg.name.c_str(), value, slverr);
  }

  // Holes in the map
  std::vector<uint32_t> holes = {0x03C, 0x068, 0x07C, 0x0B0, 0x0FC, 0x174, 0x1FC, 0x228,
                                 0x23C, 0x280, 0x3FC, 0x480, 0x1000, 0xFFFC};
  holes.push_back(MFRB_SH_MASK(h.model.sizes().num_channels / 32));
  h.progress("%zu addresses outside the map", holes.size());
  for (uint32_t addr : holes) {
    bool read_error = false;
    bool write_error = false;
    h.write(addr, 0xFFFFFFFF, 0xF, &write_error);
    uint32_t value = h.read(addr, &read_error);
    h.check(read_error && write_error && value == 0,
            "0x%04x outside the map: read 0x%08x, pslverr %u on the read and %u on the write", addr,
            value, read_error, write_error);
  }
  for (const RegSpec& reg : map) {
    if (reg.access == Access::kRw) h.expect_reg(reg.addr, reg.reset, 0xFFFFFFFF, reg.name.c_str());
  }

  // Traffic so that the end-of-test checks see a running block
  h.write(MFRB_CONTROL, MFRB_CONTROL_ENABLE);
  Feed feed(h, 500);
  feed.periods(40);
}

void test_counters(TopHarness& h) {
  IrqWatch watch(h);
  quiet_stream(h);
  Feed feed(h, 2000);
  feed.periods(10);
  h.drain_stream();

  // Header and length faults
  h.progress("every front-end counter by its own event");
  auto counter = [&](uint32_t offset) { return h.read(offset); };
  uint32_t before = counter(MFRB_CNT_HDR_ERR);
  h.send(h.beamformer.packet(0, feed.next(0), h.beamformer.spectrum(0), 0, Fault::kBadMagic));
  h.send(h.beamformer.packet(1, feed.next(1), h.beamformer.spectrum(1), 0, Fault::kBadVersion));
  h.drain_stream();
  expect_count(h, MFRB_CNT_HDR_ERR, "CNT_HDR_ERR", before, 2);
  before = counter(MFRB_CNT_BEAM_ERR);
  h.send(h.beamformer.packet(0, feed.next(0), h.beamformer.spectrum(0), 0, Fault::kBadBeam));
  h.drain_stream();
  expect_count(h, MFRB_CNT_BEAM_ERR, "CNT_BEAM_ERR", before, 1);
  before = counter(MFRB_CNT_LEN_ERR);
  for (Fault fault : {Fault::kTlastOnHeader, Fault::kBadChannels, Fault::kEarlyTlast,
                      Fault::kMissingTlast}) {
    h.send(h.beamformer.packet(2, feed.next(2), h.beamformer.spectrum(2), 0, fault));
  }
  h.drain_stream();
  expect_count(h, MFRB_CNT_LEN_ERR, "CNT_LEN_ERR", before, 4);

  // Sequence events
  before = counter(MFRB_CNT_DUP);
  h.send(h.beamformer.spectrum_packet(1, feed.next(1) - 3));
  h.drain_stream();
  expect_count(h, MFRB_CNT_DUP, "CNT_DUP", before, 1);
  uint32_t jumps = counter(MFRB_CNT_JUMP);
  uint32_t resyncs = counter(MFRB_CNT_RESYNC);
  uint64_t back = feed.next(3) - 5000;
  h.send(h.beamformer.spectrum_packet(3, back));
  h.drain_stream();
  expect_count(h, MFRB_CNT_JUMP, "CNT_JUMP", jumps, 1);
  h.send(h.beamformer.spectrum_packet(3, back + 1));
  h.drain_stream();
  expect_count(h, MFRB_CNT_RESYNC, "CNT_RESYNC", resyncs, 1);
  feed.next(3) = back + 2;
  before = counter(MFRB_CNT_GAP_SAMPLES);
  feed.next(0) += 5;
  feed.periods(2);
  h.drain_stream();
  expect_count(h, MFRB_CNT_GAP_SAMPLES, "CNT_GAP_SAMPLES", before, 5);
  before = counter(MFRB_CNT_FLAGGED);
  uint32_t spectra = counter(MFRB_CNT_SPECTRA);
  h.send(h.beamformer.spectrum_packet(2, feed.next(2)++, Rfi::kNone, MFRB_UFLAG_BAD));
  h.drain_stream();
  expect_count(h, MFRB_CNT_FLAGGED, "CNT_FLAGGED", before, 1);
  expect_count(h, MFRB_CNT_SPECTRA, "CNT_SPECTRA", spectra, 0);
  feed.next(0)++;
  feed.next(1)++;
  feed.next(3)++;
  feed.periods(3);
  h.drain_stream();
  expect_count(h, MFRB_CNT_SPECTRA, "CNT_SPECTRA", spectra, 12);

  // Refused commit
  before = counter(MFRB_CNT_COMMIT_REFUSED);
  h.commit(1);
  expect_count(h, MFRB_CNT_COMMIT_REFUSED, "CNT_COMMIT_REFUSED", before, 1);

  // Lag fill of a silent beam up to its loss
  h.progress("beam 2 silent until it is lost");
  h.write(MFRB_LAG_LIMIT, 4);
  uint32_t lag = counter(MFRB_CNT_LAG_SAMPLES);
  uint32_t lost = counter(MFRB_CNT_BEAM_LOST);
  feed.periods(1100, 0xB);
  h.drain_stream();
  uint32_t lag_now = h.read(MFRB_CNT_LAG_SAMPLES);
  uint32_t lost_now = h.read(MFRB_CNT_BEAM_LOST);
  h.check(lag_now == h.model.counter(MFRB_CNT_LAG_SAMPLES) && lag_now - lag >= 1024,
          "CNT_LAG_SAMPLES grew by %u, model %u", lag_now - lag,
          h.model.counter(MFRB_CNT_LAG_SAMPLES) - lag);
  h.check(lost_now == h.model.counter(MFRB_CNT_BEAM_LOST) && lost_now > lost,
          "CNT_BEAM_LOST grew by %u, model %u", lost_now - lost,
          h.model.counter(MFRB_CNT_BEAM_LOST) - lost);
  h.check(h.model.ingest().track(2).lost, "model does not lose the silent beam");
  h.progress("%u samples filled by lag and %u beams lost", lag_now - lag, lost_now - lost);
  h.write(MFRB_LAG_LIMIT, 1024);

  // Read error on a history sample that the input reader will read
  uint64_t sample = feed.next(0) + 40;
  h.mem.inject_read_error((uint64_t(h.read(MFRB_HIST_BASE)) << MFRB_PAGE_SHIFT) +
                          (sample % 16384) * h.model.sizes().num_channels);
  feed.periods(100, 0xB);
  h.wait_front_end_idle();
  uint32_t mem_errors = counter(MFRB_CNT_MEM_ERR);
  h.check(mem_errors == 1, "CNT_MEM_ERR %u after one read error", mem_errors);
  h.check(h.read(MFRB_EVENT) & MFRB_EVT_MEM_ERR, "MEM_ERR not set after a read error");

  // A write clears every counter
  h.progress("every counter cleared by a write");
  for (uint32_t offset = MFRB_CNT_HDR_ERR; offset <= MFRB_CNT_CUTOUT_TIMEOUT; offset += 4) {
    h.write(offset, uint32_t(h.beamformer.rng()()));
    uint32_t value = h.read(offset);
    h.check(value == 0, "counter 0x%03x reads %u after its clear", offset, value);
  }
  h.write(MFRB_EVENT, kEventBits);

  // Stall cycles counted one a cycle, and from the clearing cycle on
  h.progress("input held off by a full FIFO");
  h.mem.hold_writes = true;
  for (int period = 0; period < 150; period++) {
    for (uint32_t beam = 0; beam < 2; beam++) {
      h.send(h.beamformer.spectrum_packet(beam, feed.next(beam)++));
    }
  }
  for (uint32_t beam = 2; beam < feed.beams(); beam++) feed.next(beam) += 150;
  uint64_t held = 0;
  h.wait_for(
      [&] {
        held = h.last_edge().s_tvalid && !h.last_edge().s_tready ? held + 1 : 0;
        return held >= 200;
      },
      400000, "the input FIFO to fill");
  uint32_t first = h.read(MFRB_CNT_IN_STALL);
  uint64_t first_edge = h.cycle();
  h.run(50);
  uint32_t second = h.read(MFRB_CNT_IN_STALL);
  h.check(second - first == h.cycle() - first_edge,
          "CNT_IN_STALL grew by %u in %llu cycles of a full FIFO", second - first,
          (unsigned long long)(h.cycle() - first_edge));
  h.write(MFRB_CNT_IN_STALL, 0);
  uint64_t clear_edge = h.cycle();
  uint32_t after = h.read(MFRB_CNT_IN_STALL);
  uint64_t span = h.cycle() - clear_edge;
  h.check(after == span || after + 1 == span,
          "CNT_IN_STALL reads %u %llu cycles after its clear under a full FIFO", after,
          (unsigned long long)span);
  h.progress("CNT_IN_STALL %u at %llu edges after the clear", after, (unsigned long long)span);
  h.check(h.last_edge().s_tvalid && !h.last_edge().s_tready, "input no longer held off");
  h.mem.hold_writes = false;
  h.drain_stream();
  h.wait_front_end_idle();

  // Counter and event bit cleared in the cycle of the event
  h.progress("CNT_HDR_ERR and HDR_ERR cleared around the cycle of the event");
  h.write(MFRB_IRQ_ENABLE, MFRB_EVT_HDR_ERR);
  auto clear_event = [&]() {
    bool high = watch.high();
    h.write(MFRB_EVENT, MFRB_EVT_HDR_ERR);
    if (high) watch.expect_fall(h.cycle());
    h.run(4);
  };
  // The stream is idle, so the header goes at the next edge
  auto send_bad_header = [&]() {
    h.send(h.beamformer.packet(0, feed.next(0), h.beamformer.spectrum(0), 0, Fault::kBadMagic));
    watch.allow_rise();
    return h.cycle() + 1;
  };

  // Find the event edge from irq, which follows the event by one cycle
  int64_t latency[2];
  for (int trial = 0; trial < 2; trial++) {
    clear_event();
    uint64_t header_edge = send_bad_header();
    h.wait_for([&] { return watch.high(); }, 2000, "irq from HDR_ERR");
    h.check(h.header_taken_edge() == header_edge, "bad header taken at edge %llu, expected %llu",
            (unsigned long long)h.header_taken_edge(), (unsigned long long)header_edge);
    latency[trial] = int64_t(watch.rose()) - 2 - int64_t(header_edge);
    h.drain_stream();
  }
  h.check(latency[0] == latency[1] && latency[0] >= 2,
          "HDR_ERR follows the header by %lld and then %lld cycles", (long long)latency[0],
          (long long)latency[1]);
  h.progress("HDR_ERR is set %lld cycles after the header is taken", (long long)latency[0]);

  // Place each clear one cycle before, at and after the event
  for (int offset = -1; offset <= 1 && latency[0] >= 2; offset++) {
    for (uint32_t target : {MFRB_CNT_HDR_ERR, MFRB_EVENT}) {
      clear_event();
      h.write(MFRB_CNT_HDR_ERR, 0);
      uint64_t header_edge = send_bad_header();
      uint64_t access = header_edge + uint64_t(latency[0] + offset);
      h.run(access - 2 - h.cycle());
      h.write(target, target == MFRB_EVENT ? MFRB_EVT_HDR_ERR : 0);
      h.check(h.cycle() == access && h.header_taken_edge() == header_edge,
              "clear placed at edge %llu, wanted %llu, header at edge %llu",
              (unsigned long long)h.cycle(), (unsigned long long)access,
              (unsigned long long)h.header_taken_edge());

      // A bit set one cycle ahead of its clear gives one cycle of irq
      bool counted = offset <= 0;
      if (target == MFRB_EVENT && !counted) watch.expect_fall(access);
      h.drain_stream();
      h.run(20);
      uint32_t count = h.read(MFRB_CNT_HDR_ERR);
      bool event = h.read(MFRB_EVENT) & MFRB_EVT_HDR_ERR;
      if (target == MFRB_CNT_HDR_ERR) {
        h.check(count == (counted ? 1u : 0u), "CNT_HDR_ERR cleared %d cycles from its event reads %u",
                offset, count);
      } else {
        h.check(event == counted, "HDR_ERR cleared %d cycles from its event reads %u", offset,
                unsigned(event));
        h.check(count == 1, "CNT_HDR_ERR %u after one bad header", count);
      }
      if (!event) watch.expect_low();
    }
  }
  clear_event();
  h.write(MFRB_IRQ_ENABLE, 0);
  h.write(MFRB_CNT_HDR_ERR, 0);
  watch.expect_low();

  // Resync records dropped on a full queue
  h.progress("24 resyncs while the output is held");
  h.sink.ready_percent = 0;
  uint32_t drops = counter(MFRB_CNT_RESYNC_DROP);
  for (int round = 0; round < 24; round++) {
    uint32_t beam = uint32_t(round % 2);
    uint64_t target = seq_add(feed.next(beam), (round / 2) % 2 ? -7000 : 7000);
    h.send(h.beamformer.spectrum_packet(beam, target));
    h.send(h.beamformer.spectrum_packet(beam, seq_add(target, 1)));
    feed.next(beam) = seq_add(target, 2);
  }
  h.drain_stream();
  uint32_t dropped = counter(MFRB_CNT_RESYNC_DROP) - drops;
  h.check(dropped == 7 || dropped == 8, "%u of 24 resync records dropped behind a queue of 16",
          dropped);
  h.check(h.read(MFRB_EVENT) & MFRB_EVT_RESYNC_DROP, "RESYNC_DROP not set");
  h.progress("%u of 24 resync records dropped", dropped);
  h.sink.ready_percent = 100;
  h.write(MFRB_EVENT, MFRB_EVT_RESYNC_DROP);
}

void test_irq(TopHarness& h) {
  IrqWatch watch(h);
  quiet_stream(h);
  Feed feed(h, 7000);
  feed.periods(10);

  // Search reset with the block idle
  h.wait_front_end_idle();
  raise_and_clear(h, watch, MFRB_EVT_SEARCH_RESET_DONE, "SEARCH_RESET_DONE",
                  [&] { h.search_reset(); });
  feed.periods(10);
  h.drain_stream();

  // Front-end events, one at a time
  auto one = [&](Fault fault) {
    return [&, fault] {
      h.send(h.beamformer.packet(1, feed.next(1), h.beamformer.spectrum(1), 0, fault));
    };
  };
  raise_and_clear(h, watch, MFRB_EVT_HDR_ERR, "HDR_ERR", one(Fault::kBadMagic));
  raise_and_clear(h, watch, MFRB_EVT_BEAM_ERR, "BEAM_ERR", one(Fault::kBadBeam));
  raise_and_clear(h, watch, MFRB_EVT_LEN_ERR, "LEN_ERR", one(Fault::kEarlyTlast));
  raise_and_clear(h, watch, MFRB_EVT_DUP, "DUP",
                  [&] { h.send(h.beamformer.spectrum_packet(0, feed.next(0) - 1)); });
  uint64_t back = feed.next(2) - 4000;
  raise_and_clear(h, watch, MFRB_EVT_JUMP, "JUMP",
                  [&] { h.send(h.beamformer.spectrum_packet(2, back)); });
  raise_and_clear(h, watch, MFRB_EVT_RESYNC, "RESYNC",
                  [&] { h.send(h.beamformer.spectrum_packet(2, back + 1)); });
  feed.next(2) = back + 2;
  h.drain_stream();
  h.write(MFRB_EVENT, kEventBits);
  raise_and_clear(h, watch, MFRB_EVT_GAP, "GAP", [&] {
    feed.next(0) += 3;
    feed.periods(1);
  });
  raise_and_clear(h, watch, MFRB_EVT_COMMIT_REFUSED, "COMMIT_REFUSED", [&] { h.commit(1); });

  // Enable switched off and on while the event stays set
  h.progress("IRQ_ENABLE switched with an event set");
  h.write(MFRB_EVENT, kEventBits);
  h.write(MFRB_IRQ_ENABLE, MFRB_EVT_DUP);
  watch.allow_rise();
  h.send(h.beamformer.spectrum_packet(0, feed.next(0) - 2));
  h.wait_for([&] { return watch.high(); }, kIrqWait, "irq from DUP");
  h.write(MFRB_IRQ_ENABLE, MFRB_EVT_GAP);
  watch.expect_fall(h.cycle());
  h.run(6);
  h.write(MFRB_IRQ_ENABLE, MFRB_EVT_GAP | MFRB_EVT_DUP);
  watch.expect_rise(h.cycle());
  h.run(6);
  h.write(MFRB_EVENT, MFRB_EVT_DUP);
  watch.expect_fall(h.cycle());
  h.run(6);
  h.write(MFRB_IRQ_ENABLE, 0);

  // Lag fill, then the loss of a silent beam
  h.write(MFRB_LAG_LIMIT, 2);
  raise_and_clear(h, watch, MFRB_EVT_LAG_FILL, "LAG_FILL", [&] {
    feed.periods(6, 0x1);
    h.drain_stream();
  });
  h.write(MFRB_LAG_LIMIT, 1024);
  for (uint32_t beam : {1u, 3u}) feed.next(beam) = feed.next(0);
  feed.periods(2, 0xB);
  h.drain_stream();
  h.write(MFRB_EVENT, kEventBits);
  h.write(MFRB_LAG_LIMIT, 1);
  raise_and_clear(h, watch, MFRB_EVT_BEAM_LOST, "BEAM_LOST", [&] { feed.periods(1040, 0x3); });
  h.drain_stream();
  h.write(MFRB_LAG_LIMIT, 1024);
  h.write(MFRB_EVENT, kEventBits);

  // Memory error on a history sample that the input reader will read
  raise_and_clear(h, watch, MFRB_EVT_MEM_ERR, "MEM_ERR", [&] {
    uint64_t sample = feed.next(0) + 40;
    h.mem.inject_read_error((uint64_t(h.read(MFRB_HIST_BASE)) << MFRB_PAGE_SHIFT) +
                            (sample % 16384) * h.model.sizes().num_channels);
    feed.periods(100, 0x3);
  });
  h.write(MFRB_CNT_MEM_ERR, 0);

  // Resync records dropped while the output is held
  h.sink.ready_percent = 0;
  raise_and_clear(h, watch, MFRB_EVT_RESYNC_DROP, "RESYNC_DROP", [&] {
    for (int round = 0; round < 20; round++) {
      uint64_t target = seq_add(feed.next(2), round % 2 ? 6000 : -6000);
      h.send(h.beamformer.spectrum_packet(2, target));
      h.send(h.beamformer.spectrum_packet(2, seq_add(target, 1)));
      feed.next(2) = seq_add(target, 2);
    }
    h.drain_stream();
  });
  h.drain_stream();
  h.sink.ready_percent = 100;
  feed.periods(20, 0x3);
}

// Traffic with a gap fill under way, so that reads and writes are open
void busy_memory(TopHarness& h, Feed& feed) {
  feed.periods(60);
  h.drain_stream();
  for (uint32_t beam = 0; beam < feed.beams(); beam++) feed.next(beam) += 600;
  feed.periods(4);
}

void test_hard_reset(TopHarness& h) {
  Feed feed(h, 3000);
  busy_memory(h, feed);
  h.wait_for([&] { return h.open_write_bursts() > 0 && h.reads_outstanding() > 0; }, 400000,
             "a write burst open and reads outstanding");
  h.progress("hard reset with %lld write bursts open, %llu writes and %llu reads outstanding",
             (long long)h.open_write_bursts(), (unsigned long long)h.writes_outstanding(),
             (unsigned long long)h.reads_outstanding());
  h.assert_reset();
  h.run(4);

  // Beat and APB write waiting for the first cycle after the synchronized release
  quiet_stream(h);
  h.stream.clear();
  feed.periods(2);
  uint64_t first_taken = 0;
  uint64_t taken_in_reset = 0;
  h.on_edge = [&](const EdgeSample& sample) {
    bool taken = sample.s_tvalid && sample.s_tready;
    if (taken && sample.in_reset) taken_in_reset++;
    if (taken && first_taken == 0) first_taken = sample.edge;
  };
  h.release_reset();
  uint64_t release_edge = h.cycle();
  h.tick();
  h.write(MFRB_CONTROL, MFRB_CONTROL_ENABLE);
  uint64_t enable_edge = h.cycle();
  h.check(enable_edge == release_edge + 3, "CONTROL written at edge %llu, release at %llu",
          (unsigned long long)enable_edge, (unsigned long long)release_edge);
  h.expect_reg(MFRB_CONTROL, MFRB_CONTROL_ENABLE, 0xFFFFFFFF, "CONTROL written in the first cycle");
  h.wait_for([&] { return first_taken != 0; }, 100, "the first beat after reset");
  h.on_edge = nullptr;
  h.check(taken_in_reset == 0, "%llu beats taken during reset", (unsigned long long)taken_in_reset);
  h.check(first_taken > enable_edge && first_taken <= enable_edge + 4,
          "first beat taken at edge %llu, CONTROL.ENABLE written at edge %llu",
          (unsigned long long)first_taken, (unsigned long long)enable_edge);
  h.progress("first beat taken %llu cycles after ENABLE was written",
             (unsigned long long)(first_taken - enable_edge));

  h.stream.valid_gap_percent = 10;
  feed.periods(80);
}

// Search reset with the stream running, either with memory bursts open or with the
// search idle and only the front end busy
void search_reset_under_traffic(TopHarness& h, bool bursts_open) {
  Feed feed(h, 3000);
  busy_memory(h, feed);
  quiet_stream(h);
  h.write(MFRB_IRQ_ENABLE, MFRB_EVT_SEARCH_RESET_DONE);
  if (bursts_open) {
    h.wait_for([&] { return h.open_write_bursts() > 0 && h.reads_outstanding() > 0; }, 400000,
               "a write burst open and reads outstanding");
  } else {
    h.wait_front_end_idle();
  }

  // Record the memory port and the stream from the write of SEARCH_RESET on
  uint64_t new_addresses = 0;
  uint64_t headers = 0;
  uint64_t irq_edge = 0;
  uint64_t access = UINT64_MAX;
  uint64_t first_after = 0;
  bool in_packet = h.stream.mid_packet();
  std::vector<uint64_t> outstanding_by_edge;
  h.on_edge = [&](const EdgeSample& sample) {
    if ((sample.req.arvalid && sample.rsp.arready) || (sample.req.awvalid && sample.rsp.awready)) {
      new_addresses++;
    }
    if (sample.s_tvalid && sample.s_tready) {
      if (!in_packet) {
        headers++;
        if (sample.edge > access && first_after == 0) first_after = sample.edge;
      }
      in_packet = !sample.s_tlast;
    }
    outstanding_by_edge.push_back(h.reads_outstanding() + h.writes_outstanding() +
                                  uint64_t(h.open_write_bursts()));
    if (sample.irq && irq_edge == 0) irq_edge = sample.edge;
  };
  uint64_t start = h.cycle();
  h.progress("search reset with %lld write bursts open, %llu writes and %llu reads outstanding",
             (long long)h.open_write_bursts(), (unsigned long long)h.writes_outstanding(),
             (unsigned long long)h.reads_outstanding());
  feed.periods(8);
  h.start_search_reset();
  access = h.cycle();
  uint64_t headers_before = headers;

  // Read CONTROL back to back until the block says done
  uint32_t busy_reads = 0;
  uint32_t control = 0;
  do {
    bool slverr = true;
    control = h.read(MFRB_CONTROL, &slverr);
    h.check(!slverr, "pslverr on a CONTROL read during the search reset");
    busy_reads++;
  } while ((control & MFRB_CONTROL_SEARCH_RESET) && busy_reads < 20000);
  if (control & MFRB_CONTROL_SEARCH_RESET) {
    h.check(false, "search reset not finished after %llu cycles, STATUS 0x%02x",
            (unsigned long long)(h.cycle() - access), h.read(MFRB_STATUS));
    h.on_edge = nullptr;
    std::printf("FAIL %s\n", h.test().c_str());
    std::exit(1);
  }
  h.wait_for([&] { return irq_edge != 0; }, 100, "irq from SEARCH_RESET_DONE");
  h.run(4);
  h.on_edge = nullptr;

  // Find the clear two edges ahead of irq. SEARCH_RESET reads 0 from the cycle
  // after the clear, and intake resumes one cycle later.
  uint64_t clear_edge = irq_edge - 2;
  h.progress("search reset cleared at edge %llu, %llu cycles after the write, %llu new bursts meanwhile",
             (unsigned long long)clear_edge, (unsigned long long)(clear_edge - access),
             (unsigned long long)new_addresses);
  for (uint64_t edge : {clear_edge - 1, clear_edge}) {
    size_t index = size_t(edge - start - 1);
    h.check(index < outstanding_by_edge.size() && outstanding_by_edge[index] == 0,
            "memory transfers open at edge %llu, next to the clear", (unsigned long long)edge);
  }
  h.check(first_after == clear_edge + 2,
          "first header after the search reset taken at edge %llu, clear at edge %llu",
          (unsigned long long)first_after, (unsigned long long)clear_edge);
  h.check(headers >= headers_before + 1, "no header taken after the search reset");
  h.finish_search_reset();

  h.write(MFRB_EVENT, MFRB_EVT_SEARCH_RESET_DONE);
  h.write(MFRB_IRQ_ENABLE, 0);
  h.stream.valid_gap_percent = 10;
  feed.periods(80);
}

void test_search_reset(TopHarness& h) { search_reset_under_traffic(h, true); }

void test_search_reset_fe(TopHarness& h) { search_reset_under_traffic(h, false); }


// Enable one event bit, already set or still to come, and clear it once irq is up
void catch_event(TopHarness& h, IrqWatch& watch, SearchFeed& feed, uint32_t bit, const char* name,
                 uint64_t periods) {
  uint32_t events = h.read(MFRB_EVENT);
  h.write(MFRB_IRQ_ENABLE, bit);
  if (events & bit) {
    watch.expect_rise(h.cycle());
    h.run(3);
  } else {
    watch.allow_rise();
    feed.periods(periods, [&] { return watch.high(); });
  }
  h.check(watch.high(), "%s did not raise irq", name);
  if (watch.high()) {
    h.write(MFRB_EVENT, bit);
    watch.expect_fall(h.cycle());
  }
  h.write(MFRB_IRQ_ENABLE, 0);
  watch.expect_low();
  h.progress("%s raised irq%s and cleared", name, (events & bit) ? " when enabled" : "");
}

const mfrb::Record* trigger_of(const SearchFeed& feed, uint32_t beam) {
  for (const mfrb::Record& r : feed.triggers) {
    if (r.beam() == beam) return &r;
  }
  return nullptr;
}

void test_search_events(TopHarness& h) {
  IrqWatch watch(h);
  configure_cutouts(h, 1, 16);
  SearchFeed feed(h, 1000);
  h.progress("warm-up of 150 periods");
  feed.periods(150);

  // Two pulses at once for one slot, then a third that a resync cuts short
  uint64_t first = feed.next() + 40;
  feed.sky.add(0, first, 4, 12.0, 40.0);
  feed.sky.add(1, first, 4, 12.0, 40.0);
  feed.sky.add(2, first + 100, 4, 12.0, 40.0);
  h.progress("pulses in beams 0 and 1 at %llu, beam 2 at %llu", (unsigned long long)first,
             (unsigned long long)(first + 100));
  catch_event(h, watch, feed, MFRB_EVT_TRIGGER, "TRIGGER", 600);
  feed.periods(600, [&] { return trigger_of(feed, 0) && trigger_of(feed, 1); });
  const mfrb::Record* zero = trigger_of(feed, 0);
  const mfrb::Record* one = trigger_of(feed, 1);
  if (!zero || !one) {
    h.check(false, "no trigger from the pulses in beams 0 and 1");
    return;
  }
  uint32_t flags[2] = {trigger_flags(*zero), trigger_flags(*one)};
  h.progress("trigger flags 0x%02x and 0x%02x for one slot", flags[0], flags[1]);
  h.check((flags[0] | flags[1]) == 0x5 && (flags[0] ^ flags[1]) == 0x5,
          "one trigger must be admitted and one refused for the slot: flags 0x%02x and 0x%02x",
          flags[0], flags[1]);
  h.check(trigger_slot(flags[0] & 1 ? *zero : *one) == 0, "admitted cut-out not in slot 0");
  h.expect_reg(MFRB_CUTOUT_FILL, 1, 0xFFFFFFFF, "CUTOUT_FILL after one admission");
  h.expect_reg(MFRB_CNT_CUTOUT_REFUSED, 1, 0xFFFFFFFF, "CNT_CUTOUT_REFUSED");
  catch_event(h, watch, feed, MFRB_EVT_CUTOUT_REFUSED, "CUTOUT_REFUSED", 10);
  catch_event(h, watch, feed, MFRB_EVT_CUTOUT_DONE, "CUTOUT_DONE", 600);

  // Free the slot for beam 2, then resynchronize the beam while its copy waits for reads
  h.write(MFRB_CUTOUT_RELEASE, 1);
  h.expect_reg(MFRB_CUTOUT_RELEASE, 1, 0xFFFFFFFF, "CUTOUT_RELEASE");
  feed.periods(600, [&] { return trigger_of(feed, 2) != nullptr; });
  const mfrb::Record* two = trigger_of(feed, 2);
  if (!two) {
    h.check(false, "no trigger from the pulse in beam 2");
    return;
  }
  h.check(trigger_flags(*two) == 0x1 && trigger_slot(*two) == 0,
          "trigger after the release: flags 0x%02x slot %u", trigger_flags(*two), trigger_slot(*two));
  h.mem.hold_reads = true;
  uint64_t jump = feed.next() - 3000;
  h.send(feed.sky.packet(2, jump));
  h.send(feed.sky.packet(2, jump + 1));
  feed.mask = 0xB;
  feed.periods(2);
  h.run(300);
  h.mem.hold_reads = false;
  catch_event(h, watch, feed, MFRB_EVT_CUTOUT_INCOMPLETE, "CUTOUT_INCOMPLETE", 400);
  h.expect_reg(MFRB_CUTOUT_FILL, 2, 0xFFFFFFFF, "CUTOUT_FILL after two admissions");
  h.expect_reg(MFRB_CNT_CUTOUT_INCOMPLETE, 1, 0xFFFFFFFF, "CNT_CUTOUT_INCOMPLETE");

  // Candidates and triggers above a rate of zero
  catch_event(h, watch, feed, MFRB_EVT_CANDIDATE, "CANDIDATE", 600);
  h.write(MFRB_CUTOUT_RELEASE, 2);
  h.write(MFRB_SH_RATE, 0);
  h.commit(feed.next() + 20);
  feed.sky.add(3, feed.next() + 60, 4, 12.0, 40.0);
  catch_event(h, watch, feed, MFRB_EVT_TRIG_DROP, "TRIG_DROP", 600);
  catch_event(h, watch, feed, MFRB_EVT_CAND_DROP, "CAND_DROP", 600);
  h.check(trigger_of(feed, 3) == nullptr, "trigger sent from beam 3 at a rate of zero");
  feed.periods(20);
  for (const mfrb::Record& r : feed.completions) {
    h.progress("completion beam %u slot %u status %u", r.beam(), uint32_t(r.words[1] >> 48) & 0xFF,
               completion_status(r));
  }
}

// Cut-out copies while every beam fills a gap of 1,024 samples
void test_cutout_bandwidth(TopHarness& h) {
  configure_cutouts(h, 256, 16);
  SearchFeed feed(h, 1000);

  // Pass-2 rows seed only after about 1,280 samples, and the search keeps up at half the pace
  h.progress("warm-up of 900 periods");
  feed.pace = 150;
  feed.periods(900);

  // Pulses of long sweep in every beam at once, so that the spans run to hundreds of samples
  uint64_t first = feed.next() + 420;
  for (uint32_t beam = 0; beam < h.model.sizes().num_beams; beam++) {
    feed.sky.add(beam, first + 3 * beam, 4, 350.0 + 20.0 * beam, 40.0);
  }

  // Count the port's beats by client from here on
  uint64_t dma_writes = 0;
  uint64_t ring_writes = 0;
  uint64_t all_writes = 0;
  uint64_t all_reads = 0;
  bool counting = false;
  uint64_t dma_started = 0;
  std::function<void(const EdgeSample&, uint64_t)> measure;
  h.on_edge = [&](const EdgeSample& sample) {
    bool aw = sample.req.awvalid && sample.rsp.awready;
    if (aw && sample.req.awid == 4 && dma_started == 0) dma_started = sample.edge;
    if (!counting) return;
    uint64_t dma_aw_beats = 0;
    if (aw) {
      uint64_t beats = sample.req.awlen + 1;
      all_writes += beats;
      if (sample.req.awid == 4) dma_aw_beats = beats;
      if (sample.req.awid == 0) ring_writes += beats;
    }
    dma_writes += dma_aw_beats;
    if (sample.req.arvalid && sample.rsp.arready) all_reads += sample.req.arlen + 1;
    if (measure) measure(sample, dma_aw_beats);
  };
  auto pending = [&]() {
    size_t admitted = 0;
    for (const mfrb::Record& r : feed.triggers) admitted += trigger_flags(r) & 1;
    return admitted - std::min(admitted, feed.completions.size());
  };
  feed.periods(800, [&] { return pending() >= 2 && dma_started != 0; });
  h.check(dma_started != 0 && pending() >= 2, "no two cut-outs queued at once");

  // Gap in every beam, then measure over the fill
  h.progress("gap of 1,024 samples in every beam with %zu triggers and %zu completions so far",
             feed.triggers.size(), feed.completions.size());
  uint32_t stalls = h.read(MFRB_CNT_IN_STALL);
  h.write(MFRB_IN_FIFO_HWM, 0);

  uint64_t dma_reads = 0;
  uint64_t read_waiting = 0;
  uint64_t write_waiting = 0;
  bool pending_throughout = true;
  measure = [&](const EdgeSample&, uint64_t dma_aw_beats) {
    bool read_request = client_port.read_requests >> 4 & 1;
    bool read_return = client_port.read_returns >> 4 & 1;
    bool write_offered = client_port.write_beats >> 4 & 1;
    dma_reads += read_return;
    read_waiting += read_request;
    write_waiting += write_offered;
    pending_throughout = pending_throughout && pending() > 0;
  };
  // Spectra arrive at 24 times the real-time rate of the small build during the fill,
  // where 300 cycles a period would be 128 times and outrun any FIFO
  feed.pace = 1600;
  feed.skip(1024);
  counting = true;
  uint64_t window_start = h.cycle();
  const uint64_t window = 11008;
  feed.periods(window / feed.pace + 1, [&] { return h.cycle() - window_start >= window; });
  counting = false;
  uint64_t cycles = h.cycle() - window_start;

  size_t admitted = 0;
  for (const mfrb::Record& r : feed.triggers) admitted += trigger_flags(r) & 1;
  h.progress("over %llu cycles: ring writer %llu beats written, DMA %llu read and %llu written "
             "(%.4f and %.4f a cycle), all clients %llu read and %llu written",
             (unsigned long long)cycles, (unsigned long long)ring_writes,
             (unsigned long long)dma_reads, (unsigned long long)dma_writes,
             double(dma_reads) / double(cycles), double(dma_writes) / double(cycles),
             (unsigned long long)all_reads, (unsigned long long)all_writes);
  h.progress("DMA read request up in %llu cycles, write beat offered in %llu; %zu cut-outs admitted, "
             "%zu complete", (unsigned long long)read_waiting, (unsigned long long)write_waiting,
             admitted, feed.completions.size());
  h.check(ring_writes > cycles / 4, "the gap fill wrote only %llu beats in the window",
          (unsigned long long)ring_writes);

  // The admission rule counts on 65,536 bytes a sample period on each path, 1,024 beats in
  // 38,400 cycles, while cut-outs stay queued
  const double admission_rate = 1024.0 / 38400.0;
  double read_share = double(dma_reads) / double(cycles);
  double write_share = double(dma_writes) / double(cycles);
  h.progress("DMA share %.4f read and %.4f written a cycle, %.0f%% and %.0f%% of 2 GB/s (0.052)",
             read_share, write_share, 100.0 * read_share * 19.2, 100.0 * write_share * 19.2);
  h.check(pending_throughout, "cut-out queue ran empty inside the window");
  h.check(read_share >= admission_rate && write_share >= admission_rate,
          "DMA share %.4f read and %.4f written, below the %.4f a cycle that admission counts on",
          read_share, write_share, admission_rate);
  uint32_t stalled = h.read(MFRB_CNT_IN_STALL) - stalls;
  uint32_t hwm = h.read(MFRB_IN_FIFO_HWM);
  h.check(stalled == 0 && hwm < h.model.sizes().in_fifo_depth,
          "input held off for %u cycles during the fill, FIFO high-water mark %u", stalled, hwm);
  h.progress("input FIFO high-water mark %u during the fill", hwm);
  h.on_edge = nullptr;
  feed.pace = 300;
  feed.periods(20);
}

// Records of the back end taken from the output, with the cycle of their arrival
struct Taken {
  mfrb::Record record;
  uint64_t cycle;
};

constexpr uint32_t kChainSlots = 256;
constexpr uint32_t kChainSlotPages = 16;

// Paced periods with the search model chain kept in step, every back-end record kept
class ChainFeed {
 public:
  ChainFeed(TopHarness& h, uint64_t first)
      : chain(h.model.sizes()), sky(h), h_(h), beams_(h.model.sizes().num_beams), next_(first) {
    for (uint32_t beam = 0; beam < beams_; beam++) {
      h.beamformer.noise(beam).mean = 128.0;
      h.beamformer.noise(beam).sigma = 10.0;
    }
  }

  mfrb::SearchModel chain;
  PulseSky sky;
  uint32_t pace = 300;
  // Spectra in this range are sent with upstream flag bit 0, so they reach the rings as zeros
  uint64_t flag_from = 0;
  uint64_t flag_to = 0;
  std::vector<Taken> taken;

  // Slot ring and shadow set, loaded into bank 0 by a search reset with intake off
  void configure(const std::vector<std::pair<uint32_t, uint32_t>>& shadow) {
    h_.write(MFRB_CONTROL, 0);
    h_.write(MFRB_CUTOUT_SLOTS, kChainSlots);
    h_.write(MFRB_CUTOUT_SLOT_SIZE, kChainSlotPages);
    for (const auto& [addr, value] : shadow) h_.write(addr, value);
    h_.search_reset();
    h_.write(MFRB_CONTROL, MFRB_CONTROL_ENABLE);
    mfrb::CutoutSetup setup;
    setup.slots = kChainSlots;
    setup.slot_pages = kChainSlotPages;
    chain.set_cutout(setup);
  }

  void step(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; i++) {
      h_.tick();
      take();
      if ((h_.cycle() & 127) == 0) poll();
    }
  }

  void poll() {
    chain.poll(h_.model.frontend().rings(), h_.model.banks());
    if (chain.errors() && !model_error_reported_) {
      h_.check(false, "search model: %s", chain.first_error().c_str());
      model_error_reported_ = true;
    }
  }

  void take() {
    for (uint8_t kind : {mfrb::Record::kCandidate, mfrb::Record::kTrigger, mfrb::Record::kCutout}) {
      auto& queue = h_.sink.received(kind);
      while (!queue.empty()) {
        taken.push_back({queue.front(), h_.cycle()});
        queue.pop_front();
      }
    }
  }

  void periods(uint64_t count) {
    for (uint64_t p = 0; p < count; p++) {
      uint64_t begin = h_.cycle();
      for (uint32_t beam = 0; beam < beams_; beam++) {
        if (next_ >= flag_from && next_ < flag_to) {
          h_.send(h_.beamformer.packet(beam, next_, h_.beamformer.spectrum(beam), MFRB_UFLAG_BAD));
        } else {
          h_.send(sky.packet(beam, next_));
        }
      }
      next_++;
      while (h_.cycle() - begin < pace || h_.stream.queued() > 0) step(1);
      if (next_ % 500 == 0) {
        h_.progress("sample %llu sent, %zu model blocks, %zu records taken",
                    (unsigned long long)next_, chain.blocks().size(), taken.size());
      }
    }
  }

  // Wait for every given STATUS bit
  bool wait_status(uint32_t bits, uint64_t limit, const char* what) {
    uint64_t start = h_.cycle();
    while (!h_.stream.idle()) step(16);
    for (;;) {
      uint32_t status = h_.read(MFRB_STATUS);
      take();
      if ((status & bits) == bits) return true;
      if (h_.cycle() - start > limit) {
        h_.check(false, "%s not reached after %llu cycles, STATUS 0x%02x", what,
                 (unsigned long long)limit, status);
        return false;
      }
      step(256);
    }
  }

  // Wait for an idle block and drain the output
  void settle() {
    wait_status(MFRB_STATUS_FRONT_END_IDLE | MFRB_STATUS_SEARCH_IDLE | MFRB_STATUS_MM_IDLE, 4000000,
                "an idle search");
    poll();
    h_.sink.ready_percent = 100;
    step(3000);
    h_.sink.ready_percent = 70;
  }

  std::vector<const mfrb::Record*> records(uint8_t kind, uint32_t beam) const {
    std::vector<const mfrb::Record*> out;
    for (const Taken& t : taken) {
      if (t.record.kind() == kind && t.record.beam() == beam) out.push_back(&t.record);
    }
    return out;
  }

  // Compare records per beam and kind in order, then the back-end counters
  void compare(const std::function<uint32_t(const mfrb::be::Cutout&)>& status = nullptr) {
    poll();
    const uint32_t channels = h_.model.sizes().num_channels;
    size_t counted[5] = {0, 0, 0, 0, 0};
    for (uint32_t beam = 0; beam < beams_; beam++) {
      std::vector<mfrb::Record> want[5];
      for (size_t i = 0; i < chain.candidates(beam); i++) {
        want[mfrb::Record::kCandidate].push_back(chain.candidate(beam, i));
      }
      for (size_t i = 0; i < chain.triggers(beam); i++) {
        want[mfrb::Record::kTrigger].push_back(chain.trigger(beam, i));
      }
      for (const mfrb::be::Cutout& cut : chain.backend().cutouts()) {
        if (cut.beam != beam) continue;
        want[mfrb::Record::kCutout].push_back(
            mfrb::completion_record(cut, status ? status(cut) : 0, channels));
      }
      for (uint8_t kind :
           {mfrb::Record::kCandidate, mfrb::Record::kTrigger, mfrb::Record::kCutout}) {
        std::vector<const mfrb::Record*> got = records(kind, beam);
        counted[kind] += got.size();
        h_.check(got.size() == want[kind].size(), "beam %u: %zu records of kind %u, model %zu",
                 beam, got.size(), kind, want[kind].size());
        size_t shared = std::min(got.size(), want[kind].size());
        for (size_t i = 0; i < shared; i++) {
          if (got[i]->words == want[kind][i].words) continue;
          h_.check(false, "beam %u kind %u record %zu: %s, model %s", beam, kind, i,
                   got[i]->text().c_str(), want[kind][i].text().c_str());
          break;
        }
      }
    }

    // Compare back-end counters
    const mfrb::be::Counts& counts = chain.backend().counts();
    struct Expected {
      uint32_t addr;
      const char* name;
      uint64_t value;
    };
    const Expected expected[] = {
        {MFRB_CNT_CANDIDATES, "CNT_CANDIDATES", counted[mfrb::Record::kCandidate]},
        {MFRB_CNT_TRIGGERS, "CNT_TRIGGERS", counted[mfrb::Record::kTrigger]},
        {MFRB_CNT_CAND_DROP_RATE, "CNT_CAND_DROP_RATE", counts.cand_drop_rate},
        {MFRB_CNT_CAND_DROP_FULL, "CNT_CAND_DROP_FULL", 0},
        {MFRB_CNT_TRIG_DROP_RATE, "CNT_TRIG_DROP_RATE", counts.trig_drop_rate},
        {MFRB_CNT_TRIG_DROP_FULL, "CNT_TRIG_DROP_FULL", 0},
        {MFRB_CNT_CLUSTER_EVICT, "CNT_CLUSTER_EVICT", counts.evict},
        {MFRB_CNT_LATE_DROP, "CNT_LATE_DROP", counts.late_drop},
        {MFRB_CNT_CUTOUT_REFUSED, "CNT_CUTOUT_REFUSED", counts.refused_time + counts.refused_slot},
        {MFRB_CNT_BLOCKS, "CNT_BLOCKS", chain.blocks().size()},
    };
    for (const Expected& e : expected) {
      uint32_t value = h_.read(e.addr);
      h_.check(value == e.value, "%s reads %u, model %llu", e.name, value,
               (unsigned long long)e.value);
    }
    h_.progress("compared %zu candidates, %zu triggers and %zu completions with the model; "
                "%zu blocks, %llu detections, %llu evictions, %llu late drops",
                counted[mfrb::Record::kCandidate], counted[mfrb::Record::kTrigger],
                counted[mfrb::Record::kCutout], chain.blocks().size(),
                (unsigned long long)counts.detections, (unsigned long long)counts.evict,
                (unsigned long long)counts.late_drop);
  }

  uint64_t next() const { return next_; }

 private:
  TopHarness& h_;
  uint32_t beams_;
  uint64_t next_;
  bool model_error_reported_ = false;
};

// Event bit set and nothing left to raise it again: other bits cleared, enable off and on, W1C
void check_event_clear(TopHarness& h, IrqWatch& watch, uint32_t bit, const char* name) {
  if (!watch.high()) {
    h.check(false, "%s did not raise irq", name);
    h.write(MFRB_IRQ_ENABLE, 0);
    watch.expect_low();
    return;
  }
  uint32_t events = h.read(MFRB_EVENT);
  h.check(events & bit, "EVENT 0x%08x lacks %s", events, name);

  // Clear every other bit and write 0 to this one, with irq held high
  h.write(MFRB_EVENT, kEventBits & ~bit);
  h.run(4);
  events = h.read(MFRB_EVENT);
  h.check(events == bit, "EVENT 0x%08x after clearing every bit but %s", events, name);

  // Take the enable away and give it back while the bit stays set
  h.write(MFRB_IRQ_ENABLE, 0);
  watch.expect_fall(h.cycle());
  h.run(4);
  h.write(MFRB_IRQ_ENABLE, bit);
  watch.expect_rise(h.cycle());
  h.run(4);

  // Write one to clear
  h.write(MFRB_EVENT, bit);
  watch.expect_fall(h.cycle());
  h.run(4);
  events = h.read(MFRB_EVENT);
  h.check(events == 0, "EVENT 0x%08x after the write of %s", events, name);
  h.write(MFRB_IRQ_ENABLE, 0);
  watch.expect_low();
  h.progress("%s raised irq at edge %llu, held it through the enable and cleared on its W1C write",
             name, (unsigned long long)watch.rose());
}

// Reads held while the rings run on, until pass 1 overwrites samples its reader still needs
void test_ring_overrun(TopHarness& h) {
  IrqWatch watch(h);
  h.watchdog_cycles = std::max<uint64_t>(h.watchdog_cycles, 8000000);
  ChainFeed feed(h, 1024);
  feed.configure({});
  const mfrb::Sizes& sizes = h.model.sizes();
  const uint32_t overlap = feed.chain.fdmt_tables().input_overlap();

  // Hold at a sample where a block of every pass starts. The reader zeros what was
  // overwritten, so the spectra around it are flagged and the rings hold zeros there anyway.
  const uint64_t hold_at = 1536;
  const uint64_t overwritten = 12;
  feed.flag_from = hold_at - 16;
  feed.flag_to = hold_at + 2 * (overlap + overwritten) + 32;
  feed.sky.add(1, 1300, 4, 30.0, 40.0);
  h.progress("warm-up to sample %llu with a pulse in beam 1", (unsigned long long)hold_at);
  feed.periods(hold_at - feed.next());
  feed.settle();

  // Hold reads with every reader waiting at the block of the hold sample
  h.write(MFRB_IRQ_ENABLE, MFRB_EVT_RING_OVERRUN);
  watch.allow_rise();
  h.check(h.read(MFRB_CNT_RING_OVERRUN) == 0, "CNT_RING_OVERRUN set before the reads were held");
  h.mem.hold_reads = true;
  feed.pace = 100;
  uint64_t stop_at = hold_at + 2 * (sizes.ring_depth(1) - overlap + overwritten);
  h.progress("reads held, spectra sent up to sample %llu", (unsigned long long)stop_at);
  feed.periods(stop_at - feed.next());
  feed.wait_status(MFRB_STATUS_FRONT_END_IDLE, 400000, "an idle front end");

  // Count each write that moves valid_from past the oldest sample a reader needs
  uint64_t expected = 0;
  for (uint32_t beam = 0; beam < sizes.num_beams; beam++) {
    for (unsigned pass = 0; pass < mfrb::kNumPasses; pass++) {
      uint64_t next = h.model.frontend().rings().track(beam, pass).next;
      uint64_t oldest = (hold_at >> pass) - overlap;
      uint64_t depth = sizes.ring_depth(pass);
      if (next > oldest + depth) expected += next - oldest - depth;
    }
  }
  uint32_t overruns = h.read(MFRB_CNT_RING_OVERRUN);
  h.progress("CNT_RING_OVERRUN %u with reads held, expected %llu", overruns,
             (unsigned long long)expected);
  h.check(expected == overwritten * sizes.num_beams,
          "set-up: the ring positions give %llu overruns, the case aims at %llu",
          (unsigned long long)expected, (unsigned long long)(overwritten * sizes.num_beams));
  h.check(overruns == expected, "CNT_RING_OVERRUN %u, expected %llu", overruns,
          (unsigned long long)expected);
  h.check(watch.high(), "RING_OVERRUN did not raise irq while the reads were held");

  // Release reads and let the search catch up, with the count unchanged
  h.mem.hold_reads = false;
  h.progress("reads released");
  feed.settle();
  overruns = h.read(MFRB_CNT_RING_OVERRUN);
  h.check(overruns == expected, "CNT_RING_OVERRUN %u after the search caught up, expected %llu",
          overruns, (unsigned long long)expected);
  check_event_clear(h, watch, MFRB_EVT_RING_OVERRUN, "RING_OVERRUN");

  // Clear the counter, because the front-end model has no overruns for the end checks
  h.write(MFRB_CNT_RING_OVERRUN, 0);
  h.expect_reg(MFRB_CNT_RING_OVERRUN, 0, 0xFFFFFFFF, "CNT_RING_OVERRUN after its clear");

  // Search on with a pulse and compare every record
  feed.pace = 300;
  feed.sky.add(2, feed.next() + 120, 4, 30.0, 40.0);
  feed.periods(300);
  feed.settle();
  feed.compare();
}

// Bright pulses at several sweeps with no DM or width link, so one block opens more
// clusters in a beam than its table holds. Each eviction sets the floor, and detections
// below it, later in the block or from a lagging pass, are dropped.
void evict_case(TopHarness& h, uint32_t pass_enable, uint32_t bit, const char* name) {
  IrqWatch watch(h);
  ChainFeed feed(h, 1024);
  // Candidates up to 1,024 a window, so that every evicted cluster passes the rate limit
  feed.configure({{MFRB_SH_CLUS_LINK, 0x00000010},
                  {MFRB_SH_PASS_EN, pass_enable},
                  {MFRB_SH_RATE, 0x00080400}});
  h.write(MFRB_IRQ_ENABLE, bit);
  watch.allow_rise();
  h.progress("warm-up of 200 periods, passes 0x%x", pass_enable);
  feed.periods(200);

  uint64_t arrival = feed.next() + 150;
  for (double sweep : {6.0, 20.0, 45.0, 80.0, 115.0}) feed.sky.add(1, arrival, 4, sweep, 45.0);
  h.progress("five pulses in beam 1 at sample %llu", (unsigned long long)arrival);
  feed.periods(600);
  feed.settle();

  const mfrb::be::Counts& counts = feed.chain.backend().counts();
  h.progress("model: %llu evictions, %llu late drops", (unsigned long long)counts.evict,
             (unsigned long long)counts.late_drop);
  h.check(counts.evict > 0 && counts.late_drop > 0,
          "set-up: the model has %llu evictions and %llu late drops in this case",
          (unsigned long long)counts.evict, (unsigned long long)counts.late_drop);
  check_event_clear(h, watch, bit, name);
  feed.compare();

  // Count candidates flagged as evicted
  size_t evicted = 0;
  for (const Taken& t : feed.taken) {
    if (t.record.kind() == mfrb::Record::kCandidate) evicted += (t.record.words[1] >> 8) & 1;
  }
  h.progress("%zu candidates flagged as evicted", evicted);
  h.check(counts.cand_drop_rate == 0 && evicted == counts.evict,
          "%zu candidates flagged as evicted, %llu evictions, %llu candidates over the rate",
          evicted, (unsigned long long)counts.evict, (unsigned long long)counts.cand_drop_rate);
}

void test_cluster_evict(TopHarness& h) {
  evict_case(h, 0x1, MFRB_EVT_CLUSTER_EVICT, "CLUSTER_EVICT");
}

void test_late_drop(TopHarness& h) { evict_case(h, 0x7, MFRB_EVT_LATE_DROP, "LATE_DROP"); }

// Input stopped while a cut-out span still reaches beyond the durable samples
void test_cutout_timeout(TopHarness& h) {
  IrqWatch watch(h);
  ChainFeed feed(h, 1024);
  const uint32_t channels = h.model.sizes().num_channels;

  // A short time link raises the trigger at the first block end past its peak
  feed.configure({{MFRB_SH_CLUS_LINK, 0x30100004}});
  const uint64_t last = 1535;
  feed.sky.add(0, last - 40, 4, 20.0, 45.0);
  h.write(MFRB_IRQ_ENABLE, MFRB_EVT_CUTOUT_TIMEOUT);
  watch.allow_rise();
  h.progress("pulse in beam 0 at sample %llu, input stops after sample %llu",
             (unsigned long long)(last - 40), (unsigned long long)last);
  feed.periods(last + 1 - feed.next());
  feed.wait_status(MFRB_STATUS_FRONT_END_IDLE, 400000, "an idle front end");
  feed.poll();

  // Expect a timeout for every span that reaches past the last sample sent
  const uint64_t durable = last + 1;
  auto status = [&](const mfrb::be::Cutout& cut) {
    return cut.span_start + cut.span_len > durable ? uint32_t(mfrb::be::kCutTimedOut)
                                                   : uint32_t(mfrb::be::kCutComplete);
  };
  size_t timeouts = 0;
  for (const mfrb::be::Cutout& cut : feed.chain.backend().cutouts()) timeouts += status(cut) != 0;
  size_t admitted = feed.chain.backend().cutouts().size();
  h.progress("model: %zu cut-outs admitted, %zu reach past sample %llu", admitted, timeouts,
             (unsigned long long)last);
  h.check(timeouts > 0, "set-up: no admitted span reaches past the last sample");

  // Wait for every completion, each timeout taking the full wait limit
  auto completions = [&]() {
    size_t count = 0;
    for (const Taken& t : feed.taken) count += t.record.kind() == mfrb::Record::kCutout;
    return count;
  };
  uint64_t limit = h.cycle() + (admitted + 1) * 40000;
  while (completions() < admitted && h.cycle() < limit) feed.step(500);
  h.check(completions() == admitted, "%zu completions of %zu admitted cut-outs", completions(),
          admitted);
  feed.settle();

  // Measure each trigger to its completion
  for (const Taken& done : feed.taken) {
    if (done.record.kind() != mfrb::Record::kCutout) continue;
    uint32_t state = completion_status(done.record);
    const Taken* raised = nullptr;
    for (const Taken& t : feed.taken) {
      if (t.record.kind() == mfrb::Record::kTrigger && t.record.beam() == done.record.beam() &&
          t.record.seq() == done.record.seq()) {
        raised = &t;
      }
    }
    uint64_t wait = raised ? done.cycle - raised->cycle : 0;
    h.progress("completion beam %u peak %llu status %u, %llu cycles after its trigger record",
               done.record.beam(), (unsigned long long)done.record.seq(), state,
               (unsigned long long)wait);
    if (state == mfrb::be::kCutTimedOut) {
      h.check(raised && wait >= (1u << 14) - 64,
              "timed-out cut-out completed %llu cycles after its trigger, the wait is 16,384",
              (unsigned long long)wait);
    }
  }

  // Check slot bytes, durable samples from the history ring and zeros after them
  uint64_t base = uint64_t(h.read(MFRB_CUTOUT_BASE)) << MFRB_PAGE_SHIFT;
  uint64_t wrong = 0;
  uint64_t bytes = 0;
  for (const mfrb::be::Cutout& cut : feed.chain.backend().cutouts()) {
    uint64_t slot = base + uint64_t(cut.slot) * kChainSlotPages * 4096;
    for (uint32_t k = 0; k < cut.samples; k++) {
      uint64_t sample = cut.span_start + k;
      for (uint32_t c = 0; c < channels; c++) {
        uint8_t want = sample < durable ? uint8_t(feed.chain.history(cut.beam, sample, c)) : 0;
        uint8_t have = h.mem.peek(slot + uint64_t(k) * channels + c);
        bytes++;
        if (have != want && wrong++ < 4) {
          h.check(false, "slot %u sample %llu channel %u: 0x%02x, expected 0x%02x", cut.slot,
                  (unsigned long long)sample, c, have, want);
        }
      }
    }
  }
  h.check(wrong == 0, "%llu of %llu cut-out bytes differ", (unsigned long long)wrong,
          (unsigned long long)bytes);
  h.progress("compared %llu cut-out bytes", (unsigned long long)bytes);

  h.expect_reg(MFRB_CNT_CUTOUT_TIMEOUT, uint32_t(timeouts), 0xFFFFFFFF, "CNT_CUTOUT_TIMEOUT");
  h.expect_reg(MFRB_CNT_CUTOUT_DONE, uint32_t(admitted - timeouts), 0xFFFFFFFF, "CNT_CUTOUT_DONE");
  h.expect_reg(MFRB_CNT_CUTOUT_INCOMPLETE, 0, 0xFFFFFFFF, "CNT_CUTOUT_INCOMPLETE");
  check_event_clear(h, watch, MFRB_EVT_CUTOUT_TIMEOUT, "CUTOUT_TIMEOUT");
  feed.compare(status);
}

// COMMIT_STATUS read after every commit and search reset, against the model
void expect_commit_status(TopHarness& h, const char* when) {
  uint32_t status = h.read(MFRB_COMMIT_STATUS);
  uint32_t want = h.model.commit_status();
  uint32_t mask = MFRB_COMMIT_STATUS_REFUSED | MFRB_COMMIT_STATUS_PENDING | (3u << 4) | (0xFu << 8);
  if (want & MFRB_COMMIT_STATUS_REFUSED) mask |= 3u << 1;
  h.check((status & mask) == (want & mask), "COMMIT_STATUS 0x%03x %s, model 0x%03x (bits 0x%03x)",
          status & mask, when, want & mask, mask);
  h.progress("COMMIT_STATUS 0x%03x %s", status, when);
}

// A search reset returns COMMIT_STATUS to its reset value, as loading bank 0 from the
// shadow set is a commit into bank 0, and keeps the refusal in the event and counter
void test_commit_status_reset(TopHarness& h) {
  Feed feed(h, 5000);
  feed.periods(8);
  h.wait_front_end_idle();
  uint64_t newest = h.model.ingest().newest();

  // Refused commit last, then a search reset
  mfrb::CommitDecision taken = h.commit(newest + 100);
  h.check(!taken.refused, "commit ahead of the stream refused");
  mfrb::CommitDecision late = h.commit(newest - 4);
  h.check(late.refused && late.reason == 1, "commit behind the stream not refused for reason 1");
  expect_commit_status(h, "after a refused commit");
  h.search_reset();
  expect_commit_status(h, "after the search reset");
  h.expect_reg(MFRB_COMMIT_STATUS, 0x100, 0xFFFFFFFF, "COMMIT_STATUS after the search reset");
  h.expect_reg(MFRB_BANK_EFF_LO(0), 0, 0xFFFFFFFF, "BANK_EFF_LO[0] after the search reset");
  h.expect_reg(MFRB_BANK_EFF_HI(0), 0, 0xFFFFFFFF, "BANK_EFF_HI[0] after the search reset");
  h.expect_reg(MFRB_CNT_COMMIT_REFUSED, 1, 0xFFFFFFFF, "CNT_COMMIT_REFUSED after the search reset");
  h.expect_reg(MFRB_EVENT, MFRB_EVT_COMMIT_REFUSED, MFRB_EVT_COMMIT_REFUSED,
               "EVENT after the search reset");

  // Accepted commits into banks other than 0, then a search reset
  Feed again(h, 20000);
  again.periods(8);
  h.wait_front_end_idle();
  newest = h.model.ingest().newest();
  h.commit(newest + 60);
  mfrb::CommitDecision second = h.commit(newest + 90);
  h.check(!second.refused, "second commit ahead of the stream refused");
  expect_commit_status(h, "after two accepted commits");
  h.search_reset();
  expect_commit_status(h, "after the second search reset");
  h.expect_reg(MFRB_COMMIT_STATUS, 0x100, 0xFFFFFFFF, "COMMIT_STATUS after the second search reset");

  // Commits after the reset start from bank 0 alone
  Feed third(h, 40000);
  third.periods(8);
  h.wait_front_end_idle();
  h.commit(h.model.ingest().newest() + 50);
  expect_commit_status(h, "after a commit that followed the reset");
  third.periods(40);
}

// Flagged spectra set FLAGGED and raise irq like every other kind of missing sample
void test_flagged_event(TopHarness& h) {
  constexpr uint32_t kEvtFlagged = 1u << 14;
  IrqWatch watch(h);
  quiet_stream(h);
  Feed feed(h, 3000);
  feed.periods(6);
  h.wait_front_end_idle();

  // The enable bit exists
  h.write(MFRB_IRQ_ENABLE, kEvtFlagged);
  h.expect_reg(MFRB_IRQ_ENABLE, kEvtFlagged, 0xFFFFFFFF, "IRQ_ENABLE with FLAGGED written");
  h.write(MFRB_IRQ_ENABLE, 0);
  h.expect_reg(MFRB_EVENT, 0, kEvtFlagged, "EVENT before any flagged spectrum");

  // Three flagged spectra of beam 1 among good ones
  for (int k = 0; k < 3; k++) {
    uint64_t seq = feed.next(1);
    h.send(h.beamformer.spectrum_packet(1, seq, Rfi::kNone, MFRB_UFLAG_BAD));
    feed.next(1) = seq_add(seq, 1);
    feed.periods(2);
  }
  h.wait_front_end_idle();
  uint32_t flagged = h.read(MFRB_CNT_FLAGGED);
  h.check(flagged == h.model.counter(MFRB_CNT_FLAGGED) && flagged == 3,
          "CNT_FLAGGED %u, model %u, 3 sent", flagged, h.model.counter(MFRB_CNT_FLAGGED));
  uint32_t events = h.read(MFRB_EVENT);
  h.check((events & kEvtFlagged) == (h.model.all_events() & kEvtFlagged),
          "EVENT 0x%08x after flagged spectra, model 0x%08x", events, h.model.all_events());
  h.progress("EVENT 0x%08x after three flagged spectra, CNT_FLAGGED %u", events, flagged);

  // Clear by W1C, then raise irq from a fresh flagged spectrum
  h.write(MFRB_EVENT, kEvtFlagged);
  h.expect_reg(MFRB_EVENT, 0, kEvtFlagged, "EVENT after FLAGGED was cleared");
  h.write(MFRB_EVENT, kEventBits | kEvtFlagged);
  h.write(MFRB_IRQ_ENABLE, kEvtFlagged);
  watch.allow_rise();
  uint64_t seq = feed.next(2);
  h.send(h.beamformer.spectrum_packet(2, seq, Rfi::kNone, MFRB_UFLAG_BAD));
  feed.next(2) = seq_add(seq, 1);
  feed.periods(2);
  h.wait_front_end_idle();
  h.check(watch.high(), "a flagged spectrum with FLAGGED enabled did not raise irq");
  if (watch.high()) {
    h.write(MFRB_EVENT, kEvtFlagged);
    watch.expect_fall(h.cycle());
    h.run(4);
  }
  h.write(MFRB_IRQ_ENABLE, 0);
  watch.expect_low();
  h.write(MFRB_EVENT, kEventBits | kEvtFlagged);
  feed.periods(10);
}
}  // namespace

const std::vector<TestEntry>& regs_test_list() {
  static const std::vector<TestEntry> tests = {
      {"regs_map", "register reset values, write masks, strobes and holes", test_map},
      {"regs_counters", "front-end counters by their events, clears and the clearing cycle",
       test_counters},
      {"regs_irq", "event bits and irq cycle by cycle", test_irq},
      {"regs_hard_reset", "hard reset with bursts open, access in the first cycle after",
       test_hard_reset},
      {"regs_search_reset", "search reset with bursts open, intake in the first cycle after",
       test_search_reset},
      {"regs_search_events", "back-end event bits, one cut-out slot, release and an epoch change",
       test_search_events},
      {"regs_cutout_bandwidth", "cut-out copy share of the memory port during a gap fill",
       test_cutout_bandwidth},
      {"regs_search_reset_fe", "search reset with only the front end busy, intake in the first cycle after",
       test_search_reset_fe},
      {"regs_ring_overrun", "reads held until pass 1 overwrites samples its reader needs",
       test_ring_overrun},
      {"regs_cluster_evict", "more open clusters in one beam than its table holds, pass 0 alone",
       test_cluster_evict},
      {"regs_late_drop", "detections below the floor that evictions leave, all passes",
       test_late_drop},
      {"regs_cutout_timeout", "input stopped before a cut-out span is durable",
       test_cutout_timeout},
      {"regs_commit_status_reset", "COMMIT_STATUS back to its reset value after a search reset",
       test_commit_status_reset},
      {"regs_flagged_event", "flagged spectra set FLAGGED and raise irq", test_flagged_event},
  };
  return tests;
}
