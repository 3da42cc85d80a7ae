// Host register file

`include "fa_assert.svh"

module fa_apb_regs
  import fa_pkg::*;
#(
    localparam int unsigned StrbW     = ApbDataW / 8,
    localparam int unsigned BankOccW  = $clog2(NumBuckets * SlotsPerBucket + 1),
    localparam int unsigned CmdCountW = $clog2(CmdQueueDepth + 1),
    localparam int unsigned CplCountW = $clog2(CplQueueDepth + 1),
    localparam int unsigned PassW     = 16
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              ext_rst_ni,
    input  logic                              apb_psel_i,
    input  logic                              apb_penable_i,
    input  logic                              apb_pwrite_i,
    input  logic            [   ApbAddrW-1:0] apb_paddr_i,
    input  logic            [   ApbDataW-1:0] apb_pwdata_i,
    input  logic            [      StrbW-1:0] apb_pstrb_i,
    output logic                              apb_pready_o,
    output logic            [   ApbDataW-1:0] apb_prdata_o,
    output logic                              apb_pslverr_o,
    output logic                              irq_o,
    output logic                              ctrl_enable_o,
    output logic                              scrub_en_o,
    output logic                              walk_run_o,
    output logic            [RangeLimitW-1:0] range_limit_o,
    output logic                              cmd_push_o,
    output fa_cmd_t                           cmd_push_cmd_o,
    input  logic                              cmdq_full_i,
    input  logic            [  CmdCountW-1:0] cmdq_count_i,
    input  logic                              cpl_posted_i,
    output logic                              cpl_pop_o,
    input  logic                              cpl_head_valid_i,
    input  fa_cpl_t                           cpl_head_i,
    input  logic            [  CplCountW-1:0] cplq_count_i,
    input  logic            [ BucketIdxW-1:0] scrub_bucket_i,
    input  logic            [ ActionIdxW-1:0] scrub_action_i,
    input  logic            [      RuleW-1:0] scrub_counter_i,
    input  logic            [      PassW-1:0] scrub_passes_i,
    input  logic            [      RuleW-1:0] walk_next_i,
    input  logic            [      PassW-1:0] walk_passes_i,
    input  logic                              init_busy_i,
    input  logic                              engine_busy_i,
    input  logic            [   BankOccW-1:0] bank_occ_i        [     NumBanks],
    input  logic            [   TcamOccW-1:0] tcam_occ_i,
    input  fa_part_cfg_t                      part_cfg_i        [NumPartitions],
    input  fa_udf_cfg_set_t                   udf_cfg_i,
    input  fa_ecc_event_t                     lookup_cor_event_i,
    input  fa_ecc_event_t                     lookup_unc_event_i,
    input  fa_ecc_event_t                     cnt_cor_event_i,
    input  fa_ecc_event_t                     cnt_unc_event_i,
    input  fa_ecc_event_t                     walk_cor_event_i,
    input  fa_ecc_event_t                     walk_unc_event_i,
    input  fa_hard_event_t                    hard_event_i,
    input  logic            [            1:0] fix_drop_i,
    input  logic                              counter_sat_i,
    input  logic                              reserved_key_i,
    input  logic                              guard_taken_i
);

  localparam int unsigned WordW = ApbAddrW - 2;
  localparam logic [ApbDataW-1:0] IdValue = 32'h4641_0100;
  localparam int unsigned RangeLimitMin = 1;
  localparam int unsigned RangeLimitMax = 16;
  localparam int unsigned CplDataWords = 4;
  localparam int unsigned EventSumW = 2;

  // Word offsets of the register map
  localparam logic [WordW-1:0] WordId = WordW'(12'h000 >> 2);
  localparam logic [WordW-1:0] WordCtrl = WordW'(12'h004 >> 2);
  localparam logic [WordW-1:0] WordStatus = WordW'(12'h008 >> 2);
  localparam logic [WordW-1:0] WordRangeLimit = WordW'(12'h00C >> 2);
  localparam logic [WordW-1:0] WordIrqStatus = WordW'(12'h010 >> 2);
  localparam logic [WordW-1:0] WordIrqEnable = WordW'(12'h014 >> 2);
  localparam logic [WordW-1:0] WordEccStatus = WordW'(12'h018 >> 2);
  localparam logic [WordW-1:0] WordUncAddr = WordW'(12'h01C >> 2);
  localparam logic [WordW-1:0] WordUncCount = WordW'(12'h020 >> 2);
  localparam logic [WordW-1:0] WordCmdCount = WordW'(12'h024 >> 2);
  localparam logic [WordW-1:0] WordGuardCount = WordW'(12'h028 >> 2);
  localparam logic [WordW-1:0] WordOvfCount = WordW'(12'h02C >> 2);
  localparam logic [WordW-1:0] WordScrubStatus = WordW'(12'h030 >> 2);
  localparam logic [WordW-1:0] WordTcamOcc = WordW'(12'h034 >> 2);
  localparam logic [WordW-1:0] WordCorAddr = WordW'(12'h038 >> 2);
  localparam logic [WordW-1:0] WordCorCount = WordW'(12'h03C >> 2);
  localparam logic [WordW-1:0] WordBankOcc = WordW'(12'h040 >> 2);
  localparam logic [WordW-1:0] WordPartCfg = WordW'(12'h060 >> 2);
  localparam logic [WordW-1:0] WordHardAddr = WordW'(12'h070 >> 2);
  localparam logic [WordW-1:0] WordHardCount = WordW'(12'h074 >> 2);
  localparam logic [WordW-1:0] WordFixDrops = WordW'(12'h078 >> 2);
  localparam logic [WordW-1:0] WordScrubPos = WordW'(12'h07C >> 2);
  localparam logic [WordW-1:0] WordPartPos = WordW'(12'h080 >> 2);
  localparam logic [WordW-1:0] WordCmd = WordW'(12'h100 >> 2);
  localparam logic [WordW-1:0] WordArg = WordW'(12'h104 >> 2);
  localparam logic [WordW-1:0] WordCplHead = WordW'(12'h140 >> 2);
  localparam logic [WordW-1:0] WordCplData = WordW'(12'h144 >> 2);
  localparam logic [WordW-1:0] WordCplPop = WordW'(12'h154 >> 2);
  localparam logic [WordW-1:0] WordWalkStatus = WordW'(12'h158 >> 2);
  localparam logic [WordW-1:0] WordRsvdCount = WordW'(12'h15C >> 2);
  localparam logic [WordW-1:0] WordArgHigh = WordW'(12'h160 >> 2);
  localparam logic [WordW-1:0] WordUdfCfg = WordW'(12'h170 >> 2);
  localparam int unsigned PartPosWords = GatherBits / 2;
  localparam int unsigned PosPairW = $clog2(PartPosWords);
  localparam int unsigned ArgIdxW = $clog2(CmdArgsLow + 1);
  localparam int unsigned HighArgs = CmdArgs - CmdArgsLow;
  localparam int unsigned UdfCfgWords = NumProfiles * UdfChunks;
  localparam int unsigned UdfIdxW = $clog2(UdfCfgWords);
  localparam int unsigned ScalarIdxW = 4;
  localparam int unsigned EccIdxW = 2;
  localparam int unsigned CplIdxW = 3;
  localparam int unsigned ArgGroupBit = $clog2(WordCmd);

  typedef enum logic [5:0] {
    REG_NONE,
    REG_ID,
    REG_CTRL,
    REG_STATUS,
    REG_RANGE_LIMIT,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE,
    REG_ECC_STATUS,
    REG_UNC_ADDR,
    REG_UNC_COUNT,
    REG_CMD_COUNT,
    REG_GUARD_COUNT,
    REG_OVF_COUNT,
    REG_SCRUB_STATUS,
    REG_TCAM_OCC,
    REG_COR_ADDR,
    REG_COR_COUNT,
    REG_BANK_OCC,
    REG_PART_CFG,
    REG_HARD_ADDR,
    REG_HARD_COUNT,
    REG_FIX_DROPS,
    REG_SCRUB_POS,
    REG_PART_POS,
    REG_CMD,
    REG_ARG,
    REG_ARG_HIGH,
    REG_CPL_HEAD,
    REG_CPL_DATA,
    REG_CPL_POP,
    REG_WALK_STATUS,
    REG_RSVD_COUNT,
    REG_UDF_CFG
  } reg_e;

  typedef struct packed {
    logic reserved_key;
    logic hard_error;
    logic corrected;
    logic counter_sat;
    logic init_done;
    logic cmd_overflow;
    logic uncorrectable;
    logic cpl;
  } irq_t;

  localparam int unsigned IrqW = $bits(irq_t);

  // Recorded event of one class
  typedef struct packed {
    logic [SlotAddrW-1:0] addr;
    fa_ecc_src_e          source;
    logic                 more;
    logic                 valid;
  } ecc_record_t;

  typedef struct packed {
    logic [18:0] rsvd_hi;
    fa_ecc_src_e cor_source;
    logic        cor_more;
    logic        cor_valid;
    logic [2:0]  rsvd_mid;
    fa_ecc_src_e unc_source;
    logic        unc_more;
    logic        unc_valid;
  } ecc_status_word_t;

  typedef struct packed {
    logic [10:0]          rsvd_hi;
    logic [CplCountW-1:0] cplq_count;
    logic [2:0]           rsvd_mid;
    logic [CmdCountW-1:0] cmdq_count;
    logic [4:0]           rsvd_lo;
    logic                 cmdq_full;
    logic                 engine_busy;
    logic                 init_busy;
  } status_word_t;

  typedef struct packed {
    logic       valid;
    logic [6:0] rsvd;
    logic       corrected;
    logic       uncorrectable;
    logic       sat_bytes;
    logic       sat_packets;
    fa_status_e status;
    logic [7:0] tag;
    fa_opcode_e opcode;
  } cpl_head_word_t;

  typedef struct packed {
    logic [6:0]      rsvd_hi;
    logic [PosW-1:0] pos_odd;
    logic [6:0]      rsvd_lo;
    logic [PosW-1:0] pos_even;
  } part_pos_word_t;

  typedef struct packed {
    logic [17:0]           rsvd_hi;
    logic [UdfOffsetW-1:0] offset;
    logic [5:0]            rsvd_lo;
    fa_udf_anchor_e        anchor;
    logic                  enable;
  } udf_cfg_word_t;

  typedef struct packed {
    logic [PassW-1:0]      passes;
    logic [7:0]            rsvd;
    logic [BucketIdxW-1:0] bucket;
  } scrub_word_t;

  typedef struct packed {
    logic [2:0]            rsvd_hi;
    logic [RuleW-1:0]      counter;
    logic [4:0]            rsvd_lo;
    logic [ActionIdxW-1:0] action;
  } scrub_pos_word_t;

  typedef struct packed {
    logic [PassW-1:0] passes;
    logic [2:0]       rsvd;
    logic [RuleW-1:0] next;
  } walk_word_t;

  typedef struct packed {
    logic                  is_action;
    logic [6:0]            rsvd_hi;
    logic [NumBanks-1:0]   bank_mask;
    logic [4:0]            rsvd_lo;
    logic [ActionIdxW-1:0] index;
  } hard_addr_word_t;

  typedef struct packed {
    logic               pending;
    logic               error;
    logic               push;
    logic               pop;
    logic               write_ctrl;
    logic               write_range_limit;
    logic               write_irq_status;
    logic               write_irq_enable;
    logic               clear_unc;
    logic               clear_cor;
    logic [CmdArgs-1:0] write_arg;
  } decode_t;

  // Take one event into a record: the first sets VALID, a later one only sets MORE
  function automatic ecc_record_t ecc_take(ecc_record_t kept, fa_ecc_event_t event_in);
    ecc_record_t taken;
    taken = kept;
    if (event_in.valid) begin
      if (kept.valid) begin
        taken.more = 1'b1;
      end else begin
        taken.valid  = 1'b1;
        taken.more   = event_in.more;
        taken.source = event_in.source;
        taken.addr   = event_in.addr;
      end
    end
    return taken;
  endfunction

  // Add up to three events to a saturating count
  function automatic logic [ApbDataW-1:0] count_add(logic [ApbDataW-1:0] count,
                                                    logic [EventSumW-1:0] events);
    logic [ApbDataW:0] sum;
    sum = {1'b0, count} + (ApbDataW + 1)'(events);
    return sum[ApbDataW] ? '1 : sum[ApbDataW-1:0];
  endfunction

  logic enable_q;
  logic scrub_enable_q;
  logic walk_enable_q;
  logic [RangeLimitW-1:0] range_limit_q;
  irq_t irq_enable_q;
  logic unc_irq_q;
  logic cor_irq_q;
  logic hard_irq_q;
  logic overflow_irq_q;
  logic init_done_irq_q;
  logic counter_sat_irq_q;
  logic reserved_irq_q;
  fa_ecc_event_t lookup_cor_q;
  fa_ecc_event_t lookup_unc_q;
  fa_ecc_event_t cnt_cor_q;
  fa_ecc_event_t cnt_unc_q;
  fa_ecc_event_t walk_cor_q;
  fa_ecc_event_t walk_unc_q;
  fa_hard_event_t hard_q;
  logic [1:0] fix_drop_q;
  logic counter_sat_q;
  logic irq_q;
  logic init_busy_q;
  logic guard_taken_q;
  logic cpl_posted_q;
  ecc_record_t unc_q;
  ecc_record_t unc_mid;
  ecc_record_t unc_d;
  ecc_record_t cor_q;
  ecc_record_t cor_mid;
  ecc_record_t cor_d;
  logic [EventSumW-1:0] unc_events;
  logic [EventSumW-1:0] cor_events;
  logic [EventSumW-1:0] drop_events;
  logic [ApbDataW-1:0] unc_count_q;
  logic [ApbDataW-1:0] cor_count_q;
  logic [ApbDataW-1:0] hard_count_q;
  logic [ApbDataW-1:0] fix_drops_q;
  hard_addr_word_t hard_addr_q;
  logic [ApbDataW-1:0] cmd_count_q;
  logic [ApbDataW-1:0] guard_count_q;
  logic [ApbDataW-1:0] ovf_count_q;
  logic [ApbDataW-1:0] rsvd_count_q;
  logic [CmdArgs-1:0][ApbDataW-1:0] arg_q;

  decode_t decode_q;
  decode_t decode_d;
  logic [ApbDataW-1:0] ovf_count_next_q;

  logic [WordW-1:0] word;
  logic unused_byte_offset;
  reg_e sel;
  logic slverr;
  logic access;
  logic [ApbDataW-1:0] lane_mask;
  logic range_limit_bad;
  logic [ArgIdxW-1:0] arg_slot;
  logic hit_scalar;
  logic hit_bank_occ;
  logic hit_part_cfg;
  logic hit_ecc;
  logic hit_part_pos;
  logic hit_arg;
  logic hit_cpl;
  logic hit_arg_high;
  logic hit_udf_cfg;
  logic [UdfIdxW-1:0] udf_index;
  fa_udf_cfg_t [2**(UdfIdxW-1)-1:0][UdfChunks-1:0] udf_cfg_padded;
  fa_udf_cfg_t udf_cfg;
  udf_cfg_word_t udf_cfg_word;
  logic [2**ScalarIdxW-1:0][ApbDataW-1:0] scalar_view;
  logic [2**EccIdxW-1:0][ApbDataW-1:0] ecc_view;
  logic [CmdArgsLow:0][ApbDataW-1:0] arg_view;
  logic [2**CplIdxW-1:0][ApbDataW-1:0] cpl_view;
  logic [PartIdxW-1:0] part_index;
  logic [PosPairW-1:0] pos_pair;
  irq_t irq_status;
  irq_t irq_write;
  irq_t irq_clear;
  logic unused_irq_clear;
  logic unc_clear;
  logic cor_clear;
  logic push_refused;
  logic init_done;
  status_word_t status_word;
  ecc_status_word_t ecc_status_word;
  cpl_head_word_t cpl_head_word;
  part_pos_word_t part_pos_word;
  scrub_word_t scrub_word;
  scrub_pos_word_t scrub_pos_word;
  walk_word_t walk_word;
  hard_addr_word_t hard_addr_d;
  logic [ApbDataW-1:0] rdata;
  logic [ApbDataW-1:0] rdata_q;

  // Hold transfers while either reset is asserted
  assign apb_pready_o = ext_rst_ni & rst_ni;
  assign access = apb_psel_i & apb_penable_i & apb_pready_o;

  // Decode the word address
  assign word = apb_paddr_i[ApbAddrW-1:2];
  assign unused_byte_offset = ^apb_paddr_i[1:0];

  always_comb begin
    case (word) inside
      WordId: sel = REG_ID;
      WordCtrl: sel = REG_CTRL;
      WordStatus: sel = REG_STATUS;
      WordRangeLimit: sel = REG_RANGE_LIMIT;
      WordIrqStatus: sel = REG_IRQ_STATUS;
      WordIrqEnable: sel = REG_IRQ_ENABLE;
      WordEccStatus: sel = REG_ECC_STATUS;
      WordUncAddr: sel = REG_UNC_ADDR;
      WordUncCount: sel = REG_UNC_COUNT;
      WordCmdCount: sel = REG_CMD_COUNT;
      WordGuardCount: sel = REG_GUARD_COUNT;
      WordOvfCount: sel = REG_OVF_COUNT;
      WordScrubStatus: sel = REG_SCRUB_STATUS;
      WordTcamOcc: sel = REG_TCAM_OCC;
      WordCorAddr: sel = REG_COR_ADDR;
      WordCorCount: sel = REG_COR_COUNT;
      [WordBankOcc : WordBankOcc + WordW'(NumBanks - 1)]: sel = REG_BANK_OCC;
      [WordPartCfg : WordPartCfg + WordW'(NumPartitions - 1)]: sel = REG_PART_CFG;
      WordHardAddr: sel = REG_HARD_ADDR;
      WordHardCount: sel = REG_HARD_COUNT;
      WordFixDrops: sel = REG_FIX_DROPS;
      WordScrubPos: sel = REG_SCRUB_POS;
      [WordPartPos : WordPartPos + WordW'(NumPartitions * PartPosWords - 1)]: sel = REG_PART_POS;
      WordCmd: sel = REG_CMD;
      [WordArg : WordArg + WordW'(CmdArgsLow - 1)]: sel = REG_ARG;
      WordCplHead: sel = REG_CPL_HEAD;
      [WordCplData : WordCplData + WordW'(CplDataWords - 1)]: sel = REG_CPL_DATA;
      WordCplPop: sel = REG_CPL_POP;
      WordWalkStatus: sel = REG_WALK_STATUS;
      WordRsvdCount: sel = REG_RSVD_COUNT;
      [WordArgHigh : WordArgHigh + WordW'(HighArgs - 1)]: sel = REG_ARG_HIGH;
      [WordUdfCfg : WordUdfCfg + WordW'(UdfCfgWords - 1)]: sel = REG_UDF_CFG;
      default: sel = REG_NONE;
    endcase
  end

  assign arg_slot = word[ArgIdxW-1:0];

  // Expand the byte strobes
  always_comb begin
    for (int lane = 0; lane < StrbW; lane++) begin
      lane_mask[8*lane+:8] = {8{apb_pstrb_i[lane]}};
    end
  end

  // Refuse a prefix product limit outside 1 to 16
  assign range_limit_bad = apb_pstrb_i[0] &&
                           ((apb_pwdata_i[RangeLimitW-1:0] < RangeLimitW'(RangeLimitMin)) ||
                            (apb_pwdata_i[RangeLimitW-1:0] > RangeLimitW'(RangeLimitMax)));

  // Check the access
  always_comb begin
    case (sel)
      REG_NONE: slverr = 1'b1;
      REG_RANGE_LIMIT: slverr = apb_pwrite_i & range_limit_bad;
      REG_CTRL, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_ECC_STATUS, REG_ARG, REG_ARG_HIGH, REG_CMD,
          REG_CPL_POP:
      slverr = 1'b0;
      default: slverr = apb_pwrite_i;
    endcase
  end

  // Decode the transfer ahead of its access phase
  always_comb begin
    decode_d = '0;
    decode_d.pending = apb_psel_i & ~(apb_penable_i & apb_pready_o);
    decode_d.error = slverr;
    if (apb_pwrite_i) begin
      decode_d.push = sel == REG_CMD;
      decode_d.pop = sel == REG_CPL_POP;
      decode_d.write_ctrl = (sel == REG_CTRL) & apb_pstrb_i[0];
      decode_d.write_range_limit = (sel == REG_RANGE_LIMIT) & apb_pstrb_i[0] & ~range_limit_bad;
      decode_d.write_irq_status = sel == REG_IRQ_STATUS;
      decode_d.write_irq_enable = (sel == REG_IRQ_ENABLE) & apb_pstrb_i[0];
      decode_d.clear_unc = (sel == REG_ECC_STATUS) & apb_pstrb_i[0] & apb_pwdata_i[0];
      decode_d.clear_cor = (sel == REG_ECC_STATUS) & apb_pstrb_i[1] & apb_pwdata_i[8];
      for (int i = 0; i < CmdArgsLow; i++) begin
        decode_d.write_arg[i] = (sel == REG_ARG) & (arg_slot == ArgIdxW'(i + 1));
      end
      for (int i = CmdArgsLow; i < CmdArgs; i++) begin
        decode_d.write_arg[i] = (sel == REG_ARG_HIGH) & (word[0] == 1'(i - CmdArgsLow));
      end
    end
  end

  // Capture the decode in every cycle, reset included and without a reset of its own. An access
  // phase held across the reset release completes in the first cycle after it, and its decode
  // comes from the last cycle of the reset. Outside a transfer the value is unused.
  always_ff @(posedge clk_i) begin
    decode_q <= decode_d;
  end

  // Judge a full command queue and an empty completion queue on their state at the start of the
  // access phase. Both come straight from queue flops.
  assign apb_pslverr_o = apb_pready_o & decode_q.pending &
                         (decode_q.error | (decode_q.push & cmdq_full_i) |
                          (decode_q.pop & ~cpl_head_valid_i));

  // Write the control registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      scrub_enable_q <= 1'b0;
      walk_enable_q <= 1'b0;
      range_limit_q <= RangeLimitW'(RangeLimitDefault);
      irq_enable_q <= '0;
      arg_q <= '0;
    end else if (access) begin
      if (decode_q.write_ctrl) begin
        enable_q <= apb_pwdata_i[0];
        scrub_enable_q <= apb_pwdata_i[1];
        walk_enable_q <= apb_pwdata_i[2];
      end
      if (decode_q.write_range_limit) begin
        range_limit_q <= apb_pwdata_i[RangeLimitW-1:0];
      end
      if (decode_q.write_irq_enable) begin
        irq_enable_q <= irq_t'(apb_pwdata_i[IrqW-1:0]);
      end
      for (int i = 0; i < CmdArgs; i++) begin
        if (decode_q.write_arg[i]) begin
          arg_q[i] <= (arg_q[i] & ~lane_mask) | (apb_pwdata_i & lane_mask);
        end
      end
    end
  end

  // Push commands and pop completions
  assign push_refused = access & decode_q.push & cmdq_full_i;
  assign cmd_push_o = access & decode_q.push & ~cmdq_full_i;
  assign cmd_push_cmd_o = '{
          args: arg_q,
          tag: apb_pwdata_i[15:8],
          opcode: fa_opcode_e'(apb_pwdata_i[7:0])
      };
  assign cpl_pop_o = access & decode_q.pop & cpl_head_valid_i;

  // Collect interrupt events
  assign init_done = init_busy_q & ~init_busy_i;
  assign irq_write = irq_t'(apb_pwdata_i[IrqW-1:0] & lane_mask[IrqW-1:0]);
  assign irq_clear = (access && decode_q.write_irq_status) ? irq_write : '0;

  // Ignore clears of the CPL level
  assign unused_irq_clear = irq_clear.cpl;

  assign irq_status = '{
          reserved_key: reserved_irq_q,
          hard_error: hard_irq_q,
          corrected: cor_irq_q,
          counter_sat: counter_sat_irq_q,
          init_done: init_done_irq_q,
          cmd_overflow: overflow_irq_q,
          uncorrectable: unc_irq_q,
          cpl: cpl_head_valid_i
      };

  // Let an event win over a clear in the same cycle, to avoid losing it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unc_irq_q <= 1'b0;
      cor_irq_q <= 1'b0;
      hard_irq_q <= 1'b0;
      overflow_irq_q <= 1'b0;
      init_done_irq_q <= 1'b0;
      counter_sat_irq_q <= 1'b0;
      reserved_irq_q <= 1'b0;
      init_busy_q <= 1'b0;
      irq_q <= 1'b0;
    end else begin
      unc_irq_q <= (unc_irq_q & ~irq_clear.uncorrectable) | (unc_events != '0);
      cor_irq_q <= (cor_irq_q & ~irq_clear.corrected) | (cor_events != '0);
      hard_irq_q <= (hard_irq_q & ~irq_clear.hard_error) | hard_q.valid;
      overflow_irq_q <= (overflow_irq_q & ~irq_clear.cmd_overflow) | push_refused;
      init_done_irq_q <= (init_done_irq_q & ~irq_clear.init_done) | init_done;
      counter_sat_irq_q <= (counter_sat_irq_q & ~irq_clear.counter_sat) | counter_sat_q;
      reserved_irq_q <= (reserved_irq_q & ~irq_clear.reserved_key) | reserved_key_i;
      init_busy_q <= init_busy_i;
      irq_q <= |(irq_status & irq_enable_q);
    end
  end

  assign irq_o = irq_q;

  // Keep the walk off until the tables are initialized
  assign scrub_en_o = scrub_enable_q;
  assign walk_run_o = walk_enable_q & ~init_busy_q;

  // Record ECC events
  assign unc_clear = access & decode_q.clear_unc;
  assign cor_clear = access & decode_q.clear_cor;

  // Let a clear act first, then take lookup or scrub, counter and walk events in that order
  always_comb begin
    unc_mid = unc_q;
    if (unc_clear) begin
      unc_mid.valid = 1'b0;
      unc_mid.more  = 1'b0;
    end
    unc_d   = ecc_take(ecc_take(ecc_take(unc_mid, lookup_unc_q), cnt_unc_q), walk_unc_q);

    cor_mid = cor_q;
    if (cor_clear) begin
      cor_mid.valid = 1'b0;
      cor_mid.more  = 1'b0;
    end
    cor_d = ecc_take(ecc_take(ecc_take(cor_mid, lookup_cor_q), cnt_cor_q), walk_cor_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unc_q <= '{addr: '0, source: ECC_SRC_SLOT, more: 1'b0, valid: 1'b0};
      cor_q <= '{addr: '0, source: ECC_SRC_SLOT, more: 1'b0, valid: 1'b0};
    end else begin
      unc_q <= unc_d;
      cor_q <= cor_d;
    end
  end

  // Register the events of the other units, so that the counters start from flops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_cor_q  <= '0;
      lookup_unc_q  <= '0;
      cnt_cor_q     <= '0;
      cnt_unc_q     <= '0;
      walk_cor_q    <= '0;
      walk_unc_q    <= '0;
      hard_q        <= '0;
      fix_drop_q    <= '0;
      counter_sat_q <= 1'b0;
      guard_taken_q <= 1'b0;
      cpl_posted_q  <= 1'b0;
    end else begin
      lookup_cor_q  <= lookup_cor_event_i;
      lookup_unc_q  <= lookup_unc_event_i;
      cnt_cor_q     <= cnt_cor_event_i;
      cnt_unc_q     <= cnt_unc_event_i;
      walk_cor_q    <= walk_cor_event_i;
      walk_unc_q    <= walk_unc_event_i;
      hard_q        <= hard_event_i;
      fix_drop_q    <= fix_drop_i;
      counter_sat_q <= counter_sat_i;
      guard_taken_q <= guard_taken_i;
      cpl_posted_q  <= cpl_posted_i;
    end
  end

  // Keep the next overflow count in a register, so that a refused push only selects it and the
  // APB inputs stay off the carry chain. Refused pushes are never in adjacent cycles, because every
  // access phase follows a setup phase, so the register is always up to date.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ovf_count_next_q <= ApbDataW'(1);
    end else begin
      ovf_count_next_q <= ovf_count_q + 1'b1;
    end
  end

  // Count keys of profile 3 in the cycle their results enter the FIFO. The event comes straight
  // from a flop of the lookup back end, so it takes no register here, and it only selects the
  // next count, which is formed from the count alone to keep it off the carry chain.
  logic [ApbDataW-1:0] rsvd_count_next;

  assign rsvd_count_next = (rsvd_count_q == '1) ? rsvd_count_q : rsvd_count_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsvd_count_q <= '0;
    end else if (reserved_key_i) begin
      rsvd_count_q <= rsvd_count_next;
    end
  end

  // Count events, up to three of a class in one cycle
  assign unc_events = EventSumW'(lookup_unc_q.valid) + EventSumW'(cnt_unc_q.valid) +
      EventSumW'(walk_unc_q.valid);
  assign cor_events = EventSumW'(lookup_cor_q.valid) + EventSumW'(cnt_cor_q.valid) +
      EventSumW'(walk_cor_q.valid);
  assign drop_events = fix_drop_q;

  // Place a hard error's bucket or action index
  always_comb begin
    hard_addr_d = '0;
    hard_addr_d.is_action = hard_q.is_action;
    if (hard_q.is_action) begin
      hard_addr_d.index = hard_q.index;
    end else begin
      hard_addr_d.index = ActionIdxW'(hard_q.index[BucketIdxW-1:0]);
      hard_addr_d.bank_mask = hard_q.bank_mask;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unc_count_q   <= '0;
      cor_count_q   <= '0;
      hard_count_q  <= '0;
      hard_addr_q   <= '0;
      fix_drops_q   <= '0;
      cmd_count_q   <= '0;
      guard_count_q <= '0;
      ovf_count_q   <= '0;
    end else begin
      if (unc_events != '0) begin
        unc_count_q <= count_add(unc_count_q, unc_events);
      end
      if (cor_events != '0) begin
        cor_count_q <= count_add(cor_count_q, cor_events);
      end
      if (hard_q.valid) begin
        hard_count_q <= count_add(hard_count_q, EventSumW'(1));
        hard_addr_q  <= hard_addr_d;
      end
      if (drop_events != '0) begin
        fix_drops_q <= count_add(fix_drops_q, drop_events);
      end
      if (cpl_posted_q) begin
        cmd_count_q <= cmd_count_q + 1'b1;
      end
      if (guard_taken_q) begin
        guard_count_q <= guard_count_q + 1'b1;
      end
      if (push_refused) begin
        ovf_count_q <= ovf_count_next_q;
      end
    end
  end

  // Build the read words
  always_comb begin
    status_word = '0;
    status_word.init_busy = init_busy_i;
    status_word.engine_busy = engine_busy_i;
    status_word.cmdq_full = cmdq_full_i;
    status_word.cmdq_count = cmdq_count_i;
    status_word.cplq_count = cplq_count_i;

    ecc_status_word = '0;
    ecc_status_word.unc_valid = unc_q.valid;
    ecc_status_word.unc_more = unc_q.more;
    ecc_status_word.unc_source = unc_q.source;
    ecc_status_word.cor_valid = cor_q.valid;
    ecc_status_word.cor_more = cor_q.more;
    ecc_status_word.cor_source = cor_q.source;

    cpl_head_word = '0;
    if (cpl_head_valid_i) begin
      cpl_head_word.valid = 1'b1;
      cpl_head_word.corrected = cpl_head_i.flags.corrected;
      cpl_head_word.uncorrectable = cpl_head_i.flags.uncorrectable;
      cpl_head_word.sat_bytes = cpl_head_i.flags.sat_bytes;
      cpl_head_word.sat_packets = cpl_head_i.flags.sat_packets;
      cpl_head_word.status = cpl_head_i.status;
      cpl_head_word.tag = cpl_head_i.tag;
      cpl_head_word.opcode = cpl_head_i.opcode;
    end

    part_pos_word = '0;
    part_pos_word.pos_even = part_cfg_i[part_index].pos[{pos_pair, 1'b0}];
    part_pos_word.pos_odd = part_cfg_i[part_index].pos[{pos_pair, 1'b1}];

    scrub_word = '0;
    scrub_word.passes = scrub_passes_i;
    scrub_word.bucket = scrub_bucket_i;

    scrub_pos_word = '0;
    scrub_pos_word.counter = scrub_counter_i;
    scrub_pos_word.action = scrub_action_i;

    walk_word = '0;
    walk_word.passes = walk_passes_i;
    walk_word.next = walk_next_i;
  end

  // Match the read groups
  assign hit_scalar = word[WordW-1:ScalarIdxW] == '0;
  assign hit_bank_occ = word[WordW-1:BankIdxW] == WordBankOcc[WordW-1:BankIdxW];
  assign hit_part_cfg = word[WordW-1:PartIdxW] == WordPartCfg[WordW-1:PartIdxW];
  assign hit_ecc = word[WordW-1:EccIdxW] == WordHardAddr[WordW-1:EccIdxW];
  assign hit_part_pos = word[WordW-1:PosPairW+PartIdxW] == WordPartPos[WordW-1:PosPairW+PartIdxW];
  assign hit_arg = word[WordW-1:ArgIdxW] == WordCmd[WordW-1:ArgIdxW];
  assign hit_cpl = word[WordW-1:CplIdxW] == WordCplHead[WordW-1:CplIdxW];

  assign part_index = word[PosPairW+:PartIdxW];
  assign pos_pair = word[PosPairW-1:0];

  // Offset the arguments by one word, because ARG0 sits one word above CMD
  assign arg_view = {arg_q[CmdArgsLow-1:0], ApbDataW'(0)};

  // Match ARG15, ARG16 and the UDF_CFG words
  assign hit_arg_high = sel == REG_ARG_HIGH;
  assign hit_udf_cfg = sel == REG_UDF_CFG;

  // Number the UDF_CFG words from the first, whose low three word bits are 4
  assign udf_index = word[UdfIdxW-1:0] - WordUdfCfg[UdfIdxW-1:0];

  // Pad the set to four profiles, so that no index passes its end
  assign udf_cfg_padded = {{UdfChunks{fa_udf_cfg_t'('0)}}, udf_cfg_i};
  assign udf_cfg = udf_cfg_padded[udf_index[UdfIdxW-1:1]][udf_index[0]];

  always_comb begin
    udf_cfg_word = '0;
    udf_cfg_word.offset = udf_cfg.offset;
    udf_cfg_word.anchor = udf_cfg.anchor;
    udf_cfg_word.enable = udf_cfg.enable;
  end

  // Line up the single registers by word
  always_comb begin
    scalar_view = '0;
    scalar_view[WordId] = IdValue;
    scalar_view[WordCtrl] = ApbDataW'({walk_enable_q, scrub_enable_q, enable_q});
    scalar_view[WordStatus] = status_word;
    scalar_view[WordRangeLimit] = ApbDataW'(range_limit_q);
    scalar_view[WordIrqStatus] = ApbDataW'(irq_status);
    scalar_view[WordIrqEnable] = ApbDataW'(irq_enable_q);
    scalar_view[WordEccStatus] = ecc_status_word;
    scalar_view[WordUncAddr] = ApbDataW'(unc_q.addr);
    scalar_view[WordUncCount] = unc_count_q;
    scalar_view[WordCmdCount] = cmd_count_q;
    scalar_view[WordGuardCount] = guard_count_q;
    scalar_view[WordOvfCount] = ovf_count_q;
    scalar_view[WordScrubStatus] = scrub_word;
    scalar_view[WordTcamOcc] = ApbDataW'(tcam_occ_i);
    scalar_view[WordCorAddr] = ApbDataW'(cor_q.addr);
    scalar_view[WordCorCount] = cor_count_q;
  end

  // Line up the hard error, drop and scrub position words
  always_comb begin
    ecc_view = '0;
    ecc_view[WordHardAddr[EccIdxW-1:0]] = hard_addr_q;
    ecc_view[WordHardCount[EccIdxW-1:0]] = hard_count_q;
    ecc_view[WordFixDrops[EccIdxW-1:0]] = fix_drops_q;
    ecc_view[WordScrubPos[EccIdxW-1:0]] = scrub_pos_word;
  end

  // Line up the completion words, which read 0 on an empty queue. WALK_STATUS and RSVD_COUNT
  // share the group.
  always_comb begin
    cpl_view = '0;
    cpl_view[0] = cpl_head_word;
    if (cpl_head_valid_i) begin
      for (int i = 0; i < CplDataWords; i++) begin
        cpl_view[i+1] = cpl_head_i.data[i*ApbDataW+:ApbDataW];
      end
    end
    cpl_view[WordWalkStatus[CplIdxW-1:0]] = walk_word;
    cpl_view[WordRsvdCount[CplIdxW-1:0]] = rsvd_count_q;
  end

  // Select the read data from the groups in parallel, so that the address meets only shallow
  // multiplexers on its way to the read data register. The single registers and the ARG words
  // share one 16-way multiplexer.
  always_comb begin
    rdata = '0;
    if (hit_scalar | hit_arg) begin
      rdata = rdata | (word[ArgGroupBit] ? arg_view[arg_slot] : scalar_view[word[ScalarIdxW-1:0]]);
    end
    if (hit_bank_occ) begin
      rdata = rdata | ApbDataW'(bank_occ_i[word[BankIdxW-1:0]]);
    end
    if (hit_part_cfg) begin
      rdata = rdata | ApbDataW'({part_cfg_i[word[PartIdxW-1:0]].profile,
                                 part_cfg_i[word[PartIdxW-1:0]].enable});
    end
    if (hit_ecc) begin
      rdata = rdata | ecc_view[word[EccIdxW-1:0]];
    end
    if (hit_part_pos) begin
      rdata = rdata | part_pos_word;
    end
    if (hit_cpl) begin
      rdata = rdata | cpl_view[word[CplIdxW-1:0]];
    end
    if (hit_arg_high) begin
      rdata = rdata | arg_q[CmdArgsLow+int'(word[0])];
    end
    if (hit_udf_cfg) begin
      rdata = rdata | udf_cfg_word;
    end
  end

  // Register the read data in every cycle to keep the address decode off the output path. The
  // address is stable from the setup phase on, so the access phase needs no wait state, and a read
  // held across the reset release returns the reset values.
  always_ff @(posedge clk_i) begin
    rdata_q <= rdata;
  end

  assign apb_prdata_o  = rst_ni ? rdata_q : '0;
  assign ctrl_enable_o = enable_q;
  assign range_limit_o = range_limit_q;

  // Check the APB protocol
  `FA_ASSERT(ApbEnableOnlyWhenSelected, apb_penable_i |-> apb_psel_i, clk_i, ext_rst_ni)
  `FA_ASSERT(ApbSetupThenAccess, apb_psel_i && !apb_penable_i |=> apb_psel_i && apb_penable_i,
             clk_i, ext_rst_ni)
  `FA_ASSERT(ApbAccessAfterSetup, apb_psel_i && apb_penable_i |-> $past(apb_psel_i), clk_i,
             ext_rst_ni)
  `FA_ASSERT(ApbAddressStable, apb_psel_i && !access |=> $stable(apb_paddr_i), clk_i, ext_rst_ni)
  `FA_ASSERT(ApbDirectionStable, apb_psel_i && !access |=> $stable(apb_pwrite_i), clk_i, ext_rst_ni)
  `FA_ASSERT(ApbDataStable, apb_psel_i && !access |=> $stable(apb_pwdata_i) && $stable(apb_pstrb_i),
             clk_i, ext_rst_ni)
  `FA_ASSERT(ApbHoldWhileWaiting,
             apb_psel_i && apb_penable_i && !apb_pready_o |=> apb_psel_i && apb_penable_i, clk_i,
             ext_rst_ni)
  `FA_ASSERT(ApbIdleAfterAccess, access |=> !apb_penable_i, clk_i, ext_rst_ni)
  `FA_ASSERT(SlverrOnlyInAccess, apb_pslverr_o |-> access, clk_i, rst_ni)
  `FA_ASSERT(DecodeBeforeAccess, access |-> decode_q.pending, clk_i, rst_ni)
  `FA_ASSERT_KNOWN(ApbControlKnown, {apb_psel_i, apb_penable_i}, clk_i, ext_rst_ni)
  `FA_ASSERT(ApbReadDataKnown, access && !apb_pwrite_i |-> !$isunknown(apb_prdata_o), clk_i, rst_ni)

  // Check queues and status
  `FA_ASSERT(NoPushWhenFull, cmd_push_o |-> !cmdq_full_i, clk_i, rst_ni)
  `FA_ASSERT(NoPopWhenEmpty, cpl_pop_o |-> cpl_head_valid_i, clk_i, rst_ni)
  `FA_ASSERT(OverflowNextReady, push_refused |-> ovf_count_next_q == ovf_count_q + 1'b1, clk_i,
             rst_ni)
  `FA_ASSERT(
      RangeLimitLegal,
      range_limit_q >= RangeLimitW'(RangeLimitMin) && range_limit_q <= RangeLimitW'(RangeLimitMax),
      clk_i, rst_ni)
  `FA_ASSERT_KNOWN(EventsKnown, {
                   lookup_cor_event_i.valid, lookup_unc_event_i.valid, cnt_cor_event_i.valid,
                   cnt_unc_event_i.valid, walk_cor_event_i.valid, walk_unc_event_i.valid,
                   hard_event_i.valid, fix_drop_i, counter_sat_i, reserved_key_i, guard_taken_i,
                   cpl_posted_i, init_busy_i}, clk_i, rst_ni)
  `FA_ASSERT(
      CounterEventSource,
      cnt_cor_event_i.valid || cnt_unc_event_i.valid |-> (!cnt_cor_event_i.valid || cnt_cor_event_i.source == ECC_SRC_COUNTER) && (!cnt_unc_event_i.valid || cnt_unc_event_i.source == ECC_SRC_COUNTER),
      clk_i, rst_ni)
  `FA_ASSERT(
      WalkEventSource,
      walk_cor_event_i.valid || walk_unc_event_i.valid |-> (!walk_cor_event_i.valid || walk_cor_event_i.source inside {ECC_SRC_DIRECTORY, ECC_SRC_LINK}) && (!walk_unc_event_i.valid || walk_unc_event_i.source inside {ECC_SRC_DIRECTORY, ECC_SRC_LINK}),
      clk_i, rst_ni)
  `FA_ASSERT(
      LookupEventSource,
      lookup_cor_event_i.valid || lookup_unc_event_i.valid |-> (!lookup_cor_event_i.valid || lookup_cor_event_i.source inside {ECC_SRC_SLOT, ECC_SRC_ACTION, ECC_SRC_SCRUB_SLOT, ECC_SRC_SCRUB_ACTION}) && (!lookup_unc_event_i.valid || lookup_unc_event_i.source inside {ECC_SRC_SLOT, ECC_SRC_ACTION, ECC_SRC_SCRUB_SLOT, ECC_SRC_SCRUB_ACTION}),
      clk_i, rst_ni)

  // Check the ECC records: RW1C, MORE only with VALID, counts that saturate
  `FA_ASSERT(UncMoreNeedsValid, unc_q.more |-> unc_q.valid, clk_i, rst_ni)
  `FA_ASSERT(CorMoreNeedsValid, cor_q.more |-> cor_q.valid, clk_i, rst_ni)
  `FA_ASSERT(UncClearActs, unc_clear && unc_events == '0 |=> !unc_q.valid && !unc_q.more, clk_i,
             rst_ni)
  `FA_ASSERT(CorClearActs, cor_clear && cor_events == '0 |=> !cor_q.valid && !cor_q.more, clk_i,
             rst_ni)
  `FA_ASSERT(UncClearThenFirst,
             unc_clear && lookup_unc_q.valid |=> unc_q.valid && unc_q.addr == $past
             (lookup_unc_q.addr) && unc_q.source == $past(lookup_unc_q.source), clk_i, rst_ni)
  `FA_ASSERT(UncKeptWhileValid, unc_q.valid && !unc_clear |=> unc_q.valid && $stable(unc_q.addr)
                                && $stable(unc_q.source), clk_i, rst_ni)
  `FA_ASSERT(CorKeptWhileValid, cor_q.valid && !cor_clear |=> cor_q.valid && $stable(cor_q.addr)
                                && $stable(cor_q.source), clk_i, rst_ni)
  `FA_ASSERT(UncSecondSetsMore, unc_events > EventSumW'(1) |=> unc_q.more, clk_i, rst_ni)
  `FA_ASSERT(CorSecondSetsMore, cor_events > EventSumW'(1) |=> cor_q.more, clk_i, rst_ni)
  `FA_ASSERT(UncCountSaturates, unc_count_q == '1 |=> unc_count_q == '1, clk_i, rst_ni)
  `FA_ASSERT(CorCountSaturates, cor_count_q == '1 |=> cor_count_q == '1, clk_i, rst_ni)
  `FA_ASSERT(HardCountSaturates, hard_count_q == '1 |=> hard_count_q == '1, clk_i, rst_ni)
  `FA_ASSERT(FixDropsSaturate, fix_drops_q == '1 |=> fix_drops_q == '1, clk_i, rst_ni)
  `FA_ASSERT(RsvdCountSaturates, rsvd_count_q == '1 |=> rsvd_count_q == '1, clk_i, rst_ni)
  `FA_ASSERT(RsvdCountGrows,
             rsvd_count_q != '1 |=> rsvd_count_q == $past(rsvd_count_q) + ApbDataW'($past
             (reserved_key_i)), clk_i, rst_ni)
  `FA_ASSERT(ReservedIrqSet, reserved_key_i |=> irq_status.reserved_key, clk_i, rst_ni)
  `FA_ASSERT(UncCountGrows, unc_count_q != '1 |=> unc_count_q >= $past(unc_count_q)
                            && (unc_count_q == '1 || unc_count_q == $past(unc_count_q)
                            + ApbDataW'($past(unc_events))), clk_i, rst_ni)
  `FA_ASSERT(IrqClearActs,
             irq_clear.uncorrectable && unc_events == '0 |=> !irq_status.uncorrectable, clk_i,
             rst_ni)
  `FA_ASSERT(
      IrqEventWins,
      unc_events != '0 || cor_events != '0 || hard_q.valid |=> (irq_status.uncorrectable || !$past
      (unc_events != '0)) && (irq_status.corrected || !$past(cor_events != '0)
      ) && (irq_status.hard_error || !$past(hard_q.valid)), clk_i, rst_ni)
  `FA_ASSERT_KNOWN(IrqKnown, irq_o, clk_i, rst_ni)
  `FA_ASSERT_KNOWN(UdfCfgKnown, udf_cfg_i, clk_i, rst_ni)
  `FA_ASSERT(ArgWordsMapped, apb_psel_i && sel == REG_ARG |-> word < WordCplHead, clk_i, rst_ni)
  `FA_ASSERT(UdfCfgReadInRange, hit_udf_cfg |-> udf_index < UdfIdxW'(UdfCfgWords), clk_i, rst_ni)

  // Sources recorded, MORE set, hard errors and dropped fixes
  for (genvar s = 0; s <= int'(ECC_SRC_LINK); s++) begin : g_source_cover
    `FA_COVER(UncSourceRecordedC, !unc_q.valid && unc_d.valid && unc_d.source == fa_ecc_src_e'(s),
              clk_i, rst_ni)
    `FA_COVER(CorSourceRecordedC, !cor_q.valid && cor_d.valid && cor_d.source == fa_ecc_src_e'(s),
              clk_i, rst_ni)
  end
  `FA_COVER(UncMoreSetC, unc_q.valid && !unc_q.more && unc_d.more, clk_i, rst_ni)
  `FA_COVER(CorMoreSetC, cor_q.valid && !cor_q.more && cor_d.more, clk_i, rst_ni)
  `FA_COVER(UncEventsMeetC, unc_events > EventSumW'(1), clk_i, rst_ni)
  `FA_COVER(CorEventsMeetC, cor_events > EventSumW'(1), clk_i, rst_ni)
  `FA_COVER(UncClearMeetsEventC, unc_clear && unc_events != '0, clk_i, rst_ni)
  `FA_COVER(CorClearMeetsEventC, cor_clear && cor_events != '0, clk_i, rst_ni)
  `FA_COVER(HardErrorRecordedC, hard_q.valid, clk_i, rst_ni)
  `FA_COVER(HardActionRecordedC, hard_q.valid && hard_q.is_action, clk_i, rst_ni)
  `FA_COVER(FixDropCountedC, drop_events != '0, clk_i, rst_ni)
  `FA_COVER(FixDropsMeetC, drop_events == EventSumW'(2), clk_i, rst_ni)
  `FA_COVER(ReservedClearMeetsKeyC, reserved_key_i && irq_clear.reserved_key, clk_i, rst_ni)

endmodule
