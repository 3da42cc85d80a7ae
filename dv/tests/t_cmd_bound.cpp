// Command completion time against the worst-case bounds at full key load

#include <algorithm>

#include "Vfa_acl_top.h"
#include "place.h"
#include "upset.h"

namespace tb {
namespace {

using place::traceText;

// Bounds in cycles from the design guide, "Completion bounds"
constexpr uint64_t kInsertBound = 24982866;
constexpr uint64_t kWalkBound = 69772;
constexpr uint64_t kOtherBound = 4308;

constexpr unsigned kMaxCopies = 127;

// Push one command with the completion queue empty and count the cycles from the push to the
// rise of irq_o, which IRQ_ENABLE.CPL raises one cycle after the completion is posted. The pop
// follows the push, so the count is at or above the time from pop to completion.
// Drain the completion queue and let irq_o follow it down
void quiet(Env& env) {
  env.host.drain();
  for (unsigned waited = 0; env.dut().irq_o && waited < 4; ++waited) env.tick();
  env.check(!env.dut().irq_o, "irq_o still high with the completion queue empty");
}

uint64_t timeCommand(Env& env, const fa::Command& command, bool unordered = false) {
  quiet(env);
  if (unordered) {
    env.host.pushUnordered(command);
  } else {
    env.host.push(command);
  }
  uint64_t pushed = env.host.lastPushCycle();
  while (!env.dut().irq_o) {
    if (env.cycle() - pushed > 2 * kInsertBound) env.abort("%s never completed", fa::opcode_name(command.opcode));
    env.tick();
  }
  uint64_t cycles = env.cycle() - pushed;
  env.host.drain();
  return cycles;
}

void checkBound(Env& env, const char* what, uint64_t cycles, uint64_t bound) {
  env.progress("%s: %llu cycles, bound %llu (%.2f %%)", what, (unsigned long long)cycles,
               (unsigned long long)bound, 100.0 * double(cycles) / double(bound));
  env.check(cycles <= bound, "%s took %llu cycles, above its bound of %llu", what, (unsigned long long)cycles,
            (unsigned long long)bound);
}

void startTimed(Env& env) {
  env.startUp();
  place::writeActions(env);
  env.apb.write(reg::kIrqEnable, reg::kIrqCpl);
}

// Random keys at full rate, with hits on the given rules
void fullLoad(Env& env, place::KeyPool& keys, const std::vector<fa::Rule>& rules) {
  std::vector<fa::Key> pool;
  for (unsigned i = 0; i < 64; ++i) pool.push_back(randomKey(env.rng(), fa::kIpv4));
  for (const fa::Rule& rule : rules) {
    std::vector<fa::Key> some = place::hitsOf(env, rule, 8);
    pool.insert(pool.end(), some.begin(), some.end());
  }
  keys.set(pool);
  keys.start(KeyMode::kFull);
}

// Fill both banks of partition 0 with valid residents whose alternates are full buckets too, so
// that every search from a new copy reads all four levels and finds no room
void fillPartition(Env& env) {
  std::vector<fa::Command> commands;
  for (unsigned bank = 0; bank < 2; ++bank) {
    for (unsigned bucket = 0; bucket < fa::kNumBuckets; ++bucket) {
      for (unsigned slot = 0; slot < fa::kSlotsPerBucket; ++slot) {
        unsigned index = (bank * fa::kNumBuckets + bucket) * fa::kSlotsPerBucket + slot;
        fa::Slot image = ipv4Slot(2000 + index, 1 + index % 60, 0x0b000000u | index, 32, 0x0c000000u | index, 32);
        image.alt_bucket = env.rng().below(fa::kNumBuckets);
        fa::SlotBits bits = fa::encode_slot(image.pack());
        unsigned address = fa::slot_address(bank, bucket, slot);
        for (unsigned word = 0; word < 3; ++word) {
          commands.push_back(fa::cmd_raw_slot_write(address, word, fa::slot_raw_word(bits, word)));
        }
      }
    }
  }
  env.progress("filling banks 0 and 1 with %zu raw writes", commands.size());
  env.reference.setSnapshots(false);
  loadCommands(env, commands);
  env.reference.setSnapshots(true);
}

// Port range with four prefixes, so that two such ranges give 16 combinations
constexpr uint16_t kRangeLow = 0x0200;
constexpr uint16_t kRangeHigh = 0x13FF;

}  // namespace

// An insert of 16 combinations into a full partition: the search of the first copy reads all four
// levels, the retry with a range on a checker searches again, and the rule spills to four TCAM
// entries. The same rule, under another number, then takes 64 copies in an empty partition and
// rolls them back after an upset of the oldest one, made as soon as the head turns valid.
TB_TEST(t_cmd_bound_insert, 701) {
  startTimed(env);
  setupPartition(env, 0, fa::kIpv4, positionsFrom(kPosLane0));
  env.apb.write(reg::kRangeLimit, 16);
  fillPartition(env);

  fa::Rule rule = place::ipv4Rule(40, 21, 0xc0a81230, 30);
  rule.sport_low = kRangeLow;
  rule.sport_high = kRangeHigh;
  rule.dport_low = kRangeLow;
  rule.dport_high = kRangeHigh;
  env.check(fa::expand_range(kRangeLow, kRangeHigh).size() == 4, "scenario: the port range should have 4 prefixes");
  fa::Model plan = env.reference.current();
  plan.execute(fa::cmd_insert(rule));
  const fa::InsertTrace& trace = plan.last_insert();
  env.progress("model: %s", traceText(trace).c_str());
  if (trace.status != fa::kDone || trace.where != fa::InsertWhere::kTcam || !trace.retried ||
      trace.copies != 4 || trace.total_moves) {
    env.abort("scenario: the rule should fail the full partition twice and take four TCAM entries");
  }

  place::KeyPool keys(env);
  fullLoad(env, keys, {rule});
  checkBound(env, "INSERT, two full searches and a TCAM spill", timeCommand(env, fa::cmd_insert(rule)), kInsertBound);
  checkBound(env, "DELETE of the TCAM rule", timeCommand(env, fa::cmd_delete(rule.number)), kWalkBound);

  // Roll back 64 copies in partition 1, with a TCAM rule over them for the keys. The partition
  // gathers destination bits 0 to 5 and the top five bits of both ports, so the 16 combinations
  // of four copies each spread over 36 gathered values and need no move.
  place::BankBackdoor backdoor;
  if (!backdoor.attach(env)) env.abort("no bank macro memory is visible to the testbench");
  Positions spread{};
  for (unsigned j = 0; j < 2; ++j) spread[j] = uint16_t(kPosLane0 + j);
  for (unsigned j = 0; j < 5; ++j) spread[2 + j] = uint16_t(kPosSport + 15 - j);
  for (unsigned j = 0; j < 5; ++j) spread[7 + j] = uint16_t(kPosSport + 31 - j);
  for (unsigned j = 0; j < 4; ++j) spread[12 + j] = uint16_t(kPosLane0 + 2 + j);
  setupPartition(env, 1, fa::kIpv4, spread);
  fa::Rule cover = place::ipv4Rule(10, 11, 0xc0a81200, 24);
  place::insert(env, cover);
  fa::Rule rolled = rule;
  rolled.number = 20;
  rolled.frame_len_low = 64;
  fa::Model trial = env.reference.current();
  trial.execute(fa::cmd_insert(rolled));
  fa::InsertTrace plain = trial.last_insert();
  bool spreadOut = plain.status == fa::kDone && plain.copy_addresses.size() == 64 && !plain.total_moves;
  for (const fa::CopyAddr& copy : plain.copy_addresses) spreadOut = spreadOut && !copy.tcam && (copy.addr >> 11) == 1;
  if (!spreadOut) {
    env.abort("scenario: rule %u should take 64 copies in partition 1 (%s)", rolled.number, traceText(plain).c_str());
  }
  unsigned head = plain.copy_addresses.back().addr;
  unsigned oldest = plain.copy_addresses.front().addr;
  keys.stop();
  place::BankBackdoor::Location headValid = place::locateSlotBit(env, backdoor, head, 297);
  upset::setUpsetBits(env, 2);
  std::vector<place::BankBackdoor::Location> targets = place::locateSlotUpset(env, backdoor, oldest, 31, 2);

  // Two flipped bits make the oldest copy uncorrectable, so the second check fails there
  fullLoad(env, keys, {rolled, cover});
  env.reference.current().arm_insert_upset(0, 31, true);
  quiet(env);
  env.host.push(fa::cmd_insert(rolled));
  uint64_t pushed = env.host.lastPushCycle();
  bool flipped = false;
  while (!env.dut().irq_o) {
    if (env.cycle() - pushed > kInsertBound) env.abort("the rolled-back insert never completed");
    if (!flipped && backdoor.read(headValid)) {
      for (const place::BankBackdoor::Location& target : targets) backdoor.flip(target);
      flipped = true;
    }
    env.tick();
  }
  uint64_t cycles = env.cycle() - pushed;
  env.host.drain();
  env.check(flipped, "the head copy never turned valid");
  env.check(env.host.history().back().status == fa::kEcc, "the insert should roll back with ECC");
  checkBound(env, "INSERT of 64 copies rolled back after its second check", cycles, kInsertBound);
  keys.stop();
  place::checkTables(env, "after the roll-back", {rolled.number, cover.number});
}

// DELETE and MODIFY_ACTION of a rule whose list holds 127 copies, the most a directory entry can
// count, built by raw writes across both banks of partition 0
TB_TEST(t_cmd_bound_walks, 702) {
  startTimed(env);
  setupPartition(env, 0, fa::kIpv4, positionsFrom(kPosLane0));
  const unsigned number = 50;
  std::vector<unsigned> addresses;
  for (unsigned i = 0; i < kMaxCopies; ++i) addresses.push_back(fa::slot_address(i % 2, 3 + i / 2, i % 4));

  std::vector<fa::Command> commands;
  for (unsigned i = 0; i < kMaxCopies; ++i) {
    fa::Slot image = ipv4Slot(number, 7, 0x0d000000u | i, 32, 0x0e000000u | i, 32);
    fa::SlotBits bits = fa::encode_slot(image.pack());
    for (unsigned word = 0; word < 3; ++word) {
      commands.push_back(fa::cmd_raw_slot_write(addresses[i], word, fa::slot_raw_word(bits, word)));
    }
    fa::Link link;
    link.prev_valid = i > 0;
    link.prev = i > 0 ? addresses[i - 1] : 0;
    link.next_valid = i + 1 < kMaxCopies;
    link.next = i + 1 < kMaxCopies ? addresses[i + 1] : 0;
    commands.push_back(fa::cmd_raw_link_write(addresses[i], false, link.pack()));
  }
  fa::DirEntry entry;
  entry.copies = kMaxCopies;
  entry.head = addresses[0];
  entry.used = true;
  commands.push_back(fa::cmd_raw_dir_write(number, entry.pack()));
  env.progress("building a list of %u copies with %zu raw writes", kMaxCopies, commands.size());
  env.reference.setSnapshots(false);
  loadCommands(env, commands);
  env.reference.setSnapshots(true);
  fa::EngineError error;
  std::vector<fa::CopyAddr> listed = env.reference.current().linked_copies(number, &error);
  if (listed.size() != kMaxCopies || error.met) env.abort("scenario: the model walks %zu copies", listed.size());

  // Keys that hit copies of the rule at full rate
  place::KeyPool keys(env);
  std::vector<fa::Key> pool;
  for (unsigned i = 0; i < kMaxCopies; i += 3) {
    fa::Key key = randomKey(env.rng(), fa::kIpv4);
    key.src = fa::Word128{0x0d000000u | i, 0};
    key.dst = fa::Word128{0x0e000000u | i, 0};
    pool.push_back(key);
  }
  for (unsigned i = 0; i < 32; ++i) pool.push_back(randomKey(env.rng(), fa::kIpv4));
  keys.set(pool);
  keys.start(KeyMode::kFull);

  checkBound(env, "MODIFY_ACTION of 127 copies", timeCommand(env, fa::cmd_modify_action(number, 9)), kWalkBound);
  checkBound(env, "DELETE of 127 copies", timeCommand(env, fa::cmd_delete(number)), kWalkBound);
  env.tick(200);
  keys.stop();
  place::checkTables(env, "after the delete", {number});
}

// Every other opcode once at full key load
TB_TEST(t_cmd_bound_other, 703) {
  startTimed(env);
  setupPartition(env, 0, fa::kIpv4, positionsFrom(kPosLane0));
  fa::Rule rule = place::ipv4Rule(30, 21, 0xc0a81230, 30);
  place::insert(env, rule);
  unsigned copy = env.reference.current().copies_of(rule.number).front().addr;
  place::KeyPool keys(env);
  fullLoad(env, keys, {rule});

  fa::Command unknown;
  unknown.opcode = 0x30;
  fa::PartCfg empty;
  empty.enable = true;
  struct Timed {
    fa::Command command;
    bool unordered;
  };
  std::vector<Timed> commands = {
      {fa::cmd_nop(), false},
      {fa::cmd_read_counter(rule.number, false), true},
      {fa::cmd_read_counter(rule.number, true), true},
      {fa::cmd_write_policer(5, false, 1u << 24, 2u << 24, 1000, 2000), false},
      {fa::cmd_read_policer(5), false},
      {fa::cmd_setup_partition(3, empty), false},
      {fa::cmd_write_action(40, action(true, 3)), false},
      {fa::cmd_write_default(fa::kIpv4, false, action(false, 4)), false},
      {fa::cmd_write_dscp_color(7, 2), false},
      {fa::cmd_raw_slot_read(copy, 2), false},
      {fa::cmd_raw_slot_write(fa::slot_address(5, 9, 1), 0, fa::Word128{0x1234, 0}), false},
      {fa::cmd_raw_tcam_read(3, 2), false},
      {fa::cmd_raw_tcam_write(3, 0, fa::Word128{0x55, 0}), false},
      {fa::cmd_raw_range_read(2), false},
      {fa::cmd_raw_range_write(15, fa::RangeCfg()), false},
      {fa::cmd_raw_dir_read(rule.number), false},
      {fa::cmd_raw_dir_write(77, 0), false},
      {fa::cmd_raw_cnt_write(12, 1, 64, false, false), true},
      {fa::cmd_read_action(21), false},
      {fa::cmd_raw_link_read(copy, false), false},
      {fa::cmd_raw_link_write(fa::slot_address(5, 9, 2), false, 0), false},
      {unknown, false},
  };
  uint64_t worst = 0;
  for (const Timed& timed : commands) {
    uint64_t cycles = timeCommand(env, timed.command, timed.unordered);
    env.progress("%s: %llu cycles", fa::opcode_name(timed.command.opcode), (unsigned long long)cycles);
    env.check(cycles <= kOtherBound, "%s took %llu cycles, above its bound of %llu",
              fa::opcode_name(timed.command.opcode), (unsigned long long)cycles, (unsigned long long)kOtherBound);
    worst = std::max(worst, cycles);
  }
  checkBound(env, "slowest of the other opcodes", worst, kOtherBound);
  keys.stop();
}

}  // namespace tb
