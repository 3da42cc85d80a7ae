// Smoke, field and default tests

#include "common.h"

namespace tb {
namespace {

fa::Key ipv4Key(uint32_t src, uint32_t dst) {
  fa::Key key;
  key.profile = fa::kIpv4;
  key.src = ipv4(src);
  key.dst = ipv4(dst);
  key.frame_len = 64;
  return key;
}

// Place an IPv4 rule in the h0 or h1 bucket of partition 0 for a key it matches
unsigned placeIpv4(Env& env, const fa::Slot& slot, const fa::Key& sample, unsigned half,
                   unsigned slotIndex) {
  unsigned bucket = probedBucket(env.reference.current(), 0, half, sample);
  return writeSlot(env, half, bucket, slotIndex, slot);
}

}  // namespace

TB_TEST(t_smoke, 101) {
  // Check the port packing against the model's own
  for (unsigned i = 0; i < 200; ++i) {
    fa::Key key = randomKey(env.rng(), i % 2);
    fa::KeyBits reference = fa::pack_key(key);
    WideBits packed = packKey(key);
    bool same = true;
    for (unsigned w = 0; w < fa::KeyBits::kWords; ++w)
      same = same && packed.words()[w] == reference.word[w];
    env.check(same, "key packing differs from the model's for %s", keyText(key).c_str());
    uint64_t bits = env.rng().next() & ((uint64_t(1) << fa::kResultW) - 1);
    env.check(unpackResult(bits) == fa::unpack_result(bits),
              "result unpacking differs from the model's for 0x%010llx", (unsigned long long)bits);
  }

  env.startUp();
  env.check(env.apb.read(reg::kId) == reg::kIdValue, "ID register");

  // Program a partition on the low destination bits
  setupPartition(env, 0, fa::kIpv4, positionsFrom(kPosLane0));
  writeAction(env, 1, action(true, 3));
  writeAction(env, 2, action(false, 0, 12));
  writeDefault(env, fa::kIpv4, false, action(true, 0, 10));

  // Install three rules by raw writes
  const uint32_t host = 0x0a000101;
  placeIpv4(env, ipv4Slot(5, 1, 0xc0a80000, 16, host, 32), ipv4Key(0xc0a80001, host), 0, 0);
  placeIpv4(env, ipv4Slot(9, 2, 0, 0, host, 32), ipv4Key(0x01020304, host), 1, 2);
  placeIpv4(env, ipv4Slot(3, 2, 0, 0, 0x0a000200, 32), ipv4Key(0, 0x0a000200), 0, 1);
  env.progress("three rules written");

  // Send keys that hit each rule and keys that miss
  std::vector<fa::Key> keys;
  for (unsigned i = 0; i < 200; ++i) {
    uint32_t src = (i % 4 == 0) ? 0xc0a80000 | (i & 0xffff) : uint32_t(env.rng().next());
    uint32_t dst = (i % 5 == 0) ? 0x0a000200 : (i % 7 == 0) ? 0x0a000102 : host;
    keys.push_back(ipv4Key(src, dst));
  }
  KeyTraffic traffic;
  traffic.mode = KeyMode::kGaps;
  ReadyPattern ready;
  ready.mode = ReadyMode::kRandom;
  sendKeys(env, keys, traffic, ready);
  env.progress("%llu results checked, %llu hits", (unsigned long long)env.results.checked(),
               (unsigned long long)env.results.hitCount());
  env.check(env.results.hitCount() > 0, "no key hit a rule");
}

}  // namespace tb

namespace tb {
namespace {

fa::Rule hostRule(unsigned number, unsigned actionIndex, uint32_t dst, unsigned dstLen = 32) {
  fa::Rule rule;
  rule.number = number;
  rule.action = actionIndex;
  rule.profile = fa::kIpv4;
  rule.dst = ipv4(dst);
  rule.dst_len = dstLen;
  return rule;
}

fa::ActionSet numberedActions(unsigned count) {
  fa::ActionSet actions;
  for (unsigned i = 0; i < count; ++i) {
    actions.table[i] = action(i % 3 != 0, i % 64, (i * 7) % 64);
    actions.table[i].mirror_en = i % 5 == 0;
    actions.table[i].mirror_session = i % 8;
    actions.table[i].cpu_copy = i % 4 == 1;
  }
  actions.default_action[fa::kIpv4] = action(true, 0, 33);
  actions.default_action[fa::kIpv6] = action(false, 17, 0);
  actions.fail_safe[fa::kIpv4] = action(false, 0, 1);
  actions.fail_safe[fa::kIpv6] = action(false, 0, 2);
  return actions;
}

KeyTraffic gaps() {
  KeyTraffic traffic;
  traffic.mode = KeyMode::kGaps;
  return traffic;
}

ReadyPattern randomReady(double probability = 0.7) {
  ReadyPattern ready;
  ready.mode = ReadyMode::kRandom;
  ready.probability = probability;
  return ready;
}

}  // namespace

TB_TEST(t_fields, 102) {
  env.startUp();
  std::vector<fa::Rule> rules;
  const uint32_t base = 0x0a010000;

  // One rule for each field, then a catch-all per host
  fa::Rule rule = hostRule(1, 1, base + 1);
  rule.src = ipv4(0xc0a80000);
  rule.src_len = 16;
  rules.push_back(rule);
  rule = hostRule(2, 2, base + 2);
  rule.sport_low = 1024;
  rule.sport_high = 2047;
  rules.push_back(rule);
  rule = hostRule(3, 3, base + 3);
  rule.dport_low = rule.dport_high = 80;
  rules.push_back(rule);
  rule = hostRule(4, 4, base + 4);
  rule.proto = 6;
  rule.proto_any = false;
  rules.push_back(rule);
  rule = hostRule(5, 5, base + 5);
  rule.dscp = 46;
  rule.dscp_mask = 0x3f;
  rules.push_back(rule);
  rule = hostRule(6, 6, base + 6);
  rule.dscp = 0x20;
  rule.dscp_mask = 0x30;
  rules.push_back(rule);
  rule = hostRule(7, 7, base + 7);
  rule.tcp_flags = 0x02;
  rule.tcp_flags_mask = 0x12;
  rules.push_back(rule);
  rule = hostRule(8, 8, base + 8);
  rule.vlan = 100;
  rule.vlan_any = false;
  rules.push_back(rule);
  rule = hostRule(9, 9, base + 9);
  rule.in_port = 5;
  rule.in_port_mask = 0x3f;
  rules.push_back(rule);
  rule = hostRule(10, 10, base + 10);
  rule.in_port = 0x08;
  rule.in_port_mask = 0x38;
  rules.push_back(rule);
  rule = hostRule(11, 11, base + 11);
  rule.frag = 1;
  rule.frag_mask = 3;
  rules.push_back(rule);
  rule = hostRule(12, 12, base + 12);
  rule.frame_len_low = 64;
  rule.frame_len_high = 128;
  rules.push_back(rule);
  rule = hostRule(13, 13, base + 13);
  rule.src = ipv4(0x0a000000);
  rule.src_len = 8;
  rule.dport_low = rule.dport_high = 443;
  rule.proto = 17;
  rule.proto_any = false;
  rule.vlan = 7;
  rule.vlan_any = false;
  rules.push_back(rule);
  rules.push_back(hostRule(14, 14, base + 14, 31));
  rules.push_back(hostRule(15, 15, base + 16, 30));
  for (unsigned i = 1; i <= 16; ++i) rules.push_back(hostRule(100 + i, 20 + i, base + i));
  rules.push_back(hostRule(8000, 40, base, 16));

  fa::ActionSet actions = numberedActions(48);
  std::array<fa::PartCfg, fa::kNumPartitions> parts{};
  parts[0] = partition(fa::kIpv4, positionsFrom(kPosLane0));
  installRules(env, rules, parts, actions);

  // Hits and one-bit misses of every rule
  std::vector<fa::Key> keys = keysAround(env.rng(), rules, 4, 10);
  crossCheck(env, rules, actions, keys);
  sendKeys(env, keys, gaps(), randomReady());
  env.progress("%llu results checked, %llu hits", (unsigned long long)env.results.checked(),
               (unsigned long long)env.results.hitCount());
}

TB_TEST(t_default, 105) {
  env.startUp();
  std::vector<fa::Key> keys;
  for (unsigned i = 0; i < 400; ++i) keys.push_back(randomKey(env.rng(), i % 3 == 0));

  // Defaults of both profiles with no partition enabled
  writeDefault(env, fa::kIpv4, false, action(true, 9, 0));
  writeDefault(env, fa::kIpv6, false, action(false, 0, 21));
  writeDefault(env, fa::kIpv4, true, action(false, 0, 3));
  sendKeys(env, keys, gaps(), randomReady());
  env.check(env.results.hitCount() == 0, "%llu hits with an empty table",
            (unsigned long long)env.results.hitCount());

  // Change the defaults while keys flow
  env.progress("writing defaults under traffic");
  KeyTraffic traffic;
  traffic.mode = KeyMode::kBernoulli;
  traffic.load = 0.8;
  startKeys(env, keys, traffic);
  for (unsigned i = 0; i < 40 && env.keys.budget() > 0; ++i) {
    fa::Action next = action(i % 2, i % 64, (i * 5) % 64);
    next.mirror_en = i % 3 == 0;
    next.mirror_session = i % 8;
    env.host.push(fa::cmd_write_default(i % 2, false, next));
    env.host.poll();
  }
  waitResults(env);
  env.host.drain();

  // An IPv4 partition leaves IPv6 keys on their default
  setupPartition(env, 0, fa::kIpv4, positionsFrom(kPosSport));
  for (unsigned sport = 0; sport < 8; ++sport) {
    fa::Key sample;
    sample.sport = uint16_t(sport);
    fa::Slot slot = ipv4Slot(sport, 1, 0, 0, 0, 0);
    slot.sport = sport;
    slot.sport_len = 16;
    writeSlot(env, 0, probedBucket(env.reference.current(), 0, 0, sample), 0, slot);
  }
  writeAction(env, 1, action(true, 1, 1));
  for (fa::Key& key : keys) key.sport = uint16_t(key.sport % 8);
  sendKeys(env, keys, gaps(), randomReady());
}

TB_TEST(t_ranges, 106) {
  env.startUp();
  setupPartition(env, 0, fa::kIpv4, positionsFrom(kPosLane0));
  writeAction(env, 1, action(true, 5, 0));

  // Checkers at the edges of each field
  struct Checker {
    unsigned field;
    uint16_t low;
    uint16_t high;
  };
  const Checker checkers[] = {
      {fa::kRangeSport, 0, 65535},    {fa::kRangeDport, 1, 65534},
      {fa::kRangeFrameLen, 64, 1518}, {fa::kRangeDport, 1024, 1024},
      {fa::kRangeSport, 0, 0},        {fa::kRangeDport, 65535, 65535},
      {fa::kRangeOff, 0, 65535},      {fa::kRangeFrameLen, 0, 16383},
      {fa::kRangeSport, 5000, 4000},  {fa::kRangeSport, 1, 65534},
  };
  const unsigned count = sizeof checkers / sizeof checkers[0];
  for (unsigned i = 0; i < count; ++i) {
    writeRange(env, i, checkers[i].field, checkers[i].low, checkers[i].high);
    env.host.run(fa::cmd_raw_range_read(i));
  }

  // One rule per checker, and one needing two checkers
  const uint32_t base = 0x0a020000;
  for (unsigned i = 0; i <= count; ++i) {
    fa::Slot slot = ipv4Slot(10 + i, 1, 0, 0, base + i, 32);
    slot.range_req = i < count ? 1u << i : 0x3;
    fa::Key sample;
    sample.dst = ipv4(base + i);
    writeSlot(env, 0, probedBucket(env.reference.current(), 0, 0, sample), i % 4, slot);
  }

  // Keys on both sides of every bound
  const uint16_t ports[] = {0, 1, 2, 1023, 1024, 1025, 3999, 4000, 5000, 65533, 65534, 65535};
  const uint16_t lengths[] = {0, 63, 64, 65, 1517, 1518, 1519, 9000, 16383};
  std::vector<fa::Key> keys;
  for (unsigned i = 0; i <= count; ++i) {
    for (unsigned j = 0; j < 40; ++j) {
      fa::Key key = randomKey(env.rng(), fa::kIpv4);
      key.dst = ipv4(base + i);
      key.sport = ports[env.rng().below(12)];
      key.dport = ports[env.rng().below(12)];
      key.frame_len = lengths[env.rng().below(9)];
      keys.push_back(key);
    }
  }
  sendKeys(env, keys, gaps(), randomReady());
  env.progress("checker phase: %llu results, %llu hits", (unsigned long long)env.results.checked(),
               (unsigned long long)env.results.hitCount());

  // Port ranges placed by software, from a fresh reset
  env.startUp();
  std::vector<fa::Rule> rules;
  fa::Rule rule = hostRule(1, 1, base + 1);
  rule.dport_low = 1;
  rule.dport_high = 65534;
  rules.push_back(rule);
  rule = hostRule(2, 2, base + 2);
  rule.sport_low = 0;
  rule.sport_high = 65535;
  rules.push_back(rule);
  rule = hostRule(3, 3, base + 3);
  rule.sport_low = 1024;
  rule.sport_high = 65535;
  rule.dport_low = 1;
  rule.dport_high = 1023;
  rules.push_back(rule);
  rule = hostRule(4, 4, base + 4);
  rule.frame_len_low = 100;
  rule.frame_len_high = 200;
  rules.push_back(rule);
  rule = hostRule(5, 5, base + 5);
  rule.sport_low = 1;
  rule.sport_high = 65534;
  rule.dport_low = 1;
  rule.dport_high = 65534;
  rules.push_back(rule);
  for (unsigned i = 1; i <= 5; ++i) rules.push_back(hostRule(50 + i, 10, base + i));
  fa::ActionSet actions = numberedActions(16);
  std::array<fa::PartCfg, fa::kNumPartitions> parts{};
  parts[0] = partition(fa::kIpv4, positionsFrom(kPosLane0));
  installRules(env, rules, parts, actions);
  for (unsigned i = 0; i < fa::kNumRanges; ++i) env.host.push(fa::cmd_raw_range_read(i));
  env.host.drain();

  keys.clear();
  for (unsigned i = 1; i <= 5; ++i) {
    for (unsigned j = 0; j < 60; ++j) {
      fa::Key key = randomKey(env.rng(), fa::kIpv4);
      key.dst = ipv4(base + i);
      key.sport = ports[env.rng().below(12)];
      key.dport = ports[env.rng().below(12)];
      key.frame_len = uint16_t(env.rng().range(95, 205));
      keys.push_back(key);
    }
  }
  crossCheck(env, rules, actions, keys);
  sendKeys(env, keys, gaps(), randomReady());
}

TB_TEST(t_tcam_priority, 104) {
  env.startUp();
  setupPartition(env, 0, fa::kIpv4, positionsFrom(kPosLane0));
  setupPartition(env, 1, fa::kIpv6, positionsFrom(kPosLane0 + 112));
  for (unsigned i = 1; i <= 12; ++i) writeAction(env, i, action(i % 2, i, i));

  const uint32_t host = 0x0a030001;
  auto tcamIpv4 = [](unsigned rule, unsigned actionIndex, uint32_t dst, unsigned dstLen) {
    fa::TcamEntry entry;
    entry.kind = fa::kKindIpv4;
    entry.state = fa::kValid;
    entry.rule = rule;
    entry.action = actionIndex;
    entry.lane_value = fa::Word128{dst, 0};
    for (unsigned i = 0; i < dstLen; ++i) entry.lane_mask.set_bit(31 - i, true);
    return entry;
  };

  // Slot rules and TCAM rules that overlap
  fa::Key sample;
  sample.dst = ipv4(host);
  unsigned bucket = probedBucket(env.reference.current(), 0, 0, sample);
  writeSlot(env, 0, bucket, 0, ipv4Slot(20, 1, 0, 0, host, 32));
  writeTcam(env, 5, tcamIpv4(10, 2, host & 0xffff0000, 16));
  fa::TcamEntry withProto = tcamIpv4(30, 3, host, 32);
  withProto.common_value.put(32, 8, 6);
  withProto.common_mask.put(32, 8, 0xff);
  writeTcam(env, 6, withProto);

  // Equal rule numbers: the slot wins over the TCAM, the lower entry over a higher one
  sample.dst = ipv4(host + 4);
  bucket = probedBucket(env.reference.current(), 0, 1, sample);
  writeSlot(env, 1, bucket, 3, ipv4Slot(40, 4, 0, 0, host + 4, 32));
  writeTcam(env, 9, tcamIpv4(40, 5, host + 4, 32));
  writeTcam(env, 20, tcamIpv4(50, 6, host + 8, 32));
  writeTcam(env, 3, tcamIpv4(50, 7, host + 8, 32));
  fa::TcamEntry pending = tcamIpv4(1, 8, host + 8, 32);
  pending.state = fa::kPending;
  writeTcam(env, 0, pending);

  // IPv6 pair in the TCAM, and a pair whose rule numbers differ
  auto tcamIpv6 = [](unsigned rule, unsigned actionIndex, bool second, const fa::Word128& value,
                     unsigned length) {
    fa::TcamEntry entry;
    entry.kind = second ? fa::kKindIpv6Second : fa::kKindIpv6First;
    entry.state = fa::kValid;
    entry.rule = rule;
    entry.action = actionIndex;
    entry.lane_value = value;
    for (unsigned i = 0; i < length; ++i) entry.lane_mask.set_bit(127 - i, true);
    return entry;
  };
  const fa::Word128 src6 = word128(0x20010db800010000ull, 0);
  const fa::Word128 dst6 = word128(0x20010db8ffff0000ull, 0);
  writeTcam(env, 10, tcamIpv6(60, 9, false, src6, 64));
  writeTcam(env, 11, tcamIpv6(60, 9, true, dst6, 48));
  writeTcam(env, 12, tcamIpv6(61, 10, false, src6, 48));
  writeTcam(env, 13, tcamIpv6(62, 10, true, dst6, 32));
  for (unsigned entry : {0u, 3u, 5u, 10u, 11u}) env.host.push(fa::cmd_raw_tcam_read(entry, 2));
  env.host.drain();

  // Keys on and around every entry
  std::vector<fa::Key> keys;
  for (unsigned i = 0; i < 400; ++i) {
    fa::Key key = randomKey(env.rng(), i % 4 == 3);
    if (key.profile == fa::kIpv4) {
      key.dst = ipv4((host & 0xffff0000) | (env.rng().below(4) ? env.rng().below(12) : key.dst.lo));
      if (env.rng().below(2)) key.proto = 6;
    } else {
      key.src = src6;
      key.src.lo = env.rng().next();
      if (env.rng().below(4) == 0) key.src.hi ^= 1;
      key.dst = dst6;
      key.dst.lo = env.rng().next();
      key.dst.hi |= env.rng().below(2) ? 0 : 0xffff;
    }
    keys.push_back(key);
  }
  sendKeys(env, keys, gaps(), randomReady());
  env.progress("%llu results checked, %llu hits", (unsigned long long)env.results.checked(),
               (unsigned long long)env.results.hitCount());
}

TB_TEST(t_ipv6, 103) {
  env.startUp();

  // IPv6 rules placed by software on the top source bits
  std::vector<fa::Rule> rules;
  for (unsigned i = 0; i < 24; ++i) {
    fa::Rule rule;
    rule.number = 100 + i * 3;
    rule.action = 1 + i % 8;
    rule.profile = fa::kIpv6;
    rule.src = word128(0x20010db800000000ull | (uint64_t(i % 6) << 32), 0);
    rule.src_len = 40 + i % 4 * 8;
    rule.dst = word128(0xfd00000000000000ull | (uint64_t(i) << 40), 0);
    rule.dst_len = i % 3 ? 24 : 0;
    if (i % 4 == 1) {
      rule.dport_low = 443;
      rule.dport_high = 443;
      rule.proto = 6;
      rule.proto_any = false;
    }
    if (i % 5 == 2) {
      rule.dscp = 10;
      rule.dscp_mask = 0x3f;
      rule.vlan = 20;
      rule.vlan_any = false;
    }
    rules.push_back(rule);
  }
  fa::Rule v4 = hostRule(5, 2, 0x0a040001);
  rules.push_back(v4);
  fa::ActionSet actions = numberedActions(16);
  std::array<fa::PartCfg, fa::kNumPartitions> parts{};
  parts[0] = partition(fa::kIpv4, positionsFrom(kPosLane0));
  parts[1] = partition(fa::kIpv6, positionsFrom(kPosLane0 + 112));
  installRules(env, rules, parts, actions);

  std::vector<fa::Key> keys = keysAround(env.rng(), rules, 6, 6);
  crossCheck(env, rules, actions, keys);
  sendKeys(env, keys, gaps(), randomReady());

  // A pair whose second half is still pending
  const fa::Word128 src = word128(0x20010db8aaaa0000ull, 0);
  const fa::Word128 dst = word128(0xfd99000000000000ull, 0);
  fa::Key sample;
  sample.profile = fa::kIpv6;
  sample.src = src;
  unsigned bucket = probedBucket(env.reference.current(), 1, 0, sample);
  fa::Slot first = ipv6Half(7, 3, false, src, 32);
  fa::Slot second = ipv6Half(7, 3, true, dst, 16);
  second.state = fa::kPending;
  unsigned address = writeSlot(env, 2, bucket, 2, first);
  writeSlot(env, 2, bucket, 3, second);
  env.progress("pair at slot 0x%04x with its second half pending", address);

  std::vector<fa::Key> pairKeys;
  for (unsigned i = 0; i < 120; ++i) {
    fa::Key key = randomKey(env.rng(), fa::kIpv6);
    key.src = src;
    key.src.lo = env.rng().next();
    key.dst = dst;
    key.dst.lo = env.rng().next();
    if (i % 10 == 0) key.dst.hi ^= 1ull << 63;
    pairKeys.push_back(key);
  }
  sendKeys(env, pairKeys, gaps(), randomReady());
  uint64_t hitsBefore = env.results.hitCount();

  // Turn the second half valid while the keys run
  KeyTraffic traffic;
  traffic.mode = KeyMode::kBernoulli;
  traffic.load = 0.9;
  startKeys(env, pairKeys, traffic);
  env.tick(30);
  second.state = fa::kValid;
  pushSlot(env, fa::slot_address(2, bucket, 3), second);
  env.host.drain();
  waitResults(env);
  sendKeys(env, pairKeys, gaps(), randomReady());
  env.check(env.results.hitCount() > hitsBefore, "the completed pair never hit");
}

}  // namespace tb
