// Host interface

`include "fa_assert.svh"

module fa_host_if
  import fa_pkg::*;
#(
    localparam int unsigned StrbW    = ApbDataW / 8,
    localparam int unsigned BankOccW = $clog2(NumBuckets * SlotsPerBucket + 1)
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
    input  logic            [            2:0] apb_pprot_i,
    output logic                              apb_pready_o,
    output logic            [   ApbDataW-1:0] apb_prdata_o,
    output logic                              apb_pslverr_o,
    output logic                              irq_o,
    output logic                              cmd_valid_o,
    output fa_cmd_t                           cmd_o,
    input  logic                              cmd_ready_i,
    input  logic                              cpl_valid_i,
    input  fa_cpl_t                           cpl_i,
    output logic                              cpl_ready_o,
    output logic            [RangeLimitW-1:0] range_limit_o,
    output logic                              ctrl_enable_o,
    output logic                              scrub_valid_o,
    output logic            [      RuleW-1:0] scrub_index_o,
    input  logic                              scrub_ready_i,
    output logic                              scrub_wrap_o,
    output logic                              walk_en_o,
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
    input  logic            [      RuleW-1:0] walk_next_i,
    input  logic            [           15:0] walk_passes_i,
    input  logic                              counter_sat_i,
    input  logic                              reserved_key_i,
    input  logic                              guard_taken_i
);

  localparam int unsigned CmdCountW = $clog2(CmdQueueDepth + 1);
  localparam int unsigned CplCountW = $clog2(CplQueueDepth + 1);
  localparam int unsigned PassW = 16;

  logic cmd_push;
  fa_cmd_t cmd_push_cmd;
  logic cmdq_full;
  logic [CmdCountW-1:0] cmdq_count;
  logic cpl_posted;
  logic cpl_pop;
  logic cpl_head_valid;
  fa_cpl_t cpl_head;
  logic [CplCountW-1:0] cplq_count;
  logic scrub_en;
  logic [BucketIdxW-1:0] scrub_bucket;
  logic [ActionIdxW-1:0] scrub_action;
  logic [RuleW-1:0] scrub_counter;
  logic [PassW-1:0] scrub_passes;
  logic unused_pprot;

  // Ignore PPROT
  assign unused_pprot = ^apb_pprot_i;

  fa_apb_regs u_regs (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ext_rst_ni        (ext_rst_ni),
      .apb_psel_i        (apb_psel_i),
      .apb_penable_i     (apb_penable_i),
      .apb_pwrite_i      (apb_pwrite_i),
      .apb_paddr_i       (apb_paddr_i),
      .apb_pwdata_i      (apb_pwdata_i),
      .apb_pstrb_i       (apb_pstrb_i),
      .apb_pready_o      (apb_pready_o),
      .apb_prdata_o      (apb_prdata_o),
      .apb_pslverr_o     (apb_pslverr_o),
      .irq_o             (irq_o),
      .ctrl_enable_o     (ctrl_enable_o),
      .scrub_en_o        (scrub_en),
      .walk_run_o        (walk_en_o),
      .range_limit_o     (range_limit_o),
      .cmd_push_o        (cmd_push),
      .cmd_push_cmd_o    (cmd_push_cmd),
      .cmdq_full_i       (cmdq_full),
      .cmdq_count_i      (cmdq_count),
      .cpl_posted_i      (cpl_posted),
      .cpl_pop_o         (cpl_pop),
      .cpl_head_valid_i  (cpl_head_valid),
      .cpl_head_i        (cpl_head),
      .cplq_count_i      (cplq_count),
      .scrub_bucket_i    (scrub_bucket),
      .scrub_action_i    (scrub_action),
      .scrub_counter_i   (scrub_counter),
      .scrub_passes_i    (scrub_passes),
      .walk_next_i       (walk_next_i),
      .walk_passes_i     (walk_passes_i),
      .init_busy_i       (init_busy_i),
      .engine_busy_i     (engine_busy_i),
      .bank_occ_i        (bank_occ_i),
      .tcam_occ_i        (tcam_occ_i),
      .part_cfg_i        (part_cfg_i),
      .udf_cfg_i         (udf_cfg_i),
      .lookup_cor_event_i(lookup_cor_event_i),
      .lookup_unc_event_i(lookup_unc_event_i),
      .cnt_cor_event_i   (cnt_cor_event_i),
      .cnt_unc_event_i   (cnt_unc_event_i),
      .walk_cor_event_i  (walk_cor_event_i),
      .walk_unc_event_i  (walk_unc_event_i),
      .hard_event_i      (hard_event_i),
      .fix_drop_i        (fix_drop_i),
      .counter_sat_i     (counter_sat_i),
      .reserved_key_i    (reserved_key_i),
      .guard_taken_i     (guard_taken_i)
  );

  fa_cmd_queue u_cmd_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (cmd_push),
      .push_cmd_i (cmd_push_cmd),
      .full_o     (cmdq_full),
      .count_o    (cmdq_count),
      .cmd_valid_o(cmd_valid_o),
      .cmd_o      (cmd_o),
      .cmd_ready_i(cmd_ready_i)
  );

  fa_cpl_queue u_cpl_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cpl_valid_i (cpl_valid_i),
      .cpl_i       (cpl_i),
      .cpl_ready_o (cpl_ready_o),
      .pop_i       (cpl_pop),
      .head_valid_o(cpl_head_valid),
      .head_o      (cpl_head),
      .count_o     (cplq_count)
  );

  assign cpl_posted = cpl_valid_i & cpl_ready_o;

  fa_scrubber u_scrubber (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .scrub_en_i    (scrub_en),
      .init_busy_i   (init_busy_i),
      .scrub_valid_o (scrub_valid_o),
      .scrub_index_o (scrub_index_o),
      .scrub_ready_i (scrub_ready_i),
      .scrub_wrap_o  (scrub_wrap_o),
      .next_bucket_o (scrub_bucket),
      .passes_o      (scrub_passes),
      .next_action_o (scrub_action),
      .next_counter_o(scrub_counter)
  );

  // Check the outputs leave reset known
  `FA_ASSERT_KNOWN(OutputsKnown, {apb_pready_o, irq_o, cmd_valid_o, cpl_ready_o, ctrl_enable_o,
                                  scrub_valid_o, scrub_wrap_o, walk_en_o, range_limit_o}, clk_i,
                   rst_ni)

`ifndef SYNTHESIS
  // Completion bounds at full key load
  // A bound is 90 cycles per operation, 32 per directory request and 4,096 for the other steps,
  // over the worst case of its command kind with walks of up to 127 copies. Each bound also
  // covers one fix (a read and a write of each of the eight banks) and one walk step, which the
  // engine's turns can put ahead of the command.
  localparam int unsigned OpCycles = 90;
  localparam int unsigned DirCycles = 32;
  localparam int unsigned FixedCycles = 4096 + OpCycles * 2 * NumBanks + DirCycles;
  localparam int unsigned InsertOps = 276717;
  localparam int unsigned InsertDirs = 2320;
  localparam int unsigned RuleOps = 638;
  localparam int unsigned RuleDirs = 258;
  localparam int unsigned OtherOps = 2;
  localparam int unsigned OtherDirs = 1;
  localparam int unsigned BoundW = 25;
  localparam logic [BoundW-1:0] InsertBound = BoundW'(OpCycles * InsertOps +
                                                      DirCycles * InsertDirs + FixedCycles);
  localparam logic [BoundW-1:0] RuleBound = BoundW'(OpCycles * RuleOps + DirCycles * RuleDirs +
                                                    FixedCycles);
  localparam logic [BoundW-1:0] OtherBound = BoundW'(OpCycles * OtherOps +
                                                     DirCycles * OtherDirs + FixedCycles);

  logic              cmd_pop;
  logic              in_flight_q;
  logic [BoundW-1:0] elapsed_q;
  logic [BoundW-1:0] bound_q;

  assign cmd_pop = cmd_valid_o && cmd_ready_i;

  // Count the cycles since the pop of the command in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= 1'b0;
      elapsed_q   <= '0;
      bound_q     <= '0;
    end else if (cmd_pop) begin
      in_flight_q <= 1'b1;
      elapsed_q   <= '0;
      case (cmd_o.opcode)
        OPC_INSERT:                    bound_q <= InsertBound;
        OPC_DELETE, OPC_MODIFY_ACTION: bound_q <= RuleBound;
        default:                       bound_q <= OtherBound;
      endcase
    end else begin
      if (cpl_posted) begin
        in_flight_q <= 1'b0;
      end
      if (in_flight_q && elapsed_q != '1) begin
        elapsed_q <= elapsed_q + 1'b1;
      end
    end
  end

  // Check that every command completes by its bound, counted from its pop to its completion
  `FA_ASSERT(CommandWithinBound, in_flight_q |-> elapsed_q < bound_q, clk_i, rst_ni)
  `FA_ASSERT(PopWithNoneInFlight, cmd_pop |-> !in_flight_q, clk_i, rst_ni)
  `FA_ASSERT(CompletionOfPoppedCommand, cpl_posted |-> in_flight_q, clk_i, rst_ni)
`endif

endmodule
