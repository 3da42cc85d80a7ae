// Four-state run of the update engine

`timescale 1ns / 1ps

module tb_four_state_engine;
  import fa_pkg::*;

  `include "four_state_bench.svh"

  localparam logic [11:0] UncAddrAddr = 12'h01C;
  localparam logic [11:0] GuardCountAddr = 12'h028;
  localparam logic [11:0] CorAddrAddr = 12'h038;
  localparam logic [11:0] RangeLimitAddr = 12'h00C;
  localparam logic [11:0] WalkStatusAddr = 12'h158;
  localparam logic [11:0] PartCfgAddr = 12'h060;
  localparam logic [11:0] HardAddrAddr = 12'h070;
  localparam logic [31:0] CtrlWalk = 32'h4;
  localparam logic [31:0] EccClear = 32'h0000_0101;
  localparam int unsigned CorrectedIrqBit = 5;
  localparam int unsigned UncorrectableIrqBit = 1;
  localparam int unsigned HardErrorIrqBit = 6;
  localparam int unsigned EngineBusyBit = 1;
  localparam int unsigned WalkCycles = 20000;
  localparam int unsigned FixCycles = 200;

  localparam logic [3:0] StatusTableFull = 4'd3;
  localparam logic [3:0] StatusNoRange = 4'd4;
  localparam logic [3:0] StatusEcc = 4'd7;

  // Completion flags
  localparam logic [3:0] FlagsClean = 4'b0000;
  localparam logic [3:0] FlagsUncorrectable = 4'b0100;
  localparam logic [3:0] FlagsCorrected = 4'b1000;

  // ECC sources
  localparam logic [2:0] SourceSlot = 3'd0;
  localparam logic [2:0] SourceAction = 3'd1;
  localparam logic [2:0] SourceCounter = 3'd2;
  localparam logic [2:0] SourceScrubSlot = 3'd3;
  localparam logic [2:0] SourceDirectory = 3'd5;
  localparam logic [2:0] SourceLink = 3'd6;

  // Buckets of the relocation chain in partition 0: A buckets sit in bank 0 and B buckets in
  // bank 1. The sink pair is filled first, so that a rule with one bucket in it lands in the other.
  localparam logic [7:0] BucketA0 = 8'h20;
  localparam logic [7:0] BucketB0 = 8'h21;
  localparam logic [7:0] BucketB1 = 8'h22;
  localparam logic [7:0] BucketA2 = 8'h23;
  localparam logic [7:0] BucketB3 = 8'h24;
  localparam logic [7:0] BucketA4 = 8'h25;
  localparam logic [7:0] SinkA = 8'h30;
  localparam logic [7:0] SinkB = 8'h31;
  localparam logic [7:0] RangeA = 8'h40;
  localparam logic [7:0] RangeB = 8'h41;
  localparam logic [7:0] LateA = 8'h48;
  localparam logic [7:0] LateB = 8'h49;
  localparam logic [7:0] PairA = 8'h90;
  localparam logic [7:0] PairB = 8'h91;
  localparam logic [7:0] PairC = 8'h92;
  localparam logic [7:0] PairSinkA = 8'h98;
  localparam logic [7:0] PairSinkB = 8'h99;
  localparam logic [7:0] CheckerA = 8'h60;
  localparam logic [7:0] CheckerB = 8'h80;

  localparam logic [31:0] Source = 32'h0A01_0203;
  localparam logic [111:0] SourceV6 = 112'h2001_0DB8_0000_0000_0000_0000_0000;
  localparam logic [111:0] DestinationV6 = 112'h2001_0DB8_FFFF_0000_0000_0000_0000;
  localparam logic [13:0] Frame = 14'd64;
  localparam logic [12:0] FirstRule = 13'd32;
  localparam logic [10:0] ActionChain = 11'd21;
  localparam logic [10:0] ActionFill = 11'd22;
  localparam logic [10:0] ActionRange = 11'd23;

  // Words planted with errors, none of them used by a rule
  localparam logic [10:0] ActionSingle = 11'h050;
  localparam logic [10:0] ActionDouble = 11'h060;
  localparam logic [12:0] CounterSingle = 13'h070;
  localparam logic [12:0] CounterDouble = 13'h008;
  localparam logic [12:0] DirDouble = 13'd5;
  localparam logic [12:0] LinkSingle = 13'd2;
  localparam logic [12:0] LinkDouble = 13'd7;
  localparam logic [12:0] WalkEnd = 13'd96;

  // Rules installed, by rule number
  logic        [31:0] rule_dst          [int];
  logic       [127:0] rule_source_v6    [int];
  logic       [127:0] rule_dst_v6       [int];
  fa_action_t         rule_action       [int];
  int unsigned        hits              [int];
  logic        [12:0] next_rule;

  fa_action_t         action_chain;
  fa_action_t         action_fill;
  fa_action_t         action_range;
  fa_action_t         default_v4;
  fa_action_t         failsafe_v4;

  // Monitor state
  int unsigned        accept_cycles     [$];
  int unsigned        outstanding;
  int unsigned        last_take;
  bit                 head_seen;
  bit                 previous_waiting;
  fa_result_t         previous_result;
  bit                 keys_allowed;
  bit                 strict_ready;
  int unsigned        credit_stalls;
  bit                 guard_watch;
  int unsigned        last_lost;
  int unsigned        lost_cycles;
  bit                 stop_stream;
  int unsigned        hard_count;

  // Multiplying by x + 1 is a bijection of the field, so exactly one low byte fits each pair
  function automatic logic [15:0] gathered_for(input logic [7:0] bucket_a,
                                               input logic [7:0] bucket_b);
    for (int low = 0; low < 256; low++) begin
      if ((xtime(8'(low)) ^ 8'(low)) == (bucket_a ^ bucket_b)) begin
        return {8'(low) ^ bucket_a, 8'(low)};
      end
    end
    return 'x;
  endfunction

  function automatic logic [12:0] slot_address(input int unsigned bank, input logic [7:0] bucket,
                                               input int unsigned slot);
    return {3'(bank), bucket, 2'(slot)};
  endfunction

  function automatic fa_key_t key_of(input logic [12:0] rule);
    if (rule_source_v6.exists(rule)) begin
      return ipv6_key(rule_source_v6[rule], rule_dst_v6[rule], Frame);
    end
    return ipv4_key(Source, rule_dst[rule], Frame);
  endfunction

  function automatic fa_result_t hit_of(input logic [12:0] rule);
    return result_of(rule_action[rule], 1'b1, rule, COLOR_NONE);
  endfunction

  function automatic fa_result_t failsafe_result();
    fa_result_t value;
    value       = result_of(failsafe_v4, 1'b0, '0, COLOR_NONE);
    value.error = 1'b1;
    return value;
  endfunction

  // Forget every key and result in flight
  function automatic void clear_traffic();
    expected_results.delete();
    expected_names.delete();
    accept_cycles.delete();
    outstanding      = 0;
    last_take        = 0;
    head_seen        = 1'b0;
    previous_waiting = 1'b0;
  endfunction

  // Check the control outputs on every falling edge from the assertion of the reset on
  always @(negedge clk) begin
    if (checking) begin
      cycle++;
      expect_known("key_ready_o", 64'(key_ready));
      expect_known("result_valid_o", 64'(result_valid));
      expect_known("apb_pready_o", 64'(pready));
      expect_known("apb_pslverr_o", 64'(pslverr));
      expect_known("irq_o", 64'(irq));
      if (in_reset) begin
        expect_known("apb_prdata_o", 64'(prdata));
        if (key_ready !== 1'b0 || result_valid !== 1'b0 || pready !== 1'b0 || irq !== 1'b0 ||
            pslverr !== 1'b0 || prdata !== '0) begin
          fail("an output is not low in reset");
        end
      end else begin
        if (psel === 1'b1 && penable === 1'b1 && pwrite === 1'b0 && pready === 1'b1) begin
          expect_known("apb_prdata_o", 64'(prdata));
        end
        if (result_valid === 1'b1) begin
          expect_known("result_o", 64'(result));
        end
        check_result_port();
        check_key_port();
      end
    end
  end

  // Result port: hold while waiting, latency, order and value
  task automatic check_result_port();
    int unsigned due;

    if (previous_waiting && (result_valid !== 1'b1 || result !== previous_result)) begin
      fail($sformatf("result %h was not held until taken (valid %b, result %h)", previous_result,
                     result_valid, result));
    end

    if (result_valid === 1'b1 && !head_seen) begin
      head_seen = 1'b1;
      if (accept_cycles.size() == 0) begin
        fail($sformatf("result %h without a key outstanding", result));
      end else begin
        due = accept_cycles[0] + Latency;
        if (cycle < due || (last_take < due && cycle != due)) begin
          fail($sformatf("result of the key accepted in cycle %0d is valid in cycle %0d",
                         accept_cycles[0], cycle));
        end
      end
    end

    previous_waiting = result_valid === 1'b1 && result_ready !== 1'b1;
    previous_result  = result;
    if (result_valid === 1'b1 && result_ready === 1'b1) begin
      results_seen++;
      head_seen = 1'b0;
      last_take = cycle;
      if (accept_cycles.size() != 0) begin
        void'(accept_cycles.pop_front());
      end
      if (expected_results.size() == 0) begin
        fail($sformatf("unexpected result %h", result));
      end else begin
        if (result !== expected_results[0]) begin
          fail($sformatf("result of %s is %h, expected %h", expected_names[0], result,
                         expected_results[0]));
        end
        void'(expected_results.pop_front());
        void'(expected_names.pop_front());
      end
    end
  endtask

  // Key port: credits, guard spacing and keys refused while the block may not take them.
  // The outstanding count is taken before this cycle's handshakes, as the credit rule counts it.
  task automatic check_key_port();
    if (key_ready === 1'b1 && outstanding >= ResultFifoDepth) begin
      fail($sformatf("key_ready_o is high with %0d keys outstanding", outstanding));
    end
    if (strict_ready && key_ready !== (outstanding < ResultFifoDepth)) begin
      fail($sformatf("key_ready_o is %b with %0d keys outstanding and no operation waiting",
                     key_ready, outstanding));
    end
    if (key_valid === 1'b1 && key_ready === 1'b0 && outstanding >= ResultFifoDepth) begin
      credit_stalls++;
    end
    if (guard_watch && key_valid === 1'b1 && key_ready === 1'b0 && result_ready === 1'b1) begin
      lost_cycles++;
      if (last_lost != 0 && cycle - last_lost < 64) begin
        fail($sformatf("key cycles lost in cycles %0d and %0d", last_lost, cycle));
      end
      last_lost = cycle;
    end

    if (result_valid === 1'b1 && result_ready === 1'b1 && outstanding != 0) begin
      outstanding--;
    end
    if (key_valid === 1'b1 && key_ready === 1'b1) begin
      if (!keys_allowed) begin
        fail("a key is accepted before the block is enabled");
      end
      accept_cycles.push_back(cycle);
      outstanding++;
    end
  endtask

  // Queue a key's expected result and count its hit
  function automatic void expect_key(input string name, input fa_result_t expected);
    expected_results.push_back(expected);
    expected_names.push_back(name);
    if (expected.hit === 1'b1) begin
      hits[int'(expected.rule)]++;
    end
  endfunction

  // Offer keys back to back, holding key_valid high, until count keys are taken or, with
  // count 0, until stop_stream is set
  task automatic stream_keys(input logic [12:0] rules[$], input int unsigned count);
    int unsigned sent;
    sent = 0;
    @(posedge clk);
    key_valid <= 1'b1;
    key       <= key_of(rules[0]);
    forever begin
      do @(negedge clk); while (key_ready !== 1'b1 && !stop_stream);
      if (key_ready !== 1'b1) begin
        break;
      end
      expect_key($sformatf("rule %0d", rules[sent%rules.size()]), hit_of(rules[sent%rules.size()]));
      sent++;
      @(posedge clk);
      if ((count != 0 && sent == count) || (count == 0 && stop_stream)) begin
        break;
      end
      key <= key_of(rules[sent%rules.size()]);
    end
    key_valid <= 1'b0;
    key       <= 'x;
  endtask

  // Insert an IPv4 rule whose copy has buckets a and b, and check the slot it takes
  task automatic insert_rule(input string name, input logic [7:0] bucket_a,
                             input logic [7:0] bucket_b, input logic [10:0] action_index,
                             input fa_action_t action, input int unsigned bank,
                             input logic [7:0] bucket, input int unsigned slot,
                             output logic [12:0] rule);
    logic [15:0] gathered;
    gathered = gathered_for(bucket_a, bucket_b);
    rule = next_rule;
    next_rule++;
    rule_dst[rule]    = {3'd0, rule, gathered};
    rule_action[rule] = action;
    hits[rule]        = 0;
    insert_args(rule, action_index, PROFILE_IPV4, 128'(Source), 128'(rule_dst[rule]), 8'd32);
    run_command($sformatf("INSERT %s rule %0d", name, rule), OpInsert, StatusDone);
    expect_slot(name, slot_address(bank, bucket, slot), rule, bank[0] ? bucket_a : bucket_b);
  endtask

  // Insert an IPv6 rule of partition 1 whose copy has buckets a and b, and check the pair it
  // takes
  task automatic insert_pair(input string name, input logic [7:0] bucket_a,
                             input logic [7:0] bucket_b, input int unsigned bank,
                             input logic [7:0] bucket, input int unsigned slot,
                             output logic [12:0] rule);
    rule = next_rule;
    next_rule++;
    rule_source_v6[rule] = {SourceV6, gathered_for(bucket_a, bucket_b)};
    rule_dst_v6[rule]    = {DestinationV6, 3'd0, rule};
    rule_action[rule]    = action_chain;
    hits[rule]           = 0;
    insert_args(rule, ActionChain, PROFILE_IPV6, rule_source_v6[rule], rule_dst_v6[rule], 8'd128);
    run_command($sformatf("INSERT %s rule %0d", name, rule), OpInsert, StatusDone);
    expect_pair(name, slot_address(bank, bucket, slot), rule, bank[0] ? bucket_a : bucket_b);
  endtask

  // Read word 2 of a slot: state, kind, rule, action, alternate bucket and check bits
  task automatic read_slot_top(input logic [12:0] address, output logic [31:0] low,
                               output logic [31:0] high);
    clear_args();
    arg[0] = {14'd0, 2'd2, 3'd0, address};
    run_command($sformatf("RAW_SLOT_READ %h", address), OpRawSlotRead, StatusDone);
    low  = cpl_data[0];
    high = cpl_data[1];
  endtask

  task automatic expect_slot(input string name, input logic [12:0] address,
                             input logic [12:0] rule, input logic [7:0] alternate);
    logic [31:0] low;
    logic [31:0] high;
    read_slot_top(address, low, high);
    if (low[28:16] !== rule || high[9:8] !== SLOT_VALID || high[11:10] !== KIND_IPV4 ||
        high[19:12] !== alternate || cpl_flags !== FlagsClean) begin
      fail($sformatf({"%s: slot %h holds rule %0d, state %0d, kind %0d, alternate %h, flags %b, ",
                      "expected rule %0d in state 2 with alternate %h"}, name, address, low[28:16],
                     high[9:8], high[11:10], high[19:12], cpl_flags, rule, alternate));
    end
  endtask

  // Both halves of an IPv6 copy, valid, with one rule number and alternate bucket
  task automatic expect_pair(input string name, input logic [12:0] address,
                             input logic [12:0] rule, input logic [7:0] alternate);
    logic [31:0] low;
    logic [31:0] high;
    for (int half = 0; half < 2; half++) begin
      read_slot_top(address + 13'(half), low, high);
      if (low[28:16] !== rule || high[9:8] !== SLOT_VALID ||
          high[11:10] !== (half == 0 ? KIND_IPV6_FIRST : KIND_IPV6_SECOND) ||
          high[19:12] !== alternate || cpl_flags !== FlagsClean) begin
        fail($sformatf({"%s: slot %h holds rule %0d, state %0d, kind %0d, alternate %h, ",
                        "flags %b, expected half %0d of rule %0d with alternate %h"}, name,
                       address + 13'(half), low[28:16], high[9:8], high[11:10], high[19:12],
                       cpl_flags, half, rule, alternate));
      end
    end
  endtask

  // Directory entry of a rule with one copy
  task automatic expect_directory(input string name, input logic [12:0] rule, input logic is_tcam,
                                  input logic [12:0] head, input logic [4:0] len_range,
                                  input logic [4:0] sport_range);
    logic [38:0] entry;
    entry = {7'd1, len_range, 5'd0, sport_range, is_tcam, head,
             rule_source_v6.exists(rule) ? PROFILE_IPV6 : PROFILE_IPV4, 1'b1};
    clear_args();
    arg[0] = 32'(rule);
    run_command($sformatf("RAW_DIR_READ %s", name), OpRawDirRead, StatusDone);
    if (cpl_data[0] !== entry[31:0] || cpl_data[1] !== 32'(entry[38:32]) ||
        cpl_flags !== FlagsClean) begin
      fail($sformatf("%s: directory entry %h %h flags %b, expected %h", name, cpl_data[1],
                     cpl_data[0], cpl_flags, entry));
    end
  endtask

  task automatic expect_counter(input string name, input logic [12:0] rule,
                                input logic [63:0] packets, input logic [63:0] bytes,
                                input logic [3:0] flags);
    clear_args();
    arg[0] = 32'(rule);
    run_command($sformatf("READ_CNT %s", name), OpReadCnt, StatusDone);
    expect_data($sformatf("READ_CNT %s", name), '{packets[31:0], packets[63:32], bytes[31:0],
                bytes[63:32]}, flags);
  endtask

  task automatic expect_ecc(input string name, input logic [31:0] unc_count,
                            input logic [31:0] cor_count, input logic [31:0] status,
                            input logic [12:0] unc_address, input logic [12:0] cor_address);
    logic [31:0] value;
    $display("Checking ECC registers after %s", name);
    expect_register("UNC_COUNT", UncCountAddr, unc_count);
    expect_register("COR_COUNT", CorCountAddr, cor_count);
    expect_register("ECC_STATUS", EccStatusAddr, status);
    if (status[0]) begin
      expect_register("UNC_ADDR", UncAddrAddr, 32'(unc_address));
    end
    if (status[8]) begin
      expect_register("COR_ADDR", CorAddrAddr, 32'(cor_address));
    end
    expect_register("HARD_COUNT", HardCountAddr, hard_count);
    expect_register("FIX_DROPS", FixDropsAddr, '0);
    apb_read(IrqStatusAddr, value);
    if (value[UncorrectableIrqBit] !== (unc_count != 0) ||
        value[CorrectedIrqBit] !== (cor_count != 0) ||
        value[HardErrorIrqBit] !== (hard_count != 0)) begin
      fail($sformatf("%s: IRQ_STATUS reads %h", name, value));
    end
  endtask

  // Flip check bits of word 2 of a slot by a raw-mode write and check the decoder's outcome
  task automatic plant_slot(input logic [12:0] address, input logic [31:0] flip_high,
                            input logic [3:0] outcome, output logic [31:0] clean_high);
    logic [31:0] low;
    logic [31:0] planted;
    read_slot_top(address, low, clean_high);
    clear_args();
    arg[0] = {7'd0, 1'b1, 6'd0, 2'd2, 3'd0, address};
    arg[1] = low;
    arg[2] = clean_high ^ flip_high;
    run_command($sformatf("RAW_SLOT_WRITE raw %h", address), OpRawSlotWrite, StatusDone);
    read_slot_top(address, low, planted);
    if (cpl_flags !== outcome || planted !== (clean_high ^ flip_high)) begin
      fail($sformatf("slot %h planted reads %h flags %b", address, planted, cpl_flags));
    end
  endtask

  // Write an action encoded, then again raw with flipped check bits
  task automatic plant_action(input logic [10:0] index, input fa_action_t action,
                              input logic [6:0] flip, input logic [3:0] outcome,
                              output logic [6:0] check);
    clear_args();
    arg[0] = 32'(index);
    arg[1] = 32'(action);
    run_command("WRITE_ACTION", OpWriteAction, StatusDone);
    clear_args();
    arg[0] = 32'(index);
    run_command("READ_ACTION", OpReadAction, StatusDone);
    check = cpl_data[1][6:0];
    clear_args();
    arg[0] = {15'd0, 1'b1, 5'd0, index};
    arg[1] = 32'(action);
    arg[2] = 32'(check ^ flip);
    run_command("WRITE_ACTION raw", OpWriteAction, StatusDone);
    clear_args();
    arg[0] = 32'(index);
    run_command("READ_ACTION planted", OpReadAction, StatusDone);
    expect_data("READ_ACTION planted", '{32'(action), 32'(check ^ flip), 32'd0, 32'd0}, outcome);
  endtask

  // Write a counter pair encoded, then again raw with flipped check bits
  task automatic plant_counter(input logic [12:0] rule, input logic [31:0] packets,
                               input logic [31:0] bytes, input logic [7:0] flip_packets,
                               input logic [7:0] flip_bytes, output logic [7:0] check_packets,
                               output logic [7:0] check_bytes);
    clear_args();
    arg[0] = 32'(rule);
    arg[1] = packets;
    arg[3] = bytes;
    run_command("RAW_CNT_WRITE", OpRawCntWrite, StatusDone);
    clear_args();
    arg[0] = 32'(rule);
    run_command("RAW_CNT_READ packets", OpRawCntRead, StatusDone);
    check_packets = cpl_data[2][15:8];
    arg[0] = {15'd0, 1'b1, 3'd0, rule};
    run_command("RAW_CNT_READ bytes", OpRawCntRead, StatusDone);
    check_bytes = cpl_data[2][15:8];
    clear_args();
    arg[0] = {15'd0, 1'b1, 3'd0, rule};
    arg[1] = packets;
    arg[3] = bytes;
    arg[5] = {16'd0, check_bytes ^ flip_bytes, check_packets ^ flip_packets};
    run_command("RAW_CNT_WRITE raw", OpRawCntWrite, StatusDone);
  endtask

  // Flip check bits of a directory entry or a slot's link word by a raw-mode write
  task automatic plant_directory(input logic [12:0] rule, input logic [6:0] flip,
                                 input logic [3:0] outcome, output logic [6:0] check);
    logic [31:0] low;
    logic [31:0] high;
    clear_args();
    arg[0] = 32'(rule);
    run_command("RAW_DIR_READ", OpRawDirRead, StatusDone);
    low   = cpl_data[0];
    high  = cpl_data[1];
    check = cpl_data[2][6:0];
    clear_args();
    arg[0] = {7'd0, 1'b1, 11'd0, rule};
    arg[1] = low;
    arg[2] = high;
    arg[3] = 32'(check ^ flip);
    run_command("RAW_DIR_WRITE raw", OpRawDirWrite, StatusDone);
    clear_args();
    arg[0] = 32'(rule);
    run_command("RAW_DIR_READ planted", OpRawDirRead, StatusDone);
    expect_data("RAW_DIR_READ planted", '{low, high, 32'(check ^ flip), 32'd0}, outcome);
  endtask

  task automatic plant_link(input logic [12:0] address, input logic [6:0] flip,
                            input logic [3:0] outcome, output logic [6:0] check);
    logic [31:0] link;
    clear_args();
    arg[0] = 32'(address);
    run_command("RAW_LINK_READ", OpRawLinkRead, StatusDone);
    link  = cpl_data[0];
    check = cpl_data[1][6:0];
    clear_args();
    arg[0] = {7'd0, 1'b1, 11'd0, address};
    arg[1] = link;
    arg[2] = 32'(check ^ flip);
    run_command("RAW_LINK_WRITE raw", OpRawLinkWrite, StatusDone);
    clear_args();
    arg[0] = 32'(address);
    run_command("RAW_LINK_READ planted", OpRawLinkRead, StatusDone);
    expect_data("RAW_LINK_READ planted", '{link, 32'(check ^ flip), 32'd0, 32'd0}, outcome);
  endtask

  // Run the scrubber until its pass count reaches passes, reading SCRUB_STATUS back to back so
  // that it stops within a few buckets of the pass end
  task automatic scrub_until(input int unsigned passes);
    logic [31:0] value;
    int unsigned waited;
    $display("Scrubbing from cycle %0d", cycle);
    apb_write(CtrlAddr, CtrlEnable | CtrlScrub);
    waited = 0;
    do begin
      apb_read(ScrubStatusAddr, value);
      waited += 3;
    end while (value[31:16] < passes && !$isunknown(value) && waited < ScrubCycles);
    apb_write(CtrlAddr, CtrlEnable);
    $display("SCRUB_STATUS %h in cycle %0d", value, cycle);
    if ($isunknown(value) || value[31:16] != passes) begin
      fail($sformatf("scrub pass %0d did not end", passes));
    end
    repeat (FixCycles) @(posedge clk);
  endtask

  task automatic reset_from_unknown();
    logic [31:0] status;
    logic [31:0] value;
    int unsigned waited;

    rst_n        = 1'b1;
    key_valid    = 1'b0;
    key          = 'x;
    result_ready = 1'b1;
    psel         = 1'b0;
    penable      = 1'b0;
    pwrite       = 1'b0;
    paddr        = 'x;
    pwdata       = 'x;
    pstrb        = 'x;
    pprot        = '0;
    tag          = '0;
    #(Period / 4);
    rst_n    = 1'b0;
    in_reset = 1'b1;
    checking = 1'b1;
    $display("Reset for %0d cycles from unknown state", ResetCycles);
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    #(Period / 4);
    rst_n    = 1'b1;
    in_reset = 1'b0;
    $display("Reset released in cycle %0d", cycle);

    expect_register("ID", IdAddr, IdValue);
    waited = 0;
    do begin
      repeat (256) @(posedge clk);
      waited += 256;
      apb_read(StatusAddr, status);
    end while (status[InitBusyBit] !== 1'b0 && waited < InitCycles);
    $display("STATUS %h after %0d cycles", status, waited);
    if (status !== '0) begin
      fail($sformatf("STATUS reads %h after the initialization", status));
    end
    apb_read(IrqStatusAddr, value);
    if (value[InitDoneBit] !== 1'b1) begin
      fail($sformatf("IRQ_STATUS reads %h without INIT_DONE", value));
    end
    keys_allowed = 1'b1;
    apb_write(CtrlAddr, CtrlEnable);
  endtask

  initial begin
    logic [12:0] sink[8];
    logic [12:0] fill_a4[3];
    logic [12:0] fill_b3[3];
    logic [12:0] fill_a2[3];
    logic [12:0] fill_b1[3];
    logic [12:0] fill_a0[3];
    logic [12:0] fill_b0[4];
    logic [12:0] r1;
    logic [12:0] r2;
    logic [12:0] r3;
    logic [12:0] r4;
    logic [12:0] rule_new;
    logic [12:0] rule_tcam;
    logic [12:0] rule_range;
    logic [12:0] rule_late;
    logic [12:0] rule_checker[18];
    logic [12:0] pair_sink[4];
    logic [12:0] pair_fill[3];
    logic [12:0] pair_resident;
    logic [12:0] pair_new;
    logic [12:0] rule_spilled;
    logic [12:0] traffic[$];
    logic [31:0] value;
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] clean_new;
    logic [31:0] clean_fill;
    logic [6:0] check_action;
    logic [6:0] check_directory;
    logic [6:0] check_link;
    logic [7:0] check_packets;
    logic [7:0] check_bytes;
    logic [7:0] check_unused;
    logic [31:0] occupied;
    fa_action_t action_single;
    fa_action_t action_double;
    fa_key_t key_value;
    int unsigned waited;
    int unsigned unc_count;
    int unsigned cor_count;

    // Check the hash functions against the values that the specification lists
    if (hash0(16'h1234) !== 8'h26 || hash1(16'h1234) !== 8'h7A || hash0(16'h00FF) !== 8'hFF ||
        hash1(16'h00FF) !== 8'hE3 || hash0(16'h8001) !== 8'h81 || hash1(16'h8001) !== 8'h82 ||
        hash0(16'hABCD) !== 8'h66 || hash1(16'hABCD) !== 8'h2C) begin
      fail("the testbench's hash functions do not give the listed values");
    end
    for (int pair = 0; pair < 16; pair++) begin
      if (hash0(gathered_for(8'(17 * pair), 8'(pair))) !== 8'(17 * pair) ||
          hash1(gathered_for(8'(17 * pair), 8'(pair))) !== 8'(pair)) begin
        fail("gathered_for does not invert the hash functions");
      end
    end

    clear_traffic();
    reset_from_unknown();
    next_rule = FirstRule;

    // Partition 0 gathers IPv4 destination address bits 15:0
    $display("Phase: set up partition 0 and the actions (cycle %0d)", cycle);
    clear_args();
    arg[0] = {22'd0, 1'b0, 1'b1, 6'd0, 2'd0};
    for (int k = 0; k < 8; k++) begin
      arg[1+k] = {7'd0, 9'(2 * k + 1), 7'd0, 9'(2 * k)};
    end
    run_command("SETUP_PARTITION", OpSetupPartition, StatusDone);

    action_chain = '0;
    action_chain.permit = 1'b1;
    action_chain.redirect_en = 1'b1;
    action_chain.redirect_port = 6'd9;
    action_fill = '0;
    action_fill.permit = 1'b1;
    action_fill.mirror_en = 1'b1;
    action_fill.mirror_session = 3'd3;
    action_range = '0;
    action_range.permit = 1'b1;
    action_range.dscp_en = 1'b1;
    action_range.dscp = 6'h11;
    default_v4 = '0;
    default_v4.cpu_copy = 1'b1;
    default_v4.redirect_en = 1'b1;
    default_v4.redirect_port = 6'd33;
    failsafe_v4 = '0;
    failsafe_v4.mirror_en = 1'b1;
    failsafe_v4.mirror_session = 3'd7;
    clear_args();
    arg[0] = 32'(ActionChain);
    arg[1] = 32'(action_chain);
    run_command("WRITE_ACTION chain", OpWriteAction, StatusDone);
    arg[0] = 32'(ActionFill);
    arg[1] = 32'(action_fill);
    run_command("WRITE_ACTION fill", OpWriteAction, StatusDone);
    arg[0] = 32'(ActionRange);
    arg[1] = 32'(action_range);
    run_command("WRITE_ACTION range", OpWriteAction, StatusDone);
    clear_args();
    arg[0] = 32'b000;
    arg[1] = 32'(default_v4);
    run_command("WRITE_DEFAULT IPv4", OpWriteDefault, StatusDone);
    arg[0] = 32'b010;
    arg[1] = 32'(failsafe_v4);
    run_command("WRITE_DEFAULT IPv4 fail-safe", OpWriteDefault, StatusDone);

    // Fill the sink pair. Loads tie on every other insert, so the copies alternate from A.
    $display("Phase: build a relocation chain of four moves (cycle %0d)", cycle);
    for (int i = 0; i < 8; i++) begin
      insert_rule("sink", SinkA, SinkB, ActionFill, action_fill, i % 2, i % 2 ? SinkB : SinkA,
                  i / 2, sink[i]);
    end

    // Build the chain from its far end. Each chain rule lands in an empty bucket of its pair
    // and takes slot 0, and fillers paired with a full sink bucket close the bucket behind it.
    for (int i = 0; i < 3; i++) begin
      insert_rule("fill A4", BucketA4, SinkB, ActionFill, action_fill, 0, BucketA4, i, fill_a4[i]);
    end
    insert_rule("r4", BucketA4, BucketB3, ActionChain, action_chain, 1, BucketB3, 0, r4);
    for (int i = 0; i < 3; i++) begin
      insert_rule("fill B3", SinkA, BucketB3, ActionFill, action_fill, 1, BucketB3, i + 1,
                  fill_b3[i]);
    end
    insert_rule("r3", BucketA2, BucketB3, ActionChain, action_chain, 0, BucketA2, 0, r3);
    for (int i = 0; i < 3; i++) begin
      insert_rule("fill A2", BucketA2, SinkB, ActionFill, action_fill, 0, BucketA2, i + 1,
                  fill_a2[i]);
    end
    insert_rule("r2", BucketA2, BucketB1, ActionChain, action_chain, 1, BucketB1, 0, r2);
    for (int i = 0; i < 3; i++) begin
      insert_rule("fill B1", SinkA, BucketB1, ActionFill, action_fill, 1, BucketB1, i + 1,
                  fill_b1[i]);
    end
    insert_rule("r1", BucketA0, BucketB1, ActionChain, action_chain, 0, BucketA0, 0, r1);
    for (int i = 0; i < 3; i++) begin
      insert_rule("fill A0", BucketA0, SinkB, ActionFill, action_fill, 0, BucketA0, i + 1,
                  fill_a0[i]);
    end
    for (int i = 0; i < 4; i++) begin
      insert_rule("fill B0", SinkA, BucketB0, ActionFill, action_fill, 1, BucketB0, i,
                  fill_b0[i]);
    end

    // The new rule finds A0 and B0 full. Every resident of the path but r1 to r4 has its other
    // bucket on the path or full, so the only path is r4 to A4, r3 to B3, r2 to A2, r1 to B1.
    // Keys on the moved rules and on fillers run at full rate while it is placed.
    $display("Phase: insert a rule four moves deep with keys at full rate (cycle %0d)", cycle);
    rule_new = next_rule;
    next_rule++;
    rule_dst[rule_new]    = {3'd0, rule_new, gathered_for(BucketA0, BucketB0)};
    rule_action[rule_new] = action_chain;
    hits[rule_new]        = 0;
    traffic = '{r1, r2, r3, r4, fill_a0[0], fill_b0[1], fill_b1[2], fill_a4[0], sink[3]};
    apb_read(GuardCountAddr, value);
    stop_stream = 1'b0;
    guard_watch = 1'b1;
    last_lost   = 0;
    lost_cycles = 0;
    fork
      stream_keys(traffic, 0);
      begin
        insert_args(rule_new, ActionChain, PROFILE_IPV4, 128'(Source), 128'(rule_dst[rule_new]),
                    8'd32);
        run_command("INSERT four moves", OpInsert, StatusDone);
        stop_stream = 1'b1;
      end
    join
    guard_watch = 1'b0;
    wait_results();
    $display("Keys during the insert: %0d lost cycles", lost_cycles);
    apb_read(GuardCountAddr, low);
    if (low - value == 0 || low - value != lost_cycles) begin
      fail($sformatf("GUARD_COUNT grew by %0d with %0d key cycles lost", low - value,
                     lost_cycles));
    end

    expect_slot("r4 moved", slot_address(0, BucketA4, 3), r4, BucketB3);
    expect_slot("r3 moved", slot_address(1, BucketB3, 0), r3, BucketA2);
    expect_slot("r2 moved", slot_address(0, BucketA2, 0), r2, BucketB1);
    expect_slot("r1 moved", slot_address(1, BucketB1, 0), r1, BucketA0);
    expect_slot("new rule", slot_address(0, BucketA0, 0), rule_new, BucketB0);
    expect_directory("r4", r4, 1'b0, slot_address(0, BucketA4, 3), '0, '0);
    expect_directory("r3", r3, 1'b0, slot_address(1, BucketB3, 0), '0, '0);
    expect_directory("r2", r2, 1'b0, slot_address(0, BucketA2, 0), '0, '0);
    expect_directory("r1", r1, 1'b0, slot_address(1, BucketB1, 0), '0, '0);
    expect_directory("new rule", rule_new, 1'b0, slot_address(0, BucketA0, 0), '0, '0);
    for (int b = 0; b < 8; b++) begin
      expect_register($sformatf("BANK_OCC[%0d]", b), BankOccAddr + 12'(4 * b), b < 2 ? 16 : 0);
    end
    foreach (traffic[i]) begin
      send_key("moved or filler", key_of(traffic[i]), hit_of(traffic[i]));
      hits[traffic[i]]++;
    end
    send_key("new rule", key_of(rule_new), hit_of(rule_new));
    hits[rule_new]++;
    wait_results();

    // Partition 1 gathers IPv6 source address bits 15:0. With buckets 0x90 and 0x91 full, the
    // first resident of 0x90 has room in its other bucket, so the new pair takes one move.
    $display("Phase: move an IPv6 pair with keys at full rate (cycle %0d)", cycle);
    clear_args();
    arg[0] = {22'd0, 1'b1, 1'b1, 6'd0, 2'd1};
    for (int k = 0; k < 8; k++) begin
      arg[1+k] = {7'd0, 9'(2 * k + 1), 7'd0, 9'(2 * k)};
    end
    run_command("SETUP_PARTITION IPv6", OpSetupPartition, StatusDone);
    for (int i = 0; i < 4; i++) begin
      insert_pair("IPv6 sink", PairSinkA, PairSinkB, 2 + i % 2, i % 2 ? PairSinkB : PairSinkA,
                  2 * (i / 2), pair_sink[i]);
    end
    insert_pair("IPv6 resident", PairA, PairC, 2, PairA, 0, pair_resident);
    insert_pair("IPv6 fill A", PairA, PairSinkB, 2, PairA, 2, pair_fill[0]);
    insert_pair("IPv6 fill B", PairSinkA, PairB, 3, PairB, 0, pair_fill[1]);
    insert_pair("IPv6 fill B", PairSinkA, PairB, 3, PairB, 2, pair_fill[2]);

    pair_new = next_rule;
    next_rule++;
    rule_source_v6[pair_new] = {SourceV6, gathered_for(PairA, PairB)};
    rule_dst_v6[pair_new]    = {DestinationV6, 3'd0, pair_new};
    rule_action[pair_new]    = action_chain;
    hits[pair_new]           = 0;
    traffic = '{pair_resident, pair_fill[0], pair_fill[1], pair_sink[2], r1};
    stop_stream = 1'b0;
    fork
      stream_keys(traffic, 0);
      begin
        insert_args(pair_new, ActionChain, PROFILE_IPV6, rule_source_v6[pair_new],
                    rule_dst_v6[pair_new], 8'd128);
        run_command("INSERT IPv6 one move", OpInsert, StatusDone);
        stop_stream = 1'b1;
      end
    join
    wait_results();
    expect_pair("IPv6 resident moved", slot_address(3, PairC, 0), pair_resident, PairA);
    expect_pair("new IPv6 rule", slot_address(2, PairA, 0), pair_new, PairB);
    expect_pair("IPv6 fill A kept", slot_address(2, PairA, 2), pair_fill[0], PairSinkB);
    expect_directory("IPv6 resident", pair_resident, 1'b0, slot_address(3, PairC, 0), '0, '0);
    expect_directory("new IPv6 rule", pair_new, 1'b0, slot_address(2, PairA, 0), '0, '0);
    expect_register("BANK_OCC[2]", BankOccAddr + 12'd8, 32'd8);
    expect_register("BANK_OCC[3]", BankOccAddr + 12'd12, 32'd10);
    send_key("new IPv6 rule", key_of(pair_new), hit_of(pair_new));
    hits[pair_new]++;
    send_key("moved IPv6 rule", key_of(pair_resident), hit_of(pair_resident));
    hits[pair_resident]++;
    wait_results();

    // A ninth rule on the sink pair: every resident there has its other bucket on the path
    $display("Phase: spill to the TCAM and take range checkers (cycle %0d)", cycle);
    rule_tcam = next_rule;
    next_rule++;
    rule_dst[rule_tcam]    = {3'd0, rule_tcam, gathered_for(SinkA, SinkB)};
    rule_action[rule_tcam] = action_chain;
    hits[rule_tcam]        = 0;
    insert_args(rule_tcam, ActionChain, PROFILE_IPV4, 128'(Source), 128'(rule_dst[rule_tcam]),
                8'd32);
    run_command("INSERT spilled", OpInsert, StatusDone);
    expect_register("TCAM_OCC", TcamOccAddr, 32'd1);
    expect_directory("spilled rule", rule_tcam, 1'b1, 13'd0, '0, '0);

    // Source ports 1 to 65534 are 30 prefixes, above the limit of 8, so they take checker 0,
    // and the frame length range takes checker 1
    rule_range = next_rule;
    next_rule++;
    rule_dst[rule_range]    = {3'd0, rule_range, gathered_for(RangeA, RangeB)};
    rule_action[rule_range] = action_range;
    hits[rule_range]        = 0;
    insert_args(rule_range, ActionRange, PROFILE_IPV4, 128'(Source), 128'(rule_dst[rule_range]),
                8'd32);
    arg[10] = {16'd65534, 16'd1};
    arg[14] = {2'd0, 14'd1518, 2'd0, 14'd64};
    run_command("INSERT with ranges", OpInsert, StatusDone);
    expect_directory("ranged rule", rule_range, 1'b0, slot_address(0, RangeA, 0), {1'b1, 4'd1},
                     {1'b1, 4'd0});
    read_slot_top(slot_address(0, RangeA, 0), low, high);
    if (low !== {ActionRange[2:0], rule_range, 16'h0003} || high[9:8] !== SLOT_VALID) begin
      fail($sformatf("ranged rule's slot word 2 reads %h %h", high, low));
    end
    clear_args();
    run_command("RAW_RANGE_READ 0", OpRawRangeRead, StatusDone);
    expect_data("RAW_RANGE_READ 0", '{{16'd65534, 16'd1}, {2'd0, 14'd1, 14'd0, 2'd1}, 32'd0, 32'd0},
                FlagsClean);
    arg[0] = 32'd1;
    run_command("RAW_RANGE_READ 1", OpRawRangeRead, StatusDone);
    expect_data("RAW_RANGE_READ 1", '{{16'd1518, 16'd64}, {2'd0, 14'd1, 14'd0, 2'd3}, 32'd0, 32'd0},
                FlagsClean);

    send_key("spilled rule", key_of(rule_tcam), hit_of(rule_tcam));
    hits[rule_tcam]++;
    send_key("ranged rule", key_of(rule_range), hit_of(rule_range));
    hits[rule_range]++;
    key_value = key_of(rule_range);
    key_value.sport = 16'd0;
    send_key("ranged rule, source port 0", key_value, result_of(default_v4, 1'b0, '0, COLOR_NONE));
    key_value.sport = 16'd65535;
    send_key("ranged rule, source port 65535", key_value,
             result_of(default_v4, 1'b0, '0, COLOR_NONE));
    key_value = key_of(rule_range);
    key_value.frame_len = 14'd63;
    send_key("ranged rule, frame of 63 bytes", key_value,
             result_of(default_v4, 1'b0, '0, COLOR_NONE));
    key_value.frame_len = 14'd1518;
    key_value.sport = 16'd65534;
    send_key("ranged rule, frame of 1518 bytes", key_value, hit_of(rule_range));
    hits[rule_range]++;
    wait_results();
    expect_counter("ranged rule", rule_range, 2, 64 + 1518, FlagsClean);

    // Delete releases both checkers, which are written off
    clear_args();
    arg[0] = 32'(rule_range);
    run_command("DELETE ranged rule", OpDelete, StatusDone);
    run_command("RAW_RANGE_READ 0 released", OpRawRangeRead, StatusDone);
    expect_data("RAW_RANGE_READ 0 released", '{32'd0, 32'd0, 32'd0, 32'd0}, FlagsClean);
    arg[0] = 32'd1;
    run_command("RAW_RANGE_READ 1 released", OpRawRangeRead, StatusDone);
    expect_data("RAW_RANGE_READ 1 released", '{32'd0, 32'd0, 32'd0, 32'd0}, FlagsClean);
    send_key("deleted ranged rule", key_of(rule_range),
             result_of(default_v4, 1'b0, '0, COLOR_NONE));
    wait_results();

    // Sixteen rules with frame length ranges of their own take every checker, a seventeenth
    // gets NO_RANGE and changes nothing, and a rule with the first rule's range shares its checker
    $display("Phase: use up the range checkers (cycle %0d)", cycle);
    for (int i = 0; i < 18; i++) begin
      rule_checker[i] = next_rule;
      next_rule++;
      rule_dst[rule_checker[i]]    = {3'd0, rule_checker[i],
                                      gathered_for(CheckerA + 8'(i), CheckerB + 8'(i))};
      rule_action[rule_checker[i]] = action_range;
      hits[rule_checker[i]]        = 0;
      insert_args(rule_checker[i], ActionRange, PROFILE_IPV4, 128'(Source),
                  128'(rule_dst[rule_checker[i]]), 8'd32);
      arg[14] = i < 17 ? {2'd0, 14'(200 + i), 2'd0, 14'(60 - i)} : {2'd0, 14'd200, 2'd0, 14'd60};
      run_command($sformatf("INSERT frame range %0d", i), OpInsert, i == 16 ? StatusNoRange :
                  StatusDone);
    end
    clear_args();
    arg[0] = 32'(rule_checker[16]);
    run_command("RAW_DIR_READ after NO_RANGE", OpRawDirRead, StatusDone);
    expect_data("RAW_DIR_READ after NO_RANGE", '{32'd0, 32'd0, 32'd0, 32'd0}, FlagsClean);
    for (int i = 0; i < 16; i++) begin
      clear_args();
      arg[0] = 32'(i);
      run_command($sformatf("RAW_RANGE_READ %0d", i), OpRawRangeRead, StatusDone);
      expect_data($sformatf("RAW_RANGE_READ %0d", i), '{{16'(200 + i), 16'(60 - i)},
                  {2'd0, 14'(i == 0 ? 2 : 1), 14'd0, 2'd3}, 32'd0, 32'd0}, FlagsClean);
    end
    expect_directory("rule sharing checker 0", rule_checker[17], 1'b0,
                     slot_address(0, CheckerA + 8'd17, 0), {1'b1, 4'd0}, '0);
    expect_register("BANK_OCC[0]", BankOccAddr, 32'd33);
    key_value = key_of(rule_checker[17]);
    key_value.frame_len = 14'd60;
    send_key("rule sharing checker 0", key_value, hit_of(rule_checker[17]));
    key_value.frame_len = 14'd59;
    send_key("rule sharing checker 0, frame of 59 bytes", key_value,
             result_of(default_v4, 1'b0, '0, COLOR_NONE));
    key_value = key_of(rule_checker[15]);
    key_value.frame_len = 14'd215;
    send_key("rule on checker 15", key_value, hit_of(rule_checker[15]));
    wait_results();

    // Keys at full rate with results taken in bursts. No operation waits, so key_ready_o must
    // follow the credits exactly.
    $display("Phase: result backpressure with keys at full rate (cycle %0d)", cycle);
    repeat (50) @(posedge clk);
    traffic = '{rule_new, r1, r2, r3, r4, rule_tcam, fill_a2[1], sink[0]};
    strict_ready  = 1'b1;
    credit_stalls = 0;
    stop_stream   = 1'b0;
    fork
      stream_keys(traffic, 400);
      begin
        automatic int unsigned low_cycles[8] = '{60, 1, 7, 25, 2, 40, 3, 90};
        automatic int unsigned high_cycles[8] = '{3, 1, 2, 10, 1, 1, 30, 4};
        for (int i = 0; i < 24; i++) begin
          @(posedge clk);
          result_ready <= 1'b0;
          repeat (low_cycles[i%8]) @(posedge clk);
          result_ready <= 1'b1;
          repeat (high_cycles[i%8] - 1) @(posedge clk);
        end
      end
    join
    @(posedge clk);
    result_ready <= 1'b1;
    wait_results();
    strict_ready = 1'b0;
    $display("Backpressure: %0d cycles with a key waiting on 25 credits", credit_stalls);
    if (credit_stalls == 0) begin
      fail("backpressure never used up the credits");
    end
    expect_counter("r1", r1, 64'(hits[r1]), 64'(hits[r1] * Frame), FlagsClean);
    expect_counter("new rule", rule_new, 64'(hits[rule_new]), 64'(hits[rule_new] * Frame),
                   FlagsClean);
    expect_counter("spilled rule", rule_tcam, 64'(hits[rule_tcam]), 64'(hits[rule_tcam] * Frame),
                   FlagsClean);

    // A corrected slot gives the rule's result and is repaired. A slot with two flipped check
    // bits gives the fail-safe action with the error flag.
    $display("Phase: errors met by lookups (cycle %0d)", cycle);
    expect_ecc("the table build", 0, 0, 0, 0, 0);
    plant_slot(slot_address(0, BucketA0, 0), 32'h0040_0000, FlagsCorrected, clean_new);
    send_key("new rule on a corrected slot", key_of(rule_new), hit_of(rule_new));
    hits[rule_new]++;
    wait_results();
    repeat (FixCycles) @(posedge clk);
    expect_ecc("a corrected slot", 0, 1, {19'd0, SourceSlot, 10'b01_0000_0000}, 0,
               slot_address(0, BucketA0, 0));
    read_slot_top(slot_address(0, BucketA0, 0), low, high);
    if (high !== clean_new || cpl_flags !== FlagsClean) begin
      fail($sformatf("corrected slot reads %h flags %b after its repair, expected %h", high,
                     cpl_flags, clean_new));
    end

    plant_slot(slot_address(0, BucketA0, 1), 32'h00C0_0000, FlagsUncorrectable, clean_fill);
    send_key("filler on an uncorrectable slot", key_of(fill_a0[0]), failsafe_result());
    send_key("new rule beside an uncorrectable slot", key_of(rule_new), hit_of(rule_new));
    wait_results();
    expect_ecc("an uncorrectable slot", 1, 1,
               {19'd0, SourceSlot, 10'b01_0000_0000} | {27'd0, SourceSlot, 2'b01}, 
               slot_address(0, BucketA0, 1), slot_address(0, BucketA0, 0));
    expect_counter("filler on an uncorrectable slot", fill_a0[0], 64'(hits[fill_a0[0]]),
                   64'(hits[fill_a0[0]] * Frame), FlagsClean);

    // Plant one single and one double error in each word class that the scrubber reads. The
    // action and counter words sit below 256, so the first pass reads them.
    $display("Phase: scrubber repairs (cycle %0d)", cycle);
    apb_write(EccStatusAddr, EccClear);
    plant_slot(slot_address(0, BucketA2, 1), 32'h0000_1000, FlagsCorrected, clean_fill);
    action_single = action_fill;
    action_single.cpu_copy = 1'b1;
    action_double = action_chain;
    action_double.dscp_en = 1'b1;
    plant_action(ActionSingle, action_single, 7'h01, FlagsCorrected, check_action);
    plant_action(ActionDouble, action_double, 7'h06, FlagsUncorrectable, check_unused[6:0]);
    plant_counter(CounterSingle, 32'd5, 32'd1000, 8'h01, 8'h00, check_packets, check_bytes);
    plant_counter(CounterDouble, 32'd7, 32'd700, 8'h00, 8'h03, check_unused, check_unused);
    expect_ecc("planting", 1, 1, 0, 0, 0);

    // Pass 1 reads the words of each class in pointer order. The uncorrectable pair of rule 8
    // is read 24 scrub reads before bucket 0x20, more than its event can lag behind in the
    // counter's stream, so it is recorded first.
    scrub_until(1);
    unc_count = 1 + 3;
    cor_count = 1 + 3;
    expect_ecc("scrub pass 1", unc_count, cor_count,
               {19'd0, SourceScrubSlot, 2'b11, 8'd0} | {27'd0, SourceCounter, 2'b11},
               CounterDouble, slot_address(0, BucketA2, 1));
    read_slot_top(slot_address(0, BucketA2, 1), low, high);
    if (high !== clean_fill || cpl_flags !== FlagsClean) begin
      fail($sformatf("scrubbed slot reads %h flags %b, expected %h", high, cpl_flags, clean_fill));
    end
    clear_args();
    arg[0] = 32'(ActionSingle);
    run_command("READ_ACTION scrubbed", OpReadAction, StatusDone);
    expect_data("READ_ACTION scrubbed", '{32'(action_single), 32'(check_action), 32'd0, 32'd0},
                FlagsClean);
    arg[0] = 32'(ActionDouble);
    run_command("READ_ACTION uncorrectable", OpReadAction, StatusDone);
    if (cpl_flags !== FlagsUncorrectable) begin
      fail($sformatf("uncorrectable action word reads flags %b after the pass", cpl_flags));
    end
    clear_args();
    arg[0] = 32'(CounterSingle);
    run_command("RAW_CNT_READ scrubbed", OpRawCntRead, StatusDone);
    expect_data("RAW_CNT_READ scrubbed", '{32'd5, 32'd0, {16'd0, check_packets, 8'd0}, 32'd0},
                FlagsClean);
    expect_counter("scrubbed pair", CounterSingle, 5, 1000, FlagsClean);
    expect_counter("uncorrectable pair", CounterDouble, 7, 700, FlagsUncorrectable);
    arg[0] = {15'd0, 1'b1, 3'd0, CounterDouble};
    run_command("RAW_CNT_READ uncorrectable pair", OpRawCntRead, StatusDone);
    if (cpl_data[0] !== 32'd700 || cpl_data[2][1] !== 1'b1 || cpl_flags !== FlagsClean) begin
      fail($sformatf("byte word of the uncorrectable pair reads %h %h flags %b", cpl_data[2],
                     cpl_data[0], cpl_flags));
    end

    // Pass 2 reads action words and counter pairs 256 to 511, so only the uncorrectable slot
    // is reported again and nothing is corrected
    apb_write(EccStatusAddr, EccClear);
    scrub_until(2);
    unc_count++;
    expect_ecc("scrub pass 2", unc_count, cor_count,
               {19'd0, SourceScrubSlot, 10'd0} | {27'd0, SourceScrubSlot, 2'b01},
               slot_address(0, BucketA0, 1), 0);

    // The walk reads directory entry p and link word p in step p
    $display("Phase: directory and link walk repairs (cycle %0d)", cycle);
    apb_write(EccStatusAddr, EccClear);
    plant_link(LinkSingle, 7'h01, FlagsCorrected, check_link);
    plant_directory(DirDouble, 7'h03, FlagsUncorrectable, check_unused[6:0]);
    plant_link(LinkDouble, 7'h05, FlagsUncorrectable, check_unused[6:0]);
    plant_directory(r1, 7'h10, FlagsCorrected, check_directory);
    apb_write(CtrlAddr, CtrlEnable | CtrlWalk);
    waited = 0;
    do begin
      apb_read(WalkStatusAddr, value);
      waited += 3;
    end while (value[12:0] < WalkEnd && value[31:16] == 0 && !$isunknown(value) &&
               waited < WalkCycles);
    apb_write(CtrlAddr, CtrlEnable);
    $display("WALK_STATUS %h after %0d cycles", value, waited);
    if ($isunknown(value) || value[12:0] < WalkEnd || value[31:16] != 0) begin
      fail("the walk did not reach its end point");
    end
    repeat (FixCycles) @(posedge clk);
    unc_count += 2;
    cor_count += 2;
    expect_ecc("the walk", unc_count, cor_count,
               {19'd0, SourceLink, 2'b11, 8'd0} | {27'd0, SourceDirectory, 2'b11}, DirDouble,
               LinkSingle);
    clear_args();
    arg[0] = 32'(LinkSingle);
    run_command("RAW_LINK_READ walked", OpRawLinkRead, StatusDone);
    expect_data("RAW_LINK_READ walked", '{32'd0, 32'(check_link), 32'd0, 32'd0}, FlagsClean);
    arg[0] = 32'(LinkDouble);
    run_command("RAW_LINK_READ uncorrectable", OpRawLinkRead, StatusDone);
    expect_data("RAW_LINK_READ uncorrectable", '{32'd0, 32'h05, 32'd0, 32'd0}, FlagsUncorrectable);
    arg[0] = 32'(DirDouble);
    run_command("RAW_DIR_READ uncorrectable", OpRawDirRead, StatusDone);
    expect_data("RAW_DIR_READ uncorrectable", '{32'd0, 32'd0, 32'h03, 32'd0}, FlagsUncorrectable);
    arg[0] = 32'(r1);
    run_command("RAW_DIR_READ walked", OpRawDirRead, StatusDone);
    if (cpl_data[2] !== 32'(check_directory) || cpl_flags !== FlagsClean) begin
      fail($sformatf("walked directory entry reads check bits %h flags %b, expected %h",
                     cpl_data[2], cpl_flags, check_directory));
    end
    expect_directory("r1 after the walk", r1, 1'b0, slot_address(1, BucketB1, 0), '0, '0);

    // Scrubbing is off, so no pass ends and the repaired bucket stays listed. A second upset
    // of the same slot is then recorded as a hard error and left unrepaired.
    $display("Phase: hard error (cycle %0d)", cycle);
    apb_write(EccStatusAddr, EccClear);
    plant_slot(slot_address(0, BucketA2, 0), 32'h0040_0000, FlagsCorrected, clean_new);
    send_key("r2 on a corrected slot", key_of(r2), hit_of(r2));
    hits[r2]++;
    wait_results();
    repeat (FixCycles) @(posedge clk);
    read_slot_top(slot_address(0, BucketA2, 0), low, high);
    if (high !== clean_new || cpl_flags !== FlagsClean) begin
      fail($sformatf("slot of r2 reads %h flags %b after its repair", high, cpl_flags));
    end
    plant_slot(slot_address(0, BucketA2, 0), 32'h0040_0000, FlagsCorrected, clean_new);
    send_key("r2 on a slot upset again", key_of(r2), hit_of(r2));
    hits[r2]++;
    wait_results();
    repeat (FixCycles) @(posedge clk);
    cor_count += 2;
    hard_count = 1;
    expect_ecc("a hard error", unc_count, cor_count,
               {19'd0, SourceSlot, 2'b11, 8'd0} | {27'd0, SourceDirectory, 2'b00}, 0,
               slot_address(0, BucketA2, 0));
    expect_register("HARD_ADDR", HardAddrAddr, {8'd0, 8'b0000_0001, 8'd0, BucketA2});
    read_slot_top(slot_address(0, BucketA2, 0), low, high);
    if (high !== (clean_new ^ 32'h0040_0000) || cpl_flags !== FlagsCorrected) begin
      fail($sformatf("slot of r2 reads %h flags %b after a hard error, expected it unrepaired",
                     high, cpl_flags));
    end

    // A corrected action word gives the rule's action and is repaired
    $display("Phase: lookup of a corrected action word (cycle %0d)", cycle);
    apb_write(EccStatusAddr, EccClear);
    plant_action(ActionChain, action_chain, 7'h01, FlagsCorrected, check_action);
    $display("Key on the corrected action word from cycle %0d", cycle);
    send_key("r1 on a corrected action word", key_of(r1), hit_of(r1));
    hits[r1]++;
    wait_results();
    repeat (FixCycles) @(posedge clk);
    cor_count++;
    expect_ecc("a corrected action word", unc_count, cor_count,
               {19'd0, SourceAction, 10'b01_0000_0000} | {27'd0, SourceDirectory, 2'b00}, 0,
               13'(ActionChain));
    clear_args();
    arg[0] = 32'(ActionChain);
    run_command("READ_ACTION repaired", OpReadAction, StatusDone);
    expect_data("READ_ACTION repaired", '{32'(action_chain), 32'(check_action), 32'd0, 32'd0},
                FlagsClean);

    // A delete meets the uncorrectable slot, reports it and still removes the rule. Commands
    // on a rule whose directory entry is uncorrectable change nothing.
    $display("Phase: errors met by commands (cycle %0d)", cycle);
    apb_read(BankOccAddr, occupied);
    clear_args();
    arg[0] = 32'(fill_a0[0]);
    run_command("DELETE over an uncorrectable slot", OpDelete, StatusEcc);
    expect_data("DELETE over an uncorrectable slot", '{{14'd0, 2'd0, 3'd0,
                slot_address(0, BucketA0, 1)}, 32'd0, 32'd0, 32'd0}, FlagsClean);
    expect_register("BANK_OCC[0]", BankOccAddr, occupied - 1);
    read_slot_top(slot_address(0, BucketA0, 1), low, high);
    if (low !== '0 || high !== '0 || cpl_flags !== FlagsClean) begin
      fail($sformatf("deleted uncorrectable slot reads %h %h flags %b", high, low, cpl_flags));
    end
    send_key("deleted filler", key_of(fill_a0[0]), result_of(default_v4, 1'b0, '0, COLOR_NONE));
    wait_results();
    clear_args();
    arg[0] = 32'(DirDouble);
    run_command("DELETE of an uncorrectable directory entry", OpDelete, StatusEcc);
    expect_data("DELETE of an uncorrectable directory entry", '{{14'd0, 2'd1, 3'd0, DirDouble},
                32'd0, 32'd0, 32'd0}, FlagsClean);
    arg[0] = {5'd0, ActionFill, 3'd0, DirDouble};
    run_command("MODIFY_ACTION of an uncorrectable directory entry", OpModifyAction, StatusEcc);
    arg[0] = {5'd0, ActionFill, 3'd0, r1};
    run_command("MODIFY_ACTION of a walked entry", OpModifyAction, StatusDone);
    rule_action[r1] = action_fill;
    send_key("r1 after MODIFY_ACTION", key_of(r1), hit_of(r1));
    hits[r1]++;
    wait_results();
    expect_ecc("errors met by commands", unc_count, cor_count,
               {19'd0, SourceAction, 10'b01_0000_0000} | {27'd0, SourceDirectory, 2'b00}, 0,
               13'(ActionChain));

    // Rules on the sink pair spill to TCAM entries 1 to 127, and the next one gets TABLE_FULL
    // and changes nothing
    $display("Phase: fill the TCAM (cycle %0d)", cycle);
    for (int i = 1; i <= NumTcamEntries; i++) begin
      rule_spilled = next_rule;
      next_rule++;
      rule_dst[rule_spilled]    = {3'd0, rule_spilled, gathered_for(SinkA, SinkB)};
      rule_action[rule_spilled] = action_fill;
      hits[rule_spilled]        = 0;
      insert_args(rule_spilled, ActionFill, PROFILE_IPV4, 128'(Source),
                  128'(rule_dst[rule_spilled]), 8'd32);
      run_command($sformatf("INSERT spill %0d", i), OpInsert,
                  i < NumTcamEntries ? StatusDone : StatusTableFull);
      if (i == NumTcamEntries - 1) begin
        expect_directory("last spilled rule", rule_spilled, 1'b1, 13'(i), '0, '0);
        send_key("last spilled rule", key_of(rule_spilled), hit_of(rule_spilled));
      end
    end
    expect_register("TCAM_OCC", TcamOccAddr, NumTcamEntries);
    clear_args();
    arg[0] = 32'(rule_spilled);
    run_command("RAW_DIR_READ after TABLE_FULL", OpRawDirRead, StatusDone);
    expect_data("RAW_DIR_READ after TABLE_FULL", '{32'd0, 32'd0, 32'd0, 32'd0}, FlagsClean);
    send_key("rule refused with TABLE_FULL", key_of(rule_spilled),
             result_of(default_v4, 1'b0, '0, COLOR_NONE));
    send_key("first spilled rule", key_of(rule_tcam), hit_of(rule_tcam));
    wait_results();

    // Reset with keys at full rate, an insert running, two commands queued and a read in its
    // access phase
    $display("Phase: reset in mid-traffic (cycle %0d)", cycle);
    traffic = '{r1, r2, r3, r4, rule_new};
    stop_stream = 1'b0;
    fork
      stream_keys(traffic, 0);
    join_none
    rule_late = next_rule;
    next_rule++;
    rule_dst[rule_late]    = {3'd0, rule_late, gathered_for(LateA, LateB)};
    rule_action[rule_late] = action_chain;
    insert_args(rule_late, ActionChain, PROFILE_IPV4, 128'(Source), 128'(rule_dst[rule_late]),
                8'd32);
    for (int i = 0; i < NumArgs; i++) begin
      apb_write(arg_address(i), arg[i]);
    end
    apb_write(CmdAddr, {16'h0, 8'hA1, OpInsert});
    apb_write(CmdAddr, {16'h0, 8'hA2, OpNop});
    apb_write(CmdAddr, {16'h0, 8'hA3, OpNop});
    repeat (40) @(posedge clk);
    apb_read(StatusAddr, value);
    if (value[EngineBusyBit] !== 1'b1) begin
      fail($sformatf("STATUS reads %h without ENGINE_BUSY before the reset", value));
    end

    @(posedge clk);
    psel   <= 1'b1;
    paddr  <= StatusAddr;
    pwrite <= 1'b0;
    @(posedge clk);
    penable <= 1'b1;
    #(Period / 4);
    rst_n       = 1'b0;
    in_reset    = 1'b1;
    stop_stream = 1'b1;
    clear_traffic();
    keys_allowed = 1'b0;
    $display("Reset asserted in cycle %0d", cycle);
    @(posedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
    paddr   <= 'x;
    repeat (ResetCycles - 1) @(posedge clk);

    // The setup phase starts in reset and the access phase is held until the release
    key_valid <= 1'b1;
    key       <= key_of(rule_new);
    psel      <= 1'b1;
    paddr     <= CtrlAddr;
    pwrite    <= 1'b0;
    #(Period / 4);
    rst_n = 1'b1;
    @(posedge clk);
    penable <= 1'b1;
    @(negedge clk);
    if (pready !== 1'b0) begin
      fail("apb_pready_o is high before the reset is released");
    end
    @(posedge clk);
    in_reset = 1'b0;
    $display("Reset released in cycle %0d", cycle + 1);
    @(negedge clk);
    if (pready !== 1'b1 || prdata !== 32'd0 || pslverr !== 1'b0) begin
      fail($sformatf("read of CTRL in the first cycle after the reset: ready %b data %h error %b",
                     pready, prdata, pslverr));
    end
    @(posedge clk);
    penable <= 1'b0;
    paddr   <= StatusAddr;
    @(posedge clk);
    penable <= 1'b1;
    @(negedge clk);
    if (pready !== 1'b1 || prdata !== 32'h0000_0001 || pslverr !== 1'b0) begin
      fail($sformatf("read of STATUS after the reset: ready %b data %h error %b", pready, prdata,
                     pslverr));
    end
    @(posedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
    paddr   <= 'x;

    // Registers are back at their reset values, and the key waits for the enable
    expect_register("CPL_HEAD", CplHeadAddr, '0);
    expect_register("CMD_COUNT", CmdCountAddr, '0);
    expect_register("IRQ_STATUS", IrqStatusAddr, '0);
    expect_register("ECC_STATUS", EccStatusAddr, '0);
    expect_register("UNC_COUNT", UncCountAddr, '0);
    expect_register("COR_COUNT", CorCountAddr, '0);
    expect_register("GUARD_COUNT", GuardCountAddr, '0);
    expect_register("TCAM_OCC", TcamOccAddr, '0);
    expect_register("RANGE_LIMIT", RangeLimitAddr, 32'd8);
    expect_register("SCRUB_STATUS", ScrubStatusAddr, '0);
    expect_register("WALK_STATUS", WalkStatusAddr, '0);
    waited = 0;
    do begin
      repeat (256) @(posedge clk);
      waited += 256;
      apb_read(StatusAddr, value);
    end while (value[InitBusyBit] !== 1'b0 && waited < InitCycles);
    $display("STATUS %h after %0d cycles", value, waited);
    if (value !== '0) begin
      fail($sformatf("STATUS reads %h after the initialization, the queued commands were kept",
                     value));
    end
    expect_register("CPL_HEAD", CplHeadAddr, '0);
    expect_register("CMD_COUNT", CmdCountAddr, '0);
    expect_register("PART_CFG[0]", PartCfgAddr, '0);
    for (int b = 0; b < 8; b++) begin
      expect_register($sformatf("BANK_OCC[%0d]", b), BankOccAddr + 12'(4 * b), '0);
    end
    // Enable keys: the held key misses, because the partitions are disabled, and takes the
    // IPv4 default of all zeros
    keys_allowed = 1'b1;
    fork
      begin
        do @(negedge clk); while (key_ready !== 1'b1);
        expect_key("held key after the reset", '0);
        @(posedge clk);
        key_valid <= 1'b0;
        key       <= 'x;
      end
      apb_write(CtrlAddr, CtrlEnable);
    join
    wait_results();
    expect_counter("new rule after the reset", rule_new, 0, 0, FlagsClean);
    clear_args();
    arg[0] = 32'(rule_new);
    run_command("RAW_DIR_READ after the reset", OpRawDirRead, StatusDone);
    expect_data("RAW_DIR_READ after the reset", '{32'd0, 32'd0, 32'd0, 32'd0}, FlagsClean);
    arg[0] = 32'(rule_late);
    run_command("RAW_DIR_READ of the lost insert", OpRawDirRead, StatusDone);
    expect_data("RAW_DIR_READ of the lost insert", '{32'd0, 32'd0, 32'd0, 32'd0}, FlagsClean);
    expect_register("CMD_COUNT", CmdCountAddr, 32'd3);

    if (errors == 0) begin
      $display("PASS tb_four_state_engine (%0d cycles, %0d commands, %0d results)", cycle,
               completions, results_seen);
    end else begin
      $display("FAIL tb_four_state_engine: %0d errors", errors);
      $fatal(1, "four-state run of the update engine failed");
    end
    $finish;
  end

endmodule
