// Counter unit testbench

module tb_counter
  import fa_pkg::*;
#(
    parameter int unsigned NumPairs = NumRules
);

  localparam int unsigned ReadLatency = 4;
  localparam int unsigned Slots = 16;
  localparam int unsigned RandomCycles = 200000;
  localparam int unsigned BigFrame = 9000;
  localparam int unsigned Window = 6;
  localparam logic [CounterW:0] Top = {1'b0, {CounterW{1'b1}}};
  localparam logic [CounterW-1:0] TopLessOne = 64'hFFFF_FFFF_FFFF_FFFE;

  // Expected outputs of one cycle
  typedef struct {
    bit             rd_valid;
    bit             raw_read;
    fa_cnt_pair_t   rdata;
    fa_ecc_status_e status;
    fa_cnt_word_t   raw;
    bit             sat;
    bit             cor;
    bit             unc;
    logic [12:0]    rule;
  } expect_t;

  logic           clk;
  logic           rst_n;
  logic           req_valid;
  fa_cnt_req_t    req;
  fa_cnt_word_t   wdata;
  logic           rd_valid;
  fa_cnt_pair_t   rdata;
  fa_ecc_status_e status;
  fa_cnt_word_t   raw;
  logic           sat;
  fa_ecc_event_t  cor_event;
  fa_ecc_event_t  unc_event;

  fa_counter #(
      .NumPairs(NumPairs)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_valid_i(req_valid),
      .req_i      (req),
      .wdata_i    (wdata),
      .rd_valid_o (rd_valid),
      .rdata_o    (rdata),
      .status_o   (status),
      .raw_o      (raw),
      .sat_o      (sat),
      .cor_event_o(cor_event),
      .unc_event_o(unc_event)
  );

  // Reference state: the stored word of every pair, changed one operation at a time
  fa_cnt_word_t        ref_word      [NumPairs];

  expect_t             expected      [   Slots];
  int unsigned         cycle;
  int unsigned         errors;
  int unsigned         reads_checked;
  int unsigned         sat_seen;
  int unsigned         cor_seen;
  int unsigned         unc_seen;
  int unsigned         ops_issued;
  logic         [12:0] focus         [       4];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Check bits of the two words, from the columns of the specification's tables
  function automatic logic [CntCheckW-1:0] packet_check(logic [CntPacketDataW-1:0] data);
    logic [CntCheckW-1:0] check = '0;
    for (int i = 0; i < CntPacketDataW; i++) begin
      if (data[i]) check ^= EccCntPacketColumns[i];
    end
    return check;
  endfunction

  function automatic logic [CntCheckW-1:0] byte_check(logic [CntByteDataW-1:0] data);
    logic [CntCheckW-1:0] check = '0;
    for (int i = 0; i < CntByteDataW; i++) begin
      if (data[i]) check ^= EccCntByteColumns[i];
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

  // Correct one word by its syndrome: a data column flips that bit, a unit column is a check bit,
  // anything else is uncorrectable and leaves the data as stored
  function automatic fa_ecc_status_e correct_packets(inout logic [CntPacketDataW-1:0] data,
                                                     input logic [CntCheckW-1:0] check);
    logic [CntCheckW-1:0] syndrome = packet_check(data) ^ check;
    if (syndrome == '0) return ECC_CLEAN;
    if ($countones(syndrome) == 1) return ECC_CORRECTED;
    for (int i = 0; i < CntPacketDataW; i++) begin
      if (EccCntPacketColumns[i] == syndrome) begin
        data[i] = ~data[i];
        return ECC_CORRECTED;
      end
    end
    return ECC_UNCORRECTABLE;
  endfunction

  function automatic fa_ecc_status_e correct_bytes(inout logic [CntByteDataW-1:0] data,
                                                   input logic [CntCheckW-1:0] check);
    logic [CntCheckW-1:0] syndrome = byte_check(data) ^ check;
    if (syndrome == '0) return ECC_CLEAN;
    if ($countones(syndrome) == 1) return ECC_CORRECTED;
    for (int i = 0; i < CntByteDataW; i++) begin
      if (EccCntByteColumns[i] == syndrome) begin
        data[i] = ~data[i];
        return ECC_CORRECTED;
      end
    end
    return ECC_UNCORRECTABLE;
  endfunction

  function automatic fa_ecc_status_e decode(fa_cnt_word_t word, output fa_cnt_pair_t pair);
    logic [CntPacketDataW-1:0] packet_data = {word.sat_packets, word.packets};
    logic [CntByteDataW-1:0] byte_data = {word.error, word.sat_bytes, word.bytes};
    fa_ecc_status_e packet_status = correct_packets(packet_data, word.packet_ecc);
    fa_ecc_status_e byte_status = correct_bytes(byte_data, word.byte_ecc);
    pair = '{
        sat_packets: packet_data[64],
        sat_bytes: byte_data[64],
        error: byte_data[65],
        bytes: byte_data[63:0],
        packets: packet_data[63:0]
    };
    return (packet_status > byte_status) ? packet_status : byte_status;
  endfunction

  // Add with saturation at 2^64-1, which sets the flag
  function automatic logic [CounterW-1:0] sat_add(logic [CounterW-1:0] value,
                                                  logic [CounterW-1:0] inc, output bit reached);
    logic [CounterW:0] sum;
    sum = {1'b0, value} + {1'b0, inc};
    reached = sum >= Top;
    return reached ? '1 : sum[CounterW-1:0];
  endfunction

  function automatic expect_t no_output();
    return
    '{
        rd_valid: 0,
        raw_read: 0,
        rdata: '0,
        status: ECC_CLEAN,
        raw: '0,
        sat: 0,
        cor: 0,
        unc: 0,
        rule: '0
    }
    ;
  endfunction

  // Apply one operation to the reference and note what the unit must show.
  // A reduced unit holds fewer pairs, and rules that share the low index bits share a pair.
  function automatic void model_op(fa_cnt_req_t r, fa_cnt_word_t w, int unsigned slot);
    int unsigned    i = 32'(r.rule) % NumPairs;
    fa_cnt_pair_t   pair;
    fa_ecc_status_e found;
    bit             top_packets;
    bit             top_bytes;
    expected[slot] = no_output();
    expected[slot].rule = r.rule;
    case (r.op)
      CNT_WRITE: begin
        ref_word[i] = r.raw ? w : encode(fa_cnt_pair_t'(w[$bits(fa_cnt_pair_t)-1:0]));
      end
      CNT_CLEAR: ref_word[i] = '0;
      CNT_RAW_READ: begin
        found = decode(ref_word[i], pair);
        expected[slot].rd_valid = 1;
        expected[slot].raw_read = 1;
        expected[slot].rdata = pair;
        expected[slot].status = found;
        expected[slot].raw = ref_word[i];
      end
      default: begin
        found = decode(ref_word[i], pair);
        expected[slot].status = found;
        expected[slot].cor = found == ECC_CORRECTED;
        expected[slot].unc = found == ECC_UNCORRECTABLE;
        if (found == ECC_UNCORRECTABLE) pair.error = 1;
        if (r.op == CNT_HIT) begin
          pair.packets = sat_add(pair.packets, 64'd1, top_packets);
          pair.bytes = sat_add(pair.bytes, 64'(r.frame_len), top_bytes);
          expected[slot].sat = (top_packets && !pair.sat_packets) || (top_bytes && !pair.sat_bytes);
          pair.sat_packets |= top_packets;
          pair.sat_bytes |= top_bytes;
        end
        if (r.op inside {CNT_READ, CNT_READ_CLEAR}) begin
          expected[slot].rd_valid = 1;
          expected[slot].rdata = pair;
        end
        ref_word[i] = (r.op == CNT_READ_CLEAR) ? '0 : encode(pair);
      end
    endcase
  endfunction

  // Check the outputs of the cycle against what was expected for it
  task automatic check_outputs();
    int unsigned slot = int'(cycle % Slots);
    expect_t e = expected[slot];
    if (rd_valid !== e.rd_valid) begin
      $display("ERROR cycle %0d: rd_valid %b, expected %b", cycle, rd_valid, e.rd_valid);
      errors++;
    end else if (e.rd_valid) begin
      reads_checked++;
      if (rdata !== e.rdata || status !== e.status) begin
        $display(
            "ERROR cycle %0d: read of rule %0d packets %h bytes %h flags %b%b%b status %0d, expected %h %h %b%b%b %0d",
            cycle, e.rule, rdata.packets, rdata.bytes, rdata.sat_packets, rdata.sat_bytes,
            rdata.error, status, e.rdata.packets, e.rdata.bytes, e.rdata.sat_packets,
            e.rdata.sat_bytes, e.rdata.error, e.status);
        errors++;
      end
      if (e.raw_read && raw !== e.raw) begin
        $display("ERROR cycle %0d: raw read of rule %0d %h, expected %h", cycle, e.rule, raw,
                 e.raw);
        errors++;
      end
    end
    if (sat !== e.sat) begin
      $display("ERROR cycle %0d: sat %b, expected %b", cycle, sat, e.sat);
      errors++;
    end
    sat_seen += int'(sat === 1'b1);
    if (cor_event.valid !== e.cor || unc_event.valid !== e.unc ||
        (e.cor && (cor_event.addr !== SlotAddrW'(e.rule) || cor_event.source !== ECC_SRC_COUNTER)) ||
        (e.unc && (unc_event.addr !== SlotAddrW'(e.rule) || unc_event.source !== ECC_SRC_COUNTER)) ||
        cor_event.more !== 1'b0 || unc_event.more !== 1'b0) begin
      $display(
          "ERROR cycle %0d: events corrected %b uncorrectable %b at %0d, expected %b %b at %0d",
          cycle, cor_event.valid, unc_event.valid,
          unc_event.valid ? unc_event.addr : cor_event.addr, e.cor, e.unc, e.rule);
      errors++;
    end
    cor_seen += int'(cor_event.valid === 1'b1);
    unc_seen += int'(unc_event.valid === 1'b1);
    expected[slot] = no_output();
    if (errors > 20) begin
      $display("FAIL unit_counter (too many errors)");
      $finish;
    end
  endtask

  // Run one cycle: check, then drive the next operation or a bubble
  task automatic step(bit valid, fa_cnt_op_e op, bit raw_mode, logic [12:0] rule, logic [13:0] len,
                      fa_cnt_word_t w);
    @(negedge clk);
    check_outputs();
    req_valid = valid;
    req = '{op: op, raw: raw_mode, rule: rule, frame_len: len};
    wdata = (valid && op == CNT_WRITE) ? w : fa_cnt_word_t'('x);
    if (valid) begin
      model_op(req, w, int'((cycle + ReadLatency) % Slots));
      ops_issued++;
    end
    cycle++;
  endtask

  task automatic idle();
    step(0, CNT_HIT, 0, '0, '0, '0);
  endtask

  task automatic hit(logic [12:0] rule, logic [13:0] len);
    step(1, CNT_HIT, 0, rule, len, '0);
  endtask

  task automatic read(logic [12:0] rule, bit clear);
    step(1, clear ? CNT_READ_CLEAR : CNT_READ, 0, rule, '0, '0);
  endtask

  task automatic scrub(logic [12:0] rule);
    step(1, CNT_SCRUB, 0, rule, '0, '0);
  endtask

  task automatic raw_read(logic [12:0] rule);
    step(1, CNT_RAW_READ, 0, rule, '0, '0);
  endtask

  task automatic clear(logic [12:0] rule);
    step(1, CNT_CLEAR, 0, rule, '0, '0);
  endtask

  function automatic fa_cnt_pair_t make_pair(logic [63:0] packets, logic [63:0] bytes,
                                             bit sat_packets, bit sat_bytes, bit error);
    return
    '{
        sat_packets: sat_packets,
        sat_bytes: sat_bytes,
        error: error,
        bytes: bytes,
        packets: packets
    }
    ;
  endfunction

  // Encoded write: the pair on the bus, the unit computes the check bits
  task automatic write(logic [12:0] rule, fa_cnt_pair_t pair);
    fa_cnt_word_t bus;
    bus = CntWordW'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
    bus[$bits(fa_cnt_pair_t)-1:0] = pair;
    step(1, CNT_WRITE, 0, rule, '0, bus);
  endtask

  // Raw write of the codeword of a pair with the given stored bits flipped
  task automatic raw_write(logic [12:0] rule, fa_cnt_pair_t pair, fa_cnt_word_t flips);
    step(1, CNT_WRITE, 1, rule, '0, encode(pair) ^ flips);
  endtask

  function automatic fa_cnt_word_t one_bit(int unsigned position);
    fa_cnt_word_t flips = '0;
    flips[position] = 1'b1;
    return flips;
  endfunction

  // Draw no, one or two flipped bits anywhere in the stored word
  function automatic fa_cnt_word_t random_flips(int unsigned count);
    fa_cnt_word_t flips = '0;
    int unsigned  first = $urandom_range(0, CntWordW - 1);
    int unsigned  second = (first + $urandom_range(1, CntWordW - 1)) % CntWordW;
    if (count >= 1) flips[first] = 1'b1;
    if (count >= 2) flips[second] = 1'b1;
    return flips;
  endfunction

  // Two flips in one word are uncorrectable, one in each word is corrected twice
  function automatic fa_cnt_word_t flips_in_word(bit byte_word, int unsigned count);
    int unsigned  base = byte_word ? CntPacketDataW + CntCheckW : 0;
    int unsigned  width = byte_word ? CntByteDataW + CntCheckW : CntPacketDataW + CntCheckW;
    int unsigned  first = $urandom_range(0, width - 1);
    int unsigned  second = (first + $urandom_range(1, width - 1)) % width;
    fa_cnt_word_t flips = one_bit(base + first);
    if (count >= 2) flips[base+second] = 1'b1;
    return flips;
  endfunction

  // Draw a count near a 32-bit or 64-bit boundary, or anywhere
  function automatic logic [63:0] edge_value();
    logic [31:0] hi;
    logic [31:0] lo;
    case ($urandom_range(
        0, 5
    ))
      0: hi = '1;
      1: hi = 32'hFFFF_FFFE;
      2: hi = '0;
      default: hi = $urandom();
    endcase
    case ($urandom_range(
        0, 4
    ))
      0: lo = 32'hFFFF_FFFF - $urandom_range(0, 20000);
      1: lo = '1;
      2: lo = $urandom_range(0, 3);
      default: lo = $urandom();
    endcase
    return {hi, lo};
  endfunction

  function automatic fa_cnt_pair_t edge_pair();
    return make_pair(
        edge_value(),
        edge_value(),
        $urandom_range(
            0, 7
        ) == 0,
        $urandom_range(
            0, 7
        ) == 0,
        $urandom_range(
            0, 7) == 0
    );
  endfunction

  // Draw one operation on a few rules, mostly hits
  task automatic random_op();
    logic [12:0] rule = focus[$urandom_range(0, 3)];
    int unsigned pick = $urandom_range(0, 99);
    if (pick < 10) begin
      idle();
    end else if (pick < 50) begin
      hit(rule, ($urandom_range(0, 3) == 0) ? 14'(BigFrame) : 14'($urandom_range(0, 16383)));
    end else if (pick < 58) begin
      read(rule, 0);
    end else if (pick < 66) begin
      read(rule, 1);
    end else if (pick < 72) begin
      scrub(rule);
    end else if (pick < 77) begin
      raw_read(rule);
    end else if (pick < 80) begin
      clear(rule);
    end else if (pick < 87) begin
      write(rule, edge_pair());
    end else begin
      raw_write(rule, edge_pair(), random_flips($urandom_range(0, 2)));
    end
  endtask

  // The corner case: 2^64-2 in both counts, a 9,000-byte hit and a read-and-clear close by, the
  // word written with the given stored bits flipped
  task automatic corner(logic [12:0] rule, int unsigned write_gap, int unsigned gap,
                        bit clear_first, fa_cnt_word_t flips);
    raw_write(rule, make_pair(TopLessOne, TopLessOne, 0, 0, 0), flips);
    repeat (write_gap) idle();
    if (clear_first) begin
      read(rule, 1);
      repeat (gap) idle();
      hit(rule, 14'(BigFrame));
    end else begin
      hit(rule, 14'(BigFrame));
      repeat (gap) idle();
      read(rule, 1);
    end
    read(rule, 0);
    repeat (Window) idle();
  endtask

  // A raw-mode write followed at one distance by one operation and two hits
  task automatic behind_raw_write(logic [12:0] rule, fa_cnt_word_t flips, int unsigned gap,
                                  int unsigned kind);
    raw_write(rule, make_pair(64'd1000, 64'd64000, 0, 0, 0), flips);
    repeat (gap) idle();
    case (kind)
      0: hit(rule, 14'd64);
      1: read(rule, 1);
      2: scrub(rule);
      3: raw_read(rule);
      default: read(rule, 0);
    endcase
    hit(rule, 14'd100);
    hit(rule, 14'd100);
    read(rule, 0);
    repeat (Window) idle();
  endtask

  // Name a pair by one of its rules. A reduced unit ignores the rule bits above its index, so
  // each pass reaches the pair through another of them.
  function automatic logic [12:0] alias_rule(int unsigned index, int unsigned pass);
    int unsigned aliases = NumRules / NumPairs;
    return 13'(index + NumPairs * ((index + pass) % aliases));
  endfunction

  // Give every pair its own counts
  function automatic logic [63:0] sweep_packets(int unsigned index);
    return 64'(index + 1) * 64'h9E37_79B9_7F4A_7C15;
  endfunction

  function automatic logic [63:0] sweep_bytes(int unsigned index);
    logic [63:0] packets = sweep_packets(index);
    return {packets[31:0], packets[63:32]} ^ 64'(index);
  endfunction

  // Reach each bank and macro row of this size up to its last word
  task automatic sweep();
    int unsigned first_read = reads_checked;

    // Write every pair with its own counts and flags, every fourth in raw mode with one flip
    for (int unsigned i = 0; i < NumPairs; i++) begin
      if (i % 4 == 3) begin
        raw_write(alias_rule(i, 0), make_pair(sweep_packets(i), sweep_bytes(i), i[1], i[2], 0),
                  one_bit(i % CntWordW));
      end else begin
        write(alias_rule(i, 0), make_pair(sweep_packets(i), sweep_bytes(i), i[1], i[2], i[3]));
      end
    end

    // Read every stored word raw, then hit every pair once, in another order
    for (int unsigned i = 0; i < NumPairs; i++) begin
      raw_read(alias_rule(i, 1));
    end
    for (int unsigned n = 0; n < NumPairs; n++) begin
      int unsigned i = (n * 37 + 11) % NumPairs;
      hit(alias_rule(i, 1), 14'(i));
    end

    // Read and clear every pair, then read it back as zero from the top down
    for (int unsigned i = 0; i < NumPairs; i++) begin
      read(alias_rule(i, 2), 1);
    end
    for (int unsigned i = NumPairs; i > 0; i--) begin
      read(alias_rule(i - 1, 3), 0);
    end
    repeat (8) idle();
    $display("unit_counter: %0d reads checked on all %0d pairs, %0d errors",
             reads_checked - first_read, NumPairs, errors);
  endtask

  initial begin
    int unsigned seed;
    int unsigned events_before;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    reads_checked = 0;
    sat_seen = 0;
    cor_seen = 0;
    unc_seen = 0;
    ops_issued = 0;
    for (int s = 0; s < Slots; s++) expected[s] = no_output();
    focus[0] = 13'd7;
    focus[1] = 13'd8;
    focus[2] = 13'd8191;
    // A reduced unit gets a rule that shares its pair with rule 7, to test forwarding between them
    focus[3] = (NumPairs < NumRules) ? 13'(NumPairs + 7) : 13'd0;

    $display("unit_counter: seed %0d, %0d pairs, reset", seed, NumPairs);
    rst_n = 1'b0;
    req_valid = 1'b0;
    req = '0;
    wdata = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    $display("unit_counter: clearing all %0d pairs", NumPairs);
    for (int i = 0; i < NumPairs; i++) begin
      clear(13'(i));
    end
    repeat (Window) idle();

    $display("unit_counter: every pair by address, %0d rules to a pair", NumRules / NumPairs);
    sweep();

    $display("unit_counter: 2^64-2 with a 9,000-byte hit and a read-and-clear, clean and flipped");
    for (int write_gap = 0; write_gap < Window; write_gap++) begin
      for (int gap = 0; gap < Window; gap++) begin
        corner(13'd100, write_gap, gap, 0, '0);
        corner(13'd101, write_gap, gap, 1, '0);
        corner(13'd103, write_gap, gap, 0, flips_in_word(gap[0], 1));
        corner(13'd104, write_gap, gap, 1, flips_in_word(write_gap[0], 1));
      end
    end
    // Read-and-clear directly after the write, then hits right behind it
    for (int flipped = 0; flipped < 2; flipped++) begin
      raw_write(13'd102, make_pair(TopLessOne, TopLessOne, 0, 0, 0), (flipped != 0) ? one_bit(3
                ) : fa_cnt_word_t'('0));
      hit(13'd102, 14'(BigFrame));
      read(13'd102, 1);
      hit(13'd102, 14'(BigFrame));
      hit(13'd102, 14'(BigFrame));
      read(13'd102, 0);
      repeat (Window) idle();
    end

    $display("unit_counter: carries across the 32-bit halves");
    for (int gap = 0; gap < Window; gap++) begin
      write(13'd200, make_pair(64'h0000_0000_FFFF_FFFF, 64'h0000_0001_FFFF_F000, 0, 0, 0));
      repeat (gap) idle();
      hit(13'd200, 14'd16383);
      repeat (gap) idle();
      hit(13'd200, 14'd16383);
      read(13'd200, 0);
      write(13'd201, make_pair(64'hFFFF_FFFE_FFFF_FFFF, 64'hFFFF_FFFE_FFFF_FFFF, 0, 0, 0));
      repeat (gap) idle();
      hit(13'd201, 14'd1);
      hit(13'd201, 14'd0);
      repeat (gap) idle();
      read(13'd201, 0);
      repeat (Window) idle();
    end

    $display("unit_counter: saturation in flight");
    for (int gap = 0; gap < Window; gap++) begin
      write(13'd300, make_pair(64'hFFFF_FFFF_FFFF_FFFD, 64'hFFFF_FFFF_FFFF_C000, 0, 0, 0));
      repeat (gap) idle();
      repeat (4) hit(13'd300, 14'd8000);
      read(13'd300, 0);
      hit(13'd300, 14'd0);
      read(13'd300, 1);
      hit(13'd300, 14'd5);
      read(13'd300, 0);
      // A count written at the top with its flag clear sets the flag on the next hit
      write(13'd301, make_pair('1, '1, 0, 0, 0));
      repeat (gap) idle();
      hit(13'd301, 14'd0);
      read(13'd301, 0);
      repeat (Window) idle();
    end

    $display(
        "unit_counter: raw-mode writes with one and two flips, then operations at every distance");
    for (int gap = 0; gap <= Window; gap++) begin
      for (int kind = 0; kind < 5; kind++) begin
        behind_raw_write(13'd400, '0, gap, kind);
        behind_raw_write(13'd401, flips_in_word(kind[0], 1), gap, kind);
        behind_raw_write(13'd402, flips_in_word(kind[0], 2), gap, kind);
        behind_raw_write(13'd403, one_bit(0) | one_bit(CntPacketDataW + CntCheckW), gap, kind);
        behind_raw_write(13'd404, one_bit(CntPacketDataW + CntCheckW + CntByteDataW - 1), gap,
                         kind);
      end
    end

    $display("unit_counter: an uncorrectable word read under forwarding is recorded once");
    for (int gap = 0; gap <= Window; gap++) begin
      raw_write(13'd500, make_pair(64'd77, 64'd7700, 0, 0, 0), flips_in_word(gap[0], 2));
      repeat (Window) idle();
      events_before = unc_seen;
      repeat (gap) idle();
      repeat (Window + 2) hit(13'd500, 14'd64);
      scrub(13'd500);
      read(13'd500, 0);
      repeat (Window + 2) idle();
      if (unc_seen != events_before + 1) begin
        $display("ERROR: %0d uncorrectable events for one word, expected 1",
                 unc_seen - events_before);
        errors++;
      end
      raw_write(13'd501, make_pair(64'd77, 64'd7700, 0, 0, 0), flips_in_word(gap[0], 1));
      repeat (Window) idle();
      events_before = cor_seen;
      repeat (Window + 2) scrub(13'd501);
      repeat (Window + 2) idle();
      if (cor_seen != events_before + 1) begin
        $display("ERROR: %0d corrected events for one word, expected 1", cor_seen - events_before);
        errors++;
      end
    end

    $display("unit_counter: %0d random cycles on rules %0d, %0d, %0d and %0d", RandomCycles,
             focus[0], focus[1], focus[2], focus[3]);
    for (int n = 0; n < RandomCycles; n++) begin
      random_op();
      if (n % 50000 == 49999) begin
        $display("unit_counter: %0d cycles, %0d reads checked, %0d errors", n + 1, reads_checked,
                 errors);
      end
    end

    $display("unit_counter: reading back every rule used");
    for (int f = 0; f < 4; f++) raw_read(focus[f]);
    for (int f = 0; f < 4; f++) read(focus[f], 0);
    for (int i = 100; i < 105; i++) read(13'(i), 0);
    for (int i = 200; i < 202; i++) read(13'(i), 0);
    for (int i = 300; i < 302; i++) read(13'(i), 0);
    for (int i = 400; i < 405; i++) read(13'(i), 0);
    for (int i = 500; i < 502; i++) read(13'(i), 0);
    repeat (8) idle();

    $display(
        "unit_counter: %0d operations, %0d reads checked, %0d saturations, %0d corrected and %0d uncorrectable events",
        ops_issued, reads_checked, sat_seen, cor_seen, unc_seen);
    if (errors == 0 && sat_seen > 0 && cor_seen > 0 && unc_seen > 0) begin
      $display("PASS unit_counter");
    end else begin
      $display("FAIL unit_counter (%0d errors)", errors);
    end
    $finish;
  end

endmodule
