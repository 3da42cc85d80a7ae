// Shared parts of the four-state testbenches

  localparam realtime Period = 1.74ns;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned InitCycles = 12000;
  localparam int unsigned CommandCycles = 20000;
  localparam int unsigned DrainCycles = 200;
  localparam int unsigned ScrubCycles = 2000;
  localparam int unsigned NumArgs = CmdArgs;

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
  localparam logic [11:0] ArgHighAddr = 12'h160;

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
  int unsigned               push_cycle;
  int unsigned               done_cycle;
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

  // ARG0 to ARG14 sit at 0x104 and ARG15 and ARG16 at 0x160
  function automatic logic [11:0] arg_address(input int unsigned index);
    if (index < CmdArgsLow) begin
      return ArgAddr + 12'(4 * index);
    end
    return ArgHighAddr + 12'(4 * (index - CmdArgsLow));
  endfunction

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
      apb_write(arg_address(i), arg[i]);
    end
    push_cycle = cycle;
    done_cycle = '1;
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
    done_cycle = cycle;

    for (int i = 0; i < 4; i++) begin
      apb_read(CplDataAddr + 12'(4 * i), cpl_data[i]);
    end
    apb_write(CplPopAddr, '0);
    completions++;

    cpl_status = head[19:16];
    cpl_flags  = head[23:20];
    for (int i = 0; i < 4; i++) begin
      if ($isunknown(cpl_data[i])) begin
        fail($sformatf("%s: CPL_DATA[%0d] reads %h", name, i, cpl_data[i]));
      end
    end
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

  // Bucket hash functions of a gathered value
  function automatic logic [7:0] xtime(input logic [7:0] value);
    return {value[6:0], 1'b0} ^ (value[7] ? 8'h1D : 8'h00);
  endfunction

  function automatic logic [7:0] hash0(input logic [15:0] gathered);
    return gathered[7:0] ^ gathered[15:8];
  endfunction

  function automatic logic [7:0] hash1(input logic [15:0] gathered);
    return xtime(gathered[7:0]) ^ gathered[15:8];
  endfunction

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

  // Fill the window fields: bytes below window_len known, the rest unknown, and l4_offset
  // unknown while l4_valid is 0
  function automatic fa_key_t with_window(input fa_key_t value, input logic [6:0] window_len,
                                          input logic l4_valid, input logic [5:0] l4_offset,
                                          input logic [UdfWindowBytes-1:0][7:0] bytes);
    value.window_len = window_len;
    value.l4_valid   = l4_valid;
    value.l4_offset  = l4_valid ? l4_offset : 'x;
    for (int i = 0; i < UdfWindowBytes; i++) begin
      value.window[i] = i < window_len ? bytes[i] : 8'bx;
    end
    return value;
  endfunction

  function automatic logic [UdfWindowBytes-1:0][7:0] byte_pattern(input logic [7:0] seed);
    logic [UdfWindowBytes-1:0][7:0] bytes;
    for (int i = 0; i < UdfWindowBytes; i++) begin
      bytes[i] = seed + 8'(37 * i);
    end
    return bytes;
  endfunction

  // Window of a frame behind a 14-byte Ethernet header, at most 64 bytes
  function automatic logic [6:0] frame_window_len(input logic [13:0] frame_len);
    return frame_len >= 14'd78 ? 7'd64 : frame_len >= 14'd14 ? 7'(frame_len - 14'd14) : 7'd0;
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
    return with_window(value, frame_window_len(frame_len), 1'b1, 6'd20, byte_pattern(8'h45));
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
    return with_window(value, frame_window_len(frame_len), 1'b1, 6'd40, byte_pattern(8'h60));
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
    return with_window(value, frame_window_len(frame_len), 1'b0, 'x, byte_pattern(8'h81));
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
