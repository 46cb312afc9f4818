// Model constants and shared types

#ifndef MFRB_MODEL_TYPES_H
#define MFRB_MODEL_TYPES_H

#include <cstdint>
#include <string>
#include <vector>

#include "mfrb_state.h"

namespace mfrb {

constexpr unsigned kSeqBits = 48;
constexpr uint64_t kSeqMask = (uint64_t(1) << kSeqBits) - 1;
constexpr uint32_t kHistDepth = 16384;
constexpr uint32_t kDecDepth = 1024;
constexpr uint32_t kGapMax = 1024;
constexpr uint32_t kNumBanks = 4;
constexpr uint32_t kNumPasses = 3;
constexpr uint32_t kInBytes = 16;
constexpr uint16_t kHdrMagic = 0xFB5C;
constexpr uint8_t kHdrVersion = 0x01;
constexpr uint32_t kResyncQueueDepth = 16;
constexpr uint32_t kLagLimitMax = 1024;

// Configuration sizes
struct Sizes {
  uint32_t num_beams;
  uint32_t num_channels;
  uint32_t num_delays;
  uint32_t in_fifo_depth;
  // Overflow gap queue of each ring writer pass, read by the tests only
  uint32_t gap_queue_depth;

  uint32_t in_beats() const { return num_channels / kInBytes; }
  uint32_t ring_depth(unsigned pass) const {
    return pass == 0 ? kHistDepth : kDecDepth;
  }
  unsigned channel_shift() const {
    unsigned shift = 0;
    while ((1u << shift) < num_channels) shift++;
    return shift;
  }
};

inline Sizes small_sizes() { return Sizes{4, 64, 128, 512, 8}; }
inline Sizes full_sizes() { return Sizes{32, 1024, 2048, 4096, 1024}; }

// Sequence arithmetic modulo 2^48
inline uint64_t seq_add(uint64_t seq, int64_t delta) {
  return (seq + static_cast<uint64_t>(delta)) & kSeqMask;
}

inline int64_t seq_diff(uint64_t a, uint64_t b) {
  uint64_t d = (a - b) & kSeqMask;
  if (d & (uint64_t(1) << (kSeqBits - 1))) {
    return static_cast<int64_t>(d) - static_cast<int64_t>(uint64_t(1) << kSeqBits);
  }
  return static_cast<int64_t>(d);
}

// Pass-p positions are seq >> p and wrap at 2^(48 - p), block numbers at 2^(43 - p)
inline uint64_t pass_mask(unsigned pass) { return kSeqMask >> pass; }

inline uint64_t pass_wrap(uint64_t position, unsigned pass) { return position & pass_mask(pass); }

inline uint64_t pass_add(uint64_t position, int64_t delta, unsigned pass) {
  return (position + static_cast<uint64_t>(delta)) & pass_mask(pass);
}

inline int64_t wrap_diff(uint64_t a, uint64_t b, unsigned bits) {
  uint64_t d = (a - b) & ((uint64_t(1) << bits) - 1);
  if (d & (uint64_t(1) << (bits - 1))) {
    return static_cast<int64_t>(d) - static_cast<int64_t>(uint64_t(1) << bits);
  }
  return static_cast<int64_t>(d);
}

inline int64_t pass_diff(uint64_t a, uint64_t b, unsigned pass) {
  return wrap_diff(a, b, kSeqBits - pass);
}

// Full-rate sequence number of a pass-p position
inline uint64_t pass_seq(uint64_t position, unsigned pass) { return (position << pass) & kSeqMask; }

// Arithmetic shift right, rounding toward minus infinity
inline int64_t asr(int64_t value, unsigned shift) {
  if (shift >= 63) return value < 0 ? -1 : 0;
  return value >= 0 ? (value >> shift) : -((-value + (int64_t(1) << shift) - 1) >> shift);
}

inline int64_t clamp64(int64_t value, int64_t low, int64_t high) {
  return value < low ? low : (value > high ? high : value);
}

inline int8_t sat8(int64_t value) {
  return static_cast<int8_t>(clamp64(value, -128, 127));
}

// Item handed from ingest to the front end
struct FeItem {
  enum Kind { kSpectrum, kGap, kResync };
  Kind kind = kSpectrum;
  uint32_t beam = 0;
  uint64_t seq = 0;
  uint32_t count = 0;
  uint16_t flags = 0;
  std::vector<uint8_t> data;
};

// Output record as words on m_axis
struct Record {
  enum Kind : uint8_t { kCandidate = 1, kTrigger = 2, kResync = 3, kCutout = 4 };
  std::vector<uint64_t> words;

  uint8_t kind() const { return words.empty() ? 0 : uint8_t(words[0] >> 56); }
  uint8_t beam() const { return words.empty() ? 0 : uint8_t(words[0] >> 48); }
  uint64_t seq() const { return words.empty() ? 0 : (words[0] & kSeqMask); }
  std::string text() const;

  static uint64_t head(uint8_t kind, uint32_t beam, uint64_t seq) {
    return (uint64_t(kind) << 56) | (uint64_t(beam & 0xFF) << 48) | (seq & kSeqMask);
  }
  static Record resync(uint32_t beam, uint64_t seq, uint8_t reason, uint64_t prev_seq);
  void checkpoint(StateFile& file) { transfer(file, words); }
};

}  // namespace mfrb

#endif
