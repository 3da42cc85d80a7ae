// UDF test support

#include "udf.h"

#include <algorithm>

namespace tb {
namespace udf {

fa::UdfChunkCfg chunk(unsigned anchor, unsigned offset, bool enable) {
  fa::UdfChunkCfg cfg;
  cfg.enable = enable;
  cfg.anchor = anchor;
  cfg.offset = offset;
  return cfg;
}

void setChunk(Env& env, unsigned profile, unsigned chunkIndex, const fa::UdfChunkCfg& cfg) {
  runDone(env, fa::cmd_setup_udf(profile, chunkIndex, cfg));
  uint32_t seen = env.apb.read(reg::udfCfgOffset(profile, chunkIndex));
  uint32_t expected = env.reference.current().udf_cfg_register(profile, chunkIndex);
  env.check(seen == expected, "UDF_CFG[%u][%u] reads 0x%08x after SETUP_UDF, the model 0x%08x", profile,
            chunkIndex, seen, expected);
}

void checkConfig(Env& env, const char* what) {
  for (unsigned profile = 0; profile < fa::kNumProfiles; ++profile) {
    for (unsigned c = 0; c < fa::kUdfChunks; ++c) {
      uint32_t seen = env.apb.read(reg::udfCfgOffset(profile, c));
      uint32_t expected = env.reference.current().udf_cfg_register(profile, c);
      env.check(seen == expected, "%s: UDF_CFG[%u][%u] reads 0x%08x, the model 0x%08x", what, profile, c, seen,
                expected);
    }
  }
}

fa::Rule withUdf(fa::Rule rule, uint32_t value, uint32_t mask) {
  rule.udf_valid = true;
  rule.udf_value = value & mask;
  rule.udf_mask = mask;
  return rule;
}

bool fillWindow(Rng& rng, fa::Key& key, const fa::UdfConfig& config, uint32_t chunks, unsigned present) {
  for (uint8_t& byte : key.window) byte = uint8_t(rng.next());
  key.l4_valid = rng.below(4) != 0;
  key.l4_offset = rng.below(fa::kWindowBytes);
  key.window_len = rng.below(fa::kWindowBytes + 1);
  if (present == 0) return true;
  if (key.profile >= fa::kNumProfiles) return false;
  const auto& cfgs = config[key.profile];

  // Put the L4 header where every chunk anchored on it fits
  unsigned l4Limit = fa::kWindowBytes - 1;
  for (unsigned c = 0; c < fa::kUdfChunks; ++c) {
    if (!(present >> c & 1)) continue;
    if (!cfgs[c].enable || cfgs[c].offset > fa::kWindowBytes - 2) return false;
    if (cfgs[c].anchor == fa::kAnchorL4) {
      key.l4_valid = true;
      l4Limit = std::min(l4Limit, fa::kWindowBytes - 2 - cfgs[c].offset);
    }
  }
  if (key.l4_valid) key.l4_offset = std::min(key.l4_offset, l4Limit);

  // Make the window long enough and write the chunks, first byte in bits 15:8
  unsigned end = 0;
  for (unsigned c = 0; c < fa::kUdfChunks; ++c) {
    if (present >> c & 1) end = std::max(end, fa::udf_position(key, cfgs[c]) + 2);
  }
  switch (rng.below(4)) {
    case 0: key.window_len = rng.range(end, fa::kWindowBytes); break;
    case 1: key.window_len = rng.range(fa::kWindowBytes + 1, 127); break;
    default: key.window_len = fa::kWindowBytes; break;
  }
  for (unsigned c = 0; c < fa::kUdfChunks; ++c) {
    if (!(present >> c & 1)) continue;
    unsigned pos = fa::udf_position(key, cfgs[c]);
    uint16_t value = uint16_t(chunks >> (16 * c));
    key.window[pos] = uint8_t(value >> 8);
    key.window[pos + 1] = uint8_t(value);
  }

  // Two chunks on one byte cannot both take their values
  fa::UdfChunks taken = fa::extract_udf(key, config);
  for (unsigned c = 0; c < fa::kUdfChunks; ++c) {
    if ((present >> c & 1) && (!taken.has(c) || taken.value[c] != uint16_t(chunks >> (16 * c)))) return false;
  }
  return true;
}

fa::Key withChunks(Rng& rng, fa::Key key, const fa::UdfConfig& config, uint32_t chunks, unsigned present) {
  for (unsigned attempt = 0; attempt < 64; ++attempt) {
    if (fillWindow(rng, key, config, chunks, present)) return key;
  }

  // A chunk that is disabled or lies past the window cannot be given, so the key goes without it
  fillWindow(rng, key, config, 0, 0);
  return key;
}

namespace {

unsigned maskedChunks(uint32_t mask) { return ((mask & kChunk0) ? 1u : 0u) | ((mask & kChunk1) ? 2u : 0u); }

fa::Key baseHit(Rng& rng, const fa::Rule& rule) {
  return rule.profile == fa::kMac ? mac::macHit(rng, rule) : keyForRule(rng, rule);
}

}  // namespace

fa::Key hit(Rng& rng, const fa::Rule& rule, const fa::UdfConfig& config) {
  uint32_t mask = fa::rule_udf_mask(rule);
  uint32_t chunks = (fa::rule_udf_value(rule) & mask) | (uint32_t(rng.next()) & ~mask);
  unsigned present = maskedChunks(mask) | unsigned(rng.below(4));
  fa::Key key = baseHit(rng, rule);
  if (fillWindow(rng, key, config, chunks, present)) return key;
  return withChunks(rng, key, config, chunks, maskedChunks(mask));
}

fa::Key flipBit(Rng& rng, const fa::Rule& rule, const fa::UdfConfig& config, unsigned bit) {
  uint32_t mask = fa::rule_udf_mask(rule);
  uint32_t chunks = (fa::rule_udf_value(rule) & mask) | (uint32_t(rng.next()) & ~mask);
  chunks ^= 1u << bit;
  return withChunks(rng, baseHit(rng, rule), config, chunks, maskedChunks(mask) | maskedChunks(1u << bit));
}

fa::Key absent(Rng& rng, const fa::Rule& rule, const fa::UdfConfig& config, unsigned chunkIndex) {
  fa::Key key = hit(rng, rule, config);
  if (key.profile >= fa::kNumProfiles) return key;
  const fa::UdfChunkCfg& cfg = config[key.profile][chunkIndex];
  if (cfg.anchor == fa::kAnchorL4 && rng.below(2)) {
    key.l4_valid = false;
    return key;
  }
  unsigned pos = fa::udf_position(key, cfg);
  key.window_len = rng.range(0, pos + 1);
  return key;
}

fa::Key edge(Rng& rng, const fa::Rule& rule, const fa::UdfConfig& config, unsigned chunkIndex, bool inside) {
  fa::Key key = hit(rng, rule, config);
  if (key.profile >= fa::kNumProfiles) return key;
  unsigned pos = fa::udf_position(key, config[key.profile][chunkIndex]);
  key.window_len = std::min(pos + (inside ? 2 : 1), fa::kWindowBytes);
  return key;
}

std::vector<fa::Key> keysAround(Rng& rng, const std::vector<fa::Rule>& rules, const fa::UdfConfig& config,
                                unsigned hits, unsigned flips) {
  std::vector<fa::Key> keys;
  for (const fa::Rule& rule : rules) {
    uint32_t mask = fa::rule_udf_mask(rule);
    for (unsigned i = 0; i < hits; ++i) keys.push_back(hit(rng, rule, config));

    // Invert masked bits, or any bit of a rule without a UDF mask
    std::vector<unsigned> bits;
    for (unsigned bit = 0; bit < 32; ++bit) {
      if ((mask >> bit & 1) || mask == 0) bits.push_back(bit);
    }
    for (unsigned i = 0; i < flips; ++i) keys.push_back(flipBit(rng, rule, config, bits[rng.below(uint32_t(bits.size()))]));

    // Drop each masked chunk, and cut the window at its last byte
    for (unsigned c = 0; c < fa::kUdfChunks; ++c) {
      if (!((mask >> (16 * c)) & 0xffff)) continue;
      keys.push_back(absent(rng, rule, config, c));
      keys.push_back(edge(rng, rule, config, c, true));
      keys.push_back(edge(rng, rule, config, c, false));
    }
  }
  return keys;
}

fa::Key windowKey(Rng& rng, unsigned profile) {
  fa::Key key = profile == fa::kMac ? mac::randomMacKey(rng) : tb::randomKey(rng, profile);
  fillWindow(rng, key, fa::UdfConfig{}, 0, 0);
  return key;
}

void checkLinear(Env& env, const std::vector<fa::Rule>& rules, const fa::ActionSet& actions, const char* what) {
  const fa::UdfConfig& config = env.reference.current().udf_config();
  unsigned differences = 0;
  for (const TakenResult& taken : env.results.taken()) {
    fa::Result expected = fa::linear_search(rules, taken.key, actions, config);
    fa::Result seen = taken.result;
    seen.color = fa::kColorNone;
    if (seen != expected && ++differences <= 5) {
      env.fail("%s: key %s gave %s, linear search %s", what, keyText(taken.key).c_str(), resultText(seen).c_str(),
               resultText(expected).c_str());
    }
  }
  env.check(!env.results.taken().empty(), "%s: no result taken", what);
  env.results.keepResults(false);
}

void sendChecked(Env& env, const std::vector<fa::Key>& keys, const KeyTraffic& traffic,
                 const std::vector<fa::Rule>& rules, const fa::ActionSet& actions, const char* what) {
  env.results.keepResults(true);
  sendKeys(env, keys, traffic);
  env.check(env.results.taken().size() == keys.size(), "%s: %zu results for %zu keys", what,
            env.results.taken().size(), keys.size());
  unsigned hits = 0;
  for (const TakenResult& taken : env.results.taken()) hits += taken.result.hit;
  checkLinear(env, rules, actions, what);
  env.progress("%s: %zu keys, %u hits", what, keys.size(), hits);
}

void poolKeys(Env& env, place::KeyPool& pool, const std::vector<fa::Rule>& rules, unsigned perRule) {
  const fa::UdfConfig& config = env.reference.current().udf_config();
  std::vector<fa::Key> keys;
  for (const fa::Rule& rule : rules) {
    for (unsigned i = 0; i < perRule; ++i) keys.push_back(hit(env.rng(), rule, config));
    keys.push_back(windowKey(env.rng(), rule.profile));
  }
  pool.add(keys);
}

unsigned valueBit(unsigned kind, unsigned bit) {
  switch (kind) {
    case fa::kKindIpv4: return 64 + bit;
    case fa::kKindIpv6First: return 193 + bit;
    case fa::kKindIpv6Second: return 142 + bit - 16;
    default: return 96 + bit;
  }
}

unsigned maskBit(unsigned kind, unsigned bit) {
  switch (kind) {
    case fa::kKindIpv4: return 96 + bit;
    case fa::kKindIpv6First: return 209 + bit;
    case fa::kKindIpv6Second: return 158 + bit - 16;
    default: return bit < 16 ? 163 + bit : 205 + bit - 16;
  }
}

fa::Rule storedUdf(fa::Rule rule, const fa::SlotBits& stored) {
  fa::Slot slot = fa::Slot::unpack(stored);
  uint32_t keep = slot.kind == fa::kKindIpv6First ? kChunk1 : slot.kind == fa::kKindIpv6Second ? kChunk0 : 0;
  uint32_t mask = (fa::rule_udf_mask(rule) & keep) | fa::slot_udf_mask(slot);
  uint32_t value = (fa::rule_udf_value(rule) & keep) | fa::slot_udf_value(slot);
  return withUdf(rule, value, mask);
}

std::vector<fa::Outcome> upsetSlot(Env& env, const fa::Rule& rule, unsigned address,
                                   const std::vector<unsigned>& bits, const char* what) {
  Rng& rng = env.rng();
  const fa::UdfConfig& config = env.reference.current().udf_config();
  ecc::flipSlotBits(env, address, bits);
  const fa::SlotBits stored = env.reference.current().slot_at(address);
  std::vector<fa::Outcome> outcomes;
  outcomes.push_back(ecc::sendChecked(env, hit(rng, rule, config), what));
  outcomes.push_back(ecc::sendChecked(env, hit(rng, storedUdf(rule, stored), config), what));
  return outcomes;
}

void restoreSlot(Env& env, unsigned address, const fa::SlotBits& clean) {
  for (unsigned word = 0; word < 3; ++word) {
    runDone(env, fa::cmd_raw_slot_write(address, word, fa::slot_raw_word(clean, word)));
  }
  env.check(env.reference.current().slot_at(address) == clean, "slot 0x%04x not restored in the model", address);
}

void flipTcamBits(Env& env, unsigned entry, const std::vector<unsigned>& bits) {
  fa::TcamBits image = env.reference.current().tcam(entry);
  unsigned words = 0;
  for (unsigned bit : bits) {
    image.set_bit(bit, !image.bit(bit));
    words |= 1u << (bit / 128);
  }

  // Write word 2, which holds the state, last
  for (unsigned word : {0u, 1u, 3u, 4u, 2u}) {
    if (words >> word & 1) runDone(env, fa::cmd_raw_tcam_write(entry, word, fa::tcam_raw_word(image, word)));
  }
}

}  // namespace udf
}  // namespace tb
