// Port range planner

`include "fa_assert.svh"

module fa_range_planner
  import fa_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // Plan, retry and release requests
    input  logic                              plan_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the port and frame length bounds of the rule are planned here.
    input  fa_rule_t                          rule_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [ RangeLimitW-1:0] range_limit_i,
    input  logic                              retry_i,
    input  logic                              release_i,
    input  fa_range_plan_t                    release_plan_i,
    output logic                              busy_o,
    output logic                              done_o,
    output logic                              ok_o,
    output fa_range_plan_t                    plan_o,
    output logic           [PrefixCountW-1:0] sport_count_o,
    output logic           [PrefixCountW-1:0] dport_count_o,
    // Checker writes
    output logic                              range_wr_valid_o,
    input  logic                              range_wr_ready_i,
    output logic           [   RangeIdxW-1:0] range_wr_index_o,
    output fa_range_cfg_t                     range_wr_cfg_o,
    // Reference counts
    input  logic                              raw_count_we_i,
    input  logic           [   RangeIdxW-1:0] raw_index_i,
    input  logic           [   RefCountW-1:0] raw_count_i,
    output logic           [   RefCountW-1:0] ref_count_o     [NumRanges],
    input  fa_range_cfg_t                     range_cfg_i     [NumRanges]
);

  localparam int unsigned NumRuleRanges = 3;
  localparam int unsigned RuleRangeW = 2;
  localparam int unsigned NumPorts = 2;
  localparam int unsigned SportRange = 0;
  localparam int unsigned DportRange = 1;
  localparam int unsigned LenRange = 2;
  localparam int unsigned ProductW = 2 * PrefixCountW;
  localparam logic [RefCountW-1:0] RefCountMax = '1;
  localparam logic [FrameLenW-1:0] FrameLenMax = '1;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_MASK,
    ST_SPLIT,
    ST_COUNT,
    ST_LIMIT,
    ST_MATCH,
    ST_PICK,
    ST_COMMIT,
    ST_RELEASE,
    ST_WRITE,
    ST_DONE
  } state_e;

  typedef enum logic [1:0] {
    REQ_PLAN,
    REQ_RETRY,
    REQ_RELEASE
  } request_e;

  typedef logic [NumRuleRanges-1:0] range_set_t;

  // Bits below the highest bit in which the bounds differ
  function automatic logic [PortW-1:0] low_bits_mask(logic [PortW-1:0] low, logic [PortW-1:0] high);
    logic [PortW-1:0] smear;
    smear = low ^ high;
    for (int unsigned step = 0; step < $clog2(PortW); step++) begin
      smear = smear | (smear >> (1 << step));
    end
    return smear >> 1;
  endfunction

  function automatic logic [PrefixCountW-1:0] popcount(logic [PortW-1:0] value);
    logic [PrefixCountW-1:0] sum;
    sum = '0;
    for (int unsigned bit_index = 0; bit_index < PortW; bit_index++) begin
      sum = sum + PrefixCountW'(value[bit_index]);
    end
    return sum;
  endfunction

  function automatic logic [RangeIdxW-1:0] lowest_index(logic [NumRanges-1:0] vector);
    logic [RangeIdxW-1:0] index;
    index = '0;
    for (int i = NumRanges - 1; i >= 0; i--) begin
      if (vector[i]) begin
        index = RangeIdxW'(i);
      end
    end
    return index;
  endfunction

  function automatic logic [RuleRangeW-1:0] lowest_range(range_set_t set);
    if (set[SportRange]) begin
      return RuleRangeW'(SportRange);
    end else if (set[DportRange]) begin
      return RuleRangeW'(DportRange);
    end
    return RuleRangeW'(LenRange);
  endfunction

  // Select one of the three ranges; the range number never reaches 3
  function automatic logic [RangeIdxW-1:0] pick_of(logic [RangeIdxW-1:0] picks[NumRuleRanges],
                                                   logic [RuleRangeW-1:0] which);
    case (which)
      RuleRangeW'(SportRange): return picks[SportRange];
      RuleRangeW'(DportRange): return picks[DportRange];
      default:                 return picks[LenRange];
    endcase
  endfunction

  function automatic fa_range_ref_t ref_of(fa_range_ref_t [NumRuleRanges-1:0] refs,
                                           logic [RuleRangeW-1:0] which);
    case (which)
      RuleRangeW'(SportRange): return refs[SportRange];
      RuleRangeW'(DportRange): return refs[DportRange];
      default:                 return refs[LenRange];
    endcase
  endfunction

  function automatic logic set_has(range_set_t set, logic [RuleRangeW-1:0] which);
    case (which)
      RuleRangeW'(SportRange): return set[SportRange];
      RuleRangeW'(DportRange): return set[DportRange];
      default:                 return set[LenRange];
    endcase
  endfunction

  state_e                             state_q;
  request_e                           request_q;
  logic                               ok_q;
  logic           [  RangeLimitW-1:0] limit_q;
  fa_range_plan_t                     plan_q;
  fa_range_ref_t  [NumRuleRanges-1:0] plan_refs;
  fa_range_ref_t  [NumRuleRanges-1:0] release_refs_q;
  logic           [    RefCountW-1:0] ref_count_q    [    NumRanges];

  // Prefix count pipeline, source in entry 0 and destination in entry 1
  logic           [        PortW-1:0] port_low       [     NumPorts];
  logic           [        PortW-1:0] port_high      [     NumPorts];
  logic           [        PortW-1:0] mask_q         [     NumPorts];
  logic           [        PortW-1:0] low_part       [     NumPorts];
  logic           [        PortW-1:0] high_part      [     NumPorts];
  logic           [        PortW-1:0] low_span_q     [     NumPorts];
  logic           [        PortW-1:0] high_span_q    [     NumPorts];
  logic           [     NumPorts-1:0] low_zero_q;
  logic           [     NumPorts-1:0] high_full_q;
  logic           [ PrefixCountW-1:0] left_count     [     NumPorts];
  logic           [ PrefixCountW-1:0] right_count    [     NumPorts];
  logic           [ PrefixCountW-1:0] prefix_count   [     NumPorts];
  logic           [ PrefixCountW-1:0] sport_count_q;
  logic           [ PrefixCountW-1:0] dport_count_q;

  // Checker search
  range_set_t                         request_set_q;
  range_set_t                         pending_q;
  logic           [   RuleRangeW-1:0] current;
  fa_range_cfg_t                      current_cfg;
  logic           [    NumRanges-1:0] match_q;
  logic           [    NumRanges-1:0] free_q;
  logic           [    NumRanges-1:0] taken_q;
  logic           [    RangeIdxW-1:0] pick_q         [NumRuleRanges];
  range_set_t                         fresh_q;

  // Limit decision
  logic           [     ProductW-1:0] product;
  logic                               over_limit;
  logic                               source_first;
  logic           [ PrefixCountW-1:0] remaining;
  logic                               both_move;
  range_set_t                         limit_set;

  // Retry choice
  logic                               retry_possible;
  logic           [   RuleRangeW-1:0] retry_range;

  // Source range of a tie, which gives way to the destination range when it gets no checker
  logic                               tie_q;
  logic                               limit_tie;
  logic                               retry_tie;
  logic                               give_way;
  range_set_t                         swapped_set;

  // Count updates
  logic                               count_inc;
  logic                               count_dec;
  logic           [    RangeIdxW-1:0] count_index;
  logic                               count_inc_q;
  logic                               count_dec_q;
  logic           [    RangeIdxW-1:0] count_index_q;
  logic           [    RefCountW-1:0] release_count;
  logic                               release_behind;
  logic           [    RangeIdxW-1:0] release_index;
  logic                               release_live;
  logic                               release_last;

  // Checker write
  logic                               wr_accept;
  logic           [    RangeIdxW-1:0] wr_index_q;
  fa_range_cfg_t                      wr_cfg_q;

  assign plan_refs = {plan_q.len_range, plan_q.dport_range, plan_q.sport_range};

  // Bounds of the two port ranges
  assign port_low[0] = rule_i.sport_low;
  assign port_high[0] = rule_i.sport_high;
  assign port_low[1] = rule_i.dport_low;
  assign port_high[1] = rule_i.dport_high;

  // Count prefixes in closed form over three cycles rather than one prefix per cycle. Below the
  // highest bit in which the bounds differ, the lower side needs popcount(split - low) prefixes
  // and the upper side popcount(high - split + 1), and a range that is one aligned block needs one.
  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      low_part[port]  = port_low[port] & mask_q[port];
      high_part[port] = port_high[port] & mask_q[port];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int port = 0; port < NumPorts; port++) begin
      if (state_q == ST_MASK) begin
        mask_q[port] <= low_bits_mask(port_low[port], port_high[port]);
      end
      if (state_q == ST_SPLIT) begin
        low_span_q[port]  <= (~low_part[port] + 1'b1) & mask_q[port];
        high_span_q[port] <= (high_part[port] + 1'b1) & mask_q[port];
        low_zero_q[port]  <= low_part[port] == '0;
        high_full_q[port] <= high_part[port] == mask_q[port];
      end
    end
  end

  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      left_count[port] = low_zero_q[port] ? PrefixCountW'(1) : popcount(low_span_q[port]);
      right_count[port] = high_full_q[port] ? PrefixCountW'(1) : popcount(high_span_q[port]);
      prefix_count[port] = (low_zero_q[port] && high_full_q[port]) ?
          PrefixCountW'(1) : left_count[port] + right_count[port];
    end
  end

  // Apply the range limit
  assign product = ProductW'(sport_count_q) * ProductW'(dport_count_q);
  assign over_limit = product > ProductW'(limit_q);
  assign source_first = sport_count_q >= dport_count_q;
  assign remaining = source_first ? dport_count_q : sport_count_q;
  assign both_move = over_limit && (remaining > PrefixCountW'(limit_q));

  assign limit_tie = over_limit && (sport_count_q == dport_count_q) && !both_move;

  always_comb begin
    limit_set = '0;
    limit_set[SportRange] = over_limit && (source_first || both_move);
    limit_set[DportRange] = over_limit && (!source_first || both_move);
    limit_set[LenRange] = !((rule_i.len_low == '0) && (rule_i.len_high == FrameLenMax));
  end

  // Pick the retry range
  assign retry_possible = (sport_count_q > PrefixCountW'(1)) || (dport_count_q > PrefixCountW'(1));
  assign retry_range = (sport_count_q >= dport_count_q) ? RuleRangeW'(SportRange) : RuleRangeW'(DportRange);
  assign retry_tie = sport_count_q == dport_count_q;

  // Hand the source range's place to the destination range
  assign give_way = tie_q && (current == RuleRangeW'(SportRange)) && (match_q == '0) &&
      (free_q == '0);

  always_comb begin
    swapped_set = pending_q;
    swapped_set[SportRange] = 1'b0;
    swapped_set[DportRange] = 1'b1;
  end

  // Look for a shared or a free checker
  assign current = lowest_range(pending_q);

  always_comb begin
    current_cfg = '0;
    case (current)
      RuleRangeW'(SportRange): begin
        current_cfg.field = RANGE_SPORT;
        current_cfg.low   = rule_i.sport_low;
        current_cfg.high  = rule_i.sport_high;
      end
      RuleRangeW'(DportRange): begin
        current_cfg.field = RANGE_DPORT;
        current_cfg.low   = rule_i.dport_low;
        current_cfg.high  = rule_i.dport_high;
      end
      default: begin
        current_cfg.field = RANGE_FRAME_LEN;
        current_cfg.low   = PortW'(rule_i.len_low);
        current_cfg.high  = PortW'(rule_i.len_high);
      end
    endcase
  end

  // A checker at the top count is not shared, so that its count cannot wrap.
  always_ff @(posedge clk_i) begin
    if (state_q == ST_MATCH) begin
      for (int i = 0; i < NumRanges; i++) begin
        match_q[i] <= (ref_count_q[i] != '0) && (ref_count_q[i] != RefCountMax) &&
            (range_cfg_i[i] == current_cfg);
        free_q[i] <= (ref_count_q[i] == '0) && !taken_q[i];
      end
    end
  end

  // Release of the current range
  // A decrement of the same checker from the cycle before is still on its way, which happens
  // only when raw writes gave two ranges of a rule one checker, so the flags take it into account.
  assign release_index = ref_of(release_refs_q, current).index;
  assign release_count = ref_count_q[release_index];
  assign release_behind = count_dec_q && (count_index_q == release_index);
  assign release_live = ref_of(
      release_refs_q, current
  ).valid && (release_count != '0) && !(release_behind && (release_count == RefCountW'(1)));

  // A count already at zero, left by raw writes, stays there and the checker is written off again
  assign release_last = ref_of(
      release_refs_q, current
  ).valid &&
      ((release_count <= RefCountW'(1)) || (release_behind && (release_count == RefCountW'(2))));

  // Control
  assign wr_accept = range_wr_valid_o && range_wr_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= ST_IDLE;
      request_q      <= REQ_PLAN;
      ok_q           <= 1'b0;
      limit_q        <= RangeLimitW'(RangeLimitDefault);
      plan_q         <= '0;
      release_refs_q <= '0;
      sport_count_q  <= PrefixCountW'(1);
      dport_count_q  <= PrefixCountW'(1);
      request_set_q  <= '0;
      pending_q      <= '0;
      tie_q          <= 1'b0;
      taken_q        <= '0;
      fresh_q        <= '0;
      pick_q         <= '{default: '0};
      wr_index_q     <= '0;
      wr_cfg_q       <= '0;
    end else begin
      unique case (state_q)
        ST_IDLE: begin
          taken_q <= '0;
          fresh_q <= '0;
          tie_q   <= 1'b0;
          if (plan_i) begin
            request_q <= REQ_PLAN;
            limit_q   <= range_limit_i;
            plan_q    <= '0;
            state_q   <= ST_MASK;
          end else if (retry_i) begin
            request_q <= REQ_RETRY;
            ok_q      <= 1'b0;
            if (retry_possible) begin
              tie_q         <= retry_tie;
              request_set_q <= range_set_t'(1) << retry_range;
              pending_q     <= range_set_t'(1) << retry_range;
              state_q       <= ST_MATCH;
            end else begin
              state_q <= ST_DONE;
            end
          end else if (release_i) begin
            request_q <= REQ_RELEASE;
            ok_q <= 1'b1;
            release_refs_q <= {
              release_plan_i.len_range, release_plan_i.dport_range, release_plan_i.sport_range
            };
            pending_q <= '1;
            state_q <= ST_RELEASE;
          end
        end

        ST_MASK:  state_q <= ST_SPLIT;
        ST_SPLIT: state_q <= ST_COUNT;

        ST_COUNT: begin
          sport_count_q <= prefix_count[0];
          dport_count_q <= prefix_count[1];
          state_q       <= ST_LIMIT;
        end

        ST_LIMIT: begin
          tie_q         <= limit_tie;
          request_set_q <= limit_set;
          pending_q     <= limit_set;
          ok_q          <= 1'b1;
          state_q       <= (limit_set == '0) ? ST_DONE : ST_MATCH;
        end

        ST_MATCH: state_q <= ST_PICK;

        // Share an equal checker, else take the lowest free one, else fail with nothing changed
        ST_PICK: begin
          if (give_way) begin
            tie_q                     <= 1'b0;
            request_set_q[SportRange] <= 1'b0;
            request_set_q[DportRange] <= 1'b1;
            pending_q                 <= swapped_set;
            state_q                   <= ST_MATCH;
          end else begin
            if (match_q != '0) begin
              pick_q[current] <= lowest_index(match_q);
            end else if (free_q != '0) begin
              pick_q[current] <= lowest_index(free_q);
              fresh_q[current] <= 1'b1;
              taken_q[lowest_index(free_q)] <= 1'b1;
            end
            pending_q[current] <= 1'b0;
            if (match_q == '0 && free_q == '0) begin
              ok_q    <= 1'b0;
              state_q <= ST_DONE;
            end else if ((pending_q & ~(range_set_t'(1) << current)) != '0) begin
              state_q <= ST_MATCH;
            end else begin
              pending_q <= request_set_q;
              state_q   <= ST_COMMIT;
            end
          end
        end

        // Take each picked checker, writing the fresh ones
        ST_COMMIT: begin
          pending_q[current] <= 1'b0;
          ok_q <= 1'b1;
          unique case (current)
            RuleRangeW'(SportRange): begin
              plan_q.sport_range <= '{valid: 1'b1, index: pick_of(pick_q, current)};
              sport_count_q      <= PrefixCountW'(1);
            end
            RuleRangeW'(DportRange): begin
              plan_q.dport_range <= '{valid: 1'b1, index: pick_of(pick_q, current)};
              dport_count_q      <= PrefixCountW'(1);
            end
            default: plan_q.len_range <= '{valid: 1'b1, index: pick_of(pick_q, current)};
          endcase
          if (set_has(fresh_q, current)) begin
            wr_index_q <= pick_of(pick_q, current);
            wr_cfg_q   <= current_cfg;
            state_q    <= ST_WRITE;
          end else if ((pending_q & ~(range_set_t'(1) << current)) == '0) begin
            state_q <= ST_DONE;
          end
        end

        // Drop one reference of each range, writing off a checker that reaches zero
        ST_RELEASE: begin
          pending_q[current] <= 1'b0;
          if (release_last) begin
            wr_index_q <= release_index;
            wr_cfg_q   <= '0;
            state_q    <= ST_WRITE;
          end else if ((pending_q & ~(range_set_t'(1) << current)) == '0) begin
            state_q <= ST_DONE;
          end
        end

        ST_WRITE: begin
          if (wr_accept) begin
            if (pending_q == '0) begin
              state_q <= ST_DONE;
            end else if (request_q == REQ_RELEASE) begin
              state_q <= ST_RELEASE;
            end else begin
              state_q <= ST_COMMIT;
            end
          end
        end

        ST_DONE: state_q <= ST_IDLE;

        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // Reference counts
  assign count_inc   = (state_q == ST_COMMIT);
  assign count_dec   = (state_q == ST_RELEASE) && release_live;
  assign count_index = count_inc ? pick_of(pick_q, current) : release_index;

  // Apply each count change a cycle after its decision, to keep the add off the decision path
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_inc_q   <= 1'b0;
      count_dec_q   <= 1'b0;
      count_index_q <= '0;
    end else begin
      count_inc_q   <= count_inc;
      count_dec_q   <= count_dec;
      count_index_q <= count_index;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_count_q <= '{default: '0};
    end else if (raw_count_we_i) begin
      ref_count_q[raw_index_i] <= raw_count_i;
    end else if (count_inc_q) begin
      ref_count_q[count_index_q] <= ref_count_q[count_index_q] + 1'b1;
    end else if (count_dec_q) begin
      ref_count_q[count_index_q] <= ref_count_q[count_index_q] - 1'b1;
    end
  end

  // Outputs
  assign busy_o = (state_q != ST_IDLE);
  assign done_o = (state_q == ST_DONE);
  assign ok_o = ok_q;
  assign plan_o = plan_q;
  assign sport_count_o = sport_count_q;
  assign dport_count_o = dport_count_q;
  assign range_wr_valid_o = (state_q == ST_WRITE);
  assign range_wr_index_o = wr_index_q;
  assign range_wr_cfg_o = wr_cfg_q;
  assign ref_count_o = ref_count_q;

  // Requests and handshakes
  `FA_ASSERT(OneRequestA, $onehot0({plan_i, retry_i, release_i, raw_count_we_i}), clk_i, rst_ni)
  `FA_ASSERT(RequestWhenIdleA, (plan_i || retry_i || release_i || raw_count_we_i) |-> !busy_o,
             clk_i, rst_ni)
  `FA_ASSERT(WriteHeldA, range_wr_valid_o && !range_wr_ready_i |=> range_wr_valid_o && $stable
                         (range_wr_index_o) && $stable(range_wr_cfg_o), clk_i, rst_ni)

  // Counts never wrap
  `FA_ASSERT(CountIncNoWrapA, count_inc_q |-> ref_count_q[count_index_q] != RefCountMax, clk_i,
             rst_ni)
  `FA_ASSERT(CountDecNoWrapA, count_dec_q |-> ref_count_q[count_index_q] != '0, clk_i, rst_ni)
  `FA_ASSERT(NoRawWriteWithCountA, raw_count_we_i |-> !count_inc_q && !count_dec_q, clk_i, rst_ni)

  // Plan invariants
  `FA_ASSERT(
      PlanRefsCountedA,
      done_o && ok_o && request_q != REQ_RELEASE |=> (!plan_refs[SportRange].valid || ref_count_q[plan_refs[SportRange].index] != '0) && (!plan_refs[DportRange].valid || ref_count_q[plan_refs[DportRange].index] != '0) && (!plan_refs[LenRange].valid || ref_count_q[plan_refs[LenRange].index] != '0),
      clk_i, rst_ni)
  `FA_ASSERT(
      CheckerCountIsOneA,
      done_o && ok_o && request_q != REQ_RELEASE |-> (!plan_q.sport_range.valid || sport_count_q == PrefixCountW'(1)) && (!plan_q.dport_range.valid || dport_count_q == PrefixCountW'(1)),
      clk_i, rst_ni)
  `FA_ASSERT(PrefixCountsInRangeA,
             state_q == ST_LIMIT |-> sport_count_q != '0 && dport_count_q != '0, clk_i, rst_ni)
  `FA_ASSERT_KNOWN(ControlKnownA, {busy_o, done_o, range_wr_valid_o}, clk_i, rst_ni)
  `FA_ASSERT_KNOWN(RequestKnownA, {plan_i, retry_i, release_i, raw_count_we_i}, clk_i, rst_ni)
  `FA_ASSERT(
      GiveWayOnTieA,
      state_q == ST_PICK && give_way |-> request_set_q[SportRange] && !request_set_q[DportRange],
      clk_i, rst_ni)
  `FA_COVER(NoRangeC, done_o && !ok_o && request_q == REQ_PLAN, clk_i, rst_ni)
  `FA_COVER(GaveWayC, state_q == ST_PICK && give_way, clk_i, rst_ni)
  `FA_COVER(WriteStallC, range_wr_valid_o && !range_wr_ready_i, clk_i, rst_ni)

endmodule
