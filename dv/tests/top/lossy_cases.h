// Irreversible frame configurations shared by the top-level test and its model run
#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "fj_model_encoder.h"
#include "fj_model_frame.h"
#include "fj_model_pcrd.h"

namespace fj::lossy {

namespace model = fj::model;

enum class Kind {
  kGray,   // one component
  kIct,    // three components 4:4:4 with ICT
  kPlain,  // three components 4:4:4 without colour transform
  k422,    // three components 4:2:2
};

const char* kind_name(Kind kind);

// CFG_SCHED of a channel alone: weight 1 and all eight common slots, as a driver would set it
constexpr uint32_t kSchedDefault = 8u << FJ_CFG_SCHED_COMMON_CAP_SHIFT | 1u << FJ_CFG_SCHED_WEIGHT_SHIFT;

enum class Steps {
  kWeighted,  // step of 2^(B - 8) / sqrt(synthesis energy), every subband adds the same error
  kCoarse,    // four times the weighted steps
  kFine,      // an eighth of the weighted steps, so every frame codes well beyond 4:1
  kFlat,      // 2^(B - 8) times the band gain, whatever the level
  kIdentity,  // e = 14 + g, u = 0: the quantizer passes the coefficient word through
  kClip,      // the weighted steps with GUARD 0, which clips the largest coefficients
};

const char* steps_name(Steps steps);

// QCD step field for a step of the given size in sample units
uint16_t step_field(double step, int bits, int gain);

// Every test frame of a kind: 4:4:4 colour frames for kIct and kPlain, 4:2:2 frames for k422,
// one-component frames for kGray
bool frame_fits(const model::Frame& frame, Kind kind);

// Budget of a compression ratio: the input bits of the configured image area over the ratio, in
// bytes
uint32_t ratio_budget(const model::EncoderConfig& config, double ratio);

struct LossyCase {
  std::string frame;
  Kind kind = Kind::kGray;
  unsigned levels = 5;
  bool block32 = false;
  Steps steps = Steps::kWeighted;
  double ratio = 10;
  unsigned layers = 1;
  int64_t width = 0;  // a crop from the frame's first sample, or the whole frame
  int64_t height = 0;
  int64_t tile_width = 0;  // tiles of this size, or one tile
  int64_t tile_height = 0;
  std::string label() const;
};

// Register values of a case; the threshold word is left at zero
model::EncoderConfig lossy_config(const model::Frame& frame, const LossyCase& lossy);

// The matrix of the long run: every frame of the test set that has a kind, with levels, block
// sizes, step sets, ratios and layer counts drawn in turn
std::vector<LossyCase> lossy_matrix(const std::string& folder);

// Frames of the fill and quality figures: small frames of every kind
std::vector<std::string> figure_frames();

// Frames of the figures at a realistic size (352x288 and 512x288), outside CI
std::vector<std::string> large_figure_frames();

// A frame of the noise frame's size whose left half is the noise and whose right half is flat at
// 2^(B-1), so that a two-tile split gives one tile that needs many bytes beside one that needs none
model::Frame noise_beside_flat(const model::Frame& noise, int64_t width, int64_t height);

// Kind a figure frame is coded as: ICT for 4:4:4 colour, 4:2:2 or one component
Kind figure_kind(const model::Frame& frame);

// True when the frame with every plane of every block coded fits its budget, so that the fill
// is bounded by the content and not by rate control
bool fits_whole(const model::EncoderConfig& config, const std::vector<model::Plane>& planes);

// The quality reference of a frame: coded in full and cut on the convex hull at the given length
model::PcrdResult optimal_truncation(const model::EncoderConfig& config, const std::vector<model::Plane>& planes,
                                     int64_t length);

// The threshold each frame of a channel uses: the first frame of a run loads `start`, and frame
// n then uses the loaded value plus the updates of frames up to n - 2
class ThresholdTrack {
 public:
  explicit ThresholdTrack(int16_t start = 0) : start_(start) {}
  // Threshold word for the next frame; the first one loads
  uint32_t next_word();
  int16_t next_value() const;
  // The update of the next frame in order (coded bytes C, budget B), zero unless it ended OK
  void record(const model::EncodedFrame& frame, uint32_t budget);

 private:
  int16_t start_;
  std::vector<int64_t> updates_;
  size_t frames_ = 0;
};

// The threshold at which the model codes at least the adaptation's target (model::rdest_target) and no
// higher one does, so trimming has work to do; found by bisection on the model
int16_t settled_threshold(const std::vector<model::Plane>& planes, model::EncoderConfig config);

// The settled threshold of a case
int16_t case_threshold(const model::Frame& frame, const LossyCase& lossy);

// Coded bytes C of the threshold update: fixed costs and every coded pass
int64_t coded_bytes(const model::EncodedFrame& frame);

}  // namespace fj::lossy
