// Micro-BTB testbench against its replacement rule, one block at a time.
module tb_npc;
  import clw_pkg::*;

  localparam int ENTRIES = 32;
  localparam int HOT_BLOCKS = 32;
  localparam int COLD_BLOCKS = 8;
  localparam int POOL = HOT_BLOCKS + COLD_BLOCKS + 8;
  localparam int TRAIN_PASSES = 4;  // brings every hot entry to a count of 3
  localparam int ROTATION_PASSES = 12;
  localparam int RANDOM_STEPS = 4000;
  localparam clw_pc_t BASE_PC = 64'h0000_0000_8000_0000;

  // DUT SIGNALS
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic ifu_init_done;
  logic restart;
  clw_pc_t restart_pc;
  clw_pc_t npc_bp_pc_s0;
  logic npc_bp_hit_s0;
  clw_offset_t npc_bp_end_s0;
  clw_cti_kind_e npc_bp_kind_s0;
  clw_pc_t npc_bp_target_s0;
  logic [PATH_WIDTH-1:0] npc_bp_branch_s0;
  logic train;
  clw_pc_t train_pc;
  logic train_taken;
  clw_offset_t train_end;
  clw_cti_kind_e train_kind;
  clw_pc_t train_target;
  logic fix;
  clw_pc_t fix_pc;
  clw_offset_t fix_end;

  always #5 clk = ~clk;

  // Reset falls after time zero so that every asynchronous reset sees an edge
  initial #1 rst_n = 1'b0;

  clw_npc u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ifu_init_done         (ifu_init_done),
      .boot_pc               (BASE_PC),
      .bp_npc_restart        (restart),
      .bp_npc_restart_pc     (restart_pc),
      .bp_npc_override_s2    (1'b0),
      .bp_npc_override_pc_s2 ('0),
      .bp_npc_advance_s0     (1'b0),
      .npc_bp_pc_s0          (npc_bp_pc_s0),
      .npc_bp_hit_s0         (npc_bp_hit_s0),
      .npc_bp_end_s0         (npc_bp_end_s0),
      .npc_bp_kind_s0        (npc_bp_kind_s0),
      .npc_bp_target_s0      (npc_bp_target_s0),
      .npc_bp_branch_s0      (npc_bp_branch_s0),
      .bp_npc_train_s2       (train),
      .bp_npc_train_pc_s2    (train_pc),
      .bp_npc_train_taken_s2 (train_taken),
      .bp_npc_train_end_s2   (train_end),
      .bp_npc_train_kind_s2  (train_kind),
      .bp_npc_train_target_s2(train_target),
      .bp_npc_fix            (fix),
      .bp_npc_fix_pc         (fix_pc),
      .bp_npc_fix_end        (fix_end)
  );

  // REFERENCE MODEL
  logic model_valid[ENTRIES];
  logic [1:0] model_useful[ENTRIES];
  logic [22:0] model_tag[ENTRIES];
  clw_offset_t model_end[ENTRIES];
  clw_cti_kind_e model_kind[ENTRIES];
  clw_pc_t model_target[ENTRIES];
  int model_pointer;

  int errors;
  int lookups;
  int hits;
  int countdowns;
  int allocations;
  int rotation_hits;
  int forwards;
  int fixes_removed;
  int fixes_kept;

  function automatic logic [22:0] tag_of(clw_pc_t pc);
    return pc[23:1];
  endfunction

  function automatic int model_find(clw_pc_t pc);
    for (int i = 0; i < ENTRIES; i++) begin
      if (model_valid[i] && model_tag[i] == tag_of(pc)) return i;
    end
    return -1;
  endfunction

  function automatic void model_reset();
    for (int i = 0; i < ENTRIES; i++) begin
      model_valid[i]  = 1'b0;
      model_useful[i] = 2'd0;
    end
    model_pointer = 0;
  endfunction

  function automatic void model_train(clw_pc_t pc, logic taken, clw_offset_t end_offset,
                                      clw_cti_kind_e kind, clw_pc_t target);
    int hit;
    int slot;
    hit = model_find(pc);

    if (taken && hit >= 0) begin
      if (model_end[hit] == end_offset && model_kind[hit] == kind && model_target[hit] == target)
      begin
        if (model_useful[hit] != 2'd3) model_useful[hit]++;
      end else begin
        model_end[hit] = end_offset;
        model_kind[hit] = kind;
        model_target[hit] = target;
      end
      return;
    end

    if (!taken) begin
      if (hit >= 0) model_valid[hit] = 1'b0;
      return;
    end

    // Invalid first, then unused, then count down at the pointer
    slot = -1;
    for (int i = 0; i < ENTRIES && slot < 0; i++) if (!model_valid[i]) slot = i;
    for (int i = 0; i < ENTRIES && slot < 0; i++) if (model_useful[i] == 2'd0) slot = i;
    if (slot >= 0) begin
      model_valid[slot] = 1'b1;
      model_useful[slot] = 2'd0;
      model_tag[slot] = tag_of(pc);
      model_end[slot] = end_offset;
      model_kind[slot] = kind;
      model_target[slot] = target;
      allocations++;
    end else begin
      model_useful[model_pointer]--;
      model_pointer = (model_pointer + 1) % ENTRIES;
      countdowns++;
    end
  endfunction

  // A BTB slot correction removes the entry of the block that ends at the
  // corrected offset, and leaves an entry that ends elsewhere.
  function automatic void model_fix(clw_pc_t pc, clw_offset_t end_offset);
    int hit;
    hit = model_find(pc);
    if (hit >= 0 && model_end[hit] == end_offset) begin
      model_valid[hit] = 1'b0;
      fixes_removed++;
    end else begin
      fixes_kept++;
    end
  endfunction

  task automatic correct(clw_pc_t pc, clw_offset_t end_offset);
    fix <= 1'b1;
    fix_pc <= pc;
    fix_end <= end_offset;
    @(posedge clk);
    fix <= 1'b0;
    model_fix(pc, end_offset);
  endtask

  // BLOCKS
  // Every block has its own tag and a taken branch at a fixed end.
  function automatic clw_pc_t block_pc(int block);
    return BASE_PC + 64'(block) * 64'h40 + 64'(block % 4) * 64'd2;
  endfunction

  function automatic clw_offset_t block_end(int block);
    return clw_offset_t'(8 + block % 8);
  endfunction

  function automatic clw_cti_kind_e block_kind(int block);
    return clw_cti_kind_e'(CTI_COND + block % 7);
  endfunction

  function automatic clw_pc_t block_target(int block);
    return block_pc((block + 1) % POOL);
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR lookup %0d: %s", lookups, message);
  endtask

  // STEPS
  // Look the block up in s0, then train it as s2 would.
  task automatic step(clw_pc_t pc, logic taken, clw_offset_t end_offset, clw_cti_kind_e kind,
                      clw_pc_t target, output logic hit);
    int expected;
    expected = model_find(pc);

    restart <= 1'b1;
    restart_pc <= pc;
    @(posedge clk);
    restart <= 1'b0;
    @(negedge clk);

    lookups++;
    hit = npc_bp_hit_s0;
    if (npc_bp_pc_s0 != pc) fail($sformatf("s0 PC %h, expected %h", npc_bp_pc_s0, pc));
    if (npc_bp_hit_s0 != (expected >= 0)) begin
      fail($sformatf("block %h: hit %0b, expected %0b", pc, npc_bp_hit_s0, expected >= 0));
    end else if (expected >= 0) begin
      if (npc_bp_end_s0 != model_end[expected]) fail($sformatf("block %h: end offset", pc));
      if (npc_bp_kind_s0 != model_kind[expected]) fail($sformatf("block %h: kind", pc));
      if (npc_bp_target_s0 != model_target[expected]) fail($sformatf("block %h: target", pc));
    end
    if (npc_bp_hit_s0) hits++;

    train <= 1'b1;
    train_pc <= pc;
    train_taken <= taken;
    train_end <= end_offset;
    train_kind <= kind;
    train_target <= target;
    @(posedge clk);
    train <= 1'b0;
    model_train(pc, taken, end_offset, kind, target);

    // training stage, then the entry write
    repeat (2) @(posedge clk);
  endtask

  // Look the block up in the cycle its training record is in the training
  // stage. The record must be forwarded, as the table is written only at the
  // end of that cycle.
  task automatic forward_step(clw_pc_t pc, logic taken, clw_offset_t end_offset,
                              clw_cti_kind_e kind, clw_pc_t target);
    train <= 1'b1;
    train_pc <= pc;
    train_taken <= taken;
    train_end <= end_offset;
    train_kind <= kind;
    train_target <= target;
    restart <= 1'b1;
    restart_pc <= pc;
    @(posedge clk);
    train <= 1'b0;
    restart <= 1'b0;
    @(negedge clk);

    lookups++;
    forwards++;
    if (npc_bp_hit_s0 != taken) begin
      fail($sformatf("block %h in training: hit %0b, expected %0b", pc, npc_bp_hit_s0, taken));
    end else if (taken && (npc_bp_end_s0 != end_offset || npc_bp_kind_s0 != kind ||
                           npc_bp_target_s0 != target)) begin
      fail($sformatf("block %h in training: end, kind or target not forwarded", pc));
    end
    model_train(pc, taken, end_offset, kind, target);
    repeat (2) @(posedge clk);
  endtask

  task automatic rotate(int blocks, int passes, output int pass_hits);
    logic hit;
    pass_hits = 0;
    for (int pass = 0; pass < passes; pass++) begin
      for (int block = 0; block < blocks; block++) begin
        step(block_pc(block), 1'b1, block_end(block), block_kind(block), block_target(block), hit);
        if (hit) pass_hits++;
      end
    end
  endtask

  // SEQUENCE
  initial begin
    int ignored;
    int seed_hits;
    logic hit;
    errors = 0;
    lookups = 0;
    hits = 0;
    countdowns = 0;
    allocations = 0;
    ifu_init_done = 1'b1;
    restart = 1'b0;
    restart_pc = '0;
    train = 1'b0;
    train_pc = '0;
    train_taken = 1'b0;
    train_end = '0;
    train_kind = CTI_NONE;
    train_target = '0;
    fix = 1'b0;
    fix_pc = '0;
    fix_end = '0;
    fixes_removed = 0;
    fixes_kept = 0;
    model_reset();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Lookups in the training cycle: new blocks, a changed target, and a
    // block trained not taken
    forwards = 0;
    for (int block = 0; block < 4; block++) begin
      forward_step(block_pc(block), 1'b1, block_end(block), block_kind(block),
                   block_target(block));
    end
    forward_step(block_pc(1), 1'b1, block_end(1), block_kind(1), block_target(7));
    forward_step(block_pc(3), 1'b1, block_end(3), CTI_RET, block_target(3));
    forward_step(block_pc(2), 1'b0, block_end(2), block_kind(2), block_target(2));
    for (int block = 0; block < 4; block++) begin
      step(block_pc(block), 1'b1, block_end(block), block_kind(block), block_target(block), hit);
    end

    // Hot loop of 32 blocks, trained until every entry is useful
    rotate(HOT_BLOCKS, TRAIN_PASSES, ignored);

    // Loop of 40 blocks, so every new block counts an entry down
    rotate(HOT_BLOCKS + COLD_BLOCKS, ROTATION_PASSES, rotation_hits);
    $display("rotation of %0d blocks: %0d hits in %0d lookups", HOT_BLOCKS + COLD_BLOCKS,
             rotation_hits, ROTATION_PASSES * (HOT_BLOCKS + COLD_BLOCKS));

    // Random blocks, outcomes and targets
    for (int i = 0; i < RANDOM_STEPS; i++) begin
      int block;
      block = $urandom_range(0, 3) == 0 ? $urandom_range(0, POOL - 1)
          : $urandom_range(0, HOT_BLOCKS + COLD_BLOCKS - 1);
      step(block_pc(block), $urandom_range(0, 15) != 0,
           $urandom_range(0, 7) == 0 ? clw_offset_t'($urandom_range(0, 15)) : block_end(block),
           $urandom_range(0, 7) == 0 ? clw_cti_kind_e'($urandom_range(1, 7)) : block_kind(block),
           $urandom_range(0, 7) == 0 ? block_pc($urandom_range(0, POOL - 1)) : block_target(block),
           hit);
      if ($urandom_range(0, 15) == 0) begin
        block = $urandom_range(0, HOT_BLOCKS + COLD_BLOCKS - 1);
        correct(block_pc(block), $urandom_range(0, 3) == 0 ? clw_offset_t'($urandom_range(0, 15)) :
                block_end(block));
      end
    end

    // Reset clears every entry and the pointer
    rst_n <= 1'b0;
    model_reset();
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    rotate(HOT_BLOCKS, TRAIN_PASSES, ignored);
    rotate(HOT_BLOCKS + COLD_BLOCKS, 2, seed_hits);

    $display("lookups %0d, hits %0d, allocations %0d, count-downs %0d, forwarded %0d", lookups,
             hits, allocations, countdowns, forwards);
    $display("slot corrections %0d that removed an entry, %0d that found none", fixes_removed,
             fixes_kept);
    if (countdowns < 2 * ENTRIES) fail("too few count-downs at the round-robin pointer");
    if (fixes_removed < 20 || fixes_kept < 20) fail("too few slot corrections of each kind");
    if (errors == 0) begin
      $display("PASS tb_npc");
      $finish;
    end else begin
      $fatal(1, "FAIL tb_npc: %0d errors", errors);
    end
  end

endmodule
