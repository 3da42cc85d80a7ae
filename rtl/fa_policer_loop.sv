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
    // Base stage
    input  fa_pol_tokens_t                 rdata_i,
    input  logic                           forward2_i,
    input  logic                           forward3_i,
    input  logic                           forward4_i,
    // Loop stage
    input  logic                           valid_i,
    input  logic                           meter_i,
    input  logic                           pre_red_i,
    input  logic                           pre_yellow_i,
    input  logic                           forward1_i,
    output fa_color_e                      color_o,
    output fa_pol_tokens_t                 tokens_o,
    // Write stage
    output fa_pol_tokens_t                 next_o,
    output fa_pol_tokens_t                 wdata_o
);

  localparam int unsigned IntW = TokenW - TokenFracW;
  localparam int unsigned BlockW = 12;
  localparam int unsigned LookW = 8;
  localparam int unsigned NumLooks = TokenW / LookW;
  localparam int unsigned Copies = 4;
  localparam int unsigned GroupW = IntW / Copies;

  typedef logic [IntW-1:0] int_t;
  typedef logic [BlockW:0] block_t;
  typedef logic [TokenW-1:0] tokens_t;

  // Sum of two 24-bit words and its carry
  typedef struct packed {
    logic carry;
    int_t sum;
  } part_t;

  // Precomputed values of one bucket, integer parts in whole bytes
  // A burst and a frame length have no fraction, so the refill minus either of them keeps the
  // refill's fraction and differs only above it.
  typedef struct packed {
    tokens_t refill;
    int_t    refill_minus_burst;
    int_t    refill_minus_len;
    logic    refill_covers_burst;
    logic    refill_covers_len;
    int_t    burst;
    int_t    burst_minus_len;
    logic    burst_covers_len;
  } bucket_pre_t;

  // Carries of the tokens plus the refill minus the burst and minus the frame length
  typedef struct packed {
    logic over_burst;
    logic after_len;
  } carries_t;

  // Operands of one bucket, from which the write stage adds up its tokens
  typedef struct packed {
    tokens_t tokens;
    tokens_t refill;
    int_t    refill_minus_len;
    int_t    burst;
    int_t    burst_minus_len;
  } held_t;

  // Outcome of one bucket, as the selects that use it
  // A 24-bit select is driven by four registers of six bits each. The copies are different
  // functions of the clamp, charge and borrow bits, equal to the charge bit wherever they are
  // read, so synthesis keeps them apart. One charge bit would drive a hundred pins ahead of the
  // carry logic, and synthesis leaves such nets unbuffered.
  typedef struct packed {
    logic              full;
    logic              whole_pick;
    logic [Copies-1:0] sum_len;
  } write_pick_t;

  typedef struct packed {
    logic              full;
    logic              test_dropped;
    logic [Copies-1:0] whole_len;
    logic [Copies-1:0] test_len;
  } test_pick_t;

  typedef struct packed {
    write_pick_t write;
    test_pick_t  test;
  } pick_t;

  // Add one block of 12 bits with a fixed carry in
  function automatic block_t add_block(logic [BlockW-1:0] a, logic [BlockW-1:0] b, logic carry_in);
    return {1'b0, a} + {1'b0, b} + (BlockW + 1)'(carry_in);
  endfunction

  // Add 24 bits as two blocks, the upper one built for both carries and picked by the lower
  function automatic part_t add_part(int_t a, int_t b, logic carry_in);
    block_t low;
    block_t upper0;
    block_t upper1;
    block_t upper;
    low    = add_block(a[BlockW-1:0], b[BlockW-1:0], carry_in);
    upper0 = add_block(a[IntW-1:BlockW], b[IntW-1:BlockW], 1'b0);
    upper1 = add_block(a[IntW-1:BlockW], b[IntW-1:BlockW], 1'b1);
    upper  = low[BlockW] ? upper1 : upper0;
    return '{carry: upper[BlockW], sum: {upper[BlockW-1:0], low[BlockW-1:0]}};
  endfunction

  // Find the carry out of 48 bits from the generate and pass of 8-bit blocks
  function automatic logic carry_out(tokens_t a, tokens_t b);
    logic [LookW:0] block;
    logic           carry;
    carry = 1'b0;
    for (int k = 0; k < NumLooks; k++) begin
      block = {1'b0, a[k*LookW+:LookW]} + {1'b0, b[k*LookW+:LookW]};
      carry = block[LookW] || (&(a[k*LookW+:LookW] ^ b[k*LookW+:LookW]) && carry);
    end
    return carry;
  endfunction

  // Find bits 49:48 of a sum of three 48-bit words, reduced to two first
  function automatic logic [1:0] carries3(tokens_t a, tokens_t b, tokens_t c);
    tokens_t sum;
    tokens_t carry;
    logic    low;
    sum   = a ^ b ^ c;
    carry = (a & b) | (a & c) | (b & c);
    low   = carry_out(sum, {carry[TokenW-2:0], 1'b0});
    return {low && carry[TokenW-1], low ^ carry[TokenW-1]};
  endfunction

  // Test tokens against the burst and the frame length by carries
  // Tokens plus (refill - burst) mod 2^48 carry out exactly when the tokens reach the burst
  // minus the refill, so the sum is clamped. The same holds for the frame length, and then the
  // frame is covered.
  function automatic carries_t token_carries(tokens_t tokens, int_t minus_burst, int_t minus_len,
                                             int_t fraction);
    carries_t result;
    result.over_burst = carry_out(tokens, {minus_burst, fraction});
    result.after_len  = carry_out(tokens, {minus_len, fraction});
    return result;
  endfunction

  // Test whole-byte tokens, whose fraction cannot carry
  function automatic carries_t whole_carries(int_t tokens, int_t minus_burst, int_t minus_len);
    carries_t result;
    result.over_burst = add_part(tokens, minus_burst, 1'b0).carry;
    result.after_len  = add_part(tokens, minus_len, 1'b0).carry;
    return result;
  endfunction

  // Subtract the burst and the frame length from the refill
  function automatic bucket_pre_t bucket_pre(logic [RefillW-1:0] refill, logic [BurstW-1:0] burst,
                                             logic [FrameLenW-1:0] frame_len);
    int_t        refill_int;
    part_t       minus_burst;
    part_t       minus_len;
    part_t       burst_minus_len;
    bucket_pre_t pre;
    refill_int              = refill[TokenW-1:TokenFracW];
    minus_burst             = add_part(refill_int, ~int_t'(burst), 1'b1);
    minus_len               = add_part(refill_int, ~int_t'(frame_len), 1'b1);
    burst_minus_len         = add_part(int_t'(burst), ~int_t'(frame_len), 1'b1);
    pre.refill              = refill[TokenW-1:0];
    pre.refill_minus_burst  = minus_burst.sum;
    pre.refill_minus_len    = minus_len.sum;
    pre.refill_covers_burst = refill[TokenW] || minus_burst.carry;
    pre.refill_covers_len   = refill[TokenW] || minus_len.carry;
    pre.burst               = int_t'(burst);
    pre.burst_minus_len     = burst_minus_len.sum;
    pre.burst_covers_len    = burst_minus_len.carry;
    return pre;
  endfunction

  // Form the selects of one bucket's outcome
  function automatic pick_t make_pick(logic full, logic charge, logic dropped);
    logic  [Copies-1:0] unread;
    logic  [Copies-1:0] unread_charged;
    pick_t              pick;
    unread = {!dropped, dropped, 1'b1, 1'b0};
    unread_charged = {charge || !dropped, charge && !dropped, charge || dropped, charge && dropped};
    pick.write.full = full;
    pick.write.whole_pick = full ? charge : charge && dropped;
    pick.test.full = full;
    pick.test.test_dropped = !full && charge && dropped;
    for (int k = 0; k < Copies; k++) begin
      pick.write.sum_len[k]  = full ? unread_charged[k] : charge;
      pick.test.whole_len[k] = full ? charge : unread[k];
      pick.test.test_len[k]  = full ? unread[k] : charge;
    end
    return pick;
  endfunction

  // Select between two integer parts, six bits to each select copy
  function automatic int_t select_int(logic [Copies-1:0] select, int_t one, int_t zero);
    int_t result;
    for (int j = 0; j < IntW; j++) begin
      result[j] = select[j/GroupW] ? one[j] : zero[j];
    end
    return result;
  endfunction

  // Add up the tokens that an outcome leaves
  // Both sums are formed from the held operands alone and the outcome picks one afterwards, so
  // the outcome registers drive only the selects behind the adders. The two sums have the same
  // fraction.
  function automatic tokens_t held_tokens(held_t held, write_pick_t pick);
    int_t                whole;
    logic [TokenFracW:0] fraction;
    int_t                with_refill;
    int_t                with_len;
    whole = pick.whole_pick ? held.burst_minus_len : held.burst;
    fraction = {1'b0, held.tokens[TokenFracW-1:0]} + {1'b0, held.refill[TokenFracW-1:0]};
    with_refill = held.tokens[TokenW-1:TokenFracW] + held.refill[TokenW-1:TokenFracW] +
        int_t'(fraction[TokenFracW]);
    with_len = held.tokens[TokenW-1:TokenFracW] + held.refill_minus_len +
        int_t'(fraction[TokenFracW]);
    if (pick.full) begin
      return {whole, {TokenFracW{1'b0}}};
    end
    return {select_int(pick.sum_len, with_len, with_refill), fraction[TokenFracW-1:0]};
  endfunction

  // Test the tokens that an outcome leaves without adding them up
  // A sum is tested as three words. The charged sum of the operation ahead dropped a carry out
  // of bit 47 exactly when its refill was below its frame length, so then bit 49 of the
  // three-word sum is the carry.
  function automatic carries_t held_carries(held_t held, test_pick_t pick, int_t minus_burst,
                                            int_t minus_len, int_t fraction);
    tokens_t    operand;
    logic [1:0] over_burst;
    logic [1:0] after_len;
    carries_t   sum_left;
    carries_t   whole_left;
    operand = {
      select_int(pick.test_len, held.refill_minus_len, held.refill[TokenW-1:TokenFracW]),
      held.refill[TokenFracW-1:0]
    };
    over_burst = carries3(held.tokens, operand, {minus_burst, fraction});
    after_len = carries3(held.tokens, operand, {minus_len, fraction});
    sum_left.over_burst = pick.test_dropped ? over_burst[1] : over_burst[0];
    sum_left.after_len = pick.test_dropped ? after_len[1] : after_len[0];
    whole_left = whole_carries(select_int(pick.whole_len, held.burst_minus_len, held.burst),
                               minus_burst, minus_len);
    return pick.full ? whole_left : sum_left;
  endfunction

  // Precompute stage: subtract the burst and the frame length from the refill
  bucket_pre_t pre_c_q;
  bucket_pre_t pre_p_q;

  always_ff @(posedge clk_i) begin
    pre_c_q <= bucket_pre(refill_c_i, cbs_i, frame_len_i);
    pre_p_q <= bucket_pre(refill_p_i, pbs_i, frame_len_i);
  end

  // Base stage: pick the tokens from the RAM or a forwarding copy
  held_t          held_c_q;
  held_t          held_p_q;
  pick_t          pick_c_q;
  pick_t          pick_p_q;
  fa_pol_tokens_t held_next;
  fa_pol_tokens_t copy_q;
  fa_pol_tokens_t copy2_q;
  fa_pol_tokens_t base;
  bucket_pre_t    loop_pre_c_q;
  bucket_pre_t    loop_pre_p_q;
  fa_pol_tokens_t base_q;

  assign held_next.tc = held_tokens(held_c_q, pick_c_q.write);
  assign held_next.tp = held_tokens(held_p_q, pick_p_q.write);

  always_comb begin
    if (forward2_i) begin
      base = held_next;
    end else if (forward3_i) begin
      base = copy_q;
    end else if (forward4_i) begin
      base = copy2_q;
    end else begin
      base = rdata_i;
    end
  end

  always_ff @(posedge clk_i) begin
    loop_pre_c_q <= pre_c_q;
    loop_pre_p_q <= pre_p_q;
    base_q       <= base;
  end

  // Loop stage: decide the color and the outcome of each bucket
  // The operation just ahead leaves its outcome and its operands in registers, and its tokens
  // are added up only in the write stage. The tokens it can leave are tested here from those
  // registers, so the loop closes through the carry logic and a few gates, not through an
  // adder.
  fa_pol_tokens_t loop_tokens;
  carries_t       carries_c;
  carries_t       carries_p;
  logic           full_c;
  logic           full_p;
  logic           covers_c;
  logic           covers_p;
  fa_color_e      color;
  held_t          held_c;
  held_t          held_p;

  assign loop_tokens = forward1_i ? held_next : base_q;
  assign carries_c = forward1_i ? held_carries(
      held_c_q,
      pick_c_q.test,
      loop_pre_c_q.refill_minus_burst,
      loop_pre_c_q.refill_minus_len,
      loop_pre_c_q.refill[TokenFracW-1:0]
  ) : token_carries(
      base_q.tc,
      loop_pre_c_q.refill_minus_burst,
      loop_pre_c_q.refill_minus_len,
      loop_pre_c_q.refill[TokenFracW-1:0]
  );
  assign carries_p = forward1_i ? held_carries(
      held_p_q,
      pick_p_q.test,
      loop_pre_p_q.refill_minus_burst,
      loop_pre_p_q.refill_minus_len,
      loop_pre_p_q.refill[TokenFracW-1:0]
  ) : token_carries(
      base_q.tp,
      loop_pre_p_q.refill_minus_burst,
      loop_pre_p_q.refill_minus_len,
      loop_pre_p_q.refill[TokenFracW-1:0]
  );

  assign full_c = loop_pre_c_q.refill_covers_burst || carries_c.over_burst;
  assign full_p = loop_pre_p_q.refill_covers_burst || carries_p.over_burst;
  assign covers_c = full_c ? loop_pre_c_q.burst_covers_len :
      loop_pre_c_q.refill_covers_len || carries_c.after_len;
  assign covers_p = full_p ? loop_pre_p_q.burst_covers_len :
      loop_pre_p_q.refill_covers_len || carries_p.after_len;

  always_comb begin
    color = COLOR_NONE;
    if (meter_i) begin
      if (pre_red_i || !covers_p) begin
        color = COLOR_RED;
      end else if (pre_yellow_i || !covers_c) begin
        color = COLOR_YELLOW;
      end else begin
        color = COLOR_GREEN;
      end
    end
  end

  assign held_c = '{
          tokens: loop_tokens.tc,
          refill: loop_pre_c_q.refill,
          refill_minus_len: loop_pre_c_q.refill_minus_len,
          burst: loop_pre_c_q.burst,
          burst_minus_len: loop_pre_c_q.burst_minus_len
      };
  assign held_p = '{
          tokens: loop_tokens.tp,
          refill: loop_pre_p_q.refill,
          refill_minus_len: loop_pre_p_q.refill_minus_len,
          burst: loop_pre_p_q.burst,
          burst_minus_len: loop_pre_p_q.burst_minus_len
      };

  assign color_o = color;
  assign tokens_o = loop_tokens;

  // Write stage: hold the outcome, add up the tokens and keep copies for distances 3 and 4
  // The first copy also feeds the RAM, whose write is a stage later so that the adders do not
  // drive the write pins of every macro row.
  always_ff @(posedge clk_i) begin
    held_c_q <= held_c;
    held_p_q <= held_p;
    pick_c_q <= make_pick(full_c, color == COLOR_GREEN, !loop_pre_c_q.refill_covers_len);
    pick_p_q <= make_pick(
        full_p, color inside {COLOR_GREEN, COLOR_YELLOW}, !loop_pre_p_q.refill_covers_len
    );
    copy_q <= held_next;
    copy2_q <= copy_q;
  end

  assign next_o  = held_next;
  assign wdata_o = copy_q;

  // Invariants
`ifndef SYNTHESIS
  logic      write_valid_q;
  fa_color_e write_color_q;
  tokens_t   write_burst_c;
  tokens_t   write_burst_p;
  logic      write_kept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
      write_color_q <= COLOR_NONE;
    end else begin
      write_valid_q <= valid_i;
      write_color_q <= color;
    end
  end

  assign write_burst_c = {held_c_q.burst, {TokenFracW{1'b0}}};
  assign write_burst_p = {held_p_q.burst, {TokenFracW{1'b0}}};
  assign write_kept = next_o.tc >= held_c_q.tokens && next_o.tp >= held_p_q.tokens;
`endif

  `FA_ASSERT(TokensWithinBurst,
             write_valid_q |-> next_o.tc <= write_burst_c && next_o.tp <= write_burst_p, clk_i,
             rst_ni)
  `FA_ASSERT(ColorOnlyForMeter, color_o != COLOR_NONE |-> valid_i && meter_i, clk_i, rst_ni)
  `FA_ASSERT(RedChargesNothing, write_valid_q && write_color_q == COLOR_RED |-> write_kept, clk_i,
             rst_ni)
  `FA_ASSERT_KNOWN(ForwardKnown, forward1_i, clk_i, rst_ni)

endmodule
