// Simulation model of the fakeram7_2048x39 macro

`include "fa_assert.svh"

module fakeram7_2048x39 (
    input  logic        clk,
    output logic [38:0] rd_out,
    input  logic        we_in,
    input  logic        ce_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in
);

  logic [38:0] mem[2048];

  // Write or read on the rising edge
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end

    // Drive unknown data after a cycle without a read, so a consumer that
    // samples rd_out in the wrong cycle fails in simulation.
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

  `FA_ASSERT(AccessKnownA, ce_in |-> !$isunknown({we_in, addr_in}), clk, 1'b1)

endmodule
