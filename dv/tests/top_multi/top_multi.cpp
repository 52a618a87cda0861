// fj_top with eight channels at once: own configurations, drops, shadow changes, isolation and shares
#include <algorithm>
#include <cmath>
#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <string>
#include <vector>

#include "../top/lossy_cases.h"
#include "../top/top_bench.h"
#include "Vfj_top.h"
#include "axi_mem.h"
#include "axil_driver.h"
#include "fj_model_codestream.h"
#include "fj_model_encoder.h"
#include "fj_model_frame.h"
#include "fj_regs.h"
#include "sim.h"
#include "verilated.h"

namespace {

using namespace fj::top;

// Coder write bursts (coded data and block records) into each channel's coded ring, from the write
// address channel; with record set, every burst is kept in order
class WriteWatch : public fj::Agent {
 public:
  struct Burst {
    uint64_t cycle;
    unsigned channel;
    unsigned beats;
  };

  explicit WriteWatch(Top& top) : top_(top) {}
  void drive(const fj::Tick&) override {}
  void commit(const fj::Tick& tick) override {
    if (tick.in_reset || !(top_.m_axi_awvalid && top_.m_axi_awready)) return;
    const unsigned client = (top_.m_axi_awid >> 4) & 3u;
    const uint32_t address = top_.m_axi_awaddr;
    if (client != 1 || address < kCodedBase || address >= kCodedBase + kChannels * kScratchBytes) return;
    const unsigned channel = (address - kCodedBase) / kScratchBytes;
    coded_beats[channel] += top_.m_axi_awlen + 1u;
    if (record) bursts.push_back(Burst{tick.cycle, channel, top_.m_axi_awlen + 1u});
  }
  void clear() {
    std::fill(std::begin(coded_beats), std::end(coded_beats), 0);
    bursts.clear();
  }
  uint64_t coded_beats[kChannels] = {};
  bool record = false;
  std::vector<Burst> bursts;

 private:
  Top& top_;
};

struct Context {
  fj::Sim<Top>& sim;
  fj::AxiMem& memory;
  fj::AxilDriver& axil;
  AddressWatch& watch;
  WriteWatch& writes;
  Bench& bench;
  bool irreversible;
  bool tile_parts;  // +tile_parts=0 leaves them out until the block writes them
  uint64_t channels;  // +channels=mask keeps the frames of these channels only, to cut down a case
};

// Frame latency (push to completion) of every good frame, by tag
struct Traffic {
  std::map<uint32_t, uint64_t> pushed;
  std::map<uint32_t, uint64_t> latency;
  std::map<uint32_t, unsigned> channel;
  std::map<std::string, std::vector<uint8_t>> streams;  // by label
  uint64_t first_push = 0;
  uint64_t last_completion = 0;
};

// SOT fields of a codestream, for a frame that differs from the model
void print_tile_parts(const char* whose, const std::string& label, const std::vector<uint8_t>& stream) {
  model::CodestreamView view;
  std::string error;
  const bool parsed = model::parse_codestream(stream, &view, &error);
  std::printf("%s tile-parts of %s:", whose, label.c_str());
  for (const model::TilePartView& part : view.tile_parts)
    std::printf(" [SOT at %zu Isot %d Psot %zu TPsot %d TNsot %d]", part.offset, part.tile, part.length, part.part,
                part.parts);
  std::printf("%s%s\n", parsed ? "" : ", parse stops: ", parsed ? "" : error.c_str());
}

// Feeds each channel's frames in order as its descriptor queue takes them and checks every
// completion, with all channels running at once
void run_channels(Context& t, std::vector<std::deque<FrameJob>> lanes, Traffic* traffic) {
  Bench& bench = t.bench;
  fj::Sim<Top>& sim = t.sim;
  uint64_t limit = sim.cycle();
  for (const std::deque<FrameJob>& lane : lanes)
    for (const FrameJob& job : lane) limit += Bench::frame_cycle_limit(job);
  traffic->first_push = sim.cycle();
  bench.on_good_frame([&](const FrameJob& job, const FrameResult& result) {
    traffic->latency[job.tag] = result.cycle - traffic->pushed[job.tag];
    traffic->streams[job.label] = result.codestream;
    if (result.codestream != job.expected.codestream) {
      print_tile_parts("model", job.label, job.expected.codestream);
      print_tile_parts("block", job.label, result.codestream);
    }
    traffic->last_completion = std::max(traffic->last_completion, result.cycle);
  });

  for (unsigned c = 0; c < lanes.size(); ++c)
    if ((t.channels >> c & 1u) == 0) lanes[c].clear();

  // A stalled channel is named long before the cycle limit of all frames would end the run. The
  // next completion can wait for every block in flight, so each adds kBlockCycles to the wait.
  constexpr uint64_t kStall = 150000;
  uint64_t progress = sim.cycle();
  size_t completions = 0;
  while (!bench.failed()) {
    bool busy = false;
    for (unsigned c = 0; c < lanes.size() && !bench.failed(); ++c) {
      std::deque<FrameJob>& lane = lanes[c];
      busy = busy || !lane.empty() || bench.outstanding(c) > 0;
      if (lane.empty() || bench.outstanding(c) >= kQueueDepth - 1) continue;
      const uint32_t status = bench.read(channel_register(c, FJ_CH_STATUS));
      const unsigned queued = (status & FJ_CH_STATUS_DESC_COUNT_MASK) >> FJ_CH_STATUS_DESC_COUNT_SHIFT;
      if ((status & FJ_CH_STATUS_PENDING_MASK) != 0 || queued >= kQueueDepth) continue;
      traffic->pushed[lane.front().tag] = sim.cycle();
      traffic->channel[lane.front().tag] = c;
      bench.push(lane.front());
      lane.pop_front();
    }
    bench.service_pending();
    for (unsigned c = 0; c < kChannels; ++c) {
      uint32_t tag = 0;
      while (bench.service().has_entry(c) && !bench.failed()) {
        bench.finish_next(c, 1, &tag);
        ++completions;
        progress = sim.cycle();
      }
    }
    if (!busy) break;
    if (sim.cycle() % 65536 < 32) {
      std::printf("cycle %" PRIu64 ": frames outstanding", sim.cycle());
      for (unsigned c = 0; c < kChannels; ++c) std::printf(" %zu", bench.outstanding(c) + lanes[c].size());
      std::printf("\n");
      std::fflush(stdout);
    }
    const uint64_t stall = kStall + kBlockCycles * static_cast<uint64_t>(bench.blocks_in_flight());
    if (sim.cycle() > limit || sim.cycle() > progress + stall) {
      for (unsigned c = 0; c < kChannels; ++c)
        if (bench.outstanding(c) > 0)
          std::printf("channel %u: %zu frames outstanding, CH_STATUS 0x%08x\n", c, bench.outstanding(c),
                      bench.read(channel_register(c, FJ_CH_STATUS)));
      bench.fail("no completion for %" PRIu64 " cycles after %zu completions", sim.cycle() - progress, completions);
      break;
    }
    sim.step(32);
  }
  bench.on_good_frame(nullptr);
}

// Register values of one channel's frame: levels, block size, order, layers, tile-parts, weight
struct Variant {
  const char* frame;
  unsigned levels;
  bool block32;
  unsigned order;
  unsigned layers;
  bool tile_parts;
  int64_t tile_width;
  int64_t tile_height;
  int64_t x_offset;
  int64_t y_offset;
  int64_t tile_x_offset;
  int64_t tile_y_offset;
  bool trimmed;  // a budget between the fixed costs and the full size
};

// One row per channel; every seed turns the table by its own amount
const Variant kVariants[kChannels] = {
    {"checker_96x64_gray8", 5, false, 0, 1, false, 0, 0, 0, 0, 0, 0, false},
    {"testsrc2_96x64_rgb8", 3, true, 1, 2, true, 0, 0, 0, 0, 0, 0, false},
    {"zoneplate_97x65_yuv422_10", 2, true, 2, 1, true, 0, 0, 0, 0, 0, 0, false},
    {"mandelbrot_96x64_rgb10", 2, false, 3, 3, true, 48, 32, 0, 0, 0, 0, false},
    {"life_131x77_gray8", 3, true, 4, 4, true, 53, 41, 7, 5, 3, 2, false},
    {"smptebars_97x65_rgb12", 4, false, 0, 4, true, 0, 0, 0, 0, 0, 0, true},
    {"noise_96x64_gray8", 0, true, 1, 1, false, 0, 0, 0, 0, 0, 0, true},
    {"flatdev_97x65_gray10", 1, false, 2, 2, true, 0, 0, 0, 0, 0, 0, false},
};

std::string variant_label(const Variant& v, unsigned channel) {
  static const char* const orders[] = {"LRCP", "RLCP", "RPCL", "PCRL", "CPRL"};
  char text[160];
  std::snprintf(text, sizeof(text), "ch%u %s L%u %s %s x%u%s%s%s", channel, v.frame, v.levels, v.block32 ? "32" : "64",
                orders[v.order], v.layers, v.tile_parts ? " parts" : "", v.tile_width ? " tiled" : "",
                v.trimmed ? " trimmed" : "");
  return text;
}

// A budget a third of the way from the fixed costs to the full size
void trim_job(Context& t, FrameJob& job) {
  const int64_t floor_bytes =
      job.expected.fixed_bytes + (job.expected.rate.empty_units + model::kUnitsPerByte - 1) / model::kUnitsPerByte;
  const int64_t top = static_cast<int64_t>(job.expected.codestream.size());
  job.config.set_budget(static_cast<uint32_t>(floor_bytes + (top - floor_bytes) / 3));
  job.expected = model::encode_frame(job.planes, job.config);
  job.label += " budget " + std::to_string(job.config.budget());
  t.sim.check(job.expected.rate.trimmed, "%s: the model did not trim", job.label.c_str());
  job.decode = DecodeCheck::kDecodes;
}

// A channel's frame of a variant, with the weight and, for a trimmed variant, a trimmed budget
FrameJob variant_job(Context& t, const Variant& v, unsigned channel, unsigned weight = 1) {
  Bench& bench = t.bench;
  const model::Frame& frame = bench.frame(v.frame);
  model::EncoderConfig config = lossless_config(frame, v.levels, v.block32, v.tile_width, v.tile_height, v.x_offset,
                                                v.y_offset, v.tile_x_offset, v.tile_y_offset);
  config.set_order(v.order, v.layers);
  config.set_tile_parts(v.tile_parts && t.tile_parts);
  config.at(FJ_CFG_SCHED) = (weight << FJ_CFG_SCHED_WEIGHT_SHIFT) & FJ_CFG_SCHED_WEIGHT_MASK;
  const std::string label = variant_label(v, channel);
  FrameJob job = bench.prepare(v.frame, config, label, channel);
  if (v.trimmed) trim_job(t, job);
  return job;
}

// ffmpeg's decode of a 9/7 frame is held to the model's own reconstruction
void expect_reconstruction(Context& t, FrameJob& job) {
  std::string error;
  job.decode = DecodeCheck::kReconstruction;
  if (job.expected.status == model::FrameStatus::kOk &&
      !model::decode_codestream(job.expected.codestream, job.config, &job.reconstruction, &error))
    t.bench.fail("%s: model reconstruction: %s", job.label.c_str(), error.c_str());
}

// A 9/7 frame that loads its own settled threshold, so that its codestream does not depend on the
// channel's frames before it
FrameJob lossy_job(Context& t, const fj::lossy::LossyCase& lossy, unsigned channel, unsigned order = 0,
                   bool tile_parts = false) {
  const model::Frame& frame = t.bench.frame(lossy.frame);
  model::EncoderConfig config = fj::lossy::lossy_config(frame, lossy);
  config.set_order(order, lossy.layers);
  config.set_tile_parts(tile_parts);
  const int16_t threshold = fj::lossy::case_threshold(frame, lossy);
  config.at(FJ_CFG_THRESHOLD) = FJ_CFG_THRESHOLD_LOAD_MASK | static_cast<uint16_t>(threshold);
  FrameJob job = t.bench.prepare(lossy.frame, config, "ch" + std::to_string(channel) + " 9/7 " + lossy.label(), channel);
  job.label += tile_parts ? " parts" : "";
  expect_reconstruction(t, job);
  return job;
}

// Eight channels, each its own configuration, one frame each
std::vector<std::deque<FrameJob>> mixed_round(Context& t, unsigned turn) {
  std::vector<std::deque<FrameJob>> lanes(kChannels);
  for (unsigned c = 0; c < kChannels; ++c)
    lanes[c].push_back(variant_job(t, kVariants[(c + turn) % kChannels], c));
  return lanes;
}

// Frames cropped to a corner so that the short case stays short
FrameJob small_job(Context& t, const char* name, unsigned channel, unsigned levels, bool block32, unsigned order,
                   unsigned width, unsigned height) {
  model::EncoderConfig config = lossless_config(t.bench.frame(name), levels, block32);
  config.set_frame(width, height);
  config.set_tile(width, height);
  config.set_order(order, 1 + channel % 2);
  config.set_tile_parts(channel % 3 == 0 && t.tile_parts);
  return t.bench.prepare(name, config, "ch" + std::to_string(channel) + " small " + name, channel);
}

// Second frames of the short case, each 9/7 after a 5/3 frame on its channel, so the filter changes
// through APPLY while the other channels run. Channel 3 clips with ICT and GUARD 0 on one-pixel
// lines. Its job cap is twice the 64 coefficients of an 8x8 block, and every plane adds at least a
// quarter of them, so a block of many planes is cut into several jobs. Identity steps on a crop of
// the peak frame give channel 4 blocks of all 16 planes.
constexpr uint32_t kSmallJobCap = 128;

void short_extras(Context& t, std::vector<std::deque<FrameJob>>& lanes, const std::string& peak_folder) {
  Bench& bench = t.bench;
  fj::Sim<Top>& sim = t.sim;
  if (!t.irreversible) return;

  fj::lossy::LossyCase clip;
  clip.frame = "lines_176x144_rgb10";
  clip.kind = fj::lossy::Kind::kIct;
  clip.levels = 1;
  clip.block32 = true;
  clip.steps = fj::lossy::Steps::kClip;
  clip.ratio = 4;
  clip.width = 16;
  clip.height = 16;
  FrameJob clipped = lossy_job(t, clip, 3);
  sim.check(clipped.expected.clipped > 0, "%s: the model does not clip", clipped.label.c_str());
  const std::vector<uint8_t> one_job = clipped.expected.codestream;
  clipped.config.at(FJ_CFG_SCHED) |= kSmallJobCap << FJ_CFG_SCHED_JOB_CAP_SHIFT;
  clipped.expected = model::encode_frame(clipped.planes, clipped.config);
  clipped.label += " job cap " + std::to_string(kSmallJobCap);
  sim.check(clipped.expected.codestream == one_job, "%s: the model's bytes depend on the job cap",
            clipped.label.c_str());
  expect_reconstruction(t, clipped);
  lanes[3].push_back(clipped);

  fj::lossy::LossyCase deep;
  deep.frame = "peak_97x65_rgb12";
  deep.kind = fj::lossy::Kind::kPlain;
  deep.levels = 2;
  deep.block32 = true;
  deep.steps = fj::lossy::Steps::kIdentity;
  deep.ratio = 4;
  deep.width = 40;
  deep.height = 24;
  const model::Frame& peak = bench.frame(peak_folder, deep.frame);
  model::EncoderConfig config97 = fj::lossy::lossy_config(peak, deep);
  config97.at(FJ_CFG_THRESHOLD) =
      FJ_CFG_THRESHOLD_LOAD_MASK | static_cast<uint16_t>(fj::lossy::case_threshold(peak, deep));
  FrameJob planes16 = bench.prepare(peak, deep.frame, config97, "ch4 9/7 " + deep.label(), 4);
  int most = 0;
  for (const model::EncodedTile& tile : planes16.expected.tiles)
    for (const model::EncodedBlock& block : tile.blocks) most = std::max(most, block.planes);
  sim.check(most == 16, "%s: the model's blocks reach %d planes", planes16.label.c_str(), most);
  expect_reconstruction(t, planes16);
  lanes[4].push_back(planes16);
}

// A reset with every channel busy and accesses in its first cycle, then eight small frames at once,
// near 35,000 cycles. With extended set, channels 3 and 4 take a second frame.
void short_case(Context& t, bool extended, const std::string& peak_folder) {
  Bench& bench = t.bench;
  const char* const names[] = {"checker_96x64_gray8", "noise_96x64_gray8", "life_131x77_gray8",
                               "flatdev_97x65_gray10"};
  for (unsigned c = 1; c < kChannels; ++c) bench.push(small_job(t, names[c % 4], c, 2, false, 0, 48, 32));
  bench.reset_under_traffic(small_job(t, names[0], 0, 2, false, 0, 48, 32), t.watch);
  for (unsigned c = 1; c < kChannels; ++c) {
    t.sim.check(bench.read(channel_register(c, FJ_CH_STATUS)) == 0, "ch%u: CH_STATUS after reset", c);
    t.sim.check(bench.read(channel_register(c, FJ_INT_ENABLE)) == 0, "ch%u: INT_ENABLE after reset", c);
    bench.set_ring(kDefaultRing, c);
  }

  std::vector<std::deque<FrameJob>> lanes(kChannels);
  for (unsigned c = 0; c < kChannels; ++c)
    lanes[c].push_back(small_job(t, names[c % 4], c, c % 3, c % 2 != 0, c % 5, 16 + 4 * c, 16));
  if (extended) short_extras(t, lanes, peak_folder);
  Traffic traffic;
  run_channels(t, lanes, &traffic);
}

// Two rounds of the eight configurations at once, turned by three channels between rounds; channel 3
// changes its shadow configuration through APPLY between its frames, codes precincts below the
// default size, and has a frame with a precinct exponent of zero above resolution 0 refused with
// CONFIG
void mixed_case(Context& t) {
  Bench& bench = t.bench;
  const unsigned turn = static_cast<unsigned>(t.sim.seed());
  std::vector<std::deque<FrameJob>> lanes(kChannels);
  for (unsigned round = 0; round < 2; ++round) {
    std::vector<std::deque<FrameJob>> next = mixed_round(t, turn + 3 * round);
    for (unsigned c = 0; c < kChannels; ++c) lanes[c].push_back(next[c].front());
  }

  // channel 3: filter and level count from frame to frame, then small precincts
  {
    const model::Frame& frame = bench.frame("testsrc2_96x64_rgb8");
    std::deque<FrameJob>& lane = lanes[3];
    model::EncoderConfig config = lossless_config(frame, 1, false);
    lane.push_back(bench.prepare("testsrc2_96x64_rgb8", config, "ch3 shadow L1 64", 3));
    config = lossless_config(frame, 5, true);
    config.set_order(4, 2);
    lane.push_back(bench.prepare("testsrc2_96x64_rgb8", config, "ch3 shadow L5 32 CPRL x2", 3));
    if (t.irreversible) {
      fj::lossy::LossyCase lossy;
      lossy.frame = "testsrc2_96x64_rgb8";
      lossy.kind = fj::lossy::Kind::kIct;
      lossy.levels = 4;
      lossy.layers = 2;
      lane.push_back(lossy_job(t, lossy, 3));
    }
    config = lossless_config(frame, 3, false);
    config.at(FJ_CFG_PRECINCT0) = 0xffff5566u;
    lane.push_back(bench.prepare("testsrc2_96x64_rgb8", config, "ch3 precincts below the default", 3));
    config.at(FJ_CFG_PRECINCT0) = 0xffff1066u;
    FrameJob refused = bench.prepare("testsrc2_96x64_rgb8", config, "ch3 precinct exponent 0 at resolution 1", 3);
    refused.expected_status = kConfig;
    lane.push_back(refused);
    lane.push_back(bench.prepare("testsrc2_96x64_rgb8", lossless_config(frame, 2, true), "ch3 after CONFIG", 3));
  }

  // 9/7 frames of every kind on four channels
  if (t.irreversible) {
    const struct {
      unsigned channel;
      const char* frame;
      fj::lossy::Kind kind;
      unsigned levels;
      bool block32;
      double ratio;
      unsigned layers;
    } frames[] = {{1, "perlin_128x96_rgb8", fj::lossy::Kind::kIct, 5, false, 10, 1},
                  {2, "checker_128x96_yuv422_10", fj::lossy::Kind::k422, 3, true, 4, 2},
                  {5, "mandelbrot_96x64_rgb10", fj::lossy::Kind::kPlain, 2, false, 20, 4},
                  {6, "mandelbrot_176x144_gray12", fj::lossy::Kind::kGray, 4, true, 10, 3}};
    for (const auto& entry : frames) {
      fj::lossy::LossyCase lossy;
      lossy.frame = entry.frame;
      lossy.kind = entry.kind;
      lossy.levels = entry.levels;
      lossy.block32 = entry.block32;
      lossy.ratio = entry.ratio;
      lossy.layers = entry.layers;
      lanes[entry.channel].push_back(lossy_job(t, lossy, entry.channel));
    }
  }

  Traffic traffic;
  run_channels(t, lanes, &traffic);
}

// Tile-part frames of every order on channel 0, one after another. RLCP and RPCL start a tile-part
// at each resolution, CPRL at each component, LRCP at each layer, and PCRL keeps one per tile.
struct PartsFrame {
  const char* frame;
  unsigned levels;
  bool block32;
  unsigned order;
  unsigned layers;
  unsigned width;  // crop and tile width, or the whole frame as one tile
  unsigned height;
  unsigned tile_width;
  bool trimmed;
};

const PartsFrame kPartsFrames[] = {
    {"testsrc2_96x64_rgb8", 3, true, 1, 2, 32, 32, 32, false},
    {"flatdev_97x65_gray10", 1, false, 2, 2, 0, 0, 0, false},
    {"smptebars_97x65_rgb12", 4, false, 0, 4, 0, 0, 0, true},
    {"checker_128x96_yuv422_10", 2, true, 4, 2, 48, 32, 48, false},
    {"mandelbrot_96x64_rgb10", 2, true, 3, 2, 64, 32, 32, false},
    {"life_131x77_gray8", 2, true, 0, 2, 64, 32, 32, false},
    {"zoneplate_97x65_yuv422_10", 2, true, 2, 1, 48, 32, 48, false},
};
constexpr unsigned kPartsFrameCount = sizeof(kPartsFrames) / sizeof(kPartsFrames[0]);

FrameJob parts_job(Context& t, const PartsFrame& p) {
  static const char* const orders[] = {"LRCP", "RLCP", "RPCL", "PCRL", "CPRL"};
  model::EncoderConfig config = lossless_config(t.bench.frame(p.frame), p.levels, p.block32);
  if (p.width != 0) {
    config.set_frame(p.width, p.height);
    config.set_tile(p.tile_width, p.height);
  }
  config.set_order(p.order, p.layers);
  config.set_tile_parts(true);
  char label[160];
  std::snprintf(label, sizeof(label), "ch0 parts %s L%u %s %s x%u %ux%u", p.frame, p.levels, p.block32 ? "32" : "64",
                orders[p.order], p.layers, p.width, p.height);
  FrameJob job = t.bench.prepare(p.frame, config, label, 0);
  if (p.trimmed) trim_job(t, job);
  const model::EncodedFrame& expected = job.expected;
  std::printf("%s: model %zu bytes, %" PRId64 " tile-parts:", job.label.c_str(), expected.codestream.size(),
              expected.tile_part_count);
  for (const model::EncodedTile& tile : expected.tiles) std::printf(" tile %" PRId64 " x%d", tile.index, tile.tile_parts);
  std::printf("\n");
  return job;
}

// Every row of the table and a 9/7 frame with four layers, or +part=n alone
void parts_case(Context& t, uint64_t only) {
  std::vector<std::deque<FrameJob>> lanes(kChannels);
  for (unsigned k = 0; k < kPartsFrameCount; ++k)
    if (only == UINT64_MAX || only == k) lanes[0].push_back(parts_job(t, kPartsFrames[k]));
  if (t.irreversible && only == UINT64_MAX) {
    fj::lossy::LossyCase lossy;
    lossy.frame = "perlin_128x96_rgb8";
    lossy.kind = fj::lossy::Kind::kIct;
    lossy.levels = 3;
    lossy.layers = 4;
    lanes[0].push_back(lossy_job(t, lossy, 0, 0, true));
  }
  // the shadow copy of CFG_FORMAT keeps TILE_PARTS
  if (!lanes[0].empty()) {
    const uint32_t format = lanes[0].front().config.at(FJ_CFG_FORMAT);
    t.bench.write(channel_register(0, FJ_CFG_FORMAT), format);
    const uint32_t seen = t.bench.read(channel_register(0, FJ_CFG_FORMAT));
    t.sim.check(seen == format, "CFG_FORMAT reads 0x%08x after a write of 0x%08x", seen, format);
  }
  Traffic traffic;
  run_channels(t, lanes, &traffic);
}

// Every order with 4:4:4 and 4:2:2 frames, one layer of 5/3 and four layers of 9/7, default and small
// precincts, all with tile-parts: forty frames shared out over the eight channels, so every channel
// changes its configuration through APPLY between frames while the others run
FrameJob feature_job(Context& t, unsigned index, unsigned channel) {
  static const char* const orders[] = {"LRCP", "RLCP", "RPCL", "PCRL", "CPRL"};
  const unsigned order = index % 5;
  const bool chroma422 = (index / 5) % 2 != 0;
  const bool irreversible = (index / 10) % 2 != 0;
  const bool small = index / 20 != 0;
  const char* name = chroma422 ? "zoneplate_97x65_yuv422_10" : "testsrc2_96x64_rgb8";
  const model::Frame& frame = t.bench.frame(name);

  model::EncoderConfig config;
  if (irreversible) {
    fj::lossy::LossyCase lossy;
    lossy.frame = name;
    lossy.kind = chroma422 ? fj::lossy::Kind::k422 : fj::lossy::Kind::kIct;
    lossy.levels = 3;
    lossy.block32 = true;
    lossy.layers = 4;
    lossy.width = 64;
    lossy.height = 48;
    config = fj::lossy::lossy_config(frame, lossy);
  } else {
    config = lossless_config(frame, 3, true);
    config.set_frame(64, 48);
    config.set_tile(64, 48);
  }
  config.set_order(order, irreversible ? 4 : 1);
  config.set_tile_parts(true);
  if (small) {
    // 16x16 precincts at resolution 0 and 32x32 above, which shrink the blocks to 16x16
    config.at(FJ_CFG_PRECINCT0) = 0x55555544u;
    config.at(FJ_CFG_PRECINCT1) = 0x00005555u;
  }
  char label[160];
  std::snprintf(label, sizeof(label), "ch%u %s %s %s x%u %s precincts parts", channel, name,
                irreversible ? "9/7" : "5/3", orders[order], irreversible ? 4u : 1u, small ? "small" : "default");
  if (!irreversible) return t.bench.prepare(name, config, label, channel);

  // a loaded threshold that settles this frame, so the codestream does not depend on the channel's
  // frames before it
  const int16_t threshold = fj::lossy::settled_threshold(model::frame_planes(frame, config), config);
  config.at(FJ_CFG_THRESHOLD) = FJ_CFG_THRESHOLD_LOAD_MASK | static_cast<uint16_t>(threshold);
  FrameJob job = t.bench.prepare(name, config, label, channel);
  expect_reconstruction(t, job);
  return job;
}

// +feature=n runs row n of the forty alone on channel 0
void features_case(Context& t, uint64_t only) {
  constexpr unsigned kFeatureFrames = 40;
  std::vector<std::deque<FrameJob>> lanes(kChannels);
  for (unsigned k = 0; k < kFeatureFrames; ++k) {
    if (only != UINT64_MAX && only != k) continue;
    const unsigned channel = only == UINT64_MAX ? k % kChannels : 0;
    lanes[channel].push_back(feature_job(t, k, channel));
  }
  Traffic traffic;
  run_channels(t, lanes, &traffic);
}

// Drops on four channels while the other four run: a ring that fills mid-tile (1), a held-full ring
// (2), an AXI error on pixel reads (5), a budget below the headers (6); every drop is followed by
// a good frame on its channel
void drop_case(Context& t) {
  Bench& bench = t.bench;
  fj::Sim<Top>& sim = t.sim;
  const unsigned turn = static_cast<unsigned>(sim.seed());
  std::vector<std::deque<FrameJob>> lanes(kChannels);
  for (unsigned c : {0u, 3u, 4u, 7u}) {
    lanes[c].push_back(variant_job(t, kVariants[(c + turn) % kChannels], c));
    lanes[c].push_back(variant_job(t, kVariants[(c + turn + 3) % kChannels], c));
  }

  // a 9/7 frame with four layers and tile-parts among the good ones
  if (t.irreversible) {
    fj::lossy::LossyCase lossy;
    lossy.frame = "mandelbrot_96x64_rgb10";
    lossy.kind = fj::lossy::Kind::kPlain;
    lossy.levels = 3;
    lossy.layers = 4;
    lanes[4].push_back(lossy_job(t, lossy, 4, 0, t.tile_parts));
  }

  // 1: four tiles, the ring room ends inside the third; the next frame fits from zero
  const model::Frame& tiles = bench.frame("mandelbrot_96x64_rgb10");
  FrameJob fill = bench.prepare("mandelbrot_96x64_rgb10", lossless_config(tiles, 2, true, 48, 32, 0, 0, 0, 0),
                                "ch1 ring fills mid-tile", 1);
  const model::EncodedTile& third = fill.expected.tiles.at(2);
  const uint32_t ring = round16(third.packet_offset + third.packet_bytes / 2) + 16;
  sim.check(round16(fill.expected.codestream.size()) >= ring, "ring case: the frame would fit");
  fill.expected_status = kRing;
  FrameJob after_fill = variant_job(t, kVariants[0], 1);
  after_fill.label += " after the mid-tile drop";
  sim.check(round16(after_fill.expected.codestream.size()) < ring, "ring case: the next frame does not fit");
  bench.set_ring(ring, 1);
  lanes[1].push_back(fill);
  lanes[1].push_back(after_fill);

  // 2: A fits, B would end on the held read pointer
  const model::Frame& noise = bench.frame("noise_96x64_gray8");
  FrameJob held_a = variant_job(t, kVariants[0], 2);
  held_a.label += " held ring A";
  FrameJob held_b = bench.prepare("noise_96x64_gray8", lossless_config(noise, 2, false), "ch2 held ring B", 2);
  const uint32_t size_a = round16(held_a.expected.codestream.size());
  const uint32_t size_b = round16(held_b.expected.codestream.size());
  bench.set_ring(size_a + size_b, 2);
  bench.service().hold(2, true);
  held_b.expected_status = kRing;
  lanes[2].push_back(held_a);
  lanes[2].push_back(held_b);

  // 5: SLVERR on a line of the second plane
  const model::Frame& rgb = bench.frame("testsrc2_96x64_rgb8");
  FrameJob bad = bench.prepare("testsrc2_96x64_rgb8", lossless_config(rgb, 5, false), "ch5 AXI error on pixels", 5);
  t.memory.config().errors.push_back(
      fj::AxiErrorRange{bad.plane_address[1] + 64u * 20u, 256, fj::kAxiSlvErr, true, false});
  bad.expected_status = kAxi;
  lanes[5].push_back(bad);
  lanes[5].push_back(variant_job(t, kVariants[1], 5));

  // 6: budget below the headers
  model::EncoderConfig tight = lossless_config(rgb, 5, false);
  tight.set_budget(100);
  FrameJob budget = bench.prepare("testsrc2_96x64_rgb8", tight, "ch6 budget below the headers", 6);
  sim.check(budget.expected.status == model::FrameStatus::kBudget, "model: budget 100 should give BUDGET");
  budget.expected_status = kBudget;
  lanes[6].push_back(budget);
  lanes[6].push_back(variant_job(t, kVariants[5], 6));

  Traffic traffic;
  run_channels(t, lanes, &traffic);
  t.memory.config().errors.clear();
  if (bench.failed()) return;
  sim.check(bench.read(channel_register(1, FJ_OUT_RING_WRPTR)) == bench.write_pointer(1),
            "ch1: write pointer after the frame that followed the drop");
  sim.check(bench.read(channel_register(2, FJ_OUT_RING_WRPTR)) == size_a, "ch2: the held drop moved the write pointer");
  sim.check(bench.read(channel_register(2, FJ_OUT_RING_RDPTR)) == 0, "ch2: held read pointer moved");

  // released, B fits up to the ring end and A wraps, with the other channels running again
  bench.service().hold(2, false);
  std::vector<std::deque<FrameJob>> second(kChannels);
  FrameJob again_b = bench.prepare("noise_96x64_gray8", lossless_config(noise, 2, false), "ch2 B after release", 2);
  FrameJob again_a = variant_job(t, kVariants[0], 2);
  again_a.label += " A wrapped";
  second[2].push_back(again_b);
  second[2].push_back(again_a);
  for (unsigned c : {0u, 3u, 4u, 7u}) second[c].push_back(variant_job(t, kVariants[(c + turn + 5) % kChannels], c));
  Traffic more;
  run_channels(t, second, &more);
  sim.check(bench.read(channel_register(2, FJ_OUT_RING_WRPTR)) == size_a, "ch2: write pointer after the wrap");
}

// Mean latency of the frames of channels 0 to 6
double others_latency(const Traffic& traffic) {
  double sum = 0;
  unsigned count = 0;
  for (const auto& [tag, cycles] : traffic.latency) {
    if (traffic.channel.at(tag) == kChannels - 1) continue;
    sum += static_cast<double>(cycles);
    ++count;
  }
  return count ? sum / count : 0;
}

// Channels 0 to 6 run the same frames three times, while channel 7 runs two flat 12-bit frames,
// then two of pure noise of the same size, then the flat frames into a held-full ring; the others'
// latency must rise by less than 10%. The 9/7 runs code every frame at a budget, each loading its own
// settled threshold, and channel 7 at 4:1, so that its noise frames keep many passes and are trimmed.
void isolation_runs(Context& t, bool irreversible) {
  Bench& bench = t.bench;
  fj::Sim<Top>& sim = t.sim;
  const char* const filter = irreversible ? "9/7" : "5/3";
  const char* const others[] = {"checker_96x64_gray8", "testsrc2_96x64_rgb8", "flatdev_96x64_gray8",
                                "cellauto_128x96_gray8"};
  auto job_of = [&](const char* name, unsigned channel, int64_t width, int64_t height, bool block32, double ratio,
                    const std::string& role) {
    const model::Frame& frame = bench.frame(name);
    const std::string label = "ch" + std::to_string(channel) + role;
    if (!irreversible) {
      model::EncoderConfig config = lossless_config(frame, 3, block32);
      config.set_frame(static_cast<unsigned>(width), static_cast<unsigned>(height));
      config.set_tile(static_cast<unsigned>(width), static_cast<unsigned>(height));
      return bench.prepare(name, config, label + " " + name, channel);
    }
    fj::lossy::LossyCase lossy;
    lossy.frame = name;
    lossy.kind = frame.planes.size() == 1 ? fj::lossy::Kind::kGray : fj::lossy::Kind::kIct;
    lossy.levels = 3;
    lossy.block32 = block32;
    lossy.ratio = ratio;
    lossy.width = width;
    lossy.height = height;
    FrameJob job = lossy_job(t, lossy, channel);
    job.label = label + " 9/7 " + lossy.label();
    return job;
  };
  auto lanes_with = [&](const char* seventh, const std::string& label) {
    std::vector<std::deque<FrameJob>> lanes(kChannels);
    for (unsigned c = 0; c + 1 < kChannels; ++c)
      lanes[c].push_back(job_of(others[c % 4], c, 64, 48, c % 2 != 0, 10, ""));
    for (unsigned k = 0; k < 2; ++k)
      lanes[kChannels - 1].push_back(job_of(seventh, kChannels - 1, 64, 64, false, 4, " " + label));
    return lanes;
  };

  // the noise frame and its ordinary twin have the same size, format and depth
  Traffic baseline;
  run_channels(t, lanes_with("flatdev_128x96_rgb12", "ordinary"), &baseline);
  Traffic noisy;
  if (!bench.failed()) run_channels(t, lanes_with("noise_128x96_rgb12", "noise"), &noisy);

  // held-full: the ring takes the first frame only, the rest are dropped with RING
  Traffic held;
  if (!bench.failed()) {
    std::vector<std::deque<FrameJob>> lanes = lanes_with("flatdev_128x96_rgb12", "held ring");
    const uint32_t first = round16(lanes[kChannels - 1].front().expected.codestream.size());
    bench.set_ring(first + 32, kChannels - 1);
    bench.service().hold(kChannels - 1, true);
    for (size_t k = 1; k < lanes[kChannels - 1].size(); ++k) lanes[kChannels - 1][k].expected_status = kRing;
    run_channels(t, lanes, &held);
    bench.service().hold(kChannels - 1, false);
    bench.set_ring(kDefaultRing, kChannels - 1);
  }
  if (bench.failed()) return;

  // channels 0 to 6 write the same bytes in all three runs
  for (const Traffic* run : {&noisy, &held}) {
    for (const auto& [label, stream] : baseline.streams) {
      if (label.rfind("ch7 ", 0) == 0) continue;
      const auto found = run->streams.find(label);
      sim.check(found != run->streams.end() && found->second == stream, "isolation: %s %s beside %s", label.c_str(),
                found == run->streams.end() ? "missing" : "differs", run == &noisy ? "noise" : "a held-full ring");
    }
  }

  const double base = others_latency(baseline);
  const double with_noise = others_latency(noisy);
  const double with_held = others_latency(held);
  std::printf("isolation %s: mean latency of channels 0-6 %.0f cycles beside ordinary frames, %.0f beside noise "
              "(%+.1f%%)\n",
              filter, base, with_noise, 100.0 * (with_noise / base - 1));
  std::printf("isolation %s: mean latency of channels 0-6 %.0f cycles beside a free ring, %.0f beside a held-full "
              "ring (%+.1f%%)\n",
              filter, base, with_held, 100.0 * (with_held / base - 1));
  sim.check(with_noise < 1.10 * base, "%s: noise on channel 7 raised the others' latency by %.1f%%", filter,
            100.0 * (with_noise / base - 1));
  sim.check(with_held < 1.10 * base, "%s: a held-full ring on channel 7 raised the others' latency by %.1f%%",
            filter, 100.0 * (with_held / base - 1));
}

// The 5/3 runs, then the same runs with 9/7 frames unless +irreversible=0
void isolation_case(Context& t) {
  isolation_runs(t, false);
  if (t.irreversible && !t.bench.failed()) isolation_runs(t, true);
}

// Coder work is observed at the AXI write port. Every coder write into a channel's coded ring
// (client 1: coded passes and block records) is counted in beats, and since every channel codes
// the same frames, equal work gives equal beats. The shares are taken over sliding windows of the
// beats of 256 mean code-blocks, from the last channel's first coder write to the first channel's
// last one, so that every channel has blocks to code throughout.
struct FairnessFigures {
  unsigned windows = 0;
  double worst = 0;  // relative distance from the weight share
  unsigned worst_channel = 0;
  uint64_t worst_cycle = 0;
  double worst_share = 0;
};

FairnessFigures fairness_windows(const std::vector<WriteWatch::Burst>& bursts, const unsigned* weights,
                                 double window_beats) {
  FairnessFigures figures;
  unsigned weight_sum = 0;
  for (unsigned c = 0; c < kChannels; ++c) weight_sum += weights[c];
  uint64_t beats[kChannels] = {};
  uint64_t total = 0;
  size_t end = 0;
  for (size_t begin = 0; begin < bursts.size(); ++begin) {
    while (end < bursts.size() && static_cast<double>(total) < window_beats) {
      beats[bursts[end].channel] += bursts[end].beats;
      total += bursts[end].beats;
      ++end;
    }
    if (static_cast<double>(total) < window_beats) break;
    ++figures.windows;
    for (unsigned c = 0; c < kChannels; ++c) {
      const double share = static_cast<double>(beats[c]) / static_cast<double>(total);
      const double target = static_cast<double>(weights[c]) / weight_sum;
      const double distance = std::abs(share / target - 1);
      if (distance > figures.worst) {
        figures.worst = distance;
        figures.worst_channel = c;
        figures.worst_cycle = bursts[begin].cycle;
        figures.worst_share = share;
      }
    }
    beats[bursts[begin].channel] -= bursts[begin].beats;
    total -= bursts[begin].beats;
  }
  return figures;
}

void fairness_case(Context& t) {
  Bench& bench = t.bench;
  fj::Sim<Top>& sim = t.sim;
  const FairnessLoad load = fairness_load(bench);
  const unsigned* weights = load.weights;
  const int64_t blocks_per_frame = load.blocks_per_frame;
  const size_t total = load.total;
  t.writes.clear();
  t.writes.record = true;
  fairness_traffic(bench, load);
  t.writes.record = false;
  if (bench.failed()) return;

  // every channel's frames are the same, so the mean beats of a block come from the whole run
  uint64_t all_beats = 0;
  for (unsigned c = 0; c < kChannels; ++c) all_beats += t.writes.coded_beats[c];
  const double block_beats = static_cast<double>(all_beats) / static_cast<double>(total * blocks_per_frame);
  uint64_t first[kChannels];
  uint64_t last[kChannels] = {};
  std::fill(std::begin(first), std::end(first), UINT64_MAX);
  for (const WriteWatch::Burst& burst : t.writes.bursts) {
    first[burst.channel] = std::min(first[burst.channel], burst.cycle);
    last[burst.channel] = burst.cycle;
  }
  const uint64_t region_start = *std::max_element(std::begin(first), std::end(first));
  const uint64_t region_end = *std::min_element(std::begin(last), std::end(last));
  std::vector<WriteWatch::Burst> region;
  for (const WriteWatch::Burst& burst : t.writes.bursts)
    if (burst.cycle >= region_start && burst.cycle < region_end) region.push_back(burst);

  uint64_t region_beats[kChannels] = {};
  uint64_t region_total = 0;
  for (const WriteWatch::Burst& burst : region) {
    region_beats[burst.channel] += burst.beats;
    region_total += burst.beats;
  }
  std::printf("fairness: %zu frames of %" PRId64 " blocks, %.1f coder beats per block; backlogged from cycle %" PRIu64
              " to %" PRIu64 ", %.0f blocks of work\n",
              total, blocks_per_frame, block_beats, region_start, region_end,
              static_cast<double>(region_total) / block_beats);
  for (unsigned c = 0; c < kChannels; ++c)
    std::printf("fairness: channel %u weight %u: %.2f%% of the coder beats, weight share %.2f%%\n", c, weights[c],
                region_total ? 100.0 * static_cast<double>(region_beats[c]) / static_cast<double>(region_total) : 0.0,
                100.0 * weights[c] / 30.0);

  const FairnessFigures figures = fairness_windows(region, weights, 256 * block_beats);
  std::printf("fairness: %u windows of 256 blocks; worst: channel %u (weight %u) at %.2f%% against %.2f%%, %.1f%% "
              "off, in the window from cycle %" PRIu64 "\n",
              figures.windows, figures.worst_channel, weights[figures.worst_channel], 100.0 * figures.worst_share,
              100.0 * weights[figures.worst_channel] / 30.0, 100.0 * figures.worst, figures.worst_cycle);
  sim.check(figures.windows > 0, "fairness: the backlogged stretch is shorter than one window of 256 blocks");
  sim.check(figures.worst <= 0.05, "fairness: channel %u is %.1f%% off its weight share in a window of 256 blocks",
            figures.worst_channel, 100.0 * figures.worst);
}

// Four equal-weight channels, five levels, 64x64 blocks, budgets at 10:1, two frames of at most
// 176x144 each; input samples per cycle from the first push to the last completion
void throughput_case(Context& t) {
  Bench& bench = t.bench;
  const char* const names[] = {"mandelbrot_176x144_gray12", "perlin_128x96_rgb8", "checker_128x96_yuv422_10",
                               "sierpinski_352x288_gray10"};
  const fj::lossy::Kind kinds[] = {fj::lossy::Kind::kGray, fj::lossy::Kind::kIct, fj::lossy::Kind::k422,
                                   fj::lossy::Kind::kGray};
  std::vector<std::deque<FrameJob>> lanes(kChannels);
  int64_t samples = 0;
  for (unsigned c = 0; c < 4; ++c) {
    for (unsigned k = 0; k < 2; ++k) {
      FrameJob job;
      if (t.irreversible) {
        fj::lossy::LossyCase lossy;
        lossy.frame = names[c];
        lossy.kind = kinds[c];
        if (bench.frame(names[c]).geometry.xsiz > 176) {
          lossy.width = 176;
          lossy.height = 144;
        }
        job = lossy_job(t, lossy, c);
      } else {
        model::EncoderConfig config = lossless_config(bench.frame(names[c]), 5, false);
        config.set_frame(std::min<unsigned>(176, config.at(FJ_CFG_FRAME_SIZE) & FJ_CFG_FRAME_SIZE_WIDTH_MASK),
                         std::min<unsigned>(144, (config.at(FJ_CFG_FRAME_SIZE) & FJ_CFG_FRAME_SIZE_HEIGHT_MASK) >>
                                                     FJ_CFG_FRAME_SIZE_HEIGHT_SHIFT));
        config.set_tile(176, 144);
        config.set_budget(fj::lossy::ratio_budget(config, 10));
        job = bench.prepare(names[c], config, "ch" + std::to_string(c) + " 5/3 10:1 " + names[c], c);
        job.decode = DecodeCheck::kDecodes;
      }
      samples += job.expected.samples;
      lanes[c].push_back(job);
    }
  }
  Traffic traffic;
  run_channels(t, lanes, &traffic);
  if (bench.failed()) return;
  const uint64_t cycles = traffic.last_completion - traffic.first_push;
  std::printf("throughput: four channels, %s, 5 levels, 64x64, 10:1: %" PRId64 " input samples in %" PRIu64
              " cycles, %.3f samples per cycle\n",
              t.irreversible ? "9/7" : "5/3", samples, cycles,
              static_cast<double>(samples) / static_cast<double>(cycles));
}

// Precinct exponents that give every subband blocks of 2^size samples a side: size at resolution 0
// and size + 1 above, because the block size above resolution 0 is one below the precinct's
void set_block_size(model::EncoderConfig& config, unsigned size) {
  const uint32_t lowest = size * 0x11u;
  const uint32_t above = (size + 1) * 0x11u;
  config.at(FJ_CFG_PRECINCT0) = above * 0x01010100u | lowest;
  config.at(FJ_CFG_PRECINCT1) = above * 0x0101u;
}

// Largest code-block side of the model's frame
int64_t largest_block_side(const FrameJob& job) {
  int64_t side = 0;
  for (const model::EncodedTile& tile : job.expected.tiles)
    for (const model::EncodedBlock& block : tile.blocks)
      side = std::max({side, block.layout.area.width(), block.layout.area.height()});
  return side;
}

void print_frame_cycles(const Traffic& traffic, const std::vector<std::deque<FrameJob>>& lanes) {
  for (const std::deque<FrameJob>& lane : lanes)
    for (const FrameJob& job : lane) {
      const auto found = traffic.latency.find(job.tag);
      if (found == traffic.latency.end()) continue;
      std::printf("frame %s: %" PRId64 " blocks, %" PRId64 " samples, %" PRIu64
                  " cycles from push to completion, limit %" PRIu64 "\n",
                  job.label.c_str(), Bench::frame_blocks(job), job.expected.samples, found->second,
                  Bench::frame_cycle_limit(job));
    }
}

// A 96x64 frame of one-sample blocks, the smallest the precinct exponents allow, at five levels:
// 6,144 blocks in one tile, so the frame runs far longer than the fixed part of the watchdogs
void sample_blocks_case(Context& t) {
  Bench& bench = t.bench;
  const char* name = "checker_96x64_gray8";
  // BLOCK32, because the scratch rings are sized by the nominal block
  model::EncoderConfig config = lossless_config(bench.frame(name), 5, true);
  set_block_size(config, 0);
  std::vector<std::deque<FrameJob>> lanes(kChannels);
  lanes[0].push_back(bench.prepare(name, config, "ch0 one-sample blocks " + std::string(name), 0));
  const FrameJob& job = lanes[0].front();
  t.sim.check(job.expected.status == model::FrameStatus::kOk && largest_block_side(job) == 1 &&
                  Bench::frame_blocks(job) == job.expected.samples,
              "%s: the model codes %" PRId64 " blocks of up to %" PRId64 " samples a side for %" PRId64
              " samples, status %u %s",
              job.label.c_str(), Bench::frame_blocks(job), largest_block_side(job), job.expected.samples,
              job.expected_status, job.expected.reason.c_str());
  Traffic traffic;
  run_channels(t, lanes, &traffic);
  print_frame_cycles(traffic, lanes);
}

// Blocks of 4x4 on four channels, 5/3 and 9/7, with every write response 400 cycles late. A coder
// fetches such a block in a few cycles and its done report waits for the write responses, so
// many blocks are fetched between one block's last fetch and its done report. Every codestream
// must match the model, and the bench parses every block into exactly one packet of its channel's
// codestream. Channels 1 and 2 cut their blocks into jobs of about one plane.
constexpr uint32_t kPlaneJobCap = 20;

void small_blocks_case(Context& t) {
  Bench& bench = t.bench;
  fj::Sim<Top>& sim = t.sim;
  std::vector<std::deque<FrameJob>> lanes(kChannels);
  for (unsigned round = 0; round < 2; ++round) {
    {
      model::EncoderConfig config = lossless_config(bench.frame("testsrc2_96x64_rgb8"), 3, false);
      config.set_frame(32, 32);
      config.set_tile(32, 32);
      set_block_size(config, 2);
      lanes[0].push_back(bench.prepare("testsrc2_96x64_rgb8", config, "ch0 4x4 5/3 RCT testsrc2 32x32", 0));
    }
    {
      model::EncoderConfig config = lossless_config(bench.frame("mandelbrot_176x144_gray12"), 4, false);
      config.set_frame(48, 32);
      config.set_tile(48, 32);
      config.set_order(2, 2);
      set_block_size(config, 2);
      config.at(FJ_CFG_SCHED) |= kPlaneJobCap << FJ_CFG_SCHED_JOB_CAP_SHIFT;
      lanes[2].push_back(
          bench.prepare("mandelbrot_176x144_gray12", config, "ch2 4x4 5/3 mandelbrot 48x32 RPCL x2", 2));
    }
    // Channel 3 codes at 4:1, because the headers of its blocks alone would exceed a 10:1 budget
    const struct {
      unsigned channel;
      const char* frame;
      fj::lossy::Kind kind;
      unsigned levels;
      int64_t width;
      int64_t height;
      double ratio;
      uint32_t job_cap;
    } lossy_frames[] = {{1, "perlin_128x96_rgb8", fj::lossy::Kind::kIct, 3, 32, 32, 10, kPlaneJobCap},
                        {3, "zoneplate_256x160_gray10", fj::lossy::Kind::kGray, 5, 48, 32, 4, 0}};
    for (const auto& entry : lossy_frames) {
      fj::lossy::LossyCase lossy;
      lossy.frame = entry.frame;
      lossy.kind = entry.kind;
      lossy.levels = entry.levels;
      lossy.width = entry.width;
      lossy.height = entry.height;
      lossy.ratio = entry.ratio;
      const model::Frame& frame = bench.frame(entry.frame);
      model::EncoderConfig config = fj::lossy::lossy_config(frame, lossy);
      set_block_size(config, 2);
      config.at(FJ_CFG_SCHED) |= entry.job_cap << FJ_CFG_SCHED_JOB_CAP_SHIFT;
      // a loaded threshold that settles this frame, so the codestream does not depend on the frame before
      const int16_t threshold = fj::lossy::settled_threshold(model::frame_planes(frame, config), config);
      config.at(FJ_CFG_THRESHOLD) = FJ_CFG_THRESHOLD_LOAD_MASK | static_cast<uint16_t>(threshold);
      FrameJob job = bench.prepare(entry.frame, config,
                                   "ch" + std::to_string(entry.channel) + " 4x4 9/7 " + lossy.label(), entry.channel);
      expect_reconstruction(t, job);
      lanes[entry.channel].push_back(job);
    }
  }
  for (const std::deque<FrameJob>& lane : lanes)
    for (const FrameJob& job : lane)
      sim.check(job.expected.status == model::FrameStatus::kOk && largest_block_side(job) == 4,
                "%s: the model's largest block is %" PRId64 " samples a side, status %u %s", job.label.c_str(),
                largest_block_side(job), job.expected_status, job.expected.reason.c_str());

  fj::AxiMemConfig& memory = t.memory.config();
  const fj::AxiMemConfig saved = memory;
  memory.min_write_latency = 400;
  memory.max_write_latency = 400;
  Traffic traffic;
  run_channels(t, lanes, &traffic);
  memory = saved;
  print_frame_cycles(traffic, lanes);
}

}  // namespace

int main(int argc, char** argv) {
  fj::Sim<Top> sim("top_multi", argc, argv, 20000000);
  Top& top = sim.top();
  std::string folder = "dv/tests/cases/frames";
  std::string peak_folder = "dv/tests/cases/peak";
  sim.plusarg("frames", folder);
  sim.plusarg("peak", peak_folder);
  uint64_t short_only = 0;
  sim.plusarg("short", short_only);
  uint64_t filter97 = 1;
  sim.plusarg("irreversible", filter97);
  uint64_t tile_parts = 1;
  sim.plusarg("tile_parts", tile_parts);
  uint64_t channels = 0xff;
  sim.plusarg("channels", channels);

  Rig rig(sim);
  WriteWatch writes(top);
  sim.add(writes);
  sim.reset(10);

  Bench bench(sim, rig.memory, rig.axil, folder);
  Context context{sim, rig.memory, rig.axil, rig.watch, writes, bench, filter97 != 0, tile_parts != 0, channels};
  bench.start();
  set_all_rings(bench);

  // +variant=n runs one row of the variant table alone on channel 0, and +depth=n queues n small
  // frames on every channel, to cut down a failing case
  uint64_t variant = 0;
  uint64_t depth = 0;
  const std::string test = sim.test();
  if (sim.plusarg("depth", depth)) {
    std::vector<std::deque<FrameJob>> lanes(kChannels);
    for (unsigned c = 0; c < kChannels; ++c)
      for (uint64_t k = 0; k < depth; ++k)
        lanes[c].push_back(small_job(context, "checker_96x64_gray8", c, 2, false, 0, 48, 32));
    Traffic traffic;
    run_channels(context, lanes, &traffic);
  } else if (sim.plusarg("variant", variant)) {
    std::vector<std::deque<FrameJob>> lanes(kChannels);
    lanes[0].push_back(variant_job(context, kVariants[variant % kChannels], 0));
    Traffic traffic;
    run_channels(context, lanes, &traffic);
  } else if (short_only != 0 || test == "multi_short") {
    short_case(context, short_only == 0, peak_folder);
  } else if (test == "multi_mixed") {
    mixed_case(context);
  } else if (test == "multi_parts") {
    uint64_t part = UINT64_MAX;
    sim.plusarg("part", part);
    parts_case(context, part);
  } else if (test == "multi_features") {
    uint64_t feature = UINT64_MAX;
    sim.plusarg("feature", feature);
    features_case(context, feature);
  } else if (test == "multi_drops") {
    drop_case(context);
  } else if (test == "multi_isolation") {
    isolation_case(context);
  } else if (test == "multi_fairness") {
    fairness_case(context);
  } else if (test == "multi_throughput") {
    throughput_case(context);
  } else if (test == "multi_sample_blocks") {
    sample_blocks_case(context);
  } else if (test == "multi_small_blocks") {
    small_blocks_case(context);
  } else {
    sim.error("unknown test %s", test.c_str());
  }

  bench.report();
  return sim.finish();
}
