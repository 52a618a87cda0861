// Coefficient area layout of a tile
#pragma once

#include <cstdint>
#include <vector>

#include "fj_model_dwt.h"
#include "fj_model_frame.h"

namespace fj::model {

constexpr int kCoefficientWordBits = 18;
constexpr int kGroupWords = 64;
constexpr int kBeatBytes = 16;
constexpr int kGroupBeats = 9;
constexpr int kGroupBytes = kGroupBeats * kBeatBytes;
constexpr int32_t kMaxMagnitude = 65535;

// Irreversible quantizer. The step field holds the exponent e in bits 15:11 and the
// mantissa u in bits 10:0.
constexpr int kStepExponentShift = 11;
constexpr uint32_t kStepMantissaMask = 0x7ff;

// QCD subband number: 0 for LL, 3 (r - 1) + 1, 2, 3 for HL, LH, HH of resolution r
int quantizer_subband(int resolution, Band band);
// Band gain g: 0 for LL, 1 for HL and LH, 2 for HH
int quantizer_gain(Band band);
// floor(2^35 / (2048 + u))
uint32_t quantizer_reciprocal(uint16_t step);
// M, the smaller of GUARD + e - 1 and 16, zero when negative
int quantizer_planes(uint16_t step, int guard);

// Signed quantized magnitude of an 18-bit coefficient word y with 14 - B fractional
// bits. Sets *clipped when the magnitude reached 2^M and was clipped to 2^M - 1.
int32_t quantize_irreversible(int32_t word, uint16_t step, int gain, int guard, bool* clipped);

// Bytes of one block region: the nominal block's coefficients, 64 to a group
int64_t region_bytes(int block_log2);

// 18-bit word: bit 17 sign, bits 16..1 magnitude, bit 0 zero
uint32_t pack_coefficient(int32_t value, bool* clipped);
int32_t unpack_coefficient(uint32_t word);

// Word k (0 to 63) of a 144-byte group
void put_group_word(uint8_t* group, int k, uint32_t word);
uint32_t get_group_word(const uint8_t* group, int k);

struct CoefficientArea {
  std::vector<uint8_t> bytes;
  std::vector<uint8_t> written;  // 1 for every byte the layout defines, 0 for unused region tails
  int64_t clipped = 0;           // coefficients whose magnitude was clipped
};

// One Decomposition per tile-component, in component order
CoefficientArea spill_tile(const TileGeometry& tile, const std::vector<Decomposition>& components);

// Coefficients of one block, raster order at its actual width
std::vector<int32_t> read_back_block(const CoefficientArea& area, const TileGeometry& tile, const CodeBlock& block);

const SubbandCoefficients& find_subband(const Decomposition& decomposition, int resolution, Band band);

}  // namespace fj::model
