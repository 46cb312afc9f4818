// Back-end model self-checks

#include <cmath>
#include <cstdio>
#include <algorithm>
#include <cctype>
#include <cstdlib>
#include <fstream>
#include <map>
#include <random>
#include <regex>
#include <sstream>
#include <string>

#include "be_model.h"
#include "be_sky.h"
#include "be_tables.h"

using namespace mfrb::be;

namespace {

int failures = 0;

// Samples after an epoch before the row statistics have settled
constexpr uint64_t kWarmUp = 2048;

void check(bool condition, const std::string& what) {
  std::printf("  %s %s\n", condition ? "ok  " : "FAIL", what.c_str());
  if (!condition) ++failures;
}

std::string fmt(const char* format, double a = 0, double b = 0, double c = 0, double d = 0) {
  char text[256];
  std::snprintf(text, sizeof text, format, a, b, c, d);
  return text;
}

// Feed every enabled pass of one beam in key order up to a full-rate end
void run_beam(Model& model, Sky& sky, uint32_t beam, uint64_t epoch, uint64_t end) {
  const Dims& dims = model.dims();
  (void)dims;
  std::array<uint64_t, kPasses> next{};
  std::array<bool, kPasses> started{};
  for (uint32_t p = 0; p < kPasses; ++p) next[p] = (epoch >> p) / kBlock * kBlock;
  for (;;) {
    int pick = -1;
    uint64_t pick_end = 0;
    for (uint32_t p = 0; p < kPasses; ++p) {
      const uint64_t block_end = ((next[p] + kBlock) << p) - 1;
      if (block_end > end) continue;
      if (pick < 0 || block_end < pick_end) {
        pick = int(p);
        pick_end = block_end;
      }
    }
    if (pick < 0) return;
    RowBlock block;
    block.beam = beam;
    block.pass = uint32_t(pick);
    block.start = next[pick];
    block.first = !started[pick];
    block.rows = sky.block_rows(beam, block.pass, block.start);
    model.process(block);
    started[pick] = true;
    next[pick] += kBlock;
  }
}

void check_tables(const Dims& dims, uint32_t first1, uint32_t last1, uint32_t first11, uint32_t last11,
                  uint32_t longest) {
  std::printf("tables, %s configuration\n", dims.name.c_str());
  const Tables tables(dims);
  const uint32_t groups = dims.groups();
  const uint32_t scale_groups = dims.box_groups();
  bool width0 = true;
  for (uint32_t g = 0; g < scale_groups; ++g) width0 = width0 && tables.box_scale(g, 0) == 32768;
  check(width0, fmt("BOX_SCALE width 0 is 32,768 in each of %.0f scale groups", scale_groups));
  check(tables.box_scale(0, 1) == first1 && tables.box_scale(scale_groups - 1, 1) == last1,
        fmt("BOX_SCALE index 1 first and last scale group %.0f, %.0f", tables.box_scale(0, 1),
            tables.box_scale(scale_groups - 1, 1)));
  check(tables.box_scale(0, 11) == first11 && tables.box_scale(scale_groups - 1, 11) == last11,
        fmt("BOX_SCALE index 11 first and last scale group %.0f, %.0f", tables.box_scale(0, 11),
            tables.box_scale(scale_groups - 1, 11)));

  // Check that one constant per scale group stays within 4 % of every trial's own
  double low = 1;
  double high = 1;
  for (uint32_t u = 0; u < dims.rows(); ++u) {
    const std::vector<ChannelRun> runs = tables.track(trial_of(dims, u).delay);
    double v1 = 0;
    for (const ChannelRun& run : runs) v1 += run.terms;
    for (uint32_t w = 0; w < kWidths; ++w) {
      double vw = 0;
      for (const ChannelRun& run : runs) vw += double(Tables::run_variance(kWidth[w], run.terms));
      const double ratio = tables.box_scale(tables.box_group(u), w) / 32768.0 / std::sqrt(v1 / vw);
      low = std::min(low, ratio);
      high = std::max(high, ratio);
    }
  }
  check(low > 0.96 && high < 1.04, fmt("BOX_SCALE within %.3f to %.3f of each trial's own constant", low, high));

  // Check the row variance and the overlap over every delay
  bool variance = true;
  uint32_t deepest = 0;
  for (uint32_t d = 0; d < dims.delays; ++d) {
    uint64_t v1 = 0;
    for (const ChannelRun& run : tables.track(d)) {
      v1 += run.terms;
      deepest = std::max(deepest, run.terms - 1);
    }
    variance = variance && v1 == dims.channels + d;
  }
  check(variance, "V(1) equals NUM_CHANNELS + d for every delay");

  // Check that each group waits out the reach of its longest track
  bool reach = true;
  std::string waits;
  for (uint32_t g = 0; g < groups; ++g) {
    const uint32_t top = trial_of(dims, g * kGroupRows + kGroupRows - 1).delay;
    reach = reach && tables.track_reach(top) == int64_t(top) && tables.seed_wait(g) == (top + kBlock - 1) / kBlock;
    if (g < 8) waits += fmt(" %.0f", tables.seed_wait(g));
  }
  check(reach, "SEED_WAIT is ceil(Dg / 32) with Dg the deepest track of the group, first groups" + waits);
  check(deepest == 3, fmt("largest iteration-0 last row %.0f", deepest));

  // Reduce to 1/sqrt(W) where every channel sums one sample
  bool unit = true;
  for (uint32_t w = 0; w < kWidths; ++w) {
    const uint64_t v1 = dims.channels;
    const uint64_t vw = dims.channels * Tables::run_variance(kWidth[w], 1);
    const double exact = std::sqrt(double(v1) / double(vw)) * 32768.0;
    uint64_t x = 1;
    while ((2 * (x + 1) - 1) * (2 * (x + 1) - 1) * vw <= (v1 << 32)) ++x;
    unit = unit && vw == dims.channels * kWidth[w] && x == uint64_t(std::floor(exact + 0.5));
  }
  check(unit, "scaling reduces to 1/sqrt(W) when every n_c is 1");

  // Longest span and its cost
  uint64_t first = 0;
  uint32_t len = 0;
  Model::span_of(dims, 100000, dims.rows() - 1, kWidths - 1, first, len);
  Model model(dims);
  const uint64_t cost = model.span_cost(len);
  const uint64_t expected_cost = dims.name == "full" ? (len + 1) / 2 : (len + 255) / 256;
  check(len == longest && cost == expected_cost,
        fmt("longest span %.0f samples, %.0f periods", len, double(cost)));

  // Watermark bounds
  bool bounds = true;
  for (uint64_t end = 31; end < 4096; end += 32) {
    for (uint32_t p = 0; p < kPasses; ++p) {
      if (((end + 1) % (uint64_t(kBlock) << p)) != 0) continue;
      const int64_t mark = int64_t(Model::watermark(end, p));
      bounds = bounds && mark >= int64_t(end) - 127 && mark <= int64_t(end) + 1;
    }
  }
  check(bounds, "watermark between E - 127 and E + 1");
}

void check_code() {
  std::printf("companded code and reciprocal\n");
  bool round_trip = true;
  for (uint32_t code = 0; code < 256; ++code) {
    if (code == 0x80) continue;
    round_trip = round_trip && code_encode(code_decode(uint8_t(code), 0), 0) == code;
  }
  check(round_trip, "every code decodes and encodes to itself");
  bool nearest = true;
  bool even_ties = true;
  for (int64_t value = -2200; value <= 2200; ++value) {
    const int32_t level = code_decode(code_encode(value, 0), 0);
    const int64_t magnitude = std::abs(value);
    if (magnitude >= 2016) {
      nearest = nearest && std::abs(level) == 1984;
      continue;
    }
    const int64_t step = magnitude < 32 ? 1 : (int64_t(1) << (leading_one(uint64_t(std::abs(level) | 16)) - 4));
    nearest = nearest && std::abs(int64_t(std::abs(level)) - magnitude) * 2 <= step && (level == 0 || (level < 0) == (value < 0));
    if (std::abs(int64_t(std::abs(level)) - magnitude) * 2 == step) even_ties = even_ties && (std::abs(level) / step) % 2 == 0;
  }
  check(nearest, "code of -2,200 to 2,200 is within half a step, saturating at 1,984");
  check(even_ties, "a tie between two levels takes the even level");
  check(code_decode(code_encode(31, 0), 0) == 31 && code_decode(code_encode(1984, 0), 0) == 1984,
        "linear to 31, largest 1,984");
  bool reciprocal = true;
  for (uint32_t m = 128; m < 256; ++m) reciprocal = reciprocal && std::abs(int64_t(m * recip(m)) - 65536) <= m / 2;
  check(reciprocal, "m * Rc within m / 2 of 65,536");
  check(std::lround(4.0 / std::sqrt(M_PI / 2.0) * 256.0) == kSnrGain, "SNR_GAIN is 4 / sqrt(pi / 2) in u2.8");
}

void check_noise(const Dims& dims) {
  std::printf("normalization in noise, %s configuration\n", dims.name.c_str());
  Model model(dims);
  Sky sky(model.tables(), 11);
  model.collect_noise_from(kWarmUp);
  run_beam(model, sky, 0, 0, kWarmUp + 2048 - 1);
  double ratio = 0;
  for (uint32_t u = 0; u < dims.rows(); ++u) ratio += double(model.stat_scale(0, u)) / 16.0 / sky.row_sigma(u);
  ratio /= dims.rows();
  check(ratio > 0.76 && ratio < 0.84, fmt("S settles at %.3f sigma of the row noise", ratio));
  bool unit = true;
  std::string figures;
  for (uint32_t w = 0; w < kWidths; ++w) {
    const double sigma = model.noise()[w].sigma() / 256.0;
    unit = unit && sigma > 0.8 && sigma < 1.2;
    figures += fmt(" %.2f", sigma);
  }
  check(unit, "boxcar S/N noise sigma per width within 0.8 to 1.2:" + figures);
  const double expected = double(model.counts().evaluations) * 0.5 * std::erfc(8.0 / std::sqrt(2.0));
  std::printf("    Gaussian false-alarm expectation at S/N 8 over %.3g boxcar values: %.2g\n",
              double(model.counts().evaluations), expected);
  check(double(model.detections().size()) <= expected,
        fmt("detections from the epoch on, %.0f found", double(model.detections().size())));
}

void check_masked(const Dims& dims) {
  std::printf("masked beam\n");
  Model model(dims);
  Sky sky(model.tables(), 3);
  sky.set_mode(0, BeamMode::zero);
  run_beam(model, sky, 0, 0, 32 * 8 - 1);
  bool floor = true;
  for (uint32_t u = 0; u < dims.rows(); ++u) {
    floor = floor && model.stat_scale(0, u) == kScaleFloor && model.stat_mean(0, u) == 0;
  }
  check(floor, "all-zero rows give S = SCALE_FLOOR and M = 0");
  check(model.counts().detections == 0, "no detection");
}

// Candidates within a window around a time
std::vector<Candidate> near(const Model& model, uint32_t beam, uint64_t time, int64_t reach) {
  std::vector<Candidate> found;
  for (const Candidate& candidate : model.candidates(beam)) {
    if (std::abs(int64_t(candidate.peak) - int64_t(time)) <= reach) found.push_back(candidate);
  }
  return found;
}

void check_straddle(const Dims& dims) {
  std::printf("pulse across the pass-0 and pass-1 boundary\n");
  Model model(dims);
  Sky sky(model.tables(), 5);
  const uint64_t time = kWarmUp + 600;
  sky.add_pulse(Pulse{0, time, dims.delays - 1, 4, sky.amplitude_for(40, 4)});
  run_beam(model, sky, 0, 0, kWarmUp + 1535);
  uint32_t passes = 0;
  for (const Detection& det : model.detections()) {
    if (det.time + 300 > time && det.time < time + 300) passes |= 1u << det.pass;
  }
  const std::vector<Candidate> found = near(model, 0, time, 300);
  const bool one = found.size() == 1;
  check(one && (found[0].passes & 3) == 3,
        fmt("one candidate (%.0f) with passes 0x%.0f, detections in passes 0x%.0f", double(found.size()),
            one ? found[0].passes : 0, passes));
  if (one) {
    std::printf("    peak u %u w %u S/N %.2f, trials %u to %u\n", found[0].dm, found[0].width,
                found[0].snr / 256.0, found[0].dm_min, found[0].dm_max);
  }
}

void check_pulses(const Dims& dims) {
  std::printf("pulse S/N recovery\n");
  const double targets[] = {12, 25, 50, 100, 200};
  const uint32_t widths[] = {1, 4, 16, 64};
  bool all = true;
  const uint64_t time = kWarmUp + 500;
  for (uint32_t width : widths) {
    std::string figures;
    for (double target : targets) {
      Model model(dims);
      Sky sky(model.tables(), 7);
      sky.add_pulse(Pulse{0, time, 40, width, sky.amplitude_for(target, width)});
      run_beam(model, sky, 0, 0, kWarmUp + 2047);
      const std::vector<Candidate> found = near(model, 0, time, 600);
      double best = 0;
      for (const Candidate& candidate : found) best = std::max(best, candidate.snr / 256.0);
      const bool ok = !found.empty() && best > 0.6 * target && best < 1.2 * target;
      all = all && ok;
      figures += fmt(" %.0f->%.1f(%.0f)", target, best, double(found.size()));
    }
    std::printf("    width %2u:%s\n", width, figures.c_str());
  }
  check(all, "best candidate of each pulse within 0.6 to 1.2 of the target S/N (candidates in brackets)");
}

// Compare BOX_SCALE with the generated table packages
void check_package(const Dims& dims, const std::vector<std::string>& paths) {
  std::printf("table packages of the %s configuration\n", dims.name.c_str());
  const Tables tables(dims);
  auto array_of = [&](const std::string& name, std::vector<uint64_t>& values, std::string& where) {
    const std::regex pattern("localparam\\s+int\\s+unsigned\\s+" + name + "\\s*\\[[^\\]]*\\]\\s*=\\s*'\\{([^}]*)\\}");
    for (const std::string& path : paths) {
      std::ifstream file(path);
      if (!file) continue;
      std::stringstream text;
      text << file.rdbuf();
      const std::string source = text.str();
      std::smatch match;
      if (!std::regex_search(source, match, pattern)) continue;
      std::stringstream items(match[1].str());
      std::string item;
      while (std::getline(items, item, ',')) {
        item.erase(std::remove_if(item.begin(), item.end(), [](char c) { return c == '_' || std::isspace(c); }),
                   item.end());
        if (!item.empty()) values.push_back(std::stoull(item));
      }
      where = path;
      return true;
    }
    return false;
  };
  std::vector<uint64_t> box;
  std::string where;
  const bool have_box = array_of("BOX_SCALE", box, where);
  check(have_box, "BOX_SCALE present" + (have_box ? " in " + where : std::string()));
  if (have_box) {
    bool same = box.size() == tables.box_scale_table().size();
    for (size_t i = 0; same && i < box.size(); ++i) same = box[i] == tables.box_scale_table()[i];
    check(same, fmt("BOX_SCALE equals the model, %.0f entries", double(box.size())));
  }
  std::vector<uint64_t> wait;
  const bool have_wait = array_of("SEED_WAIT", wait, where);
  check(have_wait, "SEED_WAIT present" + (have_wait ? " in " + where : std::string()));
  if (have_wait) {
    bool same = wait.size() == tables.seed_wait_table().size();
    for (size_t i = 0; same && i < wait.size(); ++i) same = wait[i] == tables.seed_wait_table()[i];
    check(same, fmt("SEED_WAIT equals the model, %.0f entries", double(wait.size())));
  }
}

}  // namespace

void check_warm(const Dims& dims) {
  std::printf("seed and warm-up\n");
  Model model(dims);
  const uint32_t base = first_row(dims, 0);
  const uint32_t count = row_count(dims, 0);
  const int16_t quiet = 64;
  const int16_t loud = 512;

  // Feed pass-0 blocks of alternating +-level, the level chosen per row and block
  auto feed = [&](uint32_t beam, uint64_t index, auto level_of) {
    RowBlock block;
    block.beam = beam;
    block.pass = 0;
    block.start = index * kBlock;
    block.first = index == 0;
    block.rows.resize(count);
    for (uint32_t r = 0; r < count; ++r) {
      const int16_t level = level_of(base + r);
      for (uint32_t j = 0; j < kBlock; ++j) block.rows[r][j] = j % 2 ? -level : level;
    }
    model.process(block);
  };
  uint32_t settle = 0;
  for (uint32_t g = base / kGroupRows; g < (base + count) / kGroupRows; ++g) {
    settle = std::max(settle, model.tables().seed_wait(g) + 4);
  }

  // Make only the warm block of every row loud in a second beam
  bool seeded = true;
  bool warm = true;
  for (uint64_t block = 0; block < settle; ++block) {
    feed(1, block, [&](uint32_t u) { return block == model.tables().seed_wait(u / kGroupRows) + 1 ? loud : quiet; });
    for (uint32_t r = 0; r < count; ++r) {
      const uint64_t wait = model.tables().seed_wait((base + r) / kGroupRows);
      const int64_t scale = model.stat_scale(1, base + r);
      if (block == wait) seeded = seeded && scale == 16 * quiet;
      if (block == wait + 1) warm = warm && scale == 4 * 16 * quiet;
    }
  }
  check(seeded, "seed from the quiet block is 16 * level");
  check(warm, "a loud warm block raises S to the clip of 4 seeds, unlimited");

  // Once valid, loud blocks are disturbed and hold S until the hold count runs out
  Model valid_model(dims);
  auto feed_valid = [&](Model& target, uint64_t index, int16_t level, bool offset) {
    RowBlock block;
    block.beam = 0;
    block.pass = 0;
    block.start = index * kBlock;
    block.first = index == 0;
    block.rows.resize(count);
    for (uint32_t r = 0; r < count; ++r) {
      for (uint32_t j = 0; j < kBlock; ++j) block.rows[r][j] = offset || j % 2 ? level : -level;
    }
    target.process(block);
  };
  uint64_t index = 0;
  for (; index < settle + kTrialWarmBlocks; ++index) feed_valid(valid_model, index, quiet, false);
  const int64_t before = valid_model.stat_scale(0, base);
  bool held = true;
  for (uint32_t k = 1; k <= kTrialHoldMax; ++k) {
    feed_valid(valid_model, index++, loud, false);
    held = held && valid_model.stat_scale(0, base) == before && valid_model.stat_hold(0, base) == k;
  }
  check(held, fmt("%.0f loud valid blocks hold S at %.0f and count up the hold", kTrialHoldMax,
                  double(before)));
  feed_valid(valid_model, index++, loud, false);
  const int64_t risen = valid_model.stat_scale(0, base);
  const int64_t step = (before * (2 * int64_t(kBlock) - kTrialQuantTarget) + 256) >> kTrialQuantShift;
  check(risen == before + step && valid_model.stat_hold(0, base) == kTrialHoldMax,
        fmt("the next loud block raises S from %.0f to %.0f, by 37 S / 512", double(before),
            double(risen)));

  // A block offset by a loud level holds S and moves M by S / 16
  Model offset_model(dims);
  index = 0;
  for (; index < settle + kTrialWarmBlocks; ++index) feed_valid(offset_model, index, quiet, false);
  const int64_t scale_before = offset_model.stat_scale(0, base);
  const int64_t mean_before = offset_model.stat_mean(0, base);
  feed_valid(offset_model, index++, loud, true);
  check(offset_model.stat_scale(0, base) == scale_before &&
            offset_model.stat_mean(0, base) == mean_before + (scale_before >> kTrialMeanLimit),
        fmt("a valid block offset by a loud level holds S and moves M by S / 16 to %.0f",
            double(offset_model.stat_mean(0, base))));
}

// Gaussian pass-0 blocks of one beam, the sigma of the row words chosen per block
class StepFeed {
 public:
  StepFeed(const Dims& dims, uint64_t seed) : model(dims), rng_(seed) {}

  Model model;

  void block(double sigma, bool gapped = false) {
    const Dims& dims = model.dims();
    RowBlock b;
    b.beam = 0;
    b.pass = 0;
    b.start = index_ * kBlock;
    b.first = index_ == 0;
    b.rows.resize(row_count(dims, 0));
    for (RowWords& row : b.rows) {
      for (int16_t& y : row) y = int16_t(std::clamp<long>(std::lround(sigma * gauss_(rng_)), -32768, 32767));
    }
    if (gapped) b.gapped.assign(row_count(dims, 0) / kGroupRows, 1);
    model.process(b);
    ++index_;
  }

  double mean_scale() const {
    double sum = 0;
    const uint32_t rows = row_count(model.dims(), 0);
    for (uint32_t u = 0; u < rows; ++u) sum += model.stat_scale(0, u);
    return sum / rows;
  }

 private:
  uint64_t index_ = 0;
  std::mt19937_64 rng_;
  std::normal_distribution<double> gauss_;
};

// Blocks until the mean scale of the pass-0 rows comes within 10 % of where it settles
uint32_t blocks_to_follow(const Dims& dims, double from, double to, uint32_t limit, double& settled) {
  StepFeed feed(dims, 41);
  for (uint32_t k = 0; k < 400; ++k) feed.block(from);
  std::vector<double> trace;
  for (uint32_t k = 0; k < limit + 400; ++k) {
    feed.block(to);
    trace.push_back(feed.mean_scale());
  }
  settled = 0;
  for (size_t k = trace.size() - 200; k < trace.size(); ++k) settled += trace[k];
  settled /= 200;
  uint32_t last_out = 0;
  for (size_t k = 0; k < trace.size(); ++k) {
    if (std::abs(trace[k] / settled - 1.0) > 0.1) last_out = uint32_t(k + 1);
  }
  return last_out;
}

void check_step(const Dims& dims) {
  std::printf("scale after a step of the noise, %s configuration\n", dims.name.c_str());

  // A row word sigma of 45.7 settles S near 587
  const double sigma = 45.7;
  struct Step {
    const char* name;
    double from;
    double to;
    uint32_t bound;
  };
  const Step steps[] = {
      {"to twice", sigma, 2 * sigma, 96},
      {"to half", sigma, sigma / 2, 48},
      {"from SCALE_FLOOR", 0.0, sigma, 160},
  };
  for (const Step& step : steps) {
    double settled = 0;
    uint32_t blocks = blocks_to_follow(dims, step.from, step.to, step.bound, settled);
    check(blocks <= step.bound,
          std::string("step ") + step.name +
              fmt(": mean S within 10 %% of %.0f after %.0f blocks, bound %.0f", settled, blocks,
                  step.bound));
  }
}

void check_gapped(const Dims& dims) {
  std::printf("gapped row blocks\n");
  const double sigma = 45.7;

  // A gapped block of zeros leaves M and S as they are and still reports
  StepFeed feed(dims, 43);
  for (uint32_t k = 0; k < 200; ++k) feed.block(sigma);
  const double before = feed.model.stat_scale(0, 0);
  const int32_t mean = feed.model.stat_mean(0, 0);
  for (uint32_t k = 0; k < 40; ++k) feed.block(0.0, true);
  check(feed.model.stat_scale(0, 0) == before && feed.model.stat_mean(0, 0) == mean,
        fmt("40 gapped blocks of zeros leave S at %.0f", before));
  feed.block(0.0, false);
  check(feed.model.stat_scale(0, 0) < before,
        fmt("a block of zeros that is not gapped lowers S to %.0f",
            double(feed.model.stat_scale(0, 0))));

  // Gapped blocks keep an empty group empty and do not count as warm blocks
  StepFeed warm(dims, 44);
  uint32_t wait = warm.model.tables().seed_wait(0);
  for (uint32_t k = 0; k < wait; ++k) warm.block(sigma);
  for (uint32_t k = 0; k < 8; ++k) warm.block(sigma, true);
  bool empty = warm.model.group_state(0, 0) == GroupState::empty;
  warm.block(sigma);
  for (uint32_t k = 0; k < 8; ++k) warm.block(sigma, true);
  bool still_warm = warm.model.group_state(0, 0) == GroupState::warm;
  for (uint32_t k = 0; k < kTrialWarmBlocks; ++k) warm.block(sigma);
  bool valid = warm.model.group_state(0, 0) == GroupState::valid;
  check(empty && still_warm && valid,
        "gapped blocks hold a group in EMPTY and in WARM, and it reports after its own warm blocks");
}

int main(int argc, char** argv) {
  const std::string mode = argc > 1 ? argv[1] : "model";
  if (mode == "tables") {
    for (const char* name : {"small", "full"}) {
      const std::string dir = std::string(argc > 2 ? argv[2] : "rtl/cfg") + "/" + name + "/";
      check_package(dims_by_name(name), {dir + "mfrb_fdmt_tab_pkg.sv", dir + "mfrb_box_tab_pkg.sv"});
    }
  } else {
    check_tables(small_dims(), 22827, 17967, 3979, 2342, 896);
    check_tables(full_dims(), 22994, 17957, 4035, 2334, 8576);
    check_code();
    check_noise(small_dims());
    check_masked(small_dims());
    check_warm(small_dims());
    check_step(small_dims());
    check_gapped(small_dims());
    check_straddle(small_dims());
    check_pulses(small_dims());
  }
  std::printf("%s be_%s: %d failed checks\n", failures == 0 ? "PASS" : "FAIL", mode.c_str(), failures);
  return failures == 0 ? 0 : 1;
}
