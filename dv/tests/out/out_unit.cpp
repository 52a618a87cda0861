// fj_out on fj_mem: codestreams in the output rings against the model's markers, commits, drops and completions
#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "Vfj_out_tb.h"
#include "axi_mem.h"
#include "fj_model_codestream.h"
#include "fj_regs.h"
#include "sim.h"
#include "verilated.h"

namespace {

using Top = Vfj_out_tb;
using fj::Rng;
using fj::Tick;
namespace model = fj::model;

constexpr unsigned kChannels = 8;
constexpr unsigned kContextWords = 35;
constexpr unsigned kContextReadLatency = 3;
constexpr unsigned kBeat = 16;
constexpr unsigned kOutClient = 2;  // AXI ID bits 5:4 of codestream writes

enum ChunkKind : unsigned { kFrameStart = 0, kTileStart = 1, kData = 2, kTileEnd = 3, kFrameEnd = 4, kPartStart = 5 };
enum Status : unsigned { kOk = 0, kConfig = 1, kBudget = 2, kAxi = 3, kRing = 4 };

const char* status_name(unsigned status) {
  static const char* names[] = {"OK", "CONFIG", "BUDGET", "AXI", "RING"};
  return status < 5 ? names[status] : "?";
}

uint32_t place(uint32_t value, uint32_t mask, unsigned shift) { return (value << shift) & mask; }

uint64_t round_up(uint64_t value) { return (value + kBeat - 1) / kBeat * kBeat; }

// Frame-context words of a configuration, drawn from the register ranges
struct FrameConfig {
  unsigned format = 0;  // 0 mono, 1 4:4:4, 2 4:2:2
  unsigned depth = 8;
  unsigned mct = 0;
  unsigned filter = 0;
  unsigned levels = 5;
  bool block32 = false;
  unsigned layers = 1;
  unsigned order = 0;
  unsigned width = 96;
  unsigned height = 64;
  unsigned tile_width = 96;
  unsigned tile_height = 64;
  unsigned image_x = 0;
  unsigned image_y = 0;
  unsigned tile_x = 0;
  unsigned tile_y = 0;
  uint32_t precinct0 = 0xffffffff;
  uint32_t precinct1 = 0x0000ffff;
  unsigned guard = 2;
  std::array<uint16_t, 16> steps{};

  static FrameConfig draw(Rng& rng, unsigned format, unsigned levels) {
    FrameConfig config;
    config.format = format;
    config.levels = levels;
    config.depth = static_cast<unsigned>(rng.range(8, 12));
    config.filter = static_cast<unsigned>(rng.below(2));
    config.mct = format == 1 ? static_cast<unsigned>(rng.below(2)) * (config.filter ? 2 : 1) : 0;
    config.block32 = rng.chance(0.5);
    config.layers = static_cast<unsigned>(rng.range(1, 4));
    config.order = static_cast<unsigned>(rng.below(5));
    config.width = static_cast<unsigned>(rng.range(1, 4096));
    config.height = static_cast<unsigned>(rng.range(1, 4096));
    config.tile_width = static_cast<unsigned>(rng.range(1, 1024));
    config.tile_height = static_cast<unsigned>(rng.range(1, 2048));
    config.image_x = static_cast<unsigned>(rng.below(4096));
    config.image_y = static_cast<unsigned>(rng.below(4096));
    config.tile_x = static_cast<unsigned>(rng.below(config.image_x + 1));
    config.tile_y = static_cast<unsigned>(rng.below(config.image_y + 1));
    if (rng.chance(0.5)) {
      for (int r = 0; r < 6; ++r) {
        const uint32_t value = rng.chance(0.5) ? 0xff : static_cast<uint32_t>(rng.range(1, 15) | rng.range(1, 15) << 4);
        if (r < 4) config.precinct0 = (config.precinct0 & ~(0xffu << (8 * r))) | value << (8 * r);
        else config.precinct1 = (config.precinct1 & ~(0xffu << (8 * (r - 4)))) | value << (8 * (r - 4));
      }
    }
    if (rng.chance(0.3)) config.precinct1 |= static_cast<uint32_t>(rng.next()) & 0xffff0000u;
    config.guard = static_cast<unsigned>(rng.below(8));
    for (auto& step : config.steps) step = static_cast<uint16_t>(rng.next());
    return config;
  }

  void words(std::array<uint32_t, kContextWords>& out) const {
    out[0] = place(format, FJ_CFG_FORMAT_FORMAT_MASK, FJ_CFG_FORMAT_FORMAT_SHIFT) |
             place(depth, FJ_CFG_FORMAT_DEPTH_MASK, FJ_CFG_FORMAT_DEPTH_SHIFT) |
             place(mct, FJ_CFG_FORMAT_MCT_MASK, FJ_CFG_FORMAT_MCT_SHIFT) |
             place(filter, FJ_CFG_FORMAT_FILTER_MASK, FJ_CFG_FORMAT_FILTER_SHIFT) |
             place(levels, FJ_CFG_FORMAT_LEVELS_MASK, FJ_CFG_FORMAT_LEVELS_SHIFT) |
             place(block32 ? 1 : 0, FJ_CFG_FORMAT_BLOCK32_MASK, FJ_CFG_FORMAT_BLOCK32_SHIFT) |
             place(layers - 1, FJ_CFG_FORMAT_LAYERS_M1_MASK, FJ_CFG_FORMAT_LAYERS_M1_SHIFT) |
             place(order, FJ_CFG_FORMAT_ORDER_MASK, FJ_CFG_FORMAT_ORDER_SHIFT);
    out[1] = place(width, FJ_CFG_FRAME_SIZE_WIDTH_MASK, FJ_CFG_FRAME_SIZE_WIDTH_SHIFT) |
             place(height, FJ_CFG_FRAME_SIZE_HEIGHT_MASK, FJ_CFG_FRAME_SIZE_HEIGHT_SHIFT);
    out[2] = place(tile_width, FJ_CFG_TILE_SIZE_WIDTH_MASK, FJ_CFG_TILE_SIZE_WIDTH_SHIFT) |
             place(tile_height, FJ_CFG_TILE_SIZE_HEIGHT_MASK, FJ_CFG_TILE_SIZE_HEIGHT_SHIFT);
    out[3] = place(image_x, FJ_CFG_IMAGE_OFFSET_X_MASK, FJ_CFG_IMAGE_OFFSET_X_SHIFT) |
             place(image_y, FJ_CFG_IMAGE_OFFSET_Y_MASK, FJ_CFG_IMAGE_OFFSET_Y_SHIFT);
    out[4] = place(tile_x, FJ_CFG_TILE_OFFSET_X_MASK, FJ_CFG_TILE_OFFSET_X_SHIFT) |
             place(tile_y, FJ_CFG_TILE_OFFSET_Y_MASK, FJ_CFG_TILE_OFFSET_Y_SHIFT);
    out[5] = precinct0;
    out[6] = precinct1;
    out[7] = place(guard, FJ_CFG_QUANT_GUARD_MASK, FJ_CFG_QUANT_GUARD_SHIFT);
    for (int s = 0; s < 16; s += 2) out[12 + s / 2] = steps[s] | static_cast<uint32_t>(steps[s + 1]) << 16;
  }

  // The marker parameters as the specification maps the configuration
  model::CodestreamParams params() const {
    model::CodestreamParams params;
    params.image.xosiz = image_x;
    params.image.yosiz = image_y;
    params.image.xsiz = image_x + width;
    params.image.ysiz = image_y + height;
    params.image.xtsiz = tile_width;
    params.image.ytsiz = tile_height;
    params.image.xtosiz = tile_x;
    params.image.ytosiz = tile_y;
    const int components = format == 0 ? 1 : 3;
    for (int c = 0; c < components; ++c) {
      model::ComponentSpec spec;
      spec.xr = format == 2 && c > 0 ? 2 : 1;
      spec.yr = 1;
      spec.bits = static_cast<int>(depth);
      params.image.components.push_back(spec);
    }
    params.levels = static_cast<int>(levels);
    params.block_log2 = block32 ? 5 : 6;
    params.layers = static_cast<int>(layers);
    params.order = static_cast<model::Progression>(order);
    params.colour_transform = mct != 0;
    params.reversible_colour = mct == 1;
    params.reversible = filter == 0;
    params.guard = static_cast<int>(guard);
    for (int r = 0; r < 6; ++r)
      params.precincts[static_cast<size_t>(r)] =
          static_cast<uint8_t>((r < 4 ? precinct0 >> (8 * r) : precinct1 >> (8 * (r - 4))) & 0xff);
    params.steps = steps;
    return params;
  }
};

struct Chunk {
  unsigned kind = kData;
  unsigned channel = 0;
  unsigned context = 0;
  unsigned tile = 0;
  unsigned status = kOk;
  bool overflow = false;
  bool clip = false;
  std::array<uint8_t, 16> data{};
  unsigned count = 0;
  int frame = -1;  // index into the test's frames
};

struct Ring {
  uint32_t base = 0;
  uint32_t size = 0;
  uint32_t read = 0;
  uint32_t write = 0;
};

// One frame as the test expects it
struct Frame {
  unsigned channel = 0;
  unsigned context = 0;
  uint32_t tag = 0;
  unsigned t2_status = kOk;
  bool overflow = false;
  bool clip = false;
  std::array<uint32_t, kContextWords> words{};
  std::vector<unsigned> tiles;
  std::vector<uint8_t> codestream;  // empty for a frame without tiles
  std::string label;

  // Filled in while it runs
  bool started = false;
  bool active = false;  // the channel's oldest frame and its FRAME_START taken
  uint64_t free_at_start = 0;
  uint64_t writes_at_start = 0;
  unsigned tile_ends_taken = 0;
  std::vector<unsigned> tiles_written;
  unsigned drops = 0;
  bool committed = false;
  uint32_t commit_pointer = 0;
  bool completed = false;
  uint64_t completion_cycle = 0;
  unsigned status = kOk;
  bool done = false;
};

struct Unread {
  uint32_t offset;
  uint32_t end;
  int frame;
};

class Bench;

// Chunk source in the place of fj_t2
class ChunkDriver : public fj::Agent {
 public:
  ChunkDriver(Top& top, Bench& bench, Rng rng) : top_(top), bench_(bench), rng_(rng) {}

  std::deque<Chunk> queue;
  double rate = 0.8;
  bool first_cycle = false;  // offer the head in the next cycle out of reset, whatever the rate
  uint64_t data_bytes = 0;
  uint64_t first_data_cycle = 0;
  uint64_t last_data_cycle = 0;
  uint64_t quarter_cycle = 0;  // cycles at which a quarter and three quarters of 64 KiB were taken
  uint64_t three_quarter_cycle = 0;

  void drive(const Tick& tick) override;
  void commit(const Tick& tick) override;
  void reset() override {
    queue.clear();
    valid_ = false;
  }

 private:
  Top& top_;
  Bench& bench_;
  Rng rng_;
  bool valid_ = false;
};

// Frame contexts of fj_csr, three cycles from request to response
class ContextPort : public fj::Agent {
 public:
  ContextPort(Top& top, Bench& bench, Rng rng) : top_(top), bench_(bench), rng_(rng) {}

  double ready_rate = 0.7;

  void drive(const Tick& tick) override {
    top_.ctx_req_ready = !tick.in_reset && rng_.chance(ready_rate);
    top_.ctx_rsp_valid = 0;
    top_.ctx_rsp_data = static_cast<uint32_t>(rng_.next());
    if (!tick.in_reset && !responses_.empty() && responses_.front().first == tick.cycle) {
      top_.ctx_rsp_valid = 1;
      top_.ctx_rsp_data = responses_.front().second;
      responses_.pop_front();
    }
  }

  void commit(const Tick& tick) override;
  void reset() override { responses_.clear(); }

 private:
  Top& top_;
  Bench& bench_;
  Rng rng_;
  std::deque<std::pair<uint64_t, uint32_t>> responses_;
};

// Ring pointers, completion queue and reports, in the place of fj_csr and fj_sched
class RingPort : public fj::Agent {
 public:
  RingPort(Top& top, Bench& bench, Rng rng) : top_(top), bench_(bench), rng_(rng) {}

  double ready_rate = 0.7;

  void drive(const Tick& tick) override;
  void commit(const Tick& tick) override;

 private:
  Top& top_;
  Bench& bench_;
  Rng rng_;
};

class Bench {
 public:
  Bench(fj::Sim<Top>& sim)
      : sim(sim),
        top(sim.top()),
        rng(sim.rng().fork(1)),
        mem(FJ_AXI_PORTS(sim.top()), sim.checker(), sim.rng().fork(2)),
        chunks(sim.top(), *this, sim.rng().fork(3)),
        contexts(sim.top(), *this, sim.rng().fork(4)),
        ring_port(sim.top(), *this, sim.rng().fork(5)) {
    sim.add(chunks);
    sim.add(contexts);
    sim.add(ring_port);
    sim.add(mem);
    for (unsigned c = 0; c < kChannels; ++c) {
      rings[c].base = 0x10000000u + c * 0x00200000u + (c % 3) * 0x30u;
      rings[c].size = 0x40000;
    }
  }

  fj::Sim<Top>& sim;
  Top& top;
  Rng rng;
  fj::AxiMem mem;
  ChunkDriver chunks;
  ContextPort contexts;
  RingPort ring_port;

  std::array<Ring, kChannels> rings;
  std::vector<Frame> frames;
  std::array<std::deque<int>, kChannels> pending;  // frames of a channel not yet completed
  std::array<std::deque<Unread>, kChannels> unread;
  std::array<std::array<int, 2>, kChannels> context_frame{};  // frame holding each context
  std::array<uint64_t, kChannels> aw_count{};
  std::array<uint64_t, kChannels> b_count{};
  std::array<bool, kChannels> consume{};
  double consume_rate = 0.02;
  uint32_t next_tag = 0x1000;
  uint64_t completions = 0;
  uint64_t ok_frames = 0;
  uint64_t ring_frames = 0;
  uint64_t axi_frames = 0;
  uint64_t wraps = 0;
  uint64_t write_error_frames = 0;
  uint64_t raced_ok = 0;    // frames that fitted only because the read pointer moved
  uint64_t raced_ring = 0;  // frames dropped that would have fitted at the later read pointer

  Rng& random() { return rng; }
  fj::Checker& checker() { return sim.checker(); }

  // A write of OUT_RING_SIZE, which sets both pointers to zero
  void set_ring(unsigned channel, uint32_t size) {
    rings[channel].size = size;
    rings[channel].read = 0;
    rings[channel].write = 0;
    unread[channel].clear();
  }

  // fj_sched starts a frame only in a free context, so fj_t2 never sends it earlier
  bool context_free(const Chunk& chunk) const {
    const int index = context_frame[chunk.channel][chunk.context];
    return index < 0 || frames[static_cast<size_t>(index)].done;
  }

  static uint64_t free_space(const Ring& ring) {
    return ring.read == ring.write ? ring.size : (ring.read + ring.size - ring.write) % ring.size;
  }

  // A frame of the given tiles and packet sizes, queued as chunks
  int add_frame(unsigned channel, const FrameConfig& config, const std::vector<size_t>& packet_bytes,
                unsigned t2_status = kOk, const std::string& label = "") {
    Frame frame;
    frame.channel = channel;
    frame.context = next_context[channel];
    next_context[channel] ^= 1u;
    frame.tag = next_tag++ * 0x9e37u;
    frame.t2_status = t2_status;
    frame.overflow = rng.chance(0.2);
    frame.clip = rng.chance(0.2);
    frame.label = label;
    config.words(frame.words);
    frame.words[20] = rings[channel].base;
    frame.words[21] = rings[channel].size;
    frame.words[32] = frame.tag;
    frame.words[33] = static_cast<uint32_t>(frames.size());
    const int index = static_cast<int>(frames.size());

    Chunk start;
    start.kind = kFrameStart;
    start.channel = channel;
    start.context = frame.context;
    start.frame = index;
    chunks.queue.push_back(start);

    if (!packet_bytes.empty()) frame.codestream = model::main_header(config.params());
    unsigned tile = static_cast<unsigned>(rng.below(4));
    const bool split = part_rate > 0.0 && rng.chance(part_rate);
    for (size_t bytes : packet_bytes) {
      std::vector<uint8_t> packets(bytes);
      for (auto& byte : packets) byte = static_cast<uint8_t>(rng.next());

      // Tile-parts start at distinct packet offsets after the first
      std::vector<size_t> starts{0};
      if (split && bytes > 1) {
        const unsigned extra = static_cast<unsigned>(rng.below(4));
        for (unsigned k = 0; k < extra; ++k) starts.push_back(1 + rng.below(bytes - 1));
        std::sort(starts.begin(), starts.end());
        starts.erase(std::unique(starts.begin(), starts.end()), starts.end());
      }
      std::vector<model::PacketInfo> infos(starts.size());
      std::vector<int> parts(starts.size());
      for (size_t k = 0; k < starts.size(); ++k) {
        infos[k].offset = starts[k];
        parts[k] = static_cast<int>(k);
      }
      model::append_tile(frame.codestream, static_cast<int>(tile), packets, infos, parts);
      frame.tiles.push_back(tile);

      Chunk chunk = start;
      chunk.kind = kTileStart;
      chunk.tile = tile;
      chunk.data[0] = static_cast<uint8_t>(starts.size());
      chunks.queue.push_back(chunk);
      chunk.data[0] = 0;
      const unsigned style = static_cast<unsigned>(rng.below(3));
      for (size_t k = 0; k < starts.size(); ++k) {
        if (k > 0) {
          chunk.kind = kPartStart;
          chunk.count = 0;
          chunks.queue.push_back(chunk);
        }
        const size_t end = k + 1 < starts.size() ? starts[k + 1] : packets.size();
        for (size_t at = starts[k]; at < end;) {
          unsigned count = style == 0 ? 16 : style == 1 ? static_cast<unsigned>(rng.range(1, 16))
                                                        : static_cast<unsigned>(rng.chance(0.5) ? rng.range(1, 3) : 16);
          count = static_cast<unsigned>(std::min<size_t>(count, end - at));
          chunk.kind = kData;
          chunk.count = count;
          for (unsigned b = 0; b < 16; ++b) chunk.data[b] = b < count ? packets[at + b] : static_cast<uint8_t>(rng.next());
          chunks.queue.push_back(chunk);
          at += count;
        }
      }
      chunk.kind = kTileEnd;
      chunk.count = 0;
      chunks.queue.push_back(chunk);
      tile += static_cast<unsigned>(rng.range(1, 3));
    }
    if (!packet_bytes.empty()) model::append_eoc(frame.codestream);

    Chunk end = start;
    end.kind = kFrameEnd;
    end.status = t2_status;
    end.overflow = frame.overflow;
    end.clip = frame.clip;
    chunks.queue.push_back(end);

    frames.push_back(frame);
    pending[channel].push_back(index);
    return index;
  }

  int add_random_frame(unsigned channel, size_t max_packet, unsigned max_tiles, const std::string& label) {
    const FrameConfig config =
        FrameConfig::draw(rng, static_cast<unsigned>(rng.below(3)), static_cast<unsigned>(rng.range(0, 5)));
    std::vector<size_t> sizes(rng.range(1, max_tiles));
    for (auto& size : sizes) size = rng.below(max_packet + 1);
    return add_frame(channel, config, sizes, kOk, label);
  }

  // A frame of the channel becomes active once its FRAME_START is taken and
  // the frame before it has completed
  void activate(unsigned channel) {
    if (pending[channel].empty()) return;
    Frame& frame = frames[static_cast<size_t>(pending[channel].front())];
    if (!frame.started || frame.active) return;
    frame.active = true;
    frame.free_at_start = free_space(rings[channel]);
    frame.writes_at_start = aw_count[channel];
  }

  void frame_start_taken(int index) {
    Frame& frame = frames[static_cast<size_t>(index)];
    frame.started = true;
    context_frame[frame.channel][frame.context] = index;
    activate(frame.channel);
  }

  Frame* head(unsigned channel, const char* what) {
    if (pending[channel].empty()) {
      checker().error("%s on channel %u with no frame in flight", what, channel);
      return nullptr;
    }
    return &frames[static_cast<size_t>(pending[channel].front())];
  }

  bool ring_matches(const Frame& frame, uint32_t offset) {
    const Ring& ring = rings[frame.channel];
    std::vector<uint8_t> seen(frame.codestream.size());
    for (size_t i = 0; i < seen.size(); ++i) seen[i] = 0;
    size_t done = 0;
    uint32_t at = offset;
    while (done < seen.size()) {
      const size_t piece = std::min<size_t>(seen.size() - done, ring.size - at);
      mem.read(ring.base + at, seen.data() + done, piece);
      done += piece;
      at = static_cast<uint32_t>((at + piece) % ring.size);
    }
    for (size_t i = 0; i < seen.size(); ++i) {
      if (seen[i] != frame.codestream[i]) {
        checker().error("channel %u frame %s tag 0x%x: byte %zu of %zu at ring offset 0x%x is 0x%02x, the model has 0x%02x",
                        frame.channel, frame.label.c_str(), frame.tag, i, seen.size(),
                        static_cast<unsigned>((offset + i) % ring.size), seen[i], frame.codestream[i]);
        return false;
      }
    }
    return true;
  }

  bool error_in(const Frame& frame, uint32_t offset) {
    const Ring& ring = rings[frame.channel];
    const uint64_t span = round_up(frame.codestream.size());
    for (const fj::AxiErrorRange& range : mem.config().errors) {
      if (!range.writes) continue;
      for (uint64_t at = 0; at < span; at += kBeat) {
        const uint64_t address = ring.base + (offset + at) % ring.size;
        if (address >= range.base && address < range.base + range.size) return true;
      }
    }
    return false;
  }

  void on_commit(unsigned channel, uint32_t pointer) {
    Frame* frame = head(channel, "commit");
    if (!frame) return;
    if (!frame->active) checker().error("channel %u: commit before the frame started", channel);
    if (frame->committed) checker().error("channel %u: second commit of frame tag 0x%x", channel, frame->tag);
    Ring& ring = rings[channel];
    const uint32_t expected = static_cast<uint32_t>((ring.write + round_up(frame->codestream.size())) % ring.size);
    if (frame->codestream.empty() || frame->t2_status != kOk)
      checker().error("channel %u: commit of frame tag 0x%x, which must not commit", channel, frame->tag);
    else if (pointer != expected)
      checker().error("channel %u: commit pointer 0x%x, expected 0x%x", channel, pointer, expected);
    if (aw_count[channel] != b_count[channel])
      checker().error("channel %u: commit with %" PRIu64 " write responses outstanding", channel,
                      aw_count[channel] - b_count[channel]);
    frame->committed = true;
    frame->commit_pointer = pointer;
    if (pointer < ring.write) ++wraps;
  }

  void on_completion(unsigned channel, uint32_t tag, uint32_t offset, uint32_t length, unsigned status,
                     bool overflow, bool clip, uint64_t cycle) {
    Frame* frame = head(channel, "completion");
    if (!frame) return;
    Ring& ring = rings[channel];
    const std::string name = "channel " + std::to_string(channel) + " frame " + frame->label;
    checker().check(frame->active, "%s: completed before it started", name.c_str());
    checker().check(tag == frame->tag, "%s: tag 0x%x, expected 0x%x", name.c_str(), tag, frame->tag);
    checker().check(overflow == frame->overflow && clip == frame->clip, "%s: flags %d %d, expected %d %d",
                    name.c_str(), overflow, clip, frame->overflow, frame->clip);
    checker().check(offset == ring.write, "%s: offset 0x%x, expected the write pointer 0x%x", name.c_str(), offset,
                    ring.write);

    // Expected status
    unsigned low = kOk;
    unsigned high = kOk;
    const uint64_t need = round_up(frame->codestream.size());
    if (frame->t2_status != kOk) {
      low = high = frame->t2_status;
    } else if (error_in(*frame, ring.write)) {
      low = high = kAxi;
    } else if (need < frame->free_at_start) {
      low = high = kOk;
    } else if (need >= free_space(ring)) {
      low = high = kRing;
    } else {
      low = kOk;
      high = kRing;
      ++(status == kOk ? raced_ok : raced_ring);
    }
    if (status != low && status != high)
      checker().error("%s: status %s, expected %s%s%s (need %" PRIu64 ", free %" PRIu64 " at start)", name.c_str(),
                      status_name(status), status_name(low), low != high ? " or " : "", low != high ? status_name(high) : "",
                      need, frame->free_at_start);

    checker().check(frame->committed == (status == kOk), "%s: committed %d with status %s", name.c_str(),
                    frame->committed, status_name(status));
    checker().check(length == (status == kOk ? frame->codestream.size() : 0), "%s: length %u, expected %zu",
                    name.c_str(), length, status == kOk ? frame->codestream.size() : size_t{0});
    checker().check(frame->drops == (status == kRing ? 1u : 0u), "%s: %u ring_drop pulses with status %s",
                    name.c_str(), frame->drops, status_name(status));
    checker().check(frame->tiles_written == frame->tiles, "%s: %zu tile_written pulses for %zu tiles", name.c_str(),
                    frame->tiles_written.size(), frame->tiles.size());
    if (frame->codestream.empty())
      checker().check(aw_count[channel] == frame->writes_at_start, "%s: a frame without tiles wrote %" PRIu64 " bursts",
                      name.c_str(), aw_count[channel] - frame->writes_at_start);

    if (status == kOk) {
      ring_matches(*frame, offset);
      unread[channel].push_back(Unread{offset, frame->commit_pointer, pending[channel].front()});
      ring.write = frame->commit_pointer;
      ++ok_frames;
    } else if (status == kRing) {
      ++ring_frames;
    } else if (status == kAxi) {
      ++axi_frames;
      if (frame->t2_status == kOk) ++write_error_frames;
    }
    frame->completed = true;
    frame->completion_cycle = cycle;
    frame->status = status;
    ++completions;
    pending[channel].pop_front();
    activate(channel);
  }

  void on_done(unsigned channel, unsigned context) {
    const int index = context_frame[channel][context];
    Frame& frame = frames[static_cast<size_t>(index)];
    checker().check(frame.completed && !frame.done, "channel %u context %u: frame_done %s", channel, context,
                    frame.done ? "twice" : "before the completion entry");
    frame.done = true;
  }

  void on_drop(unsigned channel, unsigned context) {
    Frame* frame = head(channel, "ring_drop");
    if (!frame) return;
    checker().check(frame->context == context, "channel %u: ring_drop for context %u, expected %u", channel, context,
                    frame->context);
    ++frame->drops;
  }

  void on_written(unsigned channel, unsigned context, unsigned tile) {
    Frame* frame = head(channel, "tile_written");
    if (!frame) return;
    checker().check(frame->context == context, "channel %u: tile_written for context %u, expected %u", channel,
                    context, frame->context);
    frame->tiles_written.push_back(tile);
    checker().check(frame->tiles_written.size() <= frame->tile_ends_taken,
                    "channel %u: tile_written before its TILE_END was taken", channel);
  }

  // Software reads the oldest unread codestream of a channel and frees it
  void consume_step() {
    for (unsigned c = 0; c < kChannels; ++c) {
      if (!consume[c] || unread[c].empty() || !rng.chance(consume_rate)) continue;
      const Unread entry = unread[c].front();
      unread[c].pop_front();
      const Frame& frame = frames[static_cast<size_t>(entry.frame)];
      if (!ring_matches(frame, entry.offset))
        checker().error("channel %u: codestream tag 0x%x changed before it was read", c, frame.tag);
      rings[c].read = entry.end;
    }
  }

  bool all_done() const {
    for (unsigned c = 0; c < kChannels; ++c)
      if (!pending[c].empty()) return false;
    for (const Frame& frame : frames)
      if (frame.completed && !frame.done) return false;
    return chunks.queue.empty() && mem.idle();
  }

  // Runs until every queued frame is complete, with the consumer running
  bool drain(uint64_t limit, const char* phase) {
    const uint64_t until = sim.cycle() + limit;
    std::printf("cycle %" PRIu64 ": %s\n", sim.cycle(), phase);
    while (sim.running() && !all_done()) {
      if (sim.cycle() >= until) {
        checker().error("%s: frames still in flight after %" PRIu64 " cycles", phase, limit);
        return false;
      }
      consume_step();
      sim.step();
    }
    return true;
  }

  void reset_state() {
    for (unsigned c = 0; c < kChannels; ++c) {
      rings[c].read = 0;
      rings[c].write = 0;
      for (int index : pending[c]) frames[static_cast<size_t>(index)].completed = true;
      pending[c].clear();
      unread[c].clear();
      aw_count[c] = b_count[c] = 0;
    }
    for (Frame& frame : frames) frame.done = true;
  }

  std::array<unsigned, kChannels> next_context{};
  // Share of frames whose tiles are cut into up to four tile-parts
  double part_rate = 0.0;
};

void ChunkDriver::drive(const Tick& tick) {
  if (tick.in_reset) {
    valid_ = false;
  } else if (!valid_ && !queue.empty() && (queue.front().kind != kFrameStart || bench_.context_free(queue.front())) &&
             (first_cycle || rng_.chance(rate))) {
    valid_ = true;
    first_cycle = false;
  }
  top_.chunk_valid = valid_;
  const Chunk chunk = valid_ ? queue.front() : Chunk{};
  top_.chunk_kind = valid_ ? chunk.kind : static_cast<unsigned>(rng_.below(5));
  top_.chunk_channel = chunk.channel;
  top_.chunk_context = chunk.context;
  top_.chunk_tile_index = chunk.tile;
  top_.chunk_status = chunk.status;
  top_.chunk_coder_overflow = chunk.overflow;
  top_.chunk_clip = chunk.clip;
  for (unsigned w = 0; w < 4; ++w) {
    uint32_t word = 0;
    for (unsigned b = 0; b < 4; ++b) word |= static_cast<uint32_t>(chunk.data[4 * w + b]) << (8 * b);
    top_.chunk_data[w] = word;
  }
  top_.chunk_count = chunk.count;
}

void ChunkDriver::commit(const Tick& tick) {
  if (tick.in_reset || !valid_ || !top_.chunk_ready) return;
  const Chunk chunk = queue.front();
  queue.pop_front();
  valid_ = false;
  if (chunk.kind == kFrameStart) bench_.frame_start_taken(chunk.frame);
  if (chunk.kind == kTileEnd) ++bench_.frames[static_cast<size_t>(chunk.frame)].tile_ends_taken;
  if (chunk.kind == kData) {
    if (data_bytes == 0) first_data_cycle = tick.cycle;
    if (data_bytes < 16384 && data_bytes + chunk.count >= 16384) quarter_cycle = tick.cycle;
    if (data_bytes < 49152 && data_bytes + chunk.count >= 49152) three_quarter_cycle = tick.cycle;
    data_bytes += chunk.count;
    last_data_cycle = tick.cycle;
  }
}

void ContextPort::commit(const Tick& tick) {
  if (tick.in_reset || !top_.ctx_req_valid || !top_.ctx_req_ready) return;
  const unsigned channel = top_.ctx_req_channel;
  const unsigned context = top_.ctx_req_context;
  const unsigned word = top_.ctx_req_word;
  const int index = bench_.context_frame[channel][context];
  uint32_t value = 0;
  if (word >= kContextWords) {
    bench_.checker().error("context read of word %u", word);
  } else if (index < 0 || index >= static_cast<int>(bench_.frames.size())) {
    bench_.checker().error("context read of channel %u context %u, which holds no frame", channel, context);
  } else {
    value = bench_.frames[static_cast<size_t>(index)].words[word];
  }
  responses_.emplace_back(tick.cycle + kContextReadLatency, value);
}

void RingPort::drive(const Tick& tick) {
  for (unsigned c = 0; c < kChannels; ++c) {
    top_.ring_read_pointer[c] = bench_.rings[c].read;
    top_.ring_write_pointer[c] = bench_.rings[c].write;
  }
  top_.completion_ready = !tick.in_reset && rng_.chance(ready_rate);
}

void RingPort::commit(const Tick& tick) {
  if (tick.in_reset) return;

  // AXI writes of the codestream client, by channel
  if (top_.m_axi_awvalid && top_.m_axi_awready) {
    const unsigned id = top_.m_axi_awid;
    const unsigned channel = id & 0xf;
    if ((id >> 4) != kOutClient || channel >= kChannels) {
      bench_.checker().error("write with ID 0x%x", id);
    } else {
      const Ring& ring = bench_.rings[channel];
      const uint64_t first = top_.m_axi_awaddr;
      const uint64_t last = first + (static_cast<uint64_t>(top_.m_axi_awlen) + 1) * kBeat;
      bench_.checker().check(first >= ring.base && last <= static_cast<uint64_t>(ring.base) + ring.size,
                             "channel %u: burst 0x%" PRIx64 " to 0x%" PRIx64 " outside its ring", channel, first, last);
      ++bench_.aw_count[channel];
    }
  }
  if (top_.m_axi_bvalid && top_.m_axi_bready) {
    const unsigned channel = top_.m_axi_bid & 0xf;
    if (channel < kChannels) ++bench_.b_count[channel];
  }

  if (top_.commit_valid) bench_.on_commit(top_.commit_channel, top_.commit_pointer);
  if (top_.completion_valid && top_.completion_ready)
    bench_.on_completion(top_.completion_channel, top_.completion_tag, top_.completion_offset, top_.completion_length,
                         top_.completion_status, top_.completion_coder_overflow, top_.completion_clip, tick.cycle);
  if (top_.done_valid) bench_.on_done(top_.done_channel, top_.done_context);
  if (top_.drop_valid) bench_.on_drop(top_.drop_channel, top_.drop_context);
  if (top_.written_valid) bench_.on_written(top_.written_channel, top_.written_context, top_.written_tile_index);
}

void fast_memory(fj::AxiMem& mem) {
  fj::AxiMemConfig& config = mem.config();
  config.min_latency = 20;
  config.max_latency = 40;
  config.awready_stall = 0.0;
  config.wready_stall = 0.0;
  config.bvalid_gap = 0.0;
}

void slow_memory(fj::AxiMem& mem) {
  fj::AxiMemConfig& config = mem.config();
  config.min_latency = 1;
  config.max_latency = 400;
  config.awready_stall = 0.2;
  config.wready_stall = 0.2;
  config.bvalid_gap = 0.2;
}

// Every format and level count, with the other header fields drawn
void header_sweep(Bench& bench, bool full) {
  bench.consume[0] = true;
  bench.consume_rate = 0.05;
  for (unsigned format = 0; format < 3; ++format) {
    for (unsigned levels = 0; levels <= 5; ++levels) {
      const unsigned repeats = full ? 2 : 1;
      for (unsigned n = 0; n < repeats; ++n) {
        const FrameConfig config = FrameConfig::draw(bench.rng, format, levels);
        std::vector<size_t> sizes(bench.rng.range(1, 3));
        for (auto& size : sizes) size = bench.rng.below(120);
        bench.add_frame(0, config, sizes, kOk,
                        "header f" + std::to_string(format) + " l" + std::to_string(levels));
      }
    }
  }
  bench.drain(400000, "header sweep");
}

// Frames of every channel interleaved, random sizes, consumers at random
void channel_mix(Bench& bench, unsigned count) {
  for (unsigned c = 0; c < kChannels; ++c) {
    bench.consume[c] = true;
    bench.set_ring(c, 0x1000 + 0x200 * c);
  }
  bench.consume_rate = 0.01;
  for (unsigned n = 0; n < count; ++n) {
    const unsigned channel = static_cast<unsigned>(bench.rng.below(kChannels));
    bench.add_random_frame(channel, 700, 3, "mix " + std::to_string(n));
  }
  bench.drain(3000000, "channel mix");
}

int run(int argc, char** argv) {
  fj::Sim<Top> sim("out_unit", argc, argv, 3000000);
  Bench bench(sim);
  for (auto& contexts : bench.context_frame) contexts = {-1, -1};
  uint64_t short_run = 0;
  sim.plusarg("short", short_run);

  // A chunk in the first cycle after the reset
  sim.reset(10);
  bench.chunks.first_cycle = true;
  bench.chunks.rate = 0.9;
  {
    FrameConfig config = FrameConfig::draw(bench.rng, 1, 3);
    bench.add_frame(0, config, {40, 3}, kOk, "first");
  }
  // the first-cycle offer is made in drive() of the very next step
  bench.consume[0] = true;
  bench.drain(100000, "first frame");

  // Reset in mid-frame, then a chunk in the first cycle after it
  {
    FrameConfig config = FrameConfig::draw(bench.rng, 0, 2);
    bench.add_frame(1, config, {600, 500}, kOk, "cut by reset");
    sim.run_until([&] { return bench.aw_count[1] >= 3 || !sim.running(); });
    sim.assert_reset();
    sim.step(5);
    bench.reset_state();
    sim.release_reset();
    bench.chunks.first_cycle = true;
    for (auto& contexts : bench.context_frame) contexts = {-1, -1};
    bench.next_context = {};
    FrameConfig after = FrameConfig::draw(bench.rng, 2, 4);
    bench.add_frame(1, after, {200}, kOk, "after reset");
    bench.drain(100000, "after reset");
  }

  if (short_run) {
    std::printf("short run: %" PRIu64 " frames complete\n", bench.completions);
    return sim.finish();
  }

  header_sweep(bench, true);

  // A ring that fills mid-tile: the frame is dropped, the pointer stays, the next frame fits
  {
    const unsigned channel = 2;
    bench.consume[channel] = false;
    bench.set_ring(channel, 0x800);
    FrameConfig config = FrameConfig::draw(bench.rng, 0, 1);
    bench.add_frame(channel, config, {300}, kOk, "fill first");
    bench.add_frame(channel, config, {900, 900}, kOk, "fills mid-tile");
    bench.add_frame(channel, config, {400}, kOk, "fits after the drop");
    bench.drain(200000, "ring fill");
    // exactly on the read pointer: the frame whose last beat would make the pointers equal
    const Ring& ring = bench.rings[channel];
    const uint64_t free = Bench::free_space(ring);
    const size_t header = model::main_header(config.params()).size();
    const size_t body = free - header - model::kSotBytes - model::kSodBytes - model::kEocBytes;
    bench.add_frame(channel, config, {body}, kOk, "ends on the read pointer");
    bench.add_frame(channel, config, {body - 16}, kOk, "ends one beat short");
    bench.drain(200000, "read pointer edge");
  }

  // A held-full ring beside a running channel
  {
    const unsigned held = 3;
    bench.consume[held] = false;
    Ring& ring = bench.rings[held];
    ring.read = (ring.write + kBeat) % ring.size;
    for (unsigned n = 0; n < 6; ++n) {
      bench.add_random_frame(held, 300, 2, "held full " + std::to_string(n));
      bench.add_random_frame(4, 300, 2, "beside held " + std::to_string(n));
    }
    bench.consume[4] = true;
    bench.drain(400000, "held-full ring");
    ring.read = ring.write;
  }

  // The read pointer moves while a nearly full ring is written
  {
    const unsigned channel = 5;
    bench.set_ring(channel, 0x1000);
    bench.consume[channel] = true;
    bench.consume_rate = 0.002;
    for (unsigned n = 0; n < 24; ++n) bench.add_random_frame(channel, 1100, 2, "moving read " + std::to_string(n));
    bench.drain(800000, "moving read pointer");
    bench.consume_rate = 0.02;
  }

  // Write errors, then the same ring without them
  {
    const unsigned channel = 6;
    Ring& ring = bench.rings[channel];
    bench.set_ring(channel, 0x4000);
    bench.consume[channel] = true;
    for (uint32_t offset : {0x300u, 0x1200u, 0x2800u})
      bench.mem.config().errors.push_back(fj::AxiErrorRange{ring.base + offset, 0x40, fj::kAxiSlvErr, false, true});
    bench.consume_rate = 0.2;
    for (unsigned n = 0; n < 8; ++n) bench.add_random_frame(channel, 800, 2, "write error " + std::to_string(n));
    bench.drain(800000, "write errors");
    bench.consume_rate = 0.02;
    bench.mem.config().errors.clear();
    bench.add_random_frame(channel, 800, 2, "after write errors");
    bench.drain(200000, "after write errors");
  }

  // BUDGET and AXI frames from fj_t2, with and without tiles
  {
    const unsigned channel = 7;
    bench.consume[channel] = true;
    FrameConfig config = FrameConfig::draw(bench.rng, 1, 5);
    bench.add_frame(channel, config, {}, kBudget, "budget");
    bench.add_frame(channel, config, {100}, kOk, "between");
    bench.add_frame(channel, config, {}, kAxi, "axi without tiles");
    bench.add_frame(channel, config, {200, 50}, kAxi, "axi with tiles");
    bench.add_frame(channel, config, {120}, kOk, "after axi");
    bench.drain(200000, "t2 status");
  }

  // Back-to-back single-tile frames of one channel
  {
    const unsigned channel = 1;
    bench.consume[channel] = true;
    bench.chunks.rate = 1.0;
    for (unsigned n = 0; n < 8; ++n) {
      FrameConfig config = FrameConfig::draw(bench.rng, static_cast<unsigned>(n % 3), n % 6);
      bench.add_frame(channel, config, {bench.rng.below(300)}, kOk, "back to back " + std::to_string(n));
    }
    bench.drain(400000, "back to back");
    bench.chunks.rate = 0.8;
  }

  channel_mix(bench, 240);

  // Tile-parts: Psot patched per tile-part, TPsot and TNsot, one tile_written per tile, drops mid-part
  bench.part_rate = 0.7;
  channel_mix(bench, 120);
  bench.part_rate = 0.0;

  // Throughput: one channel, 16-byte chunks every cycle, no DRAM backpressure
  {
    fast_memory(bench.mem);
    bench.contexts.ready_rate = 1.0;
    bench.ring_port.ready_rate = 1.0;
    bench.chunks.rate = 1.0;
    const unsigned channel = 0;
    bench.set_ring(channel, 0x40000);
    bench.consume[channel] = true;
    bench.drain(100000, "before throughput");
    bench.chunks.data_bytes = 0;
    FrameConfig config = FrameConfig::draw(bench.rng, 0, 5);
    const int index = bench.add_frame(channel, config, {64 * 1024}, kOk, "throughput");
    // every DATA chunk of this frame carries 16 bytes
    for (Chunk& chunk : bench.chunks.queue)
      if (chunk.frame == index && chunk.kind == kData) chunk.count = 16;
    bench.frames[static_cast<size_t>(index)].codestream.clear();
    {
      std::vector<uint8_t> packets;
      for (const Chunk& chunk : bench.chunks.queue)
        if (chunk.frame == index && chunk.kind == kData) packets.insert(packets.end(), chunk.data.begin(), chunk.data.end());
      Frame& frame = bench.frames[static_cast<size_t>(index)];
      frame.codestream = model::main_header(config.params());
      model::append_tile_part(frame.codestream, static_cast<int>(frame.tiles[0]), packets);
      model::append_eoc(frame.codestream);
    }
    const uint64_t start = sim.cycle();
    bench.drain(200000, "throughput");
    const uint64_t cycles = bench.chunks.last_data_cycle - bench.chunks.first_data_cycle + 1;
    const double rate = static_cast<double>(bench.chunks.data_bytes) / static_cast<double>(cycles);
    std::printf("throughput: %" PRIu64 " bytes in %" PRIu64 " cycles, %.2f bytes per cycle (frame took %" PRIu64
                " cycles)\n",
                bench.chunks.data_bytes, cycles, rate, sim.cycle() - start);
    const double middle = 32768.0 / static_cast<double>(bench.chunks.three_quarter_cycle - bench.chunks.quarter_cycle);
    std::printf("throughput: %.2f bytes per cycle over the middle 32 KiB\n", middle);
    sim.check(rate >= 15.5 && middle >= 15.9, "sustained rate %.2f (middle %.2f) bytes per cycle is below 16", rate,
              middle);
    slow_memory(bench.mem);
    bench.contexts.ready_rate = 0.7;
    bench.ring_port.ready_rate = 0.7;
    bench.chunks.rate = 0.8;
  }

  std::printf("frames: %" PRIu64 " complete, %" PRIu64 " OK, %" PRIu64 " RING, %" PRIu64 " AXI, %" PRIu64
              " commits wrapped the ring, %" PRIu64 " write errors, read pointer moved during %" PRIu64 " saved and %" PRIu64
              " dropped\n",
              bench.completions, bench.ok_frames, bench.ring_frames, bench.axi_frames, bench.wraps,
              bench.write_error_frames, bench.raced_ok,
              bench.raced_ring);
  sim.check(bench.ring_frames >= 8 && bench.write_error_frames >= 2 && bench.wraps >= 20,
            "the run did not reach its cases");
  return sim.finish();
}

}  // namespace

int main(int argc, char** argv) { return run(argc, argv); }
