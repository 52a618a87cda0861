// Main header, tile-parts and EOC
#include "fj_model_codestream.h"

#include <stdexcept>

namespace fj::model {

namespace {

void put8(std::vector<uint8_t>& out, uint32_t value) { out.push_back(static_cast<uint8_t>(value)); }

void put16(std::vector<uint8_t>& out, uint32_t value) {
  out.push_back(static_cast<uint8_t>(value >> 8));
  out.push_back(static_cast<uint8_t>(value));
}

void put32(std::vector<uint8_t>& out, uint32_t value) {
  put16(out, value >> 16);
  put16(out, value & 0xffff);
}

int band_gain(Band band) {
  switch (band) {
    case Band::LL: return 0;
    case Band::HL:
    case Band::LH: return 1;
    case Band::HH: return 2;
  }
  return 0;
}

Band band_of_number(int subband) {
  if (subband == 0) return Band::LL;
  return static_cast<Band>(1 + (subband - 1) % 3);
}

}  // namespace

int subband_number(int resolution, Band band) {
  return resolution == 0 ? 0 : 3 * (resolution - 1) + static_cast<int>(band);
}

bool CodestreamParams::precincts_coded() const {
  for (int r = 0; r <= levels; ++r) {
    const uint8_t value = precincts[static_cast<size_t>(r)];
    if ((value & 0xf) < 15 || (value >> 4) < 15) return true;
  }
  return false;
}

int CodestreamParams::exponent(int subband) const {
  if (!reversible) return steps[static_cast<size_t>(subband)] >> 11;
  const int bits = image.components.at(0).bits;
  return bits + band_gain(band_of_number(subband)) + (reversible_colour ? 1 : 0);
}

int CodestreamParams::max_planes(int resolution, Band band) const {
  return guard + exponent(subband_number(resolution, band)) - 1;
}

std::vector<uint8_t> main_header(const CodestreamParams& params) {
  const ImageGeometry& image = params.image;
  std::vector<uint8_t> out;
  put16(out, 0xff4f);

  // SIZ
  const int components = static_cast<int>(image.components.size());
  put16(out, 0xff51);
  put16(out, static_cast<uint32_t>(38 + 3 * components));
  put16(out, 0);
  put32(out, static_cast<uint32_t>(image.xsiz));
  put32(out, static_cast<uint32_t>(image.ysiz));
  put32(out, static_cast<uint32_t>(image.xosiz));
  put32(out, static_cast<uint32_t>(image.yosiz));
  put32(out, static_cast<uint32_t>(image.xtsiz));
  put32(out, static_cast<uint32_t>(image.ytsiz));
  put32(out, static_cast<uint32_t>(image.xtosiz));
  put32(out, static_cast<uint32_t>(image.ytosiz));
  put16(out, static_cast<uint32_t>(components));
  for (const ComponentSpec& spec : image.components) {
    put8(out, static_cast<uint32_t>(spec.bits - 1));
    put8(out, static_cast<uint32_t>(spec.xr));
    put8(out, static_cast<uint32_t>(spec.yr));
  }

  // COD
  const bool precincts = params.precincts_coded();
  put16(out, 0xff52);
  put16(out, static_cast<uint32_t>(12 + (precincts ? params.levels + 1 : 0)));
  put8(out, precincts ? 1 : 0);
  put8(out, static_cast<uint32_t>(params.order));
  put16(out, static_cast<uint32_t>(params.layers));
  put8(out, params.colour_transform ? 1 : 0);
  put8(out, static_cast<uint32_t>(params.levels));
  put8(out, static_cast<uint32_t>(params.block_log2 - 2));
  put8(out, static_cast<uint32_t>(params.block_log2 - 2));
  put8(out, kBlockStyle);
  put8(out, params.reversible ? 1 : 0);
  if (precincts)
    for (int r = 0; r <= params.levels; ++r) put8(out, params.precincts[static_cast<size_t>(r)]);

  // QCD
  const int subbands = params.subbands();
  put16(out, 0xff5c);
  if (params.reversible) {
    put16(out, static_cast<uint32_t>(3 + subbands));
    put8(out, static_cast<uint32_t>(params.guard << 5));
    for (int s = 0; s < subbands; ++s) put8(out, static_cast<uint32_t>(params.exponent(s) << 3));
  } else {
    put16(out, static_cast<uint32_t>(3 + 2 * subbands));
    put8(out, static_cast<uint32_t>(params.guard << 5 | 2));
    for (int s = 0; s < subbands; ++s) put16(out, params.steps[static_cast<size_t>(s)]);
  }
  return out;
}

std::vector<int> packet_tile_parts(const TileLayout& layout, int layers, Progression order, bool tile_parts) {
  std::vector<int> parts;
  int part = -1;
  int previous = -1;
  for (const auto& [layer, p] : packet_sequence(layout, layers, order)) {
    const Precinct& precinct = layout.precincts[static_cast<size_t>(p)];
    int first = 0;
    if (tile_parts) {
      switch (order) {
        case Progression::LRCP: first = layer; break;
        case Progression::RLCP:
        case Progression::RPCL: first = precinct.resolution; break;
        case Progression::CPRL: first = precinct.component; break;
        case Progression::PCRL: first = 0; break;
      }
    }
    if (part < 0 || first != previous) ++part;
    previous = first;
    parts.push_back(part);
  }
  return parts;
}

int tile_part_count(const TileLayout& layout, int layers, Progression order, bool tile_parts) {
  const std::vector<int> parts = packet_tile_parts(layout, layers, order, tile_parts);
  return parts.empty() ? 1 : parts.back() + 1;
}

namespace {

void put_tile_part_header(std::vector<uint8_t>& out, int tile_index, int part, int parts, uint64_t packet_bytes) {
  const uint64_t length = kSotBytes + kSodBytes + packet_bytes;
  if (length > 0xffffffffu) throw std::invalid_argument("tile-part longer than Psot can hold");
  if (parts > 255) throw std::invalid_argument("more tile-parts than TNsot can hold");
  put16(out, 0xff90);
  put16(out, 10);
  put16(out, static_cast<uint32_t>(tile_index));
  put32(out, static_cast<uint32_t>(length));
  put8(out, static_cast<uint32_t>(part));
  put8(out, static_cast<uint32_t>(parts));
  put16(out, 0xff93);
}

}  // namespace

void append_tile(std::vector<uint8_t>& out, int tile_index, const std::vector<uint8_t>& packets,
                 const std::vector<PacketInfo>& infos, const std::vector<int>& parts) {
  if (infos.size() != parts.size()) throw std::invalid_argument("one tile-part per packet is needed");
  if (infos.empty()) {
    append_tile_part(out, tile_index, packets);
    return;
  }
  const int count = parts.back() + 1;
  size_t first = 0;
  while (first < infos.size()) {
    size_t end = first;
    while (end < infos.size() && parts[end] == parts[first]) ++end;
    const size_t begin_byte = infos[first].offset;
    const size_t end_byte = end < infos.size() ? infos[end].offset : packets.size();
    put_tile_part_header(out, tile_index, parts[first], count, end_byte - begin_byte);
    out.insert(out.end(), packets.begin() + static_cast<int64_t>(begin_byte),
               packets.begin() + static_cast<int64_t>(end_byte));
    first = end;
  }
}

void append_tile_part(std::vector<uint8_t>& out, int tile_index, const std::vector<uint8_t>& packets) {
  put_tile_part_header(out, tile_index, 0, 1, packets.size());
  out.insert(out.end(), packets.begin(), packets.end());
}

void append_eoc(std::vector<uint8_t>& out) { put16(out, 0xffd9); }

bool parse_codestream(const std::vector<uint8_t>& stream, CodestreamView* view, std::string* error) {
  *view = CodestreamView();
  auto u16 = [&](size_t at) { return static_cast<uint32_t>(stream[at] << 8 | stream[at + 1]); };
  auto fault = [&](const std::string& text, size_t at) {
    *error = text + " at byte " + std::to_string(at);
    return false;
  };

  // Main header up to the first SOT
  if (stream.size() < 4 || u16(0) != 0xff4f) return fault("no SOC", 0);
  size_t at = 2;
  while (true) {
    if (at + 4 > stream.size()) return fault("main header runs past the end", at);
    const uint32_t marker = u16(at);
    if (marker == 0xff90) break;
    if ((marker >> 8) != 0xff) return fault("no marker", at);
    at += 2 + u16(at + 2);
  }
  view->main_header_bytes = at;

  // Tile-parts
  int tile = -1;
  while (at + 2 <= stream.size() && u16(at) == 0xff90) {
    if (at + kSotBytes + kSodBytes > stream.size()) return fault("SOT runs past the end", at);
    TilePartView part;
    part.offset = at;
    part.tile = static_cast<int>(u16(at + 4));
    part.length = static_cast<size_t>(u16(at + 6)) << 16 | u16(at + 8);
    part.part = stream[at + 10];
    part.parts = stream[at + 11];
    if (u16(at + 2) != 10) return fault("Lsot is not 10", at);
    if (u16(at + 12) != 0xff93) return fault("no SOD after SOT", at + 12);
    if (part.length < kSotBytes + kSodBytes || at + part.length > stream.size())
      return fault("Psot " + std::to_string(part.length) + " runs past the codestream", at);

    if (part.part == 0) {
      if (tile >= 0 && view->tile_parts.back().part + 1 != view->tile_parts.back().parts)
        return fault("tile " + std::to_string(tile) + " ends before its last tile-part", at);
      if (part.tile <= tile) return fault("tile " + std::to_string(part.tile) + " out of order", at);
      if (part.parts == 0) return fault("TNsot 0", at);
      tile = part.tile;
      view->tiles.emplace_back(tile, std::vector<uint8_t>());
    } else {
      const TilePartView& last = view->tile_parts.empty() ? part : view->tile_parts.back();
      if (view->tile_parts.empty() || part.tile != tile || part.part != last.part + 1 || part.parts != last.parts)
        return fault("tile-part " + std::to_string(part.part) + " of tile " + std::to_string(part.tile) +
                         " out of sequence",
                     at);
    }
    if (part.part >= part.parts) return fault("TPsot not below TNsot", at);
    std::vector<uint8_t>& data = view->tiles.back().second;
    data.insert(data.end(), stream.begin() + static_cast<int64_t>(at + kSotBytes + kSodBytes),
                stream.begin() + static_cast<int64_t>(at + part.length));
    view->tile_parts.push_back(part);
    at += part.length;
  }
  if (tile >= 0 && view->tile_parts.back().part + 1 != view->tile_parts.back().parts)
    return fault("tile " + std::to_string(tile) + " ends before its last tile-part", at);
  if (at + 2 != stream.size() || u16(at) != 0xffd9) return fault("EOC is not the last marker", at);
  return true;
}

}  // namespace fj::model
