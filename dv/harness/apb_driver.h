// APB4 requester

#pragma once

#include <cstdint>

namespace tb {

class Env;

struct ApbResponse {
  uint32_t data = 0;
  bool error = false;
  unsigned waitCycles = 0;
  uint64_t cycle = 0;
};

class ApbDriver {
 public:
  explicit ApbDriver(Env& env) : env_(env) {}

  // One transfer of a setup and an access phase. The bus is left idle after it,
  // so a call straight after another is back to back.
  ApbResponse transfer(bool write, uint16_t address, uint32_t data, uint8_t strobe = 0xf);

  uint32_t read(uint16_t address);
  void write(uint16_t address, uint32_t data, uint8_t strobe = 0xf);

  // Access that must end with PSLVERR set
  ApbResponse readError(uint16_t address);
  void writeError(uint16_t address, uint32_t data, uint8_t strobe = 0xf);

  void setWaitLimit(unsigned cycles) { waitLimit_ = cycles; }
  void setProtection(uint8_t protection) { protection_ = protection & 7; }

  // Inputs for the cycle being set up
  void driveIdle();

 private:
  Env& env_;
  unsigned waitLimit_ = 64;
  uint8_t protection_ = 0;
};

}  // namespace tb
