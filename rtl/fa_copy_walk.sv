// Copy list walker

`include "fa_assert.svh"

module fa_copy_walk
  import fa_pkg::*;
#(
    localparam int unsigned WordW = 128
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // Walk request
    input  logic                                start_i,
    input  fa_walk_e                            mode_i,
    input  logic           [         RuleW-1:0] rule_i,
    input  fa_profile_e                         profile_i,
    input  logic           [    ActionIdxW-1:0] action_i,
    output logic                                busy_o,
    output logic                                done_o,
    output fa_engine_err_t                      err_o,
    output logic                                stopped_o,
    // Rule directory
    output logic                                dir_req_valid_o,
    input  logic                                dir_req_ready_i,
    output fa_dir_op_e                          dir_req_op_o,
    input  logic                                dir_done_i,
    input  logic           [    CopyCountW-1:0] dir_copies_i,
    input  fa_ecc_status_e                      dir_entry_status_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The next address is followed by the directory, so only the form bits are read here.
    input  fa_link_t                            dir_link_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  fa_ecc_status_e                      dir_link_status_i,
    input  logic                                dir_walk_valid_i,
    input  fa_copy_addr_t                       dir_walk_addr_i,
    // Slot placer
    output logic                                place_req_valid_o,
    input  logic                                place_req_ready_i,
    output fa_place_op_e                        place_req_op_o,
    output logic           [     SlotAddrW-1:0] place_req_addr_o,
    input  logic                                place_done_i,
    input  logic                                place_ok_i,
    input  logic           [     SlotAddrW-1:0] place_addr_i,
    // Bank and TCAM reads, TCAM writes
    output logic                                op_valid_o,
    output fa_op_t                              op_o,
    input  logic                                op_ready_i,
    output logic           [       BucketW-1:0] op_wdata_o,
    input  logic                                bank_dec_valid_i,
    input  logic           [       BucketW-1:0] bank_dec_rdata_i  [NumBanks],
    input  fa_ecc_status_e [SlotsPerBucket-1:0] bank_dec_status_i [NumBanks],
    input  logic                                tcam_rd_valid_i,
    input  logic           [         WordW-1:0] tcam_rdata_i
);

  localparam int unsigned TcamWdataW = 2 * TcamRawW;
  localparam int unsigned StateWord = 2;
  localparam int unsigned Halves = 2;
  // Bit 3 of an entry's word mask writes its words 3 and 4 together, so four bits write all five
  localparam logic [7:0] EntryWords = 8'h0F;
  localparam logic [7:0] PairWords = 8'hFF;
  localparam logic [7:0] EntryStateWord = 8'h04;
  localparam logic [7:0] PairStateWords = 8'h44;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_DIR_REQ,
    ST_DIR_WAIT,
    ST_STEP,
    ST_LOCATE,
    ST_OP,
    ST_BANK_WAIT,
    ST_TCAM_WAIT,
    ST_JUDGE,
    ST_ACT,
    ST_PATCH,
    ST_PLACER_REQ,
    ST_PLACER_WAIT,
    ST_DONE
  } state_e;

  typedef struct packed {
    logic [BankIdxW-1:0]   bank;
    logic [BucketIdxW-1:0] bucket;
    logic [SlotIdxW-1:0]   slot;
  } slot_addr_t;

  // Request
  fa_walk_e                            mode_q;
  logic           [         RuleW-1:0] rule_q;
  fa_profile_e                         profile_q;
  logic                                pair_request;
  logic                                pair_q;
  logic           [    ActionIdxW-1:0] action_q;

  // Walk state
  state_e                              state_q;
  state_e                              state_d;
  state_e                              op_ret_q;
  state_e                              op_ret_d;
  fa_dir_op_e                          dir_op_q;
  fa_dir_op_e                          dir_op_d;
  fa_place_op_e                        place_op_q;
  fa_place_op_e                        place_op_d;
  logic                                half_q;
  logic                                half_d;
  logic                                walk_valid_q;
  logic                                entry_bad_q;
  fa_copy_addr_t                       walk_addr_q;
  fa_copy_addr_t                       copy_q;
  logic           [     SlotAddrW-1:0] prev_addr_q;
  logic                                next_valid_q;
  logic                                prev_valid_q;
  logic           [     SlotAddrW-1:0] prev_q;
  logic                                link_ok_q;
  logic                                link_corrected_q;
  logic           [    CopyCountW-1:0] copies_q;
  logic           [    CopyCountW-1:0] visited_q;
  fa_engine_err_t                      err_q;
  logic                                stopped_q;

  // Copy contents and their checks
  fa_bucket_t                          read_bucket_q;
  fa_ecc_status_e [SlotsPerBucket-1:0] read_status_q;
  fa_ecc_status_e                      half_status      [Halves];
  fa_slot_t                            half_slot        [Halves];
  logic           [         WordW-1:0] state_word_q     [Halves];
  logic                                match_q;
  logic           [        Halves-1:0] slot_bad_q;

  // Operations
  logic                                op_load;
  fa_op_kind_e                         op_kind_d;
  fa_op_kind_e                         op_kind_q;
  logic           [      BankIdxW-1:0] op_bank_d;
  logic           [      BankIdxW-1:0] op_bank_q;
  logic           [    BucketIdxW-1:0] op_bucket_d;
  logic           [    BucketIdxW-1:0] op_bucket_q;
  logic           [         RuleW-1:0] op_index_d;
  logic           [         RuleW-1:0] op_index_q;
  logic           [               7:0] op_mask_d;
  logic           [               7:0] op_mask_q;
  logic                                wdata_zero;
  logic                                wdata_patch;
  logic           [    TcamWdataW-1:0] patched_words;
  logic           [    TcamWdataW-1:0] wdata_q;

  // Decisions
  slot_addr_t                          copy_slot;
  logic           [      TcamIdxW-1:0] copy_entry;
  logic                                copy_is_tcam;
  logic                                addr_bad;
  logic                                link_bad;
  logic                                head_copy;
  logic                                last_copy;
  logic                                form_bad;
  logic                                checks_content;
  logic                                record_slot;
  logic           [     SlotAddrW-1:0] record_addr;
  logic                                record_stop;
  logic           [     SlotAddrW-1:0] stop_addr;
  fa_err_kind_e                        record_kind;
  logic                                match;
  logic           [        Halves-1:0] slot_bad;

  // Decide per mode whether the copy's contents are compared
  assign checks_content = !(mode_q inside {WALK_VERIFY, WALK_VALID});

  // Locate the copy
  assign copy_is_tcam = copy_q.is_tcam;
  assign copy_slot = slot_addr_t'(copy_q.addr);
  assign copy_entry = copy_q.addr[TcamIdxW-1:0];
  assign addr_bad = (pair_q && copy_q.addr[0]) ||
      (copy_is_tcam && copy_q.addr[SlotAddrW-1:TcamIdxW] != '0);

  assign link_bad = !copy_is_tcam && !link_ok_q;

  // Check the list's form on a link word that is not uncorrectable
  assign head_copy = visited_q == CopyCountW'(1);
  assign last_copy = visited_q == copies_q;
  assign form_bad = !link_bad && ((head_copy ? prev_valid_q : (!prev_valid_q || prev_q != prev_addr_q))
      || (next_valid_q == last_copy));

  // Give the kind that a copy's half must carry. A reserved profile, which only a raw directory
  // write can leave, names no kind, so its first copy is a mismatch.
  function automatic logic kind_fits(fa_profile_e profile, int unsigned half, fa_slot_kind_e kind);
    unique case (profile)
      PROFILE_IPV4: return kind == KIND_IPV4;
      PROFILE_IPV6: return kind == (half == 0 ? KIND_IPV6_FIRST : KIND_IPV6_SECOND);
      PROFILE_MAC:  return kind == KIND_MAC;
      default:      return 1'b0;
    endcase
  endfunction

  // Compare each half as corrected, whatever its decoder outcome
  function automatic logic state_ok(fa_walk_e mode, fa_slot_state_e state);
    unique case (mode)
      WALK_CLEAN:    return state == SLOT_PENDING;
      WALK_ROLLBACK: return state inside {SLOT_PENDING, SLOT_VALID};
      default:       return state == SLOT_VALID;
    endcase
  endfunction

  // This reads the check fields of a whole entry, so the other bits are unused by design.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic fa_tcam_entry_t word_entry(logic [WordW-1:0] word);
    logic [TcamEntryW-1:0] raw;
    raw = '0;
    raw[StateWord*WordW+:WordW] = word;
    return fa_tcam_entry_t'(raw);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the check fields of an entry are read here.
  always_comb begin
    fa_tcam_entry_t             entry;
    logic           [RuleW-1:0] seen_rule;
    fa_slot_state_e             seen_state;
    fa_slot_kind_e              seen_kind;
    logic                       seen_ok;

    match = 1'b1;
    for (int h = 0; h < Halves; h++) begin
      entry = word_entry(state_word_q[h]);
      seen_rule = copy_is_tcam ? entry.rule : half_slot[h].rule;
      seen_state = copy_is_tcam ? entry.state : half_slot[h].state;
      seen_kind = copy_is_tcam ? entry.kind : half_slot[h].kind;
      slot_bad[h] = !copy_is_tcam && half_status[h] == ECC_UNCORRECTABLE && (h == 0 || pair_q);
      seen_ok = seen_rule == rule_q && kind_fits(profile_q, h, seen_kind) &&
          state_ok(mode_q, seen_state);
      if ((h == 0 || pair_q) && !seen_ok) begin
        match = 1'b0;
      end
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // Step through the copy list
  always_comb begin
    state_d     = state_q;
    op_ret_d    = op_ret_q;
    dir_op_d    = dir_op_q;
    place_op_d  = place_op_q;
    half_d      = half_q;
    op_load     = 1'b0;
    op_kind_d   = OP_NONE;
    op_bank_d   = copy_slot.bank;
    op_bucket_d = copy_slot.bucket;
    op_index_d  = RuleW'(copy_entry);
    op_mask_d   = '0;
    wdata_zero  = 1'b0;
    wdata_patch = 1'b0;
    record_slot = 1'b0;
    record_addr = copy_q.addr;
    record_stop = 1'b0;
    stop_addr   = copy_q.addr;
    record_kind = ERR_MISMATCH;

    unique case (state_q)
      ST_IDLE: begin
        if (start_i) begin
          dir_op_d = DIR_OP_FIRST;
          state_d  = ST_DIR_REQ;
        end
      end

      ST_DIR_REQ: begin
        if (dir_req_ready_i) begin
          state_d = ST_DIR_WAIT;
        end
      end

      // The link word of the copy comes with the step to the next one
      ST_DIR_WAIT: begin
        if (dir_done_i) begin
          state_d = (dir_op_q == DIR_OP_FIRST) ? ST_STEP : ST_LOCATE;
        end
      end

      // A walk does not start from an uncorrectable entry
      ST_STEP: begin
        if (entry_bad_q) begin
          record_stop = 1'b1;
          record_kind = ERR_DIRECTORY;
          stop_addr   = SlotAddrW'(rule_q);
          state_d     = ST_DONE;
        end else if (!walk_valid_q) begin
          state_d = ST_DONE;
        end else begin
          dir_op_d = DIR_OP_NEXT;
          state_d  = ST_DIR_REQ;
        end
      end

      // Check the address and the list's form, then read the copy
      ST_LOCATE: begin
        half_d = 1'b0;
        if (addr_bad || form_bad) begin
          record_stop = 1'b1;
          record_kind = ERR_MISMATCH;
          state_d     = ST_DONE;
        end else if (link_bad && !checks_content) begin
          record_stop = 1'b1;
          record_kind = ERR_LINK;
          state_d     = ST_DONE;
        end else if (mode_q == WALK_VALID && !copy_is_tcam) begin
          place_op_d = PLACE_MAKE_VALID;
          state_d    = ST_PLACER_REQ;
        end else if (mode_q == WALK_VERIFY && copy_is_tcam) begin
          state_d = ST_STEP;
        end else if (!copy_is_tcam) begin
          op_load   = 1'b1;
          op_kind_d = OP_BANK_READ;
          op_ret_d  = ST_BANK_WAIT;
          state_d   = ST_OP;
        end else begin
          op_load   = 1'b1;
          op_kind_d = OP_TCAM_READ;
          op_mask_d = EntryStateWord;
          op_ret_d  = ST_TCAM_WAIT;
          state_d   = ST_OP;
        end
      end

      ST_OP: begin
        if (op_ready_i) begin
          state_d = op_ret_q;
        end
      end

      ST_BANK_WAIT: begin
        if (bank_dec_valid_i) begin
          state_d = ST_JUDGE;
        end
      end

      // Read word 2 of the even entry, then of the odd one
      ST_TCAM_WAIT: begin
        if (tcam_rd_valid_i) begin
          if (pair_q && !half_q) begin
            half_d     = 1'b1;
            op_load    = 1'b1;
            op_kind_d  = OP_TCAM_READ;
            op_index_d = RuleW'(copy_entry) | RuleW'(1);
            op_mask_d  = EntryStateWord;
            op_ret_d   = ST_TCAM_WAIT;
            state_d    = ST_OP;
          end else begin
            state_d = ST_JUDGE;
          end
        end
      end

      ST_JUDGE: state_d = ST_ACT;

      // Record what the copy showed and change it
      ST_ACT: begin
        record_slot = slot_bad_q != '0;
        record_addr = slot_bad_q[0] ? copy_q.addr : (copy_q.addr | SlotAddrW'(1));
        if (checks_content && !match_q) begin
          record_slot = 1'b0;
          record_stop = 1'b1;
          record_kind = ERR_MISMATCH;
          state_d     = ST_DONE;
        end else if (link_bad) begin
          record_slot = 1'b0;
          record_stop = 1'b1;
          record_kind = ERR_LINK;
          state_d     = ST_DONE;
        end else begin
          unique case (mode_q)
            WALK_DELETE, WALK_CLEAN, WALK_ROLLBACK: begin
              if (copy_is_tcam) begin
                wdata_zero = 1'b1;
                op_load    = 1'b1;
                op_kind_d  = OP_TCAM_WRITE;
                op_mask_d  = pair_q ? PairWords : EntryWords;
                op_ret_d   = ST_STEP;
                state_d    = ST_OP;
              end else begin
                place_op_d = PLACE_CLEAR;
                state_d    = ST_PLACER_REQ;
              end
            end
            WALK_MODIFY: begin
              if (copy_is_tcam) begin
                state_d = ST_PATCH;
              end else if (slot_bad_q == '0) begin
                place_op_d = PLACE_SET_ACTION;
                state_d    = ST_PLACER_REQ;
              end else begin
                state_d = ST_STEP;
              end
            end
            WALK_VALID: state_d = ST_PATCH;
            default: state_d = ST_STEP;
          endcase
        end
      end

      // Patch word 2 of each entry and write both in one operation
      ST_PATCH: begin
        wdata_patch = 1'b1;
        op_load     = 1'b1;
        op_kind_d   = OP_TCAM_WRITE;
        op_mask_d   = pair_q ? PairStateWords : EntryStateWord;
        op_ret_d    = ST_STEP;
        state_d     = ST_OP;
      end

      ST_PLACER_REQ: begin
        if (place_req_ready_i) begin
          state_d = ST_PLACER_WAIT;
        end
      end

      // A turn-valid failure ends the walk at that copy
      ST_PLACER_WAIT: begin
        if (place_done_i) begin
          record_slot = !place_ok_i && place_op_q != PLACE_CLEAR;
          record_addr = place_addr_i;
          state_d = (mode_q == WALK_VALID && !place_ok_i) ? ST_DONE : ST_STEP;
        end
      end

      ST_DONE: state_d = ST_IDLE;

      default: state_d = ST_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= ST_IDLE;
      op_ret_q    <= ST_IDLE;
      dir_op_q    <= DIR_OP_FIRST;
      place_op_q  <= PLACE_CLEAR;
      half_q      <= 1'b0;
      op_kind_q   <= OP_NONE;
      err_q       <= '0;
      stopped_q   <= 1'b0;
      visited_q   <= '0;
      entry_bad_q <= 1'b0;
    end else begin
      state_q    <= state_d;
      op_ret_q   <= op_ret_d;
      dir_op_q   <= dir_op_d;
      place_op_q <= place_op_d;
      half_q     <= half_d;
      if (op_load) begin
        op_kind_q <= op_kind_d;
      end
      if (start_i) begin
        err_q       <= '0;
        stopped_q   <= 1'b0;
        visited_q   <= '0;
        entry_bad_q <= 1'b0;
      end else begin
        if (state_q == ST_DIR_WAIT && dir_done_i && dir_op_q == DIR_OP_FIRST) begin
          entry_bad_q <= dir_entry_status_i == ECC_UNCORRECTABLE;
        end
        if (state_q == ST_DIR_WAIT && dir_done_i && dir_op_q == DIR_OP_NEXT) begin
          visited_q <= visited_q + 1'b1;
        end
        if (record_stop) begin
          stopped_q <= 1'b1;
          err_q     <= err_merge(err_q, '{valid: 1'b1, kind: record_kind, addr: stop_addr});
        end else if (record_slot) begin
          err_q <= err_merge(err_q, '{valid: 1'b1, kind: ERR_SLOT, addr: record_addr});
        end
      end
    end
  end

  // Hold the request
  assign pair_request = profile_i == PROFILE_IPV6;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      mode_q    <= mode_i;
      rule_q    <= rule_i;
      profile_q <= profile_i;
      pair_q    <= pair_request;
      action_q  <= action_i;
    end
  end

  // Capture each step of the list: FIRST gives the head, NEXT the link of the copy it leaves
  always_ff @(posedge clk_i) begin
    if (state_q == ST_DIR_WAIT && dir_done_i) begin
      walk_valid_q <= dir_walk_valid_i;
      walk_addr_q  <= dir_walk_addr_i;
      if (dir_op_q == DIR_OP_FIRST) begin
        copies_q <= dir_copies_i;
      end else begin
        copy_q           <= walk_addr_q;
        prev_addr_q      <= copy_q.addr;
        next_valid_q     <= dir_link_i.next_valid;
        prev_valid_q     <= dir_link_i.prev_valid;
        prev_q           <= dir_link_i.prev;
        link_ok_q        <= dir_link_status_i != ECC_UNCORRECTABLE;
        link_corrected_q <= dir_link_status_i == ECC_CORRECTED;
      end
    end
  end

  // Capture the copy's slots or entry words
  always_ff @(posedge clk_i) begin
    if (state_q == ST_BANK_WAIT && bank_dec_valid_i) begin
      read_bucket_q <= fa_bucket_t'(bank_dec_rdata_i[copy_slot.bank]);
      read_status_q <= bank_dec_status_i[copy_slot.bank];
    end
    if (state_q == ST_TCAM_WAIT && tcam_rd_valid_i) begin
      state_word_q[half_q] <= tcam_rdata_i;
    end
    if (state_q == ST_JUDGE) begin
      match_q    <= match;
      slot_bad_q <= slot_bad;
    end
  end

  // Split the held bucket into the copy's two slots
  always_comb begin
    half_slot[0]   = read_bucket_q[copy_slot.slot];
    half_slot[1]   = read_bucket_q[copy_slot.slot|SlotIdxW'(1)];
    half_status[0] = read_status_q[copy_slot.slot];
    half_status[1] = read_status_q[copy_slot.slot|SlotIdxW'(1)];
  end

  // Patch word 2 of each entry: the state for turning copies valid, else the action
  always_comb begin
    fa_tcam_entry_t                  entry;
    logic           [TcamEntryW-1:0] raw;

    patched_words = '0;
    for (int h = 0; h < Halves; h++) begin
      raw = '0;
      raw[StateWord*WordW+:WordW] = state_word_q[h];
      entry = fa_tcam_entry_t'(raw);
      if (mode_q == WALK_VALID) begin
        entry.state = SLOT_VALID;
      end else begin
        entry.action = action_q;
      end
      patched_words[h*TcamRawW+:TcamEntryW] = entry;
    end
  end

  // Hold the operation and its write data for the settle window
  always_ff @(posedge clk_i) begin
    if (op_load) begin
      op_bank_q   <= op_bank_d;
      op_bucket_q <= op_bucket_d;
      op_index_q  <= op_index_d;
      op_mask_q   <= op_mask_d;
    end
    if (wdata_zero) begin
      wdata_q <= '0;
    end else if (wdata_patch) begin
      wdata_q <= patched_words;
    end
  end

  assign op_valid_o = state_q == ST_OP;
  assign op_wdata_o = BucketW'(wdata_q);

  always_comb begin
    op_o = '0;
    if (op_valid_o) begin
      op_o.kind = op_kind_q;
      if (op_kind_q == OP_BANK_READ) begin
        op_o.bank_mask[op_bank_q] = 1'b1;
        op_o.bucket[op_bank_q]    = op_bucket_q;
      end else begin
        op_o.index     = op_index_q;
        op_o.word_mask = op_mask_q;
      end
    end
  end

  // Drive the requests and the result
  assign dir_req_valid_o   = state_q == ST_DIR_REQ;
  assign dir_req_op_o      = dir_op_q;
  assign place_req_valid_o = state_q == ST_PLACER_REQ;
  assign place_req_op_o    = place_op_q;
  assign place_req_addr_o  = copy_q.addr;

  assign busy_o            = state_q != ST_IDLE;
  assign done_o            = state_q == ST_DONE;
  assign err_o             = err_q;
  assign stopped_o         = stopped_q;

  // Assertions
  logic check_pass;
  logic copy_corrected;
  logic slot_write;
  logic tcam_write;
  logic refused;

  assign check_pass = mode_q inside {WALK_CHECK, WALK_VERIFY};
  assign slot_write = place_req_valid_o || (op_valid_o && op_kind_q == OP_BANK_WRITE);
  assign tcam_write = op_valid_o && op_kind_q == OP_TCAM_WRITE;
  assign refused = state_q == ST_STEP && entry_bad_q;
  assign copy_corrected = half_status[0] == ECC_CORRECTED ||
      (pair_q && half_status[1] == ECC_CORRECTED);

  `FA_ASSERT(StartWhenIdle, start_i |-> state_q == ST_IDLE, clk_i, rst_ni)
  `FA_ASSERT(NoWriteInCheckPass, busy_o && check_pass |-> !slot_write && !tcam_write, clk_i, rst_ni)
  `FA_ASSERT(NoWriteAfterStop, stopped_q |-> !slot_write && !tcam_write, clk_i, rst_ni)
  `FA_ASSERT(NoWriteAfterMismatch,
             state_q == ST_ACT && checks_content && !match_q |=> !place_req_valid_o && !op_valid_o,
             clk_i, rst_ni)
  // The count is loaded by the first directory read, and nothing is visited before it
  `FA_ASSERT(WalkWithinCopies, busy_o && !start_i && visited_q != '0 |-> visited_q <= copies_q,
             clk_i, rst_ni)
  `FA_ASSERT(WalkEndsAtCount,
             state_q == ST_STEP && !walk_valid_q && visited_q != '0 |-> visited_q == copies_q,
             clk_i, rst_ni)
  `FA_ASSERT(BadEntryVisitsNothing,
             entry_bad_q |-> visited_q == '0 && !walk_valid_q && !slot_write && !tcam_write, clk_i,
             rst_ni)
  `FA_ASSERT(
      RefusedWithEntryError,
      refused |=> stopped_q && err_q.valid && err_q.kind == ERR_DIRECTORY && err_q.addr == SlotAddrW'(rule_q),
      clk_i, rst_ni)
  `FA_ASSERT(WalkOpsOnly, place_req_valid_o |-> place_op_q != PLACE_COPY, clk_i, rst_ni)
  `FA_ASSERT(WalkDirOpsOnly, dir_req_valid_o |-> dir_req_op_o inside {DIR_OP_FIRST, DIR_OP_NEXT},
             clk_i, rst_ni)
  `FA_ASSERT(WalkOpHeld, op_valid_o && !op_ready_i |=> op_valid_o && $stable(op_o) && $stable
                         (op_wdata_o), clk_i, rst_ni)
  `FA_ASSERT(PairAtEvenEntry,
             op_valid_o && pair_q && op_kind_q == OP_TCAM_WRITE |-> !op_index_q[0], clk_i, rst_ni)
  `FA_ASSERT(ClearWritesWholeEntry,
             tcam_write && wdata_q == '0 |-> op_mask_q == (pair_q ? PairWords : EntryWords), clk_i,
             rst_ni)
  `FA_ASSERT(
      PatchWritesStateWord,
      tcam_write && wdata_q != '0 |-> op_mask_q == (pair_q ? PairStateWords : EntryStateWord),
      clk_i, rst_ni)
  `FA_ASSERT(ReadOnlyWhenAsked, bank_dec_valid_i && busy_o |-> state_q == ST_BANK_WAIT, clk_i,
             rst_ni)
  `FA_ASSERT_KNOWN(ControlKnown, {busy_o, done_o, op_valid_o, place_req_valid_o, dir_req_valid_o},
                   clk_i, rst_ni)
  `FA_COVER(TcamPatched, state_q == ST_PATCH, clk_i, rst_ni)
  `FA_COVER(PairPatched, state_q == ST_PATCH && pair_q, clk_i, rst_ni)
  `FA_COVER(LinkFailed, record_stop && record_kind == ERR_LINK, clk_i, rst_ni)
  `FA_COVER(CopyMismatched, record_stop && record_kind == ERR_MISMATCH, clk_i, rst_ni)
  `FA_COVER(FormFailed, state_q == ST_LOCATE && !addr_bad && form_bad, clk_i, rst_ni)
  `FA_COVER(FormFailedMidList, state_q == ST_LOCATE && form_bad && !head_copy && !last_copy, clk_i,
            rst_ni)
  `FA_COVER(SlotFailed, record_slot, clk_i, rst_ni)
  `FA_COVER(CorrectedLinkFollowed,
            state_q == ST_LOCATE && !copy_is_tcam && link_corrected_q && !addr_bad && !form_bad,
            clk_i, rst_ni)
  `FA_COVER(CorrectedSlotJudged, state_q == ST_ACT && !copy_is_tcam && match_q && copy_corrected,
            clk_i, rst_ni)

  // Walks refused at their start by an entry that failed after the command's own read
  `FA_COVER(CheckRefused, refused && mode_q == WALK_CHECK, clk_i, rst_ni)
  `FA_COVER(DeleteRefused, refused && mode_q == WALK_DELETE, clk_i, rst_ni)
  `FA_COVER(ModifyRefused, refused && mode_q == WALK_MODIFY, clk_i, rst_ni)
  `FA_COVER(VerifyRefused, refused && mode_q == WALK_VERIFY, clk_i, rst_ni)
  `FA_COVER(ValidRefused, refused && mode_q == WALK_VALID, clk_i, rst_ni)
  `FA_COVER(CleanRefused, refused && mode_q == WALK_CLEAN, clk_i, rst_ni)
  `FA_COVER(RollbackRefused, refused && mode_q == WALK_ROLLBACK, clk_i, rst_ni)

endmodule
