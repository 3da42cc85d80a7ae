// Rule directory and copy lists

`include "fa_assert.svh"

module fa_rule_dir
  import fa_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Initialization
    input  logic                          init_we_i,
    input  logic          [    RuleW-1:0] init_addr_i,
    // Requests
    input  logic                          req_valid_i,
    output logic                          req_ready_o,
    input  fa_dir_op_e                    req_op_i,
    input  logic          [    RuleW-1:0] req_rule_i,
    input  fa_dir_entry_t                 req_entry_i,
    input  logic                          req_flip_i,
    input  fa_link_t                      req_link_i,
    input  fa_copy_addr_t                 req_addr_i,
    input  logic          [SlotAddrW-1:0] req_from_i,
    output logic                          done_o,
    output fa_dir_entry_t                 entry_o,
    output logic                          entry_ok_o,
    output fa_link_t                      link_o,
    output logic                          link_ok_o,
    // Copy walk
    output logic                          walk_valid_o,
    output fa_copy_addr_t                 walk_addr_o
);

  localparam logic [CopyCountW-1:0] CopiesMax = '1;
  localparam int unsigned TcamLinkW = LinkW - 1;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_DIR_READ,
    ST_DIR_CAPTURE,
    ST_DISPATCH,
    ST_DIR_WRITE,
    ST_PREPEND,
    ST_MOVE,
    ST_NEIGHBOUR_READ,
    ST_NEIGHBOUR_CAPTURE,
    ST_NEIGHBOUR_WRITE,
    ST_LINK_READ,
    ST_LINK_CAPTURE,
    ST_LINK_WRITE,
    ST_DONE
  } state_e;

  // Field of a neighbour link that is pointed at the new place
  typedef enum logic {
    PATCH_PREV,
    PATCH_NEXT
  } patch_e;

  state_e                         state_q;
  fa_dir_op_e                     op_q;
  logic          [     RuleW-1:0] rule_q;
  fa_copy_addr_t                  addr_q;
  logic          [ SlotAddrW-1:0] from_q;
  fa_dir_entry_t                  entry_q;
  fa_link_t                       link_q;
  logic                           link_ok_q;
  fa_link_t                       moved_link_q;
  fa_link_t                       neighbour_link_q;
  logic          [ SlotAddrW-1:0] neighbour_addr_q;
  patch_e                         patch_q;
  logic                           walk_valid_q;
  fa_copy_addr_t                  walk_addr_q;
  logic          [CopyCountW-1:0] walk_left_q;
  logic          [ TcamLinkW-1:0] tcam_link_q      [NumTcamEntries];

  logic                           req_accept;
  logic                           entry_ok;
  logic                           list_linked;
  logic                           bank_list;
  logic                           move_is_head;
  logic                           moved_link_ok;
  logic                           neighbour_ok;
  fa_dir_entry_t                  prepended_entry;
  fa_dir_entry_t                  moved_entry;
  fa_link_t                       read_link;
  fa_link_t                       new_link;
  fa_link_t                       patched_link;
  fa_link_t                       tcam_link;
  fa_link_t                       step_link;
  logic                           step_link_ok;
  logic          [  TcamIdxW-1:0] tcam_index;
  fa_copy_addr_t                  step_addr;

  // Directory RAM signals
  logic                           dir_req;
  logic                           dir_we;
  logic          [     RuleW-1:0] dir_addr;
  fa_dir_entry_t                  dir_wdata;
  logic          [ DirEntryW-1:0] dir_rdata;

  // Link RAM signals
  logic                           link_req;
  logic                           link_we;
  logic          [ SlotAddrW-1:0] link_addr;
  fa_link_t                       link_wdata;
  logic          [     LinkW-1:0] link_rdata;

  assign req_ready_o   = (state_q == ST_IDLE) && !init_we_i;
  assign req_accept    = req_valid_i && req_ready_o;

  // Check the held entry and links
  assign entry_ok      = dir_parity_ok(entry_q);
  assign moved_link_ok = link_parity_ok(moved_link_q);
  assign neighbour_ok  = link_parity_ok(neighbour_link_q);
  assign read_link     = fa_link_t'(link_rdata);

  // Entries after a prepend and a move
  assign list_linked   = entry_q.copies != '0;
  assign bank_list     = entry_q.used && list_linked && !entry_q.head.is_tcam;

  always_comb begin
    prepended_entry        = entry_q;
    prepended_entry.head   = addr_q;
    prepended_entry.copies = entry_q.copies + 1'b1;
    prepended_entry        = dir_with_parity(prepended_entry, 1'b0);
  end

  assign move_is_head = bank_list && (entry_q.head.addr == from_q);

  always_comb begin
    moved_entry      = entry_q;
    moved_entry.head = addr_q;
    moved_entry      = dir_with_parity(moved_entry, 1'b0);
  end

  // Link of a new head copy
  always_comb begin
    new_link            = '0;
    new_link.next_valid = list_linked && (entry_q.head.is_tcam == addr_q.is_tcam);
    new_link.next       = entry_q.head.addr;
    new_link            = link_with_parity(new_link, 1'b0);
  end

  // Neighbour link pointed at the new place
  always_comb begin
    patched_link = neighbour_link_q;
    if (patch_q == PATCH_NEXT) begin
      patched_link.next_valid = 1'b1;
      patched_link.next       = addr_q.addr;
    end else begin
      patched_link.prev_valid = 1'b1;
      patched_link.prev       = addr_q.addr;
    end
    patched_link = link_with_parity(patched_link, 1'b0);
  end

  // TCAM links are flops without parity
  // Read the link of the walk's copy, or the one a raw read names
  assign step_addr = (op_q == DIR_OP_NEXT) ? walk_addr_q : addr_q;
  assign tcam_index = step_addr.addr[TcamIdxW-1:0];
  assign tcam_link = fa_link_t'({1'b0, tcam_link_q[tcam_index]});

  assign step_link = step_addr.is_tcam ? tcam_link : read_link;
  assign step_link_ok = step_addr.is_tcam || link_parity_ok(read_link);

  // Control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= ST_IDLE;
      op_q             <= DIR_OP_READ;
      rule_q           <= '0;
      addr_q           <= '0;
      from_q           <= '0;
      patch_q          <= PATCH_PREV;
      neighbour_addr_q <= '0;
      walk_valid_q     <= 1'b0;
      walk_addr_q      <= '0;
      walk_left_q      <= '0;
    end else begin
      unique case (state_q)
        ST_IDLE: begin
          if (req_accept) begin
            op_q   <= req_op_i;
            rule_q <= req_rule_i;
            addr_q <= req_addr_i;
            from_q <= req_from_i;
            unique case (req_op_i)
              DIR_OP_WRITE: state_q <= ST_DIR_WRITE;
              DIR_OP_NEXT: state_q <= walk_valid_q ? ST_LINK_READ : ST_DONE;
              DIR_OP_LINK_READ: state_q <= ST_LINK_READ;
              DIR_OP_LINK_WRITE: state_q <= ST_LINK_WRITE;
              default: state_q <= ST_DIR_READ;
            endcase
          end
        end

        ST_DIR_READ:    state_q <= ST_DIR_CAPTURE;
        ST_DIR_CAPTURE: state_q <= ST_DISPATCH;

        ST_DISPATCH: begin
          unique case (op_q)
            DIR_OP_PREPEND: state_q <= entry_ok ? ST_PREPEND : ST_DONE;
            DIR_OP_MOVE:    state_q <= ST_MOVE;
            // A walk never starts from an entry that fails its parity
            DIR_OP_FIRST: begin
              walk_valid_q <= entry_q.used && list_linked && entry_ok;
              walk_addr_q  <= entry_q.head;
              walk_left_q  <= entry_q.copies;
              state_q      <= ST_DONE;
            end
            default:        state_q <= ST_DONE;
          endcase
        end

        ST_DIR_WRITE: state_q <= ST_DONE;

        // The old head of a bank list learns its new predecessor
        ST_PREPEND: begin
          if (!addr_q.is_tcam && list_linked && !entry_q.head.is_tcam) begin
            neighbour_addr_q <= entry_q.head.addr;
            patch_q          <= PATCH_PREV;
            state_q          <= ST_NEIGHBOUR_READ;
          end else begin
            state_q <= ST_DONE;
          end
        end

        // Carry the link to the new place, then fix the predecessor and the successor
        ST_MOVE: begin
          if (walk_valid_q && !walk_addr_q.is_tcam && (walk_addr_q.addr == from_q)) begin
            walk_addr_q <= addr_q;
          end
          if (bank_list && moved_link_ok && moved_link_q.prev_valid) begin
            neighbour_addr_q <= moved_link_q.prev;
            patch_q          <= PATCH_NEXT;
            state_q          <= ST_NEIGHBOUR_READ;
          end else if (bank_list && moved_link_ok && moved_link_q.next_valid) begin
            neighbour_addr_q <= moved_link_q.next;
            patch_q          <= PATCH_PREV;
            state_q          <= ST_NEIGHBOUR_READ;
          end else begin
            state_q <= ST_DONE;
          end
        end

        ST_NEIGHBOUR_READ:    state_q <= ST_NEIGHBOUR_CAPTURE;
        ST_NEIGHBOUR_CAPTURE: state_q <= ST_NEIGHBOUR_WRITE;

        ST_NEIGHBOUR_WRITE: begin
          if (op_q == DIR_OP_MOVE && patch_q == PATCH_NEXT && moved_link_q.next_valid) begin
            neighbour_addr_q <= moved_link_q.next;
            patch_q          <= PATCH_PREV;
            state_q          <= ST_NEIGHBOUR_READ;
          end else begin
            state_q <= ST_DONE;
          end
        end

        ST_LINK_READ: state_q <= ST_LINK_CAPTURE;

        // Step a walk to the next copy; a raw read only keeps the link
        ST_LINK_CAPTURE: begin
          if (op_q == DIR_OP_NEXT) begin
            walk_valid_q     <= step_link.next_valid && (walk_left_q != CopyCountW'(1));
            walk_addr_q.addr <= step_link.next;
            walk_left_q      <= walk_left_q - 1'b1;
          end
          state_q <= ST_DONE;
        end

        ST_LINK_WRITE: state_q <= ST_DONE;

        ST_DONE: state_q <= ST_IDLE;

        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // Data registers
  always_ff @(posedge clk_i) begin
    if (req_accept && req_op_i == DIR_OP_WRITE) begin
      entry_q <= dir_with_parity(req_entry_i, req_flip_i);
    end
    if (req_accept && req_op_i == DIR_OP_LINK_WRITE) begin
      link_q <= link_with_parity(req_link_i, req_flip_i);
    end
    if (state_q == ST_DIR_CAPTURE) begin
      entry_q      <= fa_dir_entry_t'(dir_rdata);
      moved_link_q <= read_link;
    end
    if (state_q == ST_NEIGHBOUR_CAPTURE) begin
      neighbour_link_q <= read_link;
    end
    if (state_q == ST_LINK_CAPTURE) begin
      link_q    <= step_link;
      link_ok_q <= step_link_ok;
    end
  end

  // TCAM copies never move, and their links carry no parity
  always_ff @(posedge clk_i) begin
    if (state_q == ST_PREPEND && addr_q.is_tcam) begin
      tcam_link_q[addr_q.addr[TcamIdxW-1:0]] <= new_link[TcamLinkW-1:0];
      if (list_linked && entry_q.head.is_tcam) begin
        tcam_link_q[entry_q.head.addr[TcamIdxW-1:0]] <= {
          tcam_link_q[entry_q.head.addr[TcamIdxW-1:0]][TcamLinkW-1:SlotAddrW+1], 1'b1, addr_q.addr
        };
      end
    end
    if (state_q == ST_LINK_WRITE && addr_q.is_tcam) begin
      tcam_link_q[addr_q.addr[TcamIdxW-1:0]] <= link_q[TcamLinkW-1:0];
    end
  end

  // Directory RAM port
  always_comb begin
    dir_req   = 1'b0;
    dir_we    = 1'b0;
    dir_addr  = rule_q;
    dir_wdata = entry_q;
    if (init_we_i) begin
      dir_req   = 1'b1;
      dir_we    = 1'b1;
      dir_addr  = init_addr_i;
      dir_wdata = '0;
    end else begin
      unique case (state_q)
        ST_DIR_READ: dir_req = 1'b1;
        ST_DIR_WRITE: begin
          dir_req = 1'b1;
          dir_we  = 1'b1;
        end
        ST_PREPEND: begin
          dir_req   = 1'b1;
          dir_we    = 1'b1;
          dir_wdata = prepended_entry;
        end
        ST_MOVE: begin
          dir_req   = move_is_head && entry_ok && moved_link_ok;
          dir_we    = move_is_head && entry_ok && moved_link_ok;
          dir_wdata = moved_entry;
        end
        default: ;
      endcase
    end
  end

  fa_ram_sp #(
      .Depth(NumRules),
      .Width(DirEntryW)
  ) u_dir_ram (
      .clk_i  (clk_i),
      .req_i  (dir_req),
      .we_i   (dir_we),
      .addr_i (dir_addr),
      .wdata_i(dir_wdata),
      .rdata_o(dir_rdata)
  );

  // Link RAM port, indexed by slot address
  // A failing moved link is copied bit for bit and followed no further, so the neighbours and the
  // head keep naming the old place.
  always_comb begin
    link_req   = 1'b0;
    link_we    = 1'b0;
    link_addr  = neighbour_addr_q;
    link_wdata = patched_link;
    unique case (state_q)
      ST_DIR_READ: begin
        link_req  = (op_q == DIR_OP_MOVE);
        link_addr = from_q;
      end
      ST_PREPEND: begin
        link_req   = !addr_q.is_tcam;
        link_we    = 1'b1;
        link_addr  = addr_q.addr;
        link_wdata = new_link;
      end
      ST_MOVE: begin
        link_req   = 1'b1;
        link_we    = 1'b1;
        link_addr  = addr_q.addr;
        link_wdata = moved_link_q;
      end
      ST_NEIGHBOUR_READ: link_req = 1'b1;
      ST_NEIGHBOUR_WRITE: begin
        link_req = neighbour_ok;
        link_we  = 1'b1;
      end
      ST_LINK_READ: begin
        link_req  = !step_addr.is_tcam;
        link_addr = step_addr.addr;
      end
      ST_LINK_WRITE: begin
        link_req   = !addr_q.is_tcam;
        link_we    = 1'b1;
        link_addr  = addr_q.addr;
        link_wdata = link_q;
      end
      default: ;
    endcase
  end

  fa_ram_sp #(
      .Depth(NumRules),
      .Width(LinkW)
  ) u_link_ram (
      .clk_i  (clk_i),
      .req_i  (link_req),
      .we_i   (link_we),
      .addr_i (link_addr),
      .wdata_i(link_wdata),
      .rdata_o(link_rdata)
  );

  // Outputs
  assign done_o       = (state_q == ST_DONE);
  assign entry_o      = entry_q;
  assign entry_ok_o   = entry_ok;
  assign link_o       = link_q;
  assign link_ok_o    = link_ok_q;
  assign walk_valid_o = walk_valid_q;
  assign walk_addr_o  = walk_addr_q;

  // Requests
  `FA_ASSERT(RequestHeldA, req_valid_i && !req_ready_o && !init_we_i |=> req_valid_i && $stable
                           (req_op_i) && $stable(req_rule_i), clk_i, rst_ni)
  `FA_ASSERT(InitOnlyWhenIdleA, init_we_i |-> (state_q == ST_IDLE), clk_i, rst_ni)
  `FA_ASSERT(MoveIsBankA, req_accept && req_op_i == DIR_OP_MOVE |-> !req_addr_i.is_tcam, clk_i,
             rst_ni)
  `FA_ASSERT(DonePulseA, done_o |=> !done_o, clk_i, rst_ni)

  // Enable the directory RAM only for the steps that use it, to avoid stray reads
  `FA_ASSERT(
      DirAccessOnlyWhenUsedA,
      dir_req |-> init_we_i || state_q inside {ST_DIR_READ, ST_DIR_WRITE, ST_PREPEND, ST_MOVE},
      clk_i, rst_ni)

  // Failing words are never given fresh parity
  `FA_ASSERT(NoPrependOverBadEntryA, dir_we && state_q == ST_PREPEND |-> entry_ok, clk_i, rst_ni)
  `FA_ASSERT(NoMoveOverBadEntryA, dir_we && state_q == ST_MOVE |-> entry_ok, clk_i, rst_ni)
  `FA_ASSERT(NoListChangeOnBadMoveA,
             state_q == ST_MOVE && !moved_link_ok |-> !dir_req && link_addr == addr_q.addr, clk_i,
             rst_ni)
  `FA_ASSERT(MovedLinkAsReadA, state_q == ST_MOVE |-> link_wdata == moved_link_q, clk_i, rst_ni)
  `FA_ASSERT(NoFollowAfterBadMoveA, state_q == ST_MOVE && !moved_link_ok |=> state_q == ST_DONE,
             clk_i, rst_ni)
  `FA_ASSERT(NoPatchOverBadLinkA,
             link_req && link_we && state_q == ST_NEIGHBOUR_WRITE |-> neighbour_ok, clk_i, rst_ni)
  `FA_ASSERT(NoFollowBadLinkA,
             state_q == ST_NEIGHBOUR_READ && op_q == DIR_OP_MOVE |-> moved_link_ok, clk_i, rst_ni)

  // Lists stay within their kind and count
  `FA_ASSERT(CopiesNoWrapA, state_q == ST_PREPEND |-> entry_q.copies != CopiesMax, clk_i, rst_ni)
  `FA_ASSERT(ListOneKindA,
             state_q == ST_PREPEND && list_linked |-> entry_q.head.is_tcam == addr_q.is_tcam,
             clk_i, rst_ni)
  `FA_ASSERT(
      MoveNotOntoNeighbourA,
      state_q == ST_MOVE && bank_list && moved_link_ok |-> !(moved_link_q.prev_valid && moved_link_q.prev == addr_q.addr) && !(moved_link_q.next_valid && moved_link_q.next == addr_q.addr),
      clk_i, rst_ni)

  // Walk is bounded by the copy count
  `FA_ASSERT(NoWalkFromBadEntryA,
             state_q == ST_DISPATCH && op_q == DIR_OP_FIRST && !entry_ok |=> !walk_valid_q, clk_i,
             rst_ni)
  `FA_ASSERT(WalkBoundedA, walk_valid_q |-> walk_left_q != '0, clk_i, rst_ni)
  `FA_ASSERT(WalkStepsDownA,
             state_q == ST_LINK_CAPTURE && op_q == DIR_OP_NEXT |=> walk_left_q == $past
             (walk_left_q) - 1'b1, clk_i, rst_ni)
  `FA_ASSERT_KNOWN(ControlKnownA, {req_ready_o, done_o, walk_valid_o}, clk_i, rst_ni)
  `FA_ASSERT_KNOWN(WalkAddrKnownA, walk_valid_o ? walk_addr_o : '0, clk_i, rst_ni)
  `FA_ASSERT_KNOWN(RequestKnownA, {req_valid_i, init_we_i}, clk_i, rst_ni)
  `FA_COVER(
      WalkEndsAtCountC,
      state_q == ST_LINK_CAPTURE && op_q == DIR_OP_NEXT && step_link.next_valid && walk_left_q == CopyCountW'(1),
      clk_i, rst_ni)
  `FA_COVER(WalkEndsAtLinkC,
            state_q == ST_LINK_CAPTURE && op_q == DIR_OP_NEXT && !step_link.next_valid, clk_i,
            rst_ni)
  `FA_COVER(MoveOverBadLinkC, state_q == ST_MOVE && !moved_link_ok, clk_i, rst_ni)
  `FA_COVER(MoveOverBadEntryC, state_q == ST_MOVE && move_is_head && !entry_ok, clk_i, rst_ni)

endmodule
