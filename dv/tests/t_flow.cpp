// Latency, throughput, guard and backpressure tests

#include <algorithm>
#include <array>
#include <memory>

#include "Vfa_acl_top.h"
#include "common.h"
#include "fa_plan.h"
#include "mac.h"
#include "udf.h"

namespace tb {
namespace {

// Share of the slots that the update test loads and keeps in use, and its command queue depth
constexpr double kLoadShare = 0.70;
constexpr unsigned kUpdateDepth = 6;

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

// Keys of all three profiles: every third key is a MAC key, most of them hits of the MAC rules,
// and the others come from the generator's IPv4 and IPv6 draw. Every key carries a window, and the
// hits of UDF rules carry their chunks. The counts are kept by profile.
using ProfileCounts = std::array<uint64_t, 3>;

std::shared_ptr<ProfileCounts> drawMixedKeys(Env& env, const std::vector<fa::Rule>& rules,
                                             const std::vector<fa::Rule>& macRules, uint64_t seed) {
  const fa::UdfConfig config = env.reference.current().udf_config();
  auto generator = std::make_shared<fa::KeyGenerator>(seed);
  generator->set_udf(config);
  auto macRng = std::make_shared<Rng>(seed + 1);
  auto counts = std::make_shared<ProfileCounts>();
  auto turn = std::make_shared<unsigned>(0);
  env.keys.setSource([generator, macRng, counts, turn, config, &rules, &macRules]() {
    fa::Key key;
    if (++*turn % 3 == 0 && !macRules.empty()) {
      const fa::Rule& rule = macRules[macRng->below(uint32_t(macRules.size()))];
      key = macRng->below(10) < 7 ? udf::hit(*macRng, rule, config) : udf::windowKey(*macRng, fa::kMac);
    } else {
      key = generator->draw(rules, 0.7);
    }
    ++(*counts)[key.profile % 3];
    return key;
  });
  return counts;
}

// Chunks of every profile, on both anchors
void setUpChunks(Env& env) {
  udf::setChunk(env, fa::kIpv4, 0, udf::chunk(fa::kAnchorL4, 8));
  udf::setChunk(env, fa::kIpv4, 1, udf::chunk(fa::kAnchorL4, 12));
  udf::setChunk(env, fa::kIpv6, 0, udf::chunk(fa::kAnchorL3, 0));
  udf::setChunk(env, fa::kIpv6, 1, udf::chunk(fa::kAnchorL4, 2));
  udf::setChunk(env, fa::kMac, 0, udf::chunk(fa::kAnchorL3, 2));
  udf::setChunk(env, fa::kMac, 1, udf::chunk(fa::kAnchorL3, 20));
}

// UDF on chunk 0, chunk 1 or both, exact or on a bit mask
fa::Rule withRandomUdf(Rng& rng, const fa::Rule& rule) {
  static const uint32_t kMasks[] = {0x0000ffffu, 0xffff0000u, 0xffffffffu, 0x00ff0ff0u, 0xf00f0000u};
  return udf::withUdf(rule, uint32_t(rng.next()), kMasks[rng.below(5)]);
}

// Report the keys drawn in a phase and start the next count
void reportProfiles(Env& env, const char* phase, ProfileCounts& counts) {
  env.progress("%s: keys drawn by profile: IPv4 %llu, IPv6 %llu, MAC %llu", phase,
               (unsigned long long)counts[0], (unsigned long long)counts[1],
               (unsigned long long)counts[2]);
  env.check(counts[0] > 0 && counts[1] > 0 && counts[2] > 0,
            "%s: the traffic lacked keys of a profile", phase);
  counts.fill(0);
}

uint32_t guardCount(Env& env) { return env.apb.read(reg::kGuardCount); }

// Shortest distance between two lost key cycles
uint64_t minimumSpacing(const std::vector<uint64_t>& stalls) {
  uint64_t spacing = UINT64_MAX;
  for (size_t i = 1; i < stalls.size(); ++i) spacing = std::min(spacing, stalls[i] - stalls[i - 1]);
  return spacing;
}

unsigned slotsInUse(const fa::Model& model) {
  unsigned slots = 0;
  for (unsigned bank = 0; bank < fa::kNumBanks; ++bank) slots += model.bank_occupancy(bank);
  return slots;
}

// An ACL set with MAC rules among it, planned for the whole table, with the rules installed and
// those still out
struct UpdateTable {
  fa::RuleSet set;
  fa::TablePlan plan;
  std::vector<fa::Rule> ipRules;
  std::vector<fa::Rule> macRules;
  std::vector<fa::Rule> installed;
  std::vector<fa::Rule> waiting;
  std::vector<unsigned> actionIndices;
};

// MAC rule on an exact destination, so that a partition that gathers destination bits takes it
// in one copy, with a source OUI, an EtherType, a PCP or a VLAN now and then
fa::Rule macRuleOf(Rng& rng, const fa::Rule& replaced, unsigned index) {
  uint64_t dst = rng.next() & mac::kMacMask;
  fa::Rule rule = mac::macRule(replaced.number, replaced.action, rng.next() & mac::kMacMask,
                                 index % 4 == 0 ? 24 : 0, dst, 48);
  if (index % 3 == 0) rule.sport_low = rule.sport_high = index % 2 ? 0x0800 : 0x88cc;
  if (index % 5 == 0) {
    rule.dscp = uint8_t(index % 8);
    rule.dscp_mask = 7;
  }
  if (index % 2 == 0) {
    rule.vlan_any = false;
    rule.vlan = uint16_t(index & 0xfff);
  }
  return rule;
}

// Program the plan and insert the set in order until the share of the slots is in use. Every
// third rule of the ACL set is replaced by a MAC rule with its number and action, and the
// planner gives the MAC rules partitions of their own by their share of the slots. Every fifth
// rule, of either kind, takes a UDF.
UpdateTable loadByInsert(Env& env, uint64_t seed, double share) {
  UpdateTable table;
  fa::GenOptions options;
  options.count = fa::kNumRules;
  options.seed = seed;
  table.set = fa::generate_rules(options);
  Rng macRng(seed + 1);
  Rng udfRng(seed + 2);
  for (size_t i = 0; i < table.set.rules.size(); ++i) {
    fa::Rule& rule = table.set.rules[i];
    if (i % 3 == 2) rule = macRuleOf(macRng, rule, unsigned(i / 3));
    if (i % 5 == 0) rule = withRandomUdf(udfRng, rule);
    if (rule.profile == fa::kMac) {
      table.macRules.push_back(rule);
    } else {
      table.ipRules.push_back(rule);
    }
  }
  table.set.actions.default_action[fa::kMac] = mac::defaultAction(fa::kMac);
  table.set.actions.fail_safe[fa::kMac] = mac::failSafeAction(fa::kMac);
  table.plan = fa::plan_table(table.set.rules);
  for (unsigned p = 0; p < fa::kNumPartitions; ++p) {
    const fa::PartCfg& part = table.plan.parts[p];
    env.progress("partition %u: %s, profile %u", p, part.enable ? "enabled" : "off", part.profile);
  }
  table.actionIndices = actionsOf(table.set.rules);
  env.apb.write(reg::kRangeLimit, table.plan.range_limit);
  for (unsigned p = 0; p < fa::kNumPartitions; ++p) {
    if (table.plan.parts[p].enable) runDone(env, fa::cmd_setup_partition(p, table.plan.parts[p]));
  }
  const fa::ActionSet& actions = table.set.actions;
  for (unsigned index : table.actionIndices) {
    while (env.reference.pushed() - env.reference.popped() >= kQueueDepth / 2) env.host.poll();
    env.host.push(fa::cmd_write_action(index, actions.table[index]));
  }
  for (unsigned profile : {0u, 1u, 2u}) {
    env.host.push(fa::cmd_write_default(profile, false, actions.default_action[profile]));
    env.host.push(fa::cmd_write_default(profile, true, actions.fail_safe[profile]));
  }

  // Insert with no key in flight, so the harness keeps no model state per command
  const unsigned target = unsigned(share * fa::kNumBanks * fa::kNumBuckets * fa::kSlotsPerBucket);
  env.reference.setSnapshots(false);
  for (const fa::Rule& rule : table.set.rules) {
    const fa::Model& model = env.reference.current();
    if (slotsInUse(model) >= target) {
      table.waiting.push_back(rule);
      continue;
    }
    while (env.reference.pushed() - env.reference.popped() >= kQueueDepth / 2) env.host.poll();
    env.host.push(fa::cmd_insert(rule));
    if (env.reference.current().last_insert().status == fa::kDone) {
      table.installed.push_back(rule);
    } else {
      table.waiting.push_back(rule);
    }
    if ((table.installed.size() + table.waiting.size()) % 1000 == 0) {
      env.progress("%zu inserts pushed, %u slots in use", table.installed.size() + table.waiting.size(),
                   slotsInUse(env.reference.current()));
    }
  }
  env.host.drain();
  env.reference.setSnapshots(true);
  env.host.checkOccupancy("table loaded by INSERT");
  unsigned macInstalled = 0;
  unsigned macSlots = 0;
  for (const fa::Rule& rule : table.installed) macInstalled += rule.profile == fa::kMac;
  for (unsigned p = 0; p < fa::kNumPartitions; ++p) {
    if (table.plan.parts[p].enable && table.plan.parts[p].profile == fa::kMac)
      macSlots += env.reference.current().bank_occupancy(2 * p) + env.reference.current().bank_occupancy(2 * p + 1);
  }
  env.progress("loaded %zu rules by INSERT (%u MAC): %u slots in use (%u in MAC partitions), %u TCAM entries, "
               "%zu rules waiting",
               table.installed.size(), macInstalled, slotsInUse(env.reference.current()), macSlots,
               env.reference.current().tcam_occupancy(), table.waiting.size());
  env.check(macSlots > 0, "scenario: no MAC rule was placed in the banks");
  return table;
}

struct UpdateStats {
  unsigned inserts = 0;
  unsigned relocating = 0;
  unsigned moves = 0;
  unsigned refused = 0;
  unsigned deletes = 0;
  unsigned modifies = 0;
  unsigned readClears = 0;
  unsigned macInserts = 0;
  unsigned macDeletes = 0;
  unsigned macModifies = 0;
  unsigned udfInserts = 0;
  unsigned udfDeletes = 0;
  unsigned udfModifies = 0;
};

// Insert, delete, modify action and read-and-clear at random while keys remain to be sent,
// holding the table near the share of slots it was loaded to
UpdateStats updateStream(Env& env, UpdateTable& table, double share) {
  Rng& rng = env.rng();
  const unsigned target = unsigned(share * fa::kNumBanks * fa::kNumBuckets * fa::kSlotsPerBucket);
  UpdateStats stats;
  while (env.keys.budget() > 0) {
    if (env.reference.pushed() - env.reference.popped() >= kUpdateDepth) {
      env.host.poll();
      continue;
    }
    unsigned draw = rng.below(100);
    bool below = slotsInUse(env.reference.current()) < target;
    if (draw < 40 && !table.waiting.empty() && (below || table.installed.empty())) {
      // Insert a waiting rule, which relocates residents once its buckets are full
      size_t pick = rng.below(uint32_t(table.waiting.size()));
      fa::Rule rule = table.waiting[pick];
      env.host.push(fa::cmd_insert(rule));
      const fa::InsertTrace& trace = env.reference.current().last_insert();
      ++stats.inserts;
      stats.macInserts += rule.profile == fa::kMac;
      stats.udfInserts += rule.udf_valid;
      stats.moves += trace.total_moves;
      stats.relocating += trace.total_moves > 0;
      if (trace.status == fa::kDone) {
        table.waiting[pick] = table.waiting.back();
        table.waiting.pop_back();
        table.installed.push_back(rule);
      } else {
        ++stats.refused;
      }
    } else if (draw < 65 && !table.installed.empty()) {
      // Delete an installed rule
      size_t pick = rng.below(uint32_t(table.installed.size()));
      fa::Rule rule = table.installed[pick];
      env.host.push(fa::cmd_delete(rule.number));
      table.installed[pick] = table.installed.back();
      table.installed.pop_back();
      table.waiting.push_back(rule);
      ++stats.deletes;
      stats.macDeletes += rule.profile == fa::kMac;
      stats.udfDeletes += rule.udf_valid;
    } else if (draw < 85 && !table.installed.empty()) {
      const fa::Rule& rule = table.installed[rng.below(uint32_t(table.installed.size()))];
      unsigned index = table.actionIndices[rng.below(uint32_t(table.actionIndices.size()))];
      env.host.push(fa::cmd_modify_action(rule.number, index));
      ++stats.modifies;
      stats.macModifies += rule.profile == fa::kMac;
      stats.udfModifies += rule.udf_valid;
    } else if (!table.installed.empty()) {
      // Keys flow, so the harness compares the status and leaves the counts alone
      const fa::Rule& rule = table.installed[rng.below(uint32_t(table.installed.size()))];
      env.host.pushUnordered(fa::cmd_read_counter(rule.number, true));
      ++stats.readClears;
    } else {
      env.host.poll();
    }
  }
  return stats;
}

void reportUpdates(Env& env, const char* phase, const UpdateStats& stats) {
  env.progress("%s: %u inserts (%u relocating with %u moves, %u refused), %u deletes, %u modify "
               "actions, %u read-and-clears, of which MAC %u inserts, %u deletes, %u modify actions",
               phase, stats.inserts, stats.relocating, stats.moves, stats.refused, stats.deletes,
               stats.modifies, stats.readClears, stats.macInserts, stats.macDeletes, stats.macModifies);
  env.check(stats.relocating > 0 && stats.deletes > 0 && stats.modifies > 0 && stats.readClears > 0,
            "%s: the stream lacked relocating inserts, deletes, modify actions or read-and-clears",
            phase);
  env.check(stats.macInserts > 0 && stats.macDeletes > 0 && stats.macModifies > 0,
            "%s: the stream lacked MAC inserts, deletes or modify actions", phase);
  env.progress("%s: UDF rules in %u inserts, %u deletes and %u modify actions", phase, stats.udfInserts,
               stats.udfDeletes, stats.udfModifies);
  env.check(stats.udfInserts > 0 && stats.udfDeletes > 0 && stats.udfModifies > 0,
            "%s: the stream lacked inserts, deletes or modify actions of UDF rules", phase);
}


// Insert time from the push to the completion, one insert in flight at a time
struct InsertTimes {
  unsigned inserts = 0;
  unsigned refused = 0;
  unsigned relocating = 0;
  unsigned moves = 0;
  uint64_t total = 0;
  uint64_t worst = 0;
  unsigned worstRule = 0;
  unsigned worstMoves = 0;
};

// Time inserts of waiting rules while the keys run. Deletes, which are not timed, hold the table
// at its share of the slots.
InsertTimes timeInserts(Env& env, UpdateTable& table, double share, unsigned count) {
  Rng& rng = env.rng();
  const unsigned target = unsigned(share * fa::kNumBanks * fa::kNumBuckets * fa::kSlotsPerBucket);
  InsertTimes times;
  while (times.inserts < count && !table.waiting.empty()) {
    while (slotsInUse(env.reference.current()) >= target && !table.installed.empty()) {
      size_t pick = rng.below(uint32_t(table.installed.size()));
      fa::Rule rule = table.installed[pick];
      env.host.run(fa::cmd_delete(rule.number));
      table.installed[pick] = table.installed.back();
      table.installed.pop_back();
      table.waiting.push_back(rule);
    }

    // Push one insert and wait for irq_o, which follows the completion queue a cycle later
    size_t pick = rng.below(uint32_t(table.waiting.size()));
    fa::Rule rule = table.waiting[pick];
    env.host.push(fa::cmd_insert(rule));
    fa::InsertTrace trace = env.reference.current().last_insert();
    uint64_t pushed = env.host.lastPushCycle();
    uint64_t limit = env.cycle() + 2000000;
    while (!env.dut().irq_o && env.cycle() < limit) env.tick();
    if (!env.dut().irq_o) env.abort("insert of rule %u not completed within 2,000,000 cycles", rule.number);
    uint64_t cycles = env.cycle() - pushed - 1;
    env.host.poll();
    while (env.dut().irq_o && env.cycle() < limit) env.tick();

    // Tally the insert
    ++times.inserts;
    times.total += cycles;
    times.relocating += trace.total_moves > 0;
    times.moves += trace.total_moves;
    if (cycles > times.worst) {
      times.worst = cycles;
      times.worstRule = rule.number;
      times.worstMoves = trace.total_moves;
    }
    if (trace.status == fa::kDone) {
      table.waiting[pick] = table.waiting.back();
      table.waiting.pop_back();
      table.installed.push_back(rule);
    } else {
      ++times.refused;
    }
  }
  return times;
}

void reportTimes(Env& env, const char* phase, const InsertTimes& times) {
  env.progress("%s: %u inserts (%u relocating with %u moves, %u refused), insert time mean %.1f "
               "cycles, worst %llu cycles (rule %u, %u moves)",
               phase, times.inserts, times.relocating, times.moves, times.refused,
               times.inserts ? double(times.total) / times.inserts : 0.0,
               (unsigned long long)times.worst, times.worstRule, times.worstMoves);
  env.check(times.inserts > 0 && times.relocating > 0, "%s: no relocating insert was timed", phase);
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
  setUpChunks(env);
  UpdateTable table = loadByInsert(env, 12, kLoadShare);
  std::shared_ptr<ProfileCounts> profiles = drawMixedKeys(env, table.ipRules, table.macRules, 1212);
  env.results.setStrictLatency(true);
  KeyTraffic full;
  full.mode = KeyMode::kFull;

  // Full load without commands
  env.progress("full load, no commands, %llu keys", (unsigned long long)keys);
  env.keys.clearStats();
  env.keys.setTraffic(full);
  env.keys.setBudget(keys);
  waitResults(env, 40 * keys);
  uint64_t offered = env.keys.offeredCycles();
  double rate = double(env.keys.accepted()) / double(offered);
  env.progress("full load: %llu keys in %llu offered cycles, %.4f keys per cycle",
               (unsigned long long)env.keys.accepted(), (unsigned long long)offered, rate);
  env.check(env.keys.stallCycles() == 0, "%llu cycles lost without commands",
            (unsigned long long)env.keys.stallCycles());
  reportProfiles(env, "full load", *profiles);

  // Full load with the update stream
  env.progress("full load with updates, %llu keys", (unsigned long long)keys);
  uint32_t guardsBefore = guardCount(env);
  uint64_t commandsBefore = env.reference.pushed();
  env.keys.clearStats();
  env.keys.setBudget(keys);
  UpdateStats stats = updateStream(env, table, kLoadShare);
  waitResults(env, 40 * keys);
  env.host.drain();
  uint32_t guards = guardCount(env) - guardsBefore;
  uint64_t lost = env.keys.stallCycles();
  offered = env.keys.offeredCycles();
  uint64_t spacing = minimumSpacing(env.keys.stallList());
  env.progress(
      "full load with updates: %llu commands, %llu lost of %llu offered cycles (1 in %.1f), "
      "%u guard slots, closest %llu cycles apart",
      (unsigned long long)(env.reference.pushed() - commandsBefore), (unsigned long long)lost,
      (unsigned long long)offered, lost ? double(offered) / double(lost) : 0.0, guards,
      (unsigned long long)(lost > 1 ? spacing : 0));
  reportUpdates(env, "full load", stats);
  reportProfiles(env, "full load with updates", *profiles);
  env.check(lost == guards, "%llu lost cycles but GUARD_COUNT grew by %u", (unsigned long long)lost,
            guards);
  env.check(lost * kGuardSpacing <= offered + kGuardSpacing, "more than one cycle in %u lost",
            kGuardSpacing);
  env.check(lost < 2 || spacing >= kGuardSpacing, "two lost cycles only %llu apart",
            (unsigned long long)spacing);
  env.check(lost > 0, "no guard slot taken under full load with updates");
  env.host.checkOccupancy("after the full-load updates");

  // 57 % Bernoulli load with the update stream
  env.progress("57%% load with updates, %llu keys", (unsigned long long)keys);
  KeyTraffic partial;
  partial.mode = KeyMode::kBernoulli;
  partial.load = 0.57;
  guardsBefore = guardCount(env);
  commandsBefore = env.reference.pushed();
  env.keys.clearStats();
  env.keys.setTraffic(partial);
  env.keys.setBudget(keys);
  stats = updateStream(env, table, kLoadShare);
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
  reportUpdates(env, "57% load", stats);
  reportProfiles(env, "57% load", *profiles);
  env.check(env.keys.stallCycles() == 0, "%llu key cycles waited at 57%% load",
            (unsigned long long)env.keys.stallCycles());
  env.host.checkOccupancy("after the 57% load updates");

  // Insert time at 57 % and full load, one insert in flight at a time
  const unsigned timed = 100;
  env.apb.write(reg::kIrqEnable, reg::kIrqCpl);
  KeyTraffic loads[2] = {partial, full};
  const char* phases[2] = {"57% load", "full load"};
  for (unsigned phase = 0; phase < 2; ++phase) {
    env.progress("%s, %u timed inserts", phases[phase], timed);
    env.keys.clearStats();
    env.keys.setTraffic(loads[phase]);
    env.keys.setBudget(uint64_t(1) << 40);
    InsertTimes times = timeInserts(env, table, kLoadShare, timed);
    env.keys.stop();
    waitResults(env);
    reportTimes(env, phases[phase], times);
    if (phase == 0) {
      env.check(env.keys.stallCycles() == 0, "%llu key cycles waited at 57%% load with timed inserts",
                (unsigned long long)env.keys.stallCycles());
    }
  }
  env.apb.write(reg::kIrqEnable, 0);
  env.host.checkOccupancy("after the timed inserts");

  // Every result came at the fixed latency
  const auto& histogram = env.results.latencyHistogram();
  for (const auto& item : histogram) {
    env.progress("latency %llu cycles: %llu results", (unsigned long long)item.first,
                 (unsigned long long)item.second);
  }
  env.check(histogram.size() == 1 && histogram.begin()->first == kLatency,
            "latency not fixed at %u cycles", kLatency);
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
