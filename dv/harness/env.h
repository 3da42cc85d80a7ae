// Testbench environment

#pragma once

#include <cstdarg>
#include <cstdint>
#include <functional>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>

#include "apb_driver.h"
#include "fields.h"
#include "host.h"
#include "key_driver.h"
#include "reference.h"
#include "result_monitor.h"

class Vfa_acl_top;
class VerilatedContext;

namespace tb {

// Thrown to end a test early, after the cause was reported
struct TestAbort : std::runtime_error {
  using std::runtime_error::runtime_error;
};

class Rng {
 public:
  explicit Rng(uint64_t seed) : engine_(seed) {}
  uint64_t next() { return engine_(); }
  uint32_t below(uint32_t bound) { return bound ? uint32_t(engine_() % bound) : 0; }
  uint32_t range(uint32_t low, uint32_t high) { return low + below(high - low + 1); }
  bool chance(double probability) {
    return std::uniform_real_distribution<double>(0.0, 1.0)(engine_) < probability;
  }

 private:
  std::mt19937_64 engine_;
};

struct ApbSample {
  bool ready = false;
  bool error = false;
  uint32_t data = 0;
};

class Env {
 public:
  Env(const std::string& test, uint64_t seed, int argc, char** argv);
  ~Env();

  Vfa_acl_top& dut() { return *dut_; }
  uint64_t cycle() const { return cycle_; }
  const std::string& test() const { return test_; }
  uint64_t seed() const { return seed_; }
  Rng& rng() { return rng_; }

  void tick(unsigned count = 1);
  // Called after each rising edge with the number of the cycle that begins, for checks that
  // must see every cycle while a test waits on an APB transfer
  void setCycleWatch(std::function<void(uint64_t)> watch) { cycleWatch_ = std::move(watch); }
  const ApbSample& apbSample() const { return apbSample_; }

  // Hold rst_ni low for some cycles, then release it
  void assertReset();
  void releaseReset();
  void reset(unsigned cycles = 5);
  void startUp(bool enable = true);
  // Overwrite every memory macro with bits drawn from the seed, or with zeros. The design
  // starts from random flops and memories drawn from the test seed; call this while rst_ni is
  // low to give the initialization other contents to start from.
  void fillRams(bool random);
  void waitInit();

  void setWatchdog(uint64_t cycles) { watchdog_ = cycle_ + cycles; }
  void setCoverageFile(const std::string& path) { coverageFile_ = path; }

  // Let every key return and every command complete
  void finish();

  void fail(const char* format, ...) __attribute__((format(printf, 2, 3)));
  [[noreturn]] void abort(const char* format, ...) __attribute__((format(printf, 2, 3)));
  void check(bool condition, const char* format, ...) __attribute__((format(printf, 3, 4)));
  void progress(const char* format, ...) __attribute__((format(printf, 2, 3)));
  unsigned failures() const { return failures_; }

  ApbDriver apb;
  KeyDriver keys;
  ResultMonitor results;
  Reference reference;
  Host host;

 private:
  void report(const char* prefix, const char* format, va_list args);

  std::string test_;
  uint64_t seed_;
  Rng rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vfa_acl_top> dut_;
  uint64_t cycle_ = 0;
  uint64_t watchdog_ = 0;
  ApbSample apbSample_;
  unsigned failures_ = 0;
  std::string coverageFile_;
  std::function<void(uint64_t)> cycleWatch_;
};

}  // namespace tb
