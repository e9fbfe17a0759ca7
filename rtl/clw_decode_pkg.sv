// Records passed from predecode to decode.
package clw_decode_pkg;

  import clw_pkg::*;

  localparam int unsigned PD_SLOTS = 16;  // records predecode can write in one cycle
  localparam int unsigned IBUF_ENTRIES = 32;
  localparam int unsigned IBUF_PTR_WIDTH = 5;
  localparam int unsigned IBUF_COUNT_WIDTH = 6;
  localparam int unsigned UOP_LANES = 8;

  typedef logic [4:0] clw_slot_count_t;  // 0 to 16

  // Run selection reads only these fields, so they are found per record
  // before the buffer and the decoders work a cycle behind the selection.
  typedef struct packed {
    logic cracked;  // legal AMO, two micro-ops
    clw_fusion_e fuse_head;  // lui or auipc with rd not x0
    clw_fusion_e fuse_tail;  // addi or jalr
    logic [4:0] rd;  // of the expanded encoding, zero without a role
    logic [4:0] rs1;  // of the expanded encoding, zero unless fuse_tail is set
  } clw_pd_hint_t;

  typedef struct packed {
    clw_pd_hint_t hint;  // ignored when exc_valid is set
    clw_pc_t pc;
    clw_ftq_idx_t ftq_idx;
    clw_offset_t offset;  // last halfword of the instruction
    logic eob;
    logic [31:0] raw;  // as fetched, an RVC instruction in bits 15:0
    logic pred_taken;
    clw_pc_t pred_target;
    logic exc_valid;  // fetch fault
    clw_exc_cause_e exc_cause;
    logic exc_second;  // fault on the second halfword, tval is pc + 2
  } clw_pd_inst_t;

  typedef struct packed {
    clw_pd_hint_t hint;
    logic eob;
    logic exc_valid;
  } clw_pd_select_t;

  // RUN SELECTION HINT
  // Follows the decoder's RVC expansion and legality rules for the forms that
  // fuse or crack. Every other encoding gets no role.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic clw_pd_hint_t clw_decode_hint(input logic [31:0] raw);
    /* verilator lint_on UNUSEDSIGNAL */
    clw_pd_hint_t hint;
    logic [4:0] rd_full;
    logic [4:0] rs2_full;
    logic [4:0] rd_short;
    logic [4:0] amo_op;

    hint = '{cracked: 1'b0, fuse_head: FUSE_NONE, fuse_tail: FUSE_NONE, rd: '0, rs1: '0};
    rd_full = raw[11:7];
    rs2_full = raw[6:2];
    rd_short = {2'b01, raw[4:2]};
    amo_op = raw[31:27];

    unique case (raw[1:0])
      2'b11: begin
        unique case (raw[6:2])
          5'b01101, 5'b00101: begin
            if (rd_full != 5'd0) begin
              hint.fuse_head = raw[5] ? FUSE_LUI_ADDI : FUSE_AUIPC_JALR;
              hint.rd = rd_full;
            end
          end
          5'b00100, 5'b11001: begin
            if (raw[14:12] == 3'b000) begin
              hint.fuse_tail = raw[6] ? FUSE_AUIPC_JALR : FUSE_LUI_ADDI;
              hint.rd = rd_full;
              hint.rs1 = raw[19:15];
            end
          end
          5'b01011: begin
            hint.cracked = (raw[14:13] == 2'b01) && ((amo_op[1:0] == 2'b00) ||
                                                     (amo_op == 5'b00001));
          end
          default: ;
        endcase
      end

      // c.addi4spn
      2'b00: begin
        if ((raw[15:13] == 3'b000) && (raw[12:5] != 8'd0)) begin
          hint.fuse_tail = FUSE_LUI_ADDI;
          hint.rd = rd_short;
          hint.rs1 = 5'd2;
        end
      end

      // c.addi, c.li, c.addi16sp, c.lui
      2'b01: begin
        unique case (raw[15:13])
          3'b000: begin
            hint.fuse_tail = FUSE_LUI_ADDI;
            hint.rd = rd_full;
            hint.rs1 = rd_full;
          end
          3'b010: begin
            hint.fuse_tail = FUSE_LUI_ADDI;
            hint.rd = rd_full;
          end
          3'b011: begin
            if ({raw[12], raw[6:2]} != 6'd0) begin
              if (rd_full == 5'd2) begin
                hint.fuse_tail = FUSE_LUI_ADDI;
                hint.rd = 5'd2;
                hint.rs1 = 5'd2;
              end else if (rd_full != 5'd0) begin
                hint.fuse_head = FUSE_LUI_ADDI;
                hint.rd = rd_full;
              end
            end
          end
          default: ;
        endcase
      end

      // c.jr, c.jalr
      default: begin
        if ((raw[15:13] == 3'b100) && (rs2_full == 5'd0) && (rd_full != 5'd0)) begin
          hint.fuse_tail = FUSE_AUIPC_JALR;
          hint.rd = raw[12] ? 5'd1 : 5'd0;
          hint.rs1 = rd_full;
        end
      end
    endcase
    return hint;
  endfunction

endpackage
