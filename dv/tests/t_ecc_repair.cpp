// ECC repair tests

#include "Vfa_acl_top.h"
#include "ecc.h"

namespace tb {
namespace {

// Bound of a simple command at full key load, from the design guide: the bound of the other
// opcodes, one fix (a read and a write of each of the eight banks, 90 cycles an operation) and
// one walk step (one directory request, 32 cycles)
constexpr uint64_t kOtherBound = 4308 + 16 * 90 + 32;

std::vector<fa::Key> hitsOfAll(Env& env, const std::vector<fa::Rule>& rules, unsigned each) {
  std::vector<fa::Key> keys;
  for (const fa::Rule& rule : rules) {
    std::vector<fa::Key> some = place::hitsOf(env, rule, each);
    keys.insert(keys.end(), some.begin(), some.end());
  }
  return keys;
}

void readSlotBuckets(Env& env, const std::vector<unsigned>& addresses) {
  for (unsigned address : addresses) place::readBucket(env, ecc::bankOf(address), ecc::bucketOf(address));
}

}  // namespace

TB_TEST(t_ecc_scrub_repair, 805) {
  ecc::setUp(env);
  for (unsigned i = 0; i < 8; ++i) ecc::insertAt(env, ecc::ipv4At(300 + i, 1 + i, 0x7000 + 0x111 * i));

  // Plant single errors in six banks and two-bit errors in two, all in the first pass
  std::vector<unsigned> singles;
  std::vector<unsigned> doubles;
  for (unsigned bank = 0; bank < 6; ++bank) {
    unsigned address = fa::slot_address(bank, 16 + 40 * bank, bank % 4);
    ecc::flipSlotBits(env, address, {ecc::coveredSlotBit(env.rng())});
    singles.push_back(address);
  }
  for (unsigned bank = 6; bank < 8; ++bank) {
    unsigned address = fa::slot_address(bank, 36 + 100 * (bank - 6), 1);
    ecc::flipSlotBits(env, address, {env.rng().below(128), 128 + env.rng().below(122)});
    doubles.push_back(address);
  }
  std::vector<fa::SlotBits> planted;
  for (unsigned address : doubles) planted.push_back(env.reference.current().slot_at(address));

  // Plant errors in action words and counter pairs of the same pass
  ecc::flipActionBits(env, 30, {env.rng().below(fa::kActionWordW)});
  ecc::flipActionBits(env, 150, {env.rng().below(fa::kActionWordW)});
  ecc::flipActionBits(env, 90, {3, 33});
  fa::CounterWords counts = fa::encode_counter({1000, 64000, false, false, false});
  ecc::writeCounterRaw(env, 70, ecc::flippedCounter(counts, {env.rng().below(73)}));
  ecc::writeCounterRaw(env, 200, ecc::flippedCounter(counts, {73 + env.rng().below(74)}));
  ecc::writeCounterRaw(env, 120, ecc::flippedCounter(counts, {5, 40}));
  env.progress("planted 6 single and 2 double slot errors, 3 action words and 3 counter pairs");
  env.host.clearEcc(true, true);
  env.host.checkEcc(env.reference.current(), "before the scrub");

  // Scrub one pass, which fixes the single errors
  ecc::runScrub(env, fa::kNumBuckets);
  const fa::Model& model = env.reference.current();
  for (unsigned address : singles) {
    env.check(model.slot_status_at(address) == fa::kEccClean, "the model keeps slot 0x%04x corrected", address);
  }
  for (size_t i = 0; i < doubles.size(); ++i) {
    env.check(model.slot_at(doubles[i]) == planted[i], "the model changed uncorrectable slot 0x%04x", doubles[i]);
  }
  readSlotBuckets(env, singles);
  readSlotBuckets(env, doubles);
  for (unsigned index : {30u, 90u, 150u}) {
    fa::Completion word = env.host.run(fa::cmd_read_action(index));
    env.check(word.uncorrectable == (index == 90) && !word.corrected, "action word %u after the pass: flags %u %u",
              index, word.corrected, word.uncorrectable);
  }
  for (unsigned rule : {70u, 120u, 200u}) {
    env.host.run(fa::cmd_raw_cnt_read(rule, false));
    env.host.run(fa::cmd_raw_cnt_read(rule, true));
    fa::Completion pair = env.host.run(fa::cmd_read_counter(rule, false));
    env.check(pair.uncorrectable == (rule == 120), "counter pair %u after the pass: UNCORRECTABLE %u", rule,
              pair.uncorrectable);
  }

  // Scrub the next pass, which reports the uncorrectable slots again
  ecc::runScrub(env, fa::kNumBuckets);
  readSlotBuckets(env, doubles);
}

TB_TEST(t_ecc_fix_race, 806) {
  env.startUp();
  place::writeActions(env);
  setupPartition(env, 0, fa::kIpv4, positionsFrom(kPosLane0));

  // Build two full buckets that a new rule enters only by a move, and one rule in each of two
  // more buckets. Each phase uses buckets of its own, because a bucket fixed twice in one scrub
  // pass is a hard error.
  constexpr unsigned kBucketA = 10;
  constexpr unsigned kBucketB = 20;
  constexpr unsigned kBucketC = 30;
  constexpr unsigned kBucketD = 31;
  place::Layout layout(env, 0, fa::kIpv4, 200, 201);
  for (unsigned i = 0; i < 4; ++i) layout.put(kBucketA, 21 + i, 0);
  for (unsigned i = 0; i < 4; ++i) layout.put(11 + i, kBucketB, 1);
  fa::Rule deleted = layout.put(kBucketC, 40, 0);
  fa::Rule modified = layout.put(kBucketD, 41, 0);
  layout.replay(env, "race layout");
  std::vector<fa::Rule> rules = layout.rules();
  fa::Rule mover = layout.rule(900, kBucketA, kBucketB);
  fa::Model trial = env.reference.current();
  trial.execute(fa::cmd_insert(mover));
  if (trial.last_insert().total_moves == 0) env.abort("the insert of rule 900 makes no move");

  place::KeyPool pool(env);
  for (unsigned phase = 0; phase < 3; ++phase) {
    // Flip a bit in every valid slot of the buckets that the command writes
    std::vector<std::pair<unsigned, unsigned>> buckets;
    if (phase == 0) buckets = {{0, kBucketA}, {1, kBucketB}};
    if (phase == 1) buckets = {{0, kBucketC}};
    if (phase == 2) buckets = {{0, kBucketD}};
    for (const auto& bucket : buckets) {
      for (unsigned slot = 0; slot < fa::kSlotsPerBucket; ++slot) {
        unsigned address = fa::slot_address(bucket.first, bucket.second, slot);
        if (fa::Slot::unpack(env.reference.current().slot_at(address)).state == fa::kValid) {
          ecc::flipSlotBits(env, address, {env.rng().below(32)});
        }
      }
    }

    // Post fixes of those buckets by hits while the command runs
    // Keep the keys running until one has met a corrected slot, since the pool's order is random
    uint32_t before = env.apb.read(reg::kCorCount);
    uint32_t corrected = 0;
    pool.set(hitsOfAll(env, rules, 8));
    pool.start(KeyMode::kFull);
    for (unsigned wait = 0; wait < 50 && corrected == 0; ++wait) {
      env.tick(2 * kLatency);
      corrected = env.apb.read(reg::kCorCount) - before;
    }
    const char* name = phase == 0 ? "insert with a move" : phase == 1 ? "delete" : "modify action";
    env.progress("%s pushed after %u corrected events", name, corrected);
    env.check(corrected > 0, "%s: no key found a corrected slot before the push", name);
    if (phase == 0) {
      fa::InsertTrace trace = place::insert(env, mover);
      env.progress("%s", place::traceText(trace).c_str());
      rules.push_back(mover);
    } else if (phase == 1) {
      env.check(place::remove(env, deleted.number) == fa::kDone, "delete of rule %u failed", deleted.number);
      for (size_t i = 0; i < rules.size(); ++i) {
        if (rules[i].number == deleted.number) rules.erase(rules.begin() + long(i));
      }
    } else {
      env.check(place::modify(env, modified.number, 55) == fa::kDone, "modify of rule %u failed", modified.number);
      for (fa::Rule& rule : rules) {
        if (rule.number == modified.number) rule.action = 55;
      }
    }
    env.tick(300);
    pool.stop();
    ecc::settleFixes(env);

    // Compare every bucket with the model, which brings back no copy
    for (const auto& bucket : buckets) env.reference.current().fix_bucket(0xff, bucket.second);
    for (const auto& bucket : buckets) place::readBucket(env, bucket.first, bucket.second);
    for (unsigned bucket = 21; bucket < 25; ++bucket) place::readBucket(env, 1, bucket);
    for (unsigned bucket = 11; bucket < 15; ++bucket) place::readBucket(env, 0, bucket);
    env.check(env.apb.read(reg::kHardCount) == 0 && env.apb.read(reg::kFixDrops) == 0,
              "%s: HARD_COUNT %u and FIX_DROPS %u", name, env.apb.read(reg::kHardCount),
              env.apb.read(reg::kFixDrops));
    env.check(phase == 0 || slotsOfRule(env.reference.current(), deleted.number).empty(),
              "the model keeps a copy of the deleted rule");
    env.results.keepResults(true);
    ecc::sendFull(env, hitsOfAll(env, rules, 20));
    ecc::checkLinear(env, rules, name);
  }
}

TB_TEST(t_ecc_stuck_bit, 807) {
  ecc::setUp(env);
  std::vector<fa::Rule> rules;
  for (unsigned i = 0; i < 40; ++i) rules.push_back(ecc::ipv4At(400 + i, 1 + i, 0x8000 + 0x31 * i));
  for (const fa::Rule& rule : rules) ecc::insertAt(env, rule);
  unsigned address = env.reference.current().copies_of(400).front().addr;
  auto backdoor = std::make_shared<place::BankBackdoor>();
  if (!backdoor->attach(env)) env.abort("no bank macro backdoor");

  // Stick a bit of the hot rule's slot. The key source plants it again after every write of its
  // cell.
  const unsigned stuckBit = 7;
  place::BankBackdoor::Location cell = ecc::plantTracked(env, *backdoor, address, stuckBit);
  const bool stuck = backdoor->read(cell);
  env.progress("slot 0x%04x bit %u stuck in macro %u row %u bit %u", address, stuckBit, cell.memory, cell.row,
               cell.bit);
  std::vector<fa::Key> hot = place::hitsOf(env, rules[0], 64);
  std::vector<fa::Key> pool = hitsOfAll(env, rules, 4);
  pool.insert(pool.end(), hot.begin(), hot.end());
  auto keys = std::make_shared<std::vector<fa::Key>>(pool);
  Env* environment = &env;
  env.keys.setSource([keys, environment, backdoor, cell, stuck]() {
    if (backdoor->read(cell) != stuck) backdoor->flip(cell);
    return (*keys)[environment->rng().below(uint32_t(keys->size()))];
  });
  env.host.clearEcc(true, true);
  env.apb.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlWalkEn);
  env.apb.write(reg::kIrqStatus, reg::kIrqHardError);
  uint64_t walkStart = ecc::walkSteps(env);

  // Run full key load with a command stream
  KeyTraffic full;
  full.mode = KeyMode::kFull;
  env.keys.setTraffic(full);
  env.keys.setBudget(60000);
  env.apb.write(reg::kIrqEnable, reg::kIrqCpl);
  uint64_t worst = 0;
  unsigned commands = 0;
  while (env.keys.budget() > 0) {
    std::vector<fa::Command> choices = {fa::cmd_nop(), fa::cmd_read_action(1 + env.rng().below(63)),
                                        fa::cmd_raw_dir_read(400 + env.rng().below(40)),
                                        fa::cmd_raw_slot_read(fa::slot_address(3, env.rng().below(256), 0), 2),
                                        fa::cmd_write_action(100 + env.rng().below(100), action(true, 9))};
    env.host.push(choices[env.rng().below(uint32_t(choices.size()))]);
    uint64_t pushed = env.host.lastPushCycle();
    while (!env.dut().irq_o) {
      if (env.cycle() - pushed > 4 * kOtherBound) env.abort("a command did not complete in %llu cycles",
                                                           (unsigned long long)(4 * kOtherBound));
      env.tick();
    }
    worst = std::max(worst, env.cycle() - pushed);
    ++commands;
    env.host.drain();
    while (env.dut().irq_o) env.tick();
  }
  waitResults(env);
  env.progress("%u commands at full load, slowest %llu cycles, bound %llu", commands, (unsigned long long)worst,
               (unsigned long long)kOtherBound);
  env.check(worst <= kOtherBound, "a command took %llu cycles, above %llu", (unsigned long long)worst,
            (unsigned long long)kOtherBound);
  uint64_t walked = ecc::walkSteps(env) - walkStart;
  env.progress("the walk took %llu steps", (unsigned long long)walked);
  env.check(walked > 0, "WALK_STATUS did not move under full load");

  // Count one hard error in the pass. The first post is fixed and the next names a repaired
  // address.
  fa::Model& model = env.reference.current();
  fa::FixPosts posts = model.lookup(hot.front()).posts;
  auto hotPosts = [&]() {
    model.post_fixes(posts);
    if (model.slot_status_at(address) == fa::kEccClean) model.upset_slot(address, stuckBit);
    model.post_fixes(posts);
  };
  hotPosts();
  env.check(env.apb.read(reg::kHardCount) == 1 && env.apb.read(reg::kHardAddr) == model.hard_addr(),
            "HARD_COUNT %u HARD_ADDR 0x%08x, expected 1 and 0x%08x", env.apb.read(reg::kHardCount),
            env.apb.read(reg::kHardAddr), model.hard_addr());
  env.check(env.apb.read(reg::kIrqStatus) & reg::kIrqHardError, "IRQ_STATUS.HARD_ERROR clear");
  env.check(env.apb.read(reg::kFixDrops) == 0, "fix posts dropped");

  // Measure the throughput without commands
  uint32_t guards = env.apb.read(reg::kGuardCount);
  env.keys.clearStats();
  env.keys.setBudget(20000);
  waitResults(env);
  env.progress("%llu keys in %llu offered cycles without commands", (unsigned long long)env.keys.accepted(),
               (unsigned long long)env.keys.offeredCycles());
  env.check(env.keys.stallCycles() == 0 && env.apb.read(reg::kGuardCount) == guards,
            "%llu key cycles lost and %u guard slots taken without commands",
            (unsigned long long)env.keys.stallCycles(), env.apb.read(reg::kGuardCount) - guards);

  // Scrub with no keys, which fixes the cell once more and opens a new pass
  env.apb.write(reg::kCtrl, reg::kCtrlEnable);
  uint64_t walkedSteps = ecc::walkSteps(env) - walkStart;
  model.walk(unsigned(walkedSteps));
  uint64_t first = ecc::scrubReads(env);
  env.apb.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlScrubEn);
  while (ecc::scrubReads(env) < first + 2 * fa::kNumBuckets) {
    if (backdoor->read(cell) != stuck) backdoor->flip(cell);
    env.tick();
  }
  env.apb.write(reg::kCtrl, reg::kCtrlEnable);
  for (unsigned i = 0; i < 4 * kLatency; ++i) {
    if (backdoor->read(cell) != stuck) backdoor->flip(cell);
    env.tick();
  }
  uint64_t reads = ecc::scrubReads(env) - first;
  for (uint64_t i = 0; i < reads; ++i) {
    model.scrub(1);
    if (model.slot_status_at(address) == fa::kEccClean) model.upset_slot(address, stuckBit);
  }
  env.check(env.apb.read(reg::kHardCount) == model.hard_count(), "HARD_COUNT %u after the scrub, the model %u",
            env.apb.read(reg::kHardCount), model.hard_count());
  env.keys.setBudget(2000);
  waitResults(env);
  hotPosts();
  env.check(env.apb.read(reg::kHardCount) == model.hard_count() && model.hard_count() == 2,
            "HARD_COUNT %u in the second pass, the model %u", env.apb.read(reg::kHardCount), model.hard_count());
}

TB_TEST(t_ecc_fix_full, 808) {
  ecc::setUp(env);
  std::vector<fa::Rule> rules;
  for (unsigned i = 0; i < 12; ++i) {
    rules.push_back(ecc::ipv4At(500 + i, 1 + i, place::gatheredFor(16 * i + 3, 16 * i + 11)));
  }
  std::vector<unsigned> addresses;
  for (const fa::Rule& rule : rules) addresses.push_back(ecc::insertAt(env, rule));
  place::BankBackdoor backdoor;
  if (!backdoor.attach(env)) env.abort("no bank macro backdoor");

  // Hit twelve corrected slots back to back, so that the posts outrun the fixes
  std::vector<place::BankBackdoor::Location> cells;
  std::vector<bool> planted;
  for (unsigned address : addresses) {
    cells.push_back(ecc::plantTracked(env, backdoor, address, 1 + env.rng().below(31)));
    planted.push_back(backdoor.read(cells.back()));
  }
  std::vector<fa::Key> burst;
  for (const fa::Rule& rule : rules) burst.push_back(place::hitsOf(env, rule, 1).front());
  env.host.clearEcc(true, true);
  env.results.keepResults(true);
  ecc::sendFull(env, burst);
  ecc::settleFixes(env, 2000);
  ecc::checkLinear(env, rules, "burst over twelve corrected slots");

  // Match every unfixed bucket with a dropped post
  fa::Model& model = env.reference.current();
  for (const fa::Key& key : burst) model.record_corrected(model.lookup(key).cor);
  unsigned unfixed = 0;
  for (size_t i = 0; i < addresses.size(); ++i) {
    if (backdoor.read(cells[i]) == planted[i]) {
      ++unfixed;
      model.drop_fix();
    } else {
      model.fix_bucket(1u << ecc::bankOf(addresses[i]), ecc::bucketOf(addresses[i]));
    }
  }
  env.progress("%u of %zu buckets left unfixed, FIX_DROPS %u", unfixed, addresses.size(),
               env.apb.read(reg::kFixDrops));
  env.check(unfixed > 0, "every post was fixed, so the queue never filled");
  env.host.checkEcc(env.reference.current(), "after the burst");
  readSlotBuckets(env, addresses);

  // Fix the dropped buckets by scrub passes
  ecc::runScrub(env, 2 * fa::kNumBuckets);
  for (unsigned address : addresses) {
    env.check(model.slot_status_at(address) == fa::kEccClean, "slot 0x%04x not fixed by the scrub", address);
  }
  readSlotBuckets(env, addresses);
}

TB_TEST(t_ecc_cpl_full, 809) {
  ecc::setUp(env);
  fa::Rule rule = ecc::ipv4At(600, 33, 0xa123);
  fa::Rule linked = ecc::ipv4At(601, 34, 0xa456);
  unsigned address = ecc::insertAt(env, rule);
  unsigned linkAddress = ecc::insertAt(env, linked);
  place::BankBackdoor backdoor;
  if (!backdoor.attach(env)) env.abort("no bank macro backdoor");

  // Plant errors for the key and for the walk
  place::BankBackdoor::Location cell = ecc::plantTracked(env, backdoor, address, 9);
  bool planted = backdoor.read(cell);
  ecc::flipActionBits(env, 33, {12});
  ecc::flipDirectoryBits(env, 600, {4});
  ecc::flipLinkBits(env, linkAddress, {20});
  env.host.clearEcc(true, true);

  // Fill the completion queue and leave one command waiting behind it
  for (unsigned i = 0; i < kQueueDepth; ++i) env.host.push(fa::cmd_nop());
  env.host.push(fa::cmd_nop());
  env.tick(200);
  uint32_t status = env.host.readStatus();
  env.check(reg::cplqCount(status) == kQueueDepth && reg::cmdqCount(status) + ((status >> 1) & 1) >= 1,
            "STATUS 0x%08x, expected a full completion queue and a waiting command", status);
  env.progress("completion queue full, %u commands waiting", reg::cmdqCount(status));

  // Post fixes by a key and run the walk while the queue stays full
  fa::Key key = place::hitsOf(env, rule, 1).front();
  fa::Outcome outcome = env.reference.current().lookup(key);
  KeyTraffic gaps;
  gaps.mode = KeyMode::kGaps;
  sendKeys(env, {key}, gaps);
  uint64_t first = ecc::walkSteps(env);
  env.apb.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlWalkEn);
  env.tick(3000);
  env.check(backdoor.read(cell) != planted, "the slot was not fixed while the completion queue was full");
  env.progress("slot %s and %llu walk steps made while the completion queue is full",
               backdoor.read(cell) != planted ? "fixed" : "not fixed",
               (unsigned long long)(ecc::walkSteps(env) - first));
  env.check(ecc::walkSteps(env) > first, "the walk made %llu steps while the completion queue was full",
            (unsigned long long)(ecc::walkSteps(env) - first));

  // Let the walk pass the planted entry and link, then empty the queue and compare
  fa::Model& model = env.reference.current();
  uint64_t start = env.cycle();
  while (ecc::walkSteps(env) < first + fa::kNumRules) {
    if (env.cycle() - start > 40ull * fa::kNumRules) env.abort("the walk did not finish a pass");
    env.tick(256);
  }
  env.apb.write(reg::kCtrl, reg::kCtrlEnable);
  env.tick(100);
  env.progress("walk pass done with the completion queue still full");
  uint32_t cor = env.apb.read(reg::kCorCount);
  env.host.drain();
  ecc::recordLookups(env, {key});
  ecc::expectEvent(env, outcome.cor, fa::kSrcSlot, address, true, "slot and action word");
  model.walk(unsigned(ecc::walkSteps(env) - first));
  env.check(cor == model.cor_count(), "COR_COUNT %u with the queue full, the model %u", cor, model.cor_count());
  env.host.checkEcc(env.reference.current(), "after the full completion queue");
  place::readBucket(env, ecc::bankOf(address), ecc::bucketOf(address));
  fa::Completion word = env.host.run(fa::cmd_read_action(33));
  env.check(!word.corrected, "action word 33 not fixed");
  fa::Completion entry = env.host.run(fa::cmd_raw_dir_read(600));
  env.check(!entry.corrected, "directory entry 600 not fixed by the walk");
  fa::Completion link = env.host.run(fa::cmd_raw_link_read(linkAddress, false));
  env.check(!link.corrected, "link word of slot 0x%04x not fixed by the walk", linkAddress);
}

}  // namespace tb
