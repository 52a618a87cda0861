// fj_top on three rules: bit 0 of plane addresses and strides, OUT_RING_SIZE and CLIP
#include "top_rules.h"

#include <algorithm>
#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "fj_model_spill.h"

namespace fj::top {

namespace {

// Planes placed by hand, far above the bench's own plane cursor
constexpr uint32_t kHandPlanes = 0x1c000000u;
constexpr uint32_t kOddRingBase = 0x13005280u;
constexpr uint32_t kRefusedEvents = FJ_INT_STATUS_DONE_MASK | FJ_INT_STATUS_CONFIG_MASK;

// Steps of the first 9/7 tile, CFG_QSTEP0 to CFG_QSTEP7
constexpr uint32_t kFirstSteps[8] = {0x4b834115u, 0x645148ecu, 0x32153c69u, 0x66f85b82u,
                                     0x4e6c36b8u, 0x51f037c1u, 0x58505ef1u, 0x407e5527u};

struct Context {
  fj::Sim<Top>& sim;
  fj::AxiMem& memory;
  Bench& bench;
};

model::Frame noise_frame(fj::Rng& rng, const std::string& name, size_t components, int bits, int64_t width,
                         int64_t height) {
  model::Frame frame;
  frame.name = name;
  for (size_t c = 0; c < components; ++c) {
    model::Plane plane;
    plane.width = width;
    plane.height = height;
    plane.bits = bits;
    for (int64_t i = 0; i < width * height; ++i) plane.samples.push_back(static_cast<uint16_t>(rng.below(1u << bits)));
    frame.planes.push_back(plane);
  }
  return frame;
}

// Register values of a reversible frame of one tile; three components are coded with RCT
model::EncoderConfig reversible_config(const model::Frame& frame, unsigned levels) {
  model::EncoderConfig config;
  const bool three = frame.planes.size() == 3;
  config.set_format(three ? 1 : 0, static_cast<unsigned>(frame.planes[0].bits), three ? 1 : 0, levels, false);
  const model::Plane& plane = frame.planes[0];
  config.set_frame(static_cast<unsigned>(plane.width), static_cast<unsigned>(plane.height));
  config.set_tile(static_cast<unsigned>(plane.width), static_cast<unsigned>(plane.height));
  config.set_budget(kLosslessBudget);
  config.at(FJ_CFG_SCHED) = fj::lossy::kSchedDefault;
  return config;
}

// Scratch rings of exactly the size that Scratch rings gives for a frame, with the default output ring
Rings exact_rings(const model::EncoderConfig& config, unsigned channel) {
  const int block_log2 = config.block32() ? 5 : 6;
  int64_t largest = 0;
  int64_t total = 0;
  for (int64_t t = 0; t < model::config_geometry(config).tile_count(); ++t) {
    const int64_t blocks = model::tile_blocks(config, t).blocks;
    largest = std::max(largest, blocks);
    total += blocks;
  }
  Rings rings{out_base(channel), kDefaultRing};
  rings.coef_size = static_cast<uint32_t>(largest * model::region_bytes(block_log2));
  rings.coded_size = static_cast<uint32_t>(total * (512 + 3 * (int64_t{1} << (2 * block_log2))));
  return rings;
}

// A 9/7 frame on scratch rings of exactly its need. The model must accept it there and refuse it
// one beat below either ring, so that the sizes are the least that work.
FrameJob exact_job(Context& t, const model::Frame& frame, const model::EncoderConfig& config, const std::string& label,
                   unsigned channel) {
  const Rings rings = exact_rings(config, channel);
  model::EncoderConfig short_coef = config;
  short_coef.coef_ring_size = rings.coef_size - 16;
  short_coef.coded_ring_size = rings.coded_size;
  model::EncoderConfig short_coded = config;
  short_coded.coef_ring_size = rings.coef_size;
  short_coded.coded_ring_size = rings.coded_size - 16;
  t.sim.check(!model::check_config(short_coef).empty() && !model::check_config(short_coded).empty(),
              "%s: the model takes scratch rings below %u and %u bytes", label.c_str(), rings.coef_size,
              rings.coded_size);
  t.bench.set_rings(channel, rings);
  FrameJob job = t.bench.prepare(frame, frame.name, config, label, channel);
  job.decode = DecodeCheck::kReconstruction;
  std::string error;
  if (job.expected.status != model::FrameStatus::kOk ||
      !model::decode_codestream(job.expected.codestream, job.config, &job.reconstruction, &error))
    t.bench.fail("%s: model status %d, reconstruction: %s", label.c_str(), static_cast<int>(job.expected.status),
                 error.c_str());
  return job;
}

// One frame on each of several channels at once. Each frame is checked as run_one checks it: its
// entry against the model, DONE and CLIP in INT_STATUS both ways, and the channel's threshold.
void run_together(Context& t, const std::vector<FrameJob>& jobs) {
  Bench& bench = t.bench;
  if (bench.failed()) return;
  bench.service_pending();
  for (const FrameJob& job : jobs) {
    bench.service().take_events(job.channel);
    bench.push(job);
  }
  for (const FrameJob& job : jobs) bench.finish(job.channel, job.tag, Bench::frame_cycle_limit(job));
  if (bench.failed()) return;

  t.sim.step(8);
  bench.service_pending();
  for (const FrameJob& job : jobs) {
    const uint32_t events = bench.service().take_events(job.channel);
    const bool clip = job.expected.clip();
    t.sim.check((events & FJ_INT_STATUS_DONE_MASK) != 0, "%s: DONE not seen in INT_STATUS", job.label.c_str());
    t.sim.check(((events & FJ_INT_STATUS_CLIP_MASK) != 0) == clip,
                "%s: INT_STATUS 0x%02x, CLIP expected %d (the model clipped %" PRId64 " and saturated %" PRId64 ")",
                job.label.c_str(), events, clip, job.expected.clipped, job.expected.saturated);
    bench.check_threshold(job.channel, job.label);
  }
}

// A frame refused at its start with CONFIG: the entry, INT_STATUS and irq as Interrupts gives
// them, the write pointer left alone, and no AXI transfer from the push until well after the entry
void expect_refused(Context& t, const FrameJob& job, uint32_t ring_base) {
  Bench& bench = t.bench;
  fj::Sim<Top>& sim = t.sim;
  const char* label = job.label.c_str();
  const unsigned channel = job.channel;
  if (bench.failed()) return;
  sim.check(job.expected.status == model::FrameStatus::kConfig, "%s: the model accepts the frame", label);
  sim.run_until([&] { return t.memory.idle(); });
  const uint64_t read_before = t.memory.bytes_read();
  const uint64_t written_before = t.memory.bytes_written();

  bench.push(job);
  const uint64_t limit = sim.cycle() + Bench::frame_cycle_limit(job);
  sim.run_until([&] { return (sim.top().irq >> channel & 1u) != 0 || sim.cycle() >= limit; });
  if ((sim.top().irq >> channel & 1u) == 0) {
    bench.fail("%s: no interrupt within %" PRIu64 " cycles", label, Bench::frame_cycle_limit(job));
    return;
  }
  sim.step(200);

  const uint32_t events = bench.read(channel_register(channel, FJ_INT_STATUS));
  const uint32_t status = bench.read(channel_register(channel, FJ_COMPL_STATUS));
  const uint32_t tag = bench.read(channel_register(channel, FJ_COMPL_TAG));
  const uint32_t offset = bench.read(channel_register(channel, FJ_COMPL_OFFSET));
  const uint32_t length = bench.read(channel_register(channel, FJ_COMPL_LENGTH));
  const uint32_t pointer = bench.read(channel_register(channel, FJ_OUT_RING_WRPTR));
  const uint32_t expected_status = FJ_COMPL_STATUS_VALID_MASK | kConfig;
  const uint64_t read = t.memory.bytes_read() - read_before;
  const uint64_t written = t.memory.bytes_written() - written_before;
  const bool idle = t.memory.idle();
  const bool base_written = t.memory.written(ring_base);
  // one message for the whole outcome, so that every refused case shows within the print limit
  sim.check(status == expected_status && tag == job.tag && offset == 0 && length == 0 && events == kRefusedEvents &&
                pointer == 0 && read == 0 && written == 0 && idle && !base_written,
            "%s: COMPL_STATUS 0x%08x tag 0x%x offset %u length %u, INT_STATUS 0x%02x, write pointer %u, %" PRIu64
            " bytes read and %" PRIu64 " written%s%s; expected COMPL_STATUS 0x%08x tag 0x%x offset 0 length 0, "
            "INT_STATUS 0x%02x, write pointer 0, no transfer",
            label, status, tag, offset, length, events, pointer, read, written, idle ? "" : ", transfers outstanding",
            base_written ? ", ring base written" : "", expected_status, job.tag, kRefusedEvents);

  // popped and cleared, the queue is empty and irq falls
  bench.write(channel_register(channel, FJ_COMPL_POP), FJ_COMPL_POP_POP_MASK);
  bench.write(channel_register(channel, FJ_INT_STATUS), events);
  sim.check(bench.read(channel_register(channel, FJ_COMPL_STATUS)) == 0, "%s: a second entry", label);
  sim.step(2);
  sim.check((sim.top().irq >> channel & 1u) == 0, "%s: irq high after INT_STATUS was cleared", label);
  bench.forget_outstanding();
}

// OUT_RING_SIZE is a multiple of 16 of at least 32, and bits 3:0 are ignored, so 0, 16 and 31 are
// refused. Channel 4 has its output ring at the reset values. Each channel then codes its next
// frame, channel 2 into a ring one beat larger than the codestream.
void ring_case(Context& t, std::vector<FrameJob>* next) {
  Bench& bench = t.bench;
  const model::Frame frame = noise_frame(t.sim.rng(), "noise 16x8 gray8", 1, 8, 16, 8);
  const model::EncoderConfig config = reversible_config(frame, 2);

  struct Refused {
    unsigned channel;
    uint32_t base;
    uint32_t size;
    bool write_out;
    const char* label;
  };
  const Refused cases[] = {
      {0, kOddRingBase, 0, true, "ch0 ring of 0 bytes at 0x13005280"},
      {4, 0, 0, false, "ch4 ring at its reset values"},
      {2, out_base(2), 16, true, "ch2 ring of 16 bytes"},
      {2, out_base(2), 31, true, "ch2 ring of 31 bytes"},
  };
  for (const Refused& refused : cases) {
    Rings rings{refused.base, refused.size};
    rings.write_out = refused.write_out;
    bench.set_rings(refused.channel, rings);
    expect_refused(t, bench.prepare(frame, frame.name, config, refused.label, refused.channel), refused.base);
    bench.set_ring(kDefaultRing, refused.channel);
  }

  next->push_back(bench.prepare(frame, frame.name, config, "ch4 after CONFIG", 4));
  const uint32_t fits = round16(next->back().expected.codestream.size()) + 16;
  bench.set_ring(fits, 2);
  next->push_back(bench.prepare(frame, frame.name, config, "ch2 ring of " + std::to_string(fits) + " bytes", 2));
}

// Plane addresses and strides are even, and bit 0 of each is ignored: a plane stored at a stride of
// 32 and described with 33 gives the codestream of 32
void stride_case(Context& t, std::vector<FrameJob>* next) {
  Bench& bench = t.bench;
  fj::Rng& rng = t.sim.rng();

  const model::Frame gray = noise_frame(rng, "noise 12x6 gray8", 1, 8, 12, 6);
  FrameJob job = bench.prepare(gray, gray.name, reversible_config(gray, 1), "ch0 STRIDE0 33", 0);
  store_plane(t.memory, job.planes[0], kHandPlanes, 32);
  job.plane_address[0] = kHandPlanes;
  job.stride[0] = 33;
  next->push_back(job);

  // odd PLANE1, STRIDE1 and STRIDE2
  bench.set_ring(kDefaultRing, 1);
  const model::Frame rgb = noise_frame(rng, "noise 12x6 rgb8", 3, 8, 12, 6);
  job = bench.prepare(rgb, rgb.name, reversible_config(rgb, 1), "ch1 RCT PLANE1 odd, STRIDE1 33, STRIDE2 35", 1);
  const uint32_t stored[3] = {24, 32, 34};
  for (uint32_t c = 0; c < 3; ++c) {
    const uint32_t address = kHandPlanes + 0x1000u * (c + 1) + 2 * c;
    store_plane(t.memory, job.planes[c], address, stored[c]);
    job.plane_address[c] = c == 1 ? address + 1 : address;
    job.stride[c] = c == 0 ? stored[c] : stored[c] + 1;
  }
  next->push_back(job);
}

// CLIP is raised exactly when the model clips or saturates. After the 5/3 tiles of channels 0 to 4,
// channel 5 codes the first 9/7 tile since reset, and then channel 6 codes a 9/7 tile at an odd
// origin over two levels beside a tile on channel 3 whose steps make the quantizer clip.
void clip_case(Context& t) {
  fj::Rng& rng = t.sim.rng();

  // 9x6 RGB without a transform, at (3, 2) in a 15x7 tile from (3, 2)
  {
    const model::Frame frame = noise_frame(rng, "noise 9x6 rgb9", 3, 9, 9, 6);
    model::EncoderConfig config;
    config.set_format(1, 9, 0, 1, false);
    config.at(FJ_CFG_FORMAT) |= FJ_CFG_FORMAT_FILTER_MASK;
    config.set_frame(9, 6);
    config.set_image_offset(3, 2);
    config.set_tile(15, 7);
    config.set_tile_offset(3, 2);
    config.set_order(3, 2);
    for (uint32_t word = 0; word < 8; ++word) config.at(FJ_CFG_QSTEP0 + 4 * word) = kFirstSteps[word];
    config.at(FJ_CFG_QUANT) = 2;
    config.at(FJ_CFG_SCHED) = 1u << FJ_CFG_SCHED_WEIGHT_SHIFT | 1u << FJ_CFG_SCHED_JOB_CAP_SHIFT;
    config.set_budget(kLosslessBudget);
    run_together(t, {exact_job(t, frame, config, "ch5 first 9/7 tile", 5)});
  }

  std::vector<FrameJob> irreversible;
  {
    const model::Frame frame = noise_frame(rng, "noise 11x9 rgb10", 3, 10, 11, 9);
    fj::lossy::LossyCase lossy;
    lossy.kind = fj::lossy::Kind::kIct;
    lossy.levels = 2;
    lossy.width = 11;
    lossy.height = 9;
    model::EncoderConfig config = fj::lossy::lossy_config(frame, lossy);
    config.set_image_offset(5, 3);
    config.set_tile(16, 12);
    config.set_tile_offset(1, 1);
    config.set_budget(kLosslessBudget);
    irreversible.push_back(exact_job(t, frame, config, "ch6 9/7 ICT L2 at (5, 3)", 6));
  }
  {
    const model::Frame frame = noise_frame(rng, "noise 10x7 gray12", 1, 12, 10, 7);
    fj::lossy::LossyCase lossy;
    lossy.levels = 1;
    lossy.steps = fj::lossy::Steps::kIdentity;
    lossy.width = 10;
    lossy.height = 7;
    model::EncoderConfig config = fj::lossy::lossy_config(frame, lossy);
    // steps of an eighth of the identity's put the largest coefficients beyond 16 magnitude bits
    for (uint32_t word = 0; word < 8; ++word) config.at(FJ_CFG_QSTEP0 + 4 * word) += 0x18001800u;
    config.set_budget(kLosslessBudget);
    FrameJob job = exact_job(t, frame, config, "ch3 9/7 clipped", 3);
    t.sim.check(job.expected.clipped > 0, "%s: the model does not clip", job.label.c_str());
    irreversible.push_back(job);
  }
  run_together(t, irreversible);
}

// How a committed frame compares with the model, for the closing lines
std::string outcome(const Bench& bench, const FrameJob& job) {
  const std::vector<uint8_t>& expected = job.expected.codestream;
  for (const FrameResult& result : bench.results()) {
    if (result.label != job.label) continue;
    const std::vector<uint8_t>& seen = result.codestream;
    size_t same = 0;
    while (same < seen.size() && same < expected.size() && seen[same] == expected[same]) ++same;
    if (same == seen.size() && same == expected.size()) return "equal to the model";
    return "differs from the model at byte " + std::to_string(same);
  }
  return "not committed";
}

// Errors counted by each rule, printed at the end because the checker prints only the first few
struct Tally {
  fj::Sim<Top>& sim;
  uint64_t from = 0;
  std::vector<std::string> lines;

  void begin() { from = sim.checker().errors(); }
  void end(const char* rule) {
    const uint64_t errors = sim.checker().errors() - from;
    lines.push_back(std::string(rule) + ": " + (errors ? std::to_string(errors) + " errors" : "clean"));
  }
};

}  // namespace

void rule_cases(fj::Sim<Top>& sim, fj::AxiMem& memory, Bench& bench) {
  Context context{sim, memory, bench};
  Tally tally{sim};
  // a fixed latency, short enough to keep the frames within the CI budget
  memory.config().min_latency = 30;
  memory.config().max_latency = 30;

  tally.begin();
  std::vector<FrameJob> tiles;
  ring_case(context, &tiles);
  tally.end("OUT_RING_SIZE refused");

  // the 5/3 tiles of channels 0 to 4 at once: the odd strides and the next frames of the refusing
  // channels
  tally.begin();
  stride_case(context, &tiles);
  const model::Frame frame = noise_frame(sim.rng(), "noise 10x6 gray8", 1, 8, 10, 6);
  bench.set_ring(kDefaultRing, 3);
  tiles.push_back(bench.prepare(frame, frame.name, reversible_config(frame, 0), "ch3 5/3 L0", 3));
  run_together(context, tiles);
  tally.end("odd strides and the next frames");

  tally.begin();
  clip_case(context);
  tally.end("CLIP");

  for (const std::string& line : tally.lines) std::printf("rule %s\n", line.c_str());
  for (const FrameJob& job : tiles) std::printf("rule frame %s: %s\n", job.label.c_str(), outcome(bench, job).c_str());
}

}  // namespace fj::top
