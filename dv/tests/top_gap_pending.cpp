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
  // Dropped by a search reset, so that no ring beat may be issued for it
  bool cleared = false;
  // Earlier stretches of the beam whose fill was unfinished when this one closed
  uint32_t unfinished_before = 0;
  // Index of the oldest of them, or -1
  int64_t oldest_unfinished = -1;
};

// Per-beam sequence plan, the stretches it leaves, and the FIFO bound checks
class GapPlan {
 public:
  GapPlan(TopHarness& h, uint64_t first, uint64_t pace = kPace)
      : h_(h),
        beams_(h.model.sizes().num_beams),
        channels_(h.model.sizes().num_channels),
        pace_(pace) {
    next_.assign(beams_, first);
    silent_.assign(beams_, 0);
    open_.assign(beams_, -1);
    flaps_.assign(beams_, 0);
    flap_samples_.assign(beams_, 4);
    h_.on_edge = [this](const EdgeSample& edge) { observe(edge); };
  }
  ~GapPlan() { h_.on_edge = nullptr; }

  // Entries that one period of input can put into the input FIFO: per packet a
  // header, NUM_CHANNELS / 16 data beats, one gap or resync item and a lag-fill
  // item for each other beam
  uint32_t period_entries() const { return busiest() * (1 + channels_ / 16 + beams_); }

  // Fill beats of each pass stay behind live spectra, so with no gap holding
  // the stream the front end empties the FIFO within each period: a period
  // takes it NUM_CHANNELS / 4 cycles a packet plus one an item, and a held
  // write response at most kLongestResponseStall more, well inside the pace.
  // The mark therefore never passes one period of input.
  uint32_t hwm_limit() const {
    uint64_t front_end = uint64_t(busiest()) * (channels_ / 4 + beams_ + 1) + kLongestResponseStall;
    h_.check(front_end < pace_, "a period of %llu cycles at the front end does not fit the pace",
             (unsigned long long)front_end);
    return period_entries();
  }

  uint64_t next(uint32_t beam) const { return next_[beam]; }
  const std::vector<Stretch>& stretches() const { return stretches_; }
  uint32_t worst_level() const { return worst_level_; }
  void forget_levels() { worst_level_ = 0; }
  uint32_t most_beyond() const { return most_beyond_; }
  void progress_every(uint64_t periods) { progress_every_ = periods; }

  // The beam's next packet jumps ahead, so it brings a gap
  void skip(uint32_t beam, uint64_t samples) {
    for (uint64_t k = 0; k < samples; k++) miss(beam);
  }

  // Skip at least the given number of samples, up to the next multiple of 4,
  // so that the stretch leaves a gap in every pass
  void lose(uint32_t beam, uint64_t samples = 4) {
    uint64_t end = seq_add(next_[beam], int64_t(samples));
    skip(beam, samples + (4 - end % 4) % 4);
  }

  // In the next period the beam sends the given number of spectra more, each
  // after a stretch lost by lose()
  void flap(uint32_t beam, uint32_t stretches, uint64_t samples = 4) {
    flaps_[beam] = stretches;
    flap_samples_[beam] = samples;
  }

  // Move a beam ahead by more than GAP_MAX, which also holds one packet and
  // resynchronizes the beam at the next one
  void jump_ahead(uint32_t beam, uint64_t samples) {
    jump_back(beam, 0);
    next_[beam] = seq_add(next_[beam], int64_t(samples));
  }

  // A search reset drops every fill, and each beam starts again at its next
  // packet
  void forget() {
    for (Stretch& s : stretches_) {
      if (!s.dropped && s.issued < s.count) s.cleared = true;
      s.dropped = true;
    }
    open_.assign(beams_, -1);
  }

  // Pass-0 beats issued for fills that a search reset dropped
  uint64_t stray_beats() const { return stray_beats_; }

  // Unfinished fills of a beam, counting stretches from index from on
  uint32_t unfinished(uint32_t beam, size_t from = 0) const {
    uint32_t count = 0;
    for (size_t k = from; k < stretches_.size(); k++) {
      const Stretch& s = stretches_[k];
      if (s.beam == beam && s.closed && !s.dropped && s.issued < s.count) count++;
    }
    return count;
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

  // One period, each beam sending its next sample or missing it. A length
  // other than 0 takes the place of the pace.
  void period(Order order, uint64_t length = 0) {
    uint64_t begin = h_.cycle();
    uint64_t pace = length ? length : pace_;
    uint32_t packets = 0;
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
      for (uint32_t k = 0; k <= flaps_[beam]; k++) {
        if (k > 0) lose(beam, flap_samples_[beam]);
        close(beam);
        h_.send(h_.beamformer.spectrum_packet(beam, next_[beam]));
        next_[beam] = seq_add(next_[beam], 1);
        packets++;
      }
      flaps_[beam] = 0;
    }
    busiest_ = std::max(busiest_, packets);

    // Read the FIFO in the last cycles of the period
    uint64_t spent = h_.cycle() - begin;
    if (pace > spent + 6) h_.run(pace - spent - 6);
    uint32_t level = h_.read(MFRB_IN_FIFO_LEVEL);
    worst_level_ = std::max(worst_level_, level);
    if (periods_++ % progress_every_ == 0) {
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
    busiest_ = 0;
    most_beyond_ = 0;
    h_.progress("%s", what);
  }

  // Check the stall and the mark against their bounds, unless the phase may
  // fill the overflow queue, then wait for the fills
  void end_phase(const char* what, bool bounded = true) {
    uint32_t stalled = h_.read(MFRB_CNT_IN_STALL) - stall_base_;
    uint32_t hwm = h_.read(MFRB_IN_FIFO_HWM);
    uint32_t limit = hwm_limit();
    h_.progress("%s: CNT_IN_STALL %u, IN_FIFO_HWM %u of %u (limit %u), highest level at a period "
                "end %u, up to %u pass-0 gaps beyond the three of each tracker",
                what, stalled, hwm, h_.model.sizes().in_fifo_depth, limit, worst_level_,
                most_beyond_);
    if (bounded) {
      h_.check(stalled == 0, "%s: input held for %u cycles by a full FIFO", what, stalled);
      h_.check(hwm <= limit, "%s: IN_FIFO_HWM reached %u, limit %u", what, hwm, limit);
    }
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

  // Beams whose stretch of that index, counted from stretch from on, closed
  // while the fill of their first stretch from there on was unfinished
  uint32_t during_first_fill(size_t from, size_t index) const {
    uint32_t beams = 0;
    for (uint32_t beam = 0; beam < beams_; beam++) {
      std::vector<size_t> own;
      for (size_t k = from; k < stretches_.size(); k++) {
        if (stretches_[k].beam == beam && stretches_[k].closed) own.push_back(k);
      }
      if (own.size() <= index) continue;
      if (stretches_[own[index]].oldest_unfinished == int64_t(own[0])) beams++;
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
    for (size_t k = 0; k < stretches_.size(); k++) {
      const Stretch& earlier = stretches_[k];
      if (&earlier == &s || earlier.beam != beam || earlier.dropped || !earlier.closed) continue;
      if (earlier.issued >= earlier.count) continue;
      if (s.unfinished_before++ == 0) s.oldest_unfinished = int64_t(k);
    }
    open_[beam] = -1;

    // Count the unfinished gaps that an active fill and two pending entries
    // cannot hold
    uint32_t beyond = 0;
    for (uint32_t b = 0; b < beams_; b++) {
      uint32_t count = unfinished(b);
      if (count > 3) beyond += count - 3;
    }
    most_beyond_ = std::max(most_beyond_, beyond);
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
        if (s.beam != beam || (s.dropped && !s.cleared)) continue;
        if (((slot - s.first) & (depth - 1)) >= s.count) continue;
        if (s.cleared) {
          stray_beats_++;
        } else {
          s.issued++;
        }
      }
    }
  }

  // Most packets sent in one period of the phase, and at least one a beam
  uint32_t busiest() const { return std::max(beams_, busiest_); }

  TopHarness& h_;
  uint32_t beams_;
  uint32_t channels_;
  uint64_t pace_;
  uint64_t progress_every_ = 8;
  uint32_t busiest_ = 0;
  uint32_t most_beyond_ = 0;
  uint64_t stray_beats_ = 0;
  std::vector<uint64_t> next_;
  std::vector<uint64_t> silent_;
  std::vector<int64_t> open_;
  std::vector<uint32_t> flaps_;
  std::vector<uint64_t> flap_samples_;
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

// Every beam given loses an outage and then further stretches of at least the
// given length, each ending on a multiple of 4 so that every pass has a gap.
// The outage closes with the first spectrum of the next period, and after it
// a beam closes up to the given number of stretches a period.
size_t outage_and_stretches(GapPlan& plan, const std::vector<uint32_t>& beams, uint32_t stretches,
                            uint32_t per_period, Order order, uint64_t samples = 4,
                            uint64_t outage = 1000) {
  size_t from = plan.stretches().size();
  for (uint32_t beam : beams) plan.lose(beam, outage);
  uint32_t closed = 1;
  bool first = true;
  while (closed < stretches) {
    uint32_t now = std::min(stretches - closed, first ? per_period - 1 : per_period);
    for (uint32_t beam : beams) {
      if (!first) plan.lose(beam, samples);
      plan.flap(beam, first ? now : now - 1, samples);
    }
    plan.period(order);
    closed += now;
    first = false;
  }
  if (first) plan.period(order);
  return from;
}

std::vector<uint32_t> every_beam(TopHarness& h) {
  std::vector<uint32_t> beams(h.model.sizes().num_beams);
  std::iota(beams.begin(), beams.end(), 0);
  return beams;
}

// Check that the last stretch of each beam given closed while the beam's
// first fill from stretch from on was unfinished
void check_during_first_fill(TopHarness& h, GapPlan& plan, size_t from, uint32_t stretches,
                             uint32_t beams) {
  uint32_t seen = plan.during_first_fill(from, stretches - 1);
  h.progress("%u of %u beams closed stretch %u while their first fill ran", seen, beams,
             stretches);
  h.check(seen == beams, "%u of %u beams closed stretch %u while their first fill ran", seen,
          beams, stretches);
}

// Every beam loses an outage and short stretches, two a period, under the
// stall and FIFO bounds
void every_beam_phase(TopHarness& h, GapPlan& plan, uint32_t stretches, Order order,
                      const char* where) {
  char what[96];
  std::snprintf(what, sizeof what, "every beam loses %u stretches %s, %s", stretches, where,
                order_name(order));
  plan.start_phase(what);
  size_t from = outage_and_stretches(plan, every_beam(h), stretches, 2, order);
  plan.periods(48, order);
  plan.end_phase(what);
  check_during_first_fill(h, plan, from, stretches, h.model.sizes().num_beams);
}

// One beam at a time loses 600 samples and then three, four and seven more
// stretches, four a period, while the other beams send every sample. The
// stretches close within two periods, before the W channel can have carried
// the 1,050 beats of the outage's fill. The outage is kept short so that the
// other beams lag the flapping one by less than LAG_LIMIT 1,024 and are never
// lag-filled.
void test_gap_queue_beam(TopHarness& h) {
  configure(h, false, 1024);
  h.mem.set_write_latency(4, 12);
  GapPlan plan(h, 40000);
  plan.periods(8, Order::kForward);

  const uint32_t cases[3][2] = {{0, 4}, {1, 5}, {3, 8}};
  for (const auto& c : cases) {
    char what[80];
    std::snprintf(what, sizeof what, "beam %u loses %u stretches during its first fill", c[0],
                  c[1]);
    plan.start_phase(what);
    size_t from = outage_and_stretches(plan, {c[0]}, c[1], 4, Order::kRandom, 4, 600);
    plan.periods(40, Order::kRandom);
    plan.end_phase(what);
    check_during_first_fill(h, plan, from, c[1], 1);
  }
  plan.report();
  plan.check_counts();
}

// Every beam loses an outage and then three, four and seven more stretches,
// two a period, in three orders of the beams
void test_gap_queue_all(TopHarness& h) {
  configure(h, false, 1024);
  h.mem.set_write_latency(4, 12);
  GapPlan plan(h, 40000);
  plan.periods(8, Order::kForward);

  every_beam_phase(h, plan, 4, Order::kForward, "during its first fill");
  every_beam_phase(h, plan, 5, Order::kReverse, "during its first fill");
  every_beam_phase(h, plan, 8, Order::kRandom, "during its first fill");
  plan.report();
  plan.check_counts();
}

// Every beam loses 900 samples and three stretches of 100 samples or more,
// beam 2 four. The stretches are long so that their fills cannot be finished
// by the time the beams move, and the outage is short so that no beam lags by
// more than LAG_LIMIT 1,024 in the period that closes it. Then, while their later gaps wait, beam 2 moves 4,000
// samples back and beam 1 2,400 samples ahead, and each resynchronizes at its
// next packet. Beam 2 loses two short stretches in its new epoch. The memory model stalls write responses at
// random. Both moves leave the other beams more than LAG_LIMIT + GAP_MAX
// behind the newest one, so that no beam is lag-filled.
void test_gap_queue_resync(TopHarness& h) {
  const uint32_t beams = h.model.sizes().num_beams;
  configure(h, false, 1024);
  GapPlan plan(h, 60000);
  plan.periods(8, Order::kForward);

  const char* what = "resyncs back and ahead while gaps wait";
  plan.start_phase(what);
  size_t from = outage_and_stretches(plan, every_beam(h), 2, 2, Order::kForward, 100, 900);
  for (uint32_t beam = 0; beam < beams; beam++) {
    plan.lose(beam, 100);
    plan.flap(beam, beam == 2 ? 2 : 1, 100);
  }
  plan.period(Order::kForward);

  // Move beams 2 and 1 with gaps beyond their trackers
  for (uint32_t beam : {2u, 1u}) {
    uint32_t waiting = plan.unfinished(beam, from);
    h.progress("beam %u moves with %u unfinished fills", beam, waiting);
    h.check(waiting >= 4, "beam %u had %u unfinished fills when it moved", beam, waiting);
  }
  plan.jump_back(2, 4000);
  plan.jump_ahead(1, 2400);
  plan.period(Order::kForward);
  plan.period(Order::kForward);

  // Lose two stretches in the new epoch of beam 2
  plan.lose(2);
  plan.flap(2, 1);
  plan.periods(48, Order::kForward);
  plan.end_phase(what);

  check_during_first_fill(h, plan, from, 4, beams);
  plan.report();
  plan.check_counts();
}

// Every beam loses 900 samples and four stretches of 100 samples or more, and
// a search reset comes while the later gaps wait. The stretches are long so
// that their fills cannot be finished by the time of the reset. No ring beat
// of a dropped fill may be issued after the reset. The restarted beams then
// lose an outage and four short stretches.
void test_gap_queue_clear(TopHarness& h) {
  const uint32_t beams = h.model.sizes().num_beams;
  configure(h, false, 1024);
  h.mem.set_write_latency(4, 12);
  GapPlan plan(h, 80000);
  plan.periods(8, Order::kForward);

  plan.start_phase("every beam loses 5 stretches, then a search reset");
  size_t from = outage_and_stretches(plan, every_beam(h), 5, 2, Order::kRandom, 100, 900);
  uint32_t waiting = 0;
  for (uint32_t beam = 0; beam < beams; beam++) {
    waiting += plan.unfinished(beam, from) > 3 ? 1 : 0;
  }
  h.progress("%u of %u beams have more than three unfinished fills at the reset", waiting, beams);
  h.check(waiting == beams, "%u of %u beams had more than three unfinished fills at the reset",
          waiting, beams);
  h.search_reset();
  plan.forget();

  plan.periods(8, Order::kForward);
  every_beam_phase(h, plan, 5, Order::kRandom, "after the reset");
  h.progress("%llu pass-0 beats issued for fills dropped by the reset",
             (unsigned long long)plan.stray_beats());
  h.check(plan.stray_beats() == 0, "%llu pass-0 beats issued for fills dropped by the reset",
          (unsigned long long)plan.stray_beats());
  plan.report();
  plan.check_counts();
}

// The outage of every beam ends just below 2^48, and its last stretch runs
// across the wrap of every pass while the fills below it are written
void test_gap_queue_wrap(TopHarness& h) {
  configure(h, false, 1024);
  h.mem.set_write_latency(4, 12);
  GapPlan plan(h, seq_add(0, -1036));
  plan.periods(8, Order::kForward);
  h.progress("beams at %llu, the stretches after the outage cross the wrap",
             (unsigned long long)plan.next(0));

  every_beam_phase(h, plan, 5, Order::kRandom, "across the wrap");
  const Stretch& last = plan.stretches().back();
  h.check(last.first > seq_add(0, -8) && last.first + last.count > seq_add(0, -1),
          "the last stretch, %llu missing from %llu, does not cross the wrap",
          (unsigned long long)last.count, (unsigned long long)last.first);

  every_beam_phase(h, plan, 5, Order::kReverse, "after the wrap");
  plan.report();
  plan.check_counts();
}

// Between two phases under the usual bounds, every beam loses 900 samples and
// then GAP_QUEUE_DEPTH / NUM_BEAMS + 12 more stretches of 16 samples or more,
// two a period. Each pass then has more gaps beyond the trackers than its
// overflow queue holds, and the queue heads wait for the long fills of the
// outage. Here a gap may wait and the input may stall, but every packet must
// be taken and the rings must stay right. A beam's stretches stay within one
// pass-1 ring depth, because a live write that overtakes an unfinished fill
// counts in CNT_RING_OVERRUN, which the front-end model does not predict.
void test_gap_queue_full(TopHarness& h) {
  const mfrb::Sizes& sizes = h.model.sizes();
  const uint32_t beams = sizes.num_beams;
  const uint32_t stretches = 1 + sizes.gap_queue_depth / beams + 12;
  configure(h, false, 1024);
  h.mem.set_write_latency(4, 12);
  GapPlan plan(h, 20000);
  plan.periods(8, Order::kForward);

  every_beam_phase(h, plan, 5, Order::kRandom, "before the queue fills");

  char what[96];
  std::snprintf(what, sizeof what, "every beam loses 900 samples and %u stretches of 16",
                stretches - 1);
  plan.start_phase(what);
  std::vector<uint64_t> first(beams);
  for (uint32_t beam = 0; beam < beams; beam++) first[beam] = plan.next(beam);
  outage_and_stretches(plan, every_beam(h), stretches, 2, Order::kRandom, 16, 900);
  plan.periods(40, Order::kRandom);
  plan.end_phase(what, false);
  h.check(h.stream.idle(), "%zu packets still queued after the fills", h.stream.queued());

  // Check that the phase overfilled a queue and kept to the pass-1 ring. With
  // no gap waiting, IN_FIFO_HWM stays within one period of input.
  uint32_t hwm = h.read(MFRB_IN_FIFO_HWM);
  h.progress("up to %u pass-0 gaps beyond the trackers, queue depth %u, IN_FIFO_HWM %u",
             plan.most_beyond(), sizes.gap_queue_depth, hwm);
  h.check(plan.most_beyond() > sizes.gap_queue_depth,
          "only %u pass-0 gaps beyond the trackers, queue depth %u", plan.most_beyond(),
          sizes.gap_queue_depth);
  h.check(hwm > plan.hwm_limit(), "IN_FIFO_HWM %u within %u, so no gap waited for its queue", hwm,
          plan.hwm_limit());
  const uint64_t span_limit = uint64_t(sizes.ring_depth(1)) << 1;
  for (uint32_t beam = 0; beam < beams; beam++) {
    uint64_t span = uint64_t(mfrb::seq_diff(plan.next(beam), first[beam]));
    h.check(span <= span_limit, "beam %u spans %llu samples, more than the pass-1 ring", beam,
            (unsigned long long)span);
  }

  every_beam_phase(h, plan, 5, Order::kForward, "after the queue drained");
  plan.report();
  plan.check_counts();
}

// Every beam loses three stretches of 1,000 samples or more, each closed by
// one spectrum, in three periods back to back. In pass 1 the three fills hold
// over 1,500 samples, more than the ring, so the third spectrum of a beam
// would overwrite the start of its first fill while the scheduler still
// waits there. The writer must hold that spectrum until the fills catch up,
// so the input may stall here, but no overrun may be counted.
void test_gap_ring_lead(TopHarness& h) {
  const mfrb::Sizes& sizes = h.model.sizes();
  const uint32_t beams = sizes.num_beams;
  configure(h, false, 1024);
  h.mem.set_write_latency(4, 12);
  GapPlan plan(h, 110000);
  plan.periods(8, Order::kForward);

  const char* what = "three stretches of 1,000 in every beam, one period apart";
  plan.start_phase(what);
  size_t from = plan.stretches().size();
  std::vector<uint64_t> first(beams);
  for (uint32_t beam = 0; beam < beams; beam++) first[beam] = plan.next(beam);
  for (uint32_t round = 0; round < 3; round++) {
    for (uint32_t beam = 0; beam < beams; beam++) plan.lose(beam, 1000);
    plan.period(Order::kForward);
  }
  std::vector<uint64_t> last(beams);
  for (uint32_t beam = 0; beam < beams; beam++) last[beam] = plan.next(beam);
  plan.periods(40, Order::kForward);
  plan.end_phase(what, false);
  check_during_first_fill(h, plan, from, 3, beams);

  // Check that each beam's stretches span more than the pass-1 ring
  const uint64_t ring = uint64_t(sizes.ring_depth(1)) << 1;
  for (uint32_t beam = 0; beam < beams; beam++) {
    uint64_t span = uint64_t(mfrb::seq_diff(last[beam], first[beam]));
    h.progress("beam %u spans %llu samples over its three stretches, the pass-1 ring %llu", beam,
               (unsigned long long)span, (unsigned long long)ring);
    h.check(span > ring, "beam %u spans only %llu samples, within the pass-1 ring", beam,
            (unsigned long long)span);
  }

  // Check that no live write overtook a fill
  uint32_t overruns = h.read(MFRB_CNT_RING_OVERRUN);
  h.progress("CNT_RING_OVERRUN %u, CNT_IN_STALL %u, IN_FIFO_HWM %u", overruns,
             h.read(MFRB_CNT_IN_STALL), h.read(MFRB_IN_FIFO_HWM));
  h.check(overruns == 0, "CNT_RING_OVERRUN %u after live writes behind unfinished fills",
          overruns);
  plan.report();
  plan.check_counts();
}

// LAG_LIMIT 32, and beam 3 is first in every period, so its packet after the
// outage lag-fills the other beams by about 970 samples before their own gap
// of 32 follows. Every beam then loses four more stretches, two a period,
// while those fills run. A period moves N by at most 16 samples, so no later
// stretch is lag-filled.
void test_gap_queue_lag(TopHarness& h) {
  configure(h, false, 32);
  h.mem.set_write_latency(4, 12);
  GapPlan plan(h, 30000);
  plan.periods(8, Order::kReverse);
  every_beam_phase(h, plan, 5, Order::kReverse, "after a lag fill");
  uint32_t lags = h.read(MFRB_CNT_LAG_SAMPLES);
  h.progress("CNT_LAG_SAMPLES %u", lags);
  h.check(lags > 0, "no beam was lag-filled");
  plan.report();
  plan.check_counts();
}

// Full size at the real rate: every beam at 50,000, 4,000 cycles later at
// 51,001 (an outage of 1,000 samples), then in each of the next periods every
// beam loses one spectrum, as a link that flaps, and from then on sends every
// sample. LAG_LIMIT keeps its reset value. By default every pass is turned
// off, because the search needs about 14 million cycles for the blocks of the
// outage before the end-of-test checks can start. +search=1 keeps the three
// passes on, as at reset, so that the search's memory traffic competes with
// the fills, and waits for the search to go idle before those checks.
void gap_flap_realtime(TopHarness& h, uint32_t losses) {
  const mfrb::Sizes& sizes = h.model.sizes();
  const uint32_t beams = sizes.num_beams;
  const uint64_t pace = 38400;
  const uint64_t periods = std::max<uint64_t>(losses + 7, 10);
  std::string search_match = Verilated::commandArgsPlusMatch("search=");
  const bool search = !search_match.empty() && search_match != "+search=0";
  const uint64_t search_limit = 32000000;
  h.watchdog_cycles = std::max<uint64_t>(
      h.watchdog_cycles, (periods + 2) * pace + 8000000 + (search ? search_limit : 0));
  configure(h, search, 256);
  h.progress("passes %s", search ? "on, as at reset" : "off");

  // Entries of one period of input, the 32 packets with a gap item and a
  // lag-fill item for every beam. The front end takes a period in 8,192
  // cycles and nothing may hold the stream behind a fill, so the FIFO is
  // empty at every period end and never holds more than this.
  const uint32_t hwm_limit = beams * (1 + sizes.num_channels / 16) + 2 * beams;

  // Send 50,000 and, at T0, 51,001
  GapPlan plan(h, 50000, pace);
  plan.progress_every(1);
  h.progress("%u beams at 50000, at 51001 after 4,000 cycles, then %u single losses a beam in "
             "the periods that follow, %llu periods in all",
             beams, losses, (unsigned long long)periods);
  // Each period ends with eight cycles of register reads, which are kept
  // ahead of the next burst so that every burst starts on its exact cycle
  const uint64_t t0 = h.cycle() + 4000;
  plan.period(Order::kForward, 4000 - 16);
  for (uint32_t beam = 0; beam < beams; beam++) plan.skip(beam, 1000);

  // Send one spectrum a beam at T0 + 38,400 k
  uint32_t opening_hwm = 0;
  for (uint64_t k = 0; k <= periods; k++) {
    if (k == 1) {
      opening_hwm = h.read(MFRB_IN_FIFO_HWM);
      h.write(MFRB_IN_FIFO_HWM, 0);
      plan.forget_levels();
    }
    uint64_t at = t0 + pace * k;
    h.check(h.cycle() <= at, "burst %llu due at cycle %llu, now %llu", (unsigned long long)k,
            (unsigned long long)at, (unsigned long long)h.cycle());
    if (at > h.cycle()) h.run(at - h.cycle());
    if (k >= 1 && k <= losses) {
      for (uint32_t beam = 0; beam < beams; beam++) plan.skip(beam, 1);
    }
    plan.period(Order::kForward, pace - 16);
  }

  // Check the input while the spectra came at the real rate
  uint32_t stalled = h.read(MFRB_CNT_IN_STALL);
  uint32_t hwm = h.read(MFRB_IN_FIFO_HWM);
  h.progress("IN_FIFO_HWM %u over the two opening bursts, %u of %u after them (limit %u), "
             "highest level at a period end after the opening %u, CNT_IN_STALL %u",
             opening_hwm, hwm, sizes.in_fifo_depth, hwm_limit, plan.worst_level(), stalled);
  h.check(stalled == 0, "input held for %u cycles by a full FIFO", stalled);
  h.check(hwm <= hwm_limit, "IN_FIFO_HWM reached %u of %u after the opening, limit %u", hwm,
          sizes.in_fifo_depth, hwm_limit);
  h.check(plan.worst_level() == 0, "IN_FIFO_LEVEL %u at the end of a period",
          plan.worst_level());

  // Wait for the fills. With the search on, the search works through the
  // blocks of the outage long after the fills, so only the front end is awaited.
  h.progress("waiting for the fills");
  if (search) {
    const uint64_t fills_from = h.cycle();
    while (!(h.read(MFRB_STATUS) & MFRB_STATUS_FRONT_END_IDLE)) {
      if (h.cycle() - fills_from > 8000000) {
        h.check(false, "front end not idle after 8000000 cycles");
        break;
      }
      h.run(256);
    }
    h.progress("front end idle %llu cycles after the last spectrum",
               (unsigned long long)(h.cycle() - fills_from));
  } else {
    h.wait_front_end_idle(8000000);
  }
  uint32_t last = plan.during_first_fill(0, losses);
  h.progress("%u of %u beams lost their last spectrum while the fill of the outage ran", last,
             beams);
  h.check(last >= 1, "no beam lost its last spectrum while the fill of its outage ran");
  plan.check_counts();
  if (!search) return;

  // Let the search finish the blocks of the outage and every later block
  const uint32_t idle = MFRB_STATUS_FRONT_END_IDLE | MFRB_STATUS_SEARCH_IDLE | MFRB_STATUS_MM_IDLE;
  const uint64_t from = h.cycle();
  h.progress("waiting for the search to go idle");
  while ((h.read(MFRB_STATUS) & idle) != idle) {
    if (h.cycle() - from > search_limit) {
      h.check(false, "search not idle after %llu cycles", (unsigned long long)(h.cycle() - from));
      return;
    }
    h.run(1024);
  }
  h.progress("search idle %llu cycles after the fills, CNT_BLOCKS %u",
             (unsigned long long)(h.cycle() - from), h.read(MFRB_CNT_BLOCKS));
}

void test_gap_flap_realtime(TopHarness& h) { gap_flap_realtime(h, 3); }
void test_gap_flap_five_realtime(TopHarness& h) { gap_flap_realtime(h, 5); }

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
      {"fe_gap_queue_beam", "one beam loses 4, 5 and 8 stretches during its first fill",
       test_gap_queue_beam},
      {"fe_gap_queue_all", "every beam loses 4, 5 and 8 stretches during its first fill",
       test_gap_queue_all},
      {"fe_gap_queue_resync", "resyncs back and ahead while a beam's gaps wait",
       test_gap_queue_resync},
      {"fe_gap_queue_clear", "a search reset while gaps wait", test_gap_queue_clear},
      {"fe_gap_queue_wrap", "stretches across the 2^48 wrap while the fills run",
       test_gap_queue_wrap},
      {"fe_gap_queue_full", "more gaps than the overflow queue holds, then normal losses",
       test_gap_queue_full},
      {"fe_gap_queue_lag", "lag fill, then four stretches in every beam during the fills",
       test_gap_queue_lag},
      {"fe_gap_ring_lead", "three stretches of 1,000 in every beam, more than the pass-1 ring",
       test_gap_ring_lead},
      {"accept_gap_flap_realtime",
       "an outage and three single losses in every beam at the real rate, full size",
       test_gap_flap_realtime},
      {"accept_gap_flap_five_realtime",
       "an outage and five single losses in every beam at the real rate, full size",
       test_gap_flap_five_realtime},
  };
  return tests;
}
