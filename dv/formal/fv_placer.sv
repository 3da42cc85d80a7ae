// Slot placer relocation proof

`include "fv_path.svh"

module fv_placer
  import fa_pkg::*;
#(
    parameter  int unsigned SmallBucketW = 2,
    parameter  int unsigned SmallRuleW   = 2,
    localparam int unsigned NumSmall     = 2 ** SmallBucketW,
    localparam int unsigned Sides        = 2,
    localparam int unsigned DeltaW       = 4
) (
    input logic                                                clk_i,
    input logic                                                rst_ni,
    // Request, in the reduced slot format
    input logic                                                req_valid_i,
    input fa_place_op_e                                        req_op_i,
    input logic                                                copy_pair_i,
    input logic         [SmallBucketW-1:0]                     copy_bucket0_i,
    input logic         [SmallBucketW-1:0]                     copy_bucket1_i,
    input logic         [  SmallRuleW-1:0]                     copy_rule_i,
    input logic         [             5:0]                     copy_payload_i,
    input logic                                                addr_side_i,
    input logic         [SmallBucketW-1:0]                     addr_bucket_i,
    input logic         [    SlotIdxW-1:0]                     addr_slot_i,
    input logic                                                req_pair_i,
    input logic                                                req_action_i,
    // Handshakes of the engine
    input logic                                                move_ready_i,
    input logic                                                op_ready_i,
    // Outcome of each slot read that is not uncorrectable
    input logic         [       Sides-1:0][SlotsPerBucket-1:0] any_corrected_i,
    // Resident followed through a placement, picked at its start
    input logic                                                track_side_i,
    input logic         [SmallBucketW-1:0]                     track_bucket_i,
    input logic         [    SlotIdxW-1:0]                     track_slot_i
);

  `include "fv_slot.svh"

  // The same slot apart from its alternate bucket and decoder outcome
  function automatic logic same_copy(small_t left, small_t right);
    return {left.pay_hi, left.kind, left.state, left.action, left.rule, left.pay_mid, left.pay_lo} ==
        {right.pay_hi, right.kind, right.state, right.action, right.rule, right.pay_mid,
         right.pay_lo};
  endfunction

  logic                                started_q = 1'b0;
  fa_copy_t                            copy;
  logic           [     SlotAddrW-1:0] req_addr;
  logic           [    ActionIdxW-1:0] req_action;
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

  // Build the request from the reduced fields, on partition 0
  assign copy = build_copy(
      copy_pair_i, copy_rule_i, copy_payload_i, copy_bucket0_i, copy_bucket1_i
  );
  assign req_addr = {BankIdxW'(addr_side_i), BucketIdxW'(addr_bucket_i), addr_slot_i};
  assign req_action = ActionIdxW'(req_action_i);

  fa_slot_placer u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .req_valid_i      (req_valid_i),
      .req_ready_o      (req_ready),
      .req_op_i         (req_op_i),
      .req_copy_i       (copy),
      .req_addr_i       (req_addr),
      .req_pair_i       (req_pair_i),
      .req_action_i     (req_action),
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
      .bank_dec_status_i(bank_dec_status)
  );

  // Abstract bank: the two banks of partition 0 with a few buckets each
  small_t     [         Sides-1:0][      NumSmall-1:0][SlotsPerBucket-1:0] mem_q;
  small_t     [         Sides-1:0][SlotsPerBucket-1:0]                     read_q;
  logic       [               1:0]                                         read_valid_q;
  logic                                                                    accept;
  logic                                                                    write_accept;
  logic                                                                    read_accept;
  logic                                                                    write_side;
  logic       [  SmallBucketW-1:0]                                         write_bucket;
  fa_bucket_t                                                              written;
  small_t     [SlotsPerBucket-1:0]                                         new_slots;
  small_t     [SlotsPerBucket-1:0]                                         old_slots;

  assign accept       = op_valid && op_ready_i;
  assign write_accept = accept && op.kind == OP_BANK_WRITE;
  assign read_accept  = accept && op.kind == OP_BANK_READ;
  assign write_side   = op.bank_mask[1];
  assign write_bucket = op.bucket[write_side][SmallBucketW-1:0];
  assign written      = fa_bucket_t'(op_wdata);

  always_comb begin
    for (int s = 0; s < SlotsPerBucket; s++) begin
      new_slots[s] = compress(written[s], op_keep[s]);
      old_slots[s] = mem_q[write_side][write_bucket][s];
    end
  end

  // Apply writes at acceptance, and return reads decoded two cycles later
  // The pipeline returns the decoded bucket one cycle later than that, which the placer cannot
  // tell apart, because nothing else reaches it in between.
  always_ff @(posedge clk_i) begin
    if (write_accept) begin
      mem_q[write_side][write_bucket] <= new_slots;
    end
    if (read_accept) begin
      for (int side = 0; side < Sides; side++) begin
        read_q[side] <= mem_q[side][op.bucket[side][SmallBucketW-1:0]];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= '0;
    end else begin
      read_valid_q <= {read_valid_q[0], read_accept};
    end
  end

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      bank_dec_rdata[b]  = '0;
      bank_dec_status[b] = {SlotsPerBucket{ECC_CLEAN}};
    end
    for (int side = 0; side < Sides; side++) begin
      for (int s = 0; s < SlotsPerBucket; s++) begin
        bank_dec_rdata[side][s*SlotW+:SlotW] = expand(read_q[side][s]);
        bank_dec_status[side][s] = read_status(read_q[side][s], any_corrected_i[side][s]);
      end
    end
  end

  assign bank_dec_valid = read_valid_q[1];

  // Keep the request in flight and what it has written
  fa_place_op_e                                                        cur_op_q;
  logic         [     SlotAddrW-1:0]                                   cur_addr_q;
  logic                                                                cur_pair_q;
  logic                                                                cur_action_q;
  logic         [         Sides-1:0][NumSmall-1:0]                     bucket_written_q;
  logic         [         Sides-1:0][NumSmall-1:0][SlotsPerBucket-1:0] put_q;
  logic                                                                start;
  logic         [SlotsPerBucket-1:0]                                   req_slots;

  assign start = req_valid_i && req_ready;

  always_ff @(posedge clk_i) begin
    if (start) begin
      cur_op_q     <= req_op_i;
      cur_addr_q   <= req_addr;
      cur_pair_q   <= req_pair_i;
      cur_action_q <= req_action_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bucket_written_q <= '0;
      put_q            <= '0;
    end else if (start) begin
      bucket_written_q <= '0;
      put_q            <= '0;
    end else if (write_accept) begin
      bucket_written_q[write_side][write_bucket] <= 1'b1;
      for (int s = 0; s < SlotsPerBucket; s++) begin
        put_q[write_side][write_bucket][s] <= new_slots[s] != old_slots[s] &&
            new_slots[s].state != SLOT_EMPTY;
      end
    end
  end

  assign req_slots = request_slots(cur_addr_q[SlotIdxW-1:0], cur_pair_q);

  // Judge one bank write slot by slot
  logic written_before;
  logic in_partition;
  logic abstract_zero;
  logic kept_ok;
  logic break_ok;
  logic make_ok;
  logic single_ok;

  assign written_before = bucket_written_q[write_side][write_bucket];

  always_comb begin
    in_partition = write_in_partition(op);
    abstract_zero = 1'b1;
    kept_ok = 1'b1;
    break_ok = 1'b1;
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

      if (cur_op_q == PLACE_COPY) begin
        // Only a live resident may leave and only a free slot or a slot left may take a copy
        if (changed && !live(old_slot) && !(free(old_slot) && new_slot.state != SLOT_EMPTY)) begin
          kept_ok = 1'b0;
        end

        // A resident leaves only when its copy was put into its alternate bucket before
        if (changed && live(old_slot)) begin
          logic found;
          found = 1'b0;
          for (int k = 0; k < SlotsPerBucket; k++) begin
            small_t far;
            far = mem_q[!write_side][old_slot.alt][k];
            if (put_q[!write_side][old_slot.alt][k] && same_copy(
                    far, old_slot
                ) && far.alt == write_bucket && !far.unc) begin
              found = 1'b1;
            end
          end
          if (!found) begin
            break_ok = 1'b0;
          end
        end

        // A slot put in holds the new copy or a resident that is still in its old place
        if (changed && new_slot != '0) begin
          logic   found;
          small_t first;
          small_t second;
          first  = compress(copy.first, 1'b0);
          second = compress(copy.second, 1'b0);
          found  = 1'b0;
          if ((same_copy(
                  new_slot, first
              ) || (copy_pair_i && same_copy(
                  new_slot, second
              ))) && new_slot.alt == (write_side ? copy_bucket0_i : copy_bucket1_i)) begin
            found = 1'b1;
          end
          for (int k = 0; k < SlotsPerBucket; k++) begin
            small_t near;
            near = mem_q[!write_side][new_slot.alt][k];
            if (live(near) && same_copy(near, new_slot) && near.alt == write_bucket) begin
              found = 1'b1;
            end
          end
          if (!found || new_slot.unc) begin
            make_ok = 1'b0;
          end
        end
      end else begin
        // A single-copy request changes only its own slots, as its operation says
        if (changed && !req_slots[s]) begin
          kept_ok = 1'b0;
        end
        if (changed && req_slots[s] && !single_change_ok(
                cur_op_q, cur_action_q, old_slot, new_slot
            )) begin
          single_ok = 1'b0;
        end
      end
    end
  end

  // Constrain the environment
  // The two halves of an IPv6 resident name the same alternate bucket, as the engine writes them.
  fa_copy_t copy_q;
  logic     pairs_share_alt;

  always_comb begin
    pairs_share_alt = 1'b1;
    for (int side = 0; side < Sides; side++) begin
      for (int b = 0; b < NumSmall; b++) begin
        for (int p = 0; p < SlotsPerBucket / 2; p++) begin
          if (mem_q[side][b][2*p].kind == KIND_IPV6_FIRST &&
              mem_q[side][b][2*p+1].kind == KIND_IPV6_SECOND &&
              mem_q[side][b][2*p].rule == mem_q[side][b][2*p+1].rule &&
              mem_q[side][b][2*p].alt != mem_q[side][b][2*p+1].alt) begin
            pairs_share_alt = 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    copy_q    <= copy;
  end

  EnvReset :
  assume property (@(posedge clk_i) rst_ni == started_q);
  EnvOpKnown :
  assume property (@(posedge clk_i)
      req_op_i inside {PLACE_COPY, PLACE_CLEAR, PLACE_VERIFY, PLACE_MAKE_VALID, PLACE_SET_ACTION});
  EnvPairEven :
  assume property (@(posedge clk_i) !req_pair_i || !addr_slot_i[0]);
  EnvPairsShareAlt :
  assume property (@(posedge clk_i) started_q || pairs_share_alt);
  EnvCopyHeld :
  assume property (@(posedge clk_i) !started_q || req_ready || copy == copy_q);

  // Judge the moves of a found path against the banks that the search read
  logic search_found;
  logic moves_to_alt;
  logic pairs_even;

  assign search_found = u_dut.search_done && u_dut.search_found;

  always_comb begin
    moves_to_alt = 1'b1;
    pairs_even   = 1'b1;
    for (int m = 0; m < MaxMoves; m++) begin
      logic side;
      side = u_dut.path.first_side ^ m[0];
      if (m < int'(u_dut.path.moves) &&
          BucketIdxW'(mem_q[side][u_dut.path.bucket[m][SmallBucketW-1:0]][u_dut.path.slot[m]].alt)
          != u_dut.path.bucket[m+1]) begin
        moves_to_alt = 1'b0;
      end
      if (m < int'(u_dut.path.moves) && u_dut.path.pair[m] && u_dut.path.slot[m][0]) begin
        pairs_even = 1'b0;
      end
    end
  end

`ifdef FV_SEARCH_STUB
  // Take the search answer as the search proof guarantees it, and start the search only when idle
  EnvSearchPath :
  assume property (@(posedge clk_i) !u_dut.search_done || fv_path_ok(
      u_dut.search_found,
      u_dut.path.moves,
      u_dut.path.first_side,
      u_dut.path.bucket,
      u_dut.bucket0_q,
      u_dut.bucket1_q,
      SmallBucketW
  ));
  EnvSearchAlt :
  assume property (@(posedge clk_i) !search_found || moves_to_alt);
  SearchStartWhenIdle :
  assert property (@(posedge clk_i)
      !u_dut.search_start || (!u_dut.u_search.busy_q && !u_dut.search_done));
`endif

  // Follow one resident through a placement: a live copy of it stays in the banks
  // Single-copy requests change their own slots on purpose, so only placements are followed.
  logic                      track_side;
  logic   [SmallBucketW-1:0] track_bucket;
  logic   [    SlotIdxW-1:0] track_slot;
  logic                      tracked_side_q;
  logic   [SmallBucketW-1:0] tracked_bucket_q;
  logic   [    SlotIdxW-1:0] tracked_slot_q;
  logic                      tracked_q;
  small_t                    tracked_copy_q;
  logic                      tracked_present;

`ifdef SYNTHESIS
  // Pick the side and slot in the reset cycle and keep them for the whole proof, because a new
  // pick in every cycle slows the solver many times over. The bucket is 0: bucket numbers are
  // only compared with each other and every request, path and alternate names any bucket, so
  // bucket 0 stands for each of them.
  logic                    const_side_q;
  logic [SmallBucketW-1:0] const_bucket_q;
  logic [    SlotIdxW-1:0] const_slot_q;

  always_ff @(posedge clk_i) begin
    if (!started_q) begin
      const_side_q   <= track_side_i;
      const_bucket_q <= '0;
      const_slot_q   <= track_slot_i;
    end
  end

  assign track_side   = const_side_q;
  assign track_bucket = const_bucket_q;
  assign track_slot   = const_slot_q;
`else
  assign track_side   = track_side_i;
  assign track_bucket = track_bucket_i;
  assign track_slot   = track_slot_i;
`endif

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_q <= 1'b0;
    end else if (start) begin
      tracked_q <= req_op_i == PLACE_COPY && live(mem_q[track_side][track_bucket][track_slot]);
    end else if (done) begin
      tracked_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      tracked_side_q   <= track_side;
      tracked_bucket_q <= track_bucket;
      tracked_slot_q   <= track_slot;
      tracked_copy_q   <= mem_q[track_side][track_bucket][track_slot];
    end
  end

  always_comb begin
    tracked_present = 1'b0;
    for (int side = 0; side < Sides; side++) begin
      for (int b = 0; b < NumSmall; b++) begin
        for (int s = 0; s < SlotsPerBucket; s++) begin
          if (live(mem_q[side][b][s]) && same_copy(mem_q[side][b][s], tracked_copy_q)) begin
            tracked_present = 1'b1;
          end
        end
      end
    end
  end

  ResidentKept :
  assert property (@(posedge clk_i) !(rst_ni && tracked_q) || tracked_present);

  // Check every bank write
  WriteInPartition :
  assert property (@(posedge clk_i) !write_accept || in_partition);
  AbstractBitsZero :
  assert property (@(posedge clk_i) !write_accept || abstract_zero);
  UntouchedSlotsKept :
  assert property (@(posedge clk_i) !write_accept || kept_ok);
  MakeBeforeBreak :
  assert property (@(posedge clk_i) !write_accept || break_ok);
  CopyWrittenWhole :
  assert property (@(posedge clk_i) !write_accept || make_ok);
  SingleChangeOnly :
  assert property (@(posedge clk_i) !write_accept || single_ok);
  BucketOncePerPath :
  assert property (@(posedge clk_i) !write_accept || !written_before);
  NoWriteOnVerify :
  assert property (@(posedge clk_i) !write_accept || cur_op_q != PLACE_VERIFY);

  // Count the writes of a request
  logic [2:0] writes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes_q <= '0;
    end else if (start) begin
      writes_q <= '0;
    end else if (write_accept) begin
      writes_q <= writes_q + 1'b1;
    end
  end

  // Reach a search start and a single-copy write within the default bound
  SearchStarted :
  cover property (@(posedge clk_i) rst_ni && u_dut.search_start);
  SingleWrite :
  cover property (@(posedge clk_i) write_accept && cur_op_q != PLACE_COPY && cur_op_q != PLACE_VERIFY);

`ifdef FV_PLACER_COVER_FULL
  // Cover the writes that the deep bound reaches, one placement and one move
  localparam int unsigned CoveredWrites = 2;

  for (genvar n = 1; n <= CoveredWrites; n++) begin : g_path
    PathOfWrites :
    cover property (@(posedge clk_i) done && ok && cur_op_q == PLACE_COPY && writes_q == 3'(n));
  end
`endif

endmodule
