// Frame allotment and trimming to the budget
#include "fj_model_rate.h"

#include <algorithm>
#include <cmath>
#include <map>
#include <stdexcept>

namespace fj::model {

namespace {

int table_entry(int m) { return static_cast<int>(std::lround(256.0 * std::log2(1.0 + m / 32.0))); }

int bit_length(uint64_t value) {
  int bits = 0;
  while (bits < 64 && (value >> bits) != 0) ++bits;
  return bits;
}

// Codeword bits added by pass i of a block, so a prefix of n passes sums to the
// codeword length for n
int codeword_step(int pass) {
  switch (pass) {
    case 0: return 1;
    case 1: return 1;
    case 2: return 2;
    case 5: return 5;
    case 36: return 7;
    default: return 0;
  }
}

}  // namespace

int log2_domain(uint64_t x) {
  if (x == 0) throw std::invalid_argument("L(0)");
  const int e = bit_length(x) - 1;
  const uint64_t below = e >= 5 ? x >> (e - 5) : x << (5 - e);
  return 256 * e + table_entry(static_cast<int>(below & 31));
}

int64_t empty_block_units(const RateBlock& block, int layers) {
  // inclusion tag tree: at most one 1 per level and one 0 per later layer, one bit a
  // layer once included; the first block also carries its precinct's packet rounding
  int64_t units = block.tree_levels + 2 * (layers - 1);
  if (block.first_of_precinct) units += kUnitsPerByte * layers;
  return units;
}

std::vector<int64_t> pass_header_units(const RateBlock& block, int layers) {
  int width = 3;
  for (const RatePass& pass : block.passes) width = std::max(width, bit_length(pass.length));

  std::vector<int64_t> units;
  for (size_t i = 0; i < block.passes.size(); ++i) {
    int64_t bits = width + codeword_step(static_cast<int>(i));
    if (i == 0) {
      bits += width - 2;                               // Lblock increment and its end bit
      bits += block.zero_planes + block.tree_levels;   // zero bit-plane tag tree
      bits += 17 * (layers - 1);                       // codewords and increments of later layers
    }
    units.push_back(bits);
  }
  return units;
}

std::vector<RateGroup> hull_groups(const RateBlock& block, int layers, int64_t index) {
  const std::vector<int64_t> header = pass_header_units(block, layers);
  const size_t n = block.passes.size();
  std::vector<int64_t> length(n + 1, 0);
  std::vector<__int128> distortion(n + 1, 0);
  for (size_t i = 0; i < n; ++i) {
    length[i + 1] = length[i] + block.passes[i].length;
    distortion[i + 1] = distortion[i] + static_cast<__int128>(block.passes[i].distortion) * (__int128{1} << (2 * block.passes[i].plane));
  }

  std::vector<RateGroup> groups;
  size_t current = 0;
  while (current < n) {
    size_t best = current + 1;
    for (size_t j = current + 2; j <= n; ++j) {
      const int64_t dl_best = length[best] - length[current];
      const int64_t dl_j = length[j] - length[current];
      const __int128 dd_best = distortion[best] - distortion[current];
      const __int128 dd_j = distortion[j] - distortion[current];
      bool better;
      if (dl_j == 0) {
        better = true;
      } else if (dl_best == 0) {
        better = false;
      } else {
        better = dd_j * dl_best >= dd_best * dl_j;
      }
      if (better) best = j;
    }

    RateGroup group;
    group.block = index;
    group.first_pass = static_cast<int>(current);
    group.end_pass = static_cast<int>(best);
    for (size_t k = current; k < best; ++k) group.cost += kUnitsPerByte * block.passes[k].length + header[k];
    const __int128 gain = distortion[best] - distortion[current];
    const int64_t spent = std::max<int64_t>(1, length[best] - length[current]);
    if (gain < 1) {
      group.slope = kLowestSlope;
    } else {
      const uint64_t clamped = gain > static_cast<__int128>(UINT64_MAX) ? UINT64_MAX : static_cast<uint64_t>(gain);
      group.slope = log2_domain(clamped) - log2_domain(static_cast<uint64_t>(spent));
    }
    // L rounds each side, so a later hull group can come out a few steps steeper than the one
    // before it; the running minimum keeps every block's kept groups a prefix in bin order
    if (!groups.empty()) group.slope = std::min(group.slope, groups.back().slope);
    groups.push_back(group);
    current = best;
  }
  return groups;
}

RateResult allot_frame(const std::vector<RateBlock>& blocks, int64_t budget, int64_t fixed_bytes, int layers) {
  RateResult result;
  result.fixed_bytes = fixed_bytes;
  for (const RateBlock& block : blocks) result.empty_units += empty_block_units(block, layers);
  result.allotment = kUnitsPerByte * (budget - fixed_bytes) - result.empty_units;
  result.kept.assign(blocks.size(), 0);
  if (result.allotment < 0) {
    result.budget_failed = true;
    return result;
  }

  for (size_t b = 0; b < blocks.size(); ++b) {
    std::vector<RateGroup> groups = hull_groups(blocks[b], layers, static_cast<int64_t>(b));
    result.groups.insert(result.groups.end(), groups.begin(), groups.end());
  }
  for (const RateGroup& group : result.groups) result.full_cost += group.cost;

  if (result.full_cost <= result.allotment) {
    for (size_t b = 0; b < blocks.size(); ++b) result.kept[b] = static_cast<int>(blocks[b].passes.size());
    result.used = result.full_cost;
    return result;
  }
  result.trimmed = true;

  // cost per slope bin, highest bin first
  std::map<int, int64_t, std::greater<int>> bins;
  for (const RateGroup& group : result.groups) bins[slope_bin(group.slope)] += group.cost;

  // the cut bin is the first, from the top, whose groups do not all fit on top of the bins above it
  int64_t above = 0;
  for (const auto& [bin, cost] : bins) {
    if (above + cost > result.allotment) {
      result.cut = true;
      result.cut_bin = bin;
      break;
    }
    above += cost;
  }

  // groups above the cut bin are kept whole; they form a prefix of every block
  int64_t used = 0;
  for (const RateGroup& group : result.groups) {
    if (slope_bin(group.slope) > result.cut_bin) {
      result.kept[static_cast<size_t>(group.block)] = std::max(result.kept[static_cast<size_t>(group.block)], group.end_pass);
      used += group.cost;
    }
  }

  // the cut bin in geometric block order while the allotment lasts
  for (const RateGroup& group : result.groups) {
    if (slope_bin(group.slope) != result.cut_bin) continue;
    if (used + group.cost > result.allotment) break;
    if (result.kept[static_cast<size_t>(group.block)] != group.first_pass) break;
    result.kept[static_cast<size_t>(group.block)] = group.end_pass;
    used += group.cost;
  }
  result.used = used;
  return result;
}

}  // namespace fj::model
