// FDMT geometry and number formats

#include "fdmt_tables.h"

#include <algorithm>
#include <cmath>
#include <sstream>
#include <stdexcept>

namespace mfrb::fdmt {

namespace {

const uint32_t kOnchipLast[kPasses] = {4, 3, 3};

uint32_t ceil_log2(uint64_t value) {
  uint32_t bits = 0;
  while ((uint64_t{1} << bits) < value) ++bits;
  return bits;
}

uint32_t ceil_div(uint64_t value, uint64_t step) {
  return static_cast<uint32_t>((value + step - 1) / step);
}

void require(bool condition, const std::string& what) {
  if (!condition) throw std::runtime_error("fdmt tables: " + what);
}

}  // namespace

uint64_t code_error(uint64_t magnitude, uint32_t code_scale) {
  for (uint32_t e = 1; e <= kCodeExpMax; ++e) {
    const uint32_t shift = code_scale + e - 1;
    const uint64_t round = shift ? (uint64_t{1} << (shift - 1)) : 0;
    if (((magnitude + round) >> shift) < 32) {
      if (e == 1) return (uint64_t{1} << code_scale) >> 1;
      return uint64_t{1} << (code_scale + e - 2);
    }
  }
  return magnitude - (uint64_t{1984} << code_scale);
}

Tables Tables::named(const std::string& config) {
  if (config == "small") return Tables(4, 64, 128);
  if (config == "full") return Tables(32, 1024, 2048);
  if (config == "full4") return Tables(4, 1024, 2048);
  throw std::runtime_error("unknown configuration " + config);
}

Tables::Tables(uint32_t beams, uint32_t channels, uint32_t delays)
    : beams_(beams), channels_(channels), delays_(delays) {
  iterations_ = ceil_log2(channels);
  require((1u << iterations_) == channels, "channel count must be a power of two");

  // Split ratio of every sub-band
  const double df = (kBandHighMhz - kBandLowMhz) / channels;
  ratio_.assign(iterations_ + 1, {});
  for (uint32_t i = 1; i <= iterations_; ++i) {
    for (uint32_t s = 0; s < (channels >> i); ++s) {
      const double f_a = kBandLowMhz + s * std::ldexp(1.0, i) * df;
      const double f_m = f_a + std::ldexp(1.0, i - 1) * df;
      const double f_b = f_a + std::ldexp(1.0, i) * df;
      const double r = (std::pow(f_a, -2) - std::pow(f_m, -2)) /
                       (std::pow(f_a, -2) - std::pow(f_b, -2));
      ratio_[i].push_back(static_cast<uint32_t>(std::floor(r * std::ldexp(1.0, kFracBits) + 0.5)));
    }
  }

  for (uint32_t p = 0; p < kPasses; ++p) {
    build_rows(p);
    build_lags(p);
    build_formats(p);
  }
  build_layout();
}

uint32_t Tables::split(uint32_t i, uint32_t s, uint32_t d) const {
  const uint64_t a = uint64_t{d} * ratio_[i][s] + (uint64_t{1} << (kFracBits - 1));
  return static_cast<uint32_t>(a >> kFracBits);
}

uint32_t Tables::trial(uint32_t p, uint32_t d) const {
  if (p == 0) return d;
  const uint32_t base = (p == 1) ? delays_ : delays_ + delays_ / 2;
  return base + d - delays_ / 2;
}

void Tables::build_rows(uint32_t p) {
  Pass& pass = passes_[p];
  pass.onchip_last = kOnchipLast[p];
  pass.reported_first = (p == 0) ? 0 : delays_ / 2;
  pass.iter.assign(iterations_ + 1, {});
  for (uint32_t i = 0; i <= iterations_; ++i) {
    pass.iter[i].onchip = i <= pass.onchip_last;
    pass.iter[i].subs.assign(channels_ >> i, {});
  }

  // Walk the needed rows down from the reported ones
  SubBand& top = pass.iter[iterations_].subs[0];
  top.first = pass.reported_first;
  top.count = delays_ - pass.reported_first;
  for (uint32_t i = iterations_; i >= 1; --i) {
    for (uint32_t s = 0; s < (channels_ >> i); ++s) {
      SubBand& sub = pass.iter[i].subs[s];
      const uint32_t a = sub.first;
      const uint32_t b = sub.first + sub.count - 1;
      sub.ratio = ratio_[i][s];
      sub.start = a * sub.ratio + (1u << (kFracBits - 1));
      require(uint64_t{b} * sub.ratio + (1u << (kFracBits - 1)) < (uint64_t{1} << 31),
              "split accumulator reaches 2^31");
      for (uint32_t d = a + 1; d <= b; ++d) {
        const uint32_t step = split(i, s, d) - split(i, s, d - 1);
        require(step <= 1, "split steps by more than one");
      }
      SubBand& low = pass.iter[i - 1].subs[2 * s];
      SubBand& high = pass.iter[i - 1].subs[2 * s + 1];
      low.first = split(i, s, a);
      low.count = split(i, s, b) - low.first + 1;
      high.first = a - split(i, s, a);
      high.count = (b - split(i, s, b)) - high.first + 1;
    }
  }

  // Term counts, row bases, adds and widths from the bottom up
  for (uint32_t i = 0; i <= iterations_; ++i) {
    Iteration& it = pass.iter[i];
    uint32_t width_bits = 0;
    for (uint32_t s = 0; s < it.subs.size(); ++s) {
      SubBand& sub = it.subs[s];
      sub.row_base = it.rows;
      it.rows += sub.count;
      sub.terms.resize(sub.count);
      for (uint32_t k = 0; k < sub.count; ++k) {
        const uint32_t d = sub.first + k;
        if (i == 0) {
          sub.terms[k] = d + 1;
        } else {
          const SubBand& low = pass.iter[i - 1].subs[2 * s];
          const SubBand& high = pass.iter[i - 1].subs[2 * s + 1];
          const uint32_t lo = split(i, s, d);
          sub.terms[k] = low.terms[lo - low.first] + high.terms[d - lo - high.first];
        }
        width_bits = std::max(width_bits, 8 + ceil_log2(sub.terms[k]));
      }
      if (i == 0) {
        it.adds += sub.first + sub.count - 1;
        input_overlap_ = std::max(input_overlap_, sub.first + sub.count - 1);
      }
    }
    if (i > 0) it.adds = it.rows;
    it.width = it.onchip ? width_bits : kWordBits;
  }
}

void Tables::build_lags(uint32_t p) {
  Pass& pass = passes_[p];
  for (uint32_t i = 1; i <= iterations_; ++i) {
    Iteration& it = pass.iter[i];
    for (uint32_t s = 0; s < it.subs.size(); ++s) {
      SubBand& sub = it.subs[s];
      const SubBand& high = pass.iter[i - 1].subs[2 * s + 1];
      sub.high_base = static_cast<uint32_t>(it.high.size());
      std::vector<HighRow> rows(high.count);
      std::vector<bool> seen(high.count, false);
      for (uint32_t d = sub.first; d < sub.first + sub.count; ++d) {
        const uint32_t lo = split(i, s, d);
        const uint32_t r = d - lo - high.first;
        if (!seen[r]) {
          rows[r].lag_min = lo;
          rows[r].lag_max = lo;
          seen[r] = true;
        }
        rows[r].lag_min = std::min(rows[r].lag_min, lo);
        rows[r].lag_max = std::max(rows[r].lag_max, lo);
      }
      for (uint32_t r = 0; r < high.count; ++r) {
        require(seen[r], "a high row is never read");
        rows[r].terms = high.terms[r];
        rows[r].width = 8 + ceil_log2(rows[r].terms);
        it.lag_max = std::max(it.lag_max, rows[r].lag_max);
        it.high.push_back(rows[r]);
      }
    }
    if (it.onchip) require(it.lag_max <= kBlock, "on-chip lag beyond one block");
  }
}

void Tables::build_formats(uint32_t p) {
  Pass& pass = passes_[p];
  uint64_t grow = 0;
  uint32_t scale = 0;
  uint64_t linear = 0;
  uint64_t full = 0;
  for (uint32_t i = pass.onchip_last + 1; i <= iterations_; ++i) {
    Iteration& it = pass.iter[i];
    const uint32_t s_in = scale;

    // Code scale from the mean term count of the high rows
    uint64_t high_max = 0;
    double high_sum = 0.0;
    uint32_t high_min = UINT32_MAX;
    for (const HighRow& row : it.high) {
      high_max = std::max<uint64_t>(high_max, row.terms);
      high_min = std::min(high_min, row.terms);
      high_sum += row.terms;
    }
    const double mean = high_sum / it.high.size();
    const double level = std::log2(kNormSigma * std::sqrt(mean) / (kCodeSigma * std::ldexp(1.0, s_in)));
    it.code = static_cast<uint32_t>(std::max(0.0, std::floor(level + 0.5)));
    const double lsb = std::ldexp(1.0, s_in + it.code);
    it.code_sigma_min = kNormSigma * std::sqrt(double(high_min)) / lsb;
    it.code_sigma_max = kNormSigma * std::sqrt(double(high_max)) / lsb;

    // Largest high word and its code error
    const uint64_t peak = (128 * high_max + grow) >> s_in;
    const uint64_t peak_error = code_error(peak, it.code);
    const bool saturated = peak >= (uint64_t{2016} << it.code);
    const uint64_t up = saturated ? 0 : peak_error;

    // Smallest shift that keeps the words in range
    uint64_t terms_max = 0;
    for (const SubBand& sub : it.subs)
      for (uint32_t n : sub.terms) terms_max = std::max<uint64_t>(terms_max, n);
    uint64_t next_grow = 0;
    uint32_t shift = 0;
    for (; shift <= 1; ++shift) {
      const uint64_t round = shift ? (uint64_t{1} << (s_in + shift - 1)) : 0;
      next_grow = 2 * grow + (up << s_in) + round;
      if (((128 * terms_max + next_grow) >> (s_in + shift)) < uint64_t(kWordLimit)) break;
    }
    require(shift <= 1, "one shift is not enough");
    it.shift = shift;
    it.scale = s_in + shift;
    const uint64_t round = shift ? (uint64_t{1} << (it.scale - 1)) : 0;
    linear = 2 * linear + ((((uint64_t{1} << it.code) >> 1)) << s_in) + round;
    full = 2 * full + (peak_error << s_in) + round;
    grow = next_grow;
    scale = it.scale;
  }
  pass.bound_linear = linear;
  pass.bound_full = full;

  for (uint32_t i = 0; i <= iterations_; ++i) {
    if (i <= pass.onchip_last) pass.adds_onchip += pass.iter[i].adds;
    else pass.adds_offchip += pass.iter[i].adds;
  }
}

void Tables::build_layout() {
  uint32_t hist_index = 0;
  uint32_t ring_index = 0;
  uint32_t hist_word = 0;
  uint32_t ring_byte = 0;
  uint32_t sub_index = 0;
  for (uint32_t p = 0; p < kPasses; ++p) {
    Pass& pass = passes_[p];
    for (uint32_t i = 0; i <= iterations_; ++i) {
      Iteration& it = pass.iter[i];
      it.sub_base = sub_index;
      sub_index += static_cast<uint32_t>(it.subs.size());
      if (i == 0) continue;

      // History words of the on-chip high rows
      if (it.onchip) {
        it.high_base = hist_index;
        hist_index += static_cast<uint32_t>(it.high.size());
        for (HighRow& row : it.high) {
          row.hist_offset = hist_word;
          row.hist_words = ceil_div(uint64_t{row.lag_max} * row.width, kHistWordBits);
          hist_word += row.hist_words;
          it.hist_words += row.hist_words;
          pass.hist_beam_bits += row.lag_max * row.width;
        }
        pass.hist_beam_words += it.hist_words;
        continue;
      }

      // Ring of the off-chip high rows
      it.high_base = ring_index;
      ring_index += static_cast<uint32_t>(it.high.size());
      const uint32_t padded = (static_cast<uint32_t>(it.high.size()) + 1) & ~1u;
      it.ring_slot_bytes = kTileBytes * padded;
      it.ring_depth = ceil_div(it.lag_max, kBlock) + 2;
      it.ring_bytes = it.ring_depth * it.ring_slot_bytes;
      it.ring_base = ring_byte;
      ring_byte += ceil_div(it.ring_bytes, kPageBytes) * kPageBytes;
      pass.ring_beam_bytes += ceil_div(it.ring_bytes, kPageBytes) * kPageBytes;
      for (uint32_t r = 0; r < it.high.size(); ++r) {
        HighRow& row = it.high[r];
        row.ring_offset = it.ring_base + kTileBytes * r;
        row.slot_first = row.lag_min <= 31 ? 1 : std::max(1u, ceil_div(row.lag_min - 31, kBlock));
        row.slot_last = ceil_div(row.lag_max, kBlock);
      }

      // Beats of one block, reads merged over the two rows of a beat
      it.write_beats = padded / 2;
      for (uint32_t k = 0; k < padded / 2; ++k) {
        std::vector<bool> lags(it.ring_depth + 1, false);
        for (uint32_t r = 2 * k; r < std::min<uint32_t>(2 * k + 2, it.high.size()); ++r)
          for (uint32_t j = it.high[r].slot_first; j <= it.high[r].slot_last; ++j) lags[j] = true;
        it.read_beats += static_cast<uint32_t>(std::count(lags.begin(), lags.end(), true));
      }
      pass.read_beats += it.read_beats;
      pass.write_beats += it.write_beats;
    }
  }
  hist_rows_ = hist_index;
  ring_rows_ = ring_index;
  hist_beam_words_ = hist_word;
  ring_beam_bytes_ = ring_byte;
  sub_bands_ = sub_index;
}

std::string Tables::dump() const {
  std::ostringstream out;
  auto scalar = [&](const char* name, uint64_t value) { out << name << " " << value << "\n"; };
  auto per_pass = [&](const char* name, auto field) {
    out << name;
    for (uint32_t p = 0; p < kPasses; ++p) out << " " << field(passes_[p]);
    out << "\n";
  };
  auto per_iter = [&](const char* name, auto field) {
    out << name;
    for (uint32_t p = 0; p < kPasses; ++p)
      for (uint32_t i = 0; i <= iterations_; ++i) out << " " << field(passes_[p].iter[i]);
    out << "\n";
  };
  auto per_sub = [&](const char* name, auto field) {
    out << name;
    for (uint32_t p = 0; p < kPasses; ++p)
      for (uint32_t i = 0; i <= iterations_; ++i)
        for (const SubBand& sub : passes_[p].iter[i].subs) out << " " << field(sub);
    out << "\n";
  };
  auto per_row = [&](const char* name, bool onchip, auto field) {
    out << name;
    for (uint32_t p = 0; p < kPasses; ++p)
      for (uint32_t i = 1; i <= iterations_; ++i)
        if (passes_[p].iter[i].onchip == onchip)
          for (const HighRow& row : passes_[p].iter[i].high) out << " " << field(row);
    out << "\n";
  };

  // Scalars
  scalar("TAB_BEAMS", beams_);
  scalar("TAB_CHANNELS", channels_);
  scalar("TAB_DELAYS", delays_);
  scalar("NUM_ITERATIONS", iterations_);
  scalar("INPUT_OVERLAP", input_overlap_);
  scalar("SPLIT_FRAC_W", kFracBits);
  scalar("WORD_W", kWordBits);
  scalar("CODE_MANT_W", kCodeMantBits);
  scalar("CODE_EXP_MAX", kCodeExpMax);
  scalar("HIST_WORD_W", kHistWordBits);
  scalar("HIST_BEAM_WORDS", hist_beam_words_);
  scalar("NUM_HIST_ROWS", hist_rows_);

  // Most history words of two rows that follow each other in the history arrays
  uint32_t pair_words = 0;
  uint32_t previous_words = 0;
  bool have_previous = false;
  for (uint32_t p = 0; p < kPasses; ++p)
    for (uint32_t i = 1; i <= iterations_; ++i)
      if (passes_[p].iter[i].onchip)
        for (const HighRow& row : passes_[p].iter[i].high) {
          if (have_previous) pair_words = std::max(pair_words, previous_words + row.hist_words);
          previous_words = row.hist_words;
          have_previous = true;
        }
  scalar("HIST_PAIR_WORDS", pair_words);
  scalar("TILE_BYTES", kTileBytes);
  scalar("RING_BEAM_BYTES", ring_beam_bytes_);
  scalar("NUM_RING_ROWS", ring_rows_);
  scalar("NUM_SUB_BANDS", sub_bands_);

  // Rows of the larger sub-band parity of any on-chip iteration, two rows a buffer word
  uint32_t group_rows = 0;
  for (uint32_t p = 0; p < kPasses; ++p) {
    const Pass& pass = passes_[p];
    for (uint32_t i = 0; i <= pass.onchip_last; ++i) {
      uint32_t parity_rows[2] = {0, 0};
      for (uint32_t s = 0; s < pass.iter[i].subs.size(); ++s) parity_rows[s % 2] += pass.iter[i].subs[s].count;
      group_rows = std::max({group_rows, parity_rows[0], parity_rows[1]});
    }
  }
  scalar("ONCHIP_GROUP_ROWS", group_rows);
  scalar("ONCHIP_BANK_WORDS", ceil_div(group_rows, 2));

  // Per pass
  per_pass("ONCHIP_LAST", [](const Pass& p) { return p.onchip_last; });
  per_pass("REPORTED_FIRST", [](const Pass& p) { return p.reported_first; });
  per_pass("ADDS_ONCHIP", [](const Pass& p) { return p.adds_onchip; });
  per_pass("ADDS_OFFCHIP", [](const Pass& p) { return p.adds_offchip; });
  per_pass("HIST_BLOCK_BYTES", [](const Pass& p) { return 2 * 2 * p.hist_beam_words; });
  per_pass("RING_BLOCK_BYTES", [](const Pass& p) { return kBeatBytes * (p.read_beats + p.write_beats); });
  per_pass("RING_READ_BEATS", [](const Pass& p) { return p.read_beats; });
  per_pass("RING_WRITE_BEATS", [](const Pass& p) { return p.write_beats; });
  per_pass("HIST_BEAM_BITS", [](const Pass& p) { return p.hist_beam_bits; });
  per_pass("BOUND_LINEAR", [](const Pass& p) { return p.bound_linear; });
  per_pass("BOUND_FULL", [](const Pass& p) { return p.bound_full; });

  // Per pass and iteration
  per_iter("SUB_BASE", [](const Iteration& it) { return it.sub_base; });
  per_iter("HIGH_BASE", [](const Iteration& it) { return it.high_base; });
  per_iter("ROW_TOTAL", [](const Iteration& it) { return it.rows; });
  per_iter("HIGH_TOTAL", [](const Iteration& it) { return it.high.size(); });
  per_iter("ITER_ADDS", [](const Iteration& it) { return it.adds; });
  per_iter("LAG_MAX", [](const Iteration& it) { return it.lag_max; });
  per_iter("ITER_WIDTH", [](const Iteration& it) { return it.width; });
  per_iter("WORD_SHIFT", [](const Iteration& it) { return it.shift; });
  per_iter("WORD_SCALE", [](const Iteration& it) { return it.scale; });
  per_iter("CODE_SCALE", [](const Iteration& it) { return it.code; });
  per_iter("HIST_WORDS", [](const Iteration& it) { return it.hist_words; });
  per_iter("RING_BASE", [](const Iteration& it) { return it.ring_base; });
  per_iter("RING_DEPTH", [](const Iteration& it) { return it.ring_depth; });
  per_iter("RING_SLOT_BYTES", [](const Iteration& it) { return it.ring_slot_bytes; });
  per_iter("RING_READ_BEATS_ITER", [](const Iteration& it) { return it.read_beats; });
  per_iter("RING_WRITE_BEATS_ITER", [](const Iteration& it) { return it.write_beats; });

  // Per sub-band
  per_sub("SUB_ROW_FIRST", [](const SubBand& s) { return s.first; });
  per_sub("SUB_ROW_COUNT", [](const SubBand& s) { return s.count; });
  per_sub("SUB_ROW_BASE", [](const SubBand& s) { return s.row_base; });
  per_sub("SUB_HIGH_BASE", [](const SubBand& s) { return s.high_base; });
  per_sub("SUB_SPLIT_RATIO", [](const SubBand& s) { return s.ratio; });
  per_sub("SUB_SPLIT_START", [](const SubBand& s) { return s.start; });

  // Per history and ring row
  per_row("HIST_LAG_MIN", true, [](const HighRow& r) { return r.lag_min; });
  per_row("HIST_LAG_MAX", true, [](const HighRow& r) { return r.lag_max; });
  per_row("HIST_OFFSET", true, [](const HighRow& r) { return r.hist_offset; });
  per_row("HIST_WIDTH", true, [](const HighRow& r) { return r.width; });
  per_row("HIST_ROW_WORDS", true, [](const HighRow& r) { return r.hist_words; });
  per_row("RING_LAG_MIN", false, [](const HighRow& r) { return r.lag_min; });
  per_row("RING_LAG_MAX", false, [](const HighRow& r) { return r.lag_max; });
  per_row("RING_SLOT_FIRST", false, [](const HighRow& r) { return r.slot_first; });
  per_row("RING_SLOT_LAST", false, [](const HighRow& r) { return r.slot_last; });
  per_row("RING_OFFSET", false, [](const HighRow& r) { return r.ring_offset; });
  return out.str();
}

}  // namespace mfrb::fdmt
