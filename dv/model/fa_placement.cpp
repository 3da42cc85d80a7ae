// Mask vector selection and software placement

#include <algorithm>
#include <map>

#include "fa_model.h"
#include "fa_plan.h"

namespace fa {

namespace {

constexpr unsigned kCommonBase = 256;
constexpr unsigned kRangeHitBase = kCommonBase + 74;
constexpr unsigned kMinSplitting = 10;
constexpr size_t kMaxWildShare = 50;
constexpr unsigned kSwapRounds = 4;
constexpr unsigned kMinGroupShare = 20;
constexpr unsigned kGroupBudgets[] = {1, 3, 10};
constexpr unsigned kRangeLimits[] = {1, 2, 4, 8};
constexpr unsigned kSpareCheckers = 4;
constexpr unsigned kBankSlots = kNumBuckets * kSlotsPerBucket;
constexpr unsigned kNoAddressGroup = 2;

// Rule image over the gather space, one bit of care per position
struct Ternary {
  GatherBits value;
  GatherBits care;
};

struct Combination {
  Prefix16 sport;
  Prefix16 dport;
};

// How a rule's ranges are carried
struct RangePlan {
  bool sport_checker = false;
  bool dport_checker = false;
  bool length_checker = false;
  unsigned range_req = 0;
  std::vector<Combination> combinations;
};

void put_care(Ternary& image, unsigned lsb, unsigned width, uint64_t value, uint64_t care) {
  image.value.put(lsb, width, value & care);
  image.care.put(lsb, width, care);
}

uint64_t top_care(unsigned width, unsigned len) {
  if (len > width) len = width;
  if (len == 0) return 0;
  uint64_t all = width >= 64 ? ~uint64_t{0} : (uint64_t{1} << width) - 1;
  return all & ~((uint64_t{1} << (width - len)) - 1);
}

void put_address(Ternary& image, unsigned lsb, const Word128& address, unsigned len) {
  Word128 mask = Word128::top_mask(128, len);
  image.value.put128(lsb, address & mask);
  image.care.put128(lsb, mask);
}

std::vector<Combination> combine(const std::vector<Prefix16>& sports, const std::vector<Prefix16>& dports) {
  std::vector<Combination> combinations;
  for (const Prefix16& sport : sports)
    for (const Prefix16& dport : dports) combinations.push_back({sport, dport});
  return combinations;
}

// Decide checkers by the prefix product limit, as the engine does
RangePlan plan_ranges(const Rule& rule, unsigned range_limit) {
  RangePlan plan;
  std::vector<Prefix16> sports = expand_range(rule.sport_low, rule.sport_high);
  std::vector<Prefix16> dports = expand_range(rule.dport_low, rule.dport_high);
  size_t sport_count = sports.size();
  size_t dport_count = dports.size();
  if (sport_count * dport_count > range_limit) {
    if (sport_count >= dport_count) {
      plan.sport_checker = true;
      sport_count = 1;
    } else {
      plan.dport_checker = true;
      dport_count = 1;
    }
    if (sport_count * dport_count > range_limit) {
      plan.sport_checker = true;
      plan.dport_checker = true;
    }
  }
  plan.length_checker = !(rule.frame_len_low == 0 && rule.frame_len_high == 16383);
  if (plan.sport_checker) sports = {Prefix16{0, 0}};
  if (plan.dport_checker) dports = {Prefix16{0, 0}};
  plan.combinations = combine(sports, dports);
  return plan;
}

Ternary rule_image(const Rule& rule, const Combination& combination, unsigned range_req) {
  Ternary image;

  // Fill the address lanes
  if (rule.profile == kMac) {
    Word128 value = mac_lane(rule.src.lo, rule.dst.lo);
    Word128 care = mac_lane(mac_prefix_mask(rule.src_len), mac_prefix_mask(rule.dst_len)) |
                   Word128{0, 0xFFFFFFFF00000000ull};
    image.care.put128(0, care);
    image.value.put128(0, value & care);
    image.care.put128(128, ~Word128());
  } else if (rule.profile == kIpv4) {
    image.care.put128(0, ~Word128());
    image.care.put128(128, ~Word128());
    put_care(image, 32, 32, rule.src.lo, top_care(32, rule.src_len));
    put_care(image, 0, 32, rule.dst.lo, top_care(32, rule.dst_len));
  } else {
    put_address(image, 0, rule.src, rule.src_len);
    put_address(image, 128, rule.dst, rule.dst_len);
  }

  // Fill the common lane
  put_care(image, kCommonBase + 0, 16, combination.sport.value, top_care(16, combination.sport.len));
  put_care(image, kCommonBase + 16, 16, combination.dport.value, top_care(16, combination.dport.len));
  put_care(image, kCommonBase + 32, 8, rule.proto, rule.proto_any ? 0 : 0xFF);
  put_care(image, kCommonBase + 40, 6, rule.dscp, rule.dscp_mask & (rule.profile == kMac ? 7 : 0x3F));
  put_care(image, kCommonBase + 46, 8, rule.tcp_flags, rule.tcp_flags_mask);
  put_care(image, kCommonBase + 54, 12, rule.vlan, rule.vlan_any ? 0 : 0xFFF);
  put_care(image, kCommonBase + 66, 6, rule.in_port, rule.in_port_mask & 0x3F);
  put_care(image, kCommonBase + 72, 2, rule.frag, rule.frag_mask & 3);
  put_care(image, kRangeHitBase, 16, range_req, range_req);

  // Add the UDF bits and the present bit of each masked chunk
  uint32_t udf_mask = rule_udf_mask(rule);
  put_care(image, kCommonBase + 90, 32, rule_udf_value(rule), udf_mask);
  for (unsigned c = 0; c < kUdfChunks; ++c)
    if ((udf_mask >> (16 * c)) & 0xFFFF) put_care(image, kCommonBase + 122 + c, 1, 1, 1);
  return image;
}

unsigned wildcard_count(const Ternary& image, const std::array<uint16_t, kGatherBits>& pos) {
  unsigned count = 0;
  for (uint16_t p : pos)
    if (!image.care.bit(p)) ++count;
  return count;
}

// Gathered values of every copy a combination needs
std::vector<unsigned> copy_values(const Ternary& image, const std::array<uint16_t, kGatherBits>& pos) {
  unsigned base = 0;
  std::vector<unsigned> wild;
  for (unsigned j = 0; j < kGatherBits; ++j) {
    if (!image.care.bit(pos[j]))
      wild.push_back(j);
    else if (image.value.bit(pos[j]))
      base |= 1u << j;
  }
  std::vector<unsigned> values;
  for (unsigned pick = 0; pick < (1u << wild.size()); ++pick) {
    unsigned value = base;
    for (unsigned k = 0; k < wild.size(); ++k)
      if ((pick >> k) & 1) value |= 1u << wild[k];
    values.push_back(value);
  }
  return values;
}

// Slot images of one combination, one for IPv4 and two halves for IPv6
std::vector<Slot> slot_images(const Rule& rule, const Combination& combination, unsigned range_req) {
  Slot first;
  first.state = kValid;
  first.rule = rule.number;
  first.action = rule.action;
  first.sport = combination.sport.value;
  first.sport_len = combination.sport.len;
  first.dport = combination.dport.value;
  first.dport_len = combination.dport.len;
  first.proto = rule.proto;
  first.proto_any = rule.proto_any;
  first.range_req = range_req;

  Slot carrier = rule.profile != kIpv6 ? first : Slot();
  carrier.state = kValid;
  carrier.rule = rule.number;
  carrier.action = rule.action;
  carrier.dscp_mask = rule.dscp_mask & (rule.profile == kMac ? 7 : 0x3F);
  carrier.dscp = rule.dscp & carrier.dscp_mask;
  carrier.tcp_flags = rule.tcp_flags;
  carrier.tcp_flags_mask = rule.tcp_flags_mask;
  carrier.vlan = rule.vlan;
  carrier.vlan_any = rule.vlan_any;
  carrier.in_port = rule.in_port;
  carrier.in_port_mask = rule.in_port_mask;
  carrier.frag = rule.frag;
  carrier.frag_mask = rule.frag_mask;
  uint32_t udf_mask = rule_udf_mask(rule);
  uint32_t udf_value = rule_udf_value(rule) & udf_mask;

  if (rule.profile == kMac) {
    carrier.kind = kKindMac;
    carrier.addr = mac_lane(rule.src.lo & mac_prefix_mask(rule.src_len), rule.dst.lo & mac_prefix_mask(rule.dst_len));
    carrier.addr_len_a = rule.src_len;
    carrier.addr_len_b = rule.dst_len;
    set_slot_udf(carrier, udf_value, udf_mask);
    return {carrier};
  }
  if (rule.profile == kIpv4) {
    carrier.kind = kKindIpv4;
    carrier.addr.lo = (rule.src.lo & 0xFFFFFFFFu) << 32 | (rule.dst.lo & 0xFFFFFFFFu);
    carrier.addr_len_a = rule.src_len;
    carrier.addr_len_b = rule.dst_len;
    set_slot_udf(carrier, udf_value, udf_mask);
    return {carrier};
  }

  first.kind = kKindIpv6First;
  first.addr = rule.src;
  first.addr_len_a = rule.src_len;
  carrier.kind = kKindIpv6Second;
  carrier.addr = rule.dst;
  carrier.addr_len_a = rule.dst_len;
  set_slot_udf(first, udf_value, udf_mask);
  set_slot_udf(carrier, udf_value, udf_mask);
  return {first, carrier};
}

// A rule as the planner sees it. The merged image holds the positions that are exact, with one
// value, in every combination, and each of its cells stands for one copy per combination.
struct PlanRule {
  std::vector<Ternary> images;
  Ternary merged;
  unsigned profile = kIpv4;
  std::array<unsigned, 2> lengths{};
};

// Sequential forward selection as in "DBS: A Bit-level Heuristic Packet Classification Algorithm
// for High Speed Network", section 3.2, with the largest block as weight. A rule that would get a
// third wildcard among the chosen bits cannot use the partition, so it leaves the blocks, and the
// rules dropped beyond the budget count against the weight. Without that term the search buys
// small blocks by dropping rules.
std::array<uint16_t, kGatherBits> select_for_rules(const std::vector<const PlanRule*>& rules, size_t budget,
                                                    size_t wild_share = kMaxWildShare) {
  std::array<uint16_t, kGatherBits> chosen{};
  std::vector<bool> taken(kGatherSpaceW, false);
  size_t count = rules.size();

  // Only positions with some exact bit can split a block, and a position that half of the rules
  // leave open would drop them. A position that every rule holds at one value is allowed only as
  // padding once ten splitting positions are chosen, so that no partition takes rules with one
  // copy each and then cannot spread them over its buckets. Each candidate keeps a column of 0
  // for a wildcard and 2 or 3 for an exact 0 or 1.
  std::vector<unsigned> candidates;
  std::vector<std::vector<uint8_t>> columns;
  std::vector<bool> constant;
  for (unsigned p = 0; p < kGatherSpaceW; ++p) {
    // Skip the range hits, which only the engine chooses
    if (p >= kRangeHitBase && p < kRangeHitBase + kNumRanges) continue;
    bool seen[2] = {false, false};
    bool wild = false;
    std::vector<uint8_t> column(count);
    for (size_t i = 0; i < count; ++i) {
      if (rules[i]->merged.care.bit(p)) {
        bool bit = rules[i]->merged.value.bit(p);
        seen[bit] = true;
        column[i] = static_cast<uint8_t>(2 | bit);
      } else {
        wild = true;
      }
    }
    if (!seen[0] && !seen[1]) continue;
    if (static_cast<size_t>(std::count(column.begin(), column.end(), 0)) * 100 > count * wild_share) continue;
    candidates.push_back(p);
    columns.push_back(std::move(column));
    constant.push_back(!wild && !(seen[0] && seen[1]));
  }

  // Cells of the copies of each rule so far
  std::vector<uint32_t> weights(count);
  for (size_t i = 0; i < count; ++i) weights[i] = static_cast<uint32_t>(rules[i]->images.size());
  std::vector<std::array<uint32_t, 4>> cells(count, {0, 0, 0, 0});
  std::vector<uint8_t> cell_counts(count, 1);
  std::vector<uint8_t> wildcards(count, 0);
  std::vector<uint8_t> excluded(count, 0);
  size_t excluded_total = 0;

  std::vector<uint32_t> counts;
  uint32_t cell_total = 1;
  std::vector<bool> used(candidates.size(), false);
  for (unsigned step = 0; step < kGatherBits; ++step) {
    size_t best = candidates.size();
    uint64_t best_cost = ~uint64_t{0};
    uint64_t best_spread = ~uint64_t{0};

    // Try every free position
    for (size_t k = 0; k < candidates.size(); ++k) {
      if (used[k] || (constant[k] && step < kMinSplitting)) continue;
      const std::vector<uint8_t>& column = columns[k];
      counts.assign(2 * cell_total, 0);
      size_t excluded_new = 0;
      for (size_t i = 0; i < count; ++i) {
        if (excluded[i]) continue;
        uint32_t weight = weights[i];
        uint8_t state = column[i];
        if (state) {
          unsigned bit = state & 1;
          for (unsigned c = 0; c < cell_counts[i]; ++c) counts[cells[i][c] << 1 | bit] += weight;
        } else if (wildcards[i] >= kMaxWildcards) {
          excluded_new += weight;
        } else {
          for (unsigned c = 0; c < cell_counts[i]; ++c) {
            counts[cells[i][c] << 1] += weight;
            counts[cells[i][c] << 1 | 1] += weight;
          }
        }
      }
      uint64_t largest = 0;
      uint64_t spread = 0;
      for (uint32_t cell : counts) {
        largest = std::max<uint64_t>(largest, cell);
        spread += uint64_t{cell} * cell;
      }
      size_t dropped = excluded_total + excluded_new;
      uint64_t cost = largest + (dropped > budget ? dropped - budget : 0);
      if (cost < best_cost || (cost == best_cost && spread < best_spread)) {
        best = k;
        best_cost = cost;
        best_spread = spread;
      }
    }

    // Fall back to an unused position when nothing splits
    if (best == candidates.size()) {
      unsigned position = 0;
      while (taken[position]) ++position;
      chosen[step] = static_cast<uint16_t>(position);
      taken[position] = true;
      continue;
    }
    chosen[step] = static_cast<uint16_t>(candidates[best]);
    taken[candidates[best]] = true;
    used[best] = true;

    // Split every rule's cells on the chosen position
    const std::vector<uint8_t>& column = columns[best];
    for (size_t i = 0; i < count; ++i) {
      if (excluded[i]) continue;
      if (column[i]) {
        unsigned bit = column[i] & 1;
        for (unsigned c = 0; c < cell_counts[i]; ++c) cells[i][c] = cells[i][c] << 1 | bit;
      } else if (wildcards[i] >= kMaxWildcards) {
        excluded[i] = 1;
        excluded_total += weights[i];
      } else {
        unsigned half = cell_counts[i];
        for (unsigned c = 0; c < half; ++c) {
          cells[i][half + c] = cells[i][c] << 1 | 1;
          cells[i][c] = cells[i][c] << 1;
        }
        cell_counts[i] = static_cast<uint8_t>(2 * half);
        ++wildcards[i];
      }
    }

    // Number the cells in use afresh, so that the counts stay as small as the rule list
    std::vector<uint32_t> renumber(2 * cell_total, ~0u);
    uint32_t next = 0;
    for (size_t i = 0; i < count; ++i) {
      if (excluded[i]) continue;
      for (unsigned c = 0; c < cell_counts[i]; ++c) {
        uint32_t& number = renumber[cells[i][c]];
        if (number == ~0u) number = next++;
        cells[i][c] = number;
      }
    }
    cell_total = std::max<uint32_t>(next, 1);
  }
  return chosen;
}

std::vector<Ternary> planning_images(const Rule& rule, unsigned range_limit) {
  RangePlan plan = plan_ranges(rule, range_limit);
  std::vector<Ternary> images;
  for (const Combination& combination : plan.combinations) images.push_back(rule_image(rule, combination, 0));
  return images;
}

PlanRule plan_rule(const Rule& rule, unsigned range_limit) {
  PlanRule plan;
  plan.images = planning_images(rule, range_limit);
  plan.profile = rule.profile & 3;
  plan.lengths = {rule.src_len, rule.dst_len};
  plan.merged = plan.images.front();
  for (const Ternary& image : plan.images) {
    for (unsigned w = 0; w < GatherBits::kWords; ++w) {
      uint32_t same = ~(plan.merged.value.word[w] ^ image.value.word[w]);
      plan.merged.care.word[w] &= image.care.word[w] & same;
      plan.merged.value.word[w] &= plan.merged.care.word[w];
    }
  }
  return plan;
}

// A group is the rules whose prefix length of one address field reaches a bound, or the rules
// that name no address at all. The latter can only be gathered on the common lane (EtherType,
// VLAN, PCP, ingress port and the like), which no group of address lengths ever selects.
bool in_group(const PlanRule& rule, const std::array<unsigned, 2>& group) {
  if (group[0] == kNoAddressGroup) return rule.lengths[0] == 0 && rule.lengths[1] == 0;
  return rule.lengths[group[0]] >= group[1];
}

bool eligible(const std::vector<Ternary>& images, const std::array<uint16_t, kGatherBits>& pos, unsigned& copies) {
  copies = 0;
  for (const Ternary& image : images) {
    unsigned wild = wildcard_count(image, pos);
    if (wild > kMaxWildcards) return false;
    copies += 1u << wild;
  }
  return true;
}

// How far the engine gets with the list: rules in before the first refused insert, then TCAM
// entries and slots in use at that point, so that of two plans that fit the same rules the one
// with fewer copies wins
struct FillScore {
  unsigned inserted = 0;
  unsigned tcam = 0;
  unsigned slots = 0;

  bool better_than(const FillScore& other) const {
    if (inserted != other.inserted) return inserted > other.inserted;
    if (tcam != other.tcam) return tcam < other.tcam;
    return slots < other.slots;
  }
};

FillScore score_plan(const std::vector<Rule>& rules, const std::array<PartCfg, kNumPartitions>& parts,
                     unsigned range_limit) {
  Model model;
  model.set_range_limit(range_limit);
  for (unsigned p = 0; p < kNumPartitions; ++p) model.execute(cmd_setup_partition(p, parts[p]));
  FillScore score;
  for (const Rule& rule : rules) {
    if (model.execute(cmd_insert(rule)).status != kDone) break;
    ++score.inserted;
  }
  score.tcam = model.tcam_occupancy();
  for (unsigned bank = 0; bank < kNumBanks; ++bank) score.slots += model.bank_occupancy(bank);
  return score;
}

// Partitions per profile in proportion to the slot demand, at least one for a profile with any.
// Without MAC rules the IPv6 share is rounded and the rest goes to IPv4.
bool share_partitions(const unsigned* demand, unsigned* counts) {
  unsigned total = demand[kIpv4] + demand[kIpv6] + demand[kMac];
  if (total == 0) return false;
  if (demand[kMac] == 0) {
    unsigned ipv6_parts = 0;
    if (demand[kIpv6] > 0) {
      ipv6_parts = (kNumPartitions * demand[kIpv6] + total / 2) / total;
      ipv6_parts = std::max(1u, ipv6_parts);
      if (demand[kIpv4] > 0) ipv6_parts = std::min(kNumPartitions - 1, ipv6_parts);
    }
    counts[kIpv4] = kNumPartitions - ipv6_parts;
    counts[kIpv6] = ipv6_parts;
    return true;
  }

  // Round each share, then take from or give to the largest demand until four are given
  unsigned given = 0;
  for (unsigned profile = 0; profile < kNumProfiles; ++profile) {
    if (demand[profile] == 0) continue;
    counts[profile] = std::max(1u, (kNumPartitions * demand[profile] + total / 2) / total);
    given += counts[profile];
  }
  while (given != kNumPartitions) {
    unsigned pick = kNumProfiles;
    for (unsigned profile = 0; profile < kNumProfiles; ++profile) {
      bool can = given > kNumPartitions ? counts[profile] > 1 : demand[profile] > 0;
      if (can && (pick == kNumProfiles || demand[profile] > demand[pick])) pick = profile;
    }
    if (pick == kNumProfiles) break;
    if (given > kNumPartitions) {
      --counts[pick];
      --given;
    } else {
      ++counts[pick];
      ++given;
    }
  }
  return true;
}

}  // namespace

// Sequential forward selection

std::array<uint16_t, kGatherBits> select_positions(const std::vector<Rule>& rules, unsigned range_limit) {
  std::vector<PlanRule> plan;
  for (const Rule& rule : rules) plan.push_back(plan_rule(rule, range_limit));
  std::vector<const PlanRule*> items;
  size_t total = 0;
  for (const PlanRule& rule : plan) {
    items.push_back(&rule);
    total += rule.images.size();
  }
  return select_for_rules(items, total / 50);
}

// The partitions are chosen jointly. Rules are grouped by the prefix length of one of their two
// address fields, which projects their field-length combinations as in "Improving Packet
// Classification by Projected Tuple Pruning", section 3. Each group of rules whose length reaches
// a bound gets candidate mask vectors by sequential forward selection, so that its rules have no
// or few wildcards among them. The partitions then take the candidates with which the engine's own
// placement fits the most rules of the list before the first refused insert. The rules that one
// partition leaves out thereby decide which candidate joins it, and the loads and blocks of the
// partitions are those that the engine will meet.
std::array<PartCfg, kNumPartitions> plan_partitions(const std::vector<Rule>& rules, unsigned range_limit) {
  std::array<PartCfg, kNumPartitions> parts{};
  std::vector<PlanRule> plan;
  for (const Rule& rule : rules) plan.push_back(plan_rule(rule, range_limit));

  // Share partitions by slot demand
  unsigned demand[kNumProfiles] = {0, 0, 0};
  for (const PlanRule& rule : plan)
    if (rule.profile < kNumProfiles)
      demand[rule.profile] += static_cast<unsigned>(rule.images.size()) * (rule.profile == kIpv6 ? 2 : 1);
  unsigned counts[kNumProfiles] = {0, 0, 0};
  if (!share_partitions(demand, counts)) return parts;

  // Make candidates for every group of a length bound on one address field
  std::vector<std::array<uint16_t, kGatherBits>> candidates;
  std::vector<unsigned> candidate_profile;
  for (unsigned profile = 0; profile < kNumProfiles; ++profile) {
    if (counts[profile] == 0) continue;
    size_t profile_rules = 0;
    for (const PlanRule& rule : plan) profile_rules += rule.profile == profile;
    std::vector<std::array<unsigned, 2>> groups = {{0, 0}};
    for (unsigned field = 0; field < 2; ++field) {
      std::map<unsigned, size_t> lengths;
      for (const PlanRule& rule : plan)
        if (rule.profile == profile) ++lengths[rule.lengths[field]];
      for (const auto& entry : lengths)
        if (entry.first > 0 && entry.second * 100 >= profile_rules) groups.push_back({field, entry.first});
    }
    groups.push_back({kNoAddressGroup, 0});

    std::vector<std::array<uint16_t, kGatherBits>> seen;
    std::vector<const PlanRule*> members;
    for (const auto& group : groups) {
      members.clear();
      size_t images = 0;
      for (const PlanRule& rule : plan)
        if (rule.profile == profile && in_group(rule, group)) {
          members.push_back(&rule);
          images += rule.images.size();
        }
      if (members.size() * kMinGroupShare < profile_rules) continue;

      // Let the rules without an address take any field that some of them name, because each of
      // VLAN, PCP and ingress port is left open by most of them
      size_t wild_share = group[0] == kNoAddressGroup ? 100 : kMaxWildShare;
      for (unsigned share : kGroupBudgets) {
        std::array<uint16_t, kGatherBits> pos = select_for_rules(members, images * share / 100, wild_share);
        std::array<uint16_t, kGatherBits> sorted = pos;
        std::sort(sorted.begin(), sorted.end());
        if (std::find(seen.begin(), seen.end(), sorted) != seen.end()) continue;
        seen.push_back(sorted);
        candidates.push_back(pos);
        candidate_profile.push_back(profile);
      }
    }
  }

  // Give each partition in turn the candidate that fits the most rules, and go round again
  // while a change helps
  unsigned slot = 0;
  for (unsigned profile = 0; profile < kNumProfiles; ++profile)
    for (unsigned i = 0; i < counts[profile]; ++i) {
      parts[slot].enable = true;
      parts[slot].profile = profile;
      ++slot;
    }
  std::vector<int> chosen(kNumPartitions, -1);
  FillScore best;
  auto improve = [&](unsigned partition) {
    bool better = false;
    for (unsigned c = 0; c < candidates.size(); ++c) {
      if (candidate_profile[c] != parts[partition].profile || static_cast<int>(c) == chosen[partition]) continue;
      std::array<PartCfg, kNumPartitions> trial = parts;
      trial[partition].pos = candidates[c];
      for (unsigned p = 0; p < kNumPartitions; ++p) trial[p].enable = parts[p].enable && (p == partition || chosen[p] >= 0);
      FillScore score = score_plan(rules, trial, range_limit);
      if (chosen[partition] < 0 || score.better_than(best)) {
        best = score;
        chosen[partition] = static_cast<int>(c);
        parts[partition].pos = candidates[c];
        better = true;
      }
    }
    return better;
  };
  for (unsigned round = 0; round <= kSwapRounds; ++round) {
    bool better = false;
    for (unsigned p = 0; p < kNumPartitions; ++p)
      if (parts[p].enable) better |= improve(p);
    if (!better) break;
  }
  return parts;
}

unsigned choose_range_limit(const std::vector<Rule>& rules) {
  for (unsigned limit : kRangeLimits) {
    std::vector<std::array<unsigned, 3>> ranges;
    auto need = [&](unsigned field, unsigned low, unsigned high) {
      std::array<unsigned, 3> range = {field, low, high};
      if (std::find(ranges.begin(), ranges.end(), range) == ranges.end()) ranges.push_back(range);
    };
    for (const Rule& rule : rules) {
      RangePlan plan = plan_ranges(rule, limit);
      if (plan.sport_checker) need(kRangeSport, rule.sport_low, rule.sport_high);
      if (plan.dport_checker) need(kRangeDport, rule.dport_low, rule.dport_high);
      if (plan.length_checker) need(kRangeFrameLen, rule.frame_len_low, rule.frame_len_high);
    }
    if (ranges.size() + kSpareCheckers <= kNumRanges) return limit;
  }
  return kRangeLimitDefault;
}

TablePlan plan_table(const std::vector<Rule>& rules) {
  TablePlan plan;
  plan.range_limit = choose_range_limit(rules);
  plan.parts = plan_partitions(rules, plan.range_limit);
  return plan;
}

// Software placement

namespace {

class Placer {
 public:
  Placer(const std::array<PartCfg, kNumPartitions>& parts, unsigned range_limit)
      : parts_(parts), range_limit_(range_limit), slots_(kNumBanks * kBankSlots), used_(slots_.size(), false),
        pinned_(slots_.size(), false) {}

  bool place(const Rule& rule);
  void emit(Placement& placement, const std::vector<Rule>& rules, const ActionSet& actions) const;

  unsigned slots_used = 0;
  unsigned slot_rules = 0;
  unsigned tcam_entries = 0;
  unsigned tcam_rules = 0;
  unsigned no_partition = 0;
  unsigned buckets_full = 0;
  unsigned copies = 0;
  unsigned moves = 0;

 private:
  int take_range(unsigned field, uint16_t low, uint16_t high);
  void give_back_range(int index);
  bool place_in_partition(const Rule& rule, const RangePlan& plan, unsigned p);
  bool place_copy(const std::vector<Slot>& images, unsigned p, unsigned gathered, std::vector<unsigned>& written);
  bool relocate(unsigned bank, unsigned bucket, bool pair);
  bool place_in_tcam(const Rule& rule, const RangePlan& plan);
  unsigned bucket_load(unsigned bank, unsigned bucket) const;
  int free_position(unsigned bank, unsigned bucket, bool pair) const;
  unsigned partition_load(unsigned p) const;

  std::array<PartCfg, kNumPartitions> parts_;
  unsigned range_limit_;
  std::vector<Slot> slots_;
  std::vector<bool> used_;
  std::vector<bool> pinned_;
  std::array<RangeCfg, kNumRanges> ranges_{};
  std::array<TcamEntry, kNumTcamEntries> tcam_{};
  std::array<bool, kNumTcamEntries> tcam_used_{};
};

int Placer::take_range(unsigned field, uint16_t low, uint16_t high) {
  for (unsigned i = 0; i < kNumRanges; ++i)
    if (ranges_[i].ref_count > 0 && ranges_[i].field == field && ranges_[i].low == low && ranges_[i].high == high) {
      ++ranges_[i].ref_count;
      return static_cast<int>(i);
    }
  for (unsigned i = 0; i < kNumRanges; ++i)
    if (ranges_[i].ref_count == 0) {
      ranges_[i] = {field, low, high, 1};
      return static_cast<int>(i);
    }
  return -1;
}

void Placer::give_back_range(int index) {
  if (index < 0) return;
  RangeCfg& cfg = ranges_[index];
  if (--cfg.ref_count == 0) cfg = RangeCfg();
}

unsigned Placer::bucket_load(unsigned bank, unsigned bucket) const {
  unsigned load = 0;
  for (unsigned s = 0; s < kSlotsPerBucket; ++s)
    if (used_[slot_address(bank, bucket, s)]) ++load;
  return load;
}

int Placer::free_position(unsigned bank, unsigned bucket, bool pair) const {
  unsigned base = slot_address(bank, bucket, 0);
  if (pair) {
    for (unsigned s = 0; s < kSlotsPerBucket; s += 2)
      if (!used_[base + s] && !used_[base + s + 1]) return static_cast<int>(s);
    return -1;
  }
  for (unsigned s = 0; s < kSlotsPerBucket; ++s)
    if (!used_[base + s]) return static_cast<int>(s);
  return -1;
}

unsigned Placer::partition_load(unsigned p) const {
  unsigned load = 0;
  for (unsigned i = 0; i < 2 * kBankSlots; ++i)
    if (used_[2 * p * kBankSlots + i]) ++load;
  return load;
}

bool Placer::place_copy(const std::vector<Slot>& images, unsigned p, unsigned gathered,
                        std::vector<unsigned>& written) {
  bool pair = images.size() == 2;
  unsigned buckets[2] = {hash_h0(gathered), hash_h1(gathered)};
  int choice = -1;
  int position = -1;
  for (unsigned half = 0; half < 2; ++half) {
    int free = free_position(2 * p + half, buckets[half], pair);
    if (free < 0) continue;
    if (choice < 0 || bucket_load(2 * p + half, buckets[half]) < bucket_load(2 * p, buckets[0])) {
      choice = static_cast<int>(half);
      position = free;
    }
  }

  // Make room by moving IPv4 residents to their other bucket
  if (choice < 0) {
    for (unsigned half = 0; half < 2 && choice < 0; ++half) {
      if (!relocate(2 * p + half, buckets[half], pair)) continue;
      choice = static_cast<int>(half);
      position = free_position(2 * p + half, buckets[half], pair);
    }
  }
  if (choice < 0) return false;

  for (unsigned k = 0; k < images.size(); ++k) {
    unsigned address = slot_address(2 * p + choice, buckets[choice], position + k);
    slots_[address] = images[k];
    slots_[address].alt_bucket = buckets[1 - choice];
    used_[address] = true;
    pinned_[address] = true;
    written.push_back(address);
  }
  return true;
}

// Search breadth first for a chain of at most four moves that never visits a bucket twice
bool Placer::relocate(unsigned bank, unsigned bucket, bool pair) {
  struct Node {
    unsigned bank;
    unsigned bucket;
    int parent;
    unsigned moved_slot;
    unsigned depth;
  };
  std::vector<Node> nodes = {{bank, bucket, -1, 0, 0}};
  std::vector<bool> visited(kNumBanks * kNumBuckets, false);
  visited[bank * kNumBuckets + bucket] = true;

  for (size_t head = 0; head < nodes.size(); ++head) {
    const Node node = nodes[head];
    if (node.depth >= kMaxMoves) continue;
    unsigned other_bank = node.bank ^ 1;
    for (unsigned s = 0; s < kSlotsPerBucket; ++s) {
      unsigned address = slot_address(node.bank, node.bucket, s);
      const Slot& resident = slots_[address];
      if (!used_[address] || pinned_[address] || (resident.kind != kKindIpv4 && resident.kind != kKindMac)) continue;

      // An IPv6 copy needs the partner slot of the first move already free
      if (pair && head == 0 && used_[address ^ 1]) continue;

      unsigned target = resident.alt_bucket;
      if (visited[other_bank * kNumBuckets + target]) continue;
      visited[other_bank * kNumBuckets + target] = true;
      nodes.push_back({other_bank, target, static_cast<int>(head), s, node.depth + 1});
      if (free_position(other_bank, target, false) < 0) continue;

      // Move from the far end, so each slot is filled before its old place is reused
      for (int index = static_cast<int>(nodes.size()) - 1; nodes[index].parent >= 0; index = nodes[index].parent) {
        const Node& to = nodes[index];
        const Node& from = nodes[to.parent];
        unsigned source = slot_address(from.bank, from.bucket, to.moved_slot);
        unsigned destination = slot_address(to.bank, to.bucket, free_position(to.bank, to.bucket, false));
        slots_[destination] = slots_[source];
        slots_[destination].alt_bucket = from.bucket;
        used_[destination] = true;
        used_[source] = false;
        ++moves;
      }
      return true;
    }
  }
  return false;
}

bool Placer::place_in_partition(const Rule& rule, const RangePlan& plan, unsigned p) {
  std::vector<unsigned> written;
  for (const Combination& combination : plan.combinations) {
    Ternary image = rule_image(rule, combination, plan.range_req);
    std::vector<Slot> images = slot_images(rule, combination, plan.range_req);
    for (unsigned gathered : copy_values(image, parts_[p].pos)) {
      if (place_copy(images, p, gathered, written)) continue;
      for (unsigned address : written) used_[address] = pinned_[address] = false;
      return false;
    }
  }
  for (unsigned address : written) pinned_[address] = false;
  slots_used += static_cast<unsigned>(written.size());
  copies += static_cast<unsigned>(written.size()) / (rule.profile == kIpv6 ? 2 : 1);
  ++slot_rules;
  return true;
}

bool Placer::place_in_tcam(const Rule& rule, const RangePlan& plan) {
  bool pair = rule.profile == kIpv6;
  unsigned step = pair ? 2 : 1;
  std::vector<unsigned> entries;
  for (unsigned e = 0; e < kNumTcamEntries && entries.size() < plan.combinations.size(); e += step)
    if (!tcam_used_[e] && (!pair || !tcam_used_[e + 1])) entries.push_back(e);
  if (entries.size() < plan.combinations.size()) return false;

  for (size_t i = 0; i < plan.combinations.size(); ++i) {
    Ternary image = rule_image(rule, plan.combinations[i], plan.range_req);
    TcamEntry first;
    first.state = kValid;
    first.rule = rule.number;
    first.action = rule.action;
    first.kind = pair ? kKindIpv6First : rule.profile == kMac ? kKindMac : kKindIpv4;
    first.lane_value = image.value.get128(0);
    first.lane_mask = image.care.get128(0);
    for (unsigned b = 0; b < kCommonW; ++b) {
      first.common_value.set_bit(b, image.value.bit(kCommonBase + b));
      first.common_mask.set_bit(b, image.care.bit(kCommonBase + b));
    }
    unsigned e = entries[i];
    tcam_[e] = first;
    tcam_used_[e] = true;
    if (pair) {
      TcamEntry second;
      second.state = kValid;
      second.rule = rule.number;
      second.action = rule.action;
      second.kind = kKindIpv6Second;
      second.lane_value = image.value.get128(128);
      second.lane_mask = image.care.get128(128);
      tcam_[e + 1] = second;
      tcam_used_[e + 1] = true;
    }
  }
  tcam_entries += static_cast<unsigned>(plan.combinations.size() * step);
  ++tcam_rules;
  return true;
}

bool Placer::place(const Rule& rule) {
  RangePlan plan = plan_ranges(rule, range_limit_);
  std::vector<int> checkers;

  // Take checkers, keeping the prefixes of a port range when none is left
  if (plan.sport_checker) {
    int index = take_range(kRangeSport, rule.sport_low, rule.sport_high);
    if (index >= 0) {
      checkers.push_back(index);
      plan.range_req |= 1u << index;
    } else {
      plan.sport_checker = false;
    }
  }
  if (plan.dport_checker) {
    int index = take_range(kRangeDport, rule.dport_low, rule.dport_high);
    if (index >= 0) {
      checkers.push_back(index);
      plan.range_req |= 1u << index;
    } else {
      plan.dport_checker = false;
    }
  }
  if (plan.length_checker) {
    int index = take_range(kRangeFrameLen, rule.frame_len_low, rule.frame_len_high);
    if (index < 0) {
      for (int taken : checkers) give_back_range(taken);
      return false;
    }
    checkers.push_back(index);
    plan.range_req |= 1u << index;
  }
  std::vector<Prefix16> sports = plan.sport_checker ? std::vector<Prefix16>{Prefix16{0, 0}}
                                                    : expand_range(rule.sport_low, rule.sport_high);
  std::vector<Prefix16> dports = plan.dport_checker ? std::vector<Prefix16>{Prefix16{0, 0}}
                                                    : expand_range(rule.dport_low, rule.dport_high);
  plan.combinations = combine(sports, dports);

  for (unsigned attempt = 0; attempt < 2; ++attempt) {
    // Order eligible partitions by copies, load and index
    std::vector<std::array<unsigned, 3>> order;
    for (unsigned p = 0; p < kNumPartitions; ++p) {
      if (!parts_[p].enable || parts_[p].profile != rule.profile) continue;
      std::vector<Ternary> images;
      for (const Combination& combination : plan.combinations)
        images.push_back(rule_image(rule, combination, plan.range_req));
      unsigned copies = 0;
      if (eligible(images, parts_[p].pos, copies)) order.push_back({copies, partition_load(p), p});
    }
    std::sort(order.begin(), order.end());
    for (const auto& candidate : order)
      if (place_in_partition(rule, plan, candidate[2])) return true;
    if (attempt == 0) ++(order.empty() ? no_partition : buckets_full);

    // Move the larger port range to a checker and try again
    if (attempt > 0 || plan.combinations.size() <= 1) break;
    bool sport_larger = sports.size() >= dports.size();
    int index = sport_larger ? take_range(kRangeSport, rule.sport_low, rule.sport_high)
                             : take_range(kRangeDport, rule.dport_low, rule.dport_high);
    if (index < 0) break;
    checkers.push_back(index);
    plan.range_req |= 1u << index;
    (sport_larger ? sports : dports) = {Prefix16{0, 0}};
    plan.combinations = combine(sports, dports);
  }

  if (place_in_tcam(rule, plan)) return true;
  for (int taken : checkers) give_back_range(taken);
  return false;
}

void Placer::emit(Placement& placement, const std::vector<Rule>& rules, const ActionSet& actions) const {
  std::vector<Command>& out = placement.commands;
  for (unsigned p = 0; p < kNumPartitions; ++p) out.push_back(cmd_setup_partition(p, parts_[p]));

  for (unsigned i = 0; i < kNumRanges; ++i) {
    if (ranges_[i].ref_count == 0) continue;
    out.push_back(cmd_raw_range_write(i, ranges_[i]));
    ++placement.ranges_used;
  }

  // Load every action a rule names, then defaults
  std::vector<bool> named(kNumActions, false);
  for (const Rule& rule : rules) named[rule.action % kNumActions] = true;
  for (unsigned i = 0; i < kNumActions; ++i)
    if (named[i]) out.push_back(cmd_write_action(i, actions.table[i]));
  bool mac_rules = std::any_of(rules.begin(), rules.end(), [](const Rule& rule) { return rule.profile == kMac; });
  for (unsigned profile = 0; profile < (mac_rules ? kNumProfiles : 2u); ++profile) {
    out.push_back(cmd_write_default(profile, false, actions.default_action[profile]));
    out.push_back(cmd_write_default(profile, true, actions.fail_safe[profile]));
  }

  // Write word 2 last so that a slot turns valid only when complete
  for (unsigned address = 0; address < slots_.size(); ++address) {
    if (!used_[address]) continue;
    SlotBits bits = encode_slot(slots_[address].pack());
    for (unsigned word = 0; word < 3; ++word)
      out.push_back(cmd_raw_slot_write(address, word, slot_raw_word(bits, word)));
  }

  // Write the odd entry of a pair first, and word 2 last in each entry
  static const unsigned kTcamWordOrder[] = {0, 1, 3, 4, 2};
  for (unsigned base = 0; base < kNumTcamEntries; base += 2) {
    for (unsigned e : {base + 1, base}) {
      if (!tcam_used_[e]) continue;
      TcamBits bits = tcam_[e].pack();
      for (unsigned word : kTcamWordOrder) out.push_back(cmd_raw_tcam_write(e, word, tcam_raw_word(bits, word)));
    }
  }
}

}  // namespace

Placement place_rules(const std::vector<Rule>& rules, const std::array<PartCfg, kNumPartitions>& parts,
                      const ActionSet& actions, unsigned range_limit) {
  Placement placement;
  Placer placer(parts, range_limit);
  std::vector<Rule> placed;
  for (const Rule& rule : rules) {
    if (placer.place(rule)) {
      placed.push_back(rule);
      continue;
    }
    if (placement.unplaced.empty()) {
      placement.first_refused = static_cast<unsigned>(placed.size());
      placement.slots_at_first_refusal = placer.slots_used;
    }
    placement.unplaced.push_back(rule.number);
  }
  placer.emit(placement, placed, actions);
  placement.rules_placed = static_cast<unsigned>(placed.size());
  placement.slots_used = placer.slots_used;
  placement.slot_rules = placer.slot_rules;
  placement.tcam_entries = placer.tcam_entries;
  placement.tcam_rules = placer.tcam_rules;
  placement.no_partition = placer.no_partition;
  placement.buckets_full = placer.buckets_full;
  placement.copies = placer.copies;
  return placement;
}

}  // namespace fa
