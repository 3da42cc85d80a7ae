// SECDED code proof

module fv_secded
  import fa_pkg::*;
#(
    parameter int unsigned DataW  = SlotDataW,
    parameter int unsigned CheckW = SlotCheckW,
    parameter int          Row    = -1
) (
    input logic                              clk_i,
    input logic [                 DataW-1:0] data_i,
    input logic [                       1:0] flips_i,
    input logic [$clog2(DataW + CheckW)-1:0] first_i,
    input logic [$clog2(DataW + CheckW)-1:0] second_i
);

  localparam int unsigned WordW = DataW + CheckW;

  logic           [CheckW-1:0] check;
  logic           [CheckW-1:0] column_check;
  logic           [CheckW-1:0] function_check;
  logic           [ WordW-1:0] flip_mask;
  logic           [ WordW-1:0] read_word;
  logic           [ DataW-1:0] read_data;
  logic           [CheckW-1:0] read_check;
  logic           [ DataW-1:0] data_out;
  fa_ecc_status_e              status;
  logic           [CheckW-1:0] read_expected;
  logic           [CheckW-1:0] syndrome;
  logic           [CheckW-1:0] flip_syndrome;

  // Encode the data word
  fa_secded_enc #(
      .DataW (DataW),
      .CheckW(CheckW)
  ) u_enc (
      .data_i (data_i),
      .check_o(check)
  );

  // Flip zero, one or two stored bits
  always_comb begin
    flip_mask = '0;
    if (flips_i != 2'd0) begin
      flip_mask[first_i] = 1'b1;
    end
    if (flips_i == 2'd2) begin
      flip_mask[second_i] = 1'b1;
    end
  end

  assign read_word  = {check, data_i} ^ flip_mask;
  assign read_data  = read_word[DataW-1:0];
  assign read_check = read_word[WordW-1:DataW];

  // Decode the word read
  fa_secded_dec #(
      .DataW (DataW),
      .CheckW(CheckW)
  ) u_dec (
      .data_i  (read_data),
      .check_i (read_check),
      .data_o  (data_out),
      .status_o(status)
  );

  // Recompute the syndrome that the decoder forms
  fa_secded_enc #(
      .DataW (DataW),
      .CheckW(CheckW)
  ) u_read_enc (
      .data_i (read_data),
      .check_o(read_expected)
  );

  assign syndrome = read_expected ^ read_check;

  // Sum the columns of the flipped bits
  function automatic logic [CheckW-1:0] stored_column(int unsigned index);
    if (index < DataW) begin
      return CheckW'(ecc_column(DataW, CheckW, index));
    end
    return CheckW'(1) << (index - DataW);
  endfunction

  always_comb begin
    flip_syndrome = '0;
    for (int unsigned index = 0; index < WordW; index++) begin
      if (flip_mask[index]) begin
        flip_syndrome ^= stored_column(index);
      end
    end
  end

  // Sum the columns of the set data bits
  always_comb begin
    column_check = '0;
    for (int i = 0; i < DataW; i++) begin
      if (data_i[i]) begin
        column_check ^= CheckW'(ecc_column(DataW, CheckW, i));
      end
    end
  end

  // Encode with the package function of the code
  if (DataW == SlotDataW && CheckW == SlotCheckW) begin : g_slot
    assign function_check = ecc_encode_slot(slot_with_data(fa_slot_t'('0), data_i)).ecc;
  end else if (DataW == ActionW && CheckW == ActionCheckW) begin : g_action
    assign function_check = ecc_check_action(fa_action_t'(data_i));
  end else if (DataW == LinkDataW && CheckW == LinkCheckW) begin : g_link
    assign function_check = ecc_check_link(fa_link_t'(data_i));
  end else if (DataW == DirDataW && CheckW == DirCheckW) begin : g_dir
    assign function_check = ecc_check_dir(fa_dir_entry_t'(data_i));
  end else if (DataW == CntPacketDataW && CheckW == CntCheckW) begin : g_packets
    assign function_check = ecc_check_cnt_packets(data_i);
  end else begin : g_bytes
    assign function_check = ecc_check_cnt_bytes(data_i);
  end

  // Constrain the flips to distinct bits of the stored word
  EnvFlips :
  assume property (@(posedge clk_i)
      flips_i != 2'd3 && first_i < WordW && second_i < WordW &&
      (flips_i != 2'd2 || first_i != second_i));

  // Check one row of each sum per job. One row of the 302-bit code takes the solver a few
  // seconds, and all ten rows together had not finished after 7 minutes.
  if (Row >= 0) begin : g_row
    SyndromeOfFlips :
    assert property (@(posedge clk_i) syndrome[Row] == flip_syndrome[Row]);
    EncoderMatchesColumns :
    assert property (@(posedge clk_i) check[Row] == column_check[Row]);
    FunctionMatchesEncoder :
    assert property (@(posedge clk_i) function_check[Row] == check[Row]);
  end else begin : g_decoder
    // Take the proved syndrome rows as given. The proof script cuts the recomputed check bits
    // of the decoder, which this wrapper shares, so the solver meets no data sum.
    SyndromeOfFlips :
    assume property (@(posedge clk_i) syndrome == flip_syndrome);

    // Check the decoder
    CleanPasses :
    assert property (@(posedge clk_i) flips_i != 2'd0 || (status == ECC_CLEAN && data_out == data_i));
    SingleCorrected :
    assert property (@(posedge clk_i)
      flips_i != 2'd1 || (status == ECC_CORRECTED && data_out == data_i));
    DoubleDetected :
    assert property (@(posedge clk_i)
      flips_i != 2'd2 || (status == ECC_UNCORRECTABLE && data_out == read_data));
  end

  // Reach every kind of word
  cover property (@(posedge clk_i) flips_i == 2'd0 && data_i != '0);
  cover property (@(posedge clk_i) flips_i == 2'd1 && first_i < DataW);
  cover property (@(posedge clk_i) flips_i == 2'd1 && first_i >= DataW);
  cover property (@(posedge clk_i) flips_i == 2'd2 && first_i < DataW && second_i < DataW);
  cover property (@(posedge clk_i) flips_i == 2'd2 && first_i < DataW && second_i >= DataW);
  cover property (@(posedge clk_i) flips_i == 2'd2 && first_i >= DataW && second_i >= DataW);

endmodule
