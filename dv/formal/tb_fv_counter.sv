// Counter properties in simulation

module tb_fv_counter;
  import fa_pkg::*;

  localparam int unsigned Cycles = 40000;
  localparam int unsigned NumPool = 4;

  logic                       clk;
  logic                       rst_n;
  logic                       req_valid;
  fa_cnt_req_t                req;
  fa_cnt_word_t               wdata;
  logic                       rd_valid;
  fa_cnt_pair_t               rdata;
  fa_ecc_status_e             status;
  fa_cnt_word_t               raw;
  logic                       sat;
  fa_ecc_event_t              cor_event;
  fa_ecc_event_t              unc_event;
  logic           [RuleW-1:0] tracked;
  logic           [RuleW-1:0] pool          [NumPool];

  logic                       c1_valid;
  fa_cnt_op_e                 c1_op;
  fa_cnt_pair_t               c1_seen;
  fa_ecc_status_e             c1_status;
  fa_cnt_word_t               c1_word;
  logic                       c1_cor;
  logic                       c1_unc;
  logic                       c1_sat;
  logic                       c4_valid;
  fa_cnt_pair_t               c4_after_pair;
  fa_cnt_word_t               c4_after;
  int unsigned                reads;
  int unsigned                events;

  fa_counter u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_valid_i(req_valid),
      .req_i      (req),
      .wdata_i    (wdata),
      .rd_valid_o (rd_valid),
      .rdata_o    (rdata),
      .status_o   (status),
      .raw_o      (raw),
      .sat_o      (sat),
      .cor_event_o(cor_event),
      .unc_event_o(unc_event)
  );

  fv_counter_ref u_ref (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .req_valid_i      (req_valid),
      .req_i            (req),
      .wdata_i          (wdata),
      .tracked_i        (tracked),
      .c1_valid_o       (c1_valid),
      .c1_op_o          (c1_op),
      .c1_seen_o        (c1_seen),
      .c1_status_o      (c1_status),
      .c1_word_o        (c1_word),
      .c1_cor_o         (c1_cor),
      .c1_unc_o         (c1_unc),
      .c1_sat_o         (c1_sat),
      .c4_valid_o       (c4_valid),
      .c4_op_o          (),
      .c4_seen_o        (),
      .c4_status_o      (),
      .c4_word_o        (),
      .c4_after_o       (c4_after),
      .c4_after_pair_o  (c4_after_pair),
      .c4_after_status_o(),
      .c4_cor_o         (),
      .c4_unc_o         (),
      .c4_sat_o         (),
      .known_o          (),
      .shadow_o         (),
      .in_flight_o      ()
  );

  fv_counter_sva u_sva (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .tracked_i      (tracked),
      .c1_valid_i     (c1_valid),
      .c1_op_i        (c1_op),
      .c1_seen_i      (c1_seen),
      .c1_status_i    (c1_status),
      .c1_word_i      (c1_word),
      .c1_cor_i       (c1_cor),
      .c1_unc_i       (c1_unc),
      .c1_sat_i       (c1_sat),
      .c4_valid_i     (c4_valid),
      .c4_after_pair_i(c4_after_pair),
      .c4_after_i     (c4_after),
      .rd_valid_i     (rd_valid),
      .rdata_i        (rdata),
      .status_i       (status),
      .raw_i          (raw),
      .sat_i          (sat),
      .cor_event_i    (cor_event),
      .unc_event_i    (unc_event),
      .dut_c4_valid_i (u_dut.c4_valid_q),
      .dut_c4_op_i    (u_dut.c4_op_q),
      .dut_c4_rule_i  (u_dut.c4_rule_q),
      .dut_c4_stored_i(u_dut.c4_stored),
      .dut_c4_word_i  (u_dut.c4_word)
  );

  // Encode a pair for a raw write, which then flips some of its stored bits
  function automatic fa_cnt_word_t encoded(fa_cnt_pair_t pair);
    fa_cnt_word_t word;
    word.packets     = pair.packets;
    word.sat_packets = pair.sat_packets;
    word.packet_ecc  = ecc_check_cnt_packets({pair.sat_packets, pair.packets});
    word.bytes       = pair.bytes;
    word.sat_bytes   = pair.sat_bytes;
    word.error       = pair.error;
    word.byte_ecc    = ecc_check_cnt_bytes({pair.error, pair.sat_bytes, pair.bytes});
    return word;
  endfunction

  always @(posedge clk) begin
    if (rst_n && (cor_event.valid || unc_event.valid)) events++;
  end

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
    events = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Clear the pool, so every word read is known
    for (int i = 0; i < NumPool; i++) begin
      @(posedge clk);
      req_valid <= 1'b1;
      req <= '{op: CNT_CLEAR, raw: 1'b0, rule: pool[i], frame_len: '0};
    end

    // Run a random stream on the pool
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      int unsigned  pick;
      fa_cnt_pair_t pair;
      fa_cnt_word_t flips;
      @(posedge clk);
      pick = $urandom_range(99);
      req_valid <= $urandom_range(9) != 0;
      req.rule <= pool[$urandom_range(NumPool-1)];
      req.frame_len <= $urandom_range(3) == 0 ? FrameLenW'(9000) : FrameLenW'($urandom);
      req.raw <= $urandom_range(1);
      if (pick < 40) begin
        req.op <= CNT_HIT;
      end else if (pick < 50) begin
        req.op <= CNT_READ;
        reads++;
      end else if (pick < 60) begin
        req.op <= CNT_READ_CLEAR;
        reads++;
      end else if (pick < 67) begin
        req.op <= CNT_SCRUB;
      end else if (pick < 73) begin
        req.op <= CNT_RAW_READ;
        reads++;
      end else if (pick < 78) begin
        req.op <= CNT_CLEAR;
      end else begin
        req.op <= CNT_WRITE;
      end
      pair.packets = random_count();
      pair.bytes = random_count();
      pair.sat_packets = $urandom_range(1);
      pair.sat_bytes = $urandom_range(1);
      pair.error = $urandom_range(7) == 0;
      flips = '0;
      for (int n = $urandom_range(2); n > 0; n--) flips[$urandom_range(CntWordW-1)] = 1'b1;
      wdata <= encoded(pair) ^ flips;
      if (cycle % 10000 == 0) begin
        $display("tb_fv_counter: cycle %0d of %0d", cycle, Cycles);
      end
    end

    @(posedge clk);
    req_valid <= 1'b0;
    repeat (10) @(posedge clk);
    $display("END tb_fv_counter (%0d reads on the pool, %0d events)", reads, events);
    $finish;
  end

endmodule
