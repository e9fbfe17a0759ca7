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
    input  logic                                  ftq_rec_caught_up,
    input  clw_ftq_idx_t                          ftq_rec_kept_idx,
    input  logic                                  ftq_rec_keep_none,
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
    clw_offset_t offset;
    clw_cti_kind_e kind;
    logic taken;
    clw_pc_t target;
  } rec_request_t;

  function automatic ftq_count_t idx_dist(clw_ftq_idx_t idx, clw_ftq_idx_t base);
    if (idx >= base) return ftq_count_t'(idx) - ftq_count_t'(base);
    return ftq_count_t'(idx) + ftq_count_t'(FTQ_ENTRIES) - ftq_count_t'(base);
  endfunction

  // Address of a halfword of the aligned window
  function automatic clw_pc_t halfword_pc(logic [XLEN-1:5] window, clw_offset_t offset);
    return {window, 5'b0} + {{(XLEN - 6) {1'b0}}, offset, 1'b0};
  endfunction

  rec_request_t request;
  logic flush_wait;
  clw_pc_t flush_pc_q;

  // ARBITRATION
  logic flush_take;
  logic [RESOLVE_PORTS-1:0] mispredict;
  logic mispredict_any;
  logic mispredict_take;
  logic port1_older;
  logic early_take;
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
  assign mispredict_take = mispredict_any && !flush_take && !flush_wait;
  assign early_take = ifu_init_done && pd_rec_early.valid && !flush_take && !mispredict_any
      && !flush_wait && !request.valid
      && idx_dist(
      pd_rec_early.ftq_idx, ftq_rec_commit_idx
  ) < ftq_rec_fetched;

  assign rec_ifu_kill = flush_take || mispredict_any;

  // FTQ CUT AND DROP
  always_comb begin
    rec_ftq_flush = flush_take;
    rec_ftq_drop_valid = mispredict_take || early_take;
    rec_ftq_drop_idx = mispredict_take ? resolve[winner].ftq_idx : pd_rec_early.ftq_idx;
    rec_ftq_early = pd_rec_early;
    rec_ftq_early.valid = early_take;
    rec_ftq_ckpt_read = rec_ftq_drop_valid;
    rec_ftq_ckpt_idx = rec_ftq_drop_idx;
    rec_ras_ckpt_read = rec_ftq_drop_valid;
    rec_ras_ckpt_idx = rec_ftq_drop_idx;
  end

  // PENDING REQUEST
  rec_request_t request_next;
  logic flush_restart;

  always_comb begin
    request_next = '0;
    if (mispredict_take) begin
      request_next.valid = 1'b1;
      request_next.src = REDIRECT_MISPREDICT;
      request_next.ftq_idx = resolve[winner].ftq_idx;
      request_next.offset = resolve[winner].offset;
      request_next.kind = resolve[winner].kind;
      request_next.taken = resolve[winner].taken;
      request_next.target = resolve[winner].target;
    end else if (early_take) begin
      request_next.valid = 1'b1;
      request_next.src = REDIRECT_EARLY;
      request_next.ftq_idx = pd_rec_early.ftq_idx;
      request_next.offset = pd_rec_early.offset;
      request_next.kind = pd_rec_early.kind;
      request_next.taken = pd_rec_early.taken;
      request_next.target = pd_rec_early.target;
    end
  end

  // A flush restarts once every kept block has committed, so the committed
  // history and return stack already hold its last retired micro-op.
  assign flush_restart = flush_wait && ftq_rec_caught_up && !flush_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request <= '0;
      flush_wait <= 1'b0;
      flush_pc_q <= '0;
    end else begin
      request <= request_next;
      if (flush_take) begin
        flush_wait <= 1'b1;
        flush_pc_q <= flush_pc;
      end else if (flush_restart) begin
        flush_wait <= 1'b0;
      end
    end
  end

  assign rec_ftq_hold = request.valid || flush_wait;
  assign rec_bp_hold  = rec_ftq_hold;

  // RESTART
  clw_pc_t branch_pc;
  clw_pc_t sequential_pc;
  logic restart_redirect;
  logic stack_push;
  logic stack_pop;

  assign branch_pc = halfword_pc(ftq_rec_window, request.offset);
  assign sequential_pc = halfword_pc(ftq_rec_window, request.offset + 1'b1);
  assign restart_redirect = request.valid;
  assign stack_push = request.taken && (request.kind inside {CTI_CALL, CTI_IND_CALL, CTI_RET_CALL});
  assign stack_pop = request.taken && (request.kind inside {CTI_RET, CTI_RET_CALL});

  always_comb begin
    rec_bp_restart   = '0;
    rec_ifu_redirect = '0;
    if (flush_restart) begin
      rec_bp_restart.valid = 1'b1;
      rec_bp_restart.pc = flush_pc_q;
      rec_bp_restart.use_committed = 1'b1;
      rec_ifu_redirect.valid = 1'b1;
      rec_ifu_redirect.src = REDIRECT_FLUSH;
      rec_ifu_redirect.ftq_idx = ftq_rec_kept_idx;
      rec_ifu_redirect.keep_none = ftq_rec_keep_none;
      rec_ifu_redirect.pc = flush_pc_q;
    end else if (restart_redirect) begin
      rec_bp_restart.valid = 1'b1;
      if (request.src == REDIRECT_EARLY || request.taken) rec_bp_restart.pc = request.target;
      else rec_bp_restart.pc = sequential_pc;
      rec_bp_restart.ckpt = ftq_rec_ckpt;
      rec_bp_restart.apply_taken = request.taken;
      rec_bp_restart.branch_pc = branch_pc;
      rec_bp_restart.target = request.target;
      rec_ifu_redirect.valid = 1'b1;
      rec_ifu_redirect.src = request.src;
      rec_ifu_redirect.ftq_idx = request.ftq_idx;
      rec_ifu_redirect.pc = rec_bp_restart.pc;
    end
  end

  always_comb begin
    rec_ras_restore_valid = flush_restart || restart_redirect;
    rec_ras_restore_committed = flush_restart;
    rec_ras_restore_idx = request.ftq_idx;
    rec_ras_restore_push = stack_push;
    rec_ras_restore_pop = stack_pop;
    rec_ras_restore_ret_addr = sequential_pc;
  end

  assign perf_mispredict = restart_redirect && !flush_restart && request.src == REDIRECT_MISPREDICT;
  assign perf_early_redirect = restart_redirect && !flush_restart && request.src == REDIRECT_EARLY;

endmodule
