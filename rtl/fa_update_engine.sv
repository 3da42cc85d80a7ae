// Update engine

`include "fa_assert.svh"

module fa_update_engine
  import fa_pkg::*;
#(
    localparam int unsigned WordW = 128
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // Command and completion queues
    input  logic                              cmd_valid_i,
    input  fa_cmd_t                           cmd_i,
    output logic                              cmd_ready_o,
    output logic                              cpl_valid_o,
    output fa_cpl_t                           cpl_o,
    input  logic                              cpl_ready_i,
    input  logic            [RangeLimitW-1:0] range_limit_i,
    // Pipeline operations
    output logic                              op_valid_o,
    output fa_op_t                            op_o,
    input  logic                              op_ready_i,
    output logic            [    BucketW-1:0] op_wdata_o,
    // Read returns
    input  logic                              bank_rd_valid_i,
    input  logic            [    BucketW-1:0] bank_rdata_i     [     NumBanks],
    input  logic                              tcam_rd_valid_i,
    input  logic            [      WordW-1:0] tcam_rdata_i,
    input  logic                              action_rd_valid_i,
    input  fa_action_word_t                   action_rdata_i,
    input  logic                              cnt_rd_valid_i,
    input  fa_cnt_pair_t                      cnt_rdata_i,
    input  logic                              pol_rd_valid_i,
    input  fa_pol_tokens_t                    pol_rdata_i,
    input  fa_range_cfg_t                     range_cfg_i      [    NumRanges],
    input  fa_part_cfg_t                      part_cfg_i       [NumPartitions],
    // Status
    output logic                              init_busy_o,
    output logic                              engine_busy_o,
    output logic            [       OccW-1:0] bank_occ_o       [     NumBanks],
    output logic            [   TcamOccW-1:0] tcam_occ_o
);

  localparam int unsigned SettleW = $clog2(OpSettleCycles + 1);
  localparam logic [SettleW-1:0] SettleLoad = SettleW'(OpSettleCycles);
  localparam int unsigned OccDeltaW = 4;

  typedef enum logic [2:0] {
    OWN_NONE,
    OWN_EXEC,
    OWN_SEQ,
    OWN_PLACER,
    OWN_PLANNER
  } owner_e;

  function automatic logic op_has_wdata(fa_op_kind_e kind);
    return kind inside {OP_BANK_WRITE, OP_TCAM_WRITE, OP_RANGE_WRITE, OP_PART_WRITE,
                        OP_ACTION_WRITE, OP_DEFAULT_WRITE, OP_COUNTER, OP_POLICER};
  endfunction

  function automatic logic place_opcode(fa_opcode_e opcode);
    return opcode inside {OPC_INSERT, OPC_DELETE, OPC_MODIFY_ACTION};
  endfunction

  // Init walker
  logic               walk_op_valid;
  fa_op_t             walk_op;
  logic               walk_dir_we;
  logic   [RuleW-1:0] walk_dir_addr;

  fa_init_walker u_init_walker (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .op_valid_o(walk_op_valid),
      .op_o      (walk_op),
      .op_ready_i(op_ready_i && init_busy_o),
      .dir_we_o  (walk_dir_we),
      .dir_addr_o(walk_dir_addr),
      .busy_o    (init_busy_o)
  );

  // Command dispatch
  logic pop;
  logic exec_start;
  logic seq_start;
  logic exec_busy;
  logic seq_busy;
  logic settle_idle;

  assign pop = cmd_valid_i && cmd_ready_o;
  assign exec_start = pop && !place_opcode(cmd_i.opcode);
  assign seq_start = pop && place_opcode(cmd_i.opcode);
  assign cmd_ready_o = !init_busy_o && !exec_busy && !seq_busy && settle_idle && cpl_ready_i;
  assign engine_busy_o = exec_busy || seq_busy;

  // Operation requesters
  logic                              exec_op_valid;
  fa_op_t                            exec_op;
  logic                              exec_op_ready;
  logic           [     BucketW-1:0] exec_op_wdata;
  logic signed    [   OccDeltaW-1:0] exec_occ_delta;
  logic                              seq_op_valid;
  fa_op_t                            seq_op;
  logic                              seq_op_ready;
  logic           [     BucketW-1:0] seq_op_wdata;
  logic                              placer_op_valid;
  fa_op_t                            placer_op;
  logic                              placer_op_ready;
  logic           [     BucketW-1:0] placer_op_wdata;
  logic signed    [   OccDeltaW-1:0] placer_occ_delta;
  logic                              range_wr_valid;
  logic                              range_wr_ready;
  logic           [   RangeIdxW-1:0] range_wr_index;
  fa_range_cfg_t                     range_wr_cfg;
  logic                              planner_op_valid;
  fa_op_t                            planner_op;
  logic                              planner_op_ready;
  logic           [     BucketW-1:0] planner_op_wdata;

  // Read returns, each to the owner of the read
  logic                              exec_bank_rd_valid;
  logic                              exec_tcam_rd_valid;
  logic                              exec_action_rd_valid;
  logic                              seq_tcam_rd_valid;
  logic                              seq_bank_rd_valid;
  logic                              placer_bank_rd_valid;

  // Directory port, shared by the raw commands and the sequencer
  logic                              exec_dir_valid;
  fa_dir_op_e                        exec_dir_op;
  logic           [       RuleW-1:0] exec_dir_rule;
  fa_dir_entry_t                     exec_dir_entry;
  logic                              exec_dir_flip;
  fa_link_t                          exec_dir_link;
  fa_copy_addr_t                     exec_dir_addr;
  logic                              seq_dir_valid;
  fa_dir_op_e                        seq_dir_op;
  logic           [       RuleW-1:0] seq_dir_rule;
  fa_dir_entry_t                     seq_dir_entry;
  fa_copy_addr_t                     seq_dir_addr;
  logic           [   SlotAddrW-1:0] seq_dir_from;
  logic                              dir_req_valid;
  logic                              dir_req_ready;
  fa_dir_op_e                        dir_req_op;
  logic           [       RuleW-1:0] dir_req_rule;
  fa_dir_entry_t                     dir_req_entry;
  fa_copy_addr_t                     dir_req_addr;
  logic           [   SlotAddrW-1:0] dir_req_from;
  logic                              dir_done;
  fa_dir_entry_t                     dir_entry;
  logic                              dir_entry_ok;
  fa_link_t                          dir_link;
  logic                              dir_link_ok;
  logic                              dir_walk_valid;
  fa_copy_addr_t                     dir_walk_addr;

  // Placement units
  fa_rule_t                          rule;
  logic                              plan;
  logic                              retry;
  logic                              release_req;
  fa_range_plan_t                    release_plan;
  logic           [ RangeLimitW-1:0] seq_range_limit;
  logic                              planner_busy;
  logic                              planner_done;
  logic                              planner_ok;
  fa_range_plan_t                    planner_plan;
  logic           [PrefixCountW-1:0] sport_count;
  logic           [PrefixCountW-1:0] dport_count;
  logic                              raw_count_we;
  logic           [   RangeIdxW-1:0] raw_index;
  logic           [   RefCountW-1:0] raw_count;
  logic           [   RefCountW-1:0] ref_count            [NumRanges];
  logic                              rank;
  logic                              rank_done;
  logic                              part_valid;
  logic           [    PartIdxW-1:0] part;
  logic           [  CopyCountW-1:0] part_copies;
  logic                              part_drop;
  logic                              copy_first;
  logic                              copy_next;
  logic                              copy_valid;
  fa_copy_t                          copy;
  logic                              copy_last;
  logic           [  CopyCountW-1:0] combos;
  logic                              tcam_first;
  logic                              tcam_next;
  logic                              tcam_valid;
  logic           [  2*TcamRawW-1:0] tcam_data;
  logic                              tcam_last;
  logic                              place_req_valid;
  logic                              place_req_ready;
  fa_place_op_e                      place_req_op;
  fa_copy_t                          place_req_copy;
  logic           [   SlotAddrW-1:0] place_req_addr;
  logic                              place_req_pair;
  logic           [  ActionIdxW-1:0] place_req_action;
  logic                              place_done;
  logic                              place_ok;
  logic           [   SlotAddrW-1:0] place_addr;
  logic                              move_valid;
  logic                              move_ready;
  logic           [       RuleW-1:0] move_rule;
  logic           [   SlotAddrW-1:0] move_from;
  logic           [   SlotAddrW-1:0] move_to;

  // TCAM space
  logic                              tcam_write;
  logic                              space_valid;
  logic           [    TcamOccW-1:0] free_entries;
  logic           [    TcamOccW-1:0] free_pairs;
  logic                              entry_found;
  logic           [    TcamIdxW-1:0] lowest_entry;
  logic                              pair_found;
  logic           [    TcamIdxW-1:0] lowest_pair;
  logic                              op_pending;

  // Completions
  logic                              exec_cpl_valid;
  fa_cpl_t                           exec_cpl;
  logic                              seq_cpl_valid;
  fa_cpl_t                           seq_cpl;

  // Operation port state
  owner_e                            owner_q;
  owner_e                            owner_d;
  owner_e                            pick;
  logic           [     SettleW-1:0] settle_q;
  logic                              settle_wdata_q;
  logic                              owner_valid;
  fa_op_t                            owner_op;
  logic           [     BucketW-1:0] owner_wdata;
  logic                              port_load;
  logic                              port_valid_q;
  fa_op_t                            port_op_q;
  logic           [     BucketW-1:0] port_wdata_q;
  logic                              op_accept;

  // Table, raw, counter and policer commands
  fa_cmd_exec u_cmd_exec (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (exec_start),
      .cmd_i            (cmd_i),
      .busy_o           (exec_busy),
      .cpl_valid_o      (exec_cpl_valid),
      .cpl_o            (exec_cpl),
      .cpl_ready_i      (cpl_ready_i),
      .op_valid_o       (exec_op_valid),
      .op_o             (exec_op),
      .op_ready_i       (exec_op_ready),
      .op_wdata_o       (exec_op_wdata),
      .op_occ_delta_o   (exec_occ_delta),
      .settling_i       (!settle_idle),
      .bank_rd_valid_i  (exec_bank_rd_valid),
      .bank_rdata_i     (bank_rdata_i),
      .tcam_rd_valid_i  (exec_tcam_rd_valid),
      .tcam_rdata_i     (tcam_rdata_i),
      .action_rd_valid_i(exec_action_rd_valid),
      .action_rdata_i   (action_rdata_i),
      .cnt_rd_valid_i   (cnt_rd_valid_i),
      .cnt_rdata_i      (cnt_rdata_i),
      .pol_rd_valid_i   (pol_rd_valid_i),
      .pol_rdata_i      (pol_rdata_i),
      .range_cfg_i      (range_cfg_i),
      .ref_count_i      (ref_count),
      .raw_count_we_o   (raw_count_we),
      .raw_index_o      (raw_index),
      .raw_count_o      (raw_count),
      .bank_occ_i       (bank_occ_o),
      .dir_req_valid_o  (exec_dir_valid),
      .dir_req_ready_i  (dir_req_ready && !seq_busy),
      .dir_req_op_o     (exec_dir_op),
      .dir_req_rule_o   (exec_dir_rule),
      .dir_req_entry_o  (exec_dir_entry),
      .dir_req_flip_o   (exec_dir_flip),
      .dir_req_link_o   (exec_dir_link),
      .dir_req_addr_o   (exec_dir_addr),
      .dir_done_i       (dir_done && !seq_busy),
      .dir_entry_i      (dir_entry),
      .dir_entry_ok_i   (dir_entry_ok),
      .dir_link_i       (dir_link),
      .dir_link_ok_i    (dir_link_ok)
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
      .dir_req_ready_i   (dir_req_ready && seq_busy),
      .dir_req_op_o      (seq_dir_op),
      .dir_req_rule_o    (seq_dir_rule),
      .dir_req_entry_o   (seq_dir_entry),
      .dir_req_addr_o    (seq_dir_addr),
      .dir_req_from_o    (seq_dir_from),
      .dir_done_i        (dir_done && seq_busy),
      .dir_entry_i       (dir_entry),
      .dir_entry_ok_i    (dir_entry_ok),
      .dir_link_i        (dir_link),
      .dir_link_ok_i     (dir_link_ok),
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
      .bank_rd_valid_i   (seq_bank_rd_valid),
      .bank_rdata_i      (bank_rdata_i),
      .tcam_rd_valid_i   (seq_tcam_rd_valid),
      .tcam_rdata_i      (tcam_rdata_i),
      .space_valid_i     (space_valid),
      .free_entries_i    (free_entries),
      .free_pairs_i      (free_pairs),
      .lowest_entry_i    (lowest_entry),
      .lowest_pair_i     (lowest_pair)
  );

  // Rule directory and copy links
  assign dir_req_valid = seq_busy ? seq_dir_valid : exec_dir_valid;
  assign dir_req_op    = seq_busy ? seq_dir_op : exec_dir_op;
  assign dir_req_rule  = seq_busy ? seq_dir_rule : exec_dir_rule;
  assign dir_req_entry = seq_busy ? seq_dir_entry : exec_dir_entry;
  assign dir_req_addr  = seq_busy ? seq_dir_addr : exec_dir_addr;
  assign dir_req_from  = seq_dir_from;

  fa_rule_dir u_rule_dir (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .init_we_i   (walk_dir_we),
      .init_addr_i (walk_dir_addr),
      .req_valid_i (dir_req_valid),
      .req_ready_o (dir_req_ready),
      .req_op_i    (dir_req_op),
      .req_rule_i  (dir_req_rule),
      .req_entry_i (dir_req_entry),
      .req_flip_i  (exec_dir_flip && !seq_busy),
      .req_link_i  (exec_dir_link),
      .req_addr_i  (dir_req_addr),
      .req_from_i  (dir_req_from),
      .done_o      (dir_done),
      .entry_o     (dir_entry),
      .entry_ok_o  (dir_entry_ok),
      .link_o      (dir_link),
      .link_ok_o   (dir_link_ok),
      .walk_valid_o(dir_walk_valid),
      .walk_addr_o (dir_walk_addr)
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
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .req_valid_i    (place_req_valid),
      .req_ready_o    (place_req_ready),
      .req_op_i       (place_req_op),
      .req_copy_i     (place_req_copy),
      .req_addr_i     (place_req_addr),
      .req_pair_i     (place_req_pair),
      .req_action_i   (place_req_action),
      .done_o         (place_done),
      .ok_o           (place_ok),
      .addr_o         (place_addr),
      .move_valid_o   (move_valid),
      .move_ready_i   (move_ready),
      .move_rule_o    (move_rule),
      .move_from_o    (move_from),
      .move_to_o      (move_to),
      .op_valid_o     (placer_op_valid),
      .op_o           (placer_op),
      .op_ready_i     (placer_op_ready),
      .op_wdata_o     (placer_op_wdata),
      .op_occ_delta_o (placer_occ_delta),
      .bank_rd_valid_i(placer_bank_rd_valid),
      .bank_rdata_i   (bank_rdata_i)
  );

  // Buffer each checker write of the planner
  // The planner may change its outputs once its write is accepted, so the write is held here
  // for the settle window. Its ready follows the pipeline's acceptance, which keeps the
  // planner's done behind its last operation.
  logic                          range_buf_valid_q;
  logic          [RangeIdxW-1:0] range_buf_index_q;
  fa_range_cfg_t                 range_buf_cfg_q;
  logic                          range_buf_load;

  assign range_buf_load = range_wr_valid && !range_buf_valid_q && !range_wr_ready && settle_idle &&
      owner_q != OWN_PLANNER;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      range_buf_valid_q <= 1'b0;
    end else if (range_buf_load) begin
      range_buf_valid_q <= 1'b1;
    end else if (planner_op_ready) begin
      range_buf_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (range_buf_load) begin
      range_buf_index_q <= range_wr_index;
      range_buf_cfg_q   <= range_wr_cfg;
    end
  end

  assign range_wr_ready   = planner_op_ready;
  assign planner_op_valid = range_buf_valid_q;

  always_comb begin
    planner_op       = '0;
    planner_op.kind  = OP_RANGE_WRITE;
    planner_op.index = RuleW'(range_buf_index_q);
  end

  assign planner_op_wdata = BucketW'({range_buf_cfg_q});

  // Pick the next owner of the operation port
  always_comb begin
    if (placer_op_valid) begin
      pick = OWN_PLACER;
    end else if (planner_op_valid) begin
      pick = OWN_PLANNER;
    end else if (seq_op_valid) begin
      pick = OWN_SEQ;
    end else if (exec_op_valid) begin
      pick = OWN_EXEC;
    end else begin
      pick = OWN_NONE;
    end
  end

  // Take an owner while the port is free and keep it to the end of the settle window
  always_comb begin
    owner_d = owner_q;
    if (settle_q == SettleW'(1)) begin
      owner_d = OWN_NONE;
    end else if (owner_q == OWN_NONE && settle_idle) begin
      owner_d = pick;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q <= OWN_NONE;
    end else begin
      owner_q <= owner_d;
    end
  end

  // Select the request of the owner
  always_comb begin
    owner_valid = 1'b0;
    owner_op    = '0;
    owner_wdata = exec_op_wdata;
    unique case (owner_q)
      OWN_EXEC: begin
        owner_valid = exec_op_valid;
        owner_op    = exec_op;
        owner_wdata = exec_op_wdata;
      end
      OWN_SEQ: begin
        owner_valid = seq_op_valid;
        owner_op    = seq_op;
        owner_wdata = seq_op_wdata;
      end
      OWN_PLACER: begin
        owner_valid = placer_op_valid;
        owner_op    = placer_op;
        owner_wdata = placer_op_wdata;
      end
      OWN_PLANNER: begin
        owner_valid = planner_op_valid;
        owner_op    = planner_op;
        owner_wdata = planner_op_wdata;
      end
      default: ;
    endcase
  end

  // Present the owner's operation from registers
  // A request reaches the pipeline a cycle after it is latched, so no requester state drives the
  // S1 select or the configuration writes behind it. The requester keeps its operation and write
  // data until acceptance and through the settle window, so the copies here equal its own, and
  // its acceptance is still the cycle in which the operation enters S1.
  assign settle_idle = settle_q == '0;
  assign port_load   = owner_valid && !port_valid_q && settle_idle;
  assign op_accept   = !init_busy_o && port_valid_q && op_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_valid_q <= 1'b0;
    end else if (op_accept) begin
      port_valid_q <= 1'b0;
    end else if (port_load) begin
      port_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (port_load) begin
      port_op_q <= owner_op;
    end
    port_wdata_q <= owner_wdata;
  end

  assign op_valid_o       = init_busy_o ? walk_op_valid : port_valid_q;
  assign op_o             = init_busy_o ? walk_op : port_op_q;
  assign op_wdata_o       = port_wdata_q;

  assign exec_op_ready    = op_accept && owner_q == OWN_EXEC;
  assign seq_op_ready     = op_accept && owner_q == OWN_SEQ;
  assign placer_op_ready  = op_accept && owner_q == OWN_PLACER;
  assign planner_op_ready = op_accept && owner_q == OWN_PLANNER;

  // Hold off the next op while one settles
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q       <= '0;
      settle_wdata_q <= 1'b0;
    end else if (op_accept) begin
      settle_q       <= SettleLoad;
      settle_wdata_q <= op_has_wdata(port_op_q.kind);
    end else if (settle_q != '0) begin
      settle_q <= settle_q - 1'b1;
      if (settle_q == SettleW'(1)) begin
        settle_wdata_q <= 1'b0;
      end
    end
  end

  assign op_pending = exec_op_valid || seq_op_valid || placer_op_valid || planner_op_valid ||
      range_wr_valid || port_valid_q;

  // Route read data to the owner of the read
  assign exec_bank_rd_valid = bank_rd_valid_i && owner_q == OWN_EXEC;
  assign exec_tcam_rd_valid = tcam_rd_valid_i && owner_q == OWN_EXEC;
  assign exec_action_rd_valid = action_rd_valid_i && owner_q == OWN_EXEC;
  assign seq_tcam_rd_valid = tcam_rd_valid_i && owner_q == OWN_SEQ;
  assign seq_bank_rd_valid = bank_rd_valid_i && owner_q == OWN_SEQ;
  assign placer_bank_rd_valid = bank_rd_valid_i && owner_q == OWN_PLACER;

  // Count bank occupancy
  logic        [     OccW-1:0] bank_occ_q[NumBanks];
  logic signed [OccDeltaW-1:0] occ_delta;

  always_comb begin
    occ_delta = '0;
    if (port_op_q.kind == OP_BANK_WRITE) begin
      if (owner_q == OWN_EXEC) begin
        occ_delta = exec_occ_delta;
      end else if (owner_q == OWN_PLACER) begin
        occ_delta = placer_occ_delta;
      end
    end
  end

  // Register each accepted write before it is counted, to keep the grant and the pipeline's
  // ready off the adders
  logic                        occ_write_q;
  logic        [ NumBanks-1:0] occ_banks_q;
  logic signed [OccDeltaW-1:0] occ_delta_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occ_write_q <= 1'b0;
    end else begin
      occ_write_q <= op_accept && occ_delta != '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (op_accept) begin
      occ_banks_q <= port_op_q.bank_mask;
      occ_delta_q <= occ_delta;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_occ_q <= '{default: '0};
    end else if (occ_write_q) begin
      for (int b = 0; b < NumBanks; b++) begin
        if (occ_banks_q[b]) begin
          bank_occ_q[b] <= bank_occ_q[b] + OccW'(occ_delta_q);
        end
      end
    end
  end

  assign bank_occ_o = bank_occ_q;

  // Follow the state of every TCAM write
  // This reads one field of a whole entry, so the other bits are unused by design.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic fa_slot_state_e entry_state(logic [TcamEntryW-1:0] bits);
    fa_tcam_entry_t entry;
    entry = fa_tcam_entry_t'(bits);
    return entry.state;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign tcam_write = op_accept && port_op_q.kind == OP_TCAM_WRITE;

  fa_tcam_space u_tcam_space (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .write_i       (tcam_write),
      .index_i       (port_op_q.index[TcamIdxW-1:0]),
      .word_mask_i   (port_op_q.word_mask),
      .first_state_i (entry_state(port_wdata_q[TcamEntryW-1:0])),
      .second_state_i(entry_state(port_wdata_q[TcamRawW+:TcamEntryW])),
      .tcam_occ_o    (tcam_occ_o),
      .space_valid_o (space_valid),
      .free_entries_o(free_entries),
      .free_pairs_o  (free_pairs),
      .entry_found_o (entry_found),
      .lowest_entry_o(lowest_entry),
      .pair_found_o  (pair_found),
      .lowest_pair_o (lowest_pair)
  );

  // Post the completion of the unit that ran the command
  assign cpl_valid_o = exec_cpl_valid || seq_cpl_valid;
  assign cpl_o = seq_cpl_valid ? seq_cpl : exec_cpl;

  // Assertions
  logic [NumBanks-1:0] sel_bank_mask;
  logic                seq_dir_seen;

  assign sel_bank_mask = port_op_q.bank_mask;
  assign seq_dir_seen  = seq_busy && dir_done;

`ifndef SYNTHESIS
  logic [           1:0] open_cmds_q;
  logic                  raw_dir_written_q;
  logic [CopyCountW-1:0] walk_count_q;
  logic [CopyCountW-1:0] walk_copies_q;
  logic                  walk_open_q;
  logic                  walk_end;
  logic [CopyCountW-1:0] walk_copies;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_cmds_q <= '0;
    end else begin
      open_cmds_q <= open_cmds_q + 2'(pop) - 2'(cpl_valid_o && cpl_ready_i);
    end
  end

  // Count the copies of each walk of the directory's copy list
  // A raw directory write can leave a list that does not match its count, and the walk then
  // ends early by design, so the count is only compared while no raw write has been made.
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
`endif

  `FA_ASSERT(OpHeld, op_valid_o && !op_ready_i |=> op_valid_o && $stable(op_o) && $stable
                     (op_wdata_o), clk_i, rst_ni)
  `FA_ASSERT(WdataSettled, settle_q != '0 && settle_wdata_q |-> $stable(op_wdata_o), clk_i, rst_ni)
  `FA_ASSERT(WdataFlagOnlyWhileSettling, settle_q == '0 |-> !settle_wdata_q, clk_i, rst_ni)
  `FA_ASSERT(OneOpAtATime, op_valid_o && !init_busy_o |-> settle_q == '0, clk_i, rst_ni)
  `FA_ASSERT(OneOwner, $onehot0({exec_op_valid, seq_op_valid, placer_op_valid, planner_op_valid}),
             clk_i, rst_ni)
  `FA_ASSERT(OwnerKeepsPort, owner_q != OWN_NONE && settle_idle |-> owner_valid, clk_i, rst_ni)
  `FA_ASSERT(AcceptFromOwner, op_accept |-> owner_q != OWN_NONE, clk_i, rst_ni)
  `FA_ASSERT(PortHoldsOwnerOp,
             port_valid_q |-> port_op_q == owner_op && port_wdata_q == owner_wdata, clk_i, rst_ni)
  `FA_ASSERT(ReadsWithinOwner,
             (bank_rd_valid_i || tcam_rd_valid_i || action_rd_valid_i) |-> owner_q != OWN_NONE,
             clk_i, rst_ni)
  `FA_ASSERT(OneUnitBusy, !(exec_busy && seq_busy), clk_i, rst_ni)
  `FA_ASSERT(OneBankWritten,
             op_accept && port_op_q.kind == OP_BANK_WRITE |-> $onehot(sel_bank_mask), clk_i, rst_ni)
  `FA_ASSERT(OccDeltaOnlyOnWrite, op_accept && occ_delta != '0 |-> port_op_q.kind == OP_BANK_WRITE,
             clk_i, rst_ni)
  `FA_ASSERT(InitOpsOnly, init_busy_o && op_valid_o |-> op_o.kind == OP_INIT, clk_i, rst_ni)
  `FA_ASSERT(NoInitOpAfterWalk, !init_busy_o && op_valid_o |-> op_o.kind != OP_INIT, clk_i, rst_ni)
  `FA_ASSERT(NoPopDuringInit, init_busy_o |-> !cmd_ready_o, clk_i, rst_ni)
  `FA_ASSERT(OneCmdOpen, open_cmds_q <= 2'd1, clk_i, rst_ni)
  `FA_ASSERT(CplForOpenCmd, cpl_valid_o |-> open_cmds_q == 2'd1, clk_i, rst_ni)
  `FA_ASSERT(OneCplSource, !(exec_cpl_valid && seq_cpl_valid), clk_i, rst_ni)
  `FA_ASSERT(CplAfterLastOp, cpl_valid_o |-> !op_valid_o && !op_pending, clk_i, rst_ni)
  `FA_ASSERT(CplHeld, cpl_valid_o && !cpl_ready_i |=> cpl_valid_o && $stable(cpl_o), clk_i, rst_ni)
  `FA_ASSERT(BusyMeansCmd, engine_busy_o == (open_cmds_q != '0), clk_i, rst_ni)
  `FA_ASSERT(WalkCountMatches, walk_end && !raw_dir_written_q |-> walk_count_q == walk_copies,
             clk_i, rst_ni)
  `FA_ASSERT(PlannerIdleAtPop, pop |-> !planner_busy, clk_i, rst_ni)
  `FA_ASSERT_KNOWN(OpValidKnown, op_valid_o, clk_i, rst_ni)
  `FA_ASSERT_KNOWN(CplValidKnown, cpl_valid_o, clk_i, rst_ni)
  `FA_ASSERT_KNOWN(CmdReadyKnown, cmd_ready_o, clk_i, rst_ni)
  `FA_ASSERT(OpKnownWhenValid, op_valid_o |-> !$isunknown(op_o), clk_i, rst_ni)
  `FA_ASSERT(CplKnownWhenValid, cpl_valid_o |-> !$isunknown(cpl_o), clk_i, rst_ni)
  `FA_COVER(CplBackpressure, cmd_valid_i && !init_busy_o && !cpl_ready_i, clk_i, rst_ni)
  `FA_COVER(TcamPairFree, space_valid && pair_found, clk_i, rst_ni)
  `FA_COVER(TcamFull, space_valid && !entry_found, clk_i, rst_ni)

endmodule
