// Rule directory and copy lists

`include "fa_assert.svh"

module fa_rule_dir
  import fa_pkg::*;
#(
    localparam int unsigned WalkPassW = 16
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Initialization
    input  logic                           init_we_i,
    input  logic           [    RuleW-1:0] init_addr_i,
    // Requests
    input  logic                           req_valid_i,
    output logic                           req_ready_o,
    input  fa_dir_op_e                     req_op_i,
    input  logic           [    RuleW-1:0] req_rule_i,
    input  fa_dir_entry_t                  req_entry_i,
    input  fa_link_t                       req_link_i,
    input  logic                           req_raw_i,
    input  logic           [DirCheckW-1:0] req_check_i,
    input  fa_copy_addr_t                  req_addr_i,
    input  logic           [SlotAddrW-1:0] req_from_i,
    output logic                           done_o,
    output fa_dir_entry_t                  entry_o,
    output fa_ecc_status_e                 entry_status_o,
    output fa_dir_word_t                   entry_word_o,
    output fa_link_t                       link_o,
    output fa_ecc_status_e                 link_status_o,
    output fa_link_word_t                  link_word_o,
    // Copy walk
    output logic                           walk_valid_o,
    output fa_copy_addr_t                  walk_addr_o,
    // Directory and link walk
    input  logic                           walk_grant_i,
    output logic                           walk_done_o,
    output fa_ecc_event_t                  walk_cor_event_o,
    output fa_ecc_event_t                  walk_unc_event_o,
    output logic           [    RuleW-1:0] walk_next_o,
    output logic           [WalkPassW-1:0] walk_passes_o
);

  localparam logic [CopyCountW-1:0] CopiesMax = '1;
  localparam logic [RuleW-1:0] WalkLast = RuleW'(NumRules - 1);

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
    ST_REPAIR,
    ST_DONE
  } state_e;

  // Field of a neighbour link that is pointed at the new place
  typedef enum logic {
    PATCH_PREV,
    PATCH_NEXT
  } patch_e;

  state_e                          state_q;
  fa_dir_op_e                      op_q;
  logic                            raw_q;
  logic                            sweep_q;
  logic           [     RuleW-1:0] rule_q;
  fa_copy_addr_t                   addr_q;
  logic           [ SlotAddrW-1:0] from_q;
  fa_dir_entry_t                   entry_q;
  fa_dir_word_t                    entry_word_q;
  fa_ecc_status_e                  entry_status_q;
  fa_link_t                        link_q;
  fa_link_word_t                   link_word_q;
  fa_ecc_status_e                  link_status_q;
  fa_link_t                        moved_link_q;
  fa_link_word_t                   moved_word_q;
  fa_ecc_status_e                  moved_status_q;
  fa_link_t                        neighbour_link_q;
  fa_ecc_status_e                  neighbour_status_q;
  logic           [ SlotAddrW-1:0] neighbour_addr_q;
  patch_e                          patch_q;
  logic                            walk_valid_q;
  fa_copy_addr_t                   walk_addr_q;
  logic           [CopyCountW-1:0] walk_left_q;
  fa_link_t                        tcam_link_q        [NumTcamEntries];
  logic           [     RuleW-1:0] sweep_next_q;
  logic           [ WalkPassW-1:0] sweep_passes_q;

  logic                            req_accept;
  logic                            sweep_start;
  logic                            entry_ok;
  logic                            moved_link_ok;
  logic                            neighbour_ok;
  logic                            points_back;
  logic                            neighbour_write;
  logic                            list_linked;
  logic                            bank_list;
  logic                            move_is_head;
  fa_dir_entry_t                   prepended_entry;
  fa_dir_entry_t                   moved_entry;
  fa_link_t                        new_link;
  fa_link_t                        patched_link;
  fa_link_t                        tcam_link;
  fa_link_t                        step_link;
  fa_link_word_t                   step_word;
  fa_ecc_status_e                  step_status;
  logic           [  TcamIdxW-1:0] tcam_index;
  fa_copy_addr_t                   step_addr;
  logic                            entry_fixed;
  logic                            link_fixed;
  logic                            entry_lost;
  logic                            link_lost;

  // Directory RAM signals
  logic                            dir_req;
  logic                            dir_we;
  logic           [     RuleW-1:0] dir_addr;
  fa_dir_entry_t                   dir_wentry;
  logic                            dir_keep;
  logic           [ DirCheckW-1:0] dir_keep_check;
  fa_dir_word_t                    dir_wdata;
  fa_dir_word_t                    dir_rdata;
  fa_dir_entry_t                   dir_read_entry;
  fa_ecc_status_e                  dir_read_status;

  // Link RAM signals
  logic                            link_req;
  logic                            link_we;
  logic           [ SlotAddrW-1:0] link_addr;
  fa_link_t                        link_wlink;
  logic                            link_keep;
  logic           [LinkCheckW-1:0] link_keep_check;
  fa_link_word_t                   link_wdata;
  fa_link_word_t                   link_rdata;
  fa_link_t                        link_read_link;
  fa_ecc_status_e                  link_read_status;

  assign req_ready_o = (state_q == ST_IDLE) && !init_we_i;
  assign req_accept  = req_valid_i && req_ready_o;
  assign sweep_start = walk_grant_i && (state_q == ST_IDLE) && !init_we_i && !req_valid_i;

  // Decode every word read
  fa_secded_dec #(
      .DataW (DirDataW),
      .CheckW(DirCheckW)
  ) u_dir_dec (
      .data_i  (dir_rdata.entry),
      .check_i (dir_rdata.ecc),
      .data_o  (dir_read_entry),
      .status_o(dir_read_status)
  );

  fa_secded_dec #(
      .DataW (LinkDataW),
      .CheckW(LinkCheckW)
  ) u_link_dec (
      .data_i  (link_rdata.link),
      .check_i (link_rdata.ecc),
      .data_o  (link_read_link),
      .status_o(link_read_status)
  );

  // Judge the held words
  assign entry_ok = entry_status_q != ECC_UNCORRECTABLE;
  assign moved_link_ok = moved_status_q != ECC_UNCORRECTABLE;
  assign neighbour_ok = neighbour_status_q != ECC_UNCORRECTABLE;

  // A neighbour of a moved copy is written only while its link still names the old place
  assign points_back = (patch_q == PATCH_NEXT) ?
      neighbour_link_q.next_valid && (neighbour_link_q.next == from_q) :
      neighbour_link_q.prev_valid && (neighbour_link_q.prev == from_q);
  assign neighbour_write = neighbour_ok && (op_q != DIR_OP_MOVE || points_back);

  // Entries after a prepend and a move
  assign list_linked = entry_q.copies != '0;
  assign bank_list = entry_q.used && list_linked && !entry_q.head.is_tcam;

  always_comb begin
    prepended_entry        = entry_q;
    prepended_entry.head   = addr_q;
    prepended_entry.copies = entry_q.copies + 1'b1;
  end

  assign move_is_head = bank_list && (entry_q.head.addr == from_q);

  always_comb begin
    moved_entry      = entry_q;
    moved_entry.head = addr_q;
  end

  // Link of a new head copy
  always_comb begin
    new_link            = '0;
    new_link.next_valid = list_linked && (entry_q.head.is_tcam == addr_q.is_tcam);
    new_link.next       = entry_q.head.addr;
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
  end

  // Read the link of the copy walk, or the one a raw read names
  assign step_addr  = (op_q == DIR_OP_NEXT) ? walk_addr_q : addr_q;
  assign tcam_index = step_addr.addr[TcamIdxW-1:0];
  assign tcam_link  = tcam_link_q[tcam_index];

  // TCAM links are flops without a code
  always_comb begin
    if (step_addr.is_tcam) begin
      step_link   = tcam_link;
      step_word   = '{ecc: '0, link: tcam_link};
      step_status = ECC_CLEAN;
    end else begin
      step_link   = link_read_link;
      step_word   = link_rdata;
      step_status = link_read_status;
    end
  end

  // Outcome of a walk step
  assign entry_fixed = entry_status_q == ECC_CORRECTED;
  assign link_fixed  = moved_status_q == ECC_CORRECTED;
  assign entry_lost  = entry_status_q == ECC_UNCORRECTABLE;
  assign link_lost   = moved_status_q == ECC_UNCORRECTABLE;

  // Control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= ST_IDLE;
      op_q             <= DIR_OP_READ;
      raw_q            <= 1'b0;
      sweep_q          <= 1'b0;
      rule_q           <= '0;
      addr_q           <= '0;
      from_q           <= '0;
      patch_q          <= PATCH_PREV;
      neighbour_addr_q <= '0;
      walk_valid_q     <= 1'b0;
      walk_addr_q      <= '0;
      walk_left_q      <= '0;
      sweep_next_q     <= '0;
      sweep_passes_q   <= '0;
    end else begin
      unique case (state_q)
        ST_IDLE: begin
          if (req_accept) begin
            op_q    <= req_op_i;
            raw_q   <= req_raw_i;
            sweep_q <= 1'b0;
            rule_q  <= req_rule_i;
            addr_q  <= req_addr_i;
            from_q  <= req_from_i;
            unique case (req_op_i)
              DIR_OP_WRITE: state_q <= ST_DIR_WRITE;
              DIR_OP_NEXT: state_q <= walk_valid_q ? ST_LINK_READ : ST_DONE;
              DIR_OP_LINK_READ: state_q <= ST_LINK_READ;
              DIR_OP_LINK_WRITE: state_q <= ST_LINK_WRITE;
              default: state_q <= ST_DIR_READ;
            endcase
          end else if (sweep_start) begin
            op_q    <= DIR_OP_READ;
            sweep_q <= 1'b1;
            rule_q  <= sweep_next_q;
            from_q  <= sweep_next_q;
            state_q <= ST_DIR_READ;
          end
        end

        ST_DIR_READ:    state_q <= ST_DIR_CAPTURE;
        ST_DIR_CAPTURE: state_q <= sweep_q ? ST_REPAIR : ST_DISPATCH;

        ST_DISPATCH: begin
          unique case (op_q)
            DIR_OP_PREPEND: state_q <= entry_ok ? ST_PREPEND : ST_DONE;
            DIR_OP_MOVE:    state_q <= ST_MOVE;
            // A copy walk never starts from an uncorrectable entry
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

        // Carry the link to the new place, then patch the predecessor and the successor
        // The neighbours are followed whatever the entry holds, since the check that they point
        // back keeps the patch inside the moved copy's own list.
        ST_MOVE: begin
          if (walk_valid_q && !walk_addr_q.is_tcam && (walk_addr_q.addr == from_q)) begin
            walk_addr_q <= addr_q;
          end
          if (moved_link_ok && moved_link_q.prev_valid) begin
            neighbour_addr_q <= moved_link_q.prev;
            patch_q          <= PATCH_NEXT;
            state_q          <= ST_NEIGHBOUR_READ;
          end else if (moved_link_ok && moved_link_q.next_valid) begin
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

        // Step a copy walk to the next copy; a raw read only keeps the link
        ST_LINK_CAPTURE: begin
          if (op_q == DIR_OP_NEXT) begin
            walk_valid_q     <= step_link.next_valid && (walk_left_q != CopyCountW'(1));
            walk_addr_q.addr <= step_link.next;
            walk_left_q      <= walk_left_q - 1'b1;
          end
          state_q <= ST_DONE;
        end

        ST_LINK_WRITE: state_q <= ST_DONE;

        // Write back what the walk corrected and move the walk on
        ST_REPAIR: begin
          sweep_next_q <= sweep_next_q + 1'b1;
          if (sweep_next_q == WalkLast) begin
            sweep_passes_q <= sweep_passes_q + 1'b1;
          end
          state_q <= ST_DONE;
        end

        ST_DONE: state_q <= ST_IDLE;

        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // Data registers
  always_ff @(posedge clk_i) begin
    if (req_accept && req_op_i == DIR_OP_WRITE) begin
      entry_q        <= req_entry_i;
      entry_word_q   <= '{ecc: req_check_i, entry: req_entry_i};
      entry_status_q <= ECC_CLEAN;
    end
    if (req_accept && req_op_i == DIR_OP_LINK_WRITE) begin
      link_q        <= req_link_i;
      link_word_q   <= '{ecc: req_check_i, link: req_link_i};
      link_status_q <= ECC_CLEAN;
    end
    if (state_q == ST_DIR_CAPTURE) begin
      entry_q        <= dir_read_entry;
      entry_word_q   <= dir_rdata;
      entry_status_q <= dir_read_status;
      moved_link_q   <= link_read_link;
      moved_word_q   <= link_rdata;
      moved_status_q <= link_read_status;
    end
    if (state_q == ST_NEIGHBOUR_CAPTURE) begin
      neighbour_link_q   <= link_read_link;
      neighbour_status_q <= link_read_status;
    end
    if (state_q == ST_LINK_CAPTURE) begin
      link_q        <= step_link;
      link_word_q   <= step_word;
      link_status_q <= step_status;
    end
  end

  // TCAM copies never move
  // The TCAM links have no reset and are cleared by the first 128 steps of the initialization.
  always_ff @(posedge clk_i) begin
    if (init_we_i && init_addr_i < RuleW'(NumTcamEntries)) begin
      tcam_link_q[init_addr_i[TcamIdxW-1:0]] <= '0;
    end
    if (state_q == ST_PREPEND && addr_q.is_tcam) begin
      tcam_link_q[addr_q.addr[TcamIdxW-1:0]] <= new_link;
      if (list_linked && entry_q.head.is_tcam) begin
        tcam_link_q[entry_q.head.addr[TcamIdxW-1:0]].prev_valid <= 1'b1;
        tcam_link_q[entry_q.head.addr[TcamIdxW-1:0]].prev       <= addr_q.addr;
      end
    end
    if (state_q == ST_LINK_WRITE && addr_q.is_tcam) begin
      tcam_link_q[addr_q.addr[TcamIdxW-1:0]] <= link_q;
    end
  end

  // Directory RAM port
  always_comb begin
    dir_req        = 1'b0;
    dir_we         = 1'b0;
    dir_addr       = rule_q;
    dir_wentry     = entry_q;
    dir_keep       = 1'b0;
    dir_keep_check = entry_word_q.ecc;
    if (init_we_i) begin
      dir_req    = 1'b1;
      dir_we     = 1'b1;
      dir_addr   = init_addr_i;
      dir_wentry = '0;
    end else begin
      unique case (state_q)
        ST_DIR_READ: dir_req = 1'b1;
        ST_DIR_WRITE: begin
          dir_req  = 1'b1;
          dir_we   = 1'b1;
          dir_keep = raw_q;
        end
        ST_PREPEND: begin
          dir_req    = 1'b1;
          dir_we     = 1'b1;
          dir_wentry = prepended_entry;
        end
        ST_MOVE: begin
          dir_req    = move_is_head && entry_ok && moved_link_ok;
          dir_we     = move_is_head && entry_ok && moved_link_ok;
          dir_wentry = moved_entry;
        end
        ST_REPAIR: begin
          dir_req = entry_fixed;
          dir_we  = entry_fixed;
        end
        default:     ;
      endcase
    end
  end

  // Encode every write, except a raw one
  assign dir_wdata.entry = dir_wentry;
  assign dir_wdata.ecc   = dir_keep ? dir_keep_check : ecc_check_dir(dir_wentry);

  fa_ram_sp #(
      .Depth(NumRules),
      .Width(DirWordW)
  ) u_dir_ram (
      .clk_i  (clk_i),
      .req_i  (dir_req),
      .we_i   (dir_we),
      .addr_i (dir_addr),
      .wdata_i(dir_wdata),
      .rdata_o(dir_rdata)
  );

  // Link RAM port, indexed by slot address
  // An uncorrectable moved link is copied with its stored check bits and followed no further, so
  // the neighbours and the head keep naming the old place.
  always_comb begin
    link_req        = 1'b0;
    link_we         = 1'b0;
    link_addr       = neighbour_addr_q;
    link_wlink      = patched_link;
    link_keep       = 1'b0;
    link_keep_check = moved_word_q.ecc;
    if (init_we_i) begin
      link_req   = 1'b1;
      link_we    = 1'b1;
      link_addr  = init_addr_i;
      link_wlink = '0;
    end else begin
      unique case (state_q)
        ST_DIR_READ: begin
          link_req  = (op_q == DIR_OP_MOVE) || sweep_q;
          link_addr = from_q;
        end
        ST_PREPEND: begin
          link_req   = !addr_q.is_tcam;
          link_we    = 1'b1;
          link_addr  = addr_q.addr;
          link_wlink = new_link;
        end
        ST_MOVE: begin
          link_req  = 1'b1;
          link_we   = 1'b1;
          link_addr = addr_q.addr;
          if (moved_link_ok) begin
            link_wlink = moved_link_q;
          end else begin
            link_wlink = moved_word_q.link;
            link_keep  = 1'b1;
          end
        end
        ST_NEIGHBOUR_READ: link_req = 1'b1;
        ST_NEIGHBOUR_WRITE: begin
          link_req = neighbour_write;
          link_we  = 1'b1;
        end
        ST_LINK_READ: begin
          link_req  = !step_addr.is_tcam;
          link_addr = step_addr.addr;
        end
        ST_LINK_WRITE: begin
          link_req        = !addr_q.is_tcam;
          link_we         = 1'b1;
          link_addr       = addr_q.addr;
          link_wlink      = link_q;
          link_keep       = raw_q;
          link_keep_check = link_word_q.ecc;
        end
        ST_REPAIR: begin
          link_req   = link_fixed;
          link_we    = link_fixed;
          link_addr  = from_q;
          link_wlink = moved_link_q;
        end
        default:           ;
      endcase
    end
  end

  assign link_wdata.link = link_wlink;
  assign link_wdata.ecc  = link_keep ? link_keep_check : ecc_check_link(link_wlink);

  fa_ram_sp #(
      .Depth(NumRules),
      .Width(LinkWordW)
  ) u_link_ram (
      .clk_i  (clk_i),
      .req_i  (link_req),
      .we_i   (link_we),
      .addr_i (link_addr),
      .wdata_i(link_wdata),
      .rdata_o(link_rdata)
  );

  // Walk events, the directory entry ahead of the link word
  always_comb begin
    walk_cor_event_o = '0;
    walk_unc_event_o = '0;
    if (state_q == ST_REPAIR) begin
      walk_cor_event_o.valid  = entry_fixed || link_fixed;
      walk_cor_event_o.more   = entry_fixed && link_fixed;
      walk_cor_event_o.source = entry_fixed ? ECC_SRC_DIRECTORY : ECC_SRC_LINK;
      walk_cor_event_o.addr   = from_q;
      walk_unc_event_o.valid  = entry_lost || link_lost;
      walk_unc_event_o.more   = entry_lost && link_lost;
      walk_unc_event_o.source = entry_lost ? ECC_SRC_DIRECTORY : ECC_SRC_LINK;
      walk_unc_event_o.addr   = from_q;
    end
  end

  // Outputs
  assign done_o         = (state_q == ST_DONE) && !sweep_q;
  assign entry_o        = entry_q;
  assign entry_status_o = entry_status_q;
  assign entry_word_o   = entry_word_q;
  assign link_o         = link_q;
  assign link_status_o  = link_status_q;
  assign link_word_o    = link_word_q;
  assign walk_valid_o   = walk_valid_q;
  assign walk_addr_o    = walk_addr_q;
  assign walk_done_o    = (state_q == ST_DONE) && sweep_q;
  assign walk_next_o    = sweep_next_q;
  assign walk_passes_o  = sweep_passes_q;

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
      dir_req |-> init_we_i || state_q inside {ST_DIR_READ, ST_DIR_WRITE, ST_PREPEND, ST_MOVE, ST_REPAIR},
      clk_i, rst_ni)

  // Uncorrectable words are never given fresh check bits
  `FA_ASSERT(NoPrependOverBadEntryA, dir_we && state_q == ST_PREPEND |-> entry_ok, clk_i, rst_ni)
  `FA_ASSERT(NoMoveOverBadEntryA, dir_we && state_q == ST_MOVE |-> entry_ok, clk_i, rst_ni)
  `FA_ASSERT(NoListChangeOnBadMoveA,
             state_q == ST_MOVE && !moved_link_ok |-> !dir_req && link_addr == addr_q.addr, clk_i,
             rst_ni)
  `FA_ASSERT(BadMovedLinkAsStoredA,
             state_q == ST_MOVE && !moved_link_ok |-> link_wdata == moved_word_q, clk_i, rst_ni)
  `FA_ASSERT(MovedLinkCorrectedA,
             state_q == ST_MOVE && moved_link_ok |-> link_wdata.link == moved_link_q, clk_i, rst_ni)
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

  // A move writes only a neighbour that its link names and that names the old place back
  `FA_ASSERT(
      MovePatchesOwnNeighbourA,
      link_req && state_q == ST_NEIGHBOUR_WRITE && op_q == DIR_OP_MOVE |-> moved_link_ok && (patch_q == PATCH_NEXT ? moved_link_q.prev_valid && moved_link_q.prev == neighbour_addr_q && neighbour_link_q.next_valid && neighbour_link_q.next == from_q : moved_link_q.next_valid && moved_link_q.next == neighbour_addr_q && neighbour_link_q.prev_valid && neighbour_link_q.prev == from_q),
      clk_i, rst_ni)

  // Copy walk is bounded by the copy count
  `FA_ASSERT(NoWalkFromBadEntryA,
             state_q == ST_DISPATCH && op_q == DIR_OP_FIRST && !entry_ok |=> !walk_valid_q, clk_i,
             rst_ni)
  `FA_ASSERT(WalkBoundedA, walk_valid_q |-> walk_left_q != '0, clk_i, rst_ni)
  `FA_ASSERT(WalkStepsDownA,
             state_q == ST_LINK_CAPTURE && op_q == DIR_OP_NEXT |=> walk_left_q == $past
             (walk_left_q) - 1'b1, clk_i, rst_ni)

  // Directory and link walk: granted between requests, one read and at most one write a step
  `FA_ASSERT(GrantWhenIdleA, walk_grant_i |-> state_q == ST_IDLE && !req_valid_i && !init_we_i,
             clk_i, rst_ni)
  `FA_ASSERT(SweepReadsOnceA,
             sweep_q && (dir_req && !dir_we || link_req && !link_we) |-> state_q == ST_DIR_READ,
             clk_i, rst_ni)
  `FA_ASSERT(
      SweepReadsBothA,
      sweep_q && state_q == ST_DIR_READ |-> dir_req && !dir_we && link_req && !link_we && dir_addr == link_addr,
      clk_i, rst_ni)
  `FA_ASSERT(
      SweepWritesOnlyFixedA,
      sweep_q && (dir_we || link_we) |-> state_q == ST_REPAIR && (dir_we -> entry_fixed) && (link_we -> link_fixed),
      clk_i, rst_ni)
  `FA_ASSERT(SweepStepsOnA, state_q == ST_REPAIR |=> sweep_next_q == $past(sweep_next_q) + 1'b1,
             clk_i, rst_ni)
  `FA_ASSERT(SweepSkipsCopyWalkA, sweep_q |-> $stable(walk_valid_q) && $stable(walk_addr_q), clk_i,
             rst_ni)
  `FA_ASSERT_KNOWN(SweepPointerKnownA, {sweep_next_q, sweep_passes_q}, clk_i, rst_ni)
  `FA_ASSERT(WalkDonePulseA, walk_done_o |=> !walk_done_o, clk_i, rst_ni)
  `FA_ASSERT(WalkEventsInStepA, walk_cor_event_o.valid || walk_unc_event_o.valid |-> sweep_q,
             clk_i, rst_ni)

  `FA_ASSERT_KNOWN(ControlKnownA, {req_ready_o, done_o, walk_valid_o, walk_done_o}, clk_i, rst_ni)
  `FA_ASSERT_KNOWN(WalkAddrKnownA, walk_valid_o ? walk_addr_o : '0, clk_i, rst_ni)
  `FA_ASSERT_KNOWN(RequestKnownA, {req_valid_i, init_we_i, walk_grant_i}, clk_i, rst_ni)
  `FA_ASSERT_KNOWN(WalkEventsKnownA, {walk_cor_event_o.valid, walk_unc_event_o.valid}, clk_i,
                   rst_ni)

  `FA_COVER(
      WalkEndsAtCountC,
      state_q == ST_LINK_CAPTURE && op_q == DIR_OP_NEXT && step_link.next_valid && walk_left_q == CopyCountW'(1),
      clk_i, rst_ni)
  `FA_COVER(WalkEndsAtLinkC,
            state_q == ST_LINK_CAPTURE && op_q == DIR_OP_NEXT && !step_link.next_valid, clk_i,
            rst_ni)
  `FA_COVER(MoveOverBadLinkC, state_q == ST_MOVE && !moved_link_ok, clk_i, rst_ni)
  `FA_COVER(MoveOverFixedLinkC, state_q == ST_MOVE && moved_status_q == ECC_CORRECTED, clk_i,
            rst_ni)
  `FA_COVER(MoveOverBadEntryC, state_q == ST_MOVE && move_is_head && !entry_ok, clk_i, rst_ni)
  `FA_COVER(MoveSkipsStaleNeighbourC,
            state_q == ST_NEIGHBOUR_WRITE && op_q == DIR_OP_MOVE && neighbour_ok && !points_back,
            clk_i, rst_ni)
  `FA_COVER(MoveFollowsPastBadEntryC,
            link_req && state_q == ST_NEIGHBOUR_WRITE && op_q == DIR_OP_MOVE && !entry_ok, clk_i,
            rst_ni)
  `FA_COVER(PrependOverFixedEntryC, state_q == ST_PREPEND && entry_status_q == ECC_CORRECTED,
            clk_i, rst_ni)
  `FA_COVER(PatchFixedNeighbourC,
            state_q == ST_NEIGHBOUR_WRITE && neighbour_status_q == ECC_CORRECTED, clk_i, rst_ni)
  `FA_COVER(SweepRepairsEntryC, state_q == ST_REPAIR && entry_fixed, clk_i, rst_ni)
  `FA_COVER(SweepRepairsLinkC, state_q == ST_REPAIR && link_fixed, clk_i, rst_ni)
  `FA_COVER(SweepRepairsBothC, state_q == ST_REPAIR && entry_fixed && link_fixed, clk_i, rst_ni)
  `FA_COVER(SweepFindsBadEntryC, state_q == ST_REPAIR && entry_lost, clk_i, rst_ni)
  `FA_COVER(SweepFindsBadLinkC, state_q == ST_REPAIR && link_lost, clk_i, rst_ni)
  `FA_COVER(SweepWrapsC, state_q == ST_REPAIR && sweep_next_q == WalkLast, clk_i, rst_ni)

endmodule
