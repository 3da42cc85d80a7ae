// Policer refill for one rate

`include "fa_assert.svh"

module fa_policer_refill
  import fa_pkg::*;
#(
    localparam int unsigned RefillW = TokenW + 1
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    // Stage A
    input  logic [  RateW-1:0] rate_i,
    input  logic [  RateW-1:0] elapsed_i,
    // Stage F
    input  logic [        2:0] forward_i,
    input  logic               fill_i,
    // Stage G
    output logic [RefillW-1:0] refill_o
);

  localparam int unsigned HalfW = RateW / 2;
  localparam int unsigned ProductW = 2 * RateW;
  localparam int unsigned MultipleW = RateW + 2;

  typedef logic [HalfW-1:0] half_t;
  typedef logic [RateW-1:0] part_t;

  // Stage A: register the operands
  logic [RateW-1:0] b_rate_q;
  logic [RateW-1:0] b_elapsed_q;

  always_ff @(posedge clk_i) begin
    b_rate_q    <= rate_i;
    b_elapsed_q <= elapsed_i;
  end

  // Stage B: form 16 by 4 partial products
  localparam int unsigned SliceW = 4;
  localparam int unsigned NumSlices = HalfW / SliceW;
  localparam int unsigned PieceW = HalfW + SliceW;

  typedef logic [PieceW-1:0] piece_t;

  half_t  rate_half   [2];
  half_t  elapsed_half[2];
  piece_t c_piece_q   [2][2][NumSlices];

  assign rate_half[0] = b_rate_q[HalfW-1:0];
  assign rate_half[1] = b_rate_q[RateW-1:HalfW];
  assign elapsed_half[0] = b_elapsed_q[HalfW-1:0];
  assign elapsed_half[1] = b_elapsed_q[RateW-1:HalfW];

  logic [RateW-1:0] c_rate_q;

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < 2; i++) begin
      for (int j = 0; j < 2; j++) begin
        for (int k = 0; k < NumSlices; k++) begin
          c_piece_q[i][j][k] <= PieceW'(rate_half[i]) * PieceW'(elapsed_half[j][k*SliceW+:SliceW]);
        end
      end
    end
    c_rate_q <= b_rate_q;
  end

  // Stage C: triple the rate in halves, for a forward from distance 3
  localparam int unsigned TripleHighW = MultipleW - HalfW;

  logic [        HalfW:0] triple_low;
  logic [TripleHighW-1:0] triple_high0;
  logic [TripleHighW-1:0] triple_high1;

  assign triple_low = {1'b0, c_rate_q[HalfW-1:0]} + {1'b0, c_rate_q[HalfW-2:0], 1'b0};
  assign triple_high0 = TripleHighW'(c_rate_q[RateW-1:HalfW]) +
      TripleHighW'(c_rate_q[RateW-1:HalfW-1]);
  assign triple_high1 = TripleHighW'(c_rate_q[RateW-1:HalfW]) +
      TripleHighW'(c_rate_q[RateW-1:HalfW-1]) + 1'b1;

  logic [        HalfW:0] d_triple_low_q;
  logic [TripleHighW-1:0] d_triple_high0_q;
  logic [TripleHighW-1:0] d_triple_high1_q;

  always_ff @(posedge clk_i) begin
    d_triple_low_q   <= triple_low;
    d_triple_high0_q <= triple_high0;
    d_triple_high1_q <= triple_high1;
  end

  // Stage C: join the pieces into four 16 by 16 products
  part_t             d_low_q;
  part_t             d_cross0_q;
  part_t             d_cross1_q;
  part_t             d_high_q;
  logic  [RateW-1:0] d_rate_q;

  function automatic part_t join_pieces(piece_t pieces[NumSlices]);
    part_t sum = '0;
    for (int k = 0; k < NumSlices; k++) begin
      sum = sum + (RateW'(pieces[k]) << (k * SliceW));
    end
    return sum;
  endfunction

  always_ff @(posedge clk_i) begin
    d_low_q <= join_pieces(c_piece_q[0][0]);
    d_cross0_q <= join_pieces(c_piece_q[0][1]);
    d_cross1_q <= join_pieces(c_piece_q[1][0]);
    d_high_q <= join_pieces(c_piece_q[1][1]);
    d_rate_q <= c_rate_q;
  end

  // Stage D: reduce the three terms at bit 16 to a sum and a carry word
  // The outer products do not overlap, so only bits 47:16 of the product need an add, and
  // splitting that add keeps every carry chain at 17 bits.
  part_t upper;
  part_t csa_sum;
  part_t csa_carry;

  assign upper = {d_high_q[HalfW-1:0], d_low_q[RateW-1:HalfW]};
  assign csa_sum = upper ^ d_cross0_q ^ d_cross1_q;
  assign csa_carry = (upper & d_cross0_q) | (upper & d_cross1_q) | (d_cross0_q & d_cross1_q);

  part_t                 e_sum_q;
  part_t                 e_carry_q;
  half_t                 e_low_q;
  logic                  e_top_q;
  logic  [    RateW-1:0] e_rate_q;
  logic  [MultipleW-1:0] e_triple_q;

  always_ff @(posedge clk_i) begin
    e_sum_q <= csa_sum;
    e_carry_q <= csa_carry;
    e_low_q <= d_low_q[HalfW-1:0];
    e_top_q <= |d_high_q[RateW-1:HalfW];
    e_rate_q <= d_rate_q;
    e_triple_q <= {
      d_triple_low_q[HalfW] ? d_triple_high1_q : d_triple_high0_q, d_triple_low_q[HalfW-1:0]
    };
  end

  // Stage E: add the low halves, and the high halves for both carries in
  logic [HalfW:0] low_sum;
  logic [HalfW:0] high_sum0;
  logic [HalfW:0] high_sum1;

  assign low_sum   = {1'b0, e_sum_q[HalfW-1:0]} + {1'b0, e_carry_q[HalfW-2:0], 1'b0};
  assign high_sum0 = {1'b0, e_sum_q[RateW-1:HalfW]} + {1'b0, e_carry_q[RateW-2:HalfW-1]};
  assign high_sum1 = {1'b0, e_sum_q[RateW-1:HalfW]} + {1'b0, e_carry_q[RateW-2:HalfW-1]} + 1'b1;

  logic  [      HalfW:0] f_low_q;
  logic  [      HalfW:0] f_high0_q;
  logic  [      HalfW:0] f_high1_q;
  half_t                 f_outer_low_q;
  logic                  f_over_q;
  logic  [    RateW-1:0] f_rate_q;
  logic  [MultipleW-1:0] f_triple_q;

  always_ff @(posedge clk_i) begin
    f_low_q       <= low_sum;
    f_high0_q     <= high_sum0;
    f_high1_q     <= high_sum1;
    f_outer_low_q <= e_low_q;
    f_over_q      <= e_top_q || e_carry_q[RateW-1];
    f_rate_q      <= e_rate_q;
    f_triple_q    <= e_triple_q;
  end

  // Stage F: pick the high half, or take a multiple of the rate for a forwarded operation
  // The refill saturates at 2^48, which fills any bucket.
  logic [MultipleW-1:0] multiple;
  logic [      HalfW:0] high;
  logic                 forwarded;
  logic                 saturate;
  logic [  RefillW-1:0] refill;

  assign forwarded = |forward_i;
  assign high = f_low_q[HalfW] ? f_high1_q : f_high0_q;

  always_comb begin
    if (forward_i[0]) begin
      multiple = MultipleW'(f_rate_q);
    end else if (forward_i[1]) begin
      multiple = MultipleW'({f_rate_q, 1'b0});
    end else begin
      multiple = f_triple_q;
    end
  end

  assign saturate = fill_i || (!forwarded && (f_over_q || high[HalfW]));

  always_comb begin
    if (saturate) begin
      refill = {1'b1, {TokenW{1'b0}}};
    end else if (forwarded) begin
      refill = RefillW'(multiple);
    end else begin
      refill = {1'b0, high[HalfW-1:0], f_low_q[HalfW-1:0], f_outer_low_q};
    end
  end

  logic [RefillW-1:0] g_refill_q;

  always_ff @(posedge clk_i) begin
    g_refill_q <= refill;
  end

  assign refill_o = g_refill_q;

  // Invariants
`ifndef SYNTHESIS
  logic [ProductW-1:0] c_exact_q;
  logic [ProductW-1:0] d_exact_q;
  logic [ProductW-1:0] e_exact_q;
  logic [ProductW-1:0] f_exact_q;

  always_ff @(posedge clk_i) begin
    c_exact_q <= ProductW'(b_rate_q) * ProductW'(b_elapsed_q);
    d_exact_q <= c_exact_q;
    e_exact_q <= d_exact_q;
    f_exact_q <= e_exact_q;
  end
`endif

  `FA_ASSERT(ForwardOneDistance, $onehot0(forward_i), clk_i, rst_ni)
  `FA_ASSERT(
      ProductExact,
      !forwarded && !fill_i && f_exact_q < (ProductW'(1) << TokenW) |-> refill == RefillW'(f_exact_q),
      clk_i, rst_ni)
  `FA_ASSERT(ProductSaturates,
             !forwarded && !fill_i && f_exact_q >= (ProductW'(1) << TokenW) |-> refill[TokenW],
             clk_i, rst_ni)
  `FA_COVER(RefillSaturated, !forwarded && !fill_i && saturate, clk_i, rst_ni)

endmodule
