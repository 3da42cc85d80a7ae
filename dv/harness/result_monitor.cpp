// Result monitor and checker

#include "result_monitor.h"

#include <limits>

#include "Vfa_acl_top.h"
#include "env.h"

namespace tb {

void ResultMonitor::flush() {
  inFlight_.clear();
  headSeen_ = false;
  anyTake_ = false;
}

void ResultMonitor::clearStats() {
  latency_.clear();
  checked_ = 0;
  mismatches_ = 0;
  overtaken_ = 0;
  hits_ = 0;
  errors_ = 0;
  hitBytes_ = 0;
  for (uint64_t& count : colors_) count = 0;
}

uint64_t ResultMonitor::oldestCompletedBefore() const {
  if (inFlight_.empty()) return std::numeric_limits<uint64_t>::max();
  return inFlight_.front().completedBefore;
}

uint64_t ResultMonitor::oldestAccept() const {
  if (inFlight_.empty()) return env_.cycle();
  return inFlight_.front().acceptCycle;
}

void ResultMonitor::drive() {
  if (forced_ >= 0) {
    ready_ = forced_ != 0;
  } else {
    switch (pattern_.mode) {
      case ReadyMode::kAlways:
        ready_ = true;
        break;
      case ReadyMode::kRandom:
        ready_ = env_.rng().chance(pattern_.probability);
        break;
      case ReadyMode::kStalls:
        if (phaseLeft_ == 0) {
          ready_ = !ready_;
          phaseLeft_ = ready_ ? env_.rng().range(pattern_.highMin, pattern_.highMax)
                              : env_.rng().range(pattern_.lowMin, pattern_.lowMax);
        }
        --phaseLeft_;
        break;
    }
  }
  env_.dut().result_ready_i = ready_;
  if (!ready_) {
    lastReadyLow_ = env_.cycle();
    readyEverLow_ = true;
  }
}

void ResultMonitor::sample(uint64_t cycle) {
  Vfa_acl_top& dut = env_.dut();
  if (!dut.result_valid_o) return;

  if (inFlight_.empty()) {
    env_.fail("result_valid_o with no key outstanding (result %s)",
              resultText(unpackResult(dut.result_o)).c_str());
    return;
  }
  if (!headSeen_) {
    headSeen_ = true;
    headFirstValid_ = cycle;
  }
  if (!dut.result_ready_i) return;

  // Take the result
  fa::Result seen = unpackResult(dut.result_o);
  KeyRecord record = inFlight_.front();
  inFlight_.pop_front();
  headSeen_ = false;
  bool previousLate = anyTake_ && lastTake_ >= record.acceptCycle + kLatency;
  lastTake_ = cycle;
  anyTake_ = true;
  ++checked_;
  if (seen.hit) {
    ++hits_;
    hitBytes_ += record.key.frame_len & 0x3fff;
  }
  if (seen.error) ++errors_;
  ++colors_[seen.color & 3];
  if (keep_) taken_.push_back({record.acceptCycle, record.key, seen});

  // Check the latency
  uint64_t latency = headFirstValid_ - record.acceptCycle;
  if (latency < kLatency) {
    env_.fail("key %llu accepted in cycle %llu gave its result after %llu cycles",
              (unsigned long long)record.id, (unsigned long long)record.acceptCycle,
              (unsigned long long)latency);
  }
  bool readyHigh = !readyEverLow_ || lastReadyLow_ < record.acceptCycle;
  if (readyHigh && !previousLate) {
    ++latency_[latency];
    if (strictLatency_ && latency != kLatency) {
      env_.fail("key %llu accepted in cycle %llu: result_valid_o after %llu cycles, expected %u",
                (unsigned long long)record.id, (unsigned long long)record.acceptCycle,
                (unsigned long long)latency, kLatency);
    }
  }

  // Compare with the model over the window
  uint64_t lo = 0;
  uint64_t hi = 0;
  env_.reference.window(record, &lo, &hi);
  if (env_.reference.completedSeen() > hi) ++overtaken_;
  fa::Result expected;
  bool same = env_.reference.matches(record, seen, &expected);
  if (!same) {
    ++mismatches_;
    env_.fail("key %llu [%s] accepted in cycle %llu: expected %s (states %llu..%llu), seen %s",
              (unsigned long long)record.id, keyText(record.key).c_str(),
              (unsigned long long)record.acceptCycle, resultText(expected).c_str(),
              (unsigned long long)lo, (unsigned long long)hi, resultText(seen).c_str());
  }

  // Count the hit as the model expects it
  const fa::Result& counted = same ? seen : expected;
  env_.reference.onResult(record, counted);
  if (counted.hit && !counted.error) {
    auto watched = watched_.find(counted.rule);
    if (watched != watched_.end()) {
      watched->second.push_back({record.acceptCycle, record.key.frame_len & 0x3fffu});
    }
  }
}

void ResultMonitor::expect(const KeyRecord& record) {
  inFlight_.push_back(record);
  if (inFlight_.size() > kResultFifoDepth) {
    env_.fail("%zu keys outstanding, more than the %u result credits", inFlight_.size(),
              kResultFifoDepth);
  }
}

}  // namespace tb
