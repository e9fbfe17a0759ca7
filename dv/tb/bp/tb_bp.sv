// Unit testbench of the predictor pipeline against a small program and a fake FTQ.
module tb_bp;
  import clw_pkg::*;

  // PROGRAM
  // Each window holds at most one control transfer. The loop is
  // A -> B (call) -> C (return) -> D (falls through) -> E (indirect jump) -> A.
  // After the first phase E jumps to the handler instead on one pass of four,
  // so the indirect predictor keeps writing while later updates wait.
  localparam clw_pc_t BOOT_PC = 64'h0000_0000_8000_0000;
  localparam clw_pc_t A_PC = 64'h0000_0000_8000_0000;
  localparam clw_pc_t SPILL_WINDOW = 64'h0000_0000_8000_0020;
  localparam clw_pc_t B_PC = 64'h0000_0000_8000_0100;
  localparam clw_pc_t C_PC = 64'h0000_0000_8000_0244;
  localparam clw_pc_t RETURN_PC = 64'h0000_0000_8000_0108;
  localparam clw_pc_t E_WINDOW = 64'h0000_0000_8000_0120;
  localparam clw_pc_t HANDLER_PC = 64'h0000_0000_8000_0400;

  localparam int PHASE1_END = 3000;  // always-taken loop
  localparam int BUBBLE_START = 2000;  // zero-bubble window
  localparam int BUBBLE_CYCLES = 400;
  localparam int PHASE2_END = 9000;  // A falls through every fourth pass, random stalls
  localparam int RESET_CYCLE = 11500;  // reset in mid-traffic
  localparam int LAST_CYCLE = 14000;  // flushes from the committed history
  localparam int EXEC_DELAY = 4;
  localparam int COMMIT_DELAY = 2;
  localparam int HIST_LENGTH[TAGE_TABLES] = '{5, 9, 15, 25, 43, 74, 127, 218, 373, 640};
  localparam int TAG_WIDTH[TAGE_TABLES] = '{8, 8, 9, 9, 10, 10, 11, 11, 12, 12};

  typedef logic [GHIST_BUFFER_BITS-1:0] history_t;

  typedef struct {
    logic has;
    logic taken;
    clw_offset_t offset;
    clw_cti_kind_e kind;
    clw_pc_t target;
  } truth_t;

  typedef struct {
    logic live;
    clw_pc_t start_pc;
    clw_hist_ckpt_t ckpt;
    logic predicted;
    int predicted_cycle;
    clw_ftq_pred_t pred;
    logic executed;
    int executed_cycle;
    logic end_taken;
    clw_offset_t end_offset;
    clw_cti_kind_e end_kind;
    clw_pc_t end_target;
    logic [BTB_SLOTS-1:0] slot_exec;
    logic [BTB_SLOTS-1:0] slot_taken;
    logic [BTB_SLOTS-1:0] slot_false;
    int passes_after;
    history_t history_after;
    logic [PATH_WIDTH-1:0] path_after;
  } entry_t;

  // DUT SIGNALS
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic ifu_init_done;
  logic btb_ifu_init_done;
  logic tage_ifu_init_done;
  clw_ftq_alloc_pair_t bp_ftq_alloc_s0;
  clw_ftq_idx_t ftq_bp_alloc_idx;
  clw_block_count_t ftq_bp_room;
  clw_ftq_pred_t [BLOCKS_PER_CYCLE-1:0] bp_ftq_pred_s2;
  clw_ras_op_t [BLOCKS_PER_CYCLE-1:0] bp_ras_op_s2;
  clw_assumed_end_t bp_ras_assumed_s2;
  clw_pc_t [BLOCKS_PER_CYCLE-1:0] ras_bp_top;
  logic [BLOCKS_PER_CYCLE-1:0] ftq_bp_update_valid;
  clw_bp_update_t [BLOCKS_PER_CYCLE-1:0] ftq_bp_update;
  clw_block_count_t bp_ftq_update_take;
  clw_bp_commit_t [BLOCKS_PER_CYCLE-1:0] ftq_bp_commit;
  clw_bp_restart_t rec_bp_restart;
  logic rec_bp_hold;
  logic perf_override;

  always #5 clk = ~clk;

  // Reset falls after time zero so that every asynchronous reset sees an edge
  initial #1 rst_n = 1'b0;

  assign ifu_init_done = btb_ifu_init_done && tage_ifu_init_done;
  assign ras_bp_top = {RETURN_PC, RETURN_PC};  // the program has one return

  clw_bp u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .boot_pc            (BOOT_PC),
      .ifu_init_done      (ifu_init_done),
      .btb_ifu_init_done  (btb_ifu_init_done),
      .tage_ifu_init_done (tage_ifu_init_done),
      .bp_ftq_alloc_s0    (bp_ftq_alloc_s0),
      .ftq_bp_alloc_idx   (ftq_bp_alloc_idx),
      .ftq_bp_room        (ftq_bp_room),
      .bp_ftq_pred_s2     (bp_ftq_pred_s2),
      .bp_ras_op_s2       (bp_ras_op_s2),
      .bp_ras_assumed_s2  (bp_ras_assumed_s2),
      .ras_bp_top         (ras_bp_top),
      .ftq_bp_update_valid(ftq_bp_update_valid),
      .ftq_bp_update      (ftq_bp_update),
      .bp_ftq_update_take (bp_ftq_update_take),
      .ftq_bp_commit      (ftq_bp_commit),
      .ftq_bp_fix         ('0),
      .rec_bp_restart     (rec_bp_restart),
      .rec_bp_hold        (rec_bp_hold),
      .perf_override      (perf_override)
  );

  // REFERENCE FUNCTIONS
  function automatic clw_pc_t window_of(clw_pc_t pc);
    return {pc[XLEN-1:5], 5'b0};
  endfunction

  function automatic truth_t truth_of(clw_pc_t start, int passes, logic pattern);
    truth_t truth;
    clw_pc_t window;
    clw_offset_t offset;
    truth  = '{has: 1'b0, taken: 1'b0, offset: 5'd15, kind: CTI_NONE, target: '0};
    window = window_of(start);
    offset = 5'(start[4:1]);
    case (window)
      A_PC: truth = '{1'b1, !pattern || (passes % 4 != 3), 5'd6, CTI_COND, B_PC};
      SPILL_WINDOW: truth = '{1'b1, 1'b1, 5'd16, CTI_JUMP, B_PC};
      B_PC: truth = '{1'b1, 1'b1, 5'd3, CTI_CALL, C_PC};
      window_of(C_PC): truth = '{1'b1, 1'b1, 5'd9, CTI_RET, RETURN_PC};
      E_WINDOW:
      truth = '{1'b1, 1'b1, 5'd12, CTI_IND, pattern && passes % 4 == 2 ? HANDLER_PC : A_PC};
      HANDLER_PC: truth = '{1'b1, 1'b1, 5'd5, CTI_JUMP, A_PC};
      default: ;
    endcase
    if (truth.has && truth.offset < offset) truth.has = 1'b0;
    if (!truth.has) begin
      truth.taken = 1'b0;
      truth.kind  = CTI_NONE;
    end
    return truth;
  endfunction

  function automatic clw_pc_t branch_address(clw_pc_t start, clw_offset_t offset);
    return window_of(start) + XLEN'({offset, 1'b0});
  endfunction

  // History formulas of the prediction notes, written without the buffer.
  function automatic history_t shift_history(history_t h, clw_pc_t b, clw_pc_t t);
    logic [15:0] x;
    logic g0;
    logic g1;
    x  = b[16:1] ^ t[16:1];
    g0 = 1'b0;
    g1 = 1'b0;
    for (int i = 0; i < 16; i += 2) begin
      g0 ^= x[i];
      g1 ^= x[i+1];
    end
    return {h[GHIST_BUFFER_BITS-3:0], g1, g0};
  endfunction

  function automatic logic [PATH_WIDTH-1:0] shift_path(logic [PATH_WIDTH-1:0] p, clw_pc_t b);
    return {p[PATH_WIDTH-2:0], 1'b0} ^ b[16:1];
  endfunction

  function automatic logic [TAGE_TAG_MAX_WIDTH-1:0] fold_of(history_t h, int length, int width);
    logic [TAGE_TAG_MAX_WIDTH-1:0] f;
    f = '0;
    for (int k = 0; k < length; k++) f[k%width] ^= h[k];
    return f;
  endfunction

  // SCOREBOARD STATE
  entry_t entries[FTQ_ENTRIES];
  int alloc_ptr;
  int exec_ptr;
  int commit_ptr;
  int update_ptr;
  int cycle;
  int errors;
  int passes;
  history_t true_history;
  logic [PATH_WIDTH-1:0] true_path;
  history_t committed_history;
  logic [PATH_WIDTH-1:0] committed_path;
  logic expect_valid;
  history_t expect_history;
  logic [PATH_WIDTH-1:0] expect_path;
  clw_pc_t expect_pc;
  int restarts_checked;
  int allocs_checked;
  int blocks_checked;
  int mispredicts;
  int overrides;
  int flushes;
  int bubble_allocs;
  int bubble_overrides;
  int bubble_restarts;
  int flush_pending;
  int commit_pairs;
  int commit_pair_flushes;  // a flush restart in the cycle of two commits
  int flush_keep;
  int flush_passes;
  int phase3_allocs;
  logic expect_boot;
  int boots_checked;

  function automatic int wrap(int index);
    return index % FTQ_ENTRIES;
  endfunction

  function automatic int occupancy();
    return (alloc_ptr - update_ptr + FTQ_ENTRIES) % FTQ_ENTRIES;
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  task automatic check_folds(clw_hist_ckpt_t ckpt, history_t h, string where);
    for (int t = 0; t < TAGE_TABLES; t++) begin
      if (ckpt.fold_index[t] != 11'(fold_of(h, HIST_LENGTH[t], TAGE_INDEX_WIDTH)))
        fail($sformatf("%s: index fold of table %0d", where, t + 1));
      if (ckpt.fold_tag0[t] != fold_of(h, HIST_LENGTH[t], TAG_WIDTH[t]))
        fail($sformatf("%s: first tag fold of table %0d", where, t + 1));
      if (ckpt.fold_tag1[t] != 11'(fold_of(h, HIST_LENGTH[t], TAG_WIDTH[t] - 1)))
        fail($sformatf("%s: second tag fold of table %0d", where, t + 1));
    end
  endtask

  // Drop every entry younger than the one at keep.
  task automatic drop_after(int keep);
    for (int i = wrap(keep + 1); i != alloc_ptr; i = wrap(i + 1)) entries[i].live = 1'b0;
    alloc_ptr = wrap(keep + 1);
  endtask

  // Resolve the oldest predicted block against the program.
  task automatic execute(int index);
    entry_t e;
    truth_t truth;
    logic pattern;
    logic mispredict;
    clw_pc_t next_pc;
    e = entries[index];
    pattern = cycle >= PHASE1_END;
    truth = truth_of(e.start_pc, passes, pattern);

    if (e.ckpt.path != true_path) fail($sformatf("path checkpoint of block %h", e.start_pc));
    check_folds(e.ckpt, true_history, $sformatf("checkpoint of block %h", e.start_pc));
    blocks_checked++;

    if (e.pred.taken && !(truth.has && truth.offset == e.pred.end_offset)) begin
      fail($sformatf(
           "block %h predicted taken at %0d where the program has no branch",
           e.start_pc,
           e.pred.end_offset
           ));
    end

    mispredict = 1'b0;
    if (e.pred.taken) begin
      e.end_offset = e.pred.end_offset;
      e.end_taken  = truth.taken;
      mispredict   = !truth.taken || (truth.target != e.pred.target);
    end else if (truth.has && truth.taken) begin
      e.end_offset = truth.offset;
      e.end_taken  = 1'b1;
      mispredict   = 1'b1;
    end else begin
      e.end_offset = 5'd15;
      e.end_taken  = 1'b0;
    end
    e.end_kind   = e.end_taken ? truth.kind : CTI_NONE;
    e.end_target = e.end_taken ? truth.target : '0;

    for (int s = 0; s < BTB_SLOTS; s++) begin
      logic seen;
      seen = e.pred.btb_hit && e.pred.slots[s].valid &&
          e.pred.slots[s].offset >= 5'(e.start_pc[4:1]) && e.pred.slots[s].offset <= e.end_offset;
      e.slot_false[s] = seen && !(truth.has && truth.offset == e.pred.slots[s].offset);
      e.slot_exec[s] = seen && !e.slot_false[s];
      e.slot_taken[s] = e.slot_exec[s] && truth.taken;
    end

    if (window_of(e.start_pc) == A_PC && truth.has) passes++;
    if (e.end_taken) begin
      true_history =
          shift_history(true_history, branch_address(e.start_pc, e.end_offset), e.end_target);
      true_path = shift_path(true_path, branch_address(e.start_pc, e.end_offset));
      next_pc = e.end_target;
    end else if (e.end_offset == 5'd15) begin
      next_pc = window_of(e.start_pc) + 64'd32;
    end else begin
      next_pc = branch_address(e.start_pc, e.end_offset) + 64'd2;
    end
    e.executed = 1'b1;
    e.executed_cycle = cycle;
    e.passes_after = passes;
    e.history_after = true_history;
    e.path_after = true_path;
    entries[index] = e;
    exec_ptr = wrap(index + 1);

    if (mispredict) begin
      mispredicts++;
      drop_after(index);
      rec_bp_restart.valid <= 1'b1;
      rec_bp_restart.pc <= next_pc;
      rec_bp_restart.use_committed <= 1'b0;
      rec_bp_restart.ftq_idx <= clw_ftq_idx_t'(index);
      rec_bp_restart.end_offset <= e.end_offset;
      rec_bp_restart.ckpt <= e.ckpt;
      rec_bp_restart.apply_taken <= e.end_taken;
      rec_bp_restart.branch_pc <= branch_address(e.start_pc, e.end_offset);
      rec_bp_restart.target <= e.end_target;
      expect_valid = 1'b1;
      expect_history = true_history;
      expect_path = true_path;
      expect_pc = next_pc;
    end
  endtask

  // STIMULUS AND CHECKS
  // Reset of the fake FTQ and recovery unit, with the DUT.
  task automatic reset_bench();
    alloc_ptr = 0;
    exec_ptr = 0;
    commit_ptr = 0;
    update_ptr = 0;
    passes = 0;
    true_history = '0;
    true_path = '0;
    committed_history = '0;
    committed_path = '0;
    expect_valid = 1'b0;
    expect_boot = 1'b1;
    flush_pending = 0;
    for (int i = 0; i < FTQ_ENTRIES; i++) entries[i].live = 1'b0;
    ftq_bp_update_valid <= '0;
    ftq_bp_update <= '0;
    ftq_bp_commit <= '0;
    rec_bp_restart <= '0;
    rec_bp_hold <= 1'b0;
    ftq_bp_alloc_idx <= '0;
    ftq_bp_room <= 2'd2;
  endtask

  initial begin
    cycle = 0;
    errors = 0;
    flush_keep = 0;
    flush_passes = 0;
    phase3_allocs = 0;
    boots_checked = 0;
    restarts_checked = 0;
    allocs_checked = 0;
    blocks_checked = 0;
    mispredicts = 0;
    overrides = 0;
    flushes = 0;
    bubble_allocs = 0;
    bubble_overrides = 0;
    bubble_restarts = 0;
    reset_bench();
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    // Reset again in the middle of a cycle, with blocks and updates in flight.
    wait (cycle == RESET_CYCLE);
    #3 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
  end

  // Inputs of the DUT change only through nonblocking assignments, after
  // every flop of the DUT has sampled them.
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_bench();
    end else begin
      cycle++;

      // restart checks, one cycle after the request
      if (u_dut.bp_obs_restart_s0 && expect_valid && !rec_bp_restart.valid) begin
        if (u_dut.bp_obs_start_pc_s0 != expect_pc) fail("restart PC");
        if (u_dut.bp_obs_ghist_s0 != expect_history[GHIST_MAX_LENGTH-1:0])
          fail("global history after restart");
        if (u_dut.bp_obs_path_s0 != expect_path) fail("path history after restart");
        restarts_checked++;
        expect_valid = 1'b0;
      end
      rec_bp_restart.valid <= 1'b0;

      // One block a cycle from the predictor, as A with its checkpoint row in
      // the younger place, one s2 record as the older and one update
      if (bp_ftq_alloc_s0.count > 2'd1 || bp_ftq_alloc_s0.ckpt[0].valid
          || bp_ftq_alloc_s0.ckpt[1].valid != (bp_ftq_alloc_s0.count != '0)
          || (bp_ftq_alloc_s0.count != '0
          && bp_ftq_alloc_s0.ckpt[1].ftq_idx != clw_ftq_idx_t'(alloc_ptr))) begin
        fail("allocation is not one block with its own checkpoint row");
      end
      if (bp_ftq_pred_s2[1].valid) fail("younger s2 record written");
      if (bp_ftq_update_take > 2'd1 || (bp_ftq_update_take != '0 && !ftq_bp_update_valid[0])) begin
        fail("update take past the one block offered");
      end

      // allocation, with folds checked against the observed history
      if (bp_ftq_alloc_s0.count != '0) begin
        if (!ifu_init_done) fail("allocation before init");
        if (expect_boot) begin
          if (bp_ftq_alloc_s0.start_pc[0] != BOOT_PC) fail("first block is not at boot_pc");
          if (bp_ftq_alloc_s0.ckpt[1].ckpt != '0) fail("history is not zero at boot");
          boots_checked++;
          expect_boot = 1'b0;
        end
        check_folds(bp_ftq_alloc_s0.ckpt[1].ckpt, history_t'(u_dut.bp_obs_ghist_s0), "allocation");
        begin
          entry_t e;
          e = entries[alloc_ptr];
          e.live = 1'b1;
          e.start_pc = bp_ftq_alloc_s0.start_pc[0];
          e.ckpt = bp_ftq_alloc_s0.ckpt[1].ckpt;
          e.predicted = 1'b0;
          e.executed = 1'b0;
          entries[alloc_ptr] = e;
        end
        alloc_ptr = wrap(alloc_ptr + 1);
        allocs_checked++;
      end

      // final prediction
      if (bp_ftq_pred_s2[0].valid && entries[bp_ftq_pred_s2[0].ftq_idx].live) begin
        entries[bp_ftq_pred_s2[0].ftq_idx].predicted = 1'b1;
        entries[bp_ftq_pred_s2[0].ftq_idx].predicted_cycle = cycle;
        entries[bp_ftq_pred_s2[0].ftq_idx].pred = bp_ftq_pred_s2;
        if (bp_ftq_pred_s2[0].drop_younger) begin
          overrides++;
          drop_after(int'(bp_ftq_pred_s2[0].ftq_idx));
        end
      end

      if (cycle >= PHASE2_END && bp_ftq_alloc_s0.count != '0) phase3_allocs++;

      // zero-bubble window on the trained loop
      if (cycle >= BUBBLE_START && cycle < BUBBLE_START + BUBBLE_CYCLES) begin
        if (bp_ftq_alloc_s0.count != '0) bubble_allocs++;
        if (perf_override) bubble_overrides++;
        if (rec_bp_restart.valid) bubble_restarts++;
      end

      // execution, one block a cycle, slower in the random phases
      if (!rec_bp_restart.valid && flush_pending == 0 && exec_ptr != alloc_ptr && entries[exec_ptr].predicted &&
          cycle - entries[exec_ptr].predicted_cycle >= EXEC_DELAY &&
          (cycle < PHASE1_END || $urandom_range(
              0, 3
          ) != 0)) begin
        execute(exec_ptr);
      end

      // commit of up to two blocks, and sometimes a flush right behind it.
      // After the first phase commits sometimes pause, so a backlog builds
      // that two commits a cycle drain.
      ftq_bp_commit[0].valid <= 1'b0;
      ftq_bp_commit[1].valid <= 1'b0;
      if (commit_ptr != exec_ptr && entries[commit_ptr].executed &&
          cycle - entries[commit_ptr].executed_cycle >= COMMIT_DELAY && flush_pending == 0 &&
          (cycle < PHASE1_END || $urandom_range(
              0, 3
          ) != 0)) begin
        int count;
        entry_t e;
        count = 0;
        for (int b = 0; b < BLOCKS_PER_CYCLE; b++) begin
          if (b == 0 || (commit_ptr != exec_ptr && entries[commit_ptr].executed &&
              cycle - entries[commit_ptr].executed_cycle >= COMMIT_DELAY)) begin
            e = entries[commit_ptr];
            ftq_bp_commit[b].valid <= 1'b1;
            ftq_bp_commit[b].taken <= e.end_taken;
            ftq_bp_commit[b].branch_pc <= branch_address(e.start_pc, e.end_offset);
            ftq_bp_commit[b].target <= e.end_target;
            committed_history = e.history_after;
            committed_path = e.path_after;
            flush_keep = commit_ptr;
            commit_ptr = wrap(commit_ptr + 1);
            count++;
          end
        end
        if (count == 2) commit_pairs++;
        if (cycle >= PHASE2_END && !rec_bp_restart.valid && $urandom_range(
                0, count == 2 ? 6 : 40
            ) == 0) begin
          // every other flush comes a cycle after its commit, and one after
          // two commits restarts in their cycle
          flushes++;
          flush_pending = (flushes % 2 == 0 && count == 1) ? 2 : 1;
          flush_passes  = e.passes_after;
          if (count == 2) commit_pair_flushes++;
        end
      end else if (flush_pending != 0) begin
        flush_pending--;
      end
      if (flush_pending == 1 || (flush_pending == 2 && flushes % 2 == 1)) begin
        rec_bp_restart.valid <= 1'b1;
        rec_bp_restart.pc <= HANDLER_PC;
        rec_bp_restart.use_committed <= 1'b1;
        rec_bp_restart.apply_taken <= 1'b0;
        drop_after(flush_keep);
        exec_ptr = alloc_ptr;
        passes = flush_passes;
        true_history = committed_history;
        true_path = committed_path;
        expect_valid = 1'b1;
        expect_history = committed_history;
        expect_path = committed_path;
        expect_pc = HANDLER_PC;
        flush_pending = 0;
      end

      // update handshake, in commit order
      if (ftq_bp_update_valid[0] && bp_ftq_update_take != '0) begin
        ftq_bp_update_valid[0] <= 1'b0;
        update_ptr = wrap(update_ptr + 1);
      end
      if ((!ftq_bp_update_valid[0] || bp_ftq_update_take != '0) && update_ptr != commit_ptr &&
          !(ftq_bp_update_valid[0] && wrap(
              update_ptr
          ) == commit_ptr)) begin
        entry_t e;
        e = entries[update_ptr];
        ftq_bp_update_valid[0] <= 1'b1;
        ftq_bp_update[0].ftq_idx <= clw_ftq_idx_t'(update_ptr);
        ftq_bp_update[0].start_pc <= e.start_pc;
        ftq_bp_update[0].meta <= e.pred.meta;
        ftq_bp_update[0].slots <= e.pred.slots;
        ftq_bp_update[0].btb_hit <= e.pred.btb_hit;
        ftq_bp_update[0].btb_way <= e.pred.btb_way;
        ftq_bp_update[0].slot_exec <= e.slot_exec;
        ftq_bp_update[0].slot_taken <= e.slot_taken;
        ftq_bp_update[0].slot_false <= e.slot_false;
        ftq_bp_update[0].end_offset <= e.end_offset;
        ftq_bp_update[0].end_taken <= e.end_taken;
        ftq_bp_update[0].end_kind <= e.end_kind;
        ftq_bp_update[0].end_target <= e.end_target;
      end

      rec_bp_hold <= cycle >= PHASE1_END && $urandom_range(0, 15) == 0;
      ftq_bp_alloc_idx <= clw_ftq_idx_t'(alloc_ptr);
      ftq_bp_room <= occupancy() >= FTQ_ENTRIES - 1 ? 2'd0 :
          occupancy() == FTQ_ENTRIES - 2 ? 2'd1 : 2'd2;

      if (cycle == LAST_CYCLE) begin
        $display("blocks checked %0d, allocations checked %0d, restarts checked %0d, boots %0d",
                 blocks_checked, allocs_checked, restarts_checked, boots_checked);
        $display("mispredicts %0d, overrides %0d, flushes %0d, allocations after cycle %0d: %0d",
                 mispredicts, overrides, flushes, PHASE2_END, phase3_allocs);
        $display("zero-bubble window: %0d allocations in %0d cycles, %0d overrides, %0d restarts",
                 bubble_allocs, BUBBLE_CYCLES, bubble_overrides, bubble_restarts);
        if (bubble_allocs != BUBBLE_CYCLES || bubble_overrides != 0 || bubble_restarts != 0)
          fail("trained loop is not predicted with zero bubbles");
        if (restarts_checked < 20) fail("too few restarts were checked");
        if (flushes < 20) fail("too few flushes");
        $display("two commits in %0d cycles, %0d of them with a flush restart", commit_pairs,
                 commit_pair_flushes);
        if (commit_pairs < 100 || commit_pair_flushes < 2) fail("too few cycles with two commits");
        if (boots_checked != 2) fail("the block after each reset was not checked");
        if (phase3_allocs < 1000) fail("allocation stopped during the flush phase");
        if (errors == 0) begin
          $display("PASS tb_bp");
          $finish;
        end else begin
          $fatal(1, "FAIL tb_bp: %0d errors", errors);
        end
      end
    end
  end

endmodule
