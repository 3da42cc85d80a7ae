// Uncorrectable second half of a pair that misses

#include <algorithm>

#include "Vfa_acl_top.h"
#include "ecc.h"

namespace tb {
namespace {

constexpr unsigned kGathered = 0x0b5d;
constexpr unsigned kDamaged = 300;
constexpr unsigned kNeighbour = 310;
constexpr unsigned kCover = 400;

// Halves of the damaged pair that a key of the group matches
struct Group {
  const char* name;
  bool even;
  bool odd;
  std::vector<fa::Key> keys;
};

fa::Word128 pairDst() { return word128(0x20010db8ffff0000ull, 0xc0a80001ull); }

// Damaged rule compares fields in both halves, so each half can miss on its own
fa::Rule damagedRule() {
  fa::Rule rule = ecc::ipv6At(kDamaged, 5, kGathered);
  rule.dst = pairDst();
  rule.dst_len = 128;
  rule.proto = 17;
  rule.proto_any = false;
  rule.sport_low = rule.sport_high = 5000;
  rule.vlan = 100;
  rule.vlan_any = false;
  rule.dscp = 10;
  rule.dscp_mask = 0x3f;
  return rule;
}

// Clean pair with the same gathered bits and destination, and another source
fa::Rule neighbourRule() {
  fa::Rule rule = place::ipv6Rule(kNeighbour, 10, word128(0x20010db8ull << 32, 1u << 20 | kGathered), 128);
  rule.dst = pairDst();
  rule.dst_len = 128;
  return rule;
}

fa::Key groupKey(Rng& rng, const fa::Rule& damaged, const fa::Rule& neighbour, bool even, bool odd) {
  fa::Key key = keyForRule(rng, damaged);

  // Miss the first half, keeping the gathered bits and the cover rule's prefix
  if (!even) {
    switch (rng.below(4)) {
      case 0:
        key.src = neighbour.src;
        break;
      case 1: {
        unsigned bit = 16 + rng.below(48);
        key.src.set_bit(bit, !key.src.bit(bit));
        break;
      }
      case 2:
        key.proto ^= uint8_t(1u << rng.below(8));
        break;
      default:
        key.sport ^= uint16_t(1u << rng.below(16));
        break;
    }
  }

  // Miss the second half
  if (!odd) {
    switch (rng.below(3)) {
      case 0: {
        unsigned bit = rng.below(128);
        key.dst.set_bit(bit, !key.dst.bit(bit));
        break;
      }
      case 1:
        key.vlan ^= uint16_t(1u << rng.below(12));
        break;
      default:
        key.dscp ^= uint8_t(1u << rng.below(6));
        break;
    }
  }
  return key;
}

// Every kept result must equal the model's, and the error flag must come only from matching keys
void checkResults(Env& env, const std::vector<fa::Key>& matching, const char* what) {
  const fa::Model& model = env.reference.current();
  unsigned differences = 0;
  uint64_t errors = 0;
  uint64_t expectedErrors = 0;
  for (const TakenResult& taken : env.results.taken()) {
    fa::Result expected = model.lookup(taken.key).result;
    fa::Result seen = taken.result;
    seen.color = fa::kColorNone;
    if (seen != expected && ++differences <= 5) {
      env.fail("%s: key %s gives %s, the model %s", what, fa::to_string(taken.key).c_str(),
               resultText(seen).c_str(), resultText(expected).c_str());
    }
    errors += seen.error;
    expectedErrors += expected.error;
  }
  env.check(!env.results.taken().empty(), "%s: no result taken", what);
  env.check(expectedErrors == matching.size(), "%s: the model flags %llu results, %zu keys match the pair",
            what, (unsigned long long)expectedErrors, matching.size());
  env.check(errors == expectedErrors, "%s: %llu results carry the error flag, the model gives %llu", what,
            (unsigned long long)errors, (unsigned long long)expectedErrors);
  env.progress("%s: %zu results checked, %llu with the error flag", what, env.results.taken().size(),
               (unsigned long long)errors);
  env.results.keepResults(false);
}

// Send keys at full rate and compare the results and the uncorrectable record with the model
void sendRound(Env& env, const std::vector<fa::Key>& keys, const std::vector<fa::Key>& matching,
               const char* what) {
  fa::Model& model = env.reference.current();
  env.host.clearEcc(true, true);
  uint32_t before = env.apb.read(reg::kUncCount);
  uint32_t modelBefore = model.unc_count();
  ecc::recordLookups(env, keys);

  env.results.keepResults(true);
  ecc::sendFull(env, keys);
  ecc::settleFixes(env);
  checkResults(env, matching, what);

  uint32_t events = env.apb.read(reg::kUncCount) - before;
  uint32_t modelEvents = model.unc_count() - modelBefore;
  env.check(events == modelEvents, "%s: UNC_COUNT grew by %u, the model by %u", what, events, modelEvents);
  uint32_t status = env.apb.read(reg::kEccStatus);
  bool valid = status & reg::kEccUncValid;
  env.check(valid == ((model.ecc_status() & reg::kEccUncValid) != 0), "%s: UNC_VALID %u, the model %u", what,
            valid, (model.ecc_status() & reg::kEccUncValid) != 0);
  if (valid) {
    uint32_t address = env.apb.read(reg::kUncAddr);
    env.check(address == model.unc_addr(), "%s: UNC_ADDR 0x%04x, the model 0x%04x", what, address,
              model.unc_addr());
  }
  env.host.checkEcc(model, what);
}

}  // namespace

TB_TEST(t_ecc_pair_error_on_match, 961) {
  ecc::setUp(env);
  fa::Rule damaged = damagedRule();
  fa::Rule neighbour = neighbourRule();
  fa::Rule cover = place::ipv6Rule(kCover, 9, word128(0x20010db8ull << 32, 0), 64);
  fa::Rule plain = ecc::ipv4At(200, 3, kGathered);

  // Install the pairs, the cover rule and an IPv4 rule
  unsigned address = ecc::insertAt(env, damaged);
  unsigned neighbourAddress = ecc::insertAt(env, neighbour);
  place::insert(env, cover);
  ecc::insertAt(env, plain);
  env.check(address % 2 == 0, "rule %u starts at odd slot 0x%04x", kDamaged, address);
  env.progress("rule %u in slots 0x%04x and 0x%04x, rule %u at 0x%04x, rule %u in the TCAM", kDamaged, address,
               address + 1, kNeighbour, neighbourAddress, kCover);

  // Plant two bits in word 2 of the second half where no match looks
  unsigned check = fa::kSlotCheckLsb + env.rng().below(10);
  unsigned other = fa::kSlotCheckLsb + (check - fa::kSlotCheckLsb + 1 + env.rng().below(9)) % 10;
  if (env.rng().below(2)) other = 300 + env.rng().below(8);
  ecc::flipSlotBits(env, address + 1, {check, other});
  env.progress("bits %u and %u of slot 0x%04x flipped", check, other, address + 1);
  const fa::Model& model = env.reference.current();
  env.check(model.slot_status_at(address + 1) == fa::kEccUncorrectable && model.slot_status_at(address) == fa::kEccClean,
            "the model holds the halves as %u and %u, expected clean and uncorrectable",
            model.slot_status_at(address), model.slot_status_at(address + 1));

  // Read back both halves
  fa::Completion oddRead = env.host.run(fa::cmd_raw_slot_read(address + 1, 2));
  fa::Completion evenRead = env.host.run(fa::cmd_raw_slot_read(address, 2));
  env.check(oddRead.uncorrectable && !evenRead.uncorrectable && !evenRead.corrected,
            "raw reads: second half UNCORRECTABLE %u, first half flags %u %u", oddRead.uncorrectable,
            evenRead.corrected, evenRead.uncorrectable);

  // Draw keys in each group
  std::vector<Group> groups = {{"both halves miss", false, false, {}},
                               {"first half misses", false, true, {}},
                               {"second half misses", true, false, {}},
                               {"pair matches", true, true, {}}};
  for (Group& group : groups) {
    for (unsigned i = 0; i < 120; ++i) {
      group.keys.push_back(groupKey(env.rng(), damaged, neighbour, group.even, group.odd));
    }
    unsigned wrong = 0;
    for (const fa::Key& key : group.keys) {
      fa::Outcome outcome = model.lookup(key);
      bool match = group.even && group.odd;
      bool good = match ? outcome.result.error && outcome.unc.valid && outcome.unc.source == fa::kSrcSlot &&
                              outcome.unc.addr == address + 1 && !outcome.unc.more
                        : !outcome.result.error && !outcome.unc.valid && outcome.result.hit;
      wrong += !good;
    }
    env.check(wrong == 0, "%s: %u keys where the model gives another outcome than intended", group.name, wrong);
  }

  // Send the keys that miss the pair, alone
  std::vector<fa::Key> misses;
  for (unsigned g = 0; g < 3; ++g) misses.insert(misses.end(), groups[g].keys.begin(), groups[g].keys.end());
  std::vector<fa::Key> plainKeys = place::hitsOf(env, plain, 60);
  misses.insert(misses.end(), plainKeys.begin(), plainKeys.end());
  for (size_t i = misses.size(); i > 1; --i) std::swap(misses[i - 1], misses[env.rng().below(uint32_t(i))]);
  sendRound(env, misses, {}, "keys that miss the pair");

  // Alternate matching keys with the others
  const std::vector<fa::Key>& matching = groups[3].keys;
  std::vector<fa::Key> mixed;
  for (size_t i = 0; i < misses.size(); ++i) {
    if (i < matching.size()) mixed.push_back(matching[i]);
    mixed.push_back(misses[i]);
  }
  sendRound(env, mixed, matching, "matching keys between the others");

  // Check that the second half is kept as stored
  place::readBucket(env, ecc::bankOf(address), ecc::bucketOf(address));
}

}  // namespace tb
