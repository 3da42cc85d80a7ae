// Action table and result

`include "fa_assert.svh"

module fa_action_table
  import fa_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  fa_stage_kind_e                    s6_kind_i,
    input  fa_op_kind_e                       s6_op_kind_i,
    input  logic            [      RuleW-1:0] s6_index_i,
    input  fa_profile_e                       s6_profile_i,
    input  fa_cand_t                          winner_i,
    input  logic                              err_valid_i,
    input  logic                              err_more_i,
    input  logic            [  SlotAddrW-1:0] err_addr_i,
    input  logic            [ActionWordW-1:0] wdata_i,
    output logic                              result_valid_o,
    output fa_result_t                        result_o,
    output logic                              policer_en_o,
    output logic            [PolicerIdxW-1:0] policer_idx_o,
    output fa_par_event_t                     par_event_o,
    output logic                              rd_valid_o,
    output fa_action_word_t                   rdata_o
);

  localparam int unsigned NumProfiles = 2;
  localparam int unsigned DefaultSelW = 2;

  // Address the RAM in S6
  logic                              s6_is_op;
  logic                              s6_lookup;
  logic                              ram_req;
  logic                              ram_we;
  logic            [ ActionIdxW-1:0] ram_addr;
  logic            [ActionWordW-1:0] ram_wdata;
  fa_action_word_t                   ram_rdata;

  assign s6_is_op = s6_kind_i == SLOT_IS_OP;
  assign s6_lookup = s6_kind_i == SLOT_IS_KEY;
  assign ram_we = s6_is_op && (s6_op_kind_i == OP_ACTION_WRITE ||
                               (s6_op_kind_i == OP_INIT && s6_index_i < RuleW'(NumActions)));
  assign ram_req = ram_we || (s6_lookup && winner_i.valid) ||
      (s6_is_op && s6_op_kind_i == OP_ACTION_READ);
  assign ram_addr = s6_lookup ? winner_i.action : s6_index_i[ActionIdxW-1:0];
  assign ram_wdata = s6_op_kind_i == OP_INIT ? '0 : wdata_i;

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

  // Carry the item into S7
  fa_stage_kind_e                   s7_kind_q;
  fa_op_kind_e                      s7_op_kind_q;
  logic           [DefaultSelW-1:0] s7_select_q;
  fa_profile_e                      s7_profile_q;
  fa_cand_t                         s7_winner_q;
  logic                             s7_err_valid_q;
  logic                             s7_err_more_q;
  logic           [  SlotAddrW-1:0] s7_err_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s7_kind_q      <= SLOT_IS_BUBBLE;
      s7_op_kind_q   <= OP_NONE;
      s7_select_q    <= '0;
      s7_profile_q   <= PROFILE_IPV4;
      s7_winner_q    <= '0;
      s7_err_valid_q <= 1'b0;
      s7_err_more_q  <= 1'b0;
      s7_err_addr_q  <= '0;
    end else begin
      s7_kind_q      <= s6_kind_i;
      s7_op_kind_q   <= s6_op_kind_i;
      s7_select_q    <= s6_index_i[DefaultSelW-1:0];
      s7_profile_q   <= s6_profile_i;
      s7_winner_q    <= winner_i;
      s7_err_valid_q <= err_valid_i;
      s7_err_more_q  <= err_more_i;
      s7_err_addr_q  <= err_addr_i;
    end
  end

  // Default and fail-safe actions per profile
  logic       s7_is_op;
  fa_action_t default_q  [NumProfiles];
  fa_action_t fail_safe_q[NumProfiles];

  assign s7_is_op = s7_kind_q == SLOT_IS_OP;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < NumProfiles; p++) begin
        default_q[p]   <= '0;
        fail_safe_q[p] <= '0;
      end
    end else if (s7_is_op && s7_op_kind_q == OP_DEFAULT_WRITE) begin
      if (s7_select_q[1]) begin
        fail_safe_q[s7_select_q[0]] <= wdata_i[ActionW-1:0];
      end else begin
        default_q[s7_select_q[0]] <= wdata_i[ActionW-1:0];
      end
    end
  end

  // Check the action word and choose the action in S7
  logic       s7_lookup;
  logic       s7_scrub;
  logic       hit;
  logic       slot_err;
  logic       action_err;
  logic       error;
  fa_result_t result_d;
  fa_action_t action;

  assign s7_lookup = s7_kind_q == SLOT_IS_KEY;
  assign s7_scrub = s7_is_op && s7_op_kind_q == OP_SCRUB;
  assign hit = s7_lookup && s7_winner_q.valid;
  assign slot_err = s7_lookup && s7_err_valid_q;
  assign action_err = hit && !action_parity_ok(ram_rdata);
  assign error = slot_err || action_err;

  always_comb begin
    if (error) begin
      action = fail_safe_q[s7_profile_q];
    end else if (hit) begin
      action = ram_rdata.action;
    end else begin
      action = default_q[s7_profile_q];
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
        rule: (hit && !error) ? s7_winner_q.rule : '0,
        error: error
    };
  end

  // Form the parity report of the item
  fa_par_event_t par_event_d;

  always_comb begin
    par_event_d = '0;
    if (s7_scrub) begin
      par_event_d.valid  = s7_err_valid_q;
      par_event_d.more   = s7_err_more_q;
      par_event_d.source = PAR_SRC_SCRUB;
      par_event_d.addr   = s7_err_addr_q;
    end else if (slot_err) begin
      par_event_d.valid  = 1'b1;
      par_event_d.more   = s7_err_more_q || action_err;
      par_event_d.source = PAR_SRC_SLOT;
      par_event_d.addr   = s7_err_addr_q;
    end else if (action_err) begin
      par_event_d.valid  = 1'b1;
      par_event_d.source = PAR_SRC_ACTION;
      par_event_d.addr   = SlotAddrW'(s7_winner_q.action);
    end
  end

  logic                            result_valid_q;
  fa_result_t                      result_q;
  logic                            policer_en_q;
  logic          [PolicerIdxW-1:0] policer_idx_q;
  fa_par_event_t                   par_event_q;

  // The policer meters the carried action, so its fields leave with the result
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
      result_q       <= '0;
      policer_en_q   <= 1'b0;
      policer_idx_q  <= '0;
      par_event_q    <= '0;
    end else begin
      result_valid_q <= s7_lookup;
      result_q       <= result_d;
      policer_en_q   <= s7_lookup && action.policer_en;
      policer_idx_q  <= action.policer_idx;
      par_event_q    <= par_event_d;
    end
  end

  assign result_valid_o = result_valid_q;
  assign result_o = result_q;
  assign policer_en_o = policer_en_q;
  assign policer_idx_o = policer_idx_q;
  assign par_event_o = par_event_q;

  // Return read data to the engine in S7
  assign rd_valid_o = s7_is_op && s7_op_kind_q == OP_ACTION_READ;
  assign rdata_o = ram_rdata;

  // Invariants
  `FA_ASSERT(ScrubNotLookup, !(s7_scrub && s7_lookup), clk_i, rst_ni)
  `FA_ASSERT(ErrorOnlyOnItem, s7_err_valid_q |-> s7_lookup || s7_scrub, clk_i, rst_ni)
  `FA_ASSERT(WordKnownOnHit, hit |-> !$isunknown(ram_rdata), clk_i, rst_ni)
  `FA_ASSERT(WordKnownOnRead, rd_valid_o |-> !$isunknown(ram_rdata), clk_i, rst_ni)
  `FA_ASSERT(ErrorNotHit, result_valid_q && result_q.error |-> !result_q.hit, clk_i, rst_ni)
  `FA_ASSERT(PolicerOnlyOnResult, policer_en_q |-> result_valid_q, clk_i, rst_ni)
  `FA_ASSERT_KNOWN(ResultValidKnown, result_valid_q, clk_i, rst_ni)

endmodule
