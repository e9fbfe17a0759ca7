// Micro-BTB testbench against its replacement rule, with pair searches and two records a cycle.
module tb_npc;
  import clw_pkg::*;

  localparam int ENTRIES = 32;
  localparam int HOT_BLOCKS = 32;
  localparam int COLD_BLOCKS = 8;
  localparam int POOL = HOT_BLOCKS + COLD_BLOCKS + 8;
  localparam int TRAIN_PASSES = 4;  // brings every hot entry to a count of 3
  localparam int ROTATION_PASSES = 12;
  localparam int RANDOM_STEPS = 4000;
  localparam int PAIR_STEPS = 6000;
  localparam int LOOP_CYCLES = 48;  // long enough for the count-downs to free an entry
  localparam clw_pc_t BASE_PC = 64'h0000_0000_8000_0000;
  localparam clw_pc_t LOOP_PC = 64'h0000_0000_8000_3000;

  typedef struct {
    logic valid;
    clw_pc_t pc;
    logic taken;
    clw_offset_t end_offset;
    clw_cti_kind_e kind;
    clw_pc_t target;
  } record_t;

  typedef struct {
    logic hit;
    clw_offset_t end_offset;
    clw_cti_kind_e kind;
    clw_pc_t target;
    logic [PATH_WIDTH-1:0] branch;
  } result_t;

  // DUT SIGNALS
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic ifu_init_done;
  logic restart;
  clw_pc_t restart_pc;
  logic override;
  clw_pc_t override_pc;
  clw_block_count_t advance;
  clw_pc_t [BLOCKS_PER_CYCLE-1:0] npc_bp_pc_s0;
  logic [BLOCKS_PER_CYCLE-1:0] npc_bp_hit_s0;
  clw_offset_t [BLOCKS_PER_CYCLE-1:0] npc_bp_end_s0;
  clw_cti_kind_e [BLOCKS_PER_CYCLE-1:0] npc_bp_kind_s0;
  clw_pc_t [BLOCKS_PER_CYCLE-1:0] npc_bp_target_s0;
  logic [BLOCKS_PER_CYCLE-1:0][PATH_WIDTH-1:0] npc_bp_branch_s0;
  logic [BLOCKS_PER_CYCLE-1:0] train;
  clw_pc_t [BLOCKS_PER_CYCLE-1:0] train_pc;
  logic [BLOCKS_PER_CYCLE-1:0] train_taken;
  clw_offset_t [BLOCKS_PER_CYCLE-1:0] train_end;
  clw_cti_kind_e [BLOCKS_PER_CYCLE-1:0] train_kind;
  clw_pc_t [BLOCKS_PER_CYCLE-1:0] train_target;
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
      .bp_npc_override_s2    (override),
      .bp_npc_override_pc_s2 (override_pc),
      .bp_npc_advance_s0     (advance),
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
  int pair_searches;
  int pair_cycles;
  int same_tag_cycles;
  int younger_forwards;
  int full_pairs;
  int table_checks;

  function automatic logic [22:0] tag_of(clw_pc_t pc);
    return pc[23:1];
  endfunction

  function automatic clw_pc_t window_after(clw_pc_t pc);
    return {pc[XLEN-1:5] + 59'd1, 5'b0};
  endfunction

  function automatic int model_find(clw_pc_t pc);
    for (int i = 0; i < ENTRIES; i++) begin
      if (model_valid[i] && model_tag[i] == tag_of(pc)) return i;
    end
    return -1;
  endfunction

  function automatic int model_free();
    for (int i = 0; i < ENTRIES; i++) if (!model_valid[i]) return i;
    for (int i = 0; i < ENTRIES; i++) if (model_useful[i] == 2'd0) return i;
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
    slot = model_free();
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

  // Records of one training cycle are applied in age order, the younger on
  // the table as the older leaves it.
  function automatic void model_train_pair(record_t records[BLOCKS_PER_CYCLE]);
    for (int r = 0; r < BLOCKS_PER_CYCLE; r++) begin
      if (records[r].valid) begin
        model_train(records[r].pc, records[r].taken, records[r].end_offset, records[r].kind,
                    records[r].target);
      end
    end
  endfunction

  // A search in the training cycle sees the youngest record of its tag, and
  // the table otherwise.
  function automatic result_t model_search(clw_pc_t pc, record_t records[BLOCKS_PER_CYCLE]);
    result_t result;
    int hit;
    hit = model_find(pc);
    result.hit = hit >= 0;
    result.end_offset = hit >= 0 ? model_end[hit] : '0;
    result.kind = hit >= 0 ? model_kind[hit] : CTI_NONE;
    result.target = hit >= 0 ? model_target[hit] : '0;
    for (int r = 0; r < BLOCKS_PER_CYCLE; r++) begin
      if (records[r].valid && tag_of(records[r].pc) == tag_of(pc)) begin
        result.hit = records[r].taken;
        result.end_offset = records[r].end_offset;
        result.kind = records[r].kind;
        result.target = records[r].target;
      end
    end
    result.branch = {pc[16:5], 4'b0} + PATH_WIDTH'(result.end_offset);
    return result;
  endfunction

  function automatic clw_pc_t model_next(clw_pc_t pc, result_t result);
    return result.hit ? result.target : window_after(pc);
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
    return clw_cti_kind_e'(int'(CTI_COND) + block % 7);
  endfunction

  function automatic clw_pc_t block_target(int block);
    return block_pc((block + 1) % POOL);
  endfunction

  function automatic record_t block_record(int block, logic taken);
    record_t record;
    record.valid = 1'b1;
    record.pc = block_pc(block);
    record.taken = taken;
    record.end_offset = block_end(block);
    record.kind = block_kind(block);
    record.target = block_target(block);
    return record;
  endfunction

  function automatic record_t no_record();
    record_t record;
    record.valid = 1'b0;
    record.pc = '0;
    record.taken = 1'b0;
    record.end_offset = '0;
    record.kind = CTI_NONE;
    record.target = '0;
    return record;
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR lookup %0d: %s", lookups, message);
  endtask

  // TABLE COMPARE
  // Entry positions follow from the replacement rule, so the valid bits,
  // tags, useful counts and pointer are compared with the model's directly.
  task automatic compare_table(string where);
    table_checks++;
    for (int i = 0; i < ENTRIES; i++) begin
      if (u_dut.valid_q[i] != model_valid[i]) begin
        fail($sformatf(
             "%s: entry %0d valid %0b, expected %0b", where, i, u_dut.valid_q[i], model_valid[i]));
      end else if (model_valid[i]) begin
        if (u_dut.tag_q[i] != model_tag[i]) fail($sformatf("%s: entry %0d tag", where, i));
        if (u_dut.useful_q[i] != model_useful[i]) begin
          fail(
              $sformatf(
              "%s: entry %0d useful %0d, expected %0d", where, i, u_dut.useful_q[i], model_useful[i]
              ));
        end
      end
    end
    if (int'(u_dut.victim_q) != model_pointer) begin
      fail($sformatf("%s: pointer %0d, expected %0d", where, u_dut.victim_q, model_pointer));
    end
  endtask

  // DRIVE
  task automatic drive_records(record_t records[BLOCKS_PER_CYCLE]);
    for (int r = 0; r < BLOCKS_PER_CYCLE; r++) begin
      train[r] <= records[r].valid;
      train_pc[r] <= records[r].pc;
      train_taken[r] <= records[r].taken;
      train_end[r] <= records[r].end_offset;
      train_kind[r] <= records[r].kind;
      train_target[r] <= records[r].target;
    end
  endtask

  task automatic drive_idle();
    train <= '0;
    restart <= 1'b0;
    override <= 1'b0;
    advance <= '0;
  endtask

  // Both searches against the model, B at the model's next PC of A.
  task automatic check_pair(clw_pc_t pc, record_t records[BLOCKS_PER_CYCLE], string where,
                            output clw_pc_t next_a, output clw_pc_t next_b);
    result_t expected;
    clw_pc_t search_pc;
    search_pc = pc;
    for (int s = 0; s < BLOCKS_PER_CYCLE; s++) begin
      expected = model_search(search_pc, records);
      lookups++;
      if (npc_bp_pc_s0[s] != search_pc) begin
        fail($sformatf("%s: search %0d at %h, expected %h", where, s, npc_bp_pc_s0[s], search_pc));
      end else if (npc_bp_hit_s0[s] != expected.hit) begin
        fail($sformatf(
             "%s: search %0d at %h hit %0b, expected %0b",
             where,
             s,
             search_pc,
             npc_bp_hit_s0[s],
             expected.hit
             ));
      end else if (expected.hit) begin
        if (npc_bp_end_s0[s] != expected.end_offset) fail($sformatf("%s: end of %0d", where, s));
        if (npc_bp_kind_s0[s] != expected.kind) fail($sformatf("%s: kind of %0d", where, s));
        if (npc_bp_target_s0[s] != expected.target) fail($sformatf("%s: target of %0d", where, s));
        if (npc_bp_branch_s0[s] != expected.branch) fail($sformatf("%s: branch of %0d", where, s));
      end
      if (npc_bp_hit_s0[s]) hits++;
      search_pc = model_next(search_pc, expected);
      if (s == 0) next_a = search_pc;
    end
    next_b = search_pc;
  endtask

  // ONE BLOCK AT A TIME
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
    hit = npc_bp_hit_s0[0];
    if (npc_bp_pc_s0[0] != pc) fail($sformatf("s0 PC %h, expected %h", npc_bp_pc_s0[0], pc));
    if (npc_bp_hit_s0[0] != (expected >= 0)) begin
      fail($sformatf("block %h: hit %0b, expected %0b", pc, npc_bp_hit_s0[0], expected >= 0));
    end else if (expected >= 0) begin
      if (npc_bp_end_s0[0] != model_end[expected]) fail($sformatf("block %h: end offset", pc));
      if (npc_bp_kind_s0[0] != model_kind[expected]) fail($sformatf("block %h: kind", pc));
      if (npc_bp_target_s0[0] != model_target[expected]) fail($sformatf("block %h: target", pc));
    end
    if (npc_bp_hit_s0[0]) hits++;

    train[0] <= 1'b1;
    train_pc[0] <= pc;
    train_taken[0] <= taken;
    train_end[0] <= end_offset;
    train_kind[0] <= kind;
    train_target[0] <= target;
    @(posedge clk);
    train[0] <= 1'b0;
    model_train(pc, taken, end_offset, kind, target);

    // training stage, then the entry write
    repeat (2) @(posedge clk);
  endtask

  // Look the block up in the cycle its training record is in the training
  // stage. The record must be forwarded, as the table is written only at the
  // end of that cycle.
  task automatic forward_step(clw_pc_t pc, logic taken, clw_offset_t end_offset,
                              clw_cti_kind_e kind, clw_pc_t target);
    train[0] <= 1'b1;
    train_pc[0] <= pc;
    train_taken[0] <= taken;
    train_end[0] <= end_offset;
    train_kind[0] <= kind;
    train_target[0] <= target;
    restart <= 1'b1;
    restart_pc <= pc;
    @(posedge clk);
    train[0] <= 1'b0;
    restart  <= 1'b0;
    @(negedge clk);

    lookups++;
    forwards++;
    if (npc_bp_hit_s0[0] != taken) begin
      fail($sformatf("block %h in training: hit %0b, expected %0b", pc, npc_bp_hit_s0[0], taken));
    end else if (taken && (npc_bp_end_s0[0] != end_offset || npc_bp_kind_s0[0] != kind ||
                           npc_bp_target_s0[0] != target)) begin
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

  // PAIR CYCLES
  // Two records enter the training stage with the search at pc, which is
  // then checked with both records forwarded. The PC register then moves by
  // the advance count, and the table is compared once the records are in.
  task automatic pair_cycle(clw_pc_t pc, record_t records[BLOCKS_PER_CYCLE],
                            clw_block_count_t count, string where);
    clw_pc_t next_a;
    clw_pc_t next_b;
    clw_pc_t expected_pc;
    drive_records(records);
    restart <= 1'b1;
    restart_pc <= pc;
    @(posedge clk);
    drive_idle();
    advance <= count;
    @(negedge clk);

    pair_searches++;
    if (records[0].valid && records[1].valid) pair_cycles++;
    if (records[0].valid && records[1].valid && tag_of(
            records[0].pc
        ) == tag_of(
            records[1].pc
        )) begin
      same_tag_cycles++;
    end
    if (records[1].valid && tag_of(records[1].pc) == tag_of(pc)) younger_forwards++;
    check_pair(pc, records, where, next_a, next_b);
    model_train_pair(records);

    @(posedge clk);
    advance <= '0;
    @(negedge clk);
    compare_table(where);
    expected_pc = count == 2'd2 ? next_b : count == 2'd1 ? next_a : pc;
    if (npc_bp_pc_s0[0] != expected_pc) begin
      fail($sformatf(
           "%s: advance %0d gave %h, expected %h", where, count, npc_bp_pc_s0[0], expected_pc));
    end
  endtask

  function automatic record_t random_record(int pool);
    record_t record;
    int block;
    block = $urandom_range(0, pool - 1);
    record = block_record(block, $urandom_range(0, 7) != 0);
    record.valid = $urandom_range(0, 5) != 0;
    if ($urandom_range(0, 5) == 0) record.end_offset = clw_offset_t'($urandom_range(0, 15));
    if ($urandom_range(0, 5) == 0) record.kind = clw_cti_kind_e'($urandom_range(1, 7));
    if ($urandom_range(0, 5) == 0) record.target = block_pc($urandom_range(0, POOL - 1));
    return record;
  endfunction

  // Every entry is made useful with a count of 3 under tags that the
  // cases below never use.
  task automatic fill_useful();
    record_t records[BLOCKS_PER_CYCLE];
    logic hit;
    rst_n <= 1'b0;
    model_reset();
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (int pass = 0; pass < TRAIN_PASSES; pass++) begin
      for (int block = 0; block < ENTRIES; block++) begin
        step(block_pc(block), 1'b1, block_end(block), block_kind(block), block_target(block), hit);
      end
    end
    records[0] = no_record();
    records[1] = no_record();
    pair_cycle(block_pc(0), records, 2'd0, "full table");
    for (int i = 0; i < ENTRIES; i++) begin
      if (!model_valid[i] || model_useful[i] != 2'd3) fail("table not full of useful entries");
    end
  endtask

  // ONE-BLOCK LOOP OVER A FULL TABLE
  // A and B of every search are the loop block, so both s2 blocks of every
  // cycle train its tag. The first records count entries down, and the
  // younger of a cycle must find the entry that the older allocated.
  task automatic one_block_loop();
    record_t records[BLOCKS_PER_CYCLE];
    record_t loop_record;
    clw_pc_t next_a;
    clw_pc_t next_b;
    int loop_entries;
    int countdowns_before;
    loop_record.valid = 1'b1;
    loop_record.pc = LOOP_PC;
    loop_record.taken = 1'b1;
    loop_record.end_offset = 5'd6;
    loop_record.kind = CTI_JUMP;
    loop_record.target = LOOP_PC;

    fill_useful();
    countdowns_before = countdowns;
    drive_idle();
    restart <= 1'b1;
    restart_pc <= LOOP_PC;
    @(posedge clk);
    restart <= 1'b0;
    for (int cycle = 0; cycle < LOOP_CYCLES; cycle++) begin
      records[0] = loop_record;
      records[1] = loop_record;
      drive_records(records);
      @(posedge clk);
      train <= '0;
      @(negedge clk);
      check_pair(LOOP_PC, records, $sformatf("loop cycle %0d", cycle), next_a, next_b);
      if (next_a != LOOP_PC || next_b != LOOP_PC) fail("the loop block does not follow itself");
      model_train_pair(records);
      same_tag_cycles++;
      pair_cycles++;
      @(posedge clk);
      @(negedge clk);
      compare_table($sformatf("loop cycle %0d", cycle));
    end

    loop_entries = 0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (u_dut.valid_q[i] && u_dut.tag_q[i] == tag_of(LOOP_PC)) loop_entries++;
    end
    if (loop_entries != 1) fail($sformatf("the loop block holds %0d entries", loop_entries));
    $display("one-block loop: %0d count-downs before its entry, one entry after %0d cycles",
             countdowns - countdowns_before, LOOP_CYCLES);
  endtask

  // TWO TAGS WITH NO FREE ENTRY
  // Both records count down in turn and the pointer moves by two. Once the
  // older's count-down leaves an entry at zero, the younger takes it.
  task automatic two_tags_full();
    record_t records[BLOCKS_PER_CYCLE];
    int countdowns_before;
    int allocated;
    fill_useful();
    countdowns_before = countdowns;
    allocated = allocations;
    for (int cycle = 0; cycle < 3 * ENTRIES; cycle++) begin
      records[0] = block_record(ENTRIES + 2 * (cycle % 4), 1'b1);
      records[1] = block_record(ENTRIES + 2 * (cycle % 4) + 1, 1'b1);
      pair_cycle(records[0].pc, records, 2'd2, $sformatf("two tags cycle %0d", cycle));
      full_pairs++;
    end
    if (countdowns - countdowns_before < ENTRIES) fail("too few count-downs of two records");
    if (allocations == allocated) fail("no record took an entry counted down in its cycle");
    $display("two tags on a full table: %0d count-downs, %0d allocations",
             countdowns - countdowns_before, allocations - allocated);
  endtask

  // OLDER OVERRIDE
  // The older block overrides, so clw_bp sends no younger record. The
  // younger's fields still carry a block that would allocate or invalidate.
  task automatic older_override();
    record_t records[BLOCKS_PER_CYCLE];
    record_t applied[BLOCKS_PER_CYCLE];
    clw_pc_t next_a;
    clw_pc_t next_b;
    for (int round = 0; round < 16; round++) begin
      records[0] = block_record(round % 4, round % 3 != 0);
      records[0].target = block_pc(20 + round);
      // A taken record of a new tag, or a not-taken record of a present one
      if (round % 2 == 0) begin
        records[1] = block_record(HOT_BLOCKS + COLD_BLOCKS + round % 8, 1'b1);
      end else begin
        records[1] = block_record(round % 4 + 1, 1'b0);
        for (int block = 0; block < POOL; block++) begin
          if (model_find(block_pc(block)) >= 0 && block != round % 4) begin
            records[1] = block_record(block, 1'b0);
            break;
          end
        end
      end
      records[1].valid = 1'b0;
      applied[0] = records[0];
      applied[1] = no_record();

      drive_records(records);
      train[1] <= 1'b0;
      override <= 1'b1;
      override_pc <= records[0].taken ? records[0].target : window_after(records[0].pc);
      @(posedge clk);
      drive_idle();
      @(negedge clk);
      if (npc_bp_pc_s0[0] != (records[0].taken ? records[0].target : window_after(
              records[0].pc
          ))) begin
        fail("the PC register did not take the override");
      end
      check_pair(npc_bp_pc_s0[0], applied, $sformatf("override round %0d", round), next_a, next_b);
      model_train_pair(applied);
      @(posedge clk);
      @(negedge clk);
      compare_table($sformatf("override round %0d", round));
    end
  endtask

  // SEQUENCE
  initial begin
    int ignored;
    int seed_hits;
    logic hit;
    record_t records[BLOCKS_PER_CYCLE];
    errors = 0;
    lookups = 0;
    hits = 0;
    countdowns = 0;
    allocations = 0;
    pair_searches = 0;
    pair_cycles = 0;
    same_tag_cycles = 0;
    younger_forwards = 0;
    full_pairs = 0;
    table_checks = 0;
    ifu_init_done = 1'b1;
    restart = 1'b0;
    restart_pc = '0;
    override = 1'b0;
    override_pc = '0;
    advance = '0;
    train = '0;
    train_pc = '0;
    train_taken = '0;
    train_end = '0;
    train_kind = {BLOCKS_PER_CYCLE{CTI_NONE}};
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
      forward_step(block_pc(block), 1'b1, block_end(block), block_kind(block), block_target(block));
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
      block = $urandom_range(0, 3) == 0 ? $urandom_range(0, POOL - 1) :
          $urandom_range(0, HOT_BLOCKS + COLD_BLOCKS - 1);
      step(block_pc(block), $urandom_range(0, 15) != 0, $urandom_range(0, 7
           ) == 0 ? clw_offset_t'($urandom_range(0, 15)) : block_end(block), $urandom_range(0, 7
           ) == 0 ? clw_cti_kind_e'($urandom_range(1, 7)) : block_kind(block), $urandom_range(0, 7
           ) == 0 ? block_pc($urandom_range(0, POOL - 1)) : block_target(block), hit);
      if ($urandom_range(0, 15) == 0) begin
        block = $urandom_range(0, HOT_BLOCKS + COLD_BLOCKS - 1);
        correct(block_pc(block), $urandom_range(0, 3) == 0 ? clw_offset_t'($urandom_range(0, 15
                )) : block_end(block));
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

    // Pair searches and record pairs from a pool a little larger than the
    // table, with tags shared between the records and the search
    for (int i = 0; i < PAIR_STEPS; i++) begin
      clw_pc_t pc;
      records[0] = random_record(HOT_BLOCKS + COLD_BLOCKS);
      records[1] = $urandom_range(0, 3) == 0 ? records[0] : random_record(HOT_BLOCKS + COLD_BLOCKS);
      if ($urandom_range(0, 3) == 0) records[1].taken = !records[1].taken;
      records[1].valid = $urandom_range(0, 5) != 0;
      case ($urandom_range(
          0, 3
      ))
        0: pc = records[0].pc;
        1: pc = records[1].pc;
        default: pc = block_pc($urandom_range(0, POOL - 1));
      endcase
      pair_cycle(pc, records, clw_block_count_t'($urandom_range(0, 2)), $sformatf("pair %0d", i));
    end

    one_block_loop();
    two_tags_full();
    older_override();

    $display("lookups %0d, hits %0d, allocations %0d, count-downs %0d, forwarded %0d", lookups,
             hits, allocations, countdowns, forwards);
    $display("slot corrections %0d that removed an entry, %0d that found none", fixes_removed,
             fixes_kept);
    $display("pair searches %0d, cycles of two records %0d (%0d of one tag), younger forwarded %0d",
             pair_searches, pair_cycles, same_tag_cycles, younger_forwards);
    $display("table compares %0d, record pairs on a full table %0d", table_checks, full_pairs);
    if (countdowns < 2 * ENTRIES) fail("too few count-downs at the round-robin pointer");
    if (fixes_removed < 20 || fixes_kept < 20) fail("too few slot corrections of each kind");
    if (same_tag_cycles < 100 || younger_forwards < 100) fail("too few record pairs of one tag");
    if (errors == 0) begin
      $display("PASS tb_npc");
      $finish;
    end else begin
      $fatal(1, "FAIL tb_npc: %0d errors", errors);
    end
  end

endmodule
