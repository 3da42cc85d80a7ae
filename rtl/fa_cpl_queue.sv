// Completion queue

`include "fa_assert.svh"

module fa_cpl_queue
  import fa_pkg::*;
#(
    localparam int unsigned CountW = $clog2(CplQueueDepth + 1)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 cpl_valid_i,
    input  fa_cpl_t              cpl_i,
    output logic                 cpl_ready_o,
    input  logic                 pop_i,
    output logic                 head_valid_o,
    output fa_cpl_t              head_o,
    output logic    [CountW-1:0] count_o
);

  localparam int unsigned PtrW = $clog2(CplQueueDepth);

  logic [PtrW:0] wr_ptr_q;
  logic [PtrW:0] rd_ptr_q;
  fa_cpl_t entry_q[CplQueueDepth];

  logic push;
  logic [CountW-1:0] count;

  // Derive occupancy from the pointers
  assign count = CountW'(wr_ptr_q - rd_ptr_q);
  assign cpl_ready_o = count != CountW'(CplQueueDepth);
  assign head_valid_o = count != '0;
  assign push = cpl_valid_i & cpl_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (pop_i) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
    end
  end

  // Store entries
  always_ff @(posedge clk_i) begin
    if (push) begin
      entry_q[wr_ptr_q[PtrW-1:0]] <= cpl_i;
    end
  end

  assign head_o  = entry_q[rd_ptr_q[PtrW-1:0]];
  assign count_o = count;

  // Check occupancy and handshakes
  `FA_ASSERT(CountInRange, count <= CountW'(CplQueueDepth), clk_i, rst_ni)
  `FA_ASSERT(NoPopWhenEmpty, pop_i |-> head_valid_o, clk_i, rst_ni)
  `FA_ASSERT(CplHeldUntilTaken, cpl_valid_i && !cpl_ready_o |=> cpl_valid_i && $stable(cpl_i),
             clk_i, rst_ni)
  `FA_ASSERT_KNOWN(CplValidKnown, cpl_valid_i, clk_i, rst_ni)
  `FA_ASSERT_KNOWN(PopKnown, pop_i, clk_i, rst_ni)
  `FA_ASSERT(HeadKnownWhenValid, head_valid_o |-> !$isunknown(head_o), clk_i, rst_ni)

endmodule
