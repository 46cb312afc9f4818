// Search chain model

#include "mfrb_search_model.h"

#include <algorithm>
#include <exception>

#include "mfrb_model_regs.h"

namespace mfrb {

namespace {

constexpr uint32_t kBlock = fdmt::kBlock;

// Samples of every lane kept behind its newest, twice the history ring
constexpr uint64_t kKeep = 32768;

bool is_small(const Sizes& sizes) { return sizes.num_channels == small_sizes().num_channels; }

// The full channel and delay counts also run with four beams
be::Dims dims_for(const Sizes& sizes) {
  if (is_small(sizes)) return be::small_dims();
  be::Dims dims = be::full_dims();
  dims.beams = sizes.num_beams;
  return dims;
}

const char* config_name(const Sizes& sizes) {
  if (is_small(sizes)) return "small";
  return sizes.num_beams == full_sizes().num_beams ? "full" : "full4";
}

be::CfgSet backend_set(const ConfigSet& set) {
  be::CfgSet out;
  out.pass_en = set.get(reg::kShPassEn) & 0x7;
  out.trial_thresh = set.get(0x210) & 0xFFFF;
  out.trig_thresh = set.get(0x214) & 0xFFFF;
  uint32_t link = set.get(0x218);
  out.time_link = link & 0xFFFF;
  out.dm_link = (link >> 16) & 0xFFF;
  out.width_link = link >> 28;
  out.max_window = set.get(0x21C) & 0xFFFF;
  uint32_t rate = set.get(0x220);
  out.cand_rate = rate & 0xFFFF;
  out.trig_rate = rate >> 16;
  out.rate_window = set.get(0x224) & 0xFFFF;
  return out;
}

uint64_t block_end(uint64_t start, uint32_t pass) {
  return seq_add(pass_seq(pass_add(start, kBlock, pass), pass), -1);
}

}  // namespace

SearchModel::SearchModel(const Sizes& sizes)
    : sizes_(sizes),
      tables_(fdmt::Tables::named(config_name(sizes))),
      fdmt_(tables_, sizes.num_beams),
      backend_(dims_for(sizes)),
      lanes_(size_t(sizes.num_beams) * kNumPasses) {}

void SearchModel::set_cutout(const CutoutSetup& setup) {
  be::MemCfg mem;
  mem.hist_base = setup.hist_base;
  mem.plane_base = setup.plane_base;
  mem.cutout_base = setup.cutout_base;
  mem.cutout_slots = setup.slots;
  mem.cutout_slot_size = setup.slot_pages;
  backend_.set_mem(mem);
}

void SearchModel::error(const std::string& text) {
  if (errors_++ == 0) first_error_ = text;
}

void SearchModel::copy_lane(const RingImage& rings, uint32_t beam, uint32_t pass) {
  const RingTrack& track = rings.track(beam, pass);
  if (!track.started) return;
  Lane& l = lane(beam, pass);

  // Start again at a new epoch
  if (!l.started || track.epoch != l.epoch || pass_diff(track.next, l.next, pass) < 0) {
    if (l.started && pass_diff(l.next, l.block, pass) >= kBlock) {
      error("beam " + std::to_string(beam) + " pass " + std::to_string(pass) +
            " restarted with a complete block not yet run");
    }
    l.started = true;
    l.epoch = track.epoch;
    l.next = track.epoch;
    l.block = track.epoch & ~uint64_t(kBlock - 1);
    l.first = true;
    l.base = track.epoch;
    l.bytes.clear();
    if (pass == 0) backend_.set_epoch(beam, track.epoch);
  }

  // Copy what the ring writer added since the last poll
  int64_t depth = sizes_.ring_depth(pass);
  int64_t added = pass_diff(track.next, l.next, pass);
  if (added > depth) {
    error("ring of beam " + std::to_string(beam) + " pass " + std::to_string(pass) +
          " moved more than its depth between polls");
  }
  for (int64_t k = 0; k < added; k++) {
    uint64_t index = pass_add(l.next, k, pass);
    for (uint32_t c = 0; c < sizes_.num_channels; c++) {
      l.bytes.push_back(rings.sample(beam, pass, index, c));
    }
  }
  l.next = track.next;

  // Drop the oldest half once the lane holds twice what is kept, so that long
  // surveys stay within memory
  const size_t channels = sizes_.num_channels;
  int64_t held = pass_diff(l.next, l.base, pass);
  if (held > int64_t(2 * kKeep)) {
    int64_t drop = held - int64_t(kKeep);
    l.bytes.erase(l.bytes.begin(), l.bytes.begin() + ptrdiff_t(uint64_t(drop) * channels));
    l.base = pass_add(l.base, drop, pass);
  }
}

void SearchModel::load_banks(const BankTable& banks) {
  be::BankTable& target = backend_.banks();
  for (uint32_t k = 0; k < kNumBanks; k++) {
    target.valid[k] = banks.bank(k).valid;
    target.from_reset[k] = banks.bank(k).from_reset;
    target.eff[k] = banks.bank(k).eff;
    target.set[k] = backend_set(banks.bank(k).set);
  }
}

void SearchModel::poll(const RingImage& rings, const BankTable& banks) {
  load_banks(banks);
  for (uint32_t beam = 0; beam < sizes_.num_beams; beam++) {
    for (uint32_t pass = 0; pass < kNumPasses; pass++) copy_lane(rings, beam, pass);

    // Run complete blocks of the beam in key order, end sample first and then pass
    for (;;) {
      int pick = -1;
      for (uint32_t pass = 0; pass < kNumPasses; pass++) {
        const Lane& l = lane(beam, pass);
        if (!l.started || pass_diff(l.next, l.block, pass) < kBlock) continue;
        if (pick < 0 ||
            seq_diff(block_end(l.block, pass), block_end(lane(beam, pick).block, pick)) < 0) {
          pick = int(pass);
        }
      }
      if (pick < 0) break;
      run_block(beam, uint32_t(pick), rings, banks);
    }
  }
}

void SearchModel::run_block(uint32_t beam, uint32_t pass, const RingImage& rings,
                            const BankTable& banks) {
  Lane& l = lane(beam, pass);
  uint64_t start = l.block;
  l.block = pass_add(l.block, kBlock, pass);

  // Skip a disabled pass, and start its history again when it returns
  uint32_t bank = banks.select(pass_seq(start, pass));
  if (!(banks.bank(bank).set.get(reg::kShPassEn) >> pass & 1)) {
    l.first = true;
    return;
  }
  bool first = l.first;
  l.first = false;

  // Gather the block and its overlap, zero before the epoch
  uint32_t overlap = tables_.input_overlap();
  uint32_t channels = sizes_.num_channels;
  std::vector<int8_t> input(size_t(overlap + kBlock) * channels, 0);
  for (uint32_t k = 0; k < overlap + kBlock; k++) {
    uint64_t index = pass_add(start, int64_t(k) - int64_t(overlap), pass);
    if (pass_diff(index, l.epoch, pass) < 0) continue;
    size_t offset = size_t(pass_diff(index, l.base, pass)) * channels;
    std::copy(l.bytes.begin() + offset, l.bytes.begin() + offset + channels,
              input.begin() + size_t(k) * channels);
  }

  fdmt::BlockResult result;
  try {
    result = fdmt_.run(beam, pass, start / kBlock, first, input);
  } catch (const std::exception& failure) {
    error("FDMT model on beam " + std::to_string(beam) + " pass " + std::to_string(pass) +
          " block " + std::to_string(start) + ": " + failure.what());
    return;
  }

  // Hand the reported rows to the back end in trial order
  be::RowBlock block;
  block.beam = beam;
  block.pass = pass;
  block.start = start;
  block.first = first;
  block.bank = bank;
  uint32_t first_trial = be::first_row(backend_.dims(), pass);
  for (size_t k = 0; k < result.rows.size(); k++) {
    if (result.trial[k] != first_trial + k) {
      error("FDMT model row " + std::to_string(k) + " of pass " + std::to_string(pass) +
            " has trial " + std::to_string(result.trial[k]));
    }
    block.rows.push_back(result.rows[k]);
  }
  if (block.rows.size() != be::row_count(backend_.dims(), pass)) {
    error("FDMT model gave " + std::to_string(block.rows.size()) + " rows for pass " +
          std::to_string(pass));
    return;
  }

  // Flag the row groups whose span of full-rate samples meets an inserted gap
  const std::vector<GapSpan>& gaps = rings.gaps(beam);
  if (!gaps.empty()) {
    const uint64_t end = block_end(start, pass);
    const uint32_t groups = be::row_count(backend_.dims(), pass) / be::kGroupRows;
    const uint32_t first_group = first_trial / be::kGroupRows;
    block.gapped.assign(groups, 0);
    for (uint32_t k = 0; k < groups; k++) {
      int64_t reach = int64_t(kBlock + backend_.tables().group_delay(first_group + k)) << pass;
      uint64_t span_first = seq_add(end, 1 - reach);
      for (const GapSpan& gap : gaps) {
        if (seq_diff(gap.end, span_first) > 0 && seq_diff(end, gap.first) >= 0) block.gapped[k] = 1;
      }
    }
  }
  if (observer_) observer_(block);
  backend_.process(block);
  blocks_.push_back({beam, pass, start, first, bank});
}

int8_t SearchModel::ring_sample(uint32_t beam, uint32_t pass, uint64_t index,
                                uint32_t channel) const {
  const Lane& l = lane(beam, pass);
  if (!l.started) return 0;
  index = pass_wrap(index, pass);
  if (pass_diff(index, l.epoch, pass) < 0 || pass_diff(index, l.base, pass) < 0 ||
      pass_diff(index, l.next, pass) >= 0) {
    return 0;
  }
  return l.bytes[size_t(pass_diff(index, l.base, pass)) * sizes_.num_channels + channel];
}

Record SearchModel::candidate(uint32_t beam, size_t index) const {
  return candidate_record(backend_.candidates(beam)[index]);
}

Record SearchModel::trigger(uint32_t beam, size_t index) const {
  return trigger_record(backend_.triggers(beam)[index]);
}

Record SearchModel::completion(size_t index) const {
  return completion_record(backend_.cutouts()[index], 0, sizes_.num_channels);
}

// Record words

Record candidate_record(const be::Candidate& c) {
  Record r;
  uint64_t members = std::min<uint32_t>(c.members, 0xFFFF);
  r.words.push_back(Record::head(Record::kCandidate, c.beam, c.peak));
  r.words.push_back(uint64_t(c.dm & 0xFFF) << 52 | uint64_t(c.width & 0xF) << 48 |
                    uint64_t(c.snr & 0xFFFF) << 32 | members << 16 | uint64_t(c.flags & 0xFF) << 8 |
                    uint64_t(c.passes & 0xFF));
  r.words.push_back(uint64_t(c.dm_min & 0xFFF) << 48 | (c.first & kSeqMask));
  r.words.push_back(uint64_t(c.dm_max & 0xFFF) << 48 | (c.last & kSeqMask));
  return r;
}

Record trigger_record(const be::Trigger& t) {
  Record r;
  r.words.push_back(Record::head(Record::kTrigger, t.beam, t.peak));
  r.words.push_back(uint64_t(t.dm & 0xFFF) << 52 | uint64_t(t.width & 0xF) << 48 |
                    uint64_t(t.snr & 0xFFFF) << 32 | uint64_t(t.flags & 0xFF) << 24 |
                    uint64_t(t.slot & 0xFF) << 16);
  r.words.push_back(uint64_t(t.span_len & 0xFFFF) << 48 | (t.span_start & kSeqMask));
  return r;
}

Record completion_record(const be::Cutout& c, uint32_t status, uint32_t channels) {
  Record r;
  uint64_t bytes = uint64_t(c.samples) * channels;
  r.words.push_back(Record::head(Record::kCutout, c.beam, c.peak));
  r.words.push_back(uint64_t(status & 0xFF) << 56 | uint64_t(c.slot & 0xFF) << 48 |
                    (c.span_start & kSeqMask));
  r.words.push_back(uint64_t(c.span_len & 0xFFFF) << 48 | (bytes & 0xFFFFFFFF));
  return r;
}

}  // namespace mfrb
