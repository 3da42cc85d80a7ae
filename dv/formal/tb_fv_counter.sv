// Counter properties in simulation

module tb_fv_counter;
  import fa_pkg::*;

  localparam int unsigned Cycles = 40000;
  localparam int unsigned NumPool = 4;

  logic                      clk;
  logic                      rst_n;
  logic                      req_valid;
  fa_cnt_req_t               req;
  fa_cnt_pair_t              wdata;
  logic                      rd_valid;
  fa_cnt_pair_t              rdata;
  logic                      sat;
  fa_par_event_t             par_event;
  logic          [RuleW-1:0] tracked;
  logic          [RuleW-1:0] pool         [NumPool];

  logic                      c1_valid;
  fa_cnt_op_e                c1_op;
  fa_cnt_pair_t              c1_seen;
  logic                      c1_parity;
  logic                      c1_sat;
  logic                      c4_valid;
  fa_cnt_pair_t              c4_after;
  logic                      c4_bad_after;
  int unsigned               reads;

  fa_counter u_dut (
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

  fv_counter_ref u_ref (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .req_valid_i     (req_valid),
      .req_i           (req),
      .wdata_i         (wdata),
      .tracked_i       (tracked),
      .c1_valid_o      (c1_valid),
      .c1_op_o         (c1_op),
      .c1_seen_o       (c1_seen),
      .c1_parity_o     (c1_parity),
      .c1_sat_o        (c1_sat),
      .c4_valid_o      (c4_valid),
      .c4_op_o         (),
      .c4_seen_o       (),
      .c4_after_o      (c4_after),
      .c4_bad_after_o  (c4_bad_after),
      .c4_parity_o     (),
      .c4_sat_o        (),
      .line_tracked_o  (),
      .line_valid_o    (),
      .line_op_o       (),
      .line_after_o    (),
      .line_bad_after_o(),
      .known_o         (),
      .shadow_o        (),
      .shadow_bad_o    (),
      .in_flight_o     ()
  );

  fv_counter_sva u_sva (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .tracked_i      (tracked),
      .c1_valid_i     (c1_valid),
      .c1_op_i        (c1_op),
      .c1_seen_i      (c1_seen),
      .c1_parity_i    (c1_parity),
      .c1_sat_i       (c1_sat),
      .c4_valid_i     (c4_valid),
      .c4_after_i     (c4_after),
      .c4_bad_after_i (c4_bad_after),
      .rd_valid_i     (rd_valid),
      .rdata_i        (rdata),
      .sat_i          (sat),
      .par_event_i    (par_event),
      .dut_c4_stored_i(u_dut.c4_stored),
      .dut_c4_flip_i  (u_dut.c4_flip_q)
  );

  // Draw a count near the top now and then, so saturation is reached
  function automatic logic [CounterW-1:0] random_count();
    logic [CounterW-1:0] count;
    count = {$urandom, $urandom};
    case ($urandom_range(
        3
    ))
      0: count = '1 - CounterW'($urandom_range(20000));
      1: count = CounterW'($urandom_range(100));
      2: count = {32'h0000_0000, 32'hffff_ffff} - CounterW'($urandom_range(20000));
      default: ;
    endcase
    return count;
  endfunction

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  initial begin
    tracked = RuleW'($urandom);
    pool[0] = tracked;
    pool[1] = tracked ^ RuleW'(1);
    pool[2] = tracked ^ RuleW'(1 << (RuleW - 1));
    pool[3] = RuleW'($urandom);
    $display("tb_fv_counter: tracked rule %0d", tracked);

    rst_n = 1'b0;
    req_valid = 1'b0;
    req = '0;
    wdata = '0;
    reads = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Clear the pool, so every word read is known
    for (int i = 0; i < NumPool; i++) begin
      @(posedge clk);
      req_valid <= 1'b1;
      req <= '{op: CNT_CLEAR, rule: pool[i], frame_len: '0};
    end

    // Run a random stream on the pool
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      int unsigned pick;
      @(posedge clk);
      pick = $urandom_range(99);
      req_valid <= $urandom_range(9) != 0;
      req.rule <= pool[$urandom_range(NumPool-1)];
      req.frame_len <= $urandom_range(3) == 0 ? FrameLenW'(9000) : FrameLenW'($urandom);
      if (pick < 45) begin
        req.op <= CNT_HIT;
      end else if (pick < 60) begin
        req.op <= CNT_READ;
        reads++;
      end else if (pick < 75) begin
        req.op <= CNT_READ_CLEAR;
        reads++;
      end else if (pick < 82) begin
        req.op <= CNT_CLEAR;
      end else begin
        req.op <= CNT_WRITE;
      end
      wdata.packets <= random_count();
      wdata.bytes <= random_count();
      wdata.sat_packets <= $urandom_range(1);
      wdata.sat_bytes <= $urandom_range(1);
      wdata.parity <= $urandom_range(7) == 0;
      if (cycle % 10000 == 0) begin
        $display("tb_fv_counter: cycle %0d of %0d", cycle, Cycles);
      end
    end

    @(posedge clk);
    req_valid <= 1'b0;
    repeat (10) @(posedge clk);
    $display("END tb_fv_counter (%0d reads on the pool)", reads);
    $finish;
  end

endmodule
