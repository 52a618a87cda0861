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

void error(const std::string& text) {
  ++errors;
  std::printf("ERROR %s\n", text.c_str());
}

struct Coded {
  model::EncoderConfig config;
  std::vector<model::Plane> planes;
  model::EncodedFrame frame;
};

Coded encode(const std::string& folder, const LossyCase& lossy, ThresholdTrack& track) {
  Coded coded;
  const model::Frame frame = model::load_test_frame(folder, lossy.frame);
  coded.config = fj::lossy::lossy_config(frame, lossy);
  coded.config.at(FJ_CFG_THRESHOLD) = track.next_word();
  coded.planes = model::frame_planes(frame, coded.config);
  coded.frame = model::encode_frame(coded.planes, coded.config);
  track.record(coded.frame, coded.config.budget());
  return coded;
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

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  std::string folder = "dv/tests/cases/frames";
  std::string peak_folder = "dv/tests/cases/peak";
  bool figures = false;
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = std::strtoull(argv[i] + 6, nullptr, 10);
    if (std::strncmp(argv[i], "+frames=", 8) == 0) folder = argv[i] + 8;
    if (std::strncmp(argv[i], "+peak=", 6) == 0) peak_folder = argv[i] + 6;
    if (std::strcmp(argv[i], "+figures=1") == 0) figures = true;
  }
  std::string base = "/tmp";
  if (const char* tmp = std::getenv("TMPDIR")) base = tmp;
  const std::string scratch = base + "/top_lossy_model_" + std::to_string(getpid());
  const auto start = std::chrono::steady_clock::now();

  try {
    // every case of the top-level matrix, and the identity and clipping steps
    unsigned compared = 0;
    for (const LossyCase& lossy : fj::lossy::lossy_matrix(folder)) {
      ThresholdTrack track(fj::lossy::case_threshold(model::load_test_frame(folder, lossy.frame), lossy));
      const Coded coded = encode(folder, lossy, track);
      if (coded.frame.status != model::FrameStatus::kOk) {
        error(lossy.label() + ": model status " + std::to_string(static_cast<int>(coded.frame.status)) + " " +
              coded.frame.reason);
        continue;
      }
      compare_decoders(coded, lossy.label(), scratch);
      ++compared;
    }
    const std::pair<std::string, LossyCase> specials[] = {
        {folder, {"testsrc2_96x64_rgb8", Kind::kIct, 5, false, Steps::kIdentity, 4, 1}},
        {folder, {"lines_131x77_gray8", Kind::kGray, 1, false, Steps::kClip, 4, 1}},
        {peak_folder, {"peak_256x128_rgb12", Kind::kPlain, 5, true, Steps::kIdentity, 4, 1}},
    };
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
      std::printf("%s: %" PRId64 " coefficients clipped, blocks up to %d planes, %d all-zero blocks\n",
                  lossy.label().c_str(), coded.frame.clipped, most, zero);
      if (lossy.frame == "peak_256x128_rgb12" && !(most == 16 && zero > 0))
        error(lossy.label() + ": no 16-plane block beside an all-zero block");
      if (lossy.steps == Steps::kClip && coded.frame.clipped == 0) error(lossy.label() + ": nothing clipped");
      compare_decoders(coded, lossy.label(), scratch);
      ++compared;
    }

    // fill and quality of the model on runs of one frame, with +figures=1
    for (const std::string& name : figures ? fj::lossy::figure_frames() : std::vector<std::string>{}) {
      const model::Frame frame = model::load_test_frame(folder, name);
      Kind kind = Kind::kGray;
      for (Kind candidate : {Kind::kIct, Kind::k422, Kind::kGray})
        if (fj::lossy::frame_fits(frame, candidate)) kind = candidate;
      for (double ratio : {4.0, 10.0, 20.0}) {
        const LossyCase lossy{name, kind, 5, false, Steps::kFine, ratio, 1};
        ThresholdTrack track(fj::lossy::case_threshold(frame, lossy));
        double fill = 0;
        double gap = 0;
        unsigned counted = 0;
        for (unsigned n = 0; n < kStreamFrames; ++n) {
          const Coded coded = encode(folder, lossy, track);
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
          model::EncoderConfig full_config = coded.config;
          full_config.at(FJ_CFG_THRESHOLD) = FJ_CFG_THRESHOLD_LOAD_MASK | 0x8000u;
          full_config.set_budget(1u << 26);
          const model::EncodedFrame full = model::encode_frame(coded.planes, full_config);
          const int64_t length = static_cast<int64_t>(coded.frame.codestream.size());
          const model::PcrdResult best = model::pcrd_truncate(coded.config, full, coded.planes, length);
          if (best.bytes > length) error(lossy.label() + ": the post-compression cut exceeds its length");
          fill += static_cast<double>(length) / coded.config.budget();
          const double seen = model::psnr(coded.planes, decoded);
          gap += std::isinf(best.psnr) && std::isinf(seen) ? 0 : best.psnr - seen;
          ++counted;
        }
        if (counted == 0) continue;
        std::printf("model rate %s %s %g:1: mean fill %.2f%% of budget over frames %u to %u of %u\n", name.c_str(),
                    fj::lossy::kind_name(kind), ratio, 100 * fill / counted, kSettleFrames + 1, kStreamFrames,
                    kStreamFrames);
        std::printf("model quality %s %s %g:1: mean PSNR %.3f dB below the post-compression optimum\n", name.c_str(),
                    fj::lossy::kind_name(kind), ratio, gap / counted);
      }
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
