// Search chain model

#ifndef MFRB_SEARCH_MODEL_H
#define MFRB_SEARCH_MODEL_H

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "be/be_model.h"
#include "fdmt/fdmt_model.h"
#include "fdmt/fdmt_tables.h"
#include "mfrb_model_banks.h"
#include "mfrb_model_frontend.h"
#include "mfrb_model_types.h"

namespace mfrb {

// Cut-out slot setup as written to the registers, bases in 4 KiB pages
struct CutoutSetup {
  uint64_t hist_base = 0x00000;
  uint64_t plane_base = 0x30000;
  uint64_t cutout_base = 0x31000;
  uint32_t slots = 16;
  uint32_t slot_pages = 0x900;
};

// Block handed to the back end, as the chain ran it
struct ChainBlock {
  uint32_t beam;
  uint32_t pass;
  uint64_t start;
  bool first;
  uint32_t bank;
};

// Front-end ring image into the FDMT model and on into the back-end model
class SearchModel {
 public:
  explicit SearchModel(const Sizes& sizes);

  const Sizes& sizes() const { return sizes_; }
  const be::Model& backend() const { return backend_; }
  const fdmt::Tables& fdmt_tables() const { return tables_; }

  void set_cutout(const CutoutSetup& setup);

  // Slots released by software, and the slot pointer carried over a search reset
  void set_release(uint32_t release) { backend_.set_release(release); }
  void set_slot_pointer(uint32_t slot) { backend_.set_slot_pointer(slot); }
  uint32_t slot_pointer() const { return backend_.slot_pointer(); }

  // Gather the boxcar S/N of every row from this full-rate sample on
  void collect_noise_from(uint64_t time) { backend_.collect_noise_from(time); }

  // Copy new ring samples and run every block that is now complete
  void poll(const RingImage& rings, const BankTable& banks);

  // Pass-0 sample as written to the history ring, zero before the epoch
  int8_t history(uint32_t beam, uint64_t index, uint32_t channel) const {
    return ring_sample(beam, 0, index, channel);
  }

  // Ring sample of any pass, zero outside what the chain still holds
  int8_t ring_sample(uint32_t beam, uint32_t pass, uint64_t index, uint32_t channel) const;
  uint64_t ring_next(uint32_t beam, uint32_t pass) const { return lane(beam, pass).next; }

  // Called with the reported rows of every block before the back end takes them
  void observe_rows(std::function<void(const be::RowBlock&)> observer) {
    observer_ = std::move(observer);
  }
  uint64_t history_epoch(uint32_t beam) const { return lane(beam, 0).epoch; }
  uint64_t history_next(uint32_t beam) const { return lane(beam, 0).next; }

  // Expected records of the back end, oldest first
  Record candidate(uint32_t beam, size_t index) const;
  Record trigger(uint32_t beam, size_t index) const;
  Record completion(size_t index) const;
  size_t candidates(uint32_t beam) const { return backend_.candidates(beam).size(); }
  size_t triggers(uint32_t beam) const { return backend_.triggers(beam).size(); }
  size_t completions() const { return backend_.cutouts().size(); }

  // An epoch change that a test saw land while cut-out index was being copied,
  // with the samples from read_end on written as zeros
  void cutout_epoch_changed(size_t index, uint64_t read_end) {
    backend_.cutout_epoch_changed(index, read_end);
  }

  const std::vector<ChainBlock>& blocks() const { return blocks_; }
  uint64_t errors() const { return errors_; }
  const std::string& first_error() const { return first_error_; }

  // The tables come from the constructor and the row observer is wiring
  void checkpoint(StateFile& file) {
    transfer_all(file, fdmt_, backend_, lanes_, blocks_, errors_, first_error_);
  }

 private:
  struct Lane {
    bool started = false;
    uint64_t epoch = 0;
    uint64_t next = 0;
    uint64_t block = 0;
    bool first = true;
    // Index of the first sample held in bytes
    uint64_t base = 0;
    std::vector<int8_t> bytes;

    void checkpoint(StateFile& file) {
      transfer_all(file, started, epoch, next, block, first, base, bytes);
    }
  };

  Lane& lane(uint32_t beam, uint32_t pass) { return lanes_[beam * kNumPasses + pass]; }
  const Lane& lane(uint32_t beam, uint32_t pass) const { return lanes_[beam * kNumPasses + pass]; }

  void copy_lane(const RingImage& rings, uint32_t beam, uint32_t pass);
  void load_banks(const BankTable& banks);
  void run_block(uint32_t beam, uint32_t pass, const RingImage& rings, const BankTable& banks);
  void error(const std::string& text);

  Sizes sizes_;
  fdmt::Tables tables_;
  fdmt::Model fdmt_;
  be::Model backend_;
  std::vector<Lane> lanes_;
  std::vector<ChainBlock> blocks_;
  std::function<void(const be::RowBlock&)> observer_;
  uint64_t errors_ = 0;
  std::string first_error_;
};

// Record words of the back-end model's results
Record candidate_record(const be::Candidate& candidate);
Record trigger_record(const be::Trigger& trigger);
Record completion_record(const be::Cutout& cutout, uint32_t status, uint32_t channels);

}  // namespace mfrb

#endif
