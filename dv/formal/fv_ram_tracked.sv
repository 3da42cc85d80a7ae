// Counter RAM model for the proof

module fa_ram_1r1w #(
    parameter  int unsigned Depth = 128,
    parameter  int unsigned Width = 64,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i
);

  // Hold one symbolic address and its word
  // The wrapper ties the address to the tracked rule. Every other word reads as any value.
  logic [AddrW-1:0] tracked_addr_q;
  logic [Width-1:0] word_q;
  logic [Width-1:0] rdata_q;
  logic [Width-1:0] any_data;

  always_ff @(posedge clk_i) begin
    tracked_addr_q <= tracked_addr_q;
  end

  always_ff @(posedge clk_i) begin
    if (we_i && waddr_i == tracked_addr_q) begin
      word_q <= wdata_i;
    end
  end

  // Return the tracked word, or any value for other words and for a read that meets a write
  always_ff @(posedge clk_i) begin
    if (re_i && raddr_i == tracked_addr_q && !(we_i && waddr_i == raddr_i)) begin
      rdata_q <= word_q;
    end else begin
      rdata_q <= any_data;
    end
  end

  assign rdata_o = rdata_q;

endmodule
