// Reset with MAC traffic

#include "Vfa_acl_top.h"
#include "mac.h"

namespace tb {
namespace {

constexpr uint32_t kOneByte = 1u << 24;
constexpr unsigned kPolicer = 40;
constexpr unsigned kPolicedAction = 45;

// MAC rules with prefixes, EtherType ranges, PCP masks and VLANs, and IPv4 rules beside them
std::vector<fa::Rule> ruleSet() {
  std::vector<fa::Rule> rules;
  for (unsigned i = 0; i < 12; ++i) {
    fa::Rule rule = mac::macAt(100 + i, 1 + i, 0x0400 + 0x111 * i);
    if (i % 3 == 1) {
      rule.sport_low = 0x0800;
      rule.sport_high = uint16_t(0x0800 + 0x40 * i);
    }
    if (i % 4 == 2) {
      rule.dscp = uint8_t(i % 8);
      rule.dscp_mask = 6;
    }
    if (i % 5 == 3) {
      rule.vlan = uint16_t(10 * i);
      rule.vlan_any = false;
    }
    if (i % 2 == 1) {
      rule.src = mac::macWord(0x001b21000000ull + i);
      rule.src_len = 24;
    }
    rules.push_back(rule);
  }
  rules.push_back(mac::macRule(150, 20, 0x00005e000000ull, 24));
  for (unsigned i = 0; i < 8; ++i) rules.push_back(ecc::ipv4At(200 + i, 30 + i, 0x0400 + 0x111 * i));
  return rules;
}

std::vector<fa::Key> keyMix(Env& env, const std::vector<fa::Rule>& rules, unsigned count) {
  std::vector<fa::Key> keys;
  Rng& rng = env.rng();
  for (unsigned i = 0; i < count; ++i) {
    switch (rng.below(6)) {
      case 0:
        keys.push_back(mac::randomMacKey(rng));
        break;
      case 1:
        keys.push_back(mac::reservedKey(rng));
        break;
      default:
        keys.push_back(mac::hitsOf(env, rules[rng.below(uint32_t(rules.size()))], 1).front());
        break;
    }
  }
  return keys;
}

void install(Env& env, const std::vector<fa::Rule>& rules) {
  for (const fa::Rule& rule : rules) {
    fa::InsertTrace trace = place::insert(env, rule);
    env.check(trace.status == fa::kDone, "insert of rule %u completed with %s", rule.number,
              fa::status_name(trace.status));
  }
}

// MAC commands to leave in the queue at the reset
std::vector<fa::Command> macCommands(Env& env) {
  Rng& rng = env.rng();
  std::vector<fa::Command> commands;
  for (unsigned i = 0; i < 3; ++i) {
    fa::Rule rule = mac::macAt(400 + i, 50 + i, 0x9000 + 0x35 * i);
    rule.sport_low = 0x8100;
    rule.sport_high = 0x88ff;
    commands.push_back(fa::cmd_insert(rule));
  }
  commands.push_back(fa::cmd_delete(103));
  commands.push_back(fa::cmd_modify_action(104, 60));
  commands.push_back(mac::writePcpColorRaw(rng.below(8), fa::kRed));
  commands.push_back(mac::writeDefaultRaw(fa::kMac, true, action(true, 61)));
  commands.push_back(mac::setupPartitionRaw(3, true, fa::kMac, positionsFrom(48)));
  commands.push_back(fa::cmd_read_counter(100, true));
  commands.push_back(fa::cmd_insert(mac::macRule(410, 62, 0x02005e00f000ull, 36)));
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

TB_TEST(t_mac_reset, 1206) {
  mac::setUp(env);
  std::vector<fa::Rule> rules = ruleSet();
  install(env, rules);
  for (unsigned pcp = 0; pcp < 8; ++pcp) runDone(env, mac::writePcpColorRaw(pcp, 1 + pcp % 3));
  env.progress("%zu rules installed, PCP map written", rules.size());

  // Reset in the middle of MAC and IP keys, backpressure and queued MAC commands
  std::vector<fa::Key> keys = keyMix(env, rules, 4000);
  ReadyPattern ready;
  ready.mode = ReadyMode::kRandom;
  env.results.setReady(ready);
  startKeys(env, keys, mac::fullRate());
  env.tick(40);
  for (const fa::Command& command : macCommands(env)) {
    if (command.opcode == fa::kOpReadClearCnt) {
      env.host.pushUnordered(command);
    } else {
      env.host.push(command);
    }
  }
  env.tick(137);
  env.progress("reset with %zu keys in flight and %llu commands outstanding", env.results.outstanding(),
               (unsigned long long)(env.reference.pushed() - env.reference.popped()));
  env.assertReset();
  checkQuietInReset(env, 12);
  env.results.setReady(ReadyPattern());

  // Read RSVD_COUNT in the first cycle after the release
  env.releaseReset();
  env.host.assumeArgsReset();
  ApbResponse first = env.apb.transfer(false, mac::kRsvdCount, 0);
  env.check(!first.error && first.data == 0, "RSVD_COUNT read in the first cycle: 0x%08x, PSLVERR %u", first.data,
            first.error);
  env.waitInit();
  env.apb.write(reg::kCtrl, reg::kCtrlEnable);
  env.check(mac::reservedCount(env) == 0, "RSVD_COUNT not 0 after the reset");
  uint32_t irq = env.apb.read(reg::kIrqStatus);
  env.check(irq == reg::kIrqInitDone, "IRQ_STATUS 0x%08x after the reset, expected INIT_DONE only", irq);
  for (unsigned p = 0; p < fa::kNumPartitions; ++p) {
    uint32_t config = env.apb.read(reg::kPartCfg + 4 * p);
    env.check(config == 0, "PART_CFG[%u] 0x%08x after the reset", p, config);
  }

  // Every default and fail-safe action is zero, so misses deny and reserved keys take a zero fail-safe
  std::vector<fa::Key> misses;
  for (unsigned i = 0; i < 40; ++i) {
    misses.push_back(mac::keyGathering(env.rng(), i % 4, env.rng().below(1u << 16)));
  }
  for (const TakenResult& item : mac::sendKept(env, misses, mac::spaced(2))) {
    fa::Result expected;
    expected.error = item.key.profile == fa::kReserved;
    env.check(item.result == expected, "key %s after the reset gave %s", keyText(item.key).c_str(),
              resultText(item.result).c_str());
  }

  // Program afresh; the PCP map is green again, so a color-aware policer with ample tokens keeps
  // every MAC key green
  mac::writeActions(env);
  runDone(env, mac::setupPartitionRaw(mac::kPartIpv4, true, fa::kIpv4, positionsFrom(kPosLane0)));
  runDone(env, mac::setupPartitionRaw(mac::kPartMac, true, fa::kMac, positionsFrom(kPosLane0)));
  install(env, rules);
  runDone(env, fa::cmd_write_policer(kPolicer, true, 255 * kOneByte, 255 * kOneByte, 0xffffff, 0xffffff));
  env.reference.applyPolicerCommands(env.reference.pushed(), env.cycle());
  fa::Action policed = action(true, kPolicedAction);
  policed.policer_en = true;
  policed.policer_idx = kPolicer;
  writeAction(env, kPolicedAction, policed);
  fa::Rule meteredRule = mac::macRule(160, kPolicedAction, 0x02005e00abcdull);
  install(env, {meteredRule});
  std::vector<fa::Key> metered = mac::hitsOf(env, meteredRule, 64);
  for (unsigned i = 0; i < metered.size(); ++i) {
    metered[i].pcp = uint8_t(i % 8);
    metered[i].frame_len = uint16_t(64 + i);
  }
  for (const TakenResult& item : mac::sendKept(env, metered, mac::fullRate())) {
    env.check(item.result.color == fa::kGreen, "MAC key with PCP %u colored %u after the reset", item.key.pcp,
              item.result.color);
  }

  // Run the key mix under backpressure with a command stream
  uint32_t reservedBefore = mac::reservedCount(env);
  keys = keyMix(env, rules, 3000);
  unsigned reserved = 0;
  for (const fa::Key& key : keys) reserved += key.profile == fa::kReserved;
  startKeys(env, keys, mac::fullRate());
  env.results.setReady(ready);
  commandStream(env, actionsOf(rules), 4);
  waitResults(env);
  env.results.setReady(ReadyPattern());
  uint32_t counted = mac::reservedCount(env) - reservedBefore;
  env.check(counted == reserved, "RSVD_COUNT grew by %u for %u reserved keys", counted, reserved);
  env.host.checkReserved("after the reset");
  env.progress("%llu results checked after the reset", (unsigned long long)env.results.checked());
  env.finish();
}

}  // namespace tb
