// Output record sink with random back-pressure

#include "tb_sink.h"

#include <cstdio>

bool RecordSink::drive() {
  return std::uniform_int_distribution<uint32_t>(0, 99)(rng_) < ready_percent;
}

std::string RecordSink::edge(bool tvalid, bool tready, uint64_t tdata, bool tlast) {
  std::string error;

  // A word once shown must stay until it is taken
  if (shown_ && (!tvalid || tdata != shown_data_ || tlast != shown_last_)) {
    char buf[120];
    std::snprintf(buf, sizeof buf, "m_axis word %016llx changed or dropped before it was taken",
                  (unsigned long long)shown_data_);
    error = buf;
  }
  shown_ = tvalid && !tready;
  shown_data_ = tdata;
  shown_last_ = tlast;
  if (!tvalid || !tready) return error;

  words_++;
  partial_.words.push_back(tdata);
  if (tlast) {
    received_[partial_.kind() & 7].push_back(partial_);
    records_++;
    last_kind_ = partial_.kind();
    partial_.words.clear();
  }
  return error;
}
