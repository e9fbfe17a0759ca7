// Return stack testbench against an architectural stack model.
module tb_ras;
  import clw_pkg::*;

  localparam int RAS_DEPTH = 32;
  localparam int PHASE_CYCLES = 4000;

  typedef struct {
    int idx;
    bit push;
    bit pop;
    clw_pc_t ret_addr;
    bit younger;  // second block of an s2 pair
    bit after_push;  // younger block behind an older push
  } block_t;

  typedef enum int {
    IDLE,
    REDIRECT_RESTORE,
    FLUSH_DRAIN
  } state_e;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  // Reset falls after time zero so that every asynchronous reset sees an edge
  initial #1 rst_n = 1'b0;

  // DUT
  logic [BLOCKS_PER_CYCLE-1:0] bp_ras_ckpt_valid_s2;
  clw_ftq_idx_t [BLOCKS_PER_CYCLE-1:0] bp_ras_ckpt_idx_s2;
  clw_ras_op_t [BLOCKS_PER_CYCLE-1:0] bp_ras_op_s2;
  clw_assumed_end_t bp_ras_assumed_s2;
  clw_pc_t [BLOCKS_PER_CYCLE-1:0] ras_bp_top;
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

  clw_ras u_ras (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .bp_ras_ckpt_valid_s2     (bp_ras_ckpt_valid_s2),
      .bp_ras_ckpt_idx_s2       (bp_ras_ckpt_idx_s2),
      .bp_ras_op_s2             (bp_ras_op_s2),
      .bp_ras_assumed_s2        (bp_ras_assumed_s2),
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

  // MODEL
  // The committed stack follows the architectural rules exactly, and the
  // expected speculative view replays every block in flight on top of it.
  clw_pc_t model_stack[RAS_DEPTH];
  int model_tos;
  block_t in_flight[$];
  int next_idx;

  function automatic void apply_op(ref clw_pc_t stack[RAS_DEPTH], ref int tos, input bit push,
                                   input bit pop, input clw_pc_t ret_addr);
    if (pop) tos = (tos + RAS_DEPTH - 1) % RAS_DEPTH;
    if (push) begin
      tos = (tos + 1) % RAS_DEPTH;
      stack[tos] = ret_addr;
    end
  endfunction

  // The older block's assumed transfer pushes or pops as its kind says,
  // and only when it is valid and taken.
  function automatic bit assumed_push(clw_assumed_end_t assumed);
    return assumed.valid && assumed.taken &&
        (assumed.kind == CTI_CALL || assumed.kind == CTI_IND_CALL || assumed.kind == CTI_RET_CALL);
  endfunction

  function automatic bit assumed_pop(clw_assumed_end_t assumed);
    return assumed.valid && assumed.taken && (assumed.kind == CTI_RET || assumed.kind == CTI_RET_CALL);
  endfunction

  function automatic void model_view(output clw_pc_t stack[RAS_DEPTH], output int tos);
    stack = model_stack;
    tos   = model_tos;
    foreach (in_flight[i])
    apply_op(stack, tos, in_flight[i].push, in_flight[i].pop, in_flight[i].ret_addr);
  endfunction

  // STIMULUS STATE
  state_e state;
  int phase;
  int cycle;
  int errors;
  int checks;
  int restores;
  int flushes;
  int overflows;
  int underflows;
  int commit_pairs;
  int commit_pairs_restore;  // two commits in a restore cycle
  int commit_pairs_restored;  // the restoring block is the second commit
  int commit_pairs_flush;  // two commits while a flush drains
  int op_pairs;  // two s2 ops in one cycle
  int call_return_pairs;  // a call in the older block, a return in the younger
  int override_cycles;  // older op differs from its assumption, younger dropped
  int stale_pairs;  // two s2 ops that lose to a restore
  int restores_younger;  // restores at the younger block's row
  int restores_after_push;  // of them, behind an older push
  int top_push_checks;  // younger top after an assumed push
  int top_pop_checks;  // younger top after an assumed pop only
  int restore_target;  // position in in_flight of the redirecting block
  block_t restore_block;
  int flush_keep;  // blocks kept by the pending flush
  bit check_now;

  function automatic clw_pc_t random_pc();
    return {$urandom(), $urandom()} & 64'hffff_ffff_ffff_fffe;
  endfunction

  function automatic block_t random_block(int idx);
    block_t b;
    int roll;
    roll = $urandom_range(0, 99);
    b.idx = idx;
    b.ret_addr = random_pc();
    case (phase % 4)
      0: begin  // mixed
        b.push = roll < 30 || roll >= 90;
        b.pop  = roll >= 60;
      end
      1: begin  // deep call chains that overflow
        b.push = roll < 80;
        b.pop  = roll >= 90;
      end
      2: begin  // returns past the bottom
        b.push = roll < 10;
        b.pop  = roll >= 20;
      end
      default: begin  // alternating nesting
        b.push = roll < 45;
        b.pop  = roll >= 45 && roll < 90;
      end
    endcase
    return b;
  endfunction

  // An assumed end that gives the block's own push and pop
  function automatic clw_assumed_end_t assumed_of(block_t b);
    clw_assumed_end_t assumed;
    clw_cti_kind_e quiet[4] = '{CTI_NONE, CTI_COND, CTI_JUMP, CTI_IND};
    assumed = '0;
    assumed.valid = 1'b1;
    assumed.taken = 1'b1;
    assumed.end_offset = clw_offset_t'($urandom_range(0, 15));
    assumed.ret_addr = b.ret_addr;
    if (b.push && b.pop) assumed.kind = CTI_RET_CALL;
    else if (b.push) assumed.kind = ($urandom_range(0, 1) == 0) ? CTI_CALL : CTI_IND_CALL;
    else if (b.pop) assumed.kind = CTI_RET;
    else begin
      // No transfer, or one that neither pushes nor pops
      assumed.kind = quiet[$urandom_range(0, 3)];
      case ($urandom_range(
          0, 2
      ))
        0: assumed.valid = 1'b0;
        1: begin
          assumed.taken = 1'b0;
          assumed.kind  = clw_cti_kind_e'($urandom_range(0, 7));
        end
        default: ;
      endcase
      if (!assumed.valid) assumed.kind = clw_cti_kind_e'($urandom_range(0, 7));
    end
    return assumed;
  endfunction

  function automatic clw_assumed_end_t random_assumed();
    clw_assumed_end_t assumed;
    assumed.valid = $urandom_range(0, 3) != 0;
    assumed.taken = $urandom_range(0, 3) != 0;
    assumed.end_offset = clw_offset_t'($urandom_range(0, 15));
    assumed.kind = clw_cti_kind_e'($urandom_range(0, 7));
    assumed.ret_addr = random_pc();
    return assumed;
  endfunction

  // Commits of 0, 1 or 2 of the oldest blocks, at most available
  function automatic int random_commit(int available);
    int roll;
    roll = $urandom_range(0, 99);
    if (available <= 0 || roll >= 55) return 0;
    if (roll < 20 && available > 1) return 2;
    return 1;
  endfunction

  // DRIVE
  // Inputs change on the falling edge and the model samples on the rising one.
  block_t drive_op;
  bit drive_op_valid;
  block_t drive_younger;
  bit drive_younger_valid;
  clw_assumed_end_t drive_assumed;
  int drive_commit;  // blocks committed this cycle, 0 to 2
  bit drive_restore;
  bit drive_restore_committed;
  bit drive_ckpt_read;
  int drive_ckpt_pos;

  task automatic clear_inputs();
    bp_ras_ckpt_valid_s2 = '0;
    bp_ras_ckpt_idx_s2 = '0;
    bp_ras_op_s2 = '0;
    bp_ras_assumed_s2 = '0;
    ftq_ras_commit_valid = 1'b0;
    ftq_ras_commit_idx = '0;
    ftq_ras_commit_push = 1'b0;
    ftq_ras_commit_pop = 1'b0;
    ftq_ras_commit_ret_addr = '0;
    rec_ras_ckpt_read = 1'b0;
    rec_ras_ckpt_idx = '0;
    rec_ras_restore_valid = 1'b0;
    rec_ras_restore_committed = 1'b0;
    rec_ras_restore_idx = '0;
    rec_ras_restore_push = 1'b0;
    rec_ras_restore_pop = 1'b0;
    rec_ras_restore_ret_addr = '0;
  endtask

  // A stale op never names a block that stays in flight, whose checkpoint
  // row it would overwrite.
  function automatic bit live(int idx, int kept);
    for (int i = 0; i < kept && i < in_flight.size(); i++) if (in_flight[i].idx == idx) return 1'b1;
    return 1'b0;
  endfunction

  task automatic drive_block(int b, block_t block);
    bp_ras_ckpt_valid_s2[b] = 1'b1;
    bp_ras_ckpt_idx_s2[b] = clw_ftq_idx_t'(block.idx);
    bp_ras_op_s2[b].valid = 1'b1;
    bp_ras_op_s2[b].ftq_idx = clw_ftq_idx_t'(block.idx);
    bp_ras_op_s2[b].push = block.push;
    bp_ras_op_s2[b].pop = block.pop;
    bp_ras_op_s2[b].ret_addr = block.ret_addr;
  endtask

  task automatic drive_cycle();
    clear_inputs();
    drive_op_valid = 1'b0;
    drive_younger_valid = 1'b0;
    drive_assumed = random_assumed();
    drive_commit = 0;
    drive_restore = 1'b0;
    drive_restore_committed = 1'b0;
    drive_ckpt_read = 1'b0;
    ftq_ras_oldest_idx = clw_ftq_idx_t'(in_flight.size() > 0 ? in_flight[0].idx : next_idx);

    case (state)
      IDLE: begin
        // New s2 blocks, the younger kept only behind an older block whose
        // op is the one it assumed
        if (in_flight.size() < FTQ_ENTRIES && $urandom_range(0, 99) < 70) begin
          drive_op = random_block(next_idx);
          drive_op_valid = 1'b1;
          if (in_flight.size() + 1 < FTQ_ENTRIES && $urandom_range(0, 99) < 50) begin
            drive_younger = random_block((next_idx + 1) % FTQ_ENTRIES);
            if (phase % 4 == 3 && $urandom_range(0, 1) == 0) begin
              drive_op.push = 1'b1;
              drive_op.pop = 1'b0;
              drive_younger.push = 1'b0;
              drive_younger.pop = 1'b1;
            end
            drive_younger.younger = 1'b1;
            drive_younger.after_push = drive_op.push;
            drive_younger_valid = 1'b1;
            drive_assumed = assumed_of(drive_op);
          end else if ($urandom_range(0, 1) == 0) begin
            drive_assumed = assumed_of(drive_op);
          end
        end
        // Redirect of a block in flight
        if (in_flight.size() > 0 && $urandom_range(0, 99) < 6) begin
          drive_ckpt_read = 1'b1;
          drive_ckpt_pos  = $urandom_range(0, in_flight.size() - 1);
          if ($urandom_range(0, 3) == 0) drive_ckpt_pos = in_flight.size() - 1;
          if ($urandom_range(0, 3) == 0) drive_ckpt_pos = 0;
          // Favour the younger row of a pair, which was written from the
          // older block's assumed op
          if ($urandom_range(0, 1) == 0) begin
            foreach (in_flight[i]) if (in_flight[i].younger) drive_ckpt_pos = i;
          end
        end else if ($urandom_range(0, 199) == 0) begin
          flush_keep = in_flight.size() == 0 ? 0 : $urandom_range(0, in_flight.size());
          state = FLUSH_DRAIN;
          flushes++;
        end
        // Commit of the oldest blocks, never one that a redirect reads
        drive_commit = random_commit(in_flight.size());
        if (drive_ckpt_read && drive_commit > drive_ckpt_pos) drive_commit = drive_ckpt_pos;
      end
      REDIRECT_RESTORE: begin
        drive_restore = 1'b1;
        // Stale s2 ops in the restore cycle must lose to the restore. They
        // name entries after the redirecting block, which the restore drops.
        if ($urandom_range(
                0, 3
            ) == 0 && !live(
                (restore_block.idx + 1) % FTQ_ENTRIES, restore_target + 1
            )) begin
          drive_op = random_block((restore_block.idx + 1) % FTQ_ENTRIES);
          drive_op_valid = 1'b1;
          if ($urandom_range(
                  0, 1
              ) == 0 && !live(
                  (restore_block.idx + 2) % FTQ_ENTRIES, restore_target + 1
              )) begin
            drive_younger = random_block((restore_block.idx + 2) % FTQ_ENTRIES);
            drive_younger_valid = 1'b1;
            drive_assumed = assumed_of(drive_op);
            stale_pairs++;
          end
        end
        // The redirecting block may commit, but no block after it
        drive_commit = random_commit(restore_target + 1);
      end
      FLUSH_DRAIN: begin
        if (in_flight.size() > flush_keep) begin
          // Blocks past the flush point are dropped in one step
          while (in_flight.size() > flush_keep) void'(in_flight.pop_back());
          next_idx = in_flight.size() > 0 ? (in_flight[$].idx + 1) % FTQ_ENTRIES : next_idx;
        end
        ftq_ras_oldest_idx = clw_ftq_idx_t'(in_flight.size() > 0 ? in_flight[0].idx : next_idx);
        if (in_flight.size() > 0) begin
          if ($urandom_range(0, 1) == 0) drive_commit = 1;
          if (in_flight.size() > 1 && $urandom_range(0, 2) == 0) drive_commit = 2;
          // Stale ops from a killed pipeline while the flush waits
          if ($urandom_range(
                  0, 3
              ) == 0 && !live(
                  (next_idx + 3) % FTQ_ENTRIES, in_flight.size()
              )) begin
            drive_op = random_block((next_idx + 3) % FTQ_ENTRIES);
            drive_op_valid = 1'b1;
            if ($urandom_range(
                    0, 1
                ) == 0 && !live(
                    (next_idx + 4) % FTQ_ENTRIES, in_flight.size()
                )) begin
              drive_younger = random_block((next_idx + 4) % FTQ_ENTRIES);
              drive_younger_valid = 1'b1;
              drive_assumed = assumed_of(drive_op);
            end
          end
        end else begin
          drive_restore = 1'b1;
          drive_restore_committed = 1'b1;
        end
      end
      default: ;
    endcase

    bp_ras_assumed_s2 = drive_assumed;
    if (drive_op_valid) drive_block(0, drive_op);
    if (drive_younger_valid) drive_block(1, drive_younger);
    for (int b = 0; b < drive_commit; b++) begin
      block_t c;
      c = in_flight[b];
      ftq_ras_commit_valid[b] = 1'b1;
      ftq_ras_commit_idx[b] = clw_ftq_idx_t'(c.idx);
      ftq_ras_commit_push[b] = c.push;
      ftq_ras_commit_pop[b] = c.pop;
      ftq_ras_commit_ret_addr[b] = c.ret_addr;
    end
    if (drive_commit == 2) begin
      commit_pairs++;
      if (state == REDIRECT_RESTORE) commit_pairs_restore++;
      if (state == REDIRECT_RESTORE && restore_target == 1) commit_pairs_restored++;
      if (state == FLUSH_DRAIN) commit_pairs_flush++;
    end
    if (drive_ckpt_read) begin
      rec_ras_ckpt_read = 1'b1;
      rec_ras_ckpt_idx  = clw_ftq_idx_t'(in_flight[drive_ckpt_pos].idx);
    end
    if (drive_restore && drive_restore_committed) begin
      rec_ras_restore_valid = 1'b1;
      rec_ras_restore_committed = 1'b1;
    end else if (drive_restore) begin
      rec_ras_restore_valid = 1'b1;
      rec_ras_restore_idx = clw_ftq_idx_t'(restore_block.idx);
      rec_ras_restore_push = restore_block.push;
      rec_ras_restore_pop = restore_block.pop;
      rec_ras_restore_ret_addr = restore_block.ret_addr;
    end
  endtask

  // CHECK AND MODEL UPDATE
  task automatic check_view();
    clw_pc_t stack[RAS_DEPTH];
    int tos;
    model_view(stack, tos);
    checks++;
    if (int'(u_ras.ras_obs_tos) != tos) begin
      errors++;
      $display("ERROR cycle %0d: tos %0d, model %0d", cycle, u_ras.ras_obs_tos, tos);
    end
    for (int p = 0; p < RAS_DEPTH; p++) begin
      if (u_ras.ras_obs_stack[p] != stack[p]) begin
        errors++;
        $display("ERROR cycle %0d: entry %0d is %h, model %h", cycle, p, u_ras.ras_obs_stack[p],
                 stack[p]);
      end
    end
    if (ras_bp_top[0] != stack[tos]) begin
      errors++;
      $display("ERROR cycle %0d: top %h, model %h", cycle, ras_bp_top[0], stack[tos]);
    end

    // Younger block, after the older block's assumed op
    if (assumed_push(drive_assumed)) top_push_checks++;
    else if (assumed_pop(drive_assumed)) top_pop_checks++;
    apply_op(stack, tos, assumed_push(drive_assumed), assumed_pop(drive_assumed),
             drive_assumed.ret_addr);
    if (ras_bp_top[1] != stack[tos]) begin
      errors++;
      $display("ERROR cycle %0d: younger top %h, model %h", cycle, ras_bp_top[1], stack[tos]);
    end
  endtask

  task automatic sample_cycle();
    // The view seen in this cycle reflects every earlier edge.
    if (check_now) check_view();
    check_now = (state == IDLE);
    if (trace)
      $display(
          "cycle %0d state %0d op %0d(%0d %0d %0d) younger %0d(%0d %0d %0d) commits %0d ckpt %0d@%0d restore %0d/%0d inflight %0d",
          cycle,
          state,
          drive_op_valid,
          drive_op.idx,
          drive_op.push,
          drive_op.pop,
          drive_younger_valid,
          drive_younger.idx,
          drive_younger.push,
          drive_younger.pop,
          drive_commit,
          drive_ckpt_read,
          drive_ckpt_pos,
          drive_restore,
          restore_target,
          in_flight.size()
      );

    for (int c = 0; c < drive_commit; c++) begin
      block_t b;
      b = in_flight.pop_front();
      if (b.push && !b.pop && model_tos == RAS_DEPTH - 1) overflows++;
      if (b.pop && !b.push && model_tos == 0) underflows++;
      apply_op(model_stack, model_tos, b.push, b.pop, b.ret_addr);
      restore_target--;
    end

    case (state)
      IDLE: begin
        if (drive_op_valid) begin
          in_flight.push_back(drive_op);
          next_idx = (next_idx + 1) % FTQ_ENTRIES;
          if (!drive_younger_valid && (drive_op.push != assumed_push(
                  drive_assumed
              ) || drive_op.pop != assumed_pop(
                  drive_assumed
              )))
            override_cycles++;
        end
        if (drive_younger_valid) begin
          in_flight.push_back(drive_younger);
          next_idx = (next_idx + 1) % FTQ_ENTRIES;
          op_pairs++;
          if (drive_op.push && !drive_op.pop && drive_younger.pop && !drive_younger.push)
            call_return_pairs++;
        end
        if (drive_ckpt_read) begin
          if (in_flight[drive_ckpt_pos-drive_commit].younger) begin
            restores_younger++;
            if (in_flight[drive_ckpt_pos-drive_commit].after_push) restores_after_push++;
          end
          restore_target = drive_ckpt_pos - drive_commit;
          state = REDIRECT_RESTORE;
          check_now = 1'b0;
        end
      end
      REDIRECT_RESTORE: begin
        // Blocks younger than the redirecting one are dropped, and the
        // redirecting block itself may have committed in this cycle.
        while (in_flight.size() > restore_target + 1) void'(in_flight.pop_back());
        state = IDLE;
        restores++;
        check_now = 1'b1;
        next_idx  = (restore_block.idx + 1) % FTQ_ENTRIES;
      end
      FLUSH_DRAIN: begin
        if (drive_restore) begin
          state = IDLE;
          check_now = 1'b1;
        end
      end
      default: ;
    endcase

  endtask


  task automatic reset_model();
    clear_inputs();
    ftq_ras_oldest_idx = '0;
    model_tos = 0;
    foreach (model_stack[p]) model_stack[p] = '0;
    in_flight.delete();
    next_idx = 0;
    state = IDLE;
    check_now = 1'b1;
    drive_commit = 0;
    drive_op_valid = 1'b0;
  endtask

  // RUN
  // One process drives every input on the falling edge, including reset.
  int cycles;
  int drive_cycles;
  bit trace;

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 8 * PHASE_CYCLES;
    trace = $test$plusargs("trace");
    reset_model();
  end

  always @(negedge clk) begin
    drive_cycles++;
    if (drive_cycles == 4 || drive_cycles == cycles / 2 + 7) begin
      rst_n = 1'b1;
    end else if (drive_cycles == cycles / 2 + 5) begin
      // Reset in mid-traffic, then traffic in the first cycle after it
      rst_n = 1'b0;
      reset_model();
    end
    if (rst_n) begin
      // The restore op is chosen when the read is driven, so the model and
      // the drive agree on it.
      if (state == REDIRECT_RESTORE) in_flight[restore_target] = restore_block;
      drive_cycle();
      if (drive_ckpt_read) begin
        restore_block = random_block(in_flight[drive_ckpt_pos].idx);
        restore_block.younger = in_flight[drive_ckpt_pos].younger;
        restore_block.after_push = in_flight[drive_ckpt_pos].after_push;
      end
    end
    if (drive_cycles >= cycles + 10) begin
      $display(
          "tb_ras: %0d cycles, %0d checks, %0d restores, %0d flushes, %0d overflows, %0d underflows, %0d errors",
          cycle, checks, restores, flushes, overflows, underflows, errors);
      $display(
          "tb_ras: two commits in %0d cycles, %0d in a restore cycle, %0d of them with the restoring block second, %0d while a flush drains",
          commit_pairs, commit_pairs_restore, commit_pairs_restored, commit_pairs_flush);
      $display(
          "tb_ras: two s2 ops in %0d cycles, %0d call and return pairs, %0d stale pairs, %0d overrides",
          op_pairs, call_return_pairs, stale_pairs, override_cycles);
      $display(
          "tb_ras: %0d restores at a younger row, %0d behind a push, younger top checked after %0d pushes and %0d pops",
          restores_younger, restores_after_push, top_push_checks, top_pop_checks);
      if (errors != 0 || restores < 100 || flushes < 5 || overflows == 0 || underflows == 0
          || commit_pairs < 100 || commit_pairs_restore < 5 || commit_pairs_restored == 0
          || commit_pairs_flush == 0 || op_pairs < 100 || call_return_pairs < 20
          || stale_pairs == 0 || override_cycles == 0 || restores_younger < 20
          || restores_after_push == 0 || top_push_checks < 100 || top_pop_checks < 100) begin
        $display("FAIL tb_ras");
        $fatal(1);
      end
      $display("PASS tb_ras");
      $finish;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      sample_cycle();
      cycle++;
      if (cycle % PHASE_CYCLES == 0) phase++;
    end
  end

endmodule
