// Policer unit

`include "fa_assert.svh"

module fa_policer
  import fa_pkg::*;
#(
    parameter int unsigned NumMeters = NumPolicers
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           req_valid_i,
    input  fa_pol_req_t    req_i,
    input  fa_pol_cfg_t    wdata_i,
    output fa_color_e      color_o,
    output logic           rd_valid_o,
    output fa_pol_tokens_t rdata_o
);

  localparam int unsigned RefillW = TokenW + 1;
  localparam int unsigned HalfTimeW = TimeW / 2;
  localparam int unsigned PieceW = 16;
  localparam int unsigned NumPieces = TimeW / PieceW;
  localparam int unsigned NumDscp = 1 << DscpW;
  localparam int unsigned NumPcp = 1 << PcpW;
  localparam int unsigned CfgW = $bits(fa_pol_cfg_t);
  localparam int unsigned Window = 4;
  localparam int unsigned MeterIdxW = (NumMeters > 1) ? $clog2(NumMeters) : 1;

  // The low index bits select a meter, so the size must be a power of two
  if (NumMeters > NumPolicers || (NumMeters & (NumMeters - 1)) != 0) begin : g_bad_size
    $error("fa_policer: NumMeters must be a power of two up to NumPolicers");
  end

  // Item carried from P3 to P8
  typedef struct packed {
    fa_pol_op_e           op;
    logic [MeterIdxW-1:0] index;
    logic [FrameLenW-1:0] frame_len;
    fa_color_e            precolor;
    logic                 aware;
    logic [BurstW-1:0]    cbs;
    logic [BurstW-1:0]    pbs;
  } item_t;

  // Item carried from P9 on
  typedef struct packed {
    fa_pol_op_e           op;
    logic [MeterIdxW-1:0] index;
    fa_color_e            precolor;
    logic                 aware;
  } loop_item_t;

  function automatic logic uses_state(fa_pol_op_e op);
    return op != POL_MAP;
  endfunction

  function automatic logic writes_state(fa_pol_op_e op);
    return op inside {POL_METER, POL_WRITE, POL_CLEAR};
  endfunction

  function automatic logic needs_tokens(fa_pol_op_e op);
    return op inside {POL_METER, POL_READ};
  endfunction

  function automatic logic is_fill(fa_pol_op_e op);
    return op inside {POL_WRITE, POL_CLEAR};
  endfunction

  // Count the free-running time in two halves
  // The carry into the high half is registered a cycle early, when the low half is one below
  // all ones, so no carry runs through all 64 bits.
  logic [HalfTimeW-1:0] time_low_q;
  logic [HalfTimeW-1:0] time_high_q;
  logic                 time_wrap_q;
  logic [    TimeW-1:0] time_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_low_q  <= '0;
      time_high_q <= '0;
      time_wrap_q <= 1'b0;
    end else begin
      time_low_q  <= time_low_q + 1'b1;
      time_wrap_q <= time_low_q == {{(HalfTimeW - 1) {1'b1}}, 1'b0};
      if (time_wrap_q) begin
        time_high_q <= time_high_q + 1'b1;
      end
    end
  end

  assign time_now = {time_high_q, time_low_q};

  // P0: register the request, read or write the DSCP or PCP map
  // The RAM addresses come from registers of their own, each loaded only for its own RAM, so
  // the request select does not drive the macro pins.
  typedef struct packed {
    fa_pol_op_e           op;
    logic [MeterIdxW-1:0] index;
    logic [FrameLenW-1:0] frame_len;
    fa_color_e            precolor;
  } req_item_t;

  fa_color_e                 dscp_map_q     [NumDscp];
  fa_color_e                 pcp_map_q      [NumPcp];
  logic      [     PcpW-1:0] req_pcp;
  fa_color_e                 req_precolor;
  logic                      p1_valid_q;
  req_item_t                 p1_req_q;
  logic                      p1_cfg_re_q;
  logic                      p1_cfg_we_q;
  logic                      p1_last_re_q;
  logic      [MeterIdxW-1:0] p1_cfg_addr_q;
  logic      [MeterIdxW-1:0] p1_last_addr_q;
  logic                      cfg_access;
  logic                      read_access;
  logic      [MeterIdxW-1:0] req_meter;

  assign cfg_access  = req_valid_i && uses_state(req_i.op);
  assign read_access = req_valid_i && needs_tokens(req_i.op);
  assign req_meter   = req_i.index[MeterIdxW-1:0];

  // A MAC key and a PCP map write carry the PCP in the low DSCP bits
  assign req_pcp = req_i.dscp[PcpW-1:0];
  assign req_precolor = req_i.pcp_map ? pcp_map_q[req_pcp] : dscp_map_q[req_i.dscp];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < NumDscp; i++) begin
        dscp_map_q[i] <= COLOR_NONE;
      end
    end else if (req_valid_i && req_i.op == POL_MAP && !req_i.pcp_map) begin
      dscp_map_q[req_i.dscp] <= req_i.color;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < NumPcp; i++) begin
        pcp_map_q[i] <= COLOR_NONE;
      end
    end else if (req_valid_i && req_i.op == POL_MAP && req_i.pcp_map) begin
      pcp_map_q[req_pcp] <= req_i.color;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q   <= 1'b0;
      p1_req_q     <= '0;
      p1_cfg_re_q  <= 1'b0;
      p1_cfg_we_q  <= 1'b0;
      p1_last_re_q <= 1'b0;
    end else begin
      p1_valid_q <= req_valid_i;
      p1_req_q <= '{
          op: req_i.op,
          index: req_meter,
          frame_len: req_i.frame_len,
          precolor: req_precolor
      };
      p1_cfg_re_q <= read_access;
      p1_cfg_we_q <= req_valid_i && is_fill(req_i.op);
      p1_last_re_q <= read_access;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cfg_access) begin
      p1_cfg_addr_q <= req_meter;
    end
    if (read_access) begin
      p1_last_addr_q <= req_meter;
    end
  end

  // P1: read the setup and last-update RAMs, write the setup
  // A policer write stores its configuration in the stage where later operations read it, so
  // the configuration RAM needs no forwarding. The write takes its data from the bus here, in
  // the last cycle of the settle window.
  fa_pol_cfg_t             cfg_wdata;
  fa_pol_cfg_t             cfg_rdata;
  logic        [TimeW-1:0] last_rdata;

  assign cfg_wdata = p1_req_q.op == POL_WRITE ? wdata_i : '0;

  fa_ram_1r1w #(
      .Depth(NumMeters),
      .Width(CfgW)
  ) u_cfg_ram (
      .clk_i  (clk_i),
      .re_i   (p1_cfg_re_q),
      .raddr_i(p1_cfg_addr_q),
      .rdata_o(cfg_rdata),
      .we_i   (p1_cfg_we_q),
      .waddr_i(p1_cfg_addr_q),
      .wdata_i(cfg_wdata)
  );

  logic        p2_valid_q;
  req_item_t   p2_req_q;
  fa_pol_cfg_t p2_fill_cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_valid_q <= 1'b0;
      p2_req_q   <= '0;
    end else begin
      p2_valid_q <= p1_valid_q;
      p2_req_q   <= p1_req_q;
    end
  end

  always_ff @(posedge clk_i) begin
    p2_fill_cfg_q <= cfg_wdata;
  end

  // P2: sample the time, subtract the last update in 16-bit pieces, take the configuration
  logic                                    p2_state;
  fa_pol_cfg_t                             p2_cfg;
  logic        [NumPieces-1:0][PieceW-1:0] p2_diff;
  logic        [NumPieces-2:0]             p2_borrow;

  assign p2_state = p2_valid_q && uses_state(p2_req_q.op);
  assign p2_cfg   = needs_tokens(p2_req_q.op) ? cfg_rdata : p2_fill_cfg_q;

  always_comb begin
    for (int i = 0; i < NumPieces - 1; i++) begin
      {p2_borrow[i], p2_diff[i]} = {1'b0, time_now[i*PieceW+:PieceW]} -
          {1'b0, last_rdata[i*PieceW+:PieceW]};
    end
    p2_diff[NumPieces-1] = time_now[TimeW-1-:PieceW] - last_rdata[TimeW-1-:PieceW];
  end

  logic                              p3_valid_q;
  item_t                             p3_item_q;
  logic  [    RateW-1:0]             p3_cir_q;
  logic  [    RateW-1:0]             p3_pir_q;
  logic  [    TimeW-1:0]             p3_time_q;
  logic  [NumPieces-1:0][PieceW-1:0] p3_diff_q;
  logic  [NumPieces-2:0]             p3_borrow_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p3_valid_q <= 1'b0;
    end else begin
      p3_valid_q <= p2_state;
    end
  end

  always_ff @(posedge clk_i) begin
    p3_item_q <= '{
        op: p2_req_q.op,
        index: p2_req_q.index,
        frame_len: p2_req_q.op == POL_METER ? p2_req_q.frame_len : '0,
        precolor: p2_req_q.precolor,
        aware: p2_cfg.aware,
        cbs: p2_cfg.cbs,
        pbs: p2_cfg.pbs
    };
    p3_cir_q <= p2_cfg.cir;
    p3_pir_q <= p2_cfg.pir;
    p3_time_q <= time_now;
    p3_diff_q <= p2_diff;
    p3_borrow_q <= p2_borrow;
  end

  // P3: store the new last update, join the pieces and clamp the elapsed time at 2^32-1
  // The last update is written here, long before the tokens, so that it is stale only for the
  // two operations behind, which are forwarded. A policer read changes nothing. The
  // difference fits 32 bits when the high half, after its own inner borrow, equals the borrow
  // out of the low half, which takes only compares and one 16-bit decrement.
  logic             p3_write;
  logic             p3_low_borrow;
  logic             p3_fits;
  logic [RateW-1:0] p3_elapsed;

  assign p3_write = p3_valid_q && writes_state(p3_item_q.op);

  fa_ram_1r1w #(
      .Depth(NumMeters),
      .Width(TimeW)
  ) u_last_ram (
      .clk_i  (clk_i),
      .re_i   (p1_last_re_q),
      .raddr_i(p1_last_addr_q),
      .rdata_o(last_rdata),
      .we_i   (p3_write),
      .waddr_i(p3_item_q.index),
      .wdata_i(p3_time_q)
  );

  assign p3_low_borrow = p3_borrow_q[1] || (p3_diff_q[1] == '0 && p3_borrow_q[0]);
  assign p3_fits = p3_diff_q[3] == PieceW'(p3_borrow_q[2]) &&
      p3_diff_q[2] == PieceW'(p3_low_borrow);
  assign p3_elapsed = p3_fits ? {p3_diff_q[1] - PieceW'(p3_borrow_q[0]), p3_diff_q[0]} : '1;

  // P3 to P8: compute the refill of each bucket
  logic [ Window-1:0] p7_refill_forward;
  logic               p7_fill;
  logic [ Window-1:0] p8_forward_q;
  logic [RefillW-1:0] p8_refill_c;
  logic [RefillW-1:0] p8_refill_p;

  fa_policer_refill u_refill_c (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rate_i   (p3_cir_q),
      .elapsed_i(p3_elapsed),
      .forward_i(p7_refill_forward),
      .fill_i   (p7_fill),
      .refill_o (p8_refill_c)
  );

  fa_policer_refill u_refill_p (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rate_i   (p3_pir_q),
      .elapsed_i(p3_elapsed),
      .forward_i(p7_refill_forward),
      .fill_i   (p7_fill),
      .refill_o (p8_refill_p)
  );

  // Carry the item along the refill
  logic                       p4_valid_q;
  logic                       p5_valid_q;
  logic                       p6_valid_q;
  logic                       p7_valid_q;
  logic                       p8_valid_q;
  logic                       p9_valid_q;
  logic                       p10_valid_q;
  item_t                      p4_item_q;
  item_t                      p5_item_q;
  item_t                      p6_item_q;
  item_t                      p7_item_q;
  item_t                      p8_item_q;
  loop_item_t                 p9_item_q;
  loop_item_t                 p10_item_q;
  logic                       p11_we_q;
  logic       [MeterIdxW-1:0] p11_waddr_q;
  logic                       p12_we_q;
  logic       [MeterIdxW-1:0] p12_waddr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p4_valid_q  <= 1'b0;
      p5_valid_q  <= 1'b0;
      p6_valid_q  <= 1'b0;
      p7_valid_q  <= 1'b0;
      p8_valid_q  <= 1'b0;
      p9_valid_q  <= 1'b0;
      p10_valid_q <= 1'b0;
      p4_item_q   <= '0;
      p5_item_q   <= '0;
      p6_item_q   <= '0;
      p7_item_q   <= '0;
      p8_item_q   <= '0;
      p9_item_q   <= '0;
      p10_item_q  <= '0;
    end else begin
      p4_valid_q <= p3_valid_q;
      p5_valid_q <= p4_valid_q;
      p6_valid_q <= p5_valid_q;
      p7_valid_q <= p6_valid_q;
      p8_valid_q <= p7_valid_q;
      p9_valid_q <= p8_valid_q;
      p10_valid_q <= p9_valid_q;
      p4_item_q <= p3_item_q;
      p5_item_q <= p4_item_q;
      p6_item_q <= p5_item_q;
      p7_item_q <= p6_item_q;
      p8_item_q <= p7_item_q;
      p9_item_q <= '{
          op: p8_item_q.op,
          index: p8_item_q.index,
          precolor: p8_item_q.precolor,
          aware: p8_item_q.aware
      };
      p10_item_q <= p9_item_q;
    end
  end

  // P7: find the nearest operation ahead on the same policer, at distance 1 to 4
  // Those have not written their tokens when this one reads them in P8. Their last update is
  // exactly the distance behind, so the refill, which is picked in this stage, is that multiple
  // of the rate.
  logic [Window-1:0] p7_same;
  logic [Window-1:0] p7_forward;

  function automatic logic same_writer(logic valid, fa_pol_op_e op, logic [MeterIdxW-1:0] index,
                                       logic [MeterIdxW-1:0] own_index);
    return valid && writes_state(op) && index == own_index;
  endfunction

  assign p7_same[0] = same_writer(p8_valid_q, p8_item_q.op, p8_item_q.index, p7_item_q.index);
  assign p7_same[1] = same_writer(p9_valid_q, p9_item_q.op, p9_item_q.index, p7_item_q.index);
  assign p7_same[2] = same_writer(p10_valid_q, p10_item_q.op, p10_item_q.index, p7_item_q.index);
  assign p7_same[3] = p11_we_q && p11_waddr_q == p7_item_q.index;

  always_comb begin
    p7_forward = '0;
    for (int d = Window - 1; d >= 0; d--) begin
      if (p7_same[d]) begin
        p7_forward = '0;
        p7_forward[d] = 1'b1;
      end
    end
  end

  assign p7_refill_forward = p7_valid_q ? p7_forward : '0;
  assign p7_fill = is_fill(p7_item_q.op);

  logic [Window-1:0] p9_forward_q;
  logic [Window-1:0] p10_forward_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p8_forward_q  <= '0;
      p9_forward_q  <= '0;
      p10_forward_q <= '0;
    end else begin
      p8_forward_q  <= p7_refill_forward;
      p9_forward_q  <= p8_forward_q;
      p10_forward_q <= p9_forward_q;
    end
  end

  // P8: read the tokens
  // P12 writes the tokens from a register, so the window is the four stages P9 to P12. The
  // read address has a register of its own, loaded only for reads, so that the macro pins do not
  // load the index that the forwarding compares use.
  logic                           p8_token_re_q;
  logic           [MeterIdxW-1:0] p8_token_addr_q;
  fa_pol_tokens_t                 p11_next;
  fa_pol_tokens_t                 p11_wdata;
  fa_pol_tokens_t                 token_rdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p8_token_re_q <= 1'b0;
    end else begin
      p8_token_re_q <= p7_valid_q && needs_tokens(p7_item_q.op);
    end
  end

  always_ff @(posedge clk_i) begin
    if (p7_valid_q && needs_tokens(p7_item_q.op)) begin
      p8_token_addr_q <= p7_item_q.index;
    end
  end

  fa_ram_1r1w #(
      .Depth(NumMeters),
      .Width($bits(fa_pol_tokens_t))
  ) u_token_ram (
      .clk_i  (clk_i),
      .re_i   (p8_token_re_q),
      .raddr_i(p8_token_addr_q),
      .rdata_o(token_rdata),
      .we_i   (p12_we_q),
      .waddr_i(p12_waddr_q),
      .wdata_i(p11_wdata)
  );

  // P8 to P11: precompute, test the base tokens, close the loop and form the new tokens
  logic           p10_meter;
  logic           p10_pre_red;
  logic           p10_pre_yellow;
  fa_color_e      p10_color;
  fa_pol_tokens_t p10_tokens;

  assign p10_meter = p10_valid_q && p10_item_q.op == POL_METER;
  assign p10_pre_red = p10_item_q.aware && p10_item_q.precolor == COLOR_RED;
  assign p10_pre_yellow = p10_item_q.aware && p10_item_q.precolor == COLOR_YELLOW;

  fa_policer_loop u_loop (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .refill_c_i  (p8_refill_c),
      .refill_p_i  (p8_refill_p),
      .cbs_i       (p8_item_q.cbs),
      .pbs_i       (p8_item_q.pbs),
      .frame_len_i (p8_item_q.frame_len),
      .rdata_i     (token_rdata),
      .forward2_i  (p9_forward_q[1]),
      .forward3_i  (p9_forward_q[2]),
      .forward4_i  (p9_forward_q[3]),
      .valid_i     (p10_valid_q),
      .meter_i     (p10_meter),
      .pre_red_i   (p10_pre_red),
      .pre_yellow_i(p10_pre_yellow),
      .forward1_i  (p10_forward_q[0]),
      .color_o     (p10_color),
      .tokens_o    (p10_tokens),
      .next_o      (p11_next),
      .wdata_o     (p11_wdata)
  );

  // P11: return the results and write the tokens
  fa_color_e p11_color_q;
  logic      p11_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p11_color_q <= COLOR_NONE;
      p11_read_q  <= 1'b0;
      p11_we_q    <= 1'b0;
      p12_we_q    <= 1'b0;
    end else begin
      p11_color_q <= p10_color;
      p11_read_q  <= p10_valid_q && p10_item_q.op == POL_READ;
      p11_we_q    <= p10_valid_q && writes_state(p10_item_q.op);
      p12_we_q    <= p11_we_q;
    end
  end

  always_ff @(posedge clk_i) begin
    p11_waddr_q <= p10_item_q.index;
    p12_waddr_q <= p11_waddr_q;
  end

  assign color_o = p11_color_q;
  assign rd_valid_o = p11_read_q;
  assign rdata_o = p11_next;

  // Invariants
`ifndef SYNTHESIS
  // Follow the map choice to the stage that knows the mode, for the cover point
  logic p1_pcp_q;
  logic p2_pcp_q;
  logic p3_pcp_q;
  logic p3_aware_pcp;

  always_ff @(posedge clk_i) begin
    p1_pcp_q <= req_i.pcp_map;
    p2_pcp_q <= p1_pcp_q;
    p3_pcp_q <= p2_pcp_q;
  end

  assign p3_aware_pcp = p3_valid_q && p3_item_q.op == POL_METER && p3_item_q.aware && p3_pcp_q;

  // Keep the tokens and time last written for each policer
  fa_pol_tokens_t                 shadow_tokens_q[NumMeters];
  logic           [    TimeW-1:0] shadow_time_q  [NumMeters];
  logic           [NumMeters-1:0] shadow_known_q;
  logic           [    TimeW-1:0] p4_gap_q;
  logic           [    TimeW-1:0] p5_gap_q;
  logic           [    TimeW-1:0] p6_gap_q;
  logic           [    TimeW-1:0] p7_gap_q;
  logic           [    TimeW-1:0] p8_gap_q;
  logic                           p10_reads;
  logic                           p10_behind;
  logic                           p10_checked;
  fa_pol_tokens_t                 p10_expected;
  logic           [    TimeW-1:0] p8_distance;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_known_q <= '0;
    end else if (p11_we_q) begin
      shadow_known_q[p11_waddr_q] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p3_write) begin
      shadow_time_q[p3_item_q.index] <= p3_time_q;
    end
    if (p11_we_q) begin
      shadow_tokens_q[p11_waddr_q] <= p11_next;
    end
    p4_gap_q <= p3_time_q - shadow_time_q[p3_item_q.index];
    p5_gap_q <= p4_gap_q;
    p6_gap_q <= p5_gap_q;
    p7_gap_q <= p6_gap_q;
    p8_gap_q <= p7_gap_q;
  end

  assign p10_reads = p10_valid_q && needs_tokens(p10_item_q.op);
  assign p10_behind = p11_we_q && p11_waddr_q == p10_item_q.index;
  assign p10_checked = p10_reads && (p10_behind || shadow_known_q[p10_item_q.index]);
  assign p10_expected = p10_behind ? p11_next : shadow_tokens_q[p10_item_q.index];
  always_comb begin
    p8_distance = '0;
    for (int d = 0; d < Window; d++) begin
      if (p8_forward_q[d]) begin
        p8_distance = TimeW'(d + 1);
      end
    end
  end
`endif

  `FA_ASSERT(TokensNotStale, p10_checked |-> p10_tokens == p10_expected, clk_i, rst_ni)
  `FA_ASSERT(ForwardedElapsedIsDistance, p8_valid_q && |p8_forward_q |-> p8_gap_q == p8_distance,
             clk_i, rst_ni)
  `FA_ASSERT(ReadNotColored, !(p11_read_q && p11_color_q != COLOR_NONE), clk_i, rst_ni)
  `FA_ASSERT(ForwardOneHot, $onehot0(p8_forward_q), clk_i, rst_ni)
  `FA_ASSERT_KNOWN(ReqValidKnown, req_valid_i, clk_i, rst_ni)
  // Check only the fields that the operation reads. The frame length and the DSCP value come from
  // the slot's key field and are unknown until the first key, and a map write has no policer.
  `FA_ASSERT(ReqKnown,
             req_valid_i |-> !$isunknown(req_i.op) &&
             (req_i.op == POL_MAP || !$isunknown(req_i.index)) &&
             (req_i.op != POL_METER || !$isunknown(req_i.frame_len)) &&
             (!(req_i.op inside {POL_METER, POL_MAP}) || !$isunknown(req_i.dscp)) &&
             (req_i.op != POL_MAP || !$isunknown(req_i.color)), clk_i, rst_ni)
  `FA_ASSERT(WriteDataKnown, p1_valid_q && p1_req_q.op == POL_WRITE |-> !$isunknown(wdata_i),
             clk_i, rst_ni)
  `FA_ASSERT_KNOWN(ColorKnown, color_o, clk_i, rst_ni)
  `FA_ASSERT(ReadDataKnown, rd_valid_o |-> !$isunknown(rdata_o), clk_i, rst_ni)
  `FA_COVER(ForwardDistance1, p10_valid_q && p10_forward_q[0], clk_i, rst_ni)
  `FA_COVER(ForwardDistance2, p10_valid_q && p10_forward_q[1], clk_i, rst_ni)
  `FA_COVER(ForwardDistance3, p10_valid_q && p10_forward_q[2], clk_i, rst_ni)
  `FA_COVER(ForwardDistance4, p10_valid_q && p10_forward_q[3], clk_i, rst_ni)
  `FA_COVER(PcpMapWrite, req_valid_i && req_i.op == POL_MAP && req_i.pcp_map, clk_i, rst_ni)
  `FA_COVER(AwareMeterOnPcpMap, p3_aware_pcp, clk_i, rst_ni)
  `FA_ASSERT(PcpMapOnlyOnMeterOrMap,
             req_valid_i && req_i.pcp_map |-> req_i.op inside {POL_METER, POL_MAP}, clk_i, rst_ni)
  `FA_ASSERT(PcpMapKnown,
             req_valid_i && req_i.op inside {POL_METER, POL_MAP} |-> !$isunknown(req_i.pcp_map),
             clk_i, rst_ni)
  `FA_ASSERT(TimeWrapsLowHalf, time_wrap_q == &time_low_q, clk_i, rst_ni)
  `FA_COVER(ElapsedClamped, p3_valid_q && !p3_fits, clk_i, rst_ni)

endmodule
