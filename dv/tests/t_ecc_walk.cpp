// ECC directory and link tests

#include "ecc.h"

namespace tb {
namespace {

constexpr unsigned kDirWordBits = fa::kDirWordW;
constexpr unsigned kLinkWordBits = fa::kLinkWordW;

// One flipped bit in a rule's directory entry and in the link word of each of its copies
void flipRuleWords(Env& env, unsigned rule) {
  ecc::flipDirectoryBits(env, rule, {env.rng().below(kDirWordBits)});
  for (const fa::CopyAddr& copy : env.reference.current().copies_of(rule)) {
    if (!copy.tcam) ecc::flipLinkBits(env, copy.addr, {env.rng().below(kLinkWordBits)});
  }
  env.progress("rule %u: one bit flipped in its directory entry and in each link word", rule);
}

std::vector<fa::Key> hitsOfAll(Env& env, const std::vector<fa::Rule>& rules, unsigned each) {
  std::vector<fa::Key> keys;
  for (const fa::Rule& rule : rules) {
    std::vector<fa::Key> some = place::hitsOf(env, rule, each);
    keys.insert(keys.end(), some.begin(), some.end());
  }
  return keys;
}

}  // namespace

TB_TEST(t_ecc_dir_links, 811) {
  env.startUp();
  place::writeActions(env);
  setupPartition(env, 0, fa::kIpv4, positionsFrom(kPosLane0));

  // Build two full buckets that the next insert enters by a move, and two rules of two copies
  place::Layout layout(env, 0, fa::kIpv4, 200, 201);
  for (unsigned i = 0; i < 4; ++i) layout.put(10, 21 + i, 0);
  for (unsigned i = 0; i < 4; ++i) layout.put(11 + i, 20, 1);
  layout.replay(env, "move layout");
  std::vector<fa::Rule> rules = layout.rules();
  fa::Rule deleted = place::ipv4Rule(800, 44, 0x0a00c000, 31);
  fa::Rule modified = place::ipv4Rule(801, 45, 0x0a00d000, 31);
  for (const fa::Rule& rule : {deleted, modified}) {
    fa::InsertTrace trace = place::insert(env, rule);
    env.check(trace.status == fa::kDone && trace.copies == 2, "rule %u: %s", rule.number,
              place::traceText(trace).c_str());
  }
  rules.push_back(modified);
  env.host.clearEcc(true, true);

  // Delete and modify rules over corrected words
  flipRuleWords(env, deleted.number);
  env.check(place::remove(env, deleted.number) == fa::kDone, "delete of rule %u over corrected words failed",
            deleted.number);
  flipRuleWords(env, modified.number);
  env.check(place::modify(env, modified.number, 46) == fa::kDone,
            "modify action of rule %u over corrected words failed", modified.number);
  rules.back().action = 46;
  place::readRule(env, modified.number);
  env.host.run(fa::cmd_raw_dir_read(deleted.number));

  // Insert a rule that moves a resident with corrected words
  fa::Rule mover = layout.rule(900, 10, 20);
  fa::Model trial = env.reference.current();
  trial.execute(fa::cmd_insert(mover));
  if (trial.last_insert().moves.empty()) env.abort("the insert of rule 900 makes no move");
  unsigned resident = trial.last_insert().moves.front().rule;
  flipRuleWords(env, resident);
  fa::InsertTrace trace = place::insert(env, mover);
  env.progress("%s", place::traceText(trace).c_str());
  env.check(trace.status == fa::kDone && trace.total_moves > 0, "the insert over corrected words: %s",
            place::traceText(trace).c_str());
  rules.push_back(mover);
  place::readRule(env, resident);
  place::readRule(env, mover.number);
  env.host.checkEcc(env.reference.current(), "engine commands over corrected words");
  env.results.keepResults(true);
  ecc::sendFull(env, hitsOfAll(env, rules, 10));
  ecc::checkLinear(env, rules, "after the commands");

  // Leave single and two-bit errors to the walk, besides those that the commands left
  unsigned fresh = rules.front().number == resident ? rules.back().number : rules.front().number;
  unsigned freshCopy = env.reference.current().copies_of(fresh).front().addr;
  unsigned doubleLink = fa::slot_address(6, 3, 2);
  for (unsigned rule : {fresh, 5000u, 6000u}) ecc::flipDirectoryBits(env, rule, {env.rng().below(kDirWordBits)});
  for (unsigned address : {freshCopy, fa::slot_address(5, 77, 1), 6000u}) {
    ecc::flipLinkBits(env, address, {env.rng().below(kLinkWordBits)});
  }
  ecc::flipDirectoryBits(env, 5001, {2, 9});
  ecc::flipLinkBits(env, doubleLink, {0, 30});
  env.host.clearEcc(true, true);
  ecc::runWalk(env, fa::kNumRules + 16);
  for (unsigned rule : {modified.number, resident, fresh, 5000u, 5001u, 6000u}) {
    fa::Completion entry = env.host.run(fa::cmd_raw_dir_read(rule));
    env.check(!entry.corrected && entry.uncorrectable == (rule == 5001), "entry %u after the walk: flags %u %u",
              rule, entry.corrected, entry.uncorrectable);
  }
  std::vector<unsigned> links = {freshCopy, fa::slot_address(5, 77, 1), 6000, doubleLink};
  for (const fa::CopyAddr& copy : env.reference.current().copies_of(modified.number)) links.push_back(copy.addr);
  for (const fa::CopyAddr& copy : env.reference.current().copies_of(resident)) links.push_back(copy.addr);
  for (unsigned address : links) {
    fa::Completion link = env.host.run(fa::cmd_raw_link_read(address, false));
    env.check(!link.corrected && link.uncorrectable == (address == doubleLink),
              "link word of slot 0x%04x after the walk: flags %u %u", address, link.corrected, link.uncorrectable);
  }

  // Modify and delete over the repaired words
  env.check(place::modify(env, modified.number, 47) == fa::kDone, "modify action after the walk failed");
  for (fa::Rule& rule : rules) {
    if (rule.number == modified.number) rule.action = 47;
  }
  env.check(place::remove(env, resident) == fa::kDone, "delete of rule %u after the walk failed", resident);
  for (size_t i = 0; i < rules.size(); ++i) {
    if (rules[i].number == resident) rules.erase(rules.begin() + long(i));
  }
  env.results.keepResults(true);
  ecc::sendFull(env, hitsOfAll(env, rules, 10));
  ecc::checkLinear(env, rules, "after the walk");
}

}  // namespace tb
