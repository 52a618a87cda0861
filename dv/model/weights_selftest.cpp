// Subband weights of the model against the table of the specification
#include <cstdio>
#include <string>
#include <vector>

#include "fj_model_rate.h"
#include "fj_model_rdest.h"
#include "fj_selftest.h"

using namespace fj::model;

namespace {

using selftest::check;

// G by level 1 to 5, from the Subband weights table: LL (LEVELS equal to the level),
// HL and LH, HH
constexpr int kTable[5][3] = {
    {499, 8, -483}, {1046, 511, -25}, {1574, 1057, 541}, {2090, 1584, 1078}, {2603, 2100, 1597},
};

void check_energy() {
  check(subband_energy_log2(0, 0, 0) == 0, "G with zero levels");
  for (int levels = 1; levels <= 5; ++levels) {
    const int ll = subband_energy_log2(levels, 0, 0);
    check(ll == kTable[levels - 1][0], "G of LL at " + std::to_string(levels) + " levels: " + std::to_string(ll));
    for (int resolution = 1; resolution <= levels; ++resolution) {
      const int level = levels + 1 - resolution;
      const int hl = subband_energy_log2(levels, resolution, 1);
      const int lh = subband_energy_log2(levels, resolution, 2);
      const int hh = subband_energy_log2(levels, resolution, 3);
      const std::string where = " of level " + std::to_string(level) + " at " + std::to_string(levels) + " levels";
      check(hl == kTable[level - 1][1], "G of HL" + where + ": " + std::to_string(hl));
      check(lh == kTable[level - 1][1], "G of LH" + where + ": " + std::to_string(lh));
      check(hh == kTable[level - 1][2], "G of HH" + where + ": " + std::to_string(hh));
    }
  }
}

void check_weight() {
  // W = G + 512 (g - e) + 2 T[u >> 6], T[16] = round(256 log2 1.5) = 150
  check(subband_weight(false, 5, 1, 3, 0x8800) == 0, "reversible W");
  check(subband_weight(true, 5, 5, 3, static_cast<uint16_t>(9 << 11)) == -483 + 512 * (2 - 9), "W of HH level 1");
  check(subband_weight(true, 5, 5, 1, static_cast<uint16_t>(9 << 11 | 1024)) == 8 + 512 * (1 - 9) + 2 * 150,
        "W of HL level 1, u 1024");
  check(subband_weight(true, 3, 0, 0, static_cast<uint16_t>(11 << 11 | 2047)) ==
            1574 - 512 * 11 + 2 * log2_domain(63) - 2 * 256 * 5,
        "W of LL at 3 levels, u 2047");

  // From a frame context: CFG_FORMAT irreversible with 2 levels, STEP3 (HH of resolution 1)
  std::vector<uint32_t> words(40, 0);
  words[0] = 1u << 12 | 2u << 16 | 8u << 4;
  words[12 + 1] = static_cast<uint32_t>(10u << 11) << 16;
  const RdestFrame frame = rdest_frame_from_context(words.data());
  check(frame.levels == 2, "levels from the frame context");
  check(rdest_subband_weight(frame, 1, 3) == -25 + 512 * (2 - 10), "rdest_subband_weight");
}

void check_groups() {
  // One pass, gain 4^3 * 64 = 4096 over 1 byte: L(4096) - L(1) = 3072, plus W, held at 32767
  RateBlock block;
  block.passes.push_back(RatePass{1, 64, 3});
  block.weight = 40000;
  check(hull_groups(block, 1, 0).at(0).slope == 32767, "slope held at 32767");
  block.weight = -40000;
  check(hull_groups(block, 1, 0).at(0).slope == -32767, "slope held at -32767");
  block.weight = 100;
  check(hull_groups(block, 1, 0).at(0).slope == 3072 + 100, "slope plus W");
  block.passes[0].distortion = 0;
  check(hull_groups(block, 1, 0).at(0).slope == -32768, "no gain");
}

}  // namespace

int main(int argc, char** argv) {
  // no random input, so the seed only names the run
  return selftest::run("weights_selftest", argc, argv, [](unsigned long) {
    check_energy();
    check_weight();
    check_groups();
  });
}
