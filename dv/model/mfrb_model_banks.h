// Model configuration banks

#ifndef MFRB_MODEL_BANKS_H
#define MFRB_MODEL_BANKS_H

#include <array>
#include <cstdint>

#include "mfrb_model_regs.h"
#include "mfrb_model_types.h"

namespace mfrb {

struct Bank {
  bool valid = false;
  // Loaded by a hard or search reset, earlier than every committed set
  bool from_reset = false;
  uint64_t eff = 0;
  ConfigSet set;
};

class BankTable {
 public:
  void reset(const ConfigSet& shadow) {
    for (Bank& bank : banks_) bank = Bank{};
    banks_[0].valid = true;
    banks_[0].from_reset = true;
    banks_[0].eff = 0;
    banks_[0].set = shadow;
  }

  // Committed bank with the largest eff not above seq, else the reset-loaded
  // bank, else the committed bank with the smallest eff
  uint32_t select(uint64_t seq) const {
    int best = -1;
    int oldest = -1;
    int loaded = -1;
    for (uint32_t k = 0; k < kNumBanks; k++) {
      const Bank& bank = banks_[k];
      if (!bank.valid) continue;
      if (bank.from_reset) {
        loaded = int(k);
        continue;
      }
      if (seq_diff(seq, bank.eff) >= 0 && (best < 0 || seq_diff(bank.eff, banks_[best].eff) > 0)) {
        best = int(k);
      }
      if (oldest < 0 || seq_diff(bank.eff, banks_[oldest].eff) < 0) oldest = int(k);
    }
    if (best >= 0) return uint32_t(best);
    if (loaded >= 0) return uint32_t(loaded);
    return uint32_t(oldest >= 0 ? oldest : 0);
  }

  const ConfigSet& set_for(uint64_t seq) const { return banks_[select(seq)].set; }

  // Newest committed set, or the reset-loaded set while no committed set is valid
  int newest() const {
    int best = -1;
    for (uint32_t k = 0; k < kNumBanks; k++) {
      const Bank& bank = banks_[k];
      if (!bank.valid) continue;
      if (best < 0 || (banks_[best].from_reset && !bank.from_reset) ||
          (!bank.from_reset && seq_diff(bank.eff, banks_[best].eff) > 0)) {
        best = int(k);
      }
    }
    return best;
  }

  // Bank of the next newer set, or -1. Every committed set is newer than the
  // reset-loaded one.
  int next_newer(uint32_t k) const {
    int best = -1;
    for (uint32_t j = 0; j < kNumBanks; j++) {
      const Bank& bank = banks_[j];
      if (!bank.valid || j == k || bank.from_reset) continue;
      if (!banks_[k].from_reset && seq_diff(bank.eff, banks_[k].eff) <= 0) continue;
      if (best < 0 || seq_diff(bank.eff, banks_[best].eff) < 0) best = int(j);
    }
    return best;
  }

  uint32_t valid_mask() const {
    uint32_t mask = 0;
    for (uint32_t k = 0; k < kNumBanks; k++) mask |= banks_[k].valid ? (1u << k) : 0;
    return mask;
  }

  bool any_free() const { return valid_mask() != (1u << kNumBanks) - 1; }

  Bank& bank(uint32_t k) { return banks_[k]; }
  const Bank& bank(uint32_t k) const { return banks_[k]; }

 private:
  std::array<Bank, kNumBanks> banks_;
};

}  // namespace mfrb

#endif
