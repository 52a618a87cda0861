// Self-checks of the whole-frame encoder model against ffmpeg and the invariants
#include <unistd.h>

#include <algorithm>
#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <exception>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "../gen/ffdecode.h"
#include "fj_model_encoder.h"
#include "fj_model_frame.h"

using namespace fj::model;

namespace {

int failures = 0;
int checks = 0;
std::string first_failure;

void check(bool condition, const std::string& what) {
  ++checks;
  if (condition) return;
  ++failures;
  if (first_failure.empty()) first_failure = what;
  if (failures <= 30) std::printf("ERROR: %s\n", what.c_str());
}

struct Case {
  std::string frame;
  EncoderConfig config;
  std::string label;
};

// Walks the markers of a codestream on its own and returns each tile's packet bytes
bool split_codestream(const std::vector<uint8_t>& stream, std::vector<std::pair<size_t, size_t>>* tiles,
                      std::string* error) {
  auto u16 = [&](size_t at) { return static_cast<unsigned>(stream[at] << 8 | stream[at + 1]); };
  auto u32 = [&](size_t at) { return static_cast<uint32_t>(u16(at) << 16 | u16(at + 2)); };
  if (stream.size() < 4 || u16(0) != 0xff4f) {
    *error = "no SOC";
    return false;
  }
  size_t at = 2;
  const unsigned expected[] = {0xff51, 0xff52, 0xff5c};
  for (unsigned marker : expected) {
    if (at + 4 > stream.size() || u16(at) != marker) {
      *error = "main header marker " + std::to_string(marker) + " missing";
      return false;
    }
    at += 2 + u16(at + 2);
  }
  int tile = 0;
  while (at + 2 <= stream.size() && u16(at) == 0xff90) {
    if (u16(at + 2) != 10 || u16(at + 4) != static_cast<unsigned>(tile) || stream[at + 10] != 0 ||
        stream[at + 11] != 1) {
      *error = "SOT of tile " + std::to_string(tile) + " malformed";
      return false;
    }
    const uint32_t psot = u32(at + 6);
    if (u16(at + 12) != 0xff93 || at + psot > stream.size() || psot < 14) {
      *error = "SOD or Psot of tile " + std::to_string(tile) + " malformed";
      return false;
    }
    tiles->emplace_back(at + 14, psot - 14);
    at += psot;
    ++tile;
  }
  if (at + 2 != stream.size() || u16(at) != 0xffd9) {
    *error = "no EOC at the end";
    return false;
  }
  return true;
}

void check_invariants(const Case& test, const EncodedFrame& encoded) {
  const std::string& label = test.label;

  // budget
  check(encoded.codestream.size() <= test.config.budget(),
        label + ": codestream of " + std::to_string(encoded.codestream.size()) + " bytes exceeds the budget");

  // the stated bounds hold: header and data never exceed what the allotment counted
  check(static_cast<int64_t>(encoded.codestream.size()) * kUnitsPerByte <=
            kUnitsPerByte * encoded.fixed_bytes + encoded.rate.empty_units + encoded.rate.used,
        label + ": codestream longer than the rate control's bound");

  // no 0xFF inside a pass followed by a byte above 0x8F, and no pass ends in 0xFF
  for (const EncodedTile& tile : encoded.tiles) {
    for (const EncodedBlock& block : tile.blocks) {
      for (const fj_model::CodedPass& pass : block.coded.passes) {
        for (size_t i = 0; i + 1 < pass.bytes.size(); ++i)
          if (pass.bytes[i] == 0xff && pass.bytes[i + 1] > 0x8f)
            check(false, label + ": 0xFF followed by a byte above 0x8F in a pass");
        check(pass.bytes.empty() || pass.bytes.back() != 0xff, label + ": a pass ends in 0xFF");
      }
    }
  }

  // every block in exactly one packet, parsed back from the codestream on its own
  std::vector<std::pair<size_t, size_t>> tiles;
  std::string error;
  if (!split_codestream(encoded.codestream, &tiles, &error)) {
    check(false, label + ": codestream structure: " + error);
    return;
  }
  check(tiles.size() == encoded.tiles.size(), label + ": tile-part count");
  for (size_t t = 0; t < tiles.size() && t < encoded.tiles.size(); ++t) {
    const EncodedTile& tile = encoded.tiles[t];
    std::vector<ParsedBlock> parsed;
    if (!decode_tile_packets(tile.layout, encoded.codestream.data() + tiles[t].first, tiles[t].second,
                             encoded.params.layers, encoded.params.order, &parsed, &error)) {
      check(false, label + ": tile " + std::to_string(t) + " packets: " + error);
      continue;
    }
    for (size_t b = 0; b < tile.blocks.size(); ++b) {
      const EncodedBlock& block = tile.blocks[b];
      const ParsedBlock& seen = parsed[b];
      const std::string where = label + ": tile " + std::to_string(t) + " block " + std::to_string(b);
      if (block.kept == 0) {
        check(seen.packets.empty(), where + " has no pass but appears in a packet");
        continue;
      }
      // with every pass in the first layer, a block lands in exactly one packet
      check(seen.packets.size() == 1, where + " lands in " + std::to_string(seen.packets.size()) + " packets");
      check(seen.zero_planes == block.zero_planes, where + " zero bit planes");
      check(static_cast<int>(seen.passes.size()) == block.kept, where + " pass count");
      for (size_t k = 0; k < seen.passes.size() && k < block.coded.passes.size(); ++k)
        check(seen.passes[k] == block.coded.passes[k].bytes, where + " pass " + std::to_string(k) + " bytes");
    }
  }
}

bool same_planes(const std::vector<Plane>& a, const std::vector<Plane>& b, std::string* where) {
  if (a.size() != b.size()) {
    *where = "component count";
    return false;
  }
  for (size_t c = 0; c < a.size(); ++c) {
    if (a[c].width != b[c].width || a[c].height != b[c].height) {
      *where = "component " + std::to_string(c) + " size";
      return false;
    }
    for (size_t i = 0; i < a[c].samples.size(); ++i) {
      if (a[c].samples[i] != b[c].samples[i]) {
        *where = "component " + std::to_string(c) + " sample (" + std::to_string(i % a[c].width) + ", " +
                 std::to_string(i / a[c].width) + "): " + std::to_string(a[c].samples[i]) + " vs " +
                 std::to_string(b[c].samples[i]);
        return false;
      }
    }
  }
  return true;
}

// Planes of a test frame, cropped to what an image offset leaves for 4:2:2 chroma
std::vector<Plane> frame_planes(const Frame& frame, const ImageGeometry& image) {
  std::vector<Plane> planes;
  for (size_t c = 0; c < frame.planes.size(); ++c) {
    const Rect area = image.component_area(static_cast<int>(c));
    Plane plane;
    plane.width = area.width();
    plane.height = area.height();
    plane.bits = frame.planes[c].bits;
    for (int64_t y = 0; y < plane.height; ++y)
      for (int64_t x = 0; x < plane.width; ++x)
        plane.samples.push_back(frame.planes[c].samples[static_cast<size_t>(y * frame.planes[c].width + x)]);
    planes.push_back(plane);
  }
  return planes;
}

std::string describe(const Case& test) {
  const EncoderConfig& config = test.config;
  const ImageGeometry image = config_geometry(config);
  char text[320];
  std::snprintf(text, sizeof(text),
                "%s fmt=%u mct=%u L=%u cb=%d tile=%lldx%lld org=(%lld,%lld) torg=(%lld,%lld) order=%u layers=%u "
                "prec=%08x/%04x budget=%u",
                test.frame.c_str(), config.format(), config.mct(), config.levels(), config.block32() ? 32 : 64,
                static_cast<long long>(image.xtsiz), static_cast<long long>(image.ytsiz),
                static_cast<long long>(image.xosiz), static_cast<long long>(image.yosiz),
                static_cast<long long>(image.xtosiz), static_cast<long long>(image.ytosiz), config.order(),
                config.layers(), config.at(FJ_CFG_PRECINCT0), config.at(FJ_CFG_PRECINCT1), config.budget());
  return text;
}

struct Runner {
  std::string folder;
  std::string scratch;
  std::map<std::string, Frame> frames;
  int decoded = 0;
  int budget_cases = 0;
  int trimmed = 0;

  const Frame& frame(const std::string& name) {
    auto found = frames.find(name);
    if (found == frames.end()) found = frames.emplace(name, load_test_frame(folder, name)).first;
    return found->second;
  }

  // Lossless round trip with a budget that holds everything
  void lossless(Case test) {
    test.label = describe(test);
    const Frame& source = frame(test.frame);
    const ImageGeometry image = config_geometry(test.config);
    const std::vector<Plane> planes = frame_planes(source, image);
    EncodedFrame encoded;
    try {
      encoded = encode_frame(planes, test.config);
    } catch (const std::exception& error) {
      check(false, test.label + ": model threw: " + error.what());
      return;
    }
    if (encoded.status != FrameStatus::kOk) {
      check(false, test.label + ": status " + std::to_string(static_cast<int>(encoded.status)) + " " + encoded.reason);
      return;
    }
    check(!encoded.rate.trimmed, test.label + ": passes trimmed under a budget that holds every pass");
    check_invariants(test, encoded);

    std::vector<Plane> decoded_planes;
    std::string error;
    if (!ffmpeg_decode(encoded.codestream, image, scratch, &decoded_planes, &error)) {
      check(false, test.label + ": " + error);
      return;
    }
    std::string where;
    const bool same = same_planes(planes, decoded_planes, &where);
    check(same, test.label + ": ffmpeg output differs at " + where);
    ++decoded;
  }

  // Budget sweep from below the fixed costs to the full size
  void sweep(Case test, std::mt19937_64& rng) {
    const Frame& source = frame(test.frame);
    const ImageGeometry image = config_geometry(test.config);
    const std::vector<Plane> planes = frame_planes(source, image);
    test.config.set_budget(0xffffffffu);
    const EncodedFrame full = encode_frame(planes, test.config);
    if (full.status != FrameStatus::kOk) {
      check(false, describe(test) + ": full-budget frame failed");
      return;
    }
    const int64_t floor_bytes =
        full.fixed_bytes + (full.rate.empty_units + kUnitsPerByte - 1) / kUnitsPerByte;  // smallest accepted
    const int64_t top = static_cast<int64_t>(full.codestream.size());

    std::vector<int64_t> budgets = {floor_bytes - 1, floor_bytes, floor_bytes + 1, full.fixed_bytes - 1};
    std::uniform_int_distribution<int64_t> pick(floor_bytes, top + 64);
    for (int i = 0; i < 4; ++i) budgets.push_back(pick(rng));
    budgets.push_back(top);
    for (int64_t budget : budgets) {
      if (budget < 0) continue;
      test.config.set_budget(static_cast<uint32_t>(budget));
      test.label = describe(test);
      const EncodedFrame encoded = encode_frame(planes, test.config);
      ++budget_cases;
      // the allotment is negative exactly below the bound of the empty headers
      const bool negative =
          kUnitsPerByte * (budget - full.fixed_bytes) - full.rate.empty_units < 0;
      if (negative) {
        check(encoded.status == FrameStatus::kBudget && encoded.codestream.empty(),
              test.label + ": expected BUDGET with no codestream");
        continue;
      }
      if (encoded.status != FrameStatus::kOk) {
        check(false, test.label + ": status " + encoded.reason);
        continue;
      }
      if (encoded.rate.trimmed) ++trimmed;
      check_invariants(test, encoded);

      // a kept prefix never exceeds what was coded, and the trimmed frame still decodes
      std::vector<Plane> decoded_planes;
      std::string error;
      check(ffmpeg_decode(encoded.codestream, image, scratch, &decoded_planes, &error),
            test.label + ": trimmed codestream: " + error);
      if (!encoded.rate.trimmed) {
        std::string where;
        const bool same = same_planes(planes, decoded_planes, &where);
        check(same, test.label + ": untrimmed frame not lossless at " + where);
      }
    }
  }
};

// allot_frame on random blocks: every block keeps a whole number of groups, and the kept
// groups cost exactly the units counted, never more than the allotment
void rate_probe(std::mt19937_64& rng, int frames) {
  auto draw = [&](int64_t low, int64_t high) { return std::uniform_int_distribution<int64_t>(low, high)(rng); };
  for (int f = 0; f < frames; ++f) {
    std::vector<RateBlock> blocks(static_cast<size_t>(draw(1, 6)));
    for (RateBlock& block : blocks) {
      block.zero_planes = static_cast<int>(draw(0, 8));
      block.tree_levels = static_cast<int>(draw(1, 4));
      block.first_of_precinct = draw(0, 3) == 0;
      const int planes = static_cast<int>(draw(0, 6));
      for (int k = 0; k < (planes ? 3 * planes - 2 : 0); ++k) {
        const int plane = planes - 1 - (k + 2) / 3;
        block.passes.push_back(RatePass{static_cast<uint32_t>(draw(0, 400)), draw(-50, 20000), plane});
      }
    }
    const int layers = static_cast<int>(draw(1, 4));
    int64_t full = 0;
    for (size_t b = 0; b < blocks.size(); ++b)
      for (const RateGroup& group : hull_groups(blocks[b], layers, static_cast<int64_t>(b))) full += group.cost;
    const int64_t budget = draw(0, full / kUnitsPerByte + 200);
    const RateResult result = allot_frame(blocks, budget, 0, layers);
    if (result.budget_failed) continue;

    int64_t kept_units = 0;
    bool boundaries = true;
    for (size_t b = 0; b < blocks.size(); ++b) {
      bool boundary = result.kept[b] == 0;
      for (const RateGroup& group : hull_groups(blocks[b], layers, static_cast<int64_t>(b))) {
        if (group.end_pass <= result.kept[b]) kept_units += group.cost;
        boundary = boundary || group.end_pass == result.kept[b];
      }
      boundaries = boundaries && boundary;
    }
    const std::string where = "rate probe frame " + std::to_string(f) + " budget " + std::to_string(budget);
    check(boundaries, where + ": a block keeps part of a group");
    check(kept_units == result.used, where + ": kept groups cost " + std::to_string(kept_units) + " units, counted " +
                                         std::to_string(result.used));
    check(kept_units <= result.allotment,
          where + ": kept groups cost " + std::to_string(kept_units) + " units over the allotment " +
              std::to_string(result.allotment));
  }
}

bool parse_seed(const char* text, uint64_t* seed) {
  char* end = nullptr;
  *seed = std::strtoull(text, &end, 0);
  return end != text && *end == '\0';
}

struct FrameInfo {
  std::string name;
  int64_t width;
  int64_t height;
  int components;
  bool chroma422;
  unsigned bits;
};

Case random_case(std::mt19937_64& rng, const FrameInfo& info, bool extras) {
  auto draw = [&](int64_t low, int64_t high) { return std::uniform_int_distribution<int64_t>(low, high)(rng); };
  Case test;
  test.frame = info.name;
  EncoderConfig& config = test.config;
  const unsigned format = info.components == 1 ? 0 : (info.chroma422 ? 2 : 1);
  const unsigned mct = format == 1 && draw(0, 3) != 0 ? 1 : 0;
  config.set_format(format, info.bits, mct, static_cast<unsigned>(draw(0, 5)), draw(0, 1) != 0);

  // odd origins except where 4:2:2 chroma would lose its first column
  const int64_t xo = info.chroma422 ? 2 * draw(0, 20) : draw(0, 40);
  const int64_t yo = draw(0, 40);
  config.set_image_offset(static_cast<unsigned>(xo), static_cast<unsigned>(yo));
  config.set_frame(static_cast<unsigned>(info.width), static_cast<unsigned>(info.height));
  const int64_t tw = draw(0, 2) == 0 ? info.width + xo : draw(9, std::min<int64_t>(1024, info.width + xo));
  const int64_t th = draw(0, 2) == 0 ? info.height + yo : draw(9, info.height + yo);
  config.set_tile(static_cast<unsigned>(tw), static_cast<unsigned>(th));
  int64_t txo = draw(0, xo);
  int64_t tyo = draw(0, yo);
  if (txo + tw <= xo) txo = xo;
  if (tyo + th <= yo) tyo = yo;
  config.set_tile_offset(static_cast<unsigned>(txo), static_cast<unsigned>(tyo));
  config.set_budget(0xffffffffu);

  if (extras) {
    config.set_order(static_cast<unsigned>(draw(0, 4)), static_cast<unsigned>(draw(1, 4)));
    if (draw(0, 1)) {
      uint32_t words[2] = {0, 0};
      for (int r = 0; r < 6; ++r) {
        const int low = r == 0 ? 2 : 3;
        const uint32_t ppx = static_cast<uint32_t>(draw(low, 15));
        const uint32_t ppy = static_cast<uint32_t>(draw(low, 15));
        words[r / 4] |= (ppy << 4 | ppx) << (8 * (r % 4));
      }
      config.at(FJ_CFG_PRECINCT0) = words[0];
      config.at(FJ_CFG_PRECINCT1) = words[1];
      config.small_precincts = true;
    }
  }
  return test;
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  std::string folder = "dv/tests/cases/frames";
  std::string peak_folder = "dv/tests/cases/peak";
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], "+seed=", 6) == 0) {
      if (!parse_seed(argv[i] + 6, &seed)) return 2;
    } else if (std::strncmp(argv[i], "+frames=", 8) == 0) {
      folder = argv[i] + 8;
    } else if (std::strncmp(argv[i], "+peak=", 6) == 0) {
      peak_folder = argv[i] + 6;
    } else if (argv[i][0] != '+') {
      if (!parse_seed(argv[i], &seed)) return 2;
    }
  }
  const auto start = std::chrono::steady_clock::now();

  Runner runner;
  runner.folder = folder;
  std::string base = "/tmp";
  if (const char* tmp = std::getenv("TMPDIR")) base = tmp;
  runner.scratch = base + "/encoder_selftest_" + std::to_string(getpid()) + "_" + std::to_string(seed);

  try {
    // Frame manifest
    std::vector<FrameInfo> infos;
    for (const std::string& name : list_test_frames(folder)) {
      const Frame frame = load_test_frame(folder, name);
      const bool chroma422 = frame.geometry.components.size() == 3 && frame.geometry.components[1].xr == 2;
      infos.push_back(FrameInfo{name, frame.geometry.xsiz, frame.geometry.ysiz,
                                static_cast<int>(frame.geometry.components.size()), chroma422,
                                static_cast<unsigned>(frame.geometry.components[0].bits)});
    }

    std::mt19937_64 rng(seed * 0x9e3779b97f4a7c15ull + 17);

    // Directed: every frame once, whole-frame tile, five levels, LRCP, one layer
    for (size_t i = 0; i < infos.size(); ++i) {
      if (i % 3 != seed % 3) continue;
      const FrameInfo& info = infos[i];
      Case test;
      test.frame = info.name;
      const unsigned format = info.components == 1 ? 0 : (info.chroma422 ? 2 : 1);
      test.config.set_format(format, info.bits, format == 1 ? 1 : 0, 5, false);
      test.config.set_frame(static_cast<unsigned>(info.width), static_cast<unsigned>(info.height));
      test.config.set_tile(static_cast<unsigned>(std::min<int64_t>(info.width, 1024)),
                           static_cast<unsigned>(info.height));
      test.config.set_budget(0xffffffffu);
      runner.lossless(test);
    }

    // Rate control alone on random blocks
    rate_probe(rng, 20000);

    // Peak frames: all-zero blocks beside blocks at the most planes the reversible path reaches
    {
      Runner peak;
      peak.folder = peak_folder;
      peak.scratch = runner.scratch;
      for (const std::string& name : list_test_frames(peak_folder)) {
        const Frame& frame = peak.frame(name);
        Case test;
        test.frame = name;
        test.config.set_format(1, static_cast<unsigned>(frame.geometry.components[0].bits), 1,
                               5, seed == 2);
        test.config.set_frame(static_cast<unsigned>(frame.geometry.xsiz), static_cast<unsigned>(frame.geometry.ysiz));
        test.config.set_tile(static_cast<unsigned>(frame.geometry.xsiz), static_cast<unsigned>(frame.geometry.ysiz));
        test.config.set_budget(0xffffffffu);
        const EncodedFrame encoded = encode_frame(frame.planes, test.config);
        int most = 0;
        int zero = 0;
        for (const EncodedTile& tile : encoded.tiles) {
          for (const EncodedBlock& block : tile.blocks) {
            most = std::max(most, block.planes);
            zero += block.planes == 0;
          }
        }
        check(most >= 15 && zero > 0 && encoded.clipped == 0,
              name + ": expected a 15-plane block beside all-zero blocks, unclipped");
        peak.lossless(test);
      }
      runner.decoded += peak.decoded;
    }

    // Random: sizes, origins, tiles, levels, block sizes
    for (int i = 0; i < 14; ++i) {
      const FrameInfo& info = infos[std::uniform_int_distribution<size_t>(0, infos.size() - 1)(rng)];
      if (info.width * info.height > 200000) continue;
      runner.lossless(random_case(rng, info, false));
    }

    // Orders, layers and precincts
    for (int i = 0; i < 8; ++i) {
      const FrameInfo& info = infos[std::uniform_int_distribution<size_t>(0, infos.size() - 1)(rng)];
      if (info.width * info.height > 60000) continue;
      runner.lossless(random_case(rng, info, true));
    }

    // Budgets, from BUDGET through trimming to the full size
    for (int i = 0; i < 2; ++i) {
      const FrameInfo& info = infos[std::uniform_int_distribution<size_t>(0, infos.size() - 1)(rng)];
      if (info.width * info.height > 40000) {
        --i;
        continue;
      }
      runner.sweep(random_case(rng, info, false), rng);
    }
  } catch (const std::exception& error) {
    check(false, std::string("exception: ") + error.what());
  }

  for (const char* suffix : {".j2k", ".raw", ".log"}) std::remove((runner.scratch + suffix).c_str());
  const double seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
  std::printf("encoder_selftest: %d checks, %d ffmpeg round trips, %d budget cases (%d trimmed), %.1f s\n", checks,
              runner.decoded, runner.budget_cases, runner.trimmed, seconds);
  if (runner.decoded == 0) check(false, "no frame was decoded");
  if (failures) {
    std::printf("FAIL encoder_selftest seed=%llu: %d errors, first: %s\n", static_cast<unsigned long long>(seed),
                failures, first_failure.c_str());
    return 1;
  }
  std::printf("PASS encoder_selftest seed=%llu\n", static_cast<unsigned long long>(seed));
  return 0;
}
