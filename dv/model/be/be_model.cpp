// Back-end transaction-level model

#include "be_model.h"

#include <algorithm>
#include <cmath>

namespace mfrb::be {

namespace {

int64_t floor_shift(int64_t value, int shift) {
  return value >= 0 ? (value >> shift) : -((-value + (int64_t(1) << shift) - 1) >> shift);
}

int64_t clamp(int64_t value, int64_t low, int64_t high) { return std::min(std::max(value, low), high); }

uint64_t seq_add(uint64_t seq, int64_t amount) { return seq_wrap(int64_t(seq) + amount); }

// Plane code of every clamped quarter S/N, and the value of every code
struct PlaneCodes {
  std::vector<uint8_t> code;
  std::array<int32_t, 256> value;

  PlaneCodes() : code(65536) {
    for (int64_t z = -32768; z <= 32767; ++z) code[size_t(z + 32768)] = code_encode(z, 0);
    for (uint32_t c = 0; c < 256; ++c) value[c] = code_decode(uint8_t(c), 0);
  }
};

const PlaneCodes& plane_codes() {
  static const PlaneCodes codes;
  return codes;
}

}  // namespace

uint32_t BankTable::choose(uint64_t seq) const {
  int best = -1;
  for (uint32_t bank = 0; bank < kBanks; ++bank) {
    if (!valid[bank] || from_reset[bank] || seq_less(seq, eff[bank])) continue;
    if (best < 0 || seq_less(eff[best], eff[bank])) best = int(bank);
  }
  if (best >= 0) return uint32_t(best);

  // Fall back to the reset-loaded set, then to the oldest committed set
  for (uint32_t bank = 0; bank < kBanks; ++bank) {
    if (valid[bank] && from_reset[bank]) return bank;
  }
  for (uint32_t bank = 0; bank < kBanks; ++bank) {
    if (!valid[bank]) continue;
    if (best < 0 || seq_less(eff[bank], eff[best])) best = int(bank);
  }
  return best < 0 ? 0 : uint32_t(best);
}

double WidthStats::sigma() const {
  if (count < 2) return 0;
  const double mean = sum / double(count);
  return std::sqrt(std::max(0.0, sum2 / double(count) - mean * mean));
}

Model::Model(const Dims& dims) : dims_(dims), tables_(dims), beams_(dims.beams) {
  banks_.valid[0] = true;
  banks_.from_reset[0] = true;
  for (BeamState& state : beams_) {
    state.mean.assign(dims.rows(), 0);
    state.scale.assign(dims.rows(), uint32_t(kScaleFloor));
    state.hold.assign(dims.rows(), 0);
    state.group_state.assign(dims.groups(), GroupState::empty);
    state.warm_count.assign(dims.groups(), 0);
    state.plane.assign(size_t(kPlaneSlots) * dims.rows(), {});
    state.plane_block.assign(size_t(kPlaneSlots) * dims.rows(), -1);
  }
}

uint64_t Model::plane_addr(uint32_t beam, uint32_t slot, uint32_t u) const {
  return mem_.plane_base * kPageBytes + ((uint64_t(beam) * kPlaneSlots + slot) * dims_.rows() + u) * kBlock;
}

const std::array<uint8_t, kBlock>& Model::plane_slot(uint32_t beam, uint32_t slot, uint32_t u) const {
  return beams_[beam].plane[size_t(slot) * dims_.rows() + u];
}

int64_t Model::plane_block(uint32_t beam, uint32_t slot, uint32_t u) const {
  return beams_[beam].plane_block[size_t(slot) * dims_.rows() + u];
}

std::array<uint64_t, kWidths> Model::candidates_per_width() const {
  std::array<uint64_t, kWidths> per_width{};
  for (const BeamState& state : beams_) {
    for (const Candidate& candidate : state.candidates) ++per_width[candidate.width];
  }
  return per_width;
}

void Model::span_of(const Dims& dims, uint64_t peak, uint32_t dm, uint32_t width, uint64_t& first,
                    uint32_t& len) {
  const Trial trial = trial_of(dims, dm);
  const int64_t boxcar = int64_t(kWidth[width]) << trial.pass;
  first = seq_add(peak, -trial.full_rate_delay - boxcar - kCutMargin);
  len = uint32_t(trial.full_rate_delay + boxcar + (int64_t(1) << trial.pass) + 2 * kCutMargin);
}

namespace {

uint32_t span_offset(const Cutout& cutout, uint64_t seq) {
  const int64_t offset = seq_diff(seq, cutout.span_start);
  return uint32_t(std::min<int64_t>(std::max<int64_t>(offset, 0), cutout.samples));
}

}  // namespace

void Model::cutout_timed_out(size_t index, uint64_t read_end) {
  Cutout& cutout = cutouts_.at(index);
  if (cutout.status != kCutComplete) return;
  cutout.status = kCutTimedOut;
  cutout.zero_from = span_offset(cutout, read_end);
  ++counts_.cut_timeout;
}

void Model::cutout_epoch_changed(size_t index, uint64_t read_end) {
  Cutout& cutout = cutouts_.at(index);
  if (cutout.status != kCutComplete) return;
  cutout.status = kCutIncomplete;
  cutout.zero_from = span_offset(cutout, read_end);
  ++counts_.cut_incomplete;
}

uint64_t Model::span_cost(uint32_t len) const {
  const uint64_t bytes = uint64_t(len) * dims_.channels * dims_.beams;
  return (bytes + kCutBytes - 1) / kCutBytes;
}

uint32_t Model::slot_samples() const {
  return uint32_t(uint64_t(mem_.cutout_slot_size) * kPageBytes / dims_.channels);
}

uint64_t Model::watermark(uint64_t end, uint32_t pass) {
  uint64_t mark = UINT64_MAX;
  for (uint32_t p = 0; p < kPasses; ++p) {
    const uint64_t block = uint64_t(kBlock) << p;
    const uint64_t top = end + (p <= pass ? 2 : 1);
    const uint64_t first = (top + block - 1) / block * block - block;
    mark = std::min(mark, first);
  }
  return seq_wrap(int64_t(mark));
}

void Model::process(const RowBlock& block) {
  std::vector<Detection> found;
  trial(block, found);
  ++counts_.blocks;
  counts_.detections += found.size();
  detections_.insert(detections_.end(), found.begin(), found.end());

  const Context ctx{block.beam, block.end(), banks_.set[block.bank]};
  BeamState& state = beams_[block.beam];

  // Flush at the start of an epoch or a re-enabled pass
  if (block.first) {
    flush(ctx);
    const bool later = !state.key_valid || seq_diff(block.end(), state.key_end) > 0 ||
                       (block.end() == state.key_end && block.pass > state.key_pass);
    if (!later) {
      state.floor_valid = false;
      state.cand_window = RateWindow{};
      state.trig_window = RateWindow{};
      state.finish_valid = false;
    }
  }

  for (const Detection& det : found) cluster_detection(ctx, det);
  cluster_block_end(ctx, block.pass);

  state.key_valid = true;
  state.key_end = block.end();
  state.key_pass = block.pass;
}

void Model::trial(const RowBlock& block, std::vector<Detection>& found) {
  BeamState& state = beams_[block.beam];
  const int64_t n = int64_t(block_wrap(int64_t(block.start / kBlock), block.pass));
  const uint32_t slot = uint32_t(n % kPlaneSlots);
  const uint32_t base = first_row(dims_, block.pass);
  const uint32_t count = row_count(dims_, block.pass);
  std::vector<int64_t>& processed = state.processed[block.pass];

  // Restart the statistics and the plane history at a first block
  if (block.first) {
    for (uint32_t g = base / kGroupRows; g < (base + count) / kGroupRows; ++g) {
      state.group_state[g] = GroupState::empty;
    }
    processed.clear();
    state.epoch_block[block.pass] = n;
  }
  const int64_t since_epoch = block_diff(uint64_t(n), uint64_t(state.epoch_block[block.pass]), block.pass);
  const int64_t prev1 = int64_t(block_wrap(n - 1, block.pass));
  const int64_t prev2 = int64_t(block_wrap(n - 2, block.pass));
  const bool use_prev1 = std::find(processed.begin(), processed.end(), prev1) != processed.end();
  const bool use_prev2 = std::find(processed.begin(), processed.end(), prev2) != processed.end();

  // Resolve thresholds per sample
  std::array<uint32_t, kBlock> trial_thresh{};
  std::array<uint32_t, kBlock> trig_thresh{};
  for (uint32_t j = 0; j < kBlock; ++j) {
    const uint64_t time = seq_wrap(int64_t((block.start + j) << block.pass));
    const CfgSet& cfg = banks_.set[banks_.choose(time)];
    trial_thresh[j] = cfg.trial_thresh;
    trig_thresh[j] = cfg.trig_thresh;
  }

  for (uint32_t r = 0; r < count; ++r) {
    const uint32_t u = base + r;
    const uint32_t g = u / kGroupRows;
    const RowWords& y = block.rows.at(r);
    const GroupState group = state.group_state[g];
    const bool gapped = group_gapped(block, g);
    const bool waiting =
        group == GroupState::empty && (gapped || since_epoch < int64_t(tables_.seed_wait(g)));
    const bool report = group == GroupState::valid;
    int64_t mean = state.mean[u];
    int64_t scale = state.scale[u];

    // Seed from the block mean and mean magnitude
    if (group == GroupState::empty && !waiting) {
      int64_t total = 0;
      int64_t total_abs = 0;
      for (uint32_t j = 0; j < kBlock; ++j) {
        total += 16 * int64_t(y[j]);
        total_abs += std::abs(16 * int64_t(y[j]));
      }
      mean = clamp(floor_shift(total + 16, 5), -32768, 32767);
      scale = clamp(total_abs >> 5, kScaleFloor, kScaleMax);
      state.mean[u] = int32_t(mean);
      state.scale[u] = uint32_t(scale);
      state.hold[u] = 0;
    } else if (group != GroupState::empty && !gapped) {
      const int64_t limit = kTrialClip * scale;
      int64_t total = 0;
      int64_t total_abs = 0;
      int64_t beyond_scale = 0;
      uint32_t beyond_limit = 0;
      for (uint32_t j = 0; j < kBlock; ++j) {
        const int64_t deviation = 16 * int64_t(y[j]) - mean;
        const int64_t clipped = clamp(deviation, -limit, limit);
        total += clipped;
        total_abs += std::abs(clipped);
        beyond_scale += std::abs(deviation) > scale;
        beyond_limit += std::abs(deviation) > limit;
      }

      // Warm blocks weigh 1, 1/2, 1/4 and 1/8 in both steps
      int64_t mean_step;
      int64_t scale_step;
      if (!report) {
        const int shift = 5 + int(state.warm_count[g]);
        mean_step = floor_shift(total + (1 << (shift - 1)), shift);
        scale_step = floor_shift(total_abs - 32 * scale + (1 << (shift - 1)), shift);
        state.hold[u] = 0;
      } else {
        // Step the scale toward the quantile unless a streak or a step disturbs the block
        const int shift = 5 + kTrialMeanShift;
        mean_step = clamp(floor_shift(total + (1 << (shift - 1)), shift),
                          -(scale >> kTrialMeanLimit), scale >> kTrialMeanLimit);
        const bool disturbed =
            beyond_limit >= kTrialOutliers || std::abs(total) > (scale << kTrialWideShift);
        scale_step = floor_shift(scale * (2 * beyond_scale - kTrialQuantTarget) +
                                     (1 << (kTrialQuantShift - 1)),
                                 kTrialQuantShift);
        if (disturbed && state.hold[u] < kTrialHoldMax) scale_step = 0;
        state.hold[u] = disturbed ? uint8_t(std::min<uint32_t>(state.hold[u] + 1u, kTrialHoldMax)) : 0;
      }
      state.mean[u] = int32_t(clamp(mean + mean_step, -32768, 32767));
      state.scale[u] = uint32_t(clamp(scale + scale_step, kScaleFloor, kScaleMax));
    }

    // Normalize to quarter S/N and compand
    const int k = leading_one(uint64_t(scale));
    const uint32_t mantissa = k >= 7 ? uint32_t(scale >> (k - 7)) : uint32_t(scale << (7 - k));
    const int64_t reciprocal = recip(mantissa);
    const PlaneCodes& table = plane_codes();
    std::array<uint8_t, kBlock> codes{};
    std::array<int32_t, 3 * kBlock> v{};
    for (uint32_t j = 0; j < kBlock; ++j) {
      const int64_t product = (16 * int64_t(y[j]) - mean) * reciprocal * kSnrGain;
      const int64_t z =
          waiting ? 0 : clamp(floor_shift(product + (int64_t(1) << (16 + k)), 17 + k), -32768, 32767);
      codes[j] = table.code[size_t(z + 32768)];
      v[2 * kBlock + j] = table.value[codes[j]];
    }

    // Earlier samples from the plane
    const size_t index1 = size_t(prev1 % kPlaneSlots) * dims_.rows() + u;
    const size_t index2 = size_t(prev2 % kPlaneSlots) * dims_.rows() + u;
    for (uint32_t j = 0; j < kBlock; ++j) {
      v[j] = use_prev2 ? table.value[state.plane[index2][j]] : 0;
      v[kBlock + j] = use_prev1 ? table.value[state.plane[index1][j]] : 0;
    }
    state.plane[size_t(slot) * dims_.rows() + u] = codes;
    state.plane_block[size_t(slot) * dims_.rows() + u] = n;
    if (!report) continue;

    // Boxcar bank and peak
    std::array<int64_t, 3 * kBlock + 1> prefix{};
    for (uint32_t i = 0; i < 3 * kBlock; ++i) prefix[i + 1] = prefix[i] + v[i];
    bool have = false;
    Detection best{};
    const bool collect = collect_noise_ && use_prev1 && use_prev2 &&
                         seq_diff(seq_wrap(int64_t(block.start << block.pass)), noise_from_) >= 0;
    counts_.evaluations += uint64_t(kBlock) * kWidths;

    // Boxcar S/N of every width and sample. An arithmetic shift floors, so it
    // stands in for floor_shift.
    std::array<std::array<int64_t, kBlock>, kWidths> raw;
    for (uint32_t w = 0; w < kWidths; ++w) {
      const int64_t scale_w = int64_t(tables_.box_scale(tables_.box_group(u), w));
      const uint32_t width = kWidth[w];
      for (uint32_t j = 0; j < kBlock; ++j) {
        const uint32_t at = 2 * kBlock + j + 1;
        raw[w][j] = ((prefix[at] - prefix[at - width]) * scale_w + 256) >> 9;
      }
      // Sum the row in integers first. Every partial sum stays below 2^53,
      // so the double totals come out as if added sample by sample.
      if (collect) {
        int64_t sum = 0;
        int64_t sum2 = 0;
        for (uint32_t j = 0; j < kBlock; ++j) {
          sum += raw[w][j];
          sum2 += raw[w][j] * raw[w][j];
        }
        noise_[w].count += kBlock;
        noise_[w].sum += double(sum);
        noise_[w].sum2 += double(sum2);
      }
    }

    // Peak over the block, first sample and then width on a tie
    for (uint32_t j = 0; j < kBlock; ++j) {
      for (uint32_t w = 0; w < kWidths; ++w) {
        const uint32_t snr = uint32_t(clamp(raw[w][j], 0, 65535));
        if (snr < trial_thresh[j]) continue;
        if (have && snr <= best.snr) continue;
        have = true;
        best.snr = snr;
        best.width = w;
        best.time = seq_wrap(int64_t((block.start + j) << block.pass));
        best.trig = snr >= trig_thresh[j];
        best.trig_thresh = trig_thresh[j];
      }
    }
    if (have) {
      best.beam = block.beam;
      best.pass = block.pass;
      best.block_end = block.end();
      best.dm = u;
      found.push_back(best);
    }
  }

  // Step the group states and mark the block processed
  for (uint32_t g = base / kGroupRows; g < (base + count) / kGroupRows; ++g) {
    GroupState& group = state.group_state[g];
    uint8_t& warm_count = state.warm_count[g];
    if (group_gapped(block, g)) continue;
    if (group == GroupState::warm && warm_count + 1u < kTrialWarmBlocks) {
      ++warm_count;
    } else if (group == GroupState::warm) {
      group = GroupState::valid;
    } else if (group == GroupState::empty && since_epoch >= int64_t(tables_.seed_wait(g))) {
      group = GroupState::warm;
      warm_count = 0;
    }
  }
  processed.push_back(n);
  if (processed.size() > 3) processed.erase(processed.begin());
}

bool Model::better(const Peak& a, const Peak& b) {
  if (a.snr != b.snr) return a.snr > b.snr;
  if (a.time != b.time) return seq_less(a.time, b.time);
  return a.dm < b.dm;
}

int Model::oldest_entry(const BeamState& state) const {
  int oldest = -1;
  for (uint32_t e = 0; e < kClusterEntries; ++e) {
    if (!state.table[e].valid) continue;
    if (oldest < 0 || seq_less(state.table[e].peak.time, state.table[oldest].peak.time)) oldest = int(e);
  }
  return oldest;
}

bool Model::rate_pass(RateWindow& window, uint64_t time, uint32_t limit, uint32_t length) {
  if (!window.open || seq_diff(time, window.start) >= int64_t(length)) {
    window.open = true;
    window.start = time;
    window.count = 0;
  }
  if (window.count < limit) {
    ++window.count;
    return true;
  }
  return false;
}

void Model::raise_trigger(const Context& ctx, Entry& entry) {
  BeamState& state = beams_[ctx.beam];
  entry.triggered = true;
  if (!rate_pass(state.trig_window, entry.peak.time, ctx.cfg.trig_rate, ctx.cfg.rate_window)) {
    ++counts_.trig_drop_rate;
    return;
  }
  ++counts_.triggers;

  Trigger trigger{};
  trigger.beam = ctx.beam;
  trigger.peak = entry.peak.time;
  trigger.dm = entry.peak.dm;
  trigger.width = entry.peak.width;
  trigger.snr = entry.peak.snr;
  trigger.raised_end = ctx.end;
  span_of(dims_, entry.peak.time, entry.peak.dm, entry.peak.width, trigger.span_start, trigger.span_len);

  // Admission by the time rule, then by the slot rule
  const uint64_t earliest = seq_add(ctx.end, 1);
  const uint64_t start =
      state.finish_valid && seq_less(earliest, state.finish) ? state.finish : earliest;
  const uint64_t finish = seq_add(start, int64_t(span_cost(trigger.span_len)));
  if (seq_diff(seq_add(finish, kCutLag), seq_add(trigger.span_start, kHistDepth)) > 0) {
    trigger.flags = 2;
    ++counts_.refused_time;
  } else if (((fill_ - release_) & 0xFF) >= mem_.cutout_slots) {
    trigger.flags = 4;
    ++counts_.refused_slot;
  } else {
    trigger.flags = 1;
    // Take the slot under the pointer, which wraps with the slots and not with the fill count
    trigger.slot = slot_pointer_;
    slot_pointer_ = trigger.slot + 1 >= mem_.cutout_slots ? 0 : trigger.slot + 1;
    fill_ = (fill_ + 1) & 0xFF;
    state.finish_valid = true;
    state.finish = finish;
    ++counts_.admitted;

    Cutout cutout{};
    cutout.beam = ctx.beam;
    cutout.peak = trigger.peak;
    cutout.slot = trigger.slot;
    cutout.span_start = trigger.span_start;
    cutout.span_len = trigger.span_len;
    cutout.samples = std::min(trigger.span_len, slot_samples());
    cutout.epoch = state.epoch;
    cutout.trigger = uint32_t(state.triggers.size());
    if (cutout.samples < cutout.span_len) ++counts_.truncated;

    // Zero the slot of a cluster from an earlier epoch, because the ring no longer holds its pulse
    if (entry.epoch_count != state.epoch_count) {
      cutout.status = kCutIncomplete;
      cutout.zero_from = 0;
      ++counts_.cut_incomplete;
    }
    cutouts_.push_back(cutout);
  }
  entry.triggers.push_back(uint32_t(state.triggers.size()));
  state.triggers.push_back(trigger);
}

void Model::release(const Context& ctx, Entry& entry, bool evicted) {
  BeamState& state = beams_[ctx.beam];
  state.floor_valid = true;
  state.floor = entry.peak.time;
  if (rate_pass(state.cand_window, entry.peak.time, ctx.cfg.cand_rate, ctx.cfg.rate_window)) {
    ++counts_.candidates;
    Candidate candidate{};
    candidate.beam = ctx.beam;
    candidate.peak = entry.peak.time;
    candidate.dm = entry.peak.dm;
    candidate.width = entry.peak.width;
    candidate.snr = entry.peak.snr;
    candidate.members = entry.members;
    candidate.flags = (evicted ? 1u : 0u) | (entry.triggered ? 2u : 0u) | (entry.window ? 4u : 0u);
    candidate.passes = entry.passes;
    candidate.dm_min = entry.dm_min;
    candidate.dm_max = entry.dm_max;
    candidate.first = entry.first;
    candidate.last = entry.last;
    candidate.triggers = entry.triggers;
    candidate.epoch_count = entry.epoch_count;
    state.candidates.push_back(candidate);
  } else {
    ++counts_.cand_drop_rate;
  }
  entry = Entry{};
}

void Model::release_closed(const Context& ctx) {
  BeamState& state = beams_[ctx.beam];
  for (;;) {
    const int oldest = oldest_entry(state);
    if (oldest < 0 || !state.table[oldest].closed) return;
    release(ctx, state.table[oldest], false);
  }
}

void Model::raise_owed(const Context& ctx, bool closed_only_rule, uint64_t mark) {
  BeamState& state = beams_[ctx.beam];
  std::vector<uint32_t> owed;
  for (uint32_t e = 0; e < kClusterEntries; ++e) {
    const Entry& entry = state.table[e];
    if (!entry.valid || !entry.peak.trig || entry.triggered) continue;
    const bool due = entry.closed ||
                     (!closed_only_rule && seq_diff(mark, seq_add(entry.peak.time, ctx.cfg.time_link)) > 0);
    if (due) owed.push_back(e);
  }
  std::stable_sort(owed.begin(), owed.end(), [&](uint32_t a, uint32_t b) {
    return seq_less(state.table[a].peak.time, state.table[b].peak.time);
  });
  for (uint32_t e : owed) raise_trigger(ctx, state.table[e]);
}

void Model::flush(const Context& ctx) {
  BeamState& state = beams_[ctx.beam];
  for (Entry& entry : state.table) {
    if (entry.valid) entry.closed = true;
  }
  raise_owed(ctx, true, 0);
  release_closed(ctx);
}

void Model::cluster_detection(const Context& ctx, const Detection& det) {
  BeamState& state = beams_[ctx.beam];
  const uint32_t code = width_code(det.pass, det.width);
  const Peak peak{det.time, det.dm, det.width, det.snr, det.trig};

  for (;;) {
    // Drop below the floor
    if (state.floor_valid && seq_less(det.time, state.floor)) {
      ++counts_.late_drop;
      return;
    }

    // Merge into the friends
    std::vector<uint32_t> friends;
    for (uint32_t e = 0; e < kClusterEntries; ++e) {
      const Entry& entry = state.table[e];
      if (!entry.valid || entry.closed) continue;
      const int64_t lt = ctx.cfg.time_link;
      const int64_t ld = ctx.cfg.dm_link;
      const int64_t lx = ctx.cfg.width_link;
      const bool in_time = seq_diff(det.time, entry.first) >= -lt && seq_diff(det.time, entry.last) <= lt;
      const bool in_dm = int64_t(det.dm) >= int64_t(entry.dm_min) - ld && int64_t(det.dm) <= int64_t(entry.dm_max) + ld;
      const bool in_width = int64_t(code) >= int64_t(entry.x_min) - lx && int64_t(code) <= int64_t(entry.x_max) + lx;
      if (in_time && in_dm && in_width) friends.push_back(e);
    }
    if (!friends.empty()) {
      Entry& target = state.table[friends.front()];
      uint64_t members = uint64_t(target.members) + 1;
      if (seq_less(det.time, target.first)) target.first = det.time;
      if (seq_less(target.last, det.time)) target.last = det.time;
      target.dm_min = std::min(target.dm_min, det.dm);
      target.dm_max = std::max(target.dm_max, det.dm);
      target.x_min = std::min(target.x_min, code);
      target.x_max = std::max(target.x_max, code);
      target.passes |= 1u << det.pass;
      if (better(peak, target.peak)) target.peak = peak;
      for (size_t i = 1; i < friends.size(); ++i) {
        Entry& other = state.table[friends[i]];
        members += other.members;
        if (seq_less(other.first, target.first)) target.first = other.first;
        if (seq_less(target.last, other.last)) target.last = other.last;
        target.dm_min = std::min(target.dm_min, other.dm_min);
        target.dm_max = std::max(target.dm_max, other.dm_max);
        target.x_min = std::min(target.x_min, other.x_min);
        target.x_max = std::max(target.x_max, other.x_max);
        target.passes |= other.passes;
        if (better(other.peak, target.peak)) target.peak = other.peak;
        target.triggered = target.triggered || other.triggered;
        target.triggers.insert(target.triggers.end(), other.triggers.begin(), other.triggers.end());
        other = Entry{};
      }
      target.members = uint32_t(std::min<uint64_t>(members, kMembersMax));
      return;
    }

    // Start a new cluster in the lowest free entry
    int free_entry = -1;
    for (uint32_t e = 0; e < kClusterEntries && free_entry < 0; ++e) {
      if (!state.table[e].valid) free_entry = int(e);
    }
    if (free_entry >= 0) {
      Entry& entry = state.table[free_entry];
      entry = Entry{};
      entry.valid = true;
      entry.first = det.time;
      entry.last = det.time;
      entry.peak = peak;
      entry.dm_min = det.dm;
      entry.dm_max = det.dm;
      entry.x_min = code;
      entry.x_max = code;
      entry.members = 1;
      entry.passes = 1u << det.pass;
      entry.epoch_count = state.epoch_count;
      return;
    }

    // Evict the oldest peak, then release and check the floor again
    Entry& victim = state.table[oldest_entry(state)];
    if (victim.peak.trig && !victim.triggered) raise_trigger(ctx, victim);
    ++counts_.evict;
    release(ctx, victim, true);
    release_closed(ctx);
  }
}

void Model::cluster_block_end(const Context& ctx, uint32_t pass) {
  BeamState& state = beams_[ctx.beam];
  const uint64_t mark = watermark(ctx.end, pass);

  // Close by the time link, then by the window limit
  for (Entry& entry : state.table) {
    if (!entry.valid || entry.closed) continue;
    if (seq_diff(mark, seq_add(entry.last, ctx.cfg.time_link)) > 0) {
      entry.closed = true;
    } else if (seq_diff(mark, seq_add(entry.first, ctx.cfg.max_window)) > 0) {
      entry.closed = true;
      entry.window = true;
    }
  }

  raise_owed(ctx, false, mark);
  release_closed(ctx);
}

}  // namespace mfrb::be
