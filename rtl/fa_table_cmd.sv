// Table and raw commands

`include "fa_assert.svh"

module fa_table_cmd
  import fa_pkg::*;
#(
    localparam int unsigned WordW = 128
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // Command and completion
    input  logic                                 start_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Argument bits outside a command's defined fields are ignored by definition.
    input  fa_cmd_t                              cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                 busy_o,
    output logic                                 cpl_valid_o,
    output fa_cpl_t                              cpl_o,
    input  logic                                 cpl_ready_i,
    // Pipeline operations
    output logic                                 op_valid_o,
    output fa_op_t                               op_o,
    input  logic                                 op_ready_i,
    output logic            [       BucketW-1:0] op_wdata_o,
    output logic signed     [               3:0] op_occ_delta_o,
    output logic            [SlotsPerBucket-1:0] op_keep_o,
    input  logic                                 settling_i,
    // Read returns, stored and then corrected
    input  logic                                 bank_rd_valid_i,
    input  logic            [       BucketW-1:0] bank_rdata_i      [ NumBanks],
    input  logic                                 bank_dec_valid_i,
    input  logic            [       BucketW-1:0] bank_dec_rdata_i  [ NumBanks],
    input  fa_ecc_status_e  [SlotsPerBucket-1:0] bank_dec_status_i [ NumBanks],
    input  logic                                 tcam_rd_valid_i,
    input  logic            [         WordW-1:0] tcam_rdata_i,
    input  logic                                 action_rd_valid_i,
    input  fa_action_word_t                      action_rdata_i,
    input  fa_ecc_status_e                       action_status_i,
    // Range checkers and their reference counts
    input  fa_range_cfg_t                        range_cfg_i       [NumRanges],
    input  logic            [     RefCountW-1:0] ref_count_i       [NumRanges],
    output logic                                 raw_count_we_o,
    output logic            [     RangeIdxW-1:0] raw_index_o,
    output logic            [     RefCountW-1:0] raw_count_o,
    // Occupancy
    input  logic            [          OccW-1:0] bank_occ_i        [ NumBanks],
    // Rule directory
    output logic                                 dir_req_valid_o,
    input  logic                                 dir_req_ready_i,
    output fa_dir_op_e                           dir_req_op_o,
    output logic            [         RuleW-1:0] dir_req_rule_o,
    output fa_dir_entry_t                        dir_req_entry_o,
    output logic                                 dir_req_raw_o,
    output logic            [     DirCheckW-1:0] dir_req_check_o,
    output fa_link_t                             dir_req_link_o,
    output fa_copy_addr_t                        dir_req_addr_o,
    input  logic                                 dir_done_i,
    input  fa_dir_word_t                         dir_entry_word_i,
    input  fa_ecc_status_e                       dir_entry_status_i,
    input  fa_link_word_t                        dir_link_word_i,
    input  fa_ecc_status_e                       dir_link_status_i
);

  localparam int unsigned LowW = $bits(fa_part_cfg_t);
  localparam logic [PosW-1:0] LastPos = PosW'(GatherSpaceW - 1);
  localparam logic [1:0] LastSlotWord = 2'd2;
  localparam int unsigned WordFieldW = 3;
  localparam logic [WordFieldW-1:0] LastTcamWord = WordFieldW'(TcamWords - 1);
  localparam logic [WordFieldW-1:0] TcamHighWord = WordFieldW'(3);
  localparam int unsigned HighHalfLsb = 16;
  localparam int unsigned FieldW = $bits(fa_range_field_e);
  localparam int unsigned DefaultSelW = 3;

  // Held command fields
  typedef struct packed {
    logic [BankIdxW-1:0]   bank;
    logic [BucketIdxW-1:0] bucket;
    logic [SlotIdxW-1:0]   slot;
  } slot_addr_t;

  typedef struct packed {
    fa_udf_cfg_t           udf_cfg;
    logic                  link_tcam;
    logic                  raw;
    logic                  action_raw;
    logic [WordFieldW-1:0] word;
    slot_addr_t            addr;
  } held_arg_t;

  typedef struct packed {
    held_arg_t  arg0;
    fa_opcode_e opcode;
  } held_cmd_t;

  localparam int unsigned WordLsb = 16;
  localparam int unsigned RawBit = 24;
  localparam int unsigned ActionRawBit = 16;
  localparam int unsigned PartEnableBit = 8;
  localparam int unsigned PartProfileBit = 9;
  localparam int unsigned PartProfileHighBit = 10;
  localparam int unsigned DefaultProfileBit = 0;
  localparam int unsigned DefaultProfileHighBit = 2;
  localparam int unsigned LinkTcamBit = 15;
  localparam int unsigned UdfChunkBit = 4;
  localparam int unsigned UdfEnableBit = 8;
  localparam int unsigned UdfAnchorBit = 9;
  localparam int unsigned UdfOffsetLsb = 16;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_PREP,
    ST_ISSUE,
    ST_WAIT_READ,
    ST_PATCH,
    ST_COUNT,
    ST_EXTRACT,
    ST_DIR_REQ,
    ST_DIR_WAIT,
    ST_DONE
  } state_e;

  typedef enum logic [2:0] {
    IMG_HOLD,
    IMG_LOW,
    IMG_BANK,
    IMG_DECODED,
    IMG_SLOT,
    IMG_TCAM
  } image_load_e;

  function automatic logic table_opcode(fa_opcode_e opcode);
    return opcode inside {OPC_NOP, OPC_SETUP_PARTITION, OPC_WRITE_ACTION, OPC_WRITE_DEFAULT,
                          OPC_READ_ACTION, OPC_RAW_SLOT_READ, OPC_RAW_SLOT_WRITE,
                          OPC_RAW_TCAM_READ, OPC_RAW_TCAM_WRITE, OPC_RAW_RANGE_READ,
                          OPC_RAW_RANGE_WRITE, OPC_RAW_DIR_READ, OPC_RAW_DIR_WRITE,
                          OPC_RAW_LINK_READ, OPC_RAW_LINK_WRITE, OPC_SETUP_UDF};
  endfunction

  // This reads one field of a whole struct, so the other bits are unused by design.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic part_pos_out_of_range(fa_part_cfg_t cfg);
    logic bad = 1'b0;
    for (int j = 0; j < GatherBits; j++) begin
      bad |= cfg.pos[j] > LastPos;
    end
    return bad;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic op_is_read(fa_op_kind_e kind);
    return kind inside {OP_BANK_READ, OP_TCAM_READ, OP_ACTION_READ};
  endfunction

  function automatic logic [RuleW-1:0] op_index_mask(fa_op_kind_e kind);
    case (kind)
      OP_ACTION_READ, OP_ACTION_WRITE: return RuleW'((1 << ActionIdxW) - 1);
      OP_TCAM_READ, OP_TCAM_WRITE:     return RuleW'((1 << TcamIdxW) - 1);
      OP_RANGE_WRITE:                  return RuleW'((1 << RangeIdxW) - 1);
      OP_PART_WRITE:                   return RuleW'((1 << PartIdxW) - 1);
      OP_DEFAULT_WRITE:                return RuleW'((1 << DefaultSelW) - 1);
      default:                         return '0;
    endcase
  endfunction

  state_e                               state_q;
  state_e                               state_d;
  held_cmd_t                            cmd_q;
  logic            [               7:0] cmd_tag_q;
  logic            [         WordW-1:0] cmd_data_q;
  fa_op_kind_e                          op_kind_q;
  fa_op_kind_e                          op_kind_d;
  fa_status_e                           status_q;
  fa_status_e                           status_d;
  logic                                 unc_flag_q;
  logic                                 unc_flag_d;
  logic                                 cor_flag_q;
  logic                                 cor_flag_d;
  logic                                 op_waits_read;
  logic                                 data_en_q;
  logic                                 data_en_d;
  logic            [       BucketW-1:0] image_q;
  logic            [       BucketW-1:0] image_d;
  image_load_e                          image_load;
  logic            [          LowW-1:0] image_low;
  logic                                 occ_inc_q;
  logic                                 occ_inc_d;
  logic                                 occ_dec_q;
  logic                                 occ_dec_d;
  logic                                 op_accept;
  fa_bucket_t                           image_bucket;
  fa_bucket_t                           patched_bucket;
  fa_slot_t                             sel_slot;
  fa_slot_t                             new_slot;
  logic            [         SlotW-1:0] patched_bits;
  logic            [         WordW-1:0] sel_word;
  fa_ecc_status_e  [SlotsPerBucket-1:0] slot_status_q;
  fa_ecc_status_e                       sel_status;
  logic            [SlotsPerBucket-1:0] keep_q;
  logic            [SlotsPerBucket-1:0] keep_d;
  logic                                 encoded_write;
  fa_slot_state_e                       old_state_q;
  fa_slot_state_e                       new_state;
  fa_bucket_t                           read_bucket;

  // Only the state of a slot written in raw mode is taken from its decoder.
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [     SlotDataW-1:0] written_data;
  fa_ecc_status_e                       written_status;
  /* verilator lint_on UNUSEDSIGNAL */
  fa_part_cfg_t                         cmd_part_cfg;
  fa_part_cfg_t                         held_part_cfg;
  logic                                 part_pos_bad;
  logic                                 part_profile_bad;
  logic                                 default_profile_bad;
  logic                                 part_occupied;
  logic            [       ActionW-1:0] arg1;
  logic            [      ApbDataW-1:0] arg2;
  logic            [     DirCheckW-1:0] arg3;
  logic            [      ApbDataW-1:0] range_word1;
  fa_action_t                           cmd_action;
  fa_action_word_t                      cmd_action_word;
  fa_range_cfg_t                        cmd_range_cfg;
  logic            [       BucketW-1:0] tcam_words;
  logic            [       BucketW-1:0] tcam_image;
  logic            [     TcamWords-1:0] tcam_mask;
  logic            [    WordFieldW-1:0] tcam_other_word;
  logic                                 tcam_word_bad;
  logic                                 tcam_merge;
  logic            [    WordFieldW-1:0] tcam_write_word;
  logic            [     RangeIdxW-1:0] range_idx;
  logic            [      PartIdxW-1:0] part_idx;
  fa_udf_cfg_t                          cmd_udf_cfg;
  fa_profile_e                          udf_profile;
  logic                                 udf_chunk;
  logic                                 udf_profile_bad;

  // Decode the arguments
  assign range_idx = cmd_q.arg0.addr[RangeIdxW-1:0];
  assign part_idx = cmd_q.arg0.addr[PartIdxW-1:0];

  assign cmd_udf_cfg = '{
          offset: cmd_i.args[0][UdfOffsetLsb+:UdfOffsetW],
          anchor: fa_udf_anchor_e'(cmd_i.args[0][UdfAnchorBit]),
          enable: cmd_i.args[0][UdfEnableBit]
      };
  assign udf_profile = fa_profile_e'(cmd_q.arg0.addr[$bits(fa_profile_e)-1:0]);
  assign udf_chunk = cmd_q.arg0.addr[UdfChunkBit];
  assign udf_profile_bad = udf_profile == PROFILE_RESERVED;

  always_comb begin
    cmd_part_cfg.enable  = cmd_i.args[0][PartEnableBit];
    cmd_part_cfg.profile = fa_profile_e'({
      cmd_i.args[0][PartProfileHighBit], cmd_i.args[0][PartProfileBit]
    });
    for (int k = 0; k < GatherBits / 2; k++) begin
      cmd_part_cfg.pos[2*k]   = cmd_i.args[1+k][PosW-1:0];
      cmd_part_cfg.pos[2*k+1] = cmd_i.args[1+k][HighHalfLsb+:PosW];
    end
  end

  assign held_part_cfg = fa_part_cfg_t'(image_q[LowW-1:0]);

  assign part_pos_bad = part_pos_out_of_range(held_part_cfg);
  assign part_profile_bad = held_part_cfg.profile == PROFILE_RESERVED;

  // Refuse a default or fail-safe action for profile 3
  assign default_profile_bad = cmd_q.arg0.addr[DefaultProfileHighBit] &&
      cmd_q.arg0.addr[DefaultProfileBit];

  assign part_occupied = (bank_occ_i[{part_idx, 1'b0}] != '0) ||
      (bank_occ_i[{part_idx, 1'b1}] != '0);

  assign arg1 = cmd_data_q[0+:ActionW];
  assign arg2 = cmd_data_q[ApbDataW+:ApbDataW];
  assign arg3 = cmd_data_q[2*ApbDataW+:DirCheckW];
  assign cmd_action = fa_action_t'(arg1);

  // Store an action word with its check bits as given, or computed
  assign cmd_action_word = '{
          ecc: cmd_q.arg0.action_raw ? arg2[ActionCheckW-1:0] : ecc_check_action(cmd_action),
          action: cmd_action
      };

  assign cmd_range_cfg = '{
          high: arg2[HighHalfLsb+:PortW],
          low: arg2[PortW-1:0],
          field: fa_range_field_e'(arg1[FieldW-1:0])
      };
  assign range_word1 = ApbDataW'({
    ref_count_i[range_idx], {(HighHalfLsb - FieldW) {1'b0}}, range_cfg_i[range_idx].field
  });

  // Select the addressed slot
  assign image_bucket = fa_bucket_t'(image_q);
  assign sel_slot = image_bucket[cmd_q.arg0.addr.slot];
  assign sel_status = slot_status_q[cmd_q.arg0.addr.slot];

  // Patch the addressed word
  // Word 3 of a slot is refused before the bank read, so the default arm serves word 2, whose
  // top ten bits are the check bits. The operation port replaces them in encoded mode.
  always_comb begin
    patched_bits = sel_slot;
    case (cmd_q.arg0.word[1:0])
      2'd0: patched_bits[WordW-1:0] = cmd_data_q;
      2'd1: patched_bits[2*WordW-1:WordW] = cmd_data_q;
      default: patched_bits[SlotW-1:2*WordW] = cmd_data_q[SlotW-1-2*WordW:0];
    endcase
    new_slot = fa_slot_t'(patched_bits);
  end

  // Keep every slot as stored in raw mode, else only the other uncorrectable slots
  always_comb begin
    for (int s = 0; s < SlotsPerBucket; s++) begin
      keep_d[s] = cmd_q.arg0.raw ||
          (SlotIdxW'(s) != cmd_q.arg0.addr.slot && slot_status_q[s] == ECC_UNCORRECTABLE);
    end
  end

  always_comb begin
    case (cmd_q.arg0.word[1:0])
      2'd0: sel_word = sel_slot[WordW-1:0];
      2'd1: sel_word = sel_slot[2*WordW-1:WordW];
      default: sel_word = WordW'(sel_slot[SlotW-1:2*WordW]);
    endcase
  end

  // Decode the state of a slot written in raw mode, whose planted errors can reach it
  // An encoded slot is written as it stands, so its state field is the one the lookups see.
  fa_secded_dec #(
      .DataW (SlotDataW),
      .CheckW(SlotCheckW)
  ) u_written_dec (
      .data_i  (slot_data(sel_slot)),
      .check_i (sel_slot.ecc),
      .data_o  (written_data),
      .status_o(written_status)
  );

  assign new_state = cmd_q.arg0.raw ? slot_with_data(sel_slot, written_data).state : sel_slot.state;

  // An encoded slot write starts from the corrected bucket
  assign encoded_write = cmd_q.opcode == OPC_RAW_SLOT_WRITE && !cmd_q.arg0.raw;

  // Decide whether the op returns data
  assign op_waits_read = op_is_read(op_kind_q);

  // Repeat the raw TCAM word for each word position of the pair
  assign tcam_words = {(2 * TcamWords) {cmd_data_q}};

  // Merge words 3 and 4 for a raw write of either
  // The TCAM writes both words under one enable, so the word not named is read first and written
  // back as it was.
  assign tcam_word_bad = cmd_q.arg0.word > LastTcamWord;
  assign tcam_merge = cmd_q.opcode == OPC_RAW_TCAM_WRITE && cmd_q.arg0.word >= TcamHighWord;
  assign tcam_other_word = (cmd_q.arg0.word == TcamHighWord) ? LastTcamWord : TcamHighWord;
  assign tcam_write_word = tcam_merge ? TcamHighWord : cmd_q.arg0.word;

  // Select the merge on the data side, so that the image load keeps its six choices
  always_comb begin
    tcam_image = tcam_words;
    if (tcam_merge) begin
      for (int h = 0; h < 2; h++) begin
        tcam_image[h*TcamRawW+int'(tcam_other_word)*WordW+:WordW] = tcam_rdata_i;
      end
    end
  end

  // Name the raw words of a TCAM operation
  // A read names one word. A write names word groups, and group 3 holds words 3 and 4.
  always_comb begin
    tcam_mask = '0;
    if (op_kind_q == OP_TCAM_WRITE) begin
      tcam_mask[tcam_write_word] = 1'b1;
    end else if (tcam_merge) begin
      tcam_mask[tcam_other_word] = 1'b1;
    end else begin
      tcam_mask[cmd_q.arg0.word] = 1'b1;
    end
  end

  // Sequence one command at a time
  always_comb begin
    state_d    = state_q;
    op_kind_d  = op_kind_q;
    status_d   = status_q;
    unc_flag_d = unc_flag_q;
    cor_flag_d = cor_flag_q;
    data_en_d  = data_en_q;
    occ_inc_d  = occ_inc_q;
    occ_dec_d  = occ_dec_q;
    image_load = IMG_HOLD;
    image_low  = '0;

    unique case (state_q)
      ST_IDLE: begin
        if (start_i) begin
          state_d    = ST_PREP;
          status_d   = STATUS_DONE;
          unc_flag_d = 1'b0;
          cor_flag_d = 1'b0;
          data_en_d  = 1'b0;
          // Latch the partition set-up now, as only ARG0 to ARG4 are held.
          image_load = IMG_LOW;
          image_low  = cmd_part_cfg;
        end
      end

      ST_PREP: begin
        state_d = ST_DONE;
        if (!table_opcode(cmd_q.opcode)) begin
          status_d = STATUS_BAD_ARG;
        end else begin
          case (cmd_q.opcode)
            OPC_SETUP_PARTITION: begin
              if (part_pos_bad || part_profile_bad) begin
                status_d = STATUS_BAD_ARG;
              end else if (part_occupied) begin
                status_d = STATUS_PART_NOT_EMPTY;
              end else begin
                op_kind_d = OP_PART_WRITE;
                state_d   = ST_ISSUE;
              end
            end
            OPC_WRITE_ACTION: begin
              image_load = IMG_LOW;
              image_low  = LowW'(cmd_action_word);
              op_kind_d  = OP_ACTION_WRITE;
              state_d    = ST_ISSUE;
            end
            OPC_WRITE_DEFAULT: begin
              if (default_profile_bad) begin
                status_d = STATUS_BAD_ARG;
              end else begin
                image_load = IMG_LOW;
                image_low  = LowW'(cmd_action);
                op_kind_d  = OP_DEFAULT_WRITE;
                state_d    = ST_ISSUE;
              end
            end
            OPC_READ_ACTION: begin
              op_kind_d = OP_ACTION_READ;
              state_d   = ST_ISSUE;
            end
            OPC_RAW_SLOT_READ, OPC_RAW_SLOT_WRITE: begin
              if (cmd_q.arg0.word[1:0] > LastSlotWord) begin
                status_d = STATUS_BAD_ARG;
              end else begin
                op_kind_d = OP_BANK_READ;
                state_d   = ST_ISSUE;
              end
            end
            OPC_RAW_TCAM_READ: begin
              if (tcam_word_bad) begin
                status_d = STATUS_BAD_ARG;
              end else begin
                op_kind_d = OP_TCAM_READ;
                state_d   = ST_ISSUE;
              end
            end
            OPC_RAW_TCAM_WRITE: begin
              if (tcam_word_bad) begin
                status_d = STATUS_BAD_ARG;
              end else if (tcam_merge) begin
                op_kind_d = OP_TCAM_READ;
                state_d   = ST_ISSUE;
              end else begin
                image_load = IMG_TCAM;
                op_kind_d  = OP_TCAM_WRITE;
                state_d    = ST_ISSUE;
              end
            end
            OPC_SETUP_UDF: begin
              if (udf_profile_bad) begin
                status_d = STATUS_BAD_ARG;
              end else begin
                op_kind_d = OP_UDF_WRITE;
                state_d   = ST_ISSUE;
              end
            end
            OPC_RAW_RANGE_READ: begin
              image_load = IMG_LOW;
              image_low = LowW'({
                range_word1, range_cfg_i[range_idx].high, range_cfg_i[range_idx].low
              });
              data_en_d = 1'b1;
            end
            OPC_RAW_RANGE_WRITE: begin
              image_load = IMG_LOW;
              image_low  = LowW'(cmd_range_cfg);
              op_kind_d  = OP_RANGE_WRITE;
              state_d    = ST_ISSUE;
            end
            OPC_RAW_DIR_READ, OPC_RAW_DIR_WRITE, OPC_RAW_LINK_READ, OPC_RAW_LINK_WRITE: begin
              state_d = ST_DIR_REQ;
            end
            default: ;
          endcase
        end
      end

      ST_ISSUE: begin
        if (op_accept) begin
          op_kind_d = OP_NONE;
          state_d   = op_waits_read ? ST_WAIT_READ : ST_DONE;
        end
      end

      // Return an action word as stored, with its check bits in data1
      ST_WAIT_READ: begin
        // Select by the opcode alone, so that no return valid waits on another
        if (cmd_q.opcode == OPC_READ_ACTION) begin
          if (action_rd_valid_i) begin
            image_load = IMG_LOW;
            image_low[ActionW-1:0] = action_rdata_i.action;
            image_low[ApbDataW+:ActionCheckW] = action_rdata_i.ecc;
            unc_flag_d = action_status_i == ECC_UNCORRECTABLE;
            cor_flag_d = action_status_i == ECC_CORRECTED;
            data_en_d = 1'b1;
            state_d = ST_DONE;
          end
        end else if (cmd_q.opcode == OPC_RAW_TCAM_READ) begin
          if (tcam_rd_valid_i) begin
            image_load = IMG_LOW;
            image_low  = LowW'(tcam_rdata_i);
            data_en_d  = 1'b1;
            state_d    = ST_DONE;
          end
        end else if (cmd_q.opcode == OPC_RAW_TCAM_WRITE) begin
          if (tcam_rd_valid_i) begin
            image_load = IMG_TCAM;
            op_kind_d  = OP_TCAM_WRITE;
            state_d    = ST_ISSUE;
          end
        end else if (cmd_q.opcode inside {OPC_RAW_SLOT_READ, OPC_RAW_SLOT_WRITE}) begin
          // Take the stored bucket for a read or a raw write, the corrected one for an encoded
          // write. The corrected bucket and the statuses come one cycle after the stored one.
          if (bank_rd_valid_i && !encoded_write) begin
            image_load = IMG_BANK;
          end
          if (bank_dec_valid_i) begin
            if (encoded_write) begin
              image_load = IMG_DECODED;
            end
            state_d = (cmd_q.opcode == OPC_RAW_SLOT_WRITE) ? ST_PATCH : ST_EXTRACT;
          end
        end
      end

      ST_PATCH: begin
        image_load = IMG_SLOT;
        state_d    = ST_COUNT;
      end

      // Count the slot by its state before and after, as lookups decode it
      ST_COUNT: begin
        occ_inc_d = (old_state_q == SLOT_EMPTY) && (new_state != SLOT_EMPTY);
        occ_dec_d = (old_state_q != SLOT_EMPTY) && (new_state == SLOT_EMPTY);
        op_kind_d = OP_BANK_WRITE;
        state_d   = ST_ISSUE;
      end

      ST_EXTRACT: begin
        image_load = IMG_LOW;
        image_low  = LowW'(sel_word);
        unc_flag_d = sel_status == ECC_UNCORRECTABLE;
        cor_flag_d = sel_status == ECC_CORRECTED;
        data_en_d  = 1'b1;
        state_d    = ST_DONE;
      end

      ST_DIR_REQ: begin
        if (dir_req_ready_i) begin
          state_d = ST_DIR_WAIT;
        end
      end

      ST_DIR_WAIT: begin
        if (dir_done_i) begin
          // Stored words: the data from data0 on, the check bits in data2 or data1
          if (cmd_q.opcode == OPC_RAW_DIR_READ) begin
            image_load = IMG_LOW;
            image_low[DirEntryW-1:0] = dir_entry_word_i.entry;
            image_low[2*ApbDataW+:DirCheckW] = dir_entry_word_i.ecc;
            unc_flag_d = dir_entry_status_i == ECC_UNCORRECTABLE;
            cor_flag_d = dir_entry_status_i == ECC_CORRECTED;
            data_en_d = 1'b1;
          end else if (cmd_q.opcode == OPC_RAW_LINK_READ) begin
            image_load = IMG_LOW;
            image_low[LinkW-1:0] = dir_link_word_i.link;
            image_low[ApbDataW+:LinkCheckW] = dir_link_word_i.ecc;
            unc_flag_d = dir_link_status_i == ECC_UNCORRECTABLE;
            cor_flag_d = dir_link_status_i == ECC_CORRECTED;
            data_en_d = 1'b1;
          end
          state_d = ST_DONE;
        end
      end

      ST_DONE: begin
        if (cpl_ready_i) begin
          state_d = ST_IDLE;
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= ST_IDLE;
      op_kind_q  <= OP_NONE;
      status_q   <= STATUS_DONE;
      unc_flag_q <= 1'b0;
      cor_flag_q <= 1'b0;
      keep_q     <= '0;
      data_en_q  <= 1'b0;
      occ_inc_q  <= 1'b0;
      occ_dec_q  <= 1'b0;
    end else begin
      state_q    <= state_d;
      op_kind_q  <= op_kind_d;
      status_q   <= status_d;
      unc_flag_q <= unc_flag_d;
      cor_flag_q <= cor_flag_d;
      if (state_q == ST_PATCH) begin
        keep_q <= keep_d;
      end
      data_en_q <= data_en_d;
      occ_inc_q <= occ_inc_d;
      occ_dec_q <= occ_dec_d;
    end
  end

  // Hold the command fields
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_q.opcode <= OPC_NOP;
      cmd_q.arg0   <= '0;
    end else if (start_i) begin
      cmd_q.opcode          <= cmd_i.opcode;
      cmd_q.arg0.link_tcam  <= cmd_i.args[0][LinkTcamBit];
      cmd_q.arg0.raw        <= cmd_i.args[0][RawBit];
      cmd_q.arg0.action_raw <= cmd_i.args[0][ActionRawBit];
      cmd_q.arg0.word       <= cmd_i.args[0][WordLsb+:WordFieldW];
      cmd_q.arg0.udf_cfg    <= cmd_udf_cfg;
      cmd_q.arg0.addr       <= cmd_i.args[0][SlotAddrW-1:0];
    end
  end

  // Hold the command data
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      cmd_tag_q  <= cmd_i.tag;
      cmd_data_q <= cmd_i.args[4:1];
    end
  end

  // Load the image register
  always_comb begin
    patched_bucket = image_bucket;
    patched_bucket[cmd_q.arg0.addr.slot] = new_slot;

    image_d = image_q;
    case (image_load)
      IMG_LOW:     image_d[LowW-1:0] = image_low;
      IMG_BANK:    image_d = bank_rdata_i[cmd_q.arg0.addr.bank];
      IMG_DECODED: image_d = bank_dec_rdata_i[cmd_q.arg0.addr.bank];
      IMG_SLOT:    image_d = patched_bucket;
      IMG_TCAM:    image_d = tcam_image;
      default:     ;
    endcase
  end

  always_ff @(posedge clk_i) begin
    image_q <= image_d;
  end

  // Keep the decoder outcome of each slot of the bucket read, and the addressed slot's state
  assign read_bucket = fa_bucket_t'(bank_dec_rdata_i[cmd_q.arg0.addr.bank]);

  always_ff @(posedge clk_i) begin
    if (state_q == ST_WAIT_READ && bank_dec_valid_i) begin
      slot_status_q <= bank_dec_status_i[cmd_q.arg0.addr.bank];
      old_state_q   <= read_bucket[cmd_q.arg0.addr.slot].state;
    end
  end

  assign op_wdata_o = image_q;
  assign op_keep_o  = keep_q;

  // Build the op
  assign op_valid_o = state_q == ST_ISSUE;
  assign op_accept  = op_valid_o && op_ready_i;

  always_comb begin
    op_o = '0;
    if (op_valid_o) begin
      op_o.kind  = op_kind_q;
      op_o.index = RuleW'(cmd_q.arg0.addr) & op_index_mask(op_kind_q);
      if (op_kind_q inside {OP_BANK_READ, OP_BANK_WRITE}) begin
        op_o.bank_mask[cmd_q.arg0.addr.bank] = 1'b1;
        op_o.bucket = {NumBanks{cmd_q.arg0.addr.bucket}};
      end
      if (op_kind_q inside {OP_TCAM_READ, OP_TCAM_WRITE}) begin
        op_o.word_mask = 8'(tcam_mask);
      end
      // Carry a chunk configuration to S1 in the index and the word mask
      if (op_kind_q == OP_UDF_WRITE) begin
        op_o.index     = RuleW'({udf_profile, udf_chunk});
        op_o.word_mask = cmd_q.arg0.udf_cfg;
      end
    end
  end

  // Report the occupancy change of a slot write
  always_comb begin
    op_occ_delta_o = '0;
    if (op_kind_q == OP_BANK_WRITE && occ_inc_q) begin
      op_occ_delta_o = 4'sd1;
    end else if (op_kind_q == OP_BANK_WRITE && occ_dec_q) begin
      op_occ_delta_o = -4'sd1;
    end
  end

  // Set a reference count with the checker write
  assign raw_count_we_o = op_accept && op_kind_q == OP_RANGE_WRITE;
  assign raw_index_o = range_idx;
  assign raw_count_o = arg1[HighHalfLsb+:RefCountW];

  // Read or write a directory entry or a link word
  // ARG0 bit 24 selects raw mode for both writes. In encoded mode the directory computes the
  // check bits, and a TCAM link has none.
  always_comb begin
    unique case (cmd_q.opcode)
      OPC_RAW_DIR_WRITE:  dir_req_op_o = DIR_OP_WRITE;
      OPC_RAW_LINK_READ:  dir_req_op_o = DIR_OP_LINK_READ;
      OPC_RAW_LINK_WRITE: dir_req_op_o = DIR_OP_LINK_WRITE;
      default:            dir_req_op_o = DIR_OP_READ;
    endcase
  end

  assign dir_req_valid_o = state_q == ST_DIR_REQ;
  assign dir_req_rule_o = cmd_q.arg0.addr;
  assign dir_req_entry_o = fa_dir_entry_t'({
    arg2[DirEntryW-ApbDataW-1:0], cmd_data_q[ApbDataW-1:0]
  });
  assign dir_req_raw_o = cmd_q.arg0.raw;
  assign dir_req_check_o = cmd_q.opcode == OPC_RAW_DIR_WRITE ? arg3 : arg2[LinkCheckW-1:0];
  assign dir_req_link_o = fa_link_t'(cmd_data_q[LinkW-1:0]);
  assign dir_req_addr_o = '{
          is_tcam: cmd_q.arg0.link_tcam,
          addr: cmd_q.arg0.link_tcam ? SlotAddrW'(cmd_q.arg0.addr[TcamIdxW-1:0]) : cmd_q.arg0.addr
      };

  // Drive status and completion
  assign busy_o = state_q != ST_IDLE;

  assign cpl_valid_o = state_q == ST_DONE;
  always_comb begin
    cpl_o                     = '0;
    cpl_o.opcode              = cmd_q.opcode;
    cpl_o.tag                 = cmd_tag_q;
    cpl_o.status              = status_q;
    cpl_o.flags.uncorrectable = unc_flag_q;
    cpl_o.flags.corrected     = cor_flag_q;
    cpl_o.data                = data_en_q ? image_q[WordW-1:0] : '0;
  end

  // Assertions
  logic [SlotsPerBucket-1:0] uncorrectable_others;
  logic [SlotsPerBucket-1:0] corrected_others;
  logic                      slot_write;
  logic                      tcam_op;

  // Find the other slots of the bucket that decoded with an error
  always_comb begin
    for (int s = 0; s < SlotsPerBucket; s++) begin
      uncorrectable_others[s] = slot_status_q[s] == ECC_UNCORRECTABLE &&
          SlotIdxW'(s) != cmd_q.arg0.addr.slot;
      corrected_others[s] = slot_status_q[s] == ECC_CORRECTED &&
          SlotIdxW'(s) != cmd_q.arg0.addr.slot;
    end
  end

  assign slot_write = op_valid_o && op_kind_q == OP_BANK_WRITE;
  assign tcam_op = op_valid_o && op_kind_q inside {OP_TCAM_READ, OP_TCAM_WRITE};

  `FA_ASSERT(StartWhenIdle, start_i |-> state_q == ST_IDLE, clk_i, rst_ni)
  `FA_ASSERT(TableOpHeld, op_valid_o && !op_ready_i |=> op_valid_o && $stable(op_o) && $stable
                          (op_wdata_o) && $stable(op_keep_o), clk_i, rst_ni)
  `FA_ASSERT(TableOpKinds, op_valid_o |-> !(op_kind_q inside {OP_COUNTER, OP_POLICER, OP_DSCP_MAP}),
             clk_i, rst_ni)
  `FA_ASSERT(RawWriteKeepsAll, slot_write && cmd_q.arg0.raw |-> op_keep_o == '1, clk_i, rst_ni)
  `FA_ASSERT(EncodedWriteKeeps,
             slot_write && !cmd_q.arg0.raw |-> op_keep_o == uncorrectable_others, clk_i, rst_ni)
  // Bank, TCAM and action reads return inside the settle window
  `FA_ASSERT(ReadReturnsInWindow, state_q == ST_WAIT_READ |-> settling_i, clk_i, rst_ni)
  `FA_ASSERT(DirDoneOnlyWhenAsked, dir_done_i && busy_o |-> state_q == ST_DIR_WAIT, clk_i, rst_ni)
  `FA_ASSERT(TableCplHeld, cpl_valid_o && !cpl_ready_i |=> cpl_valid_o && $stable(cpl_o), clk_i,
             rst_ni)
  `FA_ASSERT(CplKnownWhenValid, cpl_valid_o |-> !$isunknown(cpl_o), clk_i, rst_ni)
  `FA_COVER(SlotWriteDone, cpl_valid_o && cpl_o.opcode == OPC_RAW_SLOT_WRITE, clk_i, rst_ni)
  `FA_COVER(RawWriteKeepsCorrected,
            slot_write && op_ready_i && cmd_q.arg0.raw && corrected_others != '0, clk_i, rst_ni)
  `FA_COVER(EncodedWriteKeepsUncorrectable,
            op_accept && op_kind_q == OP_BANK_WRITE && !cmd_q.arg0.raw && op_keep_o != '0, clk_i,
            rst_ni)
  `FA_COVER(CorrectedSlotRead, cpl_valid_o && cmd_q.opcode == OPC_RAW_SLOT_READ && cor_flag_q,
            clk_i, rst_ni)
  `FA_COVER(CorrectedDirRead,
            cpl_valid_o && cmd_q.opcode inside {OPC_RAW_DIR_READ, OPC_RAW_LINK_READ} && cor_flag_q,
            clk_i, rst_ni)
  `FA_ASSERT(NoReservedDefault,
             op_valid_o && op_kind_q == OP_DEFAULT_WRITE |-> !default_profile_bad, clk_i, rst_ni)
  `FA_ASSERT(NoReservedPartition,
             op_valid_o && op_kind_q == OP_PART_WRITE |-> !part_profile_bad, clk_i, rst_ni)
  `FA_COVER(ReservedDefaultRefused,
            cpl_valid_o && cmd_q.opcode == OPC_WRITE_DEFAULT && status_q == STATUS_BAD_ARG, clk_i,
            rst_ni)
  `FA_COVER(ReservedPartitionRefused,
            state_q == ST_PREP && cmd_q.opcode == OPC_SETUP_PARTITION && part_profile_bad, clk_i,
            rst_ni)
  `FA_COVER(UnknownOpcode, cpl_valid_o && !table_opcode(cmd_q.opcode), clk_i, rst_ni)
  `FA_ASSERT(NoReservedUdf, op_valid_o && op_kind_q == OP_UDF_WRITE |-> !udf_profile_bad, clk_i,
             rst_ni)
  `FA_ASSERT_KNOWN(UdfCfgKnown, cmd_q.arg0.udf_cfg, clk_i, rst_ni)
`ifndef SYNTHESIS
  logic udf_sent_q;

  // Note whether the command's chunk write has entered the pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      udf_sent_q <= 1'b0;
    end else if (start_i) begin
      udf_sent_q <= 1'b0;
    end else if (op_accept && op_kind_q == OP_UDF_WRITE) begin
      udf_sent_q <= 1'b1;
    end
  end

  `FA_ASSERT(
      UdfCplAfterOp,
      cpl_valid_o && cmd_q.opcode == OPC_SETUP_UDF |-> udf_sent_q == (status_q == STATUS_DONE),
      clk_i, rst_ni)
`endif
  `FA_ASSERT(TcamWordInEntry, tcam_op |-> !tcam_word_bad && $onehot(tcam_mask), clk_i, rst_ni)
  `FA_ASSERT(TcamMergeReadsOther,
             tcam_op && op_kind_q == OP_TCAM_READ && tcam_merge |-> tcam_mask[tcam_other_word],
             clk_i, rst_ni)
  `FA_ASSERT(TcamMergeWritesBoth,
             tcam_op && op_kind_q == OP_TCAM_WRITE && tcam_merge |-> tcam_mask[TcamHighWord],
             clk_i, rst_ni)
  `FA_COVER(ReservedUdfRefused,
            cpl_valid_o && cmd_q.opcode == OPC_SETUP_UDF && status_q == STATUS_BAD_ARG, clk_i,
            rst_ni)
  `FA_COVER(TcamWordRefused, cpl_valid_o && tcam_word_bad && status_q == STATUS_BAD_ARG, clk_i,
            rst_ni)
  `FA_COVER(TcamMergedWrite, op_accept && op_kind_q == OP_TCAM_WRITE && tcam_merge, clk_i, rst_ni)

endmodule
