// Scrubber

`include "fa_assert.svh"

module fa_scrubber
  import fa_pkg::*;
#(
    localparam int unsigned PassW = 16
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  scrub_en_i,
    input  logic                  init_busy_i,
    // Scrub reads
    output logic                  scrub_valid_o,
    output logic [     RuleW-1:0] scrub_index_o,
    input  logic                  scrub_ready_i,
    output logic                  scrub_wrap_o,
    // SCRUB_STATUS and SCRUB_POS
    output logic [BucketIdxW-1:0] next_bucket_o,
    output logic [     PassW-1:0] passes_o,
    output logic [ActionIdxW-1:0] next_action_o,
    output logic [     RuleW-1:0] next_counter_o
);

  // The bucket, action and counter pointers advance together, so they are the low bits of one
  // count: bucket index[7:0], action word index[10:0] and counter pair index[12:0].
  logic [RuleW-1:0] index_q;
  logic [PassW-1:0] passes_q;
  logic [PassW-1:0] passes_next_q;
  logic             wrap_q;
  logic             step;
  logic             wrap;

  assign scrub_valid_o = scrub_en_i && !init_busy_i;
  assign step = scrub_valid_o && scrub_ready_i;
  assign wrap = index_q[BucketIdxW-1:0] == BucketIdxW'(NumBuckets - 1);

  // Step the pointers and count passes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q  <= '0;
      passes_q <= '0;
      wrap_q   <= 1'b0;
    end else begin
      wrap_q <= step && wrap;
      if (step) begin
        index_q <= index_q + 1'b1;
        if (wrap) begin
          passes_q <= passes_next_q;
        end
      end
    end
  end

  // Keep the next pass count in a register, so that the grant only selects it and stays off the
  // carry chain. Passes end at least 256 steps apart, so the register is always up to date.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passes_next_q <= PassW'(1);
    end else begin
      passes_next_q <= passes_q + 1'b1;
    end
  end

  assign scrub_index_o  = index_q;
  assign scrub_wrap_o   = wrap_q;
  assign next_bucket_o  = index_q[BucketIdxW-1:0];
  assign next_action_o  = index_q[ActionIdxW-1:0];
  assign next_counter_o = index_q;
  assign passes_o       = passes_q;

  // Check the scrub pointers
  `FA_ASSERT(NoScrubDuringInit, init_busy_i |-> !scrub_valid_o, clk_i, rst_ni)
  `FA_ASSERT(AtZeroAfterInit, $fell(init_busy_i) |-> index_q == '0 && passes_q == '0, clk_i, rst_ni)
  `FA_ASSERT(IndexMovesOnlyOnStep, !step |=> $stable(index_q), clk_i, rst_ni)
  `FA_ASSERT(PassCountsOnlyAtWrap, !(step && wrap) |=> $stable(passes_q), clk_i, rst_ni)
  `FA_ASSERT(PassNextReady, step && wrap |-> passes_next_q == PassW'(passes_q + 1'b1), clk_i,
             rst_ni)
  `FA_ASSERT(IndexStepsByOne, step |=> index_q == RuleW'($past(index_q) + 1'b1), clk_i, rst_ni)
  `FA_ASSERT(WrapAfterLastBucket, scrub_wrap_o |-> next_bucket_o == '0, clk_i, rst_ni)
  `FA_ASSERT_KNOWN(ScrubValidKnown, scrub_valid_o, clk_i, rst_ni)
  `FA_ASSERT_KNOWN(ScrubReadyKnown, scrub_ready_i, clk_i, rst_ni)
  `FA_COVER(ScrubWraps, scrub_wrap_o, clk_i, rst_ni)
  `FA_COVER(CounterPointerWraps, step && index_q == RuleW'(NumRules - 1), clk_i, rst_ni)

endmodule
