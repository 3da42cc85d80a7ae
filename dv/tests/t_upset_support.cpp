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

// The link word is written raw, so the first write changes the bit alone and the second one
// neighbour bit, check bits included
Location locateLinkBit(Env& env, place::DirBackdoor& backdoor, unsigned address, unsigned bit) {
  auto write = [&](uint64_t word) {
    runDone(env, fa::cmd_raw_link_write(address, false, uint32_t(word & ((1u << fa::kLinkW) - 1)), true,
                                        unsigned(word >> fa::kLinkW) & 0x7f));
  };
  unsigned neighbourBit = bit == 0 ? 1 : bit - 1;
  write(0);
  std::vector<uint32_t> clean = backdoor.snapshot();
  write(uint64_t{1} << bit);
  std::vector<uint32_t> one = backdoor.snapshot();
  write(uint64_t{1} << bit | uint64_t{1} << neighbourBit);
  std::vector<uint32_t> two = backdoor.snapshot();
  write(0);
  std::vector<Location> firstChange = backdoor.changes(clean, one);
  std::vector<Location> secondChange = backdoor.changes(one, two);
  std::vector<Location> left = backdoor.changes(clean, backdoor.snapshot());
  if (firstChange.size() != 1 || secondChange.size() != 1 || !left.empty() ||
      sameLocation(firstChange[0], secondChange[0])) {
    env.abort("backdoor: raw link writes of slot 0x%04x changed %zu, %zu and %zu macro bits, expected 1, 1 and 0",
              address, firstChange.size(), secondChange.size(), left.size());
  }
  return firstChange[0];
}

// The entry is written raw from zero, so each write changes the bit or its neighbour alone, and
// the stored word is put back as it was
Location locateEntryBit(Env& env, place::DirBackdoor& backdoor, unsigned rule, unsigned entryBit) {
  auto write = [&](uint64_t word) {
    runDone(env, fa::cmd_raw_dir_write(rule, word & ((uint64_t{1} << fa::kDirEntryW) - 1), true,
                                       unsigned(word >> fa::kDirEntryW) & 0x7f));
  };
  unsigned neighbourBit = entryBit == 0 ? 1 : entryBit - 1;
  uint64_t saved = env.reference.current().directory(rule);
  std::vector<uint32_t> original = backdoor.snapshot();
  write(0);
  std::vector<uint32_t> clean = backdoor.snapshot();
  write(uint64_t{1} << entryBit);
  std::vector<uint32_t> one = backdoor.snapshot();
  write(uint64_t{1} << entryBit | uint64_t{1} << neighbourBit);
  std::vector<uint32_t> two = backdoor.snapshot();
  write(saved);
  std::vector<Location> firstChange = backdoor.changes(clean, one);
  std::vector<Location> secondChange = backdoor.changes(one, two);
  std::vector<Location> left = backdoor.changes(original, backdoor.snapshot());
  if (firstChange.size() != 1 || secondChange.size() != 1 || !left.empty() ||
      sameLocation(firstChange[0], secondChange[0])) {
    env.abort("backdoor: raw directory writes changed %zu, %zu and %zu macro bits, expected 1, 1 and 0",
              firstChange.size(), secondChange.size(), left.size());
  }
  Location target = firstChange[0];
  env.progress("entry %u bit %u is macro %u row %u bit %u", rule, entryBit, target.memory, target.row,
               target.bit);
  return target;
}

std::vector<Location> locateEntryUpset(Env& env, place::DirBackdoor& backdoor, unsigned rule, unsigned entryBit,
                                       unsigned bits) {
  std::vector<Location> locations;
  for (unsigned i = 0; i < bits; ++i) {
    locations.push_back(locateEntryBit(env, backdoor, rule, (entryBit + i) % fa::kDirWordW));
  }
  return locations;
}

std::vector<Location> locateLinkUpset(Env& env, place::DirBackdoor& backdoor, unsigned address, unsigned bit,
                                      unsigned bits) {
  std::vector<Location> locations;
  for (unsigned i = 0; i < bits; ++i) {
    locations.push_back(locateLinkBit(env, backdoor, address, (bit + i) % fa::kLinkWordW));
  }
  return locations;
}

void plantLinkUpset(Env& env, unsigned address, unsigned bits) {
  uint32_t link = env.reference.current().link_data({false, address});
  unsigned check = unsigned(fa::link_word(link) >> fa::kLinkW) & 0x7f;
  runDone(env, fa::cmd_raw_link_write(address, false, link, bits > 0, check ^ ((1u << bits) - 1)));
}

void plantEntryUpset(Env& env, unsigned rule, uint64_t entry, unsigned bits) {
  entry &= (uint64_t{1} << fa::kDirEntryW) - 1;
  unsigned check = unsigned(fa::dir_word(entry) >> fa::kDirEntryW) & 0x7f;
  runDone(env, fa::cmd_raw_dir_write(rule, entry, bits > 0, check ^ ((1u << bits) - 1)));
}

void setUpsetBits(Env& env, unsigned bits) {
  fa::Model::set_default_upset_bits(bits);
  env.reference.current().set_upset_bits(bits);
  env.progress("upsets flip %u stored bit%s", bits, bits == 1 ? "" : "s");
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
            "%s: expected ECC kind %u at 0x%04x, seen %s kind %u at 0x%04x", what, kind, address,
            fa::status_name(completion.status), seenKind, seenAddress);
  return completion;
}

void expectInsertError(Env& env, unsigned kind, unsigned address) {
  env.host.drain();
  const fa::Completion& completion = env.host.history().back();
  env.progress("insert: %s", fa::to_string(completion).c_str());
  env.check(completion.status == fa::kEcc && completion.data[0] == (kind << 16 | address),
            "insert: expected ECC kind %s at 0x%04x", kindName(kind), address);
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
