// Directory, copy link and slot errors met by the engine, the checker tie and completion backpressure

#include <algorithm>

#include "place.h"
#include "upset.h"

namespace tb {
namespace {

using place::traceText;
using upset::expectError;
using upset::locateEntryBit;
using upset::readLinks;
using upset::trial;

// Four copies at gathered values 0x1230 to 0x1233 on positions 0 to 15
constexpr uint32_t kFourDst = 0xc0a81230;

fa::Rule fourCopies(unsigned number, unsigned actionIndex) {
  return place::ipv4Rule(number, actionIndex, kFourDst, 30);
}

void startBanks(Env& env) {
  env.startUp();
  place::writeActions(env);
  setupPartition(env, 0, fa::kIpv4, positionsFrom(kPosLane0));
  setupPartition(env, 1, fa::kIpv6, positionsFrom(kPosLane0));
}

std::vector<fa::Key> keysOf(Env& env, const std::vector<fa::Rule>& rules, unsigned hits) {
  std::vector<fa::Key> keys;
  for (const fa::Rule& rule : rules) {
    std::vector<fa::Key> some = place::hitsOf(env, rule, hits);
    keys.insert(keys.end(), some.begin(), some.end());
    some = place::missesOf(env, rule, hits / 4 + 1);
    keys.insert(keys.end(), some.begin(), some.end());
  }
  return keys;
}

using upset::plantEntryUpset;
using upset::plantLinkUpset;

bool sameSlots(Env& env, const std::vector<fa::SlotBits>& before,
               const std::vector<unsigned>& addresses) {
  for (size_t i = 0; i < addresses.size(); ++i) {
    if (env.reference.current().slot_at(addresses[i]) != before[i]) return false;
  }
  return true;
}

std::vector<unsigned> slotAddresses(const fa::Model& model, unsigned rule) {
  std::vector<unsigned> addresses;
  for (const fa::CopyAddr& copy : model.copies_of(rule)) {
    if (!copy.tcam) addresses.push_back(copy.addr);
  }
  return addresses;
}

std::vector<fa::SlotBits> slotImages(const fa::Model& model, const std::vector<unsigned>& addresses) {
  std::vector<fa::SlotBits> images;
  for (unsigned address : addresses) images.push_back(model.slot_at(address));
  return images;
}

using BankBits = std::vector<place::BankBackdoor::Location>;

place::BankBackdoor::Location locateBit(Env& env, place::BankBackdoor& backdoor, unsigned address,
                                        unsigned slotBit) {
  place::BankBackdoor::Location target = place::locateSlotBit(env, backdoor, address, slotBit);
  env.progress("slot 0x%04x bit %u is macro %u row %u bit %u", address, slotBit, target.memory,
               target.row, target.bit);
  return target;
}

// Flip the macro bits of an upset as soon as a write sets the first
void upsetWhenWritten(Env& env, place::BankBackdoor& backdoor, const BankBits& targets, unsigned address) {
  for (unsigned waited = 0; waited < 40000; ++waited) {
    env.tick();
    if (!backdoor.read(targets.at(0))) continue;
    for (const place::BankBackdoor::Location& target : targets) backdoor.flip(target);
    env.progress("upset slot 0x%04x after %u cycles", address, waited);
    return;
  }
  env.fail("the pending write of slot 0x%04x was never seen", address);
}

// Block both buckets of the fourth copy with slots that are neither free nor movable
void blockLastCopy(Env& env) {
  unsigned lastGathered = (kFourDst & 0xffff) | 3;
  fa::Slot blocker;
  blocker.state = fa::kBadState;
  for (unsigned slot = 0; slot < fa::kSlotsPerBucket; ++slot) {
    pushSlot(env, fa::slot_address(0, fa::hash_h0(lastGathered), slot), blocker);
    pushSlot(env, fa::slot_address(1, fa::hash_h1(lastGathered), slot), blocker);
    env.host.drain();
  }
}

}  // namespace

void linkUpset(Env& env, unsigned bits) {
  startBanks(env);
  place::KeyPool keys(env);
  fa::Rule rule = fourCopies(20, 21);
  fa::Rule neighbour = place::ipv4Rule(21, 22, 0xc0a81240, 32);
  keys.set(keysOf(env, {rule, neighbour}, 16));
  keys.start(KeyMode::kFull);
  fa::InsertTrace trace = place::insert(env, rule);
  env.progress("rule %u: %s", rule.number, traceText(trace).c_str());
  place::insert(env, neighbour);
  if (trace.copy_addresses.size() != 4 || trace.copy_addresses[2].tcam) {
    env.abort("scenario: rule %u should have four bank copies", rule.number);
  }
  readLinks(env, rule.number);

  // Upset the third copy's link word
  unsigned address = trace.copy_addresses[2].addr;
  plantLinkUpset(env, address, bits);
  env.progress("%u bits flipped in the link word of slot 0x%04x", bits, address);
  std::vector<unsigned> slots = slotAddresses(env.reference.current(), rule.number);
  std::vector<unsigned> others = slotAddresses(env.reference.current(), neighbour.number);
  std::vector<fa::SlotBits> before = slotImages(env.reference.current(), slots);
  std::vector<fa::SlotBits> othersBefore = slotImages(env.reference.current(), others);
  uint64_t directory = env.reference.current().directory(rule.number);

  // A corrected link word is used as if clean
  if (bits == 1) {
    readLinks(env, rule.number);
    env.check(place::modify(env, rule.number, 30) == fa::kDone, "modify action over the corrected link");
    env.tick(300);
    env.check(place::remove(env, rule.number) == fa::kDone, "delete over the corrected link");
    env.tick(300);
    keys.stop();
    place::checkTables(env, "after the delete", {rule.number, neighbour.number});
    return;
  }

  // Both commands stop at the check pass
  expectError(env, fa::cmd_delete(rule.number), fa::kErrLink, address, "delete");
  expectError(env, fa::cmd_modify_action(rule.number, 30), fa::kErrLink, address, "modify action");
  env.check(sameSlots(env, before, slots) && sameSlots(env, othersBefore, others) &&
                env.reference.current().directory(rule.number) == directory,
            "the model changed a slot or the directory on a failed check");
  env.tick(300);
  place::checkTables(env, "after the failed commands", {rule.number, neighbour.number});
  readLinks(env, rule.number);

  // Repair the word, then both commands go through
  plantLinkUpset(env, address, 0);
  env.check(place::modify(env, rule.number, 30) == fa::kDone, "modify action after the repair");
  env.tick(300);
  env.check(place::remove(env, rule.number) == fa::kDone, "delete after the repair");
  env.tick(300);
  keys.stop();
  place::checkTables(env, "after the delete", {rule.number, neighbour.number});
}

TB_TEST(t_link_mismatch, 402) {
  startBanks(env);
  place::KeyPool keys(env);
  fa::Rule rule = fourCopies(20, 21);
  fa::Rule other = place::ipv4Rule(21, 22, 0xc0a81240, 32);
  fa::Rule pair = place::ipv6Rule(22, 23, word128(0x20010db800000000ull, 0x5678), 128);
  keys.set(keysOf(env, {rule, other, pair}, 12));
  keys.start(KeyMode::kFull);
  fa::InsertTrace trace = place::insert(env, rule);
  place::insert(env, other);
  place::insert(env, pair);
  const fa::Model& model = env.reference.current();
  if (trace.copy_addresses.size() != 4 || model.copies_of(other.number).size() != 1 ||
      model.copies_of(pair.number).size() != 1 || model.copies_of(pair.number)[0].tcam) {
    env.abort("scenario: rules 20, 21 and 22 should have four, one and one bank copies");
  }

  // Targets: a copy of rule 21, an empty slot beside it and the odd half of rule 22's pair
  unsigned head = trace.copy_addresses[3].addr;
  unsigned otherSlot = model.copies_of(other.number)[0].addr;
  unsigned oddHalf = model.copies_of(pair.number)[0].addr + 1;
  unsigned emptySlot = fa::slot_address(0, 0x99, 3);
  if (fa::Slot::unpack(model.slot_at(emptySlot)).state != fa::kEmpty) env.abort("scenario: slot not empty");
  fa::Link saved = fa::Link::unpack(model.link({false, head}));
  std::vector<unsigned> slots = slotAddresses(model, rule.number);
  std::vector<unsigned> othersSlots = {otherSlot, oddHalf - 1, oddHalf};
  std::vector<fa::SlotBits> before = slotImages(model, slots);
  std::vector<fa::SlotBits> othersBefore = slotImages(model, othersSlots);

  for (unsigned target : {otherSlot, emptySlot, oddHalf}) {
    fa::Link forged = saved;
    forged.next = target;
    runDone(env, fa::cmd_raw_link_write(head, false, forged.pack()));
    env.progress("head link of rule %u now names slot 0x%04x", rule.number, target);
    expectError(env, fa::cmd_delete(rule.number), fa::kErrMismatch, target, "delete");
    expectError(env, fa::cmd_modify_action(rule.number, 31), fa::kErrMismatch, target, "modify action");
    env.check(sameSlots(env, before, slots) && sameSlots(env, othersBefore, othersSlots),
              "the model changed a slot on a failed check");
    env.tick(200);
    place::checkTables(env, "after the failed commands", {rule.number, other.number, pair.number});
  }

  // A head with a previous copy, and a count one short, break the list's form
  fa::Link forged = saved;
  forged.prev_valid = true;
  runDone(env, fa::cmd_raw_link_write(head, false, forged.pack()));
  expectError(env, fa::cmd_delete(rule.number), fa::kErrMismatch, head, "delete, head with a previous copy");
  runDone(env, fa::cmd_raw_link_write(head, false, saved.pack()));
  uint64_t entryBits = env.reference.current().directory(rule.number);
  fa::DirEntry shortEntry = fa::DirEntry::unpack(entryBits);
  shortEntry.copies -= 1;
  runDone(env, fa::cmd_raw_dir_write(rule.number, shortEntry.pack()));
  expectError(env, fa::cmd_modify_action(rule.number, 31), fa::kErrMismatch, trace.copy_addresses[1].addr,
              "modify action, count one short");
  runDone(env, fa::cmd_raw_dir_write(rule.number, entryBits));
  env.check(sameSlots(env, before, slots), "the model changed a slot on a failed check");

  // Restore the link, after which the commands reach every copy
  runDone(env, fa::cmd_raw_link_write(head, false, saved.pack()));
  env.check(place::modify(env, rule.number, 31) == fa::kDone, "modify action after the repair");
  env.check(place::remove(env, rule.number) == fa::kDone, "delete after the repair");
  env.tick(300);
  keys.stop();
  place::checkTables(env, "after the delete", {rule.number, other.number, pair.number});
  readLinks(env, other.number);
  readLinks(env, pair.number);
}

void entryUpset(Env& env, unsigned bits) {
  startBanks(env);
  place::KeyPool keys(env);
  fa::Rule rule = fourCopies(20, 21);
  fa::Rule fresh = place::ipv4Rule(30, 24, 0xc0a81250, 32);
  keys.set(keysOf(env, {rule, fresh}, 12));
  keys.start(KeyMode::kFull);
  place::insert(env, rule);
  uint64_t entry = env.reference.current().directory_entry(rule.number);

  // Upset a used entry and a free one
  plantEntryUpset(env, rule.number, entry, bits);
  plantEntryUpset(env, fresh.number, 0, bits);
  fa::Completion read = env.host.run(fa::cmd_raw_dir_read(rule.number));
  env.check(bits == 1 ? read.corrected && !read.uncorrectable : read.uncorrectable,
            "RAW_DIR_READ flags corrected %u uncorrectable %u for %u flipped bits", read.corrected,
            read.uncorrectable, bits);

  // Corrected entries are used as if clean
  if (bits == 1) {
    env.host.run(fa::cmd_insert(rule));
    env.check(place::insert(env, fresh).status == fa::kDone, "insert of rule %u into a corrected entry",
              fresh.number);
    env.check(place::modify(env, rule.number, 25) == fa::kDone, "modify action over a corrected entry");
    env.check(place::remove(env, rule.number) == fa::kDone, "delete over a corrected entry");
    env.tick(300);
    keys.stop();
    place::checkTables(env, "after the commands", {rule.number, fresh.number});
    return;
  }
  std::vector<unsigned> slots = slotAddresses(env.reference.current(), rule.number);
  std::vector<fa::SlotBits> before = slotImages(env.reference.current(), slots);
  unsigned occupancy = env.reference.current().bank_occupancy(0) + env.reference.current().bank_occupancy(1);

  expectError(env, fa::cmd_insert(rule), fa::kErrDirectory, rule.number, "insert of the rule");
  expectError(env, fa::cmd_delete(rule.number), fa::kErrDirectory, rule.number, "delete");
  expectError(env, fa::cmd_modify_action(rule.number, 25), fa::kErrDirectory, rule.number,
              "modify action");
  expectError(env, fa::cmd_insert(fresh), fa::kErrDirectory, fresh.number, "insert into a free entry");
  const fa::Model& model = env.reference.current();
  env.check(sameSlots(env, before, slots) &&
                model.bank_occupancy(0) + model.bank_occupancy(1) == occupancy,
            "the model changed the banks on a directory error");
  env.tick(300);
  place::checkTables(env, "after the directory errors", {rule.number, fresh.number});
  place::readRanges(env);

  // Write the entries back encoded
  runDone(env, fa::cmd_raw_dir_write(rule.number, entry));
  runDone(env, fa::cmd_raw_dir_write(fresh.number, 0));
  env.check(place::insert(env, fresh).status == fa::kDone, "insert of rule %u after the repair",
            fresh.number);
  env.check(place::modify(env, rule.number, 25) == fa::kDone, "modify action after the repair");
  env.check(place::remove(env, rule.number) == fa::kDone, "delete after the repair");
  env.tick(300);
  keys.stop();
  place::checkTables(env, "after the repair", {rule.number, fresh.number});
}

void deleteUpset(Env& env, unsigned bits) {
  startBanks(env);
  place::KeyPool keys(env);
  fa::Rule rule = fourCopies(20, 21);
  fa::Rule neighbour = place::ipv4Rule(21, 22, 0xc0a81240, 32);
  keys.set(keysOf(env, {rule, neighbour}, 12));
  keys.start(KeyMode::kFull);
  fa::InsertTrace trace = place::insert(env, rule);
  place::insert(env, neighbour);
  if (trace.copy_addresses.size() != 4) env.abort("scenario: rule %u should have four copies", rule.number);

  // Upset two copies, the higher address first
  unsigned first = trace.copy_addresses[1].addr;
  unsigned second = trace.copy_addresses[3].addr;
  plantSlotUpset(env, std::max(first, second), 0, bits);
  plantSlotUpset(env, std::min(first, second), 2, bits);
  env.progress("%u bits flipped at 0x%04x and 0x%04x", bits, first, second);
  env.tick(300);

  // Corrected copies are deleted as if clean
  if (bits == 1) {
    env.check(place::remove(env, rule.number) == fa::kDone, "delete over two corrected copies");
    env.tick(300);
    keys.stop();
    place::checkTables(env, "after the delete", {rule.number, neighbour.number});
    upset::readBuckets(env, trace.copy_addresses);
    place::readRanges(env);
    return;
  }

  // The delete reports the lowest failing slot and removes every copy
  expectError(env, fa::cmd_delete(rule.number), fa::kErrSlot, std::min(first, second), "delete");
  env.check(slotAddresses(env.reference.current(), rule.number).empty() &&
                !fa::DirEntry::unpack(env.reference.current().directory(rule.number)).used,
            "the model keeps rule %u after the delete", rule.number);
  env.tick(300);
  keys.stop();
  place::checkTables(env, "after the delete", {rule.number, neighbour.number});
  upset::readBuckets(env, trace.copy_addresses);
  env.check(place::remove(env, rule.number) == fa::kRuleNotFound, "second delete of rule %u",
            rule.number);
  place::readRanges(env);
}

TB_TEST(t_link_uncorrectable, 401) { linkUpset(env, 2); }

TB_TEST(t_link_corrected, 906) { linkUpset(env, 1); }

TB_TEST(t_dir_uncorrectable, 403) { entryUpset(env, 2); }

TB_TEST(t_dir_corrected, 907) { entryUpset(env, 1); }

TB_TEST(t_delete_slot_uncorrectable, 404) { deleteUpset(env, 2); }

TB_TEST(t_delete_slot_corrected, 908) { deleteUpset(env, 1); }

void cleanupUpset(Env& env, unsigned bits) {
  startBanks(env);
  upset::setUpsetBits(env, bits);
  place::KeyPool keys(env);
  place::BankBackdoor backdoor;
  if (!backdoor.attach(env)) env.abort("no bank macro memory is visible to the testbench");

  // Block both buckets of the fourth copy
  fa::Rule rule = fourCopies(20, 21);
  rule.frame_len_low = 64;
  fa::Rule neighbour = place::ipv4Rule(21, 22, 0xc0a81240, 32);
  blockLastCopy(env);
  keys.set(keysOf(env, {rule, neighbour}, 12));
  keys.start(KeyMode::kFull);
  place::insert(env, neighbour);

  // Without an upset the partition is cleared and the TCAM takes the rule
  fa::InsertTrace plain = trial(env.reference.current(), rule);
  env.progress("without an upset: %s", traceText(plain).c_str());
  if (plain.status != fa::kDone || plain.where != fa::InsertWhere::kTcam) {
    env.abort("scenario: rule %u should fail its partition and go to the TCAM", rule.number);
  }

  // The second copy takes slot 0 of its A bucket
  unsigned address = fa::slot_address(0, fa::hash_h0((kFourDst & 0xffff) | 1), 0);
  fa::Model upset = env.reference.current();
  upset.arm_insert_upset(1, 31);
  fa::Completion planned = upset.execute(fa::cmd_insert(rule));
  bool failing = planned.status == fa::kEcc && planned.data[0] == (fa::kErrSlot << 16 | address);
  if (bits == 1 ? planned.status != plain.status : !failing) {
    env.abort("scenario: an upset of %u bits of slot 0x%04x, model gives %s", bits, address,
              fa::to_string(planned).c_str());
  }

  const unsigned bit = 31;
  BankBits target = place::locateSlotUpset(env, backdoor, address, bit, bits);

  // Insert, and upset the pending second copy as soon as it lands
  env.reference.current().arm_insert_upset(1, bit);
  env.host.push(fa::cmd_insert(rule));
  fa::InsertTrace trace = env.reference.current().last_insert();
  upsetWhenWritten(env, backdoor, target, address);
  env.host.drain();
  const fa::Completion& completion = env.host.history().back();
  env.progress("insert: %s (model: %s)", fa::to_string(completion).c_str(), traceText(trace).c_str());

  // A corrected copy is cleared as if clean, and the TCAM takes the rule
  if (bits == 1) {
    env.check(completion.status == plain.status, "insert over a corrected copy: %s, expected %s",
              fa::status_name(completion.status), fa::status_name(plain.status));
    env.tick(300);
    keys.stop();
    place::checkTables(env, "after the insert", {rule.number, neighbour.number});
    for (unsigned copy = 0; copy < 3; ++copy) {
      place::readBucket(env, 0, fa::hash_h0((kFourDst & 0xffff) | copy));
      place::readBucket(env, 1, fa::hash_h1((kFourDst & 0xffff) | copy));
    }
    place::readRanges(env);
    readLinks(env, rule.number);
    return;
  }
  env.check(completion.status == fa::kEcc && completion.data[0] == (fa::kErrSlot << 16 | address),
            "insert: expected ECC kind SLOT at 0x%04x", address);
  env.tick(300);
  keys.stop();

  // No copy, no TCAM entry, a free entry and the checker released
  place::checkTables(env, "after the failed insert", {rule.number, neighbour.number});
  for (unsigned copy = 0; copy < 3; ++copy) {
    place::readBucket(env, 0, fa::hash_h0((kFourDst & 0xffff) | copy));
    place::readBucket(env, 1, fa::hash_h1((kFourDst & 0xffff) | copy));
  }
  place::readRanges(env);

  // The rule goes to the TCAM when inserted again
  keys.start(KeyMode::kFull);
  trace = place::insert(env, rule);
  env.progress("rule %u again: %s", rule.number, traceText(trace).c_str());
  env.tick(200);
  keys.stop();
  place::checkTables(env, "after the second insert", {rule.number});
  readLinks(env, rule.number);
}

TB_TEST(t_cleanup_uncorrectable, 405) { cleanupUpset(env, 2); }

TB_TEST(t_cleanup_corrected, 909) { cleanupUpset(env, 1); }

TB_TEST(t_cleanup_mismatch, 410) {
  startBanks(env);
  place::KeyPool keys(env);
  place::BankBackdoor backdoor;
  if (!backdoor.attach(env)) env.abort("no bank macro memory is visible to the testbench");
  fa::Rule rule = fourCopies(20, 21);
  rule.frame_len_low = 64;
  fa::Rule neighbour = place::ipv4Rule(21, 22, 0xc0a81240, 32);
  blockLastCopy(env);
  keys.set(keysOf(env, {rule, neighbour}, 12));
  keys.start(KeyMode::kFull);
  place::insert(env, neighbour);

  // Upset rule number bit 2 of the pending second copy together with the check bits of its
  // column. The stored word is then a clean copy of rule 16, which the decoder cannot see and
  // the walk meets as a mismatch. A state bit is left alone because the occupancy registers
  // follow writes and would not see the upset.
  std::vector<unsigned> cells = fa::slot_codeword_bits(upset::kRuleLow + 2);
  unsigned first = fa::slot_address(0, fa::hash_h0(kFourDst & 0xffff), 0);
  unsigned second = fa::slot_address(0, fa::hash_h0((kFourDst & 0xffff) | 1), 0);
  fa::Model upset = env.reference.current();
  upset.arm_insert_upset(1, cells);
  fa::Completion planned = upset.execute(fa::cmd_insert(rule));
  if (planned.status != fa::kEcc || planned.data[0] != (fa::kErrMismatch << 16 | second) ||
      fa::Slot::unpack(upset.slot_at(first)).state != fa::kPending || upset.slot_status_at(second) != fa::kEccClean ||
      fa::Slot::unpack(upset.slot_at(second)).rule != 16) {
    env.abort("scenario: the walk should stop at a clean copy of rule 16 at slot 0x%04x, model gives %s", second,
              fa::to_string(planned).c_str());
  }

  // Find the data bit first, because its write starts the upset
  BankBits target;
  for (unsigned cell : cells) target.push_back(locateBit(env, backdoor, second, cell));
  env.progress("upset of %zu cells: slot bit %u and its check bits", cells.size(), cells.front());

  env.reference.current().arm_insert_upset(1, cells);
  env.host.push(fa::cmd_insert(rule));
  upsetWhenWritten(env, backdoor, target, second);
  upset::expectInsertError(env, fa::kErrMismatch, second);
  env.tick(300);
  keys.stop();

  // The third copy is cleared, the first two stay pending behind the stop, the entry is free
  place::checkTables(env, "after the failed insert", {rule.number, neighbour.number});
  for (unsigned copy = 0; copy < 3; ++copy) {
    place::readBucket(env, 0, fa::hash_h0((kFourDst & 0xffff) | copy));
    place::readBucket(env, 1, fa::hash_h1((kFourDst & 0xffff) | copy));
  }
  place::readRanges(env);

  // Clear the two slots left behind, then the rule goes to the TCAM
  for (unsigned address : {first, second}) {
    for (unsigned word = 0; word < 3; ++word) {
      env.host.push(fa::cmd_raw_slot_write(address, word, fa::Word128{}));
    }
  }
  env.host.drain();
  keys.start(KeyMode::kFull);
  fa::InsertTrace trace = place::insert(env, rule);
  env.progress("rule %u again: %s", rule.number, traceText(trace).c_str());
  env.tick(200);
  keys.stop();
  place::checkTables(env, "after the second insert", {rule.number});
}

void moveLinkUpset(Env& env, unsigned bits) {
  startBanks(env);
  place::KeyPool keys(env);

  // The mover sits in a0 with room in its alternate bucket, every other resident of a0 and b0
  // has a full alternate bucket, so a new copy for a0 and b0 moves the mover
  constexpr unsigned kAnchor = 200;
  constexpr unsigned kA0 = 10;
  constexpr unsigned kB0 = 20;
  constexpr unsigned kMoverAlt = 41;
  place::Layout layout(env, 0, fa::kIpv4, kAnchor, kAnchor);
  fa::Rule mover = layout.put(kA0, kMoverAlt, 0, 40);
  for (unsigned i = 0; i < 3; ++i) layout.put(kA0, kAnchor, 0);
  for (unsigned i = 0; i < 4; ++i) layout.put(kAnchor, kB0, 1);
  fa::Rule incoming = layout.rule(50, kA0, kB0, 33);
  fa::InsertTrace expected = trial(layout.model(), incoming);
  if (expected.status != fa::kDone || expected.moves.size() != 1 ||
      expected.moves[0].rule != mover.number) {
    env.abort("scenario: rule %u should move rule %u (%s)", incoming.number, mover.number,
              traceText(expected).c_str());
  }
  unsigned from = expected.moves[0].from;
  unsigned to = expected.moves[0].to;
  keys.set(keysOf(env, layout.rules(), 4));
  std::vector<fa::Key> more = keysOf(env, {incoming}, 8);
  keys.add(more);
  keys.start(KeyMode::kGaps);
  layout.replay(env, "bad link move");
  readLinks(env, mover.number);

  // Upset the mover's link word, then insert with keys on the mover in every cycle
  plantLinkUpset(env, from, bits);
  keys.set(keysOf(env, {mover, incoming}, 16));
  keys.start(KeyMode::kFull);
  fa::InsertTrace trace = place::insert(env, incoming);
  env.progress("rule %u: %s, rule %u moved from 0x%04x to 0x%04x", incoming.number,
               traceText(trace).c_str(), mover.number, from, to);
  env.tick(200);

  // A corrected link moves with the copy, re-encoded, so the list stays whole
  if (bits == 1) {
    readLinks(env, mover.number);
    env.check(place::modify(env, mover.number, 34) == fa::kDone, "modify action of the mover");
    env.check(place::remove(env, mover.number) == fa::kDone, "delete of the mover");
    env.tick(200);
    keys.stop();
    place::checkTables(env, "after the delete", {mover.number, incoming.number});
    return;
  }

  // The list still names the old slot, which now holds another copy or nothing
  expectError(env, fa::cmd_delete(mover.number), fa::kErrMismatch, from, "delete of the mover");
  expectError(env, fa::cmd_modify_action(mover.number, 34), fa::kErrMismatch, from,
              "modify action of the mover");
  env.tick(200);
  keys.stop();
  place::checkTables(env, "after the move", {mover.number, incoming.number});
  fa::Completion read = env.host.run(fa::cmd_raw_dir_read(mover.number));
  env.check((fa::DirEntry::unpack(read.data[0]).head & 0x1fff) == from, "directory head 0x%04x, expected the old slot 0x%04x",
            fa::DirEntry::unpack(read.data[0]).head & 0x1fff, from);

  // Point the head at the new slot and give it a clean link, then the delete goes through
  fa::DirEntry entry = fa::DirEntry::unpack(env.reference.current().directory(mover.number));
  entry.head = to;
  runDone(env, fa::cmd_raw_dir_write(mover.number, entry.pack()));
  runDone(env, fa::cmd_raw_link_write(to, false, 0));
  readLinks(env, mover.number);
  keys.start(KeyMode::kFull);
  env.check(place::remove(env, mover.number) == fa::kDone, "delete after the repair");
  env.tick(200);
  keys.stop();
  place::checkTables(env, "after the delete", {mover.number, incoming.number});
}

TB_TEST(t_move_bad_link, 406) { moveLinkUpset(env, 2); }

TB_TEST(t_move_link_corrected, 910) { moveLinkUpset(env, 1); }

void moveEntryUpset(Env& env, unsigned bits) {
  startBanks(env);
  place::KeyPool keys(env);

  // Same layout as t_move_bad_link: a new copy for a0 and b0 can only move the mover out of a0
  constexpr unsigned kAnchor = 200;
  constexpr unsigned kA0 = 10;
  constexpr unsigned kB0 = 20;
  constexpr unsigned kMoverAlt = 41;
  place::Layout layout(env, 0, fa::kIpv4, kAnchor, kAnchor);
  fa::Rule mover = layout.put(kA0, kMoverAlt, 0, 40);
  for (unsigned i = 0; i < 3; ++i) layout.put(kA0, kAnchor, 0);
  for (unsigned i = 0; i < 4; ++i) layout.put(kAnchor, kB0, 1);
  fa::Rule incoming = layout.rule(50, kA0, kB0, 33);
  fa::InsertTrace expected = trial(layout.model(), incoming);
  if (expected.status != fa::kDone || expected.moves.size() != 1 ||
      expected.moves[0].rule != mover.number) {
    env.abort("scenario: rule %u should move rule %u (%s)", incoming.number, mover.number,
              traceText(expected).c_str());
  }
  unsigned from = expected.moves[0].from;
  unsigned to = expected.moves[0].to;
  keys.set(keysOf(env, layout.rules(), 4));
  keys.add(keysOf(env, {incoming}, 8));
  keys.start(KeyMode::kGaps);
  layout.replay(env, "bad entry move");
  readLinks(env, mover.number);

  // Rewrite the mover's entry with its own fields and check bits flipped
  uint64_t entry = env.reference.current().directory_entry(mover.number);
  plantEntryUpset(env, mover.number, entry, bits);
  fa::Completion read = env.host.run(fa::cmd_raw_dir_read(mover.number));
  bool flagged = bits == 1 ? read.corrected && !read.uncorrectable : read.uncorrectable;
  env.check(flagged && (fa::DirEntry::unpack(read.data[0]).head & 0x1fff) == from,
            "entry of rule %u: flags corrected %u uncorrectable %u and head 0x%04x, expected %u flipped bits at 0x%04x",
            mover.number, read.corrected, read.uncorrectable, fa::DirEntry::unpack(read.data[0]).head & 0x1fff, bits, from);

  // Insert with keys on the mover in every cycle, so both copies are looked up during the move
  keys.set(keysOf(env, {mover, incoming}, 16));
  keys.start(KeyMode::kFull);
  fa::InsertTrace trace = place::insert(env, incoming);
  env.progress("rule %u: %s, rule %u moved from 0x%04x to 0x%04x", incoming.number,
               traceText(trace).c_str(), mover.number, from, to);
  env.check(trace.status == fa::kDone && trace.moves.size() == 1 && trace.moves[0].to == to,
            "insert of rule %u should move rule %u to 0x%04x", incoming.number, mover.number, to);
  env.tick(200);

  // A corrected entry is rewritten whole by the move, so both commands go through
  if (bits == 1) {
    readLinks(env, mover.number);
    env.check(place::modify(env, mover.number, 35) == fa::kDone, "modify action of the mover");
    env.check(place::remove(env, mover.number) == fa::kDone, "delete of the mover");
    env.check(place::remove(env, incoming.number) == fa::kDone, "delete of rule %u", incoming.number);
    env.tick(200);
    keys.stop();
    place::checkTables(env, "after the deletes", {mover.number, incoming.number});
    return;
  }

  // The copy and its link moved, the failing entry still names the old slot
  place::readBucket(env, from >> 10, (from >> 2) & 0xff);
  place::readBucket(env, to >> 10, (to >> 2) & 0xff);
  env.host.run(fa::cmd_raw_link_read(to, false));
  env.host.run(fa::cmd_raw_link_read(from, false));
  read = env.host.run(fa::cmd_raw_dir_read(mover.number));
  env.check(read.uncorrectable && (fa::DirEntry::unpack(read.data[0]).head & 0x1fff) == from,
            "entry of rule %u after the move: uncorrectable flag %u and head 0x%04x, expected 1 and 0x%04x",
            mover.number, read.uncorrectable, fa::DirEntry::unpack(read.data[0]).head & 0x1fff, from);

  // The entry itself fails, so both commands stop at their start
  expectError(env, fa::cmd_delete(mover.number), fa::kErrDirectory, mover.number, "delete of the mover");
  expectError(env, fa::cmd_modify_action(mover.number, 34), fa::kErrDirectory, mover.number,
              "modify action of the mover");
  env.tick(200);
  keys.stop();
  place::checkTables(env, "after the move", {mover.number, incoming.number});

  // Point the head at the new slot, encoded, then modify and delete go through
  fa::DirEntry repaired = fa::DirEntry::unpack(entry);
  repaired.head = to;
  runDone(env, fa::cmd_raw_dir_write(mover.number, repaired.pack()));
  readLinks(env, mover.number);
  keys.start(KeyMode::kFull);
  env.check(place::modify(env, mover.number, 35) == fa::kDone, "modify action after the repair");
  env.check(place::remove(env, mover.number) == fa::kDone, "delete after the repair");
  env.check(place::remove(env, incoming.number) == fa::kDone, "delete of rule %u", incoming.number);
  env.tick(200);
  keys.stop();
  place::checkTables(env, "after the deletes", {mover.number, incoming.number});
}

TB_TEST(t_move_bad_entry, 511) { moveEntryUpset(env, 2); }

TB_TEST(t_move_entry_corrected, 911) { moveEntryUpset(env, 1); }

TB_TEST(t_checker_tie, 407) {
  startBanks(env);
  place::KeyPool keys(env);

  // Fill every checker with count 1, checker 9 with the rule's destination range
  for (unsigned checker = 0; checker < fa::kNumRanges; ++checker) {
    fa::RangeCfg config{fa::kRangeFrameLen, uint16_t(100 + checker), 9000, 1};
    if (checker == 9) config = {fa::kRangeDport, 1024, 65535, 1};
    env.host.push(fa::cmd_raw_range_write(checker, config));
  }
  env.host.drain();

  // Six source and six destination prefixes tie over the limit of 8
  fa::Rule rule = place::ipv4Rule(20, 21, 0xc0a81260, 32);
  rule.sport_low = 1024;
  rule.dport_low = 1024;
  fa::Rule wide = place::ipv4Rule(21, 22, 0xc0a81200, 24);
  std::vector<fa::Key> pool = keysOf(env, {rule, wide}, 24);
  for (unsigned i = 0; i < 24; ++i) {
    fa::Key key = keyForRule(env.rng(), rule);
    key.sport = uint16_t(env.rng().below(1024));
    pool.push_back(key);
    key = keyForRule(env.rng(), rule);
    key.dport = uint16_t(env.rng().below(1024));
    pool.push_back(key);
  }
  keys.set(pool);
  keys.start(KeyMode::kFull);
  place::insert(env, wide);
  fa::InsertTrace trace = place::insert(env, rule);
  env.progress("rule %u: %s", rule.number, traceText(trace).c_str());
  const fa::Model& model = env.reference.current();
  fa::DirEntry entry = fa::DirEntry::unpack(model.directory(rule.number));
  env.check(trace.status == fa::kDone && entry.sport_range == 0 && entry.dport_range == (0x10 | 9) &&
                model.range(9).ref_count == 2,
            "model: the destination range should share checker 9 and the source stay in prefixes");
  env.tick(400);
  keys.stop();
  place::readRanges(env);
  place::checkTables(env, "after the insert", {rule.number, wide.number});

  // The delete releases the shared checker
  keys.start(KeyMode::kFull);
  env.check(place::remove(env, rule.number) == fa::kDone, "delete of rule %u", rule.number);
  env.tick(200);
  keys.stop();
  place::readRanges(env);
  place::checkTables(env, "after the delete", {rule.number, wide.number});
}

TB_TEST(t_link_read, 408) {
  startBanks(env);
  place::KeyPool keys(env);

  // A two-copy rule whose older copy will move, beside single-copy rules
  constexpr unsigned kAnchor = 200;
  place::Layout layout(env, 0, fa::kIpv4, kAnchor, kAnchor);
  unsigned gathered = place::gatheredFor(30, 60);
  fa::Rule pair = place::ipv4Rule(15, 40, 0x0a0c0000u | (gathered & ~1u), 31);
  layout.insert(pair);
  std::vector<fa::CopyAddr> copies = layout.model().copies_of(pair.number);
  if (copies.size() != 2 || copies[0].tcam) env.abort("scenario: rule 15 should have two bank copies");

  // Fill the older copy's bucket with residents that cannot move, and its other candidate
  unsigned bank = (copies[0].addr >> 10) & 1;
  unsigned bucket = (copies[0].addr >> 2) & 0xff;
  unsigned other = 77;
  while (layout.load(bank, bucket) < fa::kSlotsPerBucket) {
    if (bank == 0) {
      layout.put(bucket, kAnchor, 0);
    } else {
      layout.put(kAnchor, bucket, 1);
    }
  }
  while (layout.load(bank ^ 1, other) < fa::kSlotsPerBucket) {
    if (bank == 0) {
      layout.put(kAnchor, other, 1);
    } else {
      layout.put(other, kAnchor, 0);
    }
  }
  fa::Rule incoming = bank == 0 ? layout.rule(50, bucket, other, 33) : layout.rule(50, other, bucket, 33);
  fa::InsertTrace expected = trial(layout.model(), incoming);
  if (expected.status != fa::kDone || expected.moves.empty() || expected.moves[0].rule != pair.number) {
    env.abort("scenario: rule 50 should move a copy of rule 15 (%s)", traceText(expected).c_str());
  }
  keys.set(keysOf(env, layout.rules(), 4));
  keys.add(keysOf(env, {incoming}, 8));
  keys.start(KeyMode::kGaps);
  layout.replay(env, "link reads");

  // A rule in the TCAM and an IPv6 rule
  fa::Rule spilled = place::ipv4Rule(16, 41, 0x0a0d0000, 21);
  fa::Rule six = place::ipv6Rule(17, 42, word128(0x20010db800000000ull, 0x3456), 128);
  place::insert(env, spilled);
  place::insert(env, six);
  std::vector<unsigned> numbers = {pair.number, spilled.number, six.number};
  for (const fa::Rule& rule : layout.rules()) numbers.push_back(rule.number);
  env.progress("links after the inserts");
  for (unsigned number : numbers) readLinks(env, number);

  // The move carries the older copy's link and points its neighbour at the new slot
  keys.set(keysOf(env, {pair, incoming}, 16));
  keys.start(KeyMode::kFull);
  fa::InsertTrace trace = place::insert(env, incoming);
  env.progress("rule %u: %s", incoming.number, traceText(trace).c_str());
  keys.stop();
  env.progress("links after the move");
  readLinks(env, pair.number);
  readLinks(env, incoming.number);
  for (const fa::Move& move : trace.moves) {
    runDone(env, fa::cmd_raw_link_read(move.to, false));
  }

  // Deletes leave the other lists as they were
  keys.start(KeyMode::kGaps);
  env.check(place::remove(env, layout.rules().front().number) == fa::kDone, "delete of rule %u",
            layout.rules().front().number);
  env.check(place::remove(env, spilled.number) == fa::kDone, "delete of rule %u", spilled.number);
  keys.stop();
  env.progress("links after the deletes");
  for (unsigned number : numbers) readLinks(env, number);
  env.check(place::remove(env, pair.number) == fa::kDone, "delete of the moved rule %u", pair.number);
  place::checkTables(env, "after the deletes", numbers);
}

namespace {

// Pop the head completion and compare it with the model's
void popOne(Env& env) {
  fa::Completion seen;
  uint32_t head = env.apb.read(reg::kCplHead);
  env.check(head >> 31, "CPL_HEAD not valid while completions wait (0x%08x)", head);
  seen.opcode = head & 0xff;
  seen.tag = (head >> 8) & 0xff;
  seen.status = (head >> 16) & 0xf;
  seen.sat_packets = (head >> 20) & 1;
  seen.sat_bytes = (head >> 21) & 1;
  seen.uncorrectable = (head >> 22) & 1;
  for (unsigned i = 0; i < 4; ++i) seen.data[i] = env.apb.read(uint16_t(reg::kCplData + 4 * i));
  env.apb.write(reg::kCplPop, 1);
  fa::Completion expected;
  if (!env.reference.onCompletion(seen, &expected)) {
    env.fail("completion: expected %s, seen %s", fa::to_string(expected).c_str(),
             fa::to_string(seen).c_str());
  }
}

// A command that writes or reads the tables, never a counter
fa::Command streamCommand(Env& env, std::vector<fa::Rule>& installed, unsigned serial) {
  Rng& rng = env.rng();
  switch (rng.below(8)) {
    case 0:
    case 1: {
      fa::Rule rule = place::ipv4Rule(100 + serial % 3000, 1 + rng.below(63),
                                      0x0a100000u | rng.below(1u << 16), 24 + rng.below(9));
      installed.push_back(rule);
      return fa::cmd_insert(rule);
    }
    case 2:
      if (!installed.empty()) {
        unsigned index = rng.below(uint32_t(installed.size()));
        unsigned number = installed[index].number;
        installed.erase(installed.begin() + index);
        return fa::cmd_delete(number);
      }
      return fa::cmd_nop();
    case 3:
      if (!installed.empty()) {
        return fa::cmd_modify_action(installed[rng.below(uint32_t(installed.size()))].number,
                                     1 + rng.below(63));
      }
      return fa::cmd_nop();
    case 4:
      return fa::cmd_raw_slot_read(rng.below(2048), rng.below(3));
    case 5:
      return fa::cmd_raw_dir_read(100 + rng.below(200));
    case 6:
      return fa::cmd_read_action(1 + rng.below(63));
    default:
      return fa::cmd_nop();
  }
}

}  // namespace

TB_TEST(t_cpl_backpressure, 409) {
  startBanks(env);
  place::KeyPool keys(env);
  std::vector<fa::Rule> installed;
  std::vector<fa::Key> pool;
  for (unsigned i = 0; i < 64; ++i) pool.push_back(randomKey(env.rng(), fa::kIpv4));
  for (unsigned i = 0; i < 64; ++i) {
    fa::Key key = randomKey(env.rng(), fa::kIpv4);
    key.dst = ipv4(0x0a100000u | env.rng().below(1u << 16));
    pool.push_back(key);
  }
  keys.set(pool);
  keys.start(KeyMode::kGaps);
  uint32_t countBefore = env.apb.read(reg::kCmdCount);
  uint64_t pushedBefore = env.reference.pushed();
  unsigned serial = 0;

  // Push without popping until both queues are full
  uint64_t start = env.cycle();
  for (;;) {
    uint32_t status = env.host.readStatus();
    if (reg::cplqCount(status) == kQueueDepth && reg::cmdqCount(status) == kQueueDepth) break;
    if (env.cycle() - start > 200000) env.abort("the queues did not fill (STATUS 0x%08x)", status);
    if (reg::cmdqCount(status) < kQueueDepth) env.host.push(streamCommand(env, installed, serial++));
  }
  env.progress("both queues full after %u pushes, %llu cycles", serial,
               (unsigned long long)(env.cycle() - start));

  // The engine waits: nothing more completes while no completion is popped
  uint32_t count = env.apb.read(reg::kCmdCount);
  env.tick(2000);
  uint32_t status = env.host.readStatus();
  env.check(reg::cplqCount(status) == kQueueDepth && reg::cmdqCount(status) == kQueueDepth,
            "STATUS 0x%08x after waiting with both queues full", status);
  env.check(!(status & reg::kStatusEngineBusy), "ENGINE_BUSY set while the completion queue is full");
  env.check(env.apb.read(reg::kCmdCount) == count, "CMD_COUNT moved while the completion queue was full");
  env.check(count - countBefore == kQueueDepth, "%u completions posted before the engine waited",
            count - countBefore);

  // A push on the full queue is refused and counted
  uint32_t overflows = env.apb.read(reg::kOvfCount);
  env.host.push(fa::cmd_nop(), true);
  env.check(env.apb.read(reg::kOvfCount) == overflows + 1, "OVF_COUNT after a refused push");
  env.apb.write(reg::kIrqStatus, reg::kIrqCmdOverflow);

  // Pop slowly while commands keep coming
  const unsigned total = 240;
  while (serial < total || env.reference.popped() < env.reference.pushed()) {
    env.tick(40 + env.rng().below(80));
    status = env.host.readStatus();
    if (reg::cplqCount(status) > 0) popOne(env);
    for (unsigned i = 0; i < 2 && serial < total; ++i) {
      status = env.host.readStatus();
      if (reg::cmdqCount(status) >= kQueueDepth) break;
      env.host.push(streamCommand(env, installed, serial++));
    }
    if (env.cycle() - start > 2000000) env.abort("commands still outstanding after 2,000,000 cycles");
  }
  env.progress("%u commands completed in order", serial);
  env.check(env.apb.read(reg::kCmdCount) - countBefore == env.reference.pushed() - pushedBefore,
            "CMD_COUNT grew by %u for %llu commands", env.apb.read(reg::kCmdCount) - countBefore,
            (unsigned long long)(env.reference.pushed() - pushedBefore));
  keys.stop();
  env.host.checkOccupancy("after the stream");
}

namespace {

// Action index stored in each half of a slot copy
std::vector<unsigned> pairActions(const fa::Model& model, unsigned address) {
  return {fa::Slot::unpack(model.slot_at(address)).action,
          fa::Slot::unpack(model.slot_at(address + 1)).action};
}

// Check on the model that only the pair at skipped kept its old action
bool modifiedExcept(const fa::Model& model, const std::vector<fa::CopyAddr>& copies, unsigned skipped,
                    unsigned oldAction, unsigned newAction) {
  for (const fa::CopyAddr& copy : copies) {
    unsigned expected = copy.addr == skipped ? oldAction : newAction;
    for (unsigned action : pairActions(model, copy.addr)) {
      if (action != expected) return false;
    }
  }
  return true;
}

}  // namespace

void makeValidUpset(Env& env, unsigned bits) {
  startBanks(env);
  upset::setUpsetBits(env, bits);
  place::KeyPool keys(env);
  place::BankBackdoor backdoor;
  if (!backdoor.attach(env)) env.abort("no bank macro memory is visible to the testbench");

  // Rule 20 under rule 10 in the TCAM, with its counter pair preset
  upset::Covered covered = upset::coveredRules();
  const fa::Rule& rule = covered.rule;
  runDone(env, fa::cmd_raw_cnt_write(rule.number, 5, 500, false, false));
  upset::installCover(env, keys, covered, true);

  // Plan the insert with and without an upset of the oldest copy, the last to turn valid
  fa::InsertTrace plain = upset::planFourCopies(env, rule);
  env.progress("without an upset: %s", traceText(plain).c_str());
  unsigned head = plain.copy_addresses.back().addr;
  unsigned tail = plain.copy_addresses.front().addr;
  const unsigned bit = 31;
  fa::Model upset = env.reference.current();
  upset.arm_insert_upset(0, bit, true);
  fa::Completion planned = upset.execute(fa::cmd_insert(rule));
  bool failing = planned.status == fa::kEcc && planned.data[0] == (fa::kErrSlot << 16 | tail);
  if (bits == 1 ? planned.status != fa::kDone : !failing) {
    env.abort("scenario: an upset of %u bits at slot 0x%04x, model gives %s", bits, tail,
              fa::to_string(planned).c_str());
  }
  env.progress("head copy at 0x%04x, oldest copy at 0x%04x", head, tail);

  // Locate the high state bit of the head and of the oldest copy, and the bit to upset
  place::BankBackdoor::Location headValid = locateBit(env, backdoor, head, 297);
  place::BankBackdoor::Location tailValid = locateBit(env, backdoor, tail, 297);
  BankBits targets = place::locateSlotUpset(env, backdoor, tail, bit, bits);

  // Insert, and upset the oldest copy as soon as the head turns valid
  env.reference.current().arm_insert_upset(0, bit, true);
  env.host.push(fa::cmd_insert(rule));
  bool flipped = false;
  for (unsigned waited = 0; waited < 200000 && !flipped; ++waited) {
    env.tick();
    if (!backdoor.read(headValid)) continue;
    env.check(!backdoor.read(tailValid), "slot 0x%04x turned valid before the head 0x%04x", tail, head);
    env.check(backdoor.read(targets[0]), "slot 0x%04x bit %u is not set in its pending copy", tail, bit);
    for (const place::BankBackdoor::Location& target : targets) backdoor.flip(target);
    flipped = true;
    env.progress("head valid after %u cycles, slot 0x%04x upset", waited, tail);
  }
  env.check(flipped, "the head copy at 0x%04x never turned valid", head);

  // A corrected copy turns valid as if clean
  if (bits == 1) {
    env.host.drain();
    const fa::Completion& completion = env.host.history().back();
    env.check(completion.status == fa::kDone, "insert over a corrected copy: %s", fa::to_string(completion).c_str());
    env.tick(300);
    keys.stop();
    place::checkTables(env, "after the insert", {rule.number, covered.cover.number, covered.neighbour.number});
    upset::readBuckets(env, plain.copy_addresses);
    readLinks(env, rule.number);
    return;
  }
  upset::expectInsertError(env, fa::kErrSlot, tail);
  env.tick(300);
  keys.stop();

  // Every copy cleared, the entry free, the checker released and the counter pair cleared
  place::checkTables(env, "after the failed insert", {rule.number, covered.cover.number, covered.neighbour.number});
  upset::readBuckets(env, plain.copy_addresses);
  place::readRanges(env);
  env.host.run(fa::cmd_read_counter(rule.number, false));

  // Without the cover the keys of rule 20 miss, until the rule is inserted again
  keys.start(KeyMode::kFull);
  env.check(place::remove(env, covered.cover.number) == fa::kDone, "delete of rule %u", covered.cover.number);
  env.tick(400);
  fa::InsertTrace again = place::insert(env, rule);
  env.progress("rule %u again: %s", rule.number, traceText(again).c_str());
  env.check(again.status == fa::kDone, "second insert of rule %u", rule.number);
  env.tick(400);
  keys.stop();
  place::checkTables(env, "after the second insert", {rule.number, covered.cover.number});
  readLinks(env, rule.number);
}

TB_TEST(t_make_valid_uncorrectable, 501) { makeValidUpset(env, 2); }

TB_TEST(t_make_valid_corrected, 912) { makeValidUpset(env, 1); }

void modifyPairUpset(Env& env, unsigned bits) {
  startBanks(env);
  place::KeyPool keys(env);

  // An IPv6 rule of four slot pairs, from two wildcard source bits, and a neighbour
  fa::Rule pair = place::ipv6Rule(22, 23, word128(0x20010db800000000ull, 0x5670), 126);
  fa::Rule neighbour = place::ipv6Rule(23, 24, word128(0x20010db800000000ull, 0x5680), 128);
  keys.set(keysOf(env, {pair, neighbour}, 16));
  keys.start(KeyMode::kFull);
  fa::InsertTrace trace = place::insert(env, pair);
  env.progress("rule %u: %s", pair.number, traceText(trace).c_str());
  place::insert(env, neighbour);
  if (trace.copy_addresses.size() != 4 || trace.where != fa::InsertWhere::kPartition) {
    env.abort("scenario: rule %u should take four slot pairs", pair.number);
  }
  std::vector<fa::CopyAddr> copies = env.reference.current().copies_of(pair.number);

  // Odd half of the second pair upset
  unsigned odd = trace.copy_addresses[1].addr + 1;
  plantSlotUpset(env, odd, 1, bits);
  env.progress("%u bits flipped on the odd half 0x%04x", bits, odd);
  env.tick(300);

  // Corrected halves are modified and deleted as if clean
  if (bits == 1) {
    env.check(place::modify(env, pair.number, 30) == fa::kDone, "modify action over a corrected odd half");
    unsigned even = trace.copy_addresses[3].addr;
    plantSlotUpset(env, even, 0, bits);
    env.tick(300);
    env.check(place::modify(env, pair.number, 31) == fa::kDone, "modify action over a corrected even half");
    env.check(modifiedExcept(env.reference.current(), copies, ~0u, 30, 31), "the model missed a pair");
    env.check(place::remove(env, pair.number) == fa::kDone, "delete over a corrected half");
    env.tick(300);
    keys.stop();
    place::checkTables(env, "after the delete", {pair.number, neighbour.number});
    upset::readBuckets(env, copies);
    return;
  }
  expectError(env, fa::cmd_modify_action(pair.number, 30), fa::kErrSlot, odd, "modify action, odd half");
  env.check(modifiedExcept(env.reference.current(), copies, odd - 1, pair.action, 30),
            "the model wrote a half of the failing pair or missed another pair");
  env.tick(300);
  place::checkTables(env, "after the first modify", {pair.number, neighbour.number});

  // Repair it, then the even half of the fourth pair failing
  rewriteSlotWord(env, odd, 1);
  unsigned even = trace.copy_addresses[3].addr;
  plantSlotUpset(env, even, 0, bits);
  env.progress("odd half repaired, %u bits flipped on the even half 0x%04x", bits, even);
  env.tick(300);
  expectError(env, fa::cmd_modify_action(pair.number, 31), fa::kErrSlot, even, "modify action, even half");
  env.check(modifiedExcept(env.reference.current(), copies, even, 30, 31),
            "the model wrote a half of the failing pair or missed another pair");
  env.tick(300);
  place::checkTables(env, "after the second modify", {pair.number, neighbour.number});

  // Delete reports the failing half and still removes the rule
  expectError(env, fa::cmd_delete(pair.number), fa::kErrSlot, even, "delete");
  env.tick(300);
  keys.stop();
  place::checkTables(env, "after the delete", {pair.number, neighbour.number});
  upset::readBuckets(env, copies);
}

TB_TEST(t_modify_pair_uncorrectable, 502) { modifyPairUpset(env, 2); }

TB_TEST(t_modify_pair_corrected, 913) { modifyPairUpset(env, 1); }

void insertEntryUpset(Env& env, unsigned bits) {
  startBanks(env);
  upset::setUpsetBits(env, bits);
  place::KeyPool keys(env);
  place::DirBackdoor backdoor;
  if (!backdoor.attach(env)) env.abort("no directory macro memory is visible to the testbench");
  env.progress("%zu directory macro memories visible", backdoor.memories());

  fa::Rule rule = fourCopies(20, 21);
  rule.frame_len_low = 64;
  fa::Rule neighbour = place::ipv4Rule(21, 22, 0xc0a81240, 32);
  keys.set(keysOf(env, {rule, neighbour}, 12));
  keys.start(KeyMode::kFull);
  place::insert(env, neighbour);

  // Plan the insert with and without an upset of the entry once it names the first copy
  fa::InsertTrace plain = trial(env.reference.current(), rule);
  env.progress("without an upset: %s", traceText(plain).c_str());
  if (plain.status != fa::kDone || plain.copy_addresses.size() != 4 || plain.total_moves ||
      plain.checkers.size() != 1 || plain.where != fa::InsertWhere::kPartition) {
    env.abort("scenario: rule %u should take four bank copies and one checker without moves", rule.number);
  }
  const unsigned bit = fa::kDirEntryW;
  fa::Model upset = env.reference.current();
  upset.arm_directory_upset(1, bit);
  fa::Completion planned = upset.execute(fa::cmd_insert(rule));
  bool failing = planned.status == fa::kEcc && planned.data[0] == (fa::kErrDirectory << 16 | rule.number);
  if (bits == 1 ? planned.status != fa::kDone : !failing) {
    env.abort("scenario: an upset of %u bits of the entry, model gives %s", bits, fa::to_string(planned).c_str());
  }

  // Watch the low bit of the entry's copy count, which the first copy sets. The upset lands on
  // the check bits.
  place::DirBackdoor::Location counted = locateEntryBit(env, backdoor, rule.number, fa::kDirCopiesLsb);
  std::vector<place::DirBackdoor::Location> targets = upset::locateEntryUpset(env, backdoor, rule.number, bit, bits);

  // Insert, and upset the entry as soon as it counts the first copy
  env.reference.current().arm_directory_upset(1, bit);
  env.host.push(fa::cmd_insert(rule));
  bool flipped = false;
  for (unsigned waited = 0; waited < 200000 && !flipped; ++waited) {
    env.tick();
    if (!backdoor.read(counted)) continue;
    for (const place::DirBackdoor::Location& target : targets) backdoor.flip(target);
    flipped = true;
    env.progress("entry %u counts its first copy after %u cycles, bit %u upset", rule.number, waited, bit);
  }
  env.check(flipped, "the entry of rule %u never counted a copy", rule.number);
  env.host.drain();
  const fa::Completion& completion = env.host.history().back();
  env.progress("insert: %s", fa::to_string(completion).c_str());

  // A corrected entry is used as if clean
  if (bits == 1) {
    env.check(completion.status == fa::kDone, "insert over a corrected entry: %s", fa::to_string(completion).c_str());
    env.tick(300);
    keys.stop();
    place::checkTables(env, "after the insert", {rule.number, neighbour.number});
    place::readRanges(env);
    readLinks(env, rule.number);
    return;
  }
  env.check(completion.status == fa::kEcc &&
                completion.data[0] == (fa::kErrDirectory << 16 | rule.number),
            "insert: expected ECC kind DIRECTORY for rule %u", rule.number);
  env.tick(300);
  keys.stop();

  // The failing entry, the pending copies and the checker count stay
  place::checkTables(env, "after the stopped insert", {rule.number, neighbour.number});
  upset::readBuckets(env, plain.copy_addresses);
  place::readRanges(env);
  for (const fa::CopyAddr& copy : env.reference.current().copies_of(rule.number)) {
    env.host.run(fa::cmd_raw_link_read(copy.addr, copy.tcam));
  }
  keys.start(KeyMode::kFull);
  expectError(env, fa::cmd_delete(rule.number), fa::kErrDirectory, rule.number, "delete");
  expectError(env, fa::cmd_insert(rule), fa::kErrDirectory, rule.number, "insert again");
  env.tick(300);
  keys.stop();
  place::checkTables(env, "after the refused commands", {rule.number});

  // Clear the entry, the pending copies and the checker by raw writes, then insert again
  runDone(env, fa::cmd_raw_dir_write(rule.number, 0));
  for (const fa::CopyAddr& copy : plain.copy_addresses) {
    unsigned state = fa::Slot::unpack(env.reference.current().slot_at(copy.addr)).state;
    if (state == fa::kEmpty) continue;
    for (unsigned word = 0; word < 3; ++word) {
      runDone(env, fa::cmd_raw_slot_write(copy.addr, word, fa::Word128{}));
    }
  }
  runDone(env, fa::cmd_raw_range_write(plain.checkers[0], fa::RangeCfg()));
  keys.start(KeyMode::kFull);
  fa::InsertTrace again = place::insert(env, rule);
  env.progress("rule %u again: %s", rule.number, traceText(again).c_str());
  env.check(again.status == fa::kDone, "insert of rule %u after the repair", rule.number);
  env.tick(300);
  keys.stop();
  place::checkTables(env, "after the repair", {rule.number, neighbour.number});
  readLinks(env, rule.number);
}

TB_TEST(t_insert_dir_upset, 503) { insertEntryUpset(env, 2); }

TB_TEST(t_insert_dir_corrected, 914) { insertEntryUpset(env, 1); }

void moveOwnEntryUpset(Env& env, unsigned bits) {
  env.startUp();
  upset::setUpsetBits(env, bits);
  place::writeActions(env);
  place::KeyPool keys(env);
  place::DirBackdoor backdoor;
  if (!backdoor.attach(env)) env.abort("no directory macro memory is visible to the testbench");

  // Gather destination bits 0 and 1 as bits 0 and 8, which h0 folds together, so copies 1 and 2
  // of a /30 (g = 0x1235 and 0x1334) share bucket 0x27 of bank 0
  Positions positions{};
  for (unsigned j = 0; j < 16; ++j) positions[j] = uint16_t(j == 0 ? 0 : j == 8 ? 1 : j < 8 ? j + 1 : j);
  setupPartition(env, 0, fa::kIpv4, positions);
  auto dstFor = [](unsigned g) {
    return (g & 0xFE00) | (g & 1) | (g >> 8 & 1) << 1 | (g & 0xFE) << 1;
  };
  unsigned serial = 0;
  auto host = [&](unsigned number, unsigned bucket0, unsigned bucket1) {
    ++serial;
    return place::ipv4Rule(number, 1 + serial % 60, 0xc0000000u | serial << 16 | dstFor(place::gatheredFor(bucket0, bucket1)));
  };

  // Fill the anchors, three slots of 0x27 in bank 0, three of 0x78 and all of 0x7B in bank 1
  constexpr unsigned kAnchor = 200;
  std::vector<fa::Rule> fillers;
  for (unsigned i = 0; i < 8; ++i) fillers.push_back(host(900 + i, kAnchor, kAnchor));
  for (unsigned i = 0; i < 3; ++i) fillers.push_back(host(910 + i, 0x27, kAnchor));
  for (unsigned i = 0; i < 3; ++i) fillers.push_back(host(920 + i, kAnchor, 0x78));
  for (unsigned i = 0; i < 4; ++i) fillers.push_back(host(930 + i, kAnchor, 0x7B));
  fa::Rule rule = place::ipv4Rule(20, 21, 0xc0a80000u | dstFor(0x1234), 30);
  rule.frame_len_low = 64;
  keys.set(keysOf(env, fillers, 2));
  keys.add(keysOf(env, {rule}, 16));
  keys.start(KeyMode::kGaps);
  for (const fa::Rule& filler : fillers) place::insert(env, filler);

  // Plan the insert with and without an upset once the entry counts two copies
  fa::InsertTrace plain = trial(env.reference.current(), rule);
  env.progress("without an upset: %s", traceText(plain).c_str());
  if (plain.status != fa::kDone || plain.moves.size() != 1 || plain.moves[0].rule != rule.number) {
    env.abort("scenario: the third copy of rule %u should move the second", rule.number);
  }
  fa::Move moved = plain.moves[0];
  const unsigned bit = fa::kDirEntryW;
  fa::Model upset = env.reference.current();
  upset.arm_directory_upset(2, bit);
  fa::Completion planned = upset.execute(fa::cmd_insert(rule));
  bool failing = planned.status == fa::kEcc && planned.data[0] == (fa::kErrDirectory << 16 | rule.number);
  if (bits == 1 ? planned.status != fa::kDone : !failing) {
    env.abort("scenario: an upset of %u bits at the move, model gives %s", bits, fa::to_string(planned).c_str());
  }

  // Watch bit 1 of the copy count, which the second copy sets
  place::DirBackdoor::Location counted = locateEntryBit(env, backdoor, rule.number, fa::kDirCopiesLsb + 1);
  std::vector<place::DirBackdoor::Location> targets = upset::locateEntryUpset(env, backdoor, rule.number, bit, bits);

  // Insert at full key rate, and upset the entry as soon as it counts the second copy
  keys.start(KeyMode::kFull);
  env.reference.current().arm_directory_upset(2, bit);
  env.host.push(fa::cmd_insert(rule));
  bool flipped = false;
  for (unsigned waited = 0; waited < 200000 && !flipped; ++waited) {
    env.tick();
    if (!backdoor.read(counted)) continue;
    for (const place::DirBackdoor::Location& target : targets) backdoor.flip(target);
    flipped = true;
    env.progress("entry %u counts two copies after %u cycles, bit %u upset", rule.number, waited, bit);
  }
  env.check(flipped, "the entry of rule %u never counted two copies", rule.number);
  env.host.drain();
  const fa::Completion& completion = env.host.history().back();
  env.progress("insert: %s, second copy moved from 0x%04x to 0x%04x", fa::to_string(completion).c_str(),
               moved.from, moved.to);

  // A corrected entry is used as if clean, and the move completes
  if (bits == 1) {
    env.check(completion.status == fa::kDone, "insert over a corrected entry: %s", fa::to_string(completion).c_str());
    env.tick(300);
    keys.stop();
    place::checkTables(env, "after the insert", {rule.number});
    for (unsigned bucket : {0x26u, 0x27u}) place::readBucket(env, 0, bucket);
    for (unsigned bucket : {0x78u, 0x7Au, 0x7Bu}) place::readBucket(env, 1, bucket);
    place::readRanges(env);
    readLinks(env, rule.number);
    return;
  }
  env.check(completion.status == fa::kEcc && completion.data[0] == (fa::kErrDirectory << 16 | rule.number),
            "insert: expected ECC kind DIRECTORY for rule %u", rule.number);
  env.tick(300);
  keys.stop();

  // Entry, moved copy, its link word and the checker stay as the move left them
  place::checkTables(env, "after the stopped insert", {rule.number});
  for (unsigned bucket : {0x26u, 0x27u}) place::readBucket(env, 0, bucket);
  for (unsigned bucket : {0x78u, 0x7Au, 0x7Bu}) place::readBucket(env, 1, bucket);
  place::readRanges(env);
  env.host.run(fa::cmd_raw_link_read(moved.to, false));
  fa::Completion read = env.host.run(fa::cmd_raw_dir_read(rule.number));
  env.check(read.uncorrectable && (fa::DirEntry::unpack(read.data[0]).head & 0x1fff) == moved.from,
            "entry of rule %u: uncorrectable flag %u and head 0x%04x, expected 1 and 0x%04x", rule.number,
            read.uncorrectable,
            fa::DirEntry::unpack(read.data[0]).head & 0x1fff, moved.from);
  keys.start(KeyMode::kFull);
  expectError(env, fa::cmd_delete(rule.number), fa::kErrDirectory, rule.number, "delete");
  expectError(env, fa::cmd_insert(rule), fa::kErrDirectory, rule.number, "insert again");
  env.tick(300);
  keys.stop();

  // Clear the entry, the pending copies and the checker by raw writes, then insert again
  runDone(env, fa::cmd_raw_dir_write(rule.number, 0));
  // Clear the old place too, in case the move left the copy there
  std::vector<unsigned> pending = {moved.from};
  for (const fa::CopyAddr& copy : env.reference.current().copies_of(rule.number)) pending.push_back(copy.addr);
  for (unsigned address : pending) {
    for (unsigned word = 0; word < 3; ++word) runDone(env, fa::cmd_raw_slot_write(address, word, fa::Word128{}));
  }
  for (unsigned checker : plain.checkers) runDone(env, fa::cmd_raw_range_write(checker, fa::RangeCfg()));
  keys.start(KeyMode::kFull);
  fa::InsertTrace again = place::insert(env, rule);
  env.progress("rule %u again: %s", rule.number, traceText(again).c_str());
  env.check(again.status == fa::kDone, "insert of rule %u after the repair", rule.number);
  env.tick(300);
  keys.stop();
  place::checkTables(env, "after the repair", {rule.number});
  readLinks(env, rule.number);
}

TB_TEST(t_move_own_entry_upset, 512) { moveOwnEntryUpset(env, 2); }

TB_TEST(t_move_own_entry_corrected, 915) { moveOwnEntryUpset(env, 1); }

}  // namespace tb
