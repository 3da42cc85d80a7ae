// MAC key lookups and counts

#include <algorithm>
#include <cstdio>
#include <string>

#include "mac.h"
#include "place.h"

namespace tb {
namespace {

enum class Where { kEven, kOdd, kTcam, kMixed, kNone };

Where whereOf(const fa::Model& model, unsigned rule) {
  const std::vector<fa::CopyAddr>& copies = model.copies_of(rule);
  if (copies.empty()) return Where::kNone;
  unsigned tcam = 0;
  unsigned odd = 0;
  for (const fa::CopyAddr& copy : copies) {
    tcam += copy.tcam;
    odd += !copy.tcam && (copy.addr & 1);
  }
  if (tcam == copies.size()) return Where::kTcam;
  if (odd == copies.size()) return Where::kOdd;
  if (tcam == 0 && odd == 0) return Where::kEven;
  return Where::kMixed;
}

// Insert one rule with no key in flight and report where it went
fa::InsertTrace insertLogged(Env& env, const fa::Rule& rule) {
  fa::InsertTrace trace = place::insert(env, rule);
  env.progress("%s rule %u: %s", mac::profileName(rule.profile), rule.number,
               place::traceText(trace).c_str());
  env.check(trace.status == fa::kDone, "scenario: rule %u should be inserted", rule.number);
  return trace;
}

uint64_t randomMac(Rng& rng) { return rng.next() & mac::kMacMask; }

}  // namespace

TB_TEST(t_mac_match, 1401) {
  env.startUp();
  mac::writeActions(env);
  setupPartition(env, 0, fa::kMac, positionsFrom(kPosMacDst));
  setupPartition(env, 1, fa::kMac, positionsFrom(kPosMacSrc));
  // Partition 2 gathers twelve EtherType bits and four VLAN bits, so rules of any VLAN leave it
  Positions ethertypeVlan = positionsFrom(kPosEthertype);
  for (unsigned i = 0; i < 4; ++i) ethertypeVlan[12 + i] = uint16_t(kPosVlan + i);
  setupPartition(env, 2, fa::kMac, ethertypeVlan);
  setupPartition(env, 3, fa::kIpv4, positionsFrom(kPosLane0));
  Rng& rng = env.rng();
  std::vector<fa::Rule> rules;

  // Ten /48 destinations that share their low 16 bits fill one bucket pair, even and odd slots,
  // and the last two spill to the TCAM
  const uint64_t sharedLow = 0x5e17;
  for (unsigned i = 0; i < 10; ++i) {
    uint64_t dst = (uint64_t(0x0200 + i) << 32) | (rng.next() & 0xffff0000u) | sharedLow;
    fa::Rule rule = mac::macRule(100 + i, 1 + i, randomMac(rng), 0, dst, 48);
    switch (i % 5) {
      case 0:
        rule.sport_low = rule.sport_high = 0x0800;
        break;
      case 1:
        rule.sport_low = 0x9000;
        rule.sport_high = 0x9fff;
        rule.vlan_any = false;
        rule.vlan = 0xabc;
        break;
      case 2:
        rule.dscp = 5;
        rule.dscp_mask = 7;
        rule.sport_low = 1;
        rule.sport_high = 0xfffe;
        break;
      case 3:
        rule.dscp = 4;
        rule.dscp_mask = 4;
        rule.in_port = 0x12;
        rule.in_port_mask = 0x3c;
        break;
      default:
        rule.frame_len_low = 64;
        rule.frame_len_high = 1518;
        rule.vlan_any = false;
        rule.vlan = 7;
        break;
    }
    rules.push_back(rule);
  }

  // Prefix lengths 0, 1, 24, 47 and 48 on both addresses, the longer ones first in priority
  const unsigned lengths[5] = {48, 47, 24, 1, 0};
  std::vector<std::pair<unsigned, unsigned>> pairs;
  for (unsigned a : lengths) {
    for (unsigned b : lengths) pairs.push_back({a, b});
  }
  std::stable_sort(pairs.begin(), pairs.end(), [](const auto& x, const auto& y) {
    return x.first + x.second > y.first + y.second;
  });
  unsigned number = 1000;
  for (const auto& lengthPair : pairs) {
    fa::Rule rule = mac::macRule(number, 1 + number % 63, randomMac(rng), lengthPair.first,
                              randomMac(rng), lengthPair.second);
    if (lengthPair.first == 0 && lengthPair.second == 0) {
      rule.sport_low = rule.sport_high = 0x88cc;
      rule.vlan_any = false;
      rule.vlan = 0x123;
    }
    rules.push_back(rule);
    ++number;
  }

  // EtherType values and ranges, by prefixes and on checkers, with PCP masks
  struct Ethertype {
    uint16_t low;
    uint16_t high;
    unsigned pcp;
    unsigned pcpMask;
    unsigned srcLen;
    unsigned dstLen;
  };
  const Ethertype ethertypes[] = {
      {0x0800, 0x0800, 0, 0, 0, 0},  {0x8100, 0x8103, 3, 7, 0, 0}, {0x0600, 0x06ff, 6, 6, 0, 0},
      {0x88a8, 0x88b5, 1, 1, 0, 0},  {1, 0xfffe, 2, 3, 0, 0},      {0x0600, 0xffff, 0, 0, 0, 48},
      {0x8847, 0x8848, 7, 2, 48, 0},
  };
  number = 2000;
  for (const Ethertype& type : ethertypes) {
    fa::Rule rule = mac::macRule(number, 1 + number % 63, randomMac(rng), type.srcLen, randomMac(rng),
                              type.dstLen);
    rule.sport_low = type.low;
    rule.sport_high = type.high;
    rule.dscp = uint8_t(type.pcp);
    rule.dscp_mask = uint8_t(type.pcpMask);
    if (number <= 2001 || number == 2004) {
      rule.vlan_any = false;
      rule.vlan = uint16_t(100 + number % 8);
    }
    rules.push_back(rule);
    ++number;
  }

  // IPv4 rules of higher priority on the lane bits of MAC rules, and catch-alls of other kinds
  // in the TCAM, which MAC keys must never match
  for (unsigned i = 0; i < 3; ++i) {
    fa::Rule rule = place::ipv4Rule(50 + i, 40 + i, uint32_t(rules[i].dst.lo), 32);
    rules.push_back(rule);
  }
  fa::Rule ipv4Port = place::ipv4Rule(61, 45, 0, 0);
  ipv4Port.in_port = 7;
  ipv4Port.in_port_mask = 0x3f;
  rules.push_back(ipv4Port);
  fa::Rule ipv6Any = place::ipv6Rule(62, 46, fa::Word128{}, 0);
  ipv6Any.vlan_any = false;
  ipv6Any.vlan = 0xabc;
  rules.push_back(ipv6Any);

  // Insert in list order
  for (const fa::Rule& rule : rules) insertLogged(env, rule);
  env.host.checkOccupancy("MAC rules inserted");
  const fa::Model& model = env.reference.current();
  env.check(whereOf(model, 108) == Where::kTcam && whereOf(model, 109) == Where::kTcam,
            "scenario: rules 108 and 109 should spill to the TCAM");
  unsigned oddRules = 0;
  for (unsigned i = 0; i < 8; ++i) oddRules += whereOf(model, 100 + i) == Where::kOdd;
  env.check(oddRules >= 2, "scenario: only %u of the bucket pair's rules sit in odd slots", oddRules);

  // Keys: hits, near misses and bounds of every rule, the lanes of the IPv4 rules in MAC keys,
  // and random keys of every profile
  std::vector<fa::Key> keys = mac::keysFor(rng, rules, 8, 6);
  for (const fa::Rule& rule : rules) {
    if (rule.profile != fa::kMac) continue;
    std::vector<fa::Key> bounds = mac::boundaryKeys(rng, rule);
    keys.insert(keys.end(), bounds.begin(), bounds.end());
  }
  for (unsigned i = 0; i < 3; ++i) {
    for (unsigned k = 0; k < 8; ++k) {
      fa::Key key = mac::macHit(rng, rules[i]);
      fa::Key ipv4Key = key;
      ipv4Key.profile = fa::kIpv4;
      keys.push_back(ipv4Key);
      fa::Key ipv6Key = key;
      ipv6Key.profile = fa::kIpv6;
      keys.push_back(ipv6Key);
    }
  }
  for (unsigned i = 0; i < 1500; ++i) keys.push_back(mac::randomMacKey(rng));
  for (unsigned i = 0; i < 300; ++i) keys.push_back(randomKey(rng, rng.below(2)));
  mac::shuffle(rng, keys);

  // The placed tables give the linear search's result
  fa::ActionSet actions = mac::actionSet();
  crossCheck(env, rules, actions, keys);

  // Tally the winners by where their copies sit
  unsigned tally[5] = {};
  unsigned macHits = 0;
  unsigned checkerHits = 0;
  for (const fa::Key& key : keys) {
    fa::Model::Winner winner = model.linear_winner(key);
    if (!winner.hit || key.profile != fa::kMac) continue;
    ++tally[unsigned(whereOf(model, winner.rule))];
    ++macHits;
    const fa::Rule& rule = model.installed_rules().at(winner.rule);
    checkerHits += fa::expand_range(rule.sport_low, rule.sport_high).size() > 8 ||
                   rule.frame_len_low != 0 || rule.frame_len_high != 16383;
  }
  env.progress("%zu keys, %u MAC hits: winners in even slots %u, odd slots %u, TCAM %u, mixed %u, "
               "%u on checker ranges",
               keys.size(), macHits, tally[0], tally[1], tally[2], tally[3], checkerHits);
  env.check(tally[0] > 0 && tally[1] > 0 && tally[2] > 0 && checkerHits > 0,
            "scenario: hits in even slots, odd slots, the TCAM and on checkers are all needed");

  // Every key at full rate, then in gaps with random ready
  KeyTraffic full;
  full.mode = KeyMode::kFull;
  uint64_t hitsBefore = env.results.hitCount();
  sendKeys(env, keys, full);
  env.progress("full rate: %llu results checked, %llu hits",
               (unsigned long long)env.results.checked(),
               (unsigned long long)(env.results.hitCount() - hitsBefore));
  KeyTraffic gaps;
  gaps.mode = KeyMode::kGaps;
  gaps.burstMax = 30;
  gaps.gapMax = 5;
  ReadyPattern ready;
  ready.mode = ReadyMode::kRandom;
  ready.probability = 0.8;
  std::vector<fa::Key> some(keys.begin(), keys.begin() + std::min<size_t>(keys.size(), 3000));
  sendKeys(env, some, gaps, ready);
  env.check(env.results.mismatches() == 0, "%llu results differ from the model",
            (unsigned long long)env.results.mismatches());
}

namespace {

// Read-and-clear a MAC rule's pair while full-rate keys hit it and its neighbours. Each read
// must return the next run of hits in order, with their bytes.
unsigned raceReadClear(Env& env, unsigned target, const std::vector<fa::Rule>& rules,
                       const KeyTraffic& traffic, const ReadyPattern& ready, unsigned count) {
  Rng& rng = env.rng();
  const fa::Model& model = env.reference.current();
  const fa::Rule* targetRule = nullptr;
  for (const fa::Rule& rule : rules) {
    if (rule.number == target) targetRule = &rule;
  }
  if (!targetRule) env.abort("testbench: no rule %u", target);

  // Build the keys, most of them on the target
  std::vector<fa::Key> keys;
  uint64_t expectedHits = 0;
  for (unsigned i = 0; i < count; ++i) {
    fa::Key key = rng.below(10) < 6 ? mac::macHit(rng, *targetRule)
                                    : mac::hitAny(rng, rules[rng.below(uint32_t(rules.size()))]);
    if (rng.below(8) == 0) key.frame_len = rng.below(2) ? 16383 : 0;
    keys.push_back(key);
    fa::Model::Winner winner = model.linear_winner(key);
    expectedHits += winner.hit && winner.rule == target;
  }
  env.results.watchRule(target);

  // Clear the pair of the hits that earlier keys left on it
  env.host.pushUnordered(fa::cmd_read_counter(target, true));
  env.host.drain();

  // Push read-and-clears while the keys flow
  std::vector<uint64_t> reads;
  env.results.setReady(ready);
  startKeys(env, keys, traffic);
  while (env.keys.budget() > 0) {
    if (env.reference.pushed() - env.reference.popped() >= 2) {
      env.host.poll();
      continue;
    }
    reads.push_back(env.host.pushUnordered(fa::cmd_read_counter(target, true)));
    env.tick(rng.below(16));
  }
  waitResults(env);
  env.host.drain();
  env.results.setReady(ReadyPattern());
  reads.push_back(env.host.pushUnordered(fa::cmd_read_counter(target, true)));
  env.host.drain();

  // Match each read to the next run of hits
  const std::vector<HitRecord>& hits = env.results.hitsOn(target);
  const uint64_t total = hits.size();
  std::vector<uint64_t> prefix(total + 1, 0);
  for (size_t i = 0; i < total; ++i) prefix[i + 1] = prefix[i] + hits[i].frameLen;
  env.check(total == expectedHits, "rule %u hit by %llu results for %llu keys that hit it", target,
            (unsigned long long)total, (unsigned long long)expectedHits);
  uint64_t counted = 0;
  unsigned inside = 0;
  for (uint64_t number : reads) {
    fa::Completion completion;
    if (!env.host.unorderedDone(number, &completion)) {
      env.fail("no completion for READ_CLEAR_CNT %llu", (unsigned long long)number);
      continue;
    }
    uint64_t packets = completion.data[0] | uint64_t(completion.data[1]) << 32;
    uint64_t bytes = completion.data[2] | uint64_t(completion.data[3]) << 32;
    env.check(completion.status == fa::kDone && !completion.sat_packets && !completion.sat_bytes &&
                  !completion.uncorrectable,
              "READ_CLEAR_CNT of rule %u: status %s or flags set", target,
              fa::status_name(completion.status));
    if (counted + packets > total) {
      env.fail("READ_CLEAR_CNT of rule %u returned %llu packets with only %llu hits left", target,
               (unsigned long long)packets, (unsigned long long)(total - counted));
      return inside;
    }
    uint64_t expectedBytes = prefix[counted + packets] - prefix[counted];
    env.check(bytes == expectedBytes,
              "READ_CLEAR_CNT of rule %u after %llu hits: %llu packets with %llu bytes, expected "
              "%llu bytes",
              target, (unsigned long long)counted, (unsigned long long)packets,
              (unsigned long long)bytes, (unsigned long long)expectedBytes);
    counted += packets;
    inside += counted > 0 && counted < total && packets > 0;
  }
  env.check(counted == total, "read-and-clears of rule %u returned %llu of %llu hits", target,
            (unsigned long long)counted, (unsigned long long)total);
  env.progress("rule %u: %llu hits, %zu read-and-clears, %u inside the hit stream", target,
               (unsigned long long)total, reads.size(), inside);
  return inside;
}

}  // namespace

TB_TEST(t_mac_counters, 1402) {
  env.startUp();
  mac::writeActions(env);
  setupPartition(env, 0, fa::kMac, positionsFrom(kPosMacDst));
  setupPartition(env, 1, fa::kIpv4, positionsFrom(kPosLane0));

  // A bank rule and its neighbours in counter index, and a TCAM rule
  const unsigned bankRule = 300;
  const unsigned tcamRule = 1310;
  std::vector<fa::Rule> rules;
  rules.push_back(mac::macRule(bankRule, 3, 0, 0, 0x00005e0053a1ull, 48));
  rules.push_back(mac::macRule(bankRule ^ 1u, 4, 0, 0, 0x00005e0053a2ull, 48));
  rules.push_back(mac::macRule(bankRule ^ 4096u, 5, 0, 0, 0x00005e0053a3ull, 48));
  fa::Rule tcam = mac::macRule(tcamRule, 6, 0x0a0b0c000000ull, 24, 0x3c0000000000ull, 6);
  tcam.sport_low = tcam.sport_high = 0x88b5;
  rules.push_back(tcam);
  rules.push_back(place::ipv4Rule(tcamRule ^ 1u, 7, 0x0a000001, 32));
  for (const fa::Rule& rule : rules) {
    fa::InsertTrace trace = place::insert(env, rule);
    env.progress("rule %u: %s", rule.number, place::traceText(trace).c_str());
    env.check(trace.status == fa::kDone, "scenario: rule %u should be inserted", rule.number);
  }
  env.check(!env.reference.current().copies_of(tcamRule).empty() &&
                env.reference.current().copies_of(tcamRule)[0].tcam,
            "scenario: rule %u should sit in the TCAM", tcamRule);

  // Race at full rate on the bank rule, then in gaps with random ready on the TCAM rule
  KeyTraffic full;
  full.mode = KeyMode::kFull;
  unsigned inside = raceReadClear(env, bankRule, rules, full, ReadyPattern(), 6000);
  env.check(inside >= 5, "only %u read-and-clears of rule %u landed inside the hit stream", inside,
            bankRule);
  inside = raceReadClear(env, tcamRule, rules, full, ReadyPattern(), 4000);
  env.check(inside >= 5, "only %u read-and-clears of rule %u landed inside the hit stream", inside,
            tcamRule);
  KeyTraffic gaps;
  gaps.mode = KeyMode::kGaps;
  gaps.burstMax = 20;
  gaps.gapMax = 4;
  ReadyPattern ready;
  ready.mode = ReadyMode::kRandom;
  ready.probability = 0.8;
  inside = raceReadClear(env, tcamRule, rules, gaps, ready, 3000);
  env.check(inside >= 3, "only %u read-and-clears of rule %u landed inside the hit stream", inside,
            tcamRule);

  // The neighbours were never read, so the model's counts are exact
  for (unsigned neighbour : {bankRule ^ 1u, bankRule ^ 4096u, tcamRule ^ 1u}) {
    fa::Completion completion = env.host.run(fa::cmd_read_counter(neighbour, false));
    env.check(completion.status == fa::kDone, "READ_CNT of rule %u completed with %s", neighbour,
              fa::status_name(completion.status));
    env.progress("rule %u: %u packets, %u bytes", neighbour, completion.data[0], completion.data[2]);
  }
  env.check(env.apb.read(reg::kUncCount) == 0, "UNC_COUNT moved with good counter words");
}

}  // namespace tb
