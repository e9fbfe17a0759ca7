// Indirect predictor testbench against a reference of the prediction notes.
module tb_ittage;
  import clw_pkg::*;

  localparam int TABLES = 4;
  localparam int ENTRIES = 512;
  localparam int PCS = 8;
  localparam int CONTEXTS = 12;
  localparam int TRANSACTIONS = 4000;
  localparam int PAIRS = 1500;
  localparam int SWEEP_CYCLES = 256;
  localparam int WAIT_LIMIT = 16;  // cycles a write waits before it raises the force

  typedef struct {
    bit valid;
    bit [8:0] tag;
    bit [46:0] target;
    int ctr;
  } ref_entry_t;

  typedef struct {
    int provider;
    ref_entry_t read[TABLES];
    int index[TABLES];
    bit [8:0] tag[TABLES];
  } ref_lookup_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  initial #1 rst_n = 1'b0;

  // DUT
  logic bp_ittage_req_s0;
  logic bp_ittage_valid_s0;
  clw_pc_t bp_ittage_pc_s0;
  clw_hist_ckpt_t bp_ittage_hist_s0;
  logic bp_ittage_valid_s1;
  logic ittage_bp_hit_s2;
  clw_pc_t ittage_bp_target_s2;
  clw_ittage_meta_t ittage_bp_meta_s2;
  logic bp_ittage_copy_b_req_s0;
  logic bp_ittage_copy_b_valid_s0;
  clw_pc_t bp_ittage_copy_b_pc_s0;
  clw_hist_ckpt_t bp_ittage_copy_b_hist_s0;
  logic bp_ittage_copy_b_valid_s1;
  logic ittage_bp_copy_b_hit_s2;
  clw_pc_t ittage_bp_copy_b_target_s2;
  clw_ittage_meta_t ittage_bp_copy_b_meta_s2;
  clw_block_count_t bp_ittage_update;
  logic [1:0] ftq_bp_update_valid;
  clw_bp_update_t [1:0] ftq_bp_update_pair;
  clw_bp_update_t ftq_bp_update;
  clw_bp_update_t ftq_bp_update_second;
  clw_block_count_t ittage_bp_update_take;
  logic ittage_bp_update_ready;
  logic ittage_bp_force;

  // A single update is the first block of a pair whose second is not offered.
  assign ftq_bp_update_pair = {ftq_bp_update_second, ftq_bp_update};
  assign ittage_bp_update_ready = ittage_bp_update_take != 2'd0;

  clw_ittage u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .bp_ittage_req_s0          (bp_ittage_req_s0),
      .bp_ittage_valid_s0        (bp_ittage_valid_s0),
      .bp_ittage_pc_s0           (bp_ittage_pc_s0),
      .bp_ittage_hist_s0         (bp_ittage_hist_s0),
      .bp_ittage_valid_s1        (bp_ittage_valid_s1),
      .ittage_bp_hit_s2          (ittage_bp_hit_s2),
      .ittage_bp_target_s2       (ittage_bp_target_s2),
      .ittage_bp_meta_s2         (ittage_bp_meta_s2),
      .bp_ittage_copy_b_req_s0   (bp_ittage_copy_b_req_s0),
      .bp_ittage_copy_b_valid_s0 (bp_ittage_copy_b_valid_s0),
      .bp_ittage_copy_b_pc_s0    (bp_ittage_copy_b_pc_s0),
      .bp_ittage_copy_b_hist_s0  (bp_ittage_copy_b_hist_s0),
      .bp_ittage_copy_b_valid_s1 (bp_ittage_copy_b_valid_s1),
      .ittage_bp_copy_b_hit_s2   (ittage_bp_copy_b_hit_s2),
      .ittage_bp_copy_b_target_s2(ittage_bp_copy_b_target_s2),
      .ittage_bp_copy_b_meta_s2  (ittage_bp_copy_b_meta_s2),
      .bp_ittage_update          (bp_ittage_update),
      .ftq_bp_update_valid       (ftq_bp_update_valid),
      .ftq_bp_update             (ftq_bp_update_pair),
      .ittage_bp_update_take     (ittage_bp_update_take),
      .ittage_bp_force           (ittage_bp_force)
  );

  // REFERENCE
  ref_entry_t table_ref[TABLES][ENTRIES];
  bit useful_ref[TABLES][ENTRIES];

  function automatic clw_pc_t widen(bit [46:0] target);
    return {{16{target[46]}}, target, 1'b0};
  endfunction

  // Index and tag of table i (1 to 4), which uses the folds of tagged table 2i
  function automatic int index_of(int i, clw_pc_t a, clw_hist_ckpt_t h);
    bit [10:0] fi = h.fold_index[2*i-1];
    bit [15:0] shifted = h.path >> (i - 1);
    bit [ 8:0] value = a[9:1] ^ a[18:10] ^ fi[8:0] ^ {7'b0, fi[10:9]} ^ shifted[8:0];
    return int'(value);
  endfunction

  function automatic bit [8:0] tag_of(int i, clw_pc_t a, clw_hist_ckpt_t h);
    bit [11:0] ft0 = h.fold_tag0[2*i-1];
    bit [10:0] ft1 = h.fold_tag1[2*i-1];
    return a[18:10] ^ ft0[8:0] ^ {ft1[7:0], 1'b0};
  endfunction

  function automatic ref_lookup_t lookup(clw_pc_t a, clw_hist_ckpt_t h);
    ref_lookup_t l;
    l.provider = 0;
    for (int i = 1; i <= TABLES; i++) begin
      l.index[i-1] = index_of(i, a, h);
      l.tag[i-1]   = tag_of(i, a, h);
      l.read[i-1]  = table_ref[i-1][l.index[i-1]];
      if (l.read[i-1].valid && l.read[i-1].tag == l.tag[i-1]) l.provider = i;
    end
    return l;
  endfunction

  int allocations;
  int useful_clears;
  int replacements;
  bit written[TABLES];  // tables whose entry the last update changed
  bit skip_ref;
  int skipped;

  function automatic void train(ref_lookup_t l, clw_pc_t t, bit predicted,
                                clw_pc_t predicted_target);
    for (int i = 0; i < TABLES; i++) written[i] = 0;
    if (l.provider > 0) begin
      int p = l.provider - 1;
      ref_entry_t e = l.read[p];
      if (widen(e.target) == t) begin
        if (e.ctr < 3) e.ctr++;
        useful_ref[p][l.index[p]] = 1;
      end else if (e.ctr == 0) begin
        e.target = t[47:1];
        replacements++;
      end else begin
        e.ctr--;
      end
      // A write that changes nothing is skipped, which matters when the
      // entry has changed since this block read it.
      written[p] = e != l.read[p];
      if (written[p]) table_ref[p][l.index[p]] = e;
    end
    if (predicted && predicted_target == t) return;
    begin
      int first = 0;
      int second = 0;
      int pick;
      for (int i = l.provider + 1; i <= TABLES; i++) begin
        if (!l.read[i-1].valid || !useful_ref[i-1][l.index[i-1]]) begin
          if (first == 0) first = i;
          else if (second == 0) second = i;
        end
      end
      if (first == 0) begin
        for (int i = l.provider + 1; i <= TABLES; i++) useful_ref[i-1][l.index[i-1]] = 0;
        if (l.provider < TABLES) useful_clears++;
        return;
      end
      pick = (skip_ref && second != 0) ? second : first;
      if (pick == second) skipped++;
      table_ref[pick-1][l.index[pick-1]] = '{
          valid: 1,
          tag: l.tag[pick-1],
          target: t[47:1],
          ctr: 0
      };
      useful_ref[pick-1][l.index[pick-1]] = 0;
      written[pick-1] = 1;
      allocations++;
      skip_ref = !skip_ref;
    end
  endfunction

  // PROGRAM
  clw_pc_t pcs[PCS];
  clw_hist_ckpt_t contexts[CONTEXTS];
  clw_pc_t targets[6];

  task automatic make_program();
    for (int p = 0; p < PCS; p++) begin
      pcs[p] = 64'h8000_0000 + 64'($urandom_range(0, 32'h3ffff)) * 2;
    end
    for (int c = 0; c < CONTEXTS; c++) begin
      contexts[c] = '0;
      contexts[c].path = 16'($urandom);
      for (int t = 0; t < TAGE_TABLES; t++) begin
        contexts[c].fold_index[t] = 11'($urandom);
        contexts[c].fold_tag0[t]  = 12'($urandom);
        contexts[c].fold_tag1[t]  = 11'($urandom);
      end
    end
    for (int t = 0; t < 6; t++) targets[t] = 64'h8000_4000 + 64'(t) * 64'h124;
    // One target above bit 47, sign-extended
    targets[5] = 64'hffff_ffff_fff0_0000;
  endtask

  // CHECKS
  int errors;
  int predictions;
  int hits;
  int forced;
  int waited;

  task automatic fail(string text);
    errors++;
    if (errors < 10) $display("ERROR %0t: %s", $time, text);
  endtask

  task automatic idle_inputs();
    bp_ittage_req_s0 = 0;
    bp_ittage_valid_s0 = 0;
    bp_ittage_pc_s0 = '0;
    bp_ittage_hist_s0 = '0;
    bp_ittage_valid_s1 = 0;
    bp_ittage_copy_b_req_s0 = 0;
    bp_ittage_copy_b_valid_s0 = 0;
    bp_ittage_copy_b_pc_s0 = '0;
    bp_ittage_copy_b_hist_s0 = '0;
    bp_ittage_copy_b_valid_s1 = 0;
    bp_ittage_update = 2'd0;
    ftq_bp_update_valid = 2'b01;
  endtask

  // Reads that s0 would make for other blocks. Copy A is left free in a
  // forced cycle and copy B in the cycle after it, as clw_bp holds a search.
  // Copy B always reads a block that meets every waiting write on its bank,
  // and copy A does so with meet_a set, else it reads at random.
  bit forced_before;
  int copy_b_busy_reads;
  int lag_forced;
  int last_index[TABLES];  // entries of the block being updated
  int copies_compared;
  int pairs_taken[3];
  int crowded_pairs;

  task automatic meeting_block(int bank_of_table[TABLES], output clw_pc_t pc, output int c);
    for (int attempt = 0; attempt < 64; attempt++) begin
      bit meets = 1;
      pc = pcs[$urandom_range(0, PCS-1)] + 64'($urandom_range(0, 15)) * 2;
      c  = $urandom_range(0, CONTEXTS - 1);
      for (int i = 0; i < TABLES; i++) begin
        if (bank_of_table[i] >= 0 && (index_of(i + 1, pc, contexts[c]) & 1) != bank_of_table[i])
          meets = 0;
      end
      if (meets) break;
    end
  endtask

  task automatic busy_read(int bank_of_table[TABLES], bit copy_b, bit meet_a);
    clw_pc_t pc;
    int c;
    idle_inputs();
    meeting_block(bank_of_table, pc, c);
    if (copy_b && !forced_before) begin
      bp_ittage_copy_b_req_s0  = 1;
      bp_ittage_copy_b_pc_s0   = pc;
      bp_ittage_copy_b_hist_s0 = contexts[c];
      copy_b_busy_reads++;
    end
    if (!meet_a) begin
      pc = pcs[$urandom_range(0, PCS-1)] + 64'($urandom_range(0, 15)) * 2;
      c  = $urandom_range(0, CONTEXTS - 1);
    end
    if (ittage_bp_force) begin
      forced++;
    end else begin
      bp_ittage_req_s0  = 1;
      bp_ittage_pc_s0   = pc;
      bp_ittage_hist_s0 = contexts[c];
    end
    forced_before = ittage_bp_force;
  endtask

  // Predict one block through copy A, with copy B read beside it when asked,
  // and check both against the reference lookup.
  task automatic predict(clw_pc_t pc, clw_hist_ckpt_t h, bit both, output clw_ittage_meta_t meta);
    ref_lookup_t l;
    l = lookup(pc, h);
    @(negedge clk);
    idle_inputs();
    bp_ittage_req_s0 = 1;
    bp_ittage_valid_s0 = 1;
    bp_ittage_pc_s0 = pc;
    bp_ittage_hist_s0 = h;
    bp_ittage_copy_b_req_s0 = both;
    bp_ittage_copy_b_valid_s0 = both;
    bp_ittage_copy_b_pc_s0 = pc;
    bp_ittage_copy_b_hist_s0 = h;
    @(negedge clk);
    idle_inputs();
    bp_ittage_valid_s1 = 1;
    bp_ittage_copy_b_valid_s1 = both;
    @(negedge clk);
    idle_inputs();
    meta = ittage_bp_meta_s2;
    predictions++;
    if (ittage_bp_hit_s2 != (l.provider > 0))
      fail($sformatf("hit %0d, expected provider %0d", ittage_bp_hit_s2, l.provider));
    if (meta.provider != 3'(l.provider))
      fail($sformatf("provider %0d, expected %0d", meta.provider, l.provider));
    if (l.provider > 0) begin
      hits++;
      if (ittage_bp_target_s2 != widen(l.read[l.provider-1].target)) begin
        fail($sformatf(
             "target %h, expected %h", ittage_bp_target_s2, widen(l.read[l.provider-1].target)));
      end
      if (meta.provider_ctr != 2'(l.read[l.provider-1].ctr)) fail("provider counter differs");
    end
    for (int i = 0; i < TABLES; i++) begin
      if (meta.index[i] != 9'(l.index[i]) || meta.tag[i] != l.tag[i]
          || meta.valid[i] != l.read[i].valid) begin
        fail($sformatf(
             "table %0d index %0d tag %h valid %0d, expected %0d %h %0d",
             i + 1,
             meta.index[i],
             meta.tag[i],
             meta.valid[i],
             l.index[i],
             l.tag[i],
             l.read[i].valid
             ));
      end
    end
    if (both) begin
      copies_compared++;
      if (ittage_bp_copy_b_meta_s2 != meta || ittage_bp_copy_b_hit_s2 != ittage_bp_hit_s2
          || ittage_bp_copy_b_target_s2 != ittage_bp_target_s2) begin
        fail($sformatf("copy B read %p, copy A %p", ittage_bp_copy_b_meta_s2, meta));
      end
    end
  endtask

  // Update record of a predicted block as the FTQ hands it over, and its
  // effect on the reference, from the lookup made at its prediction. The
  // target depends on the pc and the context, with some noise.
  task automatic make_update(int p, int c, ref_lookup_t l, clw_ittage_meta_t meta, int variant,
                             clw_pc_t first_target, output clw_bp_update_t u);
    clw_pc_t btb_target;
    clw_pc_t real_target;
    bit cond_first;
    bit predicted;
    clw_pc_t predicted_target;

    real_target = targets[(p+c/3)%5];
    if ($urandom_range(0, 9) == 0) real_target = targets[$urandom_range(0, 5)];
    if (variant == 2) real_target = first_target;
    if (variant == 3) real_target = targets[$urandom_range(0, 5)];
    if (variant == 4 && l.provider > 0) real_target = widen(l.read[l.provider-1].target);
    if (variant == 5 && l.provider > 0) begin
      for (int k = 0; k < 6; k++) begin
        if (targets[k] != widen(l.read[l.provider-1].target)) real_target = targets[k];
      end
    end
    btb_target = targets[$urandom_range(0, 5)];
    cond_first = variant == 4 || $urandom_range(0, 7) == 0;

    u = '0;
    u.start_pc = pcs[p];
    u.meta.ittage = meta;
    u.btb_hit = 1;
    u.slots[0].valid = 1;
    u.slots[0].offset = cond_first ? 5'd2 : 5'd9;
    u.slots[0].kind = cond_first ? CTI_COND : CTI_IND;
    u.slots[0].taken = 1;
    u.slots[0].target = cond_first ? targets[0] : btb_target;
    u.slots[1].valid = cond_first;
    u.slots[1].offset = 5'd9;
    u.slots[1].kind = CTI_IND_CALL;
    u.slots[1].taken = cond_first;
    u.slots[1].target = btb_target;
    u.end_offset = 5'd9;
    u.end_taken = (variant == 1) ? 1'b0 : (variant >= 4) || $urandom_range(0, 15) != 0;
    u.end_kind = cond_first ? CTI_IND_CALL : CTI_IND;
    u.end_target = real_target;

    predicted = !cond_first;
    for (int i = 0; i < TABLES; i++) written[i] = 0;
    predicted_target = l.provider > 0 ? widen(l.read[l.provider-1].target) : btb_target;
    if (u.end_taken) train(l, real_target, predicted, predicted_target);
  endtask

  // Every write of an update joins its table at the update's edge, and the
  // writes of the update before have left both copies by then. Age counts
  // the negedges since that edge, so a force is early below WAIT_LIMIT.
  int early_forces;

  task automatic check_early_force(int age);
    if (ittage_bp_force && age < WAIT_LIMIT) begin
      early_forces++;
      fail($sformatf(
           "force raised %0d cycles after the update, before any write waited %0d", age, WAIT_LIMIT
           ));
    end
  endtask

  // Wait until every write has reached copy A. With contend set, copy B
  // reads meet the waiting writes on their banks, and so do the copy A reads
  // of half the updates, and the reads go on for 20 cycles after the last
  // write reached copy A, so that the lag registers wait as well.
  task automatic land_writes(bit contend, bit [TABLES-1:0] tables);
    int bank_of_table[TABLES];
    int ready_cycles;
    int age;
    bit meet_a;
    forced_before = 0;
    ready_cycles = 0;
    age = 0;
    meet_a = $urandom_range(0, 1) == 1;
    for (int cycle = 0; cycle < 60; cycle++) begin
      @(negedge clk);
      idle_inputs();
      check_early_force(age);
      age++;
      if (ittage_bp_update_ready && (!contend || ready_cycles == 20)) break;
      if (!ittage_bp_update_ready) waited++;
      else ready_cycles++;
      if (ittage_bp_update_ready && ittage_bp_force) lag_forced++;
      for (int i = 0; i < TABLES; i++) bank_of_table[i] = tables[i] ? last_index[i] & 1 : -1;
      if (contend) busy_read(bank_of_table, 1, meet_a);
      if (cycle == 59) fail("a write waited 60 cycles");
    end
    // The read pipeline drains and the lag registers empty
    @(negedge clk);
    idle_inputs();
    check_early_force(age);
    @(negedge clk);
    check_early_force(age + 1);
  endtask

  initial begin
    ref_lookup_t l;
    clw_ittage_meta_t meta;
    clw_bp_update_t first;
    clw_bp_update_t second;
    bit [TABLES-1:0] first_written;
    bit [TABLES-1:0] second_written;
    int expected;

    idle_inputs();
    ftq_bp_update = '0;
    ftq_bp_update_second = '0;
    copy_b_busy_reads = 0;
    lag_forced = 0;
    copies_compared = 0;
    early_forces = 0;
    pairs_taken = '{0, 0, 0};
    crowded_pairs = 0;
    make_program();
    skip_ref = 0;
    for (int i = 0; i < TABLES; i++) begin
      for (int e = 0; e < ENTRIES; e++) begin
        table_ref[i][e]  = '{valid: 0, tag: 0, target: 0, ctr: 0};
        useful_ref[i][e] = 0;
      end
    end
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // INIT SWEEP
    for (int cycle = 0; cycle < SWEEP_CYCLES; cycle++) begin
      if (ittage_bp_update_ready) fail($sformatf("update ready in sweep cycle %0d", cycle));
      @(negedge clk);
    end
    if (!ittage_bp_update_ready) fail("update not ready after the sweep");

    // SINGLE UPDATES
    // Copy B is read beside copy A in one prediction of two, once the writes
    // of the last update have passed its lag registers.
    for (int n = 0; n < TRANSACTIONS; n++) begin
      int p;
      int c;
      bit contend;
      bit [TABLES-1:0] tables;

      p = $urandom_range(0, PCS - 1);
      c = $urandom_range(0, CONTEXTS - 1);
      l = lookup(pcs[p], contexts[c]);
      predict(pcs[p], contexts[c], $urandom_range(0, 1) == 1, meta);
      make_update(p, c, l, meta, 0, '0, first);
      for (int i = 0; i < TABLES; i++) begin
        tables[i] = written[i];
        last_index[i] = int'(meta.index[i]);
      end

      @(negedge clk);
      ftq_bp_update = first;
      #1;
      if (ittage_bp_update_take != 2'd1)
        fail($sformatf("take %0d of one block when idle", ittage_bp_update_take));
      bp_ittage_update = 2'd1;

      // Writes land in idle cycles, or under reads that meet their bank
      contend = $urandom_range(0, 3) == 0;
      land_writes(contend, tables);
    end

    // UPDATE PAIRS
    // Both blocks of a pair come from one prediction, so they name the same
    // entries. The reference applies them in order, and the second is taken
    // with the first only when the reference writes no table for it. In one
    // pair of three the bench looks for a block whose provider has a
    // saturated counter below useful entries in every table above it. A
    // wrong first block then clears those useful bits, and a second block
    // with the provider's target behind a conditional writes no provider
    // entry and allocates only if it sees the cleared bits.
    for (int n = 0; n < PAIRS; n++) begin
      int p;
      int c;
      int variant;
      bit crowded;

      p = $urandom_range(0, PCS - 1);
      c = $urandom_range(0, CONTEXTS - 1);
      crowded = 0;
      if ($urandom_range(0, 2) == 0) begin
        for (int q = 0; q < PCS * CONTEXTS && !crowded; q++) begin
          ref_lookup_t probe;
          probe = lookup(pcs[q/CONTEXTS], contexts[q%CONTEXTS]);
          crowded = probe.provider > 0 && probe.provider < TABLES
              && probe.read[probe.provider-1].ctr == 3;
          for (int i = probe.provider; i < TABLES; i++) begin
            if (!probe.read[i].valid || !useful_ref[i][probe.index[i]]) crowded = 0;
          end
          if (crowded) begin
            p = q / CONTEXTS;
            c = q % CONTEXTS;
          end
        end
      end
      if (crowded) crowded_pairs++;
      l = lookup(pcs[p], contexts[c]);
      predict(pcs[p], contexts[c], 1, meta);
      make_update(p, c, l, meta, crowded ? 5 : 0, '0, first);
      for (int i = 0; i < TABLES; i++) begin
        first_written[i] = written[i];
        last_index[i] = int'(meta.index[i]);
      end
      variant = crowded ? 4 : $urandom_range(1, 3);
      make_update(p, c, l, meta, variant, first.end_target, second);
      for (int i = 0; i < TABLES; i++) second_written[i] = written[i];
      expected = (second_written != '0) ? 1 : 2;

      @(negedge clk);
      ftq_bp_update = first;
      ftq_bp_update_second = second;
      ftq_bp_update_valid = 2'b11;
      #1;
      if (ittage_bp_update_take != 2'(expected)) begin
        fail($sformatf("pair %0d: take %0d, expected %0d", n, ittage_bp_update_take, expected));
      end
      bp_ittage_update = ittage_bp_update_take;
      pairs_taken[ittage_bp_update_take]++;
      if (ittage_bp_update_take == 2'd1) begin
        // the second waits for the first's writes and goes alone
        land_writes(0, first_written);
        ftq_bp_update = second;
        ftq_bp_update_valid = 2'b01;
        #1;
        if (ittage_bp_update_take != 2'd1) fail("second block not taken alone");
        bp_ittage_update = 2'd1;
        land_writes(0, second_written);
      end else begin
        land_writes(0, first_written);
      end
      ftq_bp_update_second = '0;
    end

    // Every entry the pairs wrote, through both copies
    for (int p = 0; p < PCS; p++) begin
      for (int c = 0; c < CONTEXTS; c++) predict(pcs[p], contexts[c], 1, meta);
    end

    $display("predictions %0d, hits %0d, allocations %0d, useful clears %0d, replaced targets %0d",
             predictions, hits, allocations, useful_clears, replacements);
    $display(
        "cycles waited for a write %0d, forced cycles %0d, allocations past the lowest table %0d",
        waited, forced, skipped);
    $display("copy B reads beside waiting writes %0d, cycles forced by a lag write %0d",
             copy_b_busy_reads, lag_forced);
    $display("predictions compared between the copies %0d, forces before the wait limit %0d",
             copies_compared, early_forces);
    $display("update pairs %0d, taken two %0d, taken one %0d, below crowded tables %0d", PAIRS,
             pairs_taken[2], pairs_taken[1], crowded_pairs);
    if (hits < 500 || allocations < 100 || useful_clears < 5 || replacements < 20 || forced < 5
        || skipped < 20 || lag_forced < 5 || copies_compared < 1000 || pairs_taken[2] < 200
        || pairs_taken[1] < 200) begin
      fail("the run did not reach every case");
    end
    if (errors != 0) begin
      $display("FAIL tb_ittage: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS tb_ittage");
    $finish;
  end

endmodule
