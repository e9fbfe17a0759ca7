// One decoder lane: RV64GC, Zba, Zbb and Zbs into the core's micro-op format.
module clw_decoder
  import clw_pkg::*;
  import clw_decode_pkg::*;
(
    // The run selection hint was used a cycle earlier.
    /* verilator lint_off UNUSEDSIGNAL */
    input clw_pd_inst_t dec_inst,
    /* verilator lint_on UNUSEDSIGNAL */
    output clw_uop_t dec_uop,  // the only micro-op, or the load half of an AMO
    output clw_uop_t dec_uop_second,  // store half of an AMO
    output logic dec_cracked,
    output logic dec_exception
);

  // OPERAND KINDS
  typedef enum logic [1:0] {
    OPND_NONE = 2'd0,
    OPND_INT  = 2'd1,
    OPND_FP   = 2'd2
  } operand_e;

  typedef enum logic [3:0] {
    IMM_NONE = 4'd0,
    IMM_I = 4'd1,
    IMM_S = 4'd2,
    IMM_B = 4'd3,
    IMM_U = 4'd4,
    IMM_J = 4'd5,
    IMM_SH6 = 4'd6,
    IMM_SH5 = 4'd7,
    IMM_CSR = 4'd8,
    IMM_CSRI = 4'd9
  } imm_format_e;

  // MAJOR OPCODES, BITS 6 TO 2
  localparam logic [4:0] MAJ_LOAD = 5'b00000;
  localparam logic [4:0] MAJ_LOAD_FP = 5'b00001;
  localparam logic [4:0] MAJ_MISC_MEM = 5'b00011;
  localparam logic [4:0] MAJ_OP_IMM = 5'b00100;
  localparam logic [4:0] MAJ_AUIPC = 5'b00101;
  localparam logic [4:0] MAJ_OP_IMM_32 = 5'b00110;
  localparam logic [4:0] MAJ_STORE = 5'b01000;
  localparam logic [4:0] MAJ_STORE_FP = 5'b01001;
  localparam logic [4:0] MAJ_AMO = 5'b01011;
  localparam logic [4:0] MAJ_OP = 5'b01100;
  localparam logic [4:0] MAJ_LUI = 5'b01101;
  localparam logic [4:0] MAJ_OP_32 = 5'b01110;
  localparam logic [4:0] MAJ_MADD = 5'b10000;
  localparam logic [4:0] MAJ_MSUB = 5'b10001;
  localparam logic [4:0] MAJ_NMSUB = 5'b10010;
  localparam logic [4:0] MAJ_NMADD = 5'b10011;
  localparam logic [4:0] MAJ_OP_FP = 5'b10100;
  localparam logic [4:0] MAJ_BRANCH = 5'b11000;
  localparam logic [4:0] MAJ_JALR = 5'b11001;
  localparam logic [4:0] MAJ_JAL = 5'b11011;
  localparam logic [4:0] MAJ_SYSTEM = 5'b11100;

  localparam logic [31:0] INST_ECALL = 32'h0000_0073;
  localparam logic [31:0] INST_EBREAK = 32'h0010_0073;
  localparam logic [31:0] INST_SRET = 32'h1020_0073;
  localparam logic [31:0] INST_MRET = 32'h3020_0073;
  localparam logic [31:0] INST_WFI = 32'h1050_0073;

  function automatic logic is_link(input logic [4:0] index);
    return (index == 5'd1) || (index == 5'd5);
  endfunction

  // RVC EXPANSION
  logic is_rvc;
  logic [31:0] rvc_expanded;
  logic rvc_illegal;
  logic [31:0] inst;

  assign is_rvc = (dec_inst.raw[1:0] != 2'b11);

  clw_rvc_expand u_rvc_expand (
      .rvc_inst(dec_inst.raw[15:0]),
      .rvc_expanded(rvc_expanded),
      .rvc_illegal(rvc_illegal)
  );

  assign inst = is_rvc ? rvc_expanded : dec_inst.raw;

  // FIELDS
  logic [4:0] major;
  logic [2:0] funct3;
  logic [6:0] funct7;
  logic [4:0] funct5;
  logic [1:0] fp_format;
  logic [4:0] rd_index;
  logic [4:0] rs1_index;
  logic [4:0] rs2_index;
  logic [4:0] rs3_index;
  logic [5:0] upper6;  // bits 31 to 26 of a shift-immediate form
  logic rounding_ok;

  assign major = inst[6:2];
  assign funct3 = inst[14:12];
  assign funct7 = inst[31:25];
  assign funct5 = inst[31:27];
  assign fp_format = inst[26:25];
  assign rd_index = inst[11:7];
  assign rs1_index = inst[19:15];
  assign rs2_index = inst[24:20];
  assign rs3_index = inst[31:27];
  assign upper6 = inst[31:26];
  assign rounding_ok = (funct3 != 3'b101) && (funct3 != 3'b110);

  // CLASSIFICATION
  logic legal;
  clw_uop_class_e uop_class;
  operand_e rd_kind;
  operand_e rs1_kind;
  operand_e rs2_kind;
  operand_e rs3_kind;
  imm_format_e imm_format;
  logic is_amo;

  always_comb begin
    legal = 1'b0;
    uop_class = UC_INT;
    rd_kind = OPND_NONE;
    rs1_kind = OPND_NONE;
    rs2_kind = OPND_NONE;
    rs3_kind = OPND_NONE;
    imm_format = IMM_NONE;
    is_amo = 1'b0;

    if (inst[1:0] == 2'b11) begin
      unique case (major)
        MAJ_LUI, MAJ_AUIPC: begin
          legal = 1'b1;
          rd_kind = OPND_INT;
          imm_format = IMM_U;
        end

        MAJ_JAL: begin
          legal = 1'b1;
          uop_class = UC_JUMP;
          rd_kind = OPND_INT;
          imm_format = IMM_J;
        end

        MAJ_JALR: begin
          legal = (funct3 == 3'b000);
          uop_class = UC_JUMP;
          rd_kind = OPND_INT;
          rs1_kind = OPND_INT;
          imm_format = IMM_I;
        end

        MAJ_BRANCH: begin
          legal = (funct3 != 3'b010) && (funct3 != 3'b011);
          uop_class = UC_BRANCH;
          rs1_kind = OPND_INT;
          rs2_kind = OPND_INT;
          imm_format = IMM_B;
        end

        MAJ_LOAD: begin
          legal = (funct3 != 3'b111);
          uop_class = UC_LOAD;
          rd_kind = OPND_INT;
          rs1_kind = OPND_INT;
          imm_format = IMM_I;
        end

        MAJ_STORE: begin
          legal = !funct3[2];
          uop_class = UC_STORE;
          rs1_kind = OPND_INT;
          rs2_kind = OPND_INT;
          imm_format = IMM_S;
        end

        MAJ_LOAD_FP: begin
          legal = (funct3 == 3'b010) || (funct3 == 3'b011);
          uop_class = UC_LOAD;
          rd_kind = OPND_FP;
          rs1_kind = OPND_INT;
          imm_format = IMM_I;
        end

        MAJ_STORE_FP: begin
          legal = (funct3 == 3'b010) || (funct3 == 3'b011);
          uop_class = UC_STORE;
          rs1_kind = OPND_INT;
          rs2_kind = OPND_FP;
          imm_format = IMM_S;
        end

        MAJ_OP_IMM: begin
          rd_kind  = OPND_INT;
          rs1_kind = OPND_INT;
          unique case (funct3)
            3'b001: begin
              imm_format = IMM_SH6;
              unique case (upper6)
                6'b000000, 6'b010010, 6'b001010, 6'b011010: legal = 1'b1;
                6'b011000: begin
                  // clz, ctz, cpop, sext.b, sext.h
                  legal = (inst[25:20] == 6'd0) || (inst[25:20] == 6'd1) ||
                      (inst[25:20] == 6'd2) || (inst[25:20] == 6'd4) || (inst[25:20] == 6'd5);
                  imm_format = IMM_NONE;
                end
                default: legal = 1'b0;
              endcase
            end
            3'b101: begin
              imm_format = IMM_SH6;
              unique case (upper6)
                6'b000000, 6'b010000, 6'b011000, 6'b010010: legal = 1'b1;
                6'b001010: begin
                  legal = (inst[25:20] == 6'b000111);  // orc.b
                  imm_format = IMM_NONE;
                end
                6'b011010: begin
                  legal = (inst[25:20] == 6'b111000);  // rev8
                  imm_format = IMM_NONE;
                end
                default: legal = 1'b0;
              endcase
            end
            default: begin
              legal = 1'b1;
              imm_format = IMM_I;
            end
          endcase
        end

        MAJ_OP_IMM_32: begin
          rd_kind  = OPND_INT;
          rs1_kind = OPND_INT;
          unique case (funct3)
            3'b000: begin
              legal = 1'b1;
              imm_format = IMM_I;
            end
            3'b001: begin
              if (funct7 == 7'b0000000) begin
                legal = 1'b1;
                imm_format = IMM_SH5;
              end else if (upper6 == 6'b000010) begin
                legal = 1'b1;
                imm_format = IMM_SH6;
              end else if (funct7 == 7'b0110000) begin
                // clzw, ctzw, cpopw
                legal = (rs2_index == 5'd0) || (rs2_index == 5'd1) || (rs2_index == 5'd2);
              end
            end
            3'b101: begin
              legal = (funct7 == 7'b0000000) || (funct7 == 7'b0100000) || (funct7 == 7'b0110000);
              imm_format = IMM_SH5;
            end
            default: legal = 1'b0;
          endcase
        end

        MAJ_OP: begin
          rd_kind  = OPND_INT;
          rs1_kind = OPND_INT;
          rs2_kind = OPND_INT;
          unique case (funct7)
            7'b0000000: legal = 1'b1;
            7'b0100000:
            legal = (funct3 == 3'b000) || (funct3 == 3'b101) || (funct3 == 3'b100) ||
                (funct3 == 3'b110) || (funct3 == 3'b111);
            7'b0000001: begin
              legal = 1'b1;
              uop_class = funct3[2] ? UC_DIV : UC_MUL;
            end
            7'b0010000: legal = (funct3 == 3'b010) || (funct3 == 3'b100) || (funct3 == 3'b110);
            7'b0000101: legal = funct3[2];
            7'b0110000, 7'b0100100: legal = (funct3 == 3'b001) || (funct3 == 3'b101);
            7'b0110100, 7'b0010100: legal = (funct3 == 3'b001);
            default: legal = 1'b0;
          endcase
        end

        MAJ_OP_32: begin
          rd_kind  = OPND_INT;
          rs1_kind = OPND_INT;
          rs2_kind = OPND_INT;
          unique case (funct7)
            7'b0000000: legal = (funct3 == 3'b000) || (funct3 == 3'b001) || (funct3 == 3'b101);
            7'b0100000: legal = (funct3 == 3'b000) || (funct3 == 3'b101);
            7'b0000001: begin
              legal = (funct3 == 3'b000) || funct3[2];
              uop_class = funct3[2] ? UC_DIV : UC_MUL;
            end
            7'b0000100: begin
              if (funct3 == 3'b000) begin
                legal = 1'b1;
              end else if (funct3 == 3'b100) begin
                legal = (rs2_index == 5'd0);  // zext.h
                rs2_kind = OPND_NONE;
              end
            end
            7'b0010000: legal = (funct3 == 3'b010) || (funct3 == 3'b100) || (funct3 == 3'b110);
            7'b0110000: legal = (funct3 == 3'b001) || (funct3 == 3'b101);
            default: legal = 1'b0;
          endcase
        end

        MAJ_AMO: begin
          rd_kind  = OPND_INT;
          rs1_kind = OPND_INT;
          rs2_kind = OPND_INT;
          unique case (funct5)
            5'b00010: begin
              legal = (rs2_index == 5'd0);
              uop_class = UC_LOAD;
              rs2_kind = OPND_NONE;
            end
            5'b00011: begin
              legal = 1'b1;
              uop_class = UC_STORE;
            end
            5'b00001, 5'b00000, 5'b00100, 5'b01100, 5'b01000, 5'b10000, 5'b10100, 5'b11000,
                5'b11100: begin
              legal = 1'b1;
              is_amo = 1'b1;
              uop_class = UC_AMO_LOAD;
            end
            default: legal = 1'b0;
          endcase
          if ((funct3 != 3'b010) && (funct3 != 3'b011)) begin
            legal = 1'b0;
          end
        end

        MAJ_MADD, MAJ_MSUB, MAJ_NMSUB, MAJ_NMADD: begin
          legal = !fp_format[1] && rounding_ok;
          uop_class = UC_FP;
          rd_kind = OPND_FP;
          rs1_kind = OPND_FP;
          rs2_kind = OPND_FP;
          rs3_kind = OPND_FP;
        end

        MAJ_OP_FP: begin
          uop_class = UC_FP;
          rd_kind   = OPND_FP;
          rs1_kind  = OPND_FP;
          unique case (funct5)
            5'b00000, 5'b00001, 5'b00010, 5'b00011: begin
              legal = rounding_ok;
              rs2_kind = OPND_FP;
            end
            5'b01011: legal = rounding_ok && (rs2_index == 5'd0);
            5'b00100: begin
              legal = (funct3 == 3'b000) || (funct3 == 3'b001) || (funct3 == 3'b010);
              rs2_kind = OPND_FP;
            end
            5'b00101: begin
              legal = (funct3 == 3'b000) || (funct3 == 3'b001);
              rs2_kind = OPND_FP;
            end
            5'b01000:
            legal = rounding_ok && (fp_format[0] ? (rs2_index == 5'd0) : (rs2_index == 5'd1));
            5'b10100: begin
              legal = (funct3 == 3'b000) || (funct3 == 3'b001) || (funct3 == 3'b010);
              rd_kind = OPND_INT;
              rs2_kind = OPND_FP;
            end
            5'b11000: begin
              legal   = rounding_ok && (rs2_index[4:2] == 3'b000);
              rd_kind = OPND_INT;
            end
            5'b11010: begin
              legal = rounding_ok && (rs2_index[4:2] == 3'b000);
              rs1_kind = OPND_INT;
            end
            5'b11100: begin
              legal   = (rs2_index == 5'd0) && ((funct3 == 3'b000) || (funct3 == 3'b001));
              rd_kind = OPND_INT;
            end
            5'b11110: begin
              legal = (rs2_index == 5'd0) && (funct3 == 3'b000);
              rs1_kind = OPND_INT;
            end
            default: legal = 1'b0;
          endcase
          if (fp_format[1]) begin
            legal = 1'b0;
          end
        end

        MAJ_MISC_MEM: begin
          legal = (funct3 == 3'b000) || (funct3 == 3'b001);
          uop_class = UC_FENCE;
        end

        MAJ_SYSTEM: begin
          if (funct3 == 3'b000) begin
            uop_class = UC_SYSTEM;
            if ((funct7 == 7'b0001001) && (rd_index == 5'd0)) begin
              legal = 1'b1;  // sfence.vma
              rs1_kind = OPND_INT;
              rs2_kind = OPND_INT;
            end else begin
              legal = (inst == INST_ECALL) || (inst == INST_EBREAK) || (inst == INST_SRET) ||
                  (inst == INST_MRET) || (inst == INST_WFI);
            end
          end else begin
            legal = (funct3 != 3'b100);
            uop_class = UC_CSR;
            rd_kind = OPND_INT;
            if (funct3[2]) begin
              imm_format = IMM_CSRI;
            end else begin
              rs1_kind   = OPND_INT;
              imm_format = IMM_CSR;
            end
          end
        end

        default: legal = 1'b0;
      endcase
    end

    if (is_rvc && rvc_illegal) begin
      legal = 1'b0;
    end
  end

  // IMMEDIATE
  logic [XLEN-1:0] imm;

  always_comb begin
    unique case (imm_format)
      IMM_I: imm = {{52{inst[31]}}, inst[31:20]};
      IMM_S: imm = {{52{inst[31]}}, inst[31:25], inst[11:7]};
      IMM_B: imm = {{51{inst[31]}}, inst[31], inst[7], inst[30:25], inst[11:8], 1'b0};
      IMM_U: imm = {{32{inst[31]}}, inst[31:12], 12'd0};
      IMM_J: imm = {{43{inst[31]}}, inst[31], inst[19:12], inst[20], inst[30:21], 1'b0};
      IMM_SH6: imm = {58'd0, inst[25:20]};
      IMM_SH5: imm = {59'd0, inst[24:20]};
      IMM_CSR: imm = {52'd0, inst[31:20]};
      IMM_CSRI: imm = {47'd0, inst[19:15], inst[31:20]};
      default: imm = '0;
    endcase
  end

  // REGISTER FIELDS
  function automatic clw_reg_t make_reg(input operand_e kind, input logic [4:0] index);
    clw_reg_t reg_field;
    reg_field = '0;
    if (kind == OPND_FP) begin
      reg_field = '{valid: 1'b1, fp: 1'b1, index: index};
    end else if ((kind == OPND_INT) && (index != 5'd0)) begin
      reg_field = '{valid: 1'b1, fp: 1'b0, index: index};
    end
    return reg_field;
  endfunction

  clw_reg_t rd_field;
  clw_reg_t rs1_field;
  clw_reg_t rs2_field;
  clw_reg_t rs3_field;

  assign rd_field  = make_reg(rd_kind, rd_index);
  assign rs1_field = make_reg(rs1_kind, rs1_index);
  assign rs2_field = make_reg(rs2_kind, rs2_index);
  assign rs3_field = make_reg(rs3_kind, rs3_index);

  // CONTROL TRANSFER KIND
  clw_cti_kind_e cti_kind;

  always_comb begin
    cti_kind = CTI_NONE;
    if (uop_class == UC_BRANCH) begin
      cti_kind = CTI_COND;
    end else if ((uop_class == UC_JUMP) && (major == MAJ_JAL)) begin
      cti_kind = is_link(rd_index) ? CTI_CALL : CTI_JUMP;
    end else if (uop_class == UC_JUMP) begin
      unique case ({
        is_link(rd_index), is_link(rs1_index)
      })
        2'b00:   cti_kind = CTI_IND;
        2'b01:   cti_kind = CTI_RET;
        2'b10:   cti_kind = CTI_IND_CALL;
        default: cti_kind = (rd_index == rs1_index) ? CTI_IND_CALL : CTI_RET_CALL;
      endcase
    end
  end

  // MICRO-OPS
  logic fault;
  logic [XLEN-1:0] fault_tval;
  logic [XLEN-1:0] illegal_tval;

  assign fault = dec_inst.exc_valid;
  assign fault_tval = dec_inst.exc_second ? dec_inst.pc + XLEN'(2) : dec_inst.pc;
  assign illegal_tval = is_rvc ? {48'd0, dec_inst.raw[15:0]} : {32'd0, dec_inst.raw};
  assign dec_exception = fault || !legal;
  assign dec_cracked = !dec_exception && is_amo;

  always_comb begin
    dec_uop = '0;
    dec_uop.pc = dec_inst.pc;
    dec_uop.ftq_idx = dec_inst.ftq_idx;
    dec_uop.offset = dec_inst.offset;
    dec_uop.eob = dec_inst.eob;
    dec_uop.inst_count = 2'd1;
    dec_uop.fusion = FUSE_NONE;

    if (fault) begin
      dec_uop.uop_class = UC_EXCEPTION;
      dec_uop.eob = 1'b1;
      dec_uop.exc_valid = 1'b1;
      dec_uop.exc_cause = dec_inst.exc_cause;
      dec_uop.exc_tval = fault_tval;
    end else if (!legal) begin
      dec_uop.uop_class = UC_EXCEPTION;
      dec_uop.eob = 1'b1;
      dec_uop.inst = illegal_tval[31:0];
      dec_uop.exc_valid = 1'b1;
      dec_uop.exc_cause = EXC_ILLEGAL_INST;
      dec_uop.exc_tval = illegal_tval;
    end else begin
      dec_uop.inst = inst;
      dec_uop.uop_class = uop_class;
      dec_uop.rd = rd_field;
      dec_uop.rs1 = rs1_field;
      dec_uop.rs2 = rs2_field;
      dec_uop.rs3 = rs3_field;
      dec_uop.imm = imm;
      dec_uop.cti_kind = cti_kind;
      if (cti_kind != CTI_NONE) begin
        dec_uop.pred_taken  = dec_inst.pred_taken;
        dec_uop.pred_target = dec_inst.pred_taken ? dec_inst.pred_target : '0;
      end
      if (is_amo) begin
        dec_uop.eob = 1'b0;
        dec_uop.rd  = '0;
        dec_uop.rs2 = '0;
      end
    end
  end

  always_comb begin
    dec_uop_second = '0;
    dec_uop_second.pc = dec_inst.pc;
    dec_uop_second.ftq_idx = dec_inst.ftq_idx;
    dec_uop_second.offset = dec_inst.offset;
    dec_uop_second.eob = dec_inst.eob;
    dec_uop_second.inst_count = 2'd0;
    dec_uop_second.inst = inst;
    dec_uop_second.uop_class = UC_AMO_STORE;
    dec_uop_second.fusion = FUSE_NONE;
    dec_uop_second.rd = rd_field;
    dec_uop_second.rs1 = rs1_field;
    dec_uop_second.rs2 = rs2_field;
    dec_uop_second.cti_kind = CTI_NONE;
  end

endmodule
