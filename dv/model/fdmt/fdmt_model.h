// FDMT block model with history and rings

#ifndef MFRB_FDMT_MODEL_H
#define MFRB_FDMT_MODEL_H

#include <array>
#include <cstdint>
#include <vector>

#include "../mfrb_state.h"
#include "fdmt_tables.h"

namespace mfrb::fdmt {

uint8_t encode(int32_t word, uint32_t code_scale);
int32_t decode(uint8_t code, uint32_t code_scale);

using RowSamples = std::array<int16_t, kBlock>;
using RowValues = std::array<int32_t, kBlock>;

// Reported rows of one block and the ring slots it wrote
struct BlockResult {
  std::vector<uint32_t> trial;
  std::vector<RowSamples> rows;
  std::vector<std::vector<uint8_t>> slots;
  bool linear = true;
};

class Model {
 public:
  Model(const Tables& tables, uint32_t beams);

  // Forget every history and ring, as after a hard reset
  void reset();

  // Run block b of a beam and pass; input holds INPUT_OVERLAP + 32
  // spectra, oldest first, already zeroed where the reader zeroes them
  BlockResult run(uint32_t beam, uint32_t pass, uint64_t block, bool first,
                  const std::vector<int8_t>& input);

  // Ring slot as the model last wrote it, and the block that wrote it
  const std::vector<uint8_t>& slot(uint32_t beam, uint32_t pass, uint32_t iteration,
                                   uint32_t index) const;
  int64_t slot_block(uint32_t beam, uint32_t pass, uint32_t iteration, uint32_t index) const;

  const Tables& tables() const { return tables_; }

  void checkpoint(StateFile& file) { transfer_all(file, states_, prev_, next_, column_, fresh_); }

 private:
  struct State {
    bool valid = false;
    uint64_t first_block = 0;
    // Last block of every on-chip high row, by iteration
    std::vector<std::vector<RowValues>> history;
    std::vector<bool> history_written;
    // Ring slots of every off-chip iteration
    std::vector<std::vector<std::vector<uint8_t>>> ring;
    std::vector<std::vector<int64_t>> ring_block;

    void checkpoint(StateFile& file) {
      transfer_all(file, valid, first_block, history, history_written, ring, ring_block);
    }
  };

  State& state(uint32_t beam, uint32_t pass) { return states_[beam * kPasses + pass]; }
  const State& state(uint32_t beam, uint32_t pass) const { return states_[beam * kPasses + pass]; }

  const Tables& tables_;
  uint32_t beams_;
  std::vector<State> states_;

  // First row of every sub-band in the flat row buffers, and the decoded value
  // of every code, by pass and iteration
  std::vector<std::vector<std::vector<uint32_t>>> sub_offset_;
  std::vector<std::vector<std::array<int32_t, 256>>> decoded_;

  // Code of every magnitude below 2^16, by code scale
  std::vector<std::vector<uint8_t>> magnitude_code_;
  static uint8_t encode_word(int32_t word, uint32_t code_scale, const uint8_t* table);

  // Row buffers reused from block to block
  std::vector<RowValues> prev_;
  std::vector<RowValues> next_;
  std::vector<int32_t> column_;
  std::vector<uint8_t> fresh_;
};

}  // namespace mfrb::fdmt

#endif
