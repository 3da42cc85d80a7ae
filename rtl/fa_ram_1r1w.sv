// Two-port RAM wrapper, one read and one write port

`include "fa_assert.svh"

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

  localparam int unsigned FlopBitsMax = 4096;
  localparam bit UseFlops = (Depth * Width) <= FlopBitsMax;

  if (UseFlops) begin : g_flops

    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
`ifndef SYNTHESIS
      // Drop the data after a cycle without a read and after a read of the
      // word being written, as the macro model does. Synthesis keeps plain
      // enable flops.
      if (!re_i || (we_i && (raddr_i == waddr_i))) begin
        rdata_q <= 'x;
      end
`endif
    end

    assign rdata_o = rdata_q;

  end else begin : g_macros

    localparam int unsigned MacroDepth = 128;
    localparam int unsigned MacroWidth = 64;
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned NumCols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned NumRows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned RowW = (NumRows > 1) ? $clog2(NumRows) : 1;
    localparam int unsigned WideW = NumCols * MacroWidth;
    localparam int unsigned FullAddrW = MacroAddrW + RowW;

    localparam int unsigned LastColBase = (NumCols - 1) * MacroWidth;
    localparam int unsigned LastColBits = Width - LastColBase;

    logic [FullAddrW-1:0] full_raddr;
    logic [FullAddrW-1:0] full_waddr;
    logic [RowW-1:0] read_row;
    logic [RowW-1:0] write_row;
    logic [WideW-1:0] wide_wdata;
    logic [WideW-1:0] row_rdata[NumRows];
    logic [WideW-1:0] wide_rdata;

    // Split both addresses into row and macro word
    assign full_raddr = FullAddrW'(raddr_i);
    assign full_waddr = FullAddrW'(waddr_i);
    assign read_row = full_raddr[FullAddrW-1:MacroAddrW];
    assign write_row = full_waddr[FullAddrW-1:MacroAddrW];
    assign wide_wdata[Width-1:0] = wdata_i;

    // Fill the unused write bits of the last column from its own data bits.
    // A tied pin gets a tie net of its own in layout, and thousands of them
    // crowd the macro's pin edge, so every macro input is driven by a net that
    // exists anyway.
    for (genvar b = Width; b < WideW; b++) begin : g_fill
      assign wide_wdata[b] = wdata_i[LastColBase+((b-Width)%LastColBits)];
    end

    for (genvar r = 0; r < NumRows; r++) begin : g_row
      logic row_re;
      logic row_we;

      assign row_re = re_i && (read_row == RowW'(r));
      assign row_we = we_i && (write_row == RowW'(r));

      // Drive the write mask from the row's write enable, for the same reason
      // as the fill bits
      for (genvar c = 0; c < NumCols; c++) begin : g_col
        fakeregfile_128x64 u_macro (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .rdata_out(row_rdata[r][c*MacroWidth+:MacroWidth]),
            .wen_in   (row_we),
            .ren_in   (row_re),
            .raddr_in (full_raddr[MacroAddrW-1:0]),
            .waddr_in (full_waddr[MacroAddrW-1:0]),
            .wdata_in (wide_wdata[c*MacroWidth+:MacroWidth]),
            .wmask_in ({MacroWidth{row_we}})
        );
      end
    end

    // Select the row that was read
    if (NumRows > 1) begin : g_rows
      logic [RowW-1:0] read_row_q;

      always_ff @(posedge clk_i) begin
        if (re_i) begin
          read_row_q <= read_row;
        end
      end

      assign wide_rdata = row_rdata[read_row_q];
    end else begin : g_one_row
      logic unused_row;

      assign unused_row = ^{read_row, write_row};
      assign wide_rdata = row_rdata[0];
    end

    assign rdata_o = wide_rdata[Width-1:0];

    // Drop the padding of the last column
    if (WideW > Width) begin : g_pad
      logic unused_rdata;
      assign unused_rdata = ^wide_rdata[WideW-1:Width];
    end

  end

  `FA_ASSERT(ReadAddrInRangeA, re_i |-> (32'(raddr_i) < Depth), clk_i, 1'b1)
  `FA_ASSERT(WriteAddrInRangeA, we_i |-> (32'(waddr_i) < Depth), clk_i, 1'b1)
  `FA_ASSERT(ReadKnownA, re_i |-> !$isunknown(raddr_i), clk_i, 1'b1)
  `FA_ASSERT(WriteKnownA, we_i |-> !$isunknown(waddr_i), clk_i, 1'b1)

endmodule
