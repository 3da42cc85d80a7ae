// MAC profile test support

#pragma once

#include <cstdint>
#include <vector>

#include "ecc.h"

namespace tb {
namespace mac {

// Registers and bits of the MAC profile
constexpr uint16_t kRsvdCount = 0x15C;
constexpr uint32_t kIrqReservedKey = 1u << 7;
constexpr uint32_t kPcpMapSelect = 1u << 16;

// Partitions of the MAC tests: 0 IPv4, 1 IPv6 and 2 MAC, all on gather positions 0 to 15, which
// hold the low 16 bits of the IPv4 and MAC destination and of the IPv6 source
constexpr unsigned kPartIpv4 = 0;
constexpr unsigned kPartIpv6 = 1;
constexpr unsigned kPartMac = 2;

constexpr uint64_t kMacMask = (uint64_t{1} << 48) - 1;

fa::Word128 macWord(uint64_t address);

// Commands built from their argument words, so that the encodings are those of the specification
fa::Command writePcpColor(unsigned pcp, unsigned color);
fa::Command writeDefaultRaw(unsigned profile, bool failSafe, const fa::Action& action);
fa::Command setupPartitionRaw(unsigned partition, bool enable, unsigned profile,
                              const Positions& positions);

// Rules: a MAC rule on a destination prefix, and the three rules whose low 16 gathered bits are
// the given value, one per profile
fa::Rule macRule(unsigned number, unsigned actionIndex, uint64_t dst, unsigned dstLen = 48);
fa::Rule macAt(unsigned number, unsigned actionIndex, unsigned gathered);

// Keys: a MAC key with random MAC and IP fields, a key that hits a MAC rule, and a key of the
// reserved profile 3 with every field random
fa::Key randomMacKey(Rng& rng);
fa::Key macHit(Rng& rng, const fa::Rule& rule);
fa::Key reservedKey(Rng& rng);
// A key of any profile whose gathered bits (positions 0 to 15) are the given value
fa::Key keyGathering(Rng& rng, unsigned profile, unsigned gathered);
std::vector<fa::Key> hitsOf(Env& env, const fa::Rule& rule, unsigned count);

// Slot and TCAM images that match every key of their kind
fa::Slot wildcardSlot(unsigned kind, unsigned rule, unsigned actionIndex);
fa::TcamEntry wildcardEntry(unsigned kind, unsigned rule, unsigned actionIndex);
// Slot and entry of a MAC rule with exact addresses
fa::Slot macSlot(unsigned rule, unsigned actionIndex, uint64_t src, unsigned srcLen, uint64_t dst,
                 unsigned dstLen);

// Actions 1 to 63 redirect to their own index, and the six default and fail-safe actions
// differ from each other
fa::Action defaultAction(unsigned profile);
fa::Action failSafeAction(unsigned profile);
fa::ActionSet actionSet();
void writeActions(Env& env);

// Start up with the actions written and partitions 0 to 2 set up
void setUp(Env& env);

// Results kept since keepResults must all equal the linear search over the rules
void checkLinear(Env& env, const std::vector<fa::Rule>& rules, const fa::ActionSet& actions,
                 const char* what);

// Send keys at full rate or one at a time, keeping their results
std::vector<TakenResult> sendKept(Env& env, const std::vector<fa::Key>& keys, const KeyTraffic& traffic);
KeyTraffic fullRate();
KeyTraffic spaced(unsigned distance);

// Reserved key count and interrupt. The clear writes 1 to IRQ_STATUS.RESERVED_KEY and clears the
// model's event with it.
uint32_t reservedCount(Env& env);
void clearReservedIrq(Env& env);

}  // namespace mac
}  // namespace tb
