// SECDED decoder

`include "fa_assert.svh"

module fa_secded_dec
  import fa_pkg::*;
#(
    parameter int unsigned DataW  = SlotDataW,
    parameter int unsigned CheckW = SlotCheckW
) (
    input  logic           [ DataW-1:0] data_i,
    input  logic           [CheckW-1:0] check_i,
    output logic           [ DataW-1:0] data_o,
    output fa_ecc_status_e              status_o
);

  // Check matrix columns of the code
  function automatic logic [DataW-1:0][CheckW-1:0] code_columns();
    logic [DataW-1:0][CheckW-1:0] columns;
    for (int i = 0; i < DataW; i++) begin
      columns[i] = CheckW'(ecc_column(DataW, CheckW, i));
    end
    return columns;
  endfunction

  localparam logic [DataW-1:0][CheckW-1:0] Columns = code_columns();

  logic [CheckW-1:0] expected;
  logic [CheckW-1:0] syndrome;
  logic [ DataW-1:0] flip;
  logic [CheckW-1:0] unit_hit;
  logic              check_flipped;
  logic              data_flipped;

  if (!ecc_code_known(DataW, CheckW)) begin : g_unknown_code
    $fatal(1, "fa_secded_dec: no check matrix for %0d data bits and %0d check bits", DataW, CheckW);
  end

  // Recompute the check bits
  fa_secded_enc #(
      .DataW (DataW),
      .CheckW(CheckW)
  ) u_enc (
      .data_i (data_i),
      .check_o(expected)
  );

  assign syndrome = expected ^ check_i;

  // Flip the data bit that the syndrome names
  for (genvar i = 0; i < DataW; i++) begin : g_flip
    assign flip[i] = (syndrome == Columns[i]);
  end

  assign data_o = data_i ^ flip;

  // Classify the word
  assign data_flipped = |flip;

  for (genvar j = 0; j < CheckW; j++) begin : g_unit
    assign unit_hit[j] = (syndrome == CheckW'(1 << j));
  end

  assign check_flipped = |unit_hit;

  always_comb begin
    if (syndrome == '0) begin
      status_o = ECC_CLEAN;
    end else if (data_flipped || check_flipped) begin
      status_o = ECC_CORRECTED;
    end else begin
      status_o = ECC_UNCORRECTABLE;
    end
  end

  `FA_ASSERT_COMB(StatusKnownA, $isunknown({data_i, check_i}) || !$isunknown({data_o, status_o}))
  `FA_ASSERT_COMB(StatusLegalA, $isunknown(status_o) || status_o != 2'd3)
  `FA_ASSERT_COMB(DataKeptA, $isunknown({data_i, check_i}) || data_flipped || (data_o == data_i))
  `FA_ASSERT_COMB(OneFlipA, $isunknown({data_i, check_i}) || $onehot0(flip))
  `FA_ASSERT_COMB(EvenSyndromeFailsA, $isunknown({data_i, check_i})
                  || ^syndrome || syndrome == '0 || status_o == ECC_UNCORRECTABLE)

endmodule
