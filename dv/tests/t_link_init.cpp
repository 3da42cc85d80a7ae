// Link words after the initialization

#include "place.h"

namespace tb {
namespace {

constexpr unsigned kMarkedEntry = 5;
constexpr uint32_t kMarkedLink = 0x00ABCDEF;

// Link words written by RAW_LINK_WRITE before the inserts and before the reset
const std::vector<std::pair<unsigned, uint32_t>>& tcamMarks() {
  static const std::vector<std::pair<unsigned, uint32_t>> marks = {
      {kMarkedEntry, kMarkedLink}, {0, 0x0FFFFFFF}, {2, 0x08002001}, {63, 0x05A5A5A5},
      {64, 0x0A5A5A5A}, {127, 0x0C0DE127}};
  return marks;
}

const std::vector<std::pair<unsigned, uint32_t>>& slotMarks() {
  static const std::vector<std::pair<unsigned, uint32_t>> marks = {
      {0x0000, 0x0FFFFFFF}, {0x0401, 0x08004002}, {0x0ABC, 0x00ABCDEF}, {0x1FFF, 0x0BEEF123}};
  return marks;
}

// Slot addresses read after each initialization: every 64th, the marked ones and a few at random
std::vector<unsigned> slotSample(Env& env) {
  std::vector<unsigned> addresses;
  for (unsigned address = 0; address < fa::kNumRules; address += 64) addresses.push_back(address);
  for (const auto& mark : slotMarks()) addresses.push_back(mark.first);
  for (unsigned i = 0; i < 16; ++i) addresses.push_back(env.rng().below(fa::kNumRules));
  return addresses;
}

// The model must know the word and hold 0 there, which is what the specification gives
void checkModelZero(Env& env, const fa::CopyAddr& copy, const char* what) {
  const fa::Model& model = env.reference.current();
  unsigned status = fa::kEccClean;
  uint32_t data = model.link_data(copy, &status);
  env.check(model.link_readable(copy) && data == 0 && status == fa::kEccClean,
            "model %s: %s link 0x%04x is %s, data 0x%07x", what, copy.tcam ? "TCAM" : "slot", copy.addr,
            model.link_readable(copy) ? "known" : "unknown", data);
}

// A RAW_LINK_READ completion of a zero link word with neither flag
bool zeroRead(const fa::Completion& seen) {
  return seen.opcode == fa::kOpRawLinkRead && seen.status == fa::kDone && seen.data[0] == 0 &&
         seen.data[1] == 0 && !seen.uncorrectable && !seen.corrected;
}

const char* kindOf(const fa::CopyAddr& copy) { return copy.tcam ? "TCAM entry" : "slot"; }

// Read the link words of the given copies and require 0 in each. The harness compares every
// completion with the model as well, so this check reports once for the batch.
void readZeroLinks(Env& env, const std::vector<fa::CopyAddr>& copies, const char* what) {
  std::vector<fa::Command> reads;
  for (const fa::CopyAddr& copy : copies) {
    checkModelZero(env, copy, what);
    reads.push_back(fa::cmd_raw_link_read(copy.addr, copy.tcam));
  }
  loadCommands(env, reads);

  const std::deque<fa::Completion>& history = env.host.history();
  if (history.size() < copies.size()) env.abort("%s: only %zu completions kept", what, history.size());
  unsigned nonzero = 0;
  size_t first = history.size() - copies.size();
  for (size_t i = 0; i < copies.size(); ++i) {
    const fa::Completion& seen = history[first + i];
    if (zeroRead(seen)) continue;
    if (++nonzero <= 4) {
      env.progress("%s: %s 0x%04x reads %s", what, kindOf(copies[i]), copies[i].addr, fa::to_string(seen).c_str());
    }
  }
  env.progress("%s: %zu link words read, %u not 0", what, copies.size(), nonzero);
  env.check(nonzero == 0, "%s: %u of %zu link words are not 0 with neither flag", what, nonzero, copies.size());
}

void checkAllLinks(Env& env, const char* what) {
  std::vector<fa::CopyAddr> entries;
  for (unsigned entry = 0; entry < fa::kNumTcamEntries; ++entry) entries.push_back({true, entry});
  readZeroLinks(env, entries, what);

  std::vector<fa::CopyAddr> slots;
  for (unsigned address : slotSample(env)) slots.push_back({false, address});
  readZeroLinks(env, slots, what);
}

// Release rst_ni and push a TCAM link read in the first cycle, which waits for the initialization
void releaseWithRead(Env& env, unsigned entry) {
  checkModelZero(env, {true, entry}, "after the release");
  env.releaseReset();
  env.host.assumeArgsReset();
  env.host.push(fa::cmd_raw_link_read(entry, true));
  uint32_t status = env.host.readStatus();
  env.check(status & reg::kStatusInitBusy, "STATUS 0x%08x right after the release, INIT_BUSY clear", status);
  env.waitInit();
  env.host.drain();
  env.check(env.host.history().size() == 1, "%zu completions after the first push, expected 1",
            env.host.history().size());
  if (env.host.history().empty()) return;
  const fa::Completion& seen = env.host.history().back();
  env.progress("TCAM entry %u pushed in the first cycle reads %s", entry, fa::to_string(seen).c_str());
  env.check(zeroRead(seen), "TCAM entry %u pushed in the first cycle is not 0 with neither flag", entry);
}

// TCAM rules of two copies. Both port ranges expand to two prefixes, and with no partition
// enabled the retry puts one range on a checker, which leaves two combinations.
fa::Rule twoCopyRule(unsigned number, unsigned actionIndex, unsigned profile, uint32_t base) {
  fa::Rule rule = profile == fa::kIpv6
                      ? place::ipv6Rule(number, actionIndex, word128(0x20010db800000000ull | base, 0), 64)
                      : place::ipv4Rule(number, actionIndex, 0x0a000000u | base, 21);
  rule.sport_low = 1000;
  rule.sport_high = 1023;
  rule.dport_low = 1000;
  rule.dport_high = 1023;
  return rule;
}

void insertTcam(Env& env, const fa::Rule& rule, unsigned copies) {
  fa::InsertTrace trace = place::insert(env, rule);
  env.progress("rule %u: %s", rule.number, place::traceText(trace).c_str());
  if (trace.status != fa::kDone || trace.where != fa::InsertWhere::kTcam || trace.copies != copies) {
    env.abort("scenario: rule %u should take %u TCAM copies", rule.number, copies);
  }
}

}  // namespace

TB_TEST(t_tcam_link_init, 515) {
  env.setWatchdog(5000000);

  // Power up from the seed's random flops with random macros
  env.assertReset();
  env.fillRams(true);
  env.tick(5);
  releaseWithRead(env, fa::kNumTcamEntries - 1);
  checkAllLinks(env, "after power-up");

  // Mark TCAM and slot link words, then let TCAM inserts link their copies
  env.apb.write(reg::kCtrl, reg::kCtrlEnable);
  place::writeActions(env);
  for (const auto& mark : tcamMarks()) runDone(env, fa::cmd_raw_link_write(mark.first, true, mark.second));
  for (const auto& mark : slotMarks()) runDone(env, fa::cmd_raw_link_write(mark.first, false, mark.second));
  fa::Rule first = twoCopyRule(40, 1, fa::kIpv4, 0x1200);
  fa::Rule second = twoCopyRule(41, 2, fa::kIpv6, 0x3400);
  fa::Rule third = twoCopyRule(42, 3, fa::kIpv4, 0x5600);
  insertTcam(env, first, 2);
  insertTcam(env, second, 2);

  // Read back the words the reset must clear
  std::vector<fa::Command> reads;
  for (unsigned entry = 0; entry < 8; ++entry) reads.push_back(fa::cmd_raw_link_read(entry, true));
  for (const auto& mark : tcamMarks()) reads.push_back(fa::cmd_raw_link_read(mark.first, true));
  for (const auto& mark : slotMarks()) reads.push_back(fa::cmd_raw_link_read(mark.first, false));
  loadCommands(env, reads);
  const fa::Model& model = env.reference.current();
  unsigned set = 0;
  for (unsigned entry = 0; entry < fa::kNumTcamEntries; ++entry) set += model.link({true, entry}) != 0;
  env.progress("%u TCAM link words hold bits before the reset", set);
  if (model.link({true, kMarkedEntry}) != kMarkedLink || set < tcamMarks().size()) {
    env.abort("scenario: TCAM entry %u should hold 0x%08x", kMarkedEntry, kMarkedLink);
  }

  // Reset with keys at full rate and link writes, reads and an insert queued
  place::KeyPool pool(env);
  std::vector<fa::Key> keys;
  for (const fa::Rule& rule : {first, second, third}) {
    std::vector<fa::Key> some = place::hitsOf(env, rule, 8);
    keys.insert(keys.end(), some.begin(), some.end());
  }
  pool.set(keys);
  pool.start(KeyMode::kFull);
  env.host.push(fa::cmd_insert(third));
  for (unsigned entry = 100; entry < 104; ++entry) {
    env.host.push(fa::cmd_raw_link_write(entry, true, 0x0100000u * (entry - 99) + entry));
    env.host.push(fa::cmd_raw_link_read(entry, true));
  }
  env.tick(60);
  env.progress("reset with %zu keys in flight and %llu commands outstanding", env.results.outstanding(),
               (unsigned long long)(env.reference.pushed() - env.reference.popped()));
  env.assertReset();
  env.tick(8);
  releaseWithRead(env, kMarkedEntry);
  checkAllLinks(env, "after the reset in traffic");

  // The cleared TCAM takes the rules again
  env.apb.write(reg::kCtrl, reg::kCtrlEnable);
  place::writeActions(env);
  insertTcam(env, first, 2);
  loadCommands(env, {fa::cmd_raw_link_read(0, true), fa::cmd_raw_link_read(1, true)});
  readZeroLinks(env, {{true, 2}, {true, 3}, {true, kMarkedEntry}}, "after a new insert");
}

}  // namespace tb
