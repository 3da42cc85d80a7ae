// Seeded rule-set and key generator

#pragma once

#include <algorithm>
#include <cstdint>
#include <random>
#include <vector>

#include "../model/fa_model.h"

namespace fa {

// MAC sets hold MAC rules only, mixed sets MAC rules (mac_share), IPv6 rules (ipv6_share) and IPv4
// rules, the IP rules in the ACL style
enum class RuleStyle { kAcl, kFirewall, kIpChain, kMac, kMixed };

const char* style_name(RuleStyle style);

struct GenOptions {
  RuleStyle style = RuleStyle::kAcl;
  unsigned count = 1000;
  uint64_t seed = 1;
  double ipv6_share = 0.1;
  double mac_share = 0.4;
  double frame_len_share = 0.02;
  unsigned num_actions = 64;
};

struct RuleSet {
  std::vector<Rule> rules;
  ActionSet actions;
};

RuleSet generate_rules(const GenOptions& options);

class KeyGenerator {
 public:
  explicit KeyGenerator(uint64_t seed) : rng_(seed) {}

  Key hit(const Rule& rule);
  Key near(const Rule& rule);
  Key random(unsigned profile);
  Key draw(const std::vector<Rule>& rules, double hit_share, double near_share = 0.25);
  // Profiles that draw's random keys take, 0 to count - 1 (IPv4 and IPv6 unless set)
  void set_profiles(unsigned count) { profiles_ = std::max(1u, std::min(count, 4u)); }

 private:
  uint64_t bits(unsigned width);
  unsigned between(unsigned low, unsigned high);

  std::mt19937_64 rng_;
  unsigned profiles_ = 2;
};

}  // namespace fa
