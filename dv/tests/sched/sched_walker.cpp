// fj_sched_walker: frame checks with small precincts and the tile limits, block counts and
// tile offers against the model's precinct layout
#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <string>
#include <utility>
#include <vector>

#include "Vfj_sched_walker_tb.h"
#include "fj_model_frame.h"
#include "fj_model_t2.h"
#include "fj_regs.h"
#include "sim.h"
#include "verilated.h"

namespace {

using Top = Vfj_sched_walker_tb;
using fj::Rng;
using fj::Tick;
namespace model = fj::model;

constexpr unsigned kContextWords = 35;
constexpr uint64_t kReadLatency = 3;
// Tile limits of the block: blocks per tile and staging columns per tile
constexpr int64_t kMaxTileBlocks = 8192;
constexpr int64_t kMaxTileColumns = 330;
constexpr uint32_t kCoefRingSize = 0x7ffffff0;
constexpr uint32_t kCodedRingSize = 0x6ffffff0;

struct FrameConfig {
  unsigned format = 0;  // 0 one component, 1 4:4:4, 2 4:2:2
  unsigned levels = 5;
  bool block32 = false;
  unsigned width = 64;
  unsigned height = 64;
  unsigned tile_width = 64;
  unsigned tile_height = 64;
  unsigned image_x = 0;
  unsigned image_y = 0;
  unsigned tile_x = 0;
  unsigned tile_y = 0;
  std::array<uint8_t, 6> precincts{0xff, 0xff, 0xff, 0xff, 0xff, 0xff};
  uint32_t tag = 0;
};

struct TileExpect {
  model::Rect area;
  int64_t blocks = 0;
};

// What the walker must do with a frame, from the specification and the model
struct FrameExpect {
  bool valid = false;
  std::string reason;
  std::vector<TileExpect> tiles;
  int64_t blocks = 0;
};

model::ImageGeometry image_of(const FrameConfig& cfg) {
  model::ImageGeometry image;
  image.xsiz = cfg.image_x + cfg.width;
  image.ysiz = cfg.image_y + cfg.height;
  image.xosiz = cfg.image_x;
  image.yosiz = cfg.image_y;
  image.xtsiz = cfg.tile_width;
  image.ytsiz = cfg.tile_height;
  image.xtosiz = cfg.tile_x;
  image.ytosiz = cfg.tile_y;
  for (unsigned c = 0; c < (cfg.format == 0 ? 1u : 3u); ++c) {
    model::ComponentSpec spec;
    spec.xr = (cfg.format == 2 && c > 0) ? 2 : 1;
    spec.bits = 10;
    image.components.push_back(spec);
  }
  return image;
}

FrameExpect expect_frame(const FrameConfig& cfg) {
  FrameExpect expect;
  for (unsigned r = 1; r <= cfg.levels; ++r) {
    const uint8_t exponents = cfg.precincts[r];
    if ((exponents & 0xf) == 0 || (exponents >> 4) == 0) {
      expect.reason = "precinct exponent 0 above resolution 0";
      return expect;
    }
  }
  const model::ImageGeometry image = image_of(cfg);
  model::CodingParams coding;
  coding.levels = static_cast<int>(cfg.levels);
  coding.block_log2 = cfg.block32 ? 5 : 6;
  for (int64_t t = 0; t < image.tile_count(); ++t) {
    const model::TileGeometry geometry = model::tile_geometry(image, coding, t);
    const model::TileLayout layout = model::tile_layout(image, geometry, coding.block_log2, cfg.precincts);
    int64_t columns = 0;
    for (const model::TileComponent& component : geometry.components) {
      for (const model::Subband& subband : component.subbands) {
        if (subband.area.empty()) continue;
        const int ppx = cfg.precincts[static_cast<size_t>(subband.resolution)] & 0xf;
        const int width = std::min(coding.block_log2, subband.resolution == 0 ? ppx : ppx - 1);
        columns += ((subband.area.x1 + (int64_t{1} << width) - 1) >> width) - (subband.area.x0 >> width);
      }
    }
    const int64_t blocks = static_cast<int64_t>(layout.blocks.size());
    if (blocks > kMaxTileBlocks && expect.reason.empty()) expect.reason = "tile above 8192 blocks";
    if (columns > kMaxTileColumns && expect.reason.empty()) expect.reason = "tile above 330 block columns";
    expect.tiles.push_back(TileExpect{geometry.area, blocks});
    expect.blocks += blocks;
  }
  int64_t largest = 0;
  for (const TileExpect& tile : expect.tiles) largest = std::max(largest, tile.blocks);
  const int64_t region = cfg.block32 ? 2304 : 9216;
  const int64_t per_block = cfg.block32 ? 3584 : 12800;
  if (expect.reason.empty() && largest * region > int64_t{kCoefRingSize}) expect.reason = "coefficient ring";
  if (expect.reason.empty() && expect.blocks * per_block > int64_t{kCodedRingSize}) expect.reason = "coded ring";
  expect.valid = expect.reason.empty();
  return expect;
}

std::array<uint32_t, kContextWords> context_words(const FrameConfig& cfg) {
  std::array<uint32_t, kContextWords> words{};
  words[FJ_FC_FORMAT] = cfg.format | 10u << 4 | cfg.levels << 16 | (cfg.block32 ? 1u : 0u) << 20;
  words[FJ_FC_FRAME_SIZE] = cfg.width | cfg.height << 16;
  words[FJ_FC_TILE_SIZE] = cfg.tile_width | cfg.tile_height << 16;
  words[FJ_FC_IMAGE_OFFSET] = cfg.image_x | cfg.image_y << 16;
  words[FJ_FC_TILE_OFFSET] = cfg.tile_x | cfg.tile_y << 16;
  words[FJ_FC_PRECINCT0] = uint32_t{cfg.precincts[0]} | uint32_t{cfg.precincts[1]} << 8 |
                           uint32_t{cfg.precincts[2]} << 16 | uint32_t{cfg.precincts[3]} << 24;
  words[FJ_FC_PRECINCT1] = uint32_t{cfg.precincts[4]} | uint32_t{cfg.precincts[5]} << 8;
  words[FJ_FC_QUANT] = 2;
  words[FJ_FC_SCHED] = 1;
  words[FJ_FC_COEF_RING_BASE] = 0x10000000;
  words[FJ_FC_COEF_RING_SIZE] = kCoefRingSize;
  words[FJ_FC_CODED_RING_BASE] = 0x90000000;
  words[FJ_FC_CODED_RING_SIZE] = kCodedRingSize;
  words[FJ_FC_OUT_RING_SIZE] = 0x10000;
  words[FJ_FC_TAG] = cfg.tag;
  return words;
}

// Frame-context reads: a grant while requested, random ready, data three cycles later
class ContextPort : public fj::Agent {
 public:
  ContextPort(Top& top, fj::Checker& checker, Rng rng) : top_(top), checker_(checker), rng_(rng) {}

  std::array<uint32_t, kContextWords> words{};
  unsigned context = 0;
  double stall = 0.3;

  void drive(const Tick& tick) override {
    top_.read_grant = 0;
    top_.ctx_req_ready = 0;
    top_.ctx_rsp_valid = 0;
    top_.ctx_rsp_data = static_cast<uint32_t>(rng_.next());
    if (tick.in_reset) return;
    top_.read_grant = top_.read_request && !rng_.chance(stall);
    top_.ctx_req_ready = !rng_.chance(stall);
    if (!pending_.empty() && pending_.front().first == tick.cycle) {
      top_.ctx_rsp_valid = 1;
      top_.ctx_rsp_data = pending_.front().second;
    }
  }

  void commit(const Tick& tick) override {
    if (tick.in_reset) {
      pending_.clear();
      return;
    }
    if (!pending_.empty() && pending_.front().first == tick.cycle) pending_.pop_front();
    if (!(top_.ctx_req_valid && top_.ctx_req_ready)) return;
    checker_.check(top_.read_grant, "walker: context request without the grant");
    checker_.check(top_.ctx_req_context == context, "walker: read of context %u, expected %u",
                   unsigned(top_.ctx_req_context), context);
    const unsigned word = top_.ctx_req_word;
    checker_.check(word < kContextWords, "walker: read of context word %u", word);
    const uint64_t due = std::max(tick.cycle + kReadLatency, pending_.empty() ? 0 : pending_.back().first + 1);
    pending_.push_back({due, word < kContextWords ? words[word] : 0});
  }

  void reset() override { pending_.clear(); }

 private:
  Top& top_;
  fj::Checker& checker_;
  Rng rng_;
  std::deque<std::pair<uint64_t, uint32_t>> pending_;
};

// Presents one frame at a time and follows the walker's answer: a CONFIG rejection, or the
// frame's block count and every tile offer in raster order
class FrameDriver : public fj::Agent {
 public:
  FrameDriver(Top& top, fj::Checker& checker, ContextPort& port, Rng rng)
      : top_(top), checker_(checker), port_(port), rng_(rng) {}

  bool busy() const { return state_ != State::kIdle; }
  unsigned frames_done = 0;
  unsigned rejected = 0;
  unsigned offers = 0;

  void start(const FrameConfig& cfg) {
    cfg_ = cfg;
    expect_ = expect_frame(cfg);
    port_.words = context_words(cfg);
    port_.context = static_cast<unsigned>(rng_.below(2));
    next_tile_ = 0;
    state_ = State::kSetup;
  }

  void drive(const Tick& tick) override {
    top_.setup_valid = 0;
    top_.setup_context = port_.context;
    top_.fail_taken = 0;
    top_.offer_take = 0;
    if (tick.in_reset) return;
    top_.setup_valid = state_ == State::kSetup;
    top_.fail_taken = state_ == State::kWait && top_.fail_valid && rng_.chance(0.5);
    top_.offer_take = state_ == State::kOffers && top_.offer_valid && rng_.chance(0.4);
  }

  void commit(const Tick& tick) override {
    if (tick.in_reset) {
      if (tick.reset_cycles > 1) {
        checker_.check(!top_.setup_take && !top_.fail_valid && !top_.frame_ready && !top_.offer_valid &&
                           !top_.ctx_req_valid && !top_.read_request,
                       "walker: a valid, take or request output is high in reset");
      }
      return;
    }
    const char* label = expect_.valid ? "valid frame" : expect_.reason.c_str();
    switch (state_) {
      case State::kIdle:
        checker_.check(!top_.fail_valid && !top_.frame_ready && !top_.offer_valid,
                       "walker: output with no frame presented");
        break;
      case State::kSetup:
        if (top_.setup_take) state_ = State::kWait;
        break;
      case State::kWait:
        checker_.check(!top_.offer_valid, "walker: offer before the frame was accepted");
        if (top_.fail_valid) {
          checker_.check(!expect_.valid, "walker: frame %u (%s) rejected with CONFIG", frames_done, label);
          checker_.check(top_.fail_tag == cfg_.tag, "walker: fail tag 0x%08x, expected 0x%08x",
                         unsigned(top_.fail_tag), cfg_.tag);
          if (top_.fail_taken) {
            ++rejected;
            finish();
          }
        } else if (top_.frame_ready) {
          checker_.check(expect_.valid, "walker: frame %u accepted, expected CONFIG for %s", frames_done, label);
          checker_.check(top_.frame_blocks == static_cast<uint64_t>(expect_.blocks),
                         "walker: frame %u has %u blocks, expected %" PRId64, frames_done,
                         unsigned(top_.frame_blocks), expect_.blocks);
          checker_.check(top_.frame_tiles == expect_.tiles.size(), "walker: frame %u has %u tiles, expected %zu",
                         frames_done, unsigned(top_.frame_tiles), expect_.tiles.size());
          state_ = expect_.valid ? State::kOffers : State::kIdle;
          if (!expect_.valid) finish();
        }
        break;
      case State::kOffers:
        if (top_.offer_valid && top_.offer_take) {
          if (next_tile_ >= expect_.tiles.size()) {
            checker_.error("walker: offer beyond the frame's %zu tiles", expect_.tiles.size());
            finish();
            break;
          }
          const TileExpect& tile = expect_.tiles[next_tile_];
          const bool last = next_tile_ + 1 == expect_.tiles.size();
          checker_.check(top_.offer_tile_index == next_tile_ && top_.offer_first_tile == (next_tile_ == 0) &&
                             top_.offer_last_tile == last,
                         "walker: offer of tile %u (first %u, last %u), expected tile %zu", unsigned(top_.offer_tile_index),
                         unsigned(top_.offer_first_tile), unsigned(top_.offer_last_tile), next_tile_);
          checker_.check(top_.offer_x0 == tile.area.x0 && top_.offer_y0 == tile.area.y0 &&
                             top_.offer_x1 == tile.area.x1 && top_.offer_y1 == tile.area.y1,
                         "walker: tile %zu at (%u,%u)-(%u,%u), expected (%" PRId64 ",%" PRId64 ")-(%" PRId64
                         ",%" PRId64 ")",
                         next_tile_, unsigned(top_.offer_x0), unsigned(top_.offer_y0), unsigned(top_.offer_x1),
                         unsigned(top_.offer_y1), tile.area.x0, tile.area.y0, tile.area.x1, tile.area.y1);
          checker_.check(top_.offer_blocks == static_cast<uint64_t>(tile.blocks),
                         "walker: tile %zu offered with %u blocks, expected %" PRId64, next_tile_,
                         unsigned(top_.offer_blocks), tile.blocks);
          const uint64_t region = cfg_.block32 ? 2304 : 9216;
          checker_.check(top_.offer_coef_need == static_cast<uint64_t>(tile.blocks) * region,
                         "walker: tile %zu needs 0x%x coefficient bytes, expected 0x%" PRIx64, next_tile_,
                         unsigned(top_.offer_coef_need), static_cast<uint64_t>(tile.blocks) * region);
          ++offers;
          ++next_tile_;
          if (last) {
            checker_.check(top_.frame_admitted, "walker: last offer taken without frame_admitted");
            finish();
          }
        }
        break;
    }
  }

  void reset() override {
    state_ = State::kIdle;
    next_tile_ = 0;
  }

 private:
  enum class State { kIdle, kSetup, kWait, kOffers };

  void finish() {
    state_ = State::kIdle;
    ++frames_done;
  }

  Top& top_;
  fj::Checker& checker_;
  ContextPort& port_;
  Rng rng_;
  State state_ = State::kIdle;
  FrameConfig cfg_;
  FrameExpect expect_;
  size_t next_tile_ = 0;
};

FrameConfig frame_of(unsigned format, unsigned levels, bool block32, unsigned width, unsigned height,
                     unsigned tile_width, unsigned tile_height, unsigned origin_x, unsigned origin_y,
                     const std::array<uint8_t, 6>& precincts) {
  FrameConfig cfg;
  cfg.format = format;
  cfg.levels = levels;
  cfg.block32 = block32;
  cfg.width = width;
  cfg.height = height;
  cfg.tile_width = tile_width;
  cfg.tile_height = tile_height;
  cfg.image_x = origin_x;
  cfg.image_y = origin_y;
  cfg.tile_x = origin_x / 2;
  cfg.tile_y = origin_y / 3;
  cfg.precincts = precincts;
  return cfg;
}

std::array<uint8_t, 6> random_precincts(Rng& rng, unsigned levels, double zero) {
  std::array<uint8_t, 6> precincts{0xff, 0xff, 0xff, 0xff, 0xff, 0xff};
  for (unsigned r = 0; r <= levels; ++r) {
    const unsigned low = (r == 0 || rng.chance(zero)) ? 0 : 1;
    const unsigned ppx = rng.chance(0.15) ? 15 : static_cast<unsigned>(rng.range(low, 9));
    const unsigned ppy = rng.chance(0.15) ? 15 : static_cast<unsigned>(rng.range(low, 9));
    precincts[r] = static_cast<uint8_t>(ppy << 4 | ppx);
  }
  return precincts;
}

}  // namespace

int main(int argc, char** argv) {
  fj::Sim<Top> sim("sched_walker", argc, argv, 4000000);
  Rng& rng = sim.rng();
  ContextPort port(sim.top(), sim.checker(), rng.fork(1));
  FrameDriver driver(sim.top(), sim.checker(), port, rng.fork(2));
  sim.add(port);
  sim.add(driver);
  sim.reset(10);

  uint64_t short_run = 0;
  sim.plusarg("short", short_run);

  uint32_t tag = 0x5000;
  const auto run = [&](FrameConfig cfg, const char* what) {
    cfg.tag = ++tag;
    driver.start(cfg);
    const uint64_t limit = sim.cycle() + 400000;
    while (driver.busy() && sim.running() && sim.cycle() < limit) sim.step();
    sim.check(!driver.busy(), "walker: %s (tag 0x%08x) did not finish", what, cfg.tag);
    sim.step(rng.below(4));
    return !driver.busy();
  };

  // Directed frames. Precincts of every resolution, 4:2:2, odd origins and a zero exponent
  // at resolution 0, which is allowed.
  struct Directed {
    FrameConfig cfg;
    const char* what;
  };
  std::vector<Directed> directed = {
      {frame_of(0, 5, false, 150, 100, 64, 48, 37, 21, {0x55, 0x55, 0x55, 0x55, 0x55, 0x55}), "mono, 5 levels, PP 5"},
      {frame_of(2, 3, true, 90, 60, 47, 33, 5, 3, {0x23, 0x72, 0x37, 0x66, 0xff, 0xff}), "4:2:2, mixed PPx and PPy"},
      {frame_of(1, 2, false, 130, 70, 130, 70, 1, 1, {0x77, 0x88, 0x98, 0xff, 0xff, 0xff}),
       "4:4:4, several blocks per precinct"},
      {frame_of(0, 2, true, 24, 20, 24, 20, 3, 5, {0x00, 0x11, 0x21, 0xff, 0xff, 0xff}), "one-sample blocks"},
      // limits: a zero exponent above resolution 0, too many blocks, too many staging columns
      {frame_of(0, 2, false, 64, 64, 64, 64, 0, 0, {0xff, 0x10, 0xff, 0xff, 0xff, 0xff}), "PPx 0 at resolution 1"},
      {frame_of(0, 3, false, 64, 64, 64, 64, 0, 0, {0xff, 0xff, 0xff, 0x01, 0xff, 0xff}), "PPy 0 at resolution 3"},
      {frame_of(0, 0, false, 128, 80, 128, 80, 0, 0, {0x00, 0xff, 0xff, 0xff, 0xff, 0xff}),
       "10240 one-sample blocks"},
      {frame_of(0, 0, false, 128, 64, 128, 64, 0, 0, {0x00, 0xff, 0xff, 0xff, 0xff, 0xff}),
       "8192 one-sample blocks, 128 columns"},
      {frame_of(1, 0, false, 120, 20, 120, 20, 0, 0, {0x20, 0xff, 0xff, 0xff, 0xff, 0xff}),
       "360 one-sample-wide columns"},
      {frame_of(1, 0, false, 110, 20, 110, 20, 0, 0, {0x20, 0xff, 0xff, 0xff, 0xff, 0xff}),
       "330 one-sample-wide columns"},
      {frame_of(0, 5, false, 1024, 512, 512, 256, 0, 0, {0xff, 0xff, 0xff, 0xff, 0xff, 0xff}),
       "default precincts, four tiles"},
  };
  for (const Directed& frame : directed) {
    if (!run(frame.cfg, frame.what)) return sim.finish();
    if (short_run && driver.frames_done >= 5) break;
  }

  if (!short_run) {
    // random frames, some with a zero exponent above resolution 0 or beyond the tile limits
    for (unsigned n = 0; n < 60; ++n) {
      FrameConfig cfg;
      cfg.format = static_cast<unsigned>(rng.below(3));
      cfg.levels = static_cast<unsigned>(rng.below(6));
      cfg.block32 = rng.chance(0.5);
      cfg.width = static_cast<unsigned>(rng.range(1, 300));
      cfg.height = static_cast<unsigned>(rng.range(1, 200));
      cfg.tile_width = static_cast<unsigned>(rng.range(16, 300));
      cfg.tile_height = static_cast<unsigned>(rng.range(16, 200));
      cfg.image_x = static_cast<unsigned>(rng.below(50));
      cfg.image_y = static_cast<unsigned>(rng.below(50));
      cfg.tile_x = static_cast<unsigned>(rng.below(cfg.image_x + 1));
      cfg.tile_y = static_cast<unsigned>(rng.below(cfg.image_y + 1));
      if (cfg.tile_x + cfg.tile_width <= cfg.image_x) cfg.tile_x = cfg.image_x;
      if (cfg.tile_y + cfg.tile_height <= cfg.image_y) cfg.tile_y = cfg.image_y;
      cfg.precincts = random_precincts(rng, cfg.levels, 0.05);
      if (!run(cfg, "random frame")) return sim.finish();
    }

  }

  // a reset in the middle of a frame's setup or offers, then a frame from the first cycle after it
  {
    for (unsigned n = 0; n < (short_run ? 1u : 3u); ++n) {
      FrameConfig cfg = directed[n].cfg;
      cfg.tag = ++tag;
      driver.start(cfg);
      sim.step(rng.range(5, 400));
      sim.reset(3 + rng.below(5));
      if (!run(directed[(n + 1) % directed.size()].cfg, "frame after a reset")) return sim.finish();
    }
  }

  std::printf("walker: %u frames, %u rejected with CONFIG, %u tile offers\n", driver.frames_done, driver.rejected,
              driver.offers);
  sim.check(driver.rejected > 0 && driver.offers > 0, "walker: no rejection or no offer was seen");
  return sim.finish();
}
