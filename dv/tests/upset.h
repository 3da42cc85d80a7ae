// Upset test support

#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "place.h"

namespace tb {
namespace upset {

using Location = place::BankBackdoor::Location;

// Slot bits of the state, action and rule fields
constexpr unsigned kStateLow = 296;
constexpr unsigned kStateHigh = 297;
constexpr unsigned kActionLow = 285;
constexpr unsigned kRuleLow = 272;

// Placement that an insert of the rule would make, tried on a copy of the model
fa::InsertTrace trial(const fa::Model& model, const fa::Rule& rule);

// Plan a rule that must take four bank copies without moves, and abort when it would not
fa::InsertTrace planFourCopies(Env& env, const fa::Rule& rule);

// Macro bit of one stored bit of a slot's link word (0 to 34) or of a directory word (0 to 45,
// check bits from 39), found as for slots by raw-mode writes. The link word is left 0 and the
// directory word as the model holds it.
Location locateLinkBit(Env& env, place::DirBackdoor& backdoor, unsigned address, unsigned bit);
Location locateEntryBit(Env& env, place::DirBackdoor& backdoor, unsigned rule, unsigned entryBit);

// Macro bits of an upset as the model makes it: the bit given and the bits after it
std::vector<Location> locateEntryUpset(Env& env, place::DirBackdoor& backdoor, unsigned rule, unsigned entryBit,
                                       unsigned bits);
std::vector<Location> locateLinkUpset(Env& env, place::DirBackdoor& backdoor, unsigned address, unsigned bit,
                                      unsigned bits);

// Upset a link word or a directory entry by raw-mode writes with that many check bits inverted,
// or rewrite it encoded with none
void plantLinkUpset(Env& env, unsigned address, unsigned bits);
void plantEntryUpset(Env& env, unsigned rule, uint64_t entry, unsigned bits);

// Flipped bits of every upset from now on: one is corrected, two are uncorrectable
void setUpsetBits(Env& env, unsigned bits);

// Tick until a bank or directory macro bit leaves its value, and give the cycles waited
template <typename Backdoor>
uint64_t waitChange(Env& env, const Backdoor& backdoor, const Location& watch, bool from, uint64_t limit) {
  for (uint64_t waited = 0; waited < limit; ++waited) {
    if (backdoor.read(watch) != from) return waited;
    env.tick();
  }
  env.abort("a watched macro bit kept its value for %llu cycles", (unsigned long long)limit);
}

// One outcome that the model allows for a command met by an upset
struct Outcome {
  std::string name;
  fa::Model after;
  fa::Completion completion;
  fa::InsertTrace trace;
};

Outcome outcome(const char* name, fa::Model model, const fa::Command& command);

// Compare the deferred completion with the chosen outcome and go on from its state
void settle(Env& env, const Outcome& chosen, const char* what);

// Push a command, wait for it and check its status and error word
fa::Completion expectError(Env& env, const fa::Command& command, unsigned kind, unsigned address,
                           const char* what);

// Wait for the last insert and check that it ended with ECC, the kind and the address
void expectInsertError(Env& env, unsigned kind, unsigned address);

// Read the directory entry and the link word of every copy that the check pass would visit
void readLinks(Env& env, unsigned rule);

// Read back the bucket of every copy of a plan
void readBuckets(Env& env, const std::vector<fa::CopyAddr>& copies);

// Rule 20 of four copies with a length checker, rule 10 in the TCAM, which wins every key of
// rule 20, and rule 21 beside them. Keys that meet a copy of rule 20 while it is valid for a
// while give the same result before and after an insert that fails.
struct Covered {
  fa::Rule rule;
  fa::Rule cover;
  fa::Rule neighbour;
};

Covered coveredRules();

// Start keys at full rate on hits of the three rules, and on one-bit misses of them when misses
// is set, then insert the cover and the neighbour
void installCover(Env& env, place::KeyPool& keys, const Covered& rules, bool misses);

}  // namespace upset
}  // namespace tb
