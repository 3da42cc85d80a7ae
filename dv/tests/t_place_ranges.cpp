// Port ranges, range checkers and the prefix product limit

#include "place.h"

namespace tb {
namespace {

using place::insert;
using place::traceText;

fa::Rule portRule(unsigned number, uint32_t dst, uint16_t sportLow, uint16_t sportHigh,
                  uint16_t dportLow = 0, uint16_t dportHigh = 0xffff) {
  fa::Rule rule = place::ipv4Rule(number, 1 + number % 63, dst);
  rule.sport_low = sportLow;
  rule.sport_high = sportHigh;
  rule.dport_low = dportLow;
  rule.dport_high = dportHigh;
  return rule;
}

// Keys on both sides of each bound of the port and length ranges
std::vector<fa::Key> edgeKeys(Env& env, const fa::Rule& rule) {
  std::vector<fa::Key> keys = place::hitsOf(env, rule, 6);
  fa::Key base = keys.front();
  for (int delta : {-1, 0}) {
    fa::Key key = base;
    if (rule.sport_low + delta >= 0) {
      key.sport = uint16_t(rule.sport_low + delta);
      keys.push_back(key);
    }
    key = base;
    if (rule.sport_high - delta <= 0xffff) {
      key.sport = uint16_t(rule.sport_high - delta);
      keys.push_back(key);
    }
    key = base;
    if (rule.dport_low + delta >= 0) {
      key.dport = uint16_t(rule.dport_low + delta);
      keys.push_back(key);
    }
    key = base;
    if (rule.dport_high - delta <= 0xffff) {
      key.dport = uint16_t(rule.dport_high - delta);
      keys.push_back(key);
    }
    key = base;
    if (rule.frame_len_low + delta >= 0) {
      key.frame_len = uint16_t(rule.frame_len_low + delta);
      keys.push_back(key);
    }
    key = base;
    if (rule.frame_len_high - delta <= 0x3fff) {
      key.frame_len = uint16_t(rule.frame_len_high - delta);
      keys.push_back(key);
    }
  }
  return keys;
}

size_t prefixes(uint16_t low, uint16_t high) { return fa::expand_range(low, high).size(); }

struct Step {
  Env& env;
  place::KeyPool& keys;
  std::vector<unsigned> numbers;

  fa::InsertTrace operator()(const fa::Rule& rule, const char* what) {
    keys.add(edgeKeys(env, rule));
    fa::InsertTrace trace = insert(env, rule);
    env.progress("rule %u (%s): %s", rule.number, what, traceText(trace).c_str());
    numbers.push_back(rule.number);
    return trace;
  }
};

void setRangeLimit(Env& env, unsigned limit) {
  env.apb.write(reg::kRangeLimit, limit);
  env.check(env.apb.read(reg::kRangeLimit) == limit, "RANGE_LIMIT does not read back %u", limit);
}

}  // namespace

TB_TEST(t_place_ranges, 301) {
  env.startUp();
  place::writeActions(env);
  setupPartition(env, 0, fa::kIpv4, positionsFrom(kPosLane0));
  place::KeyPool keys(env);
  keys.start(KeyMode::kFull);
  Step step{env, keys, {}};
  const uint32_t net = 0x0a010000;

  // Check the prefix counts the steps rely on
  env.check(prefixes(0, 0xffff) == 1 && prefixes(1, 0xfffe) == 30,
            "scenario: 0-65535 and 1-65534 give %zu and %zu prefixes", prefixes(0, 0xffff),
            prefixes(1, 0xfffe));

  // Run a whole port range as one prefix without a checker
  fa::InsertTrace trace = step(portRule(100, net | 1, 0, 0xffff), "0-65535");
  env.check(trace.status == fa::kDone && trace.checkers.empty() && trace.combinations == 1 &&
                trace.copies == 1,
            "scenario: 0-65535 should need one copy and no checker");

  // Move 1-65534 to a checker, then share it
  trace = step(portRule(101, net | 2, 1, 0xfffe), "source 1-65534");
  env.check(trace.status == fa::kDone && trace.checkers == std::vector<unsigned>{0} &&
                trace.combinations == 1,
            "scenario: 1-65534 should take checker 0");
  trace = step(portRule(102, net | 3, 1, 0xfffe, 1, 0xfffe), "both ports 1-65534");
  env.check(trace.status == fa::kDone && trace.checkers == std::vector<unsigned>({0, 1}),
            "scenario: the source range should share checker 0 and the destination take 1");
  place::readRanges(env);

  // Take the remaining fourteen checkers with distinct ranges
  unsigned number = 103;
  for (unsigned k = 0; k < 12; ++k, ++number) {
    step(portRule(number, net | number, uint16_t(k + 2), uint16_t(0xfffd - k)), "distinct source");
  }
  step(portRule(number, net | number, 0, 0xffff, 1000, 60000), "distinct destination");
  ++number;
  fa::Rule length = portRule(number, net | number, 0, 0xffff);
  length.frame_len_low = 64;
  length.frame_len_high = 1518;
  trace = step(length, "frame length 64-1518");
  env.check(trace.status == fa::kDone && trace.checkers == std::vector<unsigned>{15},
            "scenario: the sixteenth checker should be 15");
  place::readRanges(env);
  place::checkTables(env, "sixteen checkers", step.numbers);

  // Refuse a seventeenth range and leave everything as it was
  fa::Rule refused = portRule(120, net | 120, 100, 50000);
  trace = step(refused, "seventeenth range");
  env.check(trace.status == fa::kNoRange, "scenario: a seventeenth range should give NO_RANGE");
  place::readRanges(env);
  place::checkTables(env, "after NO_RANGE", {120});

  // Share two full-table ranges, one of them the frame length
  fa::Rule shared = portRule(121, net | 121, 2, 0xfffd);
  shared.frame_len_low = 64;
  shared.frame_len_high = 1518;
  trace = step(shared, "shared source and length ranges");
  env.check(trace.status == fa::kDone && trace.checkers == std::vector<unsigned>({2, 15}),
            "scenario: checkers 2 and 15 should be shared");

  // Free one checker and ask for two, so the first one taken is given back
  env.check(place::remove(env, 101) == fa::kDone, "delete of rule 101 did not complete with DONE");
  env.check(place::remove(env, 104) == fa::kDone, "delete of rule 104 did not complete with DONE");
  place::readRanges(env);
  trace = step(portRule(122, net | 122, 3, 60001, 5, 60003), "two new ranges, one checker free");
  env.check(trace.status == fa::kNoRange, "scenario: two new ranges with one checker should fail");
  place::readRanges(env);
  trace = step(portRule(123, net | 123, 3, 60001), "one new range, one checker free");
  env.check(trace.status == fa::kDone && trace.checkers == std::vector<unsigned>{3},
            "scenario: the freed checker 3 should be taken");
  place::readRanges(env);

  // Release every checker by deleting the rules
  for (unsigned rule : step.numbers) {
    if (rule == 101 || rule == 104 || rule == 120 || rule == 122) continue;
    env.check(place::remove(env, rule) == fa::kDone, "delete of rule %u did not complete with DONE",
              rule);
  }
  place::readRanges(env);
  keys.stop();
  place::checkTables(env, "all deleted", step.numbers);
}

TB_TEST(t_place_range_limit, 302) {
  env.startUp();
  place::writeActions(env);
  setupPartition(env, 0, fa::kIpv4, positionsFrom(kPosLane0));
  place::KeyPool keys(env);
  keys.start(KeyMode::kFull);
  Step step{env, keys, {}};
  const uint32_t net = 0x0a020000;

  // Check ranges of 2 to 6 prefixes
  const uint16_t highs[7] = {0, 0, 49151, 57343, 61439, 63487, 64511};
  for (unsigned count = 2; count <= 6; ++count) {
    env.check(prefixes(0, highs[count]) == count, "scenario: 0-%u gives %zu prefixes, not %u",
              highs[count], prefixes(0, highs[count]), count);
  }

  // Move both ranges at limit 1, the larger first
  setRangeLimit(env, 1);
  fa::InsertTrace trace =
      step(portRule(200, net | 1, 0, highs[2], 0, highs[3]), "2 x 3 at limit 1");
  env.check(trace.status == fa::kDone && trace.checkers.size() == 2 && trace.combinations == 1,
            "scenario: 2 x 3 at limit 1 should put both ranges on checkers");
  trace = step(portRule(201, net | 2, 80, 80, 443, 443), "1 x 1 at limit 1");
  env.check(trace.status == fa::kDone && trace.checkers.empty() && trace.copies == 1,
            "scenario: 1 x 1 at limit 1 should need no checker");
  place::readRanges(env);

  // Keep products up to 8 at limit 8, and move the source range on a tie
  setRangeLimit(env, 8);
  trace = step(portRule(202, net | 3, 0, highs[2], 0, highs[3]), "2 x 3 at limit 8");
  env.check(trace.status == fa::kDone && trace.checkers.empty() && trace.copies == 6,
            "scenario: 2 x 3 at limit 8 should give six copies");
  trace = step(portRule(203, net | 4, 0, highs[2], 0, highs[5]), "2 x 5 at limit 8");
  env.check(trace.status == fa::kDone && trace.checkers.size() == 1 && trace.combinations == 2,
            "scenario: 2 x 5 at limit 8 should move the destination range");
  trace = step(portRule(204, net | 5, 0, highs[3], 0, highs[3]), "3 x 3 at limit 8");
  env.check(trace.status == fa::kDone && trace.checkers.size() == 1 && trace.combinations == 3,
            "scenario: 3 x 3 at limit 8 should move the source range");
  place::readRanges(env);

  // Raise the limit to 16 with a second partition that also gathers the top two bits of each
  // port. Sixteen combinations overflow their bucket pair in partition 0 and go to partition 1.
  Positions ports = positionsFrom(kPosLane0);
  ports[12] = kPosSport + 14;
  ports[13] = kPosSport + 15;
  ports[14] = kPosSport + 16 + 14;
  ports[15] = kPosSport + 16 + 15;
  setupPartition(env, 1, fa::kIpv4, ports);
  setRangeLimit(env, 16);
  trace = step(portRule(205, net | 6, 0, highs[4], 0, highs[4]), "4 x 4 at limit 16");
  env.check(trace.status == fa::kDone && trace.checkers.empty() && trace.combinations == 16 &&
                trace.where == fa::InsertWhere::kPartition && trace.partition == 1 &&
                trace.copies == 25 && trace.partitions_failed == std::vector<unsigned>{0},
            "scenario: 4 x 4 at limit 16 should give 25 copies in partition 1");
  trace = step(portRule(206, net | 7, 0, highs[3], 0, highs[6]), "3 x 6 at limit 16");
  env.check(trace.status == fa::kDone && trace.checkers.size() == 1 && trace.combinations == 3,
            "scenario: 3 x 6 at limit 16 should move the destination range");
  trace = step(portRule(207, net | 8, 0, highs[6], 0, highs[6]), "6 x 6 at limit 16");
  env.check(trace.status == fa::kDone && trace.checkers.size() == 1 && trace.combinations == 6,
            "scenario: 6 x 6 at limit 16 should move the source range");
  place::readRanges(env);

  // Refuse limits outside 1 to 16
  env.apb.writeError(reg::kRangeLimit, 0);
  env.apb.writeError(reg::kRangeLimit, 17);
  env.check(env.apb.read(reg::kRangeLimit) == 16, "RANGE_LIMIT changed by a refused write");

  keys.stop();
  place::checkTables(env, "range limits", step.numbers);
}

TB_TEST(t_place_count_max, 315) {
  env.startUp();
  place::writeActions(env);
  setupPartition(env, 0, fa::kIpv4, positionsFrom(kPosLane0));
  place::KeyPool keys(env);
  keys.start(KeyMode::kFull);
  Step step{env, keys, {}};
  const uint32_t net = 0x0a030000;
  const unsigned largest = 0x3fff;

  // Preset checker 0 at the largest count with the range that the rules use
  env.host.push(fa::cmd_raw_range_write(0, {fa::kRangeSport, 1, 65534, largest}));
  env.host.drain();
  place::readRanges(env);
  fa::InsertTrace trace = step(portRule(130, net | 1, 1, 65534), "equal to a checker at the largest count");
  env.check(trace.status == fa::kDone && trace.checkers == std::vector<unsigned>{1},
            "scenario: a checker at the largest count should not be shared");
  place::readRanges(env);

  // Take checker 0 one below the largest count, so that the next rule shares it
  env.host.push(fa::cmd_raw_range_write(0, {fa::kRangeSport, 1, 65534, largest - 1}));
  env.host.drain();
  trace = step(portRule(131, net | 2, 1, 65534), "equal to a checker one below the largest count");
  env.check(trace.status == fa::kDone && trace.checkers == std::vector<unsigned>{0},
            "scenario: a checker one below the largest count should be shared");
  place::readRanges(env);

  // Release both rules and read the counts back
  for (unsigned rule : step.numbers) {
    env.check(place::remove(env, rule) == fa::kDone, "delete of rule %u did not complete with DONE",
              rule);
  }
  place::readRanges(env);
  keys.stop();
  place::checkTables(env, "largest count", step.numbers);
}

TB_TEST(t_place_counter_clear, 316) {
  env.startUp();
  place::writeActions(env);
  setupPartition(env, 0, fa::kIpv4, positionsFrom(kPosLane0));

  // Preset the pair of a rule number before its insert
  fa::Completion written = env.host.run(fa::cmd_raw_cnt_write(140, 1000, 64000, true, true));
  env.check(written.status == fa::kDone, "RAW_CNT_WRITE completed with %s",
            fa::status_name(written.status));
  fa::Completion before = env.host.run(fa::cmd_read_counter(140, false));
  env.check(before.data[0] == 1000 && before.data[2] == 64000 && before.sat_packets,
            "preset pair of rule 140 does not read back");

  // Insert the rule and read the pair, which the insert must have cleared with its flags
  fa::InsertTrace trace = insert(env, portRule(140, 0x0a040001, 0, 0xffff));
  env.progress("rule 140: %s", traceText(trace).c_str());
  env.check(trace.status == fa::kDone, "scenario: rule 140 should be inserted");
  fa::Completion after = env.host.run(fa::cmd_read_counter(140, false));
  env.check(after.data[0] == 0 && after.data[1] == 0 && after.data[2] == 0 && after.data[3] == 0 &&
                !after.sat_packets && !after.sat_bytes,
            "pair of rule 140 is not zero after its insert");

  // Delete it and check that the pair stays readable
  fa::Completion preset = env.host.run(fa::cmd_raw_cnt_write(140, 5, 320, false, false));
  env.check(preset.status == fa::kDone, "second RAW_CNT_WRITE completed with %s",
            fa::status_name(preset.status));
  env.check(place::remove(env, 140) == fa::kDone, "delete of rule 140 did not complete with DONE");
  fa::Completion kept = env.host.run(fa::cmd_read_counter(140, false));
  env.check(kept.data[0] == 5 && kept.data[2] == 320, "pair of rule 140 changed by its delete");
  place::checkTables(env, "counter clear", {140});
}

}  // namespace tb
