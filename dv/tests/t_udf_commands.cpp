// UDF extraction, SETUP_UDF, insert words and raw TCAM words

#include <algorithm>
#include <memory>
#include <string>

#include "common.h"
#include "fa_fill.h"
#include "mac.h"

namespace tb {
namespace {

// Window bytes 0x31 + 7i (mod 256) are distinct and never 0, so every position gives its own
// chunk and no chunk reads 0x0000
uint8_t windowByte(unsigned index) { return uint8_t(0x31 + 7 * index); }

uint16_t chunkAt(unsigned position) {
  if (position + 1 >= fa::kWindowBytes) return 0;
  return uint16_t(windowByte(position) << 8 | windowByte(position + 1));
}

fa::Key windowKey(Rng& rng, unsigned profile, unsigned windowLen, bool l4Valid, unsigned l4Offset) {
  fa::Key key = randomKey(rng, profile);
  for (unsigned i = 0; i < fa::kWindowBytes; ++i) key.window[i] = windowByte(i);
  key.window_len = windowLen;
  key.l4_valid = l4Valid;
  key.l4_offset = l4Offset;
  return key;
}

fa::Rule udfRule(unsigned number, unsigned action, unsigned profile, uint32_t value, uint32_t mask) {
  fa::Rule rule;
  rule.number = number;
  rule.action = action;
  rule.profile = profile;
  rule.udf_valid = true;
  rule.udf_value = value & mask;
  rule.udf_mask = mask;
  return rule;
}

// Rules installed in the design, kept for the linear search
struct RuleList {
  std::vector<fa::Rule> rules;

  void insert(Env& env, const fa::Rule& rule) {
    insertRule(env, rule);
    rules.push_back(rule);
  }

  void remove(Env& env, unsigned number) {
    runDone(env, fa::cmd_delete(number));
    for (size_t i = 0; i < rules.size(); ++i) {
      if (rules[i].number == number) {
        rules.erase(rules.begin() + long(i));
        break;
      }
    }
  }
};

// Every kept result must equal the linear search under the chunk configuration in force
void checkLinear(Env& env, const RuleList& list, const char* what) {
  const fa::UdfConfig& udf = env.reference.current().udf_config();
  fa::ActionSet actions = mac::actionSet();
  unsigned differences = 0;
  for (const TakenResult& taken : env.results.taken()) {
    fa::Result expected = fa::linear_search(list.rules, taken.key, actions, udf);
    fa::Result seen = taken.result;
    seen.color = fa::kColorNone;
    if (seen != expected && ++differences <= 5) {
      env.fail("%s: key %s gave %s, linear search %s", what, keyText(taken.key).c_str(),
               resultText(seen).c_str(), resultText(expected).c_str());
    }
  }
  env.check(!env.results.taken().empty(), "%s: no result taken", what);
  env.results.keepResults(false);
}

void sendChecked(Env& env, const RuleList& list, const std::vector<fa::Key>& keys, const char* what) {
  env.results.keepResults(true);
  sendKeys(env, keys, mac::fullRate());
  checkLinear(env, list, what);
}

uint32_t readUdfConfig(Env& env, unsigned profile, unsigned chunk) {
  return env.apb.read(reg::udfCfgOffset(profile, chunk));
}

// Compare every UDF_CFG register with the model
void checkUdfRegisters(Env& env, const char* what) {
  const fa::Model& model = env.reference.current();
  for (unsigned p = 0; p < fa::kNumProfiles; ++p) {
    for (unsigned c = 0; c < fa::kUdfChunks; ++c) {
      uint32_t seen = readUdfConfig(env, p, c);
      env.check(seen == model.udf_cfg_register(p, c), "%s: UDF_CFG[%u][%u] reads 0x%08x, expected 0x%08x", what, p,
                c, seen, model.udf_cfg_register(p, c));
    }
  }
}

struct ExtractCase {
  const char* what;
  bool enable;
  unsigned anchor;
  unsigned offset;
  unsigned windowLen;
  bool l4Valid;
  unsigned l4Offset;
};

const ExtractCase kExtractCases[] = {
    {"L3 offset 0", true, fa::kAnchorL3, 0, 64, false, 0},
    {"L3 offset 63", true, fa::kAnchorL3, 63, 64, true, 0},
    {"L3 offset 61, last byte is the last of count 63", true, fa::kAnchorL3, 61, 63, true, 20},
    {"L3 offset 62, count 63 one byte short", true, fa::kAnchorL3, 62, 63, true, 20},
    {"L3 offset 62, count 100 taken as 64", true, fa::kAnchorL3, 62, 100, false, 0},
    {"L3 offset 10, count 127", true, fa::kAnchorL3, 10, 127, true, 8},
    {"L3 offset 0, count 1", true, fa::kAnchorL3, 0, 1, true, 0},
    {"L3 offset 0, count 0", true, fa::kAnchorL3, 0, 0, false, 0},
    {"L4 anchor 20, offset 0", true, fa::kAnchorL4, 0, 64, true, 20},
    {"L4 anchor 0, offset 63", true, fa::kAnchorL4, 63, 64, true, 0},
    {"L4 anchor 20, offset 63, past the window", true, fa::kAnchorL4, 63, 64, true, 20},
    {"L4 anchor with l4_valid 0", true, fa::kAnchorL4, 0, 64, false, 20},
    {"L4 anchor 30, offset 8, last byte is the last of count 40", true, fa::kAnchorL4, 8, 40, true, 30},
    {"L4 anchor 30, offset 8, count 39 one byte short", true, fa::kAnchorL4, 8, 39, true, 30},
    {"L4 anchor 63, offset 0", true, fa::kAnchorL4, 0, 64, true, 63},
    {"L4 anchor 62, offset 0, count 65", true, fa::kAnchorL4, 0, 65, true, 62},
    {"disabled chunk", false, fa::kAnchorL3, 4, 64, true, 4},
};

// Position the case names, whether or not the chunk is present there
unsigned casePosition(const ExtractCase& c) { return c.anchor == fa::kAnchorL4 ? c.l4Offset + c.offset : c.offset; }

// Rules per case: exact on the chunk at the case's position (in a slot), the same with three
// open bits (in the TCAM, above or below the exact one), and exact on 0x0000, which only a chunk
// read from outside the frame data could meet. Rule 1000 + profile catches the rest.
constexpr unsigned kRuleZero = 10;
constexpr unsigned kRuleExact = 20;
constexpr unsigned kRuleOpenLow = 15;
constexpr unsigned kRuleOpenHigh = 30;
constexpr unsigned kRuleCatchAll = 1000;

void extractSweep(Env& env, RuleList& list, unsigned profile, unsigned chunk) {
  Rng& rng = env.rng();

  // Gather the chunk's 16 bits in the profile's partition, which must be empty
  Positions positions{};
  for (unsigned j = 0; j < fa::kGatherBits; ++j) positions[j] = uint16_t(346 + 16 * chunk + j);
  runDone(env, mac::setupPartitionRaw(profile, true, profile, positions));

  unsigned index = 0;
  for (const ExtractCase& c : kExtractCases) {
    // Configure the chunk under test and disable the other chunk of the profile
    runDone(env, fa::cmd_setup_udf(profile, chunk, {c.enable, c.anchor, c.offset}));
    runDone(env, fa::cmd_setup_udf(profile, chunk ^ 1, {false, fa::kAnchorL3, 0}));

    uint32_t shift = 16 * chunk;
    uint32_t value = uint32_t(chunkAt(casePosition(c))) << shift;
    unsigned openRule = index % 2 ? kRuleOpenHigh : kRuleOpenLow;
    list.insert(env, udfRule(kRuleZero, 3, profile, 0, 0xFFFFu << shift));
    list.insert(env, udfRule(kRuleExact, 4, profile, value, 0xFFFFu << shift));
    list.insert(env, udfRule(openRule, 5, profile, value, 0xFFF8u << shift));
    for (unsigned rule : {kRuleExact, openRule}) env.host.readBackRule(rule);

    // Send the case's key with its neighbours: the count one either way, the L4 flag
    // inverted, and keys of the other profiles
    std::vector<fa::Key> keys;
    fa::Key key = windowKey(rng, profile, c.windowLen, c.l4Valid, c.l4Offset);
    keys.push_back(key);
    for (int step : {-1, 1}) {
      fa::Key neighbour = key;
      neighbour.window_len = unsigned(std::max(0, std::min(127, int(c.windowLen) + step)));
      keys.push_back(neighbour);
    }
    fa::Key flipped = key;
    flipped.l4_valid = !key.l4_valid;
    keys.push_back(flipped);
    fa::Key garbage = key;
    for (unsigned i = std::min(c.windowLen, fa::kWindowBytes); i < fa::kWindowBytes; ++i) garbage.window[i] = 0;
    keys.push_back(garbage);
    for (unsigned other = 0; other < 4; ++other) {
      if (other == profile) continue;
      fa::Key otherKey = windowKey(rng, other, c.windowLen, c.l4Valid, c.l4Offset);
      keys.push_back(otherKey);
    }
    std::string what = std::string(fa::profile_label(profile)) + " chunk " + std::to_string(chunk) + ", " + c.what;
    sendChecked(env, list, keys, what.c_str());

    // Remove the case's rules, so that the partition ends empty
    list.remove(env, kRuleZero);
    list.remove(env, kRuleExact);
    list.remove(env, openRule);
    ++index;
  }
  runDone(env, mac::setupPartitionRaw(profile, false, profile, positions));
  env.progress("%s chunk %u: %zu cases", fa::profile_label(profile), chunk, sizeof kExtractCases / sizeof kExtractCases[0]);
}

// The set's own chunk half of the time, otherwise any chunk
fa::UdfChunkCfg randomChunk(Rng& rng, const fa::UdfChunkCfg& usual) {
  if (rng.below(2)) return usual;
  return {rng.below(4) != 0, rng.below(2), rng.below(64)};
}

}  // namespace

TB_TEST(t_udf_extract, 1501) {
  mac::setUp(env);
  RuleList list;
  for (unsigned profile = 0; profile < fa::kNumProfiles; ++profile) {
    list.insert(env, udfRule(kRuleCatchAll + profile, 6, profile, 0, 0));
  }

  // Run the cases on each chunk of each profile
  for (unsigned profile = 0; profile < fa::kNumProfiles; ++profile) {
    for (unsigned chunk = 0; chunk < fa::kUdfChunks; ++chunk) extractSweep(env, list, profile, chunk);
  }

  // A key of profile 3 takes no chunk, whatever the configuration
  for (unsigned profile = 0; profile < fa::kNumProfiles; ++profile) {
    for (unsigned chunk = 0; chunk < fa::kUdfChunks; ++chunk)
      runDone(env, fa::cmd_setup_udf(profile, chunk, {true, fa::kAnchorL3, 0}));
  }
  std::vector<fa::Key> reserved;
  for (unsigned i = 0; i < 16; ++i) reserved.push_back(windowKey(env.rng(), fa::kReserved, 64, true, 0));
  sendChecked(env, list, reserved, "profile 3");
  env.host.checkReserved("after the profile 3 keys");
  checkUdfRegisters(env, "after the sweeps");
  env.host.checkOccupancy("after the sweeps");
}

TB_TEST(t_udf_setup, 1502) {
  env.startUp();

  // Install a UDF set through the engine with its own chunks
  GeneratedSet generated = generateSet(env, fa::RuleStyle::kUdf, 600, env.seed());
  const fa::RuleSet& set = generated.set;
  unsigned udfPositions = 0;
  for (unsigned p = 0; p < fa::kNumPartitions; ++p) {
    const fa::PartCfg& part = generated.parts[p];
    if (!part.enable) continue;
    runDone(env, fa::cmd_setup_partition(p, part));
    std::string text;
    for (uint16_t position : part.pos) {
      text += " " + std::to_string(position);
      udfPositions += position >= 346;
    }
    env.progress("partition %u: %s%s", p, fa::profile_label(part.profile), text.c_str());
  }

  // The plan must gather some UDF bits, so that SETUP_UDF also moves keys between buckets
  env.check(udfPositions > 0, "no partition gathers a UDF position");
  for (unsigned p = 0; p < fa::kNumProfiles; ++p) {
    for (unsigned c = 0; c < fa::kUdfChunks; ++c) runDone(env, fa::cmd_setup_udf(p, c, set.udf[p][c]));
  }
  std::vector<fa::Command> loads;
  for (unsigned index : actionsOf(set.rules)) loads.push_back(fa::cmd_write_action(index, set.actions.table[index]));
  for (unsigned profile = 0; profile < fa::kNumProfiles; ++profile) {
    loads.push_back(fa::cmd_write_default(profile, false, set.actions.default_action[profile]));
  }
  for (const fa::Rule& rule : set.rules) loads.push_back(fa::cmd_insert(rule));
  loadCommands(env, loads);
  env.progress("%zu rules in, %u TCAM entries", env.reference.current().installed_rules().size(),
               env.reference.current().tcam_occupancy());
  checkUdfRegisters(env, "after the set's chunks");

  // Keys at full rate, with SETUP_UDF among the other commands
  auto generator = std::make_shared<fa::KeyGenerator>(env.seed() * 3 + 1);
  generator->set_udf(set.udf);
  generator->set_profiles(4);
  auto rules = std::make_shared<std::vector<fa::Rule>>(set.rules);
  env.keys.setSource([generator, rules]() { return generator->draw(*rules, 0.6, 0.3); });
  KeyTraffic traffic;
  traffic.mode = KeyMode::kFull;
  env.keys.setTraffic(traffic);
  env.keys.setBudget(40000);
  uint64_t checkedBefore = env.results.checked();
  std::vector<unsigned> actionIndices = actionsOf(set.rules);
  Rng& rng = env.rng();
  unsigned setups = 0;
  while (env.keys.budget() > 0) {
    if (env.reference.pushed() - env.reference.popped() >= 6) {
      env.host.poll();
      continue;
    }
    unsigned draw = rng.below(8);
    if (draw < 3) {
      unsigned profile = rng.below(4);
      unsigned chunk = rng.below(2);
      fa::UdfChunkCfg usual = profile < fa::kNumProfiles ? set.udf[profile][chunk] : fa::UdfChunkCfg{};
      env.host.push(fa::cmd_setup_udf(profile, chunk, randomChunk(rng, usual)));
      ++setups;
    } else if (draw < 5) {
      const fa::Rule& rule = set.rules[rng.below(uint32_t(set.rules.size()))];
      env.host.push(rng.below(2) ? fa::cmd_delete(rule.number) : fa::cmd_insert(rule));
    } else {
      env.host.push(randomCommand(env, actionIndices));
    }
  }
  waitResults(env);
  env.host.drain();
  env.progress("%u SETUP_UDF among the commands, %llu results checked", setups,
               (unsigned long long)(env.results.checked() - checkedBefore));
  env.check(setups > 100, "only %u SETUP_UDF pushed", setups);
  checkUdfRegisters(env, "after the stream");

  // Read the configuration back after each of a run of single changes
  for (unsigned i = 0; i < 12; ++i) {
    unsigned profile = rng.below(fa::kNumProfiles);
    unsigned chunk = rng.below(2);
    runDone(env, fa::cmd_setup_udf(profile, chunk, randomChunk(rng, set.udf[profile][chunk])));
    checkUdfRegisters(env, "after one SETUP_UDF");
  }
  env.host.checkOccupancy("after the stream");
}

TB_TEST(t_udf_args, 1503) {
  mac::setUp(env);
  Rng& rng = env.rng();
  RuleList list;
  runDone(env, fa::cmd_setup_udf(fa::kIpv4, 0, {true, fa::kAnchorL3, 0}));
  runDone(env, fa::cmd_setup_udf(fa::kIpv4, 1, {true, fa::kAnchorL4, 2}));

  // A UDF insert leaves its value and mask in ARG15 and ARG16
  const uint32_t value = 0x00005A5A;
  const uint32_t mask = 0x0000FFFF;
  list.insert(env, udfRule(40, 2, fa::kIpv4, value, mask));
  env.host.readBackRule(40);
  env.check(env.apb.read(reg::argOffset(15)) == value && env.apb.read(reg::argOffset(16)) == mask,
            "ARG15 and ARG16 hold the UDF insert's words");

  // An insert that writes only ARG0 to ARG14 must take no UDF from them
  fa::Rule deny;
  deny.number = 20;
  deny.action = 1;
  fa::Rule permit;
  permit.number = 60;
  permit.action = 3;
  list.insert(env, deny);
  list.insert(env, permit);
  env.check(env.apb.read(reg::argOffset(15)) == value && env.apb.read(reg::argOffset(16)) == mask,
            "ARG15 and ARG16 still hold the stale words");
  env.host.readBackRule(20);

  // Keys with the chunk equal to the stale value, with another value and without the chunk
  std::vector<fa::Key> keys;
  for (unsigned i = 0; i < 8; ++i) {
    fa::Key with = randomKey(rng, fa::kIpv4);
    with.window[0] = 0x5A;
    with.window[1] = 0x5A;
    with.window_len = 64;
    keys.push_back(with);
    fa::Key other = with;
    other.window[1] = 0x5B;
    keys.push_back(other);
    fa::Key without = with;
    without.window_len = 1;
    keys.push_back(without);
  }
  unsigned plainHits = 0;
  for (const fa::Key& key : keys) {
    plainHits += fa::linear_search(list.rules, key, mac::actionSet(), env.reference.current().udf_config()).rule == 20;
  }
  env.check(plainHits == keys.size(), "the rule list gives rule 20 for %u of %zu keys", plainHits, keys.size());
  sendChecked(env, list, keys, "stale ARG15 and ARG16");
  env.progress("%zu keys with and without the chunk hit the plain rule", keys.size());

  // Values outside the mask are refused, each bit alone, on a free and an installed number
  uint32_t occupancy[fa::kNumBanks + 1];
  for (unsigned bank = 0; bank < fa::kNumBanks; ++bank) occupancy[bank] = env.apb.read(uint16_t(reg::kBankOcc + 4 * bank));
  occupancy[fa::kNumBanks] = env.apb.read(reg::kTcamOcc);
  for (unsigned bit : {0u, 7u, 15u, 16u, 24u, 31u}) {
    for (unsigned number : {70u, 20u}) {
      fa::Command bad = fa::cmd_insert(udfRule(number, 2, fa::kIpv4, 0, 0xFFFFFFFF));
      bad.args[15] = 1u << bit;
      bad.args[16] = ~(1u << bit);
      fa::Completion completion = env.host.run(bad);
      env.check(completion.status == fa::kBadArg, "value bit %u outside the mask on rule %u gave %s", bit, number,
                fa::status_name(completion.status));
    }
  }

  // A UDF on profile 3 and a SETUP_UDF of profile 3 are refused
  fa::Command reservedInsert = fa::cmd_insert(udfRule(71, 2, fa::kReserved, 0x1, 0x1));
  env.check(env.host.run(reservedInsert).status == fa::kBadArg, "UDF insert on profile 3 not refused");
  for (unsigned chunk = 0; chunk < fa::kUdfChunks; ++chunk) {
    fa::Completion completion = env.host.run(fa::cmd_setup_udf(fa::kReserved, chunk, {true, fa::kAnchorL4, 33}));
    env.check(completion.status == fa::kBadArg, "SETUP_UDF of profile 3 chunk %u gave %s", chunk,
              fa::status_name(completion.status));
  }

  // Nothing changed: occupancy, directory entries, configuration and lookups
  for (unsigned bank = 0; bank < fa::kNumBanks; ++bank) {
    uint32_t seen = env.apb.read(uint16_t(reg::kBankOcc + 4 * bank));
    env.check(seen == occupancy[bank], "BANK_OCC[%u] changed from %u to %u by refused commands", bank,
              occupancy[bank], seen);
  }
  env.check(env.apb.read(reg::kTcamOcc) == occupancy[fa::kNumBanks], "TCAM_OCC changed by refused commands");
  env.host.checkOccupancy("after the refused commands");
  for (unsigned number : {20u, 70u, 71u}) env.host.run(fa::cmd_raw_dir_read(number));
  checkUdfRegisters(env, "after the refused commands");
  sendChecked(env, list, keys, "after the refused commands");
  env.progress("15 refused commands changed nothing");

  // With bit 29 clear, value bits outside the mask in ARG15 and ARG16 are no fault
  env.host.writeArg(15, 0xFFFFFFFF);
  env.host.writeArg(16, 0);
  fa::Rule plain;
  plain.number = 50;
  plain.action = 4;
  list.insert(env, plain);
  env.host.readBackRule(50);

  // The UDF insert after it writes its own words again
  list.insert(env, udfRule(10, 5, fa::kIpv4, 0x12340000, 0xFFFF0000));
  env.host.readBackRule(10);
  std::vector<fa::Key> chunkKeys;
  for (unsigned i = 0; i < 8; ++i) {
    fa::Key key = randomKey(rng, fa::kIpv4);
    key.window_len = 64;
    key.l4_valid = true;
    key.l4_offset = 20;
    key.window[22] = 0x12;
    key.window[23] = i % 2 ? 0x34 : 0x35;
    chunkKeys.push_back(key);
  }
  sendChecked(env, list, chunkKeys, "UDF insert after a plain one");
  env.progress("a UDF insert after stale registers takes its own words");
}

TB_TEST(t_udf_raw_tcam, 1504) {
  mac::setUp(env);
  Rng& rng = env.rng();
  runDone(env, fa::cmd_setup_udf(fa::kIpv4, 0, {true, fa::kAnchorL3, 4}));
  runDone(env, fa::cmd_setup_udf(fa::kIpv4, 1, {true, fa::kAnchorL4, 0}));
  runDone(env, fa::cmd_setup_udf(fa::kIpv6, 0, {true, fa::kAnchorL3, 8}));
  runDone(env, fa::cmd_setup_udf(fa::kIpv6, 1, {true, fa::kAnchorL4, 4}));

  // IPv4 entry 6 over every lane bit, with a UDF on both chunks and their present bits
  fa::TcamEntry entry;
  entry.kind = fa::kKindIpv4;
  entry.state = fa::kValid;
  entry.rule = 33;
  entry.action = 7;
  entry.common_mask.put(90, 32, 0xFF0FFFFF);
  entry.common_value.put(122, 2, 3);
  entry.common_mask.put(122, 2, 3);
  entry.common_value.put(90, 32, 0xC00EBEEF);
  fa::TcamBits bits = entry.pack();

  std::vector<fa::Key> keys;
  for (unsigned i = 0; i < 6; ++i) {
    fa::Key key = randomKey(rng, fa::kIpv4);
    key.window_len = 64;
    key.window[4] = 0xBE;
    key.window[5] = 0xEF;
    key.l4_valid = true;
    key.l4_offset = 30;
    key.window[30] = 0xC0;
    key.window[31] = uint8_t(0x0E | (i << 4));
    keys.push_back(key);
    fa::Key absent = key;
    absent.l4_valid = false;
    keys.push_back(absent);
    fa::Key wrong = key;
    wrong.window[5] ^= 0x01;
    keys.push_back(wrong);
  }

  // Write words 0, 1, 3 and 4; the entry must stay empty until word 2
  for (unsigned word : {0u, 1u, 3u, 4u}) {
    runDone(env, fa::cmd_raw_tcam_write(6, word, fa::tcam_raw_word(bits, word)));
    env.check(env.apb.read(reg::kTcamOcc) == 0, "TCAM_OCC counts entry 6 before word 2 (after word %u)", word);
    env.results.keepResults(true);
    sendKeys(env, keys, mac::fullRate());
    for (const TakenResult& taken : env.results.taken()) {
      env.check(!(taken.result.hit && taken.result.rule == 33), "entry 6 matched after word %u only", word);
    }
    env.results.keepResults(false);
  }
  runDone(env, fa::cmd_raw_tcam_write(6, 2, fa::tcam_raw_word(bits, 2)));
  env.check(env.apb.read(reg::kTcamOcc) == 1, "TCAM_OCC does not count entry 6 after word 2");
  env.results.keepResults(true);
  sendKeys(env, keys, mac::fullRate());
  unsigned hits = 0;
  for (const TakenResult& taken : env.results.taken()) hits += taken.result.hit && taken.result.rule == 33;
  env.results.keepResults(false);
  env.check(hits > 0, "entry 6 never matched once valid");
  env.progress("entry 6 valid after word 2, %u of %zu keys hit it", hits, keys.size());

  // Read every word back, and words 5 to 7 are refused both ways
  for (unsigned word = 0; word < fa::kTcamWords; ++word) env.host.run(fa::cmd_raw_tcam_read(6, word));
  for (unsigned word = 5; word < 8; ++word) {
    fa::Completion read = env.host.run(fa::cmd_raw_tcam_read(6, word));
    env.check(read.status == fa::kBadArg, "RAW_TCAM_READ word %u gave %s", word, fa::status_name(read.status));
    fa::Completion write = env.host.run(fa::cmd_raw_tcam_write(6, word, fa::Word128{~0ull, ~0ull}));
    env.check(write.status == fa::kBadArg, "RAW_TCAM_WRITE word %u gave %s", word, fa::status_name(write.status));
  }
  for (unsigned word = 0; word < fa::kTcamWords; ++word) env.host.run(fa::cmd_raw_tcam_read(6, word));
  sendKeys(env, keys, mac::fullRate());

  // Word 4 keeps only data bits 19:0; write it all ones and read words 4 and 3 back
  runDone(env, fa::cmd_raw_tcam_write(6, 4, fa::Word128{~0ull, ~0ull}));
  fa::Completion word4 = env.host.run(fa::cmd_raw_tcam_read(6, 4));
  env.check(word4.data[0] == 0xFFFFF && word4.data[1] == 0 && word4.data[2] == 0 && word4.data[3] == 0,
            "word 4 reads %08x_%08x_%08x_%08x after an all-ones write", word4.data[3], word4.data[2], word4.data[1],
            word4.data[0]);
  env.host.run(fa::cmd_raw_tcam_read(6, 3));
  sendKeys(env, keys, mac::fullRate());

  // An IPv6 pair: odd entry first, word 2 last in each, chunk 0 in the even entry and chunk 1 in
  // the odd one
  fa::TcamEntry first;
  first.kind = fa::kKindIpv6First;
  first.state = fa::kValid;
  first.rule = 21;
  first.action = 9;
  first.common_value.put(90, 16, 0x1357);
  first.common_mask.put(90, 16, 0xFFFF);
  first.common_value.put(122, 1, 1);
  first.common_mask.put(122, 1, 1);
  fa::TcamEntry second = first;
  second.kind = fa::kKindIpv6Second;
  second.common_value = fa::CommonBits();
  second.common_mask = fa::CommonBits();
  second.common_value.put(106, 16, 0x2468);
  second.common_mask.put(106, 16, 0xFFF0);
  second.common_value.put(123, 1, 1);
  second.common_mask.put(123, 1, 1);
  std::vector<fa::Key> pairKeys;
  for (unsigned i = 0; i < 8; ++i) {
    fa::Key key = randomKey(rng, fa::kIpv6);
    key.window_len = 64;
    key.window[8] = 0x13;
    key.window[9] = 0x57;
    key.l4_valid = true;
    key.l4_offset = 40;
    key.window[44] = 0x24;
    key.window[45] = uint8_t(0x60 | i);
    pairKeys.push_back(key);
    fa::Key noFirst = key;
    noFirst.window_len = 9;
    pairKeys.push_back(noFirst);
    fa::Key noSecond = key;
    noSecond.window[44] = 0x25;
    pairKeys.push_back(noSecond);
  }
  fa::TcamBits secondBits = second.pack();
  fa::TcamBits firstBits = first.pack();
  for (unsigned word : {0u, 1u, 3u, 4u, 2u}) runDone(env, fa::cmd_raw_tcam_write(11, word, fa::tcam_raw_word(secondBits, word)));
  sendKeys(env, pairKeys, mac::fullRate());
  for (unsigned word : {0u, 1u, 3u, 4u}) {
    runDone(env, fa::cmd_raw_tcam_write(10, word, fa::tcam_raw_word(firstBits, word)));
    sendKeys(env, pairKeys, mac::fullRate());
  }
  runDone(env, fa::cmd_raw_tcam_write(10, 2, fa::tcam_raw_word(firstBits, 2)));
  env.results.keepResults(true);
  sendKeys(env, pairKeys, mac::fullRate());
  hits = 0;
  for (const TakenResult& taken : env.results.taken()) hits += taken.result.hit && taken.result.rule == 21;
  env.results.keepResults(false);
  env.check(hits > 0, "the IPv6 pair never matched once valid");
  env.progress("IPv6 pair valid after the even entry's word 2, %u of %zu keys hit it", hits, pairKeys.size());
  for (unsigned word = 0; word < fa::kTcamWords; ++word) {
    env.host.run(fa::cmd_raw_tcam_read(10, word));
    env.host.run(fa::cmd_raw_tcam_read(11, word));
  }
  env.host.checkOccupancy("after the raw TCAM writes");
}

}  // namespace tb
