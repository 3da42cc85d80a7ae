// Copy generator

`include "fa_assert.svh"

module fa_copy_gen
  import fa_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  fa_rule_t                          rule_i,
    input  fa_range_plan_t                    plan_i,
    input  logic           [PrefixCountW-1:0] sport_count_i,
    input  logic           [PrefixCountW-1:0] dport_count_i,
    input  fa_part_cfg_t                      part_cfg_i   [NumPartitions],
    input  logic           [        OccW-1:0] bank_occ_i   [     NumBanks],
    // Partition ranking
    input  logic                              rank_i,
    output logic                              rank_done_o,
    output logic                              part_valid_o,
    output logic           [    PartIdxW-1:0] part_o,
    output logic           [  CopyCountW-1:0] part_copies_o,
    input  logic                              part_drop_i,
    // Copies of the partition
    input  logic                              copy_first_i,
    input  logic                              copy_next_i,
    output logic                              copy_valid_o,
    output fa_copy_t                          copy_o,
    output logic                              copy_last_o,
    // TCAM entries
    output logic           [  CopyCountW-1:0] combos_o,
    input  logic                              tcam_first_i,
    input  logic                              tcam_next_i,
    output logic                              tcam_valid_o,
    output logic           [  2*TcamRawW-1:0] tcam_data_o,
    output logic                              tcam_last_o
);

  localparam int unsigned PortLenW = $clog2(PortW + 1);
  localparam int unsigned CursorW = PortW + 1;
  localparam int unsigned NumSides = 2;
  localparam int unsigned SideSrc = 0;
  localparam int unsigned SideDst = 1;
  localparam int unsigned PosIdxW = $clog2(GatherBits);
  localparam int unsigned WeightW = $clog2(GatherBits + 1);
  localparam int unsigned PartOccW = OccW + 1;
  localparam int unsigned CopyIdxW = MaxWildcards;
  localparam int unsigned OrderW = $clog2(NumPartitions + 1);
  localparam int unsigned ProductW = 2 * PrefixCountW;
  localparam logic [PosIdxW-1:0] LastPos = PosIdxW'(GatherBits - 1);
  localparam logic [PartIdxW-1:0] LastPart = PartIdxW'(NumPartitions - 1);

  // Kind of one gather position of a partition
  typedef enum logic [1:0] {
    DESC_WILD,
    DESC_EXACT,
    DESC_SPORT,
    DESC_DPORT
  } desc_kind_e;

  // The argument is the value of an exact position or the bit of a port position
  typedef struct packed {
    desc_kind_e         kind;
    logic [PosIdxW-1:0] arg;
  } desc_t;

  typedef enum logic [2:0] {
    PFX_IDLE,
    PFX_SPAN,
    PFX_SIZE,
    PFX_NEXT,
    PFX_READY
  } pfx_state_e;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_RANK_PART,
    ST_RANK_WAIT,
    ST_RANK_EVAL,
    ST_RANK_BEAT,
    ST_RANK_ORDER,
    ST_COPY_WAIT,
    ST_COPY_EVAL,
    ST_COPY_FORM,
    ST_COPY_READY,
    ST_TCAM_WAIT,
    ST_TCAM_READY
  } state_e;

  function automatic logic [PortLenW-1:0] trailing_zeros(logic [PortW-1:0] value);
    trailing_zeros = PortLenW'(PortW);
    for (int i = PortW - 1; i >= 0; i--) begin
      if (value[i]) begin
        trailing_zeros = PortLenW'(i);
      end
    end
  endfunction

  function automatic logic [PortLenW-1:0] top_bit(logic [CursorW-1:0] value);
    top_bit = '0;
    for (int i = 0; i < CursorW; i++) begin
      if (value[i]) begin
        top_bit = PortLenW'(i);
      end
    end
  endfunction

  function automatic logic [WeightW-1:0] popcount(logic [GatherBits-1:0] value);
    popcount = '0;
    for (int i = 0; i < GatherBits; i++) begin
      popcount = popcount + WeightW'(value[i]);
    end
  endfunction

  state_e state_q;
  state_e state_d;
  logic restart;

  // Prefix generators
  logic [NumSides-1:0] side_on_checker;
  logic [NumSides-1:0][PortW-1:0] side_low;
  logic [NumSides-1:0][PortW-1:0] side_high;
  logic [NumSides-1:0] side_restart;
  logic [NumSides-1:0] side_step;
  pfx_state_e [NumSides-1:0] pfx_state_q;
  logic [NumSides-1:0][CursorW-1:0] cursor_q;
  logic [NumSides-1:0][CursorW-1:0] span_q;
  logic [NumSides-1:0][PortLenW-1:0] size_q;
  logic [NumSides-1:0][PortW-1:0] block_mask;
  logic [NumSides-1:0][PortW-1:0] prefix_value;
  logic [NumSides-1:0][PortLenW-1:0] prefix_len;
  logic [NumSides-1:0] side_last;
  logic [NumSides-1:0] side_last_q;
  logic [NumSides-1:0][CursorW-1:0] next_cursor_q;
  logic combo_restart;
  logic combo_step;
  logic combo_ready;
  logic combo_last;
  logic [CopyCountW-1:0] combo_count_q;
  logic [CopyCountW-1:0] combos_q;
  logic [ProductW-1:0] combo_product;

  // Position descriptors
  logic load_start;
  logic [PartIdxW-1:0] load_part;
  logic load_busy_q;
  logic [PartIdxW-1:0] load_part_q;
  logic [PosIdxW-1:0] load_index_q;
  logic pos_valid_q;
  logic [PosIdxW-1:0] pos_index_q;
  logic [PosW-1:0] pos_q;
  logic pos_exact;
  logic pos_value;
  logic pos_sport;
  logic pos_dport;
  desc_t pos_desc;
  desc_t [GatherBits-1:0] desc_q;
  logic desc_ready_q;

  // Combination evaluation
  logic eval_go;
  logic eval_mid_q;
  logic eval_done_q;
  logic [GatherBits-1:0] wild;
  logic [GatherBits-1:0] bit_value;
  logic [GatherBits-1:0] wild_q;
  logic [GatherBits-1:0] bit_value_q;
  logic [WeightW-1:0] weight_q;
  logic [GatherBits-1:0] base_q;
  logic [GatherBits-1:0] first_wild_q;
  logic [GatherBits-1:0] second_wild_q;
  logic fits;
  logic [CopyCountW-1:0] combo_copies;

  // Partition ranking
  logic [PartIdxW-1:0] rank_part_q;
  logic [CopyCountW-1:0] copy_sum_q;
  logic [CopyCountW-1:0] copy_sum;
  logic [NumPartitions-1:0] candidate;
  logic [NumPartitions-1:0] fits_q;
  logic [NumPartitions-1:0][CopyCountW-1:0] part_copies_q;
  logic [NumPartitions-1:0][PartOccW-1:0] part_occ_q;
  logic [NumPartitions-1:0][NumPartitions-1:0] ahead_q;
  logic [NumPartitions-1:0][PartIdxW-1:0] order_q;
  logic [OrderW-1:0] order_count_q;
  logic [OrderW-1:0] order_next_q;
  logic ranked_q;
  logic rank_done_q;
  logic part_done;

  // Copy enumeration
  logic [PartIdxW-1:0] copy_part_q;
  logic [CopyIdxW-1:0] copy_index_q;
  logic [CopyIdxW-1:0] copy_index_last;
  logic [GatherBits-1:0] gathered_q;
  fa_slot_t first_slot;
  fa_slot_t second_slot;
  fa_tcam_entry_t first_entry;
  fa_tcam_entry_t second_entry;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the assertions read the mask of a TCAM entry, and only its IP-only fields.
  fa_common_t entry_care;
  /* verilator lint_on UNUSEDSIGNAL */

  assign restart = rank_i || copy_first_i || tcam_first_i;

  // Take a port range on a checker as the one prefix of length 0
  assign side_on_checker[SideSrc] = plan_i.sport_range.valid;
  assign side_on_checker[SideDst] = plan_i.dport_range.valid;
  assign side_low[SideSrc] = side_on_checker[SideSrc] ? '0 : rule_i.sport_low;
  assign side_high[SideSrc] = side_on_checker[SideSrc] ? '1 : rule_i.sport_high;
  assign side_low[SideDst] = side_on_checker[SideDst] ? '0 : rule_i.dport_low;
  assign side_high[SideDst] = side_on_checker[SideDst] ? '1 : rule_i.dport_high;

  // Step through the combinations, destination prefix inside
  always_comb begin
    side_restart = '0;
    side_step = '0;
    if (combo_restart) begin
      side_restart = '1;
    end else if (combo_step) begin
      side_restart[SideDst] = side_last[SideDst];
      side_step[SideDst] = !side_last[SideDst];
      side_step[SideSrc] = side_last[SideDst];
    end
  end

  for (genvar s = 0; s < NumSides; s++) begin : g_side
    assign block_mask[s] = ~({PortW{1'b1}} << size_q[s]);
    assign prefix_value[s] = cursor_q[s][PortW-1:0];
    assign prefix_len[s] = PortLenW'(PortW) - size_q[s];
    assign side_last[s] = side_last_q[s];

    // Sequence one prefix generator
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pfx_state_q[s] <= PFX_IDLE;
      end else if (side_restart[s] || side_step[s]) begin
        pfx_state_q[s] <= PFX_SPAN;
      end else if (pfx_state_q[s] == PFX_SPAN) begin
        pfx_state_q[s] <= PFX_SIZE;
      end else if (pfx_state_q[s] == PFX_SIZE) begin
        pfx_state_q[s] <= PFX_NEXT;
      end else if (pfx_state_q[s] == PFX_NEXT) begin
        pfx_state_q[s] <= PFX_READY;
      end
    end

    // Find the largest aligned block that stays inside the range, over two cycles
    always_ff @(posedge clk_i) begin
      if (side_restart[s]) begin
        cursor_q[s] <= CursorW'(side_low[s]);
      end else if (side_step[s]) begin
        cursor_q[s] <= next_cursor_q[s];
      end
      if (pfx_state_q[s] == PFX_SPAN) begin
        span_q[s] <= CursorW'(side_high[s]) - cursor_q[s] + CursorW'(1);
      end
      if (pfx_state_q[s] == PFX_SIZE) begin
        size_q[s] <= (trailing_zeros(prefix_value[s]) < top_bit(span_q[s])) ?
            trailing_zeros(prefix_value[s]) : top_bit(span_q[s]);
      end

      // Register the next cursor and the last flag a cycle ahead, off the step's path. The
      // cursor is aligned to the block, so filling the block and adding one steps past it.
      if (pfx_state_q[s] == PFX_NEXT) begin
        next_cursor_q[s] <= CursorW'(prefix_value[s] | block_mask[s]) + 1'b1;
        side_last_q[s]   <= (prefix_value[s] | block_mask[s]) == side_high[s];
      end
    end

    `FA_ASSERT(StepOnlyReady, side_step[s] |-> (pfx_state_q[s] == PFX_READY) && !side_last[s],
               clk_i, rst_ni)
    `FA_ASSERT(CursorInsideRange,
               (pfx_state_q[s] == PFX_SPAN) |-> (cursor_q[s] <= CursorW'(side_high[s])), clk_i,
               rst_ni)
  end

  assign combo_ready = (pfx_state_q[SideSrc] == PFX_READY) && (pfx_state_q[SideDst] == PFX_READY);
  assign combo_last  = side_last[SideSrc] && side_last[SideDst];

  // Count the combinations as they pass
  always_ff @(posedge clk_i) begin
    if (combo_restart) begin
      combo_count_q <= CopyCountW'(1);
    end else if (combo_step) begin
      combo_count_q <= combo_count_q + 1'b1;
    end
  end

  assign combo_product = ProductW'(sport_count_i) * ProductW'(dport_count_i);

  // Read the gather positions of a partition one per cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_busy_q  <= 1'b0;
      load_part_q  <= '0;
      load_index_q <= '0;
      pos_valid_q  <= 1'b0;
      pos_index_q  <= '0;
      desc_ready_q <= 1'b0;
    end else if (load_start) begin
      load_busy_q  <= 1'b1;
      load_part_q  <= load_part;
      load_index_q <= '0;
      pos_valid_q  <= 1'b0;
      desc_ready_q <= 1'b0;
    end else begin
      pos_valid_q <= load_busy_q;
      pos_index_q <= load_index_q;
      if (load_busy_q) begin
        load_index_q <= load_index_q + 1'b1;
        load_busy_q  <= load_index_q != LastPos;
      end
      if (pos_valid_q && (pos_index_q == LastPos)) begin
        desc_ready_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_busy_q) begin
      pos_q <= part_cfg_i[load_part_q].pos[load_index_q];
    end
  end

  // Describe the position from the rule image
  always_comb begin
    pos_desc = '0;
    if (pos_sport) begin
      pos_desc.kind = DESC_SPORT;
      pos_desc.arg  = pos_q[PosIdxW-1:0];
    end else if (pos_dport) begin
      pos_desc.kind = DESC_DPORT;
      pos_desc.arg  = pos_q[PosIdxW-1:0];
    end else if (pos_exact) begin
      pos_desc.kind = DESC_EXACT;
      pos_desc.arg  = PosIdxW'(pos_value);
    end else begin
      pos_desc.kind = DESC_WILD;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pos_valid_q) begin
      desc_q[pos_index_q] <= pos_desc;
    end
  end

  fa_rule_image u_rule_image (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rule_i        (rule_i),
      .plan_i        (plan_i),
      .pos_i         (pos_q),
      .pos_exact_o   (pos_exact),
      .pos_value_o   (pos_value),
      .pos_sport_o   (pos_sport),
      .pos_dport_o   (pos_dport),
      .sport_i       (prefix_value[SideSrc]),
      .sport_len_i   (prefix_len[SideSrc]),
      .dport_i       (prefix_value[SideDst]),
      .dport_len_i   (prefix_len[SideDst]),
      .first_slot_o  (first_slot),
      .second_slot_o (second_slot),
      .first_entry_o (first_entry),
      .second_entry_o(second_entry),
      .pos_used_i    (pos_valid_q),
      .slots_used_i  (copy_valid_o),
      .entries_used_i(tcam_valid_o)
  );

  // Apply the combination's port prefixes to the descriptors
  always_comb begin
    for (int j = 0; j < GatherBits; j++) begin
      unique case (desc_q[j].kind)
        DESC_SPORT: begin
          wild[j] = block_mask[SideSrc][desc_q[j].arg];
          bit_value[j] = prefix_value[SideSrc][desc_q[j].arg];
        end
        DESC_DPORT: begin
          wild[j] = block_mask[SideDst][desc_q[j].arg];
          bit_value[j] = prefix_value[SideDst][desc_q[j].arg];
        end
        DESC_EXACT: begin
          wild[j] = 1'b0;
          bit_value[j] = desc_q[j].arg[0];
        end
        default: begin
          wild[j] = 1'b1;
          bit_value[j] = 1'b0;
        end
      endcase
    end
  end

  // Evaluate one combination over two stages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eval_mid_q  <= 1'b0;
      eval_done_q <= 1'b0;
    end else begin
      eval_mid_q  <= eval_go && !restart;
      eval_done_q <= eval_mid_q && !restart;
    end
  end

  always_ff @(posedge clk_i) begin
    if (eval_go) begin
      wild_q <= wild;
      bit_value_q <= bit_value;
    end
    if (eval_mid_q) begin
      weight_q <= popcount(wild_q);
      base_q <= bit_value_q & ~wild_q;
      first_wild_q <= wild_q & (~wild_q + 1'b1);
      second_wild_q <= wild_q & ~(wild_q & (~wild_q + 1'b1));
    end
  end

  assign fits = weight_q <= WeightW'(MaxWildcards);
  assign combo_copies = CopyCountW'(1) << weight_q;
  assign copy_sum = copy_sum_q + combo_copies;
  assign copy_index_last = CopyIdxW'(combo_copies - 1'b1);

  for (genvar p = 0; p < NumPartitions; p++) begin : g_candidate
    assign candidate[p] = part_cfg_i[p].enable && (part_cfg_i[p].profile == rule_i.profile);
  end

  assign part_done = (state_q == ST_RANK_EVAL) && eval_done_q && (!fits || combo_last);

  // Sequence ranking, copies and TCAM entries
  always_comb begin
    state_d = state_q;
    load_start = 1'b0;
    load_part = rank_part_q;
    combo_restart = 1'b0;
    combo_step = 1'b0;
    eval_go = 1'b0;
    if (rank_i) begin
      state_d = ST_RANK_PART;
    end else if (copy_first_i) begin
      load_start = 1'b1;
      load_part = part_o;
      combo_restart = 1'b1;
      state_d = ST_COPY_WAIT;
    end else if (tcam_first_i) begin
      combo_restart = 1'b1;
      state_d = ST_TCAM_WAIT;
    end else begin
      unique case (state_q)
        ST_RANK_PART: begin
          if (candidate[rank_part_q]) begin
            load_start = 1'b1;
            combo_restart = 1'b1;
            state_d = ST_RANK_WAIT;
          end else if (rank_part_q == LastPart) begin
            state_d = ST_RANK_BEAT;
          end
        end
        ST_RANK_WAIT: begin
          if (desc_ready_q && combo_ready) begin
            eval_go = 1'b1;
            state_d = ST_RANK_EVAL;
          end
        end
        ST_RANK_EVAL: begin
          if (part_done) begin
            state_d = (rank_part_q == LastPart) ? ST_RANK_BEAT : ST_RANK_PART;
          end else if (eval_done_q) begin
            combo_step = 1'b1;
            state_d = ST_RANK_WAIT;
          end
        end
        ST_RANK_BEAT: state_d = ST_RANK_ORDER;
        ST_RANK_ORDER: state_d = ST_IDLE;
        ST_COPY_WAIT: begin
          if (desc_ready_q && combo_ready) begin
            eval_go = 1'b1;
            state_d = ST_COPY_EVAL;
          end
        end
        ST_COPY_EVAL: begin
          if (eval_done_q) begin
            state_d = ST_COPY_FORM;
          end
        end
        ST_COPY_FORM: state_d = ST_COPY_READY;
        ST_COPY_READY: begin
          if (copy_next_i) begin
            if (copy_index_q != copy_index_last) begin
              state_d = ST_COPY_FORM;
            end else if (combo_last) begin
              state_d = ST_IDLE;
            end else begin
              combo_step = 1'b1;
              state_d = ST_COPY_WAIT;
            end
          end
        end
        ST_TCAM_WAIT: begin
          if (combo_ready) begin
            state_d = ST_TCAM_READY;
          end
        end
        ST_TCAM_READY: begin
          if (tcam_next_i) begin
            if (combo_last) begin
              state_d = ST_IDLE;
            end else begin
              combo_step = 1'b1;
              state_d = ST_TCAM_WAIT;
            end
          end
        end
        default: state_d = ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // Accumulate the copies of each partition
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rank_part_q <= '0;
      fits_q <= '0;
      part_copies_q <= '0;
      ranked_q <= 1'b0;
      rank_done_q <= 1'b0;
      order_q <= '0;
      order_count_q <= '0;
      order_next_q <= '0;
    end else begin
      rank_done_q <= 1'b0;
      if (rank_i) begin
        rank_part_q <= '0;
        fits_q <= '0;
        ranked_q <= 1'b0;
      end else begin
        if (((state_q == ST_RANK_PART) && !candidate[rank_part_q]) || part_done) begin
          rank_part_q <= rank_part_q + 1'b1;
        end
        if (part_done) begin
          fits_q[rank_part_q] <= fits;
          part_copies_q[rank_part_q] <= copy_sum;
        end
        if (state_q == ST_RANK_ORDER) begin
          ranked_q <= 1'b1;
          rank_done_q <= 1'b1;
          order_count_q <= OrderW'(popcount(GatherBits'(fits_q)));
          order_next_q <= '0;
          for (int a = 0; a < NumPartitions; a++) begin
            if (fits_q[a]) begin
              order_q[PartIdxW'(popcount(GatherBits'(fits_q&ahead_q[a])))] <= PartIdxW'(a);
            end
          end
        end
        if (part_drop_i && part_valid_o) begin
          order_next_q <= order_next_q + 1'b1;
        end
      end
    end
  end

  // Sample the occupancy and the combination count at the rank request
  always_ff @(posedge clk_i) begin
    if (rank_i) begin
      combos_q <= CopyCountW'(combo_product);
      for (int p = 0; p < NumPartitions; p++) begin
        part_occ_q[p] <= PartOccW'(bank_occ_i[2*p]) + PartOccW'(bank_occ_i[2*p+1]);
      end
    end
    if (state_q == ST_RANK_PART) begin
      copy_sum_q <= '0;
    end else if ((state_q == ST_RANK_EVAL) && eval_done_q) begin
      copy_sum_q <= copy_sum;
    end
  end

  // Compare every pair of partitions. ahead_q[a][b] is 1 when b is tried before a.
  always_ff @(posedge clk_i) begin
    if (state_q == ST_RANK_BEAT) begin
      for (int a = 0; a < NumPartitions; a++) begin
        for (int b = 0; b < NumPartitions; b++) begin
          if (b < a) begin
            ahead_q[a][b] <= {part_copies_q[b], part_occ_q[b]} <= {part_copies_q[a], part_occ_q[a]};
          end else if (b > a) begin
            ahead_q[a][b] <= {part_copies_q[b], part_occ_q[b]} < {part_copies_q[a], part_occ_q[a]};
          end else begin
            ahead_q[a][b] <= 1'b0;
          end
        end
      end
    end
  end

  assign part_valid_o = ranked_q && (order_next_q < order_count_q);
  assign part_o = order_q[order_next_q[PartIdxW-1:0]];
  assign part_copies_o = part_copies_q[part_o];
  assign rank_done_o = rank_done_q;
  assign combos_o = combos_q;

  // Walk the copies of one combination
  always_ff @(posedge clk_i) begin
    if (copy_first_i) begin
      copy_part_q <= part_o;
    end
    if (state_q == ST_COPY_EVAL) begin
      copy_index_q <= '0;
    end else if ((state_q == ST_COPY_READY) && copy_next_i) begin
      copy_index_q <= copy_index_q + 1'b1;
    end
    if (state_q == ST_COPY_FORM) begin
      gathered_q <= base_q | (copy_index_q[0] ? first_wild_q : '0) |
          (copy_index_q[1] ? second_wild_q : '0);
    end
  end

  assign copy_valid_o = state_q == ST_COPY_READY;
  assign copy_last_o  = copy_valid_o && (copy_index_q == copy_index_last) && combo_last;

  always_comb begin
    copy_o.second = second_slot;
    copy_o.first = first_slot;
    copy_o.pair = rule_i.profile == PROFILE_IPV6;
    copy_o.bucket1 = hash_h1(gathered_q);
    copy_o.bucket0 = hash_h0(gathered_q);
    copy_o.part = copy_part_q;
  end

  assign entry_care   = fa_common_t'({first_entry.udf_mask, first_entry.common_mask});
  assign tcam_valid_o = state_q == ST_TCAM_READY;
  assign tcam_last_o  = tcam_valid_o && combo_last;
  assign tcam_data_o  = {TcamRawW'(second_entry), TcamRawW'(first_entry)};

  // Gather the UDF of the taken copy or entry pair, an IPv6 pair from both halves
  logic [UdfW-1:0] copy_udf_value;
  logic [UdfW-1:0] copy_udf_mask;
  logic [UdfW-1:0] entry_udf_value;
  logic [UdfW-1:0] entry_udf_mask;
  logic [UdfChunks-1:0] entry_present;
  logic [UdfChunks-1:0] udf_chunks_used;

  always_comb begin
    copy_udf_value = slot_udf_value(copy_o.first);
    copy_udf_mask  = slot_udf_mask(copy_o.first);
    if (copy_o.pair) begin
      copy_udf_value |= slot_udf_value(copy_o.second);
      copy_udf_mask |= slot_udf_mask(copy_o.second);
    end
  end

  assign entry_udf_value = first_entry.udf_value[UdfW-1:0] | second_entry.udf_value[UdfW-1:0];
  assign entry_udf_mask = first_entry.udf_mask[UdfW-1:0] | second_entry.udf_mask[UdfW-1:0];
  assign entry_present = first_entry.udf_mask[UdfW+:UdfChunks] |
      second_entry.udf_mask[UdfW+:UdfChunks];

  for (genvar c = 0; c < UdfChunks; c++) begin : g_chunk_used
    assign udf_chunks_used[c] = rule_i.udf_mask[c*UdfChunkW+:UdfChunkW] != '0;
  end

  // Check the requests and the sequence
  `FA_ASSERT(OneRequestAtATime, $onehot0({rank_i, copy_first_i, tcam_first_i}), clk_i, rst_ni)
  `FA_ASSERT(DropOnlyValid, part_drop_i |-> part_valid_o, clk_i, rst_ni)
  `FA_ASSERT(CopyFirstOnlyValid, copy_first_i |-> part_valid_o, clk_i, rst_ni)
  `FA_ASSERT(CopyNextOnlyValid, copy_next_i |-> copy_valid_o, clk_i, rst_ni)
  `FA_ASSERT(TcamNextOnlyValid, tcam_next_i |-> tcam_valid_o, clk_i, rst_ni)
  `FA_ASSERT(RankedPartFits, part_valid_o |-> fits_q[part_o], clk_i, rst_ni)
  `FA_ASSERT(CombosWithinLimit, rank_i |-> (combo_product <= ProductW'(MaxCombos)), clk_i, rst_ni)
  `FA_ASSERT(CopyCombinationFits, (state_q == ST_COPY_EVAL) && eval_done_q |-> fits, clk_i, rst_ni)
  `FA_ASSERT(CombinationCountMatches, (copy_last_o || tcam_last_o) |-> (combo_count_q == combos_q),
             clk_i, rst_ni)
  `FA_ASSERT(RankDoneAfterOrder, rank_done_o |-> ranked_q, clk_i, rst_ni)
  `FA_ASSERT_KNOWN(RankKnown, rank_i, clk_i, rst_ni)
  `FA_ASSERT_KNOWN(CopyRequestKnown, {copy_first_i, copy_next_i, part_drop_i}, clk_i, rst_ni)
  `FA_ASSERT_KNOWN(TcamRequestKnown, {tcam_first_i, tcam_next_i}, clk_i, rst_ni)
  `FA_ASSERT_KNOWN(PartKnown, part_valid_o ? {part_o, part_copies_o} : '0, clk_i, rst_ni)
  `FA_ASSERT_KNOWN(CopyBucketsKnown, copy_valid_o ? {copy_o.bucket0, copy_o.bucket1} : '0, clk_i,
                   rst_ni)
  // Check a MAC copy and entry as the sequencer takes them. The outputs follow the held rule at
  // once, so a generator left waiting by an earlier insert shows a mix until the next request.
  `FA_ASSERT(
      MacCopyFields,
      copy_next_i && rule_i.profile == PROFILE_MAC |-> !copy_o.pair && copy_o.first.kind == KIND_MAC && copy_o.second == '0 && copy_o.first.dport_len == '0 && copy_o.first.proto_any && copy_o.first.proto == '0 && copy_o.first.frag_mask == '0 && copy_o.first.dscp_mask[DscpW-1:PcpW] == '0,
      clk_i, rst_ni)
  `FA_ASSERT(
      MacCopyAddress,
      copy_next_i && rule_i.profile == PROFILE_MAC |-> 32'(copy_o.first.addr_len_a) <= MacPrefixMax && 32'(copy_o.first.addr_len_b) <= MacPrefixMax,
      clk_i, rst_ni)
  `FA_ASSERT(
      MacEntryFields,
      tcam_next_i && rule_i.profile == PROFILE_MAC |-> first_entry.kind == KIND_MAC && second_entry == '0 && first_entry.lane_mask[LaneW-1:2*MacW] == '0 && entry_care.dport == '0 && entry_care.proto == '0 && entry_care.tcp_flags == '0 && entry_care.frag == '0 && entry_care.dscp[DscpW-1:PcpW] == '0,
      clk_i, rst_ni)
  // Check the UDF while each copy or entry is offered, because no next request follows the last
  `FA_ASSERT(
      CopyUdfOfRule,
      copy_valid_o |-> copy_udf_mask == rule_i.udf_mask && copy_udf_value == (rule_i.udf_value & rule_i.udf_mask),
      clk_i, rst_ni)
  `FA_ASSERT(
      EntryUdfOfRule,
      tcam_valid_o |-> entry_udf_mask == rule_i.udf_mask && entry_udf_value == (rule_i.udf_value & rule_i.udf_mask),
      clk_i, rst_ni)
  `FA_ASSERT(EntryPresentOfMask, tcam_valid_o |-> entry_present == udf_chunks_used, clk_i, rst_ni)
  `FA_COVER(CopyOfTwoWildcards, copy_valid_o && (weight_q == WeightW'(MaxWildcards)), clk_i, rst_ni)
  `FA_COVER(PartitionDropped, part_drop_i && part_valid_o, clk_i, rst_ni)
  `FA_COVER(UdfCopyOffered, copy_valid_o && rule_i.udf_mask != '0, clk_i, rst_ni)
  `FA_COVER(UdfPairOffered, copy_valid_o && copy_o.pair && udf_chunks_used == '1, clk_i, rst_ni)
  `FA_COVER(UdfEntryOffered, tcam_valid_o && rule_i.udf_mask != '0, clk_i, rst_ni)
  `FA_COVER(SeveralCombinations, tcam_last_o && (combos_q > CopyCountW'(1)), clk_i, rst_ni)

endmodule
