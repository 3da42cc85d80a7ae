// MAC pre-color tests

#include "mac.h"

namespace tb {
namespace {

constexpr uint32_t kOneByte = 1u << 24;
constexpr unsigned kMacPolicer = 20;
constexpr unsigned kIpPolicer = 21;
constexpr unsigned kDefaultPolicer = 22;
constexpr unsigned kMacAction = 30;
constexpr unsigned kIpAction = 31;

// Short frames on ample rates and buckets, so that a color-aware meter keeps the pre-color
constexpr unsigned kMaxFrame = 255;

const char* colorName(unsigned color) {
  static const char* names[] = {"none", "green", "yellow", "red"};
  return names[color & 3];
}

// A map entry of 0 is taken as green
unsigned preColor(unsigned entry) { return entry == 0 ? unsigned(fa::kGreen) : entry; }

void writeAmplePolicer(Env& env, unsigned index) {
  waitResults(env);
  runDone(env, fa::cmd_write_policer(index, true, 255 * kOneByte, 255 * kOneByte, 0xffffff, 0xffffff));
  env.reference.applyPolicerCommands(env.reference.pushed(), env.cycle());
}

fa::Action policed(unsigned redirect, unsigned policer) {
  fa::Action result = action(true, redirect);
  result.policer_en = true;
  result.policer_idx = policer;
  return result;
}

struct Maps {
  std::array<unsigned, 64> dscp{};
  std::array<unsigned, 8> pcp{};
};

// Write both maps so that neighbouring code points differ
Maps writeMaps(Env& env) {
  Maps maps;
  std::vector<fa::Command> commands;
  for (unsigned dscp = 0; dscp < 64; ++dscp) {
    maps.dscp[dscp] = (dscp * 3 + 1) % 4;
    commands.push_back(fa::cmd_write_dscp_color(dscp, maps.dscp[dscp]));
  }
  const unsigned pcpColors[8] = {0, fa::kYellow, fa::kRed, fa::kGreen, fa::kRed, fa::kYellow, 0, fa::kRed};
  for (unsigned pcp = 0; pcp < 8; ++pcp) {
    maps.pcp[pcp] = pcpColors[pcp];
    commands.push_back(mac::writePcpColorRaw(pcp, pcpColors[pcp]));
  }
  waitResults(env);
  loadCommands(env, commands);
  return maps;
}

unsigned shortFrame(Rng& rng) { return rng.range(0, kMaxFrame); }

// Every result colored as expected, and keys of one group colored alike
void expectColors(Env& env, const std::vector<TakenResult>& taken, const std::vector<unsigned>& colors,
                  const char* what) {
  unsigned wrong = 0;
  for (size_t i = 0; i < taken.size() && i < colors.size(); ++i) {
    if (taken[i].result.color != colors[i] && ++wrong <= 5) {
      env.fail("%s: key %s colored %s, expected %s", what, keyText(taken[i].key).c_str(),
               colorName(taken[i].result.color), colorName(colors[i]));
    }
  }
  env.progress("%s: %zu results, %u colored wrongly", what, taken.size(), wrong);
}

}  // namespace

TB_TEST(t_mac_pcp_color, 1201) {
  mac::setUp(env);
  Rng& rng = env.rng();

  // Meter the MAC rule, the IPv4 rule and the MAC default on color-aware policers
  for (unsigned index : {kMacPolicer, kIpPolicer, kDefaultPolicer}) writeAmplePolicer(env, index);
  writeAction(env, kMacAction, policed(kMacAction, kMacPolicer));
  writeAction(env, kIpAction, policed(kIpAction, kIpPolicer));
  fa::Action macDefault = mac::defaultAction(fa::kMac);
  macDefault.policer_en = true;
  macDefault.policer_idx = kDefaultPolicer;
  runDone(env, mac::writeDefaultRaw(fa::kMac, false, macDefault));

  fa::Rule macRule = mac::macAt(100, kMacAction, 0x1111);
  fa::Rule ipRule = ecc::ipv4At(101, kIpAction, 0x2222);
  for (const fa::Rule& rule : {macRule, ipRule}) {
    fa::InsertTrace trace = place::insert(env, rule);
    env.check(trace.status == fa::kDone, "insert of rule %u completed with %s", rule.number,
              fa::status_name(trace.status));
  }
  Maps maps = writeMaps(env);
  env.progress("both maps written, rules 100 (MAC) and 101 (IPv4) on color-aware policers");

  // Send MAC hits in pairs that differ only in the DSCP field, whose map colors differ
  std::vector<fa::Key> keys;
  std::vector<unsigned> colors;
  for (unsigned round = 0; round < 4; ++round) {
    for (unsigned pcp = 0; pcp < 8; ++pcp) {
      fa::Key key = mac::macHit(rng, macRule);
      key.pcp = uint8_t(pcp);
      key.frame_len = uint16_t(shortFrame(rng));
      key.dscp = uint8_t(rng.below(64));
      fa::Key twin = key;
      twin.dscp = uint8_t((key.dscp + 1 + rng.below(62)) % 64);
      if (maps.dscp[twin.dscp] == maps.dscp[key.dscp]) twin.dscp = uint8_t((twin.dscp + 1) % 64);
      keys.push_back(key);
      keys.push_back(twin);
      colors.push_back(preColor(maps.pcp[pcp]));
      colors.push_back(preColor(maps.pcp[pcp]));
    }
  }
  std::vector<TakenResult> taken = mac::sendKept(env, keys, mac::fullRate());
  expectColors(env, taken, colors, "MAC hits by PCP");
  for (size_t i = 0; i + 1 < taken.size(); i += 2) {
    env.check(taken[i].result.color == taken[i + 1].result.color,
              "MAC keys with DSCP %u and %u and PCP %u colored %s and %s", taken[i].key.dscp,
              taken[i + 1].key.dscp, taken[i].key.pcp, colorName(taken[i].result.color),
              colorName(taken[i + 1].result.color));
  }

  // Send MAC misses on the metered default, by PCP
  keys.clear();
  colors.clear();
  for (unsigned i = 0; i < 64; ++i) {
    fa::Key key = mac::keyGathering(rng, fa::kMac, 0x3333 + i);
    key.frame_len = uint16_t(shortFrame(rng));
    keys.push_back(key);
    colors.push_back(preColor(maps.pcp[key.pcp]));
  }
  expectColors(env, mac::sendKept(env, keys, mac::spaced(2)), colors, "MAC misses by PCP");

  // Send IPv4 hits whose PCP field varies and must be ignored
  keys.clear();
  colors.clear();
  for (unsigned i = 0; i < 64; ++i) {
    fa::Key key = keyForRule(rng, ipRule);
    key.frame_len = uint16_t(shortFrame(rng));
    key.dscp = uint8_t(i);
    key.pcp = uint8_t(rng.below(8));
    fa::Key twin = key;
    twin.pcp = uint8_t((key.pcp + 1 + rng.below(7)) % 8);
    keys.push_back(key);
    keys.push_back(twin);
    colors.push_back(preColor(maps.dscp[i]));
    colors.push_back(preColor(maps.dscp[i]));
  }
  taken = mac::sendKept(env, keys, mac::fullRate());
  expectColors(env, taken, colors, "IPv4 hits by DSCP");
  env.progress("MAC keys follow the PCP map, IPv4 keys the DSCP map");

  // Run the MAC policer short of tokens with green, yellow and red pre-colors
  waitResults(env);
  runDone(env, fa::cmd_write_policer(kMacPolicer, true, 1u << 16, 1u << 16, 1000, 3000));
  env.reference.applyPolicerCommands(env.reference.pushed(), env.cycle());
  keys.clear();
  for (unsigned pcp : {0u, 0u, 1u, 0u, 3u, 2u}) {
    fa::Key key = mac::macHit(rng, macRule);
    key.pcp = uint8_t(pcp);
    key.frame_len = 1000;
    keys.push_back(key);
  }
  expectColors(env, mac::sendKept(env, keys, mac::fullRate()),
               {fa::kGreen, fa::kYellow, fa::kYellow, fa::kRed, fa::kRed, fa::kRed}, "MAC hits short of tokens");
  writeAmplePolicer(env, kMacPolicer);

  // Rewrite one PCP entry while spaced MAC keys of that PCP flow. Keys accepted before the push
  // take the old pre-color and keys accepted after the completion the new one.
  const unsigned pcp = 5;
  unsigned oldColor = preColor(maps.pcp[pcp]);
  unsigned newColor = fa::kRed;
  keys.clear();
  for (unsigned i = 0; i < 160; ++i) {
    fa::Key key = mac::macHit(rng, macRule);
    key.pcp = uint8_t(pcp);
    key.frame_len = uint16_t(shortFrame(rng));
    keys.push_back(key);
  }
  env.results.keepResults(true);
  startKeys(env, keys, mac::spaced(3));
  env.tick(200);
  env.host.push(mac::writePcpColorRaw(pcp, newColor));
  uint64_t pushCycle = env.host.lastPushCycle();
  env.host.drain();
  uint64_t doneCycle = env.cycle();
  waitResults(env);
  maps.pcp[pcp] = newColor;
  taken = env.results.taken();
  env.results.keepResults(false);
  unsigned switches = 0;
  for (size_t i = 0; i < taken.size(); ++i) {
    unsigned color = taken[i].result.color;
    uint64_t accepted = taken[i].acceptCycle;
    if (accepted < pushCycle) {
      env.check(color == oldColor, "key accepted in cycle %llu before the write took %s",
                (unsigned long long)accepted, colorName(color));
    } else if (accepted > doneCycle) {
      env.check(color == newColor, "key accepted in cycle %llu after the write took %s",
                (unsigned long long)accepted, colorName(color));
    }
    if (i > 0 && color != taken[i - 1].result.color) ++switches;
  }
  env.check(switches == 1, "the colors of the keys around the write changed %u times", switches);
  env.progress("PCP map write pushed in cycle %llu and seen complete in cycle %llu", (unsigned long long)pushCycle,
               (unsigned long long)doneCycle);

  // Rewrite both maps at random while MAC and IPv4 keys flow, checked by the harness's window
  keys.clear();
  for (unsigned k = 0; k < 3000; ++k) {
    fa::Key key;
    switch (rng.below(4)) {
      case 0:
        key = keyForRule(rng, ipRule);
        break;
      case 1:
        key = mac::keyGathering(rng, fa::kMac, rng.below(1u << 16));
        break;
      default:
        key = mac::macHit(rng, macRule);
        break;
    }
    key.frame_len = uint16_t(shortFrame(rng));
    keys.push_back(key);
  }
  KeyTraffic traffic;
  traffic.mode = KeyMode::kGaps;
  traffic.burstMax = 20;
  traffic.gapMax = 6;
  uint64_t checkedBefore = env.results.checked();
  startKeys(env, keys, traffic);
  unsigned writes = 0;
  while (env.keys.budget() > 0 || env.keys.busy()) {
    if (env.reference.pushed() - env.reference.popped() < 4) {
      if (rng.below(3) == 0) {
        env.host.push(fa::cmd_write_dscp_color(rng.below(64), rng.below(4)));
      } else {
        env.host.push(mac::writePcpColorRaw(rng.below(8), rng.below(4)));
      }
      ++writes;
    }
    env.host.poll();
    env.tick(rng.range(1, 20));
  }
  waitResults(env);
  env.progress("%u map writes while %llu keys flowed", writes,
               (unsigned long long)(env.results.checked() - checkedBefore));
  env.finish();
}

}  // namespace tb
