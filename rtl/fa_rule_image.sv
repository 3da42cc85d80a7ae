// Rule image and copy contents

`include "fa_assert.svh"

module fa_rule_image
  import fa_pkg::*;
#(
    localparam int unsigned PortLenW = $clog2(PortW + 1)
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    // The port and frame length bounds reach the image only through the prefixes and the plan.
    input  fa_rule_t                      rule_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  fa_range_plan_t                plan_i,
    // One gather position
    input  logic           [    PosW-1:0] pos_i,
    output logic                          pos_exact_o,
    output logic                          pos_value_o,
    output logic                          pos_sport_o,
    output logic                          pos_dport_o,
    // Port prefixes of the combination
    input  logic           [   PortW-1:0] sport_i,
    input  logic           [PortLenW-1:0] sport_len_i,
    input  logic           [   PortW-1:0] dport_i,
    input  logic           [PortLenW-1:0] dport_len_i,
    // Slots and TCAM entries of the combination
    output fa_slot_t                      first_slot_o,
    output fa_slot_t                      second_slot_o,
    output fa_tcam_entry_t                first_entry_o,
    output fa_tcam_entry_t                second_entry_o,
    // Cycles in which the copy generator takes the position, the slots and the entries
    input  logic                          pos_used_i,
    input  logic                          slots_used_i,
    input  logic                          entries_used_i
);

  localparam int unsigned PaddedW = 1 << PosW;
  localparam int unsigned V4AddrW = 32;
  localparam int unsigned LaneOffsetW = $clog2(LaneW);
  localparam int unsigned V4OffsetW = $clog2(V4AddrW);
  localparam int unsigned PortRegionW = $clog2(2 * PortW);
  localparam int unsigned CommonPadW = PaddedW / 2 - CommonW;
  localparam int unsigned MacOffsetW = $clog2(MacW);
  localparam int unsigned LaneBitW = $clog2(2 * LaneW);

  // Split a common lane image over the base fields of an entry and the UDF fields above them
  function automatic fa_tcam_entry_t with_common(fa_tcam_entry_t entry, fa_common_t value,
                                                 fa_common_t care);
    logic [CommonW-1:0] value_bits;
    logic [CommonW-1:0] care_bits;
    value_bits = value;
    care_bits = care;
    entry.common_value = value_bits[CommonBaseW-1:0];
    entry.common_mask = care_bits[CommonBaseW-1:0];
    entry.udf_value = value_bits[CommonW-1:CommonBaseW];
    entry.udf_mask = care_bits[CommonW-1:CommonBaseW];
    return entry;
  endfunction

  logic ipv6;
  logic mac;
  logic [NumRanges-1:0] checkers;
  logic [LaneW-1:0] src_mask;
  logic [LaneW-1:0] dst_mask;
  logic [LaneW-1:0] src_value;
  logic [LaneW-1:0] dst_value;
  logic [V4AddrW-1:0] v4_src_value;
  logic [V4AddrW-1:0] v4_dst_value;
  logic [MacW-1:0] mac_src_value;
  logic [MacW-1:0] mac_dst_value;
  logic [PortW-1:0] sport_mask;
  logic [PortW-1:0] dport_mask;
  logic [ProtoW-1:0] proto_mask;
  logic [VlanW-1:0] vlan_mask;
  logic [UdfChunks-1:0] udf_present;
  logic [UdfW-1:0] udf_value;
  fa_common_t common_value;
  fa_common_t common_care;
  fa_common_t first_common_value;
  fa_common_t first_common_care;
  fa_common_t second_common_value;
  fa_common_t second_common_care;
  logic [PaddedW-1:0] image_value;
  logic [PaddedW/2-1:0] common_care_padded;
  logic in_lanes;
  logic in_ports;
  logic lane_exact;
  logic v4_src_side;
  logic v6_src_side;
  logic [LaneOffsetW-1:0] v6_offset;
  logic [V4OffsetW-1:0] v4_offset;
  logic [LaneBitW-1:0] lane_bit;
  logic mac_src_side;
  logic [MacOffsetW-1:0] mac_offset;
  fa_slot_t v4_slot;
  fa_slot_t v6_first_slot;
  fa_slot_t v6_second_slot;
  fa_slot_t mac_slot;
  fa_slot_t first_slot;
  fa_tcam_entry_t v4_entry;
  fa_tcam_entry_t v6_first_entry;
  fa_tcam_entry_t v6_second_entry;
  fa_tcam_entry_t mac_entry;

  assign ipv6 = rule_i.profile == PROFILE_IPV6;
  assign mac  = rule_i.profile == PROFILE_MAC;

  // Collect the checkers of the rule
  always_comb begin
    checkers = '0;
    if (plan_i.sport_range.valid) begin
      checkers[plan_i.sport_range.index] = 1'b1;
    end
    if (plan_i.dport_range.valid) begin
      checkers[plan_i.dport_range.index] = 1'b1;
    end
    if (plan_i.len_range.valid) begin
      checkers[plan_i.len_range.index] = 1'b1;
    end
  end

  // Build prefix masks and masked values
  assign src_mask = ~({LaneW{1'b1}} >> rule_i.src_len);
  assign dst_mask = ~({LaneW{1'b1}} >> rule_i.dst_len);
  assign src_value = rule_i.src & src_mask;
  assign dst_value = rule_i.dst & dst_mask;
  assign v4_src_value = rule_i.src[V4AddrW-1:0] & src_mask[LaneW-1-:V4AddrW];
  assign v4_dst_value = rule_i.dst[V4AddrW-1:0] & dst_mask[LaneW-1-:V4AddrW];
  assign mac_src_value = rule_i.src[MacW-1:0] & src_mask[LaneW-1-:MacW];
  assign mac_dst_value = rule_i.dst[MacW-1:0] & dst_mask[LaneW-1-:MacW];
  assign sport_mask = ~({PortW{1'b1}} >> sport_len_i);
  assign dport_mask = ~({PortW{1'b1}} >> dport_len_i);
  assign proto_mask = {ProtoW{~rule_i.proto_any}};
  assign vlan_mask = {VlanW{~rule_i.vlan_any}};

  // Require a chunk to be present when any of its mask bits is set
  for (genvar c = 0; c < UdfChunks; c++) begin : g_udf_present
    assign udf_present[c] = rule_i.udf_mask[c*UdfChunkW+:UdfChunkW] != '0;
  end

  assign udf_value = rule_i.udf_value & rule_i.udf_mask;

  // Fill the common lane image
  always_comb begin
    common_value.udf_present = udf_present;
    common_value.udf1 = udf_value[UdfChunkW+:UdfChunkW];
    common_value.udf0 = udf_value[UdfChunkW-1:0];
    common_value.range_hit = checkers;
    common_value.frag = rule_i.frag & rule_i.frag_mask;
    common_value.in_port = rule_i.in_port & rule_i.in_port_mask;
    common_value.vlan = rule_i.vlan & vlan_mask;
    common_value.tcp_flags = rule_i.tcp_flags & rule_i.tcp_flags_mask;
    common_value.dscp = rule_i.dscp & rule_i.dscp_mask;
    common_value.proto = rule_i.proto & proto_mask;
    common_value.dport = dport_i & dport_mask;
    common_value.sport = sport_i & sport_mask;

    common_care.udf_present = udf_present;
    common_care.udf1 = rule_i.udf_mask[UdfChunkW+:UdfChunkW];
    common_care.udf0 = rule_i.udf_mask[UdfChunkW-1:0];
    common_care.range_hit = checkers;
    common_care.frag = rule_i.frag_mask;
    common_care.in_port = rule_i.in_port_mask;
    common_care.vlan = vlan_mask;
    common_care.tcp_flags = rule_i.tcp_flags_mask;
    common_care.dscp = rule_i.dscp_mask;
    common_care.proto = proto_mask;
    common_care.dport = dport_mask;
    common_care.sport = sport_mask;
  end

  // Share the common lane between the IPv6 halves, chunk 0 going with the first
  always_comb begin
    first_common_value = '0;
    first_common_value.udf_present[0] = common_value.udf_present[0];
    first_common_value.udf0 = common_value.udf0;
    first_common_value.range_hit = common_value.range_hit;
    first_common_value.proto = common_value.proto;
    first_common_value.dport = common_value.dport;
    first_common_value.sport = common_value.sport;
    first_common_care = '0;
    first_common_care.udf_present[0] = common_care.udf_present[0];
    first_common_care.udf0 = common_care.udf0;
    first_common_care.range_hit = common_care.range_hit;
    first_common_care.proto = common_care.proto;
    first_common_care.dport = common_care.dport;
    first_common_care.sport = common_care.sport;
    second_common_value = common_value ^ first_common_value;
    second_common_care = common_care ^ first_common_care;
  end

  // Lay the rule over the gather space. Positions above it are exact 0, as the gather reads them.
  always_comb begin
    image_value = '0;
    if (ipv6) begin
      image_value[2*LaneW-1:0] = {rule_i.dst, rule_i.src};
    end else if (mac) begin
      image_value[2*MacW-1:0] = {rule_i.src[MacW-1:0], rule_i.dst[MacW-1:0]};
    end else begin
      image_value[2*V4AddrW-1:0] = {rule_i.src[V4AddrW-1:0], rule_i.dst[V4AddrW-1:0]};
    end
    image_value[2*LaneW+:CommonW] = common_value;
  end

  assign common_care_padded = {{CommonPadW{1'b1}}, common_care};

  // Decide whether one position is exact
  assign in_lanes = !pos_i[PosW-1];
  assign in_ports = pos_i[PosW-1] && (pos_i[PosW-2:PortRegionW] == '0);
  assign v6_src_side = !pos_i[LaneOffsetW];
  assign v6_offset = ~pos_i[LaneOffsetW-1:0];
  assign v4_src_side = pos_i[V4OffsetW];
  assign v4_offset = ~pos_i[V4OffsetW-1:0];

  // Count a MAC lane bit down from the top of its address. Lane 1 reads as exact 0.
  assign lane_bit = pos_i[PosW-2:0];
  assign mac_src_side = lane_bit >= LaneBitW'(MacW);
  assign mac_offset = mac_src_side ? MacOffsetW'(LaneBitW'(2 * MacW - 1) - lane_bit) :
      MacOffsetW'(LaneBitW'(MacW - 1) - lane_bit);

  always_comb begin
    if (ipv6) begin
      lane_exact = {1'b0, v6_offset} < (v6_src_side ? rule_i.src_len : rule_i.dst_len);
    end else if (mac) begin
      lane_exact = (lane_bit >= LaneBitW'(2 * MacW)) ||
          (8'(mac_offset) < (mac_src_side ? rule_i.src_len : rule_i.dst_len));
    end else if (pos_i[PosW-2:V4OffsetW+1] != '0) begin
      lane_exact = 1'b1;
    end else begin
      lane_exact = 8'(v4_offset) < (v4_src_side ? rule_i.src_len : rule_i.dst_len);
    end
  end

  assign pos_value_o = image_value[pos_i];
  assign pos_sport_o = in_ports && !pos_i[PortRegionW-1];
  assign pos_dport_o = in_ports && pos_i[PortRegionW-1];
  assign pos_exact_o = in_lanes ? lane_exact : !in_ports && common_care_padded[pos_i[PosW-2:0]];

  // Form the IPv4 slot
  always_comb begin
    v4_slot = '0;
    v4_slot.kind = KIND_IPV4;
    v4_slot.state = SLOT_PENDING;
    v4_slot.action = rule_i.action;
    v4_slot.rule = rule_i.rule;
    v4_slot.range_req = checkers;
    v4_slot.vlan_any = rule_i.vlan_any;
    v4_slot.vlan = common_value.vlan;
    v4_slot.frag_mask = rule_i.frag_mask;
    v4_slot.frag = common_value.frag;
    v4_slot.in_port_mask = rule_i.in_port_mask;
    v4_slot.in_port = common_value.in_port;
    v4_slot.tcp_flags_mask = rule_i.tcp_flags_mask;
    v4_slot.tcp_flags = common_value.tcp_flags;
    v4_slot.dscp_mask = rule_i.dscp_mask;
    v4_slot.dscp = common_value.dscp;
    v4_slot.proto_any = rule_i.proto_any;
    v4_slot.proto = common_value.proto;
    v4_slot.dport_len = dport_len_i;
    v4_slot.dport = common_value.dport;
    v4_slot.sport_len = sport_len_i;
    v4_slot.sport = common_value.sport;
    v4_slot.addr_len_b = rule_i.dst_len[$bits(v4_slot.addr_len_b)-1:0];
    v4_slot.addr_len_a = rule_i.src_len;
    v4_slot.addr = LaneW'({v4_src_value, v4_dst_value});
  end

  // Form the MAC slot, an IPv4 slot with the addresses widened
  always_comb begin
    mac_slot = v4_slot;
    mac_slot.kind = KIND_MAC;
    mac_slot.addr_len_b = rule_i.dst_len[$bits(mac_slot.addr_len_b)-1:0];
    mac_slot.addr = LaneW'({mac_src_value, mac_dst_value});
  end

  // Split an IPv6 rule over two slots
  always_comb begin
    v6_first_slot = '0;
    v6_first_slot.kind = KIND_IPV6_FIRST;
    v6_first_slot.state = SLOT_PENDING;
    v6_first_slot.action = rule_i.action;
    v6_first_slot.rule = rule_i.rule;
    v6_first_slot.range_req = checkers;
    v6_first_slot.vlan_any = 1'b1;
    v6_first_slot.proto_any = rule_i.proto_any;
    v6_first_slot.proto = common_value.proto;
    v6_first_slot.dport_len = dport_len_i;
    v6_first_slot.dport = common_value.dport;
    v6_first_slot.sport_len = sport_len_i;
    v6_first_slot.sport = common_value.sport;
    v6_first_slot.addr_len_a = rule_i.src_len;
    v6_first_slot.addr = src_value;

    v6_second_slot = '0;
    v6_second_slot.kind = KIND_IPV6_SECOND;
    v6_second_slot.state = SLOT_PENDING;
    v6_second_slot.action = rule_i.action;
    v6_second_slot.rule = rule_i.rule;
    v6_second_slot.vlan_any = rule_i.vlan_any;
    v6_second_slot.vlan = common_value.vlan;
    v6_second_slot.frag_mask = rule_i.frag_mask;
    v6_second_slot.frag = common_value.frag;
    v6_second_slot.in_port_mask = rule_i.in_port_mask;
    v6_second_slot.in_port = common_value.in_port;
    v6_second_slot.tcp_flags_mask = rule_i.tcp_flags_mask;
    v6_second_slot.tcp_flags = common_value.tcp_flags;
    v6_second_slot.dscp_mask = rule_i.dscp_mask;
    v6_second_slot.dscp = common_value.dscp;
    v6_second_slot.proto_any = 1'b1;
    v6_second_slot.addr_len_a = rule_i.dst_len;
    v6_second_slot.addr = dst_value;
  end

  // Form the TCAM entries in value and mask form
  always_comb begin
    v4_entry = '0;
    v4_entry.kind = KIND_IPV4;
    v4_entry.state = SLOT_PENDING;
    v4_entry.action = rule_i.action;
    v4_entry.rule = rule_i.rule;
    v4_entry.lane_mask = LaneW'({src_mask[LaneW-1-:V4AddrW], dst_mask[LaneW-1-:V4AddrW]});
    v4_entry.lane_value = v4_slot.addr;
    v4_entry = with_common(v4_entry, common_value, common_care);

    mac_entry = v4_entry;
    mac_entry.kind = KIND_MAC;
    mac_entry.lane_mask = LaneW'({src_mask[LaneW-1-:MacW], dst_mask[LaneW-1-:MacW]});
    mac_entry.lane_value = mac_slot.addr;

    v6_first_entry = '0;
    v6_first_entry.kind = KIND_IPV6_FIRST;
    v6_first_entry.state = SLOT_PENDING;
    v6_first_entry.action = rule_i.action;
    v6_first_entry.rule = rule_i.rule;
    v6_first_entry.lane_mask = src_mask;
    v6_first_entry.lane_value = src_value;
    v6_first_entry = with_common(v6_first_entry, first_common_value, first_common_care);

    v6_second_entry = '0;
    v6_second_entry.kind = KIND_IPV6_SECOND;
    v6_second_entry.state = SLOT_PENDING;
    v6_second_entry.action = rule_i.action;
    v6_second_entry.rule = rule_i.rule;
    v6_second_entry.lane_mask = dst_mask;
    v6_second_entry.lane_value = dst_value;
    v6_second_entry = with_common(v6_second_entry, second_common_value, second_common_care);
  end

  // Pick the contents of the profile and place the UDF by slot kind
  assign first_slot = ipv6 ? v6_first_slot : mac ? mac_slot : v4_slot;
  assign first_slot_o = slot_with_udf(first_slot, udf_value, rule_i.udf_mask);
  assign second_slot_o = ipv6 ? slot_with_udf(v6_second_slot, udf_value, rule_i.udf_mask) : '0;
  assign first_entry_o = ipv6 ? v6_first_entry : mac ? mac_entry : v4_entry;
  assign second_entry_o = ipv6 ? v6_second_entry : '0;

  // Check the forming
  logic slot_udf_outside;
  logic [UdfW-1:0] slot_udf_mask_union;
  logic entry_present_exact;
  logic entry_values_inside;

  always_comb begin
    slot_udf_outside = (slot_udf_value(first_slot_o) & ~slot_udf_mask(first_slot_o)) != '0;
    slot_udf_outside |= (slot_udf_value(second_slot_o) & ~slot_udf_mask(second_slot_o)) != '0;
  end

  assign slot_udf_mask_union = slot_udf_mask(first_slot_o) | slot_udf_mask(second_slot_o);
  assign entry_values_inside =
      ((first_entry_o.lane_value & ~first_entry_o.lane_mask) |
       (second_entry_o.lane_value & ~second_entry_o.lane_mask)) == '0 &&
      ((first_entry_o.common_value & ~first_entry_o.common_mask) |
       (second_entry_o.common_value & ~second_entry_o.common_mask)) == '0 &&
      ((first_entry_o.udf_value & ~first_entry_o.udf_mask) |
       (second_entry_o.udf_value & ~second_entry_o.udf_mask)) == '0;
  assign entry_present_exact =
      first_entry_o.udf_value[UdfW+:UdfChunks] == first_entry_o.udf_mask[UdfW+:UdfChunks] &&
      second_entry_o.udf_value[UdfW+:UdfChunks] == second_entry_o.udf_mask[UdfW+:UdfChunks];

  // The inputs are not reset and are unknown while the generator is idle, so the checks that read
  // them cover the cycles in which their outputs are taken.
  `FA_ASSERT(PortKindsExclusive, pos_used_i |-> !(pos_sport_o && pos_dport_o), clk_i, rst_ni)
  `FA_ASSERT(PortPositionsNotFixed, (pos_sport_o || pos_dport_o) |-> !pos_exact_o, clk_i, rst_ni)
  // The DSCP fields of an IPv6 first half hold chunk 0 of the UDF value
  `FA_ASSERT(
      SlotValueInsideMasks,
      slots_used_i && first_slot_o.kind != KIND_IPV6_FIRST |-> (first_slot_o.dscp & ~first_slot_o.dscp_mask) == '0,
      clk_i, rst_ni)
  `FA_ASSERT(EntryValueInsideMasks, entries_used_i |-> entry_values_inside, clk_i, rst_ni)
  `FA_ASSERT(SlotUdfInsideMask, slots_used_i |-> !slot_udf_outside, clk_i, rst_ni)
  `FA_ASSERT(SlotUdfOfRule, slots_used_i |-> slot_udf_mask_union == rule_i.udf_mask, clk_i, rst_ni)
  `FA_ASSERT(EntryPresentBitsExact, entries_used_i |-> entry_present_exact, clk_i, rst_ni)

endmodule
