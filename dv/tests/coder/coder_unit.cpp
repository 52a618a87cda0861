// Block coders (fj_t1 and fj_mq) against the block coder model, with the testbench as
// scheduler, slot storage and memory
#include <algorithm>
#include <array>
#include <cmath>
#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <type_traits>
#include <vector>

#include "Vfj_coder_tb.h"
#include "fj_model_t1.h"
#include "fj_model_t1dec.h"
#include "sim.h"
#include "verilated.h"

namespace {

using fj_model::CodeBlock;
using fj_model::CodedPass;
using fj_model::Orientation;

constexpr int kCoders = 6;
constexpr int kLanes = 46;
constexpr int kEngines = 8;
constexpr int kSlots = 24;
constexpr int kSlotWords = 2048;
constexpr int kSlotLatency = 3;
constexpr int kSlotWordBits = 39;
constexpr int kSlotAddrBits = 11;
constexpr int kSlotBits = 5;
constexpr int kJobBits = 160;
constexpr int kSymbolBits = 6;
constexpr int kStatBits = 37;
constexpr int kChannels = 8;
constexpr int kRecordBytes = 512;
constexpr int kRecordJobOffset = 16;
constexpr int kRecordPassOffset = 80;
constexpr int kRecordReservedOffset = 448;
constexpr int kBufferPages = 12 * 1024 / 64;
constexpr int kPageBytes = 64;
constexpr int kEventCoderOverflow = 5;
constexpr uint64_t kMemBytes = 32ull << 20;
constexpr uint64_t kCodedBase = 0x00400000;
constexpr uint64_t kRecordBase = 0x00010000;
constexpr uint64_t kStallCycles = 200000;
constexpr int kAbandoned = -2;  // owner of writes and allocations of a job cut by a reset

// Bit fields of the flat ports, narrow or wide
template <class T>
uint64_t get_bits(const T& port, int lsb, int width) {
  if constexpr (std::is_integral_v<T>) {
    const uint64_t value = static_cast<uint64_t>(port) >> lsb;
    return width >= 64 ? value : value & ((1ull << width) - 1);
  } else {
    uint64_t value = 0;
    for (int bit = 0; bit < width; bit++) {
      const int src = lsb + bit;
      value |= static_cast<uint64_t>((port[src / 32] >> (src % 32)) & 1u) << bit;
    }
    return value;
  }
}

template <class T>
void put_bits(T& port, int lsb, int width, uint64_t value) {
  if constexpr (std::is_integral_v<T>) {
    const uint64_t mask = (width >= 64 ? ~0ull : ((1ull << width) - 1)) << lsb;
    port = static_cast<T>((static_cast<uint64_t>(port) & ~mask) | ((value << lsb) & mask));
  } else {
    for (int bit = 0; bit < width; bit++) {
      const int dst = lsb + bit;
      const uint32_t v = (value >> bit) & 1u;
      port[dst / 32] = (port[dst / 32] & ~(1u << (dst % 32))) | (v << (dst % 32));
    }
  }
}

uint64_t align16(uint64_t value) { return (value + 15) & ~15ull; }

// job_t of fj_pkg, field offsets from the LSB
struct Job {
  uint32_t channel = 0;
  uint32_t context_id = 0;
  uint32_t tile_index = 0;
  uint32_t block_index = 0;
  uint32_t slot = 0;
  uint32_t tag = 0;
  uint32_t band = 0;
  uint32_t width = 0;
  uint32_t height = 0;
  uint32_t num_planes = 0;
  uint32_t zero_planes = 0;
  uint32_t job_index = 0;
  uint32_t last_job = 0;
  uint32_t top_plane = 0;
  uint32_t plane_count = 0;
  uint32_t layer_passes[4] = {0, 0, 0, 0};
  uint32_t work = 0;
  uint32_t record_addr = 0;

  bool operator==(const Job& other) const {
    return channel == other.channel && context_id == other.context_id &&
           tile_index == other.tile_index && block_index == other.block_index &&
           slot == other.slot && tag == other.tag && band == other.band && width == other.width &&
           height == other.height && num_planes == other.num_planes &&
           zero_planes == other.zero_planes && job_index == other.job_index &&
           last_job == other.last_job && top_plane == other.top_plane &&
           plane_count == other.plane_count && layer_passes[0] == other.layer_passes[0] &&
           layer_passes[1] == other.layer_passes[1] && layer_passes[2] == other.layer_passes[2] &&
           layer_passes[3] == other.layer_passes[3] && work == other.work &&
           record_addr == other.record_addr;
  }
};

struct JobField {
  int lsb;
  int width;
};

// record_addr, work, layer_passes, plane_count, top_plane, last_job, job_index,
// zero_planes, num_planes, height, width, band, tag, slot, block_index, tile_index,
// context_id, channel
constexpr JobField kRecordAddr{0, 32}, kWork{32, 16}, kLayerPasses{48, 6}, kPlaneCount{72, 5},
    kTopPlane{77, 5}, kLastJob{82, 1}, kJobIndex{83, 5}, kZeroPlanes{88, 5}, kNumPlanes{93, 5},
    kHeight{98, 7}, kWidth{105, 7}, kBand{112, 2}, kTag{114, 5}, kSlot{119, 5}, kBlockIndex{124, 16},
    kTileIndex{140, 16}, kContextId{156, 1}, kChannel{157, 3};
constexpr int kBlockTags = 30;

template <class T>
void put_job(T& port, int base, const Job& job) {
  auto put = [&](JobField field, uint64_t value) { put_bits(port, base + field.lsb, field.width, value); };
  put(kRecordAddr, job.record_addr);
  put(kWork, job.work);
  for (int layer = 0; layer < 4; layer++)
    put_bits(port, base + kLayerPasses.lsb + 6 * layer, 6, job.layer_passes[layer]);
  put(kPlaneCount, job.plane_count);
  put(kTopPlane, job.top_plane);
  put(kLastJob, job.last_job);
  put(kJobIndex, job.job_index);
  put(kZeroPlanes, job.zero_planes);
  put(kNumPlanes, job.num_planes);
  put(kHeight, job.height);
  put(kWidth, job.width);
  put(kBand, job.band);
  put(kTag, job.tag);
  put(kSlot, job.slot);
  put(kBlockIndex, job.block_index);
  put(kTileIndex, job.tile_index);
  put(kContextId, job.context_id);
  put(kChannel, job.channel);
}

template <class T>
Job get_job(const T& port, int base) {
  auto get = [&](JobField field) {
    return static_cast<uint32_t>(get_bits(port, base + field.lsb, field.width));
  };
  Job job;
  job.record_addr = get(kRecordAddr);
  job.work = get(kWork);
  for (int layer = 0; layer < 4; layer++)
    job.layer_passes[layer] = static_cast<uint32_t>(get_bits(port, base + kLayerPasses.lsb + 6 * layer, 6));
  job.plane_count = get(kPlaneCount);
  job.top_plane = get(kTopPlane);
  job.last_job = get(kLastJob);
  job.job_index = get(kJobIndex);
  job.zero_planes = get(kZeroPlanes);
  job.num_planes = get(kNumPlanes);
  job.height = get(kHeight);
  job.width = get(kWidth);
  job.band = get(kBand);
  job.slot = get(kSlot);
  job.tag = get(kTag);
  job.block_index = get(kBlockIndex);
  job.tile_index = get(kTileIndex);
  job.context_id = get(kContextId);
  job.channel = get(kChannel);
  return job;
}

std::string job_text(const Job& job) {
  char text[200];
  std::snprintf(text, sizeof(text), "block %u (%ux%u band %u planes %u) job %u%s planes %u..%u slot %u",
                job.block_index, job.width, job.height, job.band, job.num_planes, job.job_index,
                job.last_job ? " last" : "", job.top_plane, job.top_plane + 1 - job.plane_count,
                job.slot);
  return text;
}

// Block passes of a job: the top plane has its cleanup pass only
int first_pass_of(int planes, int top_plane) {
  return top_plane == planes - 1 ? 0 : 3 * (planes - 1 - top_plane) - 2;
}

int passes_of_job(int planes, int top_plane, int plane_count) {
  if (plane_count == 0) return 0;
  return 3 * plane_count - (top_plane == planes - 1 ? 2 : 0);
}

// Workload

enum class Kind { kZero, kSparse, kNoise, kLaplace, kFlatOne, kFlatConst, kFull16, kRampPlanes };

const char* kind_name(Kind kind) {
  switch (kind) {
    case Kind::kZero: return "zero";
    case Kind::kSparse: return "sparse";
    case Kind::kNoise: return "noise";
    case Kind::kLaplace: return "laplace";
    case Kind::kFlatOne: return "flat-one";
    case Kind::kFlatConst: return "flat-const";
    case Kind::kFull16: return "full16";
    case Kind::kRampPlanes: return "ramp";
  }
  return "?";
}

enum class Split { kWhole, kGroups, kSingle, kTruncated };

struct JobResult {
  bool done = false;
  bool fetched = false;  // its last fetch was reported
  bool error = false;
  uint64_t accept_cycle = 0;
  uint64_t scan_end_cycle = 0;
  uint64_t done_cycle = 0;
  int coder = -1;
  int kept = 0;
  int prefix = 0;  // kept passes before the first dropped one
  bool overflow = false;
  std::vector<int> lengths;  // recorded lengths of the kept passes
  std::vector<int> kept_passes;
};

struct Block {
  int id = 0;
  Kind kind = Kind::kZero;
  CodeBlock code;
  int planes = 0;
  fj_model::CodedBlock coded;
  std::vector<Job> jobs;
  std::vector<JobResult> results;
  int coded_passes = 0;
  size_t next_job = 0;
  bool job_in_flight = false;  // its next job waits for the last fetch of the one before
  bool finished = false;
  bool error = false;
  bool overflow = false;
  int slot = -1;
  int perf_set = -1;  // throughput set of the block, or none
};

// Per-job expectations built from the model
struct Expected {
  int first_pass = 0;
  int count = 0;
};

Expected expected_of(const Block& block, const Job& job) {
  Expected e;
  e.first_pass = job.plane_count ? first_pass_of(block.planes, static_cast<int>(job.top_plane)) : 0;
  e.count = passes_of_job(block.planes, static_cast<int>(job.top_plane), static_cast<int>(job.plane_count));
  return e;
}

// One write burst seen on the client port
struct Burst {
  int tag = 0;
  uint64_t addr = 0;
  int beats = 0;
  int beats_done = 0;
  bool error = false;
  bool responded = false;
  uint64_t response_cycle = 0;
  uint64_t due = 0;
  int owner_block = -1;
  int owner_job = -1;
  // job whose record fields the burst's data wrote, where its data has reached one
  int writer_block = -1;
  int writer_job = -1;
};

struct AllocEntry {
  uint64_t addr = 0;
  uint32_t channel = 0;
  uint32_t tile = 0;
  uint64_t bytes = 0;
  uint64_t span = 0;
  int owner_block = -1;
  int owner_job = -1;
};

struct Settings {
  double job_rate = 0.7;
  double aw_ready = 0.7;
  double w_ready = 0.8;
  double alloc_ready = 0.6;
  double done_ready = 0.6;
  int alloc_delay_max = 24;
  int b_delay_max = 40;
  double b_error = 0.0;
  bool perf = false;
  int blocks_at_once = 1 << 30;
  bool one_job_per_coder = false;
  bool trace_jobs = false;
  int dump_limit = 8;
  int buffer_pages = kBufferPages;
  bool in_order = false;  // blocks are given in their order, not picked at random
  int coders = kCoders;   // jobs go to the first coders only
};

class Bench : public fj::Agent {
 public:
  Bench(fj::Sim<Vfj_coder_tb>& sim, std::vector<Block>& blocks, const Settings& settings)
      : sim_(sim), top_(sim.top()), blocks_(blocks), settings_(settings),
        rng_(sim.rng().fork(11)), memory_(kMemBytes) {
    for (auto& byte : memory_) byte = static_cast<uint8_t>(rng_.next());
    for (auto& slot : slots_) slot.assign(kSlotWords, 0);
    slot_owner_.fill(-1);
    for (int c = 0; c < kCoders; c++) presented_[c] = -1;
    coded_next_ = kCodedBase;
  }

  uint64_t jobs_done() const { return jobs_done_; }

  bool all_finished() const {
    for (const Block& block : blocks_)
      if (!block.finished) return false;
    return true;
  }

  // Slot storage with garbage outside the block
  void load_slot(Block& block, int slot) {
    std::vector<uint64_t>& words = slots_[slot];
    for (auto& word : words) word = rng_.next() & ((1ull << kSlotWordBits) - 1);
    const int width = block.code.width;
    const int height = block.code.height;
    for (int stripe = 0; stripe < 16; stripe++) {
      for (int column = 0; column < width; column++) {
        for (int half = 0; half < 2; half++) {
          const int row = stripe * 4 + half * 2;
          if (row >= height) continue;
          uint64_t& word = words[(stripe * 64 + column) * 2 + half];
          word &= ~(0x1full << 34);
          for (int pair = 0; pair < 2; pair++) {
            if (row + pair >= height) continue;
            const int32_t value = block.code.coefficients[(row + pair) * width + column];
            const uint64_t coef = (value < 0 ? (1ull << 16) : 0) | static_cast<uint64_t>(value < 0 ? -value : value);
            word &= ~(0x1ffffull << (17 * pair));
            word |= coef << (17 * pair);
          }
        }
      }
    }
  }

  void drive(const fj::Tick& tick) override {
    drive_jobs(tick);
    drive_slots(tick);
    drive_memory(tick);
    drive_alloc(tick);
    top_.alloc_done_ready = !tick.in_reset && rng_.chance(settings_.done_ready);
  }

  void commit(const fj::Tick& tick) override {
    if (tick.in_reset) return;
    commit_done(tick);
    commit_jobs(tick);
    commit_fetched(tick);
    commit_slots(tick);
    commit_memory(tick);
    commit_alloc(tick);
    commit_events(tick);
    commit_monitor(tick);
    commit_scan(tick);
  }

  void final_checks();
  void print_throughput() const;
  uint64_t jobs_below_target() const;

  // A reset forgets every job in flight: their blocks are offered again from
  // the interrupted job, and writes and allocations of those jobs are not checked
  void reset() override {
    for (int c = 0; c < kCoders; c++) {
      if (presented_[c] >= 0) blocks_[presented_[c]].job_in_flight = false;
      presented_[c] = -1;
      for (const auto& held : in_flight_[c]) {
        Block& block = blocks_[held.first];
        block.job_in_flight = false;
        block.next_job = std::min(block.next_job, static_cast<size_t>(held.second));
        if (block.results[held.second].fetched) interrupted_fetched_++;
        block.results[held.second] = JobResult();
        // a slot filled over after its last fetch is read back again
        if (block.slot >= 0 && slot_retired_[block.slot]) {
          slot_retired_[block.slot] = false;
          slot_owner_[block.slot] = -1;
          block.slot = -1;
        }
        interrupted_jobs_++;
      }
      fetch_reads_[c].clear();
      in_flight_[c].clear();
      monitor_jobs_[c].clear();
      slot_pipe_[c].clear();
      for (int lane = 0; lane < kLanes; lane++) {
        lane_open_[c][lane] = LaneRecord();
        lane_done_[c][lane].clear();
      }
      stat_open_[c].clear();
      stat_done_[c].clear();
      scan_[c] = ScanTrack();
      accepts_[c].clear();
    }
    for (Burst& burst : bursts_)
      if (burst.owner_block < 0) burst.owner_block = kAbandoned;
    for (auto& [addr, entry] : allocs_)
      if (entry.owner_block < 0) entry.owner_block = kAbandoned;
    w_queue_.clear();
    for (auto& queue : b_queue_) queue.clear();
    b_presented_ = -1;
    alloc_pipe_.clear();
    done_seen_ = false;
  }

  uint64_t interrupted_jobs() const { return interrupted_jobs_; }

 private:
  // Jobs and completion
  void drive_jobs(const fj::Tick& tick) {
    for (int c = 0; c < kCoders; c++) {
      const bool coder_free = (!settings_.one_job_per_coder || in_flight_[c].empty()) && c < settings_.coders;
      if (presented_[c] < 0 && coder_free && !tick.in_reset && rng_.chance(settings_.job_rate)) {
        std::vector<int> ready;
        int started = 0;
        for (const Block& block : blocks_)
          if (!block.finished && (block.job_in_flight || block.next_job > 0)) started++;
        for (const Block& block : blocks_)
          if (!block.finished && !block.job_in_flight && block.next_job < block.jobs.size() &&
              (block.next_job > 0 || started < settings_.blocks_at_once))
            ready.push_back(block.id);
        // a new block needs a free slot
        std::vector<int> candidates;
        for (int id : ready) {
          const Block& block = blocks_[id];
          if (block.slot >= 0 || free_slot() >= 0) candidates.push_back(id);
        }
        if (!candidates.empty()) {
          // prefer the oldest blocks so that slots turn over
          const int pick = settings_.in_order ? candidates[0]
                                              : candidates[rng_.below(std::min<size_t>(candidates.size(), 8))];
          Block& block = blocks_[pick];
          if (block.slot < 0) {
            block.slot = free_slot();
            slot_owner_[block.slot] = block.id;
            for (Job& job : block.jobs) job.slot = static_cast<uint32_t>(block.slot);
            load_slot(block, block.slot);
          }
          block.job_in_flight = true;
          presented_[c] = pick;
        }
      }
      const bool valid = presented_[c] >= 0;
      put_bits(top_.job_valid, c, 1, valid);
      if (valid) {
        const Block& block = blocks_[presented_[c]];
        put_job(top_.job_data, c * kJobBits, block.jobs[block.next_job]);
      } else {
        Job garbage;
        garbage.record_addr = static_cast<uint32_t>(rng_.next());
        garbage.block_index = static_cast<uint32_t>(rng_.below(65536));
        garbage.width = static_cast<uint32_t>(rng_.below(128));
        put_job(top_.job_data, c * kJobBits, garbage);
      }
    }
  }

  int free_slot() const {
    for (int s = 0; s < kSlots; s++)
      if (slot_owner_[s] < 0) return s;
    return -1;
  }

  void commit_jobs(const fj::Tick& tick) {
    for (int c = 0; c < kCoders; c++) {
      if (presented_[c] < 0) continue;
      if (!get_bits(top_.job_ready, c, 1)) continue;
      Block& block = blocks_[presented_[c]];
      const int j = static_cast<int>(block.next_job);
      block.results[j].accept_cycle = tick.cycle;
      if (block.jobs[j].plane_count > 0) accepts_[c].push_back(tick.cycle);
      if (settings_.trace_jobs)
        std::printf("INFO cycle %" PRIu64 ": coder %d takes %s\n", tick.cycle, c, job_text(block.jobs[j]).c_str());
      block.results[j].coder = c;
      block.next_job = j + 1;
      if (j > 0 && !block.results[j - 1].done) jobs_overlapped_++;
      in_flight_[c].push_back({block.id, j});
      monitor_jobs_[c].push_back({block.id, j});
      presented_[c] = -1;
    }
  }

  void commit_done(const fj::Tick& tick) {
    if (!top_.alloc_done_valid) {
      done_seen_ = false;
      return;
    }
    const int coder = static_cast<int>(top_.alloc_done_coder);
    const Job job = get_job(top_.alloc_done_job, 0);
    const bool error = top_.alloc_done_error;
    if (!done_seen_) {
      done_seen_ = true;
      done_first_cycle_ = tick.cycle;
      done_coder_held_ = coder;
      done_job_held_ = job;
      done_error_held_ = error;
    } else {
      sim_.check(coder == done_coder_held_ && job == done_job_held_ && error == done_error_held_,
                 "alloc.done changed while waiting for done_ready");
    }
    if (!top_.alloc_done_ready) return;
    done_seen_ = false;

    if (!sim_.check(coder < kCoders, "done_coder %d out of range", coder)) return;
    auto& list = in_flight_[coder];
    auto found = list.end();
    for (auto it = list.begin(); it != list.end(); ++it) {
      const Block& block = blocks_[it->first];
      if (block.jobs[it->second] == job) {
        found = it;
        break;
      }
    }
    if (found == list.end()) {
      sim_.error("alloc.done from coder %d for a job it does not hold: %s", coder, job_text(job).c_str());
      return;
    }
    if (found != list.begin())
      sim_.error("alloc.done of coder %d out of its job order: %s", coder, job_text(job).c_str());
    const int block_id = found->first;
    const int job_number = found->second;
    list.erase(found);
    check_job(blocks_[block_id], job_number, coder, error, done_first_cycle_, tick.cycle);
  }

  void check_job(Block& block, int j, int coder, bool error, uint64_t first_valid, uint64_t cycle);
  void check_record_header(Block& block);
  bool attribute_writes(Block& block, int j, int coder, uint64_t data_addr, uint64_t data_span,
                        uint64_t first_valid, bool* any_error);

  // Slot reads of a job with plane_count planes
  static int reads_of(const Job& job) {
    if (job.plane_count == 0) return 0;
    int reads = 0;
    for (int row = 0; row < static_cast<int>(job.height); row += 4)
      reads += static_cast<int>(job.width) * (static_cast<int>(job.height) - row > 2 ? 2 : 1);
    return reads;
  }

  // Last fetch reports: the coder's oldest job not yet reported, after every
  // slot read of that job has been answered. The block's next job may then go
  // to any coder. After its last job the slot is filled with all ones, and a
  // later read is an error. The slot is given to another block only after
  // the block is done, which keeps the job order of the gap runs.
  void commit_fetched(const fj::Tick& tick) {
    for (int c = 0; c < kCoders; c++) {
      if (!get_bits(top_.fetched_valid, c, 1)) continue;
      fetch_reports_++;
      auto held = in_flight_[c].begin();
      while (held != in_flight_[c].end() && blocks_[held->first].results[held->second].fetched) ++held;
      if (held == in_flight_[c].end()) {
        sim_.error("coder %d reports a last fetch with no job left to fetch", c);
        continue;
      }
      Block& block = blocks_[held->first];
      const Job& job = block.jobs[held->second];
      const std::string where = job_text(job);
      const uint32_t slot = static_cast<uint32_t>(get_bits(top_.fetched_slot, c * kSlotBits, kSlotBits));
      const uint32_t tag = static_cast<uint32_t>(get_bits(top_.fetched_tag, c * 5, 5));
      const bool last = get_bits(top_.fetched_last, c, 1);
      sim_.check(slot == job.slot && tag == job.tag && last == static_cast<bool>(job.last_job),
                 "coder %d: last fetch of %s reports slot %u tag %u last %d", c, where.c_str(), slot, tag, last);
      // the next job's reads may start before this report
      const size_t reads = static_cast<size_t>(reads_of(job));
      auto& issued = fetch_reads_[c];
      if (sim_.check(issued.size() >= reads, "coder %d: last fetch of %s after %zu slot reads, expected %zu", c,
                     where.c_str(), issued.size(), reads)) {
        sim_.check(reads == 0 || tick.cycle > issued[reads - 1] + kSlotLatency,
                   "coder %d: last fetch of %s reported before its last read was answered", c, where.c_str());
        issued.erase(issued.begin(), issued.begin() + static_cast<long>(reads));
      } else {
        issued.clear();
      }
      block.results[held->second].fetched = true;
      if (static_cast<size_t>(held->second) + 1 == block.next_job) block.job_in_flight = false;
      if (!job.last_job) continue;
      for (auto& word : slots_[block.slot]) word = (1ull << kSlotWordBits) - 1;
      slot_retired_[block.slot] = true;
      fetch_released_++;
    }
  }

  // Slots
  void drive_slots(const fj::Tick& tick) {
    for (int c = 0; c < kCoders; c++) {
      auto& pipe = slot_pipe_[c];
      bool valid = false;
      uint64_t data = rng_.next() & ((1ull << kSlotWordBits) - 1);
      if (!tick.in_reset && !pipe.empty() && pipe.front().first == tick.cycle) {
        valid = true;
        data = pipe.front().second;
        pipe.pop_front();
      }
      while (!pipe.empty() && pipe.front().first < tick.cycle) pipe.pop_front();
      put_bits(top_.slot_rsp_valid, c, 1, valid);
      put_bits(top_.slot_rsp_data, c * kSlotWordBits, kSlotWordBits, data);
    }
  }

  void commit_slots(const fj::Tick& tick) {
    for (int c = 0; c < kCoders; c++) {
      if (!get_bits(top_.slot_req_valid, c, 1)) continue;
      const int slot = static_cast<int>(get_bits(top_.slot_req_slot, c * kSlotBits, kSlotBits));
      const int addr = static_cast<int>(get_bits(top_.slot_req_addr, c * kSlotAddrBits, kSlotAddrBits));
      bool owned = false;
      for (const auto& held : in_flight_[c])
        if (blocks_[held.first].slot == slot) owned = true;
      if (slot < kSlots && slot_retired_[slot] && slot_read_errors_++ < 5)
        sim_.error("coder %d reads slot %d after the last fetch of its block", c, slot);
      if (!owned && slot_read_errors_++ < 5)
        sim_.error("coder %d reads slot %d, which holds none of its jobs", c, slot);
      const uint64_t word = slot < kSlots ? slots_[slot][addr] : 0;
      slot_pipe_[c].push_back({tick.cycle + kSlotLatency, word});
      slot_reads_[c]++;
      fetch_reads_[c].push_back(tick.cycle);
    }
  }

  // Memory behind the write client
  void drive_memory(const fj::Tick& tick) {
    top_.mem_aw_ready = !tick.in_reset && rng_.chance(settings_.aw_ready);
    top_.mem_w_ready = !tick.in_reset && !w_queue_.empty() && rng_.chance(settings_.w_ready);

    if (b_presented_ < 0 && !tick.in_reset) {
      // oldest due burst of a tag whose earlier bursts have all responded
      for (int tag_try = 0; tag_try < kCoders && b_presented_ < 0; tag_try++) {
        const int tag = static_cast<int>((b_rotate_ + tag_try) % kCoders);
        auto& queue = b_queue_[tag];
        if (!queue.empty() && bursts_[queue.front()].due <= tick.cycle) b_presented_ = queue.front();
      }
      b_rotate_++;
      if (b_presented_ >= 0) bursts_[b_presented_].error = rng_.chance(settings_.b_error);
    }
    top_.mem_b_valid = b_presented_ >= 0;
    top_.mem_b_tag = b_presented_ >= 0 ? bursts_[b_presented_].tag : static_cast<int>(rng_.below(16));
    top_.mem_b_error = b_presented_ >= 0 ? bursts_[b_presented_].error : rng_.chance(0.5);
  }

  void commit_memory(const fj::Tick& tick) {
    if (top_.mem_aw_valid && top_.mem_aw_ready) {
      Burst burst;
      burst.tag = top_.mem_aw_tag;
      burst.addr = top_.mem_aw_addr;
      burst.beats = top_.mem_aw_len + 1;
      sim_.check(burst.addr % 16 == 0, "aw_addr 0x%" PRIx64 " not 16-byte aligned", burst.addr);
      sim_.check(burst.tag < kCoders, "aw_tag %d is no coder", burst.tag);
      sim_.check(burst.addr + 16ull * burst.beats <= kMemBytes, "aw_addr 0x%" PRIx64 " outside memory", burst.addr);
      bursts_.push_back(burst);
      w_queue_.push_back(static_cast<int>(bursts_.size() - 1));
      aw_count_++;
    }
    if (top_.mem_w_valid && top_.mem_w_ready) {
      Burst& burst = bursts_[w_queue_.front()];
      const uint64_t beat_addr = burst.addr + 16ull * burst.beats_done;
      const uint32_t strobe = top_.mem_w_strb;
      for (int byte = 0; byte < 16; byte++) {
        if (!((strobe >> byte) & 1)) continue;
        const uint64_t addr = beat_addr + byte;
        const uint8_t value = static_cast<uint8_t>(get_bits(top_.mem_w_data, byte * 8, 8));
        check_write(burst, addr, value);
        if (addr < kMemBytes) memory_[addr] = value;
      }
      burst.beats_done++;
      const bool last = burst.beats_done == burst.beats;
      sim_.check(top_.mem_w_last == last, "w_last %d on beat %d of %d (tag %d addr 0x%" PRIx64 ")",
                 top_.mem_w_last, burst.beats_done, burst.beats, burst.tag, burst.addr);
      if (last) {
        const int index = w_queue_.front();
        w_queue_.pop_front();
        const bool slow = rng_.chance(0.05);
        burst.due = tick.cycle + 1 + rng_.below(slow ? settings_.b_delay_max * 10 + 1 : settings_.b_delay_max + 1);
        if (burst.tag < kCoders) b_queue_[burst.tag].push_back(index);
      }
    }
    if (b_presented_ >= 0 && top_.mem_b_ready) {
      Burst& burst = bursts_[b_presented_];
      burst.responded = true;
      burst.response_cycle = tick.cycle;
      b_queue_[burst.tag].pop_front();
      b_presented_ = -1;
    }
  }

  void check_write(Burst& burst, uint64_t addr, uint8_t value);

  // Coded-area space
  void drive_alloc(const fj::Tick& tick) {
    top_.alloc_req_ready = !tick.in_reset && rng_.chance(settings_.alloc_ready);
    const bool due = !tick.in_reset && !alloc_pipe_.empty() && alloc_pipe_.front().first <= tick.cycle;
    top_.alloc_rsp_valid = due;
    top_.alloc_rsp_addr = due ? static_cast<uint32_t>(alloc_pipe_.front().second) : static_cast<uint32_t>(rng_.next());
  }

  void commit_alloc(const fj::Tick& tick) {
    if (top_.alloc_rsp_valid) alloc_pipe_.pop_front();
    if (top_.alloc_req_valid && top_.alloc_req_ready) {
      AllocEntry entry;
      entry.channel = top_.alloc_req_channel;
      entry.tile = top_.alloc_req_tile;
      entry.bytes = top_.alloc_req_bytes;
      entry.span = std::max<uint64_t>(16, align16(entry.bytes));
      entry.addr = coded_next_;
      coded_next_ += entry.span;
      if (rng_.chance(0.3)) coded_next_ += 16 * rng_.range(1, 16);
      if (!sim_.check(coded_next_ < kMemBytes, "coded area exhausted (request of %" PRIu64 " bytes)", entry.bytes)) {
        coded_next_ = kCodedBase;
      }
      allocs_[entry.addr] = entry;
      uint64_t due = tick.cycle + 1 + rng_.below(settings_.alloc_delay_max + 1);
      if (!alloc_pipe_.empty()) due = std::max(due, alloc_pipe_.back().first + 1);
      alloc_pipe_.push_back({due, entry.addr});
      alloc_count_++;
    }
  }

  // Sticky warnings
  void commit_events(const fj::Tick& tick) {
    (void)tick;
    if (!top_.event_valid) return;
    // event_t packs the channel, the frame context (one bit) and seven event bits
    const uint32_t data = top_.event_data;
    const int channel = static_cast<int>((data >> 8) & 7);
    const uint32_t events = data & 0x7f;
    if ((events >> kEventCoderOverflow) & 1) overflow_events_[channel]++;
    if (events & ~(1u << kEventCoderOverflow))
      sim_.error("event_out raised events 0x%02x other than coder_overflow", events);
  }

  // Symbol lanes: decisions checked against the model, for diagnosis and throughput
  struct LaneRecord {
    std::vector<fj_model::Decision> decisions;
    uint64_t first = 0;
    uint64_t last = 0;
    bool started = false;
  };

  void commit_monitor(const fj::Tick& tick) {
    for (int c = 0; c < kCoders; c++) {
      for (int lane = 0; lane < kLanes; lane++) {
        const int bit = c * kLanes + lane;
        if (!get_bits(top_.mon_sym_valid, bit, 1) || !get_bits(top_.mon_sym_ready, bit, 1)) continue;
        LaneRecord& record = lane_open_[c][lane];
        if (!record.started) {
          record.started = true;
          record.first = tick.cycle;
        }
        record.last = tick.cycle;
        if (!get_bits(top_.mon_sym_none, bit, 1)) {
          const uint32_t symbol = static_cast<uint32_t>(get_bits(top_.mon_sym, bit * kSymbolBits, kSymbolBits));
          record.decisions.push_back({static_cast<uint8_t>(symbol >> 1), static_cast<uint8_t>(symbol & 1)});
        }
        if (get_bits(top_.mon_sym_last, bit, 1)) {
          lane_done_[c][lane].push_back(record);
          record = LaneRecord();
        }
      }
      if (get_bits(top_.mon_stat_valid, c, 1) && get_bits(top_.mon_stat_ready, c, 1)) {
        stat_open_[c].push_back(get_bits(top_.mon_stat, c * kStatBits, kStatBits));
        if (get_bits(top_.mon_stat_last, c, 1)) {
          stat_done_[c].push_back({tick.cycle, stat_open_[c]});
          stat_open_[c].clear();
        }
      }
      match_monitor(c);
    }
  }

  void match_monitor(int c);

  // Gaps between the last coefficient of a job and the first of the next one, and
  // the cycles since the last coefficient by what held the scan
  struct ScanTrack {
    uint64_t last_coef = 0;
    bool any_coef = false;
    bool ended = false;
    uint64_t end_coef = 0;
    uint64_t stall = 0, starved = 0, empty = 0;
    uint64_t held_stall = 0, held_starved = 0, held_empty = 0;
  };

  void commit_scan(const fj::Tick& tick) {
    for (int c = 0; c < kCoders; c++) {
      if (get_bits(top_.mon_page_wait, c, 1)) page_wait_cycles_++;
      ScanTrack& track = scan_[c];
      if (get_bits(top_.mon_coef, c, 1)) {
        // the job whose first coefficient this is, if it is one
        uint64_t accepted = tick.cycle;
        if ((track.ended || !track.any_coef) && !accepts_[c].empty()) {
          accepted = accepts_[c].front();
          accepts_[c].pop_front();
        }
        if (track.ended) {
          const uint64_t gap = tick.cycle - track.end_coef - 1;
          const uint64_t full = track.held_stall + track.stall;
          gaps_.push_back(gap);
          gap_stall_ += full;
          gap_starved_ += track.held_starved + track.starved;
          gap_empty_ += track.held_empty + track.empty;
          // the case the specification bounds: the job taken before the last
          // coefficient of the one before, cycles with a lane full left out
          if (accepted < track.end_coef) {
            taken_gaps_++;
            taken_gap_max_ = std::max(taken_gap_max_, gap - std::min(gap, full));
          }
        }
        track.ended = false;
        track.last_coef = tick.cycle;
        track.any_coef = true;
        track.stall = track.starved = track.empty = 0;
        continue;
      }
      if (get_bits(top_.mon_stall, c, 1)) track.stall++;
      else if (get_bits(top_.mon_starved, c, 1)) track.starved++;
      if (get_bits(top_.mon_empty, c, 1)) track.empty++;
      if (get_bits(top_.mon_scan_end, c, 1) && track.any_coef) {
        track.ended = true;
        track.end_coef = track.last_coef;
        track.held_stall = track.stall;
        track.held_starved = track.starved;
        track.held_empty = track.empty;
        track.stall = track.starved = track.empty = 0;
      }
    }
  }

  ScanTrack scan_[kCoders];

 public:
  std::vector<uint64_t> gaps_;
  uint64_t gap_stall_ = 0, gap_starved_ = 0, gap_empty_ = 0;
  uint64_t page_wait_cycles_ = 0;
  uint64_t taken_gaps_ = 0, taken_gap_max_ = 0;
  std::deque<uint64_t> accepts_[kCoders];

 private:
  fj::Sim<Vfj_coder_tb>& sim_;
  Vfj_coder_tb& top_;
  std::vector<Block>& blocks_;
  Settings settings_;
  fj::Rng rng_;

 public:
  uint64_t monitor_mismatches_ = 0;
  uint64_t monitor_passes_ = 0;
  uint64_t stat_mismatches_ = 0;
  uint64_t exact_blocks_ = 0;
  uint64_t jobs_done_ = 0;
  int failed_jobs_ = 0;
  int dumped_passes_ = 0;
  uint64_t decodable_mismatches_ = 0;
  uint64_t dropped_passes_ = 0;
  int overflow_reports_ = 0;

 private:
  std::vector<uint8_t> memory_;
  std::array<std::vector<uint64_t>, kSlots> slots_;
  std::array<int, kSlots> slot_owner_;
  std::array<bool, kSlots> slot_retired_{};
  std::deque<std::pair<uint64_t, uint64_t>> slot_pipe_[kCoders];
  uint64_t slot_reads_[kCoders] = {};
  std::deque<uint64_t> fetch_reads_[kCoders];
  uint64_t fetch_reports_ = 0;
  uint64_t fetch_released_ = 0;
  int interrupted_fetched_ = 0;
  uint64_t jobs_overlapped_ = 0;
  int slot_read_errors_ = 0;

  int presented_[kCoders];
  std::deque<std::pair<int, int>> in_flight_[kCoders];
  std::deque<std::pair<int, int>> monitor_jobs_[kCoders];

  bool done_seen_ = false;
  uint64_t done_first_cycle_ = 0;
  int done_coder_held_ = 0;
  Job done_job_held_;
  bool done_error_held_ = false;

  std::vector<Burst> bursts_;
  std::deque<int> w_queue_;
  std::deque<int> b_queue_[kCoders];
  int b_presented_ = -1;
  uint64_t b_rotate_ = 0;
  uint64_t aw_count_ = 0;

  std::map<uint64_t, AllocEntry> allocs_;
  std::deque<std::pair<uint64_t, uint64_t>> alloc_pipe_;
  uint64_t coded_next_;
  uint64_t alloc_count_ = 0;

  int overflow_events_[kChannels] = {};
  int outside_errors_ = 0;
  uint64_t interrupted_jobs_ = 0;

  LaneRecord lane_open_[kCoders][kLanes];
  std::deque<LaneRecord> lane_done_[kCoders][kLanes];
  std::vector<uint64_t> stat_open_[kCoders];
  std::deque<std::pair<uint64_t, std::vector<uint64_t>>> stat_done_[kCoders];

  // throughput
 public:
  struct Throughput {
    uint64_t coefficients = 0;
    uint64_t scan_cycles = 0;
    uint64_t job_cycles = 0;
    uint64_t decisions = 0;
    uint64_t engine_busy = 0;
    uint64_t engine_window = 0;
    uint64_t jobs = 0;
    uint64_t bound_cycles = 0;  // cycles at the rate bound of each job
    double lowest_ratio = 1e9;
    uint64_t jobs_below = 0;    // jobs under 90% of their bound
  };
  static constexpr int kPerfSets = 3;
  Throughput perf_[kPerfSets];
};

// Which job of which block owns a record byte that a coder writes. A coder can hold two jobs of
// one block, and they share its record, so the byte goes to the held job whose field it is.
void Bench::check_write(Burst& burst, uint64_t addr, uint8_t value) {
  const int tag = burst.tag;
  auto complain = [&](const char* what) {
    if (outside_errors_++ < 10)
      sim_.error("coder %d writes 0x%02x at 0x%" PRIx64 ": %s", tag, value, addr, what);
  };
  if (tag >= kCoders) return complain("bad tag");

  const Block* block = nullptr;
  uint64_t record = 0;
  for (const auto& held : in_flight_[tag]) {
    const Job& job = blocks_[held.first].jobs[held.second];
    if (addr < job.record_addr || addr >= job.record_addr + kRecordBytes) continue;
    block = &blocks_[held.first];
    record = job.record_addr;
  }
  if (block) {
    const int offset = static_cast<int>(addr - record);
    auto held_job = [&](auto owns) {
      for (const auto& held : in_flight_[tag]) {
        if (&blocks_[held.first] != block || !owns(block->jobs[held.second])) continue;
        burst.writer_block = held.first;
        burst.writer_job = held.second;
        return true;
      }
      return false;
    };
    if (offset < kRecordJobOffset) {
      if (!held_job([](const Job& job) { return job.last_job != 0; }))
        complain("record header written by a job that is not the last");
      return;
    }
    // words of jobs beyond the job count, entries beyond the pass count and the
    // reserved tail are not defined, so writes there are not checked
    if (offset < kRecordPassOffset) {
      const int field = (offset - kRecordJobOffset) / 4;
      if (field >= static_cast<int>(block->jobs.size())) return;
      if (!held_job([&](const Job& job) { return static_cast<int>(job.job_index) == field; }))
        complain("coded-area address field of another job");
      return;
    }
    if (offset < kRecordReservedOffset) {
      const int pass = (offset - kRecordPassOffset) / 8;
      if (pass >= block->coded_passes) return;
      if (!held_job([&](const Job& job) {
            const Expected e = expected_of(*block, job);
            return pass >= e.first_pass && pass < e.first_pass + e.count;
          }))
        complain("pass entry of another job");
    }
    return;
  }

  auto it = allocs_.upper_bound(addr);
  if (it != allocs_.begin()) {
    --it;
    if (addr < it->second.addr + it->second.span) return;
  }
  complain("outside every coded area and the records of the coder's jobs");
}

// Writes of one job: everything that coder wrote into the job's data area, and its writes into
// the record. A record burst whose data has not yet reached a field of a job is left to another
// job of the block that the coder still holds.
bool Bench::attribute_writes(Block& block, int j, int coder, uint64_t data_addr, uint64_t data_span,
                             uint64_t first_valid, bool* any_error) {
  const Job& job = block.jobs[j];
  bool ok = true;
  *any_error = false;
  int count = 0;
  bool block_held = false;
  for (const auto& held : in_flight_[coder]) block_held = block_held || held.first == block.id;
  for (size_t i = 0; i < bursts_.size(); i++) {
    Burst& burst = bursts_[i];
    if (burst.tag != coder || burst.owner_block != -1) continue;
    const uint64_t end = burst.addr + 16ull * burst.beats;
    const bool in_record = burst.addr < job.record_addr + kRecordBytes && end > job.record_addr;
    const bool in_data = data_span && burst.addr < data_addr + data_span && end > data_addr;
    if (!in_record && !in_data) continue;
    if (!in_data && (burst.writer_block >= 0 ? burst.writer_block != block.id || burst.writer_job != j : block_held))
      continue;
    burst.owner_block = block.id;
    burst.owner_job = j;
    count++;
    if (!burst.responded || burst.response_cycle >= first_valid) {
      ok = false;
      sim_.error("alloc.done for %s before the write response of its burst at 0x%" PRIx64 " (%s)",
                 job_text(job).c_str(), burst.addr, burst.responded ? "responded too late" : "no response yet");
    }
    if (burst.error) *any_error = true;
  }
  if (count == 0) {
    ok = false;
    sim_.error("alloc.done for %s with no write at all", job_text(job).c_str());
  }
  return ok;
}

uint32_t read32(const std::vector<uint8_t>& memory, uint64_t addr) {
  return static_cast<uint32_t>(memory[addr]) | (static_cast<uint32_t>(memory[addr + 1]) << 8) |
         (static_cast<uint32_t>(memory[addr + 2]) << 16) | (static_cast<uint32_t>(memory[addr + 3]) << 24);
}

void Bench::check_job(Block& block, int j, int coder, bool error, uint64_t first_valid, uint64_t cycle) {
  const Job& job = block.jobs[j];
  JobResult& result = block.results[j];
  sim_.check(result.fetched, "%s done before its last fetch was reported", job_text(job).c_str());
  result.done = true;
  jobs_done_++;
  result.done_cycle = cycle;
  result.error = error;
  bool block_done = true;
  for (const JobResult& other : block.results) block_done = block_done && other.done;
  if (block_done) {
    block.finished = true;
    slot_owner_[block.slot] = -1;
    slot_retired_[block.slot] = false;
  }
  sim_.check(result.coder == coder, "%s done by coder %d, given to coder %d", job_text(job).c_str(), coder,
             result.coder);

  const Expected e = expected_of(block, job);
  const std::string where = job_text(job);

  // coded-area address of the job, then its writes
  const uint64_t data_addr = read32(memory_, job.record_addr + kRecordJobOffset + 4 * job.job_index);
  auto alloc = allocs_.find(data_addr);
  uint64_t data_span = 0;
  if (alloc != allocs_.end()) {
    AllocEntry& entry = alloc->second;
    if (entry.owner_block == kAbandoned) {
      sim_.error("%s: coded-area address 0x%" PRIx64 " was allocated to a job cut by a reset", where.c_str(),
                 data_addr);
    } else if (entry.owner_block >= 0) {
      sim_.error("%s: coded-area address 0x%" PRIx64 " already used by block %d job %d", where.c_str(), data_addr,
                 blocks_[entry.owner_block].jobs[0].block_index, entry.owner_job);
    } else {
      entry.owner_block = block.id;
      entry.owner_job = j;
      data_span = entry.span;
    }
    sim_.check(entry.channel == job.channel && entry.tile == job.tile_index,
               "%s: alloc request for channel %u tile %u", where.c_str(), entry.channel, entry.tile);
  } else if (e.count > 0) {
    sim_.error("%s: record gives coded-area address 0x%" PRIx64 ", which was never allocated", where.c_str(),
               data_addr);
  }
  bool write_error = false;
  attribute_writes(block, j, coder, data_addr, data_span, first_valid, &write_error);
  sim_.check(error == write_error, "%s: done_error %d, expected %d from the write responses", where.c_str(), error,
             write_error);
  if (write_error) block.error = true;
  if (block.error) return;  // contents of a failed write are not defined

  // pass entries: kept prefix, lengths, planes, types, distortion
  const uint64_t errors_before = sim_.checker().errors();
  int length_mismatches = 0, byte_mismatches = 0, first_bad_pass = -1;
  int kept = 0;
  bool dropped = false;
  uint64_t kept_bytes = 0;
  int pages_needed = 0;
  int64_t job_bytes = 0;
  for (int i = 0; i < e.count; i++) {
    const int k = e.first_pass + i;
    const CodedPass& pass = block.coded.passes[k];
    pages_needed += pass.length / kPageBytes + 1;
    job_bytes += pass.length;
    const uint64_t entry_addr = job.record_addr + kRecordPassOffset + 8ull * k;
    const uint32_t word0 = read32(memory_, entry_addr);
    const int32_t distortion = static_cast<int32_t>(read32(memory_, entry_addr + 4));
    const bool entry_kept = (word0 >> 16) & 1;
    if (entry_kept && dropped)
      sim_.error("%s: pass %d kept after a dropped pass", where.c_str(), k);
    if (!entry_kept) dropped = true;
    const uint32_t expect_tail = (static_cast<uint32_t>(pass.plane) << 17) | (static_cast<uint32_t>(pass.type) << 22) |
                                 (static_cast<uint32_t>(job.job_index) << 24);
    if ((word0 & 0xfffe0000u) != expect_tail)
      sim_.error("%s: pass %d entry 0x%08x, expected plane %d type %d (0x%08x in bits 31:17)", where.c_str(), k,
                 word0, pass.plane, pass.type, expect_tail);
    if (entry_kept) {
      result.lengths.push_back(static_cast<int>(word0 & 0xffff));
      result.kept_passes.push_back(k);
      if (!dropped) result.prefix++;
      kept++;
      kept_bytes += pass.length;
      if ((word0 & 0xffff) != static_cast<uint32_t>(pass.length)) {
        length_mismatches++;
        if (first_bad_pass < 0) first_bad_pass = k;
      }
      if ((word0 & 0xffff) != static_cast<uint32_t>(pass.length))
        sim_.error("%s: pass %d length %u, expected %d", where.c_str(), k, word0 & 0xffff, pass.length);
      if (distortion != pass.distortion)
        sim_.error("%s: pass %d distortion %d, expected %" PRId64, where.c_str(), k, distortion, pass.distortion);
    }
  }
  result.kept = kept;
  result.overflow = kept < e.count;
  if (result.overflow) block.overflow = true;
  const int64_t buffer_bytes = static_cast<int64_t>(settings_.buffer_pages) * kPageBytes;
  if (job_bytes > buffer_bytes && !result.overflow)
    sim_.error("%s: %" PRId64 " coded bytes exceed the coder buffer but no pass was dropped", where.c_str(), job_bytes);
  if (result.overflow) {
    dropped_passes_ += e.count - kept;
    if (overflow_reports_++ < 8) {
      std::string map;
      for (int i = 0; i < e.count; i++)
        map += std::find(result.kept_passes.begin(), result.kept_passes.end(), e.first_pass + i) !=
                       result.kept_passes.end() ? 'k' : '-';
      std::printf("INFO %s kind %s: %" PRId64 " bytes in %d passes, %d pages needed, kept %d (prefix %d): %s\n",
                  where.c_str(), kind_name(block.kind), job_bytes, e.count, pages_needed, kept, result.prefix,
                  map.c_str());
    }
  }
  if (pages_needed <= settings_.buffer_pages && result.overflow)
    sim_.error("%s: passes dropped (kept %d of %d) although the job needs only %d pages", where.c_str(), kept,
               e.count, pages_needed);

  // data of the kept passes, contiguous from the job's address
  if (alloc != allocs_.end() && e.count > 0) {
    const AllocEntry& entry = alloc->second;
    if (entry.bytes < kept_bytes || entry.bytes > align16(kept_bytes))
      sim_.error("%s: alloc request of %" PRIu64 " bytes for %" PRIu64 " bytes of kept passes", where.c_str(),
                 entry.bytes, kept_bytes);
    // passes are found by their recorded lengths, as a reader of the record finds them
    uint64_t addr = data_addr;
    for (int i = 0; i < kept; i++) {
      const CodedPass& pass = block.coded.passes[result.kept_passes[i]];
      const int length = result.lengths[i];
      if (addr + length > kMemBytes) break;
      int first_bad = -1;
      for (int b = 0; b < std::min(length, pass.length); b++)
        if (memory_[addr + b] != pass.bytes[b]) {
          first_bad = b;
          break;
        }
      if (first_bad < 0 && length != pass.length) first_bad = std::min(length, pass.length);
      if (first_bad >= 0) {
        byte_mismatches++;
        const std::vector<uint8_t> seen(memory_.begin() + static_cast<long>(addr),
                                        memory_.begin() + static_cast<long>(addr + length));
        fj_model::MqDecoder mq(seen);
        size_t good = 0;
        while (good < pass.decisions.size() && mq.decode(pass.decisions[good].context) == pass.decisions[good].bit)
          good++;
        if (dumped_passes_++ < settings_.dump_limit) {
          std::printf("INFO %s pass %d (plane %d type %d, %zu decisions, %d bytes) expected:", where.c_str(),
                      pass.index, pass.plane, pass.type, pass.decisions.size(), pass.length);
          for (int b = 0; b < pass.length && b < 40; b++) std::printf(" %02x", pass.bytes[b]);
          std::printf("\nINFO   seen (%d bytes, the first %zu decisions decode right):", length, good);
          for (int b = 0; b < length && b < 40; b++) std::printf(" %02x", seen[b]);
          std::printf("\n");
        }
        if (good == pass.decisions.size()) decodable_mismatches_++;
        sim_.error("%s: pass %d byte %d differs (%d bytes, expected %d; decodes %zu of %zu decisions)",
                   where.c_str(), pass.index, first_bad, length, pass.length, good, pass.decisions.size());
      }
      for (int b = 0; b + 1 < length; b++)
        if (memory_[addr + b] == 0xff && memory_[addr + b + 1] > 0x8f) {
          sim_.error("%s: pass %d has 0xFF followed by 0x%02x at byte %d", where.c_str(), pass.index,
                     memory_[addr + b + 1], b);
          break;
        }
      if (length > 0 && memory_[addr + length - 1] == 0xff)
        sim_.error("%s: pass %d ends in 0xFF", where.c_str(), pass.index);
      addr += length;
    }
  }

  if (block_done) check_record_header(block);
  if (sim_.checker().errors() != errors_before && failed_jobs_++ < 40)
    std::printf("INFO failing job: %s kind %s coder %d: %d of %d passes with wrong length (first %d), %d with "
                "wrong bytes, %" PRIu64 " errors\n",
                where.c_str(), kind_name(block.kind), coder, length_mismatches, e.count, first_bad_pass,
                byte_mismatches, sim_.checker().errors() - errors_before);
  if (sim_.checker().errors() != errors_before && block.code.coefficients.size() <= 16) {
    std::printf("INFO   coefficients:");
    for (int32_t v : block.code.coefficients) std::printf(" %d", v);
    std::printf("\n");
  }
  if (sim_.checker().errors() != errors_before && block.kind == Kind::kFlatOne) {
    for (size_t i = 0; i < block.code.coefficients.size(); i++)
      if (block.code.coefficients[i])
        std::printf("INFO   the one coefficient: %d at x %zu y %zu\n", block.code.coefficients[i],
                    i % block.code.width, i / block.code.width);
  }
}

// Header and the decode of the whole block from what the coders wrote
void Bench::check_record_header(Block& block) {
  const Job& job = block.jobs.back();
  const std::string where = job_text(job);
  const uint64_t base = job.record_addr;
  // pass count: the passes coded by the block's jobs, kept or dropped
  const uint32_t pass_count = static_cast<uint32_t>(block.coded_passes);
  const int all_passes = block.planes ? 3 * block.planes - 2 : 0;
  uint32_t expect0 = pass_count | (static_cast<uint32_t>(block.planes) << 6) | (job.zero_planes << 11) |
                     ((job.job_index + 1) << 16) | (block.overflow ? 1u << 30 : 0) | (1u << 31);
  uint32_t expect1 = job.layer_passes[0] | (job.layer_passes[1] << 8) | (job.layer_passes[2] << 16) |
                     (job.layer_passes[3] << 24);
  uint32_t expect2 = job.block_index | (job.tile_index << 16);
  const uint32_t seen[4] = {read32(memory_, base), read32(memory_, base + 4), read32(memory_, base + 8),
                            read32(memory_, base + 12)};
  const uint32_t expect[4] = {expect0, expect1, expect2, 0};
  for (int w = 0; w < 4; w++)
    if (seen[w] != expect[w])
      sim_.error("%s: record word %d is 0x%08x, expected 0x%08x", where.c_str(), w, seen[w], expect[w]);

  // every kept pass decodes back to the model's decisions
  if (block.planes == 0) return;
  fj_model::BlockDecoder decoder(block.code.width, block.code.height, block.code.orientation, block.planes);
  int decoded = 0;
  for (size_t j = 0; j < block.jobs.size(); j++) {
    const Job& part = block.jobs[j];
    const Expected e = expected_of(block, part);
    const uint64_t data_addr = read32(memory_, base + kRecordJobOffset + 4 * part.job_index);
    uint64_t addr = data_addr;
    bool stop = false;
    // a reader uses the passes up to the first dropped one
    for (int i = 0; i < block.results[j].prefix; i++) {
      const CodedPass& model = block.coded.passes[e.first_pass + i];
      const int length = block.results[j].lengths[i];
      if (addr + length > kMemBytes) return;
      CodedPass pass = model;
      pass.bytes.assign(memory_.begin() + static_cast<long>(addr), memory_.begin() + static_cast<long>(addr + length));
      pass.length = length;
      addr += length;
      const int decisions = decoder.decode_pass(pass);
      decoded++;
      const auto& trace = decoder.last_decisions();
      bool same = decisions == static_cast<int>(model.decisions.size()) && trace.size() == model.decisions.size();
      for (size_t d = 0; same && d < trace.size(); d++)
        same = trace[d].context == model.decisions[d].context && trace[d].bit == model.decisions[d].bit;
      if (!same) {
        sim_.error("%s: pass %d decodes to %d decisions differing from the model's %zu", where.c_str(), model.index,
                   decisions, model.decisions.size());
        return;
      }
    }
    if (block.results[j].prefix < e.count) stop = true;
    if (stop) break;
  }

  // decoded coefficients: after a cleanup pass every coefficient has its bits down to that plane
  if (decoded == 0 || (decoded - 1) % 3 != 0) return;
  const int lowest = fj_model::pass_plane(block.planes, decoded - 1);
  const std::vector<int32_t> values = decoder.coefficients();
  for (size_t i = 0; i < values.size(); i++) {
    const int32_t original = block.code.coefficients[i];
    const int32_t magnitude = original < 0 ? -original : original;
    const int32_t truncated = (magnitude >> lowest) << lowest;
    const int32_t expected = original < 0 ? -truncated : truncated;
    if (values[i] != expected) {
      sim_.error("%s: decoded coefficient %zu is %d, expected %d (%d passes decoded)", where.c_str(), i, values[i],
                 expected, decoded);
      return;
    }
  }
  if (decoded == all_passes) exact_blocks_++;
}

// Pairs the symbol lanes of the oldest job of a coder with its passes
void Bench::match_monitor(int c) {
  while (!monitor_jobs_[c].empty()) {
    const auto [block_id, j] = monitor_jobs_[c].front();
    Block& block = blocks_[block_id];
    const Job& job = block.jobs[j];
    const Expected e = expected_of(block, job);
    for (int i = 0; i < e.count; i++)
      if (lane_done_[c][i].empty()) return;
    if (stat_done_[c].empty() && e.count > 0) return;

    uint64_t first_any = ~0ull, last_any = 0;
    uint64_t engine_first[kEngines], engine_last[kEngines], engine_decisions[kEngines] = {};
    for (int g = 0; g < kEngines; g++) {
      engine_first[g] = ~0ull;
      engine_last[g] = 0;
    }
    uint64_t decisions = 0;
    uint64_t busiest_pass = 0;
    for (int i = 0; i < e.count; i++) {
      LaneRecord record = lane_done_[c][i].front();
      busiest_pass = std::max<uint64_t>(busiest_pass, record.decisions.size());
      lane_done_[c][i].pop_front();
      const CodedPass& pass = block.coded.passes[e.first_pass + i];
      monitor_passes_++;
      bool same = record.decisions.size() == pass.decisions.size();
      for (size_t d = 0; same && d < record.decisions.size(); d++)
        same = record.decisions[d].context == pass.decisions[d].context && record.decisions[d].bit == pass.decisions[d].bit;
      if (!same) {
        if (monitor_mismatches_++ < 5) {
          size_t d = 0;
          while (d < record.decisions.size() && d < pass.decisions.size() &&
                 record.decisions[d].context == pass.decisions[d].context &&
                 record.decisions[d].bit == pass.decisions[d].bit)
            d++;
          std::printf("INFO symbol lane %d of coder %d, %s: %zu decisions, model %zu, first difference at %zu",
                      i, c, job_text(job).c_str(), record.decisions.size(), pass.decisions.size(), d);
          if (d < record.decisions.size() && d < pass.decisions.size())
            std::printf(" (cx %d d %d, model cx %d d %d)", record.decisions[d].context, record.decisions[d].bit,
                        pass.decisions[d].context, pass.decisions[d].bit);
          std::printf("\n");
        }
      }
      const int engine = i % kEngines;
      if (!record.decisions.empty()) {
        engine_decisions[engine] += record.decisions.size();
        engine_first[engine] = std::min(engine_first[engine], record.first);
        engine_last[engine] = std::max(engine_last[engine], record.last);
        first_any = std::min(first_any, record.first);
        last_any = std::max(last_any, record.last);
      }
      decisions += record.decisions.size();
    }
    uint64_t scan_end = 0;
    if (e.count > 0) {
      const auto& [cycle, stats] = stat_done_[c].front();
      scan_end = cycle;
      bool same = stats.size() == static_cast<size_t>(e.count);
      for (size_t i = 0; same && i < stats.size(); i++) {
        const CodedPass& pass = block.coded.passes[e.first_pass + i];
        const uint64_t word = stats[i];
        const int64_t distortion = static_cast<int64_t>(word << 40) >> 40;
        const int type = static_cast<int>((word >> 24) & 3);
        const int plane = static_cast<int>((word >> 26) & 31);
        same = distortion == pass.distortion && type == pass.type && plane == pass.plane;
      }
      if (!same && stat_mismatches_++ < 5)
        std::printf("INFO pass statistics of coder %d, %s differ from the model (%zu entries, model %d)\n", c,
                    job_text(job).c_str(), stats.size(), e.count);
      stat_done_[c].pop_front();
    }
    monitor_jobs_[c].pop_front();

    // throughput sets: 0 whole lossless blocks, 1 the top planes only, 2 a 10:1 pass mix
    if (settings_.perf && e.count > 0 && block.perf_set >= 0 && block.perf_set < kPerfSets) {
      Throughput& perf = perf_[block.perf_set];
      const uint64_t coefficients = static_cast<uint64_t>(block.code.width) * block.code.height;
      perf.jobs++;
      perf.coefficients += coefficients;
      perf.scan_cycles += scan_end - block.results[j].accept_cycle + 1;
      perf.decisions += decisions;
      uint64_t busiest_engine = 0;
      for (int g = 0; g < kEngines; g++) {
        if (!engine_decisions[g]) continue;
        busiest_engine = std::max(busiest_engine, engine_decisions[g]);
        perf.engine_busy += engine_decisions[g];
        perf.engine_window += engine_last[g] - engine_first[g] + 1;
      }
      // one decision per cycle per engine, two cycles per decision of a pass, one coefficient per cycle
      const uint64_t bound = std::max({coefficients, busiest_engine, 2 * busiest_pass});
      if (last_any >= first_any) {
        const uint64_t cycles = last_any - block.results[j].accept_cycle + 1;
        perf.job_cycles += cycles;
        perf.bound_cycles += bound;
        const double ratio = static_cast<double>(bound) / static_cast<double>(cycles);
        perf.lowest_ratio = std::min(perf.lowest_ratio, ratio);
        if (ratio < 0.9) perf.jobs_below++;
      }
    }
  }
}

void Bench::final_checks() {
  int unfinished = 0;
  for (const Block& block : blocks_)
    if (!block.finished) {
      const Job& job = block.jobs[std::min(block.next_job, block.jobs.size() - 1)];
      if (unfinished++ == 0)
        sim_.error("not finished: %s (%zu of %zu jobs given)", job_text(job).c_str(), block.next_job,
                   block.jobs.size());
      std::printf("INFO not finished: %s kind %s, %s, coder %d\n", job_text(job).c_str(), kind_name(block.kind),
                  block.job_in_flight ? "fetching" : "not given",
                  block.job_in_flight ? block.results[block.next_job - 1].coder : -1);
  for (int c = 0; c < kCoders; c++)
    if (presented_[c] >= 0 || !in_flight_[c].empty())
      std::printf("INFO coder %d: job of block %d presented, %zu jobs accepted and not done\n", c,
                  presented_[c] >= 0 ? static_cast<int>(blocks_[presented_[c]].jobs[0].block_index) : -1, in_flight_[c].size());
    }
  int unowned = 0;
  for (const Burst& burst : bursts_)
    if (burst.owner_block == -1 && unowned++ < 3)
      sim_.error("write burst of coder %d at 0x%" PRIx64 " (%d beats) belongs to no completed job", burst.tag,
                 burst.addr, burst.beats);
  int unused = 0;
  for (const auto& [addr, entry] : allocs_)
    if (entry.owner_block == -1 && unused++ < 3)
      sim_.error("coded area at 0x%" PRIx64 " (%" PRIu64 " bytes, channel %u) is used by no job", addr, entry.bytes,
                 entry.channel);
  bool channel_overflow[kChannels] = {};
  for (const Block& block : blocks_)
    if (block.overflow) channel_overflow[block.jobs[0].channel] = true;
  for (int channel = 0; channel < kChannels; channel++) {
    if (channel_overflow[channel] && !overflow_events_[channel])
      sim_.error("channel %d dropped passes but raised no coder_overflow", channel);
    if (!channel_overflow[channel] && overflow_events_[channel])
      sim_.error("channel %d raised coder_overflow %d times without a dropped pass", channel,
                 overflow_events_[channel]);
  }
  std::printf("INFO symbol lanes: %" PRIu64 " passes compared, %" PRIu64 " differ; pass statistics: %" PRIu64
              " jobs differ\n", monitor_passes_, monitor_mismatches_, stat_mismatches_);
  if (monitor_mismatches_)
    std::printf("INFO %" PRIu64 " of %" PRIu64 " symbol-lane passes differ from the model's decisions\n",
                monitor_mismatches_, monitor_passes_);
  std::printf("INFO %" PRIu64 " blocks decoded exactly from the coded data, %" PRIu64
              " passes differ from the model's bytes but decode right\n", exact_blocks_, decodable_mismatches_);
  sim_.check(exact_blocks_ > 0, "no block was decoded in full");
  std::printf("INFO %" PRIu64 " last fetch reports, %" PRIu64 " slots filled over at a last fetch, %" PRIu64
              " jobs taken before an earlier job of their block was done\n",
              fetch_reports_, fetch_released_, jobs_overlapped_);
  sim_.check(fetch_reports_ == jobs_done_ + static_cast<uint64_t>(interrupted_fetched_),
             "%" PRIu64 " last fetch reports for %" PRIu64 " jobs done", fetch_reports_, jobs_done_);
  std::printf("INFO %" PRIu64 " write bursts, %" PRIu64 " allocations, slot reads", aw_count_, alloc_count_);
  for (int c = 0; c < kCoders; c++) std::printf(" %" PRIu64, slot_reads_[c]);
  std::printf("\n");
}

void Bench::print_throughput() const {
  const char* names[kPerfSets] = {"lossless 64x64, 16 planes, whole-block jobs", "64x64, top 3 planes",
                                  "64x64, 10:1 pass mix (5 to 8 decisions per coefficient)"};
  for (int set = 0; set < kPerfSets; set++) {
    const Throughput& perf = perf_[set];
    if (!perf.jobs) continue;
    std::printf("THROUGHPUT %s: %" PRIu64 " jobs\n", names[set], perf.jobs);
    std::printf("THROUGHPUT   context formation: %.3f coefficients per cycle per coder\n",
                static_cast<double>(perf.coefficients) / static_cast<double>(perf.scan_cycles));
    std::printf("THROUGHPUT   MQ engines: %.3f decisions per cycle per busy engine, %.2f decisions per coefficient\n",
                static_cast<double>(perf.engine_busy) / static_cast<double>(perf.engine_window),
                static_cast<double>(perf.decisions) / static_cast<double>(perf.coefficients));
    std::printf("THROUGHPUT   coder: %.3f coefficients per cycle from job accept to last symbol, bound %.3f, "
                "%.1f%% of the bound (lowest job %.1f%%, %" PRIu64 " jobs under 90%%)\n",
                static_cast<double>(perf.coefficients) / static_cast<double>(perf.job_cycles),
                static_cast<double>(perf.coefficients) / static_cast<double>(perf.bound_cycles),
                100.0 * static_cast<double>(perf.bound_cycles) / static_cast<double>(perf.job_cycles),
                100.0 * perf.lowest_ratio, perf.jobs_below);
  }
}

uint64_t Bench::jobs_below_target() const {
  uint64_t below = 0;
  for (const Throughput& perf : perf_) below += perf.jobs_below;
  return below;
}

// Block contents

std::vector<int32_t> make_coefficients(fj::Rng& rng, Kind kind, int width, int height) {
  const int count = width * height;
  std::vector<int32_t> values(count, 0);
  auto sign = [&](int32_t magnitude) { return (magnitude && rng.chance(0.5)) ? -magnitude : magnitude; };
  switch (kind) {
    case Kind::kZero:
      break;
    case Kind::kSparse: {
      const int bits = static_cast<int>(rng.range(1, 16));
      const double density = rng.chance(0.5) ? 0.01 : 0.05;
      for (auto& v : values)
        if (rng.chance(density)) v = sign(static_cast<int32_t>(rng.range(1, (1u << bits) - 1)));
      break;
    }
    case Kind::kNoise: {
      const int bits = static_cast<int>(rng.range(1, 16));
      for (auto& v : values) v = sign(static_cast<int32_t>(rng.below(1u << bits)));
      break;
    }
    case Kind::kLaplace: {
      const double scale = static_cast<double>(rng.range(1, 2000));
      for (auto& v : values) {
        const double u = (static_cast<double>(rng.next() >> 11) + 0.5) * 0x1.0p-53;
        const double magnitude = -scale * std::log(u) * 0.5;
        v = sign(static_cast<int32_t>(std::min(magnitude, 65535.0)));
      }
      break;
    }
    case Kind::kFlatOne:
      values[rng.below(count)] = sign(static_cast<int32_t>(rng.range(1, 3)));
      break;
    case Kind::kFlatConst: {
      const int32_t magnitude = static_cast<int32_t>(rng.range(1, 65535));
      const bool negative = rng.chance(0.5);
      for (auto& v : values) v = negative ? -magnitude : magnitude;
      break;
    }
    case Kind::kFull16:
      for (auto& v : values) v = sign(static_cast<int32_t>(rng.below(65536)));
      values[rng.below(count)] = sign(static_cast<int32_t>(rng.range(32768, 65535)));
      if (rng.chance(0.5)) values[rng.below(count)] = 65535;
      break;
    case Kind::kRampPlanes:
      // magnitudes of every bit count, so every plane starts somewhere
      for (int i = 0; i < count; i++) {
        const int bits = static_cast<int>(rng.below(17));
        values[i] = bits ? sign(static_cast<int32_t>((1u << (bits - 1)) | rng.below(1u << (bits - 1)))) : 0;
      }
      break;
  }
  return values;
}

// Jobs of consecutive planes from the top
void make_jobs(fj::Rng& rng, Block& block, Split split, uint32_t record_addr) {
  const int planes = block.planes;
  std::vector<int> counts;
  int coded_planes = planes;
  if (planes > 0) {
    if (split == Split::kTruncated) coded_planes = static_cast<int>(rng.range(1, std::min(planes, 4)));
    if (split == Split::kWhole || split == Split::kTruncated) {
      if (split == Split::kTruncated && coded_planes > 1 && rng.chance(0.5)) {
        const int first = static_cast<int>(rng.range(1, coded_planes - 1));
        counts = {first, coded_planes - first};
      } else {
        counts = {coded_planes};
      }
    } else if (split == Split::kSingle) {
      counts.assign(planes, 1);
    } else {
      const int groups = std::min(planes, static_cast<int>(rng.range(2, 3)));
      int left = planes;
      for (int g = 0; g < groups; g++) {
        const int take = g == groups - 1 ? left : static_cast<int>(rng.range(1, left - (groups - 1 - g)));
        counts.push_back(take);
        left -= take;
      }
    }
  } else {
    counts = {0};
  }

  block.coded_passes = 0;
  int top = planes - 1;
  for (int count : counts) {
    block.coded_passes += passes_of_job(planes, top, count);
    top -= count;
  }
  uint32_t layers[4];
  for (auto& layer : layers) layer = static_cast<uint32_t>(rng.range(0, block.coded_passes));
  std::sort(layers, layers + 4);
  layers[3] = static_cast<uint32_t>(block.coded_passes);

  const uint32_t channel = static_cast<uint32_t>(rng.below(kChannels));
  const uint32_t context_id = static_cast<uint32_t>(rng.below(2));
  const uint32_t tile = static_cast<uint32_t>(rng.below(65536));
  const uint32_t zero_planes = static_cast<uint32_t>(rng.below(32));
  top = planes - 1;
  for (size_t j = 0; j < counts.size(); j++) {
    Job job;
    job.channel = channel;
    job.context_id = context_id;
    job.tile_index = tile;
    job.block_index = static_cast<uint32_t>(block.id);
    job.tag = static_cast<uint32_t>(block.id % kBlockTags);
    job.band = static_cast<uint32_t>(block.code.orientation);
    job.width = static_cast<uint32_t>(block.code.width);
    job.height = static_cast<uint32_t>(block.code.height);
    job.num_planes = static_cast<uint32_t>(planes);
    job.zero_planes = zero_planes;
    job.job_index = static_cast<uint32_t>(j);
    job.last_job = j + 1 == counts.size();
    job.top_plane = planes ? static_cast<uint32_t>(top) : 0;
    job.plane_count = static_cast<uint32_t>(counts[j]);
    for (int layer = 0; layer < 4; layer++) job.layer_passes[layer] = layers[layer];
    job.work = static_cast<uint32_t>(rng.below(65536));
    job.record_addr = record_addr;
    block.jobs.push_back(job);
    top -= counts[j];
  }
  block.results.assign(block.jobs.size(), JobResult());
}

void add_block(fj::Rng& rng, std::vector<Block>& blocks, Kind kind, int width, int height, Split split,
               uint32_t& record_next, int perf_set = -1) {
  Block block;
  block.id = static_cast<int>(blocks.size());
  block.kind = kind;
  block.code.width = width;
  block.code.height = height;
  block.code.orientation = static_cast<Orientation>(rng.below(4));
  block.code.coefficients = make_coefficients(rng, kind, width, height);
  block.planes = fj_model::count_planes(block.code.coefficients);
  block.coded = fj_model::encode_block(block.code);
  block.perf_set = perf_set;
  make_jobs(rng, block, split, record_next);
  record_next += kRecordBytes * static_cast<uint32_t>(rng.range(1, 2));
  blocks.push_back(std::move(block));
}

Split random_split(fj::Rng& rng) {
  const uint64_t pick = rng.below(10);
  if (pick < 4) return Split::kWhole;
  if (pick < 7) return Split::kGroups;
  if (pick < 8) return Split::kSingle;
  return Split::kTruncated;
}

Kind random_kind(fj::Rng& rng) {
  static const Kind kinds[] = {Kind::kSparse, Kind::kNoise, Kind::kLaplace, Kind::kLaplace, Kind::kFlatOne,
                               Kind::kFlatConst, Kind::kRampPlanes, Kind::kZero};
  return kinds[rng.below(sizeof(kinds) / sizeof(kinds[0]))];
}

}  // namespace

int main(int argc, char** argv) {
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  fj::Sim<Vfj_coder_tb> sim("coder_unit", argc, argv, 2000000);
  // Diagnosis only: a run with the bound checkers off reports its checks but never passes
  uint64_t assertions = 1;
  sim.plusarg("assertions", assertions);
  if (!assertions) sim.context()->assertOn(false);
  std::string mode = "unit";
  sim.plusarg("mode", mode);
  uint64_t scale = 1;
  sim.plusarg("scale", scale);
  // The short case: one small job, a reset in the middle of the next, that job
  // offered again in the first cycle after the reset, and one more small job
  uint64_t short_run = 0;
  sim.plusarg("short", short_run);
  uint64_t gap_bound = 0;
  const bool check_gap = sim.plusarg("gap_bound", gap_bound);
  uint64_t rate_target = 0;
  sim.plusarg("rate_target", rate_target);

  if (!sim.check(sim->job_bits == kJobBits, "job_t is %d bits, the harness expects %d", sim->job_bits, kJobBits))
    return sim.finish();

  // the build sets the coder buffer size, and the run says which it expects
  uint64_t buffer_pages = kBufferPages;
  sim.plusarg("buffer_pages", buffer_pages);
  if (!sim.check(sim->buffer_pages == buffer_pages, "the build has a coder buffer of %d pages, the run expects %" PRIu64,
                 sim->buffer_pages, buffer_pages))
    return sim.finish();

  fj::Rng rng = sim.rng().fork(1);
  std::vector<Block> blocks;
  uint32_t record_next = kRecordBase;
  Settings settings;
  settings.buffer_pages = static_cast<int>(buffer_pages);

  if (short_run) {
    settings.one_job_per_coder = true;
    settings.in_order = true;
    settings.coders = 1;
    settings.job_rate = 1.0;
    add_block(rng, blocks, Kind::kLaplace, 8, 8, Split::kWhole, record_next);
    add_block(rng, blocks, Kind::kFull16, 32, 32, Split::kWhole, record_next);
    add_block(rng, blocks, Kind::kSparse, 16, 16, Split::kWhole, record_next);
  } else if (mode == "tiny") {
    // one small block at a time
    settings.one_job_per_coder = true;
    settings.blocks_at_once = 1;
    settings.dump_limit = 100;
    const std::vector<std::pair<std::pair<int, int>, std::vector<int32_t>>> tiny = {
        {{1, 1}, {1}},        {{1, 1}, {-1}},          {{1, 1}, {2}},         {{1, 1}, {0}},
        {{2, 1}, {1, 0}},     {{1, 4}, {0, 0, 0, 1}},  {{4, 4}, {0, 0, 0, 0, 0, 5, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0}},
        {{1, 1}, {65535}},    {{3, 3}, {1, 2, 3, 4, 5, 6, 7, 8, 9}}};
    for (const auto& [size, values] : tiny) {
      Block block;
      block.id = static_cast<int>(blocks.size());
      block.kind = Kind::kFlatOne;
      block.code.width = size.first;
      block.code.height = size.second;
      block.code.orientation = Orientation::kLL;
      block.code.coefficients = values;
      block.planes = fj_model::count_planes(values);
      block.coded = fj_model::encode_block(block.code);
      make_jobs(rng, block, Split::kWhole, record_next);
      record_next += kRecordBytes;
      blocks.push_back(std::move(block));
    }
  } else if (mode == "small_buffer") {
    // Blocks larger than a reduced coder buffer, as whole-block jobs so that a job's
    // kept passes are the block's prefix. Small blocks in between must keep every pass.
    // With +early=1 a coder gets its next job while the last one drains, which then
    // still holds pages of the buffer.
    uint64_t early = 0;
    sim.plusarg("early", early);
    settings.one_job_per_coder = early == 0;
    const Kind large[] = {Kind::kNoise, Kind::kFull16, Kind::kRampPlanes, Kind::kLaplace};
    for (int i = 0; i < 8; i++) {
      const int size = i < 4 ? 64 : 32;
      add_block(rng, blocks, large[i % 4], size, size, Split::kWhole, record_next);
    }
    for (int i = 0; i < 8; i++)
      add_block(rng, blocks, random_kind(rng), static_cast<int>(rng.range(1, 64)),
                static_cast<int>(rng.range(1, 64)), Split::kWhole, record_next);
    add_block(rng, blocks, Kind::kFlatOne, 64, 64, Split::kWhole, record_next);
    add_block(rng, blocks, Kind::kZero, 64, 64, Split::kWhole, record_next);
    for (size_t i = blocks.size() - 1; i > 0; i--) std::swap(blocks[i], blocks[rng.below(i + 1)]);
    for (size_t i = 0; i < blocks.size(); i++) {
      blocks[i].id = static_cast<int>(i);
      for (Job& job : blocks[i].jobs) job.block_index = static_cast<uint32_t>(i);
    }
  } else if (mode == "throughput") {
    settings.perf = true;
    settings.one_job_per_coder = true;
    settings.job_rate = 1.0;
    settings.aw_ready = 1.0;
    settings.w_ready = 1.0;
    settings.alloc_ready = 1.0;
    settings.done_ready = 1.0;
    settings.alloc_delay_max = 0;
    settings.b_delay_max = 2;
    for (int i = 0; i < 12; i++)
      add_block(rng, blocks, i % 2 ? Kind::kFull16 : Kind::kRampPlanes, 64, 64, Split::kWhole, record_next, 0);
    for (int i = 0; i < 24; i++) {
      // about 10:1: the top three planes of a typical block
      Block block;
      block.id = static_cast<int>(blocks.size());
      block.kind = Kind::kLaplace;
      block.code.width = 64;
      block.code.height = 64;
      block.code.orientation = static_cast<Orientation>(rng.below(4));
      std::vector<int32_t> values(4096);
      for (auto& v : values) {
        const double u = (static_cast<double>(rng.next() >> 11) + 0.5) * 0x1.0p-53;
        const int32_t magnitude = static_cast<int32_t>(std::min(-300.0 * std::log(u), 65535.0));
        v = rng.chance(0.5) ? -magnitude : magnitude;
      }
      block.code.coefficients = values;
      block.planes = fj_model::count_planes(values);
      block.coded = fj_model::encode_block(block.code);
      make_jobs(rng, block, Split::kWhole, record_next);
      // keep three planes
      Job& only = block.jobs[0];
      only.plane_count = static_cast<uint32_t>(std::min(3, block.planes));
      block.coded_passes = passes_of_job(block.planes, block.planes - 1, static_cast<int>(only.plane_count));
      for (auto& layer : only.layer_passes) layer = std::min<uint32_t>(layer, block.coded_passes);
      only.layer_passes[3] = static_cast<uint32_t>(block.coded_passes);
      block.perf_set = 1;
      record_next += kRecordBytes;
      blocks.push_back(std::move(block));
    }
    for (int i = 0; i < 16; i++) {
      // about 10:1: the top planes that give five to eight decisions per coefficient
      add_block(rng, blocks, Kind::kLaplace, 64, 64, Split::kWhole, record_next, 2);
      Block& block = blocks.back();
      int keep = block.planes;
      uint64_t decisions = 0;
      for (int planes = 1; planes <= block.planes; planes++) {
        decisions = 0;
        for (int k = 0; k < 3 * planes - 2; k++) decisions += block.coded.passes[k].decisions.size();
        if (decisions >= 5 * 4096) {
          keep = planes;
          break;
        }
      }
      Job& only = block.jobs[0];
      only.plane_count = static_cast<uint32_t>(keep);
      block.coded_passes = passes_of_job(block.planes, block.planes - 1, keep);
      for (auto& layer : only.layer_passes) layer = std::min<uint32_t>(layer, block.coded_passes);
      only.layer_passes[3] = static_cast<uint32_t>(block.coded_passes);
    }
  } else if (mode == "gap") {
    // Back-to-back small jobs, each offered as soon as the coder takes jobs
    settings.job_rate = 1.0;
    settings.aw_ready = 1.0;
    settings.w_ready = 1.0;
    settings.alloc_ready = 1.0;
    settings.done_ready = 1.0;
    settings.alloc_delay_max = 0;
    settings.b_delay_max = 2;
    // +shapes=1 takes blocks of every width and height from 1 to 16 instead of 8 x 8
    uint64_t shapes = 0;
    sim.plusarg("shapes", shapes);
    for (int i = 0; i < 96; i++) {
      const int width = shapes ? static_cast<int>(rng.range(1, 16)) : 8;
      const int height = shapes ? static_cast<int>(rng.range(1, 16)) : 8;
      add_block(rng, blocks, Kind::kLaplace, width, height, Split::kWhole, record_next);
    }
  } else {
    // The scheduler gives a coder its next job once the last one is done. The overlap
    // mode offers jobs whenever the coder's ready is high.
    settings.one_job_per_coder = mode != "overlap";
    // every width and every height once, in random pairs
    std::vector<int> widths(64), heights(64);
    for (int i = 0; i < 64; i++) widths[i] = heights[i] = i + 1;
    for (int i = 63; i > 0; i--) {
      std::swap(widths[i], widths[rng.below(i + 1)]);
      std::swap(heights[i], heights[rng.below(i + 1)]);
    }
    for (int i = 0; i < 64; i++)
      add_block(rng, blocks, random_kind(rng), widths[i], heights[i], random_split(rng), record_next);
    // full-size blocks and the corner cases
    for (int i = 0; i < 3; i++) add_block(rng, blocks, random_kind(rng), 32, 32, random_split(rng), record_next);
    add_block(rng, blocks, Kind::kLaplace, 64, 64, Split::kTruncated, record_next);
    add_block(rng, blocks, Kind::kZero, 64, 64, Split::kWhole, record_next);
    add_block(rng, blocks, Kind::kZero, static_cast<int>(rng.range(1, 64)), static_cast<int>(rng.range(1, 64)),
              Split::kWhole, record_next);
    add_block(rng, blocks, Kind::kFull16, 64, 64, Split::kWhole, record_next);
    add_block(rng, blocks, Kind::kFull16, 32, 32, Split::kSingle, record_next);
    add_block(rng, blocks, Kind::kRampPlanes, 64, 64, Split::kGroups, record_next);
    add_block(rng, blocks, Kind::kFlatOne, 64, 64, Split::kWhole, record_next);
    add_block(rng, blocks, Kind::kFlatOne, 1, 1, Split::kWhole, record_next);
    add_block(rng, blocks, Kind::kFlatConst, 64, 64, Split::kSingle, record_next);
    add_block(rng, blocks, Kind::kSparse, 64, 64, Split::kGroups, record_next);
    add_block(rng, blocks, Kind::kNoise, 64, 64, Split::kGroups, record_next);
    for (uint64_t i = 0; i < 8 * scale; i++)
      add_block(rng, blocks, random_kind(rng), static_cast<int>(rng.range(1, 64)),
                static_cast<int>(rng.range(1, 64)), random_split(rng), record_next);
    // mix the corner cases into the stream
    for (size_t i = blocks.size() - 1; i > 0; i--) {
      const size_t k = rng.below(i + 1);
      std::swap(blocks[i], blocks[k]);
    }
    for (size_t i = 0; i < blocks.size(); i++) blocks[i].id = static_cast<int>(i);
    settings.b_error = 0.01;
  }

  // every block is checked against its own model passes first
  for (Block& block : blocks) {
    for (const Job& job : block.jobs) {
      if (!job.plane_count) continue;
      const auto passes = fj_model::encode_job(block.code, static_cast<int>(job.top_plane),
                                               static_cast<int>(job.plane_count));
      const Expected e = expected_of(block, job);
      sim.check(static_cast<int>(passes.size()) == e.count, "model job passes %zu, expected %d", passes.size(),
                e.count);
      for (size_t i = 0; i < passes.size() && i < static_cast<size_t>(e.count); i++)
        sim.check(passes[i].bytes == block.coded.passes[e.first_pass + i].bytes,
                  "model job pass %zu differs from the block's", i);
    }
  }

  uint64_t option = 0;
  if (sim.plusarg("blocks_at_once", option)) settings.blocks_at_once = static_cast<int>(option);
  if (sim.plusarg("backpressure", option) && option == 0) {
    settings.job_rate = settings.aw_ready = settings.w_ready = settings.alloc_ready = settings.done_ready = 1.0;
    settings.alloc_delay_max = 0;
    settings.b_delay_max = 2;
  }
  if (sim.plusarg("write_errors", option) && option == 0) settings.b_error = 0.0;
  if (sim.plusarg("trace_jobs", option)) settings.trace_jobs = option != 0;

  Bench bench(sim, blocks, settings);
  sim.add(bench);
  sim.reset(10);

  uint64_t kinds[8] = {};
  for (const Block& block : blocks) kinds[static_cast<int>(block.kind)]++;
  std::printf("INFO %zu blocks:", blocks.size());
  for (int k = 0; k < 8; k++) std::printf(" %s %" PRIu64, kind_name(static_cast<Kind>(k)), kinds[k]);
  std::printf("\n");

  if (short_run) {
    sim.run_until([&] { return bench.jobs_done() >= 1; });
    sim.run_until([&] { return blocks[1].job_in_flight && !blocks[1].finished; });
    sim.step(rng.range(200, 800));
    sim.check(!blocks[1].finished, "the job meant to be cut by the reset finished before it");
    sim.assert_reset();
    sim.step(rng.range(1, 6));
    sim.release_reset();
    sim.check(bench.interrupted_jobs() == 1, "the reset cut %" PRIu64 " jobs, expected one",
              bench.interrupted_jobs());
  }

  // blocks finish as the jobs come back
  // progress, and a stop when no job has finished for a long time
  uint64_t last_done = 0, last_change = 0, progress = 0;
  sim.run_until([&] {
    const uint64_t done = bench.jobs_done();
    if (done != last_done) {
      last_done = done;
      last_change = sim.cycle();
    }
    if (sim.cycle() >= progress) {
      std::printf("INFO cycle %" PRIu64 ": %" PRIu64 " jobs done\n", sim.cycle(), done);
      progress += 100000;
    }
    if (sim.cycle() - last_change > kStallCycles) {
      sim.error("no job finished for %" PRIu64 " cycles", kStallCycles);
      return true;
    }
    return bench.all_finished();
  });
  sim.step(200);
  bench.final_checks();
  if (mode == "small_buffer" && !short_run) {
    int overflow_blocks = 0;
    for (const Block& block : blocks) overflow_blocks += block.overflow;
    std::printf("INFO coder buffer of %" PRIu64 " pages: %d of %zu blocks dropped %" PRIu64 " passes\n", buffer_pages,
                overflow_blocks, blocks.size(), bench.dropped_passes_);
    sim.check(bench.dropped_passes_ > 0, "no pass was dropped with a coder buffer of %" PRIu64 " pages", buffer_pages);
    std::printf("INFO %" PRIu64 " cycles of buffer writes waited for pages held by a drain\n", bench.page_wait_cycles_);
    if (!settings.one_job_per_coder)
      sim.check(bench.page_wait_cycles_ > 0, "no job waited for pages held by the previous job's drain");
  }
  if (settings.perf) {
    bench.print_throughput();
    if (rate_target)
      sim.check(bench.jobs_below_target() == 0, "%" PRIu64 " jobs under 90%% of their rate bound",
                bench.jobs_below_target());
  }
  if (mode == "gap" && !short_run) {
    uint64_t largest = 0, total = 0;
    for (uint64_t gap : bench.gaps_) {
      largest = std::max(largest, gap);
      total += gap;
    }
    std::printf("GAP %zu job starts: %.1f cycles on average, %" PRIu64 " at most, between the last coefficient "
                "of a job and the first of the next\n", bench.gaps_.size(),
                bench.gaps_.empty() ? 0.0 : static_cast<double>(total) / static_cast<double>(bench.gaps_.size()),
                largest);
    std::printf("GAP cycles by cause: %" PRIu64 " with a lane full, %" PRIu64 " waiting for columns, %" PRIu64
                " with no job in the coder, the rest filling the scan\n",
                bench.gap_stall_, bench.gap_starved_, bench.gap_empty_);
    std::printf("GAP %" PRIu64 " job starts whose job was taken before the last coefficient of the one before: "
                "%" PRIu64 " cycles at most, cycles with a lane full left out\n", bench.taken_gaps_,
                bench.taken_gap_max_);
    sim.check(!bench.gaps_.empty(), "no job followed another on a coder");
    // +gap_taken=1 checks the bound on those job starts only, and otherwise every gap is checked
    uint64_t gap_taken = 0;
    sim.plusarg("gap_taken", gap_taken);
    if (gap_taken) {
      sim.check(bench.taken_gaps_ > 0, "no job was taken before the last coefficient of the one before");
      if (check_gap)
        sim.check(bench.taken_gap_max_ <= gap_bound, "gap of %" PRIu64 " cycles after a job taken in time, bound %" PRIu64,
                  bench.taken_gap_max_, gap_bound);
    } else if (check_gap) {
      sim.check(largest <= gap_bound, "gap of %" PRIu64 " cycles, bound %" PRIu64, largest, gap_bound);
    }
  }
  if (!assertions) sim.error("assertions were switched off with +assertions=0, so this run cannot pass");
  return sim.finish();
}
