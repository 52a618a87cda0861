// fj_sched with fj_csr: frame start, CONFIG checks, admission, rings, slots, dispatch and fairness
#include <algorithm>
#include <array>
#include <cinttypes>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "Vfj_sched_tb.h"
#include "axil_driver.h"
#include "fj_model_frame.h"
#include "fj_regs.h"
#include "sim.h"
#include "verilated.h"

namespace {

using Top = Vfj_sched_tb;
using fj::Rng;
using fj::Tick;
namespace model = fj::model;

constexpr unsigned kChannels = 8;
constexpr unsigned kContexts = 2;
constexpr unsigned kCoders = 6;
constexpr unsigned kSlots = 24;
constexpr unsigned kBlockTags = 30;
constexpr unsigned kCommonSlots = 8;
constexpr unsigned kReservedSlots = 2;
constexpr unsigned kPoisonSources = 5;
constexpr unsigned kMaxJobs = 16;
constexpr unsigned kLayers = 4;
constexpr unsigned kRecordBytes = 512;
constexpr unsigned kMaxInFlight = 4;
constexpr uint32_t kStatusConfig = 1;

// Bit fields of flat ports, scalar or wide
template <class T>
uint64_t get_bits(const T& signal, unsigned lsb, unsigned width) {
  return (static_cast<uint64_t>(signal) >> lsb) & (width >= 64 ? ~0ull : (1ull << width) - 1);
}

template <std::size_t N>
uint64_t get_bits(const VlWide<N>& signal, unsigned lsb, unsigned width) {
  uint64_t value = 0;
  for (unsigned bit = 0; bit < width; ++bit) {
    const unsigned source = lsb + bit;
    value |= uint64_t(signal[source / 32] >> (source % 32) & 1u) << bit;
  }
  return value;
}

template <class T>
void set_bits(T& signal, unsigned lsb, unsigned width, uint64_t value) {
  const uint64_t mask = (width >= 64 ? ~0ull : (1ull << width) - 1) << lsb;
  uint64_t word = static_cast<uint64_t>(signal);
  word = (word & ~mask) | ((value << lsb) & mask);
  signal = static_cast<T>(word);
}

template <std::size_t N>
void set_bits(VlWide<N>& signal, unsigned lsb, unsigned width, uint64_t value) {
  for (unsigned bit = 0; bit < width; ++bit) {
    const unsigned target = lsb + bit;
    const uint32_t mask = 1u << (target % 32);
    if ((value >> bit) & 1u)
      signal[target / 32] |= mask;
    else
      signal[target / 32] &= ~mask;
  }
}

uint32_t channel_address(unsigned channel, uint32_t offset) { return FJ_CH_BASE(channel) + offset; }
uint64_t round16(uint64_t value) { return (value + 15) & ~uint64_t{15}; }
unsigned passes_of(unsigned planes) { return planes == 0 ? 0 : 3 * planes - 2; }

// Settings of one frame as software writes them; fields may be out of range on purpose
struct FrameConfig {
  uint32_t format = 0;
  uint32_t depth = 8;
  uint32_t mct = 0;
  uint32_t filter = 0;
  uint32_t levels = 0;
  uint32_t block32 = 0;
  uint32_t layers_m1 = 0;
  uint32_t order = 0;
  uint32_t width = 64;
  uint32_t height = 64;
  uint32_t tile_width = 64;
  uint32_t tile_height = 64;
  uint32_t image_x = 0;
  uint32_t image_y = 0;
  uint32_t tile_x = 0;
  uint32_t tile_y = 0;
  uint32_t weight = 1;
  uint32_t common_cap = 0;
  uint32_t job_cap = 0;

  uint32_t format_word() const {
    return (format & 3) | (depth & 15) << 4 | (mct & 3) << 8 | (filter & 1) << 12 | (levels & 7) << 16 |
           (block32 & 1) << 20 | (layers_m1 & 3) << 24 | (order & 7) << 28;
  }
  uint32_t frame_size_word() const { return (width & 0x1fff) | (height & 0x1fff) << 16; }
  uint32_t tile_size_word() const { return (tile_width & 0x7ff) | (tile_height & 0xfff) << 16; }
  uint32_t image_offset_word() const { return (image_x & 0xfff) | (image_y & 0xfff) << 16; }
  uint32_t tile_offset_word() const { return (tile_x & 0xfff) | (tile_y & 0xfff) << 16; }
  uint32_t sched_word() const { return (weight & 15) | (common_cap & 15) << 8 | (job_cap & 0xffff) << 16; }
  bool same(const FrameConfig& o) const {
    return format_word() == o.format_word() && frame_size_word() == o.frame_size_word() &&
           tile_size_word() == o.tile_size_word() && image_offset_word() == o.image_offset_word() &&
           tile_offset_word() == o.tile_offset_word() && sched_word() == o.sched_word();
  }
  unsigned components() const { return format == 0 ? 1 : 3; }
  uint64_t region() const { return block32 ? 2304 : 9216; }
  uint64_t coded_per_block() const { return block32 ? 3584 : 12800; }
  uint64_t coded_budget() const { return block32 ? 3072 : 12288; }
};

// Reset values of the shadow registers, the active set before the first apply
FrameConfig reset_config() {
  FrameConfig cfg;
  const uint32_t format = FJ_CFG_FORMAT_RESET;
  cfg.format = format & 3;
  cfg.depth = format >> 4 & 15;
  cfg.mct = format >> 8 & 3;
  cfg.filter = format >> 12 & 1;
  cfg.levels = format >> 16 & 7;
  cfg.block32 = format >> 20 & 1;
  cfg.layers_m1 = format >> 24 & 3;
  cfg.order = format >> 28 & 7;
  cfg.width = cfg.height = 0;
  cfg.tile_width = cfg.tile_height = 0;
  cfg.image_x = cfg.image_y = cfg.tile_x = cfg.tile_y = 0;
  const uint32_t sched = FJ_CFG_SCHED_RESET;
  cfg.weight = sched & 15;
  cfg.common_cap = sched >> 8 & 15;
  cfg.job_cap = sched >> 16;
  return cfg;
}

struct Rings {
  uint32_t coef_base = 0;
  uint32_t coef_size = 0;
  uint32_t coded_base = 0;
  uint32_t coded_size = 0;
  uint32_t out_size = 0x10000;
};

struct Descriptor {
  uint32_t plane[3] = {0, 0, 0};
  uint32_t stride[3] = {0, 0, 0};
  uint32_t tag = 0;
};

struct BlockShape {
  unsigned component = 0;
  unsigned band = 0;
  unsigned width = 0;
  unsigned height = 0;
};

struct TileShape {
  unsigned index = 0;
  model::Rect area;
  std::vector<BlockShape> blocks;
  uint64_t samples = 0;
  model::Rect component_area[3];
};

// Geometry and CONFIG decision of one frame, from the specification
struct FramePlan {
  bool valid = false;
  std::string reason;
  std::vector<TileShape> tiles;
  uint64_t coef_need = 0;   // largest tile
  uint64_t coded_need = 0;  // whole frame
  uint64_t blocks = 0;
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
  for (unsigned c = 0; c < cfg.components(); ++c) {
    model::ComponentSpec spec;
    spec.xr = (cfg.format == 2 && c > 0) ? 2 : 1;
    spec.bits = static_cast<int>(cfg.depth);
    image.components.push_back(spec);
  }
  return image;
}

FramePlan plan_frame(const FrameConfig& cfg, const Rings& rings, bool with_tiles = true) {
  FramePlan plan;
  auto reject = [&](const char* why) {
    plan.valid = false;
    plan.reason = why;
    return plan;
  };
  if (cfg.format > 2) return reject("format");
  if (cfg.depth < 8 || cfg.depth > 12) return reject("depth");
  if (cfg.mct > 2) return reject("mct");
  if (cfg.mct != 0 && cfg.format != 1) return reject("colour transform without three 4:4:4 components");
  // Part 1 ties RCT to the 5/3 and ICT to the 9/7 (Annex G); COD cannot signal the other pairs
  if ((cfg.mct == 1 && cfg.filter == 1) || (cfg.mct == 2 && cfg.filter == 0))
    return reject("colour transform does not match the filter");
  if (cfg.levels > 5) return reject("levels");
  if (cfg.order > 4) return reject("order");
  if (cfg.width < 1 || cfg.width > 4096 || cfg.height < 1 || cfg.height > 4096) return reject("frame size");
  if (cfg.tile_width < 1 || cfg.tile_width > 1024 || cfg.tile_height < 1 || cfg.tile_height > 2048)
    return reject("tile size");
  if (cfg.tile_x > cfg.image_x || cfg.tile_y > cfg.image_y) return reject("tile offset");
  if (cfg.weight == 0) return reject("weight");
  if (cfg.common_cap > 8) return reject("common cap");
  // OUT_RING_SIZE is at least 32, and bits 3:0 are ignored
  if ((rings.out_size & ~15u) < 32) return reject("output ring below 32 bytes");

  const model::ImageGeometry image = image_of(cfg);
  model::CodingParams coding;
  coding.levels = static_cast<int>(cfg.levels);
  coding.block_log2 = cfg.block32 ? 5 : 6;
  const int64_t count = image.tile_count();
  uint64_t largest = 0;
  for (int64_t t = 0; t < count; ++t) {
    const model::TileGeometry geometry = model::tile_geometry(image, coding, t);
    largest = std::max<uint64_t>(largest, geometry.blocks.size());
    plan.blocks += geometry.blocks.size();
    if (!with_tiles) continue;
    TileShape tile;
    tile.index = static_cast<unsigned>(t);
    tile.area = geometry.area;
    for (const model::TileComponent& component : geometry.components) {
      tile.samples += static_cast<uint64_t>(component.area.area());
      tile.component_area[component.component] = component.area;
    }
    for (const model::CodeBlock& block : geometry.blocks) {
      BlockShape shape;
      shape.component = static_cast<unsigned>(block.component);
      shape.band = static_cast<unsigned>(block.band);
      shape.width = static_cast<unsigned>(block.area.width());
      shape.height = static_cast<unsigned>(block.area.height());
      tile.blocks.push_back(shape);
    }
    plan.tiles.push_back(tile);
  }
  plan.coef_need = largest * cfg.region();
  plan.coded_need = plan.blocks * cfg.coded_per_block();
  if (rings.coef_size < plan.coef_need) return reject("coefficient ring below the largest tile");
  if (rings.coded_size < plan.coded_need) return reject("coded ring below the frame");
  plan.valid = true;
  return plan;
}

// One frame as the harness queues it
struct FrameSpec {
  FrameConfig cfg;
  Descriptor desc;
  bool apply = false;
};

struct Frame;
struct Tile;

struct Block {
  Frame* frame = nullptr;
  Tile* tile = nullptr;
  unsigned index = 0;
  unsigned channel = 0;
  unsigned slot = 0;
  bool ready = false;  // block_ready taken
  unsigned num_planes = 0;
  unsigned zero_planes = 0;
  unsigned layer_passes[kLayers] = {0, 0, 0, 0};
  unsigned job_count = 0;
  unsigned plane_count[kMaxJobs] = {};
  unsigned work[kMaxJobs] = {};
  uint32_t record_addr = 0;
  unsigned dispatched = 0;
  unsigned done = 0;
  bool fetching = false;  // a job is issued whose last fetch is not reported yet
  unsigned tag = 0;
  uint64_t ready_cycle = 0;
};

struct Tile {
  Frame* frame = nullptr;
  TileShape shape;
  bool admitted = false;
  uint32_t coef_offset = 0;
  uint32_t coded_offset = 0;
  uint64_t coef_need = 0;
  uint64_t coded_need = 0;
  uint64_t data_pointer = 0;  // next coded-area address expected
  std::vector<std::unique_ptr<Block>> blocks;
  unsigned blocks_done = 0;
  unsigned next_request = 0;  // read-back position
  unsigned blocks_ready = 0;
};

struct Frame {
  unsigned id = 0;
  unsigned channel = 0;
  unsigned context = 0;
  FrameSpec spec;
  FramePlan plan;
  std::vector<std::unique_ptr<Tile>> tiles;
  unsigned next_admit = 0;
  unsigned blocks_done = 0;
  uint64_t blocks_total = 0;
  bool poison_expected = false;
  bool plan_poison = false;
  bool plan_error = false;
  bool coded = false;
  bool finished = false;  // context released
  uint64_t start_cycle = 0;
  uint32_t coded_offset = 0;     // the frame's coded reservation
  uint64_t coded_next = 0;       // offset of the next tile's part of it
  uint64_t coded_room_cycle = 0; // when the reservation's space was last given back
  uint64_t first_admit_cycle = 0;
  bool admitted_over_coding = false;  // an older frame of the channel still had blocks to code
};

// A tile's coefficient space or a frame's coded space
struct Reservation {
  uint32_t offset;
  uint64_t size;
  const void* owner;
  uint64_t released = 0;
};

struct Ring {
  uint32_t base = 0;
  uint32_t size = 0;
  uint64_t head = 0;
  unsigned misplaced = 0;
  std::deque<Reservation> live;
  std::vector<Reservation> history;  // released ones of this phase
};

struct Fill {
  Block* block;
  uint64_t ready_cycle;
};

struct Channel {
  Rings rings;
  std::deque<FrameSpec> to_post;
  std::deque<FrameSpec> posted;  // pushed, not started
  FrameConfig last_posted;
  bool any_posted = false;
  bool apply_outstanding = false;
  FrameConfig active;  // configuration of the newest apply, as frames will see it
  unsigned cap = 0;
  unsigned weight = 1;
  Frame* live[kContexts] = {nullptr, nullptr};
  std::deque<Frame*> started;      // valid frames, start order, until frame_coded
  std::deque<Frame*> admit_queue;  // valid frames with tiles left
  std::deque<Frame*> config_wait;  // rejected frames waiting for their completion
  unsigned in_flight = 0;
  uint64_t in_flight_changed = 0;
  Ring coef;
  Ring coded;
  std::deque<Tile*> readback;      // tiles through the front end, in order
  std::deque<Fill> fills;          // granted blocks being filled
  std::deque<Block*> ready_order;  // blocks waiting for their first job
  unsigned held_slots = 0;
  uint64_t starved_since = 0;
  bool request = false;
  bool no_pop = false;
  unsigned completions_queued = 0;  // entries in the register file, as we count them
  uint64_t enable_fall = 0;
  bool enabled = false;
  unsigned starts = 0;
  unsigned config_rejects = 0;
  uint64_t admitted_samples = 0;
};

// A coder holds up to two jobs. It reports the last fetch of a job during its
// scan, is given the second job only after that, scans it while the first
// drains, and drains it once the first is done. A job of no bytes asks for no
// coded space.
struct CoderJob {
  Block* block = nullptr;
  unsigned job = 0;
  unsigned tag = 0;
  int stage = 0;  // 0 queued, 1 coding, 5 coded behind a draining job, 2 waiting for space, 3 writing, 4 reporting
  uint64_t until = 0;
  uint64_t fetch_at = 0;
  uint32_t bytes = 0;
  bool error = false;
  bool fetched = false;  // its last fetch was reported
};

constexpr size_t kCoderJobs = 2;

struct Coder {
  std::deque<CoderJob> jobs;
  bool busy() const { return !jobs.empty(); }
};

struct Pending {
  uint64_t cycle;
  unsigned channel;
  unsigned context;
  unsigned tile;
};

struct OutFrame {
  Frame* frame;
  uint64_t next_cycle;
  unsigned next_tile;
  bool completion_sent;
};

struct DispatchRecord {
  uint64_t cycle;
  unsigned channel;
  unsigned work;
  bool first_job;
  bool behind;  // sent to a coder that still held a job
};

struct AdmitRecord {
  uint64_t cycle;
  unsigned channel;
  uint64_t samples;
};

struct Knobs {
  unsigned fe_rate = 16;           // samples per cycle of the front-end stand-in
  unsigned fill_cycles = 40;       // read-back time of one block
  unsigned coder_div = 8;          // work units per coder cycle
  unsigned coder_base = 20;
  unsigned write_cycles = 30;
  unsigned out_delay = 50;
  double backpressure = 0.1;       // chance a ready of the harness is low
  double poison_chance = 0.0;
  double error_chance = 0.0;
  double zero_plane_chance = 0.1;
  unsigned plane_work_low = 40;
  unsigned plane_work_high = 400;
  unsigned written_gap = 0;        // extra cycles after each tile_written
};

// Holds the sched-side agents and every check made at the ports
class Bench : public fj::Agent {
 public:
  Bench(Top& top, fj::Checker& checker, Rng rng) : top_(top), check_(checker), rng_(rng) { clear(); }

  Knobs& knobs() { return knobs_; }
  void set_trace(bool on) { trace_ = on; }
  Channel& channel(unsigned c) { return channels_[c]; }
  const std::vector<DispatchRecord>& dispatches() const { return dispatches_; }
  const std::vector<AdmitRecord>& admissions() const { return admissions_; }
  uint64_t cycle() const { return cycle_; }

  // Forget everything, as after a reset of the design
  void clear() {
    for (Channel& ch : channels_) {
      Rings rings = ch.rings;
      ch = Channel();
      ch.rings = rings;
      ch.coef.base = rings.coef_base;
      ch.coef.size = rings.coef_size;
      ch.coded.base = rings.coded_base;
      ch.coded.size = rings.coded_size;
      ch.active = reset_config();
    }
    for (auto& slot : slots_) slot = nullptr;
    for (auto& slot : slot_last_) slot = nullptr;
    for (auto& owner : tag_owner_) owner = nullptr;
    tags_held_ = 0;
    for (Coder& coder : coders_) coder = Coder();
    fe_busy_until_ = 0;
    fe_tile_ = nullptr;
    readback_pulses_.clear();
    written_pulses_.clear();
    done_pulses_.clear();
    for (auto& queue : poison_pulses_) queue.clear();
    dispatches_.clear();
    admissions_.clear();
    block_lane_ = -1;
    alloc_queue_.clear();
    alloc_outstanding_ = -1;
    alloc_presenting_ = -1;
    done_queue_.clear();
    done_presenting_ = -1;
    out_queue_.clear();
    out_compl_.clear();
    hold_.clear();
    frames_.clear();
  }

  void set_rings(unsigned c, const Rings& rings) {
    Channel& ch = channels_[c];
    ch.rings = rings;
    ch.coef.base = rings.coef_base;
    ch.coef.size = rings.coef_size;
    ch.coded.base = rings.coded_base;
    ch.coded.size = rings.coded_size;
  }

  // Every started frame has finished, and nothing is held
  bool quiet() const {
    for (const Channel& ch : channels_) {
      if (ch.in_flight || !ch.fills.empty() || !ch.readback.empty() || ch.held_slots) return false;
      if (!ch.coef.live.empty() || !ch.coded.live.empty()) return false;
    }
    for (const Coder& coder : coders_)
      if (coder.busy()) return false;
    return out_queue_.empty() && out_compl_.empty() && fe_tile_ == nullptr;
  }

  bool all_posted_started() const {
    for (const Channel& ch : channels_)
      if (!ch.to_post.empty() || !ch.posted.empty()) return false;
    return true;
  }

  unsigned frames_finished() const { return finished_; }

  // End-of-phase state that the design shows at its ports
  void check_idle() {
    for (unsigned c = 0; c < kChannels; ++c) {
      const unsigned fif = get_bits(top_.mon_frames_in_flight, 3 * c, 3);
      check_.check(fif == 0, "frames_in_flight[%u] is %u with every frame finished", c, fif);
    }
    check_.check(!top_.tile_valid && !top_.grant_valid && !top_.coded_valid && !top_.mon_compl_valid,
                 "an output valid is high with nothing to do");
    check_.check(get_bits(top_.job_valid, 0, kCoders) == 0, "a job is offered with nothing to do");
    check_.check(tags_held_ == 0, "%u block tags in use with every block done", tags_held_);
  }

  // drive: inputs for this cycle
  void drive(const Tick& tick) override {
    cycle_ = tick.cycle;
    if (tick.in_reset) {
      drive_idle();
      return;
    }
    drive_front_end();
    drive_slots();
    drive_blocks();
    drive_coders();
    drive_out();
    drive_pulses();
  }

  void commit(const Tick& tick) override {
    cycle_ = tick.cycle;
    if (tick.in_reset) {
      if (tick.reset_cycles > 1) check_reset_quiet();
      hold_.clear();
      return;
    }
    check_holds();
    for (unsigned c = 0; c < kChannels; ++c) {
      const bool on = get_bits(top_.mon_enable, c, 1);
      if (!on && channels_[c].enabled) channels_[c].enable_fall = cycle_;
      channels_[c].enabled = on;
    }
    commit_start();
    commit_config_completion();
    commit_tile();
    commit_grant();
    commit_pulses();
    commit_block();
    commit_jobs();
    commit_alloc();
    commit_done();
    commit_coded();
    commit_out_completion();
    check_in_flight();
    check_progress();
    count_backlog();
  }

  void reset() override { drive_idle(); }

  void report(FILE* out) const override {
    std::fprintf(out, "sched: frames=%u finished=%u config=%u tiles=%" PRIu64 " blocks=%" PRIu64 " jobs=%" PRIu64
                      " grants=%" PRIu64 " allocs=%" PRIu64 "\n",
                 frame_count_, finished_, config_count_, tiles_, blocks_, jobs_, grants_, allocs_);
  }

  // Frames queued by the sequencer
  Frame* new_frame(unsigned c, unsigned context, const FrameSpec& spec) {
    auto frame = std::make_unique<Frame>();
    frame->id = frame_count_++;
    frame->channel = c;
    frame->context = context;
    frame->spec = spec;
    Frame* raw = frame.get();
    frames_.push_back(std::move(frame));
    return raw;
  }

  uint64_t max_common_seen() const { return max_common_; }
  unsigned tags_held() const { return tags_held_; }
  unsigned max_tags_held() const { return max_tags_held_; }
  uint64_t zero_byte_jobs() const { return zero_byte_jobs_; }
  uint64_t behind_zero_byte() const { return behind_zero_byte_; }
  uint64_t regrant_before_done() const { return regrant_before_done_; }
  uint64_t jobs_overlapped() const { return jobs_overlapped_; }
  const std::vector<std::unique_ptr<Frame>>& frames() const { return frames_; }
  uint64_t misplaced() const { return misplaced_; }
  // placements counted per ring kind: 0 coefficient, 1 coded
  uint64_t empty_rebase(unsigned kind) const { return empty_rebase_[kind]; }
  uint64_t at_head_live(unsigned kind) const { return at_head_live_[kind]; }
  uint64_t wrapped_live(unsigned kind) const { return wrapped_live_[kind]; }
  unsigned config_count() const { return config_count_; }

 private:
  // payload holds of every stream the design drives
  struct Hold {
    bool waiting = false;
    std::vector<uint64_t> payload;
  };

  void hold_check(const std::string& name, bool valid, bool ready, const std::vector<uint64_t>& payload) {
    Hold& hold = hold_[name];
    if (hold.waiting) {
      if (!valid)
        check_.error("%s: valid dropped before ready", name.c_str());
      else if (payload != hold.payload)
        check_.error("%s: payload changed while valid waited for ready", name.c_str());
    }
    hold.waiting = valid && !ready;
    hold.payload = payload;
  }

  void check_holds() {
    hold_check("tile_out", top_.tile_valid, top_.tile_ready,
               {top_.tile_channel, top_.tile_context, top_.tile_index, top_.tile_x0, top_.tile_y0,
                top_.tile_coef_base, top_.tile_coded_base});
    hold_check("slot_grant", top_.grant_valid, top_.grant_ready, {top_.grant_channel, top_.grant_slot});
    hold_check("frame_coded", top_.coded_valid, top_.coded_ready,
               {top_.coded_channel, top_.coded_context, top_.coded_tile_count, top_.coded_base,
                top_.coded_poisoned});
    hold_check("completion", top_.mon_compl_valid, top_.mon_compl_ready,
               {top_.mon_compl_channel, top_.mon_compl_tag, top_.mon_compl_status});
    hold_check("frame_start", top_.mon_start_valid, top_.mon_start_ready,
               {top_.mon_start_channel, top_.mon_start_context});
    for (unsigned k = 0; k < kCoders; ++k) {
      hold_check("job" + std::to_string(k), get_bits(top_.job_valid, k, 1), get_bits(top_.job_ready, k, 1),
                 {get_bits(top_.job_channel, 3 * k, 3), get_bits(top_.job_tile, 16 * k, 16),
                  get_bits(top_.job_block, 16 * k, 16), get_bits(top_.job_index, 5 * k, 5),
                  get_bits(top_.job_work, 16 * k, 16)});
    }
  }

  void check_reset_quiet() {
    check_.check(!top_.tile_valid && !top_.grant_valid && !top_.coded_valid && !top_.mon_compl_valid &&
                     !top_.mon_start_valid && get_bits(top_.job_valid, 0, kCoders) == 0 && !top_.alloc_rsp_valid,
                 "a valid of fj_sched is high in reset");
    check_.check(!top_.block_ready && !top_.alloc_req_ready && !top_.done_ready,
                 "a ready of fj_sched is high in reset");
  }

  void drive_idle() {
    top_.tile_ready = 0;
    top_.slot_request = 0;
    top_.grant_ready = 0;
    top_.readback_valid = 0;
    top_.block_valid = 0;
    top_.job_ready = 0;
    top_.fetched_valid = 0;
    top_.alloc_req_valid = 0;
    top_.done_valid = 0;
    top_.coded_ready = 0;
    top_.written_valid = 0;
    top_.frame_done_valid = 0;
    top_.poison_valid = 0;
    top_.out_compl_valid = 0;
  }

  bool maybe_ready() { return !rng_.chance(knobs_.backpressure); }

  // front end: one tile at a time, busy for its samples at fe_rate per cycle
  void drive_front_end() {
    if (fe_tile_ && cycle_ >= fe_busy_until_) {
      channels_[fe_tile_->frame->channel].readback.push_back(fe_tile_);
      fe_tile_ = nullptr;
    }
    top_.tile_ready = fe_tile_ == nullptr && maybe_ready();
  }

  // read-back: one slot request per channel, held until granted
  void drive_slots() {
    uint32_t request = 0;
    for (unsigned c = 0; c < kChannels; ++c) {
      Channel& ch = channels_[c];
      bool want = false;
      if (!ch.readback.empty()) {
        const Tile* tile = ch.readback.front();
        want = tile->next_request < tile->blocks.size();
      }
      ch.request = want;
      if (want) request |= 1u << c;
    }
    top_.slot_request = request;
    top_.grant_ready = maybe_ready();
  }

  void drive_blocks() {
    if (block_lane_ < 0) {
      std::vector<unsigned> candidates;
      for (unsigned c = 0; c < kChannels; ++c)
        if (!channels_[c].fills.empty() && channels_[c].fills.front().ready_cycle <= cycle_) candidates.push_back(c);
      if (!candidates.empty() && maybe_ready()) block_lane_ = static_cast<int>(candidates[rng_.below(candidates.size())]);
    }
    if (block_lane_ < 0) {
      top_.block_valid = 0;
      return;
    }
    const Block& block = *channels_[block_lane_].fills.front().block;
    const BlockShape& shape = block.tile->shape.blocks[block.index];
    top_.block_valid = 1;
    top_.block_channel = block.channel;
    top_.block_context = block.frame->context;
    top_.block_tile = block.tile->shape.index;
    top_.block_index = block.index;
    top_.block_slot = block.slot;
    top_.block_band = shape.band;
    top_.block_width = shape.width & 0x7f;
    top_.block_height = shape.height & 0x7f;
    top_.block_num_planes = block.num_planes;
    top_.block_zero_planes = block.zero_planes;
    top_.block_layer_passes = 0;
    for (unsigned l = 0; l < kLayers; ++l) set_bits(top_.block_layer_passes, 6 * l, 6, block.layer_passes[l]);
    top_.block_job_count = block.job_count;
    for (unsigned j = 0; j < kMaxJobs; ++j) {
      set_bits(top_.block_job_plane_count, 5 * j, 5, j < block.job_count ? block.plane_count[j] : 0);
      set_bits(top_.block_job_work, 16 * j, 16, j < block.job_count ? block.work[j] : 0);
    }
    top_.block_record_addr = block.record_addr;
  }

  // The last fetch comes at least 12 cycles before the scan ends, which covers
  // the scheduler taking the report ahead of the job's done
  void start_coding(CoderJob& job) {
    job.stage = 1;
    const uint64_t length = knobs_.coder_base + job.block->work[job.job] / std::max(1u, knobs_.coder_div);
    job.until = cycle_ + length;
    job.fetch_at = cycle_ + 1 + (length > 13 ? rng_.below(length - 12) : 0);
  }

  // A coded job asks for space, and one with no bytes writes its record only
  void start_drain(unsigned k, CoderJob& job) {
    if (job.bytes == 0) {
      job.stage = 3;
      job.until = cycle_ + 1 + knobs_.write_cycles;
      ++zero_byte_jobs_;
    } else {
      job.stage = 2;
      alloc_queue_.push_back(k);
    }
  }

  void drive_coders() {
    uint32_t ready = 0;
    uint32_t fetched = 0;
    for (unsigned k = 0; k < kCoders; ++k) {
      Coder& coder = coders_[k];
      // a coder holding two jobs keeps ready high, so a third job sent to it is seen
      if (coder.jobs.size() >= kCoderJobs || maybe_ready()) ready |= 1u << k;
      for (size_t i = 0; i < coder.jobs.size(); ++i) {
        CoderJob& job = coder.jobs[i];
        if (job.stage == 1 && !job.fetched && cycle_ >= job.fetch_at) {
          report_fetch(k, job);
          fetched |= 1u << k;
        }
        if (job.stage == 1 && cycle_ >= job.until) {
          job.stage = 5;
          if (i == 0) start_drain(k, job);
          if (i + 1 < coder.jobs.size()) start_coding(coder.jobs[i + 1]);
        } else if (job.stage == 3 && cycle_ >= job.until) {
          job.stage = 4;
          done_queue_.push_back(k);
        }
      }
    }
    top_.job_ready = ready;
    top_.fetched_valid = fetched;

    // space requests, one at a time
    if (alloc_presenting_ < 0 && alloc_outstanding_ < 0 && !alloc_queue_.empty() && maybe_ready()) {
      alloc_presenting_ = static_cast<int>(alloc_queue_.front());
      alloc_queue_.pop_front();
    }
    top_.alloc_req_valid = alloc_presenting_ >= 0;
    if (alloc_presenting_ >= 0) {
      const CoderJob& job = coders_[alloc_presenting_].jobs.front();
      top_.alloc_req_coder = alloc_presenting_;
      top_.alloc_req_channel = job.block->channel;
      top_.alloc_req_context = job.block->frame->context;
      top_.alloc_req_tile = job.block->tile->shape.index;
      top_.alloc_req_bytes = job.bytes;
    }

    // completions, one at a time
    if (done_presenting_ < 0 && !done_queue_.empty() && maybe_ready()) {
      done_presenting_ = static_cast<int>(done_queue_.front());
      done_queue_.pop_front();
    }
    top_.done_valid = done_presenting_ >= 0;
    if (done_presenting_ >= 0) {
      const CoderJob& coder = coders_[done_presenting_].jobs.front();
      const Block& block = *coder.block;
      const BlockShape& shape = block.tile->shape.blocks[block.index];
      top_.done_coder = done_presenting_;
      top_.done_error = coder.error;
      top_.done_channel = block.channel;
      top_.done_context = block.frame->context;
      top_.done_tile = block.tile->shape.index;
      top_.done_block = block.index;
      top_.done_slot = block.slot;
      top_.done_tag = coder.tag;
      top_.done_band = shape.band;
      top_.done_width = shape.width & 0x7f;
      top_.done_height = shape.height & 0x7f;
      top_.done_num_planes = block.num_planes;
      top_.done_zero_planes = block.zero_planes;
      top_.done_index = coder.job;
      top_.done_last = coder.job + 1 == block.job_count;
      top_.done_top_plane = top_plane(block, coder.job) & 31;
      top_.done_plane_count = block.plane_count[coder.job];
      top_.done_layer_passes = 0;
      for (unsigned l = 0; l < kLayers; ++l) set_bits(top_.done_layer_passes, 6 * l, 6, block.layer_passes[l]);
      top_.done_work = block.work[coder.job];
      top_.done_record_addr = block.record_addr;
    }
  }

  // rate and output stand-in: tiles written in order, then the completion, then frame_done
  void drive_out() {
    top_.coded_ready = maybe_ready();
    top_.written_valid = 0;
    top_.out_compl_valid = 0;
    if (!out_queue_.empty()) {
      OutFrame& out = out_queue_.front();
      if (cycle_ >= out.next_cycle) {
        if (out.next_tile < out.frame->tiles.size()) {
          const Tile& tile = *out.frame->tiles[out.next_tile];
          written_pulses_.push_back(Pending{cycle_, out.frame->channel, out.frame->context, tile.shape.index});
          ++out.next_tile;
          out.next_cycle = cycle_ + 1 + rng_.below(4) + knobs_.written_gap;
        } else if (!out.completion_sent) {
          out.completion_sent = true;
          out_compl_.push_back(out.frame);
          out_queue_.pop_front();
        }
      }
    }
    if (!out_compl_.empty()) {
      const Frame& frame = *out_compl_.front();
      top_.out_compl_valid = 1;
      top_.out_compl_channel = frame.channel;
      top_.out_compl_tag = frame.spec.desc.tag;
      top_.out_compl_offset = 0;
      top_.out_compl_length = 0;
      top_.out_compl_status = frame.poison_expected ? 3 : 0;
    }
  }

  void drive_pulses() {
    auto take = [&](std::deque<Pending>& queue, bool& valid, Pending& out) {
      valid = false;
      for (auto it = queue.begin(); it != queue.end(); ++it) {
        if (it->cycle <= cycle_) {
          out = *it;
          valid = true;
          queue.erase(it);
          return;
        }
      }
    };
    bool valid;
    Pending pulse{};
    take(readback_pulses_, valid, pulse);
    top_.readback_valid = valid;
    if (valid) {
      top_.readback_channel = pulse.channel;
      top_.readback_context = pulse.context;
      top_.readback_tile = pulse.tile;
    }
    driven_readback_ = valid ? pulse : Pending{0, 99, 0, 0};

    take(written_pulses_, valid, pulse);
    top_.written_valid = valid;
    if (valid) {
      top_.written_channel = pulse.channel;
      top_.written_context = pulse.context;
      top_.written_tile = pulse.tile;
    }
    driven_written_ = valid ? pulse : Pending{0, 99, 0, 0};

    take(done_pulses_, valid, pulse);
    top_.frame_done_valid = valid;
    if (valid) {
      top_.frame_done_channel = pulse.channel;
      top_.frame_done_context = pulse.context;
    }
    driven_done_ = valid ? pulse : Pending{0, 99, 0, 0};

    uint32_t poison = 0;
    for (unsigned s = 0; s < kPoisonSources; ++s) {
      driven_poison_[s] = Pending{0, 99, 0, 0};
      for (auto it = poison_pulses_[s].begin(); it != poison_pulses_[s].end(); ++it) {
        if (it->cycle <= cycle_) {
          driven_poison_[s] = *it;
          poison |= 1u << s;
          set_bits(top_.poison_channel, 3 * s, 3, it->channel);
          set_bits(top_.poison_context, s, 1, it->context);
          poison_pulses_[s].erase(it);
          break;
        }
      }
    }
    top_.poison_valid = poison;
  }

  // frame start
  void commit_start() {
    if (!(top_.mon_start_valid && top_.mon_start_ready)) return;
    const unsigned c = top_.mon_start_channel;
    const unsigned k = top_.mon_start_context;
    Channel& ch = channels_[c];
    const bool enabled = get_bits(top_.mon_enable, c, 1);
    const unsigned compl_count = get_bits(top_.mon_compl_count, 3 * c, 3);
    check_.check(enabled || cycle_ - ch.enable_fall < 8, "frame start on disabled channel %u", c);
    if (!check_.check(!ch.posted.empty(), "frame start on channel %u with no descriptor queued", c)) return;
    check_.check(ch.live[k] == nullptr, "frame start on channel %u context %u, which is still in use", c, k);
    check_.check(compl_count + ch.in_flight < kMaxInFlight,
                 "frame start on channel %u with %u completion entries and %u frames in flight", c, compl_count,
                 ch.in_flight);
    const FrameSpec spec = ch.posted.front();
    ch.posted.pop_front();
    if (spec.apply) ch.apply_outstanding = false;
    Frame* frame = new_frame_started(c, k, spec);
    ch.live[k] = frame;
    ++ch.in_flight;
    ch.in_flight_changed = cycle_;
    ++ch.starts;
  }

  Frame* new_frame_started(unsigned c, unsigned k, const FrameSpec& spec) {
    Channel& ch = channels_[c];
    Frame* frame = new_frame(c, k, spec);
    frame->start_cycle = cycle_;
    frame->plan = plan_frame(spec.cfg, ch.rings);
    if (trace_)
      std::printf("TRACE %" PRIu64 " start ch%u ctx%u tag 0x%08x %s%s fmt%u lv%u b32 %u %ux%u tile %ux%u off %u,%u "
                  "toff %u,%u tiles %zu blocks %" PRIu64 " coef %" PRIu64 "/%u coded %" PRIu64 "/%u words %08x %08x %s\n",
                  cycle_, c, k, spec.desc.tag, frame->plan.valid ? "valid" : "CONFIG:", frame->plan.reason.c_str(),
                  spec.cfg.format, spec.cfg.levels, spec.cfg.block32, spec.cfg.width, spec.cfg.height,
                  spec.cfg.tile_width, spec.cfg.tile_height, spec.cfg.image_x, spec.cfg.image_y, spec.cfg.tile_x,
                  spec.cfg.tile_y, frame->plan.tiles.size(), frame->plan.blocks, frame->plan.coef_need,
                  ch.rings.coef_size, frame->plan.coded_need, ch.rings.coded_size, spec.cfg.format_word(),
                  spec.cfg.sched_word(), spec.apply ? "apply" : "");
    if (!frame->plan.valid) {
      ch.config_wait.push_back(frame);
      return frame;
    }
    for (const TileShape& shape : frame->plan.tiles) {
      auto tile = std::make_unique<Tile>();
      tile->frame = frame;
      tile->shape = shape;
      tile->coef_need = shape.blocks.size() * spec.cfg.region();
      tile->coded_need = shape.blocks.size() * spec.cfg.coded_per_block();
      frame->blocks_total += shape.blocks.size();
      frame->tiles.push_back(std::move(tile));
    }
    frame->plan_poison = rng_.chance(knobs_.poison_chance);
    frame->plan_error = rng_.chance(knobs_.error_chance);
    ch.started.push_back(frame);
    ch.admit_queue.push_back(frame);
    return frame;
  }

  void release_context(Frame* frame) {
    Channel& ch = channels_[frame->channel];
    frame->finished = true;
    ch.live[frame->context] = nullptr;
    --ch.in_flight;
    ch.in_flight_changed = cycle_;
    ++finished_;
  }

  void commit_config_completion() {
    if (!(top_.mon_compl_valid && top_.mon_compl_ready)) return;
    const unsigned c = top_.mon_compl_channel;
    Channel& ch = channels_[c];
    const uint32_t tag = top_.mon_compl_tag;
    ++ch.completions_queued;
    if (trace_) std::printf("TRACE %" PRIu64 " completion ch%u tag 0x%08x status %u\n", cycle_, c, tag, top_.mon_compl_status);
    if (ch.config_wait.empty()) {
      check_.error("completion from fj_sched for channel %u tag 0x%08x status %u, but no rejected frame waits", c,
                   tag, top_.mon_compl_status);
      return;
    }
    Frame* frame = ch.config_wait.front();
    ch.config_wait.pop_front();
    check_.check(tag == frame->spec.desc.tag && top_.mon_compl_status == kStatusConfig,
                 "channel %u frame rejected for %s: expected CONFIG tag 0x%08x, seen status %u tag 0x%08x", c,
                 frame->plan.reason.c_str(), frame->spec.desc.tag, top_.mon_compl_status, tag);
    check_.check(top_.mon_compl_length == 0, "CONFIG completion with length %u", top_.mon_compl_length);
    ++config_count_;
    ++ch.config_rejects;
    release_context(frame);
  }

  static uint32_t plane_origin(const Frame& frame, const Tile& tile, unsigned component) {
    const FrameConfig& cfg = frame.spec.cfg;
    const unsigned xr = (cfg.format == 2 && component > 0) ? 2 : 1;
    const int64_t image_x0 = model::ceil_div(cfg.image_x, xr);
    const model::Rect& area = tile.shape.component_area[component];
    return static_cast<uint32_t>(frame.spec.desc.plane[component] +
                                 (area.y0 - cfg.image_y) * frame.spec.desc.stride[component] +
                                 2 * (area.x0 - image_x0));
  }

  bool place(Ring& ring, const void* owner, uint64_t need, uint32_t address, const char* what, unsigned c) {
    const uint64_t offset = uint64_t(address) - ring.base;
    bool ok = check_.check(address >= ring.base && offset + need <= ring.size,
                           "channel %u %s reservation 0x%08x + %" PRIu64 " outside the ring 0x%08x + %u", c, what,
                           address, need, ring.base, ring.size);
    ok &= check_.check((address & 15) == 0, "channel %u %s base 0x%08x not 16-byte aligned", c, what, address);
    for (const Reservation& live : ring.live) {
      const bool apart = offset + need <= live.offset || live.offset + live.size <= offset;
      ok &= check_.check(apart, "channel %u %s reservation [0x%" PRIx64 ", +%" PRIu64
                                ") overlaps a live one [0x%x, +%" PRIu64 ")",
                         c, what, offset, need, live.offset, live.size);
    }
    // taken at the head, or at the base when the reservation does not fit before the end. Where the head
    // of an empty ring lies is not defined, so the base is accepted there too, and counted.
    const uint64_t expected = ring.head + need <= ring.size ? ring.head : 0;
    const unsigned kind = std::string(what) == "coded";
    if (offset != expected && ring.live.empty() && offset == 0) ++empty_rebase_[kind];
    if (!ring.live.empty() && offset == expected) ++(expected == 0 ? wrapped_live_ : at_head_live_)[kind];
    if (!(offset == expected || (ring.live.empty() && offset == 0))) {
      // counted every time, printed once per ring so other failures stay visible
      ok = false;
      if (ring.misplaced++ == 0)
        check_.error("channel %u %s reservation placed at offset 0x%" PRIx64 ", expected 0x%" PRIx64
                     " (head 0x%" PRIx64 ", size 0x%x, need 0x%" PRIx64 ", %zu live)",
                     c, what, offset, expected, ring.head, ring.size, need, ring.live.size());
      ++misplaced_;
    }
    ring.head = offset + need;
    ring.live.push_back(Reservation{static_cast<uint32_t>(offset), need, owner});
    return ok;
  }

  // the last time the space [offset, offset + need) was given back in this phase
  static uint64_t room_cycle(const Ring& ring, uint64_t offset, uint64_t need) {
    uint64_t cycle = 0;
    for (const Reservation& old : ring.history)
      if (offset < old.offset + old.size && old.offset < offset + need) cycle = std::max(cycle, old.released);
    return cycle;
  }

  void release(Ring& ring, const void* owner, const char* what, unsigned c) {
    for (auto it = ring.live.begin(); it != ring.live.end(); ++it) {
      if (it->owner == owner) {
        check_.check(it == ring.live.begin(), "channel %u %s space released out of order", c, what);
        Reservation old = *it;
        old.released = cycle_;
        ring.history.push_back(old);
        ring.live.erase(it);
        return;
      }
    }
    check_.error("channel %u %s release with no reservation", c, what);
  }

  void commit_tile() {
    if (!(top_.tile_valid && top_.tile_ready)) return;
    const unsigned c = top_.tile_channel;
    const unsigned k = top_.tile_context;
    Channel& ch = channels_[c];
    Frame* frame = ch.live[k];
    if (!check_.check(frame && frame->plan.valid, "tile of channel %u context %u, which has no valid frame", c, k))
      return;
    if (!check_.check(!ch.admit_queue.empty() && ch.admit_queue.front() == frame,
                      "channel %u tile of context %u while an older frame still has tiles to admit", c, k))
      return;
    if (!check_.check(frame->next_admit < frame->tiles.size(), "channel %u frame %u: more tiles than the frame has",
                      c, frame->id))
      return;
    Tile* tile = frame->tiles[frame->next_admit].get();
    const FrameConfig& cfg = frame->spec.cfg;
    const unsigned last = static_cast<unsigned>(frame->tiles.size() - 1);
    char what[96];
    std::snprintf(what, sizeof what, "channel %u frame tag 0x%08x tile %u", c, frame->spec.desc.tag,
                  frame->next_admit);
    auto expect = [&](uint64_t seen, uint64_t want, const char* field) {
      check_.check(seen == want, "%s: %s expected %" PRIu64 ", seen %" PRIu64, what, field, want, seen);
    };
    expect(top_.tile_index, tile->shape.index, "tile_index (raster order)");
    expect(top_.tile_first, frame->next_admit == 0, "first_tile");
    expect(top_.tile_last_tile, frame->next_admit == last, "last_tile");
    expect(top_.tile_format, cfg.format, "cfg.format");
    expect(top_.tile_mct, cfg.mct, "cfg.mct");
    expect(top_.tile_filter, cfg.filter, "cfg.filter");
    expect(top_.tile_levels, cfg.levels, "cfg.levels");
    expect(top_.tile_block_32, cfg.block32, "cfg.block_32");
    expect(top_.tile_depth, cfg.depth, "cfg.depth");
    expect(top_.tile_x0, tile->shape.area.x0, "x0");
    expect(top_.tile_y0, tile->shape.area.y0, "y0");
    expect(top_.tile_x1, tile->shape.area.x1, "x1");
    expect(top_.tile_y1, tile->shape.area.y1, "y1");
    expect(top_.tile_image_x0, cfg.image_x, "image_x0");
    expect(top_.tile_image_y0, cfg.image_y, "image_y0");
    for (unsigned comp = 0; comp < cfg.components(); ++comp) {
      const uint32_t seen = get_bits(top_.tile_plane_addr, 32 * comp, 32);
      const uint32_t base = frame->spec.desc.plane[comp];
      const uint32_t origin = plane_origin(*frame, *tile, comp);
      // the field is the plane base or the tile's first sample: the specification does not say which
      check_.check(seen == base || seen == origin, "%s: plane_addr[%u] 0x%08x, expected 0x%08x or 0x%08x", what, comp,
                   seen, base, origin);
      if (seen == base && base != origin) ++plane_addr_is_base_;
      if (seen == origin && base != origin) ++plane_addr_is_origin_;
      expect(get_bits(top_.tile_plane_stride, 16 * comp, 16), frame->spec.desc.stride[comp], "plane_stride");
    }

    tile->admitted = true;
    tile->coef_offset = top_.tile_coef_base - ch.coef.base;
    tile->coded_offset = top_.tile_coded_base - ch.coded.base;
    tile->data_pointer = uint64_t(top_.tile_coded_base) + kRecordBytes * tile->shape.blocks.size();
    if (trace_)
      std::printf("TRACE %" PRIu64 " admit ch%u ctx%u tag 0x%08x tile %u/%zu coef +0x%x/%" PRIu64
                  " (head 0x%" PRIx64 ", live %zu) coded +0x%x/%" PRIu64 " (head 0x%" PRIx64
                  ", live %zu, frame need %" PRIu64 ", size 0x%x)\n",
                  cycle_, c, k, frame->spec.desc.tag, frame->next_admit, frame->tiles.size(), tile->coef_offset,
                  tile->coef_need, ch.coef.head, ch.coef.live.size(), tile->coded_offset, tile->coded_need,
                  ch.coded.head, ch.coded.live.size(), frame->plan.coded_need, ch.coded.size);
    place(ch.coef, tile, tile->coef_need, top_.tile_coef_base, "coefficient", c);
    if (frame->next_admit == 0) {
      // the whole frame's worst case, taken with its first tile
      const uint64_t room = room_cycle(ch.coded, tile->coded_offset, frame->plan.coded_need);
      place(ch.coded, frame, frame->plan.coded_need, top_.tile_coded_base, "coded", c);
      frame->coded_offset = tile->coded_offset;
      frame->coded_room_cycle = room;
      frame->first_admit_cycle = cycle_;
      for (const Frame* older : ch.started)
        if (older != frame && older->id < frame->id && older->blocks_done < older->blocks_total)
          frame->admitted_over_coding = true;
    } else {
      // the next part of the frame's reservation
      const uint64_t want = uint64_t(ch.coded.base) + frame->coded_next;
      check_.check(top_.tile_coded_base == want,
                   "%s: coded_base 0x%08x, expected 0x%08" PRIx64 " (frame reservation at 0x%08x + %" PRIu64
                   ", previous tile's part ends there)",
                   what, top_.tile_coded_base, want, ch.coded.base + frame->coded_offset, frame->plan.coded_need);
    }
    check_.check(tile->coded_offset >= frame->coded_offset &&
                     uint64_t(tile->coded_offset) + tile->coded_need <= frame->coded_offset + frame->plan.coded_need,
                 "%s: coded part +0x%x/%" PRIu64 " outside the frame's reservation +0x%x/%" PRIu64, what,
                 tile->coded_offset, tile->coded_need, frame->coded_offset, frame->plan.coded_need);
    frame->coded_next = uint64_t(tile->coded_offset) + tile->coded_need;
    make_blocks(*tile, top_.tile_coded_base);

    ++frame->next_admit;
    if (frame->next_admit == frame->tiles.size()) ch.admit_queue.pop_front();
    fe_tile_ = tile;
    fe_busy_until_ = cycle_ + 1 + tile->shape.samples / std::max(1u, knobs_.fe_rate);
    ch.admitted_samples += tile->shape.samples;
    admissions_.push_back(AdmitRecord{cycle_, c, tile->shape.samples});
    ++tiles_;

    if (frame->plan_poison && !frame->poison_expected) {
      frame->poison_expected = true;
      const unsigned source = static_cast<unsigned>(rng_.below(3));
      poison_pulses_[source].push_back(Pending{cycle_ + 1 + rng_.below(20), c, k, 0});
    }
  }

  void make_blocks(Tile& tile, uint32_t coded_base) {
    const FrameConfig& cfg = tile.frame->spec.cfg;
    for (unsigned b = 0; b < tile.shape.blocks.size(); ++b) {
      auto block = std::make_unique<Block>();
      block->frame = tile.frame;
      block->tile = &tile;
      block->index = b;
      block->channel = tile.frame->channel;
      block->record_addr = coded_base + kRecordBytes * b;
      const bool zero = rng_.chance(knobs_.zero_plane_chance);
      block->num_planes = zero ? 0 : static_cast<unsigned>(rng_.range(1, 16));
      block->zero_planes = static_cast<unsigned>(rng_.below(8));
      const unsigned passes = passes_of(block->num_planes);
      unsigned cumulative = 0;
      const unsigned layers = cfg.layers_m1 + 1;
      for (unsigned l = 0; l < kLayers; ++l) {
        if (l + 1 >= layers)
          cumulative = passes;
        else
          cumulative = static_cast<unsigned>(rng_.range(cumulative, passes));
        block->layer_passes[l] = cumulative;
      }
      if (block->num_planes == 0) {
        block->job_count = 1;
        block->plane_count[0] = 0;
        block->work[0] = static_cast<unsigned>(rng_.range(1, 16));
      } else {
        unsigned job = 0;
        unsigned planes = 0;
        uint64_t work = 0;
        for (unsigned p = 0; p < block->num_planes; ++p) {
          const unsigned plane_work = static_cast<unsigned>(rng_.range(knobs_.plane_work_low, knobs_.plane_work_high));
          if (planes > 0 && cfg.job_cap != 0 && work + plane_work > cfg.job_cap) {
            block->plane_count[job] = planes;
            block->work[job] = static_cast<unsigned>(std::min<uint64_t>(work, 0xffff));
            ++job;
            planes = 0;
            work = 0;
          }
          ++planes;
          work += plane_work;
        }
        block->plane_count[job] = planes;
        block->work[job] = static_cast<unsigned>(std::min<uint64_t>(work, 0xffff));
        block->job_count = job + 1;
      }
      tile.blocks.push_back(std::move(block));
    }
  }

  static unsigned top_plane(const Block& block, unsigned job) {
    unsigned above = 0;
    for (unsigned j = 0; j < job; ++j) above += block.plane_count[j];
    return block.num_planes - 1 - above;
  }

  void commit_grant() {
    if (!(top_.grant_valid && top_.grant_ready)) return;
    const unsigned c = top_.grant_channel;
    const unsigned s = top_.grant_slot;
    Channel& ch = channels_[c];
    ++grants_;
    if (!check_.check(s < kSlots, "slot grant of slot %u, beyond the %u slots", s, kSlots)) return;
    if (!check_.check(ch.request, "slot grant to channel %u, which has no request", c)) return;
    check_.check(slots_[s] == nullptr, "slot %u granted to channel %u while owned by channel %u", s, c,
                 slots_[s] ? slots_[s]->channel : 99);
    Tile* tile = ch.readback.front();
    Block* block = tile->blocks[tile->next_request].get();
    ++tile->next_request;
    ch.request = false;
    block->slot = s;
    if (slot_last_[s] && slot_last_[s]->done < slot_last_[s]->job_count) ++regrant_before_done_;
    slots_[s] = block;
    ++ch.held_slots;
    // the cap of the channel's newest live frame applies; we allow the largest of its live frames
    unsigned cap = 0;
    for (const Frame* live : ch.live)
      if (live && live->plan.valid) cap = std::max(cap, live->spec.cfg.common_cap);
    check_.check(ch.held_slots <= kReservedSlots + cap, "channel %u holds %u slots with common cap %u", c,
                 ch.held_slots, cap);
    unsigned common = 0;
    for (const Channel& other : channels_) common += other.held_slots > kReservedSlots ? other.held_slots - 2 : 0;
    check_.check(common <= kCommonSlots, "%u slots held beyond the reserved ones, more than the common pool", common);
    max_common_ = std::max<uint64_t>(max_common_, common);
    ch.fills.push_back(Fill{block, cycle_ + knobs_.fill_cycles});
    if (trace_)
      std::printf("TRACE %" PRIu64 " grant ch%u slot %u tile %u block %u held %u\n", cycle_, c, s, tile->shape.index,
                  block->index, ch.held_slots);
  }

  void commit_pulses() {
    if (driven_readback_.channel < kChannels) {
      Channel& ch = channels_[driven_readback_.channel];
      Tile* tile = find_tile(driven_readback_.channel, driven_readback_.context, driven_readback_.tile);
      if (tile) release(ch.coef, tile, "coefficient", driven_readback_.channel);
    }
    if (driven_written_.channel < kChannels) {
      Channel& ch = channels_[driven_written_.channel];
      Tile* tile = find_tile(driven_written_.channel, driven_written_.context, driven_written_.tile);
      // the frame's coded space goes back with its last tile, and not before
      if (tile && tile == tile->frame->tiles.back().get())
        release(ch.coded, tile->frame, "coded", driven_written_.channel);
    }
    if (driven_done_.channel < kChannels) {
      Frame* frame = channels_[driven_done_.channel].live[driven_done_.context];
      if (frame) release_context(frame);
    }
    for (unsigned s = 0; s < kPoisonSources; ++s) driven_poison_[s] = Pending{0, 99, 0, 0};
  }

  Tile* find_tile(unsigned c, unsigned k, unsigned index) {
    Frame* frame = channels_[c].live[k];
    if (!frame) return nullptr;
    for (auto& tile : frame->tiles)
      if (tile->shape.index == index) return tile.get();
    return nullptr;
  }

  void commit_block() {
    if (!(top_.block_valid && top_.block_ready)) return;
    Channel& ch = channels_[block_lane_];
    Block* block = ch.fills.front().block;
    ch.fills.pop_front();
    block_lane_ = -1;
    block->ready = true;
    block->ready_cycle = cycle_;
    ch.ready_order.push_back(block);
    ++blocks_;
    Tile* tile = block->tile;
    ++tile->blocks_ready;
    if (tile->blocks_ready == tile->blocks.size()) {
      ch.readback.pop_front();
      readback_pulses_.push_back(Pending{cycle_ + 1 + rng_.below(6), block->channel, block->frame->context,
                                         tile->shape.index});
    }
  }

  void commit_jobs() {
    for (unsigned k = 0; k < kCoders; ++k) {
      if (!(get_bits(top_.job_valid, k, 1) && get_bits(top_.job_ready, k, 1))) continue;
      Coder& coder = coders_[k];
      const unsigned c = get_bits(top_.job_channel, 3 * k, 3);
      const unsigned ctx = get_bits(top_.job_context, k, 1);
      const unsigned t = get_bits(top_.job_tile, 16 * k, 16);
      const unsigned b = get_bits(top_.job_block, 16 * k, 16);
      const unsigned j = get_bits(top_.job_index, 5 * k, 5);
      ++jobs_;
      if (!check_.check(coder.jobs.size() < kCoderJobs,
                        "job (channel %u tile %u block %u job %u) sent to coder %u, which holds two jobs", c, t, b, j,
                        k))
        continue;
      check_.check(coder.jobs.empty() || coder.jobs.front().fetched,
                   "job (channel %u tile %u block %u job %u) sent to coder %u, whose job has not fetched its last "
                   "coefficient",
                   c, t, b, j, k);
      Tile* tile = find_tile(c, ctx, t);
      Block* block = (tile && b < tile->blocks.size()) ? tile->blocks[b].get() : nullptr;
      if (!check_.check(block && block->ready, "job for channel %u context %u tile %u block %u, which is not ready", c,
                        ctx, t, b))
        continue;
      check_.check(!block->fetching, "channel %u tile %u block %u: job %u sent while job %u is still fetching", c, t,
                   b, j, block->dispatched - 1);
      const unsigned tag = get_bits(top_.job_tag, 5 * k, 5);
      if (j == 0) {
        if (check_.check(tag < kBlockTags && tag_owner_[tag] == nullptr,
                         "channel %u tile %u block %u: first job carries tag %u, which is in use", c, t, b, tag)) {
          tag_owner_[tag] = block;
          ++tags_held_;
          max_tags_held_ = std::max(max_tags_held_, tags_held_);
        }
        block->tag = tag;
      } else {
        check_.check(tag == block->tag, "channel %u tile %u block %u: job %u carries tag %u, the block took %u", c, t,
                     b, j, tag, block->tag);
      }
      if (!check_.check(j == block->dispatched && j < block->job_count,
                        "channel %u tile %u block %u: job %u sent, expected job %u of %u", c, t, b, j,
                        block->dispatched, block->job_count))
        continue;
      if (j == 0) {
        Channel& ch = channels_[c];
        check_.check(!ch.ready_order.empty() && ch.ready_order.front() == block,
                     "channel %u: first job of tile %u block %u dispatched ahead of an older ready block", c, t, b);
        for (auto it = ch.ready_order.begin(); it != ch.ready_order.end(); ++it)
          if (*it == block) {
            ch.ready_order.erase(it);
            break;
          }
      }
      char what[96];
      std::snprintf(what, sizeof what, "channel %u tile %u block %u job %u", c, t, b, j);
      auto expect = [&](uint64_t seen, uint64_t want, const char* field) {
        check_.check(seen == want, "%s on coder %u: %s expected %" PRIu64 ", seen %" PRIu64, what, k, field, want,
                     seen);
      };
      const BlockShape& shape = tile->shape.blocks[b];
      expect(get_bits(top_.job_slot, 5 * k, 5), block->slot, "slot");
      expect(get_bits(top_.job_band, 2 * k, 2), shape.band, "band");
      expect(get_bits(top_.job_width, 7 * k, 7), shape.width & 0x7f, "width");
      expect(get_bits(top_.job_height, 7 * k, 7), shape.height & 0x7f, "height");
      expect(get_bits(top_.job_num_planes, 5 * k, 5), block->num_planes, "num_planes");
      expect(get_bits(top_.job_zero_planes, 5 * k, 5), block->zero_planes, "zero_planes");
      expect(get_bits(top_.job_last_job, k, 1), j + 1 == block->job_count, "last_job");
      expect(get_bits(top_.job_plane_count, 5 * k, 5), block->plane_count[j], "plane_count");
      if (block->plane_count[j] != 0)
        expect(get_bits(top_.job_top_plane, 5 * k, 5), top_plane(*block, j), "top_plane");
      for (unsigned l = 0; l < kLayers; ++l)
        expect(get_bits(top_.job_layer_passes, 24 * k + 6 * l, 6), block->layer_passes[l], "layer_passes");
      expect(get_bits(top_.job_work, 16 * k, 16), block->work[j], "work");
      expect(get_bits(top_.job_record_addr, 32 * k, 32), block->record_addr, "record_addr");

      ++block->dispatched;
      block->fetching = true;
      if (block->dispatched > 1 && block->done + 1 < block->dispatched) ++jobs_overlapped_;
      CoderJob taken;
      taken.block = block;
      taken.job = j;
      taken.tag = tag;
      const uint64_t share = block->frame->spec.cfg.coded_budget() / block->job_count;
      taken.bytes = block->plane_count[j] == 0 ? 0 : static_cast<uint32_t>(rng_.range(1, share > 16 ? share - 16 : 1));
      taken.error = block->frame->plan_error && !block->frame->poison_expected && rng_.chance(0.5);
      if (taken.error) block->frame->poison_expected = true;
      // the scan is free unless the job ahead is still being scanned
      const bool behind = !coder.jobs.empty();
      if (behind && coder.jobs.front().bytes == 0) ++behind_zero_byte_;
      if (coder.jobs.empty() || coder.jobs.back().stage != 1) start_coding(taken);
      coder.jobs.push_back(taken);
      dispatches_.push_back(DispatchRecord{cycle_, c, block->work[j], j == 0, behind});
      dispatched_now_[c] = true;
      ++dispatched_count_now_;
    }
  }

  // Last fetch of a job: its block's next job may go to any coder, and the
  // last job's slot is free for the next grant
  void report_fetch(unsigned k, CoderJob& job) {
    Block* block = job.block;
    job.fetched = true;
    block->fetching = false;
    set_bits(top_.fetched_slot, 5 * k, 5, block->slot);
    set_bits(top_.fetched_tag, 5 * k, 5, job.tag);
    set_bits(top_.fetched_last, k, 1, job.job + 1 == block->job_count);
    if (job.job + 1 < block->job_count) return;
    Channel& ch = channels_[block->channel];
    if (trace_)
      std::printf("TRACE %" PRIu64 " free ch%u slot %u tile %u block %u\n", cycle_, block->channel, block->slot,
                  block->tile->shape.index, block->index);
    slots_[block->slot] = nullptr;
    slot_last_[block->slot] = block;
    --ch.held_slots;
  }

  void commit_alloc() {
    if (top_.alloc_req_valid && top_.alloc_req_ready) {
      alloc_outstanding_ = alloc_presenting_;
      alloc_presenting_ = -1;
      alloc_since_ = cycle_;
    }
    if (top_.alloc_rsp_valid) {
      if (!check_.check(alloc_outstanding_ >= 0, "alloc response with no request outstanding")) return;
      CoderJob& coder = coders_[alloc_outstanding_].jobs.front();
      Block& block = *coder.block;
      Tile& tile = *block.tile;
      const uint32_t address = top_.alloc_rsp_addr;
      const uint64_t data_start = uint64_t(channels_[block.channel].coded.base) + tile.coded_offset +
                                  kRecordBytes * tile.blocks.size();
      const uint64_t end = uint64_t(channels_[block.channel].coded.base) + tile.coded_offset + tile.coded_need;
      check_.check(address == tile.data_pointer,
                   "alloc for channel %u context %u tile %u (%u bytes): expected 0x%08" PRIx64 ", seen 0x%08x",
                   block.channel, block.frame->context, tile.shape.index, coder.bytes, tile.data_pointer, address);
      check_.check(address >= data_start && address + round16(coder.bytes) <= end,
                   "alloc address 0x%08x outside the tile's data area [0x%08" PRIx64 ", 0x%08" PRIx64 ")", address,
                   data_start, end);
      tile.data_pointer += round16(coder.bytes);
      ++allocs_;
      coder.stage = 3;
      coder.until = cycle_ + 1 + knobs_.write_cycles;
      alloc_outstanding_ = -1;
    } else if (alloc_outstanding_ >= 0 && cycle_ - alloc_since_ > 2000) {
      check_.error("alloc request of coder %d unanswered for 2000 cycles", alloc_outstanding_);
      alloc_since_ = cycle_;
    }
  }

  void commit_done() {
    if (!(top_.done_valid && top_.done_ready)) return;
    Coder& coder = coders_[done_presenting_];
    done_presenting_ = -1;
    Block* block = coder.jobs.front().block;
    ++block->done;
    coder.jobs.pop_front();
    // the next job drains once its scan has ended
    if (!coder.jobs.empty() && coder.jobs.front().stage == 5)
      start_drain(static_cast<unsigned>(&coder - coders_.data()), coder.jobs.front());
    if (block->done < block->job_count) return;
    if (tag_owner_[block->tag] == block) {
      tag_owner_[block->tag] = nullptr;
      --tags_held_;
    }
    Tile* tile = block->tile;
    ++tile->blocks_done;
    ++block->frame->blocks_done;
  }

  void commit_coded() {
    if (!(top_.coded_valid && top_.coded_ready)) return;
    const unsigned c = top_.coded_channel;
    const unsigned k = top_.coded_context;
    Channel& ch = channels_[c];
    Frame* frame = ch.live[k];
    if (!check_.check(frame && frame->plan.valid && !frame->coded,
                      "frame_coded for channel %u context %u, which has no frame waiting for it", c, k))
      return;
    check_.check(frame->blocks_done == frame->blocks_total,
                 "frame_coded for channel %u tag 0x%08x with %u of %" PRIu64 " blocks coded", c, frame->spec.desc.tag,
                 frame->blocks_done, frame->blocks_total);
    check_.check(!ch.started.empty() && ch.started.front() == frame,
                 "frame_coded for channel %u tag 0x%08x ahead of an older frame of the channel", c,
                 frame->spec.desc.tag);
    check_.check(top_.coded_tile_count == frame->tiles.size(), "frame_coded channel %u: tile_count %u, expected %zu",
                 c, top_.coded_tile_count, frame->tiles.size());
    const uint32_t first_base = ch.coded.base + frame->tiles[0]->coded_offset;
    check_.check(top_.coded_base == first_base, "frame_coded channel %u: coded_base 0x%08x, expected 0x%08x", c,
                 top_.coded_base, first_base);
    check_.check(bool(top_.coded_poisoned) == frame->poison_expected,
                 "frame_coded channel %u tag 0x%08x: poisoned %u, expected %u", c, frame->spec.desc.tag,
                 top_.coded_poisoned, frame->poison_expected);
    frame->coded = true;
    for (auto it = ch.started.begin(); it != ch.started.end(); ++it)
      if (*it == frame) {
        ch.started.erase(it);
        break;
      }
    // late poison from packet building must not reach another frame
    if (knobs_.poison_chance > 0 && rng_.chance(0.3))
      poison_pulses_[3 + rng_.below(2)].push_back(Pending{cycle_ + 1, c, k, 0});
    out_queue_.push_back(OutFrame{frame, cycle_ + knobs_.out_delay, 0, false});
  }

  void commit_out_completion() {
    if (!(top_.out_compl_valid && top_.out_compl_ready)) return;
    Frame* frame = out_compl_.front();
    out_compl_.pop_front();
    ++channels_[frame->channel].completions_queued;
    done_pulses_.push_back(Pending{cycle_ + 1, frame->channel, frame->context, 0});
  }

  void check_in_flight() {
    for (unsigned c = 0; c < kChannels; ++c) {
      const Channel& ch = channels_[c];
      const unsigned seen = get_bits(top_.mon_frames_in_flight, 3 * c, 3);
      if (cycle_ - ch.in_flight_changed >= 4 && seen != ch.in_flight) {
        if (!in_flight_bad_[c])
          check_.error("frames_in_flight[%u] is %u, expected %u (stable for %" PRIu64 " cycles)", c, seen,
                       ch.in_flight, cycle_ - ch.in_flight_changed);
        in_flight_bad_[c] = true;
      } else {
        in_flight_bad_[c] = false;
      }
    }
  }

  // cycles in which a channel had no job ready, for the fairness report
  void count_backlog() {
    for (unsigned c = 0; c < kChannels; ++c) {
      bool ready = false;
      for (const Block* block : slots_)
        if (block && block->channel == c && block->ready && !block->fetching && block->dispatched < block->job_count)
          ready = true;
      if (!ready) ++idle_cycles_[c];
      // longest wait of a channel with a ready job, in cycles and in jobs sent to others
      if (!ready || dispatched_now_[c]) {
        wait_start_[c] = cycle_;
        wait_jobs_[c] = 0;
      } else {
        longest_wait_[c] = std::max(longest_wait_[c], cycle_ - wait_start_[c]);
        wait_jobs_[c] += dispatched_count_now_;
        longest_wait_jobs_[c] = std::max(longest_wait_jobs_[c], wait_jobs_[c]);
      }
    }
    dispatched_now_.fill(false);
    dispatched_count_now_ = 0;
  }

 public:
  std::array<uint64_t, kChannels> idle_cycles() const { return idle_cycles_; }
  void clear_idle() {
    idle_cycles_.fill(0);
    longest_wait_.fill(0);
    longest_wait_jobs_.fill(0);
  }
  std::array<uint64_t, kChannels> longest_wait() const { return longest_wait_; }
  std::array<uint64_t, kChannels> longest_wait_jobs() const { return longest_wait_jobs_; }

 private:
  void check_progress() {
    for (unsigned c = 0; c < kChannels; ++c) {
      Channel& ch = channels_[c];
      // a channel holding fewer than its reserved slots always has one free
      if (!(ch.request && ch.held_slots < kReservedSlots)) {
        ch.starved_since = cycle_;
      } else if (cycle_ - ch.starved_since > 400) {
        check_.error("channel %u holds %u slots and its request has waited 400 cycles for a reserved slot", c,
                     ch.held_slots);
        ch.starved_since = cycle_;
      }
    }
  }

 public:
  // Counters the sequencer uses
  unsigned plane_addr_is_base() const { return plane_addr_is_base_; }
  unsigned plane_addr_is_origin() const { return plane_addr_is_origin_; }

 private:
  bool trace_ = false;
  Top& top_;
  fj::Checker& check_;
  Rng rng_;
  Knobs knobs_;
  uint64_t cycle_ = 0;
  std::array<Channel, kChannels> channels_;
  std::array<Block*, kSlots> slots_{};
  std::array<Block*, kSlots> slot_last_{};  // block that last freed each slot
  std::array<Block*, kBlockTags> tag_owner_{};
  unsigned tags_held_ = 0, max_tags_held_ = 0;
  uint64_t zero_byte_jobs_ = 0, behind_zero_byte_ = 0, regrant_before_done_ = 0, jobs_overlapped_ = 0;
  std::array<Coder, kCoders> coders_;
  std::vector<std::unique_ptr<Frame>> frames_;
  Tile* fe_tile_ = nullptr;
  uint64_t fe_busy_until_ = 0;
  std::deque<Pending> readback_pulses_, written_pulses_, done_pulses_;
  std::array<std::deque<Pending>, kPoisonSources> poison_pulses_;
  Pending driven_readback_{0, 99, 0, 0}, driven_written_{0, 99, 0, 0}, driven_done_{0, 99, 0, 0};
  std::array<Pending, kPoisonSources> driven_poison_{};
  int block_lane_ = -1;
  std::deque<unsigned> alloc_queue_;
  int alloc_presenting_ = -1;
  int alloc_outstanding_ = -1;
  uint64_t alloc_since_ = 0;
  std::deque<unsigned> done_queue_;
  int done_presenting_ = -1;
  std::deque<OutFrame> out_queue_;
  std::deque<Frame*> out_compl_;
  std::map<std::string, Hold> hold_;
  std::vector<DispatchRecord> dispatches_;
  std::vector<AdmitRecord> admissions_;
  std::array<bool, kChannels> in_flight_bad_{};
  unsigned frame_count_ = 0;
  unsigned finished_ = 0;
  unsigned config_count_ = 0;
  uint64_t tiles_ = 0, blocks_ = 0, jobs_ = 0, grants_ = 0, allocs_ = 0;
  uint64_t max_common_ = 0;
  uint64_t misplaced_ = 0;
  std::array<uint64_t, 2> empty_rebase_{}, at_head_live_{}, wrapped_live_{};
  std::array<uint64_t, kChannels> idle_cycles_{};
  std::array<uint64_t, kChannels> wait_start_{}, wait_jobs_{}, longest_wait_{}, longest_wait_jobs_{};
  std::array<bool, kChannels> dispatched_now_{};
  uint64_t dispatched_count_now_ = 0;
  unsigned plane_addr_is_base_ = 0;
  unsigned plane_addr_is_origin_ = 0;
};

// Register programming and descriptor supply through the AXI4-Lite driver
class Sequencer {
 public:
  Sequencer(fj::Sim<Top>& sim, fj::AxilDriver& bus, Bench& bench) : sim_(sim), bus_(bus), bench_(bench) {}

  void write(uint32_t address, uint32_t data) {
    handles_.push_back(Posted{bus_.post_write(address, data, 0xf, sim_.cycle()), address});
  }

  void setup_channel(unsigned c, const Rings& rings, uint32_t out_base) {
    bench_.set_rings(c, rings);
    write(channel_address(c, FJ_OUT_RING_BASE), out_base);
    write(channel_address(c, FJ_OUT_RING_SIZE), rings.out_size);
    write(channel_address(c, FJ_COEF_RING_BASE), rings.coef_base);
    write(channel_address(c, FJ_COEF_RING_SIZE), rings.coef_size);
    write(channel_address(c, FJ_CODED_RING_BASE), rings.coded_base);
    write(channel_address(c, FJ_CODED_RING_SIZE), rings.coded_size);
  }

  // On a channel that is disabled and idle, as the register needs
  void set_out_ring_size(unsigned c, uint32_t size) {
    bench_.channel(c).rings.out_size = size;
    write(channel_address(c, FJ_OUT_RING_SIZE), size);
  }

  void enable(unsigned c, bool on) {
    write(channel_address(c, FJ_CH_CTRL), on ? 1 : 0);
  }

  void queue(unsigned c, const FrameConfig& cfg, Rng& rng) {
    FrameSpec spec;
    spec.cfg = cfg;
    for (unsigned p = 0; p < 3; ++p) {
      spec.desc.plane[p] = static_cast<uint32_t>(rng.next()) & ~1u;
      spec.desc.stride[p] = static_cast<uint32_t>(rng.range(1, 0x7fff)) * 2;
    }
    spec.desc.tag = next_tag_++;
    bench_.channel(c).to_post.push_back(spec);
  }

  // Posts the next descriptors of every channel that has room
  void service() {
    for (unsigned c = 0; c < kChannels; ++c) {
      Channel& ch = bench_.channel(c);
      while (!ch.to_post.empty() && ch.posted.size() < 4) {
        FrameSpec spec = ch.to_post.front();
        const bool apply = !ch.any_posted || !spec.cfg.same(ch.last_posted);
        if (apply && ch.apply_outstanding) break;
        ch.to_post.pop_front();
        if (apply) {
          write(channel_address(c, FJ_CFG_FORMAT), spec.cfg.format_word());
          write(channel_address(c, FJ_CFG_FRAME_SIZE), spec.cfg.frame_size_word());
          write(channel_address(c, FJ_CFG_TILE_SIZE), spec.cfg.tile_size_word());
          write(channel_address(c, FJ_CFG_IMAGE_OFFSET), spec.cfg.image_offset_word());
          write(channel_address(c, FJ_CFG_TILE_OFFSET), spec.cfg.tile_offset_word());
          write(channel_address(c, FJ_CFG_SCHED), spec.cfg.sched_word());
          ch.apply_outstanding = true;
          ch.last_posted = spec.cfg;
          ch.any_posted = true;
          ch.active = spec.cfg;
        }
        spec.apply = apply;
        spec.cfg = ch.active;
        static const uint32_t staging[7] = {FJ_DESC_PLANE0,  FJ_DESC_PLANE1,  FJ_DESC_PLANE2, FJ_DESC_STRIDE0,
                                            FJ_DESC_STRIDE1, FJ_DESC_STRIDE2, FJ_DESC_TAG};
        const uint32_t values[7] = {spec.desc.plane[0],  spec.desc.plane[1],  spec.desc.plane[2], spec.desc.stride[0],
                                    spec.desc.stride[1], spec.desc.stride[2], spec.desc.tag};
        for (unsigned r = 0; r < 7; ++r) write(channel_address(c, staging[r]), values[r]);
        write(channel_address(c, FJ_DESC_PUSH), apply ? 1 : 0);
        ch.posted.push_back(spec);
      }
      // pop completions, except on a channel that software has stopped serving
      while (!ch.no_pop && ch.completions_queued > 0) {
        --ch.completions_queued;
        write(channel_address(c, FJ_COMPL_POP), 1);
      }
    }
    check_responses();
  }

  void check_responses() {
    while (!handles_.empty() && bus_.done(handles_.front().handle)) {
      const fj::AxilAccess& access = bus_.access(handles_.front().handle);
      if (!access.aborted)
        sim_.check(access.resp == 0, "register write 0x%04x answered %u", handles_.front().address, access.resp);
      handles_.pop_front();
    }
  }

  void drop_posted() { handles_.clear(); }

  void wait(uint64_t cycles) { run([] { return false; }, cycles, nullptr); }

  // Steps until the predicate holds, servicing the bus; false on time-out
  template <class Predicate>
  bool run(Predicate done, uint64_t limit, const char* what) {
    const uint64_t end = sim_.cycle() + limit;
    while (sim_.running()) {
      service();
      if (done()) return true;
      if (sim_.cycle() >= end) {
        if (what && *what) sim_.error("%s: not reached within %" PRIu64 " cycles", what, limit);
        return false;
      }
      sim_.step();
    }
    return false;
  }

 private:
  struct Posted {
    fj::AxilDriver::Handle handle;
    uint32_t address;
  };
  fj::Sim<Top>& sim_;
  fj::AxilDriver& bus_;
  Bench& bench_;
  std::deque<Posted> handles_;
  uint32_t next_tag_ = 0x5c000000;
};

struct Context {
  fj::Sim<Top>& sim;
  fj::AxilDriver& bus;
  Bench& bench;
  Sequencer& seq;
  Rng rng;
};

void full_reset(Context& t) {
  t.sim.assert_reset();
  t.bench.clear();
  t.seq.drop_posted();
  t.sim.step(8);
  t.sim.release_reset();
}

Rings rings_for(unsigned c, uint64_t coef, uint64_t coded) {
  Rings rings;
  rings.coef_base = 0x10000000u + c * 0x01000000u;
  rings.coef_size = static_cast<uint32_t>(coef);
  rings.coded_base = 0x80000000u + c * 0x04000000u;
  rings.coded_size = static_cast<uint32_t>(coded);
  return rings;
}

bool drain(Context& t, uint64_t limit, const char* what) {
  const bool ok = t.seq.run([&] { return t.bench.all_posted_started() && t.bench.quiet(); }, limit, what);
  if (ok) {
    t.sim.step(8);
    t.bench.check_idle();
  }
  return ok;
}

FrameConfig small_frame(unsigned width, unsigned height, unsigned tile_w, unsigned tile_h) {
  FrameConfig cfg;
  cfg.width = width;
  cfg.height = height;
  cfg.tile_width = tile_w;
  cfg.tile_height = tile_h;
  cfg.weight = 1;
  cfg.common_cap = 2;
  return cfg;
}

// Each invalid field and combination of the Errors table, each followed by a valid frame
void test_config(Context& t) {
  full_reset(t);
  std::printf("phase: CONFIG checks\n");
  const FrameConfig good = small_frame(96, 80, 64, 64);
  std::vector<std::pair<const char*, FrameConfig>> cases;
  auto add = [&](const char* name, auto edit) {
    FrameConfig cfg = good;
    edit(cfg);
    cases.push_back({name, cfg});
  };
  add("format 3", [](FrameConfig& c) { c.format = 3; });
  add("depth 7", [](FrameConfig& c) { c.depth = 7; });
  add("depth 13", [](FrameConfig& c) { c.depth = 13; });
  add("depth 0", [](FrameConfig& c) { c.depth = 0; });
  add("mct 3", [](FrameConfig& c) { c.format = 1; c.mct = 3; });
  add("RCT on one component", [](FrameConfig& c) { c.mct = 1; });
  add("ICT on one component", [](FrameConfig& c) { c.mct = 2; });
  add("RCT on 4:2:2", [](FrameConfig& c) { c.format = 2; c.mct = 1; });
  add("ICT on 4:2:2", [](FrameConfig& c) { c.format = 2; c.mct = 2; c.filter = 1; });
  add("RCT with the 9/7", [](FrameConfig& c) { c.format = 1; c.mct = 1; c.filter = 1; });
  add("ICT with the 5/3", [](FrameConfig& c) { c.format = 1; c.mct = 2; c.filter = 0; });
  add("levels 6", [](FrameConfig& c) { c.levels = 6; });
  add("levels 7", [](FrameConfig& c) { c.levels = 7; });
  add("order 5", [](FrameConfig& c) { c.order = 5; });
  add("order 7", [](FrameConfig& c) { c.order = 7; });
  add("width 0", [](FrameConfig& c) { c.width = 0; });
  add("height 0", [](FrameConfig& c) { c.height = 0; });
  add("width 4097", [](FrameConfig& c) { c.width = 4097; });
  add("height 4097", [](FrameConfig& c) { c.height = 4097; });
  add("tile width 0", [](FrameConfig& c) { c.tile_width = 0; });
  add("tile width 1025", [](FrameConfig& c) { c.tile_width = 1025; });
  add("tile height 0", [](FrameConfig& c) { c.tile_height = 0; });
  add("tile height 2049", [](FrameConfig& c) { c.tile_height = 2049; });
  add("XTOsiz above XOsiz", [](FrameConfig& c) { c.image_x = 4; c.tile_x = 5; });
  add("YTOsiz above YOsiz", [](FrameConfig& c) { c.image_y = 2; c.tile_y = 3; });
  add("weight 0", [](FrameConfig& c) { c.weight = 0; });
  add("common cap 9", [](FrameConfig& c) { c.common_cap = 9; });
  add("common cap 15", [](FrameConfig& c) { c.common_cap = 15; });

  // boundary frames that are valid
  std::vector<std::pair<const char*, FrameConfig>> valid;
  auto add_valid = [&](const char* name, auto edit) {
    FrameConfig cfg = good;
    edit(cfg);
    valid.push_back({name, cfg});
  };
  add_valid("depth 12 ICT 9/7", [](FrameConfig& c) { c.depth = 12; c.format = 1; c.mct = 2; c.filter = 1; });
  add_valid("RCT 4:4:4", [](FrameConfig& c) { c.format = 1; c.mct = 1; c.levels = 2; });
  add_valid("4:2:2 odd offset", [](FrameConfig& c) { c.format = 2; c.image_x = 3; c.tile_x = 1; c.levels = 3; });
  add_valid("width 4096 tile 1024", [](FrameConfig& c) { c.width = 4096; c.height = 1; c.tile_width = 1024; c.tile_height = 1; });
  add_valid("height 4096 tile 2048", [](FrameConfig& c) { c.width = 1; c.height = 4096; c.tile_width = 1; c.tile_height = 2048; });
  add_valid("five levels 32x32 order 4", [](FrameConfig& c) { c.levels = 5; c.block32 = 1; c.order = 4; c.layers_m1 = 3; });
  add_valid("weight 15 cap 8", [](FrameConfig& c) { c.weight = 15; c.common_cap = 8; });

  // rings: channel 6 exactly the need, channel 7 one beat short of it
  const uint64_t region = 9216, coded = 12800;
  for (unsigned c = 0; c < kChannels; ++c) {
    Rings rings = rings_for(c, 0x00800000, 0x02000000);
    if (c == 6) rings = rings_for(c, 4 * region, 8 * coded);
    if (c == 7) rings = rings_for(c, 4 * region - 16, 8 * coded - 16);
    t.seq.setup_channel(c, rings, 0x20000000u + c * 0x10000u);
  }
  // channel 6: 4-block tile and 8-block frame fit exactly; 5-block tile and 9-block frame do not
  const FrameConfig four_block_tile = small_frame(256, 64, 256, 64);
  const FrameConfig eight_block_frame = small_frame(512, 64, 64, 64);
  const FrameConfig five_block_tile = small_frame(320, 64, 320, 64);
  const FrameConfig nine_block_frame = small_frame(576, 64, 64, 64);
  const FrameConfig one_block = small_frame(64, 64, 64, 64);
  for (const FrameConfig& cfg : {four_block_tile, eight_block_frame, five_block_tile, nine_block_frame, one_block}) {
    t.seq.queue(6, cfg, t.rng);
    t.seq.queue(7, cfg, t.rng);
  }
  // a 32x32 frame needs 2304 and 3584 per block
  FrameConfig small_blocks = small_frame(128, 64, 128, 64);
  small_blocks.block32 = 1;  // 8 blocks: 18432 and 28672 bytes
  t.seq.queue(6, small_blocks, t.rng);

  unsigned index = 0;
  for (const auto& entry : cases) {
    const unsigned c = index++ % 6;
    t.seq.queue(c, entry.second, t.rng);
    t.seq.queue(c, good, t.rng);
  }
  index = 0;
  for (const auto& entry : valid) t.seq.queue(index++ % 6, entry.second, t.rng);

  // descriptors wait on disabled channels first: nothing may start
  t.seq.wait(400);
  for (unsigned c = 0; c < kChannels; ++c)
    t.sim.check(t.bench.channel(c).starts == 0, "channel %u started a frame while disabled", c);
  for (unsigned c = 0; c < kChannels; ++c) t.seq.enable(c, true);
  drain(t, 3000000, "CONFIG phase drains");

  const unsigned expected_rejects = static_cast<unsigned>(cases.size()) + 6;
  std::printf("config: %u frames rejected with CONFIG, %zu invalid cases and 6 ring cases queued\n",
              t.bench.config_count(), cases.size());
  t.sim.check(t.bench.config_count() == expected_rejects, "%u CONFIG completions, expected %u",
              t.bench.config_count(), expected_rejects);

  // output rings of 0, 16 and 31 bytes are rejected, one of 32 takes the frame
  const uint32_t out_sizes[] = {0, 16, 31, 32};
  const unsigned finished = t.bench.frames_finished();
  for (unsigned c = 0; c < 4; ++c) {
    t.seq.enable(c, false);
    t.seq.set_out_ring_size(c, out_sizes[c]);
    t.seq.queue(c, good, t.rng);
    t.seq.enable(c, true);
  }
  drain(t, 200000, "output ring cases drain");
  std::printf("config: output rings of 0, 16, 31 and 32 bytes, %u more CONFIG completions\n",
              t.bench.config_count() - expected_rejects);
  t.sim.check(t.bench.config_count() == expected_rejects + 3, "%u CONFIG completions for the output rings, expected 3",
              t.bench.config_count() - expected_rejects);
  t.sim.check(t.bench.frames_finished() == finished + 4, "%u frames finished with the output ring cases, expected 4",
              t.bench.frames_finished() - finished);
}

FrameConfig random_frame_once(Rng& rng, unsigned weight, unsigned cap, unsigned job_cap) {
  FrameConfig cfg;
  cfg.format = static_cast<uint32_t>(rng.below(3));
  cfg.depth = static_cast<uint32_t>(rng.range(8, 12));
  cfg.filter = static_cast<uint32_t>(rng.below(2));
  cfg.mct = cfg.format == 1 && rng.chance(0.6) ? 1 + cfg.filter : 0;
  cfg.levels = static_cast<uint32_t>(rng.below(6));
  cfg.block32 = static_cast<uint32_t>(rng.below(2));
  cfg.layers_m1 = static_cast<uint32_t>(rng.below(4));
  cfg.order = static_cast<uint32_t>(rng.below(5));
  cfg.width = static_cast<uint32_t>(rng.range(8, 200));
  cfg.height = static_cast<uint32_t>(rng.range(8, 140));
  cfg.tile_width = static_cast<uint32_t>(rng.range(24, 160));
  cfg.tile_height = static_cast<uint32_t>(rng.range(24, 160));
  cfg.image_x = static_cast<uint32_t>(rng.below(40));
  cfg.image_y = static_cast<uint32_t>(rng.below(40));
  cfg.tile_x = static_cast<uint32_t>(rng.below(cfg.image_x + 1));
  cfg.tile_y = static_cast<uint32_t>(rng.below(cfg.image_y + 1));
  // the first tile must reach the image area
  if (cfg.tile_x + cfg.tile_width <= cfg.image_x) cfg.tile_x = cfg.image_x;
  if (cfg.tile_y + cfg.tile_height <= cfg.image_y) cfg.tile_y = cfg.image_y;
  cfg.weight = weight;
  cfg.common_cap = cap;
  cfg.job_cap = job_cap;
  return cfg;
}

// Frames of at most 96 blocks keep the run short
FrameConfig random_frame(Rng& rng, unsigned weight, unsigned cap, unsigned job_cap) {
  for (;;) {
    const FrameConfig cfg = random_frame_once(rng, weight, cap, job_cap);
    const FramePlan plan = plan_frame(cfg, rings_for(0, ~0u, ~0u), false);
    if (plan.valid && plan.blocks <= 96) return cfg;
  }
}

// Random frames on every channel with poison, coder errors, backpressure and a channel that stops popping
void random_phase(Context& t, unsigned frames_per_channel, bool stop_popping, uint64_t reset_after) {
  Rng& rng = t.rng;
  full_reset(t);
  std::printf("phase: random traffic, %u frames per channel%s%s\n", frames_per_channel,
              stop_popping ? ", channel 3 never pops" : "", reset_after ? ", reset in mid-traffic" : "");
  Knobs& knobs = t.bench.knobs();
  knobs = Knobs();
  knobs.fe_rate = 8;
  knobs.backpressure = 0.2;
  knobs.poison_chance = 0.2;
  knobs.error_chance = 0.15;
  knobs.fill_cycles = static_cast<unsigned>(rng.range(5, 80));
  knobs.coder_div = static_cast<unsigned>(rng.range(2, 16));

  for (unsigned c = 0; c < kChannels; ++c) {
    const unsigned weight = static_cast<unsigned>(rng.range(1, 15));
    const unsigned cap = static_cast<unsigned>(rng.below(9));
    const unsigned job_cap = rng.chance(0.3) ? 0 : static_cast<unsigned>(rng.range(60, 1500));
    std::vector<FrameConfig> list;
    uint64_t coef_need = 0, coded_need = 0;
    // a few configurations per channel, changed between frames
    std::vector<FrameConfig> configs;
    for (unsigned i = 0; i < 3; ++i) configs.push_back(random_frame(rng, weight, cap, job_cap));
    for (unsigned f = 0; f < frames_per_channel; ++f) {
      FrameConfig cfg = configs[rng.below(configs.size())];
      if (rng.chance(0.08)) cfg.levels = 6;  // rejected
      list.push_back(cfg);
      const FramePlan plan = plan_frame(cfg, rings_for(c, ~0u, ~0u), false);
      if (!plan.valid) continue;
      coef_need = std::max(coef_need, plan.coef_need);
      coded_need = std::max(coded_need, plan.coded_need);
    }
    // ring from exactly the need up to three times it
    const uint64_t coef = coef_need + 16 * rng.below(coef_need / 8 + 1) + (rng.chance(0.4) ? 0 : coef_need);
    const uint64_t coded = coded_need + 16 * rng.below(coded_need / 8 + 1) + (rng.chance(0.4) ? 0 : coded_need);
    t.seq.setup_channel(c, rings_for(c, coef, coded), 0x20000000u + c * 0x10000u);
    t.bench.channel(c).cap = cap;
    t.bench.channel(c).weight = weight;
    t.bench.channel(c).no_pop = stop_popping && c == 3;
    for (const FrameConfig& cfg : list) t.seq.queue(c, cfg, rng);
    t.seq.enable(c, true);
  }

  if (reset_after) {
    t.seq.wait(reset_after);
    return;
  }

  if (stop_popping) {
    // channel 3 stops after four frames; the others finish
    const bool others = t.seq.run(
        [&] {
          for (unsigned c = 0; c < kChannels; ++c)
            if (c != 3 && !(t.bench.channel(c).to_post.empty() && t.bench.channel(c).posted.empty())) return false;
          return t.bench.channel(3).in_flight == 0 && t.bench.channel(3).starts >= 4;
        },
        4000000, "other channels finish while channel 3 holds four completions");
    if (others) {
      t.seq.wait(2000);
      t.sim.check(t.bench.channel(3).starts == 4, "channel 3 with no pops started %u frames, expected 4",
                  t.bench.channel(3).starts);
    }
    t.bench.channel(3).no_pop = false;
  }
  // occasionally disable a channel for a while: nothing starts on it meanwhile
  const unsigned toggled = static_cast<unsigned>(rng.below(kChannels));
  t.seq.enable(toggled, false);
  t.seq.wait(3000);
  t.seq.enable(toggled, true);
  drain(t, 6000000, "random phase drains");
}

// Coded ring exactly one frame's need, entered after a smaller frame so the reservation must wrap
void test_exact_coded_ring(Context& t) {
  full_reset(t);
  std::printf("phase: coded ring equal to the frame's need, after a smaller frame\n");
  t.bench.knobs() = Knobs();
  FrameConfig small = small_frame(64, 64, 64, 64);  // one block
  FrameConfig big = small_frame(320, 64, 128, 64);  // tiles of 1, 2 and 2 blocks
  big.image_x = 64;
  const Rings rings = rings_for(0, 0x100000, 5 * 12800);
  t.seq.setup_channel(0, rings, 0x20000000u);
  t.seq.queue(0, small, t.rng);
  t.seq.queue(0, big, t.rng);
  t.seq.enable(0, true);
  drain(t, 300000, "frame with a coded ring of exactly its need completes");
}

// A frame's coded space comes back at its last tile_written: with tiles written far apart, a frame that
// waits for that space is admitted soon after the last one and never before it. With two frame contexts
// and a ring below two frames' need, every frame after the first waits and wraps to the base.
void test_coded_release(Context& t, unsigned eighths_beyond) {
  full_reset(t);
  std::printf("phase: coded space released at the last tile written, ring of the frame's need + %u/8\n",
              eighths_beyond);
  Knobs& knobs = t.bench.knobs();
  knobs = Knobs();
  knobs.fe_rate = 1024;
  knobs.written_gap = 400;
  // tiles of 1, 2 and 2 blocks
  FrameConfig cfg = small_frame(320, 64, 128, 64);
  cfg.image_x = 64;
  const FramePlan plan = plan_frame(cfg, rings_for(0, ~0u, ~0u), false);
  const unsigned c = 2;
  const unsigned frames = 4;
  const uint64_t ring = plan.coded_need + round16(plan.coded_need * eighths_beyond / 8);
  t.seq.setup_channel(c, rings_for(c, 0x100000, ring), 0x20000000u + c * 0x10000u);
  for (unsigned f = 0; f < frames; ++f) t.seq.queue(c, cfg, t.rng);
  t.seq.enable(c, true);
  drain(t, 600000, "frames waiting for coded space complete");

  // admission after the space came back, for frames that were started before it did
  const uint64_t bound = 64;
  unsigned measured = 0;
  for (const auto& frame : t.bench.frames()) {
    if (!frame->plan.valid || frame->tiles.empty() || !frame->tiles[0]->admitted) continue;
    if (frame->coded_room_cycle <= frame->start_cycle + 200) continue;
    ++measured;
    if (!t.sim.check(frame->first_admit_cycle > frame->coded_room_cycle,
                     "channel %u frame tag 0x%08x admitted at cycle %" PRIu64
                     ", before its coded space came back at %" PRIu64,
                     c, frame->spec.desc.tag, frame->first_admit_cycle, frame->coded_room_cycle))
      continue;
    const uint64_t wait = frame->first_admit_cycle - frame->coded_room_cycle;
    std::printf("release: frame tag 0x%08x admitted %" PRIu64 " cycles after its coded space came back\n",
                frame->spec.desc.tag, wait);
    t.sim.check(wait <= bound,
                "channel %u frame tag 0x%08x waited %" PRIu64 " cycles after the last tile_written that freed its "
                "coded space, more than %" PRIu64 " (next tile_written or frame_done is %u cycles later)",
                c, frame->spec.desc.tag, wait, bound, knobs.written_gap);
  }
  t.sim.check(measured == frames - 1,
              "%u frames waited for coded space, expected %u: the release timing was not measured", measured,
              frames - 1);
}

// Single-tile frames on slow coders: a frame's tile is admitted while the channel's previous frame
// still has blocks to code, because the two frames hold different coded-area entries
void test_frame_overlap(Context& t) {
  full_reset(t);
  std::printf("phase: next single-tile frame admitted while the previous one codes\n");
  Knobs& knobs = t.bench.knobs();
  knobs = Knobs();
  knobs.coder_div = 1;
  knobs.coder_base = 3000;
  const FrameConfig cfg = small_frame(128, 128, 128, 128);  // one tile of four blocks
  const unsigned c = 5;
  const unsigned frames = 4;
  t.seq.setup_channel(c, rings_for(c, 0x100000, 0x400000), 0x20000000u + c * 0x10000u);
  for (unsigned f = 0; f < frames; ++f) t.seq.queue(c, cfg, t.rng);
  t.seq.enable(c, true);
  drain(t, 600000, "single-tile frames on slow coders complete");

  unsigned overlapped = 0;
  unsigned later = 0;
  for (const auto& frame : t.bench.frames()) {
    if (frame->channel != c || !frame->plan.valid || frame->tiles.empty() || !frame->tiles[0]->admitted) continue;
    if (frame->id == t.bench.frames().front()->id) continue;
    ++later;
    if (frame->admitted_over_coding) ++overlapped;
  }
  std::printf("overlap: %u of %u later frames admitted while an older frame was coding\n", overlapped, later);
  t.sim.check(later == frames - 1, "%u later frames admitted, expected %u", later, frames - 1);
  t.sim.check(overlapped == later, "only %u of %u later single-tile frames were admitted while an older frame coded",
              overlapped, later);
}

// Reset with every agent busy, then correct operation from the first cycle after it
void test_reset(Context& t) {
  random_phase(t, 6, false, 1500 + t.rng.below(20000));
  // the register writes already posted finish first; the units keep working meanwhile
  for (unsigned c = 0; c < kChannels; ++c) t.bench.channel(c).to_post.clear();
  t.seq.run([&] { return t.bus.idle(); }, 5000, "register writes finish before the reset");
  std::printf("phase: reset in mid-traffic at cycle %" PRIu64 ", frames finished so far %u, %u block tags in use\n",
              t.sim.cycle(), t.bench.frames_finished(), t.bench.tags_held());
  t.sim.check(t.bench.tags_held() > 0, "no block tag in use at the reset in mid-traffic");
  random_phase(t, 3, false, 0);
}

// ---------------------------------------------------------------- fairness

struct Share {
  double expected;
  double seen;
};

double deviation(const Share& share) { return std::fabs(share.seen - share.expected) / share.expected; }

// tiles differ in height from channel to channel, so shares are of samples and not of tiles
unsigned fair_height(unsigned tile_h, unsigned c) { return tile_h - 5 * c; }

void setup_fair_channels(Context& t, const std::vector<unsigned>& channels, const std::vector<unsigned>& weights,
                         const std::vector<unsigned>& caps, unsigned job_cap, unsigned tile_w, unsigned tile_h,
                         unsigned frames) {
  for (size_t i = 0; i < channels.size(); ++i) {
    const unsigned c = channels[i];
    const unsigned height = fair_height(tile_h, c);
    FrameConfig cfg = small_frame(tile_w * 4, height, tile_w, height);
    cfg.weight = weights[i];
    cfg.common_cap = caps[i];
    cfg.job_cap = job_cap;
    const FramePlan plan = plan_frame(cfg, rings_for(c, ~0u, ~0u), false);
    t.seq.setup_channel(c, rings_for(c, plan.coef_need * 6, plan.coded_need * 3), 0x20000000u + c * 0x10000u);
    t.bench.channel(c).cap = caps[i];
    t.bench.channel(c).weight = weights[i];
    for (unsigned f = 0; f < frames; ++f) t.seq.queue(c, cfg, t.rng);
  }
}

// keeps every listed channel supplied with frames until stop() holds
template <class Stop>
bool keep_backlogged(Context& t, const std::vector<unsigned>& channels, unsigned tile_w, unsigned tile_h,
                     const std::vector<unsigned>& weights, const std::vector<unsigned>& caps, unsigned job_cap,
                     Stop stop, uint64_t limit, const char* what) {
  return t.seq.run(
      [&] {
        for (size_t i = 0; i < channels.size(); ++i) {
          Channel& ch = t.bench.channel(channels[i]);
          if (ch.to_post.size() < 2) {
            const unsigned height = fair_height(tile_h, channels[i]);
            FrameConfig cfg = small_frame(tile_w * 4, height, tile_w, height);
            cfg.weight = weights[i];
            cfg.common_cap = caps[i];
            cfg.job_cap = job_cap;
            t.seq.queue(channels[i], cfg, t.rng);
          }
        }
        return stop();
      },
      limit, what);
}

void stop_supply(Context& t) {
  for (unsigned c = 0; c < kChannels; ++c) t.bench.channel(c).to_post.clear();
}

// Admitted tile samples with the front end as the bottleneck
void fair_admission(Context& t) {
  full_reset(t);
  std::printf("phase: admission shares, weights 1:1:2:2:4:4:8:8, front end the bottleneck\n");
  Knobs& knobs = t.bench.knobs();
  knobs = Knobs();
  knobs.fe_rate = 8;
  knobs.coder_div = 64;
  knobs.coder_base = 4;
  knobs.fill_cycles = 4;
  knobs.backpressure = 0.02;
  const std::vector<unsigned> channels = {0, 1, 2, 3, 4, 5, 6, 7};
  const std::vector<unsigned> weights = {1, 1, 2, 2, 4, 4, 8, 8};
  const std::vector<unsigned> caps = {2, 2, 2, 2, 2, 2, 2, 2};
  setup_fair_channels(t, channels, weights, caps, 0, 64, 64, 2);
  for (unsigned c : channels) t.seq.enable(c, true);

  const size_t warm = 100, measure = 900;
  keep_backlogged(t, channels, 64, 64, weights, caps, 0,
                  [&] { return t.bench.admissions().size() >= warm + measure; }, 3000000, "admission window");
  const auto& log = t.bench.admissions();
  if (log.size() >= warm + measure) {
    std::array<uint64_t, kChannels> samples{};
    uint64_t total = 0;
    for (size_t i = warm; i < warm + measure; ++i) {
      samples[log[i].channel] += log[i].samples;
      total += log[i].samples;
    }
    double worst = 0;
    for (unsigned c = 0; c < kChannels; ++c) {
      const Share share{weights[c] / 30.0, double(samples[c]) / double(total)};
      worst = std::max(worst, deviation(share));
      std::printf("FAIRNESS admission channel %u weight %u: share %.4f of samples, expected %.4f, off %.2f%%\n", c,
                  weights[c], share.seen, share.expected, 100 * deviation(share));
      t.sim.check(deviation(share) <= 0.05, "admission share of channel %u is %.4f, expected %.4f within 5%%", c,
                  share.seen, share.expected);
    }
    std::printf("FAIRNESS admission: %zu tiles, worst deviation %.2f%%\n", measure, 100 * worst);
  }
  stop_supply(t);
  drain(t, 3000000, "admission phase drains");
}

// Dispatched job work per window of 256 blocks, with the coder pool as the bottleneck
void fair_dispatch(Context& t, const std::vector<unsigned>& channels, const std::vector<unsigned>& weights,
                   const std::vector<unsigned>& caps, size_t windows) {
  unsigned job_cap = 0;
  full_reset(t);
  unsigned weight_sum = 0;
  for (unsigned w : weights) weight_sum += w;
  std::printf("phase: dispatch shares per 256-block window, %zu channels, coders the bottleneck\n", channels.size());
  Knobs& knobs = t.bench.knobs();
  knobs = Knobs();
  knobs.fe_rate = 1024;
  knobs.fill_cycles = 8;
  knobs.coder_div = 1;
  knobs.coder_base = 8;
  knobs.write_cycles = 8;
  knobs.backpressure = 0.02;
  knobs.zero_plane_chance = 0.02;
  knobs.plane_work_low = 40;
  knobs.plane_work_high = 160;
  // a cap of a fifth of a mean block's work (8.5 planes of 100 on average), so no job is larger
  job_cap = (knobs.plane_work_low + knobs.plane_work_high) / 2 * 17 / 2 / 5;
  setup_fair_channels(t, channels, weights, caps, job_cap, 128, 128, 2);
  for (unsigned c : channels) t.seq.enable(c, true);

  const size_t warm_blocks = 200;
  auto first_jobs = [&] {
    size_t count = 0;
    for (const DispatchRecord& record : t.bench.dispatches()) count += record.first_job;
    return count;
  };
  uint64_t measure_start = 0;
  keep_backlogged(t, channels, 128, 128, weights, caps, job_cap,
                  [&] {
                    if (!measure_start && first_jobs() >= warm_blocks) {
                      measure_start = t.sim.cycle();
                      t.bench.clear_idle();
                    }
                    return first_jobs() >= warm_blocks + windows + 256;
                  },
                  8000000, "dispatch windows");

  const auto& log = t.bench.dispatches();
  // with the coders the bottleneck, a coder takes its next job while it still holds one
  size_t behind = 0;
  for (const DispatchRecord& record : log) behind += record.behind;
  std::printf("FAIRNESS dispatch: %zu of %zu jobs went to a coder that still held a job\n", behind, log.size());
  t.sim.check(behind > 0, "no job was sent to a coder holding one, so the coders' second job is never used");

  std::vector<size_t> starts;
  for (size_t i = 0; i < log.size(); ++i)
    if (log[i].first_job) starts.push_back(i);
  if (starts.size() >= warm_blocks + windows + 256) {
    std::array<double, kChannels> worst{};
    std::array<uint64_t, kChannels> whole{};
    uint64_t whole_total = 0;
    unsigned failing_windows = 0;
    double worst_all = 0;
    size_t worst_window = 0;
    std::vector<double> window_worst;
    for (size_t w = warm_blocks; w < warm_blocks + windows; ++w) {
      std::array<uint64_t, kChannels> work{};
      uint64_t total = 0;
      for (size_t i = starts[w]; i < starts[w + 256]; ++i) {
        work[log[i].channel] += log[i].work;
        total += log[i].work;
      }
      bool bad = false;
      window_worst.push_back(0);
      for (size_t i = 0; i < channels.size(); ++i) {
        const unsigned c = channels[i];
        const Share share{double(weights[i]) / weight_sum, double(work[c]) / double(total)};
        window_worst.back() = std::max(window_worst.back(), deviation(share));
        worst[c] = std::max(worst[c], deviation(share));
        bad |= deviation(share) > 0.05;
        if (deviation(share) > worst_all) {
          worst_all = deviation(share);
          worst_window = w - warm_blocks;
        }
      }
      failing_windows += bad;
    }
    for (size_t i = starts[warm_blocks]; i < starts[warm_blocks + windows + 256 - 1]; ++i) {
      whole[log[i].channel] += log[i].work;
      whole_total += log[i].work;
    }
    for (size_t i = 0; i < channels.size(); ++i) {
      const unsigned c = channels[i];
      std::printf("FAIRNESS dispatch channel %u weight %u: share %.4f of work, expected %.4f, worst 256-block window "
                  "off %.2f%%\n",
                  c, weights[i], double(whole[c]) / double(whole_total), double(weights[i]) / weight_sum,
                  100 * worst[c]);
    }
    // lag of each channel's work behind its weight share of all work, over the measured span
    std::array<double, kChannels> lag_low{}, lag_high{};
    std::array<uint64_t, kChannels> service{};
    uint64_t served = 0;
    for (size_t i = starts[warm_blocks]; i < starts[warm_blocks + windows + 256 - 1]; ++i) {
      service[log[i].channel] += log[i].work;
      served += log[i].work;
      for (size_t w = 0; w < channels.size(); ++w) {
        const unsigned c = channels[w];
        const double lag = double(service[c]) - double(served) * weights[w] / weight_sum;
        lag_low[c] = std::min(lag_low[c], lag);
        lag_high[c] = std::max(lag_high[c], lag);
      }
    }
    // longest run of consecutive jobs to one channel
    std::array<unsigned, kChannels> longest{};
    unsigned run = 0;
    for (size_t i = starts[warm_blocks]; i < starts[warm_blocks + windows + 256 - 1]; ++i) {
      run = (i > 0 && log[i].channel == log[i - 1].channel) ? run + 1 : 1;
      longest[log[i].channel] = std::max(longest[log[i].channel], run);
    }
    for (unsigned c : channels)
      std::printf("FAIRNESS dispatch channel %u: longest run of consecutive jobs %u\n", c, longest[c]);
    const auto wait = t.bench.longest_wait();
    const auto wait_jobs = t.bench.longest_wait_jobs();
    for (unsigned c : channels)
      std::printf("FAIRNESS dispatch channel %u: longest wait with a job ready %" PRIu64 " cycles, %" PRIu64
                  " jobs to other channels meanwhile\n",
                  c, wait[c], wait_jobs[c]);
    const auto idle = t.bench.idle_cycles();
    for (unsigned c : channels)
      std::printf("FAIRNESS dispatch channel %u: service minus weight share ranged %.0f to %.0f work units; no job "
                  "ready in %.1f%% of cycles\n",
                  c, lag_low[c], lag_high[c], 100.0 * double(idle[c]) / double(t.sim.cycle() - measure_start));
    // how the worst deviation grows with the number of windows measured
    double running = 0;
    for (size_t w = 0; w < window_worst.size(); ++w) {
      running = std::max(running, window_worst[w]);
      if (((w + 1) & w) == 0 || w + 1 == window_worst.size())
        std::printf("FAIRNESS dispatch: worst deviation over the first %zu windows %.2f%%\n", w + 1, 100 * running);
    }
    std::printf("FAIRNESS dispatch: %zu windows of 256 blocks, %u with a channel beyond 5%%, worst %.2f%% in window "
                "%zu, job cap %u\n",
                windows, failing_windows, 100 * worst_all, worst_window, job_cap);
    t.sim.check(failing_windows == 0, "%u of %zu windows of 256 blocks have a channel beyond 5%% of its share",
                failing_windows, windows);
  }
  stop_supply(t);
  drain(t, 4000000, "dispatch phase drains");
}

// A channel that starts after the others have run for a long time
void fair_late_start(Context& t, bool dispatch) {
  full_reset(t);
  std::printf("phase: late-starting channel, %s shares\n", dispatch ? "dispatch" : "admission");
  Knobs& knobs = t.bench.knobs();
  knobs = Knobs();
  knobs.backpressure = 0.02;
  unsigned job_cap = 0;
  if (dispatch) {
    knobs.fe_rate = 1024;
    knobs.fill_cycles = 8;
    knobs.coder_div = 1;
    knobs.coder_base = 8;
    knobs.write_cycles = 8;
    knobs.zero_plane_chance = 0.02;
    knobs.plane_work_low = 40;
    knobs.plane_work_high = 160;
    job_cap = 200;
  } else {
    knobs.fe_rate = 8;
    knobs.coder_div = 64;
    knobs.coder_base = 4;
    knobs.fill_cycles = 4;
  }
  const unsigned tile = dispatch ? 128 : 64;
  const std::vector<unsigned> early = {0, 1};
  const std::vector<unsigned> early_weights = {2, 2};
  const std::vector<unsigned> early_caps = {2, 2};
  setup_fair_channels(t, early, early_weights, early_caps, job_cap, tile, tile, 2);
  // the late channel is configured but left disabled
  setup_fair_channels(t, {2}, {4}, {4}, job_cap, tile, tile, 2);
  for (unsigned c : early) t.seq.enable(c, true);
  keep_backlogged(t, early, tile, tile, early_weights, early_caps, job_cap, [] { return false; }, 300000, nullptr);

  const size_t admit_mark = t.bench.admissions().size();
  const size_t dispatch_mark = t.bench.dispatches().size();
  t.seq.enable(2, true);
  const std::vector<unsigned> all = {0, 1, 2};
  const std::vector<unsigned> weights = {2, 2, 4};
  const std::vector<unsigned> caps = {2, 2, 4};
  const size_t window = dispatch ? 256 : 400;
  auto late_events = [&]() -> std::vector<std::pair<unsigned, uint64_t>> {
    std::vector<std::pair<unsigned, uint64_t>> events;
    bool begun = false;
    if (dispatch) {
      const auto& log = t.bench.dispatches();
      for (size_t i = dispatch_mark; i < log.size(); ++i) {
        begun |= log[i].channel == 2;
        if (begun) events.push_back({log[i].channel, log[i].first_job ? 1u : 0u});
      }
    } else {
      const auto& log = t.bench.admissions();
      for (size_t i = admit_mark; i < log.size(); ++i) {
        begun |= log[i].channel == 2;
        if (begun) events.push_back({log[i].channel, 1});
      }
    }
    return events;
  };
  auto counted = [&] {
    size_t n = 0;
    for (const auto& event : late_events()) n += event.second;
    return n;
  };
  size_t last_check = 0;
  keep_backlogged(t, all, tile, tile, weights, caps, job_cap,
                  [&] {
                    if (t.sim.cycle() - last_check < 500) return false;
                    last_check = t.sim.cycle();
                    return counted() >= window + 1;
                  },
                  3000000, "late-start window");

  // shares over the first window after the late channel's first service
  std::array<uint64_t, kChannels> amount{};
  uint64_t total = 0;
  size_t units = 0;
  if (dispatch) {
    const auto& log = t.bench.dispatches();
    bool begun = false;
    for (size_t i = dispatch_mark; i < log.size(); ++i) {
      begun |= log[i].channel == 2;
      if (!begun) continue;
      if (log[i].first_job && ++units > window) break;
      amount[log[i].channel] += log[i].work;
      total += log[i].work;
    }
  } else {
    const auto& log = t.bench.admissions();
    bool begun = false;
    for (size_t i = admit_mark; i < log.size(); ++i) {
      begun |= log[i].channel == 2;
      if (!begun) continue;
      if (++units > window) break;
      amount[log[i].channel] += log[i].samples;
      total += log[i].samples;
    }
  }
  if (total > 0) {
    for (size_t i = 0; i < all.size(); ++i) {
      const unsigned c = all[i];
      const Share share{weights[i] / 8.0, double(amount[c]) / double(total)};
      std::printf("FAIRNESS late start %s channel %u weight %u: share %.4f, expected %.4f, off %.2f%%\n",
                  dispatch ? "dispatch" : "admission", c, weights[i], share.seen, share.expected,
                  100 * deviation(share));
      t.sim.check(deviation(share) <= 0.05,
                  "late start (%s): channel %u share %.4f over the first %zu %s, expected %.4f within 5%%",
                  dispatch ? "dispatch" : "admission", c, share.seen, window, dispatch ? "blocks" : "tiles",
                  share.expected);
    }
  } else {
    t.sim.error("late start (%s): the late channel was never served", dispatch ? "dispatch" : "admission");
  }
  stop_supply(t);
  drain(t, 3000000, "late-start phase drains");
}

// Reset, the first frames and dispatches, a reset in mid-traffic and a register write in the first cycle after it
void short_case(Context& t) {
  full_reset(t);
  std::printf("phase: short case, first frames and dispatches, then a reset in mid-traffic\n");
  Knobs& knobs = t.bench.knobs();
  knobs = Knobs();
  knobs.fe_rate = 64;
  knobs.fill_cycles = 8;
  knobs.coder_base = 8;
  knobs.write_cycles = 8;
  knobs.out_delay = 8;
  const std::vector<unsigned> channels = {0, 3};
  const std::vector<unsigned> weights = {1, 4};
  const std::vector<unsigned> caps = {1, 2};
  setup_fair_channels(t, channels, weights, caps, 300, 64, 64, 1);
  for (unsigned c : channels) t.seq.enable(c, true);
  t.seq.run([&] { return t.bench.dispatches().size() >= 12; }, 20000, "first dispatches");
  t.sim.check(t.bench.dispatches().size() >= 12, "only %zu jobs dispatched before the reset",
              t.bench.dispatches().size());

  // reset with jobs in the coders, then a write presented in the first cycle after it
  std::printf("phase: reset in mid-traffic at cycle %" PRIu64 " after %zu dispatches\n", t.sim.cycle(),
              t.bench.dispatches().size());
  full_reset(t);
  const Rings rings = rings_for(0, 0x100000, 0x100000);
  const auto first = t.bus.post_write(channel_address(0, FJ_COEF_RING_BASE), rings.coef_base, 0xf, t.sim.cycle(), true);
  const fj::AxilResult written = t.bus.wait(t.sim, first);
  t.sim.check(written.ok && written.resp == 0, "write in the first cycle after reset: response %u", written.resp);
  const fj::AxilResult read = t.bus.read(t.sim, channel_address(0, FJ_COEF_RING_BASE));
  t.sim.check(read.ok && read.data == rings.coef_base,
              "COEF_RING_BASE written in the first cycle after reset reads 0x%08x, expected 0x%08x", read.data,
              rings.coef_base);

  // a frame runs to completion on the state left by the reset
  const unsigned finished = t.bench.frames_finished();
  t.seq.setup_channel(0, rings, 0x20000000u);
  t.seq.queue(0, small_frame(64, 64, 64, 64), t.rng);
  t.seq.enable(0, true);
  drain(t, 20000, "frame after the reset completes");
  t.sim.check(t.bench.frames_finished() == finished + 1, "%u frames finished after the reset, expected 1",
              t.bench.frames_finished() - finished);
}

bool plusarg_flag_set(fj::Sim<Top>& sim, const char* name) { return fj::plusarg_flag(sim.context(), name); }

}  // namespace

int main(int argc, char** argv) {
  fj::Sim<Top> sim("sched_unit", argc, argv, 20000000);
  Top& top = sim.top();
  fj::AxilDriver bus(FJ_AXIL_PORTS(top), sim.checker(), sim.rng().fork(1));
  bus.config().max_request_delay = 1;
  bus.config().max_ready_delay = 1;
  Bench bench(top, sim.checker(), sim.rng().fork(2));
  sim.add(bench);
  sim.add(bus);
  Sequencer seq(sim, bus, bench);
  Context t{sim, bus, bench, seq, sim.rng().fork(3)};

  bench.set_trace(plusarg_flag_set(sim, "trace"));
  std::string mode = "unit";
  sim.plusarg("mode", mode);
  uint64_t short_run = 0;
  sim.plusarg("short", short_run);
  if (short_run) {
    short_case(t);
  } else if (mode == "fairness") {
    fair_admission(t);
    // 256 windows show the worst deviation of 700 within 0.3 points; the pair needs 300 to reach its worst
    fair_dispatch(t, {0, 1, 2, 3, 4, 5, 6, 7}, {1, 1, 2, 2, 4, 4, 8, 8}, {0, 0, 0, 0, 1, 1, 3, 3}, 256);
    fair_dispatch(t, {2, 5}, {1, 8}, {0, 8}, 300);
    fair_late_start(t, false);
    fair_late_start(t, true);
  } else {
    test_config(t);
    random_phase(t, 8, true, 0);
    test_exact_coded_ring(t);
    test_coded_release(t, 0);
    test_coded_release(t, 4);
    test_frame_overlap(t);
    test_reset(t);
    random_phase(t, 10, false, 0);
    std::printf("tags: at most %u in use; %" PRIu64 " jobs without bytes, %" PRIu64
                " jobs sent behind one, %" PRIu64 " slots granted again before the last done of their block, %"
                PRIu64 " jobs sent before an earlier job of their block was done\n",
                bench.max_tags_held(), bench.zero_byte_jobs(), bench.behind_zero_byte(), bench.regrant_before_done(),
                bench.jobs_overlapped());
    sim.check(bench.behind_zero_byte() > 0, "no job was sent to a coder whose job had no bytes");
    sim.check(bench.regrant_before_done() > 0, "no slot was granted again before its block's last done");
    sim.check(bench.jobs_overlapped() > 0, "no job was sent before an earlier job of its block was done");
  }
  std::printf("slots: at most %" PRIu64 " held beyond the reserved ones\n", bench.max_common_seen());
  std::printf("placement: %" PRIu64 " reservations not at the head or at the base after a wrap\n", bench.misplaced());
  sim.check(bench.misplaced() == 0, "%" PRIu64 " reservations in all were placed against the ring rule",
            bench.misplaced());
  for (unsigned kind = 0; kind < 2; ++kind)
    std::printf("placement: %s ring, %" PRIu64 " at the head and %" PRIu64 " wrapped to the base with others live, %"
                PRIu64 " at the base of an empty ring whose head was elsewhere\n",
                kind ? "coded" : "coefficient", bench.at_head_live(kind), bench.wrapped_live(kind),
                bench.empty_rebase(kind));
  std::printf("plane_addr: %u tiles carried the plane base, %u the tile's first sample\n", bench.plane_addr_is_base(),
              bench.plane_addr_is_origin());
  return sim.finish();
}
