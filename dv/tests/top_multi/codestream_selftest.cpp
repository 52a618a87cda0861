// Model tile-parts, layers, precincts and orders against ffmpeg
#include <unistd.h>

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <exception>
#include <random>
#include <string>
#include <vector>

#include "../../gen/ffdecode.h"
#include "fj_model_codestream.h"
#include "fj_model_encoder.h"
#include "fj_model_frame.h"
#include "fj_model_t2.h"

using namespace fj::model;

namespace {

int failures = 0;
int checks = 0;

void check(bool condition, const std::string& what) {
  ++checks;
  if (condition) return;
  ++failures;
  if (failures <= 40) std::printf("ERROR: %s\n", what.c_str());
}

struct Case {
  std::string frame;
  unsigned format = 0;
  unsigned levels = 5;
  bool block32 = false;
  unsigned order = 0;
  unsigned layers = 1;
  bool tile_parts = false;
  uint32_t precinct0 = 0xffffffffu;
  uint32_t precinct1 = 0x0000ffffu;
  unsigned width = 0;       // zero for the source frame's width
  unsigned tile_width = 0;  // zero for one tile
  unsigned tile_height = 0;
  unsigned image_x = 0;
  unsigned image_y = 0;
  unsigned tile_x = 0;
  unsigned tile_y = 0;
  bool decode = true;  // ffmpeg refuses a tile with an empty tile-component
};

std::string describe(const Case& test) {
  static const char* const orders[] = {"LRCP", "RLCP", "RPCL", "PCRL", "CPRL"};
  char text[256];
  std::snprintf(text, sizeof(text), "%s F%u L%u %s %s x%u%s P%08x/%04x T%ux%u@%u,%u I%u,%u", test.frame.c_str(),
                test.format, test.levels, test.block32 ? "32" : "64", orders[test.order], test.layers,
                test.tile_parts ? " parts" : "", test.precinct0, test.precinct1 & 0xffff, test.tile_width,
                test.tile_height, test.tile_x, test.tile_y, test.image_x, test.image_y);
  return text;
}

// Tile-parts of a tile from its geometry alone: the values of the order's first index with a packet
int expected_parts(const ImageGeometry& image, const TileGeometry& tile, const Case& test) {
  if (!test.tile_parts || test.order == 3) return 1;
  if (test.order == 0) return static_cast<int>(test.layers);
  if (test.order == 4) {
    int count = 0;
    for (const TileComponent& component : tile.components) count += component.area.empty() ? 0 : 1;
    return count;
  }
  int count = 0;
  for (int r = 0; r <= tile.coding.levels; ++r) {
    bool any = false;
    for (size_t c = 0; c < image.components.size(); ++c)
      any = any || !resolution_rect(tile.components[c].area, tile.coding.levels, r).empty();
    count += any ? 1 : 0;
  }
  return count;
}

// Cumulative passes of each layer: cut points drawn per block, all passes by the last layer
std::array<int, kMaxLayers> layer_split(int kept, int layers, std::mt19937_64& rng) {
  std::array<int, kMaxLayers> cuts{};
  for (int l = 0; l < layers - 1; ++l) cuts[static_cast<size_t>(l)] = static_cast<int>(rng() % (kept + 1));
  std::sort(cuts.begin(), cuts.begin() + layers - 1);
  for (int l = layers - 1; l < kMaxLayers; ++l) cuts[static_cast<size_t>(l)] = kept;
  return cuts;
}

void run_case(const Case& test, const Frame& source, const std::string& scratch, std::mt19937_64& rng) {
  const std::string label = describe(test);
  EncoderConfig config;
  config.set_format(test.format, static_cast<unsigned>(source.planes[0].bits), test.format == 1 ? 1 : 0, test.levels,
                    test.block32);
  config.set_order(test.order, 1);
  const unsigned width = test.width ? test.width : static_cast<unsigned>(source.geometry.xsiz);
  config.set_frame(width, static_cast<unsigned>(source.geometry.ysiz));
  config.set_image_offset(test.image_x, test.image_y);
  config.set_tile(test.tile_width ? test.tile_width : width + test.image_x,
                  test.tile_height ? test.tile_height : static_cast<unsigned>(source.geometry.ysiz) + test.image_y);
  config.set_tile_offset(test.tile_x, test.tile_y);
  config.at(FJ_CFG_PRECINCT0) = test.precinct0;
  config.at(FJ_CFG_PRECINCT1) = test.precinct1;
  config.set_budget(0xffffffffu);
  // the block refuses small precincts with CONFIG, while the model still codes them
  config.small_precincts = true;

  const ImageGeometry image = config_geometry(config);
  std::vector<Plane> planes;
  for (size_t c = 0; c < image.components.size(); ++c) {
    const Rect area = image.component_area(static_cast<int>(c));
    Plane plane;
    plane.width = area.width();
    plane.height = area.height();
    plane.bits = source.planes[c].bits;
    for (int64_t y = 0; y < plane.height; ++y)
      for (int64_t x = 0; x < plane.width; ++x)
        plane.samples.push_back(source.planes[c].samples[static_cast<size_t>(y * source.planes[c].width + x)]);
    planes.push_back(plane);
  }

  // One layer, one tile-part: the model encoder's own codestream
  const EncodedFrame encoded = encode_frame(planes, config);
  if (encoded.status != FrameStatus::kOk) {
    check(false, label + ": the encoder model refused the frame: " + encoded.reason);
    return;
  }

  // The same blocks again, passes spread over the layers, cut into tile-parts
  CodestreamParams params = encoded.params;
  params.layers = static_cast<int>(test.layers);
  params.tile_parts = test.tile_parts;
  std::vector<uint8_t> stream = main_header(params);
  std::vector<std::vector<PacketBlock>> tiles_blocks;
  CodingParams coding;
  coding.levels = params.levels;
  coding.block_log2 = params.block_log2;
  int total_parts = 0;
  for (const EncodedTile& tile : encoded.tiles) {
    std::vector<PacketBlock> blocks;
    for (const EncodedBlock& block : tile.blocks) {
      PacketBlock packet;
      packet.zero_planes = block.zero_planes;
      packet.layer_passes = layer_split(block.kept, params.layers, rng);
      packet.passes = &block.coded.passes;
      blocks.push_back(packet);
    }
    std::vector<PacketInfo> infos;
    const std::vector<uint8_t> packets = encode_tile_packets(tile.layout, blocks, params.layers, params.order, &infos);
    const std::vector<int> parts = packet_tile_parts(tile.layout, params.layers, params.order, params.tile_parts);
    const int count = tile_part_count(tile.layout, params.layers, params.order, params.tile_parts);
    const int independent = expected_parts(image, tile_geometry(image, coding, tile.index), test);
    check(count == independent, label + ": tile " + std::to_string(tile.index) + " has " + std::to_string(count) +
                                    " tile-parts, its geometry gives " + std::to_string(independent));
    total_parts += count;
    append_tile(stream, static_cast<int>(tile.index), packets, infos, parts);
    tiles_blocks.push_back(blocks);
  }
  append_eoc(stream);

  // With one component CPRL and PCRL visit the precincts in the same sequence
  if (image.components.size() == 1 && (params.order == Progression::CPRL || params.order == Progression::PCRL)) {
    for (const EncodedTile& tile : encoded.tiles)
      check(packet_sequence(tile.layout, params.layers, Progression::CPRL) ==
                packet_sequence(tile.layout, params.layers, Progression::PCRL),
            label + ": CPRL and PCRL differ on one component in tile " + std::to_string(tile.index));
  }

  if (test.layers == 1 && !test.tile_parts)
    check(stream == encoded.codestream, label + ": the rebuilt codestream differs from the encoder's");

  // Tile-parts and packets parsed back on their own
  CodestreamView view;
  std::string error;
  if (!parse_codestream(stream, &view, &error)) {
    check(false, label + ": codestream structure: " + error);
    return;
  }
  check(static_cast<int>(view.tile_parts.size()) == total_parts, label + ": tile-part count in the codestream");
  check(view.tiles.size() == encoded.tiles.size(), label + ": tile count in the codestream");
  for (size_t t = 0; t < view.tiles.size() && t < encoded.tiles.size(); ++t) {
    const EncodedTile& tile = encoded.tiles[t];
    const std::vector<uint8_t>& data = view.tiles[t].second;
    std::vector<ParsedBlock> parsed;
    if (!decode_tile_packets(tile.layout, data.data(), data.size(), params.layers, params.order, &parsed, &error)) {
      check(false, label + ": tile " + std::to_string(t) + " packets: " + error);
      continue;
    }
    for (size_t b = 0; b < tile.blocks.size(); ++b) {
      const EncodedBlock& block = tile.blocks[b];
      const PacketBlock& packet = tiles_blocks[t][b];
      const std::string where = label + ": tile " + std::to_string(t) + " block " + std::to_string(b);
      int layers_with_passes = 0;
      for (int l = 0; l < params.layers; ++l)
        layers_with_passes += packet.layer_passes[static_cast<size_t>(l)] > (l ? packet.layer_passes[l - 1] : 0);
      check(static_cast<int>(parsed[b].packets.size()) == layers_with_passes,
            where + " lands in " + std::to_string(parsed[b].packets.size()) + " packets, expected " +
                std::to_string(layers_with_passes));
      check(static_cast<int>(parsed[b].passes.size()) == block.kept, where + " pass count");
      for (size_t k = 0; k < parsed[b].passes.size() && k < block.coded.passes.size(); ++k)
        check(parsed[b].passes[k] == block.coded.passes[k].bytes, where + " pass " + std::to_string(k));
      if (block.kept > 0) check(parsed[b].zero_planes == block.zero_planes, where + " zero bit planes");
    }
  }

  // Every layer decoded, so the reversible frame comes back exactly
  if (!test.decode) {
    std::printf("%s: %zu bytes, %d tile-parts, not decoded\n", label.c_str(), stream.size(), total_parts);
    return;
  }
  std::vector<Plane> decoded;
  if (!ffmpeg_decode(stream, image, scratch, &decoded, &error)) {
    check(false, label + ": ffmpeg: " + error);
    return;
  }
  bool same = decoded.size() == planes.size();
  for (size_t c = 0; same && c < planes.size(); ++c) same = decoded[c].samples == planes[c].samples;
  check(same, label + ": ffmpeg output differs from the input");
  std::printf("%s: %zu bytes, %d tile-parts%s\n", label.c_str(), stream.size(), total_parts, same ? ", exact" : "");
}

uint32_t precinct_word(const uint8_t* exponents, int first) {
  uint32_t word = 0;
  for (int r = 0; r < 4; ++r) word |= static_cast<uint32_t>(exponents[first + r]) << (8 * r);
  return word;
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  std::string folder = "dv/tests/cases/frames";
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = std::strtoull(argv[i] + 6, nullptr, 0);
    if (std::strncmp(argv[i], "+frames=", 8) == 0) folder = argv[i] + 8;
  }
  std::string base = "/tmp";
  if (const char* tmp = std::getenv("TMPDIR")) base = tmp;
  const std::string scratch = base + "/codestream_selftest_" + std::to_string(getpid()) + "_" + std::to_string(seed);
  std::mt19937_64 rng(seed * 0x2545f4914f6cdd1dull + 3);
  auto draw = [&](int low, int high) { return low + static_cast<int>(rng() % static_cast<uint64_t>(high - low + 1)); };

  try {
    // Every order with four layers, tile-parts and small precincts, on 4:2:2, 4:4:4 RCT and one
    // component, with odd origins and several tiles
    const char* const frames[] = {"zoneplate_97x65_yuv422_10", "smptebars_97x65_rgb12", "life_131x77_gray8",
                                  "step_97x65_yuv422_12", "checker_128x96_yuv422_10"};
    for (unsigned order = 0; order < 5; ++order) {
      for (size_t f = 0; f < sizeof(frames) / sizeof(frames[0]); ++f) {
        if ((order + f + seed) % 2 != 0) continue;
        const Frame source = load_test_frame(folder, frames[f]);
        Case test;
        test.frame = frames[f];
        test.format = source.planes.size() == 1 ? 0 : (source.geometry.components[1].xr == 2 ? 2 : 1);
        test.levels = static_cast<unsigned>(draw(1, 5));
        test.block32 = draw(0, 1) != 0;
        test.order = order;
        test.layers = 4;
        test.tile_parts = true;
        uint8_t exponents[8] = {0xff, 0xff, 0xff, 0xff, 0xff, 0xff, 0, 0};
        for (int r = 0; r <= static_cast<int>(test.levels); ++r) {
          const int low = r == 0 ? 2 : 3;
          exponents[r] = static_cast<uint8_t>(draw(low, 7) << 4 | draw(low, 7));
        }
        test.precinct0 = precinct_word(exponents, 0);
        test.precinct1 = precinct_word(exponents, 4) & 0xffff;
        // ffmpeg's CPRL loses its place where the tile origin is not on a precinct boundary, while
        // its PCRL, the same sequence for one component, decodes; so CPRL tiles start at zero
        if (draw(0, 1) && order != 4) {
          // ffmpeg sizes 4:2:2 chroma from the width alone, so its image offset stays even
          test.image_x = static_cast<unsigned>(draw(0, 9)) & (test.format == 2 ? ~1u : ~0u);
          test.image_y = static_cast<unsigned>(draw(0, 7));
          test.tile_x = static_cast<unsigned>(draw(0, static_cast<int>(test.image_x)));
          test.tile_y = static_cast<unsigned>(draw(0, static_cast<int>(test.image_y)));
          test.tile_width = static_cast<unsigned>(draw(24, 70));
          test.tile_height = static_cast<unsigned>(draw(20, 50));
          if (test.tile_x + test.tile_width <= test.image_x) test.tile_x = test.image_x;
          if (test.tile_y + test.tile_height <= test.image_y) test.tile_y = test.image_y;
        }
        run_case(test, source, scratch, rng);
      }
    }

    // Tile-parts alone at default precincts, and one layer without tile-parts, in every order
    for (unsigned order = 0; order < 5; ++order) {
      const Frame source = load_test_frame(folder, "colorspectrum_256x160_yuv422_8");
      Case test;
      test.frame = "colorspectrum_256x160_yuv422_8";
      test.format = 2;
      test.levels = 5;
      test.order = order;
      test.layers = static_cast<unsigned>(1 + (order + seed) % 4);
      test.tile_parts = true;
      test.tile_width = 128;
      test.tile_height = 96;
      run_case(test, source, scratch, rng);

      test.layers = 1;
      test.tile_parts = false;
      test.levels = static_cast<unsigned>(order);
      run_case(test, source, scratch, rng);
    }

    // The last tile is one column wide at an odd column, so its 4:2:2 chroma is empty and CPRL
    // gives it one tile-part
    {
      const Frame source = load_test_frame(folder, "step_97x65_yuv422_12");
      Case test;
      test.frame = "step_97x65_yuv422_12";
      test.format = 2;
      test.levels = 1;
      test.order = 4;
      test.layers = 2;
      test.tile_parts = true;
      test.width = 96;
      test.tile_width = 19;
      test.tile_height = 40;
      test.decode = false;
      run_case(test, source, scratch, rng);
    }
  } catch (const std::exception& error) {
    check(false, std::string("exception: ") + error.what());
  }

  for (const char* suffix : {".j2k", ".raw", ".log"}) std::remove((scratch + suffix).c_str());
  std::printf("%d checks, %d failed\n", checks, failures);
  if (failures == 0 && checks > 0) {
    std::printf("PASS codestream_selftest seed=%llu\n", static_cast<unsigned long long>(seed));
    return 0;
  }
  std::printf("FAIL codestream_selftest seed=%llu\n", static_cast<unsigned long long>(seed));
  return 1;
}
