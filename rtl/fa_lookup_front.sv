// Lookup front end, stages S1 to S4

module fa_lookup_front
  import fa_pkg::*;
#(
  parameter  int unsigned Banks = NumBanks,
  localparam int unsigned Slots = Banks * SlotsPerBucket
) (
  input  logic                           clk_i,
  input  logic                           rst_ni,
  input  logic                           enable_i,
  input  logic                           key_valid_i,
  output logic                           key_ready_o,
  input  fa_key_t                        key_i,
  input  logic                           result_pop_i,
  input  logic                           op_valid_i,
  input  fa_op_t                         op_i,
  output logic                           op_ready_o,
  input  logic          [   BucketW-1:0] op_wdata_i,
  input  logic                           scrub_valid_i,
  input  logic          [BucketIdxW-1:0] scrub_bucket_i,
  output logic                           scrub_ready_o,
  output logic                           guard_taken_o,
  output fa_range_cfg_t                  range_cfg_o    [     NumRanges],
  output fa_part_cfg_t                   part_cfg_o     [ NumPartitions],
  output logic                           bank_rd_valid_o,
  output logic          [   BucketW-1:0] bank_rdata_o   [         Banks],
  output fa_pipe_t                       s3_pipe_o,
  output fa_cand_t                       slot_cand_o    [         Slots],
  output logic                           slot_err_o     [         Slots]
);

  `include "fa_assert.svh"

  // Banks come in pairs, one pair per partition
  localparam int unsigned Partitions = Banks / 2;

  // Check the number of banks built
  if (Banks < 2 || Banks > NumBanks || (Banks % 2) != 0) begin : g_bad_banks
    $error("fa_lookup_front: Banks must be even and lie in 2 to NumBanks");
  end

  // S1 signals
  fa_stage_kind_e s1_kind;
  fa_op_t s1_op;
  fa_key_t s1_key;
  fa_lkey_t s1_lkey;
  logic [NumRanges-1:0] s1_range_hit;
  logic s1_range_write;

  // S2 signals
  fa_stage_kind_e s2_kind_q;
  fa_op_t s2_op_q;
  fa_lkey_t s2_lkey_q;
  logic s2_is_key;
  logic s2_is_op;
  logic s2_part_write;
  logic [NumBanks-1:0] s2_probe;
  logic [BucketIdxW-1:0] s2_bucket[NumBanks];
  logic [BucketW-1:0] s2_bank_wdata;

  // S3 signals
  fa_stage_kind_e s3_kind_q;
  fa_op_t s3_op_q;
  fa_lkey_t s3_lkey_q;
  logic s3_ipv6_key;
  logic s3_scrub;
  logic [LaneW-1:0] s3_odd_lane;
  logic [BucketW-1:0] s3_bank_rdata[Banks];
  logic [Banks-1:0] s3_probed;

  // S4 signals
  logic s4_ipv6_key_q;
  logic s4_scrub_q;
  logic [Slots-1:0] s4_match;
  logic [Slots-1:0] s4_parity_bad;
  logic [RuleW-1:0] s4_rule[Slots];
  logic [ActionIdxW-1:0] s4_action[Slots];
  logic [Slots-1:0] s4_cand_valid;
  logic [Slots-1:0] s4_err;

  // Registered S4 results
  logic [Slots-1:0] cand_valid_q;
  logic [RuleW-1:0] cand_rule_q[Slots];
  logic [ActionIdxW-1:0] cand_action_q[Slots];
  logic [Slots-1:0] err_q;

  // Arbitrate and build the key in S1
  fa_slot_arbiter u_slot_arbiter (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .enable_i      (enable_i),
    .key_valid_i   (key_valid_i),
    .key_ready_o   (key_ready_o),
    .key_i         (key_i),
    .result_pop_i  (result_pop_i),
    .op_valid_i    (op_valid_i),
    .op_i          (op_i),
    .op_ready_o    (op_ready_o),
    .scrub_valid_i (scrub_valid_i),
    .scrub_bucket_i(scrub_bucket_i),
    .scrub_ready_o (scrub_ready_o),
    .guard_taken_o (guard_taken_o),
    .s1_kind_o     (s1_kind),
    .s1_op_o       (s1_op),
    .s1_key_o      (s1_key)
  );

  assign s1_range_write = (s1_kind == SLOT_IS_OP) && (s1_op.kind == OP_RANGE_WRITE);

  fa_range_check u_range_check (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .write_i    (s1_range_write),
    .index_i    (s1_op.index[RangeIdxW-1:0]),
    .cfg_i      (op_wdata_i[$bits(fa_range_cfg_t)-1:0]),
    .sport_i    (s1_key.sport),
    .dport_i    (s1_key.dport),
    .frame_len_i(s1_key.frame_len),
    .range_hit_o(s1_range_hit),
    .cfg_o      (range_cfg_o)
  );

  fa_key_builder u_key_builder (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .key_i      (s1_key),
    .range_hit_i(s1_range_hit),
    .lkey_o     (s1_lkey)
  );

  // Advance S1 to S2
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_kind_q <= SLOT_IS_BUBBLE;
      s2_op_q   <= '0;
    end else begin
      s2_kind_q <= s1_kind;
      s2_op_q   <= s1_op;
    end
  end

  always_ff @(posedge clk_i) begin
    s2_lkey_q <= s1_lkey;
  end

  // Index the partitions and access the banks in S2
  assign s2_is_key = s2_kind_q == SLOT_IS_KEY;
  assign s2_is_op = s2_kind_q == SLOT_IS_OP;
  assign s2_part_write = s2_is_op && (s2_op_q.kind == OP_PART_WRITE);

  fa_partition_index #(
    .Partitions(Partitions)
  ) u_partition_index (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .key_valid_i   (s2_is_key),
    .profile_i     (s2_lkey_q.profile),
    .gather_space_i({s2_lkey_q.common, s2_lkey_q.lane1, s2_lkey_q.lane0}),
    .write_i       (s2_part_write),
    .index_i       (s2_op_q.index[PartIdxW-1:0]),
    .cfg_i         (op_wdata_i[$bits(fa_part_cfg_t)-1:0]),
    .cfg_o         (part_cfg_o),
    .probe_o       (s2_probe),
    .bucket_o      (s2_bucket)
  );

  // Clear the write data once for all banks on INIT
  assign s2_bank_wdata = (s2_op_q.kind == OP_INIT) ? '0 : op_wdata_i;

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    fa_rule_bank u_rule_bank (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .probe_i       (s2_probe[b]),
      .probe_bucket_i(s2_bucket[b]),
      .op_valid_i    (s2_is_op),
      .op_kind_i     (s2_op_q.kind),
      .op_selected_i (s2_op_q.bank_mask[b]),
      .op_bucket_i   (s2_op_q.bucket[b]),
      .op_index_i    (s2_op_q.index),
      .op_wdata_i    (s2_bank_wdata),
      .rdata_o       (s3_bank_rdata[b]),
      .probed_o      (s3_probed[b])
    );
  end

  // Advance S2 to S3
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_kind_q <= SLOT_IS_BUBBLE;
      s3_op_q   <= '0;
    end else begin
      s3_kind_q <= s2_kind_q;
      s3_op_q   <= s2_op_q;

      // Keep the probed buckets with a key so a parity report names them
      if (s2_is_key) begin
        for (int b = 0; b < NumBanks; b++) begin
          s3_op_q.bucket[b] <= s2_bucket[b];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    s3_lkey_q <= s2_lkey_q;
  end

  assign s3_pipe_o.kind = s3_kind_q;
  assign s3_pipe_o.op = s3_op_q;
  assign s3_pipe_o.key = s3_lkey_q;

  // Return read data and compare the slots in S3
  assign bank_rd_valid_o = (s3_kind_q == SLOT_IS_OP) && (s3_op_q.kind == OP_BANK_READ);
  assign bank_rdata_o = s3_bank_rdata;

  assign s3_ipv6_key = (s3_kind_q == SLOT_IS_KEY) && (s3_lkey_q.profile == PROFILE_IPV6);
  assign s3_odd_lane = s3_ipv6_key ? s3_lkey_q.lane1 : s3_lkey_q.lane0;
  assign s3_scrub = (s3_kind_q == SLOT_IS_OP) && (s3_op_q.kind == OP_SCRUB);

  for (genvar b = 0; b < Banks; b++) begin : g_bank_compare
    for (genvar s = 0; s < SlotsPerBucket; s++) begin : g_slot
      localparam int unsigned Index = b * SlotsPerBucket + s;
      localparam bit OddSlot = (s % 2) == 1;

      fa_slot_compare #(
        .OddSlot(OddSlot)
      ) u_slot_compare (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .slot_i      (s3_bank_rdata[b][s*SlotW+:SlotW]),
        .lane_i      (OddSlot ? s3_odd_lane : s3_lkey_q.lane0),
        .common_i    (s3_lkey_q.common),
        .ipv6_key_i  (s3_ipv6_key),
        .probed_i    (s3_probed[b]),
        .match_o     (s4_match[Index]),
        .parity_bad_o(s4_parity_bad[Index]),
        .rule_o      (s4_rule[Index]),
        .action_o    (s4_action[Index])
      );
    end
  end

  // Advance S3 to S4
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_ipv6_key_q <= 1'b0;
      s4_scrub_q <= 1'b0;
    end else begin
      s4_ipv6_key_q <= s3_ipv6_key;
      s4_scrub_q <= s3_scrub;
    end
  end

  // Pair IPv6 halves and flag parity errors in S4
  for (genvar pair = 0; pair < Slots / 2; pair++) begin : g_pair
    localparam int unsigned Even = 2 * pair;
    localparam int unsigned Odd = 2 * pair + 1;
    logic pair_match;

    assign pair_match = s4_match[Even] && s4_match[Odd] && (s4_rule[Even] == s4_rule[Odd]);

    always_comb begin
      if (s4_scrub_q) begin
        s4_cand_valid[Even] = 1'b0;
        s4_cand_valid[Odd] = 1'b0;
        s4_err[Even] = s4_parity_bad[Even];
        s4_err[Odd] = s4_parity_bad[Odd];
      end else if (s4_ipv6_key_q) begin
        s4_cand_valid[Even] = pair_match;
        s4_cand_valid[Odd] = 1'b0;
        s4_err[Even] = pair_match && s4_parity_bad[Even];
        s4_err[Odd] = pair_match && s4_parity_bad[Odd];
      end else begin
        s4_cand_valid[Even] = s4_match[Even];
        s4_cand_valid[Odd] = s4_match[Odd];
        s4_err[Even] = s4_match[Even] && s4_parity_bad[Even];
        s4_err[Odd] = s4_match[Odd] && s4_parity_bad[Odd];
      end
    end
  end

  // Register the candidates at the end of S4
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q <= '0;
      err_q <= '0;
    end else begin
      cand_valid_q <= s4_cand_valid;
      err_q <= s4_err;
    end
  end

  always_ff @(posedge clk_i) begin
    cand_rule_q   <= s4_rule;
    cand_action_q <= s4_action;
  end

  for (genvar i = 0; i < Slots; i++) begin : g_out
    assign slot_cand_o[i].valid = cand_valid_q[i];
    assign slot_cand_o[i].rule = cand_rule_q[i];
    assign slot_cand_o[i].action = cand_action_q[i];
    assign slot_err_o[i] = err_q[i];

    `FA_ASSERT(CandFromKeyA, cand_valid_q[i] |-> $past(s3_kind_q == SLOT_IS_KEY, 2), clk_i, rst_ni)
    `FA_ASSERT(ErrFromKeyOrScrubA, err_q[i] |-> $past((s3_kind_q == SLOT_IS_KEY) || s3_scrub, 2),
               clk_i, rst_ni)
  end

  `FA_ASSERT(Ipv6NoOddCandA, s4_ipv6_key_q |=> ((cand_valid_q & {(Slots / 2) {2'b10}}) == '0),
             clk_i, rst_ni)
  `FA_ASSERT(ScrubNoCandA, s4_scrub_q |=> (cand_valid_q == '0), clk_i, rst_ni)
  `FA_ASSERT(ScrubNotKeyA, !(s4_scrub_q && s4_ipv6_key_q), clk_i, rst_ni)
  `FA_ASSERT_KNOWN(S3KindKnownA, s3_kind_q, clk_i, rst_ni)
  `FA_ASSERT_KNOWN(CandValidKnownA, {cand_valid_q, err_q}, clk_i, rst_ni)

endmodule
