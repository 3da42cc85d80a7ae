// Host command queue

`include "fa_assert.svh"

module fa_cmd_queue
  import fa_pkg::*;
#(
    localparam int unsigned CountW = $clog2(CmdQueueDepth + 1)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 push_i,
    input  fa_cmd_t              push_cmd_i,
    output logic                 full_o,
    output logic    [CountW-1:0] count_o,
    output logic                 cmd_valid_o,
    output fa_cmd_t              cmd_o,
    input  logic                 cmd_ready_i
);

  localparam int unsigned PtrW = $clog2(CmdQueueDepth);
  localparam int unsigned CmdW = $bits(fa_cmd_t);
  localparam int unsigned HighArgsW = (CmdArgs - CmdArgsLow) * ApbDataW;
  localparam int unsigned LowW = CmdW - HighArgsW;

  logic [PtrW:0] wr_ptr_q;
  logic [PtrW:0] wr_ptr_d;
  logic [PtrW:0] rd_ptr_q;
  logic [PtrW:0] rd_ptr_d;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_d;
  logic read_pending_q;
  logic head_valid_q;
  logic head_valid_d;
  fa_cmd_t head_q;

  logic pop;
  logic ram_empty;
  logic read_req;
  logic [PtrW-1:0] ram_addr;
  logic [CmdW-1:0] ram_rdata;

  // Arbitrate the RAM port
  assign pop = head_valid_q & cmd_ready_i;
  assign ram_empty = wr_ptr_q == rd_ptr_q;

  // A push owns the single RAM port, so a head refill waits for the next cycle without one.
  assign read_req = ~push_i & ~ram_empty & ~read_pending_q & ~head_valid_q;
  assign ram_addr = push_i ? wr_ptr_q[PtrW-1:0] : rd_ptr_q[PtrW-1:0];

  // Keep ARG15 and ARG16 in a RAM of their own
  // The opcode, the tag and ARG0 to ARG14 fit two macro columns. The two later words would need a
  // third column, and as 16 x 64 bits the wrapper holds them in flops instead. Both RAMs share
  // every access, so the queue behaves as one memory.
  fa_ram_sp #(
      .Depth(CmdQueueDepth),
      .Width(LowW)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (push_i | read_req),
      .we_i   (push_i),
      .addr_i (ram_addr),
      .wdata_i(push_cmd_i[LowW-1:0]),
      .rdata_o(ram_rdata[LowW-1:0])
  );

  fa_ram_sp #(
      .Depth(CmdQueueDepth),
      .Width(HighArgsW)
  ) u_high_ram (
      .clk_i  (clk_i),
      .req_i  (push_i | read_req),
      .we_i   (push_i),
      .addr_i (ram_addr),
      .wdata_i(push_cmd_i[CmdW-1:LowW]),
      .rdata_o(ram_rdata[CmdW-1:LowW])
  );

  // Advance pointers and occupancy
  always_comb begin
    wr_ptr_d = wr_ptr_q;
    rd_ptr_d = rd_ptr_q;
    count_d = count_q;
    head_valid_d = head_valid_q;

    if (push_i) begin
      wr_ptr_d = wr_ptr_q + 1'b1;
    end
    if (read_req) begin
      rd_ptr_d = rd_ptr_q + 1'b1;
    end

    if (push_i && !pop) begin
      count_d = count_q + 1'b1;
    end else if (!push_i && pop) begin
      count_d = count_q - 1'b1;
    end

    if (read_pending_q) begin
      head_valid_d = 1'b1;
    end else if (pop) begin
      head_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q <= '0;
      read_pending_q <= 1'b0;
      head_valid_q <= 1'b0;
    end else begin
      wr_ptr_q <= wr_ptr_d;
      rd_ptr_q <= rd_ptr_d;
      count_q <= count_d;
      read_pending_q <= read_req;
      head_valid_q <= head_valid_d;
    end
  end

  // Load the head from the RAM
  always_ff @(posedge clk_i) begin
    if (read_pending_q) begin
      head_q <= fa_cmd_t'(ram_rdata);
    end
  end

  assign full_o = count_q == CountW'(CmdQueueDepth);
  assign count_o = count_q;
  assign cmd_valid_o = head_valid_q;
  assign cmd_o = head_q;

  // Check occupancy and handshakes
  `FA_ASSERT(CountInRange, count_q <= CountW'(CmdQueueDepth), clk_i, rst_ni)
  `FA_ASSERT(
      CountMatchesPointers,
      count_q == CountW'(wr_ptr_q - rd_ptr_q) + CountW'(read_pending_q) + CountW'(head_valid_q),
      clk_i, rst_ni)
  `FA_ASSERT(NoPushWhenFull, push_i |-> !full_o, clk_i, rst_ni)
  `FA_ASSERT(RefillOnlyIntoEmptyHead, read_pending_q |-> !head_valid_q, clk_i, rst_ni)
  `FA_ASSERT(HeadHeldUntilTaken, cmd_valid_o && !cmd_ready_i |=> cmd_valid_o && $stable(cmd_o),
             clk_i, rst_ni)
  `FA_ASSERT_KNOWN(PushKnown, push_i, clk_i, rst_ni)
  `FA_ASSERT_KNOWN(CmdValidKnown, cmd_valid_o, clk_i, rst_ni)
  `FA_ASSERT(CmdKnownWhenValid, cmd_valid_o |-> !$isunknown(cmd_o), clk_i, rst_ni)
  `FA_ASSERT(HighArgsKnownOnPush, push_i |-> !$isunknown(push_cmd_i.args[CmdArgs-1:CmdArgsLow]),
             clk_i, rst_ni)

endmodule
