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
    input  logic                                     s5_lookup_i,
    input  logic                                     s5_scrub_i,
    input  logic     [ NumBanks-1:0][BucketIdxW-1:0] s5_bucket_i,
    input  fa_cand_t                                 slot_cand_i[NumSlotsProbed],
    input  logic                                     slot_err_i [NumSlotsProbed],
    input  fa_cand_t                                 tcam_cand_i[  NumTcamCands],
    output fa_cand_t                                 winner_o,
    output logic                                     err_valid_o,
    output logic                                     err_more_o,
    output logic     [SlotAddrW-1:0]                 err_addr_o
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

  // Reduce the slot candidates to one per group in S5
  fa_cand_t [NumSlotsProbed-1:0] slot_cand;
  fa_cand_t [     NumGroups-1:0] group_d;
  fa_cand_t [     NumGroups-1:0] group_q;

  always_comb begin
    for (int s = 0; s < NumSlotsProbed; s++) begin
      slot_cand[s] = slot_cand_i[s];
      slot_cand[s].valid = slot_cand_i[s].valid && s5_lookup_i;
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

  // Pick the lowest failing slot in S5
  logic [NumSlotsProbed-1:0] err_mask;
  logic                      err_any_d;
  logic                      err_more_d;
  logic [      SlotNumW-1:0] err_slot_d;
  logic [     SlotAddrW-1:0] err_addr_d;
  logic                      err_valid_q;
  logic                      err_more_q;
  logic [     SlotAddrW-1:0] err_addr_q;

  always_comb begin
    for (int s = 0; s < NumSlotsProbed; s++) begin
      err_mask[s] = slot_err_i[s] && (s5_lookup_i || s5_scrub_i);
    end
  end

  always_comb begin
    err_any_d  = 1'b0;
    err_more_d = 1'b0;
    err_slot_d = '0;
    for (int s = NumSlotsProbed - 1; s >= 0; s--) begin
      if (err_mask[s]) begin
        err_slot_d = SlotNumW'(s);
      end
    end
    for (int s = 0; s < NumSlotsProbed; s++) begin
      err_more_d |= err_any_d && err_mask[s];
      err_any_d |= err_mask[s];
    end
  end

  assign err_addr_d = {
    err_slot_d[SlotNumW-1:SlotIdxW],
    s5_bucket_i[err_slot_d[SlotNumW-1:SlotIdxW]],
    err_slot_d[SlotIdxW-1:0]
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_more_q  <= 1'b0;
      err_addr_q  <= '0;
    end else begin
      err_valid_q <= err_any_d;
      err_more_q  <= err_more_d;
      err_addr_q  <= err_addr_d;
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_more_o  = err_more_q;
  assign err_addr_o  = err_addr_q;

  // Final pick in S6, slots ahead of the TCAM on equal rule numbers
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

  `FA_ASSERT(ItemIsOneKind, !(s5_lookup_i && s5_scrub_i), clk_i, rst_ni)
  `FA_ASSERT(MoreNeedsError, err_more_q |-> err_valid_q, clk_i, rst_ni)
  `FA_ASSERT_KNOWN(WinnerKnown, winner_o.valid, clk_i, rst_ni)

endmodule
