// fj_top bench shared by the top-level tests
#include "top_bench.h"

#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdio>

#include <unistd.h>

#include "../../gen/ffdecode.h"
#include "fj_model_decode.h"

namespace fj::top {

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

namespace {

fj::AxiMemConfig memory_config(uint64_t seed) {
  fj::AxiMemConfig config;
  config.max_latency = 400;
  config.reorder_ids = true;
  config.interleave_reads = seed % 2 == 0;
  return config;
}

}  // namespace

Rig::Rig(fj::Sim<Top>& sim)
    : memory(FJ_AXI_PORTS(sim.top()), sim.checker(), sim.rng().fork(1), memory_config(sim.seed())),
      axil(FJ_AXIL_PORTS(sim.top()), sim.checker(), sim.rng().fork(2)),
      watch(sim.top()) {
  sim.add(axil);
  sim.add(memory);
  sim.add(watch);
}

void store_plane(fj::AxiMem& memory, const model::Plane& plane, uint32_t address, uint32_t stride) {
  std::vector<uint8_t> bytes(static_cast<size_t>(stride) * static_cast<size_t>(plane.height), 0);
  for (int64_t y = 0; y < plane.height; ++y) {
    for (int64_t x = 0; x < plane.width; ++x) {
      const uint16_t sample = plane.samples[static_cast<size_t>(y * plane.width + x)];
      bytes[static_cast<size_t>(y * stride + 2 * x)] = static_cast<uint8_t>(sample);
      bytes[static_cast<size_t>(y * stride + 2 * x + 1)] = static_cast<uint8_t>(sample >> 8);
    }
  }
  memory.load(address, bytes);
}

uint32_t load_plane(fj::AxiMem& memory, fj::Rng& rng, uint32_t cursor, const model::Plane& plane,
                    uint32_t* address, uint32_t* stride) {
  *stride = static_cast<uint32_t>(2 * plane.width + 2 * rng.below(24));
  *address = cursor + 2 * static_cast<uint32_t>(rng.below(40));
  store_plane(memory, plane, *address, *stride);
  return round16(*address + uint64_t{*stride} * static_cast<uint64_t>(plane.height) + 4096);
}

std::vector<size_t> share_by_size(const std::vector<int64_t>& sizes, size_t shares, size_t share) {
  std::vector<size_t> order(sizes.size());
  for (size_t i = 0; i < order.size(); ++i) order[i] = i;
  std::stable_sort(order.begin(), order.end(), [&](size_t a, size_t b) { return sizes[a] > sizes[b]; });
  std::vector<int64_t> load(shares, 0);
  std::vector<size_t> mine;
  for (size_t i : order) {
    const size_t target = static_cast<size_t>(std::min_element(load.begin(), load.end()) - load.begin());
    load[target] += sizes[i];
    if (target == share) mine.push_back(i);
  }
  std::sort(mine.begin(), mine.end());
  return mine;
}

model::EncoderConfig lossless_config(const model::Frame& frame, unsigned levels, bool block32, int64_t tile_width,
                                     int64_t tile_height, int64_t x_offset, int64_t y_offset, int64_t tile_x_offset,
                                     int64_t tile_y_offset, bool luma_only) {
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
  config.at(FJ_CFG_SCHED) = fj::lossy::kSchedDefault;
  return config;
}

Bench::Bench(fj::Sim<Top>& sim, fj::AxiMem& memory, fj::AxilDriver& axil, const std::string& folder)
    : sim_(sim),
      memory_(memory),
      axil_(axil),
      folder_(folder),
      service_(fj::RegisterAccess{[this](uint32_t address) { return read(address); },
                                  [this](uint32_t address, uint32_t data) { return write(address, data); }},
               [this](uint64_t address, uint8_t* data, size_t length) { memory_.read(address, data, length); }) {
  scratch_ = std::string("/tmp/") + sim.test() + "_" + std::to_string(getpid()) + "_" + std::to_string(sim.seed());
  service_.on_error([this](const std::string& text) { fail("irq service: %s", text.c_str()); });
}

Bench::~Bench() {
  for (const char* suffix : {".j2k", ".raw", ".log"}) std::remove((scratch_ + suffix).c_str());
}

void Bench::start() {
  sim_.check(read(FJ_ID) == FJ_ID_RESET, "ID register");
  set_ring(kDefaultRing);
}

uint8_t Bench::write(uint32_t address, uint32_t data, uint8_t expected_resp) {
  const fj::AxilResult result = axil_.write(sim_, address, data);
  if (!result.ok) {
    fail("register write 0x%04x did not complete", address);
    return fj::kAxiSlvErr;
  }
  sim_.check(result.resp == expected_resp, "register write 0x%04x: response %u, expected %u", address, result.resp,
             expected_resp);
  return result.resp;
}

uint32_t Bench::read(uint32_t address) {
  const fj::AxilResult result = axil_.read(sim_, address);
  if (!result.ok) {
    fail("register read 0x%04x did not complete", address);
    return 0;
  }
  sim_.check(result.resp == fj::kAxiOkay, "register read 0x%04x: response %u", address, result.resp);
  return result.data;
}

void Bench::fail(const char* format, ...) {
  va_list args;
  va_start(args, format);
  sim_.checker().verror(format, args);
  va_end(args);
  stop_ = true;
}

const model::Frame& Bench::frame(const std::string& folder, const std::string& name) {
  const std::string key = folder + "/" + name;
  auto found = frames_.find(key);
  if (found == frames_.end()) found = frames_.emplace(key, model::load_test_frame(folder, name)).first;
  return found->second;
}

void Bench::set_rings(unsigned channel, const Rings& rings) {
  Channel& state = channels_[channel];
  state.rings = rings;
  write(channel_register(channel, FJ_CH_CTRL), 0);
  sim_.run_until([&] {
    return (read(channel_register(channel, FJ_CH_STATUS)) & FJ_CH_STATUS_BUSY_MASK) == 0 || failed();
  });
  if (rings.write_out) {
    write(channel_register(channel, FJ_OUT_RING_BASE), rings.out_base);
    write(channel_register(channel, FJ_OUT_RING_SIZE), rings.out_size);
  }
  write(channel_register(channel, FJ_COEF_RING_BASE), coef_base(channel));
  write(channel_register(channel, FJ_COEF_RING_SIZE), rings.coef_size);
  write(channel_register(channel, FJ_CODED_RING_BASE), coded_base(channel));
  write(channel_register(channel, FJ_CODED_RING_SIZE), rings.coded_size);
  write(channel_register(channel, FJ_INT_ENABLE), 0x7f);
  write(channel_register(channel, FJ_CH_CTRL), 1);
  state.write_pointer = 0;
  service_.forget(channel);
}

FrameJob Bench::prepare(const model::Frame& source, const std::string& name, model::EncoderConfig config,
                        const std::string& label, unsigned channel) {
  FrameJob job;
  job.label = label;
  job.frame = name;
  job.channel = channel;
  job.planes = model::frame_planes(source, config);
  const Rings& rings = channels_[channel].rings;
  config.coef_ring_size = rings.coef_size;
  config.coded_ring_size = rings.coded_size;
  config.out_ring_size = rings.out_size;
  job.config = config;
  job.expected = model::encode_frame(job.planes, config);
  job.expected_status = static_cast<uint8_t>(job.expected.status);
  job.tag = next_tag_++;

  for (size_t c = 0; c < job.planes.size(); ++c)
    plane_cursor_ = load_plane(memory_, sim_.rng(), plane_cursor_, job.planes[c], &job.plane_address[c], &job.stride[c]);
  return job;
}

void Bench::push(const FrameJob& job, bool apply) {
  const unsigned channel = job.channel;
  const uint64_t limit = sim_.cycle() + 4000000;
  for (;;) {
    service_pending();
    const uint32_t status = read(channel_register(channel, FJ_CH_STATUS));
    const unsigned queued = (status & FJ_CH_STATUS_DESC_COUNT_MASK) >> FJ_CH_STATUS_DESC_COUNT_SHIFT;
    if ((!apply || (status & FJ_CH_STATUS_PENDING_MASK) == 0) && queued < kQueueDepth) break;
    if (failed() || sim_.cycle() > limit) {
      fail("%s: descriptor queue never took the frame (CH_STATUS 0x%08x)", job.label.c_str(), status);
      return;
    }
    sim_.step(64);
  }
  if (apply)
    for (unsigned word = 0; word < model::kConfigWords; ++word)
      write(channel_register(channel, FJ_CFG_FORMAT + 4 * word), job.config.words[word]);
  write(channel_register(channel, FJ_DESC_PLANE0), job.plane_address[0]);
  write(channel_register(channel, FJ_DESC_PLANE1), job.plane_address[1]);
  write(channel_register(channel, FJ_DESC_PLANE2), job.plane_address[2]);
  write(channel_register(channel, FJ_DESC_STRIDE0), job.stride[0]);
  write(channel_register(channel, FJ_DESC_STRIDE1), job.stride[1]);
  write(channel_register(channel, FJ_DESC_STRIDE2), job.stride[2]);
  write(channel_register(channel, FJ_DESC_TAG), job.tag);
  write(channel_register(channel, FJ_DESC_PUSH), apply ? 1 : 0);
  channels_[channel].outstanding[job.tag] = job;
}

FrameJob Bench::prepare_tracked(const std::string& name, model::EncoderConfig config, const std::string& label,
                                unsigned channel, fj::lossy::ThresholdTrack& track) {
  config.at(FJ_CFG_THRESHOLD) = track.next_word();
  FrameJob job = prepare(name, config, label, channel);
  track.record(job.expected, config.budget());
  if (config.filter() == 1 && job.expected.status == model::FrameStatus::kOk) {
    std::string error;
    job.decode = DecodeCheck::kReconstruction;
    if (!model::decode_codestream(job.expected.codestream, job.config, &job.reconstruction, &error))
      fail("%s: model reconstruction: %s", job.label.c_str(), error.c_str());
  }
  return job;
}

void Bench::service_pending() {
  const uint32_t irq = sim_.top().irq;
  for (unsigned channel = 0; channel < kChannels; ++channel)
    if (fj::IrqService::pending(irq, channel)) service_.service(channel, sim_.cycle());
}

bool Bench::finish_next(unsigned channel, uint64_t cycle_limit, uint32_t* tag) {
  Channel& state = channels_[channel];
  const uint64_t limit = sim_.cycle() + cycle_limit;
  while (!failed()) {
    service_pending();
    if (service_.has_entry(channel)) {
      const fj::ServicedEntry entry = service_.take(channel);
      *tag = entry.tag;
      auto found = state.outstanding.find(entry.tag);
      if (found == state.outstanding.end()) {
        fail("channel %u: completion with unknown tag 0x%x (status %u)", channel, entry.tag, entry.status);
        return false;
      }
      const FrameJob job = found->second;
      state.outstanding.erase(found);
      check(job, entry);
      return true;
    }
    if (sim_.cycle() >= limit) {
      fail("channel %u: no completion within %" PRIu64 " cycles (CH_STATUS 0x%08x, %zu frames outstanding)", channel,
           cycle_limit, read(channel_register(channel, FJ_CH_STATUS)), state.outstanding.size());
      return false;
    }
    sim_.step(16);
  }
  return false;
}

void Bench::finish(unsigned channel, uint32_t tag, uint64_t cycle_limit) {
  uint32_t seen = 0;
  while (channels_[channel].outstanding.count(tag) && finish_next(channel, cycle_limit, &seen)) {
  }
}

// A CONFIG frame completes at its start
uint64_t Bench::frame_cycle_limit(const FrameJob& job) {
  if (job.expected_status == kConfig) return 20000;
  const uint64_t samples = static_cast<uint64_t>(std::max<int64_t>(job.expected.samples, 0));
  const uint64_t blocks = static_cast<uint64_t>(frame_blocks(job));
  return 400000 + 60 * samples + kBlockCycles * blocks;
}

int64_t Bench::frame_blocks(const FrameJob& job) {
  int64_t blocks = 0;
  for (const model::EncodedTile& tile : job.expected.tiles) blocks += static_cast<int64_t>(tile.blocks.size());
  return blocks;
}

int64_t Bench::blocks_in_flight() const {
  int64_t blocks = 0;
  for (const Channel& state : channels_)
    for (const auto& [tag, job] : state.outstanding) blocks += frame_blocks(job);
  return blocks;
}

void Bench::run_one(const FrameJob& job) {
  if (failed()) return;
  const unsigned channel = job.channel;

  // events of earlier frames are not this frame's
  service_pending();
  service_.take_events(channel);

  push(job);
  if (!failed()) finish(channel, job.tag, frame_cycle_limit(job));
  if (failed() || !channels_[channel].outstanding.empty()) return;

  // the entry's events, including any raised while the service was reading
  sim_.step(8);
  service_pending();
  const uint32_t events = service_.take_events(channel);
  sim_.check((events & FJ_INT_STATUS_DONE_MASK) != 0, "%s: DONE not seen in INT_STATUS", job.label.c_str());
  if (job.expected_status != kOk)
    sim_.check((events >> job.expected_status & 1u) != 0, "%s: INT_STATUS 0x%02x lacks the bit of status %u",
               job.label.c_str(), events, job.expected_status);
  const bool clip = job.expected.clip() && job.expected_status != kConfig;
  sim_.check(((events & FJ_INT_STATUS_CLIP_MASK) != 0) == clip, "%s: INT_STATUS 0x%02x, CLIP expected %d",
             job.label.c_str(), events, clip);
  check_threshold(channel, job.label);
}

void Bench::run_stream(const std::vector<FrameJob>& jobs) {
  if (jobs.empty()) return;
  const unsigned channel = jobs.front().channel;
  const uint64_t start = sim_.cycle();
  uint64_t samples = 0;
  uint64_t limit = 0;
  uint32_t tag = 0;
  for (const FrameJob& job : jobs) {
    limit += frame_cycle_limit(job);
    while (channels_[channel].outstanding.size() >= kQueueDepth - 1 && finish_next(channel, limit, &tag)) {
    }
    if (failed()) return;
    push(job);
    samples += static_cast<uint64_t>(job.expected.samples);
  }
  while (!channels_[channel].outstanding.empty() && finish_next(channel, limit, &tag)) {
  }
  if (!failed()) {
    stream_samples_ += samples;
    stream_cycles_ += last_completion_cycle_ - start;
  }
}

void Bench::reset_under_traffic(const FrameJob& busy, AddressWatch& watch) {
  if (failed()) return;
  const unsigned channel = busy.channel;
  push(busy);
  sim_.step(500 + sim_.rng().below(6000));
  sim_.assert_reset();
  sim_.step(4 + sim_.rng().below(12));
  sim_.release_reset();
  forget_outstanding();

  // the next step is the first cycle with rst_n high
  const uint64_t first_cycle = sim_.cycle();
  const fj::AxilDriver::Handle write_probe =
      axil_.post_write(channel_register(channel, FJ_INT_ENABLE), 0x5a, 0xf, first_cycle, true);
  const fj::AxilDriver::Handle read_probe = axil_.post_read(FJ_ID, first_cycle, true);
  watch.arm(first_cycle);
  sim_.run_until([&] { return axil_.done(write_probe) && axil_.done(read_probe); });
  sim_.check(watch.write_accepted != 0 && watch.write_accepted <= first_cycle + 1,
             "first-cycle write after reset accepted in cycle %" PRIu64 ", presented in %" PRIu64,
             watch.write_accepted, first_cycle);
  sim_.check(watch.read_accepted != 0 && watch.read_accepted <= first_cycle + 1,
             "first-cycle read after reset accepted in cycle %" PRIu64 ", presented in %" PRIu64, watch.read_accepted,
             first_cycle);
  const fj::AxilAccess& written = axil_.access(write_probe);
  const fj::AxilAccess& read_access = axil_.access(read_probe);
  sim_.check(written.issue_cycle == first_cycle && read_access.issue_cycle == first_cycle,
             "first-cycle accesses presented in cycles %" PRIu64 " and %" PRIu64 ", not %" PRIu64,
             written.issue_cycle, read_access.issue_cycle, first_cycle);
  sim_.check(written.done && !written.aborted && written.resp == fj::kAxiOkay, "first-cycle write: response %u",
             written.resp);
  sim_.check(read_access.done && !read_access.aborted && read_access.data == FJ_ID_RESET,
             "first-cycle read after reset: 0x%08x", read_access.data);

  // performed on the reset state
  sim_.check(read(channel_register(channel, FJ_INT_ENABLE)) == 0x5a, "INT_ENABLE after the first-cycle write");
  sim_.check(read(channel_register(channel, FJ_CH_STATUS)) == 0, "CH_STATUS after reset");
  sim_.check(read(channel_register(channel, FJ_OUT_RING_WRPTR)) == 0, "write pointer after reset");
  sim_.check(read(channel_register(channel, FJ_COMPL_STATUS)) == 0, "completion queue after reset");
  sim_.check(read(channel_register(channel, FJ_CH_CTRL)) == 0, "CH_CTRL after reset");
  sim_.check(read(channel_register(channel, FJ_CH_THRESHOLD)) == 0, "CH_THRESHOLD after reset");
  service_.forget_all();
  for (unsigned other = 0; other < kChannels; ++other) forget_threshold(other);
  set_ring(kDefaultRing, channel);
}

void Bench::check(const FrameJob& job, const fj::ServicedEntry& entry) {
  const std::string& label = job.label;
  Channel& state = channels_[job.channel];
  const uint8_t status = static_cast<uint8_t>(entry.status);
  last_completion_cycle_ = entry.cycle;
  // a loading frame drops the updates of earlier frames, which have all completed by now
  const uint32_t threshold_word = job.config.at(FJ_CFG_THRESHOLD);
  if (status != kConfig && (threshold_word & FJ_CFG_THRESHOLD_LOAD_MASK) != 0)
    state.threshold = static_cast<int16_t>(threshold_word & FJ_CFG_THRESHOLD_VALUE_MASK);
  if (status == kOk || status == kRing) adapt_threshold(job);
  if (status != job.expected_status) {
    fail("%s (%s): status %u, expected %u", label.c_str(), job.frame.c_str(), status, job.expected_status);
    return;
  }
  sim_.check(entry.offset == state.write_pointer, "%s: offset %u, expected the write pointer %u", label.c_str(),
             entry.offset, state.write_pointer);
  const bool clip = job.expected.clip() && status != kConfig;
  sim_.check(entry.clip == clip, "%s: COMPL_STATUS.CLIP %d, the model clipped %" PRId64 " and saturated %" PRId64,
             label.c_str(), entry.clip, job.expected.clipped, job.expected.saturated);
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
  // a mismatch is counted and the run goes on, because the channel's state follows the entry seen
  if (mismatch != seen.size() || seen.size() != expected.size()) {
    sim_.error("%s (%s): codestream differs from the model at byte %zu of %zu (seen 0x%02x, expected 0x%02x), in %s",
               label.c_str(), job.frame.c_str(), mismatch, expected.size(), mismatch < seen.size() ? seen[mismatch] : 0,
               mismatch < expected.size() ? expected[mismatch] : 0, where(job.expected, mismatch).c_str());
  }

  check_invariants(job, seen);

  FrameResult result;
  result.label = label;
  result.channel = job.channel;
  result.length = entry.length;
  result.budget = job.config.budget();
  result.cycle = entry.cycle;
  result.codestream = seen;
  check_decode(job, seen, &result);
  results_.push_back(result);
  if (hook_) hook_(job, result);

  state.write_pointer = round16(uint64_t{entry.offset} + entry.length) % state.rings.out_size;
  ++good_frames_;
  std::printf("frame %s: %u bytes at %u, cycle %" PRIu64 "\n", label.c_str(), entry.length, entry.offset,
              entry.cycle);
  std::fflush(stdout);
}

void Bench::check_decode(const FrameJob& job, const std::vector<uint8_t>& stream, FrameResult* result) {
  const std::string& label = job.label;
  std::vector<model::Plane> decoded;
  std::string error;
  if (!model::ffmpeg_decode(stream, model::config_geometry(job.config), scratch_, &decoded, &error)) {
    fail("%s: ffmpeg: %s", label.c_str(), error.c_str());
    return;
  }
  result->decoded = true;
  result->psnr_decoded = psnr(job.planes, decoded);
  bool same = decoded.size() == job.planes.size();
  for (size_t c = 0; same && c < decoded.size(); ++c) same = decoded[c].samples == job.planes[c].samples;
  switch (job.decode) {
    case DecodeCheck::kExact:
      sim_.check(same, "%s: ffmpeg output differs from the input planes", label.c_str());
      break;
    case DecodeCheck::kDecodes:
      break;
    case DecodeCheck::kReconstruction: {
      if (job.reconstruction.size() != job.planes.size()) {
        fail("%s: no model reconstruction to compare with", label.c_str());
        return;
      }
      result->psnr_model = psnr(job.planes, job.reconstruction);
      const bool both_exact = std::isinf(result->psnr_decoded) && std::isinf(result->psnr_model);
      const double gap = both_exact ? 0 : std::fabs(result->psnr_decoded - result->psnr_model);
      if (sim_.check(gap <= job.psnr_tolerance, "%s: ffmpeg %.3f dB, model reconstruction %.3f dB, %.3f dB apart",
                     label.c_str(), result->psnr_decoded, result->psnr_model, gap))
        ++reconstructions_;
      break;
    }
  }
  if (same) ++round_trips_;
}

void Bench::adapt_threshold(const FrameJob& job) {
  const int64_t coded = std::max<int64_t>(fj::lossy::coded_bytes(job.expected), 1);
  int& threshold = channels_[job.channel].threshold;
  threshold = model::rdest_saturate(threshold + model::rdest_update(static_cast<uint32_t>(coded), job.config.budget()));
}

// With nothing in flight, CH_THRESHOLD holds every update
void Bench::check_threshold(unsigned channel, const std::string& label) {
  const int16_t seen = static_cast<int16_t>(read(channel_register(channel, FJ_CH_THRESHOLD)) & 0xffff);
  sim_.check(seen == channels_[channel].threshold, "%s: CH_THRESHOLD %d, expected %d", label.c_str(), seen,
             channels_[channel].threshold);
}

std::string Bench::where(const model::EncodedFrame& frame, size_t offset) {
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
                        static_cast<long long>(tile.index), p, packet.layer, static_cast<long long>(packet.precinct),
                        inside < packet.offset + packet.header_bytes ? "header" : "body", inside - packet.offset);
          return text;
        }
      }
    }
  }
  return "EOC";
}

void Bench::check_invariants(const FrameJob& job, const std::vector<uint8_t>& stream) {
  const model::EncodedFrame& expected = job.expected;
  const std::string& label = job.label;
  sim_.check(stream.size() <= job.config.budget(), "%s: %zu bytes over the budget %u", label.c_str(), stream.size(),
             job.config.budget());

  // tile-parts in tile order, each tile's parts numbered from 0 and joined
  size_t at = static_cast<size_t>(expected.main_header_bytes);
  for (const model::EncodedTile& tile : expected.tiles) {
    std::vector<uint8_t> packets;
    unsigned parts = 1;
    for (unsigned part = 0; part < parts; ++part) {
      if (at + 14 > stream.size() || stream[at] != 0xff || stream[at + 1] != 0x90) {
        fail("%s: no SOT for tile %lld part %u", label.c_str(), static_cast<long long>(tile.index), part);
        return;
      }
      const unsigned isot = static_cast<unsigned>(stream[at + 4] << 8 | stream[at + 5]);
      const uint32_t psot = static_cast<uint32_t>(stream[at + 6]) << 24 | stream[at + 7] << 16 | stream[at + 8] << 8 |
                            stream[at + 9];
      const unsigned tpsot = stream[at + 10];
      if (part == 0) parts = stream[at + 11];
      if (isot != tile.index || tpsot != part || parts == 0 || stream[at + 11] != parts) {
        fail("%s: tile-part header Isot %u TPsot %u TNsot %u, expected tile %lld part %u", label.c_str(), isot, tpsot,
             stream[at + 11], static_cast<long long>(tile.index), part);
        return;
      }
      if (psot < 14 || at + psot > stream.size() || stream[at + 12] != 0xff || stream[at + 13] != 0x93) {
        fail("%s: Psot %u of tile %lld part %u runs past the codestream or lacks SOD", label.c_str(), psot,
             static_cast<long long>(tile.index), part);
        return;
      }
      packets.insert(packets.end(), stream.begin() + static_cast<std::ptrdiff_t>(at + 14),
                     stream.begin() + static_cast<std::ptrdiff_t>(at + psot));
      at += psot;
    }

    std::vector<model::ParsedBlock> parsed;
    std::string error;
    if (!model::decode_tile_packets(tile.layout, packets.data(), packets.size(), expected.params.layers,
                                    expected.params.order, &parsed, &error)) {
      fail("%s: tile %lld packets: %s", label.c_str(), static_cast<long long>(tile.index), error.c_str());
      return;
    }
    // one packet for each layer that adds passes to the block, and none when it sends nothing
    for (size_t b = 0; b < parsed.size(); ++b) {
      size_t adding = 0;
      int sent = 0;
      for (unsigned l = 0; l < job.config.layers(); ++l) {
        const int passes = tile.blocks[b].layer_passes[l];
        adding += passes > sent;
        sent = std::max(sent, passes);
      }
      const size_t count = parsed[b].packets.size();
      sim_.check(count == adding, "%s: tile %lld block %zu lands in %zu packets, %zu of its layers add passes",
                 label.c_str(), static_cast<long long>(tile.index), b, count, adding);
      std::vector<uint8_t> data;
      for (const std::vector<uint8_t>& pass : parsed[b].passes) {
        sim_.check(pass.empty() || pass.back() != 0xff, "%s: tile %lld block %zu: a pass ends in 0xFF", label.c_str(),
                   static_cast<long long>(tile.index), b);
        data.insert(data.end(), pass.begin(), pass.end());
      }
      for (size_t i = 0; i + 1 < data.size(); ++i)
        sim_.check(!(data[i] == 0xff && data[i + 1] > 0x8f), "%s: tile %lld block %zu: 0xFF followed by 0x%02x",
                   label.c_str(), static_cast<long long>(tile.index), b, data[i + 1]);
    }
    blocks_checked_ += parsed.size();
  }
  sim_.check(at + 2 == stream.size() && stream[at] == 0xff && stream[at + 1] == 0xd9, "%s: EOC not at the end",
             label.c_str());
}

void Bench::forget_outstanding() {
  for (Channel& state : channels_) state.outstanding.clear();
}

void Bench::report() const {
  std::printf("frames: %u good, %u dropped, %u ffmpeg round trips, %u ffmpeg reconstructions, %" PRIu64
              " blocks parsed\n",
              good_frames_, drops_, round_trips_, reconstructions_, blocks_checked_);
  if (stream_cycles_ > 0)
    std::printf("throughput: %" PRIu64 " input samples in %" PRIu64 " cycles, %.3f samples per cycle\n",
                stream_samples_, stream_cycles_,
                static_cast<double>(stream_samples_) / static_cast<double>(stream_cycles_));
}

void set_all_rings(Bench& bench, uint32_t size) {
  for (unsigned c = 0; c < kChannels; ++c) bench.set_ring(size, c);
}

FairnessLoad fairness_load(Bench& bench) {
  fj::Sim<Top>& sim = bench.sim();
  FairnessLoad load;
  uint64_t per_weight = 2;
  sim.plusarg("fair_frames", per_weight);
  const model::Frame& frame = bench.frame("zoneplate_256x160_gray10");
  load.lanes.resize(kChannels);
  for (unsigned c = 0; c < kChannels; ++c) {
    model::EncoderConfig config = lossless_config(frame, 2, true);
    config.set_frame(64, 64);
    config.set_tile(64, 64);
    // jobs of about a third of a mean block, so that dispatch and not admission sets the shares
    config.at(FJ_CFG_SCHED) =
        load.weights[c] | (2u << FJ_CFG_SCHED_COMMON_CAP_SHIFT) | (2500u << FJ_CFG_SCHED_JOB_CAP_SHIFT);
    FrameJob job = bench.prepare("zoneplate_256x160_gray10", config,
                                 "ch" + std::to_string(c) + " w" + std::to_string(load.weights[c]), c);
    // one prepared frame queued again and again, each time under a tag of its own
    for (unsigned k = 0; k < per_weight * load.weights[c] + 1; ++k) {
      load.lanes[c].push_back(job);
      load.lanes[c].back().tag = 0x10000u + (c << 12) + k;
    }
    load.blocks_per_frame = static_cast<int64_t>(job.expected.tiles.front().blocks.size());
    load.total += load.lanes[c].size();
  }
  return load;
}

void fairness_traffic(Bench& bench, const FairnessLoad& load) {
  fj::Sim<Top>& sim = bench.sim();
  const std::vector<std::deque<FrameJob>>& lanes = load.lanes;
  bench.on_good_frame(nullptr);
  std::vector<std::deque<FrameJob>> pending = lanes;
  size_t finished = 0;
  const uint64_t limit = sim.cycle() + load.total * Bench::frame_cycle_limit(lanes[0].front());
  while (!bench.failed() && finished < load.total) {
    for (unsigned c = 0; c < kChannels; ++c) {
      if (pending[c].empty() || bench.outstanding(c) >= kQueueDepth - 1) continue;
      // the configuration is applied with the first frame and kept for the rest
      const bool first = pending[c].size() == lanes[c].size();
      const uint32_t status = bench.read(channel_register(c, FJ_CH_STATUS));
      if (first && (status & FJ_CH_STATUS_PENDING_MASK) != 0) continue;
      bench.push(pending[c].front(), first);
      pending[c].pop_front();
    }
    bench.service_pending();
    for (unsigned c = 0; c < kChannels; ++c) {
      uint32_t tag = 0;
      while (bench.service().has_entry(c) && bench.finish_next(c, 1, &tag)) ++finished;
    }
    if (sim.cycle() > limit) {
      bench.fail("fairness run still busy after %" PRIu64 " cycles", limit);
      return;
    }
    sim.step(32);
  }
}

}  // namespace fj::top
