// Port and length range checkers

`include "fa_assert.svh"

module fa_range_check
  import fa_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          write_i,
    input  logic          [RangeIdxW-1:0] index_i,
    input  fa_range_cfg_t                 cfg_i,
    input  logic          [    PortW-1:0] sport_i,
    input  logic          [    PortW-1:0] dport_i,
    input  logic          [FrameLenW-1:0] frame_len_i,
    output logic          [NumRanges-1:0] range_hit_o,
    output fa_range_cfg_t                 cfg_o      [NumRanges]
);

  fa_range_cfg_t cfg_q[NumRanges];

  // Write one checker at the end of S1
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < NumRanges; i++) begin
        cfg_q[i] <= '0;
      end
    end else if (write_i) begin
      cfg_q[index_i] <= cfg_i;
    end
  end

  // Compare the selected field against both bounds
  for (genvar i = 0; i < NumRanges; i++) begin : g_checker
    logic [PortW-1:0] value;

    always_comb begin
      unique case (cfg_q[i].field)
        RANGE_SPORT: value = sport_i;
        RANGE_DPORT: value = dport_i;
        RANGE_FRAME_LEN: value = PortW'(frame_len_i);
        default: value = '0;
      endcase
    end

    assign range_hit_o[i] = (cfg_q[i].field != RANGE_OFF)
        && (value >= cfg_q[i].low) && (value <= cfg_q[i].high);

    `FA_ASSERT(OffNeverHitsA, (cfg_q[i].field == RANGE_OFF) |-> !range_hit_o[i], clk_i, rst_ni)
  end

  assign cfg_o = cfg_q;

  `FA_ASSERT_KNOWN(WriteKnownA, write_i, clk_i, rst_ni)
  `FA_ASSERT(WriteIndexKnownA, write_i |-> !$isunknown({index_i, cfg_i}), clk_i, rst_ni)

endmodule
