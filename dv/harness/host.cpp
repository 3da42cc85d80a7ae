// Register map and command helper

#include "host.h"

#include "env.h"

namespace tb {

void Host::writeArgs(const fa::Command& command) {
  for (unsigned i = 0; i < fa::kCmdArgs; ++i) {
    if (argsKnown_ && args_[i] == command.args[i]) continue;
    env_.apb.write(uint16_t(reg::kArg + 4 * i), command.args[i]);
    args_[i] = command.args[i];
  }
  argsKnown_ = true;
}

bool Host::push(fa::Command command, bool expectFull) {
  return pushCommand(command, expectFull, false);
}

uint64_t Host::pushUnordered(const fa::Command& command) {
  uint64_t number = env_.reference.pushed();
  pushCommand(command, false, true);
  return number;
}

bool Host::unorderedDone(uint64_t number, fa::Completion* completion) const {
  auto found = unordered_.find(number);
  if (found == unordered_.end() || !found->second) return false;
  *completion = *found->second;
  return true;
}

bool Host::pushCommand(fa::Command command, bool expectFull, bool unordered) {
  command.tag = unsigned(sequence_ & 0xff);
  writeArgs(command);

  // Push through CMD
  uint32_t cmdWord = (command.opcode & 0xff) | ((command.tag & 0xff) << 8);
  ApbResponse response = env_.apb.transfer(true, reg::kCmd, cmdWord);
  if (response.error) {
    env_.check(expectFull, "push of %s tag %u refused with PSLVERR",
               fa::opcode_name(command.opcode), command.tag);
    return false;
  }
  env_.check(!expectFull, "push of %s tag %u on a full queue was taken",
             fa::opcode_name(command.opcode), command.tag);
  if (unordered) unordered_[env_.reference.pushed()].reset();
  env_.reference.onPush(command, response.cycle, unordered);
  lastPushCycle_ = response.cycle;
  ++sequence_;
  return true;
}

uint32_t Host::readStatus() {
  ApbResponse response = env_.apb.transfer(false, reg::kStatus, 0);
  env_.check(!response.error, "STATUS read got PSLVERR");
  env_.reference.onCompletedCount(env_.reference.popped() + reg::cplqCount(response.data),
                                  response.cycle);
  return response.data;
}

fa::Completion Host::popHead() {
  fa::Completion seen;
  uint32_t head = env_.apb.read(reg::kCplHead);
  env_.check(head >> 31, "CPL_HEAD not valid with CPLQ_COUNT above zero (0x%08x)", head);
  seen.opcode = head & 0xff;
  seen.tag = (head >> 8) & 0xff;
  seen.status = (head >> 16) & 0xf;
  seen.sat_packets = (head >> 20) & 1;
  seen.sat_bytes = (head >> 21) & 1;
  seen.uncorrectable = (head >> 22) & 1;
  seen.corrected = (head >> 23) & 1;
  for (unsigned i = 0; i < 4; ++i) seen.data[i] = env_.apb.read(uint16_t(reg::kCplData + 4 * i));
  env_.apb.write(reg::kCplPop, 1);

  uint64_t number = env_.reference.popped();
  auto unordered = unordered_.find(number);
  if (unordered != unordered_.end()) unordered->second = seen;

  fa::Completion expected;
  if (!env_.reference.onCompletion(seen, &expected)) {
    ++mismatches_;
    env_.fail("completion: expected %s, seen %s", fa::to_string(expected).c_str(),
              fa::to_string(seen).c_str());
  }
  history_.push_back(seen);
  if (history_.size() > 256) history_.pop_front();
  return seen;
}

unsigned Host::popUntilTaken(unsigned attempts) {
  for (unsigned refused = 0; refused < attempts; ++refused) {
    ApbResponse response = env_.apb.transfer(true, reg::kCplPop, 1);
    if (response.error) continue;

    env_.reference.dropCompletion();
    return refused;
  }
  env_.abort("CPL_POP refused %u times after a push", attempts);
}

unsigned Host::poll() {
  uint32_t status = readStatus();
  unsigned count = reg::cplqCount(status);
  for (unsigned i = 0; i < count; ++i) popHead();
  env_.reference.prune(env_.results.oldestCompletedBefore(), env_.results.oldestAccept());
  return count;
}

fa::Completion Host::run(const fa::Command& command) {
  push(command);
  drain();
  return history_.back();
}

unsigned Host::checkOccupancy(const char* what) {
  drain();
  const fa::Model& model = env_.reference.current();
  unsigned differences = 0;
  for (unsigned bank = 0; bank < fa::kNumBanks; ++bank) {
    uint32_t seen = env_.apb.read(uint16_t(reg::kBankOcc + 4 * bank));
    if (seen == model.bank_occupancy(bank)) continue;
    ++differences;
    env_.fail("%s: BANK_OCC[%u] is %u, expected %u", what, bank, seen, model.bank_occupancy(bank));
  }
  uint32_t seen = env_.apb.read(reg::kTcamOcc);
  if (seen != model.tcam_occupancy()) {
    ++differences;
    env_.fail("%s: TCAM_OCC is %u, expected %u", what, seen, model.tcam_occupancy());
  }
  return differences;
}

void Host::readBackRule(unsigned rule) {
  const fa::Model& model = env_.reference.current();
  std::vector<fa::CopyAddr> copies = model.copies_of(rule);
  unsigned halves = fa::DirEntry::unpack(model.directory(rule)).profile == fa::kIpv6 ? 2 : 1;
  push(fa::cmd_raw_dir_read(rule));
  for (const fa::CopyAddr& copy : copies) {
    for (unsigned half = 0; half < halves; ++half) {
      for (unsigned word = 0; word < (copy.tcam ? 4u : 3u); ++word) {
        while (env_.reference.pushed() - env_.reference.popped() >= 12) poll();
        push(copy.tcam ? fa::cmd_raw_tcam_read(copy.addr + half, word)
                       : fa::cmd_raw_slot_read(copy.addr + half, word));
      }
    }
  }
  drain();
}

void Host::drain(uint64_t cycleLimit) {
  uint64_t start = env_.cycle();
  while (env_.reference.popped() < env_.reference.pushed()) {
    if (env_.cycle() - start > cycleLimit) {
      env_.abort("%llu commands still outstanding after %llu cycles",
                 (unsigned long long)(env_.reference.pushed() - env_.reference.popped()),
                 (unsigned long long)cycleLimit);
    }
    if (poll() == 0) env_.tick(4);
  }
}

}  // namespace tb
