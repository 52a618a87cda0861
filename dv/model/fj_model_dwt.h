// Reversible 5/3 and fixed-point irreversible 9/7 lifting DWT
#pragma once

#include <cstdint>
#include <vector>

#include "fj_model_frame.h"

namespace fj::model {

struct SubbandCoefficients {
  Band band = Band::LL;
  int resolution = 0;
  int level = 0;
  SampleArray values;  // area in subband coordinates
};

// Subbands in geometric order: LL, then HL, LH, HH of resolutions 1 to NL
struct Decomposition {
  int levels = 0;
  Rect tile_component;
  std::vector<SubbandCoefficients> subbands;
  int64_t saturated = 0;  // 9/7 words saturated in a lifting step, a scaling or the output rounding
};

// One signal of count samples whose first sample sits at coordinate start.
// Forward output stays interleaved (lowpass at even coordinates).
void forward_53_1d(int32_t* values, int64_t count, int64_t stride, int64_t start);
void inverse_53_1d(int32_t* values, int64_t count, int64_t stride, int64_t start);

Decomposition forward_53(const SampleArray& tile_component, int levels);
SampleArray inverse_53(const Decomposition& decomposition);

// 9/7 lifting constants, round(c * 2^22)
constexpr int kLiftFractionBits = 22;
constexpr int32_t kLiftAlpha = -6652730;
constexpr int32_t kLiftBeta = -222215;
constexpr int32_t kLiftGamma = 3703197;
constexpr int32_t kLiftDelta = 1860203;
constexpr int32_t kLiftHighScale = 5159724;  // K
constexpr int32_t kLiftLowScale = 3409521;   // 1/K

// Lifting words are 22 bits signed (18 - B fractional bits), coefficients 18 bits
// (14 - B fractional bits)
constexpr int kLiftWordBits = 22;
constexpr int kCoefficientBits = 18;

int32_t saturate(int64_t value, int bits);
// (v + 8) >> 4, saturated to 18 bits
int32_t round_97_coefficient(int32_t word);

// Fixed-point 9/7 of one signal of 22-bit words, interleaved like the 5/3
void forward_97_1d(int32_t* values, int64_t count, int64_t stride, int64_t start);

// Input: 22-bit words. Output: every subband and the deepest LL as 18-bit words.
Decomposition forward_97(const SampleArray& tile_component, int levels);

// Double-precision 9/7 of the standard (Annex F), for accuracy checks and band energies
struct RealSubband {
  Band band = Band::LL;
  int resolution = 0;
  int level = 0;
  Rect area;
  std::vector<double> values;  // row-major over area
};

struct RealArray {
  Rect area;
  std::vector<double> values;
};

void forward_97_real_1d(double* values, int64_t count, int64_t stride, int64_t start);
void inverse_97_real_1d(double* values, int64_t count, int64_t stride, int64_t start);
std::vector<RealSubband> forward_97_real(const RealArray& tile_component, int levels);
RealArray inverse_97_real(const std::vector<RealSubband>& subbands, const Rect& tile_component, int levels);

// Subband rectangle of one band of a level's area (the 2D_DEINTERLEAVE split)
Rect band_area(const Rect& level_area, Band band);

}  // namespace fj::model
