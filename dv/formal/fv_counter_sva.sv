// Counter properties for the simulator

module fv_counter_sva
  import fa_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic           [RuleW-1:0] tracked_i,
    input logic                       c1_valid_i,
    input fa_cnt_op_e                 c1_op_i,
    input fa_cnt_pair_t               c1_seen_i,
    input fa_ecc_status_e             c1_status_i,
    input fa_cnt_word_t               c1_word_i,
    input logic                       c1_cor_i,
    input logic                       c1_unc_i,
    input logic                       c1_sat_i,
    input logic                       c4_valid_i,
    input fa_cnt_pair_t               c4_after_pair_i,
    input fa_cnt_word_t               c4_after_i,
    input logic                       rd_valid_i,
    input fa_cnt_pair_t               rdata_i,
    input fa_ecc_status_e             status_i,
    input fa_cnt_word_t               raw_i,
    input logic                       sat_i,
    input fa_ecc_event_t              cor_event_i,
    input fa_ecc_event_t              unc_event_i,
    input logic                       dut_c4_valid_i,
    input fa_cnt_op_e                 dut_c4_op_i,
    input logic           [RuleW-1:0] dut_c4_rule_i,
    input fa_cnt_pair_t               dut_c4_stored_i,
    input fa_cnt_word_t               dut_c4_word_i
);

  // A read returns the shadow pair and status three cycles after C1
  property ReadReturnsShadowP;
    fa_cnt_pair_t expected
    ;
    fa_ecc_status_e expected_status;
    @(posedge clk_i) disable iff (!rst_ni)
    (c1_valid_i && c1_op_i inside {CNT_READ, CNT_READ_CLEAR, CNT_RAW_READ},
    expected = c1_seen_i
    ,
    expected_status = c1_status_i
    ) |-> ##3 (rd_valid_i && rdata_i == expected && status_i == expected_status);
  endproperty

  property RawReadReturnsBitsP;
    fa_cnt_word_t expected;
    @(posedge clk_i) disable iff (!rst_ni) (c1_valid_i && c1_op_i == CNT_RAW_READ,
    expected = c1_word_i
    ) |-> ##3 raw_i == expected;
  endproperty

  property EventsMatchP;
    logic expected_cor
    ;
    logic expected_unc;
    @(posedge clk_i) disable iff (!rst_ni) (c1_valid_i,
    expected_cor = c1_cor_i
    ,
    expected_unc = c1_unc_i
    ) |-> ##3 (cor_event_i.valid == expected_cor && unc_event_i.valid == expected_unc &&
               (!expected_cor || cor_event_i.addr == SlotAddrW'(tracked_i)) &&
               (!expected_unc || unc_event_i.addr == SlotAddrW'(tracked_i)));
  endproperty

  property SaturationPulseP;
    logic expected;
    @(posedge clk_i) disable iff (!rst_ni) (c1_valid_i && c1_op_i == CNT_HIT,
    expected = c1_sat_i
    ) |-> ##3 sat_i == expected;
  endproperty

  // Note each recorded error of the tracked pair until a write replaces the word
  logic tracked_c4;
  logic tracked_event;
  logic recorded_q;

  assign tracked_c4 = dut_c4_valid_i && dut_c4_rule_i == tracked_i;
  assign tracked_event = tracked_c4 && (cor_event_i.valid || unc_event_i.valid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recorded_q <= 1'b0;
    end else if (tracked_c4 && dut_c4_op_i == CNT_WRITE) begin
      recorded_q <= 1'b0;
    end else if (tracked_event) begin
      recorded_q <= 1'b1;
    end
  end

  ReadReturnsShadow :
  assert property (ReadReturnsShadowP)
  else $error("ReadReturnsShadow failed");
  RawReadReturnsBits :
  assert property (RawReadReturnsBitsP)
  else $error("RawReadReturnsBits failed");
  EventsMatch :
  assert property (EventsMatchP)
  else $error("EventsMatch failed");
  SaturationPulse :
  assert property (SaturationPulseP)
  else $error("SaturationPulse failed");
  ErrorRecordedOnce :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(recorded_q && tracked_event))
  else $error("ErrorRecordedOnce failed");
  PairLeftInC4 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      c4_valid_i |-> dut_c4_stored_i == c4_after_pair_i && dut_c4_word_i == c4_after_i)
  else $error("PairLeftInC4 failed");

endmodule
