// Transaction-level model of the block

#ifndef MFRB_MODEL_H
#define MFRB_MODEL_H

#include <cstdint>
#include <deque>
#include <memory>
#include <vector>

#include "mfrb_model_banks.h"
#include "mfrb_model_frontend.h"
#include "mfrb_model_ingest.h"
#include "mfrb_model_regs.h"
#include "mfrb_model_status.h"
#include "mfrb_model_types.h"
#include "mfrb_state.h"

namespace mfrb {

// What the model knows about a bank being freed
enum class BankUse { kFree, kInUse, kUnknown };

struct CommitDecision {
  bool refused = false;
  uint32_t reason = 0;
  // Bit r set for every refusal reason r that applies
  uint32_t reasons = 0;
  uint64_t eff = 0;
};

class MfrbModel {
 public:
  explicit MfrbModel(const Sizes& sizes);

  const Sizes& sizes() const { return sizes_; }

  // Resets
  void hard_reset();
  void search_reset();

  // Port activity, in the order the block sees it
  void stream_beat(const uint8_t* bytes, bool last);
  void apb_write(uint32_t addr, uint32_t data, uint32_t strb = 0xF);
  // A read beat or write response other than OKAY taken at the memory port
  void memory_error() {
    status_.count(cnt::kMemErr);
    status_.raise(ev::kMemErr);
  }

  // Commits
  BankUse bank_use(uint32_t bank) const;
  void free_bank(uint32_t bank);
  CommitDecision decide_commit() const;
  void apply_commit(const CommitDecision& decision, uint32_t bank);

  // Expected register values
  uint32_t counter(uint32_t offset) const { return status_.counter(offset); }
  bool counter_modeled(uint32_t offset) const;
  uint32_t events() const { return status_.events() & ev::kFrontEndMask; }
  uint32_t all_events() const { return status_.events(); }
  uint32_t event_mask() const { return ev::kFrontEndMask; }
  uint32_t irq_enable() const { return irq_enable_; }
  uint32_t lag_limit() const { return lag_limit_; }
  uint32_t rfi_seed() const { return rfi_seed_; }
  uint32_t cutout_release() const { return cutout_release_; }
  uint32_t last_commit_bank() const { return last_commit_bank_; }
  bool last_commit_refused() const { return last_refused_; }
  uint32_t last_refuse_reason() const { return last_reason_; }
  // COMMIT_STATUS once no commit is being decided, reason bits only after a refusal
  uint32_t commit_status() const {
    return (last_refused_ ? 1u | (last_reason_ << 1) : 0u) | (last_commit_bank_ << 4) |
           (banks_.valid_mask() << 8);
  }

  const IngestModel& ingest() const { return ingest_; }
  const FrontEndModel& frontend() const { return frontend_; }
  void set_frontend_tap(FrontEndModel::Tap tap) { frontend_.set_tap(std::move(tap)); }
  void set_zero_dm_tap(FrontEndModel::ZeroDmTap tap) { frontend_.set_zero_dm_tap(std::move(tap)); }
  const BankTable& banks() const { return banks_; }
  const ConfigSet& shadow() const { return shadow_; }

  // Expected output records, oldest first
  std::deque<Record>& records(uint8_t kind) { return records_[kind & 7]; }

  void checkpoint(StateFile& file) {
    transfer_all(file, sizes_, status_, shadow_, banks_, ingest_, frontend_);
    for (std::deque<Record>& queue : records_) transfer(file, queue);
    transfer_all(file, irq_enable_, lag_limit_, rfi_seed_, cutout_release_, commit_seq_,
                 last_commit_bank_, last_refused_, last_reason_);
  }

 private:
  void item(const FeItem& item);

  Sizes sizes_;
  StatusBlock status_;
  ConfigSet shadow_;
  BankTable banks_;
  IngestModel ingest_;
  FrontEndModel frontend_;
  std::deque<Record> records_[8];

  uint32_t irq_enable_ = 0;
  uint32_t lag_limit_ = 256;
  uint32_t rfi_seed_ = 0x0A008000;
  uint32_t cutout_release_ = 0;
  uint64_t commit_seq_ = 0;
  uint32_t last_commit_bank_ = 0;
  bool last_refused_ = false;
  uint32_t last_reason_ = 0;
};

}  // namespace mfrb

#endif
