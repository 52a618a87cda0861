// Tier-2: precincts, tag trees, packet headers and bodies, progression orders
#include "fj_model_t2.h"

#include <algorithm>
#include <stdexcept>
#include <tuple>

namespace fj::model {

// Header bits
void HeaderWriter::bit(int value) {
  current_ = current_ << 1 | (value ? 1u : 0u);
  ++filled_;
  ++count_;
  if (filled_ == capacity_) {
    const uint8_t byte = static_cast<uint8_t>(current_);
    bytes_.push_back(byte);
    current_ = 0;
    filled_ = 0;
    capacity_ = byte == 0xff ? 7 : 8;
  }
}

void HeaderWriter::bits(uint32_t value, int count) {
  for (int i = count - 1; i >= 0; --i) bit(static_cast<int>((value >> i) & 1u));
}

std::vector<uint8_t> HeaderWriter::finish() {
  if (filled_ > 0) {
    bytes_.push_back(static_cast<uint8_t>(current_ << (capacity_ - filled_)));
    current_ = 0;
    filled_ = 0;
  }
  if (!bytes_.empty() && bytes_.back() == 0xff) bytes_.push_back(0x00);
  std::vector<uint8_t> result;
  result.swap(bytes_);
  capacity_ = 8;
  count_ = 0;
  return result;
}

int HeaderReader::bit() {
  if (left_ == 0) {
    if (position_ >= size_) {
      overrun_ = true;
      return 0;
    }
    current_ = data_[position_++];
    left_ = last_was_ff_ ? 7 : 8;
    last_was_ff_ = current_ == 0xff;
  }
  --left_;
  return (current_ >> left_) & 1;
}

uint32_t HeaderReader::bits(int count) {
  uint32_t value = 0;
  for (int i = 0; i < count; ++i) value = value << 1 | static_cast<uint32_t>(bit());
  return value;
}

size_t HeaderReader::finish() {
  left_ = 0;
  if (last_was_ff_) {
    if (position_ >= size_ || data_[position_] != 0x00) overrun_ = true;
    ++position_;
    last_was_ff_ = false;
  }
  return position_;
}

// Tag trees
TagTree::TagTree(int64_t columns, int64_t rows) : columns_(columns), rows_(rows) {
  if (columns <= 0 || rows <= 0) return;
  std::vector<std::pair<int64_t, int64_t>> sizes;
  int64_t width = columns;
  int64_t height = rows;
  sizes.emplace_back(width, height);
  while (width > 1 || height > 1) {
    width = (width + 1) / 2;
    height = (height + 1) / 2;
    sizes.emplace_back(width, height);
  }
  levels_ = static_cast<int>(sizes.size());

  int64_t total = 0;
  for (const auto& size : sizes) total += size.first * size.second;
  nodes_.assign(static_cast<size_t>(total), Node());

  int64_t level_start = 0;
  for (size_t level = 0; level + 1 < sizes.size(); ++level) {
    const int64_t next_start = level_start + sizes[level].first * sizes[level].second;
    for (int64_t y = 0; y < sizes[level].second; ++y) {
      for (int64_t x = 0; x < sizes[level].first; ++x) {
        nodes_[static_cast<size_t>(level_start + y * sizes[level].first + x)].parent =
            next_start + (y / 2) * sizes[level + 1].first + x / 2;
      }
    }
    level_start = next_start;
  }
}

void TagTree::build() {
  const int64_t leaf_count = leaves();
  for (size_t i = static_cast<size_t>(leaf_count); i < nodes_.size(); ++i) nodes_[i].value = INT32_MAX;
  for (size_t i = 0; i < nodes_.size(); ++i) {
    const int64_t parent = nodes_[i].parent;
    if (parent >= 0) {
      Node& up = nodes_[static_cast<size_t>(parent)];
      up.value = std::min(up.value, nodes_[i].value);
    }
  }
  reset_state();
}

void TagTree::reset_state() {
  for (Node& node : nodes_) {
    node.low = 0;
    node.known = false;
  }
}

void TagTree::encode(HeaderWriter& writer, int64_t leaf, int threshold) {
  int low = 0;
  std::vector<int64_t> path;
  for (int64_t node = leaf; node >= 0; node = nodes_[static_cast<size_t>(node)].parent) path.push_back(node);
  std::reverse(path.begin(), path.end());

  for (int64_t index : path) {
    Node& node = nodes_[static_cast<size_t>(index)];
    if (low > node.low) {
      node.low = low;
    } else {
      low = node.low;
    }
    while (low < threshold) {
      if (low >= node.value) {
        if (!node.known) {
          writer.bit(1);
          node.known = true;
        }
        break;
      }
      writer.bit(0);
      ++low;
    }
    node.low = low;
  }
}

int TagTree::decode(HeaderReader& reader, int64_t leaf, int threshold) {
  std::vector<int64_t> path;
  for (int64_t node = leaf; node >= 0; node = nodes_[static_cast<size_t>(node)].parent) path.push_back(node);
  std::reverse(path.begin(), path.end());

  // the decoder keeps its own values, so the encoder's are ignored here
  int low = 0;
  for (int64_t index : path) {
    Node& node = nodes_[static_cast<size_t>(index)];
    if (low > node.low) {
      node.low = low;
    } else {
      low = node.low;
    }
    while (low < threshold && !node.known) {
      if (reader.bit()) {
        node.known = true;
        node.value = low;
      } else {
        ++low;
      }
    }
    node.low = low;
  }
  const Node& end = nodes_[static_cast<size_t>(leaf)];
  return end.known ? end.value : low;
}

// Pass-count codewords
void put_pass_count(HeaderWriter& writer, int passes) {
  if (passes < 1 || passes > 164) throw std::invalid_argument("pass count out of range");
  if (passes == 1) {
    writer.bit(0);
  } else if (passes == 2) {
    writer.bits(0x2, 2);
  } else if (passes <= 5) {
    writer.bits(0x3, 2);
    writer.bits(static_cast<uint32_t>(passes - 3), 2);
  } else if (passes <= 36) {
    writer.bits(0xf, 4);
    writer.bits(static_cast<uint32_t>(passes - 6), 5);
  } else {
    writer.bits(0x1ff, 9);
    writer.bits(static_cast<uint32_t>(passes - 37), 7);
  }
}

int get_pass_count(HeaderReader& reader) {
  if (!reader.bit()) return 1;
  if (!reader.bit()) return 2;
  const uint32_t two = reader.bits(2);
  if (two != 3) return 3 + static_cast<int>(two);
  const uint32_t five = reader.bits(5);
  if (five != 31) return 6 + static_cast<int>(five);
  return 37 + static_cast<int>(reader.bits(7));
}

int pass_count_bits(int passes) {
  if (passes <= 1) return 1;
  if (passes == 2) return 2;
  if (passes <= 5) return 4;
  if (passes <= 36) return 9;
  return 16;
}

int length_bits(uint32_t length) {
  int bits = 0;
  while (bits < 32 && (length >> bits) != 0) ++bits;
  return std::max(bits, 1);
}

// Precincts and the block partition
TileLayout tile_layout(const ImageGeometry& image, const TileGeometry& tile, int block_log2,
                       const PrecinctExponents& exponents) {
  TileLayout layout;
  layout.levels = tile.coding.levels;
  layout.components = static_cast<int>(tile.components.size());
  const int levels = layout.levels;

  struct BandGrid {
    int64_t precinct;
    size_t band;
    Rect region;  // subband coordinates
    int xcb;
    int ycb;
  };
  std::vector<BandGrid> grids;

  for (const TileComponent& component : tile.components) {
    const ComponentSpec& spec = image.components.at(static_cast<size_t>(component.component));
    for (int r = 0; r <= levels; ++r) {
      const int ppx = exponents[static_cast<size_t>(r)] & 0xf;
      const int ppy = exponents[static_cast<size_t>(r)] >> 4;
      if (r > 0 && (ppx == 0 || ppy == 0)) throw std::invalid_argument("precinct exponent 0 above resolution 0");
      const int band_ppx = r > 0 ? ppx - 1 : ppx;
      const int band_ppy = r > 0 ? ppy - 1 : ppy;
      const int xcb = std::min(block_log2, band_ppx);
      const int ycb = std::min(block_log2, band_ppy);

      const Rect resolution = resolution_rect(component.area, levels, r);
      int64_t px0 = 0, py0 = 0, wide = 0, high = 0;
      if (!resolution.empty()) {
        px0 = floor_div(resolution.x0, int64_t{1} << ppx);
        py0 = floor_div(resolution.y0, int64_t{1} << ppy);
        wide = ceil_div(resolution.x1, int64_t{1} << ppx) - px0;
        high = ceil_div(resolution.y1, int64_t{1} << ppy) - py0;
      }

      const std::vector<Band> bands =
          r == 0 ? std::vector<Band>{Band::LL} : std::vector<Band>{Band::HL, Band::LH, Band::HH};
      for (int64_t ky = 0; ky < high; ++ky) {
        for (int64_t kx = 0; kx < wide; ++kx) {
          Precinct precinct;
          precinct.component = component.component;
          precinct.resolution = r;
          precinct.index = ky * wide + kx;
          const int shift_x = ppx + levels - r;
          const int shift_y = ppy + levels - r;
          precinct.visit_x = std::max(tile.area.x0, spec.xr * ((px0 + kx) << shift_x));
          precinct.visit_y = std::max(tile.area.y0, spec.yr * ((py0 + ky) << shift_y));
          const int64_t id = static_cast<int64_t>(layout.precincts.size());

          for (size_t b = 0; b < bands.size(); ++b) {
            const Rect subband = subband_rect(component.area, levels, r, bands[b]);
            const Rect cell{(px0 + kx) << band_ppx, (py0 + ky) << band_ppy, (px0 + kx + 1) << band_ppx,
                            (py0 + ky + 1) << band_ppy};
            const Rect region{std::max(subband.x0, cell.x0), std::max(subband.y0, cell.y0),
                              std::min(subband.x1, cell.x1), std::min(subband.y1, cell.y1)};
            PrecinctBand grid;
            grid.band = bands[b];
            if (!region.empty()) {
              grid.columns = ceil_div(region.x1, int64_t{1} << xcb) - floor_div(region.x0, int64_t{1} << xcb);
              grid.rows = ceil_div(region.y1, int64_t{1} << ycb) - floor_div(region.y0, int64_t{1} << ycb);
            }
            precinct.bands.push_back(grid);
            grids.push_back(BandGrid{id, b, region, xcb, ycb});
          }
          layout.precincts.push_back(precinct);
        }
      }
    }
  }

  // Geometric order: component, resolution, subband, precinct, raster
  std::vector<size_t> order(grids.size());
  for (size_t i = 0; i < order.size(); ++i) order[i] = i;
  std::stable_sort(order.begin(), order.end(), [&](size_t a, size_t b) {
    const Precinct& pa = layout.precincts[static_cast<size_t>(grids[a].precinct)];
    const Precinct& pb = layout.precincts[static_cast<size_t>(grids[b].precinct)];
    return std::make_tuple(pa.component, pa.resolution, grids[a].band, pa.index) <
           std::make_tuple(pb.component, pb.resolution, grids[b].band, pb.index);
  });

  for (size_t i : order) {
    const BandGrid& grid = grids[i];
    Precinct& precinct = layout.precincts[static_cast<size_t>(grid.precinct)];
    PrecinctBand& band = precinct.bands[grid.band];
    if (grid.region.empty()) continue;
    const TagTree tree(band.columns, band.rows);
    const int64_t bx0 = floor_div(grid.region.x0, int64_t{1} << grid.xcb);
    const int64_t by0 = floor_div(grid.region.y0, int64_t{1} << grid.ycb);
    for (int64_t y = 0; y < band.rows; ++y) {
      for (int64_t x = 0; x < band.columns; ++x) {
        LayoutBlock block;
        block.component = precinct.component;
        block.resolution = precinct.resolution;
        block.band = band.band;
        block.precinct = grid.precinct;
        block.area = Rect{std::max(grid.region.x0, (bx0 + x) << grid.xcb), std::max(grid.region.y0, (by0 + y) << grid.ycb),
                          std::min(grid.region.x1, (bx0 + x + 1) << grid.xcb),
                          std::min(grid.region.y1, (by0 + y + 1) << grid.ycb)};
        block.tree_levels = tree.levels();
        band.blocks.push_back(static_cast<int64_t>(layout.blocks.size()));
        layout.blocks.push_back(block);
      }
    }
  }

  // The first block of each precinct in packet order carries the precinct's rounding cost
  for (const Precinct& precinct : layout.precincts) {
    for (const PrecinctBand& band : precinct.bands) {
      if (!band.blocks.empty()) {
        layout.blocks[static_cast<size_t>(band.blocks.front())].first_of_precinct = true;
        break;
      }
    }
  }
  return layout;
}

// Progression orders (Annex B.12)
std::vector<std::pair<int, int64_t>> packet_sequence(const TileLayout& layout, int layers, Progression order) {
  std::vector<std::pair<int, int64_t>> sequence;
  const int64_t count = static_cast<int64_t>(layout.precincts.size());
  std::vector<int64_t> precincts(static_cast<size_t>(count));
  for (int64_t i = 0; i < count; ++i) precincts[static_cast<size_t>(i)] = i;

  auto key = [&](int64_t i) -> const Precinct& { return layout.precincts[static_cast<size_t>(i)]; };
  switch (order) {
    case Progression::LRCP:
    case Progression::RLCP:
      std::stable_sort(precincts.begin(), precincts.end(), [&](int64_t a, int64_t b) {
        return std::make_tuple(key(a).resolution, key(a).component, key(a).index) <
               std::make_tuple(key(b).resolution, key(b).component, key(b).index);
      });
      break;
    case Progression::RPCL:
      std::stable_sort(precincts.begin(), precincts.end(), [&](int64_t a, int64_t b) {
        return std::make_tuple(key(a).resolution, key(a).visit_y, key(a).visit_x, key(a).component, key(a).index) <
               std::make_tuple(key(b).resolution, key(b).visit_y, key(b).visit_x, key(b).component, key(b).index);
      });
      break;
    case Progression::PCRL:
      std::stable_sort(precincts.begin(), precincts.end(), [&](int64_t a, int64_t b) {
        return std::make_tuple(key(a).visit_y, key(a).visit_x, key(a).component, key(a).resolution, key(a).index) <
               std::make_tuple(key(b).visit_y, key(b).visit_x, key(b).component, key(b).resolution, key(b).index);
      });
      break;
    case Progression::CPRL:
      std::stable_sort(precincts.begin(), precincts.end(), [&](int64_t a, int64_t b) {
        return std::make_tuple(key(a).component, key(a).visit_y, key(a).visit_x, key(a).resolution, key(a).index) <
               std::make_tuple(key(b).component, key(b).visit_y, key(b).visit_x, key(b).resolution, key(b).index);
      });
      break;
  }

  if (order == Progression::LRCP) {
    for (int l = 0; l < layers; ++l)
      for (int64_t p : precincts) sequence.emplace_back(l, p);
  } else if (order == Progression::RLCP) {
    size_t start = 0;
    while (start < precincts.size()) {
      size_t end = start;
      const int r = key(precincts[start]).resolution;
      while (end < precincts.size() && key(precincts[end]).resolution == r) ++end;
      for (int l = 0; l < layers; ++l)
        for (size_t i = start; i < end; ++i) sequence.emplace_back(l, precincts[i]);
      start = end;
    }
  } else {
    for (int64_t p : precincts)
      for (int l = 0; l < layers; ++l) sequence.emplace_back(l, p);
  }
  return sequence;
}

namespace {

struct BlockState {
  bool included = false;
  int passes_sent = 0;
  int lblock = kLblockStart;
};

struct PrecinctTrees {
  std::vector<TagTree> inclusion;
  std::vector<TagTree> zero_planes;
};

int first_layer(const PacketBlock& block, int layers) {
  for (int l = 0; l < layers; ++l)
    if (block.layer_passes[static_cast<size_t>(l)] > 0) return l;
  return layers;
}

}  // namespace

namespace {

// Every packet of the tile; bodies are appended only when copy_bodies is set, and body_bytes
// counts them either way
std::vector<uint8_t> build_tile_packets(const TileLayout& layout, const std::vector<PacketBlock>& blocks, int layers,
                                        Progression order, std::vector<PacketInfo>* packets, bool copy_bodies,
                                        int64_t* body_bytes) {
  if (blocks.size() != layout.blocks.size()) throw std::invalid_argument("block count does not match the layout");
  if (layers < 1 || layers > kMaxLayers) throw std::invalid_argument("layer count");

  std::vector<PrecinctTrees> trees(layout.precincts.size());
  for (size_t p = 0; p < layout.precincts.size(); ++p) {
    for (const PrecinctBand& band : layout.precincts[p].bands) {
      TagTree inclusion(band.columns, band.rows);
      TagTree zero(band.columns, band.rows);
      for (size_t i = 0; i < band.blocks.size(); ++i) {
        const PacketBlock& block = blocks[static_cast<size_t>(band.blocks[i])];
        inclusion.set_value(static_cast<int64_t>(i), first_layer(block, layers));
        zero.set_value(static_cast<int64_t>(i), block.zero_planes);
      }
      inclusion.build();
      zero.build();
      trees[p].inclusion.push_back(inclusion);
      trees[p].zero_planes.push_back(zero);
    }
  }

  std::vector<BlockState> states(blocks.size());
  std::vector<uint8_t> out;
  for (const auto& [layer, p] : packet_sequence(layout, layers, order)) {
    const Precinct& precinct = layout.precincts[static_cast<size_t>(p)];
    PacketInfo info;
    info.layer = layer;
    info.precinct = p;
    info.offset = out.size();

    auto new_passes = [&](int64_t index) {
      const PacketBlock& block = blocks[static_cast<size_t>(index)];
      return block.layer_passes[static_cast<size_t>(layer)] - states[static_cast<size_t>(index)].passes_sent;
    };

    bool any = false;
    for (const PrecinctBand& band : precinct.bands)
      for (int64_t index : band.blocks) any = any || new_passes(index) > 0;

    HeaderWriter header;
    std::vector<uint8_t> body;
    header.bit(any ? 1 : 0);
    if (any) {
      for (size_t b = 0; b < precinct.bands.size(); ++b) {
        const PrecinctBand& band = precinct.bands[b];
        for (size_t i = 0; i < band.blocks.size(); ++i) {
          const int64_t index = band.blocks[i];
          const PacketBlock& block = blocks[static_cast<size_t>(index)];
          BlockState& state = states[static_cast<size_t>(index)];
          const int passes = new_passes(index);

          // inclusion
          if (!state.included) {
            trees[static_cast<size_t>(p)].inclusion[b].encode(header, static_cast<int64_t>(i), layer + 1);
          } else {
            header.bit(passes > 0 ? 1 : 0);
          }
          if (passes <= 0) continue;

          // zero bit planes at the first inclusion
          if (!state.included) {
            trees[static_cast<size_t>(p)].zero_planes[b].encode(header, static_cast<int64_t>(i), block.zero_planes + 1);
            state.included = true;
          }

          put_pass_count(header, passes);

          // Lblock increment, then one length per pass
          int needed = 0;
          for (int k = state.passes_sent; k < state.passes_sent + passes; ++k)
            needed = std::max(needed, length_bits(static_cast<uint32_t>((*block.passes)[static_cast<size_t>(k)].length)));
          const int increment = std::max(0, needed - state.lblock);
          for (int k = 0; k < increment; ++k) header.bit(1);
          header.bit(0);
          state.lblock += increment;
          for (int k = state.passes_sent; k < state.passes_sent + passes; ++k) {
            const fj_model::CodedPass& pass = (*block.passes)[static_cast<size_t>(k)];
            header.bits(static_cast<uint32_t>(pass.length), state.lblock);
            if (copy_bodies) body.insert(body.end(), pass.bytes.begin(), pass.bytes.begin() + pass.length);
            *body_bytes += pass.length;
          }
          state.passes_sent += passes;
          info.included.push_back(index);
        }
      }
    }

    const std::vector<uint8_t> header_bytes = header.finish();
    out.insert(out.end(), header_bytes.begin(), header_bytes.end());
    out.insert(out.end(), body.begin(), body.end());
    info.header_bytes = header_bytes.size();
    info.body_bytes = body.size();
    if (packets) packets->push_back(info);
  }
  return out;
}

}  // namespace

std::vector<uint8_t> encode_tile_packets(const TileLayout& layout, const std::vector<PacketBlock>& blocks, int layers,
                                         Progression order, std::vector<PacketInfo>* packets) {
  int64_t body_bytes = 0;
  return build_tile_packets(layout, blocks, layers, order, packets, true, &body_bytes);
}

int64_t tile_packet_bytes(const TileLayout& layout, const std::vector<PacketBlock>& blocks, int layers,
                          Progression order) {
  int64_t body_bytes = 0;
  const std::vector<uint8_t> headers = build_tile_packets(layout, blocks, layers, order, nullptr, false, &body_bytes);
  return static_cast<int64_t>(headers.size()) + body_bytes;
}

bool decode_tile_packets(const TileLayout& layout, const uint8_t* data, size_t size, int layers, Progression order,
                         std::vector<ParsedBlock>* blocks, std::string* error) {
  blocks->assign(layout.blocks.size(), ParsedBlock());
  std::vector<PrecinctTrees> trees(layout.precincts.size());
  for (size_t p = 0; p < layout.precincts.size(); ++p) {
    for (const PrecinctBand& band : layout.precincts[p].bands) {
      trees[p].inclusion.emplace_back(band.columns, band.rows);
      trees[p].zero_planes.emplace_back(band.columns, band.rows);
    }
  }
  std::vector<BlockState> states(layout.blocks.size());

  size_t position = 0;
  int packet_number = 0;
  for (const auto& [layer, p] : packet_sequence(layout, layers, order)) {
    const Precinct& precinct = layout.precincts[static_cast<size_t>(p)];
    if (position >= size) {
      *error = "packet " + std::to_string(packet_number) + " starts past the tile data";
      return false;
    }
    HeaderReader reader(data + position, size - position);
    struct Pending {
      int64_t index;
      std::vector<uint32_t> lengths;
    };
    std::vector<Pending> pending;

    if (reader.bit()) {
      for (size_t b = 0; b < precinct.bands.size(); ++b) {
        const PrecinctBand& band = precinct.bands[b];
        for (size_t i = 0; i < band.blocks.size(); ++i) {
          const int64_t index = band.blocks[i];
          BlockState& state = states[static_cast<size_t>(index)];
          ParsedBlock& parsed = (*blocks)[static_cast<size_t>(index)];
          bool included;
          if (!state.included) {
            included = trees[static_cast<size_t>(p)].inclusion[b].decode(reader, static_cast<int64_t>(i), layer + 1) <=
                       layer;
          } else {
            included = reader.bit() != 0;
          }
          if (!included) continue;
          if (!state.included) {
            int threshold = 1;
            int value;
            while ((value = trees[static_cast<size_t>(p)].zero_planes[b].decode(reader, static_cast<int64_t>(i),
                                                                               threshold)) >= threshold) {
              ++threshold;
              if (threshold > 64 || reader.overrun()) {
                *error = "zero bit-plane tag tree does not end";
                return false;
              }
            }
            parsed.zero_planes = value;
            parsed.first_layer = layer;
            state.included = true;
          }
          const int passes = get_pass_count(reader);
          while (reader.bit()) ++state.lblock;
          Pending entry{index, {}};
          for (int k = 0; k < passes; ++k) entry.lengths.push_back(reader.bits(state.lblock));
          pending.push_back(entry);
        }
      }
    }
    position += reader.finish();
    if (reader.overrun()) {
      *error = "packet " + std::to_string(packet_number) + " header runs past the tile data";
      return false;
    }
    for (const Pending& entry : pending) {
      ParsedBlock& parsed = (*blocks)[static_cast<size_t>(entry.index)];
      parsed.packets.push_back(packet_number);
      for (uint32_t length : entry.lengths) {
        if (position + length > size) {
          *error = "packet " + std::to_string(packet_number) + " body runs past the tile data";
          return false;
        }
        parsed.passes.emplace_back(data + position, data + position + length);
        position += length;
      }
    }
    ++packet_number;
  }
  if (position != size) {
    *error = "tile data has " + std::to_string(size - position) + " bytes after its last packet";
    return false;
  }
  return true;
}

}  // namespace fj::model
