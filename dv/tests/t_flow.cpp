// Latency, throughput, guard and backpressure tests

#include <algorithm>

#include "common.h"

namespace tb {
namespace {

struct Loaded {
  GeneratedSet generated;
  std::vector<unsigned> actionIndices;
};

Loaded loadAcl(Env& env, unsigned count, uint64_t seed) {
  Loaded loaded;
  loaded.generated = generateSet(env, fa::RuleStyle::kAcl, count, seed);
  installRules(env, loaded.generated.set.rules, loaded.generated.parts,
               loaded.generated.set.actions);
  loaded.actionIndices = actionsOf(loaded.generated.set.rules);
  return loaded;
}

void drawKeys(Env& env, const std::vector<fa::Rule>& rules, uint64_t seed) {
  auto generator = std::make_shared<fa::KeyGenerator>(seed);
  env.keys.setSource([generator, &rules]() { return generator->draw(rules, 0.7); });
}

uint32_t guardCount(Env& env) { return env.apb.read(reg::kGuardCount); }

// Shortest distance between two lost key cycles
uint64_t minimumSpacing(const std::vector<uint64_t>& stalls) {
  uint64_t spacing = UINT64_MAX;
  for (size_t i = 1; i < stalls.size(); ++i) spacing = std::min(spacing, stalls[i] - stalls[i - 1]);
  return spacing;
}

}  // namespace

TB_TEST(t_latency, 111) {
  env.startUp();
  Loaded loaded = loadAcl(env, 300, 11);
  const std::vector<fa::Rule>& rules = loaded.generated.set.rules;
  drawKeys(env, rules, 1111);
  env.results.setStrictLatency(true);

  // Gaps, full-rate bursts and Bernoulli load, with result_ready_i high
  KeyTraffic patterns[3];
  patterns[0].mode = KeyMode::kGaps;
  patterns[1].mode = KeyMode::kGaps;
  patterns[1].burstMin = 30;
  patterns[1].burstMax = 200;
  patterns[1].gapMax = 3;
  patterns[2].mode = KeyMode::kBernoulli;
  patterns[2].load = 0.5;
  for (const KeyTraffic& traffic : patterns) {
    env.keys.setTraffic(traffic);
    env.keys.setBudget(4000);
    commandStream(env, loaded.actionIndices, 2);
    waitResults(env);
  }

  const auto& histogram = env.results.latencyHistogram();
  for (const auto& item : histogram) {
    env.progress("latency %llu cycles: %llu results", (unsigned long long)item.first,
                 (unsigned long long)item.second);
  }
  env.check(!histogram.empty(), "no result qualified for the latency check");
  env.check(histogram.size() == 1 && histogram.begin()->first == kLatency,
            "latency not fixed at %u cycles", kLatency);

  // Random result_ready_i: results never come early
  env.results.setStrictLatency(false);
  ReadyPattern ready;
  ready.mode = ReadyMode::kRandom;
  ready.probability = 0.5;
  env.results.setReady(ready);
  env.keys.setTraffic(patterns[1]);
  env.keys.setBudget(3000);
  waitResults(env);
  env.results.setReady(ReadyPattern());
}

TB_TEST(t_throughput, 112) {
  const uint64_t keys = 100000;
  env.startUp();
  Loaded loaded = loadAcl(env, 500, 12);
  const std::vector<fa::Rule>& rules = loaded.generated.set.rules;
  drawKeys(env, rules, 1212);
  KeyTraffic full;
  full.mode = KeyMode::kFull;

  // Full load without commands
  env.progress("full load, no commands, %llu keys", (unsigned long long)keys);
  env.keys.clearStats();
  env.keys.setTraffic(full);
  env.keys.setBudget(keys);
  uint64_t start = env.cycle();
  waitResults(env, 40 * keys);
  uint64_t offered = env.keys.offeredCycles();
  double rate = double(env.keys.accepted()) / double(offered);
  env.progress("full load: %llu keys in %llu offered cycles, %.4f keys per cycle",
               (unsigned long long)env.keys.accepted(), (unsigned long long)offered, rate);
  env.check(env.keys.stallCycles() == 0, "%llu cycles lost without commands",
            (unsigned long long)env.keys.stallCycles());
  (void)start;

  // Full load with a random command stream
  env.progress("full load with commands, %llu keys", (unsigned long long)keys);
  uint32_t guardsBefore = guardCount(env);
  uint64_t commandsBefore = env.reference.pushed();
  env.keys.clearStats();
  env.keys.setBudget(keys);
  commandStream(env, loaded.actionIndices);
  waitResults(env, 40 * keys);
  env.host.drain();
  uint32_t guards = guardCount(env) - guardsBefore;
  uint64_t lost = env.keys.stallCycles();
  offered = env.keys.offeredCycles();
  uint64_t spacing = minimumSpacing(env.keys.stallList());
  env.progress(
      "full load with commands: %llu commands, %llu lost of %llu offered cycles (1 in %.1f), "
      "%u guard slots, closest %llu cycles apart",
      (unsigned long long)(env.reference.pushed() - commandsBefore), (unsigned long long)lost,
      (unsigned long long)offered, lost ? double(offered) / double(lost) : 0.0, guards,
      (unsigned long long)(lost > 1 ? spacing : 0));
  env.check(lost == guards, "%llu lost cycles but GUARD_COUNT grew by %u", (unsigned long long)lost,
            guards);
  env.check(lost * kGuardSpacing <= offered + kGuardSpacing, "more than one cycle in %u lost",
            kGuardSpacing);
  env.check(lost < 2 || spacing >= kGuardSpacing, "two lost cycles only %llu apart",
            (unsigned long long)spacing);
  env.check(lost > 0, "no guard slot taken under full load with commands");

  // 57 % Bernoulli load with the command stream
  env.progress("57%% load with commands, %llu keys", (unsigned long long)keys);
  KeyTraffic partial;
  partial.mode = KeyMode::kBernoulli;
  partial.load = 0.57;
  guardsBefore = guardCount(env);
  commandsBefore = env.reference.pushed();
  env.keys.clearStats();
  env.keys.setTraffic(partial);
  env.keys.setBudget(keys);
  commandStream(env, loaded.actionIndices);
  waitResults(env, 40 * keys);
  env.host.drain();
  guards = guardCount(env) - guardsBefore;
  env.progress(
      "57%% load: %llu arrivals, %llu commands, %llu keys waited, %llu cycles lost, "
      "%u guard slots",
      (unsigned long long)env.keys.arrivals(),
      (unsigned long long)(env.reference.pushed() - commandsBefore),
      (unsigned long long)env.keys.waitedKeys(), (unsigned long long)env.keys.stallCycles(),
      guards);
  env.check(env.keys.stallCycles() == 0, "%llu key cycles waited at 57%% load",
            (unsigned long long)env.keys.stallCycles());
}

TB_TEST(t_guard, 113) {
  env.startUp();
  Loaded loaded = loadAcl(env, 200, 13);
  drawKeys(env, loaded.generated.set.rules, 1313);
  env.results.setStrictLatency(true);

  // Full load while commands wait for slots
  KeyTraffic full;
  full.mode = KeyMode::kFull;
  env.keys.clearStats();
  env.keys.setTraffic(full);
  env.keys.setBudget(20000);
  uint32_t guardsBefore = env.apb.read(reg::kGuardCount);
  commandStream(env, loaded.actionIndices);
  waitResults(env);
  env.host.drain();
  uint32_t guards = env.apb.read(reg::kGuardCount) - guardsBefore;

  // Every lost cycle follows an accepted key, whose latency the monitor checked
  const std::vector<uint64_t>& stalls = env.keys.stallList();
  unsigned adjacent = 0;
  for (size_t i = 1; i < stalls.size(); ++i) adjacent += stalls[i] == stalls[i - 1] + 1;
  env.progress("%zu guard slots in %llu offered cycles, %u guard slots counted", stalls.size(),
               (unsigned long long)env.keys.offeredCycles(), guards);
  env.check(!stalls.empty(), "no guard slot was taken");
  env.check(adjacent == 0, "%u lost cycles were back to back", adjacent);
  env.check(stalls.size() == guards, "GUARD_COUNT grew by %u, %zu cycles lost", guards,
            stalls.size());
}

TB_TEST(t_backpressure_cmds, 107) {
  env.startUp();

  // A few rules, each on its own action word
  std::vector<fa::Rule> rules;
  std::vector<unsigned> actionIndices;
  for (unsigned i = 0; i < 6; ++i) {
    fa::Rule rule;
    rule.number = 7 + i;
    rule.action = 100 + i;
    rule.dst = ipv4(0x0a050000 + i);
    rule.dst_len = 32;
    rules.push_back(rule);
    actionIndices.push_back(rule.action);
  }
  fa::ActionSet actions;
  for (unsigned index : actionIndices) actions.table[index] = action(true, index % 64);
  std::array<fa::PartCfg, fa::kNumPartitions> parts{};
  parts[0] = partition(fa::kIpv4, positionsFrom(kPosLane0));
  installRules(env, rules, parts, actions);

  // Long result backpressure, keys offered at full rate, actions rewritten meanwhile
  ReadyPattern stalls;
  stalls.mode = ReadyMode::kStalls;
  stalls.lowMin = 200;
  stalls.lowMax = 600;
  stalls.highMin = 5;
  stalls.highMax = 40;
  env.results.setReady(stalls);
  KeyTraffic full;
  full.mode = KeyMode::kFull;
  std::vector<fa::Key> keys = keysAround(env.rng(), rules, 10, 1);
  startKeys(env, keys, full);
  env.keys.setBudget(3000);
  uint64_t commandsBefore = env.reference.pushed();
  while (env.keys.budget() > 0) {
    if (env.reference.pushed() - env.reference.popped() < 4) {
      unsigned index = actionIndices[env.rng().below(uint32_t(actionIndices.size()))];
      env.host.push(fa::cmd_write_action(
          index, action(env.rng().below(2), env.rng().below(64), env.rng().below(64))));
    } else {
      env.host.poll();
    }
  }
  waitResults(env, 1000000);
  env.results.setReady(ReadyPattern());
  env.progress(
      "%llu results under backpressure, %llu action writes, %llu results overtaken by "
      "completed commands",
      (unsigned long long)env.results.checked(),
      (unsigned long long)(env.reference.pushed() - commandsBefore),
      (unsigned long long)env.results.overtaken());
  env.check(env.results.overtaken() > 0, "no held result was overtaken by a completed command");
}

}  // namespace tb
