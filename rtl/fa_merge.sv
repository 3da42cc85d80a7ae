// Priority merge

`include "fa_assert.svh"

module fa_merge
  import fa_pkg::*;
#(
    parameter  int unsigned NumTcamCands = 4,
    localparam int unsigned GroupSize    = 8,
    localparam int unsigned NumGroups    = NumSlotsProbed / GroupSize
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     s6_lookup_i,
    input  logic                                     s6_scrub_i,
    input  logic     [ NumBanks-1:0][BucketIdxW-1:0] s6_bucket_i,
    input  fa_cand_t                                 slot_cand_i[NumSlotsProbed],
    input  logic                                     slot_cor_i [NumSlotsProbed],
    input  logic                                     slot_unc_i [NumSlotsProbed],
    input  fa_cand_t                                 tcam_cand_i[  NumTcamCands],
    output fa_cand_t                                 winner_o,
    output logic                                     unc_valid_o,
    output logic                                     unc_more_o,
    output logic     [SlotAddrW-1:0]                 unc_addr_o,
    output logic                                     cor_valid_o,
    output logic                                     cor_more_o,
    output logic     [SlotAddrW-1:0]                 cor_addr_o,
    output logic     [ NumBanks-1:0]                 cor_banks_o
);

  localparam int unsigned SlotNumW = BankIdxW + SlotIdxW;

  // Lower index wins a tie, so (bank, slot) order is kept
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

  // Reduce the slot candidates to one per group in S6
  fa_cand_t [NumSlotsProbed-1:0] slot_cand;
  fa_cand_t [     NumGroups-1:0] group_d;
  fa_cand_t [     NumGroups-1:0] group_q;

  always_comb begin
    for (int s = 0; s < NumSlotsProbed; s++) begin
      slot_cand[s] = slot_cand_i[s];
      slot_cand[s].valid = slot_cand_i[s].valid && s6_lookup_i;
    end
    for (int g = 0; g < NumGroups; g++) begin
      group_d[g] = min_of_eight(slot_cand[g*GroupSize+:GroupSize]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_q <= '0;
    end else begin
      group_q <= group_d;
    end
  end

  // Find the lowest flagged slot of each class in S6
  typedef struct packed {
    logic                any;
    logic                more;
    logic [SlotNumW-1:0] slot;
  } flagged_t;

  function automatic flagged_t lowest_flagged(logic [NumSlotsProbed-1:0] mask);
    flagged_t found;
    found = '0;
    for (int s = NumSlotsProbed - 1; s >= 0; s--) begin
      if (mask[s]) begin
        found.slot = SlotNumW'(s);
      end
    end
    for (int s = 0; s < NumSlotsProbed; s++) begin
      found.more |= found.any && mask[s];
      found.any |= mask[s];
    end
    return found;
  endfunction

  function automatic logic [SlotAddrW-1:0] slot_addr(logic [SlotNumW-1:0] slot,
                                                     logic [NumBanks-1:0][BucketIdxW-1:0] bucket);
    return {slot[SlotNumW-1:SlotIdxW], bucket[slot[SlotNumW-1:SlotIdxW]], slot[SlotIdxW-1:0]};
  endfunction

  logic     [NumSlotsProbed-1:0] unc_mask;
  logic     [NumSlotsProbed-1:0] cor_mask;
  flagged_t                      unc_d;
  flagged_t                      cor_d;
  logic     [      NumBanks-1:0] cor_banks_d;
  logic                          unc_valid_q;
  logic                          unc_more_q;
  logic     [     SlotAddrW-1:0] unc_addr_q;
  logic                          cor_valid_q;
  logic                          cor_more_q;
  logic     [     SlotAddrW-1:0] cor_addr_q;
  logic     [      NumBanks-1:0] cor_banks_q;

  always_comb begin
    for (int s = 0; s < NumSlotsProbed; s++) begin
      unc_mask[s] = slot_unc_i[s] && (s6_lookup_i || s6_scrub_i);
      cor_mask[s] = slot_cor_i[s] && (s6_lookup_i || s6_scrub_i);
    end
    unc_d = lowest_flagged(unc_mask);
    cor_d = lowest_flagged(cor_mask);
  end

  // A lookup posts the bank of its lowest corrected slot, a scrub read every bank with one
  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      if (s6_scrub_i) begin
        cor_banks_d[b] = cor_mask[b*SlotsPerBucket+:SlotsPerBucket] != '0;
      end else begin
        cor_banks_d[b] = cor_d.any && (cor_d.slot[SlotNumW-1:SlotIdxW] == BankIdxW'(b));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unc_valid_q <= 1'b0;
      unc_more_q  <= 1'b0;
      unc_addr_q  <= '0;
      cor_valid_q <= 1'b0;
      cor_more_q  <= 1'b0;
      cor_addr_q  <= '0;
      cor_banks_q <= '0;
    end else begin
      unc_valid_q <= unc_d.any;
      unc_more_q  <= unc_d.more;
      unc_addr_q  <= slot_addr(unc_d.slot, s6_bucket_i);
      cor_valid_q <= cor_d.any;
      cor_more_q  <= cor_d.more;
      cor_addr_q  <= slot_addr(cor_d.slot, s6_bucket_i);
      cor_banks_q <= cor_banks_d;
    end
  end

  assign unc_valid_o = unc_valid_q;
  assign unc_more_o  = unc_more_q;
  assign unc_addr_o  = unc_addr_q;
  assign cor_valid_o = cor_valid_q;
  assign cor_more_o  = cor_more_q;
  assign cor_addr_o  = cor_addr_q;
  assign cor_banks_o = cor_banks_q;

  // Final pick in S7, slots ahead of the TCAM on equal rule numbers
  fa_cand_t [NumGroups+NumTcamCands-1:0] final_cand;

  always_comb begin
    for (int g = 0; g < NumGroups; g++) begin
      final_cand[g] = group_q[g];
    end
    for (int t = 0; t < NumTcamCands; t++) begin
      final_cand[NumGroups+t] = tcam_cand_i[t];
    end
    winner_o = min_of_eight(final_cand);
  end

  // Winner is never above a valid candidate
  for (genvar s = 0; s < NumSlotsProbed; s++) begin : g_slot_check
    `FA_ASSERT(
        WinnerNotAboveSlot,
        $past(slot_cand[s].valid) |-> winner_o.valid && winner_o.rule <= $past(slot_cand[s].rule),
        clk_i, rst_ni)
  end

  for (genvar t = 0; t < NumTcamCands; t++) begin : g_tcam_check
    `FA_ASSERT(WinnerNotAboveTcam,
               tcam_cand_i[t].valid |-> winner_o.valid && winner_o.rule <= tcam_cand_i[t].rule,
               clk_i, rst_ni)
  end

  `FA_ASSERT(ItemIsOneKind, !(s6_lookup_i && s6_scrub_i), clk_i, rst_ni)
  `FA_ASSERT(UncMoreNeedsError, unc_more_q |-> unc_valid_q, clk_i, rst_ni)
  `FA_ASSERT(CorMoreNeedsError, cor_more_q |-> cor_valid_q, clk_i, rst_ni)
  `FA_ASSERT(CorBanksWithError, (cor_banks_q != '0) == cor_valid_q, clk_i, rst_ni)
  `FA_ASSERT(LookupPostsOneBank, $past(s6_lookup_i) |-> $onehot0(cor_banks_q), clk_i, rst_ni)
  `FA_ASSERT_KNOWN(WinnerKnown, winner_o.valid, clk_i, rst_ni)

endmodule
