// Self-checks of the whole-frame encoder model against ffmpeg and the invariants
#include <unistd.h>

#include <algorithm>
#include <chrono>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <exception>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "../gen/ffdecode.h"
#include "fj_model_dwt.h"
#include "fj_model_encoder.h"
#include "fj_model_frame.h"
#include "fj_model_ingest.h"
#include "fj_model_rate.h"
#include "fj_model_rdest.h"
#include "fj_model_spill.h"
#include "fj_selftest.h"

using namespace fj::model;

namespace {

using selftest::check;

int frames_went_on = 0;  // frames whose cut-bin visit kept a group after a skipped one

struct Case {
  std::string frame;
  EncoderConfig config;
  std::string label;
};

// Walks the markers of a codestream on its own and returns each tile's packet bytes, its
// tile-parts joined, and the tile-part count of each tile
struct SplitTile {
  std::vector<uint8_t> packets;
  int parts = 0;
};

bool split_codestream(const std::vector<uint8_t>& stream, std::vector<SplitTile>* tiles, std::string* error) {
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
  int tile = -1;
  int part = 0;
  int parts = 0;
  while (at + 14 <= stream.size() && u16(at) == 0xff90) {
    const int index = static_cast<int>(u16(at + 4));
    if (index != tile) {
      if (tile >= 0 && part != parts) {
        *error = "tile " + std::to_string(tile) + " ends after " + std::to_string(part) + " of " +
                 std::to_string(parts) + " tile-parts";
        return false;
      }
      tile = index;
      part = 0;
      parts = stream[at + 11];
      tiles->resize(static_cast<size_t>(tile) + 1);
      if (index + 1 != static_cast<int>(tiles->size())) {
        *error = "tile " + std::to_string(index) + " out of order";
        return false;
      }
    }
    if (u16(at + 2) != 10 || stream[at + 10] != part || stream[at + 11] != parts || parts == 0) {
      *error = "SOT of tile " + std::to_string(tile) + " part " + std::to_string(part) + " malformed";
      return false;
    }
    const uint32_t psot = u32(at + 6);
    if (u16(at + 12) != 0xff93 || at + psot > stream.size() || psot < 14) {
      *error = "SOD or Psot of tile " + std::to_string(tile) + " malformed";
      return false;
    }
    SplitTile& split = (*tiles)[static_cast<size_t>(tile)];
    split.packets.insert(split.packets.end(), stream.begin() + static_cast<long>(at + 14),
                         stream.begin() + static_cast<long>(at + psot));
    split.parts = ++part;
    at += psot;
  }
  if (tile >= 0 && part != parts) {
    *error = "last tile ends early";
    return false;
  }
  if (at + 2 != stream.size() || u16(at) != 0xffd9) {
    *error = "no EOC at the end";
    return false;
  }
  return true;
}

// The visit of step 3 checked from its outcome (K1 and U1): the cut bin is where the bins from
// the top first cost more than A, groups above it are kept and groups below it are not, and
// the group where each block stops, if it is in the cut bin, did not fit in what was left.
// Returns true when a cut-bin group was kept after an earlier one had been skipped.
bool check_visit(const std::vector<RateGroup>& groups, const std::vector<int>& pass_counts, const RateResult& result,
                 const std::string& where) {
  if (!result.trimmed) {
    check(result.full_cost <= result.allotment, where + ": untrimmed above the allotment");
    check(result.kept == pass_counts, where + ": untrimmed, but a block loses passes");
    return false;
  }

  int64_t above = 0;
  int64_t from_cut = 0;
  for (const RateGroup& group : groups) {
    const int bin = slope_bin(group.slope);
    if (bin > result.cut_bin) above += group.cost;
    if (bin >= result.cut_bin) from_cut += group.cost;
  }
  check(result.cut && above <= result.allotment && from_cut > result.allotment,
        where + ": cut bin " + std::to_string(result.cut_bin) + " is not where the bins first exceed A");

  bool skipped = false;
  bool went_on = false;
  for (const RateGroup& group : groups) {
    const int bin = slope_bin(group.slope);
    const int kept = result.kept_first.at(static_cast<size_t>(group.block));
    const std::string which = where + ": block " + std::to_string(group.block) + " group at pass " +
                              std::to_string(group.first_pass);
    if (bin > result.cut_bin) check(group.end_pass <= kept, which + " above the cut bin is not kept");
    if (bin < result.cut_bin) check(group.first_pass >= kept, which + " below the cut bin is kept");
    if (bin != result.cut_bin) continue;
    if (group.first_pass == kept) {
      check(result.first_used + group.cost > result.allotment, which + " fits in what is left but was skipped");
      skipped = true;
    }
    if (group.end_pass <= kept) went_on = went_on || skipped;
  }
  return went_on;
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

  // the cut-bin visit, on the frame's own groups
  std::vector<int> pass_counts;
  for (const EncodedTile& tile : encoded.tiles)
    for (const EncodedBlock& block : tile.blocks) pass_counts.push_back(static_cast<int>(block.coded.passes.size()));
  frames_went_on += check_visit(encoded.rate.groups, pass_counts, encoded.rate, label);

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

  // every block in one packet per layer that adds passes, parsed back from the codestream on its own
  std::vector<SplitTile> tiles;
  std::string error;
  if (!split_codestream(encoded.codestream, &tiles, &error)) {
    check(false, label + ": codestream structure: " + error);
    return;
  }
  check(tiles.size() == encoded.tiles.size(), label + ": tile count");
  const int layers = encoded.params.layers;
  for (size_t t = 0; t < tiles.size() && t < encoded.tiles.size(); ++t) {
    const EncodedTile& tile = encoded.tiles[t];
    check(tiles[t].parts == tile.tile_parts, label + ": tile " + std::to_string(t) + " has " +
                                                 std::to_string(tiles[t].parts) + " tile-parts, expected " +
                                                 std::to_string(tile.tile_parts));
    std::vector<ParsedBlock> parsed;
    if (!decode_tile_packets(tile.layout, tiles[t].packets.data(), tiles[t].packets.size(), layers,
                             encoded.params.order, &parsed, &error)) {
      check(false, label + ": tile " + std::to_string(t) + " packets: " + error);
      continue;
    }
    for (size_t b = 0; b < tile.blocks.size(); ++b) {
      const EncodedBlock& block = tile.blocks[b];
      const ParsedBlock& seen = parsed[b];
      const std::string where = label + ": tile " + std::to_string(t) + " block " + std::to_string(b);
      const int sent = block.layer_passes[static_cast<size_t>(layers - 1)];
      check(sent == block.kept, where + " sends " + std::to_string(sent) + " passes after the last layer, keeps " +
                                    std::to_string(block.kept));
      if (sent == 0) {
        check(seen.packets.empty(), where + " has no pass but appears in a packet");
        continue;
      }
      size_t steps = 0;
      for (int l = 0; l < layers; ++l)
        steps += block.layer_passes[static_cast<size_t>(l)] > (l ? block.layer_passes[static_cast<size_t>(l - 1)] : 0);
      check(seen.packets.size() == steps, where + " lands in " + std::to_string(seen.packets.size()) +
                                              " packets, expected " + std::to_string(steps));
      check(seen.zero_planes == block.zero_planes, where + " zero bit planes");
      check(static_cast<int>(seen.passes.size()) == sent, where + " pass count");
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

// Steps near 2^(B - 8) / sqrt(E) of each subband, times 2^coarseness
void set_irreversible_steps(EncoderConfig& config, int coarseness, std::mt19937_64& rng) {
  const int levels = static_cast<int>(config.levels());
  std::array<uint16_t, 16> steps{};
  std::uniform_int_distribution<int> mantissa(0, 2047);
  for (int b = 0; b < 1 + 3 * levels; ++b) {
    const int resolution = b == 0 ? 0 : 1 + (b - 1) / 3;
    const int band = b == 0 ? 0 : 1 + (b - 1) % 3;
    const int gain = band == 0 ? 0 : band == 3 ? 2 : 1;
    const int energy = static_cast<int>(std::lround(subband_energy_log2(levels, resolution, band) / 512.0));
    const int exponent = std::clamp(8 + gain + energy - coarseness, 0, 31);
    steps[static_cast<size_t>(b)] = static_cast<uint16_t>(exponent << 11 | mantissa(rng));
  }
  config.set_irreversible(steps);
}

// True when every block sends every pass of every plane, so each coefficient is decoded
// down to plane 0
bool sends_everything(const EncodedFrame& encoded) {
  const size_t last = static_cast<size_t>(encoded.params.layers - 1);
  for (const EncodedTile& tile : encoded.tiles) {
    for (const EncodedBlock& block : tile.blocks) {
      const int all = block.planes == 0 ? 0 : 3 * block.planes - 2;
      if (block.layer_passes[last] != all) return false;
    }
  }
  return true;
}

// The model's own reconstruction of a 9/7 frame that sends everything: (|q| + 1/2) steps,
// the double-precision inverse 9/7 and the real inverse ICT
std::vector<Plane> reconstruct(const EncodedFrame& encoded, const EncoderConfig& config) {
  const ImageGeometry& image = encoded.params.image;
  const int levels = encoded.params.levels;
  const int bits = static_cast<int>(config.depth());
  std::vector<Plane> planes;
  for (size_t c = 0; c < image.components.size(); ++c) {
    const Rect area = image.component_area(static_cast<int>(c));
    Plane plane;
    plane.width = area.width();
    plane.height = area.height();
    plane.bits = bits;
    plane.samples.assign(static_cast<size_t>(area.area()), 0);
    planes.push_back(plane);
  }
  CodingParams coding;
  coding.levels = levels;
  coding.block_log2 = encoded.params.block_log2;

  for (const EncodedTile& tile : encoded.tiles) {
    const TileGeometry geometry = tile_geometry(image, coding, tile.index);
    std::vector<RealArray> samples;
    for (const TileComponent& component : geometry.components) {
      const RealArray zero{component.area, std::vector<double>(static_cast<size_t>(component.area.area()), 0.0)};
      std::vector<RealSubband> subbands = forward_97_real(zero, levels);
      for (const EncodedBlock& block : tile.blocks) {
        if (block.layout.component != component.component) continue;
        const int resolution = block.layout.resolution;
        const int band = static_cast<int>(block.layout.band);
        RealSubband& subband = subbands[resolution == 0 ? 0 : static_cast<size_t>(1 + 3 * (resolution - 1) + band - 1)];
        const uint16_t step = config.step(quantizer_subband(resolution, block.layout.band));
        const double delta = std::ldexp(1.0 + (step & 0x7ff) / 2048.0, bits + quantizer_gain(block.layout.band) - (step >> 11));
        size_t k = 0;
        for (int64_t y = block.layout.area.y0; y < block.layout.area.y1; ++y) {
          for (int64_t x = block.layout.area.x0; x < block.layout.area.x1; ++x, ++k) {
            const int32_t q = block.coefficients[k];
            const double value = q == 0 ? 0.0 : (std::abs(q) + 0.5) * delta * (q < 0 ? -1.0 : 1.0);
            subband.values[static_cast<size_t>((y - subband.area.y0) * subband.area.width() + (x - subband.area.x0))] = value;
          }
        }
      }
      samples.push_back(inverse_97_real(subbands, component.area, levels));
    }
    if (config.mct() == 2) {
      for (size_t i = 0; i < samples[0].values.size(); ++i) {
        const RealPixel rgb = inverse_ict(RealPixel{samples[0].values[i], samples[1].values[i], samples[2].values[i]});
        samples[0].values[i] = rgb.c0;
        samples[1].values[i] = rgb.c1;
        samples[2].values[i] = rgb.c2;
      }
    }
    const double offset = std::ldexp(1.0, bits - 1);
    const double top = std::ldexp(1.0, bits) - 1;
    for (size_t c = 0; c < samples.size(); ++c) {
      const Rect& area = samples[c].area;
      const Rect image_area = image.component_area(static_cast<int>(c));
      for (int64_t y = area.y0; y < area.y1; ++y) {
        for (int64_t x = area.x0; x < area.x1; ++x) {
          const double value = samples[c].values[static_cast<size_t>((y - area.y0) * area.width() + (x - area.x0))];
          const double sample = std::clamp(std::round(value + offset), 0.0, top);
          planes[c].samples[static_cast<size_t>((y - image_area.y0) * planes[c].width + (x - image_area.x0))] =
              static_cast<uint16_t>(sample);
        }
      }
    }
  }
  return planes;
}

struct Difference {
  double psnr = 0.0;
  int largest = 0;
};

Difference compare_planes(const std::vector<Plane>& a, const std::vector<Plane>& b, int bits) {
  double squares = 0.0;
  int64_t count = 0;
  Difference result;
  for (size_t c = 0; c < a.size() && c < b.size(); ++c) {
    for (size_t i = 0; i < a[c].samples.size() && i < b[c].samples.size(); ++i) {
      const int difference = static_cast<int>(a[c].samples[i]) - static_cast<int>(b[c].samples[i]);
      squares += static_cast<double>(difference) * difference;
      result.largest = std::max(result.largest, std::abs(difference));
      ++count;
    }
  }
  const double peak = std::ldexp(1.0, bits) - 1;
  const double mse = count ? squares / static_cast<double>(count) : 0.0;
  result.psnr = mse > 0 ? 10.0 * std::log10(peak * peak / mse) : 200.0;
  return result;
}

std::string describe(const Case& test) {
  const EncoderConfig& config = test.config;
  const ImageGeometry image = config_geometry(config);
  char text[320];
  std::snprintf(text, sizeof(text),
                "%s fmt=%u mct=%u filter=%u L=%u cb=%d tile=%lldx%lld org=(%lld,%lld) torg=(%lld,%lld) order=%u "
                "layers=%u tp=%u prec=%08x/%04x budget=%u",
                test.frame.c_str(), config.format(), config.mct(), config.filter(), config.levels(),
                config.block32() ? 32 : 64,
                static_cast<long long>(image.xtsiz), static_cast<long long>(image.ytsiz),
                static_cast<long long>(image.xosiz), static_cast<long long>(image.yosiz),
                static_cast<long long>(image.xtosiz), static_cast<long long>(image.ytosiz), config.order(),
                config.layers(), config.tile_parts(), config.at(FJ_CFG_PRECINCT0), config.at(FJ_CFG_PRECINCT1),
                config.budget());
  return text;
}

// Frames that ffmpeg refuses or misreads although the standard allows them. Where ffmpeg fails on
// such a frame, the frame is checked by the model's own parser only, and counted under the reason
// returned here.
//
// ffmpeg refuses every tile-component of zero width or height ("Picture size 0x96 is invalid" for a
// 4:2:2 tile one sample wide at an odd column), which the standard's tile-component bounds allow and
// the specification codes without code-blocks. It also refuses or misreads some CPRL frames in which a
// tile starts off the grid of a small precinct. A one-component frame in CPRL and in PCRL, the same
// packets in the same order, differs only in the COD order byte, and ffmpeg decodes the PCRL one
// exactly.
const char* ffmpeg_limit(const EncoderConfig& config) {
  const ImageGeometry image = config_geometry(config);
  const int levels = static_cast<int>(config.levels());
  for (int64_t row = 0; row < image.tiles_y(); ++row) {
    for (int64_t column = 0; column < image.tiles_x(); ++column) {
      const int64_t x0 = std::max(image.xtosiz + column * image.xtsiz, image.xosiz);
      const int64_t y0 = std::max(image.ytosiz + row * image.ytsiz, image.yosiz);
      const int64_t x1 = std::min(image.xtosiz + (column + 1) * image.xtsiz, image.xsiz);
      const int64_t y1 = std::min(image.ytosiz + (row + 1) * image.ytsiz, image.ysiz);
      for (const ComponentSpec& component : image.components) {
        if (ceil_div(x0, component.xr) == ceil_div(x1, component.xr) ||
            ceil_div(y0, component.yr) == ceil_div(y1, component.yr))
          return "a tile with an empty tile-component";
        if (config.order() != 4) continue;
        for (int r = 0; r <= levels; ++r) {
          const int ppx = config.precinct(r) & 0xf;
          const int ppy = config.precinct(r) >> 4;
          const int64_t grid_x = int64_t{component.xr} << (ppx + levels - r);
          const int64_t grid_y = int64_t{component.yr} << (ppy + levels - r);
          if ((ppx < 15 && x0 % grid_x != 0) || (ppy < 15 && y0 % grid_y != 0))
            return "CPRL with a tile origin off a small precinct's grid";
        }
      }
    }
  }
  return nullptr;
}

struct Runner {
  std::string folder;
  std::string scratch;
  std::map<std::string, Frame> frames;
  int decoded = 0;
  std::map<std::string, int> unchecked;  // frames ffmpeg failed on, by the reason of ffmpeg_limit

  // True when ffmpeg's failure on the frame falls under one of its limits
  bool excused(const EncoderConfig& config) {
    const char* reason = ffmpeg_limit(config);
    if (reason != nullptr) ++unchecked[reason];
    return reason != nullptr;
  }
  int budget_cases = 0;
  int trimmed = 0;
  int lossy_compared = 0;
  double worst_gap = 0.0;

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
    std::string where;
    const bool read = ffmpeg_decode(encoded.codestream, image, scratch, &decoded_planes, &error);
    const bool same = read && same_planes(planes, decoded_planes, &where);
    if (!same && excused(test.config)) return;
    if (!read) {
      check(false, test.label + ": " + error);
      return;
    }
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

  // 9/7 frame with every pass sent: ffmpeg's decode against the model's reconstruction
  void lossy(Case test) {
    test.label = describe(test) + " threshold=-32768";
    const Frame& source = frame(test.frame);
    const ImageGeometry image = config_geometry(test.config);
    const std::vector<Plane> planes = frame_planes(source, image);
    EncodedFrame encoded;
    try {
      encoded = encode_frame(planes, test.config, -32768);
    } catch (const std::exception& error) {
      check(false, test.label + ": model threw: " + error.what());
      return;
    }
    if (encoded.status != FrameStatus::kOk) {
      check(false, test.label + ": status " + std::to_string(static_cast<int>(encoded.status)) + " " + encoded.reason);
      return;
    }
    check(!encoded.rate.trimmed, test.label + ": passes trimmed under a budget that holds every pass");
    check(sends_everything(encoded), test.label + ": the lowest threshold leaves a plane unsent");
    check_invariants(test, encoded);

    const int bits = static_cast<int>(test.config.depth());
    const std::vector<Plane> model = reconstruct(encoded, test.config);
    const Difference model_error = compare_planes(planes, model, bits);
    std::vector<Plane> decoded_planes;
    std::string error;
    const bool read = ffmpeg_decode(encoded.codestream, image, scratch, &decoded_planes, &error);
    const Difference ffmpeg_error = read ? compare_planes(planes, decoded_planes, bits) : Difference{};
    const double gap = std::fabs(ffmpeg_error.psnr - model_error.psnr);
    if ((!read || gap > 0.1) && excused(test.config)) {
      check(model_error.psnr >= 30.0, test.label + ": model reconstruction below 30 dB");
      return;
    }
    if (!read) {
      check(false, test.label + ": " + error);
      return;
    }
    ++decoded;
    const Difference between = compare_planes(model, decoded_planes, bits);
    worst_gap = std::max(worst_gap, gap);
    ++lossy_compared;
    char text[160];
    std::snprintf(text, sizeof text, ": PSNR %.3f dB from ffmpeg, %.3f dB from the model, largest difference %d",
                  ffmpeg_error.psnr, model_error.psnr, between.largest);
    check(gap <= 0.1, test.label + text);
    check(model_error.psnr >= 30.0, test.label + text + ", below 30 dB");
  }

  // 9/7 frame at a random threshold and budget, with layers, orders, precincts and tile-parts
  void lossy_trimmed(Case test, int16_t threshold, double ratio) {
    const Frame& source = frame(test.frame);
    const ImageGeometry image = config_geometry(test.config);
    const std::vector<Plane> planes = frame_planes(source, image);
    int64_t bytes = 0;
    for (const Plane& plane : planes) bytes += 2 * static_cast<int64_t>(plane.samples.size());
    test.config.set_budget(static_cast<uint32_t>(std::max<int64_t>(300, static_cast<int64_t>(bytes / ratio))));
    test.label = describe(test) + " threshold=" + std::to_string(threshold);
    EncodedFrame encoded;
    try {
      encoded = encode_frame(planes, test.config, threshold);
    } catch (const std::exception& error) {
      check(false, test.label + ": model threw: " + error.what());
      return;
    }
    ++budget_cases;
    if (encoded.status == FrameStatus::kBudget) {
      check(kUnitsPerByte * (static_cast<int64_t>(test.config.budget()) - encoded.fixed_bytes) -
                    encoded.rate.empty_units < 0,
            test.label + ": BUDGET with a positive allotment");
      return;
    }
    if (encoded.status != FrameStatus::kOk) {
      check(false, test.label + ": status " + encoded.reason);
      return;
    }
    if (encoded.rate.trimmed) ++trimmed;
    check_invariants(test, encoded);
    std::vector<Plane> decoded_planes;
    std::string error;
    const bool read = ffmpeg_decode(encoded.codestream, image, scratch, &decoded_planes, &error);
    if (!read && excused(test.config)) return;
    check(read, test.label + ": ffmpeg: " + error);
    ++decoded;
  }
};

// A large cut-bin group of an early block is skipped and the visit goes on: a later block's
// small group still fits, while the small group after a skipped one in its own block does
// not enter, because the block's kept count must stay a prefix.
void rate_skip_case() {
  // every group at the same slope bin: length l and gain 640 l or 639 l, l a power of two
  auto pass = [](uint32_t length, int64_t per_byte) { return RatePass{length, per_byte * length, 0}; };
  std::vector<RateBlock> blocks(4);
  blocks[0].passes = {pass(1024, 640)};
  blocks[1].passes = {pass(64, 640)};
  blocks[2].passes = {pass(1024, 640), pass(64, 639)};
  blocks[3].passes = {pass(64, 640)};
  for (RateBlock& block : blocks) block.tree_levels = 1;
  blocks[0].first_of_precinct = true;

  const int layers = 1;
  std::vector<std::vector<RateGroup>> groups;
  int64_t empty = 0;
  for (size_t b = 0; b < blocks.size(); ++b) {
    groups.push_back(hull_groups(blocks[b], layers, static_cast<int64_t>(b)));
    empty += empty_block_units(blocks[b], layers);
  }
  bool one_bin = groups[2].size() == 2;
  const int bin = slope_bin(groups[0][0].slope);
  for (const auto& block_groups : groups)
    for (const RateGroup& group : block_groups) one_bin = one_bin && slope_bin(group.slope) == bin;
  check(one_bin, "rate skip case: the groups do not share one slope bin");
  if (!one_bin) return;

  // room for blocks 1 and 3 and block 2's small group, but for none of the large groups
  const int64_t small = groups[1][0].cost + groups[3][0].cost;
  const int64_t target = small + groups[2][1].cost;
  const int64_t budget = (target + empty + kUnitsPerByte - 1) / kUnitsPerByte;
  const RateResult result = allot_frame(blocks, budget, 0, layers);
  check(result.allotment >= target && result.allotment < groups[0][0].cost && result.allotment < groups[2][0].cost,
        "rate skip case: allotment " + std::to_string(result.allotment) + " does not separate the groups");
  check(result.trimmed && result.kept == std::vector<int>({0, 1, 0, 1}),
        "rate skip case: kept " + std::to_string(result.kept[0]) + " " + std::to_string(result.kept[1]) + " " +
            std::to_string(result.kept[2]) + " " + std::to_string(result.kept[3]) + ", expected 0 1 0 1");
  check(result.first_used == small, "rate skip case: U1 " + std::to_string(result.first_used) + ", expected " +
                                         std::to_string(small));
  std::vector<RateGroup> all;
  for (const auto& block_groups : groups) all.insert(all.end(), block_groups.begin(), block_groups.end());
  check(check_visit(all, {1, 1, 2, 1}, result, "rate skip case"), "rate skip case: the visit did not go on");
}

// The example of a trimmed frame in the specification: two blocks of one layer whose groups
// are placed in bins 900 to 550 and an allotment of 255 units. Block 0 is stopped in the cut bin
// and stays out of the second histogram, and block 1's last group, the second cut bin, fits once
// block 0's refund is in.
void rate_example_case() {
  const int layers = 1;
  std::vector<RateBlock> blocks(2);
  for (RateBlock& block : blocks) {
    block.zero_planes = 2;
    block.tree_levels = 1;
  }
  for (uint32_t length : {5, 6, 3, 40}) blocks[0].passes.push_back(RatePass{length, 1, 0});
  for (uint32_t length : {4, 9, 3}) blocks[1].passes.push_back(RatePass{length, 1, 0});

  // block, first pass, end pass, bin, cost in the table, X at the group end
  const int64_t table[6][6] = {{0, 0, 2, 900, 98, 89}, {0, 2, 3, 700, 29, 115}, {0, 3, 4, 600, 286, 413},
                               {1, 0, 1, 900, 38, 36}, {1, 1, 2, 650, 68, 106}, {1, 2, 3, 550, 27, 133}};
  RateResult result;
  result.allotment = 255;
  for (const auto& row : table) {
    const RateBlock& block = blocks[static_cast<size_t>(row[0])];
    const std::vector<int64_t> header = pass_header_units(block, layers);
    RateGroup group;
    group.block = row[0];
    group.first_pass = static_cast<int>(row[1]);
    group.end_pass = static_cast<int>(row[2]);
    group.slope = static_cast<int>(row[3]) * 32 + kLowestSlope;
    for (int k = group.first_pass; k < group.end_pass; ++k)
      group.cost += kUnitsPerByte * block.passes[static_cast<size_t>(k)].length + header[static_cast<size_t>(k)];
    const int64_t exact = exact_block_units(block, group.end_pass, layers);
    check(group.cost == row[4] && exact == row[5], "rate example: block " + std::to_string(row[0]) + " group at pass " +
                                                      std::to_string(row[1]) + " costs " + std::to_string(group.cost) +
                                                      " with X " + std::to_string(exact) + ", expected " +
                                                      std::to_string(row[4]) + " and " + std::to_string(row[5]));
    result.groups.push_back(group);
    result.full_cost += group.cost;
  }
  check(result.full_cost == 546, "rate example: C is " + std::to_string(result.full_cost) + ", expected 546");

  fill_frame(blocks, layers, result);
  check(result.trimmed && result.cut_bin == 600 && result.first_used == 233 &&
            result.kept_first == std::vector<int>({3, 2}),
        "rate example: cut bin " + std::to_string(result.cut_bin) + ", U1 " + std::to_string(result.first_used) +
            ", K1 " + std::to_string(result.kept_first.at(0)) + " " + std::to_string(result.kept_first.at(1)) +
            ", expected 600, 233, 3 2");
  check(result.second_cut && result.second_cut_bin == 550 && result.kept == std::vector<int>({3, 3}) &&
            result.used == 248,
        "rate example: second cut bin " + std::to_string(result.second_cut_bin) + ", kept " +
            std::to_string(result.kept.at(0)) + " " + std::to_string(result.kept.at(1)) + ", U " +
            std::to_string(result.used) + ", expected 550, 3 3, 248");

  // block 0's last group charges 298 units, 12 more than its cost, as its 40-byte pass takes
  // Lblock from 3 to 6
  check(exact_block_units(blocks[0], 4, layers) - exact_block_units(blocks[0], 3, layers) == 298,
        "rate example: block 0's last group does not charge 298 units");
}

// Pass selection of a block whose middle plane has d[p] below 1: a layer takes the planes
// down to the lowest one that reaches its threshold, across the plane of lowest slope
void selection_case() {
  // one magnitude of 12 among three zeros: plane 3 becomes significant, plane 2 refines with
  // bit set and f = 0 (d = -16), planes 1 and 0 refine with bit clear (d = 48)
  const std::vector<uint32_t> magnitudes = {12, 0, 0, 0};
  RdestBlock block;
  block.band = kBandHL;
  block.resolution = 1;
  block.width = 2;
  block.height = 2;
  block.num_planes = rdest_num_planes(magnitudes);
  block.stats = rdest_statistics(magnitudes);
  const int64_t d[4] = {48, 48, -16, 144};
  const uint64_t bits[4] = {28, 28, 28, 68};
  bool statistics = block.num_planes == 4;
  for (size_t p = 0; p < 4; ++p) statistics = statistics && block.stats.d[p] == d[p] && block.stats.bits[p] == bits[p];
  check(statistics, "selection case: plane statistics of the 2x2 block");
  if (!statistics) return;

  RdestFrame frame;
  frame.irreversible = true;
  frame.layers = 1;
  for (const int64_t weight : {int64_t{0}, int64_t{300}, int64_t{-700}}) {
    int64_t slope[4];
    for (int p = 0; p < 4; ++p) {
      const int64_t gain = log2_domain(static_cast<uint64_t>(std::max<int64_t>(d[p], 1)));
      slope[p] = d[p] < 1 ? kRdestLowestSlope : gain - log2_domain(bits[p]) + 512 * p + weight;
    }
    for (const int16_t threshold : {2000, 1814, 1000, 711, 500, 199, 0, -32768}) {
      unsigned expected = 0;
      for (int p = 3; p >= 0; --p)
        if (slope[p] >= threshold) expected = 4 - static_cast<unsigned>(p);
      const RdestDecision decision = rdest_decide(frame, threshold, block, weight);
      const unsigned passes = expected == 0 ? 0 : 3 * expected - 2;
      check(decision.layer_planes[0] == expected && decision.layer_passes[0] == passes &&
                decision.layer_passes[3] == passes && decision.coded_planes == std::min(expected + 1, 4u),
            "selection case: W " + std::to_string(weight) + " threshold " + std::to_string(threshold) + ": " +
                std::to_string(decision.layer_planes[0]) + " planes, expected " + std::to_string(expected));
    }
  }

  // two layers at W = 0 (slopes 1814, -32768, 711, 199 from the top): layer 0 at 500 + 16 * 40
  // takes the top plane only, the last layer at 500 reaches plane 1 across plane 2
  frame.layers = 2;
  frame.layer_offset = 40;
  const RdestDecision decision = rdest_decide(frame, 500, block, 0);
  check(decision.layer_passes[0] == 1 && decision.layer_passes[1] == 7 && decision.layer_passes[3] == 7 &&
            decision.coded_planes == 4,
        "selection case: two layers give " + std::to_string(decision.layer_passes[0]) + " and " +
            std::to_string(decision.layer_passes[1]) + " passes, expected 1 and 7");
}

// Threshold adaptation: each update is L(C) - L(B + B / 2), frame n's update reaches frame
// n + 2, the sum saturates at 16 bits signed, and a load drops the updates of earlier frames
void adaptation_case() {
  struct Update {
    uint32_t coded;
    uint32_t budget;
    int64_t expected;
  };
  // L(1536) = 2560 + round(256 log2 (3 / 2)) = 2710, and doubling C adds exactly 256
  const Update updates[] = {
      {1024, 1024, -150}, {3072, 1024, 256}, {1536, 1024, 0}, {1, 1024, -2710}, {4000000000u, 1, 8162},
  };
  for (const Update& update : updates) {
    const int64_t got = rdest_update(update.coded, update.budget);
    check(got == update.expected && got == log2_domain(update.coded) -
                                               log2_domain(uint64_t{update.budget} + update.budget / 2),
          "update for C " + std::to_string(update.coded) + " B " + std::to_string(update.budget) + ": " +
              std::to_string(got) + ", expected " + std::to_string(update.expected));
  }

  RdestThresholds thresholds(1);
  const uint32_t budget = 1024;
  const uint32_t coded[] = {4096, 4096, 4096, 512, 1536, 1024};
  int64_t value = 0;
  for (uint32_t n = 0; n < 6; ++n) {
    RdestFrame frame;
    frame.budget = budget;
    frame.sequence = n;
    thresholds.start(0, frame);
  }
  for (uint32_t n = 0; n < 6; ++n) {
    int16_t threshold = 0;
    check(thresholds.frame_threshold(0, n, threshold) && threshold == rdest_saturate(value),
          "adaptation: frame " + std::to_string(n) + " threshold " + std::to_string(threshold) + ", expected " +
              std::to_string(value));
    if (n >= 1) {
      // the update of frame n - 1 is known only now, and frame n + 1 is the first to use it
      check(n + 1 >= 6 || !thresholds.frame_threshold(0, n + 1, threshold),
            "adaptation: frame " + std::to_string(n + 1) + " has a threshold before frame " +
                std::to_string(n - 1) + " is decided");
      thresholds.feedback(0, n - 1, 0, coded[n - 1]);
      value = rdest_saturate(value + rdest_update(coded[n - 1], budget));
    }
  }
  check(thresholds.value(0) == rdest_saturate(value), "adaptation: CH_THRESHOLD after five updates");
  check(rdest_saturate(40000) == 32767 && rdest_saturate(-40000) == -32768, "adaptation: saturation");

  RdestThresholds loaded(1);
  for (uint32_t n = 0; n < 4; ++n) {
    RdestFrame frame;
    frame.budget = budget;
    frame.sequence = n;
    frame.load = n == 2;
    frame.load_value = -1000;
    loaded.start(0, frame);
  }
  loaded.feedback(0, 0, 0, 4096);
  loaded.feedback(0, 1, 0, 4096);
  int16_t threshold = 0;
  check(loaded.frame_threshold(0, 2, threshold) && threshold == -1000, "adaptation: the loading frame");
  check(loaded.frame_threshold(0, 3, threshold) && threshold == -1000,
        "adaptation: updates of frames before the load reach the frame after it");
}

// The block path's tile limits: the largest tile with the default precincts is within both,
// small precincts reach the block limit, and narrow blocks reach the column limit
void tile_limit_case() {
  // at origin 33 every subband of every level straddles a block boundary at both ends
  EncoderConfig largest;
  largest.set_format(1, 8, 0, 5, true);
  largest.set_image_offset(33, 33);
  largest.set_frame(1024, 2048);
  largest.set_tile(1024, 2048);
  largest.set_tile_offset(33, 33);
  const TileBlocks count = tile_blocks(largest, 0);
  check(count.blocks == 7038 && count.columns == 330 && check_config(largest).empty(),
        "tile limits: 1024 x 2048 4:4:4 at 33 with 32 x 32 blocks has " + std::to_string(count.blocks) +
            " blocks and " + std::to_string(count.columns) + " columns, expected 7038 and 330, accepted");
  EncoderConfig aligned = largest;
  aligned.set_image_offset(0, 0);
  aligned.set_tile_offset(0, 0);
  const TileBlocks aligned_count = tile_blocks(aligned, 0);
  check(aligned_count.blocks == 6144 && aligned_count.columns == 282,
        "tile limits: the same tile at 0 has " + std::to_string(aligned_count.blocks) + " blocks and " +
            std::to_string(aligned_count.columns) + " columns, expected 6144 and 282");

  EncoderConfig small = largest;
  small.at(FJ_CFG_PRECINCT0) = 0x55555555u;
  small.at(FJ_CFG_PRECINCT1) = 0x5555u;
  check(check_config(small) == "more than 8192 code-blocks in a tile",
        "tile limits: 32 x 32 precincts give " + check_config(small));

  EncoderConfig narrow;
  narrow.set_format(0, 8, 0, 1, false);
  narrow.set_frame(1024, 16);
  narrow.set_tile(1024, 16);
  narrow.at(FJ_CFG_PRECINCT0) = 0xffff22ffu;
  const TileBlocks narrow_count = tile_blocks(narrow, 0);
  check(narrow_count.columns == 776 && narrow_count.blocks == 3080 &&
            check_config(narrow) == "more than 330 block columns in a tile",
        "tile limits: 2 x 2 blocks at resolution 1 of a 1024-wide tile give " + std::to_string(narrow_count.columns) +
            " columns and " + std::to_string(narrow_count.blocks) + " blocks, " + check_config(narrow));
}

// OUT_RING_SIZE below 32 once bits 3:0 are dropped is refused, and no size is checked unless given
void output_ring_case() {
  EncoderConfig config;
  config.set_format(0, 8, 0, 1, false);
  config.set_frame(16, 8);
  config.set_tile(16, 8);
  check(check_config(config).empty(), "output ring: a frame with no ring size given is refused");
  for (uint32_t size : {0u, 15u, 16u, 31u, 32u, 47u, 0x100000u}) {
    config.out_ring_size = size;
    const bool refused = check_config(config) == "output ring below 32 bytes";
    check(refused == (size < 32), "output ring: size " + std::to_string(size) + " gives '" + check_config(config) + "'");
  }
}

// allot_frame on random blocks: every block keeps a whole number of groups, the cut-bin fill's
// groups cost exactly U1, the second fill only extends it, and the kept units are the exact
// cost of what every block keeps, never more than the allotment
void rate_probe(std::mt19937_64& rng, int frames) {
  int went_on = 0;
  int extended = 0;
  int lblock_raised = 0;
  auto draw = [&](int64_t low, int64_t high) { return std::uniform_int_distribution<int64_t>(low, high)(rng); };
  std::mt19937_64 layer_rng = rng;
  layer_rng.discard(1000003);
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
      // layer counts from a generator of their own, so the cases after the probe draw as before
      int selected = 0;
      for (int& count : block.layer_passes) {
        selected = std::min(static_cast<int>(block.passes.size()), selected + static_cast<int>(layer_rng() % 5));
        count = selected;
      }
    }
    const int layers = static_cast<int>(draw(1, 4));
    int64_t full = 0;
    for (size_t b = 0; b < blocks.size(); ++b)
      for (const RateGroup& group : hull_groups(blocks[b], layers, static_cast<int64_t>(b))) full += group.cost;
    const int64_t budget = draw(0, full / kUnitsPerByte + 200);
    const RateResult result = allot_frame(blocks, budget, 0, layers);
    if (result.budget_failed) continue;

    int64_t first_units = 0;
    int64_t exact_units = 0;
    bool boundaries = true;
    bool prefixes = true;
    bool extends = false;
    bool raises = false;
    bool closed_ok = true;
    std::vector<RateGroup> groups;
    std::vector<int> pass_counts;
    for (size_t b = 0; b < blocks.size(); ++b) {
      const int kept = result.kept[b];
      const int first = result.trimmed ? result.kept_first[b] : kept;
      bool boundary = kept == 0;
      for (const RateGroup& group : hull_groups(blocks[b], layers, static_cast<int64_t>(b))) {
        if (group.end_pass <= first) first_units += group.cost;
        boundary = boundary || group.end_pass == kept;
        groups.push_back(group);
      }
      boundaries = boundaries && boundary;
      prefixes = prefixes && first <= kept;

      // a block stopped on a skipped cut-bin group keeps K1 (design review row 15)
      if (result.trimmed)
        for (const RateGroup& group : hull_groups(blocks[b], layers, static_cast<int64_t>(b)))
          if (group.first_pass == first && slope_bin(group.slope) >= result.cut_bin) closed_ok = closed_ok && kept == first;
      exact_units += exact_block_units(blocks[b], kept, layers);
      pass_counts.push_back(static_cast<int>(blocks[b].passes.size()));

      // a pass the second fill adds that needs more length bits than every pass before it
      int bits = 3;
      for (int k = 0; k < kept; ++k) {
        const int needed = length_bits(blocks[b].passes[static_cast<size_t>(k)].length);
        raises = raises || (k >= first && needed > bits);
        bits = std::max(bits, needed);
      }
      extends = extends || kept > first;
    }
    const std::string where = "rate probe frame " + std::to_string(f) + " budget " + std::to_string(budget);
    check(boundaries, where + ": a block keeps part of a group");
    if (!result.trimmed) {
      check(first_units == result.used, where + ": untrimmed, kept groups cost " + std::to_string(first_units) +
                                            " units, counted " + std::to_string(result.used));
      continue;
    }
    check(first_units == result.first_used, where + ": the cut-bin fill's groups cost " + std::to_string(first_units) +
                                                " units, counted " + std::to_string(result.first_used));
    check(prefixes, where + ": the second fill takes passes away");
    check(closed_ok, where + ": a block stopped in the cut bin takes groups after its skipped one");
    check(exact_units == result.used, where + ": kept passes cost exactly " + std::to_string(exact_units) +
                                          " units, counted " + std::to_string(result.used));
    check(result.used <= result.allotment, where + ": kept passes cost " + std::to_string(result.used) +
                                               " units over the allotment " + std::to_string(result.allotment));
    went_on += check_visit(groups, pass_counts, result, where);
    extended += extends;
    lblock_raised += raises;
  }
  std::printf("rate probe: %d frames, %d where the visit kept a group after a skipped one, %d where the second fill "
              "added passes, %d where it raised Lblock\n",
              frames, went_on, extended, lblock_raised);
  check(went_on > 0, "rate probe: no frame kept a cut-bin group after a skipped one");
  check(extended > 0 && lblock_raised > 0, "rate probe: the second fill never added passes or never raised Lblock");
}

struct FrameInfo {
  std::string name;
  int64_t width;
  int64_t height;
  int components;
  bool chroma422;
  unsigned bits;
};

bool within_tile_limits(const EncoderConfig& config) {
  const ImageGeometry image = config_geometry(config);
  for (int64_t t = 0; t < image.tile_count(); ++t) {
    const TileBlocks count = tile_blocks(config, t);
    if (count.blocks > kTileBlockLimit || count.columns > kTileColumnLimit) return false;
  }
  return true;
}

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
    config.set_tile_parts(draw(0, 1) != 0);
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

      // larger precincts until every tile is within the block path's limits
      while (!within_tile_limits(config)) {
        for (uint32_t offset : {FJ_CFG_PRECINCT0, FJ_CFG_PRECINCT1}) {
          uint32_t& word = config.at(offset);
          for (unsigned nibble = 0; nibble < 8; ++nibble)
            if (((word >> (4 * nibble)) & 0xf) < 15) word += 1u << (4 * nibble);
        }
      }
    }
  }
  return test;
}

// The same case on the 9/7 path: ICT or none for 4:4:4, random guard bits, layer offsets and steps
void make_irreversible(Case& test, int coarseness, std::mt19937_64& rng) {
  auto draw = [&](int64_t low, int64_t high) { return std::uniform_int_distribution<int64_t>(low, high)(rng); };
  EncoderConfig& config = test.config;
  const unsigned mct = config.format() == 1 && draw(0, 2) != 0 ? 2 : 0;
  config.set_format(config.format(), config.depth(), mct, config.levels(), config.block32() != 0);
  config.at(FJ_CFG_QUANT) = static_cast<uint32_t>(draw(1, 3));
  config.at(FJ_CFG_LAYER_OFFSET) = static_cast<uint32_t>(draw(0, 0xffffffff)) & 0x3f3f3f3fu;
  set_irreversible_steps(config, coarseness, rng);
}

// Every case of one seed; +frames= and +peak= name other frame folders
void run_cases(unsigned long seed, int argc, char** argv) {
  std::string folder = "dv/tests/cases/frames";
  std::string peak_folder = "dv/tests/cases/peak";
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], "+frames=", 8) == 0) folder = argv[i] + 8;
    if (std::strncmp(argv[i], "+peak=", 6) == 0) peak_folder = argv[i] + 6;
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

    // 4:2:2 whose last tile column is one sample wide at an odd column, so that its chroma
    // tile-components are empty, in CPRL with tile-parts
    {
      Case test;
      test.frame = "checker_128x96_yuv422_10";
      test.config.set_format(2, 10, 0, 2, false);
      test.config.set_image_offset(10, 0);
      test.config.set_frame(128, 96);
      test.config.set_tile(64, 96);
      test.config.set_tile_offset(9, 0);
      test.config.set_order(4, 2);
      test.config.set_tile_parts(true);
      test.config.set_budget(0xffffffffu);
      check(ffmpeg_limit(test.config) != nullptr, "the 4:2:2 case has no empty tile-component");
      runner.lossless(test);
    }

    // Pass selection, threshold adaptation and rate control alone, directed and on random blocks
    selection_case();
    adaptation_case();
    tile_limit_case();
    output_ring_case();
    rate_skip_case();
    rate_example_case();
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

    // 9/7, every pass sent: a third of the frames by seed, whole-frame tile, 0 to 5 levels
    for (size_t i = 0; i < infos.size(); ++i) {
      if (i % 3 != (seed + 1) % 3) continue;
      const FrameInfo& info = infos[i];
      Case test;
      test.frame = info.name;
      const unsigned format = info.components == 1 ? 0 : (info.chroma422 ? 2 : 1);
      test.config.set_format(format, info.bits, 0, static_cast<unsigned>(5 - i % 6), i % 4 == 1);
      test.config.set_frame(static_cast<unsigned>(info.width), static_cast<unsigned>(info.height));
      test.config.set_tile(static_cast<unsigned>(std::min<int64_t>(info.width, 1024)),
                           static_cast<unsigned>(info.height));
      test.config.set_budget(0xffffffffu);
      make_irreversible(test, static_cast<int>(i % 4) - 1, rng);
      runner.lossy(test);
    }

    // 9/7 on random geometry, orders, layers, precincts and tile-parts
    for (int i = 0; i < 6; ++i) {
      const FrameInfo& info = infos[std::uniform_int_distribution<size_t>(0, infos.size() - 1)(rng)];
      if (info.width * info.height > 60000) continue;
      Case test = random_case(rng, info, true);
      make_irreversible(test, i % 3, rng);
      runner.lossy(test);
    }

    // 9/7 under budgets from 4:1 to 30:1, at thresholds around zero
    for (int i = 0; i < 8; ++i) {
      const FrameInfo& info = infos[std::uniform_int_distribution<size_t>(0, infos.size() - 1)(rng)];
      if (info.width * info.height > 60000) continue;
      Case test = random_case(rng, info, i % 2 == 0);
      make_irreversible(test, i % 3 - 1, rng);
      const int16_t threshold = static_cast<int16_t>(std::uniform_int_distribution<int>(-3000, 1500)(rng));
      runner.lossy_trimmed(test, threshold, std::uniform_real_distribution<double>(4.0, 30.0)(rng));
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
  std::printf("encoder_selftest: %d ffmpeg decodes, %d budget cases (%d trimmed), %.1f s\n", runner.decoded,
              runner.budget_cases, runner.trimmed, seconds);
  std::printf("9/7 frames against the model's reconstruction: %d, largest PSNR gap %.3f dB\n", runner.lossy_compared,
              runner.worst_gap);
  std::printf("frames whose cut-bin visit kept a group after a skipped one: %d\n", frames_went_on);
  for (const auto& [reason, count] : runner.unchecked)
    std::printf("frames left to the model's parser at ffmpeg's limit of %s: %d\n", reason.c_str(), count);
  if (runner.lossy_compared == 0) check(false, "no 9/7 frame was compared");
  if (runner.decoded == 0) check(false, "no frame was decoded");
}

}  // namespace

int main(int argc, char** argv) {
  return selftest::run("encoder_selftest", argc, argv,
                       [argc, argv](unsigned long seed) { run_cases(seed, argc, argv); });
}
