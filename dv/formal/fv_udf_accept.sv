// Placement enable of the chunk extraction

module fv_udf_accept
  import fa_pkg::*;
(
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input logic                                    key_valid_i,
    input logic                                    key_ready_i,
    input fa_profile_e                             key_profile_i,
    input logic        [UdfWindowLenW-1:0]         key_window_len_i,
    input logic        [   UdfOffsetW-1:0]         key_l4_offset_i,
    input logic                                    key_l4_valid_i,
    input logic        [UdfWindowBytes-1:0][7:0]   key_window_i,
    input logic                                    write_i,
    input fa_profile_e                             write_profile_i,
    input logic                                    write_chunk_i,
    input fa_udf_cfg_t                             cfg_i
);

  logic                                    started_q;
  logic                                    s1_key_q;
  logic [UdfWindowBytes-1:0][7:0]          s1_window_q;
  logic [UdfChunks-1:0]                    gold_present;
  logic [UdfChunks-1:0][UdfChunkW-1:0]     gold_chunk;
  fa_udf_cfg_set_t                         gold_cfg;
  logic [UdfChunks-1:0]                    gate_present;
  logic [UdfChunks-1:0][UdfChunkW-1:0]     gate_chunk;
  fa_udf_cfg_set_t                         gate_cfg;

  // Start in reset, then leave it for good
  initial started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Give S1 to the key accepted in the previous cycle, as the slot arbiter does (SlotGrantOrder
  // of the key flow proof)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_key_q <= 1'b0;
    end else begin
      s1_key_q <= key_valid_i && key_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (key_valid_i && key_ready_i) begin
      s1_window_q <= key_window_i;
    end
  end

  // Place the chunks at the handshake, as the front end does
  fa_udf_extract u_gold (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .write_i         (write_i),
      .write_profile_i (write_profile_i),
      .write_chunk_i   (write_chunk_i),
      .cfg_i           (cfg_i),
      .key_accept_i    (key_valid_i && key_ready_i),
      .key_profile_i   (key_profile_i),
      .key_window_len_i(key_window_len_i),
      .key_l4_offset_i (key_l4_offset_i),
      .key_l4_valid_i  (key_l4_valid_i),
      .s1_key_valid_i  (s1_key_q),
      .s1_window_i     (s1_window_q),
      .present_o       (gold_present),
      .chunk_o         (gold_chunk),
      .cfg_o           (gold_cfg)
  );

  // Place them whenever the port is valid or ready, the enable of the mutant
  fa_udf_extract u_gate (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .write_i         (write_i),
      .write_profile_i (write_profile_i),
      .write_chunk_i   (write_chunk_i),
      .cfg_i           (cfg_i),
      .key_accept_i    (key_valid_i || key_ready_i),
      .key_profile_i   (key_profile_i),
      .key_window_len_i(key_window_len_i),
      .key_l4_offset_i (key_l4_offset_i),
      .key_l4_valid_i  (key_l4_valid_i),
      .s1_key_valid_i  (s1_key_q),
      .s1_window_i     (s1_window_q),
      .present_o       (gate_present),
      .chunk_o         (gate_chunk),
      .cfg_o           (gate_cfg)
  );

  // Constrain the reset and the configuration writes
  EnvReset :
  assume property (@(posedge clk_i) rst_ni == started_q);
  WriteNamesProfile :
  assume property (@(posedge clk_i) !write_i || write_profile_i != PROFILE_RESERVED);

  // Check that S1 reads the same chunks and the registers read the same configuration
  SameConfig :
  assert property (@(posedge clk_i) !rst_ni || gold_cfg == gate_cfg);
  SameChunks :
  assert property (@(posedge clk_i)
      !(rst_ni && s1_key_q) || (gold_present == gate_present && gold_chunk == gate_chunk));

endmodule
