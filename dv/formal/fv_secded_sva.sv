// SECDED code properties for the simulator

module fv_secded_sva
  import fa_pkg::*;
#(
    parameter int unsigned DataW  = SlotDataW,
    parameter int unsigned CheckW = SlotCheckW
) (
    input logic                        clk_i,
    input logic           [       1:0] flips_i,
    input logic           [ DataW-1:0] data_i,
    input logic           [CheckW-1:0] check_i,
    input logic           [CheckW-1:0] column_check_i,
    input logic           [CheckW-1:0] function_check_i,
    input logic           [CheckW-1:0] syndrome_i,
    input logic           [CheckW-1:0] flip_syndrome_i,
    input logic           [ DataW-1:0] read_data_i,
    input logic           [ DataW-1:0] data_out_i,
    input fa_ecc_status_e              status_i
);

  default clocking cb @(posedge clk_i);
  endclocking

  // Check the encoders
  EncoderMatchesColumns :
  assert property (check_i == column_check_i)
  else $error("EncoderMatchesColumns failed");
  FunctionMatchesEncoder :
  assert property (function_check_i == check_i)
  else $error("FunctionMatchesEncoder failed");
  SyndromeOfFlips :
  assert property (syndrome_i == flip_syndrome_i)
  else $error("SyndromeOfFlips failed");

  // Check the decoder
  CleanPasses :
  assert property (flips_i == 2'd0 |-> status_i == ECC_CLEAN && data_out_i == data_i)
  else $error("CleanPasses failed");
  SingleCorrected :
  assert property (flips_i == 2'd1 |-> status_i == ECC_CORRECTED && data_out_i == data_i)
  else $error("SingleCorrected failed");
  DoubleDetected :
  assert property (flips_i == 2'd2 |-> status_i == ECC_UNCORRECTABLE && data_out_i == read_data_i)
  else $error("DoubleDetected failed");

endmodule

bind fv_secded fv_secded_sva #(
    .DataW (DataW),
    .CheckW(CheckW)
) u_sva (
    .clk_i           (clk_i),
    .flips_i         (flips_i),
    .data_i          (data_i),
    .check_i         (check),
    .column_check_i  (column_check),
    .function_check_i(function_check),
    .syndrome_i      (syndrome),
    .flip_syndrome_i (flip_syndrome),
    .read_data_i     (read_data),
    .data_out_i      (data_out),
    .status_i        (status)
);
