// Slot errors met by modify action and insert

#include "place.h"
#include "upset.h"

namespace tb {
namespace {

using place::traceText;

// Rule with four copies, from two wildcard destination bits on positions 0 and 1
fa::Rule fourCopies(unsigned number, unsigned actionIndex) {
  return place::ipv4Rule(number, actionIndex, 0xc0a81230, 30);
}

std::vector<fa::Key> copyKeys(Env& env, const fa::Rule& rule) {
  std::vector<fa::Key> keys = place::hitsOf(env, rule, 32);
  for (unsigned low = 0; low < 4; ++low) {
    fa::Key key = keys[low];
    key.dst = ipv4((uint32_t(rule.dst.lo) & ~3u) | low);
    keys.push_back(key);
  }
  return keys;
}

void clearUncorrectable(Env& env) {
  env.apb.write(reg::kEccStatus, reg::kEccUncValid);
  env.apb.write(reg::kIrqStatus, reg::kIrqUncorrectable);
}

// Let the scrubber run until it records an event or the cycle limit passes
uint32_t scrubFor(Env& env, unsigned cycles) {
  clearUncorrectable(env);
  env.apb.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlScrubEn);
  uint32_t status = 0;
  for (unsigned waited = 0; waited < cycles; waited += 16) {
    env.tick(16);
    status = env.apb.read(reg::kEccStatus);
    if (status & reg::kEccUncValid) break;
  }
  env.apb.write(reg::kCtrl, reg::kCtrlEnable);
  return status;
}

void startIpv4(Env& env) {
  env.startUp();
  place::writeActions(env);
  setupPartition(env, 0, fa::kIpv4, positionsFrom(kPosLane0));
}

void modifyUpset(Env& env, unsigned bits) {
  startIpv4(env);
  place::KeyPool keys(env);
  keys.start(KeyMode::kFull);

  // Install four copies, with a neighbour rule for contrast
  fa::Rule rule = fourCopies(20, 21);
  fa::Rule neighbour = place::ipv4Rule(21, 22, 0xc0a81240, 32);
  keys.set(copyKeys(env, rule));
  keys.add(place::hitsOf(env, neighbour, 8));
  fa::InsertTrace trace = place::insert(env, rule);
  env.progress("rule %u: %s", rule.number, traceText(trace).c_str());
  place::insert(env, neighbour);
  if (trace.copy_addresses.size() != 4 || trace.copy_addresses[2].tcam) {
    env.abort("scenario: rule %u should have four bank copies", rule.number);
  }

  // Upset the third copy by rewriting a word with bits flipped
  unsigned address = trace.copy_addresses[2].addr;
  plantSlotUpset(env, address, 1, bits);
  env.progress("%u bits flipped in slot 0x%04x", bits, address);
  env.tick(400);

  // A corrected copy is modified as if clean, and the scrubber finds no uncorrectable word
  if (bits == 1) {
    env.check(place::modify(env, rule.number, 30) == fa::kDone, "modify action over a corrected copy");
    env.tick(400);
    keys.stop();
    place::checkTables(env, "after the modify", {rule.number, neighbour.number});
    uint32_t status = scrubFor(env, 1200);
    env.check(!(status & reg::kEccUncValid), "scrubber reports 0x%04x after the modify",
              env.apb.read(reg::kUncAddr) & 0x1fff);
    keys.start(KeyMode::kFull);
    env.check(place::remove(env, rule.number) == fa::kDone, "delete of rule %u", rule.number);
    keys.stop();
    place::checkTables(env, "after the delete", {rule.number});
    place::readBucket(env, address >> 10, (address >> 2) & 0xff);
    return;
  }

  // Modify while keys hit every copy, skipping the failing one
  fa::Completion completion = env.host.run(fa::cmd_modify_action(rule.number, 30));
  env.progress("modify action: %s", fa::to_string(completion).c_str());
  env.check(completion.status == fa::kEcc && (completion.data[0] & 0x1fff) == address,
            "modify action: expected ECC at 0x%04x", address);
  env.tick(400);
  keys.stop();
  place::checkTables(env, "after the modify", {rule.number, neighbour.number});

  // Let the scrubber find the copy that stays
  uint32_t status = scrubFor(env, 2000);
  unsigned source = reg::uncSource(status);
  unsigned reported = env.apb.read(reg::kUncAddr) & 0x1fff;
  env.check((status & reg::kEccUncValid) && source == fa::kSrcScrubSlot && reported == address,
            "scrubber: ECC_STATUS 0x%x, UNC_ADDR 0x%04x, expected source scrub at 0x%04x", status,
            reported, address);

  // Delete the failing copy too, after which the scrubber finds nothing
  keys.start(KeyMode::kFull);
  env.check(place::remove(env, rule.number) == fa::kEcc,
            "delete of rule %u with a failing copy did not complete with ECC", rule.number);
  keys.stop();
  place::checkTables(env, "after the delete", {rule.number});
  place::readBucket(env, address >> 10, (address >> 2) & 0xff);
  status = scrubFor(env, 1200);
  env.check(!(status & reg::kEccUncValid), "scrubber reports 0x%04x after the delete",
            env.apb.read(reg::kUncAddr) & 0x1fff);
}

void insertUpset(Env& env, unsigned bits) {
  startIpv4(env);
  upset::setUpsetBits(env, bits);
  place::KeyPool keys(env);
  place::BankBackdoor backdoor;
  if (!backdoor.attach(env)) env.abort("no bank macro memory is visible to the testbench");
  env.progress("%zu bank macro memories visible", backdoor.memories());

  // Find the slot of the third copy on a copy of the model
  fa::Rule rule = fourCopies(20, 21);
  fa::Rule neighbour = place::ipv4Rule(21, 22, 0xc0a81240, 32);
  keys.set(copyKeys(env, rule));
  keys.add(place::hitsOf(env, neighbour, 8));
  keys.start(KeyMode::kFull);
  place::insert(env, neighbour);
  fa::Model trial = env.reference.current();
  trial.execute(fa::cmd_insert(rule));
  const fa::InsertTrace& planned = trial.last_insert();
  if (planned.copy_addresses.size() != 4 || planned.copy_addresses[2].tcam || planned.total_moves) {
    env.abort("scenario: rule %u should have four bank copies without moves", rule.number);
  }
  unsigned address = planned.copy_addresses[2].addr;

  // Locate slot bit 31 (destination bit 31) of that slot and the bits after it in the macros
  const unsigned bit = 31;
  std::vector<place::BankBackdoor::Location> targets = place::locateSlotUpset(env, backdoor, address, bit, bits);

  // Insert, and upset the third copy as soon as its pending write lands
  env.reference.current().arm_insert_upset(2, bit);
  env.host.push(fa::cmd_insert(rule));
  fa::InsertTrace trace = env.reference.current().last_insert();
  bool upset = false;
  for (unsigned waited = 0; waited < 40000 && !upset; ++waited) {
    env.tick();
    if (backdoor.read(targets[0])) {
      for (const place::BankBackdoor::Location& target : targets) backdoor.flip(target);
      upset = true;
      env.progress("upset slot 0x%04x after %u cycles", address, waited);
    }
  }
  env.check(upset, "the pending write of slot 0x%04x was never seen", address);
  env.host.drain();
  const fa::Completion& completion = env.host.history().back();
  env.progress("insert: %s (model: %s)", fa::to_string(completion).c_str(),
               traceText(trace).c_str());
  if (bits == 1) {
    env.check(completion.status == fa::kDone, "insert over a corrected copy: %s", fa::to_string(completion).c_str());
    env.tick(400);
    keys.stop();
    place::checkTables(env, "after the insert", {rule.number, neighbour.number});
    for (const fa::CopyAddr& copy : planned.copy_addresses) {
      place::readBucket(env, copy.addr >> 10, (copy.addr >> 2) & 0xff);
    }
    uint32_t status = scrubFor(env, 1200);
    env.check(!(status & reg::kEccUncValid), "scrubber reports 0x%04x after the insert",
              env.apb.read(reg::kUncAddr) & 0x1fff);
    return;
  }
  env.check(completion.status == fa::kEcc && (completion.data[0] & 0x1fff) == address,
            "insert: expected ECC at 0x%04x", address);
  env.tick(400);
  keys.stop();

  // Check that nothing of the rule stays
  place::checkTables(env, "after the failed insert", {rule.number, neighbour.number});
  for (const fa::CopyAddr& copy : planned.copy_addresses) {
    place::readBucket(env, copy.addr >> 10, (copy.addr >> 2) & 0xff);
  }
  uint32_t status = scrubFor(env, 1200);
  env.check(!(status & reg::kEccUncValid), "scrubber reports 0x%04x after the failed insert",
            env.apb.read(reg::kUncAddr) & 0x1fff);

  // Insert the rule again
  keys.start(KeyMode::kFull);
  trace = place::insert(env, rule);
  env.progress("rule %u again: %s", rule.number, traceText(trace).c_str());
  env.tick(200);
  keys.stop();
  place::checkTables(env, "after the second insert", {rule.number});
}

}  // namespace

TB_TEST(t_place_modify_uncorrectable, 309) { modifyUpset(env, 2); }

TB_TEST(t_place_modify_corrected, 917) { modifyUpset(env, 1); }

TB_TEST(t_place_insert_uncorrectable, 310) { insertUpset(env, 2); }

TB_TEST(t_place_insert_corrected, 918) { insertUpset(env, 1); }

}  // namespace tb
