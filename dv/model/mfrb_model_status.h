// Model counters and events

#ifndef MFRB_MODEL_STATUS_H
#define MFRB_MODEL_STATUS_H

#include <array>
#include <cstdint>

#include "mfrb_model_regs.h"

namespace mfrb {

class StatusBlock {
 public:
  void reset() {
    counters_.fill(0);
    events_ = 0;
  }

  void count(uint32_t offset, uint64_t amount = 1) {
    uint64_t& value = counters_[index(offset)];
    value = (value + amount > 0xFFFFFFFFull) ? 0xFFFFFFFFull : value + amount;
  }

  void raise(uint32_t bits) { events_ |= bits; }
  void clear_events(uint32_t bits) { events_ &= ~bits; }
  void clear_counter(uint32_t offset) { counters_[index(offset)] = 0; }

  uint32_t counter(uint32_t offset) const {
    return static_cast<uint32_t>(counters_[index(offset)]);
  }
  uint32_t events() const { return events_; }

  static bool holds(uint32_t offset) {
    return offset >= reg::kCounterFirst && offset <= reg::kCounterLast && (offset & 3) == 0;
  }

 private:
  static uint32_t index(uint32_t offset) { return (offset - reg::kCounterFirst) / 4; }

  std::array<uint64_t, cnt::kCount> counters_{};
  uint32_t events_ = 0;
};

}  // namespace mfrb

#endif
