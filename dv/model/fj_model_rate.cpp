// Frame allotment and trimming to the budget
#include "fj_model_rate.h"

#include <algorithm>
#include <array>
#include <cmath>
#include <map>
#include <stdexcept>

#include "fj_model_dwt.h"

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

// Tile side for the synthesis bases: the level-5 basis spans about 250 samples, so one
// from the middle of a 512-sample tile never meets the extension.
constexpr int64_t kEnergyTile = 512;
constexpr int kEnergyLevels = 5;

// Energy of one band's synthesis basis, from a unit coefficient in the middle of the band
double synthesis_energy(int levels, int resolution, Band band) {
  const Rect tile{0, 0, kEnergyTile, kEnergyTile};
  const RealArray zero{tile, std::vector<double>(static_cast<size_t>(tile.area()), 0.0)};
  std::vector<RealSubband> subbands = forward_97_real(zero, levels);
  for (RealSubband& subband : subbands) {
    if (subband.resolution != resolution || subband.band != band) continue;
    const int64_t x = subband.area.width() / 2;
    const int64_t y = subband.area.height() / 2;
    subband.values[static_cast<size_t>(y * subband.area.width() + x)] = 1.0;
  }
  const RealArray samples = inverse_97_real(subbands, tile, levels);
  double energy = 0.0;
  for (double value : samples.values) energy += value * value;
  return energy;
}

// The cut bin of a histogram: the first bin, from the top, whose groups do not all fit in room
// on top of the bins above it. Returns false when every bin fits; above is the cost of the bins
// above the cut, or of every bin.
bool find_cut(const std::map<int, int64_t, std::greater<int>>& bins, int64_t room, int* cut_bin, int64_t* above) {
  for (const auto& [bin, cost] : bins) {
    if (*above + cost > room) {
      *cut_bin = bin;
      return true;
    }
    *above += cost;
  }
  return false;
}

}  // namespace

int subband_energy_log2(int levels, int resolution, int band) {
  if (levels < 0 || levels > kEnergyLevels || band < 0 || band > 3) throw std::invalid_argument("subband");
  if (resolution < 0 || resolution > levels || (band == 0) != (resolution == 0))
    throw std::invalid_argument("no such subband");
  if (levels == 0) return 0;

  // G of the LL band for each level count, and of HL, LH and HH by level
  static std::array<std::array<int, 4>, kEnergyLevels + 1> table{};
  static bool ready = false;
  if (!ready) {
    for (int level = 1; level <= kEnergyLevels; ++level) {
      for (int b = 0; b < 4; ++b) {
        const double energy = synthesis_energy(level, b == 0 ? 0 : 1, static_cast<Band>(b));
        table[static_cast<size_t>(level)][static_cast<size_t>(b)] =
            static_cast<int>(std::lround(256.0 * std::log2(energy)));
      }
    }
    ready = true;
  }
  const int level = band == 0 ? levels : levels + 1 - resolution;
  return table[static_cast<size_t>(level)][static_cast<size_t>(band)];
}

int64_t subband_weight(bool irreversible, int levels, int resolution, int band, uint16_t step) {
  if (!irreversible) return 0;
  const int gain = band == 0 ? 0 : band == 3 ? 2 : 1;
  const int exponent = step >> 11;
  const int mantissa = step & 0x7ff;
  return subband_energy_log2(levels, resolution, band) + 512 * (gain - exponent) + 2 * table_entry(mantissa >> 6);
}

int64_t rdest_subband_weight(const RdestFrame& frame, unsigned resolution, unsigned band) {
  const unsigned subband = resolution == 0 ? 0 : 3 * (resolution - 1) + band;
  return subband_weight(frame.irreversible, static_cast<int>(frame.levels), static_cast<int>(resolution),
                        static_cast<int>(band), frame.qstep[subband & 15]);
}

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
      if (dd_j * dl_best >= dd_best * dl_j) best = j;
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
      const int64_t slope = int64_t{log2_domain(clamped)} - log2_domain(static_cast<uint64_t>(spent)) + block.weight;
      group.slope = static_cast<int>(std::clamp<int64_t>(slope, -kHighestSlope, kHighestSlope));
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
  fill_frame(blocks, layers, result);
  return result;
}

int64_t exact_block_units(const RateBlock& block, int kept, int layers) {
  if (kept <= 0) return 0;
  int64_t bytes = 0;
  for (int k = 0; k < kept; ++k) bytes += block.passes[static_cast<size_t>(k)].length;

  // layer l sends up to the smaller of its cumulative count and K, the last layer up to K
  int64_t bits = 0;
  int lblock = 3;
  int sent = 0;
  for (int l = 0; l < layers; ++l) {
    const int target = l + 1 == layers ? kept : std::min(block.layer_passes[static_cast<size_t>(l)], kept);
    if (target <= sent) continue;
    const int count = target - sent;
    int longest = 0;
    for (int k = sent; k < target; ++k) longest = std::max(longest, bit_length(block.passes[static_cast<size_t>(k)].length));
    const int increment = std::max(0, longest - lblock);
    lblock += increment;
    int codeword = 0;
    for (int k = 0; k < count; ++k) codeword += codeword_step(k);
    bits += codeword + increment + 1 + int64_t{count} * lblock;
    sent = target;
  }
  return kUnitsPerByte * bytes + block.zero_planes + block.tree_levels + bits;
}

void fill_frame(const std::vector<RateBlock>& blocks, int layers, RateResult& result) {
  const int64_t allotment = result.allotment;
  result.kept.assign(blocks.size(), 0);
  if (result.full_cost <= allotment) {
    for (size_t b = 0; b < blocks.size(); ++b) result.kept[b] = static_cast<int>(blocks[b].passes.size());
    result.used = result.full_cost;
    return;
  }
  result.trimmed = true;
  std::vector<int>& kept = result.kept;

  // cost per slope bin, highest bin first
  std::map<int, int64_t, std::greater<int>> bins;
  for (const RateGroup& group : result.groups) bins[slope_bin(group.slope)] += group.cost;
  int64_t above = 0;
  result.cut = find_cut(bins, allotment, &result.cut_bin, &above);

  // groups above the cut bin are kept whole; they form a prefix of every block
  int64_t used = 0;
  for (const RateGroup& group : result.groups) {
    if (slope_bin(group.slope) > result.cut_bin) {
      kept[static_cast<size_t>(group.block)] = std::max(kept[static_cast<size_t>(group.block)], group.end_pass);
      used += group.cost;
    }
  }

  // the cut bin in frame order; a group that does not fit is skipped, which also stops
  // its block, because the block's later groups no longer start at its kept count
  for (const RateGroup& group : result.groups) {
    if (slope_bin(group.slope) != result.cut_bin) continue;
    if (used + group.cost > allotment) continue;
    if (kept[static_cast<size_t>(group.block)] != group.first_pass) continue;
    kept[static_cast<size_t>(group.block)] = group.end_pass;
    used += group.cost;
  }
  result.kept_first = kept;
  result.first_used = used;

  // a block whose group at K1 lies in the cut bin was stopped on a skipped group and keeps K1;
  // the groups of every other block from K1 on form the second histogram, all below the cut bin
  std::vector<bool> open(blocks.size(), true);
  for (const RateGroup& group : result.groups)
    if (group.first_pass == result.kept_first[static_cast<size_t>(group.block)] &&
        slope_bin(group.slope) >= result.cut_bin)
      open[static_cast<size_t>(group.block)] = false;
  auto in_second = [&](const RateGroup& group) {
    const size_t b = static_cast<size_t>(group.block);
    return open[b] && group.first_pass >= result.kept_first[b];
  };
  std::map<int, int64_t, std::greater<int>> left_bins;
  for (const RateGroup& group : result.groups)
    if (in_second(group)) left_bins[slope_bin(group.slope)] += group.cost;

  // the second cut bin, where the second histogram first costs more than Q; without one every
  // open block keeps all its groups
  int64_t left = allotment - used;
  int64_t taken = 0;
  result.second_cut = find_cut(left_bins, left, &result.second_cut_bin, &taken);
  for (const RateGroup& group : result.groups) {
    if (in_second(group) && (!result.second_cut || slope_bin(group.slope) > result.second_cut_bin))
      kept[static_cast<size_t>(group.block)] = std::max(kept[static_cast<size_t>(group.block)], group.end_pass);
  }
  result.kept_above = kept;
  left -= taken;

  // the blocks in frame order, with the test of step 3 on the second cut bin's groups, each
  // charged the exact change of its block's cost; leaving a block refunds its bound up to Ka
  // less its exact cost there
  size_t next = 0;
  for (size_t b = 0; b < blocks.size(); ++b) {
    const RateBlock& block = blocks[b];
    int64_t bound = 0;
    for (; next < result.groups.size() && result.groups[next].block == static_cast<int64_t>(b); ++next) {
      const RateGroup& group = result.groups[next];
      if (group.end_pass <= result.kept_above[b]) bound += group.cost;
      if (!result.second_cut || !in_second(group) || slope_bin(group.slope) != result.second_cut_bin) continue;
      if (group.first_pass != kept[b]) continue;
      const int64_t charge =
          exact_block_units(block, group.end_pass, layers) - exact_block_units(block, group.first_pass, layers);
      if (charge > left) continue;
      left -= charge;
      kept[b] = group.end_pass;
    }
    left += bound - exact_block_units(block, result.kept_above[b], layers);
  }
  result.used = allotment - left;
}

}  // namespace fj::model
