// fj_dwt against the integer 5/3 model and the double-precision 9/7 model: every coefficient of every
// subband, markers and order
#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <fstream>
#include <memory>
#include <sstream>
#include <string>
#include <unistd.h>
#include <vector>

#include "Vfj_dwt_tb.h"
#include "fj_model_dwt.h"
#include "fj_model_frame.h"
#include "sim.h"
#include "verilated.h"

namespace {

namespace model = ::fj::model;
using Top = Vfj_dwt_tb;
using fj::Rng;
using fj::Tick;

// Values and widths of fj_pkg
enum Format : unsigned { kFormatMono = 0, kFormatYuv444 = 1, kFormatYuv422 = 2 };
enum Mct : unsigned { kMctNone = 0, kMctRct = 1 };
enum Filter : unsigned { kFilter53 = 0, kFilter97 = 1 };
constexpr unsigned kSampleW = 22;
// 9/7 samples come with 18 - B fractional bits and leave with 14 - B
constexpr int kLiftBits = 18;
constexpr unsigned kClipBit = 6;  // events_t, LSB first: done, config, budget, axi, ring, overflow, clip
constexpr int kCoefBits = 14;
// Accuracy bound of the 9/7 coefficients against double-precision lifting, in LSB
constexpr double kTolerance97 = 2.0;
const char* const kModel97 = "dv/gen/dwt97.py";
constexpr unsigned kCoefW = 18;
constexpr int kMaxLevels = 5;
constexpr int64_t kCoordLimit = 1 << 13;

int32_t sign_extend(uint64_t value, unsigned width) {
  const uint64_t sign = 1ull << (width - 1);
  value &= (sign << 1) - 1;
  return static_cast<int32_t>(static_cast<int64_t>(value ^ sign) - static_cast<int64_t>(sign));
}

uint32_t field(int64_t value, unsigned width) { return static_cast<uint32_t>(value) & ((1u << width) - 1); }

template <std::size_t N>
std::vector<uint32_t> wide_words(const VlWide<N>& signal) {
  std::vector<uint32_t> words(N);
  for (std::size_t i = 0; i < N; ++i) words[i] = signal[i];
  return words;
}

const char* band_text(unsigned band) {
  static const char* names[4] = {"LL", "HL", "LH", "HH"};
  return names[band & 3];
}

enum class Pattern { Random, Extremes, Checker, ZonePlate, Ramp, Flat };

const char* pattern_text(Pattern pattern) {
  switch (pattern) {
    case Pattern::Random: return "random";
    case Pattern::Extremes: return "extremes";
    case Pattern::Checker: return "checker";
    case Pattern::ZonePlate: return "zone plate";
    case Pattern::Ramp: return "ramp";
    case Pattern::Flat: return "flat";
  }
  return "?";
}

// What the test asks for, in reference-grid terms
struct TileSpec {
  int64_t x0 = 0;
  int64_t y0 = 0;
  int64_t width = 1;
  int64_t height = 1;
  Format format = kFormatMono;
  int levels = 5;
  Pattern pattern = Pattern::Random;
  int bits = 8;  // signed range of the samples; 13 is the RCT chroma range of 12-bit input
  Filter filter = kFilter53;
  int overdrive = 0;  // 9/7 words shifted this much further, beyond the range of a B-bit sample
};

struct SampleBeat {
  int32_t sample[2];
  bool second_valid;
  uint8_t component;
  bool line_first;
  bool line_last;
  bool tile_last;
};

struct BandCursor {
  const model::SubbandCoefficients* band = nullptr;
  const std::vector<double>* real = nullptr;  // 9/7 values in sample units, raster order
  int level = 0;
  int64_t width = 0;
  int64_t height = 0;
  int64_t next = 0;  // coefficients delivered, raster order
};

struct Tile {
  TileSpec spec;
  std::string name;
  unsigned channel = 0;
  unsigned context = 0;
  unsigned tile_index = 0;
  bool first_tile = false;
  bool last_tile = false;
  unsigned mct = kMctNone;
  unsigned block_32 = 0;
  unsigned depth = 8;
  int64_t image_x0 = 0;
  int64_t image_y0 = 0;
  uint32_t plane_addr[3] = {0, 0, 0};
  uint32_t plane_stride[3] = {0, 0, 0};
  uint32_t coef_base = 0;
  uint32_t coded_base = 0;

  std::vector<model::SampleArray> planes;
  std::vector<model::Decomposition> expected;
  int64_t saturations = 0;  // 9/7 words that the fixed-point model saturates, so CLIP is expected
  std::vector<std::vector<double>> expected97;  // by cursor slot
  bool solved = false;
  std::vector<SampleBeat> beats;
  uint64_t samples = 0;
  uint64_t coef_beats = 0;

  // what happened to it
  bool presented = false;
  bool accepted = false;
  bool tile_out_seen = false;
  bool complete = false;
  std::vector<uint32_t> command_bits;
  size_t beats_sent = 0;
  uint64_t coef_beats_seen = 0;
  std::vector<BandCursor> cursors;  // indexed by cursor_slot()
  uint64_t accept_cycle = 0;
  uint64_t first_sample_cycle = 0;
  uint64_t last_sample_cycle = 0;
  uint64_t last_coef_cycle = 0;
  unsigned clip_events = 0;

  unsigned components() const { return spec.format == kFormatMono ? 1 : 3; }
};
using TilePtr = std::shared_ptr<Tile>;

size_t cursor_slot(unsigned component, unsigned resolution, unsigned band) {
  const unsigned slot = resolution == 0 ? 0 : 1 + 3 * (resolution - 1) + (band - 1);
  return component * 16 + slot;
}

model::Rect component_rect(const TileSpec& spec, unsigned component) {
  const int64_t xr = (spec.format == kFormatYuv422 && component > 0) ? 2 : 1;
  return model::Rect{model::ceil_div(spec.x0, xr), spec.y0, model::ceil_div(spec.x0 + spec.width, xr),
                     spec.y0 + spec.height};
}

void fill_plane(model::SampleArray& plane, const TileSpec& spec, Rng& rng) {
  const int32_t high = (1 << (spec.bits - 1)) - 1;
  const int32_t low = -(1 << (spec.bits - 1));
  const model::Rect& area = plane.area;
  const double cx = (area.x0 + area.x1) / 2.0 + rng.below(7);
  const double cy = (area.y0 + area.y1) / 2.0 + rng.below(7);
  const double reach = std::max<double>(8.0, std::max(area.width(), area.height()));
  for (int64_t y = area.y0; y < area.y1; ++y) {
    for (int64_t x = area.x0; x < area.x1; ++x) {
      int32_t value = 0;
      switch (spec.pattern) {
        case Pattern::Random:
          value = low + static_cast<int32_t>(rng.below(uint64_t(high) - low + 1));
          break;
        case Pattern::Extremes:
          value = rng.chance(0.5) ? high : low;
          break;
        case Pattern::Checker:
          value = ((x + y) & 1) ? high : low;
          break;
        case Pattern::ZonePlate: {
          // frequency grows with the radius and reaches the Nyquist rate at r = reach
          const double r2 = (x - cx) * (x - cx) + (y - cy) * (y - cy);
          const double phase = M_PI * r2 / (2.0 * reach);
          value = static_cast<int32_t>(std::lround(high * std::cos(phase)));
          break;
        }
        case Pattern::Ramp:
          value = low + static_cast<int32_t>((x * 37 + y * 11) % (int64_t(high) - low + 1));
          break;
        case Pattern::Flat:
          value = high * 3 / 4;
          break;
      }
      plane.at(x, y) = std::min(high, std::max(low, value));
    }
  }
}

TilePtr make_tile(const TileSpec& spec, Rng& rng, const std::string& note = "") {
  auto tile = std::make_shared<Tile>();
  tile->spec = spec;
  const unsigned components = tile->components();

  // every field that fj_dwt only passes on gets a random value
  tile->channel = static_cast<unsigned>(rng.below(8));
  tile->context = static_cast<unsigned>(rng.below(2));
  tile->tile_index = static_cast<unsigned>(rng.below(1 << 16));
  tile->first_tile = rng.chance(0.5);
  tile->last_tile = rng.chance(0.5);
  tile->mct = (spec.format == kFormatYuv444 && rng.chance(0.5)) ? kMctRct : kMctNone;
  tile->block_32 = static_cast<unsigned>(rng.below(2));
  tile->depth = static_cast<unsigned>(std::min(12, std::max(8, spec.bits)));
  if (spec.filter == kFilter97 && (spec.bits < 8 || spec.bits > 12)) {
    std::fprintf(stderr, "dwt: 9/7 tile of %d bits\n", spec.bits);
    std::abort();
  }
  tile->image_x0 = static_cast<int64_t>(rng.below(static_cast<uint64_t>(spec.x0 + 1)));
  tile->image_y0 = static_cast<int64_t>(rng.below(static_cast<uint64_t>(spec.y0 + 1)));
  for (int c = 0; c < 3; ++c) {
    tile->plane_addr[c] = static_cast<uint32_t>(rng.next());
    tile->plane_stride[c] = static_cast<uint32_t>(rng.below(1 << 16));
  }
  tile->coef_base = static_cast<uint32_t>(rng.next());
  tile->coded_base = static_cast<uint32_t>(rng.next());

  char text[200];
  std::snprintf(text, sizeof(text), "%s%s %" PRId64 "x%" PRId64 " at (%" PRId64 ",%" PRId64 ") %s NL=%d %s %d-bit",
                note.empty() ? "" : (note + " ").c_str(), spec.filter == kFilter97 ? "9/7" : "5/3", spec.width,
                spec.height, spec.x0, spec.y0,
                spec.format == kFormatMono ? "mono" : spec.format == kFormatYuv444 ? "4:4:4" : "4:2:2", spec.levels,
                pattern_text(spec.pattern), spec.bits);
  tile->name = text;

  const int fraction = spec.filter == kFilter97 ? kLiftBits - spec.bits + spec.overdrive : 0;
  const bool fixed_point = spec.filter == kFilter97 && spec.overdrive > 0;
  for (unsigned c = 0; c < components; ++c) {
    model::SampleArray plane(component_rect(spec, c));
    fill_plane(plane, spec, rng);
    if (spec.filter == kFilter53) tile->expected.push_back(model::forward_53(plane, spec.levels));
    // CLIP of every 9/7 tile follows the fixed-point model's saturations. Words beyond the sample
    // range saturate, which only that model does, so it also gives their coefficients.
    if (spec.filter == kFilter97) {
      model::SampleArray words = plane;
      for (int32_t& value : words.values) value = model::saturate(value * (int64_t{1} << fraction), kSampleW);
      model::Decomposition decomposition = model::forward_97(words, spec.levels);
      tile->saturations += decomposition.saturated;
      if (fixed_point) tile->expected.push_back(std::move(decomposition));
    }
    tile->planes.push_back(std::move(plane));
  }

  // line y of components 0, 1, 2, two samples a beat
  for (int64_t y = spec.y0; y < spec.y0 + spec.height; ++y) {
    for (unsigned c = 0; c < components; ++c) {
      const model::SampleArray& plane = tile->planes[c];
      const model::Rect& area = plane.area;
      for (int64_t x = area.x0; x < area.x1; x += 2) {
        SampleBeat beat{};
        beat.second_valid = x + 1 < area.x1;
        const int64_t scale = int64_t{1} << fraction;
        beat.sample[0] = model::saturate(plane.at(x, y) * scale, kSampleW);
        beat.sample[1] = beat.second_valid ? model::saturate(plane.at(x + 1, y) * scale, kSampleW)
                                           : static_cast<int32_t>(rng.below(1 << 12));
        beat.component = static_cast<uint8_t>(c);
        beat.line_first = x == area.x0;
        beat.line_last = x + 2 >= area.x1;
        beat.tile_last = false;
        tile->beats.push_back(beat);
        tile->samples += beat.second_valid ? 2 : 1;
      }
    }
  }
  tile->beats.back().tile_last = true;

  tile->cursors.resize(3 * 16);
  if (spec.filter == kFilter97 && !fixed_point) return tile;  // the cursors come with the 9/7 model's answer
  tile->solved = true;
  for (unsigned c = 0; c < components; ++c) {
    for (const model::SubbandCoefficients& band : tile->expected[c].subbands) {
      BandCursor& cursor =
          tile->cursors[cursor_slot(c, static_cast<unsigned>(band.resolution), static_cast<unsigned>(band.band))];
      cursor.band = &band;
      cursor.width = band.values.width();
      cursor.height = band.values.height();
      tile->coef_beats += static_cast<uint64_t>(cursor.height * ((cursor.width + 1) / 2));
    }
  }
  return tile;
}

// Runs the NumPy 9/7 model once on every tile-component of the tiles not yet solved
bool solve_97(const std::vector<TilePtr>& tiles, std::string& problem) {
  std::vector<Tile*> pending;
  for (const TilePtr& tile : tiles)
    if (!tile->solved && tile->spec.filter == kFilter97) pending.push_back(tile.get());
  if (pending.empty()) return true;

  const char* folder = std::getenv("TMPDIR");
  std::string base = std::string(folder && *folder ? folder : "/tmp") + "/dwt_unit_XXXXXX";
  std::vector<char> name(base.begin(), base.end());
  name.push_back('\0');
  const int handle = mkstemp(name.data());
  if (handle < 0) {
    problem = "no temporary file for the 9/7 model";
    return false;
  }
  close(handle);
  const std::string request = name.data();
  const std::string answer = request + ".out";
  {
    std::ofstream out(request);
    for (size_t t = 0; t < pending.size(); ++t) {
      for (size_t c = 0; c < pending[t]->planes.size(); ++c) {
        const model::SampleArray& plane = pending[t]->planes[c];
        const model::Rect& area = plane.area;
        out << "tile " << t << "." << c << " " << area.x0 << " " << area.y0 << " " << area.x1 << " " << area.y1 << " "
            << pending[t]->spec.levels << "\n";
        for (int64_t y = area.y0; y < area.y1; ++y) {
          for (int64_t x = area.x0; x < area.x1; ++x) out << (x == area.x0 ? "" : " ") << plane.at(x, y);
          out << "\n";
        }
      }
    }
  }
  const std::string command =
      std::string("python3 ") + kModel97 + " --batch " + request + " --out " + answer + " > " + answer + ".log 2>&1";
  const int status = std::system(command.c_str());
  std::ifstream in(answer);
  if (status != 0 || !in) {
    problem = "the 9/7 model failed (" + command + ")";
    return false;
  }

  std::string line;
  Tile* tile = nullptr;
  unsigned component = 0;
  while (std::getline(in, line)) {
    std::istringstream words(line);
    std::string kind;
    words >> kind;
    if (kind == "tile") {
      std::string id;
      words >> id;
      const size_t dot = id.find('.');
      tile = pending.at(std::stoul(id.substr(0, dot)));
      component = static_cast<unsigned>(std::stoul(id.substr(dot + 1)));
    } else if (kind == "subband" && tile) {
      int resolution = 0;
      int level = 0;
      std::string band_name;
      int64_t x0 = 0, y0 = 0, x1 = 0, y1 = 0;
      words >> resolution >> band_name >> level >> x0 >> y0 >> x1 >> y1;
      const unsigned band = band_name == "LL" ? 0 : band_name == "HL" ? 1 : band_name == "LH" ? 2 : 3;
      const size_t slot = cursor_slot(component, static_cast<unsigned>(resolution), band);
      if (tile->expected97.size() < tile->cursors.size()) tile->expected97.resize(tile->cursors.size());
      std::vector<double>& values = tile->expected97[slot];
      for (int64_t y = y0; y < y1; ++y) {
        std::getline(in, line);
        std::istringstream row(line);
        double value = 0;
        while (row >> value) values.push_back(value);
      }
      BandCursor& cursor = tile->cursors[slot];
      cursor.level = level;
      cursor.width = x1 > x0 ? x1 - x0 : 0;
      cursor.height = y1 > y0 ? y1 - y0 : 0;
      if (static_cast<int64_t>(values.size()) != cursor.width * cursor.height) {
        problem = "the 9/7 model answered a subband of the wrong size";
        return false;
      }
      tile->coef_beats += static_cast<uint64_t>(cursor.height * ((cursor.width + 1) / 2));
    }
  }
  for (Tile* done : pending) {
    for (size_t slot = 0; slot < done->expected97.size(); ++slot)
      if (done->cursors[slot].width * done->cursors[slot].height > 0) done->cursors[slot].real = &done->expected97[slot];
    done->solved = true;
  }
  std::remove(request.c_str());
  std::remove(answer.c_str());
  std::remove((answer + ".log").c_str());
  return true;
}

// Worst 9/7 error per level (0 to 5) and input depth (8 to 12), in LSB of the coefficient
struct ErrorTable {
  double worst[6][5] = {};
  uint64_t count[6][5] = {};

  void add(int level, int bits, double error) {
    double& slot = worst[level][bits - 8];
    slot = std::max(slot, error);
    ++count[level][bits - 8];
  }

  void print() const {
    for (int level = 0; level <= 5; ++level)
      for (int bits = 8; bits <= 12; ++bits)
        if (count[level][bits - 8])
          std::printf("dwt 9/7 error: level %d, %d-bit input: worst %.3f LSB over %" PRIu64 " coefficients\n", level,
                      bits, worst[level][bits - 8], count[level][bits - 8]);
  }
};

struct Traffic {
  double tile_gap = 0.0;
  double sample_gap = 0.0;
  double coef_stall = 0.0;
  double tile_out_stall = 0.0;
  bool wait_for_accept = false;  // samples only once the command is taken
};

// Tile commands and sample beats into fj_dwt
class Source : public fj::Agent {
 public:
  Source(Top& top, Rng rng) : top_(top), rng_(rng) {}

  Traffic traffic;
  std::vector<TilePtr> accepted;  // since the last reset, in order
  uint64_t samples_taken = 0;
  uint64_t last_progress = 0;

  void push(const TilePtr& tile) {
    commands_.push_back(tile);
    sample_tiles_.push_back(tile);
  }
  bool idle() const { return commands_.empty() && sample_tiles_.empty(); }

  void drive(const Tick& tick) override {
    if (tick.in_reset) {
      // offer garbage, which must not be taken
      top_.tile_in_valid = rng_.chance(0.7);
      top_.sample_valid = rng_.chance(0.7);
      top_.sample_first = field(static_cast<int64_t>(rng_.next()), kSampleW);
      top_.sample_tile_last = rng_.chance(0.5);
      set_junk_command();
      command_shown_ = false;
      sample_shown_ = false;
      return;
    }

    if (!command_shown_ && !commands_.empty() && !rng_.chance(traffic.tile_gap)) command_shown_ = true;
    top_.tile_in_valid = command_shown_;
    if (command_shown_) {
      Tile& tile = *commands_.front();
      tile.presented = true;
      set_command(tile);
    } else {
      set_junk_command();
    }

    if (!sample_shown_ && !sample_tiles_.empty()) {
      const Tile& tile = *sample_tiles_.front();
      const bool allowed = traffic.wait_for_accept ? tile.accepted : tile.presented;
      if (allowed && !rng_.chance(traffic.sample_gap)) sample_shown_ = true;
    }
    top_.sample_valid = sample_shown_;
    if (sample_shown_) {
      const Tile& tile = *sample_tiles_.front();
      const SampleBeat& beat = tile.beats[tile.beats_sent];
      top_.sample_first = field(beat.sample[0], kSampleW);
      top_.sample_second = field(beat.sample[1], kSampleW);
      top_.sample_second_valid = beat.second_valid;
      top_.sample_component = beat.component;
      top_.sample_line_first = beat.line_first;
      top_.sample_line_last = beat.line_last;
      top_.sample_tile_last = beat.tile_last;
    } else {
      // junk between beats, which must not be taken
      top_.sample_first = field(static_cast<int64_t>(rng_.next()), kSampleW);
      top_.sample_second = field(static_cast<int64_t>(rng_.next()), kSampleW);
      top_.sample_second_valid = rng_.chance(0.5);
      top_.sample_component = static_cast<unsigned>(rng_.below(4));
      top_.sample_line_first = rng_.chance(0.5);
      top_.sample_line_last = rng_.chance(0.5);
      top_.sample_tile_last = rng_.chance(0.5);
    }
  }

  void commit(const Tick& tick) override {
    if (tick.in_reset) return;
    if (top_.tile_in_valid && top_.tile_in_ready) {
      TilePtr tile = commands_.front();
      commands_.pop_front();
      tile->accepted = true;
      tile->accept_cycle = tick.cycle;
      tile->command_bits = wide_words(top_.tile_in_bits);
      accepted.push_back(tile);
      command_shown_ = false;
      last_progress = tick.cycle;
    }
    if (top_.sample_valid && top_.sample_ready) {
      Tile& tile = *sample_tiles_.front();
      const SampleBeat& beat = tile.beats[tile.beats_sent];
      if (tile.beats_sent == 0) tile.first_sample_cycle = tick.cycle;
      samples_taken += beat.second_valid ? 2 : 1;
      if (++tile.beats_sent == tile.beats.size()) {
        tile.last_sample_cycle = tick.cycle;
        sample_tiles_.pop_front();
      }
      sample_shown_ = false;
      last_progress = tick.cycle;
    }
  }

  void reset() override {
    commands_.clear();
    sample_tiles_.clear();
    accepted.clear();
    command_shown_ = false;
    sample_shown_ = false;
  }

 private:
  void set_junk_command() {
    top_.tile_in_format = static_cast<unsigned>(rng_.below(4));
    top_.tile_in_levels = static_cast<unsigned>(rng_.below(8));
    top_.tile_in_x0 = field(static_cast<int64_t>(rng_.next()), 13);
    top_.tile_in_y0 = field(static_cast<int64_t>(rng_.next()), 13);
    top_.tile_in_x1 = field(static_cast<int64_t>(rng_.next()), 13);
    top_.tile_in_y1 = field(static_cast<int64_t>(rng_.next()), 13);
    top_.tile_in_filter = rng_.chance(0.5);
  }

  void set_command(const Tile& tile) {
    const TileSpec& spec = tile.spec;
    top_.tile_in_channel = tile.channel;
    top_.tile_in_context = tile.context;
    top_.tile_in_tile_index = tile.tile_index;
    top_.tile_in_first_tile = tile.first_tile;
    top_.tile_in_last_tile = tile.last_tile;
    top_.tile_in_format = spec.format;
    top_.tile_in_mct = tile.mct;
    top_.tile_in_filter = spec.filter;
    top_.tile_in_levels = static_cast<unsigned>(spec.levels);
    top_.tile_in_block_32 = tile.block_32;
    top_.tile_in_depth = tile.depth;
    top_.tile_in_x0 = field(spec.x0, 13);
    top_.tile_in_y0 = field(spec.y0, 13);
    top_.tile_in_x1 = field(spec.x0 + spec.width, 13);
    top_.tile_in_y1 = field(spec.y0 + spec.height, 13);
    top_.tile_in_image_x0 = field(tile.image_x0, 13);
    top_.tile_in_image_y0 = field(tile.image_y0, 13);
    top_.tile_in_plane_addr0 = tile.plane_addr[0];
    top_.tile_in_plane_addr1 = tile.plane_addr[1];
    top_.tile_in_plane_addr2 = tile.plane_addr[2];
    top_.tile_in_plane_stride0 = tile.plane_stride[0];
    top_.tile_in_plane_stride1 = tile.plane_stride[1];
    top_.tile_in_plane_stride2 = tile.plane_stride[2];
    top_.tile_in_coef_base = tile.coef_base;
    top_.tile_in_coded_base = tile.coded_base;
  }

  Top& top_;
  Rng rng_;
  std::deque<TilePtr> commands_;
  std::deque<TilePtr> sample_tiles_;
  bool command_shown_ = false;
  bool sample_shown_ = false;
};

// tile_out and coefficient beats out of fj_dwt, checked against the accepted tiles in order
class Sink : public fj::Agent {
 public:
  Sink(Top& top, fj::Checker& checker, Rng rng, const Traffic& traffic, std::vector<TilePtr>& accepted)
      : top_(top), checker_(checker), rng_(rng), traffic_(traffic), accepted_(accepted) {}

  ErrorTable errors;

  size_t tiles_done() const { return coef_tile_; }
  size_t tile_outs() const { return tile_out_next_; }
  uint64_t last_progress = 0;
  uint64_t beats = 0;
  uint64_t row_lasts = 0;
  uint64_t band_lasts = 0;
  uint64_t tile_lasts = 0;
  uint64_t single_beats = 0;
  uint64_t early_tile_outs = 0;  // taken before the previous tile's last coefficient

  void drive(const Tick& tick) override {
    (void)tick;
    top_.coef_ready = !rng_.chance(traffic_.coef_stall);
    top_.tile_out_ready = !rng_.chance(traffic_.tile_out_stall);
  }

  void commit(const Tick& tick) override {
    if (tick.in_reset) {
      // the first cycle of reset still shows the registers from before it
      if (tick.reset_cycles > 1)
        checker_.check(!top_.tile_in_ready && !top_.sample_ready && !top_.tile_out_valid && !top_.coef_valid,
                       "dwt: port active in reset (tile_in_ready=%d sample_ready=%d tile_out_valid=%d "
                       "coef_valid=%d)",
                       top_.tile_in_ready, top_.sample_ready, top_.tile_out_valid, top_.coef_valid);
      return;
    }
    // A tile's clip event comes after its tile_out and before the next one
    if (top_.event_valid) {
      checker_.check(top_.event_bits == 1u << kClipBit, "dwt: event bits 0x%02x, not clip alone",
                     unsigned(top_.event_bits));
      if (tile_out_next_ == 0 || tile_out_next_ > accepted_.size()) {
        checker_.error("dwt: clip event on channel %u with no tile out", unsigned(top_.event_channel));
      } else {
        Tile& tile = *accepted_[tile_out_next_ - 1];
        checker_.check(top_.event_channel == tile.channel, "dwt: tile %zu (%s): clip event on channel %u, not %u",
                       tile_out_next_ - 1, tile.name.c_str(), unsigned(top_.event_channel), tile.channel);
        ++tile.clip_events;
      }
    }
    if (top_.tile_out_valid && top_.tile_out_ready) take_tile_out(tick);
    if (top_.coef_valid && top_.coef_ready) take_coef(tick);
  }

  void reset() override {
    tile_out_next_ = 0;
    coef_tile_ = 0;
  }

 private:
  void take_tile_out(const Tick& tick) {
    last_progress = tick.cycle;
    if (tile_out_next_ >= accepted_.size()) {
      checker_.error("dwt: tile_out with no tile command taken");
      return;
    }
    Tile& tile = *accepted_[tile_out_next_];
    checker_.check(wide_words(top_.tile_out_bits) == tile.command_bits,
                   "dwt: tile_out of tile %zu (%s) differs from its command", tile_out_next_, tile.name.c_str());
    // one tile ahead of the coefficients at most
    checker_.check(tile_out_next_ <= coef_tile_ + 1,
                   "dwt: tile_out of tile %zu taken while tile %zu still has coefficients to come", tile_out_next_,
                   coef_tile_);
    tile.tile_out_seen = true;
    early_tile_outs += tile_out_next_ > coef_tile_;
    ++tile_out_next_;
  }

  void take_coef(const Tick& tick) {
    last_progress = tick.cycle;
    ++beats;
    if (coef_tile_ >= accepted_.size()) {
      checker_.error("dwt: extra coefficient beat (component %u resolution %u %s x %u y %u) with no tile taken",
                     top_.coef_component, top_.coef_resolution, band_text(top_.coef_band), top_.coef_x, top_.coef_y);
      return;
    }
    Tile& tile = *accepted_[coef_tile_];
    checker_.check(tile_out_next_ > coef_tile_, "dwt: tile %zu (%s): coefficient beat before its tile_out", coef_tile_,
                   tile.name.c_str());

    const unsigned component = top_.coef_component;
    const unsigned resolution = top_.coef_resolution;
    const unsigned band = top_.coef_band;
    const bool pair = top_.coef_pair;
    const bool row_last = top_.coef_row_end;
    const bool band_last = top_.coef_band_end;
    const bool tile_last = top_.coef_tile_end;
    row_lasts += row_last;
    band_lasts += band_last;
    tile_lasts += tile_last;
    single_beats += !pair;

    const bool known_band = component < tile.components() && resolution <= unsigned(tile.spec.levels) &&
                            (resolution == 0 ? band == 0 : band != 0);
    BandCursor* cursor = known_band ? &tile.cursors[cursor_slot(component, resolution, band)] : nullptr;
    if (!cursor || !(cursor->band || cursor->real) || cursor->next >= cursor->width * cursor->height) {
      checker_.error("dwt: tile %zu (%s): extra beat component %u resolution %u %s x %u y %u", coef_tile_,
                     tile.name.c_str(), component, resolution, band_text(band), top_.coef_x, top_.coef_y);
      if (tile_last) finish_tile(tile, tick);
      return;
    }

    const int64_t x = cursor->next % cursor->width;
    const int64_t y = cursor->next / cursor->width;
    const bool pair_expected = x + 1 < cursor->width;
    const int32_t first = sign_extend(top_.coef_first, kCoefW);
    const int32_t second = sign_extend(top_.coef_second, kCoefW);
    if (cursor->real) {
      check_97(tile, *cursor, component, resolution, band, x, y, first, pair_expected, second);
    } else {
      const model::SampleArray& values = cursor->band->values;
      const int32_t first_expected = values.at(values.area.x0 + x, values.area.y0 + y);
      const int32_t second_expected = pair_expected ? values.at(values.area.x0 + x + 1, values.area.y0 + y) : 0;
      checker_.check(first == first_expected && (!pair_expected || second == second_expected),
                     "dwt: tile %zu (%s) component %u resolution %u %s x %" PRId64 " y %" PRId64
                     ": expected %d %d, seen %d %d",
                     coef_tile_, tile.name.c_str(), component, resolution, band_text(band), x, y, first_expected,
                     second_expected, first, pair_expected ? second : 0);
    }
    cursor->next += pair_expected ? 2 : 1;
    ++tile.coef_beats_seen;
    const bool row_last_expected = x + (pair_expected ? 2 : 1) == cursor->width;
    const bool band_last_expected = cursor->next == cursor->width * cursor->height;
    const bool tile_last_expected = tile.coef_beats_seen == tile.coef_beats;

    checker_.check(top_.coef_x == x && top_.coef_y == y && pair == pair_expected,
                   "dwt: tile %zu (%s) component %u resolution %u %s (%" PRId64 "x%" PRId64
                   "): raster order expects x %" PRId64 " y %" PRId64
                   " second_valid %d, seen x %u y %u second_valid %d",
                   coef_tile_, tile.name.c_str(), component, resolution, band_text(band), cursor->width,
                   cursor->height, x, y, pair_expected, top_.coef_x, top_.coef_y, pair);
    checker_.check(row_last == row_last_expected && band_last == band_last_expected && tile_last == tile_last_expected,
                   "dwt: tile %zu (%s) component %u resolution %u %s x %" PRId64 " y %" PRId64
                   ": expected row_last %d band_last %d tile_last %d, seen %d %d %d",
                   coef_tile_, tile.name.c_str(), component, resolution, band_text(band), x, y, row_last_expected,
                   band_last_expected, tile_last_expected, row_last, band_last, tile_last);

    if (tile_last || tile_last_expected) finish_tile(tile, tick);
  }

  // Both coefficients of a 9/7 beat within the tolerance of the double-precision model
  void check_97(const Tile& tile, const BandCursor& cursor, unsigned component, unsigned resolution, unsigned band,
                int64_t x, int64_t y, int32_t first, bool pair, int32_t second) {
    const double scale = double(1 << (kCoefBits - tile.spec.bits));
    for (int k = 0; k < (pair ? 2 : 1); ++k) {
      const double expected = (*cursor.real)[static_cast<size_t>(y * cursor.width + x + k)] * scale;
      const int32_t seen = k == 0 ? first : second;
      const double error = std::fabs(double(seen) - expected);
      errors.add(cursor.level, tile.spec.bits, error);
      checker_.check(error <= kTolerance97,
                     "dwt: tile %zu (%s) component %u resolution %u %s x %" PRId64 " y %" PRId64
                     ": expected %.3f, seen %d, %.3f LSB off",
                     coef_tile_, tile.name.c_str(), component, resolution, band_text(band), x + k, y, expected, seen,
                     error);
    }
  }

  void finish_tile(Tile& tile, const Tick& tick) {
    checker_.check(tile.coef_beats_seen == tile.coef_beats,
                   "dwt: tile %zu (%s) ends after %" PRIu64 " of %" PRIu64 " coefficient beats", coef_tile_,
                   tile.name.c_str(), tile.coef_beats_seen, tile.coef_beats);
    tile.complete = true;
    tile.last_coef_cycle = tick.cycle;
    ++coef_tile_;
  }

  Top& top_;
  fj::Checker& checker_;
  Rng rng_;
  const Traffic& traffic_;
  std::vector<TilePtr>& accepted_;
  size_t tile_out_next_ = 0;
  size_t coef_tile_ = 0;
};

struct Bench {
  fj::Sim<Top>& sim;
  Source& source;
  Sink& sink;
  uint64_t tiles_run = 0;
  uint64_t samples_run = 0;
  bool halted = false;  // after a hang the queues no longer match the design

  bool solve(const std::vector<TilePtr>& tiles) {
    std::string problem;
    if (solve_97(tiles, problem)) return true;
    sim.error("dwt: %s", problem.c_str());
    halted = true;
    return false;
  }

  // Runs the tiles back to back; false if they did not all come out
  bool run(const std::vector<TilePtr>& tiles, const char* what) {
    if (halted || !sim.running()) return false;
    if (!solve(tiles)) return false;
    uint64_t samples = 0;
    for (const TilePtr& tile : tiles) {
      source.push(tile);
      samples += tile->samples;
    }
    const size_t first = source.accepted.size();
    const uint64_t start = sim.cycle();
    source.last_progress = start;
    sink.last_progress = start;
    bool stuck = false;
    sim.run_until([&] {
      if (source.idle() && sink.tiles_done() == source.accepted.size() &&
          sink.tile_outs() == source.accepted.size())
        return true;
      stuck = sim.cycle() - std::max(source.last_progress, sink.last_progress) > 50000;
      return stuck;
    });
    const bool complete = !stuck && sim.running();
    if (!complete) {
      halted = true;
      size_t done = 0;
      for (const TilePtr& tile : tiles) done += tile->complete;
      sim.error("dwt: %s: hang, %zu of %zu tiles complete, %zu tile_out, no handshake for 50000 cycles", what, done,
                tiles.size(), sink.tile_outs() - first);
      for (const TilePtr& tile : tiles)
        if (!tile->complete) {
          sim.error("dwt: %s: first incomplete tile %s, %zu of %zu sample beats taken, %" PRIu64 " of %" PRIu64
                    " coefficient beats",
                    what, tile->name.c_str(), tile->beats_sent, tile->beats.size(), tile->coef_beats_seen,
                    tile->coef_beats);
          break;
        }
      return false;
    }
    // nothing more may come out
    sim.step(200);

    // one clip event for each tile with a saturated 9/7 word, on the tile's channel, and none for the others
    for (const TilePtr& tile : tiles) {
      const unsigned expected = tile->saturations > 0 ? 1 : 0;
      sim.check(tile->clip_events == expected,
                "dwt: %s: tile %s on channel %u: %u clip events, expected %u (%" PRId64
                " saturated words in the model)",
                what, tile->name.c_str(), tile->channel, tile->clip_events, expected, tile->saturations);
    }
    tiles_run += tiles.size();
    samples_run += samples;
    std::printf("dwt: %s: %zu tiles, %" PRIu64 " samples, %" PRIu64 " cycles\n", what, tiles.size(), samples,
                sim.cycle() - start);
    std::fflush(stdout);
    return true;
  }
};

int64_t coordinate(Rng& rng, bool odd, int64_t span) {
  const int64_t limit = std::max<int64_t>(2, std::min<int64_t>(4000, kCoordLimit - span - 2));
  return (static_cast<int64_t>(rng.below(static_cast<uint64_t>(limit / 2))) * 2) + (odd ? 1 : 0);
}

TileSpec spec_of(Rng& rng, int64_t width, int64_t height, Format format, int levels, Pattern pattern, int bits,
                 int parity) {
  TileSpec spec;
  spec.width = width;
  spec.height = height;
  spec.x0 = coordinate(rng, parity & 1, width);
  spec.y0 = coordinate(rng, parity & 2, height);
  spec.format = format;
  spec.levels = levels;
  spec.pattern = pattern;
  spec.bits = bits;
  return spec;
}

const int64_t kSizes[] = {1,  2,  3,  4,   5,   7,   8,   9,   15,  16,  17,   31,
                          33, 63, 64, 65, 127, 129, 255, 257, 511, 513, 1023, 1024};
constexpr int kSizeCount = sizeof(kSizes) / sizeof(kSizes[0]);

// First listed size at or below a rotating index that keeps the tile within the area
int64_t partner(int64_t size, int64_t area, int start) {
  for (int k = 0; k < kSizeCount; ++k) {
    const int64_t other = kSizes[(start + kSizeCount - k) % kSizeCount];
    if (size * other <= area) return other;
  }
  return 1;
}

}  // namespace

int main(int argc, char** argv) {
  fj::Sim<Top> sim("dwt_unit", argc, argv, 4000000);
  uint64_t area_limit = 3000;
  sim.plusarg("area", area_limit);
  const int64_t area = static_cast<int64_t>(area_limit);

  Source source(sim.top(), sim.rng().fork(1));
  Sink sink(sim.top(), sim.checker(), sim.rng().fork(2), source.traffic, source.accepted);
  sim.add(source);
  sim.add(sink);
  Bench bench{sim, source, sink};
  Rng rng = sim.rng().fork(4);
  const int turn = static_cast<int>(sim.seed() % 6);

  auto traffic = [&](double tile_gap, double sample_gap, double coef_stall, double tile_out_stall) {
    source.traffic = Traffic{tile_gap, sample_gap, coef_stall, tile_out_stall, rng.chance(0.3)};
  };
  auto random_bits = [&] { return 8 + static_cast<int>(rng.below(5)); };
  auto format_at = [](int i) { return i % 4 == 1 ? kFormatYuv444 : i % 4 == 3 ? kFormatYuv422 : kFormatMono; };
  auto with = [](TileSpec spec, int filter) {
    spec.filter = (filter & 1) ? kFilter97 : kFilter53;
    return spec;
  };

  // Resets in mid-tile, then offers a tile in the first cycle after reset. The
  // small variant cuts a smaller tile.
  auto reset_rounds = [&](int rounds, bool small) {
    for (int round = 0; round < rounds && sim.running() && !bench.halted; ++round) {
      traffic(0.1, 0.1, 0.3, 0.1);
      const int64_t victim_width = small ? 64 : 96;
      const int64_t victim_height = small ? 32 : 48;
      const TilePtr victim = make_tile(
          with(spec_of(rng, victim_width, victim_height, kFormatYuv444, 5, Pattern::Random, 10, round), round + 1), rng);
      const TilePtr next =
          make_tile(with(spec_of(rng, 40, 24, kFormatMono, 3, Pattern::Random, 10, round + 1), round), rng);
      if (!bench.solve({victim, next})) return;
      source.push(victim);
      source.push(next);
      const uint64_t start = sim.cycle();
      const size_t stop_beat = victim->beats.size() / (round == 0 ? 2 : 1);
      sim.run_until([&] {
        return (victim->beats_sent >= stop_beat && victim->coef_beats_seen > 20) || sim.cycle() - start > 200000;
      });
      sim.check(victim->beats_sent >= stop_beat, "dwt: reset round %d: tile never reached its middle", round);
      std::printf("dwt: reset %d after %zu of %zu sample beats and %" PRIu64 " coefficient beats\n", round,
                  victim->beats_sent, victim->beats.size(), victim->coef_beats_seen);
      sim.assert_reset();
      sim.step(2 + rng.below(6));
      sim.release_reset();

      traffic(0.0, 0.0, 0.2, 0.0);
      source.traffic.wait_for_accept = false;
      const TilePtr fresh = make_tile(
          with(spec_of(rng, 48, 20, kFormatYuv444, 4 + round, Pattern::Random, 12, 3), round + 1), rng, "after reset");
      const uint64_t first_cycle = sim.cycle();
      bench.run({fresh}, "after reset");
      if (fresh->accepted)
        std::printf("dwt: tile after reset: command taken %" PRIu64 " cycles and first sample %" PRIu64
                    " cycles after the first cycle out of reset\n",
                    fresh->accept_cycle - first_cycle, fresh->first_sample_cycle - first_cycle);
    }
  };

  auto report = [&] {
    std::printf("dwt: %" PRIu64 " tiles, %" PRIu64 " samples, %" PRIu64 " coefficient beats (%" PRIu64
                " single, %" PRIu64 " row_last, %" PRIu64 " band_last, %" PRIu64 " tile_last), %" PRIu64
                " tile_out ahead of the previous tile's coefficients\n",
                bench.tiles_run, bench.samples_run, sink.beats, sink.single_beats, sink.row_lasts, sink.band_lasts,
                sink.tile_lasts, sink.early_tile_outs);
    sink.errors.print();
  };

  // 9/7 tiles at odd origins, first after power-up, so that every level starts its rows and columns
  // from the seed's random state. A tile at x0 and y0 of 1 modulo 32 starts odd on all five levels.
  // A flat tile at three quarters of full scale, shifted three bits beyond the sample range, keeps
  // every result in range, while results outside the tile, which the steps compute and discard,
  // would saturate. Shifted one bit further it saturates, and so do the few words that lift a
  // one-sample column doubled on level 5 of the 50 x 30 tile. The short run takes the first two tiles.
  auto odd_origins = [&](bool small) {
    Rng draw = sim.rng().fork(5);
    source.traffic = Traffic{0.0, 0.1, 0.2, 0.1, false};
    auto at = [](TileSpec spec, int64_t x0, int64_t y0) {
      spec.x0 = x0;
      spec.y0 = y0;
      spec.filter = kFilter97;
      return spec;
    };
    auto flat = [&](int64_t width, int64_t height, Format format, int levels, int parity, int overdrive) {
      TileSpec spec = spec_of(draw, width, height, format, levels, Pattern::Flat, 8, parity);
      spec.filter = kFilter97;
      spec.overdrive = overdrive;
      return spec;
    };
    const int64_t odd = 1 + 32 * static_cast<int64_t>(draw.below(64));
    std::vector<TilePtr> tiles;
    tiles.push_back(
        make_tile(at(spec_of(draw, 9, 6, kFormatYuv444, 1, Pattern::Random, 9, 0), 3, 2), draw, "power-up"));
    tiles.push_back(make_tile(flat(21, 9, kFormatMono, 2, 2, 3), draw, "flat"));
    if (!small) {
      tiles.push_back(make_tile(at(spec_of(draw, 65, 37, kFormatMono, 5, Pattern::Checker, 12, 0), odd, odd), draw));
      tiles.push_back(
          make_tile(at(spec_of(draw, 47, 35, kFormatYuv422, 4, Pattern::Random, 10, 0), odd + 32, odd), draw));
      tiles.push_back(make_tile(flat(9, 6, kFormatYuv444, 1, 1, 3), draw, "flat"));
      tiles.push_back(make_tile(flat(35, 11, kFormatYuv444, 1, 0, 3), draw, "flat"));
      tiles.push_back(make_tile(flat(27, 13, kFormatYuv422, 3, 3, 3), draw, "flat"));
      tiles.push_back(make_tile(flat(33, 19, kFormatMono, 4, 1, 3), draw, "flat"));
      tiles.push_back(make_tile(flat(43, 21, kFormatMono, 4, 2, 3), draw, "flat"));
      tiles.push_back(make_tile(at(flat(50, 34, kFormatMono, 5, 0, 3), odd, odd), draw, "flat"));
      tiles.push_back(make_tile(at(flat(50, 30, kFormatMono, 5, 0, 3), odd, odd), draw, "saturating flat"));
      tiles.push_back(make_tile(flat(24, 10, kFormatMono, 3, 3, 4), draw, "saturating flat"));
    }
    bench.run(tiles, "odd origins from power-up");
  };

  sim.reset(10);

  // +line_cost=1: intake cost per line on tiles at the origin, where every line is whole words, then
  // frames of back-to-back tiles. The 64- and 128-wide tiles must take at least 1.9 samples per cycle.
  // The short run leaves out the 1024-wide tiles.
  uint64_t line_cost = 0;
  sim.plusarg("line_cost", line_cost);
  uint64_t short_run = 0;
  sim.plusarg("short", short_run);
  if (line_cost) {
    for (const Filter filter : {kFilter53, kFilter97}) {
      for (const int64_t width : {32, 64, 128, 1024}) {
        if (short_run && width > 128) continue;
        traffic(0.0, 0.0, 0.0, 0.0);
        source.traffic.wait_for_accept = false;
        TileSpec spec;
        spec.width = width;
        spec.height = 64;
        spec.levels = 5;
        spec.bits = 10;
        spec.filter = filter;
        const TilePtr tile = make_tile(spec, rng);
        const char* name = filter == kFilter97 ? "9/7" : "5/3";
        if (!bench.run({tile}, "line cost")) continue;
        const uint64_t span = tile->last_sample_cycle - tile->first_sample_cycle + 1;
        const uint64_t busy = (tile->samples + 1) / 2;
        const double rate = double(tile->samples) / double(span);
        std::printf("dwt rate: %" PRId64 "-wide mono %s: %.3f samples per cycle, %.2f idle intake cycles per line\n",
                    width, name, rate, double(span - busy) / double(spec.height));
        if ((width == 64 || width == 128) && rate < 1.9)
          sim.error("dwt rate: %" PRId64 "-wide mono %s takes %.3f samples per cycle, below 1.9", width, name, rate);
      }
    }

    // Frames of back-to-back tiles: the intake rate from the first tile's first sample to the last
    // tile's last, and to its last coefficient
    struct FrameShape {
      int64_t width;
      int64_t height;
      Format format;
      int tiles;
    };
    const FrameShape shapes[] = {{128, 96, kFormatYuv444, 4}, {1024, 16, kFormatMono, 16}, {64, 64, kFormatMono, 8}};
    for (const Filter filter : {kFilter53, kFilter97}) {
      for (const FrameShape& shape : shapes) {
        if (short_run && shape.width > 128) continue;
        traffic(0.0, 0.0, 0.0, 0.0);
        source.traffic.wait_for_accept = false;
        std::vector<TilePtr> tiles;
        for (int i = 0; i < shape.tiles; ++i) {
          TileSpec spec;
          spec.width = shape.width;
          spec.height = shape.height;
          spec.format = shape.format;
          spec.levels = 5;
          spec.bits = 10;
          spec.filter = filter;
          tiles.push_back(make_tile(spec, rng));
        }
        const char* name = filter == kFilter97 ? "9/7" : "5/3";
        if (!bench.run(tiles, "frame rate")) continue;
        uint64_t samples = 0;
        for (const TilePtr& tile : tiles) samples += tile->samples;
        const uint64_t span = tiles.back()->last_sample_cycle - tiles.front()->first_sample_cycle + 1;
        const uint64_t total = tiles.back()->last_coef_cycle - tiles.front()->first_sample_cycle + 1;
        std::printf("dwt rate: %d tiles of %" PRId64 "x%" PRId64 " %s %s: %.3f samples per cycle (%.3f to the last "
                    "coefficient)\n",
                    shape.tiles, shape.width, shape.height, shape.format == kFormatMono ? "mono" : "three-component",
                    name, double(samples) / double(span), double(samples) / double(total));
      }
    }
    report();
    return sim.finish();
  }

  // +short=1: the first two tiles at odd origins, three small tiles, then one reset in mid-tile
  // and a tile from the first cycle after it
  if (short_run) {
    odd_origins(true);
    traffic(0.1, 0.1, 0.2, 0.1);
    std::vector<TilePtr> tiles;
    tiles.push_back(make_tile(spec_of(rng, 33, 17, kFormatYuv422, 2, Pattern::Ramp, 12, 1), rng));
    tiles.push_back(make_tile(with(spec_of(rng, 64, 16, kFormatMono, 5, Pattern::Random, 10, 0), 1), rng));
    tiles.push_back(make_tile(with(spec_of(rng, 21, 11, kFormatYuv444, 3, Pattern::Checker, 12, 3), 1), rng));
    bench.run(tiles, "short");
    reset_rounds(1, true);
    report();
    return sim.finish();
  }

  odd_origins(false);

  // widths 1 to 1024, each with a listed height, every level count, odd and even origins
  {
    traffic(0.1, 0.1, 0.2, 0.1);
    std::vector<TilePtr> tiles;
    for (int i = 0; i < kSizeCount; ++i) {
      const Format format = format_at(i);
      const int64_t width = kSizes[i];
      const int64_t height = partner(width, format == kFormatMono ? area : area / 3, 2 * i + turn);
      tiles.push_back(make_tile(with(spec_of(rng, width, height, format, (i + turn) % 6, Pattern::Random,
                                             random_bits(), i + turn),
                                     i + turn / 2),
                                rng));
    }
    // full-width lines of three components
    tiles.push_back(make_tile(spec_of(rng, 1024, 9, kFormatYuv444, 5, Pattern::Random, random_bits(), 3), rng));
    tiles.push_back(make_tile(spec_of(rng, 1023, 4, kFormatYuv444, 2 + turn % 2, Pattern::Random, 12, 0), rng));
    tiles.push_back(make_tile(with(spec_of(rng, 1024, 7, kFormatYuv444, 5, Pattern::Random, random_bits(), 1), 1), rng));
    tiles.push_back(
        make_tile(with(spec_of(rng, 1023, 5, kFormatMono, 3 + turn % 3, Pattern::ZonePlate, 10, 2), 1), rng));
    bench.run(tiles, "width sweep");
  }

  // heights 1 to 2048, narrow
  {
    traffic(0.3, 0.3, 0.3, 0.3);
    std::vector<TilePtr> tiles;
    for (int i = 0; i < kSizeCount; ++i) {
      const Format format = format_at(i + 2);
      const int64_t height = kSizes[i];
      const int64_t width = partner(height, format == kFormatMono ? area : area / 3, 3 * i + turn);
      tiles.push_back(make_tile(with(spec_of(rng, width, height, format, (i + turn + 3) % 6, Pattern::Random,
                                             random_bits(), i + turn + 1),
                                     i + turn / 2 + 1),
                                rng));
    }
    tiles.push_back(make_tile(spec_of(rng, 1, 2048, kFormatMono, 5, Pattern::Random, 12, turn), rng));
    tiles.push_back(make_tile(spec_of(rng, 2, 2047, kFormatMono, 4 + turn % 2, Pattern::Checker, 10, turn + 1), rng));
    tiles.push_back(make_tile(with(spec_of(rng, 1, 2047, kFormatMono, 5, Pattern::Checker, 12, turn + 1), 1), rng));
    tiles.push_back(make_tile(with(spec_of(rng, 3, 2048, kFormatMono, 5, Pattern::Random, 8, turn), 1), rng));
    bench.run(tiles, "height sweep");
  }

  // every level count on mid-size tiles at all four origin parities
  {
    traffic(0.0, 0.05, 0.5, 0.5);
    std::vector<TilePtr> tiles;
    for (int levels = 0; levels <= kMaxLevels; ++levels) {
      tiles.push_back(
          make_tile(spec_of(rng, 65, 33, kFormatYuv444, levels, Pattern::Random, random_bits(), levels), rng));
      tiles.push_back(make_tile(spec_of(rng, 64, 64, kFormatMono, levels, Pattern::ZonePlate, 10, levels + 1), rng));
      tiles.push_back(make_tile(spec_of(rng, 33, 17, kFormatYuv422, levels, Pattern::Ramp, 12, levels + 2), rng));
      tiles.push_back(
          make_tile(with(spec_of(rng, 65, 33, kFormatYuv444, levels, Pattern::Random, random_bits(), levels + 3), 1),
                    rng));
      tiles.push_back(
          make_tile(with(spec_of(rng, 64, 64, kFormatMono, levels, Pattern::ZonePlate, 10, levels), 1), rng));
      tiles.push_back(
          make_tile(with(spec_of(rng, 33, 17, kFormatYuv422, levels, Pattern::Ramp, 12, levels + 1), 1), rng));
    }
    bench.run(tiles, "levels");
  }

  // one-sample subbands and signals
  {
    traffic(0.5, 0.5, 0.1, 0.0);
    std::vector<TilePtr> tiles;
    const int64_t small[][2] = {{1, 1}, {2, 1}, {1, 2}, {2, 2}, {3, 3}, {1, 3}, {3, 1}, {5, 2}, {32, 32}, {33, 31}};
    int k = 0;
    for (const auto& size : small) {
      for (int parity = 0; parity < 4; ++parity, ++k) {
        const int levels = (k % 3 == 0) ? 5 : static_cast<int>(rng.below(6));
        tiles.push_back(make_tile(with(spec_of(rng, size[0], size[1], format_at(k), levels, Pattern::Random,
                                               random_bits(), parity),
                                       k + k / 4),
                                  rng));
      }
    }
    // at the top of the coordinate range
    TileSpec corner = spec_of(rng, 16, 4, kFormatYuv422, 5, Pattern::Random, 10, 0);
    corner.x0 = kCoordLimit - 1 - corner.width - 1;
    corner.y0 = kCoordLimit - 1 - corner.height;
    tiles.push_back(make_tile(corner, rng, "top corner"));
    tiles.push_back(make_tile(with(corner, 1), rng, "top corner"));
    bench.run(tiles, "one-sample subbands");
  }

  // 13-bit extremes, checkerboards, zone plates and full-scale noise of 8 to 12 bits
  {
    traffic(0.2, 0.2, 0.3, 0.2);
    std::vector<TilePtr> tiles;
    const int levels = 5 - turn % 2;
    tiles.push_back(make_tile(spec_of(rng, 64, 64, kFormatMono, levels, Pattern::Extremes, 13, 0), rng));
    tiles.push_back(make_tile(spec_of(rng, 63, 65, kFormatYuv444, 5, Pattern::Checker, 13, 3), rng));
    tiles.push_back(make_tile(spec_of(rng, 33, 63, kFormatMono, 3, Pattern::Checker, 13, 1), rng));
    tiles.push_back(make_tile(spec_of(rng, 96, 64, kFormatYuv422, 5, Pattern::ZonePlate, 12, 2), rng));
    tiles.push_back(make_tile(spec_of(rng, 17, 129, kFormatMono, 5, Pattern::Extremes, 13, 2), rng));
    for (int bits = 8; bits <= 12; ++bits)
      tiles.push_back(make_tile(spec_of(rng, 31 + bits, 40 - bits, kFormatMono, bits % 6, Pattern::Random, bits, bits),
                                rng));
    bench.run(tiles, "full scale");
  }

  // 9/7 at full scale: one-pixel checkerboards, zone plates, noise and extremes of 8, 10 and 12 bits at
  // five levels, on every origin parity
  {
    traffic(0.1, 0.1, 0.2, 0.1);
    std::vector<TilePtr> tiles;
    for (int bits = 8; bits <= 12; bits += 2) {
      const int parity = bits / 2 + turn;
      tiles.push_back(make_tile(with(spec_of(rng, 64, 64, kFormatMono, 5, Pattern::Checker, bits, parity), 1), rng));
      tiles.push_back(
          make_tile(with(spec_of(rng, 63, 65, kFormatYuv444, 5, Pattern::Checker, bits, parity + 1), 1), rng));
      tiles.push_back(
          make_tile(with(spec_of(rng, 96, 64, kFormatMono, 5, Pattern::ZonePlate, bits, parity + 2), 1), rng));
      tiles.push_back(
          make_tile(with(spec_of(rng, 97, 63, kFormatYuv422, 5, Pattern::ZonePlate, bits, parity + 3), 1), rng));
      tiles.push_back(make_tile(with(spec_of(rng, 64, 48, kFormatMono, 5, Pattern::Random, bits, parity), 1), rng));
      tiles.push_back(
          make_tile(with(spec_of(rng, 47, 65, kFormatMono, 5, Pattern::Extremes, bits, parity + 1), 1), rng));
    }
    bench.run(tiles, "9/7 full scale");
  }

  // 9/7 words beyond the sample range saturate and raise CLIP on their tile's channel alone, with
  // tiles of other channels before and after them in the cascade
  {
    traffic(0.0, 0.0, 0.1, 0.0);
    source.traffic.wait_for_accept = false;
    auto overdriven = [&](TileSpec spec, int overdrive) {
      spec.overdrive = overdrive;
      return spec;
    };
    std::vector<TilePtr> tiles;
    tiles.push_back(make_tile(with(spec_of(rng, 40, 24, kFormatMono, 5, Pattern::Random, 10, 1), 1), rng));
    tiles.push_back(make_tile(
        overdriven(with(spec_of(rng, 33, 20, kFormatMono, 5, Pattern::Checker, 8, 0), 1), 5), rng, "saturating"));
    tiles.push_back(make_tile(
        overdriven(with(spec_of(rng, 17, 9, kFormatYuv444, 0, Pattern::Extremes, 8, 3), 1), 5), rng, "saturating"));
    tiles.push_back(make_tile(spec_of(rng, 24, 16, kFormatMono, 3, Pattern::Extremes, 13, 2), rng));
    tiles.push_back(make_tile(
        overdriven(with(spec_of(rng, 26, 30, kFormatYuv422, 2, Pattern::Extremes, 10, 1), 1), 4), rng, "saturating"));
    tiles.push_back(make_tile(with(spec_of(rng, 31, 17, kFormatMono, 4, Pattern::Checker, 12, 2), 1), rng));
    for (size_t i = 0; i < tiles.size(); ++i) tiles[i]->channel = static_cast<unsigned>((turn + 3 * i) % 8);
    bench.run(tiles, "9/7 saturation");
  }

  // 4:2:2 with empty and one-column chroma
  {
    traffic(0.1, 0.1, 0.1, 0.1);
    std::vector<TilePtr> tiles;
    for (int levels = 0; levels <= kMaxLevels; ++levels) {
      // one column at an odd x, so both chroma components are empty
      tiles.push_back(make_tile(
          with(spec_of(rng, 1, 9 + levels, kFormatYuv422, levels, Pattern::Random, 10, 1 + 2 * (levels & 1)), levels),
          rng, "empty chroma"));
      tiles.push_back(make_tile(
          with(spec_of(rng, 1, 7, kFormatYuv422, levels, Pattern::Random, 10, 2 * (levels & 1)), levels + 1), rng));
      tiles.push_back(make_tile(with(spec_of(rng, 2, 5, kFormatYuv422, levels, Pattern::Random, 10, 1), levels), rng));
    }
    bench.run(tiles, "4:2:2 narrow");
  }

  // back to back with no gaps and the sink always ready
  {
    traffic(0.0, 0.0, 0.0, 0.0);
    source.traffic.wait_for_accept = false;
    std::vector<TilePtr> tiles;
    for (int i = 0; i < 8; ++i)
      tiles.push_back(make_tile(with(spec_of(rng, 1 + rng.below(70), 1 + rng.below(40), format_at(i),
                                             static_cast<int>(rng.below(6)), Pattern::Random, random_bits(), i),
                                     static_cast<int>(rng.below(2))),
                                rng));
    bench.run(tiles, "back to back");
  }

  // back to back with no gaps, so each tile's flush runs under the next tile's first lines: tall tiles
  // followed by short ones that emit from their first line, the filter kept for two tiles and then
  // changed, odd and even origins
  {
    traffic(0.0, 0.0, 0.0, 0.0);
    source.traffic.wait_for_accept = false;
    std::vector<TilePtr> tiles;
    const int64_t short_heights[] = {1, 2, 3, 4, 5, 9};
    for (int i = 0; i < 12; ++i) {
      const int64_t width = 1 + static_cast<int64_t>(rng.below(100));
      const int64_t height = i % 2 == 0 ? 20 + static_cast<int64_t>(rng.below(20)) : short_heights[(i / 2) % 6];
      tiles.push_back(make_tile(with(spec_of(rng, width, height, format_at(i), 1 + i % 5, Pattern::Random,
                                             random_bits(), i),
                                     (i / 2) % 2),
                                rng));
    }
    bench.run(tiles, "flush overlap");
  }

  // random mix in groups, each with its own traffic. Seed 1 measures the rate instead, which keeps the
  // slowest run of the four-state simulator short.
  const bool measure_rate = sim.seed() == 1;
  for (int group = 0; group < (measure_rate ? 1 : 4); ++group) {
    traffic(0.05 * rng.below(8), 0.05 * rng.below(8), 0.1 * rng.below(8), 0.1 * rng.below(8));
    std::vector<TilePtr> tiles;
    for (int i = 0; i < 8; ++i) {
      const Format format = static_cast<Format>(rng.below(3));
      const Pattern pattern = static_cast<Pattern>(rng.below(5));
      const int filter = static_cast<int>(rng.below(2));
      const int bits = !filter && rng.chance(0.2) ? 13 : random_bits();
      const int64_t width = 1 + static_cast<int64_t>(rng.below(rng.chance(0.2) ? 1024 : 160));
      // about 6000 samples, within the 2048-line tile height of the specification
      const int64_t height =
          1 + static_cast<int64_t>(rng.below(std::min<uint64_t>(2048, std::max<uint64_t>(1, 6000 / width))));
      tiles.push_back(make_tile(with(spec_of(rng, width, height, format, static_cast<int>(rng.below(6)), pattern,
                                             bits, static_cast<int>(rng.below(4))),
                                     filter),
                                rng));
    }
    bench.run(tiles, "random mix");
  }

  reset_rounds(2, false);

  // throughput with coef_out always ready and no input gaps
  auto measure = [&](const TileSpec& spec, const char* what) {
    traffic(0.0, 0.0, 0.0, 0.0);
    source.traffic.wait_for_accept = false;
    const TilePtr tile = make_tile(spec, rng);
    if (!bench.run({tile}, what)) return;
    const uint64_t span = tile->last_sample_cycle - tile->first_sample_cycle + 1;
    const uint64_t total = tile->last_coef_cycle - tile->accept_cycle + 1;
    std::printf("dwt rate: %s: %" PRIu64 " samples in %" PRIu64 " cycles, %.3f samples per cycle into fj_dwt "
                "(%.3f from command to last coefficient)\n",
                what, tile->samples, span, double(tile->samples) / double(span), double(tile->samples) / double(total));
  };
  uint64_t rate_height = 64;
  sim.plusarg("rate_height", rate_height);
  if (measure_rate) {
    TileSpec spec;
    spec.width = 1024;
    spec.height = static_cast<int64_t>(rate_height);
    spec.levels = 5;
    spec.bits = 10;
    measure(spec, "1024-wide mono");
  }
  if (measure_rate) {
    TileSpec spec;
    spec.width = 512;
    spec.height = 288;
    spec.format = kFormatYuv444;
    spec.levels = 5;
    spec.bits = 10;
    measure(spec, "512x288 three-component");
  }
  if (measure_rate) {
    TileSpec spec;
    spec.width = 1024;
    spec.height = static_cast<int64_t>(rate_height);
    spec.levels = 5;
    spec.bits = 10;
    spec.filter = kFilter97;
    measure(spec, "1024-wide mono 9/7");
  }


  report();
  return sim.finish();
}
