// Random placement command streams and a reset during an insert

#include <algorithm>

#include "place.h"

namespace tb {
namespace {

void setupSet(Env& env, const GeneratedSet& generated) {
  for (unsigned p = 0; p < fa::kNumPartitions; ++p) {
    if (generated.parts[p].enable) runDone(env, fa::cmd_setup_partition(p, generated.parts[p]));
  }
  const fa::ActionSet& actions = generated.set.actions;
  for (unsigned index : actionsOf(generated.set.rules)) {
    while (env.reference.pushed() - env.reference.popped() >= kQueueDepth / 2) env.host.poll();
    env.host.push(fa::cmd_write_action(index, actions.table[index]));
  }
  for (unsigned profile : {0u, 1u}) {
    env.host.push(fa::cmd_write_default(profile, false, actions.default_action[profile]));
    env.host.push(fa::cmd_write_default(profile, true, actions.fail_safe[profile]));
  }
  env.host.drain();
}

struct StreamStats {
  unsigned commands = 0;
  unsigned inserted = 0;
  unsigned refused = 0;
  unsigned moves = 0;
  unsigned deleted = 0;
  unsigned modified = 0;
  unsigned reads = 0;
};

// Insert, delete, modify action and read-and-clear over the set while keys flow
StreamStats commandMix(Env& env, const std::vector<fa::Rule>& rules, unsigned count) {
  Rng& rng = env.rng();
  std::vector<unsigned> actionIndices = actionsOf(rules);
  StreamStats stats;
  while (stats.commands < count) {
    if (env.reference.pushed() - env.reference.popped() >= 6) {
      env.host.poll();
      continue;
    }
    const fa::Model& model = env.reference.current();
    const fa::Rule& rule = rules[rng.below(uint32_t(rules.size()))];
    bool installed = model.installed_rules().count(rule.number) != 0;
    unsigned draw = rng.below(10);
    if (draw < 5 && !installed) {
      env.host.push(fa::cmd_insert(rule));
      const fa::InsertTrace& trace = env.reference.current().last_insert();
      if (trace.status == fa::kDone) ++stats.inserted;
      if (trace.status != fa::kDone) ++stats.refused;
      stats.moves += trace.total_moves;
    } else if (draw < 7) {
      env.host.push(fa::cmd_delete(rule.number));
      ++stats.deleted;
    } else if (draw < 9) {
      unsigned index = actionIndices[rng.below(uint32_t(actionIndices.size()))];
      env.host.push(fa::cmd_modify_action(rule.number, index));
      ++stats.modified;
    } else {
      env.host.pushUnordered(fa::cmd_read_counter(rule.number, true));
      ++stats.reads;
    }
    ++stats.commands;
  }
  env.host.drain();
  return stats;
}

}  // namespace

TB_TEST(t_place_random, 312) {
  struct Plan {
    fa::RuleStyle style;
    unsigned rules;
    unsigned commands;
  };
  const Plan plans[] = {{fa::RuleStyle::kAcl, 500, 240},
                        {fa::RuleStyle::kFirewall, 400, 200},
                        {fa::RuleStyle::kIpChain, 300, 160}};

  for (const Plan& plan : plans) {
    env.startUp();
    uint64_t setSeed = env.seed() * 11 + uint64_t(plan.style);
    GeneratedSet generated = generateSet(env, plan.style, plan.rules, setSeed);
    const std::vector<fa::Rule>& rules = generated.set.rules;
    setupSet(env, generated);
    uint64_t checkedBefore = env.results.checked();

    // Draw keys around the whole set, with gaps and result backpressure
    auto generator = std::make_shared<fa::KeyGenerator>(setSeed + 1);
    auto source = std::make_shared<std::vector<fa::Rule>>(rules);
    env.keys.setSource([generator, source]() { return generator->draw(*source, 0.6); });
    KeyTraffic traffic;
    traffic.mode = KeyMode::kGaps;
    traffic.burstMax = 48;
    traffic.gapMax = 4;
    env.keys.setTraffic(traffic);
    env.keys.setBudget(uint64_t(1) << 40);
    ReadyPattern ready;
    ready.mode = ReadyMode::kRandom;
    ready.probability = 0.8;
    env.results.setReady(ready);

    StreamStats stats = commandMix(env, rules, plan.commands);
    env.progress("%s: %u commands, %u inserted, %u refused, %u moves, %u deletes, %u modifies, "
                 "%u read-and-clears",
                 fa::style_name(plan.style), stats.commands, stats.inserted, stats.refused,
                 stats.moves, stats.deleted, stats.modified, stats.reads);

    // Stall the result side for a second round
    ready.mode = ReadyMode::kStalls;
    ready.lowMin = 50;
    ready.lowMax = 300;
    env.results.setReady(ready);
    stats = commandMix(env, rules, plan.commands / 4);
    env.progress("%s with stalls: %u commands, %u inserted, %u moves", fa::style_name(plan.style),
                 stats.commands, stats.inserted, stats.moves);
    env.keys.stop();
    env.results.setReady(ReadyPattern());
    waitResults(env);
    env.progress("%s: %llu results checked", fa::style_name(plan.style),
                 (unsigned long long)(env.results.checked() - checkedBefore));

    // Read back the occupancy, the checkers and a sample of rules
    env.host.checkOccupancy(fa::style_name(plan.style));
    place::readRanges(env);
    for (unsigned i = 0; i < 12; ++i) {
      place::readRule(env, rules[env.rng().below(uint32_t(rules.size()))].number);
    }
  }
}

TB_TEST(t_place_churn, 314) {
  env.startUp();
  place::writeActions(env);
  setupPartition(env, 0, fa::kIpv4, positionsFrom(kPosLane0));

  // Rules whose candidate buckets fall in six buckets of each bank, some with two copies
  Rng& rng = env.rng();
  std::vector<fa::Rule> rules;
  for (unsigned i = 0; i < 120; ++i) {
    unsigned gathered = place::gatheredFor(30 + rng.below(6), 40 + rng.below(6));
    fa::Rule rule = place::ipv4Rule(100 + i, 1 + i % 63, (0x50u + i) << 16 | gathered);
    if (rng.chance(0.2)) {
      rule.dst_len = 31;
      rule.dst.lo &= ~1ull;
    } else if (rng.chance(0.2)) {
      rule.sport_low = 0;
      rule.sport_high = 49151;
    }
    rules.push_back(rule);
  }
  place::KeyPool keys(env);
  for (const fa::Rule& rule : rules) {
    keys.add(place::hitsOf(env, rule, 2));
    keys.add(place::missesOf(env, rule, 1));
  }
  keys.start(KeyMode::kFull);

  // Insert, delete and modify at random, so the crowded buckets keep relocating
  unsigned moves = 0;
  unsigned longest = 0;
  unsigned spilled = 0;
  unsigned refused = 0;
  for (unsigned command = 0; command < 300; ++command) {
    while (env.reference.pushed() - env.reference.popped() >= 4) env.host.poll();
    const fa::Rule& rule = rules[rng.below(uint32_t(rules.size()))];
    bool installed = env.reference.current().installed_rules().count(rule.number) != 0;
    unsigned draw = rng.below(20);
    if (!installed && draw < 13) {
      env.host.push(fa::cmd_insert(rule));
      const fa::InsertTrace& trace = env.reference.current().last_insert();
      moves += trace.total_moves;
      longest = std::max(longest, trace.max_moves);
      if (trace.where == fa::InsertWhere::kTcam) ++spilled;
      if (trace.status != fa::kDone) ++refused;
    } else if (draw < 16) {
      env.host.push(fa::cmd_delete(rule.number));
    } else {
      env.host.push(fa::cmd_modify_action(rule.number, 1 + rng.below(63)));
    }
    if (command % 50 == 49) {
      env.progress("%u commands, %u moves, longest path %u, %u spilled, %u refused", command + 1,
                   moves, longest, spilled, refused);
    }
  }
  env.host.drain();
  keys.stop();
  env.check(moves > 0 && spilled > 0, "scenario: the stream made %u moves and %u spills", moves,
            spilled);

  // Read back the crowded buckets, the checkers and every rule
  for (unsigned bucket = 30; bucket < 36; ++bucket) place::readBucket(env, 0, bucket);
  for (unsigned bucket = 40; bucket < 46; ++bucket) place::readBucket(env, 1, bucket);
  std::vector<unsigned> numbers;
  for (const fa::Rule& rule : rules) numbers.push_back(rule.number);
  place::checkTables(env, "after the churn", numbers);
}

TB_TEST(t_place_reset, 313) {
  env.startUp();
  place::writeActions(env);
  setupPartition(env, 0, fa::kIpv4, positionsFrom(kPosLane0));
  place::KeyPool keys(env);
  keys.start(KeyMode::kFull);

  // Insert a rule of eight combinations, which takes many guard slots at full rate
  fa::Rule before = place::ipv4Rule(30, 3, 0x0a3c0001);
  fa::Rule wide = place::ipv4Rule(31, 4, 0x0a3c0002);
  wide.sport_low = 0;
  wide.sport_high = 49151;
  wide.dport_low = 0;
  wide.dport_high = 61439;
  keys.set(place::hitsOf(env, before, 8));
  keys.add(place::hitsOf(env, wide, 8));
  place::insert(env, before);
  env.host.push(fa::cmd_insert(wide));
  fa::InsertTrace trace = env.reference.current().last_insert();
  env.progress("rule %u: %s", wide.number, place::traceText(trace).c_str());
  env.check(trace.copies == 8, "scenario: rule %u should need eight copies", wide.number);

  // Reset while the engine is still busy with it
  unsigned delay = env.rng().range(100, 400);
  env.tick(delay);
  uint32_t status = env.apb.read(reg::kStatus);
  env.check((status & reg::kStatusEngineBusy) && reg::cplqCount(status) == 0,
            "scenario: the insert ended within %u cycles (STATUS 0x%08x)", delay, status);
  env.progress("reset %u cycles into the insert", delay);
  env.reset(3);
  env.waitInit();
  env.apb.write(reg::kCtrl, reg::kCtrlEnable);

  // Check that every table is empty again
  env.host.checkOccupancy("after the reset");
  place::readRanges(env);
  place::readRule(env, before.number);
  place::readRule(env, wide.number);
  for (unsigned copy = 0; copy < trace.copy_addresses.size(); copy += 3) {
    unsigned address = trace.copy_addresses[copy].addr;
    place::readBucket(env, address >> 10, (address >> 2) & 0xff);
  }

  // Program again and insert the same rules with keys flowing
  place::writeActions(env);
  setupPartition(env, 0, fa::kIpv4, positionsFrom(kPosLane0));
  keys.start(KeyMode::kFull);
  place::insert(env, before);
  trace = place::insert(env, wide);
  env.progress("rule %u again: %s", wide.number, place::traceText(trace).c_str());
  env.tick(200);
  keys.stop();
  place::checkTables(env, "after the second insert", {before.number, wide.number});
}

}  // namespace tb
