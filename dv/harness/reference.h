// Model states for the before-or-after window

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <memory>
#include <vector>

#include "fa_model.h"
#include "key_driver.h"

namespace tb {

class Env;

class Reference {
 public:
  explicit Reference(Env& env);

  static fa::ModelOptions options();
  void reset();

  // State after every pushed command
  fa::Model& current() { return *current_; }
  // State after the first k commands
  const fa::Model& state(uint64_t k) const;
  bool hasState(uint64_t k) const { return k >= base_ && k <= pushed_; }

  uint64_t pushed() const { return pushed_; }
  uint64_t completedSeen() const { return completedSeen_; }
  uint64_t popped() const { return popped_; }

  // Copies cost time, so a loader with no keys in flight can turn them off
  void setSnapshots(bool enabled);

  // A counter command pushed with keys flowing is unordered against the hits, so its
  // counts and flags are left to the test
  void onPush(const fa::Command& command, uint64_t cycle, bool unordered = false);
  void onCompletedCount(uint64_t count, uint64_t cycle);
  // Returns false when the completion differs from the model's
  bool onCompletion(const fa::Completion& seen, fa::Completion* expected);
  // A completion popped without being read
  void dropCompletion();
  // Leave the completion of the last pushed command to the test. The test settles it once it
  // knows which of the model's outcomes took place, with no later command pushed.
  void deferLast();
  bool deferredSeen() const { return deferredSeen_; }
  // Compare the deferred completion with the chosen outcome and continue from its state
  bool settle(const fa::Model& after, const fa::Completion& expected, fa::Completion* seen);
  // A RANGE_LIMIT write that the register took
  void onRangeLimit(unsigned limit);

  // Window of one key, from acceptance and the completion counts seen
  void onAccept(KeyRecord& record) const;
  void window(const KeyRecord& record, uint64_t* lo, uint64_t* hi) const;
  // Picks the first state in the window that gives the seen result, color included, and
  // meters the key on that choice
  bool matches(const KeyRecord& record, const fa::Result& seen, fa::Result* expected);
  // Count a taken result in the current state
  void onResult(const KeyRecord& record, const fa::Result& result);

  void prune(uint64_t oldestNeeded, uint64_t oldestAccept);

  // Policers as metered by the checked keys, with the policer commands before command
  // index k applied. Time is the key's handshake cycle.
  void applyPolicerCommands(uint64_t k, uint64_t time);
  const fa::Policer& meter(unsigned index) const { return meters_.policers[index]; }
  uint64_t policerCommandsApplied() const { return metersApplied_; }

 private:
  struct Observation {
    uint64_t cycle;
    uint64_t count;
  };

  struct Meters {
    std::vector<fa::Policer> policers;
    std::array<unsigned, 64> dscpColor{};
    std::array<unsigned, 8> pcpColor{};
  };

  struct PolicerCommand {
    uint64_t index;
    fa::Command command;
  };

  void applyTo(Meters& meters, const fa::Command& command, uint64_t time) const;
  unsigned meterKey(Meters& meters, const fa::Outcome& outcome, const fa::Key& key,
                    uint64_t time) const;

  struct Expected {
    fa::Completion completion;
    bool countsChecked;
    bool deferred = false;
  };

  Env& env_;
  std::unique_ptr<fa::Model> current_;
  std::deque<std::shared_ptr<const fa::Model>> snapshots_;
  uint64_t base_ = 0;
  uint64_t pushed_ = 0;
  uint64_t completedSeen_ = 0;
  uint64_t popped_ = 0;
  bool snapshotsEnabled_ = true;
  std::deque<Expected> expected_;
  // Index of the last counter command compared with the model, plus one
  uint64_t orderedCounterEnd_ = 0;
  std::deque<Observation> observations_;
  Meters meters_;
  std::deque<PolicerCommand> policerCommands_;
  uint64_t metersApplied_ = 0;
  bool deferredSeen_ = false;
  fa::Completion deferredCompletion_;
  unsigned deferredTag_ = 0;
};

}  // namespace tb
