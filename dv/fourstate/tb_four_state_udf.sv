// Four-state run of the user-defined fields

`timescale 1ns / 1ps

module tb_four_state_udf;
  import fa_pkg::*;

  `include "four_state_bench.svh"

  localparam logic [7:0] OpSetupUdf = 8'h19;
  localparam logic [11:0] UdfCfgAddr = 12'h170;
  localparam int unsigned UdfValidBit = 29;
  localparam int unsigned UdfLaneLsb = 346;
  localparam int unsigned FlowKeysAfter = 40;
  localparam int unsigned MaxRules = 8;

  // Rules, by priority
  localparam logic [12:0] RuleV4 = 13'd40;
  localparam logic [12:0] RuleV4Tcam = 13'd41;
  localparam logic [12:0] RuleV4Plain = 13'd45;
  localparam logic [12:0] RuleV6 = 13'd50;
  localparam logic [12:0] RuleMac = 13'd60;
  localparam logic [12:0] RuleMacOff = 13'd61;
  localparam logic [12:0] RuleBadUdf = 13'd70;

  localparam logic [10:0] ActionV4 = 11'd40;
  localparam logic [10:0] ActionV4Tcam = 11'd41;
  localparam logic [10:0] ActionV4Plain = 11'd45;
  localparam logic [10:0] ActionV6 = 11'd50;
  localparam logic [10:0] ActionMac = 11'd60;
  localparam logic [10:0] ActionMacOff = 11'd61;

  localparam logic [31:0] SourceV4 = 32'h0A00_0001;
  localparam logic [31:0] DestV4 = 32'hC0A8_0102;
  localparam logic [31:0] DestV4Plain = 32'hC0A8_0109;
  localparam logic [127:0] SourceV6 = 128'h2001_0DB8_0000_0000_0000_0000_0000_0001;
  localparam logic [127:0] DestV6 = 128'h2001_0DB8_0000_0000_0000_0000_0000_0002;
  localparam logic [47:0] SourceMac = 48'h0200_5E00_0001;
  localparam logic [47:0] DestMac = 48'h0200_5E00_00A5;
  localparam logic [47:0] DestMacOff = 48'h0200_5E00_01A5;

  // L4 header offsets in the window, behind a plain IPv4 and IPv6 header
  localparam logic [5:0] L4OffsetV4 = 6'd20;
  localparam logic [5:0] L4OffsetV6 = 6'd40;

  // Rules installed, in ascending rule number
  int unsigned        num_rules;
  logic        [12:0] rule_number  [MaxRules];
  fa_profile_e        rule_profile [MaxRules];
  logic       [127:0] rule_source  [MaxRules];
  logic       [127:0] rule_dest    [MaxRules];
  logic        [31:0] rule_value   [MaxRules];
  logic        [31:0] rule_mask    [MaxRules];
  fa_action_t         rule_action  [MaxRules];

  // Chunk configurations before and after the SETUP_UDF in flight, equal between commands
  fa_udf_cfg_set_t    udf_before;
  fa_udf_cfg_set_t    udf_after;
  fa_action_t         default_action [NumProfiles];

  // Results expected under each configuration, with the key's acceptance cycle and frame
  fa_result_t         results_before [$];
  int unsigned        accept_cycles  [$];
  int unsigned        frames         [$];
  int unsigned        push_before_flow;
  bit                 flowing;
  bit                 switched;
  int unsigned        taken_before;
  int unsigned        taken_after;
  int unsigned        hit_packets    [int];
  int unsigned        hit_bytes      [int];

  // Chunks of a key, {udf_present, udf1, udf0}
  function automatic logic [UdfLaneW-1:0] chunks_of(input fa_key_t value,
                                                    input fa_udf_cfg_set_t setting);
    logic [UdfLaneW-1:0] lane;
    fa_udf_cfg_t chunk;
    int unsigned position;
    int unsigned length;

    lane = '0;
    if (value.profile == PROFILE_RESERVED) begin
      return lane;
    end
    length = value.window_len > UdfWindowBytes ? UdfWindowBytes : int'(value.window_len);
    for (int c = 0; c < UdfChunks; c++) begin
      chunk = setting[value.profile][c];
      if (chunk.enable && (chunk.anchor == UDF_ANCHOR_L3 || value.l4_valid)) begin
        position = chunk.offset;
        if (chunk.anchor == UDF_ANCHOR_L4) begin
          position += value.l4_offset;
        end
        if (position + 2 <= length) begin
          lane[UdfW+c] = 1'b1;
          lane[UdfChunkW*c+:UdfChunkW] = {value.window[position], value.window[position+1]};
        end
      end
    end
    return lane;
  endfunction

  // Match of an installed rule: exact addresses, every other field any, and the UDF
  function automatic bit rule_matches(input int unsigned index, input fa_key_t value,
                                      input logic [UdfLaneW-1:0] lane);
    bit addresses;
    if (rule_profile[index] != value.profile) begin
      return 1'b0;
    end
    case (value.profile)
      PROFILE_IPV4: begin
        addresses = value.src_addr[31:0] == rule_source[index][31:0] &&
            value.dst_addr[31:0] == rule_dest[index][31:0];
      end
      PROFILE_IPV6: begin
        addresses = value.src_addr == rule_source[index] && value.dst_addr == rule_dest[index];
      end
      default: begin
        addresses = value.src_addr[47:0] == rule_source[index][47:0] &&
            value.dst_addr[47:0] == rule_dest[index][47:0];
      end
    endcase
    return addresses && ((lane[UdfW-1:0] ^ rule_value[index]) & rule_mask[index]) == '0 &&
        (rule_mask[index][15:0] == '0 || lane[UdfW]) &&
        (rule_mask[index][31:16] == '0 || lane[UdfW+1]);
  endfunction

  // Linear search over the installed rules
  function automatic fa_result_t search(input fa_key_t value, input fa_udf_cfg_set_t setting);
    logic [UdfLaneW-1:0] lane;
    lane = chunks_of(value, setting);
    for (int i = 0; i < num_rules; i++) begin
      if (rule_matches(i, value, lane)) begin
        return result_of(rule_action[i], 1'b1, rule_number[i], COLOR_NONE);
      end
    end
    return result_of(default_action[value.profile], 1'b0, '0, COLOR_NONE);
  endfunction

  // Queue the results of a key accepted in this cycle under both configurations
  function automatic void expect_key(input string name, input fa_key_t value);
    expected_names.push_back(name);
    results_before.push_back(search(value, udf_before));
    expected_results.push_back(search(value, udf_after));
    accept_cycles.push_back(cycle);
    frames.push_back(int'(value.frame_len));
  endfunction

  task automatic send_udf_key(input string name, input fa_key_t value);
    @(posedge clk);
    key_valid <= 1'b1;
    key       <= value;
    do @(negedge clk); while (key_ready !== 1'b1);
    expect_key(name, value);
    if (expected_results[$].hit === 1'b1) begin
      $display("Key %s: expects rule %0d", name, expected_results[$].rule);
    end else begin
      $display("Key %s: expects the default action", name);
    end
    @(posedge clk);
    key_valid <= 1'b0;
    key       <= 'x;
  endtask

  // Window bytes with a 16-bit value placed at a byte position, first byte first
  function automatic logic [UdfWindowBytes-1:0][7:0] place16(
      input logic [UdfWindowBytes-1:0][7:0] bytes, input int unsigned position,
      input logic [15:0] value);
    bytes[position]   = value[15:8];
    bytes[position+1] = value[7:0];
    return bytes;
  endfunction

  // IPv4 key: chunk 0 at L3 bytes 0 and 1, the L4 destination port at L4 bytes 2 and 3
  function automatic fa_key_t v4_key(input logic [31:0] destination, input logic [15:0] l3_word,
                                     input logic [15:0] l4_port, input logic [6:0] window_len,
                                     input logic l4_valid);
    logic [UdfWindowBytes-1:0][7:0] bytes;
    bytes = place16(byte_pattern(8'h11), 0, l3_word);
    bytes = place16(bytes, L4OffsetV4 + 2, l4_port);
    return with_window(ipv4_key(SourceV4, destination, 14'd64), window_len, l4_valid, L4OffsetV4,
                       bytes);
  endfunction

  // IPv4 key with L3 bytes 4 and 5 set as well
  function automatic fa_key_t v4_key_at4(input logic [15:0] l3_word, input logic [15:0] l3_word4,
                                         input logic [15:0] l4_port, input logic [6:0] window_len);
    fa_key_t value;
    value = v4_key(DestV4, l3_word, l4_port, window_len, 1'b1);
    if (window_len > 5) begin
      value.window[4] = l3_word4[15:8];
      value.window[5] = l3_word4[7:0];
    end
    return value;
  endfunction

  // IPv6 key: L4 source port at L4 bytes 0 and 1, and window bytes 62 and 63
  function automatic fa_key_t v6_key(input logic [15:0] l4_port, input logic [15:0] tail,
                                     input logic [6:0] window_len, input logic l4_valid);
    logic [UdfWindowBytes-1:0][7:0] bytes;
    bytes = place16(byte_pattern(8'h22), L4OffsetV6, l4_port);
    bytes = place16(bytes, 62, tail);
    return with_window(ipv6_key(SourceV6, DestV6, 14'd128), window_len, l4_valid, L4OffsetV6,
                       bytes);
  endfunction

  // MAC key: window bytes 6 and 7 behind the EtherType, and L4 bytes 0 and 1 at byte 20
  function automatic fa_key_t mac_udf_key(input logic [47:0] destination, input logic [15:0] word,
                                          input logic [15:0] l4_word, input logic [6:0] window_len,
                                          input logic l4_valid);
    logic [UdfWindowBytes-1:0][7:0] bytes;
    bytes = place16(byte_pattern(8'h33), 6, word);
    bytes = place16(bytes, 20, l4_word);
    return with_window(mac_key(SourceMac, destination, 16'h0800, 3'd0, 14'd96), window_len,
                       l4_valid, 6'd20, bytes);
  endfunction

  task automatic setup_udf(input string name, input fa_profile_e profile, input int unsigned chunk,
                           input fa_udf_cfg_t setting, input logic [3:0] expected_status);
    clear_args();
    arg[0] = {10'd0, setting.offset, 6'd0, setting.anchor, setting.enable, 3'd0, 1'(chunk), 2'd0,
              profile};
    run_command($sformatf("SETUP_UDF %s", name), OpSetupUdf, expected_status);
  endtask

  function automatic fa_udf_cfg_t udf_config(input logic enable, input fa_udf_anchor_e anchor,
                                             input logic [5:0] offset);
    fa_udf_cfg_t setting;
    setting.enable = enable;
    setting.anchor = anchor;
    setting.offset = offset;
    return setting;
  endfunction

  // Read every UDF_CFG register against the configuration expected
  task automatic expect_udf_cfg(input fa_udf_cfg_set_t setting);
    for (int p = 0; p < NumProfiles; p++) begin
      for (int c = 0; c < UdfChunks; c++) begin
        expect_register($sformatf("UDF_CFG[%0d][%0d]", p, c), UdfCfgAddr + 12'(8 * p + 4 * c),
                        {18'd0, setting[p][c].offset, 6'd0, setting[p][c].anchor,
                         setting[p][c].enable});
      end
    end
  endtask

  // Insert a rule with exact addresses and a UDF, and add it to the rule list when it is taken
  task automatic insert_udf(input string name, input logic [12:0] rule,
                            input logic [10:0] action_index, input fa_action_t action,
                            input fa_profile_e profile, input logic [127:0] source,
                            input logic [127:0] destination, input logic udf_valid,
                            input logic [31:0] value, input logic [31:0] mask,
                            input logic [3:0] expected_status);
    insert_args(rule, action_index, profile, source, destination,
                profile == PROFILE_IPV4 ? 8'd32 : profile == PROFILE_IPV6 ? 8'd128 : 8'd48);
    arg[0][UdfValidBit] = udf_valid;
    arg[15] = value;
    arg[16] = mask;
    run_command($sformatf("INSERT %s", name), OpInsert, expected_status);
    if (expected_status == StatusDone) begin
      rule_number[num_rules]  = rule;
      rule_profile[num_rules] = profile;
      rule_source[num_rules]  = source;
      rule_dest[num_rules]    = destination;
      rule_value[num_rules]   = udf_valid ? value : '0;
      rule_mask[num_rules]    = udf_valid ? mask : '0;
      rule_action[num_rules]  = action;
      num_rules++;
    end
  endtask

  task automatic write_action(input logic [10:0] index, input fa_action_t action);
    clear_args();
    arg[0] = 32'(index);
    arg[1] = 32'(action);
    run_command("WRITE_ACTION", OpWriteAction, StatusDone);
  endtask

  // Gathered value of a UDF image {udf_present, udf1, udf0} at the positions of partition 0
  function automatic logic [15:0] udf_gathered(input logic [UdfLaneW-1:0] lane,
                                               input int unsigned positions[16]);
    logic [15:0] gathered;
    for (int j = 0; j < 16; j++) begin
      gathered[j] = lane[positions[j]-UdfLaneLsb];
    end
    return gathered;
  endfunction

  // Compare the three raw words of a slot with the expected slot. The check bits (word 2, bits
  // 63:54) come from the code and are left out.
  task automatic expect_slot_words(input string name, input logic [12:0] address,
                                   input fa_slot_t expected);
    logic [SlotW-1:0] bits;
    logic [127:0] word;
    logic [127:0] wanted;
    bits = expected;
    for (int w = 0; w < 3; w++) begin
      clear_args();
      arg[0] = {14'd0, 2'(w), 3'd0, address};
      run_command($sformatf("RAW_SLOT_READ %s word %0d", name, w), OpRawSlotRead, StatusDone);
      word = {cpl_data[3], cpl_data[2], cpl_data[1], cpl_data[0]};
      wanted = w == 2 ? 128'(bits[SlotW-SlotCheckW-1:256]) : bits[128*w+:128];
      if (w == 2) begin
        word[63:54] = '0;
      end
      if (word !== wanted || cpl_flags !== 4'b0000) begin
        fail($sformatf("%s: slot %h word %0d reads %h flags %b, expected %h", name, address, w,
                       word, cpl_flags, wanted));
      end
    end
  endtask

  // Slot of a rule with exact addresses and every other field any
  function automatic fa_slot_t rule_slot(input logic [12:0] rule, input logic [10:0] action,
                                         input fa_slot_kind_e kind, input logic [7:0] alternate);
    fa_slot_t slot;
    slot            = '0;
    slot.proto_any  = 1'b1;
    slot.vlan_any   = 1'b1;
    slot.rule       = rule;
    slot.action     = action;
    slot.state      = SLOT_VALID;
    slot.kind       = kind;
    slot.alt_bucket = alternate;
    return slot;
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
      end
    end
  end

  // Compare each result taken with the results expected under the old and the new chunk
  // configuration. A key that entered S1 before the SETUP_UDF must take the old one and a key
  // accepted after its completion the new one, and no key takes the old one after any took the
  // new one. Two cycles of margin on each bound cover the sampling of the handshake.
  always @(negedge clk) begin
    bit pushed;
    bit took_after;
    if (checking && !in_reset && result_valid === 1'b1 && result_ready === 1'b1) begin
      results_seen++;
      if (expected_results.size() == 0) begin
        fail($sformatf("unexpected result %h", result));
      end else begin
        if (result !== expected_results[0] && result !== results_before[0]) begin
          fail($sformatf("result of %s is %h, expected %h", expected_names[0], result,
                         expected_results[0]));
        end else if (expected_results[0] !== results_before[0]) begin
          took_after = result === expected_results[0];
          pushed = push_cycle != push_before_flow;
          if (took_after && (!pushed || accept_cycles[0] + 2 <= push_cycle)) begin
            fail($sformatf("%s accepted in cycle %0d takes the new chunks before SETUP_UDF",
                           expected_names[0], accept_cycles[0]));
          end
          if (!took_after && pushed && done_cycle != '1 && accept_cycles[0] >= done_cycle + 2)
          begin
            fail($sformatf("%s accepted in cycle %0d takes the old chunks after SETUP_UDF",
                           expected_names[0], accept_cycles[0]));
          end
          if (took_after) begin
            switched = 1'b1;
            taken_after++;
          end else begin
            if (switched) begin
              fail($sformatf("%s takes the old chunks after a key took the new ones",
                             expected_names[0]));
            end
            taken_before++;
          end
        end
        if (result.hit === 1'b1) begin
          hit_packets[int'(result.rule)]++;
          hit_bytes[int'(result.rule)] += frames[0];
        end
        void'(expected_results.pop_front());
        void'(results_before.pop_front());
        void'(expected_names.pop_front());
        void'(accept_cycles.pop_front());
        void'(frames.pop_front());
      end
    end
  end

  // Offer keys back to back from a list until FlowKeysAfter keys follow the end of the command
  task automatic stream_keys(input fa_key_t keys[$], input string names[$]);
    int unsigned sent;
    int unsigned after;
    sent  = 0;
    after = 0;
    @(posedge clk);
    key_valid <= 1'b1;
    key       <= keys[0];
    forever begin
      do @(negedge clk); while (key_ready !== 1'b1);
      expect_key(names[sent%keys.size()], keys[sent%keys.size()]);
      sent++;
      if (!flowing) begin
        after++;
      end
      @(posedge clk);
      if (after == FlowKeysAfter) begin
        break;
      end
      key <= keys[sent%keys.size()];
    end
    key_valid <= 1'b0;
    key       <= 'x;
  endtask

  // Run one SETUP_UDF while keys of the list flow, and check that the keys saw both settings
  task automatic setup_udf_in_flow(input string name, input fa_profile_e profile,
                                   input int unsigned chunk, input fa_udf_cfg_set_t setting,
                                   input fa_key_t keys[$], input string names[$]);
    udf_after        = setting;
    push_before_flow = push_cycle;
    flowing          = 1'b1;
    switched         = 1'b0;
    taken_before     = 0;
    taken_after      = 0;
    fork
      stream_keys(keys, names);
      begin
        repeat (30) @(posedge clk);
        setup_udf(name, profile, chunk, setting[profile][chunk], StatusDone);
        flowing = 1'b0;
      end
    join
    wait_results();
    $display("Flow of %s: %0d keys took the old chunks and %0d the new ones", name, taken_before,
             taken_after);
    if (taken_before == 0 || taken_after == 0) begin
      fail($sformatf("%s: the keys did not see both chunk settings", name));
    end
    udf_before = udf_after;
    expect_udf_cfg(udf_after);
  endtask

  task automatic expect_counter(input string name, input logic [12:0] rule);
    int unsigned packets;
    int unsigned bytes;
    packets = hit_packets.exists(int'(rule)) ? hit_packets[int'(rule)] : 0;
    bytes   = hit_bytes.exists(int'(rule)) ? hit_bytes[int'(rule)] : 0;
    clear_args();
    arg[0] = 32'(rule);
    run_command($sformatf("READ_CNT %s", name), OpReadCnt, StatusDone);
    expect_data($sformatf("READ_CNT %s", name), '{packets, 32'd0, bytes, 32'd0}, 4'b0000);
    if (packets == 0) begin
      fail($sformatf("no key hit %s", name));
    end
  endtask

  initial begin
    fa_action_t action_v4;
    fa_action_t action_v4_tcam;
    fa_action_t action_v4_plain;
    fa_action_t action_v6;
    fa_action_t action_mac;
    fa_action_t action_mac_off;
    fa_udf_cfg_set_t setting;
    fa_tcam_entry_t entry;
    fa_slot_t slot;
    logic [SlotW-1:0] slot_bits;
    logic [TcamEntryW-1:0] entry_bits;
    logic [127:0] word;
    logic [31:0] status;
    logic [15:0] gathered;
    int unsigned positions[16];
    int unsigned waited;
    int unsigned occupied;
    fa_key_t flow_keys[$];
    string flow_names[$];

    // Hold the control inputs known from time zero and the data inputs unknown while they are
    // not used, and assert the reset before the first clock edge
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
    num_rules    = 0;
    udf_before   = '0;
    udf_after    = '0;
    for (int p = 0; p < NumProfiles; p++) begin
      default_action[p] = '0;
    end
    #(Period / 4);
    rst_n    = 1'b0;
    in_reset = 1'b1;
    checking = 1'b1;
    $display("Reset for %0d cycles from unknown state", ResetCycles);
    repeat (ResetCycles) @(posedge clk);

    // Release the reset away from the clock edge
    @(negedge clk);
    #(Period / 4);
    rst_n    = 1'b1;
    in_reset = 1'b0;
    $display("Reset released in cycle %0d", cycle);

    // Wait for the initialization walk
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
    expect_udf_cfg(udf_after);
    apb_write(CtrlAddr, CtrlEnable);

    // Keys before any chunk is enabled
    $display("Phase: keys with every chunk disabled (cycle %0d)", cycle);
    send_udf_key("IPv4, chunks disabled", v4_key(DestV4, 16'h4500, 16'h0050, 7'd64, 1'b1));
    send_udf_key("MAC, chunks disabled", mac_udf_key(DestMac, 16'h1234, 16'h4701, 7'd100, 1'b0));

    // Partition 0 gathers UDF positions: udf0 bits 6:0, udf1 bits 6:0 and both present bits.
    // Partition 1 gathers IPv6 source bits 15:0 and partition 2 MAC destination bits 15:0.
    $display("Phase: partitions, actions and chunks (cycle %0d)", cycle);
    for (int j = 0; j < 7; j++) begin
      positions[j]   = UdfLaneLsb + j;
      positions[7+j] = UdfLaneLsb + UdfChunkW + j;
    end
    positions[14] = UdfLaneLsb + UdfW;
    positions[15] = UdfLaneLsb + UdfW + 1;
    clear_args();
    arg[0] = {22'd0, 1'b0, 1'b1, 6'd0, 2'd0};
    for (int k = 0; k < 8; k++) begin
      arg[1+k] = {7'd0, 9'(positions[2*k+1]), 7'd0, 9'(positions[2*k])};
    end
    run_command("SETUP_PARTITION IPv4 on UDF positions", OpSetupPartition, StatusDone);
    for (int k = 0; k < 8; k++) begin
      arg[1+k] = {7'd0, 9'(2 * k + 1), 7'd0, 9'(2 * k)};
    end
    arg[0] = {22'd0, 1'b1, 1'b1, 6'd0, 2'd1};
    run_command("SETUP_PARTITION IPv6", OpSetupPartition, StatusDone);
    arg[0] = {21'd0, 1'b1, 1'b0, 1'b1, 6'd0, 2'd2};
    run_command("SETUP_PARTITION MAC", OpSetupPartition, StatusDone);

    action_v4 = '0;
    action_v4.permit = 1'b1;
    action_v4.redirect_en = 1'b1;
    action_v4.redirect_port = 6'd7;
    action_v4_tcam = '0;
    action_v4_tcam.permit = 1'b1;
    action_v4_tcam.mirror_en = 1'b1;
    action_v4_tcam.mirror_session = 3'd1;
    action_v4_plain = '0;
    action_v4_plain.dscp_en = 1'b1;
    action_v4_plain.dscp = 6'h2E;
    action_v6 = '0;
    action_v6.mirror_en = 1'b1;
    action_v6.mirror_session = 3'd2;
    action_v6.cpu_copy = 1'b1;
    action_mac = '0;
    action_mac.permit = 1'b1;
    action_mac.mirror_en = 1'b1;
    action_mac.mirror_session = 3'd4;
    action_mac_off = '0;
    action_mac_off.redirect_en = 1'b1;
    action_mac_off.redirect_port = 6'd9;
    write_action(ActionV4, action_v4);
    write_action(ActionV4Tcam, action_v4_tcam);
    write_action(ActionV4Plain, action_v4_plain);
    write_action(ActionV6, action_v6);
    write_action(ActionMac, action_mac);
    write_action(ActionMacOff, action_mac_off);

    default_action[PROFILE_IPV4] = '0;
    default_action[PROFILE_IPV4].permit = 1'b1;
    default_action[PROFILE_IPV4].cpu_copy = 1'b1;
    default_action[PROFILE_IPV6] = '0;
    default_action[PROFILE_IPV6].mirror_en = 1'b1;
    default_action[PROFILE_IPV6].mirror_session = 3'd5;
    default_action[PROFILE_MAC] = '0;
    default_action[PROFILE_MAC].redirect_en = 1'b1;
    default_action[PROFILE_MAC].redirect_port = 6'd20;
    clear_args();
    arg[0] = 32'd0;
    arg[1] = 32'(default_action[PROFILE_IPV4]);
    run_command("WRITE_DEFAULT IPv4", OpWriteDefault, StatusDone);
    arg[0] = 32'd1;
    arg[1] = 32'(default_action[PROFILE_IPV6]);
    run_command("WRITE_DEFAULT IPv6", OpWriteDefault, StatusDone);
    arg[0] = 32'b100;
    arg[1] = 32'(default_action[PROFILE_MAC]);
    run_command("WRITE_DEFAULT MAC", OpWriteDefault, StatusDone);

    // IPv4 chunk 0 at L3 byte 0 and chunk 1 at L4 byte 2. IPv6 chunk 0 at L4 byte 0 and chunk 1
    // at L3 byte 63, which a chunk never fits. MAC chunk 0 at L3 byte 6, and chunk 1 disabled
    // with anchor L4 and offset 63.
    setting = '0;
    setting[PROFILE_IPV4][0] = udf_config(1'b1, UDF_ANCHOR_L3, 6'd0);
    setting[PROFILE_IPV4][1] = udf_config(1'b1, UDF_ANCHOR_L4, 6'd2);
    setting[PROFILE_IPV6][0] = udf_config(1'b1, UDF_ANCHOR_L4, 6'd0);
    setting[PROFILE_IPV6][1] = udf_config(1'b1, UDF_ANCHOR_L3, 6'd63);
    setting[PROFILE_MAC][0]  = udf_config(1'b1, UDF_ANCHOR_L3, 6'd6);
    setting[PROFILE_MAC][1]  = udf_config(1'b0, UDF_ANCHOR_L4, 6'd63);
    for (int p = 0; p < NumProfiles; p++) begin
      for (int c = 0; c < UdfChunks; c++) begin
        setup_udf($sformatf("profile %0d chunk %0d", p, c), fa_profile_e'(p), c, setting[p][c],
                  StatusDone);
      end
    end
    setup_udf("reserved profile", PROFILE_RESERVED, 0, udf_config(1'b1, UDF_ANCHOR_L3, 6'd1),
              StatusBadArg);
    udf_before = setting;
    udf_after  = setting;
    expect_udf_cfg(udf_after);

    // UDF rules: IPv4 on both chunks in partition 0, IPv4 on the top byte of chunk 1 in the TCAM,
    // an IPv6 pair on both chunks in partition 1 and MAC rules in partition 2. The plain IPv4
    // rule leaves a UDF in ARG15 and ARG16 without the valid bit, so it has none and spills.
    $display("Phase: UDF rules (cycle %0d)", cycle);
    insert_udf("IPv4 UDF bad value", RuleBadUdf, ActionV4, action_v4, PROFILE_IPV4, 128'(SourceV4),
               128'(DestV4), 1'b1, 32'h0000_0001, 32'h0000_FF00, StatusBadArg);
    insert_udf("IPv4 UDF", RuleV4, ActionV4, action_v4, PROFILE_IPV4, 128'(SourceV4), 128'(DestV4),
               1'b1, 32'h0050_4500, 32'hFFFF_FFFF, StatusDone);
    insert_udf("IPv4 UDF chunk 1", RuleV4Tcam, ActionV4Tcam, action_v4_tcam, PROFILE_IPV4,
               128'(SourceV4), 128'(DestV4), 1'b1, 32'h0000_0000, 32'hFF00_0000, StatusDone);
    insert_udf("IPv4 without UDF", RuleV4Plain, ActionV4Plain, action_v4_plain, PROFILE_IPV4,
               128'(SourceV4), 128'(DestV4Plain), 1'b0, 32'h1234_5678, 32'hFFFF_FFFF, StatusDone);
    insert_udf("IPv6 UDF", RuleV6, ActionV6, action_v6, PROFILE_IPV6, SourceV6, DestV6, 1'b1,
               32'hC0DE_0035, 32'hFFFF_FFFF, StatusDone);
    insert_udf("MAC UDF", RuleMac, ActionMac, action_mac, PROFILE_MAC, 128'(SourceMac),
               128'(DestMac), 1'b1, 32'h0000_1230, 32'h0000_FFF0, StatusDone);
    insert_udf("MAC UDF on chunk 1", RuleMacOff, ActionMacOff, action_mac_off, PROFILE_MAC,
               128'(SourceMac), 128'(DestMacOff), 1'b1, 32'h0000_0000, 32'h00FF_0000, StatusDone);

    // Raw words of the IPv4 UDF slot: A bucket h0 in bank 0, slot 0
    $display("Phase: raw reads of UDF slots and a TCAM entry (cycle %0d)", cycle);
    gathered = udf_gathered({2'b11, 32'h0050_4500}, positions);
    slot = rule_slot(RuleV4, ActionV4, KIND_IPV4, hash1(gathered));
    slot.addr = {32'hFFFF_FFFF, 32'h0050_4500, SourceV4, DestV4};
    slot.addr_len_a = 8'd32;
    slot.addr_len_b = 6'd32;
    expect_slot_words("IPv4 UDF", {3'd0, hash0(gathered), 2'd0}, slot);

    // IPv6 pair at slots 0 and 1 of bucket h0 in bank 2, chunk 0 in the first half and chunk 1
    // in the second
    gathered = SourceV6[15:0];
    slot = rule_slot(RuleV6, ActionV6, KIND_IPV6_FIRST, hash1(gathered));
    slot.addr = SourceV6;
    slot.addr_len_a = 8'd128;
    slot_bits = slot;
    slot_bits[208:193] = 16'h0035;
    slot_bits[224:209] = 16'hFFFF;
    expect_slot_words("IPv6 UDF first half", {3'd2, hash0(gathered), 2'd0}, fa_slot_t'(slot_bits));
    slot = rule_slot(RuleV6, ActionV6, KIND_IPV6_SECOND, hash1(gathered));
    slot.addr = DestV6;
    slot.addr_len_a = 8'd128;
    slot_bits = slot;
    slot_bits[157:142] = 16'hC0DE;
    slot_bits[173:158] = 16'hFFFF;
    expect_slot_words("IPv6 UDF second half", {3'd2, hash0(gathered), 2'd1},
                      fa_slot_t'(slot_bits));

    // MAC slot: value in addr[127:96], mask bits 15:0 in dport and 31:16 in bits 220:205
    gathered = DestMac[15:0];
    slot = rule_slot(RuleMac, ActionMac, KIND_MAC, hash1(gathered));
    slot.addr = {32'h0000_1230, SourceMac, DestMac};
    slot.addr_len_a = 8'd48;
    slot.addr_len_b = 6'd48;
    slot.dport = 16'hFFF0;
    expect_slot_words("MAC UDF", {3'd4, hash0(gathered), 2'd0}, slot);

    // TCAM entry 0 holds the chunk 1 rule and entry 1 the plain rule; word 4 holds bits 531:512
    entry = '0;
    entry.lane_value = {64'd0, SourceV4, DestV4};
    entry.lane_mask = {64'd0, 64'hFFFF_FFFF_FFFF_FFFF};
    entry.rule = RuleV4Tcam;
    entry.action = ActionV4Tcam;
    entry.state = SLOT_VALID;
    entry.kind = KIND_IPV4;
    entry.udf_value = {2'b10, 32'h0000_0000};
    entry.udf_mask = {2'b10, 32'hFF00_0000};
    entry_bits = entry;
    for (int w = 4; w >= 0; w--) begin
      clear_args();
      arg[0] = {13'd0, 3'(w), 9'd0, 7'd0};
      run_command($sformatf("RAW_TCAM_READ entry 0 word %0d", w), OpRawTcamRead, StatusDone);
      word = {cpl_data[3], cpl_data[2], cpl_data[1], cpl_data[0]};
      if (word !== 128'({12'd0, entry_bits} >> (128 * w)) || cpl_flags !== 4'b0000) begin
        fail($sformatf("TCAM entry 0 word %0d reads %h flags %b, expected %h", w, word, cpl_flags,
                       128'({12'd0, entry_bits} >> (128 * w))));
      end
    end
    clear_args();
    arg[0] = {13'd0, 3'd4, 9'd0, 7'd1};
    run_command("RAW_TCAM_READ entry 1 word 4", OpRawTcamRead, StatusDone);
    expect_data("RAW_TCAM_READ entry 1 word 4", '{32'd0, 32'd0, 32'd0, 32'd0}, 4'b0000);

    // IPv4 keys: chunk 0 is L3 bytes 0 and 1, chunk 1 L4 bytes 22 and 23 of the window
    $display("Phase: IPv4 keys (cycle %0d)", cycle);
    send_udf_key("IPv4 both chunks", v4_key(DestV4, 16'h4500, 16'h0050, 7'd50, 1'b1));
    send_udf_key("IPv4 chunk 0 differs", v4_key(DestV4, 16'h4600, 16'h0050, 7'd50, 1'b1));
    send_udf_key("IPv4 chunk 1 differs", v4_key(DestV4, 16'h4500, 16'h01BB, 7'd50, 1'b1));
    send_udf_key("IPv4 chunk 1 low byte differs", v4_key(DestV4, 16'h4600, 16'h0051, 7'd50, 1'b1));
    send_udf_key("IPv4 without L4", v4_key(DestV4, 16'h4500, 16'h0050, 7'd50, 1'b0));
    send_udf_key("IPv4 window of 23", v4_key(DestV4, 16'h4500, 16'h0050, 7'd23, 1'b1));
    send_udf_key("IPv4 window of 24", v4_key(DestV4, 16'h4500, 16'h0050, 7'd24, 1'b1));
    send_udf_key("IPv4 window of 24, chunk 0 differs",
                 v4_key(DestV4, 16'h4501, 16'h0050, 7'd24, 1'b1));
    send_udf_key("IPv4 window of 1", v4_key(DestV4, 16'h4500, 16'h0050, 7'd1, 1'b1));
    send_udf_key("IPv4 window of 0", v4_key(DestV4, 16'h4500, 16'h0050, 7'd0, 1'b1));
    send_udf_key("IPv4 window of 64", v4_key(DestV4, 16'h4500, 16'h0050, 7'd64, 1'b1));
    send_udf_key("IPv4 window of 100", v4_key(DestV4, 16'h4500, 16'h0050, 7'd100, 1'b1));
    send_udf_key("IPv4 without UDF, window of 0", v4_key(DestV4Plain, 16'h0, 16'h0, 7'd0, 1'b0));
    send_udf_key("IPv4 without UDF", v4_key(DestV4Plain, 16'h1234, 16'h5678, 7'd64, 1'b1));
    wait_results();

    // IPv6 keys: chunk 1 at byte 63 never fits the window
    $display("Phase: IPv6 and MAC keys (cycle %0d)", cycle);
    send_udf_key("IPv6, chunk 1 at byte 63, window of 64", v6_key(16'h0035, 16'hC0DE, 7'd64, 1'b1));
    send_udf_key("IPv6, chunk 1 at byte 63, window of 100",
                 v6_key(16'h0035, 16'hC0DE, 7'd100, 1'b1));

    // MAC keys: chunk 0 at bytes 6 and 7 under mask 0xFFF0, chunk 1 disabled
    send_udf_key("MAC chunk 0", mac_udf_key(DestMac, 16'h1234, 16'h4701, 7'd20, 1'b0));
    send_udf_key("MAC chunk 0 under the mask",
                 mac_udf_key(DestMac, 16'h123B, 16'h4701, 7'd8, 1'b0));
    send_udf_key("MAC chunk 0 differs", mac_udf_key(DestMac, 16'h1334, 16'h4701, 7'd20, 1'b0));
    send_udf_key("MAC window of 7", mac_udf_key(DestMac, 16'h1234, 16'h4701, 7'd7, 1'b0));
    send_udf_key("MAC window of 0", mac_udf_key(DestMac, 16'h1234, 16'h4701, 7'd0, 1'b0));
    send_udf_key("MAC chunk 1 disabled", mac_udf_key(DestMacOff, 16'h1234, 16'h4700, 7'd64, 1'b1));
    wait_results();

    // Move IPv6 chunk 1 to byte 62 while IPv6 and IPv4 keys flow at full rate
    $display("Phase: SETUP_UDF while keys flow (cycle %0d)", cycle);
    flow_keys = '{v6_key(16'h0035, 16'hC0DE, 7'd64, 1'b1),
                  v4_key(DestV4, 16'h4500, 16'h0050, 7'd50, 1'b1),
                  v6_key(16'h0035, 16'hC0DE, 7'd100, 1'b1),
                  v6_key(16'h0035, 16'hC0DE, 7'd63, 1'b1)};
    flow_names = '{"IPv6 flow, window of 64", "IPv4 flow", "IPv6 flow, window of 100",
                   "IPv6 flow, window of 63"};
    setting[PROFILE_IPV6][1] = udf_config(1'b1, UDF_ANCHOR_L3, 6'd62);
    setup_udf_in_flow("IPv6 chunk 1 to byte 62", PROFILE_IPV6, 1, setting, flow_keys, flow_names);

    // IPv6 keys on the new chunk 1
    $display("Phase: IPv6 keys on the new chunk (cycle %0d)", cycle);
    send_udf_key("IPv6 both chunks, window of 64", v6_key(16'h0035, 16'hC0DE, 7'd64, 1'b1));
    send_udf_key("IPv6 window of 63", v6_key(16'h0035, 16'hC0DE, 7'd63, 1'b1));
    send_udf_key("IPv6 chunk 0 differs", v6_key(16'h0036, 16'hC0DE, 7'd64, 1'b1));
    send_udf_key("IPv6 chunk 1 differs", v6_key(16'h0035, 16'hC0DF, 7'd64, 1'b1));
    send_udf_key("IPv6 without L4", v6_key(16'h0035, 16'hC0DE, 7'd64, 1'b0));
    send_udf_key("IPv6 window of 127", v6_key(16'h0035, 16'hC0DE, 7'd127, 1'b1));
    wait_results();

    // Enable MAC chunk 1 at L4 byte 0, which the rule on chunk 1 needs with low byte 0
    $display("Phase: MAC chunk 1 enabled (cycle %0d)", cycle);
    setting[PROFILE_MAC][1] = udf_config(1'b1, UDF_ANCHOR_L4, 6'd0);
    setup_udf("MAC chunk 1 to L4 byte 0", PROFILE_MAC, 1, setting[PROFILE_MAC][1], StatusDone);
    udf_before = setting;
    udf_after  = setting;
    expect_udf_cfg(udf_after);
    send_udf_key("MAC chunk 1", mac_udf_key(DestMacOff, 16'h1234, 16'h4700, 7'd22, 1'b1));
    send_udf_key("MAC chunk 1 differs", mac_udf_key(DestMacOff, 16'h1234, 16'h4701, 7'd64, 1'b1));
    send_udf_key("MAC chunk 1 without L4", mac_udf_key(DestMacOff, 16'h1234, 16'h4700, 7'd64,
                                                       1'b0));
    send_udf_key("MAC chunk 1, window of 21", mac_udf_key(DestMacOff, 16'h1234, 16'h4700, 7'd21,
                                                          1'b1));
    send_udf_key("MAC chunk 0 with chunk 1 enabled", mac_udf_key(DestMac, 16'h1234, 16'h4700,
                                                                 7'd64, 1'b1));
    wait_results();

    // Move IPv4 chunk 0 to L3 byte 4 while IPv4 keys flow. Partition 0 gathers the chunk, so
    // the keys behind the operation probe other buckets and leave the banked rule for the TCAM one.
    $display("Phase: SETUP_UDF on gathered chunks while keys flow (cycle %0d)", cycle);
    flow_keys = '{v4_key_at4(16'h4500, 16'h4600, 16'h0050, 7'd50),
                  v4_key_at4(16'h4500, 16'h4500, 16'h0050, 7'd50),
                  v6_key(16'h0035, 16'hC0DE, 7'd64, 1'b1)};
    flow_names = '{"IPv4 flow, byte 4 differs", "IPv4 flow, byte 4 equal", "IPv6 flow"};
    setting[PROFILE_IPV4][0] = udf_config(1'b1, UDF_ANCHOR_L3, 6'd4);
    setup_udf_in_flow("IPv4 chunk 0 to byte 4", PROFILE_IPV4, 0, setting, flow_keys, flow_names);
    send_udf_key("IPv4 chunk 0 at byte 4", v4_key_at4(16'h4600, 16'h4500, 16'h0050, 7'd64));
    send_udf_key("IPv4 chunk 0 at byte 4, window of 5",
                 v4_key_at4(16'h4500, 16'h4500, 16'h0050, 7'd5));
    send_udf_key("IPv4 chunk 0 at byte 4 differs",
                 v4_key_at4(16'h4500, 16'h4600, 16'h0050, 7'd64));
    wait_results();

    // Counters of the UDF rules and occupancy
    $display("Phase: counters and occupancy (cycle %0d)", cycle);
    expect_counter("IPv4 UDF", RuleV4);
    expect_counter("IPv4 UDF chunk 1", RuleV4Tcam);
    expect_counter("IPv4 without UDF", RuleV4Plain);
    expect_counter("IPv6 UDF", RuleV6);
    expect_counter("MAC UDF", RuleMac);
    expect_counter("MAC UDF on chunk 1", RuleMacOff);
    expect_register("TCAM_OCC", TcamOccAddr, 32'd2);
    for (int b = 0; b < 8; b++) begin
      occupied = b == 0 ? 1 : b == 2 || b == 4 ? 2 : 0;
      expect_register($sformatf("BANK_OCC[%0d]", b), BankOccAddr + 12'(4 * b), 32'(occupied));
    end
    expect_register("CMD_COUNT", CmdCountAddr, completions);

    if (errors == 0) begin
      $display("PASS tb_four_state_udf (%0d cycles, %0d commands, %0d results)", cycle,
               completions, results_seen);
    end else begin
      $display("FAIL tb_four_state_udf: %0d errors", errors);
      $fatal(1, "four-state run failed");
    end
    $finish;
  end

endmodule
