// fj_csr against the register-file model: directed cases, races and random sequences
#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <vector>

#include "Vfj_csr_tb.h"
#include "axil_driver.h"
#include "fj_model_csr.h"
#include "fj_regs.h"
#include "irq_service.h"
#include "sim.h"
#include "verilated.h"

namespace {

using Top = Vfj_csr_tb;
using fj::Rng;
using fj::Tick;
using fj::model::Completion;
using fj::model::CsrModel;

constexpr unsigned kChannels = 8;
constexpr unsigned kContexts = 2;
constexpr unsigned kReaders = 6;
constexpr unsigned kEventSources = 3;
constexpr unsigned kComplSources = 2;
constexpr unsigned kCountW = 3;
constexpr unsigned kReadLatency = 3;
constexpr uint64_t kSettle = 6;  // cycles a channel is left alone around a change

uint32_t channel_address(unsigned channel, uint32_t offset) { return FJ_CH_BASE(channel) + offset; }

// Bit fields of flat ports, scalar or wide
template <class T>
uint64_t get_bits(const T& signal, unsigned lsb, unsigned width) {
  return (static_cast<uint64_t>(signal) >> lsb) & (width >= 64 ? ~0ull : (1ull << width) - 1);
}

template <std::size_t N>
uint64_t get_bits(const VlWide<N>& signal, unsigned lsb, unsigned width) {
  uint64_t value = 0;
  for (unsigned bit = 0; bit < width; ++bit) {
    const unsigned source = lsb + bit;
    value |= uint64_t(signal[source / 32] >> (source % 32) & 1u) << bit;
  }
  return value;
}

template <class T>
void set_bits(T& signal, unsigned lsb, unsigned width, uint64_t value) {
  const uint64_t mask = (width >= 64 ? ~0ull : (1ull << width) - 1) << lsb;
  uint64_t word = static_cast<uint64_t>(signal);
  word = (word & ~mask) | ((value << lsb) & mask);
  signal = static_cast<T>(word);
}

template <std::size_t N>
void set_bits(VlWide<N>& signal, unsigned lsb, unsigned width, uint64_t value) {
  for (unsigned bit = 0; bit < width; ++bit) {
    const unsigned target = lsb + bit;
    const uint32_t one = 1u << (target % 32);
    if (value >> bit & 1u)
      signal[target / 32] |= one;
    else
      signal[target / 32] &= ~one;
  }
}

struct Knobs {
  bool random = false;  // sideband traffic on its own
  double start = 0.2;
  double finish = 0.05;
  double event = 0.02;
  double commit = 0.01;
  double threshold = 0.01;
  double read = 0.5;
};

// The units around fj_csr: frame starts, context readers, events, completions, ring commits
class CsrBench : public fj::Agent {
 public:
  CsrBench(Top& top, fj::Checker& checker, Rng rng, CsrModel& model)
      : top_(top), checker_(checker), rng_(rng), model_(model) {}

  Knobs& knobs() { return knobs_; }
  uint64_t now() const { return cycle_; }

  // Channel ownership between the register sequence and the side traffic
  void claim(unsigned channel) { ++axi_claims_[channel]; }
  void release(unsigned channel) {
    --axi_claims_[channel];
    quiet_until_[channel] = std::max(quiet_until_[channel], cycle_ + kSettle);
  }
  bool side_idle(unsigned channel) const {
    return cycle_ > side_until_[channel] && !(start_.active && start_.channel == channel) &&
           !completion_presented(channel);
  }

  // Directed controls
  void request_start(unsigned channel, unsigned context) {
    start_ = Start{true, channel, context, cycle_};
    model_.set_start_pending(channel, true);
  }
  bool start_active() const { return start_.active; }
  uint64_t last_start_cycle() const { return last_start_cycle_; }
  unsigned start_count() const { return starts_; }
  void inject_event(unsigned source, unsigned channel, uint8_t bits) { injected_[source] = Event{true, channel, bits}; }
  void present_completion(unsigned source, const Completion& entry, int context) {
    completion_[source] = Pending{true, entry, context};
  }
  bool completion_busy(unsigned source) const { return completion_[source].active; }
  void set_in_flight(unsigned channel, unsigned count) {
    in_flight_[channel] = count;
    model_.set_frames_in_flight(channel, count);
  }
  unsigned in_flight(unsigned channel) const { return in_flight_[channel]; }
  void commit_pointer(unsigned channel, uint32_t pointer) { commit_ = Commit{true, channel, pointer}; }
  void set_threshold(unsigned channel, uint16_t value) {
    threshold_[channel] = value;
    model_.set_threshold(channel, value);
  }
  void read_context(unsigned port, unsigned channel, unsigned context, unsigned word) {
    readers_[port].request = ReadRequest{true, channel, context, word};
  }
  bool reader_busy(unsigned port) const { return readers_[port].request.active; }
  bool readers_idle() const {
    for (const Reader& reader : readers_)
      if (reader.request.active || !reader.pipe.empty()) return false;
    return true;
  }
  uint8_t irq() const { return top_.irq; }
  const std::vector<uint8_t>& irq_history() const { return irq_history_; }
  unsigned desc_count_at(uint64_t cycle, unsigned channel) const {
    return cycle < count_history_.size() ? get_bits(count_history_[cycle], channel * kCountW, kCountW) : 0;
  }
  uint64_t context_reads() const { return context_reads_; }
  uint64_t completions() const { return completions_pushed_; }
  uint64_t events() const { return events_sent_; }

  void drive(const Tick& tick) override {
    cycle_ = tick.cycle;
    if (tick.in_reset) {
      clear_inputs();
      return;
    }
    drive_start();
    drive_completions();
    drive_events();
    drive_commit();
    drive_readers();
    top_.sched_frames_in_flight = 0;
    for (unsigned c = 0; c < kChannels; ++c) set_bits(top_.sched_frames_in_flight, c * kCountW, kCountW, in_flight_[c]);
    for (unsigned c = 0; c < kChannels; ++c) set_bits(top_.threshold, c * 16, 16, threshold_[c]);
  }

  void commit(const Tick& tick) override {
    irq_history_.push_back(top_.irq);
    count_history_.push_back(top_.sched_desc_count);
    if (tick.in_reset) {
      if (tick.reset_cycles > 1) check_reset_outputs();
      return;
    }
    commit_start();
    commit_completions();
    commit_events();
    commit_readers();
    check_outputs();
  }

  void reset() override {
    start_ = Start();
    for (auto& pending : completion_) pending = Pending();
    for (auto& event : injected_) event = Event();
    commit_ = Commit();
    for (Reader& reader : readers_) reader = Reader();
    in_flight_.fill(0);
    threshold_.fill(0);
    for (auto& contexts : context_busy_) contexts.fill(false);
    frames_.fill({});
    side_until_.fill(0);
    quiet_until_.fill(cycle_ + kSettle);
    clear_inputs();
  }

 private:
  struct Start {
    bool active = false;
    unsigned channel = 0;
    unsigned context = 0;
    uint64_t raised = 0;
  };
  struct Pending {
    bool active = false;
    Completion entry;
    int context = -1;
  };
  struct Event {
    bool valid = false;
    unsigned channel = 0;
    uint8_t bits = 0;
  };
  struct Commit {
    bool valid = false;
    unsigned channel = 0;
    uint32_t pointer = 0;
  };
  struct ReadRequest {
    bool active = false;
    unsigned channel = 0;
    unsigned context = 0;
    unsigned word = 0;
  };
  struct Expected {
    uint64_t due;
    uint32_t data;
    ReadRequest request;
  };
  struct Reader {
    ReadRequest request;
    std::deque<Expected> pipe;
  };
  struct Frame {
    unsigned context;
    uint32_t tag;
  };

  bool completion_presented(unsigned channel) const {
    for (const Pending& pending : completion_)
      if (pending.active && pending.entry.channel == channel) return true;
    return false;
  }
  bool side_allowed(unsigned channel) const { return axi_claims_[channel] == 0; }
  void touch(unsigned channel) {
    side_until_[channel] = cycle_ + kSettle;
    quiet_until_[channel] = std::max(quiet_until_[channel], cycle_ + kSettle);
  }
  bool context_read_pending(unsigned channel, unsigned context) const {
    for (const Reader& reader : readers_) {
      if (reader.request.active && reader.request.channel == channel && reader.request.context == context) return true;
      for (const Expected& expected : reader.pipe)
        if (expected.request.channel == channel && expected.request.context == context) return true;
    }
    return false;
  }

  void clear_inputs() {
    top_.sched_start_valid = 0;
    top_.sched_frames_in_flight = 0;
    top_.ctx_req_valid = 0;
    top_.event_valid = 0;
    top_.compl_valid = 0;
    top_.ring_commit_valid = 0;
  }

  void check_reset_outputs() {
    checker_.check(top_.irq == 0, "csr: irq 0x%02x in reset", top_.irq);
    checker_.check(top_.sched_start_ready == 0, "csr: start_ready in reset");
    checker_.check(top_.ctx_req_ready == 0, "csr: context read ready in reset (0x%02x)", top_.ctx_req_ready);
    checker_.check(top_.ctx_rsp_valid == 0, "csr: context response in reset");
    checker_.check(top_.compl_ready == 0, "csr: completion ready in reset");
  }

  // frame start on an enabled channel with a descriptor, a free context and room for its entry
  void drive_start() {
    if (!start_.active && knobs_.random && rng_.chance(knobs_.start)) {
      const unsigned c = rng_.below(kChannels);
      const unsigned ctx = rng_.below(kContexts);
      const unsigned entries = model_.compl_count(c) + in_flight_[c] + completions_waiting(c);
      if (side_allowed(c) && cycle_ > side_until_[c] && model_.enabled(c) && model_.desc_count(c) > 0 &&
          !context_busy_[c][ctx] && entries < 4 && !context_read_pending(c, ctx))
        request_start(c, ctx);
    }
    top_.sched_start_valid = start_.active;
    top_.sched_start_channel = start_.channel;
    top_.sched_start_context = start_.context;
  }

  unsigned completions_waiting(unsigned channel) const {
    unsigned count = 0;
    for (const Pending& pending : completion_)
      if (pending.active && pending.entry.channel == channel) ++count;
    return count;
  }

  void commit_start() {
    if (!(start_.active && top_.sched_start_ready)) return;
    const unsigned c = start_.channel;
    checker_.check(model_.desc_count(c) > 0, "bench: start taken on channel %u with no descriptor", c);
    model_.set_start_pending(c, false);
    model_.start(c, start_.context);
    ++starts_;
    last_start_cycle_ = cycle_;
    if (knobs_.random) {
      context_busy_[c][start_.context] = true;
      frames_[c].push_back(Frame{start_.context, model_.context(c, start_.context)[FJ_FC_TAG]});
      ++in_flight_[c];
      model_.set_frames_in_flight(c, in_flight_[c]);
    }
    start_.active = false;
    touch(c);
  }

  void drive_completions() {
    for (unsigned source = 0; source < kComplSources; ++source) {
      Pending& pending = completion_[source];
      if (!pending.active && knobs_.random && rng_.chance(knobs_.finish)) {
        const unsigned c = rng_.below(kChannels);
        if (side_allowed(c) && !frames_[c].empty() && !completion_presented(c)) {
          const size_t index = rng_.below(frames_[c].size());
          const Frame frame = frames_[c][index];
          frames_[c].erase(frames_[c].begin() + index);
          Completion entry;
          entry.channel = c;
          entry.tag = frame.tag;
          entry.status = rng_.chance(0.5) ? 0 : rng_.range(1, 4);
          entry.offset = static_cast<uint32_t>(rng_.next()) & ~15u;
          entry.length = entry.status == 0 ? static_cast<uint32_t>(rng_.next() >> 40) : 0;
          entry.coder_overflow = rng_.chance(0.2);
          entry.clip = rng_.chance(0.2);
          pending = Pending{true, entry, static_cast<int>(frame.context)};
        }
      }
      const Completion& entry = pending.entry;
      set_bits(top_.compl_valid, source, 1, pending.active);
      set_bits(top_.compl_channel, source * 3, 3, entry.channel);
      set_bits(top_.compl_tag, source * 32, 32, entry.tag);
      set_bits(top_.compl_offset, source * 32, 32, entry.offset);
      set_bits(top_.compl_length, source * 32, 32, entry.length);
      set_bits(top_.compl_status, source * 3, 3, entry.status);
      set_bits(top_.compl_coder_overflow, source, 1, entry.coder_overflow);
      set_bits(top_.compl_clip, source, 1, entry.clip);
    }
  }

  void commit_completions() {
    for (unsigned source = 0; source < kComplSources; ++source) {
      Pending& pending = completion_[source];
      if (!(pending.active && get_bits(top_.compl_ready, source, 1))) continue;
      const unsigned c = pending.entry.channel;
      checker_.check(model_.compl_count(c) < 4, "bench: completion pushed to a full queue on channel %u", c);
      model_.complete(pending.entry);
      ++completions_pushed_;
      if (pending.context >= 0 && knobs_.random) {
        context_busy_[c][pending.context] = false;
        --in_flight_[c];
        model_.set_frames_in_flight(c, in_flight_[c]);
      }
      pending.active = false;
      touch(c);
    }
  }

  void drive_events() {
    for (unsigned source = 0; source < kEventSources; ++source) {
      Event event = injected_[source];
      if (!event.valid && knobs_.random && rng_.chance(knobs_.event)) {
        const unsigned c = rng_.below(kChannels);
        if (side_allowed(c)) {
          const uint8_t bits = rng_.chance(0.7) ? uint8_t(1u << rng_.below(7)) : uint8_t(rng_.below(128));
          event = Event{true, c, bits};
        }
      }
      current_events_[source] = event;
      injected_[source] = Event();
      set_bits(top_.event_valid, source, 1, event.valid);
      set_bits(top_.event_channel, source * 3, 3, event.channel);
      set_bits(top_.event_bits, source * 7, 7, event.bits);
    }
    if (!commit_.valid && knobs_.random && rng_.chance(knobs_.commit)) {
      const unsigned c = rng_.below(kChannels);
      if (side_allowed(c)) commit_ = Commit{true, c, static_cast<uint32_t>(rng_.next()) & ~15u};
    }
    if (knobs_.random && rng_.chance(knobs_.threshold)) {
      const unsigned c = rng_.below(kChannels);
      if (side_allowed(c)) {
        set_threshold(c, static_cast<uint16_t>(rng_.next()));
        touch(c);
      }
    }
  }

  void drive_commit() {
    current_commit_ = commit_;
    commit_ = Commit();
    top_.ring_commit_valid = current_commit_.valid;
    top_.ring_commit_channel = current_commit_.channel;
    top_.ring_commit_pointer = current_commit_.pointer;
  }

  void commit_events() {
    for (unsigned source = 0; source < kEventSources; ++source) {
      const Event& event = current_events_[source];
      if (!event.valid) continue;
      model_.event(event.channel, event.bits);
      ++events_sent_;
      touch(event.channel);
    }
    if (current_commit_.valid) {
      model_.commit(current_commit_.channel, current_commit_.pointer);
      touch(current_commit_.channel);
    }
  }

  void drive_readers() {
    for (unsigned port = 0; port < kReaders; ++port) {
      Reader& reader = readers_[port];
      if (!reader.request.active && knobs_.random && rng_.chance(knobs_.read)) {
        const unsigned c = rng_.below(kChannels);
        const unsigned ctx = rng_.below(kContexts);
        if (model_.context_written(c, ctx) && !(start_.active && start_.channel == c && start_.context == ctx))
          reader.request = ReadRequest{true, c, ctx, static_cast<unsigned>(rng_.below(fj::model::kContextWords))};
      }
      set_bits(top_.ctx_req_valid, port, 1, reader.request.active);
      set_bits(top_.ctx_req_channel, port * 3, 3, reader.request.channel);
      set_bits(top_.ctx_req_context, port, 1, reader.request.context);
      set_bits(top_.ctx_req_word, port * 6, 6, reader.request.word);
    }
  }

  void commit_readers() {
    for (unsigned port = 0; port < kReaders; ++port) {
      Reader& reader = readers_[port];
      const bool rsp_valid = get_bits(top_.ctx_rsp_valid, port, 1);
      const bool due = !reader.pipe.empty() && reader.pipe.front().due == cycle_;
      if (due) {
        const Expected expected = reader.pipe.front();
        reader.pipe.pop_front();
        const uint32_t seen = get_bits(top_.ctx_rsp_data, port * 32, 32);
        if (!rsp_valid)
          checker_.error("ctx_rd%u: no response %u cycles after the request (ch %u ctx %u word %u)", port,
                         kReadLatency, expected.request.channel, expected.request.context, expected.request.word);
        else
          checker_.check(seen == expected.data, "ctx_rd%u ch %u ctx %u word %u: 0x%08x, expected 0x%08x", port,
                         expected.request.channel, expected.request.context, expected.request.word, seen,
                         expected.data);
        ++context_reads_;
      } else {
        checker_.check(!rsp_valid, "ctx_rd%u: response with no request due", port);
      }
      if (reader.request.active && get_bits(top_.ctx_req_ready, port, 1)) {
        const ReadRequest& request = reader.request;
        reader.pipe.push_back(
            Expected{cycle_ + kReadLatency, model_.context(request.channel, request.context)[request.word], request});
        reader.request.active = false;
      }
    }
  }

  // Live outputs of every channel that has been left alone long enough
  void check_outputs() {
    for (unsigned c = 0; c < kChannels; ++c) {
      if (axi_claims_[c] || cycle_ <= quiet_until_[c] || !side_idle(c)) continue;
      checker_.check(get_bits(top_.sched_enable, c, 1) == model_.enabled(c), "ch%u: enable %d, expected %d", c,
                     int(get_bits(top_.sched_enable, c, 1)), model_.enabled(c));
      checker_.check(get_bits(top_.sched_desc_count, c * kCountW, kCountW) == model_.desc_count(c),
                     "ch%u: desc_count %u, expected %u", c,
                     unsigned(get_bits(top_.sched_desc_count, c * kCountW, kCountW)), model_.desc_count(c));
      checker_.check(get_bits(top_.sched_compl_count, c * kCountW, kCountW) == model_.compl_count(c),
                     "ch%u: compl_count %u, expected %u", c,
                     unsigned(get_bits(top_.sched_compl_count, c * kCountW, kCountW)), model_.compl_count(c));
      checker_.check(get_bits(top_.ring_read_pointer, c * 32, 32) == model_.read_pointer(c),
                     "ch%u: ring read_pointer 0x%08x, expected 0x%08x", c,
                     unsigned(get_bits(top_.ring_read_pointer, c * 32, 32)), model_.read_pointer(c));
      checker_.check(get_bits(top_.ring_write_pointer, c * 32, 32) == model_.write_pointer(c),
                     "ch%u: ring write_pointer 0x%08x, expected 0x%08x", c,
                     unsigned(get_bits(top_.ring_write_pointer, c * 32, 32)), model_.write_pointer(c));
      checker_.check(get_bits(top_.irq, c, 1) == model_.irq_level(c), "ch%u: irq %d, expected %d (status 0x%02x enable 0x%02x)",
                     c, int(get_bits(top_.irq, c, 1)), model_.irq_level(c), model_.int_status(c),
                     model_.int_enable(c));
    }
  }

  Top& top_;
  fj::Checker& checker_;
  Rng rng_;
  CsrModel& model_;
  Knobs knobs_;
  uint64_t cycle_ = 0;

  Start start_;
  std::array<Pending, kComplSources> completion_;
  std::array<Event, kEventSources> injected_;
  std::array<Event, kEventSources> current_events_;
  Commit commit_;
  Commit current_commit_;
  std::array<Reader, kReaders> readers_;
  std::array<unsigned, kChannels> in_flight_{};
  std::array<uint16_t, kChannels> threshold_{};
  std::array<std::array<bool, kContexts>, kChannels> context_busy_{};
  std::array<std::vector<Frame>, kChannels> frames_;
  std::array<unsigned, kChannels> axi_claims_{};
  std::array<uint64_t, kChannels> side_until_{};
  std::array<uint64_t, kChannels> quiet_until_{};
  std::vector<uint8_t> irq_history_;
  std::vector<uint32_t> count_history_;
  uint64_t last_start_cycle_ = 0;
  unsigned starts_ = 0;
  uint64_t context_reads_ = 0;
  uint64_t completions_pushed_ = 0;
  uint64_t events_sent_ = 0;
};

// Register accesses checked against the model, one at a time
class Sequencer {
 public:
  Sequencer(fj::Sim<Top>& sim, fj::AxilDriver& bus, CsrBench& bench, CsrModel& model)
      : sim_(sim), bus_(bus), bench_(bench), model_(model) {}

  static int channel_of(uint32_t address) {
    if (address < 0x1000 || address >= 0x1000 + kChannels * 0x100) return -1;
    return (address - 0x1000) / 0x100;
  }

  uint8_t write(uint32_t address, uint32_t data, uint8_t strobe = 0xf) {
    const int channel = channel_of(address);
    acquire(channel);
    const fj::AxilResult result = bus_.wait(sim_, bus_.post_write(address, data, strobe, sim_.cycle()));
    uint8_t expected = 0xff;
    if (result.ok) {
      expected = model_.write(address, data, strobe);
      sim_.check(result.resp == expected, "write 0x%04x data 0x%08x strobe 0x%x: resp %u, expected %u", address, data,
                 strobe, result.resp, expected);
    }
    if (channel >= 0) bench_.release(channel);
    ++writes_;
    return result.resp;
  }

  // Read and compare; the result is the value read
  uint32_t check_read(uint32_t address) {
    const int channel = channel_of(address);
    acquire(channel);
    const size_t handle = bus_.post_read(address, sim_.cycle());
    const fj::AxilResult result = bus_.wait(sim_, handle);
    const fj::AxilAccess& access = bus_.access(handle);
    if (result.ok) {
      sim_.check(result.resp == 0, "read 0x%04x: resp %u", address, result.resp);
      if ((address & 0xfffc) == FJ_IRQ_PENDING) {
        // irq may move under the read; any level seen while it was open will do
        bool matched = false;
        const auto& history = bench_.irq_history();
        for (uint64_t cycle = access.issue_cycle; cycle <= access.done_cycle && cycle < history.size(); ++cycle)
          matched |= history[cycle] == result.data;
        sim_.check(matched, "read IRQ_PENDING: 0x%02x, not an irq level seen during the read", result.data);
      } else {
        const uint32_t expected = model_.read(address);
        sim_.check(result.data == expected, "read 0x%04x: 0x%08x, expected 0x%08x", address, result.data, expected);
      }
    }
    if (channel >= 0) bench_.release(channel);
    ++reads_;
    return result.data;
  }

  uint64_t writes() const { return writes_; }
  uint64_t reads() const { return reads_; }

 private:
  void acquire(int channel) {
    if (channel < 0) return;
    bench_.claim(channel);
    sim_.run_until([&] { return bench_.side_idle(channel); });
  }

  fj::Sim<Top>& sim_;
  fj::AxilDriver& bus_;
  CsrBench& bench_;
  CsrModel& model_;
  uint64_t writes_ = 0;
  uint64_t reads_ = 0;
};

std::vector<uint32_t> channel_offsets() {
  std::vector<uint32_t> offsets;
  for (uint32_t offset = 0; offset < 0x100; offset += 4) offsets.push_back(offset);
  return offsets;
}

struct Context {
  fj::Sim<Top>& sim;
  fj::AxilDriver& bus;
  CsrBench& bench;
  CsrModel& model;
  Sequencer& seq;
};

uint8_t random_strobe(Rng& rng) { return rng.chance(0.6) ? 0xf : static_cast<uint8_t>(rng.below(16)); }

void full_reset(Context& t, uint64_t cycles = 5) {
  t.sim.reset(cycles);
  t.model.reset();
  for (unsigned c = 0; c < kChannels; ++c) t.bench.set_threshold(c, 0);
}

// Reset values, masks, RO and WO behaviour, strobes and unmapped offsets of every register
void test_registers(Context& t) {
  Rng& rng = t.sim.rng();
  for (uint32_t address = 0; address < 0x10; address += 4) t.seq.check_read(address);
  for (unsigned c = 0; c < kChannels; ++c)
    for (uint32_t offset : channel_offsets()) t.seq.check_read(channel_address(c, offset));
  for (uint32_t address : {0x10u, 0x100u, 0xffcu, 0x1800u, 0x8000u, 0xfffcu}) t.seq.check_read(address);

  // every offset written with ones, zeros and random data under random strobes, then read back
  for (unsigned c : {0u, 5u, 7u}) {
    for (uint32_t offset : channel_offsets()) {
      if (offset == FJ_DESC_PUSH || offset == FJ_COMPL_POP) continue;
      const uint32_t address = channel_address(c, offset);
      t.seq.write(address, 0xffffffffu);
      t.seq.check_read(address);
      t.seq.write(address, 0x00000000u);
      t.seq.check_read(address);
      t.seq.write(address | rng.below(4), static_cast<uint32_t>(rng.next()), random_strobe(rng));
      t.seq.check_read(address);
      t.seq.write(address, static_cast<uint32_t>(rng.next()), static_cast<uint8_t>(1u << rng.below(4)));
      t.seq.check_read(address + rng.below(4));
    }
    t.seq.write(channel_address(c, FJ_CH_CTRL), 0);
  }
  // writes to RO globals and unmapped offsets are ignored
  for (uint32_t address : {0x0u, 0x4u, 0x8u, 0xcu, 0x10u, 0x1800u, 0xfff0u, 0x10b8u, 0x10fcu}) {
    t.seq.write(address, 0xffffffffu);
    t.seq.check_read(address);
  }
  for (uint32_t address = 0; address < 0x10; address += 4) t.seq.check_read(address);
  // writes with no strobe change nothing that holds a value
  t.seq.write(channel_address(2, FJ_CFG_BUDGET), 0x12345678u);
  t.seq.write(channel_address(2, FJ_CFG_BUDGET), 0xffffffffu, 0x0);
  t.seq.check_read(channel_address(2, FJ_CFG_BUDGET));
}

void push_descriptor(Context& t, unsigned c, uint32_t tag, bool apply, int expect_resp) {
  Rng& rng = t.sim.rng();
  for (uint32_t offset = FJ_DESC_PLANE0; offset < FJ_DESC_TAG; offset += 4)
    t.seq.write(channel_address(c, offset), static_cast<uint32_t>(rng.next()));
  t.seq.write(channel_address(c, FJ_DESC_TAG), tag);
  const uint8_t resp = t.seq.write(channel_address(c, FJ_DESC_PUSH), apply ? 1u : 0u);
  t.sim.check(expect_resp < 0 || resp == expect_resp, "push ch%u tag 0x%x apply %d: resp %u, expected %u", c, tag, apply, resp,
              expect_resp);
}

// One frame start taken by hand, with the snapshot read back through every port
void start_frame(Context& t, unsigned c, unsigned context) {
  t.bench.request_start(c, context);
  t.sim.run_until([&] { return !t.bench.start_active(); });
  t.sim.step(2);
  for (unsigned word = 0; word < fj::model::kContextWords; ++word) {
    const unsigned port = t.sim.rng().below(kReaders);
    t.sim.run_until([&] { return !t.bench.reader_busy(port); });
    t.bench.read_context(port, c, context, word);
    if (t.sim.rng().chance(0.3)) t.sim.step(1);
  }
  t.sim.run_until([&] { return t.bench.readers_idle(); });
}

void write_shadow(Context& t, unsigned c) {
  Rng& rng = t.sim.rng();
  for (uint32_t offset = FJ_CFG_FORMAT; offset <= FJ_CFG_QSTEP7; offset += 4)
    t.seq.write(channel_address(c, offset), static_cast<uint32_t>(rng.next()), random_strobe(rng));
}

// Descriptor queue, pending copy, snapshots and the sequence number
void test_descriptors(Context& t) {
  const unsigned c = 3;
  t.seq.check_read(channel_address(c, FJ_CH_STATUS));
  // four fit, the fifth is refused
  for (unsigned n = 0; n < 4; ++n) push_descriptor(t, c, 0x100 + n, n == 0, 0);
  push_descriptor(t, c, 0x104, false, 2);
  t.seq.check_read(channel_address(c, FJ_CH_STATUS));
  // APPLY while the pending copy is unused
  write_shadow(t, c);
  t.seq.write(channel_address(c, FJ_CH_CTRL), 1);
  t.sim.step(kSettle + 2);

  // the first start takes the pending copy made at its push, not the shadow writes since
  start_frame(t, c, 0);
  t.seq.check_read(channel_address(c, FJ_CH_STATUS));
  push_descriptor(t, c, 0x105, true, 0);  // pending copy free again
  push_descriptor(t, c, 0x106, true, 2);
  write_shadow(t, c);
  for (unsigned n = 0; n < 4; ++n) {
    start_frame(t, c, (n + 1) % 2);
    t.seq.check_read(channel_address(c, FJ_CH_STATUS));
  }
  t.seq.check_read(channel_address(c, FJ_CH_STATUS));
  // empty queue: DESC_COUNT zero, and pushes work again
  push_descriptor(t, c, 0x107, false, 0);
  t.seq.write(channel_address(c, FJ_CH_CTRL), 0);
  t.seq.check_read(channel_address(c, FJ_CH_STATUS));
}

// BUSY while a frame start is being taken, before the channel counts a frame in flight
void test_busy_start(Context& t) {
  const unsigned c = 0;
  push_descriptor(t, c, 0x77, false, 0);
  t.seq.write(channel_address(c, FJ_CH_CTRL), 1);
  t.sim.step(kSettle + 2);
  t.bench.claim(c);
  t.bench.request_start(c, 1);
  const size_t read = t.bus.post_read(channel_address(c, FJ_CH_STATUS), t.sim.cycle() + 2, true);
  t.sim.run_until([&] { return t.bus.done(read); });
  const bool during = t.bench.start_active();
  const uint32_t expected = t.model.read(channel_address(c, FJ_CH_STATUS));
  t.sim.check(!during || t.bus.access(read).data == expected,
              "CH_STATUS during a frame start: 0x%08x, expected 0x%08x", t.bus.access(read).data, expected);
  t.sim.check(during, "the frame start ended before the CH_STATUS read, BUSY not probed");
  t.sim.run_until([&] { return !t.bench.start_active(); });
  t.bench.release(c);
  t.seq.write(channel_address(c, FJ_CH_CTRL), 0);
  t.seq.check_read(channel_address(c, FJ_CH_STATUS));
}

// Completion queue from both sources, pop and pop when empty
void test_completions(Context& t) {
  Rng& rng = t.sim.rng();
  const unsigned c = 6;
  t.seq.check_read(channel_address(c, FJ_COMPL_STATUS));
  t.seq.write(channel_address(c, FJ_COMPL_POP), 0);  // empty: SLVERR
  for (unsigned n = 0; n < 4; ++n) {
    Completion entry;
    entry.channel = c;
    entry.tag = 0xc0de0000u + n;
    entry.status = n;
    entry.offset = 0x40u * n;
    entry.length = n == 0 ? 1234 : 0;
    entry.coder_overflow = n & 1;
    entry.clip = n & 2;
    t.bench.present_completion(n % 2, entry, -1);
    t.sim.run_until([&] { return !t.bench.completion_busy(n % 2); });
  }
  t.sim.step(kSettle + 2);
  for (unsigned n = 0; n < 5; ++n) {
    for (uint32_t offset = FJ_COMPL_TAG; offset <= FJ_COMPL_STATUS; offset += 4)
      t.seq.check_read(channel_address(c, offset));
    t.seq.check_read(channel_address(c, FJ_CH_STATUS));
    t.seq.check_read(channel_address(c, FJ_INT_STATUS));
    t.seq.write(channel_address(c, FJ_COMPL_POP), static_cast<uint32_t>(rng.next()), random_strobe(rng));
  }
  t.seq.write(channel_address(c, FJ_INT_STATUS), 0xff);
  t.seq.check_read(channel_address(c, FJ_INT_STATUS));
}

// Completions serviced as software does it: events cleared, entries popped, codestreams
// copied out of the ring with a wrap, and the read pointer held and then released
void test_irq_service(Context& t) {
  Rng& rng = t.sim.rng();
  const unsigned c = 2;
  constexpr uint32_t kRingBase = 0x80000000u;
  constexpr uint32_t kRingSize = 0x400;
  std::vector<uint8_t> ring(kRingSize);
  for (uint8_t& byte : ring) byte = static_cast<uint8_t>(rng.next());

  fj::IrqService service(
      fj::RegisterAccess{[&](uint32_t address) { return t.seq.check_read(address); },
                         [&](uint32_t address, uint32_t data) { return t.seq.write(address, data); }},
      [&](uint64_t address, uint8_t* data, size_t length) {
        const bool inside = address >= kRingBase && address + length <= uint64_t{kRingBase} + kRingSize;
        t.sim.check(inside, "irq service: ring read 0x%" PRIx64 " + %zu outside the ring", address, length);
        for (size_t i = 0; inside && i < length; ++i) data[i] = ring[address - kRingBase + i];
      });
  service.on_error([&](const std::string& text) { t.sim.error("irq service: %s", text.c_str()); });

  t.seq.write(channel_address(c, FJ_OUT_RING_BASE), kRingBase);
  t.seq.write(channel_address(c, FJ_OUT_RING_SIZE), kRingSize);
  t.seq.write(channel_address(c, FJ_INT_ENABLE), FJ_INT_STATUS_DONE_MASK | FJ_INT_STATUS_RING_MASK);

  // commit, then the completion entry, as fj_out does it
  auto complete = [&](uint32_t tag, uint32_t offset, uint32_t length, uint8_t status, uint32_t commit) {
    if (status == 0) {
      t.bench.commit_pointer(c, commit);
      t.sim.step(kSettle + 2);
    }
    Completion entry;
    entry.channel = c;
    entry.tag = tag;
    entry.offset = offset;
    entry.length = length;
    entry.status = status;
    t.bench.present_completion(tag % 2, entry, -1);
    t.sim.run_until([&] { return !t.bench.completion_busy(tag % 2); });
  };
  auto serve = [&](unsigned expected) {
    const uint64_t limit = t.sim.cycle() + 200;
    t.sim.run_until([&] { return fj::IrqService::pending(t.bench.irq(), c) || t.sim.cycle() >= limit; });
    t.sim.check(fj::IrqService::pending(t.bench.irq(), c), "irq service: no irq for channel %u", c);
    const unsigned popped = service.service(c, t.sim.cycle());
    t.sim.check(popped == expected, "irq service: popped %u entries, expected %u", popped, expected);
  };
  auto expect_copy = [&](const fj::ServicedEntry& entry, uint32_t tag, uint32_t offset, uint32_t length) {
    t.sim.check(entry.tag == tag && entry.offset == offset && entry.length == length && entry.status == 0,
                "irq service: entry tag 0x%x offset %u length %u status %u", entry.tag, entry.offset, entry.length,
                entry.status);
    bool same = entry.codestream.size() == length;
    for (uint32_t i = 0; same && i < length; ++i) same = entry.codestream[i] == ring[(offset + i) % kRingSize];
    t.sim.check(same, "irq service: bytes of tag 0x%x differ from the ring", tag);
  };

  // one frame, pointer moved past it
  complete(0xa0, 0, 300, 0, 304);
  serve(1);
  if (service.has_entry(c)) expect_copy(service.take(c), 0xa0, 0, 300);
  t.sim.check((service.take_events(c) & FJ_INT_STATUS_DONE_MASK) != 0, "irq service: DONE not seen");
  t.sim.check(t.seq.check_read(channel_address(c, FJ_OUT_RING_RDPTR)) == 304, "irq service: read pointer not at 304");

  // ring held: two frames copied, the second across the ring end, the pointer left alone
  service.hold(c, true);
  complete(0xa1, 304, 600, 0, 912);
  serve(1);
  complete(0xa2, 912, 300, 0, 192);
  serve(1);
  if (service.has_entry(c)) expect_copy(service.take(c), 0xa1, 304, 600);
  if (service.has_entry(c)) expect_copy(service.take(c), 0xa2, 912, 300);
  t.sim.check(t.seq.check_read(channel_address(c, FJ_OUT_RING_RDPTR)) == 304, "irq service: held pointer moved");

  // a dropped frame copies nothing and moves nothing
  complete(0xa3, 192, 0, 4, 0);
  serve(1);
  if (service.has_entry(c)) {
    const fj::ServicedEntry entry = service.take(c);
    t.sim.check(entry.status == 4 && entry.codestream.empty() && !entry.pointer_moved,
                "irq service: RING entry status %u with %zu bytes copied", entry.status, entry.codestream.size());
  }
  t.sim.check((service.take_events(c) & FJ_INT_STATUS_RING_MASK) != 0, "irq service: RING not seen");

  // release: the pointer moves past the last frame copied
  service.hold(c, false);
  t.sim.check(t.seq.check_read(channel_address(c, FJ_OUT_RING_RDPTR)) == 192, "irq service: released pointer");
  t.sim.check(service.read_pointer(c) == 192, "irq service: its own pointer %u", service.read_pointer(c));
  t.seq.check_read(channel_address(c, FJ_INT_STATUS));
  t.seq.check_read(channel_address(c, FJ_CH_STATUS));
  t.sim.check(!fj::IrqService::pending(t.bench.irq(), c), "irq service: irq still high after the service");
  t.seq.write(channel_address(c, FJ_INT_ENABLE), 0);
}

// Ring pointers: read-pointer rules, commits and the clear on base or size writes
void test_ring(Context& t) {
  const unsigned c = 1;
  t.seq.write(channel_address(c, FJ_OUT_RING_SIZE), 0x10000);
  t.seq.write(channel_address(c, FJ_OUT_RING_RDPTR), 0x100);
  t.seq.write(channel_address(c, FJ_OUT_RING_RDPTR), 0x108);    // not a multiple of 16
  t.seq.write(channel_address(c, FJ_OUT_RING_RDPTR), 0x10000);  // not below the size
  t.seq.write(channel_address(c, FJ_OUT_RING_RDPTR), 0xfff0);
  t.seq.write(channel_address(c, FJ_OUT_RING_RDPTR), 0x00010020, 0x4);  // strobed byte makes it too large
  t.seq.check_read(channel_address(c, FJ_OUT_RING_RDPTR));
  t.bench.commit_pointer(c, 0x4560);
  t.sim.step(kSettle + 2);
  t.seq.check_read(channel_address(c, FJ_OUT_RING_WRPTR));
  t.seq.write(channel_address(c, FJ_OUT_RING_WRPTR), 0);  // RO
  t.seq.check_read(channel_address(c, FJ_OUT_RING_WRPTR));
  // a base write with no strobe still clears both pointers
  t.seq.write(channel_address(c, FJ_OUT_RING_BASE), 0xffffffff, 0x0);
  t.seq.check_read(channel_address(c, FJ_OUT_RING_WRPTR));
  t.seq.check_read(channel_address(c, FJ_OUT_RING_RDPTR));
  t.seq.check_read(channel_address(c, FJ_OUT_RING_BASE));
  t.seq.write(channel_address(c, FJ_OUT_RING_RDPTR), 0x200);
  t.bench.commit_pointer(c, 0x300);
  t.sim.step(kSettle + 2);
  t.seq.write(channel_address(c, FJ_OUT_RING_SIZE), 0x8000);
  t.seq.check_read(channel_address(c, FJ_OUT_RING_WRPTR));
  t.seq.check_read(channel_address(c, FJ_OUT_RING_RDPTR));
  // RWL refused while enabled or busy, and nothing is cleared then
  t.seq.write(channel_address(c, FJ_OUT_RING_RDPTR), 0x200);
  t.seq.write(channel_address(c, FJ_CH_CTRL), 1);
  t.seq.write(channel_address(c, FJ_OUT_RING_BASE), 0x1000);
  t.seq.write(channel_address(c, FJ_CODED_RING_SIZE), 0x1000);
  t.seq.check_read(channel_address(c, FJ_OUT_RING_RDPTR));
  t.seq.write(channel_address(c, FJ_CH_CTRL), 0);
  for (unsigned count = 1; count <= 4; ++count) {
    t.bench.set_in_flight(c, count);
    t.sim.step(kSettle + 2);
    t.seq.check_read(channel_address(c, FJ_CH_STATUS));
    t.seq.write(channel_address(c, FJ_COEF_RING_BASE), 0x2000 * count);
    t.seq.write(channel_address(c, FJ_OUT_RING_SIZE), 0x2000 * count);
  }
  t.bench.set_in_flight(c, 0);
  t.sim.step(kSettle + 2);
  t.seq.check_read(channel_address(c, FJ_CH_STATUS));
  t.seq.write(channel_address(c, FJ_COEF_RING_BASE), 0x3000);
  t.seq.check_read(channel_address(c, FJ_COEF_RING_BASE));
  t.seq.check_read(channel_address(c, FJ_OUT_RING_RDPTR));
}

// Event to irq latency, enable to irq, and the status readable through IRQ_PENDING
void test_irq(Context& t) {
  const unsigned c = 4;
  t.seq.write(channel_address(c, FJ_INT_ENABLE), FJ_INT_STATUS_AXI_MASK);
  t.sim.step(kSettle + 2);
  t.bench.inject_event(1, c, FJ_INT_STATUS_AXI_MASK);
  t.sim.step(1);
  const uint64_t event_cycle = t.sim.cycle() - 1;
  t.sim.step(6);
  const auto& history = t.bench.irq_history();
  int rise = -1;
  for (uint64_t cycle = event_cycle; cycle < history.size(); ++cycle)
    if (history[cycle] >> c & 1) {
      rise = static_cast<int>(cycle - event_cycle);
      break;
    }
  // status follows the event's edge, irq one cycle after the status
  t.sim.check(rise == 2, "irq: event to irq took %d cycles, expected 2", rise);
  t.seq.check_read(FJ_IRQ_PENDING);
  t.seq.check_read(channel_address(c, FJ_INT_STATUS));
  // an event bit that is not enabled raises no irq
  t.bench.inject_event(0, c, FJ_INT_STATUS_CLIP_MASK);
  t.sim.step(kSettle + 2);
  t.seq.write(channel_address(c, FJ_INT_STATUS), FJ_INT_STATUS_AXI_MASK);
  t.sim.step(kSettle + 2);
  t.seq.check_read(FJ_IRQ_PENDING);
  t.seq.write(channel_address(c, FJ_INT_ENABLE), 0x7f);
  t.sim.step(kSettle + 2);
  t.seq.check_read(FJ_IRQ_PENDING);
  // INT_STATUS clears only strobed bytes
  t.seq.write(channel_address(c, FJ_INT_STATUS), 0xff, 0xe);
  t.seq.check_read(channel_address(c, FJ_INT_STATUS));
  t.seq.write(channel_address(c, FJ_INT_STATUS), 0xff, 0x1);
  t.seq.check_read(channel_address(c, FJ_INT_STATUS));
  t.seq.write(channel_address(c, FJ_INT_ENABLE), 0);
}


// Timing of the slave and of a frame start, from the live descriptor count
struct Timing {
  int push_shows = -1;   // exact presentation to the first sample showing the push
  int start_shows = -1;  // start handshake to the first sample showing the pop
  int start_latency = -1;
  bool ok = false;
};

int first_change(Context& t, uint64_t from, unsigned c, unsigned before) {
  for (uint64_t cycle = from; cycle < t.sim.cycle(); ++cycle)
    if (t.bench.desc_count_at(cycle, c) != before) return static_cast<int>(cycle - from);
  return -1;
}

Timing measure_timing(Context& t, unsigned c) {
  Timing timing;
  full_reset(t);
  t.sim.step(kSettle + 2);
  t.bench.claim(c);
  const uint64_t presented = t.sim.cycle() + 2;
  const size_t handle = t.bus.post_write(channel_address(c, FJ_DESC_PUSH), 0, 0xf, presented, true);
  t.sim.run_until([&] { return t.bus.done(handle); });
  t.sim.check(t.bus.access(handle).resp == t.model.write(channel_address(c, FJ_DESC_PUSH), 0, 0xf),
              "timing: push refused");
  t.sim.step(kSettle);
  timing.push_shows = first_change(t, presented, c, 0);
  t.bench.release(c);
  t.seq.write(channel_address(c, FJ_CH_CTRL), 1);
  t.sim.step(kSettle + 2);
  t.bench.claim(c);
  const uint64_t raised = t.sim.cycle();
  t.bench.request_start(c, 0);
  t.sim.run_until([&] { return !t.bench.start_active(); });
  const uint64_t handshake = t.bench.last_start_cycle();
  t.sim.step(kSettle);
  timing.start_latency = static_cast<int>(handshake - raised);
  timing.start_shows = first_change(t, handshake, c, 1);
  t.bench.release(c);
  timing.ok = timing.push_shows > 0 && timing.start_shows > 0 && timing.start_latency >= 0;
  t.sim.check(timing.ok, "timing: push shows after %d, start after %d, start latency %d", timing.push_shows,
              timing.start_shows, timing.start_latency);
  std::printf("csr: push visible %d cycles after presentation, pop %d after the start handshake, start takes %d\n",
              timing.push_shows, timing.start_shows, timing.start_latency);
  return timing;
}

// A push presented at `presented` meets a frame start whose handshake is `offset` cycles after the
// push takes effect. Fullness and the pending copy are judged before the start.
void race_push_start(Context& t, const Timing& timing, bool apply_race, int offset) {
  const unsigned c = 5;
  full_reset(t);
  t.sim.step(kSettle + 2);
  if (apply_race) {
    push_descriptor(t, c, 0xa0, true, 0);
  } else {
    for (unsigned n = 0; n < 4; ++n) push_descriptor(t, c, 0xa0 + n, false, 0);
  }
  t.seq.write(channel_address(c, FJ_CH_CTRL), 1);
  t.sim.step(kSettle + 2);

  t.bench.claim(c);
  const CsrModel before = t.model;
  const uint64_t presented = t.sim.cycle() + timing.start_latency + 12;
  const uint64_t push_edge = presented + timing.push_shows - timing.start_shows;
  const uint64_t handshake = push_edge + offset;
  const uint64_t raise = handshake - timing.start_latency;
  const uint32_t data = apply_race ? 1u : 0u;
  const size_t handle = t.bus.post_write(channel_address(c, FJ_DESC_PUSH), data, 0xf, presented, true);
  t.sim.run_until([&] { return t.sim.cycle() == raise; });
  t.bench.request_start(c, 0);
  t.sim.run_until([&] { return t.bus.done(handle) && !t.bench.start_active(); });
  const bool aligned = t.bench.last_start_cycle() == handshake;
  t.sim.check(aligned, "race %s offset %d: start handshake at %" PRIu64 ", wanted %" PRIu64,
              apply_race ? "apply" : "full", offset, t.bench.last_start_cycle(), handshake);

  // the model takes the two in the order the specification gives for this offset
  uint8_t expected;
  if (offset < 0) {
    expected = t.model.write(channel_address(c, FJ_DESC_PUSH), data, 0xf);
  } else {
    t.model = before;
    expected = t.model.write(channel_address(c, FJ_DESC_PUSH), data, 0xf);
    t.model.start(c, 0);
  }
  const uint8_t seen = t.bus.access(handle).resp;
  t.sim.check(seen == expected, "race %s: push %d cycles before the start's handshake answered %u, expected %u",
              apply_race ? "apply" : "full", -offset, seen, expected);
  t.sim.step(kSettle + 2);
  t.bench.release(c);
  t.seq.check_read(channel_address(c, FJ_CH_STATUS));
  if (t.model.desc_count(c) > 0) start_frame(t, c, 1);
  t.seq.check_read(channel_address(c, FJ_CH_STATUS));
}

// W1C of a bit against an event on the same bit; the event wins in the cycle they meet
void race_w1c_event(Context& t, const Timing& timing) {
  const unsigned c = 2;
  const uint8_t bit = FJ_INT_STATUS_RING_MASK;
  std::vector<int> finals;
  std::vector<bool> dips;
  const int first = -3, last = 3;
  for (int offset = first; offset <= last; ++offset) {
    full_reset(t);
    t.seq.write(channel_address(c, FJ_INT_ENABLE), bit);
    t.bench.inject_event(0, c, bit);
    t.sim.step(kSettle + 2);
    t.bench.claim(c);
    const uint64_t presented = t.sim.cycle() + 12;
    const uint64_t write_edge = presented + timing.push_shows - timing.start_shows;
    const uint64_t event_cycle = write_edge + offset;
    const size_t handle = t.bus.post_write(channel_address(c, FJ_INT_STATUS), bit, 0xf, presented, true);
    t.sim.run_until([&] { return t.sim.cycle() == event_cycle; });
    t.bench.inject_event(1, c, bit);
    t.sim.run_until([&] { return t.bus.done(handle); });
    t.sim.step(kSettle + 2);
    bool dip = false;
    for (uint64_t cycle = presented; cycle < t.sim.cycle(); ++cycle)
      dip |= !(t.bench.irq_history()[cycle] >> c & 1);
    // read INT_STATUS outside the model: the outcome depends on the order found here
    const size_t read = t.bus.post_read(channel_address(c, FJ_INT_STATUS), t.sim.cycle());
    t.bus.wait(t.sim, read);
    finals.push_back(t.bus.access(read).data & bit ? 1 : 0);
    dips.push_back(dip);
    t.model.write(channel_address(c, FJ_INT_STATUS), bit, 0xf);
    if (finals.back()) t.model.event(c, bit);
    t.bench.release(c);
  }
  // cleared while the event comes early, set from the meeting cycle on, and no glitch when they meet
  std::string text;
  int meet = -100;
  bool monotonic = true;
  for (size_t i = 0; i < finals.size(); ++i) {
    text += std::to_string(finals[i]);
    if (finals[i] && meet == -100) meet = first + static_cast<int>(i);
    if (i && finals[i - 1] && !finals[i]) monotonic = false;
  }
  std::printf("csr: W1C against event, offsets %d..%d: %s\n", first, last, text.c_str());
  t.sim.check(monotonic && meet != -100, "W1C race: outcomes %s are not cleared-then-set", text.c_str());
  t.sim.check(meet == 0, "W1C race: the event in the write's cycle was lost (first set at offset %d, outcomes %s)", meet,
              text.c_str());
  if (meet != -100)
    t.sim.check(!dips[meet - first], "W1C race: irq dropped although the event met the clear (offset %d)", meet);
  full_reset(t);
}

// A read and a complete write waiting in the same cycle: the write goes first
void race_read_write(Context& t) {
  Rng& rng = t.sim.rng();
  for (unsigned n = 0; n < 8; ++n) {
    const unsigned c = rng.below(kChannels);
    const uint32_t address = channel_address(c, FJ_CFG_BUDGET + 4 * rng.below(3));
    const uint32_t data = static_cast<uint32_t>(rng.next());
    t.bench.claim(c);
    t.sim.step(kSettle + 2);
    const uint64_t presented = t.sim.cycle() + 2;
    const size_t write = t.bus.post_write(address, data, 0xf, presented, true);
    const size_t read = t.bus.post_read(address, presented, true);
    t.sim.run_until([&] { return t.bus.done(write) && t.bus.done(read); });
    t.model.write(address, data, 0xf);
    t.sim.check(t.bus.access(read).data == t.model.read(address),
                "read with a write to 0x%04x in the same cycle: 0x%08x, expected the written 0x%08x", address,
                t.bus.access(read).data, t.model.read(address));
    t.bench.release(c);
  }
}

// Reset in the middle of an access, accesses presented in reset and in the first cycle after it
void test_reset(Context& t) {
  Rng& rng = t.sim.rng();
  for (unsigned round = 0; round < 4; ++round) {
    const unsigned c = rng.below(kChannels);
    t.seq.write(channel_address(c, FJ_CFG_FORMAT), static_cast<uint32_t>(rng.next()));
    t.seq.write(channel_address(c, FJ_INT_ENABLE), 0x7f);
    push_descriptor(t, c, 0x55, true, 0);
    t.bench.inject_event(0, c, 0x7f);
    t.sim.step(kSettle + 2);
    // an access in flight when reset comes
    t.bench.claim(c);
    t.bus.post_write(channel_address(c, FJ_CFG_BUDGET), 0xdead, 0xf, t.sim.cycle());
    t.bus.post_read(channel_address(c, FJ_CFG_BUDGET), t.sim.cycle());
    t.sim.step(rng.below(4));
    t.sim.assert_reset();
    t.model.reset();
    for (unsigned ch = 0; ch < kChannels; ++ch) t.bench.set_threshold(ch, 0);
    const uint64_t reset_cycles = rng.range(3, 6);
    const uint64_t release = t.sim.cycle() + reset_cycles;
    // presented from the second reset cycle on, or in the first cycle after reset
    const uint64_t presented = round % 2 ? t.sim.cycle() + 1 : release;
    const size_t read = t.bus.post_read(channel_address(c, FJ_CFG_FORMAT), presented, true);
    const size_t write = t.bus.post_write(channel_address(c, FJ_DESC_PUSH), 0, 0xf, presented, true);
    t.sim.run_until([&] { return t.sim.cycle() == release; });
    t.sim.release_reset();
    t.sim.run_until([&] { return t.bus.done(read) && t.bus.done(write); });
    const fj::AxilAccess& r = t.bus.access(read);
    const fj::AxilAccess& w = t.bus.access(write);
    t.sim.check(r.resp == 0 && r.data == FJ_CFG_FORMAT_RESET,
                "first read after reset: 0x%08x resp %u, expected the reset value 0x%08x", r.data, r.resp,
                FJ_CFG_FORMAT_RESET);
    t.sim.check(w.resp == t.model.write(channel_address(c, FJ_DESC_PUSH), 0, 0xf),
                "first push after reset: resp %u", w.resp);
    // accepted no later than the second cycle after reset
    t.sim.check(r.done_cycle >= release && w.done_cycle >= release, "access done inside reset");
    t.bench.release(c);
    t.sim.step(kSettle + 2);
    t.seq.check_read(channel_address(c, FJ_CH_STATUS));
    t.seq.check_read(channel_address(c, FJ_INT_STATUS));
    t.seq.check_read(FJ_IRQ_PENDING);
  }
  full_reset(t);
}

// Long random sequences of register accesses with the units around the block busy
void random_phase(Context& t, unsigned accesses) {
  Rng& rng = t.sim.rng();
  t.bench.knobs().random = true;
  // a few live channels, all eight reachable
  for (unsigned c = 0; c < kChannels; ++c) {
    t.seq.write(channel_address(c, FJ_OUT_RING_SIZE), 0x1000u << rng.below(6));
    t.seq.write(channel_address(c, FJ_INT_ENABLE), static_cast<uint32_t>(rng.below(128)));
    t.seq.write(channel_address(c, FJ_CH_CTRL), 1);
  }
  for (unsigned n = 0; n < accesses; ++n) {
    if (n % 200 == 0) {
      t.bus.config().max_request_delay = rng.below(7);
      t.bus.config().max_ready_delay = rng.below(7);
    }
    const unsigned c = rng.below(kChannels);
    const unsigned choice = rng.below(100);
    if (choice < 15) {
      push_descriptor(t, c, static_cast<uint32_t>(rng.next()), rng.chance(0.4), -1);
    } else if (choice < 25) {
      for (uint32_t offset = FJ_COMPL_TAG; offset <= FJ_COMPL_STATUS; offset += 4)
        t.seq.check_read(channel_address(c, offset));
      t.seq.write(channel_address(c, FJ_COMPL_POP), static_cast<uint32_t>(rng.next()), random_strobe(rng));
    } else if (choice < 35) {
      t.seq.check_read(channel_address(c, FJ_INT_STATUS));
      t.seq.write(channel_address(c, FJ_INT_STATUS), static_cast<uint32_t>(rng.next()), random_strobe(rng));
    } else if (choice < 42) {
      t.seq.write(channel_address(c, FJ_CH_CTRL), rng.chance(0.8));
    } else if (choice < 50) {
      const uint32_t size = t.model.read(channel_address(c, FJ_OUT_RING_SIZE));
      const uint32_t value = rng.chance(0.8) && size >= 16 ? static_cast<uint32_t>(rng.below(size / 16)) * 16
                                                           : static_cast<uint32_t>(rng.next());
      t.seq.write(channel_address(c, FJ_OUT_RING_RDPTR), value, random_strobe(rng));
    } else if (choice < 55) {
      const uint32_t offset = FJ_OUT_RING_BASE + 4 * rng.below(8);
      t.seq.write(channel_address(c, offset), static_cast<uint32_t>(rng.next()) & ~15u, random_strobe(rng));
    } else if (choice < 65) {
      t.seq.write(channel_address(c, FJ_CFG_FORMAT + 4 * rng.below(20)), static_cast<uint32_t>(rng.next()),
                  random_strobe(rng));
    } else if (choice < 70) {
      const uint32_t address = rng.chance(0.8) ? channel_address(c, 4 * rng.below(64)) : 4 * rng.below(0x4000);
      if ((address & 0xff) != FJ_DESC_PUSH && (address & 0xff) != FJ_COMPL_POP)
        t.seq.write(address | rng.below(4), static_cast<uint32_t>(rng.next()), random_strobe(rng));
    } else {
      const uint32_t address = rng.chance(0.9) ? channel_address(c, 4 * rng.below(0x2e)) : 4 * rng.below(0x4000);
      t.seq.check_read(address | rng.below(4));
    }
  }
  // let every frame finish, then compare the whole map
  for (unsigned c = 0; c < kChannels; ++c) t.seq.write(channel_address(c, FJ_CH_CTRL), 0);
  t.sim.step(2000);
  t.bench.knobs().random = false;
  t.sim.step(200);
  for (unsigned c = 0; c < kChannels; ++c)
    for (uint32_t offset : channel_offsets()) t.seq.check_read(channel_address(c, offset));
}

// Reset with side traffic running and an access open, then traffic again
void reset_under_traffic(Context& t) {
  Rng& rng = t.sim.rng();
  const unsigned c = rng.below(kChannels);
  t.bus.post_write(channel_address(c, FJ_CFG_QUANT), 5, 0xf, t.sim.cycle());
  t.sim.step(rng.range(1, 5));
  t.sim.assert_reset();
  t.model.reset();
  t.sim.step(rng.range(2, 6));
  t.sim.release_reset();
  for (unsigned ch = 0; ch < kChannels; ++ch) t.seq.check_read(channel_address(ch, FJ_CH_STATUS));
  t.seq.check_read(channel_address(c, FJ_CFG_QUANT));
}

}  // namespace

int main(int argc, char** argv) {
  fj::Sim<Top> sim("csr_unit", argc, argv, 3000000);
  Top& top = sim.top();
  CsrModel model;
  fj::AxilDriver bus(FJ_AXIL_PORTS(top), sim.checker(), sim.rng().fork(1));
  CsrBench bench(top, sim.checker(), sim.rng().fork(2), model);
  sim.add(bench);
  sim.add(bus);
  Sequencer seq(sim, bus, bench, model);
  Context t{sim, bus, bench, model, seq};

  full_reset(t);
  test_registers(t);
  test_descriptors(t);
  test_busy_start(t);
  test_completions(t);
  test_irq_service(t);
  test_ring(t);
  test_irq(t);
  test_reset(t);
  race_read_write(t);

  const Timing timing = measure_timing(t, 5);
  if (timing.ok) {
    for (int offset = -2; offset <= 2; ++offset) race_push_start(t, timing, false, offset);
    for (int offset = -2; offset <= 2; ++offset) race_push_start(t, timing, true, offset);
    race_w1c_event(t, timing);
  }

  for (unsigned round = 0; round < 3; ++round) {
    full_reset(t);
    random_phase(t, 1500);
    t.bench.knobs().random = true;
    t.sim.step(t.sim.rng().range(10, 300));
    reset_under_traffic(t);
    t.bench.knobs().random = false;
  }
  std::printf("csr: frame starts=%u completions=%" PRIu64 " events=%" PRIu64 "\n", bench.start_count(),
              bench.completions(), bench.events());

  std::printf("csr: register writes=%" PRIu64 " reads=%" PRIu64 " context reads=%" PRIu64 "\n", seq.writes(),
              seq.reads(), bench.context_reads());
  return sim.finish();
}
