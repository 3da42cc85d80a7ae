// Result FIFO

`include "fa_assert.svh"

module fa_result_fifo
  import fa_pkg::*;
#(
    parameter  int unsigned Depth  = ResultFifoDepth,
    localparam int unsigned PtrW   = $clog2(Depth),
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       push_i,
    input  fa_result_t push_data_i,
    output logic       valid_o,
    input  logic       ready_i,
    output fa_result_t data_o
);

  fa_result_t              mem_q    [Depth];
  logic       [  PtrW-1:0] wr_ptr_q;
  logic       [  PtrW-1:0] rd_ptr_q;
  logic       [CountW-1:0] count_q;
  logic                    pop;

  assign pop = valid_o && ready_i;
  assign valid_o = count_q != '0;

  // Read the head by decode, so that an unused pointer value reads zero
  always_comb begin
    data_o = '0;
    for (int i = 0; i < Depth; i++) begin
      data_o |= mem_q[i] & {$bits(fa_result_t) {rd_ptr_q == PtrW'(i)}};
    end
  end

  // Store at the tail
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      mem_q[wr_ptr_q] <= push_data_i;
    end
  end

  // Advance pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push_i) begin
        wr_ptr_q <= wr_ptr_q == PtrW'(Depth - 1) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= rd_ptr_q == PtrW'(Depth - 1) ? '0 : rd_ptr_q + 1'b1;
      end
      count_q <= count_q + CountW'(push_i) - CountW'(pop);
    end
  end

  // Invariants
  `FA_ASSERT(NoOverflow, push_i |-> count_q != CountW'(Depth) || pop, clk_i, rst_ni)
  `FA_ASSERT(NoUnderflow, pop |-> count_q != '0, clk_i, rst_ni)
  `FA_ASSERT(CountInRange, count_q <= CountW'(Depth), clk_i, rst_ni)
  `FA_ASSERT(HeadStable, valid_o && !ready_i |=> valid_o && $stable(data_o), clk_i, rst_ni)
  `FA_ASSERT_KNOWN(ValidKnown, valid_o, clk_i, rst_ni)
  `FA_ASSERT(HeadKnown, valid_o |-> !$isunknown(data_o), clk_i, rst_ni)

`ifndef SYNTHESIS
  // Tag every entry with its push number and check that pops come out in the same order
  logic [31:0] push_seq_q;
  logic [31:0] pop_seq_q;
  logic [31:0] tag_q      [Depth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_seq_q <= '0;
      pop_seq_q  <= '0;
    end else begin
      if (push_i) begin
        push_seq_q <= push_seq_q + 1;
      end
      if (pop) begin
        pop_seq_q <= pop_seq_q + 1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      tag_q[wr_ptr_q] <= push_seq_q;
    end
  end

  `FA_ASSERT(InOrder, pop |-> tag_q[rd_ptr_q] == pop_seq_q, clk_i, rst_ni)
`endif

endmodule
