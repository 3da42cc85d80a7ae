// Command executor

`include "fa_assert.svh"

module fa_cmd_exec
  import fa_pkg::*;
#(
    localparam int unsigned WordW = 128
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // Command and completion
    input  logic                                 start_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Argument bits outside a command's defined fields are ignored by definition.
    input  fa_cmd_t                              cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                 busy_o,
    output logic                                 cpl_valid_o,
    output fa_cpl_t                              cpl_o,
    input  logic                                 cpl_ready_i,
    // Pipeline operations
    output logic                                 op_valid_o,
    output fa_op_t                               op_o,
    input  logic                                 op_ready_i,
    output logic            [       BucketW-1:0] op_wdata_o,
    output logic            [SlotsPerBucket-1:0] op_keep_o,
    output logic signed     [               3:0] op_occ_delta_o,
    input  logic                                 settling_i,
    // Read returns
    input  logic                                 bank_rd_valid_i,
    input  logic            [       BucketW-1:0] bank_rdata_i      [ NumBanks],
    input  logic                                 bank_dec_valid_i,
    input  logic            [       BucketW-1:0] bank_dec_rdata_i  [ NumBanks],
    input  fa_ecc_status_e  [SlotsPerBucket-1:0] bank_dec_status_i [ NumBanks],
    input  logic                                 tcam_rd_valid_i,
    input  logic            [         WordW-1:0] tcam_rdata_i,
    input  logic                                 action_rd_valid_i,
    input  fa_action_word_t                      action_rdata_i,
    input  fa_ecc_status_e                       action_status_i,
    input  logic                                 cnt_rd_valid_i,
    input  fa_cnt_pair_t                         cnt_rdata_i,
    input  fa_ecc_status_e                       cnt_status_i,
    input  fa_cnt_word_t                         cnt_raw_i,
    input  logic                                 pol_rd_valid_i,
    input  fa_pol_tokens_t                       pol_rdata_i,
    // Range checkers and their reference counts
    input  fa_range_cfg_t                        range_cfg_i       [NumRanges],
    input  logic            [     RefCountW-1:0] ref_count_i       [NumRanges],
    output logic                                 raw_count_we_o,
    output logic            [     RangeIdxW-1:0] raw_index_o,
    output logic            [     RefCountW-1:0] raw_count_o,
    // Occupancy
    input  logic            [          OccW-1:0] bank_occ_i        [ NumBanks],
    // Rule directory
    output logic                                 dir_req_valid_o,
    input  logic                                 dir_req_ready_i,
    output fa_dir_op_e                           dir_req_op_o,
    output logic            [         RuleW-1:0] dir_req_rule_o,
    output fa_dir_entry_t                        dir_req_entry_o,
    output logic                                 dir_req_raw_o,
    output logic            [     DirCheckW-1:0] dir_req_check_o,
    output fa_link_t                             dir_req_link_o,
    output fa_copy_addr_t                        dir_req_addr_o,
    input  logic                                 dir_done_i,
    input  fa_dir_word_t                         dir_entry_word_i,
    input  fa_ecc_status_e                       dir_entry_status_i,
    input  fa_link_word_t                        dir_link_word_i,
    input  fa_ecc_status_e                       dir_link_status_i
);

  logic                         meter_cmd;
  logic                         meter_owner_q;

  // Table unit
  logic                         table_start;
  logic                         table_busy;
  logic                         table_cpl_valid;
  fa_cpl_t                      table_cpl;
  logic                         table_op_valid;
  fa_op_t                       table_op;
  logic    [       BucketW-1:0] table_op_wdata;
  logic    [SlotsPerBucket-1:0] table_op_keep;

  // Counter and policer unit
  logic                         meter_start;
  logic                         meter_busy;
  logic                         meter_cpl_valid;
  fa_cpl_t                      meter_cpl;
  logic                         meter_op_valid;
  fa_op_t                       meter_op;
  logic    [       BucketW-1:0] meter_op_wdata;

  // Route each command to its unit
  assign meter_cmd = cmd_i.opcode inside {OPC_READ_CLEAR_CNT, OPC_READ_CNT, OPC_RAW_CNT_WRITE,
                                          OPC_RAW_CNT_READ, OPC_READ_POLICER, OPC_WRITE_POLICER,
                                          OPC_WRITE_DSCP_COLOR};
  assign meter_start = start_i && meter_cmd;
  assign table_start = start_i && !meter_cmd;

  // Keep the owner of the last command, whose write data must stay through the settle window
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meter_owner_q <= 1'b0;
    end else if (start_i) begin
      meter_owner_q <= meter_cmd;
    end
  end

  fa_table_cmd u_table_cmd (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_i           (table_start),
      .cmd_i             (cmd_i),
      .busy_o            (table_busy),
      .cpl_valid_o       (table_cpl_valid),
      .cpl_o             (table_cpl),
      .cpl_ready_i       (cpl_ready_i),
      .op_valid_o        (table_op_valid),
      .op_o              (table_op),
      .op_ready_i        (op_ready_i),
      .op_wdata_o        (table_op_wdata),
      .op_keep_o         (table_op_keep),
      .op_occ_delta_o    (op_occ_delta_o),
      .settling_i        (settling_i),
      .bank_rd_valid_i   (bank_rd_valid_i),
      .bank_rdata_i      (bank_rdata_i),
      .bank_dec_valid_i  (bank_dec_valid_i),
      .bank_dec_rdata_i  (bank_dec_rdata_i),
      .bank_dec_status_i (bank_dec_status_i),
      .tcam_rd_valid_i   (tcam_rd_valid_i),
      .tcam_rdata_i      (tcam_rdata_i),
      .action_rd_valid_i (action_rd_valid_i),
      .action_rdata_i    (action_rdata_i),
      .action_status_i   (action_status_i),
      .range_cfg_i       (range_cfg_i),
      .ref_count_i       (ref_count_i),
      .raw_count_we_o    (raw_count_we_o),
      .raw_index_o       (raw_index_o),
      .raw_count_o       (raw_count_o),
      .bank_occ_i        (bank_occ_i),
      .dir_req_valid_o   (dir_req_valid_o),
      .dir_req_ready_i   (dir_req_ready_i),
      .dir_req_op_o      (dir_req_op_o),
      .dir_req_rule_o    (dir_req_rule_o),
      .dir_req_entry_o   (dir_req_entry_o),
      .dir_req_raw_o     (dir_req_raw_o),
      .dir_req_check_o   (dir_req_check_o),
      .dir_req_link_o    (dir_req_link_o),
      .dir_req_addr_o    (dir_req_addr_o),
      .dir_done_i        (dir_done_i),
      .dir_entry_word_i  (dir_entry_word_i),
      .dir_entry_status_i(dir_entry_status_i),
      .dir_link_word_i   (dir_link_word_i),
      .dir_link_status_i (dir_link_status_i)
  );

  fa_meter_cmd u_meter_cmd (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (meter_start),
      .cmd_i         (cmd_i),
      .busy_o        (meter_busy),
      .cpl_valid_o   (meter_cpl_valid),
      .cpl_o         (meter_cpl),
      .cpl_ready_i   (cpl_ready_i),
      .op_valid_o    (meter_op_valid),
      .op_o          (meter_op),
      .op_ready_i    (op_ready_i),
      .op_wdata_o    (meter_op_wdata),
      .cnt_rd_valid_i(cnt_rd_valid_i),
      .cnt_rdata_i   (cnt_rdata_i),
      .cnt_status_i  (cnt_status_i),
      .cnt_raw_i     (cnt_raw_i),
      .pol_rd_valid_i(pol_rd_valid_i),
      .pol_rdata_i   (pol_rdata_i)
  );

  // Merge the two units
  assign busy_o      = table_busy || meter_busy;
  assign cpl_valid_o = table_cpl_valid || meter_cpl_valid;
  assign cpl_o       = meter_owner_q ? meter_cpl : table_cpl;
  assign op_valid_o  = table_op_valid || meter_op_valid;
  assign op_o        = meter_owner_q ? meter_op : table_op;
  assign op_wdata_o  = meter_owner_q ? meter_op_wdata : table_op_wdata;
  assign op_keep_o   = meter_owner_q ? '0 : table_op_keep;

  // Assertions
  `FA_ASSERT(StartWhenIdle, start_i |-> !busy_o, clk_i, rst_ni)
  `FA_ASSERT(OneUnitBusy, !(table_busy && meter_busy), clk_i, rst_ni)
  `FA_ASSERT(OpFromOwner, op_valid_o |-> (meter_owner_q ? meter_op_valid : table_op_valid), clk_i,
             rst_ni)
  `FA_ASSERT(CplFromOwner, cpl_valid_o |-> (meter_owner_q ? meter_cpl_valid : table_cpl_valid),
             clk_i, rst_ni)
  `FA_ASSERT(TableDirOnly, dir_req_valid_o |-> !meter_owner_q, clk_i, rst_ni)
  `FA_COVER(RawCntRead, meter_start && cmd_i.opcode == OPC_RAW_CNT_READ, clk_i, rst_ni)
  `FA_COVER(MeterAfterTable, meter_start && !meter_owner_q, clk_i, rst_ni)
  `FA_COVER(TableAfterMeter, table_start && meter_owner_q, clk_i, rst_ni)

endmodule
