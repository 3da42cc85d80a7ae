// Simulation model of the fakeregfile_128x64 macro

`include "fa_assert.svh"

module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        wclk,
    output logic [63:0] rdata_out,
    input  logic        wen_in,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  logic [63:0] mem[128];

  // Write the masked bits
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Drive unknown data after a cycle without a read, so a late use of
  // rdata_out fails in simulation. A read of the word being written in the
  // same cycle is unknown too, because the macro does not define it.
  always_ff @(posedge rclk) begin
    if (ren_in && !(wen_in && (raddr_in == waddr_in))) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

  `FA_ASSERT(WriteAddrKnownA, wen_in |-> !$isunknown(waddr_in), wclk, 1'b1)
  `FA_ASSERT(ReadAddrKnownA, ren_in |-> !$isunknown(raddr_in), rclk, 1'b1)

endmodule
