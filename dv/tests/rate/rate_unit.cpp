// fj_rate on fj_mem against the allotment model: decisions, kept passes and feedback
#include <algorithm>
#include <array>
#include <cinttypes>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "Vfj_rate_tb.h"
#include "axi_mem.h"
#include "fj_model_codestream.h"
#include "fj_model_encoder.h"
#include "fj_model_frame.h"
#include "fj_model_rate.h"
#include "fj_model_t2.h"
#include "sim.h"
#include "verilated.h"

namespace {

using Top = Vfj_rate_tb;
using fj::Rng;
using fj::Tick;
namespace model = fj::model;

constexpr unsigned kStatusOk = 0;
constexpr unsigned kStatusBudget = 2;
constexpr unsigned kStatusAxi = 3;
constexpr unsigned kContextLatency = 3;
constexpr unsigned kSeqWord = 33;
constexpr unsigned kRecordBytes = 512;
constexpr unsigned kEventSources = 3;
const char* const kOrderNames[] = {"LRCP", "RLCP", "RPCL", "PCRL", "CPRL"};

struct Shape {
  unsigned format = 0;  // 0 mono, 1 three components 4:4:4, 2 4:2:2
  unsigned width = 64;
  unsigned height = 64;
  unsigned tile_width = 64;
  unsigned tile_height = 64;
  unsigned image_x = 0;
  unsigned image_y = 0;
  unsigned tile_x = 0;
  unsigned tile_y = 0;
  unsigned levels = 2;
  bool block32 = false;
  unsigned layers = 1;
  unsigned order = 0;
  bool tile_parts = false;
  bool filter97 = false;
  std::array<uint16_t, 16> steps{};  // QCD step fields, used by 9/7 frames
  std::array<uint8_t, 6> precincts{0xff, 0xff, 0xff, 0xff, 0xff, 0xff};
};

// Pass style of the random records
// Every coded pass has at least one byte, so no record holds a zero length
// kTie leaves two one-pass blocks whose weighted slopes sit at a bin edge (see make_tie)
// kLblock gives every block seven short passes and then long ones (15, 20 and 130 bytes first),
// with slopes falling along the block, so a cut after the short passes leaves Lblock at 3
enum class Fill { kFull, kNoKeptEnd, kEmpty, kShortLength, kTie, kLblock };

struct Frame {
  Shape shape;
  model::EncoderConfig config;
  uint32_t channel = 0;
  uint32_t context = 0;
  uint32_t sequence = 0;
  uint32_t coded_base = 0;
  uint32_t tiles = 0;
  bool poisoned = false;
  bool read_error = false;
  bool late_error = false;     // a record read fails in the reads after the decision only
  size_t late_block = 0;
  bool clip = false;           // the front end clipped a coefficient of the frame
  unsigned clip_events = 0;    // clip events still to send before the frame is offered
  int64_t tile_parts = 0;
  int64_t packets = 0;
  int64_t fixed_bytes = 0;
  // budget at this fraction from the empty cost to the full cost, or the full cost over this ratio
  double cost_fraction = -1;
  double over_budget = 0;
  std::vector<model::RateBlock> blocks;  // passes cut at the first clear kept bit
  std::vector<model::TileLayout> layouts;
  std::vector<size_t> tile_first;        // index of each tile's first block
  std::vector<uint32_t> tile_of;
  std::vector<uint32_t> index_of;
  std::vector<bool> tile_last;
  std::vector<uint32_t> record_addr;
  std::vector<bool> block_overflow;
  uint64_t coded_bytes = 0;
  bool overflow = false;
  model::RateResult result;
  unsigned status = kStatusOk;
  // progress
  bool decided = false;
  size_t keeps = 0;
  std::vector<int> seen_kept;
  bool fed_back = false;
  bool completed = false;
  bool completion_axi = false;  // the output unit completes the frame with AXI
  uint64_t complete_after = 0;
  uint64_t complete_cycle = 0;
  uint64_t offered_cycle = 0;
  uint64_t accepted_cycle = 0;
  uint64_t done_cycle = 0;
};

model::EncoderConfig make_config(const Shape& s, uint32_t budget) {
  model::EncoderConfig config;
  config.set_format(s.format, 10, 0, s.levels, s.block32);
  config.set_order(s.order, s.layers);
  if (s.filter97) config.at(FJ_CFG_FORMAT) |= FJ_CFG_FORMAT_FILTER_MASK;
  if (s.tile_parts) config.at(FJ_CFG_FORMAT) |= FJ_CFG_FORMAT_TILE_PARTS_MASK;
  for (uint32_t i = 0; i < 8; ++i)
    config.at(FJ_CFG_QSTEP0 + 4 * i) = s.steps[2 * i] | static_cast<uint32_t>(s.steps[2 * i + 1]) << 16;
  config.set_frame(s.width, s.height);
  config.set_tile(s.tile_width, s.tile_height);
  config.set_image_offset(s.image_x, s.image_y);
  config.set_tile_offset(s.tile_x, s.tile_y);
  uint32_t p0 = 0, p1 = 0;
  for (int r = 0; r < 4; ++r) p0 |= uint32_t{s.precincts[r]} << (8 * r);
  for (int r = 4; r < 6; ++r) p1 |= uint32_t{s.precincts[r]} << (8 * (r - 4));
  config.at(FJ_CFG_PRECINCT0) = p0;
  config.at(FJ_CFG_PRECINCT1) = p1;
  config.set_budget(budget);
  return config;
}

// Frame-context word w of a frame
uint32_t context_word(const Frame& f, unsigned word) {
  if (word == kSeqWord) return f.sequence;
  if (word < model::kConfigWords) return f.config.words[word];
  return 0;
}

void put32(std::vector<uint8_t>& bytes, size_t offset, uint32_t value) {
  for (int i = 0; i < 4; ++i) bytes[offset + i] = static_cast<uint8_t>(value >> (8 * i));
}

uint64_t tie_frames = 0;

// Slope of a block that holds the one pass given, with the block's weight; false without a group
bool one_pass_group(model::RateBlock block, int layers, const model::RatePass& pass, model::RateGroup& group) {
  block.passes = {pass};
  const std::vector<model::RateGroup> groups = model::hull_groups(block, layers, 0);
  if (groups.size() != 1) return false;
  group = groups[0];
  return true;
}

// One pass for a block whose weighted slope lands in [low, high] and, when position is 0 to 31,
// at that position in its bin. The pass is built from the log2 map: a distortion S of top bit e
// and next five bits m at plane p has L(S 4^p) = 256 (e + 2p) + T[m].
bool tie_pass(const model::RateBlock& block, int layers, Rng& rng, int low, int high, int position,
              model::RatePass& pass, model::RateGroup& group) {
  for (int attempt = 0; attempt < 200; ++attempt) {
    const int plane = static_cast<int>(rng.below(11));
    const uint32_t length = 200 + static_cast<uint32_t>(rng.below(3800));
    const int64_t offset = 512 * plane - model::log2_domain(length) + block.weight;
    const int e = 5 + static_cast<int>(rng.below(18));
    for (unsigned m = 0; m < 32; ++m) {
      const int64_t slope = 256 * e + model::log2_domain(32 + m) - 256 * 5 + offset;
      if (slope < low || slope > high) continue;
      if (position >= 0 && ((slope + 32768) & 31) != position) continue;
      pass = model::RatePass{length, static_cast<int64_t>(32 + m) << (e - 5), plane};
      if (one_pass_group(block, layers, pass, group) && group.slope == slope) return true;
    }
  }
  return false;
}

// Two blocks a < b keep one pass each, and the budget keeps exactly one of them. Going up, a's
// slope is the top of bin k and b's is in bin k + 1, so b alone is kept; a slope one higher
// puts a into bin k + 1, where a goes first in frame order. Going down, both are in bin k + 1
// with a at its bottom, so a is kept; a slope one lower leaves b alone above the cut.
bool make_tie(Frame& f, Rng& rng, fj::AxiMem& memory, int layers) {
  const size_t n = f.blocks.size();
  if (n < 2) return false;
  for (int attempt = 0; attempt < 20; ++attempt) {
    const size_t a = rng.below(n - 1);
    const size_t b = a + 1 + rng.below(n - 1 - a);
    const bool up = rng.chance(0.5);
    model::RatePass pass_a, pass_b;
    model::RateGroup group_a, group_b;
    if (!tie_pass(f.blocks[a], layers, rng, -30000, 30000, up ? 31 : 0, pass_a, group_a)) continue;
    const int base = ((group_a.slope + 32768) & ~31) - 32768;  // bottom of a's bin
    const int low = up ? base + 32 : base + 1;
    if (!tie_pass(f.blocks[b], layers, rng, low, low + 30, -1, pass_b, group_b)) continue;

    model::RateBlock& block_a = f.blocks[a];
    model::RateBlock& block_b = f.blocks[b];
    block_a.passes = {pass_a};
    block_b.passes = {pass_b};
    block_a.layer_passes = {};
    block_b.layer_passes = {};
    int64_t empty = 0;
    for (const model::RateBlock& block : f.blocks) empty += model::empty_block_units(block, layers);
    const int64_t target = std::max(group_a.cost, group_b.cost) + std::min(group_a.cost, group_b.cost) / 2;
    const uint32_t budget = static_cast<uint32_t>(f.fixed_bytes + (target + empty + 6) / 7);
    const model::RateResult result = model::allot_frame(f.blocks, budget, f.fixed_bytes, layers);
    const bool keeps_a = result.kept[a] == 1 && result.kept[b] == 0;
    const bool keeps_b = result.kept[a] == 0 && result.kept[b] == 1;
    if (result.budget_failed || (up ? !keeps_b : !keeps_a)) {
      block_a.passes.clear();
      block_b.passes.clear();
      continue;
    }

    for (const size_t k : {a, b}) {
      const model::RatePass& pass = f.blocks[k].passes[0];
      std::vector<uint8_t> record(kRecordBytes - 64, 0);
      put32(record, 0, 1u | static_cast<uint32_t>(pass.plane + 1) << 6 |
                           static_cast<uint32_t>(f.blocks[k].zero_planes & 31) << 11 |
                           (f.block_overflow[k] ? 1u << 30 : 0) | 1u << 31);
      put32(record, 8, f.index_of[k] | f.tile_of[k] << 16);
      put32(record, 80, pass.length | 1u << 16 | static_cast<uint32_t>(pass.plane) << 17);
      put32(record, 84, static_cast<uint32_t>(static_cast<int32_t>(pass.distortion)));
      memory.load(f.record_addr[k], record);
      f.coded_bytes += pass.length;
    }
    f.config.set_budget(budget);
    ++tie_frames;
    return true;
  }
  return false;
}

// Cumulative selected passes of each layer, whole planes from the top, never above the coded
// count, and the last configured layer's count repeated above it
std::array<int, 4> layer_counts(Rng& rng, unsigned count, unsigned layers) {
  std::array<int, 4> counts{};
  const int planes = static_cast<int>((count + 2) / 3);
  int taken = 0;
  for (unsigned l = 0; l < 4; ++l) {
    if (l < layers) taken = std::min(planes, taken + static_cast<int>(rng.below(static_cast<uint64_t>(planes) + 1)) / 2);
    if (l + 1 == layers && rng.chance(0.3)) taken = std::max(taken, planes - 1);
    counts[l] = std::min(static_cast<int>(count), taken == 0 ? 0 : 3 * taken - 2);
  }
  return counts;
}

// Lengths of the long passes of a kLblock block after its seven short ones
uint32_t lblock_length(Rng& rng, unsigned k) {
  static const uint32_t kFirst[] = {15, 20, 130};
  if (k < 7) return 1 + static_cast<uint32_t>(rng.below(7));
  if (k < 10) return kFirst[k - 7];
  return 8 + static_cast<uint32_t>(rng.below(600));
}

// True when a pass from first to kept needs more length bits than every pass before it and 3
bool raises_lblock(const model::RateBlock& block, int first, int kept) {
  int bits = 3;
  for (int k = 0; k < kept; ++k) {
    const int needed = model::length_bits(block.passes[static_cast<size_t>(k)].length);
    if (k >= first && needed > bits) return true;
    bits = std::max(bits, needed);
  }
  return false;
}

// Moves a frame to a budget, between its empty cost and its full cost, at which the second fill
// of the model adds a pass that raises Lblock, if there is one
void raising_budget(Frame& f, Rng& rng) {
  const int layers = static_cast<int>(f.shape.layers);
  int64_t empty = 0, full = 0;
  for (const model::RateBlock& block : f.blocks) {
    empty += model::empty_block_units(block, layers);
    for (const model::RateGroup& g : model::hull_groups(block, layers, 0)) full += g.cost;
  }
  constexpr int kSteps = 200;
  std::vector<uint32_t> raising;
  for (int step = 1; step < kSteps; ++step) {
    const int64_t budget = f.fixed_bytes + (empty + full * step / kSteps) / 7;
    const model::RateResult result = model::allot_frame(f.blocks, budget, f.fixed_bytes, layers);
    if (result.budget_failed || !result.trimmed) continue;
    for (size_t b = 0; b < f.blocks.size(); ++b) {
      if (raises_lblock(f.blocks[b], result.kept_first[b], result.kept[b])) {
        raising.push_back(static_cast<uint32_t>(budget));
        break;
      }
    }
  }
  if (raising.empty()) return;
  f.config.set_budget(raising[rng.below(raising.size())]);
  f.result = model::allot_frame(f.blocks, f.config.budget(), f.fixed_bytes, layers);
  f.status = f.result.budget_failed ? kStatusBudget : kStatusOk;
}

// Codestream bytes of the frame with each block keeping the given passes, from the packet
// model: layer l sends the smaller of its selected count and the kept count, the last layer
// the kept count
int64_t codestream_bytes(const Frame& f, const std::vector<int>& kept) {
  int64_t packet_bytes = 0;
  for (size_t t = 0; t < f.layouts.size(); ++t) {
    const size_t first = f.tile_first[t];
    const size_t count = f.layouts[t].blocks.size();
    std::vector<std::vector<fj_model::CodedPass>> passes(count);
    std::vector<model::PacketBlock> blocks(count);
    for (size_t b = 0; b < count; ++b) {
      const model::RateBlock& block = f.blocks[first + b];
      for (const model::RatePass& pass : block.passes) {
        fj_model::CodedPass coded;
        coded.length = static_cast<int>(pass.length);
        passes[b].push_back(coded);
      }
      blocks[b].zero_planes = block.zero_planes;
      for (unsigned l = 0; l < model::kMaxLayers; ++l) {
        const bool last = l + 1 >= f.shape.layers;
        blocks[b].layer_passes[l] = last ? kept[first + b] : std::min(block.layer_passes[l], kept[first + b]);
      }
      blocks[b].passes = &passes[b];
    }
    packet_bytes += model::tile_packet_bytes(f.layouts[t], blocks, static_cast<int>(f.shape.layers),
                                             static_cast<model::Progression>(f.shape.order));
  }
  return f.fixed_bytes - f.packets + packet_bytes;
}

// Blocks, records and the expected result of one frame
void build_frame(Frame& f, Rng& rng, fj::AxiMem& memory, Fill fill, uint32_t budget, bool budget_from_cost) {
  f.config = make_config(f.shape, budget);
  const model::ImageGeometry image = model::config_geometry(f.config);
  model::CodingParams coding;
  coding.levels = static_cast<int>(f.shape.levels);
  coding.block_log2 = f.shape.block32 ? 5 : 6;
  model::PrecinctExponents exponents{};
  for (int r = 0; r < 6; ++r) exponents[r] = f.shape.precincts[r];

  model::CodestreamParams params;
  params.image = image;
  params.levels = coding.levels;
  params.block_log2 = coding.block_log2;
  params.layers = static_cast<int>(f.shape.layers);
  params.reversible = !f.shape.filter97;
  params.order = static_cast<model::Progression>(f.shape.order);
  params.tile_parts = f.shape.tile_parts;
  params.steps = f.shape.steps;
  params.precincts = exponents;

  const uint32_t per_block = kRecordBytes + 3u * (1u << (2 * coding.block_log2));
  uint32_t tile_base = f.coded_base;
  int64_t packets = 0;
  int64_t tile_parts = 0;
  f.tiles = static_cast<uint32_t>(image.tile_count());
  for (int64_t t = 0; t < image.tile_count(); ++t) {
    const model::TileGeometry geometry = model::tile_geometry(image, coding, t);
    const model::TileLayout layout = model::tile_layout(image, geometry, coding.block_log2, exponents);
    packets += static_cast<int64_t>(layout.precincts.size()) * params.layers;
    f.layouts.push_back(layout);
    f.tile_first.push_back(f.blocks.size());
    tile_parts += model::tile_part_count(layout, params.layers, params.order, params.tile_parts);
    for (size_t b = 0; b < layout.blocks.size(); ++b) {
      model::RateBlock block;
      block.tree_levels = layout.blocks[b].tree_levels;
      block.first_of_precinct = layout.blocks[b].first_of_precinct;
      const int subband = model::subband_number(layout.blocks[b].resolution, layout.blocks[b].band);
      block.weight = model::subband_weight(f.shape.filter97, params.levels, layout.blocks[b].resolution,
                                           static_cast<int>(layout.blocks[b].band), f.shape.steps[subband]);
      block.zero_planes = static_cast<int>(rng.below(20));
      unsigned planes = fill == Fill::kEmpty && rng.chance(0.7) ? 0 : static_cast<unsigned>(rng.below(17));
      if (fill == Fill::kLblock) planes = 4 + static_cast<unsigned>(rng.below(5));
      unsigned count = planes == 0 ? 0 : 3 * planes - 2;
      if (rng.chance(0.1) && fill != Fill::kLblock) count = static_cast<unsigned>(rng.below(47));
      if (fill == Fill::kTie) count = 0;
      block.layer_passes = layer_counts(rng, count, f.shape.layers);
      unsigned kept_end = count;
      if ((fill == Fill::kNoKeptEnd || rng.chance(0.05)) && count > 0) kept_end = static_cast<unsigned>(rng.below(count));
      const bool overflow = rng.chance(0.03);
      f.overflow = f.overflow || overflow;

      std::vector<uint8_t> record(kRecordBytes - 64, 0);
      put32(record, 0, count | (planes & 31) << 6 | (block.zero_planes & 31) << 11 | (overflow ? 1u << 30 : 0) | 1u << 31);
      uint32_t layer_word = 0;
      for (unsigned l = 0; l < 4; ++l) layer_word |= static_cast<uint32_t>(block.layer_passes[l]) << (8 * l);
      put32(record, 4, layer_word);
      put32(record, 8, static_cast<uint32_t>(b) | static_cast<uint32_t>(t) << 16);
      int top = static_cast<int>(planes) - 1;
      const double scale = std::exp2(rng.below(8));
      for (unsigned k = 0; k < count; ++k) {
        const int plane = std::max(0, k == 0 ? top : top - static_cast<int>((k + 2) / 3));
        const unsigned type = k == 0 ? 0 : (k - 1) % 3 == 0 ? 1 : (k - 1) % 3 == 1 ? 2 : 0;
        uint32_t length = 1 + static_cast<uint32_t>(rng.below(rng.chance(0.2) ? 60000 : 300) * scale / 16);
        if (fill == Fill::kShortLength && rng.chance(0.3)) length = 1 + static_cast<uint32_t>(rng.below(3));
        if (fill == Fill::kLblock) length = lblock_length(rng, k);
        length = std::min<uint32_t>(length, 65535);
        int64_t s = static_cast<int64_t>(rng.below(1 << 22)) - (rng.chance(0.15) ? (1 << 21) : 0);
        if (rng.chance(0.05)) s = -static_cast<int64_t>(rng.below(1 << 23));
        if (rng.chance(0.05)) s = (1 << 23) - 1;
        if (rng.chance(0.05)) s = 0;
        if (fill == Fill::kLblock) {
          // distortion per byte falls by about a fifth a pass; S counts in 4^p
          const int lowest = std::max(0, top - static_cast<int>((count + 1) / 3));
          const double per_byte = std::ldexp(0.8 + 0.4 * static_cast<double>(rng.below(100)) / 100, 16) * std::pow(0.8, k);
          s = std::max<int64_t>(1, std::llround(length * per_byte / std::ldexp(1.0, 2 * (plane - lowest))));
        }
        const bool kept = k < kept_end;
        put32(record, 80 + 8 * k, length | (kept ? 1u << 16 : 0) | static_cast<uint32_t>(plane) << 17 | type << 22);
        put32(record, 84 + 8 * k, static_cast<uint32_t>(static_cast<int32_t>(s)));
        if (k < kept_end) block.passes.push_back(model::RatePass{length, s, plane});
        if (k < kept_end) f.coded_bytes += length;
      }
      const uint32_t address = tile_base + kRecordBytes * static_cast<uint32_t>(b);
      memory.load(address, record);
      f.blocks.push_back(block);
      f.tile_of.push_back(static_cast<uint32_t>(t));
      f.index_of.push_back(static_cast<uint32_t>(b));
      f.tile_last.push_back(b + 1 == layout.blocks.size());
      f.record_addr.push_back(address);
      f.block_overflow.push_back(overflow);
    }
    tile_base += per_block * static_cast<uint32_t>(layout.blocks.size());
  }
  f.tile_parts = tile_parts;
  f.packets = packets;
  f.fixed_bytes = model::fixed_cost_bytes(params, tile_parts, packets);
  if (fill == Fill::kTie && make_tie(f, rng, memory, params.layers)) {
    budget_from_cost = false;
  } else if (budget_from_cost) {
    // budget as a fraction of the full cost, from below the fixed costs up
    int64_t full = 0, empty = 0;
    for (const model::RateBlock& block : f.blocks) {
      empty += model::empty_block_units(block, params.layers);
      for (const model::RateGroup& g : model::hull_groups(block, params.layers, 0)) full += g.cost;
    }
    const int64_t total = f.fixed_bytes + (full + empty + 6) / 7;
    const int64_t low = f.fixed_bytes - 20;
    int64_t pick = low + static_cast<int64_t>(rng.below(static_cast<uint64_t>(std::max<int64_t>(1, total + 10 - low))));
    if (f.cost_fraction >= 0)
      pick = f.fixed_bytes + static_cast<int64_t>((static_cast<double>(empty) + f.cost_fraction * full) / 7);
    if (f.over_budget > 0) pick = static_cast<int64_t>(static_cast<double>(total) / f.over_budget);
    f.config.set_budget(static_cast<uint32_t>(std::max<int64_t>(0, pick)));
  }
  f.result = model::allot_frame(f.blocks, f.config.budget(), f.fixed_bytes, params.layers);
  if (f.poisoned || f.read_error) f.status = kStatusAxi;
  else if (f.result.budget_failed) f.status = kStatusBudget;
  else f.status = kStatusOk;
}

// Frame-context reads with random ready, data ContextReadLatency cycles after the request
class Context : public fj::Agent {
 public:
  Context(Top& top, Rng rng) : top_(top), rng_(rng) {}
  void set_frames(std::deque<Frame*>* frames) { frames_ = frames; }
  void drive(const Tick& tick) override {
    top_.ctx_req_ready = !tick.in_reset && rng_.chance(0.7);
    top_.ctx_rsp_valid = 0;
    top_.ctx_rsp_data = 0;
    if (!pending_.empty() && pending_.front().due == tick.cycle) {
      top_.ctx_rsp_valid = 1;
      top_.ctx_rsp_data = pending_.front().data;
      pending_.pop_front();
    }
  }
  void commit(const Tick& tick) override {
    if (tick.in_reset || !top_.ctx_req_valid || !top_.ctx_req_ready) return;
    uint32_t data = 0;
    for (Frame* f : *frames_) {
      if (f->channel == top_.ctx_req_channel && f->context == top_.ctx_req_context) data = context_word(*f, top_.ctx_req_word);
    }
    pending_.push_back({tick.cycle + kContextLatency, data});
  }
  void reset() override { pending_.clear(); }

 private:
  struct Response {
    uint64_t due;
    uint32_t data;
  };
  Top& top_;
  Rng rng_;
  std::deque<Frame*>* frames_ = nullptr;
  std::deque<Response> pending_;
};

// Frame source and the checks of every output
class Bench : public fj::Agent {
 public:
  Bench(Top& top, fj::Checker& checker, Rng rng, fj::AxiMem& memory)
      : top_(top), checker_(checker), rng_(rng), memory_(memory) {}
  std::deque<Frame*> queue;    // offered, in order
  std::deque<Frame*> decided;  // waiting for keeps and feedback
  double decided_stall = 0.3;
  double keep_stall = 0.3;
  double completion_stall = 0.3;
  double completion_axi = 0.2;
  bool present_now = false;
  uint64_t cycle = 0;

  void drive(const Tick& tick) override {
    cycle = tick.cycle;
    drive_events(tick);
    Frame* f = offered();
    // a frame's clip events all come before the frame is offered, as the front end raises them
    top_.coded_valid = f != nullptr && f->clip_events == 0 && (!tick.in_reset || present_now);
    if (f) {
      top_.coded_channel = f->channel;
      top_.coded_context = f->context;
      top_.coded_tile_count = f->tiles;
      top_.coded_base = f->coded_base;
      top_.coded_poisoned = f->poisoned;
      if (f->offered_cycle == UINT64_MAX) f->offered_cycle = tick.cycle;
    }
    top_.decided_ready = !tick.in_reset && !rng_.chance(decided_stall);
    top_.keep_ready = !tick.in_reset && !rng_.chance(keep_stall);

    // Completions leave in decision order within a channel, and a frame once offered stays offered
    if (!completing_) completing_ = next_completion();
    top_.completion_valid = !tick.in_reset && completing_ != nullptr;
    top_.completion_ready = !tick.in_reset && !rng_.chance(completion_stall);
    if (completing_) {
      top_.completion_channel = completing_->channel;
      top_.completion_status = completing_->completion_axi ? kStatusAxi : kStatusOk;
    }
  }

  void commit(const Tick& tick) override {
    if (tick.in_reset) {
      checker_.check(!top_.coded_ready, "frame_coded ready in reset");
      return;
    }
    present_now = false;
    for (unsigned i = 0; i < kEventSources; ++i) {
      if (event_frame_[i] && (top_.event_valid >> i & 1u)) {
        event_frame_[i]->clip_events--;
        ++clip_events;
      }
    }
    Frame* f = offered();
    if (f && top_.coded_valid && top_.coded_ready) {
      f->accepted_cycle = tick.cycle;
      next_offer_++;
    }
    if (top_.decided_valid && top_.decided_ready) on_decided();
    // tile_last is data of the keep, so it is checked for X only with keep_valid
    if (top_.keep_valid && unknown) checker_.check(!unknown("keep_tile_last"), "keep_tile_last unknown with keep_valid");
    if (top_.keep_valid && top_.keep_ready) on_keep();
    if (top_.completion_valid && top_.completion_ready && completing_) {
      completing_->completed = true;
      if (completing_->keeps < expected_keeps(*completing_)) ++early_completions;
      completing_->complete_cycle = tick.cycle;
      completing_ = nullptr;
    }
    if (top_.feedback_valid) on_feedback();
    if (top_.poison_valid) on_poison();
  }

  void reset() override {
    event_frame_.fill(nullptr);
    queue.clear();
    decided.clear();
    next_offer_ = 0;
    completing_ = nullptr;
  }

  void add(Frame* f) {
    f->offered_cycle = UINT64_MAX;
    queue.push_back(f);
  }
  bool idle() const {
    for (const Frame* f : queue)
      if (!f->fed_back) return false;
    return true;
  }
  uint64_t decisions = 0;
  uint64_t keeps = 0;
  uint64_t poisons = 0;
  uint64_t axi_completions = 0;
  uint64_t axi_overrides = 0;       // OK frames reported with AXI from their completion
  uint64_t early_completions = 0;   // completions ahead of the frame's last block keep
  uint64_t clip_events = 0;
  uint64_t other_events = 0;
  uint64_t clip_decisions = 0;
  uint64_t clear_decisions = 0;
  std::function<bool(const char*)> unknown;

 private:
  Frame* offered() { return next_offer_ < queue.size() ? queue[next_offer_] : nullptr; }

  // Clip events of frames not yet offered, on random sources and sometimes on several in one
  // cycle, among coder-overflow events without the clip bit for any frame context
  void drive_events(const Tick& tick) {
    uint32_t valid = 0, clip = 0, overflow = 0, channels = 0, contexts = 0;
    event_frame_.fill(nullptr);
    for (unsigned i = 0; i < kEventSources && !tick.in_reset; ++i) {
      unsigned channel = 0, context = 0;
      std::vector<Frame*> waiting;
      for (size_t k = next_offer_; k < queue.size(); ++k)
        if (queue[k]->clip_events > 0) waiting.push_back(queue[k]);
      if (!waiting.empty() && rng_.chance(0.3)) {
        Frame* f = waiting[rng_.below(waiting.size())];
        // two sources may name one frame in a cycle, but never more events than it has left
        unsigned taken = 0;
        for (unsigned j = 0; j < i; ++j) taken += event_frame_[j] == f ? 1 : 0;
        if (taken >= f->clip_events) continue;
        event_frame_[i] = f;
        channel = f->channel;
        context = f->context;
        clip |= 1u << i;
        overflow |= (rng_.chance(0.2) ? 1u : 0u) << i;
      } else if (rng_.chance(0.05)) {
        channel = static_cast<unsigned>(rng_.below(8));
        context = static_cast<unsigned>(rng_.below(2));
        overflow |= 1u << i;
        ++other_events;
      } else {
        continue;
      }
      valid |= 1u << i;
      channels |= channel << (3 * i);
      contexts |= context << i;
    }
    top_.event_valid = valid;
    top_.event_clip = clip;
    top_.event_overflow = overflow;
    top_.event_channel = channels;
    top_.event_context = contexts;
  }

  // The oldest decided frame of some channel whose completion is due
  Frame* next_completion() {
    uint32_t waiting = 0;
    for (Frame* d : decided) {
      if (d->completed) continue;
      const uint32_t bit = 1u << d->channel;
      if (!(waiting & bit) && d->complete_after <= cycle) return d;
      waiting |= bit;
    }
    return nullptr;
  }

  Frame* first_undecided() {
    for (Frame* f : queue)
      if (!f->decided) return f;
    return nullptr;
  }

  void on_decided() {
    Frame* f = first_undecided();
    ++decisions;
    if (!checker_.check(f != nullptr && f->accepted_cycle != 0, "decision without a frame")) return;
    checker_.check(decided.empty() || decided.back()->keeps == expected_keeps(*decided.back()),
                   "decision of a frame before the last frame's block keeps");
    checker_.check(top_.decided_channel == f->channel && top_.decided_context == f->context,
                   "decision for channel %u context %u, expected %u %u", top_.decided_channel, top_.decided_context,
                   f->channel, f->context);
    checker_.check(top_.decided_status == f->status, "frame seq %u: status %u, expected %u", f->sequence,
                   top_.decided_status, f->status);
    checker_.check(top_.decided_tile_count == f->tiles && top_.decided_coded_base == f->coded_base,
                   "decision carries tile count %u base %08x", top_.decided_tile_count, top_.decided_coded_base);
    const bool overflow = f->status == kStatusAxi && f->poisoned ? false : f->overflow;
    if (!f->read_error)
      checker_.check(top_.decided_coder_overflow == overflow, "frame seq %u: coder_overflow %u, expected %u",
                     f->sequence, top_.decided_coder_overflow, overflow);
    checker_.check(top_.decided_clip == f->clip, "frame seq %u (channel %u context %u, status %u): clip %u, expected %u",
                   f->sequence, f->channel, f->context, f->status, top_.decided_clip, f->clip);
    ++(f->clip ? clip_decisions : clear_decisions);
    f->decided = true;
    // Some completions come before the frame's last block keep, most after it
    f->completion_axi = rng_.chance(completion_axi);
    f->complete_after = cycle + 1 + (rng_.chance(0.3) ? rng_.below(20) : rng_.below(600));
    if (f->completion_axi) ++axi_completions;
    decided.push_back(f);
    // the second read starts after the decision, so an error set now hits it alone
    if (f->late_error)
      memory_.config().errors.push_back({f->record_addr[f->late_block], 16, fj::kAxiSlvErr, true, false});
  }

  size_t expected_keeps(const Frame& f) const { return f.status == kStatusOk ? f.blocks.size() : 0; }

  void on_keep() {
    ++keeps;
    Frame* f = nullptr;
    for (Frame* d : decided)
      if (d->keeps < expected_keeps(*d)) {
        f = d;
        break;
      }
    if (!checker_.check(f != nullptr, "block keep with no OK frame waiting")) return;
    const size_t b = f->keeps++;
    checker_.check(top_.keep_channel == f->channel && top_.keep_context == f->context, "keep of the wrong frame");
    checker_.check(top_.keep_tile_index == f->tile_of[b] && top_.keep_block_index == f->index_of[b],
                   "keep %zu: tile %u block %u, expected tile %u block %u", b, top_.keep_tile_index,
                   top_.keep_block_index, f->tile_of[b], f->index_of[b]);
    checker_.check(top_.keep_tile_last == f->tile_last[b], "keep %zu: tile_last %u", b, top_.keep_tile_last);
    // a trimmed frame reads twice after the decision, and a failure in the first of them
    // leaves every block without a pass
    const bool lost = f->late_error && (f->result.trimmed || b >= f->late_block);
    checker_.check(top_.keep_error == lost, "frame seq %u block %zu: error %u, expected %u", f->sequence, b,
                   top_.keep_error, lost);
    const int expected = lost ? 0 : f->result.kept[b];
    f->seen_kept[b] = static_cast<int>(top_.keep_kept);
    if (f->keeps == f->blocks.size()) check_codestream(*f);
    checker_.check(top_.keep_kept == static_cast<unsigned>(expected),
                   "frame seq %u block %zu (tile %u block %u, %zu passes): kept %u, expected %d", f->sequence, b,
                   f->tile_of[b], f->index_of[b], f->blocks[b].passes.size(), top_.keep_kept, expected);
    if (top_.keep_kept != static_cast<unsigned>(expected) && reported_++ < 3) {
      int64_t above = 0, at = 0;
      for (const model::RateGroup& g : f->result.groups) {
        if (model::slope_bin(g.slope) > f->result.cut_bin) above += g.cost;
        if (model::slope_bin(g.slope) == f->result.cut_bin) at += g.cost;
      }
      std::printf("  cut bin %d (above %lld, at %lld) allotment %lld full %lld U1 %lld, second cut bin %d, used %lld, "
                  "K1 %d Ka %d:",
                  f->result.cut_bin, static_cast<long long>(above), static_cast<long long>(at),
                  static_cast<long long>(f->result.allotment), static_cast<long long>(f->result.full_cost),
                  static_cast<long long>(f->result.first_used), f->result.second_cut_bin,
                  static_cast<long long>(f->result.used), f->result.trimmed ? f->result.kept_first[b] : -1,
                  f->result.trimmed ? f->result.kept_above[b] : -1);
      const int layers = static_cast<int>(f->shape.layers);
      for (const model::RateGroup& g : model::hull_groups(f->blocks[b], layers, 0))
        std::printf(" [%d,%d) bin %d cost %lld X %lld", g.first_pass, g.end_pass, model::slope_bin(g.slope),
                    static_cast<long long>(g.cost),
                    static_cast<long long>(model::exact_block_units(f->blocks[b], g.end_pass, layers)));
      std::printf("\n");
    }
  }
  int reported_ = 0;

 public:
  uint64_t streams_checked = 0;

 private:
  // Invariants of the kept counts seen, apart from the model: every block keeps a prefix of its
  // passes, ending where one of its groups ends, and the codestream that the packet model builds
  // from them stays within the final bytes reported and within the budget
  void check_codestream(const Frame& f) {
    for (size_t b = 0; b < f.blocks.size(); ++b) {
      const int kept = f.seen_kept[b];
      bool at_end = kept == 0;
      for (const model::RateGroup& g : model::hull_groups(f.blocks[b], static_cast<int>(f.shape.layers), 0))
        at_end = at_end || g.end_pass == kept;
      checker_.check(kept <= static_cast<int>(f.blocks[b].passes.size()) && at_end,
                     "frame seq %u block %zu: kept %d of %zu passes is not a whole number of groups", f.sequence, b,
                     kept, f.blocks[b].passes.size());
    }
    const int64_t bytes = codestream_bytes(f, f.seen_kept);
    const int64_t final_bytes = f.fixed_bytes + (f.result.empty_units + f.result.used + 6) / 7;
    checker_.check(bytes <= static_cast<int64_t>(f.config.budget()),
                   "frame seq %u: codestream of %" PRId64 " bytes over its budget of %u", f.sequence, bytes,
                   f.config.budget());
    if (!f.late_error)
      checker_.check(bytes <= final_bytes, "frame seq %u: codestream of %" PRId64 " bytes above the final bytes %" PRId64,
                     f.sequence, bytes, final_bytes);
    ++streams_checked;
  }

  void on_feedback() {
    Frame* f = nullptr;
    for (Frame* d : decided)
      if (!d->fed_back && d->channel == top_.feedback_channel) {
        f = d;
        break;
      }
    if (!checker_.check(f != nullptr, "feedback of channel %u without a decided frame", top_.feedback_channel)) return;
    checker_.check(f->keeps == expected_keeps(*f), "feedback before the frame's last block keep");
    checker_.check(f->completed && f->complete_cycle < cycle, "frame seq %u: feedback before its completion",
                   f->sequence);
    checker_.check(top_.feedback_channel == f->channel && top_.feedback_sequence == f->sequence,
                   "feedback of channel %u seq %u, expected %u %u", top_.feedback_channel, top_.feedback_sequence,
                   f->channel, f->sequence);
    const unsigned status = f->late_error || f->completion_axi ? kStatusAxi : f->status;
    if (f->completion_axi && f->status == kStatusOk && !f->late_error) ++axi_overrides;
    checker_.check(top_.feedback_status == status, "feedback status %u, expected %u", top_.feedback_status, status);
    uint64_t coded = status == kStatusAxi ? 0 : static_cast<uint64_t>(f->fixed_bytes) + f->coded_bytes;
    uint64_t final_bytes = 0;
    if (status == kStatusOk) {
      final_bytes = static_cast<uint64_t>(f->fixed_bytes) +
                    static_cast<uint64_t>((f->result.empty_units + f->result.used + 6) / 7);
      checker_.check(final_bytes <= f->config.budget(), "model: final bytes %" PRIu64 " above the budget", final_bytes);
    }
    checker_.check(top_.feedback_coded_bytes == coded, "frame seq %u: coded_bytes %u, expected %" PRIu64, f->sequence,
                   top_.feedback_coded_bytes, coded);
    checker_.check(top_.feedback_final_bytes == final_bytes, "frame seq %u: final_bytes %u, expected %" PRIu64,
                   f->sequence, top_.feedback_final_bytes, final_bytes);
    f->fed_back = true;
    f->done_cycle = cycle;
  }

  void on_poison() {
    ++poisons;
    Frame* f = decided.empty() ? nullptr : decided.back();
    checker_.check(f != nullptr && (f->read_error || f->late_error), "poison pulse for a frame without a read error");
    if (f) checker_.check(top_.poison_channel == f->channel && top_.poison_context == f->context, "poison of the wrong frame");
  }

  Top& top_;
  fj::Checker& checker_;
  Rng rng_;
  fj::AxiMem& memory_;
  size_t next_offer_ = 0;
  Frame* completing_ = nullptr;
  std::array<Frame*, kEventSources> event_frame_{};
};

struct Harness {
  fj::Sim<Top>& sim;
  fj::AxiMem& memory;
  Context& context;
  Bench& bench;
  Rng rng;
  std::deque<std::unique_ptr<Frame>> frames;
  std::deque<Frame*> live;
  uint32_t next_base = 0x100000;
  uint32_t sequence = 0;
  uint64_t blocks_decided = 0;
  uint64_t cycles_deciding = 0;
  // budget of the next frame, from its costs (see Frame)
  double next_fraction = -1;
  double next_over = 0;

  Frame* frame(const Shape& shape, Fill fill, uint32_t budget, bool from_cost, bool poisoned = false,
               bool read_error = false) {
    frames.emplace_back(new Frame);
    Frame* f = frames.back().get();
    f->shape = shape;
    // The context agent answers by channel and context, so no two frames of a run may share them
    std::vector<uint32_t> free_pairs;
    for (uint32_t pair = 0; pair < 16; ++pair) {
      bool used = false;
      for (Frame* other : live) used = used || (other->channel == pair / 2 && other->context == pair % 2);
      if (!used) free_pairs.push_back(pair);
    }
    sim.check(!free_pairs.empty(), "more than 16 frames in one run");
    const uint32_t pair = free_pairs.empty() ? 0 : free_pairs[rng.below(free_pairs.size())];
    f->channel = pair / 2;
    f->context = pair % 2;
    f->sequence = sequence++;
    f->coded_base = next_base;
    f->poisoned = poisoned;
    f->read_error = read_error;
    f->cost_fraction = next_fraction;
    f->over_budget = next_over;
    next_fraction = -1;
    next_over = 0;
    f->clip = rng.chance(0.4);
    f->clip_events = f->clip ? 1 + static_cast<unsigned>(rng.below(4)) : 0;
    build_frame(*f, rng, memory, fill, budget, from_cost);
    f->seen_kept.assign(f->blocks.size(), 0);
    if (f->status == kStatusOk) {
      const int64_t bytes = codestream_bytes(*f, f->result.kept);
      sim.check(bytes <= static_cast<int64_t>(f->config.budget()),
                "model: frame seq %u codes %" PRId64 " bytes over its budget of %u", f->sequence, bytes,
                f->config.budget());
    }
    next_base += static_cast<uint32_t>(f->blocks.size()) * 12800 + 4096;
    if (next_base > 0x30000000) next_base = 0x100000;
    if (read_error && !f->blocks.empty()) {
      const size_t b = rng.below(f->blocks.size());
      memory.config().errors.push_back({f->record_addr[b], 16, rng.chance(0.5) ? fj::kAxiSlvErr : fj::kAxiDecErr, true, false});
    }
    live.push_back(f);
    bench.add(f);
    return f;
  }

  bool run(const char* what) {
    const uint64_t start = sim.cycle();
    const bool ok = sim.run_until([&] { return bench.idle(); });
    if (!ok) {
      sim.error("%s: frames not finished", what);
      return false;
    }
    size_t blocks = 0;
    for (Frame* f : live) blocks += f->status == kStatusOk ? f->blocks.size() : 0;
    blocks_decided += blocks;
    cycles_deciding += sim.cycle() - start;
    std::printf("rate: %s: %zu frames, %zu blocks kept, %" PRIu64 " cycles\n", what, live.size(), blocks,
                sim.cycle() - start);
    live.clear();
    bench.queue.clear();
    bench.decided.clear();
    bench.reset();
    memory.config().errors.clear();
    return true;
  }
};

// Code-blocks of a frame of this shape, over every tile
size_t block_count(const Shape& s) {
  const model::EncoderConfig config = make_config(s, 0);
  const model::ImageGeometry image = model::config_geometry(config);
  model::CodingParams coding;
  coding.levels = static_cast<int>(s.levels);
  coding.block_log2 = s.block32 ? 5 : 6;
  model::PrecinctExponents exponents{};
  for (int r = 0; r < 6; ++r) exponents[r] = s.precincts[r];
  size_t blocks = 0;
  for (int64_t t = 0; t < image.tile_count(); ++t) {
    const model::TileGeometry geometry = model::tile_geometry(image, coding, t);
    blocks += model::tile_layout(image, geometry, coding.block_log2, exponents).blocks.size();
  }
  return blocks;
}

// Step fields mostly in the usual range of exponents, with the ends of both fields
std::array<uint16_t, 16> random_steps(Rng& rng) {
  std::array<uint16_t, 16> steps{};
  for (auto& step : steps) {
    const unsigned pick = static_cast<unsigned>(rng.below(8));
    const unsigned exponent = static_cast<unsigned>(pick == 0 ? rng.below(10) : pick == 1 ? 23 + rng.below(9) : 10 + rng.below(13));
    const unsigned choice = static_cast<unsigned>(rng.below(8));
    const unsigned mantissa = choice == 0 ? 0 : choice == 1 ? 2047 : static_cast<unsigned>(rng.below(2048));
    step = static_cast<uint16_t>(exponent << 11 | mantissa);
  }
  return steps;
}

Shape random_shape_once(Rng& rng, bool small) {
  Shape s;
  s.format = static_cast<unsigned>(rng.below(3));
  s.levels = static_cast<unsigned>(rng.below(6));
  s.block32 = rng.chance(0.5);
  s.layers = 1 + static_cast<unsigned>(rng.below(4));
  s.order = static_cast<unsigned>(rng.below(5));
  s.tile_parts = rng.chance(0.5);
  s.filter97 = rng.chance(0.5);
  s.steps = random_steps(rng);
  const unsigned max_side = small ? 80 : 300;
  s.width = 8 + static_cast<unsigned>(rng.below(max_side));
  s.height = 8 + static_cast<unsigned>(rng.below(max_side / 2));
  s.image_x = rng.chance(0.5) ? static_cast<unsigned>(rng.below(40)) : 0;
  s.image_y = rng.chance(0.5) ? static_cast<unsigned>(rng.below(40)) : 0;
  s.tile_x = s.image_x ? static_cast<unsigned>(rng.below(s.image_x + 1)) : 0;
  s.tile_y = s.image_y ? static_cast<unsigned>(rng.below(s.image_y + 1)) : 0;
  s.tile_width = rng.chance(0.5) ? s.width + s.image_x : 16 + static_cast<unsigned>(rng.below(std::min(1000u, s.width + 20)));
  s.tile_height = rng.chance(0.5) ? s.height + s.image_y : 16 + static_cast<unsigned>(rng.below(s.height + 20));
  // the first tile must reach the image
  if (s.tile_x + s.tile_width <= s.image_x) s.tile_width = s.image_x - s.tile_x + 1 + s.tile_width;
  if (s.tile_y + s.tile_height <= s.image_y) s.tile_height = s.image_y - s.tile_y + 1 + s.tile_height;
  // at most about four tiles a side, so a frame stays within a few thousand blocks
  s.tile_width = std::max(s.tile_width, (s.width + s.image_x - s.tile_x + 3) / 4);
  s.tile_height = std::max(s.tile_height, (s.height + s.image_y - s.tile_y + 3) / 4);
  s.tile_width = std::min(s.tile_width, 1024u);
  s.tile_height = std::min(s.tile_height, 2048u);
  if (rng.chance(0.4)) {
    for (unsigned r = 0; r < 6; ++r) {
      const unsigned low = r == 0 ? 0 : 1;
      const unsigned x = low + static_cast<unsigned>(rng.below(8 - low));
      const unsigned y = low + static_cast<unsigned>(rng.below(8 - low));
      s.precincts[r] = static_cast<uint8_t>(x | y << 4);
    }
  }
  return s;
}

// Small precincts make blocks of a few samples, so shapes are drawn again until the frame
// keeps to a few thousand blocks and the run to its cycle budget
Shape random_shape(Rng& rng, bool small) {
  const size_t limit = small ? 400 : 2500;
  for (;;) {
    const Shape s = random_shape_once(rng, small);
    if (block_count(s) <= limit) return s;
  }
}

}  // namespace

int main(int argc, char** argv) {
  fj::Sim<Top> sim("rate_unit", argc, argv, 3000000);
  Top& top = sim.top();
  Rng& rng = sim.rng();
  uint64_t short_run = 0;
  sim.plusarg("short", short_run);

  fj::AxiMemConfig config;
  config.max_latency = short_run ? 60 : 400;
  config.reorder_ids = true;
  fj::AxiMem memory(FJ_AXI_PORTS(top), sim.checker(), rng.fork(1), config);
  Context context(top, rng.fork(2));
  Bench bench(top, sim.checker(), rng.fork(3), memory);
  bench.unknown = [&sim](const char* port) { return sim.unknown(port); };
  Harness h{sim, memory, context, bench, rng.fork(4)};
  context.set_frames(&h.live);
  sim.add(context);
  sim.add(bench);
  sim.add(memory);
  sim.reset(10);

  // One small frame, a reset while a frame is read, and a frame offered in the
  // first cycle after the reset
  const auto reset_phase = [&](bool small) {
    Shape shape = random_shape(h.rng, true);
    h.frame(shape, Fill::kFull, 1u << 30, false);
    h.frame(random_shape(h.rng, small), Fill::kFull, 0, true);
    sim.step(50 + h.rng.below(small ? 300 : 2000));
    std::printf("rate: reset at cycle %" PRIu64 "\n", sim.cycle());
    sim.assert_reset();
    sim.step(3 + h.rng.below(8));
    h.live.clear();
    memory.config().errors.clear();
    Frame* after = h.frame(random_shape(h.rng, true), Fill::kFull, 0, true);
    // offered in the first cycle, so it has no clip event to wait for
    after->clip = false;
    after->clip_events = 0;
    bench.present_now = true;
    sim.release_reset();
    const uint64_t first_cycle = sim.cycle();
    if (!h.run("after a reset in mid-frame")) return false;
    sim.check(after->offered_cycle == first_cycle - 1 || after->offered_cycle == first_cycle,
              "the frame after reset was offered in cycle %" PRIu64 ", not %" PRIu64, after->offered_cycle, first_cycle);
    return true;
  };

  Shape first;
  first.format = 0;
  first.width = 40;
  first.height = 30;
  first.tile_width = 40;
  first.tile_height = 30;
  first.levels = 1;
  h.frame(first, Fill::kFull, 1u << 30, false);
  if (!h.run("small frame")) return sim.finish();
  if (short_run) {
    reset_phase(true);
    return sim.finish();
  }

  // Budget above the full cost: nothing is trimmed
  for (int i = 0; i < 3; ++i) h.frame(random_shape(h.rng, false), Fill::kFull, 0x7fffffffu, false);
  if (!h.run("lossless budgets")) return sim.finish();

  // A sweep of budgets over one geometry, from below the fixed costs to the full cost
  {
    Shape shape = random_shape(h.rng, false);
    shape.format = 1;
    shape.levels = 3;
    while (block_count(shape) > 1500) {
      shape = random_shape(h.rng, false);
      shape.format = 1;
      shape.levels = 3;
    }
    for (int i = 0; i < 8; ++i) h.frame(shape, Fill::kFull, 0, true);
    if (!h.run("budget sweep")) return sim.finish();
  }

  // Short passes and then long ones, one to four layers, budgets from the empty cost to the full
  // cost, so cuts fall where the long passes raise Lblock
  uint64_t second_fill_blocks = 0;
  uint64_t second_fill_raises = 0;
  for (unsigned layers = 1; layers <= 4; ++layers) {
    Shape shape;
    shape.width = 64 + static_cast<unsigned>(h.rng.below(64));
    shape.height = 48 + static_cast<unsigned>(h.rng.below(32));
    shape.tile_width = shape.width;
    shape.tile_height = shape.height;
    shape.levels = 2;
    shape.block32 = true;
    shape.layers = layers;
    shape.order = static_cast<unsigned>(h.rng.below(5));
    constexpr int kSweep = 6;
    for (int i = 0; i < kSweep; ++i) {
      h.next_fraction = 0.1 + 0.8 * (i + 0.05 * static_cast<double>(h.rng.below(20))) / kSweep;
      Frame* f = h.frame(shape, Fill::kLblock, 0, true);
      // every other frame moves to a budget at which the model's second fill raises Lblock
      if (i % 2 == 1) raising_budget(*f, h.rng);
      if (f->status != kStatusOk || !f->result.trimmed) continue;
      for (size_t b = 0; b < f->blocks.size(); ++b) {
        const int first = f->result.kept_first[b];
        const int kept = f->result.kept[b];
        second_fill_blocks += kept > first;
        second_fill_raises += kept > first && raises_lblock(f->blocks[b], first, kept);
      }
    }
    if (!h.run("Lblock sweep")) return sim.finish();
  }
  std::printf("rate: the second fill extends %" PRIu64 " blocks of the Lblock sweep, %" PRIu64
              " of them with a pass that raises Lblock\n",
              second_fill_blocks, second_fill_raises);
  sim.check(second_fill_raises > 0, "the Lblock sweep never has the second fill raise Lblock");

  // Frames of several tiles whose passes cost 1.5 times the budget
  for (int i = 0; i < 3; ++i) {
    Shape shape;
    do {
      shape = random_shape(h.rng, false);
      shape.tile_width = std::max({16u, shape.image_x - shape.tile_x + 1, (shape.width + shape.image_x - shape.tile_x + 1) / 2});
      shape.tile_height = std::max({16u, shape.image_y - shape.tile_y + 1, (shape.height + shape.image_y - shape.tile_y + 1) / 2});
    } while (block_count(shape) > 1500);
    h.next_over = 1.5;
    Frame* f = h.frame(shape, Fill::kFull, 0, true);
    std::printf("rate: %u tiles, %zu blocks, budget %u bytes\n", f->tiles, f->blocks.size(), f->config.budget());
  }
  if (!h.run("tiles at 1.5 times the budget")) return sim.finish();

  // Random shapes: tiles, block sizes, levels, precincts, empty blocks, early kept ends
  const Fill fills[] = {Fill::kFull, Fill::kNoKeptEnd, Fill::kEmpty, Fill::kShortLength};
  for (int round = 0; round < 6; ++round) {
    bench.decided_stall = 0.1 * static_cast<double>(h.rng.below(8));
    bench.keep_stall = 0.1 * static_cast<double>(h.rng.below(8));
    memory.config().max_latency = 50 + static_cast<unsigned>(h.rng.below(351));
    for (int i = 0; i < 3; ++i) h.frame(random_shape(h.rng, false), fills[h.rng.below(4)], 0, true);
    if (!h.run("random shapes")) return sim.finish();
  }

  // Irreversible frames at every level count, trimmed, so the subband weights move the cut
  for (unsigned levels = 0; levels <= 5; ++levels) {
    for (int i = 0; i < 2; ++i) {
      Shape shape = random_shape(h.rng, false);
      shape.levels = levels;
      shape.filter97 = true;
      while (block_count(shape) > 2500) {
        shape = random_shape(h.rng, false);
        shape.levels = levels;
        shape.filter97 = true;
      }
      h.frame(shape, i == 0 ? Fill::kFull : fills[h.rng.below(4)], 0, true);
    }
    if (!h.run("weights")) return sim.finish();
  }

  // Slope ties at bin edges between blocks of different subbands
  {
    const uint64_t before = tie_frames;
    for (int round = 0; round < 3; ++round) {
      for (int i = 0; i < 4; ++i) {
        Shape shape = random_shape(h.rng, true);
        shape.filter97 = true;
        h.frame(shape, Fill::kTie, 0, true);
      }
      if (!h.run("slope ties")) return sim.finish();
    }
    std::printf("rate: %" PRIu64 " frames with a slope tie at a bin edge\n", tie_frames - before);
    sim.check(tie_frames - before >= 6, "only %" PRIu64 " of 12 frames could be given a slope tie", tie_frames - before);
  }

  // Tile-parts in every progression order, with budgets near the fixed costs
  for (unsigned order = 0; order < 5; ++order) {
    for (int i = 0; i < 2; ++i) {
      Shape shape = random_shape(h.rng, true);
      shape.order = order;
      shape.tile_parts = true;
      shape.layers = 1 + static_cast<unsigned>(h.rng.below(4));
      Frame* f = h.frame(shape, Fill::kFull, 0, true);
      std::printf("rate: %s, %u layers, %u tiles, %" PRId64 " tile-parts, fixed %" PRId64 " bytes\n",
                  kOrderNames[order], shape.layers, f->tiles, f->tile_parts, f->fixed_bytes);
    }
    if (!h.run("tile-parts")) return sim.finish();
  }

  // Throughput: one trimmed frame of full blocks at the worst-case latency
  {
    Shape shape;
    shape.format = 1;
    shape.width = 320;
    shape.height = 192;
    shape.tile_width = 320;
    shape.tile_height = 192;
    shape.levels = 2;
    shape.block32 = true;
    bench.decided_stall = 0;
    bench.keep_stall = 0;
    memory.config().min_latency = 400;
    memory.config().max_latency = 400;
    Frame* f = h.frame(shape, Fill::kFull, 0, false);
    const int64_t low = f->result.fixed_bytes + f->result.empty_units / 7 + 1;
    const int64_t full = f->fixed_bytes + static_cast<int64_t>(f->coded_bytes);
    f->config.set_budget(static_cast<uint32_t>(low + (full - low) / 2));
    f->result = model::allot_frame(f->blocks, f->config.budget(), f->fixed_bytes, static_cast<int>(shape.layers));
    f->status = f->result.budget_failed ? kStatusBudget : kStatusOk;
    sim.check(f->result.trimmed && !f->result.budget_failed, "the throughput frame is not trimmed");
    const uint64_t start = sim.cycle();
    if (!h.run("throughput")) return sim.finish();
    std::printf("rate: %.1f cycles per block over every read at a latency of 400 cycles\n",
                static_cast<double>(sim.cycle() - start) / static_cast<double>(f->blocks.size()));
    memory.config().min_latency = 1;
  }

  // Poisoned frames and read errors
  h.frame(random_shape(h.rng, true), Fill::kFull, 0, true, true, false);
  h.frame(random_shape(h.rng, true), Fill::kFull, 0, true, false, true);
  h.frame(random_shape(h.rng, true), Fill::kFull, 0, true);
  if (!h.run("errors")) return sim.finish();

  // A record read that fails after the decision only, on a frame that keeps every pass and on a
  // trimmed one
  for (const bool trimmed : {false, true}) {
    const uint64_t poisons = bench.poisons;
    h.next_fraction = trimmed ? 0.5 : -1;
    Frame* f = h.frame(random_shape(h.rng, true), Fill::kFull, 1u << 30, trimmed);
    f->late_error = f->status == kStatusOk && !f->blocks.empty();
    f->late_block = f->blocks.empty() ? 0 : h.rng.below(f->blocks.size());
    h.frame(random_shape(h.rng, true), Fill::kFull, 0, true);
    if (!h.run(trimmed ? "error after the decision of a trimmed frame" : "error in the second read")) return sim.finish();
    sim.check(bench.poisons == poisons + (f->late_error ? 1 : 0), "%" PRIu64 " poison pulses for an error after the decision",
              bench.poisons - poisons);
  }

  reset_phase(false);

  std::printf("rate: %" PRIu64 " completions with AXI, %" PRIu64 " of them on OK frames, %" PRIu64
              " completions ahead of the last block keep\n",
              bench.axi_completions, bench.axi_overrides, bench.early_completions);
  sim.check(bench.axi_overrides > 0 && bench.early_completions > 0,
            "no OK frame completed with AXI, or no completion came ahead of its frame's keeps");
  std::printf("rate: %" PRIu64 " clip events, %" PRIu64 " other events, %" PRIu64 " frames decided with CLIP and %" PRIu64
              " without\n",
              bench.clip_events, bench.other_events, bench.clip_decisions, bench.clear_decisions);
  sim.check(bench.clip_decisions > 0 && bench.clear_decisions > 0, "no frame decided with CLIP, or none without");

  if (h.blocks_decided > 0)
    std::printf("rate: %" PRIu64 " blocks decided in %" PRIu64 " cycles\n", h.blocks_decided, h.cycles_deciding);
  return sim.finish();
}
