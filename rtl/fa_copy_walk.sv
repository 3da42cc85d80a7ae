// Copy list walker

`include "fa_assert.svh"

module fa_copy_walk
  import fa_pkg::*;
#(
    localparam int unsigned WordW = 128
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Walk request
    input  logic                           start_i,
    input  fa_place_op_e                   place_op_i,
    input  logic                           pair_i,
    input  logic          [ActionIdxW-1:0] action_i,
    output logic                           busy_o,
    output logic                           done_o,
    output logic                           parity_o,
    output logic          [ SlotAddrW-1:0] fail_addr_o,
    // Rule directory
    output logic                           dir_req_valid_o,
    input  logic                           dir_req_ready_i,
    output fa_dir_op_e                     dir_req_op_o,
    input  logic                           dir_done_i,
    input  logic                           dir_walk_valid_i,
    input  fa_copy_addr_t                  dir_walk_addr_i,
    // Slot placer
    output logic                           place_req_valid_o,
    input  logic                           place_req_ready_i,
    output fa_place_op_e                   place_req_op_o,
    output logic          [ SlotAddrW-1:0] place_req_addr_o,
    input  logic                           place_done_i,
    input  logic                           place_ok_i,
    input  logic          [ SlotAddrW-1:0] place_addr_i,
    // TCAM reads and writes
    output logic                           op_valid_o,
    output fa_op_t                         op_o,
    input  logic                           op_ready_i,
    output logic          [   BucketW-1:0] op_wdata_o,
    input  logic                           tcam_rd_valid_i,
    input  logic          [     WordW-1:0] tcam_rdata_i
);

  localparam int unsigned TcamWdataW = 2 * TcamRawW;
  localparam int unsigned StateWord = 2;
  localparam logic [7:0] EntryWords = 8'h0F;
  localparam logic [7:0] PairWords = 8'hFF;
  localparam logic [7:0] EntryStateWord = 8'h04;
  localparam logic [7:0] PairStateWords = 8'h44;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_DIR_REQ,
    ST_DIR_WAIT,
    ST_STEP,
    ST_PLACER_REQ,
    ST_PLACER_WAIT,
    ST_OP,
    ST_READ_WAIT,
    ST_PATCH,
    ST_DONE
  } state_e;

  state_e                         state_q;
  state_e                         state_d;
  state_e                         op_ret_q;
  state_e                         op_ret_d;
  fa_place_op_e                   place_op_q;
  fa_dir_op_e                     dir_op_q;
  fa_dir_op_e                     dir_op_d;
  logic                           pair_q;
  logic          [ActionIdxW-1:0] action_q;
  logic                           half_q;
  logic                           half_d;
  logic                           parity_q;
  logic                           parity_d;
  logic          [ SlotAddrW-1:0] fail_addr_q;
  logic                           walk_valid_q;
  fa_copy_addr_t                  walk_addr_q;
  logic                           op_load;
  fa_op_kind_e                    op_kind_d;
  fa_op_kind_e                    op_kind_q;
  logic          [     RuleW-1:0] op_index_d;
  logic          [     RuleW-1:0] op_index_q;
  logic          [           7:0] op_mask_d;
  logic          [           7:0] op_mask_q;
  logic                           wdata_zero;
  logic                           wdata_patch;
  logic          [     WordW-1:0] state_word_q  [2];
  logic          [TcamWdataW-1:0] patched_words;
  logic          [TcamWdataW-1:0] wdata_q;
  logic                           checked;
  logic                           tcam_skip;
  logic                           tcam_clear;

  // Decide per copy what the walk does
  assign checked    = place_op_q != PLACE_CLEAR;
  assign tcam_skip  = place_op_q == PLACE_VERIFY;
  assign tcam_clear = place_op_q == PLACE_CLEAR;

  // Step through the copy list
  always_comb begin
    state_d     = state_q;
    op_ret_d    = op_ret_q;
    dir_op_d    = dir_op_q;
    half_d      = half_q;
    parity_d    = parity_q;
    op_load     = 1'b0;
    op_kind_d   = OP_NONE;
    op_index_d  = '0;
    op_mask_d   = '0;
    wdata_zero  = 1'b0;
    wdata_patch = 1'b0;

    unique case (state_q)
      ST_IDLE: begin
        if (start_i) begin
          parity_d = 1'b0;
          dir_op_d = DIR_OP_FIRST;
          state_d  = ST_DIR_REQ;
        end
      end

      ST_DIR_REQ: begin
        if (dir_req_ready_i) begin
          state_d = ST_DIR_WAIT;
        end
      end

      ST_DIR_WAIT: begin
        if (dir_done_i) begin
          state_d = ST_STEP;
        end
      end

      ST_STEP: begin
        dir_op_d = DIR_OP_NEXT;
        if (!walk_valid_q) begin
          state_d = ST_DONE;
        end else if (!walk_addr_q.is_tcam) begin
          state_d = ST_PLACER_REQ;
        end else if (tcam_skip) begin
          state_d = ST_DIR_REQ;
        end else if (tcam_clear) begin
          wdata_zero = 1'b1;
          op_load    = 1'b1;
          op_kind_d  = OP_TCAM_WRITE;
          op_index_d = RuleW'(walk_addr_q.addr[TcamIdxW-1:0]);
          op_mask_d  = pair_q ? PairWords : EntryWords;
          op_ret_d   = ST_DIR_REQ;
          state_d    = ST_OP;
        end else begin
          half_d     = 1'b0;
          op_load    = 1'b1;
          op_kind_d  = OP_TCAM_READ;
          op_index_d = RuleW'(walk_addr_q.addr[TcamIdxW-1:0]);
          op_mask_d  = EntryStateWord;
          op_ret_d   = ST_READ_WAIT;
          state_d    = ST_OP;
        end
      end

      ST_PLACER_REQ: begin
        if (place_req_ready_i) begin
          state_d = ST_PLACER_WAIT;
        end
      end

      ST_PLACER_WAIT: begin
        if (place_done_i) begin
          if (checked && !place_ok_i) begin
            parity_d = 1'b1;
          end
          state_d = ST_DIR_REQ;
        end
      end

      ST_OP: begin
        if (op_ready_i) begin
          state_d = op_ret_q;
        end
      end

      // Read word 2 of each entry, patch it and write it back in one operation
      ST_READ_WAIT: begin
        if (tcam_rd_valid_i) begin
          if (pair_q && !half_q) begin
            half_d     = 1'b1;
            op_load    = 1'b1;
            op_kind_d  = OP_TCAM_READ;
            op_index_d = op_index_q | RuleW'(1);
            op_mask_d  = EntryStateWord;
            op_ret_d   = ST_READ_WAIT;
            state_d    = ST_OP;
          end else begin
            state_d = ST_PATCH;
          end
        end
      end

      ST_PATCH: begin
        wdata_patch = 1'b1;
        op_load     = 1'b1;
        op_kind_d   = OP_TCAM_WRITE;
        op_index_d  = RuleW'(walk_addr_q.addr[TcamIdxW-1:0]);
        op_mask_d   = pair_q ? PairStateWords : EntryStateWord;
        op_ret_d    = ST_DIR_REQ;
        state_d     = ST_OP;
      end

      ST_DONE: begin
        state_d = ST_IDLE;
      end

      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= ST_IDLE;
      op_ret_q  <= ST_IDLE;
      dir_op_q  <= DIR_OP_FIRST;
      half_q    <= 1'b0;
      parity_q  <= 1'b0;
      op_kind_q <= OP_NONE;
    end else begin
      state_q  <= state_d;
      op_ret_q <= op_ret_d;
      dir_op_q <= dir_op_d;
      half_q   <= half_d;
      parity_q <= parity_d;
      if (op_load) begin
        op_kind_q <= op_kind_d;
      end
    end
  end

  // Hold the request
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      place_op_q <= place_op_i;
      pair_q     <= pair_i;
      action_q   <= action_i;
    end
  end

  // Capture each step of the list
  always_ff @(posedge clk_i) begin
    if (state_q == ST_DIR_WAIT && dir_done_i) begin
      walk_valid_q <= dir_walk_valid_i;
      walk_addr_q  <= dir_walk_addr_i;
    end
  end

  // Keep the lowest failing slot
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      fail_addr_q <= '1;
    end else if (state_q == ST_PLACER_WAIT && place_done_i && checked && !place_ok_i &&
                 place_addr_i < fail_addr_q) begin
      fail_addr_q <= place_addr_i;
    end
  end

  // Patch word 2 of each entry: the state for turning copies valid, else the action
  always_comb begin
    fa_tcam_entry_t                  entry;
    logic           [TcamEntryW-1:0] raw;

    patched_words = '0;
    for (int h = 0; h < 2; h++) begin
      raw = '0;
      raw[StateWord*WordW+:WordW] = state_word_q[h];
      entry = fa_tcam_entry_t'(raw);
      if (place_op_q == PLACE_MAKE_VALID) begin
        entry.state = SLOT_VALID;
      end else begin
        entry.action = action_q;
      end
      patched_words[h*TcamRawW+:TcamEntryW] = entry;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == ST_READ_WAIT && tcam_rd_valid_i) begin
      state_word_q[half_q] <= tcam_rdata_i;
    end
  end

  // Hold the operation and its write data for the settle window
  always_ff @(posedge clk_i) begin
    if (op_load) begin
      op_index_q <= op_index_d;
      op_mask_q  <= op_mask_d;
    end
    if (wdata_zero) begin
      wdata_q <= '0;
    end else if (wdata_patch) begin
      wdata_q <= patched_words;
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

  // Drive the requests and the result
  assign dir_req_valid_o   = state_q == ST_DIR_REQ;
  assign dir_req_op_o      = dir_op_q;
  assign place_req_valid_o = state_q == ST_PLACER_REQ;
  assign place_req_op_o    = place_op_q;
  assign place_req_addr_o  = walk_addr_q.addr;

  assign busy_o            = state_q != ST_IDLE;
  assign done_o            = state_q == ST_DONE;
  assign parity_o          = parity_q;
  assign fail_addr_o       = fail_addr_q;

  // Assertions
  `FA_ASSERT(StartWhenIdle, start_i |-> state_q == ST_IDLE, clk_i, rst_ni)
  `FA_ASSERT(WalkOpsOnly, place_req_valid_o |-> place_op_q != PLACE_COPY, clk_i, rst_ni)
  `FA_ASSERT(WalkDirOpsOnly, dir_req_valid_o |-> dir_req_op_o inside {DIR_OP_FIRST, DIR_OP_NEXT},
             clk_i, rst_ni)
  `FA_ASSERT(WalkOpHeld, op_valid_o && !op_ready_i |=> op_valid_o && $stable(op_o) && $stable
                         (op_wdata_o), clk_i, rst_ni)
  `FA_ASSERT(PairAtEvenEntry,
             op_valid_o && pair_q && op_kind_q == OP_TCAM_WRITE |-> !op_index_q[0], clk_i, rst_ni)
  `FA_COVER(TcamPatched, state_q == ST_PATCH, clk_i, rst_ni)
  `FA_COVER(PairPatched, state_q == ST_PATCH && pair_q, clk_i, rst_ni)
  `FA_COVER(CopyFailed, state_q == ST_PLACER_WAIT && place_done_i && checked && !place_ok_i, clk_i,
            rst_ni)

endmodule
