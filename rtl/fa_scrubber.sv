// Parity scrubber

`include "fa_assert.svh"

module fa_scrubber
  import fa_pkg::*;
#(
    localparam int unsigned PassW = 16
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  enable_i,
    output logic                  scrub_valid_o,
    output logic [BucketIdxW-1:0] scrub_bucket_o,
    input  logic                  scrub_ready_i,
    output logic [     PassW-1:0] passes_o
);

  logic [BucketIdxW-1:0] bucket_q;
  logic [PassW-1:0] passes_q;
  logic [PassW-1:0] passes_next_q;
  logic step;
  logic wrap;

  assign scrub_valid_o = enable_i;
  assign step = scrub_valid_o & scrub_ready_i;
  assign wrap = bucket_q == BucketIdxW'(NumBuckets - 1);

  // Walk buckets and count passes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bucket_q <= '0;
      passes_q <= '0;
    end else if (step) begin
      bucket_q <= bucket_q + 1'b1;
      if (wrap) begin
        passes_q <= passes_next_q;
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

  assign scrub_bucket_o = bucket_q;
  assign passes_o = passes_q;

  // Check the walk
  `FA_ASSERT(BucketMovesOnlyOnStep, !step |=> $stable(bucket_q), clk_i, rst_ni)
  `FA_ASSERT(PassCountsOnlyAtWrap, !(step && wrap) |=> $stable(passes_q), clk_i, rst_ni)
  `FA_ASSERT(PassNextReady, step && wrap |-> passes_next_q == PassW'(passes_q + 1'b1), clk_i,
             rst_ni)
  `FA_ASSERT(BucketStepsByOne, step |=> bucket_q == BucketIdxW'($past(bucket_q) + 1'b1), clk_i,
             rst_ni)
  `FA_ASSERT_KNOWN(ScrubValidKnown, scrub_valid_o, clk_i, rst_ni)
  `FA_ASSERT_KNOWN(ScrubReadyKnown, scrub_ready_i, clk_i, rst_ni)

endmodule
