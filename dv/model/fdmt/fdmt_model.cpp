// FDMT block model with history and rings

#include "fdmt_model.h"

#include <algorithm>
#include <cstdlib>
#include <stdexcept>
#include <string>

namespace mfrb::fdmt {

namespace {

// Block numbers of pass p wrap at 2^(43 - p)
constexpr uint32_t kBlockBits = 43;

uint64_t block_mask(uint32_t pass) { return (uint64_t{1} << (kBlockBits - pass)) - 1; }

int64_t block_diff(uint64_t a, uint64_t b, uint32_t pass) {
  const uint64_t d = (a - b) & block_mask(pass);
  const uint64_t sign = uint64_t{1} << (kBlockBits - pass - 1);
  return (d & sign) ? int64_t(d) - int64_t(sign << 1) : int64_t(d);
}

uint32_t ring_slot(int64_t count, uint32_t depth) {
  const int64_t slot = count % int64_t{depth};
  return static_cast<uint32_t>(slot < 0 ? slot + depth : slot);
}

}  // namespace

uint8_t encode(int32_t word, uint32_t code_scale) {
  const uint64_t magnitude = static_cast<uint64_t>(word < 0 ? -int64_t{word} : word);
  uint32_t exponent = kCodeExpMax;
  uint32_t mantissa = 15;
  for (uint32_t e = 1; e <= kCodeExpMax; ++e) {
    // Round a tie to the even level. Rounding ties up would move every word
    // away from zero by half a word on average, which raises the row noise
    // more than a bright pulse.
    const uint32_t shift = code_scale + e - 1;
    const uint64_t round = shift ? (uint64_t{1} << (shift - 1)) - 1 + ((magnitude >> shift) & 1) : 0;
    const uint64_t q = (magnitude + round) >> shift;
    if (q < 32) {
      exponent = (e == 1 && q < 16) ? 0 : e;
      mantissa = static_cast<uint32_t>(exponent == 0 ? q : q - 16);
      break;
    }
  }
  const bool negative = word < 0 && (exponent != 0 || mantissa != 0);
  return static_cast<uint8_t>((negative ? 0x80 : 0) | (exponent << 4) | mantissa);
}

int32_t decode(uint8_t code, uint32_t code_scale) {
  const uint32_t mantissa = code & 15;
  const uint32_t exponent = (code >> 4) & 7;
  const int32_t magnitude = exponent == 0 ? mantissa : (16 + mantissa) << (exponent - 1);
  const int32_t word = (code & 0x80) ? -magnitude : magnitude;
  return word * (1 << code_scale);
}

Model::Model(const Tables& tables, uint32_t beams) : tables_(tables), beams_(beams) {
  sub_offset_.resize(kPasses);
  decoded_.resize(kPasses);
  for (uint32_t p = 0; p < kPasses; ++p) {
    const Pass& pass = tables_.pass(p);
    sub_offset_[p].resize(pass.iter.size());
    decoded_[p].resize(pass.iter.size());
    for (uint32_t i = 0; i < pass.iter.size(); ++i) {
      uint32_t rows = 0;
      for (const SubBand& sub : pass.iter[i].subs) {
        sub_offset_[p][i].push_back(rows);
        rows += sub.count;
      }
      sub_offset_[p][i].push_back(rows);
      for (uint32_t code = 0; code < 256; ++code)
        decoded_[p][i][code] = decode(static_cast<uint8_t>(code), pass.iter[i].code);

      // Tabulate the codes of each scale that an off-chip iteration uses
      const uint32_t scale = pass.iter[i].code;
      if (i == 0 || pass.iter[i].onchip) continue;
      if (magnitude_code_.size() <= scale) magnitude_code_.resize(scale + 1);
      if (!magnitude_code_[scale].empty()) continue;
      magnitude_code_[scale].resize(65536);
      for (int32_t m = 0; m < 65536; ++m) magnitude_code_[scale][size_t(m)] = encode(m, scale);
    }
  }
  reset();
}

uint8_t Model::encode_word(int32_t word, uint32_t code_scale, const uint8_t* table) {
  const int64_t magnitude = word < 0 ? -int64_t{word} : word;
  if (magnitude >= 65536) return encode(word, code_scale);
  const uint8_t code = table[magnitude];
  return (word < 0 && (code & 0x7F) != 0) ? uint8_t(code | 0x80) : code;
}

void Model::reset() {
  states_.assign(beams_ * kPasses, {});
  for (uint32_t beam = 0; beam < beams_; ++beam) {
    for (uint32_t p = 0; p < kPasses; ++p) {
      State& st = state(beam, p);
      const Pass& pass = tables_.pass(p);
      st.history.assign(pass.iter.size(), {});
      st.history_written.assign(pass.iter.size(), false);
      st.ring.assign(pass.iter.size(), {});
      st.ring_block.assign(pass.iter.size(), {});
      for (uint32_t i = 1; i < pass.iter.size(); ++i) {
        const Iteration& it = pass.iter[i];
        if (it.onchip) {
          st.history[i].assign(it.high.size(), RowValues{});
        } else {
          st.ring[i].assign(it.ring_depth, std::vector<uint8_t>(it.ring_slot_bytes, 0));
          st.ring_block[i].assign(it.ring_depth, -1);
        }
      }
    }
  }
}

BlockResult Model::run(uint32_t beam, uint32_t pass_index, uint64_t block, bool first,
                       const std::vector<int8_t>& input) {
  const Pass& pass = tables_.pass(pass_index);
  const uint32_t channels = tables_.channels();
  const uint32_t overlap = tables_.input_overlap();
  const uint32_t top = tables_.iterations();
  if (input.size() != (overlap + kBlock) * channels)
    throw std::runtime_error("fdmt model: input block has the wrong size");

  State& st = state(beam, pass_index);
  block &= block_mask(pass_index);
  if (first) {
    st.valid = true;
    st.first_block = block;
    for (uint32_t i = 0; i <= top; ++i) st.history_written[i] = false;
  }
  if (!st.valid) throw std::runtime_error("fdmt model: block without a first block");
  const int64_t since_first = block_diff(block, st.first_block, pass_index);

  BlockResult result;
  result.slots.assign(top + 1, {});
  const std::vector<std::vector<uint32_t>>& offsets = sub_offset_[pass_index];

  // Form the running sums of iteration 0 from prefix sums of each channel
  const Iteration& it0 = pass.iter[0];
  const uint32_t span = overlap + kBlock;
  prev_.assign(offsets[0].back(), RowValues{});
  column_.assign(span + 1, 0);
  for (uint32_t c = 0; c < channels; ++c) {
    const SubBand& sub = it0.subs[c];
    for (uint32_t x = 0; x < span; ++x) column_[x + 1] = column_[x] + input[size_t(x) * channels + c];
    for (uint32_t k = 0; k < sub.count; ++k) {
      const uint32_t m = sub.first + k;
      RowValues& row = prev_[offsets[0][c] + k];
      for (uint32_t j = 0; j < kBlock; ++j) row[j] = column_[overlap + j + 1] - column_[overlap + j - m];
    }
  }

  for (uint32_t i = 1; i <= top; ++i) {
    const Iteration& it = pass.iter[i];
    const Iteration& below = pass.iter[i - 1];
    const uint32_t depth = it.ring_depth;

    // Count slots on from the first block, so that they go on without a jump
    // where the block number wraps and the depth does not divide 2^(43 - p)
    const int64_t first_slot = it.onchip ? 0 : int64_t(st.first_block % depth);
    const std::vector<uint32_t>& at = offsets[i];
    const std::vector<uint32_t>& from = offsets[i - 1];
    next_.resize(at.back());

    // Encode this block's high rows once, as the ring slot will hold them
    if (!it.onchip) {
      fresh_.assign(it.ring_slot_bytes, 0);
      const uint8_t* table = magnitude_code_[it.code].data();
      for (uint32_t s = 0; s < it.subs.size(); ++s) {
        const uint32_t high_rows = below.subs[2 * s + 1].count;
        for (uint32_t r = 0; r < high_rows; ++r) {
          const RowValues& row = prev_[from[2 * s + 1] + r];
          uint8_t* tile = &fresh_[kTileBytes * (it.subs[s].high_base + r)];
          for (uint32_t j = 0; j < kBlock; ++j) tile[j] = encode_word(row[j], it.code, table);
        }
      }
    }

    // Combine each pair of halves
    const std::array<int32_t, 256>& value_of = decoded_[pass_index][i];
    bool wide = false;
    for (uint32_t s = 0; s < it.subs.size(); ++s) {
      const SubBand& sub = it.subs[s];
      const SubBand& low = below.subs[2 * s];
      const SubBand& high = below.subs[2 * s + 1];
      for (uint32_t k = 0; k < sub.count; ++k) {
        const uint32_t d = sub.first + k;
        const uint32_t lo = tables_.split(i, s, d);
        const uint32_t r = d - lo - high.first;
        const uint32_t h = sub.high_base + r;
        const RowValues& low_row = prev_[from[2 * s] + (lo - low.first)];
        const RowValues& high_row = prev_[from[2 * s + 1] + r];
        RowValues& out = next_[at[s] + k];
        const uint32_t lead = lo < kBlock ? lo : kBlock;

        if (it.onchip) {
          if (lo > 0 && st.history_written[i] && lo > it.high[h].lag_max)
            throw std::runtime_error("fdmt model: lag beyond Lmax");
          const RowValues& older = st.history[i][h];
          for (uint32_t j = 0; j < lead; ++j)
            out[j] = low_row[j] + (st.history_written[i] ? older[kBlock + j - lo] : 0);
          for (uint32_t j = lead; j < kBlock; ++j) out[j] = low_row[j] + high_row[j - lo];
          continue;
        }

        // Codes of the high row, from earlier ring slots ahead of this block's own.
        // Samples of one lag are contiguous in their tile, so copy them as a run.
        std::array<uint8_t, kBlock> codes{};
        for (uint32_t j = 0; j < lead;) {
          const uint32_t lag = (kBlock - 1 + lo - j) / kBlock;
          const uint32_t stop = std::min(lead, kBlock + lo - kBlock * lag);
          if (lag < it.high[h].slot_first || lag > it.high[h].slot_last)
            throw std::runtime_error("fdmt model: read outside the tile slots");
          if (int64_t{lag} <= since_first) {
            const uint64_t source = (block - lag) & block_mask(pass_index);
            const uint32_t slot = ring_slot(first_slot + since_first - lag, depth);
            if (st.ring_block[i][slot] != int64_t(source))
              throw std::runtime_error("fdmt model: ring slot holds another block");
            const uint8_t* tile = st.ring[i][slot].data() + kTileBytes * h;
            std::copy(tile + (j + kBlock * lag - lo), tile + (stop + kBlock * lag - lo), codes.begin() + j);
          }
          j = stop;
        }
        const uint8_t* own = &fresh_[kTileBytes * h];
        for (uint32_t j = lead; j < kBlock; ++j) codes[j] = own[j - lo];

        for (uint32_t j = 0; j < kBlock; ++j) {
          wide |= (codes[j] & 0x60) != 0;
          int64_t value = int64_t{low_row[j]} + value_of[codes[j]];
          if (it.shift) value = (value + 1) >> 1;
          if (value >= kWordLimit || value < -kWordLimit)
            throw std::runtime_error("fdmt model: word out of range in iteration " + std::to_string(i));
          out[j] = static_cast<int32_t>(value);
        }
      }
    }
    if (wide) result.linear = false;

    // Keep this block's high rows for the next block
    if (it.onchip) {
      for (uint32_t s = 0; s < it.subs.size(); ++s)
        for (uint32_t r = 0; r < below.subs[2 * s + 1].count; ++r)
          st.history[i][it.subs[s].high_base + r] = prev_[from[2 * s + 1] + r];
      st.history_written[i] = true;
    } else {
      const uint32_t slot = ring_slot(first_slot + since_first, depth);
      st.ring[i][slot] = fresh_;
      st.ring_block[i][slot] = int64_t(block);
      result.slots[i] = fresh_;
    }
    prev_.swap(next_);
  }

  // Report the rows of the last iteration
  const SubBand& last = pass.iter[top].subs[0];
  for (uint32_t k = 0; k < last.count; ++k) {
    RowSamples row;
    for (uint32_t j = 0; j < kBlock; ++j) row[j] = static_cast<int16_t>(prev_[k][j]);
    result.trial.push_back(tables_.trial(pass_index, last.first + k));
    result.rows.push_back(row);
  }
  return result;
}

const std::vector<uint8_t>& Model::slot(uint32_t beam, uint32_t pass, uint32_t iteration,
                                        uint32_t index) const {
  return state(beam, pass).ring[iteration][index];
}

int64_t Model::slot_block(uint32_t beam, uint32_t pass, uint32_t iteration, uint32_t index) const {
  return state(beam, pass).ring_block[iteration][index];
}

}  // namespace mfrb::fdmt
