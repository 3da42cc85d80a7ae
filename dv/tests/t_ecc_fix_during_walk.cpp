// Fix and walk turns

#include "Vfa_acl_top.h"
#include "ecc.h"

namespace tb {

TB_TEST(t_ecc_fix_during_walk, 960) {
  ecc::setUp(env);
  fa::Rule rule = ecc::ipv4At(500, 1, 0x5a5);
  unsigned address = ecc::insertAt(env, rule);
  unsigned bank = ecc::bankOf(address);
  unsigned bucket = ecc::bucketOf(address);

  // Start the walk, which wants every turn it is given
  env.apb.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlWalkEn);
  env.tick(200);
  uint64_t steps = ecc::walkSteps(env);
  env.check(steps > 0, "the walk made no step");

  // Post a fix by hits on a corrected slot
  ecc::flipSlotBits(env, address, {ecc::coveredSlotBit(env.rng())});
  uint32_t corrected = env.apb.read(reg::kCorCount);
  env.results.keepResults(true);
  ecc::sendFull(env, place::hitsOf(env, rule, 4));
  ecc::checkLinear(env, {rule}, "hits on the corrected slot");
  env.check(env.apb.read(reg::kCorCount) > corrected, "no hit found the corrected slot");
  env.progress("fix of slot 0x%04x posted with the walk at step %llu", address,
               static_cast<unsigned long long>(ecc::walkSteps(env)));

  // Let the walk run with no command, then read the bucket while it still runs. The fix takes
  // the turn after a walk step, so the bucket must be written back by now.
  env.tick(6000);
  env.check(ecc::walkSteps(env) > steps, "the walk stopped");
  env.reference.current().fix_bucket(1u << bank, bucket);
  place::readBucket(env, bank, bucket);
  env.progress("bucket %u of bank %u read back", bucket, bank);

  // Stop the walk
  env.apb.write(reg::kCtrl, reg::kCtrlEnable);
  ecc::settleFixes(env);
}

}  // namespace tb
