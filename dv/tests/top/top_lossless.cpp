// fj_top end to end on channel 0: lossless frames against the encoder model and ffmpeg
#include <algorithm>
#include <cinttypes>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <deque>
#include <map>
#include <string>
#include <vector>

#include <unistd.h>

#include "../../gen/ffdecode.h"
#include "Vfj_top.h"
#include "axi_mem.h"
#include "axil_driver.h"
#include "fj_model_encoder.h"
#include "fj_model_frame.h"
#include "fj_regs.h"
#include "irq_service.h"
#include "sim.h"
#include "verilated.h"

namespace {

using Top = Vfj_top;
namespace model = fj::model;

constexpr unsigned kChannel = 0;
constexpr uint32_t kPlaneBase = 0x10000000u;
constexpr uint32_t kCoefBase = 0x20000000u;
constexpr uint32_t kCodedBase = 0x30000000u;
constexpr uint32_t kOutBase = 0x40000000u;
constexpr uint32_t kScratchBytes = 16u << 20;
constexpr uint32_t kDefaultRing = 1u << 20;
constexpr unsigned kQueueDepth = 4;
// Holds any lossless codestream of the test set; below 2^31, so B + B / 32 needs no 33rd bit
constexpr uint32_t kLosslessBudget = 1u << 26;

enum Status : uint8_t { kOk = 0, kConfig = 1, kBudget = 2, kAxi = 3, kRing = 4 };

uint32_t channel_register(uint32_t offset) { return FJ_CH_BASE(kChannel) + offset; }

uint32_t round16(uint64_t value) { return static_cast<uint32_t>((value + 15) & ~uint64_t{15}); }

const char* marker_name(unsigned marker) {
  switch (marker) {
    case 0xff4f: return "SOC";
    case 0xff51: return "SIZ";
    case 0xff52: return "COD";
    case 0xff5c: return "QCD";
    case 0xff90: return "SOT";
    case 0xff93: return "SOD";
    case 0xffd9: return "EOC";
    default: return "marker";
  }
}

// One frame as software queues it, with what the model expects back
struct FrameJob {
  std::string label;
  std::string frame;
  model::EncoderConfig config;
  std::vector<model::Plane> planes;
  model::EncodedFrame expected;
  uint32_t tag = 0;
  uint32_t plane_address[3] = {0, 0, 0};
  uint32_t stride[3] = {0, 0, 0};
  uint8_t expected_status = kOk;
  bool lossless = true;  // a trimmed frame decodes, but not to the input
};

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

class Bench {
 public:
  Bench(fj::Sim<Top>& sim, fj::AxiMem& memory, fj::AxilDriver& axil, const std::string& folder)
      : sim_(sim),
        memory_(memory),
        axil_(axil),
        folder_(folder),
        service_(fj::RegisterAccess{[this](uint32_t address) { return read(address); },
                                    [this](uint32_t address, uint32_t data) { return write(address, data); }},
                 [this](uint64_t address, uint8_t* data, size_t length) { memory_.read(address, data, length); }) {
    scratch_ = std::string("/tmp/top_lossless_") + std::to_string(getpid()) + "_" + std::to_string(sim.seed());
    service_.on_error([this](const std::string& text) { fail("irq service: %s", text.c_str()); });
  }

  ~Bench() {
    for (const char* suffix : {".j2k", ".raw", ".log"}) std::remove((scratch_ + suffix).c_str());
  }

  bool failed() const { return stop_ || !sim_.running(); }
  fj::IrqService& service() { return service_; }

  uint8_t write(uint32_t address, uint32_t data, uint8_t expected_resp = fj::kAxiOkay) {
    const fj::AxilResult result = axil_.write(sim_, address, data);
    if (!result.ok) {
      fail("register write 0x%04x did not complete", address);
      return fj::kAxiSlvErr;
    }
    sim_.check(result.resp == expected_resp, "register write 0x%04x: response %u, expected %u", address, result.resp,
               expected_resp);
    return result.resp;
  }

  uint32_t read(uint32_t address) {
    const fj::AxilResult result = axil_.read(sim_, address);
    if (!result.ok) {
      fail("register read 0x%04x did not complete", address);
      return 0;
    }
    sim_.check(result.resp == fj::kAxiOkay, "register read 0x%04x: response %u", address, result.resp);
    return result.data;
  }

  void fail(const char* format, ...) __attribute__((format(printf, 2, 3))) {
    va_list args;
    va_start(args, format);
    sim_.checker().verror(format, args);
    va_end(args);
    stop_ = true;
  }

  const model::Frame& frame(const std::string& folder, const std::string& name) {
    const std::string key = folder + "/" + name;
    auto found = frames_.find(key);
    if (found == frames_.end()) found = frames_.emplace(key, model::load_test_frame(folder, name)).first;
    return found->second;
  }
  const model::Frame& frame(const std::string& name) { return frame(folder_, name); }

  // Output and scratch rings, pointers to zero, channel enabled
  void set_ring(uint32_t size) {
    ring_size_ = size;
    write(channel_register(FJ_CH_CTRL), 0);
    sim_.run_until([&] { return (read(channel_register(FJ_CH_STATUS)) & FJ_CH_STATUS_BUSY_MASK) == 0 || failed(); });
    write(channel_register(FJ_OUT_RING_BASE), kOutBase);
    write(channel_register(FJ_OUT_RING_SIZE), size);
    write(channel_register(FJ_COEF_RING_BASE), kCoefBase);
    write(channel_register(FJ_COEF_RING_SIZE), kScratchBytes);
    write(channel_register(FJ_CODED_RING_BASE), kCodedBase);
    write(channel_register(FJ_CODED_RING_SIZE), kScratchBytes);
    write(channel_register(FJ_INT_ENABLE), 0x7f);
    write(channel_register(FJ_CH_CTRL), 1);
    write_pointer_ = 0;
    service_.forget(kChannel);
  }

  // A frame under a configuration; planes go to DRAM at a fresh place with padded strides
  FrameJob prepare(const model::Frame& source, const std::string& name, model::EncoderConfig config,
                   const std::string& label) {
    FrameJob job;
    job.label = label;
    job.frame = name;
    const model::ImageGeometry image = model::config_geometry(config);
    for (size_t c = 0; c < image.components.size(); ++c) {
      const model::Rect area = image.component_area(static_cast<int>(c));
      model::Plane plane;
      plane.width = area.width();
      plane.height = area.height();
      plane.bits = source.planes[c].bits;
      for (int64_t y = 0; y < plane.height; ++y)
        for (int64_t x = 0; x < plane.width; ++x)
          plane.samples.push_back(source.planes[c].samples[static_cast<size_t>(y * source.planes[c].width + x)]);
      job.planes.push_back(plane);
    }
    config.coef_ring_size = kScratchBytes;
    config.coded_ring_size = kScratchBytes;
    job.config = config;
    job.expected = model::encode_frame(job.planes, config);
    job.expected_status = static_cast<uint8_t>(job.expected.status);
    job.tag = next_tag_++;

    for (size_t c = 0; c < job.planes.size(); ++c) {
      const model::Plane& plane = job.planes[c];
      const uint32_t stride = static_cast<uint32_t>(2 * plane.width + 2 * sim_.rng().below(24));
      const uint32_t address = plane_cursor_ + 2 * static_cast<uint32_t>(sim_.rng().below(40));
      std::vector<uint8_t> bytes(static_cast<size_t>(stride) * static_cast<size_t>(plane.height), 0);
      for (int64_t y = 0; y < plane.height; ++y) {
        for (int64_t x = 0; x < plane.width; ++x) {
          const uint16_t sample = plane.samples[static_cast<size_t>(y * plane.width + x)];
          bytes[static_cast<size_t>(y * stride + 2 * x)] = static_cast<uint8_t>(sample);
          bytes[static_cast<size_t>(y * stride + 2 * x + 1)] = static_cast<uint8_t>(sample >> 8);
        }
      }
      memory_.load(address, bytes);
      job.plane_address[c] = address;
      job.stride[c] = stride;
      plane_cursor_ = round16(address + bytes.size() + 4096);
    }
    return job;
  }
  FrameJob prepare(const std::string& name, const model::EncoderConfig& config, const std::string& label) {
    return prepare(frame(name), name, config, label);
  }

  // Shadow registers, then the descriptor with APPLY, once the previous copy was used
  void push(const FrameJob& job) {
    const uint32_t busy = FJ_CH_STATUS_PENDING_MASK;
    const uint64_t limit = sim_.cycle() + 4000000;
    for (;;) {
      service_pending();
      const uint32_t status = read(channel_register(FJ_CH_STATUS));
      const unsigned queued = (status & FJ_CH_STATUS_DESC_COUNT_MASK) >> FJ_CH_STATUS_DESC_COUNT_SHIFT;
      if ((status & busy) == 0 && queued < kQueueDepth) break;
      if (failed() || sim_.cycle() > limit) {
        fail("%s: descriptor queue never took the frame (CH_STATUS 0x%08x)", job.label.c_str(), status);
        return;
      }
      sim_.step(64);
    }
    for (unsigned word = 0; word < model::kConfigWords; ++word)
      write(channel_register(FJ_CFG_FORMAT + 4 * word), job.config.words[word]);
    write(channel_register(FJ_DESC_PLANE0), job.plane_address[0]);
    write(channel_register(FJ_DESC_PLANE1), job.plane_address[1]);
    write(channel_register(FJ_DESC_PLANE2), job.plane_address[2]);
    write(channel_register(FJ_DESC_STRIDE0), job.stride[0]);
    write(channel_register(FJ_DESC_STRIDE1), job.stride[1]);
    write(channel_register(FJ_DESC_STRIDE2), job.stride[2]);
    write(channel_register(FJ_DESC_TAG), job.tag);
    write(channel_register(FJ_DESC_PUSH), 1);
    outstanding_[job.tag] = job;
  }

  // Services the interrupt if it is raised
  void service_pending() {
    if (fj::IrqService::pending(sim_.top().irq, kChannel)) service_.service(kChannel, sim_.cycle());
  }

  // Waits for the next completion entry and checks it against its frame; gives its tag
  bool finish_next(uint64_t cycle_limit, uint32_t* tag) {
    const uint64_t limit = sim_.cycle() + cycle_limit;
    while (!failed()) {
      service_pending();
      if (service_.has_entry(kChannel)) {
        const fj::ServicedEntry entry = service_.take(kChannel);
        *tag = entry.tag;
        auto found = outstanding_.find(entry.tag);
        if (found == outstanding_.end()) {
          fail("completion with unknown tag 0x%x (status %u)", entry.tag, entry.status);
          return false;
        }
        const FrameJob job = found->second;
        outstanding_.erase(found);
        check(job, entry);
        return true;
      }
      if (sim_.cycle() >= limit) {
        fail("no completion within %" PRIu64 " cycles (CH_STATUS 0x%08x, %zu frames outstanding)", cycle_limit,
             read(channel_register(FJ_CH_STATUS)), outstanding_.size());
        return false;
      }
      sim_.step(16);
    }
    return false;
  }

  // Waits until the frame with this tag has completed
  void finish(uint32_t tag, uint64_t cycle_limit) {
    uint32_t seen = 0;
    while (outstanding_.count(tag) && finish_next(cycle_limit, &seen)) {
    }
  }

  // A CONFIG frame completes at its start
  static uint64_t frame_cycle_limit(const FrameJob& job) {
    if (job.expected_status == kConfig) return 20000;
    return 400000 + 60 * static_cast<uint64_t>(std::max<int64_t>(job.expected.samples, 0));
  }

  void run_one(const FrameJob& job) {
    if (failed()) return;
    push(job);
    if (!failed()) finish(job.tag, frame_cycle_limit(job));
    if (failed() || !outstanding_.empty()) return;

    // the entry's events, including any raised while the service was reading
    sim_.step(8);
    service_pending();
    const uint32_t events = service_.take_events(kChannel);
    sim_.check((events & FJ_INT_STATUS_DONE_MASK) != 0, "%s: DONE not seen in INT_STATUS", job.label.c_str());
    if (job.expected_status != kOk)
      sim_.check((events >> job.expected_status & 1u) != 0, "%s: INT_STATUS 0x%02x lacks the bit of status %u",
                 job.label.c_str(), events, job.expected_status);
    check_threshold(job.label);
  }

  // Frames queued back to back; the throughput counts only these
  void run_stream(const std::vector<FrameJob>& jobs) {
    const uint64_t start = sim_.cycle();
    uint64_t samples = 0;
    uint64_t limit = 0;
    uint32_t tag = 0;
    for (const FrameJob& job : jobs) {
      limit += frame_cycle_limit(job);
      while (outstanding_.size() >= kQueueDepth - 1 && finish_next(limit, &tag)) {
      }
      if (failed()) return;
      push(job);
      samples += static_cast<uint64_t>(job.expected.samples);
    }
    while (!outstanding_.empty() && finish_next(limit, &tag)) {
    }
    if (!failed()) {
      stream_samples_ += samples;
      stream_cycles_ += last_completion_cycle_ - start;
    }
  }

  // Compares one completion with its frame; a good frame is checked byte for byte
  void check(const FrameJob& job, const fj::ServicedEntry& entry) {
    const std::string& label = job.label;
    const uint8_t status = static_cast<uint8_t>(entry.status);
    last_completion_cycle_ = entry.cycle;
    if (status == kOk || status == kRing) adapt_threshold(job);
    if (status != job.expected_status) {
      fail("%s (%s): status %u, expected %u", label.c_str(), job.frame.c_str(), status, job.expected_status);
      return;
    }
    sim_.check(entry.offset == write_pointer_, "%s: offset %u, expected the write pointer %u", label.c_str(),
               entry.offset, write_pointer_);
    sim_.check(!entry.clip, "%s: CLIP set on a lossless frame", label.c_str());
    sim_.check(!entry.coder_overflow, "%s: CODER_OVERFLOW set", label.c_str());
    if (status != kOk) {
      sim_.check(entry.length == 0, "%s: length %u with status %u", label.c_str(), entry.length, status);
      ++drops_;
      std::printf("frame %s: status %u at %u, cycle %" PRIu64 "\n", label.c_str(), status, entry.offset, entry.cycle);
      std::fflush(stdout);
      return;
    }

    const std::vector<uint8_t>& expected = job.expected.codestream;
    const std::vector<uint8_t>& seen = entry.codestream;
    sim_.check(entry.length == expected.size(), "%s: length %u, model %zu", label.c_str(), entry.length,
               expected.size());
    sim_.check(entry.length <= job.config.budget(), "%s: length %u over the budget %u", label.c_str(), entry.length,
               job.config.budget());
    size_t mismatch = 0;
    while (mismatch < seen.size() && mismatch < expected.size() && seen[mismatch] == expected[mismatch]) ++mismatch;
    if (mismatch != seen.size() || seen.size() != expected.size()) {
      fail("%s (%s): codestream differs from the model at byte %zu of %zu (seen 0x%02x, expected 0x%02x), in %s",
           label.c_str(), job.frame.c_str(), mismatch, expected.size(), mismatch < seen.size() ? seen[mismatch] : 0,
           mismatch < expected.size() ? expected[mismatch] : 0, where(job.expected, mismatch).c_str());
    }

    check_invariants(job, seen);

    std::vector<model::Plane> decoded;
    std::string error;
    if (!model::ffmpeg_decode(seen, model::config_geometry(job.config), scratch_, &decoded, &error)) {
      fail("%s: ffmpeg: %s", label.c_str(), error.c_str());
    } else {
      bool same = decoded.size() == job.planes.size();
      for (size_t c = 0; same && c < decoded.size(); ++c) same = decoded[c].samples == job.planes[c].samples;
      sim_.check(same || !job.lossless, "%s: ffmpeg output differs from the input planes", label.c_str());
      if (same) ++round_trips_;
    }

    write_pointer_ = round16(uint64_t{entry.offset} + entry.length) % ring_size_;
    ++good_frames_;
    std::printf("frame %s: %u bytes at %u, cycle %" PRIu64 "\n", label.c_str(), entry.length, entry.offset,
                entry.cycle);
    std::fflush(stdout);
  }

  // The channel threshold moves by (L(C) - L(B + B / 32)) / 2 for every frame that ends OK or RING
  void adapt_threshold(const FrameJob& job) {
    int64_t coded = job.expected.fixed_bytes;
    for (const model::EncodedTile& tile : job.expected.tiles)
      for (const model::EncodedBlock& block : tile.blocks)
        for (const fj_model::CodedPass& pass : block.coded.passes) coded += pass.length;
    const uint64_t budget = job.config.budget();
    const int step = (model::log2_domain(static_cast<uint64_t>(std::max<int64_t>(coded, 1))) -
                      model::log2_domain(std::max<uint64_t>(budget + budget / 32, 1))) >>
                     1;
    threshold_ = std::min(32767, std::max(-32768, threshold_ + step));
  }

  // With nothing in flight, CH_THRESHOLD holds every update
  void check_threshold(const std::string& label) {
    const int16_t seen = static_cast<int16_t>(read(channel_register(FJ_CH_THRESHOLD)) & 0xffff);
    sim_.check(seen == threshold_, "%s: CH_THRESHOLD %d, expected %d", label.c_str(), seen, threshold_);
  }
  void forget_threshold() { threshold_ = 0; }

  // Where a byte offset falls in the model's codestream: a marker segment or a packet
  static std::string where(const model::EncodedFrame& frame, size_t offset) {
    char text[160];
    if (offset < static_cast<size_t>(frame.main_header_bytes)) {
      const std::vector<uint8_t>& bytes = frame.codestream;
      size_t at = 0;
      unsigned marker = 0xff4f;
      while (at < static_cast<size_t>(frame.main_header_bytes)) {
        marker = static_cast<unsigned>(bytes[at] << 8 | bytes[at + 1]);
        const size_t end = marker == 0xff4f ? at + 2 : at + 2 + (bytes[at + 2] << 8 | bytes[at + 3]);
        if (offset < end) break;
        at = end;
      }
      std::snprintf(text, sizeof(text), "the main header, %s at byte %zu", marker_name(marker), at);
      return text;
    }
    for (const model::EncodedTile& tile : frame.tiles) {
      const size_t start = tile.packet_offset - model::kSotBytes - model::kSodBytes;
      if (offset < tile.packet_offset) {
        std::snprintf(text, sizeof(text), "tile %lld, %s", static_cast<long long>(tile.index),
                      offset < start + model::kSotBytes ? "SOT" : "SOD");
        return text;
      }
      if (offset < tile.packet_offset + tile.packet_bytes) {
        const size_t inside = offset - tile.packet_offset;
        for (size_t p = 0; p < tile.packets.size(); ++p) {
          const model::PacketInfo& packet = tile.packets[p];
          if (inside < packet.offset + packet.header_bytes + packet.body_bytes) {
            std::snprintf(text, sizeof(text), "tile %lld packet %zu (layer %d precinct %lld), %s byte %zu",
                          static_cast<long long>(tile.index), p, packet.layer,
                          static_cast<long long>(packet.precinct),
                          inside < packet.offset + packet.header_bytes ? "header" : "body", inside - packet.offset);
            return text;
          }
        }
      }
    }
    return "EOC";
  }

  // Budget, the 0xFF rule inside coded data and every block in exactly one packet, from the bytes seen
  void check_invariants(const FrameJob& job, const std::vector<uint8_t>& stream) {
    const model::EncodedFrame& expected = job.expected;
    const std::string& label = job.label;
    sim_.check(stream.size() <= job.config.budget(), "%s: %zu bytes over the budget %u", label.c_str(), stream.size(),
               job.config.budget());
    size_t at = static_cast<size_t>(expected.main_header_bytes);
    for (const model::EncodedTile& tile : expected.tiles) {
      if (at + 14 > stream.size() || stream[at] != 0xff || stream[at + 1] != 0x90) {
        fail("%s: no SOT for tile %lld", label.c_str(), static_cast<long long>(tile.index));
        return;
      }
      const uint32_t psot = static_cast<uint32_t>(stream[at + 6]) << 24 | stream[at + 7] << 16 | stream[at + 8] << 8 |
                            stream[at + 9];
      if (psot < 14 || at + psot > stream.size()) {
        fail("%s: Psot %u of tile %lld runs past the codestream", label.c_str(), psot,
             static_cast<long long>(tile.index));
        return;
      }
      std::vector<model::ParsedBlock> parsed;
      std::string error;
      if (!model::decode_tile_packets(tile.layout, stream.data() + at + 14, psot - 14, expected.params.layers,
                                      expected.params.order, &parsed, &error)) {
        fail("%s: tile %lld packets: %s", label.c_str(), static_cast<long long>(tile.index), error.c_str());
        return;
      }
      for (size_t b = 0; b < parsed.size(); ++b) {
        const size_t packets = parsed[b].packets.size();
        const bool coded = tile.blocks[b].kept > 0;
        sim_.check(packets == (coded ? 1u : 0u), "%s: tile %lld block %zu lands in %zu packets", label.c_str(),
                   static_cast<long long>(tile.index), b, packets);
        std::vector<uint8_t> data;
        for (const std::vector<uint8_t>& pass : parsed[b].passes) {
          sim_.check(pass.empty() || pass.back() != 0xff, "%s: tile %lld block %zu: a pass ends in 0xFF",
                     label.c_str(), static_cast<long long>(tile.index), b);
          data.insert(data.end(), pass.begin(), pass.end());
        }
        for (size_t i = 0; i + 1 < data.size(); ++i)
          sim_.check(!(data[i] == 0xff && data[i + 1] > 0x8f), "%s: tile %lld block %zu: 0xFF followed by 0x%02x",
                     label.c_str(), static_cast<long long>(tile.index), b, data[i + 1]);
      }
      blocks_checked_ += parsed.size();
      at += psot;
    }
    sim_.check(at + 2 == stream.size() && stream[at] == 0xff && stream[at + 1] == 0xd9, "%s: EOC not at the end",
               label.c_str());
  }

  uint32_t write_pointer() const { return write_pointer_; }
  uint32_t ring_size() const { return ring_size_; }
  void forget_outstanding() { outstanding_.clear(); }

  void report() const {
    std::printf("frames: %u good, %u dropped, %u ffmpeg round trips, %" PRIu64 " blocks parsed\n", good_frames_,
                drops_, round_trips_, blocks_checked_);
    if (stream_cycles_ > 0)
      std::printf("throughput: %" PRIu64 " input samples in %" PRIu64 " cycles, %.3f samples per cycle\n",
                  stream_samples_, stream_cycles_,
                  static_cast<double>(stream_samples_) / static_cast<double>(stream_cycles_));
  }

 private:
  fj::Sim<Top>& sim_;
  fj::AxiMem& memory_;
  fj::AxilDriver& axil_;
  std::string folder_;
  std::string scratch_;
  fj::IrqService service_;
  std::map<std::string, model::Frame> frames_;
  std::map<uint32_t, FrameJob> outstanding_;
  uint32_t plane_cursor_ = kPlaneBase;
  uint32_t next_tag_ = 0x100;
  uint32_t ring_size_ = kDefaultRing;
  uint32_t write_pointer_ = 0;
  int threshold_ = 0;
  bool stop_ = false;
  uint64_t last_completion_cycle_ = 0;
  uint64_t stream_samples_ = 0;
  uint64_t stream_cycles_ = 0;
  unsigned good_frames_ = 0;
  unsigned drops_ = 0;
  unsigned round_trips_ = 0;
  uint64_t blocks_checked_ = 0;
};

// Register values for a lossless frame: one component, or three with RCT
model::EncoderConfig lossless_config(const model::Frame& frame, unsigned levels, bool block32, int64_t tile_width = 0,
                                     int64_t tile_height = 0, int64_t x_offset = 0, int64_t y_offset = 0,
                                     int64_t tile_x_offset = 0, int64_t tile_y_offset = 0, bool luma_only = false) {
  model::EncoderConfig config;
  const bool three = frame.planes.size() == 3 && !luma_only;
  const bool chroma422 = three && frame.geometry.components[1].xr == 2;
  const unsigned format = three ? (chroma422 ? 2 : 1) : 0;
  config.set_format(format, static_cast<unsigned>(frame.planes[0].bits), format == 1 ? 1 : 0, levels, block32);
  // an image offset shortens the frame, so the planes of the test frame still cover it
  config.set_frame(static_cast<unsigned>(frame.geometry.xsiz), static_cast<unsigned>(frame.geometry.ysiz));
  config.set_image_offset(static_cast<unsigned>(x_offset), static_cast<unsigned>(y_offset));
  config.set_tile(static_cast<unsigned>(tile_width ? tile_width : frame.geometry.xsiz + x_offset),
                  static_cast<unsigned>(tile_height ? tile_height : frame.geometry.ysiz + y_offset));
  config.set_tile_offset(static_cast<unsigned>(tile_x_offset), static_cast<unsigned>(tile_y_offset));
  config.set_budget(kLosslessBudget);
  return config;
}

// The frame of the short case, and a reset while it is in flight
struct Context {
  fj::Sim<Top>& sim;
  fj::AxiMem& memory;
  fj::AxilDriver& axil;
  AddressWatch& watch;
  Bench& bench;
};

void short_case(Context& t) {
  Bench& bench = t.bench;
  fj::Sim<Top>& sim = t.sim;
  const model::Frame& frame = bench.frame("checker_96x64_gray8");

  // a configuration the block refuses at frame start completes at once with CONFIG
  model::EncoderConfig refused = lossless_config(frame, 5, false);
  refused.set_format(0, static_cast<unsigned>(frame.planes[0].bits), 0, 6, false);
  FrameJob config_job = bench.prepare("checker_96x64_gray8", refused, "LEVELS 6, refused");
  sim.check(config_job.expected.status == model::FrameStatus::kConfig, "model: LEVELS 6 should give CONFIG");
  bench.run_one(config_job);

  bench.run_one(bench.prepare("checker_96x64_gray8", lossless_config(frame, 5, false), "short frame"));
  if (bench.failed()) return;

  // reset while a frame is in flight, then an access in the first cycle after it
  FrameJob busy = bench.prepare("checker_96x64_gray8", lossless_config(frame, 5, true), "interrupted by reset");
  bench.push(busy);
  sim.step(500 + sim.rng().below(6000));
  sim.assert_reset();
  sim.step(4 + sim.rng().below(12));
  sim.release_reset();
  bench.forget_outstanding();

  // the next step is the first cycle with rst_n high
  const uint64_t first_cycle = sim.cycle();
  const fj::AxilDriver::Handle write_probe =
      t.axil.post_write(channel_register(FJ_INT_ENABLE), 0x5a, 0xf, first_cycle, true);
  const fj::AxilDriver::Handle read_probe = t.axil.post_read(FJ_ID, first_cycle, true);
  t.watch.arm(first_cycle);
  sim.run_until([&] { return t.axil.done(write_probe) && t.axil.done(read_probe); });
  sim.check(t.watch.write_accepted != 0 && t.watch.write_accepted <= first_cycle + 1,
            "first-cycle write after reset accepted in cycle %" PRIu64 ", presented in %" PRIu64,
            t.watch.write_accepted, first_cycle);
  sim.check(t.watch.read_accepted != 0 && t.watch.read_accepted <= first_cycle + 1,
            "first-cycle read after reset accepted in cycle %" PRIu64 ", presented in %" PRIu64,
            t.watch.read_accepted, first_cycle);
  const fj::AxilAccess& written = t.axil.access(write_probe);
  const fj::AxilAccess& read = t.axil.access(read_probe);
  sim.check(written.issue_cycle == first_cycle && read.issue_cycle == first_cycle,
            "first-cycle accesses presented in cycles %" PRIu64 " and %" PRIu64 ", not %" PRIu64, written.issue_cycle,
            read.issue_cycle, first_cycle);
  sim.check(written.done && !written.aborted && written.resp == fj::kAxiOkay, "first-cycle write: response %u",
            written.resp);
  sim.check(read.done && !read.aborted && read.data == FJ_ID_RESET, "first-cycle read after reset: 0x%08x", read.data);

  // performed on the reset state
  sim.check(bench.read(channel_register(FJ_INT_ENABLE)) == 0x5a, "INT_ENABLE after the first-cycle write");
  sim.check(bench.read(channel_register(FJ_CH_STATUS)) == 0, "CH_STATUS after reset");
  sim.check(bench.read(channel_register(FJ_OUT_RING_WRPTR)) == 0, "write pointer after reset");
  sim.check(bench.read(channel_register(FJ_COMPL_STATUS)) == 0, "completion queue after reset");
  sim.check(bench.read(channel_register(FJ_CH_CTRL)) == 0, "CH_CTRL after reset");
  bench.service().forget_all();
  bench.forget_threshold();
  bench.set_ring(kDefaultRing);
  bench.run_one(bench.prepare("checker_96x64_gray8", lossless_config(frame, 5, true), "after reset"));
}

// Every frame kind and size of the test set, shared out over seeds 1 to 6 by samples, queued back
// to back. Frame i gets levels (i + seed) mod 6 and alternating block sizes; 4:2:2 frames are coded
// as their luma plane.
void frame_matrix(Context& t, const std::string& peak_folder) {
  constexpr uint64_t kSeeds = 6;
  Bench& bench = t.bench;
  fj::Sim<Top>& sim = t.sim;
  const uint64_t share = (sim.seed() + kSeeds - 1) % kSeeds;

  // largest first, each to the seed with the fewest samples so far
  const std::vector<std::string> names = model::list_test_frames("dv/tests/cases/frames");
  std::vector<std::pair<int64_t, size_t>> sizes;
  for (size_t i = 0; i < names.size(); ++i) {
    const model::Frame& frame = bench.frame(names[i]);
    const bool chroma422 = frame.planes.size() == 3 && frame.geometry.components[1].xr == 2;
    int64_t samples = 0;
    for (size_t c = 0; c < (chroma422 ? 1 : frame.planes.size()); ++c)
      samples += frame.planes[c].width * frame.planes[c].height;
    sizes.emplace_back(samples, i);
  }
  std::stable_sort(sizes.begin(), sizes.end(), [](const auto& a, const auto& b) { return a.first > b.first; });
  std::vector<int64_t> load(kSeeds, 0);
  std::vector<size_t> mine;
  for (const auto& [samples, i] : sizes) {
    const size_t target = static_cast<size_t>(std::min_element(load.begin(), load.end()) - load.begin());
    load[target] += samples;
    if (target == share) mine.push_back(i);
  }
  std::sort(mine.begin(), mine.end());

  std::vector<FrameJob> jobs;
  for (size_t i : mine) {
    const model::Frame& frame = bench.frame(names[i]);
    const bool chroma422 = frame.planes.size() == 3 && frame.geometry.components[1].xr == 2;
    const unsigned levels = static_cast<unsigned>((i + sim.seed()) % 6);
    const bool block32 = (i / 2 + sim.seed()) % 2 != 0;
    jobs.push_back(bench.prepare(names[i], lossless_config(frame, levels, block32, 0, 0, 0, 0, 0, 0, chroma422),
                                 names[i] + (chroma422 ? " luma" : "") + " L" + std::to_string(levels) +
                                     (block32 ? " 32x32" : " 64x64")));
  }

  // one extra case per seed: multi-tile frames with odd origins (partial tiles and blocks), and
  // all-zero blocks beside blocks at the most planes the path reaches
  if (share == 0) {
    const model::Frame& life = bench.frame("life_131x77_gray8");
    jobs.push_back(bench.prepare("life_131x77_gray8", lossless_config(life, 3, true, 53, 41, 7, 5, 3, 2),
                                 "multi-tile odd origins life_131x77_gray8"));
  } else if (share == 1) {
    const model::Frame& zone = bench.frame("zoneplate_97x65_rgb8");
    jobs.push_back(bench.prepare("zoneplate_97x65_rgb8", lossless_config(zone, 4, false, 45, 37, 9, 3, 5, 1),
                                 "multi-tile odd origins zoneplate_97x65_rgb8"));
  } else if (share == 4) {
    const model::Frame& flat = bench.frame("max_131x77_rgb10");
    jobs.push_back(bench.prepare("max_131x77_rgb10", lossless_config(flat, 2, false, 70, 45, 13, 9, 0, 1),
                                 "multi-tile odd origins max_131x77_rgb10"));
  } else if (share == 5) {
    const model::Frame& checker = bench.frame("checker_97x65_rgb12");
    jobs.push_back(bench.prepare("checker_97x65_rgb12", lossless_config(checker, 5, true, 33, 29, 3, 7, 1, 2),
                                 "multi-tile odd origins checker_97x65_rgb12"));
  } else {
    const model::Frame& peak = bench.frame(peak_folder, "peak_97x65_rgb12");
    jobs.push_back(bench.prepare(peak, "peak_97x65_rgb12", lossless_config(peak, 5, share == 3),
                                 "zero blocks beside peak blocks"));
    bool beside = false;
    for (const model::EncodedTile& tile : jobs.back().expected.tiles) {
      int most = 0;
      int zero = 0;
      for (const model::EncodedBlock& block : tile.blocks) {
        most = std::max(most, block.planes);
        zero += block.planes == 0;
      }
      beside = beside || (most >= 15 && zero > 0);
    }
    sim.check(beside, "peak frame: the model has no 15-plane block beside an all-zero block");
  }

  int64_t samples = 0;
  for (const FrameJob& job : jobs) samples += job.expected.samples;
  std::printf("frame matrix share %" PRIu64 ": %zu frames, %" PRId64 " samples\n", share, jobs.size(), samples);
  bench.run_stream(jobs);
}

// Budget, ring, AXI-error and back-to-back cases on small frames
void corner_cases(Context& t) {
  Bench& bench = t.bench;
  fj::Sim<Top>& sim = t.sim;
  const model::Frame& checker = bench.frame("checker_96x64_gray8");
  const model::Frame& noise = bench.frame("noise_96x64_gray8");
  const model::Frame& rgb = bench.frame("testsrc2_96x64_rgb8");
  const model::EncoderConfig small = lossless_config(checker, 5, false);

  // back to back with a 12-bit noise frame among them
  {
    std::vector<FrameJob> jobs;
    const model::Frame& noise12 = bench.frame("noise_128x96_rgb12");
    jobs.push_back(bench.prepare("noise_128x96_rgb12", lossless_config(noise12, 5, false), "b2b 12-bit noise"));
    jobs.push_back(bench.prepare("checker_96x64_gray8", small, "b2b checker"));
    jobs.push_back(bench.prepare("testsrc2_96x64_rgb8", lossless_config(rgb, 2, true), "b2b testsrc2"));
    jobs.push_back(bench.prepare("noise_96x64_gray8", lossless_config(noise, 0, true), "b2b noise L0"));
    bench.run_stream(jobs);
  }

  // a budget below the headers, then a frame that must be correct
  if (!bench.failed()) {
    model::EncoderConfig config = lossless_config(rgb, 5, false);
    config.set_budget(100);
    FrameJob job = bench.prepare("testsrc2_96x64_rgb8", config, "budget below the headers");
    sim.check(job.expected.status == model::FrameStatus::kBudget, "model: budget 100 should give BUDGET");
    job.expected_status = kBudget;
    const uint32_t before = bench.read(channel_register(FJ_OUT_RING_WRPTR));
    bench.run_one(job);
    sim.check(bench.read(channel_register(FJ_OUT_RING_WRPTR)) == before, "BUDGET frame moved the write pointer");
    bench.run_one(bench.prepare("checker_96x64_gray8", small, "after BUDGET"));
  }

  // a ring that fills mid-tile: four tiles, the ring room ends inside the third
  if (!bench.failed()) {
    const model::Frame& tiles = bench.frame("mandelbrot_96x64_rgb10");
    FrameJob job = bench.prepare("mandelbrot_96x64_rgb10", lossless_config(tiles, 2, true, 48, 32, 0, 0, 0, 0),
                                 "ring fills mid-tile");
    const model::EncodedTile& third = job.expected.tiles.at(2);
    const uint32_t room = round16(third.packet_offset + third.packet_bytes / 2);
    const uint32_t ring = room + 16;
    sim.check(round16(job.expected.codestream.size()) >= ring, "ring case: the frame would fit");
    bench.set_ring(ring);
    job.expected_status = kRing;
    bench.run_one(job);
    sim.check(bench.read(channel_register(FJ_OUT_RING_WRPTR)) == 0, "RING drop moved the write pointer");
    bench.run_one(bench.prepare("checker_96x64_gray8", small, "after the mid-tile drop"));
    sim.check(bench.read(channel_register(FJ_OUT_RING_WRPTR)) == bench.write_pointer(),
              "write pointer after the frame that followed the drop");
  }

  // a held-full ring: with the read pointer left at 0, B would end exactly on it, so it is dropped
  if (!bench.failed()) {
    FrameJob first = bench.prepare("checker_96x64_gray8", small, "held ring A");
    FrameJob second = bench.prepare("noise_96x64_gray8", lossless_config(noise, 2, false), "held ring B, no room");
    const uint32_t size_a = round16(first.expected.codestream.size());
    const uint32_t size_b = round16(second.expected.codestream.size());
    bench.set_ring(size_a + size_b);
    bench.service().hold(kChannel, true);
    bench.run_one(first);
    second.expected_status = kRing;
    bench.run_one(second);
    sim.check(bench.read(channel_register(FJ_OUT_RING_WRPTR)) == size_a, "held ring: drop moved the write pointer");
    sim.check(bench.read(channel_register(FJ_OUT_RING_RDPTR)) == 0, "held ring: read pointer moved");

    // released, B fits up to the ring end and A wraps to the start
    bench.service().hold(kChannel, false);
    bench.run_one(bench.prepare("noise_96x64_gray8", lossless_config(noise, 2, false), "B after the release"));
    bench.run_one(bench.prepare("checker_96x64_gray8", small, "A wrapped"));
    sim.check(bench.read(channel_register(FJ_OUT_RING_WRPTR)) == size_a, "write pointer after the wrap");
    bench.set_ring(kDefaultRing);
  }

  // injected AXI errors on a pixel read, then on a codestream write, each followed by a good frame
  if (!bench.failed()) {
    FrameJob bad = bench.prepare("testsrc2_96x64_rgb8", lossless_config(rgb, 5, false), "AXI error on pixels");
    t.memory.config().errors.push_back(
        fj::AxiErrorRange{bad.plane_address[1] + 64u * 20u, 256, fj::kAxiSlvErr, true, false});
    bad.expected_status = kAxi;
    bench.run_one(bad);
    t.memory.config().errors.clear();
    bench.run_one(bench.prepare("testsrc2_96x64_rgb8", lossless_config(rgb, 5, false), "after the pixel error"));

    FrameJob lost = bench.prepare("checker_96x64_gray8", small, "AXI error on the codestream");
    t.memory.config().errors.push_back(fj::AxiErrorRange{kOutBase, kDefaultRing, fj::kAxiDecErr, false, true});
    lost.expected_status = kAxi;
    bench.run_one(lost);
    t.memory.config().errors.clear();
    bench.run_one(bench.prepare("checker_96x64_gray8", small, "after the write error"));
  }

  // the reversible path needs GUARD 2 or more, so GUARD 1 is refused at frame start
  if (!bench.failed()) {
    model::EncoderConfig refused = small;
    refused.at(FJ_CFG_QUANT) = 1;
    FrameJob job = bench.prepare("checker_96x64_gray8", refused, "GUARD 1, refused");
    sim.check(job.expected.status == model::FrameStatus::kConfig, "model: GUARD 1 should give CONFIG");
    bench.run_one(job);
    bench.run_one(bench.prepare("checker_96x64_gray8", small, "after the CONFIG frame"));
  }
}

// Budgets between the fixed costs and the full size: the kept passes, the bytes and the budget
void trimmed_budgets(Context& t) {
  Bench& bench = t.bench;
  fj::Sim<Top>& sim = t.sim;
  const char* names[] = {"testsrc2_96x64_rgb8", "zoneplate_97x65_rgb8", "noise_96x64_gray8"};
  for (const char* name : names) {
    if (bench.failed()) return;
    const model::Frame& frame = bench.frame(name);
    model::EncoderConfig config = lossless_config(frame, 3, sim.seed() % 2 == 0);
    if (std::strcmp(name, "zoneplate_97x65_rgb8") == 0) config = lossless_config(frame, 3, false, 48, 33, 0, 0, 0, 0);
    const FrameJob full = bench.prepare(name, config, std::string(name) + " untrimmed");
    const int64_t floor_bytes =
        full.expected.fixed_bytes + (full.expected.rate.empty_units + model::kUnitsPerByte - 1) / model::kUnitsPerByte;
    const int64_t top = static_cast<int64_t>(full.expected.codestream.size());
    const int64_t budgets[] = {floor_bytes, floor_bytes + (top - floor_bytes) / 4,
                               floor_bytes + static_cast<int64_t>(sim.rng().below(static_cast<uint64_t>(top - floor_bytes)))};
    for (int64_t budget : budgets) {
      config.set_budget(static_cast<uint32_t>(budget));
      FrameJob job = bench.prepare(name, config, std::string(name) + " budget " + std::to_string(budget));
      job.lossless = !job.expected.rate.trimmed;
      bench.run_one(job);
    }
  }
}

}  // namespace

int main(int argc, char** argv) {
  fj::Sim<Top> sim("top_lossless", argc, argv, 40000000);
  Top& top = sim.top();
  std::string folder = "dv/tests/cases/frames";
  std::string peak_folder = "dv/tests/cases/peak";
  sim.plusarg("frames", folder);
  sim.plusarg("peak", peak_folder);
  uint64_t short_only = 0;
  sim.plusarg("short", short_only);

  fj::AxiMemConfig memory_config;
  memory_config.max_latency = 400;
  memory_config.reorder_ids = true;
  memory_config.interleave_reads = sim.seed() % 2 == 0;
  fj::AxiMem memory(FJ_AXI_PORTS(top), sim.checker(), sim.rng().fork(1), memory_config);
  fj::AxilDriver axil(FJ_AXIL_PORTS(top), sim.checker(), sim.rng().fork(2));
  AddressWatch watch(top);
  sim.add(axil);
  sim.add(memory);
  sim.add(watch);
  sim.reset(10);

  Bench bench(sim, memory, axil, folder);
  Context context{sim, memory, axil, watch, bench};
  sim.check(bench.read(FJ_ID) == FJ_ID_RESET, "ID register");
  bench.set_ring(kDefaultRing);

  const std::string test = sim.test();
  if (short_only != 0 || test == "top_short") {
    short_case(context);
  } else if (test == "top_lossless") {
    frame_matrix(context, peak_folder);
  } else if (test == "top_corners") {
    corner_cases(context);
  } else if (test == "top_trim") {
    trimmed_budgets(context);
  } else {
    sim.error("unknown test %s", test.c_str());
  }

  bench.report();
  return sim.finish();
}
