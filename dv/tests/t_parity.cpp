// Parity and scrubber tests

#include "common.h"

namespace tb {
namespace {

fa::Rule hostRule(unsigned number, unsigned actionIndex, uint32_t dst) {
  fa::Rule rule;
  rule.number = number;
  rule.action = actionIndex;
  rule.dst = ipv4(dst);
  rule.dst_len = 32;
  return rule;
}

fa::ActionSet parityActions() {
  fa::ActionSet actions;
  for (unsigned i = 0; i < 16; ++i) actions.table[i] = action(true, i + 1);
  actions.table[200] = action(true, 40, 7);
  actions.default_action[fa::kIpv4] = action(true, 0, 30);
  actions.fail_safe[fa::kIpv4] = action(false, 0, 0);
  actions.fail_safe[fa::kIpv4].cpu_copy = true;
  actions.fail_safe[fa::kIpv4].mirror_en = true;
  actions.fail_safe[fa::kIpv4].mirror_session = 5;
  return actions;
}

// Rewrite one word of a slot with its own contents, flipping the stored parity or not
void setSlotParity(Env& env, unsigned address, unsigned word, bool bad) {
  const fa::SlotBits& bits =
      env.reference.current().slot(address >> 10, (address >> 2) & 0xff, address & 3);
  runDone(env, fa::cmd_raw_slot_write(address, word, fa::slot_raw_word(bits, word), bad));
}

fa::Key keyTo(Env& env, uint32_t dst) {
  fa::Key key = randomKey(env.rng(), fa::kIpv4);
  key.dst = ipv4(dst);
  return key;
}

void sendOne(Env& env, const fa::Key& key) {
  KeyTraffic traffic;
  traffic.mode = KeyMode::kGaps;
  sendKeys(env, {key}, traffic);
}

void clearParity(Env& env) {
  env.apb.write(reg::kEccStatus, reg::kEccUncValid);
  env.check((env.apb.read(reg::kEccStatus) & (reg::kEccUncValid | reg::kEccUncMore)) == 0,
            "PAR_STATUS not cleared by writing 1 to VALID");
}

std::array<fa::PartCfg, fa::kNumPartitions> lowDestination() {
  std::array<fa::PartCfg, fa::kNumPartitions> parts{};
  parts[0] = partition(fa::kIpv4, positionsFrom(kPosLane0));
  return parts;
}

}  // namespace

TB_TEST(t_parity_slot, 108) {
  env.startUp();
  const uint32_t host = 0x0a060001;
  std::vector<fa::Rule> rules = {hostRule(10, 1, host), hostRule(11, 2, host + 1),
                                 hostRule(12, 3, host + 2)};
  installRules(env, rules, lowDestination(), parityActions());
  std::vector<unsigned> slots = slotsOfRule(env.reference.current(), 10);
  env.check(slots.size() == 1, "rule 10 has %zu copies, expected one", slots.size());
  if (slots.empty()) return;
  unsigned address = slots[0];

  // Flip the parity of the matched slot without changing its contents
  setSlotParity(env, address, 1, true);
  env.progress("parity flipped on slot 0x%04x", address);
  fa::Key key = keyTo(env, host);
  fa::Outcome expected = env.reference.current().lookup(key);
  env.check(expected.result.error && expected.unc.valid, "the model sees no error on the slot");
  sendOne(env, key);
  checkParityStatus(env, expected.unc, "first hit");
  env.check(env.apb.read(reg::kUncCount) == 1, "PAR_COUNT after one event");
  env.check(env.apb.read(reg::kIrqStatus) & reg::kIrqUncorrectable, "IRQ_STATUS.PARITY not set");

  // More hits set MORE, clean rules still hit
  std::vector<fa::Key> keys;
  for (unsigned i = 0; i < 60; ++i) keys.push_back(keyTo(env, host + i % 3));
  KeyTraffic traffic;
  traffic.mode = KeyMode::kGaps;
  sendKeys(env, keys, traffic);
  fa::EccEvent more = expected.unc;
  more.more = true;
  checkParityStatus(env, more, "repeated hits");
  env.check(env.apb.read(reg::kUncCount) == 21, "PAR_COUNT after 21 events");

  // Read back every word of the reported slot
  unsigned reported = env.apb.read(reg::kUncAddr) & 0x1fff;
  for (unsigned word = 0; word < 3; ++word) {
    fa::Completion completion = env.host.run(fa::cmd_raw_slot_read(reported, word));
    env.check(completion.uncorrectable, "raw read of word %u does not flag the parity", word);
  }
  fa::Completion badWord = env.host.run(fa::cmd_raw_slot_read(reported, 3));
  env.check(badWord.status == fa::kBadArg, "raw read of word 3 completed with %s",
            fa::status_name(badWord.status));

  // Clear the status, then repair the slot
  clearParity(env);
  env.check((env.apb.read(reg::kUncAddr) & 0x1fff) == reported, "PAR_ADDR lost by the clear");
  env.apb.write(reg::kIrqStatus, reg::kIrqUncorrectable);
  env.check(!(env.apb.read(reg::kIrqStatus) & reg::kIrqUncorrectable), "IRQ_STATUS.PARITY not cleared");
  setSlotParity(env, address, 2, false);
  sendKeys(env, keys, traffic);
  checkParityStatus(env, fa::EccEvent(), "after the repair");
}

TB_TEST(t_parity_two, 109) {
  env.startUp();
  setupPartition(env, 0, fa::kIpv4, positionsFrom(kPosLane0));
  fa::ActionSet actions = parityActions();
  writeAction(env, 1, actions.table[1]);
  writeAction(env, 2, actions.table[2]);
  writeDefault(env, fa::kIpv4, true, actions.fail_safe[fa::kIpv4]);

  // Rule 10 in bank 1 and rule 50 in bank 0, both matching one key
  const uint32_t host = 0x0a070001;
  fa::Key key = keyTo(env, host);
  unsigned bucket0 = probedBucket(env.reference.current(), 0, 0, key);
  unsigned bucket1 = probedBucket(env.reference.current(), 0, 1, key);
  unsigned winner = writeSlot(env, 1, bucket1, 2, ipv4Slot(10, 1, 0, 0, host, 32));
  unsigned loser = writeSlot(env, 0, bucket0, 1, ipv4Slot(50, 2, 0, 0, host, 32));
  sendOne(env, key);

  // Corrupt the slot that does not win
  setSlotParity(env, loser, 0, true);
  fa::Outcome expected = env.reference.current().lookup(key);
  sendOne(env, key);
  checkParityStatus(env, expected.unc, "losing slot corrupted");
  env.check(expected.unc.addr == loser, "the model reports 0x%04x, not the losing slot 0x%04x",
            expected.unc.addr, loser);
  clearParity(env);

  // Corrupt both: the lowest address is recorded with MORE
  setSlotParity(env, winner, 2, true);
  expected = env.reference.current().lookup(key);
  sendOne(env, key);
  checkParityStatus(env, expected.unc, "two slots corrupted");
  env.check(expected.unc.more, "the model does not set MORE for two failing slots");
  env.check(env.apb.read(reg::kUncCount) == 2, "PAR_COUNT after two lookups");
}

TB_TEST(t_parity_action, 110) {
  env.startUp();
  const uint32_t host = 0x0a080001;
  fa::ActionSet actions = parityActions();
  std::vector<fa::Rule> rules = {hostRule(5, 200, host), hostRule(6, 3, host + 1)};
  installRules(env, rules, lowDestination(), actions);
  fa::Key key = keyTo(env, host);

  // Flip the parity of the action word
  writeAction(env, 200, actions.table[200], true);
  fa::Completion word = env.host.run(fa::cmd_read_action(200));
  env.check(word.uncorrectable, "READ_ACTION does not flag the flipped word");
  fa::Outcome expected = env.reference.current().lookup(key);
  env.check(expected.unc.source == fa::kSrcAction, "the model reports no action error");
  sendOne(env, key);
  checkParityStatus(env, expected.unc, "action word");
  sendOne(env, keyTo(env, host + 1));
  checkParityStatus(env, expected.unc, "clean rule after the action error");
  clearParity(env);

  // A slot error and an action error in one lookup
  unsigned address = slotsOfRule(env.reference.current(), 5).at(0);
  setSlotParity(env, address, 0, true);
  expected = env.reference.current().lookup(key);
  sendOne(env, key);
  checkParityStatus(env, expected.unc, "slot and action errors");
  clearParity(env);

  // Repair both
  setSlotParity(env, address, 0, false);
  writeAction(env, 200, actions.table[200]);
  sendOne(env, key);
  checkParityStatus(env, fa::EccEvent(), "after the repair");
}

TB_TEST(t_scrub, 117) {
  env.startUp();
  const uint32_t host = 0x0a090001;
  std::vector<fa::Rule> rules;
  for (unsigned i = 0; i < 20; ++i) rules.push_back(hostRule(10 + i, 1 + i % 8, host + i));
  installRules(env, rules, lowDestination(), parityActions());

  // Corrupt a rule that no key will hit
  unsigned address = slotsOfRule(env.reference.current(), 29).at(0);
  setSlotParity(env, address, 1, true);
  unsigned bucket = (address >> 2) & 0xff;
  fa::EccEvent expected = env.reference.current().peek_scrub(bucket).unc;
  env.check(expected.valid && expected.addr == address, "the model's scrub misses slot 0x%04x",
            address);

  // Scrub under light traffic on the other rules
  std::vector<fa::Key> keys;
  for (unsigned i = 0; i < 600; ++i) keys.push_back(keyTo(env, host + i % 19));
  KeyTraffic traffic;
  traffic.mode = KeyMode::kBernoulli;
  traffic.load = 0.3;
  startKeys(env, keys, traffic);
  env.apb.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlScrubEn);
  uint64_t start = env.cycle();
  while ((env.apb.read(reg::kScrubStatus) >> 16) < 1) {
    if (env.cycle() - start > 20000) env.abort("the scrubber finished no pass in 20000 cycles");
    env.tick(16);
  }
  env.progress("first scrub pass after %llu cycles", (unsigned long long)(env.cycle() - start));

  // The bad slot is reported again in every pass, so MORE may already be set
  uint32_t status = env.apb.read(reg::kEccStatus);
  env.check((status & reg::kEccUncValid) && ((status >> 2) & 3) == fa::kSrcScrubSlot,
            "PAR_STATUS 0x%08x after a scrub pass, expected VALID with source scrub", status);
  env.check((env.apb.read(reg::kUncAddr) & 0x1fff) == address, "PAR_ADDR after a scrub pass");
  waitResults(env);
  env.check(env.results.errorCount() == 0, "%llu results carried the error flag",
            (unsigned long long)env.results.errorCount());

  // Time one pass with no keys and no commands
  uint32_t first = env.apb.read(reg::kScrubStatus) >> 16;
  while ((env.apb.read(reg::kScrubStatus) >> 16) == first) {
  }
  uint64_t passStart = env.cycle();
  while ((env.apb.read(reg::kScrubStatus) >> 16) == first + 1) {
  }
  uint64_t passCycles = env.cycle() - passStart;
  env.progress("an idle scrub pass took %llu cycles", (unsigned long long)passCycles);
  env.check(passCycles >= 250 && passCycles <= 262, "idle scrub pass of %llu cycles, expected 256",
            (unsigned long long)passCycles);

  // A bad empty slot in another bucket is found after a clear
  clearParity(env);
  unsigned empty = fa::slot_address(7, (bucket + 128) & 0xff, 3);
  setSlotParity(env, empty, 0, true);
  uint32_t passes = env.apb.read(reg::kScrubStatus) >> 16;
  while ((env.apb.read(reg::kScrubStatus) >> 16) < passes + 2) env.tick(16);
  status = env.apb.read(reg::kEccStatus);
  uint32_t recorded = env.apb.read(reg::kUncAddr) & 0x1fff;
  env.check(
      (status & reg::kEccUncValid) && (status & reg::kEccUncMore) && ((status >> 2) & 3) == fa::kSrcScrubSlot,
      "PAR_STATUS 0x%08x after two passes over two bad slots", status);
  env.check(recorded == address || recorded == empty,
            "PAR_ADDR 0x%04x names neither bad slot (0x%04x, 0x%04x)", recorded, address, empty);
  uint32_t count = env.apb.read(reg::kUncCount);
  env.check(count >= 3, "PAR_COUNT %u after at least three scrub events", count);

  // Stop the scrubber
  env.apb.write(reg::kCtrl, reg::kCtrlEnable);
  env.tick(40);
  uint32_t stopped = env.apb.read(reg::kScrubStatus);
  env.tick(600);
  env.check(env.apb.read(reg::kScrubStatus) == stopped, "SCRUB_STATUS moves with SCRUB_EN clear");
}

}  // namespace tb
