// MAC rule placement, shared checkers, relocation, delete and modify action

#include <algorithm>

#include "chain.h"
#include "mac.h"
#include "place.h"

namespace tb {
namespace {

using place::traceText;

void setRangeLimit(Env& env, unsigned limit) {
  env.apb.write(reg::kRangeLimit, limit);
  env.check(env.apb.read(reg::kRangeLimit) == limit, "RANGE_LIMIT does not read back %u", limit);
}

fa::Rule withEthertype(fa::Rule rule, uint16_t low, uint16_t high) {
  rule.sport_low = low;
  rule.sport_high = high;
  return rule;
}

std::vector<fa::Key> keysOf(Env& env, const std::vector<fa::Rule>& rules, unsigned hits,
                            unsigned misses = 2) {
  return mac::keysFor(env.rng(), rules, hits, misses);
}

// Insert with the key pool running: the rule's own keys join the pool first
struct Step {
  Env& env;
  place::KeyPool& keys;
  std::vector<unsigned> numbers;

  fa::InsertTrace operator()(const fa::Rule& rule, const char* what) {
    std::vector<fa::Key> some = keysOf(env, {rule}, 6, 3);
    if (rule.profile == fa::kMac) {
      std::vector<fa::Key> bounds = mac::boundaryKeys(env.rng(), rule);
      some.insert(some.end(), bounds.begin(), bounds.end());
    }
    keys.add(some);
    fa::InsertTrace trace = place::insert(env, rule);
    env.progress("%s rule %u (%s): %s", mac::profileName(rule.profile), rule.number, what,
                 traceText(trace).c_str());
    numbers.push_back(rule.number);
    return trace;
  }
};

// Reference count of a checker as RAW_RANGE_READ shows it
unsigned checkerCount(Env& env, unsigned checker) {
  fa::Completion completion = env.host.run(fa::cmd_raw_range_read(checker));
  return (completion.data[1] >> 16) & 0x3fff;
}

void expectCount(Env& env, unsigned checker, unsigned expected, const char* what) {
  unsigned seen = checkerCount(env, checker);
  env.check(seen == expected, "%s: checker %u counts %u, expected %u", what, checker, seen,
            expected);
}

fa::InsertTrace trial(const fa::Model& model, const fa::Rule& rule) {
  fa::Model copy = model;
  copy.execute(fa::cmd_insert(rule));
  return copy.last_insert();
}

void startMac(Env& env) {
  env.startUp();
  mac::writeActions(env);
  setupPartition(env, 0, fa::kMac, positionsFrom(kPosMacDst));
}

}  // namespace

TB_TEST(t_mac_place_ranges, 1403) {
  startMac(env);
  setupPartition(env, 1, fa::kIpv4, positionsFrom(kPosLane0));
  place::KeyPool keys(env);
  keys.start(KeyMode::kFull);
  Step step{env, keys, {}};
  const uint64_t host = 0x0000c0ffee00ull;

  // Expand an EtherType range into prefixes, one copy for each
  fa::Rule rule = withEthertype(mac::macRule(400, 11, 0, 0, host | 1, 48), 0x0800, 0x0806);
  fa::InsertTrace trace = step(rule, "EtherType 0x0800-0x0806");
  env.check(trace.status == fa::kDone && trace.combinations == 3 && trace.copies == 3 &&
                trace.checkers.empty(),
            "scenario: 0x0800-0x0806 should give three prefixes and three copies");
  rule = withEthertype(mac::macRule(401, 12, 0, 0, host | 2, 48), 0x0600, 0xffff);
  trace = step(rule, "EtherType 0x0600-0xffff at limit 8");
  env.check(trace.status == fa::kDone && trace.combinations == 6 && trace.checkers.empty(),
            "scenario: 0x0600-0xffff at limit 8 should give six prefixes");

  // Move the EtherType to a checker above RANGE_LIMIT
  setRangeLimit(env, 4);
  rule = withEthertype(mac::macRule(402, 13, 0, 0, host | 3, 48), 0x0600, 0xffff);
  trace = step(rule, "EtherType 0x0600-0xffff at limit 4");
  env.check(trace.status == fa::kDone && trace.combinations == 1 && trace.checkers.size() == 1,
            "scenario: 0x0600-0xffff at limit 4 should take a checker");
  setRangeLimit(env, 8);
  rule = withEthertype(mac::macRule(403, 14, 0, 0, host | 4, 48), 1, 0xfffe);
  trace = step(rule, "EtherType 1-65534");
  env.check(trace.status == fa::kDone && trace.combinations == 1 && trace.checkers.size() == 1,
            "scenario: 1-65534 should take a checker");
  place::readRanges(env);
  place::checkTables(env, "EtherType ranges", step.numbers);

  // Share one checker between an IPv4 source port range, a MAC EtherType range and an IPv6
  // source port range, then release it with the IP rules first
  const uint16_t low = 0x0701;
  const uint16_t high = 0x9000;
  fa::Rule ipv4 = place::ipv4Rule(410, 20, 0x0a700001, 32);
  ipv4.sport_low = low;
  ipv4.sport_high = high;
  fa::Rule macRule = withEthertype(mac::macRule(411, 21, 0, 0, host | 5, 48), low, high);
  fa::Rule ipv6 = place::ipv6Rule(412, 22, word128(0x20010db800000000ull, 1), 128);
  ipv6.sport_low = low;
  ipv6.sport_high = high;
  trace = step(ipv4, "IPv4 source ports 0x0701-0x9000");
  env.check(trace.status == fa::kDone && trace.checkers.size() == 1,
            "scenario: the IPv4 range should take a checker");
  const unsigned shared = trace.checkers.empty() ? 0 : trace.checkers[0];
  trace = step(macRule, "EtherType 0x0701-0x9000");
  env.check(trace.status == fa::kDone && trace.checkers == std::vector<unsigned>{shared},
            "scenario: the EtherType range should share checker %u", shared);
  trace = step(ipv6, "IPv6 source ports 0x0701-0x9000");
  env.check(trace.status == fa::kDone && trace.checkers == std::vector<unsigned>{shared},
            "scenario: the IPv6 range should share checker %u", shared);
  expectCount(env, shared, 3, "three profiles on one checker");
  env.check(place::remove(env, 410) == fa::kDone, "delete of rule 410 did not complete with DONE");
  expectCount(env, shared, 2, "IPv4 rule deleted");
  env.check(place::remove(env, 412) == fa::kDone, "delete of rule 412 did not complete with DONE");
  expectCount(env, shared, 1, "IPv6 rule deleted");
  place::checkTables(env, "only the MAC rule on the checker", {410, 411, 412});
  env.check(place::remove(env, 411) == fa::kDone, "delete of rule 411 did not complete with DONE");
  expectCount(env, shared, 0, "MAC rule deleted");
  place::readRanges(env);

  // Share it again with the MAC rule first, and release it with the MAC rule first
  trace = step(macRule, "EtherType 0x0701-0x9000 again");
  env.check(trace.status == fa::kDone && trace.checkers.size() == 1,
            "scenario: the EtherType range should take a checker");
  const unsigned again = trace.checkers.empty() ? 0 : trace.checkers[0];
  trace = step(ipv4, "IPv4 source ports 0x0701-0x9000 again");
  env.check(trace.status == fa::kDone && trace.checkers == std::vector<unsigned>{again},
            "scenario: the IPv4 range should share checker %u", again);
  expectCount(env, again, 2, "MAC and IPv4 rules on one checker");
  env.check(place::remove(env, 411) == fa::kDone, "delete of rule 411 did not complete with DONE");
  expectCount(env, again, 1, "MAC rule deleted first");
  place::checkTables(env, "only the IPv4 rule on the checker", {410, 411});
  env.check(place::remove(env, 410) == fa::kDone, "delete of rule 410 did not complete with DONE");
  expectCount(env, again, 0, "IPv4 rule deleted last");
  place::readRanges(env);

  keys.stop();
  place::checkTables(env, "EtherType checkers", step.numbers);
}

TB_TEST(t_mac_place_wildcards, 1404) {
  env.startUp();
  mac::writeActions(env);

  // Partition 0 gathers 14 destination bits and the two low EtherType bits, partition 1 13
  // source bits and the three PCP bits
  Positions first = positionsFrom(kPosMacDst);
  first[14] = kPosEthertype;
  first[15] = kPosEthertype + 1;
  Positions second = positionsFrom(kPosMacSrc);
  for (unsigned i = 0; i < 3; ++i) second[13 + i] = uint16_t(kPosPcp + i);
  setupPartition(env, 0, fa::kMac, first);
  setupPartition(env, 1, fa::kMac, second);
  place::KeyPool keys(env);
  keys.start(KeyMode::kFull);
  Step step{env, keys, {}};
  Rng& rng = env.rng();
  auto mac48 = [&rng]() { return rng.next() & mac::kMacMask; };

  struct Case {
    const char* what;
    unsigned srcLen;
    unsigned dstLen;
    uint16_t low;
    uint16_t high;
    unsigned pcpMask;
    unsigned copies;
    fa::InsertWhere where;
    unsigned partition;
  };
  const Case cases[] = {
      {"no wildcard", 0, 48, 0x0800, 0x0800, 0, 1, fa::InsertWhere::kPartition, 0},
      {"destination /47", 0, 47, 0x0800, 0x0800, 0, 2, fa::InsertWhere::kPartition, 0},
      {"EtherType /14", 0, 48, 0x8100, 0x8103, 0, 4, fa::InsertWhere::kPartition, 0},
      {"destination /47 and EtherType /15", 0, 47, 0x8100, 0x8101, 0, 4,
       fa::InsertWhere::kPartition, 0},
      {"PCP bit 2 wildcard", 48, 0, 0x88cc, 0x88cc, 3, 2, fa::InsertWhere::kPartition, 1},
      {"PCP wildcard, source /47", 47, 0, 0x88cc, 0x88cc, 4, 1, fa::InsertWhere::kTcam, 0},
      {"three wildcards in 0, none in 1", 48, 46, 0x8100, 0x8101, 7, 1,
       fa::InsertWhere::kPartition, 1},
      {"one copy in 0, two in 1", 48, 48, 0x0800, 0x0800, 3, 1, fa::InsertWhere::kPartition, 0},
      {"two copies in 0, one in 1", 48, 47, 0x0800, 0x0800, 7, 1, fa::InsertWhere::kPartition,
       1},
      {"one copy in each, 1 less occupied", 48, 48, 0x0800, 0x0800, 7, 1,
       fa::InsertWhere::kPartition, 1},
      {"PCP any, wildcards only in 1", 48, 48, 0x0800, 0x0800, 0, 1, fa::InsertWhere::kPartition,
       0},
  };
  unsigned number = 500;
  for (const Case& item : cases) {
    fa::Rule rule = mac::macRule(number, 1 + number % 63, mac48(), item.srcLen, mac48(), item.dstLen);
    rule = withEthertype(rule, item.low, item.high);
    rule.dscp = uint8_t(rng.below(8));
    rule.dscp_mask = uint8_t(item.pcpMask);
    fa::InsertTrace trace = step(rule, item.what);
    bool copiesRight = item.where == fa::InsertWhere::kTcam || trace.copies == item.copies;
    env.check(trace.status == fa::kDone && trace.where == item.where && copiesRight &&
                  (item.where == fa::InsertWhere::kTcam || trace.partition == item.partition),
              "scenario: %s should give %u copies in %s %u", item.what, item.copies,
              fa::where_name(item.where), item.partition);
    ++number;
  }
  place::checkTables(env, "MAC wildcards", step.numbers);
  for (unsigned rule : step.numbers) mac::readRuleWithLinks(env, rule);
  keys.stop();
}

TB_TEST(t_mac_place_moves, 1405) {
  using namespace chain;
  startMac(env);
  place::KeyPool keys(env);
  keys.start(KeyMode::kGaps);

  // Build the four-move chain of MAC residents, and a full bucket pair whose residents all
  // lead back to it
  place::Layout layout(env, 0, fa::kMac, kAnchor, kAnchor);
  Chain built = buildChain(layout, false);
  const unsigned fullA = 100;
  const unsigned fullB = 101;
  for (unsigned i = 0; i < 8; ++i) layout.insert(layout.rule(700 + i, fullA, fullB, 1 + i));
  fa::Rule incoming = layout.rule(10, kA0, kB0, 33);
  fa::InsertTrace expected = trial(layout.model(), incoming);
  std::vector<unsigned> moved;
  for (const fa::Move& move : expected.moves) moved.push_back(move.rule);
  std::sort(moved.begin(), moved.end());
  std::vector<unsigned> movers = built.movers;
  std::sort(movers.begin(), movers.end());
  env.progress("chain built on the model: %s", traceText(expected).c_str());
  env.check(expected.status == fa::kDone && expected.max_moves == 4 && expected.total_moves == 4 &&
                moved == movers,
            "scenario: the new copy should move the four leading MAC residents");

  // Replay it and insert at full rate with keys on every rule
  keys.set(keysOf(env, layout.rules(), 4));
  layout.replay(env, "four MAC moves");
  readChain(env, 0);
  keys.add(keysOf(env, {incoming}, 8));
  keys.start(KeyMode::kFull);
  fa::InsertTrace trace = place::insert(env, incoming);
  env.progress("rule %u: %s", incoming.number, traceText(trace).c_str());
  std::vector<unsigned> numbers;
  for (const fa::Rule& rule : layout.rules()) numbers.push_back(rule.number);
  numbers.push_back(incoming.number);
  place::checkTables(env, "after four MAC moves", numbers);
  readChain(env, 0);
  for (unsigned rule : movers) mac::readRuleWithLinks(env, rule);

  // Spill the next rule of the full pair to the TCAM
  fa::Rule spill = layout.rule(11, fullA, fullB, 34);
  spill.src = mac::macWord(0x0000aabbcc00ull);
  spill.src_len = 40;
  expected = trial(env.reference.current(), spill);
  env.check(expected.status == fa::kDone && expected.where == fa::InsertWhere::kTcam &&
                expected.spill == fa::InsertCause::kBucketsFull,
            "scenario: rule 11 should spill to the TCAM with its buckets full");
  keys.add(keysOf(env, {spill}, 8));
  trace = place::insert(env, spill);
  env.progress("rule %u: %s", spill.number, traceText(trace).c_str());
  numbers.push_back(spill.number);
  mac::readRuleWithLinks(env, spill.number);

  // Fill the TCAM with MAC rules that no partition takes
  keys.start(KeyMode::kGaps);
  unsigned free = fa::kNumTcamEntries - env.reference.current().tcam_occupancy();
  for (unsigned i = 0; i < free; ++i) {
    fa::Rule filler = mac::macRule(5000 + i, 1 + i % 63, 0, 0, uint64_t(0x1000 + i) << 32, 20);
    while (env.reference.pushed() - env.reference.popped() >= kQueueDepth / 2) env.host.poll();
    env.host.push(fa::cmd_insert(filler));
  }
  env.host.drain();
  env.progress("TCAM filled with %u MAC rules", free);
  env.host.checkOccupancy("TCAM full");

  // Refuse a rule with TABLE_FULL; it gives back its checker and changes nothing
  fa::Rule refused = withEthertype(layout.rule(12, fullA, fullB, 35), 1, 0xfffe);
  expected = trial(env.reference.current(), refused);
  env.check(expected.status == fa::kTableFull, "scenario: rule 12 should find the table full");
  std::vector<fa::Command> reads;
  for (unsigned entry = 0; entry < fa::kNumTcamEntries; entry += 9) {
    for (unsigned word = 0; word < fa::kTcamWords; ++word) reads.push_back(fa::cmd_raw_tcam_read(entry, word));
  }
  for (unsigned checker = 0; checker < fa::kNumRanges; ++checker) {
    reads.push_back(fa::cmd_raw_range_read(checker));
  }
  reads.push_back(fa::cmd_raw_dir_read(refused.number));
  std::vector<fa::Completion> before;
  for (const fa::Command& read : reads) before.push_back(env.host.run(read));
  keys.add(keysOf(env, {refused}, 8));
  keys.start(KeyMode::kFull);
  trace = place::insert(env, refused);
  env.progress("rule %u: %s", refused.number, traceText(trace).c_str());
  env.check(trace.status == fa::kTableFull, "rule 12 completed with %s, expected TABLE_FULL",
            fa::status_name(trace.status));
  unsigned changed = 0;
  for (size_t i = 0; i < reads.size(); ++i) {
    fa::Completion after = env.host.run(reads[i]);
    changed += after.data != before[i].data;
  }
  env.check(changed == 0, "%u raw reads changed across the refused insert", changed);
  keys.stop();
  place::readRanges(env);
  place::checkTables(env, "after TABLE_FULL", {refused.number, incoming.number, spill.number});
  readChain(env, 0);
}

TB_TEST(t_mac_delete_modify, 1406) {
  startMac(env);
  setupPartition(env, 1, fa::kMac, positionsFrom(kPosMacSrc));
  setupPartition(env, 2, fa::kIpv4, positionsFrom(kPosLane0));
  place::KeyPool keys(env);
  keys.start(KeyMode::kFull);
  Step step{env, keys, {}};

  // Rules of several copies in the banks and in the TCAM, and one IPv4 rule
  std::vector<fa::Rule> rules = {
      withEthertype(mac::macRule(600, 1, 0, 0, 0x00163e000001ull, 48), 0x0800, 0x0806),
      mac::macRule(601, 2, 0x00163e001000ull, 46, 0, 0),
      withEthertype(mac::macRule(602, 3, 0x00163e002000ull, 24, 0x00163e002000ull, 24), 0x88a8, 0x88b5),
      mac::macRule(603, 4, 0, 0, 0x00163e000004ull, 48),
      place::ipv4Rule(604, 5, 0x0a600004, 32),
  };
  rules[1].dscp = 6;
  rules[1].dscp_mask = 6;
  rules[3].vlan_any = false;
  rules[3].vlan = 42;
  rules[3].in_port = 9;
  rules[3].in_port_mask = 0x3f;
  for (const fa::Rule& rule : rules) {
    fa::InsertTrace trace = step(rule, "initial");
    env.check(trace.status == fa::kDone, "scenario: rule %u should be inserted", rule.number);
  }
  env.check(!env.reference.current().copies_of(602).empty() &&
                env.reference.current().copies_of(602)[0].tcam,
            "scenario: rule 602 should sit in the TCAM");
  for (unsigned rule : step.numbers) mac::readRuleWithLinks(env, rule);

  // Modify the action of every rule while keys hit them
  unsigned index = 40;
  for (unsigned rule : step.numbers) {
    env.check(place::modify(env, rule, index) == fa::kDone,
              "modify action of rule %u did not complete with DONE", rule);
    mac::readRuleWithLinks(env, rule);
    ++index;
  }

  // Delete the MAC rules, then read their directory entries and former copies
  for (unsigned rule : {600u, 602u, 601u}) {
    std::vector<fa::CopyAddr> copies = env.reference.current().copies_of(rule);
    env.check(place::remove(env, rule) == fa::kDone, "delete of rule %u did not complete with DONE",
              rule);
    env.host.run(fa::cmd_raw_dir_read(rule));
    for (const fa::CopyAddr& copy : copies) {
      for (unsigned word = 0; word < (copy.tcam ? fa::kTcamWords : 3u); ++word) {
        env.host.push(copy.tcam ? fa::cmd_raw_tcam_read(copy.addr, word)
                                : fa::cmd_raw_slot_read(copy.addr, word));
      }
      env.host.drain();
    }
  }
  env.host.checkOccupancy("MAC rules deleted");
  env.check(place::remove(env, 600) == fa::kRuleNotFound, "second delete of rule 600 should find no rule");
  env.check(place::modify(env, 602, 50) == fa::kRuleNotFound,
            "modify action of deleted rule 602 should find no rule");

  // Insert them again, as the model places them now
  for (const fa::Rule& rule : {rules[0], rules[2]}) step(rule, "again");
  mac::readRuleWithLinks(env, 600);
  mac::readRuleWithLinks(env, 602);

  // A MAC copy rewritten as kind 0 and an IPv4 copy rewritten as kind 3 are not copies of their
  // rules, so delete and modify action stop at them
  keys.stop();
  unsigned macCopy = env.reference.current().copies_of(603).at(0).addr;
  fa::Slot image = fa::Slot::unpack(env.reference.current().slot_data(macCopy));
  image.kind = fa::kKindIpv4;
  pushSlot(env, macCopy, image);
  unsigned ipv4Copy = env.reference.current().copies_of(604).at(0).addr;
  image = fa::Slot::unpack(env.reference.current().slot_data(ipv4Copy));
  image.kind = fa::kKindMac;
  pushSlot(env, ipv4Copy, image);
  env.host.drain();
  keys.start(KeyMode::kFull);
  for (unsigned rule : {603u, 604u}) {
    fa::Completion modified = env.host.run(fa::cmd_modify_action(rule, 60));
    fa::Completion deleted = env.host.run(fa::cmd_delete(rule));
    env.check(modified.status == fa::kEcc && deleted.status == fa::kEcc &&
                  ((modified.data[0] >> 16) & 3) == fa::kErrMismatch &&
                  ((deleted.data[0] >> 16) & 3) == fa::kErrMismatch,
              "rule %u with a copy of the wrong kind: modify action %s, delete %s, expected ECC "
              "with kind MISMATCH",
              rule, fa::status_name(modified.status), fa::status_name(deleted.status));
    mac::readRuleWithLinks(env, rule);
  }
  keys.stop();
  place::checkTables(env, "delete and modify action", step.numbers);
}

}  // namespace tb
