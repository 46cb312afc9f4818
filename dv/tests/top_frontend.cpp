// Front-end tests at the top level

#include <algorithm>
#include <cstdio>
#include <deque>
#include <map>
#include <string>
#include <numeric>
#include <unordered_map>
#include <utility>
#include <vector>

#include "../../sw/mfrb_regs.h"
#include "Vmfrb_top.h"
#include "tb_top.h"

namespace {

using mfrb::seq_add;

// Periods of traffic, one spectrum a beam each
class Traffic {
 public:
  Traffic(TopHarness& h, uint64_t first) : h_(h), beams_(h.model.sizes().num_beams) {
    next_.assign(beams_, first);
    silent_.assign(beams_, 0);
  }

  Rfi rfi = Rfi::kNone;
  uint32_t flag_percent = 0;
  uint32_t mask = 0xFFFFFFFF;
  // Cycles a period, 0 to queue every period at once
  uint32_t pace = 0;

  void run(uint64_t periods) {
    std::vector<uint32_t> order(beams_);
    std::iota(order.begin(), order.end(), 0);
    for (uint64_t p = 0; p < periods; p++) {
      uint64_t begin = h_.cycle();
      if (pace > 0) {
        h_.wait_for([&] { return h_.stream.queued() <= beams_; }, 400000, "the input queue to drain");
      }

      std::shuffle(order.begin(), order.end(), h_.beamformer.rng());
      for (uint32_t beam : order) {
        if (silent_[beam] > 0) {
          silent_[beam]--;
        } else if (mask >> beam & 1) {
          uint16_t flags = h_.beamformer.chance(flag_percent) ? MFRB_UFLAG_BAD : 0;
          h_.send(h_.beamformer.spectrum_packet(beam, next_[beam], rfi, flags));
        }
        next_[beam] = seq_add(next_[beam], 1);
      }

      // Hold the period to its pace
      uint64_t spent = h_.cycle() - begin;
      if (pace > spent) h_.run(pace - spent);
    }
  }

  // A silent beam sends nothing while its time runs on
  void silence(uint32_t beam, uint64_t periods) { silent_[beam] = periods; }
  void skip(uint32_t beam, uint64_t samples) { next_[beam] = seq_add(next_[beam], int64_t(samples)); }
  void restart(uint64_t seq) { next_.assign(beams_, seq); }
  uint64_t next(uint32_t beam) const { return next_[beam]; }
  uint64_t newest() const { return *std::max_element(next_.begin(), next_.end()); }

 private:
  TopHarness& h_;
  uint32_t beams_;
  std::vector<uint64_t> next_;
  std::vector<uint64_t> silent_;
};

// The small build searches a beam in about 700 cycles per 32 samples, so a
// period of 300 cycles keeps the search ahead of the input with margin. Input
// sent back to back (about 64 cycles a period) outruns it and overruns the rings.
constexpr uint32_t kSearchPace = 300;

void varied_noise(TopHarness& h) {
  for (uint32_t beam = 0; beam < h.model.sizes().num_beams; beam++) {
    h.beamformer.noise(beam).mean = 60.0 + 30.0 * beam;
    h.beamformer.noise(beam).sigma = 4.0 + 6.0 * beam;
  }
}

void report_counts(TopHarness& h) {
  h.drain_stream();
  const mfrb::MfrbModel& m = h.model;
  h.progress("model: spectra %u flagged %u gap %u lag %u dup %u jump %u resync %u lost %u",
             m.counter(MFRB_CNT_SPECTRA), m.counter(MFRB_CNT_FLAGGED),
             m.counter(MFRB_CNT_GAP_SAMPLES), m.counter(MFRB_CNT_LAG_SAMPLES),
             m.counter(MFRB_CNT_DUP), m.counter(MFRB_CNT_JUMP), m.counter(MFRB_CNT_RESYNC),
             m.counter(MFRB_CNT_BEAM_LOST));
}

// Tests

void test_normal(TopHarness& h) {
  // Identity, reset values and the register window
  h.expect_reg(MFRB_ID, MFRB_ID_VALUE, 0xFFFFFFFF, "ID");
  uint32_t hwcfg = (1u << 24) | (7u << 12) | (6u << 8) | 4u;
  h.expect_reg(MFRB_HWCFG, hwcfg, 0xFF00FFFF, "HWCFG");
  h.expect_reg(MFRB_STATUS, 0x36, 0xFFFFFFFF, "STATUS after reset");
  h.expect_reg(MFRB_LAG_LIMIT, 256, 0xFFFFFFFF, "LAG_LIMIT after reset");
  h.expect_reg(MFRB_COMMIT_STATUS, 0x100, 0xFFFFFFFF, "COMMIT_STATUS after reset");
  h.expect_reg(MFRB_SH_RFI_CLIP, 0x00076A50, 0xFFFFFFFF, "SH_RFI_CLIP after reset");
  h.expect_reg(MFRB_MM_STATUS, 0x10000, 0xFFFFFFFF, "MM_STATUS after reset");
  bool slverr = false;
  uint32_t outside = h.read(0xFFFC, &slverr);
  h.check(slverr && outside == 0, "read outside the map: pslverr %u data 0x%x", slverr, outside);
  h.write(MFRB_ID, 0x12345678);
  h.expect_reg(MFRB_ID, MFRB_ID_VALUE, 0xFFFFFFFF, "ID after a write");

  // Traffic in every beam, a few flagged spectra, some back to back
  varied_noise(h);
  h.write(MFRB_IRQ_ENABLE, MFRB_EVT_GAP | MFRB_EVT_HDR_ERR);
  Traffic traffic(h, 1000);
  traffic.flag_percent = 2;
  h.progress("300 periods with random valid gaps");
  traffic.run(300);
  h.drain_stream();
  h.progress("300 periods back to back");
  h.stream.valid_gap_percent = 0;
  h.stream.packet_gap_max = 0;
  uint64_t begin = h.cycle();
  uint64_t packets = h.stream.packets_sent();
  traffic.run(300);

  // Time the front end from the first packet to idle
  h.drain_stream();
  while ((h.read(MFRB_STATUS) & MFRB_STATUS_FRONT_END_IDLE) == 0) {
    if (h.cycle() - begin > 2000000) {
      h.check(false, "front end not idle after the back-to-back periods");
      break;
    }
    h.run(8);
  }
  uint64_t spent = h.cycle() - begin;
  packets = h.stream.packets_sent() - packets;
  h.progress("front end: %llu spectra in %llu cycles, %.2f cycles a spectrum",
             (unsigned long long)packets, (unsigned long long)spent,
             packets > 0 ? double(spent) / double(packets) : 0.0);
  report_counts(h);
}

void test_beam_sel(TopHarness& h) {
  varied_noise(h);
  Traffic traffic(h, 1000);
  traffic.run(20);
  traffic.mask = 0x5;
  traffic.run(3);
  report_counts(h);

  // BEAM_EXP read right after the BEAM_SEL write
  h.wait_front_end_idle();
  for (uint32_t beam = 0; beam < h.model.sizes().num_beams; beam++) {
    h.write(MFRB_BEAM_SEL, beam);
    uint32_t lo = h.read(MFRB_BEAM_EXP_LO);
    h.check(lo == uint32_t(h.model.ingest().track(beam).expected),
            "BEAM_EXP_LO read after selecting beam %u is %u, model %u", beam, lo,
            uint32_t(h.model.ingest().track(beam).expected));
  }
}

void test_gaps(TopHarness& h) {
  varied_noise(h);
  h.write(MFRB_LAG_LIMIT, 1024);
  Traffic traffic(h, 200);
  traffic.pace = kSearchPace;
  h.progress("periods paced at %u cycles", traffic.pace);
  traffic.run(40);

  h.progress("gaps of 1 and 60 samples");
  traffic.silence(0, 1);
  traffic.silence(1, 60);
  traffic.run(100);

  h.progress("gap of 1,024 samples in beam 2");
  traffic.silence(2, 1024);
  traffic.run(1060);

  h.progress("gap of 1,025 samples in beam 3");
  traffic.silence(3, 1025);
  traffic.run(1060);

  h.progress("jumps of 1,024 and 1,025 samples");
  traffic.skip(1, 1024);
  traffic.run(20);
  traffic.skip(0, 1025);
  traffic.run(40);

  h.progress("every beam jumps 1,025 samples");
  for (uint32_t beam = 0; beam < 4; beam++) traffic.skip(beam, 1025);
  traffic.run(40);
  report_counts(h);
}

void test_duplicates(TopHarness& h) {
  varied_noise(h);
  Traffic traffic(h, 5000);
  traffic.run(50);

  h.progress("duplicates and older spectra");
  for (int round = 0; round < 40; round++) {
    uint32_t beam = h.beamformer.uniform(0, 3);
    uint64_t newest = traffic.next(beam) - 1;
    static const uint64_t back[] = {0, 1, 5, 100, 1023, 1024, 1025, 3000};
    uint64_t age = back[h.beamformer.uniform(0, 7)];
    h.send(h.beamformer.spectrum_packet(beam, newest - age));
    traffic.run(3);
  }
  traffic.run(20);
  report_counts(h);
}

void test_bad_headers(TopHarness& h) {
  varied_noise(h);
  Traffic traffic(h, 77);
  traffic.run(20);

  static const Fault faults[] = {Fault::kTlastOnHeader, Fault::kBadMagic,   Fault::kBadVersion,
                                 Fault::kBadBeam,       Fault::kBadChannels, Fault::kEarlyTlast,
                                 Fault::kMissingTlast};
  for (int round = 0; round < 12; round++) {
    for (Fault fault : faults) {
      uint32_t beam = h.beamformer.uniform(0, 3);
      uint64_t seq = traffic.next(beam);
      h.send(h.beamformer.packet(beam, seq, h.beamformer.spectrum(beam), 0, fault));
      traffic.run(1);
    }
    if (round == 0) h.progress("every header fault once; more rounds follow");
  }
  traffic.run(20);

  // Clear a counter and an event bit mid-run
  h.drain_stream();
  h.write(MFRB_CNT_HDR_ERR, 0);
  h.write(MFRB_EVENT, MFRB_EVT_HDR_ERR | MFRB_EVT_BEAM_ERR);
  h.expect_reg(MFRB_CNT_HDR_ERR, 0, 0xFFFFFFFF, "CNT_HDR_ERR after a clear");
  h.send(h.beamformer.packet(2, traffic.next(2), h.beamformer.spectrum(2), 0, Fault::kBadMagic));
  traffic.run(10);
  report_counts(h);
}

void test_rfi_storm(TopHarness& h) {
  varied_noise(h);
  Traffic traffic(h, 0);
  traffic.run(64);
  static const Rfi storms[] = {Rfi::kNarrowband, Rfi::kBroadband, Rfi::kZeroDm};
  static const char* names[] = {"narrowband", "broadband", "zero-DM"};
  for (int i = 0; i < 3; i++) {
    h.progress("%s storm in every beam", names[i]);
    traffic.rfi = storms[i];
    traffic.run(80);
    traffic.rfi = Rfi::kNone;
    traffic.run(30);
  }
}

void test_saturation(TopHarness& h) {
  for (uint32_t beam = 0; beam < 4; beam++) {
    h.beamformer.noise(beam).mean = 128.0;
    h.beamformer.noise(beam).sigma = 40.0 + 30.0 * beam;
  }
  Traffic traffic(h, 300);
  traffic.run(60);
  h.progress("saturated input in every beam");
  traffic.rfi = Rfi::kSaturate;
  traffic.run(60);

  h.progress("highest gain, clipping off");
  h.write(MFRB_SH_NORM_GAIN, 0xFFF);
  h.write(MFRB_SH_RFI_CLIP, 0x00046650);
  h.commit(traffic.newest() + 4);
  traffic.run(60);
  traffic.rfi = Rfi::kNone;
  traffic.run(60);
}

void test_masked_beam(TopHarness& h) {
  varied_noise(h);
  Traffic traffic(h, 40);
  traffic.run(50);

  h.progress("static mask over every channel");
  for (uint32_t w = 0; w < h.model.sizes().num_channels / 32; w++) {
    h.write(MFRB_SH_MASK(w), 0xFFFFFFFF);
  }
  h.commit(traffic.newest() + 10);
  traffic.run(80);

  h.progress("mask removed, statistics resume");
  for (uint32_t w = 0; w < h.model.sizes().num_channels / 32; w++) h.write(MFRB_SH_MASK(w), 0);
  h.commit(traffic.newest() + 10);
  traffic.run(60);

  // A flat beam falls below the lowest scale and masks itself
  h.progress("flat beam under automatic masking");
  h.beamformer.noise(2).sigma = 0.0;
  traffic.run(150);
}

void test_reconfig(TopHarness& h) {
  varied_noise(h);
  Traffic traffic(h, 10);
  traffic.run(50);

  // Two commits for future samples
  h.write(MFRB_SH_NORM_GAIN, 0x180);
  h.write(MFRB_SH_MASK(0), 0x0000F00F);
  h.write(MFRB_SH_RFI_CLIP, 0x00073330);
  h.commit(70);
  h.write(MFRB_SH_NORM_GAIN, 0x500);
  h.write(MFRB_SH_MASK(1), 0x80000001);
  h.write(MFRB_SH_RFI_CLIP, 0x00004650);
  h.commit(90);

  // Refused commits, one of each reason
  h.commit(80);
  h.commit(30);
  h.write(MFRB_SH_RFI_SCALE, 0x08000040);
  h.commit(100);
  h.commit(110);

  h.progress("traffic across the effective samples");
  traffic.run(90);

  h.progress("later commits after progress");
  h.write(MFRB_SH_RFI_CLIP, 0x00077750);
  h.write(MFRB_SH_NORM_GAIN, 0x2A0);
  h.commit(traffic.newest() + 3);
  traffic.run(40);
  h.commit(traffic.newest() + 1);
  traffic.run(40);
}

void test_commit_race(TopHarness& h) {
  varied_noise(h);
  Traffic traffic(h, 3000);
  traffic.run(40);

  // Commit written in the cycle that shows the next header
  h.progress("commit racing a packet header");
  h.write(MFRB_SH_NORM_GAIN, 0x3C0);
  uint32_t newest_beam = 0;
  for (uint32_t beam = 1; beam < 4; beam++) {
    if (traffic.next(beam) > traffic.next(newest_beam)) newest_beam = beam;
  }
  uint64_t racing_seq = traffic.next(newest_beam);
  Packet racing = h.beamformer.spectrum_packet(newest_beam, racing_seq);
  mfrb::CommitDecision raced = h.commit(racing_seq, &racing);
  h.check(!raced.refused, "commit at the racing packet's sample should be taken first");
  traffic.skip(newest_beam, 1);
  traffic.mask = ~(1u << newest_beam);
  traffic.run(1);
  traffic.mask = 0xFFFFFFFF;
  traffic.run(40);
}

void test_commit_live(TopHarness& h) {
  varied_noise(h);
  h.stream.valid_gap_percent = 0;
  h.stream.packet_gap_max = 0;
  Traffic traffic(h, 5000);
  traffic.run(24);
  h.run(3000);

  // Commit at every position around a header while spectra stream back to back
  const uint32_t attempts = 480;
  std::map<int64_t, uint32_t> positions;
  uint32_t accepted = 0;
  uint32_t refused[4] = {0, 0, 0, 0};
  uint32_t windows = 0;
  uint32_t brackets = 0;

  // Count refusals by the set of reasons that applied and the reason given
  std::map<uint32_t, std::map<uint32_t, uint32_t>> overlaps;
  auto tally_reasons = [&](const LiveCommit& seen) {
    uint32_t set = seen.predicted_reasons;
    if (seen.refused && (set & (set - 1)) != 0) overlaps[set][seen.reason]++;
  };
  bool last_full = false;
  uint64_t last_edge = 0;
  h.progress("%u commits under back-to-back traffic", attempts);
  for (uint32_t i = 0; i < attempts; i++) {
    if (h.stream.queued() < 64) traffic.run(16);
    h.write(MFRB_SH_NORM_GAIN, 0x200 + (i * 37) % 0x400);
    uint64_t eff = h.model.ingest().newest() + i % 2;
    LiveCommit seen;
    h.commit_live(eff, h.beamformer.uniform(0, 24), &seen);
    positions[std::min<int64_t>(seen.header_position, 9)]++;
    windows += seen.retire_window;
    tally_reasons(seen);
    if (seen.refused) {
      refused[seen.reason & 3]++;
    } else {
      accepted++;
    }

    // A refusal while every bank was valid, then an acceptance with only refusals
    // between them, brackets a retirement
    if (last_full && !seen.refused) {
      brackets++;
      h.progress("bank freed between the commits at edges %llu and %llu, taken as bank %u",
                 (unsigned long long)last_edge, (unsigned long long)seen.access_edge, seen.bank);
    }
    bool full_now = seen.reason == 3 || seen.valid_before == 0xF || (seen.predicted_reasons & 8) != 0;
    last_full = seen.refused && (full_now || last_full);
    last_edge = seen.access_edge;
    if (i % 80 == 79) {
      h.progress("%u commits: %u accepted, refused %u/%u/%u by reason 1/2/3, %u in a retirement window", i + 1,
                 accepted, refused[1], refused[2], refused[3], windows);
    }
  }

  // Show where the access phases fell
  std::string histogram;
  for (const auto& [position, count] : positions) {
    histogram += " " + std::to_string(position) + ":" + std::to_string(count);
  }
  h.progress("edges from the last header taken to COMMIT (0 = header shown in the access cycle, 9 = 9 or more):%s",
             histogram.c_str());
  for (int64_t position = 0; position <= 5; position++) {
    h.check(positions.count(position) != 0, "no commit at position %lld after a header", (long long)position);
  }
  h.check(accepted > 0 && refused[1] > 0 && refused[3] > 0,
          "commits did not meet every outcome: %u accepted, %u and %u refused by reasons 1 and 3", accepted,
          refused[1], refused[3]);
  h.check(brackets > 0, "no bank was seen to retire between two commits");

  // Commit at the newest set's sample, so reasons 1 and 2 apply together
  h.progress("commits at the effective sample of the newest set");
  for (uint32_t i = 0; i < 8; i++) {
    if (h.stream.queued() < 64) traffic.run(16);
    int newest = h.model.banks().newest();
    uint64_t eff = h.model.banks().bank(uint32_t(newest)).eff - i % 2;
    LiveCommit seen;
    h.commit_live(eff, h.beamformer.uniform(0, 24), &seen);
    tally_reasons(seen);
  }

  // Show which reason the block gave when more than one applied
  for (const auto& [set, given] : overlaps) {
    std::string text;
    for (const auto& [reason, count] : given) {
      text += " reason " + std::to_string(reason) + " x" + std::to_string(count);
    }
    h.progress("reasons%s%s%s applied together:%s", (set & 2) ? " 1" : "", (set & 4) ? " 2" : "",
               (set & 8) ? " 3" : "", text.c_str());
  }
  bool one_two = false;
  bool one_three = false;
  for (const auto& [set, given] : overlaps) {
    one_two = one_two || (set & 6) == 6;
    one_three = one_three || (set & 10) == 10;
  }
  h.check(one_two && one_three, "no refusal met reasons 1 and 2 together, or 1 and 3 together");
  h.drain_stream();
}

void test_seq_corrupt(TopHarness& h) {
  varied_noise(h);
  Traffic traffic(h, 12345);
  traffic.run(60);

  h.progress("one corrupted sequence number in beam 1");
  h.send(h.beamformer.spectrum_packet(1, traffic.next(1) + 900000000ull));
  traffic.silence(1, 1);
  traffic.run(60);
  report_counts(h);
  h.check(h.model.counter(MFRB_CNT_JUMP) == 1 && h.model.counter(MFRB_CNT_RESYNC) == 0 &&
              h.model.counter(MFRB_CNT_GAP_SAMPLES) == 1,
          "model counts a corrupt number differently than the document");
}

void test_restart(TopHarness& h) {
  varied_noise(h);
  Traffic traffic(h, 5000000);
  traffic.run(80);

  h.progress("beamformer restarts from sequence 0");
  traffic.restart(0);
  traffic.run(80);
  report_counts(h);
  h.check(h.model.counter(MFRB_CNT_RESYNC) == 4 && h.model.counter(MFRB_CNT_JUMP) == 4,
          "model resynchronizes a restart differently than the document");
}

void test_common_gap(TopHarness& h) {
  varied_noise(h);
  Traffic traffic(h, 100);
  traffic.run(100);
  h.drain_stream();

  // Input at one packet every 400 cycles, 24 times the real-time rate
  h.progress("gap of 1,000 samples in every beam");
  h.write(MFRB_IN_FIFO_HWM, 0);
  h.stream.packet_spacing = 400;
  for (uint32_t beam = 0; beam < 4; beam++) traffic.skip(beam, 1000);
  traffic.run(100);
  h.drain_stream();
  h.check(h.read(MFRB_CNT_IN_STALL) == 0, "input stalled on a full FIFO while gaps were filled");
  uint32_t hwm = h.read(MFRB_IN_FIFO_HWM);
  h.check(hwm < h.model.sizes().in_fifo_depth, "input FIFO filled up (%u)", hwm);
  report_counts(h);
}

// Cycles from the last beat of each live spectrum to the pass-0 ring write of its sample
class SpectrumWait {
 public:
  explicit SpectrumWait(TopHarness& h) : h_(h) {
    h_.on_edge = [this](const EdgeSample& edge) { observe(edge); };
  }
  ~SpectrumWait() { h_.on_edge = nullptr; }

  void send(uint32_t beam, uint64_t seq) {
    h_.send(h_.beamformer.spectrum_packet(beam, seq));
    sent_.push_back({beam, seq});
  }

  uint64_t longest() const { return longest_; }
  uint64_t longest_beam() const { return longest_beam_; }
  uint64_t longest_seq() const { return longest_seq_; }
  size_t waiting() const { return pending_.size(); }

 private:
  void observe(const EdgeSample& edge) {
    const mfrb::Sizes& sizes = h_.model.sizes();
    if (edge.s_tvalid && edge.s_tready && edge.s_tlast && !sent_.empty()) {
      auto [beam, seq] = sent_.front();
      sent_.pop_front();
      uint64_t depth = sizes.ring_depth(0);
      uint64_t addr = h_.ring_bases()[0] + (beam * depth + (seq & (depth - 1))) * sizes.num_channels;
      pending_[addr] = {edge.edge, {beam, seq}};
    }
    if (edge.req.awvalid && edge.rsp.awready) {
      for (uint32_t beat = 0; beat <= edge.req.awlen; beat++) {
        auto found = pending_.find(edge.req.awaddr + uint64_t(beat) * AxiMem::kBeatBytes);
        if (found == pending_.end()) continue;
        uint64_t wait = edge.edge - found->second.first;
        if (wait > longest_) {
          longest_ = wait;
          longest_beam_ = found->second.second.first;
          longest_seq_ = found->second.second.second;
        }
        pending_.erase(found);
      }
    }
  }

  TopHarness& h_;
  std::deque<std::pair<uint32_t, uint64_t>> sent_;
  std::unordered_map<uint64_t, std::pair<uint64_t, std::pair<uint32_t, uint64_t>>> pending_;
  uint64_t longest_ = 0;
  uint64_t longest_beam_ = 0;
  uint64_t longest_seq_ = 0;
};

// A jump of 1,000 samples in beam 0 lag-fills the other beams by 998, and each
// of their next spectra then brings a gap of one sample. The input runs at one
// packet every 30 cycles, faster than the real rate but slower than the front
// end (one spectrum every 16 cycles). Live spectra never wait behind a fill, so
// the FIFO must not fill, although the three fills of 1,747 ring beats each take
// longer together than the 100 packets that the FIFO holds.
void test_gap_lag_all(TopHarness& h) {
  const uint32_t beams = h.model.sizes().num_beams;
  varied_noise(h);
  h.write(MFRB_LAG_LIMIT, 2);
  Traffic traffic(h, 5000);
  traffic.pace = kSearchPace;
  traffic.run(100);
  h.drain_stream();

  // Send every beam 1,000 samples on, beams in order
  h.write(MFRB_IN_FIFO_HWM, 0);
  SpectrumWait wait(h);
  h.stream.valid_gap_percent = 0;
  h.stream.packet_gap_max = 0;
  h.stream.packet_spacing = 30;
  uint64_t first = traffic.next(0) + 999;
  h.progress("every beam jumps to %llu, LAG_LIMIT 2, one packet every 30 cycles",
             (unsigned long long)first);
  for (uint64_t seq = first; seq < first + 150; seq++) {
    for (uint32_t beam = 0; beam < beams; beam++) wait.send(beam, seq);
  }
  h.drain_stream();
  h.wait_for([&] { return wait.waiting() == 0; }, 400000, "the ring writes of every spectrum");

  // Check the FIFO and report the longest wait
  uint32_t stalled = h.read(MFRB_CNT_IN_STALL);
  uint32_t hwm = h.read(MFRB_IN_FIFO_HWM);
  h.progress("CNT_IN_STALL %u, IN_FIFO_HWM %u of %u, longest wait %llu cycles (beam %llu sample "
             "%llu)", stalled, hwm, h.model.sizes().in_fifo_depth,
             (unsigned long long)wait.longest(), (unsigned long long)wait.longest_beam(),
             (unsigned long long)wait.longest_seq());
  h.check(stalled == 0, "input stalled on a full FIFO for %u cycles while the fills ran", stalled);
  h.check(hwm < h.model.sizes().in_fifo_depth / 2, "input FIFO reached %u entries", hwm);
  report_counts(h);
}

void test_lag_fill(TopHarness& h) {
  varied_noise(h);

  // Lag limit clamping
  h.write(MFRB_LAG_LIMIT, 0);
  h.expect_reg(MFRB_LAG_LIMIT, 1, 0xFFFFFFFF, "LAG_LIMIT written 0");
  h.write(MFRB_LAG_LIMIT, 2000);
  h.expect_reg(MFRB_LAG_LIMIT, 1024, 0xFFFFFFFF, "LAG_LIMIT written 2000");
  h.write(MFRB_LAG_LIMIT, 100);

  Traffic traffic(h, 64);
  traffic.run(30);
  h.progress("beam 3 falls silent");
  traffic.silence(3, 1400);
  traffic.run(1400);
  h.drain_stream();
  h.check(h.read(MFRB_STATUS) & MFRB_STATUS_BEAM_LOST, "STATUS does not show the lost beam");

  h.progress("beam 3 returns");
  traffic.run(50);
  report_counts(h);
}

void test_hard_reset(TopHarness& h) {
  varied_noise(h);
  Traffic traffic(h, 900);
  traffic.run(40);
  traffic.silence(2, 400);
  traffic.run(120);

  // Reset while a write burst is open, once the gap fill is under way
  h.wait_for([&] { return h.stream.packets_sent() >= 400; }, 400000, "400 packets sent");
  h.progress("waiting for an open write burst");
  h.wait_for([&] { return h.open_write_bursts() != 0 && h.writes_outstanding() > 1; }, 400000,
             "a write burst with its data incomplete");
  h.progress("hard reset with a write burst open, %llu writes outstanding",
             (unsigned long long)h.writes_outstanding());
  h.assert_reset();
  h.run(3);
  h.write(MFRB_IRQ_ENABLE, 0x3FFF);
  bool slverr = true;
  h.check(h.read(MFRB_ID, &slverr) == 0, "register read during reset returned data");
  h.run(3);

  // Access on every port in the first cycle after the synchronized release
  traffic.run(1);
  h.sink.ready_percent = 100;
  h.release_reset();
  h.tick();
  h.write(MFRB_CONTROL, MFRB_CONTROL_ENABLE);
  h.expect_reg(MFRB_IRQ_ENABLE, 0, 0xFFFFFFFF, "IRQ_ENABLE written during reset");
  h.expect_reg(MFRB_CONTROL, MFRB_CONTROL_ENABLE, 0xFFFFFFFF, "CONTROL written in the first cycle");
  h.sink.ready_percent = 70;

  h.progress("traffic after reset");
  traffic.run(150);
}

void test_search_reset(TopHarness& h) {
  varied_noise(h);
  Traffic traffic(h, 2000);
  traffic.run(40);
  traffic.silence(1, 300);
  traffic.run(100);

  // Shadow change that only a search reset loads
  h.write(MFRB_SH_NORM_GAIN, 0x240);
  h.wait_for([&] { return h.stream.in_packet(); }, 10000, "a packet under way");
  h.search_reset();
  h.expect_reg(MFRB_STATUS, 0, MFRB_STATUS_SEARCH_RESET_BUSY, "STATUS busy bit after search reset");

  h.progress("traffic after the search reset");
  traffic.run(150);
}

void test_bank_fallback(TopHarness& h) {
  varied_noise(h);
  h.write(MFRB_LAG_LIMIT, 1024);

  // Beams 0 to 2 commit a set and run until bank 0 is freed
  Traffic traffic(h, 1000);
  traffic.pace = kSearchPace;
  traffic.mask = 0x7;
  traffic.run(60);
  const uint64_t first_eff = traffic.newest() + 40;
  h.write(MFRB_SH_NORM_GAIN, 0x180);
  h.commit(first_eff);
  h.progress("set at %llu committed, waiting for bank 0 to be freed", (unsigned long long)first_eff);
  uint32_t valid = 0;
  for (int round = 0; round < 40; round++) {
    traffic.run(32);
    h.drain_stream();
    valid = h.sync_banks();
    if (!(valid & 1)) break;
  }
  h.check(!(valid & 1), "bank 0 still valid with every started beam past sample %llu",
          (unsigned long long)first_eff);

  // Commit a second set, so that two valid banks start after beam 3
  const uint64_t second_eff = traffic.newest() + 40;
  h.write(MFRB_SH_NORM_GAIN, 0x500);
  h.commit(second_eff);
  const uint32_t status = h.read(MFRB_COMMIT_STATUS);
  const uint32_t banks = MFRB_COMMIT_STATUS_VALID_BANKS(status);
  h.check(!(status & MFRB_COMMIT_STATUS_REFUSED) && __builtin_popcount(banks) == 2,
          "second commit: COMMIT_STATUS 0x%x, expected two valid banks", status);

  // Beam 3 starts 100 samples before every valid bank, inside the lag limit
  const uint64_t start = first_eff - 100;
  h.check(traffic.newest() - start < 1000, "beam 3 at %llu would lag the newest sample %llu by too much",
          (unsigned long long)start, (unsigned long long)traffic.newest());
  h.progress("beam 3 starts at %llu, banks from %llu and %llu", (unsigned long long)start,
             (unsigned long long)first_eff, (unsigned long long)second_eff);
  traffic.skip(3, start - traffic.next(3));
  traffic.mask = 0xF;
  traffic.run(200);
  h.check(h.model.counter(MFRB_CNT_LAG_SAMPLES) == 0, "beam 3 was lag filled");
  report_counts(h);
}

void test_search_reset_fill(TopHarness& h) {
  varied_noise(h);
  Traffic traffic(h, 3000);
  traffic.run(60);
  h.drain_stream();

  // Gap in every beam, so that the ring writer fills 1,000 samples of each
  h.progress("gap of 1,000 samples in every beam");
  h.stream.packet_spacing = 400;
  for (uint32_t beam = 0; beam < 4; beam++) traffic.skip(beam, 1000);
  const uint64_t sent = h.stream.packets_sent();
  traffic.run(20);
  h.wait_for([&] { return h.stream.packets_sent() >= sent + 4; }, 100000, "the packets after the gap");

  // Reset the search in the middle of a fill burst
  h.run(2000);
  h.wait_for([&] { return h.open_write_bursts() != 0; }, 100000, "an open write burst");
  h.progress("search reset with a fill burst open, %llu writes outstanding",
             (unsigned long long)h.writes_outstanding());
  h.search_reset();

  h.progress("traffic after the search reset");
  h.stream.packet_spacing = 0;
  traffic.run(100);
  report_counts(h);
}

void test_random_long(TopHarness& h) {
  varied_noise(h);
  h.write(MFRB_IRQ_ENABLE, 0x3FFF);
  Traffic traffic(h, 1ull << 40);
  traffic.run(50);
  static const Fault faults[] = {Fault::kTlastOnHeader, Fault::kBadMagic,   Fault::kBadVersion,
                                 Fault::kBadBeam,       Fault::kBadChannels, Fault::kEarlyTlast,
                                 Fault::kMissingTlast};
  const int chunks = 300;
  for (int chunk = 0; chunk < chunks; chunk++) {
    uint32_t pick = h.beamformer.uniform(0, 99);
    uint32_t beam = h.beamformer.uniform(0, 3);
    traffic.rfi = Rfi::kNone;
    traffic.flag_percent = h.beamformer.uniform(0, 3);
    h.stream.valid_gap_percent = h.beamformer.uniform(0, 40);
    h.stream.packet_gap_max = h.beamformer.uniform(0, 6);
    h.sink.ready_percent = h.beamformer.uniform(20, 100);
    if (pick < 15) {
      traffic.silence(beam, h.beamformer.uniform(1, 300));
    } else if (pick < 25) {
      uint64_t seq = traffic.next(beam) - h.beamformer.uniform(1, 40);
      h.send(h.beamformer.spectrum_packet(beam, seq));
    } else if (pick < 40) {
      Fault fault = faults[h.beamformer.uniform(0, 6)];
      h.send(h.beamformer.packet(beam, traffic.next(beam), h.beamformer.spectrum(beam), 0, fault));
    } else if (pick < 55) {
      traffic.rfi = static_cast<Rfi>(h.beamformer.uniform(1, 4));
    } else if (pick < 60) {
      h.write(MFRB_LAG_LIMIT, h.beamformer.uniform(8, 600));
    } else if (pick < 65) {
      h.send(h.beamformer.spectrum_packet(beam, traffic.next(beam) + 5000 + pick));
    } else if (pick < 70) {
      h.write(MFRB_SH_NORM_GAIN, h.beamformer.uniform(0x100, 0x600));
      h.write(MFRB_SH_MASK(h.beamformer.uniform(0, 1)), uint32_t(h.beamformer.rng()()));
      h.write(MFRB_SH_RFI_CLIP, 0x00070000 | h.beamformer.uniform(0x1110, 0x8880));
      h.commit(traffic.newest() + h.beamformer.uniform(0, 20));
    }
    traffic.run(h.beamformer.uniform(20, 60));
    if (chunk % 50 == 49) h.progress("chunk %d of %d", chunk + 1, chunks);
  }
  report_counts(h);
}

}  // namespace

const std::vector<TestEntry>& test_list() {
  static const std::vector<TestEntry> tests = {
      {"fe_normal", "normal traffic in every beam", test_normal},
      {"fe_beam_sel", "BEAM_EXP read right after BEAM_SEL", test_beam_sel},
      {"fe_gaps", "gaps of 1, 60, 1,024 and 1,025 samples", test_gaps},
      {"fe_duplicates", "duplicate and older spectra", test_duplicates},
      {"fe_bad_headers", "every header and length fault", test_bad_headers},
      {"fe_rfi_storm", "RFI storms in every beam", test_rfi_storm},
      {"fe_saturation", "8-bit saturation", test_saturation},
      {"fe_masked_beam", "every channel masked", test_masked_beam},
      {"fe_reconfig", "commits mid-stream with banks chosen per sample", test_reconfig},
      {"fe_commit_race", "commit in the cycle of a packet header", test_commit_race},
      {"fe_commit_live", "commits at every cycle around a header under back-to-back traffic", test_commit_live},
      {"fe_seq_corrupt", "one corrupted sequence number", test_seq_corrupt},
      {"fe_restart", "beamformer restart from sequence 0", test_restart},
      {"fe_common_gap", "gap of 1,000 samples common to every beam", test_common_gap},
      {"fe_lag_fill", "lag fill of a silent beam and its cap", test_lag_fill},
      {"fe_gap_lag_all", "lag fills and gaps in every beam with input faster than real time",
       test_gap_lag_all},
      {"fe_hard_reset", "hard reset in mid-traffic", test_hard_reset},
      {"fe_search_reset", "search reset in mid-traffic", test_search_reset},
      {"fe_bank_fallback", "a beam that starts before every valid bank takes the oldest", test_bank_fallback},
      {"fe_search_reset_fill", "search reset while the ring writer fills a gap", test_search_reset_fill},
      {"fe_random_long", "random long run", test_random_long},
  };
  return tests;
}
