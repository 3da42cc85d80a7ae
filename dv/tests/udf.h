// UDF test support

#pragma once

#include <cstdint>
#include <vector>

#include "ecc.h"
#include "mac.h"

namespace tb {
namespace udf {

// Gather positions of chunk 1 and the present bits; chunk 0 starts at kPosUdf0
constexpr uint16_t kPosUdf1 = 362;
constexpr uint16_t kPosPresent = 378;

// Chunk masks over {chunk 1, chunk 0}
constexpr uint32_t kChunk0 = 0x0000ffffu;
constexpr uint32_t kChunk1 = 0xffff0000u;

fa::UdfChunkCfg chunk(unsigned anchor, unsigned offset, bool enable = true);

// SETUP_UDF, which must complete with DONE, and the UDF_CFG registers against the model
void setChunk(Env& env, unsigned profile, unsigned chunkIndex, const fa::UdfChunkCfg& cfg);
void checkConfig(Env& env, const char* what);

fa::Rule withUdf(fa::Rule rule, uint32_t value, uint32_t mask);

// Window of a key in which the chunks named in present hold the given values, {chunk 1, chunk 0},
// and every other byte is random. The L4 offset and the window length are drawn so that those
// chunks fit. Returns false when they cannot be placed together (two chunks on one byte).
bool fillWindow(Rng& rng, fa::Key& key, const fa::UdfConfig& config, uint32_t chunks, unsigned present);

// A key of the rule's profile that hits it, its UDF included, or its chunks alone on another key
fa::Key hit(Rng& rng, const fa::Rule& rule, const fa::UdfConfig& config);
fa::Key withChunks(Rng& rng, fa::Key key, const fa::UdfConfig& config, uint32_t chunks, unsigned present);

// Keys that leave the rule through its UDF alone: one masked bit inverted, and each masked chunk
// made absent by a short window or, for an L4 anchor, by an L4 header outside the window
fa::Key flipBit(Rng& rng, const fa::Rule& rule, const fa::UdfConfig& config, unsigned bit);
fa::Key absent(Rng& rng, const fa::Rule& rule, const fa::UdfConfig& config, unsigned chunkIndex);
// The window cut so that the chunk's last byte is the first one outside it, or the last one inside
fa::Key edge(Rng& rng, const fa::Rule& rule, const fa::UdfConfig& config, unsigned chunkIndex, bool inside);

// Hits, one-bit misses and absent chunks of every rule, and keys with random windows
std::vector<fa::Key> keysAround(Rng& rng, const std::vector<fa::Rule>& rules, const fa::UdfConfig& config,
                                unsigned hits, unsigned flips);
fa::Key windowKey(Rng& rng, unsigned profile);

// Results kept since keepResults must all equal the linear search on the model's chunk configuration
void checkLinear(Env& env, const std::vector<fa::Rule>& rules, const fa::ActionSet& actions, const char* what);
// Send keys and check their results both ways: the harness against the model's table, and here
// against the linear search
void sendChecked(Env& env, const std::vector<fa::Key>& keys, const KeyTraffic& traffic,
                 const std::vector<fa::Rule>& rules, const fa::ActionSet& actions, const char* what);

// Rules whose keys the pool draws: hits of the rules and random keys of their profiles
void poolKeys(Env& env, place::KeyPool& pool, const std::vector<fa::Rule>& rules, unsigned perRule);

// Slot bits of the UDF value and mask of each kind, {chunk 1, chunk 0} bit by bit
unsigned valueBit(unsigned kind, unsigned bit);
unsigned maskBit(unsigned kind, unsigned bit);

// Rule with the UDF that a stored slot holds in place of its own, for keys that match the slot as
// stored. An IPv6 half replaces only its own chunk.
fa::Rule storedUdf(fa::Rule rule, const fa::SlotBits& stored);

// Upset one or two bits of a slot by raw-mode writes, send a hit of the clean rule and one of the
// rule as stored, one at a time, and compare results and ECC registers with the model. Returns the
// model's outcomes of the two keys.
std::vector<fa::Outcome> upsetSlot(Env& env, const fa::Rule& rule, unsigned address,
                                   const std::vector<unsigned>& bits, const char* what);

// Encoded writes of every word of a slot from a clean image
void restoreSlot(Env& env, unsigned address, const fa::SlotBits& clean);

// TCAM entry bits of udf_value and udf_mask over common[123:90]
constexpr unsigned kTcamUdfValue = 464;
constexpr unsigned kTcamUdfMask = 498;

// Invert bits of a TCAM entry by raw writes of the words that hold them, which the model follows
void flipTcamBits(Env& env, unsigned entry, const std::vector<unsigned>& bits);

}  // namespace udf
}  // namespace tb
