// Reserved profile and kind rule tests

#include "Vfa_acl_top.h"
#include "mac.h"

namespace tb {
namespace {

constexpr unsigned kGathered = 0x4d2c;
constexpr unsigned kProfiles = 4;

// Rule numbers of the slots of one bucket: the kind that the partition's profile matches has the
// highest, so a slot of another kind that matched would win
struct BucketRules {
  unsigned pair;
  unsigned ipv4;
  unsigned mac;
};

BucketRules bucketRules(unsigned profile, unsigned base) {
  BucketRules rules{base, base + 1, base + 2};
  if (profile == fa::kIpv4) rules.ipv4 = 40 + base / 10;
  if (profile == fa::kIpv6) rules.pair = 40 + base / 10;
  if (profile == fa::kMac) rules.mac = 40 + base / 10;
  return rules;
}

// Raw-write slots of every kind in the probed bucket of both banks of a partition. The even bank
// holds an IPv6 pair in slots 0 and 1, kind 0 in slot 2 and kind 3 in slot 3, the odd bank kind 3
// in slot 0, kind 0 in slot 1 and a pair in slots 2 and 3.
unsigned fillBuckets(Env& env, unsigned partition) {
  unsigned profile = partition;
  fa::Key key = mac::keyGathering(env.rng(), profile, kGathered);
  const fa::Model& model = env.reference.current();
  unsigned even = probedBucket(model, partition, 0, key);
  unsigned odd = probedBucket(model, partition, 1, key);
  BucketRules first = bucketRules(profile, 10 + 4 * partition);
  BucketRules second = bucketRules(profile, 30 + 4 * partition);
  second.ipv4 += profile == fa::kIpv4 ? 10 : 0;
  second.pair += profile == fa::kIpv6 ? 10 : 0;
  second.mac += profile == fa::kMac ? 10 : 0;

  unsigned bank = 2 * partition;
  pushSlot(env, fa::slot_address(bank, even, 0), mac::wildcardSlot(fa::kKindIpv6First, first.pair, first.pair));
  pushSlot(env, fa::slot_address(bank, even, 1), mac::wildcardSlot(fa::kKindIpv6Second, first.pair, first.pair));
  pushSlot(env, fa::slot_address(bank, even, 2), mac::wildcardSlot(fa::kKindIpv4, first.ipv4, first.ipv4));
  pushSlot(env, fa::slot_address(bank, even, 3), mac::wildcardSlot(fa::kKindMac, first.mac, first.mac));
  env.host.drain();
  pushSlot(env, fa::slot_address(bank + 1, odd, 0), mac::wildcardSlot(fa::kKindMac, second.mac, second.mac));
  pushSlot(env, fa::slot_address(bank + 1, odd, 1), mac::wildcardSlot(fa::kKindIpv4, second.ipv4, second.ipv4));
  pushSlot(env, fa::slot_address(bank + 1, odd, 2), mac::wildcardSlot(fa::kKindIpv6First, second.pair, second.pair));
  pushSlot(env, fa::slot_address(bank + 1, odd, 3), mac::wildcardSlot(fa::kKindIpv6Second, second.pair, second.pair));
  env.host.drain();
  env.progress("partition %u (%s): buckets %u and %u hold slots of every kind", partition, mac::profileName(profile),
               even, odd);
  return profile == fa::kIpv4 ? first.ipv4 : profile == fa::kIpv6 ? first.pair : first.mac;
}

// TCAM entries of every kind, even and odd, in the first six entries. The kinds that the target
// profile matches get rules 8 and 9 and the others rules 1 to 4.
unsigned fillTcam(Env& env, unsigned target) {
  const unsigned kinds[6] = {fa::kKindIpv4, fa::kKindMac, fa::kKindIpv6First, fa::kKindIpv6Second,
                             fa::kKindMac, fa::kKindIpv4};
  unsigned numbers[6] = {1, 2, 3, 3, 4, 4};
  if (target == fa::kIpv4) {
    numbers[0] = 8;
    numbers[5] = 9;
  } else if (target == fa::kIpv6) {
    numbers[2] = numbers[3] = 8;
  } else {
    numbers[1] = 8;
    numbers[4] = 9;
  }
  for (unsigned entry = 0; entry < 6; ++entry) {
    writeTcam(env, entry, mac::wildcardEntry(kinds[entry], numbers[entry], numbers[entry]));
  }
  env.progress("TCAM entries 0 to 5 hold every kind, the %s kinds on the higher rules", mac::profileName(target));
  return 8;
}

// Keys of every profile that probe the filled buckets, and random ones
std::vector<fa::Key> everyProfile(Env& env, unsigned count) {
  std::vector<fa::Key> keys;
  for (unsigned i = 0; i < count; ++i) {
    unsigned profile = i % kProfiles;
    keys.push_back(i % 8 < 4 ? mac::keyGathering(env.rng(), profile, kGathered)
                             : mac::keyGathering(env.rng(), profile, env.rng().below(1u << 16)));
  }
  return keys;
}

// A reserved result carries the IPv4 fail-safe action with the error flag and no color
bool reservedResult(const fa::Result& seen) {
  fa::Result expected = fa::result_from_action(mac::failSafeAction(fa::kIpv4));
  expected.error = true;
  expected.hit = false;
  expected.rule = 0;
  expected.color = fa::kColorNone;
  return seen == expected;
}

// Results of keys that probed the filled buckets: each profile's own kind, and nothing for profile 3
void expectWinners(Env& env, const std::vector<TakenResult>& taken, const std::array<unsigned, 3>& winners,
                   bool gatheredOnly, const char* what) {
  unsigned wrong = 0;
  for (const TakenResult& item : taken) {
    unsigned profile = item.key.profile;
    bool probing = (profile == fa::kIpv6 ? item.key.src.lo : item.key.dst.lo) % 65536 == kGathered;
    if (profile == fa::kReserved) {
      if (!reservedResult(item.result) && ++wrong <= 5) {
        env.fail("%s: reserved key %s gave %s", what, keyText(item.key).c_str(), resultText(item.result).c_str());
      }
    } else if (probing || !gatheredOnly) {
      if ((!item.result.hit || item.result.rule != winners[profile]) && ++wrong <= 5) {
        env.fail("%s: %s key %s gave %s, expected a hit on rule %u", what, mac::profileName(profile),
                 keyText(item.key).c_str(), resultText(item.result).c_str(), winners[profile]);
      }
    }
  }
  env.progress("%s: %zu results, %u unexpected", what, taken.size(), wrong);
}

struct Quiet {
  EccRegisters ecc;
  uint32_t reserved = 0;
};

// Send reserved keys that copy MAC hits, and check that they read no action word
void reservedOverFlips(Env& env, const std::vector<fa::Key>& macHits, const std::vector<unsigned>& indices,
                       const char* what) {
  env.host.clearEcc(true, true);
  mac::clearReservedIrq(env);
  env.apb.write(reg::kIrqEnable, mac::kIrqReservedKey);
  env.tick(2);
  env.check(!env.dut().irq_o, "%s: irq_o set before the reserved keys", what);
  env.check(!(env.apb.read(reg::kIrqStatus) & mac::kIrqReservedKey), "%s: RESERVED_KEY set before the keys", what);
  Quiet before{env.host.readEcc(), mac::reservedCount(env)};
  std::vector<uint64_t> stored;
  for (unsigned index : indices) stored.push_back(env.reference.current().action_word_at(index));

  std::vector<fa::Key> keys;
  for (const fa::Key& hit : macHits) {
    fa::Key key = hit;
    key.profile = fa::kReserved;
    keys.push_back(key);
  }
  std::vector<TakenResult> taken = mac::sendKept(env, keys, mac::fullRate());
  ecc::settleFixes(env);
  unsigned wrong = 0;
  for (const TakenResult& item : taken) wrong += !reservedResult(item.result);
  env.check(wrong == 0, "%s: %u of %zu reserved results differ from the IPv4 fail-safe action", what, wrong,
            taken.size());

  // No event, no repair and one count per key
  Quiet after{env.host.readEcc(), mac::reservedCount(env)};
  env.check(after.ecc.status == before.ecc.status && after.ecc.corCount == before.ecc.corCount &&
                after.ecc.uncCount == before.ecc.uncCount && after.ecc.fixDrops == before.ecc.fixDrops &&
                after.ecc.hardCount == before.ecc.hardCount,
            "%s: ECC_STATUS 0x%08x, COR_COUNT %u, UNC_COUNT %u, FIX_DROPS %u, HARD_COUNT %u, before 0x%08x %u %u %u %u",
            what, after.ecc.status, after.ecc.corCount, after.ecc.uncCount, after.ecc.fixDrops, after.ecc.hardCount,
            before.ecc.status, before.ecc.corCount, before.ecc.uncCount, before.ecc.fixDrops, before.ecc.hardCount);
  env.host.checkEcc(env.reference.current(), what);
  env.check(after.reserved - before.reserved == keys.size(), "%s: RSVD_COUNT grew by %u for %zu keys", what,
            after.reserved - before.reserved, keys.size());
  for (size_t i = 0; i < indices.size(); ++i) {
    fa::Completion read = env.host.run(fa::cmd_read_action(indices[i]));
    uint64_t seen = (read.data[0] & 0x7fffffff) | uint64_t(read.data[1] & 0x7f) << fa::kActionW;
    unsigned status = fa::action_word_status(stored[i]);
    env.check(seen == stored[i] && read.corrected == (status == fa::kEccCorrected) &&
                  read.uncorrectable == (status == fa::kEccUncorrectable),
              "%s: action word %u reads 0x%010llx with flags %u %u, planted 0x%010llx (%s)", what, indices[i],
              (unsigned long long)seen, read.corrected, read.uncorrectable, (unsigned long long)stored[i],
              fa::ecc_status_name(status));
  }

  // Raise RESERVED_KEY and irq_o, and clear both by W1C
  env.host.checkReserved(what);
  uint32_t irq = env.apb.read(reg::kIrqStatus);
  env.check(irq & mac::kIrqReservedKey, "%s: IRQ_STATUS 0x%08x without RESERVED_KEY", what, irq);
  env.check(env.dut().irq_o, "%s: irq_o low with RESERVED_KEY enabled", what);
  mac::clearReservedIrq(env);
  env.tick(2);
  irq = env.apb.read(reg::kIrqStatus);
  env.check(!(irq & mac::kIrqReservedKey), "%s: IRQ_STATUS 0x%08x after the W1C of RESERVED_KEY", what, irq);
  env.check(!env.dut().irq_o, "%s: irq_o high after the W1C", what);
  env.apb.write(reg::kIrqEnable, 0);
  env.progress("%s: %zu reserved keys counted, no ECC event and no repair", what, keys.size());
}

}  // namespace

TB_TEST(t_mac_reserved_kinds, 1202) {
  mac::setUp(env);
  std::array<unsigned, 3> winners{};
  for (unsigned partition = 0; partition < 3; ++partition) winners[partition] = fillBuckets(env, partition);

  // Probe the buckets with keys of every profile
  std::vector<fa::Key> keys = everyProfile(env, 800);
  expectWinners(env, mac::sendKept(env, keys, mac::fullRate()), winners, true, "slots of every kind");

  // Rank the TCAM below the buckets with each profile's kinds in turn on the higher rules
  for (unsigned target = 0; target < 3; ++target) {
    unsigned rule = fillTcam(env, target);
    std::array<unsigned, 3> tcamWinners = winners;
    tcamWinners[target] = rule;
    std::vector<TakenResult> taken = mac::sendKept(env, everyProfile(env, 800), mac::fullRate());
    std::vector<TakenResult> targeted;
    for (const TakenResult& item : taken) {
      if (item.key.profile == target || item.key.profile == fa::kReserved) targeted.push_back(item);
    }
    expectWinners(env, targeted, tcamWinners, false, mac::profileName(target));
  }
  place::readBucket(env, 2 * mac::kPartMac, probedBucket(env.reference.current(), mac::kPartMac, 0,
                                                         mac::keyGathering(env.rng(), fa::kMac, kGathered)));
  std::vector<fa::Command> reads;
  for (unsigned entry = 0; entry < 6; ++entry) {
    for (unsigned word = 0; word < fa::kTcamWords; ++word) reads.push_back(fa::cmd_raw_tcam_read(entry, word));
  }
  loadCommands(env, reads);

  // Flip one, then two bits of the action words of the MAC slot and the MAC entries
  std::vector<fa::Key> macHits;
  for (unsigned i = 0; i < 200; ++i) macHits.push_back(mac::keyGathering(env.rng(), fa::kMac, kGathered));
  const std::vector<unsigned> indices = {8, 9, winners[fa::kMac]};
  for (unsigned index : indices) ecc::flipActionBits(env, index, {env.rng().below(fa::kActionWordW)});
  reservedOverFlips(env, macHits, indices, "one flipped bit");
  for (unsigned index : indices) {
    unsigned low = env.rng().below(fa::kActionW);
    unsigned high = fa::kActionW + env.rng().below(fa::kActionWordW - fa::kActionW);
    writeAction(env, index, action(true, index));
    ecc::flipActionBits(env, index, {low, high});
  }
  reservedOverFlips(env, macHits, indices, "two flipped bits");

  // A MAC key on the same words finds the planted error, so the plant is live
  fa::Outcome outcome = ecc::sendChecked(env, macHits.front(), "MAC key on the flipped word");
  env.check(outcome.result.error && outcome.unc.valid && outcome.unc.source == fa::kSrcAction,
            "the model gives no action error for the MAC key (%s)", ecc::eventText(outcome.unc).c_str());
  env.finish();
}

TB_TEST(t_mac_reserved_counts, 1207) {
  mac::setUp(env);
  Rng& rng = env.rng();

  // Meter the IPv4 fail-safe action on a slow color-blind policer that any metering would drain
  const unsigned policer = 30;
  runDone(env, fa::cmd_write_policer(policer, false, 1u << 24, 1u << 24, 100000, 100000));
  env.reference.applyPolicerCommands(env.reference.pushed(), env.cycle());
  fa::Action failSafe = mac::failSafeAction(fa::kIpv4);
  failSafe.policer_en = true;
  failSafe.policer_idx = policer;
  runDone(env, mac::writeDefaultRaw(fa::kIpv4, true, failSafe));

  std::vector<fa::Rule> rules = {mac::macAt(200, 5, 0x5151), ecc::ipv4At(201, 6, 0x5252),
                                 ecc::ipv6At(202, 7, 0x5353)};
  for (const fa::Rule& rule : rules) {
    fa::InsertTrace trace = place::insert(env, rule);
    env.check(trace.status == fa::kDone, "insert of rule %u completed with %s", rule.number,
              fa::status_name(trace.status));
  }
  for (const fa::Rule& rule : rules) runDone(env, fa::cmd_read_counter(rule.number, true));
  fa::Completion policerBefore = env.host.run(fa::cmd_read_policer(policer));
  uint32_t reservedBefore = mac::reservedCount(env);

  // Mix hits of every rule with reserved copies of them and random reserved keys
  std::vector<fa::Key> keys;
  for (unsigned i = 0; i < 1200; ++i) {
    const fa::Rule& rule = rules[rng.below(3)];
    fa::Key key = mac::hitsOf(env, rule, 1).front();
    unsigned choice = rng.below(4);
    if (choice == 0) key.profile = fa::kReserved;
    if (choice == 1) key = mac::reservedKey(rng);
    key.frame_len = uint16_t(rng.range(64, 9216));
    keys.push_back(key);
  }
  std::array<uint64_t, 3> packets{};
  std::array<uint64_t, 3> bytes{};
  unsigned reserved = 0;
  fa::ActionSet actions = mac::actionSet();
  actions.fail_safe[fa::kIpv4] = failSafe;
  for (const fa::Key& key : keys) {
    if (key.profile == fa::kReserved) {
      ++reserved;
      continue;
    }
    fa::Result expected = fa::linear_search(rules, key, actions);
    for (unsigned r = 0; r < 3; ++r) {
      if (expected.hit && expected.rule == rules[r].number) {
        ++packets[r];
        bytes[r] += key.frame_len;
      }
    }
  }
  env.results.keepResults(true);
  ReadyPattern ready;
  ready.mode = ReadyMode::kRandom;
  sendKeys(env, keys, mac::fullRate(), ready);
  std::vector<TakenResult> taken = env.results.taken();
  env.results.keepResults(false);

  // Reserved results are never metered, hit nothing and are counted apart
  unsigned wrong = 0;
  for (const TakenResult& item : taken) {
    if (item.key.profile != fa::kReserved) continue;
    fa::Result expected = fa::result_from_action(failSafe);
    expected.error = true;
    expected.color = fa::kColorNone;
    if (item.result != expected && ++wrong <= 5) {
      env.fail("reserved key %s gave %s", keyText(item.key).c_str(), resultText(item.result).c_str());
    }
  }
  uint32_t counted = mac::reservedCount(env) - reservedBefore;
  env.check(counted == reserved, "RSVD_COUNT grew by %u for %u reserved keys", counted, reserved);
  for (unsigned r = 0; r < 3; ++r) {
    fa::Completion read = env.host.run(fa::cmd_read_counter(rules[r].number, false));
    uint64_t seenPackets = read.data[0] | uint64_t(read.data[1]) << 32;
    uint64_t seenBytes = read.data[2] | uint64_t(read.data[3]) << 32;
    env.check(seenPackets == packets[r] && seenBytes == bytes[r],
              "rule %u counted %llu packets and %llu bytes, the hits give %llu and %llu", rules[r].number,
              (unsigned long long)seenPackets, (unsigned long long)seenBytes, (unsigned long long)packets[r],
              (unsigned long long)bytes[r]);
  }
  fa::Completion policerAfter = env.host.run(fa::cmd_read_policer(policer));
  uint64_t tcBefore = policerBefore.data[0] | uint64_t(policerBefore.data[1] & 0xffff) << 32;
  uint64_t tcAfter = policerAfter.data[0] | uint64_t(policerAfter.data[1] & 0xffff) << 32;
  uint64_t tpBefore = policerBefore.data[2] | uint64_t(policerBefore.data[3] & 0xffff) << 32;
  uint64_t tpAfter = policerAfter.data[2] | uint64_t(policerAfter.data[3] & 0xffff) << 32;
  env.check(tcAfter >= tcBefore && tpAfter >= tpBefore,
            "policer %u drained by reserved keys: Tc 0x%llx to 0x%llx, Tp 0x%llx to 0x%llx", policer,
            (unsigned long long)tcBefore, (unsigned long long)tcAfter, (unsigned long long)tpBefore,
            (unsigned long long)tpAfter);
  env.progress("%zu keys, %u reserved: counters %llu, %llu and %llu packets, RSVD_COUNT +%u", keys.size(),
               reserved, (unsigned long long)packets[0], (unsigned long long)packets[1],
               (unsigned long long)packets[2], counted);

  // Reserved keys alone leave every counter alone, across a read-and-clear
  keys.clear();
  for (unsigned i = 0; i < 300; ++i) {
    fa::Key key = mac::hitsOf(env, rules[i % 3], 1).front();
    key.profile = fa::kReserved;
    keys.push_back(key);
  }
  std::vector<uint64_t> clears;
  for (const fa::Rule& rule : rules) clears.push_back(env.host.pushUnordered(fa::cmd_read_counter(rule.number, true)));
  startKeys(env, keys, mac::fullRate());
  env.host.drain();
  waitResults(env);
  for (unsigned r = 0; r < 3; ++r) {
    fa::Completion read;
    bool done = env.host.unorderedDone(clears[r], &read);
    uint64_t seenPackets = read.data[0] | uint64_t(read.data[1]) << 32;
    uint64_t seenBytes = read.data[2] | uint64_t(read.data[3]) << 32;
    env.check(done && seenPackets == packets[r] && seenBytes == bytes[r],
              "read-and-clear of rule %u under reserved keys: %s, %llu packets and %llu bytes, expected %llu and %llu",
              rules[r].number, done ? "done" : "missing", (unsigned long long)seenPackets,
              (unsigned long long)seenBytes, (unsigned long long)packets[r], (unsigned long long)bytes[r]);
  }
  for (const fa::Rule& rule : rules) {
    fa::Completion read = env.host.run(fa::cmd_read_counter(rule.number, false));
    env.check(read.data[0] == 0 && read.data[1] == 0 && read.data[2] == 0 && read.data[3] == 0,
              "rule %u counted reserved keys: %08x %08x %08x %08x", rule.number, read.data[0], read.data[1],
              read.data[2], read.data[3]);
  }
  counted = mac::reservedCount(env) - reservedBefore;
  env.check(counted == reserved + keys.size(), "RSVD_COUNT grew by %u for %zu reserved keys", counted,
            reserved + keys.size());
  env.check(!(env.apb.read(reg::kIrqStatus) & reg::kIrqCounterSat), "COUNTER_SAT set");
  env.host.checkReserved("after the reserved keys");
  env.finish();
}

}  // namespace tb

namespace tb {

// A W1C clear of RESERVED_KEY in a cycle in which a reserved key's result also sets it leaves
// the bit set
TB_TEST(t_mac_reserved_clear, 1208) {
  mac::setUp(env);
  Rng& rng = env.rng();
  uint32_t reservedBefore = mac::reservedCount(env);

  // Keep a reserved key's result in every cycle and clear the bit while they come
  env.keys.setSource([&rng]() { return mac::reservedKey(rng); });
  env.keys.setTraffic(mac::fullRate());
  env.keys.setBudget(800);
  env.tick(2 * kLatency);
  for (unsigned i = 0; i < 24; ++i) {
    env.apb.write(reg::kIrqStatus, mac::kIrqReservedKey);
    uint32_t irq = env.apb.read(reg::kIrqStatus);
    env.check(irq & mac::kIrqReservedKey, "clear %u: IRQ_STATUS 0x%08x without RESERVED_KEY while reserved keys flow",
              i, irq);
  }
  waitResults(env);
  uint32_t counted = mac::reservedCount(env) - reservedBefore;
  env.check(counted == 800, "RSVD_COUNT grew by %u for 800 reserved keys", counted);

  // Clear the bit once the keys have stopped
  mac::clearReservedIrq(env);
  env.tick(2);
  uint32_t irq = env.apb.read(reg::kIrqStatus);
  env.check(!(irq & mac::kIrqReservedKey), "IRQ_STATUS 0x%08x after the last clear", irq);
  env.host.checkReserved("after the clears");
  env.progress("24 clears met reserved key results, RSVD_COUNT grew by %u", counted);
  env.finish();
}

// Cycles seen at every rising edge: key handshakes, the rise of irq_o and of result_valid_o
struct EntryWatch {
  std::vector<uint64_t> accepts;
  uint64_t irqRise = 0;
  uint64_t validRise = 0;
  bool irq = false;
  bool valid = false;
};

// RSVD_COUNT read back to back, with the access cycle of each read
struct CountRead {
  uint64_t cycle;
  uint32_t count;
};

TB_TEST(t_mac_reserved_entry, 1209) {
  mac::setUp(env);
  Rng& rng = env.rng();
  env.apb.write(reg::kIrqEnable, mac::kIrqReservedKey);
  mac::clearReservedIrq(env);
  uint32_t base = env.reference.current().rsvd_count();
  env.check(mac::reservedCount(env) == base, "RSVD_COUNT differs from the model before the keys");

  // Watch every cycle, also while an APB transfer runs
  EntryWatch watch;
  uint64_t accepted = env.keys.accepted();
  env.setCycleWatch([&](uint64_t cycle) {
    while (env.keys.accepted() > accepted) {
      ++accepted;
      watch.accepts.push_back(cycle - 1);
    }
    bool irq = env.dut().irq_o;
    bool valid = env.dut().result_valid_o;
    if (irq && !watch.irq && watch.irqRise == 0) watch.irqRise = cycle;
    if (valid && !watch.valid && watch.validRise == 0) watch.validRise = cycle;
    watch.irq = irq;
    watch.valid = valid;
  });

  // Hold every result in the FIFO, and send one reserved key a round behind 0 to 2 other keys
  env.results.forceReady(0);
  const unsigned rounds = 7;
  unsigned reserved = 0;
  unsigned held = 0;
  int64_t delay = -1;
  for (unsigned round = 0; round < rounds; ++round) {
    std::vector<fa::Key> keys;
    unsigned others = round == 0 ? 0 : rng.below(3);
    for (unsigned i = 0; i < others; ++i)
      keys.push_back(rng.below(2) ? mac::randomMacKey(rng) : randomKey(rng, fa::kIpv4));
    keys.push_back(mac::reservedKey(rng));
    watch.accepts.clear();
    watch.irqRise = 0;
    watch.validRise = 0;
    startKeys(env, keys, mac::fullRate());

    // Read RSVD_COUNT back to back until the key is well past the FIFO entry
    std::vector<CountRead> reads;
    uint64_t start = env.cycle();
    while (env.cycle() < start + 2 * kLatency) {
      ApbResponse response = env.apb.transfer(false, mac::kRsvdCount, 0);
      reads.push_back({response.cycle, response.data});
    }
    env.check(watch.accepts.size() == keys.size(), "round %u: %zu of %zu keys accepted", round,
              watch.accepts.size(), keys.size());
    if (watch.accepts.size() != keys.size()) break;
    uint64_t accept = watch.accepts.back();
    held += unsigned(keys.size());
    ++reserved;

    // The event comes at the same distance from the handshake whatever the FIFO holds
    env.check(watch.irqRise != 0, "round %u: irq_o did not rise with %u results held", round, held);
    if (watch.irqRise == 0) continue;
    int64_t distance = int64_t(watch.irqRise - accept);
    env.progress("round %u: reserved key accepted in cycle %llu behind %u other keys, %u results held, "
                 "irq_o rose %lld cycles later",
                 round, (unsigned long long)accept, others, held, (long long)distance);
    if (delay < 0) delay = distance;
    env.check(distance == delay, "round %u: irq_o rose %lld cycles after the handshake, %lld in round 0", round,
              (long long)distance, (long long)delay);

    // With the FIFO empty the result shows at the latency. IRQ_STATUS is set in the cycle of the
    // entry, at the latest then, and irq_o follows one cycle after the register.
    if (round == 0) {
      env.check(watch.validRise == accept + kLatency, "result_valid_o rose %llu cycles after the handshake",
                (unsigned long long)(watch.validRise - accept));
      env.check(watch.irqRise <= watch.validRise + 2, "irq_o rose %llu cycles after result_valid_o",
                (unsigned long long)(watch.irqRise - watch.validRise));
    }

    // RSVD_COUNT steps once, by one, within a cycle of IRQ_STATUS, whose change irq_o shows a
    // cycle later. The read data may be taken in the setup or the access phase.
    uint32_t before = base + reserved - 1;
    uint64_t first = 0;
    for (const CountRead& read : reads) {
      bool stepped = read.count == before + 1;
      env.check(stepped || read.count == before, "round %u: RSVD_COUNT read %u in cycle %llu, expected %u or %u", round,
                read.count, (unsigned long long)read.cycle, before, before + 1);
      if (stepped && first == 0) first = read.cycle;
      env.check(!first || stepped, "round %u: RSVD_COUNT went back in cycle %llu", round,
                (unsigned long long)read.cycle);
      env.check(read.cycle + 2 > watch.irqRise || !stepped, "round %u: RSVD_COUNT stepped in cycle %llu, "
                "irq_o rose in cycle %llu", round, (unsigned long long)read.cycle,
                (unsigned long long)watch.irqRise);
    }
    env.check(first != 0 && first <= watch.irqRise + 1, "round %u: RSVD_COUNT stepped in cycle %llu, irq_o rose in "
              "cycle %llu", round, (unsigned long long)first, (unsigned long long)watch.irqRise);
    env.check(env.results.outstanding() == held, "round %u: a held result was taken", round);

    // Clear the bit for the next round, with the results still held
    mac::clearReservedIrq(env);
    env.tick(2);
    env.check(!env.dut().irq_o, "round %u: irq_o high after the clear", round);
  }

  // Take the results and compare with the model, which counts a reserved key at its result
  env.setCycleWatch(nullptr);
  env.results.forceReady(-1);
  waitResults(env);
  env.progress("%u reserved keys among %u results held, RSVD_COUNT %u", reserved, held, mac::reservedCount(env));

  // The harness's model counts a reserved key when its result is taken, which here is after the
  // last clear, so drop the event that it set then. Every entry came before that clear.
  env.reference.current().clear_irq_events(fa::kIrqEventReservedKey);
  env.host.checkReserved("after the results are taken");
  env.finish();
}

}  // namespace tb
