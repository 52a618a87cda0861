// AXI4 slave memory behind the top's m_axi_* master port
#pragma once

#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <unordered_map>
#include <vector>

#include "sim.h"

namespace fj {

constexpr unsigned kAxiDataBytes = 16;
constexpr unsigned kAxiDataWords = kAxiDataBytes / 4;
constexpr unsigned kAxiMaxBeats = 16;
constexpr unsigned kAxiIds = 64;
constexpr uint64_t kAxiPageBytes = 4096;

enum AxiResp : uint8_t { kAxiOkay = 0, kAxiExOkay = 1, kAxiSlvErr = 2, kAxiDecErr = 3 };

// Pointers to the m_axi_* signals of one Verilated top
struct AxiPorts {
  CData* awvalid;
  CData* awready;
  CData* awid;
  IData* awaddr;
  CData* awlen;
  CData* awsize;
  CData* awburst;
  CData* wvalid;
  CData* wready;
  VlWide<kAxiDataWords>* wdata;
  SData* wstrb;
  CData* wlast;
  CData* bvalid;
  CData* bready;
  CData* bid;
  CData* bresp;
  CData* arvalid;
  CData* arready;
  CData* arid;
  IData* araddr;
  CData* arlen;
  CData* arsize;
  CData* arburst;
  CData* rvalid;
  CData* rready;
  CData* rid;
  VlWide<kAxiDataWords>* rdata;
  CData* rresp;
  CData* rlast;
};

// fj::AxiPorts ports = FJ_AXI_PORTS(sim.top());
#define FJ_AXI_PORTS(top)                \
  ([&]() {                               \
    ::fj::AxiPorts ports_;               \
    ports_.awvalid = &(top).m_axi_awvalid; \
    ports_.awready = &(top).m_axi_awready; \
    ports_.awid = &(top).m_axi_awid;     \
    ports_.awaddr = &(top).m_axi_awaddr; \
    ports_.awlen = &(top).m_axi_awlen;   \
    ports_.awsize = &(top).m_axi_awsize; \
    ports_.awburst = &(top).m_axi_awburst; \
    ports_.wvalid = &(top).m_axi_wvalid; \
    ports_.wready = &(top).m_axi_wready; \
    ports_.wdata = &(top).m_axi_wdata;   \
    ports_.wstrb = &(top).m_axi_wstrb;   \
    ports_.wlast = &(top).m_axi_wlast;   \
    ports_.bvalid = &(top).m_axi_bvalid; \
    ports_.bready = &(top).m_axi_bready; \
    ports_.bid = &(top).m_axi_bid;       \
    ports_.bresp = &(top).m_axi_bresp;   \
    ports_.arvalid = &(top).m_axi_arvalid; \
    ports_.arready = &(top).m_axi_arready; \
    ports_.arid = &(top).m_axi_arid;     \
    ports_.araddr = &(top).m_axi_araddr; \
    ports_.arlen = &(top).m_axi_arlen;   \
    ports_.arsize = &(top).m_axi_arsize; \
    ports_.arburst = &(top).m_axi_arburst; \
    ports_.rvalid = &(top).m_axi_rvalid; \
    ports_.rready = &(top).m_axi_rready; \
    ports_.rid = &(top).m_axi_rid;       \
    ports_.rdata = &(top).m_axi_rdata;   \
    ports_.rresp = &(top).m_axi_rresp;   \
    ports_.rlast = &(top).m_axi_rlast;   \
    return ports_;                       \
  }())

struct AxiErrorRange {
  uint64_t base;
  uint64_t size;
  AxiResp resp;  // kAxiSlvErr or kAxiDecErr
  bool reads;
  bool writes;
};

// A client of the port: its IDs and, if size is not zero, its address window
struct AxiClient {
  std::string name;
  unsigned first_id;
  unsigned last_id;
  uint64_t base;
  uint64_t size;
};

struct AxiMemConfig {
  unsigned min_latency = 1;    // cycles from the last request beat to the first response
  unsigned max_latency = 400;  // drawn uniformly per transaction
  unsigned min_write_latency = 0;  // the write responses' own range, where max_write_latency is set
  unsigned max_write_latency = 0;
  double awready_stall = 0.2;  // chance that a ready is low in a cycle
  double wready_stall = 0.2;
  double arready_stall = 0.2;
  double rvalid_gap = 0.2;     // chance that a due response waits another cycle
  double bvalid_gap = 0.2;
  bool reorder_ids = true;     // responses of different IDs may pass each other
  bool interleave_reads = false;  // read beats of different IDs may mix
  unsigned max_reads = 32;     // outstanding transactions the master may have
  unsigned max_writes = 16;
  unsigned write_data_ahead = 64;  // W beats taken before their AW
  std::vector<AxiErrorRange> errors;
  std::vector<AxiClient> clients;  // empty: IDs are not checked
};

class AxiMem : public Agent {
 public:
  AxiMem(const AxiPorts& ports, Checker& checker, Rng rng, const AxiMemConfig& config = AxiMemConfig());

  AxiMemConfig& config() { return config_; }

  // Backing store
  void load(uint64_t address, const uint8_t* data, size_t length);
  void load(uint64_t address, const std::vector<uint8_t>& data) { load(address, data.data(), data.size()); }
  void read(uint64_t address, uint8_t* data, size_t length) const;
  std::vector<uint8_t> read(uint64_t address, size_t length) const;
  void fill(uint64_t address, size_t length, uint8_t value);
  bool written(uint64_t address) const;

  // Traffic state
  bool idle() const;
  unsigned reads_outstanding() const { return reads_outstanding_; }
  unsigned writes_outstanding() const { return writes_outstanding_; }
  uint64_t bytes_read() const { return bytes_read_; }
  uint64_t bytes_written() const { return bytes_written_; }
  unsigned max_reads_seen() const { return max_reads_seen_; }
  unsigned max_writes_seen() const { return max_writes_seen_; }

  void drive(const Tick& tick) override;
  void commit(const Tick& tick) override;
  void reset() override;
  void report(FILE* out) const override;

 private:
  struct Request {
    uint64_t serial;
    unsigned id;
    uint64_t address;
    unsigned beats;
    uint64_t due;  // first cycle a response may go out
    AxiResp resp;
    int client;
  };

  struct WriteBeat {
    std::array<uint32_t, kAxiDataWords> data;
    uint16_t strobe;
    bool last;
  };

  struct Write {
    Request request;
    std::vector<WriteBeat> beats;
  };

  struct Read {
    Request request;
    unsigned next_beat = 0;
  };

  struct Page {
    std::array<uint8_t, kAxiPageBytes> bytes;
    std::array<bool, kAxiPageBytes> valid;
  };

  // Stability of one channel while valid waits for ready
  struct Hold {
    bool waiting = false;
    std::vector<uint64_t> payload;
  };

  void check_request(const char* channel, unsigned id, uint64_t address, unsigned length,
                     unsigned size, unsigned burst);
  int client_of(unsigned id, uint64_t address, const char* channel);
  AxiResp response_for(uint64_t address, unsigned beats, bool write) const;
  void check_hold(Hold& hold, bool valid, bool ready, const std::vector<uint64_t>& payload,
                  const char* channel);
  void match_write_data(uint64_t cycle);
  void pick_read(uint64_t cycle);
  void pick_write_response(uint64_t cycle);
  void apply_write(const Write& write);
  uint8_t byte_at(uint64_t address) const;
  void store_byte(uint64_t address, uint8_t value);
  static uint8_t background(uint64_t address);

  AxiPorts ports_;
  Checker& checker_;
  Rng rng_;
  AxiMemConfig config_;
  uint64_t serial_ = 0;

  std::unordered_map<uint64_t, std::unique_ptr<Page>> pages_;

  // write side: addresses waiting for data, data waiting for addresses, writes waiting for B
  std::deque<Write> write_addresses_;
  std::deque<WriteBeat> write_data_;
  std::vector<Write> writes_done_;  // all data in, B not yet accepted
  bool b_active_ = false;
  size_t b_index_ = 0;

  // read side
  std::vector<Read> reads_;
  bool r_active_ = false;
  size_t r_index_ = 0;

  // per-ID owner while it has requests out
  std::array<int, kAxiIds> read_owner_;
  std::array<int, kAxiIds> write_owner_;
  std::array<unsigned, kAxiIds> reads_per_id_{};
  std::array<unsigned, kAxiIds> writes_per_id_{};

  bool awready_ = false;
  bool wready_ = false;
  bool arready_ = false;
  Hold aw_hold_;
  Hold w_hold_;
  Hold ar_hold_;

  unsigned reads_outstanding_ = 0;
  unsigned writes_outstanding_ = 0;
  unsigned max_reads_seen_ = 0;
  unsigned max_writes_seen_ = 0;
  uint64_t bytes_read_ = 0;
  uint64_t bytes_written_ = 0;
  std::map<unsigned, std::array<uint64_t, kAxiMaxBeats>> read_bursts_;
  std::map<unsigned, std::array<uint64_t, kAxiMaxBeats>> write_bursts_;
  uint64_t error_responses_ = 0;
};

}  // namespace fj
