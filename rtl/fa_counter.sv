// Counter unit

`include "fa_assert.svh"

module fa_counter
  import fa_pkg::*;
#(
    parameter int unsigned NumPairs = NumRules
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          req_valid_i,
    input  fa_cnt_req_t                   req_i,
    input  logic           [CntWordW-1:0] wdata_i,
    output logic                          rd_valid_o,
    output fa_cnt_pair_t                  rdata_o,
    output fa_ecc_status_e                status_o,
    output fa_cnt_word_t                  raw_o,
    output logic                          sat_o,
    output fa_ecc_event_t                 cor_event_o,
    output fa_ecc_event_t                 unc_event_o
);

  localparam int unsigned HalfW = CounterW / 2;
  localparam int unsigned PairW = $bits(fa_cnt_pair_t);
  localparam int unsigned WordW = CntWordW;
  localparam int unsigned NumRamBanks = 8;
  localparam int unsigned RamBankW = $clog2(NumRamBanks);
  localparam int unsigned PairIdxW = $clog2(NumPairs);
  localparam int unsigned RamBankDepth = NumPairs / NumRamBanks;
  localparam int unsigned RamAddrW = PairIdxW - RamBankW;
  localparam int unsigned PacketWordW = CntCheckW + 1 + CounterW;

  typedef logic [HalfW-1:0] half_t;

  typedef struct packed {
    logic sat_packets;
    logic sat_bytes;
    logic error;
  } flags_t;

  // A reduced unit keeps whole banks and the full rule port
  localparam bit SizeOk = NumPairs <= NumRules && NumPairs >= 2 * NumRamBanks &&
      (NumPairs & (NumPairs - 1)) == 0;

  if (!SizeOk) begin : g_bad_size
    $error(
        "fa_counter: NumPairs must be a power of two from %0d to %0d", 2 * NumRamBanks, NumRules
    );
  end

  function automatic logic uses_old(fa_cnt_op_e op);
    return op inside {CNT_HIT, CNT_READ, CNT_READ_CLEAR, CNT_SCRUB, CNT_RAW_READ};
  endfunction

  // Operations that record the decoder outcome and write the pair back re-encoded
  function automatic logic records(fa_cnt_op_e op);
    return op inside {CNT_HIT, CNT_READ, CNT_READ_CLEAR, CNT_SCRUB};
  endfunction

  // Status of the word an operation leaves stored, as the operations behind it see it
  // A raw write keeps its own bits and a raw read those it found, so the status stays with them.
  function automatic fa_ecc_status_e left_status(fa_cnt_op_e op, fa_ecc_status_e status);
    return records(op) ? ECC_CLEAN : status;
  endfunction

  // Rules that share the low index bits share a pair in a reduced unit
  function automatic logic same_pair(logic [RuleW-1:0] first, logic [RuleW-1:0] second);
    logic [RuleW-1:0] index_bits;
    index_bits = RuleW'((33'd1 << PairIdxW) - 1);
    return ((first ^ second) & index_bits) == '0;
  endfunction

  // Stage registers
  // The bits registers hold the stored word of a raw write or a raw read, which these two
  // write back as found.
  logic                             c1_valid_q;
  fa_cnt_req_t                      c1_req_q;
  fa_cnt_word_t                     c1_wdata_q;

  logic                             c2_valid_q;
  fa_cnt_req_t                      c2_req_q;
  fa_cnt_pair_t                     c2_old_q;
  fa_ecc_status_e                   c2_status_q;
  logic                             c2_kept_q;
  fa_cnt_word_t                     c2_bits_q;
  logic                             c2_from_ram_q;
  logic                             c2_hit_q;
  logic                             c2_same1_q;
  logic                             c2_same2_q;
  logic                             c2_packets_from_c4_q;
  logic                             c2_bytes_kept_q;

  logic                             c3_valid_q;
  fa_cnt_op_e                       c3_op_q;
  logic           [      RuleW-1:0] c3_rule_q;
  half_t                            c3_lo_packets_q;
  half_t                            c3_lo_bytes_q;
  logic                             c3_carry_packets_q;
  logic                             c3_carry_bytes_q;
  half_t                            c3_hi_packets_q;
  half_t                            c3_hi_bytes_q;
  flags_t                           c3_flags_q;
  fa_ecc_status_e                   c3_status_q;
  logic                             c3_keeps_q;
  fa_cnt_word_t                     c3_bits_q;
  logic                             c3_forwarded_q;
  logic                             c3_unc_q;
  logic                             c3_zero_q;
  logic                             c3_same1_q;

  logic                             c4_valid_q;
  fa_cnt_op_e                       c4_op_q;
  logic           [      RuleW-1:0] c4_rule_q;
  fa_cnt_pair_t                     c4_seen_q;
  fa_ecc_status_e                   c4_status_q;
  logic                             c4_keeps_q;
  fa_cnt_word_t                     c4_bits_q;
  logic                             c4_forwarded_q;
  logic                             c4_zero_q;
  logic                             c4_ones_packets_q;
  logic                             c4_ones_bytes_q;
  logic                             c4_sat_q;
  fa_cnt_pair_t                     c4_stored;
  fa_cnt_word_t                     c4_word;

  logic                             c5_valid_q;
  logic           [      RuleW-1:0] c5_rule_q;
  fa_cnt_pair_t                     c5_pair_q;
  fa_ecc_status_e                   c5_left_q;
  logic                             c5_keeps_q;
  fa_cnt_word_t                     c5_bits_q;

  logic                             c6_valid_q;
  logic           [      RuleW-1:0] c6_rule_q;
  fa_cnt_pair_t                     c6_pair_q;
  fa_ecc_status_e                   c6_left_q;
  logic                             c6_keeps_q;
  fa_cnt_word_t                     c6_bits_q;

  // Counter RAM in eight banks, one stored word per rule
  // Each bank has its own write register, loaded only for writes to that bank, so no write data
  // flop drives more than one bank's macros and synthesis cannot merge the copies.
  logic                             ram_re;
  logic           [   RamBankW-1:0] read_bank;
  logic           [   RamBankW-1:0] write_bank;
  logic           [   RamBankW-1:0] c1_bank;
  logic           [      WordW-1:0] bank_rdata         [NumRamBanks];
  logic           [      WordW-1:0] ram_rdata;
  logic           [WordW-PacketWordW-1:0] byte_word;
  logic           [PacketWordW-1:0] packet_word;
  logic           [NumRamBanks-1:0] c1_bank_hot_q;
  logic           [NumRamBanks-1:0] bank_we_q;
  logic           [   RamAddrW-1:0] bank_waddr_q       [NumRamBanks];
  logic           [      WordW-1:0] bank_wdata_q       [NumRamBanks];

  assign ram_re = req_valid_i && uses_old(req_i.op);
  assign read_bank = req_i.rule[PairIdxW-1-:RamBankW];
  assign write_bank = c4_rule_q[PairIdxW-1-:RamBankW];
  assign c1_bank = c1_req_q.rule[PairIdxW-1-:RamBankW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_we_q <= '0;
    end else begin
      for (int b = 0; b < NumRamBanks; b++) begin
        bank_we_q[b] <= c4_valid_q && (write_bank == RamBankW'(b));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < NumRamBanks; b++) begin
      if (c4_valid_q && (write_bank == RamBankW'(b))) begin
        bank_waddr_q[b] <= c4_rule_q[RamAddrW-1:0];
        bank_wdata_q[b] <= c4_word;
      end
    end
  end

  for (genvar b = 0; b < NumRamBanks; b++) begin : g_bank
    fa_ram_1r1w #(
        .Depth(RamBankDepth),
        .Width(WordW)
    ) u_ram (
        .clk_i  (clk_i),
        .re_i   (ram_re && (read_bank == RamBankW'(b))),
        .raddr_i(req_i.rule[RamAddrW-1:0]),
        .rdata_o(bank_rdata[b]),
        .we_i   (bank_we_q[b]),
        .waddr_i(bank_waddr_q[b]),
        .wdata_i(bank_wdata_q[b])
    );
  end

  // Select the packet word by a one-hot copy of the read bank
  // The rule bits then load only the byte word's select, which halves the fan-out ahead of the
  // decoders.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_bank_hot_q <= NumRamBanks'(1);
    end else begin
      for (int b = 0; b < NumRamBanks; b++) begin
        c1_bank_hot_q[b] <= read_bank == RamBankW'(b);
      end
    end
  end

  always_comb begin
    packet_word = '0;
    for (int b = 0; b < NumRamBanks; b++) begin
      packet_word |= bank_rdata[b][PacketWordW-1:0] & {PacketWordW{c1_bank_hot_q[b]}};
    end
  end

  assign byte_word = bank_rdata[c1_bank][WordW-1:PacketWordW];
  assign ram_rdata = {byte_word, packet_word};

  // C0 to C1, with the write data from the bus
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_valid_q <= 1'b0;
      c1_req_q   <= '0;
    end else begin
      c1_valid_q <= req_valid_i;
      c1_req_q   <= req_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_valid_i && req_i.op == CNT_WRITE) begin
      c1_wdata_q <= fa_cnt_word_t'(wdata_i);
    end
  end

  // Decode the word read, or the word of a raw write
  logic                                c1_raw_write;
  fa_cnt_word_t                        c1_word;
  logic           [CntPacketDataW-1:0] c1_packet_data;
  logic           [  CntByteDataW-1:0] c1_byte_data;
  fa_ecc_status_e                      c1_packet_status;
  fa_ecc_status_e                      c1_byte_status;
  fa_cnt_pair_t                        c1_dec_pair;
  fa_ecc_status_e                      c1_dec_status;

  assign c1_raw_write = c1_req_q.op == CNT_WRITE && c1_req_q.raw;
  assign c1_word = c1_raw_write ? c1_wdata_q : fa_cnt_word_t'(ram_rdata);

  fa_secded_dec #(
      .DataW (CntPacketDataW),
      .CheckW(CntCheckW)
  ) u_packet_dec (
      .data_i  ({c1_word.sat_packets, c1_word.packets}),
      .check_i (c1_word.packet_ecc),
      .data_o  (c1_packet_data),
      .status_o(c1_packet_status)
  );

  fa_secded_dec #(
      .DataW (CntByteDataW),
      .CheckW(CntCheckW)
  ) u_byte_dec (
      .data_i  ({c1_word.error, c1_word.sat_bytes, c1_word.bytes}),
      .check_i (c1_word.byte_ecc),
      .data_o  (c1_byte_data),
      .status_o(c1_byte_status)
  );

  always_comb begin
    c1_dec_pair.sat_packets = c1_packet_data[CounterW];
    c1_dec_pair.packets     = c1_packet_data[CounterW-1:0];
    c1_dec_pair.error       = c1_byte_data[CounterW+1];
    c1_dec_pair.sat_bytes   = c1_byte_data[CounterW];
    c1_dec_pair.bytes       = c1_byte_data[CounterW-1:0];
  end

  assign c1_dec_status = ecc_worse(c1_packet_status, c1_byte_status);

  // Compare with the operations ahead
  logic c1_same2;
  logic c1_same3;
  logic c1_same4;
  logic c1_same5;
  logic c1_same6;

  assign c1_same2 = c2_valid_q && same_pair(c2_req_q.rule, c1_req_q.rule);
  assign c1_same3 = c3_valid_q && same_pair(c3_rule_q, c1_req_q.rule);
  assign c1_same4 = c4_valid_q && same_pair(c4_rule_q, c1_req_q.rule);
  assign c1_same5 = c5_valid_q && same_pair(c5_rule_q, c1_req_q.rule);
  assign c1_same6 = c6_valid_q && same_pair(c6_rule_q, c1_req_q.rule);

  // Take the old pair from the RAM or from the three operations that have passed C3
  // The RAM word is stale when an operation of the same rule was in C1 to C5 at the read, and
  // undefined when the read met its write in C5, so C4 to C6 are forwarded here and C3 and C4
  // again in C2 and C3. A forwarded pair comes with the status of the word that its operation
  // stores, and the decoder outcome of the stale RAM word is dropped with its data.
  fa_cnt_pair_t   c1_old;
  fa_ecc_status_e c1_status;
  logic           c1_kept;
  fa_cnt_word_t   c1_bits;
  logic           c1_from_ram;

  always_comb begin
    c1_from_ram = 1'b0;
    c1_kept     = 1'b0;
    c1_bits     = c1_word;
    if (c1_req_q.op == CNT_WRITE) begin
      c1_old    = c1_raw_write ? c1_dec_pair : fa_cnt_pair_t'(c1_wdata_q[PairW-1:0]);
      c1_status = c1_raw_write ? c1_dec_status : ECC_CLEAN;
      c1_kept   = c1_raw_write;
    end else if (c1_req_q.op == CNT_CLEAR) begin
      c1_old    = '0;
      c1_status = ECC_CLEAN;
    end else if (c1_same4) begin
      c1_old    = c4_stored;
      c1_status = left_status(c4_op_q, c4_status_q);
      c1_kept   = c4_keeps_q;
      c1_bits   = c4_bits_q;
    end else if (c1_same5) begin
      c1_old    = c5_pair_q;
      c1_status = c5_left_q;
      c1_kept   = c5_keeps_q;
      c1_bits   = c5_bits_q;
    end else if (c1_same6) begin
      c1_old    = c6_pair_q;
      c1_status = c6_left_q;
      c1_kept   = c6_keeps_q;
      c1_bits   = c6_bits_q;
    end else begin
      c1_old      = c1_dec_pair;
      c1_status   = c1_dec_status;
      c1_kept     = 1'b1;
      c1_from_ram = 1'b1;
    end
  end

  // C1 to C2
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c2_valid_q    <= 1'b0;
      c2_req_q      <= '0;
      c2_status_q   <= ECC_CLEAN;
      c2_kept_q     <= 1'b0;
      c2_from_ram_q <= 1'b0;
      c2_hit_q      <= 1'b0;
      c2_same1_q    <= 1'b0;
      c2_same2_q    <= 1'b0;
      c2_packets_from_c4_q <= 1'b0;
      c2_bytes_kept_q      <= 1'b1;
    end else begin
      c2_valid_q    <= c1_valid_q;
      c2_req_q      <= c1_req_q;
      c2_status_q   <= c1_status;
      c2_kept_q     <= c1_kept;
      c2_from_ram_q <= c1_from_ram;
      c2_hit_q      <= c1_req_q.op == CNT_HIT;
      c2_same1_q    <= uses_old(c1_req_q.op) && c1_same2;
      c2_same2_q    <= uses_old(c1_req_q.op) && c1_same3;
      c2_packets_from_c4_q <= uses_old(c1_req_q.op) && c1_same3 && !c1_same2;
      c2_bytes_kept_q      <= !(uses_old(c1_req_q.op) && (c1_same2 || c1_same3));
    end
  end

  always_ff @(posedge clk_i) begin
    c2_old_q  <= c1_old;
    c2_bits_q <= c1_bits;
  end

  // Forward the low halves in C2
  // The operation one ahead is in C3 and gives its low sums before saturation. A saturation found
  // there in this cycle is applied in C3 through c4_ones_*.
  fa_cnt_pair_t   c2_base;
  fa_ecc_status_e c2_status;
  logic           c2_kept;
  fa_cnt_word_t   c2_bits;
  logic           c2_keeps;
  half_t          c2_lo_packets;
  half_t          c2_lo_bytes;
  half_t          c2_inc_bytes;
  half_t          c2_sum_packets;
  half_t          c2_sum_bytes;
  logic           c2_carry_packets;
  logic           c2_carry_bytes;

  always_comb begin
    c2_base   = c2_old_q;
    c2_status = c2_status_q;
    c2_kept   = c2_kept_q;
    c2_bits   = c2_bits_q;
    if (c2_same2_q) begin
      c2_base   = c4_stored;
      c2_status = left_status(c4_op_q, c4_status_q);
      c2_kept   = c4_keeps_q;
      c2_bits   = c4_bits_q;
    end

    // Select the low halves by their own copies of the C4 compare, so the forwarding flag that
    // loads the whole pair stays off the adders
    c2_lo_packets = c2_packets_from_c4_q ? c4_stored.packets[HalfW-1:0] :
        c2_old_q.packets[HalfW-1:0];
    c2_lo_bytes = c2_bytes_kept_q ? c2_old_q.bytes[HalfW-1:0] : c4_stored.bytes[HalfW-1:0];
    if (c2_same1_q) begin
      c2_lo_packets = c3_zero_q ? '0 : c3_lo_packets_q;
      c2_lo_bytes   = c3_zero_q ? '0 : c3_lo_bytes_q;
      c2_status     = left_status(c3_op_q, c3_status_q);
      c2_kept       = c3_keeps_q;
      c2_bits       = c3_bits_q;
    end
  end

  // A raw read keeps the stored bits it found, and a raw write its own
  assign c2_keeps = c2_kept && (c2_req_q.op == CNT_RAW_READ ||
                                (c2_req_q.op == CNT_WRITE && c2_req_q.raw));

  // Add the low halves
  assign c2_inc_bytes = c2_hit_q ? HalfW'(c2_req_q.frame_len) : '0;
  assign {c2_carry_packets, c2_sum_packets} = {1'b0, c2_lo_packets} + (HalfW + 1)'(c2_hit_q);
  assign {c2_carry_bytes, c2_sum_bytes} = {1'b0, c2_lo_bytes} + {1'b0, c2_inc_bytes};

  // C2 to C3
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c3_valid_q <= 1'b0;
      c3_op_q    <= CNT_HIT;
      c3_rule_q  <= '0;
      c3_zero_q  <= 1'b0;
      c3_same1_q <= 1'b0;
    end else begin
      c3_valid_q <= c2_valid_q;
      c3_op_q    <= c2_req_q.op;
      c3_rule_q  <= c2_req_q.rule;
      c3_zero_q  <= c2_req_q.op inside {CNT_READ_CLEAR, CNT_CLEAR};
      c3_same1_q <= c2_same1_q;
    end
  end

  // Carry the status found, and whether it came by forwarding
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c3_status_q    <= ECC_CLEAN;
      c3_keeps_q     <= 1'b0;
      c3_forwarded_q <= 1'b0;
      c3_unc_q       <= 1'b0;
    end else begin
      c3_status_q    <= c2_status;
      c3_keeps_q     <= c2_keeps;
      c3_forwarded_q <= uses_old(c2_req_q.op) && (!c2_from_ram_q || c2_same1_q || c2_same2_q);
      c3_unc_q       <= records(c2_req_q.op) && c2_status == ECC_UNCORRECTABLE;
    end
  end

  always_ff @(posedge clk_i) begin
    c3_lo_packets_q    <= c2_sum_packets;
    c3_lo_bytes_q      <= c2_sum_bytes;
    c3_carry_packets_q <= c2_carry_packets;
    c3_carry_bytes_q   <= c2_carry_bytes;
    c3_hi_packets_q    <= c2_base.packets[CounterW-1:HalfW];
    c3_hi_bytes_q      <= c2_base.bytes[CounterW-1:HalfW];
    c3_flags_q         <= flags_t'(c2_base[PairW-1:2*CounterW]);
    c3_bits_q          <= c2_bits;
  end

  // Forward the high halves and flags in C3
  logic   c3_hit;
  half_t  c3_hi_packets;
  half_t  c3_hi_bytes;
  flags_t c3_flags;
  logic   c3_ones_packets;
  logic   c3_ones_bytes;

  assign c3_hit = c3_op_q == CNT_HIT;

  always_comb begin
    c3_hi_packets   = c3_hi_packets_q;
    c3_hi_bytes     = c3_hi_bytes_q;
    c3_flags        = c3_flags_q;
    c3_ones_packets = 1'b0;
    c3_ones_bytes   = 1'b0;
    if (c3_same1_q) begin
      c3_hi_packets   = c4_stored.packets[CounterW-1:HalfW];
      c3_hi_bytes     = c4_stored.bytes[CounterW-1:HalfW];
      c3_flags        = flags_t'(c4_stored[PairW-1:2*CounterW]);
      c3_ones_packets = c4_ones_packets_q;
      c3_ones_bytes   = c4_ones_bytes_q;
    end
  end

  // Add the carries, saturate and mark an uncorrectable word
  half_t        c3_sum_packets;
  half_t        c3_sum_bytes;
  logic         c3_over_packets;
  logic         c3_over_bytes;
  logic         c3_top_packets;
  logic         c3_top_bytes;
  fa_cnt_pair_t c3_seen;
  logic         c3_sat;

  assign {c3_over_packets, c3_sum_packets} =
      {1'b0, c3_hi_packets} + (HalfW + 1)'(c3_carry_packets_q);
  assign {c3_over_bytes, c3_sum_bytes} = {1'b0, c3_hi_bytes} + (HalfW + 1)'(c3_carry_bytes_q);

  assign c3_top_packets = c3_ones_packets || c3_over_packets ||
      ((&c3_sum_packets) && (&c3_lo_packets_q));
  assign c3_top_bytes = c3_ones_bytes || c3_over_bytes || ((&c3_sum_bytes) && (&c3_lo_bytes_q));

  always_comb begin
    c3_seen.packets     = c3_top_packets ? '1 : {c3_sum_packets, c3_lo_packets_q};
    c3_seen.bytes       = c3_top_bytes ? '1 : {c3_sum_bytes, c3_lo_bytes_q};
    c3_seen.sat_packets = c3_flags.sat_packets || (c3_hit && c3_top_packets);
    c3_seen.sat_bytes   = c3_flags.sat_bytes || (c3_hit && c3_top_bytes);
    c3_seen.error       = c3_flags.error || c3_unc_q;
  end

  assign c3_sat = c3_hit && ((c3_top_packets && !c3_flags.sat_packets) ||
                             (c3_top_bytes && !c3_flags.sat_bytes));

  // C3 to C4
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c4_valid_q        <= 1'b0;
      c4_op_q           <= CNT_HIT;
      c4_rule_q         <= '0;
      c4_status_q       <= ECC_CLEAN;
      c4_keeps_q        <= 1'b0;
      c4_forwarded_q    <= 1'b0;
      c4_zero_q         <= 1'b0;
      c4_ones_packets_q <= 1'b0;
      c4_ones_bytes_q   <= 1'b0;
      c4_sat_q          <= 1'b0;
    end else begin
      c4_valid_q        <= c3_valid_q;
      c4_op_q           <= c3_op_q;
      c4_rule_q         <= c3_rule_q;
      c4_status_q       <= c3_status_q;
      c4_keeps_q        <= c3_keeps_q;
      c4_forwarded_q    <= c3_forwarded_q;
      c4_zero_q         <= c3_zero_q;
      c4_ones_packets_q <= c3_top_packets && !c3_zero_q;
      c4_ones_bytes_q   <= c3_top_bytes && !c3_zero_q;
      c4_sat_q          <= c3_valid_q && c3_sat;
    end
  end

  always_ff @(posedge clk_i) begin
    c4_seen_q <= c3_seen;
    c4_bits_q <= c3_bits_q;
  end

  // Resolve the pair that C4 leaves behind
  assign c4_stored = c4_zero_q ? '0 : c4_seen_q;

  // Encode it, unless a raw read or raw write keeps its bits
  logic [CntCheckW-1:0] c4_packet_check;
  logic [CntCheckW-1:0] c4_byte_check;

  fa_secded_enc #(
      .DataW (CntPacketDataW),
      .CheckW(CntCheckW)
  ) u_packet_enc (
      .data_i ({c4_stored.sat_packets, c4_stored.packets}),
      .check_o(c4_packet_check)
  );

  fa_secded_enc #(
      .DataW (CntByteDataW),
      .CheckW(CntCheckW)
  ) u_byte_enc (
      .data_i ({c4_stored.error, c4_stored.sat_bytes, c4_stored.bytes}),
      .check_o(c4_byte_check)
  );

  always_comb begin
    if (c4_keeps_q) begin
      c4_word = c4_bits_q;
    end else begin
      c4_word.byte_ecc    = c4_byte_check;
      c4_word.error       = c4_stored.error;
      c4_word.sat_bytes   = c4_stored.sat_bytes;
      c4_word.bytes       = c4_stored.bytes;
      c4_word.packet_ecc  = c4_packet_check;
      c4_word.sat_packets = c4_stored.sat_packets;
      c4_word.packets     = c4_stored.packets;
    end
  end

  // Write the word back from registers in C5, so the macro inputs see no logic
  // The bank write registers above hold the RAM copy of C5, and these the copy for forwarding.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c5_valid_q <= 1'b0;
      c5_rule_q  <= '0;
      c5_left_q  <= ECC_CLEAN;
      c5_keeps_q <= 1'b0;
    end else begin
      c5_valid_q <= c4_valid_q;
      c5_rule_q  <= c4_rule_q;
      c5_left_q  <= left_status(c4_op_q, c4_status_q);
      c5_keeps_q <= c4_keeps_q;
    end
  end

  always_ff @(posedge clk_i) begin
    c5_pair_q <= c4_stored;
    c5_bits_q <= c4_bits_q;
  end

  // C5 to C6, kept only for forwarding
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c6_valid_q <= 1'b0;
      c6_rule_q  <= '0;
      c6_left_q  <= ECC_CLEAN;
      c6_keeps_q <= 1'b0;
    end else begin
      c6_valid_q <= c5_valid_q;
      c6_rule_q  <= c5_rule_q;
      c6_left_q  <= c5_left_q;
      c6_keeps_q <= c5_keeps_q;
    end
  end

  always_ff @(posedge clk_i) begin
    c6_pair_q <= c5_pair_q;
    c6_bits_q <= c5_bits_q;
  end

  // Return reads and report events from C4
  logic c4_records;

  assign c4_records = c4_valid_q && records(c4_op_q);

  assign rd_valid_o = c4_valid_q && (c4_op_q inside {CNT_READ, CNT_READ_CLEAR, CNT_RAW_READ});
  assign rdata_o = c4_seen_q;
  assign status_o = c4_status_q;
  assign raw_o = c4_word;
  assign sat_o = c4_sat_q;

  always_comb begin
    cor_event_o        = '0;
    cor_event_o.valid  = c4_records && c4_status_q == ECC_CORRECTED;
    cor_event_o.source = ECC_SRC_COUNTER;
    cor_event_o.addr   = SlotAddrW'(c4_rule_q);
    unc_event_o        = '0;
    unc_event_o.valid  = c4_records && c4_status_q == ECC_UNCORRECTABLE;
    unc_event_o.source = ECC_SRC_COUNTER;
    unc_event_o.addr   = SlotAddrW'(c4_rule_q);
  end

  // Invariants
`ifndef SYNTHESIS
  // Keep what the last operation left for each pair, to check that no operation works on a stale
  // value or records an error that an operation ahead has already recorded
  fa_cnt_pair_t                  shadow_q       [NumPairs];
  fa_ecc_status_e                shadow_status_q[NumPairs];
  fa_cnt_word_t                  shadow_word_q  [NumPairs];
  logic           [NumPairs-1:0] shadow_known_q;
  logic           [PairIdxW-1:0] c4_pair;
  logic           [PairIdxW-1:0] c3_pair;
  fa_cnt_pair_t                  c4_shadow_q;
  fa_ecc_status_e                c4_shadow_status_q;
  fa_cnt_word_t                  c4_shadow_word_q;
  logic                          c4_checked;
  logic                          c4_read;
  logic                          c4_hit;
  logic                          read_matches;
  logic                          hit_packets_ok;
  logic                          hit_flags_ok;
  logic                          word_encoded;
  logic           [RamBankW-1:0] c5_bank;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_known_q <= '0;
    end else if (c4_valid_q) begin
      shadow_known_q[c4_pair] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c4_valid_q) begin
      shadow_q[c4_pair]        <= c4_stored;
      shadow_status_q[c4_pair] <= left_status(c4_op_q, c4_status_q);
      shadow_word_q[c4_pair]   <= c4_word;
    end
  end

  // Load what the arrays will hold for the pair that enters C4, with the write of C4 itself
  // forwarded, so that the properties read registers. An array read by a variable index in a
  // property made the simulator copy the whole sampled array in every cycle.
  always_ff @(posedge clk_i) begin
    if (c4_valid_q && c4_pair == c3_pair) begin
      c4_shadow_q        <= c4_stored;
      c4_shadow_status_q <= left_status(c4_op_q, c4_status_q);
      c4_shadow_word_q   <= c4_word;
    end else begin
      c4_shadow_q        <= shadow_q[c3_pair];
      c4_shadow_status_q <= shadow_status_q[c3_pair];
      c4_shadow_word_q   <= shadow_word_q[c3_pair];
    end
  end

  assign c3_pair = c3_rule_q[PairIdxW-1:0];
  assign c4_pair = c4_rule_q[PairIdxW-1:0];
  assign c4_checked = c4_valid_q && shadow_known_q[c4_pair];
  assign c4_read = c4_checked && (c4_op_q inside {CNT_READ, CNT_READ_CLEAR, CNT_RAW_READ});
  assign c4_hit = c4_checked && c4_op_q == CNT_HIT;
  assign c5_bank = c5_rule_q[PairIdxW-1-:RamBankW];

  // A read returns the stored pair, with the error flag also set for an uncorrectable word that it
  // records
  assign read_matches = c4_seen_q.packets == c4_shadow_q.packets &&
      c4_seen_q.bytes == c4_shadow_q.bytes && c4_seen_q.sat_packets == c4_shadow_q.sat_packets &&
      c4_seen_q.sat_bytes == c4_shadow_q.sat_bytes && c4_seen_q.error == (c4_shadow_q.error ||
      (records(c4_op_q) && c4_shadow_status_q == ECC_UNCORRECTABLE));

  // A hit adds one packet below the top and keeps both flags once set
  assign hit_packets_ok = c4_seen_q.packets ==
      ((c4_shadow_q.packets == '1) ? '1 : c4_shadow_q.packets + 1'b1);
  assign hit_flags_ok = (c4_seen_q.sat_packets || !c4_shadow_q.sat_packets) &&
      (c4_seen_q.sat_bytes || !c4_shadow_q.sat_bytes) &&
      (c4_seen_q.packets == '1 || !c4_seen_q.sat_packets || c4_shadow_q.sat_packets) &&
      (c4_seen_q.bytes == '1 || !c4_seen_q.sat_bytes || c4_shadow_q.sat_bytes);

  // Every word written back re-encoded is a codeword
  assign word_encoded = c4_word.packet_ecc == ecc_check_cnt_packets(
      {c4_word.sat_packets, c4_word.packets}
  ) && c4_word.byte_ecc == ecc_check_cnt_bytes(
      {c4_word.error, c4_word.sat_bytes, c4_word.bytes}
  );
`endif

  `FA_ASSERT(ReadSeesLastWrite, c4_read |-> read_matches, clk_i, rst_ni)
  `FA_ASSERT(RawReadSeesStoredBits,
             c4_read && c4_op_q == CNT_RAW_READ |-> raw_o == c4_shadow_word_q, clk_i, rst_ni)
  `FA_ASSERT(ErrorRecordedOnce,
             c4_checked && uses_old(c4_op_q) |-> c4_status_q == c4_shadow_status_q, clk_i, rst_ni)
  `FA_ASSERT(HitAddsOnePacket, c4_hit |-> hit_packets_ok, clk_i, rst_ni)
  `FA_ASSERT(HitNeverLowersBytes, c4_hit |-> c4_seen_q.bytes >= c4_shadow_q.bytes, clk_i, rst_ni)
  `FA_ASSERT(SaturationAtTopAndSticky, c4_hit |-> hit_flags_ok, clk_i, rst_ni)
  `FA_ASSERT(WriteBackEncoded, c4_valid_q && !c4_keeps_q |-> word_encoded, clk_i, rst_ni)
  `FA_ASSERT(OnlyRawOpsKeepBits, c4_keeps_q |-> c4_op_q == CNT_RAW_READ || c4_op_q == CNT_WRITE,
             clk_i, rst_ni)
  `FA_ASSERT(CollisionForwarded, ram_re && c5_valid_q && same_pair(req_i.rule, c5_rule_q
                                 ) |=> !c1_from_ram, clk_i, rst_ni)
  `FA_ASSERT(NoStaleRamWord, c1_valid_q && (c1_same4 || c1_same5 || c1_same6) |-> !c1_from_ram,
             clk_i, rst_ni)
  `FA_ASSERT(ClearLeavesZero,
             c4_valid_q && c4_zero_q |=> bank_we_q[c5_bank] && bank_wdata_q[c5_bank] == '0, clk_i,
             rst_ni)
  `FA_ASSERT(OneBankWritten, $onehot0(bank_we_q), clk_i, rst_ni)
  `FA_ASSERT(BankCopyMatches, c1_bank_hot_q == NumRamBanks'(1) << c1_bank, clk_i, rst_ni)
  `FA_ASSERT(LowSelectsMatch,
             c2_packets_from_c4_q == (c2_same2_q && !c2_same1_q) &&
             c2_bytes_kept_q == !(c2_same1_q || c2_same2_q), clk_i, rst_ni)
  `FA_ASSERT(SatOnlyFromHit, sat_o |-> c4_valid_q && c4_op_q == CNT_HIT, clk_i, rst_ni)
  `FA_ASSERT(OneEventPerOperation, !(cor_event_o.valid && unc_event_o.valid), clk_i, rst_ni)
  `FA_ASSERT_KNOWN(ReqValidKnown, req_valid_i, clk_i, rst_ni)
  // Only a hit reads the frame length. Other requests carry whatever the slot's key field held,
  // which is unknown until the first key.
  `FA_ASSERT(ReqKnown,
             req_valid_i |-> !$isunknown({req_i.op, req_i.raw, req_i.rule}) &&
             (req_i.op != CNT_HIT || !$isunknown(req_i.frame_len)), clk_i, rst_ni)
  `FA_ASSERT(WriteDataKnown,
             req_valid_i && req_i.op == CNT_WRITE |-> !$isunknown
             (req_i.raw ? wdata_i : {{(WordW - PairW) {1'b0}}, wdata_i[PairW-1:0]}), clk_i, rst_ni)
  `FA_ASSERT(ReadDataKnown, rd_valid_o |-> !$isunknown({rdata_o, status_o, raw_o}), clk_i, rst_ni)
  `FA_ASSERT_KNOWN(EventsKnown, {cor_event_o.valid, unc_event_o.valid}, clk_i, rst_ni)
  `FA_COVER(ForwardFromC3, c2_valid_q && c2_same1_q, clk_i, rst_ni)
  `FA_COVER(ForwardFromC4, c2_valid_q && c2_same2_q && !c2_same1_q, clk_i, rst_ni)
  `FA_COVER(ForwardAtRead, c1_valid_q && uses_old(c1_req_q.op
            ) && (c1_same4 || c1_same5 || c1_same6), clk_i, rst_ni)
  `FA_COVER(SaturationInFlight, c3_valid_q && c3_same1_q && (c4_ones_packets_q || c4_ones_bytes_q),
            clk_i, rst_ni)
  `FA_COVER(CarryInFlight, c3_valid_q && c3_same1_q && (c3_carry_packets_q || c3_carry_bytes_q),
            clk_i, rst_ni)
  `FA_COVER(CorrectedRecorded, cor_event_o.valid, clk_i, rst_ni)
  `FA_COVER(UncorrectableRecorded, unc_event_o.valid, clk_i, rst_ni)
  `FA_COVER(ForwardFromRawWrite, c4_records && c4_forwarded_q && c4_status_q != ECC_CLEAN, clk_i,
            rst_ni)
  `FA_COVER(
      ForwardedStatusIgnored, (c1_valid_q && uses_old(c1_req_q.op
      ) && !c1_from_ram && c1_dec_status != ECC_CLEAN) || (c2_valid_q && (c2_same1_q || c2_same2_q) && c2_from_ram_q && c2_status_q != ECC_CLEAN),
      clk_i, rst_ni)
  `FA_COVER(ScrubRepair, c4_records && c4_op_q == CNT_SCRUB && c4_status_q != ECC_CLEAN, clk_i,
            rst_ni)

endmodule
