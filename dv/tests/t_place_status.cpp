// Insert, delete and modify action statuses and argument checks

#include "place.h"

namespace tb {
namespace {

struct Case {
  const char* what;
  fa::Command command;
  unsigned status;
};

fa::Command withArg(fa::Command command, unsigned index, uint32_t value) {
  command.args[index] = value;
  return command;
}

}  // namespace

TB_TEST(t_place_status, 311) {
  env.startUp();
  place::writeActions(env);
  setupPartition(env, 0, fa::kIpv4, positionsFrom(kPosLane0));
  setupPartition(env, 1, fa::kIpv6, positionsFrom(kPosLane0));
  place::KeyPool keys(env);
  keys.start(KeyMode::kFull);

  fa::Rule installed = place::ipv4Rule(500, 5, 0x0a320001);
  fa::Rule v6 = place::ipv6Rule(501, 6, word128(0x20010db850000000ull, 0x1234), 128);
  keys.set(place::hitsOf(env, installed, 8));
  keys.add(place::hitsOf(env, v6, 8));
  env.check(place::insert(env, installed).status == fa::kDone, "scenario: rule 500 not installed");
  env.check(place::insert(env, v6).status == fa::kDone, "scenario: rule 501 not installed");
  std::vector<unsigned> numbers = {500, 501, 502, 503};

  // Use an installed and a free rule number
  fa::Rule other = place::ipv4Rule(500, 9, 0x0a330001);
  std::vector<Case> cases = {
      {"insert of an installed number", fa::cmd_insert(other), fa::kRuleExists},
      {"delete of a free number", fa::cmd_delete(502), fa::kRuleNotFound},
      {"modify of a free number", fa::cmd_modify_action(502, 7), fa::kRuleNotFound},
  };

  // Try each bad field alone, also on an installed number where BAD_ARG comes first
  fa::Rule bad = place::ipv4Rule(502, 7, 0x0a340001);
  fa::Rule bad6 = place::ipv6Rule(503, 8, word128(0x20010db851000000ull, 1), 128);
  fa::Rule field = bad;
  field.src_len = 33;
  cases.push_back({"IPv4 source length 33", fa::cmd_insert(field), fa::kBadArg});
  field = bad;
  field.dst_len = 33;
  cases.push_back({"IPv4 destination length 33", fa::cmd_insert(field), fa::kBadArg});
  field = bad6;
  field.src_len = 129;
  cases.push_back({"IPv6 source length 129", fa::cmd_insert(field), fa::kBadArg});
  field = bad6;
  field.dst_len = 255;
  cases.push_back({"IPv6 destination length 255", fa::cmd_insert(field), fa::kBadArg});
  field = bad;
  field.sport_low = 81;
  field.sport_high = 80;
  cases.push_back({"source port low above high", fa::cmd_insert(field), fa::kBadArg});
  field = bad;
  field.dport_low = 0xffff;
  field.dport_high = 0xfffe;
  cases.push_back({"destination port low above high", fa::cmd_insert(field), fa::kBadArg});
  field = bad;
  field.frame_len_low = 1519;
  field.frame_len_high = 1518;
  cases.push_back({"frame length low above high", fa::cmd_insert(field), fa::kBadArg});
  field = other;
  field.dst_len = 40;
  cases.push_back({"bad length on an installed number", fa::cmd_insert(field), fa::kBadArg});
  field = other;
  field.frame_len_low = 2;
  field.frame_len_high = 1;
  cases.push_back({"bad length range on an installed number", fa::cmd_insert(field), fa::kBadArg});

  for (const Case& one : cases) {
    fa::Completion completion = env.host.run(one.command);
    env.progress("%s: %s", one.what, fa::status_name(completion.status));
    env.check(completion.status == one.status, "%s: expected %s", one.what,
              fa::status_name(one.status));
  }

  // Accept ranges whose bounds are equal, the edge of the low-above-high check
  fa::Rule single = place::ipv4Rule(504, 7, 0x0a340002);
  single.sport_low = single.sport_high = 80;
  single.dport_low = single.dport_high = 443;
  single.frame_len_low = single.frame_len_high = 64;
  fa::Completion accepted = env.host.run(fa::cmd_insert(single));
  env.progress("ranges of one value: %s", fa::status_name(accepted.status));
  env.check(accepted.status == fa::kDone, "ranges of one value: expected DONE");
  env.check(env.host.run(fa::cmd_delete(504)).status == fa::kDone, "delete of rule 504: expected DONE");
  place::readRanges(env);
  place::checkTables(env, "after refused commands", numbers);

  // Set bits below a prefix, outside a mask and in unused words and fields
  fa::Rule loose = place::ipv4Rule(502, 7, 0x0a3400ff, 24);
  loose.src = ipv4(0xc0a801ff);
  loose.src_len = 23;
  loose.dscp = 0x3f;
  loose.dscp_mask = 0x0c;
  loose.tcp_flags = 0xff;
  loose.tcp_flags_mask = 0x12;
  loose.in_port = 0x3f;
  loose.in_port_mask = 0x21;
  loose.frag = 3;
  loose.frag_mask = 1;
  loose.vlan = 0xabc;
  loose.vlan_any = true;
  loose.proto = 17;
  loose.proto_any = true;
  keys.add(place::hitsOf(env, loose, 8));
  keys.add(place::missesOf(env, loose, 8));
  fa::Command command = fa::cmd_insert(loose);
  command = withArg(command, 0, command.args[0] | 0x7800e000u);
  for (unsigned index : {2u, 3u, 4u, 6u, 7u, 8u}) command = withArg(command, index, 0xdeadbeef);
  command = withArg(command, 9, command.args[9] | 0xfe000000u);
  command = withArg(command, 14, command.args[14] | 0xc000c000u);
  fa::Completion completion = env.host.run(command);
  env.progress("insert with ignored bits: %s", fa::status_name(completion.status));

  // Do the same for an IPv6 rule
  fa::Rule loose6 =
      place::ipv6Rule(503, 8, word128(0x20010db852000000ull, 0xffffffffffff1234ull), 112);
  loose6.dst = word128(0x20010db853000000ull, 0x00ffff);
  loose6.dst_len = 100;
  keys.add(place::hitsOf(env, loose6, 8));
  command = fa::cmd_insert(loose6);
  completion = env.host.run(withArg(command, 0, command.args[0] | 0x0000e000u));
  env.progress("IPv6 insert with ignored bits: %s", fa::status_name(completion.status));

  // Modify and delete the installed rules, then again after the delete
  for (unsigned number : numbers) {
    env.host.run(fa::cmd_modify_action(number, 60));
  }
  place::checkTables(env, "after the modify", numbers);
  for (unsigned number : numbers) env.host.run(fa::cmd_delete(number));
  for (unsigned number : numbers) {
    env.host.run(fa::cmd_delete(number));
    env.host.run(fa::cmd_modify_action(number, 61));
  }
  keys.stop();
  place::checkTables(env, "after the deletes", numbers);
}

}  // namespace tb
