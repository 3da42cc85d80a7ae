// Helpers shared by the top-level tests

#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "env.h"
#include "fa_model.h"
#include "fa_rulegen.h"
#include "test_registry.h"

namespace tb {

using Positions = std::array<uint16_t, fa::kGatherBits>;

// Gather positions of the address lane and the source port
constexpr uint16_t kPosLane0 = 0;
constexpr uint16_t kPosSport = 256;
constexpr uint16_t kPosUdf0 = 346;

// Gather positions of a MAC key's fields
constexpr uint16_t kPosMacDst = 0;
constexpr uint16_t kPosMacSrc = 48;
constexpr uint16_t kPosEthertype = 256;
constexpr uint16_t kPosPcp = 296;
constexpr uint16_t kPosVlan = 310;
constexpr uint16_t kPosInPort = 322;

Positions positionsFrom(uint16_t first);
fa::Word128 ipv4(uint32_t address);
fa::Word128 word128(uint64_t high, uint64_t low);

// Commands that must complete with DONE
void runDone(Env& env, const fa::Command& command);
void setupPartition(Env& env, unsigned partition, unsigned profile, const Positions& positions);
// With upset bits, the action word is stored in raw mode with that many check bits inverted
void writeAction(Env& env, unsigned index, const fa::Action& action, unsigned upsetBits = 0);
void writeDefault(Env& env, unsigned profile, bool failSafe, const fa::Action& action);
void writeRange(Env& env, unsigned checker, unsigned field, uint16_t low, uint16_t high);

// The insert of any rule, which must complete with DONE, or its status
void insertRule(Env& env, const fa::Rule& rule);
unsigned insertStatus(Env& env, const fa::Rule& rule);
// Default and fail-safe actions of all three profiles
void writeDefaults(Env& env, const fa::ActionSet& actions);
// Partition set-up of any profile, 0 to 3, with the status it must complete with
void setupPartitionStatus(Env& env, unsigned partition, unsigned profile, const Positions& positions,
                          unsigned status);
// Slot images
fa::Slot ipv4Slot(unsigned rule, unsigned action, uint32_t src, unsigned srcLen, uint32_t dst,
                  unsigned dstLen);
fa::Slot ipv6Half(unsigned rule, unsigned action, bool second, const fa::Word128& address,
                  unsigned length);
// Raw slot write, word 2 (state) last; returns the slot address. With upset bits, word 2 is
// stored in raw mode with that many check bits inverted.
unsigned writeSlot(Env& env, unsigned bank, unsigned bucket, unsigned slot, const fa::Slot& image,
                   unsigned upsetBits = 0);
void pushSlot(Env& env, unsigned address, const fa::Slot& image, unsigned upsetBits = 0);

// Upset of one stored bit (corrected) or two (uncorrectable) in one word of a slot, planted by a
// raw-mode write. The bits are ones that a host rule's match ignores: the source address in word
// 0, the VLAN value in word 1 and the check bits in word 2.
unsigned quietSlotBit(unsigned word);
void plantSlotUpset(Env& env, unsigned address, unsigned word, unsigned bits);
// Rewrite one word of a slot, encoded, from the model's corrected data
void rewriteSlotWord(Env& env, unsigned address, unsigned word);
void writeTcam(Env& env, unsigned entry, const fa::TcamEntry& image);

// Bucket that a key probes in bank 2p + half, from the model's configuration
unsigned probedBucket(const fa::Model& model, unsigned partition, unsigned half,
                      const fa::Key& key);

// Slot addresses holding a valid copy of a rule
std::vector<unsigned> slotsOfRule(const fa::Model& model, unsigned rule);

fa::Action action(bool permit, unsigned redirect = 0, unsigned dscp = 0);

// Send keys and wait for every result
void sendKeys(Env& env, const std::vector<fa::Key>& keys, const KeyTraffic& traffic,
              const ReadyPattern& ready = ReadyPattern());
void waitResults(Env& env, uint64_t cycleLimit = 200000);

// Random keys near the rules of a model state
fa::Key randomKey(Rng& rng, unsigned profile);
fa::Key keyForRule(Rng& rng, const fa::Rule& rule);
// The same with the window bytes that meet the rule's UDF under the configuration, where a window can
fa::Key keyForRule(Rng& rng, const fa::Rule& rule, const fa::UdfConfig& udf);
// Random window bytes, count and L4 offset
void randomWindow(Rng& rng, fa::Key& key);
fa::Key perturb(Rng& rng, fa::Key key);

// Load a list of commands with occasional polling, then drain
void loadCommands(Env& env, const std::vector<fa::Command>& commands);

// Uncorrectable event registers against a model event
void checkUncorrectableStatus(Env& env, const fa::EccEvent& expected, const char* what);

}  // namespace tb

namespace tb {

// Load a rule set by the model's software placement; no keys may be in flight.
// A large set may not fit, and then the rules left out are dropped from the list.
fa::Placement installRules(Env& env, const std::vector<fa::Rule>& rules,
                           const std::array<fa::PartCfg, fa::kNumPartitions>& parts,
                           const fa::ActionSet& actions);
fa::Placement installFitting(Env& env, std::vector<fa::Rule>& rules,
                             const std::array<fa::PartCfg, fa::kNumPartitions>& parts,
                             const fa::ActionSet& actions);

// The placed tables must give the linear search's result for every key
void crossCheck(Env& env, const std::vector<fa::Rule>& rules, const fa::ActionSet& actions,
                const std::vector<fa::Key>& keys);

fa::PartCfg partition(unsigned profile, const Positions& positions);

// Keys for each rule: hits and near misses
std::vector<fa::Key> keysAround(Rng& rng, const std::vector<fa::Rule>& rules, unsigned hits,
                                unsigned misses);

// Start the key stream in the background with a fixed budget
void startKeys(Env& env, std::vector<fa::Key> keys, const KeyTraffic& traffic);

}  // namespace tb

namespace tb {

// A command the design builds, drawn at random; write actions target the given indices
fa::Command randomCommand(Env& env, const std::vector<unsigned>& actionIndices);

// Keep a random command stream going while keys remain to be sent
void commandStream(Env& env, const std::vector<unsigned>& actionIndices, unsigned depth = 6);

// Rule set from the model's generator, partitioned by sequential forward selection
struct GeneratedSet {
  fa::RuleSet set;
  std::array<fa::PartCfg, fa::kNumPartitions> parts{};
};
GeneratedSet generateSet(Env& env, fa::RuleStyle style, unsigned count, uint64_t seed);

std::vector<unsigned> actionsOf(const std::vector<fa::Rule>& rules);

}  // namespace tb
