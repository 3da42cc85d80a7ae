// Fix queue and hard-error table

`include "fa_assert.svh"

module fa_fix_queue
  import fa_pkg::*;
#(
    parameter  int unsigned PostDistance = 7,
    localparam int unsigned NumEntries   = 8,
    localparam int unsigned EntryIdxW    = $clog2(NumEntries),
    localparam int unsigned CountW       = $clog2(NumEntries + 1),
    localparam int unsigned FenceW       = $clog2(PostDistance + 1),
    localparam int unsigned EventDepth   = NumEntries,
    localparam int unsigned EventIdxW    = $clog2(EventDepth)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            init_busy_i,
    // Posts from lookups and scrub reads
    input  fa_fix_bucket_t                  fix_bucket_i,
    input  fa_fix_action_t                  fix_action_i,
    output logic           [           1:0] fix_drop_o,
    // Oldest entry, taken by the fix sequencer
    output logic                            head_valid_o,
    output logic                            head_action_o,
    output logic           [ActionIdxW-1:0] head_index_o,
    input  logic                            pop_i,
    output logic           [  NumBanks-1:0] active_banks_o,
    // Progress of the fix in flight
    input  logic                            fix_write_i,
    input  logic                            fix_done_i,
    input  logic           [  NumBanks-1:0] fix_written_i,
    input  logic                            fix_action_written_i,
    // Hard errors
    input  logic                            scrub_wrap_i,
    output fa_hard_event_t                  hard_event_o
);

  // An address: an action index, or a bucket with the banks that it names
  typedef struct packed {
    logic                  action;
    logic [ActionIdxW-1:0] index;
  } fix_key_t;

  typedef struct packed {
    fix_key_t            key;
    logic [NumBanks-1:0] banks;
  } fix_addr_t;

  // Banks of a bucket post, or the action bit of an action post, that an address covers
  function automatic logic [NumBanks-1:0] covered(fix_addr_t held, fix_key_t post);
    return held.key == post ? (post.action ? NumBanks'(1) : held.banks) : '0;
  endfunction

  fix_addr_t      bucket_post;
  fix_addr_t      action_post;
  fa_fix_bucket_t bucket_in_q;
  fa_fix_action_t action_in_q;

  // Register the posts, which arrive late in their cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bucket_in_q <= '0;
      action_in_q <= '0;
    end else begin
      bucket_in_q       <= fix_bucket_i;
      action_in_q       <= fix_action_i;
      bucket_in_q.valid <= fix_bucket_i.valid && !init_busy_i;
      action_in_q.valid <= fix_action_i.valid && !init_busy_i;
    end
  end

  always_comb begin
    bucket_post.key.action = 1'b0;
    bucket_post.key.index  = ActionIdxW'(bucket_in_q.bucket);
    bucket_post.banks      = bucket_in_q.bank_mask;
    action_post.key.action = 1'b1;
    action_post.key.index  = action_in_q.index;
    action_post.banks      = NumBanks'(1);
  end

  // Queue entries, oldest at the head
  logic           [NumEntries-1:0] valid_q;
  fix_addr_t                       entry_q         [NumEntries];
  logic           [ EntryIdxW-1:0] head_q;
  logic           [ EntryIdxW-1:0] tail_q;
  logic           [    CountW-1:0] count_q;

  // Fix in flight and the fence behind its last write
  logic                            active_q;
  fix_addr_t                       active_addr_q;
  logic           [    FenceW-1:0] fence_q;
  fix_addr_t                       fence_addr_q;

  // Hard-error table, entries in the order added
  logic           [    CountW-1:0] hard_count_q;
  logic           [NumEntries-1:0] hard_valid_q;
  logic           [NumEntries-1:0] hard_reported_q;
  fix_addr_t                       hard_q          [NumEntries];
  // Output registers
  fa_hard_event_t                  hard_event_q;
  logic           [           1:0] drop_q;

  // Per-post decisions
  typedef struct packed {
    logic                  valid;
    fix_addr_t             addr;
    logic                  stale;
    logic [NumEntries-1:0] hard_hit;
    logic [NumEntries-1:0] merge_hit;
    logic                  needs_entry;
  } post_t;

  // Compares of a post with the registered addresses, taken a cycle ahead
  // The fence compare also holds whether the fence stays open into the next cycle, so the
  // classification does not decode fence_q.
  typedef struct packed {
    logic                  active;
    logic                  head;
    logic                  fence;
    logic [NumEntries-1:0] hard;
  } ahead_t;

  typedef struct packed {
    logic                  active;
    logic                  fence;
    logic [NumEntries-1:0] hard;
  } seen_t;

  post_t     bucket_dec;
  post_t     action_dec;

  fix_addr_t head_addr;
  fix_addr_t fly_addr;
  logic      fly_valid;

  assign head_addr = entry_q[head_q];

  // A post meets the fix in flight. A post that meets the head in the cycle in which the head is
  // taken merges into it and goes along with it, so the pop stays off the classification.
  assign fly_valid = active_q;
  assign fly_addr  = active_addr_q;

  // Compare the incoming posts with the fix in flight, the fence and the hard-error table
  fix_key_t                  bucket_in_key;
  fix_key_t                  action_in_key;
  ahead_t                    bucket_ahead;
  ahead_t                    action_ahead;
  ahead_t                    bucket_ahead_q;
  ahead_t                    action_ahead_q;
  logic                      popped_q;
  logic                      fenced_q;
  logic     [NumEntries-1:0] hard_added_q;

  function automatic ahead_t compare_ahead(fix_key_t key);
    ahead_t result;
    result.active = active_addr_q.key == key;
    result.head   = head_addr.key == key;
    result.fence  = fence_addr_q.key == key && fence_q > FenceW'(1);
    for (int i = 0; i < NumEntries; i++) begin
      result.hard[i] = hard_q[i].key == key;
    end
    return result;
  endfunction

  always_comb begin
    bucket_in_key.action = 1'b0;
    bucket_in_key.index  = ActionIdxW'(fix_bucket_i.bucket);
    action_in_key.action = 1'b1;
    action_in_key.index  = fix_action_i.index;
    bucket_ahead         = compare_ahead(bucket_in_key);
    action_ahead         = compare_ahead(action_in_key);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bucket_ahead_q <= '0;
      action_ahead_q <= '0;
    end else begin
      bucket_ahead_q <= bucket_ahead;
      action_ahead_q <= action_ahead;
    end
  end

  // Forward the addresses that change under the compares. A pop moves the head into the fix in
  // flight, a write moves the fix into the fence and a finished fix enters the hard-error table.
  function automatic seen_t forward(ahead_t ahead);
    seen_t result;
    result.active = popped_q ? ahead.head : ahead.active;
    result.fence  = fenced_q ? ahead.active : ahead.fence;
    for (int i = 0; i < NumEntries; i++) begin
      result.hard[i] = hard_added_q[i] ? ahead.active : ahead.hard[i];
    end
    return result;
  endfunction

  seen_t bucket_seen;
  seen_t action_seen;

  // Classify one post
  function automatic post_t classify(logic valid, fix_addr_t post, seen_t seen);
    post_t result;
    logic [NumBanks-1:0] stale_banks;
    logic [NumBanks-1:0] hard_banks;
    logic [NumEntries-1:0] older_hits;
    logic any_hard;
    result = '0;
    result.valid = valid && !init_busy_i;
    stale_banks = '0;
    if (fly_valid && seen.active) begin
      stale_banks |= post.key.action ? NumBanks'(1) : fly_addr.banks;
    end
    if (seen.fence) begin
      stale_banks |= post.key.action ? NumBanks'(1) : fence_addr_q.banks;
    end
    result.addr = post;
    if (!post.key.action) begin
      result.addr.banks = post.banks & ~stale_banks;
    end
    result.stale = post.key.action ? stale_banks[0] : (result.addr.banks == '0);

    // Match the table on the banks of the listed entries, merged ahead of the stale mask
    hard_banks   = '0;
    for (int i = 0; i < NumEntries; i++) begin
      result.hard_hit[i] = hard_valid_q[i] && seen.hard[i] &&
          (result.addr.key.action || (hard_q[i].banks & result.addr.banks) != '0);
      result.merge_hit[i] = valid_q[i] && entry_q[i].key == result.addr.key;
      if (hard_valid_q[i] && seen.hard[i]) begin
        hard_banks |= hard_q[i].banks;
      end
    end
    any_hard = post.key.action ? hard_banks != '0 : (hard_banks & result.addr.banks) != '0;
    if (!result.valid || result.stale) begin
      result.hard_hit  = '0;
      result.merge_hit = '0;
      any_hard         = 1'b0;
    end

    // The oldest repaired entry that the post names decides, as the table is searched in order
    older_hits = '0;
    for (int i = 1; i < NumEntries; i++) begin
      older_hits[i] = older_hits[i-1] | result.hard_hit[i-1];
    end
    result.hard_hit = result.hard_hit & ~older_hits;
    if (any_hard) begin
      result.merge_hit = '0;
    end
    result.needs_entry = result.valid && !result.stale && !any_hard && result.merge_hit == '0;
    return result;
  endfunction

  // Function bodies read module state, so the calls sit in a process that is sensitive to it
  always_comb begin
    bucket_seen = forward(bucket_ahead_q);
    action_seen = forward(action_ahead_q);
    bucket_dec  = classify(bucket_in_q.valid, bucket_post, bucket_seen);
    action_dec  = classify(action_in_q.valid, action_post, action_seen);
  end

  // Take free entries, the bucket post first
  logic       room_one;
  logic       room_two;
  logic       bucket_push;
  logic       action_push;
  logic [1:0] drops;

  assign room_one = count_q != CountW'(NumEntries);
  assign room_two = count_q < CountW'(NumEntries - 1);
  assign bucket_push = bucket_dec.needs_entry && room_one;
  assign action_push = action_dec.needs_entry && (bucket_push ? room_two : room_one);
  assign drops = 2'(bucket_dec.needs_entry && !bucket_push) +
      2'(action_dec.needs_entry && !action_push);

  // Update the queue
  logic [EntryIdxW-1:0] action_slot;

  assign action_slot = bucket_push ? tail_q + 1'b1 : tail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (pop_i) begin
        valid_q[head_q] <= 1'b0;
        head_q          <= head_q + 1'b1;
      end
      if (bucket_push) begin
        valid_q[tail_q] <= 1'b1;
      end
      if (action_push) begin
        valid_q[action_slot] <= 1'b1;
      end
      tail_q  <= tail_q + EntryIdxW'(bucket_push) + EntryIdxW'(action_push);
      count_q <= count_q + CountW'(bucket_push) + CountW'(action_push) - CountW'(pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < NumEntries; i++) begin
      if (bucket_dec.merge_hit[i]) begin
        entry_q[i].banks <= entry_q[i].banks | bucket_dec.addr.banks;
      end
    end
    if (bucket_push) begin
      entry_q[tail_q] <= bucket_dec.addr;
    end
    if (action_push) begin
      entry_q[action_slot] <= action_dec.addr;
    end
  end

  assign head_valid_o   = valid_q[head_q];
  assign head_action_o  = head_addr.key.action;
  assign head_index_o   = head_addr.key.index;
  assign active_banks_o = active_addr_q.banks;

  // Follow the fix in flight
  // An item that entered S1 before a write of the fix posts PostDistance cycles after its S1,
  // and its post is classified one cycle later, so the fence drops posts of the address for
  // PostDistance cycles after each write.
  localparam logic [FenceW-1:0] FenceLoad = FenceW'(PostDistance);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      fence_q  <= '0;
      popped_q <= 1'b0;
      fenced_q <= 1'b0;
    end else begin
      popped_q <= pop_i;
      fenced_q <= fix_write_i;
      if (pop_i) begin
        active_q <= 1'b1;
      end else if (fix_done_i) begin
        active_q <= 1'b0;
      end
      if (fix_write_i) begin
        fence_q <= FenceLoad;
      end else if (fence_q != '0) begin
        fence_q <= fence_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop_i) begin
      active_addr_q <= head_addr;
      if (bucket_dec.merge_hit[head_q]) begin
        active_addr_q.banks <= head_addr.banks | bucket_dec.addr.banks;
      end
    end
    if (fix_write_i) begin
      fence_addr_q <= active_addr_q;
    end
  end

  // Record repaired addresses and report the first repeat of each
  fix_addr_t                  done_addr;
  logic                       done_wrote;
  logic                       hard_add;
  logic      [ EntryIdxW-1:0] hard_slot;
  logic      [NumEntries-1:0] hard_mark;

  assign done_wrote = fix_done_i && (fix_written_i != '0 || fix_action_written_i);

  always_comb begin
    done_addr = active_addr_q;
    if (!active_addr_q.key.action) begin
      done_addr.banks = fix_written_i;
    end
  end


  // Delay the end of the pass to the cycle in which the post of its last scrub read is classified.
  // The scrubber reports the wrap a cycle after that read's S1, so PostDistance - 1 more cycles
  // bring it level with the post, which still meets the old table.
  logic [PostDistance-2:0] wrap_q;
  logic                    pass_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wrap_q <= '0;
    end else begin
      wrap_q <= {wrap_q[PostDistance-3:0], scrub_wrap_i};
    end
  end

  assign pass_end  = wrap_q[PostDistance-2];

  // The table is cleared at the end of the pass, and an entry added in that cycle goes first
  assign hard_add  = done_wrote && (pass_end || hard_count_q != CountW'(NumEntries));
  assign hard_slot = pass_end ? '0 : EntryIdxW'(hard_count_q);
  assign hard_mark = (bucket_dec.hard_hit | action_dec.hard_hit) & ~hard_reported_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hard_count_q    <= '0;
      hard_valid_q    <= '0;
      hard_reported_q <= '0;
      hard_added_q    <= '0;
    end else begin
      hard_added_q <= '0;
      if (hard_add) begin
        hard_added_q[hard_slot] <= 1'b1;
      end
      if (pass_end) begin
        hard_valid_q <= '0;
      end
      if (hard_add) begin
        hard_valid_q[hard_slot] <= 1'b1;
      end
      if (pass_end) begin
        hard_count_q    <= CountW'(hard_add);
        hard_reported_q <= '0;
      end else begin
        hard_count_q    <= hard_count_q + CountW'(hard_add);
        hard_reported_q <= hard_reported_q | hard_mark;
      end
      if (hard_add) begin
        hard_reported_q[hard_slot] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (hard_add) begin
      hard_q[hard_slot] <= done_addr;
    end
  end

  // Queue the hard errors, one place per table entry, since a lookup can report two in one cycle
  logic                      bucket_event;
  logic                      action_event;
  fix_addr_t                 event_q       [EventDepth];
  logic      [EventIdxW-1:0] event_rd_q;
  logic      [EventIdxW-1:0] event_wr_q;
  logic      [  EventIdxW:0] event_count_q;
  logic                      event_pop;

  assign bucket_event = (bucket_dec.hard_hit & ~hard_reported_q) != '0;
  assign action_event = (action_dec.hard_hit & ~hard_reported_q) != '0;
  assign event_pop    = event_count_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_rd_q    <= '0;
      event_wr_q    <= '0;
      event_count_q <= '0;
    end else begin
      event_rd_q <= event_rd_q + EventIdxW'(event_pop);
      event_wr_q <= event_wr_q + EventIdxW'(bucket_event) + EventIdxW'(action_event);
      event_count_q <= event_count_q + (EventIdxW + 1)'(bucket_event) +
          (EventIdxW + 1)'(action_event) - (EventIdxW + 1)'(event_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (bucket_event) begin
      event_q[event_wr_q] <= bucket_dec.addr;
    end
    if (action_event) begin
      event_q[event_wr_q+EventIdxW'(bucket_event)] <= action_dec.addr;
    end
  end

  // Register the outputs
  fix_addr_t emit_addr;

  assign emit_addr = event_q[event_rd_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hard_event_q <= '0;
      drop_q       <= '0;
    end else begin
      hard_event_q.valid     <= event_pop;
      hard_event_q.is_action <= emit_addr.key.action;
      hard_event_q.bank_mask <= emit_addr.key.action ? '0 : emit_addr.banks;
      hard_event_q.index     <= emit_addr.key.index;
      drop_q                 <= drops;
    end
  end

  assign hard_event_o = hard_event_q;
  assign fix_drop_o   = drop_q;

  // Assertions
`ifndef SYNTHESIS
  logic [NumEntries-1:0] same_pairs;
  logic [NumEntries-1:0] same_hard;
  logic [NumEntries-1:0] hard_seen_wrong;

  // Check the forwarded compares against the registered table
  always_comb begin
    for (int i = 0; i < NumEntries; i++) begin
      hard_seen_wrong[i] = hard_valid_q[i] &&
          (bucket_in_q.valid && bucket_seen.hard[i] != (hard_q[i].key == bucket_post.key) ||
           action_in_q.valid && action_seen.hard[i] != (hard_q[i].key == action_post.key));
    end
  end

  always_comb begin
    same_pairs = '0;
    same_hard  = '0;
    for (int i = 0; i < NumEntries; i++) begin
      for (int j = i + 1; j < NumEntries; j++) begin
        if (valid_q[i] && valid_q[j] && entry_q[i].key == entry_q[j].key) begin
          same_pairs[i] = 1'b1;
        end
        if (hard_valid_q[i] && hard_valid_q[j] && hard_q[i].key == hard_q[j].key &&
            (hard_q[i].key.action || (hard_q[i].banks & hard_q[j].banks) != '0)) begin
          same_hard[i] = 1'b1;
        end
      end
    end
  end
`endif

  `FA_ASSERT(NoDuplicateEntries, same_pairs == '0, clk_i, rst_ni)
  `FA_ASSERT(RepairedBanksDisjoint, same_hard == '0, clk_i, rst_ni)
  `FA_ASSERT(HardValidMatchesCount, $countones(hard_valid_q)
             == int'(hard_count_q) && (hard_valid_q & (hard_valid_q + 1'b1)) == '0, clk_i, rst_ni)
  `FA_ASSERT(HardTableBounded, hard_count_q <= CountW'(NumEntries), clk_i, rst_ni)
  `FA_ASSERT(NoEventOverflow, event_count_q <= (EventIdxW + 1)'(EventDepth), clk_i, rst_ni)
  `FA_ASSERT(CountMatchesValid, $countones(valid_q) == int'(count_q), clk_i, rst_ni)
  `FA_ASSERT(NoOverflow, count_q <= CountW'(NumEntries), clk_i, rst_ni)
  `FA_ASSERT(PopOnlyHead, pop_i |-> head_valid_o && !active_q, clk_i, rst_ni)
  `FA_ASSERT(EntryNamesWork, head_valid_o |-> head_action_o || head_addr.banks != '0, clk_i, rst_ni)
  `FA_ASSERT(WriteWithinFix, fix_write_i |-> active_q, clk_i, rst_ni)
  `FA_ASSERT(DoneWithinFix, fix_done_i |-> active_q, clk_i, rst_ni)
  `FA_ASSERT(
      WrittenWithinMask,
      fix_done_i && !active_addr_q.key.action |-> (fix_written_i & ~active_addr_q.banks) == '0 && !fix_action_written_i,
      clk_i, rst_ni)
  `FA_ASSERT(ActionWrittenAlone, fix_done_i && active_addr_q.key.action |-> fix_written_i == '0,
             clk_i, rst_ni)
  `FA_ASSERT(OneFenceAtATime, fix_write_i && fence_q != '0 |-> fence_addr_q == active_addr_q,
             clk_i, rst_ni)
  `FA_ASSERT(OneHardHitPerPost, $onehot0(bucket_dec.hard_hit) && $onehot0(action_dec.hard_hit),
             clk_i, rst_ni)
  `FA_ASSERT(OneMergePerPost, $onehot0(bucket_dec.merge_hit) && $onehot0(action_dec.merge_hit),
             clk_i, rst_ni)
  `FA_ASSERT(NoActionMerge, action_dec.merge_hit == '0 || !action_push, clk_i, rst_ni)
  `FA_ASSERT(NoPostsDuringInit, init_busy_i |-> !bucket_push && !action_push && hard_mark == '0,
             clk_i, rst_ni)
  `FA_ASSERT(EmptyDuringInit, init_busy_i |-> count_q == '0 && !active_q, clk_i, rst_ni)
  `FA_ASSERT(
      FlyForwarded,
      fly_valid |-> (!bucket_in_q.valid || bucket_seen.active == (fly_addr.key == bucket_post.key)) && (!action_in_q.valid || action_seen.active == (fly_addr.key == action_post.key)),
      clk_i, rst_ni)
  `FA_ASSERT(
      FenceForwarded,
      fence_q != '0 |-> (!bucket_in_q.valid || bucket_seen.fence == (fence_addr_q.key == bucket_post.key)) && (!action_in_q.valid || action_seen.fence == (fence_addr_q.key == action_post.key)),
      clk_i, rst_ni)
  `FA_ASSERT(FenceClosedUnseen, fence_q == '0 |-> !bucket_seen.fence && !action_seen.fence, clk_i,
             rst_ni)
  `FA_ASSERT(HardForwarded, hard_seen_wrong == '0, clk_i, rst_ni)
  `FA_ASSERT_KNOWN(HeadValidKnown, head_valid_o, clk_i, rst_ni)
  `FA_ASSERT_KNOWN(HardEventKnown, hard_event_o.valid, clk_i, rst_ni)
  `FA_ASSERT_KNOWN(DropKnown, fix_drop_o, clk_i, rst_ni)
  `FA_COVER(BucketQueued, bucket_push, clk_i, rst_ni)
  `FA_COVER(ActionQueued, action_push, clk_i, rst_ni)
  `FA_COVER(BothQueued, bucket_push && action_push, clk_i, rst_ni)
  `FA_COVER(BanksMerged, bucket_dec.merge_hit != '0, clk_i, rst_ni)
  `FA_COVER(ActionDuplicate, action_dec.merge_hit != '0, clk_i, rst_ni)
  `FA_COVER(
      StaleAfterFix,
      (bucket_dec.valid && bucket_dec.stale || action_dec.valid && action_dec.stale) && !fly_valid,
      clk_i, rst_ni)
  `FA_COVER(PostDropped, drops != '0, clk_i, rst_ni)
  `FA_COVER(TwoPostsDropped, drops == 2'd2, clk_i, rst_ni)
  `FA_COVER(HardError, hard_mark != '0, clk_i, rst_ni)
  `FA_COVER(HardFiltered, ((bucket_dec.hard_hit | action_dec.hard_hit) & hard_reported_q) != '0,
            clk_i, rst_ni)
  `FA_COVER(HardTableFull, done_wrote && !hard_add, clk_i, rst_ni)
  `FA_COVER(HardTableCleared, pass_end && hard_count_q != '0, clk_i, rst_ni)
  `FA_COVER(TwoHardErrors, bucket_event && action_event, clk_i, rst_ni)
  `FA_COVER(
      MeetsTakenHead,
      popped_q && (bucket_in_q.valid && bucket_seen.active || action_in_q.valid && action_seen.active),
      clk_i, rst_ni)
  `FA_COVER(
      MeetsNewFence,
      fenced_q && (bucket_in_q.valid && bucket_seen.fence || action_in_q.valid && action_seen.fence),
      clk_i, rst_ni)
  `FA_COVER(
      MeetsNewHardEntry,
      bucket_in_q.valid && (hard_added_q & bucket_seen.hard) != '0 || action_in_q.valid && (hard_added_q & action_seen.hard) != '0,
      clk_i, rst_ni)

endmodule
