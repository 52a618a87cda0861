// Coder jobs as the activity monitor reports them at their done reports
#pragma once

#include <cstdint>
#include <vector>

namespace fj::perf {

// Cycles count from the end of reset; a job that never asked for coded space has seal 0
struct CoderJob {
  unsigned coder = 0;
  unsigned channel = 0;
  bool last_job = false;
  uint32_t work = 0;
  uint64_t issue = 0;
  uint64_t handoff = 0;
  uint64_t seal = 0;
  uint64_t done = 0;
  uint64_t engine_cycles = 0;  // cycles in which an MQ engine of the coder took one of its symbols
  uint64_t symbols = 0;
  uint64_t shared_cycles = 0;  // engine cycles while the coder's next job was already handed over
  bool mismatch = false;       // the done report named another channel, or no job was held
};

// Every job in the order of its done report
std::vector<CoderJob>& coder_jobs();

}  // namespace fj::perf
