// Relocation path search

`include "fa_assert.svh"

module fa_place_search
  import fa_pkg::*;
#(
    localparam int unsigned Sides          = 2,
    localparam int unsigned PairsPerBucket = SlotsPerBucket / 2,
    localparam int unsigned LevelW         = $clog2(MaxMoves + 1),
    localparam int unsigned NumCands       = Sides * SlotsPerBucket,
    localparam int unsigned CandIdxW       = $clog2(NumCands),
    localparam int unsigned DeepLevels     = MaxMoves - 1
) (
    input  logic                                                                clk_i,
    input  logic                                                                rst_ni,
    // Start with the summaries of A (side 0) and B (side 1) on the summary inputs
    input  logic                                                                start_i,
    input  logic                                                                copy_pair_i,
    input  logic           [BucketIdxW-1:0]                                     bucket_a_i,
    input  logic           [BucketIdxW-1:0]                                     bucket_b_i,
    // Read of a candidate's own bucket and its alternate, one per side
    output logic                                                                rd_req_o,
    output logic           [     Sides-1:0][    BucketIdxW-1:0]                 rd_bucket_o,
    // Bucket summaries
    input  logic                                                                sum_valid_i,
    input  logic           [     Sides-1:0][SlotsPerBucket-1:0]                 free_i,
    input  logic           [     Sides-1:0][SlotsPerBucket-1:0]                 single_i,
    input  logic           [     Sides-1:0][PairsPerBucket-1:0]                 pair_i,
    input  logic           [     Sides-1:0][SlotsPerBucket-1:0][BucketIdxW-1:0] alt_i,
    // Buckets straight from the banks, for the rule number of the candidate
    input  logic                                                                capture_i,
    input  fa_bucket_t                                                          bucket_i   [Sides],
    output logic                                                                done_o,
    output logic                                                                found_o,
    output fa_place_path_t                                                      path_o
);

  localparam logic [LevelW-1:0] FirstLevel = LevelW'(1);
  localparam logic [LevelW-1:0] LastLevel = LevelW'(MaxMoves);

  typedef enum logic [2:0] {
    SR_IDLE,
    SR_PICK,
    SR_ISSUE,
    SR_WAIT,
    SR_POP
  } state_e;

  // A level first looks at the alternate of each candidate, then descends through each in turn
  typedef enum logic {
    PH_LOOK,
    PH_DESCEND
  } phase_e;

  state_e                                                                  state_q;
  phase_e                                                                  phase_q;
  logic                                                                    idle_q;
  logic           [      MaxMoves-1:0]                                     wait_level_q;
  logic           [        LevelW-1:0]                                     level_q;
  logic           [      NumCands-1:0]                                     look_todo_q;
  logic                                                                    done_q;
  logic                                                                    found_q;
  fa_place_path_t                                                          path_q;

  // Level 1: candidates of A (0 to 3) and B (4 to 7)
  logic           [    BucketIdxW-1:0]                                     bucket_a_q;
  logic           [    BucketIdxW-1:0]                                     bucket_b_q;
  logic           [      NumCands-1:0]                                     top_todo_q;
  logic           [      NumCands-1:0]                                     top_pair_q;
  logic           [      NumCands-1:0][    BucketIdxW-1:0]                 top_alt_q;

  // Levels 2 to 4: the bucket descended into and its candidates
  logic           [    DeepLevels-1:0][    BucketIdxW-1:0]                 deep_bucket_q;
  logic           [    DeepLevels-1:0]                                     deep_side_q;
  logic           [    DeepLevels-1:0][SlotsPerBucket-1:0]                 deep_todo_q;
  logic           [    DeepLevels-1:0][SlotsPerBucket-1:0]                 deep_pair_q;
  logic           [    DeepLevels-1:0][SlotsPerBucket-1:0][BucketIdxW-1:0] deep_alt_q;

  // Candidate being read
  logic           [      CandIdxW-1:0]                                     cur_idx_q;
  logic                                                                    cur_side_q;
  logic                                                                    alt_side_q;
  logic           [         RuleW-1:0]                                     cur_rule_q;
  logic                                                                    cur_pair_q;
  logic           [    BucketIdxW-1:0]                                     cur_own_q;
  logic           [    BucketIdxW-1:0]                                     cur_alt_q;

  logic           [         Sides-1:0]                                     start_room;
  logic                                                                    start_take_b;
  logic           [      NumCands-1:0]                                     start_cand;
  logic           [      NumCands-1:0]                                     start_pair;
  logic           [      NumCands-1:0][    BucketIdxW-1:0]                 start_alt;
  logic           [      NumCands-1:0]                                     level_todo;
  logic           [      NumCands-1:0]                                     pick_todo;
  logic           [      CandIdxW-1:0]                                     pick_idx;
  logic                                                                    pick_side;
  logic                                                                    pick_pair;
  logic           [    BucketIdxW-1:0]                                     pick_own;
  logic           [    BucketIdxW-1:0]                                     pick_alt;
  logic           [SlotsPerBucket-1:0]                                     alt_free;
  logic                                                                    eval_room;
  logic           [SlotsPerBucket-1:0]                                     next_cand;
  logic           [SlotsPerBucket-1:0]                                     next_pair;
  logic           [      NumCands-1:0]                                     cur_bit;
  logic           [      NumCands-1:0]                                     todo_left;
  logic           [        LevelW-1:0]                                     pop_level;
  logic           [      NumCands-1:0]                                     pop_todo;
  logic                                                                    start_load;
  logic                                                                    take_move;
  logic           [      MaxMoves-1:0]                                     move_load;
  logic                                                                    moves_load;

  // Room and residents of one bucket
  function automatic logic has_room(logic [SlotsPerBucket-1:0] free, logic pair);
    return pair ? ((free[0] && free[1]) || (free[2] && free[3])) : (free != '0);
  endfunction

  function automatic logic resident_pair(logic [PairsPerBucket-1:0] pair, int unsigned s);
    return (s % 2 == 0) && pair[s/2];
  endfunction

  // A resident makes room when the bucket has room once it is taken out
  function automatic logic [SlotsPerBucket-1:0] makes_room(
      logic [SlotsPerBucket-1:0] free, logic [SlotsPerBucket-1:0] single,
      logic [PairsPerBucket-1:0] pair, logic copy_pair);
    logic [SlotsPerBucket-1:0] room;
    for (int s = 0; s < SlotsPerBucket; s++) begin
      logic [SlotsPerBucket-1:0] out;
      out = '0;
      out[s] = 1'b1;
      if (resident_pair(pair, s)) begin
        out[s+1] = 1'b1;
      end
      room[s] = (single[s] || resident_pair(pair, s)) && has_room(free | out, copy_pair);
    end
    return room;
  endfunction

  // A bucket is on the path when it is A, B or a bucket descended into above the next level
  function automatic logic on_path(logic side, logic [BucketIdxW-1:0] bucket);
    logic hit;
    hit = side ? (bucket == bucket_b_q) : (bucket == bucket_a_q);
    for (int d = 0; d < DeepLevels; d++) begin
      if (LevelW'(d + 2) <= level_q && deep_side_q[d] == side && deep_bucket_q[d] == bucket) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  // Choose A or B, or list the level-1 candidates
  always_comb begin
    for (int side = 0; side < Sides; side++) begin
      logic [SlotsPerBucket-1:0] room;
      logic [BucketIdxW-1:0] other;
      start_room[side] = has_room(free_i[side], copy_pair_i);
      room = makes_room(free_i[side], single_i[side], pair_i[side], copy_pair_i);
      other = side == 0 ? bucket_b_i : bucket_a_i;
      for (int s = 0; s < SlotsPerBucket; s++) begin
        start_cand[side*SlotsPerBucket+s] = room[s] && (alt_i[side][s] != other);
        start_pair[side*SlotsPerBucket+s] = resident_pair(pair_i[side], s);
        start_alt[side*SlotsPerBucket+s]  = alt_i[side][s];
      end
    end
    start_take_b = start_room[1] &&
        (!start_room[0] || ($countones(free_i[1]) > $countones(free_i[0])));
  end

  // Pick the lowest candidate left at the level
  always_comb begin
    level_todo = top_todo_q;
    for (int d = 0; d < DeepLevels; d++) begin
      if (level_q == LevelW'(d + 2)) begin
        level_todo = NumCands'(deep_todo_q[d]);
      end
    end
    pick_todo = phase_q == PH_LOOK ? look_todo_q : level_todo;
    pick_idx  = '0;
    for (int i = NumCands - 1; i >= 0; i--) begin
      if (pick_todo[i]) begin
        pick_idx = CandIdxW'(i);
      end
    end
    pick_side = pick_idx[CandIdxW-1];
    pick_own  = pick_side ? bucket_b_q : bucket_a_q;
    pick_pair = top_pair_q[pick_idx];
    pick_alt  = top_alt_q[pick_idx];
    for (int d = 0; d < DeepLevels; d++) begin
      if (level_q == LevelW'(d + 2)) begin
        pick_side = deep_side_q[d];
        pick_own  = deep_bucket_q[d];
        pick_pair = deep_pair_q[d][pick_idx[SlotIdxW-1:0]];
        pick_alt  = deep_alt_q[d][pick_idx[SlotIdxW-1:0]];
      end
    end
  end

  // Judge the alternate just read, and list the residents that could make room in it
  assign alt_free  = free_i[alt_side_q];
  assign eval_room = has_room(alt_free, cur_pair_q);

  always_comb begin
    logic [SlotsPerBucket-1:0] room;
    room = makes_room(alt_free, single_i[alt_side_q], pair_i[alt_side_q], cur_pair_q);
    for (int s = 0; s < SlotsPerBucket; s++) begin
      next_cand[s] = room[s] && !on_path(cur_side_q, alt_i[alt_side_q][s]);
      next_pair[s] = resident_pair(pair_i[alt_side_q], s);
    end
  end

  assign cur_bit   = NumCands'(1) << cur_idx_q;
  assign todo_left = level_todo & ~cur_bit;

  // Find the level to go back to
  always_comb begin
    pop_level = level_q - 1'b1;
    pop_todo  = top_todo_q;
    for (int d = 0; d < DeepLevels; d++) begin
      if (pop_level == LevelW'(d + 2)) begin
        pop_todo = NumCands'(deep_todo_q[d]);
      end
    end
  end

  // Step through the levels
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= SR_IDLE;
      phase_q       <= PH_LOOK;
      idle_q        <= 1'b1;
      wait_level_q  <= '0;
      level_q       <= FirstLevel;
      look_todo_q   <= '0;
      done_q        <= 1'b0;
      found_q       <= 1'b0;
      bucket_a_q    <= '0;
      bucket_b_q    <= '0;
      top_todo_q    <= '0;
      top_pair_q    <= '0;
      top_alt_q     <= '0;
      deep_bucket_q <= '0;
      deep_side_q   <= '0;
      deep_todo_q   <= '0;
      deep_pair_q   <= '0;
      deep_alt_q    <= '0;
      cur_idx_q     <= '0;
      cur_side_q    <= 1'b0;
      alt_side_q    <= 1'b1;
      cur_pair_q    <= 1'b0;
      cur_own_q     <= '0;
      cur_alt_q     <= '0;
    end else begin
      done_q <= 1'b0;
      case (state_q)
        SR_IDLE: begin
          if (start_i) begin
            bucket_a_q  <= bucket_a_i;
            bucket_b_q  <= bucket_b_i;
            level_q     <= FirstLevel;
            phase_q     <= PH_LOOK;
            look_todo_q <= start_cand;
            top_todo_q  <= start_cand;
            top_pair_q  <= start_pair;
            top_alt_q   <= start_alt;
            if (start_room != '0 || start_cand == '0) begin
              done_q  <= 1'b1;
              found_q <= start_room != '0;
            end else begin
              state_q <= SR_PICK;
              idle_q  <= 1'b0;
            end
          end
        end

        SR_PICK: begin
          cur_idx_q  <= pick_idx;
          cur_side_q <= pick_side;
          alt_side_q <= !pick_side;
          cur_pair_q <= pick_pair;
          cur_own_q  <= pick_own;
          cur_alt_q  <= pick_alt;
          state_q    <= SR_ISSUE;
        end

        SR_ISSUE: begin
          for (int m = 0; m < MaxMoves; m++) begin
            wait_level_q[m] <= level_q == LevelW'(m + 1);
          end
          state_q <= SR_WAIT;
        end

        SR_WAIT: begin
          if (sum_valid_i) begin
            wait_level_q <= '0;
            if (phase_q == PH_LOOK) begin
              look_todo_q <= look_todo_q & ~cur_bit;
              if (eval_room) begin
                done_q  <= 1'b1;
                found_q <= 1'b1;
                state_q <= SR_IDLE;
                idle_q  <= 1'b1;
              end else if ((look_todo_q & ~cur_bit) != '0) begin
                state_q <= SR_PICK;
              end else if (level_q != LastLevel) begin
                phase_q <= PH_DESCEND;
                state_q <= SR_PICK;
              end else begin
                state_q <= SR_POP;
              end
            end else begin
              // Use up the candidate, then enter its alternate when that lists any candidate
              if (level_q == FirstLevel) begin
                top_todo_q <= top_todo_q & ~cur_bit;
              end
              for (int d = 0; d < DeepLevels; d++) begin
                if (level_q == LevelW'(d + 2)) begin
                  deep_todo_q[d] <= deep_todo_q[d] & ~cur_bit[SlotsPerBucket-1:0];
                end
              end
              if (next_cand != '0) begin
                for (int d = 0; d < DeepLevels; d++) begin
                  if (level_q == LevelW'(d + 1)) begin
                    deep_bucket_q[d] <= cur_alt_q;
                    deep_side_q[d]   <= alt_side_q;
                    deep_todo_q[d]   <= next_cand;
                    deep_pair_q[d]   <= next_pair;
                    deep_alt_q[d]    <= alt_i[alt_side_q];
                  end
                end
                level_q     <= level_q + 1'b1;
                phase_q     <= PH_LOOK;
                look_todo_q <= NumCands'(next_cand);
                state_q     <= SR_PICK;
              end else if (todo_left != '0) begin
                state_q <= SR_PICK;
              end else begin
                state_q <= SR_POP;
              end
            end
          end
        end

        SR_POP: begin
          if (level_q == FirstLevel) begin
            done_q  <= 1'b1;
            found_q <= 1'b0;
            state_q <= SR_IDLE;
            idle_q  <= 1'b1;
          end else begin
            level_q <= pop_level;
            phase_q <= PH_DESCEND;
            state_q <= pop_todo != '0 ? SR_PICK : SR_POP;
          end
        end

        default: begin
          state_q      <= SR_IDLE;
          idle_q       <= 1'b1;
          wait_level_q <= '0;
        end
      endcase
    end
  end

  // Path load enables, one per move
  // Take them from idle_q and wait_level_q, which are kept beside state_q, because a decode of
  // state_q that reached all 108 path bits missed setup at 575 MHz.
  assign start_load = start_i && idle_q;
  assign take_move = sum_valid_i && (phase_q == PH_DESCEND || eval_room);
  assign moves_load = start_load ||
      (wait_level_q != '0 && sum_valid_i && phase_q == PH_LOOK && eval_room);

  always_comb begin
    for (int m = 0; m < MaxMoves; m++) begin
      move_load[m] = start_load || (wait_level_q[m] && take_move);
    end
  end

  // Clear the path at the start, and take each candidate that ends or extends it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      path_q <= '0;
    end else begin
      if (move_load[0]) begin
        path_q.first_side <= wait_level_q[0] ? cur_side_q : start_take_b;
        path_q.bucket[0]  <= wait_level_q[0] ? cur_own_q : (start_take_b ? bucket_b_i : bucket_a_i);
      end
      for (int m = 0; m < MaxMoves; m++) begin
        if (move_load[m]) begin
          path_q.slot[m]     <= wait_level_q[m] ? cur_idx_q[SlotIdxW-1:0] : '0;
          path_q.pair[m]     <= wait_level_q[m] && cur_pair_q;
          path_q.rule[m]     <= wait_level_q[m] ? cur_rule_q : '0;
          path_q.bucket[m+1] <= wait_level_q[m] ? cur_alt_q : '0;
        end
      end
      if (moves_load) begin
        path_q.moves <= wait_level_q != '0 ? level_q : '0;
      end
    end
  end

  // Take the candidate's rule number as its own bucket is read
  // The side and slot selects come from flops, so only two small multiplexers follow the macro
  // outputs.
  always_ff @(posedge clk_i) begin
    if (capture_i && state_q == SR_WAIT) begin
      cur_rule_q <= bucket_i[cur_side_q][cur_idx_q[SlotIdxW-1:0]].rule;
    end
  end

  // Ask for the candidate's own bucket and its alternate
  assign rd_req_o = state_q == SR_ISSUE;
  always_comb begin
    rd_bucket_o = '0;
    rd_bucket_o[cur_side_q] = cur_own_q;
    rd_bucket_o[!cur_side_q] = cur_alt_q;
  end

  assign done_o  = done_q;
  assign found_o = found_q;
  assign path_o  = path_q;

`ifndef SYNTHESIS
  localparam int unsigned MaxReads = 848;

  int unsigned reads_q;
  logic        alt_on_path;
  logic        path_repeats;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_q <= 0;
    end else if (start_i) begin
      reads_q <= 0;
    end else if (rd_req_o) begin
      reads_q <= reads_q + 1;
    end
  end

  assign alt_on_path = on_path(!cur_side_q, cur_alt_q);

  always_comb begin
    path_repeats = 1'b0;
    for (int i = 0; i <= MaxMoves; i++) begin
      for (int j = i + 2; j <= MaxMoves; j += 2) begin
        if (j <= int'(path_o.moves) && path_o.bucket[i] == path_o.bucket[j]) begin
          path_repeats = 1'b1;
        end
      end
    end
    if (path_o.moves != '0 && path_o.bucket[1] == (path_o.first_side ? bucket_a_q : bucket_b_q)) begin
      path_repeats = 1'b1;
    end
  end

  `FA_ASSERT(ReadsBounded, rd_req_o |-> reads_q < MaxReads, clk_i, rst_ni)
  `FA_ASSERT(AlternateOffPath, rd_req_o |-> !alt_on_path, clk_i, rst_ni)
  `FA_ASSERT(FoundPathDistinct, done_o && found_o |-> !path_repeats, clk_i, rst_ni)
`endif

  `FA_ASSERT(StartWhenIdle, start_i |-> state_q == SR_IDLE, clk_i, rst_ni)
  `FA_ASSERT(IdleFlagMatches, idle_q == (state_q == SR_IDLE), clk_i, rst_ni)
  `FA_ASSERT(WaitLevelMatches,
             wait_level_q == (state_q == SR_WAIT ? MaxMoves'(1) << (level_q - 1'b1) : '0), clk_i,
             rst_ni)
  `FA_ASSERT(PickHasCandidate, state_q == SR_PICK |-> pick_todo != '0, clk_i, rst_ni)
  `FA_ASSERT(LookWithinLevel,
             state_q != SR_IDLE && phase_q == PH_LOOK |-> (look_todo_q & ~level_todo) == '0, clk_i,
             rst_ni)
  `FA_ASSERT(LevelInRange, state_q != SR_IDLE |-> level_q >= FirstLevel && level_q <= LastLevel,
             clk_i, rst_ni)
  `FA_ASSERT(
      DeepCandsInBucket,
      state_q != SR_IDLE && level_q != FirstLevel |-> pick_todo[NumCands-1:SlotsPerBucket] == '0,
      clk_i, rst_ni)
  `FA_ASSERT(FoundMovesBounded, done_o && found_o |-> path_o.moves <= LastLevel, clk_i, rst_ni)
  `FA_ASSERT(SidesApart, state_q != SR_IDLE |-> alt_side_q != cur_side_q, clk_i, rst_ni)
  `FA_ASSERT(NoReadWhileWaiting, state_q == SR_WAIT |-> !rd_req_o, clk_i, rst_ni)
  `FA_ASSERT_KNOWN(DoneKnown, done_o, clk_i, rst_ni)
  `FA_ASSERT_KNOWN(ReadKnown, rd_req_o, clk_i, rst_ni)
  `FA_COVER(DirectChoice, done_o && found_o && path_o.moves == '0, clk_i, rst_ni)
  `FA_COVER(FourMoves, done_o && found_o && path_o.moves == LastLevel, clk_i, rst_ni)
  `FA_COVER(Backtracked, state_q == SR_POP && level_q != FirstLevel, clk_i, rst_ni)
  `FA_COVER(SearchFails, done_o && !found_o, clk_i, rst_ni)

endmodule
