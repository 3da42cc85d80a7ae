// Slot arbiter at the head of the lookup pipeline

`include "fa_assert.svh"

module fa_slot_arbiter
  import fa_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       enable_i,
    input  logic                       key_valid_i,
    output logic                       key_ready_o,
    input  fa_key_t                    key_i,
    input  logic                       result_pop_i,
    input  logic                       op_valid_i,
    input  fa_op_t                     op_i,
    output logic                       op_ready_o,
    input  logic                       scrub_valid_i,
    input  logic           [RuleW-1:0] scrub_index_i,
    output logic                       scrub_ready_o,
    output logic                       guard_taken_o,
    output fa_stage_kind_e             s1_kind_o,
    output fa_op_t                     s1_op_o,
    output fa_key_t                    s1_key_o
);

  localparam int unsigned CreditW = $clog2(ResultFifoDepth + 1);
  localparam int unsigned WaitW = $clog2(GuardWait + 1);

  // The guard closes the key port once an op has waited this many cycles
  localparam int unsigned GuardTrigger = GuardWait - 1;

  logic key_fire;
  logic key_ready_d;
  logic key_ready_q;
  logic key_in_s1_q;
  fa_key_t key_q;
  logic [CreditW-1:0] credits_d;
  logic [CreditW-1:0] credits_q;
  logic op_grant;
  logic scrub_grant;
  logic op_waiting;
  logic [WaitW-1:0] wait_d;
  logic [WaitW-1:0] wait_q;
  logic guard_d;
  logic guard_q;
  fa_op_t scrub_op;

  assign key_fire = key_valid_i && key_ready_q;

  // Capture the key at the handshake
  always_ff @(posedge clk_i) begin
    if (key_fire) begin
      key_q <= key_i;
    end
  end

  // Count free result credits
  always_comb begin
    credits_d = credits_q;
    if (key_fire && !result_pop_i) begin
      credits_d = credits_q - CreditW'(1);
    end else if (!key_fire && result_pop_i) begin
      credits_d = credits_q + CreditW'(1);
    end
  end

  // Grant S1 to the op or the scrubber
  assign op_grant = op_valid_i && !key_in_s1_q;
  assign scrub_grant = scrub_valid_i && !key_in_s1_q && !op_valid_i;

  // Count cycles the op has waited behind keys
  assign op_waiting = op_valid_i && !op_grant;
  assign wait_d = op_waiting ? wait_q + WaitW'(1) : '0;

  // Only a key accepted now can keep the op out of the next S1, so the guard
  // closes the port only then.
  assign guard_d = op_waiting && key_fire && (wait_d == WaitW'(GuardTrigger));

  assign key_ready_d = enable_i && (credits_d != '0) && !guard_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_ready_q <= 1'b0;
      key_in_s1_q <= 1'b0;
      credits_q <= CreditW'(ResultFifoDepth);
      wait_q <= '0;
      guard_q <= 1'b0;
    end else begin
      key_ready_q <= key_ready_d;
      key_in_s1_q <= key_fire;
      credits_q <= credits_d;
      wait_q <= wait_d;
      guard_q <= guard_d;
    end
  end

  // Build the scrub read, whose bucket and action word are the low bits of its index
  always_comb begin
    scrub_op = '0;
    scrub_op.kind = OP_SCRUB;
    scrub_op.bank_mask = '1;
    scrub_op.index = scrub_index_i;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      scrub_op.bucket[b] = scrub_index_i[BucketIdxW-1:0];
    end
  end

  // Select what enters S1
  always_comb begin
    s1_kind_o = SLOT_IS_BUBBLE;
    s1_op_o   = '0;
    if (key_in_s1_q) begin
      s1_kind_o = SLOT_IS_KEY;
    end else if (op_valid_i) begin
      s1_kind_o = SLOT_IS_OP;
      s1_op_o   = op_i;
    end else if (scrub_valid_i) begin
      s1_kind_o = SLOT_IS_OP;
      s1_op_o   = scrub_op;
    end
  end

  assign s1_key_o = key_q;
  assign key_ready_o = key_ready_q;
  assign op_ready_o = op_grant;
  assign scrub_ready_o = scrub_grant;
  assign guard_taken_o = guard_q;

  `FA_ASSERT(KeyEntersS1NextA, key_fire |=> (s1_kind_o == SLOT_IS_KEY), clk_i, rst_ni)
  `FA_ASSERT(CreditsInRangeA, credits_q <= CreditW'(ResultFifoDepth), clk_i, rst_ni)
  `FA_ASSERT(NoCreditUnderflowA, !(key_fire && (credits_q == '0)), clk_i, rst_ni)
  `FA_ASSERT(NoCreditOverflowA,
             !(result_pop_i && !key_fire && (credits_q == CreditW'(ResultFifoDepth))), clk_i,
             rst_ni)
  `FA_ASSERT(NoReadyWithoutCreditA, (credits_q == '0) |-> !key_ready_o, clk_i, rst_ni)
  `FA_ASSERT(NoReadyWhenDisabledA, !enable_i |=> !key_ready_o, clk_i, rst_ni)
  `FA_ASSERT(OpWaitBoundA, op_waiting |-> (wait_q < WaitW'(GuardWait)), clk_i, rst_ni)
  `FA_ASSERT(GuardFreesSlotA, guard_taken_o |=> !key_in_s1_q, clk_i, rst_ni)
  `FA_ASSERT(GuardServesOpA, guard_taken_o |=> (op_ready_o || !op_valid_i), clk_i, rst_ni)
  `FA_ASSERT(OneGrantA, !(op_grant && scrub_grant), clk_i, rst_ni)
  `FA_ASSERT_KNOWN(KeyReadyKnownA, key_ready_o, clk_i, rst_ni)
  `FA_ASSERT_KNOWN(GrantKnownA, {op_ready_o, scrub_ready_o}, clk_i, rst_ni)
  `FA_COVER(GuardTakenC, guard_taken_o, clk_i, rst_ni)

endmodule
