// Wildcard copies and the choice of partition

#include "place.h"

namespace tb {
namespace {

using place::traceText;

struct Inserter {
  Env& env;
  place::KeyPool& keys;
  std::vector<unsigned> numbers;

  fa::InsertTrace operator()(const fa::Rule& rule, const char* what) {
    keys.add(place::hitsOf(env, rule, 12));
    keys.add(place::missesOf(env, rule, 4));
    fa::InsertTrace trace = place::insert(env, rule);
    env.progress("rule %u (%s): %s", rule.number, what, traceText(trace).c_str());
    numbers.push_back(rule.number);
    return trace;
  }
};

fa::Rule addressRule(unsigned number, uint32_t dst, unsigned dstLen, uint32_t src,
                     unsigned srcLen) {
  fa::Rule rule = place::ipv4Rule(number, 1 + number % 63, dst, dstLen);
  rule.src = ipv4(src);
  rule.src_len = srcLen;
  return rule;
}

// Check that the model places the rule where the step intends
void expectPlaced(Env& env, const fa::InsertTrace& trace, fa::InsertWhere where,
                  unsigned partition, unsigned copies) {
  bool same = trace.status == fa::kDone && trace.where == where &&
              (where != fa::InsertWhere::kPartition || trace.partition == partition) &&
              trace.copies == copies;
  env.check(same, "scenario: expected %u copies in %s %u", copies, fa::where_name(where),
            partition);
}

// Source and destination low 16 bits of an IPv6 rule, both exact
fa::Rule ipv6PortRule(unsigned number, uint64_t tag, uint16_t sportLow, uint16_t sportHigh) {
  fa::Rule rule =
      place::ipv6Rule(number, 1 + number % 63, word128(0x20010db8aa000000ull, tag), 128);
  rule.dst = word128(0x20010db8bb000000ull, tag * 3);
  rule.dst_len = 128;
  rule.sport_low = sportLow;
  rule.sport_high = sportHigh;
  return rule;
}

}  // namespace

TB_TEST(t_place_wildcards, 303) {
  env.startUp();
  place::writeActions(env);

  // Gather the top destination bits in partition 0, the top source bits in 1, the source port
  // in 2 and the low IPv6 source bits in 3
  setupPartition(env, 0, fa::kIpv4, positionsFrom(16));
  setupPartition(env, 1, fa::kIpv4, positionsFrom(48));
  setupPartition(env, 2, fa::kIpv4, positionsFrom(kPosSport));
  setupPartition(env, 3, fa::kIpv6, positionsFrom(kPosLane0));
  place::KeyPool keys(env);
  keys.start(KeyMode::kFull);
  Inserter step{env, keys, {}};

  // Place 1, 2 and 4 copies for 0, 1 and 2 wildcards
  fa::InsertTrace trace = step(addressRule(300, 0x0a141e28, 32, 0, 0), "no wildcard");
  expectPlaced(env, trace, fa::InsertWhere::kPartition, 0, 1);
  trace = step(addressRule(301, 0x0a161e28, 15, 0, 0), "one wildcard");
  expectPlaced(env, trace, fa::InsertWhere::kPartition, 0, 2);
  trace = step(addressRule(302, 0x0a181e28, 14, 0, 0), "two wildcards");
  expectPlaced(env, trace, fa::InsertWhere::kPartition, 0, 4);

  // Send three wildcards on to partition 1, or to the TCAM
  trace = step(addressRule(303, 0x0a200000, 13, 0xc0a80101, 32), "three wildcards, exact source");
  expectPlaced(env, trace, fa::InsertWhere::kPartition, 1, 1);
  trace = step(addressRule(304, 0x0a280000, 13, 0xc0aa0101, 15), "three wildcards, source /15");
  expectPlaced(env, trace, fa::InsertWhere::kPartition, 1, 2);
  trace = step(addressRule(305, 0x0a300000, 13, 0xc0ac0101, 14), "three wildcards, source /14");
  expectPlaced(env, trace, fa::InsertWhere::kPartition, 1, 4);
  trace = step(addressRule(306, 0x0a380000, 13, 0xc0b00101, 13), "three wildcards in both");
  expectPlaced(env, trace, fa::InsertWhere::kTcam, 0, 1);

  // Pick the fewest copies, then the least occupancy
  trace = step(addressRule(307, 0x0a3a1e28, 15, 0xc0b20101, 32), "2 copies in 0, 1 in 1");
  expectPlaced(env, trace, fa::InsertWhere::kPartition, 1, 1);
  trace = step(addressRule(308, 0x0a3c1e28, 32, 0xc0b40101, 32), "1 copy in 0 and in 1");
  expectPlaced(env, trace, fa::InsertWhere::kPartition, 0, 1);

  // Copy source port prefixes, where a /14 has two wildcards
  fa::Rule port = addressRule(310, 0x0a400000, 13, 0, 0);
  port.sport_low = 0x1234;
  port.sport_high = 0x1237;
  trace = step(port, "source port /14");
  expectPlaced(env, trace, fa::InsertWhere::kPartition, 2, 4);
  port = addressRule(311, 0x0a480000, 13, 0, 0);
  port.sport_low = 0x1234;
  port.sport_high = 0x1238;
  trace = step(port, "source ports /14 and /16");
  expectPlaced(env, trace, fa::InsertWhere::kPartition, 2, 5);

  // Place IPv6 pairs, and a TCAM pair for three wildcards
  fa::Rule wide =
      place::ipv6Rule(320, 20, word128(0x20010db800010000ull, 0x1234567800009abcull), 126);
  trace = step(wide, "IPv6 two wildcards");
  expectPlaced(env, trace, fa::InsertWhere::kPartition, 3, 4);
  wide = place::ipv6Rule(321, 21, word128(0x20010db800020000ull, 0x1234567800009ab8ull), 125);
  trace = step(wide, "IPv6 three wildcards");
  expectPlaced(env, trace, fa::InsertWhere::kTcam, 0, 1);

  // Read back every copy
  place::checkTables(env, "copies placed", step.numbers);

  // Delete every other rule
  for (size_t i = 0; i < step.numbers.size(); i += 2) {
    env.check(place::remove(env, step.numbers[i]) == fa::kDone, "delete of rule %u failed",
              step.numbers[i]);
  }
  place::checkTables(env, "half deleted", step.numbers);
  keys.stop();
}

TB_TEST(t_place_v6_ports, 304) {
  env.startUp();
  place::writeActions(env);

  // Set up two IPv6 partitions on the low address bits, none on the ports
  setupPartition(env, 0, fa::kIpv6, positionsFrom(kPosLane0));
  setupPartition(env, 1, fa::kIpv6, positionsFrom(128));
  place::KeyPool keys(env);
  keys.start(KeyMode::kFull);
  Inserter step{env, keys, {}};

  // Overflow the bucket pair with six port prefixes in both partitions
  fa::Rule ports = ipv6PortRule(400, 0x4001, 1024, 0xffff);
  std::vector<fa::Key> edges = place::hitsOf(env, ports, 4);
  for (uint16_t sport : {1023, 1024, 2047, 2048, 0xfffe, 0xffff}) {
    fa::Key key = edges.front();
    key.sport = sport;
    edges.push_back(key);
  }
  keys.add(edges);
  fa::InsertTrace trace = step(ports, "source 1024-65535");
  expectPlaced(env, trace, fa::InsertWhere::kPartition, 0, 1);
  env.check(trace.retried && trace.checkers.size() == 1 && trace.partitions_failed.size() == 2,
            "scenario: both partitions should fail, then the range move to a checker");
  place::readRanges(env);
  place::checkTables(env, "after the retry", step.numbers);

  // Share the checker in a second retry
  trace = step(ipv6PortRule(401, 0x4002, 1024, 0xffff), "shared 1024-65535");
  env.check(trace.status == fa::kDone && trace.retried && trace.checkers.size() == 1,
            "scenario: the retry should share the checker");

  // Take every other checker with IPv4 rules, which go to the TCAM
  for (unsigned k = 0; k < 15; ++k) {
    fa::Rule filler = place::ipv4Rule(402 + k, 1 + k, 0x0a500000 | k << 8, 24);
    filler.dport_low = uint16_t(2 + k);
    filler.dport_high = uint16_t(0xfff0 - k);
    step(filler, "checker filler");
  }
  place::readRanges(env);

  // Skip the retry with no checker left, so five TCAM pairs are taken
  trace = step(ipv6PortRule(420, 0x4003, 2048, 0xffff), "source 2048-65535, no checker free");
  env.check(trace.status == fa::kDone && !trace.retried && trace.where == fa::InsertWhere::kTcam &&
                trace.copies == 5 && trace.checkers.empty(),
            "scenario: the retry should be skipped and five TCAM pairs taken");
  place::readRanges(env);
  keys.stop();
  place::checkTables(env, "ports placed", step.numbers);
}

}  // namespace tb
