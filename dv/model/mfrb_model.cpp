// Transaction-level model of the block

#include "mfrb_model.h"

#include <cstdio>

namespace mfrb {

Record Record::resync(uint32_t beam, uint64_t seq, uint8_t reason, uint64_t prev_seq) {
  Record record;
  record.words.push_back(head(kResync, beam, seq));
  record.words.push_back((uint64_t(reason) << 56) | (prev_seq & kSeqMask));
  return record;
}

std::string Record::text() const {
  std::string out;
  char buf[40];
  for (size_t i = 0; i < words.size(); i++) {
    std::snprintf(buf, sizeof buf, "%s%016llx", i ? " " : "", (unsigned long long)words[i]);
    out += buf;
  }
  return out;
}

MfrbModel::MfrbModel(const Sizes& sizes)
    : sizes_(sizes),
      ingest_(sizes, status_, [this](const FeItem& i) { item(i); },
              [this](const Record& r) { records_[r.kind() & 7].push_back(r); }),
      frontend_(sizes) {
  hard_reset();
}

void MfrbModel::hard_reset() {
  status_.reset();
  shadow_.load_reset();
  banks_.reset(shadow_);
  irq_enable_ = 0;
  lag_limit_ = 256;
  rfi_seed_ = 0x0A008000;
  cutout_release_ = 0;
  commit_seq_ = 0;
  last_commit_bank_ = 0;
  last_refused_ = false;
  last_reason_ = 0;
  ingest_.set_lag_limit(lag_limit_);
  ingest_.reset();
  frontend_.reset();
  for (auto& queue : records_) queue.clear();
}

void MfrbModel::search_reset() {
  ingest_.reset();
  frontend_.reset();
  banks_.reset(shadow_);
  last_commit_bank_ = 0;
  last_refused_ = false;
  last_reason_ = 0;
  for (auto& queue : records_) queue.clear();
  status_.raise(ev::kSearchResetDone);
}

void MfrbModel::stream_beat(const uint8_t* bytes, bool last) { ingest_.beat(bytes, last); }

void MfrbModel::item(const FeItem& item) { frontend_.item(item, banks_, rfi_seed_); }

void MfrbModel::apb_write(uint32_t addr, uint32_t data, uint32_t strb) {
  uint32_t byte_mask = 0;
  for (unsigned lane = 0; lane < 4; lane++) byte_mask |= (strb >> lane & 1) ? 0xFFu << (8 * lane) : 0;
  auto merge = [&](uint32_t old) { return (old & ~byte_mask) | (data & byte_mask); };

  if (ConfigSet::holds(addr)) {
    shadow_.write(addr, data, strb);
  } else if (StatusBlock::holds(addr)) {
    status_.clear_counter(addr);
  } else if (addr == reg::kEvent) {
    status_.clear_events(data & byte_mask);
  } else if (addr == reg::kIrqEnable) {
    irq_enable_ = merge(irq_enable_);
  } else if (addr == reg::kLagLimit) {
    uint32_t value = merge(lag_limit_) & 0x7FF;
    lag_limit_ = value == 0 ? 1 : (value > kLagLimitMax ? kLagLimitMax : value);
    ingest_.set_lag_limit(lag_limit_);
  } else if (addr == reg::kRfiSeed) {
    rfi_seed_ = merge(rfi_seed_);
  } else if (addr == reg::kCutoutRelease) {
    cutout_release_ = merge(cutout_release_) & 0xFF;
  } else if (addr == reg::kCommitSeqLo) {
    uint32_t lo = merge(uint32_t(commit_seq_));
    commit_seq_ = (commit_seq_ & ~0xFFFFFFFFull) | lo;
  } else if (addr == reg::kCommitSeqHi) {
    uint32_t hi = merge(uint32_t(commit_seq_ >> 32)) & 0xFFFF;
    commit_seq_ = (commit_seq_ & 0xFFFFFFFFull) | (uint64_t(hi) << 32);
  }
}

bool MfrbModel::counter_modeled(uint32_t offset) const {
  // The back-end counters join as the back end is modeled
  return offset <= cnt::kSpectra && offset != cnt::kInStall;
}

BankUse MfrbModel::bank_use(uint32_t k) const {
  const Bank& bank = banks_.bank(k);
  if (!bank.valid) return BankUse::kFree;
  int next = banks_.next_newer(k);
  if (next < 0) return BankUse::kInUse;

  // A started beam short of the next set still needs this one
  uint64_t next_eff = banks_.bank(uint32_t(next)).eff;
  for (uint32_t beam = 0; beam < sizes_.num_beams; beam++) {
    const BeamTrack& t = ingest_.track(beam);
    if (t.started && seq_diff(t.expected, next_eff) < 0) return BankUse::kInUse;
  }
  return BankUse::kUnknown;
}

void MfrbModel::free_bank(uint32_t k) { banks_.bank(k).valid = false; }

CommitDecision MfrbModel::decide_commit() const {
  CommitDecision d;
  d.eff = commit_seq_;
  int newest = banks_.newest();
  if (ingest_.newest_valid() && seq_diff(commit_seq_, seq_add(ingest_.newest(), -1)) <= 0) {
    d.reasons |= 1u << 1;
  }
  // The reset-loaded set has no effective sequence number to compare with
  if (newest >= 0 && !banks_.bank(uint32_t(newest)).from_reset &&
      seq_diff(commit_seq_, banks_.bank(uint32_t(newest)).eff) <= 0) {
    d.reasons |= 1u << 2;
  }
  if (!banks_.any_free()) d.reasons |= 1u << 3;

  // Report the lowest-numbered reason that applies
  for (uint32_t reason = 1; reason <= 3; reason++) {
    if (d.reasons >> reason & 1) {
      d.refused = true;
      d.reason = reason;
      break;
    }
  }
  return d;
}

void MfrbModel::apply_commit(const CommitDecision& d, uint32_t k) {
  last_refused_ = d.refused;
  if (d.refused) {
    last_reason_ = d.reason;
    status_.count(cnt::kCommitRefused);
    status_.raise(ev::kCommitRefused);
    return;
  }
  Bank& bank = banks_.bank(k);
  bank.valid = true;
  bank.from_reset = false;
  bank.eff = d.eff;
  bank.set = shadow_;
  last_commit_bank_ = k;
}

}  // namespace mfrb
