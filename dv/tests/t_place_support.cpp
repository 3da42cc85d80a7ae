// Rule placement test support

#include <cstdio>
#include <map>
#include <stdexcept>
#include <string>

#include "Vfa_acl_top.h"
#include "Vfa_acl_top__Dpi.h"
#include "place.h"
#include "svdpi.h"
#include "verilated.h"

namespace {

// Scopes of the backdoor instances bound into the bank macro models, by name
std::map<std::string, svScope>& backdoorScopes() {
  static std::map<std::string, svScope> scopes;
  return scopes;
}

// The same for the directory macro models
std::map<std::string, svScope>& dirScopes() {
  static std::map<std::string, svScope> scopes;
  return scopes;
}

}  // namespace

void fa_bank_backdoor_register() {
  svScope scope = svGetScope();
  backdoorScopes()[svGetNameFromScope(scope)] = scope;
}

void fa_dir_backdoor_register() {
  svScope scope = svGetScope();
  dirScopes()[svGetNameFromScope(scope)] = scope;
}

namespace tb {
namespace place {

fa::Rule ipv4Rule(unsigned number, unsigned actionIndex, uint32_t dst, unsigned dstLen) {
  fa::Rule rule;
  rule.number = number;
  rule.action = actionIndex;
  rule.profile = fa::kIpv4;
  rule.dst = ipv4(dst);
  rule.dst_len = dstLen;
  return rule;
}

fa::Rule ipv6Rule(unsigned number, unsigned actionIndex, const fa::Word128& src, unsigned srcLen) {
  fa::Rule rule;
  rule.number = number;
  rule.action = actionIndex;
  rule.profile = fa::kIpv6;
  rule.src = src;
  rule.src_len = srcLen;
  return rule;
}

unsigned gatheredFor(unsigned bucket0, unsigned bucket1) {
  static std::vector<uint16_t> inverse;
  if (inverse.empty()) {
    inverse.assign(1u << 16, 0);
    for (unsigned g = 0; g < (1u << 16); ++g) {
      inverse[fa::hash_h0(g) << 8 | fa::hash_h1(g)] = uint16_t(g);
    }
  }
  return inverse[(bucket0 & 0xff) << 8 | (bucket1 & 0xff)];
}

void writeActions(Env& env) {
  for (unsigned index = 1; index < 64; ++index) {
    while (env.reference.pushed() - env.reference.popped() >= kQueueDepth / 2) env.host.poll();
    env.host.push(fa::cmd_write_action(index, action(true, index)));
  }
  env.host.push(fa::cmd_write_default(fa::kIpv4, false, action(false, 0, 1)));
  env.host.push(fa::cmd_write_default(fa::kIpv6, false, action(false, 0, 2)));
  fa::Action failSafe = action(false, 0, 3);
  failSafe.cpu_copy = true;
  env.host.push(fa::cmd_write_default(fa::kIpv4, true, failSafe));
  env.host.push(fa::cmd_write_default(fa::kIpv6, true, failSafe));
  env.host.drain();
}

fa::InsertTrace insert(Env& env, const fa::Rule& rule) {
  env.host.push(fa::cmd_insert(rule));
  fa::InsertTrace trace = env.reference.current().last_insert();
  env.host.drain();
  return trace;
}

unsigned remove(Env& env, unsigned rule) { return env.host.run(fa::cmd_delete(rule)).status; }

unsigned modify(Env& env, unsigned rule, unsigned actionIndex) {
  return env.host.run(fa::cmd_modify_action(rule, actionIndex)).status;
}

void readRanges(Env& env) {
  for (unsigned checker = 0; checker < fa::kNumRanges; ++checker) {
    while (env.reference.pushed() - env.reference.popped() >= kQueueDepth / 2) env.host.poll();
    env.host.push(fa::cmd_raw_range_read(checker));
  }
  env.host.drain();
}

void readBucket(Env& env, unsigned bank, unsigned bucket) {
  for (unsigned slot = 0; slot < fa::kSlotsPerBucket; ++slot) {
    for (unsigned word = 0; word < 3; ++word) {
      while (env.reference.pushed() - env.reference.popped() >= kQueueDepth / 2) env.host.poll();
      env.host.push(fa::cmd_raw_slot_read(fa::slot_address(bank, bucket, slot), word));
    }
  }
  env.host.drain();
}

void readRule(Env& env, unsigned rule) {
  const fa::Model& model = env.reference.current();
  std::vector<fa::Command> reads = {fa::cmd_raw_dir_read(rule)};
  unsigned halves = fa::DirEntry::unpack(model.directory(rule)).profile == fa::kIpv6 ? 2 : 1;
  for (const fa::CopyAddr& copy : model.copies_of(rule)) {
    for (unsigned half = 0; half < halves; ++half) {
      for (unsigned word = 0; word < (copy.tcam ? fa::kTcamWords : 3u); ++word) {
        reads.push_back(copy.tcam ? fa::cmd_raw_tcam_read(copy.addr + half, word)
                                  : fa::cmd_raw_slot_read(copy.addr + half, word));
      }
    }
  }

  // Keep the command queue below full while keys slow the engine down
  for (const fa::Command& read : reads) {
    while (env.reference.pushed() - env.reference.popped() >= kQueueDepth / 2) env.host.poll();
    env.host.push(read);
  }
  env.host.drain();
}

void checkTables(Env& env, const char* what, const std::vector<unsigned>& rules) {
  env.host.checkOccupancy(what);
  for (unsigned rule : rules) readRule(env, rule);
}

std::string traceText(const fa::InsertTrace& trace) {
  char text[256];
  std::snprintf(text, sizeof text,
                "%s in %s %u, %u copies of %u combinations, %zu checkers, %u moves (longest %u)%s, "
                "spill %s, refusal %s",
                fa::status_name(trace.status), fa::where_name(trace.where), trace.partition,
                trace.copies, trace.combinations, trace.checkers.size(), trace.total_moves,
                trace.max_moves, trace.retried ? ", retried" : "", fa::cause_name(trace.spill),
                fa::cause_name(trace.refusal));
  return text;
}

KeyPool::KeyPool(Env& env) : env_(env), keys_(std::make_shared<std::vector<fa::Key>>()) {}

void KeyPool::start(KeyMode mode) {
  auto keys = keys_;
  Env* env = &env_;
  env_.keys.setSource([keys, env]() {
    if (keys->empty()) return randomKey(env->rng(), fa::kIpv4);
    return (*keys)[env->rng().below(uint32_t(keys->size()))];
  });
  KeyTraffic traffic;
  traffic.mode = mode;
  traffic.burstMax = 24;
  traffic.gapMax = 6;
  env_.keys.setTraffic(traffic);
  env_.keys.setBudget(uint64_t(1) << 40);
}

void KeyPool::stop() {
  env_.keys.stop();
  waitResults(env_);
}

void KeyPool::set(std::vector<fa::Key> keys) { *keys_ = std::move(keys); }

void KeyPool::add(const std::vector<fa::Key>& keys) {
  keys_->insert(keys_->end(), keys.begin(), keys.end());
}

std::vector<fa::Key> hitsOf(Env& env, const fa::Rule& rule, unsigned count) {
  std::vector<fa::Key> keys;
  for (unsigned i = 0; i < count; ++i) keys.push_back(keyForRule(env.rng(), rule));
  return keys;
}

std::vector<fa::Key> missesOf(Env& env, const fa::Rule& rule, unsigned count) {
  std::vector<fa::Key> keys;
  for (unsigned i = 0; i < count; ++i) {
    keys.push_back(perturb(env.rng(), keyForRule(env.rng(), rule)));
  }
  return keys;
}

Layout::Layout(Env& env, unsigned partition, unsigned profile, unsigned anchor0, unsigned anchor1)
    : model_(env.reference.current()),
      partition_(partition),
      profile_(profile),
      anchor0_(anchor0),
      anchor1_(anchor1) {
  const fa::PartCfg& config = model_.partition(partition);
  udf_ = profile == fa::kIpv4 && config.pos == positionsFrom(kPosUdf0);
  if (!config.enable || config.profile != profile || (config.pos != positionsFrom(0) && !udf_)) {
    env.abort("layout: partition %u is not set up for profile %u on positions 0 to 15", partition,
              profile);
  }

  // Fill both anchor buckets, which equal loads make alternate
  unsigned perBucket = profile == fa::kIpv6 ? 2 : 4;
  for (unsigned i = 0; i < 2 * perBucket; ++i) insert(rule(kAnchorBase + i, anchor0, anchor1));
  if (room(0, anchor0) || room(1, anchor1)) env.abort("layout: anchor buckets not filled");
}

unsigned Layout::load(unsigned half, unsigned bucket) const {
  unsigned count = 0;
  for (unsigned slot = 0; slot < fa::kSlotsPerBucket; ++slot) {
    const fa::SlotBits& bits = model_.slot(bank(half), bucket, slot);
    if (fa::Slot::unpack(bits).state != fa::kEmpty || !(fa::slot_status(bits) != fa::kEccUncorrectable)) ++count;
  }
  return count;
}

bool Layout::room(unsigned half, unsigned bucket) const {
  auto free = [&](unsigned slot) {
    const fa::SlotBits& bits = model_.slot(bank(half), bucket, slot);
    return fa::Slot::unpack(bits).state == fa::kEmpty && (fa::slot_status(bits) != fa::kEccUncorrectable);
  };
  if (profile_ != fa::kIpv6) return free(0) || free(1) || free(2) || free(3);
  return (free(0) && free(1)) || (free(2) && free(3));
}

fa::Rule Layout::rule(unsigned number, unsigned bucket0, unsigned bucket1, unsigned actionIndex) {
  unsigned gathered = gatheredFor(bucket0, bucket1);
  unsigned serial = serial_++;
  if (udf_) {
    fa::Rule rule = ipv4Rule(number, actionIndex, 0x0b000000u | serial, 32);
    rule.udf_valid = true;
    rule.udf_value = gathered;
    rule.udf_mask = 0xffff;
    return rule;
  }
  if (profile_ == fa::kIpv4) {
    return ipv4Rule(number, actionIndex, (0x40u + serial) << 16 | gathered, 32);
  }
  if (profile_ == fa::kMac) {
    fa::Rule rule = ipv4Rule(number, actionIndex, 0, 0);
    rule.profile = fa::kMac;
    rule.dst = fa::Word128{uint64_t(0x020000u + serial) << 16 | gathered, 0};
    rule.dst_len = 48;
    return rule;
  }
  fa::Word128 src = word128(0x20010db800000000ull | serial, uint64_t(serial) << 16 | gathered);
  return ipv6Rule(number, actionIndex, src, 128);
}

void Layout::insert(const fa::Rule& rule) {
  fa::Command command = fa::cmd_insert(rule);
  fa::Completion completion = model_.execute(command);
  if (completion.status != fa::kDone) {
    throw std::logic_error("layout: insert of rule " + std::to_string(rule.number) + " gave " +
                           fa::status_name(completion.status));
  }
  commands_.push_back(command);
  rules_.push_back(rule);
}

void Layout::remove(unsigned number) {
  fa::Command command = fa::cmd_delete(number);
  fa::Completion completion = model_.execute(command);
  if (completion.status != fa::kDone) {
    throw std::logic_error("layout: delete of rule " + std::to_string(number) + " gave " +
                           fa::status_name(completion.status));
  }
  commands_.push_back(command);
  for (size_t i = 0; i < rules_.size(); ++i) {
    if (rules_[i].number == number) {
      rules_.erase(rules_.begin() + long(i));
      break;
    }
  }
}

fa::Rule Layout::put(unsigned bucket0, unsigned bucket1, unsigned half, unsigned number) {
  if (!room(half, half ? bucket1 : bucket0)) {
    throw std::logic_error("layout: no room for a copy in bucket " +
                           std::to_string(half ? bucket1 : bucket0));
  }

  // Load the other bucket until the copy prefers the named one
  std::vector<unsigned> temporaries;
  for (;;) {
    unsigned load0 = load(0, bucket0);
    unsigned load1 = load(1, bucket1);
    if (half == 0 && (!room(1, bucket1) || load0 <= load1)) break;
    if (half == 1 && (!room(0, bucket0) || load1 < load0)) break;
    fa::Rule temporary = half == 0 ? rule(nextTemp_++, anchor0_, bucket1)
                                   : rule(nextTemp_++, bucket0, anchor1_);
    insert(temporary);
    temporaries.push_back(temporary.number);
  }

  fa::Rule placed = rule(number ? number : nextNumber_++, bucket0, bucket1);
  insert(placed);
  if (halfOf(placed.number) != half) {
    throw std::logic_error("layout: rule " + std::to_string(placed.number) +
                           " did not take the named bucket");
  }
  for (auto it = temporaries.rbegin(); it != temporaries.rend(); ++it) remove(*it);
  return placed;
}

unsigned Layout::halfOf(unsigned number) const {
  const std::vector<fa::CopyAddr>& copies = model_.copies_of(number);
  if (copies.size() != 1 || copies[0].tcam) {
    throw std::logic_error("layout: rule " + std::to_string(number) + " is not one bank copy");
  }
  return (copies[0].addr >> 10) & 1;
}

void Layout::replay(Env& env, const char* what) {
  env.progress("%s: replaying %zu commands", what, commands_.size());
  unsigned sincePoll = 0;
  for (const fa::Command& command : commands_) {
    while (env.reference.pushed() - env.reference.popped() >= kQueueDepth) env.host.poll();
    env.host.push(command);
    if (++sincePoll == 4) {
      env.host.poll();
      sincePoll = 0;
    }
  }
  env.host.drain();
  env.progress("%s: layout in place, %zu rules", what, rules_.size());
}

bool BankBackdoor::attach(Env& env) {
  (void)env;
  memories_.clear();
  for (const auto& entry : backdoorScopes()) memories_.push_back(entry.second);
  return !memories_.empty();
}

std::vector<uint32_t> BankBackdoor::snapshot() const {
  std::vector<uint32_t> words;
  words.reserve(memories_.size() * kRows * kWords);
  for (void* scope : memories_) {
    svSetScope(scope);
    for (unsigned row = 0; row < kRows; ++row) {
      for (unsigned word = 0; word < kWords; ++word) {
        words.push_back(fa_bank_backdoor_read(row, word));
      }
    }
  }
  return words;
}

std::vector<BankBackdoor::Location> BankBackdoor::changes(const std::vector<uint32_t>& before,
                                                         const std::vector<uint32_t>& after) const {
  std::vector<Location> found;
  for (size_t index = 0; index < before.size() && index < after.size(); ++index) {
    uint32_t differ = before[index] ^ after[index];
    for (unsigned bit = 0; differ; ++bit, differ >>= 1) {
      if (!(differ & 1)) continue;
      unsigned word = unsigned(index % (kRows * kWords));
      found.push_back({unsigned(index / (kRows * kWords)), word / kWords, (word % kWords) * 32 + bit});
    }
  }
  return found;
}

bool BankBackdoor::read(const Location& location) const {
  svSetScope(memories_.at(location.memory));
  return (fa_bank_backdoor_read(location.row, location.bit / 32) >> (location.bit % 32)) & 1;
}

void BankBackdoor::flip(const Location& location) {
  svSetScope(memories_.at(location.memory));
  fa_bank_backdoor_flip(location.row, location.bit);
}

bool DirBackdoor::attach(Env& env) {
  (void)env;
  memories_.clear();
  for (const auto& entry : dirScopes()) memories_.push_back(entry.second);
  return !memories_.empty();
}

std::vector<uint32_t> DirBackdoor::snapshot() const {
  std::vector<uint32_t> words;
  words.reserve(memories_.size() * kRows * kWords);
  for (void* scope : memories_) {
    svSetScope(scope);
    for (unsigned row = 0; row < kRows; ++row) {
      for (unsigned word = 0; word < kWords; ++word) {
        words.push_back(fa_dir_backdoor_read(row, word));
      }
    }
  }
  return words;
}

std::vector<DirBackdoor::Location> DirBackdoor::changes(const std::vector<uint32_t>& before,
                                                       const std::vector<uint32_t>& after) const {
  std::vector<Location> found;
  for (size_t index = 0; index < before.size() && index < after.size(); ++index) {
    uint32_t differ = before[index] ^ after[index];
    for (unsigned bit = 0; differ; ++bit, differ >>= 1) {
      if (!(differ & 1)) continue;
      unsigned word = unsigned(index % (kRows * kWords));
      found.push_back({unsigned(index / (kRows * kWords)), word / kWords, (word % kWords) * 32 + bit});
    }
  }
  return found;
}

bool DirBackdoor::read(const Location& location) const {
  svSetScope(memories_.at(location.memory));
  return (fa_dir_backdoor_read(location.row, location.bit / 32) >> (location.bit % 32)) & 1;
}

void DirBackdoor::flip(const Location& location) {
  svSetScope(memories_.at(location.memory));
  fa_dir_backdoor_flip(location.row, location.bit);
}

BankBackdoor::Location locateSlotBit(Env& env, BankBackdoor& backdoor, unsigned address, unsigned slotBit) {
  unsigned word = slotBit / 128;
  unsigned bit = slotBit % 128;
  unsigned neighbour = bit == 0 ? 1 : bit - 1;
  auto single = [](unsigned position) {
    return position < 64 ? fa::Word128{uint64_t{1} << position, 0} : fa::Word128{0, uint64_t{1} << (position - 64)};
  };
  auto pair = [&](unsigned first, unsigned second) {
    fa::Word128 a = single(first);
    fa::Word128 b = single(second);
    return fa::Word128{a.lo | b.lo, a.hi | b.hi};
  };

  // Write raw, so that no check bit changes with the data bit
  std::vector<uint32_t> clean = backdoor.snapshot();
  runDone(env, fa::cmd_raw_slot_write(address, word, single(bit), true));
  std::vector<uint32_t> one = backdoor.snapshot();
  runDone(env, fa::cmd_raw_slot_write(address, word, pair(bit, neighbour), true));
  std::vector<uint32_t> two = backdoor.snapshot();
  runDone(env, fa::cmd_raw_slot_write(address, word, fa::Word128{}, true));
  std::vector<BankBackdoor::Location> firstChange = backdoor.changes(clean, one);
  std::vector<BankBackdoor::Location> secondChange = backdoor.changes(one, two);
  std::vector<BankBackdoor::Location> left = backdoor.changes(clean, backdoor.snapshot());
  auto same = [](const BankBackdoor::Location& a, const BankBackdoor::Location& b) {
    return a.memory == b.memory && a.row == b.row && a.bit == b.bit;
  };
  if (firstChange.size() != 1 || secondChange.size() != 1 || !left.empty() ||
      same(firstChange[0], secondChange[0])) {
    env.abort("backdoor: raw writes of slot 0x%04x changed %zu, %zu and %zu macro bits, expected 1, 1 and 0",
              address, firstChange.size(), secondChange.size(), left.size());
  }
  return firstChange[0];
}

unsigned nextCoveredSlotBit(unsigned slotBit) {
  unsigned bit = (slotBit + 1) % fa::kSlotW;
  while ((bit >= 250 && bit < 256) || bit == 308 || bit == 309) bit = (bit + 1) % fa::kSlotW;
  return bit;
}

std::vector<BankBackdoor::Location> locateSlotUpset(Env& env, BankBackdoor& backdoor, unsigned address,
                                                    unsigned slotBit, unsigned bits) {
  std::vector<BankBackdoor::Location> locations;
  for (unsigned i = 0; i < bits; ++i) {
    locations.push_back(locateSlotBit(env, backdoor, address, slotBit));
    env.progress("slot 0x%04x bit %u is macro %u row %u bit %u", address, slotBit, locations.back().memory,
                 locations.back().row, locations.back().bit);
    slotBit = nextCoveredSlotBit(slotBit);
  }
  return locations;
}

}  // namespace place
}  // namespace tb
