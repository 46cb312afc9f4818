// Front-end model: RFI, normalization, decimators and input rings

#include "mfrb_model_frontend.h"

namespace mfrb {

// Normalization arithmetic

uint32_t reciprocal(uint32_t mantissa) { return (65536 + mantissa / 2) / mantissa; }

int8_t normalize(int64_t deviation, uint32_t scale, uint32_t gain) {
  unsigned lead = 31 - unsigned(__builtin_clz(scale));
  uint32_t mantissa = lead >= 7 ? (scale >> (lead - 7)) : (scale << (7 - lead));
  int64_t product = deviation * int64_t(reciprocal(mantissa)) * int64_t(gain);
  return sat8(asr(product + (int64_t(1) << (16 + lead)), 17 + lead));
}

// Arithmetic shift with half added first, so a statistic settles without bias
int64_t rounded_shift(int64_t value, unsigned shift) {
  if (shift == 0) return value;
  return asr(value + (int64_t(1) << (shift - 1)), shift);
}

int8_t decimate(int8_t a, int8_t b) {
  return sat8(asr(181 * (int64_t(a) + int64_t(b)) + 128, 8));
}

// Channel statistics

RfiModel::RfiModel(const Sizes& sizes) : sizes_(sizes) { reset(); }

void RfiModel::reset() {
  beams_.assign(sizes_.num_beams, RfiBeam{});
  for (RfiBeam& beam : beams_) {
    beam.mean.assign(sizes_.num_channels, 0);
    beam.scale.assign(sizes_.num_channels, 1);
  }
}

std::vector<int8_t> RfiModel::spectrum(uint32_t beam, const uint8_t* data, const ConfigSet& set,
                                       uint32_t seed, std::vector<int8_t>* without_zero_dm) {
  const uint32_t channels = sizes_.num_channels;
  RfiBeam& stats = beams_[beam];

  // Seed a beam without valid statistics
  if (!stats.valid) {
    uint32_t seed_scale = seed >> 16;
    stats.mean.assign(channels, seed & 0xFFFF);
    stats.scale.assign(channels, seed_scale == 0 ? 1 : seed_scale);
    stats.valid = true;
  }

  // Mask at or below the rounding term of the scale update, because a constant channel
  // stops decaying there instead of at 1
  const unsigned scale_shift = set.scale_shift();
  const int64_t scale_floor = scale_shift == 0 ? 0 : int64_t(1) << (scale_shift - 1);

  std::vector<int64_t> clipped(channels);
  std::vector<uint32_t> used_scale(channels);
  std::vector<bool> masked(channels);
  int64_t sum = 0;

  // First pass: deviation, mask, clip and update
  for (uint32_t c = 0; c < channels; c++) {
    int64_t mean = stats.mean[c];
    int64_t scale = stats.scale[c];
    used_scale[c] = uint32_t(scale);

    int64_t dev = 256 * int64_t(data[c]) - mean;
    bool mask = set.masked(c) ||
                (set.automask_en() && (scale < int64_t(set.scale_min()) || scale <= scale_floor ||
                                       scale > int64_t(set.scale_max())));
    int64_t dc = dev;
    if (set.clip_en()) {
      int64_t limit = (int64_t(set.clip_k()) * scale) >> 4;
      dc = clamp64(dev, -limit, limit);
    }
    if (mask) {
      dc = 0;
    } else {
      int64_t magnitude = dc < 0 ? -dc : dc;
      int64_t mean_step = rounded_shift(dc, set.mean_shift());
      int64_t scale_step = rounded_shift(magnitude - scale, set.scale_shift());
      stats.mean[c] = uint32_t(clamp64(mean + mean_step, 0, 65535));
      stats.scale[c] = uint32_t(clamp64(scale + scale_step, 1, 65535));
    }
    clipped[c] = dc;
    masked[c] = mask;
    sum += dc;
  }

  // Second pass: zero-DM subtraction and normalization
  int64_t zero_dm = asr(sum, sizes_.channel_shift());
  std::vector<int8_t> out(channels);
  for (uint32_t c = 0; c < channels; c++) {
    int64_t e = masked[c] ? 0 : (set.zdm_en() ? clipped[c] - zero_dm : clipped[c]);
    out[c] = normalize(e, used_scale[c], set.gain());
  }

  // Normalize without zero-DM for a caller that compares the two
  if (without_zero_dm) {
    without_zero_dm->resize(channels);
    for (uint32_t c = 0; c < channels; c++) {
      (*without_zero_dm)[c] = masked[c] ? 0 : normalize(clipped[c], used_scale[c], set.gain());
    }
  }
  return out;
}

// Input rings

RingImage::RingImage(const Sizes& sizes) : sizes_(sizes) { reset(); }

void RingImage::reset() {
  tracks_.assign(size_t(sizes_.num_beams) * kNumPasses, RingTrack{});
  gaps_.assign(sizes_.num_beams, {});
}

void RingImage::mark_gap(uint32_t beam, uint64_t first, uint64_t count) {
  std::vector<GapSpan>& list = gaps_[beam];
  uint64_t end = seq_add(first, count);
  if (!list.empty() && list.back().end == first) {
    list.back().end = end;
  } else {
    list.push_back({first, end});
  }

  // Forget spans that no block can reach any more
  const int64_t keep = int64_t(1) << 16;
  while (!list.empty() && seq_diff(end, list.front().end) > keep) list.erase(list.begin());
}

void RingImage::start(uint32_t beam, uint64_t seq) {
  // Missing samples belong to the epoch that inserted them
  gaps_[beam].clear();
  for (unsigned pass = 0; pass < kNumPasses; pass++) {
    RingTrack& t = tracks_[beam * kNumPasses + pass];
    if (t.bytes.empty()) {
      t.bytes.assign(size_t(sizes_.ring_depth(pass)) * sizes_.num_channels, 0);
    }
    t.started = true;
    t.epoch = seq >> pass;
    t.next = t.epoch;
  }
}

void RingImage::write(uint32_t beam, unsigned pass, uint64_t index, const int8_t* samples) {
  RingTrack& t = tracks_[beam * kNumPasses + pass];
  if (!t.started || index != t.next) order_errors_++;
  uint64_t slot = index & (sizes_.ring_depth(pass) - 1);
  for (uint32_t c = 0; c < sizes_.num_channels; c++) {
    t.bytes[slot * sizes_.num_channels + c] = samples[c];
  }
  t.next = pass_add(index, 1, pass);
}

uint64_t RingImage::valid_from(uint32_t beam, unsigned pass) const {
  const RingTrack& t = track(beam, pass);
  int64_t depth = sizes_.ring_depth(pass);
  if (pass_diff(t.next, t.epoch, pass) >= depth) return pass_add(t.next, -depth, pass);
  return t.epoch;
}

int8_t RingImage::sample(uint32_t beam, unsigned pass, uint64_t index, uint32_t channel) const {
  const RingTrack& t = track(beam, pass);
  uint64_t slot = index & (sizes_.ring_depth(pass) - 1);
  return t.bytes[slot * sizes_.num_channels + channel];
}

// Decimators

DecimModel::DecimModel(const Sizes& sizes, RingImage& rings) : sizes_(sizes), rings_(rings) {
  reset();
}

void DecimModel::reset() { pending_.assign(size_t(sizes_.num_beams) * 2, Pending{}); }

void DecimModel::restart(uint32_t beam) {
  pending_[beam * 2] = Pending{};
  pending_[beam * 2 + 1] = Pending{};
}

void DecimModel::sample(uint32_t beam, uint64_t seq, const int8_t* samples) {
  feed(beam, 1, seq, samples);
}

void DecimModel::feed(uint32_t beam, unsigned pass, uint64_t index, const int8_t* samples) {
  Pending& pending = pending_[beam * 2 + (pass - 1)];
  uint64_t out_index = index >> 1;

  // Hold the first input of a pair
  if ((index & 1) == 0) {
    pending.valid = true;
    pending.index = out_index;
    pending.samples.assign(samples, samples + sizes_.num_channels);
    return;
  }

  // Combine; an absent first input counts as zero
  bool have_first = pending.valid && pending.index == out_index;
  std::vector<int8_t> out(sizes_.num_channels);
  for (uint32_t c = 0; c < sizes_.num_channels; c++) {
    out[c] = decimate(have_first ? pending.samples[c] : 0, samples[c]);
  }
  pending.valid = false;
  rings_.write(beam, pass, out_index, out.data());
  if (pass == 1) feed(beam, 2, out_index, out.data());
}

// Front-end chain

FrontEndModel::FrontEndModel(const Sizes& sizes)
    : sizes_(sizes), rfi_(sizes), rings_(sizes), decim_(sizes, rings_), inj_(sizes),
      zeros_(sizes.num_channels, 0) {}

void FrontEndModel::reset() {
  rfi_.reset();
  rings_.reset();
  decim_.reset();
}

void FrontEndModel::missing_sample(uint32_t beam, uint64_t seq) {
  rings_.mark_gap(beam, seq, 1);
  rings_.write(beam, 0, seq, zeros_.data());
  decim_.sample(beam, seq, zeros_.data());
  missing_++;
}

void FrontEndModel::item(const FeItem& item, const BankTable& banks, uint32_t rfi_seed) {
  switch (item.kind) {
    case FeItem::kResync:
      rfi_.invalidate(item.beam);
      decim_.restart(item.beam);
      rings_.start(item.beam, item.seq);
      break;

    case FeItem::kGap:
      for (uint32_t i = 0; i < item.count; i++) missing_sample(item.beam, seq_add(item.seq, i));
      break;

    case FeItem::kSpectrum:
      if (item.flags & 1) {
        missing_sample(item.beam, item.seq);
      } else {
        const ConfigSet& set = banks.set_for(item.seq);
        std::vector<int8_t> q = rfi_.spectrum(item.beam, item.data.data(), set, rfi_seed,
                                              zero_dm_tap_ ? &without_zero_dm_ : nullptr);
        if (zero_dm_tap_) zero_dm_tap_(item.beam, item.seq, without_zero_dm_);

        // Injected pulses join after normalization, ahead of every ring
        std::vector<int8_t> before = tap_ ? q : std::vector<int8_t>();
        inj_.apply(item.beam, item.seq, set, q);
        if (tap_) tap_(item.beam, item.seq, before, q);
        rings_.write(item.beam, 0, item.seq, q.data());
        decim_.sample(item.beam, item.seq, q.data());
        spectra_++;
      }
      break;
  }
}

}  // namespace mfrb
