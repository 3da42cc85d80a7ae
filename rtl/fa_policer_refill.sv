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
    // Stage E
    input  logic [        3:0] forward_i,
    input  logic               fill_i,
    // Stage F
    output logic [RefillW-1:0] refill_o
);

  localparam int unsigned HalfW = RateW / 2;
  localparam int unsigned ProductW = 2 * RateW;
  localparam int unsigned ChunkW = 16;
  localparam int unsigned NumChunks = ProductW / ChunkW;
  localparam int unsigned MultipleW = RateW + 2;
  localparam int unsigned TripleHighW = MultipleW - HalfW;
  localparam int unsigned NumLevels = 8;

  typedef logic [ProductW-1:0] row_t;
  typedef logic [ChunkW:0] chunk_t;

  // Reduce the partial product rows to a sum and a carry row with 3:2 compressors
  // The tree is written out bit-wise, so synthesis keeps its depth of eight full adders and
  // does not fold it into a ripple array.
  function automatic row_t [1:0] reduce_rows(row_t rows_in[RateW]);
    row_t        rows  [RateW];
    row_t        a;
    row_t        b;
    row_t        c;
    int unsigned count;
    int unsigned next;
    rows  = rows_in;
    count = RateW;
    for (int level = 0; level < NumLevels; level++) begin
      next = 0;
      for (int i = 0; i < RateW; i += 3) begin
        if (i + 2 < count) begin
          a = rows[i];
          b = rows[i+1];
          c = rows[i+2];
          rows[next] = a ^ b ^ c;
          rows[next+1] = ((a & b) | (a & c) | (b & c)) << 1;
          next += 2;
        end else begin
          for (int j = i; j < i + 3; j++) begin
            if (j < count) begin
              rows[next] = rows[j];
              next += 1;
            end
          end
        end
      end
      count = next;
    end
    return {rows[1], rows[0]};
  endfunction

  // Stage A: register the operands
  logic [RateW-1:0] b_rate_q;
  logic [RateW-1:0] b_elapsed_q;

  always_ff @(posedge clk_i) begin
    b_rate_q    <= rate_i;
    b_elapsed_q <= elapsed_i;
  end

  // Stage B: form the partial products and reduce them to two rows
  row_t             partial   [RateW];
  row_t [      1:0] reduced;
  row_t             c_sum_q;
  row_t             c_carry_q;
  logic [RateW-1:0] c_rate_q;

  always_comb begin
    for (int j = 0; j < RateW; j++) begin
      for (int i = 0; i < ProductW; i++) begin
        partial[j][i] = 1'b0;
      end
      for (int i = 0; i < RateW; i++) begin
        partial[j][i+j] = b_rate_q[i] && b_elapsed_q[j];
      end
    end
  end

  assign reduced = reduce_rows(partial);

  always_ff @(posedge clk_i) begin
    c_sum_q   <= reduced[0];
    c_carry_q <= reduced[1];
    c_rate_q  <= b_rate_q;
  end

  // Stage C: add the two rows in 16-bit chunks, the upper chunks for both carries in
  chunk_t                   chunk_low;
  chunk_t                   chunk0       [1:NumChunks-1];
  chunk_t                   chunk1       [1:NumChunks-1];
  logic   [        HalfW:0] triple_low;
  logic   [TripleHighW-1:0] triple_high0;
  logic   [TripleHighW-1:0] triple_high1;

  assign chunk_low = {1'b0, c_sum_q[ChunkW-1:0]} + {1'b0, c_carry_q[ChunkW-1:0]};

  always_comb begin
    for (int k = 1; k < NumChunks; k++) begin
      chunk0[k] = {1'b0, c_sum_q[k*ChunkW+:ChunkW]} + {1'b0, c_carry_q[k*ChunkW+:ChunkW]};
      chunk1[k] = {1'b0, c_sum_q[k*ChunkW+:ChunkW]} + {1'b0, c_carry_q[k*ChunkW+:ChunkW]} + 1'b1;
    end
  end

  // Triple the rate in halves, for a forward from distance 3
  assign triple_low = {1'b0, c_rate_q[HalfW-1:0]} + {1'b0, c_rate_q[HalfW-2:0], 1'b0};
  assign triple_high0 = TripleHighW'(c_rate_q[RateW-1:HalfW]) +
      TripleHighW'(c_rate_q[RateW-1:HalfW-1]);
  assign triple_high1 = TripleHighW'(c_rate_q[RateW-1:HalfW]) +
      TripleHighW'(c_rate_q[RateW-1:HalfW-1]) + 1'b1;

  chunk_t                   d_low_q;
  chunk_t                   d_chunk0_q       [1:NumChunks-1];
  chunk_t                   d_chunk1_q       [1:NumChunks-1];
  logic   [      RateW-1:0] d_rate_q;
  logic   [        HalfW:0] d_triple_low_q;
  logic   [TripleHighW-1:0] d_triple_high0_q;
  logic   [TripleHighW-1:0] d_triple_high1_q;

  always_ff @(posedge clk_i) begin
    d_low_q          <= chunk_low;
    d_chunk0_q       <= chunk0;
    d_chunk1_q       <= chunk1;
    d_rate_q         <= c_rate_q;
    d_triple_low_q   <= triple_low;
    d_triple_high0_q <= triple_high0;
    d_triple_high1_q <= triple_high1;
  end

  // Stage D: pass the carry up through the chunks
  // Only bits 47:0 are kept. Any bit above them saturates the refill, which fills any bucket.
  logic [ ProductW-1:0] product;
  logic [   TokenW-1:0] e_product_q;
  logic                 e_over_q;
  logic [    RateW-1:0] e_rate_q;
  logic [MultipleW-1:0] e_triple_q;

  always_comb begin
    logic carry;
    carry = d_low_q[ChunkW];
    product[ChunkW-1:0] = d_low_q[ChunkW-1:0];
    for (int k = 1; k < NumChunks; k++) begin
      if (carry) begin
        product[k*ChunkW+:ChunkW] = d_chunk1_q[k][ChunkW-1:0];
        carry = d_chunk1_q[k][ChunkW];
      end else begin
        product[k*ChunkW+:ChunkW] = d_chunk0_q[k][ChunkW-1:0];
        carry = d_chunk0_q[k][ChunkW];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    e_product_q <= product[TokenW-1:0];
    e_over_q <= |product[ProductW-1:TokenW];
    e_rate_q <= d_rate_q;
    e_triple_q <= {
      d_triple_low_q[HalfW] ? d_triple_high1_q : d_triple_high0_q, d_triple_low_q[HalfW-1:0]
    };
  end

  // Stage E: take the product, or a multiple of the rate for a forwarded operation
  // The refill saturates at 2^48, which fills any bucket.
  logic [MultipleW-1:0] multiple;
  logic                 forwarded;
  logic                 saturate;
  logic [  RefillW-1:0] refill;

  assign forwarded = |forward_i;

  always_comb begin
    if (forward_i[0]) begin
      multiple = MultipleW'(e_rate_q);
    end else if (forward_i[1]) begin
      multiple = MultipleW'({e_rate_q, 1'b0});
    end else if (forward_i[2]) begin
      multiple = e_triple_q;
    end else begin
      multiple = {e_rate_q, 2'b00};
    end
  end

  assign saturate = fill_i || (!forwarded && e_over_q);

  always_comb begin
    if (saturate) begin
      refill = {1'b1, {TokenW{1'b0}}};
    end else if (forwarded) begin
      refill = RefillW'(multiple);
    end else begin
      refill = {1'b0, e_product_q};
    end
  end

  logic [RefillW-1:0] f_refill_q;

  always_ff @(posedge clk_i) begin
    f_refill_q <= refill;
  end

  assign refill_o = f_refill_q;

  // Invariants
`ifndef SYNTHESIS
  logic [ProductW-1:0] c_exact_q;
  logic [ProductW-1:0] d_exact_q;
  logic [ProductW-1:0] e_exact_q;

  always_ff @(posedge clk_i) begin
    c_exact_q <= ProductW'(b_rate_q) * ProductW'(b_elapsed_q);
    d_exact_q <= c_exact_q;
    e_exact_q <= d_exact_q;
  end
`endif

  `FA_ASSERT(ForwardOneDistance, $onehot0(forward_i), clk_i, rst_ni)
  `FA_ASSERT(RowsAddUp, !$isunknown(c_exact_q) |-> c_sum_q + c_carry_q == c_exact_q, clk_i, rst_ni)
  `FA_ASSERT(
      ProductExact,
      !forwarded && !fill_i && e_exact_q < (ProductW'(1) << TokenW) |-> refill == RefillW'(e_exact_q),
      clk_i, rst_ni)
  `FA_ASSERT(ProductSaturates,
             !forwarded && !fill_i && e_exact_q >= (ProductW'(1) << TokenW) |-> refill[TokenW],
             clk_i, rst_ni)
  `FA_COVER(RefillSaturated, !forwarded && !fill_i && saturate, clk_i, rst_ni)

endmodule
