// Helpers shared by the top-level tests

#include "common.h"

#include <algorithm>

namespace tb {

Positions positionsFrom(uint16_t first) {
  Positions positions{};
  for (unsigned i = 0; i < positions.size(); ++i) positions[i] = uint16_t(first + i);
  return positions;
}

fa::Word128 ipv4(uint32_t address) { return fa::Word128{address, 0}; }

fa::Word128 word128(uint64_t high, uint64_t low) { return fa::Word128{low, high}; }

void runDone(Env& env, const fa::Command& command) {
  fa::Completion completion = env.host.run(command);
  env.check(completion.status == fa::kDone, "%s completed with %s", fa::opcode_name(command.opcode),
            fa::status_name(completion.status));
}

void setupPartition(Env& env, unsigned partition, unsigned profile, const Positions& positions) {
  fa::PartCfg config;
  config.enable = true;
  config.profile = profile;
  config.pos = positions;
  runDone(env, fa::cmd_setup_partition(partition, config));
}

void writeAction(Env& env, unsigned index, const fa::Action& action, unsigned upsetBits) {
  unsigned check = unsigned(fa::action_word(action) >> fa::kActionW) & 0x7f;
  runDone(env, fa::cmd_write_action(index, action, upsetBits > 0, check ^ ((1u << upsetBits) - 1)));
}

void writeDefault(Env& env, unsigned profile, bool failSafe, const fa::Action& action) {
  runDone(env, fa::cmd_write_default(profile, failSafe, action));
}

void writeRange(Env& env, unsigned checker, unsigned field, uint16_t low, uint16_t high) {
  fa::RangeCfg config;
  config.field = field;
  config.low = low;
  config.high = high;
  runDone(env, fa::cmd_raw_range_write(checker, config));
}

void insertRule(Env& env, const fa::Rule& rule) { runDone(env, fa::cmd_insert(rule)); }

unsigned insertStatus(Env& env, const fa::Rule& rule) { return env.host.run(fa::cmd_insert(rule)).status; }

void writeDefaults(Env& env, const fa::ActionSet& actions) {
  for (unsigned profile = 0; profile < fa::kNumProfiles; ++profile) {
    writeDefault(env, profile, false, actions.default_action[profile]);
    writeDefault(env, profile, true, actions.fail_safe[profile]);
  }
}

void setupPartitionStatus(Env& env, unsigned partition, unsigned profile, const Positions& positions,
                          unsigned status) {
  fa::PartCfg config;
  config.enable = true;
  config.profile = profile;
  config.pos = positions;
  fa::Completion completion = env.host.run(fa::cmd_setup_partition(partition, config));
  env.check(completion.status == status, "SETUP_PARTITION of profile %u completed with %s, expected %s", profile,
            fa::status_name(completion.status), fa::status_name(status));
}

fa::Slot ipv4Slot(unsigned rule, unsigned action, uint32_t src, unsigned srcLen, uint32_t dst,
                  unsigned dstLen) {
  fa::Slot slot;
  slot.kind = fa::kKindIpv4;
  slot.state = fa::kValid;
  slot.rule = rule;
  slot.action = action;
  slot.addr = fa::Word128{(uint64_t(src) << 32) | dst, 0};
  slot.addr_len_a = srcLen;
  slot.addr_len_b = dstLen;
  return slot;
}

fa::Slot ipv6Half(unsigned rule, unsigned action, bool second, const fa::Word128& address,
                  unsigned length) {
  fa::Slot slot;
  slot.kind = second ? fa::kKindIpv6Second : fa::kKindIpv6First;
  slot.state = fa::kValid;
  slot.rule = rule;
  slot.action = action;
  slot.addr = address;
  slot.addr_len_a = length;
  return slot;
}

void pushSlot(Env& env, unsigned address, const fa::Slot& image, unsigned upsetBits) {
  fa::SlotBits bits = fa::encode_slot(image.pack());
  for (unsigned i = 0; i < upsetBits; ++i) {
    bits.set_bit(fa::kSlotCheckLsb + i, !bits.bit(fa::kSlotCheckLsb + i));
  }
  env.host.push(fa::cmd_raw_slot_write(address, 0, fa::slot_raw_word(bits, 0)));
  env.host.push(fa::cmd_raw_slot_write(address, 1, fa::slot_raw_word(bits, 1)));
  env.host.push(fa::cmd_raw_slot_write(address, 2, fa::slot_raw_word(bits, 2), upsetBits > 0));
}

unsigned quietSlotBit(unsigned word) {
  static const unsigned bits[3] = {32, 237, fa::kSlotCheckLsb};
  return bits[word % 3];
}

void plantSlotUpset(Env& env, unsigned address, unsigned word, unsigned bits) {
  fa::SlotBits image = env.reference.current().slot_at(address);
  for (unsigned i = 0; i < bits; ++i) {
    unsigned bit = quietSlotBit(word) + i;
    image.set_bit(bit, !image.bit(bit));
  }
  runDone(env, fa::cmd_raw_slot_write(address, word, fa::slot_raw_word(image, word), true));
}

void rewriteSlotWord(Env& env, unsigned address, unsigned word) {
  fa::SlotBits image = env.reference.current().slot_data(address);
  runDone(env, fa::cmd_raw_slot_write(address, word, fa::slot_raw_word(image, word)));
}

unsigned writeSlot(Env& env, unsigned bank, unsigned bucket, unsigned slot, const fa::Slot& image,
                   unsigned upsetBits) {
  unsigned address = fa::slot_address(bank, bucket, slot);
  pushSlot(env, address, image, upsetBits);
  env.host.drain();
  return address;
}

void writeTcam(Env& env, unsigned entry, const fa::TcamEntry& image) {
  fa::TcamBits bits = image.pack();

  // Write word 2, which holds the state, last
  for (unsigned word : {0u, 1u, 3u, 4u, 2u}) {
    env.host.push(fa::cmd_raw_tcam_write(entry, word, fa::tcam_raw_word(bits, word)));
  }
  env.host.drain();
}

unsigned probedBucket(const fa::Model& model, unsigned partition, unsigned half,
                      const fa::Key& key) {
  std::array<fa::RangeCfg, fa::kNumRanges> ranges;
  for (unsigned i = 0; i < fa::kNumRanges; ++i) ranges[i] = model.range(i);
  fa::LookupKey lookupKey = fa::build_lookup_key(key, ranges);
  unsigned gathered = fa::gather(lookupKey.gather_space, model.partition(partition).pos);
  return half ? fa::hash_h1(gathered) : fa::hash_h0(gathered);
}

std::vector<unsigned> slotsOfRule(const fa::Model& model, unsigned rule) {
  std::vector<unsigned> addresses;
  for (unsigned bank = 0; bank < fa::kNumBanks; ++bank) {
    for (unsigned bucket = 0; bucket < fa::kNumBuckets; ++bucket) {
      for (unsigned slot = 0; slot < fa::kSlotsPerBucket; ++slot) {
        fa::Slot fields = fa::Slot::unpack(model.slot(bank, bucket, slot));
        if (fields.state == fa::kValid && fields.rule == rule) {
          addresses.push_back(fa::slot_address(bank, bucket, slot));
        }
      }
    }
  }
  return addresses;
}

fa::Action action(bool permit, unsigned redirect, unsigned dscp) {
  fa::Action result;
  result.permit = permit;
  if (redirect) {
    result.redirect_en = true;
    result.redirect_port = redirect & 0x3f;
  }
  if (dscp) {
    result.dscp_en = true;
    result.dscp = dscp & 0x3f;
  }
  return result;
}

void waitResults(Env& env, uint64_t cycleLimit) {
  uint64_t start = env.cycle();
  while (env.keys.budget() > 0 || env.keys.busy() || env.results.outstanding() > 0) {
    if (env.cycle() - start > cycleLimit) {
      env.abort("keys still outstanding after %llu cycles (%llu to send, %zu in flight)",
                (unsigned long long)cycleLimit, (unsigned long long)env.keys.budget(),
                env.results.outstanding());
    }
    env.tick();
  }
}

void sendKeys(Env& env, const std::vector<fa::Key>& keys, const KeyTraffic& traffic,
              const ReadyPattern& ready) {
  if (keys.empty()) return;
  auto next = std::make_shared<size_t>(0);
  env.keys.setSource([keys, next]() { return keys[(*next)++ % keys.size()]; });
  env.keys.setBudget(keys.size());
  env.keys.setTraffic(traffic);
  env.results.setReady(ready);
  waitResults(env);
  env.results.setReady(ReadyPattern());
}

fa::Key randomKey(Rng& rng, unsigned profile) {
  fa::Key key;
  key.profile = profile;
  if (profile == fa::kMac || profile == fa::kReserved) {
    // Fill the IP-only fields too, which a MAC key must ignore
    key.src = fa::Word128{rng.next() & fa::kMacMask, 0};
    key.dst = fa::Word128{rng.next() & fa::kMacMask, 0};
    key.ethertype = uint16_t(rng.next());
    key.pcp = uint8_t(rng.below(8));
  } else if (profile == fa::kIpv4) {
    key.src = ipv4(uint32_t(rng.next()));
    key.dst = ipv4(uint32_t(rng.next()));
  } else {
    key.src = word128(rng.next(), rng.next());
    key.dst = word128(rng.next(), rng.next());
  }
  key.sport = uint16_t(rng.next());
  key.dport = uint16_t(rng.next());
  key.proto = uint8_t(rng.next());
  key.dscp = uint8_t(rng.below(64));
  key.tcp_flags = uint8_t(rng.next());
  key.vlan = uint16_t(rng.below(4096));
  key.in_port = uint8_t(rng.below(64));
  key.frag = uint8_t(rng.below(4));
  key.frame_len = uint16_t(rng.range(64, 9216));
  randomWindow(rng, key);
  return key;
}

void randomWindow(Rng& rng, fa::Key& key) {
  for (uint8_t& byte : key.window) byte = uint8_t(rng.next());

  // Take a full window in most keys, a short one or a count above 64 in the rest
  switch (rng.below(8)) {
    case 0: key.window_len = unsigned(rng.below(64)); break;
    case 1: key.window_len = unsigned(rng.range(65, 127)); break;
    default: key.window_len = fa::kWindowBytes; break;
  }
  key.l4_offset = unsigned(rng.below(64));
  key.l4_valid = rng.below(8) != 0;
}

namespace {

fa::Word128 withinPrefix(Rng& rng, const fa::Word128& value, unsigned length, unsigned width) {
  fa::Word128 result = value;
  for (unsigned i = 0; i + length < width; ++i) result.set_bit(i, rng.below(2));
  return result;
}

uint8_t masked(Rng& rng, unsigned value, unsigned mask, unsigned width) {
  unsigned random = unsigned(rng.below(1u << width));
  return uint8_t((random & ~mask) | (value & mask));
}

}  // namespace

fa::Key keyForRule(Rng& rng, const fa::Rule& rule) {
  fa::Key key = randomKey(rng, rule.profile);
  if (rule.profile == fa::kMac) {
    key.src = withinPrefix(rng, rule.src, std::min(rule.src_len, 48u), 48);
    key.dst = withinPrefix(rng, rule.dst, std::min(rule.dst_len, 48u), 48);
    key.ethertype = uint16_t(rng.range(rule.sport_low, rule.sport_high));
    key.pcp = masked(rng, rule.dscp, rule.dscp_mask & 7, 3);
    if (!rule.vlan_any) key.vlan = rule.vlan;
    key.in_port = masked(rng, rule.in_port, rule.in_port_mask, 6);
    key.frame_len = uint16_t(rng.range(rule.frame_len_low, rule.frame_len_high));
    return key;
  }
  unsigned width = rule.profile == fa::kIpv4 ? 32 : 128;
  key.src = withinPrefix(rng, rule.src, rule.src_len, width);
  key.dst = withinPrefix(rng, rule.dst, rule.dst_len, width);
  key.sport = uint16_t(rng.range(rule.sport_low, rule.sport_high));
  key.dport = uint16_t(rng.range(rule.dport_low, rule.dport_high));
  if (!rule.proto_any) key.proto = rule.proto;
  key.dscp = masked(rng, rule.dscp, rule.dscp_mask, 6);
  key.tcp_flags = masked(rng, rule.tcp_flags, rule.tcp_flags_mask, 8);
  if (!rule.vlan_any) key.vlan = rule.vlan;
  key.in_port = masked(rng, rule.in_port, rule.in_port_mask, 6);
  key.frag = masked(rng, rule.frag, rule.frag_mask, 2);
  key.frame_len = uint16_t(rng.range(rule.frame_len_low, rule.frame_len_high));
  return key;
}

fa::Key keyForRule(Rng& rng, const fa::Rule& rule, const fa::UdfConfig& udf) {
  fa::Key key = keyForRule(rng, rule);
  fa::place_udf(key, rule, udf);
  return key;
}

fa::Key perturb(Rng& rng, fa::Key key) {
  if (key.profile == fa::kMac) {
    unsigned position = rng.below(48);
    switch (rng.below(7)) {
      case 0: key.src.set_bit(position, !key.src.bit(position)); break;
      case 1: key.dst.set_bit(position, !key.dst.bit(position)); break;
      case 2: key.ethertype ^= uint16_t(1u << rng.below(16)); break;
      case 3: key.pcp ^= uint8_t(1u << rng.below(3)); break;
      case 4: key.vlan ^= uint16_t(1u << rng.below(12)); break;
      case 5: key.in_port ^= uint8_t(1u << rng.below(6)); break;
      default: key.frame_len = uint16_t(rng.below(0x4000)); break;
    }
    return key;
  }
  unsigned position = rng.below(key.profile == fa::kIpv4 ? 32 : 128);
  switch (rng.below(10)) {
    case 0:
      key.src.set_bit(position, !key.src.bit(position));
      break;
    case 1:
      key.dst.set_bit(position, !key.dst.bit(position));
      break;
    case 2:
      key.sport ^= uint16_t(1u << rng.below(16));
      break;
    case 3:
      key.dport ^= uint16_t(1u << rng.below(16));
      break;
    case 4:
      key.proto ^= uint8_t(1u << rng.below(8));
      break;
    case 5:
      key.dscp ^= uint8_t(1u << rng.below(6));
      break;
    case 6:
      key.tcp_flags ^= uint8_t(1u << rng.below(8));
      break;
    case 7:
      key.vlan ^= uint16_t(1u << rng.below(12));
      break;
    case 8:
      key.in_port ^= uint8_t(1u << rng.below(6));
      break;
    default:
      key.frag ^= uint8_t(1u << rng.below(2));
      break;
  }
  return key;
}

void loadCommands(Env& env, const std::vector<fa::Command>& commands) {
  unsigned sincePoll = 0;
  for (const fa::Command& command : commands) {
    // Keep the commands not yet answered within the queue depth so no push is refused
    while (env.reference.pushed() - env.reference.popped() >= kQueueDepth) {
      env.host.poll();
    }
    env.host.push(command);
    if (++sincePoll == 8) {
      env.host.poll();
      sincePoll = 0;
    }
  }
  env.host.drain();
}

void checkUncorrectableStatus(Env& env, const fa::EccEvent& expected, const char* what) {
  uint32_t status = env.apb.read(reg::kEccStatus);
  uint32_t address = env.apb.read(reg::kUncAddr);
  bool valid = status & reg::kEccUncValid;
  bool more = status & reg::kEccUncMore;
  unsigned source = reg::uncSource(status);
  env.check(valid == expected.valid, "%s: ECC_STATUS.UNC_VALID %u, expected %u", what, valid,
            expected.valid);
  if (!expected.valid) return;
  env.check(more == expected.more, "%s: ECC_STATUS.UNC_MORE %u, expected %u", what, more,
            expected.more);
  env.check(source == expected.source, "%s: ECC_STATUS.UNC_SOURCE %u, expected %u", what, source,
            expected.source);
  env.check((address & 0x1fff) == expected.addr, "%s: UNC_ADDR 0x%04x, expected 0x%04x", what,
            address & 0x1fff, expected.addr);
}

}  // namespace tb

namespace tb {

fa::Placement installRules(Env& env, const std::vector<fa::Rule>& rules,
                           const std::array<fa::PartCfg, fa::kNumPartitions>& parts,
                           const fa::ActionSet& actions) {
  fa::Placement placement = fa::place_rules(rules, parts, actions);
  env.check(placement.unplaced.empty(), "placement left %zu of %zu rules unplaced",
            placement.unplaced.size(), rules.size());
  env.progress("placing %zu rules: %u slots, %u TCAM entries, %u range checkers, %zu commands",
               rules.size(), placement.slots_used, placement.tcam_entries, placement.ranges_used,
               placement.commands.size());
  env.reference.setSnapshots(false);
  loadCommands(env, placement.commands);
  env.reference.setSnapshots(true);
  return placement;
}

fa::Placement installFitting(Env& env, std::vector<fa::Rule>& rules,
                             const std::array<fa::PartCfg, fa::kNumPartitions>& parts,
                             const fa::ActionSet& actions) {
  fa::Placement placement = fa::place_rules(rules, parts, actions);
  std::vector<bool> left(fa::kNumRules, false);
  for (unsigned number : placement.unplaced) left[number & 0x1fff] = true;
  std::vector<fa::Rule> placed;
  for (const fa::Rule& rule : rules) {
    if (!left[rule.number]) placed.push_back(rule);
  }
  env.progress("%u of %zu rules placed in %u slots and %u TCAM entries, %zu left out",
               placement.rules_placed, rules.size(), placement.slots_used, placement.tcam_entries,
               placement.unplaced.size());
  rules = placed;
  env.reference.setSnapshots(false);
  loadCommands(env, placement.commands);
  env.reference.setSnapshots(true);
  return placement;
}

void crossCheck(Env& env, const std::vector<fa::Rule>& rules, const fa::ActionSet& actions,
                const std::vector<fa::Key>& keys) {
  const fa::Model& model = env.reference.current();
  unsigned differences = 0;
  for (const fa::Key& key : keys) {
    fa::Result placed = model.lookup(key).result;
    fa::Result linear = fa::linear_search(rules, key, actions, model.udf_config());
    if (placed != linear && ++differences <= 5) {
      env.fail("placed tables give %s, linear search %s, key %s", resultText(placed).c_str(),
               resultText(linear).c_str(), keyText(key).c_str());
    }
  }
}

fa::PartCfg partition(unsigned profile, const Positions& positions) {
  fa::PartCfg config;
  config.enable = true;
  config.profile = profile;
  config.pos = positions;
  return config;
}

std::vector<fa::Key> keysAround(Rng& rng, const std::vector<fa::Rule>& rules, unsigned hits,
                                unsigned misses) {
  std::vector<fa::Key> keys;
  for (const fa::Rule& rule : rules) {
    for (unsigned i = 0; i < hits; ++i) keys.push_back(keyForRule(rng, rule));
    for (unsigned i = 0; i < misses; ++i) keys.push_back(perturb(rng, keyForRule(rng, rule)));
  }
  for (size_t i = keys.size(); i > 1; --i) std::swap(keys[i - 1], keys[rng.below(uint32_t(i))]);
  return keys;
}

void startKeys(Env& env, std::vector<fa::Key> keys, const KeyTraffic& traffic) {
  auto next = std::make_shared<size_t>(0);
  size_t count = keys.size();
  env.keys.setSource([keys = std::move(keys), next]() { return keys[(*next)++ % keys.size()]; });
  env.keys.setBudget(count);
  env.keys.setTraffic(traffic);
}

}  // namespace tb

namespace tb {

fa::Command randomCommand(Env& env, const std::vector<unsigned>& actionIndices) {
  Rng& rng = env.rng();
  const fa::Model& model = env.reference.current();
  unsigned index = actionIndices.empty() ? rng.below(fa::kNumActions)
                                         : actionIndices[rng.below(uint32_t(actionIndices.size()))];
  switch (rng.below(9)) {
    case 0:
      return fa::cmd_nop();
    case 1:
    case 2: {
      fa::Action next = action(rng.below(2), rng.below(64), rng.below(64));
      next.mirror_en = rng.below(2);
      next.mirror_session = rng.below(8);
      next.cpu_copy = rng.below(2);
      return fa::cmd_write_action(index, next);
    }
    case 3:
      return fa::cmd_read_action(index);
    case 4:
      return fa::cmd_raw_slot_read(rng.below(8192), rng.below(3));
    case 5: {
      // Rewrite a slot word with its own contents: a bank read and write that change nothing
      unsigned address = rng.below(8192);
      unsigned word = rng.below(3);
      const fa::SlotBits& bits = model.slot(address >> 10, (address >> 2) & 0xff, address & 3);
      if (!(fa::slot_status(bits) != fa::kEccUncorrectable)) return fa::cmd_raw_slot_read(address, word);
      return fa::cmd_raw_slot_write(address, word, fa::slot_raw_word(bits, word));
    }
    case 6:
      return fa::cmd_raw_tcam_read(rng.below(128), rng.below(fa::kTcamWords));
    case 7:
      return fa::cmd_raw_range_read(rng.below(16));
    default:
      return fa::cmd_raw_dir_read(rng.below(8192));
  }
}

void commandStream(Env& env, const std::vector<unsigned>& actionIndices, unsigned depth) {
  while (env.keys.budget() > 0) {
    if (env.reference.pushed() - env.reference.popped() < depth) {
      env.host.push(randomCommand(env, actionIndices));
    } else {
      env.host.poll();
    }
  }
}

GeneratedSet generateSet(Env& env, fa::RuleStyle style, unsigned count, uint64_t seed) {
  GeneratedSet generated;
  fa::GenOptions options;
  options.style = style;
  options.count = count;
  options.seed = seed;
  generated.set = fa::generate_rules(options);
  generated.parts = fa::plan_partitions(generated.set.rules);
  env.progress("%s set of %zu rules, seed %llu", fa::style_name(style), generated.set.rules.size(),
               (unsigned long long)seed);
  return generated;
}

std::vector<unsigned> actionsOf(const std::vector<fa::Rule>& rules) {
  std::vector<bool> used(fa::kNumActions, false);
  std::vector<unsigned> indices;
  for (const fa::Rule& rule : rules) {
    if (!used[rule.action]) indices.push_back(rule.action);
    used[rule.action] = true;
  }
  return indices;
}

}  // namespace tb
