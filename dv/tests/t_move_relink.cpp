// Copy lists followed by relocations past failing entries and stale neighbours

#include <stdexcept>
#include <vector>

#include "place.h"
#include "upset.h"

namespace tb {
namespace {

using place::traceText;
using upset::readLinks;
using upset::trial;

constexpr unsigned kAnchor = 200;
constexpr unsigned kAttempts = 64;

// Rule numbers of the two-copy rules, the inserted rules and their action indices
constexpr unsigned kPairRule = 15;
constexpr unsigned kOtherPairRule = 16;
constexpr unsigned kIncomingRule = 50;
constexpr unsigned kLandingRule = 51;
constexpr unsigned kSecondIncomingRule = 52;

void startBanks(Env& env) {
  env.startUp();
  place::writeActions(env);
  setupPartition(env, 0, fa::kIpv4, positionsFrom(kPosLane0));
}

std::vector<fa::Key> keysOf(Env& env, const std::vector<fa::Rule>& rules, unsigned hits) {
  std::vector<fa::Key> keys;
  for (const fa::Rule& rule : rules) {
    std::vector<fa::Key> some = place::hitsOf(env, rule, hits);
    keys.insert(keys.end(), some.begin(), some.end());
    some = place::missesOf(env, rule, hits / 4 + 1);
    keys.insert(keys.end(), some.begin(), some.end());
  }
  return keys;
}

unsigned halfOf(unsigned address) { return (address >> 10) & 1; }
unsigned bucketOf(unsigned address) { return (address >> 2) & 0xff; }

unsigned hashOf(unsigned half, unsigned gathered) {
  return half ? fa::hash_h1(gathered) : fa::hash_h0(gathered);
}

// A layout rule with candidate buckets bucket0 and bucket1 exists only when some gathered value
// hashes to both
bool reachable(unsigned bucket0, unsigned bucket1) {
  unsigned gathered = place::gatheredFor(bucket0, bucket1);
  return fa::hash_h0(gathered) == bucket0 && fa::hash_h1(gathered) == bucket1;
}

// Candidate buckets in bank order, given one bucket in a half and the other in the other half
unsigned bucket0Of(unsigned half, unsigned bucket, unsigned other) { return half ? other : bucket; }
unsigned bucket1Of(unsigned half, unsigned bucket, unsigned other) { return half ? bucket : other; }

// Fill a bucket with residents whose alternate is the full anchor bucket, so none can move
bool fillStuck(place::Layout& layout, unsigned half, unsigned bucket) {
  if (bucket == kAnchor || !reachable(bucket0Of(half, bucket, kAnchor), bucket1Of(half, bucket, kAnchor))) {
    return false;
  }
  for (unsigned placed = 0; layout.room(half, bucket); ++placed) {
    if (placed == fa::kSlotsPerBucket) return false;
    layout.put(bucket0Of(half, bucket, kAnchor), bucket1Of(half, bucket, kAnchor), half);
  }
  return true;
}

// A full bucket of stuck residents in the given half, usable beside the bucket named
bool fullBeside(place::Layout& layout, unsigned half, unsigned beside, unsigned first,
                const std::vector<unsigned>& avoid, unsigned* chosen) {
  for (unsigned step = 0; step < 32; ++step) {
    unsigned other = (first + 7 * step) & 0xff;
    bool used = other == kAnchor;
    for (unsigned bucket : avoid) used = used || bucket == other;
    if (used || !reachable(bucket0Of(half ^ 1, beside, other), bucket1Of(half ^ 1, beside, other))) continue;
    if (!fillStuck(layout, half, other)) continue;
    *chosen = other;
    return true;
  }
  return false;
}

// Rule with one copy whose candidates are a bucket of the given half and a bucket of the other
fa::Rule besideRule(place::Layout& layout, unsigned number, unsigned half, unsigned bucket, unsigned other,
                    unsigned actionIndex) {
  return layout.rule(number, bucket0Of(half, bucket, other), bucket1Of(half, bucket, other), actionIndex);
}

fa::Rule pairRule(unsigned number, unsigned actionIndex, uint32_t high, unsigned gathered) {
  return place::ipv4Rule(number, actionIndex, high | (gathered & ~1u), 31);
}

// Every bucket that holds a copy of the rule or is its alternate
std::vector<unsigned> bucketsOf(const fa::Model& model, unsigned rule) {
  std::vector<unsigned> buckets;
  for (const fa::CopyAddr& copy : model.copies_of(rule)) {
    if (copy.tcam) continue;
    buckets.push_back(bucketOf(copy.addr));
    buckets.push_back(fa::Slot::unpack(model.slot_at(copy.addr)).alt_bucket);
  }
  return buckets;
}

fa::Command linkUpset(const fa::Model& model, unsigned address) {
  uint32_t link = model.link_data({false, address});
  unsigned check = unsigned(fa::link_word(link) >> fa::kLinkW) & 0x7f;
  return fa::cmd_raw_link_write(address, false, link, true, check ^ 3);
}

fa::Link readLink(Env& env, unsigned address, fa::Completion* read = nullptr) {
  fa::Completion completion = env.host.run(fa::cmd_raw_link_read(address, false));
  if (read) *read = completion;
  return fa::Link::unpack(completion.data[0]);
}

std::string linkText(const fa::Link& link) {
  char text[96];
  std::snprintf(text, sizeof text, "next %u:0x%04x prev %u:0x%04x", link.next_valid, link.next, link.prev_valid,
                link.prev);
  return text;
}

// A two-copy rule and a rule whose insert moves one of its copies
struct MoveScenario {
  fa::Rule pair;
  fa::Rule incoming;
  fa::CopyAddr moved;
  fa::CopyAddr stays;
  unsigned to = 0;
};

// Build the layout in which the insert of the incoming rule moves the pair's copy of the given
// index (0 the tail, 1 the head) and nothing else, found on a copy of the model
MoveScenario planHeadMove(Env& env, place::Layout** built, unsigned index) {
  for (unsigned attempt = 0; attempt < kAttempts; ++attempt) {
    auto* layout = new place::Layout(env, 0, fa::kIpv4, kAnchor, kAnchor);
    try {
      MoveScenario scenario;
      unsigned gathered = place::gatheredFor(30 + 3 * attempt, 60 + 5 * attempt);
      scenario.pair = pairRule(kPairRule, 40, 0x0a0c0000u, gathered);
      layout->insert(scenario.pair);
      std::vector<fa::CopyAddr> copies = layout->model().copies_of(kPairRule);
      if (copies.size() != 2 || copies[0].tcam || copies[1].tcam) throw std::logic_error("copies");
      scenario.moved = copies[index];
      scenario.stays = copies[index ^ 1];
      unsigned half = halfOf(scenario.moved.addr);
      unsigned bucket = bucketOf(scenario.moved.addr);
      if (bucketOf(scenario.stays.addr) == bucket) throw std::logic_error("one bucket");
      if (!fillStuck(*layout, half, bucket)) throw std::logic_error("fill");
      unsigned other = 0;
      if (!fullBeside(*layout, half ^ 1, bucket, 77 + attempt, bucketsOf(layout->model(), kPairRule), &other)) {
        throw std::logic_error("other");
      }
      scenario.incoming = besideRule(*layout, kIncomingRule, half, bucket, other, 33);
      fa::InsertTrace expected = trial(layout->model(), scenario.incoming);
      if (expected.status != fa::kDone || expected.moves.size() != 1 || expected.moves[0].from != scenario.moved.addr) {
        throw std::logic_error("trial");
      }
      scenario.to = expected.moves[0].to;
      *built = layout;
      return scenario;
    } catch (const std::logic_error&) {
      delete layout;
    }
  }
  env.abort("scenario: no layout in %u attempts moves copy %u of rule %u", kAttempts, index, kPairRule);
}

// The stored entry with two bits inverted, written in raw mode with its own check bits
fa::Command entryPairUpset(const fa::Model& model, unsigned rule, unsigned firstBit) {
  uint64_t word = model.directory(rule);
  word ^= uint64_t{3} << firstBit;
  uint64_t entry = word & ((uint64_t{1} << fa::kDirEntryW) - 1);
  unsigned check = unsigned(word >> fa::kDirEntryW) & 0x7f;
  return fa::cmd_raw_dir_write(rule, entry, true, check);
}

// Move the head copy of a rule whose entry is uncorrectable, with the inverted pair at firstBit
void moveHeadPastFailingEntry(Env& env, unsigned firstBit) {
  env.progress("entry bits %u and %u inverted", firstBit, firstBit + 1);
  startBanks(env);
  place::KeyPool keys(env);
  place::Layout* layout = nullptr;
  MoveScenario scenario = planHeadMove(env, &layout, 1);
  std::vector<fa::Rule> rules = layout->rules();
  keys.set(keysOf(env, rules, 4));
  keys.add(keysOf(env, {scenario.incoming}, 8));
  keys.start(KeyMode::kGaps);
  layout->replay(env, "head move");
  delete layout;
  readLinks(env, kPairRule);
  env.progress("rule %u: head 0x%04x moves to 0x%04x, tail 0x%04x stays", kPairRule, scenario.moved.addr, scenario.to,
               scenario.stays.addr);

  // Make the entry uncorrectable in raw mode
  fa::DirEntry clean = fa::DirEntry::unpack(env.reference.current().directory_entry(kPairRule));
  uint64_t stored = env.reference.current().directory(kPairRule) ^ (uint64_t{3} << firstBit);
  runDone(env, entryPairUpset(env.reference.current(), kPairRule, firstBit));
  fa::Completion read = env.host.run(fa::cmd_raw_dir_read(kPairRule));
  env.check(read.uncorrectable, "entry of rule %u should read uncorrectable after the raw write", kPairRule);

  // Insert with keys on both rules in every cycle
  keys.set(keysOf(env, {scenario.pair, scenario.incoming}, 16));
  keys.start(KeyMode::kFull);
  env.host.push(fa::cmd_insert(scenario.incoming));
  fa::InsertTrace trace = env.reference.current().last_insert();
  env.host.drain();
  fa::Completion inserted = env.host.history().back();
  env.progress("rule %u: %s", kIncomingRule, traceText(trace).c_str());
  env.check(inserted.status == fa::kDone && trace.moves.size() == 1 && trace.moves[0].to == scenario.to,
            "insert of rule %u: status %s, expected DONE with one move to 0x%04x", kIncomingRule,
            fa::status_name(inserted.status), scenario.to);
  env.tick(200);

  // The tail points back at the new slot and the entry is left as stored
  fa::Link tail = readLink(env, scenario.stays.addr);
  env.check(tail.prev_valid && tail.prev == scenario.to, "tail 0x%04x link %s, expected prev 1:0x%04x",
            scenario.stays.addr, linkText(tail).c_str(), scenario.to);
  fa::Link moved = readLink(env, scenario.to);
  env.check(!moved.prev_valid && moved.next_valid && moved.next == scenario.stays.addr,
            "moved head 0x%04x link %s, expected next 1:0x%04x and no prev", scenario.to, linkText(moved).c_str(),
            scenario.stays.addr);
  read = env.host.run(fa::cmd_raw_dir_read(kPairRule));
  uint64_t seen = read.data[0] | uint64_t(read.data[1] & 0x7f) << 32 | uint64_t(read.data[2] & 0x7f) << fa::kDirEntryW;
  env.check(read.uncorrectable && seen == stored,
            "entry of rule %u after the move: uncorrectable %u, read 0x%012llx, expected as written 0x%012llx",
            kPairRule, read.uncorrectable, (unsigned long long)seen, (unsigned long long)stored);

  // Stop the keys, so that a failure here leaves the later runs readable
  env.tick(200);
  keys.stop();

  // The failing entry stops both commands at their start
  upset::expectError(env, fa::cmd_modify_action(kPairRule, 34), fa::kErrDirectory, kPairRule,
                     "modify action before the repair");
  upset::expectError(env, fa::cmd_delete(kPairRule), fa::kErrDirectory, kPairRule, "delete before the repair");

  // Rewrite the entry encoded with the new head, then both go through
  clean.head = scenario.to;
  runDone(env, fa::cmd_raw_dir_write(kPairRule, clean.pack()));
  readLinks(env, kPairRule);
  env.check(place::modify(env, kPairRule, 35) == fa::kDone, "modify action of rule %u after the repair", kPairRule);
  env.check(place::remove(env, kPairRule) == fa::kDone, "delete of rule %u after the repair", kPairRule);
  env.check(place::remove(env, kIncomingRule) == fa::kDone, "delete of rule %u", kIncomingRule);
  place::checkTables(env, "after the deletes", {kPairRule, kIncomingRule});
  env.progress("entry bits %u and %u: %u failures so far", firstBit, firstBit + 1, env.failures());
}

}  // namespace

// Inverted pairs at used, at the head's is_tcam, in the head address and in the check bits
TB_TEST(t_move_entry_unc_links, 513) {
  for (unsigned firstBit : {0u, 16u, 5u, 40u}) moveHeadPastFailingEntry(env, firstBit);
}

namespace {

// The tail of rule A has a failing link and is moved by the insert of rule B, which lands in the
// tail's old slot. The insert of rule C then moves A's head, whose next still names that slot.
struct StaleScenario {
  fa::Rule pair;
  fa::Rule landing;
  fa::Rule incoming;
  unsigned tail = 0;
  unsigned tailTo = 0;
  unsigned head = 0;
  unsigned headTo = 0;
};

StaleScenario planStaleNeighbour(Env& env, place::Layout** built) {
  for (unsigned attempt = 0; attempt < kAttempts; ++attempt) {
    auto* layout = new place::Layout(env, 0, fa::kIpv4, kAnchor, kAnchor);
    try {
      StaleScenario scenario;
      unsigned gathered = place::gatheredFor(30 + 3 * attempt, 60 + 5 * attempt);
      scenario.pair = pairRule(kPairRule, 40, 0x0a0c0000u, gathered);
      layout->insert(scenario.pair);
      std::vector<fa::CopyAddr> copies = layout->model().copies_of(kPairRule);
      if (copies.size() != 2 || copies[0].tcam || copies[1].tcam) throw std::logic_error("copies");
      scenario.tail = copies[0].addr;
      scenario.head = copies[1].addr;
      unsigned tailHalf = halfOf(scenario.tail);
      unsigned headHalf = halfOf(scenario.head);
      if (bucketOf(scenario.tail) == bucketOf(scenario.head) && tailHalf == headHalf) throw std::logic_error("bucket");
      if (!fillStuck(*layout, tailHalf, bucketOf(scenario.tail)) || !fillStuck(*layout, headHalf, bucketOf(scenario.head))) {
        throw std::logic_error("fill");
      }
      std::vector<unsigned> avoid = bucketsOf(layout->model(), kPairRule);
      unsigned other = 0;
      if (!fullBeside(*layout, tailHalf ^ 1, bucketOf(scenario.tail), 77 + attempt, avoid, &other)) {
        throw std::logic_error("other");
      }
      avoid.push_back(other);
      unsigned second = 0;
      if (!fullBeside(*layout, headHalf ^ 1, bucketOf(scenario.head), 140 + attempt, avoid, &second)) {
        throw std::logic_error("second");
      }
      scenario.landing = besideRule(*layout, kLandingRule, tailHalf, bucketOf(scenario.tail), other, 36);
      scenario.incoming = besideRule(*layout, kSecondIncomingRule, headHalf, bucketOf(scenario.head), second, 37);

      // Plan both inserts after the upset of the tail's link
      fa::Model plan = layout->model();
      plan.execute(linkUpset(plan, scenario.tail));
      plan.execute(fa::cmd_insert(scenario.landing));
      const fa::InsertTrace& landed = plan.last_insert();
      if (landed.status != fa::kDone || landed.moves.size() != 1 || landed.moves[0].from != scenario.tail ||
          landed.copy_addresses.size() != 1 || landed.copy_addresses[0].addr != scenario.tail) {
        throw std::logic_error("landing");
      }
      scenario.tailTo = landed.moves[0].to;
      plan.execute(fa::cmd_insert(scenario.incoming));
      const fa::InsertTrace& moved = plan.last_insert();
      if (moved.status != fa::kDone || moved.moves.size() != 1 || moved.moves[0].from != scenario.head) {
        throw std::logic_error("incoming");
      }
      scenario.headTo = moved.moves[0].to;
      *built = layout;
      return scenario;
    } catch (const std::logic_error&) {
      delete layout;
    }
  }
  env.abort("scenario: no layout in %u attempts gives the stale neighbour", kAttempts);
}

}  // namespace

TB_TEST(t_move_stale_neighbour, 514) {
  startBanks(env);
  place::KeyPool keys(env);
  place::Layout* layout = nullptr;
  StaleScenario scenario = planStaleNeighbour(env, &layout);
  std::vector<fa::Rule> rules = layout->rules();
  keys.set(keysOf(env, rules, 4));
  keys.add(keysOf(env, {scenario.landing, scenario.incoming}, 8));
  keys.start(KeyMode::kGaps);
  layout->replay(env, "stale neighbour");
  delete layout;
  readLinks(env, kPairRule);
  env.progress("rule %u: tail 0x%04x moves to 0x%04x, then head 0x%04x to 0x%04x", kPairRule, scenario.tail,
               scenario.tailTo, scenario.head, scenario.headTo);

  // Upset the tail's link, then rule B's insert moves the tail and takes its old slot
  runDone(env, linkUpset(env.reference.current(), scenario.tail));
  keys.set(keysOf(env, {scenario.pair, scenario.landing, scenario.incoming}, 16));
  keys.start(KeyMode::kFull);
  fa::InsertTrace trace = place::insert(env, scenario.landing);
  env.progress("rule %u: %s", kLandingRule, traceText(trace).c_str());
  env.check(env.host.history().back().status == fa::kDone, "insert of rule %u should complete with DONE",
            kLandingRule);
  fa::Link head = readLink(env, scenario.head);
  env.check(head.next_valid && head.next == scenario.tail, "head of rule %u: %s, expected next still 1:0x%04x",
            kPairRule, linkText(head).c_str(), scenario.tail);
  fa::Completion before;
  fa::Link landed = readLink(env, scenario.tail, &before);
  env.check(!landed.prev_valid && !landed.next_valid, "rule %u's copy at 0x%04x: %s, expected no neighbours",
            kLandingRule, scenario.tail, linkText(landed).c_str());

  // Rule C's insert moves A's head; its stale next names B's copy, which must not be written
  trace = place::insert(env, scenario.incoming);
  env.progress("rule %u: %s", kSecondIncomingRule, traceText(trace).c_str());
  env.check(env.host.history().back().status == fa::kDone, "insert of rule %u should complete with DONE",
            kSecondIncomingRule);
  env.tick(200);
  fa::Completion after;
  landed = readLink(env, scenario.tail, &after);
  env.check(after.data[0] == before.data[0] && after.data[1] == before.data[1],
            "rule %u's link at 0x%04x was written by the move: %s, before 0x%08x", kLandingRule, scenario.tail,
            linkText(landed).c_str(), before.data[0]);
  fa::Link carried = readLink(env, scenario.headTo);
  env.check(carried.next_valid && carried.next == scenario.tail && !carried.prev_valid,
            "moved head 0x%04x: %s, expected the carried next 1:0x%04x", scenario.headTo, linkText(carried).c_str(),
            scenario.tail);
  readLinks(env, kLandingRule);
  readLinks(env, kSecondIncomingRule);

  // B and C are whole, A's list still ends in B's slot
  env.check(place::modify(env, kLandingRule, 38) == fa::kDone, "modify action of rule %u", kLandingRule);
  env.check(place::remove(env, kLandingRule) == fa::kDone, "delete of rule %u", kLandingRule);
  env.check(place::modify(env, kSecondIncomingRule, 39) == fa::kDone, "modify action of rule %u",
            kSecondIncomingRule);
  upset::expectError(env, fa::cmd_delete(kPairRule), fa::kErrMismatch, scenario.tail, "delete of rule A");
  env.tick(200);
  keys.stop();
  place::checkTables(env, "after the commands", {kPairRule, kLandingRule, kSecondIncomingRule});
}

namespace {

// The head of rule A has a failing link. The first copy of rule B moves it and lands in its old
// slot, and B's second copy moves A's tail, whose prev still names that slot.
struct OwnListScenario {
  fa::Rule pair;
  fa::Rule incoming;
  unsigned tail = 0;
  unsigned head = 0;
  std::vector<fa::Move> moves;
  std::vector<fa::CopyAddr> placed;
};

OwnListScenario planOwnList(Env& env, place::Layout** built) {
  for (unsigned attempt = 0; attempt < kAttempts; ++attempt) {
    auto* layout = new place::Layout(env, 0, fa::kIpv4, kAnchor, kAnchor);
    try {
      OwnListScenario scenario;
      unsigned gathered = place::gatheredFor(30 + 3 * attempt, 60 + 5 * attempt);
      scenario.pair = pairRule(kPairRule, 40, 0x0a0c0000u, gathered);
      layout->insert(scenario.pair);
      std::vector<fa::CopyAddr> copies = layout->model().copies_of(kPairRule);
      if (copies.size() != 2 || copies[0].tcam || copies[1].tcam) throw std::logic_error("copies");
      scenario.tail = copies[0].addr;
      scenario.head = copies[1].addr;
      unsigned tailHalf = halfOf(scenario.tail);
      unsigned headHalf = halfOf(scenario.head);

      // Find B's gathered pair: the copy placed first shares A's head bucket, the other A's tail
      // bucket. Both orders of placement are tried, and the model decides.
      for (unsigned candidate = 0; candidate < (1u << 16); candidate += 2) {
        for (unsigned first : {candidate, candidate | 1}) {
          unsigned second = first ^ 1;
          if (hashOf(headHalf, first) != bucketOf(scenario.head) || hashOf(tailHalf, second) != bucketOf(scenario.tail)) {
            continue;
          }
          if ((candidate & ~1u) == (gathered & ~1u)) continue;
          place::Layout trialLayout = *layout;
          unsigned headOther = hashOf(headHalf ^ 1, first);
          unsigned tailOther = hashOf(tailHalf ^ 1, second);
          if (!fillStuck(trialLayout, headHalf, bucketOf(scenario.head)) ||
              !fillStuck(trialLayout, tailHalf, bucketOf(scenario.tail)) ||
              !fillStuck(trialLayout, headHalf ^ 1, headOther) || !fillStuck(trialLayout, tailHalf ^ 1, tailOther)) {
            continue;
          }
          scenario.incoming = pairRule(kOtherPairRule, 41, 0x0a0d0000u, candidate);
          fa::Model plan = trialLayout.model();
          plan.execute(linkUpset(plan, scenario.head));
          plan.execute(fa::cmd_insert(scenario.incoming));
          const fa::InsertTrace& trace = plan.last_insert();
          if (trace.status != fa::kDone || trace.moves.size() != 2 || trace.moves[0].from != scenario.head ||
              trace.moves[1].from != scenario.tail || trace.copy_addresses.size() != 2 ||
              trace.copy_addresses[0].addr != scenario.head || trace.copy_addresses[1].addr != scenario.tail) {
            continue;
          }
          scenario.moves = trace.moves;
          scenario.placed = trace.copy_addresses;
          *layout = trialLayout;
          *built = layout;
          return scenario;
        }
      }
      throw std::logic_error("no pair");
    } catch (const std::logic_error&) {
      delete layout;
    }
  }
  env.abort("scenario: no layout in %u attempts puts the stale neighbour in the inserted list", kAttempts);
}

}  // namespace

TB_TEST(t_move_stale_own_list, 516) {
  startBanks(env);
  place::KeyPool keys(env);
  place::Layout* layout = nullptr;
  OwnListScenario scenario = planOwnList(env, &layout);
  std::vector<fa::Rule> rules = layout->rules();
  keys.set(keysOf(env, rules, 4));
  keys.add(keysOf(env, {scenario.incoming}, 8));
  keys.start(KeyMode::kGaps);
  layout->replay(env, "stale neighbour in the inserted list");
  delete layout;
  readLinks(env, kPairRule);
  env.progress("rule %u: head 0x%04x moves to 0x%04x, tail 0x%04x to 0x%04x", kPairRule, scenario.head,
               scenario.moves[0].to, scenario.tail, scenario.moves[1].to);

  // Upset A's head link, then B's two copies move A's head and tail and take their slots
  runDone(env, linkUpset(env.reference.current(), scenario.head));
  keys.set(keysOf(env, {scenario.pair, scenario.incoming}, 16));
  keys.start(KeyMode::kFull);
  fa::InsertTrace trace = place::insert(env, scenario.incoming);
  env.progress("rule %u: %s", kOtherPairRule, traceText(trace).c_str());
  fa::Completion inserted = env.host.history().back();
  env.check(inserted.status == fa::kDone, "insert of rule %u: %s, expected DONE", kOtherPairRule,
            fa::to_string(inserted).c_str());
  env.tick(200);

  // B's list: its second copy at A's old tail slot is the head, its first at A's old head slot
  fa::Link first = readLink(env, scenario.head);
  fa::Link second = readLink(env, scenario.tail);
  env.check(first.prev_valid && first.prev == scenario.tail && !first.next_valid,
            "rule %u's first copy 0x%04x: %s, expected prev 1:0x%04x and no next", kOtherPairRule, scenario.head,
            linkText(first).c_str(), scenario.tail);
  env.check(!second.prev_valid && second.next_valid && second.next == scenario.head,
            "rule %u's head copy 0x%04x: %s, expected next 1:0x%04x and no prev", kOtherPairRule, scenario.tail,
            linkText(second).c_str(), scenario.head);
  readLinks(env, kOtherPairRule);
  env.host.run(fa::cmd_raw_link_read(scenario.moves[0].to, false));
  env.host.run(fa::cmd_raw_link_read(scenario.moves[1].to, false));

  // B is whole and no pending copy is left behind
  place::checkTables(env, "after the insert", {kPairRule, kOtherPairRule});
  env.check(place::modify(env, kOtherPairRule, 42) == fa::kDone, "modify action of rule %u", kOtherPairRule);
  env.check(place::remove(env, kOtherPairRule) == fa::kDone, "delete of rule %u", kOtherPairRule);
  env.host.run(fa::cmd_delete(kPairRule));
  env.tick(200);
  keys.stop();
  place::checkTables(env, "after the deletes", {kPairRule, kOtherPairRule});
}

}  // namespace tb
