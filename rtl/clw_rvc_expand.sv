// RV64C expansion of one 16-bit instruction into its 32-bit equivalent.
module clw_rvc_expand (
    input  logic [15:0] rvc_inst,
    output logic [31:0] rvc_expanded,
    output logic        rvc_illegal
);

  // OPCODES
  localparam logic [6:0] OPC_LOAD = 7'b0000011;
  localparam logic [6:0] OPC_LOAD_FP = 7'b0000111;
  localparam logic [6:0] OPC_OP_IMM = 7'b0010011;
  localparam logic [6:0] OPC_OP_IMM_32 = 7'b0011011;
  localparam logic [6:0] OPC_STORE = 7'b0100011;
  localparam logic [6:0] OPC_STORE_FP = 7'b0100111;
  localparam logic [6:0] OPC_OP = 7'b0110011;
  localparam logic [6:0] OPC_LUI = 7'b0110111;
  localparam logic [6:0] OPC_OP_32 = 7'b0111011;
  localparam logic [6:0] OPC_BRANCH = 7'b1100011;
  localparam logic [6:0] OPC_JALR = 7'b1100111;
  localparam logic [6:0] OPC_JAL = 7'b1101111;
  localparam logic [31:0] INST_EBREAK = 32'h0010_0073;

  localparam logic [4:0] REG_ZERO = 5'd0;
  localparam logic [4:0] REG_RA = 5'd1;
  localparam logic [4:0] REG_SP = 5'd2;

  // ENCODERS
  function automatic logic [31:0] enc_r(input logic [6:0] opcode, input logic [4:0] rd,
                                        input logic [2:0] minor, input logic [4:0] rs1,
                                        input logic [4:0] rs2, input logic [6:0] upper);
    return {upper, rs2, rs1, minor, rd, opcode};
  endfunction

  function automatic logic [31:0] enc_i(input logic [6:0] opcode, input logic [4:0] rd,
                                        input logic [2:0] minor, input logic [4:0] rs1,
                                        input logic [11:0] value);
    return {value, rs1, minor, rd, opcode};
  endfunction

  function automatic logic [31:0] enc_s(input logic [6:0] opcode, input logic [2:0] minor,
                                        input logic [4:0] rs1, input logic [4:0] rs2,
                                        input logic [11:0] value);
    return {value[11:5], rs2, rs1, minor, value[4:0], opcode};
  endfunction

  function automatic logic [31:0] enc_b(input logic [2:0] minor, input logic [4:0] rs1,
                                        input logic [12:1] value);
    return {value[12], value[10:5], REG_ZERO, rs1, minor, value[4:1], value[11], OPC_BRANCH};
  endfunction

  function automatic logic [31:0] enc_j(input logic [4:0] rd, input logic [20:1] value);
    return {value[20], value[10:1], value[11], value[19:12], rd, OPC_JAL};
  endfunction

  // FIELDS
  logic [ 1:0] quadrant;
  logic [ 2:0] funct3;
  logic [ 4:0] rd_full;
  logic [ 4:0] rs2_full;
  logic [ 4:0] rd_short;
  logic [ 4:0] rs1_short;
  logic [ 4:0] rs2_short;
  logic [ 5:0] imm6;
  logic [11:0] imm6_sext;
  logic [ 5:0] shamt;

  assign quadrant = rvc_inst[1:0];
  assign funct3 = rvc_inst[15:13];
  assign rd_full = rvc_inst[11:7];
  assign rs2_full = rvc_inst[6:2];
  assign rd_short = {2'b01, rvc_inst[4:2]};
  assign rs1_short = {2'b01, rvc_inst[9:7]};
  assign rs2_short = {2'b01, rvc_inst[4:2]};
  assign imm6 = {rvc_inst[12], rvc_inst[6:2]};
  assign imm6_sext = {{6{rvc_inst[12]}}, imm6};
  assign shamt = imm6;

  // OFFSETS
  logic [11:0] addi4spn_imm;
  logic [11:0] word_offset;
  logic [11:0] double_offset;
  logic [11:0] addi16sp_imm;
  logic [19:0] lui_imm;
  logic [20:1] jump_offset;
  logic [12:1] branch_offset;
  logic [11:0] lwsp_offset;
  logic [11:0] ldsp_offset;
  logic [11:0] swsp_offset;
  logic [11:0] sdsp_offset;

  assign addi4spn_imm = {2'b00, rvc_inst[10:7], rvc_inst[12:11], rvc_inst[5], rvc_inst[6], 2'b00};
  assign word_offset = {5'b0, rvc_inst[5], rvc_inst[12:10], rvc_inst[6], 2'b00};
  assign double_offset = {4'b0, rvc_inst[6:5], rvc_inst[12:10], 3'b000};
  assign addi16sp_imm = {
    {3{rvc_inst[12]}}, rvc_inst[4:3], rvc_inst[5], rvc_inst[2], rvc_inst[6], 4'b0000
  };
  assign lui_imm = {{14{rvc_inst[12]}}, imm6};
  assign jump_offset = {
    {10{rvc_inst[12]}},
    rvc_inst[8],
    rvc_inst[10:9],
    rvc_inst[6],
    rvc_inst[7],
    rvc_inst[2],
    rvc_inst[11],
    rvc_inst[5:3]
  };
  assign branch_offset = {
    {5{rvc_inst[12]}}, rvc_inst[6:5], rvc_inst[2], rvc_inst[11:10], rvc_inst[4:3]
  };
  assign lwsp_offset = {4'b0, rvc_inst[3:2], rvc_inst[12], rvc_inst[6:4], 2'b00};
  assign ldsp_offset = {3'b0, rvc_inst[4:2], rvc_inst[12], rvc_inst[6:5], 3'b000};
  assign swsp_offset = {4'b0, rvc_inst[8:7], rvc_inst[12:9], 2'b00};
  assign sdsp_offset = {3'b0, rvc_inst[9:7], rvc_inst[12:10], 3'b000};

  // EXPANSION
  always_comb begin
    rvc_expanded = 32'd0;
    rvc_illegal  = 1'b0;

    unique case (quadrant)
      2'b00: begin
        unique case (funct3)
          3'b000: begin
            rvc_expanded = enc_i(OPC_OP_IMM, rd_short, 3'b000, REG_SP, addi4spn_imm);
            rvc_illegal  = (addi4spn_imm == 12'd0);
          end
          3'b001:  rvc_expanded = enc_i(OPC_LOAD_FP, rd_short, 3'b011, rs1_short, double_offset);
          3'b010:  rvc_expanded = enc_i(OPC_LOAD, rd_short, 3'b010, rs1_short, word_offset);
          3'b011:  rvc_expanded = enc_i(OPC_LOAD, rd_short, 3'b011, rs1_short, double_offset);
          3'b101:  rvc_expanded = enc_s(OPC_STORE_FP, 3'b011, rs1_short, rs2_short, double_offset);
          3'b110:  rvc_expanded = enc_s(OPC_STORE, 3'b010, rs1_short, rs2_short, word_offset);
          3'b111:  rvc_expanded = enc_s(OPC_STORE, 3'b011, rs1_short, rs2_short, double_offset);
          default: rvc_illegal = 1'b1;
        endcase
      end

      2'b01: begin
        unique case (funct3)
          3'b000:  rvc_expanded = enc_i(OPC_OP_IMM, rd_full, 3'b000, rd_full, imm6_sext);
          3'b001: begin
            rvc_expanded = enc_i(OPC_OP_IMM_32, rd_full, 3'b000, rd_full, imm6_sext);
            rvc_illegal  = (rd_full == REG_ZERO);
          end
          3'b010:  rvc_expanded = enc_i(OPC_OP_IMM, rd_full, 3'b000, REG_ZERO, imm6_sext);
          3'b011: begin
            if (rd_full == REG_SP) begin
              rvc_expanded = enc_i(OPC_OP_IMM, REG_SP, 3'b000, REG_SP, addi16sp_imm);
            end else begin
              rvc_expanded = {lui_imm, rd_full, OPC_LUI};
            end
            rvc_illegal = (imm6 == 6'd0);
          end
          3'b100: begin
            unique case (rvc_inst[11:10])
              2'b00:
              rvc_expanded = enc_i(OPC_OP_IMM, rs1_short, 3'b101, rs1_short, {6'b000000, shamt});
              2'b01:
              rvc_expanded = enc_i(OPC_OP_IMM, rs1_short, 3'b101, rs1_short, {6'b010000, shamt});
              2'b10: rvc_expanded = enc_i(OPC_OP_IMM, rs1_short, 3'b111, rs1_short, imm6_sext);
              default: begin
                unique case ({
                  rvc_inst[12], rvc_inst[6:5]
                })
                  3'b000:
                  rvc_expanded = enc_r(OPC_OP, rs1_short, 3'b000, rs1_short, rs2_short, 7'b0100000);
                  3'b001:
                  rvc_expanded = enc_r(OPC_OP, rs1_short, 3'b100, rs1_short, rs2_short, 7'b0000000);
                  3'b010:
                  rvc_expanded = enc_r(OPC_OP, rs1_short, 3'b110, rs1_short, rs2_short, 7'b0000000);
                  3'b011:
                  rvc_expanded = enc_r(OPC_OP, rs1_short, 3'b111, rs1_short, rs2_short, 7'b0000000);
                  3'b100:
                  rvc_expanded =
                      enc_r(OPC_OP_32, rs1_short, 3'b000, rs1_short, rs2_short, 7'b0100000);
                  3'b101:
                  rvc_expanded =
                      enc_r(OPC_OP_32, rs1_short, 3'b000, rs1_short, rs2_short, 7'b0000000);
                  default: rvc_illegal = 1'b1;
                endcase
              end
            endcase
          end
          3'b101:  rvc_expanded = enc_j(REG_ZERO, jump_offset);
          3'b110:  rvc_expanded = enc_b(3'b000, rs1_short, branch_offset);
          default: rvc_expanded = enc_b(3'b001, rs1_short, branch_offset);
        endcase
      end

      2'b10: begin
        unique case (funct3)
          3'b000:  rvc_expanded = enc_i(OPC_OP_IMM, rd_full, 3'b001, rd_full, {6'b000000, shamt});
          3'b001:  rvc_expanded = enc_i(OPC_LOAD_FP, rd_full, 3'b011, REG_SP, ldsp_offset);
          3'b010: begin
            rvc_expanded = enc_i(OPC_LOAD, rd_full, 3'b010, REG_SP, lwsp_offset);
            rvc_illegal  = (rd_full == REG_ZERO);
          end
          3'b011: begin
            rvc_expanded = enc_i(OPC_LOAD, rd_full, 3'b011, REG_SP, ldsp_offset);
            rvc_illegal  = (rd_full == REG_ZERO);
          end
          3'b100: begin
            if (!rvc_inst[12]) begin
              if (rs2_full == REG_ZERO) begin
                rvc_expanded = enc_i(OPC_JALR, REG_ZERO, 3'b000, rd_full, 12'd0);
                rvc_illegal  = (rd_full == REG_ZERO);
              end else begin
                rvc_expanded = enc_r(OPC_OP, rd_full, 3'b000, REG_ZERO, rs2_full, 7'b0000000);
              end
            end else if (rs2_full == REG_ZERO) begin
              if (rd_full == REG_ZERO) begin
                rvc_expanded = INST_EBREAK;
              end else begin
                rvc_expanded = enc_i(OPC_JALR, REG_RA, 3'b000, rd_full, 12'd0);
              end
            end else begin
              rvc_expanded = enc_r(OPC_OP, rd_full, 3'b000, rd_full, rs2_full, 7'b0000000);
            end
          end
          3'b101:  rvc_expanded = enc_s(OPC_STORE_FP, 3'b011, REG_SP, rs2_full, sdsp_offset);
          3'b110:  rvc_expanded = enc_s(OPC_STORE, 3'b010, REG_SP, rs2_full, swsp_offset);
          default: rvc_expanded = enc_s(OPC_STORE, 3'b011, REG_SP, rs2_full, sdsp_offset);
        endcase
      end

      // Not an RVC encoding, reported illegal so a stray caller cannot pass it on.
      default: rvc_illegal = 1'b1;
    endcase
  end

endmodule
