#ifndef CLW_RVC_H
#define CLW_RVC_H

#include <cstdint>

// Bytes of the instruction whose low halfword is given
inline int clw_inst_length(uint32_t raw) { return (raw & 3) == 3 ? 4 : 2; }

// 32-bit equivalent of an RVC instruction for RV64GC. False for a reserved or illegal encoding.
bool clw_rvc_expand(uint16_t inst, uint32_t& expanded);

// Encoders used by the expansion and by the tests
uint32_t clw_enc_r(uint32_t opcode, uint32_t rd, uint32_t funct3, uint32_t rs1, uint32_t rs2, uint32_t funct7);
uint32_t clw_enc_i(uint32_t opcode, uint32_t rd, uint32_t funct3, uint32_t rs1, int32_t imm);
uint32_t clw_enc_s(uint32_t opcode, uint32_t funct3, uint32_t rs1, uint32_t rs2, int32_t imm);
uint32_t clw_enc_b(uint32_t funct3, uint32_t rs1, uint32_t rs2, int32_t imm);
uint32_t clw_enc_u(uint32_t opcode, uint32_t rd, int32_t imm);  // imm is the full value, low 12 bits zero
uint32_t clw_enc_j(uint32_t rd, int32_t imm);

// Immediates of the 32-bit formats, sign-extended
int64_t clw_imm_i(uint32_t inst);
int64_t clw_imm_s(uint32_t inst);
int64_t clw_imm_b(uint32_t inst);
int64_t clw_imm_u(uint32_t inst);
int64_t clw_imm_j(uint32_t inst);

#endif
