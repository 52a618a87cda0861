// Receiver of the activity monitor's job reports
#include "perf_jobs.h"

#include "Vfj_top__Dpi.h"

namespace fj::perf {

std::vector<CoderJob>& coder_jobs() {
  static std::vector<CoderJob> jobs;
  return jobs;
}

}  // namespace fj::perf

void fj_perf_job(int coder, int channel, int last_job, int work, long long issue_cycle, long long handoff_cycle,
                 long long seal_cycle, long long done_cycle, long long engine_cycles, long long symbols,
                 long long shared_cycles, int mismatch) {
  fj::perf::CoderJob job;
  job.coder = static_cast<unsigned>(coder);
  job.channel = static_cast<unsigned>(channel);
  job.last_job = last_job != 0;
  job.work = static_cast<uint32_t>(work);
  job.issue = static_cast<uint64_t>(issue_cycle);
  job.handoff = static_cast<uint64_t>(handoff_cycle);
  job.seal = static_cast<uint64_t>(seal_cycle);
  job.done = static_cast<uint64_t>(done_cycle);
  job.engine_cycles = static_cast<uint64_t>(engine_cycles);
  job.symbols = static_cast<uint64_t>(symbols);
  job.shared_cycles = static_cast<uint64_t>(shared_cycles);
  job.mismatch = mismatch != 0;
  fj::perf::coder_jobs().push_back(job);
}
