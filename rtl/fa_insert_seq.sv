// Insert sequencer

`include "fa_assert.svh"

module fa_insert_seq
  import fa_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Insert of a free rule number with checked arguments
    input  logic                            start_i,
    input  logic           [     RuleW-1:0] rule_i,
    input  fa_profile_e                     profile_i,
    output logic                            busy_o,
    output logic                            done_o,
    output fa_status_e                      status_o,
    output fa_engine_err_t                  err_o,
    // Rule directory
    output logic                            dir_req_valid_o,
    input  logic                            dir_req_ready_i,
    output fa_dir_op_e                      dir_req_op_o,
    output logic           [     RuleW-1:0] dir_req_rule_o,
    output fa_dir_entry_t                   dir_req_entry_o,
    output fa_copy_addr_t                   dir_req_addr_o,
    output logic           [ SlotAddrW-1:0] dir_req_from_o,
    input  logic                            dir_done_i,
    input  fa_ecc_status_e                  dir_entry_status_i,
    // Copy list walks
    output logic                            walk_start_o,
    output fa_walk_e                        walk_mode_o,
    input  logic                            walk_done_i,
    input  fa_engine_err_t                  walk_err_i,
    // Range planner
    output logic                            plan_o,
    output logic                            retry_o,
    output logic                            release_o,
    output fa_range_plan_t                  plan_held_o,
    input  logic                            planner_done_i,
    input  logic                            planner_ok_i,
    input  fa_range_plan_t                  planner_plan_i,
    // Copy generator
    output logic                            rank_o,
    input  logic                            rank_done_i,
    input  logic                            part_valid_i,
    input  logic           [  PartIdxW-1:0] part_i,
    input  logic           [CopyCountW-1:0] part_copies_i,
    output logic                            part_drop_o,
    output logic                            copy_first_o,
    output logic                            copy_next_o,
    input  logic                            copy_valid_i,
    input  logic           [  PartIdxW-1:0] copy_part_i,
    input  logic                            copy_last_i,
    input  logic           [CopyCountW-1:0] combos_i,
    output logic                            tcam_first_o,
    output logic                            tcam_next_o,
    input  logic                            tcam_valid_i,
    input  logic           [2*TcamRawW-1:0] tcam_data_i,
    input  logic                            tcam_last_i,
    // Slot placer, copies and the moves they cause
    output logic                            place_req_valid_o,
    input  logic                            place_req_ready_i,
    input  logic                            place_done_i,
    input  logic                            place_ok_i,
    input  logic           [ SlotAddrW-1:0] place_addr_i,
    input  logic                            move_valid_i,
    output logic                            move_ready_o,
    output logic                            move_stop_o,
    input  logic           [     RuleW-1:0] move_rule_i,
    input  logic           [ SlotAddrW-1:0] move_from_i,
    input  logic           [ SlotAddrW-1:0] move_to_i,
    // TCAM writes and the counter clear
    output logic                            op_valid_o,
    output fa_op_t                          op_o,
    input  logic                            op_ready_i,
    output logic           [   BucketW-1:0] op_wdata_o,
    // TCAM space
    input  logic                            space_valid_i,
    input  logic           [  TcamOccW-1:0] free_entries_i,
    input  logic           [  TcamOccW-1:0] free_pairs_i,
    input  logic           [  TcamIdxW-1:0] lowest_entry_i,
    input  logic           [  TcamIdxW-1:0] lowest_pair_i
);

  localparam int unsigned TcamWdataW = 2 * TcamRawW;
  // Bit 3 of an entry's word mask writes its words 3 and 4 together, so four bits write all five
  localparam logic [7:0] EntryWords = 8'h0F;
  localparam logic [7:0] PairWords = 8'hFF;

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_PLAN,
    ST_PLANNER_WAIT,
    ST_PLANNED,
    ST_INSTALL,
    ST_DIR_REQ,
    ST_DIR_WAIT,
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
    ST_PART_DROP,
    ST_TCAM_CHECK,
    ST_TCAM_WAIT,
    ST_TCAM_LINK,
    ST_TCAM_NEXT,
    ST_OP,
    ST_WALK_START,
    ST_WALK_WAIT,
    ST_WALK_END,
    ST_VALIDATE,
    ST_RELEASE,
    ST_FREE,
    ST_DONE
  } state_e;

  typedef enum logic [1:0] {
    ENTRY_INSTALL,
    ENTRY_FREE
  } entry_sel_e;

  // Control registers
  state_e                          state_q;
  state_e                          state_d;
  state_e                          ret_q;
  state_e                          ret_d;
  fa_walk_e                        walk_q;
  fa_walk_e                        walk_d;
  fa_status_e                      status_q;
  fa_status_e                      status_d;
  logic                            retried_q;
  logic                            retried_d;
  logic                            planner_capture_q;
  logic                            planner_capture_d;
  logic                            entry_lost_q;
  logic                            entry_lost_d;
  fa_engine_err_t                  err_q;
  fa_engine_err_t                  err_d;
  fa_engine_err_t                  walk_err;
  logic                            walk_refused;
  fa_engine_err_t                  entry_err;

  // Held answers
  fa_range_plan_t                  plan_q;
  logic                            planner_ok_q;
  logic                            place_ok_q;
  logic           [ SlotAddrW-1:0] place_addr_q;
  logic                            last_q;
  logic           [TcamWdataW-1:0] wdata_q;

  // Requests built here
  logic                            dir_load;
  fa_dir_op_e                      dir_op_d;
  fa_dir_op_e                      dir_op_q;
  entry_sel_e                      entry_sel;
  fa_dir_entry_t                   dir_wentry_d;
  fa_dir_entry_t                   dir_wentry_q;
  fa_copy_addr_t                   dir_addr_d;
  fa_copy_addr_t                   dir_addr_q;
  logic           [     RuleW-1:0] dir_rule_d;
  logic           [     RuleW-1:0] dir_rule_q;
  logic           [ SlotAddrW-1:0] dir_from_d;
  logic           [ SlotAddrW-1:0] dir_from_q;
  logic                            op_load;
  fa_op_kind_e                     op_kind_d;
  fa_op_kind_e                     op_kind_q;
  logic           [     RuleW-1:0] op_index_d;
  logic           [     RuleW-1:0] op_index_q;
  logic           [           7:0] op_mask_d;
  logic           [           7:0] op_mask_q;
  logic                            wdata_load;
  logic                            own_entry_read;
  logic                            dir_entry_ok;
  logic                            pair;
  logic                            tcam_room;

  assign pair = profile_i == PROFILE_IPV6;
  assign tcam_room = pair ? free_pairs_i >= TcamOccW'(combos_i) :
      free_entries_i >= TcamOccW'(combos_i);

  // Error after each walk
  // A walk after a failed check keeps the check's error unless it stops at a link or a
  // mismatch, or does not start from a failing entry, because the copies it leaves behind begin
  // there or at the head. Its slot errors are dropped, since it clears those copies anyway.
  assign walk_err = (walk_err_i.valid && walk_err_i.kind != ERR_SLOT) || !err_q.valid ? walk_err_i :
      err_q;

  // Only a walk that found the entry failing at its start reports DIRECTORY
  assign walk_refused = walk_err_i.valid && walk_err_i.kind == ERR_DIRECTORY;

  // Error of a failing own entry
  assign entry_err = '{valid: 1'b1, kind: ERR_DIRECTORY, addr: SlotAddrW'(rule_i)};

  // A corrected entry is used as read, and only an uncorrectable one fails
  assign dir_entry_ok = dir_entry_status_i != ECC_UNCORRECTABLE;

  // A prepend reads the rule's own entry, and so does a move of one of its copies
  assign own_entry_read = dir_op_q == DIR_OP_PREPEND ||
      (dir_op_q == DIR_OP_MOVE && dir_rule_q == rule_i);

  // Sequence the insert
  always_comb begin
    state_d           = state_q;
    ret_d             = ret_q;
    walk_d            = walk_q;
    status_d          = status_q;
    retried_d         = retried_q;
    planner_capture_d = planner_capture_q;
    entry_lost_d      = entry_lost_q;
    err_d             = err_q;
    dir_load          = 1'b0;
    dir_op_d          = DIR_OP_WRITE;
    entry_sel         = ENTRY_FREE;
    dir_addr_d        = '0;
    dir_rule_d        = rule_i;
    dir_from_d        = '0;
    op_load           = 1'b0;
    op_kind_d         = OP_NONE;
    op_index_d        = '0;
    op_mask_d         = '0;
    wdata_load        = 1'b0;
    walk_start_o      = 1'b0;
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
          status_d     = STATUS_DONE;
          retried_d    = 1'b0;
          entry_lost_d = 1'b0;
          err_d        = '0;
          state_d      = ST_PLAN;
        end
      end

      // Ranges and checkers
      ST_PLAN: begin
        plan_o            = 1'b1;
        planner_capture_d = 1'b1;
        ret_d             = ST_PLANNED;
        state_d           = ST_PLANNER_WAIT;
      end

      ST_PLANNER_WAIT: begin
        if (planner_done_i) begin
          state_d = ret_q;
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
        entry_sel = ENTRY_INSTALL;
        ret_d     = ST_RANK;
        state_d   = ST_DIR_REQ;
      end

      ST_DIR_REQ: begin
        if (dir_req_ready_i) begin
          state_d = ST_DIR_WAIT;
        end
      end

      // Stop at a failing own entry, which the checkers and the pending copies are left to
      // A failing move is acknowledged with a stop, so that the placer makes that move whole and
      // writes no more of its path.
      ST_DIR_WAIT: begin
        if (dir_done_i) begin
          if (own_entry_read && !dir_entry_ok) begin
            entry_lost_d = 1'b1;
            err_d        = entry_err;
          end
          if (own_entry_read && !dir_entry_ok && dir_op_q == DIR_OP_PREPEND) begin
            status_d = STATUS_ECC;
            state_d  = ST_DONE;
          end else begin
            state_d = ret_q;
          end
        end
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
          ret_d             = ST_RETRIED;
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
          state_d = ST_PLACER_REQ;
        end
      end

      ST_PLACER_REQ: begin
        if (place_req_ready_i) begin
          state_d = ST_PLACER_WAIT;
        end
      end

      // Let the copy list follow each relocation before the placer goes on
      ST_PLACER_WAIT: begin
        if (move_valid_i) begin
          dir_load   = 1'b1;
          dir_op_d   = DIR_OP_MOVE;
          dir_rule_d = move_rule_i;
          dir_addr_d = '{is_tcam: 1'b0, addr: move_to_i};
          dir_from_d = move_from_i;
          ret_d      = ST_MOVE_ACK;
          state_d    = ST_DIR_REQ;
        end else if (place_done_i) begin
          state_d = ST_PLACED;
        end
      end

      ST_MOVE_ACK: begin
        move_ready_o = 1'b1;
        state_d      = ST_PLACER_WAIT;
      end

      ST_PLACED: begin
        if (entry_lost_q) begin
          status_d = STATUS_ECC;
          state_d  = ST_DONE;
        end else if (place_ok_q) begin
          dir_load   = 1'b1;
          dir_op_d   = DIR_OP_PREPEND;
          dir_addr_d = '{is_tcam: 1'b0, addr: place_addr_q};
          ret_d      = ST_COPY_NEXT;
          state_d    = ST_DIR_REQ;
        end else begin
          walk_d  = WALK_CLEAN;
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
          ret_d      = ST_TCAM_LINK;
          state_d    = ST_OP;
        end
      end

      ST_TCAM_LINK: begin
        dir_load   = 1'b1;
        dir_op_d   = DIR_OP_PREPEND;
        dir_addr_d = '{is_tcam: 1'b1, addr: SlotAddrW'(op_index_q)};
        ret_d      = ST_TCAM_NEXT;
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
          state_d = ret_q;
        end
      end

      // Walks of the copy list
      ST_WALK_START: begin
        walk_start_o = 1'b1;
        state_d      = ST_WALK_WAIT;
      end

      ST_WALK_WAIT: begin
        if (walk_done_i) begin
          state_d = ST_WALK_END;
        end
      end

      // A clean-up after a failed check always ends the insert
      // A walk that did not start leaves the entry, the checkers and the copies as they are,
      // because the entry that names them cannot be trusted. The entry is freed only after a
      // walk that read it without an uncorrectable error.
      ST_WALK_END: begin
        err_d = walk_err;
        if (walk_refused) begin
          entry_lost_d = 1'b1;
          status_d     = STATUS_ECC;
          state_d      = ST_DONE;
        end else begin
          unique case (walk_q)
            WALK_CLEAN: begin
              if (walk_err.valid) begin
                status_d = STATUS_ECC;
                state_d  = ST_RELEASE;
              end else begin
                dir_load  = 1'b1;
                entry_sel = ENTRY_INSTALL;
                ret_d     = ST_PART_DROP;
                state_d   = ST_DIR_REQ;
              end
            end
            WALK_VERIFY: begin
              if (walk_err_i.valid) begin
                walk_d  = WALK_CLEAN;
                state_d = ST_WALK_START;
              end else begin
                op_load    = 1'b1;
                op_kind_d  = OP_COUNTER;
                op_index_d = rule_i;
                op_mask_d  = 8'(CNT_CLEAR);
                ret_d      = ST_VALIDATE;
                state_d    = ST_OP;
              end
            end
            WALK_VALID: begin
              if (walk_err_i.valid) begin
                walk_d  = WALK_ROLLBACK;
                state_d = ST_WALK_START;
              end else begin
                status_d = STATUS_DONE;
                state_d  = ST_DONE;
              end
            end
            default: begin
              status_d = STATUS_ECC;
              state_d  = ST_RELEASE;
            end
          endcase
        end
      end

      ST_VALIDATE: begin
        walk_d  = WALK_VALID;
        state_d = ST_WALK_START;
      end

      // Release the checkers, then free the entry of a failed insert
      ST_RELEASE: begin
        release_o         = 1'b1;
        planner_capture_d = 1'b0;
        ret_d             = ST_FREE;
        state_d           = ST_PLANNER_WAIT;
      end

      ST_FREE: begin
        dir_load  = 1'b1;
        entry_sel = ENTRY_FREE;
        ret_d     = ST_DONE;
        state_d   = ST_DIR_REQ;
      end

      ST_DONE: state_d = ST_IDLE;

      default: state_d = ST_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q           <= ST_IDLE;
      ret_q             <= ST_IDLE;
      walk_q            <= WALK_VERIFY;
      status_q          <= STATUS_DONE;
      retried_q         <= 1'b0;
      planner_capture_q <= 1'b0;
      entry_lost_q      <= 1'b0;
      err_q             <= '0;
      dir_op_q          <= DIR_OP_WRITE;
      op_kind_q         <= OP_NONE;
    end else begin
      state_q           <= state_d;
      ret_q             <= ret_d;
      walk_q            <= walk_d;
      status_q          <= status_d;
      retried_q         <= retried_d;
      planner_capture_q <= planner_capture_d;
      entry_lost_q      <= entry_lost_d;
      err_q             <= err_d;
      if (dir_load) begin
        dir_op_q <= dir_op_d;
      end
      if (op_load) begin
        op_kind_q <= op_kind_d;
      end
    end
  end

  // Capture the planner's and the placer's answers
  always_ff @(posedge clk_i) begin
    if (state_q == ST_PLANNER_WAIT && planner_done_i && planner_capture_q) begin
      planner_ok_q <= planner_ok_i;
      plan_q       <= planner_plan_i;
    end
    if (state_q == ST_PLACER_WAIT && !move_valid_i && place_done_i) begin
      place_ok_q   <= place_ok_i;
      place_addr_q <= place_addr_i;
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

  // Build the directory request; the directory adds the check bits
  always_comb begin
    dir_wentry_d = '0;
    if (entry_sel == ENTRY_INSTALL) begin
      dir_wentry_d.sport_range = plan_q.sport_range;
      dir_wentry_d.dport_range = plan_q.dport_range;
      dir_wentry_d.len_range   = plan_q.len_range;
      dir_wentry_d.profile     = profile_i;
      dir_wentry_d.used        = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dir_load) begin
      dir_wentry_q <= dir_wentry_d;
      dir_addr_q   <= dir_addr_d;
      dir_rule_q   <= dir_rule_d;
      dir_from_q   <= dir_from_d;
    end
  end

  assign dir_req_valid_o = state_q == ST_DIR_REQ;
  assign dir_req_op_o    = dir_op_q;
  assign dir_req_rule_o  = dir_rule_q;
  assign dir_req_entry_o = dir_wentry_q;
  assign dir_req_addr_o  = dir_addr_q;
  assign dir_req_from_o  = dir_from_q;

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

  assign op_valid_o = state_q == ST_OP;
  assign op_wdata_o = BucketW'(wdata_q);

  always_comb begin
    op_o = '0;
    if (op_valid_o) begin
      op_o.kind      = op_kind_q;
      op_o.index     = op_index_q;
      op_o.word_mask = op_mask_q;
    end
  end

  // Report the end of the insert
  assign busy_o            = state_q != ST_IDLE;
  assign done_o            = state_q == ST_DONE;
  assign status_o          = status_q;
  assign err_o             = err_q;
  assign walk_mode_o       = walk_q;
  assign plan_held_o       = plan_q;
  assign place_req_valid_o = state_q == ST_PLACER_REQ;

  // Stop the placer's path at a move that found the own entry failing
  assign move_stop_o       = state_q == ST_MOVE_ACK && entry_lost_q;

  // Assertions
  logic [CopyCountW-1:0] placed_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The checks read only the state and the UDF mask of a written entry.
  fa_tcam_entry_t written_first;
  fa_tcam_entry_t written_second;
  /* verilator lint_on UNUSEDSIGNAL */
  logic tcam_write;

  assign written_first = fa_tcam_entry_t'(wdata_q[TcamEntryW-1:0]);
  assign written_second = fa_tcam_entry_t'(wdata_q[TcamRawW+:TcamEntryW]);
  assign tcam_write = op_valid_o && op_kind_q == OP_TCAM_WRITE;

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
  `FA_ASSERT(OneEndPerInsert, done_o |=> !done_o, clk_i, rst_ni)
  `FA_ASSERT(EccWithError, done_o && status_q == STATUS_ECC |-> err_q.valid, clk_i, rst_ni)
  `FA_ASSERT(ErrorOnlyWithEcc, done_o && status_q != STATUS_ECC |-> !err_q.valid, clk_i, rst_ni)
  `FA_ASSERT(
      NoCopyAfterCleanError,
      state_q == ST_WALK_END && walk_q == WALK_CLEAN && walk_err_i.valid |=> !part_drop_o && !copy_first_o,
      clk_i, rst_ni)
  `FA_ASSERT(OpHeld, op_valid_o && !op_ready_i |=> op_valid_o && $stable(op_o) && $stable
                     (op_wdata_o), clk_i, rst_ni)
  `FA_ASSERT(DirReqHeld, dir_req_valid_o && !dir_req_ready_i |=> dir_req_valid_o && $stable
                         ({dir_req_op_o, dir_req_rule_o, dir_req_entry_o}), clk_i, rst_ni)
  `FA_ASSERT(NoDoneWithMove, state_q == ST_PLACER_WAIT |-> !(place_done_i && move_valid_i), clk_i,
             rst_ni)
  `FA_ASSERT(CopyOfRankedPart, state_q == ST_COPY_WAIT && copy_valid_i |-> copy_part_i == part_i,
             clk_i, rst_ni)
  `FA_ASSERT(CopyCountOfPart, state_q == ST_COPY_NEXT && last_q |-> placed_q == part_copies_i,
             clk_i, rst_ni)
  `FA_ASSERT(PairAtEvenEntry, op_valid_o && op_kind_q == OP_TCAM_WRITE && pair |-> !op_index_q[0],
             clk_i, rst_ni)
  `FA_ASSERT(TcamCopyWhole, tcam_write |-> op_mask_q == (pair ? PairWords : EntryWords), clk_i,
             rst_ni)
  `FA_ASSERT(
      TcamCopyPending,
      tcam_write |-> written_first.state == SLOT_PENDING && (!pair || written_second.state == SLOT_PENDING),
      clk_i, rst_ni)
  `FA_ASSERT(EntryLostEndsInsert, state_q == ST_PLACED && entry_lost_q |=> state_q == ST_DONE,
             clk_i, rst_ni)
  `FA_ASSERT(StoppedPathNotPlaced,
             state_q == ST_PLACER_WAIT && entry_lost_q && place_done_i |-> !place_ok_i, clk_i,
             rst_ni)
  `FA_ASSERT(EntryLostKeepsCheckers,
             entry_lost_q |-> !release_o && !(dir_req_valid_o && dir_req_op_o == DIR_OP_WRITE),
             clk_i, rst_ni)
  `FA_ASSERT(
      RefusedWalkEndsInsert,
      state_q == ST_WALK_END && walk_refused |=> state_q == ST_DONE && entry_lost_q && err_q.kind == ERR_DIRECTORY,
      clk_i, rst_ni)
  `FA_COVER(InsertToTcam, state_q == ST_TCAM_LINK, clk_i, rst_ni)
  `FA_COVER(UdfPairToTcam,
            tcam_write && pair && written_first.udf_mask != '0 && written_second.udf_mask != '0,
            clk_i, rst_ni)
  `FA_COVER(MacPlacedInBank, state_q == ST_PLACED && place_ok_q && profile_i == PROFILE_MAC, clk_i,
            rst_ni)
  `FA_COVER(MacSpilledToTcam, state_q == ST_TCAM_LINK && profile_i == PROFILE_MAC, clk_i, rst_ni)
  `FA_COVER(InsertRetried, state_q == ST_RETRIED && planner_ok_q, clk_i, rst_ni)
  `FA_COVER(PartitionDropped, part_drop_o, clk_i, rst_ni)
  `FA_COVER(CleanWalkFailed,
            state_q == ST_WALK_END && walk_q == WALK_CLEAN && walk_err_i.valid && !walk_refused,
            clk_i, rst_ni)
  `FA_COVER(InsertRolledBack, state_q == ST_WALK_END && walk_q == WALK_ROLLBACK && !walk_refused,
            clk_i, rst_ni)
  `FA_COVER(OwnEntryLostAtPrepend,
            state_q == ST_DIR_WAIT && dir_done_i && dir_op_q == DIR_OP_PREPEND && !dir_entry_ok,
            clk_i, rst_ni)
  `FA_COVER(
      OwnEntryLostAtMove,
      state_q == ST_DIR_WAIT && dir_done_i && dir_op_q == DIR_OP_MOVE && own_entry_read && !dir_entry_ok,
      clk_i, rst_ni)
  `FA_COVER(MakeValidUncorrectable,
            state_q == ST_WALK_END && walk_q == WALK_VALID && walk_err_i.valid && !walk_refused,
            clk_i, rst_ni)

endmodule
