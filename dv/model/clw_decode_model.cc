#include "clw_decode_model.h"

#include <cinttypes>
#include <cstdio>

#include "clw_rvc.h"

namespace {

enum class Imm { kNone, kI, kS, kB, kU, kJ, kSh6, kSh5, kCsr, kCsri };

// Register field kinds of the instruction table
enum class Field { kNone, kX, kF };

uint32_t bits(uint32_t value, int high, int low) { return (value >> low) & ((1u << (high - low + 1)) - 1); }

ClwReg make_reg(Field field, uint32_t index) {
  ClwReg reg;
  if (field == Field::kX && index != 0) {
    reg.valid = true;
    reg.index = static_cast<uint8_t>(index);
  } else if (field == Field::kF) {
    reg.valid = true;
    reg.fp = true;
    reg.index = static_cast<uint8_t>(index);
  }
  return reg;
}

uint64_t immediate(Imm format, uint32_t i) {
  switch (format) {
    case Imm::kI:
      return static_cast<uint64_t>(clw_imm_i(i));
    case Imm::kS:
      return static_cast<uint64_t>(clw_imm_s(i));
    case Imm::kB:
      return static_cast<uint64_t>(clw_imm_b(i));
    case Imm::kU:
      return static_cast<uint64_t>(clw_imm_u(i));
    case Imm::kJ:
      return static_cast<uint64_t>(clw_imm_j(i));
    case Imm::kSh6:
      return bits(i, 25, 20);
    case Imm::kSh5:
      return bits(i, 24, 20);
    case Imm::kCsr:
      return bits(i, 31, 20);
    case Imm::kCsri:
      return (bits(i, 19, 15) << 12) | bits(i, 31, 20);
    default:
      return 0;
  }
}

bool is_link(uint32_t reg) { return reg == 1 || reg == 5; }

uint8_t jalr_kind(uint32_t rd, uint32_t rs1) {
  if (is_link(rd)) {
    return (is_link(rs1) && rs1 != rd) ? CLW_CTI_RET_CALL : CLW_CTI_IND_CALL;
  }
  return is_link(rs1) ? CLW_CTI_RET : CLW_CTI_IND;
}

bool legal_rounding_mode(uint32_t i) {
  const uint32_t rm = bits(i, 14, 12);
  return rm != 5 && rm != 6;
}

struct Shape {
  uint8_t uop_class = CLW_UC_INT;
  Field rd = Field::kNone;
  Field rs1 = Field::kNone;
  Field rs2 = Field::kNone;
  Field rs3 = Field::kNone;
  Imm imm = Imm::kNone;
};

Shape shape(uint8_t uop_class, Field rd, Field rs1, Field rs2, Imm imm) {
  Shape result;
  result.uop_class = uop_class;
  result.rd = rd;
  result.rs1 = rs1;
  result.rs2 = rs2;
  result.imm = imm;
  return result;
}

constexpr Field X = Field::kX;
constexpr Field F = Field::kF;
constexpr Field N = Field::kNone;

// OP-IMM funct3 001 and 101 and OP-IMM-32
bool decode_op_imm_shift(uint32_t i, Shape& out) {
  const uint32_t funct3 = bits(i, 14, 12);
  const uint32_t funct6 = bits(i, 31, 26);
  const uint32_t upper12 = bits(i, 31, 20);
  if (funct3 == 1) {
    if (funct6 == 0x00 || funct6 == 0x12 || funct6 == 0x0a || funct6 == 0x1a) {
      out = shape(CLW_UC_INT, X, X, N, Imm::kSh6);  // slli bclri bseti binvi
      return true;
    }
    if (upper12 == 0x600 || upper12 == 0x601 || upper12 == 0x602 || upper12 == 0x604 || upper12 == 0x605) {
      out = shape(CLW_UC_INT, X, X, N, Imm::kNone);  // clz ctz cpop sext.b sext.h
      return true;
    }
    return false;
  }
  if (funct6 == 0x00 || funct6 == 0x10 || funct6 == 0x18 || funct6 == 0x12) {
    out = shape(CLW_UC_INT, X, X, N, Imm::kSh6);  // srli srai rori bexti
    return true;
  }
  if (upper12 == 0x287 || upper12 == 0x6b8) {
    out = shape(CLW_UC_INT, X, X, N, Imm::kNone);  // orc.b rev8
    return true;
  }
  return false;
}

bool decode_op_imm_32(uint32_t i, Shape& out) {
  const uint32_t funct3 = bits(i, 14, 12);
  const uint32_t funct7 = bits(i, 31, 25);
  const uint32_t upper12 = bits(i, 31, 20);
  switch (funct3) {
    case 0:
      out = shape(CLW_UC_INT, X, X, N, Imm::kI);  // addiw
      return true;
    case 1:
      if (funct7 == 0x00) {
        out = shape(CLW_UC_INT, X, X, N, Imm::kSh5);  // slliw
        return true;
      }
      if (bits(i, 31, 26) == 0x02) {
        out = shape(CLW_UC_INT, X, X, N, Imm::kSh6);  // slli.uw
        return true;
      }
      if (upper12 == 0x600 || upper12 == 0x601 || upper12 == 0x602) {
        out = shape(CLW_UC_INT, X, X, N, Imm::kNone);  // clzw ctzw cpopw
        return true;
      }
      return false;
    case 5:
      if (funct7 == 0x00 || funct7 == 0x20 || funct7 == 0x30) {
        out = shape(CLW_UC_INT, X, X, N, Imm::kSh5);  // srliw sraiw roriw
        return true;
      }
      return false;
    default:
      return false;
  }
}

bool decode_op(uint32_t i, Shape& out) {
  const uint32_t funct3 = bits(i, 14, 12);
  const uint32_t funct7 = bits(i, 31, 25);
  const Shape reg = shape(CLW_UC_INT, X, X, X, Imm::kNone);
  switch (funct7) {
    case 0x00:
      out = reg;
      return true;
    case 0x20:
      if (funct3 == 0 || funct3 == 5 || funct3 == 4 || funct3 == 6 || funct3 == 7) {
        out = reg;  // sub sra xnor orn andn
        return true;
      }
      return false;
    case 0x01:
      out = shape(funct3 < 4 ? CLW_UC_MUL : CLW_UC_DIV, X, X, X, Imm::kNone);
      return true;
    case 0x10:
      if (funct3 == 2 || funct3 == 4 || funct3 == 6) {
        out = reg;  // sh1add sh2add sh3add
        return true;
      }
      return false;
    case 0x05:
      if (funct3 >= 4) {
        out = reg;  // min minu max maxu
        return true;
      }
      return false;
    case 0x30:
    case 0x24:
      if (funct3 == 1 || funct3 == 5) {
        out = reg;  // rol ror bclr bext
        return true;
      }
      return false;
    case 0x14:
    case 0x34:
      if (funct3 == 1) {
        out = reg;  // bset binv
        return true;
      }
      return false;
    default:
      return false;
  }
}

bool decode_op_32(uint32_t i, Shape& out) {
  const uint32_t funct3 = bits(i, 14, 12);
  const uint32_t funct7 = bits(i, 31, 25);
  const Shape reg = shape(CLW_UC_INT, X, X, X, Imm::kNone);
  switch (funct7) {
    case 0x00:
      if (funct3 == 0 || funct3 == 1 || funct3 == 5) {
        out = reg;  // addw sllw srlw
        return true;
      }
      return false;
    case 0x20:
      if (funct3 == 0 || funct3 == 5) {
        out = reg;  // subw sraw
        return true;
      }
      return false;
    case 0x01:
      if (funct3 == 0) {
        out = shape(CLW_UC_MUL, X, X, X, Imm::kNone);  // mulw
        return true;
      }
      if (funct3 >= 4) {
        out = shape(CLW_UC_DIV, X, X, X, Imm::kNone);  // divw divuw remw remuw
        return true;
      }
      return false;
    case 0x04:
      if (funct3 == 0) {
        out = reg;  // add.uw
        return true;
      }
      if (funct3 == 4 && bits(i, 24, 20) == 0) {
        out = shape(CLW_UC_INT, X, X, N, Imm::kNone);  // zext.h
        return true;
      }
      return false;
    case 0x10:
      if (funct3 == 2 || funct3 == 4 || funct3 == 6) {
        out = reg;  // sh1add.uw sh2add.uw sh3add.uw
        return true;
      }
      return false;
    case 0x30:
      if (funct3 == 1 || funct3 == 5) {
        out = reg;  // rolw rorw
        return true;
      }
      return false;
    default:
      return false;
  }
}

bool decode_op_fp(uint32_t i, Shape& out) {
  const uint32_t fmt = bits(i, 26, 25);
  const uint32_t funct5 = bits(i, 31, 27);
  const uint32_t funct3 = bits(i, 14, 12);
  const uint32_t rs2 = bits(i, 24, 20);
  if (fmt > 1) {
    return false;
  }
  switch (funct5) {
    case 0x00:
    case 0x01:
    case 0x02:
    case 0x03:
      out = shape(CLW_UC_FP, F, F, F, Imm::kNone);  // fadd fsub fmul fdiv
      return legal_rounding_mode(i);
    case 0x0b:
      out = shape(CLW_UC_FP, F, F, N, Imm::kNone);  // fsqrt
      return rs2 == 0 && legal_rounding_mode(i);
    case 0x04:
      out = shape(CLW_UC_FP, F, F, F, Imm::kNone);  // fsgnj fsgnjn fsgnjx
      return funct3 <= 2;
    case 0x05:
      out = shape(CLW_UC_FP, F, F, F, Imm::kNone);  // fmin fmax
      return funct3 <= 1;
    case 0x08:
      out = shape(CLW_UC_FP, F, F, N, Imm::kNone);  // fcvt.s.d fcvt.d.s
      return rs2 == (fmt == 0 ? 1u : 0u) && legal_rounding_mode(i);
    case 0x14:
      out = shape(CLW_UC_FP, X, F, F, Imm::kNone);  // fle flt feq
      return funct3 <= 2;
    case 0x18:
      out = shape(CLW_UC_FP, X, F, N, Imm::kNone);  // fcvt to integer
      return rs2 <= 3 && legal_rounding_mode(i);
    case 0x1a:
      out = shape(CLW_UC_FP, F, X, N, Imm::kNone);  // fcvt from integer
      return rs2 <= 3 && legal_rounding_mode(i);
    case 0x1c:
      out = shape(CLW_UC_FP, X, F, N, Imm::kNone);  // fmv.x.w fmv.x.d fclass
      return rs2 == 0 && funct3 <= 1;
    case 0x1e:
      out = shape(CLW_UC_FP, F, X, N, Imm::kNone);  // fmv.w.x fmv.d.x
      return rs2 == 0 && funct3 == 0;
    default:
      return false;
  }
}

bool decode_system(uint32_t i, Shape& out) {
  const uint32_t funct3 = bits(i, 14, 12);
  if (funct3 == 0) {
    if (i == 0x00000073 || i == 0x00100073 || i == 0x10200073 || i == 0x30200073 || i == 0x10500073) {
      out = shape(CLW_UC_SYSTEM, N, N, N, Imm::kNone);
      return true;
    }
    if (bits(i, 31, 25) == 0x09 && bits(i, 11, 7) == 0) {
      out = shape(CLW_UC_SYSTEM, N, X, X, Imm::kNone);  // sfence.vma
      return true;
    }
    return false;
  }
  if (funct3 == 4) {
    return false;
  }
  if (funct3 < 4) {
    out = shape(CLW_UC_CSR, X, X, N, Imm::kCsr);
  } else {
    out = shape(CLW_UC_CSR, X, N, N, Imm::kCsri);
  }
  return true;
}

// Fills the uop fields that depend on the encoding, and the flags used by fusion and cracking
bool decode32(uint32_t i, ClwDecoded& result) {
  const uint32_t opcode = bits(i, 6, 0);
  const uint32_t funct3 = bits(i, 14, 12);
  const uint32_t rd = bits(i, 11, 7);
  const uint32_t rs1 = bits(i, 19, 15);
  Shape form;
  uint8_t cti_kind = CLW_CTI_NONE;

  switch (opcode) {
    case 0x03:  // LOAD
      if (funct3 == 7) {
        return false;
      }
      form = shape(CLW_UC_LOAD, X, X, N, Imm::kI);
      break;
    case 0x07:  // LOAD-FP
      if (funct3 != 2 && funct3 != 3) {
        return false;
      }
      form = shape(CLW_UC_LOAD, F, X, N, Imm::kI);
      break;
    case 0x0f:  // MISC-MEM
      if (funct3 > 1) {
        return false;
      }
      form = shape(CLW_UC_FENCE, N, N, N, Imm::kNone);
      break;
    case 0x13:  // OP-IMM
      if (funct3 == 1 || funct3 == 5) {
        if (!decode_op_imm_shift(i, form)) {
          return false;
        }
      } else {
        form = shape(CLW_UC_INT, X, X, N, Imm::kI);
        result.addi = funct3 == 0;
      }
      break;
    case 0x17:  // AUIPC
      form = shape(CLW_UC_INT, X, N, N, Imm::kU);
      result.auipc = true;
      break;
    case 0x1b:  // OP-IMM-32
      if (!decode_op_imm_32(i, form)) {
        return false;
      }
      break;
    case 0x23:  // STORE
      if (funct3 > 3) {
        return false;
      }
      form = shape(CLW_UC_STORE, N, X, X, Imm::kS);
      break;
    case 0x27:  // STORE-FP
      if (funct3 != 2 && funct3 != 3) {
        return false;
      }
      form = shape(CLW_UC_STORE, N, X, F, Imm::kS);
      break;
    case 0x2f: {  // AMO
      if (funct3 != 2 && funct3 != 3) {
        return false;
      }
      const uint32_t funct5 = bits(i, 31, 27);
      if (funct5 == 0x02) {
        if (bits(i, 24, 20) != 0) {
          return false;
        }
        form = shape(CLW_UC_LOAD, X, X, N, Imm::kNone);  // lr
      } else if (funct5 == 0x03) {
        form = shape(CLW_UC_STORE, X, X, X, Imm::kNone);  // sc
      } else if (funct5 == 0x01 || funct5 == 0x00 || funct5 == 0x04 || funct5 == 0x0c || funct5 == 0x08 ||
                 funct5 == 0x10 || funct5 == 0x14 || funct5 == 0x18 || funct5 == 0x1c) {
        form = shape(CLW_UC_AMO_STORE, X, X, X, Imm::kNone);
        result.amo = true;
      } else {
        return false;
      }
      break;
    }
    case 0x33:  // OP
      if (!decode_op(i, form)) {
        return false;
      }
      break;
    case 0x37:  // LUI
      form = shape(CLW_UC_INT, X, N, N, Imm::kU);
      result.lui = true;
      break;
    case 0x3b:  // OP-32
      if (!decode_op_32(i, form)) {
        return false;
      }
      break;
    case 0x43:  // MADD MSUB NMSUB NMADD
    case 0x47:
    case 0x4b:
    case 0x4f:
      if (bits(i, 26, 25) > 1 || !legal_rounding_mode(i)) {
        return false;
      }
      form = shape(CLW_UC_FP, F, F, F, Imm::kNone);
      form.rs3 = F;
      break;
    case 0x53:  // OP-FP
      if (!decode_op_fp(i, form)) {
        return false;
      }
      break;
    case 0x63:  // BRANCH
      if (funct3 == 2 || funct3 == 3) {
        return false;
      }
      form = shape(CLW_UC_BRANCH, N, X, X, Imm::kB);
      cti_kind = CLW_CTI_COND;
      break;
    case 0x67:  // JALR
      if (funct3 != 0) {
        return false;
      }
      form = shape(CLW_UC_JUMP, X, X, N, Imm::kI);
      cti_kind = jalr_kind(rd, rs1);
      result.jalr = true;
      break;
    case 0x6f:  // JAL
      form = shape(CLW_UC_JUMP, X, N, N, Imm::kJ);
      cti_kind = is_link(rd) ? CLW_CTI_CALL : CLW_CTI_JUMP;
      break;
    case 0x73:  // SYSTEM
      if (!decode_system(i, form)) {
        return false;
      }
      break;
    default:
      return false;
  }

  ClwUop& uop = result.uop;
  uop.uop_class = form.uop_class;
  uop.rd = make_reg(form.rd, rd);
  uop.rs1 = make_reg(form.rs1, rs1);
  uop.rs2 = make_reg(form.rs2, bits(i, 24, 20));
  uop.rs3 = make_reg(form.rs3, bits(i, 31, 27));
  uop.imm = immediate(form.imm, i);
  uop.cti_kind = cti_kind;
  uop.inst = i;
  return true;
}

ClwUop exception_uop(const ClwDecodeInst& in, uint8_t cause, uint64_t tval, uint32_t inst) {
  ClwUop uop;
  uop.pc = in.pc;
  uop.ftq_idx = in.ftq_idx;
  uop.offset = in.offset;
  uop.eob = true;
  uop.inst_count = 1;
  uop.inst = inst;
  uop.uop_class = CLW_UC_EXCEPTION;
  uop.exc_valid = true;
  uop.exc_cause = cause;
  uop.exc_tval = tval;
  return uop;
}

void set_prediction(ClwUop& uop, const ClwDecodeInst& in) {
  if (uop.cti_kind == CLW_CTI_NONE) {
    uop.pred_taken = false;
    uop.pred_target = 0;
    return;
  }
  uop.pred_taken = in.pred_taken;
  uop.pred_target = in.pred_taken ? in.pred_target : 0;
}

uint32_t rd_of(uint32_t inst) { return bits(inst, 11, 7); }
uint32_t rs1_of(uint32_t inst) { return bits(inst, 19, 15); }

}  // namespace

// SINGLE INSTRUCTION
ClwDecoded clw_decode_inst(uint32_t raw) {
  ClwDecoded result;
  uint32_t inst = raw;
  if ((raw & 3) != 3) {
    result.compressed = true;
    if (!clw_rvc_expand(static_cast<uint16_t>(raw), inst)) {
      result.inst = raw & 0xffff;
      return result;
    }
  }
  result.inst = inst;
  result.legal = decode32(inst, result);
  if (!result.legal) {
    result.amo = result.lui = result.auipc = result.addi = result.jalr = false;
  }
  return result;
}

// FUSION
namespace {

bool fuses(const ClwDecoded& first, const ClwDecoded& second) {
  if (!first.legal || !second.legal) {
    return false;
  }
  const uint32_t rd = rd_of(first.inst);
  if (rd == 0 || rd_of(second.inst) != rd || rs1_of(second.inst) != rd) {
    return false;
  }
  return (first.lui && second.addi) || (first.auipc && second.jalr);
}

}  // namespace

// DECODE GROUP
void clw_decode_group(const ClwDecodeInst* insts, size_t count, std::vector<ClwUop>& out) {
  std::vector<ClwDecoded> decoded(count);
  for (size_t n = 0; n < count; ++n) {
    if (!insts[n].fault) {
      decoded[n] = clw_decode_inst(insts[n].bits);
    }
  }

  for (size_t n = 0; n < count; ++n) {
    const ClwDecodeInst& in = insts[n];

    // Exceptions end the group
    if (in.fault) {
      out.push_back(exception_uop(in, in.fault_cause, in.fault_tval, 0));
      return;
    }
    const ClwDecoded& current = decoded[n];
    if (!current.legal) {
      const uint64_t tval = current.compressed ? (in.bits & 0xffff) : in.bits;
      out.push_back(exception_uop(in, CLW_EXC_ILLEGAL_INST, tval, static_cast<uint32_t>(tval)));
      return;
    }

    ClwUop uop = current.uop;
    uop.pc = in.pc;
    uop.ftq_idx = in.ftq_idx;
    uop.offset = in.offset;
    uop.eob = in.eob;
    uop.inst_count = 1;
    uop.fusion = CLW_FUSE_NONE;

    // Fused pair
    if (n + 1 < count && !insts[n + 1].fault && fuses(current, decoded[n + 1])) {
      const ClwDecodeInst& second_in = insts[n + 1];
      const ClwDecoded& second = decoded[n + 1];
      uop.offset = second_in.offset;
      uop.eob = second_in.eob;
      uop.inst_count = 2;
      uop.rs1 = ClwReg{};
      uop.rs2 = ClwReg{};
      uop.rs3 = ClwReg{};
      uop.imm = current.uop.imm + second.uop.imm;
      if (current.lui) {
        uop.fusion = CLW_FUSE_LUI_ADDI;
        uop.uop_class = CLW_UC_INT;
        uop.cti_kind = CLW_CTI_NONE;
      } else {
        uop.fusion = CLW_FUSE_AUIPC_JALR;
        uop.uop_class = CLW_UC_JUMP;
        uop.cti_kind = second.uop.cti_kind;
      }
      set_prediction(uop, second_in);
      out.push_back(uop);
      ++n;
      continue;
    }

    // Cracked AMO
    if (current.amo) {
      ClwUop load = uop;
      load.uop_class = CLW_UC_AMO_LOAD;
      load.rd = ClwReg{};
      load.rs2 = ClwReg{};
      load.eob = false;
      ClwUop store = uop;
      store.uop_class = CLW_UC_AMO_STORE;
      store.inst_count = 0;
      out.push_back(load);
      out.push_back(store);
      continue;
    }

    set_prediction(uop, in);
    out.push_back(uop);
  }
}

// COMPARISON AND PACKING
bool ClwUop::operator==(const ClwUop& other) const {
  return pc == other.pc && ftq_idx == other.ftq_idx && offset == other.offset && eob == other.eob &&
         inst_count == other.inst_count && inst == other.inst && uop_class == other.uop_class &&
         fusion == other.fusion && rd == other.rd && rs1 == other.rs1 && rs2 == other.rs2 && rs3 == other.rs3 &&
         imm == other.imm && cti_kind == other.cti_kind && pred_taken == other.pred_taken &&
         pred_target == other.pred_target && exc_valid == other.exc_valid && exc_cause == other.exc_cause &&
         exc_tval == other.exc_tval && from_uopc == other.from_uopc;
}

namespace {

// Walks the fields from the most significant end of the packed struct
class BitCursor {
 public:
  explicit BitCursor(uint32_t* words) : words_(words), position_(kClwUopBits) {}
  explicit BitCursor(const uint32_t* words) : read_(words), position_(kClwUopBits) {}

  void put(uint64_t value, int width) {
    position_ -= width;
    for (int bit = 0; bit < width; ++bit) {
      const int index = position_ + bit;
      const uint32_t mask = 1u << (index % 32);
      if ((value >> bit) & 1) {
        words_[index / 32] |= mask;
      } else {
        words_[index / 32] &= ~mask;
      }
    }
  }

  uint64_t get(int width) {
    position_ -= width;
    uint64_t value = 0;
    for (int bit = 0; bit < width; ++bit) {
      const int index = position_ + bit;
      value |= static_cast<uint64_t>((read_[index / 32] >> (index % 32)) & 1) << bit;
    }
    return value;
  }

 private:
  uint32_t* words_ = nullptr;
  const uint32_t* read_ = nullptr;
  int position_;
};

uint64_t reg_bits(const ClwReg& reg) {
  return (static_cast<uint64_t>(reg.valid) << 6) | (static_cast<uint64_t>(reg.fp) << 5) | (reg.index & 0x1f);
}

ClwReg reg_from(uint64_t value) {
  ClwReg reg;
  reg.valid = (value >> 6) & 1;
  reg.fp = (value >> 5) & 1;
  reg.index = static_cast<uint8_t>(value & 0x1f);
  return reg;
}

}  // namespace

void clw_uop_pack(const ClwUop& uop, uint32_t* words) {
  for (int word = 0; word < kClwUopWords; ++word) {
    words[word] = 0;
  }
  BitCursor cursor(words);
  cursor.put(uop.pc, 64);
  cursor.put(uop.ftq_idx, 6);
  cursor.put(uop.offset, 5);
  cursor.put(uop.eob, 1);
  cursor.put(uop.inst_count, 2);
  cursor.put(uop.inst, 32);
  cursor.put(uop.uop_class, 4);
  cursor.put(uop.fusion, 2);
  cursor.put(reg_bits(uop.rd), 7);
  cursor.put(reg_bits(uop.rs1), 7);
  cursor.put(reg_bits(uop.rs2), 7);
  cursor.put(reg_bits(uop.rs3), 7);
  cursor.put(uop.imm, 64);
  cursor.put(uop.cti_kind, 3);
  cursor.put(uop.pred_taken, 1);
  cursor.put(uop.pred_target, 64);
  cursor.put(uop.exc_valid, 1);
  cursor.put(uop.exc_cause, 4);
  cursor.put(uop.exc_tval, 64);
  cursor.put(uop.from_uopc, 1);
}

ClwUop clw_uop_unpack(const uint32_t* words) {
  BitCursor cursor(words);
  ClwUop uop;
  uop.pc = cursor.get(64);
  uop.ftq_idx = static_cast<uint8_t>(cursor.get(6));
  uop.offset = static_cast<uint8_t>(cursor.get(5));
  uop.eob = cursor.get(1);
  uop.inst_count = static_cast<uint8_t>(cursor.get(2));
  uop.inst = static_cast<uint32_t>(cursor.get(32));
  uop.uop_class = static_cast<uint8_t>(cursor.get(4));
  uop.fusion = static_cast<uint8_t>(cursor.get(2));
  uop.rd = reg_from(cursor.get(7));
  uop.rs1 = reg_from(cursor.get(7));
  uop.rs2 = reg_from(cursor.get(7));
  uop.rs3 = reg_from(cursor.get(7));
  uop.imm = cursor.get(64);
  uop.cti_kind = static_cast<uint8_t>(cursor.get(3));
  uop.pred_taken = cursor.get(1);
  uop.pred_target = cursor.get(64);
  uop.exc_valid = cursor.get(1);
  uop.exc_cause = static_cast<uint8_t>(cursor.get(4));
  uop.exc_tval = cursor.get(64);
  uop.from_uopc = cursor.get(1);
  return uop;
}

// TEXT
namespace {

std::string reg_string(const ClwReg& reg) {
  if (!reg.valid) {
    return "-";
  }
  return std::string(reg.fp ? "f" : "x") + std::to_string(reg.index);
}

void append_hex(std::string& text, const char* name, uint64_t value) {
  char buffer[64];
  std::snprintf(buffer, sizeof(buffer), "%s=0x%" PRIx64 " ", name, value);
  text += buffer;
}

void diff_field(std::string& text, const char* name, uint64_t expected, uint64_t actual) {
  if (expected == actual) {
    return;
  }
  char buffer[128];
  std::snprintf(buffer, sizeof(buffer), "%s expected 0x%" PRIx64 " got 0x%" PRIx64 "; ", name, expected, actual);
  text += buffer;
}

}  // namespace

std::string clw_uop_string(const ClwUop& uop) {
  std::string text;
  append_hex(text, "pc", uop.pc);
  append_hex(text, "ftq", uop.ftq_idx);
  append_hex(text, "off", uop.offset);
  append_hex(text, "eob", uop.eob);
  append_hex(text, "cnt", uop.inst_count);
  append_hex(text, "inst", uop.inst);
  append_hex(text, "class", uop.uop_class);
  append_hex(text, "fuse", uop.fusion);
  text += "rd=" + reg_string(uop.rd) + " rs1=" + reg_string(uop.rs1) + " rs2=" + reg_string(uop.rs2) +
          " rs3=" + reg_string(uop.rs3) + " ";
  append_hex(text, "imm", uop.imm);
  append_hex(text, "cti", uop.cti_kind);
  append_hex(text, "ptaken", uop.pred_taken);
  append_hex(text, "ptarget", uop.pred_target);
  append_hex(text, "exc", uop.exc_valid);
  append_hex(text, "cause", uop.exc_cause);
  append_hex(text, "tval", uop.exc_tval);
  append_hex(text, "uopc", uop.from_uopc);
  return text;
}

std::string clw_uop_diff(const ClwUop& expected, const ClwUop& actual) {
  std::string text;
  diff_field(text, "pc", expected.pc, actual.pc);
  diff_field(text, "ftq_idx", expected.ftq_idx, actual.ftq_idx);
  diff_field(text, "offset", expected.offset, actual.offset);
  diff_field(text, "eob", expected.eob, actual.eob);
  diff_field(text, "inst_count", expected.inst_count, actual.inst_count);
  diff_field(text, "inst", expected.inst, actual.inst);
  diff_field(text, "uop_class", expected.uop_class, actual.uop_class);
  diff_field(text, "fusion", expected.fusion, actual.fusion);
  diff_field(text, "rd", reg_bits(expected.rd), reg_bits(actual.rd));
  diff_field(text, "rs1", reg_bits(expected.rs1), reg_bits(actual.rs1));
  diff_field(text, "rs2", reg_bits(expected.rs2), reg_bits(actual.rs2));
  diff_field(text, "rs3", reg_bits(expected.rs3), reg_bits(actual.rs3));
  diff_field(text, "imm", expected.imm, actual.imm);
  diff_field(text, "cti_kind", expected.cti_kind, actual.cti_kind);
  diff_field(text, "pred_taken", expected.pred_taken, actual.pred_taken);
  diff_field(text, "pred_target", expected.pred_target, actual.pred_target);
  diff_field(text, "exc_valid", expected.exc_valid, actual.exc_valid);
  diff_field(text, "exc_cause", expected.exc_cause, actual.exc_cause);
  diff_field(text, "exc_tval", expected.exc_tval, actual.exc_tval);
  diff_field(text, "from_uopc", expected.from_uopc, actual.from_uopc);
  return text;
}
