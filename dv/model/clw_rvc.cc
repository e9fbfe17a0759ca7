#include "clw_rvc.h"

namespace {

constexpr uint32_t kOpLoad = 0x03;
constexpr uint32_t kOpLoadFp = 0x07;
constexpr uint32_t kOpImm = 0x13;
constexpr uint32_t kOpImm32 = 0x1b;
constexpr uint32_t kOpStore = 0x23;
constexpr uint32_t kOpStoreFp = 0x27;
constexpr uint32_t kOpReg = 0x33;
constexpr uint32_t kOpLui = 0x37;
constexpr uint32_t kOpReg32 = 0x3b;
constexpr uint32_t kOpJalr = 0x67;
constexpr uint32_t kOpSystem = 0x73;

uint32_t bits(uint32_t value, int high, int low) { return (value >> low) & ((1u << (high - low + 1)) - 1); }

int32_t sign_extend(uint32_t value, int width) {
  const uint32_t sign = 1u << (width - 1);
  return static_cast<int32_t>((value ^ sign) - sign);
}

}  // namespace

// ENCODERS
uint32_t clw_enc_r(uint32_t opcode, uint32_t rd, uint32_t funct3, uint32_t rs1, uint32_t rs2, uint32_t funct7) {
  return (funct7 << 25) | (rs2 << 20) | (rs1 << 15) | (funct3 << 12) | (rd << 7) | opcode;
}

uint32_t clw_enc_i(uint32_t opcode, uint32_t rd, uint32_t funct3, uint32_t rs1, int32_t imm) {
  return ((static_cast<uint32_t>(imm) & 0xfff) << 20) | (rs1 << 15) | (funct3 << 12) | (rd << 7) | opcode;
}

uint32_t clw_enc_s(uint32_t opcode, uint32_t funct3, uint32_t rs1, uint32_t rs2, int32_t imm) {
  const uint32_t value = static_cast<uint32_t>(imm);
  return (bits(value, 11, 5) << 25) | (rs2 << 20) | (rs1 << 15) | (funct3 << 12) | (bits(value, 4, 0) << 7) |
         opcode;
}

uint32_t clw_enc_b(uint32_t funct3, uint32_t rs1, uint32_t rs2, int32_t imm) {
  const uint32_t value = static_cast<uint32_t>(imm);
  return (bits(value, 12, 12) << 31) | (bits(value, 10, 5) << 25) | (rs2 << 20) | (rs1 << 15) | (funct3 << 12) |
         (bits(value, 4, 1) << 8) | (bits(value, 11, 11) << 7) | 0x63;
}

uint32_t clw_enc_u(uint32_t opcode, uint32_t rd, int32_t imm) {
  return (static_cast<uint32_t>(imm) & 0xfffff000u) | (rd << 7) | opcode;
}

uint32_t clw_enc_j(uint32_t rd, int32_t imm) {
  const uint32_t value = static_cast<uint32_t>(imm);
  return (bits(value, 20, 20) << 31) | (bits(value, 10, 1) << 21) | (bits(value, 11, 11) << 20) |
         (bits(value, 19, 12) << 12) | (rd << 7) | 0x6f;
}

// IMMEDIATES
int64_t clw_imm_i(uint32_t inst) { return static_cast<int32_t>(inst) >> 20; }

int64_t clw_imm_s(uint32_t inst) { return sign_extend((bits(inst, 31, 25) << 5) | bits(inst, 11, 7), 12); }

int64_t clw_imm_b(uint32_t inst) {
  return sign_extend((bits(inst, 31, 31) << 12) | (bits(inst, 7, 7) << 11) | (bits(inst, 30, 25) << 5) |
                         (bits(inst, 11, 8) << 1),
                     13);
}

int64_t clw_imm_u(uint32_t inst) { return static_cast<int32_t>(inst & 0xfffff000u); }

int64_t clw_imm_j(uint32_t inst) {
  return sign_extend((bits(inst, 31, 31) << 20) | (bits(inst, 19, 12) << 12) | (bits(inst, 20, 20) << 11) |
                         (bits(inst, 30, 21) << 1),
                     21);
}

// RVC EXPANSION
bool clw_rvc_expand(uint16_t inst, uint32_t& expanded) {
  const uint32_t code = inst;
  const uint32_t quadrant = bits(code, 1, 0);
  const uint32_t funct3 = bits(code, 15, 13);
  const uint32_t rd = bits(code, 11, 7);
  const uint32_t rs2 = bits(code, 6, 2);
  const uint32_t rd_short = bits(code, 4, 2) + 8;
  const uint32_t rs1_short = bits(code, 9, 7) + 8;
  const int32_t imm6 = sign_extend((bits(code, 12, 12) << 5) | bits(code, 6, 2), 6);
  const uint32_t shamt = (bits(code, 12, 12) << 5) | bits(code, 6, 2);

  // Scaled load and store offsets
  const int32_t offset_w = static_cast<int32_t>((bits(code, 12, 10) << 3) | (bits(code, 6, 6) << 2) | (bits(code, 5, 5) << 6));
  const int32_t offset_d = static_cast<int32_t>((bits(code, 12, 10) << 3) | (bits(code, 6, 5) << 6));
  const int32_t offset_lwsp = static_cast<int32_t>((bits(code, 12, 12) << 5) | (bits(code, 6, 4) << 2) | (bits(code, 3, 2) << 6));
  const int32_t offset_ldsp = static_cast<int32_t>((bits(code, 12, 12) << 5) | (bits(code, 6, 5) << 3) | (bits(code, 4, 2) << 6));
  const int32_t offset_swsp = static_cast<int32_t>((bits(code, 12, 9) << 2) | (bits(code, 8, 7) << 6));
  const int32_t offset_sdsp = static_cast<int32_t>((bits(code, 12, 10) << 3) | (bits(code, 9, 7) << 6));

  if (quadrant == 0) {
    switch (funct3) {
      case 0: {
        const int32_t nzuimm = static_cast<int32_t>((bits(code, 12, 11) << 4) | (bits(code, 10, 7) << 6) |
                                                    (bits(code, 6, 6) << 2) | (bits(code, 5, 5) << 3));
        if (nzuimm == 0) {
          return false;
        }
        expanded = clw_enc_i(kOpImm, rd_short, 0, 2, nzuimm);
        return true;
      }
      case 1:
        expanded = clw_enc_i(kOpLoadFp, rd_short, 3, rs1_short, offset_d);
        return true;
      case 2:
        expanded = clw_enc_i(kOpLoad, rd_short, 2, rs1_short, offset_w);
        return true;
      case 3:
        expanded = clw_enc_i(kOpLoad, rd_short, 3, rs1_short, offset_d);
        return true;
      case 5:
        expanded = clw_enc_s(kOpStoreFp, 3, rs1_short, rd_short, offset_d);
        return true;
      case 6:
        expanded = clw_enc_s(kOpStore, 2, rs1_short, rd_short, offset_w);
        return true;
      case 7:
        expanded = clw_enc_s(kOpStore, 3, rs1_short, rd_short, offset_d);
        return true;
      default:
        return false;
    }
  }

  if (quadrant == 1) {
    switch (funct3) {
      case 0:
        expanded = clw_enc_i(kOpImm, rd, 0, rd, imm6);
        return true;
      case 1:
        if (rd == 0) {
          return false;
        }
        expanded = clw_enc_i(kOpImm32, rd, 0, rd, imm6);
        return true;
      case 2:
        expanded = clw_enc_i(kOpImm, rd, 0, 0, imm6);
        return true;
      case 3:
        if (rd == 2) {
          const int32_t nzimm = sign_extend((bits(code, 12, 12) << 9) | (bits(code, 6, 6) << 4) | (bits(code, 5, 5) << 6) |
                                                (bits(code, 4, 3) << 7) | (bits(code, 2, 2) << 5),
                                            10);
          if (nzimm == 0) {
            return false;
          }
          expanded = clw_enc_i(kOpImm, 2, 0, 2, nzimm);
          return true;
        }
        if (imm6 == 0) {
          return false;
        }
        expanded = clw_enc_u(kOpLui, rd, static_cast<int32_t>(static_cast<uint32_t>(imm6) << 12));
        return true;
      case 4: {
        const uint32_t rd_alu = rs1_short;
        switch (bits(code, 11, 10)) {
          case 0:
            expanded = clw_enc_i(kOpImm, rd_alu, 5, rd_alu, static_cast<int32_t>(shamt));
            return true;
          case 1:
            expanded = clw_enc_i(kOpImm, rd_alu, 5, rd_alu, static_cast<int32_t>(shamt | 0x400));
            return true;
          case 2:
            expanded = clw_enc_i(kOpImm, rd_alu, 7, rd_alu, imm6);
            return true;
          default: {
            const uint32_t op2 = bits(code, 6, 5);
            if (bits(code, 12, 12) == 0) {
              static const uint32_t kFunct3[4] = {0, 4, 6, 7};
              expanded = clw_enc_r(kOpReg, rd_alu, kFunct3[op2], rd_alu, rd_short, op2 == 0 ? 0x20 : 0);
              return true;
            }
            if (op2 == 0) {
              expanded = clw_enc_r(kOpReg32, rd_alu, 0, rd_alu, rd_short, 0x20);
              return true;
            }
            if (op2 == 1) {
              expanded = clw_enc_r(kOpReg32, rd_alu, 0, rd_alu, rd_short, 0);
              return true;
            }
            return false;
          }
        }
      }
      case 5: {
        const int32_t offset = sign_extend((bits(code, 12, 12) << 11) | (bits(code, 11, 11) << 4) | (bits(code, 10, 9) << 8) |
                                               (bits(code, 8, 8) << 10) | (bits(code, 7, 7) << 6) | (bits(code, 6, 6) << 7) |
                                               (bits(code, 5, 3) << 1) | (bits(code, 2, 2) << 5),
                                           12);
        expanded = clw_enc_j(0, offset);
        return true;
      }
      default: {
        const int32_t offset = sign_extend((bits(code, 12, 12) << 8) | (bits(code, 11, 10) << 3) | (bits(code, 6, 5) << 6) |
                                               (bits(code, 4, 3) << 1) | (bits(code, 2, 2) << 5),
                                           9);
        expanded = clw_enc_b(funct3 == 6 ? 0 : 1, rs1_short, 0, offset);
        return true;
      }
    }
  }

  if (quadrant == 2) {
    switch (funct3) {
      case 0:
        expanded = clw_enc_i(kOpImm, rd, 1, rd, static_cast<int32_t>(shamt));
        return true;
      case 1:
        expanded = clw_enc_i(kOpLoadFp, rd, 3, 2, offset_ldsp);
        return true;
      case 2:
        if (rd == 0) {
          return false;
        }
        expanded = clw_enc_i(kOpLoad, rd, 2, 2, offset_lwsp);
        return true;
      case 3:
        if (rd == 0) {
          return false;
        }
        expanded = clw_enc_i(kOpLoad, rd, 3, 2, offset_ldsp);
        return true;
      case 4:
        if (bits(code, 12, 12) == 0) {
          if (rs2 == 0) {
            if (rd == 0) {
              return false;
            }
            expanded = clw_enc_i(kOpJalr, 0, 0, rd, 0);
            return true;
          }
          expanded = clw_enc_r(kOpReg, rd, 0, 0, rs2, 0);
          return true;
        }
        if (rs2 == 0) {
          expanded = rd == 0 ? clw_enc_i(kOpSystem, 0, 0, 0, 1) : clw_enc_i(kOpJalr, 1, 0, rd, 0);
          return true;
        }
        expanded = clw_enc_r(kOpReg, rd, 0, rd, rs2, 0);
        return true;
      case 5:
        expanded = clw_enc_s(kOpStoreFp, 3, 2, rs2, offset_sdsp);
        return true;
      case 6:
        expanded = clw_enc_s(kOpStore, 2, 2, rs2, offset_swsp);
        return true;
      default:
        expanded = clw_enc_s(kOpStore, 3, 2, rs2, offset_sdsp);
        return true;
    }
  }

  return false;
}
