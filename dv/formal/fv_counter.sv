// Counter forwarding proof

module fv_counter
  import fa_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic         req_valid_i,
    input fa_cnt_req_t  req_i,
    input fa_cnt_pair_t wdata_i
);

  localparam int unsigned NumRamBanks = 8;
  localparam int unsigned RamBankW = $clog2(NumRamBanks);
  localparam int unsigned RamAddrW = RuleW - RamBankW;
  localparam int unsigned WordW = $bits(fa_cnt_pair_t) + 1;

  logic                      started_q = 1'b0;
  logic          [RuleW-1:0] tracked_q;
  logic                      rd_valid;
  fa_cnt_pair_t              rdata;
  logic                      sat;
  fa_par_event_t             par_event;

  logic                      c1_valid;
  fa_cnt_op_e                c1_op;
  fa_cnt_pair_t              c1_seen;
  logic                      c4_valid;
  fa_cnt_op_e                c4_op;
  fa_cnt_pair_t              c4_seen;
  fa_cnt_pair_t              c4_after;
  logic                      c4_bad_after;
  logic                      c4_parity;
  logic                      c4_sat;
  logic                      known;
  fa_cnt_pair_t              shadow;
  logic                      shadow_bad;
  logic                      in_flight;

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
      .sat_o      (sat),
      .par_event_o(par_event)
  );

  fv_counter_ref u_ref (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .req_valid_i     (req_valid_i),
      .req_i           (req_i),
      .wdata_i         (wdata_i),
      .tracked_i       (tracked_q),
      .c1_valid_o      (c1_valid),
      .c1_op_o         (c1_op),
      .c1_seen_o       (c1_seen),
      .c1_parity_o     (),
      .c1_sat_o        (),
      .c4_valid_o      (c4_valid),
      .c4_op_o         (c4_op),
      .c4_seen_o       (c4_seen),
      .c4_after_o      (c4_after),
      .c4_bad_after_o  (c4_bad_after),
      .c4_parity_o     (c4_parity),
      .c4_sat_o        (c4_sat),
      .line_tracked_o  (),
      .line_valid_o    (),
      .line_op_o       (),
      .line_after_o    (),
      .line_bad_after_o(),
      .known_o         (known),
      .shadow_o        (shadow),
      .shadow_bad_o    (shadow_bad),
      .in_flight_o     (in_flight)
  );

  // Constrain the stream
  EnvReset :
  assume property (@(posedge clk_i) rst_ni == started_q);
  EnvOpKnown :
  assume property (@(posedge clk_i)
      !req_valid_i || req_i.op inside {CNT_HIT, CNT_READ, CNT_READ_CLEAR, CNT_CLEAR, CNT_WRITE});

  // Tie each RAM bank model to the tracked word
  logic [WordW-1:0] bank_word[NumRamBanks];

  for (genvar b = 0; b < NumRamBanks; b++) begin : g_bank
    EnvTrackedAddr :
    assume property (@(posedge clk_i)
        u_dut.g_bank[b].u_ram.tracked_addr_q == tracked_q[RamAddrW-1:0]);
    assign bank_word[b] = u_dut.g_bank[b].u_ram.word_q;
  end

  // Check reads, parity events and saturation pulses of the tracked rule
  ReadReturnsShadow :
  assert property (@(posedge clk_i)
      !(c4_valid && c4_op inside {CNT_READ, CNT_READ_CLEAR}) || (rd_valid && rdata == c4_seen));
  ParityEventMatches :
  assert property (@(posedge clk_i)
      !(c4_valid && c4_op inside {CNT_HIT, CNT_READ, CNT_READ_CLEAR}) ||
      (par_event.valid == c4_parity && (!c4_parity || par_event.addr == SlotAddrW'(tracked_q))));
  SaturationPulse :
  assert property (@(posedge clk_i) !(c4_valid && c4_op == CNT_HIT) || sat == c4_sat);

  // Lemmas for the induction: the pair left in C4, and the stored word when nothing is in flight
  PairLeftInC4 :
  assert property (@(posedge clk_i)
      !c4_valid || (u_dut.c4_stored == c4_after && u_dut.c4_flip_q == c4_bad_after));
  StoredWordMatches :
  assert property (@(posedge clk_i)
      !(rst_ni && known && !in_flight) ||
      (bank_word[tracked_q[RuleW-1-:RamBankW]][WordW-2:0] == shadow &&
       (^bank_word[tracked_q[RuleW-1-:RamBankW]]) == shadow_bad));

  // Reach every forwarding distance with a read of the tracked rule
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
        c1_valid && c1_op inside {CNT_READ, CNT_READ_CLEAR} && op_age_q[d-1]);
  end
  HitAtSaturation :
  cover property (@(posedge clk_i) c4_valid && c4_op == CNT_HIT && c4_sat);
  ReadAfterFlip :
  cover property (@(posedge clk_i) c4_valid && c4_parity && op_age_q[0]);

endmodule
