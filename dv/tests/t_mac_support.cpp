// MAC profile test support

#include "mac.h"

#include <algorithm>

namespace tb {
namespace mac {

fa::Word128 macWord(uint64_t address) { return fa::Word128{address & kMacMask, 0}; }

fa::Command writePcpColorRaw(unsigned pcp, unsigned color) {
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

fa::Rule macRule(unsigned number, unsigned actionIndex, uint64_t src, unsigned srcLen, uint64_t dst,
                 unsigned dstLen) {
  fa::Rule rule = macRule(number, actionIndex, dst, dstLen);
  rule.src = macWord(src);
  rule.src_len = srcLen;
  return rule;
}

fa::Rule macRule(unsigned number, unsigned actionIndex, uint64_t src, unsigned srcLen, uint64_t dst,
                 unsigned dstLen, uint16_t ethertypeLow, uint16_t ethertypeHigh) {
  fa::Rule rule = macRule(number, actionIndex, src, srcLen, dst, dstLen);
  rule.sport_low = ethertypeLow;
  rule.sport_high = ethertypeHigh;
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

fa::Key macKey(uint64_t src, uint64_t dst, uint16_t ethertype, unsigned pcp, unsigned vlan, unsigned inPort,
               unsigned frameLen) {
  fa::Key key;
  key.profile = fa::kMac;
  key.src = macWord(src);
  key.dst = macWord(dst);
  key.ethertype = ethertype;
  key.pcp = uint8_t(pcp & 7);
  key.vlan = uint16_t(vlan & 0xfff);
  key.in_port = uint8_t(inPort & 0x3f);
  key.frame_len = uint16_t(frameLen & 0x3fff);
  return key;
}

fa::Key randomMacKey(Rng& rng) {
  fa::Key key = randomKey(rng, fa::kIpv4);
  key.profile = fa::kMac;
  key.src = fa::Word128{rng.next(), rng.next()};
  key.dst = fa::Word128{rng.next(), rng.next()};
  static const uint16_t common[] = {0x0800, 0x86dd, 0x0806, 0x8100, 0x88a8, 0x88cc, 0x8847, 0x22f0};
  key.ethertype = rng.below(2) ? common[rng.below(8)] : uint16_t(rng.next());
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
  slot.addr = fa::mac_lane(src, dst);
  slot.addr_len_a = srcLen;
  slot.addr_len_b = dstLen;
  return slot;
}

fa::TcamEntry macEntry(unsigned rule, unsigned actionIndex, uint64_t src, unsigned srcLen, uint64_t dst,
                       unsigned dstLen) {
  fa::TcamEntry entry = wildcardEntry(fa::kKindMac, rule, actionIndex);
  entry.lane_mask = fa::mac_lane(fa::mac_prefix_mask(srcLen), fa::mac_prefix_mask(dstLen));
  entry.lane_value = fa::mac_lane(src, dst) & entry.lane_mask;
  return entry;
}

Positions macPositions(unsigned dstBits, unsigned srcBits) {
  Positions positions{};
  unsigned next = 0;
  for (unsigned i = 0; i < dstBits && next < positions.size(); ++i) positions[next++] = uint16_t(kPosMacDst + 47 - i);
  for (unsigned i = 0; i < srcBits && next < positions.size(); ++i) positions[next++] = uint16_t(kPosMacSrc + 47 - i);
  for (unsigned i = 0; next < positions.size(); ++i) positions[next++] = uint16_t(kPosMacDst + 47 - dstBits - i);
  return positions;
}

void writePcpColor(Env& env, unsigned pcp, unsigned color) { runDone(env, fa::cmd_write_pcp_color(pcp, color)); }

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

fa::Key near(Rng& rng, const fa::Rule& rule) {
  fa::Key key = macHit(rng, rule);
  switch (rng.below(8)) {
    case 0:
      key.src.lo ^= uint64_t{1} << rng.below(48);
      break;
    case 1:
      key.dst.lo ^= uint64_t{1} << rng.below(48);
      break;
    case 2:
      key.ethertype ^= uint16_t(1u << rng.below(16));
      break;
    case 3:
      key.pcp ^= uint8_t(1u << rng.below(3));
      break;
    case 4:
      key.vlan ^= uint16_t(1u << rng.below(12));
      break;
    case 5:
      key.in_port ^= uint8_t(1u << rng.below(6));
      break;
    case 6:
      key.frame_len = uint16_t(rng.below(2) ? rule.frame_len_high + 1 : rule.frame_len_low - 1) & 0x3fff;
      break;
    default:
      // Change only fields that a MAC key ignores
      key.sport = uint16_t(rng.next());
      key.dport = uint16_t(rng.next());
      key.proto = uint8_t(rng.next());
      key.dscp = uint8_t(rng.below(64));
      key.src.hi = rng.next();
      key.dst.lo ^= uint64_t(rng.below(0xffff) + 1) << 48;
      break;
  }
  return key;
}

fa::Key hitAny(Rng& rng, const fa::Rule& rule) {
  if (rule.profile == fa::kMac) return macHit(rng, rule);
  fa::Key key = keyForRule(rng, rule);
  key.ethertype = uint16_t(rng.next());
  key.pcp = uint8_t(rng.below(8));
  return key;
}

fa::Key nearAny(Rng& rng, const fa::Rule& rule) {
  if (rule.profile == fa::kMac) return near(rng, rule);
  return perturb(rng, hitAny(rng, rule));
}

std::vector<fa::Key> keysFor(Rng& rng, const std::vector<fa::Rule>& rules, unsigned hits,
                             unsigned misses) {
  std::vector<fa::Key> keys;
  for (const fa::Rule& rule : rules) {
    for (unsigned i = 0; i < hits; ++i) keys.push_back(hitAny(rng, rule));
    for (unsigned i = 0; i < misses; ++i) keys.push_back(nearAny(rng, rule));
  }
  return keys;
}

std::vector<fa::Key> boundaryKeys(Rng& rng, const fa::Rule& rule) {
  std::vector<fa::Key> keys;
  const fa::Key base = macHit(rng, rule);
  keys.push_back(base);

  // Lowest compared and highest ignored bit of each address prefix
  struct Field {
    fa::Word128 fa::Key::*member;
    unsigned length;
  };
  for (const Field& field : {Field{&fa::Key::src, rule.src_len}, Field{&fa::Key::dst, rule.dst_len}}) {
    unsigned length = std::min(field.length, 48u);
    for (unsigned bit : {48 - length, 47 - length}) {
      if (bit >= 48) continue;
      fa::Key key = base;
      (key.*field.member).lo ^= uint64_t{1} << bit;
      keys.push_back(key);
    }
  }

  // Each bound of the EtherType and frame length ranges, inside and outside
  for (int delta : {-1, 0}) {
    fa::Key key = base;
    if (int(rule.sport_low) + delta >= 0) {
      key.ethertype = uint16_t(rule.sport_low + delta);
      keys.push_back(key);
    }
    key = base;
    if (int(rule.sport_high) - delta <= 0xffff) {
      key.ethertype = uint16_t(rule.sport_high - delta);
      keys.push_back(key);
    }
    key = base;
    if (int(rule.frame_len_low) + delta >= 0) {
      key.frame_len = uint16_t(rule.frame_len_low + delta);
      keys.push_back(key);
    }
    key = base;
    if (int(rule.frame_len_high) - delta <= 0x3fff) {
      key.frame_len = uint16_t(rule.frame_len_high - delta);
      keys.push_back(key);
    }
  }

  // Each PCP and ingress port bit, and the VLAN
  for (unsigned bit = 0; bit < 3; ++bit) {
    fa::Key key = base;
    key.pcp ^= uint8_t(1u << bit);
    keys.push_back(key);
  }
  for (unsigned bit = 0; bit < 6; ++bit) {
    fa::Key key = base;
    key.in_port ^= uint8_t(1u << bit);
    keys.push_back(key);
  }
  fa::Key key = base;
  key.vlan ^= uint16_t(1u << rng.below(12));
  keys.push_back(key);
  return keys;
}

void readRuleWithLinks(Env& env, unsigned rule) {
  place::readRule(env, rule);
  const fa::Model& model = env.reference.current();
  std::vector<fa::CopyAddr> copies = model.copies_of(rule);
  for (const fa::CopyAddr& copy : copies) {
    while (env.reference.pushed() - env.reference.popped() >= kQueueDepth / 2) env.host.poll();
    env.host.push(fa::cmd_raw_link_read(copy.addr, copy.tcam));
  }
  env.host.drain();
}

const char* profileName(unsigned profile) {
  switch (profile) {
    case fa::kIpv4:
      return "IPv4";
    case fa::kIpv6:
      return "IPv6";
    case fa::kMac:
      return "MAC";
    default:
      return "reserved";
  }
}

uint32_t reservedCount(Env& env) { return env.apb.read(kRsvdCount); }

void clearReservedIrq(Env& env) {
  env.apb.write(reg::kIrqStatus, kIrqReservedKey);
  env.reference.current().clear_irq_events(fa::kIrqEventReservedKey);
}

}  // namespace mac
}  // namespace tb
