// Rule placement test support

#pragma once

#include <cstdint>
#include <memory>
#include <string>
#include <vector>

#include "common.h"

namespace tb {
namespace place {

// Rule numbers of temporary and anchor rules
constexpr unsigned kTempBase = 7000;
constexpr unsigned kAnchorBase = 7800;

fa::Rule ipv4Rule(unsigned number, unsigned actionIndex, uint32_t dst, unsigned dstLen = 32);
fa::Rule ipv6Rule(unsigned number, unsigned actionIndex, const fa::Word128& src, unsigned srcLen);

// Gathered value whose candidate buckets are bucket0 in the even bank and bucket1 in the odd bank
unsigned gatheredFor(unsigned bucket0, unsigned bucket1);

// Actions 1 to 63 permit with a redirect port equal to the index, so results name their action
void writeActions(Env& env);

// Commands that wait for their completion while keys flow. The trace is the model's at the push.
fa::InsertTrace insert(Env& env, const fa::Rule& rule);
unsigned remove(Env& env, unsigned rule);
unsigned modify(Env& env, unsigned rule, unsigned actionIndex);

// Read back checkers, buckets, rules and occupancy, which the harness compares
void readRanges(Env& env);
void readBucket(Env& env, unsigned bank, unsigned bucket);
void readRule(Env& env, unsigned rule);
void checkTables(Env& env, const char* what, const std::vector<unsigned>& rules);

// Describe a trace in one line
std::string traceText(const fa::InsertTrace& trace);

// Key stream drawn at random from a pool that the test can change
class KeyPool {
 public:
  explicit KeyPool(Env& env);
  void start(KeyMode mode = KeyMode::kFull);
  void stop();
  void set(std::vector<fa::Key> keys);
  void add(const std::vector<fa::Key>& keys);

 private:
  Env& env_;
  std::shared_ptr<std::vector<fa::Key>> keys_;
};

// Keys that hit a rule, and one-bit misses
std::vector<fa::Key> hitsOf(Env& env, const fa::Rule& rule, unsigned count);
std::vector<fa::Key> missesOf(Env& env, const fa::Rule& rule, unsigned count);

// Builds a bucket layout in one partition on a copy of the model, then replays it. Rules have
// one copy each, IPv4 rules a destination /32 whose low 16 bits are the gathered value, MAC
// rules a destination /48 and IPv6 rules a source /128 likewise. An IPv4 partition on the 16
// bits of UDF chunk 0 takes rules whose exact chunk 0 is the gathered value. The anchor buckets
// are filled first, so a temporary rule that names an anchor bucket must take its other bucket.
class Layout {
 public:
  Layout(Env& env, unsigned partition, unsigned profile, unsigned anchor0, unsigned anchor1);

  fa::Model& model() { return model_; }

  // Slots that are not free, and whether a copy of the layout's kind fits
  unsigned load(unsigned half, unsigned bucket) const;
  bool room(unsigned half, unsigned bucket) const;

  fa::Rule rule(unsigned number, unsigned bucket0, unsigned bucket1, unsigned actionIndex = 1);
  void insert(const fa::Rule& rule);
  void remove(unsigned number);

  // Place a new rule with candidate buckets bucket0 and bucket1 into the one named by half,
  // first loading the other bucket with temporary rules that are deleted afterwards
  fa::Rule put(unsigned bucket0, unsigned bucket1, unsigned half, unsigned number = 0);
  // Bank half that holds the single copy of a rule
  unsigned halfOf(unsigned number) const;

  // Push every command in order and wait for the completions
  void replay(Env& env, const char* what);
  const std::vector<fa::Rule>& rules() const { return rules_; }

 private:
  unsigned bank(unsigned half) const { return 2 * partition_ + half; }

  fa::Model model_;
  unsigned partition_;
  unsigned profile_;
  bool udf_ = false;
  unsigned anchor0_;
  unsigned anchor1_;
  unsigned serial_ = 1;
  unsigned nextTemp_ = kTempBase;
  unsigned nextNumber_ = 1000;
  std::vector<fa::Command> commands_;
  std::vector<fa::Rule> rules_;
};

// Direct access to the bank macro models' memories, for upsets that no command can make
class BankBackdoor {
 public:
  struct Location {
    unsigned memory = 0;
    unsigned row = 0;
    unsigned bit = 0;
  };

  // Find every bank macro model that carries the backdoor, and fail when there is none
  bool attach(Env& env);
  size_t memories() const { return memories_.size(); }

  std::vector<uint32_t> snapshot() const;
  std::vector<Location> changes(const std::vector<uint32_t>& before,
                                const std::vector<uint32_t>& after) const;
  bool read(const Location& location) const;
  void flip(const Location& location);

 private:
  static constexpr unsigned kRows = 256;
  static constexpr unsigned kWords = 8;

  std::vector<void*> memories_;
};

// The same for the directory macro models. The link memory may use the same macro, so a test
// finds the directory's bits by raw directory writes.
class DirBackdoor {
 public:
  using Location = BankBackdoor::Location;

  bool attach(Env& env);
  size_t memories() const { return memories_.size(); }

  std::vector<uint32_t> snapshot() const;
  std::vector<Location> changes(const std::vector<uint32_t>& before,
                                const std::vector<uint32_t>& after) const;
  bool read(const Location& location) const;
  void flip(const Location& location);

 private:
  static constexpr unsigned kRows = 2048;
  static constexpr unsigned kWords = 2;

  std::vector<void*> memories_;
};

// Macro bit that holds one bit of an empty slot, found by two raw-mode writes of the bit's word
// and a third that clears it again
BankBackdoor::Location locateSlotBit(Env& env, BankBackdoor& backdoor, unsigned address, unsigned slotBit);

// Macro bits of an upset as the model makes it: the slot bit given and the covered bits after it
unsigned nextCoveredSlotBit(unsigned slotBit);
std::vector<BankBackdoor::Location> locateSlotUpset(Env& env, BankBackdoor& backdoor, unsigned address,
                                                    unsigned slotBit, unsigned bits);

}  // namespace place
}  // namespace tb
