// Counter tests

#include <algorithm>
#include <cstdio>
#include <string>

#include "Vfa_acl_top.h"
#include "common.h"
#include "ecc.h"

namespace tb {
namespace {

constexpr uint64_t kMax = ~uint64_t{0};

struct Counts {
  uint64_t packets = 0;
  uint64_t bytes = 0;
  bool satPackets = false;
  bool satBytes = false;
  bool uncorrectable = false;
};

Counts countsOf(const fa::Completion& completion) {
  Counts counts;
  counts.packets = completion.data[0] | uint64_t(completion.data[1]) << 32;
  counts.bytes = completion.data[2] | uint64_t(completion.data[3]) << 32;
  counts.satPackets = completion.sat_packets;
  counts.satBytes = completion.sat_bytes;
  counts.uncorrectable = completion.uncorrectable;
  return counts;
}

std::string countsText(const Counts& counts) {
  char buffer[160];
  std::snprintf(buffer, sizeof buffer, "packets 0x%016llx bytes 0x%016llx sat %u%u uncorrectable %u",
                (unsigned long long)counts.packets, (unsigned long long)counts.bytes,
                counts.satPackets, counts.satBytes, counts.uncorrectable);
  return buffer;
}

void expectCounts(Env& env, const Counts& seen, const Counts& expected, const char* what) {
  bool same = seen.packets == expected.packets && seen.bytes == expected.bytes &&
              seen.satPackets == expected.satPackets && seen.satBytes == expected.satBytes &&
              seen.uncorrectable == expected.uncorrectable;
  env.check(same, "%s: expected %s, seen %s", what, countsText(expected).c_str(),
            countsText(seen).c_str());
}

Counts counts(uint64_t packets, uint64_t bytes, bool satPackets = false, bool satBytes = false,
              bool uncorrectable = false) {
  return {packets, bytes, satPackets, satBytes, uncorrectable};
}

fa::Rule hostRule(unsigned number, unsigned actionIndex, uint32_t dst, unsigned dstLen = 32) {
  fa::Rule rule;
  rule.number = number;
  rule.action = actionIndex;
  rule.dst = ipv4(dst);
  rule.dst_len = dstLen;
  return rule;
}

std::array<fa::PartCfg, fa::kNumPartitions> lowDestination() {
  std::array<fa::PartCfg, fa::kNumPartitions> parts{};
  parts[0] = partition(fa::kIpv4, positionsFrom(kPosLane0));
  return parts;
}

fa::ActionSet counterActions() {
  fa::ActionSet actions;
  for (unsigned i = 0; i < 16; ++i) actions.table[i] = action(i % 3 != 0, i % 5, i);
  actions.default_action[fa::kIpv4] = action(true, 0, 33);
  actions.fail_safe[fa::kIpv4] = action(false, 0, 0);
  actions.fail_safe[fa::kIpv4].cpu_copy = true;
  return actions;
}

fa::Key keyTo(Env& env, uint32_t dst, unsigned frameLen) {
  fa::Key key = randomKey(env.rng(), fa::kIpv4);
  key.dst = ipv4(dst);
  key.frame_len = uint16_t(frameLen & 0x3fff);
  return key;
}

unsigned randomLength(Rng& rng) {
  switch (rng.below(8)) {
    case 0:
      return 0;
    case 1:
      return 16383;
    case 2:
      return 9000;
    default:
      return rng.range(40, 16383);
  }
}

template <typename T>
void shuffle(Rng& rng, std::vector<T>& items) {
  for (size_t i = items.size(); i > 1; --i) std::swap(items[i - 1], items[rng.below(uint32_t(i))]);
}

// Read a pair with no key in flight, so the model's value is exact
Counts readCounter(Env& env, unsigned rule, bool clear) {
  fa::Completion completion = env.host.run(fa::cmd_read_counter(rule, clear));
  env.check(completion.status == fa::kDone, "%s of rule %u completed with %s",
            clear ? "READ_CLEAR_CNT" : "READ_CNT", rule, fa::status_name(completion.status));
  return countsOf(completion);
}

// With upset bits, the pair is stored in raw mode with that many check bits of the packet word
// inverted, so its counts and flags read back unchanged once corrected
void presetCounter(Env& env, unsigned rule, const Counts& value, unsigned upsetBits = 0) {
  if (upsetBits == 0) {
    runDone(env, fa::cmd_raw_cnt_write(rule, value.packets, value.bytes, value.satPackets, value.satBytes));
    return;
  }
  fa::CounterPair pair;
  pair.packets = value.packets;
  pair.bytes = value.bytes;
  pair.sat_packets = value.satPackets;
  pair.sat_bytes = value.satBytes;
  fa::CounterWords words = fa::encode_counter(pair);
  words.packet_check ^= (1u << upsetBits) - 1;
  runDone(env, fa::cmd_raw_cnt_write_raw(rule, words));
}

fa::Completion unorderedResult(Env& env, uint64_t number) {
  fa::Completion completion;
  env.check(env.host.unorderedDone(number, &completion), "no completion for command %llu",
            (unsigned long long)number);
  return completion;
}

// Read and clear a pair after unordered commands left the model's copy stale. The read is
// quiet, so its value is exact, and both copies end at zero.
Counts settleCounter(Env& env, unsigned rule) {
  uint64_t number = env.host.pushUnordered(fa::cmd_read_counter(rule, true));
  env.host.drain();
  return countsOf(unorderedResult(env, number));
}

void sendOne(Env& env, const fa::Key& key) {
  KeyTraffic traffic;
  traffic.mode = KeyMode::kFull;
  sendKeys(env, {key}, traffic);
}

bool counterSat(Env& env) { return env.apb.read(reg::kIrqStatus) & reg::kIrqCounterSat; }

void clearCounterSat(Env& env) {
  env.apb.write(reg::kIrqStatus, reg::kIrqCounterSat);
  env.check(!counterSat(env), "IRQ_STATUS.COUNTER_SAT not cleared by writing 1");
}

}  // namespace

TB_TEST(t_counters, 118) {
  env.startUp();
  Rng& rng = env.rng();

  // Install host rules across the number range, two TCAM rules and two error rules
  const uint32_t base = 0x0a200000;
  std::vector<unsigned> numbers = {1, 2, 3, 255, 256, 511, 1023, 1024, 4095, 4096, 8190, 8191};
  for (unsigned i = 0; numbers.size() < 60; ++i) numbers.push_back(2000 + 37 * i);
  std::vector<fa::Rule> rules;
  for (unsigned i = 0; i < numbers.size(); ++i)
    rules.push_back(hostRule(numbers[i], 1 + i % 8, base + 16 * i));
  const unsigned tcamRule = 7000;
  const unsigned badAction = 600;
  const unsigned badSlot = 601;
  const uint32_t tcamNet = 0x0b000000;
  rules.push_back(hostRule(tcamRule, 4, tcamNet, 8));
  const unsigned ipv6Rule = 7100;
  const uint64_t ipv6Net = 0x20010db800000000ull;
  fa::Rule ipv6;
  ipv6.number = ipv6Rule;
  ipv6.action = 6;
  ipv6.profile = fa::kIpv6;
  ipv6.src = word128(ipv6Net, 0);
  ipv6.src_len = 32;
  rules.push_back(ipv6);
  rules.push_back(hostRule(badAction, 9, 0x0a300001));
  rules.push_back(hostRule(badSlot, 5, 0x0a300002));
  fa::ActionSet actions = counterActions();
  fa::Placement placement = installRules(env, rules, lowDestination(), actions);
  env.check(placement.tcam_rules == 2, "%u rules went to the TCAM, expected rules %u and %u",
            placement.tcam_rules, tcamRule, ipv6Rule);

  // Break the action word of one rule and the slot of another, so their hits are errors
  writeAction(env, 9, actions.table[9], 2);
  unsigned slot = slotsOfRule(env.reference.current(), badSlot).at(0);
  plantSlotUpset(env, slot, 1, 2);

  // Make some rules unhit, the rest get up to 30 hits each
  std::vector<unsigned> plannedHits(numbers.size());
  for (unsigned i = 0; i < numbers.size(); ++i)
    plannedHits[i] = rng.below(5) == 0 ? 0 : rng.range(1, 30);

  uint64_t totalHits = 0;
  uint64_t accountedPackets = 0;
  uint64_t accountedBytes = 0;
  std::vector<unsigned> allRules = numbers;
  allRules.push_back(tcamRule);
  allRules.push_back(ipv6Rule);

  for (unsigned round = 0; round < 2; ++round) {
    std::vector<fa::Key> keys;
    for (unsigned i = 0; i < numbers.size(); ++i) {
      for (unsigned k = 0; k < plannedHits[i]; ++k)
        keys.push_back(keyTo(env, base + 16 * i, randomLength(rng)));
    }
    for (unsigned k = 0; k < 80; ++k)
      keys.push_back(keyTo(env, tcamNet | rng.below(1u << 24), randomLength(rng)));
    for (unsigned k = 0; k < 40; ++k) {
      fa::Key key = randomKey(rng, fa::kIpv6);
      key.src.hi = ipv6Net | (key.src.hi & 0xffffffffu);
      key.frame_len = uint16_t(randomLength(rng));
      keys.push_back(key);
    }
    for (unsigned k = 0; k < 150; ++k)
      keys.push_back(keyTo(env, 0x0c000000 | rng.below(1u << 24), randomLength(rng)));
    for (unsigned k = 0; k < 40; ++k)
      keys.push_back(keyTo(env, 0x0a300001 + k % 2, randomLength(rng)));
    shuffle(rng, keys);

    // Send hits with random gaps, then random ready or long stalls
    uint64_t hitsBefore = env.results.hitCount();
    uint64_t errorsBefore = env.results.errorCount();
    KeyTraffic traffic;
    traffic.mode = KeyMode::kGaps;
    traffic.burstMax = 30;
    traffic.gapMax = 10;
    ReadyPattern ready;
    if (round == 0) {
      ready.mode = ReadyMode::kRandom;
      ready.probability = 0.6;
    } else {
      ready.mode = ReadyMode::kStalls;
      ready.lowMin = 30;
      ready.lowMax = 300;
    }
    sendKeys(env, keys, traffic, ready);
    uint64_t hits = env.results.hitCount() - hitsBefore;
    totalHits += hits;
    env.progress("round %u: %zu keys, %llu hits, %llu errors", round, keys.size(),
                 (unsigned long long)hits,
                 (unsigned long long)(env.results.errorCount() - errorsBefore));
    env.check(env.results.errorCount() - errorsBefore == 40, "%llu error results, expected 40",
              (unsigned long long)(env.results.errorCount() - errorsBefore));

    // Read every installed rule and some others against the model
    uint64_t readPackets = 0;
    for (unsigned rule : allRules) readPackets += readCounter(env, rule, false).packets;
    for (unsigned rule : {0u, badAction, badSlot, 5u, 4097u, 7001u}) {
      expectCounts(env, readCounter(env, rule, false), counts(0, 0),
                   "rule with no counted hit");
    }
    env.progress("round %u: %llu packets counted over %zu rules", round,
                 (unsigned long long)readPackets, allRules.size());

    // Read and clear half of the rules, the rest carry over
    std::vector<unsigned> cleared;
    std::vector<unsigned> kept;
    for (unsigned rule : allRules) {
      if (round == 1 || rng.below(2))
        cleared.push_back(rule);
      else
        kept.push_back(rule);
    }
    for (unsigned rule : cleared) {
      Counts value = readCounter(env, rule, true);
      accountedPackets += value.packets;
      accountedBytes += value.bytes;
      expectCounts(env, readCounter(env, rule, false), counts(0, 0),
                   "READ_CNT after READ_CLEAR_CNT");
    }
    env.progress("round %u: %zu rules cleared, %zu kept", round, cleared.size(), kept.size());
  }

  // Queue counter commands back to back on one pair and its neighbours
  const unsigned pair = numbers[20];
  const unsigned near[2] = {pair ^ 1u, pair ^ 4096u};
  std::vector<fa::Command> queued = {
      fa::cmd_raw_cnt_write(pair, 5, 500, false, false),
      fa::cmd_read_counter(pair, false),
      fa::cmd_raw_cnt_write(near[0], 7, 700, false, false),
      fa::cmd_read_counter(pair, true),
      fa::cmd_read_counter(pair, false),
      fa::cmd_raw_cnt_write(pair, 0xffffffffull, 0xffffffffull, false, true),
      fa::cmd_raw_cnt_write(near[1], 9, 900, true, false),
      fa::cmd_read_counter(pair, false),
      fa::cmd_read_counter(near[0], true),
      fa::cmd_read_counter(pair, true),
      fa::cmd_read_counter(near[1], true),
      fa::cmd_read_counter(pair, false),
      fa::cmd_read_counter(near[0], false),
  };
  for (const fa::Command& command : queued) env.host.push(command);
  env.host.drain();
  expectCounts(env, countsOf(env.host.history().back()), counts(0, 0), "neighbour after its clear");

  // Set the unused argument bits of counter commands
  fa::Command write = fa::cmd_raw_cnt_write(4095, 12, 3400, false, false);
  write.args[0] |= 0xfff0e000u;
  runDone(env, write);
  fa::Command wide = fa::cmd_read_counter(4095, true);
  wide.args[0] |= 0xffffe000u;
  fa::Completion completion = env.host.run(wide);
  expectCounts(env, countsOf(completion), counts(12, 3400),
               "counter commands with unused bits set");

  // Account for every hit exactly once
  env.check(!counterSat(env), "IRQ_STATUS.COUNTER_SAT set with no count near saturation");
  env.check(totalHits > 1000, "only %llu hits", (unsigned long long)totalHits);
  env.check(accountedPackets == totalHits, "read-and-clears returned %llu packets for %llu hits",
            (unsigned long long)accountedPackets, (unsigned long long)totalHits);
  env.check(accountedBytes == env.results.hitBytes(),
            "read-and-clears returned %llu bytes for %llu bytes hit",
            (unsigned long long)accountedBytes, (unsigned long long)env.results.hitBytes());

  // Reset with counts in place and keys in flight, and find every pair at zero
  std::vector<fa::Key> keys;
  for (unsigned i = 0; i < numbers.size(); ++i) {
    for (unsigned k = 0; k < 4; ++k) keys.push_back(keyTo(env, base + 16 * i, randomLength(rng)));
  }
  KeyTraffic full;
  full.mode = KeyMode::kFull;
  sendKeys(env, keys, full);
  env.check(readCounter(env, numbers[0], false).packets == 4,
            "rule %u not counted before the reset", numbers[0]);
  startKeys(env, keys, full);
  env.tick(100);
  env.progress("reset with %zu keys in flight", env.results.outstanding());
  env.reset();
  env.waitInit();
  for (unsigned rule : allRules)
    expectCounts(env, readCounter(env, rule, false), counts(0, 0), "after reset");
}

namespace {

struct RaceStats {
  uint64_t reads = 0;
  uint64_t writes = 0;
  uint64_t splits = 0;
};

enum class RaceOp { kRead, kReadClear, kWrite };

struct RaceCommand {
  uint64_t number;
  RaceOp op;
  uint64_t packets;
  uint64_t bytes;
};

// Read, clear and write one rule while keys hit it and two rules whose numbers differ in
// one bit
RaceStats race(Env& env, unsigned rule, const KeyTraffic& traffic, const ReadyPattern& ready,
               unsigned count) {
  Rng& rng = env.rng();
  const unsigned neighbours[2] = {rule ^ 1u, rule ^ 4096u};
  const uint32_t dsts[3] = {0x0a400001, 0x0a400002, 0x0a400003};

  // Build the key list
  std::vector<fa::Key> keys;
  uint64_t sentToRule = 0;
  for (unsigned i = 0; i < count; ++i) {
    unsigned target = rng.below(10) < 6 ? 0 : 1 + rng.below(2);
    if (target == 0) ++sentToRule;
    keys.push_back(keyTo(env, dsts[target], randomLength(rng)));
  }
  env.results.watchRule(rule);
  for (unsigned neighbour : neighbours) env.results.watchRule(neighbour);

  // Push counter commands on the rule while the keys flow
  std::vector<RaceCommand> commands;
  env.results.setReady(ready);
  startKeys(env, keys, traffic);
  while (env.keys.budget() > 0) {
    if (env.reference.pushed() - env.reference.popped() >= 2) {
      env.host.poll();
      continue;
    }
    unsigned pick = rng.below(8);
    if (pick == 0) {
      uint64_t packets = uint64_t(rng.range(1, 1000)) << 20;
      uint64_t bytes = uint64_t(rng.range(1, 1000)) << 32;
      fa::Command write = fa::cmd_raw_cnt_write(rule, packets, bytes, false, false);
      commands.push_back({env.host.pushUnordered(write), RaceOp::kWrite, packets, bytes});
    } else {
      bool clear = pick > 2;
      commands.push_back({env.host.pushUnordered(fa::cmd_read_counter(rule, clear)),
                          clear ? RaceOp::kReadClear : RaceOp::kRead, 0, 0});
    }
    env.tick(rng.below(24));
  }
  waitResults(env);
  env.host.drain();
  env.results.setReady(ReadyPattern());
  commands.push_back(
      {env.host.pushUnordered(fa::cmd_read_counter(rule, true)), RaceOp::kReadClear, 0, 0});
  env.host.drain();

  // Match each read to a run of hits, since hits on one rule count in order
  const std::vector<HitRecord>& hits = env.results.hitsOn(rule);
  const uint64_t total = hits.size();
  std::vector<uint64_t> prefix(total + 1, 0);
  for (size_t i = 0; i < total; ++i) prefix[i + 1] = prefix[i] + hits[i].frameLen;
  env.check(total == sentToRule, "rule %u hit by %llu results for %llu keys", rule,
            (unsigned long long)total, (unsigned long long)sentToRule);

  // Keep every hit at which the pair's count can start. A read-and-clear fixes it, and after a
  // raw write any hit from the last read on is possible until reads rule them out.
  RaceStats stats;
  std::vector<uint64_t> starts = {0};
  uint64_t startPackets = 0;
  uint64_t startBytes = 0;
  uint64_t lastEnd = 0;
  for (const RaceCommand& command : commands) {
    fa::Completion completion = unorderedResult(env, command.number);
    if (command.op == RaceOp::kWrite) {
      ++stats.writes;
      starts.clear();
      for (uint64_t hit = lastEnd; hit <= total; ++hit) starts.push_back(hit);
      startPackets = command.packets;
      startBytes = command.bytes;
      continue;
    }

    // Check the read
    ++stats.reads;
    Counts value = countsOf(completion);
    const char* name = command.op == RaceOp::kReadClear ? "READ_CLEAR_CNT" : "READ_CNT";
    env.check(!value.satPackets && !value.satBytes && !value.uncorrectable, "%s of rule %u: flags in %s",
              name, rule, countsText(value).c_str());
    uint64_t run = value.packets - startPackets;
    uint64_t bytes = value.bytes - startBytes;
    std::vector<uint64_t> kept;
    std::vector<uint64_t> ends;
    if (value.packets >= startPackets && value.bytes >= startBytes) {
      for (uint64_t first : starts) {
        uint64_t end = first + run;
        if (end > total || end < lastEnd || prefix[end] - prefix[first] != bytes) continue;
        kept.push_back(first);
        ends.push_back(end);
      }
    }
    if (kept.empty()) {
      uint64_t first = starts.front();
      uint64_t end = std::min(first + run, total);
      env.fail("%s of rule %u returned %s, from %llu packets and %llu bytes at hit %llu "
               "(%zu possible starts), no run of hits fits (hits %llu to %llu carry %llu bytes)",
               name, rule, countsText(value).c_str(), (unsigned long long)startPackets,
               (unsigned long long)startBytes, (unsigned long long)first, starts.size(),
               (unsigned long long)first, (unsigned long long)end,
               (unsigned long long)(prefix[end] - prefix[first]));
      break;
    }
    starts = kept;
    lastEnd = ends.front();
    if (lastEnd > 0 && lastEnd < total) ++stats.splits;
    if (command.op == RaceOp::kReadClear) {
      starts = ends;
      startPackets = 0;
      startBytes = 0;
    }
  }
  env.check(std::find(starts.begin(), starts.end(), total) != starts.end(),
            "the last read-and-clear of rule %u does not end at hit %llu", rule,
            (unsigned long long)total);

  // Check the neighbours, which no command touched, against the model
  for (unsigned i = 0; i < 2; ++i) {
    const std::vector<HitRecord>& near = env.results.hitsOn(neighbours[i]);
    uint64_t bytes = 0;
    for (const HitRecord& hit : near) bytes += hit.frameLen;
    expectCounts(env, readCounter(env, neighbours[i], true), counts(near.size(), bytes),
                 "neighbour rule");
  }
  expectCounts(env, readCounter(env, rule, false), counts(0, 0), "raced rule after the last clear");
  return stats;
}

}  // namespace

TB_TEST(t_counter_race, 119) {
  env.startUp();
  const unsigned rule = 300;
  std::vector<fa::Rule> rules = {hostRule(rule, 1, 0x0a400001), hostRule(rule ^ 1u, 2, 0x0a400002),
                                 hostRule(rule ^ 4096u, 3, 0x0a400003)};
  installRules(env, rules, lowDestination(), counterActions());

  // Race at full rate, so every read-and-clear shares its cycles with hits
  KeyTraffic full;
  full.mode = KeyMode::kFull;
  RaceStats stats = race(env, rule, full, ReadyPattern(), 6000);
  env.progress("full rate: %llu reads and %llu writes, %llu reads inside the hit stream",
               (unsigned long long)stats.reads, (unsigned long long)stats.writes,
               (unsigned long long)stats.splits);
  env.check(stats.splits >= 5, "only %llu reads landed inside the hit stream",
            (unsigned long long)stats.splits);

  // Race again with gaps and random ready
  KeyTraffic gaps;
  gaps.mode = KeyMode::kGaps;
  gaps.burstMax = 20;
  gaps.gapMax = 4;
  ReadyPattern ready;
  ready.mode = ReadyMode::kRandom;
  ready.probability = 0.8;
  stats = race(env, rule, gaps, ready, 4000);
  env.progress("gaps: %llu reads and %llu writes, %llu reads inside the hit stream",
               (unsigned long long)stats.reads, (unsigned long long)stats.writes,
               (unsigned long long)stats.splits);
  env.check(stats.splits >= 5, "only %llu reads landed inside the hit stream",
            (unsigned long long)stats.splits);
  env.check(env.apb.read(reg::kUncCount) == 0, "UNC_COUNT moved with good counter words");
  env.check(!counterSat(env), "IRQ_STATUS.COUNTER_SAT set with no count near saturation");
}

TB_TEST(t_counter_saturation, 120) {
  env.startUp();
  const unsigned rule = 4000;
  const uint32_t dst = 0x0a500001;
  installRules(env, {hostRule(rule, 2, dst)}, lowDestination(), counterActions());

  // Step through carries and saturation with single hits and back-to-back bursts
  struct Step {
    Counts preset;
    unsigned frameLen;
    unsigned hits;
    Counts after;
    bool interrupt;
  };
  const uint64_t bit31 = uint64_t{1} << 31;
  const uint64_t bit32 = uint64_t{1} << 32;
  const uint64_t bit63 = uint64_t{1} << 63;
  const Step steps[] = {
      {counts(bit31 - 1, bit31 - 1), 1, 1, counts(bit31, bit31), false},
      {counts(bit32 - 1, bit32 - 101), 300, 1, counts(bit32, bit32 + 199), false},
      {counts(5, bit32 - 1), 16383, 1, counts(6, bit32 + 16382), false},
      {counts(bit63 - 1, bit63 - 4000), 9000, 1, counts(bit63, bit63 + 5000), false},
      {counts(kMax - 2, kMax - 9000), 8999, 1, counts(kMax - 1, kMax - 1), false},
      {counts(5, kMax - 8999), 8999, 1, counts(6, kMax, false, true), true},
      {counts(kMax - 1, 100), 64, 1, counts(kMax, 164, true, false), true},
      {counts(kMax, kMax), 9000, 1, counts(kMax, kMax, true, true), true},
      {counts(kMax, kMax, true, true), 9000, 1, counts(kMax, kMax, true, true), false},
      {counts(10, 20, true, true), 1500, 1, counts(11, 1520, true, true), false},
      {counts(10, 20, true, false), 100, 1, counts(11, 120, true, false), false},
      {counts(kMax - 1, 5, false, true), 100, 1, counts(kMax, 105, true, true), true},
      {counts(bit32 - 3, bit32 - 5000), 1500, 8, counts(bit32 + 5, bit32 + 7000), false},
      {counts(bit63 - 2, bit63 - 1), 16383, 4, counts(bit63 + 2, bit63 - 1 + 4 * 16383), false},
      {counts(kMax - 3, kMax - 20000), 9000, 6, counts(kMax, kMax, true, true), true},
      {counts(10, kMax), 0, 1, counts(11, kMax, false, true), true},
  };
  unsigned index = 0;
  for (const Step& step : steps) {
    clearCounterSat(env);
    presetCounter(env, rule, step.preset);
    env.check(!counterSat(env), "step %u: RAW_CNT_WRITE set IRQ_STATUS.COUNTER_SAT", index);
    std::vector<fa::Key> keys;
    for (unsigned i = 0; i < step.hits; ++i) keys.push_back(keyTo(env, dst, step.frameLen));
    KeyTraffic traffic;
    traffic.mode = KeyMode::kFull;
    sendKeys(env, keys, traffic);
    char what[64];
    std::snprintf(what, sizeof what, "step %u, %u hits of %u bytes", index, step.hits,
                  step.frameLen);
    expectCounts(env, readCounter(env, rule, false), step.after, what);
    env.check(counterSat(env) == step.interrupt, "step %u: IRQ_STATUS.COUNTER_SAT %u, expected %u",
              index, !step.interrupt, step.interrupt);
    ++index;
  }
  readCounter(env, rule, true);
  env.progress("%u preset steps done", index);

  // Raise irq_o from COUNTER_SAT alone
  clearCounterSat(env);
  env.apb.write(reg::kIrqEnable, reg::kIrqCounterSat);
  presetCounter(env, rule, counts(kMax - 1, 0));
  env.tick(2);
  env.check(!env.dut().irq_o, "irq_o high before the saturating hit");
  sendOne(env, keyTo(env, dst, 64));
  env.tick(2);
  env.check(env.dut().irq_o, "irq_o low after a hit set SAT_PACKETS");
  clearCounterSat(env);
  env.tick(2);
  env.check(!env.dut().irq_o, "irq_o high after COUNTER_SAT was cleared");
  env.apb.write(reg::kIrqEnable, 0);
  readCounter(env, rule, true);

  // Move a 9,000-byte hit on a pair at 2^64-2 across a read-and-clear
  const fa::Command read = fa::cmd_read_counter(rule, true);
  unsigned sawHit = 0;
  unsigned missedHit = 0;
  long long lastSeen = -1000;
  long long firstMissed = 1000;
  env.results.setStrictLatency(true);
  for (int offset = -6; offset <= 44; ++offset) {
    bool late = offset == 44;
    clearCounterSat(env);
    presetCounter(env, rule, counts(kMax - 1, kMax - 1));
    env.results.watchRule(rule);
    env.host.writeArgs(read);
    fa::Key key = keyTo(env, dst, 9000);
    KeyTraffic traffic;
    traffic.mode = KeyMode::kFull;

    // Offer the key before, with or after the push
    uint64_t number = 0;
    if (offset < 0) {
      startKeys(env, {key}, traffic);
      env.tick(unsigned(-offset) - 1);
      number = env.host.pushUnordered(read);
    } else {
      number = env.host.pushUnordered(read);
      if (late) env.host.drain();
      env.tick(unsigned(offset));
      startKeys(env, {key}, traffic);
    }
    uint64_t pushCycle = env.host.lastPushCycle();
    waitResults(env);
    env.host.drain();

    // Accept either order, then check the later read
    const std::vector<HitRecord>& hits = env.results.hitsOn(rule);
    if (hits.size() != 1) {
      env.fail("offset %d: %zu hits on rule %u, expected one", offset, hits.size(), rule);
      settleCounter(env, rule);
      continue;
    }
    uint64_t acceptCycle = hits[0].acceptCycle;
    long long distance = (long long)acceptCycle - (long long)pushCycle;
    Counts value = countsOf(unorderedResult(env, number));
    bool interrupt = counterSat(env);
    Counts later = settleCounter(env, rule);
    env.progress("offset %d: key accepted %lld cycles after the push, %s the read", offset,
                 distance, value.packets == kMax ? "counted in" : "not in");
    char what[96];
    if (value.packets == kMax) {
      ++sawHit;
      lastSeen = std::max(lastSeen, distance);
      std::snprintf(what, sizeof what, "offset %d, read that saw the hit", offset);
      expectCounts(env, value, counts(kMax, kMax, true, true), what);
      expectCounts(env, later, counts(0, 0), what);
      env.check(interrupt, "offset %d: the hit saturated both counts without COUNTER_SAT", offset);
    } else {
      ++missedHit;
      firstMissed = std::min(firstMissed, distance);
      std::snprintf(what, sizeof what, "offset %d, read before the hit", offset);
      expectCounts(env, value, counts(kMax - 1, kMax - 1), what);
      expectCounts(env, later, counts(1, 9000), what);
      env.check(!interrupt, "offset %d: COUNTER_SAT set by a hit that counted from zero", offset);
    }
    if (acceptCycle <= pushCycle) {
      env.check(value.packets == kMax,
                "offset %d: key accepted in cycle %llu, push in cycle %llu, read missed the hit",
                offset, (unsigned long long)acceptCycle, (unsigned long long)pushCycle);
    }
    if (late) {
      env.check(value.packets != kMax, "offset %d: a hit after the completion was in the read",
                offset);
    }
  }
  env.results.setStrictLatency(false);
  env.progress("read-and-clear against the hit: %u saw it, %u did not, the last seen accepted "
               "%lld cycles after the push and the first missed %lld",
               sawHit, missedHit, lastSeen, firstMissed);
  env.check(sawHit > 0 && missedHit > 0, "the sweep did not cross the read's operation");

  // Count on from zero
  sendOne(env, keyTo(env, dst, 9000));
  expectCounts(env, readCounter(env, rule, false), counts(1, 9000), "hit after the sweep");
}

namespace {

// Counter upsets of one bit (corrected) or two (uncorrectable, the sticky flag)
void counterUpsets(Env& env, unsigned bits) {
  env.startUp();
  const bool unc = bits == 2;
  const unsigned rule = 1234;
  const unsigned other = 77;
  const uint32_t dst = 0x0a600001;
  const uint32_t otherDst = 0x0a600002;
  const uint32_t slotDst = 0x0a600003;
  const unsigned slotRule = 90;
  std::vector<fa::Rule> rules = {hostRule(rule, 1, dst), hostRule(other, 2, otherDst),
                                 hostRule(slotRule, 3, slotDst)};
  installRules(env, rules, lowDestination(), counterActions());
  const uint16_t countRegister = unc ? reg::kUncCount : reg::kCorCount;
  const uint16_t addressRegister = unc ? reg::kUncAddr : reg::kCorAddr;
  const uint32_t validBit = unc ? reg::kEccUncValid : reg::kEccCorValid;
  const uint32_t moreBit = unc ? reg::kEccUncMore : reg::kEccCorMore;
  const uint32_t irqBit = unc ? reg::kIrqUncorrectable : reg::kIrqCorrected;
  uint32_t eventCount = 0;
  const fa::EccEvent counterEvent{true, false, fa::kSrcCounter, rule};

  // Compare the status of the upset's class with an event, and check the other class is clear
  auto checkStatus = [&](const fa::EccEvent& expected, const char* what) {
    uint32_t status = env.apb.read(reg::kEccStatus);
    uint32_t address = env.apb.read(addressRegister) & 0x1fff;
    unsigned source = unc ? reg::uncSource(status) : reg::corSource(status);
    bool valid = status & validBit;
    bool more = status & moreBit;
    env.check(valid == expected.valid, "%s: VALID %u, expected %u", what, valid, expected.valid);
    uint32_t otherValid = unc ? reg::kEccCorValid : reg::kEccUncValid;
    env.check(!(status & otherValid), "%s: ECC_STATUS 0x%08x records the other class", what, status);
    if (!expected.valid) return;
    env.check(more == expected.more && source == expected.source && address == expected.addr,
              "%s: MORE %u SOURCE %u address 0x%04x, expected %u, %u and 0x%04x", what, more, source, address,
              expected.more, expected.source, expected.addr);
  };
  auto clearStatus = [&]() { env.apb.write(reg::kEccStatus, validBit); };

  // Let a read find the upset word first
  presetCounter(env, rule, counts(1000, 64000), bits);
  checkStatus(fa::EccEvent(), "after the raw write");
  expectCounts(env, readCounter(env, rule, false), counts(1000, 64000, false, false, unc),
               "first read of the upset word");
  checkStatus(counterEvent, "read of the upset word");
  env.check(env.apb.read(countRegister) == ++eventCount, "event count after the read event");
  env.check(env.apb.read(reg::kIrqStatus) & irqBit, "IRQ_STATUS bit 0x%x not set", irqBit);

  // Keep the flag, or the corrected value, and count on from it
  expectCounts(env, readCounter(env, rule, false), counts(1000, 64000, false, false, unc),
               "second read");
  sendOne(env, keyTo(env, dst, 700));
  expectCounts(env, readCounter(env, rule, true), counts(1001, 64700, false, false, unc),
               "read-and-clear after a hit");
  env.check(env.apb.read(countRegister) == eventCount, "event count moved without an upset word");
  expectCounts(env, readCounter(env, rule, false), counts(0, 0), "read after the clear");

  // Let a hit find the upset word first
  clearStatus();
  env.apb.write(reg::kIrqStatus, irqBit);
  presetCounter(env, rule, counts(7, 700), bits);
  sendOne(env, keyTo(env, dst, 1500));
  checkStatus(counterEvent, "hit on the upset word");
  env.check(env.apb.read(countRegister) == ++eventCount, "event count after the hit event");
  env.check(env.apb.read(reg::kIrqStatus) & irqBit, "IRQ_STATUS bit 0x%x not set by a hit", irqBit);
  sendOne(env, keyTo(env, dst, 100));
  expectCounts(env, readCounter(env, rule, false), counts(9, 2300, false, false, unc),
               "read after two hits");
  env.check(env.apb.read(countRegister) == eventCount, "event count moved on the rewritten word");

  // Read saturation flags and the upset together
  clearStatus();
  presetCounter(env, rule, counts(kMax, kMax, true, true), bits);
  expectCounts(env, readCounter(env, rule, true), counts(kMax, kMax, true, true, unc),
               "read-and-clear of a saturated upset word");
  checkStatus(counterEvent, "read-and-clear of a saturated upset word");
  env.check(env.apb.read(countRegister) == ++eventCount, "event count after the saturated word");
  expectCounts(env, readCounter(env, rule, false), counts(0, 0), "read after the clear");

  // Record a second event as MORE only
  presetCounter(env, other, counts(3, 300), bits);
  sendOne(env, keyTo(env, otherDst, 200));
  fa::EccEvent more = counterEvent;
  more.more = true;
  checkStatus(more, "second counter event");
  env.check(env.apb.read(countRegister) == ++eventCount, "event count after the second event");
  expectCounts(env, readCounter(env, other, true), counts(4, 500, false, false, unc),
               "other rule");

  // Replace the word with an encoded raw write
  presetCounter(env, rule, counts(50, 5000), bits);
  presetCounter(env, rule, counts(60, 6000));
  expectCounts(env, readCounter(env, rule, true), counts(60, 6000), "rewritten word");
  env.check(env.apb.read(countRegister) == eventCount, "event count moved after the rewrite");

  // Bring a counter event and a lookup event close together. A corrected slot is posted for repair
  // after its hit, which the model follows, and it is upset again whenever it was repaired. A
  // second repair in one scrub pass is refused as a hard error, so the slot then stays corrected.
  unsigned address = slotsOfRule(env.reference.current(), slotRule).at(0);
  for (unsigned gap = 0; gap < 24; ++gap) {
    if (env.reference.current().slot_status_at(address) == fa::kEccClean) plantSlotUpset(env, address, 0, bits);
    clearStatus();
    presetCounter(env, rule, counts(gap, gap), bits);
    std::vector<fa::Key> keys = {keyTo(env, dst, 64)};
    for (unsigned i = 0; i < gap; ++i) keys.push_back(keyTo(env, 0x0c000000 + i, 64));
    keys.push_back(keyTo(env, slotDst, 64));
    KeyTraffic traffic;
    traffic.mode = KeyMode::kFull;
    sendKeys(env, keys, traffic);
    env.tick(400);
    if (!unc) ecc::recordLookups(env, {keys.back()});
    eventCount += 2;
    env.check(env.apb.read(countRegister) == eventCount, "gap %u: event count %u, expected %u", gap,
              env.apb.read(countRegister), eventCount);
    uint32_t status = env.apb.read(reg::kEccStatus);
    uint32_t recorded = env.apb.read(addressRegister) & 0x1fff;
    unsigned source = unc ? reg::uncSource(status) : reg::corSource(status);
    bool first = (source == fa::kSrcCounter && recorded == rule) ||
                 (source == fa::kSrcSlot && recorded == address);
    env.check((status & validBit) && (status & moreBit) && first,
              "gap %u: ECC_STATUS 0x%08x address 0x%04x, expected VALID, MORE and one of the two",
              gap, status, recorded);
    expectCounts(env, readCounter(env, rule, true), counts(gap + 1, gap + 64, false, false, unc),
                 "rule after the close events");
  }
  uint32_t hardCount = env.apb.read(reg::kHardCount);
  env.check(hardCount == env.reference.current().hard_count(), "HARD_COUNT %u, the model %u", hardCount,
            env.reference.current().hard_count());
}

}  // namespace

TB_TEST(t_counter_uncorrectable, 121) { counterUpsets(env, 2); }

TB_TEST(t_counter_corrected, 905) { counterUpsets(env, 1); }

}  // namespace tb
