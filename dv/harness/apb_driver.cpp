// APB4 requester

#include "apb_driver.h"

#include "Vfa_acl_top.h"
#include "env.h"

namespace tb {

void ApbDriver::driveIdle() {
  Vfa_acl_top& dut = env_.dut();
  dut.apb_psel_i = 0;
  dut.apb_penable_i = 0;
  dut.apb_pwrite_i = 0;
  dut.apb_paddr_i = 0;
  dut.apb_pwdata_i = 0;
  dut.apb_pstrb_i = 0;
  dut.apb_pprot_i = 0;
}

ApbResponse ApbDriver::transfer(bool write, uint16_t address, uint32_t data, uint8_t strobe) {
  Vfa_acl_top& dut = env_.dut();
  ApbResponse response;

  // Setup phase
  dut.apb_psel_i = 1;
  dut.apb_penable_i = 0;
  dut.apb_pwrite_i = write;
  dut.apb_paddr_i = address & 0xfff;
  dut.apb_pwdata_i = write ? data : 0;
  dut.apb_pstrb_i = write ? (strobe & 0xf) : 0;
  dut.apb_pprot_i = protection_;
  env_.tick();

  // Access phase until PREADY
  dut.apb_penable_i = 1;
  for (;;) {
    env_.tick();
    const ApbSample& sample = env_.apbSample();
    if (sample.ready) {
      response.data = sample.data;
      response.error = sample.error;
      response.cycle = env_.cycle() - 1;
      break;
    }
    if (++response.waitCycles > waitLimit_) {
      env_.abort("APB %s at 0x%03x waited %u cycles for PREADY", write ? "write" : "read", address,
                 response.waitCycles);
    }
  }

  driveIdle();
  if (write && !response.error && (address & 0xffc) == reg::kRangeLimit && (strobe & 1)) {
    env_.reference.onRangeLimit(data & 0x1f);
  }
  return response;
}

uint32_t ApbDriver::read(uint16_t address) {
  ApbResponse response = transfer(false, address, 0);
  env_.check(!response.error, "read of 0x%03x got PSLVERR", address);
  return response.data;
}

void ApbDriver::write(uint16_t address, uint32_t data, uint8_t strobe) {
  ApbResponse response = transfer(true, address, data, strobe);
  env_.check(!response.error, "write of 0x%08x to 0x%03x got PSLVERR", data, address);
}

ApbResponse ApbDriver::readError(uint16_t address) {
  ApbResponse response = transfer(false, address, 0);
  env_.check(response.error, "read of 0x%03x did not get PSLVERR", address);
  return response;
}

void ApbDriver::writeError(uint16_t address, uint32_t data, uint8_t strobe) {
  ApbResponse response = transfer(true, address, data, strobe);
  env_.check(response.error, "write of 0x%08x to 0x%03x did not get PSLVERR", data, address);
}

}  // namespace tb
