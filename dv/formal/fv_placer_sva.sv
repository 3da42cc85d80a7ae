// Slot placer properties for the simulator

module fv_placer_sva (
    input logic clk_i,
    input logic rst_ni,
    input logic write_accept_i,
    input logic in_partition_i,
    input logic abstract_zero_i,
    input logic kept_ok_i,
    input logic break_ok_i,
    input logic make_ok_i,
    input logic single_ok_i,
    input logic written_before_i,
    input logic verify_i,
    input logic tracked_i,
    input logic tracked_present_i,
    input logic search_found_i,
    input logic moves_to_alt_i,
    input logic pairs_even_i
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni); WriteInPartition :
  assert property (write_accept_i |-> in_partition_i)
  else $error("WriteInPartition failed");
  AbstractBitsZero :
  assert property (write_accept_i |-> abstract_zero_i)
  else $error("AbstractBitsZero failed");
  UntouchedSlotsKept :
  assert property (write_accept_i |-> kept_ok_i)
  else $error("UntouchedSlotsKept failed");
  MakeBeforeBreak :
  assert property (write_accept_i |-> break_ok_i)
  else $error("MakeBeforeBreak failed");
  CopyWrittenWhole :
  assert property (write_accept_i |-> make_ok_i)
  else $error("CopyWrittenWhole failed");
  SingleChangeOnly :
  assert property (write_accept_i |-> single_ok_i)
  else $error("SingleChangeOnly failed");
  BucketOncePerPath :
  assert property (write_accept_i |-> !written_before_i)
  else $error("BucketOncePerPath failed");
  NoWriteOnVerify :
  assert property (write_accept_i |-> !verify_i)
  else $error("NoWriteOnVerify failed");
  ResidentKept :
  assert property (tracked_i |-> tracked_present_i)
  else $error("ResidentKept failed");
  MoveToNamedAlt :
  assert property (search_found_i |-> moves_to_alt_i)
  else $error("MoveToNamedAlt failed");
  PairMoveEven :
  assert property (search_found_i |-> pairs_even_i)
  else $error("PairMoveEven failed");

endmodule

bind fv_placer fv_placer_sva u_sva (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .write_accept_i   (write_accept),
    .in_partition_i   (in_partition),
    .abstract_zero_i  (abstract_zero),
    .kept_ok_i        (kept_ok),
    .break_ok_i       (break_ok),
    .make_ok_i        (make_ok),
    .single_ok_i      (single_ok),
    .written_before_i (written_before),
    .verify_i         (cur_op_q == fa_pkg::PLACE_VERIFY),
    .tracked_i        (tracked_q),
    .tracked_present_i(tracked_present),
    .search_found_i   (search_found),
    .moves_to_alt_i   (moves_to_alt),
    .pairs_even_i     (pairs_even)
);
