// Post-compression optimal truncation of an irreversible frame, the quality reference
#pragma once

#include <cstdint>
#include <vector>

#include "fj_model_decode.h"
#include "fj_model_encoder.h"
#include "fj_model_frame.h"

namespace fj::model {

// Energy of the synthesis basis of every subband (QCD numbering) for a level count: the sum of
// squares of what the double-precision inverse 9/7 makes from a unit coefficient in the middle
// of the subband of a 512 x 512 tile
std::vector<double> synthesis_energies(int levels);

struct PcrdResult {
  int64_t bytes = 0;       // codestream bytes, SOC to EOC
  int64_t data_bytes = 0;  // pass bytes kept
  double psnr = 0;         // dB over every sample of every component
  std::vector<int> kept;   // passes kept per block, frame order
  std::vector<Plane> planes;
};

// The frame coded in full (every plane of every block, nothing trimmed) cut on the convex hull
// of each block at one slope, largest codestream of at most target bytes. Distortion is the
// passes' S in image units: S 2^(2p - 6) times the squared step, the subband's synthesis energy
// and, for ICT, the energy of the component's column of the inverse transform.
PcrdResult pcrd_truncate(const EncoderConfig& config, const EncodedFrame& full, const std::vector<Plane>& input,
                         int64_t target_bytes);

// Codestream bytes of a frame with each block cut to the given pass counts, one layer's worth
// of packets per configured layer
int64_t truncated_size(const EncoderConfig& config, const EncodedFrame& full, const std::vector<int>& kept);

}  // namespace fj::model
