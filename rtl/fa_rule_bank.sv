// Rule bank, 256 buckets of four slots

`include "fa_assert.svh"

module fa_rule_bank
  import fa_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         probe_i,
    input  logic        [BucketIdxW-1:0] probe_bucket_i,
    input  logic                         op_valid_i,
    input  fa_op_kind_e                  op_kind_i,
    input  logic                         op_selected_i,
    input  logic        [BucketIdxW-1:0] op_bucket_i,
    input  logic        [     RuleW-1:0] op_index_i,
    input  logic        [   BucketW-1:0] op_wdata_i,
    output logic        [   BucketW-1:0] rdata_o,
    output logic                         probed_o
);

  logic op_read;
  logic op_write;
  logic op_init;
  logic req;
  logic we;
  logic [BucketIdxW-1:0] addr;
  logic probed_q;

  // Decode the op in S2
  assign op_read = op_valid_i
      && (((op_kind_i == OP_BANK_READ) && op_selected_i) || (op_kind_i == OP_SCRUB));
  assign op_write = op_valid_i && (op_kind_i == OP_BANK_WRITE) && op_selected_i;
  assign op_init = op_valid_i && (op_kind_i == OP_INIT) && (op_index_i[RuleW-1:BucketIdxW] == '0);

  assign req = probe_i || op_read || op_write || op_init;
  assign we = op_write || op_init;

  always_comb begin
    if (probe_i) begin
      addr = probe_bucket_i;
    end else if (op_init) begin
      addr = op_index_i[BucketIdxW-1:0];
    end else begin
      addr = op_bucket_i;
    end
  end

  fa_ram_sp #(
      .Depth(NumBuckets),
      .Width(BucketW)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(op_wdata_i),
      .rdata_o(rdata_o)
  );

  // Flag the data of a key probe in S3
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probed_q <= 1'b0;
    end else begin
      probed_q <= probe_i;
    end
  end

  assign probed_o = probed_q;

  `FA_ASSERT(ProbeOrOpA, !(probe_i && op_valid_i), clk_i, rst_ni)
  `FA_ASSERT(OneAccessKindA, $onehot0({probe_i, op_read, op_write, op_init}), clk_i, rst_ni)
  `FA_ASSERT_KNOWN(ReqKnownA, {req, we}, clk_i, rst_ni)
  `FA_ASSERT(AddrKnownA, req |-> !$isunknown(addr), clk_i, rst_ni)

endmodule
