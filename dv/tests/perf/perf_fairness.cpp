// Fairness of coder work with the activity monitor, on the shared fairness load of multi_fairness
#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "../top/top_bench.h"
#include "perf_jobs.h"
#include "sim.h"
#include "verilated.h"

namespace {

using namespace fj::top;
using fj::perf::CoderJob;

constexpr double kLimit = 0.05;
constexpr unsigned kWindowBlocks = 256;

// One way to count a job's coder work
struct Measure {
  const char* name;
  uint64_t (*of)(const CoderJob&);
};

// Engine cycles decide; the other two are printed beside them
const Measure kMeasures[] = {
    {"engine cycles", [](const CoderJob& job) { return job.engine_cycles; }},
    {"cycles from issue to done", [](const CoderJob& job) { return job.done - job.issue; }},
    {"estimated work", [](const CoderJob& job) { return uint64_t{job.work}; }},
};

struct Shares {
  unsigned windows = 0;
  double whole[kChannels] = {};
  double lowest[kChannels] = {};
  double highest[kChannels] = {};
  double worst = 0;  // relative distance from the weight share
  unsigned worst_channel = 0;
  uint64_t worst_cycle = 0;
};

// Shares over the whole stretch, and over every run of consecutive done reports that holds the
// last jobs of exactly 256 blocks, starting at each job in turn
Shares shares(const std::vector<CoderJob>& jobs, const unsigned* weights, const Measure& measure) {
  Shares result;
  unsigned weight_sum = 0;
  for (unsigned c = 0; c < kChannels; ++c) weight_sum += weights[c];
  std::fill(std::begin(result.lowest), std::end(result.lowest), 1.0);

  uint64_t whole[kChannels] = {};
  uint64_t whole_total = 0;
  for (const CoderJob& job : jobs) {
    whole[job.channel % kChannels] += measure.of(job);
    whole_total += measure.of(job);
  }
  for (unsigned c = 0; c < kChannels; ++c)
    result.whole[c] = whole_total ? static_cast<double>(whole[c]) / static_cast<double>(whole_total) : 0;

  uint64_t work[kChannels] = {};
  uint64_t total = 0;
  unsigned blocks = 0;
  size_t end = 0;
  for (size_t begin = 0; begin < jobs.size(); ++begin) {
    while (end < jobs.size() && blocks < kWindowBlocks) {
      work[jobs[end].channel % kChannels] += measure.of(jobs[end]);
      total += measure.of(jobs[end]);
      blocks += jobs[end].last_job ? 1 : 0;
      ++end;
    }
    if (blocks < kWindowBlocks) break;
    ++result.windows;
    for (unsigned c = 0; c < kChannels; ++c) {
      const double share = total ? static_cast<double>(work[c]) / static_cast<double>(total) : 0;
      const double target = static_cast<double>(weights[c]) / weight_sum;
      result.lowest[c] = std::min(result.lowest[c], share);
      result.highest[c] = std::max(result.highest[c], share);
      const double distance = std::abs(share / target - 1);
      if (distance > result.worst) {
        result.worst = distance;
        result.worst_channel = c;
        result.worst_cycle = jobs[begin].done;
      }
    }
    work[jobs[begin].channel % kChannels] -= measure.of(jobs[begin]);
    total -= measure.of(jobs[begin]);
    blocks -= jobs[begin].last_job ? 1 : 0;
  }
  return result;
}

// Jobs done while every channel is backlogged: from the last channel's first issue to the first
// channel's last done report
void check_shares(fj::Sim<Top>& sim, const FairnessLoad& load) {
  const std::vector<CoderJob>& jobs = fj::perf::coder_jobs();
  uint64_t first[kChannels];
  uint64_t last[kChannels] = {};
  std::fill(std::begin(first), std::end(first), UINT64_MAX);
  unsigned mismatches = 0;
  for (const CoderJob& job : jobs) {
    first[job.channel % kChannels] = std::min(first[job.channel % kChannels], job.issue);
    last[job.channel % kChannels] = std::max(last[job.channel % kChannels], job.done);
    mismatches += job.mismatch ? 1 : 0;
  }
  const uint64_t region_start = *std::max_element(std::begin(first), std::end(first));
  const uint64_t region_end = *std::min_element(std::begin(last), std::end(last));
  std::vector<CoderJob> region;
  uint64_t engine = 0;
  uint64_t shared = 0;
  unsigned blocks = 0;
  for (const CoderJob& job : jobs) {
    if (job.issue < region_start || job.done > region_end) continue;
    region.push_back(job);
    engine += job.engine_cycles;
    shared += job.shared_cycles;
    blocks += job.last_job ? 1 : 0;
  }

  std::printf("fairness: %zu jobs reported, %zu frames of %" PRId64 " blocks; backlogged from cycle %" PRIu64
              " to %" PRIu64 ", %zu jobs of %u blocks\n",
              jobs.size(), load.total, load.blocks_per_frame, region_start, region_end, region.size(), blocks);
  sim.check(!jobs.empty(), "fairness: the monitor reported no coder job");
  sim.check(mismatches == 0, "fairness: %u done reports do not match the job the coder was given", mismatches);
  sim.check(shared == 0,
            "fairness: %" PRIu64 " of %" PRIu64 " engine cycles fall while a coder's engines hold two jobs, so their "
            "channel is not known",
            shared, engine);

  double weight_sum = 0;
  for (unsigned c = 0; c < kChannels; ++c) weight_sum += load.weights[c];
  for (const Measure& measure : kMeasures) {
    const Shares result = shares(region, load.weights, measure);
    std::printf("fairness: %s, %u windows of %u blocks\n", measure.name, result.windows, kWindowBlocks);
    std::printf("fairness:   channel weight  share%%  whole%%  lowest%%  highest%%\n");
    for (unsigned c = 0; c < kChannels; ++c)
      std::printf("fairness:   %7u %6u %7.2f %7.2f %8.2f %9.2f\n", c, load.weights[c],
                  100.0 * load.weights[c] / weight_sum, 100.0 * result.whole[c],
                  result.windows ? 100.0 * result.lowest[c] : 0.0, 100.0 * result.highest[c]);
    std::printf("fairness:   worst: channel %u (weight %u) %.2f%% off its weight share, in the window from cycle %" PRIu64
                "\n",
                result.worst_channel, load.weights[result.worst_channel], 100.0 * result.worst, result.worst_cycle);
    if (&measure != &kMeasures[0]) continue;
    sim.check(result.windows > 0, "fairness: the backlogged stretch holds fewer than %u blocks", kWindowBlocks);
    sim.check(result.worst <= kLimit, "fairness: channel %u is %.1f%% off its weight share of %s in a window of %u blocks",
              result.worst_channel, 100.0 * result.worst, measure.name, kWindowBlocks);
  }
}

}  // namespace

int main(int argc, char** argv) {
  fj::Sim<Top> sim("perf_fairness", argc, argv, 20000000);
  std::string folder = "dv/tests/cases/frames";
  sim.plusarg("frames", folder);

  Rig rig(sim);
  sim.reset(10);

  Bench bench(sim, rig.memory, rig.axil, folder);
  bench.start();
  set_all_rings(bench);

  const FairnessLoad load = fairness_load(bench);
  fj::perf::coder_jobs().clear();
  if (!bench.failed()) fairness_traffic(bench, load);
  if (!bench.failed()) check_shares(sim, load);

  bench.report();
  return sim.finish();
}
