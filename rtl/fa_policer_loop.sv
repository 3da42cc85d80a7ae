// Policer loop stage

`include "fa_assert.svh"

module fa_policer_loop
  import fa_pkg::*;
#(
    localparam int unsigned RefillW = TokenW + 1
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Precompute stage
    input  logic           [  RefillW-1:0] refill_c_i,
    input  logic           [  RefillW-1:0] refill_p_i,
    input  logic           [   BurstW-1:0] cbs_i,
    input  logic           [   BurstW-1:0] pbs_i,
    input  logic           [FrameLenW-1:0] frame_len_i,
    input  fa_pol_tokens_t                 base_i,
    // Loop stage
    input  logic                           valid_i,
    input  logic                           meter_i,
    input  logic                           pre_red_i,
    input  logic                           pre_yellow_i,
    input  logic                           forward_i,
    output fa_color_e                      color_o,
    output fa_pol_tokens_t                 next_o,
    output fa_pol_tokens_t                 tokens_o
);

  localparam int unsigned WideW = TokenW + 2;
  localparam int unsigned TopW = RefillW - TokenFracW + 1;

  typedef logic [WideW-1:0] wide_t;

  // Hold the precomputed values of one bucket
  typedef struct packed {
    logic [RefillW-1:0] refill;
    wide_t              refill_minus_burst;
    wide_t              refill_minus_len;
    logic [TokenW-1:0]  burst;
    logic [TokenW-1:0]  burst_minus_len;
    logic               burst_covers_len;
  } bucket_pre_t;

  typedef struct packed {
    logic [TokenW-1:0] filled;
    logic [TokenW-1:0] charged;
    logic              covers;
  } bucket_t;

  typedef struct packed {
    fa_color_e      color;
    fa_pol_tokens_t next;
  } step_t;

  // Subtract above the fraction only, because burst and frame length are whole bytes
  function automatic bucket_pre_t bucket_pre(logic [RefillW-1:0] refill, logic [BurstW-1:0] burst,
                                             logic [FrameLenW-1:0] frame_len);
    logic        [TopW-1:0] refill_top;
    logic        [TopW-1:0] minus_burst;
    logic        [TopW-1:0] minus_len;
    logic        [BurstW:0] burst_minus_len;
    bucket_pre_t            pre;
    refill_top             = TopW'(refill[RefillW-1:TokenFracW]);
    minus_burst            = refill_top - TopW'(burst);
    minus_len              = refill_top - TopW'(frame_len);
    burst_minus_len        = {1'b0, burst} - (BurstW + 1)'(frame_len);
    pre.refill             = refill;
    pre.refill_minus_burst = {minus_burst, refill[TokenFracW-1:0]};
    pre.refill_minus_len   = {minus_len, refill[TokenFracW-1:0]};
    pre.burst              = {burst, {TokenFracW{1'b0}}};
    pre.burst_minus_len    = {burst_minus_len[BurstW-1:0], {TokenFracW{1'b0}}};
    pre.burst_covers_len   = !burst_minus_len[BurstW];
    return pre;
  endfunction

  // Refill, clamp at the burst and charge one bucket
  function automatic bucket_t bucket_step(logic [TokenW-1:0] tokens, logic [TokenW-1:0] tokens_cmp,
                                          bucket_pre_t pre);
    logic    [TokenW-1:0] sum;
    wide_t                over_burst;
    wide_t                after_len;
    logic                 full;
    bucket_t              result;
    sum            = tokens + pre.refill[TokenW-1:0];
    over_burst     = WideW'(tokens_cmp) + pre.refill_minus_burst;
    after_len      = WideW'(tokens) + pre.refill_minus_len;
    full           = !over_burst[WideW-1];
    result.filled  = full ? pre.burst : sum;
    result.charged = full ? pre.burst_minus_len : after_len[TokenW-1:0];
    result.covers  = full ? pre.burst_covers_len : !after_len[WideW-1];
    return result;
  endfunction

  // Color the frame and charge both buckets
  function automatic step_t meter_step(fa_pol_tokens_t tokens, fa_pol_tokens_t tokens_cmp,
                                       bucket_pre_t pre_c, bucket_pre_t pre_p, logic meter,
                                       logic pre_red, logic pre_yellow);
    bucket_t committed;
    bucket_t peak;
    step_t   result;
    committed      = bucket_step(tokens.tc, tokens_cmp.tc, pre_c);
    peak           = bucket_step(tokens.tp, tokens_cmp.tp, pre_p);
    result.next.tc = committed.filled;
    result.next.tp = peak.filled;
    result.color   = COLOR_NONE;
    if (meter) begin
      if (pre_red || !peak.covers) begin
        result.color = COLOR_RED;
      end else if (pre_yellow || !committed.covers) begin
        result.color   = COLOR_YELLOW;
        result.next.tp = peak.charged;
      end else begin
        result.color   = COLOR_GREEN;
        result.next.tp = peak.charged;
        result.next.tc = committed.charged;
      end
    end
    return result;
  endfunction

  // Precompute everything the loop does not need its input for
  bucket_pre_t    pre_c_q;
  bucket_pre_t    pre_p_q;
  fa_pol_tokens_t base_q;

  always_ff @(posedge clk_i) begin
    pre_c_q <= bucket_pre(refill_c_i, cbs_i, frame_len_i);
    pre_p_q <= bucket_pre(refill_p_i, pbs_i, frame_len_i);
    base_q  <= base_i;
  end

  // Step from both sources and select after the adds, which keeps the forward select off the
  // carry chains. The loop keeps its result twice, one copy for the clamp compare and one for
  // the sums, so that no register drives all three adders of a bit.
  fa_pol_tokens_t loop_q;
  fa_pol_tokens_t loop_cmp_q;
  step_t          from_loop;
  step_t          from_base;

  assign from_loop = meter_step(
      loop_q, loop_cmp_q, pre_c_q, pre_p_q, meter_i, pre_red_i, pre_yellow_i
  );
  assign from_base = meter_step(base_q, base_q, pre_c_q, pre_p_q, meter_i, pre_red_i, pre_yellow_i);
  assign color_o = forward_i ? from_loop.color : from_base.color;
  assign next_o = forward_i ? from_loop.next : from_base.next;
  assign tokens_o = forward_i ? loop_q : base_q;

  always_ff @(posedge clk_i) begin
    loop_q     <= next_o;
    loop_cmp_q <= next_o;
  end

  // Invariants
  `FA_ASSERT(TokensWithinBurst,
             valid_i |-> next_o.tc <= pre_c_q.burst && next_o.tp <= pre_p_q.burst, clk_i, rst_ni)
  `FA_ASSERT(ColorOnlyForMeter, color_o != COLOR_NONE |-> valid_i && meter_i, clk_i, rst_ni)
  `FA_ASSERT(
      RedChargesNothing,
      valid_i && color_o == COLOR_RED |-> next_o.tc >= tokens_o.tc && next_o.tp >= tokens_o.tp,
      clk_i, rst_ni)
  `FA_ASSERT_KNOWN(ForwardKnown, forward_i, clk_i, rst_ni)

endmodule
