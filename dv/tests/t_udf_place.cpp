// Placement of UDF rules

#include <stdexcept>
#include <string>

#include "chain.h"
#include "udf.h"

namespace tb {
namespace {

using udf::kChunk0;
using udf::kChunk1;

constexpr uint32_t kOneByte = 1u << 24;
constexpr unsigned kPolicer = 9;
constexpr unsigned kPolicedAction = 50;

// Partition 0 gathers chunk 0, 1 the destination with both present bits, 2 the IPv6 source with
// chunk 0 bit 0 and present bit 1, and 3 MAC chunk 1
void setUpPartitions(Env& env) {
  setupPartition(env, 0, fa::kIpv4, positionsFrom(kPosUdf0));
  Positions positions = positionsFrom(kPosLane0);
  positions[14] = udf::kPosPresent;
  positions[15] = udf::kPosPresent + 1;
  setupPartition(env, 1, fa::kIpv4, positions);
  positions = positionsFrom(kPosLane0);
  positions[14] = kPosUdf0;
  positions[15] = udf::kPosPresent + 1;
  setupPartition(env, 2, fa::kIpv6, positions);
  setupPartition(env, 3, fa::kMac, positionsFrom(udf::kPosUdf1));
}

fa::Rule ipv4(unsigned number, uint32_t dst, unsigned dstLen, uint32_t value, uint32_t mask) {
  fa::Rule rule = place::ipv4Rule(number, 1 + number % 60, dst, dstLen);
  return mask ? udf::withUdf(rule, value, mask) : rule;
}

fa::Rule ipv6(unsigned number, uint64_t low, unsigned srcLen, uint32_t value, uint32_t mask) {
  fa::Rule rule = place::ipv6Rule(number, 1 + number % 60, word128(0x20010db800000000ull, low), srcLen);
  return mask ? udf::withUdf(rule, value, mask) : rule;
}

fa::Rule macRule(unsigned number, uint64_t dst, uint32_t value, uint32_t mask) {
  return udf::withUdf(mac::macRule(number, 1 + number % 60, dst), value, mask);
}

// A rule and the copies, partition or TCAM that the model must give it
struct Planned {
  fa::Rule rule;
  unsigned copies;
  int partition;
};

std::vector<Planned> plannedRules(Rng& rng) {
  auto value = [&rng]() { return uint32_t(rng.next()); };
  const int tcam = -1;
  return {
      // Chunk 0 bits wildcard in partition 0: none, one, two and three
      {ipv4(500, 0, 0, value(), 0x0000ffffu), 1, 0},
      {ipv4(501, 0, 0, value(), 0x0000fffeu), 2, 0},
      {ipv4(502, 0, 0, value(), 0x00007ffeu), 4, 0},
      {ipv4(503, 0, 0, value(), 0x0000fff8u), 1, tcam},

      // Present bits wildcard in partition 1
      {ipv4(504, 0x0a330001u, 32, value(), kChunk1), 2, 1},
      {ipv4(505, 0x0a330002u, 32, 0, 0), 4, 1},
      {ipv4(506, 0x0a330003u, 30, value(), kChunk0 | 0x00ff0000u), 1, 0},

      // IPv6 pairs on chunk 0 bit 0 and present bit 1
      {ipv6(600, 0x600, 128, value(), 0xff000001u), 1, 2},
      {ipv6(601, 0x601, 128, value(), kChunk1), 2, 2},
      {ipv6(602, 0x602, 128, 0, 0), 4, 2},
      {ipv6(603, 0x603, 120, value(), 0xff000001u), 1, tcam},

      // MAC chunk 1 bits wildcard in partition 3
      {macRule(700, 0x02005e000700ull, value(), kChunk1), 1, 3},
      {macRule(701, 0x02005e000701ull, value(), 0xfffd0000u), 2, 3},
      {macRule(702, 0x02005e000702ull, value(), 0x3fff0000u), 4, 3},
      {macRule(703, 0x02005e000703ull, value(), 0x0fff0000u), 1, tcam}};
}

std::vector<unsigned> numbersOf(const std::vector<fa::Rule>& rules) {
  std::vector<unsigned> numbers;
  for (const fa::Rule& rule : rules) numbers.push_back(rule.number);
  return numbers;
}

fa::InsertTrace trial(const fa::Model& model, const fa::Rule& rule) {
  fa::Model copy = model;
  copy.execute(fa::cmd_insert(rule));
  return copy.last_insert();
}

// Insert with the rule's keys joining the pool first
fa::InsertTrace insertWithKeys(Env& env, place::KeyPool& pool, std::vector<fa::Rule>& installed, const fa::Rule& rule) {
  udf::poolKeys(env, pool, {rule}, 6);
  fa::InsertTrace trace = place::insert(env, rule);
  env.progress("rule %u: %s", rule.number, place::traceText(trace).c_str());
  if (trace.status == fa::kDone) installed.push_back(rule);
  return trace;
}

const fa::Rule& ruleNumbered(const std::vector<fa::Rule>& rules, unsigned number) {
  for (const fa::Rule& rule : rules) {
    if (rule.number == number) return rule;
  }
  throw std::logic_error("no rule " + std::to_string(number));
}

bool bucketEmpty(const fa::Model& model, unsigned bank, unsigned bucket) {
  for (unsigned slot = 0; slot < fa::kSlotsPerBucket; ++slot) {
    if (fa::Slot::unpack(model.slot(bank, bucket, slot)).state != fa::kEmpty) return false;
  }
  return true;
}

void forget(std::vector<fa::Rule>& installed, unsigned number) {
  for (size_t i = 0; i < installed.size(); ++i) {
    if (installed[i].number == number) {
      installed.erase(installed.begin() + long(i));
      return;
    }
  }
}

}  // namespace

TB_TEST(t_udf_place, 1603) {
  env.startUp();
  place::writeActions(env);
  runDone(env, fa::cmd_write_default(fa::kMac, false, action(false, 0, 4)));
  setUpPartitions(env);
  udf::setChunk(env, fa::kIpv4, 0, udf::chunk(fa::kAnchorL3, 16));
  udf::setChunk(env, fa::kIpv4, 1, udf::chunk(fa::kAnchorL4, 2));
  udf::setChunk(env, fa::kIpv6, 0, udf::chunk(fa::kAnchorL3, 6));
  udf::setChunk(env, fa::kIpv6, 1, udf::chunk(fa::kAnchorL4, 12));
  udf::setChunk(env, fa::kMac, 0, udf::chunk(fa::kAnchorL3, 4));
  udf::setChunk(env, fa::kMac, 1, udf::chunk(fa::kAnchorL3, 10));
  Rng& rng = env.rng();
  place::KeyPool pool(env);
  std::vector<fa::Rule> installed;

  // Build a chain of UDF residents in partition 0 that a new copy must move four deep
  place::Layout layout(env, 0, fa::kIpv4, chain::kAnchor, chain::kAnchor);
  chain::Chain built = chain::buildChain(layout, false);
  fa::Rule incoming = layout.rule(800, chain::kA0, chain::kB0, 33);
  fa::InsertTrace expected = trial(layout.model(), incoming);
  env.check(expected.status == fa::kDone && expected.max_moves == 4 && expected.where == fa::InsertWhere::kPartition,
            "scenario: the new copy should move four residents (%s)", place::traceText(expected).c_str());
  layout.replay(env, "UDF chain");
  installed = layout.rules();
  udf::poolKeys(env, pool, installed, 3);
  pool.start(KeyMode::kFull);
  fa::InsertTrace trace = insertWithKeys(env, pool, installed, incoming);
  env.check(trace.max_moves == 4, "rule 800 moved %u deep", trace.max_moves);
  chain::readChain(env, 0);
  std::vector<unsigned> movers = built.movers;
  movers.push_back(incoming.number);
  place::checkTables(env, "four moves", movers);

  // Replicate over chunk 0 bits, present bits and MAC chunk 1 bits, and spill past two wildcards
  for (const Planned& planned : plannedRules(rng)) {
    trace = insertWithKeys(env, pool, installed, planned.rule);
    bool where = planned.partition < 0 ? trace.where == fa::InsertWhere::kTcam
                                       : trace.where == fa::InsertWhere::kPartition &&
                                             trace.partition == unsigned(planned.partition);
    env.check(trace.status == fa::kDone && trace.copies == planned.copies && where,
              "scenario: rule %u should take %u copies in %s %d", planned.rule.number, planned.copies,
              planned.partition < 0 ? "the TCAM" : "partition", planned.partition);
  }
  place::checkTables(env, "replicated", numbersOf(installed));

  // Move the chunk that partition 0 gathers while keys flow, so later keys hash on the new bytes
  udf::setChunk(env, fa::kIpv4, 0, udf::chunk(fa::kAnchorL4, 6));
  udf::poolKeys(env, pool, installed, 2);
  env.tick(200);

  // Fill an empty bucket pair with eight rules on one chunk 0 value, so the ninth spills
  unsigned first = 100;
  while (!bucketEmpty(env.reference.current(), 0, first) || !bucketEmpty(env.reference.current(), 1, first + 1)) ++first;
  const unsigned crowded = place::gatheredFor(first, first + 1);
  std::vector<unsigned> spilled;
  for (unsigned i = 0; i < 9; ++i) {
    fa::Rule rule = ipv4(820 + i, 0, 0, uint32_t(i) << 16 | crowded, 0x00ff0000u | kChunk0);
    trace = insertWithKeys(env, pool, installed, rule);
    spilled.push_back(rule.number);
    if (i == 8) {
      env.check(trace.status == fa::kDone && trace.where == fa::InsertWhere::kTcam &&
                    trace.spill == fa::InsertCause::kBucketsFull,
                "scenario: rule %u should spill to the TCAM", rule.number);
    }
  }
  place::readBucket(env, 0, first);
  place::readBucket(env, 1, first + 1);
  place::checkTables(env, "spilled", spilled);

  // Modify and delete replicated, relocated and spilled rules under traffic
  const unsigned modified[] = {502, 505, 602, 702, 828, built.movers.front()};
  for (unsigned number : modified) env.check(place::modify(env, number, 40) == fa::kDone, "modify of rule %u", number);
  const unsigned deleted[] = {501, 504, 601, 701, 503, 827, incoming.number};
  for (unsigned number : deleted) {
    env.check(place::remove(env, number) == fa::kDone, "delete of rule %u", number);
    forget(installed, number);
  }
  env.check(place::remove(env, 501) == fa::kRuleNotFound, "second delete of rule 501 found a rule");
  place::checkTables(env, "modified and deleted", numbersOf(installed));
  for (unsigned number : deleted) place::readRule(env, number);
  pool.stop();

  // Counters of UDF rules against the model, read once every result is in
  const unsigned counted[] = {500, 502, 503, 505, 602, 700, 702, 828, built.movers.back()};
  for (unsigned number : counted) env.host.run(fa::cmd_read_counter(number, number % 2 == 0));
  env.progress("counters read after %llu results", (unsigned long long)env.results.checked());

  // Meter a replicated UDF rule: write the policer with no key in flight, then point the rule at it
  runDone(env, fa::cmd_write_policer(kPolicer, false, 4 * kOneByte, 16 * kOneByte, 12000, 30000));
  env.reference.applyPolicerCommands(env.reference.pushed(), env.cycle());
  fa::Action policed = action(true, kPolicedAction);
  policed.policer_en = true;
  policed.policer_idx = kPolicer;
  writeAction(env, kPolicedAction, policed);
  env.check(place::modify(env, 502, kPolicedAction) == fa::kDone, "modify of rule 502 to the policed action");
  uint64_t colors[4];
  for (unsigned color = 0; color < 4; ++color) colors[color] = env.results.colorCount(color);
  const fa::UdfConfig& config = env.reference.current().udf_config();
  std::vector<fa::Key> keys;
  const fa::Rule& metered = ruleNumbered(installed, 502);
  for (unsigned i = 0; i < 200; ++i) keys.push_back(udf::hit(rng, metered, config));
  sendKeys(env, keys, mac::fullRate());
  unsigned green = unsigned(env.results.colorCount(fa::kGreen) - colors[fa::kGreen]);
  unsigned red = unsigned(env.results.colorCount(fa::kRed) - colors[fa::kRed]);
  env.progress("policed rule 502: %u green and %u red of %zu keys", green, red, keys.size());
  env.check(green > 0 && red > 0, "scenario: the policer should give both green and red");
  env.host.run(fa::cmd_read_counter(502, true));
  env.finish();
}

}  // namespace tb
