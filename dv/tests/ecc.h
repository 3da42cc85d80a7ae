// ECC test support

#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "place.h"

namespace tb {
namespace ecc {

// Slot bits of the fields that a key compares or the lookup uses
struct SlotField {
  const char* name;
  unsigned low;
  unsigned width;
};
const std::vector<SlotField>& slotFields();
constexpr unsigned kSlotStateLow = 296;
constexpr unsigned kSlotRuleLow = 272;
// A stored slot bit that the code covers, check bits included
unsigned coveredSlotBit(Rng& rng);

// Plant errors by raw-mode writes, which the harness's model follows. A slot takes one raw write
// per word that holds a bit, an action word one write, and a counter pair one write of both words
// (packet word bits 0 to 72, byte word bits 73 to 146, check bits last in each).
void flipSlotBits(Env& env, unsigned address, const std::vector<unsigned>& bits);
void flipActionBits(Env& env, unsigned index, const std::vector<unsigned>& bits);
fa::CounterWords flippedCounter(fa::CounterWords words, const std::vector<unsigned>& bits);
void writeCounterRaw(Env& env, unsigned rule, const fa::CounterWords& words);
void flipDirectoryBits(Env& env, unsigned rule, const std::vector<unsigned>& bits);
void flipLinkBits(Env& env, unsigned address, const std::vector<unsigned>& bits);

// Check an event that the model gives against the one the test means to plant
std::string eventText(const fa::EccEvent& event);
void expectEvent(Env& env, const fa::EccEvent& event, unsigned source, unsigned address, bool more,
                 const char* what);

// Record the lookup events of keys on the model's current state, and post each fix once, as the
// block does once the keys are through. The harness's model counts hits and runs commands, so
// the tests add the lookup, scrub and walk events before they compare the registers with it. Keys at full rate that find a corrected word are counted
// until its fix lands, so this serves only keys that find none, or keys sent one at a time.
void recordLookups(Env& env, const std::vector<fa::Key>& keys);

// Send one key with the record cleared before it, let its fixes run, and compare the registers
// with the model. Returns the model's outcome for the key.
fa::Outcome sendChecked(Env& env, const fa::Key& key, const char* what);

// Let fixes and in-flight reads finish while no key and no command is pending
void settleFixes(Env& env, unsigned cycles = 400);

// Scrub at least the given number of reads with no keys, stop, and carry out the same reads on
// the model, then compare the registers
void runScrub(Env& env, unsigned reads);
// Let the directory and link walk take at least the given number of steps, likewise
void runWalk(Env& env, unsigned steps);
uint64_t scrubReads(Env& env);
uint64_t walkSteps(Env& env);

// Rules of the ECC tests: partition 0 gathers the low 16 bits of an IPv4 destination, partition
// 1 the low 16 bits of an IPv6 source, and actions 1 to 63 redirect to their own index
void setUp(Env& env);
fa::Rule ipv4At(unsigned number, unsigned actionIndex, unsigned gathered);
fa::Rule ipv6At(unsigned number, unsigned actionIndex, unsigned gathered);
fa::ActionSet actionSet();
// Insert and return the slot address of the rule's bank copy
unsigned insertAt(Env& env, const fa::Rule& rule);
unsigned bankOf(unsigned address);
unsigned bucketOf(unsigned address);

void sendFull(Env& env, const std::vector<fa::Key>& keys);

// Results kept since keepResults must all equal the linear search over the rules
void checkLinear(Env& env, const std::vector<fa::Rule>& rules, const char* what);

// Raw reads of the tables after a reset, compared by the harness with the empty model: word 2
// of every slot, every action word, and the directory entries, link words and counter pairs at
// the given stride. Then every partition is set up, which the block refuses while a bank holds a
// slot that is not empty, and the keys must miss.
void checkEmpty(Env& env, unsigned stride);

// Macro bit that holds a planted slot bit, found by a raw-mode write that plants it
place::BankBackdoor::Location plantTracked(Env& env, place::BankBackdoor& backdoor, unsigned address,
                                           unsigned bit);

}  // namespace ecc
}  // namespace tb
