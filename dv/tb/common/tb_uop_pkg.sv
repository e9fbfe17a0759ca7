// Legal random micro-ops and their queue records for the unit benches.
package tb_uop_pkg;
  import clw_pkg::*;

  // MICRO-OP CONTENTS
  // Fields follow the micro-op format: immediates fit 33 signed bits, the
  // trap value follows from the cause, and only a predicted-taken transfer
  // carries a target.
  function automatic logic [XLEN-1:0] random_imm();
    logic [32:0] low;
    low = {1'($urandom), 32'($urandom)};
    return XLEN'($signed(low));
  endfunction

  function automatic clw_reg_t random_reg();
    return clw_reg_t'(7'($urandom));
  endfunction

  function automatic clw_uop_t random_body(input clw_ftq_idx_t idx);
    clw_uop_t uop;
    uop = '0;
    uop.ftq_idx = idx;
    uop.offset = clw_offset_t'($urandom_range(16));
    uop.inst_count = 2'($urandom_range(2));
    uop.inst = 32'($urandom);
    uop.uop_class = clw_uop_class_e'($urandom_range(UC_SYSTEM));
    uop.fusion = clw_fusion_e'($urandom_range(FUSE_AUIPC_JALR));
    uop.rd = random_reg();
    uop.rs1 = random_reg();
    uop.rs2 = random_reg();
    uop.rs3 = random_reg();
    uop.imm = random_imm();
    uop.cti_kind = clw_cti_kind_e'($urandom_range(CTI_RET_CALL));
    return uop;
  endfunction

  function automatic clw_pc_t random_pc();
    return {32'($urandom), 32'($urandom)} & ~XLEN'(1);
  endfunction

  function automatic clw_uop_t exception_of(input clw_uop_t source);
    clw_uop_t uop;
    uop = '0;
    uop.pc = source.pc;
    uop.ftq_idx = source.ftq_idx;
    uop.offset = source.offset;
    uop.eob = 1'b1;
    uop.inst_count = 2'd1;
    uop.uop_class = UC_EXCEPTION;
    uop.from_uopc = source.from_uopc;
    uop.exc_valid = 1'b1;
    unique case ($urandom_range(2))
      0: begin
        uop.exc_cause = EXC_ILLEGAL_INST;
        uop.inst = ($urandom_range(1) == 0) ? 32'($urandom) : {16'd0, 16'($urandom)};
        uop.exc_tval = XLEN'(uop.inst);
      end
      1: begin
        uop.exc_cause = EXC_INST_PAGE_FAULT;
        uop.exc_tval = uop.pc + (($urandom_range(1) == 0) ? XLEN'(0) : XLEN'(2));
      end
      default: begin
        uop.exc_cause = EXC_INST_ACCESS_FAULT;
        uop.exc_tval = uop.pc;
      end
    endcase
    return uop;
  endfunction

  // The queue record drops the trap value and the immediate's sign bits,
  // which the micro-op format lets the rename port rebuild.
  function automatic clw_uop_rec_t record_of(input clw_uop_t uop);
    clw_uop_rec_t rec;
    rec.pc = uop.pc;
    rec.ftq_idx = uop.ftq_idx;
    rec.eob = uop.eob;
    rec.body.offset = uop.offset;
    rec.body.inst_count = uop.inst_count;
    rec.body.inst = uop.inst;
    rec.body.uop_class = uop.uop_class;
    rec.body.fusion = uop.fusion;
    rec.body.rd = uop.rd;
    rec.body.rs1 = uop.rs1;
    rec.body.rs2 = uop.rs2;
    rec.body.rs3 = uop.rs3;
    rec.body.imm = uop.imm[UOP_IMM_WIDTH-1:0];
    rec.body.cti_kind = uop.cti_kind;
    rec.pred_taken = uop.pred_taken;
    rec.pred_target = uop.pred_target;
    rec.exc_valid = uop.exc_valid;
    rec.exc_cause = uop.exc_cause;
    rec.exc_second = uop.exc_valid && uop.exc_cause != EXC_ILLEGAL_INST &&
        uop.exc_tval == uop.pc + XLEN'(2);
    rec.from_uopc = uop.from_uopc;
    return rec;
  endfunction

endpackage
