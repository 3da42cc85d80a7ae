// Path search stand-in for the execution proof

module fa_place_search
  import fa_pkg::*;
#(
    localparam int unsigned Sides          = 2,
    localparam int unsigned PairsPerBucket = SlotsPerBucket / 2,
    localparam int unsigned LevelW         = $clog2(MaxMoves + 1),
    localparam int unsigned PathLen        = MaxMoves + 1
) (
    input  logic                                                                clk_i,
    input  logic                                                                rst_ni,
    input  logic                                                                start_i,
    input  logic                                                                copy_pair_i,
    input  logic           [BucketIdxW-1:0]                                     bucket_a_i,
    input  logic           [BucketIdxW-1:0]                                     bucket_b_i,
    output logic                                                                rd_req_o,
    output logic           [     Sides-1:0][    BucketIdxW-1:0]                 rd_bucket_o,
    input  logic                                                                sum_valid_i,
    input  logic           [     Sides-1:0][SlotsPerBucket-1:0]                 free_i,
    input  logic           [     Sides-1:0][SlotsPerBucket-1:0]                 single_i,
    input  logic           [     Sides-1:0][PairsPerBucket-1:0]                 pair_i,
    input  logic           [     Sides-1:0][SlotsPerBucket-1:0][BucketIdxW-1:0] alt_i,
    input  logic                                                                capture_i,
    input  fa_bucket_t                                                          bucket_i   [Sides],
    output logic                                                                done_o,
    output logic                                                                found_o,
    output fa_place_path_t                                                      path_o
);

  // Answer each start with any path, after any delay, and hold it until the next start
  // The proof wrapper constrains the path to what the search guarantees.
  logic                                  busy_q;
  logic                                  finish;
  logic                                  any_found;
  logic [    LevelW-1:0]                 any_moves;
  logic                                  any_first_side;
  logic [   PathLen-1:0][BucketIdxW-1:0] any_bucket;
  logic [  MaxMoves-1:0][  SlotIdxW-1:0] any_slot;
  logic [  MaxMoves-1:0]                 any_pair;
  logic [  MaxMoves-1:0][     RuleW-1:0] any_rule;
  logic                                  found_q;
  logic [    LevelW-1:0]                 moves_q;
  logic                                  first_side_q;
  logic [   PathLen-1:0][BucketIdxW-1:0] bucket_q;
  logic [  MaxMoves-1:0][  SlotIdxW-1:0] slot_q;
  logic [  MaxMoves-1:0]                 pair_q;
  logic [  MaxMoves-1:0][     RuleW-1:0] rule_q;
  logic                                  done_q;
  logic [BucketIdxW-1:0]                 bucket_a_q;
  logic [BucketIdxW-1:0]                 bucket_b_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      done_q <= busy_q && finish;
      if (start_i && !busy_q) begin
        busy_q <= 1'b1;
      end else if (busy_q && finish) begin
        busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i && !busy_q) begin
      bucket_a_q <= bucket_a_i;
      bucket_b_q <= bucket_b_i;
    end
    if (busy_q && finish) begin
      found_q      <= any_found;
      moves_q      <= any_moves;
      first_side_q <= any_first_side;
      bucket_q     <= any_bucket;
      slot_q       <= any_slot;
      pair_q       <= any_pair;
      rule_q       <= any_rule;
    end
  end

  assign rd_req_o    = 1'b0;
  assign rd_bucket_o = '0;
  assign done_o      = done_q;
  assign found_o     = found_q;

  always_comb begin
    path_o            = '0;
    path_o.moves      = moves_q;
    path_o.first_side = first_side_q;
    path_o.bucket     = bucket_q;
    path_o.slot       = slot_q;
    path_o.pair       = pair_q;
    path_o.rule       = rule_q;
  end

endmodule
