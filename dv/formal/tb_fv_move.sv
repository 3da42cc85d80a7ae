// Move unit testbench for the simulator

module tb_fv_move;
  import fa_pkg::*;

  localparam int unsigned SmallBucketW = 2;
  localparam int unsigned SmallRuleW = 2;
  localparam int unsigned SmallW = 9 + SmallBucketW + SmallRuleW;
  localparam int unsigned NumSmall = 2 ** SmallBucketW;
  localparam int unsigned Sides = 2;
  localparam int unsigned Halves = 2;
  localparam int unsigned LevelW = $clog2(MaxMoves + 1);
  localparam int unsigned PathLen = MaxMoves + 1;
  localparam int unsigned Cycles = 400000;

  typedef struct packed {
    logic                    unc;
    logic                    pay_hi;
    logic [SmallBucketW-1:0] alt;
    fa_slot_kind_e           kind;
    fa_slot_state_e          state;
    logic                    action;
    logic [SmallRuleW-1:0]   rule;
    logic                    pay_mid;
    logic                    pay_lo;
  } small_t;

  logic                                                            clk = 1'b0;
  logic                                                            rst_n = 1'b0;
  logic                                                            req_valid = 1'b0;
  fa_place_op_e                                                    req_op = PLACE_COPY;
  logic                                                            copy_pair = 1'b0;
  logic         [SmallBucketW-1:0]                                 copy_bucket0 = '0;
  logic         [SmallBucketW-1:0]                                 copy_bucket1 = '0;
  logic         [  SmallRuleW-1:0]                                 copy_rule = '0;
  logic         [             5:0]                                 copy_payload = '0;
  logic                                                            addr_side = 1'b0;
  logic         [SmallBucketW-1:0]                                 addr_bucket = '0;
  logic         [    SlotIdxW-1:0]                                 addr_slot = '0;
  logic                                                            req_pair = 1'b0;
  logic                                                            req_action = 1'b0;
  logic         [      LevelW-1:0]                                 path_moves = '0;
  logic                                                            path_first_side = 1'b0;
  logic         [     PathLen-1:0][  SmallBucketW-1:0]             path_bucket = '0;
  logic         [    MaxMoves-1:0][      SlotIdxW-1:0]             path_slot = '0;
  logic         [    MaxMoves-1:0]                                 path_pair = '0;
  logic         [    MaxMoves-1:0][    SmallRuleW-1:0]             path_rule = '0;
  logic                                                            move_ready = 1'b0;
  logic                                                            op_ready = 1'b0;
  logic         [       Sides-1:0][SlotsPerBucket-1:0][SmallW-1:0] any_slot;
  logic         [       Sides-1:0][SlotsPerBucket-1:0]             any_corrected = '0;
  logic                                                            track_side = 1'b0;
  logic         [SmallBucketW-1:0]                                 track_bucket = '0;
  logic                                                            track_pair = 1'b0;
  logic         [      Halves-1:0][        SmallW-1:0]             track_value = '0;

  fv_move u_fv (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .req_valid_i      (req_valid),
      .req_op_i         (req_op),
      .copy_pair_i      (copy_pair),
      .copy_bucket0_i   (copy_bucket0),
      .copy_bucket1_i   (copy_bucket1),
      .copy_rule_i      (copy_rule),
      .copy_payload_i   (copy_payload),
      .addr_side_i      (addr_side),
      .addr_bucket_i    (addr_bucket),
      .addr_slot_i      (addr_slot),
      .req_pair_i       (req_pair),
      .req_action_i     (req_action),
      .path_moves_i     (path_moves),
      .path_first_side_i(path_first_side),
      .path_bucket_i    (path_bucket),
      .path_slot_i      (path_slot),
      .path_pair_i      (path_pair),
      .path_rule_i      (path_rule),
      .move_ready_i     (move_ready),
      .op_ready_i       (op_ready),
      .any_slot_i       (any_slot),
      .any_corrected_i  (any_corrected),
      .track_side_i     (track_side),
      .track_bucket_i   (track_bucket),
      .track_pair_i     (track_pair),
      .track_value_i    (track_value)
  );

  always #5 clk = !clk;

  // Banks of the partition, which give every read that the wrapper does not follow
  small_t mem[Sides][NumSmall][SlotsPerBucket];

  always_comb begin
    for (int side = 0; side < Sides; side++) begin
      for (int s = 0; s < SlotsPerBucket; s++) begin
        any_slot[side][s] = mem[side][u_fv.read_bucket_q[side]][s];
      end
    end
  end

  // Apply every bank write at acceptance
  always @(posedge clk) begin
    if (u_fv.write_accept) begin
      for (int s = 0; s < SlotsPerBucket; s++) begin
        mem[u_fv.write_side][u_fv.write_bucket][s] <= u_fv.new_slots[s];
      end
    end
  end

  function automatic small_t encoded(small_t slot);
    small_t fixed;
    fixed     = slot;
    fixed.unc = 1'b0;
    return fixed;
  endfunction

  function automatic small_t random_slot();
    small_t slot;
    int     pick;
    slot = small_t'($urandom);
    pick = $urandom_range(0, 9);
    if (pick < 4) begin
      slot = '0;
    end else if (pick < 8) begin
      slot.state = $urandom_range(0, 1) ? SLOT_VALID : SLOT_PENDING;
      slot.kind  = $urandom_range(0, 1) ? KIND_MAC : KIND_IPV4;
      slot       = encoded(slot);
    end else if (pick < 9) begin
      slot = encoded(slot);
    end
    return slot;
  endfunction

  function automatic small_t resident(logic [SmallRuleW-1:0] rule, fa_slot_kind_e kind,
                                      logic [SmallBucketW-1:0] alt);
    small_t slot;
    slot       = small_t'($urandom);
    slot.state = $urandom_range(0, 1) ? SLOT_VALID : SLOT_PENDING;
    slot.kind  = kind;
    slot.rule  = rule;
    slot.alt   = alt;
    return encoded(slot);
  endfunction

  // Fill a bucket with free slots, IPv4 and MAC residents, IPv6 pairs and uncorrectable slots
  task automatic fill_bucket(int side, int bucket);
    for (int s = 0; s < SlotsPerBucket; s++) begin
      mem[side][bucket][s] = random_slot();
    end
    if ($urandom_range(0, 2) == 0) begin
      int                      p;
      logic [  SmallRuleW-1:0] rule;
      logic [SmallBucketW-1:0] alt;
      p = $urandom_range(0, 1);
      rule = SmallRuleW'($urandom);
      alt = SmallBucketW'($urandom);
      mem[side][bucket][2*p] = resident(rule, KIND_IPV6_FIRST, alt);
      mem[side][bucket][2*p+1] = resident(rule, KIND_IPV6_SECOND, alt);
    end
  endtask

  // Give the halves of every IPv6 pair one alternate bucket, as the engine writes them
  task automatic share_pair_alts();
    for (int side = 0; side < Sides; side++) begin
      for (int b = 0; b < NumSmall; b++) begin
        for (int p = 0; p < SlotsPerBucket / 2; p++) begin
          small_t first;
          small_t second;
          first  = mem[side][b][2*p];
          second = mem[side][b][2*p+1];
          if (first.kind == KIND_IPV6_FIRST && second.kind == KIND_IPV6_SECOND &&
              first.rule == second.rule && first.alt != second.alt) begin
            second.alt = first.alt;
            mem[side][b][2*p+1] = encoded(second);
          end
        end
      end
    end
  endtask

  // Form a path that the search could return, with its residents in place
  task automatic plan_path();
    int unsigned order      [Sides][NumSmall];
    int unsigned moves;
    logic        first_side;

    for (int side = 0; side < Sides; side++) begin
      for (int b = 0; b < NumSmall; b++) begin
        order[side][b] = b;
      end
      order[side].shuffle();
    end
    moves           = $urandom_range(0, MaxMoves);
    first_side      = $urandom_range(0, 1);
    path_moves      = LevelW'(moves);
    path_first_side = first_side;
    path_bucket     = '0;
    path_slot       = '0;
    path_pair       = '0;
    path_rule       = '0;
    for (int i = 0; i <= int'(moves); i++) begin
      path_bucket[i] = SmallBucketW'(order[first_side^i[0]][i/2]);
    end
    copy_bucket0 = first_side ? SmallBucketW'($urandom) : path_bucket[0];
    copy_bucket1 = first_side ? path_bucket[0] : SmallBucketW'($urandom);

    for (int m = 0; m < int'(moves); m++) begin
      int side;
      int bucket;
      side         = first_side ^ m[0];
      bucket       = path_bucket[m];
      path_pair[m] = $urandom_range(0, 3) == 0;
      path_slot[m] = path_pair[m] ? SlotIdxW'(2 * $urandom_range(0, 1)) : SlotIdxW'($urandom);
      path_rule[m] = SmallRuleW'($urandom);
      if (path_pair[m]) begin
        mem[side][bucket][path_slot[m]] = resident(path_rule[m], KIND_IPV6_FIRST, path_bucket[m+1]);
        mem[side][bucket][path_slot[m]+1] =
            resident(path_rule[m], KIND_IPV6_SECOND, path_bucket[m+1]);
      end else begin
        mem[side][bucket][path_slot[m]] = resident(
            path_rule[m], $urandom_range(0, 1) ? KIND_MAC : KIND_IPV4, path_bucket[m+1]);
        // Keep a single move from splitting an IPv6 pair, which the search never does
        if (mem[side][bucket][path_slot[m]^1].kind inside {KIND_IPV6_FIRST, KIND_IPV6_SECOND}) begin
          mem[side][bucket][path_slot[m]^1] = '0;
        end
      end
      // Spoil a resident now and then, so that the unit abandons the path there
      if ($urandom_range(0, 15) == 0) begin
        mem[side][bucket][path_slot[m]].rule = ~mem[side][bucket][path_slot[m]].rule;
      end
    end
  endtask

  // Give the last bucket of the path room most of the time
  task automatic make_room();
    int side;
    int bucket;
    side   = path_first_side ^ path_moves[0];
    bucket = path_bucket[path_moves];
    if ($urandom_range(0, 7) != 0) begin
      int p;
      p = $urandom_range(0, 1);
      mem[side][bucket][2*p] = '0;
      mem[side][bucket][2*p+1] = '0;
    end
  endtask

  // Pick the slots to follow, often a resident that the path moves
  task automatic pick_tracked();
    int moves;
    moves = int'(path_moves);
    if (req_op == PLACE_COPY && moves > 0 && $urandom_range(0, 3) != 0) begin
      int m;
      m            = $urandom_range(0, moves - 1);
      track_side   = path_first_side ^ m[0];
      track_bucket = path_bucket[m];
      track_pair   = path_slot[m][1];
    end else begin
      track_side   = $urandom_range(0, 1);
      track_bucket = SmallBucketW'($urandom);
      track_pair   = $urandom_range(0, 1);
    end
    for (int h = 0; h < Halves; h++) begin
      track_value[h] = mem[track_side][track_bucket][2*track_pair+h];
    end
  endtask

  // Count what the run did
  int unsigned requests = 0;
  int unsigned placed = 0;
  int unsigned abandoned = 0;
  int unsigned moves_done = 0;
  int unsigned writes = 0;
  int unsigned pairs_moved = 0;
  int unsigned stopped = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_fv.done && u_fv.op_q == PLACE_COPY) begin
        if (u_fv.ok) begin
          placed++;
        end else begin
          abandoned++;
        end
      end
      if (u_fv.move_valid && move_ready) begin
        moves_done++;
        if (req_op == PLACE_CLEAR) begin
          stopped++;
        end
      end
      if (u_fv.write_accept) begin
        writes++;
      end
      if (u_fv.done && u_fv.tracked_q && u_fv.track_is_pair && u_fv.new_live_q == '1) begin
        pairs_moved++;
      end
    end
  end

  // Grant operations and moves at random, sometimes at once and sometimes after long waits
  // An operation is granted only after the settle window of the one before, as the engine does.
  int unsigned grant_odds = 2;
  int unsigned settle = 0;

  always @(posedge clk) begin
    if (u_fv.accept) begin
      settle <= OpSettleCycles;
    end else if (settle != 0) begin
      settle <= settle - 1;
    end
    op_ready <= settle <= 1 && !(u_fv.accept) && $urandom_range(0, grant_odds) == 0;
    move_ready <= $urandom_range(0, grant_odds) == 0;
    any_corrected <= ($bits(any_corrected))'({$urandom, $urandom});
  end

  initial begin
    for (int side = 0; side < Sides; side++) begin
      for (int b = 0; b < NumSmall; b++) begin
        fill_bucket(side, b);
      end
    end
    share_pair_alts();

    @(posedge clk);
    #1 rst_n = 1'b1;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      if (cycle % 10000 == 0) begin
        grant_odds = $urandom_range(0, 6);
        $display("tb_fv_move: cycle %0d, %0d requests, %0d placed, %0d moves", cycle, requests,
                 placed, moves_done);
      end
      // Take the request down once the unit has taken it
      if (req_valid && !u_fv.req_ready) begin
        req_valid = 1'b0;
      end
      // Acknowledge a move now and then with PLACE_CLEAR, which stops the path at the next step
      if (!req_valid && !u_fv.req_ready) begin
        req_op = $urandom_range(0, 15) == 0 ? PLACE_CLEAR : PLACE_COPY;
      end
      if (!req_valid && u_fv.req_ready && !u_fv.done && $urandom_range(0, 3) == 0) begin
        // Refill a bucket between requests now and then
        if ($urandom_range(0, 3) == 0) begin
          fill_bucket($urandom_range(0, 1), $urandom_range(0, NumSmall - 1));
        end
        case ($urandom_range(
            0, 9
        ))
          0: req_op = PLACE_CLEAR;
          1: req_op = PLACE_VERIFY;
          2: req_op = PLACE_MAKE_VALID;
          3: req_op = PLACE_SET_ACTION;
          default: req_op = PLACE_COPY;
        endcase
        copy_pair    = $urandom_range(0, 3) == 0;
        copy_rule    = SmallRuleW'($urandom);
        copy_payload = 6'($urandom);
        addr_side    = $urandom_range(0, 1);
        addr_bucket  = SmallBucketW'($urandom);
        req_pair     = $urandom_range(0, 3) == 0;
        addr_slot    = req_pair ? SlotIdxW'(2 * $urandom_range(0, 1)) : SlotIdxW'($urandom);
        req_action   = $urandom_range(0, 1);
        plan_path();
        make_room();
        share_pair_alts();
        pick_tracked();
        req_valid = 1'b1;
        requests++;
      end
    end

    $display(
        "END requests %0d placed %0d abandoned %0d stopped %0d moves %0d writes %0d pairs_moved %0d",
        requests, placed, abandoned, stopped, moves_done, writes, pairs_moved);
    $finish;
  end

endmodule
