// fj_t2 on fj_mem against the packet model: framing, tile bytes, drops, errors and resets
#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "Vfj_t2_tb.h"
#include "axi_mem.h"
#include "fj_model_encoder.h"
#include "fj_model_frame.h"
#include "fj_model_t2.h"
#include "fj_regs.h"
#include "sim.h"
#include "verilated.h"

namespace {

using Top = Vfj_t2_tb;
using fj::Rng;
namespace model = fj::model;

constexpr unsigned kChunkFrameStart = 0;
constexpr unsigned kChunkTileStart = 1;
constexpr unsigned kChunkData = 2;
constexpr unsigned kChunkTileEnd = 3;
constexpr unsigned kChunkFrameEnd = 4;
constexpr unsigned kChunkPartStart = 5;
constexpr unsigned kStatusOk = 0;
constexpr unsigned kStatusBudget = 2;
constexpr unsigned kStatusAxi = 3;
constexpr unsigned kContextWords = 35;
constexpr unsigned kContextLatency = 3;
constexpr uint64_t kRecordBytes = 512;
constexpr int kPassJobShift = 24;

// One chunk as seen at the port
struct Chunk {
  unsigned kind = 0;
  unsigned channel = 0;
  unsigned context = 0;
  unsigned tile = 0;
  unsigned status = 0;
  bool overflow = false;
  bool clip = false;
  std::vector<uint8_t> bytes;
};

// A frame as fj_rate hands it over, with what fj_t2 must make of it
struct FrameCase {
  std::string name;
  unsigned channel = 0;
  unsigned context = 0;
  unsigned status = kStatusOk;
  bool overflow = false;
  bool clip = false;
  uint32_t coded_base = 0;
  std::array<uint32_t, kContextWords> words{};
  unsigned tiles = 0;
  // kept counts of every tile, geometric order
  std::vector<std::vector<unsigned>> kept;
  std::vector<std::vector<uint8_t>> expected;  // packet bytes per tile
  std::vector<std::vector<model::PacketInfo>> packets;
  std::vector<model::TileLayout> layouts;
  std::vector<std::vector<int>> parts;  // tile-part of each packet
  int layers = 1;
  int order = 0;
  uint64_t blocks = 0;
  bool drop = false;          // ring_drop after a few data chunks
  bool read_error = false;    // one record read fails
  // fj_rate's second record read failed at this (tile, block): it and every later block come
  // flagged, with no pass kept
  bool keep_error = false;
  unsigned error_tile = 0;
  unsigned error_block = 0;
  uint64_t error_address = 0;
};

// Frame source: decided messages, kept counts and the frame context
class Source : public fj::Agent {
 public:
  Source(Top& top, Rng rng) : top_(top), rng_(rng) {}

  double gap = 0.2;
  double ctx_stall = 0.2;
  std::deque<const FrameCase*> frames;
  uint64_t first_cycle_offers = 0;

  void reset() override {
    frames.clear();
    keeps_.clear();
    pending_.clear();
    decided_sent_ = false;
    after_reset_ = true;
  }

  // The frame context of the frame the decision names
  const FrameCase* lookup(unsigned channel, unsigned context) const {
    for (const FrameCase* frame : contexts_)
      if (frame->channel == channel && frame->context == context) return frame;
    return nullptr;
  }

  void bind_context(const FrameCase* frame) {
    contexts_.erase(std::remove_if(contexts_.begin(), contexts_.end(),
                                   [&](const FrameCase* other) {
                                     return other->channel == frame->channel && other->context == frame->context;
                                   }),
                    contexts_.end());
    contexts_.push_back(frame);
  }

  bool idle() const { return frames.empty() && keeps_.empty(); }

  void drive(const fj::Tick& tick) override {
    top_.decided_valid = 0;
    top_.keep_valid = 0;
    top_.ctx_req_ready = 0;
    top_.ctx_rsp_valid = 0;
    if (tick.in_reset) {
      after_reset_ = true;
      return;
    }
    const bool first_cycle = after_reset_;
    after_reset_ = false;

    // decided frame, offered in the first cycle after reset when one waits
    if (!frames.empty() && !decided_sent_ && (first_cycle || !rng_.chance(gap))) {
      const FrameCase& frame = *frames.front();
      top_.decided_valid = 1;
      top_.decided_channel = frame.channel;
      top_.decided_context = frame.context;
      top_.decided_tile_count = frame.tiles;
      top_.decided_coded_base = frame.coded_base;
      top_.decided_status = frame.status;
      top_.decided_coder_overflow = frame.overflow;
      top_.decided_clip = frame.clip;
      if (first_cycle) ++first_cycle_offers;
    }

    // kept counts, in frame order
    if (!keeps_.empty() && !rng_.chance(gap)) {
      const Keep& keep = keeps_.front();
      top_.keep_valid = 1;
      top_.keep_channel = keep.channel;
      top_.keep_context = keep.context;
      top_.keep_tile_index = keep.tile;
      top_.keep_block_index = keep.block;
      top_.keep_kept = keep.kept;
      top_.keep_error = keep.error;
      top_.keep_tile_last = keep.tile_last;
    }

    // frame context, answered a fixed latency after each request
    top_.ctx_req_ready = !rng_.chance(ctx_stall);
    if (!pending_.empty() && pending_.front().due == tick.cycle) {
      top_.ctx_rsp_valid = 1;
      top_.ctx_rsp_data = pending_.front().data;
      pending_.pop_front();
    }
  }

  void commit(const fj::Tick& tick) override {
    if (tick.in_reset) return;
    if (top_.decided_valid && top_.decided_ready) {
      const FrameCase* frame = frames.front();
      decided_sent_ = true;
      if (frame->status == kStatusOk) {
        for (unsigned t = 0; t < frame->tiles; ++t) {
          const std::vector<unsigned>& kept = frame->kept[t];
          for (size_t b = 0; b < kept.size(); ++b) {
            const bool flagged = frame->keep_error && (t > frame->error_tile ||
                                                       (t == frame->error_tile && b >= frame->error_block));
            keeps_.push_back(Keep{frame->channel, frame->context, t, static_cast<unsigned>(b),
                                  flagged ? 0u : kept[b], flagged,
                                  b + 1 == kept.size()});
          }
        }
      }
      frames.pop_front();
      decided_sent_ = false;
    }
    if (top_.keep_valid && top_.keep_ready) keeps_.pop_front();
    if (top_.ctx_req_valid && top_.ctx_req_ready) {
      const FrameCase* frame = lookup(top_.ctx_req_channel, top_.ctx_req_context);
      uint32_t data = 0;
      if (frame && top_.ctx_req_word < kContextWords) data = frame->words[top_.ctx_req_word];
      pending_.push_back(Response{tick.cycle + kContextLatency, data});
    }
  }

 private:
  struct Keep {
    unsigned channel, context, tile, block, kept;
    bool error;
    bool tile_last;
  };
  struct Response {
    uint64_t due;
    uint32_t data;
  };

  Top& top_;
  Rng rng_;
  std::deque<Keep> keeps_;
  std::deque<Response> pending_;
  std::vector<const FrameCase*> contexts_;
  bool decided_sent_ = false;
  bool after_reset_ = true;
};

// Chunk sink with backpressure, ring drops and poison reports
class Sink : public fj::Agent {
 public:
  Sink(Top& top, fj::Checker& checker, Rng rng) : top_(top), checker_(checker), rng_(rng) {}

  double stall = 0.2;
  std::vector<Chunk> chunks;
  unsigned poisons = 0;
  unsigned last_poison_channel = 0;
  unsigned last_poison_context = 0;
  // ring drop after this many data chunks of the frame, if armed
  bool drop_armed = false;
  unsigned drop_after = 0;
  unsigned drop_channel = 0;
  unsigned drop_context = 0;
  uint64_t first_data_cycle = 0;
  uint64_t last_data_cycle = 0;
  uint64_t data_bytes = 0;
  uint64_t header_busy_cycles = 0;
  bool trace = false;

  void reset() override {
    chunks.clear();
    drop_armed = false;
  }

  void drive(const fj::Tick& tick) override {
    top_.chunk_ready = 0;
    top_.ring_drop_valid = 0;
    if (tick.in_reset) return;
    top_.chunk_ready = !rng_.chance(stall);
    if (drop_armed && data_seen_ >= drop_after) {
      top_.ring_drop_valid = 1;
      top_.ring_drop_channel = drop_channel;
      top_.ring_drop_context = drop_context;
      drop_armed = false;
    }
  }

  void commit(const fj::Tick& tick) override {
    if (tick.in_reset) {
      if (tick.reset_cycles >= 2) {
        checker_.check(!top_.chunk_valid, "chunk valid in reset");
        checker_.check(!top_.decided_ready && !top_.keep_ready, "ready high in reset");
      }
      return;
    }
    if (trace && top_.m_axi_arvalid && top_.m_axi_arready)
      std::printf("trace %" PRIu64 ": read id %u address 0x%08x beats %u\n", tick.cycle, top_.m_axi_arid,
                  top_.m_axi_araddr, top_.m_axi_arlen + 1u);
    if (trace && top_.segment_taken)
      std::printf("trace %" PRIu64 ": run 0x%08x bytes %u%s\n", tick.cycle, top_.segment_address,
                  top_.segment_length, top_.segment_packet_end ? " packet end" : "");
    if (top_.poison_valid) {
      ++poisons;
      last_poison_channel = top_.poison_channel;
      last_poison_context = top_.poison_context;
    }
    if (top_.header_busy) ++header_busy_cycles;
    if (!(top_.chunk_valid && top_.chunk_ready)) return;
    Chunk chunk;
    chunk.kind = top_.chunk_kind;
    chunk.channel = top_.chunk_channel;
    chunk.context = top_.chunk_context;
    chunk.tile = top_.chunk_tile_index;
    chunk.status = top_.chunk_status;
    chunk.overflow = top_.chunk_coder_overflow;
    chunk.clip = top_.chunk_clip;
    if (chunk.kind == kChunkData) {
      const unsigned count = top_.chunk_count;
      checker_.check(count >= 1 && count <= 16, "data chunk of %u bytes", count);
      for (unsigned i = 0; i < count && i < 16; ++i)
        chunk.bytes.push_back(static_cast<uint8_t>(top_.chunk_data[i / 4] >> (8 * (i % 4))));
      ++data_seen_;
      if (data_bytes == 0) first_data_cycle = tick.cycle;
      last_data_cycle = tick.cycle;
      data_bytes += count;
    }
    if (chunk.kind == kChunkTileStart) chunk.bytes.push_back(static_cast<uint8_t>(top_.chunk_data[0]));
    if (chunk.kind == kChunkFrameStart) data_seen_ = 0;
    chunks.push_back(chunk);
  }

 private:
  Top& top_;
  fj::Checker& checker_;
  Rng rng_;
  unsigned data_seen_ = 0;
};

// Frame geometry and settings of one case
struct Shape {
  unsigned format = 0;  // 0 mono, 1 4:4:4, 2 4:2:2
  unsigned depth = 8;
  unsigned levels = 2;
  bool block32 = false;
  unsigned width = 64;
  unsigned height = 64;
  unsigned tile_width = 64;
  unsigned tile_height = 64;
  unsigned image_x = 0;
  unsigned image_y = 0;
  unsigned tile_x = 0;
  unsigned tile_y = 0;
  unsigned layers = 1;
  unsigned order = 0;
  uint32_t budget = 0xffffffffu;  // trims when small
  bool random_layers = false;     // record layer counts drawn at random
  unsigned max_jobs = 1;
  std::array<uint8_t, 6> precincts{0xff, 0xff, 0xff, 0xff, 0xff, 0xff};  // PPy << 4 | PPx
  bool tile_parts = false;
};

// Precinct exponents drawn for a shape, with blocks of at least 4x4 so a tile stays within 8192 blocks
std::array<uint8_t, 6> draw_precincts(Rng& rng) {
  std::array<uint8_t, 6> result{};
  for (unsigned r = 0; r < 6; ++r) {
    const unsigned low = r == 0 ? 2 : 3;
    const unsigned ppx = rng.chance(0.2) ? 15 : static_cast<unsigned>(rng.range(low, 7));
    const unsigned ppy = rng.chance(0.2) ? 15 : static_cast<unsigned>(rng.range(low, 7));
    result[r] = static_cast<uint8_t>(ppy << 4 | ppx);
  }
  return result;
}

class Bench {
 public:
  Bench(fj::Sim<Top>& sim, fj::AxiMem& memory, Source& source, Sink& sink, Rng rng)
      : sim_(sim), memory_(memory), source_(source), sink_(sink), rng_(rng) {}

  // Input planes: smooth ramps, noise, and flat regions that give blocks without passes
  std::vector<model::Plane> planes(const model::EncoderConfig& config) {
    const model::ImageGeometry image = model::config_geometry(config);
    std::vector<model::Plane> result;
    for (size_t c = 0; c < image.components.size(); ++c) {
      const model::Rect area = image.component_area(static_cast<int>(c));
      model::Plane plane;
      plane.width = area.width();
      plane.height = area.height();
      plane.bits = image.components[c].bits;
      const uint32_t top = (1u << plane.bits) - 1;
      const unsigned style = static_cast<unsigned>(rng_.below(3));
      for (int64_t y = 0; y < plane.height; ++y) {
        for (int64_t x = 0; x < plane.width; ++x) {
          uint32_t value;
          if (x < plane.width / 3 && y < plane.height / 2) {
            value = top / 2;
          } else if (style == 0) {
            value = static_cast<uint32_t>(rng_.below(top + 1));
          } else if (style == 1) {
            value = static_cast<uint32_t>((x * 7 + y * 3) & top);
          } else {
            value = static_cast<uint32_t>(((x ^ y) * 13 + rng_.below(8)) & top);
          }
          plane.samples.push_back(static_cast<uint16_t>(value));
        }
      }
      result.push_back(plane);
    }
    return result;
  }

  // Encodes a case with the model and lays out its records and coded passes in memory
  std::unique_ptr<FrameCase> build(const std::string& name, const Shape& shape, unsigned channel, unsigned context) {
    model::EncoderConfig config;
    config.set_format(shape.format, shape.depth, shape.format == 1 && rng_.chance(0.5) ? 1 : 0, shape.levels,
                      shape.block32);
    config.set_order(shape.order, shape.layers);
    config.set_frame(shape.width, shape.height);
    config.set_tile(shape.tile_width, shape.tile_height);
    config.set_image_offset(shape.image_x, shape.image_y);
    config.set_tile_offset(shape.tile_x, shape.tile_y);
    config.set_budget(shape.budget);
    // Frame start refuses precincts below the default size, so the model is told to take them here
    bool small = false;
    for (unsigned r = 0; r < 6; ++r) small = small || shape.precincts[r] != 0xff;
    config.small_precincts = small;
    config.at(FJ_CFG_PRECINCT0) = 0;
    config.at(FJ_CFG_PRECINCT1) = 0;
    for (unsigned r = 0; r < 6; ++r)
      config.at(r < 4 ? FJ_CFG_PRECINCT0 : FJ_CFG_PRECINCT1) |= static_cast<uint32_t>(shape.precincts[r]) << (8 * (r % 4));
    if (shape.tile_parts) config.at(FJ_CFG_FORMAT) |= FJ_CFG_FORMAT_TILE_PARTS_MASK;
    const model::EncodedFrame encoded = model::encode_frame(planes(config), config);
    if (encoded.status == model::FrameStatus::kBudget) {
      // rate control drops such a frame, so it comes without kept counts
      auto frame = std::make_unique<FrameCase>();
      frame->name = name + "_budget";
      frame->status = kStatusBudget;
      frame->channel = channel;
      frame->context = context;
      frame->tiles = static_cast<unsigned>(encoded.params.image.tile_count());
      frame->coded_base = static_cast<uint32_t>(next_base_);
      return frame;
    }
    if (encoded.status != model::FrameStatus::kOk) {
      sim_.error("case %s: the model gives status %d (%s)", name.c_str(), static_cast<int>(encoded.status),
                 encoded.reason.c_str());
      return nullptr;
    }

    auto frame = std::make_unique<FrameCase>();
    frame->name = name;
    frame->channel = channel;
    frame->context = context;
    frame->overflow = rng_.chance(0.2);
    frame->clip = rng_.chance(0.2);
    frame->coded_base = static_cast<uint32_t>(next_base_);
    for (unsigned w = 0; w < model::kConfigWords; ++w) frame->words[w] = config.words[w];
    for (unsigned w = model::kConfigWords; w < kContextWords; ++w) frame->words[w] = static_cast<uint32_t>(rng_.next());
    frame->tiles = static_cast<unsigned>(encoded.tiles.size());

    const int block_log2 = shape.block32 ? 5 : 6;
    const uint64_t per_block = kRecordBytes + 3 * (uint64_t{1} << (2 * block_log2));
    uint64_t tile_base = next_base_;
    for (const model::EncodedTile& tile : encoded.tiles) {
      const uint64_t blocks = tile.blocks.size();
      frame->blocks += blocks;
      std::vector<unsigned> kept;
      std::vector<model::PacketBlock> packet_blocks;
      std::vector<std::array<int, model::kMaxLayers>> layer_counts(blocks);
      for (const model::EncodedBlock& block : tile.blocks) {
        kept.push_back(static_cast<unsigned>(block.kept));
        std::array<int, model::kMaxLayers> counts{};
        const int passes = static_cast<int>(block.coded.passes.size());
        if (shape.random_layers) {
          // layer counts never fall, the last configured layer may stop short of the coded
          // passes (an extra plane coded past it), and the counts of layers beyond the
          // configured number repeat it
          int running = 0;
          for (unsigned l = 0; l < model::kMaxLayers; ++l) {
            if (l + 1 < shape.layers) running = std::min(passes, running + static_cast<int>(rng_.below(6)));
            if (l + 1 == shape.layers)
              running = rng_.chance(0.5) ? passes : std::min(passes, running + static_cast<int>(rng_.below(4)));
            counts[l] = running;
          }
        } else {
          counts.fill(passes);
        }
        layer_counts[packet_blocks.size()] = counts;
        model::PacketBlock packet;
        packet.zero_planes = block.zero_planes;
        // After the last layer a block has sent every kept pass, whatever its layer count
        for (unsigned l = 0; l < model::kMaxLayers; ++l)
          packet.layer_passes[l] = l + 1 >= shape.layers ? block.kept : std::min(counts[l], block.kept);
        packet.passes = &block.coded.passes;
        packet_blocks.push_back(packet);
      }
      frame->kept.push_back(kept);
      frame->packets.emplace_back();
      frame->layouts.push_back(tile.layout);
      frame->layers = static_cast<int>(shape.layers);
      frame->order = static_cast<int>(shape.order);
      frame->expected.push_back(model::encode_tile_packets(tile.layout, packet_blocks, static_cast<int>(shape.layers),
                                                           static_cast<model::Progression>(shape.order),
                                                           &frame->packets.back()));
      frame->parts.push_back(model::packet_tile_parts(tile.layout, static_cast<int>(shape.layers),
                                                      static_cast<model::Progression>(shape.order), shape.tile_parts));

      // Jobs of consecutive planes, placed in a shuffled completion order
      struct Job {
        size_t block;
        unsigned index;
        int first_pass;
        int end_pass;
      };
      std::vector<Job> jobs;
      std::vector<unsigned> job_counts(blocks, 1);
      for (size_t b = 0; b < blocks; ++b) {
        const int passes = static_cast<int>(tile.blocks[b].coded.passes.size());
        std::vector<int> cuts;
        for (int p = 1; p < passes; ++p)
          if (p % 3 == 1 && cuts.size() + 1 < shape.max_jobs && rng_.chance(0.3)) cuts.push_back(p);
        int start = 0;
        unsigned index = 0;
        for (size_t k = 0; k <= cuts.size(); ++k) {
          const int end = k < cuts.size() ? cuts[k] : passes;
          jobs.push_back(Job{b, index++, start, end});
          start = end;
        }
        job_counts[b] = index;
      }
      for (size_t i = jobs.size(); i > 1; --i) std::swap(jobs[i - 1], jobs[rng_.below(i)]);

      std::vector<std::vector<uint8_t>> records(blocks, std::vector<uint8_t>(kRecordBytes));
      for (auto& record : records)
        for (auto& byte : record) byte = static_cast<uint8_t>(rng_.next());
      uint64_t pointer = tile_base + blocks * kRecordBytes;
      for (const Job& job : jobs) {
        const model::EncodedBlock& block = tile.blocks[job.block];
        std::vector<uint8_t> bytes;
        for (int p = job.first_pass; p < job.end_pass; ++p) {
          const auto& pass = block.coded.passes[static_cast<size_t>(p)];
          bytes.insert(bytes.end(), pass.bytes.begin(), pass.bytes.begin() + pass.length);
        }
        memory_.load(pointer, bytes);
        if (trace_jobs)
          std::printf("job tile %" PRId64 " block %zu job %u at 0x%08" PRIx64 " bytes %zu\n", tile.index, job.block,
                      job.index, pointer, bytes.size());
        put32(records[job.block], 16 + 4 * job.index, static_cast<uint32_t>(pointer));
        pointer = (pointer + bytes.size() + 15) & ~uint64_t{15};
      }
      if (pointer > tile_base + blocks * per_block) sim_.error("case %s: coded data overflows its tile area", name.c_str());

      for (size_t b = 0; b < blocks; ++b) {
        const model::EncodedBlock& block = tile.blocks[b];
        std::vector<uint8_t>& record = records[b];
        const int passes = static_cast<int>(block.coded.passes.size());
        const uint32_t header = static_cast<uint32_t>(passes) | static_cast<uint32_t>(block.planes) << 6 |
                                static_cast<uint32_t>(block.zero_planes) << 11 | job_counts[b] << 16 | 1u << 31;
        put32(record, 0, header);
        uint32_t layers = 0;
        for (unsigned l = 0; l < model::kMaxLayers; ++l) layers |= static_cast<uint32_t>(layer_counts[b][l]) << (8 * l);
        put32(record, 4, layers);
        put32(record, 8, static_cast<uint32_t>(b) | static_cast<uint32_t>(tile.index) << 16);
        put32(record, 12, 0);
        // passes past the kept count may have lost their kept bit and length
        const bool cut = rng_.chance(0.3);
        unsigned job = 0;
        std::vector<int> job_starts;
        for (const Job& entry : jobs)
          if (entry.block == b) job_starts.push_back(entry.first_pass);
        std::sort(job_starts.begin(), job_starts.end());
        for (int p = 0; p < passes; ++p) {
          while (job + 1 < job_starts.size() && p >= job_starts[job + 1]) ++job;
          const auto& pass = block.coded.passes[static_cast<size_t>(p)];
          const bool dropped = cut && p >= block.kept;
          uint32_t word = dropped ? 0 : static_cast<uint32_t>(pass.length) | 1u << 16;
          word |= static_cast<uint32_t>(pass.plane) << 17 | static_cast<uint32_t>(pass.type) << 22;
          word |= job << kPassJobShift;
          put32(record, 80 + 8 * p, word);
          put32(record, 84 + 8 * p, static_cast<uint32_t>(pass.distortion));
        }
        memory_.load(tile_base + b * kRecordBytes, record);
      }
      tile_base += blocks * per_block;
    }
    next_base_ = (tile_base + 0x10000) & ~uint64_t{0xfff};
    if (rng_.chance(0.5)) next_base_ += 0x800;
    return frame;
  }

  // A decided frame without keeps
  std::unique_ptr<FrameCase> refused(unsigned status, unsigned channel, unsigned context) {
    auto frame = std::make_unique<FrameCase>();
    frame->name = status == kStatusBudget ? "budget" : "axi";
    frame->status = status;
    frame->channel = channel;
    frame->context = context;
    frame->tiles = 3;
    frame->coded_base = 0x100000;
    return frame;
  }

  // Runs one frame to its FRAME_END and checks its chunks
  bool run(const FrameCase& frame, bool queue = true, uint64_t limit = 3000000) {
    source_.bind_context(&frame);
    if (queue) source_.frames.push_back(&frame);
    if (frame.read_error) {
      memory_.config().errors.push_back(fj::AxiErrorRange{frame.error_address, 16, fj::kAxiSlvErr, true, false});
    }
    if (frame.drop) {
      sink_.drop_armed = true;
      sink_.drop_after = 4;
      sink_.drop_channel = frame.channel;
      sink_.drop_context = frame.context;
    }
    const unsigned poisons = sink_.poisons;
    const uint64_t start = sim_.cycle();
    const bool done = sim_.run_until([&] {
      return (!sink_.chunks.empty() && sink_.chunks.back().kind == kChunkFrameEnd) ||
             sim_.cycle() - start > limit;
    });
    memory_.config().errors.clear();
    sink_.drop_armed = false;
    if (!done || sink_.chunks.empty() || sink_.chunks.back().kind != kChunkFrameEnd) {
      sim_.error("case %s: no FRAME_END after %" PRIu64 " cycles", frame.name.c_str(), sim_.cycle() - start);
      return false;
    }
    // let the poison pulse land
    sim_.step(4);
    check(frame, poisons);
    sink_.chunks.clear();
    size_t packets = 0;
    for (const auto& tile : frame.packets) packets += tile.size();
    std::printf("case %s: %u tiles, %" PRIu64 " blocks, %zu packets, %" PRIu64 " cycles\n", frame.name.c_str(),
                frame.tiles, frame.blocks, packets, sim_.cycle() - start);
    return true;
  }

  void check(const FrameCase& frame, unsigned poisons_before) {
    const std::vector<Chunk>& chunks = sink_.chunks;
    size_t at = 0;
    const char* name = frame.name.c_str();
    auto expect_kind = [&](unsigned kind, const char* what) {
      if (at >= chunks.size()) {
        sim_.error("case %s: chunks end before %s", name, what);
        return false;
      }
      if (chunks[at].kind != kind) {
        sim_.error("case %s: chunk %zu is kind %u, expected %s", name, at, chunks[at].kind, what);
        return false;
      }
      return true;
    };
    if (!expect_kind(kChunkFrameStart, "FRAME_START")) return;
    sim_.check(chunks[at].channel == frame.channel && chunks[at].context == frame.context,
               "case %s: FRAME_START names channel %u context %u", name, chunks[at].channel, chunks[at].context);
    ++at;
    const bool refused = frame.status != kStatusOk;
    for (unsigned t = 0; !refused && t < frame.tiles; ++t) {
      if (!expect_kind(kChunkTileStart, "TILE_START")) return;
      sim_.check(chunks[at].tile == t, "case %s: TILE_START of tile %u, expected %u", name, chunks[at].tile, t);
      // TILE_START carries the tile-part count, and PART_START precedes each later tile-part's first packet
      std::vector<size_t> part_offsets;
      const std::vector<int>& parts = frame.parts[t];
      const std::vector<model::PacketInfo>& infos = frame.packets[t];
      for (size_t p = 1; p < parts.size() && p < infos.size(); ++p)
        if (parts[p] != parts[p - 1]) part_offsets.push_back(infos[p].offset);
      const unsigned part_count = parts.empty() ? 1u : static_cast<unsigned>(parts.back() + 1);
      sim_.check(!chunks[at].bytes.empty() && chunks[at].bytes[0] == part_count,
                 "case %s tile %u: TILE_START gives %d tile-parts, expected %u", name, t,
                 chunks[at].bytes.empty() ? -1 : chunks[at].bytes[0], part_count);
      ++at;
      std::vector<uint8_t> bytes;
      std::vector<size_t> seen_offsets;
      while (at < chunks.size() && (chunks[at].kind == kChunkData || chunks[at].kind == kChunkPartStart)) {
        if (chunks[at].kind == kChunkPartStart) {
          seen_offsets.push_back(bytes.size());
          sim_.check(chunks[at].tile == t, "case %s: PART_START of tile %u in tile %u", name, chunks[at].tile, t);
        }
        bytes.insert(bytes.end(), chunks[at].bytes.begin(), chunks[at].bytes.end());
        ++at;
      }
      if (!frame.drop && !frame.read_error && !frame.keep_error) {
        sim_.check(seen_offsets == part_offsets, "case %s tile %u: %zu PART_START chunks, expected %zu at the model's offsets",
                   name, t, seen_offsets.size(), part_offsets.size());
      } else {
        sim_.check(seen_offsets.size() == part_offsets.size(), "case %s tile %u: %zu PART_START chunks, expected %zu",
                   name, t, seen_offsets.size(), part_offsets.size());
      }
      if (!frame.drop && !frame.read_error && !frame.keep_error) {
        const std::vector<uint8_t>& expected = frame.expected[t];
        size_t first = 0;
        while (first < bytes.size() && first < expected.size() && bytes[first] == expected[first]) ++first;
        const bool same = sim_.check(bytes.size() == expected.size() && first == expected.size(),
                   "case %s tile %u: %zu bytes, expected %zu, first difference at byte %zu", name, t, bytes.size(),
                   expected.size(), first);
        if (!same && verbose_) {
          for (const model::PacketInfo& packet : frame.packets[t])
            std::printf("  packet layer %d precinct %" PRId64 " at %zu: header %zu body %zu blocks %zu\n", packet.layer,
                        packet.precinct, packet.offset, packet.header_bytes, packet.body_bytes, packet.included.size());
          std::printf("  seen    :");
          for (size_t i = first >= 8 ? first - 8 : 0; i < bytes.size() && i < first + 24; ++i) std::printf(" %02x", bytes[i]);
          std::printf("\n  expected:");
          for (size_t i = first >= 8 ? first - 8 : 0; i < expected.size() && i < first + 24; ++i)
            std::printf(" %02x", expected[i]);
          std::printf("\n");
          if (first + 16 <= bytes.size()) {
            const auto found = std::search(expected.begin(), expected.end(), bytes.begin() + static_cast<int64_t>(first),
                                           bytes.begin() + static_cast<int64_t>(first) + 16);
            std::printf("  seen bytes from %zu are expected bytes from %td\n", first, found - expected.begin());
          }
          verbose_ = false;
          std::vector<model::ParsedBlock> seen_blocks;
          std::vector<model::ParsedBlock> expected_blocks;
          std::string seen_error;
          std::string expected_error;
          const model::TileLayout& layout = frame.layouts[t];
          const auto progression = static_cast<model::Progression>(frame.order);
          model::decode_tile_packets(layout, bytes.data(), bytes.size(), frame.layers, progression, &seen_blocks,
                                     &seen_error);
          model::decode_tile_packets(layout, expected.data(), expected.size(), frame.layers, progression,
                                     &expected_blocks, &expected_error);
          std::printf("  parse: seen '%s' expected '%s'\n", seen_error.c_str(), expected_error.c_str());
          for (size_t b = 0; b < seen_blocks.size() && b < expected_blocks.size(); ++b) {
            const model::ParsedBlock& x = seen_blocks[b];
            const model::ParsedBlock& y = expected_blocks[b];
            std::string lengths_x, lengths_y;
            for (const auto& pass : x.passes) lengths_x += " " + std::to_string(pass.size());
            for (const auto& pass : y.passes) lengths_y += " " + std::to_string(pass.size());
            if (x.first_layer != y.first_layer || x.zero_planes != y.zero_planes || lengths_x != lengths_y)
              std::printf("  block %zu (c%d r%d b%d): seen layer %d zero %d passes%s; expected layer %d zero %d passes%s\n", b,
                          layout.blocks[b].component, layout.blocks[b].resolution,
                          static_cast<int>(layout.blocks[b].band), x.first_layer, x.zero_planes, lengths_x.c_str(),
                          y.first_layer, y.zero_planes, lengths_y.c_str());
          }
        }
      }
      if (!expect_kind(kChunkTileEnd, "TILE_END")) return;
      sim_.check(chunks[at].tile == t, "case %s: TILE_END of tile %u, expected %u", name, chunks[at].tile, t);
      ++at;
    }
    if (!expect_kind(kChunkFrameEnd, "FRAME_END")) return;
    const unsigned status = frame.read_error || frame.keep_error ? kStatusAxi : frame.status;
    sim_.check(chunks[at].status == status, "case %s: FRAME_END status %u, expected %u", name, chunks[at].status,
               status);
    sim_.check(chunks[at].overflow == frame.overflow && chunks[at].clip == frame.clip,
               "case %s: FRAME_END flags %d %d, expected %d %d", name, chunks[at].overflow, chunks[at].clip,
               frame.overflow, frame.clip);
    sim_.check(at + 1 == chunks.size(), "case %s: %zu chunks after FRAME_END", name, chunks.size() - at - 1);
    const unsigned poisons = sink_.poisons - poisons_before;
    if (frame.read_error) {
      sim_.check(poisons == 1 && sink_.last_poison_channel == frame.channel &&
                     sink_.last_poison_context == frame.context,
                 "case %s: %u poison reports, expected one for this frame", name, poisons);
    } else {
      sim_.check(poisons == 0, "case %s: %u poison reports", name, poisons);
    }
  }

  // Address of the first record of the frame's last tile, where a read error goes
  uint64_t last_tile_record(const FrameCase& frame, const Shape& shape) const {
    const uint64_t per_block = kRecordBytes + 3 * (uint64_t{1} << (shape.block32 ? 10 : 12));
    uint64_t base = frame.coded_base;
    for (unsigned t = 0; t + 1 < frame.tiles; ++t) base += frame.kept[t].size() * per_block;
    return base;
  }

 private:
  static void put32(std::vector<uint8_t>& bytes, size_t offset, uint32_t value) {
    for (int i = 0; i < 4; ++i) bytes[offset + static_cast<size_t>(i)] = static_cast<uint8_t>(value >> (8 * i));
  }

  fj::Sim<Top>& sim_;
  fj::AxiMem& memory_;
  Source& source_;
  Sink& sink_;
  Rng rng_;
  uint64_t next_base_ = 0x01000000;
  bool verbose_ = true;

 public:
  bool trace_jobs = false;
};

void traffic(fj::AxiMem& memory, Source& source, Sink& sink, double gaps, unsigned latency) {
  fj::AxiMemConfig& config = memory.config();
  config.min_latency = 1;
  config.max_latency = latency;
  config.arready_stall = gaps;
  config.rvalid_gap = gaps;
  source.gap = gaps;
  source.ctx_stall = gaps;
  sink.stall = gaps;
}

}  // namespace

int main(int argc, char** argv) {
  fj::Sim<Top> sim("t2_unit", argc, argv, 20000000);
  Top& top = sim.top();
  Rng& rng = sim.rng();
  uint64_t short_run = 0;
  sim.plusarg("short", short_run);
  uint64_t trace = 0;
  sim.plusarg("trace", trace);

  fj::AxiMemConfig config;
  config.max_latency = 100;
  config.reorder_ids = true;
  config.interleave_reads = sim.seed() % 2 == 0;
  config.clients.push_back({"t2", 48, 63, 0, 0});

  fj::AxiMem memory(FJ_AXI_PORTS(top), sim.checker(), rng.fork(1), config);
  Source source(top, rng.fork(2));
  Sink sink(top, sim.checker(), rng.fork(3));
  sim.add(source);
  sim.add(sink);
  sim.add(memory);
  sink.trace = trace != 0;
  Bench bench(sim, memory, source, sink, rng.fork(4));
  bench.trace_jobs = trace != 0;
  std::vector<std::unique_ptr<FrameCase>> cases;
  sim.reset(10);

  auto make = [&](const std::string& name, const Shape& shape, unsigned channel, unsigned context) {
    cases.push_back(bench.build(name, shape, channel, context));
    return cases.back().get();
  };

  // Reset with a frame in flight, then a frame offered in the first cycle after it
  auto reset_in_traffic = [&](const FrameCase* interrupted, const FrameCase* next, unsigned after_chunks) {
    source.bind_context(interrupted);
    source.frames.push_back(interrupted);
    sim.run_until([&] { return sink.chunks.size() >= after_chunks; });
    sim.assert_reset();
    sim.step(3);
    // queued after the agents dropped their traffic, so it is offered as reset ends
    source.frames.push_back(next);
    sim.release_reset();
    bench.run(*next, false);
  };

  if (short_run) {
    traffic(memory, source, sink, 0.2, 30);
    Shape small;
    small.width = 48;
    small.height = 40;
    small.tile_width = 32;
    small.tile_height = 32;
    small.levels = 1;
    small.block32 = true;
    const FrameCase* first = make("short", small, 1, 0);
    if (first) bench.run(*first);
    const FrameCase* interrupted = make("short_interrupted", small, 2, 1);
    const FrameCase* after = make("short_after_reset", small, 3, 0);
    if (interrupted && after) reset_in_traffic(interrupted, after, 4);
    sim.check(source.first_cycle_offers >= 1, "no frame was offered in the first cycle after reset");
    return sim.finish();
  }

  // Directed cases
  traffic(memory, source, sink, 0.2, 100);
  std::vector<std::pair<std::string, Shape>> shapes;
  {
    Shape s;
    s.format = 0; s.depth = 8; s.levels = 0; s.width = 64; s.height = 64; s.tile_width = 64; s.tile_height = 64;
    shapes.emplace_back("mono8_l0_64", s);
    s.levels = 5; s.width = 96; s.height = 80; s.tile_width = 96; s.tile_height = 80; s.depth = 10;
    shapes.emplace_back("mono10_l5", s);
    s.format = 1; s.depth = 12; s.levels = 3; s.block32 = true; s.width = 80; s.height = 72; s.tile_width = 48;
    s.tile_height = 40; s.image_x = 5; s.image_y = 3; s.tile_x = 2; s.tile_y = 1;
    shapes.emplace_back("rgb12_l3_tiles_odd", s);
    s = Shape();
    s.format = 2; s.depth = 10; s.levels = 2; s.width = 99; s.height = 50; s.tile_width = 37; s.tile_height = 29;
    s.image_x = 7; s.image_y = 9; s.tile_x = 4; s.tile_y = 6; s.block32 = true;
    shapes.emplace_back("yuv422_l2_tiles", s);
    s = Shape();
    s.format = 1; s.depth = 9; s.levels = 4; s.width = 70; s.height = 66; s.tile_width = 70; s.tile_height = 66;
    s.max_jobs = 4;
    shapes.emplace_back("rgb9_l4_jobs", s);
    s = Shape();
    s.format = 0; s.depth = 11; s.levels = 2; s.width = 128; s.height = 64; s.tile_width = 64; s.tile_height = 64;
    s.budget = 3000; s.max_jobs = 3;
    shapes.emplace_back("mono11_trimmed", s);
    s = Shape();
    s.format = 1; s.depth = 8; s.levels = 2; s.width = 64; s.height = 48; s.tile_width = 64; s.tile_height = 48;
    s.layers = 3; s.random_layers = true; s.order = 1; s.max_jobs = 2; s.block32 = true;
    shapes.emplace_back("rgb8_rlcp_3layers", s);
    s.layers = 4; s.order = 0;
    shapes.emplace_back("rgb8_lrcp_4layers", s);
    s.layers = 2; s.order = 2;
    shapes.emplace_back("rgb8_rpcl_2layers", s);
    s.layers = 2; s.order = 3;
    shapes.emplace_back("rgb8_pcrl_2layers", s);
    s.layers = 4; s.order = 4; s.format = 2; s.width = 66;
    shapes.emplace_back("yuv422_cprl_4layers", s);
    // one-column tiles at odd columns leave the chroma tile-components empty
    s = Shape();
    s.format = 2; s.depth = 8; s.levels = 1; s.width = 6; s.height = 20; s.tile_width = 1; s.tile_height = 20;
    s.image_x = 3; s.tile_x = 3; s.block32 = true;
    shapes.emplace_back("yuv422_one_column_tiles", s);
    s = Shape();
    s.format = 1; s.depth = 10; s.levels = 5; s.width = 200; s.height = 70; s.tile_width = 100; s.tile_height = 70;
    s.image_x = 11; s.image_y = 5; s.tile_x = 3; s.tile_y = 2; s.max_jobs = 3; s.budget = 20000;
    shapes.emplace_back("rgb10_l5_64_trimmed_jobs", s);
  }
  unsigned channel = 0;
  for (const auto& [name, shape] : shapes) {
    const FrameCase* frame = make(name, shape, channel % 8, channel % 2);
    ++channel;
    if (frame) bench.run(*frame);
  }

  // Frames refused by rate control
  cases.push_back(bench.refused(kStatusBudget, 4, 1));
  bench.run(*cases.back());
  cases.push_back(bench.refused(kStatusAxi, 5, 0));
  bench.run(*cases.back());

  // A read error in the last tile, and a ring drop in mid-frame
  {
    Shape s;
    s.format = 1; s.levels = 2; s.width = 96; s.height = 64; s.tile_width = 48; s.tile_height = 64; s.block32 = true;
    FrameCase* frame = make("read_error", s, 6, 1);
    if (frame) {
      frame->read_error = true;
      frame->error_address = bench.last_tile_record(*frame, s);
      bench.run(*frame);
    }
    // fj_rate flags the kept counts from a block of the second tile on, then from the last block of
    // the last tile alone; each frame ends with AXI and the next one of its context is whole again
    FrameCase* flagged = make("keep_error", s, 3, 0);
    if (flagged) {
      flagged->keep_error = true;
      flagged->error_tile = 1;
      flagged->error_block = static_cast<unsigned>(flagged->kept[1].size() / 2);
      bench.run(*flagged);
    }
    FrameCase* flagged_last = make("keep_error_last_block", s, 3, 0);
    if (flagged_last) {
      flagged_last->keep_error = true;
      flagged_last->error_tile = flagged_last->tiles - 1;
      flagged_last->error_block = static_cast<unsigned>(flagged_last->kept.back().size() - 1);
      bench.run(*flagged_last);
    }
    const FrameCase* after_flagged = make("after_keep_error", s, 3, 0);
    if (after_flagged) bench.run(*after_flagged);
    FrameCase* dropped = make("ring_drop", s, 7, 0);
    if (dropped) {
      dropped->drop = true;
      bench.run(*dropped);
    }
    // the next frame is whole again
    const FrameCase* after = make("after_drop", s, 7, 1);
    if (after) bench.run(*after);
  }

  // Worst-case latency with full backpressure, and a throughput figure without any
  {
    traffic(memory, source, sink, 0.3, 400);
    Shape s;
    s.format = 1; s.depth = 10; s.levels = 3; s.width = 128; s.height = 96; s.tile_width = 64; s.tile_height = 96;
    const FrameCase* frame = make("latency400", s, 2, 0);
    if (frame) bench.run(*frame);

    traffic(memory, source, sink, 0.0, 100);
    s.width = 256; s.height = 128; s.tile_width = 256; s.tile_height = 128; s.levels = 5;
    sink.data_bytes = 0;
    sink.header_busy_cycles = 0;
    const uint64_t start = sim.cycle();
    const FrameCase* speed = make("throughput", s, 3, 1);
    if (speed) {
      bench.run(*speed);
      const uint64_t cycles = sim.cycle() - start;
      const uint64_t data_cycles = sink.last_data_cycle - sink.first_data_cycle + 1;
      std::printf("throughput: %" PRIu64 " blocks in %" PRIu64 " cycles (%.1f cycles per block), %" PRIu64
                  " bytes in %" PRIu64 " cycles of output (%.2f bytes per cycle)\n",
                  speed->blocks, cycles, static_cast<double>(cycles) / static_cast<double>(speed->blocks),
                  sink.data_bytes, data_cycles, static_cast<double>(sink.data_bytes) / static_cast<double>(data_cycles));
      std::printf("throughput: header builder busy %" PRIu64 " cycles, %.1f per block\n", sink.header_busy_cycles,
                  static_cast<double>(sink.header_busy_cycles) / static_cast<double>(speed->blocks));
    }
  }

  // Small precincts and tile-parts. They follow the throughput case, whose frame depends on the draws before it.
  traffic(memory, source, sink, 0.2, 100);
  {
    std::vector<std::pair<std::string, Shape>> precinct_shapes;
    // Small precincts in every order, with tile-parts; blocks shrink to the precinct
    Shape s;
    s.format = 0; s.depth = 8; s.levels = 3; s.width = 64; s.height = 48; s.tile_width = 64; s.tile_height = 48;
    s.layers = 2; s.random_layers = true; s.order = 0; s.tile_parts = true; s.max_jobs = 2;
    s.precincts = {0x22, 0x21, 0x32, 0x43, 0xff, 0xff};
    precinct_shapes.emplace_back("mono_precincts_lrcp_parts", s);
    s = Shape();
    s.format = 1; s.depth = 9; s.levels = 2; s.width = 77; s.height = 45; s.tile_width = 50; s.tile_height = 45;
    s.image_x = 5; s.image_y = 3; s.tile_x = 1; s.tile_y = 2; s.block32 = true;
    s.layers = 3; s.random_layers = true; s.order = 1; s.tile_parts = true;
    s.precincts = {0x33, 0x44, 0x65, 0xff, 0xff, 0xff};
    precinct_shapes.emplace_back("rgb_precincts_rlcp_parts", s);
    s.order = 2; s.layers = 2;
    precinct_shapes.emplace_back("rgb_precincts_rpcl_parts", s);
    s.order = 3;
    precinct_shapes.emplace_back("rgb_precincts_pcrl_parts", s);
    s.order = 4;
    precinct_shapes.emplace_back("rgb_precincts_cprl_parts", s);
    // 4:2:2 chroma with XRsiz 2 meets the luma precincts at shifted reference positions
    s = Shape();
    s.format = 2; s.depth = 10; s.levels = 3; s.width = 90; s.height = 40; s.tile_width = 90; s.tile_height = 40;
    s.image_x = 3; s.image_y = 1; s.tile_x = 1; s.tile_y = 0;
    s.layers = 2; s.random_layers = true; s.order = 2; s.tile_parts = true;
    s.precincts = {0x22, 0x32, 0x33, 0x43, 0xff, 0xff};
    precinct_shapes.emplace_back("yuv422_precincts_rpcl_parts", s);
    s.order = 3; s.tile_parts = false;
    precinct_shapes.emplace_back("yuv422_precincts_pcrl", s);
    s.order = 4; s.tile_parts = true;
    precinct_shapes.emplace_back("yuv422_precincts_cprl_parts", s);
    s.order = 0; s.layers = 3;
    precinct_shapes.emplace_back("yuv422_precincts_lrcp_parts", s);
    // Precincts of one sample at resolution 0 and 2x1 cells above, on a small tile grid
    s = Shape();
    s.format = 2; s.depth = 8; s.levels = 1; s.width = 21; s.height = 13; s.tile_width = 11; s.tile_height = 7;
    s.image_x = 2; s.image_y = 1; s.tile_x = 1; s.tile_y = 1; s.block32 = true;
    s.layers = 2; s.random_layers = true; s.order = 3;
    s.precincts = {0x00, 0x12, 0xff, 0xff, 0xff, 0xff};
    precinct_shapes.emplace_back("yuv422_tiny_precincts_pcrl", s);
    // Tile-parts alone, default precincts
    s = Shape();
    s.format = 1; s.depth = 8; s.levels = 2; s.width = 64; s.height = 48; s.tile_width = 32; s.tile_height = 48;
    s.layers = 4; s.random_layers = true; s.order = 0; s.tile_parts = true; s.block32 = true;
    precinct_shapes.emplace_back("rgb_lrcp_4layers_parts", s);
    s.order = 1;
    precinct_shapes.emplace_back("rgb_rlcp_4layers_parts", s);
    for (const auto& [name, shape] : precinct_shapes) {
      const FrameCase* frame = make(name, shape, channel % 8, channel % 2);
      ++channel;
      if (frame) bench.run(*frame);
    }
  }

  // Random shapes on this seed
  traffic(memory, source, sink, 0.2, 200);
  for (unsigned n = 0; n < 40; ++n) {
    Shape s;
    s.format = static_cast<unsigned>(rng.below(3));
    s.depth = static_cast<unsigned>(rng.range(8, 12));
    s.levels = static_cast<unsigned>(rng.below(6));
    s.block32 = rng.chance(0.5);
    s.width = static_cast<unsigned>(rng.range(24, 120));
    s.height = static_cast<unsigned>(rng.range(16, 90));
    s.tile_width = static_cast<unsigned>(rng.range(16, s.width));
    s.tile_height = static_cast<unsigned>(rng.range(16, s.height));
    s.image_x = static_cast<unsigned>(rng.below(9));
    s.image_y = static_cast<unsigned>(rng.below(9));
    s.tile_x = static_cast<unsigned>(rng.below(s.image_x + 1));
    s.tile_y = static_cast<unsigned>(rng.below(s.image_y + 1));
    s.layers = static_cast<unsigned>(rng.range(1, 4));
    s.random_layers = s.layers > 1;
    s.order = static_cast<unsigned>(rng.below(5));
    s.max_jobs = static_cast<unsigned>(rng.range(1, 4));
    if (rng.chance(0.3)) s.budget = static_cast<uint32_t>(rng.range(1500, 6000));
    if (rng.chance(0.4)) s.precincts = draw_precincts(rng);
    s.tile_parts = rng.chance(0.4);
    const FrameCase* frame = make("random" + std::to_string(n), s, static_cast<unsigned>(rng.below(8)),
                                  static_cast<unsigned>(rng.below(2)));
    if (frame) bench.run(*frame);
  }

  // Packet rate of a position order with every pair live: three components, five levels and
  // 8x8 precincts, whose blocks shrink to 4x4
  {
    Shape s;
    s.format = 1; s.depth = 8; s.levels = 5; s.width = 128; s.height = 128; s.tile_width = 128; s.tile_height = 128;
    s.order = 3;
    s.precincts = {0x33, 0x33, 0x33, 0x33, 0x33, 0x33};
    const FrameCase* frame = make("pcrl_small_precincts", s, 5, 1);
    if (frame) bench.run(*frame);
  }

  // The keep store's limit of 8192 blocks in one tile, reached with one-sample precincts and
  // blocks, in a position order
  {
    Shape s;
    s.format = 0; s.depth = 8; s.levels = 0; s.width = 128; s.height = 64; s.tile_width = 128; s.tile_height = 64;
    s.order = 2;
    s.precincts = {0x00, 0xff, 0xff, 0xff, 0xff, 0xff};
    const FrameCase* frame = make("blocks_8192", s, 4, 0);
    if (frame) {
      sim.check(frame->blocks == 8192, "blocks_8192: the tile has %" PRIu64 " blocks", frame->blocks);
      bench.run(*frame);
    }
  }

  // Reset in mid-frame, then a frame in the first cycle after it
  {
    Shape s;
    s.format = 1; s.levels = 2; s.width = 96; s.height = 64; s.tile_width = 48; s.tile_height = 32;
    const FrameCase* interrupted = make("interrupted", s, 1, 1);
    const FrameCase* next = make("after_reset", s, 0, 0);
    if (interrupted && next) reset_in_traffic(interrupted, next, 30);
  }
  sim.check(source.first_cycle_offers >= 1, "no frame was offered in the first cycle after reset");
  return sim.finish();
}
