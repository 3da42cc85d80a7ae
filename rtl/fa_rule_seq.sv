// Insert, delete and modify action sequencer

`include "fa_assert.svh"

module fa_rule_seq
  import fa_pkg::*;
#(
    localparam int unsigned WordW = 128
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // Command and completion
    input  logic                                start_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Argument bits outside the rule's fields are ignored by definition.
    input  fa_cmd_t                             cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [   RangeLimitW-1:0] range_limit_i,
    output logic                                busy_o,
    output logic                                cpl_valid_o,
    output fa_cpl_t                             cpl_o,
    input  logic                                cpl_ready_i,
    input  logic                                op_pending_i,
    // Held rule and range limit of an insert
    output fa_rule_t                            rule_o,
    output logic           [   RangeLimitW-1:0] range_limit_o,
    // Rule directory
    output logic                                dir_req_valid_o,
    input  logic                                dir_req_ready_i,
    output fa_dir_op_e                          dir_req_op_o,
    output logic           [         RuleW-1:0] dir_req_rule_o,
    output fa_dir_entry_t                       dir_req_entry_o,
    output fa_copy_addr_t                       dir_req_addr_o,
    output logic           [     SlotAddrW-1:0] dir_req_from_o,
    input  logic                                dir_done_i,
    input  fa_dir_entry_t                       dir_entry_i,
    input  fa_ecc_status_e                      dir_entry_status_i,
    input  fa_link_t                            dir_link_i,
    input  fa_ecc_status_e                      dir_link_status_i,
    input  logic                                dir_walk_valid_i,
    input  fa_copy_addr_t                       dir_walk_addr_i,
    // Range planner
    output logic                                plan_o,
    output logic                                retry_o,
    output logic                                release_o,
    output fa_range_plan_t                      release_plan_o,
    input  logic                                planner_done_i,
    input  logic                                planner_ok_i,
    input  fa_range_plan_t                      planner_plan_i,
    // Copy generator
    output logic                                rank_o,
    input  logic                                rank_done_i,
    input  logic                                part_valid_i,
    input  logic           [      PartIdxW-1:0] part_i,
    input  logic           [    CopyCountW-1:0] part_copies_i,
    output logic                                part_drop_o,
    output logic                                copy_first_o,
    output logic                                copy_next_o,
    input  logic                                copy_valid_i,
    input  fa_copy_t                            copy_i,
    input  logic                                copy_last_i,
    input  logic           [    CopyCountW-1:0] combos_i,
    output logic                                tcam_first_o,
    output logic                                tcam_next_o,
    input  logic                                tcam_valid_i,
    input  logic           [    2*TcamRawW-1:0] tcam_data_i,
    input  logic                                tcam_last_i,
    // Slot placer
    output logic                                place_req_valid_o,
    input  logic                                place_req_ready_i,
    output fa_place_op_e                        place_req_op_o,
    output fa_copy_t                            place_req_copy_o,
    output logic           [     SlotAddrW-1:0] place_req_addr_o,
    output logic                                place_req_pair_o,
    output logic           [    ActionIdxW-1:0] place_req_action_o,
    input  logic                                place_done_i,
    input  logic                                place_ok_i,
    input  logic           [     SlotAddrW-1:0] place_addr_i,
    input  logic                                move_valid_i,
    output logic                                move_ready_o,
    input  logic           [         RuleW-1:0] move_rule_i,
    input  logic           [     SlotAddrW-1:0] move_from_i,
    input  logic           [     SlotAddrW-1:0] move_to_i,
    // Own operations: bank and TCAM reads, TCAM writes, counter clear
    output logic                                op_valid_o,
    output fa_op_t                              op_o,
    input  logic                                op_ready_i,
    output logic           [       BucketW-1:0] op_wdata_o,
    output logic           [SlotsPerBucket-1:0] op_keep_o,
    input  logic                                bank_dec_valid_i,
    input  logic           [       BucketW-1:0] bank_dec_rdata_i  [NumBanks],
    input  fa_ecc_status_e [SlotsPerBucket-1:0] bank_dec_status_i [NumBanks],
    input  logic                                tcam_rd_valid_i,
    input  logic           [         WordW-1:0] tcam_rdata_i,
    // TCAM space
    input  logic                                space_valid_i,
    input  logic           [      TcamOccW-1:0] free_entries_i,
    input  logic           [      TcamOccW-1:0] free_pairs_i,
    input  logic           [      TcamIdxW-1:0] lowest_entry_i,
    input  logic           [      TcamIdxW-1:0] lowest_pair_i
);

  localparam logic [7:0] Ipv4LenMax = 8'd32;
  localparam logic [7:0] Ipv6LenMax = 8'd128;
  localparam logic [7:0] MacLenMax = 8'(MacPrefixMax);
  localparam int unsigned ActionLsb = 16;
  localparam int unsigned ProfileBit = 31;
  localparam int unsigned ProfileHighBit = 30;
  localparam int unsigned UdfValidBit = 29;
  localparam int unsigned UdfValueArg = 15;
  localparam int unsigned UdfMaskArg = 16;
  localparam int unsigned MacHighW = MacW - ApbDataW;
  localparam logic [ApbDataW-1:0] MacDportWord = 32'hFFFF_0000;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_CHECK,
    ST_DIR_REQ,
    ST_DIR_WAIT,
    ST_LOOKED_UP,
    ST_INSERT,
    ST_WALK_START,
    ST_WALK_WAIT,
    ST_WALK_END,
    ST_RELEASE,
    ST_RELEASE_WAIT,
    ST_DONE
  } state_e;

  function automatic fa_profile_e decode_profile(logic [ApbDataW-1:0] arg);
    return fa_profile_e'({arg[ProfileHighBit], arg[ProfileBit]});
  endfunction

  function automatic fa_rule_t decode_rule(logic [CmdArgs-1:0][ApbDataW-1:0] args);
    fa_rule_t rule;
    rule.rule           = args[0][RuleW-1:0];
    rule.action         = args[0][ActionLsb+:ActionIdxW];
    rule.profile        = decode_profile(args[0]);
    rule.src            = {args[4], args[3], args[2], args[1]};
    rule.dst            = {args[8], args[7], args[6], args[5]};
    rule.src_len        = args[9][7:0];
    rule.dst_len        = args[9][15:8];
    rule.proto          = args[9][23:16];
    rule.proto_any      = args[9][24];
    rule.sport_low      = args[10][15:0];
    rule.sport_high     = args[10][31:16];
    rule.dport_low      = args[11][15:0];
    rule.dport_high     = args[11][31:16];
    rule.dscp           = args[12][5:0];
    rule.dscp_mask      = args[12][13:8];
    rule.tcp_flags      = args[12][23:16];
    rule.tcp_flags_mask = args[12][31:24];
    rule.vlan           = args[13][11:0];
    rule.vlan_any       = args[13][12];
    rule.frag           = args[13][15:14];
    rule.in_port        = args[13][21:16];
    rule.in_port_mask   = args[13][27:22];
    rule.frag_mask      = args[13][29:28];
    rule.len_low        = args[14][FrameLenW-1:0];
    rule.len_high       = args[14][16+:FrameLenW];

    // Ignore the UDF words unless the valid bit is set, because the argument registers keep the
    // words of an earlier insert
    rule.udf_value      = '0;
    rule.udf_mask       = '0;
    if (args[0][UdfValidBit]) begin
      rule.udf_value = args[UdfValueArg];
      rule.udf_mask  = args[UdfMaskArg];
    end

    // An IPv4 rule takes ARG1 and ARG5 only
    if (rule.profile == PROFILE_IPV4) begin
      rule.src[AddrW-1:32] = '0;
      rule.dst[AddrW-1:32] = '0;
    end

    // Give a MAC rule the form of an IPv4 rule whose IP-only fields are any
    if (rule.profile == PROFILE_MAC) begin
      rule.src            = AddrW'({args[2][MacHighW-1:0], args[1]});
      rule.dst            = AddrW'({args[6][MacHighW-1:0], args[5]});
      rule.proto          = '0;
      rule.proto_any      = 1'b1;
      rule.dport_low      = '0;
      rule.dport_high     = '1;
      rule.dscp           = DscpW'(args[12][PcpW-1:0]);
      rule.dscp_mask      = DscpW'(args[12][8+:PcpW]);
      rule.tcp_flags      = '0;
      rule.tcp_flags_mask = '0;
      rule.frag           = '0;
      rule.frag_mask      = '0;
    end
    return rule;
  endfunction

  // Control registers
  state_e                           state_q;
  state_e                           state_d;
  state_e                           dir_ret_q;
  state_e                           dir_ret_d;
  fa_walk_e                         walk_q;
  fa_walk_e                         walk_d;
  fa_status_e                       status_q;
  fa_status_e                       status_d;
  fa_engine_err_t                   err_q;
  fa_engine_err_t                   err_d;
  fa_dir_op_e                       dir_op_q;
  fa_dir_op_e                       dir_op_d;
  logic                             dir_load;

  // Held command data
  fa_opcode_e                       opcode_q;
  logic           [            7:0] tag_q;
  fa_rule_t                         rule_q;
  logic           [ ActionIdxW-1:0] new_action_q;
  logic           [RangeLimitW-1:0] range_limit_q;
  fa_profile_e                      profile_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the state, profile and checkers of the looked-up entry are used here.
  fa_dir_entry_t                    entry_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             entry_ok_q;
  logic                             entry_corrected_q;

  // Insert sequencer
  logic                             insert_start;
  logic                             insert_busy;
  logic                             insert_move_stop;
  logic                             insert_done;
  fa_status_e                       insert_status;
  fa_engine_err_t                   insert_err;
  logic                             insert_dir_valid;
  fa_dir_op_e                       insert_dir_op;
  logic           [      RuleW-1:0] insert_dir_rule;
  fa_dir_entry_t                    insert_dir_entry;
  fa_copy_addr_t                    insert_dir_addr;
  logic           [  SlotAddrW-1:0] insert_dir_from;
  logic                             insert_walk_start;
  fa_walk_e                         insert_walk_mode;
  logic                             insert_release;
  logic                             delete_release;
  fa_range_plan_t                   insert_plan;
  logic                             insert_place_valid;
  logic                             insert_op_valid;
  fa_op_t                           insert_op;
  logic           [    BucketW-1:0] insert_op_wdata;

  // Copy walk
  logic                             walk_start;
  fa_walk_e                         walk_mode;
  logic                             walk_busy;
  logic                             walk_done;
  fa_engine_err_t                   walk_err;
  logic                             walk_stopped;
  logic                             walk_dir_valid;
  fa_dir_op_e                       walk_dir_op;
  logic                             walk_place_valid;
  fa_place_op_e                     walk_place_op;
  logic           [  SlotAddrW-1:0] walk_place_addr;
  logic                             walk_op_valid;
  fa_op_t                           walk_op;
  logic           [    BucketW-1:0] walk_op_wdata;
  logic                             walk_owns_op_q;

  logic                             bad_arg;
  logic                             bad_profile;
  logic                             bad_len;
  logic                             bad_udf;
  logic                             ip_field;
  logic                             ip_field_q;
  logic           [            7:0] len_max;
  logic                             is_insert;
  logic                             pair;

  // Find an IP-only field that a MAC rule names: a protocol, a destination port range other than
  // the full one, TCP flags or fragment bits
  assign ip_field = !cmd_i.args[9][24] || cmd_i.args[11] != MacDportWord ||
      cmd_i.args[12][31:24] != '0 || cmd_i.args[13][29:28] != '0;

  // Check the arguments of an insert
  always_comb begin
    unique case (rule_q.profile)
      PROFILE_IPV4: len_max = Ipv4LenMax;
      PROFILE_MAC:  len_max = MacLenMax;
      default:      len_max = Ipv6LenMax;
    endcase
  end

  assign bad_profile = rule_q.profile == PROFILE_RESERVED ||
      (rule_q.profile == PROFILE_MAC && ip_field_q);
  assign bad_len = rule_q.src_len > len_max || rule_q.dst_len > len_max;
  assign bad_udf = (rule_q.udf_value & ~rule_q.udf_mask) != '0;
  assign bad_arg = bad_profile || bad_len || bad_udf ||
      rule_q.sport_low > rule_q.sport_high || rule_q.dport_low > rule_q.dport_high ||
      rule_q.len_low > rule_q.len_high;

  assign is_insert = opcode_q == OPC_INSERT;
  assign pair = profile_q == PROFILE_IPV6;

  // Sequence the command
  always_comb begin
    state_d        = state_q;
    dir_ret_d      = dir_ret_q;
    walk_d         = walk_q;
    status_d       = status_q;
    err_d          = err_q;
    dir_load       = 1'b0;
    dir_op_d       = DIR_OP_READ;
    insert_start   = 1'b0;
    walk_start     = 1'b0;
    delete_release = 1'b0;

    unique case (state_q)
      ST_IDLE: begin
        if (start_i) begin
          status_d = STATUS_DONE;
          err_d    = '0;
          state_d  = ST_CHECK;
        end
      end

      ST_CHECK: begin
        if (is_insert && bad_arg) begin
          status_d = STATUS_BAD_ARG;
          state_d  = ST_DONE;
        end else begin
          dir_load  = 1'b1;
          dir_op_d  = DIR_OP_READ;
          dir_ret_d = ST_LOOKED_UP;
          state_d   = ST_DIR_REQ;
        end
      end

      ST_DIR_REQ: begin
        if (dir_req_ready_i) begin
          state_d = ST_DIR_WAIT;
        end
      end

      ST_DIR_WAIT: begin
        if (dir_done_i) begin
          state_d = dir_ret_q;
        end
      end

      // An uncorrectable entry ends every command before anything changes
      ST_LOOKED_UP: begin
        if (!entry_ok_q) begin
          status_d = STATUS_ECC;
          err_d    = '{valid: 1'b1, kind: ERR_DIRECTORY, addr: rule_q.rule};
          state_d  = ST_DONE;
        end else if (is_insert) begin
          if (entry_q.used) begin
            status_d = STATUS_RULE_EXISTS;
            state_d  = ST_DONE;
          end else begin
            insert_start = 1'b1;
            state_d      = ST_INSERT;
          end
        end else if (!entry_q.used) begin
          status_d = STATUS_RULE_NOT_FOUND;
          state_d  = ST_DONE;
        end else begin
          walk_d  = WALK_CHECK;
          state_d = ST_WALK_START;
        end
      end

      ST_INSERT: begin
        if (insert_done) begin
          status_d = insert_status;
          err_d    = insert_err;
          state_d  = ST_DONE;
        end
      end

      // Check pass, then write pass
      ST_WALK_START: begin
        walk_start = 1'b1;
        state_d    = ST_WALK_WAIT;
      end

      ST_WALK_WAIT: begin
        if (walk_done) begin
          state_d = ST_WALK_END;
        end
      end

      // A walk that stopped, or did not start from an uncorrectable entry, ends the command
      ST_WALK_END: begin
        if (walk_stopped) begin
          status_d = STATUS_ECC;
          err_d    = walk_err;
          state_d  = ST_DONE;
        end else if (walk_q == WALK_CHECK) begin
          walk_d  = (opcode_q == OPC_DELETE) ? WALK_DELETE : WALK_MODIFY;
          state_d = ST_WALK_START;
        end else begin
          status_d = walk_err.valid ? STATUS_ECC : STATUS_DONE;
          err_d    = walk_err;
          if (walk_q == WALK_DELETE) begin
            dir_load  = 1'b1;
            dir_op_d  = DIR_OP_WRITE;
            dir_ret_d = ST_RELEASE;
            state_d   = ST_DIR_REQ;
          end else begin
            state_d = ST_DONE;
          end
        end
      end

      // Release the checkers named by the deleted entry
      ST_RELEASE: begin
        delete_release = 1'b1;
        state_d        = ST_RELEASE_WAIT;
      end

      ST_RELEASE_WAIT: begin
        if (planner_done_i) begin
          state_d = ST_DONE;
        end
      end

      ST_DONE: begin
        if (cpl_valid_o && cpl_ready_i) begin
          state_d = ST_IDLE;
        end
      end

      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= ST_IDLE;
      dir_ret_q <= ST_IDLE;
      walk_q    <= WALK_CHECK;
      status_q  <= STATUS_DONE;
      err_q     <= '0;
      dir_op_q  <= DIR_OP_READ;
    end else begin
      state_q   <= state_d;
      dir_ret_q <= dir_ret_d;
      walk_q    <= walk_d;
      status_q  <= status_d;
      err_q     <= err_d;
      if (dir_load) begin
        dir_op_q <= dir_op_d;
      end
    end
  end

  // Hold the command
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      opcode_q      <= cmd_i.opcode;
      tag_q         <= cmd_i.tag;
      rule_q        <= decode_rule(cmd_i.args);
      ip_field_q    <= ip_field;
      new_action_q  <= cmd_i.args[0][ActionLsb+:ActionIdxW];
      range_limit_q <= range_limit_i;
      profile_q     <= decode_profile(cmd_i.args[0]);
    end else if (state_q == ST_LOOKED_UP && !is_insert) begin
      profile_q <= entry_q.profile;
    end
  end

  assign rule_o = rule_q;
  assign range_limit_o = range_limit_q;

  // Capture the looked-up entry, corrected, and whether it is usable
  always_ff @(posedge clk_i) begin
    if (state_q == ST_DIR_WAIT && dir_done_i && dir_op_q == DIR_OP_READ) begin
      entry_q           <= dir_entry_i;
      entry_ok_q        <= dir_entry_status_i != ECC_UNCORRECTABLE;
      entry_corrected_q <= dir_entry_status_i == ECC_CORRECTED;
    end
  end

  // Insert steps
  fa_insert_seq u_insert_seq (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_i           (insert_start),
      .rule_i            (rule_q.rule),
      .profile_i         (rule_q.profile),
      .busy_o            (insert_busy),
      .done_o            (insert_done),
      .status_o          (insert_status),
      .err_o             (insert_err),
      .dir_req_valid_o   (insert_dir_valid),
      .dir_req_ready_i   (dir_req_ready_i),
      .dir_req_op_o      (insert_dir_op),
      .dir_req_rule_o    (insert_dir_rule),
      .dir_req_entry_o   (insert_dir_entry),
      .dir_req_addr_o    (insert_dir_addr),
      .dir_req_from_o    (insert_dir_from),
      .dir_done_i        (dir_done_i && insert_busy && !walk_busy),
      .dir_entry_status_i(dir_entry_status_i),
      .walk_start_o      (insert_walk_start),
      .walk_mode_o       (insert_walk_mode),
      .walk_done_i       (walk_done),
      .walk_err_i        (walk_err),
      .plan_o            (plan_o),
      .retry_o           (retry_o),
      .release_o         (insert_release),
      .plan_held_o       (insert_plan),
      .planner_done_i    (planner_done_i),
      .planner_ok_i      (planner_ok_i),
      .planner_plan_i    (planner_plan_i),
      .rank_o            (rank_o),
      .rank_done_i       (rank_done_i),
      .part_valid_i      (part_valid_i),
      .part_i            (part_i),
      .part_copies_i     (part_copies_i),
      .part_drop_o       (part_drop_o),
      .copy_first_o      (copy_first_o),
      .copy_next_o       (copy_next_o),
      .copy_valid_i      (copy_valid_i),
      .copy_part_i       (copy_i.part),
      .copy_last_i       (copy_last_i),
      .combos_i          (combos_i),
      .tcam_first_o      (tcam_first_o),
      .tcam_next_o       (tcam_next_o),
      .tcam_valid_i      (tcam_valid_i),
      .tcam_data_i       (tcam_data_i),
      .tcam_last_i       (tcam_last_i),
      .place_req_valid_o (insert_place_valid),
      .place_req_ready_i (place_req_ready_i),
      .place_done_i      (place_done_i && !walk_busy),
      .place_ok_i        (place_ok_i),
      .place_addr_i      (place_addr_i),
      .move_valid_i      (move_valid_i),
      .move_ready_o      (move_ready_o),
      .move_stop_o       (insert_move_stop),
      .move_rule_i       (move_rule_i),
      .move_from_i       (move_from_i),
      .move_to_i         (move_to_i),
      .op_valid_o        (insert_op_valid),
      .op_o              (insert_op),
      .op_ready_i        (op_ready_i && insert_op_valid),
      .op_wdata_o        (insert_op_wdata),
      .space_valid_i     (space_valid_i),
      .free_entries_i    (free_entries_i),
      .free_pairs_i      (free_pairs_i),
      .lowest_entry_i    (lowest_entry_i),
      .lowest_pair_i     (lowest_pair_i)
  );

  // Walks of the copy list, for the insert or for this command
  assign walk_mode = insert_busy ? insert_walk_mode : walk_q;

  fa_copy_walk u_copy_walk (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_i           (walk_start || insert_walk_start),
      .mode_i            (walk_mode),
      .rule_i            (rule_q.rule),
      .profile_i         (profile_q),
      .action_i          (new_action_q),
      .busy_o            (walk_busy),
      .done_o            (walk_done),
      .err_o             (walk_err),
      .stopped_o         (walk_stopped),
      .dir_req_valid_o   (walk_dir_valid),
      .dir_req_ready_i   (dir_req_ready_i),
      .dir_req_op_o      (walk_dir_op),
      .dir_done_i        (dir_done_i && walk_busy),
      .dir_copies_i      (dir_entry_i.copies),
      .dir_entry_status_i(dir_entry_status_i),
      .dir_link_i        (dir_link_i),
      .dir_link_status_i (dir_link_status_i),
      .dir_walk_valid_i  (dir_walk_valid_i),
      .dir_walk_addr_i   (dir_walk_addr_i),
      .place_req_valid_o (walk_place_valid),
      .place_req_ready_i (place_req_ready_i),
      .place_req_op_o    (walk_place_op),
      .place_req_addr_o  (walk_place_addr),
      .place_done_i      (place_done_i && walk_busy),
      .place_ok_i        (place_ok_i),
      .place_addr_i      (place_addr_i),
      .op_valid_o        (walk_op_valid),
      .op_o              (walk_op),
      .op_ready_i        (op_ready_i && walk_op_valid),
      .op_wdata_o        (walk_op_wdata),
      .bank_dec_valid_i  (bank_dec_valid_i),
      .bank_dec_rdata_i  (bank_dec_rdata_i),
      .bank_dec_status_i (bank_dec_status_i),
      .tcam_rd_valid_i   (tcam_rd_valid_i),
      .tcam_rdata_i      (tcam_rdata_i)
  );

  // Write TCAM entries only, so no slot is ever kept
  assign op_keep_o = '0;

  // Share the directory port: the walk, else the insert, else the command itself
  always_comb begin
    dir_req_valid_o = state_q == ST_DIR_REQ;
    dir_req_op_o    = dir_op_q;
    dir_req_rule_o  = rule_q.rule;
    dir_req_entry_o = '0;
    dir_req_addr_o  = insert_dir_addr;
    dir_req_from_o  = insert_dir_from;
    if (walk_busy) begin
      dir_req_valid_o = walk_dir_valid;
      dir_req_op_o    = walk_dir_op;
    end else if (insert_busy) begin
      dir_req_valid_o = insert_dir_valid;
      dir_req_op_o    = insert_dir_op;
      dir_req_rule_o  = insert_dir_rule;
      dir_req_entry_o = insert_dir_entry;
    end
  end

  // Release the checkers of the insert's plan, or of the deleted rule's entry
  // The release is merged outside the sequencing block, so the insert's start and its release do
  // not form a false combinational loop through one block.
  assign release_o = insert_release || delete_release;

  assign release_plan_o = is_insert ? insert_plan : '{
          len_range: entry_q.len_range,
          dport_range: entry_q.dport_range,
          sport_range: entry_q.sport_range
      };

  // Share the placer with the walk
  // A move acknowledged with PLACE_CLEAR stops the placer's path.
  assign place_req_valid_o = walk_busy ? walk_place_valid : insert_place_valid;
  assign place_req_op_o = walk_busy ? walk_place_op : insert_move_stop ? PLACE_CLEAR : PLACE_COPY;
  assign place_req_copy_o = copy_i;
  assign place_req_addr_o = walk_place_addr;
  assign place_req_pair_o = pair;
  assign place_req_action_o = new_action_q;

  // Keep the write data of the last operation's source until the next operation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_owns_op_q <= 1'b0;
    end else if (walk_op_valid) begin
      walk_owns_op_q <= 1'b1;
    end else if (insert_op_valid) begin
      walk_owns_op_q <= 1'b0;
    end
  end

  assign op_valid_o = walk_op_valid || insert_op_valid;
  assign op_o = walk_op_valid ? walk_op : insert_op;
  assign op_wdata_o = (walk_op_valid || (walk_owns_op_q && !insert_op_valid)) ? walk_op_wdata :
      insert_op_wdata;

  // Post the completion once every operation has entered the pipeline
  assign busy_o = state_q != ST_IDLE;
  assign cpl_valid_o = state_q == ST_DONE && !op_pending_i;

  always_comb begin
    cpl_o        = '0;
    cpl_o.opcode = opcode_q;
    cpl_o.tag    = tag_q;
    cpl_o.status = status_q;
    if (status_q == STATUS_ECC) begin
      cpl_o.data[SlotAddrW-1:0] = err_q.addr;
      cpl_o.data[ErrKindLsb+:2] = err_q.kind;
    end
  end

  // Assertions
  logic cpl_taken;
  logic cpl_open_q;

  assign cpl_taken = cpl_valid_o && cpl_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_open_q <= 1'b0;
    end else if (start_i) begin
      cpl_open_q <= 1'b1;
    end else if (cpl_taken) begin
      cpl_open_q <= 1'b0;
    end
  end

  `FA_ASSERT(StartWhenIdle, start_i |-> state_q == ST_IDLE, clk_i, rst_ni)
  `FA_ASSERT(OneCplPerCommand, cpl_valid_o |-> cpl_open_q, clk_i, rst_ni)
  `FA_ASSERT(CplEndsCommand, cpl_taken |=> state_q == ST_IDLE, clk_i, rst_ni)
  `FA_ASSERT(EccCarriesError, cpl_valid_o && status_q == STATUS_ECC |-> err_q.valid, clk_i, rst_ni)
  `FA_ASSERT(
      WritePassOnlyAfterCheck, walk_start && walk_q inside {WALK_DELETE, WALK_MODIFY} |-> $past
                               (walk_q) == WALK_CHECK, clk_i, rst_ni)
  `FA_ASSERT(NothingAfterStoppedWalk,
             state_q == ST_WALK_END && walk_stopped |=> state_q == ST_DONE, clk_i, rst_ni)
  `FA_ASSERT(WalkAlone, walk_busy |-> state_q == ST_WALK_WAIT || state_q == ST_INSERT, clk_i,
             rst_ni)
  `FA_ASSERT(OneOpSource, !(walk_op_valid && insert_op_valid), clk_i, rst_ni)
  `FA_ASSERT(OneWalkStarter, !(walk_start && insert_walk_start), clk_i, rst_ni)
  `FA_ASSERT(SeqOpHeld, op_valid_o && !op_ready_i |=> op_valid_o && $stable(op_o) && $stable
                        (op_wdata_o), clk_i, rst_ni)
  `FA_ASSERT(DirReqHeld, dir_req_valid_o && !dir_req_ready_i |=> dir_req_valid_o && $stable
                         ({dir_req_op_o, dir_req_rule_o, dir_req_entry_o}), clk_i, rst_ni)
  `FA_ASSERT(PlaceReqHeld, place_req_valid_o && !place_req_ready_i |=> place_req_valid_o, clk_i,
             rst_ni)
  `FA_ASSERT(MovesOnlyWhilePlacing, move_valid_i |-> insert_busy && !walk_busy, clk_i, rst_ni)
  `FA_ASSERT(CplHeld, cpl_valid_o && !cpl_ready_i |=> cpl_valid_o && $stable(cpl_o), clk_i, rst_ni)
  `FA_ASSERT(CplKnownWhenValid, cpl_valid_o |-> !$isunknown(cpl_o), clk_i, rst_ni)
  `FA_ASSERT(
      BadArgChangesNothing,
      state_q == ST_CHECK && is_insert && bad_arg |=> state_q == ST_DONE && status_q == STATUS_BAD_ARG && !dir_req_valid_o && !insert_busy,
      clk_i, rst_ni)
  `FA_ASSERT(
      MacRuleIpFieldsAny,
      busy_o && is_insert && rule_q.profile == PROFILE_MAC |-> rule_q.proto_any && rule_q.dport_low == '0 && rule_q.dport_high == '1 && rule_q.tcp_flags_mask == '0 && rule_q.frag_mask == '0 && rule_q.dscp_mask[DscpW-1:PcpW] == '0,
      clk_i, rst_ni)
  `FA_ASSERT(
      UdfZeroWhenNotValid,
      start_i && !cmd_i.args[0][UdfValidBit] |=> rule_q.udf_value == '0 && rule_q.udf_mask == '0,
      clk_i, rst_ni)
  `FA_ASSERT(UdfInsideMaskAtInsert, insert_start |-> (rule_q.udf_value & ~rule_q.udf_mask) == '0,
             clk_i, rst_ni)
  `FA_COVER(InsertDone, cpl_valid_o && is_insert && status_q == STATUS_DONE, clk_i, rst_ni)
  `FA_COVER(UdfInsertDone,
            cpl_valid_o && is_insert && status_q == STATUS_DONE && rule_q.udf_mask != '0, clk_i,
            rst_ni)
  `FA_COVER(UdfBadArg, cpl_valid_o && is_insert && status_q == STATUS_BAD_ARG && bad_udf, clk_i,
            rst_ni)
  `FA_COVER(MacInsertDone,
            cpl_valid_o && is_insert && status_q == STATUS_DONE && rule_q.profile == PROFILE_MAC,
            clk_i, rst_ni)
  `FA_COVER(MacBadArg,
            cpl_valid_o && is_insert && status_q == STATUS_BAD_ARG && rule_q.profile == PROFILE_MAC,
            clk_i, rst_ni)
  `FA_COVER(
      ReservedProfileBadArg,
      cpl_valid_o && is_insert && status_q == STATUS_BAD_ARG && rule_q.profile == PROFILE_RESERVED,
      clk_i, rst_ni)
  `FA_COVER(DirectoryUncorrectable,
            cpl_valid_o && status_q == STATUS_ECC && err_q.kind == ERR_DIRECTORY, clk_i, rst_ni)
  `FA_COVER(CorrectedEntryUsed, state_q == ST_LOOKED_UP && entry_corrected_q && entry_q.used,
            clk_i, rst_ni)
  `FA_COVER(CheckPassFailed, state_q == ST_WALK_END && walk_q == WALK_CHECK && walk_stopped, clk_i,
            rst_ni)
  `FA_COVER(
      DeleteUncorrectable,
      cpl_valid_o && opcode_q == OPC_DELETE && status_q == STATUS_ECC && err_q.kind == ERR_SLOT,
      clk_i, rst_ni)
  `FA_COVER(ModifyUncorrectable,
            cpl_valid_o && opcode_q == OPC_MODIFY_ACTION && status_q == STATUS_ECC, clk_i, rst_ni)

endmodule
