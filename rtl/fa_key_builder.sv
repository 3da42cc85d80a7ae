// Lookup key builder

`include "fa_assert.svh"

module fa_key_builder
  import fa_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  fa_key_t                                 key_i,
    input  logic                                    mac_key_i,
    input  logic     [NumRanges-1:0]                range_hit_i,
    input  logic     [UdfChunks-1:0][UdfChunkW-1:0] udf_i,
    input  logic     [UdfChunks-1:0]                udf_present_i,
    output logic     [    PortW-1:0]                sport_o,
    output logic     [    PortW-1:0]                dport_o,
    output fa_lkey_t                                lkey_o
);

  localparam int unsigned V4AddrW = 32;

  logic [PortW-1:0] sport;
  logic [PortW-1:0] dport;

  // Select the ports ahead of the range checkers, which compare the built lane.
  // The select comes from a copy of the MAC flag, because the profile register
  // also drives every lane select and its load would slow the range compare.
  assign sport   = mac_key_i ? key_i.ethertype : key_i.sport;
  assign dport   = mac_key_i ? '0 : key_i.dport;
  assign sport_o = sport;
  assign dport_o = dport;

  // Place the addresses in the two lanes
  always_comb begin
    unique case (key_i.profile)
      PROFILE_IPV4: begin
        lkey_o.lane0 = LaneW'({key_i.src_addr[V4AddrW-1:0], key_i.dst_addr[V4AddrW-1:0]});
        lkey_o.lane1 = '0;
      end
      PROFILE_IPV6: begin
        lkey_o.lane0 = key_i.src_addr;
        lkey_o.lane1 = key_i.dst_addr;
      end
      PROFILE_MAC: begin
        lkey_o.lane0 = LaneW'({key_i.src_addr[MacW-1:0], key_i.dst_addr[MacW-1:0]});
        lkey_o.lane1 = '0;
      end
      default: begin
        lkey_o.lane0 = '0;
        lkey_o.lane1 = '0;
      end
    endcase
  end

  // Fill the common lane, with the EtherType and PCP in place of the IP fields of a MAC key
  always_comb begin
    lkey_o.common.udf_present = udf_present_i;
    lkey_o.common.udf1 = udf_i[1];
    lkey_o.common.udf0 = udf_i[0];
    lkey_o.common.range_hit = range_hit_i;
    lkey_o.common.in_port = key_i.in_port;
    lkey_o.common.vlan = key_i.vlan;
    lkey_o.common.dport = dport;
    lkey_o.common.sport = sport;
    if (key_i.profile == PROFILE_MAC) begin
      lkey_o.common.frag = '0;
      lkey_o.common.tcp_flags = '0;
      lkey_o.common.dscp = DscpW'(key_i.pcp);
      lkey_o.common.proto = '0;
    end else begin
      lkey_o.common.frag = key_i.frag;
      lkey_o.common.tcp_flags = key_i.tcp_flags;
      lkey_o.common.dscp = key_i.dscp;
      lkey_o.common.proto = key_i.proto;
    end
  end

  assign lkey_o.profile   = key_i.profile;
  assign lkey_o.frame_len = key_i.frame_len;

  // Leave out the window, which only the chunk extraction reads
  logic unused_window;

  assign unused_window = ^{key_i.window, key_i.window_len, key_i.l4_offset, key_i.l4_valid};

  `FA_ASSERT(Ipv4LaneOneZeroA, (lkey_o.profile == PROFILE_IPV4) |-> (lkey_o.lane1 == '0), clk_i,
             rst_ni)
  `FA_ASSERT(Ipv4UpperLaneZeroA,
             (lkey_o.profile == PROFILE_IPV4) |-> (lkey_o.lane0[LaneW-1:2*V4AddrW] == '0), clk_i,
             rst_ni)
  `FA_ASSERT(MacLaneOneZeroA, (lkey_o.profile == PROFILE_MAC) |-> (lkey_o.lane1 == '0), clk_i,
             rst_ni)
  `FA_ASSERT(MacUpperLaneZeroA,
             (lkey_o.profile == PROFILE_MAC) |-> (lkey_o.lane0[LaneW-1:2*MacW] == '0), clk_i,
             rst_ni)
  `FA_ASSERT(ReservedLanesZeroA,
             (lkey_o.profile == PROFILE_RESERVED) |-> ({lkey_o.lane1, lkey_o.lane0} == '0), clk_i,
             rst_ni)

`ifndef SYNTHESIS
  // Leave out the ports, which follow mac_key_i and are checked in fa_lookup_front for keys
  logic [FragW+TcpFlagsW+DscpW-PcpW+ProtoW-1:0] mac_ip_fields;

  assign mac_ip_fields = {
    lkey_o.common.frag,
    lkey_o.common.tcp_flags,
    lkey_o.common.dscp[DscpW-1:PcpW],
    lkey_o.common.proto
  };

  `FA_ASSERT(MacIpFieldsZeroA, (lkey_o.profile == PROFILE_MAC) |-> (mac_ip_fields == '0), clk_i,
             rst_ni)
`endif

endmodule
