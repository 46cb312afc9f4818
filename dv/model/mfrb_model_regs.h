// Model register map and configuration set

#ifndef MFRB_MODEL_REGS_H
#define MFRB_MODEL_REGS_H

#include <array>
#include <cstdint>

namespace mfrb {

// Register offsets
namespace reg {
constexpr uint32_t kId = 0x000;
constexpr uint32_t kHwcfg = 0x004;
constexpr uint32_t kControl = 0x008;
constexpr uint32_t kStatus = 0x00C;
constexpr uint32_t kEvent = 0x010;
constexpr uint32_t kIrqEnable = 0x014;
constexpr uint32_t kLagLimit = 0x018;
constexpr uint32_t kInFifoHwm = 0x01C;
constexpr uint32_t kInFifoLevel = 0x020;
constexpr uint32_t kRfiSeed = 0x024;
constexpr uint32_t kMmWeight = 0x028;
constexpr uint32_t kMmStatus = 0x02C;
constexpr uint32_t kBeamSel = 0x030;
constexpr uint32_t kBeamExpLo = 0x034;
constexpr uint32_t kBeamExpHi = 0x038;
constexpr uint32_t kHistBase = 0x040;
constexpr uint32_t kP1Base = 0x044;
constexpr uint32_t kP2Base = 0x048;
constexpr uint32_t kCutoutRelease = 0x060;
constexpr uint32_t kCommitSeqLo = 0x080;
constexpr uint32_t kCommitSeqHi = 0x084;
constexpr uint32_t kCommit = 0x088;
constexpr uint32_t kCommitStatus = 0x08C;
constexpr uint32_t kBankEffLo = 0x090;
constexpr uint32_t kCounterFirst = 0x100;
constexpr uint32_t kCounterLast = 0x170;
constexpr uint32_t kShadowFirst = 0x200;
constexpr uint32_t kShadowEnd = 0x480;
constexpr uint32_t kShRfiClip = 0x200;
constexpr uint32_t kShRfiScale = 0x204;
constexpr uint32_t kShNormGain = 0x208;
constexpr uint32_t kShPassEn = 0x20C;
constexpr uint32_t kShInjCtrl = 0x240;
constexpr uint32_t kShInjStartLo = 0x244;
constexpr uint32_t kShInjStartHi = 0x248;
constexpr uint32_t kShInjShape = 0x24C;
constexpr uint32_t kShInjStride = 16;
constexpr uint32_t kShMask = 0x400;
}  // namespace reg

// Counter offsets
namespace cnt {
constexpr uint32_t kHdrErr = 0x100;
constexpr uint32_t kBeamErr = 0x104;
constexpr uint32_t kLenErr = 0x108;
constexpr uint32_t kDup = 0x10C;
constexpr uint32_t kJump = 0x110;
constexpr uint32_t kResync = 0x114;
constexpr uint32_t kGapSamples = 0x118;
constexpr uint32_t kLagSamples = 0x11C;
constexpr uint32_t kFlagged = 0x120;
constexpr uint32_t kBeamLost = 0x124;
constexpr uint32_t kRingOverrun = 0x128;
constexpr uint32_t kCommitRefused = 0x12C;
constexpr uint32_t kMemErr = 0x130;
constexpr uint32_t kResyncDrop = 0x134;
constexpr uint32_t kInStall = 0x138;
constexpr uint32_t kSpectra = 0x13C;
constexpr uint32_t kCandidates = 0x140;
constexpr uint32_t kBlocks = 0x16C;
constexpr uint32_t kCutoutTimeout = 0x170;
constexpr uint32_t kCount = (reg::kCounterLast - reg::kCounterFirst) / 4 + 1;
}  // namespace cnt

// Event bits
namespace ev {
constexpr uint32_t kHdrErr = 1u << 0;
constexpr uint32_t kBeamErr = 1u << 1;
constexpr uint32_t kLenErr = 1u << 2;
constexpr uint32_t kDup = 1u << 3;
constexpr uint32_t kJump = 1u << 4;
constexpr uint32_t kResync = 1u << 5;
constexpr uint32_t kGap = 1u << 6;
constexpr uint32_t kLagFill = 1u << 7;
constexpr uint32_t kBeamLost = 1u << 8;
constexpr uint32_t kRingOverrun = 1u << 9;
constexpr uint32_t kCommitRefused = 1u << 10;
constexpr uint32_t kMemErr = 1u << 11;
constexpr uint32_t kResyncDrop = 1u << 12;
constexpr uint32_t kSearchResetDone = 1u << 13;
constexpr uint32_t kFlagged = 1u << 14;
// Events that every test compares
constexpr uint32_t kFrontEndMask = 0x7FFF;
}  // namespace ev

// Status bits
namespace st {
constexpr uint32_t kSearchResetBusy = 1u << 0;
constexpr uint32_t kMmIdle = 1u << 1;
constexpr uint32_t kFifoEmpty = 1u << 2;
constexpr uint32_t kBeamLost = 1u << 3;
constexpr uint32_t kFrontEndIdle = 1u << 4;
}  // namespace st

// One configuration set as its shadow register words
class ConfigSet {
 public:
  static constexpr uint32_t kWords = (reg::kShadowEnd - reg::kShadowFirst) / 4;

  ConfigSet() { load_reset(); }

  void load_reset() {
    words_.fill(0);
    set(0x200, 0x00076A50);
    set(0x204, 0x40000010);
    set(0x208, 0x00000300);
    set(0x20C, 0x00000007);
    set(0x210, 0x00000800);
    set(0x214, 0x00000C00);
    set(0x218, 0x30100040);
    set(0x21C, 0x00000800);
    set(0x220, 0x00080040);
    set(0x224, 0x00000400);
  }

  static bool holds(uint32_t addr) {
    return addr >= reg::kShadowFirst && addr < reg::kShadowEnd;
  }

  uint32_t get(uint32_t addr) const { return words_[(addr - reg::kShadowFirst) / 4]; }
  void set(uint32_t addr, uint32_t value) { words_[(addr - reg::kShadowFirst) / 4] = value; }

  void write(uint32_t addr, uint32_t value, uint32_t strb) {
    uint32_t old = get(addr);
    for (unsigned lane = 0; lane < 4; lane++) {
      if (strb & (1u << lane)) {
        uint32_t byte_mask = 0xFFu << (8 * lane);
        old = (old & ~byte_mask) | (value & byte_mask);
      }
    }
    set(addr, old);
  }

  // RFI fields
  uint32_t clip_k() const { return get(reg::kShRfiClip) & 0xFF; }
  uint32_t mean_shift() const { return (get(reg::kShRfiClip) >> 8) & 0xF; }
  uint32_t scale_shift() const { return (get(reg::kShRfiClip) >> 12) & 0xF; }
  bool clip_en() const { return (get(reg::kShRfiClip) >> 16) & 1; }
  bool automask_en() const { return (get(reg::kShRfiClip) >> 17) & 1; }
  bool zdm_en() const { return (get(reg::kShRfiClip) >> 18) & 1; }
  uint32_t scale_min() const { return get(reg::kShRfiScale) & 0xFFFF; }
  uint32_t scale_max() const { return get(reg::kShRfiScale) >> 16; }
  bool masked(uint32_t channel) const {
    return (get(reg::kShMask + 4 * (channel / 32)) >> (channel % 32)) & 1;
  }

  // Normalization fields
  uint32_t gain() const { return get(reg::kShNormGain) & 0xFFF; }

  // Injector fields of program p
  bool inj_enable(unsigned p) const { return get(reg::kShInjCtrl + reg::kShInjStride * p) & 1; }
  uint32_t inj_beam(unsigned p) const {
    return (get(reg::kShInjCtrl + reg::kShInjStride * p) >> 8) & 0x1F;
  }
  uint64_t inj_start(unsigned p) const {
    uint64_t low = get(reg::kShInjStartLo + reg::kShInjStride * p);
    uint64_t high = get(reg::kShInjStartHi + reg::kShInjStride * p) & 0xFFFF;
    return (high << 32) | low;
  }
  uint32_t inj_trial(unsigned p) const {
    return get(reg::kShInjShape + reg::kShInjStride * p) & 0xFFF;
  }
  uint32_t inj_width(unsigned p) const {
    return (get(reg::kShInjShape + reg::kShInjStride * p) >> 12) & 0x7F;
  }
  uint32_t inj_amplitude(unsigned p) const {
    return get(reg::kShInjShape + reg::kShInjStride * p) >> 24;
  }

 private:
  std::array<uint32_t, kWords> words_;
};

}  // namespace mfrb

#endif
