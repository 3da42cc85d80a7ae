// ECC corner tests

#include "Vfa_acl_top.h"
#include "ecc.h"

namespace tb {
namespace {

// Rules in distinct buckets of partition 0, two candidate buckets each from the given base
std::vector<fa::Rule> spreadRules(unsigned first, unsigned count, unsigned base, unsigned actionBase) {
  std::vector<fa::Rule> rules;
  for (unsigned i = 0; i < count; ++i) {
    rules.push_back(ecc::ipv4At(first + i, actionBase + i, place::gatheredFor(base + 2 * i, base + 2 * i + 1)));
  }
  return rules;
}

std::vector<fa::Key> oneHitEach(Env& env, const std::vector<fa::Rule>& rules) {
  std::vector<fa::Key> keys;
  for (const fa::Rule& rule : rules) keys.push_back(place::hitsOf(env, rule, 1).front());
  return keys;
}

// Run the keys at full rate and write one ECC_STATUS clear a given number of cycles after the
// first key is offered. Returns the index of the slot whose event the register holds afterwards,
// or the number of slots when it holds none.
unsigned sweepPoint(Env& env, const std::vector<fa::Key>& keys, const std::vector<unsigned>& addresses,
                    bool uncorrectable, unsigned offset) {
  auto list = std::make_shared<std::vector<fa::Key>>(keys);
  auto next = std::make_shared<size_t>(0);
  env.keys.setSource([list, next]() { return (*list)[(*next)++ % list->size()]; });
  KeyTraffic full;
  full.mode = KeyMode::kFull;
  env.keys.setTraffic(full);
  env.keys.setBudget(keys.size());
  env.tick(offset);
  env.apb.write(reg::kEccStatus, uncorrectable ? reg::kEccUncValid : reg::kEccCorValid);
  waitResults(env);
  env.tick(4 * kLatency);
  uint32_t address = env.apb.read(uncorrectable ? reg::kUncAddr : reg::kCorAddr);
  uint32_t status = env.apb.read(reg::kEccStatus);
  if (!(status & (uncorrectable ? reg::kEccUncValid : reg::kEccCorValid))) return unsigned(addresses.size());
  for (size_t i = 0; i < addresses.size(); ++i) {
    if ((address & 0x1fff) == addresses[i]) return unsigned(i);
  }
  env.fail("%s address 0x%08x names no slot of the sweep", uncorrectable ? "UNC_ADDR" : "COR_ADDR", address);
  return unsigned(addresses.size());
}

// Record a sweep point on the model by the recording rule: the events before the clear, the
// clear, then the first event that the register holds and those after it. Key i hits slot i
// modulo the slot count, so the first kept key is the next one at or after the previous sweep
// point's that hits the kept slot.
void recordSweepPoint(Env& env, const std::vector<fa::Key>& keys, unsigned slots, unsigned kept,
                      unsigned& previous, bool uncorrectable, unsigned offset) {
  fa::Model& model = env.reference.current();
  unsigned first = unsigned(keys.size());
  if (kept < slots) {
    first = previous;
    while (first % slots != kept) ++first;
    previous = first;
  }
  for (unsigned i = 0; i < keys.size(); ++i) {
    if (i == first) model.clear_ecc_status(uncorrectable, !uncorrectable);
    fa::Outcome outcome = model.lookup(keys[i]);
    model.record_uncorrectable(outcome.unc);
    model.record_corrected(outcome.cor);
    if (outcome.posts.bucket_valid || outcome.posts.action_valid) model.post_fixes(outcome.posts);
  }
  if (first == keys.size()) model.clear_ecc_status(uncorrectable, !uncorrectable);
  env.progress("%s clear at offset %u: the register keeps the event of slot %u", uncorrectable ? "UNC" : "COR",
               offset, kept);
  env.host.checkEcc(model, uncorrectable ? "after an UNC clear sweep point" : "after a COR clear sweep point");
}

// Sweep the clear over the offsets, and check that each offset one cycle later keeps the event
// of the next slot once the stream has started and until it ends
void sweepClear(Env& env, const std::vector<fa::Key>& keys, const std::vector<unsigned>& addresses,
                bool uncorrectable) {
  unsigned slots = unsigned(addresses.size());
  std::vector<unsigned> kept;
  unsigned previous = 0;
  for (unsigned offset = 10; offset < 50; ++offset) {
    kept.push_back(sweepPoint(env, keys, addresses, uncorrectable, offset));
    recordSweepPoint(env, keys, slots, kept.back(), previous, uncorrectable, offset);
  }
  size_t begin = 0;
  while (begin + 1 < kept.size() && kept[begin] == 0 && kept[begin + 1] == 0) ++begin;
  size_t end = kept.size();
  while (end > begin && kept[end - 1] == slots) --end;
  unsigned steps = 0;
  for (size_t i = begin + 1; i < end; ++i) {
    ++steps;
    env.check(kept[i] == (kept[i - 1] + 1) % slots, "one cycle later the register keeps slot %u after slot %u",
              kept[i], kept[i - 1]);
  }
  env.check(steps >= 8 && end < kept.size(), "only %u sweep points fell inside the stream", steps);
}

}  // namespace

TB_TEST(t_ecc_scrub_corners, 815) {
  ecc::setUp(env);

  // Plant a corrected slot in two banks of one bucket index
  std::vector<unsigned> twoBanks = {fa::slot_address(2, 50, 0), fa::slot_address(5, 50, 3)};
  for (unsigned address : twoBanks) ecc::flipSlotBits(env, address, {ecc::coveredSlotBit(env.rng())});

  // Plant a corrected and an uncorrectable slot in one bucket
  unsigned single = fa::slot_address(3, 90, 0);
  unsigned twice = fa::slot_address(3, 90, 2);
  ecc::flipSlotBits(env, single, {ecc::coveredSlotBit(env.rng())});
  ecc::flipSlotBits(env, twice, {env.rng().below(128), 128 + env.rng().below(122)});
  fa::SlotBits kept = env.reference.current().slot_at(twice);
  env.host.clearEcc(true, true);
  env.progress("planted bucket 50 in banks 2 and 5, and bucket 90 of bank 3 with a corrected and an "
               "uncorrectable slot");

  // Scrub past a wrap of the counter pointer
  uint32_t position = env.apb.read(reg::kScrubPos);
  ecc::runScrub(env, fa::kNumRules + 64);
  uint32_t after = env.apb.read(reg::kScrubPos);
  env.progress("SCRUB_POS 0x%08x before and 0x%08x after", position, after);

  // Compare the repaired buckets by raw reads
  const fa::Model& model = env.reference.current();
  for (unsigned address : twoBanks) {
    env.check(model.slot_status_at(address) == fa::kEccClean, "the model keeps slot 0x%04x corrected", address);
    place::readBucket(env, ecc::bankOf(address), ecc::bucketOf(address));
  }
  env.check(model.slot_status_at(single) == fa::kEccClean, "the model keeps slot 0x%04x corrected", single);
  env.check(model.slot_at(twice) == kept, "the model changed uncorrectable slot 0x%04x", twice);
  place::readBucket(env, 3, 90);
}

TB_TEST(t_ecc_encoded_keep, 816) {
  ecc::setUp(env);
  fa::Rule rule = ecc::ipv4At(720, 7, 0x3456);
  unsigned address = ecc::insertAt(env, rule);
  unsigned bank = ecc::bankOf(address);
  unsigned bucket = ecc::bucketOf(address);
  unsigned other = fa::slot_address(bank, bucket, (address & 3) ^ 1);
  unsigned third = fa::slot_address(bank, bucket, (address & 3) ^ 2);

  // Make one slot uncorrectable and another corrected
  ecc::flipSlotBits(env, other, {env.rng().below(128), 128 + env.rng().below(122)});
  ecc::flipSlotBits(env, third, {ecc::coveredSlotBit(env.rng())});
  fa::SlotBits kept = env.reference.current().slot_at(other);
  env.host.clearEcc(true, true);
  env.progress("slot 0x%04x uncorrectable and 0x%04x corrected beside rule 720 at 0x%04x", other, third, address);

  // Write the first word of the rule's slot in encoded mode
  fa::Completion done =
      env.host.run(fa::cmd_raw_slot_write(address, 0, word128(0x0123456789abcdefull, 0x0a003456ull), false));
  env.check(done.status == fa::kDone, "encoded write gave %s", fa::status_name(done.status));

  // Check by raw reads that the uncorrectable slot kept its bits
  const fa::Model& model = env.reference.current();
  env.check(model.slot_at(other) == kept, "the model changed uncorrectable slot 0x%04x", other);
  place::readBucket(env, bank, bucket);
  env.host.checkEcc(model, "after the encoded writes");
}

TB_TEST(t_ecc_hard_pair, 817) {
  ecc::setUp(env);
  fa::Rule rule = ecc::ipv4At(730, 21, 0x5a5a);
  unsigned address = ecc::insertAt(env, rule);
  fa::Key key = place::hitsOf(env, rule, 1).front();
  fa::Model& model = env.reference.current();

  // Repair a corrected slot and action word by one key
  ecc::flipSlotBits(env, address, {ecc::coveredSlotBit(env.rng())});
  ecc::flipActionBits(env, 21, {env.rng().below(fa::kActionWordW)});
  fa::Outcome first = ecc::sendChecked(env, key, "first key");
  env.check(first.posts.bucket_valid && first.posts.action_valid, "the first key posts no bucket and action fix");
  place::readBucket(env, ecc::bankOf(address), ecc::bucketOf(address));
  env.host.run(fa::cmd_read_action(21));

  // Plant both again, so that the next key finds two repaired words in the pass
  ecc::flipSlotBits(env, address, {ecc::coveredSlotBit(env.rng())});
  ecc::flipActionBits(env, 21, {env.rng().below(fa::kActionWordW)});
  uint32_t hard = model.hard_count();
  ecc::sendChecked(env, key, "second key");
  env.progress("HARD_COUNT %u, HARD_ADDR 0x%08x", env.apb.read(reg::kHardCount), env.apb.read(reg::kHardAddr));
  env.check(model.hard_count() == hard + 2, "the model counts %u hard errors for the second key, expected 2",
            model.hard_count() - hard);
}

namespace {

// Compare IRQ_STATUS.HARD_ERROR and irq_o with the model, then clear the bit on both
void checkHardIrq(Env& env, const char* what) {
  fa::Model& model = env.reference.current();
  bool expected = (model.irq_events() & fa::kIrqEventHardError) != 0;
  bool seen = (env.apb.read(reg::kIrqStatus) & reg::kIrqHardError) != 0;
  env.tick(2);
  bool line = env.dut().irq_o;
  env.progress("%s: IRQ_STATUS.HARD_ERROR %u, irq_o %u, model %u", what, seen, line, expected);
  env.check(seen == expected, "%s: IRQ_STATUS.HARD_ERROR is %u, expected %u", what, seen, expected);
  env.check(line == expected, "%s: irq_o is %u with only HARD_ERROR enabled, expected %u", what, line, expected);
  env.apb.write(reg::kIrqStatus, reg::kIrqHardError);
  model.clear_irq_events(fa::kIrqEventHardError);
}

}  // namespace

TB_TEST(t_ecc_hard_order, 964) {
  ecc::setUp(env);
  env.apb.write(reg::kIrqStatus, reg::kIrqAll);
  env.apb.write(reg::kIrqEnable, reg::kIrqHardError);
  fa::Model& model = env.reference.current();

  // Run an IPv4 rule in partition 0 and an IPv6 rule in partition 1, so that the bucket of the
  // second names other banks than the first
  std::vector<fa::Rule> rules = {ecc::ipv4At(750, 33, 0x4c21), ecc::ipv6At(751, 34, 0x17e5)};
  for (const fa::Rule& rule : rules) {
    unsigned address = ecc::insertAt(env, rule);
    fa::Key key = place::hitsOf(env, rule, 1).front();
    env.progress("rule %u at slot 0x%04x, action %u", rule.number, address, rule.action);

    // Repair a corrected slot and action word by one key
    ecc::flipSlotBits(env, address, {ecc::coveredSlotBit(env.rng())});
    ecc::flipActionBits(env, rule.action, {env.rng().below(fa::kActionWordW)});
    uint32_t hard = model.hard_count();
    fa::Outcome first = ecc::sendChecked(env, key, "key that repairs");
    env.check(first.posts.bucket_valid && first.posts.action_valid, "the first key posts no bucket and action fix");
    env.check(model.hard_count() == hard, "the model records a hard error for the first key");
    checkHardIrq(env, "after the repairs");

    // Plant both again, so that one lookup meets two hard errors
    ecc::flipSlotBits(env, address, {ecc::coveredSlotBit(env.rng())});
    ecc::flipActionBits(env, rule.action, {env.rng().below(fa::kActionWordW)});
    ecc::sendChecked(env, key, "key on two hard errors");
    uint32_t count = env.apb.read(reg::kHardCount);
    uint32_t last = env.apb.read(reg::kHardAddr);
    env.progress("HARD_COUNT %u (model %u), HARD_ADDR 0x%08x (model 0x%08x)", count, model.hard_count(), last,
                 model.hard_addr());

    // The bucket is recorded first, so the action word is the one left in HARD_ADDR
    env.check(model.hard_count() == hard + 2, "the model counts %u hard errors for one lookup, expected 2",
              model.hard_count() - hard);
    env.check(model.hard_addr() >> 31 && (model.hard_addr() & 0x7ff) == rule.action,
              "the model leaves HARD_ADDR 0x%08x, not action word %u", model.hard_addr(), rule.action);
    checkHardIrq(env, "after the hard errors");

    // Send the key once more, which is dropped without a record
    ecc::sendChecked(env, key, "key after the hard errors");
    checkHardIrq(env, "after a repeat");
    place::readBucket(env, ecc::bankOf(address), ecc::bucketOf(address));
  }
  env.apb.write(reg::kIrqEnable, 0);
}

TB_TEST(t_ecc_drop_pair, 818) {
  ecc::setUp(env);
  std::vector<fa::Rule> rules = spreadRules(740, 24, 20, 1);
  std::vector<unsigned> addresses;
  for (const fa::Rule& rule : rules) addresses.push_back(ecc::insertAt(env, rule));
  place::BankBackdoor backdoor;
  if (!backdoor.attach(env)) env.abort("no bank macro backdoor");

  // Plant a corrected slot under every rule and a corrected action word under the last twelve
  std::vector<place::BankBackdoor::Location> cells;
  std::vector<bool> planted;
  for (unsigned address : addresses) {
    cells.push_back(ecc::plantTracked(env, backdoor, address, 1 + env.rng().below(31)));
    planted.push_back(backdoor.read(cells.back()));
  }
  std::vector<unsigned> actions;
  for (size_t i = 12; i < rules.size(); ++i) {
    actions.push_back(rules[i].action);
    ecc::flipActionBits(env, rules[i].action, {env.rng().below(fa::kActionWordW)});
  }
  std::vector<fa::Key> burst = oneHitEach(env, rules);
  env.host.clearEcc(true, true);
  env.results.keepResults(true);
  ecc::sendFull(env, burst);
  ecc::settleFixes(env, 3000);
  ecc::checkLinear(env, rules, "burst over corrected slots and action words");

  // Match the unfixed buckets with dropped posts, and the rest of FIX_DROPS with action posts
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
  uint32_t drops = env.apb.read(reg::kFixDrops);
  env.progress("%u of %zu buckets unfixed, FIX_DROPS %u", unfixed, addresses.size(), drops);
  env.check(drops >= unfixed && drops - unfixed <= actions.size(), "FIX_DROPS %u with %u buckets unfixed", drops,
            unfixed);
  env.check(drops > unfixed && unfixed > 0, "no bucket post and action post were both dropped");

  // Count the rest of FIX_DROPS as action posts, rewrite the action words, and compare
  for (unsigned i = unfixed; i < drops; ++i) model.drop_fix();
  for (unsigned index : actions) env.host.run(fa::cmd_write_action(index, action(true, index)));
  env.host.checkEcc(model, "after the burst");
  for (unsigned address : addresses) place::readBucket(env, ecc::bankOf(address), ecc::bucketOf(address));
}

TB_TEST(t_ecc_action_clean, 819) {
  ecc::setUp(env);
  std::vector<fa::Rule> rules = spreadRules(760, 7, 100, 1);
  fa::Rule target = ecc::ipv4At(770, 30, place::gatheredFor(130, 131));
  fa::Rule quiet = ecc::ipv4At(771, 31, place::gatheredFor(140, 141));
  std::vector<unsigned> addresses;
  for (const fa::Rule& rule : rules) addresses.push_back(ecc::insertAt(env, rule));
  ecc::insertAt(env, target);
  ecc::insertAt(env, quiet);

  // Queue seven bucket fixes ahead of an action fix
  for (unsigned address : addresses) ecc::flipSlotBits(env, address, {ecc::coveredSlotBit(env.rng())});
  ecc::flipActionBits(env, 30, {env.rng().below(fa::kActionWordW)});
  std::vector<fa::Key> burst = oneHitEach(env, rules);
  burst.push_back(place::hitsOf(env, target, 1).front());
  fa::Key filler = place::hitsOf(env, quiet, 1).front();
  env.host.clearEcc(true, true);
  fa::Model& model = env.reference.current();
  fa::Model before = model;

  // Keep full key load, which leaves the fixes only the guard slots, and rewrite the action
  // word while its fix waits
  auto list = std::make_shared<std::vector<fa::Key>>(burst);
  auto next = std::make_shared<size_t>(0);
  env.keys.setSource([list, next, filler]() { return *next < list->size() ? (*list)[(*next)++] : filler; });
  KeyTraffic full;
  full.mode = KeyMode::kFull;
  env.keys.setTraffic(full);
  env.keys.setBudget(4000);
  env.tick(2 * kLatency);
  fa::Action written = action(true, 44, 5);
  env.host.push(fa::cmd_write_action(30, written));
  waitResults(env);
  ecc::settleFixes(env, 2000);

  // Record the burst's events on the state before the write, and its fixes after it
  std::vector<fa::FixPosts> posts;
  for (const fa::Key& key : burst) {
    fa::Outcome outcome = before.lookup(key);
    model.record_corrected(outcome.cor);
    model.record_uncorrectable(outcome.unc);
    posts.push_back(outcome.posts);
  }
  for (const fa::FixPosts& post : posts) model.post_fixes(post);
  env.check(model.action_word_at(30) == fa::action_word(written), "the model lost the written action word");
  fa::Completion word = env.host.run(fa::cmd_read_action(30));
  env.check(!word.corrected && !word.uncorrectable, "action word 30 flags %u %u after the write", word.corrected,
            word.uncorrectable);
  for (unsigned address : addresses) place::readBucket(env, ecc::bankOf(address), ecc::bucketOf(address));
  env.host.checkEcc(model, "after the action fix");
}

TB_TEST(t_ecc_clear_race, 820) {
  ecc::setUp(env);
  std::vector<fa::Rule> rules = spreadRules(780, 24, 150, 1);
  std::vector<unsigned> addresses;
  for (const fa::Rule& rule : rules) addresses.push_back(ecc::insertAt(env, rule));
  std::vector<fa::Key> keys = oneHitEach(env, rules);

  // Make every slot uncorrectable by two check bits, which leave the rule's fields as they are,
  // so that every key records one event and posts no fix
  for (unsigned address : addresses) ecc::flipSlotBits(env, address, {311, 316});
  env.host.clearEcc(true, true);
  sweepClear(env, keys, addresses, true);

  // Make four corrected slots hard errors, whose later posts are dropped, so that every key on
  // them records one corrected event
  std::vector<fa::Rule> hot = spreadRules(810, 4, 20, 40);
  std::vector<unsigned> hotAddresses;
  for (const fa::Rule& rule : hot) hotAddresses.push_back(ecc::insertAt(env, rule));
  std::vector<fa::Key> hotKeys = oneHitEach(env, hot);
  for (size_t i = 0; i < hot.size(); ++i) {
    for (unsigned round = 0; round < 2; ++round) {
      ecc::flipSlotBits(env, hotAddresses[i], {ecc::coveredSlotBit(env.rng())});
      ecc::sendChecked(env, hotKeys[i], round == 0 ? "repair of a hot slot" : "hard error of a hot slot");
    }
  }
  env.check(env.reference.current().hard_count() == hot.size(), "the model counts %u hard errors, expected %zu",
            env.reference.current().hard_count(), hot.size());
  std::vector<fa::Key> stream;
  for (unsigned i = 0; i < 32; ++i) stream.push_back(hotKeys[i % hot.size()]);
  env.host.clearEcc(true, true);
  sweepClear(env, stream, hotAddresses, false);
}

}  // namespace tb
