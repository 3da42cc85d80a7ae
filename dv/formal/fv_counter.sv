// Counter forwarding proof

module fv_counter
  import fa_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       req_valid_i,
    input fa_cnt_req_t                req_i,
    input logic        [CntWordW-1:0] wdata_i
);

  localparam int unsigned NumRamBanks = 8;
  localparam int unsigned RamBankW = $clog2(NumRamBanks);
  localparam int unsigned RamAddrW = RuleW - RamBankW;
  localparam int unsigned WordW = CntWordW;

  logic                       started_q = 1'b0;
  logic           [RuleW-1:0] tracked_q;
  logic                       rd_valid;
  fa_cnt_pair_t               rdata;
  fa_ecc_status_e             status;
  fa_cnt_word_t               raw;
  logic                       sat;
  fa_ecc_event_t              cor_event;
  fa_ecc_event_t              unc_event;

  logic                       c1_valid;
  fa_cnt_op_e                 c1_op;
  fa_ecc_status_e             c1_status;
  logic                       c4_valid;
  fa_cnt_op_e                 c4_op;
  fa_cnt_pair_t               c4_seen;
  fa_ecc_status_e             c4_status;
  fa_cnt_word_t               c4_word;
  fa_cnt_word_t               c4_after;
  fa_cnt_pair_t               c4_after_pair;
  fa_ecc_status_e             c4_after_status;
  logic                       c4_cor;
  logic                       c4_unc;
  logic                       c4_sat;
  logic                       known;
  fa_cnt_word_t               shadow;
  logic                       in_flight;

  // Reset once at the start and pick the tracked rule
  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    tracked_q <= tracked_q;
  end

  fa_counter u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(req_valid_i),
      .req_i      (req_i),
      .wdata_i    (wdata_i),
      .rd_valid_o (rd_valid),
      .rdata_o    (rdata),
      .status_o   (status),
      .raw_o      (raw),
      .sat_o      (sat),
      .cor_event_o(cor_event),
      .unc_event_o(unc_event)
  );

  fv_counter_ref u_ref (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .req_valid_i      (req_valid_i),
      .req_i            (req_i),
      .wdata_i          (wdata_i),
      .tracked_i        (tracked_q),
      .c1_valid_o       (c1_valid),
      .c1_op_o          (c1_op),
      .c1_seen_o        (),
      .c1_status_o      (c1_status),
      .c1_word_o        (),
      .c1_cor_o         (),
      .c1_unc_o         (),
      .c1_sat_o         (),
      .c4_valid_o       (c4_valid),
      .c4_op_o          (c4_op),
      .c4_seen_o        (c4_seen),
      .c4_status_o      (c4_status),
      .c4_word_o        (c4_word),
      .c4_after_o       (c4_after),
      .c4_after_pair_o  (c4_after_pair),
      .c4_after_status_o(c4_after_status),
      .c4_cor_o         (c4_cor),
      .c4_unc_o         (c4_unc),
      .c4_sat_o         (c4_sat),
      .known_o          (known),
      .shadow_o         (shadow),
      .in_flight_o      (in_flight)
  );

  // Constrain the stream
  EnvReset :
  assume property (@(posedge clk_i) rst_ni == started_q);
  EnvOpKnown :
  assume property (@(posedge clk_i)
      !req_valid_i || req_i.op inside {CNT_HIT, CNT_READ, CNT_READ_CLEAR, CNT_CLEAR, CNT_WRITE,
                                       CNT_RAW_READ, CNT_SCRUB});

  // Tie each RAM bank model to the tracked word
  logic [WordW-1:0] bank_word[NumRamBanks];

  for (genvar b = 0; b < NumRamBanks; b++) begin : g_bank
    EnvTrackedAddr :
    assume property (@(posedge clk_i)
        u_dut.g_bank[b].u_ram.tracked_addr_q == tracked_q[RamAddrW-1:0]);
    assign bank_word[b] = u_dut.g_bank[b].u_ram.word_q;
  end

  // Check reads, events and saturation pulses of the tracked rule
  logic tracked_reads;
  logic tracked_event;

  assign tracked_reads = c4_valid && c4_op inside {CNT_READ, CNT_READ_CLEAR, CNT_RAW_READ};
  assign tracked_event = u_dut.c4_valid_q && u_dut.c4_rule_q == tracked_q &&
      (cor_event.valid || unc_event.valid);

  ReadReturnsShadow :
  assert property (@(posedge clk_i)
      !tracked_reads || (rd_valid && rdata == c4_seen && status == c4_status));
  RawReadReturnsBits :
  assert property (@(posedge clk_i) !(tracked_reads && c4_op == CNT_RAW_READ) || raw == c4_word);
  EventsMatch :
  assert property (@(posedge clk_i)
      !c4_valid || (cor_event.valid == c4_cor && unc_event.valid == c4_unc &&
                    (!(c4_cor || c4_unc) ||
                     (cor_event.addr == SlotAddrW'(tracked_q) &&
                      unc_event.addr == SlotAddrW'(tracked_q)))));
  SaturationPulse :
  assert property (@(posedge clk_i) !(c4_valid && c4_op == CNT_HIT) || sat == c4_sat);

  // Once an error of the tracked pair is recorded, only a raw write can bring another
  // Operations leave C4 in stream order, so this holds for any forwarding between them.
  logic recorded_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      recorded_q <= 1'b0;
    end else if (u_dut.c4_valid_q && u_dut.c4_rule_q == tracked_q &&
                 u_dut.c4_op_q == CNT_WRITE) begin
      recorded_q <= 1'b0;
    end else if (tracked_event) begin
      recorded_q <= 1'b1;
    end
  end

  ErrorRecordedOnce :
  assert property (@(posedge clk_i) !(recorded_q && tracked_event));

  // Lemmas for the induction: what C4 leaves, and the stored word when nothing is in flight
  PairLeftInC4 :
  assert property (@(posedge clk_i)
      !c4_valid || (u_dut.c4_stored == c4_after_pair &&
                    (u_dut.c4_op_q inside {CNT_HIT, CNT_READ, CNT_READ_CLEAR, CNT_SCRUB} ?
                     ECC_CLEAN : u_dut.c4_status_q) == c4_after_status &&
                    u_dut.c4_word == c4_after));
  StoredWordMatches :
  assert property (@(posedge clk_i)
      !(rst_ni && known && !in_flight) || bank_word[tracked_q[RuleW-1-:RamBankW]] == shadow);

  // Reach every forwarding distance with a read of the tracked rule, and each outcome
  logic [4:0] op_age_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      op_age_q <= '0;
    end else begin
      op_age_q <= {op_age_q[3:0], c1_valid};
    end
  end

  for (genvar d = 1; d <= 5; d++) begin : g_distance
    ReadAtDistance :
    cover property (@(posedge clk_i)
        c1_valid && c1_op inside {CNT_READ, CNT_READ_CLEAR, CNT_RAW_READ} && op_age_q[d-1]);
  end
  HitAtSaturation :
  cover property (@(posedge clk_i) c4_valid && c4_op == CNT_HIT && c4_sat);
  CorrectedBehindWrite :
  cover property (@(posedge clk_i) c1_valid && c1_status == ECC_CORRECTED && op_age_q[0]);
  UncorrectableBehindWrite :
  cover property (@(posedge clk_i) c1_valid && c1_status == ECC_UNCORRECTABLE && op_age_q[0]);
  ScrubRepair :
  cover property (@(posedge clk_i) c4_valid && c4_op == CNT_SCRUB && c4_cor);

endmodule
