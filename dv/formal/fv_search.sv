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
    input logic                                                          capture_i
);

  logic                                                                started_q = 1'b0;
  logic           [     Sides-1:0][SlotsPerBucket-1:0][BucketIdxW-1:0] alt;
  fa_bucket_t                                                          bucket   [Sides];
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
        alt[side][s]  = BucketIdxW'(alt_i[side][s]);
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

  EnvReset :
  assume property (@(posedge clk_i) rst_ni == started_q);
  EnvStartWhenIdle :
  assume property (@(posedge clk_i) !start_i || idle_q);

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

  // Reach paths of every length
  for (genvar n = 0; n <= MaxMoves; n++) begin : g_moves
    PathOfMoves :
    cover property (@(posedge clk_i) done && found && moves == LevelW'(n));
  end

endmodule
