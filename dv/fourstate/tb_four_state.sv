// Four-state run of the top level

`timescale 1ns / 1ps

module tb_four_state;
  import fa_pkg::*;

  `include "four_state_bench.svh"

  // Rules, actions and policer of the run
  localparam logic [12:0] RuleV4 = 13'd10;
  localparam logic [12:0] RuleV6 = 13'd20;
  localparam logic [12:0] RuleMac = 13'd30;
  localparam logic [12:0] RuleCounter = 13'd100;
  localparam logic [12:0] RuleDirectory = 13'd8000;
  localparam logic [10:0] ActionV4 = 11'd5;
  localparam logic [10:0] ActionV6 = 11'd6;
  localparam logic [10:0] ActionMac = 11'd8;
  localparam logic [10:0] ActionModified = 11'd7;
  localparam logic [9:0] Policer = 10'd3;
  localparam logic [9:0] PolicerMac = 10'd4;
  localparam logic [31:0] PolicerCbs = 32'd100;
  localparam logic [31:0] PolicerPbs = 32'd200;
  localparam logic [13:0] FrameV4 = 14'd64;
  localparam logic [13:0] FrameV6 = 14'd1500;
  localparam logic [13:0] FrameMac = 14'd80;
  localparam logic [15:0] EtherTypeMac = 16'h88B5;
  localparam logic [2:0] PcpYellow = 3'd5;
  localparam logic [2:0] PcpGreen = 3'd6;

  // A slot, link and TCAM entry that no rule uses: bank 7 (partition 3, never enabled),
  // bucket 5, slot 1
  localparam logic [12:0] SpareSlot = {3'd7, 8'd5, 2'd1};
  localparam logic [6:0] SpareEntry = 7'd100;

  // TCAM entries whose link words are read after the initialization
  localparam logic [6:0] LinkEntries[7] = '{7'd0, 7'd1, 7'd5, 7'd63, 7'd64, 7'd126, 7'd127};

  // Fill the arguments of a MAC insert: exact addresses, EtherType, VLAN and ingress port, and PCP
  // bit 2 set. The words and bits that a MAC insert ignores are all ones.
  task automatic mac_insert_args(input logic [12:0] rule, input logic [10:0] action,
                                 input logic [47:0] source, input logic [47:0] destination);
    clear_args();
    arg[0]  = {1'b0, 1'b1, 3'd0, action, 3'd0, rule};
    arg[1]  = source[31:0];
    arg[2]  = {16'hFFFF, source[47:32]};
    arg[3]  = '1;
    arg[4]  = '1;
    arg[5]  = destination[31:0];
    arg[6]  = {16'hFFFF, destination[47:32]};
    arg[7]  = '1;
    arg[8]  = '1;
    arg[9]  = {7'd0, 1'b1, 8'hFF, 8'd48, 8'd48};
    arg[10] = {EtherTypeMac, EtherTypeMac};
    arg[11] = 32'hFFFF_0000;
    arg[12] = {8'd0, 8'hFF, 2'd0, 3'b111, 3'b100, 2'd0, 3'b111, 3'b100};
    arg[13] = {2'd0, 2'd0, 6'h3F, 6'd12, 2'b11, 1'b0, 1'b0, 12'd300};
    arg[14] = {2'd0, 14'h3FFF, 16'd0};
  endtask

  // Check the control outputs on every falling edge from the assertion of the reset on. Inputs
  // change on rising edges only, so a handshake seen here completes on the next rising edge.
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

  // Compare each result taken with the next one expected
  always @(negedge clk) begin
    if (checking && !in_reset && result_valid === 1'b1 && result_ready === 1'b1) begin
      results_seen++;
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
  end

  initial begin
    fa_action_t  action_v4;
    fa_action_t  action_v6;
    fa_action_t  action_modified;
    fa_action_t  default_v4;
    fa_action_t  default_v6;
    fa_action_t  action_mac;
    fa_action_t  default_mac;
    fa_action_t  failsafe_v4;
    fa_action_t  failsafe_mac;
    fa_result_t  reserved_result;
    logic [31:0] status;
    logic [31:0] value;
    logic [31:0] source_v4;
    logic [31:0] dest_v4;
    logic [127:0] source_v6;
    logic [127:0] dest_v6;
    logic [47:0] source_mac;
    logic [47:0] dest_mac;
    logic [127:0] pattern;
    int unsigned waited;
    int unsigned occupied;
    int unsigned occupied_mac;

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
    expect_register("ID", IdAddr, IdValue);
    waited = 0;
    do begin
      repeat (256) @(posedge clk);
      waited += 256;
      apb_read(StatusAddr, status);
      if ($isunknown(status)) begin
        fail($sformatf("STATUS reads %h", status));
      end
    end while (status[InitBusyBit] !== 1'b0 && waited < InitCycles);
    $display("STATUS %h after %0d cycles", status, waited);
    if (status[InitBusyBit] !== 1'b0) begin
      fail("STATUS.INIT_BUSY still set");
    end
    apb_read(IrqStatusAddr, value);
    if (value[InitDoneBit] !== 1'b1) begin
      fail($sformatf("IRQ_STATUS reads %h without INIT_DONE", value));
    end
    expect_register("RSVD_COUNT", RsvdCountAddr, '0);
    apb_write(CtrlAddr, CtrlEnable);

    // Read TCAM link words, which start unknown and must read 0 with no flag
    $display("Reading TCAM link words");
    foreach (LinkEntries[i]) begin
      clear_args();
      arg[0] = {16'd0, 1'b1, 8'd0, LinkEntries[i]};
      run_command($sformatf("RAW_LINK_READ TCAM entry %0d", LinkEntries[i]), OpRawLinkRead,
                  StatusDone);
      if (cpl_data[0] !== '0 || cpl_data[1] !== '0 || cpl_flags !== 4'b0000) begin
        fail($sformatf("TCAM entry %0d link reads %h %h flags %b, expected 0", LinkEntries[i],
                       cpl_data[1], cpl_data[0], cpl_flags));
      end
    end

    // Plain commands
    $display("Running commands");
    clear_args();
    run_command("NOP", OpNop, StatusDone);
    run_command("unknown opcode", OpUnknown, StatusBadArg);

    // Partition 0 gathers IPv4 destination bits 15:0, partition 1 IPv6 source bits 15:0 and
    // partition 2 MAC destination bits 7:0 and EtherType bits 7:0
    clear_args();
    arg[0] = {22'd0, 1'b0, 1'b1, 6'd0, 2'd0};
    for (int k = 0; k < 8; k++) begin
      arg[1+k] = {7'd0, 9'(2 * k + 1), 7'd0, 9'(2 * k)};
    end
    run_command("SETUP_PARTITION IPv4", OpSetupPartition, StatusDone);
    arg[0] = {22'd0, 1'b1, 1'b1, 6'd0, 2'd1};
    run_command("SETUP_PARTITION IPv6", OpSetupPartition, StatusDone);
    for (int k = 0; k < 4; k++) begin
      arg[5+k] = {7'd0, 9'(257 + 2 * k), 7'd0, 9'(256 + 2 * k)};
    end
    arg[0] = {21'd0, 1'b1, 1'b0, 1'b1, 6'd0, 2'd2};
    run_command("SETUP_PARTITION MAC", OpSetupPartition, StatusDone);
    arg[0] = {21'd0, 1'b1, 1'b1, 1'b1, 6'd0, 2'd3};
    run_command("SETUP_PARTITION reserved profile", OpSetupPartition, StatusBadArg);

    // Actions
    action_v4 = '0;
    action_v4.permit = 1'b1;
    action_v4.redirect_en = 1'b1;
    action_v4.redirect_port = 6'd7;
    action_v4.policer_en = 1'b1;
    action_v4.policer_idx = Policer;
    action_v6 = '0;
    action_v6.mirror_en = 1'b1;
    action_v6.mirror_session = 3'd2;
    action_v6.cpu_copy = 1'b1;
    action_modified = '0;
    action_modified.permit = 1'b1;
    action_modified.dscp_en = 1'b1;
    action_modified.dscp = 6'h2A;
    default_v4 = '0;
    default_v4.permit = 1'b1;
    default_v4.cpu_copy = 1'b1;
    default_v6 = '0;
    default_v6.mirror_en = 1'b1;
    default_v6.mirror_session = 3'd5;
    action_mac = '0;
    action_mac.permit = 1'b1;
    action_mac.mirror_en = 1'b1;
    action_mac.mirror_session = 3'd4;
    action_mac.policer_en = 1'b1;
    action_mac.policer_idx = PolicerMac;
    default_mac = '0;
    default_mac.redirect_en = 1'b1;
    default_mac.redirect_port = 6'd20;
    default_mac.cpu_copy = 1'b1;
    failsafe_v4 = '0;
    failsafe_v4.cpu_copy = 1'b1;
    failsafe_v4.mirror_en = 1'b1;
    failsafe_v4.mirror_session = 3'd7;
    failsafe_v4.policer_en = 1'b1;
    failsafe_v4.policer_idx = PolicerMac;
    failsafe_mac = '0;
    failsafe_mac.permit = 1'b1;
    failsafe_mac.dscp_en = 1'b1;
    failsafe_mac.dscp = 6'h15;

    clear_args();
    arg[0] = 32'(ActionV4);
    arg[1] = 32'(action_v4);
    run_command("WRITE_ACTION", OpWriteAction, StatusDone);
    arg[0] = 32'(ActionV6);
    arg[1] = 32'(action_v6);
    run_command("WRITE_ACTION", OpWriteAction, StatusDone);
    arg[0] = 32'(ActionModified);
    arg[1] = 32'(action_modified);
    run_command("WRITE_ACTION", OpWriteAction, StatusDone);
    arg[0] = 32'(ActionMac);
    arg[1] = 32'(action_mac);
    run_command("WRITE_ACTION", OpWriteAction, StatusDone);
    clear_args();
    arg[0] = 32'(ActionV4);
    run_command("READ_ACTION", OpReadAction, StatusDone);
    if (cpl_data[0] !== 32'(action_v4) || cpl_flags !== 4'b0000) begin
      fail($sformatf("READ_ACTION returns %h flags %b, expected %h", cpl_data[0], cpl_flags,
                     32'(action_v4)));
    end

    clear_args();
    arg[0] = 32'd0;
    arg[1] = 32'(default_v4);
    run_command("WRITE_DEFAULT IPv4", OpWriteDefault, StatusDone);
    arg[0] = 32'd1;
    arg[1] = 32'(default_v6);
    run_command("WRITE_DEFAULT IPv6", OpWriteDefault, StatusDone);
    arg[0] = 32'b100;
    arg[1] = 32'(default_mac);
    run_command("WRITE_DEFAULT MAC", OpWriteDefault, StatusDone);
    arg[0] = 32'b110;
    arg[1] = 32'(failsafe_mac);
    run_command("WRITE_DEFAULT MAC fail-safe", OpWriteDefault, StatusDone);
    arg[0] = 32'b010;
    arg[1] = 32'(failsafe_v4);
    run_command("WRITE_DEFAULT IPv4 fail-safe", OpWriteDefault, StatusDone);
    arg[0] = 32'b101;
    arg[1] = 32'(action_modified);
    run_command("WRITE_DEFAULT reserved profile", OpWriteDefault, StatusBadArg);

    // Policer with full buckets of 100 and 200 bytes and the slowest refill allowed for them,
    // which adds far less than a byte during the run
    clear_args();
    arg[0] = 32'(Policer);
    arg[1] = 32'd1;
    arg[2] = 32'd1;
    arg[3] = PolicerCbs;
    arg[4] = PolicerPbs;
    run_command("WRITE_POLICER", OpWritePolicer, StatusDone);
    clear_args();
    arg[0] = 32'(Policer);
    run_command("READ_POLICER", OpReadPolicer, StatusDone);
    expect_data("READ_POLICER", '{PolicerCbs << 24, 32'd0, PolicerPbs << 24, 32'd0}, 4'b0000);

    // Color-aware policer of the MAC rule with the buckets and rates of the first
    clear_args();
    arg[0] = {15'd0, 1'b1, 6'd0, PolicerMac};
    arg[1] = 32'd1;
    arg[2] = 32'd1;
    arg[3] = PolicerCbs;
    arg[4] = PolicerPbs;
    run_command("WRITE_POLICER color-aware", OpWritePolicer, StatusDone);

    clear_args();
    arg[0] = {22'd0, 2'd2, 2'd0, 6'd10};
    run_command("WRITE_DSCP_COLOR", OpWriteDscpColor, StatusDone);

    // PCP 5 is yellow. DSCP 6 is red, so a MAC key that took its pre-color from the DSCP map at
    // its PCP would turn red.
    arg[0] = {15'd0, 1'b1, 6'd0, 2'd2, 5'd0, PcpYellow};
    run_command("WRITE_DSCP_COLOR PCP", OpWriteDscpColor, StatusDone);
    arg[0] = {22'd0, 2'd3, 2'd0, 6'(PcpGreen)};
    run_command("WRITE_DSCP_COLOR", OpWriteDscpColor, StatusDone);

    // One rule of each profile
    source_v4 = 32'h0A00_0001;
    dest_v4   = 32'hC0A8_0102;
    source_v6 = 128'h2001_0DB8_0000_0000_0000_0000_0000_0001;
    dest_v6   = 128'h2001_0DB8_0000_0000_0000_0000_0000_0002;
    insert_args(RuleV4, ActionV4, PROFILE_IPV4, 128'(source_v4), 128'(dest_v4), 8'd32);
    run_command("INSERT IPv4", OpInsert, StatusDone);
    insert_args(RuleV6, ActionV6, PROFILE_IPV6, source_v6, dest_v6, 8'd128);
    run_command("INSERT IPv6", OpInsert, StatusDone);
    source_mac = 48'h0200_5E00_0001;
    dest_mac   = 48'h0200_5E00_00A5;
    mac_insert_args(RuleMac, ActionMac, source_mac, dest_mac);
    run_command("INSERT MAC", OpInsert, StatusDone);

    // Keys of the IP profiles. Four 64-byte frames on the policer take 64 of 100 committed and
    // 200 peak bytes: green, yellow twice with 136 and 72 peak bytes left, then red with 8.
    $display("Sending keys");
    send_key("IPv4 hit 1", ipv4_key(source_v4, dest_v4, FrameV4),
             result_of(action_v4, 1'b1, RuleV4, COLOR_GREEN));
    send_key("IPv4 hit 2", ipv4_key(source_v4, dest_v4, FrameV4),
             result_of(action_v4, 1'b1, RuleV4, COLOR_YELLOW));
    send_key("IPv4 miss", ipv4_key(source_v4, dest_v4 ^ 32'h1, FrameV4),
             result_of(default_v4, 1'b0, '0, COLOR_NONE));
    send_key("IPv6 hit", ipv6_key(source_v6, dest_v6, FrameV6),
             result_of(action_v6, 1'b1, RuleV6, COLOR_NONE));
    send_key("IPv4 hit 3", ipv4_key(source_v4, dest_v4, FrameV4),
             result_of(action_v4, 1'b1, RuleV4, COLOR_YELLOW));
    send_key("IPv6 miss", ipv6_key(source_v6 ^ 128'h100, dest_v6, FrameV6),
             result_of(default_v6, 1'b0, '0, COLOR_NONE));
    send_key("IPv4 hit 4", ipv4_key(source_v4, dest_v4, FrameV4),
             result_of(action_v4, 1'b1, RuleV4, COLOR_RED));
    wait_results();

    // Counters: read, read-and-clear and the read after it
    clear_args();
    arg[0] = 32'(RuleV6);
    run_command("READ_CNT IPv6", OpReadCnt, StatusDone);
    expect_data("READ_CNT IPv6", '{32'd1, 32'd0, 32'(FrameV6), 32'd0}, 4'b0000);
    arg[0] = 32'(RuleV4);
    run_command("READ_CLEAR_CNT IPv4", OpReadClearCnt, StatusDone);
    expect_data("READ_CLEAR_CNT IPv4", '{32'd4, 32'd0, 32'(4 * FrameV4), 32'd0}, 4'b0000);
    run_command("READ_CNT IPv4 after clear", OpReadCnt, StatusDone);
    expect_data("READ_CNT IPv4 after clear", '{32'd0, 32'd0, 32'd0, 32'd0}, 4'b0000);

    // Modify the IPv6 rule's action and delete the IPv4 rule
    clear_args();
    arg[0] = {5'd0, ActionModified, 3'd0, RuleV6};
    run_command("MODIFY_ACTION", OpModifyAction, StatusDone);
    clear_args();
    arg[0] = 32'(RuleV4);
    run_command("DELETE", OpDelete, StatusDone);
    send_key("IPv6 hit after modify", ipv6_key(source_v6, dest_v6, FrameV6),
             result_of(action_modified, 1'b1, RuleV6, COLOR_NONE));
    send_key("IPv4 after delete", ipv4_key(source_v4, dest_v4, FrameV4),
             result_of(default_v4, 1'b0, '0, COLOR_NONE));
    wait_results();

    // MAC keys and one of the reserved profile. The MAC policer starts with 100 committed and 200
    // peak bytes. An 80-byte frame of PCP 5 is pre-colored yellow and leaves 120 peak bytes, and
    // one of PCP 6 is green and leaves 20 and 40. The reserved key is metered by no policer,
    // although its fail-safe action names the MAC policer.
    $display("Sending MAC and reserved keys");
    reserved_result = result_of(failsafe_v4, 1'b0, '0, COLOR_NONE);
    reserved_result.error = 1'b1;
    send_key("MAC hit pre-colored yellow",
             mac_key(source_mac, dest_mac, EtherTypeMac, PcpYellow, FrameMac),
             result_of(action_mac, 1'b1, RuleMac, COLOR_YELLOW));
    send_key("reserved profile", reserved_key(), reserved_result);
    send_key("MAC hit pre-colored green",
             mac_key(source_mac, dest_mac, EtherTypeMac, PcpGreen, FrameMac),
             result_of(action_mac, 1'b1, RuleMac, COLOR_GREEN));
    send_key("MAC miss on EtherType",
             mac_key(source_mac, dest_mac, EtherTypeMac ^ 16'h1, PcpYellow, FrameMac),
             result_of(default_mac, 1'b0, '0, COLOR_NONE));
    send_key("MAC miss on PCP", mac_key(source_mac, dest_mac, EtherTypeMac, 3'd2, FrameMac),
             result_of(default_mac, 1'b0, '0, COLOR_NONE));
    send_key("MAC miss on source",
             mac_key(source_mac ^ 48'h0100_0000_0000, dest_mac, EtherTypeMac, PcpGreen, FrameMac),
             result_of(default_mac, 1'b0, '0, COLOR_NONE));
    wait_results();

    clear_args();
    arg[0] = 32'(RuleMac);
    run_command("READ_CNT MAC", OpReadCnt, StatusDone);
    expect_data("READ_CNT MAC", '{32'd2, 32'd0, 32'(2 * FrameMac), 32'd0}, 4'b0000);
    expect_register("RSVD_COUNT", RsvdCountAddr, 32'd1);
    apb_read(IrqStatusAddr, value);
    if (value[ReservedKeyBit] !== 1'b1) begin
      fail($sformatf("IRQ_STATUS reads %h without RESERVED_KEY", value));
    end

    // Raw writes and reads of words that no rule uses
    pattern = 128'h0123_4567_89AB_CDEF_FEDC_BA98_7654_3210;
    clear_args();
    arg[0] = {16'd0, 3'd0, SpareSlot};
    for (int i = 0; i < 4; i++) begin
      arg[1+i] = pattern[32*i+:32];
    end
    run_command("RAW_SLOT_WRITE", OpRawSlotWrite, StatusDone);
    clear_args();
    arg[0] = {16'd0, 3'd0, SpareSlot};
    run_command("RAW_SLOT_READ", OpRawSlotRead, StatusDone);
    expect_data("RAW_SLOT_READ", '{pattern[31:0], pattern[63:32], pattern[95:64], pattern[127:96]},
                4'b0000);

    clear_args();
    arg[0] = {14'd0, 2'd1, 9'd0, SpareEntry};
    for (int i = 0; i < 4; i++) begin
      arg[1+i] = ~pattern[32*i+:32];
    end
    run_command("RAW_TCAM_WRITE", OpRawTcamWrite, StatusDone);
    arg[1] = '0;
    arg[2] = '0;
    arg[3] = '0;
    arg[4] = '0;
    run_command("RAW_TCAM_READ", OpRawTcamRead, StatusDone);
    expect_data("RAW_TCAM_READ", '{~pattern[31:0], ~pattern[63:32], ~pattern[95:64],
                ~pattern[127:96]}, 4'b0000);

    clear_args();
    arg[0] = 32'd15;
    arg[1] = 32'd0;
    arg[2] = 32'h5678_1234;
    run_command("RAW_RANGE_WRITE", OpRawRangeWrite, StatusDone);
    clear_args();
    arg[0] = 32'd15;
    run_command("RAW_RANGE_READ", OpRawRangeRead, StatusDone);
    expect_data("RAW_RANGE_READ", '{{16'h5678, 16'h1234}, 32'd0, 32'd0, 32'd0}, 4'b0000);

    // A directory entry that is free (used 0) with other fields set
    clear_args();
    arg[0] = 32'(RuleDirectory);
    arg[1] = 32'h0001_2344;
    arg[2] = 32'h0000_0005;
    run_command("RAW_DIR_WRITE", OpRawDirWrite, StatusDone);
    clear_args();
    arg[0] = 32'(RuleDirectory);
    run_command("RAW_DIR_READ", OpRawDirRead, StatusDone);
    if (cpl_data[0] !== 32'h0001_2344 || cpl_data[1] !== 32'h0000_0005 ||
        cpl_flags !== 4'b0000) begin
      fail("RAW_DIR_READ does not return the entry written");
    end

    clear_args();
    arg[0] = 32'(SpareSlot);
    arg[1] = 32'h0ABC_DEF1;
    run_command("RAW_LINK_WRITE", OpRawLinkWrite, StatusDone);
    clear_args();
    arg[0] = 32'(SpareSlot);
    run_command("RAW_LINK_READ", OpRawLinkRead, StatusDone);
    if (cpl_data[0] !== 32'h0ABC_DEF1 || cpl_flags !== 4'b0000) begin
      fail("RAW_LINK_READ does not return the link written");
    end

    // Counter pair written raw, read raw, then read and cleared
    clear_args();
    arg[0] = {12'd0, 1'b0, 1'b0, 1'b1, 1'b0, 3'd0, RuleCounter};
    arg[1] = 32'd5;
    arg[3] = 32'd1000;
    run_command("RAW_CNT_WRITE", OpRawCntWrite, StatusDone);
    clear_args();
    arg[0] = 32'(RuleCounter);
    run_command("RAW_CNT_READ packets", OpRawCntRead, StatusDone);
    if (cpl_data[0] !== 32'd5 || cpl_data[1] !== 32'd0 || cpl_data[2][1:0] !== 2'b01 ||
        cpl_flags !== 4'b0000) begin
      fail("RAW_CNT_READ of the packet word does not return the count and flag written");
    end
    arg[0] = {15'd0, 1'b1, 3'd0, RuleCounter};
    run_command("RAW_CNT_READ bytes", OpRawCntRead, StatusDone);
    if (cpl_data[0] !== 32'd1000 || cpl_data[1] !== 32'd0 || cpl_data[2][1:0] !== 2'b00 ||
        cpl_flags !== 4'b0000) begin
      fail("RAW_CNT_READ of the byte word does not return the count written");
    end
    clear_args();
    arg[0] = 32'(RuleCounter);
    run_command("READ_CLEAR_CNT written pair", OpReadClearCnt, StatusDone);
    expect_data("READ_CLEAR_CNT written pair", '{32'd5, 32'd0, 32'd1000, 32'd0}, 4'b0001);
    run_command("READ_CNT cleared pair", OpReadCnt, StatusDone);
    expect_data("READ_CNT cleared pair", '{32'd0, 32'd0, 32'd0, 32'd0}, 4'b0000);

    // One scrub pass over every bank, with keys, finds no error
    $display("Scrubbing");
    apb_write(CtrlAddr, CtrlEnable | CtrlScrub);
    send_key("IPv6 hit while scrubbing", ipv6_key(source_v6, dest_v6, FrameV6),
             result_of(action_modified, 1'b1, RuleV6, COLOR_NONE));
    waited = 0;
    do begin
      repeat (64) @(posedge clk);
      waited += 64;
      apb_read(ScrubStatusAddr, value);
    end while (value[31:16] == '0 && waited < ScrubCycles);
    apb_write(CtrlAddr, CtrlEnable);
    $display("SCRUB_STATUS %h after %0d cycles", value, waited);
    if ($isunknown(value) || value[31:16] == '0) begin
      fail("no scrub pass ended");
    end
    wait_results();
    expect_register("ECC_STATUS", EccStatusAddr, '0);
    expect_register("UNC_COUNT", UncCountAddr, '0);
    expect_register("COR_COUNT", CorCountAddr, '0);
    expect_register("HARD_COUNT", HardCountAddr, '0);
    expect_register("FIX_DROPS", FixDropsAddr, '0);

    // Occupancy: the IPv6 pair in partition 1, the MAC rule in partition 2, nothing in partitions
    // 0 and 3 or the TCAM
    occupied = 0;
    occupied_mac = 0;
    for (int b = 0; b < 8; b++) begin
      apb_read(BankOccAddr + 12'(4 * b), value);
      if ($isunknown(value) || ((b < 2 || b > 5) && value != 0)) begin
        fail($sformatf("BANK_OCC[%0d] reads %h", b, value));
      end else if (b >= 2 && b <= 3) begin
        occupied += value;
      end else if (b >= 4 && b <= 5) begin
        occupied_mac += value;
      end
    end
    if (occupied != 2) begin
      fail($sformatf("partition 1 holds %0d slots, expected 2", occupied));
    end
    if (occupied_mac != 1) begin
      fail($sformatf("partition 2 holds %0d slots, expected 1", occupied_mac));
    end
    expect_register("TCAM_OCC", TcamOccAddr, '0);
    expect_register("CMD_COUNT", CmdCountAddr, completions);

    if (results_seen != 16) begin
      fail($sformatf("%0d results seen, expected 16", results_seen));
    end
    if (errors == 0) begin
      $display("PASS tb_four_state (%0d cycles, %0d commands, %0d results)", cycle, completions,
               results_seen);
    end else begin
      $display("FAIL tb_four_state: %0d errors", errors);
      $fatal(1, "four-state run failed");
    end
    $finish;
  end

endmodule
