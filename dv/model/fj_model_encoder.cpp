// One frame of one channel, from register values and input planes to the codestream
#include "fj_model_encoder.h"

#include <algorithm>
#include <cstdlib>
#include <stdexcept>

#include "fj_model_dwt.h"
#include "fj_model_ingest.h"
#include "fj_model_rdest.h"
#include "fj_model_spill.h"

namespace fj::model {

EncoderConfig::EncoderConfig() {
  at(FJ_CFG_FORMAT) = FJ_CFG_FORMAT_RESET;
  at(FJ_CFG_FRAME_SIZE) = FJ_CFG_FRAME_SIZE_RESET;
  at(FJ_CFG_TILE_SIZE) = FJ_CFG_TILE_SIZE_RESET;
  at(FJ_CFG_IMAGE_OFFSET) = FJ_CFG_IMAGE_OFFSET_RESET;
  at(FJ_CFG_TILE_OFFSET) = FJ_CFG_TILE_OFFSET_RESET;
  at(FJ_CFG_PRECINCT0) = FJ_CFG_PRECINCT0_RESET;
  at(FJ_CFG_PRECINCT1) = FJ_CFG_PRECINCT1_RESET;
  at(FJ_CFG_QUANT) = FJ_CFG_QUANT_RESET;
  at(FJ_CFG_BUDGET) = FJ_CFG_BUDGET_RESET;
  at(FJ_CFG_THRESHOLD) = FJ_CFG_THRESHOLD_RESET;
  at(FJ_CFG_LAYER_OFFSET) = FJ_CFG_LAYER_OFFSET_RESET;
  at(FJ_CFG_SCHED) = FJ_CFG_SCHED_RESET;
  for (uint32_t offset = FJ_CFG_QSTEP0; offset <= FJ_CFG_QSTEP7; offset += 4) at(offset) = FJ_CFG_QSTEP0_RESET;
}

uint8_t EncoderConfig::precinct(int resolution) const {
  const uint32_t word = resolution < 4 ? at(FJ_CFG_PRECINCT0) : at(FJ_CFG_PRECINCT1);
  return static_cast<uint8_t>(word >> (8 * (resolution % 4)));
}

void EncoderConfig::set_format(unsigned format, unsigned depth, unsigned mct, unsigned levels, bool block32) {
  uint32_t& word = at(FJ_CFG_FORMAT);
  word &= ~(FJ_CFG_FORMAT_FORMAT_MASK | FJ_CFG_FORMAT_DEPTH_MASK | FJ_CFG_FORMAT_MCT_MASK | FJ_CFG_FORMAT_FILTER_MASK |
            FJ_CFG_FORMAT_LEVELS_MASK | FJ_CFG_FORMAT_BLOCK32_MASK);
  word |= (format << FJ_CFG_FORMAT_FORMAT_SHIFT) & FJ_CFG_FORMAT_FORMAT_MASK;
  word |= (depth << FJ_CFG_FORMAT_DEPTH_SHIFT) & FJ_CFG_FORMAT_DEPTH_MASK;
  word |= (mct << FJ_CFG_FORMAT_MCT_SHIFT) & FJ_CFG_FORMAT_MCT_MASK;
  word |= (levels << FJ_CFG_FORMAT_LEVELS_SHIFT) & FJ_CFG_FORMAT_LEVELS_MASK;
  word |= ((block32 ? 1u : 0u) << FJ_CFG_FORMAT_BLOCK32_SHIFT) & FJ_CFG_FORMAT_BLOCK32_MASK;
}

uint16_t EncoderConfig::step(int subband) const {
  const uint32_t word = at(FJ_CFG_QSTEP0 + 4 * static_cast<uint32_t>(subband / 2));
  return static_cast<uint16_t>(subband % 2 ? word >> 16 : word & 0xffff);
}

void EncoderConfig::set_step(int subband, uint16_t step) {
  uint32_t& word = at(FJ_CFG_QSTEP0 + 4 * static_cast<uint32_t>(subband / 2));
  const unsigned shift = subband % 2 ? 16 : 0;
  word = (word & ~(0xffffu << shift)) | static_cast<uint32_t>(step) << shift;
}

void EncoderConfig::set_irreversible(uint16_t step) {
  std::array<uint16_t, 16> steps;
  steps.fill(step);
  set_irreversible(steps);
}

void EncoderConfig::set_irreversible(const std::array<uint16_t, 16>& steps) {
  at(FJ_CFG_FORMAT) |= FJ_CFG_FORMAT_FILTER_MASK;
  for (int b = 0; b < 16; ++b) set_step(b, steps[static_cast<size_t>(b)]);
}

void EncoderConfig::set_tile_parts(bool enable) {
  at(FJ_CFG_FORMAT) &= ~FJ_CFG_FORMAT_TILE_PARTS_MASK;
  if (enable) at(FJ_CFG_FORMAT) |= FJ_CFG_FORMAT_TILE_PARTS_MASK;
}

void EncoderConfig::set_order(unsigned order, unsigned layers) {
  uint32_t& word = at(FJ_CFG_FORMAT);
  word &= ~(FJ_CFG_FORMAT_ORDER_MASK | FJ_CFG_FORMAT_LAYERS_M1_MASK);
  word |= (order << FJ_CFG_FORMAT_ORDER_SHIFT) & FJ_CFG_FORMAT_ORDER_MASK;
  word |= ((layers - 1) << FJ_CFG_FORMAT_LAYERS_M1_SHIFT) & FJ_CFG_FORMAT_LAYERS_M1_MASK;
}

void EncoderConfig::set_frame(unsigned width, unsigned height) {
  at(FJ_CFG_FRAME_SIZE) = ((width << FJ_CFG_FRAME_SIZE_WIDTH_SHIFT) & FJ_CFG_FRAME_SIZE_WIDTH_MASK) |
                          ((height << FJ_CFG_FRAME_SIZE_HEIGHT_SHIFT) & FJ_CFG_FRAME_SIZE_HEIGHT_MASK);
}

void EncoderConfig::set_tile(unsigned width, unsigned height) {
  at(FJ_CFG_TILE_SIZE) = ((width << FJ_CFG_TILE_SIZE_WIDTH_SHIFT) & FJ_CFG_TILE_SIZE_WIDTH_MASK) |
                         ((height << FJ_CFG_TILE_SIZE_HEIGHT_SHIFT) & FJ_CFG_TILE_SIZE_HEIGHT_MASK);
}

void EncoderConfig::set_image_offset(unsigned x, unsigned y) {
  at(FJ_CFG_IMAGE_OFFSET) = ((x << FJ_CFG_IMAGE_OFFSET_X_SHIFT) & FJ_CFG_IMAGE_OFFSET_X_MASK) |
                            ((y << FJ_CFG_IMAGE_OFFSET_Y_SHIFT) & FJ_CFG_IMAGE_OFFSET_Y_MASK);
}

void EncoderConfig::set_tile_offset(unsigned x, unsigned y) {
  at(FJ_CFG_TILE_OFFSET) = ((x << FJ_CFG_TILE_OFFSET_X_SHIFT) & FJ_CFG_TILE_OFFSET_X_MASK) |
                           ((y << FJ_CFG_TILE_OFFSET_Y_SHIFT) & FJ_CFG_TILE_OFFSET_Y_MASK);
}

ImageGeometry config_geometry(const EncoderConfig& config) {
  ImageGeometry image;
  const uint32_t frame = config.at(FJ_CFG_FRAME_SIZE);
  const uint32_t tile = config.at(FJ_CFG_TILE_SIZE);
  const uint32_t image_offset = config.at(FJ_CFG_IMAGE_OFFSET);
  const uint32_t tile_offset = config.at(FJ_CFG_TILE_OFFSET);
  image.xosiz = field(image_offset, FJ_CFG_IMAGE_OFFSET_X_MASK, FJ_CFG_IMAGE_OFFSET_X_SHIFT);
  image.yosiz = field(image_offset, FJ_CFG_IMAGE_OFFSET_Y_MASK, FJ_CFG_IMAGE_OFFSET_Y_SHIFT);
  image.xsiz = image.xosiz + field(frame, FJ_CFG_FRAME_SIZE_WIDTH_MASK, FJ_CFG_FRAME_SIZE_WIDTH_SHIFT);
  image.ysiz = image.yosiz + field(frame, FJ_CFG_FRAME_SIZE_HEIGHT_MASK, FJ_CFG_FRAME_SIZE_HEIGHT_SHIFT);
  image.xtsiz = field(tile, FJ_CFG_TILE_SIZE_WIDTH_MASK, FJ_CFG_TILE_SIZE_WIDTH_SHIFT);
  image.ytsiz = field(tile, FJ_CFG_TILE_SIZE_HEIGHT_MASK, FJ_CFG_TILE_SIZE_HEIGHT_SHIFT);
  image.xtosiz = field(tile_offset, FJ_CFG_TILE_OFFSET_X_MASK, FJ_CFG_TILE_OFFSET_X_SHIFT);
  image.ytosiz = field(tile_offset, FJ_CFG_TILE_OFFSET_Y_MASK, FJ_CFG_TILE_OFFSET_Y_SHIFT);
  const int count = config.format() == 0 ? 1 : 3;
  for (int c = 0; c < count; ++c) {
    ComponentSpec spec;
    spec.xr = (config.format() == 2 && c > 0) ? 2 : 1;
    spec.yr = 1;
    spec.bits = static_cast<int>(config.depth());
    image.components.push_back(spec);
  }
  return image;
}

TileBlocks tile_blocks(const EncoderConfig& config, int64_t tile) {
  CodingParams coding;
  coding.levels = static_cast<int>(config.levels());
  coding.block_log2 = config.block32() ? 5 : 6;
  const TileGeometry geometry = tile_geometry(config_geometry(config), coding, tile);
  TileBlocks count;
  for (const TileComponent& component : geometry.components) {
    for (const Subband& subband : component.subbands) {
      if (subband.area.empty()) continue;
      const uint8_t exponents = config.precinct(subband.resolution);
      const int above = subband.resolution > 0 ? 1 : 0;
      const int64_t width = int64_t{1} << std::min(coding.block_log2, (exponents & 0xf) - above);
      const int64_t height = int64_t{1} << std::min(coding.block_log2, (exponents >> 4) - above);
      const int64_t across = ceil_div(subband.area.x1, width) - floor_div(subband.area.x0, width);
      const int64_t down = ceil_div(subband.area.y1, height) - floor_div(subband.area.y0, height);
      count.blocks += across * down;
      count.columns += across;
    }
  }
  return count;
}

std::string check_config(const EncoderConfig& config) {
  const uint32_t frame = config.at(FJ_CFG_FRAME_SIZE);
  const uint32_t tile = config.at(FJ_CFG_TILE_SIZE);
  const unsigned width = field(frame, FJ_CFG_FRAME_SIZE_WIDTH_MASK, FJ_CFG_FRAME_SIZE_WIDTH_SHIFT);
  const unsigned height = field(frame, FJ_CFG_FRAME_SIZE_HEIGHT_MASK, FJ_CFG_FRAME_SIZE_HEIGHT_SHIFT);
  const unsigned tile_width = field(tile, FJ_CFG_TILE_SIZE_WIDTH_MASK, FJ_CFG_TILE_SIZE_WIDTH_SHIFT);
  const unsigned tile_height = field(tile, FJ_CFG_TILE_SIZE_HEIGHT_MASK, FJ_CFG_TILE_SIZE_HEIGHT_SHIFT);

  if (config.format() > 2) return "FORMAT out of range";
  if (config.depth() < 8 || config.depth() > 12) return "DEPTH out of range";
  if (config.mct() > 2) return "MCT out of range";
  if (config.mct() != 0 && config.format() != 1) return "colour transform without three 4:4:4 components";
  if (config.mct() == 1 && config.filter() != 0) return "RCT with the 9/7 filter";
  if (config.mct() == 2 && config.filter() != 1) return "ICT with the 5/3 filter";
  if (config.levels() > 5) return "LEVELS out of range";
  if (config.order() > 4) return "ORDER out of range";
  if (width < 1 || width > 4096 || height < 1 || height > 4096) return "frame size out of range";
  if (tile_width < 1 || tile_width > 1024 || tile_height < 1 || tile_height > 2048) return "tile size out of range";

  const ImageGeometry image = config_geometry(config);
  if (image.xtosiz > image.xosiz || image.ytosiz > image.yosiz) return "tile offset beyond the image offset";
  if (image.xtosiz + image.xtsiz <= image.xosiz || image.ytosiz + image.ytsiz <= image.yosiz)
    return "first tile misses the image";
  if (config.filter() == 0 && config.guard() < 2) return "GUARD below 2 in the reversible path";
  if (field(config.at(FJ_CFG_SCHED), FJ_CFG_SCHED_WEIGHT_MASK, FJ_CFG_SCHED_WEIGHT_SHIFT) == 0) return "zero weight";
  if (field(config.at(FJ_CFG_SCHED), FJ_CFG_SCHED_COMMON_CAP_MASK, FJ_CFG_SCHED_COMMON_CAP_SHIFT) > 8)
    return "COMMON_CAP out of range";
  for (int r = 1; r <= static_cast<int>(config.levels()); ++r) {
    const uint8_t exponents = config.precinct(r);
    if ((exponents & 0xf) == 0 || (exponents >> 4) == 0) return "precinct exponent 0 above resolution 0";
  }

  for (int64_t t = 0; t < image.tile_count(); ++t) {
    const TileBlocks count = tile_blocks(config, t);
    if (count.blocks > kTileBlockLimit) return "more than 8192 code-blocks in a tile";
    if (count.columns > kTileColumnLimit) return "more than 330 block columns in a tile";
  }

  // the block ignores bits 3:0 of the size, so 31 is a ring of 16 bytes
  if (config.out_ring_size && (*config.out_ring_size & ~uint32_t{15}) < 32) return "output ring below 32 bytes";

  if (config.coef_ring_size != 0 || config.coded_ring_size != 0) {
    const int block_log2 = config.block32() ? 5 : 6;
    CodingParams coding;
    coding.levels = static_cast<int>(config.levels());
    coding.block_log2 = block_log2;
    int64_t largest = 0;
    int64_t total = 0;
    for (int64_t t = 0; t < image.tile_count(); ++t) {
      const TileGeometry geometry = tile_geometry(image, coding, t);
      PrecinctExponents exponents{};
      for (int r = 0; r < 6; ++r) exponents[static_cast<size_t>(r)] = config.precinct(r);
      const int64_t blocks = static_cast<int64_t>(tile_layout(image, geometry, block_log2, exponents).blocks.size());
      largest = std::max(largest, blocks);
      total += blocks;
    }
    const int64_t per_block = 512 + 3 * (int64_t{1} << (2 * block_log2));
    if (config.coef_ring_size != 0 && config.coef_ring_size < largest * region_bytes(block_log2))
      return "coefficient ring too small";
    if (config.coded_ring_size != 0 && config.coded_ring_size < total * per_block) return "coded ring too small";
  }
  return std::string();
}

int64_t fixed_cost_bytes(const CodestreamParams& params, int64_t tile_parts, int64_t packets) {
  const int64_t main = static_cast<int64_t>(main_header(params).size());
  return main + kEocBytes + tile_parts * (kSotBytes + kSodBytes) + packets;
}

namespace {

CodestreamParams codestream_params(const EncoderConfig& config) {
  CodestreamParams params;
  params.image = config_geometry(config);
  params.levels = static_cast<int>(config.levels());
  params.block_log2 = config.block32() ? 5 : 6;
  params.layers = static_cast<int>(config.layers());
  params.order = static_cast<Progression>(config.order());
  params.colour_transform = config.mct() != 0;
  params.reversible_colour = config.mct() == 1;
  params.reversible = config.filter() == 0;
  params.guard = static_cast<int>(config.guard());
  params.tile_parts = config.tile_parts() != 0;
  for (int r = 0; r < 6; ++r) params.precincts[static_cast<size_t>(r)] = config.precinct(r);
  for (int b = 0; b < 16; ++b) params.steps[static_cast<size_t>(b)] = config.step(b);
  return params;
}

// Pass selection settings as fj_rdest takes them from the frame context
RdestFrame rdest_frame(const EncoderConfig& config) {
  RdestFrame frame;
  frame.irreversible = config.filter() != 0;
  frame.layers = config.layers();
  frame.levels = config.levels();
  frame.depth = config.depth();
  frame.mct = config.mct();
  frame.guard = config.guard();
  frame.layer_offset = config.at(FJ_CFG_LAYER_OFFSET);
  frame.job_cap = field(config.at(FJ_CFG_SCHED), FJ_CFG_SCHED_JOB_CAP_MASK, FJ_CFG_SCHED_JOB_CAP_SHIFT);
  for (int b = 0; b < 16; ++b) frame.qstep[static_cast<size_t>(b)] = config.step(b);
  frame.budget = config.budget();
  return frame;
}

// Coefficients of one block: the 5/3 integers clipped to 16 magnitude bits, or the 9/7
// words through the dead-zone quantizer
std::vector<int32_t> block_coefficients(const SubbandCoefficients& subband, const LayoutBlock& layout,
                                        const CodestreamParams& params, int64_t* clipped) {
  const uint16_t step = params.steps[static_cast<size_t>(quantizer_subband(layout.resolution, layout.band))];
  const int gain = quantizer_gain(layout.band);
  std::vector<int32_t> coefficients;
  coefficients.reserve(static_cast<size_t>(layout.area.area()));
  for (int64_t y = layout.area.y0; y < layout.area.y1; ++y) {
    for (int64_t x = layout.area.x0; x < layout.area.x1; ++x) {
      const int32_t value = subband.values.at(x, y);
      bool clip = false;
      int32_t coefficient = 0;
      if (params.reversible) {
        clip = std::abs(value) > kMaxMagnitude;
        coefficient = clip ? (value < 0 ? -kMaxMagnitude : kMaxMagnitude) : value;
      } else {
        coefficient = quantize_irreversible(value, step, gain, params.guard, &clip);
      }
      *clipped += clip ? 1 : 0;
      coefficients.push_back(coefficient);
    }
  }
  return coefficients;
}

}  // namespace

EncodedFrame encode_frame(const std::vector<Plane>& planes, const EncoderConfig& config, int16_t threshold) {
  EncodedFrame result;
  result.threshold = threshold;
  result.reason = check_config(config);
  if (!result.reason.empty()) {
    result.status = FrameStatus::kConfig;
    return result;
  }

  result.params = codestream_params(config);
  const CodestreamParams& params = result.params;
  const ImageGeometry& image = params.image;

  Frame frame;
  frame.geometry = image;
  if (planes.size() != image.components.size()) throw std::invalid_argument("plane count does not match FORMAT");
  for (size_t c = 0; c < planes.size(); ++c) {
    const Rect area = image.component_area(static_cast<int>(c));
    if (planes[c].width != area.width() || planes[c].height != area.height())
      throw std::invalid_argument("plane " + std::to_string(c) + " does not match the component's image area");
    result.samples += area.area();
  }
  frame.planes = planes;

  // Geometry of every tile, then the fixed costs
  CodingParams coding;
  coding.levels = params.levels;
  coding.block_log2 = params.block_log2;
  std::vector<TileGeometry> geometries;
  for (int64_t t = 0; t < image.tile_count(); ++t) {
    geometries.push_back(tile_geometry(image, coding, t));
    EncodedTile tile;
    tile.index = t;
    tile.layout = tile_layout(image, geometries.back(), params.block_log2, params.precincts);
    tile.tile_parts = tile_part_count(tile.layout, params.layers, params.order, params.tile_parts);
    result.packet_count += static_cast<int64_t>(tile.layout.precincts.size()) * params.layers;
    result.tile_part_count += tile.tile_parts;
    result.tiles.push_back(std::move(tile));
  }
  result.main_header_bytes = static_cast<int64_t>(main_header(params).size());
  result.fixed_bytes = fixed_cost_bytes(params, result.tile_part_count, result.packet_count);

  // Every block of every tile
  const Filter filter = params.reversible ? Filter::Reversible53 : Filter::Irreversible97;
  const ColourTransform transform = config.mct() == 1   ? ColourTransform::Reversible
                                    : config.mct() == 2 ? ColourTransform::Irreversible
                                                        : ColourTransform::None;
  const RdestFrame selection = rdest_frame(config);
  std::vector<RateBlock> rate_blocks;
  std::vector<std::array<unsigned, kMaxLayers>> selected_passes;
  int64_t coded_pass_bytes = 0;
  for (EncodedTile& tile : result.tiles) {
    const TileGeometry& geometry = geometries[static_cast<size_t>(tile.index)];
    const std::vector<SampleArray> samples = ingest_tile(frame, geometry, transform, filter);
    std::vector<Decomposition> decompositions;
    for (const SampleArray& component : samples) {
      decompositions.push_back(params.reversible ? forward_53(component, params.levels)
                                                 : forward_97(component, params.levels));
      result.saturated += decompositions.back().saturated;
    }

    for (size_t b = 0; b < tile.layout.blocks.size(); ++b) {
      const LayoutBlock& layout = tile.layout.blocks[b];
      const SubbandCoefficients& subband =
          find_subband(decompositions[static_cast<size_t>(layout.component)], layout.resolution, layout.band);

      EncodedBlock block;
      block.tile = tile.index;
      block.index = static_cast<int64_t>(b);
      block.layout = layout;
      block.coefficients = block_coefficients(subband, layout, params, &result.clipped);

      // Pass selection from the block's plane statistics
      std::vector<uint32_t> magnitudes;
      magnitudes.reserve(block.coefficients.size());
      for (int32_t value : block.coefficients) magnitudes.push_back(static_cast<uint32_t>(std::abs(value)));
      RdestBlock statistics;
      statistics.resolution = static_cast<unsigned>(layout.resolution);
      statistics.band = static_cast<unsigned>(layout.band);
      statistics.width = static_cast<unsigned>(layout.area.width());
      statistics.height = static_cast<unsigned>(layout.area.height());
      statistics.num_planes = rdest_num_planes(magnitudes);
      statistics.stats = rdest_statistics(magnitudes);
      const int64_t weight = subband_weight(!params.reversible, params.levels, layout.resolution,
                                            static_cast<int>(layout.band),
                                            params.steps[static_cast<size_t>(quantizer_subband(layout.resolution, layout.band))]);
      const RdestDecision decision = rdest_decide(selection, threshold, statistics, weight);

      // RESET and TERMALL make every pass independent of the passes after it, so the
      // coded passes are the first ones of the whole block's code.
      block.coded = fj_model::encode_block(block.coefficients, static_cast<int>(layout.area.width()),
                                           static_cast<int>(layout.area.height()),
                                           static_cast<fj_model::Orientation>(static_cast<int>(layout.band)));
      if (block.coded.planes != static_cast<int>(decision.num_planes))
        throw std::runtime_error("plane count of the coder and of the statistics differ");
      const size_t coded_passes = decision.coded_planes == 0 ? 0 : 3 * decision.coded_planes - 2;
      block.coded.passes.resize(std::min(block.coded.passes.size(), coded_passes));
      for (fj_model::CodedPass& pass : block.coded.passes) {
        pass.decisions.clear();
        pass.decisions.shrink_to_fit();
      }
      block.planes = block.coded.planes;
      block.max_planes = params.max_planes(layout.resolution, layout.band);
      if (block.planes > block.max_planes) throw std::runtime_error("a block has more planes than Mb");
      block.zero_planes = block.max_planes - block.planes;

      RateBlock rate;
      rate.zero_planes = block.zero_planes;
      rate.tree_levels = layout.tree_levels;
      rate.first_of_precinct = layout.first_of_precinct;
      rate.weight = weight;
      for (int l = 0; l < kMaxLayers; ++l)
        rate.layer_passes[static_cast<size_t>(l)] = static_cast<int>(decision.layer_passes[static_cast<size_t>(l)]);
      for (const fj_model::CodedPass& pass : block.coded.passes) {
        rate.passes.push_back(RatePass{static_cast<uint32_t>(pass.length), pass.distortion, pass.plane});
        coded_pass_bytes += pass.length;
      }
      rate_blocks.push_back(std::move(rate));
      std::array<unsigned, kMaxLayers> layer_passes{};
      for (int l = 0; l < kMaxLayers; ++l) layer_passes[static_cast<size_t>(l)] = decision.layer_passes[static_cast<size_t>(l)];
      selected_passes.push_back(layer_passes);
      tile.blocks.push_back(std::move(block));
    }
  }
  result.coded_bytes = result.fixed_bytes + coded_pass_bytes;

  // Budget
  result.rate = allot_frame(rate_blocks, config.budget(), result.fixed_bytes, params.layers);
  if (result.rate.budget_failed) {
    result.status = FrameStatus::kBudget;
    result.reason = "allotment below zero";
    return result;
  }

  // Layer l sends the smaller of the selected count and the kept count, and the last layer
  // the kept count, which takes in the kept passes of the extra coded plane
  size_t next = 0;
  for (EncodedTile& tile : result.tiles) {
    for (EncodedBlock& block : tile.blocks) {
      block.kept = result.rate.kept[next];
      for (int l = 0; l < kMaxLayers; ++l) {
        const int selected = static_cast<int>(selected_passes[next][static_cast<size_t>(l)]);
        const bool last = l + 1 >= params.layers;
        block.layer_passes[static_cast<size_t>(l)] = last ? block.kept : std::min(selected, block.kept);
      }
      ++next;
    }
  }

  // Codestream
  result.codestream = main_header(params);
  for (EncodedTile& tile : result.tiles) {
    std::vector<PacketBlock> packet_blocks;
    for (const EncodedBlock& block : tile.blocks) {
      PacketBlock packet;
      packet.zero_planes = block.zero_planes;
      packet.layer_passes = block.layer_passes;
      packet.passes = &block.coded.passes;
      packet_blocks.push_back(packet);
    }
    const std::vector<uint8_t> packets =
        encode_tile_packets(tile.layout, packet_blocks, params.layers, params.order, &tile.packets);
    tile.packet_offset = result.codestream.size() + kSotBytes + kSodBytes;
    tile.packet_bytes = packets.size();
    append_tile(result.codestream, static_cast<int>(tile.index), packets, tile.packets,
                packet_tile_parts(tile.layout, params.layers, params.order, params.tile_parts));
  }
  append_eoc(result.codestream);
  return result;
}

EncodedFrame encode_frame(const std::vector<Plane>& planes, const EncoderConfig& config) {
  return encode_frame(planes, config, config.threshold());
}

}  // namespace fj::model
