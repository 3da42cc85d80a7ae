// Slot placer properties in simulation

module tb_fv_placer;
  import fa_pkg::*;

  localparam int unsigned Cycles = 200000;
  localparam int unsigned SmallBucketW = 2;
  localparam int unsigned NumSmall = 2 ** SmallBucketW;

  logic                                                clk;
  logic                                                rst_n;
  logic                                                req_valid;
  fa_place_op_e                                        req_op;
  logic                                                copy_pair;
  logic         [SmallBucketW-1:0]                     copy_bucket0;
  logic         [SmallBucketW-1:0]                     copy_bucket1;
  logic         [             1:0]                     copy_rule;
  logic         [             5:0]                     copy_payload;
  logic                                                addr_side;
  logic         [SmallBucketW-1:0]                     addr_bucket;
  logic         [    SlotIdxW-1:0]                     addr_slot;
  logic                                                req_pair;
  logic                                                req_action;
  logic                                                move_ready;
  logic                                                op_ready;
  logic                                                track_side;
  logic         [SmallBucketW-1:0]                     track_bucket;
  logic         [    SlotIdxW-1:0]                     track_slot;
  logic         [             1:0][SlotsPerBucket-1:0] any_corrected;
  int unsigned                                         placed;
  int unsigned                                         refused;
  int unsigned                                         writes;
  int unsigned                                         moves;
  int unsigned                                         settle;

  fv_placer #(
      .SmallBucketW(SmallBucketW)
  ) u_fv (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .req_valid_i    (req_valid),
      .req_op_i       (req_op),
      .copy_pair_i    (copy_pair),
      .copy_bucket0_i (copy_bucket0),
      .copy_bucket1_i (copy_bucket1),
      .copy_rule_i    (copy_rule),
      .copy_payload_i (copy_payload),
      .addr_side_i    (addr_side),
      .addr_bucket_i  (addr_bucket),
      .addr_slot_i    (addr_slot),
      .req_pair_i     (req_pair),
      .req_action_i   (req_action),
      .move_ready_i   (move_ready),
      .op_ready_i     (op_ready),
      .any_corrected_i(any_corrected),
      .track_side_i   (track_side),
      .track_bucket_i (track_bucket),
      .track_slot_i   (track_slot)
  );

  // Fill a bucket with live IPv4 and IPv6 residents, free slots and now and then an
  // uncorrectable slot
  task automatic fill_bucket(input int side, input int bucket);
    for (int pair = 0; pair < SlotsPerBucket / 2; pair++) begin
      int unsigned pick;
      logic [1:0] rule;
      logic [SmallBucketW-1:0] alt;
      pick = $urandom_range(9);
      rule = 2'($urandom);
      alt  = SmallBucketW'($urandom);
      for (int half = 0; half < 2; half++) begin
        int unsigned slot;
        slot = 2 * pair + half;
        u_fv.mem_q[side][bucket][slot] = 13'($urandom);
        if (pick < 2) begin
          u_fv.mem_q[side][bucket][slot] = '0;
        end else begin
          u_fv.mem_q[side][bucket][slot].state = $urandom_range(1) ? SLOT_VALID : SLOT_PENDING;
          if (pick >= 7) begin
            u_fv.mem_q[side][bucket][slot].kind = half == 0 ? KIND_IPV6_FIRST : KIND_IPV6_SECOND;
            u_fv.mem_q[side][bucket][slot].rule = rule;
            u_fv.mem_q[side][bucket][slot].alt  = alt;
          end else begin
            u_fv.mem_q[side][bucket][slot].kind = $urandom_range(1) ? KIND_MAC : KIND_IPV4;
          end
        end
        u_fv.mem_q[side][bucket][slot].unc = $urandom_range(29) == 0;
      end
    end
  endtask

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Track completions and writes
  always @(posedge clk) begin
    if (rst_n && u_fv.done && u_fv.cur_op_q == PLACE_COPY) begin
      if (u_fv.ok) begin
        placed++;
      end else begin
        refused++;
      end
    end
    if (rst_n && u_fv.write_accept) begin
      writes++;
    end

    if (rst_n && u_fv.move_valid && move_ready) begin
      moves++;
    end
  end

  initial begin
    placed = 0;
    refused = 0;
    writes = 0;
    moves = 0;
    settle = 0;
    rst_n = 1'b0;
    req_valid = 1'b0;
    req_op = PLACE_COPY;
    {copy_pair, copy_bucket0, copy_bucket1, copy_rule, copy_payload} = '0;
    {addr_side, addr_bucket, addr_slot, req_pair, req_action} = '0;
    move_ready = 1'b0;
    op_ready = 1'b0;
    {track_side, track_bucket, track_slot} = '0;
    any_corrected = '0;
    for (int side = 0; side < 2; side++) begin
      for (int bucket = 0; bucket < NumSmall; bucket++) begin
        fill_bucket(side, bucket);
      end
    end
    @(negedge clk);
    rst_n = 1'b1;

    // Drive random requests, changing them only while the placer is idle
    // Inputs change at the falling edge, and an operation is taken at most once in OpSettleCycles
    // + 1 cycles, as the engine grants the port.
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      if (settle > 0) begin
        settle--;
      end
      op_ready = settle == 0 && $urandom_range(3) != 0;
      if (u_fv.op_valid && op_ready) begin
        settle = OpSettleCycles + 1;
      end
      move_ready = $urandom_range(1) != 0;
      any_corrected = 8'($urandom);
      track_side = 1'($urandom);
      track_bucket = SmallBucketW'($urandom);
      track_slot = SlotIdxW'($urandom);
      if (u_fv.req_ready) begin
        int unsigned pick;
        logic pair;
        logic [SlotIdxW-1:0] slot;
        pick = $urandom_range(9);
        req_valid = $urandom_range(3) == 0;
        req_op = pick < 6 ? PLACE_COPY : fa_place_op_e'(pick - 5);
        copy_pair = $urandom_range(2) == 0;
        copy_bucket0 = SmallBucketW'($urandom);
        copy_bucket1 = SmallBucketW'($urandom);
        copy_rule = 2'($urandom);
        copy_payload = 6'($urandom);
        addr_side = $urandom_range(1);
        addr_bucket = SmallBucketW'($urandom);
        pair = $urandom_range(3) == 0;
        slot = SlotIdxW'($urandom);
        req_pair = pair;
        addr_slot = pair ? {slot[1], 1'b0} : slot;
        req_action = $urandom_range(1);
      end

      // Refill a bucket between requests now and then
      if (cycle % 500 == 499 && u_fv.req_ready && !req_valid) begin
        fill_bucket($urandom_range(1), $urandom_range(NumSmall - 1));
      end
      if (cycle % 20000 == 0) begin
        $display("tb_fv_placer: cycle %0d of %0d", cycle, Cycles);
      end
    end
    $display("END tb_fv_placer (%0d copies placed, %0d refused, %0d moves, %0d bank writes)",
             placed, refused, moves, writes);
    $finish;
  end

endmodule
