// FDMT model command line

#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <iostream>
#include <iterator>
#include <string>
#include <vector>

#include "fdmt_model.h"
#include "fdmt_tables.h"
#include "mfrb_model_inj.h"

using namespace mfrb::fdmt;

namespace {

int usage() {
  std::cerr << "usage: fdmt_dump tables CONFIG\n"
               "       fdmt_dump figures CONFIG\n"
               "       fdmt_dump rows CONFIG PASS INPUT OUTPUT\n";
  return 2;
}

// Print the per-iteration figures in the order of the formulation tables
void figures(const Tables& tables) {
  for (uint32_t p = 0; p < kPasses; ++p) {
    const Pass& pass = tables.pass(p);
    for (uint32_t i = 0; i <= tables.iterations(); ++i) {
      const Iteration& it = pass.iter[i];
      std::printf("pass %u iter %2u subs %5zu rows %5u adds %5u width %2u %s", p, i, it.subs.size(),
                  it.rows, it.adds, it.width, it.onchip ? "on " : "off");
      if (i > 0) std::printf(" lmax %5u", it.lag_max);
      if (!it.onchip)
        std::printf(" K %u S %u G %u sigma %.1f to %.1f depth %u slot %u ring %u wr %u rd %u", it.shift,
                    it.scale, it.code, it.code_sigma_min, it.code_sigma_max, it.ring_depth,
                    it.ring_slot_bytes, it.ring_bytes, it.write_beats, it.read_beats);
      std::printf("\n");
    }
    std::printf("pass %u adds on %u off %u hist words %u bits %u ring bytes %u beats wr %u rd %u "
                "bound linear %llu full %llu\n",
                p, pass.adds_onchip, pass.adds_offchip, pass.hist_beam_words, pass.hist_beam_bits,
                pass.ring_beam_bytes, pass.write_beats, pass.read_beats,
                static_cast<unsigned long long>(pass.bound_linear),
                static_cast<unsigned long long>(pass.bound_full));
  }
}

// Run a stream that starts at its epoch through consecutive blocks of beam 0
int rows(const Tables& tables, uint32_t pass, const std::string& in_path, const std::string& out_path) {
  std::ifstream in(in_path, std::ios::binary);
  std::vector<char> raw((std::istreambuf_iterator<char>(in)), std::istreambuf_iterator<char>());
  const uint32_t channels = tables.channels();
  const uint32_t overlap = tables.input_overlap();
  const size_t samples = raw.size() / channels;
  if (raw.empty() || samples % kBlock != 0) {
    std::cerr << "fdmt_dump: input must hold whole blocks of " << channels << " channels\n";
    return 2;
  }

  Model model(tables, 1);
  std::ofstream out(out_path, std::ios::binary);
  bool linear = true;
  uint64_t saturated = 0;
  for (uint64_t block = 0; block < samples / kBlock; ++block) {
    std::vector<int8_t> input((overlap + kBlock) * channels, 0);
    for (uint32_t k = 0; k < overlap + kBlock; ++k) {
      const int64_t t = int64_t(block * kBlock) + k - overlap;
      if (t < 0) continue;
      for (uint32_t c = 0; c < channels; ++c) input[k * channels + c] = raw[t * channels + c];
    }
    const BlockResult result = model.run(0, pass, block, block == 0, input);
    linear = linear && result.linear;
    for (const std::vector<uint8_t>& slot : result.slots)
      for (uint8_t code : slot) saturated += (code & 0x7F) == 0x7F;
    for (const RowSamples& row : result.rows)
      out.write(reinterpret_cast<const char*>(row.data()), sizeof(int16_t) * kBlock);
  }
  std::printf("blocks %zu linear %d saturated %llu\n", samples / kBlock, linear ? 1 : 0,
              static_cast<unsigned long long>(saturated));
  return 0;
}

}  // namespace

int main(int argc, char** argv) {
  if (argc < 3) return usage();
  const std::string command = argv[1];
  try {
    const Tables tables = Tables::named(argv[2]);
    if (command == "tables") {
      std::cout << tables.dump();

      // Add the injector's channel fractions, which the table package carries
      std::cout << "INJ_FRAC_W " << mfrb::kInjFracBits << "\n";
      std::cout << "INJ_CHAN_FRAC";
      for (uint32_t fraction : mfrb::injector_fractions(tables.channels())) std::cout << " " << fraction;
      std::cout << "\n";
      return 0;
    }
    if (command == "figures") {
      figures(tables);
      return 0;
    }
    if (command == "rows" && argc == 6) return rows(tables, std::atoi(argv[3]), argv[4], argv[5]);
  } catch (const std::exception& error) {
    std::cerr << "fdmt_dump: " << error.what() << "\n";
    return 1;
  }
  return usage();
}
