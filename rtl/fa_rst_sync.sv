// Reset synchronizer

`include "fa_assert.svh"

module fa_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic [1:0] sync_q;

  // Assert at once, release after two edges
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_no = sync_q[1];

  `FA_ASSERT(ReleaseAfterFirstStageA, $rose(rst_no) |-> $past(sync_q[0]), clk_i, rst_ni)
  `FA_ASSERT(HeldWhileFirstStageLowA, !sync_q[0] |=> !rst_no, clk_i, rst_ni)

endmodule
