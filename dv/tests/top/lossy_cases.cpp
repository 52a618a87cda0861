// Irreversible frame configurations shared by the top-level test and its model run
#include "lossy_cases.h"

#include <algorithm>
#include <cmath>

#include "fj_model_decode.h"
#include "fj_model_pcrd.h"
#include "fj_model_rate.h"
#include "fj_model_rdest.h"

namespace fj::lossy {

const char* kind_name(Kind kind) {
  switch (kind) {
    case Kind::kGray: return "gray";
    case Kind::kIct: return "ICT";
    case Kind::kPlain: return "RGB";
    case Kind::k422: return "4:2:2";
  }
  return "?";
}

const char* steps_name(Steps steps) {
  switch (steps) {
    case Steps::kWeighted: return "weighted";
    case Steps::kCoarse: return "coarse";
    case Steps::kFine: return "fine";
    case Steps::kFlat: return "flat";
    case Steps::kIdentity: return "identity";
    case Steps::kClip: return "clip";
  }
  return "?";
}

uint16_t step_field(double step, int bits, int gain) {
  // step = 2^(B + g - e) (1 + u / 2048)
  const double relative = step / std::ldexp(1.0, bits + gain);
  int exponent = static_cast<int>(std::ceil(-std::log2(relative)));
  int mantissa = static_cast<int>(std::lround((relative * std::ldexp(1.0, exponent) - 1) * 2048));
  if (mantissa >= 2048) {
    --exponent;
    mantissa = 0;
  }
  exponent = std::clamp(exponent, 0, 31);
  mantissa = std::clamp(mantissa, 0, 2047);
  return static_cast<uint16_t>(exponent << 11 | mantissa);
}

bool frame_fits(const model::Frame& frame, Kind kind) {
  const bool three = frame.planes.size() == 3;
  const bool chroma422 = three && frame.geometry.components[1].xr == 2;
  switch (kind) {
    case Kind::kGray: return !three;
    case Kind::kIct:
    case Kind::kPlain: return three && !chroma422;
    case Kind::k422: return chroma422;
  }
  return false;
}

uint32_t ratio_budget(const model::EncoderConfig& config, double ratio) {
  const model::ImageGeometry image = model::config_geometry(config);
  double bits = 0;
  for (size_t c = 0; c < image.components.size(); ++c)
    bits += static_cast<double>(image.component_area(static_cast<int>(c)).area()) * config.depth();
  return static_cast<uint32_t>(std::floor(bits / 8 / ratio));
}

std::string LossyCase::label() const {
  char text[200];
  std::string crop = width ? " " + std::to_string(width) + "x" + std::to_string(height) + " crop" : "";
  if (tile_width) crop += " " + std::to_string(tile_width) + "x" + std::to_string(tile_height) + " tiles";
  std::snprintf(text, sizeof(text), "%s%s %s L%u %s %s %g:1%s", frame.c_str(), crop.c_str(), kind_name(kind), levels,
                block32 ? "32x32" : "64x64", steps_name(steps), ratio,
                layers > 1 ? (" " + std::to_string(layers) + " layers").c_str() : "");
  return text;
}

model::EncoderConfig lossy_config(const model::Frame& frame, const LossyCase& lossy) {
  model::EncoderConfig config;
  const unsigned format = lossy.kind == Kind::kGray ? 0 : lossy.kind == Kind::k422 ? 2 : 1;
  const int bits = frame.planes[0].bits;
  config.set_format(format, static_cast<unsigned>(bits), lossy.kind == Kind::kIct ? 2 : 0, lossy.levels,
                    lossy.block32);
  config.at(FJ_CFG_FORMAT) |= FJ_CFG_FORMAT_FILTER_MASK;
  config.set_order(0, lossy.layers);
  const unsigned width = static_cast<unsigned>(lossy.width ? lossy.width : frame.geometry.xsiz);
  const unsigned height = static_cast<unsigned>(lossy.height ? lossy.height : frame.geometry.ysiz);
  config.set_frame(width, height);
  config.set_tile(lossy.tile_width ? static_cast<unsigned>(lossy.tile_width) : width,
                  lossy.tile_height ? static_cast<unsigned>(lossy.tile_height) : height);
  config.set_budget(ratio_budget(config, lossy.ratio));
  config.at(FJ_CFG_SCHED) = kSchedDefault;
  // the layers above the last sit 1.5 and 3 steps of the log2 domain higher
  config.at(FJ_CFG_LAYER_OFFSET) = lossy.layers > 1 ? 0x00603060u : 0;

  const int levels = static_cast<int>(lossy.levels);
  const std::vector<double> energies = model::synthesis_energies(levels);
  const double base = std::ldexp(1.0, bits - 8);
  for (int b = 0; b < 1 + 3 * levels; ++b) {
    const int gain = b == 0 ? 0 : ((b - 1) % 3 == 2 ? 2 : 1);
    uint16_t field_value = 0;
    switch (lossy.steps) {
      case Steps::kWeighted:
      case Steps::kClip: field_value = step_field(base / std::sqrt(energies[b]), bits, gain); break;
      case Steps::kCoarse: field_value = step_field(4 * base / std::sqrt(energies[b]), bits, gain); break;
      case Steps::kFine: field_value = step_field(base / 8 / std::sqrt(energies[b]), bits, gain); break;
      case Steps::kFlat: field_value = step_field(base * std::ldexp(1.0, gain), bits, gain); break;
      case Steps::kIdentity: field_value = static_cast<uint16_t>((14 + gain) << 11); break;
    }
    uint32_t& word = config.at(FJ_CFG_QSTEP0 + 4 * static_cast<uint32_t>(b / 2));
    word = b % 2 ? (word & 0xffffu) | uint32_t{field_value} << 16 : (word & 0xffff0000u) | field_value;
  }
  config.at(FJ_CFG_QUANT) = lossy.steps == Steps::kClip ? 0 : lossy.steps == Steps::kIdentity ? 3 : 2;
  return config;
}

std::vector<LossyCase> lossy_matrix(const std::string& folder) {
  const std::vector<std::string> names = model::list_test_frames(folder);
  const Kind kinds[] = {Kind::kGray, Kind::kIct, Kind::kPlain, Kind::k422};
  const Steps steps[] = {Steps::kWeighted, Steps::kFlat, Steps::kCoarse};
  const double ratios[] = {4, 10, 20};
  std::vector<LossyCase> cases;
  size_t turn = 0;
  for (const std::string& name : names) {
    const model::Frame frame = model::load_test_frame(folder, name);
    for (Kind kind : kinds) {
      if (!frame_fits(frame, kind)) continue;
      LossyCase lossy;
      lossy.frame = name;
      lossy.kind = kind;
      lossy.levels = static_cast<unsigned>(turn % 6);
      lossy.block32 = turn % 4 == 1;
      lossy.steps = steps[turn % 3];
      lossy.ratio = ratios[(turn / 3) % 3];
      lossy.layers = turn % 5 == 4 ? 2 : 1;
      cases.push_back(lossy);
      ++turn;
    }
  }
  return cases;
}

std::vector<std::string> figure_frames() {
  return {"testsrc2_96x64_rgb8", "mandelbrot_96x64_rgb10", "perlin_128x96_rgb8", "cellauto_128x96_gray8",
          "life_131x77_gray8",   "step_128x96_gray10",     "zoneplate_97x65_yuv422_10", "smptebars_97x65_rgb12"};
}

std::vector<std::string> large_figure_frames() {
  return {"testsrc2_352x288_rgb10",    "testsrc2_512x288_yuv422_8", "smptehdbars_512x288_yuv422_10",
          "testsrc_512x288_gray8",     "sierpinski_352x288_gray10", "zoneplate_512x288_gray12",
          "gradients_256x160_rgb12",   "colorspectrum_256x160_yuv422_8"};
}

model::Frame noise_beside_flat(const model::Frame& noise, int64_t width, int64_t height) {
  model::Frame frame;
  frame.name = "noise_beside_flat_" + std::to_string(width) + "x" + std::to_string(height);
  frame.geometry.xsiz = width;
  frame.geometry.ysiz = height;
  frame.geometry.xtsiz = width;
  frame.geometry.ytsiz = height;
  frame.geometry.components = {noise.geometry.components.at(0)};
  const model::Plane& source = noise.planes.at(0);
  model::Plane plane;
  plane.width = width;
  plane.height = height;
  plane.bits = source.bits;
  plane.samples.assign(static_cast<size_t>(width * height), static_cast<uint16_t>(1u << (source.bits - 1)));
  for (int64_t y = 0; y < height; ++y)
    for (int64_t x = 0; x < width / 2; ++x)
      plane.samples[static_cast<size_t>(y * width + x)] = source.samples.at(static_cast<size_t>(y * source.width + x));
  frame.planes.push_back(std::move(plane));
  return frame;
}

Kind figure_kind(const model::Frame& frame) {
  Kind kind = Kind::kGray;
  for (Kind candidate : {Kind::kIct, Kind::k422, Kind::kGray})
    if (frame_fits(frame, candidate)) kind = candidate;
  return kind;
}

bool fits_whole(const model::EncoderConfig& config, const std::vector<model::Plane>& planes) {
  const model::EncodedFrame whole = model::encode_frame(planes, config, -32768);
  return whole.status == model::FrameStatus::kOk && !whole.rate.trimmed;
}

model::PcrdResult optimal_truncation(const model::EncoderConfig& config, const std::vector<model::Plane>& planes,
                                     int64_t length) {
  model::EncoderConfig full_config = config;
  full_config.at(FJ_CFG_THRESHOLD) = FJ_CFG_THRESHOLD_LOAD_MASK | 0x8000u;
  full_config.set_budget(1u << 26);
  const model::EncodedFrame full = model::encode_frame(planes, full_config);
  return model::pcrd_truncate(config, full, planes, length);
}

int64_t coded_bytes(const model::EncodedFrame& frame) {
  int64_t coded = frame.fixed_bytes;
  for (const model::EncodedTile& tile : frame.tiles)
    for (const model::EncodedBlock& block : tile.blocks)
      for (const fj_model::CodedPass& pass : block.coded.passes) coded += pass.length;
  return coded;
}

int16_t settled_threshold(const std::vector<model::Plane>& planes, model::EncoderConfig config) {
  const int64_t target = static_cast<int64_t>(model::rdest_target(config.budget()));
  int64_t low = -32768;
  int64_t high = 32767;
  while (low < high) {
    const int64_t middle = low + (high - low + 1) / 2;
    config.at(FJ_CFG_THRESHOLD) = static_cast<uint16_t>(middle);
    if (coded_bytes(model::encode_frame(planes, config)) >= target)
      low = middle;
    else
      high = middle - 1;
  }
  return static_cast<int16_t>(low);
}

int16_t case_threshold(const model::Frame& frame, const LossyCase& lossy) {
  const model::EncoderConfig config = lossy_config(frame, lossy);
  return settled_threshold(model::frame_planes(frame, config), config);
}

int16_t ThresholdTrack::next_value() const {
  int64_t value = start_;
  for (size_t k = 0; k + 1 < frames_ && k < updates_.size(); ++k)
    value = std::clamp<int64_t>(value + updates_[k], -32768, 32767);
  return static_cast<int16_t>(value);
}

uint32_t ThresholdTrack::next_word() {
  const uint32_t word = static_cast<uint16_t>(next_value()) | (frames_ == 0 ? FJ_CFG_THRESHOLD_LOAD_MASK : 0u);
  ++frames_;
  return word;
}

void ThresholdTrack::record(const model::EncodedFrame& frame, uint32_t budget) {
  if (frame.status != model::FrameStatus::kOk) {
    updates_.push_back(0);
    return;
  }
  updates_.push_back(model::rdest_update(static_cast<uint32_t>(std::max<int64_t>(coded_bytes(frame), 1)), budget));
}

}  // namespace fj::lossy
