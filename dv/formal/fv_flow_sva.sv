// Key flow properties for the simulator

module fv_flow_sva
  import fa_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       enable_i,
    input logic       key_fire_i,
    input logic       key_ready_i,
    input logic [5:0] in_flight_i,
    input logic       ready_always_i,
    input logic       op_valid_i,
    input logic       op_ready_i,
    input logic       scrub_valid_i,
    input logic       scrub_ready_i,
    input logic [1:0] s1_kind_i,
    input logic       tracked_fire_i,
    input logic       tracked_live_i,
    input logic [5:0] ahead_i,
    input logic       result_valid_i,
    input logic       pop_i,
    input logic       head_tag_i
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // Credits and the key port
  CreditsNeverExceeded :
  assert property (key_ready_i |-> in_flight_i < 6'(ResultFifoDepth))
  else $error("CreditsNeverExceeded failed");
  ReadyFollowsCredits :
  assert property (rst_ni && enable_i && !key_fire_i ##1 in_flight_i < 6'(ResultFifoDepth) |-> key_ready_i)
  else $error("ReadyFollowsCredits failed");
  ReadyDropsWhenDisabled :
  assert property (!enable_i |=> !key_ready_i)
  else $error("ReadyDropsWhenDisabled failed");
  NoCreditWaitAtFullRate :
  assert property (ready_always_i |-> in_flight_i <= 6'(Latency))
  else $error("NoCreditWaitAtFullRate failed");

  // Order of S1 and the guard slot
  KeyTakesS1 :
  assert property (key_fire_i |=> s1_kind_i == SLOT_IS_KEY && !op_ready_i && !scrub_ready_i)
  else $error("KeyTakesS1 failed");
  OpBeforeScrub :
  assert property (!key_fire_i ##1 op_valid_i |-> op_ready_i && !scrub_ready_i &&
                   s1_kind_i == SLOT_IS_OP)
  else $error("OpBeforeScrub failed");
  ScrubInIdleSlot :
  assert property (!key_fire_i ##1 (scrub_valid_i && !op_valid_i) |-> scrub_ready_i)
  else $error("ScrubInIdleSlot failed");
  GuardSlot :
  assert property ((op_valid_i && !op_ready_i) [* GuardWait - 1] ##0 key_fire_i |=>
                   !key_ready_i ##1 (op_ready_i || !op_valid_i))
  else $error("GuardSlot failed");
  OpWaitBound :
  assert property (not (op_valid_i && !op_ready_i) [* GuardWait + 1])
  else $error("OpWaitBound failed");

  // Order and latency of the tracked key
  PopInOrder :
  assert property (pop_i |-> head_tag_i == (tracked_live_i && ahead_i == '0))
  else $error("PopInOrder failed");
  NoEarlyResult :
  assert property (tracked_fire_i |=> !(result_valid_i && head_tag_i) [* Latency - 1])
  else $error("NoEarlyResult failed");
  ResultAtLatency :
  assert property (tracked_fire_i ##Latency ahead_i == '0 |-> result_valid_i && head_tag_i)
  else $error("ResultAtLatency failed");
  ResultHeld :
  assert property (result_valid_i && head_tag_i && !pop_i |=> result_valid_i && head_tag_i)
  else $error("ResultHeld failed");

endmodule

bind fv_flow fv_flow_sva u_sva (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .enable_i      (enable_i),
    .key_fire_i    (key_fire),
    .key_ready_i   (key_ready),
    .in_flight_i   (in_flight_q),
    .ready_always_i(ready_always_q),
    .op_valid_i    (op_valid_i),
    .op_ready_i    (op_ready),
    .scrub_valid_i (scrub_valid_i),
    .scrub_ready_i (scrub_ready),
    .s1_kind_i     (s1_kind),
    .tracked_fire_i(tracked_fire),
    .tracked_live_i(tracked_live_q),
    .ahead_i       (ahead_q),
    .result_valid_i(result_valid),
    .pop_i         (pop),
    .head_tag_i    (head_tag)
);
