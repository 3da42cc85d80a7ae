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
    input  logic                                                key_accept_i,
    input  fa_profile_e                                         key_profile_i,
    input  logic            [ UdfWindowLenW-1:0]                key_window_len_i,
    input  logic            [    UdfOffsetW-1:0]                key_l4_offset_i,
    input  logic                                                key_l4_valid_i,
    input  logic                                                s1_key_valid_i,
    input  logic            [UdfWindowBytes-1:0][          7:0] s1_window_i,
    output logic            [     UdfChunks-1:0]                present_o,
    output logic            [     UdfChunks-1:0][UdfChunkW-1:0] chunk_o,
    output fa_udf_cfg_set_t                                     cfg_o
);

  localparam int unsigned LimitW = UdfPosW + 1;

  // Place one chunk of a key: presence and the position of its first byte
  typedef struct packed {
    logic                  present;
    logic [UdfOffsetW-1:0] pos;
  } place_t;

  function automatic place_t place(fa_udf_cfg_t cfg, logic [UdfOffsetW-1:0] l4_offset,
                                   logic l4_valid, logic [UdfWindowLenW-1:0] limit);
    logic anchor_present;
    logic [UdfPosW-1:0] anchor_pos;
    logic [UdfPosW-1:0] pos;
    logic fits;
    place_t placed;
    anchor_present = (cfg.anchor == UDF_ANCHOR_L3) || l4_valid;
    anchor_pos = (cfg.anchor == UDF_ANCHOR_L4) ? UdfPosW'(l4_offset) : '0;
    pos = anchor_pos + UdfPosW'(cfg.offset);
    fits = (LimitW'(pos) + LimitW'(2)) <= LimitW'(limit);
    placed.present = cfg.enable && anchor_present && fits;
    placed.pos = pos[UdfOffsetW-1:0];
    return placed;
  endfunction

  fa_udf_cfg_set_t cfg_q;
  logic [UdfWindowLenW-1:0] window_limit;
  logic [UdfChunks-1:0] present_d;
  logic [UdfChunks-1:0][UdfOffsetW-1:0] pos_d;
  logic [UdfChunks-1:0] present_q;
  logic [UdfChunks-1:0][UdfOffsetW-1:0] pos_q;
  logic [UdfWindowBytes-1:0][UdfChunkW-1:0] pairs;

  // Write one chunk at the end of S1
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
    end else if (write_i && (write_profile_i != PROFILE_RESERVED)) begin
      cfg_q[write_profile_i][write_chunk_i] <= cfg_i;
    end
  end

  // Place each chunk at the key's handshake, one cycle ahead of S1, so that S1 holds only the
  // byte select. A write in S1 in the same cycle lands before the key reaches S1, so it is
  // forwarded. Every configuration and the write are placed at once and the profile selects
  // late, because the profile and the write enable arrive last.
  assign window_limit = (key_window_len_i > UdfWindowLenW'(UdfWindowBytes))
      ? UdfWindowLenW'(UdfWindowBytes) : key_window_len_i;

  for (genvar c = 0; c < UdfChunks; c++) begin : g_place
    place_t by_profile[NumProfiles];
    place_t by_write;
    logic   write_hit;
    place_t placed;

    for (genvar p = 0; p < NumProfiles; p++) begin : g_profile
      assign by_profile[p] = place(cfg_q[p][c], key_l4_offset_i, key_l4_valid_i, window_limit);
    end

    assign by_write  = place(cfg_i, key_l4_offset_i, key_l4_valid_i, window_limit);
    assign write_hit = write_i && (write_profile_i == key_profile_i) && (write_chunk_i == c[0]);

    // Select the key's profile, profile 3 has no chunks
    always_comb begin
      unique case (key_profile_i)
        PROFILE_IPV4: placed = by_profile[PROFILE_IPV4];
        PROFILE_IPV6: placed = by_profile[PROFILE_IPV6];
        PROFILE_MAC: placed = by_profile[PROFILE_MAC];
        default: placed = '0;
      endcase
      if (write_hit && (key_profile_i != PROFILE_RESERVED)) begin
        placed = by_write;
      end
    end

    assign present_d[c] = placed.present;
    assign pos_d[c] = placed.pos;

    `FA_COVER(ChunkPlacedC, key_accept_i && present_d[c], clk_i, rst_ni)
    `FA_COVER(WriteForwardedC, key_accept_i && write_hit, clk_i, rst_ni)
  end

  always_ff @(posedge clk_i) begin
    if (key_accept_i) begin
      present_q <= present_d;
      pos_q <= pos_d;
    end
  end

  // Pair each byte with the next, first byte on top
  for (genvar i = 0; i < UdfWindowBytes - 1; i++) begin : g_pair
    assign pairs[i] = {s1_window_i[i], s1_window_i[i+1]};
  end

  // Pad the pair at the last byte, which never fits the window
  assign pairs[UdfWindowBytes-1] = '0;

  // Select the byte pairs in S1, zero for an absent chunk
  for (genvar c = 0; c < UdfChunks; c++) begin : g_select
    assign chunk_o[c] = present_q[c] ? pairs[pos_q[c]] : '0;

    `FA_ASSERT(AbsentZeroA, s1_key_valid_i && !present_o[c] |-> (chunk_o[c] == '0), clk_i, rst_ni)
    `FA_ASSERT(PresentNotLastA, s1_key_valid_i && present_o[c] |-> (pos_q[c] != '1), clk_i, rst_ni)
  end

  assign present_o = present_q;
  assign cfg_o = cfg_q;

  `FA_ASSERT_KNOWN(WriteKnownA, write_i, clk_i, rst_ni)
  `FA_ASSERT(WriteArgsKnownA, write_i |-> !$isunknown({write_profile_i, write_chunk_i, cfg_i}),
             clk_i, rst_ni)
  `FA_ASSERT(WriteProfileA, write_i |-> (write_profile_i != PROFILE_RESERVED), clk_i, rst_ni)
  `FA_ASSERT(ReservedNoChunkA,
             key_accept_i && (key_profile_i == PROFILE_RESERVED) |-> (present_d == '0), clk_i,
             rst_ni)
  `FA_ASSERT(S1FollowsAcceptA, s1_key_valid_i |-> $past(key_accept_i), clk_i, rst_ni)

`ifndef SYNTHESIS
  // The parser may leave the bytes past window_len unknown. Check that a key whose bytes of frame
  // data are known gives known chunks, so that no byte past the count reaches a chunk.
  logic [UdfWindowLenW-1:0] s1_limit_q;
  logic [UdfWindowBytes-1:0] frame_byte_known;
  logic frame_known;

  always_ff @(posedge clk_i) begin
    if (key_accept_i) begin
      s1_limit_q <= window_limit;
    end
  end

  for (genvar i = 0; i < UdfWindowBytes; i++) begin : g_known
    assign frame_byte_known[i] = (UdfWindowLenW'(i) >= s1_limit_q) || !$isunknown(s1_window_i[i]);
  end

  assign frame_known = !$isunknown({present_q, s1_limit_q}) && (frame_byte_known == '1);

  `FA_ASSERT(ChunksKnownA, s1_key_valid_i && frame_known |-> !$isunknown(chunk_o), clk_i, rst_ni)

  for (genvar c = 0; c < UdfChunks; c++) begin : g_frame
    `FA_ASSERT(
        PresentInFrameA,
        s1_key_valid_i && present_q[c] |-> (LimitW'(pos_q[c]) + LimitW'(2) <= LimitW'(s1_limit_q)),
        clk_i, rst_ni)
    `FA_COVER(
        LastPairC,
        s1_key_valid_i && present_q[c] && (LimitW'(pos_q[c]) + LimitW'(2) == LimitW'(s1_limit_q)),
        clk_i, rst_ni)
  end
`endif

endmodule
