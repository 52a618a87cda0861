// Pass decision before coding, as the interface specification's rate control section gives it
#include "fj_model_rdest.h"

#include <algorithm>
#include <cmath>

namespace fj {
namespace model {

namespace {

unsigned top_bit(uint64_t x) {
  unsigned e = 0;
  while (x >> (e + 1)) ++e;
  return e;
}

}  // namespace

// Statistics

unsigned rdest_num_planes(const std::vector<uint32_t>& magnitudes) {
  uint32_t largest = 0;
  for (uint32_t m : magnitudes) largest = std::max(largest, m);
  return largest == 0 ? 0 : top_bit(largest) + 1;
}

RdestStats rdest_statistics(const std::vector<uint32_t>& magnitudes) {
  RdestStats stats;
  stats.coefficients = static_cast<uint32_t>(magnitudes.size());
  for (uint32_t m : magnitudes) {
    const int top = m == 0 ? -1 : static_cast<int>(top_bit(m));
    for (unsigned p = 0; p < kRdestPlanes; ++p) {
      const int64_t f = static_cast<int64_t>((static_cast<uint64_t>(m) << 6) >> p) & 63;
      if (top == static_cast<int>(p)) {
        ++stats.n_sig[p];
        stats.d[p] += 48 + 3 * f;
      } else if (top > static_cast<int>(p)) {
        ++stats.n_ref[p];
        stats.d[p] += (m >> p & 1u) ? f - 16 : 48 - f;
      } else {
        ++stats.n_zero[p];
      }
    }
  }
  for (unsigned p = 0; p < kRdestPlanes; ++p)
    stats.bits[p] = 56ull * stats.n_sig[p] + 16ull * stats.n_ref[p] + 4ull * stats.n_zero[p];
  return stats;
}

// Log2 domain

int64_t rdest_log2_table(unsigned m) {
  return static_cast<int64_t>(std::lround(256.0 * std::log2(1.0 + static_cast<double>(m) / 32.0)));
}

int64_t rdest_log2(uint64_t x) {
  if (x == 0) return 0;
  const unsigned e = top_bit(x);
  const unsigned m = e >= 5 ? static_cast<unsigned>(x >> (e - 5)) & 31u : static_cast<unsigned>(x << (5 - e)) & 31u;
  return 256 * static_cast<int64_t>(e) + rdest_log2_table(m);
}

int64_t rdest_plane_slope(const RdestStats& stats, unsigned plane) {
  if (stats.d[plane] < 1) return kRdestLowestSlope;
  const uint64_t bits = std::max<uint64_t>(stats.bits[plane], 1);
  return rdest_log2(static_cast<uint64_t>(stats.d[plane])) - rdest_log2(bits) + 512 * static_cast<int64_t>(plane);
}

// Frame settings

RdestFrame rdest_frame_from_context(const uint32_t* words) {
  RdestFrame frame;
  const uint32_t format = words[0];
  frame.depth = format >> 4 & 15u;
  frame.mct = format >> 8 & 3u;
  frame.irreversible = format >> 12 & 1u;
  frame.layers = (format >> 24 & 3u) + 1;
  frame.levels = format >> 16 & 7u;
  frame.guard = words[7] & 7u;
  frame.budget = words[8];
  frame.load_value = static_cast<int16_t>(words[9] & 0xffffu);
  frame.layer_offset = words[10];
  frame.job_cap = words[11] >> 16;
  for (unsigned i = 0; i < 16; ++i) frame.qstep[i] = static_cast<uint16_t>(words[12 + i / 2] >> (16 * (i % 2)));
  frame.sequence = words[33];
  frame.load = (words[34] & 1u) && (words[9] >> 31 & 1u);
  return frame;
}

unsigned rdest_subband(unsigned resolution, unsigned band) {
  return resolution == 0 ? 0 : 3 * (resolution - 1) + band;
}

int rdest_mb(const RdestFrame& frame, unsigned resolution, unsigned band) {
  int exponent;
  if (frame.irreversible) {
    exponent = frame.qstep[rdest_subband(resolution, band) & 15] >> 11;
  } else {
    const int gain = band == kBandLL ? 0 : band == kBandHH ? 2 : 1;
    exponent = static_cast<int>(frame.depth) + gain + (frame.mct == 1 ? 1 : 0);
  }
  return static_cast<int>(frame.guard) + exponent - 1;
}

// Layers and jobs

int64_t rdest_layer_threshold(const RdestFrame& frame, int16_t threshold, unsigned layer) {
  if (layer + 1 >= frame.layers) return threshold;
  return static_cast<int64_t>(threshold) + 16 * static_cast<int64_t>(frame.layer_offset >> (8 * layer) & 0xffu);
}

std::array<unsigned, kRdestLayers> rdest_layer_planes(const RdestFrame& frame, int16_t threshold,
                                                      const RdestBlock& block, int64_t weight) {
  std::array<unsigned, kRdestLayers> planes{};
  const unsigned n = block.num_planes;
  unsigned before = 0;
  for (unsigned l = 0; l < kRdestLayers; ++l) {
    if (l >= frame.layers) {
      planes[l] = planes[frame.layers - 1];
      continue;
    }
    unsigned k = 0;
    if (!frame.irreversible) {
      k = n;
    } else {
      // down to the lowest plane that reaches the threshold, so a low plane between two
      // that reach it is taken as well
      const int64_t limit = rdest_layer_threshold(frame, threshold, l);
      for (int p = static_cast<int>(n) - 1; p >= 0; --p) {
        const int64_t base = rdest_plane_slope(block.stats, static_cast<unsigned>(p));
        const int64_t slope = base == kRdestLowestSlope ? kRdestLowestSlope : base + weight;
        if (slope >= limit) k = n - static_cast<unsigned>(p);
      }
    }
    planes[l] = std::max(k, before);
    before = planes[l];
  }
  return planes;
}

RdestDecision rdest_decide_from_layers(const RdestFrame& frame, const RdestBlock& block,
                                       const std::array<unsigned, kRdestLayers>& layer_planes) {
  RdestDecision decision;
  const unsigned n = block.num_planes;
  decision.num_planes = n;
  decision.zero_planes = rdest_mb(frame, block.resolution, block.band) - static_cast<int>(n);
  decision.layer_planes = layer_planes;
  for (unsigned l = 0; l < kRdestLayers; ++l)
    decision.layer_passes[l] = layer_planes[l] == 0 ? 0 : 3 * layer_planes[l] - 2;

  const unsigned last = layer_planes[kRdestLayers - 1];
  decision.coded_planes = last < n ? last + 1 : n;

  const uint64_t base = block.stats.coefficients;
  unsigned job = 0;
  unsigned planes = 0;
  uint64_t work = base;
  for (unsigned i = 0; i < decision.coded_planes; ++i) {
    const unsigned p = n - 1 - i;
    const uint64_t plane_work =
        2ull * block.stats.n_sig[p] + block.stats.n_ref[p] + block.stats.n_zero[p] / 4;
    if (frame.job_cap != 0 && planes > 0 && work + plane_work > frame.job_cap) {
      decision.job_planes[job] = planes;
      decision.job_work[job] = static_cast<uint32_t>(std::min<uint64_t>(work, kRdestWorkLimit));
      ++job;
      planes = 0;
      work = base;
    }
    ++planes;
    work += plane_work;
  }
  decision.job_planes[job] = planes;
  decision.job_work[job] = static_cast<uint32_t>(std::min<uint64_t>(work, kRdestWorkLimit));
  decision.job_count = job + 1;
  return decision;
}

RdestDecision rdest_decide(const RdestFrame& frame, int16_t threshold, const RdestBlock& block, int64_t weight) {
  return rdest_decide_from_layers(frame, block, rdest_layer_planes(frame, threshold, block, weight));
}

bool rdest_weight_range(const RdestFrame& frame, int16_t threshold, const RdestBlock& block,
                        const std::array<unsigned, kRdestLayers>& layer_planes, int64_t& low, int64_t& high) {
  // Every plane's test flips at threshold minus its slope, so the planes are a step function of the weight
  std::vector<int64_t> points{-kRdestWeightLimit};
  if (frame.irreversible) {
    for (unsigned p = 0; p < block.num_planes; ++p) {
      const int64_t slope = rdest_plane_slope(block.stats, p);
      if (slope == kRdestLowestSlope) continue;
      for (unsigned l = 0; l < frame.layers; ++l) {
        const int64_t point = rdest_layer_threshold(frame, threshold, l) - slope;
        if (point > -kRdestWeightLimit && point < kRdestWeightLimit) points.push_back(point);
      }
    }
  }
  std::sort(points.begin(), points.end());
  points.erase(std::unique(points.begin(), points.end()), points.end());

  bool found = false;
  for (size_t i = 0; i < points.size(); ++i) {
    const auto planes = rdest_layer_planes(frame, threshold, block, points[i]);
    if (!std::equal(planes.begin(), planes.begin() + frame.layers, layer_planes.begin())) continue;
    const int64_t end = i + 1 < points.size() ? points[i + 1] - 1 : kRdestWeightLimit;
    if (!found) low = points[i];
    high = end;
    found = true;
  }
  return found;
}

// Threshold adaptation

uint64_t rdest_target(uint32_t budget) { return static_cast<uint64_t>(budget) + budget / 2; }

int64_t rdest_update(uint32_t coded_bytes, uint32_t budget) {
  return rdest_log2(coded_bytes) - rdest_log2(rdest_target(budget));
}

int16_t rdest_saturate(int64_t value) {
  return static_cast<int16_t>(std::min<int64_t>(32767, std::max<int64_t>(-32768, value)));
}

void RdestThresholds::reset() {
  for (Channel& channel : channels_) channel = Channel();
}

void RdestThresholds::start(unsigned channel, const RdestFrame& frame) {
  FrameState state;
  state.load = frame.load;
  state.load_value = frame.load_value;
  state.budget = frame.budget;
  channels_[channel].frames[frame.sequence] = state;
}

bool RdestThresholds::feedback(unsigned channel, uint32_t sequence, unsigned status, uint32_t coded_bytes) {
  Channel& state = channels_[channel];
  FrameState& frame = state.frames[sequence];
  frame.decided = true;
  frame.updates = status == 0 || status == 4;
  if (!frame.updates) return false;
  frame.update = rdest_update(coded_bytes, frame.budget);
  if (state.loaded && sequence < state.load_sequence) return false;
  state.value = rdest_saturate(state.value + frame.update);
  return true;
}

void RdestThresholds::load(unsigned channel, uint32_t sequence) {
  Channel& state = channels_[channel];
  state.value = state.frames[sequence].load_value;
  state.loaded = true;
  state.load_sequence = sequence;
}

bool RdestThresholds::frame_threshold(unsigned channel, uint32_t sequence, int16_t& threshold) const {
  const Channel& state = channels_[channel];
  uint32_t first = 0;
  int64_t value = 0;
  for (auto it = state.frames.begin(); it != state.frames.end() && it->first <= sequence; ++it) {
    if (it->second.load) {
      first = it->first;
      value = it->second.load_value;
    }
  }
  for (uint32_t n = first; n + 2 <= sequence; ++n) {
    const auto it = state.frames.find(n);
    if (it == state.frames.end() || !it->second.decided) return false;
    if (it->second.updates) value = rdest_saturate(value + it->second.update);
  }
  threshold = static_cast<int16_t>(value);
  return true;
}

}  // namespace model
}  // namespace fj
