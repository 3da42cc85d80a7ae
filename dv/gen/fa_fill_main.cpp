// Table fill of generated rule sets

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <string>
#include <vector>

#include "fa_fill.h"
#include "fa_plan.h"
#include "fa_rulegen.h"

using namespace fa;

namespace {

void usage() {
  std::fprintf(stderr,
               "usage: fa_fill [--style acl|firewall|ipchain|mac|mixed|udf] [--seed S]... [--count N] [--ipv6 SHARE]\n"
               "               [--range-limit N]\n"
               "A range limit of 0, the default, lets the plan choose it.\n");
}

bool parse_style(const std::string& text, RuleStyle& style) {
  if (text == "acl") {
    style = RuleStyle::kAcl;
  } else if (text == "firewall") {
    style = RuleStyle::kFirewall;
  } else if (text == "ipchain") {
    style = RuleStyle::kIpChain;
  } else if (text == "mac") {
    style = RuleStyle::kMac;
  } else if (text == "mixed") {
    style = RuleStyle::kMixed;
  } else if (text == "udf") {
    style = RuleStyle::kUdf;
  } else {
    return false;
  }
  return true;
}

}  // namespace

int main(int argc, char** argv) {
  GenOptions options;
  options.count = kNumRules;
  std::vector<uint64_t> seeds;
  unsigned range_limit = 0;

  // Read options
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    bool has_value = i + 1 < argc;
    if (arg == "--style" && has_value) {
      if (!parse_style(argv[++i], options.style)) {
        usage();
        return 2;
      }
    } else if (arg == "--seed" && has_value) {
      seeds.push_back(std::strtoull(argv[++i], nullptr, 0));
    } else if (arg == "--count" && has_value) {
      options.count = static_cast<unsigned>(std::strtoul(argv[++i], nullptr, 0));
    } else if (arg == "--ipv6" && has_value) {
      options.ipv6_share = std::strtod(argv[++i], nullptr);
    } else if (arg == "--range-limit" && has_value) {
      range_limit = static_cast<unsigned>(std::strtoul(argv[++i], nullptr, 0));
    } else {
      usage();
      return 2;
    }
  }
  if (options.count == 0 || options.count > kNumRules) {
    std::fprintf(stderr, "fa_fill: --count must be 1 to %u\n", kNumRules);
    return 2;
  }
  if (seeds.empty()) seeds.push_back(1);

  // Fill the table once per seed
  const char* style = style_name(options.style);
  double lowest = 100.0;
  for (uint64_t seed : seeds) {
    options.seed = seed;
    RuleSet set = generate_rules(options);
    std::printf("%s seed %llu: planning partitions for %zu rules\n", style, static_cast<unsigned long long>(seed),
                set.rules.size());
    std::fflush(stdout);
    TablePlan plan;
    plan.range_limit = range_limit ? range_limit : choose_range_limit(set.rules);
    plan.parts = plan_partitions(set.rules, plan.range_limit);
    const std::array<PartCfg, kNumPartitions>& parts = plan.parts;
    std::printf("  RANGE_LIMIT %u\n", plan.range_limit);
    for (unsigned p = 0; p < kNumPartitions; ++p) {
      std::printf("  partition %u: %s", p, parts[p].enable ? profile_label(parts[p].profile) : "off");
      if (parts[p].enable)
        for (uint16_t position : parts[p].pos) std::printf(" %u", position);
      std::printf("\n");
    }
    std::printf("%s seed %llu: inserting\n", style, static_cast<unsigned long long>(seed));
    std::fflush(stdout);

    FillReport report = fill_table(set.rules, parts, plan.range_limit);
    for (const std::string& line : fill_report_lines(report)) std::printf("  %s\n", line.c_str());
    std::printf("%s seed %llu: %.1f%% of the slots in use %s\n", style, static_cast<unsigned long long>(seed),
                report.fill_percent(), report.refused ? "before the first refused insert" : "with no insert refused");
    lowest = std::min(lowest, report.fill_percent());
  }
  if (seeds.size() > 1) std::printf("%s: lowest fill %.1f%% over %zu seeds\n", style, lowest, seeds.size());
  return 0;
}
