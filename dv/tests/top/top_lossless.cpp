// fj_top end to end on channel 0: lossless frames against the encoder model and ffmpeg
#include <algorithm>
#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <string>
#include <vector>

#include "top_bench.h"
#include "top_rules.h"
#include "verilated.h"

namespace {

using namespace fj::top;

constexpr unsigned kChannel = 0;

// The frame of the short case, and a reset while it is in flight
struct Context {
  fj::Sim<Top>& sim;
  fj::AxiMem& memory;
  fj::AxilDriver& axil;
  AddressWatch& watch;
  Bench& bench;
};

void short_case(Context& t) {
  Bench& bench = t.bench;
  fj::Sim<Top>& sim = t.sim;
  const model::Frame& frame = bench.frame("checker_96x64_gray8");

  // a configuration the block refuses at frame start completes at once with CONFIG
  model::EncoderConfig refused = lossless_config(frame, 5, false);
  refused.set_format(0, static_cast<unsigned>(frame.planes[0].bits), 0, 6, false);
  FrameJob config_job = bench.prepare("checker_96x64_gray8", refused, "LEVELS 6, refused");
  sim.check(config_job.expected.status == model::FrameStatus::kConfig, "model: LEVELS 6 should give CONFIG");
  bench.run_one(config_job);

  bench.run_one(bench.prepare("checker_96x64_gray8", lossless_config(frame, 5, false), "short frame"));
  if (bench.failed()) return;

  // reset while a frame is in flight, then an access in the first cycle after it
  bench.reset_under_traffic(
      bench.prepare("checker_96x64_gray8", lossless_config(frame, 5, true), "interrupted by reset"), t.watch);
  bench.run_one(bench.prepare("checker_96x64_gray8", lossless_config(frame, 5, true), "after reset"));
}

// A crop of a test frame from its first sample, as one tile unless tiles are given
model::EncoderConfig crop_config(const model::Frame& frame, unsigned levels, bool block32, unsigned width,
                                 unsigned height, unsigned tile_width = 0, unsigned tile_height = 0) {
  model::EncoderConfig config = lossless_config(frame, levels, block32);
  config.set_frame(width, height);
  config.set_tile(tile_width ? tile_width : width, tile_height ? tile_height : height);
  return config;
}

// Outcomes and options the frame of the short case leaves out, on small crops: SLVERR, BUDGET, a ring
// that fills mid-tile, AXI errors on a pixel read and on a codestream write, 4:2:2 with tile-parts,
// and RCT at an odd image origin. The Verilator run takes them after the short case.
void short_extras(Context& t) {
  Bench& bench = t.bench;
  fj::Sim<Top>& sim = t.sim;
  const model::Frame& checker = bench.frame("checker_96x64_gray8");
  const model::Frame& rgb = bench.frame("testsrc2_96x64_rgb8");

  // a pop of the empty completion queue is refused and changes nothing
  if (!bench.failed()) {
    const uint32_t status = bench.read(channel_register(kChannel, FJ_CH_STATUS));
    bench.write(channel_register(kChannel, FJ_COMPL_POP), FJ_COMPL_POP_POP_MASK, fj::kAxiSlvErr);
    sim.check(bench.read(channel_register(kChannel, FJ_CH_STATUS)) == status, "CH_STATUS moved after a refused pop");
    sim.check(bench.read(channel_register(kChannel, FJ_COMPL_STATUS)) == 0, "completion queue after a refused pop");
  }

  // a budget below the headers
  if (!bench.failed()) {
    model::EncoderConfig config = crop_config(checker, 2, true, 16, 16);
    config.set_budget(32);
    FrameJob job = bench.prepare("checker_96x64_gray8", config, "crop budget below the headers");
    sim.check(job.expected.status == model::FrameStatus::kBudget, "model: budget 32 should give BUDGET");
    job.expected_status = kBudget;
    bench.run_one(job);
  }

  // two tiles, the ring room ends inside the second
  if (!bench.failed()) {
    const model::Frame& life = bench.frame("life_131x77_gray8");
    FrameJob job = bench.prepare("life_131x77_gray8", crop_config(life, 2, true, 32, 16, 16, 16),
                                 "crop ring fills mid-tile");
    const model::EncodedTile& second = job.expected.tiles.at(1);
    const uint32_t ring = round16(second.packet_offset + second.packet_bytes / 2) + 16;
    sim.check(round16(job.expected.codestream.size()) >= ring, "ring case: the frame would fit");
    bench.set_ring(ring);
    job.expected_status = kRing;
    bench.run_one(job);
    sim.check(bench.read(channel_register(kChannel, FJ_OUT_RING_WRPTR)) == 0, "RING drop moved the write pointer");
    bench.set_ring(kDefaultRing);
  }

  // SLVERR on a line of the second plane
  if (!bench.failed()) {
    FrameJob bad =
        bench.prepare("testsrc2_96x64_rgb8", crop_config(rgb, 2, false, 16, 16), "crop AXI error on pixels");
    t.memory.config().errors.push_back(
        fj::AxiErrorRange{bad.plane_address[1] + 8u * bad.stride[1], 32, fj::kAxiSlvErr, true, false});
    bad.expected_status = kAxi;
    bench.run_one(bad);
    t.memory.config().errors.clear();
  }

  // DECERR on the codestream writes
  if (!bench.failed()) {
    FrameJob lost = bench.prepare("checker_96x64_gray8", crop_config(checker, 2, false, 16, 16),
                                  "crop AXI error on the codestream");
    t.memory.config().errors.push_back(fj::AxiErrorRange{kOutBase, kDefaultRing, fj::kAxiDecErr, false, true});
    lost.expected_status = kAxi;
    bench.run_one(lost);
    t.memory.config().errors.clear();
  }

  // 4:2:2 in two LRCP tile-parts, one for each layer
  if (!bench.failed()) {
    const model::Frame& zone = bench.frame("zoneplate_97x65_yuv422_10");
    model::EncoderConfig config = crop_config(zone, 2, true, 16, 16);
    config.set_order(0, 2);
    config.set_tile_parts(true);
    FrameJob job = bench.prepare("zoneplate_97x65_yuv422_10", config, "crop 4:2:2 LRCP x2 parts");
    sim.check(job.expected.tile_part_count == 2, "%s: the model writes %" PRId64 " tile-parts", job.label.c_str(),
              job.expected.tile_part_count);
    bench.run_one(job);
  }

  // an image origin at (7, 5), so partial blocks start at odd positions
  if (!bench.failed()) {
    model::EncoderConfig config = lossless_config(rgb, 1, true, 24, 16, 7, 5);
    config.set_frame(24, 16);
    bench.run_one(bench.prepare("testsrc2_96x64_rgb8", config, "RCT odd origin"));
    sim.check(bench.read(channel_register(kChannel, FJ_OUT_RING_WRPTR)) == bench.write_pointer(),
              "write pointer after the frames that followed the drops");
  }
}

// Every frame kind and size of the test set, shared out over seeds 1 to 6 by samples, queued back
// to back. Frame i gets levels (i + seed) mod 6 and alternating block sizes; 4:2:2 frames are coded
// as their luma plane.
void frame_matrix(Context& t, const std::string& peak_folder) {
  constexpr uint64_t kSeeds = 6;
  Bench& bench = t.bench;
  fj::Sim<Top>& sim = t.sim;
  const uint64_t share = (sim.seed() + kSeeds - 1) % kSeeds;

  // largest first, each to the seed with the fewest samples so far
  const std::vector<std::string> names = model::list_test_frames("dv/tests/cases/frames");
  std::vector<int64_t> sizes;
  for (const std::string& name : names) {
    const model::Frame& frame = bench.frame(name);
    const bool chroma422 = frame.planes.size() == 3 && frame.geometry.components[1].xr == 2;
    int64_t samples = 0;
    for (size_t c = 0; c < (chroma422 ? 1 : frame.planes.size()); ++c)
      samples += frame.planes[c].width * frame.planes[c].height;
    sizes.push_back(samples);
  }
  const std::vector<size_t> mine = share_by_size(sizes, kSeeds, share);

  std::vector<FrameJob> jobs;
  for (size_t i : mine) {
    const model::Frame& frame = bench.frame(names[i]);
    const bool chroma422 = frame.planes.size() == 3 && frame.geometry.components[1].xr == 2;
    const unsigned levels = static_cast<unsigned>((i + sim.seed()) % 6);
    const bool block32 = (i / 2 + sim.seed()) % 2 != 0;
    jobs.push_back(bench.prepare(names[i], lossless_config(frame, levels, block32, 0, 0, 0, 0, 0, 0, chroma422),
                                 names[i] + (chroma422 ? " luma" : "") + " L" + std::to_string(levels) +
                                     (block32 ? " 32x32" : " 64x64")));
  }

  // one extra case per seed: multi-tile frames with odd origins (partial tiles and blocks), and
  // all-zero blocks beside blocks at the most planes the path reaches
  if (share == 0) {
    const model::Frame& life = bench.frame("life_131x77_gray8");
    jobs.push_back(bench.prepare("life_131x77_gray8", lossless_config(life, 3, true, 53, 41, 7, 5, 3, 2),
                                 "multi-tile odd origins life_131x77_gray8"));
  } else if (share == 1) {
    const model::Frame& zone = bench.frame("zoneplate_97x65_rgb8");
    jobs.push_back(bench.prepare("zoneplate_97x65_rgb8", lossless_config(zone, 4, false, 45, 37, 9, 3, 5, 1),
                                 "multi-tile odd origins zoneplate_97x65_rgb8"));
  } else if (share == 4) {
    const model::Frame& flat = bench.frame("max_131x77_rgb10");
    jobs.push_back(bench.prepare("max_131x77_rgb10", lossless_config(flat, 2, false, 70, 45, 13, 9, 0, 1),
                                 "multi-tile odd origins max_131x77_rgb10"));
  } else if (share == 5) {
    const model::Frame& checker = bench.frame("checker_97x65_rgb12");
    jobs.push_back(bench.prepare("checker_97x65_rgb12", lossless_config(checker, 5, true, 33, 29, 3, 7, 1, 2),
                                 "multi-tile odd origins checker_97x65_rgb12"));
  } else {
    const model::Frame& peak = bench.frame(peak_folder, "peak_97x65_rgb12");
    jobs.push_back(bench.prepare(peak, "peak_97x65_rgb12", lossless_config(peak, 5, share == 3),
                                 "zero blocks beside peak blocks"));
    bool beside = false;
    for (const model::EncodedTile& tile : jobs.back().expected.tiles) {
      int most = 0;
      int zero = 0;
      for (const model::EncodedBlock& block : tile.blocks) {
        most = std::max(most, block.planes);
        zero += block.planes == 0;
      }
      beside = beside || (most >= 15 && zero > 0);
    }
    sim.check(beside, "peak frame: the model has no 15-plane block beside an all-zero block");
  }

  int64_t samples = 0;
  for (const FrameJob& job : jobs) samples += job.expected.samples;
  std::printf("frame matrix share %" PRIu64 ": %zu frames, %" PRId64 " samples\n", share, jobs.size(), samples);
  bench.run_stream(jobs);
}

// Budget, ring, AXI-error and back-to-back cases on small frames
void corner_cases(Context& t) {
  Bench& bench = t.bench;
  fj::Sim<Top>& sim = t.sim;
  const model::Frame& checker = bench.frame("checker_96x64_gray8");
  const model::Frame& noise = bench.frame("noise_96x64_gray8");
  const model::Frame& rgb = bench.frame("testsrc2_96x64_rgb8");
  const model::EncoderConfig small = lossless_config(checker, 5, false);

  // back to back with a 12-bit noise frame among them
  {
    std::vector<FrameJob> jobs;
    const model::Frame& noise12 = bench.frame("noise_128x96_rgb12");
    jobs.push_back(bench.prepare("noise_128x96_rgb12", lossless_config(noise12, 5, false), "b2b 12-bit noise"));
    jobs.push_back(bench.prepare("checker_96x64_gray8", small, "b2b checker"));
    jobs.push_back(bench.prepare("testsrc2_96x64_rgb8", lossless_config(rgb, 2, true), "b2b testsrc2"));
    jobs.push_back(bench.prepare("noise_96x64_gray8", lossless_config(noise, 0, true), "b2b noise L0"));
    bench.run_stream(jobs);
  }

  // a budget below the headers, then a frame that must be correct
  if (!bench.failed()) {
    model::EncoderConfig config = lossless_config(rgb, 5, false);
    config.set_budget(100);
    FrameJob job = bench.prepare("testsrc2_96x64_rgb8", config, "budget below the headers");
    sim.check(job.expected.status == model::FrameStatus::kBudget, "model: budget 100 should give BUDGET");
    job.expected_status = kBudget;
    const uint32_t before = bench.read(channel_register(kChannel, FJ_OUT_RING_WRPTR));
    bench.run_one(job);
    sim.check(bench.read(channel_register(kChannel, FJ_OUT_RING_WRPTR)) == before,
              "BUDGET frame moved the write pointer");
    bench.run_one(bench.prepare("checker_96x64_gray8", small, "after BUDGET"));
  }

  // a ring that fills mid-tile: four tiles, the ring room ends inside the third
  if (!bench.failed()) {
    const model::Frame& tiles = bench.frame("mandelbrot_96x64_rgb10");
    FrameJob job = bench.prepare("mandelbrot_96x64_rgb10", lossless_config(tiles, 2, true, 48, 32, 0, 0, 0, 0),
                                 "ring fills mid-tile");
    const model::EncodedTile& third = job.expected.tiles.at(2);
    const uint32_t room = round16(third.packet_offset + third.packet_bytes / 2);
    const uint32_t ring = room + 16;
    sim.check(round16(job.expected.codestream.size()) >= ring, "ring case: the frame would fit");
    bench.set_ring(ring);
    job.expected_status = kRing;
    bench.run_one(job);
    sim.check(bench.read(channel_register(kChannel, FJ_OUT_RING_WRPTR)) == 0, "RING drop moved the write pointer");
    bench.run_one(bench.prepare("checker_96x64_gray8", small, "after the mid-tile drop"));
    sim.check(bench.read(channel_register(kChannel, FJ_OUT_RING_WRPTR)) == bench.write_pointer(),
              "write pointer after the frame that followed the drop");
  }

  // a held-full ring: with the read pointer left at 0, B would end exactly on it, so it is dropped
  if (!bench.failed()) {
    FrameJob first = bench.prepare("checker_96x64_gray8", small, "held ring A");
    FrameJob second = bench.prepare("noise_96x64_gray8", lossless_config(noise, 2, false), "held ring B, no room");
    const uint32_t size_a = round16(first.expected.codestream.size());
    const uint32_t size_b = round16(second.expected.codestream.size());
    bench.set_ring(size_a + size_b);
    bench.service().hold(kChannel, true);
    bench.run_one(first);
    second.expected_status = kRing;
    bench.run_one(second);
    sim.check(bench.read(channel_register(kChannel, FJ_OUT_RING_WRPTR)) == size_a,
              "held ring: drop moved the write pointer");
    sim.check(bench.read(channel_register(kChannel, FJ_OUT_RING_RDPTR)) == 0, "held ring: read pointer moved");

    // released, B fits up to the ring end and A wraps to the start
    bench.service().hold(kChannel, false);
    bench.run_one(bench.prepare("noise_96x64_gray8", lossless_config(noise, 2, false), "B after the release"));
    bench.run_one(bench.prepare("checker_96x64_gray8", small, "A wrapped"));
    sim.check(bench.read(channel_register(kChannel, FJ_OUT_RING_WRPTR)) == size_a, "write pointer after the wrap");
    bench.set_ring(kDefaultRing);
  }

  // injected AXI errors on a pixel read, then on a codestream write, each followed by a good frame
  if (!bench.failed()) {
    FrameJob bad = bench.prepare("testsrc2_96x64_rgb8", lossless_config(rgb, 5, false), "AXI error on pixels");
    t.memory.config().errors.push_back(
        fj::AxiErrorRange{bad.plane_address[1] + 64u * 20u, 256, fj::kAxiSlvErr, true, false});
    bad.expected_status = kAxi;
    bench.run_one(bad);
    t.memory.config().errors.clear();
    bench.run_one(bench.prepare("testsrc2_96x64_rgb8", lossless_config(rgb, 5, false), "after the pixel error"));

    FrameJob lost = bench.prepare("checker_96x64_gray8", small, "AXI error on the codestream");
    t.memory.config().errors.push_back(fj::AxiErrorRange{kOutBase, kDefaultRing, fj::kAxiDecErr, false, true});
    lost.expected_status = kAxi;
    bench.run_one(lost);
    t.memory.config().errors.clear();
    bench.run_one(bench.prepare("checker_96x64_gray8", small, "after the write error"));
  }

  // the reversible path needs GUARD 2 or more, so GUARD 1 is refused at frame start
  if (!bench.failed()) {
    model::EncoderConfig refused = small;
    refused.at(FJ_CFG_QUANT) = 1;
    FrameJob job = bench.prepare("checker_96x64_gray8", refused, "GUARD 1, refused");
    sim.check(job.expected.status == model::FrameStatus::kConfig, "model: GUARD 1 should give CONFIG");
    bench.run_one(job);
    bench.run_one(bench.prepare("checker_96x64_gray8", small, "after the CONFIG frame"));
  }
}

// Budgets between the fixed costs and the full size: the kept passes, the bytes and the budget
void trimmed_budgets(Context& t) {
  Bench& bench = t.bench;
  fj::Sim<Top>& sim = t.sim;
  const char* names[] = {"testsrc2_96x64_rgb8", "zoneplate_97x65_rgb8", "noise_96x64_gray8"};
  for (const char* name : names) {
    if (bench.failed()) return;
    const model::Frame& frame = bench.frame(name);
    model::EncoderConfig config = lossless_config(frame, 3, sim.seed() % 2 == 0);
    if (std::strcmp(name, "zoneplate_97x65_rgb8") == 0) config = lossless_config(frame, 3, false, 48, 33, 0, 0, 0, 0);
    const FrameJob full = bench.prepare(name, config, std::string(name) + " untrimmed");
    const int64_t floor_bytes =
        full.expected.fixed_bytes + (full.expected.rate.empty_units + model::kUnitsPerByte - 1) / model::kUnitsPerByte;
    const int64_t top = static_cast<int64_t>(full.expected.codestream.size());
    const int64_t budgets[] = {floor_bytes, floor_bytes + (top - floor_bytes) / 4,
                               floor_bytes + static_cast<int64_t>(sim.rng().below(static_cast<uint64_t>(top - floor_bytes)))};
    for (int64_t budget : budgets) {
      config.set_budget(static_cast<uint32_t>(budget));
      FrameJob job = bench.prepare(name, config, std::string(name) + " budget " + std::to_string(budget));
      job.decode = job.expected.rate.trimmed ? DecodeCheck::kDecodes : DecodeCheck::kExact;
      bench.run_one(job);
    }
  }
}

}  // namespace

int main(int argc, char** argv) {
  fj::Sim<Top> sim("top_lossless", argc, argv, 40000000);
  std::string folder = "dv/tests/cases/frames";
  std::string peak_folder = "dv/tests/cases/peak";
  sim.plusarg("frames", folder);
  sim.plusarg("peak", peak_folder);
  uint64_t short_only = 0;
  sim.plusarg("short", short_only);

  Rig rig(sim);
  sim.reset(10);

  Bench bench(sim, rig.memory, rig.axil, folder);
  Context context{sim, rig.memory, rig.axil, rig.watch, bench};
  bench.start();

  const std::string test = sim.test();
  if (short_only != 0 || test == "top_short") {
    short_case(context);
    if (short_only == 0) short_extras(context);
  } else if (test == "top_lossless") {
    frame_matrix(context, peak_folder);
  } else if (test == "top_corners") {
    corner_cases(context);
  } else if (test == "top_trim") {
    trimmed_budgets(context);
  } else if (test == "top_rules") {
    rule_cases(sim, rig.memory, bench);
  } else {
    sim.error("unknown test %s", test.c_str());
  }

  bench.report();
  return sim.finish();
}
