// Fix sequencer

`include "fa_assert.svh"

module fa_fix_seq
  import fa_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // Turn and the entry that it fixes
    input  logic                                start_i,
    input  logic                                action_i,
    input  logic           [    ActionIdxW-1:0] index_i,
    input  logic           [      NumBanks-1:0] banks_i,
    output logic                                busy_o,
    // Progress to the fix queue
    output logic                                write_o,
    output logic                                done_o,
    output logic           [      NumBanks-1:0] written_o,
    output logic                                action_written_o,
    // Operation port
    output logic                                op_valid_o,
    output fa_op_t                              op_o,
    input  logic                                op_ready_i,
    output logic           [       BucketW-1:0] op_wdata_o,
    output logic           [SlotsPerBucket-1:0] op_keep_o,
    // Read returns
    input  logic                                bank_rd_valid_i,
    input  logic           [       BucketW-1:0] bank_rdata_i     [NumBanks],
    input  logic                                bank_dec_valid_i,
    input  logic           [       BucketW-1:0] bank_dec_rdata_i [NumBanks],
    input  fa_ecc_status_e [SlotsPerBucket-1:0] bank_dec_status_i[NumBanks],
    input  logic                                action_rd_valid_i,
    input  fa_action_t                          action_dec_i,
    input  fa_ecc_status_e                      action_status_i
);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_LOAD,
    ST_READ,
    ST_WAIT,
    ST_WRITE
  } state_e;

  state_e                      state_q;
  state_e                      state_d;
  logic                        action_q;
  logic   [    ActionIdxW-1:0] index_q;
  logic   [      NumBanks-1:0] left_q;
  logic   [      NumBanks-1:0] written_q;
  logic                        action_written_q;
  logic   [      BankIdxW-1:0] bank;
  logic   [       BucketW-1:0] image_q;
  logic   [SlotsPerBucket-1:0] keep_q;
  logic                        accept;
  logic                        returned;
  logic                        corrected;
  logic                        last;

  assign accept   = op_valid_o && op_ready_i;
  assign returned = action_q ? action_rd_valid_i : bank_dec_valid_i;

  // Take the lowest bank still to do
  always_comb begin
    bank = '0;
    for (int b = NumBanks - 1; b >= 0; b--) begin
      if (left_q[b]) begin
        bank = BankIdxW'(b);
      end
    end
  end

  assign last = action_q || (left_q & ~(NumBanks'(1) << bank)) == '0;

  // Decide whether the word read still holds a corrected error
  always_comb begin
    corrected = 1'b0;
    if (action_q) begin
      corrected = action_status_i == ECC_CORRECTED;
    end else begin
      for (int s = 0; s < SlotsPerBucket; s++) begin
        if (bank_dec_status_i[bank][s] == ECC_CORRECTED) begin
          corrected = 1'b1;
        end
      end
    end
  end

  // Read each bank or the action word, and write back what is still corrected
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      ST_IDLE: begin
        if (start_i) begin
          state_d = ST_LOAD;
        end
      end
      ST_LOAD: state_d = ST_READ;
      ST_READ: begin
        if (accept) begin
          state_d = ST_WAIT;
        end
      end
      ST_WAIT: begin
        if (returned) begin
          if (corrected) begin
            state_d = ST_WRITE;
          end else if (last) begin
            state_d = ST_IDLE;
          end else begin
            state_d = ST_READ;
          end
        end
      end
      ST_WRITE: begin
        if (accept) begin
          state_d = last ? ST_IDLE : ST_READ;
        end
      end
      default: state_d = ST_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= ST_IDLE;
      left_q           <= '0;
      written_q        <= '0;
      action_written_q <= 1'b0;
    end else begin
      state_q <= state_d;
      if (start_i) begin
        written_q        <= '0;
        action_written_q <= 1'b0;
      end
      // Take the banks a cycle after the start, once a post of the start cycle has merged in
      if (state_q == ST_LOAD) begin
        left_q <= banks_i;
      end else if (state_q == ST_WRITE && accept) begin
        left_q[bank] <= 1'b0;
        if (action_q) begin
          action_written_q <= 1'b1;
        end else begin
          written_q[bank] <= 1'b1;
        end
      end else if (state_q == ST_WAIT && returned && !corrected) begin
        left_q[bank] <= 1'b0;
      end

      // Drop the written flags at the end of the fix, after the queue has taken them
      if (done_o) begin
        written_q        <= '0;
        action_written_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      action_q <= action_i;
      index_q  <= index_i;
    end
  end

  // Build the write-back image
  // An uncorrectable slot keeps its stored bits. The decoded return carries exactly those bits
  // for it, so the image is loaded from that return alone.
  fa_action_t                    action_fixed;
  logic       [ActionCheckW-1:0] action_check;

  assign action_fixed = action_dec_i;

  fa_secded_enc #(
      .DataW (ActionW),
      .CheckW(ActionCheckW)
  ) u_action_enc (
      .data_i (action_fixed),
      .check_o(action_check)
  );

  always_ff @(posedge clk_i) begin
    if (state_q == ST_WAIT && returned) begin
      if (action_q) begin
        image_q <= BucketW'({action_check, action_fixed});
        keep_q  <= '0;
      end else begin
        image_q <= bank_dec_rdata_i[bank];
        for (int s = 0; s < SlotsPerBucket; s++) begin
          keep_q[s] <= bank_dec_status_i[bank][s] == ECC_UNCORRECTABLE;
        end
      end
    end
  end

  // Present the operation
  always_comb begin
    op_o           = '0;
    op_o.bank_mask = NumBanks'(1) << bank;
    op_o.bucket    = {NumBanks{index_q[BucketIdxW-1:0]}};
    op_o.index     = RuleW'(index_q);
    if (action_q) begin
      op_o.kind      = (state_q == ST_WRITE) ? OP_ACTION_WRITE : OP_ACTION_READ;
      op_o.bank_mask = '0;
    end else begin
      op_o.kind = (state_q == ST_WRITE) ? OP_BANK_WRITE : OP_BANK_READ;
    end
  end

  assign op_valid_o       = state_q inside {ST_READ, ST_WRITE};
  assign op_wdata_o       = image_q;
  assign op_keep_o        = keep_q;
  assign busy_o           = state_q != ST_IDLE;

  assign write_o          = state_q == ST_WRITE && accept;
  assign done_o           = busy_o && state_d == ST_IDLE;
  assign written_o        = written_q | ((write_o && !action_q) ? NumBanks'(1) << bank : '0);
  assign action_written_o = action_written_q || (write_o && action_q);

  // Assertions
`ifndef SYNTHESIS
  logic [BucketW-1:0] stored_q;

  always_ff @(posedge clk_i) begin
    if (bank_rd_valid_i) begin
      stored_q <= bank_rdata_i[bank];
    end
  end

  // Uncorrectable slots of the decoded return equal the stored slots read a cycle earlier
  logic stored_kept;

  always_comb begin
    stored_kept = 1'b1;
    for (int s = 0; s < SlotsPerBucket; s++) begin
      if (bank_dec_status_i[bank][s] == ECC_UNCORRECTABLE &&
          bank_dec_rdata_i[bank][s*SlotW+:SlotW] != stored_q[s*SlotW+:SlotW]) begin
        stored_kept = 1'b0;
      end
    end
  end
`endif

  `FA_ASSERT(StartWhenIdle, start_i |-> state_q == ST_IDLE, clk_i, rst_ni)
  `FA_ASSERT(LoadWithWork, state_q == ST_LOAD |-> action_q || banks_i != '0, clk_i, rst_ni)
  `FA_ASSERT(OpHeld, op_valid_o && !op_ready_i |=> op_valid_o && $stable(op_o) && $stable
                     (op_wdata_o) && $stable(op_keep_o), clk_i, rst_ni)
  `FA_ASSERT(BankReadsOne, op_valid_o && !action_q |-> $onehot(op_o.bank_mask), clk_i, rst_ni)
  `FA_ASSERT(ReturnOnlyWhenWaiting, (bank_dec_valid_i || action_rd_valid_i) |-> state_q == ST_WAIT,
             clk_i, rst_ni)
  `FA_ASSERT(StoredFollowsRead, bank_rd_valid_i |=> bank_dec_valid_i, clk_i, rst_ni)
  `FA_ASSERT(UncorrectableKeptAsStored, bank_dec_valid_i && !action_q |-> stored_kept, clk_i,
             rst_ni)
  `FA_ASSERT(LeftOnlyShrinks, busy_o && state_q != ST_LOAD |=> (left_q & ~$past(left_q)) == '0,
             clk_i, rst_ni)
  `FA_ASSERT(IdleWithoutWrites, !busy_o |-> written_q == '0 && !action_written_q, clk_i, rst_ni)
  `FA_ASSERT_KNOWN(OpValidKnown, op_valid_o, clk_i, rst_ni)
  `FA_ASSERT_KNOWN(DoneKnown, done_o, clk_i, rst_ni)
  `FA_COVER(BucketFixWritten, write_o && !action_q, clk_i, rst_ni)
  `FA_COVER(BucketFixClean, state_q == ST_WAIT && bank_dec_valid_i && !corrected, clk_i, rst_ni)
  `FA_COVER(BucketFixKeptUncorrectable, write_o && !action_q && keep_q != '0, clk_i, rst_ni)
  `FA_COVER(BucketFixTwoBanks, done_o && $countones(written_o) > 1, clk_i, rst_ni)
  `FA_COVER(ActionFixWritten, write_o && action_q, clk_i, rst_ni)
  `FA_COVER(ActionFixClean, state_q == ST_WAIT && action_rd_valid_i && !corrected, clk_i, rst_ni)

endmodule
