// UDF chunk extraction

`include "fa_assert.svh"

module fa_udf_extract
  import fa_pkg::*;
(
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic                                                write_i,
    input  fa_profile_e                                         write_profile_i,
    input  logic                                                write_chunk_i,
    input  fa_udf_cfg_t                                         cfg_i,
    input  logic                                                key_valid_i,
    input  fa_profile_e                                         profile_i,
    input  logic            [UdfWindowBytes-1:0][          7:0] window_i,
    input  logic            [ UdfWindowLenW-1:0]                window_len_i,
    input  logic            [    UdfOffsetW-1:0]                l4_offset_i,
    input  logic                                                l4_valid_i,
    output logic            [     UdfChunks-1:0]                present_o,
    output logic            [     UdfChunks-1:0][UdfChunkW-1:0] chunk_o,
    output fa_udf_cfg_set_t                                     cfg_o
);

  localparam int unsigned LimitW = UdfPosW + 1;

  fa_udf_cfg_set_t cfg_q;
  logic [UdfWindowLenW-1:0] window_limit;
  logic [UdfWindowBytes-1:0][UdfChunkW-1:0] pairs;

  // Write one chunk at the end of S1
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
    end else if (write_i && (write_profile_i != PROFILE_RESERVED)) begin
      cfg_q[write_profile_i][write_chunk_i] <= cfg_i;
    end
  end

  // Clamp the frame data count to the window
  assign window_limit = (window_len_i > UdfWindowLenW'(UdfWindowBytes))
      ? UdfWindowLenW'(UdfWindowBytes) : window_len_i;

  // Pair each byte with the next, first byte on top
  for (genvar i = 0; i < UdfWindowBytes - 1; i++) begin : g_pair
    assign pairs[i] = {window_i[i], window_i[i+1]};
  end

  // Pad the pair at the last byte, which never fits the window
  assign pairs[UdfWindowBytes-1] = '0;

  for (genvar c = 0; c < UdfChunks; c++) begin : g_chunk
    fa_udf_cfg_t cfg;
    logic anchor_present;
    logic [UdfPosW-1:0] anchor_pos;
    logic [UdfPosW-1:0] pos;
    logic fits;

    // Select the key's profile, profile 3 has no chunks
    always_comb begin
      unique case (profile_i)
        PROFILE_IPV4: cfg = cfg_q[PROFILE_IPV4][c];
        PROFILE_IPV6: cfg = cfg_q[PROFILE_IPV6][c];
        PROFILE_MAC: cfg = cfg_q[PROFILE_MAC][c];
        default: cfg = '0;
      endcase
    end

    // Add the anchor to the offset
    assign anchor_present = (cfg.anchor == UDF_ANCHOR_L3) || l4_valid_i;
    assign anchor_pos = (cfg.anchor == UDF_ANCHOR_L4) ? UdfPosW'(l4_offset_i) : '0;
    assign pos = anchor_pos + UdfPosW'(cfg.offset);

    // Check that both bytes hold frame data
    assign fits = (LimitW'(pos) + LimitW'(2)) <= LimitW'(window_limit);

    assign present_o[c] = cfg.enable && anchor_present && fits;

    // Select the byte pair, zero when the chunk is absent
    assign chunk_o[c] = present_o[c] ? pairs[pos[UdfOffsetW-1:0]] : '0;

    `FA_ASSERT(AbsentZeroA, key_valid_i && !present_o[c] |-> (chunk_o[c] == '0), clk_i, rst_ni)
    `FA_ASSERT(PresentInFrameA,
               key_valid_i && present_o[c] |-> (LimitW'(pos) + LimitW'(2) <= LimitW'(window_len_i))
               && (pos < UdfPosW'(UdfWindowBytes - 1)),
               clk_i, rst_ni)
    `FA_ASSERT(PresentAnchorA,
               key_valid_i && present_o[c] && (cfg.anchor == UDF_ANCHOR_L4) |-> l4_valid_i, clk_i,
               rst_ni)
    `FA_COVER(L3ChunkC, key_valid_i && present_o[c] && (cfg.anchor == UDF_ANCHOR_L3), clk_i, rst_ni)
    `FA_COVER(L4ChunkC, key_valid_i && present_o[c] && (cfg.anchor == UDF_ANCHOR_L4), clk_i, rst_ni)
    `FA_COVER(LastPairC,
              key_valid_i && present_o[c] && (LimitW'(pos) + LimitW'(2) == LimitW'(window_limit)),
              clk_i, rst_ni)
    `FA_COVER(ShortFrameC, key_valid_i && cfg.enable && anchor_present && !fits, clk_i, rst_ni)
    `FA_COVER(NoL4HeaderC,
              key_valid_i && cfg.enable && (cfg.anchor == UDF_ANCHOR_L4) && !l4_valid_i, clk_i,
              rst_ni)
  end

  assign cfg_o = cfg_q;

  `FA_ASSERT_KNOWN(WriteKnownA, write_i, clk_i, rst_ni)
  `FA_ASSERT(WriteArgsKnownA, write_i |-> !$isunknown({write_profile_i, write_chunk_i, cfg_i}),
             clk_i, rst_ni)
  `FA_ASSERT(WriteProfileA, write_i |-> (write_profile_i != PROFILE_RESERVED), clk_i, rst_ni)
  `FA_ASSERT(
      ReservedNoChunkA,
      key_valid_i && (profile_i == PROFILE_RESERVED) |-> (present_o == '0) && (chunk_o == '0),
      clk_i, rst_ni)

`ifndef SYNTHESIS
  // The parser may leave the bytes past window_len unknown. Check that a key whose bytes of frame
  // data are known gives known chunks, so that no byte past the count reaches a chunk.
  logic [UdfWindowBytes-1:0] frame_byte_known;
  logic frame_known;

  for (genvar i = 0; i < UdfWindowBytes; i++) begin : g_known
    assign frame_byte_known[i] = (UdfWindowLenW'(i) >= window_limit) || !$isunknown(window_i[i]);
  end

  assign frame_known = !$isunknown(
      {profile_i, window_len_i, l4_valid_i}
  ) && (!l4_valid_i || !$isunknown(
      l4_offset_i
  )) && (frame_byte_known == '1);

  `FA_ASSERT(ChunksKnownA, key_valid_i && frame_known |-> !$isunknown({present_o, chunk_o}), clk_i,
             rst_ni)
`endif

endmodule
