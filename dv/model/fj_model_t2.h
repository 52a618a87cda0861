// Tier-2: precincts, tag trees, packet headers and bodies, progression orders
#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <utility>
#include <vector>

#include "fj_model_frame.h"
#include "fj_model_t1.h"

namespace fj::model {

enum class Progression { LRCP = 0, RLCP = 1, RPCL = 2, PCRL = 3, CPRL = 4 };

constexpr int kMaxLayers = 4;
constexpr int kLblockStart = 3;

// Packet header bits, MSB first; a byte after 0xFF carries seven bits
class HeaderWriter {
 public:
  void bit(int value);
  void bits(uint32_t value, int count);
  int64_t count() const { return count_; }
  // Zero padding to the byte, and a 0x00 after a final 0xFF
  std::vector<uint8_t> finish();

 private:
  std::vector<uint8_t> bytes_;
  uint32_t current_ = 0;
  int filled_ = 0;
  int capacity_ = 8;
  int64_t count_ = 0;
};

class HeaderReader {
 public:
  HeaderReader(const uint8_t* data, size_t size) : data_(data), size_(size) {}
  int bit();
  uint32_t bits(int count);
  // Skips the padding and the 0x00 after a final 0xFF; returns the header length
  size_t finish();
  bool overrun() const { return overrun_; }

 private:
  const uint8_t* data_;
  size_t size_;
  size_t position_ = 0;
  int left_ = 0;
  uint8_t current_ = 0;
  bool last_was_ff_ = false;
  bool overrun_ = false;
};

// Tag tree of Annex B.10.2 over a grid of leaves
class TagTree {
 public:
  TagTree() = default;
  TagTree(int64_t columns, int64_t rows);

  int64_t leaves() const { return columns_ * rows_; }
  int levels() const { return levels_; }

  // Leaf values are set, then build() makes every node the minimum of its children
  void set_value(int64_t leaf, int value) { nodes_[static_cast<size_t>(leaf)].value = value; }
  void build();

  // Codes whether the leaf's value is below threshold, sending only what is not yet known
  void encode(HeaderWriter& writer, int64_t leaf, int threshold);
  // Decoder side: returns the value once known, or threshold or more while it is not
  int decode(HeaderReader& reader, int64_t leaf, int threshold);
  void reset_state();

 private:
  struct Node {
    int value = 0;
    int low = 0;
    bool known = false;
    int64_t parent = -1;
  };

  int64_t columns_ = 0;
  int64_t rows_ = 0;
  int levels_ = 0;
  std::vector<Node> nodes_;
};

// Codeword for the number of new passes (Table B.4)
void put_pass_count(HeaderWriter& writer, int passes);
int get_pass_count(HeaderReader& reader);
int pass_count_bits(int passes);

// Bits needed for a length (at least one)
int length_bits(uint32_t length);

// Code-blocks of one subband within one precinct, raster order
struct PrecinctBand {
  Band band = Band::LL;
  int64_t columns = 0;
  int64_t rows = 0;
  std::vector<int64_t> blocks;  // index into TileLayout::blocks
};

struct Precinct {
  int component = 0;
  int resolution = 0;
  int64_t index = 0;       // k, raster within the resolution's precinct grid
  int64_t visit_x = 0;     // reference-grid position where position-driven orders reach it
  int64_t visit_y = 0;
  std::vector<PrecinctBand> bands;
};

struct LayoutBlock {
  int component = 0;
  int resolution = 0;
  Band band = Band::LL;
  int64_t precinct = 0;   // index into TileLayout::precincts
  Rect area;              // subband coordinates
  int tree_levels = 0;    // of its precinct band's tag trees
  bool first_of_precinct = false;
};

struct TileLayout {
  int levels = 0;
  int components = 0;
  std::vector<Precinct> precincts;  // component, then resolution, then k
  std::vector<LayoutBlock> blocks;  // geometric order
};

// Precinct exponents of resolution r: PPx in bits 3:0, PPy in bits 7:4
using PrecinctExponents = std::array<uint8_t, 6>;

// Block partition of a tile by precincts (Annex B.6 and B.7). Block sizes shrink to
// the precinct, as the standard defines for small precincts.
TileLayout tile_layout(const ImageGeometry& image, const TileGeometry& tile, int block_log2,
                       const PrecinctExponents& exponents);

// Code-block as the packet builder sees it
struct PacketBlock {
  int zero_planes = 0;
  std::array<int, kMaxLayers> layer_passes{};  // cumulative passes after each layer
  const std::vector<fj_model::CodedPass>* passes = nullptr;
};

struct PacketInfo {
  int layer = 0;
  int64_t precinct = 0;
  size_t offset = 0;  // within the tile's packet bytes
  size_t header_bytes = 0;
  size_t body_bytes = 0;
  std::vector<int64_t> included;  // blocks with new passes
};

// All packets of one tile in the progression order
std::vector<uint8_t> encode_tile_packets(const TileLayout& layout, const std::vector<PacketBlock>& blocks, int layers,
                                         Progression order, std::vector<PacketInfo>* packets);

// Bytes of those packets, headers and bodies, without copying the bodies; a pass needs only its length
int64_t tile_packet_bytes(const TileLayout& layout, const std::vector<PacketBlock>& blocks, int layers,
                          Progression order);

// Packet sequence of the progression order, as (layer, precinct) pairs
std::vector<std::pair<int, int64_t>> packet_sequence(const TileLayout& layout, int layers, Progression order);

// Independent parse of a tile's packets back into per-block passes
struct ParsedBlock {
  int first_layer = -1;
  int zero_planes = -1;
  std::vector<int> packets;  // packet numbers that carried passes of the block
  std::vector<std::vector<uint8_t>> passes;
};

bool decode_tile_packets(const TileLayout& layout, const uint8_t* data, size_t size, int layers, Progression order,
                         std::vector<ParsedBlock>* blocks, std::string* error);

}  // namespace fj::model
