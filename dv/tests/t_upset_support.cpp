// Upset test support

#include "upset.h"

namespace tb {
namespace upset {

namespace {

const char* kindName(unsigned kind) {
  static const char* const names[4] = {"SLOT", "DIRECTORY", "LINK", "MISMATCH"};
  return names[kind & 3];
}

bool sameLocation(const Location& a, const Location& b) {
  return a.memory == b.memory && a.row == b.row && a.bit == b.bit;
}

}  // namespace

fa::InsertTrace trial(const fa::Model& model, const fa::Rule& rule) {
  fa::Model copy = model;
  copy.execute(fa::cmd_insert(rule));
  return copy.last_insert();
}

fa::InsertTrace planFourCopies(Env& env, const fa::Rule& rule) {
  fa::InsertTrace plan = trial(env.reference.current(), rule);
  if (plan.status != fa::kDone || plan.copy_addresses.size() != 4 || plan.total_moves ||
      plan.where != fa::InsertWhere::kPartition) {
    env.abort("scenario: rule %u should take four bank copies without moves (%s)", rule.number,
              place::traceText(plan).c_str());
  }
  return plan;
}

Location locateLinkBit(Env& env, place::DirBackdoor& backdoor, unsigned address, unsigned bit) {
  runDone(env, fa::cmd_raw_link_write(address, false, 0));
  std::vector<uint32_t> clean = backdoor.snapshot();
  runDone(env, fa::cmd_raw_link_write(address, false, 1u << bit));
  std::vector<uint32_t> one = backdoor.snapshot();
  runDone(env, fa::cmd_raw_link_write(address, false, 3u << (bit - 1)));
  std::vector<uint32_t> two = backdoor.snapshot();
  runDone(env, fa::cmd_raw_link_write(address, false, 0));
  std::vector<Location> firstChange = backdoor.changes(clean, one);
  std::vector<Location> secondChange = backdoor.changes(one, two);
  if (firstChange.size() != 2 || secondChange.size() != 2) {
    env.abort("backdoor: raw link writes of slot 0x%04x changed %zu and %zu macro bits, expected 2 and 2",
              address, firstChange.size(), secondChange.size());
  }
  Location target = firstChange[0];
  if (sameLocation(firstChange[0], secondChange[0]) || sameLocation(firstChange[0], secondChange[1])) {
    target = firstChange[1];
  }
  return target;
}

// The first write changes the bit and the parity bit, the second a neighbour bit and the parity
// bit, so the parity bit 31 itself cannot be found this way
Location locateEntryBit(Env& env, place::DirBackdoor& backdoor, unsigned rule, unsigned entryBit) {
  unsigned neighbourBit = entryBit == 38 || entryBit + 1 == 31 ? entryBit - 1 : entryBit + 1;
  uint64_t saved = env.reference.current().directory(rule);
  std::vector<uint32_t> clean = backdoor.snapshot();
  runDone(env, fa::cmd_raw_dir_write(rule, uint64_t{1} << entryBit));
  std::vector<uint32_t> one = backdoor.snapshot();
  runDone(env, fa::cmd_raw_dir_write(rule, uint64_t{1} << entryBit | uint64_t{1} << neighbourBit));
  std::vector<uint32_t> two = backdoor.snapshot();
  runDone(env, fa::cmd_raw_dir_write(rule, saved));
  std::vector<Location> firstChange = backdoor.changes(clean, one);
  std::vector<Location> secondChange = backdoor.changes(one, two);
  std::vector<Location> left = backdoor.changes(clean, backdoor.snapshot());
  if (firstChange.size() != 2 || secondChange.size() != 2 || !left.empty()) {
    env.abort("backdoor: raw directory writes changed %zu, %zu and %zu macro bits, expected 2, 2 and 0",
              firstChange.size(), secondChange.size(), left.size());
  }
  Location target = firstChange[0];
  if (sameLocation(firstChange[0], secondChange[0]) || sameLocation(firstChange[0], secondChange[1])) {
    target = firstChange[1];
  }
  env.progress("entry %u bit %u is macro %u row %u bit %u", rule, entryBit, target.memory, target.row,
               target.bit);
  return target;
}

Outcome outcome(const char* name, fa::Model model, const fa::Command& command) {
  fa::Completion completion = model.execute(command);
  fa::InsertTrace trace = model.last_insert();
  return {name, std::move(model), completion, trace};
}

void settle(Env& env, const Outcome& chosen, const char* what) {
  fa::Completion seen;
  bool same = env.reference.settle(chosen.after, chosen.completion, &seen);
  env.check(same, "%s: outcome %s expects %s, seen %s", what, chosen.name.c_str(),
            fa::to_string(chosen.completion).c_str(), fa::to_string(seen).c_str());
}

fa::Completion expectError(Env& env, const fa::Command& command, unsigned kind, unsigned address,
                           const char* what) {
  fa::Completion completion = env.host.run(command);
  unsigned seenKind = (completion.data[0] >> 16) & 3;
  unsigned seenAddress = completion.data[0] & 0x1fff;
  env.progress("%s: %s", what, fa::to_string(completion).c_str());
  env.check(completion.status == fa::kEcc && seenKind == kind && seenAddress == address,
            "%s: expected PARITY kind %u at 0x%04x, seen %s kind %u at 0x%04x", what, kind, address,
            fa::status_name(completion.status), seenKind, seenAddress);
  return completion;
}

void expectInsertError(Env& env, unsigned kind, unsigned address) {
  env.host.drain();
  const fa::Completion& completion = env.host.history().back();
  env.progress("insert: %s", fa::to_string(completion).c_str());
  env.check(completion.status == fa::kEcc && completion.data[0] == (kind << 16 | address),
            "insert: expected PARITY kind %s at 0x%04x", kindName(kind), address);
}

void readLinks(Env& env, unsigned rule) {
  const fa::Model& model = env.reference.current();
  std::vector<fa::Command> reads = {fa::cmd_raw_dir_read(rule)};
  for (const fa::CopyAddr& copy : model.linked_copies(rule)) {
    reads.push_back(fa::cmd_raw_link_read(copy.addr, copy.tcam));
  }
  for (const fa::Command& read : reads) {
    while (env.reference.pushed() - env.reference.popped() >= kQueueDepth / 2) env.host.poll();
    env.host.push(read);
  }
  env.host.drain();
}

void readBuckets(Env& env, const std::vector<fa::CopyAddr>& copies) {
  for (const fa::CopyAddr& copy : copies) {
    place::readBucket(env, copy.addr >> 10, (copy.addr >> 2) & 0xff);
  }
}

Covered coveredRules() {
  Covered rules;
  rules.rule = place::ipv4Rule(20, 21, 0xc0a81230, 30);
  rules.rule.frame_len_low = 64;
  rules.cover = place::ipv4Rule(10, 11, 0xc0a81200, 24);
  rules.neighbour = place::ipv4Rule(21, 22, 0xc0a81340, 32);
  return rules;
}

void installCover(Env& env, place::KeyPool& keys, const Covered& rules, bool misses) {
  std::vector<fa::Key> pool;
  for (const fa::Rule& each : {rules.rule, rules.cover, rules.neighbour}) {
    std::vector<fa::Key> some = place::hitsOf(env, each, 16);
    pool.insert(pool.end(), some.begin(), some.end());
    if (!misses) continue;
    some = place::missesOf(env, each, 5);
    pool.insert(pool.end(), some.begin(), some.end());
  }
  keys.set(pool);
  keys.start(KeyMode::kFull);
  place::insert(env, rules.cover);
  place::insert(env, rules.neighbour);
  const std::vector<fa::CopyAddr>& copies = env.reference.current().copies_of(rules.cover.number);
  if (copies.size() != 1 || !copies[0].tcam) {
    env.abort("scenario: rule %u should take one TCAM entry", rules.cover.number);
  }
}

}  // namespace upset
}  // namespace tb
