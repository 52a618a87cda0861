// fj_cbuild on fj_mem: spill, read-back into the slots, fill ports and coder reads against the model,
// with the block partition of the model's packet layout, precincts included
#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <tuple>
#include <vector>

#include "Vfj_cbuild_tb.h"
#include "axi_mem.h"
#include "context_port.h"
#include "fj_model_dwt.h"
#include "fj_model_frame.h"
#include "fj_model_spill.h"
#include "fj_model_t2.h"
#include "sim.h"
#include "verilated.h"

namespace {

using Top = Vfj_cbuild_tb;
using fj::Rng;
using fj::Tick;
using fj::cbuild::QuantSetting;
namespace model = fj::model;

constexpr unsigned kChannels = 8;
constexpr unsigned kSlots = 24;
constexpr unsigned kCoders = 6;
constexpr unsigned kFillPorts = 2;
constexpr uint64_t kSlotReadLatency = 3;
constexpr unsigned kSlotColumns = 64;
constexpr unsigned kCoefBits = 18;
constexpr unsigned kSlotCoefBits = 17;
constexpr unsigned kClipBit = 6;  // events_t, LSB first: done, config, budget, axi, ring, overflow, clip
constexpr int32_t kCoefMax = (1 << (kCoefBits - 1)) - 1;
constexpr int32_t kCoefMin = -(1 << (kCoefBits - 1));
constexpr uint64_t kRecordBytes = 512;
constexpr unsigned kSpillClient = 0;
constexpr unsigned kReadbackClient = 1;

enum Format : unsigned { kFormatMono = 0, kFormatYuv444 = 1, kFormatYuv422 = 2 };
enum Pattern { kNoise, kSmooth, kFlat, kLarge, kSparse };

const char* pattern_name(Pattern pattern) {
  switch (pattern) {
    case kNoise: return "noise";
    case kSmooth: return "smooth";
    case kFlat: return "flat";
    case kLarge: return "large";
    case kSparse: return "sparse";
  }
  return "?";
}

// Slot coefficient {sign, magnitude[15:0]}, clipped, zero with sign 0
uint32_t slot_coefficient(int32_t value) {
  bool clipped = false;
  const uint32_t word = model::pack_coefficient(value, &clipped);
  return (word >> 1) & 0x1ffff;
}

unsigned bit_length(uint32_t value) {
  unsigned bits = 0;
  while (value) {
    ++bits;
    value >>= 1;
  }
  return bits;
}

int32_t sign_extend(uint64_t value, unsigned width) {
  const uint64_t sign = 1ull << (width - 1);
  value &= (sign << 1) - 1;
  return static_cast<int32_t>(static_cast<int64_t>(value ^ sign) - static_cast<int64_t>(sign));
}

struct CoefBeat {
  int32_t first;
  int32_t second;
  bool second_valid;
  unsigned component;
  unsigned resolution;
  unsigned band;
  unsigned x;
  unsigned y;
  bool row_last;
  bool band_last;
  bool tile_last;
};

struct TileSpec {
  unsigned channel = 0;
  unsigned context = 0;
  unsigned tile_index = 0;
  bool first_tile = true;
  bool last_tile = true;
  Format format = kFormatMono;
  int levels = 5;
  int block_log2 = 6;
  int depth = 10;
  int64_t x0 = 0;
  int64_t y0 = 0;
  int64_t width = 0;
  int64_t height = 0;
  Pattern pattern = kNoise;
  bool write_error = false;  // an error range on part of its coefficient area
  bool read_error = false;
  bool irreversible = false;  // 9/7: coefficients are 18-bit words, quantized with the frame's steps
  QuantSetting quant;
};

struct Tile;

// What a block must look like in its slot, and what was seen of it
struct Block {
  Tile* tile = nullptr;
  const model::CodeBlock* geometry = nullptr;
  std::vector<uint16_t> addresses;  // in-block slot words
  std::vector<uint64_t> words;      // same order
  unsigned num_planes = 0;
  int64_t coefficients = 0;

  int slot = -1;
  int port = -1;
  bool started = false;
  bool filled = false;
  uint64_t fill_cycle = 0;
  std::vector<uint64_t> beats;
  bool coded = false;
};

struct Tile {
  TileSpec spec;
  std::string label;
  model::TileGeometry geometry;
  model::CoefficientArea area;
  uint64_t coef_base = 0;
  uint64_t coded_base = 0;
  uint64_t area_bytes = 0;
  std::vector<CoefBeat> beats;
  std::vector<std::unique_ptr<Block>> blocks;
  int64_t coefficients = 0;
  bool beats_wait_for_command = false;

  unsigned blocks_filled = 0;
  unsigned blocks_coded = 0;
  unsigned done_pulses = 0;
  uint64_t command_cycle = 0;
  uint64_t last_beat_cycle = 0;
  uint64_t done_cycle = 0;
  bool poisoned() const { return spec.write_error || spec.read_error; }
  bool finished() const { return done_pulses > 0 && blocks_coded == blocks.size(); }
};

// Beats of every subband in raster order, merged in runs drawn at random
void make_beats(Tile& tile, const std::vector<model::Decomposition>& components, Rng& rng) {
  std::vector<std::vector<CoefBeat>> lists;
  for (size_t c = 0; c < components.size(); ++c) {
    for (const model::SubbandCoefficients& subband : components[c].subbands) {
      const model::SampleArray& values = subband.values;
      const int64_t width = values.width();
      const int64_t height = values.height();
      if (width == 0 || height == 0) continue;
      std::vector<CoefBeat> list;
      for (int64_t y = 0; y < height; ++y) {
        for (int64_t x = 0; x < width; x += 2) {
          CoefBeat beat{};
          beat.second_valid = x + 1 < width;
          beat.first = values.at(values.area.x0 + x, values.area.y0 + y);
          beat.second = beat.second_valid ? values.at(values.area.x0 + x + 1, values.area.y0 + y)
                                          : sign_extend(rng.next(), kCoefBits);
          beat.component = static_cast<unsigned>(c);
          beat.resolution = static_cast<unsigned>(subband.resolution);
          beat.band = static_cast<unsigned>(subband.band);
          beat.x = static_cast<unsigned>(x);
          beat.y = static_cast<unsigned>(y);
          beat.row_last = x + 2 >= width;
          beat.band_last = beat.row_last && y + 1 == height;
          list.push_back(beat);
        }
      }
      lists.push_back(std::move(list));
    }
  }

  // mostly interleaved in short runs, sometimes one subband after another
  const bool sequential = rng.chance(0.15);
  const unsigned longest_run = sequential ? 1u << 30 : 1 + static_cast<unsigned>(rng.below(24));
  std::vector<size_t> next(lists.size(), 0);
  size_t remaining = 0;
  for (const auto& list : lists) remaining += list.size();
  while (remaining > 0) {
    uint64_t pick = rng.below(remaining);
    size_t chosen = 0;
    for (size_t i = 0; i < lists.size(); ++i) {
      const size_t left = lists[i].size() - next[i];
      if (pick < left) {
        chosen = i;
        break;
      }
      pick -= left;
    }
    const size_t run = std::min<size_t>(1 + rng.below(longest_run), lists[chosen].size() - next[chosen]);
    for (size_t n = 0; n < run; ++n) tile.beats.push_back(lists[chosen][next[chosen]++]);
    remaining -= run;
  }
  tile.beats.back().tile_last = true;
}

// Tile geometry, the model's coefficients, the expected area and every block's slot words
std::unique_ptr<Tile> make_tile(const TileSpec& spec, uint64_t coef_base, uint64_t coded_base, Rng& rng) {
  auto tile = std::make_unique<Tile>();
  tile->spec = spec;
  tile->coef_base = coef_base;
  tile->coded_base = coded_base;

  model::ImageGeometry image;
  image.xosiz = spec.x0;
  image.yosiz = spec.y0;
  image.xsiz = spec.x0 + spec.width;
  image.ysiz = spec.y0 + spec.height;
  image.xtsiz = image.xsiz;
  image.ytsiz = image.ysiz;
  const unsigned component_count = spec.format == kFormatMono ? 1 : 3;
  for (unsigned c = 0; c < component_count; ++c) {
    model::ComponentSpec component;
    component.xr = (spec.format == kFormatYuv422 && c > 0) ? 2 : 1;
    component.bits = spec.depth;
    image.components.push_back(component);
  }
  model::CodingParams coding;
  coding.levels = spec.levels;
  coding.block_log2 = spec.block_log2;
  tile->geometry = model::tile_geometry(image, coding, 0);

  // blocks shrunk and clipped to the precincts, in the layout's geometric order
  const model::TileLayout layout = model::tile_layout(image, tile->geometry, spec.block_log2, spec.quant.precincts);
  std::vector<model::CodeBlock> blocks;
  for (const model::LayoutBlock& placed : layout.blocks) {
    model::CodeBlock block;
    block.component = placed.component;
    block.resolution = placed.resolution;
    block.band = placed.band;
    block.precinct = static_cast<int>(placed.precinct);
    block.area = placed.area;
    block.geometric_index = static_cast<int64_t>(blocks.size());
    blocks.push_back(block);
  }
  tile->geometry.blocks = std::move(blocks);

  // samples, the model's 5/3 transform, then large coefficients where the pattern asks
  std::vector<model::Decomposition> components;
  const int32_t half = 1 << (spec.depth - 1);
  const int32_t level = static_cast<int32_t>(rng.below(2 * half)) - half;
  for (const model::TileComponent& component : tile->geometry.components) {
    model::SampleArray samples(component.area);
    for (int64_t y = component.area.y0; y < component.area.y1; ++y) {
      for (int64_t x = component.area.x0; x < component.area.x1; ++x) {
        int32_t value = 0;
        switch (spec.pattern) {
          case kNoise:
          case kLarge: value = static_cast<int32_t>(rng.below(2 * half)) - half; break;
          case kSmooth:
            value = static_cast<int32_t>((x * 7 + y * 3) % (2 * half)) - half + static_cast<int32_t>(rng.below(5));
            break;
          case kFlat: value = level; break;
          case kSparse: value = rng.chance(0.002) ? static_cast<int32_t>(rng.below(2 * half)) - half : 0; break;
        }
        samples.at(x, y) = std::max(-half, std::min(half - 1, value));
      }
    }
    components.push_back(model::forward_53(samples, spec.levels));
  }
  if (spec.pattern == kLarge) {
    static const int32_t edges[] = {65535, -65535, 65536, -65536, kCoefMax, kCoefMin, 1, -1, 0, 32768};
    for (model::Decomposition& decomposition : components) {
      for (model::SubbandCoefficients& subband : decomposition.subbands) {
        for (int32_t& value : subband.values.values) {
          if (rng.chance(0.3)) value = static_cast<int32_t>(rng.range(0, kCoefMax - kCoefMin)) + kCoefMin;
          else if (rng.chance(0.05)) value = edges[rng.below(sizeof(edges) / sizeof(edges[0]))];
        }
      }
    }
  }
  // 9/7: the beats carry 18-bit words, and the area holds them quantized by the model
  std::vector<model::Decomposition> quantized = components;
  int64_t quantizer_clips = 0;
  if (spec.irreversible) {
    static const int32_t edges[] = {kCoefMax, kCoefMin, kCoefMin + 1, 65535, -65536, 16384, -16383, 1, -1, 0};
    for (size_t c = 0; c < components.size(); ++c) {
      for (size_t s = 0; s < components[c].subbands.size(); ++s) {
        model::SubbandCoefficients& raw = components[c].subbands[s];
        model::SubbandCoefficients& out = quantized[c].subbands[s];
        const int subband = model::quantizer_subband(raw.resolution, raw.band);
        const uint16_t step = spec.quant.steps[static_cast<size_t>(subband)];
        const int gain = model::quantizer_gain(raw.band);
        for (size_t i = 0; i < raw.values.values.size(); ++i) {
          int32_t& value = raw.values.values[i];
          const uint64_t pick = rng.below(100);
          if (pick < 45) value = static_cast<int32_t>(rng.range(0, kCoefMax - kCoefMin)) + kCoefMin;
          else if (pick < 85)
            value = static_cast<int32_t>(rng.below(1u << (1 + rng.below(17)))) * (rng.chance(0.5) ? -1 : 1);
          else value = edges[rng.below(sizeof(edges) / sizeof(edges[0]))];
          bool clipped = false;
          out.values.values[i] =
              model::quantize_irreversible(value, step, gain, static_cast<int>(spec.quant.guard), &clipped);
          quantizer_clips += clipped ? 1 : 0;
        }
      }
    }
  }
  tile->area = model::spill_tile(tile->geometry, quantized);
  tile->area.clipped += quantizer_clips;
  tile->area_bytes = tile->area.bytes.size();
  make_beats(*tile, components, rng);

  for (const model::CodeBlock& geometry : tile->geometry.blocks) {
    auto block = std::make_unique<Block>();
    block->tile = tile.get();
    block->geometry = &geometry;
    const int64_t width = geometry.area.width();
    const int64_t height = geometry.area.height();
    const std::vector<int32_t> values = model::read_back_block(tile->area, tile->geometry, geometry);
    uint32_t largest = 0;
    for (int32_t value : values) largest = std::max(largest, slot_coefficient(value) & 0xffff);
    block->num_planes = bit_length(largest);
    block->coefficients = width * height;
    tile->coefficients += block->coefficients;
    for (int64_t stripe = 0; stripe * 4 < height; ++stripe) {
      for (int64_t column = 0; column < width; ++column) {
        for (int64_t pair = 0; pair < 2; ++pair) {
          const int64_t upper = stripe * 4 + 2 * pair;
          if (upper >= height) continue;
          const uint64_t high = slot_coefficient(values[static_cast<size_t>(upper * width + column)]);
          const uint64_t low =
              upper + 1 < height ? slot_coefficient(values[static_cast<size_t>((upper + 1) * width + column)]) : 0;
          block->addresses.push_back(static_cast<uint16_t>(((stripe * kSlotColumns) + column) * 2 + pair));
          block->words.push_back(low << kSlotCoefBits | high);
        }
      }
    }
    tile->blocks.push_back(std::move(block));
  }

  std::string precincts;
  for (int r = 0; r <= spec.levels; ++r) {
    char exponents[8];
    std::snprintf(exponents, sizeof(exponents), "%s%02x", r == 0 ? "" : ":", spec.quant.precincts[static_cast<size_t>(r)]);
    precincts += exponents;
  }
  char label[200];
  std::snprintf(label, sizeof(label), "ch%u ctx%u tile %u (%" PRId64 "x%" PRId64 " at %" PRId64 ",%" PRId64
                ", %s, %s, %d levels, %dx%d, precincts %s, %s)",
                spec.channel, spec.context, spec.tile_index, spec.width, spec.height, spec.x0, spec.y0,
                spec.format == kFormatMono ? "mono" : spec.format == kFormatYuv444 ? "4:4:4" : "4:2:2",
                spec.irreversible ? "9/7" : "5/3", spec.levels, 1 << spec.block_log2, 1 << spec.block_log2,
                precincts.c_str(), spec.irreversible ? "quantized words" : pattern_name(spec.pattern));
  tile->label = label;
  return tile;
}

// Everything the agents share: tiles in flight, slot owners, per-channel fill order
struct Bench {
  fj::Checker& checker;
  std::vector<Tile*> tiles;                      // this phase, feed order
  std::array<std::deque<Tile*>, kChannels> order;  // per channel, feed order
  std::array<size_t, kChannels> next_tile{};     // block order cursor per channel
  std::array<size_t, kChannels> next_block{};
  std::array<std::deque<unsigned>, kChannels> grants;  // accepted, not yet named by a fill_start
  std::array<Block*, kSlots> slot_block{};
  std::array<bool, kSlots> slot_granted{};
  std::deque<Block*> ready;                      // filled, waiting for a coder
  std::vector<std::pair<uint64_t, unsigned>> releases;  // slot frees at a cycle

  // knobs
  double coder_gap = 0.0;
  unsigned coder_delay = 0;
  unsigned release_delay = 0;
  bool hold_grants = false;

  // measurement
  int64_t coefficients_filled = 0;
  uint64_t first_fill_cycle = 0;
  uint64_t last_fill_cycle = 0;
  bool any_fill = false;
  std::array<unsigned, kChannels> clip_events{};
  std::set<std::pair<unsigned, unsigned>> spill_poisons;  // (channel, context)
  std::set<std::pair<unsigned, unsigned>> readback_poisons;

  explicit Bench(fj::Checker& check) : checker(check) {}

  void clear() {
    tiles.clear();
    for (auto& queue : order) queue.clear();
    next_tile.fill(0);
    next_block.fill(0);
    for (auto& queue : grants) queue.clear();
    slot_block.fill(nullptr);
    slot_granted.fill(false);
    ready.clear();
    releases.clear();
    coefficients_filled = 0;
    any_fill = false;
    clip_events.fill(0);
    spill_poisons.clear();
    readback_poisons.clear();
  }

  void add(Tile* tile) {
    tiles.push_back(tile);
    order[tile->spec.channel].push_back(tile);
  }

  Tile* tile_at(uint64_t address, uint64_t end) {
    for (Tile* tile : tiles)
      if (address >= tile->coef_base && end <= tile->coef_base + tile->area_bytes) return tile;
    return nullptr;
  }

  Tile* find(unsigned channel, unsigned context, unsigned index) {
    for (Tile* tile : order[channel])
      if (tile->spec.context == context && tile->spec.tile_index == index) return tile;
    return nullptr;
  }

  // The block channel c must fill next
  Block* expected_block(unsigned channel) {
    auto& queue = order[channel];
    while (next_tile[channel] < queue.size() && next_block[channel] >= queue[next_tile[channel]]->blocks.size()) {
      ++next_tile[channel];
      next_block[channel] = 0;
    }
    if (next_tile[channel] >= queue.size()) return nullptr;
    return queue[next_tile[channel]]->blocks[next_block[channel]].get();
  }
};

// Tile commands and coefficient beats, as fj_dwt presents them
class Feeder : public fj::Agent {
 public:
  Feeder(Top& top, Rng rng) : top_(top), rng_(rng) {}

  double command_gap = 0.0;
  double beat_gap = 0.0;
  bool present_now = false;  // the next command goes out in the next cycle
  uint64_t beats_accepted = 0;

  void push(Tile* tile) {
    commands_.push_back(tile);
    beats_.push_back(tile);
    allowed_.push_back(false);
  }
  bool idle() const { return commands_.empty() && !command_tile_ && beats_.empty(); }

  void drive(const Tick& tick) override {
    top_.tile_in_valid = 0;
    top_.coef_in_valid = 0;
    if (tick.in_reset) return;

    // one command after the other
    if (!command_tile_ && !commands_.empty() && (present_now || !rng_.chance(command_gap))) {
      present_now = false;
      command_tile_ = commands_.front();
      commands_.pop_front();
      command_tile_->command_cycle = tick.cycle;
      if (!command_tile_->beats_wait_for_command) allow(command_tile_);
    }
    if (command_tile_) {
      const TileSpec& spec = command_tile_->spec;
      top_.tile_in_valid = 1;
      top_.tile_in_channel = spec.channel;
      top_.tile_in_context = spec.context;
      top_.tile_in_tile_index = spec.tile_index;
      top_.tile_in_first_tile = spec.first_tile;
      top_.tile_in_last_tile = spec.last_tile;
      top_.tile_in_format = spec.format;
      top_.tile_in_mct = 0;
      top_.tile_in_filter = spec.irreversible;
      top_.tile_in_levels = static_cast<unsigned>(spec.levels);
      top_.tile_in_block_32 = spec.block_log2 == 5;
      top_.tile_in_depth = static_cast<unsigned>(spec.depth);
      top_.tile_in_x0 = static_cast<unsigned>(spec.x0);
      top_.tile_in_y0 = static_cast<unsigned>(spec.y0);
      top_.tile_in_x1 = static_cast<unsigned>(spec.x0 + spec.width);
      top_.tile_in_y1 = static_cast<unsigned>(spec.y0 + spec.height);
      top_.tile_in_image_x0 = static_cast<unsigned>(spec.x0);
      top_.tile_in_image_y0 = static_cast<unsigned>(spec.y0);
      top_.tile_in_coef_base = static_cast<uint32_t>(command_tile_->coef_base);
      top_.tile_in_coded_base = static_cast<uint32_t>(command_tile_->coded_base);
    }

    // beats tile by tile, never before the tile's command was presented (or taken, if the tile says so)
    if (!beats_.empty() && allowed_.front() && (holding_beat_ || !rng_.chance(beat_gap))) {
      const CoefBeat& beat = beats_.front()->beats[beat_index_];
      holding_beat_ = true;
      top_.coef_in_valid = 1;
      top_.coef_in_first = static_cast<uint32_t>(beat.first) & ((1u << kCoefBits) - 1);
      top_.coef_in_second = static_cast<uint32_t>(beat.second) & ((1u << kCoefBits) - 1);
      top_.coef_in_second_valid = beat.second_valid;
      top_.coef_in_component = beat.component;
      top_.coef_in_resolution = beat.resolution;
      top_.coef_in_band = beat.band;
      top_.coef_in_x = beat.x;
      top_.coef_in_y = beat.y;
      top_.coef_in_row_last = beat.row_last;
      top_.coef_in_band_last = beat.band_last;
      top_.coef_in_tile_last = beat.tile_last;
    }
  }

  void commit(const Tick& tick) override {
    if (tick.in_reset) return;
    if (top_.tile_in_valid && top_.tile_in_ready) {
      allow(command_tile_);
      command_tile_ = nullptr;
    }
    if (top_.coef_in_valid && top_.coef_in_ready) {
      holding_beat_ = false;
      ++beats_accepted;
      Tile* tile = beats_.front();
      if (++beat_index_ == tile->beats.size()) {
        tile->last_beat_cycle = tick.cycle;
        beats_.pop_front();
        allowed_.pop_front();
        beat_index_ = 0;
      }
    }
  }

  void reset() override {
    commands_.clear();
    beats_.clear();
    allowed_.clear();
    command_tile_ = nullptr;
    holding_beat_ = false;
    present_now = false;
    beat_index_ = 0;
    top_.tile_in_valid = 0;
    top_.coef_in_valid = 0;
  }

 private:
  void allow(Tile* tile) {
    for (size_t i = 0; i < beats_.size(); ++i)
      if (beats_[i] == tile) allowed_[i] = true;
  }

  Top& top_;
  Rng rng_;
  std::deque<Tile*> commands_;
  std::deque<Tile*> beats_;
  std::deque<bool> allowed_;
  Tile* command_tile_ = nullptr;
  size_t beat_index_ = 0;
  bool holding_beat_ = false;
};

// The scheduler's part: a slot for each request, round robin over channels and free slots
class Scheduler : public fj::Agent {
 public:
  Scheduler(Top& top, fj::Checker& checker, Bench& bench, Rng rng)
      : top_(top), checker_(checker), bench_(bench), rng_(rng) {
    set_pool(kSlots);
  }

  unsigned max_delay = 0;
  uint64_t grants = 0;

  void set_pool(unsigned count) {
    free_.clear();
    for (unsigned s = 0; s < count; ++s) free_.push_back(s);
  }

  void drive(const Tick& tick) override {
    top_.grant_valid = 0;
    if (tick.in_reset) return;

    for (auto it = bench_.releases.begin(); it != bench_.releases.end();) {
      if (it->first <= tick.cycle) {
        free_.push_back(it->second);
        it = bench_.releases.erase(it);
      } else {
        ++it;
      }
    }

    const unsigned request = top_.slot_request;
    if (!active_ && !bench_.hold_grants && !free_.empty()) {
      if (wait_ > 0) {
        --wait_;
      } else {
        for (unsigned n = 0; n < kChannels; ++n) {
          const unsigned c = (next_channel_ + n) % kChannels;
          if (!(request >> c & 1)) continue;
          active_ = true;
          channel_ = c;
          slot_ = free_.front();
          free_.pop_front();
          next_channel_ = (c + 1) % kChannels;
          break;
        }
      }
    }
    if (active_) {
      top_.grant_valid = 1;
      top_.grant_channel = channel_;
      top_.grant_slot = slot_;
    } else {
      top_.grant_channel = static_cast<unsigned>(rng_.below(kChannels));
      top_.grant_slot = static_cast<unsigned>(rng_.below(32));
    }
  }

  void commit(const Tick& tick) override {
    const unsigned request = top_.slot_request;
    if (tick.in_reset) {
      if (tick.reset_cycles > 1)
        checker_.check(!top_.grant_ready && request == 0, "cbuild: in reset, grant_ready %d slot_request 0x%02x",
                       top_.grant_ready, request);
      held_ = 0;
      return;
    }

    // a request stays up until its grant
    checker_.check((held_ & ~request) == 0, "cbuild: slot_request 0x%02x dropped channels 0x%02x before their grant",
                   request, held_ & ~request);
    held_ = request;

    if (active_) {
      checker_.check(request >> channel_ & 1, "cbuild: slot_request of channel %u fell while its grant was offered",
                     channel_);
      if (top_.grant_ready) {
        ++grants;
        active_ = false;
        held_ &= ~(1u << channel_);
        checker_.check(!bench_.slot_granted[slot_] && !bench_.slot_block[slot_], "test: slot %u granted twice", slot_);
        bench_.slot_granted[slot_] = true;
        bench_.grants[channel_].push_back(slot_);
        wait_ = max_delay ? static_cast<unsigned>(rng_.below(max_delay + 1)) : 0;
      }
    }
  }

  void reset() override {
    active_ = false;
    wait_ = 0;
    held_ = 0;
    top_.grant_valid = 0;
  }

  size_t free_slots() const { return free_.size(); }

 private:
  Top& top_;
  fj::Checker& checker_;
  Bench& bench_;
  Rng rng_;
  std::deque<unsigned> free_;
  bool active_ = false;
  unsigned channel_ = 0;
  unsigned slot_ = 0;
  unsigned next_channel_ = 0;
  unsigned wait_ = 0;
  unsigned held_ = 0;
};

// Six coders reading every word of their blocks through the slot read ports
class Coders : public fj::Agent {
 public:
  Coders(Top& top, fj::Checker& checker, Bench& bench, Rng rng)
      : top_(top), checker_(checker), bench_(bench), rng_(rng) {}

  uint64_t words_read = 0;

  bool idle() const {
    for (const Coder& coder : coders_)
      if (coder.block) return false;
    return true;
  }

  void drive(const Tick& tick) override {
    uint32_t valid = 0;
    for (unsigned c = 0; c < kCoders; ++c) {
      Coder& coder = coders_[c];
      coder.requested = false;
      if (tick.in_reset) continue;

      // take the oldest filled block
      if (!coder.block && !bench_.ready.empty() && bench_.ready.front()->fill_cycle + coder_wait(c) <= tick.cycle) {
        coder.block = bench_.ready.front();
        bench_.ready.pop_front();
        coder.order.resize(coder.block->addresses.size());
        for (size_t i = 0; i < coder.order.size(); ++i) coder.order[i] = i;
        if (rng_.chance(0.5))
          for (size_t i = coder.order.size(); i > 1; --i) std::swap(coder.order[i - 1], coder.order[rng_.below(i)]);
        coder.next = 0;
        coder.answered = 0;
      }

      if (coder.block && coder.next < coder.order.size() && !rng_.chance(bench_.coder_gap)) {
        valid |= 1u << c;
        set_request(c, static_cast<unsigned>(coder.block->slot), coder.block->addresses[coder.order[coder.next]]);
        coder.requested = true;
      } else {
        set_request(c, static_cast<unsigned>(rng_.below(32)), static_cast<unsigned>(rng_.below(2048)));
      }
    }
    top_.rd_req_valid = valid;
  }

  void commit(const Tick& tick) override {
    for (unsigned c = 0; c < kCoders; ++c) {
      Coder& coder = coders_[c];
      const bool rsp_valid = response_valid(c);
      if (tick.in_reset) continue;

      const bool due = !coder.pending.empty() && coder.pending.front().cycle + kSlotReadLatency == tick.cycle;
      if (!checker_.check(rsp_valid == due, "cbuild: slot_rd[%u] rsp_valid %d in cycle %" PRIu64 ", expected %d",
                          c, rsp_valid, tick.cycle, due)) {
        if (due) coder.pending.pop_front();
      } else if (due) {
        const Pending request = coder.pending.front();
        coder.pending.pop_front();
        const uint64_t data = response_data(c);
        Block& block = *request.block;
        const uint64_t expected = block.words[request.index];
        if (!block.tile->poisoned() && data != expected) {
          const unsigned address = block.addresses[request.index];
          const unsigned stripe = address / 2 / kSlotColumns;
          const unsigned column = address / 2 % kSlotColumns;
          const unsigned row = stripe * 4 + 2 * (address & 1);
          checker_.error("cbuild: %s block %" PRId64 " (c%d r%d %s %" PRId64 "x%" PRId64
                         ") slot %d word %u (column %u rows %u,%u): expected 0x%010" PRIx64 ", seen 0x%010" PRIx64,
                         block.tile->label.c_str(), block.geometry->geometric_index, block.geometry->component,
                         block.geometry->resolution, model::band_name(block.geometry->band),
                         block.geometry->area.width(), block.geometry->area.height(), block.slot, address, column,
                         row, row + 1, expected, data);
        }
        ++words_read;
        if (++coder.answered == coder.order.size()) {
          Block* done = coder.block;
          done->coded = true;
          ++done->tile->blocks_coded;
          bench_.slot_block[done->slot] = nullptr;
          const unsigned delay = bench_.release_delay ? static_cast<unsigned>(rng_.below(bench_.release_delay + 1)) : 0;
          bench_.releases.push_back({tick.cycle + 1 + delay, static_cast<unsigned>(done->slot)});
          coder.block = nullptr;
        }
      }

      if (coder.requested) {
        coder.pending.push_back(Pending{tick.cycle, coder.block, coder.order[coder.next]});
        ++coder.next;
      }
    }
  }

  void reset() override {
    for (Coder& coder : coders_) coder = Coder();
    top_.rd_req_valid = 0;
  }

 private:
  struct Pending {
    uint64_t cycle;
    Block* block;
    size_t index;
  };

  struct Coder {
    Block* block = nullptr;
    std::vector<size_t> order;
    size_t next = 0;
    size_t answered = 0;
    bool requested = false;
    std::deque<Pending> pending;
  };

  unsigned coder_wait(unsigned c) const { return 1 + (bench_.coder_delay ? (c * 37) % (bench_.coder_delay + 1) : 0); }

  void set_request(unsigned c, unsigned slot, unsigned address) {
    const unsigned slot_width = 5;
    const unsigned address_width = 11;
    uint32_t slots = top_.rd_req_slot;
    slots &= ~(((1u << slot_width) - 1) << (slot_width * c));
    slots |= (slot & ((1u << slot_width) - 1)) << (slot_width * c);
    top_.rd_req_slot = slots;
    const unsigned lsb = address_width * c;
    for (unsigned bit = 0; bit < address_width; ++bit) {
      const unsigned index = lsb + bit;
      uint32_t& word = top_.rd_req_addr[index / 32];
      word = (word & ~(1u << (index % 32))) | (uint32_t(address >> bit & 1) << (index % 32));
    }
  }

  bool response_valid(unsigned c) const {
    switch (c) {
      case 0: return top_.rd0_rsp_valid;
      case 1: return top_.rd1_rsp_valid;
      case 2: return top_.rd2_rsp_valid;
      case 3: return top_.rd3_rsp_valid;
      case 4: return top_.rd4_rsp_valid;
      default: return top_.rd5_rsp_valid;
    }
  }

  uint64_t response_data(unsigned c) const {
    switch (c) {
      case 0: return top_.rd0_rsp_data;
      case 1: return top_.rd1_rsp_data;
      case 2: return top_.rd2_rsp_data;
      case 3: return top_.rd3_rsp_data;
      case 4: return top_.rd4_rsp_data;
      default: return top_.rd5_rsp_data;
    }
  }

  Top& top_;
  fj::Checker& checker_;
  Bench& bench_;
  Rng rng_;
  std::array<Coder, kCoders> coders_;
};

// Fill ports, reports and the DRAM traffic of the unit
class Monitor : public fj::Agent {
 public:
  Monitor(Top& top, fj::Checker& checker, Bench& bench) : top_(top), checker_(checker), bench_(bench) {}

  std::array<uint64_t, 16> write_bursts{};
  std::array<uint64_t, 16> read_bursts{};

  void drive(const Tick& tick) override { (void)tick; }

  void commit(const Tick& tick) override {
    if (tick.in_reset) {
      if (tick.reset_cycles > 1) {
        checker_.check(!top_.tile_in_ready && !top_.coef_in_ready, "cbuild: in reset, tile_in_ready %d coef_in_ready %d",
                       top_.tile_in_ready, top_.coef_in_ready);
        checker_.check(!top_.start0_valid && !top_.start1_valid && !top_.fill0_valid && !top_.fill1_valid &&
                           !top_.done_valid && !top_.poison_spill_valid && !top_.poison_readback_valid &&
                           !top_.event_valid,
                       "cbuild: a report valid in reset");
      }
      for (auto& queue : writes_) queue.clear();
      open_.fill(nullptr);
      return;
    }

    on_start(0, tick);
    on_start(1, tick);
    on_fill(0, tick);
    on_fill(1, tick);
    if (top_.done_valid) on_done(tick);
    if (top_.poison_spill_valid) on_poison(top_.poison_spill_channel, top_.poison_spill_context, true);
    if (top_.poison_readback_valid) on_poison(top_.poison_readback_channel, top_.poison_readback_context, false);
    if (top_.event_valid) {
      checker_.check((top_.event_bits & ~(1u << kClipBit)) == 0, "cbuild: event bits 0x%02x besides clip",
                     unsigned(top_.event_bits));
      if (top_.event_bits >> kClipBit & 1) ++bench_.clip_events[top_.event_channel];
    }

    if (top_.m_axi_awvalid && top_.m_axi_awready) on_write_address();
    if (top_.m_axi_bvalid && top_.m_axi_bready) {
      auto& queue = writes_[top_.m_axi_bid];
      if (checker_.check(!queue.empty(), "cbuild: axi b id=%u with no write outstanding", top_.m_axi_bid))
        queue.pop_front();
    }
    if (top_.m_axi_arvalid && top_.m_axi_arready) on_read_address();
  }

  void reset() override {
    for (auto& queue : writes_) queue.clear();
    open_.fill(nullptr);
  }

 private:
  // fill_start fields of port p
  struct Start {
    unsigned channel, context, tile_index, block_index, tile_last_block, slot, component, resolution, band, width,
        height;
    uint64_t record_addr;
  };

  Start start_of(unsigned p) const {
    if (p == 0)
      return Start{top_.start0_channel,    top_.start0_context,   top_.start0_tile_index, top_.start0_block_index,
                   top_.start0_tile_last_block, top_.start0_slot, top_.start0_component, top_.start0_resolution,
                   top_.start0_band,       top_.start0_width,     top_.start0_height,     top_.start0_record_addr};
    return Start{top_.start1_channel,    top_.start1_context,   top_.start1_tile_index, top_.start1_block_index,
                 top_.start1_tile_last_block, top_.start1_slot, top_.start1_component, top_.start1_resolution,
                 top_.start1_band,       top_.start1_width,     top_.start1_height,     top_.start1_record_addr};
  }

  void on_start(unsigned p, const Tick& tick) {
    if (!(p == 0 ? top_.start0_valid : top_.start1_valid)) return;
    const Start seen = start_of(p);
    if (!checker_.check(open_[p] == nullptr, "cbuild: fill_start[%u] while a block is still open on the port", p))
      open_[p] = nullptr;
    if (!checker_.check(seen.channel < kChannels, "cbuild: fill_start[%u] channel %u", p, seen.channel)) return;
    Block* block = bench_.expected_block(seen.channel);
    if (!checker_.check(block != nullptr,
                        "cbuild: fill_start[%u] for channel %u context %u tile %u block %u, with no block left to fill",
                        p, seen.channel, seen.context, seen.tile_index, seen.block_index))
      return;
    const Tile& tile = *block->tile;
    const model::CodeBlock& geometry = *block->geometry;
    ++bench_.next_block[seen.channel];

    unsigned slot = 99;
    if (checker_.check(!bench_.grants[seen.channel].empty(),
                       "cbuild: fill_start[%u] of channel %u before any slot grant to it", p, seen.channel)) {
      slot = bench_.grants[seen.channel].front();
      bench_.grants[seen.channel].pop_front();
    }
    const bool last = static_cast<size_t>(geometry.geometric_index) + 1 == tile.blocks.size();
    const uint64_t record = (tile.coded_base + kRecordBytes * static_cast<uint64_t>(geometry.geometric_index)) &
                            0xffffffffull;
    const bool ok = seen.context == tile.spec.context && seen.tile_index == tile.spec.tile_index &&
                    seen.block_index == geometry.geometric_index && seen.tile_last_block == last &&
                    seen.slot == slot && seen.component == unsigned(geometry.component) &&
                    seen.resolution == unsigned(geometry.resolution) && seen.band == unsigned(geometry.band) &&
                    seen.width == geometry.area.width() && seen.height == geometry.area.height() &&
                    seen.record_addr == record;
    checker_.check(ok,
                   "cbuild: fill_start[%u] of channel %u: expected context %u tile %u block %" PRId64
                   " last %d slot %u c%d r%d band %d %" PRId64 "x%" PRId64 " record 0x%08" PRIx64
                   " (%s), seen context %u tile %u block %u last %u slot %u c%u r%u band %u %ux%u record 0x%08" PRIx64,
                   p, seen.channel, tile.spec.context, tile.spec.tile_index, geometry.geometric_index, last, slot,
                   geometry.component, geometry.resolution, int(geometry.band), geometry.area.width(),
                   geometry.area.height(), record, tile.label.c_str(), seen.context, seen.tile_index,
                   seen.block_index, seen.tile_last_block, seen.slot, seen.component, seen.resolution, seen.band,
                   seen.width, seen.height, seen.record_addr);
    block->started = true;
    block->port = static_cast<int>(p);
    block->slot = static_cast<int>(slot < kSlots ? slot : seen.slot % kSlots);
    if (slot < kSlots) {
      bench_.slot_granted[slot] = false;
      bench_.slot_block[slot] = block;
    }
    open_[p] = block;
    (void)tick;
  }

  void on_fill(unsigned p, const Tick& tick) {
    if (!(p == 0 ? top_.fill0_valid : top_.fill1_valid)) return;
    const uint64_t upper = p == 0 ? top_.fill0_upper : top_.fill1_upper;
    const uint64_t lower = p == 0 ? top_.fill0_lower : top_.fill1_lower;
    const bool end = p == 0 ? top_.fill0_block_end : top_.fill1_block_end;
    const unsigned planes = p == 0 ? top_.fill0_num_planes : top_.fill1_num_planes;
    Block* block = open_[p];
    if (!checker_.check(block != nullptr, "cbuild: fill[%u] beat with no block started on the port", p)) return;
    block->beats.push_back(lower << kSlotCoefBits | upper);
    if (!bench_.any_fill) bench_.first_fill_cycle = tick.cycle;
    bench_.any_fill = true;
    bench_.last_fill_cycle = tick.cycle;
    if (!end) return;

    // the block is complete in its slot
    open_[p] = nullptr;
    block->filled = true;
    block->fill_cycle = tick.cycle;
    bench_.coefficients_filled += block->coefficients;
    Tile& tile = *block->tile;
    ++tile.blocks_filled;
    bench_.ready.push_back(block);
    const model::CodeBlock& geometry = *block->geometry;
    if (tile.poisoned()) return;
    checker_.check(planes == block->num_planes,
                   "cbuild: %s block %" PRId64 " (c%d r%d %s %" PRId64 "x%" PRId64 "): num_planes %u, expected %u",
                   tile.label.c_str(), geometry.geometric_index, geometry.component, geometry.resolution,
                   model::band_name(geometry.band), geometry.area.width(), geometry.area.height(), planes,
                   block->num_planes);
    std::vector<uint64_t> seen = block->beats;
    std::vector<uint64_t> expected = block->words;
    std::sort(seen.begin(), seen.end());
    std::sort(expected.begin(), expected.end());
    checker_.check(seen == expected,
                   "cbuild: %s block %" PRId64 " (c%d r%d %s %" PRId64 "x%" PRId64
                   "): fill beats are not the block's %zu words (%zu beats seen)",
                   tile.label.c_str(), geometry.geometric_index, geometry.component, geometry.resolution,
                   model::band_name(geometry.band), geometry.area.width(), geometry.area.height(), expected.size(),
                   seen.size());
  }

  void on_done(const Tick& tick) {
    Tile* tile = bench_.find(top_.done_channel, top_.done_context, top_.done_tile_index);
    if (!checker_.check(tile != nullptr, "cbuild: readback_done for unknown tile %u of channel %u context %u",
                        top_.done_tile_index, top_.done_channel, top_.done_context))
      return;
    checker_.check(tile->done_pulses++ == 0, "cbuild: second readback_done for %s", tile->label.c_str());
    checker_.check(tile->blocks_filled == tile->blocks.size(),
                   "cbuild: readback_done for %s with %u of %zu blocks in their slots", tile->label.c_str(),
                   tile->blocks_filled, tile->blocks.size());
    tile->done_cycle = tick.cycle;
  }

  void on_poison(unsigned channel, unsigned context, bool spill) {
    bool planned = false;
    for (const Tile* tile : bench_.tiles)
      if (tile->spec.channel == channel && tile->spec.context == context &&
          (spill ? tile->spec.write_error : tile->spec.read_error))
        planned = true;
    checker_.check(planned, "cbuild: poison_%s for channel %u context %u, whose tiles had no %s error",
                   spill ? "spill" : "readback", channel, context, spill ? "write" : "read");
    (spill ? bench_.spill_poisons : bench_.readback_poisons).insert({channel, context});
  }

  void on_write_address() {
    const uint64_t address = top_.m_axi_awaddr;
    const uint64_t end = address + 16 * (uint64_t(top_.m_axi_awlen) + 1);
    ++write_bursts[std::min<unsigned>(top_.m_axi_awlen, 15)];
    checker_.check(top_.m_axi_awid >> 4 == kSpillClient, "cbuild: write id=%u is not the spill client's",
                   top_.m_axi_awid);
    checker_.check(bench_.tile_at(address, end) != nullptr,
                   "cbuild: write 0x%08" PRIx64 "..0x%08" PRIx64 " outside every coefficient area in flight", address,
                   end);
    writes_[top_.m_axi_awid].push_back({address, end});
  }

  void on_read_address() {
    const uint64_t address = top_.m_axi_araddr;
    const uint64_t end = address + 16 * (uint64_t(top_.m_axi_arlen) + 1);
    ++read_bursts[std::min<unsigned>(top_.m_axi_arlen, 15)];
    checker_.check(top_.m_axi_arid >> 4 == kReadbackClient, "cbuild: read id=%u is not the read-back client's",
                   top_.m_axi_arid);
    checker_.check(bench_.tile_at(address, end) != nullptr,
                   "cbuild: read 0x%08" PRIx64 "..0x%08" PRIx64 " outside every coefficient area in flight", address,
                   end);
    for (const auto& queue : writes_)
      for (const auto& write : queue)
        checker_.check(end <= write.first || write.second <= address,
                       "cbuild: read 0x%08" PRIx64 "..0x%08" PRIx64 " while the write 0x%08" PRIx64 "..0x%08" PRIx64
                       " has no response yet",
                       address, end, write.first, write.second);
  }

  Top& top_;
  fj::Checker& checker_;
  Bench& bench_;
  std::array<Block*, kFillPorts> open_{};
  std::array<std::deque<std::pair<uint64_t, uint64_t>>, 64> writes_;
};

struct Harness {
  fj::Sim<Top>& sim;
  fj::AxiMem& memory;
  fj::cbuild::ContextPort<Top>& context_port;
  Feeder& feeder;
  Scheduler& scheduler;
  Coders& coders;
  Monitor& monitor;
  Bench& bench;
  Rng rng;
  std::vector<std::unique_ptr<Tile>> storage;
  uint64_t next_coef = 0x10000000;
  uint64_t next_coded = 0x80000000;
  std::array<unsigned, 2 * kChannels> frame_tiles{};
  unsigned phases = 0;

  void traffic(double gaps, unsigned latency, unsigned grant_delay, unsigned pool) {
    fj::AxiMemConfig& config = memory.config();
    config.min_latency = 1;
    config.max_latency = latency;
    config.awready_stall = config.wready_stall = config.arready_stall = gaps;
    config.rvalid_gap = config.bvalid_gap = gaps;
    feeder.command_gap = gaps;
    feeder.beat_gap = gaps;
    scheduler.max_delay = grant_delay;
    scheduler.set_pool(pool);
    bench.coder_gap = gaps;
    bench.coder_delay = grant_delay;
    bench.release_delay = grant_delay;
    context_port.stall = gaps;
  }

  // The area lands on or off a 4 KiB boundary; tiles of one channel and context make one frame
  Tile* tile(TileSpec spec, bool aligned) {
    unsigned& index = frame_tiles[spec.channel * 2 + spec.context];
    spec.tile_index = index++;
    spec.first_tile = spec.tile_index == 0;
    const uint64_t coef_base = aligned ? next_coef : next_coef + 16 * rng.range(1, 255);
    const uint64_t coded_base = next_coded + 16 * rng.below(64);
    context_port.set(spec.channel, spec.context, spec.quant);
    storage.push_back(make_tile(spec, coef_base, coded_base, rng));
    Tile* made = storage.back().get();
    next_coef = (coef_base + made->area_bytes + 0x1fff) & ~uint64_t{0xfff};
    next_coded += 0x100000;
    made->beats_wait_for_command = rng.chance(0.5);
    return made;
  }

  void mark_last_tiles(const std::vector<Tile*>& tiles) {
    for (size_t i = 0; i < tiles.size(); ++i) {
      bool last = true;
      for (size_t j = i + 1; j < tiles.size(); ++j)
        if (tiles[j]->spec.channel == tiles[i]->spec.channel && tiles[j]->spec.context == tiles[i]->spec.context)
          last = false;
      tiles[i]->spec.last_tile = last;
    }
  }

  void start(const std::vector<Tile*>& tiles) {
    mark_last_tiles(tiles);
    for (Tile* tile : tiles) {
      bench.add(tile);
      feeder.push(tile);
    }
  }

  // Runs the tiles to the end and checks everything the phase owes
  bool run(const std::vector<Tile*>& tiles, const char* what, bool hold = false) {
    const uint64_t start_cycle = sim.cycle();
    int64_t coefficients = 0;
    for (Tile* tile : tiles) coefficients += tile->coefficients;
    start(tiles);
    const uint64_t limit = 200000 + 40 * static_cast<uint64_t>(coefficients);

    // with grants held, every tile is in DRAM before the first block is filled
    if (hold) {
      bench.hold_grants = true;
      sim.run_until([&] {
        return (feeder.idle() && memory.writes_outstanding() == 0) || sim.cycle() - start_cycle > limit;
      });
      sim.step(800);
      bench.hold_grants = false;
    }
    const uint64_t start = start_cycle;
    const auto all_done = [&] {
      for (Tile* tile : tiles)
        if (!tile->finished()) return false;
      return true;
    };
    sim.run_until([&] { return (all_done() && memory.idle() && feeder.idle()) || sim.cycle() - start > limit; });
    sim.step(20);
    const bool done = all_done();
    sim.check(done, "cbuild: %s: tiles unfinished after %" PRIu64 " cycles", what, sim.cycle() - start);
    for (Tile* tile : tiles) {
      if (tile->finished()) continue;
      sim.error("cbuild: %s: %s: %u of %zu blocks filled, %u coded, readback_done %u", what, tile->label.c_str(),
                tile->blocks_filled, tile->blocks.size(), tile->blocks_coded, tile->done_pulses);
    }
    check_phase(what);
    std::printf("cbuild: %s: %zu tiles, %" PRId64 " coefficients, %" PRIu64 " cycles\n", what, tiles.size(),
                coefficients, sim.cycle() - start);
    for (Tile* tile : tiles) std::printf("  %s: %zu blocks\n", tile->label.c_str(), tile->blocks.size());
    ++phases;
    return done;
  }

  void check_phase(const char* what) {
    for (unsigned c = 0; c < kChannels; ++c) {
      sim.check(bench.grants[c].empty(), "cbuild: %s: %zu slot grants to channel %u named by no fill_start", what,
                bench.grants[c].size(), c);
      sim.check(bench.expected_block(c) == nullptr, "cbuild: %s: channel %u has blocks that were never filled", what,
                c);
    }
    sim.check(sim.top().slot_request == 0, "cbuild: %s: slot_request 0x%02x with every block filled", what,
              unsigned(sim.top().slot_request));

    // coefficient areas where the layout defines them
    std::set<std::pair<unsigned, unsigned>> write_errors, read_errors;
    std::array<int64_t, kChannels> clipped{};
    for (Tile* tile : bench.tiles) {
      if (tile->spec.write_error) write_errors.insert({tile->spec.channel, tile->spec.context});
      if (tile->spec.read_error) read_errors.insert({tile->spec.channel, tile->spec.context});
      clipped[tile->spec.channel] += tile->area.clipped;
      if (tile->poisoned()) continue;
      const std::vector<uint8_t> seen = memory.read(tile->coef_base, tile->area_bytes);
      const int64_t region = model::region_bytes(tile->spec.block_log2);
      for (size_t i = 0; i < seen.size(); ++i) {
        if (!tile->area.written[i] || seen[i] == tile->area.bytes[i]) continue;
        const model::CodeBlock& block = tile->geometry.blocks[i / static_cast<size_t>(region)];
        sim.error("cbuild: %s: %s: coefficient area byte %zu (block %" PRId64 " c%d r%d %s, byte %zu of its region): "
                  "expected 0x%02x, seen 0x%02x",
                  what, tile->label.c_str(), i, block.geometric_index, block.component, block.resolution,
                  model::band_name(block.band), i % static_cast<size_t>(region), tile->area.bytes[i], seen[i]);
        break;
      }
    }
    sim.check(bench.spill_poisons == write_errors, "cbuild: %s: poison_spill for %zu frames, expected %zu", what,
              bench.spill_poisons.size(), write_errors.size());
    sim.check(bench.readback_poisons == read_errors, "cbuild: %s: poison_readback for %zu frames, expected %zu", what,
              bench.readback_poisons.size(), read_errors.size());
    int64_t clipped_total = 0;
    unsigned clip_events = 0;
    for (unsigned c = 0; c < kChannels; ++c) {
      clipped_total += clipped[c];
      clip_events += bench.clip_events[c];
    }
    std::printf("cbuild: %s: model clips %" PRId64 ", %u clip events, poison_spill for %zu frames, poison_readback "
                "for %zu frames\n",
                what, clipped_total, clip_events, bench.spill_poisons.size(), bench.readback_poisons.size());
    for (unsigned c = 0; c < kChannels; ++c)
      sim.check((clipped[c] > 0) == (bench.clip_events[c] > 0),
                "cbuild: %s: channel %u: the model clips %" PRId64 " coefficients, %u clip events", what, c,
                clipped[c], bench.clip_events[c]);
  }

  void end_phase() {
    bench.clear();
    frame_tiles.fill(0);
    memory.config().errors.clear();
  }
};

TileSpec spec_of(unsigned channel, unsigned context, int64_t x0, int64_t y0, int64_t width, int64_t height,
                 Format format, int levels, int block_log2, Pattern pattern, int depth = 10) {
  TileSpec spec;
  spec.channel = channel;
  spec.context = context;
  spec.x0 = x0;
  spec.y0 = y0;
  spec.width = width;
  spec.height = height;
  spec.format = format;
  spec.levels = levels;
  spec.block_log2 = block_log2;
  spec.pattern = pattern;
  spec.depth = depth;
  return spec;
}

// Steps of a 9/7 frame. With extremes, subbands 0 to 3 take the ends of the exponent and
// mantissa ranges, subband 4 gives Mb = 16 and subband 5 an Mb below 16.
QuantSetting quant_setting(Rng& rng, unsigned guard, bool extremes) {
  QuantSetting setting;
  setting.guard = guard;
  for (uint16_t& step : setting.steps)
    step = static_cast<uint16_t>(rng.below(32) << 11 | rng.below(2048));
  if (extremes) {
    setting.steps[0] = 0 << 11 | 0;
    setting.steps[1] = 31 << 11 | 2047;
    setting.steps[2] = 0 << 11 | 2047;
    setting.steps[3] = 31 << 11 | 0;
    setting.steps[4] = static_cast<uint16_t>((17 - guard) << 11 | rng.below(2048));
    setting.steps[5] = static_cast<uint16_t>(rng.range(1, 8) << 11 | rng.below(2048));
  }
  return setting;
}

TileSpec irreversible_spec(TileSpec spec, const QuantSetting& setting) {
  spec.irreversible = true;
  spec.quant.guard = setting.guard;
  spec.quant.steps = setting.steps;
  return spec;
}

// Precinct bytes of resolutions 0 to 5 (PPx in bits 3:0, PPy in bits 7:4)
TileSpec precinct_spec(TileSpec spec, const std::array<uint8_t, 6>& precincts) {
  spec.quant.precincts = precincts;
  return spec;
}

// Staging columns a tile needs (the block columns of every non-empty subband, with the
// block width shrunk to the precinct), and its block count
std::pair<int64_t, int64_t> tile_limits(const TileSpec& spec) {
  model::ImageGeometry image;
  image.xosiz = spec.x0;
  image.yosiz = spec.y0;
  image.xsiz = image.xtsiz = spec.x0 + spec.width;
  image.ysiz = image.ytsiz = spec.y0 + spec.height;
  const unsigned component_count = spec.format == kFormatMono ? 1 : 3;
  for (unsigned c = 0; c < component_count; ++c) {
    model::ComponentSpec component;
    component.xr = (spec.format == kFormatYuv422 && c > 0) ? 2 : 1;
    component.bits = spec.depth;
    image.components.push_back(component);
  }
  model::CodingParams coding;
  coding.levels = spec.levels;
  coding.block_log2 = spec.block_log2;
  const model::TileGeometry geometry = model::tile_geometry(image, coding, 0);
  int64_t columns = 0;
  for (const model::TileComponent& component : geometry.components) {
    for (const model::Subband& subband : component.subbands) {
      if (subband.area.empty()) continue;
      const int ppx = spec.quant.precincts[static_cast<size_t>(subband.resolution)] & 0xf;
      const int width = std::min(spec.block_log2, subband.resolution == 0 ? ppx : ppx - 1);
      columns += ((subband.area.x1 + (int64_t{1} << width) - 1) >> width) - (subband.area.x0 >> width);
    }
  }
  const int64_t blocks =
      static_cast<int64_t>(model::tile_layout(image, geometry, spec.block_log2, spec.quant.precincts).blocks.size());
  return {columns, blocks};
}

// Random precinct bytes for resolutions 0 to levels, zero exponents only at resolution 0
std::array<uint8_t, 6> random_precincts(Rng& rng, int levels) {
  std::array<uint8_t, 6> precincts{0xff, 0xff, 0xff, 0xff, 0xff, 0xff};
  for (int r = 0; r <= levels; ++r) {
    const unsigned low = r == 0 ? 0 : 1;
    const unsigned ppx = rng.chance(0.2) ? 15 : static_cast<unsigned>(rng.range(low, 9));
    const unsigned ppy = rng.chance(0.2) ? 15 : static_cast<unsigned>(rng.range(low, 9));
    precincts[static_cast<size_t>(r)] = static_cast<uint8_t>(ppy << 4 | ppx);
  }
  return precincts;
}

// Fill rate at a fixed 400-cycle latency with no backpressure. With held grants the slots wait until
// the tiles are in DRAM, so only read-back limits the rate.
void measure(Harness& h, const std::vector<unsigned>& channels, bool backlog) {
  h.traffic(0.0, 400, 0, kSlots);
  h.memory.config().min_latency = 400;
  std::vector<Tile*> tiles;
  const unsigned per_channel = channels.size() == 1 ? 2 : 1;
  for (unsigned channel : channels)
    for (unsigned n = 0; n < per_channel; ++n)
      tiles.push_back(h.tile(spec_of(channel, 0, 0, 0, 256, 128, kFormatMono, 5, 6, kNoise), true));
  for (Tile* tile : tiles) tile->beats_wait_for_command = false;
  char what[96];
  std::snprintf(what, sizeof(what), "fill rate, %zu channel%s, %s", channels.size(), channels.size() > 1 ? "s" : "",
                backlog ? "tiles spilled before the first grant" : "streaming");
  h.run(tiles, what, backlog);
  const uint64_t cycles = h.bench.last_fill_cycle - h.bench.first_fill_cycle + 1;
  std::printf("cbuild rate: %s: %" PRId64 " coefficients into slots in %" PRIu64
              " cycles from the first to the last fill beat, %.3f coefficients per cycle (%zu 256x128 tiles, "
              "5 levels, 64x64 blocks, latency 400)\n",
              what, h.bench.coefficients_filled, cycles, double(h.bench.coefficients_filled) / double(cycles),
              tiles.size());
  h.end_phase();
}

}  // namespace

int main(int argc, char** argv) {
  fj::Sim<Top> sim("cbuild_unit", argc, argv, 4000000);
  Top& top = sim.top();
  Rng& rng = sim.rng();

  fj::AxiMemConfig config;
  config.max_latency = 400;
  config.reorder_ids = true;
  config.interleave_reads = sim.seed() % 2 == 0;
  config.clients.push_back({"spill", 0, 15, 0, 0});
  config.clients.push_back({"read-back", 16, 31, 0, 0});

  Bench bench(sim.checker());
  fj::AxiMem memory(FJ_AXI_PORTS(top), sim.checker(), rng.fork(1), config);

  Feeder feeder(top, rng.fork(2));
  Scheduler scheduler(top, sim.checker(), bench, rng.fork(3));
  Coders coders(top, sim.checker(), bench, rng.fork(4));
  Monitor monitor(top, sim.checker(), bench);
  Rng harness_rng = rng.fork(5);
  fj::cbuild::ContextPort<Top> context_port(top, sim.checker(), rng.fork(6));
  // the monitor sees the handshakes before the memory model takes the edge
  sim.add(feeder);
  sim.add(scheduler);
  sim.add(coders);
  sim.add(monitor);
  sim.add(memory);
  sim.add(context_port);
  Harness h{sim, memory, context_port, feeder, scheduler, coders, monitor, bench, harness_rng};
  context_port.require_frames = true;
  sim.reset(10);

  // Resets in mid-traffic, then sends a tile from the first cycle after reset.
  // The small variant uses small tiles and a shorter latency.
  const auto reset_phase = [&](bool small) {
    const unsigned latency = small ? 100 : 400;
    h.traffic(0.2, latency, 4, kSlots);
    std::vector<Tile*> before;
    if (small) {
      before.push_back(h.tile(spec_of(2, 1, 0, 0, 64, 32, kFormatMono, 2, 5, kNoise), true));
      before.push_back(h.tile(spec_of(3, 1, 1, 1, 40, 32, kFormatMono, 1, 5, kNoise), false));
    } else {
      before.push_back(h.tile(spec_of(2, 1, 0, 0, 128, 64, kFormatYuv444, 3, 5, kNoise), true));
      before.push_back(h.tile(spec_of(3, 1, 1, 1, 96, 64, kFormatMono, 5, 6, kNoise), false));
    }
    h.start(before);
    const size_t blocks = before[0]->blocks.size() + before[1]->blocks.size();
    const unsigned target = 1 + static_cast<unsigned>(h.rng.below(blocks / 2));
    sim.run_until([&] { return before[0]->blocks_filled + before[1]->blocks_filled >= target; });
    sim.step(h.rng.below(200));
    std::printf("cbuild: reset at cycle %" PRIu64 " with %u of %zu blocks filled\n", sim.cycle(),
                before[0]->blocks_filled + before[1]->blocks_filled,
                before[0]->blocks.size() + before[1]->blocks.size());
    sim.assert_reset();
    sim.step(3 + h.rng.below(10));
    h.end_phase();
    h.traffic(0.2, latency, 4, kSlots);
    sim.release_reset();
    const uint64_t first_cycle = sim.cycle();
    std::vector<Tile*> after;
    if (small) {
      after.push_back(h.tile(spec_of(2, 1, 1, 0, 40, 24, kFormatMono, 2, 5, kNoise), false));
    } else {
      after.push_back(h.tile(spec_of(2, 1, 1, 0, 80, 50, kFormatMono, 2, 5, kNoise), false));
      after.push_back(h.tile(spec_of(3, 0, 0, 0, 64, 40, kFormatYuv422, 1, 6, kSmooth), true));
    }
    after.front()->beats_wait_for_command = false;
    feeder.present_now = true;
    if (!h.run(after, "after a reset in mid-traffic")) return false;
    sim.check(after.front()->command_cycle == first_cycle, "test: the first tile after reset went out in cycle %" PRIu64
              ", not %" PRIu64, after.front()->command_cycle, first_cycle);
    h.end_phase();
    return true;
  };

  // +short=1: the small tile, a small 9/7 tile, then a reset in mid-traffic and a tile
  // from the first cycle after it
  uint64_t short_run = 0;
  sim.plusarg("short", short_run);

  // one small tile at an odd origin
  h.traffic(0.2, short_run ? 100 : 400, 4, kSlots);
  if (!h.run({h.tile(spec_of(0, 0, 3, 5, 13, 9, kFormatMono, 2, 5, kNoise), false)}, "small tile")) return sim.finish();
  h.end_phase();
  if (short_run) {
    const QuantSetting setting = quant_setting(h.rng, 2, true);
    if (!h.run({h.tile(irreversible_spec(spec_of(4, 1, 1, 2, 21, 12, kFormatMono, 2, 5, kNoise), setting), false)},
               "small 9/7 tile"))
      return sim.finish();
    h.end_phase();
    if (!h.run({h.tile(precinct_spec(spec_of(5, 0, 3, 1, 22, 13, kFormatMono, 2, 5, kNoise),
                                     {0x21, 0x32, 0x13, 0xff, 0xff, 0xff}),
                       false)},
               "small tile with small precincts"))
      return sim.finish();
    h.end_phase();
    reset_phase(true);
    return sim.finish();
  }

  // one channel, tiles from small to 512 wide, every level count, both block sizes
  h.traffic(0.2, 400, 8, 4 + static_cast<unsigned>(h.rng.below(kSlots - 3)));
  {
    std::vector<Tile*> tiles;
    tiles.push_back(h.tile(spec_of(1, 0, 1, 3, 96, 64, kFormatMono, 5, 6, kSmooth), true));
    tiles.push_back(h.tile(spec_of(1, 0, 7, 1, 70, 37, kFormatYuv444, 3, 5, kNoise), false));
    tiles.push_back(h.tile(spec_of(1, 0, 0, 0, 512, 24, kFormatMono, 4, 6, kNoise), true));
    tiles.push_back(h.tile(spec_of(1, 1, 5, 2, 33, 66, kFormatMono, 0, 5, kSparse), false));
    tiles.push_back(h.tile(spec_of(1, 1, 3, 0, 97, 33, kFormatYuv422, 1, 6, kFlat), false));
    if (!h.run(tiles, "one channel")) return sim.finish();
  }
  h.end_phase();

  // several channels at once, with slow grants and coders on a small slot pool
  h.traffic(0.3, 400, 30, 3 + static_cast<unsigned>(h.rng.below(6)));
  {
    std::vector<Tile*> tiles;
    tiles.push_back(h.tile(spec_of(2, 0, 1, 1, 130, 70, kFormatYuv422, 5, 5, kNoise), false));
    tiles.push_back(h.tile(spec_of(5, 1, 0, 0, 64, 64, kFormatMono, 2, 6, kSmooth), true));
    tiles.push_back(h.tile(spec_of(2, 0, 131, 1, 1, 70, kFormatYuv422, 2, 5, kNoise), true));
    tiles.push_back(h.tile(spec_of(7, 0, 9, 11, 150, 41, kFormatYuv444, 4, 6, kSparse), false));
    tiles.push_back(h.tile(spec_of(5, 1, 64, 0, 64, 64, kFormatMono, 2, 6, kNoise), false));
    tiles.push_back(h.tile(spec_of(0, 1, 2, 2, 45, 90, kFormatMono, 5, 5, kNoise), true));
    if (!h.run(tiles, "several channels")) return sim.finish();
  }
  h.end_phase();

  // magnitudes beyond 16 bits on one channel, next to a clean one
  h.traffic(0.2, 400, 4, kSlots);
  {
    std::vector<Tile*> tiles;
    tiles.push_back(h.tile(spec_of(3, 0, 1, 0, 70, 40, kFormatMono, 2, 5, kLarge), false));
    tiles.push_back(h.tile(spec_of(4, 0, 0, 1, 40, 70, kFormatMono, 1, 6, kNoise), true));
    if (!h.run(tiles, "clipping")) return sim.finish();
  }
  h.end_phase();

  // 9/7 frames with steps at the ends of their ranges, GUARD 0 (Mb of -1 for subband 0) and 7,
  // next to a 5/3 tile and a frame with random steps
  h.traffic(0.2, 400, 4, kSlots);
  {
    const QuantSetting low_guard = quant_setting(h.rng, 0, true);
    const QuantSetting high_guard = quant_setting(h.rng, 7, true);
    const QuantSetting random_steps = quant_setting(h.rng, static_cast<unsigned>(h.rng.below(8)), false);
    const auto lossy = [&](TileSpec spec, const QuantSetting& setting, bool aligned) {
      return h.tile(irreversible_spec(spec, setting), aligned);
    };
    std::vector<Tile*> tiles;
    tiles.push_back(lossy(spec_of(3, 0, 1, 0, 70, 40, kFormatMono, 5, 5, kNoise), low_guard, false));
    tiles.push_back(lossy(spec_of(4, 1, 0, 3, 66, 35, kFormatYuv444, 5, 5, kNoise), high_guard, true));
    tiles.push_back(h.tile(spec_of(5, 0, 0, 0, 40, 40, kFormatMono, 2, 5, kLarge), true));
    tiles.push_back(lossy(spec_of(3, 0, 71, 0, 33, 40, kFormatMono, 5, 5, kNoise), low_guard, true));
    tiles.push_back(lossy(spec_of(6, 1, 2, 1, 90, 64, kFormatYuv422, 4, 6, kNoise), random_steps, false));
    tiles.push_back(lossy(spec_of(4, 0, 5, 5, 17, 9, kFormatMono, 0, 5, kNoise), high_guard, false));
    if (!h.run(tiles, "irreversible, steps at the ends of their ranges")) return sim.finish();
  }
  h.end_phase();

  // Three tiles of one 9/7 frame read its steps once. Then a new frame on the same channel
  // and context reads its own steps, although the context number is the same.
  h.traffic(0.3, 200, 4, kSlots);
  for (unsigned frame = 0; frame < 2; ++frame) {
    const QuantSetting setting = quant_setting(h.rng, static_cast<unsigned>(h.rng.range(1, 7)), frame == 0);
    std::vector<Tile*> tiles;
    for (unsigned t = 0; t < 3; ++t)
      tiles.push_back(h.tile(irreversible_spec(spec_of(3, 0, 40 * t, 0, 40, 30, kFormatMono, 3, 5, kNoise), setting),
                             t % 2 == 0));
    context_port.clear_counts();
    char what[80];
    std::snprintf(what, sizeof(what), "irreversible, three tiles of frame %u on channel 3 context 0", frame);
    if (!h.run(tiles, what)) return sim.finish();
    sim.check(context_port.reads == fj::cbuild::kFrameWords,
              "cbuild: %s: %" PRIu64 " frame-context reads, expected %u", what, context_port.reads,
              fj::cbuild::kFrameWords);
    h.end_phase();
  }

  // a write error range on one tile, a read error range on another, a clean tile beside them
  h.traffic(0.2, 400, 4, kSlots);
  {
    std::vector<Tile*> tiles;
    TileSpec spill_error = spec_of(1, 1, 0, 0, 100, 70, kFormatMono, 3, 5, kNoise);
    spill_error.write_error = true;
    TileSpec read_error = spec_of(6, 0, 1, 1, 100, 70, kFormatMono, 3, 5, kNoise);
    read_error.read_error = true;
    tiles.push_back(h.tile(spill_error, false));
    tiles.push_back(h.tile(spec_of(0, 0, 0, 0, 64, 64, kFormatMono, 2, 6, kSmooth), true));
    tiles.push_back(h.tile(read_error, true));
    const fj::AxiResp response = h.rng.chance(0.5) ? fj::kAxiSlvErr : fj::kAxiDecErr;
    for (Tile* tile : tiles) {
      if (!tile->poisoned()) continue;
      const uint64_t region = static_cast<uint64_t>(model::region_bytes(tile->spec.block_log2));
      const uint64_t block = h.rng.below(tile->blocks.size());
      memory.config().errors.push_back({tile->coef_base + block * region, 16, response, tile->spec.read_error,
                                        tile->spec.write_error});
    }
    if (!h.run(tiles, "error ranges")) return sim.finish();
  }
  h.end_phase();

  // Small precincts: blocks shrunk to the precinct and clipped on both sides by precincts and
  // subbands, at every resolution, in 4:2:2 and at odd tile origins, with two tiles of one frame
  h.traffic(0.2, 400, 4, kSlots);
  {
    std::vector<Tile*> tiles;
    tiles.push_back(h.tile(precinct_spec(spec_of(0, 0, 37, 21, 150, 100, kFormatMono, 5, 6, kNoise),
                                         {0x55, 0x55, 0x55, 0x55, 0x55, 0x55}),
                           false));
    tiles.push_back(h.tile(precinct_spec(spec_of(1, 1, 5, 3, 90, 60, kFormatYuv422, 3, 5, kSmooth),
                                         {0x23, 0x72, 0x37, 0x66, 0xff, 0xff}),
                           true));
    tiles.push_back(h.tile(precinct_spec(spec_of(2, 0, 1, 1, 130, 70, kFormatYuv444, 2, 6, kNoise),
                                         {0x77, 0x88, 0x98, 0xff, 0xff, 0xff}),
                           false));
    tiles.push_back(h.tile(precinct_spec(spec_of(3, 0, 3, 5, 24, 20, kFormatMono, 2, 5, kNoise),
                                         {0x00, 0x11, 0x21, 0xff, 0xff, 0xff}),
                           true));
    const QuantSetting steps = quant_setting(h.rng, 3, false);
    tiles.push_back(h.tile(precinct_spec(irreversible_spec(spec_of(4, 1, 0, 3, 66, 35, kFormatMono, 4, 5, kNoise),
                                                           steps),
                                         {0x34, 0x43, 0x25, 0x52, 0x99, 0xff}),
                           false));
    const std::array<uint8_t, 6> shared = {0x44, 0x35, 0x53, 0xff, 0xff, 0xff};
    tiles.push_back(h.tile(precinct_spec(spec_of(5, 0, 0, 0, 41, 40, kFormatYuv422, 2, 5, kNoise), shared), true));
    tiles.push_back(h.tile(precinct_spec(spec_of(5, 0, 41, 0, 39, 40, kFormatYuv422, 2, 5, kNoise), shared), false));
    if (!h.run(tiles, "small precincts")) return sim.finish();
  }
  h.end_phase();

  // random precincts, levels, formats and origins within the tile limits of the block
  h.traffic(0.3, 400, 8, 4 + static_cast<unsigned>(h.rng.below(kSlots - 3)));
  {
    std::vector<Tile*> tiles;
    for (unsigned channel = 0; channel < 4; ++channel) {
      TileSpec spec;
      do {
        const Format format = static_cast<Format>(h.rng.below(3));
        spec = spec_of(channel, 1, static_cast<int64_t>(h.rng.below(40)), static_cast<int64_t>(h.rng.below(40)),
                       static_cast<int64_t>(h.rng.range(1, 120)), static_cast<int64_t>(h.rng.range(1, 80)), format,
                       static_cast<int>(h.rng.below(6)), h.rng.chance(0.5) ? 5 : 6, kNoise);
        spec = precinct_spec(spec, random_precincts(h.rng, spec.levels));
      } while (tile_limits(spec).first > 330 || tile_limits(spec).second > 8192);
      tiles.push_back(h.tile(spec, h.rng.chance(0.5)));
    }
    if (!h.run(tiles, "random precincts")) return sim.finish();
  }
  h.end_phase();

  if (!reset_phase(false)) return sim.finish();

  // fill rate at 400 cycles of latency
  measure(h, {0}, false);
  measure(h, {0, 1}, false);
  measure(h, {0}, true);
  measure(h, {0, 1}, true);

  std::printf("cbuild: %u phases, %" PRIu64 " grants, %" PRIu64 " slot words read back, %" PRIu64 " beats in\n",
              h.phases, scheduler.grants, coders.words_read, feeder.beats_accepted);
  return sim.finish();
}
