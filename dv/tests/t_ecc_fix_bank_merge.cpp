// Bank merge in the fix queue

#include "Vfa_acl_top.h"
#include "ecc.h"

namespace tb {
namespace {

// Gathered value whose candidate buckets are equal in the even and the odd bank, so that a rule
// lands in that bucket whichever bank of its partition takes it
unsigned sameBucketGathered(Env& env, unsigned first) {
  for (unsigned step = 0; step < (1u << 16); ++step) {
    unsigned gathered = (first + step) & 0xffff;
    if (fa::hash_h0(gathered) == fa::hash_h1(gathered)) return gathered;
  }
  env.abort("no gathered value has equal buckets in both banks");
  return 0;
}

}  // namespace

TB_TEST(t_ecc_fix_bank_merge, 962) {
  ecc::setUp(env);

  // Place an IPv4 rule and an IPv6 rule in the same bucket of two partitions
  unsigned gathered = sameBucketGathered(env, env.rng().below(1u << 16));
  fa::Rule first = ecc::ipv4At(700, 11, gathered);
  fa::Rule second = ecc::ipv6At(701, 12, gathered);
  fa::Rule other = ecc::ipv4At(702, 13, place::gatheredFor(fa::hash_h0(gathered) ^ 0x80, fa::hash_h1(gathered) ^ 0x80));
  unsigned firstAddress = ecc::insertAt(env, first);
  unsigned secondAddress = ecc::insertAt(env, second);
  unsigned otherAddress = ecc::insertAt(env, other);
  unsigned bucket = ecc::bucketOf(firstAddress);
  unsigned firstBank = ecc::bankOf(firstAddress);
  unsigned secondBank = ecc::bankOf(secondAddress);
  if (ecc::bucketOf(secondAddress) != bucket || ecc::bucketOf(otherAddress) == bucket) {
    env.abort("slots 0x%04x, 0x%04x and 0x%04x do not give one shared bucket and one other", firstAddress,
              secondAddress, otherAddress);
  }
  env.progress("bucket %u holds rule 700 in bank %u and rule 701 in bank %u, rule 702 in bucket %u", bucket,
               firstBank, secondBank, ecc::bucketOf(otherAddress));

  // Plant one corrected error in each of the three slots
  for (unsigned address : {otherAddress, firstAddress, secondAddress}) {
    ecc::flipSlotBits(env, address, {ecc::coveredSlotBit(env.rng())});
  }
  fa::Model& model = env.reference.current();
  for (unsigned address : {otherAddress, firstAddress, secondAddress}) {
    env.check(model.slot_status_at(address) == fa::kEccCorrected, "slot 0x%04x is not corrected in the model",
              address);
  }
  env.host.clearEcc(true, true);

  // Queue the model's posts of the three keys in the order they are sent
  std::vector<fa::Key> keys = {place::hitsOf(env, other, 1).front(), place::hitsOf(env, first, 1).front(),
                               place::hitsOf(env, second, 1).front()};
  for (const fa::Key& key : keys) {
    fa::Outcome outcome = model.lookup(key);
    model.record_uncorrectable(outcome.unc);
    model.record_corrected(outcome.cor);
    model.queue_fixes(outcome.posts);
  }
  const std::vector<fa::FixEntry>& queue = model.fix_queue();
  unsigned merged = (1u << firstBank) | (1u << secondBank);
  env.check(queue.size() == 2 && !queue[1].action && queue[1].index == bucket && queue[1].bank_mask == merged,
            "the model's fix queue holds %zu entries, expected bucket %u with banks 0x%02x second", queue.size(),
            bucket, merged);

  // Send the keys back to back, so the repair of rule 702's bucket holds the engine while the
  // two requests for the shared bucket arrive
  env.results.keepResults(true);
  ecc::sendFull(env, keys);
  ecc::checkLinear(env, {first, second, other}, "hits on the corrected slots");
  ecc::settleFixes(env, 2000);
  while (model.run_fix()) {
  }
  env.host.checkEcc(model, "after the three hits");
  env.progress("both requests for bucket %u sent, COR_COUNT %u", bucket, env.apb.read(reg::kCorCount));

  // Read both banks of the shared bucket before any scrub read or key can post it again
  for (unsigned address : {firstAddress, secondAddress, otherAddress}) {
    env.check(model.slot_status_at(address) == fa::kEccClean, "the model left slot 0x%04x corrected", address);
    fa::Completion word = env.host.run(fa::cmd_raw_slot_read(address, 2));
    env.check(!word.corrected && !word.uncorrectable, "slot 0x%04x of bank %u reads back with flags %u %u",
              address, ecc::bankOf(address), word.corrected, word.uncorrectable);
  }
  place::readBucket(env, firstBank, bucket);
  place::readBucket(env, secondBank, bucket);
  place::readBucket(env, ecc::bankOf(otherAddress), ecc::bucketOf(otherAddress));
  env.check(env.apb.read(reg::kFixDrops) == 0 && env.apb.read(reg::kHardCount) == 0,
            "FIX_DROPS %u and HARD_COUNT %u, expected 0", env.apb.read(reg::kFixDrops),
            env.apb.read(reg::kHardCount));
}

}  // namespace tb
