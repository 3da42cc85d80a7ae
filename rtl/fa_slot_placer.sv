// Slot placer

`include "fa_assert.svh"

module fa_slot_placer
  import fa_pkg::*;
#(
    localparam int unsigned Sides          = 2,
    localparam int unsigned PairsPerBucket = SlotsPerBucket / 2,
    localparam int unsigned DeltaW         = 4
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                req_valid_i,
    output logic                                req_ready_o,
    input  fa_place_op_e                        req_op_i,
    input  fa_copy_t                            req_copy_i,
    input  logic           [     SlotAddrW-1:0] req_addr_i,
    input  logic                                req_pair_i,
    input  logic           [    ActionIdxW-1:0] req_action_i,
    output logic                                done_o,
    output logic                                ok_o,
    output logic           [     SlotAddrW-1:0] addr_o,
    // Moves of resident copies
    output logic                                move_valid_o,
    input  logic                                move_ready_i,
    output logic           [         RuleW-1:0] move_rule_o,
    output logic           [     SlotAddrW-1:0] move_from_o,
    output logic           [     SlotAddrW-1:0] move_to_o,
    // Pipeline operations
    output logic                                op_valid_o,
    output fa_op_t                              op_o,
    input  logic                                op_ready_i,
    output logic           [       BucketW-1:0] op_wdata_o,
    output logic signed    [        DeltaW-1:0] op_occ_delta_o,
    output logic           [SlotsPerBucket-1:0] op_keep_o,
    input  logic                                bank_dec_valid_i,
    input  logic           [       BucketW-1:0] bank_dec_rdata_i [NumBanks],
    input  fa_ecc_status_e [SlotsPerBucket-1:0] bank_dec_status_i[NumBanks]
);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_READ,
    ST_WAIT,
    ST_SEARCH,
    ST_EXEC
  } state_e;

  // Request and state
  state_e                                                                  state_q;
  logic           [      PartIdxW-1:0]                                     part_q;
  logic           [    BucketIdxW-1:0]                                     bucket0_q;
  logic           [    BucketIdxW-1:0]                                     bucket1_q;
  logic                                                                    copy_pair_q;
  logic                                                                    done_q;

  // Own bank reads
  logic                                                                    op_valid_q;
  fa_op_t                                                                  read_op;
  logic                                                                    rd_pending_q;
  logic                                                                    op_accept;
  logic                                                                    capture;

  // Summaries
  fa_bucket_t                                                              side_bucket      [Sides];
  logic                                                                    sum_valid;
  logic           [         Sides-1:0][SlotsPerBucket-1:0]                 sum_free;
  logic           [         Sides-1:0][SlotsPerBucket-1:0]                 sum_single;
  logic           [         Sides-1:0][PairsPerBucket-1:0]                 sum_pair;
  logic           [         Sides-1:0][SlotsPerBucket-1:0][BucketIdxW-1:0] sum_alt;

  // Search
  logic                                                                    search_start;
  logic                                                                    search_rd_req;
  logic           [         Sides-1:0][    BucketIdxW-1:0]                 search_rd_bucket;
  logic                                                                    search_done;
  logic                                                                    search_found;
  fa_place_path_t                                                          path;

  // Bucket writes
  logic                                                                    exec_valid;
  fa_place_op_e                                                            exec_req_op;
  logic                                                                    exec_ready;
  logic                                                                    exec_done;
  logic                                                                    exec_ok;
  logic           [     SlotAddrW-1:0]                                     exec_addr;
  logic                                                                    exec_op_valid;
  fa_op_t                                                                  exec_op;
  logic                                                                    exec_op_ready;
  logic           [       BucketW-1:0]                                     exec_wdata;
  logic signed    [        DeltaW-1:0]                                     exec_occ_delta;
  logic           [SlotsPerBucket-1:0]                                     exec_keep;

  // Summarize the buckets of the choice and the search in the shared summary
  assign capture = bank_dec_valid_i && rd_pending_q;

  // Search for a place
  assign search_start = (state_q == ST_WAIT) && sum_valid;

  fa_place_search u_search (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (search_start),
      .copy_pair_i(copy_pair_q),
      .bucket_a_i (bucket0_q),
      .bucket_b_i (bucket1_q),
      .rd_req_o   (search_rd_req),
      .rd_bucket_o(search_rd_bucket),
      .sum_valid_i(sum_valid),
      .free_i     (sum_free),
      .single_i   (sum_single),
      .pair_i     (sum_pair),
      .alt_i      (sum_alt),
      .capture_i  (capture),
      .bucket_i   (side_bucket),
      .done_o     (search_done),
      .found_o    (search_found),
      .path_o     (path)
  );

  // Carry out the path, or change one slot or pair
  // A slot change starts at once, and a copy once its path is known. While a path runs, the
  // request's op goes with each move acknowledge, and PLACE_CLEAR there stops the path.
  assign exec_valid = (state_q == ST_IDLE && req_valid_i && req_op_i != PLACE_COPY) ||
      (state_q == ST_SEARCH && search_done && search_found);
  assign exec_req_op = state_q == ST_SEARCH ? PLACE_COPY : req_op_i;

  fa_place_move u_move (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .req_valid_i      (exec_valid),
      .req_ready_o      (exec_ready),
      .req_op_i         (exec_req_op),
      .req_path_i       (path),
      .req_copy_i       (req_copy_i),
      .req_addr_i       (req_addr_i),
      .req_pair_i       (req_pair_i),
      .req_action_i     (req_action_i),
      .done_o           (exec_done),
      .ok_o             (exec_ok),
      .addr_o           (exec_addr),
      .move_valid_o     (move_valid_o),
      .move_ready_i     (move_ready_i),
      .move_rule_o      (move_rule_o),
      .move_from_o      (move_from_o),
      .move_to_o        (move_to_o),
      .op_valid_o       (exec_op_valid),
      .op_o             (exec_op),
      .op_ready_i       (exec_op_ready),
      .op_wdata_o       (exec_wdata),
      .op_occ_delta_o   (exec_occ_delta),
      .op_keep_o        (exec_keep),
      .bank_dec_valid_i (bank_dec_valid_i),
      .bank_dec_rdata_i (bank_dec_rdata_i),
      .bank_dec_status_i(bank_dec_status_i),
      .search_capture_i (capture),
      .search_part_i    (part_q),
      .bucket_o         (side_bucket),
      .sum_valid_o      (sum_valid),
      .sum_free_o       (sum_free),
      .sum_single_o     (sum_single),
      .sum_pair_o       (sum_pair),
      .sum_alt_o        (sum_alt)
  );

  // Sequence the request
  assign op_accept = op_valid_q && op_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= ST_IDLE;
      part_q       <= '0;
      bucket0_q    <= '0;
      bucket1_q    <= '0;
      copy_pair_q  <= 1'b0;
      done_q       <= 1'b0;
      op_valid_q   <= 1'b0;
      rd_pending_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (op_accept) begin
        op_valid_q <= 1'b0;
      end
      if (op_accept) begin
        rd_pending_q <= 1'b1;
      end else if (capture) begin
        rd_pending_q <= 1'b0;
      end

      case (state_q)
        ST_IDLE: begin
          if (req_valid_i) begin
            if (req_op_i == PLACE_COPY) begin
              part_q      <= req_copy_i.part;
              bucket0_q   <= req_copy_i.bucket0;
              bucket1_q   <= req_copy_i.bucket1;
              copy_pair_q <= req_copy_i.pair;
              state_q     <= ST_READ;
            end else begin
              state_q <= ST_EXEC;
            end
          end
        end

        ST_READ: begin
          if (!op_valid_q && !rd_pending_q) begin
            op_valid_q <= 1'b1;
          end
          if (op_accept) begin
            state_q <= ST_WAIT;
          end
        end

        ST_WAIT: begin
          if (sum_valid) begin
            state_q <= ST_SEARCH;
          end
        end

        ST_SEARCH: begin
          if (search_rd_req) begin
            op_valid_q <= 1'b1;
          end
          if (search_done) begin
            if (search_found) begin
              state_q <= ST_EXEC;
            end else begin
              done_q  <= 1'b1;
              state_q <= ST_IDLE;
            end
          end
        end

        ST_EXEC: begin
          if (exec_done) begin
            state_q <= ST_IDLE;
          end
        end

        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // Form the own reads from held registers
  // Both banks of the partition are read: A and B first, then a candidate's own bucket with
  // its alternate. The search holds its read buckets until the read data has returned.
  always_comb begin
    read_op = '0;
    read_op.kind = OP_BANK_READ;
    for (int side = 0; side < Sides; side++) begin
      read_op.bank_mask[{part_q, side[0]}] = 1'b1;
      if (state_q == ST_SEARCH) begin
        read_op.bucket[{part_q, side[0]}] = search_rd_bucket[side];
      end else begin
        read_op.bucket[{part_q, side[0]}] = side == 0 ? bucket0_q : bucket1_q;
      end
    end
  end

  // Share the operation port with the bucket writes
  assign exec_op_ready  = op_ready_i && state_q == ST_EXEC;
  assign op_valid_o     = state_q == ST_EXEC ? exec_op_valid : op_valid_q;
  assign op_o           = state_q == ST_EXEC ? exec_op : read_op;
  assign op_wdata_o     = exec_wdata;
  assign op_occ_delta_o = state_q == ST_EXEC ? exec_occ_delta : '0;
  assign op_keep_o      = exec_keep;

  // Drive the outputs
  assign req_ready_o    = state_q == ST_IDLE;
  assign done_o         = done_q || exec_done;
  assign ok_o           = exec_done && exec_ok;
  assign addr_o         = exec_done ? exec_addr : '0;

  `FA_ASSERT(OpHeld, op_valid_o && !op_ready_i |=> op_valid_o && $stable(op_o) && $stable
                     (op_wdata_o) && $stable(op_occ_delta_o) && $stable(op_keep_o), clk_i, rst_ni)
  `FA_ASSERT(OnlyBankOps, op_valid_o |-> op_o.kind inside {OP_BANK_READ, OP_BANK_WRITE}, clk_i,
             rst_ni)
  `FA_ASSERT(SearchOnlyReads, op_valid_q |-> state_q inside {ST_READ, ST_SEARCH}, clk_i, rst_ni)
  `FA_ASSERT(ExecOpsInExec, exec_op_valid |-> state_q == ST_EXEC, clk_i, rst_ni)
  `FA_ASSERT(ExecStartsIdle, exec_valid |-> exec_ready, clk_i, rst_ni)
  `FA_ASSERT(CopyHeld, state_q inside {ST_READ, ST_WAIT, ST_SEARCH} |-> $stable(req_copy_i), clk_i,
             rst_ni)
  `FA_ASSERT(ReadOnlyWhenAsked,
             bank_dec_valid_i && state_q inside {ST_READ, ST_WAIT, ST_SEARCH} |-> rd_pending_q,
             clk_i, rst_ni)
  `FA_ASSERT(ReadsApart, op_accept |-> !rd_pending_q, clk_i, rst_ni)
  `FA_ASSERT(DoneOnce, done_o |=> !done_o, clk_i, rst_ni)
  `FA_ASSERT(OneDone, !(done_q && exec_done), clk_i, rst_ni)
  `FA_ASSERT_KNOWN(ReadyKnown, req_ready_o, clk_i, rst_ni)
  `FA_ASSERT_KNOWN(OpValidKnown, op_valid_o, clk_i, rst_ni)
  `FA_ASSERT_KNOWN(DoneKnown, done_o, clk_i, rst_ni)
  `FA_COVER(SearchFailed, done_q, clk_i, rst_ni)

endmodule
