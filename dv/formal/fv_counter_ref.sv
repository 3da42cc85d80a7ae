// Counter reference for one tracked rule

module fv_counter_ref
  import fa_pkg::*;
#(
    // Take the stored word as known from reset, when the test ties the shadow to the RAM
    parameter bit StartKnown = 1'b0
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          req_valid_i,
    input  fa_cnt_req_t                   req_i,
    input  logic           [CntWordW-1:0] wdata_i,
    input  logic           [   RuleW-1:0] tracked_i,
    // Operation on the tracked rule in C1, with what it must return and record
    output logic                          c1_valid_o,
    output fa_cnt_op_e                    c1_op_o,
    output fa_cnt_pair_t                  c1_seen_o,
    output fa_ecc_status_e                c1_status_o,
    output fa_cnt_word_t                  c1_word_o,
    output logic                          c1_cor_o,
    output logic                          c1_unc_o,
    output logic                          c1_sat_o,
    // The same operation in C4, with all it must leave behind
    output logic                          c4_valid_o,
    output fa_cnt_op_e                    c4_op_o,
    output fa_cnt_pair_t                  c4_seen_o,
    output fa_ecc_status_e                c4_status_o,
    output fa_cnt_word_t                  c4_word_o,
    output fa_cnt_word_t                  c4_after_o,
    output fa_cnt_pair_t                  c4_after_pair_o,
    output fa_ecc_status_e                c4_after_status_o,
    output logic                          c4_cor_o,
    output logic                          c4_unc_o,
    output logic                          c4_sat_o,
    // Shadow word, and whether an operation on the tracked rule is in C2 to C5
    output logic                          known_o,
    output fa_cnt_word_t                  shadow_o,
    output logic                          in_flight_o
);

  localparam int unsigned Depth = 5;

  typedef struct packed {
    logic           tracked;
    logic           valid;
    fa_cnt_op_e     op;
    fa_cnt_pair_t   seen;
    fa_ecc_status_e status;
    fa_cnt_word_t   word;
    fa_cnt_word_t   after;
    fa_cnt_pair_t   after_pair;
    fa_ecc_status_e after_status;
    logic           cor;
    logic           unc;
    logic           sat;
  } entry_t;

  logic                       c1_valid_q;
  fa_cnt_req_t                c1_req_q;
  fa_cnt_word_t               c1_wdata_q;
  logic                       known_q;
  fa_cnt_word_t               shadow_q;
  logic                       cached_q;
  fa_cnt_pair_t               shadow_pair_q;
  fa_ecc_status_e             shadow_status_q;
  entry_t                     entry;
  entry_t         [Depth-1:0] line_q;

  // Check bits from the rows of the specification's tables
  function automatic logic [CntCheckW-1:0][CntPacketDataW-1:0] packet_rows();
    logic [CntCheckW-1:0][CntPacketDataW-1:0] rows;
    for (int j = 0; j < CntCheckW; j++) begin
      for (int i = 0; i < CntPacketDataW; i++) begin
        rows[j][i] = EccCntPacketColumns[i][j];
      end
    end
    return rows;
  endfunction

  function automatic logic [CntCheckW-1:0][CntByteDataW-1:0] byte_rows();
    logic [CntCheckW-1:0][CntByteDataW-1:0] rows;
    for (int j = 0; j < CntCheckW; j++) begin
      for (int i = 0; i < CntByteDataW; i++) begin
        rows[j][i] = EccCntByteColumns[i][j];
      end
    end
    return rows;
  endfunction

  localparam logic [CntCheckW-1:0][CntPacketDataW-1:0] PacketRows = packet_rows();
  localparam logic [CntCheckW-1:0][CntByteDataW-1:0] ByteRows = byte_rows();

  function automatic logic [CntCheckW-1:0] packet_check(logic [CntPacketDataW-1:0] data);
    logic [CntCheckW-1:0] check;
    for (int j = 0; j < CntCheckW; j++) begin
      check[j] = ^(data & PacketRows[j]);
    end
    return check;
  endfunction

  function automatic logic [CntCheckW-1:0] byte_check(logic [CntByteDataW-1:0] data);
    logic [CntCheckW-1:0] check;
    for (int j = 0; j < CntCheckW; j++) begin
      check[j] = ^(data & ByteRows[j]);
    end
    return check;
  endfunction

  function automatic fa_cnt_word_t encode(fa_cnt_pair_t pair);
    fa_cnt_word_t word;
    word.packets     = pair.packets;
    word.sat_packets = pair.sat_packets;
    word.packet_ecc  = packet_check({pair.sat_packets, pair.packets});
    word.bytes       = pair.bytes;
    word.sat_bytes   = pair.sat_bytes;
    word.error       = pair.error;
    word.byte_ecc    = byte_check({pair.error, pair.sat_bytes, pair.bytes});
    return word;
  endfunction

  // Outcome of one word from its syndrome, and the data bit that a data column names
  function automatic fa_ecc_status_e packet_outcome(logic [CntCheckW-1:0] syndrome,
                                                    output logic [CntPacketDataW-1:0] flip);
    logic named;
    flip  = '0;
    named = 1'b0;
    for (int j = 0; j < CntCheckW; j++) begin
      named = named | (syndrome == CntCheckW'(1 << j));
    end
    for (int i = 0; i < CntPacketDataW; i++) begin
      flip[i] = syndrome == EccCntPacketColumns[i];
    end
    named = named | (|flip);
    return (syndrome == '0) ? ECC_CLEAN : (named ? ECC_CORRECTED : ECC_UNCORRECTABLE);
  endfunction

  function automatic fa_ecc_status_e byte_outcome(logic [CntCheckW-1:0] syndrome,
                                                  output logic [CntByteDataW-1:0] flip);
    logic named;
    flip  = '0;
    named = 1'b0;
    for (int j = 0; j < CntCheckW; j++) begin
      named = named | (syndrome == CntCheckW'(1 << j));
    end
    for (int i = 0; i < CntByteDataW; i++) begin
      flip[i] = syndrome == EccCntByteColumns[i];
    end
    named = named | (|flip);
    return (syndrome == '0) ? ECC_CLEAN : (named ? ECC_CORRECTED : ECC_UNCORRECTABLE);
  endfunction

  // Take the request into C1, where the unit decodes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_valid_q <= 1'b0;
      c1_req_q   <= '0;
    end else begin
      c1_valid_q <= req_valid_i && req_i.rule == tracked_i;
      c1_req_q   <= req_i;
    end
  end

  always_ff @(posedge clk_i) begin
    c1_wdata_q <= fa_cnt_word_t'(wdata_i);
  end

  // Decode the stored word, or the word of a raw write
  fa_cnt_word_t                        read_word;
  logic                                raw_write;
  logic           [CntPacketDataW-1:0] packet_flip;
  logic           [  CntByteDataW-1:0] byte_flip;
  fa_ecc_status_e                      packet_status;
  fa_ecc_status_e                      byte_status;
  fa_cnt_pair_t                        decoded;
  fa_ecc_status_e                      decoded_status;

  assign raw_write = c1_req_q.op == CNT_WRITE && c1_req_q.raw;
  assign read_word = raw_write ? c1_wdata_q : shadow_q;

  always_comb begin
    logic [CntPacketDataW-1:0] packet_data;
    logic [  CntByteDataW-1:0] byte_data;
    packet_status = packet_outcome(packet_check({read_word.sat_packets, read_word.packets}) ^
                                   read_word.packet_ecc, packet_flip);
    byte_status = byte_outcome(
      byte_check(
        {read_word.error, read_word.sat_bytes, read_word.bytes}
      ) ^ read_word.byte_ecc,
      byte_flip
    );
    packet_data = {read_word.sat_packets, read_word.packets} ^ packet_flip;
    byte_data = {read_word.error, read_word.sat_bytes, read_word.bytes} ^ byte_flip;
    decoded.sat_packets = packet_data[CounterW];
    decoded.packets = packet_data[CounterW-1:0];
    decoded.error = byte_data[CounterW+1];
    decoded.sat_bytes = byte_data[CounterW];
    decoded.bytes = byte_data[CounterW-1:0];
    decoded_status = (packet_status > byte_status) ? packet_status : byte_status;
  end

  // Take the pair and status that the last operation left, or decode the stored word when no
  // operation has left them yet and for a raw write
  fa_cnt_pair_t   found;
  fa_ecc_status_e found_status;

  assign found = (raw_write || !cached_q) ? decoded : shadow_pair_q;
  assign found_status = (raw_write || !cached_q) ? decoded_status : shadow_status_q;

  // Apply one operation to the shadow word
  always_comb begin
    fa_cnt_pair_t              pair;
    logic         [CounterW:0] packets;
    logic         [CounterW:0] bytes;
    logic                      top_packets;
    logic                      top_bytes;

    pair = found;
    if (c1_req_q.op inside {CNT_HIT, CNT_READ, CNT_READ_CLEAR, CNT_SCRUB} &&
        found_status == ECC_UNCORRECTABLE) begin
      pair.error = 1'b1;
    end
    packets = {1'b0, pair.packets} + 1'b1;
    bytes = {1'b0, pair.bytes} + (CounterW + 1)'(c1_req_q.frame_len);
    top_packets = packets >= (CounterW + 1)'({CounterW{1'b1}});
    top_bytes = bytes >= (CounterW + 1)'({CounterW{1'b1}});

    entry = '0;
    entry.tracked = c1_valid_q;
    entry.valid = c1_valid_q && (known_q || c1_req_q.op inside {CNT_CLEAR, CNT_WRITE});
    entry.op = c1_req_q.op;
    entry.status = found_status;
    entry.word = shadow_q;
    entry.seen = pair;
    entry.after_pair = pair;
    case (c1_req_q.op)
      CNT_HIT: begin
        entry.seen.packets = top_packets ? '1 : packets[CounterW-1:0];
        entry.seen.bytes = top_bytes ? '1 : bytes[CounterW-1:0];
        entry.seen.sat_packets = pair.sat_packets || top_packets;
        entry.seen.sat_bytes = pair.sat_bytes || top_bytes;
        entry.sat = (top_packets && !pair.sat_packets) || (top_bytes && !pair.sat_bytes);
        entry.after_pair = entry.seen;
      end
      CNT_READ_CLEAR, CNT_CLEAR: entry.after_pair = '0;
      CNT_WRITE: begin
        if (!c1_req_q.raw) begin
          entry.after_pair = fa_cnt_pair_t'(c1_wdata_q[$bits(fa_cnt_pair_t)-1:0]);
          entry.status = ECC_CLEAN;
        end
      end
      default: ;
    endcase
    entry.cor = c1_req_q.op inside {CNT_HIT, CNT_READ, CNT_READ_CLEAR, CNT_SCRUB} &&
        found_status == ECC_CORRECTED;
    entry.unc = c1_req_q.op inside {CNT_HIT, CNT_READ, CNT_READ_CLEAR, CNT_SCRUB} &&
        found_status == ECC_UNCORRECTABLE;

    // A raw write stores its bits and a raw read leaves them, every other operation a codeword
    if (raw_write) begin
      entry.after = c1_wdata_q;
      entry.after_status = decoded_status;
    end else if (c1_req_q.op == CNT_RAW_READ) begin
      entry.after = shadow_q;
      entry.after_status = found_status;
    end else begin
      entry.after = encode(entry.after_pair);
      entry.after_status = ECC_CLEAN;
    end
  end

  // Keep the shadow word in stream order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      known_q <= StartKnown;
    end else if (c1_valid_q && c1_req_q.op inside {CNT_CLEAR, CNT_WRITE, CNT_READ_CLEAR}) begin
      known_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cached_q <= 1'b0;
    end else if (c1_valid_q) begin
      cached_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c1_valid_q) begin
      shadow_q        <= entry.after;
      shadow_pair_q   <= entry.after_pair;
      shadow_status_q <= entry.after_status;
    end
  end

  // Carry the expected results from C1 to C4, and one stage further for the RAM lemma
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q <= '0;
    end else begin
      line_q <= {line_q[Depth-2:0], entry};
    end
  end

  assign c1_valid_o = entry.valid;
  assign c1_op_o = entry.op;
  assign c1_seen_o = entry.seen;
  assign c1_status_o = entry.status;
  assign c1_word_o = entry.word;
  assign c1_cor_o = entry.cor;
  assign c1_unc_o = entry.unc;
  assign c1_sat_o = entry.sat;
  assign c4_valid_o = line_q[2].valid;
  assign c4_op_o = line_q[2].op;
  assign c4_seen_o = line_q[2].seen;
  assign c4_status_o = line_q[2].status;
  assign c4_word_o = line_q[2].word;
  assign c4_after_o = line_q[2].after;
  assign c4_after_pair_o = line_q[2].after_pair;
  assign c4_after_status_o = line_q[2].after_status;
  assign c4_cor_o = line_q[2].cor;
  assign c4_unc_o = line_q[2].unc;
  assign c4_sat_o = line_q[2].sat;
  assign known_o = known_q;
  assign shadow_o = shadow_q;
  assign in_flight_o       = line_q[0].tracked || line_q[1].tracked || line_q[2].tracked ||
      line_q[3].tracked;

endmodule
