// Insert, delete and modify action sequencer

`include "fa_assert.svh"

module fa_rule_seq
  import fa_pkg::*;
#(
    localparam int unsigned WordW = 128
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Command and completion
    input  logic                             start_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Argument bits outside the rule's fields are ignored by definition.
    input  fa_cmd_t                          cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [RangeLimitW-1:0] range_limit_i,
    output logic                             busy_o,
    output logic                             cpl_valid_o,
    output fa_cpl_t                          cpl_o,
    input  logic                             cpl_ready_i,
    input  logic                             op_pending_i,
    // Held rule and range limit of an insert
    output fa_rule_t                         rule_o,
    output logic           [RangeLimitW-1:0] range_limit_o,
    // Rule directory
    output logic                             dir_req_valid_o,
    input  logic                             dir_req_ready_i,
    output fa_dir_op_e                       dir_req_op_o,
    output logic           [      RuleW-1:0] dir_req_rule_o,
    output fa_dir_entry_t                    dir_req_entry_o,
    output fa_copy_addr_t                    dir_req_addr_o,
    output logic           [  SlotAddrW-1:0] dir_req_from_o,
    input  logic                             dir_done_i,
    input  fa_dir_entry_t                    dir_entry_i,
    input  logic                             dir_walk_valid_i,
    input  fa_copy_addr_t                    dir_walk_addr_i,
    // Range planner
    output logic                             plan_o,
    output logic                             retry_o,
    output logic                             release_o,
    output fa_range_plan_t                   release_plan_o,
    input  logic                             planner_done_i,
    input  logic                             planner_ok_i,
    input  fa_range_plan_t                   planner_plan_i,
    // Copy generator
    output logic                             rank_o,
    input  logic                             rank_done_i,
    input  logic                             part_valid_i,
    input  logic           [   PartIdxW-1:0] part_i,
    input  logic           [ CopyCountW-1:0] part_copies_i,
    output logic                             part_drop_o,
    output logic                             copy_first_o,
    output logic                             copy_next_o,
    input  logic                             copy_valid_i,
    input  fa_copy_t                         copy_i,
    input  logic                             copy_last_i,
    input  logic           [ CopyCountW-1:0] combos_i,
    output logic                             tcam_first_o,
    output logic                             tcam_next_o,
    input  logic                             tcam_valid_i,
    input  logic           [ 2*TcamRawW-1:0] tcam_data_i,
    input  logic                             tcam_last_i,
    // Slot placer
    output logic                             place_req_valid_o,
    input  logic                             place_req_ready_i,
    output fa_place_op_e                     place_req_op_o,
    output fa_copy_t                         place_req_copy_o,
    output logic           [  SlotAddrW-1:0] place_req_addr_o,
    output logic                             place_req_pair_o,
    output logic           [ ActionIdxW-1:0] place_req_action_o,
    input  logic                             place_done_i,
    input  logic                             place_ok_i,
    input  logic           [  SlotAddrW-1:0] place_addr_i,
    input  logic                             move_valid_i,
    output logic                             move_ready_o,
    input  logic           [      RuleW-1:0] move_rule_i,
    input  logic           [  SlotAddrW-1:0] move_from_i,
    input  logic           [  SlotAddrW-1:0] move_to_i,
    // Own operations: TCAM reads and writes, counter clear
    output logic                             op_valid_o,
    output fa_op_t                           op_o,
    input  logic                             op_ready_i,
    output logic           [    BucketW-1:0] op_wdata_o,
    input  logic                             tcam_rd_valid_i,
    input  logic           [      WordW-1:0] tcam_rdata_i,
    // TCAM space
    input  logic                             space_valid_i,
    input  logic           [   TcamOccW-1:0] free_entries_i,
    input  logic           [   TcamOccW-1:0] free_pairs_i,
    input  logic           [   TcamIdxW-1:0] lowest_entry_i,
    input  logic           [   TcamIdxW-1:0] lowest_pair_i
);

  localparam int unsigned TcamWdataW = 2 * TcamRawW;
  localparam logic [7:0] EntryWords = 8'h0F;
  localparam logic [7:0] PairWords = 8'hFF;
  localparam logic [7:0] Ipv4LenMax = 8'd32;
  localparam logic [7:0] Ipv6LenMax = 8'd128;
  localparam int unsigned ActionLsb = 16;
  localparam int unsigned ProfileBit = 31;

  typedef enum logic [5:0] {
    ST_IDLE,
    ST_CHECK,
    ST_DIR_REQ,
    ST_DIR_WAIT,
    ST_LOOKED_UP,
    ST_PLAN,
    ST_PLANNER_WAIT,
    ST_PLANNED,
    ST_INSTALL,
    ST_RANK,
    ST_RANK_WAIT,
    ST_PART,
    ST_RETRIED,
    ST_COPY_WAIT,
    ST_PLACER_REQ,
    ST_PLACER_WAIT,
    ST_MOVE_ACK,
    ST_PLACED,
    ST_COPY_NEXT,
    ST_TCAM_CHECK,
    ST_TCAM_WAIT,
    ST_TCAM_LINK,
    ST_TCAM_NEXT,
    ST_OP,
    ST_WALK_START,
    ST_WALK_WAIT,
    ST_WALK_END,
    ST_PART_DROP,
    ST_VALIDATE,
    ST_FINAL_WRITE,
    ST_RELEASE,
    ST_FREE,
    ST_DONE
  } state_e;

  // What a walk of the copy list does with each copy
  typedef enum logic [2:0] {
    WALK_CLEAR_PART,
    WALK_VERIFY,
    WALK_ROLLBACK,
    WALK_VALID,
    WALK_DELETE,
    WALK_MODIFY
  } walk_e;

  typedef enum logic [1:0] {
    ENTRY_INSTALL,
    ENTRY_VALID,
    ENTRY_FREE
  } entry_sel_e;

  function automatic fa_rule_t decode_rule(logic [CmdArgs-1:0][ApbDataW-1:0] args);
    fa_rule_t rule;
    rule.rule           = args[0][RuleW-1:0];
    rule.action         = args[0][ActionLsb+:ActionIdxW];
    rule.profile        = fa_profile_e'(args[0][ProfileBit]);
    rule.src            = {args[4], args[3], args[2], args[1]};
    rule.dst            = {args[8], args[7], args[6], args[5]};
    rule.src_len        = args[9][7:0];
    rule.dst_len        = args[9][15:8];
    rule.proto          = args[9][23:16];
    rule.proto_any      = args[9][24];
    rule.sport_low      = args[10][15:0];
    rule.sport_high     = args[10][31:16];
    rule.dport_low      = args[11][15:0];
    rule.dport_high     = args[11][31:16];
    rule.dscp           = args[12][5:0];
    rule.dscp_mask      = args[12][13:8];
    rule.tcp_flags      = args[12][23:16];
    rule.tcp_flags_mask = args[12][31:24];
    rule.vlan           = args[13][11:0];
    rule.vlan_any       = args[13][12];
    rule.frag           = args[13][15:14];
    rule.in_port        = args[13][21:16];
    rule.in_port_mask   = args[13][27:22];
    rule.frag_mask      = args[13][29:28];
    rule.len_low        = args[14][FrameLenW-1:0];
    rule.len_high       = args[14][16+:FrameLenW];
    // An IPv4 rule takes ARG1 and ARG5 only
    if (rule.profile == PROFILE_IPV4) begin
      rule.src[AddrW-1:32] = '0;
      rule.dst[AddrW-1:32] = '0;
    end
    return rule;
  endfunction

  // Control registers
  state_e                           state_q;
  state_e                           state_d;
  state_e                           dir_ret_q;
  state_e                           dir_ret_d;
  state_e                           unit_ret_q;
  state_e                           unit_ret_d;
  walk_e                            walk_q;
  walk_e                            walk_d;
  fa_status_e                       status_q;
  fa_status_e                       status_d;
  logic                             parity_q;
  logic                             parity_d;
  logic                             retried_q;
  logic                             retried_d;
  logic                             planner_capture_q;
  logic                             planner_capture_d;

  // Held command data
  fa_opcode_e                       opcode_q;
  logic           [            7:0] tag_q;
  fa_rule_t                         rule_q;
  logic           [ ActionIdxW-1:0] new_action_q;
  logic           [RangeLimitW-1:0] range_limit_q;
  fa_profile_e                      profile_q;
  fa_dir_entry_t                    entry_q;
  fa_range_plan_t                   plan_q;
  logic                             planner_ok_q;
  logic                             place_ok_q;
  logic           [  SlotAddrW-1:0] place_addr_q;
  logic           [  SlotAddrW-1:0] fail_addr_q;
  logic                             last_q;
  logic           [ TcamWdataW-1:0] wdata_q;

  // Requests built in the sequencer
  logic                             dir_load;
  fa_dir_op_e                       dir_op_d;
  fa_dir_op_e                       dir_op_q;
  entry_sel_e                       entry_sel;
  fa_dir_entry_t                    dir_wentry_q;
  fa_dir_entry_t                    dir_wentry_d;
  fa_copy_addr_t                    dir_addr_q;
  fa_copy_addr_t                    dir_addr_d;
  logic           [      RuleW-1:0] dir_rule_q;
  logic           [      RuleW-1:0] dir_rule_d;
  logic           [  SlotAddrW-1:0] dir_from_q;
  logic           [  SlotAddrW-1:0] dir_from_d;
  logic                             place_load;
  fa_place_op_e                     place_op_d;
  fa_place_op_e                     place_op_q;
  logic                             op_load;
  fa_op_kind_e                      op_kind_d;
  fa_op_kind_e                      op_kind_q;
  logic           [      RuleW-1:0] op_index_d;
  logic           [      RuleW-1:0] op_index_q;
  logic           [            7:0] op_mask_d;
  logic           [            7:0] op_mask_q;
  logic                             wdata_load;
  logic                             bad_arg;
  logic                             is_insert;
  logic                             pair;
  logic                             tcam_room;
  fa_place_op_e                     walk_place_op;
  logic                             walk_start;
  logic                             walk_busy;
  logic                             walk_done;
  logic                             walk_parity;
  logic           [  SlotAddrW-1:0] walk_fail_addr;
  logic                             walk_dir_valid;
  fa_dir_op_e                       walk_dir_op;
  logic                             walk_place_valid;
  fa_place_op_e                     walk_place_req_op;
  logic           [  SlotAddrW-1:0] walk_place_addr;
  logic                             walk_op_valid;
  fa_op_t                           walk_op;
  logic           [    BucketW-1:0] walk_op_wdata;
  logic                             main_op_valid;
  fa_op_t                           main_op;
  logic                             walk_owns_op_q;

  // Check the arguments of an insert
  assign bad_arg = (rule_q.profile == PROFILE_IPV4 ?
      (rule_q.src_len > Ipv4LenMax || rule_q.dst_len > Ipv4LenMax) :
      (rule_q.src_len > Ipv6LenMax || rule_q.dst_len > Ipv6LenMax)) ||
      rule_q.sport_low > rule_q.sport_high || rule_q.dport_low > rule_q.dport_high ||
      rule_q.len_low > rule_q.len_high;

  assign is_insert = opcode_q == OPC_INSERT;
  assign pair = profile_q == PROFILE_IPV6;
  assign tcam_room = pair ? free_pairs_i >= TcamOccW'(combos_i) :
      free_entries_i >= TcamOccW'(combos_i);

  // Sequence the command
  always_comb begin
    state_d           = state_q;
    dir_ret_d         = dir_ret_q;
    unit_ret_d        = unit_ret_q;
    walk_d            = walk_q;
    status_d          = status_q;
    parity_d          = parity_q;
    retried_d         = retried_q;
    planner_capture_d = planner_capture_q;
    dir_load          = 1'b0;
    dir_op_d          = DIR_OP_READ;
    entry_sel         = ENTRY_FREE;
    dir_addr_d        = '0;
    dir_rule_d        = rule_q.rule;
    dir_from_d        = '0;
    place_load        = 1'b0;
    place_op_d        = PLACE_CLEAR;
    op_load           = 1'b0;
    op_kind_d         = OP_NONE;
    op_index_d        = '0;
    op_mask_d         = '0;
    wdata_load        = 1'b0;
    walk_start        = 1'b0;
    plan_o            = 1'b0;
    retry_o           = 1'b0;
    release_o         = 1'b0;
    rank_o            = 1'b0;
    part_drop_o       = 1'b0;
    copy_first_o      = 1'b0;
    copy_next_o       = 1'b0;
    tcam_first_o      = 1'b0;
    tcam_next_o       = 1'b0;
    move_ready_o      = 1'b0;

    unique case (state_q)
      ST_IDLE: begin
        if (start_i) begin
          state_d   = ST_CHECK;
          status_d  = STATUS_DONE;
          parity_d  = 1'b0;
          retried_d = 1'b0;
        end
      end

      ST_CHECK: begin
        if (is_insert && bad_arg) begin
          status_d = STATUS_BAD_ARG;
          state_d  = ST_DONE;
        end else begin
          dir_load  = 1'b1;
          dir_op_d  = DIR_OP_READ;
          dir_ret_d = ST_LOOKED_UP;
          state_d   = ST_DIR_REQ;
        end
      end

      ST_DIR_REQ: begin
        if (dir_req_ready_i) begin
          state_d = ST_DIR_WAIT;
        end
      end

      ST_DIR_WAIT: begin
        if (dir_done_i) begin
          state_d = dir_ret_q;
        end
      end

      ST_LOOKED_UP: begin
        if (is_insert) begin
          if (entry_q.used) begin
            status_d = STATUS_RULE_EXISTS;
            state_d  = ST_DONE;
          end else begin
            state_d = ST_PLAN;
          end
        end else if (!entry_q.used) begin
          status_d = STATUS_RULE_NOT_FOUND;
          state_d  = ST_DONE;
        end else begin
          walk_d  = (opcode_q == OPC_DELETE) ? WALK_DELETE : WALK_MODIFY;
          state_d = ST_WALK_START;
        end
      end

      // Ranges and checkers
      ST_PLAN: begin
        plan_o            = 1'b1;
        planner_capture_d = 1'b1;
        unit_ret_d        = ST_PLANNED;
        state_d           = ST_PLANNER_WAIT;
      end

      ST_PLANNER_WAIT: begin
        if (planner_done_i) begin
          state_d = unit_ret_q;
        end
      end

      ST_PLANNED: begin
        if (!planner_ok_q) begin
          status_d = STATUS_NO_RANGE;
          state_d  = ST_DONE;
        end else begin
          state_d = ST_INSTALL;
        end
      end

      ST_INSTALL: begin
        dir_load  = 1'b1;
        dir_op_d  = DIR_OP_WRITE;
        entry_sel = ENTRY_INSTALL;
        dir_ret_d = ST_RANK;
        state_d   = ST_DIR_REQ;
      end

      // Partitions in rank order
      ST_RANK: begin
        rank_o  = 1'b1;
        state_d = ST_RANK_WAIT;
      end

      ST_RANK_WAIT: begin
        if (rank_done_i) begin
          state_d = ST_PART;
        end
      end

      ST_PART: begin
        if (part_valid_i) begin
          copy_first_o = 1'b1;
          state_d      = ST_COPY_WAIT;
        end else if (!retried_q) begin
          retry_o           = 1'b1;
          retried_d         = 1'b1;
          planner_capture_d = 1'b1;
          unit_ret_d        = ST_RETRIED;
          state_d           = ST_PLANNER_WAIT;
        end else begin
          state_d = ST_TCAM_CHECK;
        end
      end

      ST_RETRIED: begin
        state_d = planner_ok_q ? ST_INSTALL : ST_TCAM_CHECK;
      end

      // Copies of one partition
      ST_COPY_WAIT: begin
        if (copy_valid_i) begin
          place_load = 1'b1;
          place_op_d = PLACE_COPY;
          unit_ret_d = ST_PLACED;
          state_d    = ST_PLACER_REQ;
        end
      end

      ST_PLACER_REQ: begin
        if (place_req_ready_i) begin
          state_d = ST_PLACER_WAIT;
        end
      end

      ST_PLACER_WAIT: begin
        if (move_valid_i) begin
          dir_load   = 1'b1;
          dir_op_d   = DIR_OP_MOVE;
          dir_rule_d = move_rule_i;
          dir_addr_d = '{is_tcam: 1'b0, addr: move_to_i};
          dir_from_d = move_from_i;
          dir_ret_d  = ST_MOVE_ACK;
          state_d    = ST_DIR_REQ;
        end else if (place_done_i) begin
          state_d = unit_ret_q;
        end
      end

      ST_MOVE_ACK: begin
        move_ready_o = 1'b1;
        state_d      = ST_PLACER_WAIT;
      end

      ST_PLACED: begin
        if (place_ok_q) begin
          dir_load   = 1'b1;
          dir_op_d   = DIR_OP_PREPEND;
          dir_addr_d = '{is_tcam: 1'b0, addr: place_addr_q};
          dir_ret_d  = ST_COPY_NEXT;
          state_d    = ST_DIR_REQ;
        end else begin
          walk_d  = WALK_CLEAR_PART;
          state_d = ST_WALK_START;
        end
      end

      ST_COPY_NEXT: begin
        if (last_q) begin
          walk_d  = WALK_VERIFY;
          state_d = ST_WALK_START;
        end else begin
          copy_next_o = 1'b1;
          state_d     = ST_COPY_WAIT;
        end
      end

      ST_PART_DROP: begin
        part_drop_o = 1'b1;
        state_d     = ST_PART;
      end

      // Overflow TCAM, one entry or pair per combination
      ST_TCAM_CHECK: begin
        if (space_valid_i) begin
          if (tcam_room) begin
            tcam_first_o = 1'b1;
            state_d      = ST_TCAM_WAIT;
          end else begin
            status_d = STATUS_TABLE_FULL;
            state_d  = ST_RELEASE;
          end
        end
      end

      ST_TCAM_WAIT: begin
        if (tcam_valid_i && space_valid_i) begin
          wdata_load = 1'b1;
          op_load    = 1'b1;
          op_kind_d  = OP_TCAM_WRITE;
          op_index_d = RuleW'(pair ? lowest_pair_i : lowest_entry_i);
          op_mask_d  = pair ? PairWords : EntryWords;
          unit_ret_d = ST_TCAM_LINK;
          state_d    = ST_OP;
        end
      end

      ST_TCAM_LINK: begin
        dir_load   = 1'b1;
        dir_op_d   = DIR_OP_PREPEND;
        dir_addr_d = '{is_tcam: 1'b1, addr: SlotAddrW'(op_index_q)};
        dir_ret_d  = ST_TCAM_NEXT;
        state_d    = ST_DIR_REQ;
      end

      ST_TCAM_NEXT: begin
        if (last_q) begin
          walk_d  = WALK_VERIFY;
          state_d = ST_WALK_START;
        end else begin
          tcam_next_o = 1'b1;
          state_d     = ST_TCAM_WAIT;
        end
      end

      ST_OP: begin
        if (op_ready_i) begin
          state_d = unit_ret_q;
        end
      end

      // Walks of the copy list
      ST_WALK_START: begin
        walk_start = 1'b1;
        state_d    = ST_WALK_WAIT;
      end

      ST_WALK_WAIT: begin
        if (walk_done) begin
          if (walk_parity) begin
            parity_d = 1'b1;
          end
          state_d = ST_WALK_END;
        end
      end

      ST_WALK_END: begin
        unique case (walk_q)
          WALK_CLEAR_PART: begin
            dir_load  = 1'b1;
            dir_op_d  = DIR_OP_WRITE;
            entry_sel = ENTRY_INSTALL;
            dir_ret_d = ST_PART_DROP;
            state_d   = ST_DIR_REQ;
          end
          WALK_VERIFY: begin
            if (parity_q) begin
              walk_d  = WALK_ROLLBACK;
              state_d = ST_WALK_START;
            end else begin
              op_load    = 1'b1;
              op_kind_d  = OP_COUNTER;
              op_index_d = rule_q.rule;
              op_mask_d  = 8'(CNT_CLEAR);
              unit_ret_d = ST_VALIDATE;
              state_d    = ST_OP;
            end
          end
          WALK_ROLLBACK: begin
            status_d = STATUS_PARITY;
            state_d  = ST_RELEASE;
          end
          WALK_VALID: begin
            if (parity_q) begin
              walk_d  = WALK_ROLLBACK;
              state_d = ST_WALK_START;
            end else begin
              dir_load  = 1'b1;
              dir_op_d  = DIR_OP_READ;
              dir_ret_d = ST_FINAL_WRITE;
              state_d   = ST_DIR_REQ;
            end
          end
          WALK_DELETE: begin
            dir_load  = 1'b1;
            dir_op_d  = DIR_OP_WRITE;
            entry_sel = ENTRY_FREE;
            dir_ret_d = ST_RELEASE;
            state_d   = ST_DIR_REQ;
          end
          default: begin
            status_d = parity_q ? STATUS_PARITY : STATUS_DONE;
            state_d  = ST_DONE;
          end
        endcase
      end

      ST_VALIDATE: begin
        walk_d  = WALK_VALID;
        state_d = ST_WALK_START;
      end

      ST_FINAL_WRITE: begin
        status_d  = STATUS_DONE;
        dir_load  = 1'b1;
        dir_op_d  = DIR_OP_WRITE;
        entry_sel = ENTRY_VALID;
        dir_ret_d = ST_DONE;
        state_d   = ST_DIR_REQ;
      end

      // Release the checkers, then free the entry of a failed insert
      ST_RELEASE: begin
        release_o         = 1'b1;
        planner_capture_d = 1'b0;
        unit_ret_d        = is_insert ? ST_FREE : ST_DONE;
        state_d           = ST_PLANNER_WAIT;
      end

      ST_FREE: begin
        dir_load  = 1'b1;
        dir_op_d  = DIR_OP_WRITE;
        entry_sel = ENTRY_FREE;
        dir_ret_d = ST_DONE;
        state_d   = ST_DIR_REQ;
      end

      ST_DONE: begin
        if (cpl_valid_o && cpl_ready_i) begin
          state_d = ST_IDLE;
        end
      end

      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q           <= ST_IDLE;
      dir_ret_q         <= ST_IDLE;
      unit_ret_q        <= ST_IDLE;
      walk_q            <= WALK_VERIFY;
      status_q          <= STATUS_DONE;
      parity_q          <= 1'b0;
      retried_q         <= 1'b0;
      planner_capture_q <= 1'b0;
      dir_op_q          <= DIR_OP_READ;
      place_op_q        <= PLACE_CLEAR;
      op_kind_q         <= OP_NONE;
    end else begin
      state_q           <= state_d;
      dir_ret_q         <= dir_ret_d;
      unit_ret_q        <= unit_ret_d;
      walk_q            <= walk_d;
      status_q          <= status_d;
      parity_q          <= parity_d;
      retried_q         <= retried_d;
      planner_capture_q <= planner_capture_d;
      if (dir_load) begin
        dir_op_q <= dir_op_d;
      end
      if (place_load) begin
        place_op_q <= place_op_d;
      end
      if (op_load) begin
        op_kind_q <= op_kind_d;
      end
    end
  end

  // Hold the command
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      opcode_q      <= cmd_i.opcode;
      tag_q         <= cmd_i.tag;
      rule_q        <= decode_rule(cmd_i.args);
      new_action_q  <= cmd_i.args[0][ActionLsb+:ActionIdxW];
      range_limit_q <= range_limit_i;
      profile_q     <= fa_profile_e'(cmd_i.args[0][ProfileBit]);
    end else if (state_q == ST_LOOKED_UP && !is_insert) begin
      profile_q <= entry_q.profile;
    end
  end

  assign rule_o = rule_q;
  assign range_limit_o = range_limit_q;

  // Capture the directory's answers
  always_ff @(posedge clk_i) begin
    if (state_q == ST_DIR_WAIT && dir_done_i && dir_op_q == DIR_OP_READ) begin
      entry_q <= dir_entry_i;
    end
  end

  // Capture the planner's answers
  always_ff @(posedge clk_i) begin
    if (state_q == ST_PLANNER_WAIT && planner_done_i && planner_capture_q) begin
      planner_ok_q <= planner_ok_i;
      plan_q       <= planner_plan_i;
    end
  end

  // Capture the placer's answers and the lowest failing slot of the first failing walk
  always_ff @(posedge clk_i) begin
    if (state_q == ST_PLACER_WAIT && !move_valid_i && place_done_i) begin
      place_ok_q   <= place_ok_i;
      place_addr_q <= place_addr_i;
    end
    if (state_q == ST_WALK_WAIT && walk_done && walk_parity && !parity_q) begin
      fail_addr_q <= walk_fail_addr;
    end
  end

  // Note the last copy or TCAM entry when it is taken
  always_ff @(posedge clk_i) begin
    if (state_q == ST_COPY_WAIT && copy_valid_i) begin
      last_q <= copy_last_i;
    end else if (state_q == ST_TCAM_WAIT && tcam_valid_i && space_valid_i) begin
      last_q <= tcam_last_i;
    end
  end

  // Build the directory request
  always_comb begin
    dir_wentry_d = '0;
    unique case (entry_sel)
      ENTRY_INSTALL: begin
        dir_wentry_d.sport_range = plan_q.sport_range;
        dir_wentry_d.dport_range = plan_q.dport_range;
        dir_wentry_d.len_range   = plan_q.len_range;
        dir_wentry_d.profile     = rule_q.profile;
        dir_wentry_d.used        = 1'b1;
      end
      ENTRY_VALID: begin
        dir_wentry_d      = entry_q;
        dir_wentry_d.used = 1'b1;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (dir_load) begin
      dir_wentry_q <= dir_wentry_d;
      dir_addr_q   <= dir_addr_d;
      dir_rule_q   <= dir_rule_d;
      dir_from_q   <= dir_from_d;
    end
  end

  // Walk the copy list of the rule
  always_comb begin
    unique case (walk_q)
      WALK_VERIFY: walk_place_op = PLACE_VERIFY;
      WALK_VALID:  walk_place_op = PLACE_MAKE_VALID;
      WALK_MODIFY: walk_place_op = PLACE_SET_ACTION;
      default:     walk_place_op = PLACE_CLEAR;
    endcase
  end

  fa_copy_walk u_copy_walk (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (walk_start),
      .place_op_i       (walk_place_op),
      .pair_i           (pair),
      .action_i         (new_action_q),
      .busy_o           (walk_busy),
      .done_o           (walk_done),
      .parity_o         (walk_parity),
      .fail_addr_o      (walk_fail_addr),
      .dir_req_valid_o  (walk_dir_valid),
      .dir_req_ready_i  (dir_req_ready_i),
      .dir_req_op_o     (walk_dir_op),
      .dir_done_i       (dir_done_i && walk_busy),
      .dir_walk_valid_i (dir_walk_valid_i),
      .dir_walk_addr_i  (dir_walk_addr_i),
      .place_req_valid_o(walk_place_valid),
      .place_req_ready_i(place_req_ready_i),
      .place_req_op_o   (walk_place_req_op),
      .place_req_addr_o (walk_place_addr),
      .place_done_i     (place_done_i && walk_busy),
      .place_ok_i       (place_ok_i),
      .place_addr_i     (place_addr_i),
      .op_valid_o       (walk_op_valid),
      .op_o             (walk_op),
      .op_ready_i       (op_ready_i && walk_op_valid),
      .op_wdata_o       (walk_op_wdata),
      .tcam_rd_valid_i  (tcam_rd_valid_i),
      .tcam_rdata_i     (tcam_rdata_i)
  );

  // Share the directory port with the walk
  assign dir_req_valid_o = walk_busy ? walk_dir_valid : state_q == ST_DIR_REQ;
  assign dir_req_op_o = walk_busy ? walk_dir_op : dir_op_q;
  assign dir_req_rule_o = dir_rule_q;
  assign dir_req_entry_o = dir_wentry_q;
  assign dir_req_addr_o = dir_addr_q;
  assign dir_req_from_o = dir_from_q;

  // Release the checkers of the plan, or of the entry of a deleted rule
  assign release_plan_o = is_insert ? plan_q : '{
          len_range: entry_q.len_range,
          dport_range: entry_q.dport_range,
          sport_range: entry_q.sport_range
      };

  // Share the placer with the walk
  assign place_req_valid_o = walk_busy ? walk_place_valid : state_q == ST_PLACER_REQ;
  assign place_req_op_o = walk_busy ? walk_place_req_op : place_op_q;
  assign place_req_copy_o = copy_i;
  assign place_req_addr_o = walk_place_addr;
  assign place_req_pair_o = pair;
  assign place_req_action_o = new_action_q;

  // Hold the operation and its write data for the settle window
  always_ff @(posedge clk_i) begin
    if (op_load) begin
      op_index_q <= op_index_d;
      op_mask_q  <= op_mask_d;
    end
    if (wdata_load) begin
      wdata_q <= tcam_data_i;
    end
  end

  assign main_op_valid = state_q == ST_OP;

  always_comb begin
    main_op = '0;
    if (main_op_valid) begin
      main_op.kind      = op_kind_q;
      main_op.index     = op_index_q;
      main_op.word_mask = op_mask_q;
    end
  end

  // Keep the write data of the last operation's source until the next operation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_owns_op_q <= 1'b0;
    end else if (walk_op_valid) begin
      walk_owns_op_q <= 1'b1;
    end else if (main_op_valid) begin
      walk_owns_op_q <= 1'b0;
    end
  end

  assign op_valid_o = walk_op_valid || main_op_valid;
  assign op_o = walk_op_valid ? walk_op : main_op;
  assign op_wdata_o = (walk_op_valid || (walk_owns_op_q && !main_op_valid)) ? walk_op_wdata :
      BucketW'(wdata_q);

  // Post the completion once every operation has entered the pipeline
  assign busy_o = state_q != ST_IDLE;
  assign cpl_valid_o = state_q == ST_DONE && !op_pending_i;

  always_comb begin
    cpl_o        = '0;
    cpl_o.opcode = opcode_q;
    cpl_o.tag    = tag_q;
    cpl_o.status = status_q;
    if (status_q == STATUS_PARITY) begin
      cpl_o.data[SlotAddrW-1:0] = fail_addr_q;
    end
  end

  // Assertions
  logic [CopyCountW-1:0] placed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      placed_q <= '0;
    end else if (copy_first_o) begin
      placed_q <= '0;
    end else if (state_q == ST_PLACED && place_ok_q) begin
      placed_q <= placed_q + 1'b1;
    end
  end

  `FA_ASSERT(StartWhenIdle, start_i |-> state_q == ST_IDLE, clk_i, rst_ni)
  `FA_ASSERT(WalkAlone, walk_busy |-> state_q == ST_WALK_WAIT, clk_i, rst_ni)
  `FA_ASSERT(OneOpSource, !(walk_op_valid && main_op_valid), clk_i, rst_ni)
  `FA_ASSERT(SeqOpHeld, op_valid_o && !op_ready_i |=> op_valid_o && $stable(op_o) && $stable
                        (op_wdata_o), clk_i, rst_ni)
  `FA_ASSERT(DirReqHeld, dir_req_valid_o && !dir_req_ready_i |=> dir_req_valid_o && $stable
                         ({dir_req_op_o, dir_req_rule_o, dir_req_entry_o}), clk_i, rst_ni)
  `FA_ASSERT(PlaceReqHeld, place_req_valid_o && !place_req_ready_i |=> place_req_valid_o, clk_i,
             rst_ni)
  `FA_ASSERT(NoDoneWithMove, state_q == ST_PLACER_WAIT |-> !(place_done_i && move_valid_i), clk_i,
             rst_ni)
  `FA_ASSERT(MovesOnlyWhilePlacing, move_valid_i |-> busy_o && place_op_q == PLACE_COPY, clk_i,
             rst_ni)
  `FA_ASSERT(CopyOfRankedPart, state_q == ST_COPY_WAIT && copy_valid_i |-> copy_i.part == part_i,
             clk_i, rst_ni)
  `FA_ASSERT(CopyCountOfPart, state_q == ST_COPY_NEXT && last_q |-> placed_q == part_copies_i,
             clk_i, rst_ni)
  `FA_ASSERT(PairAtEvenEntry,
             main_op_valid && op_kind_q == OP_TCAM_WRITE && pair |-> !op_index_q[0], clk_i, rst_ni)
  `FA_ASSERT(CplHeld, cpl_valid_o && !cpl_ready_i |=> cpl_valid_o && $stable(cpl_o), clk_i, rst_ni)
  `FA_ASSERT(CplKnownWhenValid, cpl_valid_o |-> !$isunknown(cpl_o), clk_i, rst_ni)
  `FA_COVER(InsertDone, cpl_valid_o && is_insert && status_q == STATUS_DONE, clk_i, rst_ni)
  `FA_COVER(InsertToTcam, state_q == ST_TCAM_LINK, clk_i, rst_ni)
  `FA_COVER(InsertRetried, state_q == ST_RETRIED && planner_ok_q, clk_i, rst_ni)
  `FA_COVER(PartitionDropped, part_drop_o, clk_i, rst_ni)
  `FA_COVER(InsertRolledBack, state_q == ST_WALK_END && walk_q == WALK_ROLLBACK, clk_i, rst_ni)
  `FA_COVER(MakeValidParity, state_q == ST_WALK_END && walk_q == WALK_VALID && parity_q, clk_i,
            rst_ni)
  `FA_COVER(ModifyParity, cpl_valid_o && opcode_q == OPC_MODIFY_ACTION && status_q == STATUS_PARITY,
            clk_i, rst_ni)

endmodule
