#include "axi_mem.h"

#include <algorithm>
#include <cinttypes>

namespace fj {

namespace {

constexpr unsigned kBurstIncr = 1;
constexpr unsigned kSizeCode16 = 4;

std::array<uint32_t, kAxiDataWords> words_of(const VlWide<kAxiDataWords>& wide) {
  std::array<uint32_t, kAxiDataWords> words;
  for (unsigned i = 0; i < kAxiDataWords; ++i) words[i] = wide[i];
  return words;
}

}  // namespace

AxiMem::AxiMem(const AxiPorts& ports, Checker& checker, Rng rng, const AxiMemConfig& config)
    : ports_(ports), checker_(checker), rng_(rng), config_(config) {
  read_owner_.fill(-1);
  write_owner_.fill(-1);
}

// Backing store

uint8_t AxiMem::background(uint64_t address) {
  uint64_t x = address * 0x9e3779b97f4a7c15ull;
  x ^= x >> 29;
  return static_cast<uint8_t>(x >> 7);
}

uint8_t AxiMem::byte_at(uint64_t address) const {
  const auto found = pages_.find(address / kAxiPageBytes);
  if (found == pages_.end()) return background(address);
  const unsigned offset = address % kAxiPageBytes;
  return found->second->valid[offset] ? found->second->bytes[offset] : background(address);
}

void AxiMem::store_byte(uint64_t address, uint8_t value) {
  auto& page = pages_[address / kAxiPageBytes];
  if (!page) {
    page.reset(new Page);
    page->valid.fill(false);
  }
  const unsigned offset = address % kAxiPageBytes;
  page->bytes[offset] = value;
  page->valid[offset] = true;
}

void AxiMem::load(uint64_t address, const uint8_t* data, size_t length) {
  for (size_t i = 0; i < length; ++i) store_byte(address + i, data[i]);
}

void AxiMem::read(uint64_t address, uint8_t* data, size_t length) const {
  for (size_t i = 0; i < length; ++i) data[i] = byte_at(address + i);
}

std::vector<uint8_t> AxiMem::read(uint64_t address, size_t length) const {
  std::vector<uint8_t> data(length);
  read(address, data.data(), length);
  return data;
}

void AxiMem::fill(uint64_t address, size_t length, uint8_t value) {
  for (size_t i = 0; i < length; ++i) store_byte(address + i, value);
}

bool AxiMem::written(uint64_t address) const {
  const auto found = pages_.find(address / kAxiPageBytes);
  return found != pages_.end() && found->second->valid[address % kAxiPageBytes];
}

bool AxiMem::idle() const {
  return reads_outstanding_ == 0 && writes_outstanding_ == 0 && write_data_.empty();
}

// Request checks

void AxiMem::check_request(const char* channel, unsigned id, uint64_t address, unsigned length,
                           unsigned size, unsigned burst) {
  const unsigned beats = length + 1;
  checker_.check(length < kAxiMaxBeats, "axi %s id=%u addr=0x%" PRIx64 ": len %u above %u", channel, id,
                 address, length, kAxiMaxBeats - 1);
  checker_.check(size == kSizeCode16, "axi %s id=%u addr=0x%" PRIx64 ": size code %u, not 16 bytes",
                 channel, id, address, size);
  checker_.check(burst == kBurstIncr, "axi %s id=%u addr=0x%" PRIx64 ": burst type %u, not INCR", channel,
                 id, address, burst);
  checker_.check(address % kAxiDataBytes == 0, "axi %s id=%u addr=0x%" PRIx64 ": not 16-byte aligned",
                 channel, id, address);
  checker_.check(address % kAxiPageBytes + uint64_t(beats) * kAxiDataBytes <= kAxiPageBytes,
                 "axi %s id=%u addr=0x%" PRIx64 " len=%u: burst crosses a 4 KiB boundary", channel, id,
                 address, length);
}

int AxiMem::client_of(unsigned id, uint64_t address, const char* channel) {
  if (config_.clients.empty()) return -1;
  int by_address = -1;
  int by_id = -1;
  for (size_t i = 0; i < config_.clients.size(); ++i) {
    const AxiClient& client = config_.clients[i];
    if (client.size && address >= client.base && address - client.base < client.size && by_address < 0)
      by_address = static_cast<int>(i);
    if (id >= client.first_id && id <= client.last_id && by_id < 0) by_id = static_cast<int>(i);
  }
  if (by_address >= 0 && by_address != by_id)
    checker_.error("axi %s id=%u addr=0x%" PRIx64 ": address belongs to client %s, whose IDs are %u..%u",
                   channel, id, address, config_.clients[by_address].name.c_str(),
                   config_.clients[by_address].first_id, config_.clients[by_address].last_id);
  if (by_id < 0) checker_.error("axi %s id=%u: ID of no client", channel, id);
  return by_address >= 0 ? by_address : by_id;
}

AxiResp AxiMem::response_for(uint64_t address, unsigned beats, bool write) const {
  const uint64_t end = address + uint64_t(beats) * kAxiDataBytes;
  for (const AxiErrorRange& range : config_.errors) {
    if (write ? !range.writes : !range.reads) continue;
    if (address < range.base + range.size && range.base < end) return range.resp;
  }
  return kAxiOkay;
}

void AxiMem::check_hold(Hold& hold, bool valid, bool ready, const std::vector<uint64_t>& payload,
                        const char* channel) {
  if (hold.waiting) {
    if (!valid)
      checker_.error("axi %s: valid dropped before ready", channel);
    else if (payload != hold.payload)
      checker_.error("axi %s: payload changed while valid waited for ready", channel);
  }
  hold.waiting = valid && !ready;
  if (hold.waiting) hold.payload = payload;
}

// Response scheduling

void AxiMem::pick_read(uint64_t cycle) {
  if (reads_.empty() || rng_.chance(config_.rvalid_gap)) return;

  // a burst in progress keeps the channel unless beats may interleave
  if (!config_.interleave_reads) {
    for (size_t i = 0; i < reads_.size(); ++i) {
      if (reads_[i].next_beat > 0) {
        r_index_ = i;
        r_active_ = true;
        return;
      }
    }
  }

  std::vector<size_t> candidates;
  if (!config_.reorder_ids) {
    size_t oldest = 0;
    for (size_t i = 1; i < reads_.size(); ++i)
      if (reads_[i].request.serial < reads_[oldest].request.serial) oldest = i;
    if (reads_[oldest].request.due <= cycle) candidates.push_back(oldest);
  } else {
    for (size_t i = 0; i < reads_.size(); ++i) {
      const Request& request = reads_[i].request;
      bool head = true;
      for (const Read& other : reads_)
        if (other.request.id == request.id && other.request.serial < request.serial) head = false;
      if (head && request.due <= cycle) candidates.push_back(i);
    }
  }
  if (candidates.empty()) return;
  r_index_ = candidates[rng_.below(candidates.size())];
  r_active_ = true;
}

void AxiMem::pick_write_response(uint64_t cycle) {
  if (writes_done_.empty() || rng_.chance(config_.bvalid_gap)) return;

  std::vector<size_t> candidates;
  for (size_t i = 0; i < writes_done_.size(); ++i) {
    const Request& request = writes_done_[i].request;
    bool head = true;
    for (const Write& other : writes_done_) {
      if (config_.reorder_ids ? other.request.id == request.id && other.request.serial < request.serial
                              : other.request.serial < request.serial)
        head = false;
    }
    // an older write of the same ID may still wait for data
    for (const Write& other : write_addresses_)
      if ((!config_.reorder_ids || other.request.id == request.id) && other.request.serial < request.serial)
        head = false;
    if (head && request.due <= cycle) candidates.push_back(i);
  }
  if (candidates.empty()) return;
  b_index_ = candidates[rng_.below(candidates.size())];
  b_active_ = true;
}

void AxiMem::apply_write(const Write& write) {
  for (unsigned beat = 0; beat < write.beats.size(); ++beat) {
    const uint64_t base = write.request.address + uint64_t(beat) * kAxiDataBytes;
    for (unsigned byte = 0; byte < kAxiDataBytes; ++byte) {
      if (!(write.beats[beat].strobe >> byte & 1)) continue;
      store_byte(base + byte, static_cast<uint8_t>(write.beats[beat].data[byte / 4] >> (8 * (byte % 4))));
      ++bytes_written_;
    }
  }
}

void AxiMem::match_write_data(uint64_t cycle) {
  while (!write_addresses_.empty() && !write_data_.empty()) {
    Write& write = write_addresses_.front();
    const WriteBeat beat = write_data_.front();
    write_data_.pop_front();
    const bool last_expected = write.beats.size() + 1 == write.request.beats;
    checker_.check(beat.last == last_expected, "axi w: id=%u addr=0x%" PRIx64 " beat %zu of %u has wlast=%d",
                   write.request.id, write.request.address, write.beats.size() + 1, write.request.beats,
                   beat.last);
    write.beats.push_back(beat);
    if (write.beats.size() == write.request.beats) {
      const bool own_range = config_.max_write_latency != 0;
      write.request.due = cycle + 1 + rng_.range(own_range ? config_.min_write_latency : config_.min_latency,
                                                 own_range ? config_.max_write_latency : config_.max_latency);
      writes_done_.push_back(write);
      write_addresses_.pop_front();
    }
  }
}

// Cycle behaviour

void AxiMem::drive(const Tick& tick) {
  if (tick.in_reset) {
    *ports_.awready = 0;
    *ports_.wready = 0;
    *ports_.arready = 0;
    *ports_.bvalid = 0;
    *ports_.rvalid = 0;
    awready_ = wready_ = arready_ = false;
    return;
  }

  awready_ = !rng_.chance(config_.awready_stall);
  wready_ = write_data_.size() < config_.write_data_ahead && !rng_.chance(config_.wready_stall);
  arready_ = !rng_.chance(config_.arready_stall);
  *ports_.awready = awready_;
  *ports_.wready = wready_;
  *ports_.arready = arready_;

  // response data is taken from the store when a beat is first presented
  if (!r_active_) {
    pick_read(tick.cycle);
    if (r_active_) {
      const Read& read = reads_[r_index_];
      const uint64_t base = read.request.address + uint64_t(read.next_beat) * kAxiDataBytes;
      for (unsigned word = 0; word < kAxiDataWords; ++word) {
        uint32_t value = 0;
        for (unsigned byte = 0; byte < 4; ++byte) value |= uint32_t(byte_at(base + word * 4 + byte)) << (8 * byte);
        (*ports_.rdata)[word] = value;
      }
      *ports_.rid = static_cast<CData>(read.request.id);
      *ports_.rresp = read.request.resp;
      *ports_.rlast = read.next_beat + 1 == read.request.beats;
    }
  }
  *ports_.rvalid = r_active_;

  if (!b_active_) {
    pick_write_response(tick.cycle);
    if (b_active_) {
      *ports_.bid = static_cast<CData>(writes_done_[b_index_].request.id);
      *ports_.bresp = writes_done_[b_index_].request.resp;
    }
  }
  *ports_.bvalid = b_active_;
}

void AxiMem::commit(const Tick& tick) {
  if (tick.in_reset) {
    if (tick.reset_cycles > 1) {
      checker_.check(!*ports_.awvalid && !*ports_.wvalid && !*ports_.arvalid,
                     "axi: master valid high in reset (aw=%d w=%d ar=%d)", *ports_.awvalid, *ports_.wvalid,
                     *ports_.arvalid);
    }
    aw_hold_ = Hold();
    w_hold_ = Hold();
    ar_hold_ = Hold();
    return;
  }

  // write address
  const bool awvalid = *ports_.awvalid;
  check_hold(aw_hold_, awvalid, awready_,
             {*ports_.awid, *ports_.awaddr, *ports_.awlen, *ports_.awsize, *ports_.awburst}, "aw");
  if (awvalid && awready_) {
    const unsigned id = *ports_.awid;
    const uint64_t address = *ports_.awaddr;
    const unsigned length = *ports_.awlen;
    check_request("aw", id, address, length, *ports_.awsize, *ports_.awburst);
    const unsigned beats = std::min(length, kAxiMaxBeats - 1) + 1;
    const int client = client_of(id, address, "aw");
    if (!config_.clients.empty() && writes_per_id_[id] > 0 && write_owner_[id] != client)
      checker_.error("axi aw id=%u: ID still has writes out for client %s", id,
                     write_owner_[id] >= 0 ? config_.clients[write_owner_[id]].name.c_str() : "(none)");
    write_owner_[id] = client;
    ++writes_per_id_[id];

    Write write;
    write.request = Request{serial_++, id, address, beats, 0, response_for(address, beats, true), client};
    write_addresses_.push_back(write);
    write_bursts_[id][beats - 1]++;
    ++writes_outstanding_;
    max_writes_seen_ = std::max(max_writes_seen_, writes_outstanding_);
    checker_.check(writes_outstanding_ <= config_.max_writes, "axi aw id=%u: %u writes outstanding, limit %u",
                   id, writes_outstanding_, config_.max_writes);
  }

  // write data
  const bool wvalid = *ports_.wvalid;
  std::vector<uint64_t> w_payload{*ports_.wstrb, *ports_.wlast};
  for (unsigned word = 0; word < kAxiDataWords; ++word) w_payload.push_back((*ports_.wdata)[word]);
  check_hold(w_hold_, wvalid, wready_, w_payload, "w");
  if (wvalid && wready_)
    write_data_.push_back(WriteBeat{words_of(*ports_.wdata), *ports_.wstrb, *ports_.wlast != 0});
  match_write_data(tick.cycle);

  // write response; the data becomes visible to reads here
  if (b_active_ && *ports_.bready) {
    const Write& write = writes_done_[b_index_];
    if (write.request.resp == kAxiOkay)
      apply_write(write);
    else
      ++error_responses_;
    --writes_per_id_[write.request.id];
    --writes_outstanding_;
    writes_done_.erase(writes_done_.begin() + b_index_);
    b_active_ = false;
  }

  // read address
  const bool arvalid = *ports_.arvalid;
  check_hold(ar_hold_, arvalid, arready_,
             {*ports_.arid, *ports_.araddr, *ports_.arlen, *ports_.arsize, *ports_.arburst}, "ar");
  if (arvalid && arready_) {
    const unsigned id = *ports_.arid;
    const uint64_t address = *ports_.araddr;
    const unsigned length = *ports_.arlen;
    check_request("ar", id, address, length, *ports_.arsize, *ports_.arburst);
    const unsigned beats = std::min(length, kAxiMaxBeats - 1) + 1;
    const int client = client_of(id, address, "ar");
    if (!config_.clients.empty() && reads_per_id_[id] > 0 && read_owner_[id] != client)
      checker_.error("axi ar id=%u: ID still has reads out for client %s", id,
                     read_owner_[id] >= 0 ? config_.clients[read_owner_[id]].name.c_str() : "(none)");
    read_owner_[id] = client;
    ++reads_per_id_[id];

    Read read;
    const uint64_t due = tick.cycle + 1 + rng_.range(config_.min_latency, config_.max_latency);
    read.request = Request{serial_++, id, address, beats, due, response_for(address, beats, false), client};
    reads_.push_back(read);
    read_bursts_[id][beats - 1]++;
    ++reads_outstanding_;
    max_reads_seen_ = std::max(max_reads_seen_, reads_outstanding_);
    checker_.check(reads_outstanding_ <= config_.max_reads, "axi ar id=%u: %u reads outstanding, limit %u", id,
                   reads_outstanding_, config_.max_reads);
  }

  // read data
  if (r_active_ && *ports_.rready) {
    Read& read = reads_[r_index_];
    bytes_read_ += kAxiDataBytes;
    if (++read.next_beat == read.request.beats) {
      if (read.request.resp != kAxiOkay) ++error_responses_;
      --reads_per_id_[read.request.id];
      --reads_outstanding_;
      reads_.erase(reads_.begin() + r_index_);
    }
    r_active_ = false;
  }
}

void AxiMem::reset() {
  write_addresses_.clear();
  write_data_.clear();
  writes_done_.clear();
  reads_.clear();
  b_active_ = r_active_ = false;
  aw_hold_ = Hold();
  w_hold_ = Hold();
  ar_hold_ = Hold();
  read_owner_.fill(-1);
  write_owner_.fill(-1);
  reads_per_id_.fill(0);
  writes_per_id_.fill(0);
  reads_outstanding_ = writes_outstanding_ = 0;
}

void AxiMem::report(FILE* out) const {
  std::fprintf(out, "axi_mem: bytes_read=%" PRIu64 " bytes_written=%" PRIu64
                    " max_reads_outstanding=%u max_writes_outstanding=%u error_responses=%" PRIu64 "\n",
               bytes_read_, bytes_written_, max_reads_seen_, max_writes_seen_, error_responses_);
  const auto histogram = [out](const char* kind, const std::map<unsigned, std::array<uint64_t, kAxiMaxBeats>>& bursts) {
    for (const auto& entry : bursts) {
      std::fprintf(out, "axi_mem: %s id=%u beats:count", kind, entry.first);
      for (unsigned beats = 0; beats < kAxiMaxBeats; ++beats)
        if (entry.second[beats]) std::fprintf(out, " %u:%" PRIu64, beats + 1, entry.second[beats]);
      std::fputc('\n', out);
    }
  };
  histogram("read", read_bursts_);
  histogram("write", write_bursts_);
}

}  // namespace fj
