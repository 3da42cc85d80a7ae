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
    input  logic                         pol_rd_valid_i,
    input  fa_pol_tokens_t               pol_rdata_i
);

  localparam int unsigned DataW = $bits(fa_cnt_pair_t);
  localparam int unsigned FlipBit = 16;
  localparam int unsigned SatPacketsBit = 17;
  localparam int unsigned SatBytesBit = 18;
  localparam int unsigned PrecolorLsb = 8;
  localparam int unsigned BurstLsb = 2 * ApbDataW;
  localparam int unsigned PeakBurstLsb = 3 * ApbDataW;
  localparam int unsigned RateShift = 8;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_PREP,
    ST_ISSUE,
    ST_WAIT_READ,
    ST_DONE
  } state_e;

  typedef struct packed {
    logic             sat_bytes;
    logic             sat_packets;
    logic             flip;
    logic [RuleW-1:0] index;
    fa_opcode_e       opcode;
  } held_cmd_t;

  function automatic fa_cnt_op_e counter_op(fa_opcode_e opcode);
    case (opcode)
      OPC_READ_CNT:       return CNT_READ;
      OPC_READ_CLEAR_CNT: return CNT_READ_CLEAR;
      OPC_RAW_CNT_WRITE:  return CNT_WRITE;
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

  state_e                   state_q;
  state_e                   state_d;
  held_cmd_t                cmd_q;
  logic         [      7:0] cmd_tag_q;
  logic         [WordW-1:0] cmd_data_q;
  logic                     pol_cfg_bad_q;
  fa_op_kind_e              op_kind_q;
  fa_op_kind_e              op_kind_d;
  fa_status_e               status_q;
  fa_status_e               status_d;
  logic                     parity_bad_q;
  logic                     parity_bad_d;
  logic                     sat_packets_q;
  logic                     sat_packets_d;
  logic                     sat_bytes_q;
  logic                     sat_bytes_d;
  logic                     data_en_q;
  logic                     data_en_d;
  logic                     data_load;
  logic         [DataW-1:0] data_d;
  logic         [DataW-1:0] data_q;
  logic                     op_accept;
  logic                     op_waits_read;
  fa_cnt_pair_t             cmd_cnt_pair;
  fa_pol_cfg_t              cmd_pol_cfg;
  fa_color_e                cmd_precolor;

  // Build the write data of a raw counter write and of a policer write
  // ARG0 bit 16 is the parity flip of a raw counter write and the color-aware bit of a policer
  // write.
  assign cmd_cnt_pair = '{
          sat_packets: cmd_q.sat_packets,
          sat_bytes: cmd_q.sat_bytes,
          parity: cmd_q.flip,
          bytes: cmd_data_q[CounterW+:CounterW],
          packets: cmd_data_q[CounterW-1:0]
      };

  assign cmd_pol_cfg = '{
          aware: cmd_q.flip,
          pbs: cmd_data_q[PeakBurstLsb+:BurstW],
          cbs: cmd_data_q[BurstLsb+:BurstW],
          pir: cmd_data_q[ApbDataW+:RateW],
          cir: cmd_data_q[0+:RateW]
      };

  assign cmd_precolor = fa_color_e'(cmd_q.index[PrecolorLsb+:2]);

  // Decide whether the op returns data
  assign op_waits_read = (op_kind_q == OP_COUNTER && cmd_q.opcode != OPC_RAW_CNT_WRITE) ||
      (op_kind_q == OP_POLICER && cmd_q.opcode == OPC_READ_POLICER);

  // Sequence one command
  always_comb begin
    state_d       = state_q;
    op_kind_d     = op_kind_q;
    status_d      = status_q;
    parity_bad_d  = parity_bad_q;
    sat_packets_d = sat_packets_q;
    sat_bytes_d   = sat_bytes_q;
    data_en_d     = data_en_q;
    data_load     = 1'b0;
    data_d        = '0;

    unique case (state_q)
      ST_IDLE: begin
        if (start_i) begin
          status_d      = STATUS_DONE;
          parity_bad_d  = 1'b0;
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
          OPC_READ_CNT, OPC_READ_CLEAR_CNT: op_kind_d = OP_COUNTER;
          OPC_RAW_CNT_WRITE: begin
            data_load = 1'b1;
            data_d    = cmd_cnt_pair;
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
      ST_WAIT_READ: begin
        if (cnt_rd_valid_i && cmd_q.opcode != OPC_READ_POLICER) begin
          data_load     = 1'b1;
          data_d        = cnt_rdata_i;
          parity_bad_d  = cnt_rdata_i.parity;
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
      parity_bad_q  <= 1'b0;
      sat_packets_q <= 1'b0;
      sat_bytes_q   <= 1'b0;
      data_en_q     <= 1'b0;
      pol_cfg_bad_q <= 1'b0;
      cmd_q         <= '{opcode: OPC_NOP, default: '0};
    end else begin
      state_q       <= state_d;
      op_kind_q     <= op_kind_d;
      status_q      <= status_d;
      parity_bad_q  <= parity_bad_d;
      sat_packets_q <= sat_packets_d;
      sat_bytes_q   <= sat_bytes_d;
      data_en_q     <= data_en_d;
      if (start_i) begin
        pol_cfg_bad_q <= policer_cfg_bad(
            cmd_i.args[1], cmd_i.args[2], cmd_i.args[3][BurstW-1:0], cmd_i.args[4][BurstW-1:0]
        );
        cmd_q <= '{
            sat_bytes: cmd_i.args[0][SatBytesBit],
            sat_packets: cmd_i.args[0][SatPacketsBit],
            flip: cmd_i.args[0][FlipBit],
            index: cmd_i.args[0][RuleW-1:0],
            opcode: cmd_i.opcode
        };
      end
    end
  end

  // Hold the command data and the operation's write data
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      cmd_tag_q  <= cmd_i.tag;
      cmd_data_q <= cmd_i.args[4:1];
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
          op_o.index     = cmd_q.index;
          op_o.word_mask = 8'(counter_op(cmd_q.opcode));
        end
        OP_POLICER: begin
          op_o.index     = RuleW'(cmd_q.index[PolicerIdxW-1:0]);
          op_o.word_mask = 8'(cmd_q.opcode == OPC_READ_POLICER ? POL_READ : POL_WRITE);
        end
        default: begin
          op_o.index     = RuleW'(cmd_q.index[DscpW-1:0]);
          op_o.word_mask = 8'(cmd_precolor);
        end
      endcase
    end
  end

  // Drive the completion
  assign busy_o = state_q != ST_IDLE;
  assign cpl_valid_o = state_q == ST_DONE;

  always_comb begin
    cpl_o                   = '0;
    cpl_o.opcode            = cmd_q.opcode;
    cpl_o.tag               = cmd_tag_q;
    cpl_o.status            = status_q;
    cpl_o.flags.parity      = parity_bad_q;
    cpl_o.flags.sat_packets = sat_packets_q;
    cpl_o.flags.sat_bytes   = sat_bytes_q;
    cpl_o.data              = data_en_q ? data_q[WordW-1:0] : '0;
  end

  // Assertions
  logic meter_opcode;

  assign meter_opcode = cmd_i.opcode inside {OPC_READ_CLEAR_CNT, OPC_READ_CNT, OPC_RAW_CNT_WRITE,
                                             OPC_READ_POLICER, OPC_WRITE_POLICER,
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

endmodule
