// Policer unit testbench

module tb_policer
  import fa_pkg::*;
#(
    parameter int unsigned NumMeters = NumPolicers
);

  localparam int unsigned ResultDelay = 11;
  localparam int unsigned Slots = 16;
  localparam int unsigned RandomCycles = 200000;
  localparam logic [63:0] ElapsedMax = 64'hFFFF_FFFF;
  localparam int unsigned FracW = 24;

  // Expected outputs of one cycle
  typedef struct {
    fa_color_e   color;
    bit          rd_valid;
    logic [47:0] tc;
    logic [47:0] tp;
  } expect_t;

  logic           clk;
  logic           rst_n;
  logic           req_valid;
  fa_pol_req_t    req;
  fa_pol_cfg_t    wdata;
  fa_color_e      color;
  logic           rd_valid;
  fa_pol_tokens_t rdata;

  fa_policer #(
      .NumMeters(NumMeters)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_valid_i(req_valid),
      .req_i      (req),
      .wdata_i    (wdata),
      .color_o    (color),
      .rd_valid_o (rd_valid),
      .rdata_o    (rdata)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Reference state, in plain wide integers
  fa_pol_cfg_t        ref_cfg          [NumMeters];
  logic        [47:0] ref_tc           [NumMeters];
  logic        [47:0] ref_tp           [NumMeters];
  logic        [63:0] ref_last         [NumMeters];
  logic        [ 1:0] ref_map          [       64];

  expect_t            expected         [    Slots];
  logic        [63:0] now;
  int unsigned        cycle;
  int unsigned        errors;
  int unsigned        colors_seen      [        4];
  int unsigned        reads_checked;
  int unsigned        last_write_cycle;
  bit                 check_time;

  // Refill one policer to time t as the specification writes it
  function automatic void refresh(int unsigned i, logic [63:0] t, output logic [47:0] tc,
                                  output logic [47:0] tp);
    logic [ 63:0] gap;
    logic [127:0] elapsed;
    logic [127:0] sum_c;
    logic [127:0] sum_p;
    logic [127:0] full_c;
    logic [127:0] full_p;
    gap = t - ref_last[i];
    elapsed = 128'(gap > ElapsedMax ? ElapsedMax : gap);
    sum_c = 128'(ref_tc[i]) + 128'(ref_cfg[i].cir) * elapsed;
    sum_p = 128'(ref_tp[i]) + 128'(ref_cfg[i].pir) * elapsed;
    full_c = 128'(ref_cfg[i].cbs) << FracW;
    full_p = 128'(ref_cfg[i].pbs) << FracW;
    tc = 48'(sum_c < full_c ? sum_c : full_c);
    tp = 48'(sum_p < full_p ? sum_p : full_p);
  endfunction

  // Apply one request to the reference and return what the unit must show
  function automatic expect_t model(fa_pol_req_t r, fa_pol_cfg_t w, logic [63:0] t);
    expect_t            e;
    int unsigned        i = 32'(r.index) % NumMeters;
    logic        [47:0] tc;
    logic        [47:0] tp;
    logic        [47:0] bytes;
    logic        [ 1:0] pre;
    e = '{color: COLOR_NONE, rd_valid: 1'b0, tc: '0, tp: '0};
    case (r.op)
      POL_METER: begin
        refresh(i, t, tc, tp);
        bytes = 48'(r.frame_len) << FracW;
        pre   = ref_cfg[i].aware ? ref_map[r.dscp] : 2'd1;
        if (pre == 2'd3 || tp < bytes) begin
          e.color = COLOR_RED;
        end else if (pre == 2'd2 || tc < bytes) begin
          e.color = COLOR_YELLOW;
          tp = tp - bytes;
        end else begin
          e.color = COLOR_GREEN;
          tp = tp - bytes;
          tc = tc - bytes;
        end
        ref_tc[i]   = tc;
        ref_tp[i]   = tp;
        ref_last[i] = t;
      end
      POL_READ: begin
        refresh(i, t, tc, tp);
        e.rd_valid = 1'b1;
        e.tc = tc;
        e.tp = tp;
      end
      POL_WRITE: begin
        ref_cfg[i]  = w;
        ref_tc[i]   = 48'(w.cbs) << FracW;
        ref_tp[i]   = 48'(w.pbs) << FracW;
        ref_last[i] = t;
      end
      POL_CLEAR: begin
        ref_cfg[i]  = '0;
        ref_tc[i]   = '0;
        ref_tp[i]   = '0;
        ref_last[i] = '0;
      end
      default: begin
        ref_map[r.dscp] = r.color;
      end
    endcase
    return e;
  endfunction

  // Compare the outputs of this cycle
  function automatic void check_outputs();
    expect_t e = expected[cycle%Slots];
    if (color !== e.color) begin
      errors++;
      $display("ERROR cycle %0d: color %0d, expected %0d", cycle, color, e.color);
    end
    if (rd_valid !== e.rd_valid) begin
      errors++;
      $display("ERROR cycle %0d: rd_valid %0b, expected %0b", cycle, rd_valid, e.rd_valid);
    end else if (e.rd_valid) begin
      reads_checked++;
      if (rdata.tc !== e.tc || rdata.tp !== e.tp) begin
        errors++;
        $display("ERROR cycle %0d: read Tc %0h Tp %0h, expected %0h %0h", cycle, rdata.tc,
                 rdata.tp, e.tc, e.tp);
      end
    end
    if (e.color != COLOR_NONE) begin
      colors_seen[e.color]++;
    end
  endfunction

  // One cycle: check, drive, predict, advance
  task automatic step(bit valid, fa_pol_req_t r, fa_pol_cfg_t w);
    expect_t e;
    // A write reads its data in the cycle after it, as the settle window guarantees
    if (valid && r.op == POL_WRITE && last_write_cycle + 1 == cycle) begin
      step(1'b0, r, w);
    end
    check_outputs();
    req_valid = valid;
    req = r;
    if (valid && r.op == POL_WRITE) begin
      wdata = w;
      last_write_cycle = cycle;
    end
    e = '{color: COLOR_NONE, rd_valid: 1'b0, tc: '0, tp: '0};
    if (valid) begin
      e = model(r, w, now + 1);
    end
    expected[(cycle+ResultDelay)%Slots] = e;
    @(negedge clk);
    cycle++;
    now++;
    if (check_time && {dut.time_high_q, dut.time_low_q} !== now) begin
      errors++;
      $display("ERROR cycle %0d: time %0d, expected %0d", cycle, {dut.time_high_q, dut.time_low_q},
               now);
    end
  endtask

  function automatic fa_pol_req_t make_req(fa_pol_op_e op, int unsigned index,
                                           int unsigned frame_len = 0, int unsigned dscp = 0,
                                           int unsigned color = 0);
    fa_pol_req_t r;
    r.op = op;
    r.index = PolicerIdxW'(index);
    r.frame_len = FrameLenW'(frame_len);
    r.pcp_map = 1'b0;
    r.dscp = DscpW'(dscp);
    r.color = fa_color_e'(color);
    return r;
  endfunction

  function automatic fa_pol_cfg_t make_cfg(logic [31:0] cir, logic [31:0] pir, logic [23:0] cbs,
                                           logic [23:0] pbs, bit aware);
    return '{aware: aware, pbs: pbs, cbs: cbs, pir: pir, cir: cir};
  endfunction

  task automatic idle(int unsigned cycles);
    repeat (cycles) step(1'b0, '0, '0);
  endtask

  task automatic meter(int unsigned index, int unsigned frame_len, int unsigned dscp = 0);
    step(1'b1, make_req(POL_METER, index, frame_len, dscp), '0);
  endtask

  task automatic write_cfg(int unsigned index, fa_pol_cfg_t w);
    step(1'b1, make_req(POL_WRITE, index), w);
  endtask

  task automatic read_state(int unsigned index);
    step(1'b1, make_req(POL_READ, index), '0);
  endtask

  task automatic map_write(int unsigned dscp, int unsigned pre);
    step(1'b1, make_req(POL_MAP, 0, 0, dscp, pre), '0);
  endtask

  // Move the free-running time with the pipeline empty, as a long idle would
  task automatic preset_time(logic [63:0] value);
    idle(ResultDelay + 2);
    force dut.time_low_q = value[31:0];
    force dut.time_high_q = value[63:32];
    force dut.time_wrap_q = &value[31:0];
    check_time = 1'b0;
    idle(1);
    release dut.time_low_q;
    release dut.time_high_q;
    release dut.time_wrap_q;
    now = value;
    check_time = 1'b1;
  endtask

  // Two frames of a full burst after idle: the second must not pass on the old elapsed time
  task automatic burst_after_idle(int unsigned index, bit aware);
    int unsigned green_before;
    int unsigned red_before;
    idle(ResultDelay + 1);
    green_before = colors_seen[COLOR_GREEN];
    red_before   = colors_seen[COLOR_RED];
    write_cfg(index, make_cfg(32'h0001_0000, 32'h0001_0000, 24'd1500, 24'd1500, aware));
    idle(10000);
    meter(index, 1500, 10);
    meter(index, 1500, 10);
    idle(ResultDelay + 1);
    if (colors_seen[COLOR_GREEN] != green_before + 1 || colors_seen[COLOR_RED] != red_before + 1)
    begin
      errors++;
      $display("ERROR burst after idle on policer %0d did not give green then red", index);
    end
  endtask

  // A second frame at each distance, then chains and interleaving inside the window
  task automatic distances(bit aware);
    fa_pol_cfg_t w = make_cfg(32'd200 << FracW, 32'd255 << FracW, 24'd3000, 24'd6000, aware);
    for (int d = 1; d <= 6; d++) begin
      write_cfg(1, w);
      write_cfg(2, w);
      idle(3);
      meter(1, 1500, 10);
      idle(d - 1);
      meter(1, 1500, 20);
      idle(d - 1);
      meter(1, 2500, 10);
      meter(2, 2000, 10);
      idle(d - 1);
      meter(1, 1000, 30);
      meter(2, 2000, 20);
      meter(1, 700, 10);
      idle(d - 1);
      read_state(1);
      meter(1, 3000, 10);
      read_state(2);
      idle(ResultDelay);
    end
    for (int d = 0; d < 6; d++) begin
      for (int k = 0; k < 40; k++) begin
        meter(1 + (k % 2), 200 + 37 * k, 10 * (k % 4));
        idle(d);
      end
    end
  endtask

  // Long idle times around the full-fill time and the elapsed clamp
  task automatic long_idle();
    logic [63:0] start;
    // A valid configuration fills within the clamp, from empty
    write_cfg(9, make_cfg(32'd256, 32'd256, 24'd65535, 24'd65535, 1'b0));
    for (int k = 0; k < 6; k++) begin
      meter(9, 16383);
    end
    read_state(9);
    start = now;
    preset_time(start + 64'h0000_0001_0000_0000);
    read_state(9);
    meter(9, 16383);
    preset_time(now + 64'h0000_0200_0000_0000);
    meter(9, 1);
    read_state(9);
    // A slow rate with a large burst shows the clamp itself
    write_cfg(10, make_cfg(32'd1, 32'd3, 24'h80_0000, 24'hFF_FFFF, 1'b0));
    for (int k = 0; k < 4; k++) begin
      meter(10, 16383);
    end
    for (int k = -2; k <= 2; k++) begin
      for (int j = 0; j < 1100; j++) begin
        meter(10, 16383);
      end
      idle(ResultDelay + 2);
      start = now;
      preset_time(start + ElapsedMax + 64'(k) - 64'd11);
      read_state(10);
      meter(10, 255);
      meter(10, 255);
    end
    preset_time(now + 64'h1000_0000_0000_0000);
    read_state(10);
    // Carry the time across the wrap of its low half while frames flow
    preset_time({now[63:32] + 32'd1, 32'hFFFF_FFF8});
    for (int k = 0; k < 16; k++) begin
      meter(9, 700);
    end
    read_state(9);
    // The fastest rate saturates the product
    write_cfg(11, make_cfg(32'hFFFF_FFFF, 32'hFFFF_FFFF, 24'hFF_FFFF, 24'hFF_FFFF, 1'b0));
    meter(11, 16383);
    preset_time(now + 64'h0000_0001_0000_0005);
    read_state(11);
    meter(11, 16383);
    idle(ResultDelay);
  endtask

  // Name a meter by one of its policers. A reduced unit ignores the index bits above its
  // meter, so each pass reaches the meter through another of them.
  function automatic int unsigned alias_index(int unsigned meter, int unsigned pass);
    int unsigned aliases = NumPolicers / NumMeters;
    return meter + NumMeters * ((meter + pass) % aliases);
  endfunction

  // Give every meter its own rates and bursts
  function automatic fa_pol_cfg_t sweep_cfg(int unsigned meter);
    logic [31:0] cir = 32'(meter + 1) << 10;
    return make_cfg(cir, 3 * cir, 24'(2000 + 3 * meter), 24'(6000 + 5 * meter), meter[0]);
  endfunction

  // Reach each meter of this size in all three RAMs up to its last word
  task automatic sweep();
    int unsigned first_read = reads_checked;

    // Write every meter with its own setup, which fills both buckets
    for (int unsigned m = 0; m < NumMeters; m++) begin
      write_cfg(alias_index(m, 0), sweep_cfg(m));
    end

    // Read every meter's full buckets
    for (int unsigned m = 0; m < NumMeters; m++) begin
      read_state(alias_index(m, 1));
    end

    // Charge every meter once, in another order, for each color in turn
    for (int unsigned n = 0; n < NumMeters; n++) begin
      int unsigned m = (n * 37 + 11) % NumMeters;
      fa_pol_cfg_t w = sweep_cfg(m);
      int unsigned frame_len;
      case (m % 3)
        0: frame_len = 32'(w.cbs) - 1;
        1: frame_len = 32'(w.cbs) + 1;
        default: frame_len = 32'(w.pbs) + 1;
      endcase
      meter(alias_index(m, 2), frame_len, 10 * (m % 4));
    end

    // Read every meter again from the top down, refilled by its own time since the charge
    for (int unsigned m = NumMeters; m > 0; m--) begin
      read_state(alias_index(m - 1, 3));
    end

    // Clear every meter, so that the tests behind start as after the first clear
    for (int unsigned m = 0; m < NumMeters; m++) begin
      step(1'b1, make_req(POL_CLEAR, alias_index(m, 0)), '0);
    end
    idle(ResultDelay + 1);
    $display("%0d reads checked on all %0d meters, %0d errors", reads_checked - first_read,
             NumMeters, errors);
  endtask

  // Random operations on four policers, back to back
  function automatic fa_pol_cfg_t random_cfg();
    logic [31:0] cir;
    logic [31:0] pir;
    int unsigned shift = $urandom_range(31, 0);
    cir = $urandom() >> shift;
    pir = cir + ($urandom() >> $urandom_range(31, 0));
    if (pir < cir) begin
      pir = '1;
    end
    return make_cfg(
        cir, pir, 24'($urandom_range(20000, 1)), 24'($urandom_range(40000, 1)), 1'($urandom())
    );
  endfunction

  function automatic int unsigned random_len();
    case ($urandom_range(
        5, 0
    ))
      0: return 0;
      1: return 64;
      2: return 1500;
      3: return 9000;
      4: return 16383;
      default: return $urandom_range(16383, 0);
    endcase
  endfunction

  // At a reduced size the fourth policer shares the first one's meter
  task automatic random_traffic(int unsigned cycles);
    int unsigned policers[4] = '{3, 4, 1023, NumMeters < NumPolicers ? NumMeters + 3 : 0};
    for (int n = 0; n < 4; n++) begin
      write_cfg(policers[n], random_cfg());
    end
    for (int unsigned k = 0; k < cycles; k++) begin
      int unsigned pick = $urandom_range(99, 0);
      int unsigned index = policers[$urandom_range(3, 0)];
      if (k % 20000 == 19999) begin
        preset_time(now + 64'($urandom()) * 64'($urandom_range(4, 1)));
      end
      if (k % 50000 == 25000) begin
        $display("random traffic: %0d of %0d cycles", k, cycles);
      end
      if (pick < 70) begin
        meter(index, random_len(), $urandom_range(63, 0));
      end else if (pick < 78) begin
        read_state(index);
      end else if (pick < 82) begin
        write_cfg(index, random_cfg());
      end else if (pick < 84) begin
        map_write($urandom_range(63, 0), $urandom_range(3, 0));
      end else if (pick < 85) begin
        step(1'b1, make_req(POL_CLEAR, index), '0);
      end else begin
        idle($urandom_range(3, 1));
      end
    end
    idle(ResultDelay + 1);
  endtask

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    errors = 0;
    cycle = 0;
    reads_checked = 0;
    last_write_cycle = '1;
    colors_seen = '{default: 0};
    check_time = 1'b0;
    for (int i = 0; i < Slots; i++) begin
      expected[i] = '{color: COLOR_NONE, rd_valid: 1'b0, tc: '0, tp: '0};
    end
    for (int i = 0; i < 64; i++) begin
      ref_map[i] = '0;
    end
    req_valid = 1'b0;
    req = '0;
    wdata = '0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    now = {dut.time_high_q, dut.time_low_q};
    check_time = 1'b1;

    $display("clearing %0d policers on %0d meters", NumPolicers, NumMeters);
    for (int i = 0; i < NumPolicers; i++) begin
      step(1'b1, make_req(POL_CLEAR, i), '0);
    end
    idle(ResultDelay);
    meter(5, 0);
    meter(5, 1);
    map_write(10, 1);
    map_write(20, 2);
    map_write(30, 3);

    $display("every meter by address, %0d policers to a meter", NumPolicers / NumMeters);
    sweep();

    $display("burst after idle, both modes");
    burst_after_idle(7, 1'b0);
    burst_after_idle(8, 1'b1);

    $display("second frame at distances 1 to 6, both modes");
    distances(1'b0);
    distances(1'b1);

    $display("idle beyond the full-fill time and at the elapsed clamp");
    long_idle();

    $display("random traffic");
    random_traffic(RandomCycles);

    $display("colors: %0d green, %0d yellow, %0d red, %0d reads checked", colors_seen[COLOR_GREEN],
             colors_seen[COLOR_YELLOW], colors_seen[COLOR_RED], reads_checked);
    if (errors == 0 && colors_seen[COLOR_GREEN] > 0 && colors_seen[COLOR_YELLOW] > 0 &&
        colors_seen[COLOR_RED] > 0) begin
      $display("PASS unit_policer");
    end else begin
      $display("FAIL unit_policer with %0d errors", errors);
    end
    $finish;
  end

endmodule
