#ifndef CLW_MODEL_TYPES_H
#define CLW_MODEL_TYPES_H

#include <cstdint>

// ENCODINGS OF CLW_PKG
enum ClwCtiKind : uint8_t {
  CLW_CTI_NONE = 0,
  CLW_CTI_COND = 1,
  CLW_CTI_JUMP = 2,
  CLW_CTI_CALL = 3,
  CLW_CTI_IND = 4,
  CLW_CTI_IND_CALL = 5,
  CLW_CTI_RET = 6,
  CLW_CTI_RET_CALL = 7
};

enum ClwUopClass : uint8_t {
  CLW_UC_INT = 0,
  CLW_UC_MUL = 1,
  CLW_UC_DIV = 2,
  CLW_UC_LOAD = 3,
  CLW_UC_STORE = 4,
  CLW_UC_AMO_LOAD = 5,
  CLW_UC_AMO_STORE = 6,
  CLW_UC_BRANCH = 7,
  CLW_UC_JUMP = 8,
  CLW_UC_FP = 9,
  CLW_UC_CSR = 10,
  CLW_UC_FENCE = 11,
  CLW_UC_SYSTEM = 12,
  CLW_UC_EXCEPTION = 13
};

enum ClwFusion : uint8_t {
  CLW_FUSE_NONE = 0,
  CLW_FUSE_LUI_ADDI = 1,
  CLW_FUSE_AUIPC_JALR = 2
};

enum ClwExcCause : uint8_t {
  CLW_EXC_NONE = 0,
  CLW_EXC_INST_ACCESS_FAULT = 1,
  CLW_EXC_ILLEGAL_INST = 2,
  CLW_EXC_INST_PAGE_FAULT = 12
};

enum ClwPriv : uint8_t {
  CLW_PRIV_U = 0,
  CLW_PRIV_S = 1,
  CLW_PRIV_M = 3
};

#endif
