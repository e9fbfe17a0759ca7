// Shared parameters and types of the Clewiston-IFU front end.
package clw_pkg;

  // ADDRESSES
  localparam int unsigned XLEN = 64;
  localparam int unsigned VA_WIDTH = 48;
  localparam int unsigned PA_WIDTH = 48;
  localparam int unsigned PPN_WIDTH = 44;
  localparam int unsigned VPN_WIDTH = 36;
  localparam int unsigned ASID_WIDTH = 16;

  typedef logic [XLEN-1:0] clw_pc_t;  // full PC, the canonical check needs every bit
  typedef logic [PA_WIDTH-1:0] clw_paddr_t;

  // FETCH BLOCK
  localparam int unsigned BLOCK_BYTES = 32;
  localparam int unsigned BLOCK_HALFWORDS = 16;
  localparam int unsigned LINE_BYTES = 64;

  typedef logic [4:0] clw_offset_t;  // halfword position in the block's window, 0 to 16

  // QUEUES AND LANES
  localparam int unsigned FTQ_ENTRIES = 48;
  localparam int unsigned FTQ_IDX_WIDTH = 6;
  localparam int unsigned UOPQ_ENTRIES = 64;
  localparam int unsigned RENAME_LANES = 8;
  localparam int unsigned RETIRE_LANES = 8;
  localparam int unsigned RESOLVE_PORTS = 2;
  localparam int unsigned DECODE_WIDTH = 6;

  typedef logic [FTQ_IDX_WIDTH-1:0] clw_ftq_idx_t;  // 0 to 47, wraps

  // TWO BLOCKS A CYCLE
  localparam int unsigned BLOCKS_PER_CYCLE = 2;  // index 0 is the older block

  typedef logic [1:0] clw_block_count_t;  // 0 to 2 blocks

  // PRIVILEGE AND TRANSLATION
  typedef enum logic [1:0] {
    PRIV_U = 2'd0,
    PRIV_S = 2'd1,
    PRIV_RESERVED = 2'd2,
    PRIV_M = 2'd3
  } clw_priv_e;

  localparam logic [3:0] SATP_MODE_BARE = 4'd0;
  localparam logic [3:0] SATP_MODE_SV39 = 4'd8;
  localparam logic [3:0] SATP_MODE_SV48 = 4'd9;

  typedef struct packed {
    logic [3:0] mode;
    logic [ASID_WIDTH-1:0] asid;
    logic [PPN_WIDTH-1:0] ppn;
  } clw_satp_t;

  // CONTROL TRANSFER KINDS
  typedef enum logic [2:0] {
    CTI_NONE = 3'd0,
    CTI_COND = 3'd1,  // conditional branch
    CTI_JUMP = 3'd2,  // jal, rd not a link register
    CTI_CALL = 3'd3,  // jal, rd a link register
    CTI_IND = 3'd4,  // jalr without a stack action
    CTI_IND_CALL = 3'd5,  // jalr that pushes only
    CTI_RET = 3'd6,  // jalr that pops only
    CTI_RET_CALL = 3'd7  // jalr that pops, then pushes
  } clw_cti_kind_e;

  // Return stack action of a taken transfer
  function automatic logic clw_cti_push(input clw_cti_kind_e kind);
    return kind inside {CTI_CALL, CTI_IND_CALL, CTI_RET_CALL};
  endfunction

  function automatic logic clw_cti_pop(input clw_cti_kind_e kind);
    return kind inside {CTI_RET, CTI_RET_CALL};
  endfunction

  // What an s2 block assumed in s0, for the younger block beside it
  typedef struct packed {
    logic valid;
    logic taken;
    clw_offset_t end_offset;
    clw_cti_kind_e kind;
    clw_pc_t ret_addr;  // window + 2 * (end_offset + 1)
  } clw_assumed_end_t;

  // EXCEPTION CAUSES
  typedef enum logic [3:0] {
    EXC_INST_ACCESS_FAULT = 4'd1,
    EXC_ILLEGAL_INST = 4'd2,
    EXC_INST_PAGE_FAULT = 4'd12
  } clw_exc_cause_e;

  // MICRO-OP
  typedef enum logic [3:0] {
    UC_INT = 4'd0,
    UC_MUL = 4'd1,
    UC_DIV = 4'd2,
    UC_LOAD = 4'd3,
    UC_STORE = 4'd4,
    UC_AMO_LOAD = 4'd5,  // first half of a cracked AMO
    UC_AMO_STORE = 4'd6,  // second half of a cracked AMO
    UC_BRANCH = 4'd7,
    UC_JUMP = 4'd8,
    UC_FP = 4'd9,
    UC_CSR = 4'd10,
    UC_FENCE = 4'd11,
    UC_SYSTEM = 4'd12,
    UC_EXCEPTION = 4'd13
  } clw_uop_class_e;

  typedef enum logic [1:0] {
    FUSE_NONE = 2'd0,
    FUSE_LUI_ADDI = 2'd1,
    FUSE_AUIPC_JALR = 2'd2
  } clw_fusion_e;

  typedef struct packed {
    logic valid;
    logic fp;  // floating-point register file
    logic [4:0] index;
  } clw_reg_t;

  typedef struct packed {
    clw_pc_t pc;  // first byte of the first instruction
    clw_ftq_idx_t ftq_idx;
    clw_offset_t offset;  // last halfword of the last instruction
    logic eob;  // last micro-op of its block
    logic [1:0] inst_count;  // 2 fused, 1 plain, 0 second half of a crack
    logic [31:0] inst;  // expanded encoding of the first instruction
    clw_uop_class_e uop_class;
    clw_fusion_e fusion;
    clw_reg_t rd;
    clw_reg_t rs1;
    clw_reg_t rs2;
    clw_reg_t rs3;
    logic [XLEN-1:0] imm;
    clw_cti_kind_e cti_kind;
    logic pred_taken;
    clw_pc_t pred_target;
    logic exc_valid;
    clw_exc_cause_e exc_cause;
    logic [XLEN-1:0] exc_tval;
    logic from_uopc;  // delivered by the micro-op cache
  } clw_uop_t;

  // INTERNAL MICRO-OP RECORD
  // The writer and the micro-op queue hold only what cannot be rebuilt at
  // the rename port. A fused lui+addi or auipc+jalr sum needs one bit past
  // the 32 that every single format sign-extends from.
  localparam int unsigned UOP_IMM_WIDTH = 33;

  typedef struct packed {
    clw_offset_t offset;
    logic [1:0] inst_count;
    logic [31:0] inst;
    clw_uop_class_e uop_class;
    clw_fusion_e fusion;
    clw_reg_t rd;
    clw_reg_t rs1;
    clw_reg_t rs2;
    clw_reg_t rs3;
    logic [UOP_IMM_WIDTH-1:0] imm;
    clw_cti_kind_e cti_kind;
  } clw_uop_body_t;

  typedef struct packed {
    clw_pc_t pc;
    clw_ftq_idx_t ftq_idx;
    logic eob;
    clw_uop_body_t body;
    logic pred_taken;
    clw_pc_t pred_target;
    logic exc_valid;
    clw_exc_cause_e exc_cause;
    logic exc_second;  // fetch fault on the second halfword
    logic from_uopc;
  } clw_uop_rec_t;

  // The fields left out are held once per block or rebuilt.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic clw_uop_body_t clw_uop_body(input clw_uop_t uop);
    /* verilator lint_on UNUSEDSIGNAL */
    clw_uop_body_t body;
    body.offset = uop.offset;
    body.inst_count = uop.inst_count;
    body.inst = uop.inst;
    body.uop_class = uop.uop_class;
    body.fusion = uop.fusion;
    body.rd = uop.rd;
    body.rs1 = uop.rs1;
    body.rs2 = uop.rs2;
    body.rs3 = uop.rs3;
    body.imm = uop.imm[UOP_IMM_WIDTH-1:0];
    body.cti_kind = uop.cti_kind;
    return body;
  endfunction

  // A fetch fault's trap value is pc or pc + 2, and the two differ in bit 1.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic clw_uop_rec_t clw_uop_pack(input clw_uop_t uop);
    /* verilator lint_on UNUSEDSIGNAL */
    clw_uop_rec_t rec;
    rec.pc = uop.pc;
    rec.ftq_idx = uop.ftq_idx;
    rec.eob = uop.eob;
    rec.body = clw_uop_body(uop);
    rec.pred_taken = uop.pred_taken;
    rec.pred_target = uop.pred_target;
    rec.exc_valid = uop.exc_valid;
    rec.exc_cause = uop.exc_cause;
    rec.exc_second = uop.exc_valid && (uop.exc_cause != EXC_ILLEGAL_INST) &&
        (uop.exc_tval[1] != uop.pc[1]);
    rec.from_uopc = uop.from_uopc;
    return rec;
  endfunction

  // An illegal instruction's trap value is its encoding, which inst holds.
  function automatic clw_uop_t clw_uop_unpack(input clw_uop_rec_t rec);
    clw_uop_t uop;
    uop.pc = rec.pc;
    uop.ftq_idx = rec.ftq_idx;
    uop.offset = rec.body.offset;
    uop.eob = rec.eob;
    uop.inst_count = rec.body.inst_count;
    uop.inst = rec.body.inst;
    uop.uop_class = rec.body.uop_class;
    uop.fusion = rec.body.fusion;
    uop.rd = rec.body.rd;
    uop.rs1 = rec.body.rs1;
    uop.rs2 = rec.body.rs2;
    uop.rs3 = rec.body.rs3;
    uop.imm = XLEN'($signed(rec.body.imm));
    uop.cti_kind = rec.body.cti_kind;
    uop.pred_taken = rec.pred_taken;
    uop.pred_target = rec.pred_target;
    uop.exc_valid = rec.exc_valid;
    uop.exc_cause = rec.exc_cause;
    if (!rec.exc_valid) uop.exc_tval = '0;
    else if (rec.exc_cause == EXC_ILLEGAL_INST) uop.exc_tval = XLEN'(rec.body.inst);
    else uop.exc_tval = rec.pc + (rec.exc_second ? XLEN'(2) : XLEN'(0));
    uop.from_uopc = rec.from_uopc;
    return uop;
  endfunction

  // BACK-END PORTS
  typedef struct packed {
    logic valid;
    clw_ftq_idx_t ftq_idx;
    clw_offset_t offset;
    clw_cti_kind_e kind;
    logic taken;
    clw_pc_t target;
    logic mispredict;
  } clw_resolve_t;

  typedef struct packed {
    logic valid;
    clw_ftq_idx_t ftq_idx;
    clw_offset_t offset;
    logic eob;
  } clw_retire_t;

  typedef enum logic [2:0] {
    FLUSH_EXCEPTION = 3'd0,
    FLUSH_INTERRUPT = 3'd1,
    FLUSH_PRIV = 3'd2,
    FLUSH_FENCE_I = 3'd3,
    FLUSH_SFENCE_VMA = 3'd4,
    FLUSH_SATP = 3'd5
  } clw_flush_kind_e;

  typedef struct packed {
    logic valid;
    clw_flush_kind_e kind;
    clw_pc_t pc;  // restart PC
    logic vaddr_valid;  // sfence.vma rs1 is not x0
    logic [XLEN-1:0] vaddr;
    logic asid_valid;  // sfence.vma rs2 is not x0
    logic [ASID_WIDTH-1:0] asid;
  } clw_flush_t;

  // L2 TLB PORT
  typedef struct packed {
    logic [VPN_WIDTH-1:0] vpn;
    logic [ASID_WIDTH-1:0] asid;
    logic [3:0] mode;
  } clw_ptw_req_t;

  typedef struct packed {
    logic [PPN_WIDTH-1:0] ppn;
    logic [1:0] level;  // 0 4 KiB, 1 2 MiB, 2 1 GiB, 3 512 GiB
    logic d;
    logic a;
    logic g;
    logic u;
    logic x;
    logic w;
    logic r;
    logic page_fault;
    logic access_fault;
  } clw_ptw_resp_t;

  // AXI4 READ
  localparam int unsigned AXI_ID_WIDTH = 3;
  localparam int unsigned AXI_DATA_WIDTH = 128;

  // GLOBAL HISTORY
  localparam int unsigned GHIST_BUFFER_BITS = 1024;
  localparam int unsigned GHIST_PTR_WIDTH = 10;
  localparam int unsigned GHIST_MAX_LENGTH = 640;
  localparam int unsigned PATH_WIDTH = 16;
  localparam int unsigned TAGE_TABLES = 10;
  localparam int unsigned TAGE_INDEX_WIDTH = 11;
  localparam int unsigned TAGE_TAG_MAX_WIDTH = 12;

  localparam int unsigned SC_RECENT_BITS = 40;  // newest bits, for the corrector

  typedef struct packed {
    logic [GHIST_PTR_WIDTH-1:0] ptr;  // buffer position of the newest bit
    logic [PATH_WIDTH-1:0] path;
    logic [TAGE_TABLES-1:0][TAGE_INDEX_WIDTH-1:0] fold_index;
    logic [TAGE_TABLES-1:0][TAGE_TAG_MAX_WIDTH-1:0] fold_tag0;
    logic [TAGE_TABLES-1:0][TAGE_TAG_MAX_WIDTH-2:0] fold_tag1;
    logic [SC_RECENT_BITS-1:0] recent;  // h[39:0], bit 0 newest
  } clw_hist_ckpt_t;

  // PREDICTION RECORDS
  localparam int unsigned BTB_WAYS = 4;
  localparam int unsigned BTB_SLOTS = 2;
  localparam int unsigned BASE_WRITES_WIDTH = 8;

  // TAGGED TABLES
  localparam int unsigned TAGE_CTR_WIDTH = 3;
  localparam int unsigned TAGE_USEFUL_WIDTH = 2;
  localparam int unsigned TAGE_CONF_WIDTH = 2;
  localparam int unsigned TAGE_WRITES_WIDTH = 8;

  typedef struct packed {
    logic [TAGE_TAG_MAX_WIDTH-1:0] tag;  // high bits zero in narrow tables
    logic [TAGE_CTR_WIDTH-1:0] ctr;  // two's complement, taken at 0 or more
    logic [TAGE_USEFUL_WIDTH-1:0] useful;
  } clw_tage_entry_t;

  // What TAGE hands to the corrector for one slot.
  typedef struct packed {
    logic taken;
    logic [TAGE_CTR_WIDTH-1:0] ctr;  // provider counter, or base counter minus 2
    logic weak_ctr;  // counter is -1 or 0
    logic [TAGE_CONF_WIDTH-1:0] conf;  // 0 base, 1 weak, 2 medium, 3 saturated
  } clw_tage_pred_t;

  // PREDICTOR METADATA
  // Each predictor keeps here what its update needs. The FTQ stores the
  // record without looking into it.
  typedef struct packed {
    logic [BTB_SLOTS-1:0][1:0] base_ctr;  // base counters as read
    logic [BTB_SLOTS-1:0][BASE_WRITES_WIDTH-1:0] base_writes;  // bank write counts at the read
    logic [TAGE_TABLES-1:0][TAGE_INDEX_WIDTH-1:0] index;  // block index of each table
    logic [TAGE_TABLES-1:0][TAGE_TAG_MAX_WIDTH-1:0] tag;
    logic [TAGE_WRITES_WIDTH-1:0] writes;  // tagged entry changes before the read
    logic [BTB_SLOTS-1:0] taken;  // TAGE prediction
    logic [BTB_SLOTS-1:0][TAGE_TABLES-1:0] provider;  // one-hot, zero for the base table
    logic [BTB_SLOTS-1:0][1:0] quiet;  // update changes nothing, by outcome
  } clw_tage_meta_t;

  localparam int unsigned SC_GLOBAL_TABLES = 4;
  localparam int unsigned SC_INDEX_WIDTH = 9;
  localparam int unsigned SC_BIAS_ROW_WIDTH = 8;
  localparam int unsigned SC_LOCAL_WIDTH = 16;
  localparam int unsigned SC_SUM_WIDTH = 11;

  typedef struct packed {
    logic [BTB_SLOTS-1:0][SC_SUM_WIDTH-1:0] centered_sum;  // as predicted
    logic [BTB_SLOTS-1:0] dir;  // TAGE direction and confidence, the bias column
    logic [BTB_SLOTS-1:0][1:0] conf;
    logic [SC_GLOBAL_TABLES-1:0][SC_INDEX_WIDTH-1:0] global_index;
    logic [SC_BIAS_ROW_WIDTH-1:0] bias_row;  // bias table 1, hashed with path history
    logic [SC_LOCAL_WIDTH-1:0] local_hist;  // block's local history as read
  } clw_sc_meta_t;

  // LOOP PREDICTOR
  localparam int unsigned LOOP_SETS = 16;
  localparam int unsigned LOOP_WAYS = 4;
  localparam int unsigned LOOP_ENTRIES = LOOP_SETS * LOOP_WAYS;
  localparam int unsigned LOOP_HASH_WIDTH = 12;
  localparam int unsigned LOOP_TAG_WIDTH = 5 + LOOP_HASH_WIDTH;  // slot offset on top
  localparam int unsigned LOOP_COUNT_WIDTH = 10;
  localparam int unsigned LOOP_OVERLAY_SLOTS = 4;

  typedef struct packed {
    logic confident;  // the entry overrides the slot direction
    logic taken;
  } clw_loop_pred_t;

  // INDIRECT PREDICTOR
  localparam int unsigned ITTAGE_TABLES = 4;
  localparam int unsigned ITTAGE_INDEX_WIDTH = 9;
  localparam int unsigned ITTAGE_TAG_WIDTH = 9;
  localparam int unsigned ITTAGE_TARGET_WIDTH = 47;  // target bits 47 to 1

  typedef struct packed {
    logic valid;
    logic [ITTAGE_TAG_WIDTH-1:0] tag;
    logic [ITTAGE_TARGET_WIDTH-1:0] target;
    logic [1:0] ctr;
  } clw_ittage_entry_t;

  typedef struct packed {
    logic [2:0] provider;  // table 1 to 4, 0 for none
    logic [1:0] provider_ctr;
    logic [ITTAGE_TARGET_WIDTH-1:0] provider_target;
    logic [ITTAGE_TABLES-1:0] valid;  // entries as read
    logic [ITTAGE_TABLES-1:0][ITTAGE_INDEX_WIDTH-1:0] index;
    logic [ITTAGE_TABLES-1:0][ITTAGE_TAG_WIDTH-1:0] tag;
  } clw_ittage_meta_t;

  typedef struct packed {
    clw_tage_meta_t   tage;
    clw_sc_meta_t     sc;
    clw_ittage_meta_t ittage;
  } clw_bp_meta_t;

  typedef struct packed {
    logic valid;
    clw_offset_t offset;  // last halfword of the branch
    clw_cti_kind_e kind;
    logic taken;  // predicted direction
    clw_pc_t target;
  } clw_slot_t;

  // 48 is even, so two consecutive entries, 47 and 0 included, never share a
  // parity bank.
  function automatic clw_ftq_idx_t clw_ftq_idx_next(input clw_ftq_idx_t idx);
    return (idx == clw_ftq_idx_t'(FTQ_ENTRIES - 1)) ? '0 : idx + 1'b1;
  endfunction

  typedef struct packed {
    logic valid;
    clw_ftq_idx_t ftq_idx;  // entry whose checkpoint row is written
    clw_hist_ckpt_t ckpt;  // history before the block
  } clw_ftq_ckpt_rec_t;

  typedef struct packed {
    clw_block_count_t count;  // entries taken at the allocation pointer, A's first
    clw_pc_t [BLOCKS_PER_CYCLE-1:0] start_pc;  // A and B of this search
    clw_ftq_ckpt_rec_t [BLOCKS_PER_CYCLE-1:0] ckpt;  // B of the last search, A of this one
  } clw_ftq_alloc_pair_t;

  typedef struct packed {
    logic valid;
    clw_ftq_idx_t ftq_idx;
    logic drop_younger;  // s2 override, entries younger than ftq_idx are dropped
    clw_offset_t end_offset;
    logic taken;
    clw_cti_kind_e taken_kind;
    clw_pc_t target;  // start of the next block
    clw_slot_t [BTB_SLOTS-1:0] slots;
    logic btb_hit;
    logic [1:0] btb_way;
    clw_bp_meta_t meta;
  } clw_ftq_pred_t;

  typedef struct packed {
    logic valid;
    clw_ftq_idx_t ftq_idx;
    logic push;
    logic pop;
    clw_pc_t ret_addr;
  } clw_ras_op_t;

  typedef struct packed {
    clw_ftq_idx_t ftq_idx;
    clw_pc_t start_pc;
    clw_bp_meta_t meta;
    clw_slot_t [BTB_SLOTS-1:0] slots;  // as predicted
    logic btb_hit;
    logic [1:0] btb_way;
    logic [BTB_SLOTS-1:0] slot_exec;  // resolution seen for the slot's branch
    logic [BTB_SLOTS-1:0] slot_taken;
    logic [BTB_SLOTS-1:0] slot_false;  // predecode found no such branch
    clw_offset_t end_offset;
    logic end_taken;
    clw_cti_kind_e end_kind;
    clw_pc_t end_target;
  } clw_bp_update_t;

  typedef struct packed {
    logic valid;
    logic taken;
    clw_pc_t branch_pc;  // last halfword of the taken transfer
    clw_pc_t target;
  } clw_bp_commit_t;

  // BTB slot correction from an early redirect
  typedef struct packed {
    logic valid;
    clw_pc_t start_pc;
    clw_offset_t offset;
    clw_cti_kind_e kind;  // CTI_NONE removes the slot
    clw_pc_t target;
  } clw_btb_fix_t;

  typedef struct packed {
    logic valid;
    clw_pc_t pc;
    logic use_committed;  // flush: committed history, no checkpoint
    clw_ftq_idx_t ftq_idx;  // block whose checkpoint is restored
    clw_offset_t end_offset;  // its end after the cut
    clw_hist_ckpt_t ckpt;
    logic apply_taken;  // shift one taken transfer into ckpt
    logic drop_block;  // the block of ckpt is dropped, replay nothing of it
    clw_pc_t branch_pc;
    clw_pc_t target;
  } clw_bp_restart_t;

  // FETCH RECORDS
  typedef struct packed {
    clw_ftq_idx_t ftq_idx;
    clw_pc_t start_pc;
    clw_offset_t end_offset;
    logic taken;
    clw_cti_kind_e taken_kind;
    clw_pc_t target;
  } clw_ftq_fetch_t;

  typedef struct packed {
    clw_ftq_fetch_t block;
    logic [BLOCK_BYTES*8-1:0] data;  // whole aligned window
    logic exc_valid;
    clw_exc_cause_e exc_cause;
    logic next_valid;  // first halfword of the next window is present
    logic [15:0] next_data;
    logic next_exc_valid;
    clw_exc_cause_e next_exc_cause;
  } clw_fetch_block_t;

  typedef struct packed {
    logic valid;
    logic empty;  // the block holds no instruction and is dropped
    logic fix_slot;  // the predicted-taken slot is removed, or takes kind and target
    clw_ftq_idx_t ftq_idx;
    clw_offset_t offset;  // new last halfword of the block
    clw_cti_kind_e kind;  // CTI_NONE when the predicted slot holds no branch
    logic taken;
    clw_pc_t target;  // restart PC
  } clw_early_redirect_t;

  typedef enum logic [1:0] {
    REDIRECT_FLUSH = 2'd0,
    REDIRECT_MISPREDICT = 2'd1,
    REDIRECT_EARLY = 2'd2
  } clw_redirect_src_e;

  typedef struct packed {
    logic valid;
    clw_redirect_src_e src;
    clw_ftq_idx_t ftq_idx;  // youngest block kept
    logic keep_none;  // flush that keeps no block
    clw_pc_t pc;
  } clw_redirect_t;

  // MICRO-OP CACHE
  localparam int unsigned UOPC_SETS = 64;
  localparam int unsigned UOPC_WAYS = 8;
  localparam int unsigned UOPC_LINE_UOPS = 8;
  localparam int unsigned UOPC_BLOCK_UOPS = 16;

  // A micro-op as a data way stores it. The hit rebuilds every other field.
  typedef struct packed {
    logic [3:0] position;  // pc bits 4 to 1
    clw_offset_t offset;
    logic [1:0] inst_count;
    logic [31:0] inst;
    clw_uop_class_e uop_class;
    clw_fusion_e fusion;
    clw_reg_t rd;
    clw_reg_t rs1;
    clw_reg_t rs2;
    clw_reg_t rs3;
    logic [XLEN-1:0] imm;
    clw_cti_kind_e cti_kind;
  } clw_uopc_entry_t;

  typedef clw_uopc_entry_t [UOPC_LINE_UOPS-1:0] clw_uopc_line_t;

  typedef struct packed {
    clw_ftq_idx_t ftq_idx;
    logic wait_valid;  // a decoder block was taken from the FTQ just before
    clw_ftq_idx_t wait_idx;
    logic [4:0] count;  // 1 to 16
    clw_uop_t [UOPC_BLOCK_UOPS-1:0] uops;  // program order from entry 0
  } clw_uopc_block_t;

endpackage
