// Counter and policer commands

`include "fa_assert.svh"

module fa_meter_cmd
  import fa_pkg::*;
#(
    localparam int unsigned WordW = 128
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // Command and completion
    input  logic                         start_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Argument bits outside a command's defined fields are ignored by definition.
    input  fa_cmd_t                      cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                         busy_o,
    output logic                         cpl_valid_o,
    output fa_cpl_t                      cpl_o,
    input  logic                         cpl_ready_i,
    // Pipeline operations
    output logic                         op_valid_o,
    output fa_op_t                       op_o,
    input  logic                         op_ready_i,
    output logic           [BucketW-1:0] op_wdata_o,
    // Read returns
    input  logic                         cnt_rd_valid_i,
    input  fa_cnt_pair_t                 cnt_rdata_i,
    input  fa_ecc_status_e               cnt_status_i,
    input  fa_cnt_word_t                 cnt_raw_i,
    input  logic                         pol_rd_valid_i,
    input  fa_pol_tokens_t               pol_rdata_i
);

  localparam int unsigned DataW = CntWordW;
  localparam int unsigned SelectBit = 16;
  localparam int unsigned SatPacketsBit = 17;
  localparam int unsigned SatBytesBit = 18;
  localparam int unsigned ErrorBit = 19;
  localparam int unsigned CheckArg = 5;
  localparam int unsigned CheckArgW = 2 * CntCheckW;
  localparam int unsigned PrecolorLsb = 8;
  localparam int unsigned BurstLsb = 2 * ApbDataW;
  localparam int unsigned PeakBurstLsb = 3 * ApbDataW;
  localparam int unsigned RateShift = 8;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_PREP,
    ST_ISSUE,
    ST_WAIT_READ,
    ST_CHECK,
    ST_DONE
  } state_e;

  // ARG0 bit 16 is the raw mode of RAW_CNT_WRITE, the word of RAW_CNT_READ, the color-aware
  // bit of WRITE_POLICER and the PCP map select of WRITE_DSCP_COLOR.
  typedef struct packed {
    logic             error;
    logic             sat_bytes;
    logic             sat_packets;
    logic             select;
    logic [RuleW-1:0] index;
    fa_opcode_e       opcode;
  } held_cmd_t;

  function automatic fa_cnt_op_e counter_op(fa_opcode_e opcode);
    case (opcode)
      OPC_READ_CNT:       return CNT_READ;
      OPC_READ_CLEAR_CNT: return CNT_READ_CLEAR;
      OPC_RAW_CNT_WRITE:  return CNT_WRITE;
      OPC_RAW_CNT_READ:   return CNT_RAW_READ;
      default:            return CNT_CLEAR;
    endcase
  endfunction

  // Check a policer configuration at the pop, so the compares have a cycle of their own
  // CBS * 2^24 > CIR * (2^32 - 1) holds exactly when CBS >= CIR * 2^8, because CBS is below
  // 2^24, so each bucket needs only a compare with the rate shifted by 8 bits.
  function automatic logic policer_cfg_bad(logic [RateW-1:0] cir, logic [RateW-1:0] pir,
                                           logic [BurstW-1:0] cbs, logic [BurstW-1:0] pbs);
    return pir < cir || cbs == '0 || pbs == '0 ||
        (RateW + RateShift)'(cbs) >= {cir, RateShift'(0)} ||
        (RateW + RateShift)'(pbs) >= {pir, RateShift'(0)};
  endfunction

  state_e                              state_q;
  state_e                              state_d;
  held_cmd_t                           cmd_q;
  logic           [               7:0] cmd_tag_q;
  logic           [         WordW-1:0] cmd_data_q;
  logic           [     CheckArgW-1:0] cmd_check_q;
  logic                                pol_cfg_bad_q;
  fa_op_kind_e                         op_kind_q;
  fa_op_kind_e                         op_kind_d;
  fa_status_e                          status_q;
  fa_status_e                          status_d;
  logic                                unc_flag_q;
  logic                                unc_flag_d;
  logic                                cor_flag_q;
  logic                                cor_flag_d;
  logic                                sat_packets_q;
  logic                                sat_packets_d;
  logic                                sat_bytes_q;
  logic                                sat_bytes_d;
  logic                                data_en_q;
  logic                                data_en_d;
  logic                                data_load;
  logic           [         DataW-1:0] data_d;
  logic           [         DataW-1:0] data_q;
  logic                                op_accept;
  logic                                op_waits_read;
  fa_cnt_pair_t                        cmd_cnt_pair;
  fa_cnt_word_t                        cmd_cnt_word;
  fa_pol_cfg_t                         cmd_pol_cfg;
  fa_color_e                           cmd_precolor;
  fa_cnt_word_t                        raw_word;
  fa_ecc_status_e                      packet_status;
  fa_ecc_status_e                      byte_status;
  fa_ecc_status_e                      word_status;
  logic           [         DataW-1:0] raw_data;

  // A raw read returns the stored bits, so only the outcome of each decoder is used.
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [CntPacketDataW-1:0] packet_corrected;
  logic           [  CntByteDataW-1:0] byte_corrected;
  /* verilator lint_on UNUSEDSIGNAL */

  // Build the write data of a raw counter write and of a policer write
  // An encoded write hands the counter the pair, which computes the check bits, and a raw one
  // the stored word with the check bits of ARG5.
  assign cmd_cnt_pair = '{
          sat_packets: cmd_q.sat_packets,
          sat_bytes: cmd_q.sat_bytes,
          error: cmd_q.error,
          bytes: cmd_data_q[CounterW+:CounterW],
          packets: cmd_data_q[CounterW-1:0]
      };

  assign cmd_cnt_word = '{
          byte_ecc: cmd_check_q[CntCheckW+:CntCheckW],
          error: cmd_q.error,
          sat_bytes: cmd_q.sat_bytes,
          bytes: cmd_data_q[CounterW+:CounterW],
          packet_ecc: cmd_check_q[CntCheckW-1:0],
          sat_packets: cmd_q.sat_packets,
          packets: cmd_data_q[CounterW-1:0]
      };

  assign cmd_pol_cfg = '{
          aware: cmd_q.select,
          pbs: cmd_data_q[PeakBurstLsb+:BurstW],
          cbs: cmd_data_q[BurstLsb+:BurstW],
          pir: cmd_data_q[ApbDataW+:RateW],
          cir: cmd_data_q[0+:RateW]
      };

  assign cmd_precolor = fa_color_e'(cmd_q.index[PrecolorLsb+:2]);

  // Decode the word of a raw counter read, held in the data register
  assign raw_word = fa_cnt_word_t'(data_q);

  fa_secded_dec #(
      .DataW (CntPacketDataW),
      .CheckW(CntCheckW)
  ) u_packet_dec (
      .data_i  ({raw_word.sat_packets, raw_word.packets}),
      .check_i (raw_word.packet_ecc),
      .data_o  (packet_corrected),
      .status_o(packet_status)
  );

  fa_secded_dec #(
      .DataW (CntByteDataW),
      .CheckW(CntCheckW)
  ) u_byte_dec (
      .data_i  ({raw_word.error, raw_word.sat_bytes, raw_word.bytes}),
      .check_i (raw_word.byte_ecc),
      .data_o  (byte_corrected),
      .status_o(byte_status)
  );

  // Place the stored bits of the selected word: count in data0 and data1, flags and check bits
  // in data2
  always_comb begin
    raw_data = '0;
    if (cmd_q.select) begin
      raw_data[CounterW-1:0] = raw_word.bytes;
      raw_data[CounterW] = raw_word.sat_bytes;
      raw_data[CounterW+1] = raw_word.error;
      raw_data[CounterW+CntCheckW+:CntCheckW] = raw_word.byte_ecc;
      word_status = byte_status;
    end else begin
      raw_data[CounterW-1:0] = raw_word.packets;
      raw_data[CounterW] = raw_word.sat_packets;
      raw_data[CounterW+CntCheckW+:CntCheckW] = raw_word.packet_ecc;
      word_status = packet_status;
    end
  end

  // Decide whether the op returns data
  assign op_waits_read = (op_kind_q == OP_COUNTER && cmd_q.opcode != OPC_RAW_CNT_WRITE) ||
      (op_kind_q == OP_POLICER && cmd_q.opcode == OPC_READ_POLICER);

  // Sequence one command
  always_comb begin
    state_d       = state_q;
    op_kind_d     = op_kind_q;
    status_d      = status_q;
    unc_flag_d    = unc_flag_q;
    cor_flag_d    = cor_flag_q;
    sat_packets_d = sat_packets_q;
    sat_bytes_d   = sat_bytes_q;
    data_en_d     = data_en_q;
    data_load     = 1'b0;
    data_d        = '0;

    unique case (state_q)
      ST_IDLE: begin
        if (start_i) begin
          status_d      = STATUS_DONE;
          unc_flag_d    = 1'b0;
          cor_flag_d    = 1'b0;
          sat_packets_d = 1'b0;
          sat_bytes_d   = 1'b0;
          data_en_d     = 1'b0;
          state_d       = ST_PREP;
        end
      end

      // Pick the operation and load its write data
      ST_PREP: begin
        state_d = ST_ISSUE;
        unique case (cmd_q.opcode)
          OPC_READ_CNT, OPC_READ_CLEAR_CNT, OPC_RAW_CNT_READ: op_kind_d = OP_COUNTER;
          OPC_RAW_CNT_WRITE: begin
            data_load = 1'b1;
            data_d    = cmd_q.select ? cmd_cnt_word : DataW'(cmd_cnt_pair);
            op_kind_d = OP_COUNTER;
          end
          OPC_WRITE_POLICER: begin
            if (pol_cfg_bad_q) begin
              status_d = STATUS_BAD_ARG;
              state_d  = ST_DONE;
            end else begin
              data_load = 1'b1;
              data_d    = DataW'(cmd_pol_cfg);
              op_kind_d = OP_POLICER;
            end
          end
          OPC_WRITE_DSCP_COLOR: op_kind_d = OP_DSCP_MAP;
          default: op_kind_d = OP_POLICER;
        endcase
      end

      ST_ISSUE: begin
        if (op_accept) begin
          op_kind_d = OP_NONE;
          state_d   = op_waits_read ? ST_WAIT_READ : ST_DONE;
        end
      end

      // Counter reads return in S12 and policer reads in S19
      // A counter read reports the sticky error flag as it was read, or an uncorrectable pair.
      ST_WAIT_READ: begin
        if (cnt_rd_valid_i && cmd_q.opcode == OPC_RAW_CNT_READ) begin
          data_load = 1'b1;
          data_d    = cnt_raw_i;
          state_d   = ST_CHECK;
        end else if (cnt_rd_valid_i && cmd_q.opcode != OPC_READ_POLICER) begin
          data_load     = 1'b1;
          data_d        = DataW'(cnt_rdata_i);
          unc_flag_d    = cnt_rdata_i.error || cnt_status_i == ECC_UNCORRECTABLE;
          cor_flag_d    = cnt_status_i == ECC_CORRECTED;
          sat_packets_d = cnt_rdata_i.sat_packets;
          sat_bytes_d   = cnt_rdata_i.sat_bytes;
          data_en_d     = 1'b1;
          state_d       = ST_DONE;
        end else if (pol_rd_valid_i && cmd_q.opcode == OPC_READ_POLICER) begin
          // Tc in data0 and data1, Tp in data2 and data3, each high half zero-extended
          data_load = 1'b1;
          data_d    = DataW'({16'b0, pol_rdata_i.tp, 16'b0, pol_rdata_i.tc});
          data_en_d = 1'b1;
          state_d   = ST_DONE;
        end
      end

      // Decode the stored word of a raw read from the data register
      ST_CHECK: begin
        data_load  = 1'b1;
        data_d     = raw_data;
        unc_flag_d = word_status == ECC_UNCORRECTABLE;
        cor_flag_d = word_status == ECC_CORRECTED;
        data_en_d  = 1'b1;
        state_d    = ST_DONE;
      end

      ST_DONE: begin
        if (cpl_ready_i) begin
          state_d = ST_IDLE;
        end
      end

      default: state_d = ST_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= ST_IDLE;
      op_kind_q     <= OP_NONE;
      status_q      <= STATUS_DONE;
      unc_flag_q    <= 1'b0;
      cor_flag_q    <= 1'b0;
      sat_packets_q <= 1'b0;
      sat_bytes_q   <= 1'b0;
      data_en_q     <= 1'b0;
      pol_cfg_bad_q <= 1'b0;
      cmd_q         <= '{opcode: OPC_NOP, default: '0};
    end else begin
      state_q       <= state_d;
      op_kind_q     <= op_kind_d;
      status_q      <= status_d;
      unc_flag_q    <= unc_flag_d;
      cor_flag_q    <= cor_flag_d;
      sat_packets_q <= sat_packets_d;
      sat_bytes_q   <= sat_bytes_d;
      data_en_q     <= data_en_d;
      if (start_i) begin
        pol_cfg_bad_q <= policer_cfg_bad(
            cmd_i.args[1], cmd_i.args[2], cmd_i.args[3][BurstW-1:0], cmd_i.args[4][BurstW-1:0]
        );
        cmd_q <= '{
            error: cmd_i.args[0][ErrorBit],
            sat_bytes: cmd_i.args[0][SatBytesBit],
            sat_packets: cmd_i.args[0][SatPacketsBit],
            select: cmd_i.args[0][SelectBit],
            index: cmd_i.args[0][RuleW-1:0],
            opcode: cmd_i.opcode
        };
      end
    end
  end

  // Hold the command data and the operation's write data
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      cmd_tag_q   <= cmd_i.tag;
      cmd_data_q  <= cmd_i.args[4:1];
      cmd_check_q <= cmd_i.args[CheckArg][CheckArgW-1:0];
    end
    if (data_load) begin
      data_q <= data_d;
    end
  end

  assign op_wdata_o = BucketW'(data_q);

  // Build the op
  assign op_valid_o = state_q == ST_ISSUE;
  assign op_accept  = op_valid_o && op_ready_i;

  always_comb begin
    op_o = '0;
    if (op_valid_o) begin
      op_o.kind = op_kind_q;
      unique case (op_kind_q)
        OP_COUNTER: begin
          op_o.index = cmd_q.index;
          op_o.word_mask = {
            4'b0, cmd_q.opcode == OPC_RAW_CNT_WRITE && cmd_q.select, counter_op(cmd_q.opcode)
          };
        end
        OP_POLICER: begin
          op_o.index     = RuleW'(cmd_q.index[PolicerIdxW-1:0]);
          op_o.word_mask = 8'(cmd_q.opcode == OPC_READ_POLICER ? POL_READ : POL_WRITE);
        end
        default: begin
          op_o.index     = cmd_q.select ? RuleW'(cmd_q.index[PcpW-1:0]) :
              RuleW'(cmd_q.index[DscpW-1:0]);
          op_o.word_mask = {5'b0, cmd_q.select, cmd_precolor};
        end
      endcase
    end
  end

  // Drive the completion
  assign busy_o = state_q != ST_IDLE;
  assign cpl_valid_o = state_q == ST_DONE;

  always_comb begin
    cpl_o                     = '0;
    cpl_o.opcode              = cmd_q.opcode;
    cpl_o.tag                 = cmd_tag_q;
    cpl_o.status              = status_q;
    cpl_o.flags.uncorrectable = unc_flag_q;
    cpl_o.flags.corrected     = cor_flag_q;
    cpl_o.flags.sat_packets   = sat_packets_q;
    cpl_o.flags.sat_bytes     = sat_bytes_q;
    cpl_o.data                = data_en_q ? data_q[WordW-1:0] : '0;
  end

  // Assertions
  logic meter_opcode;

  assign meter_opcode = cmd_i.opcode inside {OPC_READ_CLEAR_CNT, OPC_READ_CNT, OPC_RAW_CNT_WRITE,
                                             OPC_RAW_CNT_READ, OPC_READ_POLICER, OPC_WRITE_POLICER,
                                             OPC_WRITE_DSCP_COLOR};

  `FA_ASSERT(StartWhenIdle, start_i |-> state_q == ST_IDLE, clk_i, rst_ni)
  `FA_ASSERT(MeterOpcodeOnly, start_i |-> meter_opcode, clk_i, rst_ni)
  `FA_ASSERT(MeterOpHeld, op_valid_o && !op_ready_i |=> op_valid_o && $stable(op_o) && $stable
                          (op_wdata_o), clk_i, rst_ni)
  `FA_ASSERT(MeterOpKinds, op_valid_o |-> op_kind_q inside {OP_COUNTER, OP_POLICER, OP_DSCP_MAP},
             clk_i, rst_ni)
  `FA_ASSERT(CounterReadOnlyWhenAsked,
             cnt_rd_valid_i |-> state_q == ST_WAIT_READ && cmd_q.opcode != OPC_READ_POLICER, clk_i,
             rst_ni)
  `FA_ASSERT(PolicerReadOnlyWhenAsked,
             pol_rd_valid_i |-> state_q == ST_WAIT_READ && cmd_q.opcode == OPC_READ_POLICER, clk_i,
             rst_ni)
  `FA_ASSERT(
      PolicerWriteChecked,
      op_accept && op_kind_q == OP_POLICER && cmd_q.opcode == OPC_WRITE_POLICER |-> !pol_cfg_bad_q,
      clk_i, rst_ni)
  `FA_ASSERT(MeterCplHeld, cpl_valid_o && !cpl_ready_i |=> cpl_valid_o && $stable(cpl_o), clk_i,
             rst_ni)
  `FA_ASSERT_KNOWN(MeterControlKnown, {busy_o, cpl_valid_o, op_valid_o}, clk_i, rst_ni)
  `FA_COVER(PolicerWriteRefused,
            cpl_valid_o && cmd_q.opcode == OPC_WRITE_POLICER && status_q == STATUS_BAD_ARG, clk_i,
            rst_ni)
  `FA_COVER(SaturatedPairRead, cpl_valid_o && data_en_q && (sat_packets_q || sat_bytes_q), clk_i,
            rst_ni)
  `FA_COVER(
      RawCounterWrite,
      op_accept && op_kind_q == OP_COUNTER && cmd_q.opcode == OPC_RAW_CNT_WRITE && cmd_q.select,
      clk_i, rst_ni)
  `FA_COVER(CorrectedPairRead,
            cpl_valid_o && cmd_q.opcode inside {OPC_READ_CNT, OPC_READ_CLEAR_CNT} && cor_flag_q,
            clk_i, rst_ni)
  `FA_COVER(UncorrectableWordRead, cpl_valid_o && cmd_q.opcode == OPC_RAW_CNT_READ && unc_flag_q,
            clk_i, rst_ni)

endmodule
