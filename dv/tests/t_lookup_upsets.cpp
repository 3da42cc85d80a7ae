// Lookup and scrubber error tests

#include "common.h"
#include "ecc.h"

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

fa::ActionSet upsetActions() {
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

void clearUncorrectable(Env& env) {
  env.apb.write(reg::kEccStatus, reg::kEccUncValid);
  env.check((env.apb.read(reg::kEccStatus) & (reg::kEccUncValid | reg::kEccUncMore)) == 0,
            "ECC_STATUS.UNC_VALID not cleared by writing 1 to it");
}

void clearCorrected(Env& env) {
  env.host.clearEcc(false, true);
  env.check((env.apb.read(reg::kEccStatus) & (reg::kEccCorValid | reg::kEccCorMore)) == 0,
            "ECC_STATUS.COR_VALID not cleared by writing 1 to it");
}

// Corrected status registers against a model event
void checkCorrectedStatus(Env& env, const fa::EccEvent& expected, const char* what) {
  uint32_t status = env.apb.read(reg::kEccStatus);
  uint32_t address = env.apb.read(reg::kCorAddr) & 0x1fff;
  bool valid = status & reg::kEccCorValid;
  bool more = status & reg::kEccCorMore;
  env.check(valid == expected.valid, "%s: ECC_STATUS.COR_VALID %u, expected %u", what, valid, expected.valid);
  env.check(!(status & reg::kEccUncValid), "%s: an uncorrectable event was recorded", what);
  if (!expected.valid) return;
  env.check(more == expected.more, "%s: ECC_STATUS.COR_MORE %u, expected %u", what, more, expected.more);
  env.check(reg::corSource(status) == expected.source, "%s: ECC_STATUS.COR_SOURCE %u, expected %u", what,
            reg::corSource(status), expected.source);
  env.check(address == expected.addr, "%s: COR_ADDR 0x%04x, expected 0x%04x", what, address, expected.addr);
}

// Every word of a slot reads back with the given flags
void readSlotFlags(Env& env, unsigned address, bool corrected, bool uncorrectable, const char* what) {
  for (unsigned word = 0; word < 3; ++word) {
    fa::Completion completion = env.host.run(fa::cmd_raw_slot_read(address, word));
    env.check(completion.corrected == corrected && completion.uncorrectable == uncorrectable,
              "%s: raw read of word %u flags corrected %u uncorrectable %u, expected %u and %u", what, word,
              completion.corrected, completion.uncorrectable, corrected, uncorrectable);
  }
}

std::array<fa::PartCfg, fa::kNumPartitions> lowDestination() {
  std::array<fa::PartCfg, fa::kNumPartitions> parts{};
  parts[0] = partition(fa::kIpv4, positionsFrom(kPosLane0));
  return parts;
}

void slotUpset(Env& env, unsigned bits) {
  env.startUp();
  const uint32_t host = 0x0a060001;
  std::vector<fa::Rule> rules = {hostRule(10, 1, host), hostRule(11, 2, host + 1),
                                 hostRule(12, 3, host + 2)};
  installRules(env, rules, lowDestination(), upsetActions());
  std::vector<unsigned> slots = slotsOfRule(env.reference.current(), 10);
  env.check(slots.size() == 1, "rule 10 has %zu copies, expected one", slots.size());
  if (slots.empty()) return;
  unsigned address = slots[0];

  // Upset the matched slot where the match does not look
  plantSlotUpset(env, address, 1, bits);
  env.progress("%u bits flipped in slot 0x%04x", bits, address);
  fa::Key key = keyTo(env, host);
  fa::Outcome expected = env.reference.current().lookup(key);
  std::vector<fa::Key> keys;
  for (unsigned i = 0; i < 60; ++i) keys.push_back(keyTo(env, host + i % 3));
  KeyTraffic traffic;
  traffic.mode = KeyMode::kGaps;

  if (bits == 1) {
    // The hit is corrected, counted and repaired, so later hits are clean
    env.check(!expected.result.error && !expected.unc.valid && expected.cor.valid && expected.cor.addr == address,
              "the model does not correct the slot: cor %s unc %s", ecc::eventText(expected.cor).c_str(),
              ecc::eventText(expected.unc).c_str());
    ecc::sendChecked(env, key, "first hit");
    checkCorrectedStatus(env, expected.cor, "first hit");
    env.check(env.apb.read(reg::kCorCount) == 1, "COR_COUNT after one event");
    env.check(env.apb.read(reg::kIrqStatus) & reg::kIrqCorrected, "IRQ_STATUS.CORRECTED not set");
    env.check(!(env.apb.read(reg::kIrqStatus) & reg::kIrqUncorrectable), "IRQ_STATUS.UNCORRECTABLE set");
    sendKeys(env, keys, traffic);
    checkCorrectedStatus(env, expected.cor, "hits after the repair");
    env.check(env.apb.read(reg::kCorCount) == 1, "COR_COUNT grew after the repair");
    env.check(env.results.errorCount() == 0, "%llu results carried the error flag",
              (unsigned long long)env.results.errorCount());
    readSlotFlags(env, address, false, false, "repaired slot");
    fa::Completion badWord = env.host.run(fa::cmd_raw_slot_read(address, 3));
    env.check(badWord.status == fa::kBadArg, "raw read of word 3 completed with %s",
              fa::status_name(badWord.status));
    unsigned recorded = env.apb.read(reg::kCorAddr) & 0x1fff;
    clearCorrected(env);
    env.check(recorded == address && (env.apb.read(reg::kCorAddr) & 0x1fff) == address,
              "COR_ADDR lost by the clear");
    env.apb.write(reg::kIrqStatus, reg::kIrqCorrected);
    env.check(!(env.apb.read(reg::kIrqStatus) & reg::kIrqCorrected), "IRQ_STATUS.CORRECTED not cleared");
    return;
  }

  env.check(expected.result.error && expected.unc.valid, "the model sees no error on the slot");
  sendOne(env, key);
  checkUncorrectableStatus(env, expected.unc, "first hit");
  env.check(env.apb.read(reg::kUncCount) == 1, "UNC_COUNT after one event");
  env.check(env.apb.read(reg::kIrqStatus) & reg::kIrqUncorrectable, "IRQ_STATUS.UNCORRECTABLE not set");

  // More hits set MORE, clean rules still hit
  sendKeys(env, keys, traffic);
  fa::EccEvent more = expected.unc;
  more.more = true;
  checkUncorrectableStatus(env, more, "repeated hits");
  env.check(env.apb.read(reg::kUncCount) == 21, "UNC_COUNT after 21 events");

  // Read back every word of the reported slot
  unsigned reported = env.apb.read(reg::kUncAddr) & 0x1fff;
  readSlotFlags(env, reported, false, true, "reported slot");
  fa::Completion badWord = env.host.run(fa::cmd_raw_slot_read(reported, 3));
  env.check(badWord.status == fa::kBadArg, "raw read of word 3 completed with %s",
            fa::status_name(badWord.status));

  // Clear the status, then repair the slot
  clearUncorrectable(env);
  env.check((env.apb.read(reg::kUncAddr) & 0x1fff) == reported, "UNC_ADDR lost by the clear");
  env.apb.write(reg::kIrqStatus, reg::kIrqUncorrectable);
  env.check(!(env.apb.read(reg::kIrqStatus) & reg::kIrqUncorrectable), "IRQ_STATUS.UNCORRECTABLE not cleared");
  rewriteSlotWord(env, address, 1);
  sendKeys(env, keys, traffic);
  checkUncorrectableStatus(env, fa::EccEvent(), "after the repair");
}

void twoSlots(Env& env, unsigned bits) {
  env.startUp();
  setupPartition(env, 0, fa::kIpv4, positionsFrom(kPosLane0));
  fa::ActionSet actions = upsetActions();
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

  // Upset the slot that does not win
  plantSlotUpset(env, loser, 0, bits);
  fa::Outcome expected = env.reference.current().lookup(key);
  const fa::EccEvent& event = bits == 1 ? expected.cor : expected.unc;
  env.check(event.valid && event.addr == loser, "the model reports %s, not the losing slot 0x%04x",
            ecc::eventText(event).c_str(), loser);
  if (bits == 1) {
    env.check(!expected.result.error && expected.result.hit && expected.result.rule == 10,
              "the model does not give rule 10 for a corrected loser");
    ecc::sendChecked(env, key, "losing slot corrected");
    checkCorrectedStatus(env, event, "losing slot corrected");
    clearCorrected(env);
  } else {
    sendOne(env, key);
    checkUncorrectableStatus(env, event, "losing slot corrupted");
    clearUncorrectable(env);
  }

  // Upset both: the lowest address is recorded with MORE. A corrected loser was repaired after
  // the first key, so it is upset again.
  if (bits == 1) plantSlotUpset(env, loser, 0, bits);
  plantSlotUpset(env, winner, 2, bits);
  expected = env.reference.current().lookup(key);
  if (bits == 1) {
    env.check(expected.cor.more && !expected.unc.valid && !expected.result.error,
              "the model does not set MORE for two corrected slots");
    ecc::sendChecked(env, key, "two slots corrected");
    checkCorrectedStatus(env, expected.cor, "two slots corrected");
    env.check(env.apb.read(reg::kCorCount) == 2, "COR_COUNT after two lookups");
    // Only the lowest corrected slot is posted. Its bucket was repaired earlier in this scrub
    // pass, so the post is recorded as a hard error instead, and both slots stay corrected.
    uint32_t hardAddr = env.apb.read(reg::kHardAddr);
    env.check(env.apb.read(reg::kHardCount) == 1 && (hardAddr & 0xff) == ((loser >> 2) & 0xff) &&
                  ((hardAddr >> 16) & 0xff) == 1u << (loser >> 10),
              "HARD_COUNT %u HARD_ADDR 0x%08x, expected one hard error at bucket 0x%02x of bank %u",
              env.apb.read(reg::kHardCount), hardAddr, (loser >> 2) & 0xff, loser >> 10);
    readSlotFlags(env, winner, true, false, "winner after the post");
    readSlotFlags(env, loser, true, false, "loser after the post");
    return;
  }
  sendOne(env, key);
  checkUncorrectableStatus(env, expected.unc, "two slots corrupted");
  env.check(expected.unc.more, "the model does not set MORE for two failing slots");
  env.check(env.apb.read(reg::kUncCount) == 2, "UNC_COUNT after two lookups");
}

void actionUpset(Env& env, unsigned bits) {
  env.startUp();
  const uint32_t host = 0x0a080001;
  fa::ActionSet actions = upsetActions();
  std::vector<fa::Rule> rules = {hostRule(5, 200, host), hostRule(6, 3, host + 1)};
  installRules(env, rules, lowDestination(), actions);
  fa::Key key = keyTo(env, host);

  // Upset the action word's check bits
  writeAction(env, 200, actions.table[200], bits);
  fa::Completion word = env.host.run(fa::cmd_read_action(200));
  env.check(bits == 1 ? word.corrected && !word.uncorrectable : word.uncorrectable,
            "READ_ACTION flags corrected %u uncorrectable %u for %u flipped bits", word.corrected,
            word.uncorrectable, bits);
  fa::Outcome expected = env.reference.current().lookup(key);
  const fa::EccEvent& event = bits == 1 ? expected.cor : expected.unc;
  env.check(event.valid && event.source == fa::kSrcAction && event.addr == 200,
            "the model reports no action error");
  unsigned address = slotsOfRule(env.reference.current(), 5).at(0);
  if (bits == 1) {
    env.check(!expected.result.error && expected.result.rule == 5, "the model does not correct the action");
    ecc::sendChecked(env, key, "action word");
    checkCorrectedStatus(env, event, "action word");
    ecc::sendChecked(env, keyTo(env, host + 1), "clean rule after the action error");
    checkCorrectedStatus(env, fa::EccEvent(), "clean rule after the action error");
    word = env.host.run(fa::cmd_read_action(200));
    env.check(!word.corrected && !word.uncorrectable, "the action word was not repaired");
    clearCorrected(env);

    // A slot error and an action error in one lookup
    writeAction(env, 200, actions.table[200], bits);
    plantSlotUpset(env, address, 0, bits);
    expected = env.reference.current().lookup(key);
    env.check(expected.cor.valid && expected.cor.source == fa::kSrcSlot && expected.cor.more,
              "the model gives %s for a slot and an action word", ecc::eventText(expected.cor).c_str());
    ecc::sendChecked(env, key, "slot and action corrected");
    checkCorrectedStatus(env, expected.cor, "slot and action corrected");
    clearCorrected(env);
  } else {
    sendOne(env, key);
    checkUncorrectableStatus(env, event, "action word");
    sendOne(env, keyTo(env, host + 1));
    checkUncorrectableStatus(env, event, "clean rule after the action error");
    clearUncorrectable(env);

    // A slot error and an action error in one lookup
    plantSlotUpset(env, address, 0, bits);
    expected = env.reference.current().lookup(key);
    sendOne(env, key);
    checkUncorrectableStatus(env, expected.unc, "slot and action errors");
    clearUncorrectable(env);
  }

  // Rewrite both
  rewriteSlotWord(env, address, 0);
  writeAction(env, 200, actions.table[200]);
  sendOne(env, key);
  checkUncorrectableStatus(env, fa::EccEvent(), "after the repair");
  checkCorrectedStatus(env, fa::EccEvent(), "after the repair");
}

void scrubUpset(Env& env, unsigned bits) {
  env.startUp();
  const uint32_t host = 0x0a090001;
  std::vector<fa::Rule> rules;
  for (unsigned i = 0; i < 20; ++i) rules.push_back(hostRule(10 + i, 1 + i % 8, host + i));
  installRules(env, rules, lowDestination(), upsetActions());

  // Upset a rule that no key will hit
  unsigned address = slotsOfRule(env.reference.current(), 29).at(0);
  plantSlotUpset(env, address, 1, bits);
  unsigned bucket = (address >> 2) & 0xff;
  fa::ScrubRead peek = env.reference.current().peek_scrub(bucket);
  fa::EccEvent expected = bits == 1 ? peek.cor : peek.unc;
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

  // An uncorrectable slot is reported again in every pass, so MORE may already be set. A
  // corrected one is repaired after its first report.
  uint32_t status = env.apb.read(reg::kEccStatus);
  if (bits == 1) {
    env.check((status & reg::kEccCorValid) && !(status & reg::kEccCorMore) &&
                  reg::corSource(status) == fa::kSrcScrubSlot && !(status & reg::kEccUncValid),
              "ECC_STATUS 0x%08x after a scrub pass, expected COR_VALID with source scrub", status);
    env.check((env.apb.read(reg::kCorAddr) & 0x1fff) == address, "COR_ADDR after a scrub pass");
  } else {
    env.check((status & reg::kEccUncValid) && reg::uncSource(status) == fa::kSrcScrubSlot,
              "ECC_STATUS 0x%08x after a scrub pass, expected UNC_VALID with source scrub", status);
    env.check((env.apb.read(reg::kUncAddr) & 0x1fff) == address, "UNC_ADDR after a scrub pass");
  }
  waitResults(env);
  env.check(env.results.errorCount() == 0, "%llu results carried the error flag",
            (unsigned long long)env.results.errorCount());

  // The fix queue has rewritten the corrected slot, which the model does at once
  if (bits == 1) env.reference.current().repair_all();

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

  // An upset empty slot in another bucket is found after a clear
  if (bits == 1) {
    env.check(env.apb.read(reg::kCorCount) == 1, "COR_COUNT %u after the repair, expected 1",
              env.apb.read(reg::kCorCount));
    clearCorrected(env);
  } else {
    clearUncorrectable(env);
  }
  unsigned empty = fa::slot_address(7, (bucket + 128) & 0xff, 3);
  plantSlotUpset(env, empty, 0, bits);
  uint32_t passes = env.apb.read(reg::kScrubStatus) >> 16;
  while ((env.apb.read(reg::kScrubStatus) >> 16) < passes + 2) env.tick(16);
  status = env.apb.read(reg::kEccStatus);
  if (bits == 1) {
    uint32_t recorded = env.apb.read(reg::kCorAddr) & 0x1fff;
    env.check((status & reg::kEccCorValid) && !(status & reg::kEccCorMore) &&
                  reg::corSource(status) == fa::kSrcScrubSlot,
              "ECC_STATUS 0x%08x after two passes over a corrected slot", status);
    env.check(recorded == empty, "COR_ADDR 0x%04x, expected 0x%04x", recorded, empty);
    uint32_t count = env.apb.read(reg::kCorCount);
    env.check(count == 2, "COR_COUNT %u after two repaired slots, expected 2", count);
    env.reference.current().repair_all();
    readSlotFlags(env, empty, false, false, "repaired empty slot");
    readSlotFlags(env, address, false, false, "repaired rule slot");
  } else {
    uint32_t recorded = env.apb.read(reg::kUncAddr) & 0x1fff;
    env.check((status & reg::kEccUncValid) && (status & reg::kEccUncMore) &&
                  reg::uncSource(status) == fa::kSrcScrubSlot,
              "ECC_STATUS 0x%08x after two passes over two bad slots", status);
    env.check(recorded == address || recorded == empty,
              "UNC_ADDR 0x%04x names neither bad slot (0x%04x, 0x%04x)", recorded, address, empty);
    uint32_t count = env.apb.read(reg::kUncCount);
    env.check(count >= 3, "UNC_COUNT %u after at least three scrub events", count);
  }

  // Stop the scrubber
  env.apb.write(reg::kCtrl, reg::kCtrlEnable);
  env.tick(40);
  uint32_t stopped = env.apb.read(reg::kScrubStatus);
  env.tick(600);
  env.check(env.apb.read(reg::kScrubStatus) == stopped, "SCRUB_STATUS moves with SCRUB_EN clear");
}

}  // namespace

TB_TEST(t_slot_uncorrectable, 108) { slotUpset(env, 2); }

TB_TEST(t_slot_corrected, 901) { slotUpset(env, 1); }

TB_TEST(t_two_slots_uncorrectable, 109) { twoSlots(env, 2); }

TB_TEST(t_two_slots_corrected, 902) { twoSlots(env, 1); }

TB_TEST(t_action_uncorrectable, 110) { actionUpset(env, 2); }

TB_TEST(t_action_corrected, 903) { actionUpset(env, 1); }

TB_TEST(t_scrub, 117) { scrubUpset(env, 2); }

TB_TEST(t_scrub_corrected, 904) { scrubUpset(env, 1); }

}  // namespace tb
