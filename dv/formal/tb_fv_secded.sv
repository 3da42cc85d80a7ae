// SECDED code properties in simulation

module tb_fv_secded;
  import fa_pkg::*;

  localparam int unsigned NumCodes = 6;
  localparam int unsigned DataWidths[NumCodes] = '{
      SlotDataW,
      ActionW,
      LinkDataW,
      DirDataW,
      CntPacketDataW,
      CntByteDataW
  };
  localparam int unsigned CheckWidths[NumCodes] = '{
      SlotCheckW,
      ActionCheckW,
      LinkCheckW,
      DirCheckW,
      CntCheckW,
      CntCheckW
  };
  localparam int unsigned MaxWordW = SlotDataW + SlotCheckW;
  localparam int unsigned CleanWords = 2000;

  logic                        clk;
  logic        [SlotDataW-1:0] data;
  logic        [          1:0] flips;
  int unsigned                 first;
  int unsigned                 second;
  int unsigned                 cycles;
  int unsigned                 clean_seen [NumCodes];
  int unsigned                 single_seen[NumCodes];
  int unsigned                 double_seen[NumCodes];

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Apply the shared flips to each code, where they fall inside its word
  for (genvar c = 0; c < NumCodes; c++) begin : g_code
    localparam int unsigned DataW = DataWidths[c];
    localparam int unsigned CheckW = CheckWidths[c];
    localparam int unsigned WordW = DataW + CheckW;
    localparam int unsigned PosW = $clog2(WordW);

    logic [     1:0] code_flips;
    logic [PosW-1:0] code_first;
    logic [PosW-1:0] code_second;

    always_comb begin
      code_flips = 2'd0;
      if (flips == 2'd1 && first < WordW) begin
        code_flips = 2'd1;
      end else if (flips == 2'd2 && second < WordW) begin
        code_flips = 2'd2;
      end
      code_first  = (code_flips != 2'd0) ? PosW'(first) : '0;
      code_second = (code_flips == 2'd2) ? PosW'(second) : '0;
    end

    fv_secded #(
        .DataW (DataW),
        .CheckW(CheckW)
    ) u_fv (
        .clk_i   (clk),
        .data_i  (data[DataW-1:0]),
        .flips_i (code_flips),
        .first_i (code_first),
        .second_i(code_second)
    );

    always @(posedge clk) begin
      case (code_flips)
        2'd0: clean_seen[c] <= clean_seen[c] + 1;
        2'd1: single_seen[c] <= single_seen[c] + 1;
        default: double_seen[c] <= double_seen[c] + 1;
      endcase
    end
  end

  // Draw a data word
  task automatic new_data();
    for (int unsigned bit_index = 0; bit_index < SlotDataW; bit_index += 32) begin
      data = (data << 32) | SlotDataW'($urandom());
    end
  endtask

  task automatic apply(input logic [1:0] count, input int unsigned a, input int unsigned b);
    @(negedge clk);
    new_data();
    flips  = count;
    first  = a;
    second = b;
    cycles++;
  endtask

  // Run clean words, every single flip and every double flip
  initial begin
    int unsigned failed;
    data   = '0;
    flips  = 2'd0;
    first  = 0;
    second = 0;
    cycles = 0;
    for (int c = 0; c < NumCodes; c++) begin
      clean_seen[c]  = 0;
      single_seen[c] = 0;
      double_seen[c] = 0;
    end

    $display("tb_fv_secded: %0d clean words", CleanWords);
    for (int unsigned n = 0; n < CleanWords; n++) begin
      apply(2'd0, 0, 0);
    end

    $display("tb_fv_secded: every single flip of %0d stored bits", MaxWordW);
    for (int unsigned a = 0; a < MaxWordW; a++) begin
      apply(2'd1, a, 0);
    end

    $display("tb_fv_secded: every double flip");
    for (int unsigned b = 1; b < MaxWordW; b++) begin
      for (int unsigned a = 0; a < b; a++) begin
        apply(2'd2, a, b);
      end
      if (b % 64 == 0) begin
        $display("tb_fv_secded: doubles up to bit %0d", b);
      end
    end
    apply(2'd0, 0, 0);
    @(negedge clk);
    @(negedge clk);

    // Check that every code met each of its flips once
    failed = 0;
    for (int c = 0; c < NumCodes; c++) begin
      int unsigned word_width;
      word_width = DataWidths[c] + CheckWidths[c];
      $display("tb_fv_secded: code (%0d, %0d): %0d clean, %0d single, %0d double", DataWidths[c],
               CheckWidths[c], clean_seen[c], single_seen[c], double_seen[c]);
      if (single_seen[c] != word_width || double_seen[c] != word_width * (word_width - 1) / 2) begin
        $error("tb_fv_secded: code (%0d, %0d) missed flips", DataWidths[c], CheckWidths[c]);
        failed++;
      end
    end
    if (failed == 0) begin
      $display("END cycles %0d, codes %0d, every single and double flip of each code", cycles,
               NumCodes);
    end
    $finish;
  end

endmodule
