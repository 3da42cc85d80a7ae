// Hard-error burst

#include <algorithm>

#include "Vfa_acl_top.h"
#include "ecc.h"

namespace tb {
namespace {

// Rule with a stuck bit in its slot, its action word or both
struct Target {
  fa::Rule rule;
  unsigned address = 0;
  bool slotStuck = false;
  bool actionStuck = false;
  unsigned slotBit = 0;
  unsigned actionBit = 0;
  fa::Key key;
};

template <typename T>
void shuffle(Env& env, std::vector<T>& items) {
  for (size_t i = items.size(); i > 1; --i) std::swap(items[i - 1], items[env.rng().below(uint32_t(i))]);
}

unsigned listedAddresses(const std::vector<const Target*>& targets) {
  unsigned count = 0;
  for (const Target* target : targets) count += unsigned(target->slotStuck) + unsigned(target->actionStuck);
  return count;
}

// Plant the stuck bits that read clean in the model, by raw writes that the model follows
void plantStuck(Env& env, const std::vector<const Target*>& targets) {
  const fa::Model& model = env.reference.current();
  for (const Target* target : targets) {
    if (target->slotStuck && model.slot_status_at(target->address) == fa::kEccClean) {
      ecc::flipSlotBits(env, target->address, {target->slotBit});
    }
    unsigned index = target->rule.action;
    if (target->actionStuck && fa::action_word_status(model.action_word_at(index)) == fa::kEccClean) {
      ecc::flipActionBits(env, index, {target->actionBit});
    }
  }
}

// Check that each target's key posts exactly its stuck words
void expectPosts(Env& env, const std::vector<const Target*>& targets, const char* what) {
  const fa::Model& model = env.reference.current();
  for (const Target* target : targets) {
    fa::FixPosts posts = model.lookup(target->key).posts;
    bool bucketRight = posts.bucket_valid == target->slotStuck &&
                       (!posts.bucket_valid || (posts.bucket == ecc::bucketOf(target->address) &&
                                                posts.bank_mask == 1u << ecc::bankOf(target->address)));
    bool actionRight = posts.action_valid == target->actionStuck &&
                       (!posts.action_valid || posts.action == target->rule.action);
    if (!bucketRight || !actionRight) {
      env.abort("%s: the model's key on rule %u posts bucket %u (%u banks 0x%02x) and action %u (%u)", what,
                target->rule.number, posts.bucket_valid, posts.bucket, posts.bank_mask, posts.action_valid,
                posts.action);
    }
  }
}

// Scrub to the end of the pass, which clears the list of repaired addresses
void closePass(Env& env) {
  fa::Model& model = env.reference.current();
  unsigned reads = fa::kNumBuckets - (model.scrub_pointer() & 0xff);
  uint32_t hard = model.hard_count();
  ecc::runScrub(env, reads);
  unsigned bucket = model.scrub_pointer() & 0xff;
  env.progress("pass ended with PASSES at %u, the scrubber stopped at bucket %u", model.scrub_passes(), bucket);
  if (bucket >= 64) env.abort("the scrubber ran on to bucket %u, where the targets lie", bucket);
  env.check(model.hard_count() == hard, "the scrub that ends the pass records %u hard errors",
            model.hard_count() - hard);
}

// One round in a fresh scrub pass: repair every stuck word once, plant them again, then send the
// burst at full rate and compare with the model
void runRound(Env& env, const std::vector<const Target*>& targets, const std::vector<fa::Key>& burst,
              const std::vector<fa::Rule>& rules, const char* what) {
  fa::Model& model = env.reference.current();
  env.progress("%s: %u stuck words in %zu rules, %zu keys in the burst", what, listedAddresses(targets),
               targets.size(), burst.size());

  // Repair each stuck word by one key at a time
  plantStuck(env, targets);
  expectPosts(env, targets, what);
  uint32_t hard = model.hard_count();
  for (const Target* target : targets) ecc::sendChecked(env, target->key, what);
  env.check(env.apb.read(reg::kHardCount) == hard && model.hard_count() == hard,
            "%s: HARD_COUNT %u after the repairs, the model %u, before them %u", what,
            env.apb.read(reg::kHardCount), model.hard_count(), hard);
  for (const Target* target : targets) {
    fa::FixPosts posts = model.lookup(target->key).posts;
    if (posts.bucket_valid || posts.action_valid) {
      env.abort("%s: the model left a stuck word of rule %u unrepaired", what, target->rule.number);
    }
  }

  // Fail the stuck cells again
  plantStuck(env, targets);
  expectPosts(env, targets, what);
  env.host.clearEcc(true, true);
  env.apb.write(reg::kIrqStatus, reg::kIrqHardError);
  env.check(!(env.apb.read(reg::kIrqStatus) & reg::kIrqHardError), "%s: IRQ_STATUS.HARD_ERROR did not clear",
            what);

  // Send the burst back to back
  env.results.keepResults(true);
  env.keys.clearStats();
  ecc::sendFull(env, burst);
  env.check(env.keys.stallCycles() == 0, "%s: %llu key cycles lost in the burst", what,
            (unsigned long long)env.keys.stallCycles());
  ecc::settleFixes(env);
  ecc::checkLinear(env, rules, what);

  // Carry out the burst's lookups and posts on the model, in key order
  for (const fa::Key& key : burst) {
    fa::Outcome outcome = model.lookup(key);
    model.record_uncorrectable(outcome.unc);
    model.record_corrected(outcome.cor);
    model.post_fixes(outcome.posts);
  }
  uint32_t seen = env.apb.read(reg::kHardCount);
  env.progress("%s: HARD_COUNT %u to %u, HARD_ADDR 0x%08x, the model %u and 0x%08x", what, hard, seen,
               env.apb.read(reg::kHardAddr), model.hard_count(), model.hard_addr());
  if (model.hard_count() - hard != listedAddresses(targets)) {
    env.abort("%s: the model counts %u hard errors, the targets list %u addresses", what,
              model.hard_count() - hard, listedAddresses(targets));
  }
  env.host.checkEcc(model, what);
  env.check(env.apb.read(reg::kIrqStatus) & reg::kIrqHardError, "%s: IRQ_STATUS.HARD_ERROR clear", what);

  // Read the stuck words back, still corrected, since the requests were dropped
  for (const Target* target : targets) {
    if (target->slotStuck) place::readBucket(env, ecc::bankOf(target->address), ecc::bucketOf(target->address));
    if (target->actionStuck) {
      fa::Completion word = env.host.run(fa::cmd_read_action(target->rule.action));
      env.check(word.corrected && !word.uncorrectable, "%s: action word %u reads back with flags %u %u", what,
                target->rule.action, word.corrected, word.uncorrectable);
    }
  }
}

}  // namespace

TB_TEST(t_ecc_hard_burst, 963) {
  ecc::setUp(env);

  // Place twelve rules in buckets of their own, from 64 up, so that the scrub that closes a
  // pass stops before any of them. Rules 0 to 3 stick both words, 4 to 7 the slot, 8 to 11 the
  // action word. Half of each group is IPv6, in the banks of partition 1.
  std::vector<Target> targets(12);
  std::vector<fa::Rule> rules;
  for (unsigned i = 0; i < targets.size(); ++i) {
    Target& target = targets[i];
    unsigned gathered = place::gatheredFor(64 + 12 * i, 70 + 12 * i);
    bool ipv6 = i % 4 >= 2;
    target.rule = ipv6 ? ecc::ipv6At(800 + i, 40 + i, gathered) : ecc::ipv4At(800 + i, 40 + i, gathered);
    target.address = ecc::insertAt(env, target.rule);
    target.slotStuck = i < 8;
    target.actionStuck = i < 4 || i >= 8;
    target.slotBit = ecc::coveredSlotBit(env.rng());
    target.actionBit = env.rng().below(fa::kActionWordW);
    target.key = place::hitsOf(env, target.rule, 1).front();
    rules.push_back(target.rule);
    env.progress("rule %u in bank %u bucket %u, stuck%s%s", target.rule.number, ecc::bankOf(target.address),
                 ecc::bucketOf(target.address), target.slotStuck ? " slot" : "",
                 target.actionStuck ? " action" : "");
  }
  for (unsigned i = 0; i < targets.size(); ++i) {
    for (unsigned j = 0; j < i; ++j) {
      if (ecc::bucketOf(targets[i].address) == ecc::bucketOf(targets[j].address)) {
        env.abort("rules %u and %u share bucket %u", targets[i].rule.number, targets[j].rule.number,
                  ecc::bucketOf(targets[i].address));
      }
    }
  }

  // Two events a cycle for four cycles
  std::vector<const Target*> pairs = {&targets[0], &targets[1], &targets[2], &targets[3]};
  std::vector<fa::Key> burst;
  for (const Target* target : pairs) burst.push_back(target->key);
  runRound(env, pairs, burst, rules, "four pairs in order");
  closePass(env);

  // The same pairs in another order, followed by repeats that must record nothing
  std::vector<const Target*> order = pairs;
  shuffle(env, order);
  burst.clear();
  for (const Target* target : order) burst.push_back(target->key);
  std::vector<fa::Key> repeats;
  for (unsigned copy = 0; copy < 3; ++copy) {
    for (const Target* target : pairs) repeats.push_back(place::hitsOf(env, target->rule, 1).front());
  }
  shuffle(env, repeats);
  burst.insert(burst.end(), repeats.begin(), repeats.end());
  runRound(env, pairs, burst, rules, "four pairs shuffled and repeated");
  closePass(env);

  // One event a cycle, buckets and action words in random order
  std::vector<const Target*> singles;
  for (unsigned i = 4; i < 12; ++i) singles.push_back(&targets[i]);
  order = singles;
  shuffle(env, order);
  burst.clear();
  for (const Target* target : order) burst.push_back(target->key);
  runRound(env, singles, burst, rules, "eight single events shuffled");
  closePass(env);

  // Pairs and single events mixed, then repeats in random order. Keys on the other rules stay
  // out, because their words may be corrected and not listed, and a repair during the burst
  // would take slots from it.
  std::vector<const Target*> mixed = {&targets[0], &targets[2], &targets[5], &targets[6], &targets[9],
                                      &targets[11]};
  order = mixed;
  shuffle(env, order);
  burst.clear();
  for (const Target* target : order) burst.push_back(target->key);
  for (unsigned i = 0; i < 16; ++i) {
    const Target* repeated = mixed[env.rng().below(uint32_t(mixed.size()))];
    burst.push_back(place::hitsOf(env, repeated->rule, 1).front());
  }
  runRound(env, mixed, burst, rules, "pairs and single events mixed");
}

}  // namespace tb
