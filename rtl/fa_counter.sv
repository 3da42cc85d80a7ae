// Counter unit

`include "fa_assert.svh"

module fa_counter
  import fa_pkg::*;
#(
    parameter int unsigned NumPairs = NumRules
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          req_valid_i,
    input  fa_cnt_req_t   req_i,
    input  fa_cnt_pair_t  wdata_i,
    output logic          rd_valid_o,
    output fa_cnt_pair_t  rdata_o,
    output logic          sat_o,
    output fa_par_event_t par_event_o
);

  localparam int unsigned HalfW = CounterW / 2;
  localparam int unsigned PairW = $bits(fa_cnt_pair_t);
  localparam int unsigned WordW = PairW + 1;
  localparam int unsigned NumRamBanks = 8;
  localparam int unsigned RamBankW = $clog2(NumRamBanks);
  localparam int unsigned PairIdxW = $clog2(NumPairs);
  localparam int unsigned RamBankDepth = NumPairs / NumRamBanks;
  localparam int unsigned RamAddrW = PairIdxW - RamBankW;

  typedef logic [HalfW-1:0] half_t;

  typedef struct packed {
    logic sat_packets;
    logic sat_bytes;
    logic parity;
  } flags_t;

  // A reduced unit keeps whole banks and the full rule port
  localparam bit SizeOk = NumPairs <= NumRules && NumPairs >= 2 * NumRamBanks &&
      (NumPairs & (NumPairs - 1)) == 0;

  if (!SizeOk) begin : g_bad_size
    $error(
        "fa_counter: NumPairs must be a power of two from %0d to %0d", 2 * NumRamBanks, NumRules
    );
  end

  function automatic logic uses_old(fa_cnt_op_e op);
    return op inside {CNT_HIT, CNT_READ, CNT_READ_CLEAR};
  endfunction

  // Rules that share the low index bits share a pair in a reduced unit
  function automatic logic same_pair(logic [RuleW-1:0] first, logic [RuleW-1:0] second);
    logic [RuleW-1:0] index_bits;
    index_bits = RuleW'((33'd1 << PairIdxW) - 1);
    return ((first ^ second) & index_bits) == '0;
  endfunction

  // Stage registers
  logic                           c1_valid_q;
  fa_cnt_req_t                    c1_req_q;

  logic                           c2_valid_q;
  fa_cnt_req_t                    c2_req_q;
  fa_cnt_pair_t                   c2_old_q;
  logic                           c2_bad_q;
  logic                           c2_hit_q;
  logic                           c2_same1_q;
  logic                           c2_same2_q;

  logic                           c3_valid_q;
  fa_cnt_op_e                     c3_op_q;
  logic         [      RuleW-1:0] c3_rule_q;
  half_t                          c3_lo_packets_q;
  half_t                          c3_lo_bytes_q;
  logic                           c3_carry_packets_q;
  logic                           c3_carry_bytes_q;
  half_t                          c3_hi_packets_q;
  half_t                          c3_hi_bytes_q;
  flags_t                         c3_flags_q;
  logic                           c3_bad_q;
  logic                           c3_flip_q;
  logic                           c3_zero_q;
  logic                           c3_same1_q;

  logic                           c4_valid_q;
  fa_cnt_op_e                     c4_op_q;
  logic         [      RuleW-1:0] c4_rule_q;
  fa_cnt_pair_t                   c4_seen_q;
  logic                           c4_zero_q;
  logic                           c4_flip_q;
  logic                           c4_ones_packets_q;
  logic                           c4_ones_bytes_q;
  logic                           c4_par_q;
  logic                           c4_sat_q;
  fa_cnt_pair_t                   c4_stored;

  logic                           c5_valid_q;
  logic         [      RuleW-1:0] c5_rule_q;
  fa_cnt_pair_t                   c5_pair_q;
  logic                           c5_flip_q;

  logic                           c6_valid_q;
  logic         [      RuleW-1:0] c6_rule_q;
  fa_cnt_pair_t                   c6_pair_q;
  logic                           c6_flip_q;

  // Counter RAM in eight banks, one word per rule with even parity on top
  // Each bank has its own write register, loaded only for writes to that bank, so no write data
  // flop drives more than one bank's macros and synthesis cannot merge the copies.
  logic                           ram_re;
  logic         [   RamBankW-1:0] read_bank;
  logic         [   RamBankW-1:0] write_bank;
  logic         [   RamBankW-1:0] c1_bank;
  logic         [      WordW-1:0] bank_rdata         [NumRamBanks];
  logic         [      WordW-1:0] ram_rdata;
  logic         [NumRamBanks-1:0] bank_we_q;
  logic         [   RamAddrW-1:0] bank_waddr_q       [NumRamBanks];
  logic         [      WordW-1:0] bank_wdata_q       [NumRamBanks];

  assign ram_re = req_valid_i && uses_old(req_i.op);
  assign read_bank = req_i.rule[PairIdxW-1-:RamBankW];
  assign write_bank = c4_rule_q[PairIdxW-1-:RamBankW];
  assign c1_bank = c1_req_q.rule[PairIdxW-1-:RamBankW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_we_q <= '0;
    end else begin
      for (int b = 0; b < NumRamBanks; b++) begin
        bank_we_q[b] <= c4_valid_q && (write_bank == RamBankW'(b));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < NumRamBanks; b++) begin
      if (c4_valid_q && (write_bank == RamBankW'(b))) begin
        bank_waddr_q[b] <= c4_rule_q[RamAddrW-1:0];
        bank_wdata_q[b] <= {^c4_stored ^ c4_flip_q, c4_stored};
      end
    end
  end

  for (genvar b = 0; b < NumRamBanks; b++) begin : g_bank
    fa_ram_1r1w #(
        .Depth(RamBankDepth),
        .Width(WordW)
    ) u_ram (
        .clk_i  (clk_i),
        .re_i   (ram_re && (read_bank == RamBankW'(b))),
        .raddr_i(req_i.rule[RamAddrW-1:0]),
        .rdata_o(bank_rdata[b]),
        .we_i   (bank_we_q[b]),
        .waddr_i(bank_waddr_q[b]),
        .wdata_i(bank_wdata_q[b])
    );
  end

  assign ram_rdata = bank_rdata[c1_bank];

  // C0 to C1
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_valid_q <= 1'b0;
      c1_req_q   <= '0;
    end else begin
      c1_valid_q <= req_valid_i;
      c1_req_q   <= req_i;
    end
  end

  // Compare with the operations ahead
  logic c1_same2;
  logic c1_same3;
  logic c1_same4;
  logic c1_same5;
  logic c1_same6;

  assign c1_same2 = c2_valid_q && same_pair(c2_req_q.rule, c1_req_q.rule);
  assign c1_same3 = c3_valid_q && same_pair(c3_rule_q, c1_req_q.rule);
  assign c1_same4 = c4_valid_q && same_pair(c4_rule_q, c1_req_q.rule);
  assign c1_same5 = c5_valid_q && same_pair(c5_rule_q, c1_req_q.rule);
  assign c1_same6 = c6_valid_q && same_pair(c6_rule_q, c1_req_q.rule);

  // Take the old pair from the RAM or from the three operations that have passed C3
  // The RAM word is stale when an operation of the same rule was in C1 to C5 at the read, and
  // undefined when the read met its write in C5, so C4 to C6 are forwarded here and C3 and C4
  // again in C2 and C3.
  fa_cnt_pair_t c1_old;
  logic         c1_bad;
  logic         c1_from_ram;

  always_comb begin
    c1_from_ram = 1'b0;
    if (c1_req_q.op == CNT_WRITE) begin
      c1_old = wdata_i;
      c1_bad = 1'b0;
    end else if (c1_req_q.op == CNT_CLEAR) begin
      c1_old = '0;
      c1_bad = 1'b0;
    end else if (c1_same4) begin
      c1_old = c4_stored;
      c1_bad = c4_flip_q;
    end else if (c1_same5) begin
      c1_old = c5_pair_q;
      c1_bad = c5_flip_q;
    end else if (c1_same6) begin
      c1_old = c6_pair_q;
      c1_bad = c6_flip_q;
    end else begin
      c1_old = fa_cnt_pair_t'(ram_rdata[PairW-1:0]);
      c1_bad = ^ram_rdata;
      c1_from_ram = 1'b1;
    end
  end

  // C1 to C2
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c2_valid_q <= 1'b0;
      c2_req_q   <= '0;
      c2_bad_q   <= 1'b0;
      c2_hit_q   <= 1'b0;
      c2_same1_q <= 1'b0;
      c2_same2_q <= 1'b0;
    end else begin
      c2_valid_q <= c1_valid_q;
      c2_req_q   <= c1_req_q;
      c2_bad_q   <= c1_bad;
      c2_hit_q   <= c1_req_q.op == CNT_HIT;
      c2_same1_q <= uses_old(c1_req_q.op) && c1_same2;
      c2_same2_q <= uses_old(c1_req_q.op) && c1_same3;
    end
  end

  always_ff @(posedge clk_i) begin
    c2_old_q <= c1_old;
  end

  // Forward the low halves in C2
  // The operation one ahead is in C3 and gives its low sums before saturation. A saturation found
  // there in this cycle is applied in C3 through c4_ones_*.
  logic         c2_uses;
  fa_cnt_pair_t c2_base;
  logic         c2_bad;
  half_t        c2_lo_packets;
  half_t        c2_lo_bytes;
  half_t        c2_inc_bytes;
  half_t        c2_sum_packets;
  half_t        c2_sum_bytes;
  logic         c2_carry_packets;
  logic         c2_carry_bytes;
  flags_t       c2_flags;

  assign c2_uses = uses_old(c2_req_q.op);

  always_comb begin
    c2_base = c2_old_q;
    c2_bad  = c2_bad_q;
    if (c2_same2_q) begin
      c2_base = c4_stored;
      c2_bad  = c4_flip_q;
    end

    c2_lo_packets = c2_base.packets[HalfW-1:0];
    c2_lo_bytes   = c2_base.bytes[HalfW-1:0];
    if (c2_same1_q) begin
      c2_lo_packets = c3_zero_q ? '0 : c3_lo_packets_q;
      c2_lo_bytes   = c3_zero_q ? '0 : c3_lo_bytes_q;
      c2_bad        = c3_flip_q;
    end
  end

  // Add the low halves
  assign c2_inc_bytes = c2_hit_q ? HalfW'(c2_req_q.frame_len) : '0;
  assign {c2_carry_packets, c2_sum_packets} = {1'b0, c2_lo_packets} + (HalfW + 1)'(c2_hit_q);
  assign {c2_carry_bytes, c2_sum_bytes} = {1'b0, c2_lo_bytes} + {1'b0, c2_inc_bytes};

  // A raw write brings its own flags and no parity flag
  always_comb begin
    c2_flags = flags_t'(c2_base[PairW-1:2*CounterW]);
    if (c2_req_q.op == CNT_WRITE) begin
      c2_flags.parity = 1'b0;
    end
  end

  // C2 to C3
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c3_valid_q <= 1'b0;
      c3_op_q    <= CNT_HIT;
      c3_rule_q  <= '0;
      c3_bad_q   <= 1'b0;
      c3_flip_q  <= 1'b0;
      c3_zero_q  <= 1'b0;
      c3_same1_q <= 1'b0;
    end else begin
      c3_valid_q <= c2_valid_q;
      c3_op_q    <= c2_req_q.op;
      c3_rule_q  <= c2_req_q.rule;
      c3_bad_q   <= c2_uses && c2_bad;
      c3_flip_q  <= (c2_req_q.op == CNT_WRITE) && c2_old_q.parity;
      c3_zero_q  <= c2_req_q.op inside {CNT_READ_CLEAR, CNT_CLEAR};
      c3_same1_q <= c2_same1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    c3_lo_packets_q    <= c2_sum_packets;
    c3_lo_bytes_q      <= c2_sum_bytes;
    c3_carry_packets_q <= c2_carry_packets;
    c3_carry_bytes_q   <= c2_carry_bytes;
    c3_hi_packets_q    <= c2_base.packets[CounterW-1:HalfW];
    c3_hi_bytes_q      <= c2_base.bytes[CounterW-1:HalfW];
    c3_flags_q         <= c2_flags;
  end

  // Forward the high halves and flags in C3
  logic   c3_hit;
  half_t  c3_hi_packets;
  half_t  c3_hi_bytes;
  flags_t c3_flags;
  logic   c3_ones_packets;
  logic   c3_ones_bytes;

  assign c3_hit = c3_op_q == CNT_HIT;

  always_comb begin
    c3_hi_packets   = c3_hi_packets_q;
    c3_hi_bytes     = c3_hi_bytes_q;
    c3_flags        = c3_flags_q;
    c3_ones_packets = 1'b0;
    c3_ones_bytes   = 1'b0;
    if (c3_same1_q) begin
      c3_hi_packets   = c4_stored.packets[CounterW-1:HalfW];
      c3_hi_bytes     = c4_stored.bytes[CounterW-1:HalfW];
      c3_flags        = flags_t'(c4_stored[PairW-1:2*CounterW]);
      c3_ones_packets = c4_ones_packets_q;
      c3_ones_bytes   = c4_ones_bytes_q;
    end
  end

  // Add the carries and saturate
  half_t        c3_sum_packets;
  half_t        c3_sum_bytes;
  logic         c3_over_packets;
  logic         c3_over_bytes;
  logic         c3_top_packets;
  logic         c3_top_bytes;
  fa_cnt_pair_t c3_seen;
  logic         c3_sat;

  assign {c3_over_packets, c3_sum_packets} =
      {1'b0, c3_hi_packets} + (HalfW + 1)'(c3_carry_packets_q);
  assign {c3_over_bytes, c3_sum_bytes} = {1'b0, c3_hi_bytes} + (HalfW + 1)'(c3_carry_bytes_q);

  assign c3_top_packets = c3_ones_packets || c3_over_packets ||
      ((&c3_sum_packets) && (&c3_lo_packets_q));
  assign c3_top_bytes = c3_ones_bytes || c3_over_bytes || ((&c3_sum_bytes) && (&c3_lo_bytes_q));

  always_comb begin
    c3_seen.packets     = c3_top_packets ? '1 : {c3_sum_packets, c3_lo_packets_q};
    c3_seen.bytes       = c3_top_bytes ? '1 : {c3_sum_bytes, c3_lo_bytes_q};
    c3_seen.sat_packets = c3_flags.sat_packets || (c3_hit && c3_top_packets);
    c3_seen.sat_bytes   = c3_flags.sat_bytes || (c3_hit && c3_top_bytes);
    c3_seen.parity      = c3_flags.parity || c3_bad_q;
  end

  assign c3_sat = c3_hit && ((c3_top_packets && !c3_flags.sat_packets) ||
                             (c3_top_bytes && !c3_flags.sat_bytes));

  // C3 to C4
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c4_valid_q        <= 1'b0;
      c4_op_q           <= CNT_HIT;
      c4_rule_q         <= '0;
      c4_zero_q         <= 1'b0;
      c4_flip_q         <= 1'b0;
      c4_ones_packets_q <= 1'b0;
      c4_ones_bytes_q   <= 1'b0;
      c4_par_q          <= 1'b0;
      c4_sat_q          <= 1'b0;
    end else begin
      c4_valid_q        <= c3_valid_q;
      c4_op_q           <= c3_op_q;
      c4_rule_q         <= c3_rule_q;
      c4_zero_q         <= c3_zero_q;
      c4_flip_q         <= c3_flip_q;
      c4_ones_packets_q <= c3_top_packets && !c3_zero_q;
      c4_ones_bytes_q   <= c3_top_bytes && !c3_zero_q;
      c4_par_q          <= c3_valid_q && c3_bad_q;
      c4_sat_q          <= c3_valid_q && c3_sat;
    end
  end

  always_ff @(posedge clk_i) begin
    c4_seen_q <= c3_seen;
  end

  // Resolve the pair that C4 leaves behind
  assign c4_stored = c4_zero_q ? '0 : c4_seen_q;

  // Write the pair back from registers in C5, so the macro inputs see no logic
  // The bank write registers above hold the RAM copy of C5, and these the copy for forwarding.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c5_valid_q <= 1'b0;
      c5_rule_q  <= '0;
      c5_flip_q  <= 1'b0;
    end else begin
      c5_valid_q <= c4_valid_q;
      c5_rule_q  <= c4_rule_q;
      c5_flip_q  <= c4_flip_q;
    end
  end

  always_ff @(posedge clk_i) begin
    c5_pair_q <= c4_stored;
  end

  // C5 to C6, kept only for forwarding
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c6_valid_q <= 1'b0;
      c6_rule_q  <= '0;
      c6_flip_q  <= 1'b0;
    end else begin
      c6_valid_q <= c5_valid_q;
      c6_rule_q  <= c5_rule_q;
      c6_flip_q  <= c5_flip_q;
    end
  end

  always_ff @(posedge clk_i) begin
    c6_pair_q <= c5_pair_q;
  end

  // Return reads and report events from C4
  assign rd_valid_o = c4_valid_q && (c4_op_q inside {CNT_READ, CNT_READ_CLEAR});
  assign rdata_o = c4_seen_q;
  assign sat_o = c4_sat_q;

  always_comb begin
    par_event_o        = '0;
    par_event_o.valid  = c4_par_q;
    par_event_o.source = PAR_SRC_COUNTER;
    par_event_o.addr   = SlotAddrW'(c4_rule_q);
  end

  // Invariants
`ifndef SYNTHESIS
  // Keep the last pair written for each rule, to check that no operation works on a stale value
  fa_cnt_pair_t                shadow_q       [NumPairs];
  logic         [NumPairs-1:0] shadow_known_q;
  logic         [PairIdxW-1:0] c4_pair;
  fa_cnt_pair_t                shadow;
  logic                        c4_checked;
  logic                        c4_read;
  logic                        c4_hit;
  logic                        read_matches;
  logic                        hit_packets_ok;
  logic                        hit_flags_ok;
  logic         [RamBankW-1:0] c5_bank;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_known_q <= '0;
    end else if (c4_valid_q) begin
      shadow_known_q[c4_pair] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c4_valid_q) begin
      shadow_q[c4_pair] <= c4_stored;
    end
  end

  assign c4_pair = c4_rule_q[PairIdxW-1:0];
  assign shadow = shadow_q[c4_pair];
  assign c4_checked = c4_valid_q && shadow_known_q[c4_pair];
  assign c4_read = c4_checked && (c4_op_q inside {CNT_READ, CNT_READ_CLEAR});
  assign c4_hit = c4_checked && c4_op_q == CNT_HIT;
  assign c5_bank = c5_rule_q[PairIdxW-1-:RamBankW];

  // A read returns the stored pair, and its parity flag also shows a bad word
  assign read_matches = c4_seen_q.packets == shadow.packets && c4_seen_q.bytes == shadow.bytes &&
      c4_seen_q.sat_packets == shadow.sat_packets && c4_seen_q.sat_bytes == shadow.sat_bytes &&
      (c4_seen_q.parity || !shadow.parity);

  // A hit adds one packet below the top and keeps both flags once set
  assign hit_packets_ok = c4_seen_q.packets ==
      ((shadow.packets == '1) ? '1 : shadow.packets + 1'b1);
  assign hit_flags_ok = (c4_seen_q.sat_packets || !shadow.sat_packets) &&
      (c4_seen_q.sat_bytes || !shadow.sat_bytes) &&
      (c4_seen_q.packets == '1 || !c4_seen_q.sat_packets || shadow.sat_packets) &&
      (c4_seen_q.bytes == '1 || !c4_seen_q.sat_bytes || shadow.sat_bytes);
`endif

  `FA_ASSERT(ReadSeesLastWrite, c4_read |-> read_matches, clk_i, rst_ni)
  `FA_ASSERT(HitAddsOnePacket, c4_hit |-> hit_packets_ok, clk_i, rst_ni)
  `FA_ASSERT(HitNeverLowersBytes, c4_hit |-> c4_seen_q.bytes >= shadow.bytes, clk_i, rst_ni)
  `FA_ASSERT(SaturationAtTopAndSticky, c4_hit |-> hit_flags_ok, clk_i, rst_ni)
  `FA_ASSERT(CollisionForwarded, ram_re && c5_valid_q && same_pair(req_i.rule, c5_rule_q
                                 ) |=> !c1_from_ram, clk_i, rst_ni)
  `FA_ASSERT(NoStaleRamWord, c1_valid_q && (c1_same4 || c1_same5 || c1_same6) |-> !c1_from_ram,
             clk_i, rst_ni)
  `FA_ASSERT(ClearLeavesZero,
             c4_valid_q && c4_zero_q |=> bank_we_q[c5_bank] && bank_wdata_q[c5_bank] == '0, clk_i,
             rst_ni)
  `FA_ASSERT(OneBankWritten, $onehot0(bank_we_q), clk_i, rst_ni)
  `FA_ASSERT(SatOnlyFromHit, sat_o |-> c4_valid_q && c4_op_q == CNT_HIT, clk_i, rst_ni)
  `FA_ASSERT(ParityOnlyFromRead, par_event_o.valid |-> c4_valid_q && uses_old(c4_op_q), clk_i,
             rst_ni)
  `FA_ASSERT_KNOWN(ReqValidKnown, req_valid_i, clk_i, rst_ni)
  `FA_ASSERT(ReqKnown, req_valid_i |-> !$isunknown(req_i), clk_i, rst_ni)
  `FA_ASSERT(WriteDataKnown, c1_valid_q && c1_req_q.op == CNT_WRITE |-> !$isunknown(wdata_i),
             clk_i, rst_ni)
  `FA_ASSERT(ReadDataKnown, rd_valid_o |-> !$isunknown(rdata_o), clk_i, rst_ni)
  `FA_COVER(ForwardFromC3, c2_valid_q && c2_same1_q, clk_i, rst_ni)
  `FA_COVER(ForwardFromC4, c2_valid_q && c2_same2_q && !c2_same1_q, clk_i, rst_ni)
  `FA_COVER(ForwardAtRead, c1_valid_q && uses_old(c1_req_q.op
            ) && (c1_same4 || c1_same5 || c1_same6), clk_i, rst_ni)
  `FA_COVER(SaturationInFlight, c3_valid_q && c3_same1_q && (c4_ones_packets_q || c4_ones_bytes_q),
            clk_i, rst_ni)
  `FA_COVER(CarryInFlight, c3_valid_q && c3_same1_q && (c3_carry_packets_q || c3_carry_bytes_q),
            clk_i, rst_ni)

endmodule
