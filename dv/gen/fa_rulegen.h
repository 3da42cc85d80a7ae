// Seeded rule-set and key generator

#pragma once

#include <algorithm>
#include <cstdint>
#include <random>
#include <vector>

#include "../model/fa_model.h"

namespace fa {

// MAC sets hold MAC rules only, mixed sets MAC rules (mac_share), IPv6 rules (ipv6_share) and IPv4
// rules, the IP rules in the ACL style. UDF sets mix plain ACL rules with rules on the VXLAN VNI
// (IPv4), the GRE key (IPv6) and MPLS labels with the inner header behind them (MAC).
enum class RuleStyle { kAcl, kFirewall, kIpChain, kMac, kMixed, kUdf };

const char* style_name(RuleStyle style);

struct GenOptions {
  RuleStyle style = RuleStyle::kAcl;
  unsigned count = 1000;
  uint64_t seed = 1;
  double ipv6_share = 0.1;
  double mac_share = 0.4;
  double udf_share = 0.6;
  double frame_len_share = 0.02;
  unsigned num_actions = 64;
};

struct RuleSet {
  std::vector<Rule> rules;
  ActionSet actions;
  // Chunk configurations that the rules are written for, all disabled unless the set uses UDFs
  UdfConfig udf{};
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
  // Draw key windows as a parser fills them, and make hits and near misses on the rules' UDFs
  // under the configuration. Without it every window is empty.
  void set_udf(const UdfConfig& udf) {
    udf_ = udf;
    windows_ = true;
  }

 private:
  uint64_t bits(unsigned width);
  void random_window(Key& key);
  unsigned between(unsigned low, unsigned high);

  std::mt19937_64 rng_;
  unsigned profiles_ = 2;
  UdfConfig udf_{};
  bool windows_ = false;
};

}  // namespace fa
