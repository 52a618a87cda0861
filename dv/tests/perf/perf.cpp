// Whole-block throughput with the activity monitor: frames queued back to back on one or four channels
#include <algorithm>
#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "../top/lossy_cases.h"
#include "../top/top_bench.h"
#include "verilated.h"

namespace {

using namespace fj::top;
using namespace fj::lossy;

constexpr double kTargetSamplesPerCycle = 1.75;
constexpr double kRatio = 10;
constexpr unsigned kLevels = 5;

// Frames of equal size, so that equal-weight channels finish together
const std::vector<std::string> kFrames = {"perlin_128x96_rgb8", "flatdev_128x96_rgb12"};

struct Run {
  bool irreversible = false;
  unsigned channels = 4;
  unsigned frames_per_channel = 2;
  bool target = false;
  unsigned common_cap = 2;
  unsigned job_cap = 0;
};

// Register values of a frame at 10:1: ICT for 9/7, RCT for 5/3
model::EncoderConfig frame_config(Bench& bench, const Run& run, const std::string& name) {
  const model::Frame& frame = bench.frame(name);
  model::EncoderConfig config;
  if (run.irreversible) {
    config = lossy_config(frame, LossyCase{name, Kind::kIct, kLevels, false, Steps::kWeighted, kRatio, 1});
  } else {
    config = lossless_config(frame, kLevels, false);
    config.set_budget(ratio_budget(config, kRatio));
  }
  config.at(FJ_CFG_SCHED) = 1u << FJ_CFG_SCHED_WEIGHT_SHIFT | run.common_cap << FJ_CFG_SCHED_COMMON_CAP_SHIFT |
                            run.job_cap << FJ_CFG_SCHED_JOB_CAP_SHIFT;
  return config;
}

// A frame with the threshold the channel's adaptation gives it
FrameJob prepare_frame(Bench& bench, const Run& run, const std::string& name, unsigned channel,
                       ThresholdTrack& track, unsigned index) {
  const std::string label = "ch" + std::to_string(channel) + " " + name + " #" + std::to_string(index);
  const model::EncoderConfig config = frame_config(bench, run, name);
  FrameJob job = bench.prepare_tracked(name, config, label, channel, track);
  if (job.expected.status != model::FrameStatus::kOk)
    bench.fail("%s: the model ends the frame with status %u", label.c_str(), job.expected_status);
  else if (!run.irreversible)
    job.decode = job.expected.rate.trimmed ? DecodeCheck::kDecodes : DecodeCheck::kExact;
  return job;
}

// Every channel's frames pushed in turn, at most three in flight on a channel, then drained
void measure(Bench& bench, const Run& run) {
  fj::Sim<Top>& sim = bench.sim();
  std::vector<std::vector<FrameJob>> jobs(run.channels);
  int64_t samples = 0;
  for (unsigned channel = 0; channel < run.channels && !bench.failed(); ++channel) {
    if (channel != 0) bench.set_ring(kDefaultRing, channel);
    // the run starts at the threshold that settles on the channel's first frame
    const std::string& first = kFrames[channel % kFrames.size()];
    const model::EncoderConfig start_config = frame_config(bench, run, first);
    ThresholdTrack track(settled_threshold(model::frame_planes(bench.frame(first), start_config), start_config));
    for (unsigned index = 0; index < run.frames_per_channel; ++index) {
      const std::string& name = kFrames[(channel + index) % kFrames.size()];
      jobs[channel].push_back(prepare_frame(bench, run, name, channel, track, index));
      samples += jobs[channel].back().expected.samples;
    }
  }
  if (bench.failed()) return;

  const uint64_t start = sim.cycle();
  uint32_t tag = 0;
  for (unsigned index = 0; index < run.frames_per_channel && !bench.failed(); ++index) {
    for (unsigned channel = 0; channel < run.channels && !bench.failed(); ++channel) {
      const FrameJob& job = jobs[channel][index];
      while (bench.outstanding(channel) >= kQueueDepth - 1 &&
             bench.finish_next(channel, Bench::frame_cycle_limit(job) * run.channels, &tag)) {
      }
      if (!bench.failed()) bench.push(job);
    }
  }
  for (unsigned channel = 0; channel < run.channels; ++channel)
    while (bench.outstanding(channel) != 0 && bench.finish_next(channel, 4000000, &tag)) {
    }
  if (bench.failed()) return;

  uint64_t end = start;
  for (const FrameResult& result : bench.results()) end = std::max(end, result.cycle);
  const unsigned frames = run.channels * run.frames_per_channel;
  sim.check(bench.results().size() == frames, "%zu good frames of %u", bench.results().size(), frames);
  const double rate = static_cast<double>(samples) / static_cast<double>(std::max<uint64_t>(end - start, 1));
  std::printf("throughput: %s, %u channels, COMMON_CAP %u, JOB_CAP %u, %u frames, %" PRId64 " input samples in %" PRIu64
              " cycles, %.3f samples per cycle (first push to last completion)\n",
              run.irreversible ? "9/7" : "5/3", run.channels, run.common_cap, run.job_cap, frames, samples, end - start,
              rate);
  for (const FrameResult& result : bench.results())
    std::printf("frame %s: %u of %u bytes, done %" PRIu64 " cycles after the first push\n", result.label.c_str(),
                result.length, result.budget, result.cycle - start);
  if (run.target)
    sim.check(rate >= kTargetSamplesPerCycle, "%.3f input samples per cycle, the target is %.2f", rate,
              kTargetSamplesPerCycle);
}

}  // namespace

int main(int argc, char** argv) {
  fj::Sim<Top> sim("perf", argc, argv, 20000000);
  std::string folder = "dv/tests/cases/frames";
  sim.plusarg("frames", folder);
  uint64_t frames_per_channel = 2;
  sim.plusarg("frames_per_channel", frames_per_channel);

  Rig rig(sim);
  sim.reset(10);

  Bench bench(sim, rig.memory, rig.axil, folder);
  bench.start();

  Run run;
  run.frames_per_channel = static_cast<unsigned>(frames_per_channel);
  const std::string test = sim.test();
  if (test == "perf_lossless4") {
  } else if (test == "perf_lossless1") {
    run.channels = 1;
    run.frames_per_channel = 3 * run.frames_per_channel / 2;
  } else if (test == "perf_lossy4") {
    run.irreversible = true;
    run.target = true;
  } else if (test == "perf_lossy1") {
    run.irreversible = true;
    run.channels = 1;
    run.frames_per_channel = 3 * run.frames_per_channel / 2;
  } else {
    sim.error("unknown test %s", test.c_str());
  }
  // the eight common slots shared out equally unless a cap is given
  uint64_t common_cap = 8 / run.channels;
  uint64_t job_cap = 0;
  sim.plusarg("common_cap", common_cap);
  sim.plusarg("job_cap", job_cap);
  run.common_cap = static_cast<unsigned>(std::min<uint64_t>(common_cap, 8));
  run.job_cap = static_cast<unsigned>(std::min<uint64_t>(job_cap, 65535));
  if (!bench.failed()) measure(bench, run);

  bench.report();
  return sim.finish();
}
