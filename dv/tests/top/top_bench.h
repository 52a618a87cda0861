// fj_top bench shared by the top-level tests: frames, registers, interrupts and checks
#pragma once

#include <cstdarg>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "Vfj_top.h"
#include "axi_mem.h"
#include "axil_driver.h"
#include "fj_model_decode.h"
#include "fj_model_encoder.h"
#include "fj_model_frame.h"
#include "fj_regs.h"
#include "lossy_cases.h"
#include "irq_service.h"
#include "sim.h"

namespace fj::top {

using Top = Vfj_top;
namespace model = fj::model;

constexpr unsigned kChannels = 8;
constexpr unsigned kQueueDepth = 4;

// DRAM map: input planes from kPlaneBase upwards, and per channel its scratch rings and output
// ring, each channel kScratchBytes above the previous one
constexpr uint32_t kPlaneBase = 0x10000000u;
constexpr uint32_t kCoefBase = 0x20000000u;
constexpr uint32_t kCodedBase = 0x30000000u;
constexpr uint32_t kOutBase = 0x40000000u;
// 32 MiB holds the coded ring of a 96x64 frame of one-sample blocks (6,144 blocks of 3,584
// bytes with BLOCK32)
constexpr uint32_t kScratchBytes = 32u << 20;
constexpr uint32_t kDefaultRing = 1u << 20;

// Cycles that one code-block may add to a frame's watchdogs. Rate control and the packet builder
// spend a fixed time on every block, whatever its size, and a 96x64 frame of one-sample blocks
// takes about 130 cycles a block, so this allows for three times that.
constexpr uint64_t kBlockCycles = 400;

// Holds any lossless codestream of the test set; below 2^31, so the adaptation's target needs no 33rd bit
constexpr uint32_t kLosslessBudget = 1u << 26;

enum Status : uint8_t { kOk = 0, kConfig = 1, kBudget = 2, kAxi = 3, kRing = 4 };

inline uint32_t channel_register(unsigned channel, uint32_t offset) { return FJ_CH_BASE(channel) + offset; }
inline uint32_t coef_base(unsigned channel) { return kCoefBase + channel * kScratchBytes; }
inline uint32_t coded_base(unsigned channel) { return kCodedBase + channel * kScratchBytes; }
inline uint32_t out_base(unsigned channel) { return kOutBase + channel * kScratchBytes; }
inline uint32_t round16(uint64_t value) { return static_cast<uint32_t>((value + 15) & ~uint64_t{15}); }

const char* marker_name(unsigned marker);

// What ffmpeg's decode of a good frame is held to
enum class DecodeCheck {
  kExact,           // the input planes, sample for sample
  kDecodes,         // ffmpeg decodes it (a trimmed lossless frame)
  kReconstruction,  // PSNR within the tolerance of the model's reconstruction
};

// One frame as software queues it, with what the model expects back
struct FrameJob {
  std::string label;
  std::string frame;
  unsigned channel = 0;
  model::EncoderConfig config;
  std::vector<model::Plane> planes;
  model::EncodedFrame expected;
  uint32_t tag = 0;
  uint32_t plane_address[3] = {0, 0, 0};
  uint32_t stride[3] = {0, 0, 0};
  uint8_t expected_status = kOk;
  DecodeCheck decode = DecodeCheck::kExact;
  std::vector<model::Plane> reconstruction;  // for kReconstruction
  double psnr_tolerance = 0.1;               // dB
};

// What a good frame gave, for the tests' own figures
struct FrameResult {
  std::string label;
  unsigned channel = 0;
  uint32_t length = 0;
  uint32_t budget = 0;
  double psnr_decoded = 0;  // ffmpeg against the input, dB
  double psnr_model = 0;    // the model's reconstruction against the input, dB
  bool decoded = false;
  uint64_t cycle = 0;
  std::vector<uint8_t> codestream;
};

// Items shared out over shares, largest first, each to the share with the least so far; gives
// the items of one share in their own order
std::vector<size_t> share_by_size(const std::vector<int64_t>& sizes, size_t shares, size_t share);

using model::psnr;

// A plane written to DRAM with the given line stride
void store_plane(fj::AxiMem& memory, const model::Plane& plane, uint32_t address, uint32_t stride);

// A plane written to DRAM at a random even offset from cursor with a padded line stride;
// gives the next free cursor, 16-byte aligned and 4 KiB on
uint32_t load_plane(fj::AxiMem& memory, fj::Rng& rng, uint32_t cursor, const model::Plane& plane,
                    uint32_t* address, uint32_t* stride);

// Cycles in which the register slave takes a write or read address
class AddressWatch : public fj::Agent {
 public:
  explicit AddressWatch(Top& top) : top_(top) {}
  void arm(uint64_t cycle) {
    from = cycle;
    read_accepted = 0;
    write_accepted = 0;
  }
  void drive(const fj::Tick&) override {}
  void commit(const fj::Tick& tick) override {
    if (tick.cycle < from) return;
    if (read_accepted == 0 && top_.s_axil_arvalid && top_.s_axil_arready) read_accepted = tick.cycle;
    if (write_accepted == 0 && top_.s_axil_awvalid && top_.s_axil_awready) write_accepted = tick.cycle;
  }
  uint64_t from = UINT64_MAX;
  uint64_t read_accepted = 0;
  uint64_t write_accepted = 0;

 private:
  Top& top_;
};

// The agents around the top: the AXI memory (latency up to 400 cycles, responses reordered
// across IDs, reads interleaved on even seeds), the register driver and the first-cycle watch,
// added to the simulation, which the test then resets
struct Rig {
  explicit Rig(fj::Sim<Top>& sim);
  fj::AxiMem memory;
  fj::AxilDriver axil;
  AddressWatch watch;
};

// Register values for a lossless frame: one component, three with RCT, or three 4:2:2 (coded as
// luma alone with luma_only)
model::EncoderConfig lossless_config(const model::Frame& frame, unsigned levels, bool block32, int64_t tile_width = 0,
                                     int64_t tile_height = 0, int64_t x_offset = 0, int64_t y_offset = 0,
                                     int64_t tile_x_offset = 0, int64_t tile_y_offset = 0, bool luma_only = false);

// A channel's ring registers. With write_out clear the output ring registers keep what they
// hold, and out_size gives the model their value.
struct Rings {
  uint32_t out_base = 0;
  uint32_t out_size = kDefaultRing;
  uint32_t coef_size = kScratchBytes;
  uint32_t coded_size = kScratchBytes;
  bool write_out = true;
};

class Bench {
 public:
  Bench(fj::Sim<Top>& sim, fj::AxiMem& memory, fj::AxilDriver& axil, const std::string& folder);
  ~Bench();

  // The ID register, then channel 0 with the default ring
  void start();

  bool failed() const { return stop_ || !sim_.running(); }
  fj::IrqService& service() { return service_; }
  fj::Sim<Top>& sim() { return sim_; }

  uint8_t write(uint32_t address, uint32_t data, uint8_t expected_resp = fj::kAxiOkay);
  uint32_t read(uint32_t address);
  void fail(const char* format, ...) __attribute__((format(printf, 2, 3)));

  // Test frames, loaded once
  const model::Frame& frame(const std::string& folder, const std::string& name);
  const model::Frame& frame(const std::string& name) { return frame(folder_, name); }
  // A frame made by the test, found by its name like a test frame
  void add_frame(const model::Frame& made) { frames_[folder_ + "/" + made.name] = made; }

  // Output ring of this size and the scratch rings, pointers to zero, channel enabled
  void set_ring(uint32_t size, unsigned channel = 0) { set_rings(channel, Rings{out_base(channel), size}); }
  void set_rings(unsigned channel, const Rings& rings);

  // A frame under a configuration on a channel, with the model's codestream for the channel's
  // output ring; its planes go to DRAM at a fresh place with padded strides
  FrameJob prepare(const model::Frame& source, const std::string& name, model::EncoderConfig config,
                   const std::string& label, unsigned channel = 0);
  FrameJob prepare(const std::string& name, const model::EncoderConfig& config, const std::string& label,
                   unsigned channel = 0) {
    return prepare(frame(name), name, config, label, channel);
  }

  // A frame whose threshold the track predicts; an irreversible frame that ends OK is checked
  // against the model's reconstruction
  FrameJob prepare_tracked(const std::string& name, model::EncoderConfig config, const std::string& label,
                           unsigned channel, fj::lossy::ThresholdTrack& track);

  // Shadow registers, then the descriptor with APPLY, once the previous copy was used; without
  // apply, the descriptor alone and the channel keeps its active configuration
  void push(const FrameJob& job, bool apply = true);

  // Services every channel whose interrupt is raised
  void service_pending();

  // Waits for the next completion entry of a channel and checks it against its frame
  bool finish_next(unsigned channel, uint64_t cycle_limit, uint32_t* tag);
  void finish(unsigned channel, uint32_t tag, uint64_t cycle_limit);
  // Cycles a frame may take alone: 400,000, 60 a sample and kBlockCycles a code-block
  static uint64_t frame_cycle_limit(const FrameJob& job);
  static int64_t frame_blocks(const FrameJob& job);
  // Code-blocks of the frames pushed and not completed, on every channel
  int64_t blocks_in_flight() const;

  // One frame alone, then its events and the channel threshold
  void run_one(const FrameJob& job);
  // Frames of one channel queued back to back; the throughput counts only these
  void run_stream(const std::vector<FrameJob>& jobs);

  // Reset while the frame is in flight, accesses in the first cycle after it, the reset state,
  // then the frame's channel set up again with the default ring
  void reset_under_traffic(const FrameJob& busy, AddressWatch& watch);

  // Compares one completion with its frame; a good frame is checked byte for byte
  void check(const FrameJob& job, const fj::ServicedEntry& entry);

  // The threshold moves by the model's update for every frame that ends OK or RING, from
  // CFG_THRESHOLD.VALUE for a frame that loads it
  void adapt_threshold(const FrameJob& job);
  void check_threshold(unsigned channel, const std::string& label);
  void forget_threshold(unsigned channel) { channels_[channel].threshold = 0; }
  int threshold(unsigned channel) const { return channels_[channel].threshold; }

  // Where a byte offset falls in the model's codestream: a marker segment or a packet
  static std::string where(const model::EncodedFrame& frame, size_t offset);

  // Budget, the 0xFF rule inside coded data and every block in exactly one packet, from the bytes
  // seen; tile-parts of one tile are joined before their packets are parsed
  void check_invariants(const FrameJob& job, const std::vector<uint8_t>& stream);

  uint32_t write_pointer(unsigned channel = 0) const { return channels_[channel].write_pointer; }
  uint32_t ring_size(unsigned channel = 0) const { return channels_[channel].rings.out_size; }
  size_t outstanding(unsigned channel) const { return channels_[channel].outstanding.size(); }
  void forget_outstanding();

  // Called for every good frame after its checks
  void on_good_frame(std::function<void(const FrameJob&, const FrameResult&)> hook) { hook_ = std::move(hook); }
  const std::vector<FrameResult>& results() const { return results_; }

  void report() const;

 private:
  struct Channel {
    Rings rings;
    uint32_t write_pointer = 0;
    int threshold = 0;
    std::map<uint32_t, FrameJob> outstanding;
  };

  void check_decode(const FrameJob& job, const std::vector<uint8_t>& stream, FrameResult* result);

  fj::Sim<Top>& sim_;
  fj::AxiMem& memory_;
  fj::AxilDriver& axil_;
  std::string folder_;
  std::string scratch_;
  fj::IrqService service_;
  std::map<std::string, model::Frame> frames_;
  Channel channels_[kChannels];
  std::function<void(const FrameJob&, const FrameResult&)> hook_;
  std::vector<FrameResult> results_;
  uint32_t plane_cursor_ = kPlaneBase;
  uint32_t next_tag_ = 0x100;
  bool stop_ = false;
  uint64_t last_completion_cycle_ = 0;
  uint64_t stream_samples_ = 0;
  uint64_t stream_cycles_ = 0;
  unsigned good_frames_ = 0;
  unsigned drops_ = 0;
  unsigned round_trips_ = 0;
  unsigned reconstructions_ = 0;
  uint64_t blocks_checked_ = 0;
};

// Every channel's rings, pointers at zero
void set_all_rings(Bench& bench, uint32_t size = kDefaultRing);

// Weights 1:1:2:2:4:4:8:8, every channel backlogged with the same frames, queues in proportion to
// the weights; +fair_frames=k queues k frames per unit of weight
struct FairnessLoad {
  unsigned weights[kChannels] = {1, 1, 2, 2, 4, 4, 8, 8};
  std::vector<std::deque<FrameJob>> lanes;
  int64_t blocks_per_frame = 0;
  size_t total = 0;
};

FairnessLoad fairness_load(Bench& bench);

// Every channel's frames pushed as its queue takes them, until all are done
void fairness_traffic(Bench& bench, const FairnessLoad& load);

}  // namespace fj::top
