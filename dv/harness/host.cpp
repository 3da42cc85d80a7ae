// Register map and command helper

#include "host.h"

#include "env.h"

namespace tb {

void Host::writeArgs(const fa::Command& command) {
  unsigned count = fa::uses_udf_args(command) ? fa::kCmdArgs : 15;
  for (unsigned i = 0; i < count; ++i) {
    if (argKnown_[i] && args_[i] == command.args[i]) continue;
    env_.apb.write(reg::argOffset(i), command.args[i]);
    args_[i] = command.args[i];
    argKnown_[i] = true;
  }
}

void Host::writeArg(unsigned index, uint32_t value) {
  env_.apb.write(reg::argOffset(index), value);
  args_[index] = value;
  argKnown_[index] = true;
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

  // Hand the model the words that CMD copies, stale ARG15 and ARG16 included
  for (unsigned i = 0; i < fa::kCmdArgs; ++i)
    if (argKnown_[i]) command.args[i] = args_[i];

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

void Host::setControl(bool enable, bool scrub, bool walk) {
  uint32_t value = (enable ? reg::kCtrlEnable : 0) | (scrub ? reg::kCtrlScrubEn : 0) |
                   (walk ? reg::kCtrlWalkEn : 0);
  env_.apb.write(reg::kCtrl, value);
}

EccRegisters Host::readEcc() {
  EccRegisters found;
  found.status = env_.apb.read(reg::kEccStatus);
  found.uncAddr = env_.apb.read(reg::kUncAddr);
  found.uncCount = env_.apb.read(reg::kUncCount);
  found.corAddr = env_.apb.read(reg::kCorAddr);
  found.corCount = env_.apb.read(reg::kCorCount);
  found.hardAddr = env_.apb.read(reg::kHardAddr);
  found.hardCount = env_.apb.read(reg::kHardCount);
  found.fixDrops = env_.apb.read(reg::kFixDrops);
  found.scrubStatus = env_.apb.read(reg::kScrubStatus);
  found.scrubPos = env_.apb.read(reg::kScrubPos);
  found.walkStatus = env_.apb.read(reg::kWalkStatus);
  return found;
}

void Host::clearEcc(bool uncorrectable, bool corrected) {
  uint32_t value = (uncorrectable ? reg::kEccUncValid : 0) | (corrected ? reg::kEccCorValid : 0);
  ApbResponse response = env_.apb.transfer(true, reg::kEccStatus, value);
  env_.check(!response.error, "ECC_STATUS write got PSLVERR");
  env_.reference.current().clear_ecc_status(uncorrectable, corrected);
}

unsigned Host::checkEcc(const fa::Model& model, const char* what, bool corRange) {
  EccRegisters seen = readEcc();
  unsigned differences = 0;
  auto compare = [&](const char* name, uint32_t found, uint32_t expected) {
    if (found == expected) return;
    ++differences;
    env_.fail("%s: %s is 0x%08x, expected 0x%08x", what, name, found, expected);
  };

  // A recorded address is compared only while its class is valid
  compare("ECC_STATUS", seen.status, model.ecc_status());
  if (model.uncorrectable_record().valid) compare("UNC_ADDR", seen.uncAddr & 0x1fff, model.unc_addr());
  compare("UNC_COUNT", seen.uncCount, model.unc_count());
  if (model.corrected_record().valid) compare("COR_ADDR", seen.corAddr & 0x1fff, model.cor_addr());
  if (!corRange) compare("COR_COUNT", seen.corCount, model.cor_count());
  compare("HARD_COUNT", seen.hardCount, model.hard_count());
  if (model.hard_count() != 0) compare("HARD_ADDR", seen.hardAddr, model.hard_addr());
  compare("FIX_DROPS", seen.fixDrops, model.fix_drops());
  return differences;
}

unsigned Host::checkReserved(const char* what, bool clear) {
  fa::Model& model = env_.reference.current();
  unsigned differences = 0;
  uint32_t count = env_.apb.read(reg::kRsvdCount);
  if (count != model.rsvd_count()) {
    ++differences;
    env_.fail("%s: RSVD_COUNT is %u, expected %u", what, count, model.rsvd_count());
  }
  bool expected = (model.irq_events() & fa::kIrqEventReservedKey) != 0;
  bool seen = (env_.apb.read(reg::kIrqStatus) & reg::kIrqReservedKey) != 0;
  if (seen != expected) {
    ++differences;
    env_.fail("%s: IRQ_STATUS.RESERVED_KEY is %u, expected %u", what, seen, expected);
  }
  if (clear) {
    env_.apb.write(reg::kIrqStatus, reg::kIrqReservedKey);
    model.clear_irq_events(fa::kIrqEventReservedKey);
  }
  return differences;
}

bool Host::checkCorCount(uint32_t low, uint32_t high, const char* what) {
  uint32_t seen = env_.apb.read(reg::kCorCount);
  bool within = seen >= low && seen <= high;
  env_.check(within, "%s: COR_COUNT is %u, expected %u to %u", what, seen, low, high);
  return within;
}

void Host::waitScrubPasses(unsigned passes, uint64_t cycleLimit) {
  uint64_t start = env_.cycle();
  uint32_t first = env_.apb.read(reg::kScrubStatus) >> 16;
  while ((((env_.apb.read(reg::kScrubStatus) >> 16) - first) & 0xffff) < passes) {
    if (env_.cycle() - start > cycleLimit) {
      env_.abort("SCRUB_STATUS.PASSES grew by less than %u in %llu cycles", passes,
                 (unsigned long long)cycleLimit);
    }
    env_.tick(64);
  }
}

void Host::waitWalkPasses(unsigned passes, uint64_t cycleLimit) {
  uint64_t start = env_.cycle();
  uint32_t first = env_.apb.read(reg::kWalkStatus) >> 16;
  while ((((env_.apb.read(reg::kWalkStatus) >> 16) - first) & 0xffff) < passes) {
    if (env_.cycle() - start > cycleLimit) {
      env_.abort("WALK_STATUS passes grew by less than %u in %llu cycles", passes,
                 (unsigned long long)cycleLimit);
    }
    env_.tick(256);
  }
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
      for (unsigned word = 0; word < (copy.tcam ? fa::kTcamWords : 3u); ++word) {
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
