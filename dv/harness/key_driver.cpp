// Key stream driver

#include "key_driver.h"

#include "Vfa_acl_top.h"
#include "env.h"

namespace tb {

void KeyDriver::stop() {
  traffic_.mode = KeyMode::kIdle;
  budget_ = 0;
}

void KeyDriver::flush() {
  holding_ = false;
  backlog_ = 0;
  burstLeft_ = 0;
  gapLeft_ = 0;
}

void KeyDriver::clearStats() {
  accepted_ = 0;
  offeredCycles_ = 0;
  stallCycles_ = 0;
  arrivals_ = 0;
  waitedKeys_ = 0;
  stallList_.clear();
}

void KeyDriver::drive() {
  Vfa_acl_top& dut = env_.dut();
  bool active = traffic_.mode != KeyMode::kIdle && budget_ > 0 && source_;

  // Count arrivals of the offered load
  if (active && traffic_.mode == KeyMode::kBernoulli && env_.rng().chance(traffic_.load)) {
    ++backlog_;
    ++arrivals_;
  }

  if (!holding_ && active) {
    bool offer = false;
    switch (traffic_.mode) {
      case KeyMode::kFull:
        offer = true;
        break;
      case KeyMode::kBernoulli:
        offer = backlog_ > 0;
        break;
      case KeyMode::kGaps:
        if (gapLeft_ > 0) {
          --gapLeft_;
        } else {
          offer = true;
          if (burstLeft_ == 0) burstLeft_ = env_.rng().range(traffic_.burstMin, traffic_.burstMax);
        }
        break;
      case KeyMode::kIdle:
        break;
    }
    if (offer) {
      current_ = source_();
      currentBits_ = packKey(current_);
      holding_ = true;
      currentWaited_ = false;
    }
  }

  // Drive the port, with the key packed once when it is drawn
  dut.key_valid_i = holding_;
  const std::vector<uint32_t>& words = holding_ ? currentBits_.words() : idleBits_.words();
  for (unsigned i = 0; i < words.size(); ++i) dut.key_i[i] = words[i];
}

void KeyDriver::sample(uint64_t cycle) {
  Vfa_acl_top& dut = env_.dut();
  if (!dut.key_valid_i) return;
  ++offeredCycles_;
  if (!dut.key_ready_o) {
    ++stallCycles_;
    if (stallList_.size() < 100000) stallList_.push_back(cycle);
    currentWaited_ = true;
    return;
  }

  // Handshake
  KeyRecord record;
  record.id = nextId_++;
  record.key = current_;
  record.acceptCycle = cycle;
  env_.reference.onAccept(record);
  env_.results.expect(record);
  holding_ = false;
  ++accepted_;
  if (currentWaited_) ++waitedKeys_;
  if (backlog_ > 0) --backlog_;
  if (budget_ > 0 && --budget_ == 0) backlog_ = 0;
  if (traffic_.mode == KeyMode::kGaps && burstLeft_ > 0 && --burstLeft_ == 0) {
    gapLeft_ = env_.rng().range(traffic_.gapMin, traffic_.gapMax);
  }
}

}  // namespace tb
