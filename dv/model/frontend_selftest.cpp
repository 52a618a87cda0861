// Self-checks of the front-end model stages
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
#include "fj_model_spill.h"
#include "fj_selftest.h"

using namespace fj::model;

namespace {

using selftest::check;

std::string rect_text(const Rect& rect) {
  return "[" + std::to_string(rect.x0) + "," + std::to_string(rect.x1) + ")x[" + std::to_string(rect.y0) + "," +
         std::to_string(rect.y1) + ")";
}

SampleArray random_array(std::mt19937_64& rng, const Rect& area, int32_t low, int32_t high) {
  std::uniform_int_distribution<int32_t> value(low, high);
  SampleArray array(area);
  for (int32_t& sample : array.values) sample = value(rng);
  return array;
}

// Hand-worked lifting examples
void check_53_vectors() {
  // X = 3 7 1 8 at coordinates 1 to 4, extended as X(0) = 7, X(5) = 1, X(6) = 7
  std::vector<int32_t> signal = {3, 7, 1, 8};
  forward_53_1d(signal.data(), 4, 1, 1);
  check(signal == std::vector<int32_t>({-4, 5, -6, 5}), "5/3 forward of 3 7 1 8 at coordinate 1");
  inverse_53_1d(signal.data(), 4, 1, 1);
  check(signal == std::vector<int32_t>({3, 7, 1, 8}), "5/3 inverse of -4 5 -6 5 at coordinate 1");

  std::vector<int32_t> pair = {5, 2};
  forward_53_1d(pair.data(), 2, 1, 1);
  check(pair == std::vector<int32_t>({3, 4}), "5/3 forward of 5 2 at coordinate 1");

  int32_t single = -37;
  forward_53_1d(&single, 1, 1, 7);
  check(single == -74, "one sample at an odd coordinate is doubled");
  inverse_53_1d(&single, 1, 1, 7);
  check(single == -37, "one sample at an odd coordinate is halved back");
  single = -37;
  forward_53_1d(&single, 1, 1, 6);
  check(single == -37, "one sample at an even coordinate is kept");

  // 2x2 tile at the origin, columns first and then rows (rows first would give HL = -1)
  SampleArray block(Rect{0, 0, 2, 2});
  block.values = {0, 0, 3, 0};
  const Decomposition one = forward_53(block, 1);
  check(one.subbands[0].values.values == std::vector<int32_t>({1}), "2x2 LL");
  check(one.subbands[1].values.values == std::vector<int32_t>({-2}), "2x2 HL");
  check(one.subbands[2].values.values == std::vector<int32_t>({2}), "2x2 LH");
  check(one.subbands[3].values.values == std::vector<int32_t>({-3}), "2x2 HH");
}

// Every tile size 1..64 in both dimensions, every origin parity, 0..5 levels
void check_53_reconstruction(std::mt19937_64& rng) {
  std::uniform_int_distribution<int64_t> origin(0, 1023);
  int tiles = 0;
  for (int64_t height = 1; height <= 64; ++height) {
    for (int64_t width = 1; width <= 64; ++width) {
      for (int parity = 0; parity < 4; ++parity) {
        for (int levels = 0; levels <= 5; ++levels) {
          const int64_t x0 = (origin(rng) & ~int64_t{1}) | (parity & 1);
          const int64_t y0 = (origin(rng) & ~int64_t{1}) | (parity >> 1);
          const Rect area{x0, y0, x0 + width, y0 + height};
          const SampleArray samples = random_array(rng, area, -4096, 4095);
          const Decomposition decomposition = forward_53(samples, levels);

          int64_t total = 0;
          bool areas_match = true;
          for (const SubbandCoefficients& subband : decomposition.subbands) {
            total += subband.values.area.area();
            areas_match = areas_match && subband.values.area == subband_rect(area, levels, subband.resolution,
                                                                                 subband.band);
          }
          const std::string name = "tile " + rect_text(area) + " levels " + std::to_string(levels);
          check(total == area.area(), name + ": subband sizes sum to the tile size");
          check(areas_match, name + ": subband areas follow Annex B");
          check(inverse_53(decomposition).values == samples.values, name + ": 5/3 reconstruction");
          ++tiles;
        }
      }
    }
  }
  std::printf("5/3 reconstruction: %d tiles\n", tiles);
}

// Large tiles at random origins
void check_53_large(std::mt19937_64& rng) {
  std::uniform_int_distribution<int64_t> size(65, 1024);
  std::uniform_int_distribution<int64_t> origin(0, 4095);
  for (int trial = 0; trial < 12; ++trial) {
    const int64_t x0 = origin(rng);
    const int64_t y0 = origin(rng);
    const Rect area{x0, y0, x0 + size(rng), y0 + (trial < 6 ? size(rng) % 200 + 1 : 3)};
    const SampleArray samples = random_array(rng, area, -2048, 2047);
    const Decomposition decomposition = forward_53(samples, 5);
    check(inverse_53(decomposition).values == samples.values, "large tile " + rect_text(area) + ": 5/3 reconstruction");
  }
}

void check_rct(std::mt19937_64& rng) {
  SampleArray red(Rect{0, 0, 1, 1});
  SampleArray green = red;
  SampleArray blue = red;
  red.values = {10};
  green.values = {3};
  blue.values = {-5};
  forward_rct(red, green, blue);
  check(red.values[0] == 2 && green.values[0] == -8 && blue.values[0] == 7, "RCT of (10, 3, -5)");

  for (int bits = 8; bits <= 12; ++bits) {
    const int32_t half = int32_t{1} << (bits - 1);
    const Rect area{3, 5, 3 + 97, 5 + 31};
    SampleArray c0 = random_array(rng, area, -half, half - 1);
    SampleArray c1 = random_array(rng, area, -half, half - 1);
    SampleArray c2 = random_array(rng, area, -half, half - 1);
    c0.values[0] = c1.values[0] = c2.values[0] = -half;
    c0.values[1] = c1.values[1] = c2.values[1] = half - 1;
    const SampleArray r = c0;
    const SampleArray g = c1;
    const SampleArray b = c2;
    forward_rct(c0, c1, c2);
    check(c0.values[0] == -half && c1.values[0] == 0 && c2.values[0] == 0, "RCT of grey");
    inverse_rct(c0, c1, c2);
    check(c0.values == r.values && c1.values == g.values && c2.values == b.values,
          "RCT round trip at " + std::to_string(bits) + " bits");
  }
}

void check_ict(std::mt19937_64& rng) {
  std::uniform_real_distribution<double> value(-2048.0, 2047.0);
  double worst = 0.0;
  for (int trial = 0; trial < 1000; ++trial) {
    const RealPixel rgb{value(rng), value(rng), value(rng)};
    const RealPixel back = inverse_ict(forward_ict(rgb));
    worst = std::fmax(worst, std::fabs(back.c0 - rgb.c0));
    worst = std::fmax(worst, std::fabs(back.c1 - rgb.c1));
    worst = std::fmax(worst, std::fabs(back.c2 - rgb.c2));
  }
  // The standard's matrices are given to five decimals, so they invert only approximately.
  check(worst < 0.5, "ICT round trip within 0.5 at 12 bits (worst " + std::to_string(worst) + ")");
  const RealPixel grey = forward_ict(RealPixel{100.0, 100.0, 100.0});
  check(std::fabs(grey.c0 - 100.0) < 1e-9 && std::fabs(grey.c1) < 1e-3 && std::fabs(grey.c2) < 1e-3, "ICT of grey");
}

// Fixed-point ICT against the real one on the 22-bit grid. The 14-bit constants differ from
// the standard's by up to 2.5e-5, which bounds the error together with the rounding.
void check_ict_fixed(std::mt19937_64& rng) {
  const double real[3][3] = {{0.299, 0.587, 0.114}, {-0.16875, -0.33126, 0.5}, {0.5, -0.41869, -0.08131}};
  for (int bits = 8; bits <= 12; ++bits) {
    const int32_t half = int32_t{1} << (bits - 1);
    std::uniform_int_distribution<int32_t> value(-half, half - 1);
    const Rect area{0, 0, 64, 16};
    SampleArray c[3] = {SampleArray(area), SampleArray(area), SampleArray(area)};
    for (SampleArray& component : c)
      for (int32_t& sample : component.values) sample = value(rng);
    c[0].values[0] = c[1].values[0] = c[2].values[0] = -half;
    c[0].values[1] = c[1].values[1] = c[2].values[1] = half - 1;
    const SampleArray rgb[3] = {c[0], c[1], c[2]};
    forward_ict_fixed(c[0], c[1], c[2], bits);

    const double scale = std::ldexp(1.0, kIrreversibleScaleBits - bits);
    bool within = true;
    bool grey = c[1].values[0] == 0 && c[2].values[0] == 0 && c[0].values[0] == -half * int32_t(scale);
    for (int row = 0; row < 3; ++row) {
      double bound = 0.5;
      for (int column = 0; column < 3; ++column)
        bound += std::fabs(kIctMatrix[row][column] / 16384.0 - real[row][column]) * half * scale;
      for (size_t i = 0; i < rgb[0].values.size(); ++i) {
        double expected = 0.0;
        for (int column = 0; column < 3; ++column) expected += real[row][column] * rgb[column].values[i];
        within = within && std::fabs(c[row].values[i] - expected * scale) <= bound;
      }
    }
    check(within, "fixed ICT within its bound of the real ICT at " + std::to_string(bits) + " bits");
    check(grey, "fixed ICT of grey at " + std::to_string(bits) + " bits");
  }
}

// Every committed frame through ingest, the 9/7 and the quantizer, then spilled and read back
void check_frames_97(std::mt19937_64& rng, const std::string& folder) {
  const std::vector<std::string> names = list_test_frames(folder);
  std::uniform_int_distribution<int> exponent(8, 14);
  int count = 0;
  for (size_t index = 0; index < names.size(); index += 3) {
    Frame frame = load_test_frame(folder, names[index]);
    const ImageGeometry& image = frame.geometry;
    const bool full_resolution = image.components.size() == 3 && image.components[1].xr == 1;
    CodingParams coding;
    coding.levels = static_cast<int>(index % 6);
    coding.block_log2 = index % 2 ? 5 : 6;
    const ColourTransform transform = full_resolution ? ColourTransform::Irreversible : ColourTransform::None;
    const uint16_t step = static_cast<uint16_t>(exponent(rng) << 11 | 0x155);
    const TileGeometry tile = tile_geometry(image, coding, 0);
    const std::vector<SampleArray> samples = ingest_tile(frame, tile, transform, Filter::Irreversible97);

    std::vector<Decomposition> decompositions;
    bool in_range = true;
    for (const SampleArray& component : samples) {
      for (int32_t value : component.values) in_range = in_range && value >= -(1 << 21) && value < (1 << 21);
      decompositions.push_back(forward_97(component, coding.levels));
    }
    check(in_range, names[index] + ": 9/7 input words within 22 bits");

    // quantize in place, then spill
    int64_t clipped = 0;
    for (Decomposition& decomposition : decompositions) {
      for (SubbandCoefficients& subband : decomposition.subbands) {
        const int gain = quantizer_gain(subband.band);
        for (int32_t& value : subband.values.values) {
          bool clip = false;
          const int32_t word = value;
          value = quantize_irreversible(word, step, gain, 2, &clip);
          clipped += clip ? 1 : 0;
          in_range = in_range && (value == 0 || (value < 0) == (word < 0));
        }
      }
    }
    check(in_range, names[index] + ": quantized signs");
    const CoefficientArea area = spill_tile(tile, decompositions);
    check(area.clipped == 0, names[index] + ": quantized magnitudes within 16 bits");
    bool spill_right = true;
    for (const CodeBlock& block : tile.blocks) {
      const std::vector<int32_t> values = read_back_block(area, tile, block);
      const SubbandCoefficients& subband =
          find_subband(decompositions[static_cast<size_t>(block.component)], block.resolution, block.band);
      size_t k = 0;
      for (int64_t y = block.area.y0; y < block.area.y1; ++y)
        for (int64_t x = block.area.x0; x < block.area.x1; ++x) spill_right = spill_right && values[k++] == subband.values.at(x, y);
    }
    check(spill_right, names[index] + ": 9/7 spill round trip");
    ++count;
  }
  std::printf("frames: %d through ingest, 9/7, quantizer and spill\n", count);
}

// Tile grids with offsets and subsampling
void check_geometry(std::mt19937_64& rng) {
  std::uniform_int_distribution<int64_t> small(0, 300);
  for (int trial = 0; trial < 200; ++trial) {
    ImageGeometry image;
    image.xtosiz = small(rng);
    image.ytosiz = small(rng);
    image.xtsiz = 1 + small(rng) * 3;
    image.ytsiz = 1 + small(rng) * 3;
    image.xosiz = image.xtosiz + small(rng) % image.xtsiz;
    image.yosiz = image.ytosiz + small(rng) % image.ytsiz;
    image.xsiz = image.xosiz + 1 + small(rng) * 2;
    image.ysiz = image.yosiz + 1 + small(rng);
    const bool chroma_422 = trial % 2 == 1;
    for (int c = 0; c < 3; ++c) image.components.push_back(ComponentSpec{chroma_422 && c > 0 ? 2 : 1, 1, 10});

    CodingParams coding;
    coding.levels = trial % 6;
    coding.block_log2 = trial % 3 == 0 ? 5 : 6;
    const int64_t block_size = int64_t{1} << coding.block_log2;

    for (int64_t t = 0; t < image.tile_count(); t += 1 + image.tile_count() / 7) {
      const TileGeometry tile = tile_geometry(image, coding, t);
      const std::string name = "geometry trial " + std::to_string(trial) + " tile " + std::to_string(t);
      check(!tile.area.empty(), name + ": tile is not empty");

      int64_t index = 0;
      int64_t last_component = 0;
      for (const TileComponent& component : tile.components) {
        int64_t subband_total = 0;
        for (const Subband& subband : component.subbands) {
          subband_total += subband.area.area();
          int64_t block_total = 0;
          for (int64_t b = subband.first_block; b < subband.first_block + subband.block_count; ++b) {
            const CodeBlock& block = tile.blocks[static_cast<size_t>(b)];
            block_total += block.area.area();
            const Rect cell{block.block_x * block_size, block.block_y * block_size, (block.block_x + 1) * block_size,
                            (block.block_y + 1) * block_size};
            check(!block.area.empty() && block.area.x0 >= cell.x0 && block.area.x1 <= cell.x1 &&
                      block.area.y0 >= cell.y0 && block.area.y1 <= cell.y1,
                  name + ": block inside its cell of the partition");
            check(block.band == subband.band && block.resolution == subband.resolution &&
                      block.component == component.component && block.geometric_index == index,
                  name + ": geometric block order");
            ++index;
          }
          check(block_total == subband.area.area(), name + ": blocks cover the subband");
        }
        check(subband_total == component.area.area(), name + ": subband sizes sum to the tile-component size");
        check(component.component >= last_component, name + ": components in order");
        last_component = component.component;
        check(component.resolutions.back() == component.area, name + ": top resolution is the tile-component");
      }
      check(index == static_cast<int64_t>(tile.blocks.size()), name + ": every block indexed once");
    }
  }

  // 4:2:2 chroma of an odd-width tile at an odd origin
  ImageGeometry image;
  image.xsiz = 131;
  image.ysiz = 77;
  image.xosiz = 3;
  image.xtsiz = 64;
  image.ytsiz = 77;
  image.components = {ComponentSpec{1, 1, 10}, ComponentSpec{2, 1, 10}, ComponentSpec{2, 1, 10}};
  CodingParams coding;
  coding.levels = 2;
  const TileGeometry first = tile_geometry(image, coding, 0);
  check(first.area == Rect{3, 0, 64, 77}, "4:2:2 tile 0 area");
  check(first.components[1].area == Rect{2, 0, 32, 77}, "4:2:2 tile 0 chroma area");
  check(first.components[1].subbands[0].area == Rect{1, 0, 8, 20}, "4:2:2 tile 0 chroma LL");
  check(first.components[1].subbands[3].area == Rect{0, 0, 8, 19}, "4:2:2 tile 0 chroma resolution 1 HH");
  const TileGeometry last = tile_geometry(image, coding, 2);
  check(last.area == Rect{128, 0, 131, 77} && last.components[2].area == Rect{64, 0, 66, 77}, "4:2:2 last tile");
}

void check_spill_words() {
  check(region_bytes(6) == 9216 && region_bytes(5) == 2304, "region sizes");

  bool clipped = true;
  check(pack_coefficient(-1, &clipped) == 0x20002 && !clipped, "word of -1");
  check(pack_coefficient(0, &clipped) == 0, "word of 0");
  check(pack_coefficient(70000, &clipped) == 0x1fffe && clipped, "magnitude clipped to 65535");
  check(pack_coefficient(-65535, &clipped) == 0x3fffe && !clipped, "word of -65535");

  // word 7 covers group bits 126..143, across the first beat boundary
  std::vector<uint8_t> group(kGroupBytes, 0);
  put_group_word(group.data(), 7, pack_coefficient(65535, nullptr));
  bool placement = group[15] == 0x80 && group[16] == 0xff && group[17] == 0x7f;
  for (int i = 0; i < kGroupBytes; ++i) placement = placement && (i == 15 || i == 16 || i == 17 || group[i] == 0);
  check(placement, "word 7 at bits 126..143");

  // word 63 ends at the last byte of the ninth beat
  std::fill(group.begin(), group.end(), 0);
  put_group_word(group.data(), 63, pack_coefficient(-1, nullptr));
  check(group[141] == 0x80 && group[142] == 0x00 && group[143] == 0x80, "word 63 at bits 1134..1151");
  check(get_group_word(group.data(), 63) == 0x20002, "word 63 reads back");
}

void check_spill_tile(std::mt19937_64& rng) {
  std::uniform_int_distribution<int64_t> size(1, 300);
  std::uniform_int_distribution<int64_t> origin(0, 99);
  for (int trial = 0; trial < 40; ++trial) {
    ImageGeometry image;
    image.xosiz = origin(rng);
    image.yosiz = origin(rng);
    image.xtosiz = image.xosiz;
    image.ytosiz = image.yosiz;
    image.xsiz = image.xosiz + size(rng);
    image.ysiz = image.yosiz + size(rng) / 2 + 1;
    image.xtsiz = image.xsiz;
    image.ytsiz = image.ysiz;
    const bool chroma_422 = trial % 3 == 2;
    for (int c = 0; c < (trial % 2 ? 3 : 1); ++c) {
      image.components.push_back(ComponentSpec{chroma_422 && c > 0 ? 2 : 1, 1, 12});
    }
    CodingParams coding;
    coding.levels = trial % 6;
    coding.block_log2 = trial % 4 == 1 ? 5 : 6;
    const TileGeometry tile = tile_geometry(image, coding, 0);

    // a few samples past 16 magnitude bits exercise the clip
    std::vector<Decomposition> components;
    int64_t expected_clips = 0;
    for (const TileComponent& component : tile.components) {
      SampleArray samples = random_array(rng, component.area, -40000, 40000);
      Decomposition decomposition = forward_53(samples, coding.levels);
      for (SubbandCoefficients& subband : decomposition.subbands) {
        for (int32_t value : subband.values.values) expected_clips += std::abs(value) > kMaxMagnitude ? 1 : 0;
      }
      components.push_back(std::move(decomposition));
    }

    const CoefficientArea area = spill_tile(tile, components);
    const std::string name = "spill trial " + std::to_string(trial);
    check(area.bytes.size() == tile.blocks.size() * static_cast<size_t>(region_bytes(coding.block_log2)),
          name + ": one nominal region per block");
    check(area.clipped == expected_clips, name + ": clip count");

    for (const CodeBlock& block : tile.blocks) {
      const SubbandCoefficients& subband = find_subband(components[static_cast<size_t>(block.component)],
                                                        block.resolution, block.band);
      std::vector<int32_t> expected;
      for (int64_t y = block.area.y0; y < block.area.y1; ++y) {
        for (int64_t x = block.area.x0; x < block.area.x1; ++x) {
          const int32_t value = subband.values.at(x, y);
          expected.push_back(value > kMaxMagnitude ? kMaxMagnitude : value < -kMaxMagnitude ? -kMaxMagnitude : value);
        }
      }
      check(read_back_block(area, tile, block) == expected, name + ": block " + std::to_string(block.geometric_index) +
                                                                 " round trip");

      // padding of the last group is zero, and only touched groups are defined
      const int64_t region = region_bytes(coding.block_log2);
      const int64_t start = block.geometric_index * region;
      const int64_t count = block.area.area();
      const int64_t defined = ceil_div(count, kGroupWords) * kGroupBytes;
      bool padding_zero = true;
      for (int64_t k = count; k < ceil_div(count, kGroupWords) * kGroupWords; ++k) {
        padding_zero = padding_zero &&
                       get_group_word(area.bytes.data() + start + (k / kGroupWords) * kGroupBytes,
                                      static_cast<int>(k % kGroupWords)) == 0;
      }
      bool mask_right = true;
      for (int64_t i = 0; i < region; ++i) mask_right = mask_right && area.written[start + i] == (i < defined ? 1 : 0);
      check(padding_zero, name + ": last group zero-padded");
      check(mask_right, name + ": defined bytes");
    }
  }
}

std::string frames_folder() {
  if (const char* folder = std::getenv("FJ_FRAMES_DIR")) return folder;
  const std::string source = __FILE__;
  const size_t slash = source.find_last_of('/');
  const std::string model = slash == std::string::npos ? "." : source.substr(0, slash);
  const std::string beside_source = model + "/../tests/cases/frames";
  if (std::ifstream(beside_source + "/frames.txt")) return beside_source;
  return "dv/tests/cases/frames";
}

// Every committed frame through ingest, 5/3 and spill, on a tile grid with odd offsets
void check_frames(std::mt19937_64& rng) {
  const std::string folder = frames_folder();
  const std::vector<std::string> names = list_test_frames(folder);
  check(names.size() >= 30, "frame manifest lists the test frames");
  std::uniform_int_distribution<int64_t> offset(0, 40);

  for (size_t index = 0; index < names.size(); ++index) {
    const std::string& name = names[index];
    Frame frame = load_test_frame(folder, name);
    ImageGeometry& image = frame.geometry;
    const bool full_resolution = image.components.size() == 3 && image.components[1].xr == 1;
    const bool subsampled = image.components.size() == 3 && !full_resolution;

    // Move the image to an offset on the grid (even for 4:2:2, so the chroma planes
    // keep their width) and lay a tile grid over it that starts left of and above it.
    const int64_t shift_x = subsampled ? offset(rng) & ~int64_t{1} : offset(rng);
    const int64_t shift_y = offset(rng);
    image.xosiz = shift_x;
    image.yosiz = shift_y;
    image.xsiz += shift_x;
    image.ysiz += shift_y;
    image.xtsiz = 96 + 2 * offset(rng);
    image.ytsiz = 40 + offset(rng);
    image.xtosiz = shift_x - offset(rng) % (shift_x + 1);
    image.ytosiz = shift_y - offset(rng) % (shift_y + 1);

    CodingParams coding;
    coding.levels = 5;
    coding.block_log2 = index % 2 ? 5 : 6;
    const ColourTransform transform = full_resolution ? ColourTransform::Reversible : ColourTransform::None;

    for (int64_t t = 0; t < image.tile_count(); ++t) {
      const TileGeometry tile = tile_geometry(image, coding, t);
      std::vector<SampleArray> samples = ingest_tile(frame, tile, transform);

      // level shift and RCT against the planes, sample by sample
      bool ingest_right = true;
      for (const TileComponent& component : tile.components) {
        const Plane& plane = frame.planes[static_cast<size_t>(component.component)];
        const int32_t half = int32_t{1} << (plane.bits - 1);
        const Rect image_area = image.component_area(component.component);
        for (int64_t y = component.area.y0; y < component.area.y1; ++y) {
          for (int64_t x = component.area.x0; x < component.area.x1; ++x) {
            auto sample = [&](int c) {
              const Plane& source = frame.planes[static_cast<size_t>(c)];
              const int64_t position = (y - image_area.y0) * source.width + x - image_area.x0;
              return int32_t{source.samples[static_cast<size_t>(position)]} - half;
            };
            int32_t expected = sample(component.component);
            if (transform == ColourTransform::Reversible) {
              const int32_t r = sample(0);
              const int32_t g = sample(1);
              const int32_t b = sample(2);
              expected = component.component == 0   ? static_cast<int32_t>(floor_div(r + 2 * g + b, 4))
                         : component.component == 1 ? b - g
                                                    : r - g;
            }
            ingest_right = ingest_right && samples[static_cast<size_t>(component.component)].at(x, y) == expected;
          }
        }
      }
      check(ingest_right, name + " tile " + std::to_string(t) + ": level shift and RCT");

      std::vector<Decomposition> decompositions;
      for (const SampleArray& component : samples) decompositions.push_back(forward_53(component, coding.levels));
      bool reconstructs = true;
      for (size_t c = 0; c < samples.size(); ++c) {
        reconstructs = reconstructs && inverse_53(decompositions[c]).values == samples[c].values;
      }
      check(reconstructs, name + " tile " + std::to_string(t) + ": 5/3 reconstruction");

      const CoefficientArea area = spill_tile(tile, decompositions);
      check(area.clipped == 0, name + " tile " + std::to_string(t) + ": no clipping at 12 bits and below");
      bool spill_right = true;
      for (const CodeBlock& block : tile.blocks) {
        const std::vector<int32_t> values = read_back_block(area, tile, block);
        const SubbandCoefficients& subband = find_subband(decompositions[static_cast<size_t>(block.component)],
                                                          block.resolution, block.band);
        size_t k = 0;
        for (int64_t y = block.area.y0; y < block.area.y1; ++y) {
          for (int64_t x = block.area.x0; x < block.area.x1; ++x) {
            spill_right = spill_right && values[k++] == subband.values.at(x, y);
          }
        }
      }
      check(spill_right, name + " tile " + std::to_string(t) + ": spill round trip");
    }
  }
  std::printf("frames: %zu through ingest, 5/3 and spill\n", names.size());
}

}  // namespace

int main(int argc, char** argv) {
  return selftest::run("frontend_selftest", argc, argv, [](unsigned long seed) {
    std::mt19937_64 rng(seed);
    check_53_vectors();
    check_rct(rng);
    check_ict(rng);
    check_geometry(rng);
    check_spill_words();
    check_spill_tile(rng);
    check_53_large(rng);
    check_53_reconstruction(rng);
    check_frames(rng);
    check_ict_fixed(rng);
    check_frames_97(rng, frames_folder());
  });
}
