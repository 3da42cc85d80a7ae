// Port formats

#pragma once

#include <cstdint>
#include <string>

#include "bits.h"
#include "fa_model.h"

namespace tb {

constexpr unsigned kLatency = 21;
constexpr unsigned kResultFifoDepth = kLatency + 4;
constexpr unsigned kQueueDepth = 16;
constexpr unsigned kGuardSpacing = 64;

// key_i and result_o, packed by their own bit positions
WideBits packKey(const fa::Key& key);
fa::Result unpackResult(uint64_t bits);

std::string keyText(const fa::Key& key);
std::string resultText(const fa::Result& result);

}  // namespace tb
