// Gaps that arrive while their beam's fill runs

#include <algorithm>
#include <cstdio>
#include <numeric>
#include <string>
#include <vector>

#include "../../sw/mfrb_regs.h"
#include "Vmfrb_top.h"
#include "tb_top.h"

namespace {

using mfrb::seq_add;

// One period every 300 cycles gives the live spectra of the small build about
// the share of the write bandwidth that 32 beams take at the real rate, so a
// fill of 1,000 samples is still being written many periods later.
constexpr uint64_t kPace = 300;

// Longest write-response stall of the harness memory model, in cycles
constexpr uint64_t kLongestResponseStall = 64;

enum class Order { kForward, kReverse, kRandom, kAscending };

const char* order_name(Order order) {
  switch (order) {
    case Order::kForward:
      return "beam order";
    case Order::kReverse:
      return "reversed beam order";
    case Order::kRandom:
      return "random order";
    default:
      return "ascending sequence order";
  }
}

// A run of missing pass-0 samples of one beam, and its ring beats issued so far
struct Stretch {
  uint32_t beam = 0;
  uint64_t first = 0;
  uint64_t count = 0;
  uint64_t issued = 0;
  bool closed = false;
  bool dropped = false;
  // Earlier stretches of the beam whose fill was unfinished when this one closed
  uint32_t unfinished_before = 0;
};

// Per-beam sequence plan, the stretches it leaves, and the FIFO bound checks
class GapPlan {
 public:
  GapPlan(TopHarness& h, uint64_t first)
      : h_(h), beams_(h.model.sizes().num_beams), channels_(h.model.sizes().num_channels) {
    next_.assign(beams_, first);
    silent_.assign(beams_, 0);
    open_.assign(beams_, -1);
    h_.on_edge = [this](const EdgeSample& edge) { observe(edge); };
  }
  ~GapPlan() { h_.on_edge = nullptr; }

  // Entries that one period of input can put into the input FIFO: per packet a
  // header, NUM_CHANNELS / 16 data beats, one gap or resync item and a lag-fill
  // item for each other beam
  uint32_t period_entries() const { return beams_ * (1 + channels_ / 16 + beams_); }

  // Fill beats of each pass stay behind live spectra, so with no gap holding
  // the stream the front end empties the FIFO within each period: a period
  // takes it NUM_BEAMS * NUM_CHANNELS / 4 cycles plus one a gap item, and a
  // held write response at most kLongestResponseStall more, well inside kPace.
  // The mark therefore never passes one period of input.
  uint32_t hwm_limit() const {
    uint64_t front_end = uint64_t(beams_) * (channels_ / 4 + beams_ + 1) + kLongestResponseStall;
    h_.check(front_end < kPace, "a period of %llu cycles at the front end does not fit the pace",
             (unsigned long long)front_end);
    return period_entries();
  }

  uint64_t next(uint32_t beam) const { return next_[beam]; }
  const std::vector<Stretch>& stretches() const { return stretches_; }

  // The beam's next packet jumps ahead, so it brings a gap
  void skip(uint32_t beam, uint64_t samples) {
    for (uint64_t k = 0; k < samples; k++) miss(beam);
  }

  // The beam sends nothing for some periods while its time runs on
  void silence(uint32_t beam, uint64_t periods) { silent_[beam] = periods; }

  // Move a beam back by more than GAP_MAX: one packet is held, and the next
  // one resynchronizes the beam. Its stretches belong to the old epoch, and
  // what is left of their fills is dropped.
  void jump_back(uint32_t beam, uint64_t samples) {
    for (Stretch& s : stretches_) {
      if (s.beam == beam) s.dropped = true;
    }
    open_[beam] = -1;
    next_[beam] = seq_add(next_[beam], -int64_t(samples));
  }

  // One period, each beam sending its next sample or missing it
  void period(Order order) {
    uint64_t begin = h_.cycle();
    std::vector<uint32_t> beams(beams_);
    std::iota(beams.begin(), beams.end(), 0);
    if (order == Order::kReverse) std::reverse(beams.begin(), beams.end());
    if (order == Order::kRandom) std::shuffle(beams.begin(), beams.end(), h_.beamformer.rng());
    if (order == Order::kAscending) {
      std::stable_sort(beams.begin(), beams.end(), [&](uint32_t a, uint32_t b) {
        return mfrb::seq_diff(next_[a], next_[b]) < 0;
      });
    }

    for (uint32_t beam : beams) {
      if (silent_[beam] > 0) {
        silent_[beam]--;
        miss(beam);
        continue;
      }
      close(beam);
      h_.send(h_.beamformer.spectrum_packet(beam, next_[beam]));
      next_[beam] = seq_add(next_[beam], 1);
    }

    // Read the FIFO in the last cycles of the period
    uint64_t spent = h_.cycle() - begin;
    if (kPace > spent + 6) h_.run(kPace - spent - 6);
    uint32_t level = h_.read(MFRB_IN_FIFO_LEVEL);
    worst_level_ = std::max(worst_level_, level);
    if (periods_++ % 8 == 0) {
      h_.progress("period %llu: IN_FIFO_LEVEL %u, IN_FIFO_HWM %u, CNT_IN_STALL %u",
                  (unsigned long long)periods_ - 1, level, h_.read(MFRB_IN_FIFO_HWM),
                  h_.read(MFRB_CNT_IN_STALL) - stall_base_);
    }
  }

  void periods(uint64_t count, Order order) {
    for (uint64_t k = 0; k < count; k++) period(order);
  }

  // Start a measured stretch of input with an empty FIFO
  void start_phase(const char* what) {
    h_.wait_front_end_idle(4000000);
    h_.write(MFRB_IN_FIFO_HWM, 0);
    stall_base_ = h_.read(MFRB_CNT_IN_STALL);
    worst_level_ = 0;
    h_.progress("%s", what);
  }

  // Check the stall and the mark against their bounds once the fills are done
  void end_phase(const char* what) {
    uint32_t stalled = h_.read(MFRB_CNT_IN_STALL) - stall_base_;
    uint32_t hwm = h_.read(MFRB_IN_FIFO_HWM);
    uint32_t limit = hwm_limit();
    h_.progress("%s: CNT_IN_STALL %u, IN_FIFO_HWM %u of %u (limit %u), highest level at a period "
                "end %u",
                what, stalled, hwm, h_.model.sizes().in_fifo_depth, limit, worst_level_);
    h_.check(stalled == 0, "%s: input held for %u cycles by a full FIFO", what, stalled);
    h_.check(hwm <= limit, "%s: IN_FIFO_HWM reached %u, limit %u", what, hwm, limit);
    h_.progress("%s: waiting for the fills", what);
    h_.wait_front_end_idle(4000000);
  }

  // Beams whose stretch of that index closed with at least the given number
  // of earlier fills of the beam unfinished
  uint32_t overlapped(size_t index, uint32_t earlier) const {
    uint32_t beams = 0;
    for (uint32_t beam = 0; beam < beams_; beam++) {
      size_t seen = 0;
      for (const Stretch& s : stretches_) {
        if (s.beam != beam || !s.closed) continue;
        if (seen++ == index && s.unfinished_before >= earlier) beams++;
      }
    }
    return beams;
  }

  void report() const {
    for (const Stretch& s : stretches_) {
      h_.progress("beam %u: %llu missing from %llu%s, %llu pass-0 beats issued, %u earlier fills "
                  "unfinished when it closed",
                  s.beam, (unsigned long long)s.count, (unsigned long long)s.first,
                  s.dropped ? " (old epoch)" : "", (unsigned long long)s.issued,
                  s.unfinished_before);
    }
  }

  // The missing samples add up to the gap and lag counts, and no packet is lost
  void check_counts() {
    uint32_t gaps = h_.read(MFRB_CNT_GAP_SAMPLES);
    uint32_t lags = h_.read(MFRB_CNT_LAG_SAMPLES);
    uint32_t dups = h_.read(MFRB_CNT_DUP);
    h_.progress("CNT_GAP_SAMPLES %u, CNT_LAG_SAMPLES %u, CNT_DUP %u, %llu samples missing", gaps,
                lags, dups, (unsigned long long)missing_);
    h_.check(gaps + lags == missing_, "%u gap and lag samples, %llu missing", gaps + lags,
             (unsigned long long)missing_);
    h_.check(dups == 0, "%u packets dropped as duplicates", dups);
  }

 private:
  void miss(uint32_t beam) {
    if (open_[beam] < 0) {
      Stretch s;
      s.beam = beam;
      s.first = next_[beam];
      open_[beam] = int64_t(stretches_.size());
      stretches_.push_back(s);
    }
    stretches_[size_t(open_[beam])].count++;
    next_[beam] = seq_add(next_[beam], 1);
  }

  // Close the beam's open stretch as its next packet is queued
  void close(uint32_t beam) {
    if (open_[beam] < 0) return;
    Stretch& s = stretches_[size_t(open_[beam])];
    s.closed = true;
    missing_ += s.count;
    for (const Stretch& earlier : stretches_) {
      if (&earlier == &s || earlier.beam != beam || earlier.dropped || !earlier.closed) continue;
      if (earlier.issued < earlier.count) s.unfinished_before++;
    }
    open_[beam] = -1;
  }

  // Count the pass-0 ring beats that fall in a stretch
  void observe(const EdgeSample& edge) {
    if (!(edge.req.awvalid && edge.rsp.awready)) return;
    const mfrb::Sizes& sizes = h_.model.sizes();
    uint64_t depth = sizes.ring_depth(0);
    uint64_t base = h_.ring_bases()[0];
    uint64_t span = depth * channels_;
    for (uint32_t beat = 0; beat <= edge.req.awlen; beat++) {
      uint64_t addr = edge.req.awaddr + uint64_t(beat) * AxiMem::kBeatBytes;
      if (addr < base || addr >= base + span * beams_) continue;
      uint32_t beam = uint32_t((addr - base) / span);
      uint64_t slot = (addr - base) % span / channels_;
      // A full-size spectrum spans several beats, so count its first beat only
      if ((addr - base) % channels_ != 0) continue;
      for (Stretch& s : stretches_) {
        if (s.beam != beam || s.dropped) continue;
        if (((slot - s.first) & (depth - 1)) < s.count) s.issued++;
      }
    }
  }

  TopHarness& h_;
  uint32_t beams_;
  uint32_t channels_;
  std::vector<uint64_t> next_;
  std::vector<uint64_t> silent_;
  std::vector<int64_t> open_;
  std::vector<Stretch> stretches_;
  uint64_t missing_ = 0;
  uint64_t periods_ = 0;
  uint32_t stall_base_ = 0;
  uint32_t worst_level_ = 0;
};

// Packets back to back, the passes on only for the search, and LAG_LIMIT
void configure(TopHarness& h, bool search, uint32_t lag_limit) {
  h.stream.valid_gap_percent = 0;
  h.stream.packet_gap_max = 0;
  h.write(MFRB_CONTROL, 0);
  if (!search) h.write(MFRB_SH_PASS_EN, 0);
  h.search_reset();
  h.write(MFRB_LAG_LIMIT, lag_limit);
  h.write(MFRB_CONTROL, MFRB_CONTROL_ENABLE);
}

// Every beam loses 1,000 samples, sends one spectrum, and its next packet
// jumps ahead again. The second gap becomes the beam's pending gap. LAG_LIMIT
// 1,024 keeps lag fill out of it.
void two_gaps(TopHarness& h, GapPlan& plan, Order order, uint64_t second) {
  const uint32_t beams = h.model.sizes().num_beams;
  char what[96];
  std::snprintf(what, sizeof what, "two gaps a beam in %s, second of %s", order_name(order),
                second ? std::to_string(second).c_str() : "1 to 8");
  plan.start_phase(what);
  size_t first_stretch = plan.stretches().size();
  plan.periods(4, order);

  // Gap of 1,000, a spectrum, then the second gap
  for (uint32_t beam = 0; beam < beams; beam++) plan.skip(beam, 1000);
  plan.periods(2, order);
  for (uint32_t beam = 0; beam < beams; beam++) {
    plan.skip(beam, second ? second : 1 + h.beamformer.uniform(0, 7));
  }
  plan.periods(40, order);
  plan.end_phase(what);

  // The second gap closes two periods after the first, and the W channel
  // carries one beat a cycle, so no beam can have issued its 1,000 pass-0
  // fill beats by then
  uint32_t overlapping = 0;
  for (size_t k = first_stretch; k < plan.stretches().size(); k++) {
    if (plan.stretches()[k].unfinished_before > 0) overlapping++;
  }
  h.progress("%u of %u beams closed the second gap during the first fill", overlapping, beams);
  h.check(overlapping == beams, "%u of %u beams had their second gap while the first fill ran",
          overlapping, beams);
}

void test_gap_pending_order(TopHarness& h) {
  configure(h, false, 1024);
  h.mem.set_write_latency(4, 12);
  GapPlan plan(h, 30000);
  plan.periods(8, Order::kForward);
  two_gaps(h, plan, Order::kForward, 3);
  two_gaps(h, plan, Order::kReverse, 1);
  two_gaps(h, plan, Order::kRandom, 0);
  plan.report();
  plan.check_counts();
}

// The same with the search running, so that its reads compete with the fills,
// and with the memory model's random read latency and write-response stalls
void test_gap_pending_memory(TopHarness& h) {
  configure(h, true, 1024);
  GapPlan plan(h, 30000);
  plan.periods(8, Order::kForward);
  two_gaps(h, plan, Order::kForward, 3);
  two_gaps(h, plan, Order::kReverse, 1);
  two_gaps(h, plan, Order::kRandom, 0);
  plan.report();
  plan.check_counts();
}

// Sequence numbers run across 2^48 while the first fills are written
void test_gap_pending_wrap(TopHarness& h) {
  configure(h, false, 1024);
  h.mem.set_write_latency(4, 12);
  GapPlan plan(h, seq_add(0, -620));
  plan.periods(8, Order::kForward);
  h.progress("beams at %llu, the first gap crosses the wrap",
             (unsigned long long)plan.next(0));
  two_gaps(h, plan, Order::kRandom, 0);
  two_gaps(h, plan, Order::kReverse, 2);
  plan.report();
  plan.check_counts();
}

// Every beam loses 1,000 samples and then three single samples, each gap
// closed by one spectrum, so that all four arrive within three periods, while
// the first fill is written
void test_gap_pending_four(TopHarness& h) {
  const uint32_t beams = h.model.sizes().num_beams;
  configure(h, false, 1024);
  h.mem.set_write_latency(4, 12);
  GapPlan plan(h, 50000);
  plan.periods(8, Order::kForward);

  plan.start_phase("four gaps a beam in random order");
  for (uint32_t beam = 0; beam < beams; beam++) plan.skip(beam, 1000);
  plan.period(Order::kRandom);
  for (uint32_t gap = 0; gap < 3; gap++) {
    for (uint32_t beam = 0; beam < beams; beam++) plan.skip(beam, 1);
    plan.period(Order::kRandom);
  }
  plan.periods(40, Order::kRandom);
  plan.end_phase("four gaps a beam");

  // The fourth gap closes three periods after the first, before its 1,000
  // pass-0 beats can have been issued on the W channel
  plan.report();
  uint32_t fourth = plan.overlapped(3, 1);
  h.progress("%u of %u beams closed their fourth gap during the first fill", fourth, beams);
  h.check(fourth == beams, "%u of %u beams had their fourth gap while the first fill ran", fourth,
          beams);
  plan.check_counts();
}

// Three gaps a beam of different lengths, each after one spectrum. Beam 0
// starts a fill of GAP_MAX samples, the pass limit GAP_MAX >> p in every pass
// p, and beam 1 a pending gap of that size. Beam 3 moves back by more than
// GAP_MAX while its fills run, which drops what is left of them. Packets go
// out lowest sequence number first, so that no beam lags by more than
// LAG_LIMIT and every stretch is a gap of its own. The stretches of a beam
// span less than two pass-1 ring depths, so no live write can overtake a fill
// of the same beam in pass 1.
void test_gap_pending_lengths(TopHarness& h) {
  const uint32_t beams = h.model.sizes().num_beams;
  configure(h, false, 1024);
  GapPlan plan(h, 70000);
  plan.periods(8, Order::kForward);

  const uint64_t lengths[3][4] = {{1024, 600, 3, 1000}, {840, 1024, 1021, 800}, {1, 200, 600, 0}};
  plan.start_phase("three gaps a beam of 1 to 1,024 samples, beam 3 moving back");
  for (uint32_t round = 0; round < 3; round++) {
    for (uint32_t beam = 0; beam < beams; beam++) {
      uint64_t length = lengths[round][beam % 4];
      if (round == 2 && beam % 4 == 3) {
        plan.jump_back(beam, 3000);
      } else {
        plan.skip(beam, length);
      }
    }
    plan.periods(2, Order::kAscending);
  }
  plan.periods(40, Order::kAscending);
  plan.end_phase("three gaps a beam");

  // Check that a beam met its third gap with two fills unwritten
  plan.report();
  uint32_t both = plan.overlapped(2, 2);
  h.progress("%u beams closed their third stretch with two fills unfinished", both);
  h.check(both >= 1, "no beam reached its third gap with two fills unfinished");
  plan.check_counts();
}

// Beam 3 moves N 700 samples ahead, so the others are lag-filled and then
// bring a gap of LAG_LIMIT samples each. One spectrum later beams 0 to 2 miss
// one to three samples and beam 3 moves GAP_MAX ahead, so the second stretch
// of beams 0 to 2 comes as a lag-fill item and a gap that directly follow each
// other and together pass GAP_MAX >> p in every pass p. It arrives while the
// first fill runs. One spectrum later every beam loses a third stretch.
void test_gap_pending_lag(TopHarness& h) {
  const uint32_t beams = h.model.sizes().num_beams;
  const uint32_t lag_limit = 16;
  const uint64_t gap_max = 1024;
  configure(h, false, lag_limit);
  GapPlan plan(h, 90000);
  plan.periods(8, Order::kForward);

  // First stretch, beam 3 first
  plan.start_phase("lag fill, then a second and a third stretch in every beam");
  for (uint32_t beam = 0; beam < beams; beam++) plan.skip(beam, 700);
  plan.period(Order::kReverse);
  plan.period(Order::kForward);

  // Second stretch, a short silence ending with the move of beam 3
  const uint64_t silent[4] = {3, 2, 1, 0};
  const uint64_t span = 3;
  for (uint64_t p = 0; p < span; p++) {
    for (uint32_t beam = 0; beam < beams; beam++) {
      if (silent[beam % 4] > 0 && p == span - silent[beam % 4]) plan.silence(beam, silent[beam % 4]);
    }
    plan.period(Order::kForward);
  }
  for (uint32_t beam = 0; beam < beams; beam++) plan.skip(beam, gap_max);
  plan.period(Order::kReverse);
  plan.period(Order::kForward);

  // Third stretch, with lag fill where it lasts over LAG_LIMIT periods
  const uint64_t third[4] = {3, 20, 5, 2};
  for (uint32_t beam = 0; beam < beams; beam++) plan.silence(beam, third[beam % 4]);
  plan.periods(60, Order::kRandom);
  plan.end_phase("lag fill and three stretches");

  plan.report();
  uint32_t second_during_fill = plan.overlapped(1, 1);
  uint32_t third_during_fill = plan.overlapped(2, 1);
  h.progress("%u beams closed their second stretch and %u their third with a fill unfinished",
             second_during_fill, third_during_fill);
  h.check(second_during_fill >= 1, "no beam reached its second stretch while a fill ran");
  h.check(third_during_fill >= 1, "no beam reached its third stretch while a fill ran");
  plan.check_counts();
}

}  // namespace

const std::vector<TestEntry>& gap_pending_test_list() {
  static const std::vector<TestEntry> tests = {
      {"fe_gap_pending_order", "a second gap in every beam during its first fill, three orders",
       test_gap_pending_order},
      {"fe_gap_pending_four", "four gaps in every beam during its first fill",
       test_gap_pending_four},
      {"fe_gap_pending_lengths", "three gaps a beam of 1 to 1,024 samples and a move back",
       test_gap_pending_lengths},
      {"fe_gap_pending_lag", "lag fill, then two more stretches in every beam during the fills",
       test_gap_pending_lag},
      {"fe_gap_pending_memory", "a second gap during the first fill, search on, random memory",
       test_gap_pending_memory},
      {"fe_gap_pending_wrap", "a second gap during the first fill across the 2^48 wrap",
       test_gap_pending_wrap},
  };
  return tests;
}
