// Update engine

`include "fa_assert.svh"

module fa_update_engine
  import fa_pkg::*;
#(
    parameter  int unsigned PostDistance = 8,
    localparam int unsigned WordW        = 128,
    localparam int unsigned WalkPassW    = 16
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // Command and completion queues
    input  logic                                 cmd_valid_i,
    input  fa_cmd_t                              cmd_i,
    output logic                                 cmd_ready_o,
    output logic                                 cpl_valid_o,
    output fa_cpl_t                              cpl_o,
    input  logic                                 cpl_ready_i,
    input  logic            [   RangeLimitW-1:0] range_limit_i,
    // Pipeline operations
    output logic                                 op_valid_o,
    output fa_op_t                               op_o,
    input  logic                                 op_ready_i,
    output logic            [       BucketW-1:0] op_wdata_o,
    // Read returns
    input  logic                                 bank_rd_valid_i,
    input  logic            [       BucketW-1:0] bank_rdata_i     [     NumBanks],
    input  logic                                 bank_dec_valid_i,
    input  logic            [       BucketW-1:0] bank_dec_rdata_i [     NumBanks],
    input  fa_ecc_status_e  [SlotsPerBucket-1:0] bank_dec_status_i[     NumBanks],
    input  logic                                 tcam_rd_valid_i,
    input  logic            [         WordW-1:0] tcam_rdata_i,
    input  logic                                 action_rd_valid_i,
    input  fa_action_word_t                      action_rdata_i,
    input  fa_action_t                           action_dec_i,
    input  fa_ecc_status_e                       action_status_i,
    input  logic                                 cnt_rd_valid_i,
    input  fa_cnt_pair_t                         cnt_rdata_i,
    input  fa_ecc_status_e                       cnt_status_i,
    input  fa_cnt_word_t                         cnt_raw_i,
    input  logic                                 pol_rd_valid_i,
    input  fa_pol_tokens_t                       pol_rdata_i,
    input  fa_range_cfg_t                        range_cfg_i      [    NumRanges],
    input  fa_part_cfg_t                         part_cfg_i       [NumPartitions],
    // Repair
    input  fa_fix_bucket_t                       fix_bucket_i,
    input  fa_fix_action_t                       fix_action_i,
    input  logic                                 walk_en_i,
    input  logic                                 scrub_wrap_i,
    output fa_ecc_event_t                        walk_cor_event_o,
    output fa_ecc_event_t                        walk_unc_event_o,
    output fa_hard_event_t                       hard_event_o,
    output logic            [               1:0] fix_drop_o,
    output logic            [         RuleW-1:0] walk_next_o,
    output logic            [     WalkPassW-1:0] walk_passes_o,
    // Status
    output logic                                 init_busy_o,
    output logic                                 engine_busy_o,
    output logic            [          OccW-1:0] bank_occ_o       [     NumBanks],
    output logic            [      TcamOccW-1:0] tcam_occ_o
);

  localparam int unsigned OccDeltaW = 4;

  // Dispatch and init walker
  logic                                exec_start;
  logic                                seq_start;
  logic                                exec_busy;
  logic                                seq_busy;
  logic                                settling;
  logic                                walk_dir_we;
  logic           [         RuleW-1:0] walk_dir_addr;

  // Operation requesters
  logic                                exec_op_valid;
  fa_op_t                              exec_op;
  logic                                exec_op_ready;
  logic           [       BucketW-1:0] exec_op_wdata;
  logic           [SlotsPerBucket-1:0] exec_op_keep;
  logic signed    [     OccDeltaW-1:0] exec_occ_delta;
  logic                                seq_op_valid;
  fa_op_t                              seq_op;
  logic                                seq_op_ready;
  logic           [       BucketW-1:0] seq_op_wdata;
  logic           [SlotsPerBucket-1:0] seq_op_keep;
  logic                                placer_op_valid;
  fa_op_t                              placer_op;
  logic                                placer_op_ready;
  logic           [       BucketW-1:0] placer_op_wdata;
  logic           [SlotsPerBucket-1:0] placer_op_keep;
  logic signed    [     OccDeltaW-1:0] placer_occ_delta;
  logic                                range_wr_valid;
  logic                                range_wr_ready;
  logic           [     RangeIdxW-1:0] range_wr_index;
  fa_range_cfg_t                       range_wr_cfg;

  // Read returns, each to the owner of the read
  logic                                exec_bank_rd_valid;
  logic                                exec_tcam_rd_valid;
  logic                                exec_action_rd_valid;
  logic                                seq_tcam_rd_valid;
  logic                                exec_bank_dec_valid;
  logic                                seq_bank_dec_valid;
  logic                                placer_bank_dec_valid;
  logic                                fix_bank_rd_valid;
  logic                                fix_bank_dec_valid;
  logic                                fix_action_rd_valid;

  // Fix queue, fix sequencer and walk turns
  logic                                fix_head_valid;
  logic                                fix_head_action;
  logic           [    ActionIdxW-1:0] fix_head_index;
  logic           [      NumBanks-1:0] fix_banks;
  logic                                fix_start;
  logic                                fix_busy;
  logic                                fix_write;
  logic                                fix_done;
  logic           [      NumBanks-1:0] fix_written;
  logic                                fix_action_written;
  logic                                fix_op_valid;
  fa_op_t                              fix_op;
  logic                                fix_op_ready;
  logic           [       BucketW-1:0] fix_op_wdata;
  logic           [SlotsPerBucket-1:0] fix_op_keep;
  logic                                walk_grant;
  logic                                walk_done;

  // Directory port, shared by the raw commands and the sequencer
  logic                                exec_dir_valid;
  fa_dir_op_e                          exec_dir_op;
  logic           [         RuleW-1:0] exec_dir_rule;
  fa_dir_entry_t                       exec_dir_entry;
  logic                                exec_dir_raw;
  logic           [     DirCheckW-1:0] exec_dir_check;
  fa_link_t                            exec_dir_link;
  fa_copy_addr_t                       exec_dir_addr;
  logic                                seq_dir_valid;
  fa_dir_op_e                          seq_dir_op;
  logic           [         RuleW-1:0] seq_dir_rule;
  fa_dir_entry_t                       seq_dir_entry;
  fa_copy_addr_t                       seq_dir_addr;
  logic           [     SlotAddrW-1:0] seq_dir_from;
  logic                                exec_dir_ready;
  logic                                exec_dir_done;
  logic                                seq_dir_ready;
  logic                                seq_dir_done;
  logic                                dir_req_valid;
  logic                                dir_req_ready;
  fa_dir_op_e                          dir_req_op;
  logic           [         RuleW-1:0] dir_req_rule;
  fa_dir_entry_t                       dir_req_entry;
  fa_copy_addr_t                       dir_req_addr;
  logic                                dir_req_raw;
  logic           [     DirCheckW-1:0] dir_req_check;
  logic                                dir_done;
  fa_dir_entry_t                       dir_entry;
  fa_ecc_status_e                      dir_entry_status;
  fa_dir_word_t                        dir_entry_word;
  fa_link_t                            dir_link;
  fa_ecc_status_e                      dir_link_status;
  fa_link_word_t                       dir_link_word;
  logic                                dir_walk_valid;
  fa_copy_addr_t                       dir_walk_addr;

  // Placement units
  fa_rule_t                            rule;
  logic                                plan;
  logic                                retry;
  logic                                release_req;
  fa_range_plan_t                      release_plan;
  logic           [   RangeLimitW-1:0] seq_range_limit;
  logic                                planner_busy;
  logic                                planner_done;
  logic                                planner_ok;
  fa_range_plan_t                      planner_plan;
  logic           [  PrefixCountW-1:0] sport_count;
  logic           [  PrefixCountW-1:0] dport_count;
  logic                                raw_count_we;
  logic           [     RangeIdxW-1:0] raw_index;
  logic           [     RefCountW-1:0] raw_count;
  logic           [     RefCountW-1:0] ref_count             [NumRanges];
  logic                                rank;
  logic                                rank_done;
  logic                                part_valid;
  logic           [      PartIdxW-1:0] part;
  logic           [    CopyCountW-1:0] part_copies;
  logic                                part_drop;
  logic                                copy_first;
  logic                                copy_next;
  logic                                copy_valid;
  fa_copy_t                            copy;
  logic                                copy_last;
  logic           [    CopyCountW-1:0] combos;
  logic                                tcam_first;
  logic                                tcam_next;
  logic                                tcam_valid;
  logic           [    2*TcamRawW-1:0] tcam_data;
  logic                                tcam_last;
  logic                                place_req_valid;
  logic                                place_req_ready;
  fa_place_op_e                        place_req_op;
  fa_copy_t                            place_req_copy;
  logic           [     SlotAddrW-1:0] place_req_addr;
  logic                                place_req_pair;
  logic           [    ActionIdxW-1:0] place_req_action;
  logic                                place_done;
  logic                                place_ok;
  logic           [     SlotAddrW-1:0] place_addr;
  logic                                move_valid;
  logic                                move_ready;
  logic           [         RuleW-1:0] move_rule;
  logic           [     SlotAddrW-1:0] move_from;
  logic           [     SlotAddrW-1:0] move_to;

  // TCAM space
  logic                                space_valid;
  logic           [      TcamOccW-1:0] free_entries;
  logic           [      TcamOccW-1:0] free_pairs;
  logic           [      TcamIdxW-1:0] lowest_entry;
  logic           [      TcamIdxW-1:0] lowest_pair;
  logic                                op_pending;

  // Completions
  logic                                exec_cpl_valid;
  fa_cpl_t                             exec_cpl;
  logic                                seq_cpl_valid;
  fa_cpl_t                             seq_cpl;

  // Dispatch, operation port, occupancy and TCAM space
  fa_op_port u_op_port (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .cmd_valid_i            (cmd_valid_i),
      .cmd_opcode_i           (cmd_i.opcode),
      .cmd_ready_o            (cmd_ready_o),
      .exec_start_o           (exec_start),
      .seq_start_o            (seq_start),
      .exec_busy_i            (exec_busy),
      .seq_busy_i             (seq_busy),
      .engine_busy_o          (engine_busy_o),
      .fix_pending_i          (fix_head_valid),
      .fix_start_o            (fix_start),
      .fix_busy_i             (fix_busy),
      .walk_en_i              (walk_en_i),
      .walk_grant_o           (walk_grant),
      .walk_done_i            (walk_done),
      .exec_cpl_valid_i       (exec_cpl_valid),
      .exec_cpl_i             (exec_cpl),
      .seq_cpl_valid_i        (seq_cpl_valid),
      .seq_cpl_i              (seq_cpl),
      .cpl_valid_o            (cpl_valid_o),
      .cpl_o                  (cpl_o),
      .cpl_ready_i            (cpl_ready_i),
      .op_valid_o             (op_valid_o),
      .op_o                   (op_o),
      .op_ready_i             (op_ready_i),
      .op_wdata_o             (op_wdata_o),
      .settling_o             (settling),
      .op_pending_o           (op_pending),
      .exec_op_valid_i        (exec_op_valid),
      .exec_op_i              (exec_op),
      .exec_op_ready_o        (exec_op_ready),
      .exec_op_wdata_i        (exec_op_wdata),
      .exec_op_keep_i         (exec_op_keep),
      .exec_occ_delta_i       (exec_occ_delta),
      .seq_op_valid_i         (seq_op_valid),
      .seq_op_i               (seq_op),
      .seq_op_ready_o         (seq_op_ready),
      .seq_op_wdata_i         (seq_op_wdata),
      .seq_op_keep_i          (seq_op_keep),
      .placer_op_valid_i      (placer_op_valid),
      .placer_op_i            (placer_op),
      .placer_op_ready_o      (placer_op_ready),
      .placer_op_wdata_i      (placer_op_wdata),
      .placer_op_keep_i       (placer_op_keep),
      .placer_occ_delta_i     (placer_occ_delta),
      .fix_op_valid_i         (fix_op_valid),
      .fix_op_i               (fix_op),
      .fix_op_ready_o         (fix_op_ready),
      .fix_op_wdata_i         (fix_op_wdata),
      .fix_op_keep_i          (fix_op_keep),
      .range_wr_valid_i       (range_wr_valid),
      .range_wr_ready_o       (range_wr_ready),
      .range_wr_index_i       (range_wr_index),
      .range_wr_cfg_i         (range_wr_cfg),
      .bank_rd_valid_i        (bank_rd_valid_i),
      .bank_dec_valid_i       (bank_dec_valid_i),
      .tcam_rd_valid_i        (tcam_rd_valid_i),
      .action_rd_valid_i      (action_rd_valid_i),
      .exec_bank_rd_valid_o   (exec_bank_rd_valid),
      .exec_tcam_rd_valid_o   (exec_tcam_rd_valid),
      .exec_action_rd_valid_o (exec_action_rd_valid),
      .seq_tcam_rd_valid_o    (seq_tcam_rd_valid),
      .fix_bank_rd_valid_o    (fix_bank_rd_valid),
      .exec_bank_dec_valid_o  (exec_bank_dec_valid),
      .seq_bank_dec_valid_o   (seq_bank_dec_valid),
      .placer_bank_dec_valid_o(placer_bank_dec_valid),
      .fix_bank_dec_valid_o   (fix_bank_dec_valid),
      .fix_action_rd_valid_o  (fix_action_rd_valid),
      .exec_dir_valid_i       (exec_dir_valid),
      .exec_dir_op_i          (exec_dir_op),
      .exec_dir_rule_i        (exec_dir_rule),
      .exec_dir_entry_i       (exec_dir_entry),
      .exec_dir_raw_i         (exec_dir_raw),
      .exec_dir_check_i       (exec_dir_check),
      .exec_dir_addr_i        (exec_dir_addr),
      .exec_dir_ready_o       (exec_dir_ready),
      .exec_dir_done_o        (exec_dir_done),
      .seq_dir_valid_i        (seq_dir_valid),
      .seq_dir_op_i           (seq_dir_op),
      .seq_dir_rule_i         (seq_dir_rule),
      .seq_dir_entry_i        (seq_dir_entry),
      .seq_dir_addr_i         (seq_dir_addr),
      .seq_dir_ready_o        (seq_dir_ready),
      .seq_dir_done_o         (seq_dir_done),
      .dir_req_valid_o        (dir_req_valid),
      .dir_req_ready_i        (dir_req_ready),
      .dir_req_op_o           (dir_req_op),
      .dir_req_rule_o         (dir_req_rule),
      .dir_req_entry_o        (dir_req_entry),
      .dir_req_raw_o          (dir_req_raw),
      .dir_req_check_o        (dir_req_check),
      .dir_req_addr_o         (dir_req_addr),
      .dir_done_i             (dir_done),
      .dir_init_we_o          (walk_dir_we),
      .dir_init_addr_o        (walk_dir_addr),
      .init_busy_o            (init_busy_o),
      .bank_occ_o             (bank_occ_o),
      .tcam_occ_o             (tcam_occ_o),
      .space_valid_o          (space_valid),
      .free_entries_o         (free_entries),
      .free_pairs_o           (free_pairs),
      .lowest_entry_o         (lowest_entry),
      .lowest_pair_o          (lowest_pair)
  );

  // Table, raw, counter and policer commands
  fa_cmd_exec u_cmd_exec (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_i           (exec_start),
      .cmd_i             (cmd_i),
      .busy_o            (exec_busy),
      .cpl_valid_o       (exec_cpl_valid),
      .cpl_o             (exec_cpl),
      .cpl_ready_i       (cpl_ready_i),
      .op_valid_o        (exec_op_valid),
      .op_o              (exec_op),
      .op_ready_i        (exec_op_ready),
      .op_wdata_o        (exec_op_wdata),
      .op_keep_o         (exec_op_keep),
      .op_occ_delta_o    (exec_occ_delta),
      .settling_i        (settling),
      .bank_rd_valid_i   (exec_bank_rd_valid),
      .bank_rdata_i      (bank_rdata_i),
      .bank_dec_valid_i  (exec_bank_dec_valid),
      .bank_dec_rdata_i  (bank_dec_rdata_i),
      .bank_dec_status_i (bank_dec_status_i),
      .tcam_rd_valid_i   (exec_tcam_rd_valid),
      .tcam_rdata_i      (tcam_rdata_i),
      .action_rd_valid_i (exec_action_rd_valid),
      .action_rdata_i    (action_rdata_i),
      .action_status_i   (action_status_i),
      .cnt_rd_valid_i    (cnt_rd_valid_i),
      .cnt_rdata_i       (cnt_rdata_i),
      .cnt_status_i      (cnt_status_i),
      .cnt_raw_i         (cnt_raw_i),
      .pol_rd_valid_i    (pol_rd_valid_i),
      .pol_rdata_i       (pol_rdata_i),
      .range_cfg_i       (range_cfg_i),
      .ref_count_i       (ref_count),
      .raw_count_we_o    (raw_count_we),
      .raw_index_o       (raw_index),
      .raw_count_o       (raw_count),
      .bank_occ_i        (bank_occ_o),
      .dir_req_valid_o   (exec_dir_valid),
      .dir_req_ready_i   (exec_dir_ready),
      .dir_req_op_o      (exec_dir_op),
      .dir_req_rule_o    (exec_dir_rule),
      .dir_req_entry_o   (exec_dir_entry),
      .dir_req_raw_o     (exec_dir_raw),
      .dir_req_check_o   (exec_dir_check),
      .dir_req_link_o    (exec_dir_link),
      .dir_req_addr_o    (exec_dir_addr),
      .dir_done_i        (exec_dir_done),
      .dir_entry_word_i  (dir_entry_word),
      .dir_entry_status_i(dir_entry_status),
      .dir_link_word_i   (dir_link_word),
      .dir_link_status_i (dir_link_status)
  );

  // Insert, delete and modify action
  fa_rule_seq u_rule_seq (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_i           (seq_start),
      .cmd_i             (cmd_i),
      .range_limit_i     (range_limit_i),
      .busy_o            (seq_busy),
      .cpl_valid_o       (seq_cpl_valid),
      .cpl_o             (seq_cpl),
      .cpl_ready_i       (cpl_ready_i),
      .op_pending_i      (op_pending),
      .rule_o            (rule),
      .range_limit_o     (seq_range_limit),
      .dir_req_valid_o   (seq_dir_valid),
      .dir_req_ready_i   (seq_dir_ready),
      .dir_req_op_o      (seq_dir_op),
      .dir_req_rule_o    (seq_dir_rule),
      .dir_req_entry_o   (seq_dir_entry),
      .dir_req_addr_o    (seq_dir_addr),
      .dir_req_from_o    (seq_dir_from),
      .dir_done_i        (seq_dir_done),
      .dir_entry_i       (dir_entry),
      .dir_entry_status_i(dir_entry_status),
      .dir_link_i        (dir_link),
      .dir_link_status_i (dir_link_status),
      .dir_walk_valid_i  (dir_walk_valid),
      .dir_walk_addr_i   (dir_walk_addr),
      .plan_o            (plan),
      .retry_o           (retry),
      .release_o         (release_req),
      .release_plan_o    (release_plan),
      .planner_done_i    (planner_done),
      .planner_ok_i      (planner_ok),
      .planner_plan_i    (planner_plan),
      .rank_o            (rank),
      .rank_done_i       (rank_done),
      .part_valid_i      (part_valid),
      .part_i            (part),
      .part_copies_i     (part_copies),
      .part_drop_o       (part_drop),
      .copy_first_o      (copy_first),
      .copy_next_o       (copy_next),
      .copy_valid_i      (copy_valid),
      .copy_i            (copy),
      .copy_last_i       (copy_last),
      .combos_i          (combos),
      .tcam_first_o      (tcam_first),
      .tcam_next_o       (tcam_next),
      .tcam_valid_i      (tcam_valid),
      .tcam_data_i       (tcam_data),
      .tcam_last_i       (tcam_last),
      .place_req_valid_o (place_req_valid),
      .place_req_ready_i (place_req_ready),
      .place_req_op_o    (place_req_op),
      .place_req_copy_o  (place_req_copy),
      .place_req_addr_o  (place_req_addr),
      .place_req_pair_o  (place_req_pair),
      .place_req_action_o(place_req_action),
      .place_done_i      (place_done),
      .place_ok_i        (place_ok),
      .place_addr_i      (place_addr),
      .move_valid_i      (move_valid),
      .move_ready_o      (move_ready),
      .move_rule_i       (move_rule),
      .move_from_i       (move_from),
      .move_to_i         (move_to),
      .op_valid_o        (seq_op_valid),
      .op_o              (seq_op),
      .op_ready_i        (seq_op_ready),
      .op_wdata_o        (seq_op_wdata),
      .op_keep_o         (seq_op_keep),
      .bank_dec_valid_i  (seq_bank_dec_valid),
      .bank_dec_rdata_i  (bank_dec_rdata_i),
      .bank_dec_status_i (bank_dec_status_i),
      .tcam_rd_valid_i   (seq_tcam_rd_valid),
      .tcam_rdata_i      (tcam_rdata_i),
      .space_valid_i     (space_valid),
      .free_entries_i    (free_entries),
      .free_pairs_i      (free_pairs),
      .lowest_entry_i    (lowest_entry),
      .lowest_pair_i     (lowest_pair)
  );

  // Rule directory and copy links
  fa_rule_dir u_rule_dir (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_we_i       (walk_dir_we),
      .init_addr_i     (walk_dir_addr),
      .req_valid_i     (dir_req_valid),
      .req_ready_o     (dir_req_ready),
      .req_op_i        (dir_req_op),
      .req_rule_i      (dir_req_rule),
      .req_entry_i     (dir_req_entry),
      .req_raw_i       (dir_req_raw),
      .req_check_i     (dir_req_check),
      .req_link_i      (exec_dir_link),
      .req_addr_i      (dir_req_addr),
      .req_from_i      (seq_dir_from),
      .done_o          (dir_done),
      .entry_o         (dir_entry),
      .entry_status_o  (dir_entry_status),
      .entry_word_o    (dir_entry_word),
      .link_o          (dir_link),
      .link_status_o   (dir_link_status),
      .link_word_o     (dir_link_word),
      .walk_valid_o    (dir_walk_valid),
      .walk_addr_o     (dir_walk_addr),
      .walk_grant_i    (walk_grant),
      .walk_done_o     (walk_done),
      .walk_cor_event_o(walk_cor_event_o),
      .walk_unc_event_o(walk_unc_event_o),
      .walk_next_o     (walk_next_o),
      .walk_passes_o   (walk_passes_o)
  );

  // Range expansion and checkers
  fa_range_planner u_range_planner (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .plan_i          (plan),
      .rule_i          (rule),
      .range_limit_i   (seq_range_limit),
      .retry_i         (retry),
      .release_i       (release_req),
      .release_plan_i  (release_plan),
      .busy_o          (planner_busy),
      .done_o          (planner_done),
      .ok_o            (planner_ok),
      .plan_o          (planner_plan),
      .sport_count_o   (sport_count),
      .dport_count_o   (dport_count),
      .range_wr_valid_o(range_wr_valid),
      .range_wr_ready_i(range_wr_ready),
      .range_wr_index_o(range_wr_index),
      .range_wr_cfg_o  (range_wr_cfg),
      .raw_count_we_i  (raw_count_we),
      .raw_index_i     (raw_index),
      .raw_count_i     (raw_count),
      .ref_count_o     (ref_count),
      .range_cfg_i     (range_cfg_i)
  );

  // Partition ranking, copies and TCAM entries
  fa_copy_gen u_copy_gen (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rule_i       (rule),
      .plan_i       (planner_plan),
      .sport_count_i(sport_count),
      .dport_count_i(dport_count),
      .part_cfg_i   (part_cfg_i),
      .bank_occ_i   (bank_occ_o),
      .rank_i       (rank),
      .rank_done_o  (rank_done),
      .part_valid_o (part_valid),
      .part_o       (part),
      .part_copies_o(part_copies),
      .part_drop_i  (part_drop),
      .copy_first_i (copy_first),
      .copy_next_i  (copy_next),
      .copy_valid_o (copy_valid),
      .copy_o       (copy),
      .copy_last_o  (copy_last),
      .combos_o     (combos),
      .tcam_first_i (tcam_first),
      .tcam_next_i  (tcam_next),
      .tcam_valid_o (tcam_valid),
      .tcam_data_o  (tcam_data),
      .tcam_last_o  (tcam_last)
  );

  // Bucket reads and writes of placement
  fa_slot_placer u_slot_placer (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .req_valid_i      (place_req_valid),
      .req_ready_o      (place_req_ready),
      .req_op_i         (place_req_op),
      .req_copy_i       (place_req_copy),
      .req_addr_i       (place_req_addr),
      .req_pair_i       (place_req_pair),
      .req_action_i     (place_req_action),
      .done_o           (place_done),
      .ok_o             (place_ok),
      .addr_o           (place_addr),
      .move_valid_o     (move_valid),
      .move_ready_i     (move_ready),
      .move_rule_o      (move_rule),
      .move_from_o      (move_from),
      .move_to_o        (move_to),
      .op_valid_o       (placer_op_valid),
      .op_o             (placer_op),
      .op_ready_i       (placer_op_ready),
      .op_wdata_o       (placer_op_wdata),
      .op_keep_o        (placer_op_keep),
      .op_occ_delta_o   (placer_occ_delta),
      .bank_dec_valid_i (placer_bank_dec_valid),
      .bank_dec_rdata_i (bank_dec_rdata_i),
      .bank_dec_status_i(bank_dec_status_i)
  );

  // Fix queue and hard-error table
  fa_fix_queue #(
      .PostDistance(PostDistance)
  ) u_fix_queue (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .init_busy_i         (init_busy_o),
      .fix_bucket_i        (fix_bucket_i),
      .fix_action_i        (fix_action_i),
      .fix_drop_o          (fix_drop_o),
      .head_valid_o        (fix_head_valid),
      .head_action_o       (fix_head_action),
      .head_index_o        (fix_head_index),
      .pop_i               (fix_start),
      .active_banks_o      (fix_banks),
      .fix_write_i         (fix_write),
      .fix_done_i          (fix_done),
      .fix_written_i       (fix_written),
      .fix_action_written_i(fix_action_written),
      .scrub_wrap_i        (scrub_wrap_i),
      .hard_event_o        (hard_event_o)
  );

  // Bucket and action word repair
  fa_fix_seq u_fix_seq (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (fix_start),
      .action_i         (fix_head_action),
      .index_i          (fix_head_index),
      .banks_i          (fix_banks),
      .busy_o           (fix_busy),
      .write_o          (fix_write),
      .done_o           (fix_done),
      .written_o        (fix_written),
      .action_written_o (fix_action_written),
      .op_valid_o       (fix_op_valid),
      .op_o             (fix_op),
      .op_ready_i       (fix_op_ready),
      .op_wdata_o       (fix_op_wdata),
      .op_keep_o        (fix_op_keep),
      .bank_rd_valid_i  (fix_bank_rd_valid),
      .bank_rdata_i     (bank_rdata_i),
      .bank_dec_valid_i (fix_bank_dec_valid),
      .bank_dec_rdata_i (bank_dec_rdata_i),
      .bank_dec_status_i(bank_dec_status_i),
      .action_rd_valid_i(fix_action_rd_valid),
      .action_dec_i     (action_dec_i),
      .action_status_i  (action_status_i)
  );

  // Assertions
`ifndef SYNTHESIS
  logic [PostDistance-1:0] op_in_s1_q;

  // Follow each engine operation from S1 to the cycle in which the lookup path posts its fixes.
  // Engine operations never post, so a post in that cycle means that PostDistance is wrong.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_in_s1_q <= '0;
    end else begin
      op_in_s1_q <= {op_in_s1_q[PostDistance-2:0], op_valid_o && op_ready_i};
    end
  end

  logic                  seq_dir_seen;
  logic                  raw_dir_written_q;
  logic [CopyCountW-1:0] walk_count_q;
  logic [CopyCountW-1:0] walk_copies_q;
  logic                  walk_open_q;
  logic                  walk_end;
  logic                  walk_refused;
  logic [CopyCountW-1:0] walk_copies;

  assign seq_dir_seen = seq_busy && dir_done;

  // Count the copies of each walk of the directory's copy list
  // A raw directory write can leave a list that does not match its count, and the walk then
  // ends early by design, so the count is only compared while no raw write has been made. A walk
  // whose entry fails at its start visits no copy whatever the count.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_dir_written_q <= 1'b0;
      walk_open_q       <= 1'b0;
      walk_count_q      <= '0;
      walk_copies_q     <= '0;
    end else begin
      if (dir_req_valid && dir_req_ready && !seq_busy &&
          dir_req_op inside {DIR_OP_WRITE, DIR_OP_LINK_WRITE}) begin
        raw_dir_written_q <= 1'b1;
      end
      if (dir_req_valid && dir_req_ready && dir_req_op == DIR_OP_FIRST) begin
        walk_open_q  <= 1'b1;
        walk_count_q <= '0;
      end
      if (seq_dir_seen && walk_open_q && dir_walk_valid) begin
        walk_count_q <= walk_count_q + 1'b1;
      end
      if (seq_dir_seen && walk_open_q && walk_count_q == '0) begin
        walk_copies_q <= dir_entry.copies;
      end
      if (walk_end) begin
        walk_open_q <= 1'b0;
      end
    end
  end

  assign walk_end = seq_dir_seen && walk_open_q && !dir_walk_valid;
  assign walk_copies = (walk_count_q == '0) ? dir_entry.copies : walk_copies_q;
  assign walk_refused = (walk_count_q == '0) && dir_entry_status == ECC_UNCORRECTABLE;
`endif

  `FA_ASSERT(WalkCountMatches,
             walk_end && !raw_dir_written_q && !walk_refused |-> walk_count_q == walk_copies,
             clk_i, rst_ni)
  `FA_ASSERT(NoPostFromEngineOp,
             op_in_s1_q[PostDistance-1] |-> !fix_bucket_i.valid && !fix_action_i.valid, clk_i,
             rst_ni)
  `FA_ASSERT(PlannerIdleAtPop, cmd_valid_i && cmd_ready_o |-> !planner_busy, clk_i, rst_ni)

endmodule
