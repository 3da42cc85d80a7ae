// Upsets of UDF bits in slots and TCAM entries

#include <cstdio>

#include "udf.h"

namespace tb {
namespace {

using udf::kChunk0;
using udf::kChunk1;

struct Target {
  const char* name;
  unsigned kind;
  unsigned address;
  uint32_t chunks;
};

struct Flip {
  const char* name;
  std::vector<unsigned> bits;
};

fa::Rule anyAddress(fa::Rule rule) {
  rule.src_len = 0;
  rule.dst_len = 0;
  return rule;
}

// Keys of a rule and of the rule as a flipped entry holds it, with each chunk also absent
std::vector<fa::Key> entryKeys(Rng& rng, const fa::Rule& rule, const fa::Rule& stored, const fa::UdfConfig& config) {
  std::vector<fa::Key> keys = udf::keysAround(rng, {rule}, config, 8, 4);
  std::vector<fa::Key> more = udf::keysAround(rng, {stored}, config, 8, 0);
  keys.insert(keys.end(), more.begin(), more.end());
  return keys;
}

// Rule with the UDF of a TCAM entry's value and mask, for keys that match the entry as written
fa::Rule entryUdf(fa::Rule rule, const fa::TcamBits& bits, uint32_t chunks) {
  fa::TcamEntry entry = fa::TcamEntry::unpack(bits);
  uint32_t value = uint32_t(entry.common_value.get(90, 32));
  uint32_t mask = uint32_t(entry.common_mask.get(90, 32));
  return udf::withUdf(rule, (value & chunks) | (fa::rule_udf_value(rule) & ~chunks),
                      (mask & chunks) | (fa::rule_udf_mask(rule) & ~chunks));
}

}  // namespace

TB_TEST(t_udf_upsets, 1604) {
  mac::setUp(env);
  Rng& rng = env.rng();
  udf::setChunk(env, fa::kIpv4, 0, udf::chunk(fa::kAnchorL3, 20));
  udf::setChunk(env, fa::kIpv4, 1, udf::chunk(fa::kAnchorL4, 8));
  udf::setChunk(env, fa::kIpv6, 0, udf::chunk(fa::kAnchorL3, 24));
  udf::setChunk(env, fa::kIpv6, 1, udf::chunk(fa::kAnchorL4, 0));
  udf::setChunk(env, fa::kMac, 0, udf::chunk(fa::kAnchorL3, 0));
  udf::setChunk(env, fa::kMac, 1, udf::chunk(fa::kAnchorL3, 14));
  const fa::UdfConfig config = env.reference.current().udf_config();

  // UDF rules in the banks with plain rules below them on the same addresses, and in the TCAM
  const uint32_t both = kChunk0 | kChunk1;
  std::vector<fa::Rule> rules = {
      udf::withUdf(ecc::ipv4At(10, 10, 0x0a10), uint32_t(rng.next()), both),
      udf::withUdf(mac::macAt(11, 11, 0x0b11), uint32_t(rng.next()), both),
      udf::withUdf(ecc::ipv6At(12, 12, 0x0c12), uint32_t(rng.next()), both),
      udf::withUdf(anyAddress(ecc::ipv4At(20, 20, 0)), uint32_t(rng.next()), both),
      udf::withUdf(anyAddress(mac::macAt(21, 21, 0)), uint32_t(rng.next()), both),
      udf::withUdf(anyAddress(ecc::ipv6At(22, 22, 0)), uint32_t(rng.next()), both),
      ecc::ipv4At(90, 30, 0x0a10),
      mac::macAt(91, 31, 0x0b11),
      ecc::ipv6At(92, 32, 0x0c12)};
  for (const fa::Rule& rule : rules) {
    fa::InsertTrace trace = place::insert(env, rule);
    env.check(trace.status == fa::kDone && (trace.where == fa::InsertWhere::kTcam) == (rule.number / 10 == 2),
              "scenario: rule %u placed as %s", rule.number, place::traceText(trace).c_str());
  }
  place::checkTables(env, "rules installed", {10, 11, 12, 20, 21, 22});
  const fa::Model& model = env.reference.current();
  const unsigned ipv6 = model.copies_of(12).front().addr;
  const std::vector<Target> slots = {{"IPv4 slot", fa::kKindIpv4, model.copies_of(10).front().addr, both},
                                     {"MAC slot", fa::kKindMac, model.copies_of(11).front().addr, both},
                                     {"IPv6 first half", fa::kKindIpv6First, ipv6, kChunk0},
                                     {"IPv6 second half", fa::kKindIpv6Second, ipv6 + 1, kChunk1}};
  const fa::Rule* owners[4] = {&rules[0], &rules[1], &rules[2], &rules[2]};

  // Upset the UDF bits of a slot of every kind, once and twice
  for (unsigned t = 0; t < slots.size(); ++t) {
    const Target& slot = slots[t];
    const fa::Rule& rule = *owners[t];
    const fa::SlotBits clean = env.reference.current().slot_at(slot.address);
    auto chunkBit = [&]() {
      unsigned bit = rng.below(32);
      while (!(slot.chunks >> bit & 1)) bit = rng.below(32);
      return bit;
    };
    char what[96];
    for (unsigned i = 0; i < 4; ++i) {
      unsigned bit = i % 2 ? udf::maskBit(slot.kind, chunkBit()) : udf::valueBit(slot.kind, chunkBit());
      std::snprintf(what, sizeof what, "%s, bit %u", slot.name, bit);
      std::vector<fa::Outcome> outcomes = udf::upsetSlot(env, rule, slot.address, {bit}, what);
      ecc::expectEvent(env, outcomes[0].cor, fa::kSrcSlot, slot.address, false, what);
      ecc::runScrub(env, fa::kNumBuckets);
      env.check(env.reference.current().slot_at(slot.address) == clean, "%s: the model did not repair the slot",
                what);
    }

    unsigned errors = 0;
    for (unsigned i = 0; i < 3; ++i) {
      unsigned first = chunkBit();
      unsigned second = chunkBit();
      while (second == first) second = chunkBit();
      std::vector<unsigned> bits = {udf::valueBit(slot.kind, first), udf::maskBit(slot.kind, second)};
      if (i == 1) bits = {udf::valueBit(slot.kind, first), udf::valueBit(slot.kind, second)};
      if (i == 2) bits = {udf::maskBit(slot.kind, first), fa::kSlotCheckLsb + rng.below(10)};
      std::snprintf(what, sizeof what, "%s, bits %u and %u", slot.name, bits[0], bits[1]);
      for (const fa::Outcome& outcome : udf::upsetSlot(env, rule, slot.address, bits, what)) errors += outcome.result.error;
      place::readBucket(env, ecc::bankOf(slot.address), ecc::bucketOf(slot.address));
      udf::restoreSlot(env, slot.address, clean);
    }
    env.progress("%s: 4 corrected and 3 uncorrectable upsets, %u keys took the fail-safe action", slot.name, errors);
    env.check(errors > 0, "scenario: the %s upsets should give a fail-safe result", slot.name);
  }

  // Raw writes of the UDF fields of TCAM entries change the match, with no event
  const unsigned pair = model.copies_of(22).front().addr;
  const std::vector<Target> entries = {{"IPv4 entry", fa::kKindIpv4, model.copies_of(20).front().addr, both},
                                       {"MAC entry", fa::kKindMac, model.copies_of(21).front().addr, both},
                                       {"IPv6 even entry", fa::kKindIpv6First, pair, kChunk0},
                                       {"IPv6 odd entry", fa::kKindIpv6Second, pair + 1, kChunk1}};
  const fa::Rule* entryOwners[4] = {&rules[3], &rules[4], &rules[5], &rules[5]};
  env.host.clearEcc(true, true);
  for (unsigned t = 0; t < entries.size(); ++t) {
    const Target& entry = entries[t];
    const fa::Rule& rule = *entryOwners[t];
    const fa::TcamBits clean = env.reference.current().tcam(entry.address);
    const unsigned low = entry.chunks == kChunk1 ? 16 : 0;
    const unsigned high = entry.chunks == kChunk0 ? 16 : 32;
    const unsigned chunkIndex = low / 16 + rng.below((high - low) / 16);
    // Clear the mask of a whole chunk with its present bit, so that the entry no longer looks at it
    std::vector<Flip> flips = {{"value bit", {udf::kTcamUdfValue + rng.range(low, high - 1)}},
                               {"mask bit", {udf::kTcamUdfMask + rng.range(low, high - 1)}},
                               {"present value", {udf::kTcamUdfValue + 32 + chunkIndex}},
                               {"chunk mask and present mask", {udf::kTcamUdfMask + 32 + chunkIndex}}};
    for (unsigned bit = 0; bit < 16; ++bit) flips.back().bits.push_back(udf::kTcamUdfMask + 16 * chunkIndex + bit);
    for (const Flip& flip : flips) {
      fa::Model before = env.reference.current();
      udf::flipTcamBits(env, entry.address, flip.bits);
      fa::Rule stored = entryUdf(rule, env.reference.current().tcam(entry.address), entry.chunks);
      std::vector<fa::Key> keys = entryKeys(rng, rule, stored, config);
      unsigned changed = 0;
      for (const fa::Key& key : keys) {
        changed += before.lookup(key).result != env.reference.current().lookup(key).result;
      }
      sendKeys(env, keys, mac::fullRate());
      env.host.checkEcc(env.reference.current(), entry.name);
      env.progress("%s, %s (entry bit %u): %u of %zu keys change their result", entry.name, flip.name,
                   flip.bits.front(), changed, keys.size());
      env.check(changed > 0, "scenario: the %s of the %s should change some result", flip.name, entry.name);
      udf::flipTcamBits(env, entry.address, flip.bits);
      env.check(env.reference.current().tcam(entry.address) == clean, "%s: the entry was not restored", entry.name);
    }
    for (unsigned word = 0; word < fa::kTcamWords; ++word) env.host.run(fa::cmd_raw_tcam_read(entry.address, word));
  }

  // Every word is clean again and keys give the linear search
  std::vector<fa::Key> keys = udf::keysAround(rng, rules, config, 3, 3);
  udf::sendChecked(env, keys, mac::fullRate(), rules, mac::actionSet(), "after the upsets");
  env.host.checkEcc(env.reference.current(), "at the end");
  env.finish();
}

}  // namespace tb
