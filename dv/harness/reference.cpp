// Model states for the before-or-after window

#include "reference.h"

#include <algorithm>

#include "env.h"

namespace tb {

Reference::Reference(Env& env) : env_(env) { reset(); }

namespace {

bool counterCommand(unsigned opcode) {
  return opcode == fa::kOpReadClearCnt || opcode == fa::kOpReadCnt || opcode == fa::kOpRawCntWrite ||
         opcode == fa::kOpRawCntRead;
}

bool meterCommand(unsigned opcode) {
  return opcode == fa::kOpWritePolicer || opcode == fa::kOpWriteDscpColor;
}

}  // namespace

fa::ModelOptions Reference::options() {
  fa::ModelOptions options;
  options.engine_commands = true;
  options.counter_commands = true;
  options.policer_commands = true;
  options.meter_colors = true;
  options.count_hits = true;
  return options;
}

void Reference::reset() {
  current_ = std::make_unique<fa::Model>(options());
  snapshots_.clear();
  expected_.clear();
  observations_.clear();
  base_ = 0;
  orderedCounterEnd_ = 0;
  pushed_ = 0;
  completedSeen_ = 0;
  popped_ = 0;
  meters_.policers.assign(fa::kNumPolicers, fa::Policer());
  meters_.dscpColor.fill(0);
  meters_.pcpColor.fill(0);
  policerCommands_.clear();
  metersApplied_ = 0;
}

const fa::Model& Reference::state(uint64_t k) const {
  if (k == pushed_) return *current_;
  return *snapshots_.at(k - base_);
}

void Reference::setSnapshots(bool enabled) { snapshotsEnabled_ = enabled; }

void Reference::onPush(const fa::Command& command, uint64_t cycle, bool unordered) {
  // Hits are counted when their results are taken, so a compared counter command needs a
  // quiet key side from its push to its completion
  bool ordered = counterCommand(command.opcode & 0xff) && !unordered;
  if (ordered) {
    env_.check(env_.results.outstanding() == 0 && !env_.keys.busy() && env_.keys.budget() == 0,
               "testbench: %s pushed with keys in flight, its counts are not exact",
               fa::opcode_name(command.opcode));
    orderedCounterEnd_ = pushed_ + 1;
  }

  if (snapshotsEnabled_) {
    snapshots_.push_back(std::make_shared<const fa::Model>(*current_));
  } else {
    snapshots_.clear();
    base_ = pushed_ + 1;
  }
  // Keys meter on the harness's own policers, which the model's copy never sees, so the
  // token counts of READ_POLICER are left to the test
  fa::Completion completion = current_->execute(command, cycle);
  unsigned opcode = command.opcode & 0xff;
  if (meterCommand(opcode) && completion.status == fa::kDone) {
    policerCommands_.push_back({pushed_, command});
  }
  expected_.push_back({completion, !unordered && opcode != fa::kOpReadPolicer});
  ++pushed_;
}

void Reference::onCompletedCount(uint64_t count, uint64_t cycle) {
  if (count < completedSeen_ || count > pushed_) {
    env_.fail("completion count %llu seen after %llu, with %llu pushed", (unsigned long long)count,
              (unsigned long long)completedSeen_, (unsigned long long)pushed_);
    return;
  }
  completedSeen_ = count;
  observations_.push_back({cycle, count});
}

bool Reference::onCompletion(const fa::Completion& seen, fa::Completion* expected) {
  if (expected_.empty()) {
    env_.fail("completion %s with no command outstanding", fa::to_string(seen).c_str());
    return false;
  }
  *expected = expected_.front().completion;
  bool countsChecked = expected_.front().countsChecked;
  bool deferred = expected_.front().deferred;
  expected_.pop_front();
  ++popped_;
  if (popped_ > completedSeen_) completedSeen_ = popped_;
  if (deferred) {
    deferredSeen_ = true;
    deferredCompletion_ = seen;
    deferredTag_ = expected->tag;
    *expected = seen;
    return true;
  }

  bool same = seen.opcode == expected->opcode && seen.tag == expected->tag &&
              seen.status == expected->status;
  if (!expected->unpredictable && countsChecked) {
    same = same && seen.sat_packets == expected->sat_packets &&
           seen.sat_bytes == expected->sat_bytes && seen.uncorrectable == expected->uncorrectable &&
           seen.corrected == expected->corrected &&
           seen.data == expected->data;
  }
  return same;
}

void Reference::dropCompletion() {
  if (expected_.empty()) {
    env_.fail("completion popped with no command outstanding");
    return;
  }
  expected_.pop_front();
  ++popped_;
  if (popped_ > completedSeen_) completedSeen_ = popped_;
}

void Reference::deferLast() {
  if (expected_.empty() || popped_ + expected_.size() != pushed_) {
    env_.fail("testbench: no outstanding command to defer");
    return;
  }
  expected_.back().deferred = true;
  deferredSeen_ = false;
}

bool Reference::settle(const fa::Model& after, const fa::Completion& expected, fa::Completion* seen) {
  if (!deferredSeen_ || popped_ != pushed_) {
    env_.fail("testbench: settle without a deferred completion, or with commands pushed after it");
    return false;
  }
  deferredSeen_ = false;
  *seen = deferredCompletion_;
  // The test's outcomes are computed before the push gives the command its tag
  bool same = seen->opcode == expected.opcode && seen->tag == deferredTag_ && seen->status == expected.status;
  if (!expected.unpredictable) {
    same = same && seen->uncorrectable == expected.uncorrectable && seen->corrected == expected.corrected &&
           seen->data == expected.data;
  }
  *current_ = after;
  return same;
}

void Reference::onRangeLimit(unsigned limit) {
  // The engine takes RANGE_LIMIT when it starts a command, the model when it is pushed
  for (const Expected& queued : expected_) {
    env_.check(queued.completion.opcode != fa::kOpInsert,
               "testbench: RANGE_LIMIT written while an INSERT is queued");
  }
  current_->set_range_limit(limit);
}

void Reference::onAccept(KeyRecord& record) const {
  record.completedBefore = completedSeen_;
  record.pushedBefore = pushed_;
  env_.check(orderedCounterEnd_ <= completedSeen_,
             "testbench: key %llu accepted while a compared counter command runs",
             (unsigned long long)record.id);
}

void Reference::onResult(const KeyRecord& record, const fa::Result& result) {
  if (record.key.profile == fa::kReserved) current_->count_reserved_key();
  current_->count_result(result, record.key.frame_len);
}

void Reference::window(const KeyRecord& record, uint64_t* lo, uint64_t* hi) const {
  *lo = record.completedBefore;
  *hi = record.pushedBefore;

  // A count read at or after the key's lookup cycle bounds the commands it can see
  uint64_t lookupCycle = record.acceptCycle + 1;
  auto later = std::lower_bound(
      observations_.begin(), observations_.end(), lookupCycle,
      [](const Observation& observation, uint64_t cycle) { return observation.cycle < cycle; });
  if (later != observations_.end()) *hi = std::min(*hi, later->count + 1);
  if (*hi < *lo) *hi = *lo;
}

void Reference::applyTo(Meters& meters, const fa::Command& command, uint64_t time) const {
  if ((command.opcode & 0xff) == fa::kOpWriteDscpColor) {
    if ((command.args[0] >> 16) & 1)
      meters.pcpColor[command.args[0] & 7] = (command.args[0] >> 8) & 3;
    else
      meters.dscpColor[command.args[0] & 0x3f] = (command.args[0] >> 8) & 3;
    return;
  }

  // A write fills both buckets, so any time up to the next key's gives the same colors
  fa::Policer& policer = meters.policers[command.args[0] & 0x3ff];
  policer.cir = command.args[1];
  policer.pir = command.args[2];
  policer.cbs = command.args[3] & 0xffffff;
  policer.pbs = command.args[4] & 0xffffff;
  policer.color_aware = (command.args[0] >> 16) & 1;
  policer.tc = uint64_t{policer.cbs} << 24;
  policer.tp = uint64_t{policer.pbs} << 24;
  policer.last = time;
}

void Reference::applyPolicerCommands(uint64_t k, uint64_t time) {
  while (!policerCommands_.empty() && policerCommands_.front().index < k) {
    applyTo(meters_, policerCommands_.front().command, time);
    policerCommands_.pop_front();
  }
  metersApplied_ = std::max(metersApplied_, k);
}

unsigned Reference::meterKey(Meters& meters, const fa::Outcome& outcome, const fa::Key& key,
                             uint64_t time) const {
  if (!outcome.policer_en) return fa::kColorNone;
  // A MAC key takes its pre-color from the PCP map and never reads the DSCP map
  unsigned preColor = key.profile == fa::kMac ? meters.pcpColor[key.pcp & 7] : meters.dscpColor[key.dscp & 0x3f];
  if (preColor == fa::kColorNone) preColor = fa::kGreen;
  return meters.policers[outcome.policer_idx & 0x3ff].meter(key.frame_len & 0x3fff, time,
                                                            preColor);
}

bool Reference::matches(const KeyRecord& record, const fa::Result& seen, fa::Result* expected) {
  uint64_t lo = 0;
  uint64_t hi = 0;
  window(record, &lo, &hi);
  if (!hasState(lo) || !hasState(hi)) {
    env_.abort("model state %llu..%llu for key %llu is not kept (base %llu, pushed %llu)",
               (unsigned long long)lo, (unsigned long long)hi, (unsigned long long)record.id,
               (unsigned long long)base_, (unsigned long long)pushed_);
  }

  // Try each state on a copy of the policer, never going back past a write that an
  // earlier key already saw
  uint64_t time = record.acceptCycle;
  uint64_t chosen = lo;
  bool same = false;
  for (uint64_t k = lo; k <= hi && !same; ++k) {
    fa::Outcome outcome = state(k).lookup(record.key);
    if (outcome.policer_en) {
      unsigned index = outcome.policer_idx & 0x3ff;
      Meters trial;
      trial.policers.assign(1, meters_.policers[index]);
      trial.dscpColor = meters_.dscpColor;
      trial.pcpColor = meters_.pcpColor;
      uint64_t seenBy = std::max(k, metersApplied_);
      for (const PolicerCommand& pending : policerCommands_) {
        if (pending.index >= seenBy) break;
        bool dscp = (pending.command.opcode & 0xff) == fa::kOpWriteDscpColor;
        if (!dscp && (pending.command.args[0] & 0x3ff) != index) continue;
        fa::Command local = pending.command;
        if (!dscp) local.args[0] &= ~0x3ffu;
        applyTo(trial, local, time);
      }
      fa::Outcome single = outcome;
      single.policer_idx = 0;
      outcome.result.color = meterKey(trial, single, record.key, time);
    }
    if (k == lo) *expected = outcome.result;
    if (outcome.result == seen) {
      same = true;
      chosen = k;
    }
  }

  // Meter the key for real on the chosen state
  applyPolicerCommands(std::max(chosen, metersApplied_), time);
  fa::Outcome outcome = state(chosen).lookup(record.key);
  meterKey(meters_, outcome, record.key, time);
  return same;
}

void Reference::prune(uint64_t oldestNeeded, uint64_t oldestAccept) {
  oldestNeeded = std::min(oldestNeeded, completedSeen_);
  while (base_ < oldestNeeded && !snapshots_.empty()) {
    snapshots_.pop_front();
    ++base_;
  }
  while (observations_.size() > 1 && observations_[1].cycle <= oldestAccept) {
    observations_.pop_front();
  }
}

}  // namespace tb
