// Partition profile change tests

#include "mac.h"

namespace tb {
namespace {

constexpr unsigned kPartition = 0;
constexpr unsigned kGathered = 0x3c5a;
constexpr unsigned kOldRule = 20;
constexpr unsigned kMacSlotRule = 10;
constexpr unsigned kPairRule = 30;

// PART_CFG holds the enable in bit 0 and the profile in bits 2:1
void expectPartCfg(Env& env, bool enable, unsigned profile, const char* what) {
  uint32_t seen = env.apb.read(reg::kPartCfg + 4 * kPartition);
  uint32_t expected = uint32_t{enable} | (profile & 1) << 1 | (profile >> 1 & 1) << 2;
  env.check(seen == expected, "%s: PART_CFG[%u] is 0x%08x, expected 0x%08x (%s)", what, kPartition, seen, expected,
            mac::profileName(profile));
  env.check(env.reference.current().part_cfg_register(kPartition) == expected,
            "%s: the model's PART_CFG[%u] is 0x%08x, expected 0x%08x", what, kPartition,
            env.reference.current().part_cfg_register(kPartition), expected);
}

void expectStatus(Env& env, const fa::Command& command, unsigned status, const char* what) {
  fa::Completion completion = env.host.run(command);
  env.check(completion.status == status, "%s completed with %s, expected %s", what,
            fa::status_name(completion.status), fa::status_name(status));
}

fa::Command setup(unsigned profile) {
  return mac::setupPartitionRaw(kPartition, true, profile, positionsFrom(kPosLane0));
}

// Expected result of keys that gather kGathered: a hit on the rule of the slot of the key's kind
// when the partition has the key's profile, the default action otherwise
struct Probe {
  unsigned profile;
  bool hit;
  unsigned rule;
};

void sendProbes(Env& env, const std::vector<Probe>& probes, const char* what) {
  std::vector<fa::Key> keys;
  std::vector<unsigned> owners;
  for (unsigned i = 0; i < 40; ++i) {
    for (size_t p = 0; p < probes.size(); ++p) {
      keys.push_back(mac::keyGathering(env.rng(), probes[p].profile, kGathered));
      owners.push_back(unsigned(p));
    }
  }
  std::vector<TakenResult> taken = mac::sendKept(env, keys, mac::fullRate());
  unsigned wrong = 0;
  for (size_t i = 0; i < taken.size() && i < owners.size(); ++i) {
    const Probe& probe = probes[owners[i]];
    fa::Result expected = fa::result_from_action(mac::defaultAction(probe.profile));
    if (probe.hit) expected = fa::result_from_action(action(true, probe.rule));
    expected.hit = probe.hit;
    expected.rule = probe.hit ? probe.rule : 0;
    if (taken[i].result != expected && ++wrong <= 5) {
      env.fail("%s: %s key %s gave %s, expected %s", what, mac::profileName(probe.profile), keyText(taken[i].key).c_str(),
               resultText(taken[i].result).c_str(), resultText(expected).c_str());
    }
  }
  env.progress("%s: %zu keys, %u wrong", what, taken.size(), wrong);
}

// Slots of three kinds in the probed buckets of both banks, with the rule number as action
void fillBuckets(Env& env, unsigned even, unsigned odd) {
  writeSlot(env, 2 * kPartition, even, 0, mac::wildcardSlot(fa::kKindIpv4, kOldRule, kOldRule));
  writeSlot(env, 2 * kPartition, even, 1, mac::wildcardSlot(fa::kKindMac, kMacSlotRule, kMacSlotRule));
  writeSlot(env, 2 * kPartition + 1, odd, 2, mac::wildcardSlot(fa::kKindIpv6First, kPairRule, kPairRule));
  writeSlot(env, 2 * kPartition + 1, odd, 3, mac::wildcardSlot(fa::kKindIpv6Second, kPairRule, kPairRule));
}

void clearBuckets(Env& env, unsigned even, unsigned odd) {
  for (unsigned slot = 0; slot < fa::kSlotsPerBucket; ++slot) {
    writeSlot(env, 2 * kPartition, even, slot, fa::Slot());
    writeSlot(env, 2 * kPartition + 1, odd, slot, fa::Slot());
  }
}

}  // namespace

TB_TEST(t_mac_part_profile, 1205) {
  env.startUp();
  mac::writeActions(env);
  runDone(env, setup(fa::kIpv4));
  expectPartCfg(env, true, fa::kIpv4, "IPv4 partition");
  expectStatus(env, setup(fa::kReserved), fa::kBadArg, "SETUP_PARTITION of profile 3");
  expectPartCfg(env, true, fa::kIpv4, "after the refused profile 3");

  // The positions gather the low 16 destination bits of IPv4 and MAC keys and the low 16 source bits of
  // IPv6 keys, so keys of every profile that gather kGathered probe the same buckets
  const fa::Model& model = env.reference.current();
  unsigned even = probedBucket(model, kPartition, 0, mac::keyGathering(env.rng(), fa::kIpv4, kGathered));
  unsigned odd = probedBucket(model, kPartition, 1, mac::keyGathering(env.rng(), fa::kIpv4, kGathered));
  fillBuckets(env, even, odd);
  sendProbes(env, {{fa::kIpv4, true, kOldRule}, {fa::kIpv6, false, 0}, {fa::kMac, false, 0}},
             "IPv4 partition with slots of three kinds");

  // Refuse the change while either bank holds a slot in any state but empty, and profile 3 as a bad
  // argument whatever the partition holds
  expectStatus(env, setup(fa::kMac), fa::kPartNotEmpty, "profile change with both banks holding slots");
  expectStatus(env, setup(fa::kReserved), fa::kBadArg, "SETUP_PARTITION of profile 3 with slots");
  expectPartCfg(env, true, fa::kIpv4, "after the refused changes");
  clearBuckets(env, even, odd);
  for (unsigned state : {fa::kPending, fa::kValid, fa::kBadState}) {
    fa::Slot slot = mac::wildcardSlot(fa::kKindMac, kMacSlotRule, kMacSlotRule);
    slot.state = state;
    unsigned bank = 2 * kPartition + (state & 1);
    unsigned bucket = env.rng().below(fa::kNumBuckets);
    unsigned slotIndex = env.rng().below(fa::kSlotsPerBucket);
    writeSlot(env, bank, bucket, slotIndex, slot);
    char what[80];
    std::snprintf(what, sizeof what, "profile change with a slot of state %u in bank %u", state, bank);
    expectStatus(env, setup(fa::kMac), fa::kPartNotEmpty, what);
    expectPartCfg(env, true, fa::kIpv4, what);
    writeSlot(env, bank, bucket, slotIndex, fa::Slot());
  }

  // Take the change on the empty partition; IPv4 keys stop probing it and MAC keys probe it
  runDone(env, setup(fa::kMac));
  expectPartCfg(env, true, fa::kMac, "MAC partition");
  env.check(probedBucket(env.reference.current(), kPartition, 0, mac::keyGathering(env.rng(), fa::kMac, kGathered)) ==
                even,
            "MAC keys gathering 0x%04x probe another bucket", kGathered);
  fillBuckets(env, even, odd);
  sendProbes(env, {{fa::kIpv4, false, 0}, {fa::kIpv6, false, 0}, {fa::kMac, true, kMacSlotRule}},
             "MAC partition with slots of three kinds");

  // Change to IPv6 once empty again
  expectStatus(env, setup(fa::kIpv6), fa::kPartNotEmpty, "change to IPv6 with slots");
  expectPartCfg(env, true, fa::kMac, "after the refused change to IPv6");
  clearBuckets(env, even, odd);
  runDone(env, setup(fa::kIpv6));
  expectPartCfg(env, true, fa::kIpv6, "IPv6 partition");
  fillBuckets(env, even, odd);
  sendProbes(env, {{fa::kIpv4, false, 0}, {fa::kIpv6, true, kPairRule}, {fa::kMac, false, 0}},
             "IPv6 partition with slots of three kinds");

  // Back to IPv4, and a MAC insert then ranks no partition and spills to the TCAM
  clearBuckets(env, even, odd);
  runDone(env, setup(fa::kIpv4));
  expectPartCfg(env, true, fa::kIpv4, "IPv4 partition again");
  fillBuckets(env, even, odd);
  sendProbes(env, {{fa::kIpv4, true, kOldRule}, {fa::kIpv6, false, 0}, {fa::kMac, false, 0}},
             "IPv4 partition again");
  fa::InsertTrace trace = place::insert(env, mac::macAt(5, 5, kGathered));
  env.check(trace.status == fa::kDone && trace.where == fa::InsertWhere::kTcam,
            "MAC insert with no MAC partition: %s", place::traceText(trace).c_str());
  fa::Rule spilled = mac::macAt(5, 5, kGathered);
  sendProbes(env, {{fa::kIpv4, true, kOldRule}, {fa::kMac, false, 0}}, "MAC rule in the TCAM");
  std::vector<TakenResult> taken = mac::sendKept(env, mac::hitsOf(env, spilled, 50), mac::fullRate());
  unsigned hits = 0;
  for (const TakenResult& item : taken) hits += item.result.hit && item.result.rule == 5;
  env.check(hits == taken.size(), "%u of %zu MAC keys hit rule 5 in the TCAM", hits, taken.size());
  env.finish();
}

}  // namespace tb
