// Slot placer properties for the simulator

module fv_placer_sva (
    input logic clk_i,
    input logic rst_ni,
    input logic search_found_i,
    input logic moves_to_alt_i,
    input logic pairs_even_i
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni); MoveToNamedAlt :
  assert property (search_found_i |-> moves_to_alt_i)
  else $error("MoveToNamedAlt failed");
  PairMoveEven :
  assert property (search_found_i |-> pairs_even_i)
  else $error("PairMoveEven failed");

endmodule

bind fv_placer fv_write_sva u_write_sva (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .write_accept_i  (write_accept),
    .verify_i        (cur_op_q == fa_pkg::PLACE_VERIFY),
    .in_partition_i  (in_partition),
    .abstract_zero_i (abstract_zero),
    .written_before_i(written_before),
    .kept_ok_i       (kept_ok),
    .make_ok_i       (make_ok),
    .single_ok_i     (single_ok),
    .break_ok_i      (break_ok),
    .resident_kept_i (!tracked_q || tracked_present)
);

bind fv_placer fv_placer_sva u_sva (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .search_found_i(search_found),
    .moves_to_alt_i(moves_to_alt),
    .pairs_even_i  (pairs_even)
);
