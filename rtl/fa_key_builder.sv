// Lookup key builder

`include "fa_assert.svh"

module fa_key_builder
  import fa_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  fa_key_t                  key_i,
    input  logic     [NumRanges-1:0] range_hit_i,
    output fa_lkey_t                 lkey_o
);

  localparam int unsigned V4AddrW = 32;

  // Place the addresses in the two lanes
  always_comb begin
    if (key_i.profile == PROFILE_IPV6) begin
      lkey_o.lane0 = key_i.src_addr;
      lkey_o.lane1 = key_i.dst_addr;
    end else begin
      lkey_o.lane0 = LaneW'({key_i.src_addr[V4AddrW-1:0], key_i.dst_addr[V4AddrW-1:0]});
      lkey_o.lane1 = '0;
    end
  end

  // Fill the common lane
  assign lkey_o.common.range_hit = range_hit_i;
  assign lkey_o.common.frag = key_i.frag;
  assign lkey_o.common.in_port = key_i.in_port;
  assign lkey_o.common.vlan = key_i.vlan;
  assign lkey_o.common.tcp_flags = key_i.tcp_flags;
  assign lkey_o.common.dscp = key_i.dscp;
  assign lkey_o.common.proto = key_i.proto;
  assign lkey_o.common.dport = key_i.dport;
  assign lkey_o.common.sport = key_i.sport;

  assign lkey_o.profile = key_i.profile;
  assign lkey_o.frame_len = key_i.frame_len;

  `FA_ASSERT(Ipv4LaneOneZeroA, (lkey_o.profile == PROFILE_IPV4) |-> (lkey_o.lane1 == '0), clk_i,
             rst_ni)
  `FA_ASSERT(Ipv4UpperLaneZeroA,
             (lkey_o.profile == PROFILE_IPV4) |-> (lkey_o.lane0[LaneW-1:2*V4AddrW] == '0), clk_i,
             rst_ni)

endmodule
