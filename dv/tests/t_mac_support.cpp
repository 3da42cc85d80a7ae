// MAC profile test support

#include "mac.h"

namespace tb {
namespace mac {

fa::Word128 macWord(uint64_t address) { return fa::Word128{address & kMacMask, 0}; }

fa::Command writePcpColor(unsigned pcp, unsigned color) {
  fa::Command command;
  command.opcode = fa::kOpWriteDscpColor;
  command.args[0] = (pcp & 7) | (color & 3) << 8 | kPcpMapSelect;
  return command;
}

fa::Command writeDefaultRaw(unsigned profile, bool failSafe, const fa::Action& action) {
  fa::Command command;
  command.opcode = fa::kOpWriteDefault;
  command.args[0] = (profile & 1) | uint32_t{failSafe} << 1 | (profile >> 1 & 1) << 2;
  command.args[1] = action.pack();
  return command;
}

fa::Command setupPartitionRaw(unsigned partition, bool enable, unsigned profile,
                              const Positions& positions) {
  fa::Command command;
  command.opcode = fa::kOpSetupPartition;
  command.args[0] = (partition & 3) | uint32_t{enable} << 8 | (profile & 1) << 9 | (profile >> 1 & 1) << 10;
  for (unsigned k = 0; k < 8; ++k) {
    command.args[1 + k] = (positions[2 * k] & 0x1ffu) | (positions[2 * k + 1] & 0x1ffu) << 16;
  }
  return command;
}

fa::Rule macRule(unsigned number, unsigned actionIndex, uint64_t dst, unsigned dstLen) {
  fa::Rule rule;
  rule.number = number;
  rule.action = actionIndex;
  rule.profile = fa::kMac;
  rule.dst = macWord(dst);
  rule.dst_len = dstLen;
  return rule;
}

fa::Rule macAt(unsigned number, unsigned actionIndex, unsigned gathered) {
  return macRule(number, actionIndex, 0x02005e000000ull | (gathered & 0xffff));
}

namespace {

// Random bits below the top length bits of a 48-bit address, and above bit 47
fa::Word128 macWithin(Rng& rng, const fa::Word128& value, unsigned length) {
  uint64_t keep = length >= 48 ? kMacMask : kMacMask & ~((uint64_t{1} << (48 - length)) - 1);
  uint64_t address = (value.lo & keep) | (rng.next() & kMacMask & ~keep);
  return fa::Word128{address | (rng.next() << 48), rng.next()};
}

unsigned masked(Rng& rng, unsigned value, unsigned mask, unsigned width) {
  unsigned random = rng.below(1u << width);
  return (random & ~mask) | (value & mask);
}

}  // namespace

fa::Key randomMacKey(Rng& rng) {
  fa::Key key = randomKey(rng, fa::kIpv6);
  key.profile = fa::kMac;
  key.ethertype = uint16_t(rng.next());
  key.pcp = uint8_t(rng.below(8));
  return key;
}

fa::Key macHit(Rng& rng, const fa::Rule& rule) {
  fa::Key key = randomMacKey(rng);
  key.src = macWithin(rng, rule.src, rule.src_len);
  key.dst = macWithin(rng, rule.dst, rule.dst_len);
  key.ethertype = uint16_t(rng.range(rule.sport_low, rule.sport_high));
  key.pcp = uint8_t(masked(rng, rule.dscp & 7, rule.dscp_mask & 7, 3));
  if (!rule.vlan_any) key.vlan = rule.vlan;
  key.in_port = uint8_t(masked(rng, rule.in_port, rule.in_port_mask, 6));
  key.frame_len = uint16_t(rng.range(rule.frame_len_low, rule.frame_len_high));
  return key;
}

fa::Key reservedKey(Rng& rng) {
  fa::Key key = randomMacKey(rng);
  key.profile = fa::kReserved;
  return key;
}

fa::Key keyGathering(Rng& rng, unsigned profile, unsigned gathered) {
  fa::Key key = profile == fa::kMac || profile == fa::kReserved ? randomMacKey(rng) : randomKey(rng, profile);
  key.profile = profile;
  fa::Word128& lane = profile == fa::kIpv6 ? key.src : key.dst;
  lane.lo = (lane.lo & ~uint64_t{0xffff}) | (gathered & 0xffff);
  return key;
}

std::vector<fa::Key> hitsOf(Env& env, const fa::Rule& rule, unsigned count) {
  std::vector<fa::Key> keys;
  for (unsigned i = 0; i < count; ++i) {
    keys.push_back(rule.profile == fa::kMac ? macHit(env.rng(), rule) : keyForRule(env.rng(), rule));
  }
  return keys;
}

fa::Slot wildcardSlot(unsigned kind, unsigned rule, unsigned actionIndex) {
  fa::Slot slot;
  slot.kind = kind;
  slot.state = fa::kValid;
  slot.rule = rule;
  slot.action = actionIndex;
  return slot;
}

fa::TcamEntry wildcardEntry(unsigned kind, unsigned rule, unsigned actionIndex) {
  fa::TcamEntry entry;
  entry.kind = kind;
  entry.state = fa::kValid;
  entry.rule = rule;
  entry.action = actionIndex;
  return entry;
}

fa::Slot macSlot(unsigned rule, unsigned actionIndex, uint64_t src, unsigned srcLen, uint64_t dst,
                 unsigned dstLen) {
  fa::Slot slot = wildcardSlot(fa::kKindMac, rule, actionIndex);
  src &= kMacMask;
  dst &= kMacMask;
  slot.addr = fa::Word128{dst | src << 48, src >> 16};
  slot.addr_len_a = srcLen;
  slot.addr_len_b = dstLen;
  return slot;
}

fa::Action defaultAction(unsigned profile) {
  fa::Action result = action(profile == fa::kIpv6, profile == fa::kIpv6 ? 50 : 0, 11 + profile);
  result.mirror_en = profile == fa::kMac;
  result.mirror_session = 5;
  return result;
}

fa::Action failSafeAction(unsigned profile) {
  fa::Action result = action(false, 0, 21 + profile);
  result.cpu_copy = true;
  result.mirror_en = profile != fa::kIpv4;
  result.mirror_session = profile;
  return result;
}

fa::ActionSet actionSet() {
  fa::ActionSet actions;
  for (unsigned index = 1; index < 64; ++index) actions.table[index] = action(true, index);
  for (unsigned profile : {fa::kIpv4, fa::kIpv6, fa::kMac}) {
    actions.default_action[profile] = defaultAction(profile);
    actions.fail_safe[profile] = failSafeAction(profile);
  }
  return actions;
}

void writeActions(Env& env) {
  std::vector<fa::Command> commands;
  for (unsigned index = 1; index < 64; ++index) commands.push_back(fa::cmd_write_action(index, action(true, index)));
  for (unsigned profile : {fa::kIpv4, fa::kIpv6, fa::kMac}) {
    commands.push_back(writeDefaultRaw(profile, false, defaultAction(profile)));
    commands.push_back(writeDefaultRaw(profile, true, failSafeAction(profile)));
  }
  loadCommands(env, commands);
}

void setUp(Env& env) {
  env.startUp();
  writeActions(env);
  runDone(env, setupPartitionRaw(kPartIpv4, true, fa::kIpv4, positionsFrom(kPosLane0)));
  runDone(env, setupPartitionRaw(kPartIpv6, true, fa::kIpv6, positionsFrom(kPosLane0)));
  runDone(env, setupPartitionRaw(kPartMac, true, fa::kMac, positionsFrom(kPosLane0)));
}

void checkLinear(Env& env, const std::vector<fa::Rule>& rules, const fa::ActionSet& actions,
                 const char* what) {
  unsigned differences = 0;
  for (const TakenResult& taken : env.results.taken()) {
    fa::Result expected = fa::linear_search(rules, taken.key, actions);
    fa::Result seen = taken.result;
    seen.color = fa::kColorNone;
    if (seen != expected && ++differences <= 5) {
      env.fail("%s: key %s gave %s, linear search %s", what, keyText(taken.key).c_str(),
               resultText(seen).c_str(), resultText(expected).c_str());
    }
  }
  env.check(!env.results.taken().empty(), "%s: no result taken", what);
  env.results.keepResults(false);
}

std::vector<TakenResult> sendKept(Env& env, const std::vector<fa::Key>& keys, const KeyTraffic& traffic) {
  env.results.keepResults(true);
  sendKeys(env, keys, traffic);
  std::vector<TakenResult> taken = env.results.taken();
  env.results.keepResults(false);
  env.check(taken.size() == keys.size(), "%zu results kept for %zu keys", taken.size(), keys.size());
  return taken;
}

KeyTraffic fullRate() {
  KeyTraffic traffic;
  traffic.mode = KeyMode::kFull;
  return traffic;
}

KeyTraffic spaced(unsigned distance) {
  KeyTraffic traffic;
  traffic.mode = KeyMode::kGaps;
  traffic.burstMin = 1;
  traffic.burstMax = 1;
  traffic.gapMin = distance - 1;
  traffic.gapMax = distance - 1;
  return traffic;
}

uint32_t reservedCount(Env& env) { return env.apb.read(kRsvdCount); }

void clearReservedIrq(Env& env) {
  env.apb.write(reg::kIrqStatus, kIrqReservedKey);
  env.reference.current().clear_irq_events(fa::kIrqEventReservedKey);
}

}  // namespace mac
}  // namespace tb
