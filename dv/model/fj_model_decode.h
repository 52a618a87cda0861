// Reconstruction of irreversible frames: dequantization, inverse 9/7, inverse ICT
#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "fj_model_encoder.h"
#include "fj_model_frame.h"

namespace fj::model {

// The passes a decoder received for one block: its magnitude planes (Mb less the zero bit
// planes) and the codeword of each pass from the first
struct ReceivedBlock {
  int planes = 0;
  std::vector<std::vector<uint8_t>> passes;
};

// Blocks of one tile in geometric order
struct ReceivedTile {
  std::vector<ReceivedBlock> blocks;
};

// The planes of a frame as a configuration's image area takes them, from each plane's first sample
std::vector<Plane> frame_planes(const Frame& frame, const EncoderConfig& config);

// PSNR over every sample of every plane, peak 2^bits - 1; infinity for equal planes
double psnr(const std::vector<Plane>& reference, const std::vector<Plane>& test);

// Step of subband b (QCD numbering) for B-bit samples: 2^(B + g - e) (1 + u / 2048)
double subband_step(const EncoderConfig& config, int subband, int bits);
// Mb of subband b: GUARD + e - 1
int subband_max_planes(const EncoderConfig& config, int subband);

// One-dimensional 9/7 synthesis of Annex F in double precision, on an interleaved signal
// whose first sample sits at coordinate start (low-pass at even coordinates)
void synthesis_97_1d(double* values, int64_t count, int64_t stride, int64_t start);

// Subband values over the subband's rectangle, row-major
struct RealBand {
  Rect area;
  std::vector<double> values;
};

// Tile-component samples from its subbands in geometric order (LL, then HL, LH, HH of
// resolutions 1 to levels), rows then columns at each level as in 2D_SR
std::vector<double> synthesis_97(const Rect& tile_component, int levels, const std::vector<RealBand>& bands);

// Packets of a codestream back to received blocks; tile-parts of a tile are joined
bool parse_codestream(const std::vector<uint8_t>& codestream, const EncoderConfig& config,
                      std::vector<ReceivedTile>* tiles, std::string* error);

// Image planes of an irreversible frame from its received blocks, at the configured depth
std::vector<Plane> reconstruct_frame(const EncoderConfig& config, const std::vector<ReceivedTile>& tiles);

bool decode_codestream(const std::vector<uint8_t>& codestream, const EncoderConfig& config,
                       std::vector<Plane>* planes, std::string* error);

}  // namespace fj::model
