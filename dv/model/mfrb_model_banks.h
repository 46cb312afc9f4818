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
  uint64_t eff = 0;
  ConfigSet set;
};

class BankTable {
 public:
  void reset(const ConfigSet& shadow) {
    for (Bank& bank : banks_) bank = Bank{};
    banks_[0].valid = true;
    banks_[0].eff = 0;
    banks_[0].set = shadow;
  }

  // Valid bank with the largest eff not above seq, else the oldest valid bank
  uint32_t select(uint64_t seq) const {
    int best = -1;
    int oldest = -1;
    for (uint32_t k = 0; k < kNumBanks; k++) {
      const Bank& bank = banks_[k];
      if (!bank.valid) continue;
      if (seq_diff(seq, bank.eff) >= 0 && (best < 0 || seq_diff(bank.eff, banks_[best].eff) > 0)) {
        best = int(k);
      }
      if (oldest < 0 || seq_diff(bank.eff, banks_[oldest].eff) < 0) oldest = int(k);
    }
    return uint32_t(best >= 0 ? best : (oldest >= 0 ? oldest : 0));
  }

  const ConfigSet& set_for(uint64_t seq) const { return banks_[select(seq)].set; }

  int newest() const {
    int best = -1;
    for (uint32_t k = 0; k < kNumBanks; k++) {
      if (banks_[k].valid && (best < 0 || seq_diff(banks_[k].eff, banks_[best].eff) > 0)) {
        best = int(k);
      }
    }
    return best;
  }

  // Effective sequence number of the next newer set, or -1
  int next_newer(uint32_t k) const {
    int best = -1;
    for (uint32_t j = 0; j < kNumBanks; j++) {
      if (!banks_[j].valid || j == k) continue;
      if (seq_diff(banks_[j].eff, banks_[k].eff) <= 0) continue;
      if (best < 0 || seq_diff(banks_[j].eff, banks_[best].eff) < 0) best = int(j);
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
