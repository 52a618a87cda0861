// Irreversible quantizer against the exact quotient
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>

#include "fj_model_spill.h"
#include "fj_selftest.h"

using namespace fj::model;

namespace {

using selftest::check;

uint16_t step_field(int exponent, int mantissa) { return static_cast<uint16_t>(exponent << 11 | mantissa); }

// floor(|y| 2^(e - g - 14) 2048 / (2048 + u)) in exact integers
int64_t exact_quotient(int32_t word, uint16_t step, int gain) {
  const int64_t magnitude = std::llabs(static_cast<long long>(word));
  const int64_t divisor = 2048 + (step & 0x7ff);
  const int scale = (step >> 11) - gain - 14;
  if (scale >= 0) return (magnitude * 2048 * (int64_t{1} << scale)) / divisor;
  return (magnitude * 2048) / (divisor * (int64_t{1} << -scale));
}

struct Tally {
  int64_t results = 0;
  int64_t changed = 0;   // reciprocal gave one less than the exact quotient
  int64_t clip_only = 0; // exact quotient clipped, reciprocal one below the limit
};

// Compares one input with the exact quotient after the same clip
void compare(int32_t word, uint16_t step, int gain, int guard, Tally& tally) {
  bool clipped = false;
  const int32_t model = quantize_irreversible(word, step, gain, guard, &clipped);
  const int planes = quantizer_planes(step, guard);
  const int64_t limit = int64_t{1} << planes;
  const int64_t exact = exact_quotient(word, step, gain);
  const int64_t exact_clipped = exact >= limit ? limit - 1 : exact;
  const int64_t magnitude = std::llabs(static_cast<long long>(model));
  const std::string where = "y " + std::to_string(word) + " step 0x" + std::to_string(step) + " g " +
                            std::to_string(gain) + " guard " + std::to_string(guard);

  ++tally.results;
  if (magnitude != exact_clipped) ++tally.changed;
  if (clipped != (exact >= limit)) ++tally.clip_only;
  check(magnitude == exact_clipped || magnitude + 1 == exact_clipped,
        where + ": magnitude " + std::to_string(magnitude) + ", exact " + std::to_string(exact_clipped));
  check(magnitude < limit, where + ": magnitude at or above 2^M");
  check(!clipped || magnitude == limit - 1, where + ": clipped to a value other than 2^M - 1");
  check(clipped == (exact >= limit) || (exact == limit && magnitude == limit - 1), where + ": clip flag");
  check(word != 0 || model == 0, where + ": zero");
  check(model == 0 || (model < 0) == (word < 0), where + ": sign");
}

void check_directed() {
  // B = 8: 6 fractional bits, step 1 for e = 8, u = 0 and the LL band
  bool clipped = true;
  check(quantize_irreversible(6400, step_field(8, 0), 0, 2, &clipped) == 100 && !clipped, "100.0 at step 1");
  check(quantize_irreversible(-6400, step_field(8, 0), 0, 2, &clipped) == -100 && !clipped, "-100.0 at step 1");
  check(quantize_irreversible(6399, step_field(8, 0), 0, 2, &clipped) == 99, "99.98 rounds down");
  check(quantize_irreversible(-63, step_field(8, 0), 0, 2, &clipped) == 0, "dead zone below one step");

  // Step 1.5 in HH (g = 2, e = 10). The reciprocal of 3072 is rounded down, so an exact
  // multiple of the step lands one below its quotient: 150.0 gives 99, 150.5 gives 100.
  check(quantize_irreversible(9600, step_field(10, 1024), 2, 2, &clipped) == 99, "150.0 at step 1.5");
  check(quantize_irreversible(9632, step_field(10, 1024), 2, 2, &clipped) == 100, "150.5 at step 1.5");
  check(quantize_irreversible(9599, step_field(10, 1024), 2, 2, &clipped) == 99, "149.98 at step 1.5");

  // Mb = 2 + 8 - 1 = 9, so 600 is clipped to 511
  check(quantize_irreversible(64 * 600, step_field(8, 0), 0, 2, &clipped) == 511 && clipped, "clip at 2^9 - 1");
  check(quantize_irreversible(-64 * 600, step_field(8, 0), 0, 2, &clipped) == -511 && clipped, "clip keeps the sign");
  check(quantize_irreversible(64 * 511, step_field(8, 0), 0, 2, &clipped) == 511 && !clipped, "511 is not clipped");

  // Mb below zero gives M = 0, so every nonzero magnitude clips to zero
  check(quantize_irreversible(-131072, step_field(0, 0), 0, 0, &clipped) == 0 && clipped, "M = 0");
  check(quantize_irreversible(5, step_field(0, 0), 0, 0, &clipped) == 0 && !clipped, "M = 0, zero quotient");

  // Mb above 16 clips at 65535
  check(quantize_irreversible(131071, step_field(31, 0), 0, 7, &clipped) == 65535 && clipped, "M = 16");

  check(quantizer_reciprocal(step_field(5, 0)) == 16777216, "reciprocal of u = 0");
  check(quantizer_reciprocal(step_field(5, 2047)) == 8390656, "reciprocal of u = 2047");
  check(quantizer_subband(0, Band::LL) == 0 && quantizer_subband(1, Band::HL) == 1 &&
            quantizer_subband(1, Band::HH) == 3 && quantizer_subband(5, Band::LH) == 14,
        "subband numbers");
}

void check_random(std::mt19937_64& rng) {
  std::uniform_int_distribution<int32_t> word(-131072, 131071);
  std::uniform_int_distribution<int> exponent(0, 31);
  std::uniform_int_distribution<int> mantissa(0, 2047);
  std::uniform_int_distribution<int> gain(0, 2);
  std::uniform_int_distribution<int> guard(0, 7);
  Tally tally;
  for (int i = 0; i < 2000000; ++i) {
    compare(word(rng), step_field(exponent(rng), mantissa(rng)), gain(rng), guard(rng), tally);
  }
  std::printf("random inputs: %lld results, %lld changed by the reciprocal, %lld clip flags differ\n",
              static_cast<long long>(tally.results), static_cast<long long>(tally.changed),
              static_cast<long long>(tally.clip_only));

  // Every word for some steps that leave most quotients below the clip
  Tally sweep;
  std::uniform_int_distribution<int> fine(10, 24);
  for (int s = 0; s < 16; ++s) {
    const uint16_t step = step_field(fine(rng), mantissa(rng));
    const int band_gain = gain(rng);
    for (int32_t y = -131072; y < 131072; ++y) compare(y, step, band_gain, 7, sweep);
  }
  std::printf("swept words: %lld results, %lld changed by the reciprocal (%.2e), %lld clip flags differ\n",
              static_cast<long long>(sweep.results), static_cast<long long>(sweep.changed),
              static_cast<double>(sweep.changed) / static_cast<double>(sweep.results),
              static_cast<long long>(sweep.clip_only));
}

}  // namespace

int main(int argc, char** argv) {
  return selftest::run("quant_selftest", argc, argv, [](unsigned long seed) {
    std::mt19937_64 rng(seed);
    check_directed();
    check_random(rng);
  });
}
