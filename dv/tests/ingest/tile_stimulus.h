// Frames, planes in memory and tile commands for the front-end tests
#pragma once

#include <algorithm>
#include <cinttypes>
#include <cstdint>
#include <memory>
#include <stdexcept>
#include <string>
#include <vector>

#include "axi_mem.h"
#include "fj_model_frame.h"
#include "fj_model_ingest.h"
#include "sim.h"
#include "verilated.h"

namespace fj::frontend {

namespace model = ::fj::model;

// Values of fj_pkg's enums
enum Format : unsigned { kFormatMono = 0, kFormatYuv444 = 1, kFormatYuv422 = 2 };
enum Mct : unsigned { kMctNone = 0, kMctRct = 1, kMctIct = 2 };
enum FilterCode : unsigned { kFilter53 = 0, kFilter97 = 1 };

constexpr unsigned kSampleW = 22;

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

template <std::size_t N>
std::vector<uint32_t> wide_words(const VlWide<N>& signal) {
  std::vector<uint32_t> words(N);
  for (std::size_t i = 0; i < N; ++i) words[i] = signal[i];
  return words;
}

inline int32_t sign_extend(uint64_t value, unsigned width) {
  const uint64_t sign = 1ull << (width - 1);
  value &= (sign << 1) - 1;
  return static_cast<int32_t>(static_cast<int64_t>(value ^ sign) - static_cast<int64_t>(sign));
}

// A frame placed on the reference grid, with planes cut from a test frame
struct FrameSetup {
  std::string source;
  int64_t xosiz = 0;
  int64_t yosiz = 0;
  int64_t width = 0;  // image area on the grid
  int64_t height = 0;
  int64_t xtsiz = 0;
  int64_t ytsiz = 0;
  int64_t xtosiz = 0;
  int64_t ytosiz = 0;
  Format format = kFormatMono;
  Mct mct = kMctNone;
  FilterCode filter = kFilter53;
  int levels = 5;
  int block_log2 = 6;
};

struct PlacedFrame {
  FrameSetup setup;
  model::Frame frame;
  int bits = 8;
  uint64_t plane_addr[3] = {0, 0, 0};
  uint64_t plane_stride[3] = {0, 0, 0};
  uint64_t stride_bit0[3] = {0, 0, 0};  // set in the tile command only, where the block ignores it

  model::CodingParams coding() const {
    model::CodingParams params;
    params.levels = setup.levels;
    params.block_log2 = setup.block_log2;
    return params;
  }
  model::ColourTransform transform() const {
    return setup.mct == kMctRct   ? model::ColourTransform::Reversible
           : setup.mct == kMctIct ? model::ColourTransform::Irreversible
                                  : model::ColourTransform::None;
  }
  model::Filter filter() const {
    return setup.filter == kFilter97 ? model::Filter::Irreversible97 : model::Filter::Reversible53;
  }
};

// Builds the frame's planes from the test frame, repeating it where the area is larger.
// Component count and subsampling come from the format, the depth from the source.
inline std::shared_ptr<PlacedFrame> place_frame(const std::string& folder, const FrameSetup& setup) {
  const model::Frame source = model::load_test_frame(folder, setup.source);
  auto placed = std::make_shared<PlacedFrame>();
  placed->setup = setup;
  model::Frame& frame = placed->frame;
  frame.name = setup.source;
  model::ImageGeometry& image = frame.geometry;
  image.xosiz = setup.xosiz;
  image.yosiz = setup.yosiz;
  image.xsiz = setup.xosiz + setup.width;
  image.ysiz = setup.yosiz + setup.height;
  image.xtsiz = setup.xtsiz;
  image.ytsiz = setup.ytsiz;
  image.xtosiz = setup.xtosiz;
  image.ytosiz = setup.ytosiz;
  const unsigned components = setup.format == kFormatMono ? 1 : 3;
  if (source.planes.size() < components) throw std::invalid_argument(setup.source + ": too few components");
  placed->bits = source.planes[0].bits;
  for (unsigned c = 0; c < components; ++c) {
    model::ComponentSpec spec;
    spec.xr = (setup.format == kFormatYuv422 && c > 0) ? 2 : 1;
    spec.bits = placed->bits;
    image.components.push_back(spec);
  }
  image.validate();

  for (unsigned c = 0; c < components; ++c) {
    const model::Plane& from = source.planes[c];
    const model::Rect area = image.component_area(static_cast<int>(c));
    model::Plane plane;
    plane.width = area.width();
    plane.height = area.height();
    plane.bits = from.bits;
    plane.samples.resize(static_cast<size_t>(plane.width * plane.height));
    for (int64_t y = 0; y < plane.height; ++y)
      for (int64_t x = 0; x < plane.width; ++x)
        plane.samples[static_cast<size_t>(y * plane.width + x)] =
            from.samples[static_cast<size_t>((y % from.height) * from.width + x % from.width)];
    frame.planes.push_back(std::move(plane));
  }
  return placed;
}

// Loads the planes at base + c * plane_spacing (plus a random even offset), with a random
// even stride pad filled with noise
inline void load_planes(PlacedFrame& placed, AxiMem& memory, Rng& rng, uint64_t base, uint64_t plane_spacing) {
  for (size_t c = 0; c < placed.frame.planes.size(); ++c) {
    const model::Plane& plane = placed.frame.planes[c];
    const uint64_t address = base + c * plane_spacing + 2 * rng.below(64);
    const uint64_t stride = 2 * plane.width + 2 * rng.below(40);
    if (stride > 0xffff) throw std::invalid_argument("plane stride beyond 16 bits");
    std::vector<uint8_t> bytes(static_cast<size_t>(stride * plane.height));
    for (uint8_t& byte : bytes) byte = static_cast<uint8_t>(rng.next());
    for (int64_t y = 0; y < plane.height; ++y)
      for (int64_t x = 0; x < plane.width; ++x) {
        const uint16_t value = plane.samples[static_cast<size_t>(y * plane.width + x)];
        bytes[static_cast<size_t>(y * stride + 2 * x)] = static_cast<uint8_t>(value);
        bytes[static_cast<size_t>(y * stride + 2 * x + 1)] = static_cast<uint8_t>(value >> 8);
      }
    memory.load(address, bytes);
    placed.plane_addr[c] = address;
    placed.plane_stride[c] = stride;
  }
}

// Byte address of sample (x, y) of component c, in component coordinates
inline uint64_t sample_address(const PlacedFrame& placed, int c, int64_t x, int64_t y) {
  const model::Rect area = placed.frame.geometry.component_area(c);
  return placed.plane_addr[c] + static_cast<uint64_t>(y - area.y0) * placed.plane_stride[c] +
         2 * static_cast<uint64_t>(x - area.x0);
}

struct ExpectedBeat {
  int64_t x;  // first sample, component coordinates
  int64_t y;
  int32_t sample[2];
  bool second_valid;
  unsigned component;
  bool line_first;
  bool line_last;
  bool tile_last;
};

// One tile command and what the front end must make of it
struct TileJob {
  std::shared_ptr<PlacedFrame> frame;
  model::TileGeometry geometry;
  unsigned channel = 0;
  unsigned context = 0;
  unsigned tile_index = 0;
  bool first_tile = false;
  bool last_tile = false;
  uint64_t coef_base = 0;
  uint64_t coded_base = 0;
  bool poisoned = false;  // its reads hit an error range
  std::vector<model::SampleArray> samples;
  std::vector<ExpectedBeat> beats;
  uint64_t sample_count = 0;

  // filled in by the test
  std::vector<uint32_t> command_bits;
  uint64_t valid_cycle = 0;  // first cycle its command was presented
  uint64_t accepted_cycle = 0;
  uint64_t tile_out_cycle = 0;
  bool tile_out_seen = false;
  uint64_t first_beat_cycle = 0;
  uint64_t last_beat_cycle = 0;
  size_t beats_seen = 0;
};

// Lines of components 0, 1, 2 for each row, two samples a beat
inline void expect_beats(TileJob& job) {
  job.samples = model::ingest_tile(job.frame->frame, job.geometry, job.frame->transform(), job.frame->filter());
  job.beats.clear();
  job.sample_count = 0;
  const auto& components = job.geometry.components;
  const int64_t y0 = components[0].area.y0;
  const int64_t y1 = components[0].area.y1;
  for (int64_t y = y0; y < y1; ++y) {
    for (size_t c = 0; c < components.size(); ++c) {
      const model::Rect& area = components[c].area;
      if (area.empty()) continue;
      if (area.y0 != y0 || area.y1 != y1) throw std::invalid_argument("components with different rows");
      for (int64_t x = area.x0; x < area.x1; x += 2) {
        ExpectedBeat beat{};
        beat.x = x;
        beat.y = y;
        beat.sample[0] = job.samples[c].at(x, y);
        beat.second_valid = x + 1 < area.x1;
        beat.sample[1] = beat.second_valid ? job.samples[c].at(x + 1, y) : 0;
        beat.component = static_cast<unsigned>(c);
        beat.line_first = x == area.x0;
        beat.line_last = x + 2 >= area.x1;
        beat.tile_last = false;
        job.beats.push_back(beat);
        job.sample_count += beat.second_valid ? 2 : 1;
      }
    }
  }
  if (!job.beats.empty()) job.beats.back().tile_last = true;
}

// Every tile of a frame, or the listed ones, in raster order
inline std::vector<std::shared_ptr<TileJob>> frame_tiles(const std::shared_ptr<PlacedFrame>& frame,
                                                         unsigned channel, unsigned context,
                                                         uint64_t coef_base, uint64_t coef_spacing) {
  std::vector<std::shared_ptr<TileJob>> jobs;
  const int64_t count = frame->frame.geometry.tile_count();
  for (int64_t t = 0; t < count; ++t) {
    auto job = std::make_shared<TileJob>();
    job->frame = frame;
    job->geometry = model::tile_geometry(frame->frame.geometry, frame->coding(), t);
    job->channel = channel;
    job->context = context;
    job->tile_index = static_cast<unsigned>(t);
    job->first_tile = t == 0;
    job->last_tile = t + 1 == count;
    job->coef_base = coef_base + static_cast<uint64_t>(t) * coef_spacing;
    job->coded_base = 0x80000000u + static_cast<uint64_t>(t) * 0x10000u;
    expect_beats(*job);
    jobs.push_back(job);
  }
  return jobs;
}

// Drives tile commands from a queue; valid may start in the first cycle after reset
template <class Top>
class TileDriver : public Agent {
 public:
  TileDriver(Top& top, Rng rng) : top_(top), rng_(rng) {}

  void push(const std::shared_ptr<TileJob>& job) { queue_.push_back(job); }
  bool empty() const { return queue_.empty(); }
  double gap = 0.0;  // chance of holding a command back for a cycle
  std::vector<std::shared_ptr<TileJob>> accepted;

  void drive(const Tick& tick) override {
    top_.tile_in_valid = 0;
    if (tick.in_reset || queue_.empty()) return;
    if (!holding_ && rng_.chance(gap)) return;
    TileJob& job = *queue_.front();
    if (!holding_) job.valid_cycle = tick.cycle;
    holding_ = true;
    const PlacedFrame& frame = *job.frame;
    const model::Rect& area = job.geometry.area;
    top_.tile_in_valid = 1;
    top_.tile_in_channel = job.channel;
    top_.tile_in_context = job.context;
    top_.tile_in_tile_index = job.tile_index;
    top_.tile_in_first_tile = job.first_tile;
    top_.tile_in_last_tile = job.last_tile;
    top_.tile_in_format = frame.setup.format;
    top_.tile_in_mct = frame.setup.mct;
    top_.tile_in_filter = frame.setup.filter;
    top_.tile_in_levels = static_cast<unsigned>(frame.setup.levels);
    top_.tile_in_block_32 = frame.setup.block_log2 == 5;
    top_.tile_in_depth = static_cast<unsigned>(frame.bits);
    top_.tile_in_x0 = static_cast<unsigned>(area.x0);
    top_.tile_in_y0 = static_cast<unsigned>(area.y0);
    top_.tile_in_x1 = static_cast<unsigned>(area.x1);
    top_.tile_in_y1 = static_cast<unsigned>(area.y1);
    top_.tile_in_image_x0 = static_cast<unsigned>(frame.setup.xosiz);
    top_.tile_in_image_y0 = static_cast<unsigned>(frame.setup.yosiz);
    top_.tile_in_plane_addr0 = static_cast<uint32_t>(frame.plane_addr[0]);
    top_.tile_in_plane_addr1 = static_cast<uint32_t>(frame.plane_addr[1]);
    top_.tile_in_plane_addr2 = static_cast<uint32_t>(frame.plane_addr[2]);
    top_.tile_in_plane_stride0 = static_cast<uint32_t>(frame.plane_stride[0] | frame.stride_bit0[0]);
    top_.tile_in_plane_stride1 = static_cast<uint32_t>(frame.plane_stride[1] | frame.stride_bit0[1]);
    top_.tile_in_plane_stride2 = static_cast<uint32_t>(frame.plane_stride[2] | frame.stride_bit0[2]);
    top_.tile_in_coef_base = static_cast<uint32_t>(job.coef_base);
    top_.tile_in_coded_base = static_cast<uint32_t>(job.coded_base);
  }

  void commit(const Tick& tick) override {
    if (tick.in_reset || !top_.tile_in_valid || !top_.tile_in_ready) return;
    std::shared_ptr<TileJob> job = queue_.front();
    queue_.erase(queue_.begin());
    job->command_bits = wide_words(top_.tile_in_bits);
    job->accepted_cycle = tick.cycle;
    accepted.push_back(job);
    holding_ = false;
  }

  void reset() override {
    queue_.clear();
    holding_ = false;
    top_.tile_in_valid = 0;
  }

 private:
  Top& top_;
  Rng rng_;
  std::vector<std::shared_ptr<TileJob>> queue_;
  bool holding_ = false;
};

}  // namespace fj::frontend
