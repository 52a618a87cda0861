// Clock, reset, watchdog and error accounting around a Verilated top
#pragma once

#include <cinttypes>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <string>
#include <vector>

#include "verilated.h"

namespace fj {

// xoshiro256** seeded through splitmix64
class Rng {
 public:
  explicit Rng(uint64_t seed = 1) { reseed(seed); }

  void reseed(uint64_t seed) {
    uint64_t x = seed;
    for (auto& word : state_) {
      x += 0x9e3779b97f4a7c15ull;
      uint64_t z = x;
      z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
      z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
      word = z ^ (z >> 31);
    }
  }

  uint64_t next() {
    const uint64_t result = rotl(state_[1] * 5, 7) * 9;
    const uint64_t t = state_[1] << 17;
    state_[2] ^= state_[0];
    state_[3] ^= state_[1];
    state_[1] ^= state_[2];
    state_[0] ^= state_[3];
    state_[2] ^= t;
    state_[3] = rotl(state_[3], 45);
    return result;
  }

  // Uniform in [0, bound), without modulo bias
  uint64_t below(uint64_t bound) {
    if (bound <= 1) return 0;
    const uint64_t limit = UINT64_MAX - UINT64_MAX % bound;
    uint64_t value;
    do {
      value = next();
    } while (value >= limit);
    return value % bound;
  }

  // Uniform in [low, high]
  uint64_t range(uint64_t low, uint64_t high) {
    if (high <= low) return low;
    return low + below(high - low + 1);
  }

  bool chance(double probability) {
    if (probability <= 0.0) return false;
    if (probability >= 1.0) return true;
    return static_cast<double>(next() >> 11) * 0x1.0p-53 < probability;
  }

  // Separate stream per agent, so adding one agent leaves the others' draws alone
  Rng fork(uint64_t salt) { return Rng(next() ^ (salt * 0xd1b54a32d192ed03ull)); }

 private:
  static uint64_t rotl(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }
  uint64_t state_[4];
};

// Error counting shared by the harness and its agents
class Checker {
 public:
  explicit Checker(unsigned print_limit = 10) : print_limit_(print_limit) {}

  void set_cycle_source(const uint64_t* cycle) { cycle_ = cycle; }

  void error(const char* format, ...) __attribute__((format(printf, 2, 3))) {
    va_list args;
    va_start(args, format);
    verror(format, args);
    va_end(args);
  }

  void verror(const char* format, va_list args) {
    ++errors_;
    if (errors_ > print_limit_) return;
    std::fprintf(stdout, "ERROR cycle=%" PRIu64 ": ", cycle_ ? *cycle_ : 0);
    std::vfprintf(stdout, format, args);
    std::fputc('\n', stdout);
    if (errors_ == print_limit_) std::fprintf(stdout, "(further errors are counted, not printed)\n");
    std::fflush(stdout);
  }

  bool check(bool condition, const char* format, ...) __attribute__((format(printf, 3, 4))) {
    if (condition) return true;
    va_list args;
    va_start(args, format);
    verror(format, args);
    va_end(args);
    return false;
  }

  bool expect_eq(uint64_t seen, uint64_t expected, const char* what) {
    return check(seen == expected, "%s: expected 0x%" PRIx64 ", seen 0x%" PRIx64, what, expected, seen);
  }

  uint64_t errors() const { return errors_; }

 private:
  const uint64_t* cycle_ = nullptr;
  unsigned print_limit_;
  uint64_t errors_ = 0;
};

// FJ_CHECK(sim.checker(), a == b, "row %d", row) names the failing expression and line
#define FJ_CHECK(checker, condition, ...)                                                   \
  ((condition) ? true                                                                       \
               : ((checker).error("%s:%d: %s: %s", __FILE__, __LINE__, #condition,          \
                                  ::fj::detail::format_text(__VA_ARGS__).c_str()),          \
                  false))

namespace detail {
inline std::string format_text() { return std::string(); }
inline std::string format_text(const char* format, ...) __attribute__((format(printf, 1, 2)));
inline std::string format_text(const char* format, ...) {
  char text[512];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof(text), format, args);
  va_end(args);
  return std::string(text);
}
}  // namespace detail

// What an agent sees of the clock
struct Tick {
  uint64_t cycle;
  bool in_reset;
  uint64_t reset_cycles;  // consecutive cycles with rst_n low, this one included
};

// A bus model. drive() sets the top's inputs after the falling edge; commit() samples the
// handshakes just before the rising edge and must not write any input.
class Agent {
 public:
  virtual ~Agent() = default;
  virtual void drive(const Tick& tick) = 0;
  virtual void commit(const Tick& tick) = 0;
  virtual void reset() {}
  virtual void report(FILE* out) const { (void)out; }
};

// Plusarg "+name=value" as an unsigned number (decimal or 0x hex)
inline bool plusarg_number(VerilatedContext* context, const char* name, uint64_t& value) {
  const std::string head = std::string(name) + "=";
  const char* match = context->commandArgsPlusMatch(head.c_str());
  if (!match || !*match) return false;
  const char* text = match + 1 + head.size();
  char* end = nullptr;
  const unsigned long long parsed = std::strtoull(text, &end, 0);
  if (end == text || *end) {
    std::fprintf(stdout, "ERROR: plusarg +%s%s is not a number\n", head.c_str(), text);
    std::exit(2);
  }
  value = parsed;
  return true;
}

inline bool plusarg_text(VerilatedContext* context, const char* name, std::string& value) {
  const std::string head = std::string(name) + "=";
  const char* match = context->commandArgsPlusMatch(head.c_str());
  if (!match || !*match) return false;
  value = match + 1 + head.size();
  return true;
}

inline bool plusarg_flag(VerilatedContext* context, const char* name) {
  const char* match = context->commandArgsPlusMatch(name);
  return match && *match && std::strcmp(match + 1, name) == 0;
}

template <class Top>
class Sim {
 public:
  Sim(const char* test, int argc, char** argv, uint64_t default_cycles = 100000)
      : test_(test), context_(new VerilatedContext), max_cycles_(default_cycles) {
    context_->commandArgs(argc, argv);
    plusarg_text(context_.get(), "test", test_);
    plusarg_number(context_.get(), "seed", seed_);
    plusarg_number(context_.get(), "cycles", max_cycles_);
    plusarg_number(context_.get(), "stop_on_error", stop_on_error_);
    rng_.reseed(seed_);
    checker_.set_cycle_source(&cycle_);

#ifdef FJ_FOURSTATE
    // X or Z on a checked output counts as an error of the test
    fj_fourstate::set_x_handler(
        [](void* user, const char* message) { static_cast<Sim*>(user)->checker_.error("%s", message); }, this);
#endif
    top_.reset(new Top(context_.get(), "TOP"));
    top_->clk = 0;
    top_->rst_n = 0;
    top_->eval();
  }

  ~Sim() {
#ifdef FJ_FOURSTATE
    fj_fourstate::set_x_handler(nullptr, nullptr);
#endif
    top_.reset();
    context_.reset();
  }

  Sim(const Sim&) = delete;
  Sim& operator=(const Sim&) = delete;

  Top* operator->() { return top_.get(); }
  Top& top() { return *top_; }
  VerilatedContext* context() { return context_.get(); }
  Rng& rng() { return rng_; }
  Checker& checker() { return checker_; }
  const char* test() const { return test_.c_str(); }
  uint64_t seed() const { return seed_; }
  uint64_t cycle() const { return cycle_; }
  uint64_t max_cycles() const { return max_cycles_; }
  bool in_reset() const { return reset_cycles_ > 0; }
  bool timed_out() const { return timed_out_; }

  // X or Z on an output after the last eval(); always false in a two-state build
  bool unknown(const char* port) const {
#ifdef FJ_FOURSTATE
    return top_->has_x(port);
#else
    (void)port;
    return false;
#endif
  }
  // With +stop_on_error=1 the first error ends the run as the watchdog does, so that a
  // mutant that has already failed does not run on to the cycle limit
  bool running() const {
    return !timed_out_ && !finished_early_ && !(stop_on_error_ != 0 && checker_.errors() > 0);
  }

  void add(Agent& agent) { agents_.push_back(&agent); }

  bool plusarg(const char* name, uint64_t& value) { return plusarg_number(context_.get(), name, value); }
  bool plusarg(const char* name, std::string& value) { return plusarg_text(context_.get(), name, value); }

  // One clock period. The watchdog fires once the cycle limit is reached.
  void step(uint64_t count = 1) {
    for (uint64_t n = 0; n < count && running(); ++n) step_once();
  }

  // rst_n low for the given number of cycles, then high. The agents drop their traffic.
  void reset(uint64_t cycles = 8, bool reset_agents = true) {
    assert_reset(reset_agents);
    step(cycles);
    release_reset();
  }

  // Mid-traffic reset is built from these two
  void assert_reset(bool reset_agents = true) {
    top_->rst_n = 0;
    if (reset_agents)
      for (Agent* agent : agents_) agent->reset();
  }

  void release_reset() { top_->rst_n = 1; }

  // Steps until done() holds; false if the watchdog or $finish came first
  template <class Predicate>
  bool run_until(Predicate done) {
    while (running()) {
      if (done()) return true;
      step_once();
    }
    return false;
  }

  bool check(bool condition, const char* format, ...) __attribute__((format(printf, 3, 4))) {
    if (condition) return true;
    va_list args;
    va_start(args, format);
    checker_.verror(format, args);
    va_end(args);
    return false;
  }

  void error(const char* format, ...) __attribute__((format(printf, 2, 3))) {
    va_list args;
    va_start(args, format);
    checker_.verror(format, args);
    va_end(args);
  }

  // Prints the closing line and gives the process exit code
  int finish() {
    if (finished_early_)
      checker_.error("the design called $finish at cycle %" PRIu64, cycle_);
    top_->final();
    for (const Agent* agent : agents_) agent->report(stdout);
    std::fprintf(stdout, "cycles=%" PRIu64 "\n", cycle_);
    const uint64_t errors = checker_.errors();
    if (errors == 0)
      std::fprintf(stdout, "PASS %s seed=%" PRIu64 "\n", test_.c_str(), seed_);
    else
      std::fprintf(stdout, "FAIL %s seed=%" PRIu64 " errors=%" PRIu64 "\n", test_.c_str(), seed_, errors);
    std::fflush(stdout);
    return errors == 0 ? 0 : 1;
  }

 private:
  void step_once() {
    if (cycle_ >= max_cycles_) {
      if (!timed_out_) checker_.error("watchdog: no finish within %" PRIu64 " cycles", max_cycles_);
      timed_out_ = true;
      return;
    }

    reset_cycles_ = top_->rst_n ? 0 : reset_cycles_ + 1;
    const Tick tick{cycle_, reset_cycles_ > 0, reset_cycles_};

    // falling edge, then the agents' inputs for this cycle
    top_->clk = 0;
    top_->eval();
    context_->timeInc(1);
    for (Agent* agent : agents_) agent->drive(tick);
    top_->eval();

    // handshakes as they stand at the rising edge
    for (Agent* agent : agents_) agent->commit(tick);
    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);

    ++cycle_;
    if (context_->gotFinish()) finished_early_ = true;
  }

  std::string test_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Top> top_;
  Rng rng_;
  Checker checker_;
  std::vector<Agent*> agents_;
  uint64_t seed_ = 1;
  uint64_t max_cycles_;
  uint64_t cycle_ = 0;
  uint64_t reset_cycles_ = 0;
  uint64_t stop_on_error_ = 0;
  bool timed_out_ = false;
  bool finished_early_ = false;
};

}  // namespace fj
