// Relocations through failing link words and directory entries

#include <algorithm>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "place.h"
#include "upset.h"

namespace tb {
namespace {

using place::traceText;

// Buckets 32 to 39 of bank 0 and 40 to 47 of bank 1. Gathered bits 0 and 1 change bucket bits 0
// and 1 in bank 0 and bits 1 and 2 in bank 1, so every copy of a /30, /31 or /32 rule on a
// gathered value of the region stays in its 64 slots.
constexpr unsigned kBucket0 = 32;
constexpr unsigned kBucket1 = 40;
constexpr unsigned kRegionBuckets = 8;

constexpr unsigned kRuleBase = 100;
constexpr unsigned kProbeBase = 300;
constexpr unsigned kProbeLimit = 120;
constexpr unsigned kPoolSize = 64;
constexpr unsigned kEpisodes = 54;
constexpr unsigned kModifyEvery = 18;
constexpr unsigned kMaxUpsetRules = 12;
constexpr unsigned kTrials = 40;
constexpr uint64_t kEntryMask = (uint64_t{1} << fa::kDirEntryW) - 1;
constexpr uint64_t kLinkMask = (uint64_t{1} << fa::kLinkW) - 1;

struct Figures {
  unsigned inserts = 0;
  unsigned moves = 0;
  unsigned unclassified = 0;
  unsigned upsetRuleMoves = 0;
  unsigned ownLinkFailing = 0;
  unsigned staleNeighbour = 0;
  unsigned staleOther = 0;
  unsigned staleFailing = 0;
  unsigned notBack = 0;
  unsigned failingNeighbour = 0;
  unsigned throughFailingEntry = 0;
  unsigned entryReadsFree = 0;
  unsigned entryUpsets = 0;
  unsigned entryUpsetsBit0 = 0;
  unsigned entryUpsetsBit16 = 0;
  unsigned linkUpsets = 0;
  unsigned targeted = 0;
  unsigned cleanModifies = 0;
  unsigned cleanDeletes = 0;
  unsigned victims = 0;
  unsigned repaired = 0;
  unsigned partialDone = 0;
  unsigned partialEcc = 0;
  unsigned upsetModifyDone = 0;
  unsigned upsetModifyEcc = 0;
};

// What a move meets in the list of the copy it moves
struct MoveView {
  bool known = false;
  bool ownFailing = false;
  bool stale = false;
  bool staleOther = false;
  bool staleFailing = false;
  bool notBack = false;
  bool failingNeighbour = false;
  bool throughEntry = false;
  bool entryReadsFree = false;
  std::vector<unsigned> neighbours;
};

// Words of a rule that were upset, and its entry as it was before
struct UpsetRecord {
  unsigned order = 0;
  uint64_t savedEntry = 0;
};

bool failing(unsigned status) { return status == fa::kEccUncorrectable; }

// Rule of the valid copy in a slot, or none
int ruleAt(const fa::Model& model, unsigned address) {
  fa::Slot fields = fa::Slot::unpack(model.slot_data(address));
  return fields.state == fa::kValid ? int(fields.rule) : -1;
}

// View of one move on the list state before it, for the previous copy and the next copy that the
// moved copy's link names and for the rule's entry. A named slot that holds no copy of the rule is
// a stale neighbour, left by a moved copy whose failing link kept the list at the old slot.
MoveView viewMove(const fa::Model& before, const fa::Move& move) {
  MoveView view;
  view.known = true;
  unsigned ownStatus = fa::kEccClean;
  fa::Link carried = fa::Link::unpack(before.link_data({false, move.from}, &ownStatus));
  if (failing(ownStatus)) {
    view.ownFailing = true;
    return view;
  }
  std::vector<std::pair<unsigned, bool>> named;
  if (carried.prev_valid) named.push_back({carried.prev, true});
  if (carried.next_valid) named.push_back({carried.next, false});
  for (const auto& neighbour : named) {
    view.neighbours.push_back(neighbour.first);
    unsigned status = fa::kEccClean;
    fa::Link found = fa::Link::unpack(before.link_data({false, neighbour.first}, &status));
    bool back = neighbour.second ? found.next_valid && found.next == move.from
                                 : found.prev_valid && found.prev == move.from;
    const std::vector<fa::CopyAddr>& copies = before.copies_of(move.rule);
    bool own = std::find(copies.begin(), copies.end(), fa::CopyAddr{false, neighbour.first}) != copies.end();
    int owner = ruleAt(before, neighbour.first);
    view.notBack = view.notBack || (!failing(status) && !back);
    if (!own) {
      view.stale = true;
      view.staleOther = view.staleOther || owner >= 0;
      view.staleFailing = view.staleFailing || failing(status);
    } else if (failing(status)) {
      view.failingNeighbour = true;
    }
  }
  uint64_t word = before.directory(move.rule);
  if (failing(fa::dir_status(word)) && !named.empty()) {
    view.throughEntry = true;
    fa::DirEntry stored = fa::DirEntry::unpack(word & kEntryMask);
    view.entryReadsFree = !stored.used || ((stored.head >> 13) & 1);
  }
  return view;
}

class Sweep {
 public:
  explicit Sweep(Env& env) : env_(env), rng_(env.rng()), keys_(env) {}

  void run();

 private:
  fa::Model& model() { return env_.reference.current(); }
  bool installed(unsigned number) { return model().installed_rules().count(number) != 0; }
  bool upset(unsigned number) const { return upsets_.count(number) != 0; }
  const fa::Rule& rule(unsigned number) const { return pool_[index_.at(number)]; }

  void buildPool();
  bool placeable(const fa::InsertTrace& trace) const;
  int chooseInsert(fa::InsertTrace* plan);
  int chooseProbe(fa::InsertTrace* plan);
  void insert(const fa::Rule& rule);
  std::vector<MoveView> classify(const fa::Model& before, const fa::InsertTrace& trace, unsigned inserted);
  void readBack(const std::vector<unsigned>& addresses, const std::vector<unsigned>& rules);
  bool plantEntry(unsigned number);
  bool plantLink(unsigned number, unsigned address);
  void plantTargeted(const fa::InsertTrace& plan, unsigned inserted);
  void plantRandom();
  void removeClean(unsigned number, const char* when);
  void modifyClean(unsigned number, const char* when);
  void modifyUpset(unsigned number);
  void repair(unsigned number);
  void repairOldest();
  void readCounters();
  std::vector<unsigned> installedNumbers(bool upsetOnes);

  Env& env_;
  Rng& rng_;
  place::KeyPool keys_;
  std::vector<fa::Rule> pool_;
  std::map<unsigned, size_t> index_;
  unsigned probes_ = 0;
  std::map<unsigned, UpsetRecord> upsets_;
  unsigned upsetOrder_ = 0;
  Figures figures_;
};

void Sweep::buildPool() {
  for (unsigned i = 0; i < kPoolSize; ++i) {
    unsigned gathered =
        place::gatheredFor(kBucket0 + rng_.below(kRegionBuckets), kBucket1 + rng_.below(kRegionBuckets));
    unsigned draw = rng_.below(20);
    unsigned length = draw < 4 ? 32 : draw < 15 ? 31 : 30;
    uint32_t dst = (0x0a00u + i) << 16 | gathered;
    dst &= ~((1u << (32 - length)) - 1);
    index_[kRuleBase + i] = pool_.size();
    pool_.push_back(place::ipv4Rule(kRuleBase + i, 1 + i % 63, dst, length));
  }
  for (const fa::Rule& each : pool_) {
    keys_.add(place::hitsOf(env_, each, 3));
    keys_.add(place::missesOf(env_, each, 1));
  }
}

// A search that fails explores up to 680 buckets through the guard slot alone, so only rules
// that the region takes with short paths are inserted
bool Sweep::placeable(const fa::InsertTrace& trace) const {
  return trace.status == fa::kDone && trace.where == fa::InsertWhere::kPartition && trace.max_moves <= 2;
}

// Try absent rules on copies of the model and prefer one whose moves meet a stale neighbour, a
// failing entry or a failing moved link, then one that moves an upset rule, then one that moves
// anything
int Sweep::chooseInsert(fa::InsertTrace* plan) {
  std::vector<unsigned> absent;
  for (const fa::Rule& each : pool_) {
    if (!installed(each.number)) absent.push_back(each.number);
  }
  for (size_t i = absent.size(); i > 1; --i) std::swap(absent[i - 1], absent[rng_.below(uint32_t(i))]);
  if (absent.size() > kTrials) absent.resize(kTrials);

  int best = -1;
  int bestScore = -1;
  for (unsigned number : absent) {
    fa::InsertTrace trace = upset::trial(model(), rule(number));
    if (!placeable(trace)) continue;
    int score = trace.moves.empty() ? 0 : 1;
    for (const fa::Move& move : trace.moves) {
      if (!upset(move.rule)) continue;
      MoveView view = viewMove(model(), move);
      score = std::max(score, view.stale ? 4 : view.throughEntry || view.ownFailing || view.failingNeighbour ? 3 : 2);
    }
    score = score * 4 + int(rng_.below(4));
    if (score > bestScore) {
      bestScore = score;
      best = int(number);
      *plan = trace;
    }
  }
  return best;
}

// A new /32 rule whose insert moves a copy of an upset rule whose list the move would follow
// into a stale or failing word. A copy moves only when the two candidate buckets of the new copy
// are full, so its bucket is tried with each bucket of the other bank.
int Sweep::chooseProbe(fa::InsertTrace* plan) {
  if (probes_ >= kProbeLimit) return -1;
  std::vector<unsigned> targets;
  for (const auto& entry : upsets_) {
    for (const fa::CopyAddr& copy : model().copies_of(entry.first)) {
      if (copy.tcam) continue;
      MoveView view = viewMove(model(), {entry.first, copy.addr, 0});
      if (view.stale || view.failingNeighbour || view.throughEntry) targets.push_back(copy.addr);
    }
  }
  if (targets.empty()) return -1;
  unsigned address = targets[rng_.below(uint32_t(targets.size()))];
  unsigned bank = address >> 10;
  unsigned bucket = (address >> 2) & 0xff;
  unsigned number = kProbeBase + probes_;
  for (unsigned other = 0; other < kRegionBuckets; ++other) {
    unsigned gathered =
        bank == 0 ? place::gatheredFor(bucket, kBucket1 + other) : place::gatheredFor(kBucket0 + other, bucket);
    fa::Rule probe = place::ipv4Rule(number, 1 + number % 63, (0x0b00u + probes_) << 16 | gathered, 32);
    fa::InsertTrace trace = upset::trial(model(), probe);
    if (!placeable(trace)) continue;
    bool hit = false;
    for (const fa::Move& move : trace.moves) hit = hit || move.from == address;
    if (!hit) continue;
    index_[number] = pool_.size();
    pool_.push_back(probe);
    keys_.add(place::hitsOf(env_, probe, 2));
    ++probes_;
    *plan = trace;
    return int(number);
  }
  return -1;
}

// Sort the moves of an insert by what the moved copy's list held just before. A move is judged
// on the state before the insert, so it is left unclassified when an earlier move of the insert
// may have changed its words, or when a neighbour it names is a slot that the insert fills, which
// can happen before or after the move.
std::vector<MoveView> Sweep::classify(const fa::Model& before, const fa::InsertTrace& trace, unsigned inserted) {
  std::set<unsigned> placed;
  std::set<unsigned> touched;
  std::set<unsigned> movedRules;
  for (const fa::CopyAddr& copy : trace.copy_addresses) {
    if (!copy.tcam) placed.insert(copy.addr);
  }
  std::vector<MoveView> views;
  for (const fa::Move& move : trace.moves) {
    ++figures_.moves;
    if (upset(move.rule)) ++figures_.upsetRuleMoves;
    MoveView view = viewMove(before, move);
    bool known = move.rule != inserted && !movedRules.count(move.rule) && !touched.count(move.from);
    for (unsigned neighbour : view.neighbours) known = known && !touched.count(neighbour) && !placed.count(neighbour);
    touched.insert(move.from);
    touched.insert(move.to);
    movedRules.insert(move.rule);
    view.known = known;
    views.push_back(view);
    if (!known) {
      ++figures_.unclassified;
      continue;
    }
    figures_.ownLinkFailing += view.ownFailing;
    figures_.staleNeighbour += view.stale;
    figures_.staleOther += view.staleOther;
    figures_.staleFailing += view.staleFailing;
    figures_.notBack += view.notBack;
    figures_.failingNeighbour += view.failingNeighbour;
    figures_.throughFailingEntry += view.throughEntry;
    figures_.entryReadsFree += view.entryReadsFree;
  }
  return views;
}

// Raw reads of link words and directory entries, compared with the model
void Sweep::readBack(const std::vector<unsigned>& addresses, const std::vector<unsigned>& rules) {
  std::set<unsigned> seen;
  std::vector<fa::Command> reads;
  for (unsigned address : addresses) {
    if (seen.insert(address).second) reads.push_back(fa::cmd_raw_link_read(address, false));
  }
  for (unsigned number : rules) reads.push_back(fa::cmd_raw_dir_read(number));
  for (const fa::Command& read : reads) {
    while (env_.reference.pushed() - env_.reference.popped() >= kQueueDepth / 2) env_.host.poll();
    env_.host.push(read);
  }
  env_.host.drain();
}

void Sweep::insert(const fa::Rule& inserted) {
  fa::Model before = model();
  env_.host.push(fa::cmd_insert(inserted));
  fa::InsertTrace trace = model().last_insert();
  env_.host.drain();
  const fa::Completion& completion = env_.host.history().back();
  ++figures_.inserts;
  env_.check(completion.status == fa::kDone, "insert of rule %u completed with %s", inserted.number,
             fa::to_string(completion).c_str());
  if (trace.moves.empty()) return;

  // Read back the words that the moves read or could write
  std::vector<MoveView> views = classify(before, trace, inserted.number);
  std::vector<unsigned> addresses;
  std::vector<unsigned> rules;
  std::string text;
  for (size_t i = 0; i < trace.moves.size(); ++i) {
    const fa::Move& move = trace.moves[i];
    const MoveView& view = views[i];
    addresses.push_back(move.from);
    addresses.push_back(move.to);
    addresses.insert(addresses.end(), view.neighbours.begin(), view.neighbours.end());
    rules.push_back(move.rule);
    for (const fa::CopyAddr& copy : model().copies_of(move.rule)) addresses.push_back(copy.addr);
    char item[96];
    std::snprintf(item, sizeof item, "%s%u 0x%04x->0x%04x%s%s%s%s%s%s", text.empty() ? "" : ", ", move.rule,
                  move.from, move.to, upset(move.rule) ? " upset" : "", !view.known ? " unclassified" : "",
                  view.known && view.ownFailing ? " own-link" : "",
                  !view.known || !view.stale ? "" : view.staleOther ? " stale-other" : " stale",
                  view.known && view.failingNeighbour ? " failing-neighbour" : "",
                  !view.known || !view.throughEntry ? "" : view.entryReadsFree ? " entry-free" : " entry");
    text += item;
  }
  std::sort(rules.begin(), rules.end());
  rules.erase(std::unique(rules.begin(), rules.end()), rules.end());
  env_.progress("insert of rule %u: %u moves: %s", inserted.number, trace.total_moves, text.c_str());
  readBack(addresses, rules);

  // A stale neighbour that now holds another rule's copy must have been left alone, so that
  // rule must still go through
  std::set<unsigned> victims;
  for (size_t i = 0; i < trace.moves.size(); ++i) {
    for (unsigned neighbour : views[i].neighbours) {
      int owner = ruleAt(model(), neighbour);
      if (owner >= 0 && unsigned(owner) != trace.moves[i].rule && !upset(unsigned(owner)) &&
          unsigned(owner) != inserted.number && installed(unsigned(owner))) {
        victims.insert(unsigned(owner));
      }
    }
  }
  for (unsigned number : victims) {
    if (!installed(number)) continue;
    ++figures_.victims;
    removeClean(number, "stale neighbour's rule");
  }
}

bool Sweep::plantEntry(unsigned number) {
  if (failing(fa::dir_status(model().directory(number)))) return false;
  if (!upset(number)) upsets_[number] = {upsetOrder_++, model().directory_entry(number)};

  // Invert a pair that holds bit 0 (used), bit 16 (head's is_tcam) or any two bits
  unsigned kind = rng_.below(5);
  unsigned first = kind < 2 ? 0 : kind < 4 ? 16 : rng_.below(fa::kDirWordW);
  unsigned second = first;
  while (second == first) second = rng_.below(fa::kDirWordW);
  uint64_t word = model().directory(number) ^ (uint64_t{1} << first) ^ (uint64_t{1} << second);
  runDone(env_, fa::cmd_raw_dir_write(number, word & kEntryMask, true, unsigned(word >> fa::kDirEntryW) & 0x7f));
  ++figures_.entryUpsets;
  figures_.entryUpsetsBit0 += first == 0 || second == 0;
  figures_.entryUpsetsBit16 += first == 16 || second == 16;
  env_.progress("upset entry of rule %u, bits %u and %u", number, first, second);
  return true;
}

bool Sweep::plantLink(unsigned number, unsigned address) {
  unsigned status = fa::kEccClean;
  model().link_data({false, address}, &status);
  if (failing(status)) return false;
  if (!upset(number)) upsets_[number] = {upsetOrder_++, model().directory_entry(number)};

  unsigned first = rng_.below(fa::kLinkWordW);
  unsigned second = first;
  while (second == first) second = rng_.below(fa::kLinkWordW);
  uint64_t word = model().link({false, address}) ^ (uint64_t{1} << first) ^ (uint64_t{1} << second);
  runDone(env_, fa::cmd_raw_link_write(address, false, uint32_t(word & kLinkMask), true,
                                       unsigned(word >> fa::kLinkW) & 0x7f));
  ++figures_.linkUpsets;
  env_.progress("upset link of rule %u at 0x%04x, bits %u and %u", number, address, first, second);
  return true;
}

// Upset the entry of a rule that the planned insert moves, the moved copy's own link or the
// link of a copy beside it in the list
void Sweep::plantTargeted(const fa::InsertTrace& plan, unsigned inserted) {
  // Prefer a rule with a long list, whose neighbours a failing moved link leaves stale
  std::vector<fa::Move> moves;
  std::vector<fa::Move> listed;
  for (const fa::Move& move : plan.moves) {
    if (move.rule == inserted) continue;
    moves.push_back(move);
    size_t copies = model().copies_of(move.rule).size();
    for (size_t i = 1; i < copies; ++i) listed.push_back(move);
  }
  if (moves.empty()) return;
  if (!listed.empty() && rng_.chance(0.85)) moves = listed;
  const fa::Move& move = moves[rng_.below(uint32_t(moves.size()))];
  const std::vector<fa::CopyAddr> copies = model().copies_of(move.rule);
  unsigned draw = rng_.below(10);
  bool planted = false;
  if (draw < 4) {
    planted = plantEntry(move.rule);
  } else if (draw < 8 || copies.size() < 2) {
    planted = plantLink(move.rule, move.from);
  } else {
    std::vector<unsigned> others;
    for (const fa::CopyAddr& copy : copies) {
      if (copy.addr != move.from) others.push_back(copy.addr);
    }
    planted = plantLink(move.rule, others[rng_.below(uint32_t(others.size()))]);
  }
  figures_.targeted += planted;
}

void Sweep::plantRandom() {
  std::vector<unsigned> candidates;
  for (const fa::Rule& each : pool_) {
    const std::vector<fa::CopyAddr>& copies = model().copies_of(each.number);
    if (installed(each.number) && !copies.empty() && !copies[0].tcam) candidates.push_back(each.number);
  }
  if (candidates.empty()) return;
  unsigned number = candidates[rng_.below(uint32_t(candidates.size()))];
  const std::vector<fa::CopyAddr> copies = model().copies_of(number);
  if (rng_.chance(0.45)) {
    plantEntry(number);
  } else {
    plantLink(number, copies[rng_.below(uint32_t(copies.size()))].addr);
  }
}

// Modify action and delete of a rule whose words were never upset, both of which must go through
void Sweep::removeClean(unsigned number, const char* when) {
  modifyClean(number, when);
  fa::Completion removed = env_.host.run(fa::cmd_delete(number));
  env_.check(removed.status == fa::kDone, "%s: delete of rule %u, never upset: %s", when, number,
             fa::to_string(removed).c_str());
  ++figures_.cleanDeletes;
}

void Sweep::modifyClean(unsigned number, const char* when) {
  fa::Completion modified = env_.host.run(fa::cmd_modify_action(number, 1 + rng_.below(63)));
  env_.check(modified.status == fa::kDone, "%s: modify action of rule %u, never upset: %s", when, number,
             fa::to_string(modified).c_str());
  ++figures_.cleanModifies;
}

// Modify action of an upset rule, as the model gives it
void Sweep::modifyUpset(unsigned number) {
  fa::Completion modified = env_.host.run(fa::cmd_modify_action(number, 1 + rng_.below(63)));
  if (modified.status == fa::kDone) {
    ++figures_.upsetModifyDone;
  } else {
    ++figures_.upsetModifyEcc;
  }
}

// Rewrite the failing words with what they should hold and take the model's verdict, then rewrite
// the entry and every link of the list, after which modify action and delete must go through. The
// model keeps the copies in placement order, so the last one is the head.
void Sweep::repair(unsigned number) {
  std::vector<fa::CopyAddr> order = model().copies_of(number);
  std::reverse(order.begin(), order.end());
  fa::DirEntry entry = fa::DirEntry::unpack(upsets_[number].savedEntry);
  entry.used = true;
  entry.copies = unsigned(order.size());
  entry.head = order.front().encode();
  std::vector<fa::Link> links(order.size());
  for (size_t i = 0; i < order.size(); ++i) {
    links[i].prev_valid = i > 0;
    links[i].prev = i > 0 ? order[i - 1].addr : 0;
    links[i].next_valid = i + 1 < order.size();
    links[i].next = i + 1 < order.size() ? order[i + 1].addr : 0;
  }

  // Failing words only
  if (failing(fa::dir_status(model().directory(number)))) runDone(env_, fa::cmd_raw_dir_write(number, entry.pack()));
  for (size_t i = 0; i < order.size(); ++i) {
    unsigned status = fa::kEccClean;
    model().link_data(order[i], &status);
    if (failing(status)) runDone(env_, fa::cmd_raw_link_write(order[i].addr, false, links[i].pack()));
  }
  fa::Completion partial = env_.host.run(fa::cmd_modify_action(number, 1 + rng_.below(63)));
  figures_.partialDone += partial.status == fa::kDone;
  figures_.partialEcc += partial.status != fa::kDone;

  // Whole list
  runDone(env_, fa::cmd_raw_dir_write(number, entry.pack()));
  for (size_t i = 0; i < order.size(); ++i) {
    runDone(env_, fa::cmd_raw_link_write(order[i].addr, false, links[i].pack()));
  }
  fa::Completion modified = env_.host.run(fa::cmd_modify_action(number, 1 + rng_.below(63)));
  fa::Completion removed = env_.host.run(fa::cmd_delete(number));
  env_.check(modified.status == fa::kDone && removed.status == fa::kDone,
             "repair of rule %u: modify action %s, delete %s", number, fa::to_string(modified).c_str(),
             fa::to_string(removed).c_str());
  env_.progress("repaired rule %u (%zu copies): modify action after the failing words %s, after the whole list %s",
                number, order.size(), fa::to_string(partial).c_str(), fa::status_name(modified.status));
  ++figures_.repaired;
  upsets_.erase(number);
}

void Sweep::repairOldest() {
  auto oldest = std::min_element(upsets_.begin(), upsets_.end(),
                                 [](const auto& a, const auto& b) { return a.second.order < b.second.order; });
  repair(oldest->first);
}

std::vector<unsigned> Sweep::installedNumbers(bool upsetOnes) {
  std::vector<unsigned> numbers;
  for (const fa::Rule& each : pool_) {
    if (installed(each.number) && upset(each.number) == upsetOnes) numbers.push_back(each.number);
  }
  return numbers;
}

// Counter pairs of every rule of the pool, with the keys stopped so that the counts are exact
void Sweep::readCounters() {
  keys_.stop();
  for (const fa::Rule& each : pool_) {
    while (env_.reference.pushed() - env_.reference.popped() >= kQueueDepth / 2) env_.host.poll();
    env_.host.push(fa::cmd_read_counter(each.number, false));
  }
  env_.host.drain();
}

void Sweep::run() {
  env_.startUp();
  place::writeActions(env_);
  setupPartition(env_, 0, fa::kIpv4, positionsFrom(kPosLane0));
  buildPool();

  // Fill the region before the keys start, with every rule that it takes on a short path
  fa::InsertTrace plan;
  for (int number = chooseInsert(&plan); number >= 0; number = chooseInsert(&plan)) insert(rule(unsigned(number)));
  env_.progress("filled with %zu rules: BANK_OCC %u and %u, %u moves", installedNumbers(false).size(),
                model().bank_occupancy(0), model().bank_occupancy(1), figures_.moves);
  keys_.start(KeyMode::kFull);

  for (unsigned episode = 1; episode <= kEpisodes; ++episode) {
    if (upsets_.size() >= kMaxUpsetRules) repairOldest();

    // Upset a word that the next insert's moves meet, or any word of a rule in the banks
    int number = rng_.chance(0.5) ? chooseProbe(&plan) : -1;
    if (number < 0) number = chooseInsert(&plan);
    if (number >= 0 && rng_.chance(0.45)) {
      plantTargeted(plan, unsigned(number));
    } else if (rng_.chance(0.2)) {
      plantRandom();
    }
    if (number >= 0) insert(rule(unsigned(number)));

    // Delete a rule never upset now and then, which frees slots for the next inserts
    std::vector<unsigned> clean = installedNumbers(false);
    if (!clean.empty() && (number < 0 || rng_.chance(0.3))) {
      removeClean(clean[rng_.below(uint32_t(clean.size()))], "churn");
    }
    if (rng_.chance(0.1) && !upsets_.empty()) {
      auto chosen = upsets_.begin();
      std::advance(chosen, rng_.below(uint32_t(upsets_.size())));
      modifyUpset(chosen->first);
    }

    // Modify action of every rule never upset
    if (episode % kModifyEvery == 0 && episode < kEpisodes) {
      std::string when = "after episode " + std::to_string(episode);
      std::vector<unsigned> all = installedNumbers(false);
      for (unsigned each : all) modifyClean(each, when.c_str());
      env_.host.checkOccupancy(when.c_str());
      env_.progress("%s: %zu rules never upset modified, %zu upset rules held, %llu commands checked", when.c_str(),
                    all.size(), upsets_.size(), (unsigned long long)env_.reference.popped());
    }
  }

  // Modify and delete every rule never upset, then repair the upset ones
  std::vector<unsigned> clean = installedNumbers(false);
  for (unsigned each : clean) removeClean(each, "at the end");
  for (unsigned each : installedNumbers(true)) modifyUpset(each);
  while (!upsets_.empty()) repairOldest();
  readCounters();
  env_.host.checkOccupancy("at the end");
  env_.check(installedNumbers(false).empty() && model().bank_occupancy(0) == 0 && model().bank_occupancy(1) == 0,
             "at the end: rules are left in the model, BANK_OCC %u and %u", model().bank_occupancy(0),
             model().bank_occupancy(1));

  const Figures& f = figures_;
  env_.progress("%u inserts (%u of new rules aimed at a copy of an upset rule), %u moves, %u of them of upset rules, "
                "%u not classified",
                f.inserts, probes_, f.moves, f.upsetRuleMoves, f.unclassified);
  env_.progress("moves that followed a stale neighbour %u (%u holding another rule's copy, %u a failing word), met a "
                "neighbour not pointing back %u, a failing neighbour of their own list %u, their own failing link %u",
                f.staleNeighbour, f.staleOther, f.staleFailing, f.notBack, f.failingNeighbour, f.ownLinkFailing);
  env_.progress("moves that followed a list through a failing entry %u, %u of them with the stored entry free or TCAM",
                f.throughFailingEntry, f.entryReadsFree);
  env_.progress("upsets: %u entries (%u with bit 0, %u with bit 16), %u link words, %u aimed at a planned move",
                f.entryUpsets, f.entryUpsetsBit0, f.entryUpsetsBit16, f.linkUpsets, f.targeted);
  env_.progress("never upset: %u modify actions, %u deletes, %u of rules at a stale neighbour", f.cleanModifies,
                f.cleanDeletes, f.victims);
  env_.progress("upset rules: modify action done %u, ECC %u; %u repaired, modify action after the failing words "
                "done %u, ECC %u",
                f.upsetModifyDone, f.upsetModifyEcc, f.repaired, f.partialDone, f.partialEcc);
  env_.progress("%llu commands and %llu results checked", (unsigned long long)env_.reference.popped(),
                (unsigned long long)env_.results.checked());
  env_.check(f.staleNeighbour > 0 && f.throughFailingEntry > 0 && f.entryReadsFree > 0 && f.ownLinkFailing > 0,
             "scenario: the sweep met %u stale neighbours, %u lists through a failing entry (%u read free or TCAM) "
             "and %u failing moved links",
             f.staleNeighbour, f.throughFailingEntry, f.entryReadsFree, f.ownLinkFailing);
}

}  // namespace

TB_TEST(t_move_link_sweep, 619) { Sweep(env).run(); }

}  // namespace tb
