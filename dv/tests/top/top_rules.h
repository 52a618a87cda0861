// Rules of the specification that fj_top was seen to break, checked on the top bench
#pragma once

#include "top_bench.h"

namespace fj::top {

// Bit 0 of plane addresses and strides, OUT_RING_SIZE below 32, and CLIP on 9/7 tiles
void rule_cases(fj::Sim<Top>& sim, fj::AxiMem& memory, Bench& bench);

}  // namespace fj::top
