// Table init walker

`include "fa_assert.svh"

module fa_init_walker
  import fa_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    output logic               op_valid_o,
    output fa_op_t             op_o,
    input  logic               op_ready_i,
    output logic               dir_we_o,
    output logic   [RuleW-1:0] dir_addr_o,
    output logic               busy_o
);

  localparam logic [RuleW-1:0] LastOpIndex = RuleW'(NumRules - 1);
  localparam logic [RuleW-1:0] LastDirAddr = RuleW'(NumRules - 1);

  logic [RuleW-1:0] op_index_q;
  logic             op_done_q;
  logic [RuleW-1:0] dir_addr_q;
  logic             dir_done_q;
  logic             op_accept;

  // Init ops, one per rule number, each table taking the indices it has
  assign op_accept = op_valid_o && op_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_index_q <= '0;
      op_done_q  <= 1'b0;
    end else if (op_accept) begin
      op_index_q <= op_index_q + 1'b1;
      op_done_q  <= (op_index_q == LastOpIndex);
    end
  end

  always_comb begin
    op_o       = '0;
    op_o.kind  = OP_INIT;
    op_o.index = op_index_q;
  end

  assign op_valid_o = !op_done_q;

  // Directory and link words, one address per cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dir_addr_q <= '0;
      dir_done_q <= 1'b0;
    end else if (!dir_done_q) begin
      dir_addr_q <= dir_addr_q + 1'b1;
      dir_done_q <= (dir_addr_q == LastDirAddr);
    end
  end

  assign dir_we_o   = !dir_done_q;
  assign dir_addr_o = dir_addr_q;

  assign busy_o     = !(op_done_q && dir_done_q);

  // Assertions
  // The step checks sample rst_ni in their antecedent. The disable condition reads the
  // current reset, so an attempt could otherwise start on the release edge, where the
  // counters were still held in reset and do not step.
  `FA_ASSERT(InitOpHeld, op_valid_o && !op_ready_i |=> op_valid_o && $stable(op_o), clk_i, rst_ni)
  `FA_ASSERT(InitOpInOrder, rst_ni && op_accept && !op_done_q |=> op_done_q || op_o.index == $past
                            (op_o.index) + 1'b1, clk_i, rst_ni)
  `FA_ASSERT(InitDirStep, rst_ni && dir_we_o |=> dir_done_q || dir_addr_o == $past(dir_addr_o)
                          + 1'b1, clk_i, rst_ni)
  `FA_ASSERT(InitDoneSticky, !busy_o |=> !busy_o, clk_i, rst_ni)
  `FA_ASSERT_KNOWN(InitBusyKnown, busy_o, clk_i, rst_ni)
  `FA_COVER(InitEnds, $fell(busy_o), clk_i, rst_ni)

endmodule
