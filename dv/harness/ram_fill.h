// Macro contents for the testbench

#pragma once

#include <cstdint>

namespace tb {

// Overwrite every word of every memory macro model with bits drawn from the seed, or with
// zeros for seed 0. Returns the number of macro instances written.
unsigned fillMacros(uint64_t seed);

}  // namespace tb
