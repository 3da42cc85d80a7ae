// Single-port RAM wrapper

`include "fa_assert.svh"

module fa_ram_sp #(
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  localparam int unsigned FlopBitsMax = 4096;
  localparam bit UseFlops = (Depth * Width) <= FlopBitsMax;

  if (UseFlops) begin : g_flops

    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;
    logic read;

    assign read = req_i && !we_i;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
      if (read) begin
        rdata_q <= mem_q[addr_i];
      end
`ifndef SYNTHESIS
      // Drop the data after a cycle without a read, as the macro models do.
      // Synthesis keeps plain enable flops.
      if (!read) begin
        rdata_q <= 'x;
      end
`endif
    end

    assign rdata_o = rdata_q;

  end else begin : g_macros

    // Pick the macro by depth
    localparam int unsigned MacroDepth = (Depth <= 64) ? 64 : (Depth <= 256) ? 256 : 2048;
    localparam int unsigned MacroWidth = (Depth <= 256) ? 256 : 39;
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned NumCols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned NumRows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned RowW = (NumRows > 1) ? $clog2(NumRows) : 1;
    localparam int unsigned WideW = NumCols * MacroWidth;
    localparam int unsigned FullAddrW = MacroAddrW + RowW;

    logic [FullAddrW-1:0] full_addr;
    logic [MacroAddrW-1:0] macro_addr;
    logic [RowW-1:0] row;
    logic [WideW-1:0] wide_wdata;
    logic [WideW-1:0] row_rdata[NumRows];
    logic [WideW-1:0] wide_rdata;

    // Split the address into row and macro word
    assign full_addr = FullAddrW'(addr_i);
    assign macro_addr = full_addr[MacroAddrW-1:0];
    assign row = full_addr[FullAddrW-1:MacroAddrW];
    assign wide_wdata = WideW'(wdata_i);

    for (genvar r = 0; r < NumRows; r++) begin : g_row
      logic row_ce;

      assign row_ce = req_i && (row == RowW'(r));

      for (genvar c = 0; c < NumCols; c++) begin : g_col
        if (MacroDepth == 64) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth]),
              .we_in  (we_i),
              .ce_in  (row_ce),
              .addr_in(macro_addr),
              .wd_in  (wide_wdata[c*MacroWidth+:MacroWidth])
          );
        end else if (MacroDepth == 256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth]),
              .we_in  (we_i),
              .ce_in  (row_ce),
              .addr_in(macro_addr),
              .wd_in  (wide_wdata[c*MacroWidth+:MacroWidth])
          );
        end else begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth]),
              .we_in  (we_i),
              .ce_in  (row_ce),
              .addr_in(macro_addr),
              .wd_in  (wide_wdata[c*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    // Select the row that was read
    if (NumRows > 1) begin : g_rows
      logic [RowW-1:0] read_row_q;

      always_ff @(posedge clk_i) begin
        if (req_i && !we_i) begin
          read_row_q <= row;
        end
      end

      assign wide_rdata = row_rdata[read_row_q];
    end else begin : g_one_row
      logic unused_row;

      assign unused_row = ^row;
      assign wide_rdata = row_rdata[0];
    end

    assign rdata_o = wide_rdata[Width-1:0];

    // Drop the padding of the last column
    if (WideW > Width) begin : g_pad
      logic unused_rdata;
      assign unused_rdata = ^wide_rdata[WideW-1:Width];
    end

  end

  `FA_ASSERT(AddrInRangeA, req_i |-> (32'(addr_i) < Depth), clk_i, 1'b1)
  `FA_ASSERT(AccessKnownA, req_i |-> !$isunknown({we_i, addr_i}), clk_i, 1'b1)

endmodule
