// Frame allotment and trimming to the budget
#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "fj_model_rdest.h"

namespace fj::model {

// Costs are counted in sevenths of a byte, so a header bit costs one unit even where
// stuffing leaves seven bits in a byte.
constexpr int64_t kUnitsPerByte = 7;
constexpr int kLowestSlope = -32768;
// Slope bins of the histogram, 32 log2-domain steps wide
constexpr int kSlopeBinShift = 5;
constexpr int kSlopeBins = 65536 >> kSlopeBinShift;

inline int slope_bin(int slope) { return (slope - kLowestSlope) >> kSlopeBinShift; }

// L(x) of the log2 domain, 8 fractional bits, for x of at least 1
int log2_domain(uint64_t x);

struct RatePass {
  uint32_t length = 0;
  int64_t distortion = 0;  // S, in units of 2^(2 * plane - 6)
  int plane = 0;
};

// G of the subband weights, round(256 log2 E) for the energy E of the band's synthesis
// basis under the double-precision inverse 9/7. Band 0 to 3 is LL, HL, LH, HH; resolution
// r lies at level levels + 1 - r. Zero with zero levels.
int subband_energy_log2(int levels, int resolution, int band);

// W = G + 512 (g - e) + 2 T[u >> 6] for the subband's step field; 0 in the reversible path
int64_t subband_weight(bool irreversible, int levels, int resolution, int band, uint16_t step);

// W of a subband for a frame as fj_rdest takes it from the frame context
int64_t rdest_subband_weight(const RdestFrame& frame, unsigned resolution, unsigned band);

// Group slopes are held within this range; -32768 stands for no gain
constexpr int kHighestSlope = 32767;

struct RateBlock {
  int zero_planes = 0;
  int tree_levels = 0;  // of its precinct band's tag trees
  bool first_of_precinct = false;
  int64_t weight = 0;            // W of the block's subband
  std::array<int, 4> layer_passes{};  // cumulative selected passes of layers 0 to 3 (record bytes 4 to 7)
  std::vector<RatePass> passes;  // every coded pass, in order
};

struct RateGroup {
  int64_t block = 0;
  int first_pass = 0;
  int end_pass = 0;
  int64_t cost = 0;   // units
  int slope = 0;      // log2 domain
};

struct RateResult {
  bool budget_failed = false;
  int64_t fixed_bytes = 0;
  int64_t empty_units = 0;   // every block's header bound when empty
  int64_t allotment = 0;     // units
  int64_t full_cost = 0;     // units of every coded pass
  bool trimmed = false;
  bool cut = false;
  int cut_bin = 0;
  int64_t used = 0;          // units of the kept passes
  std::vector<int> kept;     // passes kept per block
  std::vector<RateGroup> groups;
  // trimmed frames: the cut-bin fill (K1 and U1), then the second histogram of the blocks not
  // stopped in the cut bin, its cut bin when it costs more than what is left, and its fill
  std::vector<int> kept_first;
  int64_t first_used = 0;
  bool second_cut = false;
  int second_cut_bin = 0;
  std::vector<int> kept_above;  // Ka, after the second histogram's groups above its cut bin
};

// Header units a block costs when it contributes nothing
int64_t empty_block_units(const RateBlock& block, int layers);

// Header units charged to each pass of a block
std::vector<int64_t> pass_header_units(const RateBlock& block, int layers);

// Convex-hull groups of one block, each with its slope, made non-increasing along the block
std::vector<RateGroup> hull_groups(const RateBlock& block, int layers, int64_t index);

// X(K), the exact cost of a block that keeps its first K passes: its data, the zero bit-plane
// bound and its own header codewords (pass counts, Lblock increments and lengths) in every
// layer where it sends passes; 0 for K = 0
int64_t exact_block_units(const RateBlock& block, int kept, int layers);

// The fills of a frame whose groups (frame order, each block's in pass order) and allotment
// are given: result.groups, result.allotment and result.full_cost are read, and kept, used and
// the fill figures are set
void fill_frame(const std::vector<RateBlock>& blocks, int layers, RateResult& result);

// Blocks in frame order (tiles in order, geometric order within a tile)
RateResult allot_frame(const std::vector<RateBlock>& blocks, int64_t budget, int64_t fixed_bytes, int layers);

}  // namespace fj::model
