// Frame-context read port of fj_csr as the spill sees it, with random req_ready
#pragma once

#include <array>
#include <cinttypes>
#include <cstdint>
#include <deque>
#include <map>
#include <utility>

#include "sim.h"

namespace fj::cbuild {

constexpr unsigned kContextReadLatency = 3;
constexpr unsigned kContextWords = 35;
constexpr unsigned kWordPrecinct0 = 5;
constexpr unsigned kWordPrecinct1 = 6;
constexpr unsigned kWordQuant = 7;
constexpr unsigned kWordQstep0 = 12;
constexpr unsigned kStepWords = 8;
// Words the spill reads for every tile it takes: QUANT, QSTEP0 to QSTEP7, PRECINCT0 and PRECINCT1
constexpr unsigned kFrameWords = kStepWords + 3;

// GUARD, the sixteen step fields and the precinct bytes of one frame context. The
// precinct bytes start at the reset values of CFG_PRECINCT0 and CFG_PRECINCT1.
struct QuantSetting {
  unsigned guard = 2;
  std::array<uint16_t, 16> steps{};
  std::array<uint8_t, 6> precincts{0xff, 0xff, 0xff, 0xff, 0xff, 0xff};

  uint32_t word(unsigned index) const {
    if (index == kWordQuant) return guard;
    if (index == kWordPrecinct0)
      return uint32_t{precincts[0]} | uint32_t{precincts[1]} << 8 | uint32_t{precincts[2]} << 16 |
             uint32_t{precincts[3]} << 24;
    if (index == kWordPrecinct1) return uint32_t{precincts[4]} | uint32_t{precincts[5]} << 8;
    const unsigned k = index - kWordQstep0;
    return uint32_t{steps[2 * k]} | uint32_t{steps[2 * k + 1]} << 16;
  }
};

template <typename Top>
class ContextPort : public Agent {
 public:
  ContextPort(Top& top, Checker& checker, Rng rng) : top_(top), checker_(checker), rng_(rng) {}

  double stall = 0.0;  // chance that req_ready is low in a cycle
  // A frame with no setting reads as the reset values unless every frame must be set
  bool require_frames = false;
  uint64_t reads = 0;
  std::map<std::pair<unsigned, unsigned>, uint64_t> reads_of;  // by (channel, context)

  void set(unsigned channel, unsigned context, const QuantSetting& setting) { settings_[{channel, context}] = setting; }
  void clear_counts() {
    reads = 0;
    reads_of.clear();
  }

  void drive(const Tick& tick) override {
    top_.ctx_req_ready = 0;
    top_.ctx_rsp_valid = 0;
    top_.ctx_rsp_data = static_cast<uint32_t>(rng_.next());
    if (tick.in_reset) return;
    top_.ctx_req_ready = !rng_.chance(stall);
    if (!pending_.empty() && pending_.front().first == tick.cycle) {
      top_.ctx_rsp_valid = 1;
      top_.ctx_rsp_data = pending_.front().second;
    }
  }

  void commit(const Tick& tick) override {
    if (tick.in_reset) {
      if (tick.reset_cycles > 1) checker_.check(!top_.ctx_req_valid, "cbuild: ctx_req_valid in reset");
      pending_.clear();
      return;
    }
    if (!pending_.empty() && pending_.front().first == tick.cycle) pending_.pop_front();
    if (!(top_.ctx_req_valid && top_.ctx_req_ready)) return;

    const unsigned channel = top_.ctx_req_channel;
    const unsigned context = top_.ctx_req_context;
    const unsigned index = top_.ctx_req_word;
    ++reads;
    ++reads_of[{channel, context}];
    const auto found = settings_.find({channel, context});
    checker_.check(found != settings_.end() || !require_frames,
                   "cbuild: context read of channel %u context %u, which has no frame", channel, context);
    const bool known = index == kWordQuant || index == kWordPrecinct0 || index == kWordPrecinct1 ||
                       (index >= kWordQstep0 && index < kWordQstep0 + kStepWords);
    checker_.check(known, "cbuild: context read of word %u, which the spill does not use", index);
    uint32_t data = static_cast<uint32_t>(rng_.next());
    if (known) data = found != settings_.end() ? found->second.word(index) : QuantSetting{}.word(index);
    pending_.push_back({tick.cycle + kContextReadLatency, data});
  }

  void reset() override {
    pending_.clear();
    top_.ctx_req_ready = 0;
    top_.ctx_rsp_valid = 0;
  }

 private:
  Top& top_;
  Checker& checker_;
  Rng rng_;
  std::map<std::pair<unsigned, unsigned>, QuantSetting> settings_;
  std::deque<std::pair<uint64_t, uint32_t>> pending_;
};

}  // namespace fj::cbuild
