// Policer tests

#include <algorithm>
#include <utility>

#include "common.h"

namespace tb {
namespace {

constexpr uint32_t kHostBase = 0x0a280000;
constexpr uint32_t kMissBase = 0x0c000000;
constexpr uint32_t kOneByte = 1u << 24;

const char* colorName(unsigned color) {
  static const char* names[] = {"none", "green", "yellow", "red"};
  return names[color & 3];
}

struct PolicerConfig {
  unsigned index;
  bool colorAware;
  uint32_t cir;
  uint32_t pir;
  uint32_t cbs;
  uint32_t pbs;
};

fa::Command writeCommand(const PolicerConfig& config) {
  return fa::cmd_write_policer(config.index, config.colorAware, config.cir, config.pir, config.cbs,
                               config.pbs);
}

// Take every result, then write the policer, so no key meets the write
void writePolicer(Env& env, const PolicerConfig& config) {
  waitResults(env);
  runDone(env, writeCommand(config));
  env.reference.applyPolicerCommands(env.reference.pushed(), env.cycle());
}

void writeDscpColor(Env& env, unsigned dscp, unsigned color) {
  waitResults(env);
  runDone(env, fa::cmd_write_dscp_color(dscp, color));
}

// Rule i + 1 on host kHostBase + i takes action i + 1, which meters on policers[i]
void installPoliced(Env& env, const std::vector<unsigned>& policers, int defaultPolicer = -1) {
  std::vector<fa::Rule> rules;
  fa::ActionSet actions;
  for (unsigned i = 0; i < policers.size(); ++i) {
    fa::Rule rule;
    rule.number = i + 1;
    rule.action = i + 1;
    rule.dst = ipv4(kHostBase + i);
    rule.dst_len = 32;
    rules.push_back(rule);
    actions.table[i + 1] = action(true, 0, i);
    actions.table[i + 1].policer_en = true;
    actions.table[i + 1].policer_idx = policers[i];
  }
  actions.default_action[fa::kIpv4] = action(false, 0, 0);
  if (defaultPolicer >= 0) {
    actions.default_action[fa::kIpv4].policer_en = true;
    actions.default_action[fa::kIpv4].policer_idx = unsigned(defaultPolicer);
  }
  std::array<fa::PartCfg, fa::kNumPartitions> parts{};
  parts[0] = partition(fa::kIpv4, positionsFrom(kPosLane0));
  installRules(env, rules, parts, actions);
}

fa::Key policedKey(Env& env, unsigned slot, unsigned frameLen, unsigned dscp = 0) {
  fa::Key key = randomKey(env.rng(), fa::kIpv4);
  key.dst = ipv4(kHostBase + slot);
  key.frame_len = uint16_t(frameLen & 0x3fff);
  key.dscp = uint8_t(dscp & 0x3f);
  return key;
}

unsigned randomLength(Rng& rng) {
  switch (rng.below(10)) {
    case 0:
      return 0;
    case 1:
      return 16383;
    case 2:
      return 1500;
    case 3:
      return 64;
    default:
      return rng.range(40, 9216);
  }
}

KeyTraffic fullRate() {
  KeyTraffic traffic;
  traffic.mode = KeyMode::kFull;
  return traffic;
}

// Keys exactly one gap apart while the key side stays ready
KeyTraffic spaced(unsigned distance) {
  KeyTraffic traffic;
  traffic.mode = KeyMode::kGaps;
  traffic.burstMin = 1;
  traffic.burstMax = 1;
  traffic.gapMin = distance - 1;
  traffic.gapMax = distance - 1;
  return traffic;
}

// Send keys and return their results in order
std::vector<TakenResult> sendKept(Env& env, const std::vector<fa::Key>& keys,
                                  const KeyTraffic& traffic,
                                  const ReadyPattern& ready = ReadyPattern()) {
  env.results.keepResults(true);
  sendKeys(env, keys, traffic, ready);
  std::vector<TakenResult> taken = env.results.taken();
  env.results.keepResults(false);
  env.check(taken.size() == keys.size(), "%zu results kept for %zu keys", taken.size(),
            keys.size());
  return taken;
}

void expectColors(Env& env, const std::vector<TakenResult>& taken,
                  const std::vector<unsigned>& colors, const char* what) {
  for (size_t i = 0; i < colors.size() && i < taken.size(); ++i) {
    env.check(taken[i].result.color == colors[i],
              "%s: key %zu accepted in cycle %llu colored %s, expected %s", what, i,
              (unsigned long long)taken[i].acceptCycle, colorName(taken[i].result.color),
              colorName(colors[i]));
  }
}

void expectEveryColor(Env& env, uint64_t from[4]) {
  for (unsigned color = 0; color < 4; ++color) {
    uint64_t count = env.results.colorCount(color) - from[color];
    env.progress("%llu results colored %s", (unsigned long long)count, colorName(color));
    env.check(count > 0, "no result colored %s", colorName(color));
  }
}

struct Buckets {
  uint64_t tc = 0;
  uint64_t tp = 0;
};

Buckets readPolicer(Env& env, unsigned index) {
  fa::Completion completion = env.host.run(fa::cmd_read_policer(index));
  env.check(completion.status == fa::kDone, "READ_POLICER %u completed with %s", index,
            fa::status_name(completion.status));
  Buckets buckets;
  buckets.tc = completion.data[0] | uint64_t(completion.data[1] & 0xffff) << 32;
  buckets.tp = completion.data[2] | uint64_t(completion.data[3] & 0xffff) << 32;
  env.check((completion.data[1] >> 16) == 0 && (completion.data[3] >> 16) == 0,
            "READ_POLICER %u: upper data bits set (0x%08x 0x%08x)", index, completion.data[1],
            completion.data[3]);
  return buckets;
}

}  // namespace

TB_TEST(t_policer, 122) {
  env.startUp();
  Rng& rng = env.rng();

  // Police eight hosts. IPv4 misses meter on a policer that is never written, and IPv6
  // misses are not metered.
  const std::vector<unsigned> policers = {0, 1, 5, 100, 511, 512, 1000, 1022};
  const unsigned unwritten = 1023;
  installPoliced(env, policers, int(unwritten));

  // Program rates from a fraction of a byte to the largest, in both modes
  std::vector<PolicerConfig> configs = {
      {0, false, 1u << 16, 1u << 17, 2000, 4000},
      {1, true, 1u << 20, 1u << 22, 3000, 9000},
      {5, false, 5 * kOneByte, 20 * kOneByte, 10000, 20000},
      {100, true, 50 * kOneByte, 120 * kOneByte, 16000, 32000},
      {511, false, 200 * kOneByte, 0xffffffffu, 0xffffff, 0xffffff},
      {512, true, 0x80000000u, 0x80000000u, 1, 1},
      {1000, false, 6, 12, 1500, 3000},
      {1022, true, 1000, kOneByte, 200, 1000},
  };
  for (const PolicerConfig& config : configs) writePolicer(env, config);
  for (unsigned dscp = 0; dscp < 64; dscp += 3) writeDscpColor(env, dscp, rng.below(4));
  env.progress("%zu policers written", configs.size());

  // Refuse bad configurations and leave the policer as it was
  struct Refusal {
    const char* name;
    PolicerConfig config;
  };
  std::vector<Refusal> refusals = {
      {"PIR below CIR", {5, false, 100 * kOneByte, 100 * kOneByte - 1, 1000, 1000}},
      {"CBS of 0", {5, false, kOneByte, kOneByte, 0, 1000}},
      {"PBS of 0", {5, true, kOneByte, kOneByte, 1000, 0}},
      {"CIR of 0", {100, false, 0, kOneByte, 1, 1}},
      {"CBS past the clamp", {1000, false, 5, 12, 1500, 3000}},
      {"PBS past the clamp", {1000, true, 6, 11, 1500, 3000}},
      {"CBS past the clamp at one byte", {0, false, 1, 1u << 16, 257, 257}},
  };
  for (const Refusal& refusal : refusals) {
    fa::Completion completion = env.host.run(writeCommand(refusal.config));
    env.check(completion.status == fa::kBadArg, "WRITE_POLICER with %s completed with %s",
              refusal.name, fa::status_name(completion.status));
  }
  env.progress("%zu bad policer writes refused", refusals.size());

  // Send mixed streams at full rate and with gaps, under backpressure
  uint64_t before[4];
  for (unsigned color = 0; color < 4; ++color) before[color] = env.results.colorCount(color);
  for (unsigned round = 0; round < 4; ++round) {
    std::vector<fa::Key> keys;
    for (unsigned k = 0; k < 3000; ++k) {
      if (rng.below(20) == 0) {
        keys.push_back(randomKey(rng, fa::kIpv6));
      } else if (rng.below(10) == 0) {
        fa::Key key = randomKey(rng, fa::kIpv4);
        key.dst = ipv4(kMissBase | rng.below(1u << 24));
        key.frame_len = uint16_t(rng.below(4) == 0 ? 0 : randomLength(rng));
        keys.push_back(key);
      } else {
        keys.push_back(policedKey(env, rng.below(uint32_t(policers.size())), randomLength(rng),
                                  rng.below(64)));
      }
    }

    KeyTraffic traffic = fullRate();
    ReadyPattern ready;
    if (round == 1) {
      ready.mode = ReadyMode::kRandom;
      ready.probability = 0.6;
    } else if (round == 2) {
      traffic.mode = KeyMode::kGaps;
      traffic.burstMax = 12;
      traffic.gapMax = 40;
      ready.mode = ReadyMode::kStalls;
      ready.lowMin = 30;
      ready.lowMax = 300;
    } else if (round == 3) {
      traffic.mode = KeyMode::kBernoulli;
      traffic.load = 0.4;
      ready.mode = ReadyMode::kRandom;
      ready.probability = 0.8;
    }
    uint64_t start = env.cycle();
    sendKeys(env, keys, traffic, ready);
    env.progress("round %u: %zu keys in %llu cycles", round, keys.size(),
                 (unsigned long long)(env.cycle() - start));

    // Swap the modes and rates of half of the policers between rounds
    for (PolicerConfig& config : configs) {
      if (rng.below(2)) continue;
      config.colorAware = !config.colorAware;
      writePolicer(env, config);
    }
  }
  expectEveryColor(env, before);

  // Reset, after which every frame is red except those of length 0
  env.startUp();
  installPoliced(env, policers);
  std::vector<fa::Key> keys;
  for (unsigned k = 0; k < 16; ++k) keys.push_back(policedKey(env, k % 8, k < 8 ? 1 + k : 0));
  std::vector<TakenResult> taken = sendKept(env, keys, fullRate());
  std::vector<unsigned> colors(16, fa::kRed);
  std::fill(colors.begin() + 8, colors.end(), unsigned(fa::kGreen));
  expectColors(env, taken, colors, "after reset");
  Buckets cleared = readPolicer(env, 511);
  env.check(cleared.tc == 0 && cleared.tp == 0, "policer 511 after reset: Tc 0x%llx Tp 0x%llx",
            (unsigned long long)cleared.tc, (unsigned long long)cleared.tp);
  env.progress("policers cleared by the reset");
  env.finish();
}

TB_TEST(t_policer_burst, 123) {
  env.startUp();
  installPoliced(env, {7, 8});

  // Send two 1,500-byte frames back to back after idle
  for (bool aware : {false, true}) {
    for (uint32_t pbs : {1500u, 3000u}) {
      writePolicer(env, {7, aware, 1u << 20, 1u << 21, 1500, pbs});
      env.tick(10000);
      std::vector<TakenResult> taken =
          sendKept(env, {policedKey(env, 0, 1500), policedKey(env, 0, 1500)}, fullRate());
      env.check(taken.size() == 2 && taken[1].acceptCycle == taken[0].acceptCycle + 1,
                "burst keys not accepted back to back");
      unsigned second = pbs == 1500 ? fa::kRed : fa::kYellow;
      expectColors(env, taken, {fa::kGreen, second}, aware ? "aware burst" : "blind burst");
      env.progress("%s, PBS %u: %s then %s", aware ? "color-aware" : "color-blind", pbs,
                   colorName(taken[0].result.color), colorName(taken.back().result.color));
    }
  }

  // Refill d cycles at 200 and 255 bytes a cycle between a frame and the next
  const uint64_t cir = 200;
  const uint64_t pir = 255;
  for (bool aware : {false, true}) {
    for (uint32_t pbs : {1500u, 3000u}) {
      for (unsigned distance = 1; distance <= 8; ++distance) {
        writePolicer(env, {8, aware, uint32_t(cir << 24), uint32_t(pir << 24), 1500, pbs});
        std::vector<TakenResult> taken = sendKept(
            env, {policedKey(env, 1, 1500), policedKey(env, 1, 1000)}, spaced(distance));
        if (taken.size() != 2) continue;
        uint64_t d = taken[1].acceptCycle - taken[0].acceptCycle;
        env.check(d == distance, "keys %u apart accepted %llu apart", distance,
                  (unsigned long long)d);

        // Expect the RFC 2698 color from the buckets left by the first frame
        uint64_t tc = std::min<uint64_t>(1500, cir * d);
        uint64_t tp = std::min<uint64_t>(pbs, pbs - 1500 + pir * d);
        unsigned expected = tp < 1000 ? fa::kRed : tc < 1000 ? fa::kYellow : fa::kGreen;
        expectColors(env, taken, {fa::kGreen, expected}, "near keys");
      }
      env.progress("%s, PBS %u: distances 1 to 8 checked", aware ? "color-aware" : "color-blind",
                   pbs);
    }
  }

  // Stream keys 1 to 8 cycles apart on one policer
  uint64_t before[4];
  for (unsigned color = 0; color < 4; ++color) before[color] = env.results.colorCount(color);
  for (bool aware : {false, true}) {
    writePolicer(env, {8, aware, 150 * kOneByte, 250 * kOneByte, 4000, 9000});
    if (aware) {
      for (unsigned dscp = 0; dscp < 64; ++dscp) writeDscpColor(env, dscp, dscp % 4);
    }
    std::vector<fa::Key> keys;
    for (unsigned k = 0; k < 2000; ++k)
      keys.push_back(policedKey(env, 1, env.rng().range(64, 2000), env.rng().below(64)));
    KeyTraffic traffic;
    traffic.mode = KeyMode::kGaps;
    traffic.burstMin = 1;
    traffic.burstMax = 1;
    traffic.gapMin = 0;
    traffic.gapMax = 7;
    sendKeys(env, keys, traffic);
    env.progress("%s: %zu keys 1 to 8 cycles apart", aware ? "color-aware" : "color-blind",
                 keys.size());
  }
  for (unsigned color = fa::kGreen; color <= fa::kRed; ++color) {
    env.check(env.results.colorCount(color) > before[color], "no near key colored %s",
              colorName(color));
  }
  env.finish();
}

TB_TEST(t_policer_read, 124) {
  env.startUp();
  installPoliced(env, {5, 6});

  // Read a policer never written
  Buckets empty = readPolicer(env, 300);
  env.check(empty.tc == 0 && empty.tp == 0, "unwritten policer 300: Tc 0x%llx Tp 0x%llx",
            (unsigned long long)empty.tc, (unsigned long long)empty.tp);

  // Read full buckets, before and after a long idle time
  const PolicerConfig slow = {5, false, 1u << 18, 1u << 19, 4000, 8000};
  const PolicerConfig aware = {6, true, 3 * kOneByte, 7 * kOneByte, 20000, 60000};
  writePolicer(env, slow);
  writePolicer(env, aware);
  for (unsigned idle : {0u, 5000u}) {
    env.tick(idle);
    for (const PolicerConfig& config : {slow, aware}) {
      Buckets full = readPolicer(env, config.index);
      env.check(full.tc == uint64_t{config.cbs} << 24 && full.tp == uint64_t{config.pbs} << 24,
                "policer %u full after %u idle cycles: Tc 0x%llx Tp 0x%llx", config.index, idle,
                (unsigned long long)full.tc, (unsigned long long)full.tp);
    }
  }
  env.progress("full buckets read exactly");

  // Drain part of the buckets, then read them while they refill
  for (unsigned pass = 0; pass < 4; ++pass) {
    std::vector<fa::Key> keys;
    for (unsigned k = 0; k < 3; ++k) keys.push_back(policedKey(env, 0, 1500));
    for (unsigned k = 0; k < 6; ++k) keys.push_back(policedKey(env, 1, 9000, k));
    sendKeys(env, keys, fullRate());

    Buckets previous[2];
    for (unsigned read = 0; read < 8; ++read) {
      env.tick(env.rng().range(0, 3000));
      for (unsigned which = 0; which < 2; ++which) {
        const PolicerConfig& config = which == 0 ? slow : aware;
        fa::Policer atPush = env.reference.meter(config.index);
        env.host.push(fa::cmd_read_policer(config.index));
        uint64_t pushCycle = env.host.lastPushCycle();
        env.host.drain();
        fa::Policer atCompletion = atPush;
        atPush.refresh(pushCycle);
        atCompletion.refresh(env.cycle());
        const fa::Completion& completion = env.host.history().back();
        Buckets seen;
        seen.tc = completion.data[0] | uint64_t(completion.data[1] & 0xffff) << 32;
        seen.tp = completion.data[2] | uint64_t(completion.data[3] & 0xffff) << 32;

        bool inside = seen.tc >= atPush.tc && seen.tc <= atCompletion.tc &&
                      seen.tp >= atPush.tp && seen.tp <= atCompletion.tp;
        env.check(inside,
                  "policer %u read: Tc 0x%llx Tp 0x%llx, expected Tc 0x%llx..0x%llx "
                  "Tp 0x%llx..0x%llx",
                  config.index, (unsigned long long)seen.tc, (unsigned long long)seen.tp,
                  (unsigned long long)atPush.tc, (unsigned long long)atCompletion.tc,
                  (unsigned long long)atPush.tp, (unsigned long long)atCompletion.tp);
        if (read > 0) {
          env.check(seen.tc >= previous[which].tc && seen.tp >= previous[which].tp,
                    "policer %u: tokens fell between two reads with no key", config.index);
        }
        previous[which] = seen;
      }
    }
    env.progress("pass %u: Tc of policer 5 at 0x%llx of 0x%llx", pass,
                 (unsigned long long)previous[0].tc, (unsigned long long)slow.cbs << 24);
    env.check(previous[0].tc < uint64_t{slow.cbs} << 24,
              "policer 5 refilled to full, so its reads were not bounded");

    // Check that the reads charged nothing
    sendKeys(env, {policedKey(env, 0, 1500), policedKey(env, 1, 9000)}, fullRate());
  }
  env.finish();
}

TB_TEST(t_dscp_color, 125) {
  env.startUp();
  installPoliced(env, {20, 21});

  // Map some code points and leave the rest at 0
  const std::vector<std::pair<unsigned, unsigned>> map = {
      {10, fa::kGreen}, {20, fa::kYellow}, {30, fa::kRed}, {40, 0}, {63, fa::kRed}, {0, fa::kYellow}};
  for (const auto& entry : map) writeDscpColor(env, entry.first, entry.second);

  // Check pre-colors with ample tokens, kept when aware and ignored when blind
  writePolicer(env, {20, true, 100 * kOneByte, 200 * kOneByte, 0xffffff, 0xffffff});
  writePolicer(env, {21, false, 100 * kOneByte, 200 * kOneByte, 0xffffff, 0xffffff});
  const std::vector<unsigned> dscps = {10, 20, 30, 40, 63, 0, 5};
  const std::vector<unsigned> preColors = {fa::kGreen, fa::kYellow, fa::kRed, fa::kGreen,
                                           fa::kRed,   fa::kYellow, fa::kGreen};
  std::vector<fa::Key> keys;
  for (unsigned dscp : dscps) keys.push_back(policedKey(env, 0, 1500, dscp));
  for (unsigned dscp : dscps) keys.push_back(policedKey(env, 1, 1500, dscp));
  std::vector<unsigned> colors = preColors;
  colors.insert(colors.end(), dscps.size(), fa::kGreen);
  expectColors(env, sendKept(env, keys, spaced(3)), colors, "pre-colors");
  env.progress("pre-colors kept by the aware policer, ignored by the blind one");

  // Run short of tokens with green and yellow pre-colors
  writePolicer(env, {20, true, 1u << 16, 1u << 16, 1000, 3000});
  keys.clear();
  for (unsigned dscp : {40u, 40u, 20u, 40u, 10u, 30u})
    keys.push_back(policedKey(env, 0, 1000, dscp));
  expectColors(env, sendKept(env, keys, fullRate()),
               {fa::kGreen, fa::kYellow, fa::kYellow, fa::kRed, fa::kRed, fa::kRed},
               "few tokens");

  // Rewrite two entries
  writePolicer(env, {20, true, 100 * kOneByte, 200 * kOneByte, 0xffffff, 0xffffff});
  writeDscpColor(env, 10, fa::kRed);
  writeDscpColor(env, 30, 0);
  expectColors(env,
               sendKept(env, {policedKey(env, 0, 64, 10), policedKey(env, 0, 64, 30)}, fullRate()),
               {fa::kRed, fa::kGreen}, "rewritten entries");
  env.progress("rewritten map entries taken");

  // Rewrite the map while color-aware keys flow, checked by the before-or-after window
  Rng& rng = env.rng();
  keys.clear();
  for (unsigned k = 0; k < 4000; ++k)
    keys.push_back(policedKey(env, rng.below(2), rng.range(64, 1500), rng.below(8)));
  KeyTraffic traffic;
  traffic.mode = KeyMode::kGaps;
  traffic.burstMax = 20;
  traffic.gapMax = 6;
  startKeys(env, keys, traffic);
  unsigned writes = 0;
  while (env.keys.budget() > 0 || env.keys.busy()) {
    if (env.reference.pushed() - env.reference.popped() < 4) {
      env.host.push(fa::cmd_write_dscp_color(rng.below(8), rng.below(4)));
      ++writes;
    }
    env.host.poll();
    env.tick(rng.range(1, 20));
  }
  waitResults(env);
  env.progress("%u map writes while keys flowed", writes);
  env.finish();
}

}  // namespace tb
