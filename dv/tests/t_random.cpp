// Generated rule sets under random traffic

#include "common.h"

namespace tb {

TB_TEST(t_random, 116) {
  struct Plan {
    fa::RuleStyle style;
    unsigned rules;
  };
  const Plan plans[] = {{fa::RuleStyle::kAcl, 1500},
                        {fa::RuleStyle::kFirewall, 1500},
                        {fa::RuleStyle::kIpChain, 600}};

  for (const Plan& plan : plans) {
    env.startUp();
    uint64_t setSeed = env.seed() * 7 + uint64_t(plan.style);
    GeneratedSet generated = generateSet(env, plan.style, plan.rules, setSeed);
    std::vector<fa::Rule> rules = generated.set.rules;
    for (unsigned p = 0; p < fa::kNumPartitions; ++p) {
      env.progress("partition %u: enable %u profile %u", p, generated.parts[p].enable,
                   generated.parts[p].profile);
    }
    installFitting(env, rules, generated.parts, generated.set.actions);

    // Targeted keys around a sample of rules, and drawn keys
    std::vector<fa::Rule> sample;
    for (unsigned i = 0; i < 120; ++i)
      sample.push_back(rules[env.rng().below(uint32_t(rules.size()))]);
    std::vector<fa::Key> keys = keysAround(env.rng(), sample, 10, 10);
    fa::KeyGenerator generator(setSeed + 1);
    for (unsigned i = 0; i < 3600; ++i) keys.push_back(generator.draw(rules, 0.6));
    for (size_t i = keys.size(); i > 1; --i) {
      std::swap(keys[i - 1], keys[env.rng().below(uint32_t(i))]);
    }
    crossCheck(env, rules, generated.set.actions, keys);

    // Random gaps and backpressure with a command stream
    uint64_t checkedBefore = env.results.checked();
    uint64_t hitsBefore = env.results.hitCount();
    KeyTraffic traffic;
    traffic.mode = KeyMode::kGaps;
    traffic.burstMax = 40;
    traffic.gapMax = 6;
    ReadyPattern ready;
    ready.mode = ReadyMode::kRandom;
    ready.probability = 0.75;
    env.results.setReady(ready);
    startKeys(env, keys, traffic);
    commandStream(env, actionsOf(rules), 4);
    waitResults(env);
    env.host.drain();
    env.results.setReady(ReadyPattern());
    env.progress("%s: %llu results, %llu hits", fa::style_name(plan.style),
                 (unsigned long long)(env.results.checked() - checkedBefore),
                 (unsigned long long)(env.results.hitCount() - hitsBefore));

    // Read back the counters of targeted rules and of every 97th rule
    std::vector<unsigned> readBack;
    for (unsigned i = 0; i < 24; ++i) readBack.push_back(sample[i].number);
    for (size_t i = 0; i < rules.size(); i += 97) readBack.push_back(rules[i].number);
    uint64_t packets = 0;
    for (unsigned number : readBack) {
      fa::Completion completion = env.host.run(fa::cmd_read_counter(number, false));
      packets += completion.data[0] | uint64_t(completion.data[1]) << 32;
    }
    env.progress("%s: %zu counters read, %llu packets", fa::style_name(plan.style),
                 readBack.size(), (unsigned long long)packets);
    env.check(packets > 0, "no hit counted on %zu rules read back", readBack.size());
  }
}

}  // namespace tb
