// Pass decision before coding: plane statistics, slopes, layers, jobs and the adapted thresholds
#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <vector>

namespace fj {
namespace model {

constexpr unsigned kRdestPlanes = 16;
constexpr unsigned kRdestLayers = 4;
constexpr unsigned kRdestJobs = 16;
constexpr int64_t kRdestLowestSlope = -32768;
constexpr uint32_t kRdestWorkLimit = 65535;

enum RdestBand : unsigned { kBandLL = 0, kBandHL = 1, kBandLH = 2, kBandHH = 3 };

// Per-plane statistics of one block
struct RdestStats {
  std::array<uint32_t, kRdestPlanes> n_sig{};
  std::array<uint32_t, kRdestPlanes> n_ref{};
  std::array<uint32_t, kRdestPlanes> n_zero{};
  std::array<int64_t, kRdestPlanes> d{};
  std::array<uint64_t, kRdestPlanes> bits{};
  uint32_t coefficients = 0;
};

RdestStats rdest_statistics(const std::vector<uint32_t>& magnitudes);

// Magnitude planes of a block: one more than the top set bit of the largest magnitude
unsigned rdest_num_planes(const std::vector<uint32_t>& magnitudes);

// Log2 domain with 8 fractional bits, for x of at least 1
int64_t rdest_log2(uint64_t x);
int64_t rdest_log2_table(unsigned m);

// Slope of plane p without the subband weight
int64_t rdest_plane_slope(const RdestStats& stats, unsigned plane);

// Settings of a frame as fj_rdest takes them from the frame context
struct RdestFrame {
  bool irreversible = false;
  unsigned layers = 1;  // 1 to 4
  unsigned levels = 5;  // CFG_FORMAT.LEVELS
  unsigned depth = 8;
  unsigned mct = 0;
  unsigned guard = 2;
  uint32_t layer_offset = 0;  // CFG_LAYER_OFFSET word
  uint32_t job_cap = 0;
  std::array<uint16_t, 16> qstep{};
  bool load = false;  // applied a copy with CFG_THRESHOLD.LOAD
  int16_t load_value = 0;
  uint32_t budget = 0;
  uint32_t sequence = 0;
};

RdestFrame rdest_frame_from_context(const uint32_t* words);

// Subband index in the standard's order (LL, then HL, LH and HH of resolution 1 and up)
unsigned rdest_subband(unsigned resolution, unsigned band);

// Mb: guard bits plus the subband exponent minus one
int rdest_mb(const RdestFrame& frame, unsigned resolution, unsigned band);

struct RdestBlock {
  unsigned resolution = 0;
  unsigned band = 0;
  unsigned width = 1;
  unsigned height = 1;
  unsigned num_planes = 0;
  RdestStats stats;
};

struct RdestDecision {
  unsigned num_planes = 0;
  int zero_planes = 0;  // Mb - N, may fall outside the 5-bit field
  std::array<unsigned, kRdestLayers> layer_planes{};
  std::array<unsigned, kRdestLayers> layer_passes{};
  unsigned coded_planes = 0;
  unsigned job_count = 0;
  std::array<unsigned, kRdestJobs> job_planes{};
  std::array<uint32_t, kRdestJobs> job_work{};
};

// Threshold of layer l of the frame, exact (no wrap)
int64_t rdest_layer_threshold(const RdestFrame& frame, int16_t threshold, unsigned layer);

// Planes of each layer for a subband weight (reversible: every plane in the first layer)
std::array<unsigned, kRdestLayers> rdest_layer_planes(const RdestFrame& frame, int16_t threshold,
                                                      const RdestBlock& block, int64_t weight);

// Whole decision for a given weight
RdestDecision rdest_decide(const RdestFrame& frame, int16_t threshold, const RdestBlock& block, int64_t weight);

// Decision with the layer planes given (coded planes, passes, jobs and zero planes follow)
RdestDecision rdest_decide_from_layers(const RdestFrame& frame, const RdestBlock& block,
                                       const std::array<unsigned, kRdestLayers>& layer_planes);

// The weights [low, high] for which the layer planes come out as given; false if none
bool rdest_weight_range(const RdestFrame& frame, int16_t threshold, const RdestBlock& block,
                        const std::array<unsigned, kRdestLayers>& layer_planes, int64_t& low, int64_t& high);

constexpr int64_t kRdestWeightLimit = int64_t(1) << 40;

// Coded bytes C the threshold adaptation steers a frame of budget B toward
uint64_t rdest_target(uint32_t budget);

// Update of the adapted threshold by one frame's sizes
int64_t rdest_update(uint32_t coded_bytes, uint32_t budget);
int16_t rdest_saturate(int64_t value);

// Adapted threshold of every channel and the threshold each frame uses
class RdestThresholds {
 public:
  explicit RdestThresholds(unsigned channels = 8) : channels_(channels) { reset(); }

  void reset();

  // A frame start as seen in its context
  void start(unsigned channel, const RdestFrame& frame);

  // Feedback of a decided frame; true when it changes the threshold
  bool feedback(unsigned channel, uint32_t sequence, unsigned status, uint32_t coded_bytes);

  // The loading frame's first block is decided
  void load(unsigned channel, uint32_t sequence);

  // CH_THRESHOLD
  int16_t value(unsigned channel) const { return channels_[channel].value; }

  // Threshold frame s uses: its load, or the last load's value plus the updates of frames up to s - 2.
  // False while an update it needs is not known yet.
  bool frame_threshold(unsigned channel, uint32_t sequence, int16_t& threshold) const;

 private:
  struct FrameState {
    bool load = false;
    int16_t load_value = 0;
    uint32_t budget = 0;
    bool decided = false;
    bool updates = false;
    int64_t update = 0;
  };
  struct Channel {
    int16_t value = 0;
    bool loaded = false;
    uint32_t load_sequence = 0;
    std::map<uint32_t, FrameState> frames;
  };
  std::vector<Channel> channels_;
};

}  // namespace model
}  // namespace fj
