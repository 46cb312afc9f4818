// Model-only fidelity runs

#include <algorithm>
#include <chrono>
#include <climits>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <filesystem>
#include <fstream>
#include <map>
#include <numeric>
#include <string>
#include <vector>

#include "../../sw/mfrb_regs.h"
#include "fidelity_budget.h"
#include "mfrb_model.h"
#include "mfrb_model_sky.h"
#include "mfrb_search_model.h"

namespace {

using mfrb::Record;

constexpr uint32_t kSeedWord = 0x04004000;
constexpr uint32_t kSlots = 256;
constexpr uint32_t kSlotPages = 16;
constexpr uint64_t kEpoch = 4096;
constexpr double kFraction = 0.8;
constexpr double kTarget = 0.95;
constexpr uint32_t kClipReset = 0x00076A50;
constexpr uint32_t kZeroDmBit = 18;
constexpr uint64_t kClusterWindow = 0x800;
constexpr double kTrialThreshold = 8.0;

// Gap plan: a gap of the longest filled length well after every group reports
constexpr uint64_t kGapStart = 16384;
constexpr uint64_t kGapLength = 1024;
constexpr double kGapSweeps[4] = {6000.0, 3000.0, 2000.0, 1500.0};
constexpr uint32_t kGapWidth = 8;
constexpr double kGapSnr = 20.0;

// Records and detections count for a pulse only near its arrival at the bottom
// of the band. A window over the whole sweep would hide the thousands of
// samples after the gap in which the rows of the lower passes recover.
constexpr int64_t kGapOwned = 256;

struct Options {
  std::string config = "full4";
  std::string plan = "survey";
  std::string sky = "clear";
  std::string gap_beams = "one";
  uint64_t gap_after = 16384;
  uint64_t seed = 1;
  uint32_t pulses = 2000;
  // Share of the survey that this process places, as part K of N
  uint32_t part = 0;
  uint32_t parts = 1;
  double snr_low = 12.0;
  double snr_high = 100.0;
  uint32_t width_high = 64;
  // 16 for the survey, 1 for the replica of full_search unless given
  uint32_t subbands = 0;
  uint64_t shift = 0;
  double gain = 1.0;
  uint64_t noise_from = 4096;
  // Samples after the last pulse, so that every pass-2 cluster closes
  uint64_t tail = 2500;
  std::string out = "build/fidelity";
  std::vector<std::pair<uint32_t, uint32_t>> writes;
};

uint64_t field(uint64_t word, unsigned low, unsigned bits) {
  return (word >> low) & ((uint64_t(1) << bits) - 1);
}

double snr_of(const Record& r) { return double(field(r.words[1], 32, 16)) / 256.0; }

bool parse(int argc, char** argv, Options& o) {
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    size_t eq = arg.find('=');
    if (arg.rfind("--", 0) != 0 || eq == std::string::npos) {
      std::fprintf(stderr, "mfrb_fidelity: cannot read option '%s'\n", arg.c_str());
      return false;
    }
    std::string name = arg.substr(2, eq - 2);
    std::string value = arg.substr(eq + 1);
    if (name == "config") {
      o.config = value;
    } else if (name == "plan") {
      o.plan = value;
    } else if (name == "sky") {
      o.sky = value;
    } else if (name == "gap-beams") {
      o.gap_beams = value;
    } else if (name == "gap-after") {
      o.gap_after = std::strtoull(value.c_str(), nullptr, 0);
    } else if (name == "seed") {
      o.seed = std::strtoull(value.c_str(), nullptr, 0);
    } else if (name == "pulses") {
      o.pulses = uint32_t(std::strtoul(value.c_str(), nullptr, 0));
    } else if (name == "part") {
      size_t slash = value.find('/');
      if (slash == std::string::npos) return false;
      o.part = uint32_t(std::strtoul(value.substr(0, slash).c_str(), nullptr, 0));
      o.parts = uint32_t(std::strtoul(value.substr(slash + 1).c_str(), nullptr, 0));
    } else if (name == "snr-low") {
      o.snr_low = std::atof(value.c_str());
    } else if (name == "snr-high") {
      o.snr_high = std::atof(value.c_str());
    } else if (name == "width-high") {
      o.width_high = uint32_t(std::strtoul(value.c_str(), nullptr, 0));
    } else if (name == "subbands") {
      o.subbands = std::max<uint32_t>(1, uint32_t(std::strtoul(value.c_str(), nullptr, 0)));
    } else if (name == "shift") {
      o.shift = std::strtoull(value.c_str(), nullptr, 0);
    } else if (name == "noise-from") {
      o.noise_from = std::strtoull(value.c_str(), nullptr, 0);
    } else if (name == "tail") {
      o.tail = std::strtoull(value.c_str(), nullptr, 0);
    } else if (name == "gain") {
      o.gain = std::atof(value.c_str());
    } else if (name == "out") {
      o.out = value;
    } else if (name == "write") {
      // Register write before the search reset, as ADDR:VALUE
      size_t colon = value.find(':');
      if (colon == std::string::npos) return false;
      o.writes.push_back({uint32_t(std::strtoul(value.substr(0, colon).c_str(), nullptr, 0)),
                          uint32_t(std::strtoul(value.substr(colon + 1).c_str(), nullptr, 0))});
    } else {
      std::fprintf(stderr, "mfrb_fidelity: unknown option '%s'\n", name.c_str());
      return false;
    }
  }
  if (o.sky != "clear" && o.sky != "dense") return false;
  if (o.gap_beams != "one" && o.gap_beams != "all") return false;
  if (o.parts == 0 || o.part >= o.parts || (o.parts > 1 && o.plan != "survey")) return false;
  return o.config == "small" || o.config == "full4";
}

// Header beat and data beats of one spectrum, straight into the model
void send(mfrb::MfrbModel& model, uint32_t beam, uint64_t seq, const std::vector<uint8_t>& data) {
  uint8_t beat[16] = {};
  uint32_t channels = uint32_t(data.size());
  beat[0] = uint8_t(MFRB_HDR_MAGIC);
  beat[1] = uint8_t(MFRB_HDR_MAGIC >> 8);
  beat[2] = uint8_t(MFRB_HDR_VERSION);
  beat[3] = uint8_t(beam);
  for (int i = 0; i < 6; i++) beat[4 + i] = uint8_t(seq >> (8 * i));
  beat[12] = uint8_t(channels);
  beat[13] = uint8_t(channels >> 8);
  model.stream_beat(beat, false);
  for (uint32_t b = 0; b < channels / 16; b++) {
    model.stream_beat(&data[b * 16], b + 1 == channels / 16);
  }
}

double seconds_since(std::chrono::steady_clock::time_point start) {
  return std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
}

// Mean row scale of one beam and pass
double mean_scale(const mfrb::SearchModel& chain, uint32_t beam, uint32_t pass) {
  const mfrb::be::Dims& dims = chain.backend().dims();
  uint32_t first = mfrb::be::first_row(dims, pass);
  uint32_t count = mfrb::be::row_count(dims, pass);
  double sum = 0;
  for (uint32_t u = first; u < first + count; u++) sum += chain.backend().stat_scale(beam, u);
  return sum / count;
}

}  // namespace

int main(int argc, char** argv) {
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  Options o;
  if (!parse(argc, argv, o)) {
    std::fprintf(stderr, "usage: mfrb_fidelity [--config=small|full4] [--plan=survey|full_search|gap] "
                         "[--sky=clear|dense] [--gap-beams=one|all] [--gap-after=N] "
                         "[--seed=N] [--pulses=N] [--part=K/N] [--snr-low=X] [--snr-high=X] [--width-high=N] "
                         "[--subbands=N] [--shift=N] [--gain=X] [--noise-from=N] [--tail=N] "
                         "[--write=ADDR:VALUE]... [--out=DIR]\n");
    return 2;
  }
  mfrb::Sizes sizes = o.config == "small" ? mfrb::small_sizes() : mfrb::full_sizes();
  if (o.config == "full4") sizes.num_beams = 4;
  std::filesystem::create_directories(o.out);
  std::string stem = o.out + "/" + o.plan + "_" + o.config + "_" + std::to_string(o.seed);
  std::printf("mfrb_fidelity: %s, plan %s, seed %llu, %u beams, %u channels, %u delays\n",
              o.config.c_str(), o.plan.c_str(), (unsigned long long)o.seed, sizes.num_beams,
              sizes.num_channels, sizes.num_delays);

  // Registers, then a search reset loads bank 0
  mfrb::MfrbModel model(sizes);
  model.apb_write(MFRB_RFI_SEED, kSeedWord);
  uint32_t clip = kClipReset;
  for (const auto& w : o.writes) {
    model.apb_write(w.first, w.second);
    if (w.first == MFRB_SH_RFI_CLIP) clip = w.second;
    std::printf("mfrb_fidelity: register 0x%03x = 0x%08x\n", w.first, w.second);
  }
  std::printf("mfrb_fidelity: front end SH_RFI_CLIP 0x%08x, zero-DM %s, A_M %u, A_S %u\n", clip,
              (clip >> kZeroDmBit & 1) ? "on" : "off", (clip >> 8) & 0xF, (clip >> 12) & 0xF);
  model.search_reset();
  mfrb::SearchModel chain(sizes);
  mfrb::CutoutSetup setup;
  setup.slots = kSlots;
  setup.slot_pages = kSlotPages;
  chain.set_cutout(setup);

  // Place the pulses
  const bool survey = o.plan == "survey";
  const bool gap = o.plan == "gap";
  mfrb::SurveySky sky(sizes, survey || gap ? o.seed * 53 + 7 : o.seed * 37 + 11);
  sky.subbands = o.subbands ? o.subbands : (o.plan == "full_search" ? 1 : 16);
  std::vector<bool> gapped(sizes.num_beams, false);
  const uint64_t gap_start = kEpoch + kGapStart;
  const uint64_t gap_end = gap_start + kGapLength;
  if (survey) {
    sky.place_survey(kEpoch, o.pulses, o.snr_low, o.snr_high, o.width_high,
                     o.sky == "clear" ? kClusterWindow : 0, o.part, o.parts);
    std::printf("mfrb_fidelity: %s sky\n", o.sky == "clear"
                                                ? "clear (sweep plus cluster window between pulses)"
                                                : "dense");
    if (o.sky == "dense") stem += "_dense";

    // Give each part its own noise. Every part has drawn the same pulses and
    // would otherwise continue the random stream from the same state.
    if (o.parts > 1) {
      sky.rng().seed(sky.rng()() + o.part);
      stem += "_part" + std::to_string(o.part) + "of" + std::to_string(o.parts);
      std::printf("mfrb_fidelity: part %u of %u of a survey of %u pulses\n", o.part, o.parts,
                  o.pulses);
    }
  } else if (gap) {
    for (uint32_t beam = 0; beam < sizes.num_beams; beam++) {
      if (o.gap_beams == "one" && beam != 0) continue;
      gapped[beam] = true;
      double sweep = kGapSweeps[beam % 4] * sizes.num_delays / 2048.0;
      sky.add(beam, gap_end + uint64_t(std::ceil(sweep)) + 48, kGapWidth, sweep, kGapSnr);
    }
    stem += "_" + o.gap_beams;
    std::printf("mfrb_fidelity: gap of %llu samples from sample %llu in %s\n",
                (unsigned long long)kGapLength, (unsigned long long)gap_start,
                o.gap_beams == "one" ? "beam 0" : "every beam");
  } else if (o.plan == "full_search") {
    sky.place_by_pass(kEpoch + o.shift, {0, 0, 1, 2}, 12, 100);
  } else {
    std::fprintf(stderr, "mfrb_fidelity: unknown plan '%s'\n", o.plan.c_str());
    return 2;
  }
  sky.scale_amplitudes(o.gain);
  uint64_t end = gap ? gap_end + o.gap_after : sky.last_tail() + o.tail;

  // Check that the last group of every pass reports before the gap and leaves it well before the end
  if (gap) {
    const mfrb::be::Dims& dims = chain.backend().dims();
    const mfrb::be::Tables& tables = chain.backend().tables();
    uint64_t clear_last = 0;
    bool ready = true;
    for (uint32_t pass = 0; pass < 3; pass++) {
      uint32_t group = (mfrb::be::first_row(dims, pass) + mfrb::be::row_count(dims, pass)) / 32 - 1;
      uint64_t block = uint64_t(32) << pass;
      uint64_t reports =
          kEpoch + (tables.seed_wait(group) + mfrb::be::kTrialWarmBlocks + 1) * block;
      uint64_t reach = gap_end + (uint64_t(tables.group_delay(group)) << pass);
      uint64_t clear = (reach + block - 1) / block * block;
      clear_last = std::max(clear_last, clear);
      ready = ready && reports <= gap_start;
      std::printf("mfrb_fidelity: pass %u, last group %u: reports from sample %llu, its blocks "
                  "are free of the gap from sample %llu\n",
                  pass, group, (unsigned long long)reports, (unsigned long long)clear);
    }
    std::printf("mfrb_fidelity: %llu samples of noise before the gap, %llu after every group "
                "has left it\n",
                (unsigned long long)(gap_start - kEpoch),
                (unsigned long long)(end > clear_last ? end - clear_last : 0));
    if (!ready || clear_last + 4096 > end) {
      std::printf("FAIL mfrb_fidelity (the gap plan needs every pass warm before the gap and 4,096 "
                  "samples after its last gapped block)\n");
      return 2;
    }
  }
  chain.collect_noise_from(kEpoch + o.noise_from);
  std::printf("mfrb_fidelity: %zu pulses, %llu periods\n", sky.pulses().size(),
              (unsigned long long)(end - kEpoch));

  // Feed every period and run the chain as blocks complete
  auto started = std::chrono::steady_clock::now();
  std::vector<std::vector<uint8_t>> spectra;
  std::vector<uint32_t> by_arrival(sky.pulses().size());
  std::iota(by_arrival.begin(), by_arrival.end(), 0);
  std::sort(by_arrival.begin(), by_arrival.end(), [&](uint32_t a, uint32_t b) {
    return sky.pulses()[a].arrival < sky.pulses()[b].arrival;
  });
  std::vector<std::pair<uint32_t, int32_t>> row_stats(sky.pulses().size(), {0, 0});
  size_t probed = 0;
  mfrb::LossBudget budget(sizes, sky.pulses());
  if (survey) {
    chain.observe_rows([&](const mfrb::be::RowBlock& b) { budget.take_rows(b); });
    model.set_zero_dm_tap([&](uint32_t beam, uint64_t seq, const std::vector<int8_t>& without) {
      budget.take_spectrum(beam, seq, without);
    });
  }
  std::vector<std::array<double, 3>> scale_before(sizes.num_beams);
  for (uint64_t seq = kEpoch; seq < end; seq++) {
    std::vector<uint32_t> order = sky.period(seq, spectra);
    for (uint32_t beam : order) {
      if (gap && gapped[beam] && seq >= gap_start && seq < gap_end) continue;
      send(model, beam, seq, spectra[beam]);
    }
    if (seq % 32 != 31) continue;
    chain.poll(model.frontend().rings(), model.banks());
    if (survey) budget.take_rings(chain);

    // Follow the mean row scale of the first gapped beam through the gap
    if (gap) {
      const uint64_t marks[] = {gap_start - 1, gap_end + 1023, gap_end + 4095, gap_end + 8191,
                                gap_end + 16383};
      for (uint32_t beam = 0; beam < sizes.num_beams && seq + 1 == gap_start; beam++) {
        for (uint32_t pass = 0; pass < 3; pass++) scale_before[beam][pass] = mean_scale(chain, beam, pass);
      }
      for (uint64_t mark : marks) {
        if (seq != mark || seq + 1 == gap_start) continue;
        std::printf("mfrb_fidelity: beam 0 mean row scale at sample %llu over its value before "
                    "the gap: pass 0 %.3f, pass 1 %.3f, pass 2 %.3f\n",
                    (unsigned long long)seq, mean_scale(chain, 0, 0) / scale_before[0][0],
                    mean_scale(chain, 0, 1) / scale_before[0][1],
                    mean_scale(chain, 0, 2) / scale_before[0][2]);
      }
    }

    // Keep the statistics of each pulse's own row as its block will use them
    while (probed < by_arrival.size() && sky.pulses()[by_arrival[probed]].arrival <= seq + 32) {
      const mfrb::SkyPulse& p = sky.pulses()[by_arrival[probed++]];
      uint32_t u = mfrb::trial_of_sweep(p.sweep, sizes.num_delays);
      row_stats[p.id] = {chain.backend().stat_scale(p.beam, u),
                         chain.backend().stat_mean(p.beam, u)};
    }
    if ((seq - kEpoch) % 4096 == 4095) {
      double spent = seconds_since(started);
      std::printf("mfrb_fidelity: sample %llu of %llu, %.0f s, %.1f periods a second\n",
                  (unsigned long long)(seq + 1), (unsigned long long)end, spent,
                  double(seq + 1 - kEpoch) / spent);
    }
  }
  chain.poll(model.frontend().rings(), model.banks());
  std::printf("mfrb_fidelity: fed %llu periods in %.0f s, %zu blocks\n",
              (unsigned long long)(end - kEpoch), seconds_since(started), chain.blocks().size());
  if (chain.errors()) {
    std::printf("mfrb_fidelity: search model error: %s\n", chain.first_error().c_str());
    std::printf("FAIL mfrb_fidelity (model error)\n");
    return 1;
  }

  const mfrb::be::Counts& counts = chain.backend().counts();
  std::printf("mfrb_fidelity: %llu detections, %llu candidates, rate drops %llu, evictions %llu, "
              "late drops %llu\n",
              (unsigned long long)counts.detections, (unsigned long long)counts.candidates,
              (unsigned long long)(counts.cand_drop_rate + counts.trig_drop_rate),
              (unsigned long long)counts.evict, (unsigned long long)counts.late_drop);

  // Spread of the boxcar S/N over every row and sample, pulses included
  std::string spread;
  for (uint32_t w = 0; w < mfrb::be::kWidths; w++) {
    char text[16];
    std::snprintf(text, sizeof text, " %.2f", chain.backend().noise()[w].sigma() / 256.0);
    spread += text;
  }
  std::printf("mfrb_fidelity: boxcar S/N sigma per width from sample %llu:%s\n",
              (unsigned long long)(kEpoch + o.noise_from), spread.c_str());

  // Ideal S/N by dedispersion in NumPy
  if (!sky.write_ideal_input(stem)) {
    std::printf("FAIL mfrb_fidelity (could not write %s)\n", stem.c_str());
    return 2;
  }
  std::string command = "python3 dv/fidelity/fidelity_ideal.py --channels " +
                        std::to_string(sizes.num_channels) + " --beams " +
                        std::to_string(sizes.num_beams) + " " + stem;
  std::printf("mfrb_fidelity: running %s\n", command.c_str());
  std::map<uint32_t, double> ideal;
  std::map<uint32_t, double> matched;
  FILE* pipe = popen(command.c_str(), "r");
  if (pipe) {
    unsigned id = 0;
    double value = 0;
    double best_boxcar = 0;
    while (std::fscanf(pipe, "%u %lf %lf", &id, &value, &best_boxcar) == 3) {
      ideal[id] = value;
      matched[id] = best_boxcar;
    }
    if (pclose(pipe) != 0) ideal.clear();
  }
  if (ideal.size() != sky.pulses().size()) {
    std::printf("FAIL mfrb_fidelity (ideal S/N of %zu of %zu pulses)\n", ideal.size(),
                sky.pulses().size());
    return 2;
  }

  // Best model candidate near every pulse
  std::ofstream table(stem + "_result.csv");
  table << "pulse,beam,arrival,width,sweep,snr,ideal,reported,ratio,trial,width_index,row_scale,"
           "row_mean,matched,matched_ratio\n";
  std::ofstream miss_table(stem + "_misses.csv");
  miss_table << "pulse,beam,pass,trial,width,ideal,reported,ratio,found_trial\n";
  uint32_t good = 0;
  uint32_t good_matched = 0;
  std::vector<std::string> misses;
  std::vector<double> reported_of(sky.pulses().size(), 0.0);
  for (const mfrb::SkyPulse& p : sky.pulses()) {
    const Record* best = nullptr;
    std::vector<Record> near;
    Record closest;
    int64_t closest_offset = INT64_MAX;
    for (size_t i = 0; i < chain.candidates(p.beam); i++) {
      Record r = chain.candidate(p.beam, i);
      int64_t offset = mfrb::seq_diff(r.seq(), p.arrival);
      if (offset >= -32 && offset <= int64_t(p.width) + 96) near.push_back(r);
      if (std::llabs(offset) < std::llabs(closest_offset)) {
        closest_offset = offset;
        closest = r;
      }
    }
    for (const Record& r : near) {
      if (!best || snr_of(r) > snr_of(*best)) best = &r;
    }
    double reported = best ? snr_of(*best) : 0.0;
    double ratio = reported / ideal[p.id];
    double matched_ratio = reported / matched[p.id];
    if (matched_ratio >= kFraction) good_matched++;
    reported_of[p.id] = reported;
    int trial = best ? int(field(best->words[1], 52, 12)) : -1;
    int width = best ? int(field(best->words[1], 48, 4)) : -1;
    table << p.id << "," << p.beam << "," << p.arrival << "," << p.width << "," << p.sweep << ","
          << p.snr << "," << ideal[p.id] << "," << reported << "," << ratio << "," << trial << ","
          << width << "," << row_stats[p.id].first << "," << row_stats[p.id].second << ","
          << matched[p.id] << "," << matched_ratio << "\n";
    if (ratio >= kFraction) {
      good++;
      continue;
    }
    uint32_t true_trial = mfrb::trial_of_sweep(p.sweep, sizes.num_delays);
    uint32_t pass_of_trial =
        true_trial < sizes.num_delays ? 0 : (true_trial < sizes.num_delays * 3 / 2 ? 1 : 2);
    char row[200];
    std::snprintf(row, sizeof row, "%u,%u,%u,%u,%u,%.2f,%.2f,%.3f,%d\n", p.id, p.beam,
                  pass_of_trial, true_trial, p.width, ideal[p.id], reported, ratio, trial);
    miss_table << row;
    char line[400];
    int used = std::snprintf(line, sizeof line,
                             "pulse %u beam %u arrival %llu width %u sweep %.1f: ideal %.1f, "
                             "reported %.2f (%.2f) at trial %d",
                             p.id, p.beam, (unsigned long long)p.arrival, p.width, p.sweep,
                             ideal[p.id], reported, ratio, trial);

    // Name the nearest candidate of the beam when none lies in the window, and
    // the best raw detection inside it
    if (!best && closest_offset != INT64_MAX) {
      used += std::snprintf(line + used, sizeof line - size_t(used),
                            "; nearest %+lld samples, trial %d width %d S/N %.2f",
                            (long long)closest_offset, int(field(closest.words[1], 52, 12)),
                            int(field(closest.words[1], 48, 4)), snr_of(closest));
    }
    const mfrb::be::Detection* raw = nullptr;
    for (const mfrb::be::Detection& d : chain.backend().detections()) {
      int64_t offset = mfrb::seq_diff(d.time, p.arrival);
      if (d.beam != p.beam || offset < -32 || offset > int64_t(p.width) + 96) continue;
      if (!raw || d.snr > raw->snr) raw = &d;
    }
    if (!best && raw) {
      std::snprintf(line + used, sizeof line - size_t(used),
                    "; detection S/N %.2f trial %u pass %u", raw->snr / 256.0, raw->dm, raw->pass);
    }
    misses.push_back(line);
  }

  double fraction = double(good) / double(std::max<size_t>(1, sky.pulses().size()));
  std::printf("mfrb_fidelity: misses (%zu):\n", misses.size());
  for (const std::string& miss : misses) std::printf("  %s\n", miss.c_str());
  std::printf("mfrb_fidelity: %u of %zu pulses at 80%% of the ideal S/N or above (%.1f%%, target "
              "95%%), table in %s_result.csv, misses in %s_misses.csv\n",
              good, sky.pulses().size(), 100.0 * fraction, stem.c_str(), stem.c_str());
  std::printf("mfrb_fidelity: %u of %zu pulses at 80%% of the matched-filter S/N or above "
              "(%.1f%%), the best boxcar of any width at the true sweep\n",
              good_matched, sky.pulses().size(),
              100.0 * double(good_matched) / double(std::max<size_t>(1, sky.pulses().size())));
  if (!miss_table) {
    std::printf("FAIL mfrb_fidelity (could not write %s_misses.csv)\n", stem.c_str());
    return 2;
  }
  bool pass = fraction >= kTarget;

  // Loss budget of the survey by stage and pass
  if (survey) {
    budget.finish(chain, reported_of);
    std::printf("mfrb_fidelity: loss budget, S/N after each stage over the ideal:\n%s",
                budget.table(ideal).c_str());
    std::printf("mfrb_fidelity: recomputed FDMT tracks differ from the chain's rows at %llu "
                "samples of %u pulses\n",
                (unsigned long long)budget.track_faults(), budget.track_fault_pulses());
    if (!budget.write_csv(stem + "_budget.csv", ideal)) {
      std::printf("FAIL mfrb_fidelity (could not write %s_budget.csv)\n", stem.c_str());
      return 2;
    }
  }

  // Noise after the gap against the Gaussian count
  if (gap) {
    auto owned = [&](uint32_t beam, uint64_t seq) {
      for (const mfrb::SkyPulse& p : sky.pulses()) {
        if (p.beam == beam && mfrb::seq_diff(seq, p.arrival) >= -kGapOwned &&
            mfrb::seq_diff(seq, p.arrival + p.width - 1) <= kGapOwned) {
          return true;
        }
      }
      return false;
    };

    // Count records and their members in every beam
    uint32_t beams = 0;
    uint32_t after = 0;
    uint64_t after_members = 0;
    uint32_t before = 0;
    uint32_t control = 0;
    for (uint32_t beam = 0; beam < sizes.num_beams; beam++) {
      beams += gapped[beam];
      for (size_t i = 0; i < chain.candidates(beam); i++) {
        Record r = chain.candidate(beam, i);
        int64_t from_gap = mfrb::seq_diff(r.seq(), gap_start);
        uint64_t members = field(r.words[1], 16, 16);
        uint64_t first = field(r.words[2], 0, 48);
        uint64_t last = field(r.words[3], 0, 48);
        bool inside = owned(beam, r.seq()) && owned(beam, first) && owned(beam, last);
        if (inside) continue;
        if (!gapped[beam]) {
          control += !owned(beam, r.seq());
          continue;
        }
        if (from_gap < 0) {
          before += !owned(beam, r.seq());
          continue;
        }
        after += !owned(beam, r.seq());
        after_members += members;
        std::printf("mfrb_fidelity: beam %u record %+lld samples from the gap, samples %+lld to "
                    "%+lld, trial %d, width %d, S/N %.2f, %llu members, outside the pulse window\n",
                    beam, (long long)from_gap, (long long)mfrb::seq_diff(first, gap_start),
                    (long long)mfrb::seq_diff(last, gap_start), int(field(r.words[1], 52, 12)),
                    int(field(r.words[1], 48, 4)), snr_of(r), (unsigned long long)members);
      }
    }

    // Count the model's detections away from the pulses
    uint64_t detections = 0;
    for (const mfrb::be::Detection& d : chain.backend().detections()) {
      if (d.beam < sizes.num_beams && gapped[d.beam] && mfrb::seq_diff(d.time, gap_start) >= 0 &&
          !owned(d.beam, d.time)) {
        detections++;
      }
    }

    // Work out the Gaussian count term by term
    double inverse_widths = 0;
    for (uint32_t width : mfrb::be::kWidth) inverse_widths += 1.0 / width;
    double tail = 0.5 * std::erfc(kTrialThreshold / std::sqrt(2.0));
    uint64_t searched = end - gap_start;
    std::printf("mfrb_fidelity: Gaussian count over %llu full-rate samples from the gap start, "
                "threshold %.1f, one-sided tail %.4g, %u widths with a sum of 1/width of %.4f\n",
                (unsigned long long)searched, kTrialThreshold, tail, mfrb::be::kWidths,
                inverse_widths);
    double trials = 0;
    for (uint32_t pass = 0; pass < 3; pass++) {
      uint32_t rows = pass == 0 ? sizes.num_delays : sizes.num_delays / 2;
      uint64_t samples = searched >> pass;
      double pass_trials = double(rows) * double(samples) * inverse_widths;
      std::printf("mfrb_fidelity:   pass %u: %u rows x %llu samples x %.4f = %.4g trials\n", pass,
                  rows, (unsigned long long)samples, inverse_widths, pass_trials);
      trials += pass_trials;
    }
    double expected = trials * tail * beams;
    uint32_t allowed = mfrb::poisson_limit(expected);
    std::printf("mfrb_fidelity:   %.4g trials a beam x %u gapped beams x %.4g = %.3g expected, "
                "at most %u allowed (Poisson tail of 0.1 %%)\n",
                trials, beams, tail, expected, allowed);
    double shared = mfrb::gaussian_false_alarms(sizes.num_delays, searched, beams, kTrialThreshold);
    if (std::fabs(shared - expected) > 1e-9 * expected) {
      std::printf("FAIL mfrb_fidelity (Gaussian count %.6g differs from the model's %.6g)\n",
                  expected, shared);
      return 2;
    }

    std::printf("mfrb_fidelity: gapped beams %u: from the gap start %u noise candidates, %llu "
                "detections in records outside the pulse windows, %llu model detections away "
                "from the pulses; before it %u noise candidates, in the other beams %u\n",
                beams, after, (unsigned long long)after_members, (unsigned long long)detections,
                before, control);
    bool quiet = after <= allowed && after_members <= allowed && detections <= allowed;
    bool found = good == sky.pulses().size();
    for (const mfrb::SkyPulse& p : sky.pulses()) {
      std::printf("mfrb_fidelity: pulse after the gap, beam %u, sweep %.0f, arrival %+lld from "
                  "the gap end: ideal %.2f, reported %.2f (%.2f)\n",
                  p.beam, p.sweep, (long long)mfrb::seq_diff(p.arrival, gap_end), ideal[p.id],
                  reported_of[p.id], reported_of[p.id] / ideal[p.id]);
    }
    std::printf("mfrb_fidelity: gap test: noise %s, pulses after the gap %s\n",
                quiet ? "pass" : "fail", found ? "pass" : "fail");
    pass = quiet && found;
  }
  std::printf("%s mfrb_fidelity\n", pass ? "PASS" : "FAIL");
  return pass ? 0 : 1;
}
