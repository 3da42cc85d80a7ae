// ECC tests of MAC slots

#include "mac.h"

namespace tb {
namespace {

struct Field {
  const char* name;
  unsigned low;
  unsigned width;
};

// Every covered field of a MAC slot, with the address split into its parts
const std::vector<Field>& macFields() {
  static const std::vector<Field> fields = {
      {"destination MAC", 0, 48},   {"source MAC", 48, 48},         {"UDF value", 96, 32},
      {"source length", 128, 8},    {"destination length", 136, 6}, {"EtherType", 142, 16},
      {"EtherType length", 158, 5}, {"UDF mask 15:0", 163, 16},             {"dport_len", 179, 5},
      {"proto", 184, 8},            {"proto_any", 192, 1},          {"PCP", 193, 6},
      {"PCP mask", 199, 6},         {"UDF mask 23:16", 205, 8},     {"UDF mask 31:24", 213, 8},
      {"in_port", 221, 6},          {"in_port_mask", 227, 6},       {"frag", 233, 2},
      {"frag_mask", 235, 2},        {"vlan", 237, 12},              {"vlan_any", 249, 1},
      {"range bits", 256, 16},      {"rule", ecc::kSlotRuleLow, 13}, {"action", 285, 11},
      {"state", ecc::kSlotStateLow, 2}, {"kind", 298, 2},           {"alternate bucket", 300, 8},
      {"check bits", fa::kSlotCheckLsb, 10}};
  return fields;
}

// MAC rule that compares every field a MAC slot carries, and a TCAM rule below it that wins when
// the slot drops out
std::vector<fa::Rule> fieldRules() {
  fa::Rule rule = mac::macAt(40, 7, 0x1234);
  rule.src = mac::macWord(0x0a1b2c3d4e00ull);
  rule.src_len = 40;
  rule.sport_low = rule.sport_high = 0x88cc;
  rule.dscp = 5;
  rule.dscp_mask = 7;
  rule.vlan = 100;
  rule.vlan_any = false;
  rule.in_port = 5;
  rule.in_port_mask = 0x3f;
  rule.frame_len_low = 64;
  rule.frame_len_high = 1518;
  fa::Rule cover = mac::macRule(90, 9, 0x02005e001200ull, 40);
  return {rule, cover};
}

// Key that matches the slot as stored, for an uncorrectable slot is compared as stored
fa::Key storedMatch(Env& env, const fa::Rule& rule, const fa::SlotBits& stored) {
  fa::Key key = mac::macHit(env.rng(), rule);
  fa::Slot slot = fa::Slot::unpack(stored);
  uint64_t dst = slot.addr.lo & mac::kMacMask;
  uint64_t src = (slot.addr.lo >> 48 | slot.addr.hi << 16) & mac::kMacMask;
  key.dst.lo = (key.dst.lo & ~mac::kMacMask) | dst;
  key.src.lo = (key.src.lo & ~mac::kMacMask) | src;
  key.ethertype = uint16_t(slot.sport);
  key.pcp = uint8_t(slot.dscp & 7);
  key.vlan = uint16_t(slot.vlan);
  key.in_port = uint8_t(slot.in_port);
  return key;
}

std::vector<unsigned> setBits(unsigned value, unsigned width) {
  std::vector<unsigned> bits;
  for (unsigned i = 0; i < width; ++i) {
    if (value >> i & 1) bits.push_back(i);
  }
  return bits;
}

// Raw reads of every word of a slot must give the image
void expectStored(Env& env, unsigned address, const fa::SlotBits& image, const char* what) {
  for (unsigned word = 0; word < 3; ++word) {
    fa::Completion read = env.host.run(fa::cmd_raw_slot_read(address, word));
    fa::Word128 seen = fa::Word128::from_words32(read.data.data());
    fa::Word128 expected = fa::slot_raw_word(image, word);
    env.check(seen == expected, "%s: word %u of slot 0x%04x reads %08x %08x %08x %08x, expected %08x %08x %08x %08x",
              what, word, address, seen.word32(3), seen.word32(2), seen.word32(1), seen.word32(0),
              expected.word32(3), expected.word32(2), expected.word32(1), expected.word32(0));
  }
}

void restoreSlot(Env& env, unsigned address, const fa::SlotBits& clean) {
  for (unsigned word = 0; word < 3; ++word) {
    runDone(env, fa::cmd_raw_slot_write(address, word, fa::slot_raw_word(clean, word)));
  }
}

}  // namespace

TB_TEST(t_mac_ecc_fields, 1204) {
  mac::setUp(env);
  Rng& rng = env.rng();
  std::vector<fa::Rule> rules = fieldRules();
  fa::ActionSet actions = mac::actionSet();
  unsigned address = ecc::insertAt(env, rules[0]);
  fa::InsertTrace cover = place::insert(env, rules[1]);
  env.check(cover.status == fa::kDone, "insert of rule 90 completed with %s", fa::status_name(cover.status));
  const fa::SlotBits clean = env.reference.current().slot_at(address);
  fa::Slot fields = fa::Slot::unpack(clean);
  env.check(fields.kind == fa::kKindMac && fields.range_req != 0,
            "rule 40 stored with kind %u and range bits 0x%04x, expected kind 3 and a checker", fields.kind,
            fields.range_req);
  env.progress("MAC rule 40 in slot 0x%04x, rule 90 below it", address);

  // Correct one flipped bit of each field under a key, then repair it by scrubbing
  for (const Field& field : macFields()) {
    unsigned bit = field.low + rng.below(field.width);
    ecc::flipSlotBits(env, address, {bit});
    env.results.keepResults(true);
    env.apb.write(reg::kIrqStatus, reg::kIrqCorrected);
    fa::Outcome outcome = ecc::sendChecked(env, mac::macHit(rng, rules[0]), field.name);
    ecc::expectEvent(env, outcome.cor, fa::kSrcSlot, address, false, field.name);
    env.check(!outcome.unc.valid && !outcome.result.error && outcome.result.hit && outcome.result.rule == 40,
              "%s: the model gives %s for the corrected slot", field.name, resultText(outcome.result).c_str());
    mac::checkLinear(env, rules, actions, field.name);
    env.check(env.apb.read(reg::kIrqStatus) & reg::kIrqCorrected, "%s: IRQ_STATUS.CORRECTED clear", field.name);
    ecc::runScrub(env, fa::kNumBuckets);

    ecc::flipSlotBits(env, address, {bit});
    env.host.clearEcc(true, true);
    ecc::runScrub(env, 2 * fa::kNumBuckets);
    env.check(env.reference.current().slot_status_at(address) == fa::kEccClean,
              "%s: the model keeps the error after the scrub", field.name);
    expectStored(env, address, clean, field.name);
    env.progress("slot bit %u (%s): corrected under a key and repaired by the scrubber", bit, field.name);
  }

  // Flip two bits of each field, or one of the field and one that a MAC slot does not compare
  for (const Field& field : macFields()) {
    unsigned bit = field.low + rng.below(field.width);

    // Keep the gathered destination bits 15:0, so that the key still probes the slot's bucket, and
    // clear a range bit that the rule requires, because a bit of an unused checker never matches
    if (field.low == 0) bit = 16 + rng.below(32);
    if (field.low == 256) {
      std::vector<unsigned> owned = setBits(fields.range_req, 16);
      bit = 256 + owned[rng.below(uint32_t(owned.size()))];
    }
    unsigned other = 96 + rng.below(32);
    if (field.low == 96 || field.low == fa::kSlotCheckLsb) {
      other = fa::kSlotCheckLsb + rng.below(10);
      if (other == bit) other = fa::kSlotCheckLsb + (bit - fa::kSlotCheckLsb + 1) % 10;
    }
    ecc::flipSlotBits(env, address, {bit, other});
    const fa::SlotBits planted = env.reference.current().slot_at(address);
    env.check(env.reference.current().slot_status_at(address) == fa::kEccUncorrectable,
              "%s: the model does not hold bits %u and %u as uncorrectable", field.name, bit, other);

    // A slot whose state or kind changed matches no MAC key and is found only by the scrubber. So
    // does a slot whose UDF mask gained a bit, because the keys here carry no chunk.
    bool udfMask = field.low == 163 || field.low == 205 || field.low == 213;
    bool stillMatches = field.low != ecc::kSlotStateLow && field.low != 298 && !udfMask;
    fa::Key key = storedMatch(env, rules[0], planted);
    fa::Outcome outcome = ecc::sendChecked(env, key, field.name);
    if (stillMatches) {
      ecc::expectEvent(env, outcome.unc, fa::kSrcSlot, address, false, field.name);
      fa::Result failSafe = fa::result_from_action(actions.fail_safe[fa::kMac]);
      failSafe.error = true;
      env.check(outcome.result == failSafe, "%s: the model gives %s, expected the MAC fail-safe action", field.name,
                resultText(outcome.result).c_str());
      std::vector<fa::Key> keys(24, key);
      uint64_t errors = env.results.errorCount();
      ecc::recordLookups(env, keys);
      ecc::sendFull(env, keys);
      ecc::settleFixes(env);
      env.check(env.results.errorCount() - errors == keys.size(), "%s: %llu of %zu results carried the error flag",
                field.name, (unsigned long long)(env.results.errorCount() - errors), keys.size());
      env.host.checkEcc(env.reference.current(), field.name);
    } else {
      env.check(!outcome.unc.valid && !outcome.result.error, "%s: the model gives an error for a slot that no key matches",
                field.name);
    }

    // The scrubber reports the slot and leaves it as stored
    env.host.clearEcc(true, true);
    ecc::runScrub(env, fa::kNumBuckets);
    env.check(env.reference.current().uncorrectable_record().valid, "%s: the model records no scrub event", field.name);
    expectStored(env, address, planted, field.name);
    restoreSlot(env, address, clean);
    expectStored(env, address, clean, field.name);
    env.progress("slot bits %u and %u (%s): %s, reported by the scrubber and left for the host", bit, other,
                 field.name, stillMatches ? "fail-safe action" : "no match");
  }

  // Send full-rate hits and misses on the restored slot
  std::vector<fa::Key> keys = mac::hitsOf(env, rules[0], 300);
  for (unsigned i = 0; i < 100; ++i) keys.push_back(mac::keyGathering(rng, fa::kMac, rng.below(1u << 16)));
  env.results.keepResults(true);
  ecc::recordLookups(env, keys);
  ecc::sendFull(env, keys);
  mac::checkLinear(env, rules, actions, "after the restore");
  env.host.checkEcc(env.reference.current(), "after the restore");
  env.finish();
}

}  // namespace tb
