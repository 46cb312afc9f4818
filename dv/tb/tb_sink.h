// Output record sink with random back-pressure

#ifndef MFRB_TB_SINK_H
#define MFRB_TB_SINK_H

#include <cstdint>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "mfrb_model_types.h"

class RecordSink {
 public:
  explicit RecordSink(uint64_t seed) : rng_(seed) {}

  uint32_t ready_percent = 70;

  bool drive();
  // Returns a message when the stream broke a rule at this edge
  std::string edge(bool tvalid, bool tready, uint64_t tdata, bool tlast);

  void abort_record() {
    partial_.words.clear();
    shown_ = false;
  }
  std::deque<mfrb::Record>& received(uint8_t kind) { return received_[kind & 7]; }
  uint64_t words() const { return words_; }
  bool mid_record() const { return !partial_.words.empty(); }
  const mfrb::Record& partial() const { return partial_; }
  // Records taken so far, and the kind of the last one
  uint64_t records() const { return records_; }
  uint8_t last_kind() const { return last_kind_; }

  void checkpoint(StateFile& file) {
    transfer_all(file, ready_percent, rng_, partial_);
    for (std::deque<mfrb::Record>& queue : received_) transfer(file, queue);
    transfer_all(file, shown_, shown_data_, shown_last_, words_, records_, last_kind_);
  }

 private:
  std::mt19937_64 rng_;
  mfrb::Record partial_;
  std::deque<mfrb::Record> received_[8];
  bool shown_ = false;
  uint64_t shown_data_ = 0;
  bool shown_last_ = false;
  uint64_t words_ = 0;
  uint64_t records_ = 0;
  uint8_t last_kind_ = 0;
};

#endif
