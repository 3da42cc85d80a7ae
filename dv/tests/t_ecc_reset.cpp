// ECC reset tests

#include "ecc.h"

namespace tb {
namespace {

constexpr uint32_t kRepairOn = reg::kCtrlEnable | reg::kCtrlScrubEn | reg::kCtrlWalkEn;

// Release the reset with scrubbing and the walk enabled by the first access, let them run past the
// initialization, then stop them and bring the model's pointers to the block's
void releaseWithRepair(Env& env) {
  env.releaseReset();
  env.host.assumeArgsReset();
  env.apb.write(reg::kCtrl, kRepairOn);
  uint32_t status = env.apb.read(reg::kStatus);
  env.check(status & reg::kStatusInitBusy, "STATUS 0x%08x right after the release", status);
  uint64_t scrubs = ecc::scrubReads(env);
  uint64_t steps = ecc::walkSteps(env);
  env.check(scrubs == 0 && steps == 0, "%llu scrub reads and %llu walk steps during the initialization",
            (unsigned long long)scrubs, (unsigned long long)steps);
  env.waitInit();
  env.tick(4000);
  env.apb.write(reg::kCtrl, reg::kCtrlEnable);
  ecc::settleFixes(env, 200);

  fa::Model& model = env.reference.current();
  scrubs = ecc::scrubReads(env);
  steps = ecc::walkSteps(env);
  env.progress("%llu scrub reads and %llu walk steps after the initialization", (unsigned long long)scrubs,
               (unsigned long long)steps);
  env.check(scrubs >= fa::kNumBuckets && steps > 0, "the scrubber or the walk did not run after the initialization");
  model.scrub(unsigned(scrubs));
  model.walk(unsigned(steps));
  env.host.checkEcc(env.reference.current(), "after the initialization");
}

}  // namespace

TB_TEST(t_ecc_init_random, 812) {
  env.setWatchdog(20000000);

  // Fill every macro with random contents and check them in the banks
  env.assertReset();
  env.fillRams(true);
  place::BankBackdoor backdoor;
  if (!backdoor.attach(env)) env.abort("no bank macro backdoor");
  std::vector<uint32_t> contents = backdoor.snapshot();
  size_t nonzero = 0;
  for (uint32_t word : contents) nonzero += word != 0;
  env.progress("%zu of %zu bank words hold bits in reset", nonzero, contents.size());
  env.check(nonzero > contents.size() / 2, "the bank macros do not hold random contents");
  env.tick(5);
  releaseWithRepair(env);
  ecc::checkEmpty(env, 4);
  env.host.checkEcc(env.reference.current(), "after the table check");
}

TB_TEST(t_ecc_reset_traffic, 814) {
  ecc::setUp(env);
  std::vector<fa::Rule> rules;
  for (unsigned i = 0; i < 16; ++i) rules.push_back(ecc::ipv4At(100 + i, 1 + i, 0xc000 + 0x123 * i));
  for (const fa::Rule& rule : rules) {
    unsigned address = ecc::insertAt(env, rule);
    ecc::flipSlotBits(env, address, {env.rng().below(32)});
  }
  ecc::flipActionBits(env, 3, {7});
  ecc::flipDirectoryBits(env, 105, {11});

  // Post more fixes than the queue holds, with commands and repair running
  place::KeyPool pool(env);
  std::vector<fa::Key> keys;
  for (const fa::Rule& rule : rules) {
    std::vector<fa::Key> some = place::hitsOf(env, rule, 8);
    keys.insert(keys.end(), some.begin(), some.end());
  }
  pool.set(keys);
  env.apb.write(reg::kCtrl, kRepairOn);
  pool.start(KeyMode::kFull);
  for (unsigned i = 0; i < 6; ++i) env.host.push(fa::cmd_read_action(1 + i));
  env.tick(120);
  env.progress("reset with %zu keys in flight, FIX_DROPS %u", env.results.outstanding(),
               env.apb.read(reg::kFixDrops));
  env.assertReset();
  env.fillRams(true);
  env.tick(8);
  releaseWithRepair(env);
  ecc::checkEmpty(env, 4);
  env.host.checkEcc(env.reference.current(), "after the table check");
}

}  // namespace tb
