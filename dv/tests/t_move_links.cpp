// Link words and directory entries upset while a relocation move reads them

#include <string>
#include <vector>

#include "place.h"
#include "upset.h"

namespace tb {
namespace {

using place::traceText;
using upset::Location;
using upset::Outcome;

constexpr unsigned kAnchor = 200;
constexpr unsigned kSpreadRuns = 4;
constexpr unsigned kNearRuns = 8;
constexpr unsigned kRuns = kSpreadRuns + kNearRuns;

// Upset bits (a prev bit and a next bit of a link word, copies bit 6 of an entry) and watched
// bits. Every move goes from bank 0 to bank 1, so address bit 10 tells the old slot from the new
// one in a prev or next field and in the entry's head.
constexpr unsigned kPrevBit = 3;
constexpr unsigned kPrevValid = 13;
constexpr unsigned kNextBit = 17;
constexpr unsigned kCopiesBit = fa::kDirCopiesLsb + 6;
constexpr unsigned kBankBit = 10;

// Word of the resident's list that is upset
enum class Target { kOwnLink, kPrevLink, kNextLink, kHeadEntry };

struct Watch {
  Location location;
  bool entry = false;
  unsigned word = 0;
  unsigned bit = 0;
};

// One region: a resident of two copies, the one that moves in bucket a with three residents that
// cannot move, and bucket b full of residents that cannot move either. A new copy for a and b
// moves the resident's copy into its alternate bucket x.
struct Region {
  fa::Rule resident;
  fa::Rule incoming;
  unsigned from = 0;
  unsigned to = 0;
  unsigned stays = 0;
  Watch target;
  std::vector<Location> flips;
  Watch witness;
  Watch moved;
};

const char* targetName(Target target) {
  switch (target) {
    case Target::kOwnLink:
      return "moved copy's link";
    case Target::kPrevLink:
      return "previous copy's link";
    case Target::kNextLink:
      return "next copy's link";
    default:
      return "head's directory entry";
  }
}

void startBanks(Env& env, unsigned bits) {
  env.startUp();
  upset::setUpsetBits(env, bits);
  place::writeActions(env);
  setupPartition(env, 0, fa::kIpv4, positionsFrom(kPosLane0));
}

bool expected(const fa::Model& model, const Watch& watch) {
  if (watch.entry) return (model.directory(watch.word) >> watch.bit) & 1;
  return (model.link({false, watch.word}) >> watch.bit) & 1;
}

void upsetWord(fa::Model& model, const Watch& watch) {
  if (watch.entry) {
    model.upset_directory(watch.word, watch.bit);
  } else {
    model.upset_link(watch.word, watch.bit);
  }
}

bool seen(const place::DirBackdoor& backdoor, const Watch& watch) { return backdoor.read(watch.location); }

Watch linkWatch(Env& env, place::DirBackdoor& backdoor, unsigned address, unsigned bit) {
  return {upset::locateLinkBit(env, backdoor, address, bit), false, address, bit};
}

Watch entryWatch(Env& env, place::DirBackdoor& backdoor, unsigned rule, unsigned bit) {
  return {upset::locateEntryBit(env, backdoor, rule, bit), true, rule, bit};
}

// Buckets of the two copies of a resident, the moved one of the given index (0 the oldest, the
// tail of the list, 1 the head), that no other region uses
unsigned pickGathered(std::vector<bool>& used0, std::vector<bool>& used1, unsigned index, unsigned* next) {
  for (unsigned g = *next; g < (1u << 16); ++g) {
    if ((g & 1) != index) continue;
    unsigned other = g ^ 1;
    unsigned a = fa::hash_h0(g);
    unsigned x = fa::hash_h1(g);
    unsigned otherA = fa::hash_h0(other);
    unsigned otherX = fa::hash_h1(other);
    if (used0[a] || used0[otherA] || a == otherA || used1[x] || used1[otherX] || x == otherX) continue;
    used0[a] = used0[otherA] = true;
    used1[x] = used1[otherX] = true;
    *next = g + 1;
    return g;
  }
  return ~0u;
}

// Error word that the resident's commands meet after an uncorrectable upset
uint32_t stopWord(Target target, const Region& region) {
  switch (target) {
    case Target::kOwnLink:
      return fa::kErrMismatch << 16 | region.from;
    case Target::kPrevLink:
    case Target::kNextLink:
      return fa::kErrLink << 16 | region.stays;
    default:
      return fa::kErrDirectory << 16 | region.resident.number;
  }
}

// Completions of the resident's modify action and delete after an outcome, from the model
struct Verdict {
  fa::Completion modified;
  fa::Completion removed;
};

Verdict verdictOf(const fa::Model& after, const Region& region) {
  fa::Model later = after;
  Verdict verdict;
  verdict.modified = later.execute(fa::cmd_modify_action(region.resident.number, 22));
  verdict.removed = later.execute(fa::cmd_delete(region.resident.number));
  return verdict;
}

void sweepMove(Env& env, Target target, unsigned bits) {
  startBanks(env, bits);
  place::KeyPool keys(env);
  place::DirBackdoor links;
  if (!links.attach(env)) env.abort("no directory macro memory is visible to the testbench");
  const char* name = targetName(target);
  const bool headMoves = target == Target::kNextLink || target == Target::kHeadEntry;

  // Build every region on the model first
  place::Layout layout(env, 0, fa::kIpv4, kAnchor, kAnchor);
  std::vector<bool> used0(256, false);
  std::vector<bool> used1(256, false);
  used0[kAnchor] = used1[kAnchor] = true;
  std::vector<Region> regions(kRuns + 1);
  unsigned nextGathered = 0x2000;
  unsigned nextB = 1;
  for (unsigned run = 0; run <= kRuns; ++run) {
    Region& region = regions[run];
    unsigned g = pickGathered(used0, used1, headMoves ? 1 : 0, &nextGathered);
    while (nextB < 256 && used1[nextB]) ++nextB;
    if (g == ~0u || nextB >= 256) env.abort("scenario: no free buckets for region %u", run);
    unsigned b = nextB;
    used1[b] = true;
    unsigned a = fa::hash_h0(g);

    // The resident first, into empty buckets, then the residents that hold a and b
    region.resident = place::ipv4Rule(100 + run, 21, (0x0a00u + run) << 16 | (g & ~1u), 31);
    layout.insert(region.resident);
    const std::vector<fa::CopyAddr>& copies = layout.model().copies_of(region.resident.number);
    unsigned index = g & 1;
    if (copies.size() != 2 || copies[index].tcam || copies[index].addr != fa::slot_address(0, a, 0)) {
      env.abort("scenario: rule %u should have two bank copies, copy %u in slot 0 of bucket 0x%02x",
                region.resident.number, index, a);
    }
    region.from = copies[index].addr;
    region.stays = copies[index ^ 1].addr;
    for (unsigned i = 0; i < 3; ++i) layout.put(a, kAnchor, 0);
    for (unsigned i = 0; i < 4; ++i) layout.put(kAnchor, b, 1);
    region.incoming = layout.rule(500 + run, a, b, 33);
    fa::InsertTrace plan = upset::trial(layout.model(), region.incoming);
    if (plan.status != fa::kDone || plan.where != fa::InsertWhere::kPartition || plan.moves.size() != 1 ||
        plan.moves[0].rule != region.resident.number || plan.moves[0].from != region.from) {
      env.abort("scenario: rule %u should move copy %u of rule %u (%s)", region.incoming.number, index,
                region.resident.number, traceText(plan).c_str());
    }
    region.to = plan.moves[0].to;
  }

  // Locate the bits while the slots are empty and the entries free
  for (Region& region : regions) {
    switch (target) {
      case Target::kOwnLink:
        region.flips = upset::locateLinkUpset(env, links, region.from, kPrevBit, bits);
        region.target = {region.flips[0], false, region.from, kPrevBit};
        region.witness = linkWatch(env, links, region.to, kPrevBit);
        region.moved = linkWatch(env, links, region.to, kPrevValid);
        break;
      case Target::kPrevLink:
        region.flips = upset::locateLinkUpset(env, links, region.stays, kPrevBit, bits);
        region.target = {region.flips[0], false, region.stays, kPrevBit};
        region.witness = linkWatch(env, links, region.stays, 14 + kBankBit);
        region.moved = region.witness;
        break;
      case Target::kNextLink:
        region.flips = upset::locateLinkUpset(env, links, region.stays, kNextBit, bits);
        region.target = {region.flips[0], false, region.stays, kNextBit};
        region.witness = linkWatch(env, links, region.stays, kBankBit);
        region.moved = region.witness;
        break;
      case Target::kHeadEntry:
        region.flips = upset::locateEntryUpset(env, links, region.resident.number, kCopiesBit, bits);
        region.target = {region.flips[0], true, region.resident.number, kCopiesBit};
        region.witness = entryWatch(env, links, region.resident.number, fa::kDirHeadLsb + kBankBit);
        region.moved = region.witness;
        break;
    }
  }
  layout.replay(env, name);

  // Keys at full rate on every rule
  std::vector<fa::Key> pool;
  for (const fa::Rule& rule : layout.rules()) {
    std::vector<fa::Key> some = place::hitsOf(env, rule, 2);
    pool.insert(pool.end(), some.begin(), some.end());
  }
  for (const Region& region : regions) {
    for (const fa::Rule& rule : {region.resident, region.incoming}) {
      std::vector<fa::Key> some = place::hitsOf(env, rule, 4);
      pool.insert(pool.end(), some.begin(), some.end());
    }
  }
  keys.set(pool);
  keys.start(KeyMode::kFull);

  uint64_t span = 0;
  const char* names[4] = {"none", "before the move read it", "after the move wrote it", "skipped"};
  unsigned counts[4] = {0, 0, 0, 0};
  for (unsigned run = 0; run <= kRuns; ++run) {
    const Region& region = regions[run];

    // Outcomes with no upset, one before the move reads the word and one after it wrote it. An
    // upset of the moved copy's own word after the move read it is not made.
    fa::Command command = fa::cmd_insert(region.incoming);
    const fa::Model& before = env.reference.current();
    std::vector<Outcome> outcomes;
    outcomes.push_back(upset::outcome(names[0], before, command));
    fa::Model early = before;
    upsetWord(early, region.target);
    outcomes.push_back(upset::outcome(names[1], early, command));
    if (target != Target::kOwnLink) {
      outcomes.push_back(outcomes[0]);
      outcomes[2].name = names[2];
      upsetWord(outcomes[2].after, region.target);
    }

    // Every outcome makes the same move and completes with DONE. The resident's commands then
    // fail after an uncorrectable upset and complete after a corrected one.
    for (size_t i = 0; i < outcomes.size(); ++i) {
      const Outcome& each = outcomes[i];
      bool moved = each.trace.moves.size() == 1 && each.trace.moves[0].from == region.from &&
                   each.trace.moves[0].to == region.to;
      if (each.completion.status != fa::kDone || !moved) {
        env.abort("scenario: run %u, outcome %s: %s, %s", run, each.name.c_str(),
                  fa::to_string(each.completion).c_str(), traceText(each.trace).c_str());
      }
      Verdict verdict = verdictOf(each.after, region);
      unsigned status = bits == 2 && i != 0 ? fa::kEcc : fa::kDone;
      bool agree = verdict.modified.status == status && verdict.removed.status == status;
      if (status == fa::kEcc) {
        agree = agree && verdict.modified.data[0] == stopWord(target, region) &&
                verdict.removed.data[0] == stopWord(target, region);
      }
      env.check(agree, "model: run %u, outcome %s gives %s and %s to the resident's commands", run,
                each.name.c_str(), fa::to_string(verdict.modified).c_str(), fa::to_string(verdict.removed).c_str());
    }
    for (size_t i = 0; i < outcomes.size(); ++i) {
      for (size_t j = i + 1; j < outcomes.size(); ++j) {
        bool apart = expected(outcomes[i].after, region.target) != expected(outcomes[j].after, region.target) ||
                     expected(outcomes[i].after, region.witness) != expected(outcomes[j].after, region.witness);
        // A corrected word that the move rewrites leaves no trace, and then the outcomes must agree
        bool same = bits == 1 && fa::to_string(outcomes[i].completion) == fa::to_string(outcomes[j].completion);
        if (!apart && !same) env.abort("scenario: run %u, the macros cannot tell %s from %s", run, names[i], names[j]);
      }
    }

    // Push, and upset the word at the run's offset. The first runs spread over the insert up to
    // the write that run 0 measured, the rest two cycles apart around it, where the move reads and
    // writes the word.
    bool movedStart = expected(before, region.moved);
    env.host.push(command);
    env.reference.deferLast();
    uint64_t start = env.cycle();
    uint64_t written = 0;
    bool writeSeen = false;
    auto advance = [&]() {
      env.tick();
      if (!writeSeen && seen(links, region.moved) != movedStart) {
        writeSeen = true;
        written = env.cycle() - start;
      }
      if (env.cycle() - start > 200000) env.abort("%s: run %u, the insert did not complete", name, run);
    };
    bool flipped = false;
    uint64_t offset = 0;
    if (run == 0) {
      while (!writeSeen) advance();
      span = written;
      env.progress("%s: the move of rule %u writes the word %llu cycles after the push", name,
                   region.resident.number, (unsigned long long)span);
    } else {
      if (run <= kSpreadRuns) {
        offset = span * (run - 1) / kSpreadRuns;
      } else {
        uint64_t step = 2 * (run - kSpreadRuns - 1);
        offset = span + step > 10 ? span + step - 10 : 0;
      }
      while (env.cycle() - start < offset) advance();
      if (target != Target::kOwnLink || !writeSeen) {
        for (const Location& location : region.flips) links.flip(location);
        flipped = true;
      }
    }
    while (env.reference.popped() < env.reference.pushed()) {
      for (unsigned t = 0; t < 8; ++t) advance();
      env.host.poll();
    }

    // Read the outcome from the macros
    unsigned chosen = 0;
    if (flipped) {
      chosen = outcomes.size();
      for (unsigned i = 0; i < outcomes.size() && chosen == outcomes.size(); ++i) {
        if (expected(outcomes[i].after, region.target) == seen(links, region.target) &&
            expected(outcomes[i].after, region.witness) == seen(links, region.witness)) {
          chosen = i;
        }
      }
      if (chosen == outcomes.size()) {
        env.abort("%s: run %u, offset %llu: the macros hold %u and %u, which no outcome of the model gives", name,
                  run, (unsigned long long)offset, seen(links, region.target), seen(links, region.witness));
      }
    }
    ++counts[run > 0 && !flipped ? 3 : chosen];
    upset::settle(env, outcomes[chosen], name);
    std::string writeText = writeSeen ? std::to_string(written) : std::string("never");
    env.progress("run %u, offset %llu, word written at %s: rule %u moved from 0x%04x to 0x%04x, %s, upset %s, "
                 "outcome %s",
                 run, (unsigned long long)offset, writeText.c_str(), region.resident.number, region.from, region.to,
                 fa::to_string(outcomes[chosen].completion).c_str(), flipped ? "made" : "skipped",
                 outcomes[chosen].name.c_str());

    // Tables, entry and link words as the outcome left them
    place::checkTables(env, name, {region.resident.number, region.incoming.number});
    for (unsigned address : {region.from, region.to, region.stays}) {
      env.host.run(fa::cmd_raw_link_read(address, false));
    }

    // The resident's modify action and delete report the broken list and change nothing, or go
    // through after a corrected upset
    Verdict verdict = verdictOf(outcomes[chosen].after, region);
    for (bool remove : {false, true}) {
      fa::Command next = remove ? fa::cmd_delete(region.resident.number)
                                : fa::cmd_modify_action(region.resident.number, 22);
      const fa::Completion& planned = remove ? verdict.removed : verdict.modified;
      fa::Completion completion = env.host.run(next);
      env.progress("%s of rule %u: %s", remove ? "delete" : "modify action", region.resident.number,
                   fa::to_string(completion).c_str());
      bool right = completion.status == planned.status && completion.data[0] == planned.data[0];
      env.check(right, "%s: run %u, %s of rule %u: expected %s", name, run, remove ? "delete" : "modify action",
                region.resident.number, fa::to_string(planned).c_str());
    }
    place::checkTables(env, name, {region.resident.number, region.incoming.number});
  }

  env.tick(200);
  keys.stop();
  env.progress("%s: %u runs without an upset met, %u with the upset before the move read the word, %u after the "
               "move wrote it, %u not made",
               name, counts[0], counts[1], counts[2], counts[3]);
  if (bits == 1) {
    env.check(counts[3] < kRuns, "%s: no upset was made", name);
  } else {
    env.check(counts[1] > 0, "%s: no upset landed before the move read the word", name);
  }
}

}  // namespace

TB_TEST(t_upset_move_own_link, 610) { sweepMove(env, Target::kOwnLink, 2); }

TB_TEST(t_upset_move_prev_link, 611) { sweepMove(env, Target::kPrevLink, 2); }

TB_TEST(t_upset_move_next_link, 612) { sweepMove(env, Target::kNextLink, 2); }

TB_TEST(t_upset_move_head_entry, 613) { sweepMove(env, Target::kHeadEntry, 2); }

TB_TEST(t_upset_move_own_link_corrected, 930) { sweepMove(env, Target::kOwnLink, 1); }

TB_TEST(t_upset_move_prev_link_corrected, 931) { sweepMove(env, Target::kPrevLink, 1); }

TB_TEST(t_upset_move_next_link_corrected, 932) { sweepMove(env, Target::kNextLink, 1); }

TB_TEST(t_upset_move_head_entry_corrected, 933) { sweepMove(env, Target::kHeadEntry, 1); }

}  // namespace tb
