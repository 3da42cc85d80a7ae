// TCAM occupancy and free space

`include "fa_assert.svh"

module fa_tcam_space
  import fa_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Accepted TCAM writes, raw or engine
    input  logic                          write_i,
    input  logic           [TcamIdxW-1:0] index_i,
    input  logic           [         7:0] word_mask_i,
    input  fa_slot_state_e                first_state_i,
    input  fa_slot_state_e                second_state_i,
    // Occupancy and the lowest free places, valid when space_valid_o is high
    output logic           [TcamOccW-1:0] tcam_occ_o,
    output logic                          space_valid_o,
    output logic           [TcamOccW-1:0] free_entries_o,
    output logic           [TcamOccW-1:0] free_pairs_o,
    output logic                          entry_found_o,
    output logic           [TcamIdxW-1:0] lowest_entry_o,
    output logic                          pair_found_o,
    output logic           [TcamIdxW-1:0] lowest_pair_o
);

  localparam int unsigned StateWord = 2;
  localparam int unsigned WordsPerEntry = 4;
  localparam int unsigned GroupW = 16;
  localparam int unsigned NumGroups = NumTcamEntries / GroupW;
  localparam int unsigned GroupIdxW = $clog2(NumGroups);
  localparam int unsigned InGroupW = $clog2(GroupW);
  localparam int unsigned PairsPerGroup = GroupW / 2;
  localparam int unsigned PairCountW = $clog2(PairsPerGroup + 1);
  localparam int unsigned StaleW = 2;
  localparam logic [StaleW-1:0] StaleLoad = StaleW'(2);

  logic                                write_q;
  logic           [      TcamIdxW-1:0] index_q;
  logic           [               7:0] word_mask_q;
  fa_slot_state_e                      first_state_q;
  fa_slot_state_e                      second_state_q;
  logic                                first_was_used_q;
  logic                                second_was_used_q;
  logic           [NumTcamEntries-1:0] used_q;
  logic           [      TcamOccW-1:0] occ_q;
  logic           [        StaleW-1:0] stale_q;
  logic                                first_we;
  logic                                second_we;
  logic           [      TcamIdxW-1:0] second_index;
  logic                                first_used;
  logic                                second_used;
  logic           [NumTcamEntries-1:0] used_d;

  // Register each write before it is counted, to keep the grant off the counting logic
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
    end else begin
      write_q <= write_i;
    end
  end

  // Take the old state of both entries with the write, so the count does not wait for the bitmap
  // read. Writes are a settle window apart, so the bitmap already holds the one before.
  always_ff @(posedge clk_i) begin
    if (write_i) begin
      index_q           <= index_i;
      word_mask_q       <= word_mask_i;
      first_state_q     <= first_state_i;
      second_state_q    <= second_state_i;
      first_was_used_q  <= used_q[index_i];
      second_was_used_q <= used_q[index_i+1'b1];
    end
  end

  // Follow the state word of each written entry
  assign first_we = write_q && word_mask_q[StateWord];
  assign second_we = write_q && word_mask_q[WordsPerEntry+StateWord];
  assign second_index = index_q + 1'b1;
  assign first_used = first_state_q != SLOT_EMPTY;
  assign second_used = second_state_q != SLOT_EMPTY;

  always_comb begin
    used_d = used_q;
    if (first_we) begin
      used_d[index_q] = first_used;
    end
    if (second_we) begin
      used_d[second_index] = second_used;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
      occ_q  <= '0;
    end else if (write_q) begin
      used_q <= used_d;
      occ_q <= occ_q + TcamOccW'(first_we && first_used) - TcamOccW'(first_we && first_was_used_q) +
          TcamOccW'(second_we && second_used) - TcamOccW'(second_we && second_was_used_q);
    end
  end

  assign tcam_occ_o = occ_q;

  // Search each group of 16 entries in the first cycle
  logic [ NumGroups-1:0] group_entry_free_q;
  logic [  InGroupW-1:0] group_entry_q      [NumGroups];
  logic [ NumGroups-1:0] group_pair_free_q;
  logic [  InGroupW-1:0] group_pair_q       [NumGroups];
  logic [PairCountW-1:0] group_pairs_q      [NumGroups];
  logic [  TcamOccW-1:0] free_entries_q;

  always_ff @(posedge clk_i) begin
    for (int g = 0; g < NumGroups; g++) begin
      logic                  entry_free;
      logic [  InGroupW-1:0] entry_at;
      logic                  pair_free;
      logic [  InGroupW-1:0] pair_at;
      logic [PairCountW-1:0] pairs;

      entry_free = 1'b0;
      entry_at   = '0;
      pair_free  = 1'b0;
      pair_at    = '0;
      pairs      = '0;
      for (int e = GroupW - 1; e >= 0; e--) begin
        if (!used_q[g*GroupW+e]) begin
          entry_free = 1'b1;
          entry_at   = InGroupW'(e);
        end
      end
      for (int p = PairsPerGroup - 1; p >= 0; p--) begin
        if (!used_q[g*GroupW+2*p] && !used_q[g*GroupW+2*p+1]) begin
          pair_free = 1'b1;
          pair_at   = InGroupW'(2 * p);
          pairs     = pairs + 1'b1;
        end
      end
      group_entry_free_q[g] <= entry_free;
      group_entry_q[g]      <= entry_at;
      group_pair_free_q[g]  <= pair_free;
      group_pair_q[g]       <= pair_at;
      group_pairs_q[g]      <= pairs;
    end
    free_entries_q <= TcamOccW'(NumTcamEntries) - occ_q;
  end

  // Pick the lowest group and add the pair counts in the second cycle
  logic                entry_found_q;
  logic [TcamIdxW-1:0] lowest_entry_q;
  logic                pair_found_q;
  logic [TcamIdxW-1:0] lowest_pair_q;
  logic [TcamOccW-1:0] free_pairs_q;
  logic [TcamOccW-1:0] free_entries_out_q;

  always_ff @(posedge clk_i) begin
    logic [GroupIdxW-1:0] entry_group;
    logic [GroupIdxW-1:0] pair_group;
    logic [ TcamOccW-1:0] pairs;

    entry_group = '0;
    pair_group  = '0;
    pairs       = '0;
    for (int g = NumGroups - 1; g >= 0; g--) begin
      if (group_entry_free_q[g]) begin
        entry_group = GroupIdxW'(g);
      end
      if (group_pair_free_q[g]) begin
        pair_group = GroupIdxW'(g);
      end
      pairs = pairs + TcamOccW'(group_pairs_q[g]);
    end
    entry_found_q      <= |group_entry_free_q;
    lowest_entry_q     <= {entry_group, group_entry_q[entry_group]};
    pair_found_q       <= |group_pair_free_q;
    lowest_pair_q      <= {pair_group, group_pair_q[pair_group]};
    free_pairs_q       <= pairs;
    free_entries_out_q <= free_entries_q;
  end

  // Hold the outputs invalid until a write has been counted and has passed both cycles
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q <= StaleLoad;
    end else if (write_q) begin
      stale_q <= StaleLoad;
    end else if (stale_q != '0) begin
      stale_q <= stale_q - 1'b1;
    end
  end

  assign space_valid_o  = !write_i && !write_q && stale_q == '0;
  assign free_entries_o = free_entries_out_q;
  assign free_pairs_o   = free_pairs_q;
  assign entry_found_o  = entry_found_q;
  assign lowest_entry_o = lowest_entry_q;
  assign pair_found_o   = pair_found_q;
  assign lowest_pair_o  = lowest_pair_q;

  // Invariants
  `FA_ASSERT(WritesApart, write_i |-> !write_q, clk_i, rst_ni)
  `FA_ASSERT(OccBound, occ_q <= TcamOccW'(NumTcamEntries), clk_i, rst_ni)
  `FA_ASSERT(OccMatchesBitmap, occ_q == TcamOccW'($countones(used_q)), clk_i, rst_ni)
  `FA_ASSERT(FreeEntryIsFree, space_valid_o && entry_found_o |-> !used_q[lowest_entry_o], clk_i,
             rst_ni)
  `FA_ASSERT(
      FreePairIsFree,
      space_valid_o && pair_found_o |-> !used_q[lowest_pair_o] && !used_q[lowest_pair_o+1'b1] && !lowest_pair_o[0],
      clk_i, rst_ni)
  `FA_ASSERT(EntryFoundWhenSpace, space_valid_o |-> entry_found_o == (free_entries_o != '0), clk_i,
             rst_ni)
  `FA_ASSERT(PairFoundWhenSpace, space_valid_o |-> pair_found_o == (free_pairs_o != '0), clk_i,
             rst_ni)

endmodule
