// One frame of one channel, from register values and input planes to the codestream
#pragma once

#include <array>
#include <cstdint>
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

inline uint32_t field(uint32_t value, uint32_t mask, unsigned shift) { return (value & mask) >> shift; }

// The channel's active configuration as register values
struct EncoderConfig {
  std::array<uint32_t, kConfigWords> words{};
  // Scratch ring sizes, checked at frame start when not zero
  uint32_t coef_ring_size = 0;
  uint32_t coded_ring_size = 0;
  // The block refuses precincts below the default size with CONFIG; the model's own
  // self-test still codes them to check its packet builder
  bool small_precincts = false;

  EncoderConfig();  // reset values

  uint32_t& at(uint32_t offset) { return words.at((offset - FJ_CFG_FORMAT) / 4); }
  uint32_t at(uint32_t offset) const { return words.at((offset - FJ_CFG_FORMAT) / 4); }

  unsigned format() const { return field(at(FJ_CFG_FORMAT), FJ_CFG_FORMAT_FORMAT_MASK, FJ_CFG_FORMAT_FORMAT_SHIFT); }
  unsigned depth() const { return field(at(FJ_CFG_FORMAT), FJ_CFG_FORMAT_DEPTH_MASK, FJ_CFG_FORMAT_DEPTH_SHIFT); }
  unsigned mct() const { return field(at(FJ_CFG_FORMAT), FJ_CFG_FORMAT_MCT_MASK, FJ_CFG_FORMAT_MCT_SHIFT); }
  unsigned filter() const { return field(at(FJ_CFG_FORMAT), FJ_CFG_FORMAT_FILTER_MASK, FJ_CFG_FORMAT_FILTER_SHIFT); }
  unsigned levels() const { return field(at(FJ_CFG_FORMAT), FJ_CFG_FORMAT_LEVELS_MASK, FJ_CFG_FORMAT_LEVELS_SHIFT); }
  unsigned block32() const { return field(at(FJ_CFG_FORMAT), FJ_CFG_FORMAT_BLOCK32_MASK, FJ_CFG_FORMAT_BLOCK32_SHIFT); }
  unsigned layers() const {
    return 1 + field(at(FJ_CFG_FORMAT), FJ_CFG_FORMAT_LAYERS_M1_MASK, FJ_CFG_FORMAT_LAYERS_M1_SHIFT);
  }
  unsigned order() const { return field(at(FJ_CFG_FORMAT), FJ_CFG_FORMAT_ORDER_MASK, FJ_CFG_FORMAT_ORDER_SHIFT); }
  unsigned guard() const { return field(at(FJ_CFG_QUANT), FJ_CFG_QUANT_GUARD_MASK, FJ_CFG_QUANT_GUARD_SHIFT); }
  uint32_t budget() const { return at(FJ_CFG_BUDGET); }
  uint8_t precinct(int resolution) const;

  // Setters for tests, each writing one field
  void set_format(unsigned format, unsigned depth, unsigned mct, unsigned levels, bool block32);
  void set_order(unsigned order, unsigned layers);
  void set_frame(unsigned width, unsigned height);
  void set_tile(unsigned width, unsigned height);
  void set_image_offset(unsigned x, unsigned y);
  void set_tile_offset(unsigned x, unsigned y);
  void set_budget(uint32_t bytes) { at(FJ_CFG_BUDGET) = bytes; }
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
  std::array<int, kMaxLayers> layer_passes{};
  fj_model::CodedBlock coded;
};

struct EncodedTile {
  int64_t index = 0;
  TileLayout layout;
  std::vector<EncodedBlock> blocks;  // geometric order
  std::vector<PacketInfo> packets;
  size_t packet_offset = 0;  // first packet byte in the codestream
  size_t packet_bytes = 0;
};

struct EncodedFrame {
  FrameStatus status = FrameStatus::kOk;
  std::string reason;
  std::vector<uint8_t> codestream;
  CodestreamParams params;
  int64_t samples = 0;  // input samples of every component
  int64_t clipped = 0;
  int64_t main_header_bytes = 0;
  int64_t fixed_bytes = 0;
  int64_t packet_count = 0;
  RateResult rate;
  std::vector<EncodedTile> tiles;
};

// Frame-start checks; empty when the configuration is accepted
std::string check_config(const EncoderConfig& config);

// The image geometry of a configuration
ImageGeometry config_geometry(const EncoderConfig& config);

// Planes hold each component's image area from its first sample, stride = width
EncodedFrame encode_frame(const std::vector<Plane>& planes, const EncoderConfig& config);

// Fixed costs of step 1 of the rate control, in bytes
int64_t fixed_cost_bytes(const CodestreamParams& params, int64_t tiles, int64_t packets);

}  // namespace fj::model
