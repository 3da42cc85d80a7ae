// Bank write properties of the relocation proofs for the simulator

module fv_write_sva (
    input logic clk_i,
    input logic rst_ni,
    input logic write_accept_i,
    input logic verify_i,
    input logic in_partition_i,
    input logic abstract_zero_i,
    input logic written_before_i,
    input logic kept_ok_i,
    input logic make_ok_i,
    input logic single_ok_i,
    input logic break_ok_i,
    input logic resident_kept_i
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni); WriteInPartition :
  assert property (write_accept_i |-> in_partition_i)
  else $error("WriteInPartition failed");
  AbstractBitsZero :
  assert property (write_accept_i |-> abstract_zero_i)
  else $error("AbstractBitsZero failed");
  BucketOncePerPath :
  assert property (write_accept_i |-> !written_before_i)
  else $error("BucketOncePerPath failed");
  UntouchedSlotsKept :
  assert property (write_accept_i |-> kept_ok_i)
  else $error("UntouchedSlotsKept failed");
  CopyWrittenWhole :
  assert property (write_accept_i |-> make_ok_i)
  else $error("CopyWrittenWhole failed");
  SingleChangeOnly :
  assert property (write_accept_i |-> single_ok_i)
  else $error("SingleChangeOnly failed");
  NoWriteOnVerify :
  assert property (write_accept_i |-> !verify_i)
  else $error("NoWriteOnVerify failed");
  MakeBeforeBreak :
  assert property (write_accept_i |-> break_ok_i)
  else $error("MakeBeforeBreak failed");
  ResidentKept :
  assert property (resident_kept_i)
  else $error("ResidentKept failed");

endmodule
