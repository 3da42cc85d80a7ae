// MAC rule and key support

#pragma once

#include <cstdint>
#include <vector>

#include "common.h"

namespace tb {
namespace macrules {

using fa::kMacMask;

// Actions of the defaults, apart from those of place::writeActions
fa::Action defaultAction();
fa::Action failSafeAction();

fa::Word128 address(uint64_t mac);

// Rule with any EtherType, PCP, VLAN, port and length
fa::Rule rule(unsigned number, unsigned actionIndex, uint64_t src, unsigned srcLen, uint64_t dst,
              unsigned dstLen);

// Keys carry random bits in every field that a MAC key ignores
fa::Key randomKey(Rng& rng);
fa::Key hit(Rng& rng, const fa::Rule& rule);
// One used field changed, which may or may not leave the rule
fa::Key near(Rng& rng, const fa::Rule& rule);

// Hits and near misses of a rule of any profile
fa::Key hitAny(Rng& rng, const fa::Rule& rule);
fa::Key nearAny(Rng& rng, const fa::Rule& rule);
std::vector<fa::Key> keysFor(Rng& rng, const std::vector<fa::Rule>& rules, unsigned hits,
                             unsigned misses);

// Keys of each bound of a rule's prefixes and ranges: just inside and just outside
std::vector<fa::Key> boundaryKeys(Rng& rng, const fa::Rule& rule);

// Actions 1 to 63 and the IPv4 and IPv6 defaults as place::writeActions writes them, and the
// MAC default and fail-safe actions
void writeActions(Env& env);
fa::ActionSet actionSet();

template <typename T>
void shuffle(Rng& rng, std::vector<T>& items) {
  for (size_t i = items.size(); i > 1; --i) std::swap(items[i - 1], items[rng.below(uint32_t(i))]);
}

// Raw reads of a rule's directory entry, every word of its copies and their links
void readRuleWithLinks(Env& env, unsigned rule);

const char* profileName(unsigned profile);

}  // namespace macrules
}  // namespace tb
