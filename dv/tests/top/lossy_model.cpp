// The encoder model's irreversible codestreams through ffmpeg and through the model's own
// reconstruction, and the fill and quality figures of the model alone
#include <unistd.h>

#include <algorithm>
#include <chrono>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <exception>
#include <map>
#include <string>
#include <vector>

#include "../../gen/ffdecode.h"
#include "fj_model_decode.h"
#include "fj_model_pcrd.h"
#include "lossy_cases.h"

namespace {

namespace model = fj::model;
using fj::lossy::Kind;
using fj::lossy::LossyCase;
using fj::lossy::Steps;
using fj::lossy::ThresholdTrack;

constexpr double kDecodeTolerance = 0.1;  // dB
constexpr unsigned kStreamFrames = 8;
constexpr unsigned kSettleFrames = 4;

int errors = 0;

// Means of the figures over every frame run, by ratio
struct Summary {
  std::map<double, double> gap;
  std::map<double, unsigned> gap_frames;
  std::map<double, unsigned> exact_frames;  // reconstructed exactly, so no finite gap
  double fill = 0;  // at 10:1, over frames with more to code than their budget
  unsigned fill_frames = 0;
  double lowest_fill = 2;
  std::string lowest;
};
Summary summary;

void error(const std::string& text) {
  ++errors;
  std::printf("ERROR %s\n", text.c_str());
}

struct Coded {
  model::EncoderConfig config;
  std::vector<model::Plane> planes;
  model::EncodedFrame frame;
};

Coded encode(const model::Frame& frame, const LossyCase& lossy, ThresholdTrack& track) {
  Coded coded;
  coded.config = fj::lossy::lossy_config(frame, lossy);
  coded.config.at(FJ_CFG_THRESHOLD) = track.next_word();
  coded.planes = model::frame_planes(frame, coded.config);
  coded.frame = model::encode_frame(coded.planes, coded.config);
  track.record(coded.frame, coded.config.budget());
  return coded;
}

Coded encode(const std::string& folder, const LossyCase& lossy, ThresholdTrack& track) {
  return encode(model::load_test_frame(folder, lossy.frame), lossy, track);
}

// ffmpeg and the model's reconstruction of one codestream; the gap in dB
void compare_decoders(const Coded& coded, const std::string& label, const std::string& scratch) {
  std::vector<model::Plane> ours;
  std::vector<model::Plane> theirs;
  std::string problem;
  if (!model::decode_codestream(coded.frame.codestream, coded.config, &ours, &problem)) {
    error(label + ": model reconstruction: " + problem);
    return;
  }
  if (!model::ffmpeg_decode(coded.frame.codestream, model::config_geometry(coded.config), scratch, &theirs,
                            &problem)) {
    error(label + ": ffmpeg: " + problem);
    return;
  }
  const double model_psnr = model::psnr(coded.planes, ours);
  const double ffmpeg_psnr = model::psnr(coded.planes, theirs);
  const double between = model::psnr(ours, theirs);
  const double gap = std::isinf(model_psnr) && std::isinf(ffmpeg_psnr) ? 0 : std::fabs(model_psnr - ffmpeg_psnr);
  std::printf("decode %s: %zu bytes, model %.3f dB, ffmpeg %.3f dB, %.3f dB apart, ffmpeg against the model %.2f dB\n",
              label.c_str(), coded.frame.codestream.size(), model_psnr, ffmpeg_psnr, gap, between);
  if (!(gap <= kDecodeTolerance)) error(label + ": ffmpeg and the model's reconstruction differ by more than 0.1 dB");
}

// Fill and quality of the model alone on a run of one frame at each ratio, counted once the
// threshold has settled
void model_figures(const model::Frame& frame, LossyCase lossy, const std::vector<double>& ratios) {
  for (double ratio : ratios) {
    lossy.ratio = ratio;
    ThresholdTrack track(fj::lossy::case_threshold(frame, lossy));
    double fill = 0;
    double gap = 0;
    unsigned counted = 0;
    for (unsigned n = 0; n < kStreamFrames; ++n) {
      const Coded coded = encode(frame, lossy, track);
      if (n < kSettleFrames) continue;
      if (coded.frame.status != model::FrameStatus::kOk) {
        error(lossy.label() + ": model status " + coded.frame.reason);
        break;
      }
      std::vector<model::Plane> decoded;
      std::string problem;
      if (!model::decode_codestream(coded.frame.codestream, coded.config, &decoded, &problem)) {
        error(lossy.label() + ": " + problem);
        break;
      }
      const int64_t length = static_cast<int64_t>(coded.frame.codestream.size());
      const model::PcrdResult best = fj::lossy::optimal_truncation(coded.config, coded.planes, length);
      if (best.bytes > length) error(lossy.label() + ": the post-compression cut exceeds its length");
      fill += static_cast<double>(length) / coded.config.budget();
      const double seen = model::psnr(coded.planes, decoded);
      gap += std::isinf(best.psnr) && std::isinf(seen) ? 0 : best.psnr - seen;
      ++counted;
    }
    if (counted == 0) continue;
    const model::EncoderConfig config = fj::lossy::lossy_config(frame, lossy);
    const bool whole = fj::lossy::fits_whole(config, model::frame_planes(frame, config));
    std::printf("model rate %s: mean fill %.2f%% of budget over frames %u to %u of %u%s\n", lossy.label().c_str(),
                100 * fill / counted, kSettleFrames + 1, kStreamFrames, kStreamFrames,
                whole ? ", every pass fits the budget" : "");
    std::printf("model quality %s: mean PSNR %.3f dB below the post-compression optimum\n", lossy.label().c_str(),
                gap / counted);
    std::fflush(stdout);
    if (std::isfinite(gap / counted)) {
      summary.gap[ratio] += gap / counted;
      summary.gap_frames[ratio]++;
    } else {
      summary.exact_frames[ratio]++;
    }
    if (ratio == 10 && !whole) {
      summary.fill += fill / counted;
      summary.fill_frames++;
      if (fill / counted < summary.lowest_fill) {
        summary.lowest_fill = fill / counted;
        summary.lowest = lossy.label();
      }
    }
  }
}

void model_figures(const std::string& folder, const std::vector<std::string>& names) {
  for (const std::string& name : names) {
    const model::Frame frame = model::load_test_frame(folder, name);
    model_figures(frame, {name, fj::lossy::figure_kind(frame), 5, false, Steps::kFine, 0, 1}, {4, 10, 20});
  }
}

void print_summary() {
  if (summary.fill_frames > 0)
    std::printf("model figures: mean fill %.2f%% of budget at 10:1 over %u frames with more to code than their budget, "
                "lowest %.2f%% (%s)\n",
                100 * summary.fill / summary.fill_frames, summary.fill_frames, 100 * summary.lowest_fill,
                summary.lowest.c_str());
  for (const auto& [ratio, gap] : summary.gap)
    std::printf("model figures: mean PSNR %.3f dB below the post-compression optimum at %g:1 over %u frames, %u "
                "reconstructed exactly left out\n",
                gap / summary.gap_frames[ratio], ratio, summary.gap_frames[ratio], summary.exact_frames[ratio]);
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  std::string folder = "dv/tests/cases/frames";
  std::string peak_folder = "dv/tests/cases/peak";
  std::string figures;
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = std::strtoull(argv[i] + 6, nullptr, 10);
    if (std::strncmp(argv[i], "+frames=", 8) == 0) folder = argv[i] + 8;
    if (std::strncmp(argv[i], "+peak=", 6) == 0) peak_folder = argv[i] + 6;
    if (std::strncmp(argv[i], "+figures=", 9) == 0) figures = argv[i] + 9;
  }
  std::string base = "/tmp";
  if (const char* tmp = std::getenv("TMPDIR")) base = tmp;
  const std::string scratch = base + "/top_lossy_model_" + std::to_string(getpid());
  const auto start = std::chrono::steady_clock::now();

  try {
    // every case of the top-level matrix, and the identity and clipping steps; the large figures
    // and those of the whole test set run alone
    const bool large_only = figures == "large" || figures == "all";
    unsigned compared = 0;
    unsigned saturating = 0;
    for (const LossyCase& lossy : large_only ? std::vector<LossyCase>{} : fj::lossy::lossy_matrix(folder)) {
      ThresholdTrack track(fj::lossy::case_threshold(model::load_test_frame(folder, lossy.frame), lossy));
      const Coded coded = encode(folder, lossy, track);
      if (coded.frame.status != model::FrameStatus::kOk) {
        error(lossy.label() + ": model status " + std::to_string(static_cast<int>(coded.frame.status)) + " " +
              coded.frame.reason);
        continue;
      }
      compare_decoders(coded, lossy.label(), scratch);
      saturating += coded.frame.saturated > 0;
      ++compared;
    }
    if (!large_only) std::printf("%u matrix frames saturate in the 9/7 transform\n", saturating);
    std::vector<std::pair<std::string, LossyCase>> specials = {
        {folder, {"testsrc2_96x64_rgb8", Kind::kIct, 5, false, Steps::kIdentity, 4, 1}},
        {folder, {"lines_131x77_gray8", Kind::kGray, 1, false, Steps::kClip, 4, 1}},
        {peak_folder, {"peak_256x128_rgb12", Kind::kPlain, 5, true, Steps::kIdentity, 4, 1}},
    };
    if (large_only) specials.clear();
    for (const auto& [where, lossy] : specials) {
      ThresholdTrack track(fj::lossy::case_threshold(model::load_test_frame(where, lossy.frame), lossy));
      const Coded coded = encode(where, lossy, track);
      int most = 0;
      int zero = 0;
      for (const model::EncodedTile& tile : coded.frame.tiles) {
        for (const model::EncodedBlock& block : tile.blocks) {
          most = std::max(most, block.planes);
          zero += block.planes == 0;
        }
      }
      std::printf("%s: %" PRId64 " coefficients clipped, %" PRId64 " saturated, blocks up to %d planes, %d all-zero "
                  "blocks\n",
                  lossy.label().c_str(), coded.frame.clipped, coded.frame.saturated, most, zero);
      if (lossy.frame == "peak_256x128_rgb12" && !(most == 16 && zero > 0))
        error(lossy.label() + ": no 16-plane block beside an all-zero block");
      if (lossy.steps == Steps::kClip && coded.frame.clipped == 0) error(lossy.label() + ": nothing clipped");
      compare_decoders(coded, lossy.label(), scratch);
      ++compared;
    }

    // fill and quality of the model on runs of one frame, with +figures=1 (the small figure frames) or
    // +figures=large (frames of 352x288 and 512x288)
    if (figures == "1") {
      model_figures(folder, fj::lossy::figure_frames());
      print_summary();
      const model::Frame tiles =
          fj::lossy::noise_beside_flat(model::load_test_frame(folder, "noise_352x288_gray12"), 256, 128);
      model_figures(tiles, {tiles.name, Kind::kGray, 5, false, Steps::kFine, 0, 1, 0, 0, 128, 128}, {10});
    }
    if (figures == "large" || figures == "all") {
      model_figures(folder, figures == "all" ? model::list_test_frames(folder) : fj::lossy::large_figure_frames());
      print_summary();
    }
    std::printf("%u codestreams compared\n", compared);
  } catch (const std::exception& problem) {
    error(std::string("exception: ") + problem.what());
  }
  for (const char* suffix : {".j2k", ".raw", ".log"}) std::remove((scratch + suffix).c_str());

  const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
  std::printf("%.1f s\n", seconds);
  if (errors == 0) {
    std::printf("PASS top_lossy_model seed=%" PRIu64 "\n", seed);
    return 0;
  }
  std::printf("FAIL top_lossy_model seed=%" PRIu64 "\n", seed);
  return 1;
}
