// Main header, tile-parts and EOC
#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <utility>
#include <vector>

#include "fj_model_frame.h"
#include "fj_model_t2.h"

namespace fj::model {

constexpr int kSocBytes = 2;
constexpr int kEocBytes = 2;
constexpr int kSotBytes = 12;
constexpr int kSodBytes = 2;
constexpr uint8_t kBlockStyle = 0x0e;  // RESET, TERMALL, VCAUSAL

struct CodestreamParams {
  ImageGeometry image;
  int levels = 5;
  int block_log2 = 6;
  int layers = 1;
  Progression order = Progression::LRCP;
  bool colour_transform = false;
  bool reversible_colour = false;  // RCT, which adds one bit to every exponent
  bool reversible = true;          // 5/3
  int guard = 2;
  bool tile_parts = false;         // CFG_FORMAT.TILE_PARTS
  PrecinctExponents precincts{};   // resolutions 0 to levels are used
  std::array<uint16_t, 16> steps{};

  bool precincts_coded() const;
  int subbands() const { return 1 + 3 * levels; }
  // Exponent of subband s in the standard's order (LL, then HL, LH, HH from the lowest resolution)
  int exponent(int subband) const;
  // Mb of a subband, guard bits plus exponent minus one
  int max_planes(int resolution, Band band) const;
};

// SOC, SIZ, COD and QCD
std::vector<uint8_t> main_header(const CodestreamParams& params);

// Tile-part of each packet of a tile, in packet order. A tile-part starts at each step of the
// order's first index that has a packet (layer, resolution or component); PCRL keeps one.
std::vector<int> packet_tile_parts(const TileLayout& layout, int layers, Progression order, bool tile_parts);

// Tile-parts of a tile, each costing SOT and SOD in rate control
int tile_part_count(const TileLayout& layout, int layers, Progression order, bool tile_parts);

// SOT, SOD and the packets of every tile-part of a tile; parts gives each packet's tile-part
void append_tile(std::vector<uint8_t>& out, int tile_index, const std::vector<uint8_t>& packets,
                 const std::vector<PacketInfo>& infos, const std::vector<int>& parts);

// The tile as one tile-part
void append_tile_part(std::vector<uint8_t>& out, int tile_index, const std::vector<uint8_t>& packets);
void append_eoc(std::vector<uint8_t>& out);

// A codestream cut into its main header and tile-parts, for checks on bytes the block wrote
struct TilePartView {
  int tile = 0;
  int part = 0;        // TPsot
  int parts = 0;       // TNsot
  size_t offset = 0;   // of SOT
  size_t length = 0;   // Psot
};

struct CodestreamView {
  size_t main_header_bytes = 0;
  std::vector<TilePartView> tile_parts;
  // Packet bytes of each tile that has a tile-part, its tile-parts joined in order
  std::vector<std::pair<int, std::vector<uint8_t>>> tiles;
};

// Checks SOC, the marker segments, SOT fields (Lsot, TPsot in sequence, one TNsot per tile, tiles
// in increasing order) and EOC at the end; false with a reason on the first fault
bool parse_codestream(const std::vector<uint8_t>& stream, CodestreamView* view, std::string* error);

// Standard subband index of a (resolution, band) pair
int subband_number(int resolution, Band band);

}  // namespace fj::model
