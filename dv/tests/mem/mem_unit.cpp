// Random traffic of every fj_mem client against the AXI4 memory model. Clients
// take every response at once, as the port requires, and a read client issues a
// burst only when its buffer has room for the whole burst.
#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <vector>

#include "Vfj_mem_tb.h"
#include "axi_mem.h"
#include "sim.h"
#include "verilated.h"

namespace {

using Top = Vfj_mem_tb;
using fj::Rng;
using fj::Tick;

constexpr unsigned kReadClients = 4;
constexpr unsigned kWriteClients = 3;
constexpr unsigned kTags = 16;
constexpr unsigned kBeatBytes = 16;
constexpr uint64_t kPage = 4096;
constexpr uint64_t kClientWindow = 1u << 20;
constexpr uint64_t kWriteHalf = kClientWindow / 2;
constexpr unsigned kAddrW = 32;
constexpr unsigned kDataW = 128;
constexpr unsigned kLenW = 4;
constexpr unsigned kTagW = 4;
constexpr unsigned kStrbW = 16;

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

using Beat = std::array<uint32_t, 4>;

template <std::size_t N>
Beat get_beat(const VlWide<N>& signal, unsigned index) {
  Beat beat;
  for (unsigned word = 0; word < 4; ++word) beat[word] = signal[index * 4 + word];
  return beat;
}

template <std::size_t N>
void set_beat(VlWide<N>& signal, unsigned index, const Beat& beat) {
  for (unsigned word = 0; word < 4; ++word) signal[index * 4 + word] = beat[word];
}

// One piece of a client burst as it must appear on AXI
struct Piece {
  uint64_t address;
  unsigned beats;
  bool error;
};

std::vector<Piece> split(uint64_t address, unsigned beats, const fj::AxiMemConfig& config, bool write) {
  std::vector<Piece> pieces;
  const uint64_t end = address + uint64_t(beats) * kBeatBytes;
  const uint64_t boundary = (address / kPage + 1) * kPage;
  if (end > boundary) {
    pieces.push_back({address, unsigned((boundary - address) / kBeatBytes), false});
    pieces.push_back({boundary, unsigned((end - boundary) / kBeatBytes), false});
  } else {
    pieces.push_back({address, beats, false});
  }
  for (Piece& piece : pieces) {
    const uint64_t piece_end = piece.address + uint64_t(piece.beats) * kBeatBytes;
    for (const fj::AxiErrorRange& range : config.errors)
      if ((write ? range.writes : range.reads) && piece.address < range.base + range.size &&
          range.base < piece_end)
        piece.error = true;
  }
  return pieces;
}

struct Burst {
  uint64_t serial;
  unsigned client;
  unsigned tag;
  uint64_t address;
  unsigned beats;
  std::vector<Piece> pieces;
  unsigned pieces_seen = 0;  // on AXI
  unsigned beats_done = 0;   // at the client
  std::vector<Beat> data;    // read: expected, write: sent
  std::vector<uint16_t> strobe;
  std::vector<uint8_t> before;  // write: memory before the burst
};

struct Stats {
  uint64_t read_bursts = 0;
  uint64_t read_room_waits = 0;  // cycles a drawn burst waited for room in its buffer
  uint64_t read_beats = 0;
  uint64_t read_error_beats = 0;
  uint64_t write_bursts = 0;
  uint64_t write_beats = 0;
  uint64_t write_errors = 0;
  uint64_t crossing_reads = 0;
  uint64_t crossing_writes = 0;
};

struct Knobs {
  double request_gap = 0.3;
  double consume_stall = 0.3;  // chance that a read client's consumer skips a cycle
  double crossing = 0.25;
  bool full_bursts = false;
  bool enabled = true;
  std::array<unsigned, kReadClients> buffer_beats{{256, 256, 256, 256}};
  std::array<bool, kReadClients> consumer_stopped{};
};

uint64_t serial_counter = 0;

// Address of a new burst in a client's half window: random, often placed across a 4 KiB line
uint64_t pick_address(Rng& rng, uint64_t base, uint64_t size, unsigned beats, const Knobs& knobs) {
  if (knobs.full_bursts) {
    return base + rng.below(size / 256) * 256;
  }
  if (rng.chance(knobs.crossing) && beats > 1) {
    const uint64_t pages = size / kPage;
    const uint64_t page_end = base + (rng.range(1, pages - 1)) * kPage;
    return page_end - kBeatBytes * rng.range(1, beats - 1);
  }
  return base + rng.below((size - kBeatBytes * beats) / kBeatBytes) * kBeatBytes;
}

class MemBench : public fj::Agent {
 public:
  MemBench(Top& top, fj::Checker& checker, Rng rng, fj::AxiMem& mem)
      : top_(top), checker_(checker), rng_(rng), mem_(mem) {}

  Knobs& knobs() { return knobs_; }
  Stats& stats() { return stats_; }

  uint64_t read_base(unsigned client) const { return client * kClientWindow; }
  uint64_t write_base(unsigned client) const { return client * kClientWindow + kWriteHalf; }

  bool quiet() const {
    for (unsigned c = 0; c < kReadClients; ++c)
      if (!reads_[c].empty() || read_request_[c].valid) return false;
    for (unsigned c = 0; c < kWriteClients; ++c)
      if (!writes_[c].empty() || write_request_[c].valid) return false;
    return true;
  }

  uint64_t outstanding() const {
    uint64_t total = 0;
    for (unsigned c = 0; c < kReadClients; ++c) total += reads_[c].size();
    for (unsigned c = 0; c < kWriteClients; ++c) total += writes_[c].size();
    return total;
  }

  // Beats on the AXI data channels and at the read clients, for the throughput windows
  uint64_t axi_r_beats = 0;
  uint64_t axi_w_beats = 0;
  std::array<uint64_t, kReadClients> client_r_beats{};
  std::array<uint64_t, kReadClients> client_ar_pieces{};

  unsigned buffered(unsigned client) const { return buffered_[client]; }
  bool read_idle(unsigned client) const { return reads_[client].empty() && !read_request_[client].valid; }

  void drive(const Tick& tick) override {
    if (tick.in_reset) {
      clear_inputs();
      return;
    }
    for (unsigned c = 0; c < kReadClients; ++c) drive_read_client(c);
    for (unsigned c = 0; c < kWriteClients; ++c) drive_write_client(c);
    first_cycle_ = false;
  }

  void commit(const Tick& tick) override {
    if (tick.in_reset) {
      if (tick.reset_cycles > 1) check_reset_outputs();
      return;
    }
    monitor_axi();
    for (unsigned c = 0; c < kReadClients; ++c) commit_read_client(c);
    for (unsigned c = 0; c < kWriteClients; ++c) commit_write_client(c);
  }

  void reset() override {
    for (unsigned c = 0; c < kReadClients; ++c) {
      reads_[c].clear();
      read_request_[c] = Request();
      buffered_[c] = reserved_[c] = 0;
    }
    for (unsigned c = 0; c < kWriteClients; ++c) {
      writes_[c].clear();
      write_request_[c] = Request();
      w_queue_[c].clear();
      w_beat_[c] = 0;
    }
    axi_aw_seen_ = axi_w_bursts_ = 0;
    axi_w_open_ = false;
    first_cycle_ = true;
    clear_inputs();
  }

  void final_check() {
    checker_.check(outstanding() == 0, "mem: %" PRIu64 " client bursts never completed", outstanding());
  }

 private:
  struct Request {
    bool valid = false;
    bool drawn = false;  // read: burst drawn, waiting for room
    Burst burst;
  };

  void clear_inputs() {
    top_.rd_ar_valid = 0;
    top_.rd_r_ready = 0;
    top_.wr_aw_valid = 0;
    top_.wr_w_valid = 0;
    top_.wr_b_ready = 0;
  }

  void check_reset_outputs() {
    checker_.check(top_.rd_ar_ready == 0 && top_.wr_aw_ready == 0 && top_.wr_w_ready == 0,
                   "mem: a client port is ready in reset (ar=%x aw=%x w=%x)", top_.rd_ar_ready, top_.wr_aw_ready,
                   top_.wr_w_ready);
    checker_.check(top_.rd_r_valid == 0 && top_.wr_b_valid == 0, "mem: a client response is valid in reset");
  }

  Burst new_burst(unsigned client, bool write) {
    Burst burst;
    burst.serial = serial_counter++;
    burst.client = client;
    burst.tag = rng_.chance(0.5) ? rng_.below(3) : rng_.below(kTags);
    burst.beats = knobs_.full_bursts ? 16 : unsigned(rng_.range(1, 16));
    const uint64_t base = write ? write_base(client) : read_base(client);
    for (unsigned attempt = 0;; ++attempt) {
      burst.address = pick_address(rng_, base, kWriteHalf, burst.beats, knobs_);
      if (!write || !overlaps_write(burst.address, burst.beats) || attempt > 100) break;
    }
    burst.pieces = split(burst.address, burst.beats, mem_.config(), write);
    if (burst.pieces.size() > 1) ++(write ? stats_.crossing_writes : stats_.crossing_reads);
    if (write) {
      const bool full = knobs_.full_bursts || rng_.chance(0.6);
      for (unsigned beat = 0; beat < burst.beats; ++beat) {
        Beat data;
        for (auto& word : data) word = static_cast<uint32_t>(rng_.next());
        burst.data.push_back(data);
        burst.strobe.push_back(full ? 0xffff : static_cast<uint16_t>(rng_.next()));
      }
    }
    return burst;
  }

  bool overlaps_write(uint64_t address, unsigned beats) const {
    const uint64_t end = address + uint64_t(beats) * kBeatBytes;
    for (unsigned c = 0; c < kWriteClients; ++c) {
      for (const Burst& other : writes_[c])
        if (address < other.address + other.beats * kBeatBytes && other.address < end) return true;
      if (write_request_[c].valid) {
        const Burst& other = write_request_[c].burst;
        if (address < other.address + other.beats * kBeatBytes && other.address < end) return true;
      }
    }
    return false;
  }

  // Read clients

  // A burst is presented only once the buffer has room for all its beats, and
  // that room stays reserved until the consumer has taken them. The first cycle
  // after each reset presents a request on every client.
  void drive_read_client(unsigned c) {
    Request& request = read_request_[c];
    if (!request.valid && knobs_.enabled && (first_cycle_ || !rng_.chance(knobs_.request_gap))) {
      if (!request.drawn) {
        request.burst = new_burst(c, false);
        request.drawn = true;
      }
      if (reserved_[c] + request.burst.beats <= knobs_.buffer_beats[c]) {
        request.valid = true;
        request.drawn = false;
        reserved_[c] += request.burst.beats;
      } else {
        ++stats_.read_room_waits;
      }
    }
    set_bits(top_.rd_ar_valid, c, 1, request.valid);
    set_bits(top_.rd_ar_addr, c * kAddrW, kAddrW, request.burst.address);
    set_bits(top_.rd_ar_len, c * kLenW, kLenW, request.burst.beats - 1);
    set_bits(top_.rd_ar_tag, c * kTagW, kTagW, request.burst.tag);
    set_bits(top_.rd_r_ready, c, 1, 1);
  }

  void commit_read_client(unsigned c) {
    Request& request = read_request_[c];
    if (request.valid && get_bits(top_.rd_ar_ready, c, 1)) {
      Burst& burst = request.burst;
      std::vector<uint8_t> bytes = mem_.read(burst.address, burst.beats * kBeatBytes);
      for (unsigned beat = 0; beat < burst.beats; ++beat) {
        Beat data{};
        for (unsigned byte = 0; byte < kBeatBytes; ++byte)
          data[byte / 4] |= uint32_t(bytes[beat * kBeatBytes + byte]) << (8 * (byte % 4));
        burst.data.push_back(data);
      }
      reads_[c].push_back(burst);
      request.valid = false;
      ++stats_.read_bursts;
    }

    // the consumer takes one beat a cycle unless stalled or stopped
    if (buffered_[c] > 0 && !knobs_.consumer_stopped[c] && !rng_.chance(knobs_.consume_stall)) {
      --buffered_[c];
      --reserved_[c];
    }

    if (!(get_bits(top_.rd_r_valid, c, 1) && get_bits(top_.rd_r_ready, c, 1))) return;
    ++client_r_beats[c];
    checker_.check(buffered_[c] < reserved_[c], "mem rd%u: beat beyond the room reserved (%u buffered of %u)", c,
                   buffered_[c], reserved_[c]);
    ++buffered_[c];
    const unsigned tag = get_bits(top_.rd_r_tag, c * kTagW, kTagW);
    const bool last = get_bits(top_.rd_r_last, c, 1);
    const bool error = get_bits(top_.rd_r_error, c, 1);
    auto found = std::find_if(reads_[c].begin(), reads_[c].end(), [&](const Burst& b) { return b.tag == tag; });
    if (found == reads_[c].end()) {
      checker_.error("mem rd%u: beat with tag %u and no burst outstanding", c, tag);
      return;
    }
    Burst& burst = *found;
    if (burst.pieces_seen == 0 && !burst.pieces.empty())
      checker_.error("mem rd%u tag %u addr 0x%" PRIx64 ": data before the burst was issued on AXI", c, tag,
                     burst.address);
    const unsigned beat = burst.beats_done;
    const bool piece_error = beat < burst.pieces[0].beats ? burst.pieces[0].error : burst.pieces.back().error;
    checker_.check(error == piece_error, "mem rd%u tag %u addr 0x%" PRIx64 " beat %u: r_error %d, expected %d", c,
                   tag, burst.address, beat, error, piece_error);
    if (!piece_error) {
      const Beat seen = get_beat(top_.rd_r_data, c);
      if (seen != burst.data[beat])
        checker_.error("mem rd%u tag %u addr 0x%" PRIx64 " beat %u: data %08x%08x%08x%08x, expected %08x%08x%08x%08x",
                       c, tag, burst.address, beat, seen[3], seen[2], seen[1], seen[0], burst.data[beat][3],
                       burst.data[beat][2], burst.data[beat][1], burst.data[beat][0]);
    } else {
      ++stats_.read_error_beats;
    }
    const bool last_expected = beat + 1 == burst.beats;
    checker_.check(last == last_expected, "mem rd%u tag %u addr 0x%" PRIx64 " beat %u of %u: r_last %d", c, tag,
                   burst.address, beat + 1, burst.beats, last);
    ++stats_.read_beats;
    if (++burst.beats_done == burst.beats || last) reads_[c].erase(found);
  }

  // Write clients

  void drive_write_client(unsigned c) {
    Request& request = write_request_[c];
    if (!request.valid && knobs_.enabled && (first_cycle_ || !rng_.chance(knobs_.request_gap))) {
      request.valid = true;
      request.burst = new_burst(c, true);
      request.burst.before = mem_.read(request.burst.address, request.burst.beats * kBeatBytes);
    }
    set_bits(top_.wr_aw_valid, c, 1, request.valid);
    set_bits(top_.wr_aw_addr, c * kAddrW, kAddrW, request.burst.address);
    set_bits(top_.wr_aw_len, c * kLenW, kLenW, request.burst.beats - 1);
    set_bits(top_.wr_aw_tag, c * kTagW, kTagW, request.burst.tag);

    // W beats of bursts whose AW has been accepted, in order. A client holds a
    // burst's data before it issues the address, so it offers a beat in every
    // cycle until the burst's last is taken.
    const bool w_valid = !w_queue_[c].empty();
    if (w_valid) {
      const Burst& burst = w_queue_[c].front();
      set_beat(top_.wr_w_data, c, burst.data[w_beat_[c]]);
      set_bits(top_.wr_w_strb, c * kStrbW, kStrbW, burst.strobe[w_beat_[c]]);
      set_bits(top_.wr_w_last, c, 1, w_beat_[c] + 1 == burst.beats);
    }
    set_bits(top_.wr_w_valid, c, 1, w_valid);
    set_bits(top_.wr_b_ready, c, 1, 1);
  }

  void commit_write_client(unsigned c) {
    Request& request = write_request_[c];
    if (get_bits(top_.wr_w_valid, c, 1) && get_bits(top_.wr_w_ready, c, 1)) {
      ++stats_.write_beats;
      if (++w_beat_[c] == w_queue_[c].front().beats) {
        w_queue_[c].pop_front();
        w_beat_[c] = 0;
      }
    }
    if (request.valid && get_bits(top_.wr_aw_ready, c, 1)) {
      writes_[c].push_back(request.burst);
      w_queue_[c].push_back(request.burst);
      request.valid = false;
      ++stats_.write_bursts;
    }

    if (!(get_bits(top_.wr_b_valid, c, 1) && get_bits(top_.wr_b_ready, c, 1))) return;
    const unsigned tag = get_bits(top_.wr_b_tag, c * kTagW, kTagW);
    const bool error = get_bits(top_.wr_b_error, c, 1);
    auto found = std::find_if(writes_[c].begin(), writes_[c].end(), [&](const Burst& b) { return b.tag == tag; });
    if (found == writes_[c].end()) {
      checker_.error("mem wr%u: response with tag %u and no burst outstanding", c, tag);
      return;
    }
    Burst& burst = *found;
    checker_.check(burst.pieces_seen == burst.pieces.size(),
                   "mem wr%u tag %u addr 0x%" PRIx64 ": response before every piece was issued on AXI", c, tag,
                   burst.address);
    bool any_error = false;
    for (const Piece& piece : burst.pieces) any_error |= piece.error;
    checker_.check(error == any_error, "mem wr%u tag %u addr 0x%" PRIx64 " beats %u: b_error %d, expected %d", c,
                   tag, burst.address, burst.beats, error, any_error);
    if (any_error) ++stats_.write_errors;

    // memory after the burst: pieces that failed leave their bytes alone
    const std::vector<uint8_t> after = mem_.read(burst.address, burst.beats * kBeatBytes);
    unsigned mismatches = 0;
    for (unsigned beat = 0; beat < burst.beats; ++beat) {
      const bool failed = beat < burst.pieces[0].beats ? burst.pieces[0].error : burst.pieces.back().error;
      for (unsigned byte = 0; byte < kBeatBytes; ++byte) {
        const unsigned index = beat * kBeatBytes + byte;
        uint8_t expected = burst.before[index];
        if (!failed && (burst.strobe[beat] >> byte & 1))
          expected = static_cast<uint8_t>(burst.data[beat][byte / 4] >> (8 * (byte % 4)));
        if (after[index] != expected && mismatches++ < 4)
          checker_.error("mem wr%u tag %u addr 0x%" PRIx64 " byte 0x%" PRIx64 ": memory 0x%02x, expected 0x%02x", c,
                         tag, burst.address, burst.address + index, after[index], expected);
      }
    }
    writes_[c].erase(found);
  }

  // AXI side: every request must be an expected piece of an outstanding client burst, with
  // ID = {client, tag}, and no W beat may precede its burst's AW
  void monitor_axi() {
    if (top_.m_axi_arvalid && top_.m_axi_arready) {
      const unsigned id = top_.m_axi_arid;
      match_piece("ar", id, top_.m_axi_araddr, top_.m_axi_arlen + 1u, false);
      if ((id >> kTagW) < kReadClients) ++client_ar_pieces[id >> kTagW];
    }
    if (top_.m_axi_awvalid && top_.m_axi_awready) {
      const unsigned id = top_.m_axi_awid;
      match_piece("aw", id, top_.m_axi_awaddr, top_.m_axi_awlen + 1u, true);
      ++axi_aw_seen_;
    }
    if (top_.m_axi_wvalid && top_.m_axi_wready) {
      if (!axi_w_open_) {
        checker_.check(axi_w_bursts_ < axi_aw_seen_, "axi w: write data ahead of its burst's address");
        ++axi_w_bursts_;
        axi_w_open_ = true;
      }
      if (top_.m_axi_wlast) axi_w_open_ = false;
      ++axi_w_beats;
    }
    if (top_.m_axi_rvalid && top_.m_axi_rready) ++axi_r_beats;
  }

  void match_piece(const char* channel, unsigned id, uint64_t address, unsigned beats, bool write) {
    const unsigned client = id >> kTagW;
    const unsigned tag = id & (kTags - 1);
    const unsigned clients = write ? kWriteClients : kReadClients;
    if (client >= clients) {
      checker_.error("axi %s id=%u: no such client", channel, id);
      return;
    }
    std::deque<Burst>& bursts = write ? writes_[client] : reads_[client];
    // the oldest burst of this tag with a piece still to issue
    for (Burst& burst : bursts) {
      if (burst.tag != tag || burst.pieces_seen == burst.pieces.size()) continue;
      const Piece& piece = burst.pieces[burst.pieces_seen];
      if (piece.address != address || piece.beats != beats) {
        checker_.error("axi %s id=%u: addr 0x%" PRIx64 " beats %u, expected piece %u of the client burst at 0x%" PRIx64
                       " (addr 0x%" PRIx64 " beats %u)",
                       channel, id, address, beats, burst.pieces_seen, burst.address, piece.address, piece.beats);
      }
      ++burst.pieces_seen;
      return;
    }
    checker_.error("axi %s id=%u addr 0x%" PRIx64 " beats %u: matches no outstanding client burst", channel, id,
                   address, beats);
  }

  Top& top_;
  fj::Checker& checker_;
  Rng rng_;
  fj::AxiMem& mem_;
  Knobs knobs_;
  Stats stats_;

  std::array<Request, kReadClients> read_request_;
  std::array<std::deque<Burst>, kReadClients> reads_;
  std::array<unsigned, kReadClients> buffered_{};
  std::array<unsigned, kReadClients> reserved_{};
  bool first_cycle_ = true;
  std::array<Request, kWriteClients> write_request_;
  std::array<std::deque<Burst>, kWriteClients> writes_;
  std::array<std::deque<Burst>, kWriteClients> w_queue_;
  std::array<unsigned, kWriteClients> w_beat_{};
  uint64_t axi_aw_seen_ = 0;
  uint64_t axi_w_bursts_ = 0;
  bool axi_w_open_ = false;
};

// Error ranges, some of them across 4 KiB lines, in every client's read and write window
std::vector<fj::AxiErrorRange> make_errors(Rng& rng) {
  std::vector<fj::AxiErrorRange> errors;
  for (unsigned client = 0; client < kReadClients; ++client) {
    for (unsigned half = 0; half < 2; ++half) {
      const uint64_t window = client * kClientWindow + half * kWriteHalf;
      for (unsigned n = 0; n < 3; ++n) {
        const uint64_t base = window + rng.below(kWriteHalf / 4096 - 1) * 4096 + (n == 0 ? 4096 - 64 : rng.below(256) * 16);
        const fj::AxiResp resp = rng.chance(0.5) ? fj::kAxiSlvErr : fj::kAxiDecErr;
        errors.push_back({base, 16 * rng.range(1, 8), resp, half == 0, half == 1});
      }
    }
  }
  return errors;
}

}  // namespace

int main(int argc, char** argv) {
  fj::Sim<Top> sim("mem_unit", argc, argv, 400000);
  Top& top = sim.top();

  // +short=1: reset, the first transfers, one reset in mid-traffic and traffic from
  // the first cycle after it, for the four-state simulator
  uint64_t short_run = 0;
  sim.plusarg("short", short_run);

  fj::AxiMemConfig config;
  config.max_latency = short_run ? 100 : 400;
  for (unsigned client = 0; client < kReadClients; ++client)
    config.clients.push_back({"client" + std::to_string(client), client * kTags, client * kTags + kTags - 1,
                              client * kClientWindow, kClientWindow});
  Rng error_rng = sim.rng().fork(7);
  config.errors = make_errors(error_rng);

  fj::AxiMem mem(FJ_AXI_PORTS(top), sim.checker(), sim.rng().fork(1), config);
  MemBench bench(top, sim.checker(), sim.rng().fork(2), mem);
  // the bench reads the memory's store before the memory model takes the edge
  sim.add(bench);
  sim.add(mem);

  const auto drain = [&](uint64_t limit) {
    bench.knobs().enabled = false;
    const uint64_t start = sim.cycle();
    sim.run_until([&] { return (bench.quiet() && mem.idle()) || sim.cycle() - start > limit; });
    sim.check(bench.quiet() && mem.idle(), "mem: traffic did not drain within %" PRIu64 " cycles", limit);
    bench.knobs().enabled = true;
  };

  // small client buffers, so that bursts wait for room
  bench.knobs().buffer_beats = {{16, 32, 48, 64}};

  sim.reset(10);

  // random traffic, backpressure everywhere
  sim.step(short_run ? 1500 : 60000);
  drain(20000);

  if (!short_run) {
    // same with consumers at full rate and short gaps
    bench.knobs().consume_stall = 0.0;
    bench.knobs().request_gap = 0.05;
    sim.step(20000);
    drain(20000);
  }

  // reset in mid-traffic, then traffic again from the first cycle after it
  bench.knobs().consume_stall = 0.3;
  bench.knobs().request_gap = 0.3;
  for (unsigned round = 0; round < (short_run ? 1u : 3u); ++round) {
    sim.step(sim.rng().range(short_run ? 300 : 2000, short_run ? 600 : 8000));
    sim.assert_reset();
    sim.step(sim.rng().range(2, 6));
    sim.release_reset();
    sim.step(short_run ? 1000 : 10000);
    drain(20000);
  }

  double read_rate = 0, write_rate = 0, read_rate_400 = 0, write_rate_400 = 0;
  double others_rate = 0, stopped_write_rate = 0;
  std::array<double, kReadClients> client_rate{};
  if (!short_run) {
    // throughput: no backpressure on either side, fixed latency, whole 16-beat bursts
    fj::AxiMemConfig& memory = mem.config();
    memory.awready_stall = memory.wready_stall = memory.arready_stall = 0.0;
    memory.rvalid_gap = memory.bvalid_gap = 0.0;
    memory.min_latency = memory.max_latency = 64;
    memory.errors.clear();
    bench.knobs().buffer_beats = {{256, 256, 256, 256}};
    bench.knobs().consume_stall = 0.0;
    bench.knobs().request_gap = 0.0;
    bench.knobs().full_bursts = true;
    sim.step(2000);
    const uint64_t window = 8000;
    const uint64_t r0 = bench.axi_r_beats, w0 = bench.axi_w_beats;
    sim.step(window);
    read_rate = double(bench.axi_r_beats - r0) / window;
    write_rate = double(bench.axi_w_beats - w0) / window;
    drain(20000);

    // the same with the requirements' DRAM latency, up to 400 cycles
    memory.min_latency = 1;
    memory.max_latency = 400;
    sim.step(3000);
    const uint64_t r1 = bench.axi_r_beats, w1 = bench.axi_w_beats;
    sim.step(window);
    read_rate_400 = double(bench.axi_r_beats - r1) / window;
    write_rate_400 = double(bench.axi_w_beats - w1) / window;
    drain(20000);

    // one read client stops consuming: its buffer fills and it issues no request, while
    // the other clients keep the full rate
    memory.min_latency = memory.max_latency = 64;
    constexpr unsigned kStopped = 1;
    sim.step(2000);
    bench.knobs().consumer_stopped[kStopped] = true;
    sim.step(2000);
    sim.check(bench.read_idle(kStopped) && bench.buffered(kStopped) + 16 > bench.knobs().buffer_beats[kStopped],
              "mem: stopped client still reading (%u beats buffered)", bench.buffered(kStopped));
    const uint64_t stop_window = 6000;
    const auto before = bench.client_r_beats;
    const uint64_t pieces_before = bench.client_ar_pieces[kStopped];
    const uint64_t w2 = bench.axi_w_beats;
    sim.step(stop_window);
    uint64_t others = 0;
    for (unsigned c = 0; c < kReadClients; ++c) {
      client_rate[c] = double(bench.client_r_beats[c] - before[c]) / stop_window;
      if (c != kStopped) others += bench.client_r_beats[c] - before[c];
    }
    others_rate = double(others) / stop_window;
    stopped_write_rate = double(bench.axi_w_beats - w2) / stop_window;
    sim.check(bench.client_ar_pieces[kStopped] == pieces_before && client_rate[kStopped] == 0.0,
              "mem: stopped client issued %" PRIu64 " pieces", bench.client_ar_pieces[kStopped] - pieces_before);
    sim.check(others_rate >= 0.98, "mem: other read clients %.3f beats/cycle while one is stopped", others_rate);
    sim.check(stopped_write_rate >= 0.98, "mem: writes %.3f beats/cycle while a read client is stopped",
              stopped_write_rate);
    for (unsigned c = 0; c < kReadClients; ++c)
      sim.check(c == kStopped || client_rate[c] >= 0.25, "mem: read client %u %.3f beats/cycle while one is stopped",
                c, client_rate[c]);

    // once it consumes again, it reads again
    bench.knobs().consumer_stopped[kStopped] = false;
    const uint64_t resumed = bench.client_r_beats[kStopped];
    sim.step(2000);
    sim.check(bench.client_r_beats[kStopped] - resumed >= 256, "mem: stopped client did not resume");
    drain(20000);
  }

  bench.final_check();
  const Stats& stats = bench.stats();
  std::printf("mem: read bursts=%" PRIu64 " beats=%" PRIu64 " error beats=%" PRIu64 " crossing=%" PRIu64
              " room waits=%" PRIu64 "\n",
              stats.read_bursts, stats.read_beats, stats.read_error_beats, stats.crossing_reads,
              stats.read_room_waits);
  std::printf("mem: write bursts=%" PRIu64 " beats=%" PRIu64 " error bursts=%" PRIu64 " crossing=%" PRIu64 "\n",
              stats.write_bursts, stats.write_beats, stats.write_errors, stats.crossing_writes);
  if (!short_run) {
    std::printf("mem: throughput latency 64: read %.3f write %.3f beats/cycle\n", read_rate, write_rate);
    std::printf("mem: throughput latency 1..400: read %.3f write %.3f beats/cycle\n", read_rate_400,
                write_rate_400);
    std::printf("mem: read client 1 stopped: other clients %.3f (%.3f %.3f %.3f) write %.3f beats/cycle\n",
                others_rate, client_rate[0], client_rate[2], client_rate[3], stopped_write_rate);
  }

  // coverage of the scenario itself, so a run that exercised nothing fails
  const uint64_t least = short_run ? 1 : 50;
  sim.check(stats.crossing_reads >= least && stats.crossing_writes >= least, "mem: too few 4 KiB crossings");
  sim.check(stats.read_room_waits >= least, "mem: no read burst waited for room in its buffer");
  if (!short_run) {
    sim.check(stats.read_error_beats > 0 && stats.write_errors > 0, "mem: no error response reached a client");
    sim.check(mem.max_reads_seen() >= 16, "mem: at most %u reads outstanding seen", mem.max_reads_seen());

    // one beat per cycle each way with no backpressure
    sim.check(read_rate >= 0.98, "mem: read throughput %.3f beats/cycle, below one per cycle", read_rate);
    sim.check(write_rate >= 0.98, "mem: write throughput %.3f beats/cycle, below one per cycle", write_rate);
  }
  return sim.finish();
}
