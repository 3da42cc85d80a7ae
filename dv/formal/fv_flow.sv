// Key flow proof

module fv_flow
  import fa_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,
    input logic key_valid_i,
    input logic mark_i,
    input logic result_ready_i,
    input logic op_valid_i,
    input logic scrub_valid_i
);

  localparam int unsigned CountW = 6;
  localparam int unsigned AgeW = 6;
  localparam int unsigned WaitW = 7;

  // The lookup between S1 and the FIFO write is a delay line: S1 in c1, write in c20
  localparam int unsigned S1ToPush = Latency - 2;

  // An op that has waited this many cycles and sees a key accepted closes the key port
  localparam int unsigned GuardAt = GuardWait - 1;

  logic                          started_q = 1'b0;
  logic                          key_ready;
  logic                          key_fire;
  fa_key_t                       key;
  logic                          op_ready;
  logic                          scrub_ready;
  logic                          guard_taken;
  fa_stage_kind_e                s1_kind;
  fa_op_t                        s1_op;
  fa_key_t                       s1_key;
  logic           [S1ToPush-1:0] line_valid_q;
  logic           [S1ToPush-1:0] line_tag_q;
  fa_result_t                    push_result;
  logic                          result_valid;
  fa_result_t                    result;
  logic                          pop;
  logic                          head_tag;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Carry only the tracked mark in the key, and mark one key at a time
  logic tracked_live_q;

  always_comb begin
    key = '0;
    key.frame_len[0] = mark_i && !tracked_live_q;
  end

  assign key_fire = key_valid_i && key_ready;

  fa_slot_arbiter u_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (enable_i),
      .key_valid_i  (key_valid_i),
      .key_ready_o  (key_ready),
      .key_i        (key),
      .result_pop_i (pop),
      .op_valid_i   (op_valid_i),
      .op_i         ('0),
      .op_ready_o   (op_ready),
      .scrub_valid_i(scrub_valid_i),
      .scrub_index_i('0),
      .scrub_ready_o(scrub_ready),
      .guard_taken_o(guard_taken),
      .s1_kind_o    (s1_kind),
      .s1_op_o      (s1_op),
      .s1_key_o     (s1_key)
  );

  // Delay keys from S1 to the FIFO write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_valid_q <= '0;
      line_tag_q   <= '0;
    end else begin
      line_valid_q <= {line_valid_q[S1ToPush-2:0], s1_kind == SLOT_IS_KEY};
      line_tag_q   <= {line_tag_q[S1ToPush-2:0], s1_key.frame_len[0]};
    end
  end

  always_comb begin
    push_result = '0;
    push_result.rule[0] = line_tag_q[S1ToPush-1];
  end

  fa_result_fifo u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (line_valid_q[S1ToPush-1]),
      .push_data_i(push_result),
      .valid_o    (result_valid),
      .ready_i    (result_ready_i),
      .data_o     (result)
  );

  assign pop = result_valid && result_ready_i;
  assign head_tag = result.rule[0];

  // Count keys in flight, N(t) of the credit rule
  logic [CountW-1:0] in_flight_q;
  logic              enable_q;
  logic              ready_always_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q    <= '0;
      enable_q       <= 1'b0;
      ready_always_q <= 1'b1;
    end else begin
      in_flight_q    <= in_flight_q + CountW'(key_fire) - CountW'(pop);
      enable_q       <= enable_i;
      ready_always_q <= ready_always_q && result_ready_i;
    end
  end

  // Count the cycles an op waits behind a key in S1, and mark the guard slot
  logic             key_in_s1_q;
  logic             op_waits;
  logic [WaitW-1:0] waited_q;
  logic [WaitW-1:0] waited;
  logic             guard_q;
  logic             guard;

  assign op_waits = op_valid_i && key_in_s1_q;
  assign waited = op_waits ? waited_q + WaitW'(1) : '0;
  assign guard = key_fire && op_waits && waited == WaitW'(GuardAt);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_in_s1_q <= 1'b0;
      waited_q    <= '0;
      guard_q     <= 1'b0;
    end else begin
      key_in_s1_q <= key_fire;
      waited_q    <= waited;
      guard_q     <= guard;
    end
  end

  // Follow one marked key: pops due before it and its age
  logic              tracked_fire;
  logic [CountW-1:0] ahead_q;
  logic [  AgeW-1:0] age_q;

  assign tracked_fire = key_fire && key.frame_len[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_live_q <= 1'b0;
      ahead_q        <= '0;
      age_q          <= '0;
    end else if (tracked_fire) begin
      tracked_live_q <= 1'b1;
      ahead_q        <= in_flight_q - CountW'(pop);
      age_q          <= AgeW'(1);
    end else if (tracked_live_q) begin
      if (pop && ahead_q == '0) begin
        tracked_live_q <= 1'b0;
      end
      if (pop && ahead_q != '0) begin
        ahead_q <= ahead_q - CountW'(1);
      end
      if (age_q != '1) begin
        age_q <= age_q + AgeW'(1);
      end
    end
  end

  // Sum up the items in flight and find the tracked key among them
  localparam int unsigned PtrW = $clog2(ResultFifoDepth);

  logic [CountW-1:0] fifo_count;
  logic [CountW-1:0] line_count;
  logic [CountW-1:0] tagged_count;
  logic              tagged_placed;

  logic [  PtrW-1:0] wr_expected;

  assign fifo_count = CountW'(u_fifo.count_q);

  always_comb begin
    wr_expected = u_fifo.rd_ptr_q + PtrW'(u_fifo.count_q);
    if (CountW'(u_fifo.rd_ptr_q) + fifo_count >= CountW'(ResultFifoDepth)) begin
      wr_expected = u_fifo.rd_ptr_q + PtrW'(u_fifo.count_q) - PtrW'(ResultFifoDepth);
    end
  end

  always_comb begin
    logic [CountW-1:0] older;
    logic [  PtrW-1:0] index;

    line_count = '0;
    for (int i = 0; i < S1ToPush; i++) begin
      line_count += CountW'(line_valid_q[i]);
    end

    tagged_count  = '0;
    tagged_placed = 1'b1;
    if (key_in_s1_q && s1_key.frame_len[0]) begin
      tagged_count += CountW'(1);
      tagged_placed &= ahead_q == fifo_count + line_count && age_q == AgeW'(1);
    end
    older = '0;
    for (int i = S1ToPush - 1; i >= 0; i--) begin
      if (line_valid_q[i] && line_tag_q[i]) begin
        tagged_count += CountW'(1);
        tagged_placed &= ahead_q == fifo_count + older && age_q == AgeW'(i + 2);
      end
      older += CountW'(line_valid_q[i]);
    end
    for (int p = 0; p < ResultFifoDepth; p++) begin
      index = u_fifo.rd_ptr_q + PtrW'(p);
      if (u_fifo.rd_ptr_q >= PtrW'(ResultFifoDepth - p)) begin
        index = u_fifo.rd_ptr_q - PtrW'(ResultFifoDepth - p);
      end
      if (CountW'(p) < fifo_count && u_fifo.mem_q[index].rule[0]) begin
        tagged_count += CountW'(1);
        tagged_placed &= ahead_q == CountW'(p) && age_q >= AgeW'(Latency);
      end
    end
  end

  // Constrain the stream
  EnvReset :
  assume property (@(posedge clk_i) rst_ni == started_q);

  // Check the credit rule and the key port
  CreditsNeverExceeded :
  assert property (@(posedge clk_i) !rst_ni || in_flight_q <= CountW'(ResultFifoDepth));
  ReadyFollowsCredits :
  assert property (@(posedge clk_i)
      !rst_ni ||
      key_ready == (enable_q && in_flight_q < CountW'(ResultFifoDepth) && !guard_q));
  NoCreditWaitAtFullRate :
  assert property (@(posedge clk_i) !(rst_ni && ready_always_q) || in_flight_q <= CountW'(Latency));

  // Check the order of S1 and the guard slot
  SlotGrantOrder :
  assert property (@(posedge clk_i)
      !rst_ni ||
      (s1_kind == (key_in_s1_q ? SLOT_IS_KEY : (op_valid_i || scrub_valid_i) ? SLOT_IS_OP :
                   SLOT_IS_BUBBLE) &&
       op_ready == (op_valid_i && !key_in_s1_q) &&
       scrub_ready == (scrub_valid_i && !op_valid_i && !key_in_s1_q)));
  OpWaitBound :
  assert property (@(posedge clk_i) !rst_ni || waited < WaitW'(GuardWait + 1));

  // Check that the tracked key leaves once, in order, at the fixed latency
  PopInOrder :
  assert property (@(posedge clk_i)
      !(rst_ni && pop) || head_tag == (tracked_live_q && ahead_q == '0));
  NoEarlyResult :
  assert property (@(posedge clk_i)
      !(rst_ni && result_valid && head_tag) || (tracked_live_q && age_q >= AgeW'(Latency)));
  ResultAtLatency :
  assert property (@(posedge clk_i)
      !(rst_ni && tracked_live_q && ahead_q == '0 && age_q >= AgeW'(Latency)) ||
      (result_valid && head_tag));

  // Lemmas for the induction: the count, the pointers, the arbiter state and the tracked key
  InFlightSum :
  assert property (@(posedge clk_i)
      !rst_ni || in_flight_q == CountW'(key_in_s1_q) + line_count + fifo_count);
  FifoPointers :
  assert property (@(posedge clk_i)
      !rst_ni ||
      (u_fifo.rd_ptr_q < PtrW'(ResultFifoDepth) &&
       u_fifo.wr_ptr_q == wr_expected));
  ArbiterState :
  assert property (@(posedge clk_i)
      !rst_ni ||
      (u_arbiter.credits_q == 5'(ResultFifoDepth - in_flight_q) &&
       u_arbiter.key_in_s1_q == key_in_s1_q && WaitW'(u_arbiter.wait_q) == waited_q &&
       u_arbiter.guard_q == guard_q));
  TrackedPlaced :
  assert property (@(posedge clk_i)
      !rst_ni || (tagged_count == CountW'(tracked_live_q) && tagged_placed));

  // Reach a full FIFO, the guard, and a tracked key behind a full backlog
  FifoFull :
  cover property (@(posedge clk_i) rst_ni && in_flight_q == CountW'(ResultFifoDepth) && pop);
  GuardTaken :
  cover property (@(posedge clk_i) rst_ni && guard_q && guard_taken && op_valid_i);
  OpWaitedLongest :
  cover property (@(posedge clk_i) rst_ni && op_ready && waited_q == WaitW'(GuardWait));
  TrackedBehindBacklog :
  cover property (@(posedge clk_i)
      rst_ni && pop && head_tag && age_q > AgeW'(Latency) && in_flight_q > CountW'(Latency));
  TrackedAtLatency :
  cover property (@(posedge clk_i) rst_ni && pop && head_tag && age_q == AgeW'(Latency));
  FullRateBacklog :
  cover property (@(posedge clk_i) rst_ni && ready_always_q && in_flight_q == CountW'(Latency));

endmodule
