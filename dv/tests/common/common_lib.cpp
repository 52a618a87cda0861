// Random test of the common library against C++ models
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vfj_common_tb.h"
#include "verilated.h"

namespace {

const char *kTestName = "common_lib";

// Geometry of fj_common_tb
const int kFifoCount = 8;
const int kDataWidth = 32;
const int kCountWidth = 16;
const int kRequesters = 5;
const int kRamCount = 3;
const int kRamAddrWidth = 16;
const int kRamDataWidth = 160;

struct FifoConfig {
  int width;
  int depth;
  int almost_full;
  bool ram;  // output appears some cycles after the push
  bool full_rate;  // one transfer per cycle when never stalled
};

const FifoConfig kFifos[kFifoCount] = {
    {16, 5, 4, false, true},   {16, 7, 5, false, true},    {16, 16, 12, false, true},
    {16, 3, 2, true, false},   {32, 300, 290, true, true}, {16, 1, 1, false, false},
    {32, 48, 28, false, true}, {24, 12, 11, false, true},
};

struct RamConfig {
  int depth;
  int width;
};

const RamConfig kSp[kRamCount] = {{1024, 22}, {300, 130}, {64, 40}};
const RamConfig kTp[kRamCount] = {{200, 50}, {64, 100}, {40, 20}};

// Longest wait from push to out_valid in RAM storage
const int kRamFifoLatency = 3;
const uint64_t kWatchdogCycles = 5000;

// The short case (+short=1): reset, traffic, one reset in mid-traffic and traffic after it
const uint64_t kShortCycles = 4000;
const uint64_t kShortResetFirst = 1500;
const uint64_t kShortResetSpread = 1000;

uint64_t mask_of(int width) { return width >= 64 ? ~0ull : ((1ull << width) - 1); }

// Bit fields of wide ports
void put_bits(uint32_t *words, int lsb, int width, const std::vector<uint32_t> &value) {
  for (int bit = 0; bit < width; bit++) {
    int dst = lsb + bit;
    uint32_t v = (value[bit / 32] >> (bit % 32)) & 1u;
    words[dst / 32] = (words[dst / 32] & ~(1u << (dst % 32))) | (v << (dst % 32));
  }
}

std::vector<uint32_t> get_bits(const uint32_t *words, int lsb, int width) {
  std::vector<uint32_t> value((width + 31) / 32, 0);
  for (int bit = 0; bit < width; bit++) {
    int src = lsb + bit;
    uint32_t v = (words[src / 32] >> (src % 32)) & 1u;
    value[bit / 32] |= v << (bit % 32);
  }
  return value;
}

void put_field(uint64_t &word, int lsb, int width, uint64_t value) {
  uint64_t m = mask_of(width) << lsb;
  word = (word & ~m) | ((value << lsb) & m);
}

uint64_t get_field(uint64_t word, int lsb, int width) { return (word >> lsb) & mask_of(width); }

std::string hex(const std::vector<uint32_t> &value) {
  std::string text;
  char buffer[16];
  for (int i = static_cast<int>(value.size()) - 1; i >= 0; i--) {
    snprintf(buffer, sizeof(buffer), "%08x", value[i]);
    text += buffer;
  }
  return text;
}

struct Producer {
  bool valid = false;
  uint64_t data = 0;
};

struct QueueModel {
  std::deque<uint64_t> entries;
  Producer producer;
  int hidden_cycles = 0;  // cycles with entries but no out_valid
  uint64_t pops = 0;
};

struct Requester {
  bool active = false;
  int beats_left = 0;
  bool gap = false;
  int others_served = 0;
};

struct ArbModel {
  int last = kRequesters - 1;
  bool locked = false;
  bool burst = false;
  int locked_index = 0;
  int burst_owner = -1;
  Requester requesters[kRequesters];
  uint64_t bursts = 0;
  uint64_t beats = 0;
  int worst_wait = 0;
};

struct RamModel {
  std::vector<std::vector<uint32_t>> words;
  std::vector<bool> written;
  std::vector<int> written_list;
  bool read_pending = false;
  int read_addr = 0;
  std::vector<uint32_t> expected;
  uint64_t reads_checked = 0;
  void init(int depth, int width) {
    words.assign(depth, std::vector<uint32_t>((width + 31) / 32, 0));
    written.assign(depth, false);
    written_list.clear();
  }
  void write(int addr, const std::vector<uint32_t> &value) {
    words[addr] = value;
    if (!written[addr]) {
      written[addr] = true;
      written_list.push_back(addr);
    }
  }
};

class Test {
 public:
  Test(VerilatedContext *context, uint64_t seed, uint64_t cycles, bool short_case)
      : context_(context), top_(new Vfj_common_tb{context}), random_(seed), seed_(seed),
        cycles_(short_case ? std::min(cycles, kShortCycles) : cycles), short_case_(short_case) {
    for (int i = 0; i < kRamCount; i++) {
      sp_[i].init(kSp[i].depth, kSp[i].width);
      tp_[i].init(kTp[i].depth, kTp[i].width);
    }
  }

  ~Test() { top_->final(); }

  int run();

 private:
  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(random_) < p; }
  int below(int n) { return std::uniform_int_distribution<int>(0, n - 1)(random_); }
  uint64_t bits(int width) { return random_() & mask_of(width); }
  std::vector<uint32_t> wide_random(int width) {
    std::vector<uint32_t> value((width + 31) / 32);
    for (auto &word : value) word = static_cast<uint32_t>(random_());
    if (width % 32) value.back() &= (1u << (width % 32)) - 1;
    return value;
  }

  void fail(const std::string &why) {
    if (failed_) return;
    failed_ = true;
    printf("FAIL %s seed=%llu cycle=%llu: %s\n", kTestName, (unsigned long long)seed_,
           (unsigned long long)cycle_, why.c_str());
  }

  void new_phase();
  void reset_models();
  void drive();
  void check_and_commit();
  void check_rams_after_edge();
  void tick();

  VerilatedContext *context_;
  std::unique_ptr<Vfj_common_tb> top_;
  std::mt19937_64 random_;
  uint64_t seed_;
  uint64_t cycles_;
  bool short_case_;
  uint64_t cycle_ = 0;
  bool failed_ = false;

  bool in_reset_ = true;
  uint64_t reset_start_ = 0;
  bool first_after_reset_ = false;
  uint64_t reset_until_ = 4;
  uint64_t next_reset_ = 0;
  uint64_t resets_ = 0;

  double p_in_ = 0.5;
  double p_out_ = 0.5;
  double p_request_ = 0.3;
  double p_arb_ready_ = 0.7;
  bool full_rate_phase_ = false;
  uint64_t phase_start_ = 0;
  uint64_t last_progress_ = 0;

  QueueModel fifos_[kFifoCount];
  QueueModel slices_[2];
  ArbModel arb_;
  RamModel sp_[kRamCount];
  RamModel tp_[kRamCount];
  uint64_t tp_collisions_ = 0;
};

void Test::new_phase() {
  static const double kRates[] = {0.1, 0.5, 0.9, 1.0};
  full_rate_phase_ = chance(0.2);
  if (full_rate_phase_) {
    p_in_ = 1.0;
    p_out_ = 1.0;
  } else {
    p_in_ = kRates[below(4)];
    p_out_ = kRates[below(4)];
  }
  p_request_ = kRates[below(4)];
  p_arb_ready_ = kRates[below(4)];
  phase_start_ = cycle_;
}

void Test::reset_models() {
  for (auto &fifo : fifos_) {
    fifo.entries.clear();
    fifo.producer = Producer{};
    fifo.hidden_cycles = 0;
  }
  for (auto &slice : slices_) {
    slice.entries.clear();
    slice.producer = Producer{};
  }
  ArbModel fresh;
  fresh.bursts = arb_.bursts;
  fresh.beats = arb_.beats;
  fresh.worst_wait = arb_.worst_wait;
  arb_ = fresh;
  for (auto &ram : sp_) ram.read_pending = false;
  for (auto &ram : tp_) ram.read_pending = false;
}

// Inputs for this cycle, chosen without looking at any ready
void Test::drive() {
  top_->rst_n = in_reset_ ? 0 : 1;

  // Every producer, consumer, requester and RAM port is busy in the first cycle after a reset
  const bool eager = first_after_reset_;
  const double p_in = eager ? 1.0 : p_in_;
  const double p_out = eager ? 1.0 : p_out_;

  // FIFO producers and consumers
  top_->fifo_in_valid = 0;
  top_->fifo_out_ready = 0;
  for (int i = 0; i < kFifoCount; i++) {
    Producer &producer = fifos_[i].producer;
    if (!in_reset_ && !producer.valid && chance(p_in)) {
      producer.valid = true;
      producer.data = bits(kFifos[i].width);
    }
    if (producer.valid) top_->fifo_in_valid |= 1u << i;
    top_->fifo_in_data[i] = static_cast<uint32_t>(producer.valid ? producer.data : bits(32));
    if (chance(p_out)) top_->fifo_out_ready |= 1u << i;
  }

  // Skid buffer and register slice
  top_->slice_in_valid = 0;
  top_->slice_out_ready = 0;
  uint64_t slice_data = 0;
  for (int i = 0; i < 2; i++) {
    Producer &producer = slices_[i].producer;
    if (!in_reset_ && !producer.valid && chance(p_in)) {
      producer.valid = true;
      producer.data = bits(kDataWidth);
    }
    if (producer.valid) top_->slice_in_valid |= 1u << i;
    put_field(slice_data, i * kDataWidth, kDataWidth, producer.valid ? producer.data : bits(32));
    if (chance(p_out)) top_->slice_out_ready |= 1u << i;
  }
  top_->slice_in_data = slice_data;

  // Arbiter requesters. A burst may pause its request for a cycle.
  top_->arb_request = 0;
  for (int i = 0; i < kRequesters; i++) {
    Requester &requester = arb_.requesters[i];
    if (!in_reset_ && !requester.active && (eager || chance(p_request_))) {
      requester.active = true;
      requester.beats_left = chance(0.3) ? 1 + below(6) : 1;
      requester.others_served = 0;
    }
    requester.gap = requester.active && arb_.burst_owner == i && chance(0.1);
    if (requester.active && !requester.gap) top_->arb_request |= 1u << i;
  }
  top_->arb_ready = (eager || chance(p_arb_ready_)) ? 1 : 0;
  top_->arb_hold = 0;

  // Single-port RAMs
  top_->sp_ce = 0;
  top_->sp_we = 0;
  uint64_t sp_addr = 0;
  for (int i = 0; i < kRamCount; i++) {
    RamModel &ram = sp_[i];
    ram.read_pending = false;
    int addr = below(kSp[i].depth);
    std::vector<uint32_t> data = wide_random(kSp[i].width);
    if (!in_reset_ && (eager || chance(0.8))) {
      bool write = ram.written_list.empty() || chance(0.5);
      top_->sp_ce |= 1u << i;
      if (write) {
        top_->sp_we |= 1u << i;
        ram.write(addr, data);
      } else {
        addr = ram.written_list[below(static_cast<int>(ram.written_list.size()))];
        ram.read_pending = true;
        ram.read_addr = addr;
        ram.expected = ram.words[addr];
      }
    }
    put_field(sp_addr, i * kRamAddrWidth, kRamAddrWidth, static_cast<uint64_t>(addr));
    put_bits(&top_->sp_wdata[0], i * kRamDataWidth, kSp[i].width, data);
  }
  top_->sp_addr = sp_addr;

  // Two-port RAMs
  top_->tp_read_en = 0;
  top_->tp_write_en = 0;
  uint64_t read_addr_word = 0;
  uint64_t write_addr_word = 0;
  for (int i = 0; i < kRamCount; i++) {
    RamModel &ram = tp_[i];
    ram.read_pending = false;
    int read_addr = below(kTp[i].depth);
    int write_addr = below(kTp[i].depth);
    std::vector<uint32_t> data = wide_random(kTp[i].width);
    bool write = !in_reset_ && (eager || chance(0.6));
    bool read = !in_reset_ && !ram.written_list.empty() && (eager || chance(0.6));
    if (read) {
      read_addr = ram.written_list[below(static_cast<int>(ram.written_list.size()))];
      if (write && chance(0.05)) write_addr = read_addr;
      top_->tp_read_en |= 1u << i;
      // Same-cycle read of the word being written is undefined
      ram.read_pending = !(write && write_addr == read_addr);
      if (!ram.read_pending) tp_collisions_++;
      ram.read_addr = read_addr;
      ram.expected = ram.words[read_addr];
    }
    if (write) {
      top_->tp_write_en |= 1u << i;
      ram.write(write_addr, data);
    }
    put_field(read_addr_word, i * kRamAddrWidth, kRamAddrWidth, static_cast<uint64_t>(read_addr));
    put_field(write_addr_word, i * kRamAddrWidth, kRamAddrWidth, static_cast<uint64_t>(write_addr));
    put_bits(&top_->tp_write_data[0], i * kRamDataWidth, kTp[i].width, data);
  }
  top_->tp_read_addr = read_addr_word;
  top_->tp_write_addr = write_addr_word;
}

// Compare outputs with the models just before the clock edge, and apply the
// transfers that the edge will make
void Test::check_and_commit() {
  char text[256];
  bool progress = false;
  bool steady = full_rate_phase_ && cycle_ >= phase_start_ + 16;

  // FIFOs
  for (int i = 0; i < kFifoCount; i++) {
    const FifoConfig &config = kFifos[i];
    QueueModel &fifo = fifos_[i];
    bool in_valid = (top_->fifo_in_valid >> i) & 1;
    bool in_ready = (top_->fifo_in_ready >> i) & 1;
    bool out_valid = (top_->fifo_out_valid >> i) & 1;
    bool out_ready = (top_->fifo_out_ready >> i) & 1;
    int size = static_cast<int>(fifo.entries.size());
    // Valids come from flops, so they are low from the first edge in reset
    if (in_reset_) {
      if (cycle_ > reset_start_ && (in_ready || out_valid)) {
        snprintf(text, sizeof(text), "fifo %d: in_ready %d out_valid %d during reset", i, in_ready,
                 out_valid);
        fail(text);
      }
      continue;
    }
    uint32_t count = get_bits(&top_->fifo_count[0], i * kCountWidth, kCountWidth)[0];
    bool full = (top_->fifo_full >> i) & 1;
    bool empty = (top_->fifo_empty >> i) & 1;
    bool almost_full = (top_->fifo_almost_full >> i) & 1;
    if (static_cast<int>(count) != size || full != (size == config.depth) ||
        almost_full != (size >= config.almost_full) || in_ready != (size < config.depth) ||
        empty == out_valid) {
      snprintf(text, sizeof(text),
               "fifo %d: model holds %d, count %u full %d almost_full %d in_ready %d empty %d "
               "out_valid %d",
               i, size, count, full, almost_full, in_ready, empty, out_valid);
      fail(text);
    }
    if (out_valid && size == 0) {
      snprintf(text, sizeof(text), "fifo %d: out_valid with nothing pushed", i);
      fail(text);
    }
    if (config.ram) {
      fifo.hidden_cycles = (size > 0 && !out_valid) ? fifo.hidden_cycles + 1 : 0;
      if (fifo.hidden_cycles > kRamFifoLatency) {
        snprintf(text, sizeof(text), "fifo %d: %d entries but no out_valid for %d cycles", i,
                 size, fifo.hidden_cycles);
        fail(text);
      }
    } else if (out_valid != (size > 0)) {
      snprintf(text, sizeof(text), "fifo %d: out_valid %d with %d entries", i, out_valid, size);
      fail(text);
    }
    if (steady && config.full_rate && !(out_valid && in_ready)) {
      snprintf(text, sizeof(text), "fifo %d: not at one transfer per cycle (out_valid %d in_ready %d)",
               i, out_valid, in_ready);
      fail(text);
    }
    if (out_valid && out_ready) {
      uint64_t data = top_->fifo_out_data[i] & mask_of(config.width);
      if (data != fifo.entries.front()) {
        snprintf(text, sizeof(text), "fifo %d: popped %llx, expected %llx", i,
                 (unsigned long long)data, (unsigned long long)fifo.entries.front());
        fail(text);
      }
      fifo.entries.pop_front();
      fifo.pops++;
      progress = true;
    }
    if (in_valid && in_ready) {
      fifo.entries.push_back(fifo.producer.data);
      fifo.producer.valid = false;
    }
  }

  // Skid buffer (0) and register slice (1)
  for (int i = 0; i < 2; i++) {
    QueueModel &slice = slices_[i];
    bool in_valid = (top_->slice_in_valid >> i) & 1;
    bool in_ready = (top_->slice_in_ready >> i) & 1;
    bool out_valid = (top_->slice_out_valid >> i) & 1;
    bool out_ready = (top_->slice_out_ready >> i) & 1;
    int size = static_cast<int>(slice.entries.size());
    int capacity = i == 0 ? 2 : 1;
    if (in_reset_) {
      if (cycle_ > reset_start_ && (in_ready || out_valid)) {
        snprintf(text, sizeof(text), "slice %d: in_ready %d out_valid %d during reset", i,
                 in_ready, out_valid);
        fail(text);
      }
      continue;
    }
    bool bad_ready = i == 0 ? (size == capacity && in_ready) || (size == 0 && !in_ready)
                            : in_ready != (!out_valid || out_ready);
    if (out_valid != (size > 0) || size > capacity || bad_ready) {
      snprintf(text, sizeof(text), "slice %d: %d entries, out_valid %d in_ready %d", i, size,
               out_valid, in_ready);
      fail(text);
    }
    if (steady && !(out_valid && in_ready)) {
      snprintf(text, sizeof(text), "slice %d: not at one transfer per cycle", i);
      fail(text);
    }
    if (out_valid && out_ready) {
      uint64_t data = get_field(top_->slice_out_data, i * kDataWidth, kDataWidth);
      if (data != slice.entries.front()) {
        snprintf(text, sizeof(text), "slice %d: got %llx, expected %llx", i,
                 (unsigned long long)data, (unsigned long long)slice.entries.front());
        fail(text);
      }
      slice.entries.pop_front();
      slice.pops++;
      progress = true;
    }
    if (in_valid && in_ready) {
      slice.entries.push_back(slice.producer.data);
      slice.producer.valid = false;
    }
  }

  // Arbiter: expected grant from the round-robin rule with its locks
  bool grant_valid = top_->arb_grant_valid;
  int grant_index = top_->arb_grant_index;
  uint32_t request = top_->arb_request;
  bool expect_valid = false;
  int expect_index = 0;
  if (!in_reset_) {
    if (arb_.locked) {
      expect_valid = (request >> arb_.locked_index) & 1;
      expect_index = arb_.locked_index;
    } else {
      for (int step = 1; step <= kRequesters; step++) {
        int i = (arb_.last + step) % kRequesters;
        if ((request >> i) & 1) {
          expect_valid = true;
          expect_index = i;
          break;
        }
      }
    }
  }
  uint32_t expect_grant = expect_valid ? (1u << expect_index) : 0;
  if (grant_valid != expect_valid || top_->arb_grant != expect_grant ||
      (expect_valid && grant_index != expect_index)) {
    snprintf(text, sizeof(text),
             "arbiter: request %02x grant_valid %d grant %02x index %d, expected %d %02x %d",
             request, grant_valid, top_->arb_grant, grant_index, expect_valid, expect_grant,
             expect_index);
    fail(text);
  }
  if (!in_reset_) {
    bool ready = top_->arb_ready;
    bool hold = top_->arb_hold;
    if (expect_valid) {
      arb_.locked = !ready || hold;
      arb_.locked_index = expect_index;
      if (ready) arb_.burst = hold;
    } else if (!arb_.burst) {
      arb_.locked = false;
    }
    if (expect_valid && ready) {
      Requester &winner = arb_.requesters[expect_index];
      if (arb_.burst_owner >= 0 && arb_.burst_owner != expect_index) {
        snprintf(text, sizeof(text), "arbiter: burst of %d cut by %d", arb_.burst_owner,
                 expect_index);
        fail(text);
      }
      arb_.last = expect_index;
      arb_.beats++;
      progress = true;
      winner.beats_left--;
      if (winner.beats_left == 0) {
        winner.active = false;
        arb_.burst_owner = -1;
        arb_.bursts++;
        for (int i = 0; i < kRequesters; i++) {
          Requester &other = arb_.requesters[i];
          if (i == expect_index || !other.active) continue;
          other.others_served++;
          if (other.others_served > arb_.worst_wait) arb_.worst_wait = other.others_served;
          if (other.others_served > kRequesters - 1) {
            snprintf(text, sizeof(text), "arbiter: requester %d waited through %d bursts", i,
                     other.others_served);
            fail(text);
          }
        }
      } else {
        arb_.burst_owner = expect_index;
      }
    }
  }

  if (progress) last_progress_ = cycle_;
}

// Read data registered by the edge that just happened
void Test::check_rams_after_edge() {
  char text[256];
  for (int i = 0; i < kRamCount; i++) {
    RamModel &ram = sp_[i];
    if (!ram.read_pending) continue;
    std::vector<uint32_t> data = get_bits(&top_->sp_rdata[0], i * kRamDataWidth, kSp[i].width);
    if (data != ram.expected) {
      snprintf(text, sizeof(text), "sp ram %d: address %d read %s, expected %s", i,
               ram.read_addr, hex(data).c_str(), hex(ram.expected).c_str());
      fail(text);
    }
    ram.reads_checked++;
  }
  for (int i = 0; i < kRamCount; i++) {
    RamModel &ram = tp_[i];
    if (!ram.read_pending) continue;
    std::vector<uint32_t> data =
        get_bits(&top_->tp_read_data[0], i * kRamDataWidth, kTp[i].width);
    if (data != ram.expected) {
      snprintf(text, sizeof(text), "two-port ram %d: address %d read %s, expected %s", i,
               ram.read_addr, hex(data).c_str(), hex(ram.expected).c_str());
      fail(text);
    }
    ram.reads_checked++;
  }
}

void Test::tick() {
  drive();
  top_->clk = 0;
  top_->eval();

  // Hold follows the granted requester's remaining beats
  if (top_->arb_grant_valid) {
    int index = top_->arb_grant_index;
    if (index < kRequesters && arb_.requesters[index].beats_left > 1) {
      top_->arb_hold = 1;
      top_->eval();
    }
  }

  check_and_commit();
  context_->timeInc(1);
  top_->clk = 1;
  top_->eval();
  context_->timeInc(1);
  check_rams_after_edge();
}

int Test::run() {
  // Random start state, then reset
  top_->clk = 0;
  top_->rst_n = 0;
  top_->eval();
  next_reset_ = short_case_ ? kShortResetFirst + random_() % kShortResetSpread : 20000 + random_() % 20000;
  new_phase();

  for (cycle_ = 0; cycle_ < cycles_ && !failed_; cycle_++) {
    if (cycle_ == next_reset_) {
      in_reset_ = true;
      reset_start_ = cycle_;
      reset_until_ = cycle_ + 1 + random_() % 3;
      next_reset_ = cycle_ + 10000 + random_() % 30000;
      resets_++;
    }
    first_after_reset_ = false;
    if (in_reset_ && cycle_ >= reset_until_) {
      in_reset_ = false;
      first_after_reset_ = true;
      last_progress_ = cycle_;
      phase_start_ = cycle_;
    }
    if (in_reset_) reset_models();
    if (cycle_ >= phase_start_ + 1000 + random_() % 2000) new_phase();

    tick();

    if (context_->gotError() || context_->gotFinish()) {
      fail("assertion failed in the design");
      break;
    }
    if (!in_reset_ && cycle_ - last_progress_ > kWatchdogCycles) {
      fail("watchdog: no transfer for " + std::to_string(kWatchdogCycles) + " cycles");
    }
  }

  if (!failed_) {
    uint64_t reads = 0;
    for (auto &ram : sp_) reads += ram.reads_checked;
    for (auto &ram : tp_) reads += ram.reads_checked;
    uint64_t pops = 0;
    for (auto &fifo : fifos_) pops += fifo.pops;
    if (pops == 0 || reads == 0 || arb_.bursts == 0 || slices_[0].pops == 0 ||
        slices_[1].pops == 0 || resets_ == 0) {
      fail("too little traffic to judge");
    } else {
      printf("fifo pops %llu, slice transfers %llu/%llu, arbiter bursts %llu beats %llu "
             "worst wait %d, ram reads %llu, two-port collisions %llu, resets %llu\n",
             (unsigned long long)pops, (unsigned long long)slices_[0].pops,
             (unsigned long long)slices_[1].pops, (unsigned long long)arb_.bursts,
             (unsigned long long)arb_.beats, arb_.worst_wait, (unsigned long long)reads,
             (unsigned long long)tp_collisions_, (unsigned long long)resets_);
      printf("PASS %s seed=%llu\n", kTestName, (unsigned long long)seed_);
    }
  }
  return failed_ ? 1 : 0;
}

uint64_t plusarg(int argc, char **argv, const char *name, uint64_t fallback) {
  size_t length = strlen(name);
  for (int i = 1; i < argc; i++) {
    if (argv[i][0] == '+' && strncmp(argv[i] + 1, name, length) == 0 && argv[i][1 + length] == '=')
      return strtoull(argv[i] + 2 + length, nullptr, 0);
  }
  return fallback;
}

}  // namespace

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  uint64_t seed = plusarg(argc, argv, "seed", 1);
  uint64_t cycles = plusarg(argc, argv, "cycles", 400000);
  bool short_case = plusarg(argc, argv, "short", 0) != 0;
  int status;
  {
    Test test(context.get(), seed, cycles, short_case);
    status = test.run();
  }
  return status;
}
