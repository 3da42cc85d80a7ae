// Relocation move proof

`include "fv_path.svh"

module fv_move
  import fa_pkg::*;
#(
    parameter  int unsigned SmallBucketW = 2,
    parameter  int unsigned SmallRuleW   = 2,
    localparam int unsigned SmallW       = 9 + SmallBucketW + SmallRuleW,
    localparam int unsigned Sides        = 2,
    localparam int unsigned Halves       = 2,
    localparam int unsigned DeltaW       = 4,
    localparam int unsigned LevelW       = $clog2(MaxMoves + 1),
    localparam int unsigned PathLen      = MaxMoves + 1,
    localparam int unsigned CountW       = 4
) (
    input logic                                                            clk_i,
    input logic                                                            rst_ni,
    // Request, in the reduced slot format
    input logic                                                            req_valid_i,
    input fa_place_op_e                                                    req_op_i,
    input logic                                                            copy_pair_i,
    input logic         [SmallBucketW-1:0]                                 copy_bucket0_i,
    input logic         [SmallBucketW-1:0]                                 copy_bucket1_i,
    input logic         [  SmallRuleW-1:0]                                 copy_rule_i,
    input logic         [             5:0]                                 copy_payload_i,
    input logic                                                            addr_side_i,
    input logic         [SmallBucketW-1:0]                                 addr_bucket_i,
    input logic         [    SlotIdxW-1:0]                                 addr_slot_i,
    input logic                                                            req_pair_i,
    input logic                                                            req_action_i,
    // Path of the copy, in the reduced bucket numbers
    input logic         [      LevelW-1:0]                                 path_moves_i,
    input logic                                                            path_first_side_i,
    input logic         [     PathLen-1:0][  SmallBucketW-1:0]             path_bucket_i,
    input logic         [    MaxMoves-1:0][      SlotIdxW-1:0]             path_slot_i,
    input logic         [    MaxMoves-1:0]                                 path_pair_i,
    input logic         [    MaxMoves-1:0][    SmallRuleW-1:0]             path_rule_i,
    // Handshakes of the engine
    input logic                                                            move_ready_i,
    input logic                                                            op_ready_i,
    // Read data of every slot that is not followed, and the outcome of a slot that is not
    // uncorrectable
    input logic         [       Sides-1:0][SlotsPerBucket-1:0][SmallW-1:0] any_slot_i,
    input logic         [       Sides-1:0][SlotsPerBucket-1:0]             any_corrected_i,
    // Resident followed through a placement, picked at its start
    input logic                                                            track_side_i,
    input logic         [SmallBucketW-1:0]                                 track_bucket_i,
    input logic                                                            track_pair_i,
    input logic         [      Halves-1:0][        SmallW-1:0]             track_value_i
);

  `include "fv_slot.svh"

  // The slot with a new alternate bucket, written encoded
  function automatic small_t with_alt(small_t reduced, logic [SmallBucketW-1:0] alt);
    small_t moved;
    moved     = reduced;
    moved.alt = alt;
    return encoded(moved);
  endfunction

  function automatic logic is_pair(small_t first, small_t second);
    return live(first) && live(second) && first.kind == KIND_IPV6_FIRST &&
        second.kind == KIND_IPV6_SECOND && first.rule == second.rule;
  endfunction

  logic                                started_q = 1'b0;
  logic                                req_ready;
  logic                                done;
  logic                                ok;
  logic           [     SlotAddrW-1:0] addr;
  logic                                move_valid;
  logic           [         RuleW-1:0] move_rule;
  logic           [     SlotAddrW-1:0] move_from;
  logic           [     SlotAddrW-1:0] move_to;
  logic                                op_valid;
  fa_op_t                              op;
  logic           [       BucketW-1:0] op_wdata;
  logic signed    [        DeltaW-1:0] op_occ_delta;
  logic           [SlotsPerBucket-1:0] op_keep;
  logic                                bank_dec_valid;
  logic           [       BucketW-1:0] bank_dec_rdata   [NumBanks];
  fa_ecc_status_e [SlotsPerBucket-1:0] bank_dec_status  [NumBanks];
  logic                                start;

  assign start = req_valid_i && req_ready;

  // Hold the request while the unit works on it, as the placer does
  fa_place_op_e                                      op_q;
  logic                                              copy_pair_q;
  logic         [SmallBucketW-1:0]                   copy_bucket0_q;
  logic         [SmallBucketW-1:0]                   copy_bucket1_q;
  logic         [  SmallRuleW-1:0]                   copy_rule_q;
  logic         [             5:0]                   copy_payload_q;
  logic         [   SlotAddrW-1:0]                   req_addr_q;
  logic                                              req_pair_q;
  logic                                              req_action_q;
  logic         [      LevelW-1:0]                   moves_q;
  logic                                              first_side_q;
  logic         [     PathLen-1:0][SmallBucketW-1:0] path_bucket_q;
  logic         [    MaxMoves-1:0][    SlotIdxW-1:0] path_slot_q;
  logic         [    MaxMoves-1:0]                   path_pair_q;
  logic         [    MaxMoves-1:0][  SmallRuleW-1:0] path_rule_q;

  always_ff @(posedge clk_i) begin
    if (start) begin
      op_q           <= req_op_i;
      copy_pair_q    <= copy_pair_i;
      copy_bucket0_q <= copy_bucket0_i;
      copy_bucket1_q <= copy_bucket1_i;
      copy_rule_q    <= copy_rule_i;
      copy_payload_q <= copy_payload_i;
      req_addr_q     <= {BankIdxW'(addr_side_i), BucketIdxW'(addr_bucket_i), addr_slot_i};
      req_pair_q     <= req_pair_i;
      req_action_q   <= req_action_i;
      moves_q        <= path_moves_i;
      first_side_q   <= path_first_side_i;
      path_bucket_q  <= path_bucket_i;
      path_slot_q    <= path_slot_i;
      path_pair_q    <= path_pair_i;
      path_rule_q    <= path_rule_i;
    end
  end

  // Select the request inputs while idle and the held request otherwise
  logic                                      held;
  logic                                      pair_in;
  logic [SmallBucketW-1:0]                   bucket0_in;
  logic [SmallBucketW-1:0]                   bucket1_in;
  logic [  SmallRuleW-1:0]                   rule_in;
  logic [             5:0]                   payload_in;
  logic [      LevelW-1:0]                   moves_in;
  logic                                      first_side_in;
  logic [     PathLen-1:0][SmallBucketW-1:0] bucket_in;
  logic [    MaxMoves-1:0][    SlotIdxW-1:0] slot_in;
  logic [    MaxMoves-1:0]                   move_pair_in;
  logic [    MaxMoves-1:0][  SmallRuleW-1:0] move_rule_in;

  assign held          = !req_ready;
  assign pair_in       = held ? copy_pair_q : copy_pair_i;
  assign bucket0_in    = held ? copy_bucket0_q : copy_bucket0_i;
  assign bucket1_in    = held ? copy_bucket1_q : copy_bucket1_i;
  assign rule_in       = held ? copy_rule_q : copy_rule_i;
  assign payload_in    = held ? copy_payload_q : copy_payload_i;
  assign moves_in      = held ? moves_q : path_moves_i;
  assign first_side_in = held ? first_side_q : path_first_side_i;
  assign bucket_in     = held ? path_bucket_q : path_bucket_i;
  assign slot_in       = held ? path_slot_q : path_slot_i;
  assign move_pair_in  = held ? path_pair_q : path_pair_i;
  assign move_rule_in  = held ? path_rule_q : path_rule_i;

  // Build the copy and the path on partition 0
  fa_copy_t       copy;
  fa_place_path_t path;

  assign copy = build_copy(pair_in, rule_in, payload_in, bucket0_in, bucket1_in);

  always_comb begin
    path            = '0;
    path.moves      = moves_in;
    path.first_side = first_side_in;
    for (int i = 0; i < PathLen; i++) begin
      path.bucket[i] = BucketIdxW'(bucket_in[i]);
    end
    for (int m = 0; m < MaxMoves; m++) begin
      path.slot[m] = slot_in[m];
      path.pair[m] = move_pair_in[m];
      path.rule[m] = RuleW'(move_rule_in[m]);
    end
  end

  fa_place_move u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .req_valid_i      (req_valid_i),
      .req_ready_o      (req_ready),
      .req_op_i         (req_op_i),
      .req_path_i       (path),
      .req_copy_i       (copy),
      .req_addr_i       ({BankIdxW'(addr_side_i), BucketIdxW'(addr_bucket_i), addr_slot_i}),
      .req_pair_i       (req_pair_i),
      .req_action_i     (ActionIdxW'(req_action_i)),
      .done_o           (done),
      .ok_o             (ok),
      .addr_o           (addr),
      .move_valid_o     (move_valid),
      .move_ready_i     (move_ready_i),
      .move_rule_o      (move_rule),
      .move_from_o      (move_from),
      .move_to_o        (move_to),
      .op_valid_o       (op_valid),
      .op_o             (op),
      .op_ready_i       (op_ready_i),
      .op_wdata_o       (op_wdata),
      .op_occ_delta_o   (op_occ_delta),
      .op_keep_o        (op_keep),
      .bank_dec_valid_i (bank_dec_valid),
      .bank_dec_rdata_i (bank_dec_rdata),
      .bank_dec_status_i(bank_dec_status),
      .search_capture_i (1'b0),
      .search_part_i    ('0),
      .bucket_o         (),
      .sum_valid_o      (),
      .sum_free_o       (),
      .sum_single_o     (),
      .sum_pair_o       (),
      .sum_alt_o        ()
  );

  // Follow one resident or IPv6 pair: an aligned pair of slots picked at the start
  logic                                    tracked_q;
  logic                                    track_side_q;
  logic   [SmallBucketW-1:0]               track_bucket_q;
  logic                                    track_pair_q;
  small_t [      Halves-1:0]               track_q;
  logic   [      Halves-1:0]               orig_live_q;
  logic   [      Halves-1:0]               new_live_q;
  logic   [      Halves-1:0][SlotIdxW-1:0] new_slot_q;
  small_t [      Halves-1:0]               moved_copy;
  logic                                    track_is_pair;

  always_comb begin
    for (int h = 0; h < Halves; h++) begin
      moved_copy[h] = with_alt(track_q[h], track_bucket_q);
    end
  end

  assign track_is_pair = is_pair(track_q[0], track_q[1]);

  // Return the followed slots as they stand and any value for every other slot
  logic   [Sides-1:0][  SmallBucketW-1:0] read_bucket_q;
  logic   [Sides-1:0]                     read_mask_q;
  logic   [      1:0]                     read_valid_q;
  small_t [Sides-1:0][SlotsPerBucket-1:0] returned;
  small_t [Sides-1:0][SlotsPerBucket-1:0] read_data_q;
  logic   [Sides-1:0]                     read_fresh_q;
  logic                                   accept;
  logic                                   write_accept;
  logic                                   read_accept;

  assign accept       = op_valid && op_ready_i;
  assign write_accept = accept && op.kind == OP_BANK_WRITE;
  assign read_accept  = accept && op.kind == OP_BANK_READ;

  always_comb begin
    for (int side = 0; side < Sides; side++) begin
      for (int s = 0; s < SlotsPerBucket; s++) begin
        returned[side][s] = small_t'(any_slot_i[side][s]);
        if (tracked_q && side == int'(track_side_q) && read_bucket_q[side] == track_bucket_q &&
            s / 2 == int'(track_pair_q) && orig_live_q[s%2]) begin
          returned[side][s] = track_q[s%2];
        end
        for (int h = 0; h < Halves; h++) begin
          if (tracked_q && side != int'(track_side_q) && new_live_q[h] &&
              read_bucket_q[side] == track_q[h].alt && new_slot_q[h] == SlotIdxW'(s)) begin
            returned[side][s] = moved_copy[h];
          end
        end
      end
    end
  end

  // Return the decoded buckets, whose outcome the unit takes from the status port only
  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      bank_dec_rdata[b]  = '0;
      bank_dec_status[b] = {SlotsPerBucket{ECC_CLEAN}};
    end
    for (int side = 0; side < Sides; side++) begin
      for (int s = 0; s < SlotsPerBucket; s++) begin
        bank_dec_rdata[side][s*SlotW+:SlotW] = expand(returned[side][s]);
        bank_dec_status[side][s] = read_status(returned[side][s], any_corrected_i[side][s]);
      end
    end
  end

  assign bank_dec_valid = read_valid_q[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= '0;
      read_fresh_q <= '0;
    end else begin
      read_valid_q <= {read_valid_q[0], read_accept};
      if (start || accept) begin
        read_fresh_q <= '0;
      end else if (bank_dec_valid) begin
        read_fresh_q <= read_mask_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_accept) begin
      read_mask_q <= op.bank_mask[Sides-1:0];
      for (int side = 0; side < Sides; side++) begin
        read_bucket_q[side] <= op.bucket[side][SmallBucketW-1:0];
      end
    end
    if (bank_dec_valid) begin
      read_data_q <= returned;
    end
  end

  // Take a bank write apart
  logic                            write_side;
  logic       [  SmallBucketW-1:0] write_bucket;
  fa_bucket_t                      written;
  small_t     [SlotsPerBucket-1:0] new_slots;
  small_t     [SlotsPerBucket-1:0] old_slots;
  small_t     [SlotsPerBucket-1:0] far_slots;

  assign write_side   = op.bank_mask[1];
  assign write_bucket = op.bucket[write_side][SmallBucketW-1:0];
  assign written      = fa_bucket_t'(op_wdata);

  always_comb begin
    for (int s = 0; s < SlotsPerBucket; s++) begin
      new_slots[s] = compress(written[s], op_keep[s]);
      old_slots[s] = read_data_q[write_side][s];
      far_slots[s] = read_data_q[!write_side][s];
    end
  end

  // Update the followed resident on every write
  logic [Halves-1:0]               orig_live_d;
  logic [Halves-1:0]               new_live_d;
  logic [Halves-1:0][SlotIdxW-1:0] new_slot_d;
  logic                            orig_written;

  assign orig_written = write_accept && write_side == track_side_q &&
      write_bucket == track_bucket_q;

  always_comb begin
    orig_live_d = orig_live_q;
    new_live_d  = new_live_q;
    new_slot_d  = new_slot_q;
    for (int h = 0; h < Halves; h++) begin
      if (orig_written && new_slots[2*track_pair_q+h] != track_q[h]) begin
        orig_live_d[h] = 1'b0;
      end
      if (write_accept && write_side != track_side_q && write_bucket == track_q[h].alt &&
          !track_is_pair) begin
        if (!(new_live_q[h] && new_slots[new_slot_q[h]] == moved_copy[h])) begin
          new_live_d[h] = 1'b0;
          for (int s = SlotsPerBucket - 1; s >= 0; s--) begin
            if (new_slots[s] == moved_copy[h]) begin
              new_live_d[h] = 1'b1;
              new_slot_d[h] = SlotIdxW'(s);
            end
          end
        end
      end
    end

    // Take a pair only as a whole, in an aligned pair of slots
    if (write_accept && write_side != track_side_q && write_bucket == track_q[0].alt &&
        track_is_pair) begin
      if (!(new_live_q == '1 && new_slots[new_slot_q[0]] == moved_copy[0] &&
            new_slots[new_slot_q[1]] == moved_copy[1])) begin
        new_live_d = '0;
        for (int p = SlotsPerBucket / 2 - 1; p >= 0; p--) begin
          if (new_slots[2*p] == moved_copy[0] && new_slots[2*p+1] == moved_copy[1]) begin
            new_live_d = '1;
            new_slot_d = {SlotIdxW'(2 * p + 1), SlotIdxW'(2 * p)};
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_q   <= 1'b0;
      orig_live_q <= '0;
      new_live_q  <= '0;
    end else if (start) begin
      tracked_q   <= req_op_i == PLACE_COPY;
      orig_live_q <= '1;
      new_live_q  <= '0;
    end else begin
      orig_live_q <= orig_live_d;
      new_live_q  <= new_live_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      track_side_q   <= track_side_i;
      track_bucket_q <= track_bucket_i;
      track_pair_q   <= track_pair_i;
      for (int h = 0; h < Halves; h++) begin
        track_q[h] <= small_t'(track_value_i[h]);
      end
    end
    new_slot_q <= new_slot_d;
  end

  // Count the operations of a request and the cycles it spends in a state of its own
  logic [CountW-1:0] reads_q;
  logic [CountW-1:0] writes_q;
  logic              wrote_q;
  logic [CountW-1:0] dwell_q;
  logic [       2:0] state_seen_q;
  logic              engine_holds;
  logic [CountW-1:0] dwell;

  assign engine_holds = (op_valid && !op_ready_i) || (move_valid && !move_ready_i);
  assign dwell = 3'(u_dut.state_q) == state_seen_q && !req_ready ? dwell_q : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_q      <= '0;
      writes_q     <= '0;
      wrote_q      <= 1'b0;
      dwell_q      <= '0;
      state_seen_q <= '0;
    end else begin
      wrote_q      <= write_accept;
      state_seen_q <= 3'(u_dut.state_q);
      if (start) begin
        reads_q  <= '0;
        writes_q <= '0;
      end else begin
        reads_q  <= reads_q + CountW'(read_accept);
        writes_q <= writes_q + CountW'(write_accept);
      end
      dwell_q <= dwell + CountW'(!engine_holds && dwell != '1);
    end
  end

  // Judge one bank write slot by slot
  logic [         Sides-1:0][(1<<SmallBucketW)-1:0] bucket_written_q;
  logic                                             in_partition;
  logic                                             abstract_zero;
  logic                                             on_path;
  logic                                             fresh_image;
  logic                                             kept_ok;
  logic                                             make_ok;
  logic                                             single_ok;
  logic                                             break_ok;
  logic [SlotsPerBucket-1:0]                        req_slots;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bucket_written_q <= '0;
    end else if (start) begin
      bucket_written_q <= '0;
    end else if (write_accept) begin
      bucket_written_q[write_side][write_bucket] <= 1'b1;
    end
  end

  assign req_slots = request_slots(req_addr_q[SlotIdxW-1:0], req_pair_q);

  always_comb begin
    in_partition = write_in_partition(op);
    fresh_image = read_fresh_q[write_side] && read_bucket_q[write_side] == write_bucket;
    on_path = 1'b0;
    for (int i = 0; i < PathLen; i++) begin
      if (i <= int'(moves_q) && write_side == (first_side_q ^ i[0]) &&
          write_bucket == path_bucket_q[i]) begin
        on_path = 1'b1;
      end
    end
    abstract_zero = 1'b1;
    kept_ok = 1'b1;
    make_ok = 1'b1;
    single_ok = 1'b1;
    for (int s = 0; s < SlotsPerBucket; s++) begin
      small_t old_slot;
      small_t new_slot;
      logic   changed;
      old_slot = old_slots[s];
      new_slot = new_slots[s];
      changed  = new_slot != old_slot;
      if ((written[s] & ~KeptMask) != '0) begin
        abstract_zero = 1'b0;
      end

      if (op_q == PLACE_COPY) begin
        // Only a slot of a move of the path changes, or a free slot that takes a copy
        if (changed) begin
          logic named;
          named = 1'b0;
          for (int m = 0; m < MaxMoves; m++) begin
            if (m < int'(moves_q) && write_side == (first_side_q ^ m[0]) &&
                write_bucket == path_bucket_q[m] &&
                (path_slot_q[m] == SlotIdxW'(s) ||
                 (path_pair_q[m] && (path_slot_q[m] | SlotIdxW'(1)) == SlotIdxW'(s)))) begin
              named = 1'b1;
            end
          end
          if (!named && !(free(old_slot) && new_slot.state != SLOT_EMPTY)) begin
            kept_ok = 1'b0;
          end
        end

        // A slot put in is the new copy or a live resident read from the other bank in this step,
        // whole, encoded, and with the bucket it left as its alternate
        if (changed && new_slot != '0) begin
          logic   found;
          small_t first;
          small_t second;
          first  = compress(copy.first, 1'b0);
          second = compress(copy.second, 1'b0);
          found  = 1'b0;
          if ((new_slot == with_alt(
                  first, write_side ? copy_bucket0_q : copy_bucket1_q
              )) || (copy_pair_q && new_slot == with_alt(
                  second, write_side ? copy_bucket0_q : copy_bucket1_q
              ))) begin
            found = 1'b1;
          end
          for (int k = 0; k < SlotsPerBucket; k++) begin
            if (read_fresh_q[!write_side] && live(
                    far_slots[k]
                ) && new_slot == with_alt(
                    far_slots[k], read_bucket_q[!write_side]
                )) begin
              found = 1'b1;
            end
          end
          if (!found) begin
            make_ok = 1'b0;
          end
        end
      end else begin
        // A single-copy request changes only its own slots, as its operation says
        if (changed && !req_slots[s]) begin
          kept_ok = 1'b0;
        end
        if (changed && req_slots[s] && !single_change_ok(
                op_q, req_action_q, old_slot, new_slot
            )) begin
          single_ok = 1'b0;
        end
      end
    end
  end

  // A followed resident leaves its slot only when its whole copy already stands in its alternate
  always_comb begin
    break_ok = 1'b1;
    if (orig_written && tracked_q) begin
      for (int h = 0; h < Halves; h++) begin
        if (orig_live_q[h] && live(
                track_q[h]
            ) && new_slots[2*track_pair_q+h] != track_q[h] && !new_live_q[h]) begin
          break_ok = 1'b0;
        end
      end
      if (track_is_pair && orig_live_q != '0 && orig_live_d != '1 &&
          !(new_live_q == '1 && !new_slot_q[0][0] && new_slot_q[1] == (new_slot_q[0] | 1'b1))) begin
        break_ok = 1'b0;
      end
    end
  end

  // A live copy of the followed resident, or of the whole pair, stands in every cycle
  logic resident_kept;

  always_comb begin
    resident_kept = 1'b1;
    for (int h = 0; h < Halves; h++) begin
      if (tracked_q && live(track_q[h]) && !orig_live_q[h] && !new_live_q[h]) begin
        resident_kept = 1'b0;
      end
    end
    if (tracked_q && track_is_pair && orig_live_q != '1 &&
        !(new_live_q == '1 && !new_slot_q[0][0] && new_slot_q[1] == (new_slot_q[0] | 1'b1))) begin
      resident_kept = 1'b0;
    end
  end

  // Constrain the environment
  logic                moves_to_alt;
  small_t [Halves-1:0] track_in;

  assign track_in = track_value_i;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Take the path as the search proof guarantees it (MoveToNamedAlt, PairMoveEven)
  // Only the slot that a move names must give the next bucket as its alternate. The odd half of a
  // pair follows from EnvPairsShareAlt.
  always_comb begin
    moves_to_alt = 1'b1;
    for (int m = 0; m < MaxMoves; m++) begin
      if (m < int'(path_moves_i) && path_pair_i[m] && path_slot_i[m][0]) begin
        moves_to_alt = 1'b0;
      end
    end
    for (int m = 0; m < MaxMoves; m++) begin
      for (int h = 0; h < Halves; h++) begin
        if (m < int'(path_moves_i) && track_side_i == (path_first_side_i ^ m[0]) &&
            track_bucket_i == path_bucket_i[m] && path_slot_i[m][1] == track_pair_i &&
            path_slot_i[m][0] == h[0] &&
            track_in[h].alt != path_bucket_i[m+1]) begin
          moves_to_alt = 1'b0;
        end
      end
    end
  end

  EnvReset :
  assume property (@(posedge clk_i) rst_ni == started_q);
  EnvOpKnown :
  assume property (@(posedge clk_i)
      req_op_i inside {PLACE_COPY, PLACE_CLEAR, PLACE_VERIFY, PLACE_MAKE_VALID, PLACE_SET_ACTION});
  EnvPairEven :
  assume property (@(posedge clk_i) !req_pair_i || !addr_slot_i[0]);
  EnvPathAllowed :
  assume property (@(posedge clk_i) !(start && req_op_i == PLACE_COPY) || (fv_path_ok(
      1'b1, path_moves_i, path_first_side_i, path.bucket, copy.bucket0, copy.bucket1, SmallBucketW
  ) && moves_to_alt));
  // The two halves of an IPv6 pair name the same alternate bucket, as the engine writes them
  EnvPairsShareAlt :
  assume property (@(posedge clk_i) !start || !is_pair(
      track_in[0], track_in[1]
  ) || track_in[0].alt == track_in[1].alt);

  // Check every bank write
  WriteInPartition :
  assert property (@(posedge clk_i) !rst_ni || !write_accept || in_partition);
  AbstractBitsZero :
  assert property (@(posedge clk_i) !rst_ni || !write_accept || abstract_zero);
  FreshImage :
  assert property (@(posedge clk_i) !rst_ni || !write_accept || fresh_image);
  WriteOnPath :
  assert property (@(posedge clk_i) !rst_ni || !write_accept || op_q != PLACE_COPY || on_path);
  BucketOncePerPath :
  assert property (@(posedge clk_i) !rst_ni || !write_accept ||
      !bucket_written_q[write_side][write_bucket]);
  UntouchedSlotsKept :
  assert property (@(posedge clk_i) !rst_ni || !write_accept || kept_ok);
  CopyWrittenWhole :
  assert property (@(posedge clk_i) !rst_ni || !write_accept || make_ok);
  SingleChangeOnly :
  assert property (@(posedge clk_i) !rst_ni || !write_accept || single_ok);
  NoWriteOnVerify :
  assert property (@(posedge clk_i) !rst_ni || !write_accept || op_q != PLACE_VERIFY);
  MakeBeforeBreak :
  assert property (@(posedge clk_i) !rst_ni || break_ok);
  ResidentKept :
  assert property (@(posedge clk_i) !rst_ni || resident_kept);

  // Check the bound of a request
  // A placement makes one read and one write per bucket of its path, a single-copy request one
  logic [CountW-1:0] ops_bound;

  assign ops_bound = op_q == PLACE_COPY ? CountW'(moves_q) + 1'b1 : CountW'(1);

  OpsBounded :
  assert property (@(posedge clk_i) !rst_ni || req_ready ||
      (reads_q <= ops_bound && writes_q <= ops_bound));
  DoneWithLastWrite :
  assert property (@(posedge clk_i) !rst_ni || !done || op_q != PLACE_COPY ||
      ((!ok || writes_q == ops_bound) && (writes_q == '0 || wrote_q)));
  OwnCyclesBounded :
  assert property (@(posedge clk_i) !rst_ni || dwell <= CountW'(3));

  // Tie the followed resident to the move in progress
  // The lemmas from here on read registers and signals inside the unit, for the induction.
  logic in_source;
  logic out_source;
  logic [Halves-1:0] move_halves_in;
  logic [Halves-1:0] move_halves_out;

  always_comb begin
    in_source = tracked_q && u_dut.phase_q == 1'b0 && u_dut.has_in &&
        track_side_q == u_dut.prev_side &&
        BucketIdxW'(track_bucket_q) == u_dut.prev_bucket &&
        track_pair_q == u_dut.in_slot[1];
    out_source = tracked_q && u_dut.phase_q == 1'b0 && u_dut.has_out &&
        track_side_q == u_dut.cur_side &&
        BucketIdxW'(track_bucket_q) == u_dut.cur_bucket &&
        track_pair_q == u_dut.out_slot[1];
    for (int h = 0; h < Halves; h++) begin
      move_halves_in[h]  = u_dut.in_pair || u_dut.in_slot[0] == h[0];
      move_halves_out[h] = u_dut.out_pair || u_dut.out_slot[0] == h[0];
    end
  end

  logic copy_ahead;

  always_comb begin
    copy_ahead = 1'b1;
    for (int h = 0; h < Halves; h++) begin
      // The resident of the step before stands in its new bucket until this step takes it out
      if (out_source && move_halves_out[h] && u_dut.state_q != 3'd0 && u_dut.state_q != 3'd6 &&
          orig_live_q[h] && live(
              track_q[h]
          ) && !new_live_q[h]) begin
        copy_ahead = 1'b0;
      end
      // The resident moved in this step stands in its new bucket once the write has landed
      if (in_source && move_halves_in[h] && u_dut.state_q == 3'd6 && orig_live_q[h] && live(
              track_q[h]
          ) && !new_live_q[h]) begin
        copy_ahead = 1'b0;
      end
      // A resident that moved passed the check of its kind, IPv4 or MAC for a single slot
      if (((out_source && move_halves_out[h] && u_dut.state_q != 3'd0 && u_dut.state_q != 3'd6 &&
            !u_dut.out_pair) ||
           (in_source && move_halves_in[h] && u_dut.state_q == 3'd6 && !u_dut.in_pair)) &&
          orig_live_q[h] && !(live(
              track_q[h]
          ) && track_q[h].kind inside {KIND_IPV4, KIND_MAC})) begin
        copy_ahead = 1'b0;
      end
    end
    if (((out_source && u_dut.state_q != 3'd0 && u_dut.state_q != 3'd6 && u_dut.out_pair) ||
         (in_source && u_dut.state_q == 3'd6 && u_dut.in_pair)) &&
        orig_live_q == '1 && !track_is_pair) begin
      copy_ahead = 1'b0;
    end
  end

  CopyAhead :
  assert property (@(posedge clk_i) !rst_ni || copy_ahead);

  // Tie the reads of the wrapper to the unit
  logic cur_read_side;
  logic read_tied;

  assign cur_read_side = u_dut.phase_q == 1'b0 ? u_dut.cur_side :
      u_dut.req_addr_q[BucketIdxW+SlotIdxW];

  always_comb begin
    read_tied = 1'b1;
    if (u_dut.captured || u_dut.planned) begin
      for (int s = 0; s < SlotsPerBucket; s++) begin
        if (u_dut.read_image_q[s] != expand(
                read_data_q[cur_read_side][s]
            ) || u_dut.read_correctable_q[s] == read_data_q[cur_read_side][s].unc) begin
          read_tied = 1'b0;
        end
        if (u_dut.phase_q == 1'b0 && u_dut.has_in && (u_dut.read_prev_q[s] != expand(
                read_data_q[!cur_read_side][s]
            ) || u_dut.prev_correctable_q[s] == read_data_q[!cur_read_side][s].unc)) begin
          read_tied = 1'b0;
        end
      end
    end
    if (u_dut.captured || u_dut.state_q inside {3'd4, 3'd5}) begin
      if (!read_fresh_q[cur_read_side] || BucketIdxW'(read_bucket_q[cur_read_side]) !=
          u_dut.write_bucket) begin
        read_tied = 1'b0;
      end
      if (u_dut.phase_q == 1'b0 && u_dut.has_in && (!read_fresh_q[!cur_read_side] ||
          BucketIdxW'(read_bucket_q[!cur_read_side]) != u_dut.prev_bucket)) begin
        read_tied = 1'b0;
      end
    end
    if (u_dut.rd_pending_q && (read_mask_q != u_dut.op_q.bank_mask[Sides-1:0] ||
        BucketIdxW'(read_bucket_q[cur_read_side]) != u_dut.op_q.bucket[cur_read_side] ||
        (read_mask_q[!cur_read_side] &&
         BucketIdxW'(read_bucket_q[!cur_read_side]) != u_dut.op_q.bucket[!cur_read_side]))) begin
      read_tied = 1'b0;
    end
  end

  // Tie the reads of the wrapper to the followed resident
  logic read_holds_track;

  always_comb begin
    read_holds_track = 1'b1;
    for (int h = 0; h < Halves; h++) begin
      if (tracked_q && read_fresh_q[track_side_q] && read_bucket_q[track_side_q] == track_bucket_q &&
          orig_live_q[h] && read_data_q[track_side_q][2*track_pair_q+h] != track_q[h]) begin
        read_holds_track = 1'b0;
      end
      if (tracked_q && read_fresh_q[!track_side_q] &&
          read_bucket_q[!track_side_q] == track_q[h].alt && new_live_q[h] &&
          read_data_q[!track_side_q][new_slot_q[h]] != moved_copy[h]) begin
        read_holds_track = 1'b0;
      end
    end
    if (new_live_q == '1 && track_q[0].alt == track_q[1].alt && new_slot_q[0] == new_slot_q[1] &&
        moved_copy[0] != moved_copy[1]) begin
      read_holds_track = 1'b0;
    end
    // The halves of a pair move together into an aligned pair of slots
    if (tracked_q && track_is_pair && new_live_q != '0 &&
        !(new_live_q == '1 && !new_slot_q[0][0] && new_slot_q[1] == (new_slot_q[0] | 1'b1))) begin
      read_holds_track = 1'b0;
    end
  end

  // Tie the held request to the unit, and the written buckets to the steps done
  logic pairs_even;
  logic request_tied;

  // Keep the assumptions made at the start on the held path and followed resident

  always_comb begin
    pairs_even = 1'b1;
    for (int m = 0; m < MaxMoves; m++) begin
      if (m < int'(moves_q) && path_pair_q[m] && path_slot_q[m][0]) begin
        pairs_even = 1'b0;
      end
      for (int h = 0; h < Halves; h++) begin
        if (tracked_q && m < int'(moves_q) && track_side_q == (first_side_q ^ m[0]) &&
            track_bucket_q == path_bucket_q[m] && path_slot_q[m][1] == track_pair_q &&
            path_slot_q[m][0] == h[0] &&
            track_q[h].alt != path_bucket_q[m+1]) begin
          pairs_even = 1'b0;
        end
      end
    end
    if (tracked_q && track_is_pair && track_q[0].alt != track_q[1].alt) begin
      pairs_even = 1'b0;
    end
  end

  logic written_tied;

  assign request_tied = req_ready || (u_dut.req_op_q == op_q &&
      u_dut.phase_q == (op_q != PLACE_COPY) && tracked_q == (op_q == PLACE_COPY) &&
      u_dut.part_q == '0 && u_dut.req_addr_q == req_addr_q && u_dut.req_pair_q == req_pair_q &&
      u_dut.req_action_q == ActionIdxW'(req_action_q) &&
      (op_q != PLACE_COPY || (u_dut.copy_pair_q == copy_pair_q &&
       u_dut.bucket0_q == BucketIdxW'(copy_bucket0_q) &&
       u_dut.bucket1_q == BucketIdxW'(copy_bucket1_q) &&
       fv_path_ok(
      1'b1, moves_q, first_side_q, path.bucket, copy.bucket0, copy.bucket1, SmallBucketW
  ) && pairs_even)));

  always_comb begin
    written_tied = 1'b1;
    for (int side = 0; side < Sides; side++) begin
      for (int b = 0; b < (1 << SmallBucketW); b++) begin
        if (bucket_written_q[side][b] && !req_ready) begin
          logic done_step;
          done_step = 1'b0;
          for (int i = 0; i < PathLen; i++) begin
            if (op_q == PLACE_COPY && i <= int'(moves_q) && side == int'(first_side_q ^ i[0]) &&
                b == int'(path_bucket_q[i]) &&
                (i > int'(u_dut.step_q) || (i == int'(u_dut.step_q) && u_dut.state_q == 3'd6))) begin
              done_step = 1'b1;
            end
          end
          if (!done_step) begin
            written_tied = 1'b0;
          end
        end
      end
    end
    // A copy of the followed resident left or put in came with a write of this request
    for (int h = 0; h < Halves; h++) begin
      if (tracked_q && ((new_live_q[h] && !bucket_written_q[!track_side_q][track_q[h].alt]) ||
                        (!orig_live_q[h] && !bucket_written_q[track_side_q][track_bucket_q]))) begin
        written_tied = 1'b0;
      end
    end
  end

  // Count the operations of the steps done
  logic [CountW-1:0] steps_done;
  logic              counts_tied;

  assign steps_done = u_dut.phase_q == 1'b0 ? CountW'(moves_q) - CountW'(u_dut.step_q) : '0;
  assign counts_tied = req_ready ||
      (reads_q == steps_done + CountW'(u_dut.state_q inside {3'd2, 3'd3, 3'd4, 3'd5, 3'd6}) &&
       writes_q == steps_done + CountW'(u_dut.state_q == 3'd6));

  // Tie the own cycles in a state to the unit
  logic dwell_tied;

  always_comb begin
    case (u_dut.state_q)
      3'd1: dwell_tied = dwell == CountW'(u_dut.op_valid_q);
      3'd2: begin
        dwell_tied = dwell == (u_dut.sum_valid ? CountW'(3) : u_dut.u_summary.raw_valid_q ? CountW'(2) :
                               read_valid_q[1] ? CountW'(1) : CountW'(0));
      end
      default: dwell_tied = dwell == '0;
    endcase
  end

  CountsTied :
  assert property (@(posedge clk_i) !rst_ni || counts_tied);
  DwellTied :
  assert property (@(posedge clk_i) !rst_ni || dwell_tied);
  ReadInFlight :
  assert property (@(posedge clk_i) !rst_ni || (u_dut.rd_pending_q == (read_valid_q != '0)));
  ReadTied :
  assert property (@(posedge clk_i) !rst_ni || read_tied);
  ReadHoldsTrack :
  assert property (@(posedge clk_i) !rst_ni || read_holds_track);
  RequestTied :
  assert property (@(posedge clk_i) !rst_ni || request_tied);
  WrittenTied :
  assert property (@(posedge clk_i) !rst_ni || written_tied);

  // Reach placements with every number of moves and a followed pair that moves
  for (genvar n = 0; n <= MaxMoves; n++) begin : g_path
    PathOfMoves :
    cover property (@(posedge clk_i)
        done && ok && op_q == PLACE_COPY && writes_q == CountW'(n + 1) && moves_q == LevelW'(n));
  end
  PairMoved :
  cover property (@(posedge clk_i) done && ok && tracked_q && track_is_pair && new_live_q == '1 &&
      orig_live_q == '0);

endmodule
