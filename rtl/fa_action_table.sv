// Action table and result

`include "fa_assert.svh"

module fa_action_table
  import fa_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  fa_stage_kind_e                    s7_kind_i,
    input  fa_op_kind_e                       s7_op_kind_i,
    input  logic            [      RuleW-1:0] s7_index_i,
    input  fa_profile_e                       s7_profile_i,
    input  fa_cand_t                          winner_i,
    input  logic                              unc_valid_i,
    input  logic                              unc_more_i,
    input  logic            [  SlotAddrW-1:0] unc_addr_i,
    input  logic                              cor_valid_i,
    input  logic                              cor_more_i,
    input  logic            [  SlotAddrW-1:0] cor_addr_i,
    input  logic            [   NumBanks-1:0] cor_banks_i,
    input  logic            [ActionWordW-1:0] wdata_i,
    output logic                              result_valid_o,
    output fa_result_t                        result_o,
    output logic                              policer_en_o,
    output logic            [PolicerIdxW-1:0] policer_idx_o,
    output fa_ecc_event_t                     cor_event_o,
    output fa_ecc_event_t                     unc_event_o,
    output fa_fix_bucket_t                    fix_bucket_o,
    output fa_fix_action_t                    fix_action_o,
    output logic                              rd_valid_o,
    output fa_action_word_t                   rdata_o,
    output fa_action_t                        dec_o,
    output fa_ecc_status_e                    status_o
);

  localparam int unsigned DefaultSelW = 3;
  localparam int unsigned ProfileSelW = 2;

  // Address the RAM in S7
  logic                              s7_is_op;
  logic                              s7_lookup;
  logic                              s7_scrub;
  logic                              ram_req;
  logic                              ram_we;
  logic            [ ActionIdxW-1:0] ram_addr;
  logic            [ActionWordW-1:0] ram_wdata;
  fa_action_word_t                   ram_rdata;

  assign s7_is_op = s7_kind_i == SLOT_IS_OP;
  assign s7_lookup = s7_kind_i == SLOT_IS_KEY;
  assign s7_scrub = s7_is_op && s7_op_kind_i == OP_SCRUB;
  assign ram_we = s7_is_op && (s7_op_kind_i == OP_ACTION_WRITE ||
                               (s7_op_kind_i == OP_INIT && s7_index_i < RuleW'(NumActions)));
  assign ram_req = ram_we || (s7_lookup && winner_i.valid) || s7_scrub ||
      (s7_is_op && s7_op_kind_i == OP_ACTION_READ);
  assign ram_addr = s7_lookup ? winner_i.action : s7_index_i[ActionIdxW-1:0];

  // Store the word from the bus as given, since its writer has encoded it
  assign ram_wdata = s7_op_kind_i == OP_INIT ? '0 : wdata_i;

  fa_ram_sp #(
      .Depth(NumActions),
      .Width(ActionWordW)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // Carry the item into S8
  fa_stage_kind_e                  s8_kind_q;
  fa_op_kind_e                     s8_op_kind_q;
  logic           [ActionIdxW-1:0] s8_index_q;
  fa_profile_e                     s8_profile_q;
  fa_cand_t                        s8_winner_q;
  logic                            s8_unc_valid_q;
  logic                            s8_unc_more_q;
  logic           [ SlotAddrW-1:0] s8_unc_addr_q;
  logic                            s8_cor_valid_q;
  logic                            s8_cor_more_q;
  logic           [ SlotAddrW-1:0] s8_cor_addr_q;
  logic           [  NumBanks-1:0] s8_cor_banks_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s8_kind_q      <= SLOT_IS_BUBBLE;
      s8_op_kind_q   <= OP_NONE;
      s8_index_q     <= '0;
      s8_profile_q   <= PROFILE_IPV4;
      s8_winner_q    <= '0;
      s8_unc_valid_q <= 1'b0;
      s8_unc_more_q  <= 1'b0;
      s8_unc_addr_q  <= '0;
      s8_cor_valid_q <= 1'b0;
      s8_cor_more_q  <= 1'b0;
      s8_cor_addr_q  <= '0;
      s8_cor_banks_q <= '0;
    end else begin
      s8_kind_q      <= s7_kind_i;
      s8_op_kind_q   <= s7_op_kind_i;
      s8_index_q     <= s7_index_i[ActionIdxW-1:0];
      s8_profile_q   <= s7_profile_i;
      s8_winner_q    <= winner_i;
      s8_unc_valid_q <= unc_valid_i;
      s8_unc_more_q  <= unc_more_i;
      s8_unc_addr_q  <= unc_addr_i;
      s8_cor_valid_q <= cor_valid_i;
      s8_cor_more_q  <= cor_more_i;
      s8_cor_addr_q  <= cor_addr_i;
      s8_cor_banks_q <= cor_banks_i;
    end
  end

  // Default and fail-safe actions per profile
  // The write index is ARG0[2:0] of WRITE_DEFAULT, so bit 1 picks the fail-safe action and bits 2
  // and 0 form the profile. The command refuses profile 3 before the write.
  logic                         s8_is_op;
  logic       [DefaultSelW-1:0] s8_select;
  logic       [ProfileSelW-1:0] s8_write_profile;
  logic                         default_write;
  fa_action_t                   default_q  [NumProfiles];
  fa_action_t                   fail_safe_q[NumProfiles];

  assign s8_is_op = s8_kind_q == SLOT_IS_OP;
  assign s8_select = s8_index_q[DefaultSelW-1:0];
  assign s8_write_profile = {s8_select[2], s8_select[0]};
  assign default_write = s8_is_op && s8_op_kind_q == OP_DEFAULT_WRITE;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < NumProfiles; p++) begin
        default_q[p]   <= '0;
        fail_safe_q[p] <= '0;
      end
    end else if (s8_is_op && s8_op_kind_q == OP_DEFAULT_WRITE) begin
      for (int p = 0; p < NumProfiles; p++) begin
        if (s8_write_profile == ProfileSelW'(p)) begin
          if (s8_select[1]) begin
            fail_safe_q[p] <= wdata_i[ActionW-1:0];
          end else begin
            default_q[p] <= wdata_i[ActionW-1:0];
          end
        end
      end
    end
  end

  // Decode the action word in S8
  fa_action_t     word_action;
  fa_ecc_status_e word_status;

  fa_secded_dec #(
      .DataW (ActionW),
      .CheckW(ActionCheckW)
  ) u_action_decoder (
      .data_i  (ram_rdata.action),
      .check_i (ram_rdata.ecc),
      .data_o  (word_action),
      .status_o(word_status)
  );

  // Choose the action in S8
  logic       s8_lookup;
  logic       s8_scrub;
  logic       hit;
  logic       word_read;
  logic       action_cor;
  logic       action_unc;
  logic       slot_err;
  logic       reserved;
  logic       error;
  fa_result_t result_d;
  fa_action_t action;
  fa_action_t default_action;
  fa_action_t fail_safe_action;

  assign s8_lookup = s8_kind_q == SLOT_IS_KEY;
  assign s8_scrub = s8_is_op && s8_op_kind_q == OP_SCRUB;
  assign hit = s8_lookup && s8_winner_q.valid;
  assign word_read = hit || s8_scrub;
  assign action_cor = word_read && word_status == ECC_CORRECTED;
  assign action_unc = word_read && word_status == ECC_UNCORRECTABLE;
  assign slot_err = s8_lookup && s8_unc_valid_q;
  assign reserved = s8_lookup && s8_profile_q == PROFILE_RESERVED;
  assign error = slot_err || (hit && action_unc) || reserved;

  // Pick the profile's registers, the IPv4 ones for profile 3
  always_comb begin
    default_action   = default_q[0];
    fail_safe_action = fail_safe_q[0];
    for (int p = 1; p < NumProfiles; p++) begin
      if (s8_profile_q == fa_profile_e'(p)) begin
        default_action   = default_q[p];
        fail_safe_action = fail_safe_q[p];
      end
    end
  end

  always_comb begin
    if (error) begin
      action = fail_safe_action;
    end else if (hit) begin
      action = word_action;
    end else begin
      action = default_action;
    end

    result_d = '{
        permit: action.permit,
        redirect_en: action.redirect_en,
        redirect_port: action.redirect_port,
        mirror_en: action.mirror_en,
        mirror_session: action.mirror_session,
        cpu_copy: action.cpu_copy,
        dscp_en: action.dscp_en,
        dscp: action.dscp,
        color: COLOR_NONE,
        hit: hit && !error,
        rule: (hit && !error) ? s8_winner_q.rule : '0,
        error: error
    };
  end

  // Form one event of each class and the fix posts of the item
  fa_ecc_src_e                     slot_source;
  fa_ecc_src_e                     word_source;
  logic           [ActionIdxW-1:0] word_index;
  fa_ecc_event_t                   cor_event_d;
  fa_ecc_event_t                   unc_event_d;
  fa_fix_bucket_t                  fix_bucket_d;
  fa_fix_action_t                  fix_action_d;

  assign slot_source = s8_scrub ? ECC_SRC_SCRUB_SLOT : ECC_SRC_SLOT;
  assign word_source = s8_scrub ? ECC_SRC_SCRUB_ACTION : ECC_SRC_ACTION;
  assign word_index  = s8_scrub ? s8_index_q : s8_winner_q.action;

  always_comb begin
    unc_event_d = '0;
    if (s8_unc_valid_q) begin
      unc_event_d.valid  = 1'b1;
      unc_event_d.more   = s8_unc_more_q || action_unc;
      unc_event_d.source = slot_source;
      unc_event_d.addr   = s8_unc_addr_q;
    end else if (action_unc) begin
      unc_event_d.valid  = 1'b1;
      unc_event_d.source = word_source;
      unc_event_d.addr   = SlotAddrW'(word_index);
    end

    cor_event_d = '0;
    if (s8_cor_valid_q) begin
      cor_event_d.valid  = 1'b1;
      cor_event_d.more   = s8_cor_more_q || action_cor;
      cor_event_d.source = slot_source;
      cor_event_d.addr   = s8_cor_addr_q;
    end else if (action_cor) begin
      cor_event_d.valid  = 1'b1;
      cor_event_d.source = word_source;
      cor_event_d.addr   = SlotAddrW'(word_index);
    end
  end

  assign fix_bucket_d = '{
          valid: s8_cor_valid_q,
          bank_mask: s8_cor_banks_q,
          bucket: s8_cor_addr_q[SlotIdxW+:BucketIdxW]
      };
  assign fix_action_d = '{valid: action_cor, index: word_index};

  logic                             result_valid_q;
  fa_result_t                       result_q;
  logic                             policer_en_q;
  logic           [PolicerIdxW-1:0] policer_idx_q;
  fa_ecc_event_t                    cor_event_q;
  fa_ecc_event_t                    unc_event_q;
  fa_fix_bucket_t                   fix_bucket_q;
  fa_fix_action_t                   fix_action_q;

  // The policer meters the carried action, so its fields leave with the result. A key of
  // profile 3 is never metered, even when the IPv4 fail-safe action names a policer.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
      result_q       <= '0;
      policer_en_q   <= 1'b0;
      policer_idx_q  <= '0;
      cor_event_q    <= '0;
      unc_event_q    <= '0;
      fix_bucket_q   <= '0;
      fix_action_q   <= '0;
    end else begin
      result_valid_q <= s8_lookup;
      result_q       <= result_d;
      policer_en_q   <= s8_lookup && !reserved && action.policer_en;
      policer_idx_q  <= action.policer_idx;
      cor_event_q    <= cor_event_d;
      unc_event_q    <= unc_event_d;
      fix_bucket_q   <= fix_bucket_d;
      fix_action_q   <= fix_action_d;
    end
  end

  assign result_valid_o = result_valid_q;
  assign result_o = result_q;
  assign policer_en_o = policer_en_q;
  assign policer_idx_o = policer_idx_q;
  assign cor_event_o = cor_event_q;
  assign unc_event_o = unc_event_q;
  assign fix_bucket_o = fix_bucket_q;
  assign fix_action_o = fix_action_q;

  // Return the stored and the decoded word to the engine in S8
  assign rd_valid_o = s8_is_op && s8_op_kind_q == OP_ACTION_READ;
  assign rdata_o = ram_rdata;
  assign dec_o = word_action;
  assign status_o = word_status;

  // Invariants
  `FA_ASSERT(ScrubNotLookup, !(s8_scrub && s8_lookup), clk_i, rst_ni)
  `FA_ASSERT(ErrorOnlyOnItem, s8_unc_valid_q || s8_cor_valid_q |-> s8_lookup || s8_scrub, clk_i,
             rst_ni)
  `FA_ASSERT(WordKnownOnRead, word_read || rd_valid_o |-> !$isunknown({ram_rdata, word_status}),
             clk_i, rst_ni)
  `FA_ASSERT(ErrorNotHit, result_valid_q && result_q.error |-> !result_q.hit, clk_i, rst_ni)
  `FA_ASSERT(PolicerOnlyOnResult, policer_en_q |-> result_valid_q, clk_i, rst_ni)
  `FA_ASSERT(PostOnlyWithEvent, fix_bucket_q.valid || fix_action_q.valid |-> cor_event_q.valid,
             clk_i, rst_ni)
  `FA_ASSERT(CorMoreOnlyWithEvent, cor_event_q.more |-> cor_event_q.valid, clk_i, rst_ni)
  `FA_ASSERT(UncMoreOnlyWithEvent, unc_event_q.more |-> unc_event_q.valid, clk_i, rst_ni)
  `FA_ASSERT(ReservedHasNoCandidate, reserved |-> !s8_winner_q.valid, clk_i, rst_ni)
  `FA_ASSERT(ReservedMakesNoEvent,
             reserved |-> !cor_event_d.valid && !unc_event_d.valid && !fix_bucket_d.valid
             && !fix_action_d.valid, clk_i, rst_ni)
  `FA_ASSERT(ReservedNotMetered, reserved |=> !policer_en_q, clk_i, rst_ni)
  `FA_ASSERT(DefaultProfileLegal, default_write |-> s8_write_profile != ProfileSelW'(PROFILE_RESERVED),
             clk_i, rst_ni)
  `FA_ASSERT_KNOWN(ResultValidKnown, result_valid_q, clk_i, rst_ni)
  `FA_ASSERT_KNOWN(EventsKnown, {cor_event_q.valid, unc_event_q.valid, fix_bucket_q.valid,
                                 fix_action_q.valid}, clk_i, rst_ni)

  // Decoder outcomes of the action word
  `FA_COVER(LookupActionCorrectedC, hit && word_status == ECC_CORRECTED, clk_i, rst_ni)
  `FA_COVER(LookupActionUncorrectableC, hit && word_status == ECC_UNCORRECTABLE, clk_i, rst_ni)
  `FA_COVER(ScrubActionCorrectedC, s8_scrub && word_status == ECC_CORRECTED, clk_i, rst_ni)
  `FA_COVER(ScrubActionUncorrectableC, s8_scrub && word_status == ECC_UNCORRECTABLE, clk_i, rst_ni)
  `FA_COVER(SlotAndActionUncorrectableC, slot_err && action_unc, clk_i, rst_ni)

  // Profile 3 results and the six default and fail-safe registers
  `FA_COVER(ReservedResultC, reserved, clk_i, rst_ni)
  for (genvar p = 0; p < NumProfiles; p++) begin : g_default_cover
    `FA_COVER(DefaultWrittenC,
              default_write && !s8_select[1] && s8_write_profile == ProfileSelW'(p), clk_i, rst_ni)
    `FA_COVER(FailSafeWrittenC,
              default_write && s8_select[1] && s8_write_profile == ProfileSelW'(p), clk_i, rst_ni)
  end

endmodule
