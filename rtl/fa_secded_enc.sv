// SECDED encoder

`include "fa_assert.svh"

module fa_secded_enc
  import fa_pkg::*;
#(
    parameter int unsigned DataW  = SlotDataW,
    parameter int unsigned CheckW = SlotCheckW
) (
    input  logic [ DataW-1:0] data_i,
    output logic [CheckW-1:0] check_o
);

  // Data bits that feed each check bit
  function automatic logic [CheckW-1:0][DataW-1:0] row_masks();
    logic [CheckW-1:0][DataW-1:0] masks;
    logic [EccMaxCheckW-1:0] column;
    masks = '0;
    for (int i = 0; i < DataW; i++) begin
      column = ecc_column(DataW, CheckW, i);
      for (int j = 0; j < CheckW; j++) begin
        masks[j][i] = column[j];
      end
    end
    return masks;
  endfunction

  localparam logic [CheckW-1:0][DataW-1:0] RowMasks = row_masks();

  if (!ecc_code_known(DataW, CheckW)) begin : g_unknown_code
    $fatal(1, "fa_secded_enc: no check matrix for %0d data bits and %0d check bits", DataW, CheckW);
  end

  // Reduce each row
  for (genvar j = 0; j < CheckW; j++) begin : g_check
    assign check_o[j] = ^(data_i & RowMasks[j]);
  end

  // Every column has odd weight, so a codeword has even overall parity.
  `FA_ASSERT_COMB(EvenCodewordA, $isunknown(data_i) || (^check_o == ^data_i))

endmodule
