// Table fill with generated rule sets

#include <deque>
#include <memory>
#include <string>

#include "common.h"
#include "fa_fill.h"
#include "fa_plan.h"

namespace tb {
namespace {

constexpr double kFillTarget = 75.0;
constexpr unsigned kFillKeys = 3000;

// One INSERT as the model placed it at the push
struct InsertRecord {
  uint64_t command;
  unsigned index;
  unsigned rule;
  fa::InsertTrace trace;
  unsigned tcam;
};

// Describe the first insert whose completion status differs from the model's, so that a
// difference deep in a fill can be found again. The harness reports every difference itself.
void describeFirstDifference(Env& env, std::deque<InsertRecord>& records, bool& described) {
  const std::deque<fa::Completion>& history = env.host.history();
  uint64_t popped = env.reference.popped();
  uint64_t first = popped - history.size();
  while (!records.empty() && records.front().command < popped) {
    const InsertRecord& record = records.front();
    if (!described && record.command >= first) {
      const fa::Completion& seen = history[record.command - first];
      if (seen.status != record.trace.status) {
        const fa::InsertTrace& trace = record.trace;
        env.progress("first differing insert: list index %u, rule %u, design %s, model %s in %s "
                     "%u with %u copies, %u moves (longest %u), spill cause %s, %u TCAM entries "
                     "after it",
                     record.index, record.rule, fa::status_name(seen.status),
                     fa::status_name(trace.status), fa::where_name(trace.where), trace.partition,
                     trace.copies, trace.total_moves, trace.max_moves, fa::cause_name(trace.spill),
                     record.tcam);
        described = true;
      }
    }
    records.pop_front();
  }
}

void fill(Env& env, fa::RuleStyle style, uint64_t setSeed) {
  env.startUp();

  // Generate and plan the set
  fa::GenOptions options;
  options.style = style;
  options.count = fa::kNumRules;
  options.seed = setSeed;
  fa::RuleSet set = fa::generate_rules(options);
  const char* name = fa::style_name(style);
  env.progress("%s set of %zu rules, seed %llu: planning the table", name, set.rules.size(),
               (unsigned long long)setSeed);
  fa::TablePlan plan = fa::plan_table(set.rules);
  env.progress("RANGE_LIMIT %u", plan.range_limit);
  for (unsigned p = 0; p < fa::kNumPartitions; ++p) {
    std::string text;
    for (uint16_t position : plan.parts[p].pos) text += " " + std::to_string(position);
    env.progress("partition %u: %s%s", p,
                 plan.parts[p].enable ? fa::profile_label(plan.parts[p].profile) : "off",
                 plan.parts[p].enable ? text.c_str() : "");
  }

  // Program the range limit, the partitions, the actions and the defaults
  env.apb.write(reg::kRangeLimit, plan.range_limit);
  for (unsigned p = 0; p < fa::kNumPartitions; ++p) {
    if (plan.parts[p].enable) runDone(env, fa::cmd_setup_partition(p, plan.parts[p]));
  }

  // Configure the chunks that a UDF set is written for
  for (unsigned p = 0; p < fa::kNumProfiles; ++p) {
    for (unsigned c = 0; c < fa::kUdfChunks; ++c) {
      const fa::UdfChunkCfg& cfg = set.udf[p][c];
      if (!cfg.enable) continue;
      env.progress("UDF chunk %u of %s at %s + %u", c, fa::profile_label(p), cfg.anchor ? "L4" : "L3", cfg.offset);
      runDone(env, fa::cmd_setup_udf(p, c, cfg));
    }
  }
  const fa::ActionSet& actions = set.actions;
  for (unsigned index : actionsOf(set.rules)) {
    while (env.reference.pushed() - env.reference.popped() >= kQueueDepth / 2) env.host.poll();
    env.host.push(fa::cmd_write_action(index, actions.table[index]));
  }
  bool udf = style == fa::RuleStyle::kUdf;
  bool mac = style == fa::RuleStyle::kMac || style == fa::RuleStyle::kMixed || udf;
  for (unsigned profile = 0; profile < (mac ? fa::kNumProfiles : 2u); ++profile) {
    env.host.push(fa::cmd_write_default(profile, false, actions.default_action[profile]));
    env.host.push(fa::cmd_write_default(profile, true, actions.fail_safe[profile]));
  }
  env.host.drain();

  // Insert in list order up to the first refused insert. No key is in flight, so the harness
  // keeps no model state per command.
  fa::FillReport report;
  std::deque<InsertRecord> records;
  bool described = false;
  env.reference.setSnapshots(false);
  for (unsigned index = 0; index < set.rules.size(); ++index) {
    const fa::Rule& rule = set.rules[index];
    while (env.reference.pushed() - env.reference.popped() >= kQueueDepth / 2) {
      env.host.poll();
      describeFirstDifference(env, records, described);
    }
    uint64_t command = env.reference.pushed();
    env.host.push(fa::cmd_insert(rule));
    const fa::Model& model = env.reference.current();
    records.push_back({command, index, rule.number, model.last_insert(), model.tcam_occupancy()});
    fa::tally_insert(report, model, rule);
    if (report.refused) break;
    if (report.rules % 500 == 0) {
      env.progress("%u inserts pushed, %u TCAM entries in the model", report.rules,
                   model.tcam_occupancy());
    }
  }
  env.host.drain();
  describeFirstDifference(env, records, described);
  env.reference.setSnapshots(true);
  if (!report.refused) fa::tally_table(report, env.reference.current());

  // Compare the occupancy registers and take the figure from them
  env.host.checkOccupancy("table at the first refused insert");
  unsigned slots = 0;
  for (unsigned bank = 0; bank < fa::kNumBanks; ++bank) {
    slots += env.apb.read(uint16_t(reg::kBankOcc + 4 * bank));
  }
  for (const std::string& line : fa::fill_report_lines(report)) env.progress("%s", line.c_str());
  double percent = 100.0 * slots / (fa::kNumBanks * fa::kNumBuckets * fa::kSlotsPerBucket);
  env.progress("%s seed %llu: BANK_OCC sums to %u, %.1f%% of the slots in use %s", name,
               (unsigned long long)setSeed, slots, percent,
               report.refused ? "before the first refused insert" : "with no insert refused");

  // Look up keys around the installed rules
  std::vector<fa::Rule> installed(set.rules.begin(), set.rules.begin() + report.inserted);
  auto generator = std::make_shared<fa::KeyGenerator>(env.seed() * 7 + 1);
  auto source = std::make_shared<std::vector<fa::Rule>>(std::move(installed));
  if (mac) generator->set_profiles(4);
  if (udf) generator->set_udf(set.udf);
  env.keys.setSource([generator, source]() { return generator->draw(*source, 0.7); });
  KeyTraffic traffic;
  traffic.mode = KeyMode::kFull;
  env.keys.setTraffic(traffic);
  uint64_t checkedBefore = env.results.checked();
  env.keys.setBudget(kFillKeys);
  waitResults(env);
  env.progress("%llu results checked on the filled table",
               (unsigned long long)(env.results.checked() - checkedBefore));
  if (mac) env.host.checkReserved("after the keys on the filled table");

  // The target holds for the ACL style only
  if (style == fa::RuleStyle::kAcl) {
    env.check(percent >= kFillTarget, "fill %.1f%% is below the target of %.0f%%", percent,
              kFillTarget);
  }
}

}  // namespace

// The set follows the test seed here, and is fixed by the name below
TB_TEST(t_fill, 1) { fill(env, fa::RuleStyle::kAcl, env.seed()); }

TB_TEST(t_fill_acl_1, 1) { fill(env, fa::RuleStyle::kAcl, 1); }

TB_TEST(t_fill_acl_2, 2) { fill(env, fa::RuleStyle::kAcl, 2); }

TB_TEST(t_fill_acl_3, 3) { fill(env, fa::RuleStyle::kAcl, 3); }

TB_TEST(t_fill_firewall, 1) { fill(env, fa::RuleStyle::kFirewall, env.seed()); }

TB_TEST(t_fill_ipchain, 1) { fill(env, fa::RuleStyle::kIpChain, env.seed()); }

// MAC and mixed sets are measured without a target
TB_TEST(t_fill_mac, 1) { fill(env, fa::RuleStyle::kMac, env.seed()); }

TB_TEST(t_fill_mixed, 1) { fill(env, fa::RuleStyle::kMixed, env.seed()); }

// The UDF set too, keyed with windows that a parser fills
TB_TEST(t_fill_udf, 1) { fill(env, fa::RuleStyle::kUdf, env.seed()); }

}  // namespace tb
