// Lookup front end, stages S1 to S5

module fa_lookup_front
  import fa_pkg::*;
#(
    parameter  int unsigned Banks = NumBanks,
    localparam int unsigned Slots = Banks * SlotsPerBucket
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 enable_i,
    input  logic                                 key_valid_i,
    output logic                                 key_ready_o,
    input  fa_key_t                              key_i,
    input  logic                                 result_pop_i,
    input  logic                                 op_valid_i,
    input  fa_op_t                               op_i,
    output logic                                 op_ready_o,
    input  logic            [       BucketW-1:0] op_wdata_i,
    input  logic                                 scrub_valid_i,
    input  logic            [         RuleW-1:0] scrub_index_i,
    output logic                                 scrub_ready_o,
    output logic                                 guard_taken_o,
    output fa_range_cfg_t                        range_cfg_o      [    NumRanges],
    output fa_part_cfg_t                         part_cfg_o       [NumPartitions],
    output fa_udf_cfg_set_t                      udf_cfg_o,
    output logic                                 bank_rd_valid_o,
    output logic            [       BucketW-1:0] bank_rdata_o     [        Banks],
    output logic                                 bank_dec_valid_o,
    output logic            [       BucketW-1:0] bank_dec_rdata_o [        Banks],
    output fa_ecc_status_e  [SlotsPerBucket-1:0] bank_dec_status_o[        Banks],
    output fa_pipe_t                             s3_pipe_o,
    output fa_cand_t                             slot_cand_o      [        Slots],
    output logic                                 slot_cor_o       [        Slots],
    output logic                                 slot_unc_o       [        Slots]
);

  `include "fa_assert.svh"

  // Banks come in pairs, one pair per partition
  localparam int unsigned Partitions = Banks / 2;

  // Check the number of banks built
  if (Banks < 2 || Banks > NumBanks || (Banks % 2) != 0) begin : g_bad_banks
    $error("fa_lookup_front: Banks must be even and lie in 2 to NumBanks");
  end

  // Odd and even slots of the S5 flag vectors
  localparam logic [Slots-1:0] OddSlots = {(Slots / 2) {2'b10}};

  // Chunk and profile of an OP_UDF_WRITE in its index
  localparam int unsigned UdfChunkBit = 0;
  localparam int unsigned UdfProfileLsb = 1;

  // S1 signals
  fa_stage_kind_e s1_kind;
  fa_op_t s1_op;
  fa_key_t s1_key;
  fa_lkey_t s1_lkey;
  logic [NumRanges-1:0] s1_range_hit;
  logic s1_mac_key_q;
  logic [PortW-1:0] s1_range_sport;
  logic [PortW-1:0] s1_range_dport;
  logic s1_range_write;
  logic s1_udf_write;
  logic [UdfChunks-1:0][UdfChunkW-1:0] s1_udf;
  logic [UdfChunks-1:0] s1_udf_present;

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
  logic s3_is_key;
  logic s3_ipv6_key;
  logic s3_scrub;
  logic s3_bank_read;
  logic [LaneW-1:0] s3_odd_lane;
  logic [BucketW-1:0] s3_bank_rdata[Banks];
  logic [Banks-1:0] s3_probed;
  fa_slot_t s3_dec_slot[Slots];
  fa_ecc_status_e s3_dec_status[Slots];

  // S4 signals, the decoded slots and the key parts that the compare needs
  fa_slot_t s4_slot_q[Slots];
  fa_ecc_status_e s4_status_q[Slots];
  logic s4_ipv6_key_q;
  // Keys only, other items carry IPv4
  fa_profile_e s4_profile_q;
  logic s4_scrub_q;
  logic s4_bank_read_q;
  logic [Banks-1:0] s4_probed_q;
  logic [LaneW-1:0] s4_even_lane_q;
  logic [LaneW-1:0] s4_odd_lane_q;
  fa_common_t s4_common_q;

  // S5 signals
  logic s5_ipv6_key_q;
  logic s5_scrub_q;
  logic [Slots-1:0] s5_match;
  fa_ecc_status_e s5_status[Slots];
  logic [RuleW-1:0] s5_rule[Slots];
  logic [ActionIdxW-1:0] s5_action[Slots];
  logic [Slots-1:0] s5_cand_valid;
  logic [Slots-1:0] s5_cor;
  logic [Slots-1:0] s5_unc;

  // Registered S5 results
  logic [Slots-1:0] cand_valid_q;
  logic [RuleW-1:0] cand_rule_q[Slots];
  logic [ActionIdxW-1:0] cand_action_q[Slots];
  logic [Slots-1:0] cor_q;
  logic [Slots-1:0] unc_q;

  // Arbitrate and build the key in S1
  fa_slot_arbiter u_slot_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (enable_i),
      .key_valid_i  (key_valid_i),
      .key_ready_o  (key_ready_o),
      .key_i        (key_i),
      .result_pop_i (result_pop_i),
      .op_valid_i   (op_valid_i),
      .op_i         (op_i),
      .op_ready_o   (op_ready_o),
      .scrub_valid_i(scrub_valid_i),
      .scrub_index_i(scrub_index_i),
      .scrub_ready_o(scrub_ready_o),
      .guard_taken_o(guard_taken_o),
      .s1_kind_o    (s1_kind),
      .s1_op_o      (s1_op),
      .s1_key_o     (s1_key)
  );

  // Copy the MAC flag of the key that the arbiter registers for the range port select
  always_ff @(posedge clk_i) begin
    if (key_valid_i && key_ready_o) begin
      s1_mac_key_q <= key_i.profile == PROFILE_MAC;
    end
  end

  // Decode the S1 writes from the engine's port rather than from the S1 select. Only a granted
  // operation writes, and the scrub read's select drives every bucket bit of the S1 operation,
  // which slowed the checker write enables.
  assign s1_range_write = op_ready_o && (op_i.kind == OP_RANGE_WRITE);

  fa_range_check u_range_check (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .write_i    (s1_range_write),
      .index_i    (op_i.index[RangeIdxW-1:0]),
      .cfg_i      (op_wdata_i[$bits(fa_range_cfg_t)-1:0]),
      .sport_i    (s1_range_sport),
      .dport_i    (s1_range_dport),
      .frame_len_i(s1_key.frame_len),
      .range_hit_o(s1_range_hit),
      .cfg_o      (range_cfg_o)
  );

  // Check that the chunk configuration fits the operation's word_mask
  if ($bits(fa_udf_cfg_t) > $bits(op_i.word_mask)) begin : g_bad_udf_carrier
    $error("fa_lookup_front: fa_udf_cfg_t does not fit word_mask");
  end

  // Extract the UDF chunks of the key's profile beside the range checkers
  assign s1_udf_write = op_ready_o && (op_i.kind == OP_UDF_WRITE);

  fa_udf_extract u_udf_extract (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .write_i         (s1_udf_write),
      .write_profile_i (fa_profile_e'(op_i.index[UdfProfileLsb+:$bits(fa_profile_e)])),
      .write_chunk_i   (op_i.index[UdfChunkBit]),
      .cfg_i           (op_i.word_mask[$bits(fa_udf_cfg_t)-1:0]),
      .key_accept_i    (key_valid_i && key_ready_o),
      .key_profile_i   (key_i.profile),
      .key_window_len_i(key_i.window_len),
      .key_l4_offset_i (key_i.l4_offset),
      .key_l4_valid_i  (key_i.l4_valid),
      .s1_key_valid_i  (s1_kind == SLOT_IS_KEY),
      .s1_window_i     (s1_key.window),
      .present_o       (s1_udf_present),
      .chunk_o         (s1_udf),
      .cfg_o           (udf_cfg_o)
  );

  fa_key_builder u_key_builder (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .key_i        (s1_key),
      .mac_key_i    (s1_mac_key_q),
      .range_hit_i  (s1_range_hit),
      .udf_i        (s1_udf),
      .udf_present_i(s1_udf_present),
      .sport_o      (s1_range_sport),
      .dport_o      (s1_range_dport),
      .lkey_o       (s1_lkey)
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

      // Keep the probed buckets with a key so that an error report names them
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

  // Return the stored buckets in S3
  assign s3_bank_read = (s3_kind_q == SLOT_IS_OP) && (s3_op_q.kind == OP_BANK_READ);
  assign bank_rd_valid_o = s3_bank_read;
  assign bank_rdata_o = s3_bank_rdata;

  assign s3_is_key = s3_kind_q == SLOT_IS_KEY;
  assign s3_ipv6_key = s3_is_key && (s3_lkey_q.profile == PROFILE_IPV6);
  assign s3_odd_lane = s3_ipv6_key ? s3_lkey_q.lane1 : s3_lkey_q.lane0;
  assign s3_scrub = (s3_kind_q == SLOT_IS_OP) && (s3_op_q.kind == OP_SCRUB);

  // Decode every slot on the macro outputs in S3
  for (genvar b = 0; b < Banks; b++) begin : g_bank_decode
    for (genvar s = 0; s < SlotsPerBucket; s++) begin : g_slot
      localparam int unsigned Index = b * SlotsPerBucket + s;
      fa_slot_t stored;
      logic [SlotDataW-1:0] corrected;

      assign stored = s3_bank_rdata[b][s*SlotW+:SlotW];

      fa_secded_dec #(
          .DataW (SlotDataW),
          .CheckW(SlotCheckW)
      ) u_slot_decoder (
          .data_i  (slot_data(stored)),
          .check_i (stored.ecc),
          .data_o  (corrected),
          .status_o(s3_dec_status[Index])
      );

      // Keep the stored check and reserved bits, which the engine reads back
      assign s3_dec_slot[Index] = slot_with_data(stored, corrected);
    end
  end

  // Register the decoded slots and the key parts at the end of S3
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_ipv6_key_q  <= 1'b0;
      s4_profile_q   <= PROFILE_IPV4;
      s4_scrub_q     <= 1'b0;
      s4_bank_read_q <= 1'b0;
      s4_probed_q    <= '0;
    end else begin
      s4_ipv6_key_q  <= s3_ipv6_key;
      s4_profile_q   <= s3_is_key ? s3_lkey_q.profile : PROFILE_IPV4;
      s4_scrub_q     <= s3_scrub;
      s4_bank_read_q <= s3_bank_read;
      s4_probed_q    <= s3_probed;
    end
  end

  always_ff @(posedge clk_i) begin
    s4_slot_q      <= s3_dec_slot;
    s4_status_q    <= s3_dec_status;
    s4_even_lane_q <= s3_lkey_q.lane0;
    s4_odd_lane_q  <= s3_odd_lane;
    s4_common_q    <= s3_lkey_q.common;
  end

  // Return the decoded buckets in S4
  assign bank_dec_valid_o = s4_bank_read_q;

  for (genvar b = 0; b < Banks; b++) begin : g_bank_return
    for (genvar s = 0; s < SlotsPerBucket; s++) begin : g_slot
      assign bank_dec_rdata_o[b][s*SlotW+:SlotW] = s4_slot_q[b*SlotsPerBucket+s];
      assign bank_dec_status_o[b][s] = s4_status_q[b*SlotsPerBucket+s];
    end
  end

  // Compare the decoded slots in S4
  for (genvar b = 0; b < Banks; b++) begin : g_bank_compare
    for (genvar s = 0; s < SlotsPerBucket; s++) begin : g_slot
      localparam int unsigned Index = b * SlotsPerBucket + s;
      localparam bit OddSlot = (s % 2) == 1;

      fa_slot_compare #(
          .OddSlot(OddSlot)
      ) u_slot_compare (
          .clk_i    (clk_i),
          .rst_ni   (rst_ni),
          .slot_i   (s4_slot_q[Index]),
          .lane_i   (OddSlot ? s4_odd_lane_q : s4_even_lane_q),
          .common_i (s4_common_q),
          .profile_i(s4_profile_q),
          .probed_i (s4_probed_q[b]),
          .status_i (s4_status_q[Index]),
          .match_o  (s5_match[Index]),
          .status_o (s5_status[Index]),
          .rule_o   (s5_rule[Index]),
          .action_o (s5_action[Index])
      );
    end
  end

  // Advance S4 to S5
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_ipv6_key_q <= 1'b0;
      s5_scrub_q    <= 1'b0;
    end else begin
      s5_ipv6_key_q <= s4_ipv6_key_q;
      s5_scrub_q    <= s4_scrub_q;
    end
  end

  // Pair IPv6 halves and flag the decoder outcomes in S5. A lookup flags only
  // slots that match, a scrub read flags every slot.
  for (genvar pair = 0; pair < Slots / 2; pair++) begin : g_pair
    localparam int unsigned Even = 2 * pair;
    localparam int unsigned Odd = 2 * pair + 1;
    logic pair_match;
    logic even_cor;
    logic odd_cor;
    logic even_unc;
    logic odd_unc;

    assign pair_match = s5_match[Even] && s5_match[Odd] && (s5_rule[Even] == s5_rule[Odd]);
    assign even_cor = s5_status[Even] == ECC_CORRECTED;
    assign odd_cor = s5_status[Odd] == ECC_CORRECTED;
    assign even_unc = s5_status[Even] == ECC_UNCORRECTABLE;
    assign odd_unc = s5_status[Odd] == ECC_UNCORRECTABLE;

    always_comb begin
      if (s5_scrub_q) begin
        s5_cand_valid[Even] = 1'b0;
        s5_cand_valid[Odd] = 1'b0;
        s5_cor[Even] = even_cor;
        s5_cor[Odd] = odd_cor;
        s5_unc[Even] = even_unc;
        s5_unc[Odd] = odd_unc;
      end else if (s5_ipv6_key_q) begin
        s5_cand_valid[Even] = pair_match;
        s5_cand_valid[Odd] = 1'b0;
        s5_cor[Even] = pair_match && even_cor;
        s5_cor[Odd] = pair_match && odd_cor;
        s5_unc[Even] = pair_match && even_unc;
        s5_unc[Odd] = pair_match && odd_unc;
      end else begin
        s5_cand_valid[Even] = s5_match[Even];
        s5_cand_valid[Odd] = s5_match[Odd];
        s5_cor[Even] = s5_match[Even] && even_cor;
        s5_cor[Odd] = s5_match[Odd] && odd_cor;
        s5_unc[Even] = s5_match[Even] && even_unc;
        s5_unc[Odd] = s5_match[Odd] && odd_unc;
      end
    end
  end

  // Register the candidates and flags at the end of S5
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q <= '0;
      cor_q <= '0;
      unc_q <= '0;
    end else begin
      cand_valid_q <= s5_cand_valid;
      cor_q <= s5_cor;
      unc_q <= s5_unc;
    end
  end

  always_ff @(posedge clk_i) begin
    cand_rule_q   <= s5_rule;
    cand_action_q <= s5_action;
  end

  for (genvar i = 0; i < Slots; i++) begin : g_out
    assign slot_cand_o[i].valid = cand_valid_q[i];
    assign slot_cand_o[i].rule = cand_rule_q[i];
    assign slot_cand_o[i].action = cand_action_q[i];
    assign slot_cor_o[i] = cor_q[i];
    assign slot_unc_o[i] = unc_q[i];

    `FA_ASSERT(CandFromKeyA, cand_valid_q[i] |-> $past(s3_kind_q == SLOT_IS_KEY, 3), clk_i, rst_ni)
    `FA_ASSERT(FlagFromKeyOrScrubA,
               cor_q[i] || unc_q[i] |-> $past((s3_kind_q == SLOT_IS_KEY) || s3_scrub, 3), clk_i,
               rst_ni)
    `FA_ASSERT(OneOutcomeA, !(cor_q[i] && unc_q[i]), clk_i, rst_ni)
  end

  // Invariants of the decode and compare stages
  `FA_ASSERT(DecodeFollowsReadA, bank_dec_valid_o == $past(bank_rd_valid_o), clk_i, rst_ni)
  `FA_ASSERT(ScrubStatusKnownA, s4_scrub_q |-> !$isunknown(s4_status_q), clk_i, rst_ni)
  `FA_ASSERT(ReadStatusKnownA, bank_dec_valid_o |-> !$isunknown(bank_dec_status_o), clk_i, rst_ni)
  `FA_ASSERT(Ipv6NoOddCandA, s5_ipv6_key_q |=> ((cand_valid_q & OddSlots) == '0), clk_i, rst_ni)
  `FA_ASSERT(ScrubNoCandA, s5_scrub_q |=> (cand_valid_q == '0), clk_i, rst_ni)
  `FA_ASSERT(Ipv6FlagFromKeyA, s5_ipv6_key_q |-> $past(s3_ipv6_key, 2), clk_i, rst_ni)
  `FA_ASSERT(ScrubNotKeyA, !(s4_scrub_q && s4_ipv6_key_q), clk_i, rst_ni)
  `FA_ASSERT(MacFlagFollowsKeyA,
             (s1_kind == SLOT_IS_KEY) |-> (s1_mac_key_q == (s1_key.profile == PROFILE_MAC)), clk_i,
             rst_ni)
  `FA_ASSERT(ReservedNoCandA, $past(s4_profile_q == PROFILE_RESERVED, 2)
                              |-> (cand_valid_q == '0) && (cor_q == '0) && (unc_q == '0), clk_i,
             rst_ni)
  `FA_ASSERT(ProfileFollowsKeyA, s4_ipv6_key_q == (s4_profile_q == PROFILE_IPV6), clk_i, rst_ni)
  `FA_ASSERT_KNOWN(S3KindKnownA, s3_kind_q, clk_i, rst_ni)
  `FA_ASSERT_KNOWN(CandValidKnownA, {cand_valid_q, cor_q, unc_q}, clk_i, rst_ni)

  // Decoder outcomes seen by lookups and scrub reads
  `FA_COVER(LookupSlotCorrectedC, !s5_scrub_q && (s5_cor != '0), clk_i, rst_ni)
  `FA_COVER(LookupSlotUncorrectableC, !s5_scrub_q && (s5_unc != '0), clk_i, rst_ni)
  `FA_COVER(ScrubSlotCorrectedC, s5_scrub_q && (s5_cor != '0), clk_i, rst_ni)
  `FA_COVER(ScrubSlotUncorrectableC, s5_scrub_q && (s5_unc != '0), clk_i, rst_ni)
  `FA_COVER(Ipv6EvenHalfCorrectedC, s5_ipv6_key_q && ((s5_cor & ~OddSlots) != '0), clk_i, rst_ni)
  `FA_COVER(Ipv6OddHalfCorrectedC, s5_ipv6_key_q && ((s5_cor & OddSlots) != '0), clk_i, rst_ni)
  `FA_COVER(Ipv6HalfUncorrectableC, s5_ipv6_key_q && (s5_unc != '0), clk_i, rst_ni)

  // MAC keys in S1 and S5, and reserved keys in S4
`ifndef SYNTHESIS
  // Extract the chunks of the S1 key again from the configuration that it meets there, to check
  // the placement that the extraction makes at the handshake
  fa_udf_cfg_t s1_udf_cfg[UdfChunks];
  logic [UdfChunks-1:0] s1_udf_anchor_ok;
  logic [UdfChunks-1:0] s1_udf_fits;
  logic [UdfChunks-1:0] s1_udf_present_ref;
  logic [UdfChunks-1:0][UdfChunkW-1:0] s1_udf_ref;

  always_comb begin
    for (int c = 0; c < UdfChunks; c++) begin
      int unsigned limit;
      int unsigned pos;
      s1_udf_cfg[c] = (s1_key.profile == PROFILE_RESERVED) ? '0 : udf_cfg_o[s1_key.profile][c];
      limit = (32'(s1_key.window_len) > UdfWindowBytes) ? UdfWindowBytes : 32'(s1_key.window_len);
      pos = 32'(s1_udf_cfg[c].offset)
          + ((s1_udf_cfg[c].anchor == UDF_ANCHOR_L4) ? 32'(s1_key.l4_offset) : 0);
      s1_udf_anchor_ok[c] = (s1_udf_cfg[c].anchor == UDF_ANCHOR_L3) || s1_key.l4_valid;
      s1_udf_fits[c] = pos + 2 <= limit;
      s1_udf_present_ref[c] = s1_udf_cfg[c].enable && s1_udf_anchor_ok[c] && s1_udf_fits[c];
      s1_udf_ref[c] = s1_udf_present_ref[c] ? {s1_key.window[pos], s1_key.window[pos+1]} : '0;
    end
  end

  `FA_ASSERT(RangeWriteInS1A,
             s1_range_write == ((s1_kind == SLOT_IS_OP) && (s1_op.kind == OP_RANGE_WRITE)), clk_i,
             rst_ni)
  `FA_ASSERT(UdfWriteInS1A,
             s1_udf_write == ((s1_kind == SLOT_IS_OP) && (s1_op.kind == OP_UDF_WRITE)), clk_i,
             rst_ni)
  logic s1_reserved_key;

  assign s1_reserved_key = (s1_kind == SLOT_IS_KEY) && (s1_key.profile == PROFILE_RESERVED);

  `FA_ASSERT(ReservedKeyNoUdfA, s1_reserved_key |-> (s1_lkey.common[CommonW-1:CommonBaseW] == '0),
             clk_i, rst_ni)
  `FA_ASSERT(UdfPresentRefA, (s1_kind == SLOT_IS_KEY) |-> (s1_udf_present == s1_udf_present_ref),
             clk_i, rst_ni)
  `FA_ASSERT(UdfChunkRefA, (s1_kind == SLOT_IS_KEY) |-> (s1_udf == s1_udf_ref), clk_i, rst_ni)

  // Chunks at each anchor, past the frame data and without their L4 header
  for (genvar c = 0; c < UdfChunks; c++) begin : g_udf_cover
    logic s1_udf_key;

    assign s1_udf_key = (s1_kind == SLOT_IS_KEY) && s1_udf_cfg[c].enable;

    `FA_COVER(UdfL3ChunkC,
              s1_udf_key && s1_udf_present[c] && (s1_udf_cfg[c].anchor == UDF_ANCHOR_L3), clk_i,
              rst_ni)
    `FA_COVER(UdfL4ChunkC,
              s1_udf_key && s1_udf_present[c] && (s1_udf_cfg[c].anchor == UDF_ANCHOR_L4), clk_i,
              rst_ni)
    `FA_COVER(UdfShortFrameC, s1_udf_key && s1_udf_anchor_ok[c] && !s1_udf_fits[c], clk_i, rst_ni)
    `FA_COVER(UdfNoL4HeaderC, s1_udf_key && !s1_udf_anchor_ok[c], clk_i, rst_ni)
  end

  logic s1_mac_key;

  assign s1_mac_key = (s1_kind == SLOT_IS_KEY) && (s1_key.profile == PROFILE_MAC);

  `FA_ASSERT(
      MacPortsBuiltA,
      s1_mac_key |-> (s1_lkey.common.sport == s1_key.ethertype) && (s1_lkey.common.dport == '0),
      clk_i, rst_ni)

  logic s5_mac_key_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_mac_key_q <= 1'b0;
    end else begin
      s5_mac_key_q <= s4_profile_q == PROFILE_MAC;
    end
  end

  `FA_COVER(MacEvenSlotMatchC, s5_mac_key_q && ((s5_cand_valid & ~OddSlots) != '0), clk_i, rst_ni)
  `FA_COVER(MacOddSlotMatchC, s5_mac_key_q && ((s5_cand_valid & OddSlots) != '0), clk_i, rst_ni)
  `FA_COVER(ReservedKeyInS4C, s4_profile_q == PROFILE_RESERVED, clk_i, rst_ni)
`endif

endmodule
