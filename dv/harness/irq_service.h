// Interrupt service as driver software does it: events, completion entries and ring copies
#pragma once

#include <algorithm>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <string>
#include <utility>
#include <vector>

#include "fj_regs.h"

namespace fj {

// Register access through whatever master the test uses; write returns the response
struct RegisterAccess {
  std::function<uint32_t(uint32_t address)> read;
  std::function<uint8_t(uint32_t address, uint32_t data)> write;
};

// Byte reads of the memory that holds the output rings
using MemoryRead = std::function<void(uint64_t address, uint8_t* data, size_t length)>;

// One completion entry as software found it
struct ServicedEntry {
  unsigned channel = 0;
  uint32_t tag = 0;
  uint32_t offset = 0;
  uint32_t length = 0;
  uint32_t status = 0;  // COMPL_STATUS.STATUS
  bool coder_overflow = false;
  bool clip = false;
  uint32_t events = 0;         // INT_STATUS bits read by the service that popped it
  uint32_t read_pointer = 0;   // OUT_RING_RDPTR once the entry was handled
  bool pointer_moved = false;  // the service wrote OUT_RING_RDPTR for this entry
  uint64_t cycle = 0;          // cycle of the service call
  std::vector<uint8_t> codestream;  // copied out of the ring when the status is OK
};

class IrqService {
 public:
  IrqService(RegisterAccess registers, MemoryRead memory) : registers_(std::move(registers)), memory_(std::move(memory)) {}

  // Problems with an entry (offset or length outside the ring) go here as text
  void on_error(std::function<void(const std::string&)> report) { report_ = std::move(report); }

  // While a ring is held, codestreams are still copied but the read pointer stays where it is
  void hold(unsigned channel, bool held) {
    State& state = state_[channel];
    state.held = held;
    if (!held && state.held_pointer_valid) {
      write(channel, FJ_OUT_RING_RDPTR, state.held_pointer);
      state.read_pointer = state.held_pointer;
      state.held_pointer_valid = false;
    }
  }
  bool held(unsigned channel) const {
    auto found = state_.find(channel);
    return found != state_.end() && found->second.held;
  }

  // irq is the top's irq vector
  static bool pending(uint32_t irq, unsigned channel) { return (irq >> channel & 1u) != 0; }

  // One service of a channel: read and clear INT_STATUS, then pop every completion entry.
  // Returns the number of entries popped.
  unsigned service(unsigned channel, uint64_t cycle) {
    State& state = state_[channel];
    const uint32_t events = read(channel, FJ_INT_STATUS);
    if (events != 0) write(channel, FJ_INT_STATUS, events);
    state.events |= events;
    ++state.services;

    unsigned popped = 0;
    for (;;) {
      const uint32_t status = read(channel, FJ_COMPL_STATUS);
      if ((status & FJ_COMPL_STATUS_VALID_MASK) == 0) break;
      ServicedEntry entry;
      entry.channel = channel;
      entry.status = (status & FJ_COMPL_STATUS_STATUS_MASK) >> FJ_COMPL_STATUS_STATUS_SHIFT;
      entry.coder_overflow = (status & FJ_COMPL_STATUS_CODER_OVERFLOW_MASK) != 0;
      entry.clip = (status & FJ_COMPL_STATUS_CLIP_MASK) != 0;
      entry.tag = read(channel, FJ_COMPL_TAG);
      entry.offset = read(channel, FJ_COMPL_OFFSET);
      entry.length = read(channel, FJ_COMPL_LENGTH);
      entry.events = events;
      entry.cycle = cycle;
      if (entry.status == 0 && entry.length != 0) copy(channel, &entry);
      write(channel, FJ_COMPL_POP, 1);
      entry.read_pointer = state.read_pointer;
      state.entries.push_back(std::move(entry));
      ++popped;
    }
    state.popped += popped;
    return popped;
  }

  // Entries in the order they were popped
  std::deque<ServicedEntry>& entries(unsigned channel) { return state_[channel].entries; }
  bool has_entry(unsigned channel) const {
    auto found = state_.find(channel);
    return found != state_.end() && !found->second.entries.empty();
  }
  ServicedEntry take(unsigned channel) {
    State& state = state_[channel];
    ServicedEntry entry = std::move(state.entries.front());
    state.entries.pop_front();
    return entry;
  }

  // INT_STATUS bits seen since the last call
  uint32_t take_events(unsigned channel) {
    State& state = state_[channel];
    const uint32_t events = state.events;
    state.events = 0;
    return events;
  }

  uint32_t read_pointer(unsigned channel) const {
    auto found = state_.find(channel);
    return found == state_.end() ? 0 : found->second.read_pointer;
  }
  uint64_t popped(unsigned channel) const {
    auto found = state_.find(channel);
    return found == state_.end() ? 0 : found->second.popped;
  }

  // After a reset, or after the ring was set up again: the pointers are zero
  void forget(unsigned channel) {
    const bool held = state_[channel].held;
    state_[channel] = State();
    state_[channel].held = held;
  }
  void forget_all() {
    for (auto& [channel, state] : state_) {
      const bool held = state.held;
      state = State();
      state.held = held;
    }
  }

 private:
  struct State {
    bool held = false;
    bool held_pointer_valid = false;
    uint32_t held_pointer = 0;
    uint32_t read_pointer = 0;  // the value last written, or zero
    uint32_t events = 0;
    uint64_t services = 0;
    uint64_t popped = 0;
    std::deque<ServicedEntry> entries;
  };

  uint32_t read(unsigned channel, uint32_t offset) { return registers_.read(FJ_CH_BASE(channel) + offset); }
  uint8_t write(unsigned channel, uint32_t offset, uint32_t data) {
    return registers_.write(FJ_CH_BASE(channel) + offset, data);
  }

  void error(const std::string& text) {
    if (report_) report_(text);
  }

  // Codestream bytes from the ring, wrapping at its end, then the read pointer past them
  void copy(unsigned channel, ServicedEntry* entry) {
    State& state = state_[channel];
    const uint64_t base = read(channel, FJ_OUT_RING_BASE);
    const uint32_t size = read(channel, FJ_OUT_RING_SIZE);
    if (size < 32 || size % 16 != 0 || entry->offset % 16 != 0 || entry->offset >= size ||
        entry->length > size - 16) {
      error("channel " + std::to_string(channel) + " tag " + std::to_string(entry->tag) + ": offset " +
            std::to_string(entry->offset) + " and length " + std::to_string(entry->length) +
            " do not fit a ring of " + std::to_string(size) + " bytes");
      return;
    }
    entry->codestream.resize(entry->length);
    const uint32_t first = std::min(entry->length, size - entry->offset);
    memory_(base + entry->offset, entry->codestream.data(), first);
    if (first < entry->length) memory_(base, entry->codestream.data() + first, entry->length - first);

    const uint32_t next = static_cast<uint32_t>((uint64_t{entry->offset} + entry->length + 15) / 16 * 16 % size);
    if (state.held) {
      state.held_pointer = next;
      state.held_pointer_valid = true;
    } else {
      write(channel, FJ_OUT_RING_RDPTR, next);
      state.read_pointer = next;
      entry->pointer_moved = true;
    }
  }

  RegisterAccess registers_;
  MemoryRead memory_;
  std::function<void(const std::string&)> report_;
  std::map<unsigned, State> state_;
};

}  // namespace fj
