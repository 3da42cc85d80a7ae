// Key stream driver

#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <vector>

#include "fields.h"

namespace tb {

class Env;

enum class KeyMode {
  kIdle,       // valid stays low
  kFull,       // a key offered in every cycle
  kBernoulli,  // one arrival per cycle with the given probability, queued
  kGaps        // bursts at full rate separated by random gaps
};

struct KeyTraffic {
  KeyMode mode = KeyMode::kIdle;
  double load = 1.0;
  unsigned burstMin = 1;
  unsigned burstMax = 8;
  unsigned gapMin = 0;
  unsigned gapMax = 12;
};

// One accepted key, as the checker sees it
struct KeyRecord {
  uint64_t id = 0;
  fa::Key key;
  uint64_t acceptCycle = 0;
  // Commands completed before acceptance and pushed by then
  uint64_t completedBefore = 0;
  uint64_t pushedBefore = 0;
  // result_ready_i stayed high from acceptance on
  bool readyHigh = true;
};

class KeyDriver {
 public:
  explicit KeyDriver(Env& env) : env_(env) {}

  void setTraffic(const KeyTraffic& traffic) { traffic_ = traffic; }
  void setSource(std::function<fa::Key()> source) { source_ = std::move(source); }
  // Number of keys still to send; the driver goes idle after them
  void setBudget(uint64_t keys) { budget_ = keys; }
  uint64_t budget() const { return budget_; }
  void stop();

  // Clear the stream after a reset of the design
  void flush();

  void drive();
  void sample(uint64_t cycle);

  // Figures since the last clearStats
  void clearStats();
  uint64_t accepted() const { return accepted_; }
  uint64_t offeredCycles() const { return offeredCycles_; }
  uint64_t stallCycles() const { return stallCycles_; }
  uint64_t arrivals() const { return arrivals_; }
  uint64_t waitedKeys() const { return waitedKeys_; }
  const std::vector<uint64_t>& stallList() const { return stallList_; }
  bool busy() const { return holding_ || backlog_ > 0; }

 private:
  Env& env_;
  KeyTraffic traffic_;
  std::function<fa::Key()> source_;
  uint64_t budget_ = 0;
  uint64_t nextId_ = 0;

  bool holding_ = false;
  fa::Key current_;
  WideBits currentBits_ = packKey(fa::Key());
  const WideBits idleBits_ = packKey(fa::Key());
  uint64_t backlog_ = 0;
  unsigned burstLeft_ = 0;
  unsigned gapLeft_ = 0;
  bool currentWaited_ = false;

  uint64_t accepted_ = 0;
  uint64_t offeredCycles_ = 0;
  uint64_t stallCycles_ = 0;
  uint64_t arrivals_ = 0;
  uint64_t waitedKeys_ = 0;
  std::vector<uint64_t> stallList_;
};

}  // namespace tb
