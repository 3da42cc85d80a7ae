// Register map and command helper

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <optional>

#include "fa_model.h"

namespace tb {

class Env;

namespace reg {
constexpr uint16_t kId = 0x000;
constexpr uint16_t kCtrl = 0x004;
constexpr uint16_t kStatus = 0x008;
constexpr uint16_t kRangeLimit = 0x00C;
constexpr uint16_t kIrqStatus = 0x010;
constexpr uint16_t kIrqEnable = 0x014;
constexpr uint16_t kEccStatus = 0x018;
constexpr uint16_t kUncAddr = 0x01C;
constexpr uint16_t kUncCount = 0x020;
constexpr uint16_t kCmdCount = 0x024;
constexpr uint16_t kGuardCount = 0x028;
constexpr uint16_t kOvfCount = 0x02C;
constexpr uint16_t kScrubStatus = 0x030;
constexpr uint16_t kTcamOcc = 0x034;
constexpr uint16_t kCorAddr = 0x038;
constexpr uint16_t kCorCount = 0x03C;
constexpr uint16_t kBankOcc = 0x040;
constexpr uint16_t kPartCfg = 0x060;
constexpr uint16_t kHardAddr = 0x070;
constexpr uint16_t kHardCount = 0x074;
constexpr uint16_t kFixDrops = 0x078;
constexpr uint16_t kScrubPos = 0x07C;
constexpr uint16_t kPartPos = 0x080;
constexpr uint16_t kCmd = 0x100;
constexpr uint16_t kArg = 0x104;
constexpr uint16_t kCplHead = 0x140;
constexpr uint16_t kCplData = 0x144;
constexpr uint16_t kCplPop = 0x154;
constexpr uint16_t kWalkStatus = 0x158;
constexpr uint16_t kRsvdCount = 0x15C;
constexpr uint16_t kArgHigh = 0x160;
constexpr uint16_t kUdfCfg = 0x170;

// ARG0 to ARG14 follow CMD, ARG15 and ARG16 sit above RSVD_COUNT
inline uint16_t argOffset(unsigned i) { return uint16_t(i < 15 ? kArg + 4 * i : kArgHigh + 4 * (i - 15)); }
inline uint16_t udfCfgOffset(unsigned profile, unsigned chunk) { return uint16_t(kUdfCfg + 8 * profile + 4 * chunk); }

constexpr uint32_t kIdValue = 0x46410100;
constexpr uint32_t kCtrlEnable = 1u << 0;
constexpr uint32_t kCtrlScrubEn = 1u << 1;
constexpr uint32_t kCtrlWalkEn = 1u << 2;
constexpr uint32_t kStatusInitBusy = 1u << 0;
constexpr uint32_t kStatusEngineBusy = 1u << 1;
constexpr uint32_t kStatusCmdqFull = 1u << 2;
constexpr uint32_t kIrqCpl = 1u << 0;
constexpr uint32_t kIrqUncorrectable = 1u << 1;
constexpr uint32_t kIrqCmdOverflow = 1u << 2;
constexpr uint32_t kIrqInitDone = 1u << 3;
constexpr uint32_t kIrqCounterSat = 1u << 4;
constexpr uint32_t kIrqCorrected = 1u << 5;
constexpr uint32_t kIrqHardError = 1u << 6;
constexpr uint32_t kIrqReservedKey = 1u << 7;
constexpr uint32_t kIrqAll = 0xff;
constexpr uint32_t kEccUncValid = 1u << 0;
constexpr uint32_t kEccUncMore = 1u << 1;
constexpr uint32_t kEccCorValid = 1u << 8;
constexpr uint32_t kEccCorMore = 1u << 9;

inline unsigned uncSource(uint32_t status) { return (status >> 2) & 7; }
inline unsigned corSource(uint32_t status) { return (status >> 10) & 7; }

inline unsigned cmdqCount(uint32_t status) { return (status >> 8) & 0x1f; }
inline unsigned cplqCount(uint32_t status) { return (status >> 16) & 0x1f; }
}  // namespace reg

// ECC status, repair and walk registers, read together
struct EccRegisters {
  uint32_t status = 0;
  uint32_t uncAddr = 0;
  uint32_t uncCount = 0;
  uint32_t corAddr = 0;
  uint32_t corCount = 0;
  uint32_t hardAddr = 0;
  uint32_t hardCount = 0;
  uint32_t fixDrops = 0;
  uint32_t scrubStatus = 0;
  uint32_t scrubPos = 0;
  uint32_t walkStatus = 0;
};

class Host {
 public:
  explicit Host(Env& env) : env_(env) {}

  // ARG registers hold their values, so only changed ones are written
  void forgetArgs() { argKnown_.fill(false); }
  // After a reset every ARG register reads 0
  void assumeArgsReset() {
    args_.fill(0);
    argKnown_.fill(true);
  }

  // Write the ARG registers of a command without pushing it. ARG15 and ARG16 are written only
  // for a command that uses them, so a test can leave stale values there.
  void writeArgs(const fa::Command& command);
  // Write one ARG register and remember its value
  void writeArg(unsigned index, uint32_t value);
  // Push one command; false when the queue refused it with PSLVERR
  bool push(fa::Command command, bool expectFull = false);
  // Push a counter command while keys flow. The model does not compare its counts and
  // flags, and the returned number fetches the completion once it is popped.
  uint64_t pushUnordered(const fa::Command& command);
  bool unorderedDone(uint64_t number, fa::Completion* completion) const;
  // Cycle of the access phase of the last push
  uint64_t lastPushCycle() const { return lastPushCycle_; }
  // Read STATUS and pop every completion present, comparing each with the model
  unsigned poll();
  // Push, wait for the completion and return it
  fa::Completion run(const fa::Command& command);
  // Wait until every pushed command has completed
  void drain(uint64_t cycleLimit = 200000);
  // Drain, then compare BANK_OCC[0..7] and TCAM_OCC with the model; returns the differences
  unsigned checkOccupancy(const char* what);
  // Read back a rule's directory entry and every word of its copies; the completions are
  // compared with the model like any other
  void readBackRule(unsigned rule);

  uint32_t readStatus();

  // CTRL with its three enables
  void setControl(bool enable, bool scrub, bool walk);
  EccRegisters readEcc();
  // Write 1 to ECC_STATUS bit 0 (uncorrectable) and bit 8 (corrected), and clear the same
  // classes in the current model
  void clearEcc(bool uncorrectable, bool corrected);
  // Compare ECC_STATUS, UNC_*, COR_*, HARD_* and FIX_DROPS with a model's registers, COR_COUNT
  // only when corRange is false. Returns the number of differences.
  unsigned checkEcc(const fa::Model& model, const char* what, bool corRange = false);
  // Compare RSVD_COUNT and IRQ_STATUS.RESERVED_KEY with the model once every key has its result;
  // with clear set, the IRQ bit is cleared in the block and the model afterwards. Returns the
  // number of differences.
  unsigned checkReserved(const char* what, bool clear = false);
  // COR_COUNT between low and high, for corrected words that keys met before their fix landed
  bool checkCorCount(uint32_t low, uint32_t high, const char* what);
  // Wait until SCRUB_STATUS.PASSES, or WALK_STATUS's passes, has grown by the given number
  void waitScrubPasses(unsigned passes, uint64_t cycleLimit = 2000000);
  void waitWalkPasses(unsigned passes, uint64_t cycleLimit = 2000000);
  // Write CPL_POP until one is accepted and return the number refused
  unsigned popUntilTaken(unsigned attempts);
  const std::deque<fa::Completion>& history() const { return history_; }
  void clearHistory() {
    history_.clear();
    unordered_.clear();
  }
  uint64_t mismatches() const { return mismatches_; }

 private:
  fa::Completion popHead();
  bool pushCommand(fa::Command command, bool expectFull, bool unordered);

  Env& env_;
  std::array<uint32_t, fa::kCmdArgs> args_{};
  std::array<bool, fa::kCmdArgs> argKnown_{};
  uint64_t sequence_ = 0;
  uint64_t mismatches_ = 0;
  std::deque<fa::Completion> history_;
  uint64_t lastPushCycle_ = 0;
  // Completions of unordered pushes, by push number, empty until popped
  std::map<uint64_t, std::optional<fa::Completion>> unordered_;
};

}  // namespace tb
