// Upsets at swept times in the list walks and relocation paths

#include <algorithm>
#include <string>

#include "chain.h"
#include "place.h"
#include "upset.h"

namespace tb {
namespace {

using place::traceText;
using upset::kActionLow;
using upset::kRuleLow;
using upset::kStateHigh;
using upset::kStateLow;
using upset::Location;
using upset::locateLinkUpset;
using upset::Outcome;
using upset::outcome;
using upset::settle;
using upset::trial;
using upset::waitChange;

void startBanks(Env& env, unsigned bits) {
  env.startUp();
  upset::setUpsetBits(env, bits);
  place::writeActions(env);
  setupPartition(env, 0, fa::kIpv4, positionsFrom(kPosLane0));
}

void flipAll(place::BankBackdoor& backdoor, const std::vector<Location>& targets) {
  for (const Location& target : targets) backdoor.flip(target);
}

void flipAll(place::DirBackdoor& backdoor, const std::vector<Location>& targets) {
  for (const Location& target : targets) backdoor.flip(target);
}

// An upset of one bit is corrected, and every outcome of the model must then complete as without it
bool allDone(const std::vector<Outcome>& outcomes) {
  for (const Outcome& each : outcomes) {
    if (each.completion.status != fa::kDone) return false;
  }
  return true;
}

// Keys around the rules whose result the upset of one slot or link bit leaves alone
std::vector<fa::Key> unaffected(Env& env, const fa::Model& model, unsigned address, unsigned bit,
                                const std::vector<fa::Rule>& rules, unsigned hits, bool link = false) {
  fa::Model upset = model;
  if (link) {
    upset.upset_link(address, bit);
  } else {
    upset.upset_slot(address, bit);
  }
  std::vector<fa::Key> keys;
  for (const fa::Rule& rule : rules) {
    std::vector<fa::Key> some = place::hitsOf(env, rule, hits);
    std::vector<fa::Key> misses = place::missesOf(env, rule, hits / 4 + 1);
    some.insert(some.end(), misses.begin(), misses.end());
    for (const fa::Key& key : some) {
      if (model.lookup(key).result == upset.lookup(key).result) keys.push_back(key);
    }
  }
  return keys;
}

// Sweep an upset of the oldest copy, the last in list order, over a delete or modify action of a
// rule with four copies: its low state bit in the bank macro, or a bit of its link word in the
// directory macro. Each run uses a fresh rule in buckets of its own. Run 0 has no upset and
// measures the cycles from the push to the write of the oldest copy, over which the later runs
// spread. The macros name the outcome of each run: the head copy unchanged means the check pass
// met the upset, the oldest copy written means the write pass was past it, and otherwise the
// write pass stopped between the passes. A slot upset is not made once the oldest copy is
// written, and one that the write overwrites counts as none.
void sweepPasses(Env& env, bool remove, bool link, unsigned bits, unsigned runs) {
  startBanks(env, bits);
  place::KeyPool keys(env);
  place::BankBackdoor backdoor;
  place::DirBackdoor links;
  if (!backdoor.attach(env)) env.abort("no bank macro memory is visible to the testbench");
  if (link && !links.attach(env)) env.abort("no directory macro memory is visible to the testbench");
  keys.start(KeyMode::kFull);

  constexpr unsigned kLinkBit = 3;
  const unsigned oldAction = 21;
  const unsigned newAction = 42;
  const unsigned watchBit = remove ? kStateHigh : kActionLow;
  const unsigned bit = link ? kLinkBit : kStateLow;
  std::string name = std::string(remove ? "delete" : "modify action") + (link ? ", link upset" : ", slot upset");
  uint64_t span = 0;
  unsigned counts[4] = {0, 0, 0, 0};
  unsigned made = 0;

  for (unsigned run = 0; run <= runs; ++run) {
    // Plan four copies in four buckets of bank 0
    uint32_t dst = 0xc0a85500u | (4 * run);
    fa::Rule rule = place::ipv4Rule(100 + run, oldAction, dst, 30);
    fa::InsertTrace plan = upset::planFourCopies(env, rule);
    unsigned oldest = plan.copy_addresses.front().addr;
    unsigned head = plan.copy_addresses.back().addr;
    std::vector<Location> targets = link ? locateLinkUpset(env, links, oldest, bit, bits)
                                         : place::locateSlotUpset(env, backdoor, oldest, bit, bits);
    const Location& target = targets[0];
    Location oldestWatch = place::locateSlotBit(env, backdoor, oldest, watchBit);
    Location headWatch = place::locateSlotBit(env, backdoor, head, watchBit);

    // Insert it and keep the keys that the upset leaves alone
    fa::InsertTrace placed = place::insert(env, rule);
    env.check(placed.status == fa::kDone, "insert of rule %u", rule.number);
    std::vector<fa::CopyAddr> order = env.reference.current().linked_copies(rule.number);
    if (order.size() != 4 || order.back().addr != oldest || order.front().addr != head) {
      env.abort("scenario: rule %u should list its copies from 0x%04x to 0x%04x", rule.number, head, oldest);
    }
    keys.set(unaffected(env, env.reference.current(), oldest, bit, {rule}, 12, link));

    // Outcomes with no upset, an upset before the check pass, one between the passes and, for a
    // link word, which the command never rewrites, one after the write pass
    fa::Command command = remove ? fa::cmd_delete(rule.number) : fa::cmd_modify_action(rule.number, newAction);
    const fa::Model& before = env.reference.current();
    std::vector<Outcome> outcomes;
    outcomes.push_back(outcome("none", before, command));
    fa::Model early = before;
    if (link) {
      early.upset_link(oldest, bit);
    } else {
      early.upset_slot(oldest, bit);
    }
    outcomes.push_back(outcome("check pass", early, command));
    fa::Model between = before;
    between.arm_pass_upset(3, bit, link);
    outcomes.push_back(outcome("between the passes", between, command));
    outcomes.push_back(outcomes[0]);
    outcomes[3].name = "after the write pass";
    outcomes[3].after.upset_link(oldest, bit);
    uint32_t stop = (link ? fa::kErrLink : fa::kErrMismatch) << 16 | oldest;
    bool stopped = outcomes[1].completion.status == fa::kEcc && outcomes[1].completion.data[0] == stop &&
                   outcomes[2].completion.status == fa::kEcc && outcomes[2].completion.data[0] == stop;
    if (outcomes[0].completion.status != fa::kDone || (bits == 1 ? !allDone(outcomes) : !stopped)) {
      env.abort("scenario: the model should %s both upset outcomes at slot 0x%04x (%s)",
                bits == 1 ? "complete" : "stop", oldest, fa::to_string(outcomes[1].completion).c_str());
    }

    // Push, and upset the oldest copy at the run's offset
    env.host.push(command);
    env.reference.deferLast();
    bool flipped = false;
    uint64_t offset = 0;
    if (run == 0) {
      span = waitChange(env, backdoor, oldestWatch, true, 200000);
      env.progress("%s of rule %u writes its oldest copy %llu cycles after the push", name.c_str(), rule.number,
                   (unsigned long long)span);
    } else {
      offset = (span + 16) * (run - 1) / (runs - 1);
      env.tick(unsigned(offset));
      if (link) {
        flipAll(links, targets);
        flipped = true;
      } else if (backdoor.read(oldestWatch)) {
        flipAll(backdoor, targets);
        flipped = true;
      }
    }
    env.host.drain();

    // Read the outcome from the macros
    unsigned chosen = 0;
    if (flipped && link) {
      chosen = backdoor.read(headWatch) ? 1 : backdoor.read(oldestWatch) ? 2 : 3;
    } else if (flipped && backdoor.read(target)) {
      chosen = backdoor.read(headWatch) ? 1 : 2;
    }
    ++counts[chosen];
    made += flipped;
    settle(env, outcomes[chosen], name.c_str());
    env.progress("run %u, offset %llu: %s, upset %s, outcome %s", run, (unsigned long long)offset,
                 fa::to_string(outcomes[chosen].completion).c_str(), flipped ? "made" : "skipped",
                 outcomes[chosen].name.c_str());
    place::checkTables(env, name.c_str(), {rule.number});
  }

  env.tick(200);
  keys.stop();
  env.progress("%s: %u runs without an upset met, %u stopped in the check pass, %u between the passes, %u after "
               "the write pass",
               name.c_str(), counts[0], counts[1], counts[2], counts[3]);
  if (bits == 1) {
    env.check(made > 0, "%s: no upset was made", name.c_str());
  } else {
    env.check(counts[2] > 0, "%s: no upset landed between the two passes", name.c_str());
  }
}

TB_TEST(t_upset_delete_passes, 601) { sweepPasses(env, true, false, 2, 8); }

TB_TEST(t_upset_modify_passes, 602) { sweepPasses(env, false, false, 2, 8); }

TB_TEST(t_upset_delete_link, 607) { sweepPasses(env, true, true, 2, 8); }

TB_TEST(t_upset_modify_link, 608) { sweepPasses(env, false, true, 2, 8); }

TB_TEST(t_upset_delete_passes_corrected, 921) { sweepPasses(env, true, false, 1, 8); }

TB_TEST(t_upset_modify_passes_corrected, 922) { sweepPasses(env, false, false, 1, 8); }

TB_TEST(t_upset_delete_link_corrected, 923) { sweepPasses(env, true, true, 1, 8); }

TB_TEST(t_upset_modify_link_corrected, 924) { sweepPasses(env, false, true, 1, 8); }

// Sweep an upset of the link word of an insert's oldest copy, the last in list order, over the
// insert of a rule with four copies. Rule 10 in the TCAM covers every rule of the sweep, so keys
// give the same result while copies are valid for a while. The macros name the outcome: the
// word written after the upset (none), left unpatched by the next copy's link (first copy
// linked), found by the verify walk or by the second check (the head turned valid on the way),
// or failing after the insert completed.
void sweepInsertLink(Env& env, unsigned bits, unsigned runs) {
  startBanks(env, bits);
  place::KeyPool keys(env);
  place::BankBackdoor backdoor;
  place::DirBackdoor links;
  if (!backdoor.attach(env)) env.abort("no bank macro memory is visible to the testbench");
  if (!links.attach(env)) env.abort("no directory macro memory is visible to the testbench");
  fa::Rule cover = place::ipv4Rule(10, 11, 0xc0a80000u, 16);
  keys.start(KeyMode::kFull);
  place::insert(env, cover);

  constexpr unsigned kLinkBit = 3;
  constexpr unsigned kPrevValid = 13;
  uint64_t span = 0;
  const char* names[5] = {"none", "first copy linked", "verify walk", "second check", "after the insert"};
  unsigned counts[5] = {0, 0, 0, 0, 0};

  for (unsigned run = 0; run <= runs; ++run) {
    fa::Rule rule = place::ipv4Rule(100 + run, 21, 0xc0a85500u | (4 * run), 30);
    rule.frame_len_low = 64;
    fa::InsertTrace plan = upset::planFourCopies(env, rule);
    unsigned oldest = plan.copy_addresses.front().addr;
    unsigned head = plan.copy_addresses.back().addr;
    std::vector<Location> targets = locateLinkUpset(env, links, oldest, kLinkBit, bits);
    const Location& target = targets[0];
    Location prevValid = upset::locateLinkBit(env, links, oldest, kPrevValid);
    Location headValid = place::locateSlotBit(env, backdoor, head, kStateHigh);
    Location oldestValid = place::locateSlotBit(env, backdoor, oldest, kStateHigh);
    std::vector<fa::Key> pool = place::hitsOf(env, rule, 12);
    std::vector<fa::Key> misses = place::missesOf(env, cover, 4);
    pool.insert(pool.end(), misses.begin(), misses.end());
    keys.set(pool);

    // Outcomes of the model
    fa::Command command = fa::cmd_insert(rule);
    const fa::Model& before = env.reference.current();
    std::vector<Outcome> outcomes;
    outcomes.push_back(outcome(names[0], before, command));
    fa::Model first = before;
    first.arm_link_upset(1, 0, kLinkBit);
    outcomes.push_back(outcome(names[1], first, command));
    fa::Model linked = before;
    linked.arm_link_upset(4, 0, kLinkBit);
    outcomes.push_back(outcome(names[2], linked, command));
    fa::Model between = before;
    between.arm_link_upset(0, 0, kLinkBit, true);
    outcomes.push_back(outcome(names[3], between, command));
    outcomes.push_back(outcomes[0]);
    outcomes[4].name = names[4];
    outcomes[4].after.upset_link(oldest, kLinkBit);
    uint32_t stop = fa::kErrLink << 16 | oldest;
    for (unsigned i = 1; i < 4; ++i) {
      bool expected = bits == 1 ? outcomes[i].completion.status == fa::kDone
                                : outcomes[i].completion.status == fa::kEcc && outcomes[i].completion.data[0] == stop;
      if (!expected) {
        env.abort("scenario: outcome %s of %u flipped bits at 0x%04x, model gives %s", names[i], bits, oldest,
                  fa::to_string(outcomes[i].completion).c_str());
      }
    }
    bool plainBit = (outcomes[0].after.link({false, oldest}) >> kLinkBit) & 1;

    // Push, and upset the oldest copy's link at the run's offset
    env.host.push(command);
    env.reference.deferLast();
    uint64_t offset = 0;
    bool headSeen = false;
    if (run == 0) {
      span = waitChange(env, backdoor, oldestValid, false, 200000);
      env.progress("insert of rule %u turns its oldest copy valid %llu cycles after the push", rule.number,
                   (unsigned long long)span);
    } else {
      offset = (span + 16) * (run - 1) / (runs - 1);
      for (uint64_t t = 0; t < offset; ++t) {
        env.tick();
        headSeen = headSeen || backdoor.read(headValid);
      }
      flipAll(links, targets);
    }
    while (env.reference.popped() < env.reference.pushed()) {
      for (unsigned t = 0; t < 8; ++t) {
        env.tick();
        headSeen = headSeen || backdoor.read(headValid);
      }
      env.host.poll();
    }

    // Read the outcome from the macros
    unsigned chosen = 0;
    if (run > 0 && backdoor.read(oldestValid)) {
      chosen = links.read(target) == plainBit ? 0 : 4;
    } else if (run > 0) {
      chosen = !links.read(prevValid) ? 1 : headSeen ? 3 : 2;
    }
    ++counts[chosen];
    settle(env, outcomes[chosen], "insert, link upset");
    env.progress("run %u, offset %llu: %s, outcome %s", run, (unsigned long long)offset,
                 fa::to_string(outcomes[chosen].completion).c_str(), names[chosen]);
    place::checkTables(env, "insert, link upset", {rule.number});
    if (chosen != 0 && chosen != 4) env.host.run(fa::cmd_raw_link_read(oldest, false));
  }

  env.tick(200);
  keys.stop();
  env.progress("insert, link upset: %u none, %u first copy linked, %u verify walk, %u second check, %u after", counts[0],
               counts[1], counts[2], counts[3], counts[4]);
  if (bits == 2) {
    env.check(counts[1] > 0 && counts[2] > 0 && counts[3] > 0,
              "insert, link upset: an upset should land in each of the three walks that read the word");
  }
}

TB_TEST(t_upset_insert_link, 609) { sweepInsertLink(env, 2, 12); }

TB_TEST(t_upset_insert_link_corrected, 925) { sweepInsertLink(env, 1, 12); }

// One region of the relocation sweep: bucket a0 full with r1 (alternate bx), r2 (alternate by)
// and two residents whose alternate is b0, b0 full with residents bound for a0, bx with one free
// slot and by empty. A new copy for a0 and b0 moves r1 into bx. When bx is full or r1 is bad
// by the search, r2 moves into by instead. When either turns so between the search and the move,
// the path is abandoned at its first move and the rule goes to the TCAM.
struct Region {
  unsigned a0 = 0;
  unsigned b0 = 0;
  unsigned bx = 0;
  unsigned by = 0;
  fa::Rule first;
  fa::Rule second;
  fa::Rule incoming;
  std::vector<Location> targets;
  Location guard;
  Location firstGone;
  Location secondGone;
  Location farWritten;
  bool incomingFirstBit = false;
  bool incomingSecondBit = false;
};

// Lowest bit of the rule field where two rule numbers differ
unsigned ruleBit(unsigned a, unsigned b) {
  unsigned differ = a ^ b;
  unsigned bit = 0;
  while (!((differ >> bit) & 1)) ++bit;
  return kRuleLow + bit;
}

void sweepNextMove(Env& env, bool full, unsigned bits, unsigned runs) {
  startBanks(env, bits);
  place::KeyPool keys(env);
  place::BankBackdoor backdoor;
  if (!backdoor.attach(env)) env.abort("no bank macro memory is visible to the testbench");

  constexpr unsigned kAnchor = 200;
  const char* name = full ? "bucket turned full" : "resident turned bad";
  const unsigned residentBit = 5;
  const unsigned freeBit = 3;

  // Build every region on the model first
  place::Layout layout(env, 0, fa::kIpv4, kAnchor, kAnchor);
  std::vector<Region> regions(runs + 1);
  for (unsigned run = 0; run <= runs; ++run) {
    Region& region = regions[run];
    region.a0 = 10 + run;
    region.b0 = 40 + run;
    region.bx = 80 + run;
    region.by = 120 + run;
    for (unsigned i = 0; i < 3; ++i) layout.put(kAnchor, region.bx, 1);
    region.first = layout.put(region.a0, region.bx, 0);
    region.second = layout.put(region.a0, region.by, 0);
    for (unsigned i = 0; i < 2; ++i) layout.put(region.a0, region.b0, 0);
    for (unsigned i = 0; i < 4; ++i) layout.put(region.a0, region.b0, 1);
    region.incoming = layout.rule(500 + run, region.a0, region.b0, 33);
  }

  // Locate the upset bit, the guard and the evidence bits while the slots are still empty
  for (Region& region : regions) {
    unsigned firstSlot = fa::slot_address(0, region.a0, 0);
    unsigned secondSlot = fa::slot_address(0, region.a0, 1);
    unsigned bxFree = fa::slot_address(1, region.bx, 3);
    unsigned firstBit = ruleBit(region.first.number, region.incoming.number);
    unsigned secondBit = ruleBit(region.second.number, region.incoming.number);
    region.firstGone = place::locateSlotBit(env, backdoor, firstSlot, firstBit);
    region.secondGone = place::locateSlotBit(env, backdoor, secondSlot, secondBit);
    region.incomingFirstBit = (region.incoming.number >> (firstBit - kRuleLow)) & 1;
    region.incomingSecondBit = (region.incoming.number >> (secondBit - kRuleLow)) & 1;
    region.farWritten = place::locateSlotBit(env, backdoor, bxFree, kStateHigh);
    if (full) {
      region.targets = place::locateSlotUpset(env, backdoor, bxFree, freeBit, bits);
      region.guard = region.farWritten;
    } else {
      region.targets = place::locateSlotUpset(env, backdoor, firstSlot, residentBit, bits);
      region.guard = region.firstGone;
    }
  }
  layout.replay(env, name);

  // Keys on every rule but the residents that the upset makes bad
  std::vector<fa::Key> pool;
  for (const fa::Rule& rule : layout.rules()) {
    bool upset = false;
    for (const Region& region : regions) upset = upset || (!full && rule.number == region.first.number);
    if (upset) continue;
    std::vector<fa::Key> some = place::hitsOf(env, rule, 2);
    pool.insert(pool.end(), some.begin(), some.end());
  }
  for (const Region& region : regions) {
    std::vector<fa::Key> some = place::hitsOf(env, region.incoming, 4);
    pool.insert(pool.end(), some.begin(), some.end());
  }
  keys.set(pool);
  keys.start(KeyMode::kFull);

  uint64_t span = 0;
  unsigned counts[3] = {0, 0, 0};
  unsigned made = 0;
  for (unsigned run = 0; run <= runs; ++run) {
    const Region& region = regions[run];
    unsigned firstSlot = fa::slot_address(0, region.a0, 0);
    unsigned address = full ? fa::slot_address(1, region.bx, 3) : firstSlot;
    unsigned bit = full ? freeBit : residentBit;

    // Outcomes with no upset, an upset before the search and one between the search and the move
    fa::Command command = fa::cmd_insert(region.incoming);
    const fa::Model& before = env.reference.current();
    std::vector<Outcome> outcomes;
    outcomes.push_back(outcome("none", before, command));
    fa::Model early = before;
    early.upset_slot(address, bit);
    outcomes.push_back(outcome("before the search", early, command));
    fa::Model late = before;
    late.arm_move_upset(0, address, bit);
    outcomes.push_back(outcome("abandoned at the first move", late, command));
    auto moved = [](const fa::InsertTrace& trace, unsigned rule) {
      return trace.where == fa::InsertWhere::kPartition && trace.moves.size() == 1 && trace.moves[0].rule == rule;
    };
    bool planned = moved(outcomes[1].trace, region.second.number) && outcomes[2].trace.where == fa::InsertWhere::kTcam &&
                   outcomes[2].trace.abandoned_paths == 1 && outcomes[2].trace.moves.empty();
    if (bits == 1) {
      planned = moved(outcomes[1].trace, region.first.number) && moved(outcomes[2].trace, region.first.number);
    }
    if (!moved(outcomes[0].trace, region.first.number) || !planned) {
      env.abort("scenario: run %u: %s / %s / %s", run, traceText(outcomes[0].trace).c_str(),
                traceText(outcomes[1].trace).c_str(), traceText(outcomes[2].trace).c_str());
    }

    // Push, and upset at the run's offset unless the guard shows the move written
    bool guardStart = backdoor.read(region.guard);
    env.host.push(command);
    env.reference.deferLast();
    bool flipped = false;
    bool farDone = false;
    uint64_t offset = 0;
    if (run == 0) {
      span = waitChange(env, backdoor, region.guard, guardStart, 200000);
      env.progress("%s: the move of rule %u is written %llu cycles after the push", name, region.first.number,
                   (unsigned long long)span);
    } else {
      offset = (span + 8) * (run - 1) / (runs - 1);
      env.tick(unsigned(offset));
      farDone = backdoor.read(region.farWritten);
      if (backdoor.read(region.guard) == guardStart) {
        env.progress("run %u: upset at %llu cycles after the push, rule %u %s in bucket 0x%02x of bank 1", run,
                     (unsigned long long)offset, region.first.number, farDone ? "already written" : "not yet",
                     region.bx);
        flipAll(backdoor, region.targets);
        flipped = true;
        ++made;
      }
    }
    env.host.drain();

    // Read the outcome from the macros: which resident of a0 the new copy replaced, if any
    unsigned chosen = 2;
    if (!flipped || backdoor.read(region.firstGone) == region.incomingFirstBit) {
      chosen = 0;
    } else if (backdoor.read(region.secondGone) == region.incomingSecondBit) {
      chosen = 1;
    }
    ++counts[chosen];
    settle(env, outcomes[chosen], name);
    env.progress("run %u, offset %llu: %s, upset %s, outcome %s", run, (unsigned long long)offset,
                 traceText(outcomes[chosen].trace).c_str(), flipped ? "made" : "skipped",
                 outcomes[chosen].name.c_str());
    place::checkTables(env, name, {region.incoming.number, region.first.number, region.second.number});
  }

  env.tick(200);
  keys.stop();
  env.progress("%s: %u runs with the path carried out, %u with another path, %u abandoned at the first move",
               name, counts[0], counts[1], counts[2]);
  if (bits == 1) {
    env.check(made > 0 && counts[0] == runs + 1, "%s: %u upsets made, %u runs carried out the path", name, made,
              counts[0]);
  } else {
    env.check(counts[2] > 0, "%s: no upset landed between the search and the first move", name);
  }
}

// A second check that fails at one copy, and a roll-back that then meets a second upset at a
// copy further down the list. Rule 10 in the TCAM covers rule 20, so keys give the same result
// whichever copies of rule 20 are valid for a while.
void rollbackUpsets(Env& env, unsigned bits) {
  startBanks(env, bits);
  place::KeyPool keys(env);
  place::BankBackdoor backdoor;
  if (!backdoor.attach(env)) env.abort("no bank macro memory is visible to the testbench");

  upset::Covered covered = upset::coveredRules();
  const fa::Rule& rule = covered.rule;
  upset::installCover(env, keys, covered, false);

  // Plan a parity upset of the second oldest copy and a state upset of the oldest
  fa::InsertTrace plain = upset::planFourCopies(env, rule);
  unsigned head = plain.copy_addresses.back().addr;
  unsigned oldest = plain.copy_addresses[0].addr;
  unsigned second = plain.copy_addresses[1].addr;
  const unsigned parityBit = 31;
  fa::Model single = env.reference.current();
  single.arm_insert_upset(1, parityBit, true);
  fa::Completion checkOnly = single.execute(fa::cmd_insert(rule));
  fa::Model twice = env.reference.current();
  twice.arm_insert_upset(1, parityBit, true);
  twice.arm_insert_upset(0, kStateHigh, true);
  fa::Completion planned = twice.execute(fa::cmd_insert(rule));
  env.progress("second check alone: %s, with the roll-back upset: %s", fa::to_string(checkOnly).c_str(),
               fa::to_string(planned).c_str());
  bool stopped = checkOnly.status == fa::kEcc && checkOnly.data[0] == (fa::kErrSlot << 16 | second) &&
                 planned.status == fa::kEcc && planned.data[0] == (fa::kErrMismatch << 16 | oldest);
  if (bits == 1 ? checkOnly.status != fa::kDone || planned.status != fa::kDone : !stopped) {
    env.abort("scenario: the roll-back should %s at slot 0x%04x", bits == 1 ? "not start" : "stop", oldest);
  }

  // Locate the head's high state bit and the bits of both upsets
  Location headValid = place::locateSlotBit(env, backdoor, head, kStateHigh);
  std::vector<Location> parityTargets = place::locateSlotUpset(env, backdoor, second, parityBit, bits);
  std::vector<Location> stateTargets = place::locateSlotUpset(env, backdoor, oldest, kStateHigh, bits);
  const Location& stateTarget = stateTargets[0];

  // Insert, and upset both copies as soon as the head turns valid
  env.reference.current().arm_insert_upset(1, parityBit, true);
  env.reference.current().arm_insert_upset(0, kStateHigh, true);
  env.host.push(fa::cmd_insert(rule));
  uint64_t waited = waitChange(env, backdoor, headValid, false, 200000);
  env.check(!backdoor.read(stateTarget), "slot 0x%04x is not pending when the head turns valid", oldest);
  flipAll(backdoor, parityTargets);
  flipAll(backdoor, stateTargets);
  env.progress("head valid after %llu cycles, slots 0x%04x and 0x%04x upset", (unsigned long long)waited, second,
               oldest);
  if (bits == 1) {
    env.host.drain();
    const fa::Completion& completion = env.host.history().back();
    env.check(completion.status == fa::kDone, "insert over two corrected copies: %s",
              fa::to_string(completion).c_str());
  } else {
    upset::expectInsertError(env, fa::kErrMismatch, oldest);
  }
  env.tick(300);
  keys.stop();

  // The copies ahead of the oldest cleared, the oldest left, the entry free, the checker released
  place::checkTables(env, "after the roll-back", {rule.number, covered.cover.number, covered.neighbour.number});
  upset::readBuckets(env, plain.copy_addresses);
  place::readRanges(env);
  env.host.run(fa::cmd_raw_dir_read(rule.number));
}

TB_TEST(t_upset_rollback_mismatch, 605) { rollbackUpsets(env, 2); }

TB_TEST(t_upset_rollback_corrected, 926) { rollbackUpsets(env, 1); }

TB_TEST(t_upset_next_move_resident, 603) { sweepNextMove(env, false, 2, 8); }

TB_TEST(t_upset_next_move_resident_corrected, 927) { sweepNextMove(env, false, 1, 8); }

// The four-move chain with the resident of the second move upset as soon as the first move is
// written. The path stops at that move, and the bucket the first mover left is written without it.
void nextMoveChain(Env& env, unsigned bits) {
  startBanks(env, bits);
  place::KeyPool keys(env);
  place::BankBackdoor backdoor;
  if (!backdoor.attach(env)) env.abort("no bank macro memory is visible to the testbench");

  place::Layout layout(env, 0, fa::kIpv4, chain::kAnchor, chain::kAnchor);
  chain::Chain built = chain::buildChain(layout, false);
  fa::Rule incoming = layout.rule(10, chain::kA0, chain::kB0, 33);
  fa::InsertTrace path = trial(layout.model(), incoming);
  if (path.status != fa::kDone || path.moves.size() != 4 || path.where != fa::InsertWhere::kPartition) {
    env.abort("scenario: the new copy should take four moves (%s)", traceText(path).c_str());
  }
  unsigned farSlot = path.moves[0].to;
  unsigned nextSlot = path.moves[1].from;
  unsigned nextRule = path.moves[1].rule;
  const unsigned upsetBit = 5;

  // The first move stays, the second is abandoned and the rule goes to the TCAM
  fa::Model upset = layout.model();
  upset.arm_move_upset(1, nextSlot, upsetBit);
  upset.execute(fa::cmd_insert(incoming));
  fa::InsertTrace expected = upset.last_insert();
  env.progress("upset on the model: %s", traceText(expected).c_str());
  if (bits == 1) {
    env.check(expected.where == fa::InsertWhere::kPartition && expected.abandoned_paths == 0 &&
                  expected.total_moves == 4,
              "scenario: a corrected mover should leave the path as planned");
  } else {
    env.check(expected.where == fa::InsertWhere::kTcam && expected.abandoned_paths == 1 && expected.total_moves == 1 &&
                  expected.moves[0].rule == built.movers.front(),
              "scenario: one move should stay and the rule should go to the TCAM");
  }

  // Locate the far end's rule bit and the bit to upset while both slots are empty
  unsigned farRule = path.moves[0].rule;
  Location farLocation = place::locateSlotBit(env, backdoor, farSlot, ruleBit(farRule, 0));
  std::vector<Location> nextLocations = place::locateSlotUpset(env, backdoor, nextSlot, upsetBit, bits);

  // Replay with keys on every rule but the one to be upset
  std::vector<fa::Key> pool;
  for (const fa::Rule& rule : layout.rules()) {
    if (rule.number == nextRule) continue;
    std::vector<fa::Key> some = place::hitsOf(env, rule, 4);
    pool.insert(pool.end(), some.begin(), some.end());
  }
  keys.set(pool);
  keys.start(KeyMode::kGaps);
  layout.replay(env, "next move");
  chain::readChain(env, 0);

  // Insert at full rate, and upset the second mover as soon as the far end is written
  keys.add(place::hitsOf(env, incoming, 8));
  keys.start(KeyMode::kFull);
  env.reference.current().arm_move_upset(1, nextSlot, upsetBit);
  env.host.push(fa::cmd_insert(incoming));
  fa::InsertTrace trace = env.reference.current().last_insert();
  uint64_t waited = waitChange(env, backdoor, farLocation, false, 100000);
  flipAll(backdoor, nextLocations);
  env.progress("far end written after %llu cycles, slot 0x%04x of rule %u upset", (unsigned long long)waited,
               nextSlot, nextRule);
  env.host.drain();
  env.progress("rule %u: %s, completion %s", incoming.number, traceText(trace).c_str(),
               fa::to_string(env.host.history().back()).c_str());
  env.tick(400);
  keys.stop();

  std::vector<unsigned> numbers;
  for (const fa::Rule& rule : layout.rules()) numbers.push_back(rule.number);
  numbers.push_back(incoming.number);
  place::checkTables(env, "after the abandoned path", numbers);
  chain::readChain(env, 0);
}

TB_TEST(t_upset_next_move_chain, 606) { nextMoveChain(env, 2); }

TB_TEST(t_upset_next_move_chain_corrected, 928) { nextMoveChain(env, 1); }

TB_TEST(t_upset_next_move_full, 604) { sweepNextMove(env, true, 2, 16); }

TB_TEST(t_upset_next_move_full_corrected, 929) { sweepNextMove(env, true, 1, 8); }

}  // namespace
}  // namespace tb
