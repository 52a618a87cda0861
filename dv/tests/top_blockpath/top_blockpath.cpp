// fj_top block path: coefficient areas, block records and coded passes in DRAM against the model
#include <algorithm>
#include <cinttypes>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "Vfj_top.h"
#include "axi_mem.h"
#include "axil_driver.h"
#include "fj_model_dwt.h"
#include "fj_model_frame.h"
#include "fj_model_ingest.h"
#include "fj_model_rdest.h"
#include "fj_model_spill.h"
#include "fj_model_t1.h"
#include "fj_regs.h"
#include "sim.h"
#include "verilated.h"

namespace {

using Top = Vfj_top;
namespace model = fj::model;

constexpr uint32_t kRegionBase = 0x10000000u;
constexpr uint32_t kRegionStride = 0x01000000u;
constexpr uint32_t kCoefOffset = 0x00400000u;
constexpr uint32_t kCodedOffset = 0x00800000u;
constexpr uint32_t kOutOffset = 0x00c00000u;
constexpr uint32_t kOutRingBytes = 0x10000u;
constexpr uint32_t kRecordBytes = 512;
constexpr uint8_t kCodedFill = 0x5a;
constexpr uint64_t kCaseCycleLimit = 6000000;
constexpr uint64_t kQuietCycles = 3000;
constexpr unsigned kClientCoefficients = 0;
constexpr unsigned kClientCoded = 1;
constexpr unsigned kClientCodestream = 2;

uint32_t channel_register(unsigned channel, uint32_t offset) { return FJ_CH_BASE(channel) + offset; }

uint32_t word_at(const std::vector<uint8_t>& bytes, size_t at) {
  return static_cast<uint32_t>(bytes[at]) | static_cast<uint32_t>(bytes[at + 1]) << 8 |
         static_cast<uint32_t>(bytes[at + 2]) << 16 | static_cast<uint32_t>(bytes[at + 3]) << 24;
}

// Every write beat the master hands over, tied to its burst
class WriteMonitor : public fj::Agent {
 public:
  struct Beat {
    unsigned id;
    uint64_t address;
    uint8_t data[16];
    uint16_t strobe;
  };

  WriteMonitor(Top& top, fj::Checker& checker) : top_(top), checker_(checker) {}

  void drive(const fj::Tick&) override {}

  void commit(const fj::Tick& tick) override {
    if (tick.in_reset) return;
    if (top_.m_axi_awvalid && top_.m_axi_awready)
      bursts_.push_back(Burst{top_.m_axi_awid, top_.m_axi_awaddr, static_cast<unsigned>(top_.m_axi_awlen) + 1u, 0});
    if (top_.m_axi_wvalid && top_.m_axi_wready) {
      if (bursts_.empty()) {
        checker_.error("write data beat before its burst's address");
        return;
      }
      Burst& burst = bursts_.front();
      Beat beat;
      beat.id = burst.id;
      beat.address = burst.address + 16u * burst.done;
      for (unsigned word = 0; word < 4; ++word)
        for (unsigned byte = 0; byte < 4; ++byte)
          beat.data[4 * word + byte] = static_cast<uint8_t>(top_.m_axi_wdata[word] >> (8 * byte));
      beat.strobe = top_.m_axi_wstrb;
      beats_.push_back(beat);
      ++burst.done;
      const bool last = burst.done == burst.beats;
      if (static_cast<bool>(top_.m_axi_wlast) != last)
        checker_.error("wlast %u on beat %u of a %u-beat burst at 0x%08" PRIx64, top_.m_axi_wlast, burst.done,
                       burst.beats, burst.address);
      if (last) bursts_.pop_front();
    }
  }

  void reset() override { bursts_.clear(); }

  void clear() {
    beats_.clear();
    bursts_.clear();
  }

  const std::vector<Beat>& beats() const { return beats_; }

 private:
  struct Burst {
    unsigned id;
    uint64_t address;
    unsigned beats;
    unsigned done;
  };

  Top& top_;
  fj::Checker& checker_;
  std::deque<Burst> bursts_;
  std::vector<Beat> beats_;
};

struct BlockExpect {
  model::CodeBlock geometry;
  int planes = 0;
  int zero_planes = 0;
  int passes = 0;
  model::RdestDecision decision;
  std::vector<fj_model::CodedPass> coded;
};

struct TileExpect {
  model::TileGeometry geometry;
  model::CoefficientArea area;
  int64_t coef_offset = 0;
  int64_t coef_need = 0;
  int64_t coded_offset = 0;
  int64_t coded_need = 0;
  std::vector<BlockExpect> blocks;
};

// One channel's frame with its settings, placement and expected results
struct FrameCase {
  std::string label;
  std::string frame_name;
  unsigned channel = 0;
  bool rct = false;
  unsigned levels = 5;
  bool block32 = false;
  int64_t width = 0;
  int64_t height = 0;
  int64_t x_offset = 0;
  int64_t y_offset = 0;
  int64_t tile_width = 0;  // 0: one tile
  int64_t tile_height = 0;
  int64_t tile_x_offset = 0;
  int64_t tile_y_offset = 0;
  uint32_t job_cap = 0;
  unsigned common_cap = 0;
  int64_t coef_extra = 0;   // bytes beyond the largest tile's need
  int64_t coded_delta = 0;  // bytes beyond (or below) the frame's need
  bool expect_config = false;

  // filled in by prepare()
  model::Frame frame;
  unsigned depth = 8;
  uint32_t region = 0;
  uint32_t coef_base = 0;
  uint32_t coef_size = 0;
  uint32_t coded_base = 0;
  uint32_t coded_size = 0;
  uint32_t out_base = 0;
  uint32_t plane_address[3] = {0, 0, 0};
  uint32_t stride[3] = {0, 0, 0};
  uint32_t tag = 0;
  std::vector<TileExpect> tiles;
  int64_t samples = 0;
  int64_t jobs = 0;
  uint64_t push_cycle = 0;
  uint64_t done_cycle = 0;
};

class Bench {
 public:
  Bench(fj::Sim<Top>& sim, fj::AxiMem& memory, fj::AxilDriver& axil, WriteMonitor& monitor, const std::string& folder)
      : sim_(sim), memory_(memory), axil_(axil), monitor_(monitor), folder_(folder) {}

  void write(uint32_t address, uint32_t data) {
    const fj::AxilResult result = axil_.write(sim_, address, data);
    if (!result.ok) {
      sim_.error("register write 0x%04x did not complete", address);
      return;
    }
    sim_.check(result.resp == fj::kAxiOkay, "register write 0x%04x: response %u", address, result.resp);
  }

  uint32_t read(uint32_t address) {
    const fj::AxilResult result = axil_.read(sim_, address);
    if (!result.ok) {
      sim_.error("register read 0x%04x did not complete", address);
      return 0;
    }
    sim_.check(result.resp == fj::kAxiOkay, "register read 0x%04x: response %u", address, result.resp);
    return result.data;
  }

  const model::Frame& source(const std::string& name) {
    auto found = sources_.find(name);
    if (found == sources_.end()) found = sources_.emplace(name, model::load_test_frame(folder_, name)).first;
    return found->second;
  }

  // Model results, ring sizes and placement, and the planes in DRAM
  void prepare(FrameCase& job, unsigned region_index) {
    const model::Frame& input = source(job.frame_name);
    const bool three = input.planes.size() == 3;
    job.depth = static_cast<unsigned>(input.planes[0].bits);
    if (job.width == 0) job.width = input.geometry.xsiz;
    if (job.height == 0) job.height = input.geometry.ysiz;

    model::ImageGeometry& image = job.frame.geometry;
    image.xosiz = job.x_offset;
    image.yosiz = job.y_offset;
    image.xsiz = job.x_offset + job.width;
    image.ysiz = job.y_offset + job.height;
    image.xtsiz = job.tile_width ? job.tile_width : image.xsiz;
    image.ytsiz = job.tile_height ? job.tile_height : image.ysiz;
    image.xtosiz = job.tile_x_offset;
    image.ytosiz = job.tile_y_offset;
    for (size_t c = 0; c < input.planes.size(); ++c) {
      model::ComponentSpec spec;
      spec.bits = static_cast<int>(job.depth);
      image.components.push_back(spec);
      model::Plane plane;
      plane.width = job.width;
      plane.height = job.height;
      plane.bits = input.planes[c].bits;
      for (int64_t y = 0; y < job.height; ++y)
        for (int64_t x = 0; x < job.width; ++x)
          plane.samples.push_back(input.planes[c].samples[static_cast<size_t>(y * input.planes[c].width + x)]);
      job.frame.planes.push_back(plane);
    }
    image.validate();
    job.frame.name = job.frame_name;
    job.samples = job.width * job.height * static_cast<int64_t>(job.frame.planes.size());

    uint32_t context[35] = {};
    context[FJ_FC_FORMAT] = format_word(job, three);
    context[FJ_FC_QUANT] = 2;
    context[FJ_FC_SCHED] = sched_word(job);
    const model::RdestFrame rdest = model::rdest_frame_from_context(context);

    model::CodingParams coding;
    coding.levels = static_cast<int>(job.levels);
    coding.block_log2 = job.block32 ? 5 : 6;
    const int64_t region = model::region_bytes(coding.block_log2);
    const int64_t per_block = kRecordBytes + 3 * (int64_t{1} << (2 * coding.block_log2));
    int64_t largest = 0;
    int64_t total = 0;
    for (int64_t t = 0; t < image.tile_count(); ++t) {
      TileExpect tile;
      tile.geometry = model::tile_geometry(image, coding, t);
      const std::vector<model::SampleArray> samples = model::ingest_tile(
          job.frame, tile.geometry, job.rct ? model::ColourTransform::Reversible : model::ColourTransform::None,
          model::Filter::Reversible53);
      std::vector<model::Decomposition> decompositions;
      for (const model::SampleArray& component : samples)
        decompositions.push_back(model::forward_53(component, coding.levels));
      tile.area = model::spill_tile(tile.geometry, decompositions);
      const int64_t blocks = static_cast<int64_t>(tile.geometry.blocks.size());
      tile.coef_need = blocks * region;
      tile.coded_need = blocks * per_block;
      largest = std::max(largest, tile.coef_need);
      total += tile.coded_need;

      for (const model::CodeBlock& geometry : tile.geometry.blocks) {
        BlockExpect block;
        block.geometry = geometry;
        const int width = static_cast<int>(geometry.area.width());
        const int height = static_cast<int>(geometry.area.height());
        const std::vector<int32_t> values = model::read_back_block(tile.area, tile.geometry, geometry);
        const fj_model::CodedBlock coded =
            fj_model::encode_block(values, width, height, static_cast<fj_model::Orientation>(geometry.band));
        block.planes = coded.planes;
        block.passes = fj_model::pass_count(coded.planes);
        block.coded = coded.passes;

        std::vector<uint32_t> magnitudes;
        for (int32_t value : values) magnitudes.push_back(static_cast<uint32_t>(value < 0 ? -value : value));
        model::RdestBlock rdest_block;
        rdest_block.resolution = static_cast<unsigned>(geometry.resolution);
        rdest_block.band = static_cast<unsigned>(geometry.band);
        rdest_block.width = static_cast<unsigned>(width);
        rdest_block.height = static_cast<unsigned>(height);
        rdest_block.num_planes = model::rdest_num_planes(magnitudes);
        rdest_block.stats = model::rdest_statistics(magnitudes);
        block.decision = model::rdest_decide(rdest, 0, rdest_block, 0);
        block.zero_planes = block.decision.zero_planes;
        sim_.check(static_cast<int>(rdest_block.num_planes) == block.planes,
                   "%s: model plane counts differ (rdest %u, t1 %d)", job.label.c_str(), rdest_block.num_planes,
                   block.planes);
        job.jobs += block.decision.job_count;
        tile.blocks.push_back(block);
      }
      job.tiles.push_back(std::move(tile));
    }

    // rings: every case in its own 16 MiB region, bases on or off a 4 KiB boundary
    job.region = kRegionBase + region_index * kRegionStride;
    const bool aligned = (region_index + sim_.seed()) % 2 == 0;
    job.coef_base = job.region + kCoefOffset + (aligned ? 0u : 16u * static_cast<uint32_t>(sim_.rng().range(1, 255)));
    job.coded_base =
        job.region + kCodedOffset + (aligned ? 16u * static_cast<uint32_t>(sim_.rng().range(1, 255)) : 0u);
    job.out_base = job.region + kOutOffset;
    job.coef_size = static_cast<uint32_t>(largest + job.coef_extra);
    job.coded_size = static_cast<uint32_t>(total + job.coded_delta);

    // tiles take space at the head of each ring, starting over at the base when they do not fit
    int64_t coef_head = 0;
    int64_t coded_head = 0;
    for (TileExpect& tile : job.tiles) {
      if (coef_head + tile.coef_need > job.coef_size) coef_head = 0;
      tile.coef_offset = coef_head;
      coef_head += tile.coef_need;
      if (coded_head + tile.coded_need > job.coded_size) coded_head = 0;
      tile.coded_offset = coded_head;
      coded_head += tile.coded_need;
    }
    memory_.fill(job.coded_base, job.coded_size, kCodedFill);

    // planes at even addresses with padded strides
    uint32_t cursor = job.region;
    for (size_t c = 0; c < job.frame.planes.size(); ++c) {
      const model::Plane& plane = job.frame.planes[c];
      const uint32_t stride = static_cast<uint32_t>(2 * plane.width + 2 * sim_.rng().below(24));
      const uint32_t address = cursor + 2 * static_cast<uint32_t>(sim_.rng().below(40));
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
      cursor = (address + static_cast<uint32_t>(bytes.size()) + 4096u) & ~15u;
    }
    job.tag = 0xb000u + region_index;
  }

  static uint32_t format_word(const FrameCase& job, bool three) {
    return (three ? 1u : 0u) << FJ_CFG_FORMAT_FORMAT_SHIFT | job.depth << FJ_CFG_FORMAT_DEPTH_SHIFT |
           (job.rct ? 1u : 0u) << FJ_CFG_FORMAT_MCT_SHIFT | job.levels << FJ_CFG_FORMAT_LEVELS_SHIFT |
           (job.block32 ? 1u : 0u) << FJ_CFG_FORMAT_BLOCK32_SHIFT;
  }

  static uint32_t sched_word(const FrameCase& job) {
    return 1u << FJ_CFG_SCHED_WEIGHT_SHIFT | job.common_cap << FJ_CFG_SCHED_COMMON_CAP_SHIFT |
           job.job_cap << FJ_CFG_SCHED_JOB_CAP_SHIFT;
  }

  // Shadow registers, rings, ENABLE and the staged descriptor (pushed separately)
  void program(const FrameCase& job) {
    const unsigned ch = job.channel;
    const model::ImageGeometry& image = job.frame.geometry;
    write(channel_register(ch, FJ_CFG_FORMAT), format_word(job, job.frame.planes.size() == 3));
    write(channel_register(ch, FJ_CFG_FRAME_SIZE),
          static_cast<uint32_t>(job.width) | static_cast<uint32_t>(job.height) << FJ_CFG_FRAME_SIZE_HEIGHT_SHIFT);
    write(channel_register(ch, FJ_CFG_TILE_SIZE),
          static_cast<uint32_t>(image.xtsiz) | static_cast<uint32_t>(image.ytsiz) << FJ_CFG_TILE_SIZE_HEIGHT_SHIFT);
    write(channel_register(ch, FJ_CFG_IMAGE_OFFSET),
          static_cast<uint32_t>(image.xosiz) | static_cast<uint32_t>(image.yosiz) << FJ_CFG_IMAGE_OFFSET_Y_SHIFT);
    write(channel_register(ch, FJ_CFG_TILE_OFFSET),
          static_cast<uint32_t>(image.xtosiz) | static_cast<uint32_t>(image.ytosiz) << FJ_CFG_TILE_OFFSET_Y_SHIFT);
    write(channel_register(ch, FJ_CFG_PRECINCT0), FJ_CFG_PRECINCT0_RESET);
    write(channel_register(ch, FJ_CFG_PRECINCT1), FJ_CFG_PRECINCT1_RESET);
    write(channel_register(ch, FJ_CFG_QUANT), 2);
    write(channel_register(ch, FJ_CFG_BUDGET), 0x00100000u);
    write(channel_register(ch, FJ_CFG_THRESHOLD), 0);
    write(channel_register(ch, FJ_CFG_LAYER_OFFSET), 0);
    write(channel_register(ch, FJ_CFG_SCHED), sched_word(job));
    write(channel_register(ch, FJ_OUT_RING_BASE), job.out_base);
    write(channel_register(ch, FJ_OUT_RING_SIZE), kOutRingBytes);
    write(channel_register(ch, FJ_COEF_RING_BASE), job.coef_base);
    write(channel_register(ch, FJ_COEF_RING_SIZE), job.coef_size);
    write(channel_register(ch, FJ_CODED_RING_BASE), job.coded_base);
    write(channel_register(ch, FJ_CODED_RING_SIZE), job.coded_size);
    write(channel_register(ch, FJ_INT_ENABLE), 0x7f);
    write(channel_register(ch, FJ_CH_CTRL), 1);
    write(channel_register(ch, FJ_DESC_PLANE0), job.plane_address[0]);
    write(channel_register(ch, FJ_DESC_PLANE1), job.plane_address[1]);
    write(channel_register(ch, FJ_DESC_PLANE2), job.plane_address[2]);
    write(channel_register(ch, FJ_DESC_STRIDE0), job.stride[0]);
    write(channel_register(ch, FJ_DESC_STRIDE1), job.stride[1]);
    write(channel_register(ch, FJ_DESC_STRIDE2), job.stride[2]);
    write(channel_register(ch, FJ_DESC_TAG), job.tag);
  }

  void push(FrameCase& job) {
    write(channel_register(job.channel, FJ_DESC_PUSH), 1);
    job.push_cycle = sim_.cycle();
  }

  uint32_t record_address(const FrameCase& job, const TileExpect& tile, size_t block) const {
    return job.coded_base + static_cast<uint32_t>(tile.coded_offset) + kRecordBytes * static_cast<uint32_t>(block);
  }

  bool record_coded(const FrameCase& job, const TileExpect& tile, size_t block) const {
    uint8_t top = 0;
    memory_.read(record_address(job, tile, block) + 3, &top, 1);
    return (top & 0x80) != 0;
  }

  // Runs until every record of every frame has its coded bit and the port is quiet
  bool wait_records(std::vector<FrameCase*>& jobs) {
    struct Pending {
      FrameCase* job;
      size_t tile;
      size_t block;
    };
    std::deque<Pending> pending;
    for (FrameCase* job : jobs)
      for (size_t t = 0; t < job->tiles.size(); ++t)
        for (size_t b = 0; b < job->tiles[t].blocks.size(); ++b) pending.push_back(Pending{job, t, b});
    std::map<FrameCase*, size_t> left;
    for (const Pending& item : pending) ++left[item.job];

    const uint64_t limit = sim_.cycle() + kCaseCycleLimit;
    const bool done = sim_.run_until([&] {
      while (!pending.empty()) {
        const Pending& item = pending.front();
        if (!record_coded(*item.job, item.job->tiles[item.tile], item.block)) break;
        if (--left[item.job] == 0) item.job->done_cycle = sim_.cycle();
        pending.pop_front();
      }
      return pending.empty() || sim_.cycle() >= limit;
    });
    if (!done || !pending.empty()) {
      const Pending& item = pending.front();
      sim_.error("%s: record of tile %zu block %zu not coded within %" PRIu64 " cycles (%zu records missing)",
                 item.job->label.c_str(), item.tile, item.block, kCaseCycleLimit, pending.size());
      return false;
    }

    // the write responses of every job, then a quiet spell in which only the output stage
    // writes, because the frames' codestreams follow their last records
    const auto block_path_beats = [&] {
      size_t count = 0;
      for (const WriteMonitor::Beat& beat : monitor_.beats())
        if (beat.id >> 4 != kClientCodestream) ++count;
      return count;
    };
    sim_.run_until([&] { return memory_.idle() || sim_.cycle() >= limit; });
    const size_t beats = block_path_beats();
    sim_.step(kQuietCycles);
    sim_.run_until([&] { return memory_.idle() || sim_.cycle() >= limit; });
    sim_.check(memory_.idle(), "memory traffic still outstanding after the records completed");
    sim_.check(block_path_beats() == beats, "%zu block-path write beats after every record was complete",
               block_path_beats() - beats);
    return true;
  }

  struct Summary {
    uint64_t total = 0;
    uint64_t blocks = 0;
    uint64_t header = 0;
    uint64_t tail = 0;
    uint64_t entries = 0;
    uint64_t data = 0;
    uint64_t data_details = 0;
    uint64_t shown = 0;
  };

  void check_frame(FrameCase& job) {
    const char* label = job.label.c_str();
    Summary summary;
    std::vector<std::pair<uint64_t, uint64_t>> data_ranges;  // job bytes, for the overlap check
    std::vector<std::pair<uint64_t, uint64_t>> allowed;      // bytes the coders may write

    for (size_t t = 0; t < job.tiles.size(); ++t) {
      const TileExpect& tile = job.tiles[t];
      const uint64_t tile_base = job.coded_base + static_cast<uint64_t>(tile.coded_offset);
      const uint64_t data_start = tile_base + kRecordBytes * tile.blocks.size();
      const uint64_t data_end = tile_base + static_cast<uint64_t>(tile.coded_need);
      allowed.emplace_back(tile_base, data_start);

      for (size_t b = 0; b < tile.blocks.size(); ++b) {
        const BlockExpect& block = tile.blocks[b];
        const uint32_t address = record_address(job, tile, b);
        const std::vector<uint8_t> record = memory_.read(address, kRecordBytes);
        const uint32_t header = word_at(record, 0);
        char where[96];
        std::snprintf(where, sizeof(where), "%s tile %zu block %zu (c%d r%d %s)", label, t, b, block.geometry.component,
                      block.geometry.resolution, model::band_name(block.geometry.band));
        const unsigned jobs = block.decision.job_count;

        bool ok = true;
        const uint64_t errors_before = sim_.checker().errors();
        ok &= check_field(where, "pass count", header & 0x3f, static_cast<uint32_t>(block.passes));
        ok &= check_field(where, "magnitude planes", header >> 6 & 0x1f, static_cast<uint32_t>(block.planes));
        ok &= check_field(where, "zero bit planes", header >> 11 & 0x1f, static_cast<uint32_t>(block.zero_planes) & 0x1f);
        ok &= check_field(where, "job count", header >> 16 & 0x1f, jobs);
        ok &= check_field(where, "overflow", header >> 30 & 1, 0);
        ok &= check_field(where, "coded", header >> 31 & 1, 1);
        sim_.check(block.zero_planes >= 0 && block.zero_planes < 32, "%s: model zero bit planes %d out of the field",
                   where, block.zero_planes);
        const uint32_t layers = word_at(record, 4);
        for (unsigned l = 0; l < 4; ++l)
          ok &= check_field(where, "layer passes", layers >> (8 * l) & 0x3f, static_cast<uint32_t>(block.passes));
        ok &= check_field(where, "block index", word_at(record, 8) & 0xffff, static_cast<uint32_t>(b));
        ok &= check_field(where, "tile index", word_at(record, 8) >> 16, static_cast<uint32_t>(t));
        ok &= check_field(where, "bytes 12 to 15", word_at(record, 12), 0);
        const bool header_bad = sim_.checker().errors() != errors_before;
        if (header_bad) ++summary.header;
        const uint64_t tail_before = sim_.checker().errors();
        // bytes 448 to 511 are reserved and not written, so they are not checked
        if (sim_.checker().errors() != tail_before) ++summary.tail;
        const uint64_t entries_before = sim_.checker().errors();

        for (int k = 0; k < block.passes && k < static_cast<int>(block.coded.size()); ++k) {
          const fj_model::CodedPass& pass = block.coded[static_cast<size_t>(k)];
          const uint32_t entry = word_at(record, 80 + 8 * static_cast<size_t>(k));
          const int32_t distortion = static_cast<int32_t>(word_at(record, 84 + 8 * static_cast<size_t>(k)));
          char what[64];
          std::snprintf(what, sizeof(what), "pass %d length", k);
          ok &= check_field(where, what, entry & 0xffff, static_cast<uint32_t>(pass.length));
          std::snprintf(what, sizeof(what), "pass %d kept", k);
          ok &= check_field(where, what, entry >> 16 & 1, 1);
          std::snprintf(what, sizeof(what), "pass %d plane", k);
          ok &= check_field(where, what, entry >> 17 & 0x1f, static_cast<uint32_t>(pass.plane));
          std::snprintf(what, sizeof(what), "pass %d type", k);
          ok &= check_field(where, what, entry >> 22 & 3, static_cast<uint32_t>(pass.type));
          std::snprintf(what, sizeof(what), "pass %d S", k);
          ok &= check_field(where, what, static_cast<uint32_t>(distortion), static_cast<uint32_t>(pass.distortion));
        }

        if (sim_.checker().errors() != entries_before) ++summary.entries;
        const uint64_t data_before = sim_.checker().errors();

        // each job's passes, contiguous at its address
        size_t next_pass = 0;
        for (unsigned j = 0; j < jobs && j < 16; ++j) {
          const unsigned planes = block.decision.job_planes[j];
          const size_t count = planes == 0 ? 0 : (j == 0 ? 3 * planes - 2 : 3 * planes);
          std::vector<uint8_t> expected;
          for (size_t k = next_pass; k < next_pass + count && k < block.coded.size(); ++k)
            expected.insert(expected.end(), block.coded[k].bytes.begin(), block.coded[k].bytes.end());
          const uint64_t job_address = word_at(record, 16 + 4 * j);
          const uint64_t job_end = job_address + expected.size();
          // a job with no bytes has no data, so its address is not checked
          const bool inside = expected.empty() ||
                              (job_address % 16 == 0 && job_address >= data_start && job_end <= data_end);
          if (!inside && summary.data_details++ < 3)
            std::printf("  %s: job %u of %u at 0x%08" PRIx64 ", %zu bytes, data area 0x%08" PRIx64 " to 0x%08" PRIx64 "\n",
                        where, j, jobs, job_address, expected.size(), data_start, data_end);
          ok &= sim_.check(inside,
                           "%s: job %u at 0x%08" PRIx64 " (%zu bytes) outside the tile's data area 0x%08" PRIx64
                           " to 0x%08" PRIx64 " or not 16-byte aligned",
                           where, j, job_address, expected.size(), data_start, data_end);
          if (inside && !expected.empty()) {
            data_ranges.emplace_back(job_address, job_end);
            allowed.emplace_back(job_address, (job_end + 15) & ~uint64_t{15});
            const std::vector<uint8_t> seen = memory_.read(job_address, expected.size());
            size_t first = 0;
            while (first < seen.size() && seen[first] == expected[first]) ++first;
            if (first != seen.size() && summary.data_details++ < 3)
              std::printf("  %s: job %u of %u at 0x%08" PRIx64 ", %zu bytes, first difference at byte %zu\n", where, j,
                          jobs, job_address, expected.size(), first);
            ok &= sim_.check(first == seen.size(),
                             "%s: job %u coded bytes differ at byte %zu of %zu (seen 0x%02x, expected 0x%02x)", where,
                             j, first, seen.size(), first < seen.size() ? seen[first] : 0,
                             first < expected.size() ? expected[first] : 0);
            // passes as seen in DRAM, split by the record's lengths
            size_t at = 0;
            for (size_t k = next_pass; k < next_pass + count && k < 46; ++k) {
              const size_t length = word_at(record, 80 + 8 * k) & 0xffff;
              for (size_t i = at; i + 1 < at + length && i + 1 < seen.size(); ++i)
                ok &= sim_.check(!(seen[i] == 0xff && seen[i + 1] > 0x8f),
                                 "%s: pass %zu has 0xFF followed by 0x%02x", where, k, seen[i + 1]);
              if (length && at + length <= seen.size())
                ok &= sim_.check(seen[at + length - 1] != 0xff, "%s: pass %zu ends in 0xFF", where, k);
              at += length;
            }
          }
          next_pass += count;
        }
        if (sim_.checker().errors() != data_before) ++summary.data;
        if (!ok) {
          ++bad_blocks_;
          ++summary.blocks;
          if (header_bad && summary.shown++ < 6)
            std::printf("  %s: seen passes %u planes %u zero planes %u jobs %u, expected %d %d %d %u\n", where,
                        header & 0x3f, header >> 6 & 0x1f, header >> 11 & 0x1f, header >> 16 & 0x1f, block.passes,
                        block.planes, block.zero_planes, jobs);
        }
        ++summary.total;
      }
    }

    // no two jobs share a byte
    std::sort(data_ranges.begin(), data_ranges.end());
    for (size_t i = 1; i < data_ranges.size(); ++i)
      sim_.check(data_ranges[i].first >= data_ranges[i - 1].second,
                 "%s: jobs at 0x%08" PRIx64 " and 0x%08" PRIx64 " overlap", label, data_ranges[i - 1].first,
                 data_ranges[i].first);
    std::printf("  %s: %" PRIu64 " of %" PRIu64 " blocks wrong (header or indices %" PRIu64 ", bytes 448 to 511 %" PRIu64
                ", pass entries %" PRIu64 ", job addresses or coded bytes %" PRIu64 ")\n",
                label, summary.blocks, summary.total, summary.header, summary.tail, summary.entries, summary.data);
    check_writes(job, allowed);
    check_coefficients(job);
  }

  // Coded-ring writes land only in record slots and job data; no other client writes
  void check_writes(const FrameCase& job, std::vector<std::pair<uint64_t, uint64_t>> allowed) {
    std::sort(allowed.begin(), allowed.end());
    uint64_t stray = 0;
    uint64_t first_stray = 0;
    for (const WriteMonitor::Beat& beat : monitor_.beats()) {
      if (beat.id >> 4 != kClientCoded) continue;
      if (beat.address < job.coded_base || beat.address >= job.coded_base + job.coded_size) continue;
      for (unsigned byte = 0; byte < 16; ++byte) {
        if (!(beat.strobe >> byte & 1)) continue;
        const uint64_t address = beat.address + byte;
        auto next = std::upper_bound(allowed.begin(), allowed.end(), std::make_pair(address, UINT64_MAX));
        const bool inside = next != allowed.begin() && address < std::prev(next)->second;
        if (!inside && stray++ == 0) first_stray = address;
      }
    }
    sim_.check(stray == 0, "%s: %" PRIu64 " coded-ring bytes written outside every record and job, first at 0x%08" PRIx64,
               job.label.c_str(), stray, first_stray);
  }

  // Each tile's coefficient area: the k-th write of a byte belongs to the k-th tile that covers it
  void check_coefficients(const FrameCase& job) {
    std::map<uint64_t, std::vector<const WriteMonitor::Beat*>> lines;
    for (const WriteMonitor::Beat& beat : monitor_.beats())
      if (beat.id >> 4 == kClientCoefficients && beat.address >= job.coef_base &&
          beat.address < job.coef_base + job.coef_size)
        lines[beat.address].push_back(&beat);

    const uint64_t size = job.coef_size;
    std::vector<uint16_t> defined(size, 0);
    std::vector<uint16_t> covered(size, 0);
    for (const TileExpect& tile : job.tiles) {
      for (size_t i = 0; i < tile.area.bytes.size(); ++i) {
        covered[static_cast<size_t>(tile.coef_offset) + i]++;
        if (tile.area.written[i]) defined[static_cast<size_t>(tile.coef_offset) + i]++;
      }
    }

    std::vector<uint16_t> defined_before(size, 0);
    std::vector<uint16_t> covered_before(size, 0);
    uint64_t mismatches = 0;
    uint64_t count_errors = 0;
    for (size_t t = 0; t < job.tiles.size(); ++t) {
      const TileExpect& tile = job.tiles[t];
      for (size_t i = 0; i < tile.area.bytes.size(); ++i) {
        const size_t offset = static_cast<size_t>(tile.coef_offset) + i;
        const uint64_t address = job.coef_base + offset;
        const uint64_t line = address & ~uint64_t{15};
        const unsigned lane = static_cast<unsigned>(address & 15);
        std::vector<uint8_t> history;
        auto found = lines.find(line);
        if (found != lines.end())
          for (const WriteMonitor::Beat* beat : found->second)
            if (beat->strobe >> lane & 1) history.push_back(beat->data[lane]);

        if (tile.area.written[i]) {
          size_t index;
          if (history.size() == defined[offset]) {
            index = defined_before[offset];
          } else if (history.size() == covered[offset]) {
            index = covered_before[offset];
          } else {
            if (count_errors++ < 4)
              std::printf("  ""%s: coefficient byte 0x%08" PRIx64 " (tile %zu, byte %zu of its area) written %zu times, "
                         "expected %u\n",
                         job.label.c_str(), address, t, i, history.size(), defined[offset]);
            ++defined_before[offset];
            ++covered_before[offset];
            continue;
          }
          if (history[index] != tile.area.bytes[i] && mismatches++ < 4) {
            const size_t region = static_cast<size_t>(model::region_bytes(tile.geometry.coding.block_log2));
            std::printf("  %s: coefficient area of tile %zu, block %zu, byte %zu: seen 0x%02x, expected 0x%02x\n",
                        job.label.c_str(), t, i / region, i % region, history[index], tile.area.bytes[i]);
          }
          ++defined_before[offset];
        }
        ++covered_before[offset];
      }
    }
    sim_.check(mismatches == 0 && count_errors == 0, "%s: %" PRIu64 " coefficient bytes differ, %" PRIu64
               " written a wrong number of times", job.label.c_str(), mismatches, count_errors);
    std::printf("  %s: coefficient area, %" PRIu64 " bytes differ, %" PRIu64 " written a wrong number of times\n",
                job.label.c_str(), mismatches, count_errors);
  }

  bool check_field(const char* where, const char* what, uint32_t seen, uint32_t expected) {
    return sim_.check(seen == expected, "%s: %s seen %u (0x%x), expected %u (0x%x)", where, what, seen, seen, expected,
                      expected);
  }

  // Client IDs and ring windows of every write of a case
  void check_write_targets(const std::vector<FrameCase*>& jobs) {
    uint64_t stray = 0;
    for (const WriteMonitor::Beat& beat : monitor_.beats()) {
      bool inside = false;
      for (const FrameCase* job : jobs) {
        const unsigned client = beat.id >> 4;
        if (client == kClientCoefficients)
          inside |= beat.address >= job->coef_base && beat.address + 16 <= job->coef_base + job->coef_size;
        if (client == kClientCoded)
          inside |= beat.address >= job->coded_base && beat.address + 16 <= job->coded_base + job->coded_size;
        if (client == kClientCodestream)
          inside |= beat.address >= job->out_base && beat.address + 16 <= job->out_base + kOutRingBytes;
      }
      if (!inside && stray++ < 4)
        sim_.error("write beat id 0x%02x at 0x%08" PRIx64 " outside its client's ring", beat.id, beat.address);
    }
  }

  uint64_t bad_blocks() const { return bad_blocks_; }

 private:
  fj::Sim<Top>& sim_;
  fj::AxiMem& memory_;
  fj::AxilDriver& axil_;
  WriteMonitor& monitor_;
  std::string folder_;
  std::map<std::string, model::Frame> sources_;
  uint64_t bad_blocks_ = 0;
};

FrameCase make_case(const char* label, const char* frame, unsigned levels, bool block32, bool rct) {
  FrameCase job;
  job.label = label;
  job.frame_name = frame;
  job.levels = levels;
  job.block32 = block32;
  job.rct = rct;
  return job;
}

}  // namespace

int main(int argc, char** argv) {
  fj::Sim<Top> sim("top_blockpath", argc, argv, 40000000);
  Top& top = sim.top();
  std::string folder = "dv/tests/cases/frames";
  sim.plusarg("frames", folder);
  uint64_t only = 0;
  const bool one_case = sim.plusarg("case", only);

  fj::AxiMemConfig memory_config;
  memory_config.max_latency = 400;
  memory_config.reorder_ids = true;
  memory_config.interleave_reads = sim.seed() % 2 == 0;
  fj::AxiMem memory(FJ_AXI_PORTS(top), sim.checker(), sim.rng().fork(1), memory_config);
  fj::AxilDriver axil(FJ_AXIL_PORTS(top), sim.checker(), sim.rng().fork(2));
  WriteMonitor monitor(top, sim.checker());
  sim.add(axil);
  sim.add(memory);
  sim.add(monitor);
  Bench bench(sim, memory, axil, monitor, folder);
  fj::Rng draw = sim.rng().fork(3);

  // job caps just above a block's coefficient count, so a block is cut into several jobs
  auto small_cap = [&](bool block32) {
    return static_cast<uint32_t>((block32 ? 1024 : 4096) + draw.range(64, 1200));
  };

  std::vector<std::vector<FrameCase>> cases;
  {
    FrameCase job = make_case("mono 8-bit 96x64", "noise_96x64_gray8", 5, false, false);
    cases.push_back({job});
  }
  {
    FrameCase job = make_case("RCT 8-bit 96x64, 32x32 blocks, small job cap", "testsrc2_96x64_rgb8", 3, true, true);
    job.job_cap = small_cap(true);
    job.common_cap = static_cast<unsigned>(draw.range(0, 8));
    job.coef_extra = 16 * static_cast<int64_t>(draw.range(0, 64));
    cases.push_back({job});
  }
  {
    FrameCase job = make_case("RCT 10-bit 96x64, zero levels", "mandelbrot_96x64_rgb10", 0, false, true);
    job.job_cap = small_cap(false);
    cases.push_back({job});
  }
  {
    FrameCase job = make_case("mono 12-bit 96x64, all samples at the maximum", "max_96x64_gray12", 2, true, false);
    job.job_cap = small_cap(true);
    cases.push_back({job});
  }
  {
    FrameCase job = make_case("RCT 12-bit 97x65, 32x32 blocks", "smptebars_97x65_rgb12", 4, true, true);
    job.common_cap = 8;
    cases.push_back({job});
  }
  {
    FrameCase job = make_case("multi-tile mono 8-bit, odd origins, 32x32 blocks", "life_131x77_gray8", 3, true, false);
    job.x_offset = 7;
    job.y_offset = 5;
    job.tile_width = 53;
    job.tile_height = 41;
    job.tile_x_offset = 3;
    job.tile_y_offset = 2;
    job.job_cap = small_cap(true);
    job.width = 124;
    job.height = 72;
    cases.push_back({job});
  }
  {
    FrameCase job = make_case("multi-tile RCT 12-bit, odd origins", "flatdev_128x96_rgb12", 2, false, true);
    job.x_offset = 13;
    job.y_offset = 9;
    job.tile_width = 70;
    job.tile_height = 45;
    job.tile_x_offset = 0;
    job.tile_y_offset = 1;
    job.coef_extra = 16 * static_cast<int64_t>(draw.range(0, 400));
    cases.push_back({job});
  }
  {
    FrameCase first = make_case("channel 0 with channel 3, mono 8-bit", "checker_96x64_gray8", 1, false, false);
    FrameCase second = make_case("channel 3 with channel 0, RCT 8-bit 97x65", "zoneplate_97x65_rgb8", 5, true, true);
    second.channel = 3;
    second.job_cap = small_cap(true);
    cases.push_back({first, second});
  }
  {
    FrameCase job = make_case("coded ring 16 bytes short", "noise_96x64_gray8", 5, false, false);
    job.coded_delta = -16;
    job.expect_config = true;
    cases.push_back({job});
  }

  uint64_t total_samples = 0;
  uint64_t total_cycles = 0;
  for (size_t index = 0; index < cases.size() && sim.running(); ++index) {
    if (one_case && index != only) continue;
    std::vector<FrameCase>& group = cases[index];
    sim.reset(10);
    monitor.clear();
    std::vector<FrameCase*> jobs;
    for (size_t k = 0; k < group.size(); ++k) {
      bench.prepare(group[k], static_cast<unsigned>(2 * index + k));
      jobs.push_back(&group[k]);
    }
    for (FrameCase* job : jobs) bench.program(*job);
    const uint64_t start = sim.cycle();
    for (FrameCase* job : jobs) bench.push(*job);

    if (group[0].expect_config) {
      FrameCase& job = group[0];
      const unsigned ch = job.channel;
      const uint64_t limit = sim.cycle() + kCaseCycleLimit;
      sim.run_until([&] { return (top.irq >> ch & 1u) != 0 || sim.cycle() >= limit; });
      const uint32_t status = bench.read(channel_register(ch, FJ_COMPL_STATUS));
      sim.check(status >> 31 & 1u, "%s: no completion entry", job.label.c_str());
      sim.check((status & 7u) == 1, "%s: completion status %u, expected 1 (CONFIG)", job.label.c_str(), status & 7u);
      sim.check(bench.read(channel_register(ch, FJ_COMPL_TAG)) == job.tag, "%s: completion tag", job.label.c_str());
      sim.check(bench.read(channel_register(ch, FJ_COMPL_LENGTH)) == 0, "%s: completion length", job.label.c_str());
      sim.check(bench.read(channel_register(ch, FJ_COMPL_OFFSET)) == 0, "%s: completion offset", job.label.c_str());
      const uint32_t events = bench.read(channel_register(ch, FJ_INT_STATUS));
      sim.check((events & 3u) == 3u, "%s: INT_STATUS 0x%02x, expected DONE and CONFIG", job.label.c_str(), events);
      sim.step(kQuietCycles);
      sim.check(monitor.beats().empty(), "%s: %zu write beats for a rejected frame", job.label.c_str(),
                monitor.beats().size());
      const uint32_t channel_status = bench.read(channel_register(ch, FJ_CH_STATUS));
      sim.check((channel_status & FJ_CH_STATUS_IN_FLIGHT_MASK) == 0, "%s: CH_STATUS 0x%08x, expected no frame in flight",
                job.label.c_str(), channel_status);
      std::printf("case %zu %s: completion status %u after %" PRIu64 " cycles\n", index, job.label.c_str(),
                  status & 7u, sim.cycle() - start);
      continue;
    }

    if (!bench.wait_records(jobs)) {
      std::printf("case %zu %s: did not complete\n", index, group[0].label.c_str());
      continue;
    }
    bench.check_write_targets(jobs);
    uint64_t case_samples = 0;
    uint64_t case_end = 0;
    for (FrameCase* job : jobs) {
      bench.check_frame(*job);
      const uint32_t channel_status = bench.read(channel_register(job->channel, FJ_CH_STATUS));
      // the back end may already have finished the frame
      sim.check((channel_status & FJ_CH_STATUS_DESC_COUNT_MASK) == 0 &&
                    (channel_status & FJ_CH_STATUS_IN_FLIGHT_MASK) >> FJ_CH_STATUS_IN_FLIGHT_SHIFT <= 1,
                "%s: CH_STATUS 0x%08x, expected no descriptor queued and at most one frame in flight",
                job->label.c_str(), channel_status);
      size_t blocks = 0;
      for (const TileExpect& tile : job->tiles) blocks += tile.blocks.size();
      const uint64_t cycles = job->done_cycle - job->push_cycle;
      std::printf("case %zu %s (%s, channel %u): %zu tiles, %zu blocks, %" PRId64 " jobs, job cap %u, "
                  "%" PRIu64 " cycles from push to the last record, %.3f input samples per cycle\n",
                  index, job->label.c_str(), job->frame_name.c_str(), job->channel, job->tiles.size(), blocks,
                  job->jobs, job->job_cap, cycles, cycles ? static_cast<double>(job->samples) / cycles : 0.0);
      case_samples += static_cast<uint64_t>(job->samples);
      case_end = std::max(case_end, job->done_cycle);
    }
    total_samples += case_samples;
    total_cycles += case_end - start;
  }

  std::printf("block path: %" PRIu64 " input samples in %" PRIu64 " cycles from push to last record, %.3f per cycle;"
              " %" PRIu64 " blocks with a wrong record or data\n",
              total_samples, total_cycles, total_cycles ? static_cast<double>(total_samples) / total_cycles : 0.0,
              bench.bad_blocks());
  return sim.finish();
}
