// Placement bucket writes

`include "fa_assert.svh"

module fa_place_move
  import fa_pkg::*;
#(
    localparam int unsigned Sides          = 2,
    localparam int unsigned PairsPerBucket = SlotsPerBucket / 2,
    localparam int unsigned LevelW         = $clog2(MaxMoves + 1),
    localparam int unsigned PathLen        = MaxMoves + 1,
    localparam int unsigned DeltaW         = 4,
    localparam int unsigned MoveIdxW       = $clog2(MaxMoves)
) (
    input logic clk_i,
    input logic rst_ni,
    // Path of a copy, or one slot or pair to change
    input logic req_valid_i,
    output logic req_ready_o,
    input fa_place_op_e req_op_i,
    input fa_place_path_t req_path_i,
    input fa_copy_t req_copy_i,
    input logic [SlotAddrW-1:0] req_addr_i,
    input logic req_pair_i,
    input logic [ActionIdxW-1:0] req_action_i,
    output logic done_o,
    output logic ok_o,
    output logic [SlotAddrW-1:0] addr_o,
    // Moves of resident copies
    output logic move_valid_o,
    input logic move_ready_i,
    output logic [RuleW-1:0] move_rule_o,
    output logic [SlotAddrW-1:0] move_from_o,
    output logic [SlotAddrW-1:0] move_to_o,
    // Bank reads and writes
    output logic op_valid_o,
    output fa_op_t op_o,
    input logic op_ready_i,
    output logic [BucketW-1:0] op_wdata_o,
    output logic signed [DeltaW-1:0] op_occ_delta_o,
    output logic [SlotsPerBucket-1:0] op_keep_o,
    input logic bank_dec_valid_i,
    input logic [BucketW-1:0] bank_dec_rdata_i[NumBanks],
    input fa_ecc_status_e [SlotsPerBucket-1:0] bank_dec_status_i[NumBanks],
    // Reads of the search, summarized here while the unit is idle
    input logic search_capture_i,
    input logic [PartIdxW-1:0] search_part_i,
    output fa_bucket_t bucket_o[Sides],
    output logic sum_valid_o,
    output logic [Sides-1:0][SlotsPerBucket-1:0] sum_free_o,
    output logic [Sides-1:0][SlotsPerBucket-1:0] sum_single_o,
    output logic [Sides-1:0][PairsPerBucket-1:0] sum_pair_o,
    output logic [Sides-1:0][SlotsPerBucket-1:0][BucketIdxW-1:0] sum_alt_o
);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_READ,
    ST_WAIT,
    ST_PLAN,
    ST_BUILD,
    ST_WRITE,
    ST_MOVE
  } state_e;

  typedef enum logic {
    PHASE_EXEC,
    PHASE_SINGLE
  } phase_e;

  typedef enum logic [2:0] {
    SEL_KEEP,
    SEL_ZERO,
    SEL_FIRST,
    SEL_SECOND,
    SEL_PATCH
  } slot_sel_e;

  typedef struct packed {
    logic [BankIdxW-1:0]   bank;
    logic [BucketIdxW-1:0] bucket;
    logic [SlotIdxW-1:0]   slot;
  } slot_addr_t;

  localparam int unsigned CountW = $clog2(SlotsPerBucket + 1);

  // Request and state
  state_e                                                                state_q;
  phase_e                                                                phase_q;
  fa_place_op_e                                                          req_op_q;
  slot_addr_t                                                            req_addr_q;
  logic                                                                  req_pair_q;
  logic         [    ActionIdxW-1:0]                                     req_action_q;
  logic         [      PartIdxW-1:0]                                     part_q;
  logic         [    BucketIdxW-1:0]                                     bucket0_q;
  logic         [    BucketIdxW-1:0]                                     bucket1_q;
  logic                                                                  copy_pair_q;
  logic         [        LevelW-1:0]                                     step_q;
  logic                                                                  abort_q;
  logic                                                                  stop_q;
  logic                                                                  put_moved_q;
  slot_addr_t                                                            new_addr_q;

  // Operation port
  logic                                                                  op_valid_q;
  fa_op_t                                                                op_q;
  logic signed  [        DeltaW-1:0]                                     occ_delta_q;
  logic                                                                  rd_pending_q;
  logic                                                                  op_accept;
  logic                                                                  capture;

  // Write image and the copy carried into it
  fa_bucket_t                                                            image_q;
  fa_slot_t     [         Sides-1:0]                                     carry_q;
  slot_sel_e    [SlotsPerBucket-1:0]                                     sel_q;
  logic         [SlotsPerBucket-1:0]                                     keep_q;

  // Moves and completion
  logic                                                                  move_valid_q;
  logic         [         RuleW-1:0]                                     move_rule_q;
  slot_addr_t                                                            move_from_q;
  slot_addr_t                                                            move_to_q;
  logic                                                                  done_q;
  logic                                                                  ok_q;
  slot_addr_t                                                            addr_q;

  // Summaries
  fa_bucket_t                                                            side_bucket     [Sides];
  logic                                                                  sum_valid;
  logic         [         Sides-1:0][SlotsPerBucket-1:0]                 sum_correctable;
  logic         [         Sides-1:0][SlotsPerBucket-1:0]                 sum_used;
  logic         [         Sides-1:0][SlotsPerBucket-1:0]                 sum_free;
  logic         [         Sides-1:0][SlotsPerBucket-1:0]                 sum_single;
  logic         [         Sides-1:0][PairsPerBucket-1:0]                 sum_pair;
  logic         [         Sides-1:0][SlotsPerBucket-1:0][BucketIdxW-1:0] sum_alt;
  logic         [      PartIdxW-1:0]                                     sum_part;

  // Path step
  logic                                                                  cur_side;
  logic                                                                  prev_side;
  logic         [    BucketIdxW-1:0]                                     cur_bucket;
  logic         [    BucketIdxW-1:0]                                     prev_bucket;
  logic         [      SlotIdxW-1:0]                                     in_slot;
  logic                                                                  in_pair;
  logic         [      SlotIdxW-1:0]                                     out_slot;
  logic                                                                  out_pair;
  logic                                                                  has_in;
  logic         [      MoveIdxW-1:0]                                     in_move;
  logic         [      MoveIdxW-1:0]                                     out_move;
  logic                                                                  has_out;
  fa_op_t                                                                read_op;

  // Plan of one write
  logic                                                                  plan_side;
  logic         [SlotsPerBucket-1:0]                                     out_mask;
  logic                                                                  in_ok;
  logic         [SlotsPerBucket-1:0]                                     free_after;
  logic                                                                  put_pair;
  logic                                                                  put_ok;
  logic         [      SlotIdxW-1:0]                                     put_slot;
  logic         [SlotsPerBucket-1:0]                                     single_mask;
  logic         [SlotsPerBucket-1:0]                                     single_bad;
  logic         [      SlotIdxW-1:0]                                     fail_slot;
  logic                                                                  plan_write;
  logic                                                                  plan_abort;
  slot_sel_e    [SlotsPerBucket-1:0]                                     sel_d;
  logic         [SlotsPerBucket-1:0]                                     keep_d;
  logic         [SlotsPerBucket-1:0]                                     new_used;
  logic signed  [        DeltaW-1:0]                                     delta_d;
  logic         [    BucketIdxW-1:0]                                     new_alt;
  fa_slot_t     [         Sides-1:0]                                     carry_alt;
  fa_bucket_t                                                            image_d;

  // Room of one bucket
  function automatic logic has_room(logic [SlotsPerBucket-1:0] free, logic pair);
    return pair ? ((free[0] && free[1]) || (free[2] && free[3])) : (free != '0);
  endfunction

  function automatic logic [SlotIdxW-1:0] lowest_place(logic [SlotsPerBucket-1:0] free, logic pair);
    logic [SlotIdxW-1:0] slot;
    slot = '0;
    if (pair) begin
      slot = (free[0] && free[1]) ? SlotIdxW'(0) : SlotIdxW'(2);
    end else begin
      for (int s = SlotsPerBucket - 1; s >= 0; s--) begin
        if (free[s]) begin
          slot = SlotIdxW'(s);
        end
      end
    end
    return slot;
  endfunction

  function automatic logic [SlotsPerBucket-1:0] copy_slots(logic [SlotIdxW-1:0] slot, logic pair);
    logic [SlotsPerBucket-1:0] slots;
    slots = '0;
    slots[slot] = 1'b1;
    if (pair) begin
      slots[slot|SlotIdxW'(1)] = 1'b1;
    end
    return slots;
  endfunction

  // Turn a copy valid or give it a new action; the operation port encodes the changed slot
  function automatic fa_slot_t patch_slot(fa_slot_t slot, logic make_valid,
                                          logic [ActionIdxW-1:0] action);
    fa_slot_t patched;
    patched = slot;
    if (make_valid) begin
      patched.state = SLOT_VALID;
    end else begin
      patched.action = action;
    end
    return patched;
  endfunction

  // Summarize each bucket read, the search's included
  // One summary serves both units, because its bank select is the largest logic of placement.
  // The search reads only while this unit is idle. Every read is taken corrected from the
  // decoders, one cycle after the stored data.
  assign capture  = bank_dec_valid_i && rd_pending_q;
  assign sum_part = state_q == ST_IDLE ? search_part_i : part_q;

  // Name the sides that the captured read covers, both for a search and its own for a move
  logic [Sides-1:0] sum_read_sides;

  assign sum_read_sides = search_capture_i ? '1 :
      {op_q.bank_mask[{part_q, 1'b1}], op_q.bank_mask[{part_q, 1'b0}]};

  fa_bucket_summary u_summary (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .capture_i    (capture || search_capture_i),
      .part_i       (sum_part),
      .read_sides_i (sum_read_sides),
      .bank_rdata_i (bank_dec_rdata_i),
      .bank_status_i(bank_dec_status_i),
      .side_bucket_o(side_bucket),
      .valid_o      (sum_valid),
      .correctable_o(sum_correctable),
      .used_o       (sum_used),
      .free_o       (sum_free),
      .single_o     (sum_single),
      .pair_o       (sum_pair),
      .alt_o        (sum_alt)
  );

  // Select a bucket of the path; a step never passes the last bucket
  function automatic logic [BucketIdxW-1:0] path_bucket_at(
      logic [PathLen-1:0][BucketIdxW-1:0] buckets, logic [LevelW-1:0] step);
    logic [BucketIdxW-1:0] bucket;
    bucket = buckets[PathLen-1];
    for (int i = 0; i < PathLen - 1; i++) begin
      if (step == LevelW'(i)) begin
        bucket = buckets[i];
      end
    end
    return bucket;
  endfunction

  // Locate the current step of the path
  // Step j writes bucket j of the path. It takes in the copy that leaves bucket j - 1 and
  // takes out the resident that left for bucket j + 1 in the step before.
  assign cur_side    = req_path_i.first_side ^ step_q[0];
  assign prev_side   = !cur_side;
  assign cur_bucket  = path_bucket_at(req_path_i.bucket, step_q);
  assign prev_bucket = path_bucket_at(req_path_i.bucket, step_q - 1'b1);
  assign in_move     = MoveIdxW'(step_q - 1'b1);
  assign out_move    = MoveIdxW'(step_q);
  assign in_slot     = req_path_i.slot[in_move];
  assign in_pair     = req_path_i.pair[in_move];
  assign out_slot    = req_path_i.slot[out_move];
  assign out_pair    = req_path_i.pair[out_move];
  assign has_in      = step_q != '0;
  assign has_out     = step_q != req_path_i.moves;

  // Form the read of the next operation
  always_comb begin
    read_op = '0;
    read_op.kind = OP_BANK_READ;
    if (phase_q == PHASE_EXEC) begin
      read_op.bank_mask[{part_q, cur_side}] = 1'b1;
      read_op.bucket[{part_q, cur_side}]    = cur_bucket;
      if (has_in) begin
        read_op.bank_mask[{part_q, prev_side}] = 1'b1;
        read_op.bucket[{part_q, prev_side}]    = prev_bucket;
      end
    end else begin
      read_op.bank_mask[req_addr_q.bank] = 1'b1;
      read_op.bucket[req_addr_q.bank]    = req_addr_q.bucket;
    end
  end

  // Check the resident that moves in against the search
  // The bucket that it leaves and the one it enters were read again for this step, and the
  // carried copy holds its first slot as read. It still qualifies when it keeps its state, kind
  // and rule number and has not become uncorrectable. The resident taken out was written into
  // its new bucket by the step before, so it leaves whatever it now holds.
  assign out_mask = has_out ? copy_slots(out_slot, out_pair) : '0;
  assign in_ok = !has_in ||
      ((in_pair ? sum_pair[prev_side][in_slot[SlotIdxW-1]] : sum_single[prev_side][in_slot]) &&
       carry_q[0].rule == req_path_i.rule[in_move]);

  // Plan the write of a path step
  assign free_after = sum_free[cur_side] | out_mask;
  assign put_pair = has_in ? in_pair : copy_pair_q;
  assign put_ok = in_ok && !stop_q && has_room(free_after, put_pair);
  assign put_slot = lowest_place(free_after, put_pair);

  // Check the slots of a single-copy request
  assign single_mask = copy_slots(req_addr_q.slot, req_pair_q);
  assign single_bad = single_mask & ~sum_correctable[req_addr_q.bank[0]];
  assign fail_slot = single_bad[req_addr_q.slot] ? req_addr_q.slot :
      (req_addr_q.slot | SlotIdxW'(1));

  always_comb begin
    plan_side  = cur_side;
    plan_write = 1'b0;
    plan_abort = 1'b0;
    sel_d      = {SlotsPerBucket{SEL_KEEP}};
    if (phase_q == PHASE_EXEC) begin
      // Complete the move of the step before even when this one is abandoned
      plan_write = put_ok || has_out;
      plan_abort = !put_ok;
      for (int s = 0; s < SlotsPerBucket; s++) begin
        if (out_mask[s]) begin
          sel_d[s] = SEL_ZERO;
        end
      end
      if (put_ok) begin
        sel_d[put_slot] = SEL_FIRST;
        if (put_pair) begin
          sel_d[put_slot|SlotIdxW'(1)] = SEL_SECOND;
        end
      end
    end else begin
      plan_side = req_addr_q.bank[0];
      case (req_op_q)
        PLACE_CLEAR: begin
          plan_write = 1'b1;
          for (int s = 0; s < SlotsPerBucket; s++) begin
            if (single_mask[s]) begin
              sel_d[s] = SEL_ZERO;
            end
          end
        end
        PLACE_MAKE_VALID, PLACE_SET_ACTION: begin
          plan_write = single_bad == '0;
          for (int s = 0; s < SlotsPerBucket; s++) begin
            if (single_mask[s]) begin
              sel_d[s] = SEL_PATCH;
            end
          end
        end
        default: ;
      endcase
    end
  end

  // Keep an untouched uncorrectable slot exactly as stored; every other slot is encoded anew
  always_comb begin
    for (int s = 0; s < SlotsPerBucket; s++) begin
      keep_d[s] = sel_d[s] == SEL_KEEP && !sum_correctable[plan_side][s];
    end
  end

  // Count the change of used slots
  always_comb begin
    for (int s = 0; s < SlotsPerBucket; s++) begin
      case (sel_d[s])
        SEL_ZERO:   new_used[s] = 1'b0;
        SEL_FIRST:  new_used[s] = carry_q[0].state != SLOT_EMPTY;
        SEL_SECOND: new_used[s] = carry_q[1].state != SLOT_EMPTY;
        SEL_PATCH:  new_used[s] = (req_op_q == PLACE_MAKE_VALID) || sum_used[plan_side][s];
        default:    new_used[s] = sum_used[plan_side][s];
      endcase
    end
    delta_d = DeltaW'($signed({1'b0, CountW'($countones(new_used))}) -
                      $signed({1'b0, CountW'($countones(sum_used[plan_side]))}));
  end

  // Give the carried copy its alternate bucket
  // Only residents that are not uncorrectable move, so the copy is written from its corrected
  // data and encoded by the operation port.
  assign new_alt = has_in ? prev_bucket : (cur_side ? bucket0_q : bucket1_q);

  always_comb begin
    for (int h = 0; h < Sides; h++) begin
      carry_alt[h] = carry_q[h];
      carry_alt[h].alt_bucket = new_alt;
    end
  end

  // Build the write image
  always_comb begin
    for (int s = 0; s < SlotsPerBucket; s++) begin
      case (sel_q[s])
        SEL_ZERO:   image_d[s] = '0;
        SEL_FIRST:  image_d[s] = carry_q[0];
        SEL_SECOND: image_d[s] = carry_q[1];
        SEL_PATCH:  image_d[s] = patch_slot(image_q[s], req_op_q == PLACE_MAKE_VALID, req_action_q);
        default:    image_d[s] = image_q[s];
      endcase
    end
  end

  // Sequence the request
  assign op_accept = op_valid_q && op_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= ST_IDLE;
      phase_q      <= PHASE_EXEC;
      req_op_q     <= PLACE_COPY;
      req_addr_q   <= '0;
      req_pair_q   <= 1'b0;
      req_action_q <= '0;
      part_q       <= '0;
      bucket0_q    <= '0;
      bucket1_q    <= '0;
      copy_pair_q  <= 1'b0;
      step_q       <= '0;
      abort_q      <= 1'b0;
      stop_q       <= 1'b0;
      put_moved_q  <= 1'b0;
      new_addr_q   <= '0;
      op_valid_q   <= 1'b0;
      op_q         <= '0;
      occ_delta_q  <= '0;
      rd_pending_q <= 1'b0;
      sel_q        <= {SlotsPerBucket{SEL_KEEP}};
      keep_q       <= '0;
      move_valid_q <= 1'b0;
      move_rule_q  <= '0;
      move_from_q  <= '0;
      move_to_q    <= '0;
      done_q       <= 1'b0;
      ok_q         <= 1'b0;
      addr_q       <= '0;
    end else begin
      done_q <= 1'b0;
      if (op_accept) begin
        op_valid_q <= 1'b0;
      end
      if (op_accept && op_q.kind == OP_BANK_READ) begin
        rd_pending_q <= 1'b1;
      end else if (capture) begin
        rd_pending_q <= 1'b0;
      end

      case (state_q)
        ST_IDLE: begin
          if (req_valid_i) begin
            req_op_q     <= req_op_i;
            req_addr_q   <= slot_addr_t'(req_addr_i);
            req_pair_q   <= req_pair_i;
            req_action_q <= req_action_i;
            abort_q      <= 1'b0;
            stop_q       <= 1'b0;
            if (req_op_i == PLACE_COPY) begin
              phase_q     <= PHASE_EXEC;
              part_q      <= req_copy_i.part;
              bucket0_q   <= req_copy_i.bucket0;
              bucket1_q   <= req_copy_i.bucket1;
              copy_pair_q <= req_copy_i.pair;
              step_q      <= req_path_i.moves;
            end else begin
              phase_q <= PHASE_SINGLE;
              part_q  <= req_addr_i[SlotAddrW-1-:PartIdxW];
            end
            state_q <= ST_READ;
          end
        end

        ST_READ: begin
          if (!op_valid_q && !rd_pending_q) begin
            op_valid_q  <= 1'b1;
            op_q        <= read_op;
            occ_delta_q <= '0;
          end
          if (op_accept) begin
            state_q <= ST_WAIT;
          end
        end

        ST_WAIT: begin
          if (sum_valid) begin
            state_q <= ST_PLAN;
          end
        end

        ST_PLAN: begin
          sel_q       <= sel_d;
          keep_q      <= keep_d;
          occ_delta_q <= delta_d;
          if (phase_q == PHASE_EXEC) begin
            abort_q     <= plan_abort;
            put_moved_q <= put_ok && has_in;
            move_rule_q <= carry_q[0].rule;
            move_from_q <= '{bank: {part_q, prev_side}, bucket: prev_bucket, slot: in_slot};
            move_to_q   <= '{bank: {part_q, cur_side}, bucket: cur_bucket, slot: put_slot};
            new_addr_q  <= '{bank: {part_q, cur_side}, bucket: cur_bucket, slot: put_slot};
          end
          if (plan_write) begin
            state_q <= ST_BUILD;
          end else begin
            done_q <= 1'b1;
            ok_q   <= phase_q == PHASE_SINGLE && single_bad == '0;
            if (phase_q == PHASE_EXEC) begin
              addr_q <= '0;
            end else if (single_bad == '0) begin
              addr_q <= req_addr_q;
            end else begin
              addr_q <= '{bank: req_addr_q.bank, bucket: req_addr_q.bucket, slot: fail_slot};
            end
            state_q <= ST_IDLE;
          end
        end

        ST_BUILD: begin
          op_valid_q <= 1'b1;
          op_q       <= '0;
          op_q.kind  <= OP_BANK_WRITE;
          if (phase_q == PHASE_EXEC) begin
            op_q.bank_mask[{part_q, cur_side}] <= 1'b1;
            op_q.bucket[{part_q, cur_side}]    <= cur_bucket;
          end else begin
            op_q.bank_mask[req_addr_q.bank] <= 1'b1;
            op_q.bucket[req_addr_q.bank]    <= req_addr_q.bucket;
          end
          state_q <= ST_WRITE;
        end

        ST_WRITE: begin
          if (op_accept) begin
            if (phase_q == PHASE_SINGLE) begin
              done_q  <= 1'b1;
              ok_q    <= 1'b1;
              addr_q  <= req_addr_q;
              state_q <= ST_IDLE;
            end else if (put_moved_q) begin
              move_valid_q <= 1'b1;
              state_q      <= ST_MOVE;
            end else begin
              done_q  <= 1'b1;
              ok_q    <= !abort_q;
              addr_q  <= abort_q ? '0 : new_addr_q;
              state_q <= ST_IDLE;
            end
          end
        end

        // Abandon the path at the next step when the move is acknowledged with PLACE_CLEAR
        // That step still takes the moved copy out of the bucket it left, so the move is whole.
        ST_MOVE: begin
          if (move_ready_i) begin
            move_valid_q <= 1'b0;
            stop_q       <= req_op_i == PLACE_CLEAR;
            if (abort_q) begin
              done_q  <= 1'b1;
              ok_q    <= 1'b0;
              addr_q  <= '0;
              state_q <= ST_IDLE;
            end else begin
              step_q  <= step_q - 1'b1;
              state_q <= ST_READ;
            end
          end
        end

        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // Load the write image and the carried copy
  always_ff @(posedge clk_i) begin
    if (capture) begin
      image_q <= side_bucket[phase_q==PHASE_EXEC?cur_side : req_addr_q.bank[0]];
      if (has_in) begin
        carry_q[0] <= side_bucket[prev_side][in_slot];
        carry_q[1] <= side_bucket[prev_side][in_slot|SlotIdxW'(1)];
      end else begin
        carry_q[0] <= req_copy_i.first;
        carry_q[1] <= req_copy_i.second;
      end
    end else if (state_q == ST_PLAN && phase_q == PHASE_EXEC) begin
      carry_q <= carry_alt;
    end else if (state_q == ST_BUILD) begin
      image_q <= image_d;
    end
  end

  // Drive the outputs
  assign req_ready_o    = state_q == ST_IDLE;
  assign done_o         = done_q;
  assign ok_o           = ok_q;
  assign addr_o         = addr_q;
  assign move_valid_o   = move_valid_q;
  assign move_rule_o    = move_rule_q;
  assign move_from_o    = move_from_q;
  assign move_to_o      = move_to_q;
  assign op_valid_o     = op_valid_q;
  assign op_o           = op_q;
  assign op_wdata_o     = image_q;
  assign op_occ_delta_o = occ_delta_q;
  assign op_keep_o      = keep_q;
  assign bucket_o       = side_bucket;
  assign sum_valid_o    = sum_valid;
  assign sum_free_o     = sum_free;
  assign sum_single_o   = sum_single;
  assign sum_pair_o     = sum_pair;
  assign sum_alt_o      = sum_alt;

  // Checks of every bank write against the bucket read before it
`ifndef SYNTHESIS
  localparam int unsigned SettleW = $clog2(OpSettleCycles + 1);

  // Note a carried copy read with a corrected error, for the cover point only
  logic carry_corrected_q;

  always_ff @(posedge clk_i) begin
    if (capture) begin
      if (has_in) begin
        carry_corrected_q <= bank_dec_status_i[{part_q, prev_side}][in_slot] == ECC_CORRECTED ||
            (in_pair && bank_dec_status_i[{part_q, prev_side}][in_slot|SlotIdxW'(1)] ==
             ECC_CORRECTED);
      end else begin
        carry_corrected_q <= 1'b0;
      end
    end
  end

  fa_bucket_t                       read_image_q;
  logic        [SlotsPerBucket-1:0] read_correctable_q;
  logic        [SlotsPerBucket-1:0] prev_correctable_q;
  logic                             moved_seen_q;
  logic                             moved_pair_q;
  logic        [         RuleW-1:0] moved_rule_q;
  slot_addr_t                       moved_from_q;
  logic        [       SettleW-1:0] settle_q;
  logic        [       PathLen-1:0] written_q;
  logic                             write_accept;
  fa_bucket_t                       written;
  logic        [      BankIdxW-1:0] write_bank;
  logic        [    BucketIdxW-1:0] write_bucket;
  logic                             kept_ok;
  logic                             bad_kept;
  logic                             changed_encoded;
  logic                             break_after_make;
  logic                             new_copy_pending;
  logic                             path_distinct;
  logic signed [        DeltaW-1:0] seen_delta;

  always_ff @(posedge clk_i) begin
    if (capture) begin
      read_image_q <= side_bucket[phase_q==PHASE_EXEC?cur_side : req_addr_q.bank[0]];
      for (int s = 0; s < SlotsPerBucket; s++) begin
        read_correctable_q[s] <= bank_dec_status_i[{
          part_q, phase_q == PHASE_EXEC ? cur_side : req_addr_q.bank[0]
        }][s] != ECC_UNCORRECTABLE;
        prev_correctable_q[s] <= bank_dec_status_i[{part_q, prev_side}][s] != ECC_UNCORRECTABLE;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      moved_seen_q <= 1'b0;
      moved_pair_q <= 1'b0;
      moved_rule_q <= '0;
      moved_from_q <= '0;
      settle_q     <= '0;
      written_q    <= '0;
    end else begin
      if (req_valid_i && req_ready_o) begin
        moved_seen_q <= 1'b0;
        written_q    <= '0;
      end else if (write_accept && put_moved_q) begin
        moved_seen_q <= 1'b1;
        moved_pair_q <= sel_q[move_to_q.slot|SlotIdxW'(1)] == SEL_SECOND;
        moved_rule_q <= move_rule_q;
        moved_from_q <= move_from_q;
      end
      if (write_accept && phase_q == PHASE_EXEC) begin
        written_q <= written_q | (PathLen'(1) << step_q);
      end
      if (write_accept) begin
        settle_q <= SettleW'(OpSettleCycles);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end
    end
  end

  assign write_accept = op_accept && op_q.kind == OP_BANK_WRITE;
  assign written = fa_bucket_t'(op_wdata_o);
  assign write_bank = phase_q == PHASE_EXEC ? {part_q, cur_side} : req_addr_q.bank;
  assign write_bucket = phase_q == PHASE_EXEC ? cur_bucket : req_addr_q.bucket;

  always_comb begin
    int used_before;
    int used_after;
    kept_ok = 1'b1;
    bad_kept = 1'b1;
    changed_encoded = 1'b1;
    break_after_make = 1'b1;
    new_copy_pending = 1'b1;
    used_before = 0;
    used_after = 0;
    for (int s = 0; s < SlotsPerBucket; s++) begin
      used_before += int'(read_image_q[s].state != SLOT_EMPTY);
      used_after += int'(written[s].state != SLOT_EMPTY);
      if (sel_q[s] == SEL_KEEP &&
          (written[s] != read_image_q[s] || op_keep_o[s] == read_correctable_q[s])) begin
        kept_ok = 1'b0;
      end
      if (written[s] != read_image_q[s]) begin
        // An uncorrectable slot is never rewritten, only cleared by a delete or as the
        // resident taken out of a path step. The slot that a moved resident left may also
        // take the next copy, because that resident's copy was written whole before the
        // upset could be seen, so no corrupted content stays in use.
        if (!read_correctable_q[s] && !(written[s] == '0 && sel_q[s] == SEL_ZERO &&
                   (phase_q == PHASE_EXEC || req_op_q == PLACE_CLEAR)) &&
            !(phase_q == PHASE_EXEC && moved_seen_q && moved_from_q.bank == write_bank &&
              moved_from_q.bucket == write_bucket &&
              (moved_from_q.slot == SlotIdxW'(s) ||
               (moved_pair_q && (moved_from_q.slot | SlotIdxW'(1)) == SlotIdxW'(s))))) begin
          bad_kept = 1'b0;
        end
        if (op_keep_o[s]) begin
          changed_encoded = 1'b0;
        end
        // A resident leaves its slot only after its new place was written
        if (phase_q == PHASE_EXEC && read_image_q[s].state != SLOT_EMPTY &&
            !(moved_seen_q && moved_from_q.bank == write_bank &&
              moved_from_q.bucket == write_bucket &&
              (moved_from_q.slot == SlotIdxW'(s) ||
               (moved_pair_q && (moved_from_q.slot | SlotIdxW'(1)) == SlotIdxW'(s))) &&
              (read_image_q[s].rule == moved_rule_q || !read_correctable_q[s]))) begin
          break_after_make = 1'b0;
        end
        // The new copy is written pending
        if (phase_q == PHASE_EXEC && step_q == '0 && written[s] != '0 &&
            (written[s].state != SLOT_PENDING || written[s].rule != req_copy_i.first.rule)) begin
          new_copy_pending = 1'b0;
        end
      end
    end
    seen_delta = DeltaW'(used_after - used_before);
  end

  // Buckets of a path differ on each side
  always_comb begin
    path_distinct = 1'b1;
    for (int i = 0; i < PathLen; i++) begin
      for (int j = i + 2; j < PathLen; j += 2) begin
        if (j <= int'(req_path_i.moves) && req_path_i.bucket[i] == req_path_i.bucket[j]) begin
          path_distinct = 1'b0;
        end
      end
    end
  end

  `FA_ASSERT(WdataSettled, settle_q != '0 |-> $stable(op_wdata_o) && $stable(op_keep_o), clk_i,
             rst_ni)
  `FA_ASSERT(UntouchedSlotsKept, write_accept |-> kept_ok, clk_i, rst_ni)
  `FA_ASSERT(UncorrectableNeverRewritten, write_accept |-> bad_kept, clk_i, rst_ni)
  `FA_ASSERT(ChangedSlotEncoded, write_accept |-> changed_encoded, clk_i, rst_ni)
  `FA_ASSERT(MakeBeforeBreak, write_accept |-> break_after_make, clk_i, rst_ni)
  `FA_ASSERT(NewCopyPending, write_accept |-> new_copy_pending, clk_i, rst_ni)
  `FA_ASSERT(OccDeltaMatches, write_accept |-> seen_delta == op_occ_delta_o, clk_i, rst_ni)
  `FA_ASSERT(PathBucketWrittenOnce,
             write_accept && phase_q == PHASE_EXEC |-> (written_q & (PathLen'(1) << step_q)) == '0,
             clk_i, rst_ni)
  `FA_ASSERT(PathBucketsDistinct, state_q != ST_IDLE && phase_q == PHASE_EXEC |-> path_distinct,
             clk_i, rst_ni)

  // Invariants of the request in flight
  // They are plain clocked assertions of one expression, so that the proofs take them as lemmas.
  fa_bucket_t             read_prev_q;
  logic                   captured;
  logic                   planned;
  fa_op_t                 write_op;
  fa_slot_t   [Sides-1:0] carry_expected;
  fa_bucket_t             image_expected;
  logic                   sel_ok;

  always_ff @(posedge clk_i) begin
    if (capture) begin
      read_prev_q <= side_bucket[prev_side];
    end
  end

  assign captured = (state_q == ST_WAIT && !rd_pending_q) || state_q == ST_PLAN;
  assign planned  = state_q inside {ST_BUILD, ST_WRITE, ST_MOVE};

  // Form the write of the current step
  always_comb begin
    write_op                       = '0;
    write_op.kind                  = OP_BANK_WRITE;
    write_op.bank_mask[write_bank] = 1'b1;
    write_op.bucket[write_bank]    = write_bucket;
  end

  // Form the carried copy as read, and as given its alternate bucket in the plan
  always_comb begin
    for (int h = 0; h < Sides; h++) begin
      if (has_in) begin
        carry_expected[h] = read_prev_q[h==0?in_slot : (in_slot|SlotIdxW'(1))];
      end else begin
        carry_expected[h] = h == 0 ? req_copy_i.first : req_copy_i.second;
      end
      if (planned) begin
        carry_expected[h].alt_bucket = new_alt;
      end
    end
  end

  // Form the image of the write from the read and the plan
  always_comb begin
    for (int s = 0; s < SlotsPerBucket; s++) begin
      case (sel_q[s])
        SEL_ZERO: image_expected[s] = '0;
        SEL_FIRST: image_expected[s] = carry_q[0];
        SEL_SECOND: image_expected[s] = carry_q[1];
        SEL_PATCH:
        image_expected[s] = patch_slot(read_image_q[s], req_op_q == PLACE_MAKE_VALID, req_action_q);
        default: image_expected[s] = read_image_q[s];
      endcase
    end
  end

  // Keep exactly the untouched slots that were read uncorrectable
  logic [SlotsPerBucket-1:0] keep_expected;

  always_comb begin
    for (int s = 0; s < SlotsPerBucket; s++) begin
      keep_expected[s] = sel_q[s] == SEL_KEEP && !read_correctable_q[s];
    end
  end

  // Check the plan against the read: a copy goes only to a free slot or one taken out
  always_comb begin
    sel_ok = 1'b1;
    for (int s = 0; s < SlotsPerBucket; s++) begin
      if (phase_q == PHASE_EXEC) begin
        if (sel_q[s] == SEL_PATCH || (sel_q[s] == SEL_ZERO && !out_mask[s]) ||
            (sel_q[s] inside {SEL_FIRST, SEL_SECOND} && !out_mask[s] &&
             !(read_correctable_q[s] && read_image_q[s].state == SLOT_EMPTY))) begin
          sel_ok = 1'b0;
        end
        if (sel_q[s] == SEL_SECOND && (s % 2 == 0 || sel_q[s^1] != SEL_FIRST)) begin
          sel_ok = 1'b0;
        end
      end else begin
        if ((sel_q[s] != SEL_KEEP && !single_mask[s]) || sel_q[s] inside {SEL_FIRST, SEL_SECOND} ||
            (sel_q[s] == SEL_ZERO && req_op_q != PLACE_CLEAR) ||
            (sel_q[s] == SEL_PATCH && !(req_op_q inside {PLACE_MAKE_VALID, PLACE_SET_ACTION} &&
                                        read_correctable_q[s]))) begin
          sel_ok = 1'b0;
        end
      end
    end
  end

  // Summarize a bucket as read, as the summary does
  logic summary_ok;

  always_comb begin
    summary_ok = 1'b1;
    for (int s = 0; s < SlotsPerBucket; s++) begin
      if (sum_correctable[plan_side][s] != read_correctable_q[s] ||
          sum_free[plan_side][s] != (read_correctable_q[s] && read_image_q[s].state == SLOT_EMPTY) ||
              sum_used[plan_side][s] != (read_image_q[s].state != SLOT_EMPTY)) begin
        summary_ok = 1'b0;
      end
      if (phase_q == PHASE_EXEC && has_in && sum_single[prev_side][s] != (prev_correctable_q[s] &&
          read_prev_q[s].state inside {SLOT_PENDING, SLOT_VALID} &&
              read_prev_q[s].kind inside {KIND_IPV4, KIND_MAC})) begin
        summary_ok = 1'b0;
      end
    end
    for (int p = 0; p < PairsPerBucket; p++) begin
      if (phase_q == PHASE_EXEC && has_in && sum_pair[prev_side][p] != (prev_correctable_q[2*p] &&
          prev_correctable_q[2*p+1] && read_prev_q[2*p].state inside {SLOT_PENDING, SLOT_VALID} &&
              read_prev_q[2*p+1].state inside {SLOT_PENDING, SLOT_VALID} && read_prev_q[2*p].kind ==
              KIND_IPV6_FIRST && read_prev_q[2*p+1].kind == KIND_IPV6_SECOND &&
              read_prev_q[2*p].rule == read_prev_q[2*p+1].rule)) begin
        summary_ok = 1'b0;
      end
    end
  end

  SummaryOfRead :
  assert property (@(posedge clk_i) !rst_ni || !(state_q == ST_PLAN || planned) || summary_ok)
  else $error("assertion SummaryOfRead failed");
  PlanHeld :
  assert property (@(posedge clk_i) !rst_ni || !planned || (plan_write && sel_q == sel_d))
  else $error("assertion PlanHeld failed");
  MoveOfThisStep :
  assert property (@(posedge clk_i) !rst_ni || !planned || phase_q != PHASE_EXEC ||
      (move_from_q == slot_addr_t'({part_q, prev_side, prev_bucket, in_slot}) &&
       move_to_q == slot_addr_t'({part_q, cur_side, cur_bucket, put_slot}) &&
       move_rule_q == carry_q[0].rule && (state_q != ST_MOVE ||
       (moved_seen_q && moved_from_q == move_from_q && moved_pair_q == in_pair))))
  else $error("assertion MoveOfThisStep failed");
  IdleQuiet :
  assert property (@(posedge clk_i) !rst_ni || state_q != ST_IDLE ||
      (!op_valid_q && !rd_pending_q && !move_valid_q))
  else $error("assertion IdleQuiet failed");
  ReadIssued :
  assert property (@(posedge clk_i) !rst_ni || state_q != ST_READ ||
      (!rd_pending_q && !move_valid_q && (!op_valid_q || op_q == read_op)))
  else $error("assertion ReadIssued failed");
  ReadReturning :
  assert property (@(posedge clk_i) !rst_ni || state_q != ST_WAIT ||
      (!op_valid_q && !move_valid_q && op_q == read_op &&
       (rd_pending_q || u_summary.raw_valid_q || sum_valid)))
  else $error("assertion ReadReturning failed");
  WriteBuilt :
  assert property (@(posedge clk_i) !rst_ni || !(state_q inside {ST_PLAN, ST_BUILD}) ||
      (!op_valid_q && !rd_pending_q && !move_valid_q))
  else $error("assertion WriteBuilt failed");
  WriteOffered :
  assert property (@(posedge clk_i) !rst_ni || state_q != ST_WRITE ||
      (op_valid_q && op_q == write_op && !rd_pending_q && !move_valid_q))
  else $error("assertion WriteOffered failed");
  MoveOffered :
  assert property (@(posedge clk_i) !rst_ni || state_q != ST_MOVE ||
      (move_valid_q && !op_valid_q && !rd_pending_q && put_moved_q && !abort_q &&
       phase_q == PHASE_EXEC && has_in))
  else $error("assertion MoveOffered failed");
  StepInPath :
  assert property (@(posedge clk_i) !rst_ni || state_q == ST_IDLE || phase_q != PHASE_EXEC ||
      step_q <= req_path_i.moves)
  else $error("assertion StepInPath failed");
  MovedIntoPath :
  assert property (@(posedge clk_i) !rst_ni || !planned || phase_q != PHASE_EXEC ||
      (put_moved_q == (put_ok && has_in) && abort_q == !put_ok))
  else $error("assertion MovedIntoPath failed");
  MoveOfStepBefore :
  assert property (@(posedge clk_i) !rst_ni || state_q inside {ST_IDLE, ST_MOVE} ||
      phase_q != PHASE_EXEC || !has_out || (moved_seen_q && moved_from_q.bank == write_bank &&
      moved_from_q.bucket == write_bucket && moved_from_q.slot == out_slot &&
      moved_pair_q == out_pair))
  else $error("assertion MoveOfStepBefore failed");
  ImageAsRead :
  assert property (@(posedge clk_i) !rst_ni || !(captured || state_q == ST_BUILD) ||
      image_q == read_image_q)
  else $error("assertion ImageAsRead failed");
  ImageAsPlanned :
  assert property (@(posedge clk_i) !rst_ni || !(state_q inside {ST_WRITE, ST_MOVE}) ||
      image_q == image_expected)
  else $error("assertion ImageAsPlanned failed");
  CarryAsRead :
  assert property (@(posedge clk_i) !rst_ni || phase_q != PHASE_EXEC || !(captured || planned) ||
      carry_q == carry_expected)
  else $error("assertion CarryAsRead failed");
  KeepAsPlanned :
  assert property (@(posedge clk_i) !rst_ni || !planned || keep_q == keep_expected)
  else $error("assertion KeepAsPlanned failed");
  PlanMatchesRead :
  assert property (@(posedge clk_i) !rst_ni || !planned || sel_ok)
  else $error("assertion PlanMatchesRead failed");
`endif

  `FA_ASSERT(OpHeld, op_valid_o && !op_ready_i |=> op_valid_o && $stable(op_o) && $stable
                     (op_wdata_o) && $stable(op_occ_delta_o) && $stable(op_keep_o), clk_i, rst_ni)
  `FA_ASSERT(OneBankWritten, op_valid_o && op_o.kind == OP_BANK_WRITE |-> $onehot(op_o.bank_mask),
             clk_i, rst_ni)
  `FA_ASSERT(OnlyBankOps, op_valid_o |-> op_o.kind inside {OP_BANK_READ, OP_BANK_WRITE}, clk_i,
             rst_ni)
  `FA_ASSERT(MoveHeld, move_valid_o && !move_ready_i |=> move_valid_o && $stable
                       ({move_rule_o, move_from_o, move_to_o}), clk_i, rst_ni)
  `FA_ASSERT(PathHeld, state_q != ST_IDLE && phase_q == PHASE_EXEC |-> $stable(req_path_i), clk_i,
             rst_ni)
  `FA_ASSERT(CopyHeld, state_q != ST_IDLE && req_op_q == PLACE_COPY |-> $stable(req_copy_i), clk_i,
             rst_ni)
  `FA_ASSERT(ReadOnlyWhenAsked, bank_dec_valid_i && state_q != ST_IDLE |-> rd_pending_q, clk_i,
             rst_ni)
  `FA_ASSERT(ReadsApart, op_accept |-> !rd_pending_q, clk_i, rst_ni)
  `FA_ASSERT(SearchReadsWhenIdle, search_capture_i |-> state_q == ST_IDLE && !rd_pending_q, clk_i,
             rst_ni)
  `FA_ASSERT(DoneOnce, done_o |=> !done_o, clk_i, rst_ni)
  `FA_ASSERT(DoneWhenIdle, done_o |-> state_q == ST_IDLE, clk_i, rst_ni)
  `FA_ASSERT(StepsDescend,
             state_q != ST_IDLE && phase_q == PHASE_EXEC |-> step_q <= req_path_i.moves, clk_i,
             rst_ni)
  `FA_ASSERT(
      PathDistinct,
      state_q == ST_PLAN && phase_q == PHASE_EXEC && has_in |-> prev_bucket != cur_bucket || prev_side != cur_side,
      clk_i, rst_ni)
  `FA_ASSERT_KNOWN(ReadyKnown, req_ready_o, clk_i, rst_ni)
  `FA_ASSERT_KNOWN(OpValidKnown, op_valid_o, clk_i, rst_ni)
  `FA_ASSERT_KNOWN(MoveValidKnown, move_valid_o, clk_i, rst_ni)
  `FA_ASSERT_KNOWN(DoneKnown, done_o, clk_i, rst_ni)
  `FA_ASSERT(OpKnown, op_valid_o |-> !$isunknown({op_o, op_occ_delta_o}), clk_i, rst_ni)
  `FA_ASSERT(WdataKnown, op_valid_o && op_o.kind == OP_BANK_WRITE |-> !$isunknown(op_wdata_o),
             clk_i, rst_ni)
  `FA_ASSERT(MovedSingleKind,
             move_valid_o && !in_pair |-> carry_q[0].kind inside {KIND_IPV4, KIND_MAC}, clk_i,
             rst_ni)
  `FA_COVER(MovedPair, move_valid_o && move_ready_i && in_pair, clk_i, rst_ni)
  `FA_COVER(MovedMacResident,
            move_valid_o && move_ready_i && !in_pair && carry_q[0].kind == KIND_MAC, clk_i, rst_ni)
  `FA_COVER(CorrectedSlotMoved, move_valid_o && move_ready_i && carry_corrected_q, clk_i, rst_ni)
  `FA_COVER(UncorrectableSlotLeft,
            op_valid_o && op_ready_i && op_o.kind == OP_BANK_WRITE && op_keep_o != '0, clk_i,
            rst_ni)
  `FA_COVER(PathAborted, state_q == ST_PLAN && phase_q == PHASE_EXEC && plan_abort, clk_i, rst_ni)
  `FA_COVER(PathStopped, state_q == ST_PLAN && phase_q == PHASE_EXEC && stop_q, clk_i, rst_ni)
  `FA_COVER(FourMovesDone, done_o && ok_o && req_path_i.moves == LevelW'(MaxMoves), clk_i, rst_ni)

endmodule
