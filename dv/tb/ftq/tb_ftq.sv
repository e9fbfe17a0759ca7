// FTQ, return stack and recovery testbench against a block-level model.
module tb_ftq;
  import clw_pkg::*;
  import tb_ftq_block_pkg::*;

  localparam int RAS_DEPTH = 32;
  localparam int PHASE_CYCLES = 6000;
  localparam int PHASES = 8;
  localparam int WATCHDOG_CYCLES = 3000;

  typedef enum int {
    PHASE_MIXED,
    PHASE_CALLS,
    PHASE_RETURNS,
    PHASE_UPDATE_STALL,
    PHASE_DOUBLE_MISPREDICT,
    PHASE_FLUSHES,
    PHASE_PAIRS,
    PHASE_RESET
  } phase_e;

  typedef struct {
    int seq;
    int idx;
    int offset;
    bit eob;
    bit branch;
    bit pred_taken;
    clw_cti_kind_e kind;
    clw_pc_t pred_target;
    bit resolved;
  } uop_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic ifu_init_done = 1'b0;

  always #5 clk = ~clk;

  // Reset falls after time zero so that every asynchronous reset sees an edge
  initial #1 rst_n = 1'b0;

  // DUT
  clw_ftq_alloc_pair_t bp_ftq_alloc_s0;
  clw_ftq_idx_t ftq_bp_alloc_idx;
  clw_block_count_t ftq_bp_room;
  clw_ftq_pred_t [BLOCKS_PER_CYCLE-1:0] bp_ftq_pred_s2;
  clw_ras_op_t bp_ras_op_s2;  // driven as the older op of clw_ras
  clw_pc_t [BLOCKS_PER_CYCLE-1:0] ras_bp_top;
  logic [BLOCKS_PER_CYCLE-1:0] ftq_bp_update_valid;
  clw_bp_update_t [BLOCKS_PER_CYCLE-1:0] ftq_bp_update;
  clw_block_count_t bp_ftq_update_take;
  clw_bp_commit_t [BLOCKS_PER_CYCLE-1:0] ftq_bp_commit;
  clw_btb_fix_t ftq_bp_fix;
  clw_bp_restart_t rec_bp_restart;
  logic rec_bp_hold;
  logic ftq_fetch_valid;
  clw_ftq_fetch_t ftq_fetch_block;
  logic fetch_ftq_ready;
  logic ftq_fetch_alloc;
  logic ftq_fetch_next_valid;
  clw_pc_t ftq_fetch_next_pc;
  logic ftq_icache_prefetch_valid;
  clw_pc_t ftq_icache_prefetch_pc;
  clw_ftq_idx_t ftq_icache_prefetch_idx;
  logic icache_ftq_prefetch_ready;
  clw_early_redirect_t pd_rec_early;
  logic rec_ifu_kill;
  clw_redirect_t rec_ifu_redirect;
  clw_resolve_t [RESOLVE_PORTS-1:0] resolve;
  clw_retire_t [RETIRE_LANES-1:0] retire;
  clw_flush_t flush;
  logic perf_mispredict;
  logic perf_early_redirect;

  logic rec_ftq_hold;
  logic rec_ftq_flush;
  logic rec_ftq_drop_valid;
  clw_ftq_idx_t rec_ftq_drop_idx;
  clw_early_redirect_t rec_ftq_early;
  logic rec_ftq_ckpt_read;
  clw_ftq_idx_t rec_ftq_ckpt_idx;
  clw_hist_ckpt_t ftq_rec_ckpt;
  logic [XLEN-1:5] ftq_rec_window;
  clw_ftq_idx_t ftq_rec_commit_idx;
  logic [FTQ_IDX_WIDTH:0] ftq_rec_fetched;
  logic ftq_rec_flush_keep;
  clw_ftq_idx_t ftq_rec_flush_idx;
  clw_offset_t ftq_rec_end_offset;
  logic ftq_rec_end_taken;
  clw_cti_kind_e ftq_rec_end_kind;
  clw_pc_t ftq_rec_end_target;
  clw_ftq_idx_t ftq_ras_oldest_idx;
  logic [BLOCKS_PER_CYCLE-1:0] ftq_ras_commit_valid;
  clw_ftq_idx_t [BLOCKS_PER_CYCLE-1:0] ftq_ras_commit_idx;
  logic [BLOCKS_PER_CYCLE-1:0] ftq_ras_commit_push;
  logic [BLOCKS_PER_CYCLE-1:0] ftq_ras_commit_pop;
  clw_pc_t [BLOCKS_PER_CYCLE-1:0] ftq_ras_commit_ret_addr;
  logic rec_ras_ckpt_read;
  clw_ftq_idx_t rec_ras_ckpt_idx;
  logic rec_ras_restore_valid;
  logic rec_ras_restore_committed;
  clw_ftq_idx_t rec_ras_restore_idx;
  logic rec_ras_restore_push;
  logic rec_ras_restore_pop;
  clw_pc_t rec_ras_restore_ret_addr;

  clw_ftq u_ftq (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .ifu_init_done            (ifu_init_done),
      .bp_ftq_alloc_s0          (bp_ftq_alloc_s0),
      .ftq_bp_alloc_idx         (ftq_bp_alloc_idx),
      .ftq_bp_room              (ftq_bp_room),
      .bp_ftq_pred_s2           (bp_ftq_pred_s2),
      .ftq_bp_update_valid      (ftq_bp_update_valid),
      .ftq_bp_update            (ftq_bp_update),
      .bp_ftq_update_take       (bp_ftq_update_take),
      .ftq_bp_commit            (ftq_bp_commit),
      .ftq_bp_fix               (ftq_bp_fix),
      .ftq_fetch_valid          (ftq_fetch_valid),
      .ftq_fetch_block          (ftq_fetch_block),
      .fetch_ftq_ready          (fetch_ftq_ready),
      .ftq_fetch_alloc          (ftq_fetch_alloc),
      .ftq_fetch_next_valid     (ftq_fetch_next_valid),
      .ftq_fetch_next_pc        (ftq_fetch_next_pc),
      .ftq_icache_prefetch_valid(ftq_icache_prefetch_valid),
      .ftq_icache_prefetch_pc   (ftq_icache_prefetch_pc),
      .ftq_icache_prefetch_idx  (ftq_icache_prefetch_idx),
      .icache_ftq_prefetch_ready(icache_ftq_prefetch_ready),
      .resolve                  (resolve),
      .retire                   (retire),
      .rec_ftq_hold             (rec_ftq_hold),
      .rec_ftq_flush            (rec_ftq_flush),
      .rec_ftq_drop_valid       (rec_ftq_drop_valid),
      .rec_ftq_drop_idx         (rec_ftq_drop_idx),
      .rec_ftq_early            (rec_ftq_early),
      .rec_ftq_ckpt_read        (rec_ftq_ckpt_read),
      .rec_ftq_ckpt_idx         (rec_ftq_ckpt_idx),
      .ftq_rec_ckpt             (ftq_rec_ckpt),
      .ftq_rec_window           (ftq_rec_window),
      .ftq_rec_commit_idx       (ftq_rec_commit_idx),
      .ftq_rec_fetched          (ftq_rec_fetched),
      .ftq_rec_flush_keep       (ftq_rec_flush_keep),
      .ftq_rec_flush_idx        (ftq_rec_flush_idx),
      .ftq_rec_end_offset       (ftq_rec_end_offset),
      .ftq_rec_end_taken        (ftq_rec_end_taken),
      .ftq_rec_end_kind         (ftq_rec_end_kind),
      .ftq_rec_end_target       (ftq_rec_end_target),
      .ftq_ras_oldest_idx       (ftq_ras_oldest_idx),
      .ftq_ras_commit_valid     (ftq_ras_commit_valid),
      .ftq_ras_commit_idx       (ftq_ras_commit_idx),
      .ftq_ras_commit_push      (ftq_ras_commit_push),
      .ftq_ras_commit_pop       (ftq_ras_commit_pop),
      .ftq_ras_commit_ret_addr  (ftq_ras_commit_ret_addr)
  );

  clw_ras u_ras (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .bp_ras_ckpt_valid_s2     ({1'b0, bp_ras_op_s2.valid}),
      .bp_ras_ckpt_idx_s2       ({clw_ftq_idx_t'(0), bp_ras_op_s2.ftq_idx}),
      .bp_ras_op_s2             ({clw_ras_op_t'(0), bp_ras_op_s2}),
      .bp_ras_assumed_s2        ('0),
      .ras_bp_top               (ras_bp_top),
      .ftq_ras_oldest_idx       (ftq_ras_oldest_idx),
      .ftq_ras_commit_valid     (ftq_ras_commit_valid),
      .ftq_ras_commit_idx       (ftq_ras_commit_idx),
      .ftq_ras_commit_push      (ftq_ras_commit_push),
      .ftq_ras_commit_pop       (ftq_ras_commit_pop),
      .ftq_ras_commit_ret_addr  (ftq_ras_commit_ret_addr),
      .rec_ras_ckpt_read        (rec_ras_ckpt_read),
      .rec_ras_ckpt_idx         (rec_ras_ckpt_idx),
      .rec_ras_restore_valid    (rec_ras_restore_valid),
      .rec_ras_restore_committed(rec_ras_restore_committed),
      .rec_ras_restore_idx      (rec_ras_restore_idx),
      .rec_ras_restore_push     (rec_ras_restore_push),
      .rec_ras_restore_pop      (rec_ras_restore_pop),
      .rec_ras_restore_ret_addr (rec_ras_restore_ret_addr)
  );

  clw_recover u_recover (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .ifu_init_done            (ifu_init_done),
      .resolve                  (resolve),
      .flush_valid              (flush.valid),
      .flush_pc                 (flush.pc),
      .pd_rec_early             (pd_rec_early),
      .ftq_rec_commit_idx       (ftq_rec_commit_idx),
      .ftq_rec_fetched          (ftq_rec_fetched),
      .ftq_rec_ckpt             (ftq_rec_ckpt),
      .ftq_rec_window           (ftq_rec_window),
      .ftq_rec_flush_keep       (ftq_rec_flush_keep),
      .ftq_rec_flush_idx        (ftq_rec_flush_idx),
      .ftq_rec_end_offset       (ftq_rec_end_offset),
      .ftq_rec_end_taken        (ftq_rec_end_taken),
      .ftq_rec_end_kind         (ftq_rec_end_kind),
      .ftq_rec_end_target       (ftq_rec_end_target),
      .rec_ftq_hold             (rec_ftq_hold),
      .rec_ftq_flush            (rec_ftq_flush),
      .rec_ftq_drop_valid       (rec_ftq_drop_valid),
      .rec_ftq_drop_idx         (rec_ftq_drop_idx),
      .rec_ftq_early            (rec_ftq_early),
      .rec_ftq_ckpt_read        (rec_ftq_ckpt_read),
      .rec_ftq_ckpt_idx         (rec_ftq_ckpt_idx),
      .rec_ras_ckpt_read        (rec_ras_ckpt_read),
      .rec_ras_ckpt_idx         (rec_ras_ckpt_idx),
      .rec_ras_restore_valid    (rec_ras_restore_valid),
      .rec_ras_restore_committed(rec_ras_restore_committed),
      .rec_ras_restore_idx      (rec_ras_restore_idx),
      .rec_ras_restore_push     (rec_ras_restore_push),
      .rec_ras_restore_pop      (rec_ras_restore_pop),
      .rec_ras_restore_ret_addr (rec_ras_restore_ret_addr),
      .rec_ifu_kill             (rec_ifu_kill),
      .rec_ifu_redirect         (rec_ifu_redirect),
      .rec_bp_restart           (rec_bp_restart),
      .rec_bp_hold              (rec_bp_hold),
      .perf_mispredict          (perf_mispredict),
      .perf_early_redirect      (perf_early_redirect)
  );

  // RUN STATE
  int cycle;
  int errors;
  phase_e phase;
  bit trace;
  int next_seq;
  tb_ftq_block blocks[int];  // every block by sequence number

  task automatic fail(string message);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  function automatic clw_pc_t random_pc();
    return {$urandom(), $urandom()} & 64'h0000_7fff_ffff_fffe;
  endfunction

  // MODEL
  // Blocks from the update pointer to the allocation pointer, in order. The
  // first commit_count are committed and wait for their update.
  tb_ftq_block model_queue[$];
  int commit_count;
  int fetch_count;
  int prefetch_count;  // blocks behind the prefetch pointer
  int prefetch_ahead_cycles;
  int prefetch_fires;
  int model_next_idx;
  bit last_valid;
  int last_seq;
  int last_offset;
  bit last_eob;
  clw_pc_t model_stack[RAS_DEPTH];
  int model_tos;

  // Expected restart
  bit expect_restart;
  clw_bp_restart_t expect_bp_restart;
  clw_redirect_t expect_redirect;
  bit recovering;
  bit expect_fix;  // BTB slot correction, one cycle after the request
  clw_btb_fix_t expect_fix_record;

  // Coverage
  int restarts_mispredict;
  int restarts_early;
  int restarts_flush;
  int empty_drops;
  int empty_drops_committed;  // every block before the dropped one has committed
  int slot_fixes;
  int empty_slot_fixes;
  int double_mispredicts;
  int older_on_port1;
  int flush_with_mispredict_retire;
  int flush_when_full;
  int full_cycles;
  int update_stall_full;
  int younger_slot_cleared;
  int resolve_with_retire;
  int ras_overflows;
  int commits;
  int commit_pairs;
  int commit_pairs_flush;
  int commit_pairs_last;  // the second block holds the last retired micro-op
  int commit_pairs_last_quiet;  // and nothing retires in the commit cycle
  int commit_pairs_last_flush;  // and a flush arrives in the commit cycle
  int updates;
  int update_takes[3];  // by blocks taken, with at least that many offered
  int alloc_pairs;
  int alloc_pairs_wrap;  // A in entry 47, B in entry 0
  int alloc_one_free;  // two asked, one granted
  int stale_b_rows;  // B's row for an entry dropped since its allocation
  int pred_pairs;
  int pred_pairs_wrap;
  int younger_dropped;  // the older s2 record overrides beside a younger one
  int younger_overrides;
  int look_after_pair;  // next fetch entry is B, a cycle after the pair
  // The return stack takes one s2 block a cycle, so the younger block of a
  // pair gives its checkpoint row and op in the next cycle, which the
  // allocation keeps free of s2 blocks. The model is a cycle ahead then.
  bit ras_lag;  // the younger block's op is given in this cycle
  tb_ftq_block ras_lag_block;
  bit pair_accepted;  // the allocation of the last cycle was a kept pair
  int last_commit_cycle;
  bit [5:0] flush_kinds_seen;

  function automatic int queue_pos(int idx, int from);
    for (int i = from; i < model_queue.size(); i++) begin
      if (model_queue[i].idx == idx) return i;
    end
    return -1;
  endfunction

  function automatic int seq_pos(int seq);
    foreach (model_queue[i]) if (model_queue[i].seq == seq) return i;
    return -1;
  endfunction

  function automatic void drop_after(int pos);
    while (model_queue.size() > pos + 1) void'(model_queue.pop_back());
    if (pos >= 0) model_next_idx = (model_queue[pos].idx + 1) % FTQ_ENTRIES;
    if (fetch_count > model_queue.size()) fetch_count = model_queue.size();
    if (prefetch_count > model_queue.size()) prefetch_count = model_queue.size();
  endfunction

  function automatic void apply_stack_op(ref clw_pc_t stack[RAS_DEPTH], ref int tos,
                                         input tb_ftq_block b);
    if (b.pop_op()) tos = (tos + RAS_DEPTH - 1) % RAS_DEPTH;
    if (b.push_op()) begin
      tos = (tos + 1) % RAS_DEPTH;
      stack[tos] = b.halfword(int'(b.end_offset) + 1);
    end
  endfunction

  function automatic bit committable(tb_ftq_block b);
    if (!last_valid) return 1'b0;
    if (last_seq > b.seq) return 1'b1;
    if (last_seq < b.seq) return 1'b0;
    return last_eob || (b.cut && last_offset >= int'(b.end_offset));
  endfunction

  // Two blocks commit in this cycle and the second holds the last retired
  // micro-op, so its flag must clear on the second commit.
  function automatic bit pair_takes_last();
    if (commit_count + 1 >= model_queue.size()) return 1'b0;
    return last_valid && last_seq == model_queue[commit_count+1].seq && committable(
        model_queue[commit_count+1]
    );
  endfunction

  // CHECKS BEFORE THE EDGE
  task automatic check_ras();
    clw_pc_t stack[RAS_DEPTH];
    int tos;
    stack = model_stack;
    tos   = model_tos;
    for (int i = commit_count; i < model_queue.size(); i++) begin
      if (model_queue[i].final_) apply_stack_op(stack, tos, model_queue[i]);
    end
    if (int'(u_ras.ras_obs_tos) != tos) begin
      fail($sformatf("return stack tos %0d, model %0d", u_ras.ras_obs_tos, tos));
    end
    for (int p = 0; p < RAS_DEPTH; p++) begin
      if (u_ras.ras_obs_stack[p] != stack[p]) begin
        fail($sformatf("return stack entry %0d is %h, model %h", p, u_ras.ras_obs_stack[p], stack[p]
             ));
      end
    end
    if (ras_bp_top[0] != stack[tos]) fail("return stack top differs from the model");
  endtask

  task automatic check_outputs();
    bit any_mispredict;
    bit expect_full;

    // Kill in the cycle of the request
    any_mispredict = 1'b0;
    for (int port = 0; port < RESOLVE_PORTS; port++) begin
      if (resolve[port].valid && resolve[port].mispredict) any_mispredict = 1'b1;
    end
    if (rec_ifu_kill !== (ifu_init_done && (flush.valid || any_mispredict))) begin
      fail("rec_ifu_kill does not match the mispredicts and flush at the ports");
    end

    // Return stack view, outside recovery and until the reset after s2 pairs
    if (!recovering && ifu_init_done && !ras_lag) check_ras();

    // Update pair, the blocks at the update pointer and after it
    for (int u = 0; u < BLOCKS_PER_CYCLE; u++) begin
      if (ftq_bp_update_valid[u] !== (commit_count > u)) begin
        fail($sformatf(
             "update %0d valid %0b with %0d committed blocks",
             u,
             ftq_bp_update_valid[u],
             commit_count
             ));
      end else if (commit_count > u && ftq_bp_update[u] !== model_queue[u].update_record()) begin
        fail($sformatf(
             "update %0d %h, model %h", u, ftq_bp_update[u], model_queue[u].update_record()));
      end
    end


    // Commit, up to two blocks in order, each only once it is retired and in
    // the first cycle that the retirements allow
    if (ftq_bp_commit[1].valid && ftq_bp_commit[0].valid) begin
      commit_pairs++;
      if (flush.valid) commit_pairs_flush++;
      if (pair_takes_last()) begin
        commit_pairs_last++;
        if (retire_count == 0) commit_pairs_last_quiet++;
        if (flush.valid) commit_pairs_last_flush++;
      end
    end
    if (ftq_bp_commit[1].valid && !ftq_bp_commit[0].valid) fail("second commit without the first");
    for (int c = 0; c < BLOCKS_PER_CYCLE; c++) begin
      if (!ftq_bp_commit[c].valid) begin
        if ((c == 0 || ftq_bp_commit[0].valid) && commit_count < model_queue.size() && committable(
                model_queue[commit_count]
            )) begin
          fail($sformatf(
               "block %0d retired but not committed on port %0d", model_queue[commit_count].seq, c
               ));
        end
        break;
      end
      if (commit_count >= model_queue.size()) begin
        fail("commit with no block left");
        break;
      end else begin
        tb_ftq_block b;
        b = model_queue[commit_count];
        if (!committable(b)) fail($sformatf("block %0d committed before it retired", b.seq));
        if (ftq_bp_commit[c].taken !== b.end_taken || ftq_bp_commit[c].target !== b.end_target
            || ftq_bp_commit[c].branch_pc !== b.halfword(
                int'(b.end_offset)
            )) begin
          fail($sformatf("commit %h of block %0d on port %0d", ftq_bp_commit[c], b.seq, c));
        end
        if (ftq_ras_commit_valid[c] !== 1'b1 || int'(ftq_ras_commit_idx[c]) != b.idx
            || ftq_ras_commit_push[c] !== b.push_op() || ftq_ras_commit_pop[c] !== b.pop_op()) begin
          fail($sformatf("return-stack commit of block %0d on port %0d", b.seq, c));
        end
        if (b.push_op() && !b.pop_op() && model_tos == RAS_DEPTH - 1) ras_overflows++;
        apply_stack_op(model_stack, model_tos, b);
        commit_count++;
        commits++;
        last_commit_cycle = cycle;
      end
    end

    // BTB slot correction
    if (ftq_bp_fix.valid !== expect_fix) begin
      fail($sformatf("slot correction valid %0b, model %0b", ftq_bp_fix.valid, expect_fix));
    end else if (expect_fix && ftq_bp_fix !== expect_fix_record) begin
      fail($sformatf("slot correction %h, model %h", ftq_bp_fix, expect_fix_record));
    end
    expect_fix = 1'b0;

    // Restart, one cycle after the request
    if (expect_restart) begin
      clw_redirect_t redirect;
      redirect = rec_ifu_redirect;
      // A flush that keeps nothing names no entry
      if (expect_redirect.keep_none) redirect.ftq_idx = expect_redirect.ftq_idx;
      if (!rec_bp_restart.valid) fail("no restart in the cycle after the request");
      else begin
        if (rec_bp_restart !== expect_bp_restart) begin
          fail($sformatf("restart %h, model %h", rec_bp_restart, expect_bp_restart));
        end
        if (redirect !== expect_redirect) begin
          fail($sformatf("redirect %h, model %h", rec_ifu_redirect, expect_redirect));
        end
      end
      if (perf_mispredict !== (expect_redirect.src == REDIRECT_MISPREDICT)) fail("perf_mispredict");
      if (perf_early_redirect !== (expect_redirect.src == REDIRECT_EARLY)) begin
        fail("perf_early_redirect");
      end
      case (expect_redirect.src)
        REDIRECT_MISPREDICT: restarts_mispredict++;
        REDIRECT_EARLY: restarts_early++;
        default: restarts_flush++;
      endcase
      expect_restart = 1'b0;
      recovering = 1'b0;
    end else begin
      if (rec_bp_restart.valid) fail("restart without a request");
      if (rec_ifu_redirect.valid) fail("redirect without a restart");
      if (perf_mispredict || perf_early_redirect) fail("performance pulse without a restart");
    end

    // Allocation room, the free entries up to two
    expect_full = model_queue.size() == FTQ_ENTRIES;
    begin
      int want_room;
      want_room = FTQ_ENTRIES - model_queue.size();
      if (want_room > 2) want_room = 2;
      if (!ifu_init_done || rec_ftq_hold) want_room = 0;
      if (int'(ftq_bp_room) != want_room) begin
        fail($sformatf(
             "room %0d with %0d blocks held, model %0d", ftq_bp_room, model_queue.size(), want_room
             ));
      end
    end
    if (expect_full) full_cycles++;
    if (expect_full && bp_ftq_update_take == '0 && ftq_bp_update_valid[0]) update_stall_full++;
    if (alloc_drive && int'(ftq_bp_alloc_idx) != model_next_idx) begin
      fail($sformatf("allocation index %0d, model %0d", ftq_bp_alloc_idx, model_next_idx));
    end

    // Fetch
    begin
      bit want_valid;
      want_valid = fetch_count < model_queue.size() && model_queue[fetch_count].final_;
      if (ftq_fetch_valid !== want_valid) begin
        fail($sformatf("fetch valid %0b, model %0b", ftq_fetch_valid, want_valid));
      end else if (want_valid && ftq_fetch_block !== model_queue[fetch_count].fetch_record()) begin
        fail($sformatf(
             "fetch block %h, model %h", ftq_fetch_block, model_queue[fetch_count].fetch_record()));
      end
    end

    // Look-ahead of the micro-op cache
    begin
      bit want_alloc;
      bit want_next;
      want_alloc = fetch_count < model_queue.size();
      want_next  = fetch_count + 1 < model_queue.size();
      if (ftq_fetch_alloc !== want_alloc) begin
        fail($sformatf("fetch entry allocated %0b, model %0b", ftq_fetch_alloc, want_alloc));
      end else if (want_alloc && ftq_fetch_block.start_pc !== model_queue[fetch_count].start_pc) begin
        fail($sformatf(
             "fetch entry pc %h, model %h",
             ftq_fetch_block.start_pc,
             model_queue[fetch_count].start_pc
             ));
      end
      if (ftq_fetch_next_valid !== want_next) begin
        fail($sformatf("next fetch entry valid %0b, model %0b", ftq_fetch_next_valid, want_next));
      end else if (want_next && ftq_fetch_next_pc !== model_queue[fetch_count+1].start_pc) begin
        fail($sformatf(
             "next fetch entry pc %h, model %h",
             ftq_fetch_next_pc,
             model_queue[fetch_count+1].start_pc
             ));
      end else if (want_next && model_queue[fetch_count+1].seq == pair_b_seq) begin
        look_after_pair++;
      end
    end

    // Prefetch
    begin
      bit want_valid;
      want_valid = prefetch_count < model_queue.size() && model_queue[prefetch_count].final_;
      if (ftq_icache_prefetch_valid !== want_valid) begin
        fail($sformatf("prefetch valid %0b, model %0b", ftq_icache_prefetch_valid, want_valid));
      end else if (want_valid && (ftq_icache_prefetch_pc !== model_queue[prefetch_count].start_pc
          || int'(ftq_icache_prefetch_idx) != model_queue[prefetch_count].idx)) begin
        fail($sformatf(
             "prefetch block %0d pc %h, model %0d pc %h",
             ftq_icache_prefetch_idx,
             ftq_icache_prefetch_pc,
             model_queue[prefetch_count].idx,
             model_queue[prefetch_count].start_pc
             ));
      end
      if (prefetch_count > fetch_count) prefetch_ahead_cycles++;
    end

  endtask

  // FETCH AND BACK-END AGENTS
  tb_ftq_block fetch_pipe[$];
  int fetch_ready_cycle[$];
  tb_ftq_block decode_block;
  bit decode_valid;
  bit decode_early;
  clw_early_redirect_t decode_early_record;
  bit decode_dropping;
  uop_t window[$];

  // Driven this cycle
  int retire_count;
  int resolve_pos[RESOLVE_PORTS];
  bit alloc_drive;
  tb_ftq_block alloc_blocks[$];  // granted, A first
  tb_ftq_block s1_blocks[$];
  tb_ftq_block s2_blocks[$];  // older first
  int override_pos;  // s2 block whose override wins, or -1
  clw_ftq_ckpt_rec_t b_row;  // written a cycle after B's allocation
  int pair_b_seq;  // B of a pair allocated in the cycle before
  int pair_percent;
  clw_pc_t pred_pc;
  int call_bias;
  int return_bias;
  int mispredict_percent;
  int flush_per_mille;
  int double_percent;
  int ready_percent;
  int stall_left;
  int flush_kind_next;

  function automatic void push_uops(tb_ftq_block b);
    foreach (b.uop_offset[i]) begin
      uop_t u;
      u.seq = b.seq;
      u.idx = b.idx;
      u.offset = b.uop_offset[i];
      u.eob = (i == b.uop_offset.size() - 1);
      u.branch = b.uop_branch[i];
      u.pred_taken = b.uop_pred_taken[i];
      u.kind = b.uop_kind[i];
      u.pred_target = b.end_target;
      u.resolved = 1'b0;
      window.push_back(u);
    end
  endfunction

  function automatic clw_resolve_t resolution(uop_t u, bit mispredict);
    clw_resolve_t r;
    r = '0;
    r.valid = 1'b1;
    r.ftq_idx = clw_ftq_idx_t'(u.idx);
    r.offset = clw_offset_t'(u.offset);
    r.kind = u.kind;
    r.mispredict = mispredict;
    r.taken = u.pred_taken;
    r.target = u.pred_taken ? u.pred_target : random_pc();
    if (u.kind != CTI_COND && !u.pred_taken) r.mispredict = 1'b1;
    if (r.mispredict) begin
      if (u.kind != CTI_COND) begin
        r.taken  = 1'b1;
        r.target = random_pc();
      end else if (u.pred_taken && $urandom_range(0, 1) == 0) begin
        r.taken  = 1'b1;
        r.target = random_pc();
      end else begin
        r.taken  = !u.pred_taken;
        r.target = random_pc();
      end
    end
    return r;
  endfunction

  // BACK-END DRIVE
  task automatic drive_back_end();
    int ports;
    int stop_at;
    int mispredict_pos;
    bit flush_now;
    int limit;

    resolve = '0;
    retire = '0;
    flush = '0;
    retire_count = 0;
    for (int port = 0; port < RESOLVE_PORTS; port++) resolve_pos[port] = -1;
    if (!ifu_init_done) begin
      // Requests before the init sweep ends must be ignored
      if ($urandom_range(0, 7) == 0) begin
        flush.valid = 1'b1;
        flush.pc = random_pc();
      end
      return;
    end

    flush_now = $urandom_range(0, 999) < flush_per_mille;
    ports = 0;
    mispredict_pos = -1;
    limit = $urandom_range(0, 8);

    // In-order retirement, resolving branches on the way
    stop_at = 0;
    for (int i = 0; i < window.size() && retire_count < limit; i++) begin
      if (window[i].branch && !window[i].resolved) begin
        if (ports < RESOLVE_PORTS && $urandom_range(0, 99) < 80) begin
          bit mis = $urandom_range(0, 99) < (flush_now ? 40 : mispredict_percent);
          resolve[ports] = resolution(window[i], mis);
          resolve_pos[ports] = i;
          ports++;
          if (resolve[ports-1].mispredict) mispredict_pos = i;
          // Two commits whose second takes the last retired micro-op, often with
          // nothing retiring beside them or with a flush in the same cycle
          if (pair_takes_last()) begin
            if ($urandom_range(0, 1) == 0) limit = 0;
            if ($urandom_range(0, 3) == 0) flush_now = 1'b1;
          end

        end else break;
      end
      if (mispredict_pos == i) begin
        if ($urandom_range(0, 99) < 60) begin
          retire_count++;
          resolve_with_retire++;
        end
        break;
      end
      if (resolve_pos[0] == i || resolve_pos[1] == i) resolve_with_retire++;
      retire_count++;
    end
    stop_at = retire_count;

    // One more resolution out of order, or a second mispredict
    if (ports < RESOLVE_PORTS && $urandom_range(0, 99) < 50) begin
      int candidates[$];
      for (int i = stop_at; i < window.size(); i++) begin
        if (window[i].branch && !window[i].resolved && resolve_pos[0] != i) candidates.push_back(i);
      end
      if (candidates.size() > 0) begin
        int pick = candidates[$urandom_range(0, candidates.size()-1)];
        bit mis = $urandom_range(0, 99) < mispredict_percent;
        if (mispredict_pos >= 0 && pick > mispredict_pos)
          mis = $urandom_range(0, 99) < double_percent;
        if (mispredict_pos < 0 || pick < mispredict_pos || mis) begin
          resolve[ports] = resolution(window[pick], mis);
          if (mispredict_pos >= 0 && pick > mispredict_pos && !resolve[ports].mispredict) begin
            resolve[ports] = '0;
          end else begin
            resolve_pos[ports] = pick;
            if (resolve[ports].mispredict && mispredict_pos >= 0) double_mispredicts++;
            if (resolve[ports].mispredict && (mispredict_pos < 0 || pick < mispredict_pos)) begin
              mispredict_pos = pick;
            end
            ports++;
          end
        end
      end
    end

    // Either port may carry the older resolution
    if ($urandom_range(0, 1) == 0) begin
      clw_resolve_t swap_resolve;
      int swap_pos;
      swap_resolve = resolve[0];
      resolve[0] = resolve[1];
      resolve[1] = swap_resolve;
      swap_pos = resolve_pos[0];
      resolve_pos[0] = resolve_pos[1];
      resolve_pos[1] = swap_pos;
    end

    // Nothing younger than a mispredict retires
    if (mispredict_pos >= 0 && mispredict_pos < retire_count - 1) begin
      retire_count = mispredict_pos + 1;
    end
    for (int lane = 0; lane < retire_count; lane++) begin
      retire[lane].valid = 1'b1;
      retire[lane].ftq_idx = clw_ftq_idx_t'(window[lane].idx);
      retire[lane].offset = clw_offset_t'(window[lane].offset);
      retire[lane].eob = window[lane].eob;
    end

    if (flush_now) begin
      flush.valid = 1'b1;
      flush.kind = clw_flush_kind_e'(flush_kind_next);
      flush.pc = random_pc();
      flush.vaddr_valid = $urandom_range(0, 1);
      flush.vaddr = random_pc();
      flush_kinds_seen[flush_kind_next] = 1'b1;
      flush_kind_next = (flush_kind_next + 1) % 6;
      if (mispredict_pos >= 0 && mispredict_pos == retire_count - 1) flush_with_mispredict_retire++;
      if (model_queue.size() == FTQ_ENTRIES) flush_when_full++;
    end
  endtask

  // Start of the block after one the bench allocates, a guess that s2 may
  // later overrule
  function automatic clw_pc_t guess_next(tb_ftq_block b);
    if ($urandom_range(0, 3) == 0) return random_pc();
    return b.window() + 64'd32 + 64'(2 * $urandom_range(0, 3));
  endfunction

  function automatic clw_ras_op_t ras_op(tb_ftq_block b);
    clw_ras_op_t op;
    op.valid = 1'b1;
    op.ftq_idx = clw_ftq_idx_t'(b.idx);
    op.push = b.push_op();
    op.pop = b.pop_op();
    op.ret_addr = b.halfword(int'(b.end_offset) + 1);
    return op;
  endfunction

  // PREDICTOR, FETCH AND PREDECODE DRIVE
  task automatic drive_front_end();
    bit restart_now;
    bit override_now;
    int room;
    int offered;

    restart_now = rec_bp_restart.valid;
    bp_ftq_pred_s2 = '0;
    bp_ras_op_s2 = '0;
    override_pos = -1;
    if (s2_blocks.size() > 0 && !restart_now) begin
      foreach (s2_blocks[b]) begin
        if (!s2_blocks[b].predicted) begin
          s2_blocks[b].predict(call_bias, return_bias);
          s2_blocks[b].drop_younger = $urandom_range(0, 99) < 5;
        end
        bp_ftq_pred_s2[b] = s2_blocks[b].pred_record();
        if (override_pos < 0 && s2_blocks[b].drop_younger) override_pos = b;
      end

      bp_ras_op_s2 = ras_op(s2_blocks[0]);
    end else if (ras_lag && !restart_now) begin
      bp_ras_op_s2 = ras_op(ras_lag_block);
    end
    override_now = override_pos >= 0;

    // Allocation of one block or a pair. Now and then a pair is asked for
    // with one entry free, and the FTQ grants A alone.
    room = int'(ftq_bp_room);
    // With pairs, the search of an override cycle sometimes allocates too.
    // The override discards it, and B's row comes next cycle for an entry
    // past the allocation pointer.
    alloc_drive = ifu_init_done && room != 0 && !rec_bp_hold && !restart_now && !pair_accepted
        && (!override_now || $urandom_range(0, 99) < pair_percent) && $urandom_range(0, 99) < 85;
    bp_ftq_alloc_s0 = '0;
    bp_ftq_alloc_s0.ckpt[0] = b_row;
    alloc_blocks.delete();
    if (alloc_drive) begin
      tb_ftq_block a_block;
      int ask;
      ask = ($urandom_range(0, 99) < pair_percent) ? 2 : 1;
      // A pair asked for with one entry free leaves A alone, in every phase
      if (room == 1 && $urandom_range(0, 1) == 0) ask = 2;
      a_block = new(next_seq, int'(ftq_bp_alloc_idx), pred_pc);
      alloc_blocks.push_back(a_block);
      bp_ftq_alloc_s0.count = clw_block_count_t'(ask);
      bp_ftq_alloc_s0.start_pc[0] = a_block.start_pc;
      bp_ftq_alloc_s0.start_pc[1] = random_pc();
      bp_ftq_alloc_s0.ckpt[1].valid = 1'b1;
      bp_ftq_alloc_s0.ckpt[1].ftq_idx = ftq_bp_alloc_idx;
      bp_ftq_alloc_s0.ckpt[1].ckpt = a_block.ckpt;
      if (ask == 2 && room == 2) begin
        tb_ftq_block b_block;
        b_block = new(next_seq + 1, (a_block.idx + 1) % FTQ_ENTRIES, guess_next(a_block));
        alloc_blocks.push_back(b_block);
        bp_ftq_alloc_s0.start_pc[1] = b_block.start_pc;
      end
    end

    // Update takes of 0, 1 or 2, never more than offered, held at zero in
    // long runs in the stall phase
    offered = ftq_bp_update_valid[1] ? 2 : ftq_bp_update_valid[0] ? 1 : 0;
    bp_ftq_update_take = '0;
    if (phase == PHASE_UPDATE_STALL) begin
      if (stall_left > 0) stall_left--;
      else if ($urandom_range(0, 99) < 3) stall_left = $urandom_range(100, 400);
      if (stall_left == 0 && offered > 0 && $urandom_range(0, 99) < 70) begin
        bp_ftq_update_take = clw_block_count_t'($urandom_range(1, offered));
      end
    end else if (offered > 0 && $urandom_range(0, 99) < 80) begin
      bp_ftq_update_take = clw_block_count_t'($urandom_range(1, offered));
    end
    fetch_ftq_ready = $urandom_range(0, 99) < ready_percent;
    icache_ftq_prefetch_ready = $urandom_range(0, 99) < 50;

    // Early redirect of the block in predecode
    pd_rec_early = '0;
    decode_early = 1'b0;
    if (decode_valid && $urandom_range(0, 99) < 4) begin
      tb_ftq_block b = decode_block;
      int last = b.uop_offset.size() - 1;
      // A taken block whose slot lies below its first instruction holds nothing
      if (b.end_taken && $urandom_range(0, 3) == 0) begin
        decode_early = 1'b1;
        decode_early_record = '0;
        decode_early_record.valid = 1'b1;
        decode_early_record.empty = 1'b1;
        decode_early_record.fix_slot = 1'b1;
        decode_early_record.ftq_idx = clw_ftq_idx_t'(b.idx);
        decode_early_record.kind = CTI_NONE;
        decode_early_record.target = b.halfword(1);
      end else if (b.end_taken && b.slots[0].valid && $urandom_range(
              0, 1
          ) == 0 && (b.slots[0].taken || (b.slots[1].valid && b.slots[1].taken))) begin
        decode_early = 1'b1;
        decode_early_record = '0;
        decode_early_record.valid = 1'b1;
        decode_early_record.ftq_idx = clw_ftq_idx_t'(b.idx);
        decode_early_record.fix_slot = 1'b1;
        decode_early_record.offset = b.end_offset;
        decode_early_record.kind = CTI_NONE;
        decode_early_record.taken = 1'b0;
        decode_early_record.target = b.halfword(int'(b.end_offset) + 1);
      end else if (last > 0) begin
        int at = $urandom_range(0, last - 1);
        if (b.uop_offset[at] != b.uop_offset[at+1] && !b.uop_branch[at]
            && (at == 0 || b.uop_offset[at-1] != b.uop_offset[at])
            && b.uop_offset[at] < int'(b.end_offset)) begin
          decode_early = 1'b1;
          decode_early_record = '0;
          decode_early_record.valid = 1'b1;
          decode_early_record.ftq_idx = clw_ftq_idx_t'(b.idx);
          decode_early_record.offset = clw_offset_t'(b.uop_offset[at]);
          decode_early_record.kind = ($urandom_range(0, 1) == 0) ? CTI_JUMP : CTI_CALL;
          decode_early_record.taken = 1'b1;
          decode_early_record.target = random_pc();
        end
      end
      if (decode_early) pd_rec_early = decode_early_record;
    end
  endtask

  // MODEL UPDATE AT THE EDGE
  bit dropped;
  bit overridden;  // an s2 override moved the allocation pointer
  bit ras_lag_next;

  task automatic apply_requests();
    int mispredict_seq[RESOLVE_PORTS];
    int win;

    dropped = 1'b0;

    // Retirements first
    if (ifu_init_done) begin
      for (int lane = 0; lane < RETIRE_LANES; lane++) begin
        if (retire[lane].valid) begin
          uop_t u = window[lane];
          last_valid = 1'b1;
          last_seq = u.seq;
          last_offset = u.offset;
          last_eob = u.eob;
        end
      end
    end

    // Then resolutions, with the oldest mispredict of a block cutting it
    for (int port = 0; port < RESOLVE_PORTS; port++) begin
      mispredict_seq[port] = -1;
      if (ifu_init_done && resolve[port].valid) begin
        tb_ftq_block b;
        b = blocks[window[resolve_pos[port]].seq];
        b.record_outcome(int'(resolve[port].offset), resolve[port].taken);
        if (resolve[port].mispredict) mispredict_seq[port] = b.seq;
      end
    end
    for (int port = 0; port < RESOLVE_PORTS; port++) begin
      if (mispredict_seq[port] >= 0) begin
        tb_ftq_block b;
        int other = 1 - port;
        b = blocks[mispredict_seq[port]];
        if (mispredict_seq[other] == b.seq && resolve[other].offset < resolve[port].offset)
          continue;
        if (b.slot_exec != 0) begin
          for (int s = 0; s < BTB_SLOTS; s++) begin
            if (b.slot_exec[s] && int'(b.slots[s].offset) > int'(resolve[port].offset)) begin
              younger_slot_cleared++;
            end
          end
        end
        b.cut_at(int'(resolve[port].offset), resolve[port].taken, resolve[port].kind,
                 resolve[port].target);
        b.cut = 1'b1;
        b.clear_outcomes_above(int'(resolve[port].offset));
      end
    end

    // Then the flush, which restarts from the kept block's checkpoint and
    // its end, or from the committed state when it keeps no block
    if (ifu_init_done && flush.valid) begin
      int pos;
      pos = last_valid ? seq_pos(last_seq) : -1;
      expect_bp_restart = '0;
      expect_bp_restart.valid = 1'b1;
      expect_bp_restart.pc = flush.pc;
      expect_redirect = '0;
      expect_redirect.valid = 1'b1;
      expect_redirect.src = REDIRECT_FLUSH;
      expect_redirect.pc = flush.pc;
      if (pos >= commit_count) begin
        tb_ftq_block b = model_queue[pos];
        if (!(last_eob || (b.cut && last_offset >= int'(b.end_offset)))) begin
          b.cut_at(last_offset, 1'b0, CTI_NONE, b.halfword(last_offset + 1));
          b.cut = 1'b1;
          b.clear_outcomes_above(last_offset);
        end
        drop_after(pos);
        expect_bp_restart.ftq_idx = clw_ftq_idx_t'(b.idx);
        expect_bp_restart.end_offset = b.end_offset;
        expect_bp_restart.ckpt = b.ckpt;
        expect_bp_restart.apply_taken = b.end_taken;
        expect_bp_restart.branch_pc = b.halfword(int'(b.end_offset));
        expect_bp_restart.target = b.end_target;
        expect_redirect.ftq_idx = clw_ftq_idx_t'(b.idx);
      end else begin
        if (commit_count < model_queue.size()) begin
          model_next_idx = model_queue[commit_count].idx;
          while (model_queue.size() > commit_count) void'(model_queue.pop_back());
        end
        expect_bp_restart.use_committed = 1'b1;
        expect_redirect.keep_none = 1'b1;
      end
      fetch_count = model_queue.size();
      prefetch_count = fetch_count;
      expect_restart = 1'b1;
      recovering = 1'b1;
      dropped = 1'b1;
    end else if (ifu_init_done && (mispredict_seq[0] >= 0 || mispredict_seq[1] >= 0)) begin
      // The older mispredict wins
      tb_ftq_block b;
      int pos;
      win = 0;
      if (mispredict_seq[0] < 0) win = 1;
      else if (mispredict_seq[1] >= 0 && (mispredict_seq[1] < mispredict_seq[0]
          || (mispredict_seq[1] == mispredict_seq[0] && resolve[1].offset < resolve[0].offset))) begin
        win = 1;
      end
      if (win == 1 && mispredict_seq[0] >= 0) older_on_port1++;
      b   = blocks[mispredict_seq[win]];
      pos = seq_pos(b.seq);
      drop_after(pos);
      fetch_count = model_queue.size();
      prefetch_count = fetch_count;
      expect_restart = 1'b1;
      expect_bp_restart = '0;
      expect_bp_restart.valid = 1'b1;
      expect_bp_restart.pc = resolve[win].taken ? resolve[win].target :
          b.halfword(int'(resolve[win].offset) + 1);
      expect_bp_restart.ftq_idx = clw_ftq_idx_t'(b.idx);
      expect_bp_restart.end_offset = resolve[win].offset;
      expect_bp_restart.ckpt = b.ckpt;
      expect_bp_restart.apply_taken = resolve[win].taken;
      expect_bp_restart.branch_pc = b.halfword(int'(resolve[win].offset));
      expect_bp_restart.target = resolve[win].target;
      expect_redirect = '0;
      expect_redirect.valid = 1'b1;
      expect_redirect.src = REDIRECT_MISPREDICT;
      expect_redirect.ftq_idx = clw_ftq_idx_t'(b.idx);
      expect_redirect.pc = expect_bp_restart.pc;
      recovering = 1'b1;
      dropped = 1'b1;
    end else if (pd_rec_early.valid && ifu_init_done) begin
      // The redirect cuts its block, or drops it with every younger one when
      // it is empty. The restart replays the end after the cut, and nothing
      // of an empty block.
      tb_ftq_block b;
      int pos;
      bit empty;
      b = blocks[decode_block.seq];
      pos = seq_pos(b.seq);
      empty = pd_rec_early.empty;

      // The predicted-taken slot, at the block's end before the cut
      if (pd_rec_early.fix_slot && b.end_taken) begin
        expect_fix = 1'b1;
        expect_fix_record = '0;
        expect_fix_record.valid = 1'b1;
        expect_fix_record.start_pc = b.start_pc;
        expect_fix_record.offset = b.end_offset;
        expect_fix_record.kind = pd_rec_early.kind;
        expect_fix_record.target = pd_rec_early.target;
        slot_fixes++;
        if (empty) empty_slot_fixes++;
      end
      if (empty) begin
        empty_drops++;
        if (pos == commit_count) empty_drops_committed++;
        drop_after(pos - 1);
        model_next_idx = b.idx;
      end else begin
        if (pd_rec_early.kind == CTI_NONE) begin
          for (int s = 0; s < BTB_SLOTS; s++) begin
            if (b.slots[s].valid && (b.slots[s].offset == pd_rec_early.offset
                || (b.end_taken && b.slots[s].offset == b.end_offset))) begin
              b.slot_false[s] = 1'b1;
            end
          end
        end
        b.cut_at(int'(pd_rec_early.offset), pd_rec_early.taken, pd_rec_early.kind,
                 pd_rec_early.target);
        drop_after(pos);
      end
      fetch_count = model_queue.size();
      prefetch_count = fetch_count;
      expect_restart = 1'b1;
      expect_bp_restart = '0;
      expect_bp_restart.valid = 1'b1;
      expect_bp_restart.pc = pd_rec_early.target;
      expect_bp_restart.ftq_idx = clw_ftq_idx_t'(b.idx);
      expect_bp_restart.end_offset = b.end_offset;
      expect_bp_restart.ckpt = b.ckpt;
      expect_bp_restart.apply_taken = b.end_taken && !empty;
      expect_bp_restart.drop_block = empty;
      expect_bp_restart.branch_pc = b.halfword(int'(b.end_offset));
      expect_bp_restart.target = b.end_target;
      expect_redirect = '0;
      expect_redirect.valid = 1'b1;
      expect_redirect.src = REDIRECT_EARLY;
      expect_redirect.ftq_idx = clw_ftq_idx_t'(empty ? (b.idx + FTQ_ENTRIES - 1) % FTQ_ENTRIES : b.idx);
      expect_redirect.pc = pd_rec_early.target;
      recovering = 1'b1;
      dropped = 1'b1;
    end

    // Final prediction of the s2 blocks, older first. The younger record is
    // ignored beside an older one that overrides.
    overridden   = 1'b0;
    ras_lag_next = 1'b0;
    if (!dropped) begin
      int written;
      written = 0;
      for (int b = 0; b < BLOCKS_PER_CYCLE; b++) begin
        if (bp_ftq_pred_s2[b].valid) begin
          int pos = queue_pos(int'(bp_ftq_pred_s2[b].ftq_idx), fetch_count);
          if (pos >= 0 && !model_queue[pos].final_) begin
            model_queue[pos].final_ = 1'b1;
            written++;
            if (bp_ftq_pred_s2[b].drop_younger) begin
              drop_after(pos);
              overridden = 1'b1;
            end
            if (b == 1 && bp_ftq_pred_s2[b].drop_younger) younger_overrides++;
          end
          if (bp_ftq_pred_s2[b].drop_younger) begin
            if (b == 0 && bp_ftq_pred_s2[1].valid) younger_dropped++;
            break;
          end
        end
      end
      if (written == 2) begin
        ras_lag_next = 1'b1;
        pred_pairs++;
        if (bp_ftq_pred_s2[0].ftq_idx == clw_ftq_idx_t'(FTQ_ENTRIES - 1)) pred_pairs_wrap++;
      end
    end

    // Fetch, allocation and update handshakes
    // Fetch drags the prefetch pointer along when both point at its block.
    if (!dropped && ((ftq_icache_prefetch_valid && icache_ftq_prefetch_ready)
        || (ftq_fetch_valid && fetch_ftq_ready && prefetch_count == fetch_count))) begin
      prefetch_count++;
      prefetch_fires += (ftq_icache_prefetch_valid && icache_ftq_prefetch_ready);
    end
    if (ftq_fetch_valid && fetch_ftq_ready && !dropped) fetch_count++;
    pair_b_seq = -1;
    pair_accepted = 1'b0;
    ras_lag = ras_lag_next;
    if (ras_lag) ras_lag_block = blocks[s2_blocks[1].seq];
    if (alloc_drive && !dropped && !overridden) begin
      foreach (alloc_blocks[b]) begin
        model_queue.push_back(alloc_blocks[b]);
        blocks[alloc_blocks[b].seq] = alloc_blocks[b];
        model_next_idx = (model_next_idx + 1) % FTQ_ENTRIES;
      end
      if (alloc_blocks.size() == 2) begin
        pair_accepted = 1'b1;
        alloc_pairs++;
        pair_b_seq = alloc_blocks[1].seq;
        if (alloc_blocks[0].idx == FTQ_ENTRIES - 1) alloc_pairs_wrap++;
      end else if (bp_ftq_alloc_s0.count == 2'd2) begin
        alloc_one_free++;
      end
    end
    if (alloc_drive && (dropped || overridden) && alloc_blocks.size() == 2) stale_b_rows++;

    // B's row follows a cycle later, also when its entry was dropped
    b_row = '0;
    if (alloc_drive && alloc_blocks.size() == 2) begin
      b_row.valid = 1'b1;
      b_row.ftq_idx = clw_ftq_idx_t'(alloc_blocks[1].idx);
      b_row.ckpt = alloc_blocks[1].ckpt;
    end

    if (ftq_bp_update_valid[0]) update_takes[bp_ftq_update_take]++;
    for (int u = 0; u < int'(bp_ftq_update_take); u++) begin
      tb_ftq_block b;
      b = model_queue.pop_front();
      blocks.delete(b.seq);
      commit_count--;
      fetch_count--;
      prefetch_count--;
      updates++;
    end
  endtask

  // AGENT STATE AT THE EDGE
  task automatic advance_agents();
    bit kill;
    int winner_pos;

    kill = rec_ifu_kill;

    // Back end: retire, then drop what a mispredict or flush made wrong path
    winner_pos = -1;
    for (int port = 0; port < RESOLVE_PORTS; port++) begin
      if (resolve[port].valid) begin
        window[resolve_pos[port]].resolved = 1'b1;
        if (resolve[port].mispredict && (winner_pos < 0 || resolve_pos[port] < winner_pos)) begin
          winner_pos = resolve_pos[port];
        end
      end
    end
    if (flush.valid && ifu_init_done) begin
      while (window.size() > retire_count) void'(window.pop_back());
    end else if (winner_pos >= 0) begin
      while (window.size() > winner_pos + 1) void'(window.pop_back());
    end
    repeat (retire_count) void'(window.pop_front());

    // Predecode hands its block to the back end unless killed
    if (kill) begin
      fetch_pipe.delete();
      fetch_ready_cycle.delete();
      decode_valid = 1'b0;
      decode_dropping = 1'b0;
    end else begin
      if (decode_valid) begin
        if (decode_early && decode_early_record.empty) begin
          decode_dropping = 1'b1;
        end else if (decode_early) begin
          tb_ftq_block b = decode_block;
          int keep = 0;
          if (decode_early_record.kind == CTI_NONE) begin
            b.uop_branch[b.uop_offset.size()-1] = 1'b0;
            b.uop_pred_taken[b.uop_offset.size()-1] = 1'b0;
          end else begin
            while (keep < b.uop_offset.size() && b.uop_offset[keep] <= int'(decode_early_record.offset))
            keep++;
            while (b.uop_offset.size() > keep) begin
              void'(b.uop_offset.pop_back());
              void'(b.uop_branch.pop_back());
              void'(b.uop_pred_taken.pop_back());
              void'(b.uop_kind.pop_back());
            end
            b.uop_branch[keep-1] = 1'b1;
            b.uop_pred_taken[keep-1] = 1'b1;
            b.uop_kind[keep-1] = decode_early_record.kind;
          end
          push_uops(b);
          window[window.size()-1].pred_target = decode_early_record.target;
          decode_dropping = 1'b1;
        end else begin
          push_uops(decode_block);
        end
        decode_valid = 1'b0;
      end
      // A redirect empties f0 and f1 and ends the predecode drop
      if (rec_ifu_redirect.valid) begin
        fetch_pipe.delete();
        fetch_ready_cycle.delete();
        decode_dropping = 1'b0;
      end
      while (fetch_pipe.size() > 0 && fetch_ready_cycle[0] <= cycle && !decode_valid) begin
        tb_ftq_block b = fetch_pipe.pop_front();
        void'(fetch_ready_cycle.pop_front());
        if (!decode_dropping) begin
          decode_block = b;
          decode_valid = 1'b1;
        end
      end
      if (ftq_fetch_valid && fetch_ftq_ready && !dropped) begin
        fetch_pipe.push_back(blocks[model_queue[fetch_count-1].seq]);
        fetch_ready_cycle.push_back(cycle + $urandom_range(1, 4));
      end
    end

    // Predictor pipeline, killed by a restart like the real one. An
    // override drops the blocks in s1 and restarts at the winner's target.
    if (rec_bp_restart.valid) begin
      s1_blocks.delete();
      s2_blocks.delete();
      pred_pc = rec_bp_restart.pc;
    end else begin
      if (override_pos >= 0) begin
        pred_pc = s2_blocks[override_pos].end_target;
        s2_blocks.delete();
      end else begin
        s2_blocks = s1_blocks;
      end
      s1_blocks.delete();
      if (alloc_drive && override_pos < 0) begin
        s1_blocks = alloc_blocks;
        next_seq += alloc_blocks.size();
        pred_pc = guess_next(alloc_blocks[$]);
      end
    end
  endtask

  // PHASES
  task automatic set_phase();
    call_bias = 0;
    return_bias = 0;
    mispredict_percent = 6;
    flush_per_mille = 4;
    double_percent = 20;
    ready_percent = 80;
    pair_percent = 0;
    case (phase)
      PHASE_CALLS: call_bias = 70;
      PHASE_RETURNS: return_bias = 70;
      PHASE_UPDATE_STALL: flush_per_mille = 8;
      PHASE_DOUBLE_MISPREDICT: begin
        mispredict_percent = 15;
        double_percent = 90;
      end
      PHASE_FLUSHES: flush_per_mille = 25;
      PHASE_PAIRS: pair_percent = 60;
      default: ;
    endcase
  endtask

  task automatic reset_everything();
    model_queue.delete();
    blocks.delete();
    commit_count = 0;
    fetch_count = 0;
    prefetch_count = 0;
    model_next_idx = 0;
    last_valid = 1'b0;
    foreach (model_stack[p]) model_stack[p] = '0;
    model_tos = 0;
    expect_restart = 1'b0;
    expect_fix = 1'b0;
    recovering = 1'b0;
    fetch_pipe.delete();
    fetch_ready_cycle.delete();
    decode_valid = 1'b0;
    decode_dropping = 1'b0;
    window.delete();
    s1_blocks.delete();
    s2_blocks.delete();
    alloc_blocks.delete();
    b_row = '0;
    pair_b_seq = -1;
    ras_lag = 1'b0;
    pair_accepted = 1'b0;
    alloc_drive = 1'b0;
    pred_pc = random_pc();
    resolve = '0;
    retire = '0;
    flush = '0;
    pd_rec_early = '0;
    bp_ftq_alloc_s0 = '0;
    bp_ftq_pred_s2 = '0;
    bp_ras_op_s2 = '0;
    bp_ftq_update_take = '0;
    fetch_ftq_ready = 1'b0;
    icache_ftq_prefetch_ready = 1'b0;
    retire_count = 0;
  endtask

  // RUN
  int cycles;
  int reset_cycle;
  int init_cycle;

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = PHASES * PHASE_CYCLES;
    trace = $test$plusargs("trace");
    reset_cycle = (PHASES - 1) * PHASE_CYCLES + PHASE_CYCLES / 2;
    init_cycle = 20;
    reset_everything();
    set_phase();
  end

  // Inputs change on the falling edge and the model samples on the rising one.
  always @(negedge clk) begin
    if (cycle == 3) rst_n = 1'b1;
    if (cycle == init_cycle) ifu_init_done = 1'b1;
    if (cycle == reset_cycle) begin
      // Reset in mid-traffic, and a short init sweep after it
      rst_n = 1'b0;
      ifu_init_done = 1'b0;
      reset_everything();
      init_cycle = reset_cycle + 12;
    end
    if (cycle == reset_cycle + 2) rst_n = 1'b1;
    if (rst_n) begin
      drive_front_end();
      drive_back_end();
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (trace) begin
        $display(
            "cycle %0d: queue %0d commit %0d fetch %0d alloc %0d s2 %0b%0b retire %0d res %0b%0b flush %0b early %0b restart %0b",
            cycle, model_queue.size(), commit_count, fetch_count,
            alloc_drive ? alloc_blocks.size() : 0, bp_ftq_pred_s2[0].valid,
            bp_ftq_pred_s2[1].valid, retire_count, resolve[0].valid, resolve[1].valid, flush.valid,
            pd_rec_early.valid, rec_bp_restart.valid);
      end
      if (trace) begin
        for (int lane = 0; lane < retire_count; lane++) begin
          $display("  retire seq %0d idx %0d offset %0d eob %0b", window[lane].seq,
                   window[lane].idx, window[lane].offset, window[lane].eob);
        end
        for (int port = 0; port < RESOLVE_PORTS; port++) begin
          if (resolve[port].valid) begin
            $display("  resolve seq %0d idx %0d offset %0d mispredict %0b taken %0b",
                     window[resolve_pos[port]].seq, resolve[port].ftq_idx, resolve[port].offset,
                     resolve[port].mispredict, resolve[port].taken);
          end
        end
        if (ftq_bp_commit[0].valid) begin
          $display("  commit idx %0d, %0d blocks", u_ftq.commit_ptr.idx,
                   1 + int'(ftq_bp_commit[1].valid));
        end
      end
      check_outputs();
      apply_requests();
      advance_agents();
      if (cycle - last_commit_cycle > WATCHDOG_CYCLES && phase != PHASE_RESET) begin
        fail("no commit for too long");
        last_commit_cycle = cycle;
      end
    end
    cycle++;
    if (cycle % PHASE_CYCLES == 0 && int'(phase) < PHASES - 1) begin
      phase = phase_e'(int'(phase) + 1);
      set_phase();
    end
    if (cycle == cycles) begin
      $display(
          "tb_ftq: %0d cycles, %0d commits, %0d updates, restarts %0d mispredict %0d early %0d flush",
          cycle, commits, updates, restarts_mispredict, restarts_early, restarts_flush);
      $display("tb_ftq: double mispredicts %0d, older on port 1 %0d, younger slot cleared %0d",
               double_mispredicts, older_on_port1, younger_slot_cleared);
      $display("tb_ftq: resolve with retire %0d", resolve_with_retire);
      $display("tb_ftq: full cycles %0d, update stalled while full %0d, flush when full %0d",
               full_cycles, update_stall_full, flush_when_full);
      $display(
          "tb_ftq: flush with mispredict retiring %0d, flush kinds %b, return stack overflows %0d",
          flush_with_mispredict_retire, flush_kinds_seen, ras_overflows);
      $display("tb_ftq: prefetch blocks taken %0d, cycles with prefetch ahead of fetch %0d",
               prefetch_fires, prefetch_ahead_cycles);
      $display("tb_ftq: empty blocks dropped %0d, of them with every older block committed %0d",
               empty_drops, empty_drops_committed);
      $display("tb_ftq: slot corrections %0d, of them for empty blocks %0d", slot_fixes,
               empty_slot_fixes);
      $display("tb_ftq: two commits %0d, in a flush cycle %0d", commit_pairs, commit_pairs_flush);
      $display(
          "tb_ftq: two commits taking the last retired micro-op %0d, with no retirement %0d, with a flush %0d",
          commit_pairs_last, commit_pairs_last_quiet, commit_pairs_last_flush);
      $display(
          "tb_ftq: pair allocations %0d, across the wrap %0d, two asked with one free %0d, stale B rows %0d",
          alloc_pairs, alloc_pairs_wrap, alloc_one_free, stale_b_rows);
      $display(
          "tb_ftq: s2 pairs %0d, across the wrap %0d, younger dropped by the older %0d, younger overrides %0d",
          pred_pairs, pred_pairs_wrap, younger_dropped, younger_overrides);
      $display(
          "tb_ftq: update takes of 0 %0d, of 1 %0d, of 2 %0d, next fetch entry B after a pair %0d",
          update_takes[0], update_takes[1], update_takes[2], look_after_pair);
      if (restarts_mispredict == 0 || restarts_early == 0 || restarts_flush == 0
          || double_mispredicts == 0 || older_on_port1 == 0 || younger_slot_cleared == 0 || resolve_with_retire == 0
          || update_stall_full == 0 || flush_when_full == 0 || flush_with_mispredict_retire == 0
          || flush_kinds_seen != '1 || ras_overflows == 0 || prefetch_fires == 0
          || prefetch_ahead_cycles == 0 || empty_drops == 0 || empty_drops_committed == 0
          || slot_fixes == 0 || empty_slot_fixes == 0 || commit_pairs == 0
          || commit_pairs_flush == 0 || commit_pairs_last_quiet == 0
          || commit_pairs_last_flush == 0 || alloc_pairs == 0 || alloc_pairs_wrap == 0
          || alloc_one_free == 0 || stale_b_rows == 0 || pred_pairs == 0 || pred_pairs_wrap == 0
          || younger_dropped == 0 || younger_overrides == 0 || update_takes[0] == 0
          || update_takes[1] == 0 || update_takes[2] == 0 || look_after_pair == 0) begin
        fail("a directed case was not reached");
      end
      if (errors != 0) begin
        $display("FAIL tb_ftq: %0d errors", errors);
        $fatal(1);
      end
      $display("PASS tb_ftq");
      $finish;
    end
  end

endmodule
