// Fixed-point 9/7 of the model against the NumPy double-precision lifting
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <random>
#include <string>
#include <vector>

#include "fj_model_dwt.h"
#include "fj_model_frame.h"
#include "fj_model_ingest.h"
#include "fj_selftest.h"

using namespace fj::model;

namespace {

constexpr double kTolerance = 2.0;  // LSB of the 18-bit coefficient

using selftest::check;

std::string source_folder() {
  const std::string source = __FILE__;
  const size_t slash = source.find_last_of('/');
  return slash == std::string::npos ? "." : source.substr(0, slash);
}

std::string existing(const std::string& beside_source, const std::string& from_root) {
  return std::ifstream(beside_source) ? beside_source : from_root;
}

// One tile-component for the NumPy model: real input values and the model's answer
struct Case {
  std::string name;
  int bits = 8;
  int levels = 5;
  SampleArray words;          // 22-bit input words, 18 - B fractional bits
  std::vector<double> real;   // the real-valued input the NumPy model takes, row-major
  Decomposition fixed;
};

// Subbands of every case from dv/gen/dwt97.py, keyed by case
bool run_numpy(const std::vector<Case>& cases, selftest::NumpyAnswer& answer) {
  std::vector<selftest::NumpyTile> tiles;
  for (const Case& item : cases) tiles.push_back(selftest::NumpyTile{item.name, item.words.area, item.levels, item.real});
  const std::string script = existing(source_folder() + "/../gen/dwt97.py", "dv/gen/dwt97.py");
  std::string problem;
  const bool good = selftest::run_numpy_97(script, tiles, &answer, &problem);
  check(good, problem);
  return good;
}

// Worst error per level (0 for the deepest LL) in LSB
struct ErrorTable {
  double worst[6] = {};
  int64_t coefficients = 0;
  int64_t saturated = 0;
};

// The 2 LSB bound applies to equal inputs. Against the real ICT the error is only measured,
// because the 14-bit ICT constants add up to about 0.3 LSB before the gain of HH.
void compare(const Case& item, const std::vector<selftest::NumpySubband>& real, ErrorTable& table, bool bounded) {
  const std::vector<SubbandCoefficients>& subbands = item.fixed.subbands;
  if (real.size() != subbands.size()) {
    check(false, item.name + ": the NumPy model answered " + std::to_string(real.size()) + " subbands");
    return;
  }
  const double scale = std::ldexp(1.0, 14 - item.bits);
  const double limit = std::ldexp(1.0, kCoefficientBits - 1) - 1;
  for (size_t s = 0; s < subbands.size(); ++s) {
    const SubbandCoefficients& subband = subbands[s];
    if (real[s].values.size() != subband.values.values.size()) {
      check(false, item.name + ": subband " + std::to_string(s) + " size");
      continue;
    }
    double worst = 0.0;
    size_t worst_at = 0;
    for (size_t k = 0; k < real[s].values.size(); ++k) {
      const double expected = real[s].values[k] * scale;
      const double model = subband.values.values[k];
      ++table.coefficients;
      // Beyond 18 bits the coefficient saturates, so only the sign is compared.
      if (std::fabs(expected) > limit - kTolerance) {
        ++table.saturated;
        check(std::fabs(model) >= limit - kTolerance && (model < 0) == (expected < 0),
              item.name + ": saturated coefficient");
        continue;
      }
      const double error = std::fabs(model - expected);
      if (error > worst) {
        worst = error;
        worst_at = k;
      }
    }
    const int level = subband.band == Band::LL ? 0 : subband.level;
    table.worst[level] = std::max(table.worst[level], worst);
    check(!bounded || worst <= kTolerance, item.name + ": " + band_name(subband.band) + " of level " +
                                   std::to_string(subband.level) + " off by " + std::to_string(worst) +
                                   " LSB at index " + std::to_string(worst_at));
  }
}

Case make_case(const std::string& name, const SampleArray& integers, int bits, int levels) {
  Case item;
  item.name = name;
  item.bits = bits;
  item.levels = levels;
  item.words = integers;
  scale_irreversible(item.words, bits);
  for (int32_t value : integers.values) item.real.push_back(value);
  item.fixed = forward_97(item.words, levels);
  return item;
}

// Level-shifted B-bit samples of a few kinds
SampleArray pattern(std::mt19937_64& rng, const Rect& area, int bits, int kind) {
  const int32_t half = int32_t{1} << (bits - 1);
  std::uniform_int_distribution<int32_t> any(-half, half - 1);
  std::uniform_int_distribution<int> coin(0, 1);
  SampleArray samples(area);
  for (int64_t y = area.y0; y < area.y1; ++y) {
    for (int64_t x = area.x0; x < area.x1; ++x) {
      int32_t value = 0;
      switch (kind) {
        case 0: value = any(rng); break;
        case 1: value = coin(rng) ? half - 1 : -half; break;
        case 2: value = ((x + y) & 1) ? half - 1 : -half; break;
        default: {
          const double phase = 0.02 * static_cast<double>((x - area.x0) * (x - area.x0) + (y - area.y0) * (y - area.y0));
          value = static_cast<int32_t>(std::lround((half - 1) * std::cos(phase)));
        }
      }
      samples.at(x, y) = value;
    }
  }
  return samples;
}

// Hand-worked properties of the fixed-point lifting
void check_vectors() {
  // a flat signal keeps its value in the lowpass and gives zero highpass
  std::vector<int32_t> flat(16, 100 << 10);
  forward_97_1d(flat.data(), 16, 1, 0);
  bool lowpass = true;
  bool highpass = true;
  for (size_t k = 0; k < flat.size(); ++k) {
    if (k % 2 == 0) lowpass = lowpass && std::abs(flat[k] - (100 << 10)) <= 2;
    if (k % 2 == 1) highpass = highpass && std::abs(flat[k]) <= 2;
  }
  check(lowpass && highpass, "flat signal");

  int32_t single = 1000;
  forward_97_1d(&single, 1, 1, 3);
  check(single == 2000, "one sample at an odd coordinate is doubled");
  single = (1 << 21) - 5;
  forward_97_1d(&single, 1, 1, 3);
  check(single == (1 << 21) - 1, "a doubled sample saturates at 22 bits");
  single = 1000;
  forward_97_1d(&single, 1, 1, 4);
  check(single == 1000, "one sample at an even coordinate is kept");

  // Two samples at an even start: the odd one takes alpha from both sides, the even
  // one beta from both sides, then gamma and delta, then scaling
  std::vector<int32_t> pair = {4096, 0};
  forward_97_1d(pair.data(), 2, 1, 0);
  auto step = [](int64_t t, int64_t p, int64_t n, int32_t c) {
    return t + floor_div((p + n) * c + (int64_t{1} << 21), int64_t{1} << 22);
  };
  int64_t low = 4096;
  int64_t high = 0;
  high = step(high, low, low, kLiftAlpha);
  low = step(low, high, high, kLiftBeta);
  high = step(high, low, low, kLiftGamma);
  low = step(low, high, high, kLiftDelta);
  high = floor_div(high * kLiftHighScale + (int64_t{1} << 21), int64_t{1} << 22);
  low = floor_div(low * kLiftLowScale + (int64_t{1} << 21), int64_t{1} << 22);
  check(pair[0] == low && pair[1] == high, "two-sample lifting by hand");

  check(round_97_coefficient(8) == 1 && round_97_coefficient(7) == 0 && round_97_coefficient(-8) == 0 &&
            round_97_coefficient(-9) == -1,
        "output rounding half up");
  check(round_97_coefficient((1 << 21) - 1) == (1 << 17) - 1 && round_97_coefficient(-(1 << 21)) == -(1 << 17),
        "output range");

  // zero levels: the samples themselves, rounded to 18 bits
  SampleArray words(Rect{1, 1, 3, 2});
  words.values = {100, -100};
  const Decomposition none = forward_97(words, 0);
  check(none.subbands.size() == 1 && none.subbands[0].values.values == std::vector<int32_t>({6, -6}),
        "zero levels round the samples");
  check(none.saturated == 0, "zero levels: nothing saturates");

  // saturation counts, which raise CLIP: the top word rounds beyond 18 bits, and a full-scale
  // Nyquist pattern of 22-bit words overflows the first prediction
  SampleArray top(Rect{0, 0, 1, 1});
  top.values = {(1 << 21) - 1};
  check(forward_97(top, 0).saturated == 1, "zero levels: the top word saturates in the rounding");
  SampleArray nyquist(Rect{0, 0, 16, 16});
  for (int64_t i = 0; i < 256; ++i)
    nyquist.values[static_cast<size_t>(i)] = (i + i / 16) % 2 ? (1 << 21) - 1 : -(1 << 21);
  check(forward_97(nyquist, 1).saturated > 0, "a full-scale Nyquist pattern of 22-bit words saturates");
  SampleArray quiet(Rect{0, 0, 16, 16});
  for (int64_t i = 0; i < 256; ++i) quiet.values[static_cast<size_t>(i)] = (i + i / 16) % 2 ? 4000 : -4000;
  check(forward_97(quiet, 3).saturated == 0, "a small Nyquist pattern does not saturate");
}

// The double-precision inverse undoes the forward, which the band energies rely on
void check_real_inverse(std::mt19937_64& rng) {
  std::uniform_int_distribution<int64_t> size(1, 70);
  std::uniform_int_distribution<int64_t> origin(0, 1023);
  std::uniform_real_distribution<double> value(-2048.0, 2048.0);
  double worst = 0.0;
  for (int trial = 0; trial < 300; ++trial) {
    const int64_t x0 = origin(rng);
    const int64_t y0 = origin(rng);
    RealArray samples{Rect{x0, y0, x0 + size(rng), y0 + size(rng)}, {}};
    for (int64_t k = 0; k < samples.area.area(); ++k) samples.values.push_back(value(rng));
    const int levels = trial % 6;
    const RealArray back = inverse_97_real(forward_97_real(samples, levels), samples.area, levels);
    for (size_t k = 0; k < back.values.size(); ++k) worst = std::max(worst, std::fabs(back.values[k] - samples.values[k]));
  }
  check(worst < 1e-9, "double-precision 9/7 reconstruction (worst " + std::to_string(worst) + ")");
}

}  // namespace

int main(int argc, char** argv) {
  return selftest::run("dwt97_selftest", argc, argv, [](unsigned long seed) {
    std::mt19937_64 rng(seed);
    check_vectors();
    check_real_inverse(rng);

    // Random tile-components: sizes, origins of both parities, 0 to 5 levels, 8 to 12 bits
    std::vector<Case> cases;
    const std::vector<std::pair<int64_t, int64_t>> sizes = {{1, 1},   {1, 17}, {2, 2},   {3, 1},  {5, 9},
                                                            {16, 16}, {33, 7}, {64, 64}, {97, 65}, {128, 40}};
    std::uniform_int_distribution<int64_t> origin(0, 1023);
    std::uniform_int_distribution<int> depth(8, 12);
    for (size_t i = 0; i < sizes.size(); ++i) {
      for (int kind = 0; kind < 4; ++kind) {
        const int64_t x0 = origin(rng);
        const int64_t y0 = origin(rng);
        const Rect area{x0, y0, x0 + sizes[i].first, y0 + sizes[i].second};
        const int bits = depth(rng);
        const int levels = static_cast<int>((i + static_cast<size_t>(kind)) % 6);
        cases.push_back(make_case("random." + std::to_string(i) + "." + std::to_string(kind),
                                  pattern(rng, area, bits, kind), bits, levels));
      }
    }
    // The largest tile width at five levels
    {
      const Rect area{3, 1, 3 + 1024, 1 + 24};
      cases.push_back(make_case("wide", pattern(rng, area, 10, 3), 10, 5));
    }

    // Fixed-point ICT in front, against the real ICT of the standard
    for (int run = 0; run < 4; ++run) {
      const int bits = run % 2 ? 12 : 8;
      const Rect area{7, 2, 7 + 45, 2 + 38};
      // runs 2 and 3 take extremes in every component, the largest ICT rounding
      SampleArray red = pattern(rng, area, bits, run < 2 ? 0 : 1);
      SampleArray green = pattern(rng, area, bits, run < 2 ? 3 : 1);
      SampleArray blue = pattern(rng, area, bits, run < 2 ? 0 : 1);

      // Opposite checkerboards in R and G add up the rounding of the ICT constants in Cb
      if (run == 3) {
        const int32_t half = int32_t{1} << (bits - 1);
        for (int64_t y = area.y0; y < area.y1; ++y) {
          for (int64_t x = area.x0; x < area.x1; ++x) {
            const bool on = ((x + y) & 1) != 0;
            red.at(x, y) = on ? half - 1 : -half;
            green.at(x, y) = on ? -half : half - 1;
            blue.at(x, y) = on ? half - 1 : -half;
          }
        }
      }
      std::vector<double> real[3];
      for (size_t k = 0; k < red.values.size(); ++k) {
        const RealPixel pixel = forward_ict(RealPixel{static_cast<double>(red.values[k]),
                                                      static_cast<double>(green.values[k]),
                                                      static_cast<double>(blue.values[k])});
        real[0].push_back(pixel.c0);
        real[1].push_back(pixel.c1);
        real[2].push_back(pixel.c2);
      }
      forward_ict_fixed(red, green, blue, bits);
      const SampleArray* words[3] = {&red, &green, &blue};
      for (int c = 0; c < 3; ++c) {
        Case item;
        item.name = "ict" + std::to_string(run) + "." + std::to_string(c);
        item.bits = bits;
        item.levels = 5;
        item.words = *words[c];
        item.real = real[c];
        item.fixed = forward_97(item.words, item.levels);

        // the same words as NumPy input, which leaves the lifting alone
        Case words = item;
        words.name += ".words";
        words.real.clear();
        for (int32_t value : words.words.values) words.real.push_back(std::ldexp(value, bits - kIrreversibleScaleBits));
        cases.push_back(std::move(item));
        cases.push_back(std::move(words));
      }
    }

    selftest::NumpyAnswer answer;
    if (run_numpy(cases, answer)) {
      // the lifting from equal inputs, and the fixed-point ICT plus lifting against the real ICT
      ErrorTable tables[2];
      for (const Case& item : cases) {
        const auto found = answer.find(item.name);
        if (found == answer.end()) {
          check(false, item.name + ": no answer from the NumPy model");
          continue;
        }
        const bool real_ict = item.name.rfind("ict", 0) == 0 && item.name.find(".words") == std::string::npos;
        compare(item, found->second, tables[real_ict ? 1 : 0], !real_ict);
      }
      const char* titles[2] = {"9/7 lifting", "ICT and 9/7 lifting against the real ICT, not bounded"};
      for (int t = 0; t < 2; ++t) {
        const ErrorTable& table = tables[t];
        std::printf("%s: %lld coefficients (%lld saturated), worst error in LSB: LL %.3f", titles[t],
                    static_cast<long long>(table.coefficients), static_cast<long long>(table.saturated),
                    table.worst[0]);
        for (int level = 1; level <= 5; ++level) std::printf(", level %d %.3f", level, table.worst[level]);
        std::printf("\n");
      }
    }
  });
}
