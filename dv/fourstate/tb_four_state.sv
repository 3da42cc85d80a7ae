// Four-state run of the top level

`timescale 1ns / 1ps

module tb_four_state;
  import fa_pkg::*;

  localparam time Period = 1.74ns;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned InitCycles = 12000;
  localparam int unsigned CommandCycles = 20000;
  localparam int unsigned DrainCycles = 200;
  localparam int unsigned ScrubCycles = 2000;
  localparam int unsigned NumArgs = 15;

  // Registers
  localparam logic [11:0] IdAddr = 12'h000;
  localparam logic [11:0] CtrlAddr = 12'h004;
  localparam logic [11:0] StatusAddr = 12'h008;
  localparam logic [11:0] IrqStatusAddr = 12'h010;
  localparam logic [11:0] EccStatusAddr = 12'h018;
  localparam logic [11:0] UncCountAddr = 12'h020;
  localparam logic [11:0] CmdCountAddr = 12'h024;
  localparam logic [11:0] ScrubStatusAddr = 12'h030;
  localparam logic [11:0] TcamOccAddr = 12'h034;
  localparam logic [11:0] CorCountAddr = 12'h03C;
  localparam logic [11:0] BankOccAddr = 12'h040;
  localparam logic [11:0] HardCountAddr = 12'h074;
  localparam logic [11:0] FixDropsAddr = 12'h078;
  localparam logic [11:0] CmdAddr = 12'h100;
  localparam logic [11:0] ArgAddr = 12'h104;
  localparam logic [11:0] CplHeadAddr = 12'h140;
  localparam logic [11:0] CplDataAddr = 12'h144;
  localparam logic [11:0] CplPopAddr = 12'h154;
  localparam logic [11:0] RsvdCountAddr = 12'h15C;

  localparam logic [31:0] IdValue = 32'h4641_0100;
  localparam logic [31:0] CtrlEnable = 32'h1;
  localparam logic [31:0] CtrlScrub = 32'h2;
  localparam int unsigned InitBusyBit = 0;
  localparam int unsigned InitDoneBit = 3;
  localparam int unsigned ReservedKeyBit = 7;
  localparam int unsigned CplValidBit = 31;

  // Command opcodes
  localparam logic [7:0] OpNop = 8'h00;
  localparam logic [7:0] OpInsert = 8'h01;
  localparam logic [7:0] OpDelete = 8'h02;
  localparam logic [7:0] OpModifyAction = 8'h03;
  localparam logic [7:0] OpReadClearCnt = 8'h04;
  localparam logic [7:0] OpReadCnt = 8'h05;
  localparam logic [7:0] OpReadPolicer = 8'h06;
  localparam logic [7:0] OpWritePolicer = 8'h07;
  localparam logic [7:0] OpSetupPartition = 8'h08;
  localparam logic [7:0] OpWriteAction = 8'h09;
  localparam logic [7:0] OpWriteDefault = 8'h0A;
  localparam logic [7:0] OpWriteDscpColor = 8'h0B;
  localparam logic [7:0] OpRawSlotRead = 8'h0C;
  localparam logic [7:0] OpRawSlotWrite = 8'h0D;
  localparam logic [7:0] OpRawTcamRead = 8'h0E;
  localparam logic [7:0] OpRawTcamWrite = 8'h0F;
  localparam logic [7:0] OpRawRangeRead = 8'h10;
  localparam logic [7:0] OpRawRangeWrite = 8'h11;
  localparam logic [7:0] OpRawDirRead = 8'h12;
  localparam logic [7:0] OpRawDirWrite = 8'h13;
  localparam logic [7:0] OpRawCntWrite = 8'h14;
  localparam logic [7:0] OpReadAction = 8'h15;
  localparam logic [7:0] OpRawLinkRead = 8'h16;
  localparam logic [7:0] OpRawLinkWrite = 8'h17;
  localparam logic [7:0] OpRawCntRead = 8'h18;
  localparam logic [7:0] OpUnknown = 8'h3F;

  // Completion statuses
  localparam logic [3:0] StatusDone = 4'd0;
  localparam logic [3:0] StatusBadArg = 4'd6;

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

  logic                      clk;
  logic                      rst_n;
  logic                      key_valid;
  logic                      key_ready;
  fa_key_t                   key;
  logic                      result_valid;
  logic                      result_ready;
  fa_result_t                result;
  logic                      psel;
  logic                      penable;
  logic                      pwrite;
  logic       [ApbAddrW-1:0] paddr;
  logic       [ApbDataW-1:0] pwdata;
  logic       [         3:0] pstrb;
  logic       [         2:0] pprot;
  logic                      pready;
  logic       [ApbDataW-1:0] prdata;
  logic                      pslverr;
  logic                      irq;

  int unsigned               errors;
  int unsigned               cycle;
  int unsigned               completions;
  int unsigned               results_seen;
  bit                        in_reset;
  bit                        checking;
  logic       [        31:0] arg                               [NumArgs];
  logic       [         3:0] cpl_status;
  logic       [         3:0] cpl_flags;
  logic       [        31:0] cpl_data                          [4];
  logic       [         7:0] tag;
  fa_result_t                expected_results                  [$];
  string                     expected_names                    [$];

  fa_acl_top u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .key_valid_i   (key_valid),
      .key_ready_o   (key_ready),
      .key_i         (key),
      .result_valid_o(result_valid),
      .result_ready_i(result_ready),
      .result_o      (result),
      .apb_psel_i    (psel),
      .apb_penable_i (penable),
      .apb_pwrite_i  (pwrite),
      .apb_paddr_i   (paddr),
      .apb_pwdata_i  (pwdata),
      .apb_pstrb_i   (pstrb),
      .apb_pprot_i   (pprot),
      .apb_pready_o  (pready),
      .apb_prdata_o  (prdata),
      .apb_pslverr_o (pslverr),
      .irq_o         (irq)
  );

  // Clock
  initial begin
    clk = 1'b0;
    forever #(Period / 2) clk = ~clk;
  end

  // Count an error and report the first ones
  task automatic fail(input string message);
    errors++;
    if (errors <= 30) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endtask

  task automatic expect_known(input string name, input logic [63:0] value);
    if ($isunknown(value)) begin
      fail($sformatf("%s is unknown (%b)%s", name, value, in_reset ? " in reset" : ""));
    end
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

  // Read one register
  task automatic apb_read(input logic [11:0] address, output logic [31:0] data);
    @(posedge clk);
    psel   <= 1'b1;
    paddr  <= address;
    pwrite <= 1'b0;
    @(posedge clk);
    penable <= 1'b1;
    do @(negedge clk); while (pready !== 1'b1);
    data = prdata;
    if (pslverr !== 1'b0) begin
      fail($sformatf("read of %h gets PSLVERR", address));
    end
    @(posedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
    paddr   <= 'x;
  endtask

  // Write one register
  task automatic apb_write(input logic [11:0] address, input logic [31:0] data);
    @(posedge clk);
    psel   <= 1'b1;
    paddr  <= address;
    pwrite <= 1'b1;
    pwdata <= data;
    pstrb  <= 4'hf;
    @(posedge clk);
    penable <= 1'b1;
    do @(negedge clk); while (pready !== 1'b1);
    if (pslverr !== 1'b0) begin
      fail($sformatf("write of %h gets PSLVERR", address));
    end
    @(posedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
    pwrite  <= 1'b0;
    paddr   <= 'x;
    pwdata  <= 'x;
    pstrb   <= 'x;
  endtask

  task automatic expect_register(input string name, input logic [11:0] address,
                                 input logic [31:0] expected);
    logic [31:0] value;
    apb_read(address, value);
    if (value !== expected) begin
      fail($sformatf("%s reads %h, expected %h", name, value, expected));
    end
  endtask

  task automatic clear_args();
    for (int i = 0; i < NumArgs; i++) begin
      arg[i] = '0;
    end
  endtask

  // Push one command with the arguments in arg, wait for its completion and pop it
  task automatic run_command(input string name, input logic [7:0] opcode,
                             input logic [3:0] expected_status);
    logic [31:0] head;
    int unsigned waited;

    tag++;
    for (int i = 0; i < NumArgs; i++) begin
      apb_write(ArgAddr + 12'(4 * i), arg[i]);
    end
    apb_write(CmdAddr, {16'h0, tag, opcode});

    waited = 0;
    do begin
      apb_read(CplHeadAddr, head);
      waited += 4;
    end while (head[CplValidBit] !== 1'b1 && waited < CommandCycles);
    if (head[CplValidBit] !== 1'b1) begin
      fail($sformatf("%s: no completion after %0d cycles", name, waited));
      return;
    end

    for (int i = 0; i < 4; i++) begin
      apb_read(CplDataAddr + 12'(4 * i), cpl_data[i]);
    end
    apb_write(CplPopAddr, '0);
    completions++;

    cpl_status = head[19:16];
    cpl_flags  = head[23:20];
    if ($isunknown(head) || head[7:0] !== opcode || head[15:8] !== tag) begin
      fail($sformatf("%s: completion head %h for opcode %h and tag %h", name, head, opcode, tag));
    end
    if (cpl_status !== expected_status) begin
      fail($sformatf("%s: status %0d, expected %0d", name, cpl_status, expected_status));
    end
    $display("Command %s: status %0d, data %h %h %h %h, flags %b", name, cpl_status, cpl_data[3],
             cpl_data[2], cpl_data[1], cpl_data[0], cpl_flags);
  endtask

  task automatic expect_data(input string name, input logic [31:0] expected[4],
                             input logic [3:0] expected_flags);
    for (int i = 0; i < 4; i++) begin
      if (cpl_data[i] !== expected[i]) begin
        fail($sformatf("%s: data%0d %h, expected %h", name, i, cpl_data[i], expected[i]));
      end
    end
    if (cpl_flags !== expected_flags) begin
      fail($sformatf("%s: flags %b, expected %b", name, cpl_flags, expected_flags));
    end
  endtask

  // Send one key and queue the result that the specification gives for it
  task automatic send_key(input string name, input fa_key_t value, input fa_result_t expected);
    @(posedge clk);
    key_valid <= 1'b1;
    key       <= value;
    do @(negedge clk); while (key_ready !== 1'b1);
    expected_results.push_back(expected);
    expected_names.push_back(name);
    @(posedge clk);
    key_valid <= 1'b0;
    key       <= 'x;
  endtask

  task automatic wait_results();
    int unsigned waited;
    waited = 0;
    while (expected_results.size() != 0 && waited < DrainCycles) begin
      @(posedge clk);
      waited++;
    end
    if (expected_results.size() != 0) begin
      fail($sformatf("%0d results missing", expected_results.size()));
      expected_results.delete();
      expected_names.delete();
    end
  endtask

  // Result of an action as the result forming table gives it
  function automatic fa_result_t result_of(input fa_action_t action, input logic hit,
                                           input logic [12:0] rule, input fa_color_e color);
    fa_result_t value;
    value                = '0;
    value.permit         = action.permit;
    value.redirect_en    = action.redirect_en;
    value.redirect_port  = action.redirect_port;
    value.mirror_en      = action.mirror_en;
    value.mirror_session = action.mirror_session;
    value.cpu_copy       = action.cpu_copy;
    value.dscp_en        = action.dscp_en;
    value.dscp           = action.dscp;
    value.color          = action.policer_en ? color : COLOR_NONE;
    value.hit            = hit;
    value.rule           = hit ? rule : '0;
    value.error          = 1'b0;
    return value;
  endfunction

  // Build keys with every field that the profile does not use left unknown
  function automatic fa_key_t ipv4_key(input logic [31:0] source, input logic [31:0] destination,
                                       input logic [13:0] frame_len);
    fa_key_t value;
    value                = 'x;
    value.profile        = PROFILE_IPV4;
    value.src_addr[31:0] = source;
    value.dst_addr[31:0] = destination;
    value.sport          = 16'd1234;
    value.dport          = 16'd80;
    value.proto          = 8'd6;
    value.dscp           = 6'd10;
    value.tcp_flags      = 8'h10;
    value.vlan           = 12'd100;
    value.in_port        = 6'd3;
    value.frag           = '0;
    value.frame_len      = frame_len;
    return value;
  endfunction

  function automatic fa_key_t ipv6_key(input logic [127:0] source, input logic [127:0] destination,
                                       input logic [13:0] frame_len);
    fa_key_t value;
    value           = 'x;
    value.profile   = PROFILE_IPV6;
    value.src_addr  = source;
    value.dst_addr  = destination;
    value.sport     = 16'd5353;
    value.dport     = 16'd443;
    value.proto     = 8'd17;
    value.dscp      = 6'd46;
    value.tcp_flags = '0;
    value.vlan      = 12'd200;
    value.in_port   = 6'd9;
    value.frag      = '0;
    value.frame_len = frame_len;
    return value;
  endfunction

  function automatic fa_key_t mac_key(input logic [47:0] source, input logic [47:0] destination,
                                      input logic [15:0] ethertype, input logic [2:0] pcp,
                                      input logic [13:0] frame_len);
    fa_key_t value;
    value                = 'x;
    value.profile        = PROFILE_MAC;
    value.ethertype      = ethertype;
    value.pcp            = pcp;
    value.src_addr[47:0] = source;
    value.dst_addr[47:0] = destination;
    value.vlan           = 12'd300;
    value.in_port        = 6'd12;
    value.frame_len      = frame_len;
    return value;
  endfunction

  function automatic fa_key_t reserved_key();
    fa_key_t value;
    value         = 'x;
    value.profile = PROFILE_RESERVED;
    return value;
  endfunction

  // Fill the arguments of an insert with exact addresses and every other field any
  task automatic insert_args(input logic [12:0] rule, input logic [10:0] action,
                             input fa_profile_e profile, input logic [127:0] source,
                             input logic [127:0] destination, input logic [7:0] length);
    clear_args();
    arg[0] = {profile[0], profile[1], 3'd0, action, 3'd0, rule};
    for (int i = 0; i < 4; i++) begin
      arg[1+i] = source[32*i+:32];
      arg[5+i] = destination[32*i+:32];
    end
    arg[9]  = {7'd0, 1'b1, 8'd0, length, length};
    arg[10] = 32'hFFFF_0000;
    arg[11] = 32'hFFFF_0000;
    arg[13] = 32'h0000_1000;
    arg[14] = {2'd0, 14'h3FFF, 16'd0};
  endtask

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
