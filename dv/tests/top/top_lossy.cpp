// fj_top end to end on channel 0: irreversible frames against the encoder model, ffmpeg and
// the model's reconstruction, and the rate and quality figures
#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <map>
#include <sstream>
#include <string>
#include <vector>

#include <unistd.h>

#include "fj_model_decode.h"
#include "fj_model_pcrd.h"
#include "lossy_cases.h"
#include "top_bench.h"
#include "verilated.h"

namespace {

using namespace fj::top;
using namespace fj::lossy;

constexpr unsigned kChannel = 0;
constexpr unsigned kSeeds = 6;

// Frames of one content in a row at one ratio, and how many of them count once the threshold
// has settled
constexpr unsigned kStreamFrames = 8;
constexpr unsigned kSettleFrames = 4;

// Targets of the rate and quality figures
constexpr double kFillTarget = 0.97;
constexpr double kPsnrGapTarget = 0.5;

// Lowest and highest coefficient-area address of the spill writes while armed
class SpillWatch : public fj::Agent {
 public:
  explicit SpillWatch(Top& top) : top_(top) {}
  void arm() {
    armed_ = true;
    low = UINT64_MAX;
    high = 0;
  }
  void disarm() { armed_ = false; }
  void drive(const fj::Tick&) override {}
  void commit(const fj::Tick&) override {
    if (!armed_ || !top_.m_axi_awvalid || !top_.m_axi_awready || (top_.m_axi_awid >> 4) != 0) return;
    const uint64_t address = top_.m_axi_awaddr;
    low = std::min(low, address);
    high = std::max(high, address + 16 * (uint64_t{top_.m_axi_awlen} + 1));
  }
  uint64_t low = UINT64_MAX;
  uint64_t high = 0;

 private:
  Top& top_;
  bool armed_ = false;
};

struct Context {
  fj::Sim<Top>& sim;
  fj::AxiMem& memory;
  fj::AxilDriver& axil;
  AddressWatch& watch;
  SpillWatch& spill;
  Bench& bench;
};

// A lossy frame with its threshold, the model's codestream and the model's reconstruction
FrameJob prepare_lossy(Bench& bench, const LossyCase& lossy, ThresholdTrack& track) {
  return bench.prepare_tracked(lossy.frame, lossy_config(bench.frame(lossy.frame), lossy), lossy.label(), kChannel,
                               track);
}

// A run of frames that starts by loading the case's settled threshold
ThresholdTrack settled_track(Bench& bench, const LossyCase& lossy) {
  return ThresholdTrack(case_threshold(bench.frame(lossy.frame), lossy));
}

// One small frame at 10:1, a reset with a frame in flight, accesses in the first cycle after it,
// and the frame again
void short_case(Context& t) {
  Bench& bench = t.bench;
  LossyCase lossy{"cellauto_128x96_gray8", Kind::kGray, 3, false, Steps::kWeighted, 10, 1, 64, 64};
  ThresholdTrack track = settled_track(bench, lossy);
  bench.run_one(prepare_lossy(bench, lossy, track));

  lossy.block32 = true;
  ThresholdTrack interrupted = settled_track(bench, lossy);
  bench.reset_under_traffic(prepare_lossy(bench, lossy, interrupted), t.watch);
  ThresholdTrack after = settled_track(bench, lossy);
  bench.run_one(prepare_lossy(bench, lossy, after));
}

// Every case of the matrix, shared out over the seeds by samples and queued back to back
void matrix(Context& t, const std::string& folder) {
  Bench& bench = t.bench;
  fj::Sim<Top>& sim = t.sim;
  const uint64_t share = (sim.seed() + kSeeds - 1) % kSeeds;
  const std::vector<LossyCase> cases = lossy_matrix(folder);

  std::vector<int64_t> sizes;
  for (const LossyCase& lossy : cases) {
    int64_t samples = 0;
    for (const model::Plane& plane : bench.frame(lossy.frame).planes) samples += plane.width * plane.height;
    sizes.push_back(samples);
  }
  const std::vector<size_t> mine = share_by_size(sizes, kSeeds, share);

  std::vector<FrameJob> jobs;
  for (size_t i : mine) {
    ThresholdTrack track = settled_track(bench, cases[i]);
    jobs.push_back(prepare_lossy(bench, cases[i], track));
  }
  std::printf("lossy matrix share %" PRIu64 ": %zu of %zu cases\n", share, jobs.size(), cases.size());
  std::fflush(stdout);
  bench.run_stream(jobs);
}

// Reads the coefficient area of a one-tile frame coded with the identity steps and compares
// every coefficient with the double-precision lifting of dv/gen/dwt97.py
void check_coefficients(Context& t, const FrameJob& job) {
  Bench& bench = t.bench;
  fj::Sim<Top>& sim = t.sim;
  const model::EncodedFrame& expected = job.expected;
  if (expected.tiles.size() != 1) {
    bench.fail("%s: coefficient check needs a one-tile frame", job.label.c_str());
    return;
  }
  const model::EncodedTile& tile = expected.tiles[0];
  const int64_t region = job.config.block32() ? 2304 : 9216;
  const int64_t span = region * static_cast<int64_t>(tile.layout.blocks.size());
  if (t.spill.high <= t.spill.low || static_cast<int64_t>(t.spill.high - t.spill.low) > span) {
    bench.fail("%s: spill writes from 0x%" PRIx64 " to 0x%" PRIx64 " do not form one tile area of %" PRId64 " bytes",
               job.label.c_str(), t.spill.low, t.spill.high, span);
    return;
  }
  std::vector<uint8_t> area(static_cast<size_t>(span));
  t.memory.read(t.spill.low, area.data(), area.size());

  // tile-component inputs of the reference: level shift, the standard's real ICT
  const model::ImageGeometry image = model::config_geometry(job.config);
  const int bits = job.planes[0].bits;
  const unsigned levels = job.config.levels();
  const std::string base = std::string("/tmp/top_lossy_") + std::to_string(getpid()) + "_" +
                           std::to_string(sim.seed()) + "_coefficients";
  {
    std::ofstream batch(base + ".in");
    for (size_t c = 0; c < job.planes.size(); ++c) {
      const model::Rect area_c = image.component_area(static_cast<int>(c));
      batch << "tile c" << c << " " << area_c.x0 << " " << area_c.y0 << " " << area_c.x1 << " " << area_c.y1 << " "
            << levels << "\n";
      batch.precision(17);
      for (int64_t y = 0; y < area_c.height(); ++y) {
        for (int64_t x = 0; x < area_c.width(); ++x) {
          const size_t i = static_cast<size_t>(y * area_c.width() + x);
          const double shift = std::ldexp(1.0, bits - 1);
          double value = job.planes[c].samples[i] - shift;
          if (job.config.mct() == 2) {
            const double red = job.planes[0].samples[i] - shift;
            const double green = job.planes[1].samples[i] - shift;
            const double blue = job.planes[2].samples[i] - shift;
            value = c == 0   ? 0.299 * red + 0.587 * green + 0.114 * blue
                    : c == 1 ? -0.16875 * red - 0.33126 * green + 0.5 * blue
                             : 0.5 * red - 0.41869 * green - 0.08131 * blue;
          }
          batch << (x ? " " : "") << value;
        }
        batch << "\n";
      }
    }
  }
  const std::string command = "python3 dv/gen/dwt97.py --batch '" + base + ".in' --out '" + base + ".out'";
  if (std::system(command.c_str()) != 0) {
    bench.fail("%s: %s failed", job.label.c_str(), command.c_str());
    return;
  }

  // reference subbands by component, resolution and band
  std::map<std::tuple<int, int, int>, std::pair<model::Rect, std::vector<double>>> reference;
  {
    std::ifstream answer(base + ".out");
    std::string line;
    int component = -1;
    while (std::getline(answer, line)) {
      std::istringstream words(line);
      std::string tag;
      words >> tag;
      if (tag == "tile") {
        std::string name;
        words >> name;
        component = std::atoi(name.c_str() + 1);
        continue;
      }
      if (tag != "subband") continue;
      int resolution = 0;
      int level = 0;
      std::string band_name;
      model::Rect rect;
      words >> resolution >> band_name >> level >> rect.x0 >> rect.y0 >> rect.x1 >> rect.y1;
      const int band = band_name == "LL" ? 0 : band_name == "HL" ? 1 : band_name == "LH" ? 2 : 3;
      std::vector<double> values;
      for (int64_t y = 0; y < rect.height(); ++y) {
        std::getline(answer, line);
        std::istringstream row(line);
        double value = 0;
        while (row >> value) values.push_back(value);
      }
      reference[{component, resolution, band}] = {rect, values};
    }
  }
  for (const char* suffix : {".in", ".out"}) std::remove((base + suffix).c_str());

  // every coefficient of every block against the reference in 18-bit word units
  const double scale = std::ldexp(1.0, 14 - bits);
  int64_t checked = 0;
  int64_t worst = 0;
  int64_t clipped = 0;
  for (size_t b = 0; b < tile.layout.blocks.size(); ++b) {
    const model::LayoutBlock& block = tile.layout.blocks[b];
    const auto found = reference.find({block.component, block.resolution, static_cast<int>(block.band)});
    if (found == reference.end()) {
      bench.fail("%s: no reference subband for block %zu", job.label.c_str(), b);
      return;
    }
    const model::Rect& rect = found->second.first;
    const std::vector<double>& values = found->second.second;
    const uint8_t* words = area.data() + b * static_cast<size_t>(region);
    const int64_t width = block.area.width();
    for (int64_t i = 0; i < block.area.area(); ++i) {
      const size_t group = static_cast<size_t>(i / 64) * 144;
      const unsigned first_bit = static_cast<unsigned>(18 * (i % 64));
      uint32_t word = 0;
      for (unsigned k = 0; k < 18; ++k) {
        const unsigned bit = first_bit + k;
        word |= static_cast<uint32_t>((words[group + bit / 8] >> (bit % 8)) & 1u) << k;
      }
      const int64_t magnitude = (word >> 1) & 0xffff;
      const int64_t seen = (word >> 17) ? -magnitude : magnitude;
      const int64_t x = block.area.x0 + i % width;
      const int64_t y = block.area.y0 + i / width;
      const double ideal = values[static_cast<size_t>((y - rect.y0) * rect.width() + (x - rect.x0))] * scale;
      if (magnitude == 0xffff && std::fabs(ideal) >= 65535) {
        ++clipped;
        continue;
      }
      const int64_t error = static_cast<int64_t>(std::ceil(std::fabs(static_cast<double>(seen) - ideal) - 1e-9));
      worst = std::max(worst, error);
      if (error > 2)
        sim.check(false, "%s: component %d resolution %d %s (%" PRId64 ", %" PRId64 "): %" PRId64 ", reference %.3f",
                  job.label.c_str(), block.component, block.resolution, model::band_name(block.band), x, y, seen,
                  ideal);
      ++checked;
    }
  }
  std::printf("coefficients %s: %" PRId64 " coefficients, worst %" PRId64 " LSB from dv/gen/dwt97.py, %" PRId64
              " clipped (target 2 LSB, make test-full TESTS=top_lossy_targets)\n",
              job.label.c_str(), checked, worst, clipped);
  std::fflush(stdout);
}

// Coefficient accuracy and the corner cases, on seed 1
void targets(Context& t, const std::string& peak_folder) {
  Bench& bench = t.bench;
  fj::Sim<Top>& sim = t.sim;

  if (sim.seed() == 1) {
    // one frame per kind with the identity steps
    const LossyCase identity_cases[] = {
        {"testsrc2_96x64_rgb8", Kind::kIct, 5, false, Steps::kIdentity, 4, 1},
        {"mandelbrot_96x64_rgb10", Kind::kPlain, 3, true, Steps::kIdentity, 4, 1},
        {"zoneplate_97x65_yuv422_10", Kind::k422, 4, false, Steps::kIdentity, 4, 1},
        {"flatdev_97x65_gray10", Kind::kGray, 5, true, Steps::kIdentity, 4, 1},
    };
    for (const LossyCase& lossy : identity_cases) {
      if (bench.failed()) return;
      ThresholdTrack track = settled_track(bench, lossy);
      FrameJob job = prepare_lossy(bench, lossy, track);
      t.spill.arm();
      bench.run_one(job);
      t.spill.disarm();
      if (!bench.failed()) check_coefficients(t, job);
    }

    // a step that forces clipping
    {
      const LossyCase lossy{"lines_131x77_gray8", Kind::kGray, 1, false, Steps::kClip, 4, 1};
      ThresholdTrack track = settled_track(bench, lossy);
      FrameJob job = prepare_lossy(bench, lossy, track);
      sim.check(job.expected.clipped > 0, "model: GUARD 0 on one-pixel lines should clip");
      bench.run_one(job);
    }

    // pure noise at 10:1, then a budget below the headers
    for (const LossyCase& lossy : {LossyCase{"noise_128x96_rgb12", Kind::kIct, 5, false, Steps::kWeighted, 10, 1},
                                   LossyCase{"noise_96x64_gray8", Kind::kGray, 2, true, Steps::kFlat, 10, 1}}) {
      ThresholdTrack track = settled_track(bench, lossy);
      bench.run_one(prepare_lossy(bench, lossy, track));
    }
    ThresholdTrack track;
    {
      model::EncoderConfig config = lossy_config(
          bench.frame("testsrc2_96x64_rgb8"), {"testsrc2_96x64_rgb8", Kind::kIct, 5, false, Steps::kWeighted, 10, 1});
      config.set_budget(100);
      config.at(FJ_CFG_THRESHOLD) = track.next_word();
      FrameJob job = bench.prepare("testsrc2_96x64_rgb8", config, "budget below the headers", kChannel);
      track.record(job.expected, config.budget());
      sim.check(job.expected.status == model::FrameStatus::kBudget, "model: budget 100 should give BUDGET");
      bench.run_one(job);
    }

    // all-zero blocks beside 16-plane blocks
    {
      const model::Frame& peak = bench.frame(peak_folder, "peak_256x128_rgb12");
      const LossyCase lossy{"peak_256x128_rgb12", Kind::kPlain, 5, true, Steps::kIdentity, 4, 1};
      model::EncoderConfig config = lossy_config(peak, lossy);
      config.at(FJ_CFG_THRESHOLD) = track.next_word();
      FrameJob job = bench.prepare(peak, "peak_256x128_rgb12", config, "zero blocks beside 16-plane blocks", kChannel);
      track.record(job.expected, config.budget());
      int most = 0;
      int zero = 0;
      for (const model::EncodedBlock& block : job.expected.tiles.at(0).blocks) {
        most = std::max(most, block.planes);
        zero += block.planes == 0;
      }
      sim.check(most == 16 && zero > 0, "peak frame: the model's blocks reach %d planes with %d all-zero blocks", most,
                zero);
      job.decode = DecodeCheck::kReconstruction;
      std::string error;
      if (!model::decode_codestream(job.expected.codestream, job.config, &job.reconstruction, &error))
        bench.fail("peak frame: model reconstruction: %s", error.c_str());
      bench.run_one(job);
    }
  }
}

// Fill and quality on runs of one frame at each of the given ratios
void figures(Context& t, LossyCase lossy, const std::vector<double>& ratios) {
  Bench& bench = t.bench;
  fj::Sim<Top>& sim = t.sim;
  for (double ratio : ratios) {
    lossy.ratio = ratio;
    const std::string name = lossy.label();
    ThresholdTrack track = settled_track(bench, lossy);
    std::vector<FrameJob> jobs;
    for (unsigned n = 0; n < kStreamFrames; ++n) {
      FrameJob job = prepare_lossy(bench, lossy, track);
      job.label += " #" + std::to_string(n);
      jobs.push_back(job);
    }
    const size_t first_result = bench.results().size();
    bench.run_stream(jobs);
    if (bench.failed()) return;

    double fill = 0;
    double gap = 0;
    unsigned counted = 0;
    for (size_t r = first_result + kSettleFrames; r < bench.results().size(); ++r) {
      const FrameResult& result = bench.results()[r];
      const FrameJob& job = jobs[r - first_result];
      std::vector<model::Plane> decoded;
      std::string error;
      if (!model::decode_codestream(result.codestream, job.config, &decoded, &error)) {
        bench.fail("%s: reconstruction of the codestream seen: %s", job.label.c_str(), error.c_str());
        return;
      }
      const double seen = psnr(job.planes, decoded);
      const model::PcrdResult best = optimal_truncation(job.config, job.planes, result.length);
      std::printf("quality %s: %u of %u bytes, %.3f dB, post-compression optimum %.3f dB at %" PRId64 " bytes\n",
                  job.label.c_str(), result.length, result.budget, seen, best.psnr, best.bytes);
      std::fflush(stdout);
      fill += static_cast<double>(result.length) / result.budget;
      gap += std::isinf(best.psnr) && std::isinf(seen) ? 0 : best.psnr - seen;
      ++counted;
    }
    sim.check(counted == kStreamFrames - kSettleFrames, "%s: %u settled frames", name.c_str(), counted);
    if (counted == 0) return;
    fill /= counted;
    gap /= counted;
    const std::string target = std::string("make test-full TESTS=") + sim.test();
    const bool whole = fits_whole(jobs.front().config, jobs.front().planes);
    std::printf("rate %s: mean fill %.2f%% of budget over frames %u to %u of %u (target %.0f%% at 10:1, %s)%s\n",
                name.c_str(), 100 * fill, kSettleFrames + 1, kStreamFrames, kStreamFrames, 100 * kFillTarget,
                target.c_str(), whole ? ", every pass fits the budget, so the fill is not held to the target" : "");
    std::printf("quality %s: mean PSNR %.3f dB below the post-compression optimum over frames %u to %u "
                "(target %.1f dB, %s)\n",
                name.c_str(), gap, kSettleFrames + 1, kStreamFrames, kPsnrGapTarget,
                target.c_str());
    std::fflush(stdout);
    if (ratio == 10 && !whole)
      sim.check(fill >= kFillTarget, "%s: mean fill %.2f%% misses %.0f%%", name.c_str(), 100 * fill,
                100 * kFillTarget);
    sim.check(gap <= kPsnrGapTarget, "%s: PSNR %.3f dB below the optimum misses %.1f dB", name.c_str(), gap,
              kPsnrGapTarget);
  }
}

}  // namespace

int main(int argc, char** argv) {
  fj::Sim<Top> sim("top_lossy", argc, argv, 40000000);
  std::string folder = "dv/tests/cases/frames";
  std::string peak_folder = "dv/tests/cases/peak";
  sim.plusarg("frames", folder);
  sim.plusarg("peak", peak_folder);
  uint64_t short_only = 0;
  sim.plusarg("short", short_only);
  uint64_t ratio = 0;
  sim.plusarg("ratio", ratio);
  std::vector<double> ratios{4, 10, 20};
  if (ratio != 0) ratios = {static_cast<double>(ratio)};

  Rig rig(sim);
  SpillWatch spill(sim.top());
  sim.add(spill);
  sim.reset(10);

  Bench bench(sim, rig.memory, rig.axil, folder);
  Context context{sim, rig.memory, rig.axil, rig.watch, spill, bench};
  bench.start();

  const std::string test = sim.test();
  if (short_only != 0 || test == "top_lossy_short") {
    short_case(context);
  } else if (test == "top_lossy") {
    matrix(context, folder);
  } else if (test == "top_lossy_targets" || test == "top_lossy_figures") {
    if (test == "top_lossy_targets") targets(context, peak_folder);
    const std::vector<std::string> frames = test == "top_lossy_targets" ? figure_frames() : large_figure_frames();
    const std::string name = frames[(sim.seed() - 1) % frames.size()];
    figures(context, {name, figure_kind(bench.frame(name)), 5, false, Steps::kFine, 0, 1}, ratios);
  } else if (test == "top_lossy_tiles") {
    // A noise tile beside a flat tile, where the frame's allotment must let the noise tile take
    // nearly the whole budget
    bench.add_frame(noise_beside_flat(bench.frame("noise_352x288_gray12"), 256, 128));
    figures(context, {"noise_beside_flat_256x128", Kind::kGray, 5, false, Steps::kFine, 0, 1, 0, 0, 128, 128}, {10});
  } else {
    sim.error("unknown test %s", test.c_str());
  }

  bench.report();
  return sim.finish();
}
