// Partition index, gather and bucket hash

`include "fa_assert.svh"

module fa_partition_index
  import fa_pkg::*;
#(
    parameter int unsigned Partitions = NumPartitions
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            key_valid_i,
    input  fa_profile_e                     profile_i,
    input  logic         [GatherSpaceW-1:0] gather_space_i,
    input  logic                            write_i,
    input  logic         [    PartIdxW-1:0] index_i,
    input  fa_part_cfg_t                    cfg_i,
    output fa_part_cfg_t                    cfg_o         [NumPartitions],
    output logic         [    NumBanks-1:0] probe_o,
    output logic         [  BucketIdxW-1:0] bucket_o      [     NumBanks]
);

  // Positions above the gather space read as zero. The engine refuses them, so only a
  // fault can select one.
  localparam int unsigned PaddedW = 1 << PosW;

  // Check the number of partitions built
  if (Partitions < 1 || Partitions > NumPartitions) begin : g_bad_partitions
    $error("fa_partition_index: Partitions must lie in 1 to NumPartitions");
  end

  fa_part_cfg_t cfg_q[NumPartitions];
  logic [PaddedW-1:0] gather_space;

  // Write one partition at the end of S2
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned p = 0; p < NumPartitions; p++) begin
        cfg_q[p] <= '0;
      end
    end else if (write_i) begin
      cfg_q[index_i] <= cfg_i;
    end
  end

  assign gather_space = PaddedW'(gather_space_i);

  for (genvar p = 0; p < Partitions; p++) begin : g_partition
    logic [GatherBits-1:0] gathered;
    logic probed;

    // Gather the selected key bits
    for (genvar j = 0; j < GatherBits; j++) begin : g_bit
      assign gathered[j] = gather_space[cfg_q[p].pos[j]];
    end

    // Probe no partition for the reserved profile, whatever a partition holds
    assign probed = key_valid_i && cfg_q[p].enable && (cfg_q[p].profile == profile_i)
        && (profile_i != PROFILE_RESERVED);

    // Hash into the partition's two banks
    assign probe_o[2*p] = probed;
    assign probe_o[2*p+1] = probed;
    assign bucket_o[2*p] = hash_h0(gathered);
    assign bucket_o[2*p+1] = hash_h1(gathered);

    `FA_ASSERT(ProbeBucketKnownA, probed |-> !$isunknown({bucket_o[2*p], bucket_o[2*p+1]}), clk_i,
               rst_ni)
  end

  // Leave the banks of partitions that are not built idle
  for (genvar p = Partitions; p < NumPartitions; p++) begin : g_absent
    assign probe_o[2*p] = 1'b0;
    assign probe_o[2*p+1] = 1'b0;
    assign bucket_o[2*p] = '0;
    assign bucket_o[2*p+1] = '0;
  end

  assign cfg_o = cfg_q;

`ifndef SYNTHESIS
  // Check that a written partition gathers only from the gather space
  logic [GatherBits-1:0] write_pos_ok;

  for (genvar j = 0; j < GatherBits; j++) begin : g_write_pos
    assign write_pos_ok[j] = 32'(cfg_i.pos[j]) < GatherSpaceW;
  end

  `FA_ASSERT(WritePosInSpaceA, write_i |-> (write_pos_ok == '1), clk_i, rst_ni)
`endif

  `FA_ASSERT(ProbeOnlyKeysA, (probe_o != '0) |-> key_valid_i, clk_i, rst_ni)
  `FA_ASSERT(ReservedNoProbeA, (profile_i == PROFILE_RESERVED) |-> (probe_o == '0), clk_i, rst_ni)
  `FA_ASSERT(NoProbeDuringWriteA, write_i |-> (probe_o == '0), clk_i, rst_ni)
  `FA_ASSERT_KNOWN(ProbeKnownA, probe_o, clk_i, rst_ni)

endmodule
