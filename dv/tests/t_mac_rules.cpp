// MAC rule and key support

#include "mac_rules.h"

#include <algorithm>

#include "place.h"

namespace tb {
namespace macrules {

namespace {

uint64_t randomMac(Rng& rng) { return rng.next() & kMacMask; }

// Random value with the top len bits of a 48-bit field taken from the rule
uint64_t withinPrefix48(Rng& rng, uint64_t value, unsigned length) {
  if (length >= 48) return value & kMacMask;
  uint64_t keep = length == 0 ? 0 : (kMacMask << (48 - length)) & kMacMask;
  return (value & keep) | (randomMac(rng) & ~keep & kMacMask);
}

fa::Word128 withGarbage(Rng& rng, uint64_t mac) {
  return fa::Word128{(rng.next() & ~kMacMask) | (mac & kMacMask), rng.next()};
}

unsigned maskedValue(Rng& rng, unsigned value, unsigned mask, unsigned width) {
  unsigned random = rng.below(1u << width);
  return (random & ~mask) | (value & mask);
}

}  // namespace

fa::Action defaultAction() {
  fa::Action result = action(false, 0, 4);
  result.mirror_en = true;
  result.mirror_session = 2;
  return result;
}

fa::Action failSafeAction() {
  fa::Action result = action(false, 0, 5);
  result.cpu_copy = true;
  return result;
}

fa::Word128 address(uint64_t mac) { return fa::Word128{mac & kMacMask, 0}; }

fa::Rule rule(unsigned number, unsigned actionIndex, uint64_t src, unsigned srcLen, uint64_t dst,
              unsigned dstLen) {
  fa::Rule result;
  result.number = number;
  result.action = actionIndex;
  result.profile = fa::kMac;
  result.src = address(src);
  result.src_len = srcLen;
  result.dst = address(dst);
  result.dst_len = dstLen;
  return result;
}

fa::Key randomKey(Rng& rng) {
  fa::Key key = tb::randomKey(rng, fa::kIpv4);
  key.profile = fa::kMac;
  key.src = fa::Word128{rng.next(), rng.next()};
  key.dst = fa::Word128{rng.next(), rng.next()};
  static const uint16_t common[] = {0x0800, 0x86dd, 0x0806, 0x8100, 0x88a8, 0x88cc, 0x8847, 0x22f0};
  key.ethertype = rng.below(2) ? common[rng.below(8)] : uint16_t(rng.next());
  key.pcp = uint8_t(rng.below(8));
  return key;
}

fa::Key hit(Rng& rng, const fa::Rule& rule) {
  fa::Key key = randomKey(rng);
  key.src = withGarbage(rng, withinPrefix48(rng, rule.src.lo, rule.src_len));
  key.dst = withGarbage(rng, withinPrefix48(rng, rule.dst.lo, rule.dst_len));
  key.ethertype = uint16_t(rng.range(rule.sport_low, rule.sport_high));
  key.pcp = uint8_t(maskedValue(rng, rule.dscp & 7, rule.dscp_mask & 7, 3));
  if (!rule.vlan_any) key.vlan = rule.vlan;
  key.in_port = uint8_t(maskedValue(rng, rule.in_port, rule.in_port_mask, 6));
  key.frame_len = uint16_t(rng.range(rule.frame_len_low, rule.frame_len_high));
  return key;
}

fa::Key near(Rng& rng, const fa::Rule& rule) {
  fa::Key key = hit(rng, rule);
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
  if (rule.profile == fa::kMac) return hit(rng, rule);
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
  const fa::Key base = hit(rng, rule);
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

void writeActions(Env& env) {
  place::writeActions(env);
  env.host.push(fa::cmd_write_default(fa::kMac, false, defaultAction()));
  env.host.push(fa::cmd_write_default(fa::kMac, true, failSafeAction()));
  env.host.drain();
}

fa::ActionSet actionSet() {
  fa::ActionSet actions;
  for (unsigned index = 1; index < 64; ++index) actions.table[index] = action(true, index);
  actions.default_action[fa::kIpv4] = action(false, 0, 1);
  actions.default_action[fa::kIpv6] = action(false, 0, 2);
  actions.default_action[fa::kMac] = defaultAction();
  fa::Action failSafe = action(false, 0, 3);
  failSafe.cpu_copy = true;
  actions.fail_safe[fa::kIpv4] = failSafe;
  actions.fail_safe[fa::kIpv6] = failSafe;
  actions.fail_safe[fa::kMac] = failSafeAction();
  return actions;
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

}  // namespace macrules
}  // namespace tb
