// One frame of one channel, from register values and input planes to the codestream
#pragma once

#include <array>
#include <cstdint>
#include <optional>
#include <string>
#include <vector>

#include "fj_model_codestream.h"
#include "fj_model_frame.h"
#include "fj_model_rate.h"
#include "fj_model_t1.h"
#include "fj_model_t2.h"
#include "fj_regs.h"

namespace fj::model {

constexpr unsigned kConfigWords = 20;  // CFG_FORMAT to CFG_QSTEP7

// Block path limits of one tile, with block sizes shrunk to the precincts
constexpr int64_t kTileBlockLimit = 8192;
constexpr int64_t kTileColumnLimit = 330;

inline uint32_t field(uint32_t value, uint32_t mask, unsigned shift) { return (value & mask) >> shift; }

// The channel's active configuration as register values
struct EncoderConfig {
  std::array<uint32_t, kConfigWords> words{};
  // Scratch ring sizes, checked at frame start when not zero
  uint32_t coef_ring_size = 0;
  uint32_t coded_ring_size = 0;
  // OUT_RING_SIZE, checked at frame start when given
  std::optional<uint32_t> out_ring_size;
  // Not read: precincts of every size are coded, as the block does
  bool small_precincts = false;

  EncoderConfig();  // reset values

  uint32_t& at(uint32_t offset) { return words.at((offset - FJ_CFG_FORMAT) / 4); }
  uint32_t at(uint32_t offset) const { return words.at((offset - FJ_CFG_FORMAT) / 4); }

  unsigned format() const { return field(at(FJ_CFG_FORMAT), FJ_CFG_FORMAT_FORMAT_MASK, FJ_CFG_FORMAT_FORMAT_SHIFT); }
  unsigned depth() const { return field(at(FJ_CFG_FORMAT), FJ_CFG_FORMAT_DEPTH_MASK, FJ_CFG_FORMAT_DEPTH_SHIFT); }
  unsigned mct() const { return field(at(FJ_CFG_FORMAT), FJ_CFG_FORMAT_MCT_MASK, FJ_CFG_FORMAT_MCT_SHIFT); }
  unsigned filter() const { return field(at(FJ_CFG_FORMAT), FJ_CFG_FORMAT_FILTER_MASK, FJ_CFG_FORMAT_FILTER_SHIFT); }
  unsigned levels() const { return field(at(FJ_CFG_FORMAT), FJ_CFG_FORMAT_LEVELS_MASK, FJ_CFG_FORMAT_LEVELS_SHIFT); }
  unsigned tile_parts() const {
    return field(at(FJ_CFG_FORMAT), FJ_CFG_FORMAT_TILE_PARTS_MASK, FJ_CFG_FORMAT_TILE_PARTS_SHIFT);
  }
  unsigned block32() const { return field(at(FJ_CFG_FORMAT), FJ_CFG_FORMAT_BLOCK32_MASK, FJ_CFG_FORMAT_BLOCK32_SHIFT); }
  unsigned layers() const {
    return 1 + field(at(FJ_CFG_FORMAT), FJ_CFG_FORMAT_LAYERS_M1_MASK, FJ_CFG_FORMAT_LAYERS_M1_SHIFT);
  }
  unsigned order() const { return field(at(FJ_CFG_FORMAT), FJ_CFG_FORMAT_ORDER_MASK, FJ_CFG_FORMAT_ORDER_SHIFT); }
  unsigned guard() const { return field(at(FJ_CFG_QUANT), FJ_CFG_QUANT_GUARD_MASK, FJ_CFG_QUANT_GUARD_SHIFT); }
  uint32_t budget() const { return at(FJ_CFG_BUDGET); }
  int16_t threshold() const { return static_cast<int16_t>(at(FJ_CFG_THRESHOLD) & FJ_CFG_THRESHOLD_VALUE_MASK); }
  // STEPb of CFG_QSTEP0 to CFG_QSTEP7
  uint16_t step(int subband) const;
  uint8_t precinct(int resolution) const;

  // Setters for tests, each writing one field
  void set_format(unsigned format, unsigned depth, unsigned mct, unsigned levels, bool block32);
  void set_order(unsigned order, unsigned layers);
  void set_frame(unsigned width, unsigned height);
  void set_tile(unsigned width, unsigned height);
  void set_image_offset(unsigned x, unsigned y);
  void set_tile_offset(unsigned x, unsigned y);
  void set_budget(uint32_t bytes) { at(FJ_CFG_BUDGET) = bytes; }
  // FILTER 1 with the given step field for every subband
  void set_irreversible(uint16_t step);
  void set_irreversible(const std::array<uint16_t, 16>& steps);
  void set_step(int subband, uint16_t step);
  void set_threshold(int16_t value) {
    at(FJ_CFG_THRESHOLD) = (at(FJ_CFG_THRESHOLD) & ~FJ_CFG_THRESHOLD_VALUE_MASK) | static_cast<uint16_t>(value);
  }
  void set_tile_parts(bool enable);
};

enum class FrameStatus { kOk = 0, kConfig = 1, kBudget = 2 };

struct EncodedBlock {
  int64_t tile = 0;
  int64_t index = 0;  // geometric index within the tile
  LayoutBlock layout;
  int planes = 0;
  int max_planes = 0;  // Mb
  int zero_planes = 0;
  int kept = 0;
  std::array<int, kMaxLayers> layer_passes{};  // passes sent after each layer, the kept count from the last
  std::vector<int32_t> coefficients;  // quantized, raster order at the block's width
  fj_model::CodedBlock coded;         // the coded passes only
};

struct EncodedTile {
  int64_t index = 0;
  TileLayout layout;
  std::vector<EncodedBlock> blocks;  // geometric order
  std::vector<PacketInfo> packets;
  int tile_parts = 1;
  size_t packet_offset = 0;  // first packet byte in the codestream, in the tile's first tile-part
  size_t packet_bytes = 0;   // every packet of the tile
};

struct EncodedFrame {
  FrameStatus status = FrameStatus::kOk;
  std::string reason;
  std::vector<uint8_t> codestream;
  CodestreamParams params;
  int64_t samples = 0;  // input samples of every component
  int64_t clipped = 0;    // quantizer clips
  int64_t saturated = 0;  // 9/7 saturations in the transform
  int64_t main_header_bytes = 0;
  int64_t fixed_bytes = 0;
  int64_t coded_bytes = 0;  // fixed bytes plus every coded pass, before trimming
  int64_t packet_count = 0;
  int64_t tile_part_count = 0;
  int16_t threshold = 0;
  RateResult rate;
  std::vector<EncodedTile> tiles;

  // Either raises CLIP
  bool clip() const { return clipped > 0 || saturated > 0; }
};

// Code-blocks of one tile and the block columns of its non-empty subbands, with block sizes
// shrunk to the precincts; the precinct exponents above resolution 0 must not be zero
struct TileBlocks {
  int64_t blocks = 0;
  int64_t columns = 0;
};
TileBlocks tile_blocks(const EncoderConfig& config, int64_t tile);

// Frame-start checks; empty when the configuration is accepted
std::string check_config(const EncoderConfig& config);

// The image geometry of a configuration
ImageGeometry config_geometry(const EncoderConfig& config);

// Planes hold each component's image area from its first sample, stride = width. The
// 9/7 path selects passes with the given threshold of the last layer.
EncodedFrame encode_frame(const std::vector<Plane>& planes, const EncoderConfig& config, int16_t threshold);

// The same with CFG_THRESHOLD.VALUE as the threshold, whatever LOAD says
EncodedFrame encode_frame(const std::vector<Plane>& planes, const EncoderConfig& config);

// Fixed costs of step 1 of the rate control, in bytes
int64_t fixed_cost_bytes(const CodestreamParams& params, int64_t tile_parts, int64_t packets);

}  // namespace fj::model
