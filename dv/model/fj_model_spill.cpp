// Coefficient area layout of a tile
#include "fj_model_spill.h"

#include <algorithm>
#include <cstdlib>
#include <stdexcept>

namespace fj::model {

namespace {

// bit i of a group: bit i % 128 of beat i / 128, little endian within the beat
size_t group_byte(int bit) {
  return static_cast<size_t>(kBeatBytes * (bit / 128) + (bit % 128) / 8);
}

}  // namespace

int quantizer_subband(int resolution, Band band) {
  return resolution == 0 ? 0 : 3 * (resolution - 1) + static_cast<int>(band);
}

int quantizer_gain(Band band) {
  switch (band) {
    case Band::LL: return 0;
    case Band::HL:
    case Band::LH: return 1;
    case Band::HH: return 2;
  }
  return 0;
}

uint32_t quantizer_reciprocal(uint16_t step) {
  const uint64_t mantissa = step & kStepMantissaMask;
  return static_cast<uint32_t>((uint64_t{1} << 35) / (2048 + mantissa));
}

int quantizer_planes(uint16_t step, int guard) {
  const int max_planes = guard + (step >> kStepExponentShift) - 1;
  return std::clamp(max_planes, 0, 16);
}

int32_t quantize_irreversible(int32_t word, uint16_t step, int gain, int guard, bool* clipped) {
  if (gain < 0 || gain > 2) throw std::invalid_argument("band gain");
  if (word < -(int32_t{1} << 17) || word >= (int32_t{1} << 17)) throw std::invalid_argument("coefficient beyond 18 bits");
  const int exponent = step >> kStepExponentShift;
  const int shift = 38 + gain - exponent;
  const uint64_t magnitude = static_cast<uint64_t>(std::llabs(static_cast<long long>(word)));
  uint64_t quotient = (magnitude * quantizer_reciprocal(step)) >> shift;

  const uint64_t limit = uint64_t{1} << quantizer_planes(step, guard);
  const bool over = quotient >= limit;
  if (over) quotient = limit - 1;
  if (clipped != nullptr) *clipped = over;
  const int32_t value = static_cast<int32_t>(quotient);
  return word < 0 ? -value : value;
}

int64_t region_bytes(int block_log2) {
  const int64_t coefficients = int64_t{1} << (2 * block_log2);
  return coefficients / kGroupWords * kGroupBytes;
}

uint32_t pack_coefficient(int32_t value, bool* clipped) {
  int64_t magnitude = std::llabs(static_cast<long long>(value));
  const bool over = magnitude > kMaxMagnitude;
  if (over) magnitude = kMaxMagnitude;
  if (clipped != nullptr) *clipped = over;
  const uint32_t sign = value < 0 ? 1u : 0u;
  return sign << 17 | static_cast<uint32_t>(magnitude) << 1;
}

int32_t unpack_coefficient(uint32_t word) {
  const int32_t magnitude = static_cast<int32_t>((word >> 1) & 0xffff);
  return (word >> 17) & 1 ? -magnitude : magnitude;
}

void put_group_word(uint8_t* group, int k, uint32_t word) {
  for (int b = 0; b < kCoefficientWordBits; ++b) {
    const int bit = kCoefficientWordBits * k + b;
    const uint8_t mask = static_cast<uint8_t>(1u << (bit % 8));
    if ((word >> b) & 1) {
      group[group_byte(bit)] |= mask;
    } else {
      group[group_byte(bit)] &= static_cast<uint8_t>(~mask);
    }
  }
}

uint32_t get_group_word(const uint8_t* group, int k) {
  uint32_t word = 0;
  for (int b = 0; b < kCoefficientWordBits; ++b) {
    const int bit = kCoefficientWordBits * k + b;
    word |= static_cast<uint32_t>((group[group_byte(bit)] >> (bit % 8)) & 1) << b;
  }
  return word;
}

const SubbandCoefficients& find_subband(const Decomposition& decomposition, int resolution, Band band) {
  for (const SubbandCoefficients& subband : decomposition.subbands) {
    if (subband.resolution == resolution && subband.band == band) return subband;
  }
  throw std::invalid_argument("no such subband");
}

CoefficientArea spill_tile(const TileGeometry& tile, const std::vector<Decomposition>& components) {
  if (components.size() != tile.components.size()) throw std::invalid_argument("component count");

  const int64_t region = region_bytes(tile.coding.block_log2);
  CoefficientArea result;
  result.bytes.assign(static_cast<size_t>(region * static_cast<int64_t>(tile.blocks.size())), 0);
  result.written.assign(result.bytes.size(), 0);

  for (const CodeBlock& block : tile.blocks) {
    const Decomposition& decomposition = components[static_cast<size_t>(block.component)];
    if (decomposition.levels != tile.coding.levels) throw std::invalid_argument("level count");
    const SubbandCoefficients& subband = find_subband(decomposition, block.resolution, block.band);
    const TileComponent& tile_component = tile.components[static_cast<size_t>(block.component)];
    const Rect& expected = tile_component.subbands[subband_index(block.resolution, block.band)].area;
    if (!(subband.values.area == expected)) throw std::invalid_argument("subband area does not match the tile");

    // dense raster order at the block's actual width
    uint8_t* base = result.bytes.data() + block.geometric_index * region;
    uint8_t* written = result.written.data() + block.geometric_index * region;
    int64_t k = 0;
    for (int64_t y = block.area.y0; y < block.area.y1; ++y) {
      for (int64_t x = block.area.x0; x < block.area.x1; ++x, ++k) {
        bool clipped = false;
        const uint32_t word = pack_coefficient(subband.values.at(x, y), &clipped);
        result.clipped += clipped ? 1 : 0;
        put_group_word(base + (k / kGroupWords) * kGroupBytes, static_cast<int>(k % kGroupWords), word);
      }
    }

    // the last group is zero-padded, so every group touched is defined
    const int64_t groups = ceil_div(k, kGroupWords);
    for (int64_t i = 0; i < groups * kGroupBytes; ++i) written[i] = 1;
  }
  return result;
}

std::vector<int32_t> read_back_block(const CoefficientArea& area, const TileGeometry& tile, const CodeBlock& block) {
  const int64_t region = region_bytes(tile.coding.block_log2);
  const uint8_t* base = area.bytes.data() + block.geometric_index * region;
  std::vector<int32_t> values;
  for (int64_t k = 0; k < block.area.area(); ++k) {
    values.push_back(
        unpack_coefficient(get_group_word(base + (k / kGroupWords) * kGroupBytes, static_cast<int>(k % kGroupWords))));
  }
  return values;
}

}  // namespace fj::model
