// Checks, seed, verdict and the NumPy 9/7 runner shared by the model self-tests
#pragma once

#include <unistd.h>

#include <cstdio>
#include <cstdlib>
#include <exception>
#include <fstream>
#include <functional>
#include <map>
#include <sstream>
#include <stdexcept>
#include <string>
#include <vector>

#include "fj_model_frame.h"

namespace fj::model::selftest {

struct Tally {
  int checks = 0;
  int failures = 0;
  std::string first_failure;
};

inline Tally& tally() {
  static Tally state;
  return state;
}

// Counts one check and prints the first 30 failures
inline void check(bool condition, const std::string& what) {
  Tally& state = tally();
  ++state.checks;
  if (condition) return;
  if (state.failures == 0) state.first_failure = what;
  ++state.failures;
  if (state.failures <= 30) std::printf("ERROR: %s\n", what.c_str());
}

// The seed from +seed=N (as the test runner passes it), --seed=N, seed=N, --seed N or a
// bare number, 1 when there is none
inline unsigned long parse_seed(int argc, char** argv) {
  auto number = [](const std::string& text) {
    if (text.empty() || text.find_first_not_of("0123456789") != std::string::npos)
      throw std::invalid_argument("seed '" + text + "' is not a number");
    return std::stoul(text);
  };
  for (int i = 1; i < argc; ++i) {
    const std::string argument = argv[i];
    for (const std::string prefix : {"+seed=", "--seed=", "seed="}) {
      if (argument.rfind(prefix, 0) == 0) return number(argument.substr(prefix.size()));
    }
    if (argument == "--seed" && i + 1 < argc) return number(argv[i + 1]);
    if (!argument.empty() && argument.find_first_not_of("0123456789") == std::string::npos) return number(argument);
  }
  return 1;
}

// Runs one self-test on the seed of its command line and prints the verdict line that the
// test runner looks for. An exception counts as a failed check.
inline int run(const char* name, int argc, char** argv, const std::function<void(unsigned long seed)>& body) {
  unsigned long seed = 1;
  try {
    seed = parse_seed(argc, argv);
    body(seed);
  } catch (const std::exception& error) {
    check(false, std::string("exception: ") + error.what());
  }
  const Tally& state = tally();
  if (state.failures > 0) {
    std::printf("ERROR: %d of %d checks failed, first: %s\n", state.failures, state.checks,
                state.first_failure.c_str());
    std::printf("FAIL %s seed=%lu\n", name, seed);
    return 1;
  }
  std::printf("%d checks\n", state.checks);
  std::printf("PASS %s seed=%lu\n", name, seed);
  return 0;
}

// A tile-component for the NumPy double-precision 9/7 (dv/gen/dwt97.py --batch)
struct NumpyTile {
  std::string id;
  Rect area;
  int levels = 0;
  std::vector<double> samples;  // row-major over area
};

// One subband of its answer, in the order the script writes them
struct NumpySubband {
  int resolution = 0;
  std::string band;  // LL, HL, LH or HH
  int level = 0;
  Rect area;
  std::vector<double> values;  // row-major over area
};

using NumpyAnswer = std::map<std::string, std::vector<NumpySubband>>;

// Runs the script once for every tile. False, with the reason, when it fails or answers a
// subband of the wrong size.
inline bool run_numpy_97(const std::string& script, const std::vector<NumpyTile>& tiles, NumpyAnswer* answer,
                         std::string* problem) {
  const char* folder = std::getenv("TMPDIR");
  const std::string base = std::string(folder && *folder ? folder : "/tmp") + "/numpy97_XXXXXX";
  std::vector<char> name(base.begin(), base.end());
  name.push_back('\0');
  const int handle = mkstemp(name.data());
  if (handle < 0) {
    *problem = "no temporary file for the NumPy model";
    return false;
  }
  close(handle);
  const std::string request = name.data();
  const std::string reply = request + ".out";
  {
    std::ofstream out(request);
    char text[40];
    for (const NumpyTile& tile : tiles) {
      const Rect& area = tile.area;
      out << "tile " << tile.id << " " << area.x0 << " " << area.y0 << " " << area.x1 << " " << area.y1 << " "
          << tile.levels << "\n";
      for (int64_t y = 0; y < area.height(); ++y) {
        for (int64_t x = 0; x < area.width(); ++x) {
          std::snprintf(text, sizeof text, "%.17g", tile.samples.at(static_cast<size_t>(y * area.width() + x)));
          out << (x == 0 ? "" : " ") << text;
        }
        out << "\n";
      }
    }
  }

  const std::string command =
      "python3 " + script + " --batch " + request + " --out " + reply + " > " + reply + ".log 2>&1";
  const int status = std::system(command.c_str());
  std::ifstream in(reply);
  bool good = status == 0 && static_cast<bool>(in);
  if (!good) *problem = "the NumPy model failed: " + command;

  std::string line;
  std::vector<NumpySubband>* subbands = nullptr;
  while (good && std::getline(in, line)) {
    std::istringstream words(line);
    std::string kind;
    words >> kind;
    if (kind == "tile") {
      std::string id;
      words >> id;
      subbands = &(*answer)[id];
    } else if (kind == "subband" && subbands != nullptr) {
      NumpySubband subband;
      Rect& area = subband.area;
      words >> subband.resolution >> subband.band >> subband.level >> area.x0 >> area.y0 >> area.x1 >> area.y1;
      for (int64_t y = area.y0; y < area.y1; ++y) {
        std::getline(in, line);
        std::istringstream row(line);
        double value = 0;
        while (row >> value) subband.values.push_back(value);
      }
      if (static_cast<int64_t>(subband.values.size()) != area.area()) {
        *problem = "the NumPy model answered a subband of the wrong size";
        good = false;
      }
      subbands->push_back(std::move(subband));
    }
  }
  // the files of a failed run stay for a look
  if (!good) return false;
  std::remove(request.c_str());
  std::remove(reply.c_str());
  std::remove((reply + ".log").c_str());
  return true;
}

}  // namespace fj::model::selftest
