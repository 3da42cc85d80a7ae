// Reset and register tests

#include "Vfa_acl_top.h"
#include "common.h"
#include "fa_acl_regs.h"

namespace tb {
namespace {

// Outputs that must stay low while the block is in reset
void checkQuietInReset(Env& env, unsigned cycles) {
  for (unsigned i = 0; i < cycles; ++i) {
    Vfa_acl_top& dut = env.dut();
    env.check(!dut.key_ready_o && !dut.result_valid_o && !dut.irq_o && !dut.apb_pready_o &&
                  !dut.apb_pslverr_o && dut.apb_prdata_o == 0,
              "outputs active in reset: key_ready %u result_valid %u irq %u pready %u pslverr %u "
              "prdata 0x%08x",
              dut.key_ready_o, dut.result_valid_o, dut.irq_o, dut.apb_pready_o, dut.apb_pslverr_o,
              dut.apb_prdata_o);
    env.tick();
  }
}

// Release rst_ni and start a transfer whose setup phase is the given cycle after it
ApbResponse accessAfterRelease(Env& env, unsigned cycle, bool write, uint16_t address,
                               uint32_t data) {
  env.assertReset();
  checkQuietInReset(env, 6);
  env.releaseReset();
  env.tick(cycle);
  ApbResponse response = env.apb.transfer(write, address, data);
  env.check(!response.error, "%s of 0x%03x in cycle %u after reset got PSLVERR",
            write ? "write" : "read", address, cycle);
  env.progress("%s of 0x%03x set up in cycle %u after reset: %u wait cycles",
               write ? "write" : "read", address, cycle, response.waitCycles);
  return response;
}

struct RegisterValue {
  uint16_t address;
  uint32_t value;
};

}  // namespace

TB_TEST(t_reset, 114) {
  env.startUp();
  GeneratedSet generated = generateSet(env, fa::RuleStyle::kFirewall, 150, 14);
  installRules(env, generated.set.rules, generated.parts, generated.set.actions);
  auto generator = std::make_shared<fa::KeyGenerator>(1414);
  const std::vector<fa::Rule>& rules = generated.set.rules;
  env.keys.setSource([generator, &rules]() { return generator->draw(rules, 0.7); });

  // Reset in the middle of keys, backpressure and queued commands
  KeyTraffic full;
  full.mode = KeyMode::kFull;
  ReadyPattern ready;
  ready.mode = ReadyMode::kRandom;
  env.results.setReady(ready);
  env.keys.setTraffic(full);
  env.keys.setBudget(1000000);
  for (unsigned i = 0; i < 10; ++i) env.host.push(randomCommand(env, actionsOf(rules)));
  env.tick(137);
  env.progress("reset with %zu keys in flight and %llu commands outstanding",
               env.results.outstanding(),
               (unsigned long long)(env.reference.pushed() - env.reference.popped()));
  env.assertReset();
  checkQuietInReset(env, 12);
  env.results.setReady(ReadyPattern());

  // Accesses in each of the first three cycles after the release
  ApbResponse status = accessAfterRelease(env, 0, false, reg::kStatus, 0);
  env.check(status.data == reg::kStatusInitBusy,
            "STATUS 0x%08x in the first cycle, expected 0x%08x", status.data, reg::kStatusInitBusy);
  ApbResponse id = accessAfterRelease(env, 1, false, reg::kId, 0);
  env.check(id.data == reg::kIdValue, "ID 0x%08x in the second cycle", id.data);
  accessAfterRelease(env, 2, true, reg::kArg + 4 * 3, 0x5a5a1234);
  env.check(env.apb.read(reg::kArg + 4 * 3) == 0x5a5a1234, "ARG3 written in the third cycle");
  accessAfterRelease(env, 1, true, reg::kIrqEnable, 0x1);
  env.check(env.apb.read(reg::kIrqEnable) == 0x1, "IRQ_ENABLE written in the second cycle");
  accessAfterRelease(env, 0, true, reg::kCtrl, reg::kCtrlEnable);
  env.check(env.apb.read(reg::kCtrl) == reg::kCtrlEnable, "CTRL written in the first cycle");

  // A push in the first cycle completes once init ends
  env.assertReset();
  checkQuietInReset(env, 4);
  env.releaseReset();
  env.host.assumeArgsReset();
  env.host.push(fa::cmd_nop());
  uint32_t during = env.host.readStatus();
  env.check(during & reg::kStatusInitBusy, "STATUS.INIT_BUSY clear right after reset");
  env.waitInit();
  env.host.drain();
  env.check(env.host.history().size() == 1 && env.host.history().back().opcode == fa::kOpNop &&
                env.host.history().back().status == fa::kDone,
            "the NOP pushed in the first cycle did not complete");

  // The block works again from a new program
  env.apb.write(reg::kCtrl, reg::kCtrlEnable);
  installRules(env, generated.set.rules, generated.parts, generated.set.actions);
  env.keys.setTraffic(full);
  env.keys.setBudget(3000);
  env.results.setReady(ready);
  commandStream(env, actionsOf(rules), 4);
  waitResults(env);
  env.results.setReady(ReadyPattern());
  env.progress("%llu results checked after the resets", (unsigned long long)env.results.checked());
}

TB_TEST(t_apb, 115) {
  env.startUp(false);

  // Reset values
  std::vector<RegisterValue> resets = {{reg::kId, reg::kIdValue},
                                       {reg::kCtrl, 0},
                                       {reg::kStatus, 0},
                                       {reg::kRangeLimit, 8},
                                       {reg::kIrqStatus, reg::kIrqInitDone},
                                       {reg::kIrqEnable, 0},
                                       {reg::kEccStatus, 0},
                                       {reg::kUncAddr, 0},
                                       {reg::kUncCount, 0},
                                       {reg::kCmdCount, 0},
                                       {reg::kGuardCount, 0},
                                       {reg::kOvfCount, 0},
                                       {reg::kScrubStatus, 0},
                                       {reg::kTcamOcc, 0},
                                       {reg::kCorAddr, 0},
                                       {reg::kCorCount, 0},
                                       {reg::kHardAddr, 0},
                                       {reg::kHardCount, 0},
                                       {reg::kFixDrops, 0},
                                       {reg::kScrubPos, 0},
                                       {reg::kWalkStatus, 0},
                                       {reg::kRsvdCount, 0},
                                       {reg::kCplHead, 0},
                                       {reg::kCmd, 0},
                                       {reg::kCplPop, 0}};
  for (unsigned i = 0; i < 8; ++i) resets.push_back({uint16_t(reg::kBankOcc + 4 * i), 0});
  for (unsigned i = 0; i < 4; ++i) resets.push_back({uint16_t(reg::kPartCfg + 4 * i), 0});
  for (unsigned i = 0; i < 32; ++i) resets.push_back({uint16_t(reg::kPartPos + 4 * i), 0});
  for (unsigned i = 0; i < fa::kCmdArgs; ++i) resets.push_back({reg::argOffset(i), 0});
  for (unsigned p = 0; p < fa::kNumProfiles; ++p) {
    for (unsigned c = 0; c < fa::kUdfChunks; ++c) resets.push_back({reg::udfCfgOffset(p, c), 0});
  }
  for (unsigned i = 0; i < 4; ++i) resets.push_back({uint16_t(reg::kCplData + 4 * i), 0});
  for (const RegisterValue& item : resets) {
    uint32_t value = env.apb.read(item.address);
    env.check(value == item.value, "register 0x%03x reads 0x%08x after init, expected 0x%08x",
              item.address, value, item.value);
  }
  env.progress("%zu reset values checked", resets.size());

  // Writes to read-only registers
  const uint16_t readOnly[] = {reg::kId,           reg::kStatus,      reg::kUncAddr,
                               reg::kUncCount,     reg::kCmdCount,    reg::kGuardCount,
                               reg::kOvfCount,     reg::kScrubStatus, reg::kTcamOcc,
                               reg::kBankOcc + 12, reg::kPartCfg + 4, reg::kPartPos + 0x4c,
                               reg::kCplHead,      reg::kCplData + 8, reg::kCorAddr,
                               reg::kCorCount,     reg::kHardAddr,    reg::kHardCount,
                               reg::kFixDrops,     reg::kScrubPos,    reg::kWalkStatus,
                               reg::kRsvdCount,    reg::kUdfCfg,      reg::kUdfCfg + 0x14};
  for (uint16_t address : readOnly) {
    uint32_t before = env.apb.read(address);
    env.apb.writeError(address, 0xffffffff);
    env.check(env.apb.read(address) == before, "write to read-only 0x%03x changed it", address);
  }

  // Unmapped offsets
  const uint16_t unmapped[] = {0x168, 0x16c, 0x188, 0x18c, 0x1fc, 0x200, 0x7fc, 0xffc};
  for (uint16_t address : unmapped) {
    ApbResponse response = env.apb.readError(address);
    env.check(response.data == 0, "unmapped read of 0x%03x returned 0x%08x", address,
              response.data);
    env.apb.writeError(address, 0x12345678);
  }

  // Compare the register header with the register map
  struct HeaderValue {
    const char* name;
    uint32_t header;
    uint32_t map;
  };
  std::vector<HeaderValue> header = {{"FA_ACL_RSVD_COUNT", FA_ACL_RSVD_COUNT, reg::kRsvdCount},
                                     {"FA_ACL_NUM_ARGS", FA_ACL_NUM_ARGS, fa::kCmdArgs},
                                     {"FA_ACL_MAX_POSITION", FA_ACL_MAX_POSITION, fa::kGatherSpaceW - 1},
                                     {"FA_ACL_OPC_SETUP_UDF", FA_ACL_OPC_SETUP_UDF, fa::kOpSetupUdf},
                                     {"FA_ACL_UDF_CFG_ENABLE_MASK", FA_ACL_UDF_CFG_ENABLE_MASK, 0x00000001},
                                     {"FA_ACL_UDF_CFG_ANCHOR_MASK", FA_ACL_UDF_CFG_ANCHOR_MASK, 0x00000002},
                                     {"FA_ACL_UDF_CFG_OFFSET_MASK", FA_ACL_UDF_CFG_OFFSET_MASK, 0x00003F00},
                                     {"FA_ACL_INS_UDF_VALID_MASK", FA_ACL_INS_UDF_VALID_MASK, 0x20000000},
                                     {"FA_ACL_INS_ARG_UDF_VALUE", FA_ACL_INS_ARG_UDF_VALUE, 15},
                                     {"FA_ACL_INS_ARG_UDF_MASK", FA_ACL_INS_ARG_UDF_MASK, 16},
                                     {"FA_ACL_SETUP_UDF_PROFILE_MASK", FA_ACL_SETUP_UDF_PROFILE_MASK, 0x00000003},
                                     {"FA_ACL_SETUP_UDF_CHUNK_MASK", FA_ACL_SETUP_UDF_CHUNK_MASK, 0x00000010},
                                     {"FA_ACL_SETUP_UDF_ENABLE_MASK", FA_ACL_SETUP_UDF_ENABLE_MASK, 0x00000100},
                                     {"FA_ACL_SETUP_UDF_ANCHOR_MASK", FA_ACL_SETUP_UDF_ANCHOR_MASK, 0x00000200},
                                     {"FA_ACL_SETUP_UDF_OFFSET_MASK", FA_ACL_SETUP_UDF_OFFSET_MASK, 0x003F0000},
                                     {"FA_ACL_RAW_TCAM_WORD_MASK", FA_ACL_RAW_TCAM_WORD_MASK, 0x00070000}};
  for (unsigned i = 0; i < fa::kCmdArgs; ++i) header.push_back({"FA_ACL_ARG(i)", FA_ACL_ARG(i), reg::argOffset(i)});
  for (unsigned p = 0; p < fa::kNumProfiles; ++p) {
    for (unsigned c = 0; c < fa::kUdfChunks; ++c)
      header.push_back({"FA_ACL_UDF_CFG(p, c)", FA_ACL_UDF_CFG(p, c), reg::udfCfgOffset(p, c)});
  }
  for (const HeaderValue& item : header) {
    env.check(item.header == item.map, "%s is 0x%08x in the register header, 0x%08x in the register map", item.name,
              item.header, item.map);
  }
  env.progress("%zu register header values checked", header.size());

  // Byte strobes, ignored bits and RANGE_LIMIT bounds
  env.apb.write(reg::kArg + 28, 0x11223344);
  env.apb.write(reg::kArg + 28, 0xaabbccdd, 0x5);
  env.check(env.apb.read(reg::kArg + 28) == 0x11bb33dd, "PSTRB 0101 on ARG7");
  env.apb.write(reg::kArgHigh, 0x11223344);
  env.apb.write(reg::kArgHigh, 0xaabbccdd, 0xa);
  env.check(env.apb.read(reg::kArgHigh) == 0xaa22cc44, "PSTRB 1010 on ARG15");
  env.apb.write(reg::kArgHigh + 4, 0x89abcdef);
  env.check(env.apb.read(reg::kArgHigh + 4) == 0x89abcdef, "ARG16 write");
  env.check(env.apb.read(reg::kArg + 4 * 14) == 0, "ARG14 untouched by ARG15 and ARG16");
  env.host.forgetArgs();
  env.apb.write(reg::kCtrl, 0x3, 0x0);
  env.check(env.apb.read(reg::kCtrl) == 0, "CTRL written with no byte strobe");
  env.apb.write(reg::kIrqEnable, 0xffffffff);
  env.check(env.apb.read(reg::kIrqEnable) == reg::kIrqAll, "IRQ_ENABLE keeps bits above 7");
  env.apb.write(reg::kIrqEnable, 0);
  env.apb.writeError(reg::kRangeLimit, 0);
  env.apb.writeError(reg::kRangeLimit, 17);
  env.check(env.apb.read(reg::kRangeLimit) == 8, "RANGE_LIMIT changed by refused writes");
  env.apb.write(reg::kRangeLimit, 0, 0xe);
  env.apb.write(reg::kRangeLimit, 16);
  env.check(env.apb.read(reg::kRangeLimit) == 16, "RANGE_LIMIT write of 16");
  env.apb.write(reg::kRangeLimit, 0xffffffe1);
  env.check(env.apb.read(reg::kRangeLimit) == 1, "RANGE_LIMIT write of 1 with high bits set");

  // Clearing IRQ_STATUS and an empty completion queue
  env.apb.write(reg::kIrqStatus, 0x1);
  env.check(env.apb.read(reg::kIrqStatus) == reg::kIrqInitDone, "IRQ_STATUS bit 0 write");
  env.apb.write(reg::kIrqStatus, reg::kIrqInitDone);
  env.check(env.apb.read(reg::kIrqStatus) == 0, "IRQ_STATUS.INIT_DONE not cleared");
  env.apb.writeError(reg::kCplPop, 1);

  // Interrupt on a completion
  env.apb.write(reg::kIrqEnable, reg::kIrqCpl);
  env.check(!env.dut().irq_o, "irq_o high with nothing pending");
  env.host.push(fa::cmd_nop());
  env.tick(40);
  env.check(env.dut().irq_o, "irq_o low with a completion waiting");
  env.host.drain();
  env.tick(2);
  env.check(!env.dut().irq_o, "irq_o high after the completion was popped");
  env.apb.write(reg::kIrqEnable, 0);

  // Fill the completion queue, then the command queue, then overflow
  for (unsigned i = 0; i < 2 * kQueueDepth; ++i) {
    env.host.push(fa::cmd_nop());
    if (i == kQueueDepth - 1) env.tick(100);
  }
  env.tick(100);
  uint32_t status = env.apb.read(reg::kStatus);
  env.check((status & reg::kStatusCmdqFull) && reg::cmdqCount(status) == kQueueDepth &&
                reg::cplqCount(status) == kQueueDepth,
            "STATUS 0x%08x with both queues full", status);
  env.host.push(fa::cmd_nop(), true);
  env.check(env.apb.read(reg::kOvfCount) == 1, "OVF_COUNT after a refused push");
  env.check(env.apb.read(reg::kIrqStatus) & reg::kIrqCmdOverflow, "IRQ_STATUS.CMD_OVERFLOW");
  env.host.drain();
  env.progress("full queues drained");

  // Back-to-back pushes while the engine pops
  for (unsigned i = 0; i < 12; ++i) {
    fa::Action next = action(i % 2, i + 1, i + 2);
    env.host.push(fa::cmd_write_action(300 + i, next));
  }
  for (unsigned i = 0; i < 12; ++i) env.host.push(fa::cmd_read_action(300 + i));
  env.host.drain();
  for (unsigned i = 0; i < 14; ++i) env.host.push(fa::cmd_nop());
  env.host.drain();

  // Pops racing the posting of a completion never lose it
  for (unsigned i = 0; i < 8; ++i) {
    env.host.push(fa::cmd_nop());
    unsigned refused = env.host.popUntilTaken(200);
    env.check(reg::cplqCount(env.apb.read(reg::kStatus)) == 0, "completion left after its pop");
    if (i == 0) env.progress("CPL_POP refused %u times before the completion was posted", refused);
  }

  // Configuration and occupancy readback
  fa::PartCfg config = partition(fa::kIpv6, positionsFrom(200));
  runDone(env, fa::cmd_setup_partition(2, config));
  env.host.push(fa::cmd_raw_slot_write(fa::slot_address(4, 17, 2), 2, word128(0, 2ull << 40)));
  fa::TcamEntry entry;
  entry.state = fa::kValid;
  writeTcam(env, 33, entry);
  env.host.drain();
  const fa::Model& model = env.reference.current();
  for (unsigned p = 0; p < fa::kNumPartitions; ++p) {
    env.check(env.apb.read(uint16_t(reg::kPartCfg + 4 * p)) == model.part_cfg_register(p),
              "PART_CFG[%u]", p);
    for (unsigned k = 0; k < 8; ++k) {
      env.check(
          env.apb.read(uint16_t(reg::kPartPos + 0x20 * p + 4 * k)) == model.part_pos_register(p, k),
          "PART_POS[%u][%u]", p, k);
    }
  }
  for (unsigned bank = 0; bank < fa::kNumBanks; ++bank) {
    env.check(env.apb.read(uint16_t(reg::kBankOcc + 4 * bank)) == model.bank_occupancy(bank),
              "BANK_OCC[%u]", bank);
  }
  env.check(env.apb.read(reg::kTcamOcc) == model.tcam_occupancy(), "TCAM_OCC");

  // UDF_CFG of each chunk, read back after its SETUP_UDF
  for (unsigned p = 0; p < fa::kNumProfiles; ++p) {
    for (unsigned c = 0; c < fa::kUdfChunks; ++c) {
      fa::UdfChunkCfg chunk{(p + c) % 2 == 0, c, 17 * p + 23 * c + 1};
      runDone(env, fa::cmd_setup_udf(p, c, chunk));
      uint32_t seen = env.apb.read(reg::udfCfgOffset(p, c));
      uint32_t expected = uint32_t(chunk.offset) << 8 | chunk.anchor << 1 | unsigned(chunk.enable);
      env.check(seen == expected && seen == model.udf_cfg_register(p, c), "UDF_CFG[%u][%u] reads 0x%08x, expected 0x%08x",
                p, c, seen, expected);
    }
  }
  env.check(env.apb.read(reg::kCmdCount) == env.reference.popped(),
            "CMD_COUNT %u, %llu completions", env.apb.read(reg::kCmdCount),
            (unsigned long long)env.reference.popped());

  // PPROT is ignored
  env.apb.setProtection(7);
  env.check(env.apb.read(reg::kId) == reg::kIdValue, "ID read with PPROT 7");
  env.apb.write(reg::kArg, 0xcafe0001);
  env.check(env.apb.read(reg::kArg) == 0xcafe0001, "ARG0 written with PPROT 7");
  env.apb.setProtection(0);

  // Clearing CTRL.ENABLE under full-rate keys
  env.apb.write(reg::kCtrl, reg::kCtrlEnable);
  std::vector<fa::Key> keys;
  for (unsigned i = 0; i < 64; ++i) keys.push_back(randomKey(env.rng(), i % 2));
  KeyTraffic full;
  full.mode = KeyMode::kFull;
  startKeys(env, keys, full);
  env.keys.setBudget(1000000);
  env.tick(50);
  ApbResponse disable = env.apb.transfer(true, reg::kCtrl, 0);
  env.check(!disable.error, "CTRL write got PSLVERR");
  while (env.cycle() <= disable.cycle + 2) env.tick();
  uint64_t accepted = env.keys.accepted();
  env.tick(200);
  env.check(env.keys.accepted() == accepted,
            "%llu keys accepted more than two cycles after "
            "CTRL.ENABLE was cleared",
            (unsigned long long)(env.keys.accepted() - accepted));
  env.check(env.results.outstanding() == 0, "%zu results missing after CTRL.ENABLE was cleared",
            env.results.outstanding());
  env.keys.stop();
  env.tick(4);
  env.apb.write(reg::kCtrl, reg::kCtrlEnable);
}

}  // namespace tb
