// Reset with UDF traffic

#include "Vfa_acl_top.h"
#include "udf.h"

namespace tb {
namespace {

using udf::kChunk0;
using udf::kChunk1;

void configure(Env& env) {
  udf::setChunk(env, fa::kIpv4, 0, udf::chunk(fa::kAnchorL4, 8));
  udf::setChunk(env, fa::kIpv4, 1, udf::chunk(fa::kAnchorL3, 30));
  udf::setChunk(env, fa::kIpv6, 0, udf::chunk(fa::kAnchorL3, 0));
  udf::setChunk(env, fa::kIpv6, 1, udf::chunk(fa::kAnchorL4, 20));
  udf::setChunk(env, fa::kMac, 1, udf::chunk(fa::kAnchorL3, 6));
}

// UDF rules of every profile, each above a plain rule on the same address
std::vector<fa::Rule> ruleSet(Rng& rng) {
  std::vector<fa::Rule> rules;
  for (unsigned i = 0; i < 6; ++i) {
    uint32_t mask = i % 3 == 0 ? kChunk0 : i % 3 == 1 ? kChunk1 : uint32_t(rng.next()) | 0x00010001u;
    rules.push_back(udf::withUdf(ecc::ipv4At(100 + i, 1 + i, 0x0100 + i), uint32_t(rng.next()), mask));
    rules.push_back(udf::withUdf(ecc::ipv6At(200 + i, 11 + i, 0x0200 + i), uint32_t(rng.next()), mask));
    rules.push_back(udf::withUdf(mac::macAt(300 + i, 21 + i, 0x0300 + i), uint32_t(rng.next()), mask | kChunk1));
  }
  for (unsigned i = 0; i < 6; ++i) {
    rules.push_back(ecc::ipv4At(400 + i, 31 + i, 0x0100 + i));
    rules.push_back(ecc::ipv6At(500 + i, 41 + i, 0x0200 + i));
    rules.push_back(mac::macAt(600 + i, 51 + i, 0x0300 + i));
  }
  return rules;
}

void install(Env& env, const std::vector<fa::Rule>& rules) {
  for (const fa::Rule& rule : rules) {
    fa::InsertTrace trace = place::insert(env, rule);
    env.check(trace.status == fa::kDone, "insert of rule %u completed with %s", rule.number,
              fa::status_name(trace.status));
  }
}

// UDF commands to leave in the queue at the reset
std::vector<fa::Command> udfCommands(Rng& rng) {
  std::vector<fa::Command> commands;
  commands.push_back(fa::cmd_setup_udf(fa::kIpv4, 0, udf::chunk(fa::kAnchorL3, 2)));
  for (unsigned i = 0; i < 3; ++i) {
    fa::Rule rule = udf::withUdf(ecc::ipv4At(700 + i, 60, 0x0700 + i), uint32_t(rng.next()), kChunk0 | kChunk1);
    commands.push_back(fa::cmd_insert(rule));
  }
  commands.push_back(fa::cmd_setup_udf(fa::kMac, 0, udf::chunk(fa::kAnchorL4, 1)));
  commands.push_back(fa::cmd_delete(101));
  commands.push_back(fa::cmd_modify_action(202, 61));
  commands.push_back(fa::cmd_insert(udf::withUdf(ecc::ipv6At(710, 62, 0x0710), uint32_t(rng.next()), kChunk1)));
  commands.push_back(fa::cmd_setup_udf(fa::kIpv6, 1, udf::chunk(fa::kAnchorL3, 5, false)));
  return commands;
}

void checkQuietInReset(Env& env, unsigned cycles) {
  for (unsigned i = 0; i < cycles; ++i) {
    Vfa_acl_top& dut = env.dut();
    env.check(!dut.key_ready_o && !dut.result_valid_o && !dut.irq_o && !dut.apb_pready_o && !dut.apb_pslverr_o,
              "outputs active in reset: key_ready %u result_valid %u irq %u pready %u pslverr %u", dut.key_ready_o,
              dut.result_valid_o, dut.irq_o, dut.apb_pready_o, dut.apb_pslverr_o);
    env.tick();
  }
}

}  // namespace

TB_TEST(t_udf_reset, 1605) {
  mac::setUp(env);
  Rng& rng = env.rng();
  const fa::ActionSet actions = mac::actionSet();
  configure(env);
  std::vector<fa::Rule> rules = ruleSet(rng);
  install(env, rules);
  env.progress("%zu rules installed", rules.size());

  // Reset in the middle of UDF keys, backpressure and queued UDF commands
  const fa::UdfConfig configured = env.reference.current().udf_config();
  std::vector<fa::Key> keys = udf::keysAround(rng, rules, configured, 3, 3);
  ReadyPattern ready;
  ready.mode = ReadyMode::kRandom;
  env.results.setReady(ready);
  startKeys(env, keys, mac::fullRate());
  env.tick(40);
  for (const fa::Command& command : udfCommands(rng)) env.host.push(command);
  env.host.pushUnordered(fa::cmd_read_counter(100, true));
  env.tick(151);
  env.progress("reset with %zu keys in flight and %llu commands outstanding", env.results.outstanding(),
               (unsigned long long)(env.reference.pushed() - env.reference.popped()));
  env.check(env.results.outstanding() > 0, "scenario: no key in flight at the reset");
  env.assertReset();
  checkQuietInReset(env, 12);
  env.results.setReady(ReadyPattern());

  // Offer a UDF key and read UDF_CFG in the first cycle after the release
  env.releaseReset();
  env.host.assumeArgsReset();
  env.keys.clearStats();
  fa::Key first = keys.front();
  env.keys.setSource([first]() { return first; });
  env.keys.setTraffic(mac::fullRate());
  env.keys.setBudget(1);
  ApbResponse response = env.apb.transfer(false, reg::udfCfgOffset(fa::kIpv4, 0), 0);
  uint32_t expected = env.reference.current().udf_cfg_register(fa::kIpv4, 0);
  env.check(!response.error && response.data == expected,
            "UDF_CFG[0][0] read in the first cycle: 0x%08x with PSLVERR %u, the model 0x%08x", response.data,
            response.error, expected);

  // The key waits through the initialization and is looked up on the reset chunks
  env.waitInit();
  env.check(env.keys.accepted() == 0, "a key was accepted before CTRL.ENABLE was set");
  udf::checkConfig(env, "after the reset");
  env.results.keepResults(true);
  env.apb.write(reg::kCtrl, reg::kCtrlEnable);
  waitResults(env);
  env.check(env.results.taken().size() == 1, "%zu results for the key offered at the release",
            env.results.taken().size());
  udf::checkLinear(env, {}, fa::ActionSet(), "first key after the reset");

  // Program again without SETUP_UDF: every chunk is absent, so only rules without a chunk mask match
  mac::writeActions(env);
  for (unsigned p = 0; p < fa::kNumPartitions - 1; ++p) {
    runDone(env, mac::setupPartitionRaw(p, true, p, positionsFrom(kPosLane0)));
  }
  install(env, rules);
  keys = udf::keysAround(rng, rules, configured, 2, 2);
  unsigned stale = 0;
  for (const fa::Key& key : keys) {
    fa::Result before = fa::linear_search(rules, key, actions, configured);
    stale += before.hit && before.rule < 400 && before != fa::linear_search(rules, key, actions);
  }
  env.check(stale > 0, "scenario: no key would hit a UDF rule on the chunks configured before the reset");
  udf::sendChecked(env, keys, mac::fullRate(), rules, actions, "chunks at their reset value");
  env.progress("%u keys hit UDF rules on the chunks before the reset and must not now", stale);

  // Configure the chunks again, and the UDF rules match under backpressure with a command stream
  configure(env);
  keys = udf::keysAround(rng, rules, env.reference.current().udf_config(), 3, 3);
  env.results.setReady(ready);
  udf::sendChecked(env, keys, mac::fullRate(), rules, actions, "chunks configured again");
  env.results.setReady(ReadyPattern());

  // Move chunks and rewrite actions while the keys run
  startKeys(env, keys, mac::fullRate());
  unsigned moves = 0;
  while (env.keys.budget() > 0) {
    if (env.reference.pushed() - env.reference.popped() >= 4) {
      env.host.poll();
      continue;
    }
    if (rng.below(2)) {
      fa::UdfChunkCfg cfg = udf::chunk(rng.below(2), rng.below(fa::kWindowBytes), rng.below(4) != 0);
      env.host.push(fa::cmd_setup_udf(rng.below(fa::kNumProfiles), rng.below(fa::kUdfChunks), cfg));
      ++moves;
    } else {
      env.host.push(fa::cmd_modify_action(rules[rng.below(uint32_t(rules.size()))].number, 1 + rng.below(63)));
    }
  }
  waitResults(env);
  env.host.drain();
  env.check(moves > 0, "scenario: no SETUP_UDF while the keys ran");
  udf::checkConfig(env, "after the stream");
  env.progress("%llu results checked after the reset", (unsigned long long)env.results.checked());
  env.finish();
}

}  // namespace tb
