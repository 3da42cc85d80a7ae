// Overflow TCAM

`include "fa_assert.svh"

module fa_tcam
  import fa_pkg::*;
#(
    localparam int unsigned WordsPerEntry = 4,
    localparam int unsigned RawEntryW     = WordsPerEntry * LaneW,
    localparam int unsigned PairDataW     = 2 * RawEntryW,
    localparam int unsigned GroupSize     = 8,
    localparam int unsigned NumGroups     = NumTcamEntries / GroupSize,
    localparam int unsigned NumCands      = NumGroups / GroupSize
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  fa_pipe_t                 s3_pipe_i,
    // Bits above the 464 stored bits of each entry are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic     [PairDataW-1:0] wdata_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output fa_cand_t                 cand_o    [NumCands],
    output logic                     rd_valid_o,
    output logic     [    LaneW-1:0] rdata_o
);

  localparam int unsigned StateLo = ActionIdxW + RuleW + CommonW + 2 * LaneW;
  localparam int unsigned StateHi = StateLo + 1;

  function automatic fa_cand_t pick_lower(fa_cand_t left, fa_cand_t right);
    if (right.valid && (!left.valid || right.rule < left.rule)) begin
      return right;
    end
    return left;
  endfunction

  // Lower index wins a tie, so groups keep entry order
  function automatic fa_cand_t min_of_group(fa_cand_t [GroupSize-1:0] group);
    fa_cand_t [GroupSize-1:0] level;
    level = group;
    for (int step = 1; step < GroupSize; step *= 2) begin
      for (int i = 0; i + step < GroupSize; i += 2 * step) begin
        level[i] = pick_lower(level[i], level[i+step]);
      end
    end
    return level[0];
  endfunction

  function automatic logic [TcamEntryW-1:0] word_bits(logic [WordsPerEntry-1:0] words);
    logic [TcamEntryW-1:0] bits;
    bits = '0;
    for (int w = 0; w < WordsPerEntry; w++) begin
      if (words[w]) begin
        bits |= TcamEntryW'({LaneW{1'b1}}) << (w * LaneW);
      end
    end
    return bits;
  endfunction

  // Entry storage, only the state is reset
  logic           [           StateLo-1:0] low_q  [NumTcamEntries];
  logic           [TcamEntryW-1:StateHi+1] high_q [NumTcamEntries];
  fa_slot_state_e                          state_q[NumTcamEntries];
  fa_tcam_entry_t                          entry  [NumTcamEntries];

  always_comb begin
    for (int e = 0; e < NumTcamEntries; e++) begin
      entry[e] = {high_q[e], state_q[e], low_q[e]};
    end
  end

  // Decode writes and init clears
  logic                  is_op;
  logic                  is_write;
  logic                  is_init;
  logic [  TcamIdxW-1:0] first_idx;
  logic [  TcamIdxW-1:0] second_idx;
  logic [TcamEntryW-1:0] even_data;
  logic [TcamEntryW-1:0] odd_data;

  assign is_op = s3_pipe_i.kind == SLOT_IS_OP;
  assign is_write = is_op && s3_pipe_i.op.kind == OP_TCAM_WRITE;
  // The init walk also clears the entry at its index, so every entry reads zero after init
  assign is_init = is_op && s3_pipe_i.op.kind == OP_INIT &&
      s3_pipe_i.op.index < ActionIdxW'(NumTcamEntries);
  assign first_idx = s3_pipe_i.op.index[TcamIdxW-1:0];
  assign second_idx = first_idx + 1'b1;

  // An even entry is the first of the pair when the index is even, and odd ones the reverse
  assign even_data = first_idx[0] ? wdata_i[RawEntryW+:TcamEntryW] : wdata_i[TcamEntryW-1:0];
  assign odd_data = first_idx[0] ? wdata_i[TcamEntryW-1:0] : wdata_i[RawEntryW+:TcamEntryW];

  logic [WordsPerEntry-1:0] word_we   [NumTcamEntries];
  logic [   TcamEntryW-1:0] bit_we    [NumTcamEntries];
  logic [   TcamEntryW-1:0] entry_next[NumTcamEntries];

  always_comb begin
    for (int e = 0; e < NumTcamEntries; e++) begin
      word_we[e] = '0;
      if (is_write && first_idx == TcamIdxW'(e)) begin
        word_we[e] = s3_pipe_i.op.word_mask[WordsPerEntry-1:0];
      end
      if (is_write && second_idx == TcamIdxW'(e)) begin
        word_we[e] = s3_pipe_i.op.word_mask[2*WordsPerEntry-1:WordsPerEntry];
      end
      if (is_init && first_idx == TcamIdxW'(e)) begin
        word_we[e] = '1;
      end

      bit_we[e] = word_bits(word_we[e]);

      if (is_init) begin
        entry_next[e] = '0;
      end else if (e % 2 == 0) begin
        entry_next[e] = even_data;
      end else begin
        entry_next[e] = odd_data;
      end
      entry_next[e] = (entry[e] & ~bit_we[e]) | (entry_next[e] & bit_we[e]);
    end
  end

  // Write at the end of S3
  always_ff @(posedge clk_i) begin
    for (int e = 0; e < NumTcamEntries; e++) begin
      if (|word_we[e]) begin
        low_q[e]  <= entry_next[e][StateLo-1:0];
        high_q[e] <= entry_next[e][TcamEntryW-1:StateHi+1];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < NumTcamEntries; e++) begin
        state_q[e] <= SLOT_EMPTY;
      end
    end else begin
      for (int e = 0; e < NumTcamEntries; e++) begin
        if (|word_we[e]) begin
          state_q[e] <= fa_slot_state_e'(entry_next[e][StateHi:StateLo]);
        end
      end
    end
  end

  // Compare every entry against the S3 key
  logic                      is_key;
  logic                      is_ipv6;
  logic [NumTcamEntries-1:0] own_match;
  logic [NumTcamEntries-1:0] hit_d;
  logic [NumTcamEntries-1:0] hit_q;

  assign is_key  = s3_pipe_i.kind == SLOT_IS_KEY;
  assign is_ipv6 = s3_pipe_i.key.profile == PROFILE_IPV6;

  always_comb begin
    for (int e = 0; e < NumTcamEntries; e++) begin
      logic [LaneW-1:0] lane;
      fa_slot_kind_e    want_kind;
      lane = (is_ipv6 && e % 2 == 1) ? s3_pipe_i.key.lane1 : s3_pipe_i.key.lane0;
      if (!is_ipv6) begin
        want_kind = KIND_IPV4;
      end else if (e % 2 == 0) begin
        want_kind = KIND_IPV6_FIRST;
      end else begin
        want_kind = KIND_IPV6_SECOND;
      end
      own_match[e] = entry[e].state == SLOT_VALID && entry[e].kind == want_kind &&
          ((lane ^ entry[e].lane_value) & entry[e].lane_mask) == '0 &&
          ((s3_pipe_i.key.common ^ entry[e].common_value) & entry[e].common_mask) == '0;
    end

    // Fold IPv6 pairs onto their even entry
    for (int e = 0; e < NumTcamEntries; e += 2) begin
      if (is_ipv6) begin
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

  // Reduce to one candidate per group in S4
  fa_cand_t [NumTcamEntries-1:0] entry_cand;
  fa_cand_t                      group_d    [NumGroups];
  fa_cand_t                      group_q    [NumGroups];

  always_comb begin
    for (int e = 0; e < NumTcamEntries; e++) begin
      entry_cand[e] = '{valid: hit_q[e], rule: entry[e].rule, action: entry[e].action};
    end
    for (int g = 0; g < NumGroups; g++) begin
      group_d[g] = min_of_group(entry_cand[g*GroupSize+:GroupSize]);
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

  // Reduce the groups in S5
  fa_cand_t [NumGroups-1:0] group_packed;
  fa_cand_t                 cand_d       [NumCands];
  fa_cand_t                 cand_q       [NumCands];

  always_comb begin
    for (int g = 0; g < NumGroups; g++) begin
      group_packed[g] = group_q[g];
    end
    for (int c = 0; c < NumCands; c++) begin
      cand_d[c] = min_of_group(group_packed[c*GroupSize+:GroupSize]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumCands; c++) begin
        cand_q[c] <= '0;
      end
    end else begin
      cand_q <= cand_d;
    end
  end

  assign cand_o = cand_q;

  // Read one word in S3
  logic                     is_read;
  logic [    RawEntryW-1:0] read_entry;
  logic [        LaneW-1:0] read_word;
  logic [WordsPerEntry-1:0] read_mask;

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
      rd_valid_o <= 1'b0;
    end else begin
      rd_valid_o <= is_read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (is_read) begin
      rdata_o <= read_word;
    end
  end

  // Invariants
  `FA_ASSERT(PairOnlyAtEven, is_key && is_ipv6 |-> (hit_d & {(NumTcamEntries / 2) {2'b10}}) == '0,
             clk_i, rst_ni)
  `FA_ASSERT(WriteHasWords, is_write |-> s3_pipe_i.op.word_mask != '0, clk_i, rst_ni)
  `FA_ASSERT(ReadOneWord, is_read |-> $onehot(read_mask), clk_i, rst_ni)
  `FA_ASSERT(ReadDataFollows, rd_valid_o |-> !$isunknown(rdata_o), clk_i, rst_ni)
  `FA_ASSERT_KNOWN(HitKnown, hit_q, clk_i, rst_ni)

endmodule
