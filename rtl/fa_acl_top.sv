// Futtsu-ACL top level

`include "fa_assert.svh"

module fa_acl_top
  import fa_pkg::*;
#(
    localparam int unsigned StrbW    = ApbDataW / 8,
    localparam int unsigned ProtW    = 3,
    localparam int unsigned BankOccW = $clog2(NumBuckets * SlotsPerBucket + 1)
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      key_valid_i,
    output logic                      key_ready_o,
    input  fa_key_t                   key_i,
    output logic                      result_valid_o,
    input  logic                      result_ready_i,
    output fa_result_t                result_o,
    input  logic                      apb_psel_i,
    input  logic                      apb_penable_i,
    input  logic                      apb_pwrite_i,
    input  logic       [ApbAddrW-1:0] apb_paddr_i,
    input  logic       [ApbDataW-1:0] apb_pwdata_i,
    input  logic       [   StrbW-1:0] apb_pstrb_i,
    input  logic       [   ProtW-1:0] apb_pprot_i,
    output logic                      apb_pready_o,
    output logic       [ApbDataW-1:0] apb_prdata_o,
    output logic                      apb_pslverr_o,
    output logic                      irq_o
);

  // Reset synchronizer
  logic rst_n;

  fa_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Host interface
  logic                              cmd_valid;
  fa_cmd_t                           cmd;
  logic                              cmd_ready;
  logic                              cpl_valid;
  fa_cpl_t                           cpl;
  logic                              cpl_ready;
  logic            [RangeLimitW-1:0] range_limit;
  logic                              ctrl_enable;
  logic                              scrub_valid;
  logic            [      RuleW-1:0] scrub_index;
  logic                              scrub_ready;
  logic                              scrub_wrap;
  logic                              walk_en;
  logic                              init_busy;
  logic                              engine_busy;
  logic            [   BankOccW-1:0] bank_occ         [     NumBanks];
  logic            [   TcamOccW-1:0] tcam_occ;
  fa_part_cfg_t                      part_cfg         [NumPartitions];
  fa_udf_cfg_set_t                   udf_cfg;
  fa_ecc_event_t                     lookup_cor_event;
  fa_ecc_event_t                     lookup_unc_event;
  fa_ecc_event_t                     cnt_cor_event;
  fa_ecc_event_t                     cnt_unc_event;
  fa_ecc_event_t                     walk_cor_event;
  fa_ecc_event_t                     walk_unc_event;
  fa_hard_event_t                    hard_event;
  logic            [            1:0] fix_drop;
  logic            [      RuleW-1:0] walk_next;
  logic            [           15:0] walk_passes;
  logic                              counter_sat;
  logic                              reserved_key;
  logic                              guard_taken;

  fa_host_if u_host_if (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .ext_rst_ni        (rst_ni),
      .apb_psel_i        (apb_psel_i),
      .apb_penable_i     (apb_penable_i),
      .apb_pwrite_i      (apb_pwrite_i),
      .apb_paddr_i       (apb_paddr_i),
      .apb_pwdata_i      (apb_pwdata_i),
      .apb_pstrb_i       (apb_pstrb_i),
      .apb_pprot_i       (apb_pprot_i),
      .apb_pready_o      (apb_pready_o),
      .apb_prdata_o      (apb_prdata_o),
      .apb_pslverr_o     (apb_pslverr_o),
      .irq_o             (irq_o),
      .cmd_valid_o       (cmd_valid),
      .cmd_o             (cmd),
      .cmd_ready_i       (cmd_ready),
      .cpl_valid_i       (cpl_valid),
      .cpl_i             (cpl),
      .cpl_ready_o       (cpl_ready),
      .range_limit_o     (range_limit),
      .ctrl_enable_o     (ctrl_enable),
      .scrub_valid_o     (scrub_valid),
      .scrub_index_o     (scrub_index),
      .scrub_ready_i     (scrub_ready),
      .scrub_wrap_o      (scrub_wrap),
      .walk_en_o         (walk_en),
      .init_busy_i       (init_busy),
      .engine_busy_i     (engine_busy),
      .bank_occ_i        (bank_occ),
      .tcam_occ_i        (tcam_occ),
      .part_cfg_i        (part_cfg),
      .udf_cfg_i         (udf_cfg),
      .lookup_cor_event_i(lookup_cor_event),
      .lookup_unc_event_i(lookup_unc_event),
      .cnt_cor_event_i   (cnt_cor_event),
      .cnt_unc_event_i   (cnt_unc_event),
      .walk_cor_event_i  (walk_cor_event),
      .walk_unc_event_i  (walk_unc_event),
      .hard_event_i      (hard_event),
      .fix_drop_i        (fix_drop),
      .walk_next_i       (walk_next),
      .walk_passes_i     (walk_passes),
      .counter_sat_i     (counter_sat),
      .reserved_key_i    (reserved_key),
      .guard_taken_i     (guard_taken)
  );

  // Update engine
  logic                                 op_valid;
  fa_op_t                               op;
  logic                                 op_ready;
  logic            [       BucketW-1:0] op_wdata;
  logic                                 bank_rd_valid;
  logic            [       BucketW-1:0] bank_rdata      [ NumBanks];
  logic                                 bank_dec_valid;
  logic            [       BucketW-1:0] bank_dec_rdata  [ NumBanks];
  fa_ecc_status_e  [SlotsPerBucket-1:0] bank_dec_status [ NumBanks];
  logic                                 tcam_rd_valid;
  logic            [         LaneW-1:0] tcam_rdata;
  logic                                 action_rd_valid;
  fa_action_word_t                      action_rdata;
  fa_action_t                           action_dec;
  fa_ecc_status_e                       action_status;
  fa_range_cfg_t                        range_cfg       [NumRanges];
  logic                                 cnt_rd_valid;
  fa_cnt_pair_t                         cnt_rdata;
  fa_ecc_status_e                       cnt_status;
  fa_cnt_word_t                         cnt_raw;
  fa_fix_bucket_t                       fix_bucket;
  fa_fix_action_t                       fix_action;
  logic                                 pol_rd_valid;
  fa_pol_tokens_t                       pol_rdata;

  fa_update_engine u_update_engine (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .cmd_valid_i      (cmd_valid),
      .cmd_i            (cmd),
      .cmd_ready_o      (cmd_ready),
      .cpl_valid_o      (cpl_valid),
      .cpl_o            (cpl),
      .cpl_ready_i      (cpl_ready),
      .range_limit_i    (range_limit),
      .op_valid_o       (op_valid),
      .op_o             (op),
      .op_ready_i       (op_ready),
      .op_wdata_o       (op_wdata),
      .bank_rd_valid_i  (bank_rd_valid),
      .bank_rdata_i     (bank_rdata),
      .bank_dec_valid_i (bank_dec_valid),
      .bank_dec_rdata_i (bank_dec_rdata),
      .bank_dec_status_i(bank_dec_status),
      .tcam_rd_valid_i  (tcam_rd_valid),
      .tcam_rdata_i     (tcam_rdata),
      .action_rd_valid_i(action_rd_valid),
      .action_rdata_i   (action_rdata),
      .action_dec_i     (action_dec),
      .action_status_i  (action_status),
      .cnt_rd_valid_i   (cnt_rd_valid),
      .cnt_rdata_i      (cnt_rdata),
      .cnt_status_i     (cnt_status),
      .cnt_raw_i        (cnt_raw),
      .fix_bucket_i     (fix_bucket),
      .fix_action_i     (fix_action),
      .walk_en_i        (walk_en),
      .scrub_wrap_i     (scrub_wrap),
      .walk_cor_event_o (walk_cor_event),
      .walk_unc_event_o (walk_unc_event),
      .hard_event_o     (hard_event),
      .fix_drop_o       (fix_drop),
      .walk_next_o      (walk_next),
      .walk_passes_o    (walk_passes),
      .pol_rd_valid_i   (pol_rd_valid),
      .pol_rdata_i      (pol_rdata),
      .range_cfg_i      (range_cfg),
      .part_cfg_i       (part_cfg),
      .init_busy_o      (init_busy),
      .engine_busy_o    (engine_busy),
      .bank_occ_o       (bank_occ),
      .tcam_occ_o       (tcam_occ)
  );

  // Lookup front end
  logic     lookup_enable;
  logic     result_pop;
  fa_pipe_t s3_pipe;
  fa_cand_t slot_cand     [NumSlotsProbed];
  logic     slot_cor      [NumSlotsProbed];
  logic     slot_unc      [NumSlotsProbed];

  assign lookup_enable = ctrl_enable && !init_busy;

  fa_lookup_front u_lookup_front (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .enable_i         (lookup_enable),
      .key_valid_i      (key_valid_i),
      .key_ready_o      (key_ready_o),
      .key_i            (key_i),
      .result_pop_i     (result_pop),
      .op_valid_i       (op_valid),
      .op_i             (op),
      .op_ready_o       (op_ready),
      .op_wdata_i       (op_wdata),
      .scrub_valid_i    (scrub_valid),
      .scrub_index_i    (scrub_index),
      .scrub_ready_o    (scrub_ready),
      .guard_taken_o    (guard_taken),
      .range_cfg_o      (range_cfg),
      .part_cfg_o       (part_cfg),
      .udf_cfg_o        (udf_cfg),
      .bank_rd_valid_o  (bank_rd_valid),
      .bank_rdata_o     (bank_rdata),
      .bank_dec_valid_o (bank_dec_valid),
      .bank_dec_rdata_o (bank_dec_rdata),
      .bank_dec_status_o(bank_dec_status),
      .s3_pipe_o        (s3_pipe),
      .slot_cand_o      (slot_cand),
      .slot_cor_o       (slot_cor),
      .slot_unc_o       (slot_unc)
  );

  // Lookup back end
  fa_lookup_back u_lookup_back (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .s3_pipe_i         (s3_pipe),
      .slot_cand_i       (slot_cand),
      .slot_cor_i        (slot_cor),
      .slot_unc_i        (slot_unc),
      .op_wdata_i        (op_wdata),
      .result_valid_o    (result_valid_o),
      .result_ready_i    (result_ready_i),
      .result_o          (result_o),
      .result_pop_o      (result_pop),
      .reserved_key_o    (reserved_key),
      .tcam_rd_valid_o   (tcam_rd_valid),
      .tcam_rdata_o      (tcam_rdata),
      .action_rd_valid_o (action_rd_valid),
      .action_rdata_o    (action_rdata),
      .action_dec_o      (action_dec),
      .action_status_o   (action_status),
      .lookup_cor_event_o(lookup_cor_event),
      .lookup_unc_event_o(lookup_unc_event),
      .fix_bucket_o      (fix_bucket),
      .fix_action_o      (fix_action),
      .cnt_rd_valid_o    (cnt_rd_valid),
      .cnt_rdata_o       (cnt_rdata),
      .cnt_status_o      (cnt_status),
      .cnt_raw_o         (cnt_raw),
      .counter_sat_o     (counter_sat),
      .cnt_cor_event_o   (cnt_cor_event),
      .cnt_unc_event_o   (cnt_unc_event),
      .pol_rd_valid_o    (pol_rd_valid),
      .pol_rdata_o       (pol_rdata)
  );

  // Port invariants
  `FA_ASSERT(NoKeyDuringInit, init_busy |-> !(key_valid_i && key_ready_o), clk_i, rst_n)
  `FA_ASSERT(ResultHeld, result_valid_o && !result_ready_i |=> result_valid_o && $stable(result_o),
             clk_i, rst_n)
  `FA_ASSERT_KNOWN(KeyReadyKnown, key_ready_o, clk_i, rst_n)
  `FA_ASSERT_KNOWN(ResultValidKnown, result_valid_o, clk_i, rst_n)
  `FA_ASSERT_KNOWN(IrqKnown, irq_o, clk_i, rst_n)

endmodule
