// Bucket summary for the slot placer

`include "fa_assert.svh"

module fa_bucket_summary
  import fa_pkg::*;
#(
    localparam int unsigned Sides          = 2,
    localparam int unsigned PairsPerBucket = SlotsPerBucket / 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic capture_i,
    input logic [PartIdxW-1:0] part_i,
    // Sides whose bank the captured read covers
    input logic [Sides-1:0] read_sides_i,
    input logic [BucketW-1:0] bank_rdata_i[NumBanks],
    input fa_ecc_status_e [SlotsPerBucket-1:0] bank_status_i[NumBanks],
    // Corrected buckets of the two banks of the partition, straight from the decoders
    output fa_bucket_t side_bucket_o[Sides],
    // Summaries, valid for one cycle two cycles after the capture and held until the next
    output logic valid_o,
    output logic [Sides-1:0][SlotsPerBucket-1:0] correctable_o,
    output logic [Sides-1:0][SlotsPerBucket-1:0] used_o,
    output logic [Sides-1:0][SlotsPerBucket-1:0] free_o,
    output logic [Sides-1:0][SlotsPerBucket-1:0] single_o,
    output logic [Sides-1:0][PairsPerBucket-1:0] pair_o,
    output logic [Sides-1:0][SlotsPerBucket-1:0][BucketIdxW-1:0] alt_o
);

  logic                                                           raw_valid_q;
  logic           [Sides-1:0][SlotsPerBucket-1:0]                 raw_correctable_q;
  fa_slot_state_e [Sides-1:0][SlotsPerBucket-1:0]                 raw_state_q;
  fa_slot_kind_e  [Sides-1:0][SlotsPerBucket-1:0]                 raw_kind_q;
  logic           [Sides-1:0][PairsPerBucket-1:0]                 raw_same_rule_q;
  logic           [Sides-1:0][SlotsPerBucket-1:0][BucketIdxW-1:0] raw_alt_q;

  logic                                                           sum_valid_q;
  logic           [Sides-1:0][SlotsPerBucket-1:0]                 used_q;
  logic           [Sides-1:0][SlotsPerBucket-1:0]                 free_q;
  logic           [Sides-1:0][SlotsPerBucket-1:0]                 single_q;
  logic           [Sides-1:0][PairsPerBucket-1:0]                 pair_q;

  logic           [Sides-1:0][SlotsPerBucket-1:0]                 live;
  logic           [Sides-1:0][SlotsPerBucket-1:0]                 used_d;
  logic           [Sides-1:0][SlotsPerBucket-1:0]                 free_d;
  logic           [Sides-1:0][SlotsPerBucket-1:0]                 single_d;
  logic           [Sides-1:0][PairsPerBucket-1:0]                 pair_d;

  // Select the two banks of the partition
  always_comb begin
    for (int side = 0; side < Sides; side++) begin
      side_bucket_o[side] = fa_bucket_t'(bank_rdata_i[{part_i, side[0]}]);
    end
  end

  // Register the fields and the decoder outcome of each slot
  // The bank select ends in flops here, so no search decision shares a cycle with the decoders.
  // An uncorrectable slot is never free or movable, while a corrected one is an ordinary slot.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_valid_q <= 1'b0;
    end else begin
      raw_valid_q <= capture_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture_i) begin
      for (int side = 0; side < Sides; side++) begin
        for (int s = 0; s < SlotsPerBucket; s++) begin
          raw_correctable_q[side][s] <= bank_status_i[{part_i, side[0]}][s] != ECC_UNCORRECTABLE;
          raw_state_q[side][s]       <= side_bucket_o[side][s].state;
          raw_kind_q[side][s]        <= side_bucket_o[side][s].kind;
          raw_alt_q[side][s]         <= side_bucket_o[side][s].alt_bucket;
        end
        for (int p = 0; p < PairsPerBucket; p++) begin
          raw_same_rule_q[side][p] <= side_bucket_o[side][2*p].rule ==
              side_bucket_o[side][2*p+1].rule;
        end
      end
    end
  end

  // Classify the slots
  always_comb begin
    for (int side = 0; side < Sides; side++) begin
      for (int s = 0; s < SlotsPerBucket; s++) begin
        live[side][s] = raw_correctable_q[side][s] &&
            (raw_state_q[side][s] inside {SLOT_PENDING, SLOT_VALID});
        used_d[side][s] = raw_state_q[side][s] != SLOT_EMPTY;
        free_d[side][s] = raw_correctable_q[side][s] && (raw_state_q[side][s] == SLOT_EMPTY);
        single_d[side][s] = live[side][s] && (raw_kind_q[side][s] inside {KIND_IPV4, KIND_MAC});
      end
      for (int p = 0; p < PairsPerBucket; p++) begin
        pair_d[side][p] = live[side][2*p] && live[side][2*p+1] &&
            (raw_kind_q[side][2*p] == KIND_IPV6_FIRST) &&
            (raw_kind_q[side][2*p+1] == KIND_IPV6_SECOND) &&
            raw_same_rule_q[side][p];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= 1'b0;
    end else begin
      sum_valid_q <= raw_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (raw_valid_q) begin
      used_q   <= used_d;
      free_q   <= free_d;
      single_q <= single_d;
      pair_q   <= pair_d;
    end
  end

  assign valid_o       = sum_valid_q;
  assign correctable_o = raw_correctable_q;
  assign used_o        = used_q;
  assign free_o        = free_q;
  assign single_o      = single_q;
  assign pair_o        = pair_q;
  assign alt_o         = raw_alt_q;

  // The fields stay in place for the cycle in which the summary is formed
  `FA_ASSERT(NoBackToBackCapture, raw_valid_q |-> !capture_i, clk_i, rst_ni)
  `FA_ASSERT(FreeIsUnused, valid_o |-> (free_o & used_o) == '0, clk_i, rst_ni)
  `FA_ASSERT(ResidentNotFree, valid_o |-> (single_o & free_o) == '0, clk_i, rst_ni)
  `FA_ASSERT_KNOWN(ValidKnown, valid_o, clk_i, rst_ni)

  // A move that reads one bucket leaves the other side's bank output unread, and the move takes
  // nothing from that side
`ifndef SYNTHESIS
  logic [Sides-1:0] read_sides_q;

  always_ff @(posedge clk_i) begin
    if (capture_i) begin
      read_sides_q <= read_sides_i;
    end
  end
`endif

  for (genvar side = 0; side < Sides; side++) begin : g_side_known
    `FA_ASSERT(SummaryKnown,
               valid_o && read_sides_q[side] |-> !$isunknown(
                   {free_o[side], used_o[side], single_o[side], pair_o[side]}
               ), clk_i, rst_ni)
  end

endmodule
