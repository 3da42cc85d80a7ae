// Gather position limit

#include <algorithm>
#include <array>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "place.h"
#include "udf.h"

namespace tb {
namespace {

// Position 379 is udf_present[1], the top bit of the common lane
constexpr uint16_t kTopPosition = fa::kGatherSpaceW - 1;
constexpr unsigned kWordsPerPartition = 9;

std::vector<uint32_t> readPartitions(Env& env) {
  std::vector<uint32_t> words;
  for (unsigned p = 0; p < fa::kNumPartitions; ++p) {
    words.push_back(env.apb.read(uint16_t(reg::kPartCfg + 4 * p)));
    for (unsigned k = 0; k < 8; ++k) words.push_back(env.apb.read(uint16_t(reg::kPartPos + 0x20 * p + 4 * k)));
  }
  return words;
}

std::string registerName(size_t index) {
  char text[32];
  unsigned p = unsigned(index / kWordsPerPartition);
  unsigned k = unsigned(index % kWordsPerPartition);
  if (k == 0) {
    std::snprintf(text, sizeof text, "PART_CFG[%u]", p);
  } else {
    std::snprintf(text, sizeof text, "PART_POS[%u][%u]", p, k - 1);
  }
  return text;
}

// Pack one configuration by the register fields
std::vector<uint32_t> partitionWords(bool enable, unsigned profile, const Positions& positions) {
  std::vector<uint32_t> words;
  words.push_back(uint32_t{enable} | (profile & 1) << 1 | (profile >> 1 & 1) << 2);
  for (unsigned k = 0; k < 8; ++k) words.push_back(positions[2 * k] | uint32_t{positions[2 * k + 1]} << 16);
  return words;
}

std::vector<uint32_t> modelPartitions(const fa::Model& model) {
  std::vector<uint32_t> words;
  for (unsigned p = 0; p < fa::kNumPartitions; ++p) {
    const fa::PartCfg& cfg = model.partition(p);
    Positions positions = cfg.pos;
    std::vector<uint32_t> some = partitionWords(cfg.enable, cfg.profile, positions);
    words.insert(words.end(), some.begin(), some.end());
  }
  return words;
}

unsigned compareWords(Env& env, const std::vector<uint32_t>& seen, const std::vector<uint32_t>& expected,
                      const char* what, const char* against) {
  unsigned differences = 0;
  for (size_t i = 0; i < seen.size() && i < expected.size(); ++i) {
    if (seen[i] == expected[i]) continue;
    if (++differences <= 4) {
      env.fail("%s: %s reads 0x%08x, %s 0x%08x", what, registerName(i).c_str(), seen[i], against, expected[i]);
    }
  }
  env.check(seen.size() == expected.size(), "testbench: %zu partition words against %zu", seen.size(),
            expected.size());
  return differences;
}

// Tag that the host gives the next command, one above the last completion
unsigned nextTag(Env& env) {
  if (env.host.history().empty()) env.abort("testbench: no completion to follow the tags from");
  return (env.host.history().back().tag + 1) & 0xff;
}

bool noData(const fa::Completion& completion) {
  return completion.data == std::array<uint32_t, 4>{} && !completion.sat_packets && !completion.sat_bytes &&
         !completion.uncorrectable && !completion.corrected;
}

// Set up a partition with enable set and expect the status with its own opcode and tag and no data.
// A refusal must leave every partition register as it was.
void expectSetup(Env& env, unsigned partition, unsigned profile, const Positions& positions, unsigned status,
                 const char* what) {
  std::vector<uint32_t> before = readPartitions(env);
  unsigned tag = nextTag(env);
  fa::Completion completion = env.host.run(mac::setupPartitionRaw(partition, true, profile, positions));
  env.check(completion.status == status && completion.opcode == fa::kOpSetupPartition && completion.tag == tag &&
                noData(completion),
            "%s: expected SETUP_PARTITION tag %u with %s and no data, seen %s", what, tag, fa::status_name(status),
            fa::to_string(completion).c_str());
  if (status == fa::kDone) return;
  compareWords(env, readPartitions(env), before, what, "before the command");
}

// Legal positions drawn from the seed, below the given limit
Positions drawPositions(Rng& rng, unsigned limit) {
  Positions positions{};
  for (uint16_t& position : positions) position = uint16_t(rng.below(limit));
  return positions;
}

Positions with(Positions positions, unsigned j, uint16_t value) {
  positions[j] = value;
  return positions;
}

// Keep the results of the running pool for a while and require a hit on every rule
void expectHits(Env& env, const std::vector<fa::Rule>& rules, const char* what) {
  env.results.keepResults(true);
  env.tick(4000);
  std::map<unsigned, unsigned> hits;
  for (const TakenResult& taken : env.results.taken()) {
    if (taken.result.hit) ++hits[taken.result.rule];
  }
  size_t results = env.results.taken().size();
  env.results.keepResults(false);
  for (const fa::Rule& rule : rules) {
    env.check(hits[rule.number] > 0, "%s: no hit on rule %u in %zu results", what, rule.number, results);
  }
  env.progress("%s: %zu results, %llu checked so far, %llu differ from the model", what, results,
               (unsigned long long)env.results.checked(), (unsigned long long)env.results.mismatches());
}

std::vector<fa::Key> poolFor(Env& env, const std::vector<fa::Rule>& rules) {
  std::vector<fa::Key> keys;
  for (const fa::Rule& rule : rules) {
    std::vector<fa::Key> some = place::hitsOf(env, rule, 16);
    keys.insert(keys.end(), some.begin(), some.end());
    some = place::missesOf(env, rule, 4);
    keys.insert(keys.end(), some.begin(), some.end());
  }
  return keys;
}

}  // namespace

TB_TEST(t_part_positions, 517) {
  env.startUp();
  mac::writeActions(env);
  const fa::ActionSet actions = mac::actionSet();
  Rng& rng = env.rng();
  const Positions lane0 = positionsFrom(kPosLane0);
  setupPartition(env, 0, fa::kIpv4, lane0);
  setupPartition(env, 1, fa::kIpv6, positionsFrom(200));

  // Install rules in partition 0 under keys at full rate
  fa::Rule exact = place::ipv4Rule(20, 21, 0xc0a81230, 32);
  fa::Rule block = place::ipv4Rule(21, 22, 0xc0a81240, 30);
  fa::Rule sourced = place::ipv4Rule(22, 23, 0x0a010203, 32);
  sourced.src = ipv4(0xac100000);
  sourced.src_len = 12;
  sourced.proto = 17;
  sourced.proto_any = false;
  std::vector<fa::Rule> lowRules = {exact, block, sourced};
  place::KeyPool pool(env);
  pool.set(poolFor(env, lowRules));
  pool.start(KeyMode::kFull);
  for (const fa::Rule& rule : lowRules) {
    fa::InsertTrace trace = place::insert(env, rule);
    env.check(trace.status == fa::kDone && trace.where == fa::InsertWhere::kPartition && trace.partition == 0,
              "rule %u should be placed in partition 0 (%s)", rule.number, place::traceText(trace).c_str());
  }
  expectHits(env, lowRules, "partition 0 loaded");

  // Refuse 380 and 381 at every gather bit of an empty partition, 1 from an earlier set up and 3 from reset
  char what[96];
  for (unsigned j = 0; j < fa::kGatherBits; ++j) {
    for (uint16_t value : {uint16_t(380), uint16_t(381)}) {
      unsigned partition = ((j >> 1) + value) & 1 ? 3 : 1;
      unsigned profile = j % 3;
      std::snprintf(what, sizeof what, "empty partition %u, pos[%u] = %u", partition, j, value);
      expectSetup(env, partition, profile, with(drawPositions(rng, fa::kGatherSpaceW), j, value), fa::kBadArg,
                  what);
    }
    env.progress("empty partitions refused 380 and 381 at pos[%u]", j);
  }

  // Refuse further values up to 511, fixed and drawn from the seed
  std::vector<std::array<unsigned, 2>> high;
  const unsigned fixed[] = {382, 383, 384, 447, 448, 511};
  for (unsigned i = 0; i < 6; ++i) high.push_back({(5 * i + 3) % fa::kGatherBits, fixed[i]});
  for (unsigned i = 0; i < 6; ++i) high.push_back({rng.below(fa::kGatherBits), rng.range(382, 511)});
  for (const auto& item : high) {
    unsigned partition = item[1] & 1 ? 3 : 1;
    std::snprintf(what, sizeof what, "empty partition %u, pos[%u] = %u", partition, item[0], item[1]);
    expectSetup(env, partition, fa::kIpv4, with(drawPositions(rng, fa::kGatherSpaceW), item[0], uint16_t(item[1])),
                fa::kBadArg, what);
    env.progress("%s refused", what);
  }

  // Refuse several positions above 379 at once, also beside 379
  Positions several = drawPositions(rng, fa::kGatherSpaceW);
  several[0] = 380;
  several[7] = 447;
  several[8] = 381;
  several[15] = 511;
  expectSetup(env, 1, fa::kIpv4, several, fa::kBadArg, "empty partition 1, pos[0, 7, 8, 15] above 379");
  Positions allHigh{};
  for (unsigned j = 0; j < fa::kGatherBits; ++j) allHigh[j] = uint16_t(rng.range(380, 511));
  expectSetup(env, 3, fa::kMac, allHigh, fa::kBadArg, "empty partition 3, every position above 379");
  Positions topAndOne{};
  topAndOne.fill(kTopPosition);
  topAndOne[9] = 380;
  expectSetup(env, 1, fa::kIpv6, topAndOne, fa::kBadArg, "empty partition 1, pos[9] = 380 and the rest 379");
  env.progress("several positions above 379 refused");
  compareWords(env, readPartitions(env), modelPartitions(env.reference.current()), "after the empty partitions",
               "the model");
  expectHits(env, lowRules, "after the empty partitions");

  // Refuse the same on occupied partition 0, whatever it holds
  for (unsigned j = 0; j < fa::kGatherBits; ++j) {
    for (uint16_t value : {uint16_t(380), uint16_t(381)}) {
      std::snprintf(what, sizeof what, "occupied partition 0, pos[%u] = %u", j, value);
      expectSetup(env, 0, fa::kIpv4, with(lane0, j, value), fa::kBadArg, what);
    }
    env.progress("occupied partition 0 refused 380 and 381 at pos[%u]", j);
  }
  for (const auto& item : high) {
    std::snprintf(what, sizeof what, "occupied partition 0, pos[%u] = %u", item[0], item[1]);
    expectSetup(env, 0, item[1] & 1 ? fa::kMac : fa::kIpv4, with(lane0, item[0], uint16_t(item[1])), fa::kBadArg,
                what);
  }
  expectSetup(env, 0, fa::kIpv4, several, fa::kBadArg, "occupied partition 0, pos[0, 7, 8, 15] above 379");
  env.progress("occupied partition 0 refused the further values");

  // Refuse position 379 on occupied partition 0 for its slots alone, with PART_NOT_EMPTY
  for (unsigned j : {0u, 7u, 8u, 15u}) {
    std::snprintf(what, sizeof what, "occupied partition 0, pos[%u] = 379", j);
    expectSetup(env, 0, fa::kIpv4, with(lane0, j, kTopPosition), fa::kPartNotEmpty, what);
  }
  env.check(env.apb.read(uint16_t(reg::kBankOcc)) != 0, "partition 0 should still hold slots");
  expectHits(env, lowRules, "after the occupied partition");

  // Take 379 at every gather bit of empty partition 2, in both halves of the ARG words
  for (unsigned j = 0; j < fa::kGatherBits; ++j) {
    unsigned profile = j % 3;
    Positions positions = with(drawPositions(rng, kTopPosition), j, kTopPosition);
    std::snprintf(what, sizeof what, "empty partition 2, pos[%u] = 379", j);
    std::vector<uint32_t> before = readPartitions(env);
    expectSetup(env, 2, profile, positions, fa::kDone, what);
    std::vector<uint32_t> expected = before;
    std::vector<uint32_t> written = partitionWords(true, profile, positions);
    std::copy(written.begin(), written.end(), expected.begin() + 2 * kWordsPerPartition);
    std::vector<uint32_t> seen = readPartitions(env);
    compareWords(env, seen, expected, what, "expected");
    uint32_t word = seen[2 * kWordsPerPartition + 1 + j / 2];
    unsigned field = (word >> (16 * (j & 1))) & 0x1ff;
    env.check(field == kTopPosition, "%s: PART_POS[2][%u] 0x%08x holds %u in the field of pos[%u]", what, j / 2,
              word, field, j);
    env.progress("%s taken, PART_POS[2][%u] = 0x%08x", what, j / 2, word);
  }
  Positions allTop{};
  allTop.fill(kTopPosition);
  expectSetup(env, 2, fa::kIpv6, allTop, fa::kDone, "empty partition 2, every position 379");
  compareWords(env, readPartitions(env), modelPartitions(env.reference.current()), "every position 379", "the model");

  // Gather chunk 1 bits 15:2 and both present bits in partition 2
  const Positions common = positionsFrom(udf::kPosUdf1 + 2);
  env.check(common[15] == kTopPosition && common[14] == udf::kPosPresent, "testbench: partition 2 positions");
  expectSetup(env, 2, fa::kIpv4, common, fa::kDone, "partition 2 on chunk 1 and the present bits");
  udf::setChunk(env, fa::kIpv4, 0, udf::chunk(fa::kAnchorL3, 12));
  udf::setChunk(env, fa::kIpv4, 1, udf::chunk(fa::kAnchorL4, 2));
  const fa::UdfConfig& config = env.reference.current().udf_config();

  // Install rules on chunk 1, some with chunk 0 masked, one wild in bit 15 and one on a zero chunk
  std::vector<fa::Rule> topRules = {
      udf::withUdf(place::ipv4Rule(10, 31, 0, 0), uint32_t(rng.next()), udf::kChunk1),
      udf::withUdf(place::ipv4Rule(11, 32, 0, 0), uint32_t(rng.next()), 0xffffffffu),
      udf::withUdf(place::ipv4Rule(30, 33, 0, 0), uint32_t(rng.next()) & 0xffffu, udf::kChunk1),
      udf::withUdf(place::ipv4Rule(31, 34, 0, 0), uint32_t(rng.next()), 0xffdf00ffu),
      udf::withUdf(place::ipv4Rule(32, 35, 0, 0), uint32_t(rng.next()), 0x7fff0001u),
  };
  topRules.back().proto = 6;
  topRules.back().proto_any = false;
  for (const fa::Rule& rule : topRules) {
    fa::InsertTrace trace = place::insert(env, rule);
    env.check(trace.status == fa::kDone && trace.where == fa::InsertWhere::kPartition && trace.partition == 2,
              "rule %u should be placed in partition 2 (%s)", rule.number, place::traceText(trace).c_str());
    env.progress("rule %u: %s", rule.number, place::traceText(trace).c_str());
  }
  std::vector<fa::Key> topKeys = udf::keysAround(rng, topRules, config, 8, 4);
  for (unsigned i = 0; i < 40; ++i) topKeys.push_back(udf::windowKey(rng, fa::kIpv4));
  pool.add(topKeys);
  expectHits(env, topRules, "partition 2 loaded");

  // Check the tables and the partitions against the model
  std::vector<fa::Rule> rules = lowRules;
  rules.insert(rules.end(), topRules.begin(), topRules.end());
  std::vector<unsigned> numbers;
  for (const fa::Rule& rule : rules) numbers.push_back(rule.number);
  pool.stop();
  place::checkTables(env, "at the end", numbers);
  compareWords(env, readPartitions(env), modelPartitions(env.reference.current()), "at the end", "the model");
  udf::checkConfig(env, "at the end");

  // Send the keys once more and compare them with the linear search as well
  std::vector<fa::Key> last = poolFor(env, lowRules);
  last.insert(last.end(), topKeys.begin(), topKeys.end());
  udf::sendChecked(env, last, mac::fullRate(), rules, actions, "linear search at the end");
  env.check(env.results.checked() > 0 && env.results.mismatches() == 0, "%llu of %llu results differ from the model",
            (unsigned long long)env.results.mismatches(), (unsigned long long)env.results.checked());
  env.check(env.host.mismatches() == 0, "%llu completions differ from the model",
            (unsigned long long)env.host.mismatches());
}

}  // namespace tb
