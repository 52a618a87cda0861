// fj_ingest with fj_mem against the memory model: every sample beat against the model
#include <cinttypes>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "Vfj_ingest_tb.h"
#include "axi_mem.h"
#include "fj_model_frame.h"
#include "fj_model_ingest.h"
#include "sim.h"
#include "tile_stimulus.h"
#include "verilated.h"

namespace {

using Top = Vfj_ingest_tb;
using fj::Rng;
using fj::Tick;
using namespace fj::frontend;
using JobPtr = std::shared_ptr<TileJob>;

unsigned frame_key(unsigned channel, unsigned context) { return channel * 2 + context; }

// Tile commands and sample beats out of fj_ingest, checked against the accepted tiles in order
class IngestMonitor : public fj::Agent {
 public:
  IngestMonitor(Top& top, fj::Checker& checker, Rng rng, std::vector<JobPtr>& accepted)
      : top_(top), checker_(checker), rng_(rng), accepted_(accepted) {}

  double sample_stall = 0.0;
  double tile_out_stall = 0.0;
  std::map<unsigned, unsigned> poison_pulses;  // by frame_key
  uint64_t samples_seen = 0;
  uint64_t last_sample_cycle = 0;

  size_t tiles_done() const { return sample_tile_; }
  void clear() {
    tile_out_next_ = 0;
    sample_tile_ = 0;
    poison_pulses.clear();
    samples_seen = 0;
  }

  void drive(const Tick& tick) override {
    (void)tick;
    top_.sample_ready = !rng_.chance(sample_stall);
    top_.tile_out_ready = !rng_.chance(tile_out_stall);
  }

  void commit(const Tick& tick) override {
    if (tick.in_reset) {
      if (tick.reset_cycles > 1)
        checker_.check(!top_.tile_in_ready && !top_.tile_out_valid && !top_.sample_valid && !top_.poison_valid,
                       "ingest: port active in reset (tile_in_ready=%d tile_out_valid=%d sample_valid=%d "
                       "poison_valid=%d)",
                       top_.tile_in_ready, top_.tile_out_valid, top_.sample_valid, top_.poison_valid);
      return;
    }

    if (top_.tile_out_valid && top_.tile_out_ready) {
      if (tile_out_next_ >= accepted_.size()) {
        checker_.error("ingest: tile_out with no tile command outstanding");
      } else {
        TileJob& job = *accepted_[tile_out_next_++];
        job.tile_out_seen = true;
        job.tile_out_cycle = tick.cycle;
        checker_.check(wide_words(top_.tile_out_bits) == job.command_bits,
                       "ingest: tile_out of tile %u (channel %u) differs from its tile command", job.tile_index,
                       job.channel);
      }
    }

    if (top_.sample_valid && top_.sample_ready) check_beat(tick);

    if (top_.poison_valid) ++poison_pulses[frame_key(top_.poison_channel, top_.poison_context)];
  }

  void reset() override { clear(); }

 private:
  void check_beat(const Tick& tick) {
    if (sample_tile_ >= accepted_.size()) {
      checker_.error("ingest: sample beat with no tile outstanding");
      return;
    }
    TileJob& job = *accepted_[sample_tile_];
    if (job.beats_seen == 0) {
      job.first_beat_cycle = tick.cycle;
      checker_.check(job.tile_out_seen, "ingest: tile %u (channel %u) sends samples before its tile_out",
                     job.tile_index, job.channel);
    }
    const size_t index = job.beats_seen++;
    const ExpectedBeat& expected = job.beats[index];
    const bool second_valid = top_.sample_second_valid;
    const int32_t first = sign_extend(top_.sample_first, kSampleW);
    const int32_t second = sign_extend(top_.sample_second, kSampleW);
    samples_seen += second_valid ? 2 : 1;
    last_sample_cycle = tick.cycle;

    const bool markers = second_valid == expected.second_valid && top_.sample_component == expected.component &&
                         bool(top_.sample_line_first) == expected.line_first &&
                         bool(top_.sample_line_last) == expected.line_last &&
                         bool(top_.sample_tile_last) == expected.tile_last;
    // a poisoned tile's values are free, only its shape is checked
    const bool values =
        job.poisoned || (first == expected.sample[0] && (!expected.second_valid || second == expected.sample[1]));
    checker_.check(markers && values,
                   "ingest: %s tile %u at (%" PRId64 ",%" PRId64 ") beat %zu, component %u line %" PRId64
                   " x %" PRId64 ": expected samples %d %d second_valid %d comp %u first %d last %d tile_last %d, "
                   "seen %d %d second_valid %d comp %u first %d last %d tile_last %d",
                   job.frame->frame.name.c_str(), job.tile_index, job.geometry.area.x0,
                   job.geometry.area.y0, index, expected.component, expected.y, expected.x, expected.sample[0],
                   expected.sample[1], expected.second_valid, expected.component, expected.line_first,
                   expected.line_last, expected.tile_last, first, second, second_valid, top_.sample_component,
                   top_.sample_line_first, top_.sample_line_last, top_.sample_tile_last);

    if (job.beats_seen == job.beats.size()) {
      job.last_beat_cycle = tick.cycle;
      ++sample_tile_;
    }
  }

  Top& top_;
  fj::Checker& checker_;
  Rng rng_;
  std::vector<JobPtr>& accepted_;
  size_t tile_out_next_ = 0;
  size_t sample_tile_ = 0;
};

struct Bench {
  fj::Sim<Top>& sim;
  fj::AxiMem& memory;
  TileDriver<Top>& driver;
  IngestMonitor& monitor;
  std::string folder;
  Rng rng;
  uint64_t next_base = 0x01000000;

  std::shared_ptr<PlacedFrame> frame(const FrameSetup& setup) {
    auto placed = place_frame(folder, setup);
    load_planes(*placed, memory, rng, next_base, 0x00400000);
    next_base += 0x01000000;
    // bit 0 of each stride at random; the samples stay at the even stride
    for (uint64_t& bit : placed->stride_bit0) bit = rng.below(2);
    return placed;
  }

  // Runs the tiles back to back; false if they did not all come out
  bool run(const std::vector<JobPtr>& jobs, const char* what, bool push = true) {
    uint64_t samples = 0;
    for (const JobPtr& job : jobs) {
      if (push) driver.push(job);
      samples += job->sample_count;
    }
    const uint64_t limit = 60000 + 5 * samples;
    const uint64_t start = sim.cycle();
    const bool done = sim.run_until([&] {
      return (driver.empty() && monitor.tiles_done() == driver.accepted.size() && memory.idle()) ||
             sim.cycle() - start > limit;
    });
    const bool complete = done && driver.empty() && monitor.tiles_done() == driver.accepted.size();
    sim.check(complete, "ingest: %s: %zu of %zu tiles complete after %" PRIu64 " cycles", what,
              monitor.tiles_done(), jobs.size(), sim.cycle() - start);
    // nothing more may come out
    sim.step(300);

    std::map<unsigned, unsigned> expected_poison;
    for (const JobPtr& job : jobs) {
      sim.check(job->tile_out_seen, "ingest: %s: tile %u has no tile_out", what, job->tile_index);
      if (job->poisoned) ++expected_poison[frame_key(job->channel, job->context)];
    }
    for (unsigned key = 0; key < 16; ++key) {
      const unsigned seen = monitor.poison_pulses.count(key) ? monitor.poison_pulses[key] : 0;
      const unsigned expected = expected_poison.count(key) ? expected_poison[key] : 0;
      sim.check(seen == expected, "ingest: %s: channel %u context %u: %u poison pulses, expected %u", what, key / 2,
                key % 2, seen, expected);
    }
    std::printf("ingest: %s: %zu tiles, %" PRIu64 " samples, %" PRIu64 " cycles\n", what, jobs.size(), samples,
                sim.cycle() - start);
    driver.accepted.clear();
    monitor.clear();
    return complete;
  }
};

FrameSetup setup_of(const char* source, int64_t xosiz, int64_t yosiz, int64_t width, int64_t height, int64_t xtsiz,
                    int64_t ytsiz, int64_t xtosiz, int64_t ytosiz, Format format, Mct mct, FilterCode filter) {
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
  setup.filter = filter;
  return setup;
}

void append(std::vector<JobPtr>& to, const std::vector<JobPtr>& from) { to.insert(to.end(), from.begin(), from.end()); }

// The fixed-point ICT of the model against the real-valued matrix, in integer units
void check_model_ict(fj::Checker& checker, Rng& rng) {
  for (int bits = 8; bits <= 12; bits += 2) {
    double worst = 0.0;
    for (int trial = 0; trial < 2000; ++trial) {
      fj::model::SampleArray c[3];
      int32_t rgb[3];
      for (int i = 0; i < 3; ++i) {
        c[i] = fj::model::SampleArray(fj::model::Rect{0, 0, 1, 1});
        rgb[i] = static_cast<int32_t>(rng.below(1u << bits)) - (1 << (bits - 1));
        c[i].values[0] = rgb[i];
      }
      fj::model::forward_ict_fixed(c[0], c[1], c[2], bits);
      const fj::model::RealPixel real = fj::model::forward_ict({double(rgb[0]), double(rgb[1]), double(rgb[2])});
      const double scale = std::ldexp(1.0, 18 - bits);
      worst = std::fmax(worst, std::fabs(c[0].values[0] / scale - real.c0));
      worst = std::fmax(worst, std::fabs(c[1].values[0] / scale - real.c1));
      worst = std::fmax(worst, std::fabs(c[2].values[0] / scale - real.c2));
    }
    checker.check(worst < 0.25, "model: fixed-point ICT at %d bits is %.3f off the real matrix", bits, worst);
  }
}

}  // namespace

int main(int argc, char** argv) {
  fj::Sim<Top> sim("ingest_unit", argc, argv, 3000000);
  Top& top = sim.top();
  std::string folder = "dv/tests/cases/frames";
  sim.plusarg("frames", folder);
  const bool throughput = fj::plusarg_flag(sim.context(), "throughput");
  // +short=1: one small tile, a reset in mid-tile and a tile from the first cycle after it
  uint64_t short_run = 0;
  sim.plusarg("short", short_run);

  fj::AxiMemConfig config;
  config.max_latency = 400;
  config.interleave_reads = sim.seed() % 2 == 0;
  config.clients.push_back({"ingest", 0, 15, 0, 0});

  fj::AxiMem memory(FJ_AXI_PORTS(top), sim.checker(), sim.rng().fork(1), config);
  TileDriver<Top> driver(top, sim.rng().fork(2));
  IngestMonitor monitor(top, sim.checker(), sim.rng().fork(3), driver.accepted);
  sim.add(driver);
  sim.add(monitor);
  sim.add(memory);
  Bench bench{sim, memory, driver, monitor, folder, sim.rng().fork(4)};

  Rng rng = sim.rng().fork(5);
  check_model_ict(sim.checker(), rng);
  sim.reset(10);

  // Cuts a tile of the frame in mid-traffic by a reset, then presents the next tile
  // in the first cycle after it
  bool ok = true;
  const auto reset_rounds = [&](const std::shared_ptr<PlacedFrame>& frame, unsigned rounds) {
    std::vector<JobPtr> batch;
    for (unsigned round = 0; round < rounds && ok; ++round) {
      batch = frame_tiles(frame, round, 0, 0, 0);
      driver.push(batch[0]);
      const uint64_t cut = 50 + rng.below(batch[0]->beats.size() - 100);
      sim.run_until([&] { return batch[0]->beats_seen >= cut; });
      sim.assert_reset();
      sim.step(rng.range(1, 6));
      driver.accepted.clear();
      batch = frame_tiles(frame, round + 1, 1, 0, 0);
      driver.push(batch[0]);
      sim.release_reset();
      const uint64_t released = sim.cycle();
      ok = bench.run({batch[0]}, "after reset", false);
      std::printf("ingest: reset round %u: cut after %" PRIu64 " beats, next tile valid from the first cycle "
                  "after reset, accepted %" PRIu64 " cycles later\n",
                  round, cut, batch[0]->accepted_cycle - released);
      sim.check(batch[0]->valid_cycle == released, "ingest: the tile was not presented in the first cycle after reset");
    }
  };

  if (short_run) {
    monitor.sample_stall = 0.3;
    monitor.tile_out_stall = 0.3;
    auto mono8 = bench.frame(
        setup_of("cellauto_128x96_gray8", 3, 5, 128, 96, 48, 40, 1, 2, kFormatMono, kMctNone, kFilter53));
    ok = bench.run({frame_tiles(mono8, 0, 0, 0, 0)[0]}, "short");
    reset_rounds(mono8, 1);
    return sim.finish();
  }

  if (throughput) {
    // two 512x288 RGB tiles back to back, RCT, no backpressure from the stream side
    auto frame = bench.frame(setup_of("testsrc2_352x288_rgb10", 0, 0, 1024, 288, 512, 288, 0, 0, kFormatYuv444,
                                      kMctRct, kFilter53));
    std::vector<JobPtr> jobs = frame_tiles(frame, 1, 0, 0, 0);
    const uint64_t start = sim.cycle();
    bench.run(jobs, "throughput");
    uint64_t samples = 0;
    for (const JobPtr& job : jobs) samples += job->sample_count;
    const uint64_t cycles = jobs.back()->last_beat_cycle - start + 1;
    std::printf("ingest rate: %" PRIu64 " samples in %" PRIu64 " cycles, %.3f samples per cycle over two 512x288 "
                "three-component tiles (latency 1 to 400)\n",
                samples, cycles, double(samples) / double(cycles));
    for (const JobPtr& job : jobs) {
      const uint64_t span = job->last_beat_cycle - job->first_beat_cycle + 1;
      std::printf("ingest rate: tile %u: %.3f samples per cycle from its first beat, first beat %" PRIu64
                  " cycles after its command\n",
                  job->tile_index, double(job->sample_count) / double(span),
                  job->first_beat_cycle - job->accepted_cycle);
    }
    return sim.finish();
  }

  // formats, depths and transforms, tiles at odd and even origins, back to back
  monitor.sample_stall = 0.3;
  monitor.tile_out_stall = 0.3;
  driver.gap = 0.1;
  std::vector<JobPtr> batch;
  {
    auto mono8 = bench.frame(
        setup_of("cellauto_128x96_gray8", 3, 5, 128, 96, 48, 40, 1, 2, kFormatMono, kMctNone, kFilter53));
    auto mono12 = bench.frame(
        setup_of("mandelbrot_176x144_gray12", 0, 0, 176, 144, 176, 144, 0, 0, kFormatMono, kMctNone, kFilter53));
    auto mono10_97 = bench.frame(
        setup_of("sierpinski_352x288_gray10", 7, 2, 200, 60, 67, 33, 0, 0, kFormatMono, kMctNone, kFilter97));
    auto rgb10 = bench.frame(
        setup_of("mandelbrot_96x64_rgb10", 2, 1, 96, 64, 40, 30, 1, 0, kFormatYuv444, kMctNone, kFilter53));
    auto rct12 = bench.frame(
        setup_of("smptebars_97x65_rgb12", 5, 3, 97, 65, 102, 68, 0, 0, kFormatYuv444, kMctRct, kFilter53));
    auto rct8 = bench.frame(
        setup_of("perlin_128x96_rgb8", 0, 0, 127, 96, 62, 96, 0, 0, kFormatYuv444, kMctRct, kFilter53));
    append(batch, frame_tiles(mono8, 0, 0, 0, 0));
    append(batch, frame_tiles(mono12, 1, 1, 0, 0));
    append(batch, frame_tiles(mono10_97, 2, 0, 0, 0));
    append(batch, frame_tiles(rgb10, 3, 1, 0, 0));
    append(batch, frame_tiles(rct12, 4, 0, 0, 0));
    append(batch, frame_tiles(rct8, 5, 1, 0, 0));
  }
  ok = bench.run(batch, "formats");

  // ICT with 9/7 at three depths, and 4:2:2 with odd image offsets and empty chroma
  monitor.sample_stall = 0.1;
  monitor.tile_out_stall = 0.6;
  driver.gap = 0.0;
  batch.clear();
  if (ok) {
    auto ict8 = bench.frame(
        setup_of("zoneplate_97x65_rgb8", 1, 1, 97, 65, 50, 40, 0, 0, kFormatYuv444, kMctIct, kFilter97));
    auto ict12 = bench.frame(
        setup_of("noise_128x96_rgb12", 6, 3, 128, 96, 134, 99, 0, 0, kFormatYuv444, kMctIct, kFilter97));
    auto ict10 = bench.frame(
        setup_of("lines_176x144_rgb10", 9, 4, 176, 144, 61, 77, 3, 1, kFormatYuv444, kMctIct, kFilter97));
    // tiles [3,33) [33,65) [65,97) [97,98): the last is one column at an odd x with no chroma
    auto yuv10 = bench.frame(
        setup_of("zoneplate_97x65_yuv422_10", 3, 0, 95, 65, 32, 65, 1, 0, kFormatYuv422, kMctNone, kFilter53));
    auto yuv12 = bench.frame(
        setup_of("yuvtestsrc_131x77_yuv422_12", 1, 2, 131, 77, 45, 30, 0, 1, kFormatYuv422, kMctNone, kFilter97));
    auto yuv8 = bench.frame(
        setup_of("testsrc2_512x288_yuv422_8", 0, 0, 300, 40, 150, 40, 0, 0, kFormatYuv422, kMctNone, kFilter53));
    append(batch, frame_tiles(ict8, 0, 1, 0, 0));
    append(batch, frame_tiles(ict12, 1, 0, 0, 0));
    append(batch, frame_tiles(ict10, 2, 1, 0, 0));
    append(batch, frame_tiles(yuv10, 6, 0, 0, 0));
    append(batch, frame_tiles(yuv12, 7, 1, 0, 0));
    append(batch, frame_tiles(yuv8, 7, 0, 0, 0));
    ok = bench.run(batch, "ict and 4:2:2");
  }

  // read errors: a poison pulse exactly for the tiles whose reads hit an error range
  monitor.sample_stall = 0.2;
  monitor.tile_out_stall = 0.2;
  batch.clear();
  if (ok) {
    auto frame = bench.frame(
        setup_of("gradients_256x160_rgb12", 0, 0, 256, 160, 128, 64, 0, 0, kFormatYuv444, kMctNone, kFilter53));
    batch = frame_tiles(frame, 0, 0, 0, 0);
    // one (channel, context) per tile, so every pulse names its tile
    for (size_t i = 0; i < batch.size(); ++i) {
      batch[i]->channel = static_cast<unsigned>(i / 2);
      batch[i]->context = static_cast<unsigned>(i % 2);
    }
    const struct {
      size_t tile;
      int component;
      fj::AxiResp resp;
    } hits[] = {{1, 1, fj::kAxiSlvErr}, {4, 0, fj::kAxiDecErr}, {5, 2, fj::kAxiSlvErr}};
    for (const auto& hit : hits) {
      TileJob& job = *batch[hit.tile];
      const fj::model::Rect& area = job.geometry.components[static_cast<size_t>(hit.component)].area;
      // a beat well inside the tile, so no other tile's line shares it
      const int64_t x = area.x0 + 16 + static_cast<int64_t>(rng.below(static_cast<uint64_t>(area.width() - 32)));
      const int64_t y = area.y0 + static_cast<int64_t>(rng.below(static_cast<uint64_t>(area.height())));
      const uint64_t address = sample_address(*frame, hit.component, x, y) & ~uint64_t{15};
      memory.config().errors.push_back({address, 16, hit.resp, true, false});
      job.poisoned = true;
    }
    ok = bench.run(batch, "read errors");
    memory.config().errors.clear();
  }

  // reset in mid-tile with the memory model, then a tile from the first cycle after reset
  if (ok) {
    auto frame = bench.frame(
        setup_of("lines_176x144_rgb10", 1, 1, 176, 144, 177, 145, 0, 0, kFormatYuv444, kMctRct, kFilter53));
    reset_rounds(frame, 3);
  }

  return sim.finish();
}
