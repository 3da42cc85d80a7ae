// Counter reference for one tracked rule

module fv_counter_ref
  import fa_pkg::*;
#(
    // Take the stored pair as known from reset, when the test ties the shadow to the RAM
    parameter bit StartKnown = 1'b0
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     req_valid_i,
    input  fa_cnt_req_t              req_i,
    input  fa_cnt_pair_t             wdata_i,
    input  logic         [RuleW-1:0] tracked_i,
    // Operation on the tracked rule in C1, with the value a read returns
    output logic                     c1_valid_o,
    output fa_cnt_op_e               c1_op_o,
    output fa_cnt_pair_t             c1_seen_o,
    output logic                     c1_parity_o,
    output logic                     c1_sat_o,
    // The same operation in C4, with all it must leave behind
    output logic                     c4_valid_o,
    output fa_cnt_op_e               c4_op_o,
    output fa_cnt_pair_t             c4_seen_o,
    output fa_cnt_pair_t             c4_after_o,
    output logic                     c4_bad_after_o,
    output logic                     c4_parity_o,
    output logic                     c4_sat_o,
    // The operations on the tracked rule in C2 to C6
    output logic         [      4:0] line_tracked_o,
    output logic         [      4:0] line_valid_o,
    output fa_cnt_op_e   [      4:0] line_op_o,
    output fa_cnt_pair_t [      4:0] line_after_o,
    output logic         [      4:0] line_bad_after_o,
    // Shadow state, and whether an operation on the tracked rule is in C2 to C5
    output logic                     known_o,
    output fa_cnt_pair_t             shadow_o,
    output logic                     shadow_bad_o,
    output logic                     in_flight_o
);

  localparam int unsigned Depth = 5;

  typedef struct packed {
    logic         tracked;
    logic         valid;
    fa_cnt_op_e   op;
    fa_cnt_pair_t seen;
    fa_cnt_pair_t after;
    logic         bad_after;
    logic         parity;
    logic         sat;
  } entry_t;

  logic                     c1_valid_q;
  fa_cnt_req_t              c1_req_q;
  logic                     known_q;
  fa_cnt_pair_t             shadow_q;
  logic                     bad_q;
  entry_t                   entry;
  entry_t       [Depth-1:0] line_q;

  // Take the request into C1, where the write data arrives
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_valid_q <= 1'b0;
      c1_req_q   <= '0;
    end else begin
      c1_valid_q <= req_valid_i && req_i.rule == tracked_i;
      c1_req_q   <= req_i;
    end
  end

  // Apply one operation to the shadow pair
  always_comb begin
    logic [CounterW:0] packets;
    logic [CounterW:0] bytes;
    logic              top_packets;
    logic              top_bytes;

    packets = {1'b0, shadow_q.packets} + 1'b1;
    bytes = {1'b0, shadow_q.bytes} + (CounterW + 1)'(c1_req_q.frame_len);
    top_packets = packets >= (CounterW + 1)'({CounterW{1'b1}});
    top_bytes = bytes >= (CounterW + 1)'({CounterW{1'b1}});

    entry = '0;
    entry.tracked = c1_valid_q;
    entry.valid = c1_valid_q && (known_q || c1_req_q.op inside {CNT_CLEAR, CNT_WRITE});
    entry.op = c1_req_q.op;
    entry.seen = shadow_q;
    entry.seen.parity = shadow_q.parity || bad_q;
    entry.parity = c1_req_q.op inside {CNT_HIT, CNT_READ, CNT_READ_CLEAR} && bad_q;
    case (c1_req_q.op)
      CNT_HIT: begin
        entry.seen.packets = top_packets ? '1 : packets[CounterW-1:0];
        entry.seen.bytes = top_bytes ? '1 : bytes[CounterW-1:0];
        entry.seen.sat_packets = shadow_q.sat_packets || top_packets;
        entry.seen.sat_bytes = shadow_q.sat_bytes || top_bytes;
        entry.sat = (top_packets && !shadow_q.sat_packets) || (top_bytes && !shadow_q.sat_bytes);
        entry.after = entry.seen;
      end
      CNT_READ:  entry.after = entry.seen;
      CNT_WRITE: begin
        entry.seen = wdata_i;
        entry.seen.parity = 1'b0;
        entry.after = entry.seen;
        entry.bad_after = wdata_i.parity;
      end
      CNT_CLEAR: entry.seen = '0;
      default:   ;
    endcase
  end

  // Keep the shadow pair in stream order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      known_q <= StartKnown;
    end else if (c1_valid_q && c1_req_q.op inside {CNT_CLEAR, CNT_WRITE, CNT_READ_CLEAR}) begin
      known_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c1_valid_q) begin
      shadow_q <= entry.after;
      bad_q    <= entry.bad_after;
    end
  end

  // Carry the expected results from C1 to C4, and one stage further for the RAM lemma
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q <= '0;
    end else begin
      line_q <= {line_q[Depth-2:0], entry};
    end
  end

  assign c1_valid_o     = entry.valid;
  assign c1_op_o        = entry.op;
  assign c1_seen_o      = entry.seen;
  assign c1_parity_o    = entry.parity;
  assign c1_sat_o       = entry.sat;
  assign c4_valid_o     = line_q[2].valid;
  assign c4_op_o        = line_q[2].op;
  assign c4_seen_o      = line_q[2].seen;
  assign c4_after_o     = line_q[2].after;
  assign c4_bad_after_o = line_q[2].bad_after;
  assign c4_parity_o    = line_q[2].parity;
  assign c4_sat_o       = line_q[2].sat;
  assign known_o        = known_q;

  for (genvar i = 0; i < Depth; i++) begin : g_line
    assign line_tracked_o[i]   = line_q[i].tracked;
    assign line_valid_o[i]     = line_q[i].valid;
    assign line_op_o[i]        = line_q[i].op;
    assign line_after_o[i]     = line_q[i].after;
    assign line_bad_after_o[i] = line_q[i].bad_after;
  end

  assign shadow_o = shadow_q;
  assign shadow_bad_o = bad_q;
  assign in_flight_o    = line_q[0].tracked || line_q[1].tracked || line_q[2].tracked ||
      line_q[3].tracked;

endmodule
