// Directory entry upsets at the start of a list walk

#include <functional>
#include <map>
#include <string>
#include <vector>

#include "Vfa_acl_top.h"
#include "Vfa_acl_top__Dpi.h"
#include "place.h"
#include "upset.h"
#include "svdpi.h"
#include "verilated.h"

namespace {

// Scopes of the read monitors bound into the directory macro models, by name
std::map<std::string, svScope>& monitorScopes() {
  static std::map<std::string, svScope> scopes;
  return scopes;
}

}  // namespace

void fa_dir_monitor_register() {
  svScope scope = svGetScope();
  monitorScopes()[svGetNameFromScope(scope)] = scope;
}

namespace tb {
namespace {

using Location = place::DirBackdoor::Location;
using place::traceText;

constexpr unsigned kEntryBit = fa::kDirEntryW;
constexpr unsigned kStateHigh = 297;
constexpr unsigned kSlotUpsetBit = 31;
constexpr uint32_t kFourDst = 0xc0a81230;
constexpr uint32_t kSweepDst = 0xc0a85500;
constexpr uint64_t kWaitLimit = 200000;

// Stored bits that every upset of the running test flips: two are uncorrectable, one is corrected
unsigned upsetBits = 2;

// Reads of one directory macro row. The monitors are named like the backdoors of the same
// macros, so both lists are in the same order.
class DirMonitor {
 public:
  bool attach(const place::DirBackdoor& backdoor) {
    scopes_.clear();
    for (const auto& entry : monitorScopes()) scopes_.push_back(entry.second);
    return !scopes_.empty() && scopes_.size() == backdoor.memories();
  }

  void watch(const Location& location) {
    for (svScope scope : scopes_) {
      svSetScope(scope);
      fa_dir_monitor_watch(~0u);
    }
    memory_ = location.memory;
    svSetScope(scopes_.at(memory_));
    fa_dir_monitor_watch(location.row);
  }

  unsigned reads() const {
    svSetScope(scopes_.at(memory_));
    return fa_dir_monitor_reads();
  }

 private:
  std::vector<svScope> scopes_;
  unsigned memory_ = 0;
};

void startBanks(Env& env, unsigned bits) {
  env.startUp();
  upsetBits = bits;
  upset::setUpsetBits(env, bits);
  place::writeActions(env);
  setupPartition(env, 0, fa::kIpv4, positionsFrom(kPosLane0));
}

fa::InsertTrace trial(const fa::Model& model, const fa::Rule& rule) {
  fa::Model copy = model;
  copy.execute(fa::cmd_insert(rule));
  return copy.last_insert();
}

std::vector<fa::Key> keysOf(Env& env, const std::vector<fa::Rule>& rules, unsigned hits) {
  std::vector<fa::Key> keys;
  for (const fa::Rule& rule : rules) {
    std::vector<fa::Key> some = place::hitsOf(env, rule, hits);
    keys.insert(keys.end(), some.begin(), some.end());
    some = place::missesOf(env, rule, hits / 4 + 1);
    keys.insert(keys.end(), some.begin(), some.end());
  }
  return keys;
}

using upset::locateEntryBit;

// Macro bits of an entry upset, the bit given and the bits after it
std::vector<Location> locateEntryUpset(Env& env, place::DirBackdoor& backdoor, unsigned rule, unsigned entryBit) {
  return upset::locateEntryUpset(env, backdoor, rule, entryBit, upsetBits);
}

template <typename Backdoor>
void flipAll(Backdoor& backdoor, const std::vector<Location>& targets) {
  for (const Location& target : targets) backdoor.flip(target);
}

// Attach both views of the directory macros, and check that a raw read of one entry is seen as a
// read of its row
void attachDirectory(Env& env, place::DirBackdoor& backdoor, DirMonitor& monitor, unsigned rule) {
  if (!backdoor.attach(env)) env.abort("no directory macro memory is visible to the testbench");
  if (!monitor.attach(backdoor)) env.abort("the directory macros have no read monitor of their own");
  Location location = locateEntryBit(env, backdoor, rule, kEntryBit);
  monitor.watch(location);
  env.host.run(fa::cmd_raw_dir_read(rule));
  unsigned reads = monitor.reads();
  env.progress("%zu directory macros, entry %u in macro %u row %u, %u reads seen for one RAW_DIR_READ",
               backdoor.memories(), rule, location.memory, location.row, reads);
  if (reads == 0) env.abort("backdoor: the read monitor did not see RAW_DIR_READ of rule %u", rule);
}

// One outcome that the model allows for a command met by an upset
struct Outcome {
  std::string name;
  fa::Model after;
  fa::Completion completion;
};

Outcome outcome(const std::string& name, fa::Model model, const fa::Command& command) {
  fa::Completion completion = model.execute(command);
  return {name, std::move(model), completion};
}

Outcome walkUpset(const std::string& name, const fa::Model& before, const fa::Command& command, unsigned walk) {
  fa::Model upset = before;
  upset.arm_walk_upset(walk, kEntryBit);
  return outcome(name, upset, command);
}

// The command runs as without an upset, which lands in the entry after the command's last read
Outcome upsetAfter(const std::string& name, const Outcome& plain, unsigned rule) {
  Outcome late = plain;
  late.name = name;
  late.after.upset_directory(rule, kEntryBit);
  return late;
}

bool directoryError(const fa::Completion& completion, unsigned rule) {
  return completion.status == fa::kEcc && completion.data[0] == (fa::kErrDirectory << 16 | rule);
}

void settle(Env& env, const Outcome& chosen, const char* what) {
  fa::Completion seen;
  bool same = env.reference.settle(chosen.after, chosen.completion, &seen);
  env.check(same, "%s: outcome %s expects %s, seen %s", what, chosen.name.c_str(),
            fa::to_string(chosen.completion).c_str(), fa::to_string(seen).c_str());
}

// Tick until the monitor has counted a number of reads, or the command has completed. The
// completion is polled only now and then, because a poll takes cycles in which no upset is made.
void waitReads(Env& env, const DirMonitor& monitor, unsigned reads) {
  for (uint64_t waited = 1; monitor.reads() < reads; ++waited) {
    if (waited >= kWaitLimit) {
      env.abort("the entry was read %u times in %llu cycles", monitor.reads(), (unsigned long long)kWaitLimit);
    }
    env.tick();
    if (waited % 512 == 0) {
      env.host.poll();
      if (env.reference.popped() == env.reference.pushed()) return;
    }
  }
}

// Tick until every given macro bit is set
void waitSet(Env& env, const place::DirBackdoor& backdoor, const std::vector<Location>& bits, const char* what) {
  for (uint64_t waited = 0; waited < kWaitLimit; ++waited) {
    bool all = true;
    for (const Location& bit : bits) all = all && backdoor.read(bit);
    if (all) return;
    env.tick();
  }
  env.abort("%s was never seen", what);
}

// Run the deferred command to its completion, keeping the cycles of the entry's reads after the
// first few
std::vector<uint64_t> completeWatching(Env& env, const DirMonitor& monitor, uint64_t start, unsigned after = 0) {
  std::vector<uint64_t> cycles;
  while (env.reference.popped() < env.reference.pushed()) {
    for (unsigned t = 0; t < 8; ++t) {
      env.tick();
      while (after + cycles.size() < monitor.reads()) cycles.push_back(env.cycle() - start);
    }
    env.host.poll();
  }
  return cycles;
}

std::string cycleList(const std::vector<uint64_t>& cycles) {
  std::string text;
  for (uint64_t cycle : cycles) text += (text.empty() ? "" : ", ") + std::to_string(cycle);
  return text.empty() ? "none" : text;
}

// Every rule whose entry the model holds failing refuses delete, modify action and insert with
// ECC, kind DIRECTORY, and changes nothing
void refuseFailing(Env& env, const std::vector<fa::Rule>& rules) {
  for (const fa::Rule& rule : rules) {
    if ((fa::dir_status(env.reference.current().directory(rule.number)) != fa::kEccUncorrectable)) continue;
    fa::Completion removed = env.host.run(fa::cmd_delete(rule.number));
    fa::Completion modified = env.host.run(fa::cmd_modify_action(rule.number, 40));
    fa::Completion inserted = env.host.run(fa::cmd_insert(rule));
    bool refused = directoryError(removed, rule.number) && directoryError(modified, rule.number) &&
                   directoryError(inserted, rule.number);
    env.check(refused, "rule %u with a failing entry: delete %s, modify action %s, insert %s", rule.number,
              fa::to_string(removed).c_str(), fa::to_string(modified).c_str(), fa::to_string(inserted).c_str());
    if (refused) {
      env.progress("rule %u with a failing entry: delete, modify action and insert refused with DIRECTORY",
                   rule.number);
    }
  }
}

std::vector<unsigned> numbersOf(const std::vector<fa::Rule>& rules) {
  std::vector<unsigned> numbers;
  for (const fa::Rule& rule : rules) numbers.push_back(rule.number);
  return numbers;
}

// Rule 10 in the TCAM covers every rule of a sweep, so keys give the same result whichever
// outcome takes place, and rule 30 lies outside it
struct Cover {
  fa::Rule rule = place::ipv4Rule(10, 11, kSweepDst, 24);
  fa::Rule outside = place::ipv4Rule(30, 31, 0xc0a86640, 32);
};

void installCover(Env& env, place::KeyPool& keys, const Cover& cover) {
  keys.set(keysOf(env, {cover.rule, cover.outside}, 16));
  keys.start(KeyMode::kFull);
  place::insert(env, cover.rule);
  place::insert(env, cover.outside);
  const std::vector<fa::CopyAddr>& copies = env.reference.current().copies_of(cover.rule.number);
  if (copies.size() != 1 || !copies[0].tcam) env.abort("scenario: rule %u should take one TCAM entry", cover.rule.number);
}

// Flip times of a sweep: after a number of reads of the entry, and some cycles more
struct FlipTime {
  unsigned reads;
  unsigned delay;
};

// Sweep an upset of the entry over a delete or modify action of a rule with four copies. The
// command reads the entry once for itself and once at the start of each pass, and the number of
// reads seen before the upset names where it landed. A delete frees the entry at its end, so an
// upset after that stays in the free entry.
void sweepPasses(Env& env, bool remove, unsigned bits) {
  startBanks(env, bits);
  place::KeyPool keys(env);
  place::DirBackdoor backdoor;
  DirMonitor monitor;
  Cover cover;
  attachDirectory(env, backdoor, monitor, 99);
  installCover(env, keys, cover);

  const std::vector<FlipTime> flips = {{0, 0}, {1, 0}, {1, 1}, {1, 2}, {1, 5}, {2, 0},
                                       {2, 1}, {2, 2}, {2, 5}, {2, 13}, {3, 0}, {3, 8}, {3, 3000}};
  const char* names[6] = {"before the command", "at the check pass", "at the write pass", "after the write pass read",
                          "after the free", "none"};
  const char* what = remove ? "delete" : "modify action";
  unsigned counts[5] = {0, 0, 0, 0, 0};
  std::vector<fa::Rule> rules;

  for (unsigned run = 0; run <= flips.size(); ++run) {
    fa::Rule rule = place::ipv4Rule(100 + run, 21, kSweepDst | (4 * run), 30);
    fa::InsertTrace plan = trial(env.reference.current(), rule);
    if (plan.status != fa::kDone || plan.copy_addresses.size() != 4 || plan.total_moves) {
      env.abort("scenario: rule %u should take four bank copies without moves (%s)", rule.number,
                traceText(plan).c_str());
    }
    std::vector<Location> targets = locateEntryUpset(env, backdoor, rule.number, kEntryBit);
    const Location& target = targets[0];
    Location used = locateEntryBit(env, backdoor, rule.number, 0);
    keys.add(place::hitsOf(env, rule, 8));
    env.check(place::insert(env, rule).status == fa::kDone, "insert of rule %u", rule.number);
    rules.push_back(rule);

    // Outcomes of the model
    fa::Command command = remove ? fa::cmd_delete(rule.number) : fa::cmd_modify_action(rule.number, 42);
    const fa::Model& before = env.reference.current();
    fa::Model early = before;
    early.upset_directory(rule.number, kEntryBit);
    std::vector<Outcome> outcomes;
    outcomes.push_back(outcome(names[0], early, command));
    outcomes.push_back(walkUpset(names[1], before, command, 0));
    outcomes.push_back(walkUpset(names[2], before, command, 1));
    Outcome plain = outcome(names[3], before, command);
    outcomes.push_back(remove ? plain : upsetAfter(names[3], plain, rule.number));
    outcomes.push_back(upsetAfter(names[4], plain, rule.number));
    outcomes.push_back(plain);
    outcomes.back().name = names[5];
    for (unsigned i = 0; i < 3; ++i) {
      bool expected = bits == 1 ? outcomes[i].completion.status == fa::kDone
                                : directoryError(outcomes[i].completion, rule.number);
      if (!expected) {
        env.abort("scenario: outcome %s of %u flipped bits, model gives %s", names[i], bits,
                  fa::to_string(outcomes[i].completion).c_str());
      }
    }
    if (plain.completion.status != fa::kDone) env.abort("scenario: %s of rule %u should be done", what, rule.number);

    // Push, and upset the entry at the run's flip time
    monitor.watch(target);
    env.host.push(command);
    env.reference.deferLast();
    uint64_t start = env.cycle();
    unsigned chosen = 5;
    if (run == 0) {
      std::vector<uint64_t> cycles = completeWatching(env, monitor, start);
      env.progress("%s of rule %u without an upset reads its entry at cycles %s after the push", what, rule.number,
                   cycleList(cycles).c_str());
      env.check(cycles.size() == 3, "%s read the entry %zu times, expected 3 (the command and its two passes)", what,
                cycles.size());
    } else {
      const FlipTime& flip = flips[run - 1];
      waitReads(env, monitor, flip.reads);
      env.tick(flip.delay);
      unsigned seen = monitor.reads();
      bool freed = !backdoor.read(used);
      uint64_t flipped = env.cycle() - start;
      flipAll(backdoor, targets);
      chosen = seen < 3 ? seen : remove && freed ? 4 : 3;
      env.host.drain();
      env.progress("run %u: upset %llu cycles after the push, after %u reads of the entry, %u reads in all", run,
                   (unsigned long long)flipped, seen, monitor.reads());
    }
    if (run > 0) ++counts[chosen];
    settle(env, outcomes[chosen], what);
    env.progress("run %u: %s, outcome %s", run, fa::to_string(outcomes[chosen].completion).c_str(),
                 outcomes[chosen].name.c_str());
    place::checkTables(env, what, {rule.number});
  }

  // Failing entries refuse the rule's commands, and the tables are as the model holds them
  refuseFailing(env, rules);
  env.tick(200);
  keys.stop();
  std::vector<unsigned> numbers = numbersOf(rules);
  numbers.push_back(cover.rule.number);
  numbers.push_back(cover.outside.number);
  place::checkTables(env, "after the sweep", numbers);
  place::readRanges(env);
  env.progress("%s: upsets landed %u %s, %u %s, %u %s, %u %s, %u %s", what, counts[0], names[0], counts[1], names[1],
               counts[2], names[2], counts[3], names[3], counts[4], names[4]);
  env.check(counts[1] > 0, "%s: no upset landed between the command's read and the check pass", what);
  env.check(counts[2] > 0, "%s: no upset landed between the two passes", what);
}

TB_TEST(t_dir_upset_delete_walks, 711) { sweepPasses(env, true, 2); }

TB_TEST(t_dir_upset_modify_walks, 712) { sweepPasses(env, false, 2); }

TB_TEST(t_dir_upset_delete_walks_corrected, 941) { sweepPasses(env, true, 1); }

TB_TEST(t_dir_upset_modify_walks_corrected, 942) { sweepPasses(env, false, 1); }

// Sweep an upset of the entry over the end of an insert of a rule with four copies and a checker,
// from the moment the entry counts the fourth copy. The first check then reads the entry, the
// counter pair is cleared and the walk that turns the copies valid reads it again. The rule's
// counter pair is preset, so a read of it shows whether the clear took place.
void sweepInsertEnd(Env& env, unsigned targetWalk, unsigned bits) {
  startBanks(env, bits);
  place::KeyPool keys(env);
  place::DirBackdoor backdoor;
  DirMonitor monitor;
  Cover cover;
  attachDirectory(env, backdoor, monitor, 99);

  const std::vector<unsigned> delays = {0, 1, 2, 3, 5, 8, 13, 21, 800};
  std::vector<fa::Rule> rules;
  for (unsigned run = 0; run <= delays.size(); ++run) {
    fa::Rule rule = place::ipv4Rule(200 + run, 21, kSweepDst | (4 * run), 30);
    rule.frame_len_low = 64;
    rules.push_back(rule);
    runDone(env, fa::cmd_raw_cnt_write(rule.number, 5, 500, false, false));
  }
  installCover(env, keys, cover);

  const char* names[4] = {"at the first check", "at the walk to valid", "after the last read", "none"};
  const char* what = targetWalk == 0 ? "insert, first check" : "insert, walk to valid";
  unsigned counts[3] = {0, 0, 0};
  for (unsigned run = 0; run <= delays.size(); ++run) {
    const fa::Rule& rule = rules[run];
    fa::InsertTrace plan = trial(env.reference.current(), rule);
    if (plan.status != fa::kDone || plan.copy_addresses.size() != 4 || plan.total_moves ||
        plan.checkers.size() != 1) {
      env.abort("scenario: rule %u should take four bank copies and a checker without moves (%s)", rule.number,
                traceText(plan).c_str());
    }
    std::vector<Location> targets = locateEntryUpset(env, backdoor, rule.number, kEntryBit);
    const Location& target = targets[0];
    Location fourth = locateEntryBit(env, backdoor, rule.number, fa::kDirCopiesLsb + 2);
    keys.add(place::hitsOf(env, rule, 8));

    // Outcomes of the model
    fa::Command command = fa::cmd_insert(rule);
    const fa::Model& before = env.reference.current();
    std::vector<Outcome> outcomes;
    outcomes.push_back(walkUpset(names[0], before, command, 0));
    outcomes.push_back(walkUpset(names[1], before, command, 1));
    Outcome plain = outcome(names[2], before, command);
    outcomes.push_back(upsetAfter(names[2], plain, rule.number));
    outcomes.push_back(plain);
    outcomes.back().name = names[3];
    bool stopped = bits == 1 ? outcomes[0].completion.status == fa::kDone && outcomes[1].completion.status == fa::kDone
                             : directoryError(outcomes[0].completion, rule.number) &&
                                   directoryError(outcomes[1].completion, rule.number);
    if (!stopped || plain.completion.status != fa::kDone || plain.after.last_walks() != 2) {
      env.abort("scenario: rule %u: model gives %s, %s and %s in %u walks", rule.number,
                fa::to_string(outcomes[0].completion).c_str(), fa::to_string(outcomes[1].completion).c_str(),
                fa::to_string(plain.completion).c_str(), plain.after.last_walks());
    }

    // Push, wait until the entry counts four copies, and upset it at the run's delay after the
    // read that the run targets
    monitor.watch(target);
    env.host.push(command);
    env.reference.deferLast();
    uint64_t start = env.cycle();
    waitSet(env, backdoor, {fourth}, "an entry that counts four copies");
    unsigned placed = monitor.reads();
    unsigned chosen = 3;
    if (run == 0) {
      std::vector<uint64_t> cycles = completeWatching(env, monitor, start, placed);
      env.progress("insert of rule %u without an upset: %u reads until the entry counts four copies, then %zu more "
                   "at cycles %s after the push",
                   rule.number, placed, cycles.size(), cycleList(cycles).c_str());
      env.check(cycles.size() == 2, "insert read the entry %zu times after it counted four copies, expected 2 (the "
                "first check and the walk to valid)", cycles.size());
    } else {
      waitReads(env, monitor, placed + targetWalk);
      env.tick(delays[run - 1]);
      unsigned seen = monitor.reads() - placed;
      uint64_t flipped = env.cycle() - start;
      flipAll(backdoor, targets);
      chosen = seen < 2 ? seen : 2;
      env.host.drain();
      env.progress("run %u: upset %llu cycles after the push, %u reads of the entry after it counted four copies, "
                   "%u in all",
                   run, (unsigned long long)flipped, seen, monitor.reads());
    }
    if (run > 0) ++counts[chosen];
    settle(env, outcomes[chosen], what);
    env.progress("run %u: %s, outcome %s", run, fa::to_string(outcomes[chosen].completion).c_str(),
                 outcomes[chosen].name.c_str());
    place::checkTables(env, what, {rule.number});
  }

  refuseFailing(env, rules);
  env.tick(200);
  keys.stop();
  std::vector<unsigned> numbers = numbersOf(rules);
  numbers.push_back(cover.rule.number);
  place::checkTables(env, "after the sweep", numbers);
  place::readRanges(env);
  for (const fa::Rule& rule : rules) env.host.run(fa::cmd_read_counter(rule.number, false));
  env.progress("%s: upsets landed %u %s, %u %s, %u %s", what, counts[0], names[0], counts[1], names[1], counts[2],
               names[2]);
  env.check(counts[targetWalk] > 0, "%s: no upset landed %s", what, names[targetWalk]);
}

TB_TEST(t_dir_upset_first_check, 713) { sweepInsertEnd(env, 0, 2); }

TB_TEST(t_dir_upset_valid_walk, 714) { sweepInsertEnd(env, 1, 2); }

TB_TEST(t_dir_upset_first_check_corrected, 943) { sweepInsertEnd(env, 0, 1); }

TB_TEST(t_dir_upset_valid_walk_corrected, 944) { sweepInsertEnd(env, 1, 1); }

// Four copies at gathered values 0x1230 to 0x1233, a checker for the frame length, and a neighbour
struct Four {
  fa::Rule rule = place::ipv4Rule(20, 21, kFourDst, 30);
  fa::Rule neighbour = place::ipv4Rule(21, 22, 0xc0a81240, 32);

  Four() { rule.frame_len_low = 64; }
};

// Block both buckets of the fourth copy with slots that are neither free nor movable
void blockLastCopy(Env& env) {
  unsigned lastGathered = (kFourDst & 0xffff) | 3;
  fa::Slot blocker;
  blocker.state = fa::kBadState;
  for (unsigned slot = 0; slot < fa::kSlotsPerBucket; ++slot) {
    pushSlot(env, fa::slot_address(0, fa::hash_h0(lastGathered), slot), blocker);
    pushSlot(env, fa::slot_address(1, fa::hash_h1(lastGathered), slot), blocker);
    env.host.drain();
  }
}

// Read back what a stopped insert left: its entry and copies, their buckets and link words, the
// checkers and the counter pair. Keys must be stopped.
void readStopped(Env& env, const Four& four, const fa::InsertTrace& plan, const char* what) {
  place::checkTables(env, what, {four.rule.number, four.neighbour.number});
  for (const fa::CopyAddr& copy : plan.copy_addresses) {
    if (!copy.tcam) place::readBucket(env, copy.addr >> 10, (copy.addr >> 2) & 0xff);
  }
  for (const fa::CopyAddr& copy : env.reference.current().copies_of(four.rule.number)) {
    env.host.run(fa::cmd_raw_link_read(copy.addr, copy.tcam));
  }
  place::readRanges(env);
  env.host.run(fa::cmd_read_counter(four.rule.number, false));
  fa::Completion entry = env.host.run(fa::cmd_raw_dir_read(four.rule.number));
  env.check(entry.uncorrectable, "%s: RAW_DIR_READ of rule %u does not flag the upset entry", what, four.rule.number);
}

// The follow-up commands are refused and change nothing, with keys at full rate
void refuseAfter(Env& env, place::KeyPool& keys, const Four& four) {
  keys.start(KeyMode::kFull);
  refuseFailing(env, {four.rule});
  env.tick(300);
  keys.stop();
  place::checkTables(env, "after the refused commands", {four.rule.number, four.neighbour.number});
}

// After corrected upsets the insert completes as without them, and the tables follow the model
void finishCorrected(Env& env, place::KeyPool& keys, const Four& four, const fa::Completion& completion,
                     const fa::InsertTrace& plain) {
  env.check(completion.status == plain.status, "insert over corrected words: %s, expected %s",
            fa::to_string(completion).c_str(), fa::status_name(plain.status));
  env.tick(300);
  keys.stop();
  place::checkTables(env, "after the insert", {four.rule.number, four.neighbour.number});
  for (const fa::CopyAddr& copy : plain.copy_addresses) {
    if (!copy.tcam) place::readBucket(env, copy.addr >> 10, (copy.addr >> 2) & 0xff);
  }
  place::readRanges(env);
  upset::readLinks(env, four.rule.number);
}

// Upset the entry as soon as it shows the given copy count bits, and report the reads of the entry
// before and after the upset
void upsetAtCount(Env& env, place::DirBackdoor& backdoor, const DirMonitor& monitor,
                  const std::vector<Location>& targets, const std::vector<Location>& count, const char* what) {
  waitSet(env, backdoor, count, what);
  unsigned before = monitor.reads();
  flipAll(backdoor, targets);
  env.host.drain();
  unsigned after = monitor.reads() - before;
  env.progress("entry upset once it showed %s, after %u reads, followed by %u reads", what, before, after);
  env.check(after > 0, "the entry was not read again after the upset");
}

void partitionCleanup(Env& env, unsigned bits) {
  startBanks(env, bits);
  place::KeyPool keys(env);
  place::DirBackdoor backdoor;
  DirMonitor monitor;
  Four four;
  attachDirectory(env, backdoor, monitor, 99);
  blockLastCopy(env);
  keys.set(keysOf(env, {four.rule, four.neighbour}, 12));
  keys.start(KeyMode::kFull);
  place::insert(env, four.neighbour);

  // Without an upset the partition fails at the fourth copy and the TCAM takes the rule. With the
  // upset the clean-up walk of the partition does not start.
  fa::InsertTrace plain = trial(env.reference.current(), four.rule);
  env.progress("without an upset: %s", traceText(plain).c_str());
  if (plain.status != fa::kDone || plain.where != fa::InsertWhere::kTcam || plain.partitions_failed.size() != 1) {
    env.abort("scenario: rule %u should fail its partition and go to the TCAM", four.rule.number);
  }
  fa::Model upset = env.reference.current();
  upset.arm_walk_upset(0, kEntryBit);
  fa::Completion planned = upset.execute(fa::cmd_insert(four.rule));
  fa::InsertTrace stopped = upset.last_insert();
  bool stops = directoryError(planned, four.rule.number) && upset.copies_of(four.rule.number).size() == 3 &&
               upset.tcam_occupancy() == 0;
  if (bits == 1 ? planned.status != plain.status : !stops) {
    env.abort("scenario: the insert should stop with three pending copies, model gives %s", fa::to_string(planned).c_str());
  }

  // Locate the entry bit and the copy count bits
  std::vector<Location> targets = locateEntryUpset(env, backdoor, four.rule.number, kEntryBit);
  const Location& target = targets[0];
  std::vector<Location> three = {locateEntryBit(env, backdoor, four.rule.number, fa::kDirCopiesLsb),
                                 locateEntryBit(env, backdoor, four.rule.number, fa::kDirCopiesLsb + 1)};

  // Insert, and upset the entry once it counts the third copy, which is the last written before
  // the clean-up walk
  monitor.watch(target);
  env.reference.current().arm_walk_upset(0, kEntryBit);
  env.host.push(fa::cmd_insert(four.rule));
  upsetAtCount(env, backdoor, monitor, targets, three, "three copies");
  const fa::Completion& completion = env.host.history().back();
  env.progress("insert: %s (model: %s)", fa::to_string(completion).c_str(), traceText(stopped).c_str());
  if (bits == 1) {
    finishCorrected(env, keys, four, completion, plain);
    return;
  }
  env.check(directoryError(completion, four.rule.number), "insert: expected ECC kind DIRECTORY for rule %u",
            four.rule.number);
  env.tick(300);
  keys.stop();

  // The entry, three pending copies and the checker stay, and the TCAM is not used
  readStopped(env, four, plain, "after the stopped clean-up");
  refuseAfter(env, keys, four);
}

TB_TEST(t_dir_upset_partition_cleanup, 715) { partitionCleanup(env, 2); }

TB_TEST(t_dir_upset_partition_cleanup_corrected, 945) { partitionCleanup(env, 1); }

void checkCleanup(Env& env, unsigned bits) {
  startBanks(env, bits);
  place::KeyPool keys(env);
  place::BankBackdoor banks;
  place::DirBackdoor backdoor;
  DirMonitor monitor;
  Four four;
  if (!banks.attach(env)) env.abort("no bank macro memory is visible to the testbench");
  attachDirectory(env, backdoor, monitor, 99);
  keys.set(keysOf(env, {four.rule, four.neighbour}, 12));
  keys.start(KeyMode::kFull);
  place::insert(env, four.neighbour);

  // The second copy placed takes a parity upset as it lands, so the first check fails and the
  // clean-up walk follows. The entry upset lands between the two.
  fa::InsertTrace plain = trial(env.reference.current(), four.rule);
  if (plain.status != fa::kDone || plain.copy_addresses.size() != 4 || plain.total_moves ||
      plain.where != fa::InsertWhere::kPartition) {
    env.abort("scenario: rule %u should take four bank copies without moves (%s)", four.rule.number,
              traceText(plain).c_str());
  }
  unsigned second = plain.copy_addresses[1].addr;
  fa::Model checkOnly = env.reference.current();
  checkOnly.arm_insert_upset(1, kSlotUpsetBit);
  fa::Completion failedCheck = checkOnly.execute(fa::cmd_insert(four.rule));
  fa::Model upset = env.reference.current();
  upset.arm_insert_upset(1, kSlotUpsetBit);
  upset.arm_walk_upset(1, kEntryBit);
  fa::Completion planned = upset.execute(fa::cmd_insert(four.rule));
  env.progress("first check alone: %s, with the entry upset: %s", fa::to_string(failedCheck).c_str(),
               fa::to_string(planned).c_str());
  bool stops = failedCheck.data[0] == (fa::kErrSlot << 16 | second) && directoryError(planned, four.rule.number) &&
               upset.copies_of(four.rule.number).size() == 4;
  if (bits == 1 ? planned.status != fa::kDone || failedCheck.status != fa::kDone : !stops) {
    env.abort("scenario: the clean-up after the check at slot 0x%04x should not start", second);
  }

  // Locate the slot bit, the entry bit and the fourth copy count bit
  std::vector<place::BankBackdoor::Location> slotBits =
      place::locateSlotUpset(env, banks, second, kSlotUpsetBit, upsetBits);
  std::vector<Location> targets = locateEntryUpset(env, backdoor, four.rule.number, kEntryBit);
  const Location& target = targets[0];
  Location fourth = locateEntryBit(env, backdoor, four.rule.number, fa::kDirCopiesLsb + 2);

  // Insert, upset the second copy when it is written, then the entry as soon as the first check
  // has read it
  monitor.watch(target);
  env.reference.current().arm_insert_upset(1, kSlotUpsetBit);
  env.reference.current().arm_walk_upset(1, kEntryBit);
  env.host.push(fa::cmd_insert(four.rule));
  for (uint64_t waited = 0; !banks.read(slotBits[0]); ++waited) {
    if (waited >= kWaitLimit) env.abort("the pending write of slot 0x%04x was never seen", second);
    env.tick();
  }
  flipAll(banks, slotBits);
  waitSet(env, backdoor, {fourth}, "an entry that counts four copies");
  unsigned placed = monitor.reads();
  waitReads(env, monitor, placed + 1);
  flipAll(backdoor, targets);
  env.host.drain();
  unsigned after = monitor.reads() - placed - 1;
  env.progress("entry upset after the first check read it, %u reads while placing, %u reads after the upset", placed,
               after);
  env.check(after > 0, "the entry was not read again after the upset");
  const fa::Completion& completion = env.host.history().back();
  env.progress("insert: %s", fa::to_string(completion).c_str());
  if (bits == 1) {
    finishCorrected(env, keys, four, completion, plain);
    return;
  }
  env.check(directoryError(completion, four.rule.number), "insert: expected ECC kind DIRECTORY for rule %u",
            four.rule.number);
  env.tick(300);
  keys.stop();

  // The entry, four pending copies (one failing) and the checker stay
  readStopped(env, four, plain, "after the stopped clean-up");
  refuseAfter(env, keys, four);
}

TB_TEST(t_dir_upset_check_cleanup, 716) { checkCleanup(env, 2); }

TB_TEST(t_dir_upset_check_cleanup_corrected, 946) { checkCleanup(env, 1); }

// A second check that fails at the oldest copy, the last in list order, and a roll-back that does
// not start. The three copies ahead stay valid and the rule stays installed, so its keys hit them.
void rollbackCleanup(Env& env, unsigned bits) {
  startBanks(env, bits);
  place::KeyPool keys(env);
  place::BankBackdoor banks;
  place::DirBackdoor backdoor;
  DirMonitor monitor;
  Four four;
  if (!banks.attach(env)) env.abort("no bank macro memory is visible to the testbench");
  attachDirectory(env, backdoor, monitor, 99);
  runDone(env, fa::cmd_raw_cnt_write(four.rule.number, 5, 500, false, false));
  keys.set(keysOf(env, {four.rule, four.neighbour}, 16));
  keys.start(KeyMode::kFull);
  place::insert(env, four.neighbour);

  fa::InsertTrace plain = trial(env.reference.current(), four.rule);
  if (plain.status != fa::kDone || plain.copy_addresses.size() != 4 || plain.total_moves ||
      plain.where != fa::InsertWhere::kPartition) {
    env.abort("scenario: rule %u should take four bank copies without moves (%s)", four.rule.number,
              traceText(plain).c_str());
  }
  unsigned head = plain.copy_addresses.back().addr;
  unsigned oldest = plain.copy_addresses.front().addr;
  fa::Model rolled = env.reference.current();
  rolled.arm_insert_upset(0, kSlotUpsetBit, true);
  fa::Completion rollBack = rolled.execute(fa::cmd_insert(four.rule));
  fa::Model upset = env.reference.current();
  upset.arm_insert_upset(0, kSlotUpsetBit, true);
  upset.arm_walk_upset(2, kEntryBit);
  fa::Completion planned = upset.execute(fa::cmd_insert(four.rule));
  env.progress("second check alone: %s, with the entry upset: %s", fa::to_string(rollBack).c_str(),
               fa::to_string(planned).c_str());
  bool stops = rollBack.data[0] == (fa::kErrSlot << 16 | oldest) && directoryError(planned, four.rule.number) &&
               upset.installed_rules().count(four.rule.number) == 1 && slotsOfRule(upset, four.rule.number).size() == 3;
  if (bits == 1 ? planned.status != fa::kDone || rollBack.status != fa::kDone : !stops) {
    env.abort("scenario: the roll-back after the check at slot 0x%04x should not start", oldest);
  }

  // Locate the head's high state bit, the oldest copy's parity bit and the entry bit
  place::BankBackdoor::Location headValid = place::locateSlotBit(env, banks, head, kStateHigh);
  std::vector<place::BankBackdoor::Location> slotBits =
      place::locateSlotUpset(env, banks, oldest, kSlotUpsetBit, upsetBits);
  std::vector<Location> targets = locateEntryUpset(env, backdoor, four.rule.number, kEntryBit);
  const Location& target = targets[0];

  // Insert, and upset the oldest copy and the entry as soon as the head turns valid, which the
  // walk to valid does after it has read the entry
  monitor.watch(target);
  env.reference.current().arm_insert_upset(0, kSlotUpsetBit, true);
  // Corrected copies make no roll-back, so the walk that the upset is armed for never comes. The
  // model then takes the entry upset once the insert is done.
  if (bits == 2) env.reference.current().arm_walk_upset(2, kEntryBit);
  env.host.push(fa::cmd_insert(four.rule));
  for (uint64_t waited = 0; !banks.read(headValid); ++waited) {
    if (waited >= kWaitLimit) env.abort("the head copy at 0x%04x never turned valid", head);
    env.tick();
  }
  env.check(banks.read(slotBits[0]), "slot 0x%04x bit %u is not set in its pending copy", oldest, kSlotUpsetBit);
  flipAll(banks, slotBits);
  unsigned before = monitor.reads();
  flipAll(backdoor, targets);
  env.host.drain();
  unsigned after = monitor.reads() - before;
  env.progress("head valid, slot 0x%04x and the entry upset after %u reads of it, followed by %u reads", oldest,
               before, after);
  if (bits == 2) {
    env.check(after > 0, "the entry was not read again after the upset");
  } else {
    env.check(after == 0, "the entry was read %u times after the upset, with no roll-back to read it", after);
    env.reference.current().upset_directory(four.rule.number, kEntryBit);
  }
  const fa::Completion& completion = env.host.history().back();
  env.progress("insert: %s", fa::to_string(completion).c_str());
  if (bits == 1) {
    finishCorrected(env, keys, four, completion, plain);
    return;
  }
  env.check(directoryError(completion, four.rule.number), "insert: expected ECC kind DIRECTORY for rule %u",
            four.rule.number);
  env.tick(300);
  keys.stop();

  // Three valid copies, the oldest pending with its upset, the entry, the checker and the cleared
  // counter pair. Keys then hit the valid copies while the commands of the rule are refused.
  readStopped(env, four, plain, "after the roll-back that did not start");
  refuseAfter(env, keys, four);
}

TB_TEST(t_dir_upset_rollback, 717) { rollbackCleanup(env, 2); }

TB_TEST(t_dir_upset_rollback_corrected, 947) { rollbackCleanup(env, 1); }

// Rules of the retry sweep: a source range of four prefixes gives four combinations of one copy
// each, and the retry puts the range on a checker, which leaves one combination
constexpr uint16_t kRetryPortLow = 0x0200;
constexpr uint16_t kRetryPortHigh = 0x13ff;
constexpr unsigned kSportValidBit = fa::kDirSportRangeLsb + 4;
constexpr unsigned kCopiesLowBit = fa::kDirCopiesLsb;

// Cycles after the push at which the entry was read and the retry's write was seen
struct RetryTimes {
  std::vector<uint64_t> reads;
  uint64_t written = 0;
};

// Follows one insert a cycle at a time. irq_o shows the completion, because polling the host would
// take cycles in which no upset is made.
class RetryWatch {
 public:
  RetryWatch(Env& env, const DirMonitor& monitor, const place::DirBackdoor& backdoor, const Location& sportValid)
      : env_(env), monitor_(monitor), backdoor_(backdoor), sportValid_(sportValid), start_(env.cycle()) {}

  void step() {
    env_.tick();
    uint64_t now = env_.cycle() - start_;
    while (times_.reads.size() < monitor_.reads()) times_.reads.push_back(now);
    if (!times_.written && backdoor_.read(sportValid_)) times_.written = now;
  }

  bool completed() const { return env_.dut().irq_o; }

  // Tick until the condition holds, or return false once the insert has completed
  bool until(const std::function<bool()>& condition, const char* what) {
    for (uint64_t waited = 0; !condition(); ++waited) {
      if (completed()) return false;
      if (waited >= kWaitLimit) env_.abort("%s was not seen within %llu cycles", what, (unsigned long long)kWaitLimit);
      step();
    }
    return true;
  }

  void delay(uint64_t cycles) {
    for (uint64_t t = 0; t < cycles && !completed(); ++t) step();
  }

  void finish() { until([] { return false; }, "the completion"); }

  uint64_t now() const { return env_.cycle() - start_; }
  const RetryTimes& times() const { return times_; }

 private:
  Env& env_;
  const DirMonitor& monitor_;
  const place::DirBackdoor& backdoor_;
  Location sportValid_;
  uint64_t start_;
  RetryTimes times_;
};

// Drain the completion queue and let irq_o follow it down
void quietCompletions(Env& env) {
  env.host.drain();
  for (unsigned waited = 0; env.dut().irq_o && waited < 4; ++waited) env.tick();
  env.check(!env.dut().irq_o, "irq_o still high with the completion queue empty");
}

// Destination of the next sweep rule whose bucket pair is untouched, and its two buckets
uint32_t freshPair(const fa::Model& model, unsigned& next, unsigned* bucket0, unsigned* bucket1) {
  const fa::SlotBits empty{};
  for (; next < 256; ++next) {
    unsigned gathered = (kSweepDst | next) & 0xffff;
    *bucket0 = fa::hash_h0(gathered);
    *bucket1 = fa::hash_h1(gathered);
    bool untouched = true;
    for (unsigned slot = 0; slot < fa::kSlotsPerBucket; ++slot) {
      untouched = untouched && model.slot(0, *bucket0, slot) == empty && model.slot(1, *bucket1, slot) == empty;
    }
    if (untouched) return kSweepDst | next++;
  }
  return 0;
}

// Block slot 3 of the even bank's bucket and the whole odd bank's bucket with slots that are
// neither free nor movable, which leaves three free slots for four copies
void blockPair(Env& env, unsigned bucket0, unsigned bucket1) {
  fa::Slot blocker;
  blocker.state = fa::kBadState;
  pushSlot(env, fa::slot_address(0, bucket0, 3), blocker);
  env.host.drain();
  for (unsigned slot = 0; slot < fa::kSlotsPerBucket; ++slot) {
    pushSlot(env, fa::slot_address(1, bucket1, slot), blocker);
    env.host.drain();
  }
}

// Where an upset of the retry sweep is made: once the entry counts three copies, once the
// clean-up walk has read it, or once the retry's write shows, and a delay after that
enum class RetryAnchor { kThreeCopies, kCleanUpRead, kRetryWrite };

struct RetryFlip {
  RetryAnchor anchor;
  uint64_t delay;
  // Count back from the retry's write as timed in the run before, so the upset comes delay + 1
  // cycles ahead of it
  bool fromWrite = false;
};

// Sweep an upset of the entry over the retry of an insert. The partition fails at the fourth
// copy, the clean-up walk reads the entry and clears the three copies, and the retry moves the
// source range to checker 0, writes the entry anew and places one copy. The retry's write shows
// in the macro as the source range's valid bit. The reads seen before the upset, and whether
// that bit and the copy count's low bit were set, name where the upset landed.
void retrySweep(Env& env, unsigned bits) {
  startBanks(env, bits);
  env.apb.write(reg::kIrqEnable, reg::kIrqCpl);
  place::KeyPool keys(env);
  place::DirBackdoor backdoor;
  DirMonitor monitor;
  Cover cover;
  attachDirectory(env, backdoor, monitor, 99);
  installCover(env, keys, cover);
  if (fa::expand_range(kRetryPortLow, kRetryPortHigh).size() != 4) {
    env.abort("scenario: the source range should have 4 prefixes");
  }

  const std::vector<RetryFlip> flips = {
      {RetryAnchor::kThreeCopies, 0},  {RetryAnchor::kThreeCopies, 1},  {RetryAnchor::kThreeCopies, 2},
      {RetryAnchor::kThreeCopies, 5},  {RetryAnchor::kCleanUpRead, 0},  {RetryAnchor::kCleanUpRead, 1},
      {RetryAnchor::kCleanUpRead, 2},  {RetryAnchor::kCleanUpRead, 3},  {RetryAnchor::kCleanUpRead, 5, true},
      {RetryAnchor::kCleanUpRead, 4, true}, {RetryAnchor::kCleanUpRead, 3, true}, {RetryAnchor::kCleanUpRead, 2, true},
      {RetryAnchor::kCleanUpRead, 1, true}, {RetryAnchor::kCleanUpRead, 0, true}, {RetryAnchor::kRetryWrite, 0},
      {RetryAnchor::kRetryWrite, 1},   {RetryAnchor::kRetryWrite, 2},   {RetryAnchor::kRetryWrite, 3},
      {RetryAnchor::kRetryWrite, 8},   {RetryAnchor::kRetryWrite, 3000}};
  const char* names[8] = {"before the clean-up walk's read",
                          "between the last read and the retry's write",
                          "after the retry's write",
                          "between the retry's link read and its write",
                          "before the first check",
                          "before the walk to valid",
                          "after the last read",
                          "none"};
  unsigned counts[7] = {0, 0, 0, 0, 0, 0, 0};
  unsigned readsBefore = 0;
  uint64_t window = 0;
  unsigned next = 1;
  std::vector<fa::Rule> rules;

  for (unsigned run = 0; run <= flips.size(); ++run) {
    // Pick an untouched bucket pair and block it
    unsigned bucket0 = 0;
    unsigned bucket1 = 0;
    uint32_t dst = freshPair(env.reference.current(), next, &bucket0, &bucket1);
    if (dst == 0) env.abort("scenario: no untouched bucket pair left for run %u", run);
    blockPair(env, bucket0, bucket1);
    fa::Rule rule = place::ipv4Rule(300 + run, 21, dst, 32);
    rule.sport_low = kRetryPortLow;
    rule.sport_high = kRetryPortHigh;
    fa::InsertTrace plan = trial(env.reference.current(), rule);
    if (plan.status != fa::kDone || !plan.retried || plan.where != fa::InsertWhere::kPartition || plan.copies != 1 ||
        plan.partitions_failed != std::vector<unsigned>{0} || plan.checkers != std::vector<unsigned>{0} ||
        plan.total_moves) {
      env.abort("scenario: rule %u should fail partition 0, retry with checker 0 and take one copy (%s)", rule.number,
                traceText(plan).c_str());
    }
    rules.push_back(rule);
    keys.add(place::hitsOf(env, rule, 8));
    keys.add(place::missesOf(env, rule, 2));

    // Locate the upset bit, the source range's valid bit and the copy count's low bit
    std::vector<Location> targets = locateEntryUpset(env, backdoor, rule.number, kEntryBit);
    const Location& target = targets[0];
    Location sportValid = locateEntryBit(env, backdoor, rule.number, kSportValidBit);
    Location copiesLow = locateEntryBit(env, backdoor, rule.number, kCopiesLowBit);
    Location copiesNext = locateEntryBit(env, backdoor, rule.number, kCopiesLowBit + 1);

    // Outcomes of the model
    fa::Command command = fa::cmd_insert(rule);
    const fa::Model& before = env.reference.current();
    Outcome plain = outcome(names[6], before, command);
    fa::Model beforeWrite = before;
    beforeWrite.arm_retry_upset(false, kEntryBit);
    fa::Model afterWrite = before;
    afterWrite.arm_retry_upset(true, kEntryBit);
    std::vector<Outcome> outcomes;
    outcomes.push_back(walkUpset(names[0], before, command, 0));
    outcomes.push_back(outcome(names[1], beforeWrite, command));
    outcomes.push_back(outcome(names[2], afterWrite, command));
    // The link writes the entry whole from the engine's registers, so an upset between its read
    // and its write is written over as at the retry
    outcomes.push_back(plain);
    outcomes.back().name = names[3];
    outcomes.push_back(walkUpset(names[4], before, command, 1));
    outcomes.push_back(walkUpset(names[5], before, command, 2));
    outcomes.push_back(upsetAfter(names[6], plain, rule.number));
    outcomes.push_back(plain);
    outcomes.back().name = names[7];
    bool stops = true;
    for (unsigned i : {0u, 2u, 4u, 5u}) {
      stops = stops && (bits == 1 ? outcomes[i].completion.status == fa::kDone
                                  : directoryError(outcomes[i].completion, rule.number));
    }
    if (!stops || plain.completion.status != fa::kDone || plain.after.last_walks() != 3 ||
        outcomes[1].completion.status != fa::kDone ||
        outcomes[1].after.directory(rule.number) != plain.after.directory(rule.number)) {
      env.abort("scenario: rule %u: model gives %s before the clean-up, %s and %s around the retry's write, %s "
                "without an upset in %u walks",
                rule.number, fa::to_string(outcomes[0].completion).c_str(),
                fa::to_string(outcomes[1].completion).c_str(), fa::to_string(outcomes[2].completion).c_str(),
                fa::to_string(plain.completion).c_str(), plain.after.last_walks());
    }

    // Push, and upset the entry at the run's flip time
    monitor.watch(target);
    quietCompletions(env);
    env.host.push(command);
    env.reference.deferLast();
    RetryWatch watch(env, monitor, backdoor, sportValid);
    unsigned chosen = 7;
    if (run == 0) {
      watch.finish();
      const RetryTimes& times = watch.times();
      readsBefore = 0;
      while (readsBefore < times.reads.size() && times.reads[readsBefore] < times.written) ++readsBefore;
      env.progress("insert of rule %u without an upset reads its entry at cycles %s after the push, and the retry "
                   "writes it at cycle %llu",
                   rule.number, cycleList(times.reads).c_str(), (unsigned long long)times.written);
      env.check(times.written > 0, "the retry's write of the entry was not seen");
      env.check(readsBefore == 5 && times.reads.size() == 8,
                "insert read the entry %u times before the retry's write and %zu in all, expected 5 (the command, "
                "three links and the clean-up walk) and 8 (the retry's link, the first check and the walk to valid)",
                readsBefore, times.reads.size());
      if (readsBefore == 0 || times.written == 0) env.abort("the sweep cannot be placed without the reads");
      window = times.written - times.reads[readsBefore - 1];
    } else {
      const RetryFlip& flip = flips[run - 1];
      bool reached = true;
      if (flip.anchor == RetryAnchor::kThreeCopies) {
        reached = watch.until([&] { return backdoor.read(copiesLow) && backdoor.read(copiesNext); },
                              "an entry that counts three copies");
      } else if (flip.anchor == RetryAnchor::kCleanUpRead) {
        reached = watch.until([&] { return monitor.reads() >= readsBefore; }, "the clean-up walk's read");
      } else {
        reached = watch.until([&] { return backdoor.read(sportValid); }, "the retry's write");
      }
      env.check(reached, "run %u: the insert completed before the anchor of its upset", run);
      uint64_t delay = flip.delay;
      if (flip.fromWrite) delay = window > flip.delay + 1 ? window - flip.delay - 1 : 0;
      watch.delay(delay);

      // Name the landing from what the entry shows, then invert bit 38
      unsigned seen = monitor.reads();
      bool written = backdoor.read(sportValid);
      bool linked = backdoor.read(copiesLow);
      uint64_t flipped = watch.now();
      if (!written) {
        env.check(seen + 1 >= readsBefore && seen <= readsBefore,
                  "run %u: upset after %u reads, before the retry's write", run, seen);
        chosen = seen < readsBefore ? 0 : 1;
      } else {
        unsigned later = seen - readsBefore;
        chosen = later == 0 ? 2 : later == 1 ? (linked ? 4 : 3) : later == 2 ? 5 : 6;
      }
      flipAll(backdoor, targets);
      watch.finish();

      // Time the window from the clean-up read to the retry's write for the next run
      const RetryTimes& times = watch.times();
      if (times.written && times.reads.size() >= readsBefore && times.reads[readsBefore - 1] < times.written) {
        window = times.written - times.reads[readsBefore - 1];
      }
      env.progress("run %u: upset %llu cycles after the push, after %u reads of the entry, %zu reads in all, retry's "
                   "write %s, window %llu cycles",
                   run, (unsigned long long)flipped, seen, times.reads.size(),
                   times.written ? std::to_string(times.written).c_str() : "not seen", (unsigned long long)window);
      ++counts[chosen];
    }
    env.host.drain();
    settle(env, outcomes[chosen], "insert");
    env.progress("run %u: %s, outcome %s", run, fa::to_string(outcomes[chosen].completion).c_str(),
                 outcomes[chosen].name.c_str());

    // Read back the entry, both buckets and the checkers
    place::checkTables(env, "insert", {rule.number});
    place::readBucket(env, 0, bucket0);
    place::readBucket(env, 1, bucket1);
    place::readRanges(env);
  }

  // Failing entries refuse the rule's commands
  refuseFailing(env, rules);

  // Delete the TCAM rule, so keys reach the sweep rules, then delete every installed one and
  // release the checker
  env.check(place::remove(env, cover.rule.number) == fa::kDone, "delete of rule %u", cover.rule.number);
  env.tick(300);
  for (const fa::Rule& rule : rules) {
    if (!(fa::dir_status(env.reference.current().directory(rule.number)) != fa::kEccUncorrectable)) continue;
    env.check(place::remove(env, rule.number) == fa::kDone, "delete of rule %u did not complete with DONE",
              rule.number);
  }
  place::readRanges(env);
  env.tick(300);
  keys.stop();
  std::vector<unsigned> numbers = numbersOf(rules);
  numbers.push_back(cover.rule.number);
  numbers.push_back(cover.outside.number);
  place::checkTables(env, "after the sweep", numbers);
  for (const fa::Rule& rule : rules) env.host.run(fa::cmd_read_counter(rule.number, false));
  std::string landed;
  for (unsigned i = 0; i < 7; ++i) landed += (i ? ", " : "") + std::to_string(counts[i]) + " " + names[i];
  env.progress("insert with a retry: upsets landed %s", landed.c_str());
  env.check(counts[1] > 0, "insert with a retry: no upset landed %s", names[1]);
}

TB_TEST(t_dir_upset_retry, 718) { retrySweep(env, 2); }

TB_TEST(t_dir_upset_retry_corrected, 948) { retrySweep(env, 1); }

}  // namespace
}  // namespace tb
