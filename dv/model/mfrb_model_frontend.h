// Front-end model: RFI, normalization, decimators and input rings

#ifndef MFRB_MODEL_FRONTEND_H
#define MFRB_MODEL_FRONTEND_H

#include <cstdint>
#include <functional>
#include <utility>
#include <vector>

#include "mfrb_model_banks.h"
#include "mfrb_model_inj.h"
#include "mfrb_model_types.h"

namespace mfrb {

// Channel statistics of one beam
struct RfiBeam {
  bool valid = false;
  std::vector<uint32_t> mean;
  std::vector<uint32_t> scale;

  void checkpoint(StateFile& file) { transfer_all(file, valid, mean, scale); }
};

class RfiModel {
 public:
  explicit RfiModel(const Sizes& sizes);
  void reset();
  void invalidate(uint32_t beam) { beams_[beam].valid = false; }

  // Clean and normalize one spectrum, returns the signed samples. With
  // without_zero_dm given, also normalizes the same spectrum as it would be
  // with zero-DM off, for loss figures only.
  std::vector<int8_t> spectrum(uint32_t beam, const uint8_t* data, const ConfigSet& set,
                               uint32_t seed, std::vector<int8_t>* without_zero_dm = nullptr);

  const RfiBeam& beam(uint32_t b) const { return beams_[b]; }
  void checkpoint(StateFile& file) { transfer(file, beams_); }

 private:
  Sizes sizes_;
  std::vector<RfiBeam> beams_;
};

// Divide-free normalization of one deviation
int8_t normalize(int64_t deviation, uint32_t scale, uint32_t gain);
uint32_t reciprocal(uint32_t mantissa);
int8_t decimate(int8_t a, int8_t b);
int64_t rounded_shift(int64_t value, unsigned shift);

// One ring of one beam and pass
struct RingTrack {
  bool started = false;
  uint64_t epoch = 0;
  uint64_t next = 0;
  std::vector<int8_t> bytes;

  void checkpoint(StateFile& file) { transfer_all(file, started, epoch, next, bytes); }
};

// Missing full-rate samples of a beam (gap, lag fill or upstream flag), end exclusive
struct GapSpan {
  uint64_t first = 0;
  uint64_t end = 0;
};

class RingImage {
 public:
  explicit RingImage(const Sizes& sizes);
  void reset();
  void start(uint32_t beam, uint64_t seq);
  void write(uint32_t beam, unsigned pass, uint64_t index, const int8_t* samples);

  // Missing samples inserted into a beam, recent ones only
  void mark_gap(uint32_t beam, uint64_t first, uint64_t count);
  const std::vector<GapSpan>& gaps(uint32_t beam) const { return gaps_[beam]; }

  const RingTrack& track(uint32_t beam, unsigned pass) const {
    return tracks_[beam * kNumPasses + pass];
  }
  uint64_t valid_from(uint32_t beam, unsigned pass) const;
  int8_t sample(uint32_t beam, unsigned pass, uint64_t index, uint32_t channel) const;
  uint64_t order_errors() const { return order_errors_; }
  void checkpoint(StateFile& file) { transfer_all(file, tracks_, gaps_, order_errors_); }

 private:
  Sizes sizes_;
  std::vector<RingTrack> tracks_;
  std::vector<std::vector<GapSpan>> gaps_;
  uint64_t order_errors_ = 0;
};

// Decimators of passes 1 and 2 for every beam
class DecimModel {
 public:
  explicit DecimModel(const Sizes& sizes, RingImage& rings);
  void reset();
  void restart(uint32_t beam);
  void sample(uint32_t beam, uint64_t seq, const int8_t* samples);
  void checkpoint(StateFile& file) { transfer(file, pending_); }

 private:
  struct Pending {
    bool valid = false;
    uint64_t index = 0;
    std::vector<int8_t> samples;

    void checkpoint(StateFile& file) { transfer_all(file, valid, index, samples); }
  };

  void feed(uint32_t beam, unsigned pass, uint64_t index, const int8_t* samples);

  Sizes sizes_;
  RingImage& rings_;
  std::vector<Pending> pending_;
};

// The chain from ingest items to ring bytes
class FrontEndModel {
 public:
  // Sees every normalized spectrum before and after the injector
  using Tap = std::function<void(uint32_t beam, uint64_t seq, const std::vector<int8_t>& before,
                                 const std::vector<int8_t>& after)>;

  // Sees every normalized spectrum as it would be with zero-DM off
  using ZeroDmTap =
      std::function<void(uint32_t beam, uint64_t seq, const std::vector<int8_t>& without)>;

  explicit FrontEndModel(const Sizes& sizes);
  void reset();
  void item(const FeItem& item, const BankTable& banks, uint32_t rfi_seed);
  void set_tap(Tap tap) { tap_ = std::move(tap); }
  void set_zero_dm_tap(ZeroDmTap tap) { zero_dm_tap_ = std::move(tap); }

  const RingImage& rings() const { return rings_; }
  const RfiModel& rfi() const { return rfi_; }
  uint64_t spectra() const { return spectra_; }
  uint64_t missing() const { return missing_; }

  // The taps are wiring and stay as the test set them
  void checkpoint(StateFile& file) {
    transfer_all(file, rfi_, rings_, decim_, without_zero_dm_, zeros_, spectra_, missing_);
  }

 private:
  void missing_sample(uint32_t beam, uint64_t seq);

  Sizes sizes_;
  RfiModel rfi_;
  RingImage rings_;
  DecimModel decim_;
  InjectorModel inj_;
  Tap tap_;
  ZeroDmTap zero_dm_tap_;
  std::vector<int8_t> without_zero_dm_;
  std::vector<int8_t> zeros_;
  uint64_t spectra_ = 0;
  uint64_t missing_ = 0;
};

}  // namespace mfrb

#endif
