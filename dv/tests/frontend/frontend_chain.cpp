// fj_ingest, fj_dwt and fj_cbuild_spill on fj_mem: every tile's coefficient area against the model
#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <tuple>
#include <vector>

#include "../cbuild/context_port.h"
#include "../ingest/tile_stimulus.h"
#include "Vfj_frontend_tb.h"
#include "axi_mem.h"
#include "fj_model_dwt.h"
#include "fj_model_frame.h"
#include "fj_model_ingest.h"
#include "fj_model_spill.h"
#include "sim.h"
#include "verilated.h"

namespace {

using Top = Vfj_frontend_tb;
using fj::Rng;
using fj::Tick;
using namespace fj::frontend;
using JobPtr = std::shared_ptr<TileJob>;
using fj::cbuild::QuantSetting;
namespace model = fj::model;

constexpr unsigned kClipBit = 6;  // events_t, LSB first: done, config, budget, axi, ring, overflow, clip

// What the spill of one tile must leave in memory, and what was seen of it
struct TileSpill {
  JobPtr job;
  model::CoefficientArea expected;
  uint64_t area_bytes = 0;
  std::vector<int64_t> rows_done;     // by subband position of each component, concatenated
  std::vector<int64_t> rows_checked;
  std::vector<size_t> subband_offset;  // first entry of each component
  unsigned spilled = 0;
  unsigned writes_outstanding = 0;
  uint64_t writes = 0;
  uint64_t spilled_cycle = 0;
};

using TileKey = std::tuple<unsigned, unsigned, unsigned>;

class ChainMonitor : public fj::Agent {
 public:
  ChainMonitor(Top& top, fj::Checker& checker, const fj::AxiMem& memory) : top_(top), checker_(checker), memory_(memory) {}

  std::map<TileKey, std::shared_ptr<TileSpill>> tiles;
  std::array<uint64_t, 16> write_bursts{};  // AXI write bursts by beats - 1
  std::map<unsigned, unsigned> clip_events;  // by channel
  std::map<unsigned, unsigned> dwt_clip_events;  // by channel
  uint64_t samples = 0;
  uint64_t last_sample_cycle = 0;
  uint64_t poison_pulses = 0;

  void add(const std::shared_ptr<TileSpill>& tile) {
    tiles[TileKey{tile->job->channel, tile->job->context, tile->job->tile_index}] = tile;
  }

  void clear() {
    tiles.clear();
    write_bursts.fill(0);
    clip_events.clear();
    dwt_clip_events.clear();
    samples = 0;
    poison_pulses = 0;
    for (auto& queue : by_id_) queue.clear();
  }

  size_t spilled_tiles() const {
    size_t count = 0;
    for (const auto& entry : tiles) count += entry.second->spilled > 0 ? 1 : 0;
    return count;
  }

  void drive(const Tick& tick) override { (void)tick; }

  void commit(const Tick& tick) override {
    if (tick.in_reset) return;

    // reports first, so a report in the cycle of the last AXI response counts as early
    if (top_.progress_valid) on_progress();
    if (top_.spilled_valid) on_spilled(tick);
    if (top_.event_valid) {
      checker_.check((top_.event_bits & ~(1u << kClipBit)) == 0, "spill: event bits 0x%x besides clip",
                     unsigned(top_.event_bits));
      if (top_.event_bits >> kClipBit & 1) ++clip_events[top_.event_channel];
    }
    if (top_.dwt_event_valid) {
      checker_.check(top_.dwt_event_bits == 1u << kClipBit, "dwt: event bits 0x%x, not clip alone",
                     unsigned(top_.dwt_event_bits));
      ++dwt_clip_events[top_.dwt_event_channel];
    }
    if (top_.ingest_poison_valid || top_.spill_poison_valid) {
      ++poison_pulses;
      checker_.error("front end: poison pulse (ingest %d, spill %d) with no error range", top_.ingest_poison_valid,
                     top_.spill_poison_valid);
    }

    if (top_.m_axi_awvalid && top_.m_axi_awready) on_write_address();
    if (top_.m_axi_bvalid && top_.m_axi_bready) {
      std::deque<TileSpill*>& queue = by_id_[top_.m_axi_bid];
      if (queue.empty()) {
        checker_.error("axi b id=%u with no write of a tile outstanding", top_.m_axi_bid);
      } else {
        --queue.front()->writes_outstanding;
        queue.pop_front();
      }
    }

    if (top_.sample_valid && top_.sample_ready) {
      samples += top_.sample_second_valid ? 2 : 1;
      last_sample_cycle = tick.cycle;
    }
  }

 private:
  TileSpill* tile_of(unsigned channel, unsigned context, unsigned index, const char* what) {
    const auto found = tiles.find(TileKey{channel, context, index});
    if (found == tiles.end()) {
      checker_.error("spill: %s for unknown tile %u of channel %u context %u", what, index, channel, context);
      return nullptr;
    }
    return found->second.get();
  }

  void on_write_address() {
    const uint64_t address = top_.m_axi_awaddr;
    const uint64_t end = address + 16 * (uint64_t(top_.m_axi_awlen) + 1);
    ++write_bursts[std::min<unsigned>(top_.m_axi_awlen, 15)];
    for (auto& entry : tiles) {
      TileSpill& tile = *entry.second;
      if (address >= tile.job->coef_base && end <= tile.job->coef_base + tile.area_bytes && tile.spilled == 0) {
        ++tile.writes_outstanding;
        ++tile.writes;
        by_id_[top_.m_axi_awid].push_back(&tile);
        return;
      }
    }
    checker_.error("spill: write 0x%" PRIx64 "..0x%" PRIx64 " outside the coefficient area of every tile in flight",
                   address, end);
    by_id_[top_.m_axi_awid].push_back(&stray_);
  }

  // Words of rows [from, to) of one subband, memory against the model
  bool compare_rows(TileSpill& tile, int component, const model::Subband& subband, int64_t from, int64_t to) {
    const model::TileGeometry& geometry = tile.job->geometry;
    const int64_t region = model::region_bytes(geometry.coding.block_log2);
    for (int64_t b = subband.first_block; b < subband.first_block + subband.block_count; ++b) {
      const model::CodeBlock& block = geometry.blocks[static_cast<size_t>(b)];
      const int64_t y0 = std::max(block.area.y0, subband.area.y0 + from);
      const int64_t y1 = std::min(block.area.y1, subband.area.y0 + to);
      if (y0 >= y1) continue;
      const int64_t k0 = (y0 - block.area.y0) * block.area.width();
      const int64_t k1 = (y1 - block.area.y0) * block.area.width();
      const uint64_t base = tile.job->coef_base + static_cast<uint64_t>(b * region);
      uint8_t group[model::kGroupBytes];
      int64_t loaded = -1;
      for (int64_t k = k0; k < k1; ++k) {
        if (k / model::kGroupWords != loaded) {
          loaded = k / model::kGroupWords;
          memory_.read(base + static_cast<uint64_t>(loaded * model::kGroupBytes), group, sizeof(group));
        }
        const uint32_t seen = model::get_group_word(group, static_cast<int>(k % model::kGroupWords));
        const uint32_t expected = model::get_group_word(
            tile.expected.bytes.data() + b * region + (k / model::kGroupWords) * model::kGroupBytes,
            static_cast<int>(k % model::kGroupWords));
        if (seen != expected) {
          checker_.error("spill: %s tile %u component %d resolution %d %s block %" PRId64 " (%" PRId64 ",%" PRId64
                         ") coefficient at x %" PRId64 " y %" PRId64 ": expected %d (word 0x%05x), seen word 0x%05x",
                         tile.job->frame->frame.name.c_str(), tile.job->tile_index, component, subband.resolution,
                         model::band_name(subband.band), b, block.block_x, block.block_y,
                         block.area.x0 + k % block.area.width(), block.area.y0 + k / block.area.width(),
                         model::unpack_coefficient(expected), expected, seen);
          return false;
        }
      }
    }
    return true;
  }

  void on_progress() {
    TileSpill* tile = tile_of(top_.progress_channel, top_.progress_context, top_.progress_tile_index, "progress");
    if (!tile) return;
    const int component = top_.progress_component;
    const int resolution = top_.progress_resolution;
    const model::Band band = static_cast<model::Band>(top_.progress_band);
    const model::TileGeometry& geometry = tile->job->geometry;
    if (component >= static_cast<int>(geometry.components.size()) || resolution > geometry.coding.levels ||
        (resolution == 0) != (band == model::Band::LL)) {
      checker_.error("spill: progress for component %d resolution %d band %d, which the tile does not have",
                     component, resolution, int(band));
      return;
    }
    const size_t position = model::subband_index(resolution, band);
    const model::Subband& subband = geometry.components[static_cast<size_t>(component)].subbands[position];
    const size_t slot = tile->subband_offset[static_cast<size_t>(component)] + position;
    const int64_t rows = top_.progress_rows_done;
    checker_.check(tile->spilled == 0, "spill: progress after tile_spilled of tile %u", tile->job->tile_index);
    if (!checker_.check(rows >= tile->rows_done[slot] && rows <= subband.area.height(),
                        "spill: tile %u component %d resolution %d %s: rows_done %" PRId64 " after %" PRId64
                        " (height %" PRId64 ")",
                        tile->job->tile_index, component, resolution, model::band_name(band), rows,
                        tile->rows_done[slot], subband.area.height()))
      return;
    tile->rows_done[slot] = rows;
    if (rows > tile->rows_checked[slot]) {
      compare_rows(*tile, component, subband, tile->rows_checked[slot], rows);
      tile->rows_checked[slot] = rows;
    }
  }

  void on_spilled(const Tick& tick) {
    TileSpill* tile = tile_of(top_.spilled_channel, top_.spilled_context, top_.spilled_tile_index, "tile_spilled");
    if (!tile) return;
    const unsigned index = tile->job->tile_index;
    if (!checker_.check(tile->spilled++ == 0, "spill: second tile_spilled for tile %u", index)) return;
    tile->spilled_cycle = tick.cycle;
    checker_.check(tile->writes_outstanding == 0, "spill: tile_spilled of tile %u with %u writes unanswered", index,
                   tile->writes_outstanding);

    // every progress count at its subband's height
    const model::TileGeometry& geometry = tile->job->geometry;
    for (size_t c = 0; c < geometry.components.size(); ++c) {
      for (size_t s = 0; s < geometry.components[c].subbands.size(); ++s) {
        const model::Subband& subband = geometry.components[c].subbands[s];
        if (subband.block_count == 0) continue;
        const size_t slot = tile->subband_offset[c] + s;
        checker_.check(tile->rows_done[slot] == subband.area.height(),
                       "spill: %s tile %u component %zu resolution %d %s: progress reached %" PRId64 " of %" PRId64
                       " rows by tile_spilled",
                       tile->job->frame->frame.name.c_str(), index, c, subband.resolution,
                       model::band_name(subband.band), tile->rows_done[slot], subband.area.height());
      }
    }

    // the whole area, where the layout defines it
    const std::vector<uint8_t> seen = memory_.read(tile->job->coef_base, tile->area_bytes);
    const int64_t region = model::region_bytes(geometry.coding.block_log2);
    for (size_t i = 0; i < seen.size(); ++i) {
      if (!tile->expected.written[i] || seen[i] == tile->expected.bytes[i]) continue;
      const model::CodeBlock& block = geometry.blocks[i / static_cast<size_t>(region)];
      checker_.error("spill: %s tile %u: byte %zu of the coefficient area (block %" PRId64 ", component %d "
                     "resolution %d %s, byte %zu of its region): expected 0x%02x, seen 0x%02x",
                     tile->job->frame->frame.name.c_str(), index, i, block.geometric_index, block.component,
                     block.resolution, model::band_name(block.band), i % static_cast<size_t>(region),
                     tile->expected.bytes[i], seen[i]);
      break;
    }
  }

  Top& top_;
  fj::Checker& checker_;
  const fj::AxiMem& memory_;
  std::array<std::deque<TileSpill*>, 64> by_id_;
  TileSpill stray_;
};

struct ChainCase {
  FrameSetup setup;
  const char* label;
};

FrameSetup setup_of(const char* source, int64_t xosiz, int64_t yosiz, int64_t width, int64_t height, int64_t xtsiz,
                    int64_t ytsiz, int64_t xtosiz, int64_t ytosiz, Format format, Mct mct, int levels,
                    int block_log2) {
  FrameSetup setup;
  setup.source = source;
  setup.xosiz = xosiz;
  setup.yosiz = yosiz;
  setup.width = width;
  setup.height = height;
  setup.xtsiz = xtsiz;
  setup.ytsiz = ytsiz;
  setup.xtosiz = xtosiz;
  setup.ytosiz = ytosiz;
  setup.format = format;
  setup.mct = mct;
  setup.filter = kFilter53;
  setup.levels = levels;
  setup.block_log2 = block_log2;
  return setup;
}

FrameSetup irreversible(FrameSetup setup) {
  setup.filter = kFilter97;
  if (setup.mct == kMctRct) setup.mct = kMctIct;
  return setup;
}

// Frame sizes 96x64 to 512x288, 8 to 12 bits, one and three components, 0 to 5 levels, both block sizes
std::vector<FrameSetup> chain_frames() {
  return {
      setup_of("checker_96x64_gray8", 0, 0, 96, 64, 96, 64, 0, 0, kFormatMono, kMctNone, 5, 6),
      setup_of("zoneplate_97x65_rgb8", 1, 1, 97, 65, 98, 66, 0, 0, kFormatYuv444, kMctRct, 5, 5),
      setup_of("step_97x65_yuv422_12", 3, 1, 97, 65, 48, 40, 1, 0, kFormatYuv422, kMctNone, 3, 6),
      // tiles [3,33) [33,65) [65,97) [97,98): the last is one column at an odd x with no chroma
      setup_of("zoneplate_97x65_yuv422_10", 3, 0, 95, 65, 32, 65, 1, 0, kFormatYuv422, kMctNone, 2, 5),
      setup_of("noise_128x96_rgb12", 2, 3, 128, 96, 70, 50, 0, 1, kFormatYuv444, kMctRct, 4, 5),
      setup_of("life_131x77_gray8", 5, 0, 131, 77, 136, 77, 0, 0, kFormatMono, kMctNone, 0, 6),
      setup_of("yuvtestsrc_131x77_yuv422_12", 0, 0, 131, 77, 131, 77, 0, 0, kFormatYuv422, kMctNone, 2, 5),
      setup_of("lines_176x144_rgb10", 3, 1, 176, 144, 90, 75, 1, 0, kFormatYuv444, kMctRct, 5, 6),
      setup_of("zoneplate_256x160_gray10", 0, 0, 256, 160, 256, 160, 0, 0, kFormatMono, kMctNone, 1, 5),
      setup_of("gradients_256x160_rgb12", 1, 1, 256, 160, 257, 161, 0, 0, kFormatYuv444, kMctRct, 5, 6),
      setup_of("sierpinski_352x288_gray10", 1, 3, 352, 288, 176, 144, 0, 0, kFormatMono, kMctNone, 5, 5),
      setup_of("testsrc2_352x288_rgb10", 0, 0, 352, 288, 352, 288, 0, 0, kFormatYuv444, kMctRct, 4, 6),
      setup_of("smptehdbars_512x288_yuv422_10", 0, 0, 512, 288, 512, 288, 0, 0, kFormatYuv422, kMctNone, 5, 6),
      setup_of("testsrc_512x288_gray8", 0, 0, 512, 288, 256, 288, 0, 0, kFormatMono, kMctNone, 5, 5),
      setup_of("zoneplate_512x288_gray12", 0, 0, 512, 288, 512, 288, 0, 0, kFormatMono, kMctNone, 3, 6),
      irreversible(setup_of("zoneplate_97x65_rgb8", 1, 1, 97, 65, 98, 66, 0, 0, kFormatYuv444, kMctRct, 5, 5)),
      irreversible(setup_of("noise_128x96_rgb12", 2, 3, 128, 96, 70, 50, 0, 1, kFormatYuv444, kMctRct, 4, 5)),
      irreversible(setup_of("step_97x65_yuv422_12", 3, 1, 97, 65, 48, 40, 1, 0, kFormatYuv422, kMctNone, 3, 6)),
  };
}

struct Bench {
  fj::Sim<Top>& sim;
  fj::AxiMem& memory;
  TileDriver<Top>& driver;
  ChainMonitor& monitor;
  fj::cbuild::ContextPort<Top>& context_port;
  std::string folder;
  Rng rng;
  uint64_t next_base = 0x01000000;
  uint64_t next_coef = 0x40000000;
  unsigned frames = 0;

  std::shared_ptr<PlacedFrame> frame(const FrameSetup& setup) {
    auto placed = place_frame(folder, setup);
    load_planes(*placed, memory, rng, next_base, 0x00400000);
    next_base += 0x01000000;
    return placed;
  }

  // Every tile of the frame back to back; coefficient areas alternate on and off 4 KiB
  std::vector<std::shared_ptr<TileSpill>> prepare(const std::shared_ptr<PlacedFrame>& frame) {
    const unsigned channel = frames % 8;
    const unsigned context = (frames / 8) % 2;
    std::vector<JobPtr> jobs = frame_tiles(frame, channel, context, 0, 0);
    const bool irreversible = frame->setup.filter == kFilter97;

    // 9/7 steps around the size that keeps 8 to 12 magnitude planes, GUARD 1 to 4
    QuantSetting setting;
    if (irreversible) {
      setting.guard = static_cast<unsigned>(rng.range(1, 4));
      for (uint16_t& step : setting.steps)
        step = static_cast<uint16_t>(rng.range(8, 16) << 11 | rng.below(2048));
      context_port.set(channel, context, setting);
    }

    std::vector<std::shared_ptr<TileSpill>> tiles;
    for (size_t t = 0; t < jobs.size(); ++t) {
      auto tile = std::make_shared<TileSpill>();
      tile->job = jobs[t];
      std::vector<model::Decomposition> components;
      int64_t quantizer_clips = 0;
      for (const model::SampleArray& samples : jobs[t]->samples) {
        if (!irreversible) {
          components.push_back(model::forward_53(samples, frame->setup.levels));
          continue;
        }
        components.push_back(model::forward_97(samples, frame->setup.levels));
        for (model::SubbandCoefficients& subband : components.back().subbands) {
          const int index = model::quantizer_subband(subband.resolution, subband.band);
          const uint16_t step = setting.steps[static_cast<size_t>(index)];
          for (int32_t& value : subband.values.values) {
            bool clipped = false;
            value = model::quantize_irreversible(value, step, model::quantizer_gain(subband.band),
                                                 static_cast<int>(setting.guard), &clipped);
            quantizer_clips += clipped ? 1 : 0;
          }
        }
      }
      tile->expected = model::spill_tile(jobs[t]->geometry, components);
      tile->expected.clipped += quantizer_clips;
      tile->area_bytes = tile->expected.bytes.size();
      const bool aligned = (frames + t) % 2 == 0;
      jobs[t]->coef_base = next_coef + (aligned ? 0 : 0x5a0 + 16 * rng.below(200));
      next_coef += (tile->area_bytes + 0x2000) & ~uint64_t{0xfff};
      for (const model::TileComponent& component : jobs[t]->geometry.components) {
        tile->subband_offset.push_back(tile->rows_done.size());
        tile->rows_done.resize(tile->rows_done.size() + component.subbands.size(), 0);
      }
      tile->rows_checked = tile->rows_done;
      tiles.push_back(tile);
    }
    ++frames;
    return tiles;
  }

  // Runs the tiles; true if every tile was spilled. Without push the tiles are
  // already queued in the driver.
  bool run(const std::vector<std::shared_ptr<TileSpill>>& tiles, const char* what, bool push = true) {
    monitor.clear();
    uint64_t samples = 0;
    int64_t clipped = 0;
    for (const auto& tile : tiles) {
      monitor.add(tile);
      if (push) driver.push(tile->job);
      samples += tile->job->sample_count;
      clipped += tile->expected.clipped;
    }
    const uint64_t start = sim.cycle();
    const uint64_t limit = 100000 + 6 * samples;
    sim.run_until([&] {
      return (monitor.spilled_tiles() == tiles.size() && memory.idle()) || sim.cycle() - start > limit;
    });
    sim.check(monitor.spilled_tiles() == tiles.size(), "front end: %s: %zu of %zu tiles spilled after %" PRIu64
              " cycles", what, monitor.spilled_tiles(), tiles.size(), sim.cycle() - start);
    sim.step(300);

    const unsigned channel = tiles.front()->job->channel;
    const bool irreversible = tiles.front()->job->frame->setup.filter == kFilter97;
    for (const auto& entry : monitor.dwt_clip_events)
      sim.check(irreversible && entry.first == channel, "dwt: %s: %u clip events for channel %u", what, entry.second,
                entry.first);
    const unsigned clip_events = monitor.clip_events.count(channel) ? monitor.clip_events[channel] : 0;
    if (clipped > 0)
      sim.check(clip_events > 0, "spill: %s: the model clips %" PRId64 " coefficients, no clip event", what, clipped);
    else
      sim.check(monitor.clip_events.empty(), "spill: %s: clip event where the model clips nothing", what);

    uint64_t spilled_cycle = 0;
    for (const auto& tile : tiles) spilled_cycle = std::max(spilled_cycle, tile->spilled_cycle);
    const model::Frame& frame = tiles.front()->job->frame->frame;
    const FrameSetup& setup = tiles.front()->job->frame->setup;
    std::printf("frontend: %s %" PRId64 "x%" PRId64 " at (%" PRId64 ",%" PRId64 "), %zu comp %d bits, %s, %d levels, "
                "%dx%d blocks, %zu tiles: %" PRIu64 " samples, %.3f samples per cycle into fj_dwt, %" PRIu64
                " cycles to the last tile_spilled, model clips %" PRId64 "\n",
                what, setup.width, setup.height, setup.xosiz, setup.yosiz, frame.planes.size(), frame.planes[0].bits,
                setup.format == kFormatYuv422 ? "4:2:2"
                : setup.mct == kMctRct        ? "RCT"
                : setup.mct == kMctIct        ? "ICT"
                                              : "no transform",
                setup.levels, 1 << setup.block_log2, 1 << setup.block_log2, tiles.size(), samples,
                monitor.samples ? double(monitor.samples) / double(monitor.last_sample_cycle - start + 1) : 0.0,
                spilled_cycle > start ? spilled_cycle - start : 0, clipped);
    std::printf("frontend: %s spill write bursts beats:count", what);
    for (unsigned beats = 0; beats < 16; ++beats)
      if (monitor.write_bursts[beats]) std::printf(" %u:%" PRIu64, beats + 1, monitor.write_bursts[beats]);
    std::printf("\n");
    const bool ok = monitor.spilled_tiles() == tiles.size();
    driver.accepted.clear();
    return ok;
  }

  // Cuts the frame's first tile by a reset in mid-traffic, then runs the tile again
  // from a command presented in the first cycle after reset
  bool reset_round(const std::shared_ptr<PlacedFrame>& frame) {
    auto cut = prepare(frame);
    monitor.clear();
    monitor.add(cut.front());
    driver.push(cut.front()->job);
    const uint64_t cut_samples = 100 + rng.below(cut.front()->job->sample_count / 2);
    sim.run_until([&] { return monitor.samples >= cut_samples; });
    sim.assert_reset();
    sim.step(1 + rng.below(6));
    monitor.clear();
    driver.accepted.clear();
    auto after = prepare(frame);
    driver.push(after.front()->job);
    sim.release_reset();
    const uint64_t released = sim.cycle();
    const bool ok = run({after.front()}, "after a reset in mid-traffic", false);
    std::printf("frontend: reset after %" PRIu64 " samples into fj_dwt, next tile accepted %" PRIu64
                " cycles after reset\n",
                cut_samples, after.front()->job->accepted_cycle - released);
    sim.check(after.front()->job->valid_cycle == released,
              "front end: the tile after reset was not presented in the first cycle after it");
    return ok;
  }
};

}  // namespace

int main(int argc, char** argv) {
  fj::Sim<Top> sim("frontend_chain", argc, argv, 6000000);
  Top& top = sim.top();
  std::string folder = "dv/tests/cases/frames";
  sim.plusarg("frames", folder);
  const bool throughput = fj::plusarg_flag(sim.context(), "throughput");
  // +parts=n spreads the frames over the seeds, seed s taking every n-th from s - 1
  uint64_t parts = 1;
  sim.plusarg("parts", parts);
  uint64_t part = parts > 1 ? (sim.seed() - 1) % parts : 0;
  sim.plusarg("part", part);

  fj::AxiMemConfig config;
  config.max_latency = 400;
  config.interleave_reads = sim.seed() % 2 == 0;
  config.clients.push_back({"front end", 0, 15, 0, 0});

  fj::AxiMem memory(FJ_AXI_PORTS(top), sim.checker(), sim.rng().fork(1), config);
  TileDriver<Top> driver(top, sim.rng().fork(2));
  ChainMonitor monitor(top, sim.checker(), memory);
  Rng bench_rng = sim.rng().fork(4);
  fj::cbuild::ContextPort<Top> context_port(top, sim.checker(), sim.rng().fork(5));
  context_port.stall = 0.2;
  // the monitor sees the memory before the memory model takes the edge
  sim.add(driver);
  sim.add(monitor);
  sim.add(memory);
  sim.add(context_port);
  Bench bench{sim, memory, driver, monitor, context_port, folder, bench_rng};
  sim.reset(10);

  if (throughput) {
    // two 512x288 RGB tiles back to back, RCT, five levels, 64x64 blocks
    auto frame = bench.frame(
        setup_of("testsrc2_352x288_rgb10", 0, 0, 1024, 288, 512, 288, 0, 0, kFormatYuv444, kMctRct, 5, 6));
    auto tiles = bench.prepare(frame);
    const uint64_t start = sim.cycle();
    bench.run(tiles, "throughput");
    const double rate = double(monitor.samples) / double(monitor.last_sample_cycle - start + 1);
    std::printf("frontend rate: %" PRIu64 " samples into fj_dwt in %" PRIu64 " cycles from the first tile command, "
                "%.3f samples per cycle over two 512x288 three-component tiles (latency 1 to 400, target 1.9)\n",
                monitor.samples, monitor.last_sample_cycle - start + 1, rate);
    sim.check(rate >= 1.9, "front end: %.3f samples per cycle into fj_dwt, below 1.9", rate);

    // the same two tiles through ICT, the 9/7 and the quantizer
    auto lossy = bench.frame(irreversible(
        setup_of("testsrc2_352x288_rgb10", 0, 0, 1024, 288, 512, 288, 0, 0, kFormatYuv444, kMctRct, 5, 6)));
    auto lossy_tiles = bench.prepare(lossy);
    const uint64_t lossy_start = sim.cycle();
    bench.run(lossy_tiles, "throughput, 9/7");
    const double lossy_rate = double(monitor.samples) / double(monitor.last_sample_cycle - lossy_start + 1);
    std::printf("frontend rate: %" PRIu64 " samples into fj_dwt in %" PRIu64 " cycles from the first tile command, "
                "%.3f samples per cycle over two 512x288 three-component 9/7 tiles with ICT and quantizer "
                "(latency 1 to 400, target 1.9)\n",
                monitor.samples, monitor.last_sample_cycle - lossy_start + 1, lossy_rate);
    sim.check(lossy_rate >= 1.9, "front end: %.3f samples per cycle into fj_dwt on the 9/7 tiles, below 1.9",
              lossy_rate);
    return sim.finish();
  }

  // +short=1: the smallest frame, then a reset in mid-traffic and a tile from the
  // first cycle after it
  uint64_t short_run = 0;
  sim.plusarg("short", short_run);
  const std::vector<FrameSetup> setups = chain_frames();
  bool ok = true;
  for (size_t i = 0; i < setups.size() && ok; ++i) {
    if (short_run ? i > 0 : parts > 1 && i % parts != part) continue;
    auto frame = bench.frame(setups[i]);
    ok = bench.run(bench.prepare(frame), setups[i].source.c_str());
  }
  if (ok) bench.reset_round(bench.frame(setups[0]));
  return sim.finish();
}
