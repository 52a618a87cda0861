// Post-compression optimal truncation of an irreversible frame
#include "fj_model_pcrd.h"

#include <algorithm>
#include <cmath>
#include <map>
#include <stdexcept>

#include "fj_model_codestream.h"
#include "fj_model_t2.h"

namespace fj::model {

namespace {

constexpr int64_t kEnergyTile = 512;

// One segment of a block's convex hull
struct Segment {
  size_t block = 0;
  int first = 0;  // passes before the segment
  int last = 0;   // passes after it
  int64_t bytes = 0;
  double slope = 0;
};

}  // namespace

std::vector<double> synthesis_energies(int levels) {
  static std::map<int, std::vector<double>> cache;
  auto found = cache.find(levels);
  if (found != cache.end()) return found->second;

  const Rect tile{0, 0, kEnergyTile, kEnergyTile};
  std::vector<RealBand> bands;
  bands.push_back(RealBand{subband_rect(tile, levels, 0, Band::LL), {}});
  for (int r = 1; r <= levels; ++r)
    for (Band band : {Band::HL, Band::LH, Band::HH}) bands.push_back(RealBand{subband_rect(tile, levels, r, band), {}});
  for (RealBand& band : bands) band.values.assign(static_cast<size_t>(band.area.area()), 0.0);

  std::vector<double> energies;
  for (RealBand& band : bands) {
    const size_t middle = static_cast<size_t>(band.area.height() / 2 * band.area.width() + band.area.width() / 2);
    band.values[middle] = 1.0;
    double energy = 0;
    for (double value : synthesis_97(tile, levels, bands)) energy += value * value;
    energies.push_back(energy);
    band.values[middle] = 0.0;
  }
  cache[levels] = energies;
  return energies;
}

int64_t truncated_size(const EncoderConfig& config, const EncodedFrame& full, const std::vector<int>& kept) {
  const bool tile_parts = (config.at(FJ_CFG_FORMAT) & FJ_CFG_FORMAT_TILE_PARTS_MASK) != 0;
  const int layers = static_cast<int>(config.layers());
  const Progression order = static_cast<Progression>(config.order());
  int64_t size = full.main_header_bytes + 2;
  size_t next = 0;
  for (const EncodedTile& tile : full.tiles) {
    std::vector<std::vector<fj_model::CodedPass>> prefixes;
    prefixes.reserve(tile.blocks.size());
    std::vector<PacketBlock> blocks;
    for (const EncodedBlock& block : tile.blocks) {
      const int count = kept.at(next++);
      prefixes.emplace_back(block.coded.passes.begin(), block.coded.passes.begin() + count);
      PacketBlock packet;
      packet.zero_planes = block.zero_planes;
      packet.layer_passes.fill(count);
      blocks.push_back(packet);
    }
    for (size_t b = 0; b < blocks.size(); ++b) blocks[b].passes = &prefixes[b];
    std::vector<PacketInfo> packets;
    size += static_cast<int64_t>(encode_tile_packets(tile.layout, blocks, layers, order, &packets).size());
    size += (kSotBytes + kSodBytes) * tile_part_count(tile.layout, layers, order, tile_parts);
  }
  return size;
}

PcrdResult pcrd_truncate(const EncoderConfig& config, const EncodedFrame& full, const std::vector<Plane>& input,
                         int64_t target_bytes) {
  if (config.filter() != 1) throw std::invalid_argument("pcrd_truncate: irreversible frames only");
  const int levels = static_cast<int>(config.levels());
  const int bits = input.at(0).bits;
  const std::vector<double> energies = synthesis_energies(levels);
  const double ict_energy[3] = {3.0, 0.34413 * 0.34413 + 1.772 * 1.772, 1.402 * 1.402 + 0.71414 * 0.71414};
  const bool ict = config.mct() == 2;

  // convex hull of every block, distortion in image units
  std::vector<Segment> segments;
  std::vector<const EncodedBlock*> blocks;
  for (const EncodedTile& tile : full.tiles) {
    for (const EncodedBlock& block : tile.blocks) {
      const size_t index = blocks.size();
      blocks.push_back(&block);
      const LayoutBlock& layout = block.layout;
      const int subband = static_cast<int>(subband_index(layout.resolution, layout.band));
      const double step = subband_step(config, subband, bits);
      const double weight = step * step * energies[static_cast<size_t>(subband)] *
                            (ict ? ict_energy[layout.component] : 1.0);
      const std::vector<fj_model::CodedPass>& passes = block.coded.passes;
      std::vector<double> rate(passes.size() + 1, 0.0);
      std::vector<double> gain(passes.size() + 1, 0.0);
      for (size_t k = 0; k < passes.size(); ++k) {
        rate[k + 1] = rate[k] + passes[k].length;
        gain[k + 1] = gain[k] + weight * std::ldexp(static_cast<double>(passes[k].distortion), 2 * passes[k].plane - 6);
      }
      size_t start = 0;
      while (start < passes.size()) {
        size_t best = start + 1;
        for (size_t j = start + 2; j <= passes.size(); ++j)
          if ((gain[j] - gain[start]) * (rate[best] - rate[start]) >=
              (gain[best] - gain[start]) * (rate[j] - rate[start]))
            best = j;
        Segment segment;
        segment.block = index;
        segment.first = static_cast<int>(start);
        segment.last = static_cast<int>(best);
        segment.bytes = static_cast<int64_t>(rate[best] - rate[start]);
        segment.slope = (gain[best] - gain[start]) / std::max(1.0, rate[best] - rate[start]);
        segments.push_back(segment);
        start = best;
      }
    }
  }
  std::stable_sort(segments.begin(), segments.end(),
                   [](const Segment& a, const Segment& b) { return a.slope > b.slope; });

  // largest prefix of the slope order whose codestream fits, then a fill of later segments;
  // the header bytes are found by building the packets, so the data target shrinks until it fits
  PcrdResult result;
  int64_t data_target = target_bytes - full.fixed_bytes;
  for (int attempt = 0; attempt < 40; ++attempt) {
    std::vector<int> kept(blocks.size(), 0);
    std::vector<bool> stopped(blocks.size(), false);
    int64_t data = 0;
    for (const Segment& segment : segments) {
      if (stopped[segment.block] || kept[segment.block] != segment.first) continue;
      if (data + segment.bytes > data_target) {
        stopped[segment.block] = true;
        continue;
      }
      data += segment.bytes;
      kept[segment.block] = segment.last;
    }
    const int64_t size = truncated_size(config, full, kept);
    if (size <= target_bytes || data == 0) {
      result.bytes = size;
      result.data_bytes = data;
      result.kept = kept;
      break;
    }
    data_target -= std::max<int64_t>(1, size - target_bytes);
  }
  if (result.kept.empty()) throw std::runtime_error("pcrd_truncate: no cut fits the target");

  // reconstruction of the kept passes
  std::vector<ReceivedTile> tiles;
  size_t next = 0;
  for (const EncodedTile& tile : full.tiles) {
    ReceivedTile received;
    for (const EncodedBlock& block : tile.blocks) {
      ReceivedBlock out;
      const int count = result.kept[next++];
      out.planes = block.planes;
      for (int k = 0; k < count; ++k) out.passes.push_back(block.coded.passes[static_cast<size_t>(k)].bytes);
      received.blocks.push_back(std::move(out));
    }
    tiles.push_back(std::move(received));
  }
  result.planes = reconstruct_frame(config, tiles);
  result.psnr = psnr(input, result.planes);
  return result;
}

}  // namespace fj::model
