// Counter properties for the simulator

module fv_counter_sva
  import fa_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic          [RuleW-1:0] tracked_i,
    input logic                      c1_valid_i,
    input fa_cnt_op_e                c1_op_i,
    input fa_cnt_pair_t              c1_seen_i,
    input logic                      c1_parity_i,
    input logic                      c1_sat_i,
    input logic                      c4_valid_i,
    input fa_cnt_pair_t              c4_after_i,
    input logic                      c4_bad_after_i,
    input logic                      rd_valid_i,
    input fa_cnt_pair_t              rdata_i,
    input logic                      sat_i,
    input fa_par_event_t             par_event_i,
    input fa_cnt_pair_t              dut_c4_stored_i,
    input logic                      dut_c4_flip_i
);

  // A read returns the shadow pair three cycles after C1
  property ReadReturnsShadowP;
    fa_cnt_pair_t expected;
    @(posedge clk_i) disable iff (!rst_ni) (c1_valid_i && c1_op_i inside {CNT_READ, CNT_READ_CLEAR},
    expected = c1_seen_i
    ) |-> ##3 (rd_valid_i && rdata_i == expected);
  endproperty

  property ParityEventMatchesP;
    logic expected;
    @(posedge clk_i) disable iff (!rst_ni)
    (c1_valid_i && c1_op_i inside {CNT_HIT, CNT_READ, CNT_READ_CLEAR},
    expected = c1_parity_i
    ) |-> ##3 (par_event_i.valid == expected &&
               (!expected || par_event_i.addr == SlotAddrW'(tracked_i)));
  endproperty

  property SaturationPulseP;
    logic expected;
    @(posedge clk_i) disable iff (!rst_ni) (c1_valid_i && c1_op_i == CNT_HIT,
    expected = c1_sat_i
    ) |-> ##3 sat_i == expected;
  endproperty

  ReadReturnsShadow :
  assert property (ReadReturnsShadowP)
  else $error("ReadReturnsShadow failed");
  ParityEventMatches :
  assert property (ParityEventMatchesP)
  else $error("ParityEventMatches failed");
  SaturationPulse :
  assert property (SaturationPulseP)
  else $error("SaturationPulse failed");
  PairLeftInC4 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      c4_valid_i |-> dut_c4_stored_i == c4_after_i && dut_c4_flip_i == c4_bad_after_i)
  else $error("PairLeftInC4 failed");

endmodule
