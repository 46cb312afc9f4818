// FDMT block model with history and rings

#include "fdmt_model.h"

#include <cstdlib>
#include <stdexcept>
#include <string>

namespace mfrb::fdmt {

uint8_t encode(int32_t word, uint32_t code_scale) {
  const uint64_t magnitude = static_cast<uint64_t>(word < 0 ? -int64_t{word} : word);
  uint32_t exponent = kCodeExpMax;
  uint32_t mantissa = 15;
  for (uint32_t e = 1; e <= kCodeExpMax; ++e) {
    const uint32_t shift = code_scale + e - 1;
    const uint64_t round = shift ? (uint64_t{1} << (shift - 1)) : 0;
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

Model::Model(const Tables& tables, uint32_t beams) : tables_(tables), beams_(beams) { reset(); }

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
  if (first) {
    st.valid = true;
    st.first_block = block;
    for (uint32_t i = 0; i <= top; ++i) st.history_written[i] = false;
  }
  if (!st.valid) throw std::runtime_error("fdmt model: block without a first block");

  BlockResult result;
  result.slots.assign(top + 1, {});

  // Rows of the previous and current iteration, per sub-band and row
  std::vector<std::vector<RowValues>> prev;
  std::vector<std::vector<RowValues>> next;

  // Form the running sums of iteration 0
  const Iteration& it0 = pass.iter[0];
  prev.assign(it0.subs.size(), {});
  for (uint32_t c = 0; c < channels; ++c) {
    const SubBand& sub = it0.subs[c];
    prev[c].assign(sub.count, RowValues{});
    for (uint32_t k = 0; k < sub.count; ++k) {
      const uint32_t m = sub.first + k;
      for (uint32_t j = 0; j < kBlock; ++j) {
        int32_t sum = 0;
        for (uint32_t back = 0; back <= m; ++back)
          sum += input[(overlap + j - back) * channels + c];
        prev[c][k][j] = sum;
      }
    }
  }

  for (uint32_t i = 1; i <= top; ++i) {
    const Iteration& it = pass.iter[i];
    const uint32_t depth = it.ring_depth;
    next.assign(it.subs.size(), {});

    // Combine each pair of halves
    for (uint32_t s = 0; s < it.subs.size(); ++s) {
      const SubBand& sub = it.subs[s];
      const SubBand& low = pass.iter[i - 1].subs[2 * s];
      const SubBand& high = pass.iter[i - 1].subs[2 * s + 1];
      next[s].assign(sub.count, RowValues{});
      for (uint32_t k = 0; k < sub.count; ++k) {
        const uint32_t d = sub.first + k;
        const uint32_t lo = tables_.split(i, s, d);
        const uint32_t r = d - lo - high.first;
        const uint32_t h = sub.high_base + r;
        const RowValues& low_row = prev[2 * s][lo - low.first];
        const RowValues& high_row = prev[2 * s + 1][r];
        for (uint32_t j = 0; j < kBlock; ++j) {
          const int64_t t = int64_t{j} - lo;
          if (it.onchip) {
            int32_t value = 0;
            if (t >= 0) {
              value = high_row[t];
            } else if (st.history_written[i]) {
              if (-t > it.high[h].lag_max) throw std::runtime_error("fdmt model: lag beyond Lmax");
              value = st.history[i][h][kBlock + t];
            }
            next[s][k][j] = low_row[j] + value;
            continue;
          }

          uint8_t code = 0;
          if (t >= 0) {
            code = encode(high_row[t], it.code);
          } else {
            const uint32_t lag = static_cast<uint32_t>((kBlock - 1 - t) / kBlock);
            if (lag < it.high[h].slot_first || lag > it.high[h].slot_last)
              throw std::runtime_error("fdmt model: read outside the tile slots");
            if (lag <= block && block - lag >= st.first_block) {
              const uint64_t source = block - lag;
              const uint32_t slot = static_cast<uint32_t>(source % depth);
              if (st.ring_block[i][slot] != int64_t(source))
                throw std::runtime_error("fdmt model: ring slot holds another block");
              code = st.ring[i][slot][kTileBytes * h + (t + int64_t{kBlock} * lag)];
            }
          }
          if (((code >> 4) & 7) > 1) result.linear = false;
          int64_t value = int64_t{low_row[j]} + decode(code, it.code);
          if (it.shift) value = (value + 1) >> 1;
          if (value >= kWordLimit || value < -kWordLimit)
            throw std::runtime_error("fdmt model: word out of range in iteration " + std::to_string(i));
          next[s][k][j] = static_cast<int32_t>(value);
        }
      }
    }

    // Keep this block's high rows for the next block
    if (it.onchip) {
      for (uint32_t s = 0; s < it.subs.size(); ++s)
        for (uint32_t r = 0; r < prev[2 * s + 1].size(); ++r)
          st.history[i][it.subs[s].high_base + r] = prev[2 * s + 1][r];
      st.history_written[i] = true;
    } else {
      const uint32_t slot = static_cast<uint32_t>(block % depth);
      std::vector<uint8_t>& bytes = st.ring[i][slot];
      std::fill(bytes.begin(), bytes.end(), 0);
      for (uint32_t s = 0; s < it.subs.size(); ++s)
        for (uint32_t r = 0; r < prev[2 * s + 1].size(); ++r)
          for (uint32_t j = 0; j < kBlock; ++j)
            bytes[kTileBytes * (it.subs[s].high_base + r) + j] = encode(prev[2 * s + 1][r][j], it.code);
      st.ring_block[i][slot] = int64_t(block);
      result.slots[i] = bytes;
    }
    prev.swap(next);
  }

  // Report the rows of the last iteration
  const SubBand& last = pass.iter[top].subs[0];
  for (uint32_t k = 0; k < last.count; ++k) {
    RowSamples row;
    for (uint32_t j = 0; j < kBlock; ++j) row[j] = static_cast<int16_t>(prev[0][k][j]);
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
