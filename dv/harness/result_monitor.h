// Result monitor and checker

#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <vector>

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

// One hit on a watched rule, in the order the rule counts them
struct HitRecord {
  uint64_t acceptCycle = 0;
  unsigned frameLen = 0;
};

// One taken result, kept for a test that checks it itself
struct TakenResult {
  uint64_t acceptCycle = 0;
  fa::Key key;
  fa::Result result;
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
  // Frame bytes of the hit results, as the counters add them
  uint64_t hitBytes() const { return hitBytes_; }
  uint64_t errorCount() const { return errors_; }
  // Results that left after more commands had completed than their lookup could see
  uint64_t overtaken() const { return overtaken_; }

  // Results seen, by color, and the taken results kept on request
  uint64_t colorCount(unsigned color) const { return colors_[color & 3]; }
  void keepResults(bool keep) {
    keep_ = keep;
    taken_.clear();
  }
  const std::vector<TakenResult>& taken() const { return taken_; }

  // Keep the hits of one rule from now on
  void watchRule(unsigned rule) { watched_[rule].clear(); }
  const std::vector<HitRecord>& hitsOn(unsigned rule) const { return watched_.at(rule); }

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
  uint64_t hitBytes_ = 0;
  std::map<uint64_t, uint64_t> latency_;
  std::map<unsigned, std::vector<HitRecord>> watched_;
  uint64_t colors_[4] = {};
  bool keep_ = false;
  std::vector<TakenResult> taken_;
};

}  // namespace tb
