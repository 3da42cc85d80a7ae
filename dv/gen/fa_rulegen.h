// Seeded rule-set and key generator

#pragma once

#include <cstdint>
#include <random>
#include <vector>

#include "../model/fa_model.h"

namespace fa {

enum class RuleStyle { kAcl, kFirewall, kIpChain };

const char* style_name(RuleStyle style);

struct GenOptions {
  RuleStyle style = RuleStyle::kAcl;
  unsigned count = 1000;
  uint64_t seed = 1;
  double ipv6_share = 0.1;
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

 private:
  uint64_t bits(unsigned width);
  unsigned between(unsigned low, unsigned high);

  std::mt19937_64 rng_;
};

}  // namespace fa
