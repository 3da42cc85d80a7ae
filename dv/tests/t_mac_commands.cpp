// MAC argument checks and mixed command streams

#include <algorithm>
#include <array>
#include <memory>
#include <string>

#include "mac.h"
#include "place.h"

namespace tb {
namespace {

// Raw reads and registers that a refused command must leave as they were
struct Snapshot {
  std::vector<uint32_t> words;
  std::vector<fa::Result> results;
};

std::vector<fa::Command> snapshotReads(const std::vector<unsigned>& rules,
                                       const std::vector<unsigned>& slotAddresses) {
  std::vector<fa::Command> reads;
  for (unsigned rule : rules) reads.push_back(fa::cmd_raw_dir_read(rule));
  for (unsigned address : slotAddresses) {
    for (unsigned word = 0; word < 3; ++word) reads.push_back(fa::cmd_raw_slot_read(address, word));
  }
  for (unsigned entry = 0; entry < 8; ++entry) {
    for (unsigned word = 0; word < fa::kTcamWords; ++word) reads.push_back(fa::cmd_raw_tcam_read(entry, word));
  }
  for (unsigned checker = 0; checker < fa::kNumRanges; ++checker) {
    reads.push_back(fa::cmd_raw_range_read(checker));
  }
  return reads;
}

Snapshot takeSnapshot(Env& env, const std::vector<fa::Command>& reads,
                      const std::vector<fa::Key>& keys) {
  Snapshot snapshot;
  for (const fa::Command& read : reads) {
    fa::Completion completion = env.host.run(read);
    snapshot.words.push_back(completion.status);
    snapshot.words.insert(snapshot.words.end(), completion.data.begin(), completion.data.end());
  }
  for (unsigned bank = 0; bank < fa::kNumBanks; ++bank) {
    snapshot.words.push_back(env.apb.read(uint16_t(reg::kBankOcc + 4 * bank)));
  }
  snapshot.words.push_back(env.apb.read(reg::kTcamOcc));
  for (unsigned p = 0; p < fa::kNumPartitions; ++p) {
    snapshot.words.push_back(env.apb.read(uint16_t(reg::kPartCfg + 4 * p)));
    for (unsigned k = 0; k < 8; ++k) {
      snapshot.words.push_back(env.apb.read(uint16_t(reg::kPartPos + 0x20 * p + 4 * k)));
    }
  }

  // The results of keys that miss show the default actions
  env.results.keepResults(true);
  KeyTraffic full;
  full.mode = KeyMode::kFull;
  sendKeys(env, keys, full);
  for (const TakenResult& taken : env.results.taken()) snapshot.results.push_back(taken.result);
  env.results.keepResults(false);
  return snapshot;
}

void expectRefused(Env& env, const fa::Command& command, unsigned expected, const char* what,
                   const Snapshot& before, const std::vector<fa::Command>& reads,
                   const std::vector<fa::Key>& keys) {
  fa::Completion completion = env.host.run(command);
  env.progress("%s: %s", what, fa::status_name(completion.status));
  env.check(completion.status == expected, "%s completed with %s, expected %s", what,
            fa::status_name(completion.status), fa::status_name(expected));
  Snapshot after = takeSnapshot(env, reads, keys);
  unsigned changed = 0;
  for (size_t i = 0; i < before.words.size() && i < after.words.size(); ++i) {
    changed += before.words[i] != after.words[i];
  }
  env.check(changed == 0 && before.words.size() == after.words.size(),
            "%s changed %u words of the raw reads and registers", what, changed);
  env.check(before.results == after.results, "%s changed the results of keys that miss", what);
}

}  // namespace

TB_TEST(t_mac_bad_arg, 1407) {
  env.startUp();
  mac::writeActions(env);
  setupPartition(env, 0, fa::kMac, positionsFrom(kPosMacDst));
  setupPartition(env, 1, fa::kIpv4, positionsFrom(kPosLane0));
  setupPartition(env, 2, fa::kIpv6, positionsFrom(64));
  Rng& rng = env.rng();

  // Installed rules of every profile, with a shared checker
  fa::Rule installedMac = mac::macRule(801, 11, 0, 0, 0x00005e00aa02ull, 48);
  installedMac.sport_low = 1;
  installedMac.sport_high = 0xfffe;
  fa::Rule installedIpv4 = place::ipv4Rule(802, 12, 0x0a800001, 32);
  installedIpv4.sport_low = 1;
  installedIpv4.sport_high = 0xfffe;
  fa::Rule installedIpv6 = place::ipv6Rule(803, 13, word128(0x20010db8aa000000ull, 5), 128);
  for (const fa::Rule& rule : {installedMac, installedIpv4, installedIpv6}) {
    fa::InsertTrace trace = place::insert(env, rule);
    env.check(trace.status == fa::kDone, "scenario: rule %u should be inserted", rule.number);
  }

  // The MAC rule that the refused commands carry, and the slots it would take
  fa::Rule base = mac::macRule(800, 10, 0x0000aabbccddull, 40, 0x00005e00aa01ull, 48);
  base.sport_low = 0x0800;
  base.sport_high = 0x0806;
  base.dscp = 5;
  base.dscp_mask = 7;
  unsigned gathered = unsigned(base.dst.lo & 0xffff);
  std::vector<unsigned> slots;
  for (unsigned half = 0; half < 2; ++half) {
    unsigned bucket = half ? fa::hash_h1(gathered) : fa::hash_h0(gathered);
    for (unsigned slot = 0; slot < fa::kSlotsPerBucket; ++slot) {
      slots.push_back(fa::slot_address(half, bucket, slot));
    }
  }
  std::vector<fa::Command> reads = snapshotReads({800, 801, 802, 803, 810, 811}, slots);
  std::vector<fa::Key> missKeys;
  for (unsigned i = 0; i < 16; ++i) {
    missKeys.push_back(mac::randomMacKey(rng));
    missKeys.push_back(randomKey(rng, fa::kIpv4));
    missKeys.push_back(randomKey(rng, fa::kIpv6));
  }
  Snapshot before = takeSnapshot(env, reads, missKeys);

  // Every BAD_ARG case of a MAC insert
  const fa::Command good = fa::cmd_insert(base);
  struct Case {
    const char* what;
    unsigned arg;
    uint32_t clear;
    uint32_t set;
  };
  const Case cases[] = {
      {"source prefix 49", 9, 0xff, 49},
      {"destination prefix 49", 9, 0xff00, 49u << 8},
      {"source prefix 128", 9, 0xff, 128},
      {"destination prefix 255", 9, 0xff00, 255u << 8},
      {"EtherType low above high", 10, 0xffffffffu, 0x0801u | 0x0800u << 16},
      {"EtherType 65535 to 0", 10, 0xffffffffu, 0xffffu},
      {"any protocol 0", 9, 1u << 24, 6u << 16},
      {"any protocol 0 with protocol 0", 9, (1u << 24) | (0xffu << 16), 0},
      {"destination port low 1", 11, 0xffffffffu, 1u | 0xffffu << 16},
      {"destination port high 65534", 11, 0xffffffffu, 0xfffeu << 16},
      {"destination port 80", 11, 0xffffffffu, 80u | 80u << 16},
      {"destination port low above high", 11, 0xffffffffu, 0xffffu},
      {"TCP flag mask 0x02", 12, 0, 0x02u << 24},
      {"TCP flag mask 0x80", 12, 0, 0x80u << 24},
      {"fragment mask 1", 13, 0, 1u << 28},
      {"fragment mask 2", 13, 0, 2u << 28},
      {"profile 3", 0, 0, 3u << 30},
  };
  for (const Case& item : cases) {
    fa::Command command = good;
    command.args[item.arg] = (command.args[item.arg] & ~item.clear) | item.set;
    expectRefused(env, command, fa::kBadArg, item.what, before, reads, missKeys);
  }
  fa::Command ipv4Words = fa::cmd_insert(place::ipv4Rule(800, 10, 0x0a800005, 32));
  ipv4Words.args[0] |= 3u << 30;
  expectRefused(env, ipv4Words, fa::kBadArg, "profile 3 with IPv4 words", before, reads, missKeys);

  // Profile 3 in SETUP_PARTITION and WRITE_DEFAULT
  fa::Command setup = fa::cmd_setup_partition(3, partition(fa::kIpv4, positionsFrom(kPosLane0)));
  setup.args[0] |= (1u << 9) | (1u << 10);
  expectRefused(env, setup, fa::kBadArg, "set up of empty partition 3 with profile 3", before, reads,
                missKeys);
  fa::Command full = fa::cmd_setup_partition(0, partition(fa::kMac, positionsFrom(kPosMacDst)));
  full.args[0] |= (1u << 9) | (1u << 10);
  fa::Completion refused = env.host.run(full);
  env.check(refused.status == fa::kBadArg || refused.status == fa::kPartNotEmpty,
            "set up of occupied partition 0 with profile 3 completed with %s",
            fa::status_name(refused.status));
  fa::Command toIpv4 = fa::cmd_setup_partition(0, partition(fa::kIpv4, positionsFrom(kPosMacDst)));
  expectRefused(env, toIpv4, fa::kPartNotEmpty, "profile change of occupied partition 0", before,
                reads, missKeys);
  for (bool failSafe : {false, true}) {
    fa::Command write = fa::cmd_write_default(fa::kIpv4, failSafe, action(true, 63, 63));
    write.args[0] |= 1u | 4u;
    expectRefused(env, write, fa::kBadArg,
                  failSafe ? "fail-safe action of profile 3" : "default action of profile 3",
                  before, reads, missKeys);
  }

  // The same odd argument bits stay legal for IPv4 and IPv6 rules
  auto oddBits = [](fa::Command command) {
    command.args[9] = (command.args[9] & ~((1u << 24) | (0xffu << 16))) | 6u << 16;
    command.args[11] = 1u | 0xfffeu << 16;
    command.args[12] |= 0x38u | 0x12u << 16 | 0x12u << 24;
    command.args[13] |= 1u << 14 | 1u << 28;
    return command;
  };
  fa::Rule legalIpv4 = place::ipv4Rule(810, 14, 0x0a800010, 32);
  legalIpv4.src = ipv4(0xc0a80000);
  legalIpv4.src_len = 16;
  fa::Completion accepted = env.host.run(oddBits(fa::cmd_insert(legalIpv4)));
  env.check(accepted.status == fa::kDone, "IPv4 insert with the odd bits completed with %s",
            fa::status_name(accepted.status));
  fa::Rule legalIpv6 = place::ipv6Rule(811, 15, word128(0x20010db8bb000000ull, 0), 100);
  fa::Command ipv6Command = oddBits(fa::cmd_insert(legalIpv6));
  env.check(((ipv6Command.args[0] >> 30) & 3) == 2, "testbench: IPv6 insert without ARG0 bit 31 alone");
  accepted = env.host.run(ipv6Command);
  env.check(accepted.status == fa::kDone, "IPv6 insert with the odd bits completed with %s",
            fa::status_name(accepted.status));
  fa::Command ipv4Long = fa::cmd_insert(place::ipv4Rule(812, 16, 0x0a800011, 32));
  ipv4Long.args[9] = (ipv4Long.args[9] & ~0xffu) | 33;
  env.check(env.host.run(ipv4Long).status == fa::kBadArg, "IPv4 source prefix 33 was not refused");
  fa::Command ipv6Long = fa::cmd_insert(legalIpv6);
  ipv6Long.args[0] = (ipv6Long.args[0] & ~0x1fffu) | 813;
  ipv6Long.args[9] = (ipv6Long.args[9] & ~0xffu) | 129;
  env.check(env.host.run(ipv6Long).status == fa::kBadArg, "IPv6 source prefix 129 was not refused");

  // Bits that a MAC rule ignores: PCP bits 5:3 and mask bits 13:11, and the values of the
  // protocol, TCP flags and fragment bits
  fa::Rule ignored = mac::macRule(814, 17, 0x0000aabbccddull, 40, 0x00005e00aa03ull, 48);
  ignored.dscp = 5;
  ignored.dscp_mask = 3;
  fa::Command ignoredCommand = fa::cmd_insert(ignored);
  ignoredCommand.args[12] |= 0x38u | 0x38u << 8 | 0xffu << 16;
  ignoredCommand.args[9] |= 0x11u << 16;
  ignoredCommand.args[13] |= 3u << 14;
  accepted = env.host.run(ignoredCommand);
  env.check(accepted.status == fa::kDone, "MAC insert with ignored bits completed with %s",
            fa::status_name(accepted.status));
  for (unsigned rule : {801u, 802u, 803u, 810u, 811u, 814u}) mac::readRuleWithLinks(env, rule);
  env.host.checkOccupancy("after the argument checks");

  // Keys on every installed rule at full rate
  std::vector<fa::Rule> rules = {installedMac, installedIpv4, installedIpv6, legalIpv4, legalIpv6, ignored};
  std::vector<fa::Key> keys = mac::keysFor(rng, rules, 12, 8);
  keys.insert(keys.end(), missKeys.begin(), missKeys.end());
  mac::shuffle(rng, keys);
  KeyTraffic fullRate;
  fullRate.mode = KeyMode::kFull;
  sendKeys(env, keys, fullRate);
  env.check(env.results.mismatches() == 0, "%llu results differ from the model",
            (unsigned long long)env.results.mismatches());
}

namespace {

unsigned pick(Rng& rng, std::initializer_list<unsigned> values) {
  return *(values.begin() + rng.below(uint32_t(values.size())));
}

// Port and length ranges from a short list, so that rules share checkers
void drawRanges(Rng& rng, fa::Rule& rule, bool mac) {
  switch (rng.below(10)) {
    case 0:
      rule.sport_low = 1;
      rule.sport_high = 0xfffe;
      break;
    case 1:
      rule.sport_low = 0x0701;
      rule.sport_high = 0x9000;
      break;
    case 2:
      rule.sport_low = mac ? 0x0600 : 1024;
      rule.sport_high = 0xffff;
      break;
    case 3:
    case 4:
      rule.sport_low = rule.sport_high = uint16_t(pick(rng, {0x0800, 0x86dd, 0x88cc, 53, 80}));
      break;
    default:
      break;
  }
  if (!mac && rng.below(4) == 0) {
    rule.dport_low = uint16_t(pick(rng, {0, 1024, 443}));
    rule.dport_high = rule.dport_low == 1024 ? 0xffff : rule.dport_low;
  }
  if (rng.below(12) == 0) {
    rule.frame_len_low = uint16_t(pick(rng, {64, 0}));
    rule.frame_len_high = rule.frame_len_low ? 1518 : 127;
  }
  if (rng.below(3) == 0) {
    rule.vlan_any = false;
    rule.vlan = uint16_t(rng.below(8));
  }
  if (rng.below(4) == 0) {
    rule.in_port = uint8_t(rng.below(64));
    rule.in_port_mask = uint8_t(pick(rng, {0x3f, 0x30, 0x01}));
  }
}

std::vector<fa::Rule> mixedPool(Rng& rng, unsigned ipv4Count, unsigned ipv6Count,
                                unsigned macCount) {
  std::vector<unsigned> numbers(fa::kNumRules - 1);
  for (unsigned i = 0; i < numbers.size(); ++i) numbers[i] = i + 1;
  mac::shuffle(rng, numbers);
  std::vector<fa::Rule> pool;
  unsigned next = 0;
  for (unsigned i = 0; i < ipv4Count; ++i) {
    fa::Rule rule = place::ipv4Rule(numbers[next++], 1 + rng.below(63), 0x0a000000u | uint32_t(rng.below(1u << 24)),
                                    pick(rng, {32, 32, 32, 31, 24, 16}));
    if (rng.below(3) == 0) {
      rule.src = ipv4(uint32_t(rng.next()));
      rule.src_len = pick(rng, {8, 24, 32});
    }
    if (rng.below(3) == 0) {
      rule.proto_any = false;
      rule.proto = uint8_t(pick(rng, {6, 17}));
    }
    drawRanges(rng, rule, false);
    pool.push_back(rule);
  }
  for (unsigned i = 0; i < ipv6Count; ++i) {
    fa::Word128 src = word128(0x20010db800000000ull | rng.below(1u << 16), rng.next());
    fa::Rule rule = place::ipv6Rule(numbers[next++], 1 + rng.below(63), src, pick(rng, {128, 96, 80, 64}));
    if (rng.below(2) == 0) {
      rule.dst = word128(rng.next(), rng.next());
      rule.dst_len = pick(rng, {48, 128});
    }
    drawRanges(rng, rule, false);
    pool.push_back(rule);
  }
  for (unsigned i = 0; i < macCount; ++i) {
    uint64_t dst = rng.next() & mac::kMacMask;
    uint64_t src = rng.next() & mac::kMacMask;
    unsigned dstLen = pick(rng, {48, 48, 48, 24, 47, 0});
    unsigned srcLen = dstLen == 0 ? pick(rng, {48, 24}) : pick(rng, {0, 0, 48, 24});
    fa::Rule rule = mac::macRule(numbers[next++], 1 + rng.below(63), src, srcLen, dst, dstLen);
    drawRanges(rng, rule, true);
    if (rng.below(3) == 0) {
      rule.dscp = uint8_t(rng.below(8));
      rule.dscp_mask = uint8_t(pick(rng, {7, 4, 6, 1}));
    }
    pool.push_back(rule);
  }
  return pool;
}

struct ProfileTally {
  unsigned inserts = 0;
  unsigned inserted = 0;
  unsigned deletes = 0;
  unsigned modifies = 0;
};

// Installed and waiting rules of each profile
struct MixedTable {
  std::array<std::vector<fa::Rule>, 3> installed;
  std::array<std::vector<fa::Rule>, 3> waiting;
  std::array<ProfileTally, 3> tally;
};

// Inserts, deletes and modify actions of a profile drawn in turn while the keys run
void mixedStream(Env& env, MixedTable& table, unsigned depth) {
  Rng& rng = env.rng();
  while (env.keys.budget() > 0) {
    if (env.reference.pushed() - env.reference.popped() >= depth) {
      env.host.poll();
      continue;
    }
    unsigned profile = rng.below(3);
    std::vector<fa::Rule>& installed = table.installed[profile];
    std::vector<fa::Rule>& waiting = table.waiting[profile];
    ProfileTally& tally = table.tally[profile];
    unsigned draw = rng.below(100);
    if (draw < 40 && !waiting.empty()) {
      size_t index = rng.below(uint32_t(waiting.size()));
      fa::Rule rule = waiting[index];
      env.host.push(fa::cmd_insert(rule));
      ++tally.inserts;
      if (env.reference.current().last_insert().status == fa::kDone) {
        ++tally.inserted;
        waiting[index] = waiting.back();
        waiting.pop_back();
        installed.push_back(rule);
      }
    } else if (draw < 70 && !installed.empty()) {
      size_t index = rng.below(uint32_t(installed.size()));
      fa::Rule rule = installed[index];
      env.host.push(fa::cmd_delete(rule.number));
      ++tally.deletes;
      installed[index] = installed.back();
      installed.pop_back();
      waiting.push_back(rule);
    } else if (!installed.empty()) {
      const fa::Rule& rule = installed[rng.below(uint32_t(installed.size()))];
      env.host.push(fa::cmd_modify_action(rule.number, 1 + rng.below(63)));
      ++tally.modifies;
    } else {
      env.host.poll();
    }
  }
}

}  // namespace

TB_TEST(t_mac_mixed, 1408) {
  env.startUp();
  mac::writeActions(env);
  setupPartition(env, 0, fa::kIpv4, positionsFrom(kPosLane0));
  setupPartition(env, 1, fa::kIpv6, positionsFrom(64));
  setupPartition(env, 2, fa::kMac, positionsFrom(kPosMacDst));
  setupPartition(env, 3, fa::kMac, positionsFrom(kPosEthertype));
  Rng& rng = env.rng();

  // Install half of a pool of all three profiles with no key in flight
  std::vector<fa::Rule> pool = mixedPool(rng, 160, 60, 180);
  mac::shuffle(rng, pool);
  MixedTable table;
  env.reference.setSnapshots(false);
  for (size_t i = 0; i < pool.size(); ++i) {
    const fa::Rule& rule = pool[i];
    if (i % 2) {
      table.waiting[rule.profile].push_back(rule);
      continue;
    }
    while (env.reference.pushed() - env.reference.popped() >= kQueueDepth / 2) env.host.poll();
    env.host.push(fa::cmd_insert(rule));
    bool done = env.reference.current().last_insert().status == fa::kDone;
    (done ? table.installed : table.waiting)[rule.profile].push_back(rule);
  }
  env.host.drain();
  env.reference.setSnapshots(true);
  env.host.checkOccupancy("half of the pool inserted");
  for (unsigned profile = 0; profile < 3; ++profile) {
    env.progress("%s: %zu rules installed, %zu waiting", mac::profileName(profile),
                 table.installed[profile].size(), table.waiting[profile].size());
  }
  env.progress("%u TCAM entries in use", env.reference.current().tcam_occupancy());

  // Keys around every rule of the pool and random keys of every profile
  auto keys = std::make_shared<std::vector<fa::Key>>(mac::keysFor(rng, pool, 10, 8));
  for (unsigned i = 0; i < 1500; ++i) {
    keys->push_back(i % 3 == 2 ? mac::randomMacKey(rng) : randomKey(rng, i % 3));
  }
  auto picker = std::make_shared<Rng>(env.seed() * 31 + 7);
  env.keys.setSource([keys, picker]() { return (*keys)[picker->below(uint32_t(keys->size()))]; });
  env.results.keepResults(true);

  // Full rate, where commands get the guard slots, then bursts with gaps and random ready
  struct Phase {
    const char* what;
    KeyTraffic traffic;
    ReadyPattern ready;
    uint64_t keys;
  };
  Phase phases[2];
  phases[0].what = "full rate";
  phases[0].traffic.mode = KeyMode::kFull;
  phases[0].keys = 30000;
  phases[1].what = "gaps";
  phases[1].traffic.mode = KeyMode::kGaps;
  phases[1].traffic.burstMax = 40;
  phases[1].traffic.gapMax = 8;
  phases[1].ready.mode = ReadyMode::kRandom;
  phases[1].ready.probability = 0.8;
  phases[1].keys = 20000;
  for (const Phase& phase : phases) {
    uint64_t pushedBefore = env.reference.pushed();
    env.keys.setTraffic(phase.traffic);
    env.results.setReady(phase.ready);
    env.keys.setBudget(phase.keys);
    mixedStream(env, table, 4);
    waitResults(env, 40 * phase.keys);
    env.host.drain();
    env.results.setReady(ReadyPattern());
    env.progress("%s: %llu keys, %llu commands", phase.what, (unsigned long long)phase.keys,
                 (unsigned long long)(env.reference.pushed() - pushedBefore));
  }

  // Count the hits by profile
  unsigned hits[3] = {};
  unsigned results[3] = {};
  for (const TakenResult& taken : env.results.taken()) {
    if (taken.key.profile > 2) continue;
    ++results[taken.key.profile];
    hits[taken.key.profile] += taken.result.hit;
  }
  env.results.keepResults(false);
  for (unsigned profile = 0; profile < 3; ++profile) {
    const ProfileTally& item = table.tally[profile];
    env.progress("%s: %u inserts (%u done), %u deletes, %u modify actions, %u of %u results hit",
                 mac::profileName(profile), item.inserts, item.inserted, item.deletes,
                 item.modifies, hits[profile], results[profile]);
    env.check(item.inserted > 0 && item.deletes > 0 && item.modifies > 0 && hits[profile] > 0,
              "scenario: the %s stream lacked inserts, deletes, modify actions or hits",
              mac::profileName(profile));
  }
  env.check(env.results.mismatches() == 0, "%llu results outside the before-or-after window",
            (unsigned long long)env.results.mismatches());

  // Read back a sample of the installed rules
  env.host.checkOccupancy("after the stream");
  for (const auto& installed : table.installed) {
    for (size_t i = 0; i < installed.size(); i += 9) mac::readRuleWithLinks(env, installed[i].number);
  }
}

}  // namespace tb
