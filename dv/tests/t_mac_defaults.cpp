// Default and fail-safe actions of the three profiles

#include "mac.h"

namespace tb {
namespace {

struct Table {
  std::array<fa::Action, 3> defaults{};
  std::array<fa::Action, 3> failSafes{};
};

fa::Result missResult(const fa::Action& action) {
  fa::Result result = fa::result_from_action(action);
  result.hit = false;
  result.rule = 0;
  result.error = false;
  result.color = fa::kColorNone;
  return result;
}

fa::Result errorResult(const fa::Action& action) {
  fa::Result result = missResult(action);
  result.error = true;
  return result;
}

// A new action for each write, so that a write that lands in the wrong register shows
fa::Action numbered(unsigned serial) {
  fa::Action result = action(serial % 2, 32 + serial % 32, (7 * serial + 3) % 64);
  result.mirror_en = serial % 3 != 0;
  result.mirror_session = serial % 8;
  result.cpu_copy = serial % 5 == 0;
  return result;
}

struct Case {
  fa::Key key;
  fa::Result expected;
  const char* kind;
};

// Miss and error keys of every profile and reserved keys, each with the result of the table
std::vector<Case> cases(Env& env, const Table& table, const std::vector<fa::Rule>& rules) {
  std::vector<Case> list;
  for (unsigned profile = 0; profile < 3; ++profile) {
    for (unsigned i = 0; i < 3; ++i) {
      fa::Key miss = mac::keyGathering(env.rng(), profile, 0x7000 + env.rng().below(0x1000));
      list.push_back({miss, missResult(table.defaults[profile]), "miss"});
      fa::Key hit = mac::hitsOf(env, rules[profile], 1).front();
      list.push_back({hit, errorResult(table.failSafes[profile]), "error"});
    }
  }
  for (unsigned i = 0; i < 3; ++i) {
    list.push_back({mac::reservedKey(env.rng()), errorResult(table.failSafes[fa::kIpv4]), "reserved"});
  }
  return list;
}

void checkCases(Env& env, const Table& table, const std::vector<fa::Rule>& rules, const char* what) {
  std::vector<Case> list = cases(env, table, rules);
  std::vector<fa::Key> keys;
  for (const Case& item : list) keys.push_back(item.key);
  std::vector<TakenResult> taken = mac::sendKept(env, keys, mac::spaced(2));
  unsigned wrong = 0;
  for (size_t i = 0; i < taken.size() && i < list.size(); ++i) {
    if (taken[i].result != list[i].expected && ++wrong <= 6) {
      env.fail("%s: %s %s key gave %s, expected %s", what, mac::profileName(list[i].key.profile), list[i].kind,
               resultText(taken[i].result).c_str(), resultText(list[i].expected).c_str());
    }
  }
  env.progress("%s: %zu miss, error and reserved results, %u wrong", what, taken.size(), wrong);
}

void expectStatus(Env& env, const fa::Command& command, unsigned status, const char* what) {
  fa::Completion completion = env.host.run(command);
  env.check(completion.status == status, "%s completed with %s, expected %s", what,
            fa::status_name(completion.status), fa::status_name(status));
}

}  // namespace

TB_TEST(t_mac_defaults, 1203) {
  mac::setUp(env);

  // One rule of each profile, each with a two-bit error in its bank copy
  std::vector<fa::Rule> rules = {ecc::ipv4At(300, 1, 0x6001), ecc::ipv6At(301, 2, 0x6002),
                                 mac::macAt(302, 3, 0x6003)};
  for (const fa::Rule& rule : rules) {
    unsigned address = ecc::insertAt(env, rule);
    ecc::flipSlotBits(env, address, {fa::kSlotCheckLsb + 2, fa::kSlotCheckLsb + 7});
    env.check(env.reference.current().slot_status_at(address) == fa::kEccUncorrectable,
              "the model does not hold slot 0x%04x of rule %u as uncorrectable", address, rule.number);
    env.progress("rule %u (%s) in slot 0x%04x with two check bits flipped", rule.number, mac::profileName(rule.profile),
                 address);
  }

  // Profile 3 is refused by write default and insert, and changes nothing
  Table table;
  for (unsigned profile = 0; profile < 3; ++profile) {
    table.defaults[profile] = mac::defaultAction(profile);
    table.failSafes[profile] = mac::failSafeAction(profile);
  }
  for (bool failSafe : {false, true}) {
    expectStatus(env, mac::writeDefaultRaw(fa::kReserved, failSafe, numbered(99)), fa::kBadArg,
                 failSafe ? "WRITE_DEFAULT of the profile 3 fail-safe action" : "WRITE_DEFAULT of the profile 3 default");
  }
  fa::Command reservedInsert = fa::cmd_insert(ecc::ipv4At(310, 4, 0x6010));
  reservedInsert.args[0] |= 3u << 30;
  expectStatus(env, reservedInsert, fa::kBadArg, "INSERT of profile 3");
  checkCases(env, table, rules, "after the written actions");

  // Write each of the six actions in turn and read every profile's results after each write
  unsigned serial = 1;
  for (bool failSafe : {false, true}) {
    for (unsigned profile = 0; profile < 3; ++profile) {
      fa::Action next = numbered(serial++);
      fa::Command command = mac::writeDefaultRaw(profile, failSafe, next);
      runDone(env, command);
      (failSafe ? table.failSafes : table.defaults)[profile] = next;
      char what[96];
      std::snprintf(what, sizeof what, "WRITE_DEFAULT ARG0 = 0x%x (%s %s)", command.args[0], mac::profileName(profile),
                    failSafe ? "fail-safe" : "default");
      checkCases(env, table, rules, what);
    }
  }
  env.finish();
}

}  // namespace tb
