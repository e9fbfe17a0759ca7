// Redirect and flush arbitration and the restart of the predictor.
module clw_recover
  import clw_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ifu_init_done,

    // BACK END
    input clw_resolve_t [RESOLVE_PORTS-1:0] resolve,
    input logic                             flush_valid,
    input clw_pc_t                          flush_pc,

    // PREDECODE
    input clw_early_redirect_t pd_rec_early,

    // FTQ
    input  clw_ftq_idx_t                          ftq_rec_commit_idx,
    input  logic                [FTQ_IDX_WIDTH:0] ftq_rec_fetched,
    input  clw_hist_ckpt_t                        ftq_rec_ckpt,
    input  logic                [       XLEN-1:5] ftq_rec_window,
    input  logic                                  ftq_rec_flush_keep,
    input  clw_ftq_idx_t                          ftq_rec_flush_idx,
    input  clw_offset_t                           ftq_rec_end_offset,
    input  logic                                  ftq_rec_end_taken,
    input  clw_cti_kind_e                         ftq_rec_end_kind,
    input  clw_pc_t                               ftq_rec_end_target,
    output logic                                  rec_ftq_hold,
    output logic                                  rec_ftq_flush,
    output logic                                  rec_ftq_drop_valid,
    output clw_ftq_idx_t                          rec_ftq_drop_idx,
    output clw_early_redirect_t                   rec_ftq_early,
    output logic                                  rec_ftq_ckpt_read,
    output clw_ftq_idx_t                          rec_ftq_ckpt_idx,

    // RETURN STACK
    output logic         rec_ras_ckpt_read,
    output clw_ftq_idx_t rec_ras_ckpt_idx,
    output logic         rec_ras_restore_valid,
    output logic         rec_ras_restore_committed,
    output clw_ftq_idx_t rec_ras_restore_idx,
    output logic         rec_ras_restore_push,
    output logic         rec_ras_restore_pop,
    output clw_pc_t      rec_ras_restore_ret_addr,

    // PREDICTOR AND FETCH
    output logic            rec_ifu_kill,
    output clw_redirect_t   rec_ifu_redirect,
    output clw_bp_restart_t rec_bp_restart,
    output logic            rec_bp_hold,

    // PERFORMANCE EVENTS
    output logic perf_mispredict,
    output logic perf_early_redirect
);

  typedef logic [FTQ_IDX_WIDTH:0] ftq_count_t;

  typedef struct packed {
    logic valid;
    clw_redirect_src_e src;
    clw_ftq_idx_t ftq_idx;
    logic keep_none;  // flush that keeps no uncommitted block
    logic drop_block;  // early redirect that drops its own empty block
    clw_pc_t pc;  // restart PC of a flush or an early redirect
  } rec_request_t;

  function automatic ftq_count_t idx_dist(clw_ftq_idx_t idx, clw_ftq_idx_t base);
    if (idx >= base) return ftq_count_t'(idx) - ftq_count_t'(base);
    return ftq_count_t'(idx) + ftq_count_t'(FTQ_ENTRIES) - ftq_count_t'(base);
  endfunction

  // Address of a halfword of the aligned window
  function automatic clw_pc_t halfword_pc(logic [XLEN-1:5] window, clw_offset_t offset);
    return {window, 5'b0} + {{(XLEN - 6) {1'b0}}, offset, 1'b0};
  endfunction

  // ARBITRATION
  rec_request_t request;
  logic flush_take;
  logic [RESOLVE_PORTS-1:0] mispredict;
  logic mispredict_any;
  logic port1_older;
  logic early_take;
  ftq_count_t early_age;
  logic winner;
  ftq_count_t [RESOLVE_PORTS-1:0] age;

  always_comb begin
    for (int port = 0; port < RESOLVE_PORTS; port++) begin
      mispredict[port] = ifu_init_done && resolve[port].valid && resolve[port].mispredict;
      age[port] = idx_dist(resolve[port].ftq_idx, ftq_rec_commit_idx);
    end
  end

  assign mispredict_any = |mispredict;
  assign port1_older = mispredict[1] && (!mispredict[0]
      || {age[1], resolve[1].offset} < {age[0], resolve[0].offset});
  assign winner = port1_older;

  assign flush_take = ifu_init_done && flush_valid;
  assign early_age = idx_dist(pd_rec_early.ftq_idx, ftq_rec_commit_idx);
  assign early_take = ifu_init_done && pd_rec_early.valid && !flush_take && !mispredict_any
      && !request.valid && early_age < ftq_rec_fetched;

  assign rec_ifu_kill = flush_take || mispredict_any;

  // FTQ CUT, DROP AND CHECKPOINT READ
  logic ckpt_read;
  clw_ftq_idx_t ckpt_idx;

  always_comb begin
    rec_ftq_flush = flush_take;
    rec_ftq_drop_valid = !flush_take && (mispredict_any || early_take);
    rec_ftq_drop_idx = mispredict_any ? resolve[winner].ftq_idx : pd_rec_early.ftq_idx;
    rec_ftq_early = pd_rec_early;
    rec_ftq_early.valid = early_take;

    ckpt_read = rec_ftq_drop_valid || (flush_take && ftq_rec_flush_keep);
    ckpt_idx = flush_take ? ftq_rec_flush_idx : rec_ftq_drop_idx;
    rec_ftq_ckpt_read = ckpt_read;
    rec_ftq_ckpt_idx = ckpt_idx;
    rec_ras_ckpt_read = ckpt_read;
    rec_ras_ckpt_idx = ckpt_idx;
  end

  // PENDING REQUEST
  rec_request_t request_next;

  always_comb begin
    request_next = '0;
    request_next.valid = flush_take || rec_ftq_drop_valid;
    request_next.ftq_idx = ckpt_idx;
    if (flush_take) begin
      request_next.src = REDIRECT_FLUSH;
      request_next.keep_none = !ftq_rec_flush_keep;
      request_next.pc = flush_pc;
    end else if (mispredict_any) begin
      request_next.src = REDIRECT_MISPREDICT;
    end else begin
      request_next.src = REDIRECT_EARLY;
      request_next.drop_block = pd_rec_early.empty;
      request_next.pc = pd_rec_early.target;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) request <= '0;
    else request <= request_next;
  end

  assign rec_ftq_hold = request.valid;
  assign rec_bp_hold  = request.valid;

  // RESTART
  // Every kept block has its end fixed by the cut at the request edge, so
  // the restart replays that end on the block's checkpoint. A flush that
  // keeps no uncommitted block takes the committed state instead. A dropped
  // empty block restores its own checkpoint with nothing replayed, which is
  // the state after the block before it, even when that block has committed.
  logic from_committed;
  logic end_taken;
  clw_ftq_idx_t kept_idx;
  clw_pc_t branch_pc;
  clw_pc_t sequential_pc;
  clw_pc_t restart_pc;

  assign from_committed = request.src == REDIRECT_FLUSH && request.keep_none;
  assign end_taken = ftq_rec_end_taken && !request.drop_block;
  assign kept_idx = !request.drop_block ? request.ftq_idx :
      (request.ftq_idx == '0) ? clw_ftq_idx_t'(FTQ_ENTRIES - 1) : request.ftq_idx - 1'b1;
  assign branch_pc = halfword_pc(ftq_rec_window, ftq_rec_end_offset);
  assign sequential_pc = halfword_pc(ftq_rec_window, ftq_rec_end_offset + 1'b1);

  always_comb begin
    if (request.src != REDIRECT_MISPREDICT) restart_pc = request.pc;
    else if (ftq_rec_end_taken) restart_pc = ftq_rec_end_target;
    else restart_pc = sequential_pc;
  end

  always_comb begin
    rec_bp_restart = '0;
    rec_bp_restart.valid = request.valid;
    rec_bp_restart.pc = restart_pc;
    rec_bp_restart.use_committed = from_committed;
    if (!from_committed) begin
      rec_bp_restart.ftq_idx = request.ftq_idx;
      rec_bp_restart.end_offset = ftq_rec_end_offset;
      rec_bp_restart.ckpt = ftq_rec_ckpt;
      rec_bp_restart.apply_taken = end_taken;
      rec_bp_restart.drop_block = request.drop_block;
      rec_bp_restart.branch_pc = branch_pc;
      rec_bp_restart.target = ftq_rec_end_target;
    end

    rec_ifu_redirect.valid = request.valid;
    rec_ifu_redirect.src = request.src;
    rec_ifu_redirect.ftq_idx = kept_idx;
    rec_ifu_redirect.keep_none = from_committed;
    rec_ifu_redirect.pc = restart_pc;
  end

  // RETURN STACK RESTORE
  always_comb begin
    rec_ras_restore_valid = request.valid;
    rec_ras_restore_committed = from_committed;
    rec_ras_restore_idx = request.ftq_idx;
    rec_ras_restore_push = end_taken && clw_cti_push(ftq_rec_end_kind);
    rec_ras_restore_pop = end_taken && clw_cti_pop(ftq_rec_end_kind);
    rec_ras_restore_ret_addr = sequential_pc;
  end

  assign perf_mispredict = request.valid && request.src == REDIRECT_MISPREDICT;
  assign perf_early_redirect = request.valid && request.src == REDIRECT_EARLY;

endmodule
