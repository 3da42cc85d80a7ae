// UDF lookups

#include <algorithm>
#include <cstdio>
#include <stdexcept>
#include <string>

#include "udf.h"

namespace tb {
namespace {

using udf::kChunk0;
using udf::kChunk1;

// Rule on one exact address that its partition gathers, or on any address, which goes to the TCAM
fa::Rule exactRule(unsigned profile, unsigned number, unsigned actionIndex, unsigned gathered) {
  if (profile == fa::kMac) return mac::macAt(number, actionIndex, gathered);
  if (profile == fa::kIpv6) return ecc::ipv6At(number, actionIndex, gathered);
  return ecc::ipv4At(number, actionIndex, gathered);
}

fa::Rule anyRule(unsigned profile, unsigned number, unsigned actionIndex) {
  fa::Rule rule = exactRule(profile, number, actionIndex, 0);
  rule.src_len = 0;
  rule.dst_len = 0;
  return rule;
}

// Random mask with bits in both chunks
uint32_t bothChunks(Rng& rng) {
  uint32_t mask = uint32_t(rng.next()) & uint32_t(rng.next());
  if (!(mask & kChunk0)) mask |= 1u << rng.below(16);
  if (!(mask & kChunk1)) mask |= 1u << (16 + rng.below(16));
  return mask;
}

// UDF rules of one profile on exact values, bit masks, a zero mask and zero values, with plain rules
// beside them and below them in priority
std::vector<fa::Rule> profileRules(Rng& rng, unsigned profile) {
  const unsigned base = 100 * (profile + 1);
  const unsigned gathered = 0x1000 * (profile + 1);
  auto value = [&rng]() { return uint32_t(rng.next()); };
  std::vector<fa::Rule> rules;
  rules.push_back(udf::withUdf(exactRule(profile, base, 1, gathered), value(), kChunk0));
  rules.push_back(udf::withUdf(exactRule(profile, base + 1, 2, gathered + 1), value(), kChunk1));
  rules.push_back(udf::withUdf(exactRule(profile, base + 2, 3, gathered + 2), value(), kChunk0 | kChunk1));
  rules.push_back(udf::withUdf(exactRule(profile, base + 3, 4, gathered + 3), value(), bothChunks(rng)));
  rules.push_back(udf::withUdf(exactRule(profile, base + 4, 5, gathered + 4), 0, 0));
  rules.push_back(udf::withUdf(exactRule(profile, base + 5, 6, gathered + 5), 0, kChunk0));
  rules.push_back(exactRule(profile, base + 6, 7, gathered));
  rules.push_back(udf::withUdf(exactRule(profile, base + 7, 8, gathered + 2), value(), bothChunks(rng) & kChunk1));
  rules.push_back(udf::withUdf(anyRule(profile, base + 8, 9), value(), bothChunks(rng) & kChunk1));
  rules.push_back(udf::withUdf(anyRule(profile, base + 9, 10), value(), kChunk0 | kChunk1));
  rules.push_back(udf::withUdf(anyRule(profile, base + 10, 11), 0, 0x0000f00fu));
  rules.push_back(udf::withUdf(anyRule(profile, base + 11, 12), 0, 0xf00f0000u));

  // Shadow the chunk 1 rule with a plain rule of higher priority on a field its keys draw at random
  fa::Rule shadow = exactRule(profile, 50 + profile, 13, gathered + 1);
  if (profile == fa::kMac) {
    shadow.vlan = 7;
    shadow.vlan_any = false;
  } else {
    shadow.proto = 17;
    shadow.proto_any = false;
  }
  rules.push_back(shadow);
  return rules;
}

// Insert the rules, each of which the model must place
void install(Env& env, const std::vector<fa::Rule>& rules) {
  unsigned tcam = 0;
  for (const fa::Rule& rule : rules) {
    fa::InsertTrace trace = place::insert(env, rule);
    env.check(trace.status == fa::kDone, "scenario: rule %u should be placed (%s)", rule.number,
              place::traceText(trace).c_str());
    tcam += trace.where == fa::InsertWhere::kTcam;
  }
  env.progress("%zu rules installed, %u of them in the TCAM", rules.size(), tcam);
  env.check(tcam > 0 && tcam < rules.size(), "scenario: the rules should sit in both the banks and the TCAM");
}

void configure(Env& env, const fa::UdfChunkCfg (&cfgs)[3][2]) {
  for (unsigned profile = 0; profile < fa::kNumProfiles; ++profile) {
    for (unsigned c = 0; c < fa::kUdfChunks; ++c) udf::setChunk(env, profile, c, cfgs[profile][c]);
  }
}

std::vector<fa::Key> keyMix(Env& env, const std::vector<fa::Rule>& rules) {
  Rng& rng = env.rng();
  const fa::UdfConfig& config = env.reference.current().udf_config();
  std::vector<fa::Key> keys = udf::keysAround(rng, rules, config, 4, 4);
  for (unsigned i = 0; i < 150; ++i) keys.push_back(udf::windowKey(rng, i % 3));
  for (unsigned i = 0; i < 10; ++i) keys.push_back(mac::reservedKey(rng));

  // Hit the chunk 1 rules on the field of their shadow, which must win
  for (const fa::Rule& rule : rules) {
    if (rule.number % 100 != 1 || rule.number < 100) continue;
    for (unsigned i = 0; i < 4; ++i) {
      fa::Key key = udf::hit(rng, rule, config);
      if (key.profile == fa::kMac) {
        key.vlan = 7;
      } else {
        key.proto = 17;
      }
      keys.push_back(key);
    }
  }
  for (size_t i = keys.size(); i > 1; --i) std::swap(keys[i - 1], keys[rng.below(uint32_t(i))]);
  return keys;
}

// IPv6 rules on each chunk alone, both chunks, each of the 32 mask bits alone, and TCAM pairs
std::vector<fa::Rule> ipv6Rules(Rng& rng) {
  std::vector<fa::Rule> rules;
  for (unsigned bit = 0; bit < 32; ++bit) {
    rules.push_back(udf::withUdf(ecc::ipv6At(200 + bit, 1 + bit, 0x100 + bit), uint32_t(rng.next()), 1u << bit));
  }
  rules.push_back(udf::withUdf(ecc::ipv6At(240, 41, 0x200), uint32_t(rng.next()), kChunk0));
  rules.push_back(udf::withUdf(ecc::ipv6At(241, 42, 0x201), uint32_t(rng.next()), kChunk1));
  rules.push_back(udf::withUdf(ecc::ipv6At(242, 43, 0x202), uint32_t(rng.next()), kChunk0 | kChunk1));
  rules.push_back(udf::withUdf(place::ipv6Rule(243, 44, fa::Word128{}, 0), uint32_t(rng.next()), kChunk0 | kChunk1));
  rules.push_back(udf::withUdf(place::ipv6Rule(244, 45, fa::Word128{}, 0), uint32_t(rng.next()), bothChunks(rng)));
  return rules;
}

// Keys that differ from a rule's UDF in exactly one masked bit, one for each bit
std::vector<fa::Key> oneBitKeys(Rng& rng, const fa::Rule& rule, const fa::UdfConfig& config) {
  std::vector<fa::Key> keys;
  for (unsigned bit = 0; bit < 32; ++bit) {
    if (fa::rule_udf_mask(rule) >> bit & 1) keys.push_back(udf::flipBit(rng, rule, config, bit));
  }
  return keys;
}

const fa::Rule& ruleNumbered(const std::vector<fa::Rule>& rules, unsigned number) {
  for (const fa::Rule& rule : rules) {
    if (rule.number == number) return rule;
  }
  throw std::logic_error("no rule " + std::to_string(number));
}

}  // namespace

TB_TEST(t_udf_match, 1601) {
  mac::setUp(env);
  Rng& rng = env.rng();
  const fa::ActionSet actions = mac::actionSet();
  const fa::UdfChunkCfg first[3][2] = {
      {udf::chunk(fa::kAnchorL3, 12), udf::chunk(fa::kAnchorL4, 4)},
      {udf::chunk(fa::kAnchorL4, 0), udf::chunk(fa::kAnchorL3, 40)},
      {udf::chunk(fa::kAnchorL3, 2), udf::chunk(fa::kAnchorL3, 62)}};
  configure(env, first);
  udf::checkConfig(env, "configured");

  std::vector<fa::Rule> rules;
  for (unsigned profile = 0; profile < fa::kNumProfiles; ++profile) {
    std::vector<fa::Rule> some = profileRules(rng, profile);
    rules.insert(rules.end(), some.begin(), some.end());
  }
  install(env, rules);
  std::vector<unsigned> numbers;
  for (const fa::Rule& rule : rules) numbers.push_back(rule.number);
  place::checkTables(env, "UDF rules installed", numbers);

  // Check hits, one-bit misses and absent chunks at full rate, then in gaps with random ready
  udf::sendChecked(env, keyMix(env, rules), mac::fullRate(), rules, actions, "full rate");
  ReadyPattern ready;
  ready.mode = ReadyMode::kRandom;
  env.results.setReady(ready);
  KeyTraffic gaps;
  gaps.mode = KeyMode::kGaps;
  udf::sendChecked(env, keyMix(env, rules), gaps, rules, actions, "gaps and random ready");
  env.results.setReady(ReadyPattern());

  // Move chunks while keys flow: IPv4 chunk 0 to the L4 header, IPv6 chunk 1 off, MAC chunk 1 past the window
  place::KeyPool pool(env);
  pool.set(keyMix(env, rules));
  pool.start(KeyMode::kFull);
  env.tick(60);
  const fa::UdfChunkCfg second[3][2] = {
      {udf::chunk(fa::kAnchorL4, 10), first[0][1]},
      {first[1][0], udf::chunk(fa::kAnchorL3, 40, false)},
      {first[2][0], udf::chunk(fa::kAnchorL3, 63)}};
  configure(env, second);
  env.tick(60);
  pool.stop();
  udf::checkConfig(env, "moved under traffic");
  env.progress("chunks moved while keys flowed, %llu results checked", (unsigned long long)env.results.checked());

  // Refuse profile 3, which leaves every chunk as it was
  fa::Command reserved = fa::cmd_setup_udf(fa::kReserved, 0, udf::chunk(fa::kAnchorL4, 5));
  fa::Model trial = env.reference.current();
  env.check(trial.execute(reserved).status == fa::kBadArg, "scenario: the model should refuse profile 3");
  env.host.run(reserved);
  udf::checkConfig(env, "after SETUP_UDF of profile 3");

  // Check the moved chunks, whose rules on a disabled or unreachable chunk never match
  udf::sendChecked(env, keyMix(env, rules), mac::fullRate(), rules, actions, "moved chunks");
  configure(env, first);
  udf::sendChecked(env, keyMix(env, rules), mac::fullRate(), rules, actions, "chunks restored");
  env.host.checkOccupancy("at the end");
  env.finish();
}

}  // namespace tb

namespace tb {

TB_TEST(t_udf_v6, 1602) {
  ecc::setUp(env);
  Rng& rng = env.rng();
  const fa::ActionSet actions = ecc::actionSet();
  udf::setChunk(env, fa::kIpv6, 0, udf::chunk(fa::kAnchorL3, 8));
  udf::setChunk(env, fa::kIpv6, 1, udf::chunk(fa::kAnchorL4, 2));
  const fa::UdfConfig config = env.reference.current().udf_config();

  std::vector<fa::Rule> rules = ipv6Rules(rng);
  for (const fa::Rule& rule : rules) {
    fa::InsertTrace trace = place::insert(env, rule);
    bool tcam = rule.src_len == 0;
    env.check(trace.status == fa::kDone && (trace.where == fa::InsertWhere::kTcam) == tcam,
              "scenario: rule %u should be placed in the %s (%s)", rule.number, tcam ? "TCAM" : "banks",
              place::traceText(trace).c_str());
  }
  place::checkTables(env, "IPv6 UDF rules", {200, 215, 216, 231, 240, 241, 242, 243, 244});

  // Hit each one-bit rule with its bit equal and inverted, every other bit random
  std::vector<fa::Key> keys;
  for (unsigned bit = 0; bit < 32; ++bit) {
    const fa::Rule& rule = rules[bit];
    for (unsigned i = 0; i < 3; ++i) {
      keys.push_back(udf::hit(rng, rule, config));
      keys.push_back(udf::flipBit(rng, rule, config, bit));
    }
    keys.push_back(udf::absent(rng, rule, config, bit / 16));
  }
  udf::sendChecked(env, keys, mac::fullRate(), rules, actions, "one mask bit each");

  // Miss the whole-chunk rules and the TCAM pairs by each bit of their masks
  keys.clear();
  for (unsigned number = 240; number <= 244; ++number) {
    const fa::Rule& rule = ruleNumbered(rules, number);
    std::vector<fa::Key> some = oneBitKeys(rng, rule, config);
    keys.insert(keys.end(), some.begin(), some.end());
    some = udf::keysAround(rng, {rule}, config, 6, 0);
    keys.insert(keys.end(), some.begin(), some.end());
  }
  udf::sendChecked(env, keys, mac::fullRate(), rules, actions, "one bit off whole chunks");

  // Upset each half of rule 242's pair: chunk 0 sits in the first half and chunk 1 in the second
  const fa::Rule& target = ruleNumbered(rules, 242);
  const unsigned even = env.reference.current().copies_of(242).front().addr;
  const fa::SlotBits clean[2] = {env.reference.current().slot_at(even), env.reference.current().slot_at(even + 1)};
  for (unsigned half = 0; half < 2; ++half) {
    const unsigned address = even + half;
    const unsigned kind = half ? fa::kKindIpv6Second : fa::kKindIpv6First;
    char what[96];

    // Correct one flipped value or mask bit, and end a scrub pass so the next fix is not a hard error
    for (unsigned i = 0; i < 8; ++i) {
      unsigned chunkBit = 16 * half + rng.below(16);
      unsigned bit = i % 2 ? udf::maskBit(kind, chunkBit) : udf::valueBit(kind, chunkBit);
      std::snprintf(what, sizeof what, "half %u, slot bit %u", half, bit);
      std::vector<fa::Outcome> outcomes = udf::upsetSlot(env, target, address, {bit}, what);
      ecc::expectEvent(env, outcomes[0].cor, fa::kSrcSlot, address, false, what);
      env.check(outcomes[0].result.hit && outcomes[0].result.rule == 242 && !outcomes[0].result.error,
                "%s: the model gives %s for a corrected half", what, resultText(outcomes[0].result).c_str());
      ecc::runScrub(env, fa::kNumBuckets);
      env.check(env.reference.current().slot_at(address) == clean[half], "%s: the model did not repair the slot",
                what);
    }
    place::readBucket(env, ecc::bankOf(even), ecc::bucketOf(even));

    // Two flipped bits: two value bits, two mask bits, and one of each with a check bit
    unsigned errors = 0;
    unsigned passed = 0;
    for (unsigned i = 0; i < 4; ++i) {
      unsigned first = 16 * half + rng.below(16);
      unsigned second = 16 * half + (first - 16 * half + 1 + rng.below(15)) % 16;
      std::vector<unsigned> bits;
      switch (i) {
        case 0: bits = {udf::valueBit(kind, first), udf::valueBit(kind, second)}; break;
        case 1: bits = {udf::maskBit(kind, first), udf::maskBit(kind, second)}; break;
        case 2: bits = {udf::valueBit(kind, first), fa::kSlotCheckLsb + rng.below(10)}; break;
        default: bits = {udf::maskBit(kind, first), fa::kSlotCheckLsb + rng.below(10)}; break;
      }
      std::snprintf(what, sizeof what, "half %u, slot bits %u and %u", half, bits[0], bits[1]);
      env.check(env.reference.current().slot_status_at(address) == fa::kEccClean, "%s: slot not clean before", what);
      for (const fa::Outcome& outcome : udf::upsetSlot(env, target, address, bits, what)) {
        errors += outcome.result.error;
        passed += !outcome.result.error && !(outcome.result.hit && outcome.result.rule == 242);
        env.check(outcome.result.error == outcome.unc.valid, "%s: the model gives an error without its event", what);
      }
      place::readBucket(env, ecc::bankOf(even), ecc::bucketOf(even));
      udf::restoreSlot(env, address, clean[half]);
    }
    env.progress("half %u: 8 corrected upsets, 4 uncorrectable ones with %u errors and %u keys passing the pair",
                 half, errors, passed);
    env.check(errors > 0 && passed > 0, "scenario: half %u should give both the error and a pair passed over", half);
  }

  // The pair is clean again and every key gives the linear search
  keys = udf::keysAround(rng, rules, config, 2, 2);
  udf::sendChecked(env, keys, mac::fullRate(), rules, actions, "after the upsets");
  env.host.checkEcc(env.reference.current(), "at the end");
  env.finish();
}

}  // namespace tb
