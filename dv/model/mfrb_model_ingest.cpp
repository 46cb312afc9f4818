// Ingest model

#include "mfrb_model_ingest.h"

#include <algorithm>

namespace mfrb {

IngestModel::IngestModel(const Sizes& sizes, StatusBlock& status, ItemSink items,
                         RecordSink records)
    : sizes_(sizes), status_(status), items_(std::move(items)), records_(std::move(records)) {
  reset();
}

void IngestModel::reset() {
  beams_.assign(sizes_.num_beams, BeamTrack{});
  parse_ = Parse::kHeader;
  data_beats_ = 0;
  data_.clear();
}

bool IngestModel::newest_valid() const {
  return std::any_of(beams_.begin(), beams_.end(), [](const BeamTrack& t) { return t.started; });
}

uint64_t IngestModel::newest() const {
  bool found = false;
  uint64_t best = 0;
  for (const BeamTrack& t : beams_) {
    if (!t.started) continue;
    if (!found || seq_diff(t.expected, best) > 0) best = t.expected;
    found = true;
  }
  return best;
}

bool IngestModel::any_lost() const {
  return std::any_of(beams_.begin(), beams_.end(), [](const BeamTrack& t) { return t.lost; });
}

void IngestModel::beat(const uint8_t* bytes, bool last) {
  switch (parse_) {
    case Parse::kHeader:
      header(bytes, last);
      break;

    case Parse::kData:
      data_.insert(data_.end(), bytes, bytes + kInBytes);
      data_beats_++;
      if (data_beats_ < sizes_.in_beats()) {
        if (last) {
          status_.count(cnt::kLenErr);
          status_.raise(ev::kLenErr);
          parse_ = Parse::kHeader;
        }
      } else if (last) {
        parse_ = Parse::kHeader;
        decide();
      } else {
        status_.count(cnt::kLenErr);
        status_.raise(ev::kLenErr);
        parse_ = Parse::kDiscard;
      }
      break;

    case Parse::kDiscard:
      if (last) parse_ = Parse::kHeader;
      break;
  }
}

void IngestModel::header(const uint8_t* bytes, bool last) {
  uint32_t magic = bytes[0] | (uint32_t(bytes[1]) << 8);
  uint32_t version = bytes[2];
  uint32_t beam = bytes[3];
  uint64_t seq = 0;
  for (int i = 5; i >= 0; i--) seq = (seq << 8) | bytes[4 + i];
  uint16_t flags = uint16_t(bytes[10] | (bytes[11] << 8));
  uint32_t channels = bytes[12] | (uint32_t(bytes[13]) << 8);

  // Run the checks in document order
  uint32_t counter = 0;
  uint32_t event = 0;
  if (last) {
    counter = cnt::kLenErr;
    event = ev::kLenErr;
  } else if (magic != kHdrMagic || version != kHdrVersion) {
    counter = cnt::kHdrErr;
    event = ev::kHdrErr;
  } else if (beam >= sizes_.num_beams) {
    counter = cnt::kBeamErr;
    event = ev::kBeamErr;
  } else if (channels != sizes_.num_channels) {
    counter = cnt::kLenErr;
    event = ev::kLenErr;
  }

  if (counter != 0) {
    status_.count(counter);
    status_.raise(event);
    parse_ = last ? Parse::kHeader : Parse::kDiscard;
    return;
  }

  beam_ = beam;
  seq_ = seq;
  flags_ = flags;
  data_.clear();
  data_beats_ = 0;
  parse_ = Parse::kData;
}

void IngestModel::decide() {
  BeamTrack& t = beams_[beam_];

  // Start a new beam
  if (!t.started) {
    t.started = true;
    emit_resync(beam_, seq_, 0, 0);
    accept(beam_, seq_);
    lag_fill();
    return;
  }

  int64_t d = seq_diff(seq_, t.expected);
  if (d == 0) {
    accept(beam_, seq_);
  } else if (d >= 1 && d <= int64_t(kGapMax)) {
    emit_gap(beam_, t.expected, uint32_t(d));
    status_.count(cnt::kGapSamples, uint64_t(d));
    status_.raise(ev::kGap);
    accept(beam_, seq_);
  } else if (d < 0 && d >= -int64_t(kGapMax)) {
    status_.count(cnt::kDup);
    status_.raise(ev::kDup);
    t.held = false;
    return;
  } else if (t.held && seq_ == seq_add(t.held_seq, 1)) {
    status_.count(cnt::kResync);
    status_.raise(ev::kResync);
    emit_resync(beam_, seq_, 1, t.expected);
    accept(beam_, seq_);
  } else {
    t.held = true;
    t.held_seq = seq_;
    status_.count(cnt::kJump);
    status_.raise(ev::kJump);
    return;
  }
  lag_fill();
}

void IngestModel::accept(uint32_t beam, uint64_t seq) {
  BeamTrack& t = beams_[beam];
  t.expected = seq_add(seq, 1);
  t.fill = 0;
  t.held = false;
  t.lost = false;
  packets_accepted_++;

  FeItem item;
  item.kind = FeItem::kSpectrum;
  item.beam = beam;
  item.seq = seq;
  item.count = 1;
  item.flags = flags_;
  if (flags_ & 1) {
    status_.count(cnt::kFlagged);
    status_.raise(ev::kFlagged);
  } else {
    status_.count(cnt::kSpectra);
    item.data = data_;
  }
  items_(item);
}

void IngestModel::lag_fill() {
  uint64_t newest = this->newest();
  for (uint32_t beam = 0; beam < sizes_.num_beams; beam++) {
    BeamTrack& t = beams_[beam];
    if (!t.started) continue;
    int64_t lag = seq_diff(newest, t.expected);
    if (lag <= int64_t(lag_limit_) || lag > int64_t(lag_limit_ + kGapMax) || t.fill >= kGapMax) {
      continue;
    }
    uint32_t n = uint32_t(std::min<int64_t>(lag - lag_limit_, kGapMax - t.fill));
    emit_gap(beam, t.expected, n);
    t.expected = seq_add(t.expected, n);
    t.fill += n;
    status_.count(cnt::kLagSamples, n);
    status_.raise(ev::kLagFill);
    if (t.fill == kGapMax) {
      t.lost = true;
      status_.count(cnt::kBeamLost);
      status_.raise(ev::kBeamLost);
    }
  }
}

void IngestModel::emit_gap(uint32_t beam, uint64_t seq, uint32_t count) {
  FeItem item;
  item.kind = FeItem::kGap;
  item.beam = beam;
  item.seq = seq;
  item.count = count;
  items_(item);
}

void IngestModel::emit_resync(uint32_t beam, uint64_t seq, uint8_t reason, uint64_t prev) {
  FeItem item;
  item.kind = FeItem::kResync;
  item.beam = beam;
  item.seq = seq;
  items_(item);
  records_(Record::resync(beam, seq, reason, prev));
}

}  // namespace mfrb
