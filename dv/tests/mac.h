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
fa::Command writePcpColorRaw(unsigned pcp, unsigned color);
fa::Command writeDefaultRaw(unsigned profile, bool failSafe, const fa::Action& action);
fa::Command setupPartitionRaw(unsigned partition, bool enable, unsigned profile,
                              const Positions& positions);

// A MAC rule is held in the fields of an IPv4 rule: src and dst carry the addresses in their low
// 48 bits with lengths 0 to 48, sport_low and sport_high the EtherType range, and dscp and
// dscp_mask the PCP and its mask in bits 2:0. The destination port range stays 0 to 65535, the
// protocol any, and the TCP flag and fragment masks 0. Unnamed fields are any.
fa::Rule macRule(unsigned number, unsigned actionIndex, uint64_t dst, unsigned dstLen = 48);
fa::Rule macRule(unsigned number, unsigned actionIndex, uint64_t src, unsigned srcLen, uint64_t dst,
                 unsigned dstLen);
fa::Rule macRule(unsigned number, unsigned actionIndex, uint64_t src, unsigned srcLen, uint64_t dst,
                 unsigned dstLen, uint16_t ethertypeLow, uint16_t ethertypeHigh);
// The MAC rule whose low 16 gathered bits are the given value
fa::Rule macAt(unsigned number, unsigned actionIndex, unsigned gathered);

// Keys carry random bits in every field that a MAC key ignores. A hit lies within every prefix,
// range and mask of the rule, and a near key has one used field changed, which may or may not
// leave the rule. The reserved key is of profile 3 with every field random.
fa::Key macKey(uint64_t src, uint64_t dst, uint16_t ethertype, unsigned pcp = 0, unsigned vlan = 0,
               unsigned inPort = 0, unsigned frameLen = 64);
fa::Key randomMacKey(Rng& rng);
fa::Key macHit(Rng& rng, const fa::Rule& rule);
fa::Key near(Rng& rng, const fa::Rule& rule);
fa::Key reservedKey(Rng& rng);

// Hits and near misses of a rule of any profile
fa::Key hitAny(Rng& rng, const fa::Rule& rule);
fa::Key nearAny(Rng& rng, const fa::Rule& rule);
std::vector<fa::Key> keysFor(Rng& rng, const std::vector<fa::Rule>& rules, unsigned hits, unsigned misses);

// Keys of each bound of a rule's prefixes and ranges: just inside and just outside
std::vector<fa::Key> boundaryKeys(Rng& rng, const fa::Rule& rule);
// A key of any profile whose gathered bits (positions 0 to 15) are the given value
fa::Key keyGathering(Rng& rng, unsigned profile, unsigned gathered);
std::vector<fa::Key> hitsOf(Env& env, const fa::Rule& rule, unsigned count);

// Slot and TCAM images that match every key of their kind
fa::Slot wildcardSlot(unsigned kind, unsigned rule, unsigned actionIndex);
fa::TcamEntry wildcardEntry(unsigned kind, unsigned rule, unsigned actionIndex);
// Slot and TCAM entry of a MAC rule over its addresses only (common lane any)
fa::Slot macSlot(unsigned rule, unsigned actionIndex, uint64_t src, unsigned srcLen, uint64_t dst,
                 unsigned dstLen);
fa::TcamEntry macEntry(unsigned rule, unsigned actionIndex, uint64_t src, unsigned srcLen, uint64_t dst,
                       unsigned dstLen);

// Gather positions of a MAC partition: the given destination and source MAC bits, top first
Positions macPositions(unsigned dstBits, unsigned srcBits);
// PCP-to-color map entry through the model's command
void writePcpColor(Env& env, unsigned pcp, unsigned color);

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

template <typename T>
void shuffle(Rng& rng, std::vector<T>& items) {
  for (size_t i = items.size(); i > 1; --i) std::swap(items[i - 1], items[rng.below(uint32_t(i))]);
}

// Raw reads of a rule's directory entry, every word of its copies and their links
void readRuleWithLinks(Env& env, unsigned rule);

const char* profileName(unsigned profile);

// Reserved key count and interrupt. The clear writes 1 to IRQ_STATUS.RESERVED_KEY and clears the
// model's event with it.
uint32_t reservedCount(Env& env);
void clearReservedIrq(Env& env);

}  // namespace mac
}  // namespace tb
