// Overflow TCAM

`include "fa_assert.svh"

module fa_tcam
  import fa_pkg::*;
#(
    parameter  int unsigned NumEntries    = NumTcamEntries,
    localparam int unsigned WordsPerEntry = TcamWords,
    localparam int unsigned WriteGroups   = 4,
    localparam int unsigned RawEntryW     = TcamRawW,
    localparam int unsigned PairDataW     = 2 * RawEntryW,
    localparam int unsigned GroupSize     = 4,
    localparam int unsigned GroupsPerCand = 8,
    localparam int unsigned NumCands      = NumTcamEntries / (GroupSize * GroupsPerCand)
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  fa_pipe_t                 s3_pipe_i,
    // Bits above the 532 stored bits of each entry are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic     [PairDataW-1:0] wdata_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output fa_cand_t                 cand_o    [NumCands],
    output logic                     rd_valid_o,
    output logic     [    LaneW-1:0] rdata_o
);

  localparam int unsigned StateLo = ActionIdxW + RuleW + CommonBaseW + 2 * LaneW;
  localparam int unsigned StateHi = StateLo + 1;
  localparam int unsigned LastWordLo = (WordsPerEntry - 1) * LaneW;
  localparam int unsigned EntryIdxW = $clog2(NumEntries);
  localparam int unsigned NumGroups = NumEntries / GroupSize;
  localparam int unsigned NumLiveCands = (NumGroups + GroupsPerCand - 1) / GroupsPerCand;
  localparam int unsigned NumTreeGroups = NumLiveCands * GroupsPerCand;

  // A reduced TCAM keeps whole groups and the full candidate port
  if (NumEntries < GroupSize || NumEntries > NumTcamEntries ||
      (NumEntries & (NumEntries - 1)) != 0) begin : g_bad_size
    $error("fa_tcam: NumEntries must be a power of two from %0d to %0d", GroupSize, NumTcamEntries);
  end

  // Lower index wins a tie, so groups keep entry order
  function automatic logic keeps_lead(logic earlier_valid, logic [RuleW-1:0] earlier_rule,
                                      logic later_valid, logic [RuleW-1:0] later_rule);
    return !(later_valid && (!earlier_valid || later_rule < earlier_rule));
  endfunction

  // Compare every pair at once and select the candidate ahead of all others.
  // This costs one comparator delay, where a tree of eight costs three.
  function automatic fa_cand_t min_of_eight(fa_cand_t [7:0] group);
    logic     [7:0][7:0] ahead;
    fa_cand_t            lowest;
    ahead  = '1;
    lowest = '0;
    for (int i = 0; i < 8; i++) begin
      for (int j = i + 1; j < 8; j++) begin
        ahead[i][j] = keeps_lead(group[i].valid, group[i].rule, group[j].valid, group[j].rule);
        ahead[j][i] = !ahead[i][j];
      end
    end
    for (int i = 0; i < 8; i++) begin
      if (&ahead[i]) begin
        lowest |= group[i];
      end
    end
    return lowest;
  endfunction

  // Pad with invalid candidates, which never lead
  function automatic fa_cand_t min_of_four(fa_cand_t [3:0] group);
    return min_of_eight({{4{fa_cand_t'('0)}}, group});
  endfunction

  // Entry storage, only the state is reset
  logic           [           StateLo-1:0] low_q  [NumEntries];
  logic           [TcamEntryW-1:StateHi+1] high_q [NumEntries];
  fa_slot_state_e                          state_q[NumEntries];
  fa_tcam_entry_t                          entry  [NumEntries];

  always_comb begin
    for (int e = 0; e < NumEntries; e++) begin
      entry[e] = {high_q[e], state_q[e], low_q[e]};
    end
  end

  // Decode writes and init clears
  logic                   is_op;
  logic                   is_write;
  logic                   is_init;
  logic [  EntryIdxW-1:0] first_idx;
  logic [ TcamEntryW-1:0] even_data;
  logic [ TcamEntryW-1:0] odd_data;
  logic [ TcamEntryW-1:0] pair_next    [         2];
  logic [WriteGroups-1:0] first_words;
  logic [WriteGroups-1:0] second_words;
  logic [ NumEntries-1:0] first_sel;
  logic [WriteGroups-1:0] word_we      [NumEntries];

  assign is_op = s3_pipe_i.kind == SLOT_IS_OP;
  assign is_write = is_op && s3_pipe_i.op.kind == OP_TCAM_WRITE;
  // The init walk also clears the entry at its index, so every entry reads zero after init.
  // A reduced TCAM takes the low index bits, so its entries alias the higher indexes.
  assign is_init = is_op && s3_pipe_i.op.kind == OP_INIT &&
      s3_pipe_i.op.index < RuleW'(NumTcamEntries);
  assign first_idx = s3_pipe_i.op.index[EntryIdxW-1:0];

  // An even entry is the first of the pair when the index is even, and odd ones the reverse
  assign even_data = first_idx[0] ? wdata_i[RawEntryW+:TcamEntryW] : wdata_i[TcamEntryW-1:0];
  assign odd_data = first_idx[0] ? wdata_i[TcamEntryW-1:0] : wdata_i[RawEntryW+:TcamEntryW];
  assign pair_next[0] = is_init ? '0 : even_data;
  assign pair_next[1] = is_init ? '0 : odd_data;

  // Mask the words by the operation first, so that each entry needs one gate after its decode
  // Write group 3 is words 3 and 4 together, so that the whole-entry mask 0x0F and the pair mask
  // 0xFF keep their meaning. A raw write of word 3 or 4 carries the other word as stored.
  assign first_words = is_init ? '1 : is_write ? s3_pipe_i.op.word_mask[WriteGroups-1:0] : '0;
  assign second_words = is_write ? s3_pipe_i.op.word_mask[2*WriteGroups-1:WriteGroups] : '0;

  // Decode the index once and take the entry after it as the second of the pair
  always_comb begin
    for (int e = 0; e < NumEntries; e++) begin
      first_sel[e] = first_idx == EntryIdxW'(e);
    end
    for (int e = 0; e < NumEntries; e++) begin
      word_we[e] = (first_words & {WriteGroups{first_sel[e]}}) |
          (second_words & {WriteGroups{first_sel[(e+NumEntries-1)%NumEntries]}});
    end
  end

  // Write each word group under its own enable at the end of S3.
  // Word 2 holds the end of low_q, the state and the start of high_q.
  if (StateLo < 2 * LaneW || StateHi >= 3 * LaneW) begin : g_state_outside_word2
    $error("fa_tcam: the state field must lie in word 2");
  end

  if (TcamEntryW <= LastWordLo || TcamEntryW > RawEntryW) begin : g_entry_outside_words
    $error("fa_tcam: the entry must end in its last raw word");
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < NumEntries; e++) begin
      if (word_we[e][0]) begin
        low_q[e][LaneW-1:0] <= pair_next[e%2][LaneW-1:0];
      end
      if (word_we[e][1]) begin
        low_q[e][2*LaneW-1:LaneW] <= pair_next[e%2][2*LaneW-1:LaneW];
      end
      if (word_we[e][2]) begin
        low_q[e][StateLo-1:2*LaneW] <= pair_next[e%2][StateLo-1:2*LaneW];
        high_q[e][3*LaneW-1:StateHi+1] <= pair_next[e%2][3*LaneW-1:StateHi+1];
      end
      if (word_we[e][3]) begin
        high_q[e][TcamEntryW-1:3*LaneW] <= pair_next[e%2][TcamEntryW-1:3*LaneW];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < NumEntries; e++) begin
        state_q[e] <= SLOT_EMPTY;
      end
    end else begin
      for (int e = 0; e < NumEntries; e++) begin
        if (word_we[e][2]) begin
          state_q[e] <= fa_slot_state_e'(pair_next[e%2][StateHi:StateLo]);
        end
      end
    end
  end

  // Compare every entry against the S3 key
  logic                   is_key;
  logic [CommonBaseW-1:0] key_base;
  logic [   UdfLaneW-1:0] key_udf;
  logic                   odd_lane1;
  logic [ NumEntries-1:0] own_match;
  logic [ NumEntries-1:0] hit_d;
  logic [ NumEntries-1:0] hit_q;

  assign is_key = s3_pipe_i.kind == SLOT_IS_KEY;
  assign key_base = s3_pipe_i.key.common[CommonBaseW-1:0];
  assign key_udf = s3_pipe_i.key.common[CommonW-1:CommonBaseW];

  // Select the odd entries' lane and pairing on profile bit 0 alone, which keeps this wide
  // select one register deep. Profile 3 also has bit 0 set but matches no entry.
  assign odd_lane1 = s3_pipe_i.key.profile[0];

  always_comb begin
    for (int e = 0; e < NumEntries; e++) begin
      logic [LaneW-1:0] lane;
      logic             kind_ok;
      lane = (odd_lane1 && e % 2 == 1) ? s3_pipe_i.key.lane1 : s3_pipe_i.key.lane0;
      unique case (s3_pipe_i.key.profile)
        PROFILE_IPV4: kind_ok = entry[e].kind == KIND_IPV4;
        PROFILE_IPV6:
        kind_ok = entry[e].kind == ((e % 2 == 0) ? KIND_IPV6_FIRST : KIND_IPV6_SECOND);
        PROFILE_MAC: kind_ok = entry[e].kind == KIND_MAC;
        default: kind_ok = 1'b0;
      endcase
      own_match[e] = entry[e].state == SLOT_VALID && kind_ok &&
          ((lane ^ entry[e].lane_value) & entry[e].lane_mask) == '0 &&
          ((key_base ^ entry[e].common_value) & entry[e].common_mask) == '0 &&
          ((key_udf ^ entry[e].udf_value) & entry[e].udf_mask) == '0;
    end

    // Fold IPv6 pairs onto their even entry
    for (int e = 0; e < NumEntries; e += 2) begin
      if (odd_lane1) begin
        hit_d[e]   = is_key && own_match[e] && own_match[e+1] && entry[e].rule == entry[e+1].rule;
        hit_d[e+1] = 1'b0;
      end else begin
        hit_d[e]   = is_key && own_match[e];
        hit_d[e+1] = is_key && own_match[e+1];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_q <= '0;
    end else begin
      hit_q <= hit_d;
    end
  end

  // Reduce to one candidate per group of four in S4
  fa_cand_t [NumEntries-1:0] entry_cand;
  fa_cand_t                  group_d    [NumGroups];
  fa_cand_t                  group_q    [NumGroups];

  always_comb begin
    for (int e = 0; e < NumEntries; e++) begin
      entry_cand[e] = '{valid: hit_q[e], rule: entry[e].rule, action: entry[e].action};
    end
    for (int g = 0; g < NumGroups; g++) begin
      group_d[g] = min_of_four(entry_cand[g*GroupSize+:GroupSize]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int g = 0; g < NumGroups; g++) begin
        group_q[g] <= '0;
      end
    end else begin
      group_q <= group_d;
    end
  end

  // Reduce eight groups to one candidate in S5
  // A reduced TCAM pads its last tree with invalid groups and drives the candidates it lacks
  // invalid, so the merge sees the same port at every size.
  fa_cand_t [NumTreeGroups-1:0] group_packed;
  fa_cand_t                     cand_d       [NumLiveCands];
  fa_cand_t                     cand_q       [NumLiveCands];

  always_comb begin
    group_packed = '0;
    for (int g = 0; g < NumGroups; g++) begin
      group_packed[g] = group_q[g];
    end
    for (int c = 0; c < NumLiveCands; c++) begin
      cand_d[c] = min_of_eight(group_packed[c*GroupsPerCand+:GroupsPerCand]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumLiveCands; c++) begin
        cand_q[c] <= '0;
      end
    end else begin
      cand_q <= cand_d;
    end
  end

  for (genvar c = 0; c < NumCands; c++) begin : g_cand
    if (c < NumLiveCands) begin : g_live
      assign cand_o[c] = cand_q[c];
    end else begin : g_absent
      assign cand_o[c] = '0;
    end
  end

  // Read one word in S3
  logic                     is_read;
  logic [    RawEntryW-1:0] read_entry;
  logic [        LaneW-1:0] read_word;
  logic [WordsPerEntry-1:0] read_mask;
  logic                     rd_valid_q;
  logic [        LaneW-1:0] rdata_q;

  assign is_read = is_op && s3_pipe_i.op.kind == OP_TCAM_READ;
  assign read_entry = RawEntryW'(entry[first_idx]);
  assign read_mask = s3_pipe_i.op.word_mask[WordsPerEntry-1:0];

  always_comb begin
    read_word = '0;
    for (int w = 0; w < WordsPerEntry; w++) begin
      read_word |= read_entry[w*LaneW+:LaneW] & {LaneW{read_mask[w]}};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= is_read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (is_read) begin
      rdata_q <= read_word;
    end
  end

  assign rd_valid_o = rd_valid_q;
  assign rdata_o = rdata_q;

  // Invariants
  `FA_ASSERT(PairOnlyAtEven, is_key && odd_lane1 |-> (hit_d & {(NumEntries / 2) {2'b10}}) == '0,
             clk_i, rst_ni)
  `FA_ASSERT(WriteHasWords, is_write |-> s3_pipe_i.op.word_mask != '0, clk_i, rst_ni)
  `FA_ASSERT(ReadOneWord, is_read |-> $onehot(read_mask), clk_i, rst_ni)
  `FA_ASSERT(ReadDataFollows, rd_valid_q |-> !$isunknown(rdata_q), clk_i, rst_ni)
  `FA_ASSERT_KNOWN(HitKnown, hit_q, clk_i, rst_ni)
  `FA_ASSERT(KeyUdfKnown, is_key |-> !$isunknown(key_udf), clk_i, rst_ni)
  `FA_ASSERT(ReadInEntry, is_read |-> (s3_pipe_i.op.word_mask >> WordsPerEntry) == '0, clk_i,
             rst_ni)

  // Kind rules of the four profiles
`ifndef SYNTHESIS
  logic                  is_mac;
  logic [NumEntries-1:0] mac_entry;
  logic [NumEntries-1:0] udf_entry;

  assign is_mac = s3_pipe_i.key.profile == PROFILE_MAC;

  always_comb begin
    for (int e = 0; e < NumEntries; e++) begin
      mac_entry[e] = entry[e].kind == KIND_MAC;
      udf_entry[e] = entry[e].udf_mask != '0;
    end
  end

  `FA_ASSERT(ReservedNoHit, is_key && s3_pipe_i.key.profile == PROFILE_RESERVED |-> hit_d == '0,
             clk_i, rst_ni)
  `FA_ASSERT(MacKeyHitsMacKind, is_key && is_mac |-> (hit_d & ~mac_entry) == '0, clk_i, rst_ni)
  `FA_ASSERT(IpKeyMissesMacKind, is_key && !is_mac |-> (hit_d & mac_entry) == '0, clk_i, rst_ni)
  `FA_COVER(MacEntryHit, is_key && is_mac && hit_d != '0, clk_i, rst_ni)
  `FA_COVER(UdfEntryHit, is_key && (hit_d & udf_entry) != '0, clk_i, rst_ni)
  `FA_COVER(UdfWordRead, is_read && read_mask[WordsPerEntry-1], clk_i, rst_ni)
`endif

endmodule
