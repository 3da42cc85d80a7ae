// Key flow properties in simulation

module tb_fv_flow;
  import fa_pkg::*;

  localparam int unsigned Cycles = 200000;
  localparam int unsigned Phase = 5000;

  logic        clk;
  logic        rst_n;
  logic        enable;
  logic        key_valid;
  logic        mark;
  logic        result_ready;
  logic        op_valid;
  logic        scrub_valid;
  logic        op_taken;
  int unsigned op_gap;
  int unsigned key_mode;
  int unsigned result_mode;
  int unsigned accepted;
  int unsigned results;
  int unsigned tracked;
  int unsigned ops;
  int unsigned guards;
  int unsigned full;

  fv_flow u_fv (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .enable_i      (enable),
      .key_valid_i   (key_valid),
      .mark_i        (mark),
      .result_ready_i(result_ready),
      .op_valid_i    (op_valid),
      .scrub_valid_i (scrub_valid)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Count what passes the ports
  always @(posedge clk) begin
    op_taken <= op_valid && u_fv.op_ready;
    if (rst_n) begin
      accepted += u_fv.key_fire;
      results += u_fv.pop;
      tracked += u_fv.pop && u_fv.head_tag;
      ops += op_valid && u_fv.op_ready;
      guards += u_fv.guard_taken;
      full += u_fv.in_flight_q == 6'(ResultFifoDepth);
    end
  end

  // Drive the ports between clock edges
  always @(negedge clk) begin
    if (rst_n) begin
      case (key_mode)
        0: key_valid = 1'b1;
        1: key_valid = $urandom_range(9) < 7;
        2: key_valid = $urandom_range(19) != 0 ? key_valid : !key_valid;
        default: key_valid = 1'b0;
      endcase
      case (result_mode)
        0: result_ready = 1'b1;
        1: result_ready = $urandom_range(1);
        default: result_ready = $urandom_range(299) == 0 ? !result_ready : result_ready;
      endcase
      mark = $urandom_range(3) == 0;
      scrub_valid = $urandom_range(3) == 0;
      if ($urandom_range(999) == 0) begin
        enable = !enable;
      end

      // Hold an op until it is taken, then keep the engine's settle gap
      if (op_taken) begin
        op_valid = 1'b0;
        op_gap   = $urandom_range(1) ? 8 : $urandom_range(8, 200);
      end else if (!op_valid) begin
        if (op_gap != 0) begin
          op_gap--;
        end else begin
          op_valid = 1'b1;
        end
      end
    end
  end

  initial begin
    rst_n = 1'b0;
    enable = 1'b1;
    key_valid = 1'b0;
    mark = 1'b0;
    result_ready = 1'b1;
    op_valid = 1'b0;
    scrub_valid = 1'b0;
    op_gap = 20;
    key_mode = 0;
    result_mode = 0;
    accepted = 0;
    results = 0;
    tracked = 0;
    ops = 0;
    guards = 0;
    full = 0;
    @(posedge clk);
    rst_n <= 1'b1;

    // Change the key load and the backpressure every phase
    for (int cycle = 0; cycle < Cycles; cycle += Phase) begin
      key_mode = cycle == 0 ? 0 : $urandom_range(2);
      result_mode = cycle == 0 ? 0 : $urandom_range(2);
      $display("tb_fv_flow: cycle %0d, key mode %0d, result mode %0d, %0d keys, %0d results",
               cycle, key_mode, result_mode, accepted, results);
      repeat (Phase) @(posedge clk);
    end

    // Drain the results
    key_mode = 3;
    key_valid = 1'b0;
    result_mode = 0;
    repeat (100) @(posedge clk);
    if (results != accepted) begin
      $error("tb_fv_flow: %0d keys accepted but %0d results taken", accepted, results);
    end
    $display(
        "END tb_fv_flow (%0d keys, %0d results, %0d tracked, %0d ops, %0d guard slots, %0d full cycles)",
        accepted, results, tracked, ops, guards, full);
    $finish;
  end

endmodule
