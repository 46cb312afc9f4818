// Ingest model

#ifndef MFRB_MODEL_INGEST_H
#define MFRB_MODEL_INGEST_H

#include <cstdint>
#include <functional>
#include <vector>

#include "mfrb_model_status.h"
#include "mfrb_model_types.h"

namespace mfrb {

struct BeamTrack {
  bool started = false;
  uint64_t expected = 0;
  bool held = false;
  uint64_t held_seq = 0;
  uint32_t fill = 0;
  bool lost = false;
};

class IngestModel {
 public:
  using ItemSink = std::function<void(const FeItem&)>;
  using RecordSink = std::function<void(const Record&)>;

  IngestModel(const Sizes& sizes, StatusBlock& status, ItemSink items, RecordSink records);

  void reset();
  void set_lag_limit(uint32_t limit) { lag_limit_ = limit; }
  void beat(const uint8_t* bytes, bool last);

  bool newest_valid() const;
  uint64_t newest() const;
  const BeamTrack& track(uint32_t beam) const { return beams_[beam]; }
  bool any_lost() const;
  bool mid_packet() const { return parse_ != Parse::kHeader; }
  uint64_t packets_accepted() const { return packets_accepted_; }

  void checkpoint(StateFile& file) {
    transfer_all(file, lag_limit_, beams_, parse_, data_beats_, beam_, seq_, flags_, data_,
                 packets_accepted_);
  }

 private:
  enum class Parse { kHeader, kData, kDiscard };

  void header(const uint8_t* bytes, bool last);
  void decide();
  void accept(uint32_t beam, uint64_t seq);
  void lag_fill();
  void emit_gap(uint32_t beam, uint64_t seq, uint32_t count);
  void emit_resync(uint32_t beam, uint64_t seq, uint8_t reason, uint64_t prev);

  Sizes sizes_;
  StatusBlock& status_;
  ItemSink items_;
  RecordSink records_;
  uint32_t lag_limit_ = 256;

  std::vector<BeamTrack> beams_;
  Parse parse_ = Parse::kHeader;
  uint32_t data_beats_ = 0;
  uint32_t beam_ = 0;
  uint64_t seq_ = 0;
  uint16_t flags_ = 0;
  std::vector<uint8_t> data_;
  uint64_t packets_accepted_ = 0;
};

}  // namespace mfrb

#endif
