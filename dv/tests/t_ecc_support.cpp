// ECC test support

#include <cstdio>

#include "ecc.h"
#include "fa_ecc_matrix.h"

namespace tb {
namespace ecc {

const std::vector<SlotField>& slotFields() {
  static const std::vector<SlotField> fields = {
      {"addr", 0, 128},           {"addr_len_a", 128, 8},    {"addr_len_b", 136, 6},
      {"sport", 142, 16},         {"sport_len", 158, 5},     {"dport", 163, 16},
      {"dport_len", 179, 5},      {"proto", 184, 8},         {"proto_any", 192, 1},
      {"dscp", 193, 6},           {"dscp_mask", 199, 6},     {"tcp_flags", 205, 8},
      {"tcp_flags_mask", 213, 8}, {"in_port", 221, 6},       {"in_port_mask", 227, 6},
      {"frag", 233, 2},           {"frag_mask", 235, 2},     {"vlan", 237, 12},
      {"vlan_any", 249, 1},       {"range_req", 256, 16},    {"rule", kSlotRuleLow, 13},
      {"action", 285, 11},        {"state", kSlotStateLow, 2}, {"kind", 298, 2},
      {"alt_bucket", 300, 8},     {"check bits", fa::kSlotCheckLsb, 10}};
  return fields;
}

unsigned coveredSlotBit(Rng& rng) {
  unsigned index = rng.below(fa::kEccSlotDataW + fa::kEccSlotCheckW);
  return index < fa::kEccSlotDataW ? fa::slot_code_bit(index) : fa::kSlotCheckLsb + index - fa::kEccSlotDataW;
}

void flipSlotBits(Env& env, unsigned address, const std::vector<unsigned>& bits) {
  fa::SlotBits image = env.reference.current().slot_at(address);
  unsigned words = 0;
  for (unsigned bit : bits) {
    image.set_bit(bit, !image.bit(bit));
    words |= 1u << (bit / 128);
  }
  for (unsigned word = 0; word < 3; ++word) {
    if (words >> word & 1) {
      runDone(env, fa::cmd_raw_slot_write(address, word, fa::slot_raw_word(image, word), true));
    }
  }
}

void flipActionBits(Env& env, unsigned index, const std::vector<unsigned>& bits) {
  uint64_t stored = env.reference.current().action_word_at(index);
  for (unsigned bit : bits) stored ^= uint64_t{1} << bit;
  fa::Action action = fa::Action::unpack(uint32_t(stored & 0x7fffffff));
  runDone(env, fa::cmd_write_action(index, action, true, unsigned(stored >> fa::kActionW) & 0x7f));
}

fa::CounterWords flippedCounter(fa::CounterWords words, const std::vector<unsigned>& bits) {
  for (unsigned bit : bits) {
    if (bit < 64) {
      words.packets ^= uint64_t{1} << bit;
    } else if (bit == 64) {
      words.sat_packets = !words.sat_packets;
    } else if (bit < 73) {
      words.packet_check ^= 1u << (bit - 65);
    } else if (bit < 137) {
      words.bytes ^= uint64_t{1} << (bit - 73);
    } else if (bit == 137) {
      words.sat_bytes = !words.sat_bytes;
    } else if (bit == 138) {
      words.error = !words.error;
    } else {
      words.byte_check ^= 1u << (bit - 139);
    }
  }
  return words;
}

void writeCounterRaw(Env& env, unsigned rule, const fa::CounterWords& words) {
  runDone(env, fa::cmd_raw_cnt_write_raw(rule, words));
}

void flipDirectoryBits(Env& env, unsigned rule, const std::vector<unsigned>& bits) {
  uint64_t stored = env.reference.current().directory(rule);
  for (unsigned bit : bits) stored ^= uint64_t{1} << bit;
  uint64_t entry = stored & ((uint64_t{1} << fa::kDirEntryW) - 1);
  runDone(env, fa::cmd_raw_dir_write(rule, entry, true, unsigned(stored >> fa::kDirEntryW) & 0x7f));
}

void flipLinkBits(Env& env, unsigned address, const std::vector<unsigned>& bits) {
  uint64_t stored = env.reference.current().link({false, address});
  for (unsigned bit : bits) stored ^= uint64_t{1} << bit;
  uint32_t link = uint32_t(stored & ((1u << fa::kLinkW) - 1));
  runDone(env, fa::cmd_raw_link_write(address, false, link, true, unsigned(stored >> fa::kLinkW) & 0x7f));
}

std::string eventText(const fa::EccEvent& event) {
  if (!event.valid) return "none";
  char text[64];
  std::snprintf(text, sizeof text, "source %u address 0x%04x%s", event.source, event.addr,
                event.more ? " more" : "");
  return text;
}

void expectEvent(Env& env, const fa::EccEvent& event, unsigned source, unsigned address, bool more,
                 const char* what) {
  env.check(event.valid && event.source == source && event.addr == address && event.more == more,
            "%s: the model gives %s, expected source %u address 0x%04x%s", what,
            eventText(event).c_str(), source, address, more ? " more" : "");
}

void recordLookups(Env& env, const std::vector<fa::Key>& keys) {
  fa::Model& model = env.reference.current();
  std::vector<fa::FixPosts> posts;
  for (const fa::Key& key : keys) {
    fa::Outcome outcome = model.lookup(key);
    model.record_uncorrectable(outcome.unc);
    model.record_corrected(outcome.cor);
    bool seen = false;
    for (const fa::FixPosts& earlier : posts) {
      seen = seen || (earlier.bucket_valid == outcome.posts.bucket_valid &&
                      earlier.bank_mask == outcome.posts.bank_mask && earlier.bucket == outcome.posts.bucket &&
                      earlier.action_valid == outcome.posts.action_valid &&
                      earlier.action == outcome.posts.action);
    }
    if (!seen && (outcome.posts.bucket_valid || outcome.posts.action_valid)) posts.push_back(outcome.posts);
  }
  for (const fa::FixPosts& post : posts) model.post_fixes(post);
}

fa::Outcome sendChecked(Env& env, const fa::Key& key, const char* what) {
  env.host.clearEcc(true, true);
  fa::Outcome outcome = env.reference.current().lookup(key);
  KeyTraffic traffic;
  traffic.mode = KeyMode::kGaps;
  sendKeys(env, {key}, traffic);
  settleFixes(env);
  recordLookups(env, {key});
  env.host.checkEcc(env.reference.current(), what);
  return outcome;
}

void settleFixes(Env& env, unsigned cycles) {
  env.host.drain();
  env.tick(cycles);
}

uint64_t scrubReads(Env& env) {
  uint32_t status = env.apb.read(reg::kScrubStatus);
  return uint64_t(status >> 16) * fa::kNumBuckets + (status & 0xff);
}

uint64_t walkSteps(Env& env) {
  uint32_t status = env.apb.read(reg::kWalkStatus);
  return uint64_t(status >> 16) * fa::kNumRules + (status & 0x1fff);
}

void runScrub(Env& env, unsigned reads) {
  env.host.drain();
  fa::Model& model = env.reference.current();
  uint64_t first = scrubReads(env);
  uint64_t modelFirst = uint64_t(model.scrub_passes()) * fa::kNumBuckets + (model.scrub_pointer() & 0xff);
  env.check(first == modelFirst, "SCRUB_STATUS gives %llu reads before the scrub, the model %llu",
            (unsigned long long)first, (unsigned long long)modelFirst);
  uint32_t ctrl = env.apb.read(reg::kCtrl);
  env.apb.write(reg::kCtrl, ctrl | reg::kCtrlScrubEn);
  uint64_t start = env.cycle();
  while (scrubReads(env) < first + reads) {
    if (env.cycle() - start > 40ull * reads + 20000) {
      env.abort("%llu of %u scrub reads made in %llu cycles",
                (unsigned long long)(scrubReads(env) - first), reads,
                (unsigned long long)(env.cycle() - start));
    }
    env.tick(16);
  }

  // Stop, let the last reads and their fixes finish, and repeat the reads on the model
  env.apb.write(reg::kCtrl, ctrl & ~reg::kCtrlScrubEn);
  settleFixes(env);
  uint64_t last = scrubReads(env);
  model.scrub(unsigned(last - first));
  uint32_t position = env.apb.read(reg::kScrubPos);
  env.check(position == model.scrub_pos(), "SCRUB_POS 0x%08x after %llu scrub reads, the model 0x%08x",
            position, (unsigned long long)(last - first), model.scrub_pos());
  env.progress("scrub reads %llu to %llu done", (unsigned long long)first, (unsigned long long)last - 1);
  env.host.checkEcc(env.reference.current(), "after the scrub reads");
}

void runWalk(Env& env, unsigned steps) {
  env.host.drain();
  fa::Model& model = env.reference.current();
  uint64_t first = walkSteps(env);
  uint32_t ctrl = env.apb.read(reg::kCtrl);
  env.apb.write(reg::kCtrl, ctrl | reg::kCtrlWalkEn);
  uint64_t start = env.cycle();
  while (walkSteps(env) < first + steps) {
    if (env.cycle() - start > 40ull * steps + 20000) {
      env.abort("%llu of %u walk steps made in %llu cycles", (unsigned long long)(walkSteps(env) - first),
                steps, (unsigned long long)(env.cycle() - start));
    }
    env.tick(64);
  }
  env.apb.write(reg::kCtrl, ctrl & ~reg::kCtrlWalkEn);
  settleFixes(env, 100);
  uint64_t last = walkSteps(env);
  model.walk(unsigned(last - first));
  uint32_t status = env.apb.read(reg::kWalkStatus);
  env.check(status == model.walk_status(), "WALK_STATUS 0x%08x, the model 0x%08x", status,
            model.walk_status());
  env.progress("walk steps %llu to %llu done", (unsigned long long)first, (unsigned long long)last - 1);
  env.host.checkEcc(env.reference.current(), "after the walk steps");
}

void setUp(Env& env) {
  env.startUp();
  place::writeActions(env);
  setupPartition(env, 0, fa::kIpv4, positionsFrom(kPosLane0));
  setupPartition(env, 1, fa::kIpv6, positionsFrom(kPosLane0));
}

fa::Rule ipv4At(unsigned number, unsigned actionIndex, unsigned gathered) {
  return place::ipv4Rule(number, actionIndex, 0x0a000000u | (gathered & 0xffff));
}

fa::Rule ipv6At(unsigned number, unsigned actionIndex, unsigned gathered) {
  return place::ipv6Rule(number, actionIndex, word128(0x20010db8ull << 32, gathered & 0xffff), 128);
}

fa::ActionSet actionSet() {
  fa::ActionSet actions;
  for (unsigned index = 1; index < 64; ++index) actions.table[index] = action(true, index);
  actions.default_action[fa::kIpv4] = action(false, 0, 1);
  actions.default_action[fa::kIpv6] = action(false, 0, 2);
  fa::Action failSafe = action(false, 0, 3);
  failSafe.cpu_copy = true;
  actions.fail_safe = {failSafe, failSafe};
  return actions;
}

unsigned insertAt(Env& env, const fa::Rule& rule) {
  fa::InsertTrace trace = place::insert(env, rule);
  const std::vector<fa::CopyAddr>& copies = env.reference.current().copies_of(rule.number);
  if (trace.status != fa::kDone || copies.size() != 1 || copies[0].tcam) {
    env.abort("insert of rule %u did not give one bank copy (%s)", rule.number,
              fa::status_name(trace.status));
  }
  return copies[0].addr;
}

unsigned bankOf(unsigned address) { return (address >> 10) & 7; }

unsigned bucketOf(unsigned address) { return (address >> 2) & 0xff; }

void sendFull(Env& env, const std::vector<fa::Key>& keys) {
  KeyTraffic traffic;
  traffic.mode = KeyMode::kFull;
  sendKeys(env, keys, traffic);
}

void checkLinear(Env& env, const std::vector<fa::Rule>& rules, const char* what) {
  fa::ActionSet actions = actionSet();
  unsigned differences = 0;
  for (const TakenResult& taken : env.results.taken()) {
    fa::Result expected = fa::linear_search(rules, taken.key, actions);
    fa::Result seen = taken.result;
    seen.color = fa::kColorNone;
    if (seen != expected && ++differences <= 5) {
      env.fail("%s: result %s, linear search %s", what, resultText(seen).c_str(),
               resultText(expected).c_str());
    }
  }
  env.check(!env.results.taken().empty(), "%s: no result taken", what);
  env.results.keepResults(false);
}

void checkEmpty(Env& env, unsigned stride) {
  env.reference.setSnapshots(false);
  std::vector<fa::Command> reads;
  for (unsigned address = 0; address < fa::kNumRules; ++address) reads.push_back(fa::cmd_raw_slot_read(address, 2));
  for (unsigned index = 0; index < fa::kNumActions; ++index) reads.push_back(fa::cmd_read_action(index));
  for (unsigned index = 0; index < fa::kNumRules; index += stride) {
    reads.push_back(fa::cmd_raw_dir_read(index));
    reads.push_back(fa::cmd_raw_link_read(index, false));
    reads.push_back(fa::cmd_raw_cnt_read(index, index & 1));
  }
  env.progress("reading back %zu words of the tables", reads.size());
  loadCommands(env, reads);
  env.reference.setSnapshots(true);
  env.host.checkOccupancy("tables after the reset");

  // Set up every partition and miss with every key
  for (unsigned p = 0; p < fa::kNumPartitions; ++p) {
    fa::PartCfg config = partition(p % 2, positionsFrom(p < 2 ? kPosLane0 : kPosSport));
    runDone(env, fa::cmd_setup_partition(p, config));
  }
  std::vector<fa::Key> keys;
  for (unsigned i = 0; i < 2000; ++i) keys.push_back(randomKey(env.rng(), i % 2));
  uint64_t hits = env.results.hitCount();
  sendFull(env, keys);
  env.check(env.results.hitCount() == hits, "%llu keys hit a rule in empty tables",
            (unsigned long long)(env.results.hitCount() - hits));
}

place::BankBackdoor::Location plantTracked(Env& env, place::BankBackdoor& backdoor, unsigned address,
                                           unsigned bit) {
  std::vector<uint32_t> before = backdoor.snapshot();
  flipSlotBits(env, address, {bit});
  std::vector<place::BankBackdoor::Location> changed = backdoor.changes(before, backdoor.snapshot());
  if (changed.size() != 1) {
    env.abort("backdoor: planting bit %u of slot 0x%04x changed %zu macro bits, expected 1", bit, address,
              changed.size());
  }
  return changed[0];
}

}  // namespace ecc
}  // namespace tb
