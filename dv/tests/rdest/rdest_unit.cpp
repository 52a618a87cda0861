// fj_rdest against the pass-decision model: every block_ready field and the adapted thresholds
#include <algorithm>
#include <array>
#include <cinttypes>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "Vfj_rdest_tb.h"
#include "fj_model_rdest.h"
#include "fj_model_rate.h"
#include "sim.h"
#include "verilated.h"

namespace {

using Top = Vfj_rdest_tb;
using fj::Rng;
using fj::Tick;
namespace model = fj::model;

constexpr unsigned kChannels = 8;
constexpr unsigned kContexts = 2;
constexpr unsigned kPorts = 2;
constexpr unsigned kSlots = 24;
constexpr unsigned kContextWords = 35;
constexpr unsigned kContextSpace = 64;
constexpr unsigned kReadLatency = 3;
constexpr unsigned kLayers = 4;
constexpr unsigned kMaxJobs = 16;
constexpr unsigned kCoefBits = 17;
constexpr unsigned kWordBits = 2 * kCoefBits;
constexpr uint64_t kThresholdSettle = 16;
constexpr uint64_t kReleaseGap = 16;

enum Status : unsigned { kOk = 0, kConfig = 1, kBudget = 2, kAxi = 3, kRing = 4 };
const char* status_name(unsigned status) {
  static const char* names[] = {"OK", "CONFIG", "BUDGET", "AXI", "RING"};
  return status < 5 ? names[status] : "?";
}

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

template <std::size_t N>
void clear_wide(VlWide<N>& signal) {
  for (std::size_t i = 0; i < N; ++i) signal[i] = 0;
}

// Stimulus knobs of one phase
struct Knobs {
  unsigned channel_mask = 0xff;
  unsigned frames_per_channel = 6;
  double frame_start = 0.2;    // per cycle, per channel with a free context
  double block_start = 0.7;    // fill_start per cycle and port when allowed
  double word = 0.9;           // slot word per cycle on a busy port
  double ready = 0.7;          // block_ready_ready
  double context_ready = 0.7;  // ctx_req_ready
  unsigned feedback_delay = 200;
  unsigned release_delay = 150;
  double hold_for_feedback = 0.3;
  double irreversible = 0.6;
  double config_frame = 0.08;
  double load = 0.2;
  double tie = 0.3;  // an irreversible frame loads the weighted slope of its first block's top plane
  double gap = 0.2;  // an irreversible frame loads a threshold below a low plane of its first block
  unsigned blocks_per_frame = 5;
  int size_mode = 0;  // 0 mixed, 1 only 1x1, 2 serial blocks for the latency figure
  bool serial = false;
  bool tiny_only = false;
  bool frame_order = false;  // a frame's first block waits until the previous frame's blocks are decided
  bool load_race = false;    // frames of three: load -32768, load 32767 in one 64x64 block, then small blocks
};

struct Frame;

struct Block {
  Frame* frame = nullptr;
  unsigned channel = 0;
  unsigned context = 0;
  unsigned tile = 0;
  unsigned index = 0;
  bool tile_last = false;
  unsigned slot = 0;
  unsigned component = 0;
  uint32_t record_addr = 0;
  model::RdestBlock shape;
  std::vector<uint64_t> words;  // send order, upper row in bits 16:0
  const char* mode = "";

  unsigned port = 0;
  uint64_t start_cycle = 0;
  uint64_t last_word_cycle = 0;
  uint64_t present_cycle = 0;
  size_t sent = 0;
  bool started = false;
  bool filled = false;
  bool presented = false;
  bool taken = false;
  std::array<uint64_t, 8> seen{};  // fields first presented, for the stability check
};

struct Frame {
  unsigned channel = 0;
  unsigned context = 0;
  uint32_t sequence = 0;
  std::array<uint32_t, kContextWords> words{};
  model::RdestFrame cfg;
  unsigned status = kOk;
  uint32_t coded_bytes = 0;
  uint32_t final_bytes = 0;
  std::vector<std::unique_ptr<Block>> blocks;
  size_t next_block = 0;
  size_t taken = 0;
  bool hold_for_feedback = false;
  bool load_window = false;
  bool load_applied = false;
  uint64_t start_cycle = 0;
  uint64_t done_cycle = 0;
  uint64_t feedback_delay = 0;
  uint64_t release_delay = 0;
  bool feedback_sent = false;
  uint64_t feedback_cycle = 0;
};

// Settings of an irreversible frame
struct IrreversibleSetting {
  unsigned levels = 0;
  unsigned depth = 8;
  unsigned mct = 0;
  unsigned format = 0;
  unsigned guard = 2;
  std::array<uint16_t, 16> qstep{};
};

struct Stats {
  uint64_t blocks = 0;
  uint64_t irreversible_blocks = 0;
  uint64_t partial_cuts = 0;      // irreversible, 0 < last layer < N
  uint64_t layer_splits = 0;      // irreversible, layers with different counts
  std::array<uint64_t, 6> irreversible_levels{};  // irreversible blocks by level count
  std::array<uint64_t, 6> weighted_cuts{};        // of them, partial cuts
  int64_t weight_min = 0;
  uint64_t ties = 0;  // frames whose loaded threshold meets a weighted slope
  uint64_t gap_loads = 0;     // frames whose loaded threshold sits below a notch of the first block
  uint64_t gaps_lowest = 0;   // layers taken past a plane with d[p] < 1
  uint64_t gaps_low = 0;      // layers taken past a plane of low slope with d[p] >= 1
  int64_t weight_max = 0;
  uint64_t zero_planes_unchecked = 0;
  std::array<uint64_t, 17> planes{};
  std::array<uint64_t, 4> bands{};
  std::array<uint64_t, kMaxJobs + 1> job_counts{};
  std::set<unsigned> widths, heights;
  std::map<std::string, uint64_t> modes;
  std::array<uint64_t, 5> feedback{};
  uint64_t loads = 0;
  uint64_t load_without_flag = 0;
  uint64_t loads_out_of_order = 0;
  uint64_t early_feedback = 0;    // frame s - 1's feedback before frame s's first block
  uint64_t threshold_changes = 0;
  uint64_t threshold_checks = 0;
  uint64_t saturations = 0;
  uint64_t context_reads = 0;
  uint64_t resets = 0;
  uint64_t first_cycle_starts = 0;
  uint64_t latency_min = ~0ull;
  uint64_t latency_max = 0;
  uint64_t latency_sum = 0;
  uint64_t latency_count = 0;
  uint64_t threshold_latency_max = 0;
};

class Bench : public fj::Agent {
 public:
  explicit Bench(fj::Sim<Top>& sim) : sim_(sim), top_(sim.top()), checker_(sim.checker()), rng_(sim.rng().fork(7)) {
    uint64_t trace = 0;
    if (sim.plusarg("trace_channel", trace)) trace_ = static_cast<int>(trace);
    make_settings();
    clear();
  }

  Knobs knobs;
  Stats stats;

  void plan(const Knobs& next) {
    knobs = next;
    for (unsigned c = 0; c < kChannels; ++c) channels_[c].frames_left = (knobs.channel_mask >> c & 1u) ? knobs.frames_per_channel : 0;
  }

  bool idle() const {
    for (const Channel& channel : channels_)
      if (channel.frames_left || !channel.frames.empty()) return false;
    return true;
  }

  void reset() override { clear(); }

  void drive(const Tick& tick) override {
    now_ = tick.cycle;
    in_reset_ = tick.in_reset;
    clear_inputs();
    if (tick.in_reset) {
      after_reset_ = true;
      return;
    }
    const bool first_cycle = after_reset_;
    after_reset_ = false;

    start_frames(first_cycle);
    release_contexts();
    drive_fill(first_cycle);
    drive_context();
    top_.block_ready_ready = rng_.chance(knobs.ready);
    drive_feedback();
  }

  void commit(const Tick& tick) override {
    if (tick.in_reset) {
      if (tick.reset_cycles >= 2) {
        checker_.check(!top_.block_ready_valid, "block_ready valid in reset");
        checker_.check(!top_.ctx_req_valid, "ctx_rd request in reset");
      }
      return;
    }
    commit_context();
    commit_block_ready();
    check_thresholds();
  }

  void report(FILE* out) const override {
    std::fprintf(out, "blocks=%" PRIu64 " irreversible=%" PRIu64 " partial_cuts=%" PRIu64 " layer_splits=%" PRIu64
                      " zero_planes_unchecked=%" PRIu64 "\n",
                 stats.blocks, stats.irreversible_blocks, stats.partial_cuts, stats.layer_splits,
                 stats.zero_planes_unchecked);
    std::fprintf(out, "irreversible blocks (partial cuts) by level count:");
    for (unsigned n = 0; n < 6; ++n)
      std::fprintf(out, " %u:%" PRIu64 "(%" PRIu64 ")", n, stats.irreversible_levels[n], stats.weighted_cuts[n]);
    std::fprintf(out, "\nsubband weights from %" PRId64 " to %" PRId64 ", %" PRIu64 " frames with a tie\n",
                 stats.weight_min, stats.weight_max, stats.ties);
    std::fprintf(out,
                 "layers taken past a d<1 plane %" PRIu64 ", past a low-slope plane %" PRIu64 ", %" PRIu64
                 " frames loading a threshold below a notch\n",
                 stats.gaps_lowest, stats.gaps_low, stats.gap_loads);
    std::fprintf(out, "planes:");
    for (unsigned n = 0; n <= 16; ++n) std::fprintf(out, " %u:%" PRIu64, n, stats.planes[n]);
    std::fprintf(out, "\nbands: LL %" PRIu64 " HL %" PRIu64 " LH %" PRIu64 " HH %" PRIu64 "\n", stats.bands[0],
                 stats.bands[1], stats.bands[2], stats.bands[3]);
    std::fprintf(out, "jobs:");
    for (unsigned n = 1; n <= kMaxJobs; ++n) std::fprintf(out, " %u:%" PRIu64, n, stats.job_counts[n]);
    std::fprintf(out, "\nwidths covered %zu of 64, heights covered %zu of 64\n", stats.widths.size(),
                 stats.heights.size());
    std::fprintf(out, "modes:");
    for (const auto& mode : stats.modes) std::fprintf(out, " %s:%" PRIu64, mode.first.c_str(), mode.second);
    std::fprintf(out, "\nfeedback: OK %" PRIu64 " CONFIG %" PRIu64 " BUDGET %" PRIu64 " AXI %" PRIu64 " RING %" PRIu64
                      "\n",
                 stats.feedback[0], stats.feedback[1], stats.feedback[2], stats.feedback[3], stats.feedback[4]);
    std::fprintf(out,
                 "loads=%" PRIu64 " loads_out_of_order=%" PRIu64 " load_bit_without_apply=%" PRIu64 " early_feedback=%" PRIu64
                 " threshold_changes=%" PRIu64 " saturations=%" PRIu64 " threshold_checks=%" PRIu64
                 " threshold_latency_max=%" PRIu64 "\n",
                 stats.loads, stats.loads_out_of_order, stats.load_without_flag, stats.early_feedback, stats.threshold_changes, stats.saturations,
                 stats.threshold_checks, stats.threshold_latency_max);
    std::fprintf(out, "context_reads=%" PRIu64 " resets=%" PRIu64 " first_cycle_starts=%" PRIu64 "\n",
                 stats.context_reads, stats.resets, stats.first_cycle_starts);
  }

  // Every level count must have met the weights with a partial cut
  void check_level_counts() {
    for (unsigned n = 0; n < 6; ++n)
      checker_.check(stats.weighted_cuts[n] > 0, "no irreversible block at %u levels was cut inside its planes", n);
  }

  // Layers must have been taken past both kinds of low plane
  void check_gap_counts() {
    checker_.check(stats.gaps_lowest > 0, "no layer was taken past a plane with d[p] < 1");
    checker_.check(stats.gaps_low > 0, "no layer was taken past a low-slope plane with d[p] >= 1");
  }

  // Latency from a block's last word to its block_ready, over the blocks measured
  void latency_reset() {
    stats.latency_min = ~0ull;
    stats.latency_max = 0;
    stats.latency_sum = 0;
    stats.latency_count = 0;
  }
  bool measure_latency = false;
  uint64_t taken_count = 0;
  uint64_t last_taken_cycle = 0;

 private:
  struct Channel {
    std::deque<std::unique_ptr<Frame>> frames;
    uint32_t next_sequence = 0;
    unsigned frames_left = 0;
    std::array<bool, kContexts> context_busy{};
    int64_t last_feedback = -1;  // sequence of the last feedback sent
    std::set<int> allowed;       // threshold values the output may show now
    uint64_t settle = 0;
    uint64_t changed = 0;
    std::string last_event;
    int64_t last_load = -1;
    bool display_open = false;
  };

  struct Pending {
    uint64_t due;
    uint32_t data;
  };

  // Setup

  // Step words mostly in the usual range of exponents, with the ends of both fields
  IrreversibleSetting random_setting() {
    IrreversibleSetting setting;
    setting.levels = static_cast<unsigned>(rng_.range(0, 5));
    setting.depth = static_cast<unsigned>(rng_.range(8, 12));
    setting.format = rng_.chance(0.5) ? 1 : 0;
    setting.mct = setting.format == 1 && rng_.chance(0.7) ? 2 : 0;
    setting.guard = static_cast<unsigned>(rng_.range(1, 3));
    for (auto& step : setting.qstep) {
      unsigned exponent;
      switch (rng_.below(8)) {
        case 0: exponent = static_cast<unsigned>(rng_.range(0, 9)); break;
        case 1: exponent = static_cast<unsigned>(rng_.range(23, 31)); break;
        default: exponent = static_cast<unsigned>(rng_.range(10, 22)); break;
      }
      unsigned mantissa;
      switch (rng_.below(8)) {
        case 0: mantissa = 0; break;
        case 1: mantissa = 2047; break;
        default: mantissa = static_cast<unsigned>(rng_.below(2048)); break;
      }
      step = static_cast<uint16_t>(exponent << 11 | mantissa);
    }
    return setting;
  }

  void make_settings() {
    for (IrreversibleSetting& setting : settings_) setting = random_setting();
  }

  void clear() {
    for (Channel& channel : channels_) channel = Channel();
    for (Channel& channel : channels_) channel.allowed = {0};
    for (auto& port : ports_) port.clear();
    slot_owner_.fill(nullptr);
    pipe_.clear();
    thresholds_.reset();
    for (unsigned c = 0; c < kChannels; ++c)
      for (unsigned x = 0; x < kContexts; ++x)
        for (unsigned w = 0; w < kContextSpace; ++w) memory_[c][x][w] = static_cast<uint32_t>(rng_.next());
    previous_valid_ = false;
  }

  void clear_inputs() {
    top_.fill_start_valid = 0;
    top_.fill_start_channel = 0;
    top_.fill_start_context = 0;
    top_.fill_start_tile_index = 0;
    top_.fill_start_block_index = 0;
    top_.fill_start_tile_last_block = 0;
    top_.fill_start_slot = 0;
    top_.fill_start_component = 0;
    top_.fill_start_resolution = 0;
    top_.fill_start_band = 0;
    top_.fill_start_width = 0;
    top_.fill_start_height = 0;
    top_.fill_start_record_addr = 0;
    top_.fill_valid = 0;
    clear_wide(top_.fill_coef);
    top_.fill_block_last = 0;
    top_.fill_num_planes = 0;
    top_.ctx_req_ready = 0;
    top_.ctx_rsp_valid = 0;
    top_.ctx_rsp_data = 0;
    top_.block_ready_ready = 0;
    top_.feedback_valid = 0;
    top_.feedback_channel = 0;
    top_.feedback_sequence_number = 0;
    top_.feedback_coded_bytes = 0;
    top_.feedback_final_bytes = 0;
    top_.feedback_status = 0;
  }

  // Frames

  void start_frames(bool first_cycle) {
    for (unsigned c = 0; c < kChannels; ++c) {
      Channel& channel = channels_[c];
      if (!channel.frames_left) continue;
      int free_context = -1;
      for (unsigned x = 0; x < kContexts; ++x)
        if (!channel.context_busy[x]) {
          free_context = static_cast<int>(x);
          break;
        }
      if (free_context < 0) continue;
      if (!first_cycle && !rng_.chance(knobs.frame_start)) continue;
      start_frame(c, static_cast<unsigned>(free_context));
    }
  }

  void start_frame(unsigned c, unsigned context) {
    Channel& channel = channels_[c];
    auto frame = std::make_unique<Frame>();
    Frame& f = *frame;
    f.channel = c;
    f.context = context;
    f.sequence = channel.next_sequence++;
    f.start_cycle = now_;
    --channel.frames_left;
    channel.context_busy[context] = true;

    // configuration
    bool irreversible = rng_.chance(knobs.irreversible);
    unsigned levels, depth, mct, format, guard;
    std::array<uint16_t, 16> qstep{};
    if (irreversible) {
      const IrreversibleSetting setting = random_setting();
      levels = setting.levels;
      depth = setting.depth;
      mct = setting.mct;
      format = setting.format;
      guard = setting.guard;
      qstep = setting.qstep;
    } else {
      levels = static_cast<unsigned>(rng_.range(0, 5));
      depth = static_cast<unsigned>(rng_.range(8, 12));
      format = rng_.chance(0.5) ? 1 : 0;
      mct = format == 1 && rng_.chance(0.6) ? 1 : 0;
      guard = static_cast<unsigned>(rng_.range(2, 7));
      for (auto& step : qstep) step = static_cast<uint16_t>(rng_.next());
    }
    const unsigned layers_m1 = static_cast<unsigned>(rng_.below(4));
    f.words[0] = (format & 3u) | depth << 4 | mct << 8 | (irreversible ? 1u : 0u) << 12 | levels << 16 |
                 static_cast<uint32_t>(rng_.below(2)) << 20 | layers_m1 << 24 | static_cast<uint32_t>(rng_.below(5)) << 28;
    for (unsigned w = 1; w <= 6; ++w) f.words[w] = static_cast<uint32_t>(rng_.next());
    f.words[7] = guard;
    uint32_t budget;
    switch (rng_.below(8)) {
      case 0: budget = static_cast<uint32_t>(rng_.range(1, 4096)); break;
      case 1: budget = static_cast<uint32_t>(rng_.range(0xf0000000u, 0xffffffffu)); break;
      default: budget = static_cast<uint32_t>(rng_.range(2000, 0x7fffffff)); break;
    }
    f.words[8] = budget;
    int value;
    switch (rng_.below(6)) {
      case 0: value = static_cast<int>(rng_.range(0, 65535)) - 32768; break;
      case 1: value = rng_.chance(0.5) ? 32767 : -32768; break;
      default: value = static_cast<int>(rng_.range(0, 16000)) - 6000; break;
    }
    // A frame rejected with CONFIG has no block, so its load is left out (the specification leaves it open)
    const bool config = !knobs.load_race && rng_.chance(knobs.config_frame);
    const bool load_bit = !config && rng_.chance(knobs.load);
    const bool applied = load_bit ? rng_.chance(0.8) : rng_.chance(0.5);
    f.words[9] = (static_cast<uint32_t>(value) & 0xffffu) | (load_bit ? 1u << 31 : 0u);
    uint32_t offsets = 0;
    for (unsigned l = 0; l < 4; ++l) {
      const unsigned offset = rng_.chance(0.2) ? 0 : rng_.chance(0.2) ? 255 : static_cast<unsigned>(rng_.below(64));
      offsets |= offset << (8 * l);
    }
    f.words[10] = offsets;
    uint32_t cap;
    switch (rng_.below(7)) {
      case 0: cap = 0; break;
      case 1: cap = static_cast<uint32_t>(rng_.range(1, 8)); break;
      case 2: cap = static_cast<uint32_t>(rng_.range(9, 300)); break;
      case 3: cap = static_cast<uint32_t>(rng_.range(300, 5000)); break;
      case 4: cap = 65535; break;
      case 5: cap = static_cast<uint32_t>(rng_.range(5000, 65535)); break;
      default: cap = static_cast<uint32_t>(rng_.range(1, 2000)); break;
    }
    f.words[11] = cap << 16 | static_cast<uint32_t>(rng_.range(1, 15)) | static_cast<uint32_t>(rng_.below(9)) << 8;
    for (unsigned i = 0; i < 8; ++i) f.words[12 + i] = qstep[2 * i] | static_cast<uint32_t>(qstep[2 * i + 1]) << 16;
    for (unsigned w = 20; w <= 32; ++w) f.words[w] = static_cast<uint32_t>(rng_.next());
    f.words[33] = f.sequence;
    f.words[34] = applied ? 1u : 0u;
    f.cfg = model::rdest_frame_from_context(f.words.data());
    if (load_bit && !applied) ++stats.load_without_flag;

    // The next frame's blocks are decided before the loading frame's only block
    if (knobs.load_race) {
      const IrreversibleSetting& setting = settings_[0];
      f.words[0] = (setting.format & 3u) | setting.depth << 4 | setting.mct << 8 | 1u << 12 | setting.levels << 16;
      f.words[7] = setting.guard;
      for (unsigned i = 0; i < 8; ++i)
        f.words[12 + i] = setting.qstep[2 * i] | static_cast<uint32_t>(setting.qstep[2 * i + 1]) << 16;
      f.words[10] = 0;
      const unsigned step = f.sequence % 3;
      f.words[9] = step == 0 ? 0x80008000u : step == 1 ? 0x80007fffu : 0u;
      f.words[34] = step == 2 ? 0u : 1u;
      f.cfg = model::rdest_frame_from_context(f.words.data());
      irreversible = true;
      levels = setting.levels;
      format = setting.format;
    }

    // status and sizes
    if (config) {
      f.status = kConfig;
    } else {
      const unsigned pick = static_cast<unsigned>(rng_.below(20));
      f.status = pick < 9 ? kOk : pick < 13 ? kRing : pick < 16 ? kAxi : kBudget;
    }
    if (rng_.chance(0.06)) {
      f.coded_bytes = rng_.chance(0.5) ? 1u : 0xffffffffu;
    } else {
      const double scale = std::exp2((static_cast<double>(rng_.below(6001)) - 3000.0) / 1000.0);
      const double coded = std::max(1.0, std::min(4294967295.0, static_cast<double>(budget) * scale));
      f.coded_bytes = static_cast<uint32_t>(coded);
    }
    f.final_bytes = static_cast<uint32_t>(std::min<uint64_t>(f.coded_bytes, budget));
    if (f.status == kBudget || f.status == kAxi) f.final_bytes = 0;

    f.hold_for_feedback = f.sequence > 0 && rng_.chance(knobs.hold_for_feedback);
    f.feedback_delay = rng_.chance(0.2) ? 0 : rng_.below(knobs.feedback_delay + 1);
    f.release_delay = kReleaseGap + rng_.below(knobs.release_delay + 1);

    if (!config) {
      unsigned count = static_cast<unsigned>(rng_.range(1, knobs.blocks_per_frame));
      forced_size_ = 0;
      if (knobs.load_race) {
        const unsigned step = f.sequence % 3;
        count = step == 1 ? 1 : 3;
        forced_size_ = step == 1 ? 64 : static_cast<unsigned>(rng_.range(1, 3));
      }
      const unsigned tile = static_cast<unsigned>(rng_.below(1u << 16));
      unsigned index = static_cast<unsigned>(rng_.below(1u << 16));
      for (unsigned b = 0; b < count; ++b) {
        auto block = make_block(f, levels, format == 0 ? 1 : 3);
        block->tile = tile;
        block->index = index++ & 0xffff;
        block->tile_last = b + 1 == count && rng_.chance(0.5);
        f.blocks.push_back(std::move(block));
      }
    }
    if (f.blocks.empty()) f.done_cycle = now_;

    // The first block's top plane meets the last layer's threshold exactly, or misses it by
    // one, so a weight off by one changes the decision
    bool tied = false;
    if (irreversible && !config && !knobs.load_race && rng_.chance(knobs.tie)) {
      const Block& first = *f.blocks.front();
      const unsigned top = first.shape.num_planes;
      if (top > 0 && first.shape.stats.d[top - 1] > 0) {
        const int64_t slope = model::rdest_plane_slope(first.shape.stats, top - 1) +
                              model::rdest_subband_weight(f.cfg, first.shape.resolution, first.shape.band);
        const int64_t value = slope + (rng_.chance(0.5) ? 1 : 0);
        if (value >= -32768 && value <= 32767) {
          f.words[9] = (static_cast<uint32_t>(value) & 0xffffu) | 1u << 31;
          f.words[34] = 1;
          f.cfg = model::rdest_frame_from_context(f.words.data());
          ++stats.ties;
          tied = true;
        }
      }
    }

    // The first block's notch: the threshold takes the highest weighted slope of a plane
    // below a plane that misses it, so the last layer is taken past the miss
    if (irreversible && !config && !tied && !knobs.load_race && rng_.chance(knobs.gap)) {
      const Block& first = *f.blocks.front();
      const auto& shape = first.shape;
      const int64_t weight = model::rdest_subband_weight(f.cfg, shape.resolution, shape.band);
      int64_t upper_min = INT64_MAX;
      int64_t best = INT64_MIN;
      for (int p = static_cast<int>(shape.num_planes) - 1; p >= 0; --p) {
        const int64_t base = model::rdest_plane_slope(shape.stats, static_cast<unsigned>(p));
        const int64_t slope = base == model::kRdestLowestSlope ? base : base + weight;
        if (slope > upper_min && slope > best) best = slope;
        upper_min = std::min(upper_min, slope);
      }
      if (best > -32768 && best <= 32767) {
        f.words[9] = (static_cast<uint32_t>(best) & 0xffffu) | 1u << 31;
        f.words[34] = 1;
        f.cfg = model::rdest_frame_from_context(f.words.data());
        ++stats.gap_loads;
      }
    }

    // context image, garbage above the frame-context words
    for (unsigned w = 0; w < kContextWords; ++w) memory_[c][context][w] = f.words[w];

    thresholds_.start(c, f.cfg);
    if (trace_ == static_cast<int>(c))
      std::fprintf(stdout, "trace %" PRIu64 " ch%u: start seq %u ctx %u %s load %d value %d flags %u\n", now_, c,
                   f.sequence, context, irreversible ? "9/7" : "5/3", f.cfg.load, f.cfg.load_value, f.words[34]);
    channel.frames.push_back(std::move(frame));
  }

  unsigned draw_size(std::vector<unsigned>& sweep) {
    if (knobs.tiny_only) return 1;
    if (!sweep.empty() && rng_.chance(0.7)) {
      const unsigned size = sweep.back();
      sweep.pop_back();
      return size;
    }
    switch (rng_.below(8)) {
      case 0:
      case 1: return static_cast<unsigned>(rng_.range(1, 4));
      case 2:
      case 3: return static_cast<unsigned>(rng_.range(1, 16));
      case 4: return rng_.chance(0.5) ? 32 : 64;
      case 5: return rng_.chance(0.5) ? 63 : 1;
      default: return static_cast<unsigned>(rng_.range(1, 64));
    }
  }

  uint32_t draw_magnitude(unsigned top_planes) {
    if (top_planes == 0) return 0;
    const unsigned planes = static_cast<unsigned>(rng_.range(1, top_planes));
    const uint32_t top = 1u << (planes - 1);
    return top | static_cast<uint32_t>(rng_.below(top));
  }

  std::unique_ptr<Block> make_block(Frame& f, unsigned levels, unsigned components) {
    auto block = std::make_unique<Block>();
    Block& b = *block;
    b.frame = &f;
    b.channel = f.channel;
    b.context = f.context;
    b.component = static_cast<unsigned>(rng_.below(components));
    b.shape.resolution = static_cast<unsigned>(rng_.range(0, levels));
    b.shape.band = b.shape.resolution == 0 ? 0 : static_cast<unsigned>(rng_.range(1, 3));
    b.record_addr = static_cast<uint32_t>(rng_.next()) & ~511u;
    unsigned width = forced_size_ ? forced_size_ : draw_size(width_sweep_);
    unsigned height = forced_size_ ? forced_size_ : draw_size(height_sweep_);
    if (knobs.size_mode == 2 && rng_.chance(0.3)) width = height = 64;
    b.shape.width = width;
    b.shape.height = height;

    // planes the zero-plane count allows
    const int mb = model::rdest_mb(f.cfg, b.shape.resolution, b.shape.band);
    const unsigned limit = static_cast<unsigned>(std::max(0, std::min(16, mb)));
    unsigned planes = static_cast<unsigned>(rng_.range(0, limit));
    if (rng_.chance(0.15)) planes = limit;

    const unsigned count = width * height;
    std::vector<uint32_t> magnitude(count, 0);
    std::vector<bool> sign(count, false);
    const unsigned kind = planes == 0 ? 0 : static_cast<unsigned>(rng_.range(1, 6));
    switch (kind) {
      case 0: b.mode = "zero"; break;
      case 1:
        b.mode = "dense";
        for (auto& m : magnitude) m = rng_.chance(0.1) ? 0 : draw_magnitude(planes);
        break;
      case 2:
        b.mode = "sparse";
        for (auto& m : magnitude) m = rng_.chance(0.9) ? 0 : draw_magnitude(planes);
        break;
      case 3: b.mode = "single"; break;
      case 4:
        b.mode = "ones";
        for (auto& m : magnitude) m = rng_.chance(0.3) ? 0 : (1u << rng_.range(1, planes)) - 1;
        break;
      case 5:
        b.mode = "flat";
        for (auto& m : magnitude) m = rng_.chance(0.5) ? 0 : 1u << (planes - 1);
        break;
      default: {
        // A notch plane with no new coefficient and a refinement bit set in most of the
        // others, so its d[p] is near zero or below it, above planes of high slope
        b.mode = "notch";
        const unsigned notch = planes >= 3 ? static_cast<unsigned>(rng_.range(1, planes - 2)) : 0;
        const double set_share = rng_.chance(0.5) ? 1.0 : 0.75;
        const unsigned low = notch > 6 ? notch - 6 : 0;
        for (auto& m : magnitude) {
          if (rng_.chance(0.4)) continue;
          m = 1u << (planes - 1);
          if (notch > 0 && rng_.chance(set_share)) m |= 1u << notch;
          if (low > 0) m |= static_cast<uint32_t>(rng_.below(1u << low));
        }
        break;
      }
    }
    if (planes > 0) {
      const size_t at = rng_.below(count);
      magnitude[at] = (1u << (planes - 1)) | (kind == 3 && rng_.chance(0.5) ? 0 : static_cast<uint32_t>(rng_.below(1u << (planes - 1))));
    }
    for (unsigned i = 0; i < count; ++i) sign[i] = magnitude[i] != 0 && rng_.chance(0.5);
    b.shape.num_planes = model::rdest_num_planes(magnitude);
    b.shape.stats = model::rdest_statistics(magnitude);

    // slot words, stripe columns or any order
    auto coefficient = [&](unsigned x, unsigned y) -> uint64_t {
      if (y >= height) return 0;
      const unsigned i = y * width + x;
      return (sign[i] ? 1ull << 16 : 0) | magnitude[i];
    };
    const unsigned pairs = (height + 1) / 2;
    for (unsigned stripe = 0; stripe < (pairs + 1) / 2; ++stripe)
      for (unsigned x = 0; x < width; ++x)
        for (unsigned pair = 0; pair < 2; ++pair) {
          const unsigned row_pair = 2 * stripe + pair;
          if (row_pair >= pairs) continue;
          b.words.push_back(coefficient(x, 2 * row_pair) | coefficient(x, 2 * row_pair + 1) << kCoefBits);
        }
    if (rng_.chance(0.25))
      for (size_t i = b.words.size(); i > 1; --i) std::swap(b.words[i - 1], b.words[rng_.below(i)]);
    return block;
  }

  void release_contexts() {
    for (unsigned c = 0; c < kChannels; ++c) {
      Channel& channel = channels_[c];
      while (!channel.frames.empty()) {
        Frame& f = *channel.frames.front();
        if (!f.feedback_sent || now_ < f.feedback_cycle + f.release_delay) break;
        channel.context_busy[f.context] = false;
        for (unsigned w = 0; w < kContextSpace; ++w) memory_[c][f.context][w] = static_cast<uint32_t>(rng_.next());
        channel.frames.pop_front();
      }
    }
  }

  // Fill ports

  Block* next_block(unsigned c) {
    Channel& channel = channels_[c];
    for (size_t i = 0; i < channel.frames.size(); ++i) {
      Frame& f = *channel.frames[i];
      if (f.next_block >= f.blocks.size()) continue;
      if (f.hold_for_feedback && channel.last_feedback < static_cast<int64_t>(f.sequence) - 1) return nullptr;
      if (knobs.frame_order && f.next_block == 0 && i > 0) {
        const Frame& before = *channel.frames[i - 1];
        if (before.taken != before.blocks.size()) return nullptr;
      }
      return f.blocks[f.next_block].get();
    }
    return nullptr;
  }

  bool any_block_open() const {
    for (const auto& port : ports_)
      if (!port.empty()) return true;
    for (const Block* owner : slot_owner_)
      if (owner) return true;
    return false;
  }

  void drive_fill(bool first_cycle) {
    for (unsigned p = 0; p < kPorts; ++p) {
      // words of the port's oldest block
      if (!ports_[p].empty()) {
        Block& b = *ports_[p].front();
        if (b.start_cycle < now_ && rng_.chance(knobs.word)) {
          const uint64_t word = b.words[b.sent++];
          set_bits(top_.fill_valid, p, 1, 1);
          set_bits(top_.fill_coef, p * kWordBits, kWordBits, word);
          if (b.sent == b.words.size()) {
            set_bits(top_.fill_block_last, p, 1, 1);
            set_bits(top_.fill_num_planes, p * 5, 5, b.shape.num_planes);
            b.filled = true;
            b.last_word_cycle = now_;
            ports_[p].pop_front();
            Frame& f = *b.frame;
            if (f.cfg.load && !f.load_window) {
              f.load_window = true;
              channels_[f.channel].allowed.insert(f.cfg.load_value);
            }
          }
        }
      }

      // next block start
      if (ports_[p].size() >= 2) continue;
      if (knobs.serial && any_block_open()) continue;
      if (!first_cycle && !rng_.chance(knobs.block_start)) continue;
      int slot = -1;
      for (unsigned s = 0, at = static_cast<unsigned>(rng_.below(kSlots)); s < kSlots; ++s)
        if (!slot_owner_[(at + s) % kSlots]) {
          slot = static_cast<int>((at + s) % kSlots);
          break;
        }
      if (slot < 0) continue;
      Block* block = nullptr;
      for (unsigned k = 0, at = static_cast<unsigned>(rng_.below(kChannels)); k < kChannels && !block; ++k)
        block = next_block((at + k) % kChannels);
      if (!block) continue;
      Frame& f = *block->frame;
      if (f.next_block == 0 && f.sequence > 0 && channels_[f.channel].last_feedback == static_cast<int64_t>(f.sequence) - 1)
        ++stats.early_feedback;
      ++f.next_block;
      block->slot = static_cast<unsigned>(slot);
      block->port = p;
      block->started = true;
      block->start_cycle = now_;
      slot_owner_[static_cast<size_t>(slot)] = block;
      ports_[p].push_back(block);
      if (first_cycle) ++stats.first_cycle_starts;

      set_bits(top_.fill_start_valid, p, 1, 1);
      set_bits(top_.fill_start_channel, p * 3, 3, block->channel);
      set_bits(top_.fill_start_context, p, 1, block->context);
      set_bits(top_.fill_start_tile_index, p * 16, 16, block->tile);
      set_bits(top_.fill_start_block_index, p * 16, 16, block->index);
      set_bits(top_.fill_start_tile_last_block, p, 1, block->tile_last);
      set_bits(top_.fill_start_slot, p * 5, 5, block->slot);
      set_bits(top_.fill_start_component, p * 2, 2, block->component);
      set_bits(top_.fill_start_resolution, p * 3, 3, block->shape.resolution);
      set_bits(top_.fill_start_band, p * 2, 2, block->shape.band);
      set_bits(top_.fill_start_width, p * 7, 7, block->shape.width);
      set_bits(top_.fill_start_height, p * 7, 7, block->shape.height);
      set_bits(top_.fill_start_record_addr, p * 32, 32, block->record_addr);
    }
  }

  // Context port

  void drive_context() {
    top_.ctx_req_ready = rng_.chance(knobs.context_ready);
    if (!pipe_.empty() && pipe_.front().due == now_) {
      top_.ctx_rsp_valid = 1;
      top_.ctx_rsp_data = pipe_.front().data;
      pipe_.pop_front();
    }
  }

  void commit_context() {
    if (!top_.ctx_req_valid || !top_.ctx_req_ready) return;
    const unsigned c = top_.ctx_req_channel & 7u;
    const unsigned x = top_.ctx_req_context & 1u;
    const unsigned w = top_.ctx_req_word & 63u;
    pipe_.push_back(Pending{now_ + kReadLatency, memory_[c][x][w]});
    ++stats.context_reads;
  }

  // Feedback

  void drive_feedback() {
    std::vector<unsigned> ready;
    for (unsigned c = 0; c < kChannels; ++c) {
      for (auto& frame : channels_[c].frames) {
        Frame& f = *frame;
        if (f.feedback_sent) continue;
        if (f.taken == f.blocks.size() && now_ >= f.done_cycle + f.feedback_delay) ready.push_back(c);
        break;
      }
    }
    if (ready.empty()) return;
    const unsigned c = ready[rng_.below(ready.size())];
    Channel& channel = channels_[c];
    Frame* f = nullptr;
    for (auto& frame : channel.frames)
      if (!frame->feedback_sent) {
        f = frame.get();
        break;
      }
    top_.feedback_valid = 1;
    top_.feedback_channel = c;
    top_.feedback_sequence_number = f->sequence;
    top_.feedback_coded_bytes = f->coded_bytes;
    top_.feedback_final_bytes = f->final_bytes;
    top_.feedback_status = f->status;
    f->feedback_sent = true;
    f->feedback_cycle = now_;
    channel.last_feedback = f->sequence;
    ++stats.feedback[f->status];
    const int before = thresholds_.value(c);
    channel.last_event = "feedback seq " + std::to_string(f->sequence) + " " + status_name(f->status) + " C " +
                         std::to_string(f->coded_bytes) + " B " + std::to_string(f->cfg.budget) + " from " +
                         std::to_string(before);
    if (trace_ == static_cast<int>(c)) std::fprintf(stdout, "trace %" PRIu64 " ch%u: %s\n", now_, c, channel.last_event.c_str());
    if (thresholds_.feedback(c, f->sequence, f->status, f->coded_bytes)) {
      ++stats.threshold_changes;
      const int64_t raw = before + model::rdest_update(f->coded_bytes, f->cfg.budget);
      if (raw != thresholds_.value(c)) ++stats.saturations;
      threshold_event(c);
    }
  }

  void threshold_event(unsigned c) {
    Channel& channel = channels_[c];
    if (trace_ == static_cast<int>(c))
      std::fprintf(stdout, "trace %" PRIu64 " ch%u: %s -> %d\n", now_, c, channel.last_event.c_str(), thresholds_.value(c));
    channel.allowed.insert(thresholds_.value(c));
    channel.settle = now_ + kThresholdSettle;
    channel.changed = now_;
  }

  bool load_pending(unsigned c) const {
    for (const auto& frame : channels_[c].frames)
      if (frame->load_window && !frame->load_applied) return true;
    return false;
  }

  void check_thresholds() {
    for (unsigned c = 0; c < kChannels; ++c) {
      Channel& channel = channels_[c];
      if (channel.display_open) continue;
      const int seen = static_cast<int16_t>(get_bits(top_.threshold, c * 16, 16));
      if (!channel.allowed.count(seen)) {
        std::string list;
        for (int value : channel.allowed) list += " " + std::to_string(value);
        checker_.error("ch%u threshold %d, expected one of%s (model %d, last event %s)", c, seen, list.c_str(),
                       thresholds_.value(c), channel.last_event.c_str());
        channel.allowed.insert(seen);
      }
      if (seen == thresholds_.value(c) && channel.changed)
        stats.threshold_latency_max = std::max(stats.threshold_latency_max, now_ - channel.changed), channel.changed = 0;
      if (now_ >= channel.settle && !load_pending(c)) {
        ++stats.threshold_checks;
        if (!checker_.check(seen == thresholds_.value(c),
                            "ch%u threshold %d, expected %d %" PRIu64 " cycles after the last update (%s)", c, seen,
                            thresholds_.value(c), kThresholdSettle, channel.last_event.c_str()))
          channel.settle = now_ + 1000000;
        channel.allowed = {thresholds_.value(c)};
      }
    }
  }

  // block_ready

  struct Seen {
    unsigned channel, context, tile, index, slot, band, width, height, num_planes, zero_planes, job_count;
    std::array<unsigned, kLayers> layer_passes;
    std::array<unsigned, kMaxJobs> job_planes;
    std::array<unsigned, kMaxJobs> job_work;
    uint32_t record_addr;
    bool operator==(const Seen& o) const {
      return channel == o.channel && context == o.context && tile == o.tile && index == o.index && slot == o.slot &&
             band == o.band && width == o.width && height == o.height && num_planes == o.num_planes &&
             zero_planes == o.zero_planes && job_count == o.job_count && layer_passes == o.layer_passes &&
             job_planes == o.job_planes && job_work == o.job_work && record_addr == o.record_addr;
    }
  };

  Seen read_block_ready() const {
    Seen s{};
    s.channel = top_.block_ready_channel;
    s.context = top_.block_ready_context;
    s.tile = top_.block_ready_tile_index;
    s.index = top_.block_ready_block_index;
    s.slot = top_.block_ready_slot;
    s.band = top_.block_ready_band;
    s.width = top_.block_ready_width;
    s.height = top_.block_ready_height;
    s.num_planes = top_.block_ready_num_planes;
    s.zero_planes = top_.block_ready_zero_planes;
    s.job_count = top_.block_ready_job_count;
    for (unsigned l = 0; l < kLayers; ++l)
      s.layer_passes[l] = static_cast<unsigned>(get_bits(top_.block_ready_layer_passes, 6 * l, 6));
    for (unsigned j = 0; j < kMaxJobs; ++j) {
      s.job_planes[j] = static_cast<unsigned>(get_bits(top_.block_ready_job_plane_count, 5 * j, 5));
      s.job_work[j] = static_cast<unsigned>(get_bits(top_.block_ready_job_work, 16 * j, 16));
    }
    s.record_addr = top_.block_ready_record_addr;
    return s;
  }

  void commit_block_ready() {
    if (!top_.block_ready_valid) {
      checker_.check(!previous_valid_, "block_ready valid dropped before it was taken (slot %u)", previous_.slot);
      previous_valid_ = false;
      return;
    }
    const Seen seen = read_block_ready();
    if (previous_valid_) {
      checker_.check(seen == previous_, "block_ready fields changed while valid and not taken (slot %u)", seen.slot);
    } else {
      check_block(seen);
    }
    previous_ = seen;
    previous_valid_ = true;
    if (top_.block_ready_ready) {
      previous_valid_ = false;
      Block* b = seen.slot < kSlots ? slot_owner_[seen.slot] : nullptr;
      if (b && b->presented) {
        b->taken = true;
        slot_owner_[seen.slot] = nullptr;
        Frame& f = *b->frame;
        if (++f.taken == f.blocks.size()) f.done_cycle = now_;
        ++taken_count;
        last_taken_cycle = now_;
      }
    }
  }

  void check_block(const Seen& seen) {
    Block* b = seen.slot < kSlots ? slot_owner_[seen.slot] : nullptr;
    if (!b || !b->filled || b->presented) {
      checker_.error("block_ready for slot %u, which holds no filled block waiting for its decision", seen.slot);
      return;
    }
    b->presented = true;
    b->present_cycle = now_;
    Frame& f = *b->frame;
    const uint64_t latency = now_ - b->last_word_cycle;
    if (measure_latency) {
      stats.latency_min = std::min(stats.latency_min, latency);
      stats.latency_max = std::max(stats.latency_max, latency);
      stats.latency_sum += latency;
      ++stats.latency_count;
    }

    // the loading frame's first decided block
    if (f.cfg.load && !f.load_applied) {
      f.load_applied = true;
      // A load decided after a later frame's load leaves CH_THRESHOLD open in the specification
      Channel& channel = channels_[f.channel];
      if (channel.last_load >= 0 && static_cast<int64_t>(f.sequence) < channel.last_load) {
        channel.display_open = true;
        ++stats.loads_out_of_order;
      }
      channel.last_load = std::max<int64_t>(channel.last_load, f.sequence);
      thresholds_.load(f.channel, f.sequence);
      channels_[f.channel].last_event = "load seq " + std::to_string(f.sequence) + " value " + std::to_string(f.cfg.load_value);
      ++stats.loads;
      threshold_event(f.channel);
    }

    int16_t threshold = 0;
    if (!thresholds_.frame_threshold(f.channel, f.sequence, threshold)) {
      checker_.error("test: threshold of ch%u frame %u needs an update not yet sent", f.channel, f.sequence);
      return;
    }

    // The irreversible path adds the subband weight to every slope
    int64_t weight = 0;
    if (f.cfg.irreversible) {
      weight = model::rdest_subband_weight(f.cfg, b->shape.resolution, b->shape.band);
      stats.weight_min = std::min(stats.weight_min, weight);
      stats.weight_max = std::max(stats.weight_max, weight);
    }
    const model::RdestDecision expected = model::rdest_decide(f.cfg, threshold, b->shape, weight);
    if (f.cfg.irreversible) {
      ++stats.irreversible_blocks;
      ++stats.irreversible_levels[f.cfg.levels];
      const unsigned last = expected.layer_planes[f.cfg.layers - 1];
      if (last > 0 && last < b->shape.num_planes) {
        ++stats.partial_cuts;
        ++stats.weighted_cuts[f.cfg.levels];
      }
      if (expected.layer_planes[0] != last) ++stats.layer_splits;
      count_gaps(f.cfg, threshold, b->shape, weight);
    }

    // statistics of the stimulus
    ++stats.blocks;
    ++stats.planes[b->shape.num_planes];
    ++stats.bands[b->shape.band];
    ++stats.job_counts[std::min<unsigned>(expected.job_count, kMaxJobs)];
    stats.widths.insert(b->shape.width);
    stats.heights.insert(b->shape.height);
    ++stats.modes[b->mode];

    const std::string where = "ch" + std::to_string(f.channel) + " seq " + std::to_string(f.sequence) + " slot " +
                              std::to_string(b->slot) + " " + std::to_string(b->shape.width) + "x" +
                              std::to_string(b->shape.height) + " N " + std::to_string(b->shape.num_planes) + " (" +
                              (f.cfg.irreversible ? "9/7, weight " + std::to_string(weight) : std::string("5/3")) +
                              ", threshold " + std::to_string(threshold) + ")";
    unsigned errors = 0;
    auto field = [&](const char* name, uint64_t value, uint64_t want) {
      if (value == want) return;
      ++errors;
      checker_.error("%s: %s %" PRIu64 ", expected %" PRIu64, where.c_str(), name, value, want);
    };
    field("channel", seen.channel, b->channel);
    field("context", seen.context, b->context);
    field("tile_index", seen.tile, b->tile);
    field("block_index", seen.index, b->index);
    field("band", seen.band, b->shape.band);
    field("width", seen.width, b->shape.width);
    field("height", seen.height, b->shape.height);
    field("record_addr", seen.record_addr, b->record_addr);
    field("num_planes", seen.num_planes, expected.num_planes);
    if (expected.zero_planes >= 0 && expected.zero_planes < 32)
      field("zero_planes", seen.zero_planes, static_cast<uint64_t>(expected.zero_planes));
    else
      ++stats.zero_planes_unchecked;
    for (unsigned l = 0; l < kLayers; ++l) {
      const std::string name = "layer_passes[" + std::to_string(l) + "]";
      field(name.c_str(), seen.layer_passes[l], expected.layer_passes[l]);
    }
    field("job_count", seen.job_count, expected.job_count);
    for (unsigned j = 0; j < expected.job_count && j < kMaxJobs; ++j) {
      const std::string planes_name = "job_plane_count[" + std::to_string(j) + "]";
      const std::string work_name = "job_work[" + std::to_string(j) + "]";
      field(planes_name.c_str(), seen.job_planes[j], expected.job_planes[j]);
      field(work_name.c_str(), seen.job_work[j], expected.job_work[j]);
    }
    if (errors) describe(*b, threshold, seen);
  }

  // Layers whose lowest plane at or above the threshold lies below a plane that misses it
  void count_gaps(const model::RdestFrame& cfg, int16_t threshold, const model::RdestBlock& shape, int64_t weight) {
    for (unsigned l = 0; l < cfg.layers && l < kLayers; ++l) {
      const int64_t limit = model::rdest_layer_threshold(cfg, threshold, l);
      bool missed_lowest = false;
      bool missed_low = false;
      bool gap_lowest = false;
      bool gap_low = false;
      for (int p = static_cast<int>(shape.num_planes) - 1; p >= 0; --p) {
        const int64_t base = model::rdest_plane_slope(shape.stats, static_cast<unsigned>(p));
        const int64_t slope = base == model::kRdestLowestSlope ? base : base + weight;
        if (slope >= limit) {
          gap_lowest = gap_lowest || missed_lowest;
          gap_low = gap_low || missed_low;
        } else if (base == model::kRdestLowestSlope) {
          missed_lowest = true;
        } else {
          missed_low = true;
        }
      }
      if (gap_lowest) ++stats.gaps_lowest;
      if (gap_low) ++stats.gaps_low;
    }
  }

  void describe(const Block& b, int16_t threshold, const Seen& seen) {
    if (described_++ >= 6) return;
    const Frame& f = *b.frame;
    std::fprintf(stdout,
                 "  case: ch%u ctx %u seq %u %s layers %u offsets 0x%08x cap %u guard %u depth %u mct %u "
                 "res %u band %u comp %u %ux%u N %u mode %s threshold %d load %d/%d\n",
                 f.channel, f.context, f.sequence, f.cfg.irreversible ? "9/7" : "5/3", f.cfg.layers,
                 f.cfg.layer_offset, f.cfg.job_cap, f.cfg.guard, f.cfg.depth, f.cfg.mct, b.shape.resolution,
                 b.shape.band, b.component, b.shape.width, b.shape.height, b.shape.num_planes, b.mode, threshold,
                 f.cfg.load, f.cfg.load_value);
    std::fprintf(stdout, "  seen: passes %u %u %u %u jobs %u zero %u\n", seen.layer_passes[0], seen.layer_passes[1],
                 seen.layer_passes[2], seen.layer_passes[3], seen.job_count, seen.zero_planes);
    for (int p = static_cast<int>(b.shape.num_planes) - 1; p >= 0; --p) {
      const auto& s = b.shape.stats;
      std::fprintf(stdout, "  plane %2d: sig %u ref %u zero %u d %" PRId64 " bits %" PRIu64 " slope-W %" PRId64 "\n",
                   p, s.n_sig[p], s.n_ref[p], s.n_zero[p], s.d[p], s.bits[p], model::rdest_plane_slope(s, static_cast<unsigned>(p)));
    }
  }

 public:
  // Every block decided and taken, every frame's feedback sent
  bool drained() const {
    for (const Block* owner : slot_owner_)
      if (owner) return false;
    return idle();
  }

  void check_drained() {
    for (unsigned s = 0; s < kSlots; ++s)
      if (slot_owner_[s])
        checker_.error("slot %u: block of ch%u seq %u never got its block_ready", s, slot_owner_[s]->channel,
                       slot_owner_[s]->frame->sequence);
  }

 private:
  fj::Sim<Top>& sim_;
  Top& top_;
  fj::Checker& checker_;
  Rng rng_;
  uint64_t now_ = 0;
  bool in_reset_ = true;
  bool after_reset_ = true;
  std::array<Channel, kChannels> channels_;
  std::array<std::deque<Block*>, kPorts> ports_;
  std::array<Block*, kSlots> slot_owner_{};
  std::deque<Pending> pipe_;
  uint32_t memory_[kChannels][kContexts][kContextSpace];
  model::RdestThresholds thresholds_;
  std::array<IrreversibleSetting, 1> settings_;
  Seen previous_{};
  bool previous_valid_ = false;
  unsigned described_ = 0;
  int trace_ = -1;
  unsigned forced_size_ = 0;

 public:
  // every width and height from 1 to 64 once, then random sizes
  void sweep_sizes() {
    width_sweep_.clear();
    height_sweep_.clear();
    for (unsigned size = 1; size <= 64; ++size) {
      width_sweep_.push_back(size);
      height_sweep_.push_back(65 - size);
    }
  }

 private:
  std::vector<unsigned> width_sweep_;
  std::vector<unsigned> height_sweep_;
};

Knobs random_knobs(Rng& rng) {
  Knobs k;
  k.channel_mask = static_cast<unsigned>(rng.range(1, 255));
  k.frames_per_channel = static_cast<unsigned>(rng.range(4, 10));
  k.frame_start = rng.chance(0.5) ? 1.0 : 0.02 + 0.3 * static_cast<double>(rng.below(100)) / 100.0;
  k.block_start = 0.2 + 0.8 * static_cast<double>(rng.below(101)) / 100.0;
  k.word = rng.chance(0.4) ? 1.0 : 0.4 + 0.6 * static_cast<double>(rng.below(101)) / 100.0;
  k.ready = rng.chance(0.3) ? 1.0 : 0.1 + 0.9 * static_cast<double>(rng.below(101)) / 100.0;
  k.context_ready = rng.chance(0.3) ? 1.0 : 0.1 + 0.9 * static_cast<double>(rng.below(101)) / 100.0;
  k.feedback_delay = static_cast<unsigned>(rng.chance(0.3) ? rng.range(0, 4) : rng.range(10, 400));
  k.release_delay = static_cast<unsigned>(rng.range(0, 200));
  k.hold_for_feedback = static_cast<double>(rng.below(60)) / 100.0;
  k.irreversible = 0.3 + 0.6 * static_cast<double>(rng.below(101)) / 100.0;
  k.load = static_cast<double>(rng.below(40)) / 100.0;
  k.blocks_per_frame = static_cast<unsigned>(rng.range(1, 6));
  k.frame_order = rng.chance(0.5);
  return k;
}

}  // namespace

int main(int argc, char** argv) {
  fj::Sim<Top> sim("rdest_unit", argc, argv, 2000000);
  Bench bench(sim);
  sim.add(bench);
  Rng& rng = sim.rng();

  uint64_t epochs = 8;
  sim.plusarg("epochs", epochs);

  sim.reset(6);

  // +short=1: a small random load on two channels, a reset in mid-traffic and traffic
  // again from the first cycle after it
  uint64_t short_run = 0;
  sim.plusarg("short", short_run);
  if (short_run) {
    const auto small_knobs = [&] {
      Knobs k = random_knobs(rng);
      k.channel_mask = 0x3;
      k.frames_per_channel = 2;
      k.blocks_per_frame = 2;
      k.feedback_delay = std::min(k.feedback_delay, 40u);
      k.release_delay = std::min(k.release_delay, 40u);
      return k;
    };
    bench.plan(small_knobs());
    const uint64_t stop = sim.cycle() + rng.range(200, 1000);
    sim.run_until([&] { return sim.cycle() >= stop || bench.drained(); });
    ++bench.stats.resets;
    sim.reset(rng.range(1, 6));
    bench.plan(small_knobs());
    sim.run_until([&] { return bench.drained(); });
    sim.step(40);
    bench.check_drained();
    return sim.finish();
  }

  // Latency: one block at a time, no backpressure
  {
    Knobs k;
    k.channel_mask = 0x5;
    k.frames_per_channel = 6;
    k.frame_start = 1.0;
    k.block_start = 1.0;
    k.word = 1.0;
    k.ready = 1.0;
    k.context_ready = 1.0;
    k.serial = true;
    k.size_mode = 2;
    k.blocks_per_frame = 4;
    k.feedback_delay = 20;
    k.release_delay = 20;
    k.config_frame = 0.0;
    bench.plan(k);
    bench.measure_latency = true;
    sim.run_until([&] { return bench.drained(); });
    bench.measure_latency = false;
    std::fprintf(stdout, "latency from last word to block_ready: min %" PRIu64 " max %" PRIu64 " mean %.1f over %" PRIu64
                         " blocks\n",
                 bench.stats.latency_min, bench.stats.latency_max,
                 bench.stats.latency_count ? static_cast<double>(bench.stats.latency_sum) / bench.stats.latency_count : 0.0,
                 bench.stats.latency_count);
  }

  // Throughput of 1x1 blocks on both ports
  {
    Knobs k;
    k.channel_mask = 0x3c;
    k.frames_per_channel = 4;
    k.frame_start = 1.0;
    k.block_start = 1.0;
    k.word = 1.0;
    k.ready = 1.0;
    k.context_ready = 1.0;
    k.tiny_only = true;
    k.blocks_per_frame = 60;
    k.feedback_delay = 0;
    k.release_delay = 0;
    k.hold_for_feedback = 0.0;
    k.config_frame = 0.0;
    bench.plan(k);
    const uint64_t first = sim.cycle();
    const uint64_t taken_before = bench.taken_count;
    sim.run_until([&] { return bench.drained(); });
    const uint64_t blocks = bench.taken_count - taken_before;
    const uint64_t span = bench.last_taken_cycle - first + 1;
    std::fprintf(stdout, "1x1 throughput: %" PRIu64 " blocks in %" PRIu64 " cycles, %.3f blocks per cycle\n", blocks,
                 span, static_cast<double>(blocks) / static_cast<double>(span));
  }

  // A frame's blocks decided before the previous frame's load: the load still sets this frame's threshold
  {
    Knobs k;
    k.channel_mask = 0x81;
    k.frames_per_channel = 9;
    k.frame_start = 1.0;
    k.block_start = 1.0;
    k.word = 1.0;
    k.ready = 1.0;
    k.context_ready = 1.0;
    k.feedback_delay = 0;
    k.release_delay = 0;
    k.hold_for_feedback = 0.0;
    k.config_frame = 0.0;
    k.load_race = true;
    bench.plan(k);
    sim.run_until([&] { return bench.drained(); });
  }

  // Random traffic, a reset in mid-traffic now and then
  bench.sweep_sizes();
  for (uint64_t epoch = 0; epoch < epochs && sim.running(); ++epoch) {
    bench.plan(random_knobs(rng));
    if (epoch % 3 == 2) {
      const uint64_t stop = sim.cycle() + rng.range(200, 3000);
      sim.run_until([&] { return sim.cycle() >= stop || bench.drained(); });
      ++bench.stats.resets;
      sim.reset(rng.range(1, 6));
      bench.plan(random_knobs(rng));
    }
    sim.run_until([&] { return bench.drained(); });
  }
  sim.step(40);
  bench.check_drained();
  bench.check_level_counts();
  bench.check_gap_counts();
  return sim.finish();
}
