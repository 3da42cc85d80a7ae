// Relocation path search

`include "fa_assert.svh"

module fa_place_search
  import fa_pkg::*;
#(
    localparam int unsigned Sides          = 2,
    localparam int unsigned PairsPerBucket = SlotsPerBucket / 2,
    localparam int unsigned LevelW         = $clog2(MaxMoves + 1),
    localparam int unsigned PathLen        = MaxMoves + 1,
    localparam int unsigned NumCands       = Sides * SlotsPerBucket,
    localparam int unsigned CandIdxW       = $clog2(NumCands),
    localparam int unsigned MoveIdxW       = $clog2(MaxMoves)
) (
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    // Start with the summaries of A (side 0) and B (side 1) on the summary inputs
    input  logic                                                      start_i,
    input  logic                                                      copy_pair_i,
    input  logic [BucketIdxW-1:0]                                     bucket_a_i,
    input  logic [BucketIdxW-1:0]                                     bucket_b_i,
    // Reads of alternate buckets, one bucket per side
    output logic                                                      rd_req_o,
    output logic [     Sides-1:0]                                     rd_side_o,
    output logic [     Sides-1:0][    BucketIdxW-1:0]                 rd_bucket_o,
    // Bucket summaries
    input  logic                                                      sum_valid_i,
    input  logic [     Sides-1:0][SlotsPerBucket-1:0]                 free_i,
    input  logic [     Sides-1:0][SlotsPerBucket-1:0]                 single_i,
    input  logic [     Sides-1:0][PairsPerBucket-1:0]                 pair_i,
    input  logic [     Sides-1:0][SlotsPerBucket-1:0][BucketIdxW-1:0] alt_i,
    // Path: move m takes the resident at path_slot_o[m] of bucket m to bucket m + 1
    output logic                                                      done_o,
    output logic                                                      found_o,
    output logic [    LevelW-1:0]                                     moves_o,
    output logic                                                      first_side_o,
    output logic [   PathLen-1:0][    BucketIdxW-1:0]                 path_bucket_o,
    output logic [  MaxMoves-1:0][      SlotIdxW-1:0]                 path_slot_o,
    output logic [  MaxMoves-1:0]                                     path_pair_o
);

  localparam logic [LevelW-1:0] FirstLevel = LevelW'(1);
  localparam logic [LevelW-1:0] LastLevel = LevelW'(MaxMoves);

  typedef enum logic [2:0] {
    SR_IDLE,
    SR_PICK,
    SR_WAIT,
    SR_DECIDE,
    SR_NEXT
  } state_e;

  // Resident layout of one bucket
  typedef struct packed {
    logic [SlotsPerBucket-1:0]                 free;
    logic [SlotsPerBucket-1:0]                 single;
    logic [PairsPerBucket-1:0]                 pair;
    logic [SlotsPerBucket-1:0][BucketIdxW-1:0] alt;
  } layout_t;

  state_e                                       state_q;
  state_e                                       state_d;
  logic    [        LevelW-1:0]                 level_q;
  logic    [      NumCands-1:0]                 cand_q;
  logic    [      NumCands-1:0]                 todo_q;
  logic    [      NumCands-1:0]                 cand_pair_q;
  logic    [      NumCands-1:0][BucketIdxW-1:0] cand_alt_q;
  logic    [      NumCands-1:0]                 room_q;
  logic    [      NumCands-1:0]                 descend_q;
  logic    [         Sides-1:0]                 level_side_q;
  logic    [      SlotIdxW-1:0]                 read_slot_q;
  logic                                         saved_valid_q;
  logic    [      CandIdxW-1:0]                 saved_idx_q;
  layout_t                                      saved_q;
  logic    [    BucketIdxW-1:0]                 bucket_a_q;
  logic    [    BucketIdxW-1:0]                 bucket_b_q;
  logic    [       PathLen-1:0]                 visited_q;
  logic                                         first_side_q;
  logic    [       PathLen-1:0][BucketIdxW-1:0] path_bucket_q;
  logic    [      MaxMoves-1:0][  SlotIdxW-1:0] path_slot_q;
  logic    [      MaxMoves-1:0]                 path_pair_q;
  logic    [        LevelW-1:0]                 moves_q;
  logic                                         found_q;
  logic                                         done_q;

  layout_t [         Sides-1:0]                 incoming;
  logic    [      NumCands-1:0]                 start_cand;
  logic    [      NumCands-1:0]                 start_pair;
  logic    [      NumCands-1:0][BucketIdxW-1:0] start_alt;
  logic    [         Sides-1:0]                 start_room;
  logic                                         start_take_b;
  logic    [SlotsPerBucket-1:0]                 next_cand;
  logic    [SlotsPerBucket-1:0]                 next_pair;
  logic    [      SlotIdxW-1:0]                 pick_slot;
  logic    [      NumCands-1:0]                 pick_mask;
  logic    [         Sides-1:0]                 eval_room;
  logic    [         Sides-1:0]                 eval_descend;
  logic    [      CandIdxW-1:0]                 first_room;
  logic    [      CandIdxW-1:0]                 chosen;
  logic                                         chosen_side;
  logic    [    BucketIdxW-1:0]                 chosen_bucket;
  logic    [      MoveIdxW-1:0]                 move_idx;

  // Room and residents of one bucket
  function automatic logic has_room(logic [SlotsPerBucket-1:0] free, logic pair);
    return pair ? ((free[0] && free[1]) || (free[2] && free[3])) : (free != '0);
  endfunction

  function automatic logic [SlotsPerBucket-1:0] resident_at(logic [SlotsPerBucket-1:0] single,
                                                            logic [PairsPerBucket-1:0] pair);
    logic [SlotsPerBucket-1:0] starts;
    starts = single;
    for (int p = 0; p < PairsPerBucket; p++) begin
      starts[2*p] = starts[2*p] || pair[p];
    end
    return starts;
  endfunction

  function automatic logic resident_pair(logic [PairsPerBucket-1:0] pair, int unsigned s);
    return (s % 2 == 0) && pair[s/2];
  endfunction

  function automatic logic [SlotsPerBucket-1:0] resident_slots(logic [PairsPerBucket-1:0] pair,
                                                               int unsigned s);
    logic [SlotsPerBucket-1:0] slots;
    slots = '0;
    slots[s] = 1'b1;
    if (resident_pair(pair, s)) begin
      slots[s+1] = 1'b1;
    end
    return slots;
  endfunction

  // A resident makes room when the bucket has room once it is taken out
  function automatic logic [SlotsPerBucket-1:0] makes_room(
      logic [SlotsPerBucket-1:0] free, logic [SlotsPerBucket-1:0] single,
      logic [PairsPerBucket-1:0] pair, logic copy_pair);
    logic [SlotsPerBucket-1:0] starts;
    logic [SlotsPerBucket-1:0] room;
    starts = resident_at(single, pair);
    for (int s = 0; s < SlotsPerBucket; s++) begin
      room[s] = starts[s] && has_room(free | resident_slots(pair, s), copy_pair);
    end
    return room;
  endfunction

  // A bucket is visited when it is A, B or a bucket the path descended into
  function automatic logic is_visited(logic side, logic [BucketIdxW-1:0] bucket);
    logic hit;
    hit = side ? (bucket == bucket_b_q) : (bucket == bucket_a_q);
    for (int i = 1; i < PathLen; i++) begin
      if (visited_q[i] && (first_side_q ^ i[0]) == side && path_bucket_q[i] == bucket) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  // Gather the incoming summaries
  always_comb begin
    for (int side = 0; side < Sides; side++) begin
      incoming[side].free   = free_i[side];
      incoming[side].single = single_i[side];
      incoming[side].pair   = pair_i[side];
      incoming[side].alt    = alt_i[side];
    end
  end

  // Choose A or B, or list the level-1 candidates
  always_comb begin
    for (int side = 0; side < Sides; side++) begin
      logic [SlotsPerBucket-1:0] room;
      logic [BucketIdxW-1:0] other;
      start_room[side] = has_room(incoming[side].free, copy_pair_i);
      room =
          makes_room(incoming[side].free, incoming[side].single, incoming[side].pair, copy_pair_i);
      other = side == 0 ? bucket_b_i : bucket_a_i;
      for (int s = 0; s < SlotsPerBucket; s++) begin
        start_cand[side*SlotsPerBucket+s] = room[s] && (incoming[side].alt[s] != other);
        start_pair[side*SlotsPerBucket+s] = resident_pair(incoming[side].pair, s);
        start_alt[side*SlotsPerBucket+s]  = incoming[side].alt[s];
      end
    end
    start_take_b = start_room[1] &&
        (!start_room[0] || ($countones(free_i[1]) > $countones(free_i[0])));
  end

  // List the candidates of the bucket descended into
  always_comb begin
    logic [SlotsPerBucket-1:0] room;
    logic side;
    room = makes_room(saved_q.free, saved_q.single, saved_q.pair, path_pair_q[move_idx]);
    side = first_side_q ^ move_idx[0];
    for (int s = 0; s < SlotsPerBucket; s++) begin
      next_cand[s] = room[s] && !is_visited(side, saved_q.alt[s]);
      next_pair[s] = resident_pair(saved_q.pair, s);
    end
  end

  // Pick the next slot position to read, one candidate per side
  always_comb begin
    pick_slot = '0;
    for (int s = SlotsPerBucket - 1; s >= 0; s--) begin
      if (todo_q[s] || todo_q[SlotsPerBucket+s]) begin
        pick_slot = SlotIdxW'(s);
      end
    end
    pick_mask = '0;
    for (int b = 0; b < Sides; b++) begin
      pick_mask[{b[0], pick_slot}] = todo_q[{b[0], pick_slot}];
    end
  end

  // Judge the alternate bucket of each candidate read
  // Descent needs a resident that makes room and whose own alternate is not visited, so the
  // next level always has a candidate.
  always_comb begin
    for (int b = 0; b < Sides; b++) begin
      logic alt_side;
      logic pair;
      logic [SlotsPerBucket-1:0] onward;
      alt_side = !level_side_q[b];
      pair = cand_pair_q[{b[0], read_slot_q}];
      for (int s = 0; s < SlotsPerBucket; s++) begin
        onward[s] = !is_visited(level_side_q[b], incoming[alt_side].alt[s]);
      end
      eval_room[b] = has_room(incoming[alt_side].free, pair);
      eval_descend[b] = (makes_room(incoming[alt_side].free, incoming[alt_side].single,
                                    incoming[alt_side].pair, pair) & onward) != '0;
    end
  end

  // Find the first candidate with room, and the one to descend through
  always_comb begin
    first_room = '0;
    for (int i = NumCands - 1; i >= 0; i--) begin
      if (room_q[i]) begin
        first_room = CandIdxW'(i);
      end
    end
    chosen = room_q != '0 ? first_room : saved_idx_q;
    chosen_side = level_q == FirstLevel ? chosen[CandIdxW-1] : level_side_q[0];
    chosen_bucket = chosen[CandIdxW-1] ? bucket_b_q : bucket_a_q;
    move_idx = MoveIdxW'(level_q - 1'b1);
  end

  // Step through the levels
  always_comb begin
    state_d = state_q;
    case (state_q)
      SR_IDLE: begin
        if (start_i && start_room == '0 && start_cand != '0) begin
          state_d = SR_PICK;
        end
      end
      SR_PICK: state_d = SR_WAIT;
      SR_WAIT: begin
        if (sum_valid_i) begin
          state_d = (todo_q & ~pick_mask) == '0 ? SR_DECIDE : SR_PICK;
        end
      end
      SR_DECIDE: begin
        if (room_q != '0 || level_q == LastLevel || descend_q == '0) begin
          state_d = SR_IDLE;
        end else begin
          state_d = SR_NEXT;
        end
      end
      SR_NEXT: state_d = next_cand == '0 ? SR_IDLE : SR_PICK;
      default: state_d = SR_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SR_IDLE;
      done_q  <= 1'b0;
      found_q <= 1'b0;
    end else begin
      state_q <= state_d;
      done_q  <= 1'b0;
      case (state_q)
        SR_IDLE: begin
          if (start_i && (start_room != '0 || start_cand == '0)) begin
            done_q  <= 1'b1;
            found_q <= start_room != '0;
          end
        end
        SR_DECIDE: begin
          if (room_q != '0 || level_q == LastLevel || descend_q == '0) begin
            done_q  <= 1'b1;
            found_q <= room_q != '0;
          end
        end
        SR_NEXT: begin
          if (next_cand == '0) begin
            done_q  <= 1'b1;
            found_q <= 1'b0;
          end
        end
        default: ;
      endcase
    end
  end

  // Keep the candidates, their results and the path
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bucket_a_q    <= '0;
      bucket_b_q    <= '0;
      visited_q     <= '0;
      level_q       <= FirstLevel;
      level_side_q  <= '0;
      cand_q        <= '0;
      todo_q        <= '0;
      cand_pair_q   <= '0;
      cand_alt_q    <= '0;
      room_q        <= '0;
      descend_q     <= '0;
      read_slot_q   <= '0;
      saved_valid_q <= 1'b0;
      saved_idx_q   <= '0;
      saved_q       <= '0;
      moves_q       <= '0;
      first_side_q  <= 1'b0;
      path_bucket_q <= '0;
      path_slot_q   <= '0;
      path_pair_q   <= '0;
    end else begin
      case (state_q)
        SR_IDLE: begin
          if (start_i) begin
            bucket_a_q       <= bucket_a_i;
            bucket_b_q       <= bucket_b_i;
            visited_q        <= '0;
            level_q          <= FirstLevel;
            level_side_q     <= 2'b10;
            cand_q           <= start_cand;
            todo_q           <= start_cand;
            cand_pair_q      <= start_pair;
            cand_alt_q       <= start_alt;
            room_q           <= '0;
            descend_q        <= '0;
            saved_valid_q    <= 1'b0;
            moves_q          <= '0;
            first_side_q     <= start_take_b;
            path_bucket_q[0] <= start_take_b ? bucket_b_i : bucket_a_i;
          end
        end
        SR_PICK: begin
          read_slot_q <= pick_slot;
        end
        SR_WAIT: begin
          if (sum_valid_i) begin
            todo_q <= todo_q & ~pick_mask;
            for (int b = 0; b < Sides; b++) begin
              if (pick_mask[{b[0], read_slot_q}]) begin
                room_q[{b[0], read_slot_q}]    <= eval_room[b];
                descend_q[{b[0], read_slot_q}] <= eval_descend[b];
              end
            end
            // Keep the layout of the first alternate that can be descended into
            for (int b = Sides - 1; b >= 0; b--) begin
              if (pick_mask[{b[0], read_slot_q}] && eval_descend[b] &&
                (!saved_valid_q || {b[0], read_slot_q} < saved_idx_q)) begin
                saved_valid_q <= 1'b1;
                saved_idx_q   <= {b[0], read_slot_q};
                saved_q       <= incoming[!level_side_q[b]];
              end
            end
          end
        end
        SR_DECIDE: begin
          if (room_q != '0 || (level_q != LastLevel && descend_q != '0)) begin
            path_slot_q[move_idx]  <= chosen[SlotIdxW-1:0];
            path_pair_q[move_idx]  <= cand_pair_q[chosen];
            path_bucket_q[level_q] <= cand_alt_q[chosen];
            if (level_q == FirstLevel) begin
              first_side_q     <= chosen_side;
              path_bucket_q[0] <= chosen_bucket;
            end
          end
          if (room_q != '0) begin
            moves_q <= level_q;
          end else begin
            visited_q[level_q] <= 1'b1;
          end
        end
        SR_NEXT: begin
          level_q       <= level_q + 1'b1;
          level_side_q  <= {1'b0, first_side_q ^ level_q[0]};
          cand_q        <= {{SlotsPerBucket{1'b0}}, next_cand};
          todo_q        <= {{SlotsPerBucket{1'b0}}, next_cand};
          cand_pair_q   <= {{SlotsPerBucket{1'b0}}, next_pair};
          cand_alt_q    <= {{SlotsPerBucket * BucketIdxW{1'b0}}, saved_q.alt};
          room_q        <= '0;
          descend_q     <= '0;
          saved_valid_q <= 1'b0;
        end
        default: ;
      endcase
    end
  end

  // Ask for the alternates of the picked candidates
  assign rd_req_o = state_q == SR_PICK;
  always_comb begin
    rd_side_o   = '0;
    rd_bucket_o = '0;
    for (int b = 0; b < Sides; b++) begin
      if (pick_mask[{b[0], pick_slot}]) begin
        rd_side_o[!level_side_q[b]]   = 1'b1;
        rd_bucket_o[!level_side_q[b]] = cand_alt_q[{b[0], pick_slot}];
      end
    end
  end

  assign done_o        = done_q;
  assign found_o       = found_q;
  assign moves_o       = moves_q;
  assign first_side_o  = first_side_q;
  assign path_bucket_o = path_bucket_q;
  assign path_slot_o   = path_slot_q;
  assign path_pair_o   = path_pair_q;

`ifndef SYNTHESIS
  logic read_visited;

  always_comb begin
    read_visited = 1'b0;
    for (int side = 0; side < Sides; side++) begin
      if (rd_side_o[side] && is_visited(side[0], rd_bucket_o[side])) begin
        read_visited = 1'b1;
      end
    end
  end
`endif

  `FA_ASSERT(StartWhenIdle, start_i |-> state_q == SR_IDLE, clk_i, rst_ni)
  `FA_ASSERT(ReadNeverVisited, rd_req_o |-> !read_visited, clk_i, rst_ni)
  `FA_ASSERT(ReadSomething, rd_req_o |-> rd_side_o != '0, clk_i, rst_ni)
  `FA_ASSERT(CandsListed, state_q inside {SR_PICK, SR_WAIT} |-> (todo_q & ~cand_q) == '0, clk_i,
             rst_ni)
  // A bucket descended into lists at most four candidates, and the other four hold no alternate
  `FA_ASSERT(
      CandsBeyondBucketClear,
      level_q != FirstLevel |-> cand_q[NumCands-1:SlotsPerBucket] == '0 && cand_alt_q[NumCands-1:SlotsPerBucket] == '0,
      clk_i, rst_ni)
  `FA_ASSERT(LevelInRange, state_q != SR_IDLE |-> level_q >= FirstLevel && level_q <= LastLevel,
             clk_i, rst_ni)
  `FA_ASSERT(
      SavedIsFirst,
      state_q == SR_DECIDE && descend_q != '0 |-> saved_valid_q && descend_q[saved_idx_q] && (descend_q & ((NumCands'(1) << saved_idx_q) - 1'b1)) == '0,
      clk_i, rst_ni)
  `FA_ASSERT(DescentHasCandidates, state_q == SR_NEXT |-> next_cand != '0, clk_i, rst_ni)
  `FA_ASSERT(FoundMovesBounded, done_o && found_o |-> moves_o <= LastLevel, clk_i, rst_ni)
  `FA_ASSERT_KNOWN(DoneKnown, done_o, clk_i, rst_ni)
  `FA_ASSERT_KNOWN(ReadKnown, rd_req_o, clk_i, rst_ni)
  `FA_COVER(DirectChoice, done_o && found_o && moves_o == '0, clk_i, rst_ni)
  `FA_COVER(FourMoves, done_o && found_o && moves_o == LastLevel, clk_i, rst_ni)
  `FA_COVER(SearchFails, done_o && !found_o, clk_i, rst_ni)

endmodule
