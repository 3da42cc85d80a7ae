// ECC lookup tests

#include "Vfa_acl_top.h"
#include "ecc.h"

namespace tb {
namespace {

// IPv4 rule that compares every field a slot carries, and a TCAM rule below it that would win
// if the slot dropped out
std::vector<fa::Rule> fieldRules() {
  fa::Rule rule = ecc::ipv4At(40, 7, 0x1234);
  rule.proto = 6;
  rule.proto_any = false;
  rule.sport_low = rule.sport_high = 1000;
  rule.dport_low = rule.dport_high = 80;
  rule.dscp = 10;
  rule.dscp_mask = 0x3f;
  rule.tcp_flags = 0x02;
  rule.tcp_flags_mask = 0x12;
  rule.vlan = 100;
  rule.vlan_any = false;
  rule.in_port = 5;
  rule.in_port_mask = 0x3f;
  rule.frag_mask = 3;
  fa::Rule cover = place::ipv4Rule(90, 9, 0x0a001200, 24);
  return {rule, cover};
}

// Full-rate keys that find no error leave the registers as the model has them
void sendQuiet(Env& env, const std::vector<fa::Key>& keys, const char* what) {
  ecc::recordLookups(env, keys);
  ecc::sendFull(env, keys);
  ecc::settleFixes(env);
  env.host.checkEcc(env.reference.current(), what);
}

// Full-rate keys on a corrected slot count an event until the fix lands, so the count must lie in
// the model's range, and the model then takes the count that the block made
void sendCorrectedFull(Env& env, const std::vector<fa::Key>& keys, unsigned address, const char* what) {
  fa::Model& model = env.reference.current();
  fa::Outcome outcome = model.lookup(keys.front());
  ecc::expectEvent(env, outcome.cor, fa::kSrcSlot, address, false, what);
  fa::Model::EventRange range = model.lookup_events(keys);
  uint32_t before = env.apb.read(reg::kCorCount);
  ecc::sendFull(env, keys);
  ecc::settleFixes(env);
  uint32_t events = env.apb.read(reg::kCorCount) - before;
  env.progress("%s: %u of %zu keys found the corrected slot before its fix", what, events, keys.size());
  env.check(events >= range.corrected_low && events <= range.corrected_high,
            "%s: COR_COUNT grew by %u, the model allows %u to %u", what, events, range.corrected_low,
            range.corrected_high);
  for (uint32_t i = 0; i < events; ++i) model.record_corrected(outcome.cor);
  model.post_fixes(outcome.posts);
  env.host.checkEcc(env.reference.current(), what);
}

}  // namespace

TB_TEST(t_ecc_slot_fields, 801) {
  ecc::setUp(env);
  std::vector<fa::Rule> rules = fieldRules();
  unsigned address = ecc::insertAt(env, rules[0]);
  place::insert(env, rules[1]);
  env.progress("rule 40 in slot 0x%04x, rule 90 in the TCAM below it", address);

  // Flip each field in turn
  for (const ecc::SlotField& field : ecc::slotFields()) {
    unsigned span = field.low == 0 ? 32 : field.width;
    unsigned bit = field.low + env.rng().below(span);
    ecc::flipSlotBits(env, address, {bit});
    env.progress("slot bit %u (%s) flipped", bit, field.name);

    env.results.keepResults(true);
    env.apb.write(reg::kIrqStatus, reg::kIrqCorrected);
    fa::Outcome outcome = ecc::sendChecked(env, place::hitsOf(env, rules[0], 1).front(), field.name);
    ecc::expectEvent(env, outcome.cor, fa::kSrcSlot, address, false, field.name);
    env.check(!outcome.unc.valid && !outcome.result.error, "%s: the model gives an uncorrectable event",
              field.name);
    ecc::checkLinear(env, rules, field.name);
    env.check(env.apb.read(reg::kIrqStatus) & reg::kIrqCorrected, "%s: IRQ_STATUS.CORRECTED clear",
              field.name);

    // Check the fix, and close the hard-error window by a scrub pass
    env.check(env.reference.current().slot_status_at(address) == fa::kEccClean,
              "%s: the model holds the error after the fix", field.name);
    place::readBucket(env, ecc::bankOf(address), ecc::bucketOf(address));
    ecc::runScrub(env, fa::kNumBuckets);
  }

  // Send full-rate hits and misses on the fixed table
  std::vector<fa::Key> keys = place::hitsOf(env, rules[0], 300);
  std::vector<fa::Key> misses = place::missesOf(env, rules[0], 100);
  keys.insert(keys.end(), misses.begin(), misses.end());
  sendQuiet(env, keys, "after the fixes");

  // Hit a flipped rule bit at full rate
  ecc::flipSlotBits(env, address, {ecc::kSlotRuleLow + env.rng().below(13)});
  env.results.keepResults(true);
  sendCorrectedFull(env, place::hitsOf(env, rules[0], 200), address, "full rate on a flipped rule bit");
  ecc::checkLinear(env, rules, "full rate on a flipped rule bit");
  place::readBucket(env, ecc::bankOf(address), ecc::bucketOf(address));
}

TB_TEST(t_ecc_ipv6_half, 802) {
  ecc::setUp(env);
  fa::Rule rule = ecc::ipv6At(60, 9, 0x0777);
  std::vector<fa::Rule> rules = {rule};
  unsigned address = ecc::insertAt(env, rule);
  env.progress("IPv6 rule 60 in slots 0x%04x and 0x%04x", address, address + 1);

  struct Case {
    const char* name;
    std::vector<std::pair<unsigned, unsigned>> flips;
    unsigned reported;
    bool more;
  };
  const std::vector<Case> cases = {
      {"first half", {{address, env.rng().below(128)}}, address, false},
      {"second half", {{address + 1, ecc::kSlotStateLow}}, address + 1, false},
      {"both halves",
       {{address, 128 + env.rng().below(8)}, {address + 1, ecc::kSlotRuleLow + env.rng().below(13)}},
       address,
       true}};
  for (const Case& item : cases) {
    for (const auto& flip : item.flips) ecc::flipSlotBits(env, flip.first, {flip.second});
    env.progress("%s: one bit flipped in each named half", item.name);

    env.results.keepResults(true);
    fa::Outcome outcome = ecc::sendChecked(env, place::hitsOf(env, rule, 1).front(), item.name);
    ecc::expectEvent(env, outcome.cor, fa::kSrcSlot, item.reported, item.more, item.name);
    ecc::checkLinear(env, rules, item.name);
    place::readBucket(env, ecc::bankOf(address), ecc::bucketOf(address));
    ecc::runScrub(env, fa::kNumBuckets);
  }
  sendQuiet(env, place::hitsOf(env, rule, 300), "after the fixes");
}

TB_TEST(t_ecc_two_words, 803) {
  ecc::setUp(env);
  fa::Rule first = ecc::ipv4At(70, 11, 0x2345);
  fa::Rule second = ecc::ipv4At(72, 13, 0x2399);
  fa::Rule pair = ecc::ipv6At(71, 12, 0x3456);
  unsigned addressA = ecc::insertAt(env, first);
  unsigned addressC = ecc::insertAt(env, second);
  unsigned addressB = ecc::insertAt(env, pair);

  // Plant two errors in one slot by raw writes of two words. The bits lie where the rules compare
  // nothing (the source address and the VLAN), because an uncorrectable slot is compared as stored.
  struct Plant {
    unsigned address;
    unsigned bits[2];
  };
  const Plant plants[2] = {{addressA, {40, fa::kSlotCheckLsb + 3}}, {addressC, {45, 240}}};
  for (const Plant& plant : plants) {
    fa::SlotBits clean = env.reference.current().slot_at(plant.address);
    ecc::flipSlotBits(env, plant.address, {plant.bits[0]});
    ecc::flipSlotBits(env, plant.address, {plant.bits[1]});
    env.progress("slot 0x%04x: bits %u and %u flipped by two raw writes", plant.address, plant.bits[0],
                 plant.bits[1]);
    env.check(env.reference.current().slot_status_at(plant.address) == fa::kEccUncorrectable,
              "the model does not hold slot 0x%04x as uncorrectable", plant.address);

    // Read back both planted bits
    for (unsigned bit : plant.bits) {
      fa::Completion read = env.host.run(fa::cmd_raw_slot_read(plant.address, bit / 128));
      fa::Word128 expected = fa::slot_raw_word(clean, bit / 128);
      expected.set_bit(bit % 128, !expected.bit(bit % 128));
      bool present = fa::Word128::from_words32(read.data.data()) == expected;
      env.check(present && read.uncorrectable, "raw read of slot 0x%04x word %u: planted bit %u %s, flag %u",
                plant.address, bit / 128, bit, present ? "present" : "missing", read.uncorrectable);
    }
  }

  // Take the fail-safe action on every lookup
  fa::Outcome outcome = ecc::sendChecked(env, place::hitsOf(env, first, 1).front(), "two errors in one slot");
  ecc::expectEvent(env, outcome.unc, fa::kSrcSlot, addressA, false, "two errors in one slot");
  std::vector<fa::Key> keys = place::hitsOf(env, first, 100);
  std::vector<fa::Key> more = place::hitsOf(env, second, 100);
  keys.insert(keys.end(), more.begin(), more.end());
  uint64_t errors = env.results.errorCount();
  sendQuiet(env, keys, "full rate on two uncorrectable slots");
  env.check(env.results.errorCount() - errors == keys.size(), "%llu of %zu results carried the error flag",
            (unsigned long long)(env.results.errorCount() - errors), keys.size());
  place::readBucket(env, ecc::bankOf(addressA), ecc::bucketOf(addressA));
  place::readBucket(env, ecc::bankOf(addressC), ecc::bucketOf(addressC));

  // Plant one error in each half of an IPv6 pair, read both back and correct them
  fa::SlotBits even = env.reference.current().slot_at(addressB);
  fa::SlotBits odd = env.reference.current().slot_at(addressB + 1);
  ecc::flipSlotBits(env, addressB, {20});
  ecc::flipSlotBits(env, addressB + 1, {ecc::kSlotStateLow});
  fa::Completion readEven = env.host.run(fa::cmd_raw_slot_read(addressB, 0));
  fa::Completion readOdd = env.host.run(fa::cmd_raw_slot_read(addressB + 1, 2));
  bool evenPresent = fa::Word128::from_words32(readEven.data.data()).bit(20) != fa::slot_raw_word(even, 0).bit(20);
  bool oddPresent = fa::Word128::from_words32(readOdd.data.data()).bit(ecc::kSlotStateLow - 256) !=
                    fa::slot_raw_word(odd, 2).bit(ecc::kSlotStateLow - 256);
  env.check(evenPresent && readEven.corrected, "even half: planted bit %s, CORRECTED flag %u",
            evenPresent ? "present" : "missing", readEven.corrected);
  env.check(oddPresent && readOdd.corrected, "odd half: planted bit %s, CORRECTED flag %u",
            oddPresent ? "present" : "missing", readOdd.corrected);

  env.results.keepResults(true);
  outcome = ecc::sendChecked(env, place::hitsOf(env, pair, 1).front(), "both IPv6 halves");
  ecc::expectEvent(env, outcome.cor, fa::kSrcSlot, addressB, true, "both IPv6 halves");
  ecc::checkLinear(env, {pair}, "both IPv6 halves");
  place::readBucket(env, ecc::bankOf(addressB), ecc::bucketOf(addressB));
}

TB_TEST(t_ecc_action, 804) {
  ecc::setUp(env);
  fa::Rule rule = ecc::ipv4At(80, 20, 0x4567);
  fa::Rule other = ecc::ipv4At(81, 21, 0x4568);
  std::vector<fa::Rule> rules = {rule, other};
  unsigned address = ecc::insertAt(env, rule);
  ecc::insertAt(env, other);

  // Correct one flipped bit under a key, then fix it
  unsigned bit = env.rng().below(fa::kActionWordW);
  ecc::flipActionBits(env, 20, {bit});
  env.progress("bit %u of action word 20 flipped", bit);
  fa::Completion word = env.host.run(fa::cmd_read_action(20));
  env.check(word.corrected && !word.uncorrectable, "READ_ACTION of the planted word: flags %u %u", word.corrected,
            word.uncorrectable);
  env.results.keepResults(true);
  fa::Outcome outcome = ecc::sendChecked(env, place::hitsOf(env, rule, 1).front(), "corrected action");
  ecc::expectEvent(env, outcome.cor, fa::kSrcAction, 20, false, "corrected action");
  env.check(outcome.posts.action_valid, "the model posts no fix of action word 20");
  ecc::checkLinear(env, rules, "corrected action");
  word = env.host.run(fa::cmd_read_action(20));
  env.check(!word.corrected && !word.uncorrectable, "action word 20 not fixed");
  ecc::runScrub(env, fa::kNumBuckets);

  // Flip two bits, which every hit reports and no fix rewrites
  unsigned low = env.rng().below(fa::kActionW);
  unsigned high = fa::kActionW + env.rng().below(fa::kActionWordW - fa::kActionW);
  ecc::flipActionBits(env, 20, {low, high});
  env.progress("bits %u and %u of action word 20 flipped", low, high);
  word = env.host.run(fa::cmd_read_action(20));
  env.check(word.uncorrectable, "READ_ACTION does not flag two flipped bits");
  std::vector<fa::Key> keys = place::hitsOf(env, rule, 150);
  env.host.clearEcc(true, true);
  uint64_t errors = env.results.errorCount();
  sendQuiet(env, keys, "full rate on an uncorrectable action word");
  env.check(env.results.errorCount() - errors == keys.size(), "%llu of %zu results carried the error flag",
            (unsigned long long)(env.results.errorCount() - errors), keys.size());
  ecc::expectEvent(env, env.reference.current().lookup(keys.front()).unc, fa::kSrcAction, 20, false,
              "uncorrectable action");
  sendQuiet(env, place::hitsOf(env, other, 100), "the other rule");
  word = env.host.run(fa::cmd_read_action(20));
  env.check(word.uncorrectable, "action word 20 rewritten after two flipped bits");

  // Meet a corrected slot and an uncorrectable action word in one lookup
  ecc::flipSlotBits(env, address, {env.rng().below(32)});
  outcome = ecc::sendChecked(env, place::hitsOf(env, rule, 1).front(), "slot and action");
  ecc::expectEvent(env, outcome.cor, fa::kSrcSlot, address, false, "slot and action");
  ecc::expectEvent(env, outcome.unc, fa::kSrcAction, 20, false, "slot and action");
  place::readBucket(env, ecc::bankOf(address), ecc::bucketOf(address));

  // Repair the word by an encoded write
  writeAction(env, 20, action(true, 20));
  env.results.keepResults(true);
  sendQuiet(env, place::hitsOf(env, rule, 100), "after the rewrite");
  ecc::checkLinear(env, rules, "after the rewrite");
}

TB_TEST(t_ecc_latency, 813) {
  env.check(kLatency == 21 && kResultFifoDepth == 25,
            "the harness expects latency %u and %u credits, the specification gives 21 and 25", kLatency,
            kResultFifoDepth);
  ecc::setUp(env);
  std::vector<fa::Rule> rules;
  for (unsigned i = 0; i < 24; ++i) rules.push_back(ecc::ipv4At(100 + i, 1 + i, 0x5000 + 37 * i));
  for (unsigned i = 0; i < 4; ++i) rules.push_back(ecc::ipv6At(200 + i, 30 + i, 0x6000 + 53 * i));
  for (const fa::Rule& rule : rules) ecc::insertAt(env, rule);

  // Put corrected and uncorrectable words on the key path
  ecc::flipSlotBits(env, env.reference.current().copies_of(100).front().addr, {3});
  ecc::flipActionBits(env, 2, {9});
  unsigned bad = env.reference.current().copies_of(102).front().addr;
  ecc::flipSlotBits(env, bad, {4});
  ecc::flipSlotBits(env, bad, {200});

  // Check the fixed latency at full rate
  std::vector<fa::Key> keys;
  for (const fa::Rule& rule : rules) {
    std::vector<fa::Key> some = place::hitsOf(env, rule, 100);
    keys.insert(keys.end(), some.begin(), some.end());
  }
  env.results.clearStats();
  env.results.setStrictLatency(true);
  ecc::sendFull(env, keys);
  env.results.setStrictLatency(false);
  const auto& histogram = env.results.latencyHistogram();
  for (const auto& item : histogram) {
    env.progress("latency %llu cycles: %llu results", (unsigned long long)item.first,
                 (unsigned long long)item.second);
  }
  env.check(histogram.size() == 1 && histogram.begin()->first == kLatency, "latency not fixed at %u cycles",
            kLatency);

  // Hold result_ready_i low until the credits are taken
  const size_t credits = kResultFifoDepth;
  env.results.forceReady(0);
  KeyTraffic full;
  full.mode = KeyMode::kFull;
  startKeys(env, keys, full);
  env.tick(200);
  env.check(env.results.outstanding() == credits && !env.dut().key_ready_o,
            "%zu keys outstanding with result_ready_i low, key_ready_o %u, expected %zu and 0",
            env.results.outstanding(), env.dut().key_ready_o, credits);
  env.results.forceReady(-1);
  waitResults(env);
  ecc::settleFixes(env);
}

}  // namespace tb
