// Relocation path search proof

`include "fv_path.svh"

module fv_search
  import fa_pkg::*;
#(
    parameter  int unsigned SmallBucketW   = 2,
    localparam int unsigned Sides          = 2,
    localparam int unsigned PairsPerBucket = SlotsPerBucket / 2,
    localparam int unsigned LevelW         = $clog2(MaxMoves + 1),
    localparam int unsigned PathLen        = MaxMoves + 1
) (
    input logic                                                          clk_i,
    input logic                                                          rst_ni,
    input logic                                                          start_i,
    input logic                                                          copy_pair_i,
    input logic [SmallBucketW-1:0]                                       bucket_a_i,
    input logic [SmallBucketW-1:0]                                       bucket_b_i,
    input logic                                                          sum_valid_i,
    input logic [       Sides-1:0][SlotsPerBucket-1:0]                   free_i,
    input logic [       Sides-1:0][SlotsPerBucket-1:0]                   single_i,
    input logic [       Sides-1:0][PairsPerBucket-1:0]                   pair_i,
    input logic [       Sides-1:0][SlotsPerBucket-1:0][SmallBucketW-1:0] alt_i,
    input logic [       Sides-1:0][SlotsPerBucket-1:0][             1:0] rule_i,
    input logic                                                          capture_i,
    // Slot followed through a search, picked at its start
    input logic                                                          track_side_i,
    input logic [SmallBucketW-1:0]                                       track_bucket_i,
    input logic [    SlotIdxW-1:0]                                       track_slot_i,
    input logic [SmallBucketW-1:0]                                       track_alt_i
);

  logic                                                                started_q = 1'b0;
  logic           [     Sides-1:0][SlotsPerBucket-1:0][BucketIdxW-1:0] alt;
  fa_bucket_t                                                          bucket           [Sides];
  logic                                                                rd_req;
  logic           [     Sides-1:0][    BucketIdxW-1:0]                 rd_bucket;
  logic                                                                done;
  logic                                                                found;
  fa_place_path_t                                                      path;
  logic           [    LevelW-1:0]                                     moves;
  logic                                                                first_side;
  logic           [   PathLen-1:0][    BucketIdxW-1:0]                 path_bucket;
  logic           [  MaxMoves-1:0][      SlotIdxW-1:0]                 path_slot;
  logic           [  MaxMoves-1:0]                                     path_pair;
  logic           [BucketIdxW-1:0]                                     bucket_a;
  logic           [BucketIdxW-1:0]                                     bucket_b;

  // Widen the reduced bucket numbers
  always_comb begin
    for (int side = 0; side < Sides; side++) begin
      for (int s = 0; s < SlotsPerBucket; s++) begin
        alt[side][s]         = BucketIdxW'(alt_i[side][s]);
        bucket[side][s]      = '0;
        bucket[side][s].rule = RuleW'(rule_i[side][s]);
      end
    end
  end

  assign bucket_a = BucketIdxW'(bucket_a_i);
  assign bucket_b = BucketIdxW'(bucket_b_i);

  fa_place_search u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (start_i),
      .copy_pair_i(copy_pair_i),
      .bucket_a_i (bucket_a),
      .bucket_b_i (bucket_b),
      .rd_req_o   (rd_req),
      .rd_bucket_o(rd_bucket),
      .sum_valid_i(sum_valid_i),
      .free_i     (free_i),
      .single_i   (single_i),
      .pair_i     (pair_i),
      .alt_i      (alt),
      .capture_i  (capture_i),
      .bucket_i   (bucket),
      .done_o     (done),
      .found_o    (found),
      .path_o     (path)
  );

  assign moves       = path.moves;
  assign first_side  = path.first_side;
  assign path_bucket = path.bucket;
  assign path_slot   = path.slot;
  assign path_pair   = path.pair;

  // Keep the start buckets and the answer until the next start
  logic                                  idle_q;
  logic                                  held_q;
  logic [BucketIdxW-1:0]                 start_a_q;
  logic [BucketIdxW-1:0]                 start_b_q;
  logic [    LevelW-1:0]                 moves_q;
  logic                                  first_side_q;
  logic [   PathLen-1:0][BucketIdxW-1:0] path_bucket_q;
  logic [  MaxMoves-1:0][  SlotIdxW-1:0] path_slot_q;
  logic [  MaxMoves-1:0]                 path_pair_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= 1'b1;
      held_q <= 1'b0;
    end else begin
      if (start_i && idle_q) begin
        idle_q <= 1'b0;
        held_q <= 1'b0;
      end else if (done) begin
        idle_q <= 1'b1;
        held_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i && idle_q) begin
      start_a_q <= bucket_a;
      start_b_q <= bucket_b;
    end
    if (done) begin
      moves_q       <= moves;
      first_side_q  <= first_side;
      path_bucket_q <= path_bucket;
      path_slot_q   <= path_slot;
      path_pair_q   <= path_pair;
    end
  end

  // Follow one slot of the banks, picked with its alternate bucket at the start
  // The placer writes nothing while it searches, so every summary of the slot's bucket in one
  // search shows the same alternate.
  logic                    track_side_q;
  logic [SmallBucketW-1:0] track_bucket_q;
  logic [    SlotIdxW-1:0] track_slot_q;
  logic [SmallBucketW-1:0] track_alt_q;
  logic                    read_pending_q;
  logic                    read_track_q;
  logic                    track_shown;
  logic                    moves_to_alt;
  logic                    pairs_even;

  always_ff @(posedge clk_i) begin
    if (start_i && idle_q) begin
      track_side_q   <= track_side_i;
      track_bucket_q <= track_bucket_i;
      track_slot_q   <= track_slot_i;
      track_alt_q    <= track_alt_i;
    end
    if (rd_req) begin
      read_track_q <= rd_bucket[track_side_q] == BucketIdxW'(track_bucket_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q <= 1'b0;
    end else if (rd_req) begin
      read_pending_q <= 1'b1;
    end else if (sum_valid_i || (start_i && idle_q)) begin
      read_pending_q <= 1'b0;
    end
  end

  // Show the followed alternate in every summary of its bucket, at the start and after a read
  always_comb begin
    track_shown = 1'b1;
    if (start_i && idle_q &&
        (track_side_i ? bucket_b_i : bucket_a_i) == track_bucket_i &&
        alt_i[track_side_i][track_slot_i] != track_alt_i) begin
      track_shown = 1'b0;
    end
    if (!idle_q && sum_valid_i && read_pending_q && read_track_q &&
        alt_i[track_side_q][track_slot_q] != track_alt_q) begin
      track_shown = 1'b0;
    end
  end

  // Judge the moves of the path against the followed slot
  always_comb begin
    moves_to_alt = 1'b1;
    pairs_even   = 1'b1;
    for (int m = 0; m < MaxMoves; m++) begin
      if (m < int'(moves) && path_pair[m] && path_slot[m][0]) begin
        pairs_even = 1'b0;
      end
      if (m < int'(moves) && track_side_q == (first_side ^ m[0]) &&
          path_bucket[m] == BucketIdxW'(track_bucket_q) && path_slot[m] == track_slot_q &&
          path_bucket[m+1] != BucketIdxW'(track_alt_q)) begin
        moves_to_alt = 1'b0;
      end
    end
  end

  EnvReset :
  assume property (@(posedge clk_i) rst_ni == started_q);
  EnvStartWhenIdle :
  assume property (@(posedge clk_i) !start_i || idle_q);
  EnvTrackShown :
  assume property (@(posedge clk_i) track_shown);

  // Check the path and that it stays until the next start
  PathBucketsOnce :
  assert property (@(posedge clk_i) !done || fv_path_ok(
      found, moves, first_side, path_bucket, start_a_q, start_b_q, SmallBucketW
  ));
  DoneOncePerStart :
  assert property (@(posedge clk_i) !done || !idle_q);
  ReadsOnlyWhileBusy :
  assert property (@(posedge clk_i) !rd_req || !idle_q);
  PathHeld :
  assert property (@(posedge clk_i)
      !(held_q && idle_q) || (moves == moves_q && first_side == first_side_q &&
                              path_bucket == path_bucket_q && path_slot == path_slot_q &&
                              path_pair == path_pair_q));
  MoveToNamedAlt :
  assert property (@(posedge clk_i) !(done && found) || moves_to_alt);
  PairMoveEven :
  assert property (@(posedge clk_i) !(done && found) || pairs_even);

  // Reach paths of every length
  for (genvar n = 0; n <= MaxMoves; n++) begin : g_moves
    PathOfMoves :
    cover property (@(posedge clk_i) done && found && moves == LevelW'(n));
  end

  // Reach a path that moves the followed slot at every level
  for (genvar m = 0; m < MaxMoves; m++) begin : g_followed
    FollowedSlotMoved :
    cover property (@(posedge clk_i) done && found && moves > LevelW'(m) &&
        track_side_q == (first_side ^ m[0]) && path_bucket[m] == BucketIdxW'(track_bucket_q) &&
        path_slot[m] == track_slot_q);
  end

endmodule
