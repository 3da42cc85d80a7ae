// Relocation paths, their bound, backtracking and upsets, and deletes and IPv6 pairs on the move

#include <algorithm>

#include "chain.h"
#include "place.h"
#include "upset.h"

namespace tb {
namespace {

using place::traceText;
using namespace chain;

std::vector<fa::Key> keysOf(Env& env, const std::vector<fa::Rule>& rules, unsigned hits) {
  std::vector<fa::Key> keys;
  for (const fa::Rule& rule : rules) {
    std::vector<fa::Key> some = place::hitsOf(env, rule, hits);
    keys.insert(keys.end(), some.begin(), some.end());
  }
  return keys;
}

std::vector<unsigned> numbersOf(const std::vector<fa::Rule>& rules) {
  std::vector<unsigned> numbers;
  for (const fa::Rule& rule : rules) numbers.push_back(rule.number);
  return numbers;
}

fa::InsertTrace trial(const fa::Model& model, const fa::Rule& rule) {
  fa::Model copy = model;
  copy.execute(fa::cmd_insert(rule));
  return copy.last_insert();
}

void startIpv4(Env& env) {
  env.startUp();
  place::writeActions(env);
  setupPartition(env, 0, fa::kIpv4, positionsFrom(kPosLane0));
}

std::vector<unsigned> movedRules(const fa::InsertTrace& trace) {
  std::vector<unsigned> rules;
  for (const fa::Move& move : trace.moves) rules.push_back(move.rule);
  return rules;
}

// Buckets of the two branches below a0 and b0. The first branch a0 -> b1 -> a3 -> b4 ends in a
// bucket whose residents all lead back to a3, the second a0 -> b2 -> a5 -> b6 -> a7 ends in an
// empty bucket.
constexpr unsigned kDeadB1 = 31;
constexpr unsigned kDeadA3 = 33;
constexpr unsigned kDeadB4 = 34;
constexpr unsigned kLiveB2 = 42;
constexpr unsigned kLiveA5 = 45;
constexpr unsigned kLiveB6 = 46;
constexpr unsigned kLiveA7 = 47;

struct Branches {
  std::vector<unsigned> dead;
  std::vector<unsigned> live;
};

// Every full bucket holds one resident that leads on, in its lowest slot, and residents whose
// alternate bucket is already on the path. A search that commits to the first branch whose next
// bucket has a resident to move finds nothing, so the copy is placed only by backtracking.
Branches buildBranches(place::Layout& layout) {
  Branches branches;

  // Fill the dead branch from its end
  for (unsigned i = 0; i < 4; ++i) layout.put(kDeadA3, kDeadB4, 1);
  branches.dead.push_back(layout.put(kDeadA3, kDeadB4, 0).number);
  for (unsigned i = 0; i < 3; ++i) layout.put(kDeadA3, kDeadB1, 0);
  branches.dead.push_back(layout.put(kDeadA3, kDeadB1, 1).number);
  for (unsigned i = 0; i < 3; ++i) layout.put(kA0, kDeadB1, 1);

  // Fill the live branch from its end, leaving a7 empty
  branches.live.push_back(layout.put(kLiveA7, kLiveB6, 1).number);
  for (unsigned i = 0; i < 3; ++i) layout.put(kLiveA5, kLiveB6, 1);
  branches.live.push_back(layout.put(kLiveA5, kLiveB6, 0).number);
  for (unsigned i = 0; i < 3; ++i) layout.put(kLiveA5, kLiveB2, 0);
  branches.live.push_back(layout.put(kLiveA5, kLiveB2, 1).number);
  for (unsigned i = 0; i < 3; ++i) layout.put(kA0, kLiveB2, 1);

  // Lead into the dead branch first from a0, and fill b0 with residents bound for a0
  branches.dead.push_back(layout.put(kA0, kDeadB1, 0).number);
  branches.live.push_back(layout.put(kA0, kLiveB2, 0).number);
  for (unsigned i = 0; i < 2; ++i) layout.put(kA0, kB0, 0);
  for (unsigned i = 0; i < 4; ++i) layout.put(kA0, kB0, 1);
  return branches;
}

void readBranches(Env& env, unsigned partition) {
  for (unsigned bucket : {kA0, kDeadA3, kLiveA5, kLiveA7}) place::readBucket(env, 2 * partition, bucket);
  for (unsigned bucket : {kB0, kDeadB1, kDeadB4, kLiveB2, kLiveB6}) {
    place::readBucket(env, 2 * partition + 1, bucket);
  }
}

// Macro bit of one slot bit, found by two raw writes of the empty slot's word 0
place::BankBackdoor::Location locateBit(Env& env, place::BankBackdoor& backdoor, unsigned address,
                                        unsigned bit) {
  place::BankBackdoor::Location data = place::locateSlotBit(env, backdoor, address, bit);
  env.progress("slot 0x%04x bit %u is macro %u row %u bit %u", address, bit, data.memory, data.row,
               data.bit);
  return data;
}

// Lowest set bit of word 0 from bit 1 up, which a raw write pair can locate
unsigned setBit(const fa::SlotBits& bits) {
  fa::Word128 word = fa::slot_raw_word(bits, 0);
  for (unsigned bit = 1; bit < 64; ++bit) {
    if ((word.lo >> bit) & 1) return bit;
  }
  return 0;
}

}  // namespace

TB_TEST(t_place_four_moves, 305) {
  startIpv4(env);
  place::KeyPool keys(env);
  keys.start(KeyMode::kGaps);

  // Build the chain with a free end
  place::Layout layout(env, 0, fa::kIpv4, kAnchor, kAnchor);
  Chain chain = buildChain(layout, false);
  fa::Rule incoming = layout.rule(10, kA0, kB0, 33);
  fa::InsertTrace expected = trial(layout.model(), incoming);
  std::vector<unsigned> moved;
  for (const fa::Move& move : expected.moves) moved.push_back(move.rule);
  std::sort(moved.begin(), moved.end());
  std::vector<unsigned> movers = chain.movers;
  std::sort(movers.begin(), movers.end());
  env.progress("chain built on the model: %s", traceText(expected).c_str());
  env.check(expected.status == fa::kDone && expected.max_moves == 4 && expected.total_moves == 4 &&
                moved == movers,
            "scenario: the new copy should move the four leading residents");

  // Replay it, then insert at full rate with keys on every rule
  keys.set(keysOf(env, layout.rules(), 4));
  layout.replay(env, "four moves");
  readChain(env, 0);
  keys.add(keysOf(env, {incoming}, 8));
  keys.start(KeyMode::kFull);
  fa::InsertTrace trace = place::insert(env, incoming);
  env.progress("rule %u: %s", incoming.number, traceText(trace).c_str());
  keys.stop();

  // Read back every moved copy and directory entry
  std::vector<unsigned> numbers = numbersOf(layout.rules());
  numbers.push_back(incoming.number);
  place::checkTables(env, "after four moves", numbers);
  readChain(env, 0);
}

TB_TEST(t_place_five_moves, 306) {
  startIpv4(env);
  place::KeyPool keys(env);
  keys.start(KeyMode::kGaps);

  // Build the chain with a full end, so the path would need a fifth move into b5
  place::Layout layout(env, 0, fa::kIpv4, kAnchor, kAnchor);
  buildChain(layout, true);
  fa::Rule incoming = layout.rule(10, kA0, kB0, 33);
  fa::InsertTrace expected = trial(layout.model(), incoming);
  env.progress("chain built on the model: %s", traceText(expected).c_str());
  env.check(expected.status == fa::kDone && expected.where == fa::InsertWhere::kTcam &&
                expected.spill == fa::InsertCause::kBucketsFull && expected.total_moves == 0,
            "scenario: the new copy should spill to the TCAM");
  keys.set(keysOf(env, layout.rules(), 4));
  layout.replay(env, "five moves");

  // Spill to the TCAM at full rate
  keys.add(keysOf(env, {incoming}, 8));
  keys.start(KeyMode::kFull);
  fa::InsertTrace trace = place::insert(env, incoming);
  env.progress("rule %u: %s", incoming.number, traceText(trace).c_str());
  std::vector<unsigned> numbers = numbersOf(layout.rules());
  numbers.push_back(incoming.number);
  place::checkTables(env, "after the spill", numbers);
  readChain(env, 0);

  // Place two copies of a /30 rule, then meet the full pair with its third copy, so the
  // placed copies are cleared before the rule goes to the TCAM
  unsigned full = place::gatheredFor(kA0, kB0);
  fa::Rule partial = place::ipv4Rule(12, 35, 0x7f000000u | (full & ~3u), 30);
  expected = trial(env.reference.current(), partial);
  env.progress("rule %u on the model: %s", partial.number, traceText(expected).c_str());
  env.check((full & 3) == 2 && expected.status == fa::kDone &&
                expected.where == fa::InsertWhere::kTcam &&
                expected.spill == fa::InsertCause::kBucketsFull &&
                expected.partitions_failed == std::vector<unsigned>{0},
            "scenario: the third copy of rule %u should meet the full pair", partial.number);
  keys.add(keysOf(env, {partial}, 8));
  trace = place::insert(env, partial);
  env.progress("rule %u: %s", partial.number, traceText(trace).c_str());
  numbers.push_back(partial.number);
  place::checkTables(env, "after the partial placement", numbers);
  place::readRule(env, partial.number);
  readChain(env, 0);

  // Fill the TCAM with rules that no partition takes
  keys.start(KeyMode::kGaps);
  unsigned free = fa::kNumTcamEntries - env.reference.current().tcam_occupancy();
  for (unsigned i = 0; i < free; ++i) {
    fa::Rule filler = place::ipv4Rule(5000 + i, 1 + i % 63, 0xac100000u + (i << 16), 16);
    while (env.reference.pushed() - env.reference.popped() >= kQueueDepth / 2) env.host.poll();
    env.host.push(fa::cmd_insert(filler));
  }
  env.host.drain();
  env.progress("TCAM filled with %u rules", free);
  env.host.checkOccupancy("TCAM full");

  // Run the same path into TABLE_FULL, which releases its checker
  fa::Rule refused = layout.rule(11, kA0, kB0, 34);
  refused.sport_low = 1;
  refused.sport_high = 0xfffe;
  expected = trial(env.reference.current(), refused);
  env.check(expected.status == fa::kTableFull,
            "scenario: the second insert should find the TCAM full");
  keys.add(keysOf(env, {refused}, 8));
  keys.start(KeyMode::kFull);
  trace = place::insert(env, refused);
  env.progress("rule %u: %s", refused.number, traceText(trace).c_str());
  keys.stop();
  place::readRanges(env);
  place::checkTables(env, "after TABLE_FULL", {refused.number, incoming.number});
  readChain(env, 0);
}

TB_TEST(t_place_delete_moved, 307) {
  startIpv4(env);
  place::KeyPool keys(env);
  keys.start(KeyMode::kGaps);

  // Put the copy of rule 5 whose buckets are a0 and b1 into a0, beside three fillers
  place::Layout layout(env, 0, fa::kIpv4, kAnchor, kAnchor);
  unsigned gathered = place::gatheredFor(kA0, kB1);
  fa::Rule victim = place::ipv4Rule(5, 40, 0x0a0b0000u | (gathered & ~1u), 31);
  layout.insert(victim);
  for (unsigned i = 0; i < 3; ++i) layout.put(kA0, kB0, 0);
  for (unsigned i = 0; i < 4; ++i) layout.put(kA0, kB0, 1);
  fa::Rule incoming = layout.rule(10, kA0, kB0, 33);
  fa::InsertTrace expected = trial(layout.model(), incoming);
  env.check(expected.status == fa::kDone && expected.moves.size() == 1 &&
                expected.moves[0].rule == victim.number,
            "scenario: the new copy should move a copy of rule %u", victim.number);
  keys.set(keysOf(env, layout.rules(), 4));
  layout.replay(env, "delete moved");

  // Hit rule 5 in every cycle while the delete waits behind the insert
  keys.set(keysOf(env, {victim}, 32));
  keys.start(KeyMode::kFull);
  env.host.push(fa::cmd_insert(incoming));
  env.host.push(fa::cmd_delete(victim.number));
  env.host.drain();
  env.progress("insert of rule %u and delete of rule %u completed", incoming.number,
               victim.number);
  keys.set(keysOf(env, {victim, incoming}, 8));
  env.tick(200);
  keys.stop();

  std::vector<unsigned> numbers = numbersOf(layout.rules());
  numbers.push_back(incoming.number);
  place::checkTables(env, "after the delete", numbers);
  readChain(env, 0);
  place::readBucket(env, 0, kA0 ^ 1);
  place::readBucket(env, 1, kB1 ^ 2);
}

TB_TEST(t_place_v6_moves, 308) {
  env.startUp();
  place::writeActions(env);
  setupPartition(env, 0, fa::kIpv6, positionsFrom(kPosLane0));
  place::KeyPool keys(env);

  // Hit a new IPv6 rule in every cycle while its pair is written
  fa::Rule single = place::ipv6Rule(3, 41, word128(0x20010db8ffff0000ull, 0x77770000abcdull), 128);
  keys.set(keysOf(env, {single}, 16));
  keys.start(KeyMode::kFull);
  fa::InsertTrace trace = place::insert(env, single);
  env.progress("rule %u: %s", single.number, traceText(trace).c_str());
  env.check(trace.where == fa::InsertWhere::kPartition, "scenario: rule %u should take a slot pair",
            single.number);

  // Hit a new TCAM pair likewise
  fa::Rule wide = place::ipv6Rule(4, 42, word128(0x20010db8eeee0000ull, 0), 64);
  keys.set(keysOf(env, {wide}, 16));
  trace = place::insert(env, wide);
  env.progress("rule %u: %s", wide.number, traceText(trace).c_str());
  env.check(trace.where == fa::InsertWhere::kTcam, "scenario: rule %u should take a TCAM pair",
            wide.number);
  keys.start(KeyMode::kGaps);

  // Build a0 with rule 5 (alternate b1) and a filler, and b1 with a filler and rule 6
  // (alternate a2)
  place::Layout layout(env, 0, fa::kIpv6, kAnchor, kAnchor);
  layout.put(kA0, kB1, 1);
  fa::Rule second = layout.put(kA2, kB1, 1, 6);
  fa::Rule first = layout.put(kA0, kB1, 0, 5);
  layout.put(kA0, kB0, 0);
  layout.put(kA0, kB0, 1);
  layout.put(kA0, kB0, 1);
  fa::Rule incoming = layout.rule(10, kA0, kB0, 33);
  fa::InsertTrace expected = trial(layout.model(), incoming);
  bool path = expected.moves.size() == 2 && expected.moves[0].rule == second.number &&
              expected.moves[1].rule == first.number;
  env.check(expected.status == fa::kDone && expected.total_moves == 2 && path,
            "scenario: the new pair should move rule %u, then rule %u", second.number,
            first.number);
  keys.set(keysOf(env, layout.rules(), 4));
  layout.replay(env, "IPv6 moves");

  // Hit both moving pairs in every cycle
  keys.set(keysOf(env, {first, second}, 16));
  keys.start(KeyMode::kFull);
  trace = place::insert(env, incoming);
  env.progress("rule %u: %s", incoming.number, traceText(trace).c_str());
  keys.stop();

  std::vector<unsigned> numbers = numbersOf(layout.rules());
  for (unsigned number : {single.number, wide.number, incoming.number}) numbers.push_back(number);
  place::checkTables(env, "after the IPv6 moves", numbers);
  readChain(env, 0);
}

TB_TEST(t_place_backtrack, 317) {
  startIpv4(env);
  place::KeyPool keys(env);
  keys.start(KeyMode::kGaps);

  // Build both branches and check that only the second one places the copy
  place::Layout layout(env, 0, fa::kIpv4, kAnchor, kAnchor);
  Branches branches = buildBranches(layout);
  fa::Rule incoming = layout.rule(10, kA0, kB0, 33);
  fa::InsertTrace expected = trial(layout.model(), incoming);
  env.progress("branches built on the model: %s", traceText(expected).c_str());
  env.check(expected.status == fa::kDone && expected.where == fa::InsertWhere::kPartition &&
                expected.max_moves == 4 && movedRules(expected) == branches.live,
            "scenario: the new copy should move the four residents of the second branch");

  // Replay it, then insert at full rate with keys on every rule
  keys.set(keysOf(env, layout.rules(), 4));
  layout.replay(env, "backtrack");
  readBranches(env, 0);
  keys.add(keysOf(env, {incoming}, 8));
  keys.start(KeyMode::kFull);
  fa::InsertTrace trace = place::insert(env, incoming);
  env.progress("rule %u: %s", incoming.number, traceText(trace).c_str());
  env.tick(200);
  keys.stop();

  // Read back both branches, every rule and the occupancy
  std::vector<unsigned> numbers = numbersOf(layout.rules());
  numbers.push_back(incoming.number);
  place::checkTables(env, "after the backtracking insert", numbers);
  readBranches(env, 0);
}

void moveUpset(Env& env, unsigned bits) {
  startIpv4(env);
  upset::setUpsetBits(env, bits);
  place::KeyPool keys(env);
  place::BankBackdoor backdoor;
  if (!backdoor.attach(env)) env.abort("no bank macro memory is visible to the testbench");
  keys.start(KeyMode::kGaps);

  // Plan the four-move chain, and find the far end's new slot and the first resident's slot
  place::Layout layout(env, 0, fa::kIpv4, kAnchor, kAnchor);
  Chain chain = buildChain(layout, false);
  fa::Rule incoming = layout.rule(10, kA0, kB0, 33);
  fa::Model planned = layout.model();
  planned.execute(fa::cmd_insert(incoming));
  const fa::InsertTrace& path = planned.last_insert();
  if (path.status != fa::kDone || path.moves.size() != 4 || path.where != fa::InsertWhere::kPartition) {
    env.abort("scenario: the new copy should take four moves (%s)", traceText(path).c_str());
  }
  unsigned farSlot = path.moves[0].to;
  unsigned farBit = setBit(planned.slot_at(farSlot));
  unsigned firstSlot = path.moves[3].from;
  unsigned firstRule = path.moves[3].rule;
  const unsigned upsetBit = 5;
  if (farBit == 0) env.abort("scenario: the far end's copy has no set bit in word 0");

  // Upset rule firstRule's slot once the far end is written: two more moves, then the path stops
  fa::Model upset = layout.model();
  upset.arm_move_upset(1, firstSlot, upsetBit);
  upset.execute(fa::cmd_insert(incoming));
  fa::InsertTrace expected = upset.last_insert();
  std::vector<unsigned> threeMoves(chain.movers.begin(), chain.movers.begin() + 3);
  env.progress("upset on the model: %s", traceText(expected).c_str());
  for (const fa::Move& move : path.moves) {
    env.progress("planned move of rule %u from slot 0x%04x to 0x%04x", move.rule, move.from, move.to);
  }
  if (bits == 1) {
    env.check(expected.status == fa::kDone && expected.where == fa::InsertWhere::kPartition &&
                  expected.abandoned_paths == 0 && expected.total_moves == 4 && firstRule == chain.movers.back(),
              "scenario: a corrected resident should move as if clean");
  } else {
    env.check(expected.status == fa::kDone && expected.where == fa::InsertWhere::kTcam &&
                  expected.abandoned_paths == 1 && expected.total_moves == 3 &&
                  movedRules(expected) == threeMoves && firstRule == chain.movers.back(),
              "scenario: three moves should stay and the rule should go to the TCAM");
  }

  // Locate the bits in the bank macros while their slots are still empty
  place::BankBackdoor::Location farLocation = locateBit(env, backdoor, farSlot, farBit);
  std::vector<place::BankBackdoor::Location> firstLocations =
      place::locateSlotUpset(env, backdoor, firstSlot, upsetBit, bits);

  // Replay the chain, with keys on every rule but the one to be upset
  std::vector<fa::Rule> checked;
  fa::Rule upsetRule;
  for (const fa::Rule& rule : layout.rules()) {
    if (rule.number == firstRule) {
      upsetRule = rule;
    } else {
      checked.push_back(rule);
    }
  }
  keys.set(keysOf(env, checked, 4));
  layout.replay(env, "move upset");
  readChain(env, 0);

  // Insert at full rate, and flip the bit as soon as the far end's write lands
  keys.add(keysOf(env, {incoming}, 8));
  keys.start(KeyMode::kFull);
  env.reference.current().arm_move_upset(1, firstSlot, upsetBit);
  env.host.push(fa::cmd_insert(incoming));
  fa::InsertTrace trace = env.reference.current().last_insert();
  bool flipped = false;
  for (unsigned waited = 0; waited < 100000 && !flipped; ++waited) {
    env.tick();
    if (backdoor.read(farLocation)) {
      for (const place::BankBackdoor::Location& location : firstLocations) backdoor.flip(location);
      flipped = true;
      env.progress("far end written after %u cycles, slot 0x%04x of rule %u upset", waited,
                   firstSlot, firstRule);
    }
  }
  env.check(flipped, "the far end's write to slot 0x%04x was never seen", farSlot);
  env.host.drain();
  env.progress("rule %u: %s, completion %s", incoming.number, traceText(trace).c_str(),
               fa::to_string(env.host.history().back()).c_str());
  if (bits == 1) {
    env.check(trace.where == fa::InsertWhere::kPartition && trace.abandoned_paths == 0,
              "model: the path should have been completed");
  } else {
    env.check(trace.where == fa::InsertWhere::kTcam && trace.abandoned_paths == 1,
              "model: the path should have been abandoned");
  }
  env.tick(400);

  // Keys on the upset rule now take the fail-safe action, or hit when corrected, as the model
  // predicts
  keys.add(keysOf(env, {upsetRule}, 4));
  env.tick(400);
  keys.stop();

  // Read back the chain, every rule and the occupancy
  std::vector<unsigned> numbers = numbersOf(layout.rules());
  numbers.push_back(incoming.number);
  place::checkTables(env, "after the abandoned path", numbers);
  readChain(env, 0);
}

TB_TEST(t_place_move_upset, 318) { moveUpset(env, 2); }

TB_TEST(t_place_move_corrected, 916) { moveUpset(env, 1); }

}  // namespace tb
