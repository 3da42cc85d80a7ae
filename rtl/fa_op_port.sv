// Engine dispatch and operation port

`include "fa_assert.svh"

module fa_op_port
  import fa_pkg::*;
#(
    localparam int unsigned OccDeltaW = 4
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // Command dispatch
    input  logic                               cmd_valid_i,
    input  fa_opcode_e                         cmd_opcode_i,
    output logic                               cmd_ready_o,
    output logic                               exec_start_o,
    output logic                               seq_start_o,
    input  logic                               exec_busy_i,
    input  logic                               seq_busy_i,
    output logic                               engine_busy_o,
    // Engine turns of the fix queue and the directory and link walk
    input  logic                               fix_pending_i,
    output logic                               fix_start_o,
    input  logic                               fix_busy_i,
    input  logic                               walk_en_i,
    output logic                               walk_grant_o,
    input  logic                               walk_done_i,
    // Completions
    input  logic                               exec_cpl_valid_i,
    input  fa_cpl_t                            exec_cpl_i,
    input  logic                               seq_cpl_valid_i,
    input  fa_cpl_t                            seq_cpl_i,
    output logic                               cpl_valid_o,
    output fa_cpl_t                            cpl_o,
    input  logic                               cpl_ready_i,
    // Pipeline operations
    output logic                               op_valid_o,
    output fa_op_t                             op_o,
    input  logic                               op_ready_i,
    output logic          [       BucketW-1:0] op_wdata_o,
    output logic                               settling_o,
    output logic                               op_pending_o,
    // Requesters
    input  logic                               exec_op_valid_i,
    input  fa_op_t                             exec_op_i,
    output logic                               exec_op_ready_o,
    input  logic          [       BucketW-1:0] exec_op_wdata_i,
    input  logic          [SlotsPerBucket-1:0] exec_op_keep_i,
    input  logic signed   [     OccDeltaW-1:0] exec_occ_delta_i,
    input  logic                               seq_op_valid_i,
    input  fa_op_t                             seq_op_i,
    output logic                               seq_op_ready_o,
    input  logic          [       BucketW-1:0] seq_op_wdata_i,
    input  logic          [SlotsPerBucket-1:0] seq_op_keep_i,
    input  logic                               placer_op_valid_i,
    input  fa_op_t                             placer_op_i,
    output logic                               placer_op_ready_o,
    input  logic          [       BucketW-1:0] placer_op_wdata_i,
    input  logic          [SlotsPerBucket-1:0] placer_op_keep_i,
    input  logic signed   [     OccDeltaW-1:0] placer_occ_delta_i,
    input  logic                               fix_op_valid_i,
    input  fa_op_t                             fix_op_i,
    output logic                               fix_op_ready_o,
    input  logic          [       BucketW-1:0] fix_op_wdata_i,
    input  logic          [SlotsPerBucket-1:0] fix_op_keep_i,
    input  logic                               range_wr_valid_i,
    output logic                               range_wr_ready_o,
    input  logic          [     RangeIdxW-1:0] range_wr_index_i,
    input  fa_range_cfg_t                      range_wr_cfg_i,
    // Read returns
    input  logic                               bank_rd_valid_i,
    input  logic                               bank_dec_valid_i,
    input  logic                               tcam_rd_valid_i,
    input  logic                               action_rd_valid_i,
    output logic                               exec_bank_rd_valid_o,
    output logic                               exec_tcam_rd_valid_o,
    output logic                               exec_action_rd_valid_o,
    output logic                               seq_tcam_rd_valid_o,
    output logic                               fix_bank_rd_valid_o,
    output logic                               exec_bank_dec_valid_o,
    output logic                               seq_bank_dec_valid_o,
    output logic                               placer_bank_dec_valid_o,
    output logic                               fix_bank_dec_valid_o,
    output logic                               fix_action_rd_valid_o,
    // Directory port
    input  logic                               exec_dir_valid_i,
    input  fa_dir_op_e                         exec_dir_op_i,
    input  logic          [         RuleW-1:0] exec_dir_rule_i,
    input  fa_dir_entry_t                      exec_dir_entry_i,
    input  logic                               exec_dir_raw_i,
    input  logic          [     DirCheckW-1:0] exec_dir_check_i,
    input  fa_copy_addr_t                      exec_dir_addr_i,
    output logic                               exec_dir_ready_o,
    output logic                               exec_dir_done_o,
    input  logic                               seq_dir_valid_i,
    input  fa_dir_op_e                         seq_dir_op_i,
    input  logic          [         RuleW-1:0] seq_dir_rule_i,
    input  fa_dir_entry_t                      seq_dir_entry_i,
    input  fa_copy_addr_t                      seq_dir_addr_i,
    output logic                               seq_dir_ready_o,
    output logic                               seq_dir_done_o,
    output logic                               dir_req_valid_o,
    input  logic                               dir_req_ready_i,
    output fa_dir_op_e                         dir_req_op_o,
    output logic          [         RuleW-1:0] dir_req_rule_o,
    output fa_dir_entry_t                      dir_req_entry_o,
    output logic                               dir_req_raw_o,
    output logic          [     DirCheckW-1:0] dir_req_check_o,
    output fa_copy_addr_t                      dir_req_addr_o,
    input  logic                               dir_done_i,
    output logic                               dir_init_we_o,
    output logic          [         RuleW-1:0] dir_init_addr_o,
    // Status
    output logic                               init_busy_o,
    output logic          [          OccW-1:0] bank_occ_o             [NumBanks],
    output logic          [      TcamOccW-1:0] tcam_occ_o,
    // TCAM space
    output logic                               space_valid_o,
    output logic          [      TcamOccW-1:0] free_entries_o,
    output logic          [      TcamOccW-1:0] free_pairs_o,
    output logic          [      TcamIdxW-1:0] lowest_entry_o,
    output logic          [      TcamIdxW-1:0] lowest_pair_o
);

  localparam int unsigned SettleW = $clog2(OpSettleCycles + 1);
  localparam logic [SettleW-1:0] SettleLoad = SettleW'(OpSettleCycles);

  typedef enum logic [2:0] {
    OWN_NONE,
    OWN_EXEC,
    OWN_SEQ,
    OWN_PLACER,
    OWN_PLANNER,
    OWN_FIX
  } owner_e;

  function automatic logic op_has_wdata(fa_op_kind_e kind);
    return kind inside {OP_BANK_WRITE, OP_TCAM_WRITE, OP_RANGE_WRITE, OP_PART_WRITE,
                        OP_ACTION_WRITE, OP_DEFAULT_WRITE, OP_COUNTER, OP_POLICER};
  endfunction

  function automatic logic place_opcode(fa_opcode_e opcode);
    return opcode inside {OPC_INSERT, OPC_DELETE, OPC_MODIFY_ACTION};
  endfunction

  // Init walker
  logic   walk_op_valid;
  fa_op_t walk_op;

  fa_init_walker u_init_walker (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .op_valid_o(walk_op_valid),
      .op_o      (walk_op),
      .op_ready_i(op_ready_i && init_busy_o),
      .dir_we_o  (dir_init_we_o),
      .dir_addr_o(dir_init_addr_o),
      .busy_o    (init_busy_o)
  );

  // Operation port state
  owner_e                      owner_q;
  owner_e                      owner_d;
  owner_e                      pick;
  logic   [       SettleW-1:0] settle_q;
  logic                        settle_wdata_q;
  logic                        settle_idle;
  logic                        owner_valid;
  fa_op_t                      owner_op;
  logic   [       BucketW-1:0] owner_wdata;
  logic   [SlotsPerBucket-1:0] owner_keep;
  logic                        port_load;
  logic                        port_valid_q;
  fa_op_t                      port_op_q;
  logic   [       BucketW-1:0] port_wdata_q;
  logic                        op_accept;
  logic                        planner_op_valid;
  fa_op_t                      planner_op;
  logic                        planner_op_ready;
  logic   [       BucketW-1:0] planner_op_wdata;

  // Engine turns
  // Commands, fixes and walk steps take turns in this order, one command, fix or step a turn. A
  // requester without work passes, and so does a command while the completion queue is full.
  typedef enum logic [1:0] {
    TURN_CMD,
    TURN_FIX,
    TURN_WALK
  } turn_e;

  turn_e last_turn_q;
  logic  walk_open_q;
  logic  turn_free;
  logic  fix_want;
  logic  walk_want;
  logic  cmd_first;
  logic  fix_before_walk;
  logic  pop;

  assign turn_free = !init_busy_o && !exec_busy_i && !seq_busy_i && !fix_busy_i && !walk_open_q &&
      settle_idle;
  assign fix_want = fix_pending_i;
  assign walk_want = walk_en_i && dir_req_ready_i;

  // Rank the three requesters after the last one served
  always_comb begin
    unique case (last_turn_q)
      TURN_CMD: begin
        cmd_first       = !fix_want && !walk_want;
        fix_before_walk = 1'b1;
      end
      TURN_FIX: begin
        cmd_first       = !walk_want;
        fix_before_walk = 1'b0;
      end
      default: begin
        cmd_first       = 1'b1;
        fix_before_walk = 1'b1;
      end
    endcase
  end

  assign cmd_ready_o = turn_free && cpl_ready_i && cmd_first;
  assign pop = cmd_valid_i && cmd_ready_o;
  assign fix_start_o = turn_free && !pop && fix_want && (fix_before_walk || !walk_want);
  assign walk_grant_o = turn_free && !pop && walk_want && (!fix_before_walk || !fix_want);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_turn_q <= TURN_WALK;
      walk_open_q <= 1'b0;
    end else begin
      if (pop) begin
        last_turn_q <= TURN_CMD;
      end else if (fix_start_o) begin
        last_turn_q <= TURN_FIX;
      end else if (walk_grant_o) begin
        last_turn_q <= TURN_WALK;
      end
      if (walk_grant_o) begin
        walk_open_q <= 1'b1;
      end else if (walk_done_i) begin
        walk_open_q <= 1'b0;
      end
    end
  end

  // Command dispatch
  assign exec_start_o = pop && !place_opcode(cmd_opcode_i);
  assign seq_start_o = pop && place_opcode(cmd_opcode_i);
  assign engine_busy_o = exec_busy_i || seq_busy_i;
  assign settling_o = !settle_idle;

  // Share the directory port between the raw commands and the sequencer
  assign dir_req_valid_o = seq_busy_i ? seq_dir_valid_i : exec_dir_valid_i;
  assign dir_req_op_o    = seq_busy_i ? seq_dir_op_i : exec_dir_op_i;
  assign dir_req_rule_o  = seq_busy_i ? seq_dir_rule_i : exec_dir_rule_i;
  assign dir_req_entry_o = seq_busy_i ? seq_dir_entry_i : exec_dir_entry_i;
  assign dir_req_addr_o  = seq_busy_i ? seq_dir_addr_i : exec_dir_addr_i;
  assign dir_req_raw_o   = exec_dir_raw_i && !seq_busy_i;
  assign dir_req_check_o = exec_dir_check_i;

  assign exec_dir_ready_o = dir_req_ready_i && !seq_busy_i;
  assign exec_dir_done_o = dir_done_i && !seq_busy_i;
  assign seq_dir_ready_o = dir_req_ready_i && seq_busy_i;
  assign seq_dir_done_o = dir_done_i && seq_busy_i;

  // Buffer each checker write of the planner
  // The planner may change its outputs once its write is accepted, so the write is held here
  // for the settle window. Its ready follows the pipeline's acceptance, which keeps the
  // planner's done behind its last operation.
  logic                          range_buf_valid_q;
  logic          [RangeIdxW-1:0] range_buf_index_q;
  fa_range_cfg_t                 range_buf_cfg_q;
  logic                          range_buf_load;

  assign range_buf_load = range_wr_valid_i && !range_buf_valid_q && !range_wr_ready_o &&
      settle_idle && owner_q != OWN_PLANNER;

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
      range_buf_index_q <= range_wr_index_i;
      range_buf_cfg_q   <= range_wr_cfg_i;
    end
  end

  assign range_wr_ready_o = planner_op_ready;
  assign planner_op_valid = range_buf_valid_q;

  always_comb begin
    planner_op       = '0;
    planner_op.kind  = OP_RANGE_WRITE;
    planner_op.index = RuleW'(range_buf_index_q);
  end

  assign planner_op_wdata = BucketW'({range_buf_cfg_q});

  // Pick the next owner of the operation port
  always_comb begin
    if (fix_op_valid_i) begin
      pick = OWN_FIX;
    end else if (placer_op_valid_i) begin
      pick = OWN_PLACER;
    end else if (planner_op_valid) begin
      pick = OWN_PLANNER;
    end else if (seq_op_valid_i) begin
      pick = OWN_SEQ;
    end else if (exec_op_valid_i) begin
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
    owner_wdata = exec_op_wdata_i;
    owner_keep  = exec_op_keep_i;
    unique case (owner_q)
      OWN_EXEC: begin
        owner_valid = exec_op_valid_i;
        owner_op    = exec_op_i;
        owner_wdata = exec_op_wdata_i;
        owner_keep  = exec_op_keep_i;
      end
      OWN_SEQ: begin
        owner_valid = seq_op_valid_i;
        owner_op    = seq_op_i;
        owner_wdata = seq_op_wdata_i;
        owner_keep  = seq_op_keep_i;
      end
      OWN_PLACER: begin
        owner_valid = placer_op_valid_i;
        owner_op    = placer_op_i;
        owner_wdata = placer_op_wdata_i;
        owner_keep  = placer_op_keep_i;
      end
      OWN_PLANNER: begin
        owner_valid = planner_op_valid;
        owner_op    = planner_op;
        owner_wdata = planner_op_wdata;
        owner_keep  = '1;
      end
      OWN_FIX: begin
        owner_valid = fix_op_valid_i;
        owner_op    = fix_op_i;
        owner_wdata = fix_op_wdata_i;
        owner_keep  = fix_op_keep_i;
      end
      default: ;
    endcase
  end

  // Encode the slots of a bank write
  // A slot with its keep bit set is written as given, stored check bits included, so that an
  // uncorrectable slot or a raw-mode write keeps its bits. Every other slot gets fresh check bits.
  logic [BucketW-1:0] owner_encoded;
  logic               encode;

  // Take the kind from the port once the operation is loaded, because a requester may move on to
  // its next operation while the write data still settles
  assign encode = (port_valid_q || !settle_idle) ? port_op_q.kind == OP_BANK_WRITE :
      owner_op.kind == OP_BANK_WRITE;

  for (genvar s = 0; s < SlotsPerBucket; s++) begin : g_slot_enc
    fa_slot_t                  slot;
    fa_slot_t                  slot_encoded;
    logic     [SlotCheckW-1:0] check;

    assign slot = fa_slot_t'(owner_wdata[s*SlotW+:SlotW]);

    fa_secded_enc #(
        .DataW (SlotDataW),
        .CheckW(SlotCheckW)
    ) u_slot_enc (
        .data_i (slot_data(slot)),
        .check_o(check)
    );

    always_comb begin
      slot_encoded = slot;
      if (encode && !owner_keep[s]) begin
        slot_encoded.ecc = check;
      end
    end

    assign owner_encoded[s*SlotW+:SlotW] = slot_encoded;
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
    port_wdata_q <= owner_encoded;
  end

  assign op_valid_o        = init_busy_o ? walk_op_valid : port_valid_q;
  assign op_o              = init_busy_o ? walk_op : port_op_q;
  assign op_wdata_o        = port_wdata_q;

  assign exec_op_ready_o   = op_accept && owner_q == OWN_EXEC;
  assign seq_op_ready_o    = op_accept && owner_q == OWN_SEQ;
  assign placer_op_ready_o = op_accept && owner_q == OWN_PLACER;
  assign fix_op_ready_o    = op_accept && owner_q == OWN_FIX;
  assign planner_op_ready  = op_accept && owner_q == OWN_PLANNER;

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

  // Fixes run only between commands, so their operations are left out
  assign op_pending_o = exec_op_valid_i || seq_op_valid_i || placer_op_valid_i ||
      planner_op_valid || range_wr_valid_i || port_valid_q;

  // Route read data to the owner of the read
  assign exec_bank_rd_valid_o = bank_rd_valid_i && owner_q == OWN_EXEC;
  assign exec_tcam_rd_valid_o = tcam_rd_valid_i && owner_q == OWN_EXEC;
  assign exec_action_rd_valid_o = action_rd_valid_i && owner_q == OWN_EXEC;
  assign seq_tcam_rd_valid_o = tcam_rd_valid_i && owner_q == OWN_SEQ;
  assign fix_bank_rd_valid_o = bank_rd_valid_i && owner_q == OWN_FIX;
  assign exec_bank_dec_valid_o = bank_dec_valid_i && owner_q == OWN_EXEC;
  assign seq_bank_dec_valid_o = bank_dec_valid_i && owner_q == OWN_SEQ;
  assign placer_bank_dec_valid_o = bank_dec_valid_i && owner_q == OWN_PLACER;
  assign fix_bank_dec_valid_o = bank_dec_valid_i && owner_q == OWN_FIX;
  assign fix_action_rd_valid_o = action_rd_valid_i && owner_q == OWN_FIX;

  // Count bank occupancy
  logic        [     OccW-1:0] bank_occ_q[NumBanks];
  logic signed [OccDeltaW-1:0] occ_delta;

  always_comb begin
    occ_delta = '0;
    if (port_op_q.kind == OP_BANK_WRITE) begin
      if (owner_q == OWN_EXEC) begin
        occ_delta = exec_occ_delta_i;
      end else if (owner_q == OWN_PLACER) begin
        occ_delta = placer_occ_delta_i;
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

  logic tcam_write;
  logic entry_found;
  logic pair_found;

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
      .space_valid_o (space_valid_o),
      .free_entries_o(free_entries_o),
      .free_pairs_o  (free_pairs_o),
      .entry_found_o (entry_found),
      .lowest_entry_o(lowest_entry_o),
      .pair_found_o  (pair_found),
      .lowest_pair_o (lowest_pair_o)
  );

  // Post the completion of the unit that ran the command
  assign cpl_valid_o = exec_cpl_valid_i || seq_cpl_valid_i;
  assign cpl_o = seq_cpl_valid_i ? seq_cpl_i : exec_cpl_i;

  // Assertions
  logic [NumBanks-1:0] sel_bank_mask;

  assign sel_bank_mask = port_op_q.bank_mask;

  // Name a chunk of profile 0 to 2 in a UDF write
  logic udf_chunk_in_range;

  assign udf_chunk_in_range = port_op_q.index < RuleW'(NumProfiles * UdfChunks);

`ifndef SYNTHESIS
  logic [1:0] open_cmds_q;
  logic [1:0] passed_q;

  // Count the turns that a startable command has lost in a row
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
    end else if (pop) begin
      passed_q <= '0;
    end else if (fix_start_o || walk_grant_o) begin
      passed_q <= (cmd_valid_i && cpl_ready_i) ? passed_q + 1'b1 : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_cmds_q <= '0;
    end else begin
      open_cmds_q <= open_cmds_q + 2'(pop) - 2'(cpl_valid_o && cpl_ready_i);
    end
  end
`endif

  `FA_ASSERT(OpHeld, op_valid_o && !op_ready_i |=> op_valid_o && $stable(op_o) && $stable
                     (op_wdata_o), clk_i, rst_ni)
  `FA_ASSERT(WdataSettled, settle_q != '0 && settle_wdata_q |-> $stable(op_wdata_o), clk_i, rst_ni)
  `FA_ASSERT(WdataFlagOnlyWhileSettling, settle_q == '0 |-> !settle_wdata_q, clk_i, rst_ni)
  `FA_ASSERT(OneOpAtATime, op_valid_o && !init_busy_o |-> settle_q == '0, clk_i, rst_ni)
  `FA_ASSERT(OneOwner, $onehot0({exec_op_valid_i, seq_op_valid_i, placer_op_valid_i,
                                 planner_op_valid, fix_op_valid_i}), clk_i, rst_ni)
  `FA_ASSERT(OwnerKeepsPort, owner_q != OWN_NONE && settle_idle |-> owner_valid, clk_i, rst_ni)
  `FA_ASSERT(AcceptFromOwner, op_accept |-> owner_q != OWN_NONE, clk_i, rst_ni)
  // Compare the write data bit for bit, because the bits that an operation does not use may be
  // unknown and must be held as they are
  `FA_ASSERT(PortHoldsOwnerOp,
             port_valid_q |-> port_op_q == owner_op && port_wdata_q === owner_encoded, clk_i,
             rst_ni)
  `FA_ASSERT(
      ReadsWithinOwner,
      (bank_rd_valid_i || bank_dec_valid_i || tcam_rd_valid_i || action_rd_valid_i) |-> owner_q != OWN_NONE,
      clk_i, rst_ni)
  `FA_ASSERT(OneUnitBusy, !(exec_busy_i && seq_busy_i), clk_i, rst_ni)
  `FA_ASSERT(OneBankWritten,
             op_accept && port_op_q.kind == OP_BANK_WRITE |-> $onehot(sel_bank_mask), clk_i, rst_ni)
  `FA_ASSERT(OccDeltaOnlyOnWrite, op_accept && occ_delta != '0 |-> port_op_q.kind == OP_BANK_WRITE,
             clk_i, rst_ni)
  `FA_ASSERT(UdfWriteFromExec, op_accept && port_op_q.kind == OP_UDF_WRITE |-> owner_q == OWN_EXEC,
             clk_i, rst_ni)
  `FA_ASSERT(UdfWriteInRange, op_accept && port_op_q.kind == OP_UDF_WRITE |-> udf_chunk_in_range,
             clk_i, rst_ni)
  `FA_ASSERT(InitOpsOnly, init_busy_o && op_valid_o |-> op_o.kind == OP_INIT, clk_i, rst_ni)
  `FA_ASSERT(NoInitOpAfterWalk, !init_busy_o && op_valid_o |-> op_o.kind != OP_INIT, clk_i, rst_ni)
  `FA_ASSERT(NoPopDuringInit, init_busy_o |-> !cmd_ready_o, clk_i, rst_ni)
  `FA_ASSERT(OneCmdOpen, open_cmds_q <= 2'd1, clk_i, rst_ni)
  `FA_ASSERT(CplForOpenCmd, cpl_valid_o |-> open_cmds_q == 2'd1, clk_i, rst_ni)
  `FA_ASSERT(OneCplSource, !(exec_cpl_valid_i && seq_cpl_valid_i), clk_i, rst_ni)
  `FA_ASSERT(CplAfterLastOp, cpl_valid_o |-> !op_valid_o && !op_pending_o, clk_i, rst_ni)
  `FA_ASSERT(CplHeld, cpl_valid_o && !cpl_ready_i |=> cpl_valid_o && $stable(cpl_o), clk_i, rst_ni)
  `FA_ASSERT(BusyMeansCmd, engine_busy_o == (open_cmds_q != '0), clk_i, rst_ni)
  `FA_ASSERT_KNOWN(OpValidKnown, op_valid_o, clk_i, rst_ni)
  `FA_ASSERT_KNOWN(CplValidKnown, cpl_valid_o, clk_i, rst_ni)
  `FA_ASSERT_KNOWN(CmdReadyKnown, cmd_ready_o, clk_i, rst_ni)
  `FA_ASSERT(OpKnownWhenValid, op_valid_o |-> !$isunknown(op_o), clk_i, rst_ni)
  `FA_ASSERT(CplKnownWhenValid, cpl_valid_o |-> !$isunknown(cpl_o), clk_i, rst_ni)
  `FA_ASSERT(CmdPassedAtMostTwice, passed_q <= 2'd2, clk_i, rst_ni)
  `FA_ASSERT(OneTurnAtATime, $onehot0({pop, fix_start_o, walk_grant_o}), clk_i, rst_ni)
  `FA_ASSERT(FixOnlyBetweenCmds, fix_busy_i |-> !exec_busy_i && !seq_busy_i && !walk_open_q, clk_i,
             rst_ni)
  `FA_ASSERT(FixOpsOnlyInFix, fix_op_valid_i |-> fix_busy_i, clk_i, rst_ni)
  `FA_ASSERT(WalkOnlyBetweenCmds, walk_open_q |-> !exec_busy_i && !seq_busy_i && !fix_busy_i,
             clk_i, rst_ni)
  `FA_ASSERT(NoDirRequestInWalk, walk_open_q |-> !dir_req_valid_o, clk_i, rst_ni)
  `FA_ASSERT(WalkDoneOnlyOpen, walk_done_i |-> walk_open_q && !walk_grant_o, clk_i, rst_ni)
  `FA_ASSERT(NoRepairDuringInit,
             init_busy_o |-> !fix_start_o && !walk_grant_o && !walk_open_q && !fix_busy_i, clk_i,
             rst_ni)
  `FA_ASSERT(WalkOnlyEnabled, walk_grant_o |-> walk_en_i, clk_i, rst_ni)
  `FA_ASSERT(FixWithWork, fix_start_o |-> fix_pending_i, clk_i, rst_ni)
  `FA_ASSERT(KeepHeldWithData,
             settle_q != '0 && settle_wdata_q && port_op_q.kind == OP_BANK_WRITE |-> $stable
             (owner_keep), clk_i, rst_ni)
  `FA_COVER(CplBackpressure, cmd_valid_i && !init_busy_o && !cpl_ready_i, clk_i, rst_ni)
  `FA_COVER(FixStarted, fix_start_o, clk_i, rst_ni)
  `FA_COVER(WalkGranted, walk_grant_o, clk_i, rst_ni)
  `FA_COVER(CmdPassedFullCpl, cmd_valid_i && !cpl_ready_i && (fix_start_o || walk_grant_o), clk_i,
            rst_ni)
  `FA_COVER(FixPassedOverByWalk, fix_want && walk_grant_o, clk_i, rst_ni)
  `FA_COVER(CmdAfterFix, pop && fix_want, clk_i, rst_ni)
  `FA_COVER(KeptSlotWritten, op_accept && port_op_q.kind == OP_BANK_WRITE && owner_keep != '0,
            clk_i, rst_ni)
  `FA_COVER(TcamPairFree, space_valid_o && pair_found, clk_i, rst_ni)
  `FA_COVER(TcamFull, space_valid_o && !entry_found, clk_i, rst_ni)

endmodule
