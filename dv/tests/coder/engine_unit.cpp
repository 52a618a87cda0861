// One MQ engine against the model's MQ encoder: random passes on six lanes,
// dropped passes, backpressure, and the issue rate while two lanes hold symbols
#include <algorithm>
#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <string>
#include <vector>

#include "Vfj_engine_tb.h"
#include "fj_model_mq.h"
#include "sim.h"
#include "verilated.h"

namespace {

constexpr int kLanes = 6;
constexpr int kSymbolBits = 6;
constexpr uint64_t kJobStallCycles = 20000;

struct Beat {
  int context = 0;
  int bit = 0;
  bool last = false;
  bool none = false;
};

struct Lane {
  bool active = false;
  std::vector<fj_model::Decision> decisions;
  std::deque<Beat> beats;
  int remaining_issues = 0;  // decisions and the flush not yet issued
  bool dropped = false;
  uint64_t drop_cycle = 0;
  std::vector<uint8_t> bytes;
  int entries = 0;
  bool terminated = false;
  bool presented = false;  // a beat once offered stays until taken
};

enum class Kind { kDense, kRandom };

class Bench : public fj::Agent {
 public:
  Bench(fj::Sim<Vfj_engine_tb>& sim) : sim_(sim), top_(sim.top()), rng_(sim.rng().fork(3)) {}

  // A new job: passes on some lanes, started by a job_start pulse
  void start_job(Kind kind) {
    kind_ = kind;
    phase_ = Phase::kStart;
    job_cycles_ = 0;
    first_issue_seen_ = false;
    const int active = kind == Kind::kDense ? static_cast<int>(rng_.range(2, kLanes))
                                            : static_cast<int>(rng_.range(1, kLanes));
    for (int l = 0; l < kLanes; l++) {
      Lane& lane = lanes_[l];
      lane = Lane();
      lane.active = l < active;
      if (kind == Kind::kRandom && rng_.chance(0.3)) lane.active = !lane.active;
      if (!lane.active) continue;
      int count = static_cast<int>(rng_.range(kind == Kind::kDense ? 20 : 0, short_ ? 60 : 400));
      if (kind == Kind::kRandom && rng_.chance(0.1)) count = 0;
      // each context has its own skew, so that runs of MPS and LPS both occur
      double bias[fj_model::kContextCount];
      for (double& b : bias) b = rng_.chance(0.5) ? 0.5 : (rng_.chance(0.5) ? 0.05 : 0.95);
      for (int d = 0; d < count; d++) {
        const int context = static_cast<int>(rng_.below(fj_model::kContextCount));
        const int bit = rng_.chance(bias[context]) ? 1 : 0;
        lane.decisions.push_back({static_cast<uint8_t>(context), static_cast<uint8_t>(bit)});
        lane.beats.push_back({context, bit, d + 1 == count, false});
      }
      if (count == 0) lane.beats.push_back({0, 0, true, true});
      lane.remaining_issues = count + 1;
      if (kind == Kind::kRandom && rng_.chance(0.2)) {
        lane.dropped = true;
        lane.drop_cycle = rng_.below(static_cast<uint64_t>(count) * 3 + 2);
      }
    }
    jobs_started_++;
  }

  bool job_over() const { return phase_ == Phase::kDone; }

  void drive(const fj::Tick& tick) override {
    top_.job_start = 0;
    top_.lanes_open_next = 0;
    top_.lane_valid = 0;
    top_.lane_last = 0;
    top_.lane_none = 0;
    top_.lane_drop = 0;
    uint64_t symbols = rng_.next();
    top_.out_ready = !tick.in_reset && (kind_ == Kind::kDense || rng_.chance(0.6));
    if (tick.in_reset || phase_ == Phase::kIdle || phase_ == Phase::kDone) {
      top_.lane_sym = symbols & ((1ull << (kLanes * kSymbolBits)) - 1);
      return;
    }
    // The lanes open in the cycle after the start pulse, as in the block coder
    if (phase_ == Phase::kStart) {
      top_.job_start = 1;
      top_.lanes_open_next = 1;
      top_.lane_sym = symbols & ((1ull << (kLanes * kSymbolBits)) - 1);
      return;
    }
    top_.lanes_open_next = 1;
    for (int l = 0; l < kLanes; l++) {
      Lane& lane = lanes_[l];
      if (!lane.active) continue;
      if (lane.dropped && job_cycles_ >= lane.drop_cycle) top_.lane_drop |= 1u << l;
      if (lane.beats.empty()) continue;
      if (kind_ == Kind::kRandom && !lane.presented && !rng_.chance(0.7)) continue;
      lane.presented = true;
      const Beat& beat = lane.beats.front();
      top_.lane_valid |= 1u << l;
      top_.lane_last |= static_cast<uint32_t>(beat.last) << l;
      top_.lane_none |= static_cast<uint32_t>(beat.none) << l;
      const uint64_t field = (static_cast<uint64_t>(beat.context) << 1) | static_cast<uint64_t>(beat.bit);
      symbols &= ~(0x3full << (kSymbolBits * l));
      symbols |= field << (kSymbolBits * l);
    }
    top_.lane_sym = symbols & ((1ull << (kLanes * kSymbolBits)) - 1);
  }

  void commit(const fj::Tick& tick) override {
    if (tick.in_reset) return;
    commit_output();
    if (phase_ == Phase::kStart) {
      phase_ = Phase::kRun;
      return;
    }
    if (phase_ != Phase::kRun) return;
    job_cycles_++;

    // issue rate while two lanes hold symbols
    int holding = 0;
    for (const Lane& lane : lanes_)
      if (lane.active && !lane.dropped && lane.remaining_issues > 0) holding++;
    if (top_.mon_issue) first_issue_seen_ = true;
    if (kind_ == Kind::kDense && first_issue_seen_ && holding >= 2) {
      dense_cycles_++;
      if (top_.mon_issue) dense_decisions_++;
      else if (missed_++ < 5)
        sim_.error("cycle %" PRIu64 ": no decision issued while %d lanes hold symbols (held 0x%02x credit %d)",
                   tick.cycle, holding, top_.mon_held, top_.mon_credit);
    }
    if (top_.mon_issue) {
      const int slot = top_.mon_issue_slot;
      if (!sim_.check(slot < kLanes && lanes_[slot].active, "issue for lane %d, which has no pass", slot)) return;
      Lane& lane = lanes_[slot];
      if (lane.dropped && (top_.lane_drop >> slot & 1))
        sim_.error("cycle %" PRIu64 ": lane %d issued after its pass was dropped", tick.cycle, slot);
      lane.remaining_issues--;
      if (lane.remaining_issues < 0 && !lane.dropped) sim_.error("lane %d issued more than its pass holds", slot);
      issued_++;
    }

    for (int l = 0; l < kLanes; l++) {
      Lane& lane = lanes_[l];
      if (!lane.active || lane.beats.empty()) continue;
      if ((top_.lane_valid >> l & 1) && (top_.lane_ready >> l & 1)) {
        lane.beats.pop_front();
        lane.presented = false;
      }
    }

    // the job is over once every active lane is finished and the engine is idle
    bool over = top_.idle;
    for (int l = 0; l < kLanes; l++)
      if (lanes_[l].active && !(top_.lane_finished >> l & 1)) over = false;
    if (over) finish_job();
    if (job_cycles_ > kJobStallCycles && phase_ == Phase::kRun) {
      sim_.error("job %d did not finish in %" PRIu64 " cycles", jobs_started_, kJobStallCycles);
      phase_ = Phase::kDone;
    }
  }

  void reset() override {
    phase_ = Phase::kIdle;
    for (Lane& lane : lanes_) lane = Lane();
  }

  void print_summary() const {
    std::printf("INFO %d jobs, %" PRIu64 " decisions and flushes issued, %d passes compared\n", jobs_done_, issued_,
                passes_checked_);
    std::printf("RATE engine: %" PRIu64 " cycles with two or more lanes holding symbols, %" PRIu64
                " decisions issued in them\n", dense_cycles_, dense_decisions_);
  }

  uint64_t dense_cycles() const { return dense_cycles_; }
  int passes_checked() const { return passes_checked_; }
  void set_short(bool value) { short_ = value; }

 private:
  enum class Phase { kIdle, kStart, kRun, kDone };

  // Output entries: 32-bit words of a pass, the last entry with its length
  void commit_output() {
    if (!top_.out_valid || !top_.out_ready) return;
    const auto& word = top_.out_entry;
    auto bits = [&](int lsb, int width) {
      uint64_t value = 0;
      for (int b = 0; b < width; b++) value |= static_cast<uint64_t>((word[(lsb + b) / 32] >> ((lsb + b) % 32)) & 1u) << b;
      return value;
    };
    const int length = static_cast<int>(bits(0, 16));
    const bool last = bits(16, 1);
    const bool two_words = bits(17, 1);
    const uint32_t word1 = static_cast<uint32_t>(bits(18, 32));
    const uint32_t word0 = static_cast<uint32_t>(bits(50, 32));
    const int slot = static_cast<int>(bits(82, 3));
    if (!sim_.check(slot < kLanes && lanes_[slot].active, "output entry for lane %d, which has no pass", slot)) return;
    Lane& lane = lanes_[slot];
    if (!sim_.check(!lane.terminated, "output entry for lane %d after its pass ended", slot)) return;
    for (int b = 0; b < 4; b++) lane.bytes.push_back(static_cast<uint8_t>(word0 >> (8 * b)));
    if (last && two_words)
      for (int b = 0; b < 4; b++) lane.bytes.push_back(static_cast<uint8_t>(word1 >> (8 * b)));
    if (!last) {
      lane.entries++;
      return;
    }
    lane.terminated = true;
    const int whole = 4 * lane.entries;
    sim_.check(length >= whole && length <= static_cast<int>(lane.bytes.size()),
               "lane %d: length %d after %d full words", slot, length, lane.entries);
    lane.bytes.resize(std::min<size_t>(lane.bytes.size(), static_cast<size_t>(length)));
  }

  void finish_job() {
    for (int l = 0; l < kLanes; l++) {
      Lane& lane = lanes_[l];
      if (!lane.active || lane.dropped) continue;
      fj_model::MqEncoder encoder;
      for (const auto& d : lane.decisions) encoder.encode(d.context, d.bit);
      const std::vector<uint8_t> expected = encoder.flush();
      passes_checked_++;
      if (!lane.terminated) {
        sim_.error("job %d lane %d: pass of %zu decisions never terminated", jobs_started_, l, lane.decisions.size());
        continue;
      }
      if (lane.bytes != expected && mismatches_++ < 5) {
        sim_.error("job %d lane %d: %zu bytes, model %zu (%zu decisions)", jobs_started_, l, lane.bytes.size(),
                   expected.size(), lane.decisions.size());
        std::printf("INFO   seen:");
        for (size_t b = 0; b < lane.bytes.size() && b < 24; b++) std::printf(" %02x", lane.bytes[b]);
        std::printf("\nINFO   model:");
        for (size_t b = 0; b < expected.size() && b < 24; b++) std::printf(" %02x", expected[b]);
        std::printf("\n");
      }
      if (lane.remaining_issues != 0)
        sim_.error("job %d lane %d: %d issues missing", jobs_started_, l, lane.remaining_issues);
    }
    jobs_done_++;
    phase_ = Phase::kDone;
  }

  fj::Sim<Vfj_engine_tb>& sim_;
  Vfj_engine_tb& top_;
  fj::Rng rng_;
  Lane lanes_[kLanes];
  Kind kind_ = Kind::kDense;
  Phase phase_ = Phase::kIdle;
  uint64_t job_cycles_ = 0;
  bool first_issue_seen_ = false;
  bool short_ = false;
  int jobs_started_ = 0;
  int jobs_done_ = 0;
  int passes_checked_ = 0;
  int mismatches_ = 0;
  int missed_ = 0;
  uint64_t issued_ = 0;
  uint64_t dense_cycles_ = 0;
  uint64_t dense_decisions_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  fj::Sim<Vfj_engine_tb> sim("engine_unit", argc, argv, 2000000);
  uint64_t short_run = 0;
  sim.plusarg("short", short_run);

  Bench bench(sim);
  bench.set_short(short_run != 0);
  sim.add(bench);
  sim.reset(10);

  fj::Rng rng = sim.rng().fork(5);
  const int jobs = short_run ? 6 : 400;
  bool reset_done = false;
  for (int j = 0; j < jobs && sim.running(); j++) {
    const Kind kind = (j % 2 == 0) ? Kind::kDense : Kind::kRandom;
    bench.start_job(kind);
    // a reset in the middle of the second job, and the next job in the first cycle after it
    if (j == 1 && !reset_done) {
      sim.step(rng.range(3, 40));
      sim.assert_reset();
      sim.step(rng.range(1, 6));
      sim.release_reset();
      reset_done = true;
      bench.start_job(Kind::kDense);
    }
    sim.run_until([&] { return bench.job_over(); });
    sim.step(rng.range(0, 3));
  }
  bench.print_summary();
  sim.check(bench.dense_cycles() > 0, "no cycle had two lanes holding symbols");
  sim.check(bench.passes_checked() > 0, "no pass was compared with the model");
  return sim.finish();
}
