// Counter unit testbench

module tb_counter
  import fa_pkg::*;
#(
    parameter int unsigned NumPairs = NumRules
);

  localparam int unsigned ReadLatency = 4;
  localparam int unsigned Slots = 16;
  localparam int unsigned RandomCycles = 200000;
  localparam int unsigned BigFrame = 9000;
  localparam logic [CounterW:0] Top = {1'b0, {CounterW{1'b1}}};

  // Expected outputs of one cycle
  typedef struct {
    bit           rd_valid;
    fa_cnt_pair_t rdata;
    bit           sat;
    bit           par;
    logic [12:0]  par_rule;
  } expect_t;

  logic          clk;
  logic          rst_n;
  logic          req_valid;
  fa_cnt_req_t   req;
  fa_cnt_pair_t  wdata;
  logic          rd_valid;
  fa_cnt_pair_t  rdata;
  logic          sat;
  fa_par_event_t par_event;

  fa_counter #(
      .NumPairs(NumPairs)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_valid_i(req_valid),
      .req_i      (req),
      .wdata_i    (wdata),
      .rd_valid_o (rd_valid),
      .rdata_o    (rdata),
      .sat_o      (sat),
      .par_event_o(par_event)
  );

  // Reference state, plain saturating arithmetic
  logic         [CounterW-1:0] ref_packets      [NumPairs];
  logic         [CounterW-1:0] ref_bytes        [NumPairs];
  bit                          ref_sat_packets  [NumPairs];
  bit                          ref_sat_bytes    [NumPairs];
  bit                          ref_parity       [NumPairs];
  bit                          ref_bad          [NumPairs];

  expect_t                     expected         [   Slots];
  fa_cnt_pair_t                next_wdata;
  bit                          next_wdata_valid;
  int unsigned                 cycle;
  int unsigned                 errors;
  int unsigned                 reads_checked;
  int unsigned                 sat_seen;
  int unsigned                 par_seen;
  int unsigned                 ops_issued;
  logic         [        12:0] focus            [       4];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Add with saturation at 2^64-1, which sets the flag
  function automatic logic [CounterW-1:0] sat_add(logic [CounterW-1:0] value,
                                                  logic [CounterW-1:0] inc, output bit reached);
    logic [CounterW:0] sum;
    sum = {1'b0, value} + {1'b0, inc};
    reached = sum >= Top;
    return reached ? '1 : sum[CounterW-1:0];
  endfunction

  // Apply one operation to the reference and note what the unit must show.
  // A reduced unit holds fewer pairs, and rules that share the low index bits share a pair.
  function automatic void model_op(fa_cnt_req_t r, fa_cnt_pair_t w, int unsigned slot);
    int unsigned i = 32'(r.rule) % NumPairs;
    bit          top_packets;
    bit          top_bytes;
    expected[slot] = '{rd_valid: 0, rdata: '0, sat: 0, par: 0, par_rule: '0};
    case (r.op)
      CNT_HIT: begin
        ref_packets[i] = sat_add(ref_packets[i], 64'd1, top_packets);
        ref_bytes[i] = sat_add(ref_bytes[i], 64'(r.frame_len), top_bytes);
        expected[slot].sat = (top_packets && !ref_sat_packets[i]) || (top_bytes && !ref_sat_bytes[i]);
        ref_sat_packets[i] |= top_packets;
        ref_sat_bytes[i] |= top_bytes;
        if (ref_bad[i]) begin
          expected[slot].par = 1;
          expected[slot].par_rule = r.rule;
          ref_parity[i] = 1;
        end
        ref_bad[i] = 0;
      end
      CNT_READ, CNT_READ_CLEAR: begin
        expected[slot].rd_valid = 1;
        expected[slot].rdata = '{
            sat_packets: ref_sat_packets[i],
            sat_bytes: ref_sat_bytes[i],
            parity: ref_parity[i] || ref_bad[i],
            bytes: ref_bytes[i],
            packets: ref_packets[i]
        };
        if (ref_bad[i]) begin
          expected[slot].par = 1;
          expected[slot].par_rule = r.rule;
          ref_parity[i] = 1;
        end
        ref_bad[i] = 0;
        if (r.op == CNT_READ_CLEAR) begin
          ref_packets[i] = '0;
          ref_bytes[i] = '0;
          ref_sat_packets[i] = 0;
          ref_sat_bytes[i] = 0;
          ref_parity[i] = 0;
        end
      end
      CNT_CLEAR: begin
        ref_packets[i] = '0;
        ref_bytes[i] = '0;
        ref_sat_packets[i] = 0;
        ref_sat_bytes[i] = 0;
        ref_parity[i] = 0;
        ref_bad[i] = 0;
      end
      CNT_WRITE: begin
        ref_packets[i] = w.packets;
        ref_bytes[i] = w.bytes;
        ref_sat_packets[i] = w.sat_packets;
        ref_sat_bytes[i] = w.sat_bytes;
        ref_parity[i] = 0;
        ref_bad[i] = w.parity;
      end
      default: ;
    endcase
  endfunction

  // Check the outputs of the cycle against what was expected for it
  task automatic check_outputs();
    int unsigned slot = int'(cycle % Slots);
    expect_t e = expected[slot];
    if (rd_valid !== e.rd_valid) begin
      $display("ERROR cycle %0d: rd_valid %b, expected %b", cycle, rd_valid, e.rd_valid);
      errors++;
    end else if (e.rd_valid) begin
      reads_checked++;
      if (rdata !== e.rdata) begin
        $display("ERROR cycle %0d: read packets %h bytes %h flags %b%b%b, expected %h %h %b%b%b",
                 cycle, rdata.packets, rdata.bytes, rdata.sat_packets, rdata.sat_bytes,
                 rdata.parity, e.rdata.packets, e.rdata.bytes, e.rdata.sat_packets,
                 e.rdata.sat_bytes, e.rdata.parity);
        errors++;
      end
    end
    if (sat !== e.sat) begin
      $display("ERROR cycle %0d: sat %b, expected %b", cycle, sat, e.sat);
      errors++;
    end
    sat_seen += int'(sat === 1'b1);
    if (par_event.valid !== e.par ||
        (e.par && (par_event.addr !== SlotAddrW'(e.par_rule) || par_event.source !== PAR_SRC_COUNTER))) begin
      $display("ERROR cycle %0d: parity event %b at %0d, expected %b at %0d", cycle,
               par_event.valid, par_event.addr, e.par, e.par_rule);
      errors++;
    end
    par_seen += int'(par_event.valid === 1'b1);
    expected[slot] = '{rd_valid: 0, rdata: '0, sat: 0, par: 0, par_rule: '0};
    if (errors > 20) begin
      $display("FAIL unit_counter (too many errors)");
      $finish;
    end
  endtask

  // Run one cycle: check, then drive the next operation or a bubble
  task automatic step(bit valid, fa_cnt_op_e op, logic [12:0] rule, logic [13:0] len,
                      fa_cnt_pair_t w);
    @(negedge clk);
    check_outputs();
    wdata = next_wdata_valid ? next_wdata : fa_cnt_pair_t'('x);
    next_wdata_valid = valid && op == CNT_WRITE;
    next_wdata = w;
    req_valid = valid;
    req = '{op: op, rule: rule, frame_len: len};
    if (valid) begin
      model_op(req, w, int'((cycle + ReadLatency) % Slots));
      ops_issued++;
    end
    cycle++;
  endtask

  task automatic idle();
    step(0, CNT_HIT, '0, '0, '0);
  endtask

  task automatic hit(logic [12:0] rule, logic [13:0] len);
    step(1, CNT_HIT, rule, len, '0);
  endtask

  task automatic read(logic [12:0] rule, bit clear);
    step(1, clear ? CNT_READ_CLEAR : CNT_READ, rule, '0, '0);
  endtask

  task automatic raw_write(logic [12:0] rule, logic [63:0] packets, logic [63:0] bytes,
                           bit sat_packets, bit sat_bytes, bit flip);
    step(1, CNT_WRITE, rule, '0,
         '{
             sat_packets: sat_packets,
             sat_bytes: sat_bytes,
             parity: flip,
             bytes: bytes,
             packets: packets
         });
  endtask

  // Draw a count near a 32-bit or 64-bit boundary, or anywhere
  function automatic logic [63:0] edge_value();
    logic [31:0] hi;
    logic [31:0] lo;
    case ($urandom_range(
        0, 5
    ))
      0: hi = '1;
      1: hi = 32'hFFFF_FFFE;
      2: hi = '0;
      default: hi = $urandom();
    endcase
    case ($urandom_range(
        0, 4
    ))
      0: lo = 32'hFFFF_FFFF - $urandom_range(0, 20000);
      1: lo = '1;
      2: lo = $urandom_range(0, 3);
      default: lo = $urandom();
    endcase
    return {hi, lo};
  endfunction

  // Draw one operation on a few rules, mostly hits
  task automatic random_op();
    logic [12:0] rule = focus[$urandom_range(0, 3)];
    int unsigned pick = $urandom_range(0, 99);
    if (pick < 10) begin
      idle();
    end else if (pick < 55) begin
      hit(rule, ($urandom_range(0, 3) == 0) ? 14'(BigFrame) : 14'($urandom_range(0, 16383)));
    end else if (pick < 65) begin
      read(rule, 0);
    end else if (pick < 75) begin
      read(rule, 1);
    end else if (pick < 80) begin
      step(1, CNT_CLEAR, rule, '0, '0);
    end else begin
      raw_write(rule, edge_value(), edge_value(), $urandom_range(0, 7) == 0, $urandom_range(0, 7
                ) == 0, $urandom_range(0, 9) == 0);
    end
  endtask

  // The corner case: 2^64-2 in both counts, a 9,000-byte hit and a read-and-clear close by
  task automatic corner(logic [12:0] rule, int unsigned write_gap, int unsigned gap,
                        bit clear_first);
    raw_write(rule, 64'hFFFF_FFFF_FFFF_FFFE, 64'hFFFF_FFFF_FFFF_FFFE, 0, 0, 0);
    repeat (write_gap) idle();
    if (clear_first) begin
      read(rule, 1);
      repeat (gap) idle();
      hit(rule, 14'(BigFrame));
    end else begin
      hit(rule, 14'(BigFrame));
      repeat (gap) idle();
      read(rule, 1);
    end
    read(rule, 0);
    repeat (6) idle();
  endtask

  // Name a pair by one of its rules. A reduced unit ignores the rule bits above its index, so
  // each pass reaches the pair through another of them.
  function automatic logic [12:0] alias_rule(int unsigned index, int unsigned pass);
    int unsigned aliases = NumRules / NumPairs;
    return 13'(index + NumPairs * ((index + pass) % aliases));
  endfunction

  // Give every pair its own counts
  function automatic logic [63:0] sweep_packets(int unsigned index);
    return 64'(index + 1) * 64'h9E37_79B9_7F4A_7C15;
  endfunction

  function automatic logic [63:0] sweep_bytes(int unsigned index);
    logic [63:0] packets = sweep_packets(index);
    return {packets[31:0], packets[63:32]} ^ 64'(index);
  endfunction

  // Reach each bank and macro row of this size up to its last word
  task automatic sweep();
    int unsigned first_read = reads_checked;

    // Write every pair with its own counts and flags
    for (int unsigned i = 0; i < NumPairs; i++) begin
      raw_write(alias_rule(i, 0), sweep_packets(i), sweep_bytes(i), i[1], i[2], 0);
    end

    // Hit every pair once, in another order
    for (int unsigned n = 0; n < NumPairs; n++) begin
      int unsigned i = (n * 37 + 11) % NumPairs;
      hit(alias_rule(i, 1), 14'(i));
    end

    // Read and clear every pair, then read it back as zero from the top down
    for (int unsigned i = 0; i < NumPairs; i++) begin
      read(alias_rule(i, 2), 1);
    end
    for (int unsigned i = NumPairs; i > 0; i--) begin
      read(alias_rule(i - 1, 3), 0);
    end
    repeat (8) idle();
    $display("unit_counter: %0d reads checked on all %0d pairs, %0d errors",
             reads_checked - first_read, NumPairs, errors);
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    reads_checked = 0;
    sat_seen = 0;
    par_seen = 0;
    ops_issued = 0;
    next_wdata_valid = 0;
    next_wdata = '0;
    for (int s = 0; s < Slots; s++)
    expected[s] = '{rd_valid: 0, rdata: '0, sat: 0, par: 0, par_rule: '0};
    focus[0] = 13'd7;
    focus[1] = 13'd8;
    focus[2] = 13'd8191;
    // A reduced unit gets a rule that shares its pair with rule 7, to test forwarding between them
    focus[3] = (NumPairs < NumRules) ? 13'(NumPairs + 7) : 13'd0;

    $display("unit_counter: seed %0d, reset", seed);
    rst_n = 1'b0;
    req_valid = 1'b0;
    req = '0;
    wdata = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    $display("unit_counter: clearing all %0d pairs", NumPairs);
    for (int i = 0; i < NumPairs; i++) begin
      step(1, CNT_CLEAR, 13'(i), '0, '0);
    end
    repeat (6) idle();

    $display("unit_counter: every pair by address, %0d rules to a pair", NumRules / NumPairs);
    sweep();

    $display("unit_counter: 2^64-2 with a 9,000-byte hit and a read-and-clear");
    for (int write_gap = 0; write_gap < 6; write_gap++) begin
      for (int gap = 0; gap < 6; gap++) begin
        corner(13'd100, write_gap, gap, 0);
        corner(13'd101, write_gap, gap, 1);
      end
    end
    // Read-and-clear directly after the write, then hits right behind it
    raw_write(13'd102, 64'hFFFF_FFFF_FFFF_FFFE, 64'hFFFF_FFFF_FFFF_FFFE, 0, 0, 0);
    hit(13'd102, 14'(BigFrame));
    read(13'd102, 1);
    hit(13'd102, 14'(BigFrame));
    hit(13'd102, 14'(BigFrame));
    read(13'd102, 0);
    repeat (6) idle();

    $display("unit_counter: carries across the 32-bit halves");
    for (int gap = 0; gap < 6; gap++) begin
      raw_write(13'd200, 64'h0000_0000_FFFF_FFFF, 64'h0000_0001_FFFF_F000, 0, 0, 0);
      repeat (gap) idle();
      hit(13'd200, 14'd16383);
      repeat (gap) idle();
      hit(13'd200, 14'd16383);
      read(13'd200, 0);
      raw_write(13'd201, 64'hFFFF_FFFE_FFFF_FFFF, 64'hFFFF_FFFE_FFFF_FFFF, 0, 0, 0);
      repeat (gap) idle();
      hit(13'd201, 14'd1);
      hit(13'd201, 14'd0);
      repeat (gap) idle();
      read(13'd201, 0);
      repeat (6) idle();
    end

    $display("unit_counter: saturation in flight");
    for (int gap = 0; gap < 6; gap++) begin
      raw_write(13'd300, 64'hFFFF_FFFF_FFFF_FFFD, 64'hFFFF_FFFF_FFFF_C000, 0, 0, 0);
      repeat (gap) idle();
      repeat (4) hit(13'd300, 14'd8000);
      read(13'd300, 0);
      hit(13'd300, 14'd0);
      read(13'd300, 1);
      hit(13'd300, 14'd5);
      read(13'd300, 0);
      // A count written at the top with its flag clear sets the flag on the next hit
      raw_write(13'd301, '1, '1, 0, 0, 0);
      repeat (gap) idle();
      hit(13'd301, 14'd0);
      read(13'd301, 0);
      repeat (6) idle();
    end

    $display("unit_counter: parity flips");
    for (int gap = 0; gap < 6; gap++) begin
      raw_write(13'd400, 64'd10, 64'd1000, 0, 1, 1);
      repeat (gap) idle();
      hit(13'd400, 14'd64);
      read(13'd400, 0);
      read(13'd400, 1);
      raw_write(13'd401, 64'd5, 64'd50, 0, 0, 1);
      repeat (gap) idle();
      read(13'd401, 1);
      read(13'd401, 0);
      raw_write(13'd402, 64'd5, 64'd50, 0, 0, 1);
      repeat (gap + 6) idle();
      read(13'd402, 0);
      repeat (6) idle();
    end

    $display("unit_counter: %0d random cycles on rules %0d, %0d, %0d and %0d", RandomCycles,
             focus[0], focus[1], focus[2], focus[3]);
    for (int n = 0; n < RandomCycles; n++) begin
      random_op();
      if (n % 50000 == 49999) begin
        $display("unit_counter: %0d cycles, %0d reads checked, %0d errors", n + 1, reads_checked,
                 errors);
      end
    end

    $display("unit_counter: reading back every rule used");
    for (int f = 0; f < 4; f++) read(focus[f], 0);
    for (int i = 100; i < 103; i++) read(13'(i), 0);
    for (int i = 200; i < 202; i++) read(13'(i), 0);
    for (int i = 300; i < 302; i++) read(13'(i), 0);
    for (int i = 400; i < 403; i++) read(13'(i), 0);
    repeat (8) idle();

    $display("unit_counter: %0d operations, %0d reads checked, %0d saturations, %0d parity events",
             ops_issued, reads_checked, sat_seen, par_seen);
    if (errors == 0 && sat_seen > 0 && par_seen > 0) begin
      $display("PASS unit_counter");
    end else begin
      $display("FAIL unit_counter (%0d errors)", errors);
    end
    $finish;
  end

endmodule
