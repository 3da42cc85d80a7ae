// Compare of one decoded rule slot against the key

`include "fa_assert.svh"

module fa_slot_compare
  import fa_pkg::*;
#(
    parameter bit OddSlot = 1'b0
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  fa_slot_t                        slot_i,
    input  logic           [     LaneW-1:0] lane_i,
    input  fa_common_t                      common_i,
    input  fa_profile_e                     profile_i,
    input  logic                            probed_i,
    input  fa_ecc_status_e                  status_i,
    output logic                            match_o,
    output fa_ecc_status_e                  status_o,
    output logic           [     RuleW-1:0] rule_o,
    output logic           [ActionIdxW-1:0] action_o
);

  localparam int unsigned V4AddrW = 32;

  // Build a 128-bit prefix mask, where a length above the width covers the whole field.
  // Decode the length in two thermometers of four and three bits, so that each length
  // bit drives a few gates rather than every mask bit.
  function automatic logic [LaneW-1:0] lane_mask(logic [7:0] len);
    logic [LaneW-1:0] mask;
    logic [15:0] low_ge;
    logic [8:0] high_ge;
    logic [7:0] high_eq;
    for (int unsigned j = 0; j < 16; j++) begin
      low_ge[j] = 32'(len[3:0]) >= j;
    end
    for (int unsigned j = 0; j < 9; j++) begin
      high_ge[j] = 32'(len[6:4]) >= j;
    end
    for (int unsigned j = 0; j < 8; j++) begin
      high_eq[j] = 32'(len[6:4]) == j;
    end
    for (int unsigned i = 0; i < LaneW; i++) begin
      int unsigned threshold;
      threshold = LaneW - i;
      if (threshold == LaneW) begin
        mask[i] = len[7];
      end else begin
        mask[i] = len[7] || high_ge[threshold/16+1]
            || (high_eq[threshold/16] && low_ge[threshold%16]);
      end
    end
    return mask;
  endfunction

  // Build a 48-bit prefix mask from the six-bit second length in the same way
  function automatic logic [MacW-1:0] mac_mask(logic [5:0] len);
    logic [MacW-1:0] mask;
    logic [15:0] low_ge;
    logic [4:0] high_ge;
    logic [3:0] high_eq;
    for (int unsigned j = 0; j < 16; j++) begin
      low_ge[j] = 32'(len[3:0]) >= j;
    end
    for (int unsigned j = 0; j < 5; j++) begin
      high_ge[j] = 32'(len[5:4]) >= j;
    end
    for (int unsigned j = 0; j < 4; j++) begin
      high_eq[j] = 32'(len[5:4]) == j;
    end
    for (int unsigned i = 0; i < MacW; i++) begin
      int unsigned threshold;
      threshold = MacW - i;
      mask[i]   = high_ge[threshold/16+1] || (high_eq[threshold/16] && low_ge[threshold%16]);
    end
    return mask;
  endfunction

  function automatic logic [PortW-1:0] port_mask(logic [4:0] len);
    logic [PortW-1:0] mask;
    for (int unsigned i = 0; i < PortW; i++) begin
      mask[i] = 32'(len) >= (PortW - i);
    end
    return mask;
  endfunction

  logic kind_ok;
  logic [LaneW-1:0] addr_diff;
  logic [V4AddrW-1:0] v4_high_mask;
  logic [V4AddrW-1:0] v4_low_mask;
  logic [PortW-1:0] sport_mask;
  logic [PortW-1:0] dport_mask;
  logic [LaneW-1:0] v6_mask;
  logic [MacW-1:0] mac_high_mask;
  logic [MacW-1:0] mac_low_mask;
  logic v4_addr_ok;
  logic v6_addr_ok;
  logic mac_addr_ok;
  logic sport_free;
  logic dport_free;
  logic dscp_free;
  logic tcp_flags_free;
  logic in_port_free;
  logic [UdfW-1:0] udf_value;
  logic [UdfW-1:0] udf_mask;
  logic [UdfChunks-1:0] udf_needed;
  logic gate_d;
  logic addr_ok_d;
  logic port_ok_d;
  logic field_ok_d;
  logic udf_ok_d;

  logic gate_q;
  logic addr_ok_q;
  logic port_ok_q;
  logic field_ok_q;
  logic udf_ok_q;
  fa_ecc_status_e status_q;
  logic [RuleW-1:0] rule_q;
  logic [ActionIdxW-1:0] action_q;

  // Check state and kind against the key
  always_comb begin
    unique case (profile_i)
      PROFILE_IPV4: kind_ok = slot_i.kind == KIND_IPV4;
      PROFILE_IPV6: kind_ok = slot_i.kind == (OddSlot ? KIND_IPV6_SECOND : KIND_IPV6_FIRST);
      PROFILE_MAC: kind_ok = slot_i.kind == KIND_MAC;
      default: kind_ok = 1'b0;
    endcase
  end

  assign gate_d = probed_i && (slot_i.state == SLOT_VALID) && kind_ok;

  // Compare the address prefixes
  assign addr_diff = lane_i ^ slot_i.addr;
  assign v6_mask = lane_mask(slot_i.addr_len_a);
  assign mac_low_mask = mac_mask(slot_i.addr_len_b);
  assign v4_high_mask = v6_mask[LaneW-1-:V4AddrW];
  assign v4_low_mask = mac_low_mask[MacW-1-:V4AddrW];
  assign v4_addr_ok = ((addr_diff[2*V4AddrW-1:V4AddrW] & v4_high_mask) == '0)
      && ((addr_diff[V4AddrW-1:0] & v4_low_mask) == '0);
  assign v6_addr_ok = (addr_diff & v6_mask) == '0;

  // Compare two 48-bit prefixes in the MAC mode, where a longer length acts as 48.
  assign mac_high_mask = v6_mask[LaneW-1-:MacW];
  assign mac_addr_ok = ((addr_diff[2*MacW-1:MacW] & mac_high_mask) == '0)
      && ((addr_diff[MacW-1:0] & mac_low_mask) == '0);

  always_comb begin
    unique case (slot_i.kind)
      KIND_IPV4: addr_ok_d = v4_addr_ok;
      KIND_MAC:  addr_ok_d = mac_addr_ok;
      default:   addr_ok_d = v6_addr_ok;
    endcase
  end

  // Pass the fields whose bits hold the UDF value or mask of the kind
  assign sport_free = slot_i.kind == KIND_IPV6_SECOND;
  assign dport_free = (slot_i.kind == KIND_IPV6_SECOND) || (slot_i.kind == KIND_MAC);
  assign dscp_free = slot_i.kind == KIND_IPV6_FIRST;
  assign tcp_flags_free = (slot_i.kind == KIND_IPV6_FIRST) || (slot_i.kind == KIND_MAC);
  assign in_port_free = slot_i.kind == KIND_IPV6_FIRST;

  // Compare the port prefixes
  assign sport_mask = port_mask(slot_i.sport_len);
  assign dport_mask = port_mask(slot_i.dport_len);
  assign port_ok_d = (sport_free || (((common_i.sport ^ slot_i.sport) & sport_mask) == '0))
      && (dport_free || (((common_i.dport ^ slot_i.dport) & dport_mask) == '0));

  // Compare the small fields and the range bits
  assign field_ok_d = (slot_i.proto_any || (common_i.proto == slot_i.proto))
      && (slot_i.vlan_any || (common_i.vlan == slot_i.vlan))
      && (dscp_free || (((common_i.dscp ^ slot_i.dscp) & slot_i.dscp_mask) == '0))
      && (tcp_flags_free
          || (((common_i.tcp_flags ^ slot_i.tcp_flags) & slot_i.tcp_flags_mask) == '0))
      && (in_port_free || (((common_i.in_port ^ slot_i.in_port) & slot_i.in_port_mask) == '0))
      && (((common_i.frag ^ slot_i.frag) & slot_i.frag_mask) == '0)
      && ((common_i.range_hit & slot_i.range_req) == slot_i.range_req);

  // Compare the UDF chunks, and require each chunk that the mask names to be present
  assign udf_value = slot_udf_value(slot_i);
  assign udf_mask = slot_udf_mask(slot_i);

  for (genvar c = 0; c < UdfChunks; c++) begin : g_udf_chunk
    assign udf_needed[c] = udf_mask[c*UdfChunkW+:UdfChunkW] != '0;
  end

  assign udf_ok_d = ((({common_i.udf1, common_i.udf0} ^ udf_value) & udf_mask) == '0)
      && ((common_i.udf_present & udf_needed) == udf_needed);

  // Leave out the check and reserved bits, which take no part in the compare
  logic unused_bits;

  assign unused_bits = ^{slot_i.ecc, slot_i.rsvd_hi, slot_i.rsvd_mid};

  // Register the partial results at the end of S4
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gate_q <= 1'b0;
    end else begin
      gate_q <= gate_d;
    end
  end

  always_ff @(posedge clk_i) begin
    addr_ok_q <= addr_ok_d;
    port_ok_q <= port_ok_d;
    field_ok_q <= field_ok_d;
    udf_ok_q <= udf_ok_d;
    status_q <= status_i;
    rule_q <= slot_i.rule;
    action_q <= slot_i.action;
  end

  // Finish the match in S5
  assign match_o  = gate_q && addr_ok_q && port_ok_q && field_ok_q && udf_ok_q;
  assign status_o = status_q;
  assign rule_o   = rule_q;
  assign action_o = action_q;

  `FA_ASSERT(ProbedSlotKnownA, probed_i |-> !$isunknown({slot_i, status_i}), clk_i, rst_ni)
  `FA_ASSERT(PartialsKnownA, gate_q |-> !$isunknown({addr_ok_q, port_ok_q, field_ok_q, udf_ok_q,
                                                     status_q, rule_q}), clk_i, rst_ni)
  `FA_ASSERT(StatusInRangeA, gate_q |-> status_q != fa_ecc_status_e'(2'd3), clk_i, rst_ni)
  `FA_ASSERT_KNOWN(GateKnownA, gate_q, clk_i, rst_ni)

  // Kind rules of the four profiles
  `FA_ASSERT(ReservedNoMatchA, match_o |-> $past(profile_i != PROFILE_RESERVED), clk_i, rst_ni)
  `FA_ASSERT(MacKeyMacKindA, match_o && $past(profile_i == PROFILE_MAC) |-> $past
                             (slot_i.kind == KIND_MAC), clk_i, rst_ni)
  `FA_ASSERT(UdfPresentA, match_o |-> $past(((common_i.udf_present & udf_needed) == udf_needed)),
             clk_i, rst_ni)
  `FA_ASSERT(IpKeyNoMacKindA, match_o && $past(profile_i != PROFILE_MAC) |-> $past
                              (slot_i.kind != KIND_MAC), clk_i, rst_ni)

  // UDF rules seen by lookups
  `FA_COVER(UdfMatchC, match_o && $past(udf_needed != '0), clk_i, rst_ni)
  `FA_COVER(UdfAbsentMissC, gate_q && !udf_ok_q && $past
            ((common_i.udf_present & udf_needed) != udf_needed), clk_i, rst_ni)

endmodule
