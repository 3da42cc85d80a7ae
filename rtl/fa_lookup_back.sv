// Lookup back end

`include "fa_assert.svh"

module fa_lookup_back
  import fa_pkg::*;
#(
    parameter int unsigned TcamEntries  = NumTcamEntries,
    parameter int unsigned CounterPairs = NumRules,
    parameter int unsigned NumMeters    = NumPolicers
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  fa_pipe_t                      s3_pipe_i,
    input  fa_cand_t                      slot_cand_i       [NumSlotsProbed],
    input  logic                          slot_cor_i        [NumSlotsProbed],
    input  logic                          slot_unc_i        [NumSlotsProbed],
    input  logic            [BucketW-1:0] op_wdata_i,
    output logic                          result_valid_o,
    input  logic                          result_ready_i,
    output fa_result_t                    result_o,
    output logic                          result_pop_o,
    output logic                          reserved_key_o,
    output logic                          tcam_rd_valid_o,
    output logic            [  LaneW-1:0] tcam_rdata_o,
    output logic                          action_rd_valid_o,
    output fa_action_word_t               action_rdata_o,
    output fa_action_t                    action_dec_o,
    output fa_ecc_status_e                action_status_o,
    output fa_ecc_event_t                 lookup_cor_event_o,
    output fa_ecc_event_t                 lookup_unc_event_o,
    output fa_fix_bucket_t                fix_bucket_o,
    output fa_fix_action_t                fix_action_o,
    output logic                          cnt_rd_valid_o,
    output fa_cnt_pair_t                  cnt_rdata_o,
    output fa_ecc_status_e                cnt_status_o,
    output fa_cnt_word_t                  cnt_raw_o,
    output logic                          counter_sat_o,
    output fa_ecc_event_t                 cnt_cor_event_o,
    output fa_ecc_event_t                 cnt_unc_event_o,
    output logic                          pol_rd_valid_o,
    output fa_pol_tokens_t                pol_rdata_o
);

  localparam int unsigned TcamDataW = 2 * TcamRawW;
  localparam int unsigned NumTcamCands = 4;
  localparam int unsigned ResultStage = 8;
  localparam int unsigned FirstStage = 3;

  // The result register and the FIFO write take two of the cycles after S8
  localparam int unsigned DelayDepth = Latency - ResultStage - 2;
  localparam int unsigned KeyToPush = Latency - 1 - FirstStage;

  localparam int unsigned SubOpW = 3;

  // The policer shows the color of a key in the cycle its result is pushed into the FIFO
  localparam int unsigned ColorStage = PolicerLatency - 1;

  // Item state carried past S3
  typedef struct packed {
    fa_stage_kind_e       kind;
    fa_op_kind_e          op_kind;
    logic [RuleW-1:0]     index;
    logic [SubOpW-1:0]    sub_op;
    logic                 cnt_raw;
    logic [FrameLenW-1:0] frame_len;
    logic [DscpW-1:0]     dscp;
    fa_profile_e          profile;
  } item_t;

  typedef logic [NumBanks-1:0][BucketIdxW-1:0] buckets_t;

  item_t    s3_item;
  item_t    s4_item_q;
  item_t    s5_item_q;
  item_t    s6_item_q;
  item_t    s7_item_q;
  item_t    s8_item_q;
  item_t    s9_item_q;
  buckets_t s4_bucket_q;
  buckets_t s5_bucket_q;
  buckets_t s6_bucket_q;

  assign s3_item = '{
          kind: s3_pipe_i.kind,
          op_kind: s3_pipe_i.op.kind,
          index: s3_pipe_i.op.index,
          sub_op: s3_pipe_i.op.word_mask[SubOpW-1:0],
          cnt_raw: s3_pipe_i.op.word_mask[SubOpW],
          frame_len: s3_pipe_i.key.frame_len,
          dscp: s3_pipe_i.key.common.dscp,
          profile: s3_pipe_i.key.profile
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_item_q <= '0;
      s5_item_q <= '0;
      s6_item_q <= '0;
      s7_item_q <= '0;
      s8_item_q <= '0;
      s9_item_q <= '0;
    end else begin
      s4_item_q <= s3_item;
      s5_item_q <= s4_item_q;
      s6_item_q <= s5_item_q;
      s7_item_q <= s6_item_q;
      s8_item_q <= s7_item_q;
      s9_item_q <= s8_item_q;
    end
  end

  // Buckets are needed only to name a flagged slot in S6
  always_ff @(posedge clk_i) begin
    s4_bucket_q <= s3_pipe_i.op.bucket;
    s5_bucket_q <= s4_bucket_q;
    s6_bucket_q <= s5_bucket_q;
  end

  // Overflow TCAM
  fa_cand_t tcam_cand  [NumTcamCands];
  fa_cand_t tcam_cand_q[NumTcamCands];

  fa_tcam #(
      .NumEntries(TcamEntries)
  ) u_tcam (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .s3_pipe_i (s3_pipe_i),
      .wdata_i   (op_wdata_i[TcamDataW-1:0]),
      .cand_o    (tcam_cand),
      .rd_valid_o(tcam_rd_valid_o),
      .rdata_o   (tcam_rdata_o)
  );

  // Hold the TCAM candidates for the stage of the slot decode. The TCAM keeps
  // its compare and its writes in S3, and delaying four candidates costs less
  // than carrying the key and the operation one stage further.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumTcamCands; c++) begin
        tcam_cand_q[c] <= '0;
      end
    end else begin
      tcam_cand_q <= tcam_cand;
    end
  end

  // Priority merge
  logic                     s6_lookup;
  logic                     s6_scrub;
  fa_cand_t                 winner;
  logic                     unc_valid;
  logic                     unc_more;
  logic     [SlotAddrW-1:0] unc_addr;
  logic                     cor_valid;
  logic                     cor_more;
  logic     [SlotAddrW-1:0] cor_addr;
  logic     [ NumBanks-1:0] cor_banks;

  assign s6_lookup = s6_item_q.kind == SLOT_IS_KEY;
  assign s6_scrub  = s6_item_q.kind == SLOT_IS_OP && s6_item_q.op_kind == OP_SCRUB;

  fa_merge #(
      .NumTcamCands(NumTcamCands)
  ) u_merge (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .s6_lookup_i(s6_lookup),
      .s6_scrub_i (s6_scrub),
      .s6_bucket_i(s6_bucket_q),
      .slot_cand_i(slot_cand_i),
      .slot_cor_i (slot_cor_i),
      .slot_unc_i (slot_unc_i),
      .tcam_cand_i(tcam_cand_q),
      .winner_o   (winner),
      .unc_valid_o(unc_valid),
      .unc_more_o (unc_more),
      .unc_addr_o (unc_addr),
      .cor_valid_o(cor_valid),
      .cor_more_o (cor_more),
      .cor_addr_o (cor_addr),
      .cor_banks_o(cor_banks)
  );

  // Action table, default and fail-safe actions
  logic                         s9_valid;
  fa_result_t                   s9_result;
  logic                         s9_policer_en;
  logic       [PolicerIdxW-1:0] s9_policer_idx;

  fa_action_table u_action_table (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .s7_kind_i     (s7_item_q.kind),
      .s7_op_kind_i  (s7_item_q.op_kind),
      .s7_index_i    (s7_item_q.index),
      .s7_profile_i  (s7_item_q.profile),
      .winner_i      (winner),
      .unc_valid_i   (unc_valid),
      .unc_more_i    (unc_more),
      .unc_addr_i    (unc_addr),
      .cor_valid_i   (cor_valid),
      .cor_more_i    (cor_more),
      .cor_addr_i    (cor_addr),
      .cor_banks_i   (cor_banks),
      .wdata_i       (op_wdata_i[ActionWordW-1:0]),
      .result_valid_o(s9_valid),
      .result_o      (s9_result),
      .policer_en_o  (s9_policer_en),
      .policer_idx_o (s9_policer_idx),
      .cor_event_o   (lookup_cor_event_o),
      .unc_event_o   (lookup_unc_event_o),
      .fix_bucket_o  (fix_bucket_o),
      .fix_action_o  (fix_action_o),
      .rd_valid_o    (action_rd_valid_o),
      .rdata_o       (action_rdata_o),
      .dec_o         (action_dec_o),
      .status_o      (action_status_o)
  );

  // Counters, fed in S9 by the hits, the counter operations and the scrub reads in pipeline order
  logic        s9_op;
  logic        cnt_req_valid;
  fa_cnt_req_t cnt_req;

  assign s9_op = s9_item_q.kind == SLOT_IS_OP;

  always_comb begin
    cnt_req_valid = 1'b0;
    cnt_req = '{
        op: fa_cnt_op_e'(s9_item_q.sub_op),
        raw: s9_item_q.cnt_raw,
        rule: s9_item_q.index,
        frame_len: s9_item_q.frame_len
    };
    if (s9_valid) begin
      cnt_req_valid = s9_result.hit;
      cnt_req.op    = CNT_HIT;
      cnt_req.rule  = s9_result.rule;
    end else if (s9_op && s9_item_q.op_kind == OP_COUNTER) begin
      cnt_req_valid = 1'b1;
    end else if (s9_op && s9_item_q.op_kind == OP_INIT) begin
      cnt_req_valid = 1'b1;
      cnt_req.op    = CNT_CLEAR;
    end else if (s9_op && s9_item_q.op_kind == OP_SCRUB) begin
      cnt_req_valid = 1'b1;
      cnt_req.op    = CNT_SCRUB;
    end
  end

  // The write data is taken from the sideband bus with the request
  fa_counter #(
      .NumPairs(CounterPairs)
  ) u_counter (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(cnt_req_valid),
      .req_i      (cnt_req),
      .wdata_i    (op_wdata_i[CntWordW-1:0]),
      .rd_valid_o (cnt_rd_valid_o),
      .rdata_o    (cnt_rdata_o),
      .status_o   (cnt_status_o),
      .raw_o      (cnt_raw_o),
      .sat_o      (counter_sat_o),
      .cor_event_o(cnt_cor_event_o),
      .unc_event_o(cnt_unc_event_o)
  );

  // Policer, fed in S9 by the keys whose action meters and by the policer operations
  logic           pol_req_valid;
  fa_pol_req_t    pol_req;
  fa_pol_op_e     s9_pol_op;
  logic           s9_init_policer;
  fa_color_e      pol_color;
  logic           pol_rd_valid;
  fa_pol_tokens_t pol_rdata;

  assign s9_pol_op = fa_pol_op_e'(s9_item_q.sub_op);
  assign s9_init_policer = s9_item_q.index < RuleW'(NumPolicers);

  // A MAC key meters on the PCP map, and a map write names its map in the top sub-op bit
  always_comb begin
    pol_req_valid = 1'b0;
    pol_req = '{
        op: POL_METER,
        index: s9_policer_idx,
        frame_len: s9_item_q.frame_len,
        pcp_map: s9_item_q.profile == PROFILE_MAC,
        dscp: s9_item_q.dscp,
        color: fa_color_e'(s9_item_q.sub_op[1:0])
    };
    if (s9_valid) begin
      pol_req_valid = s9_policer_en;
    end else if (s9_op && s9_item_q.op_kind == OP_POLICER) begin
      pol_req_valid = 1'b1;
      pol_req.op      = s9_pol_op;
      pol_req.index   = s9_item_q.index[PolicerIdxW-1:0];
      pol_req.pcp_map = 1'b0;
    end else if (s9_op && s9_item_q.op_kind == OP_DSCP_MAP) begin
      pol_req_valid = 1'b1;
      pol_req.op      = POL_MAP;
      pol_req.pcp_map = s9_item_q.sub_op[SubOpW-1];
      pol_req.dscp    = s9_item_q.index[DscpW-1:0];
    end else if (s9_op && s9_item_q.op_kind == OP_INIT && s9_init_policer) begin
      pol_req_valid = 1'b1;
      pol_req.op      = POL_CLEAR;
      pol_req.index   = s9_item_q.index[PolicerIdxW-1:0];
      pol_req.pcp_map = 1'b0;
    end
  end

  // Hold the sideband bus for a policer write, whose configuration the policer
  // takes in S10. The settle window keeps the bus only until S9.
  fa_pol_cfg_t pol_wdata_q;

  always_ff @(posedge clk_i) begin
    pol_wdata_q <= fa_pol_cfg_t'(op_wdata_i[$bits(fa_pol_cfg_t)-1:0]);
  end

  fa_policer #(
      .NumMeters(NumMeters)
  ) u_policer (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(pol_req_valid),
      .req_i      (pol_req),
      .wdata_i    (pol_wdata_q),
      .color_o    (pol_color),
      .rd_valid_o (pol_rd_valid),
      .rdata_o    (pol_rdata)
  );

  // Register the policer read data before it leaves for the engine
  // The tokens come from the policer's write-stage adders, which would otherwise drive the
  // command executor's image register in the same cycle.
  logic           pol_rd_valid_q;
  fa_pol_tokens_t pol_rdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pol_rd_valid_q <= 1'b0;
    end else begin
      pol_rd_valid_q <= pol_rd_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pol_rd_valid) begin
      pol_rdata_q <= pol_rdata;
    end
  end

  assign pol_rd_valid_o = pol_rd_valid_q;
  assign pol_rdata_o    = pol_rdata_q;

  // Delay line for the rest of the fixed latency
  logic       s9_reserved;
  logic       delay_valid_q   [DelayDepth];
  logic       delay_reserved_q[DelayDepth];
  fa_result_t delay_result_q  [DelayDepth];

  assign s9_reserved = s9_valid && s9_item_q.profile == PROFILE_RESERVED;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < DelayDepth; i++) begin
        delay_valid_q[i]    <= 1'b0;
        delay_reserved_q[i] <= 1'b0;
      end
    end else begin
      delay_valid_q[0]    <= s9_valid;
      delay_reserved_q[0] <= s9_reserved;
      for (int i = 1; i < DelayDepth; i++) begin
        delay_valid_q[i]    <= delay_valid_q[i-1];
        delay_reserved_q[i] <= delay_reserved_q[i-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    delay_result_q[0] <= s9_result;
    for (int i = 1; i < DelayDepth; i++) begin
      delay_result_q[i] <= delay_result_q[i-1];
    end
  end

  // Result FIFO
  fa_result_t push_result;

  always_comb begin
    push_result       = delay_result_q[ColorStage];
    push_result.color = pol_color;
  end

  fa_result_fifo u_result_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (delay_valid_q[ColorStage]),
      .push_data_i(push_result),
      .valid_o    (result_valid_o),
      .ready_i    (result_ready_i),
      .data_o     (result_o)
  );

  assign result_pop_o = result_valid_o && result_ready_i;

  // Report a key of profile 3 as its result enters the FIFO
  assign reserved_key_o = delay_reserved_q[ColorStage];

  // Invariants
  logic s3_lookup;
  logic s7_reports;

  assign s3_lookup = s3_pipe_i.kind == SLOT_IS_KEY;
  assign s7_reports = s7_item_q.kind == SLOT_IS_KEY ||
      (s7_item_q.kind == SLOT_IS_OP && s7_item_q.op_kind == OP_SCRUB);

`ifndef SYNTHESIS
  logic [KeyToPush-1:0] lookup_history_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_history_q <= '0;
    end else begin
      lookup_history_q <= {lookup_history_q[KeyToPush-2:0], s3_lookup};
    end
  end

  `FA_ASSERT(FixedLatency, delay_valid_q[DelayDepth-1] == lookup_history_q[KeyToPush-1], clk_i,
             rst_ni)
`endif
  `FA_ASSERT(EventsFromOneItem, lookup_cor_event_o.valid || lookup_unc_event_o.valid |-> $past
                                (s7_reports, 2), clk_i, rst_ni)
  `FA_ASSERT(PostsFromOneItem, fix_bucket_o.valid || fix_action_o.valid |-> $past(s7_reports, 2),
             clk_i, rst_ni)
  `FA_ASSERT(ResultAndItemAligned, s9_valid == (s9_item_q.kind == SLOT_IS_KEY), clk_i, rst_ni)
  `FA_ASSERT(HitCounted, s9_valid && s9_result.hit |-> cnt_req_valid && cnt_req.op == CNT_HIT,
             clk_i, rst_ni)
  `FA_ASSERT(ScrubCounted,
             s9_op && s9_item_q.op_kind == OP_SCRUB |-> cnt_req_valid && cnt_req.op == CNT_SCRUB,
             clk_i, rst_ni)
  `FA_ASSERT(CounterOpCounted, s9_op && s9_item_q.op_kind == OP_COUNTER |-> cnt_req_valid, clk_i,
             rst_ni)
  `FA_ASSERT(MeterRequested,
             s9_valid && s9_policer_en |-> pol_req_valid && pol_req.op == POL_METER, clk_i, rst_ni)
  `FA_ASSERT(PolicerOpKnownKind,
             s9_op && s9_item_q.op_kind == OP_POLICER |-> s9_pol_op inside {POL_READ, POL_WRITE},
             clk_i, rst_ni)
  `FA_ASSERT(ColorOnlyOnResult, pol_color != COLOR_NONE |-> delay_valid_q[ColorStage], clk_i,
             rst_ni)
  `FA_ASSERT(ColorAtPush, ColorStage == DelayDepth - 1, clk_i, rst_ni)
  `FA_ASSERT(ReservedNotCounted, s9_reserved |-> !cnt_req_valid, clk_i, rst_ni)
  `FA_ASSERT(ReservedNotMetered, s9_reserved |-> !pol_req_valid, clk_i, rst_ni)
  `FA_ASSERT(ReservedResult,
             s9_reserved |-> s9_result.error && !s9_result.hit && s9_result.rule == '0, clk_i,
             rst_ni)
  `FA_ASSERT(ReservedOnlyOnPush, reserved_key_o |-> delay_valid_q[ColorStage], clk_i, rst_ni)
  `FA_ASSERT(ReservedUncolored, reserved_key_o |-> pol_color == COLOR_NONE, clk_i, rst_ni)
  `FA_ASSERT(ReservedNoEvents,
             $past(s7_item_q.kind == SLOT_IS_KEY && s7_item_q.profile == PROFILE_RESERVED, 2)
             |-> !lookup_cor_event_o.valid && !lookup_unc_event_o.valid && !fix_bucket_o.valid
             && !fix_action_o.valid, clk_i, rst_ni)
  `FA_ASSERT_KNOWN(S3KindKnown, s3_pipe_i.kind, clk_i, rst_ni)
  `FA_ASSERT_KNOWN(EventsKnown, {lookup_cor_event_o.valid, lookup_unc_event_o.valid}, clk_i, rst_ni)

endmodule
