// Reconstruction of irreversible frames
//
// Dequantization follows the standard's reconstruction with r = 1/2: a significant
// coefficient becomes (|q| + 2^(p - 1)) times the step, where p is the lowest plane decoded
// for that coefficient (its last refinement, or the plane where it became significant).
// ffmpeg's decoder does the same: it sets 3 << (p - 1) in half units at significance, moves
// by half of the plane below at each refinement and halves the step, so a coefficient
// decoded down to plane 0 comes back as |q| + 1/2. Any other r would differ from ffmpeg by a
// fixed bias on every coefficient and the PSNR comparison would measure that bias.
#include "fj_model_decode.h"

#include <algorithm>
#include <cmath>
#include <limits>
#include <stdexcept>

#include "fj_model_t1dec.h"
#include "fj_model_t2.h"

namespace fj::model {

namespace {

constexpr double kAlpha = -1.586134342059924;
constexpr double kBeta = -0.052980118572961;
constexpr double kGamma = 0.882911075530934;
constexpr double kDelta = 0.443506852043971;
constexpr double kScale = 1.230174104914001;

uint16_t step_field(const EncoderConfig& config, int subband) {
  const uint32_t word = config.at(FJ_CFG_QSTEP0 + 4 * static_cast<uint32_t>(subband / 2));
  return static_cast<uint16_t>(subband % 2 ? word >> 16 : word & 0xffff);
}

int band_gain(Band band) { return band == Band::LL ? 0 : band == Band::HH ? 2 : 1; }

// Whole-sample symmetric extension of an index into [0, count)
int64_t reflect(int64_t index, int64_t count) {
  const int64_t period = 2 * (count - 1);
  int64_t k = index % period;
  if (k < 0) k += period;
  return k >= count ? period - k : k;
}

// One lifting step: samples at coordinates of this parity take c times their two neighbours
void lift(double* values, int64_t count, int64_t stride, int64_t start, int parity, double c) {
  for (int64_t n = 0; n < count; ++n) {
    if (((start + n) & 1) != parity) continue;
    const double left = values[reflect(n - 1, count) * stride];
    const double right = values[reflect(n + 1, count) * stride];
    values[n * stride] += c * (left + right);
  }
}

}  // namespace

std::vector<Plane> frame_planes(const Frame& frame, const EncoderConfig& config) {
  const ImageGeometry image = config_geometry(config);
  std::vector<Plane> planes;
  for (size_t c = 0; c < image.components.size(); ++c) {
    const Rect area = image.component_area(static_cast<int>(c));
    const Plane& source = frame.planes.at(c);
    Plane plane;
    plane.width = area.width();
    plane.height = area.height();
    plane.bits = source.bits;
    for (int64_t y = 0; y < plane.height; ++y)
      for (int64_t x = 0; x < plane.width; ++x)
        plane.samples.push_back(source.samples[static_cast<size_t>(y * source.width + x)]);
    planes.push_back(std::move(plane));
  }
  return planes;
}

double psnr(const std::vector<Plane>& reference, const std::vector<Plane>& test) {
  double squared = 0;
  double count = 0;
  double peak = 0;
  for (size_t c = 0; c < reference.size() && c < test.size(); ++c) {
    const std::vector<uint16_t>& a = reference[c].samples;
    const std::vector<uint16_t>& b = test[c].samples;
    for (size_t i = 0; i < a.size() && i < b.size(); ++i) {
      const double difference = static_cast<double>(a[i]) - static_cast<double>(b[i]);
      squared += difference * difference;
    }
    count += static_cast<double>(a.size());
    peak = std::max(peak, std::ldexp(1.0, reference[c].bits) - 1);
  }
  if (squared == 0 || count == 0) return std::numeric_limits<double>::infinity();
  return 10 * std::log10(peak * peak / (squared / count));
}

double subband_step(const EncoderConfig& config, int subband, int bits) {
  const uint16_t field_value = step_field(config, subband);
  const int exponent = field_value >> 11;
  const int mantissa = field_value & 0x7ff;
  const Band band = subband == 0 ? Band::LL : static_cast<Band>((subband - 1) % 3 + 1);
  return std::ldexp(1.0 + mantissa / 2048.0, bits + band_gain(band) - exponent);
}

int subband_max_planes(const EncoderConfig& config, int subband) {
  return static_cast<int>(config.guard()) + (step_field(config, subband) >> 11) - 1;
}

void synthesis_97_1d(double* values, int64_t count, int64_t stride, int64_t start) {
  if (count <= 0) return;
  if (count == 1) {
    if (start & 1) values[0] /= 2;
    return;
  }
  for (int64_t n = 0; n < count; ++n) values[n * stride] *= ((start + n) & 1) ? 1 / kScale : kScale;
  lift(values, count, stride, start, 0, -kDelta);
  lift(values, count, stride, start, 1, -kGamma);
  lift(values, count, stride, start, 0, -kBeta);
  lift(values, count, stride, start, 1, -kAlpha);
}

std::vector<double> synthesis_97(const Rect& tile_component, int levels, const std::vector<RealBand>& bands) {
  if (bands.size() != static_cast<size_t>(1 + 3 * levels)) throw std::invalid_argument("synthesis: band count");
  std::vector<double> current = bands[0].values;
  for (int r = 1; r <= levels; ++r) {
    const Rect area = resolution_rect(tile_component, levels, r);
    const Rect low = resolution_rect(tile_component, levels, r - 1);
    const int64_t width = area.width();
    const int64_t height = area.height();
    std::vector<double> next(static_cast<size_t>(width * height), 0.0);

    // 2D_INTERLEAVE
    for (int64_t v = area.y0; v < area.y1; ++v) {
      for (int64_t u = area.x0; u < area.x1; ++u) {
        const int odd_x = static_cast<int>(u & 1);
        const int odd_y = static_cast<int>(v & 1);
        double value = 0;
        if (!odd_x && !odd_y) {
          value = current[static_cast<size_t>((v / 2 - low.y0) * low.width() + (u / 2 - low.x0))];
        } else {
          const Band band = odd_x && !odd_y ? Band::HL : !odd_x && odd_y ? Band::LH : Band::HH;
          const RealBand& source = bands[subband_index(r, band)];
          const int64_t x = (u - odd_x) / 2;
          const int64_t y = (v - odd_y) / 2;
          value = source.values[static_cast<size_t>((y - source.area.y0) * source.area.width() + (x - source.area.x0))];
        }
        next[static_cast<size_t>((v - area.y0) * width + (u - area.x0))] = value;
      }
    }

    // HOR_SR, then VER_SR
    for (int64_t y = 0; y < height; ++y) synthesis_97_1d(&next[static_cast<size_t>(y * width)], width, 1, area.x0);
    for (int64_t x = 0; x < width; ++x) synthesis_97_1d(&next[static_cast<size_t>(x)], height, width, area.y0);
    current = std::move(next);
  }
  return current;
}

bool parse_codestream(const std::vector<uint8_t>& codestream, const EncoderConfig& config,
                      std::vector<ReceivedTile>* tiles, std::string* error) {
  const ImageGeometry image = config_geometry(config);
  CodingParams coding;
  coding.levels = static_cast<int>(config.levels());
  coding.block_log2 = config.block32() ? 5 : 6;
  PrecinctExponents exponents{};
  for (int r = 0; r < 6; ++r) exponents[static_cast<size_t>(r)] = config.precinct(r);
  const int64_t tile_count = image.tile_count();

  // main header up to the first SOT
  size_t at = 2;
  if (codestream.size() < 4 || codestream[0] != 0xff || codestream[1] != 0x4f) {
    *error = "no SOC";
    return false;
  }
  while (at + 4 <= codestream.size() && !(codestream[at] == 0xff && codestream[at + 1] == 0x90))
    at += 2 + static_cast<size_t>(codestream[at + 2] << 8 | codestream[at + 3]);

  // tile-parts, joined by tile
  std::vector<std::vector<uint8_t>> packets(static_cast<size_t>(tile_count));
  while (at + 2 <= codestream.size() && codestream[at] == 0xff && codestream[at + 1] == 0x90) {
    if (at + 14 > codestream.size()) {
      *error = "SOT past the end";
      return false;
    }
    const int64_t tile = codestream[at + 4] << 8 | codestream[at + 5];
    const size_t length = static_cast<size_t>(codestream[at + 6]) << 24 | codestream[at + 7] << 16 |
                          codestream[at + 8] << 8 | codestream[at + 9];
    if (tile >= tile_count || length < 14 || at + length > codestream.size()) {
      *error = "tile-part " + std::to_string(tile) + " of " + std::to_string(length) + " bytes does not fit";
      return false;
    }
    std::vector<uint8_t>& joined = packets[static_cast<size_t>(tile)];
    joined.insert(joined.end(), codestream.begin() + static_cast<std::ptrdiff_t>(at + 14),
                  codestream.begin() + static_cast<std::ptrdiff_t>(at + length));
    at += length;
  }
  if (at + 2 != codestream.size() || codestream[at] != 0xff || codestream[at + 1] != 0xd9) {
    *error = "EOC not where the tile-parts end";
    return false;
  }

  tiles->assign(static_cast<size_t>(tile_count), ReceivedTile{});
  for (int64_t t = 0; t < tile_count; ++t) {
    const TileGeometry geometry = tile_geometry(image, coding, t);
    const TileLayout layout = tile_layout(image, geometry, coding.block_log2, exponents);
    std::vector<ParsedBlock> parsed;
    const std::vector<uint8_t>& data = packets[static_cast<size_t>(t)];
    if (!decode_tile_packets(layout, data.data(), data.size(), static_cast<int>(config.layers()),
                             static_cast<Progression>(config.order()), &parsed, error)) {
      *error = "tile " + std::to_string(t) + ": " + *error;
      return false;
    }
    ReceivedTile& received = (*tiles)[static_cast<size_t>(t)];
    for (size_t b = 0; b < layout.blocks.size(); ++b) {
      const LayoutBlock& block = layout.blocks[b];
      ReceivedBlock out;
      if (!parsed[b].passes.empty()) {
        const int subband = static_cast<int>(subband_index(block.resolution, block.band));
        out.planes = subband_max_planes(config, subband) - parsed[b].zero_planes;
        out.passes = parsed[b].passes;
      }
      received.blocks.push_back(std::move(out));
    }
  }
  return true;
}

std::vector<Plane> reconstruct_frame(const EncoderConfig& config, const std::vector<ReceivedTile>& tiles) {
  if (config.filter() != 1) throw std::invalid_argument("reconstruct_frame: irreversible frames only");
  const ImageGeometry image = config_geometry(config);
  CodingParams coding;
  coding.levels = static_cast<int>(config.levels());
  coding.block_log2 = config.block32() ? 5 : 6;
  PrecinctExponents exponents{};
  for (int r = 0; r < 6; ++r) exponents[static_cast<size_t>(r)] = config.precinct(r);
  const size_t components = image.components.size();
  const int bits = image.components[0].bits;

  // component values before the colour transform and the level shift
  std::vector<std::vector<double>> values(components);
  std::vector<Rect> areas(components);
  for (size_t c = 0; c < components; ++c) {
    areas[c] = image.component_area(static_cast<int>(c));
    values[c].assign(static_cast<size_t>(areas[c].area()), 0.0);
  }

  for (int64_t t = 0; t < image.tile_count(); ++t) {
    const TileGeometry geometry = tile_geometry(image, coding, t);
    const TileLayout layout = tile_layout(image, geometry, coding.block_log2, exponents);
    const ReceivedTile& received = tiles.at(static_cast<size_t>(t));
    if (received.blocks.size() != layout.blocks.size()) throw std::invalid_argument("reconstruct_frame: block count");

    for (size_t c = 0; c < components; ++c) {
      const TileComponent& tile_component = geometry.components[c];
      if (tile_component.area.empty()) continue;
      std::vector<RealBand> bands;
      for (const Subband& subband : tile_component.subbands)
        bands.push_back(RealBand{subband.area, std::vector<double>(static_cast<size_t>(subband.area.area()), 0.0)});

      // dequantized blocks
      for (size_t b = 0; b < layout.blocks.size(); ++b) {
        const LayoutBlock& block = layout.blocks[b];
        const ReceivedBlock& input = received.blocks[b];
        if (static_cast<size_t>(block.component) != c || input.passes.empty()) continue;
        const int index = static_cast<int>(subband_index(block.resolution, block.band));
        const double step = subband_step(config, index, bits);
        const int width = static_cast<int>(block.area.width());
        const int height = static_cast<int>(block.area.height());
        fj_model::BlockDecoder decoder(width, height, static_cast<fj_model::Orientation>(static_cast<int>(block.band)),
                                       input.planes);
        for (size_t k = 0; k < input.passes.size(); ++k) {
          fj_model::CodedPass pass;
          pass.index = static_cast<int>(k);
          pass.plane = k == 0 ? input.planes - 1 : input.planes - 1 - static_cast<int>((k + 2) / 3);
          const size_t step = (k + 2) % 3;
          pass.type = step == 0   ? fj_model::kPassSignificance
                      : step == 1 ? fj_model::kPassRefinement
                                  : fj_model::kPassCleanup;
          pass.bytes = input.passes[k];
          pass.length = static_cast<int>(pass.bytes.size());
          decoder.decode_pass(pass);
        }
        const std::vector<int32_t> signs = decoder.coefficients();
        RealBand& band = bands[static_cast<size_t>(index)];
        for (int y = 0; y < height; ++y) {
          for (int x = 0; x < width; ++x) {
            const int i = y * width + x;
            const double magnitude = static_cast<double>(decoder.reconstruction_x64(i)) / 64.0 * step;
            const int64_t bx = block.area.x0 + x - band.area.x0;
            const int64_t by = block.area.y0 + y - band.area.y0;
            band.values[static_cast<size_t>(by * band.area.width() + bx)] = signs[i] < 0 ? -magnitude : magnitude;
          }
        }
      }

      const std::vector<double> samples = synthesis_97(tile_component.area, coding.levels, bands);
      const Rect& area = tile_component.area;
      for (int64_t y = area.y0; y < area.y1; ++y)
        for (int64_t x = area.x0; x < area.x1; ++x)
          values[c][static_cast<size_t>((y - areas[c].y0) * areas[c].width() + (x - areas[c].x0))] =
              samples[static_cast<size_t>((y - area.y0) * area.width() + (x - area.x0))];
    }
  }

  // inverse ICT (Annex G.3)
  if (config.mct() == 2 && components == 3) {
    for (size_t i = 0; i < values[0].size(); ++i) {
      const double luma = values[0][i];
      const double blue = values[1][i];
      const double red = values[2][i];
      values[0][i] = luma + 1.402 * red;
      values[1][i] = luma - 0.34413 * blue - 0.71414 * red;
      values[2][i] = luma + 1.772 * blue;
    }
  }

  // level shift, rounding and clamping
  std::vector<Plane> planes(components);
  const double top = std::ldexp(1.0, bits) - 1;
  const double shift = std::ldexp(1.0, bits - 1);
  for (size_t c = 0; c < components; ++c) {
    Plane& plane = planes[c];
    plane.width = areas[c].width();
    plane.height = areas[c].height();
    plane.bits = bits;
    for (double value : values[c])
      plane.samples.push_back(static_cast<uint16_t>(std::clamp(std::floor(value + shift + 0.5), 0.0, top)));
  }
  return planes;
}

bool decode_codestream(const std::vector<uint8_t>& codestream, const EncoderConfig& config,
                       std::vector<Plane>* planes, std::string* error) {
  std::vector<ReceivedTile> tiles;
  if (!parse_codestream(codestream, config, &tiles, error)) return false;
  try {
    *planes = reconstruct_frame(config, tiles);
  } catch (const std::exception& problem) {
    *error = problem.what();
    return false;
  }
  return true;
}

}  // namespace fj::model
