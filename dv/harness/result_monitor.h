// Result monitor and checker

#pragma once

#include <cstdint>
#include <deque>
#include <map>

#include "fields.h"
#include "key_driver.h"

namespace tb {

class Env;

enum class ReadyMode {
  kAlways,
  kRandom,  // high with the given probability in each cycle
  kStalls   // long low windows between high windows
};

struct ReadyPattern {
  ReadyMode mode = ReadyMode::kAlways;
  double probability = 0.7;
  unsigned lowMin = 50;
  unsigned lowMax = 400;
  unsigned highMin = 20;
  unsigned highMax = 200;
};

class ResultMonitor {
 public:
  explicit ResultMonitor(Env& env) : env_(env) {}

  void setReady(const ReadyPattern& pattern) { pattern_ = pattern; }
  void forceReady(int level) { forced_ = level; }

  void expect(const KeyRecord& record);
  void flush();

  void drive();
  void sample(uint64_t cycle);

  size_t outstanding() const { return inFlight_.size(); }
  uint64_t oldestCompletedBefore() const;
  uint64_t oldestAccept() const;
  uint64_t checked() const { return checked_; }
  uint64_t mismatches() const { return mismatches_; }

  // Latency of results whose key saw result_ready_i high throughout
  const std::map<uint64_t, uint64_t>& latencyHistogram() const { return latency_; }
  void clearStats();
  // Require the fixed latency for every result that qualifies
  void setStrictLatency(bool strict) { strictLatency_ = strict; }
  uint64_t hitCount() const { return hits_; }
  uint64_t errorCount() const { return errors_; }
  // Results that left after more commands had completed than their lookup could see
  uint64_t overtaken() const { return overtaken_; }

 private:
  Env& env_;
  ReadyPattern pattern_;
  int forced_ = -1;
  bool ready_ = true;
  unsigned phaseLeft_ = 0;
  std::deque<KeyRecord> inFlight_;
  uint64_t headFirstValid_ = 0;
  bool headSeen_ = false;
  uint64_t lastReadyLow_ = 0;
  bool readyEverLow_ = false;
  uint64_t lastTake_ = 0;
  bool anyTake_ = false;
  bool strictLatency_ = false;
  uint64_t checked_ = 0;
  uint64_t mismatches_ = 0;
  uint64_t overtaken_ = 0;
  uint64_t hits_ = 0;
  uint64_t errors_ = 0;
  std::map<uint64_t, uint64_t> latency_;
};

}  // namespace tb
