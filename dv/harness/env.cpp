// Testbench environment

#include "env.h"

#include <cstdio>

#include "ram_fill.h"

#include "Vfa_acl_top.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace tb {

Env::Env(const std::string& test, uint64_t seed, int argc, char** argv)
    : apb(*this),
      keys(*this),
      results(*this),
      reference(*this),
      host(*this),
      test_(test),
      seed_(seed),
      rng_(seed * 0x9e3779b97f4a7c15ull + 1) {
  context_ = std::make_unique<VerilatedContext>();
  context_->commandArgs(argc, argv);
  context_->fatalOnError(false);

  // Start every flop and RAM bit from a value drawn from the seed
  context_->randReset(2);
  context_->randSeed(int(seed % 1000003) + 1);
  dut_ = std::make_unique<Vfa_acl_top>(context_.get(), "top");

  // Drop rst_ni after the first evaluation, so its falling edge resets the
  // synchronizer before any clock edge sees the random state
  dut_->clk_i = 0;
  dut_->rst_ni = 1;
  dut_->key_valid_i = 0;
  dut_->result_ready_i = 1;
  apb.driveIdle();
  dut_->eval();
  context_->timeInc(1);
  dut_->rst_ni = 0;
  dut_->eval();
}

Env::~Env() {
  dut_->final();
#if VM_COVERAGE
  if (!coverageFile_.empty()) context_->coveragep()->write(coverageFile_.c_str());
#endif
}

void Env::tick(unsigned count) {
  for (unsigned i = 0; i < count; ++i) {
    // Falling edge and the inputs for this cycle in one evaluation
    dut_->clk_i = 0;
    context_->timeInc(1);
    keys.drive();
    results.drive();
    dut_->eval();

    // Handshakes seen at this edge
    uint64_t now = cycle_;
    apbSample_.ready = dut_->apb_pready_o;
    apbSample_.error = dut_->apb_pslverr_o;
    apbSample_.data = dut_->apb_prdata_o;
    if (dut_->rst_ni) {
      results.sample(now);
      keys.sample(now);
    }

    dut_->clk_i = 1;
    context_->timeInc(1);
    dut_->eval();
    ++cycle_;
    if (cycleWatch_ && dut_->rst_ni) cycleWatch_(cycle_);

    if (context_->gotError()) {
      context_->gotError(false);
      abort("assertion failed in cycle %llu", (unsigned long long)now);
    }
    if (context_->gotFinish())
      abort("the design called $finish in cycle %llu", (unsigned long long)now);
    if (watchdog_ != 0 && cycle_ > watchdog_) {
      abort("watchdog expired in cycle %llu", (unsigned long long)cycle_);
    }
  }
}

void Env::assertReset() {
  dut_->rst_ni = 0;
  dut_->key_valid_i = 0;
  apb.driveIdle();
  dut_->eval();
  keys.stop();
  keys.flush();
  results.flush();
  reference.reset();
  host.forgetArgs();
  host.clearHistory();
}

void Env::releaseReset() {
  dut_->rst_ni = 1;
  dut_->eval();
}

void Env::reset(unsigned cycles) {
  assertReset();
  tick(cycles);
  releaseReset();
}

void Env::fillRams(bool random) {
  uint64_t seed = random ? rng_.next() | 1 : 0;
  unsigned filled = fillMacros(seed);
  if (filled == 0) abort("no memory macro registered for the fill");
  progress("%s contents written to %u memory macros", random ? "random" : "zero", filled);
}

void Env::waitInit() {
  uint64_t start = cycle_;
  apb.setWaitLimit(64);
  for (;;) {
    uint32_t status = apb.read(reg::kStatus);
    if (!(status & reg::kStatusInitBusy)) break;
    if (cycle_ - start > 40000)
      abort("STATUS.INIT_BUSY still set after %llu cycles", (unsigned long long)(cycle_ - start));
    tick(64);
  }
  progress("init done after %llu cycles", (unsigned long long)(cycle_ - start));
}

void Env::startUp(bool enable) {
  setWatchdog(5000000);
  reset(5);
  waitInit();
  if (enable) apb.write(reg::kCtrl, reg::kCtrlEnable);
}

void Env::report(const char* prefix, const char* format, va_list args) {
  char buffer[2048];
  std::vsnprintf(buffer, sizeof buffer, format, args);
  std::printf("%s %s seed %llu cycle %llu: %s\n", prefix, test_.c_str(), (unsigned long long)seed_,
              (unsigned long long)cycle_, buffer);
  std::fflush(stdout);
}

void Env::fail(const char* format, ...) {
  ++failures_;
  if (failures_ <= 20) {
    va_list args;
    va_start(args, format);
    report("ERROR", format, args);
    va_end(args);
  }
  if (failures_ == 200) throw TestAbort("too many failures");
}

void Env::abort(const char* format, ...) {
  ++failures_;
  va_list args;
  va_start(args, format);
  report("ERROR", format, args);
  va_end(args);
  throw TestAbort("aborted");
}

void Env::check(bool condition, const char* format, ...) {
  if (condition) return;
  ++failures_;
  if (failures_ <= 20) {
    va_list args;
    va_start(args, format);
    report("ERROR", format, args);
    va_end(args);
  }
  if (failures_ == 200) throw TestAbort("too many failures");
}

void Env::progress(const char* format, ...) {
  va_list args;
  va_start(args, format);
  report("INFO", format, args);
  va_end(args);
}

void Env::finish() {
  keys.stop();
  results.forceReady(1);
  uint64_t start = cycle_;
  while (results.outstanding() > 0 || keys.busy()) {
    if (cycle_ - start > 20000) {
      abort("%zu results missing at the end", results.outstanding());
    }
    tick();
  }
  host.drain();
  tick(2 * kLatency);
  results.forceReady(-1);
}

}  // namespace tb
