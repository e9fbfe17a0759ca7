// Update and correction rules of the BTB and the TAGE base table, and the copies of the BTB, against a reference written from the prediction notes.
module tb_btb;
  import clw_pkg::*;

  localparam int TRANSACTIONS = 4000;
  localparam int PAIRS = 800;
  localparam int POOL = 24;
  localparam int SETS = 1024;

  typedef clw_slot_t [BTB_SLOTS-1:0] slots_t;

  // DUT SIGNALS
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic btb_ifu_init_done;
  logic tage_ifu_init_done;
  logic req_s0;
  clw_pc_t pc_s0;
  clw_pc_t pc_s1;
  logic btb_bp_hit_s1;
  logic [1:0] btb_bp_way_s1;
  slots_t btb_bp_slots_s1;
  logic [BTB_SLOTS-1:0][1:0] tage_bp_ctr_s1;
  logic [BTB_SLOTS-1:0][7:0] tage_bp_writes_s1;
  logic copy_b_req_s0;
  clw_pc_t copy_b_pc_s0;
  clw_pc_t copy_b_pc_s1;
  logic copy_b_hit_s1;
  logic [1:0] copy_b_way_s1;
  slots_t copy_b_slots_s1;
  logic [1:0] update_valid;
  clw_block_count_t update_accepted;
  logic update_fire;
  clw_bp_update_t ftq_bp_update;
  clw_bp_update_t ftq_bp_update_second;
  clw_block_count_t btb_bp_update_take;
  logic btb_bp_update_ready;
  logic tage_bp_update_ready;
  logic [1:0] btb_bp_insert;
  logic [1:0] btb_bp_insert_slot;
  logic btb_bp_force;
  clw_btb_fix_t fix;
  logic tage_bp_force;
  logic tage_bp_busy;

  always #5 clk = ~clk;

  // Reset falls after time zero so that every asynchronous reset sees an edge
  initial #1 rst_n = 1'b0;

  // The base table takes one block a cycle, so the second block of a pair
  // never trains a counter in this bench.
  assign btb_bp_update_ready = btb_bp_update_take != 2'd0;
  assign update_accepted = !(update_valid[0] && btb_bp_update_ready && tage_bp_update_ready) ?
      2'd0 : (update_valid[1] && btb_bp_update_take == 2'd2) ? 2'd2 : 2'd1;
  assign update_fire = update_accepted != 2'd0;

  clw_btb u_btb (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .btb_ifu_init_done     (btb_ifu_init_done),
      .bp_btb_req_s0         (req_s0),
      .bp_btb_pc_s0          (pc_s0),
      .bp_btb_pc_s1          (pc_s1),
      .btb_bp_hit_s1         (btb_bp_hit_s1),
      .btb_bp_way_s1         (btb_bp_way_s1),
      .btb_bp_slots_s1       (btb_bp_slots_s1),
      .bp_btb_copy_b_req_s0  (copy_b_req_s0),
      .bp_btb_copy_b_pc_s0   (copy_b_pc_s0),
      .bp_btb_copy_b_pc_s1   (copy_b_pc_s1),
      .btb_bp_copy_b_hit_s1  (copy_b_hit_s1),
      .btb_bp_copy_b_way_s1  (copy_b_way_s1),
      .btb_bp_copy_b_slots_s1(copy_b_slots_s1),
      .bp_btb_update         (update_accepted),
      .ftq_bp_update_valid   (update_valid),
      .ftq_bp_update         ({ftq_bp_update_second, ftq_bp_update}),
      .ftq_btb_fix           (fix),
      .btb_bp_update_take    (btb_bp_update_take),
      .btb_bp_insert         (btb_bp_insert),
      .btb_bp_insert_slot    (btb_bp_insert_slot),
      .btb_bp_force          (btb_bp_force)
  );

  clw_tage_base u_tage (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .base_tage_init_done   (tage_ifu_init_done),
      .tage_base_req_s0      (req_s0),
      .tage_base_pc_s0       (pc_s0),
      .base_tage_ctr_s1      (tage_bp_ctr_s1),
      .base_tage_writes_s1   (tage_bp_writes_s1),
      .tage_base_update      (update_fire),
      .ftq_bp_update         (ftq_bp_update),
      .btb_bp_insert         (btb_bp_insert[0]),
      .btb_bp_insert_slot    (btb_bp_insert_slot[0]),
      .base_tage_update_ready(tage_bp_update_ready),
      .base_tage_force       (tage_bp_force),
      .base_tage_busy        (tage_bp_busy)
  );

  // REFERENCE STATE
  logic [17:0] ref_tag[SETS][BTB_WAYS];
  slots_t ref_slots[SETS][BTB_WAYS];
  logic [1:0] ref_victim;
  logic [1:0] ref_counter[8192];

  function automatic int set_of(clw_pc_t a);
    return int'(a[14:5] ^ a[24:15] ^ {a[4:1], 6'b0});
  endfunction

  function automatic logic [17:0] tag_of(clw_pc_t a);
    return {a[4:1], a[38:25]};
  endfunction

  function automatic int counter_index(clw_pc_t a, int slot);
    return int'({a[12:1] ^ a[24:13], 1'(slot)});
  endfunction

  function automatic logic ref_valid(int set, int way);
    return ref_slots[set][way][0].valid || ref_slots[set][way][1].valid;
  endfunction

  function automatic clw_slot_t clean(clw_slot_t slot);
    clw_slot_t result;
    result = '0;
    if (slot.valid) begin
      result.valid  = 1'b1;
      result.offset = slot.offset;
      result.kind   = slot.kind;
      result.target = slot.target;
    end
    return result;
  endfunction

  task automatic ref_lookup(input clw_pc_t a, output logic hit, output int way,
                            output slots_t slots);
    int set;
    set   = set_of(a);
    hit   = 1'b0;
    way   = 0;
    slots = '0;
    for (int w = BTB_WAYS - 1; w >= 0; w--) begin
      if (ref_valid(set, w) && ref_tag[set][w] == tag_of(a)) begin
        hit   = 1'b1;
        way   = w;
        slots = ref_slots[set][w];
      end
    end
  endtask

  function automatic logic [1:0] step(logic [1:0] counter, logic taken);
    if (taken) return (counter == 2'd3) ? counter : counter + 2'd1;
    return (counter == 2'd0) ? counter : counter - 2'd1;
  endfunction

  // The four steps of the prediction notes on a base entry. Base slots at the
  // offset of a predicted slot found false are removed.
  task automatic ref_rewrite(input slots_t base, input clw_bp_update_t u, output slots_t result,
                             output logic inserted, output int position);
    slots_t kept;
    clw_slot_t taken_slot;
    logic matched;
    for (int b = 0; b < BTB_SLOTS; b++) begin
      kept[b] = base[b];
      for (int s = 0; s < BTB_SLOTS; s++) begin
        if (u.btb_hit && u.slot_false[s] && u.slots[s].valid && base[b].valid &&
            u.slots[s].offset == base[b].offset) begin
          kept[b] = '0;
        end
      end
    end
    taken_slot = '{
        valid: 1'b1,
        offset: u.end_offset,
        kind: u.end_kind,
        taken: 1'b0,
        target: u.end_target
    };
    matched = 1'b0;
    for (int s = 0; s < BTB_SLOTS; s++) begin
      if (u.end_taken && kept[s].valid && kept[s].offset == u.end_offset) begin
        kept[s].kind = u.end_kind;
        kept[s].target = u.end_target;
        matched = 1'b1;
      end
    end
    if (!kept[0].valid) begin
      kept[0] = kept[1];
      kept[1] = '0;
    end
    inserted = u.end_taken && !matched;
    result   = kept;
    position = 0;
    if (inserted) begin
      if (!kept[0].valid) begin
        result[0] = taken_slot;
      end else if (!kept[1].valid) begin
        result[1] = taken_slot;
        position  = 1;
      end else if (u.end_offset > kept[0].offset) begin
        result[1] = taken_slot;
        position  = 1;
      end else begin
        result[0] = taken_slot;
        result[1] = kept[0];
      end
    end
    if (result[0].valid && result[1].valid && result[0].offset > result[1].offset) begin
      clw_slot_t swap;
      swap = result[0];
      result[0] = result[1];
      result[1] = swap;
      position = 1 - position;
    end
  endtask

  // The rewrite of the entry as predicted decides whether the BTB changes and
  // where a new counter goes. The BTB then applies it to the entry that holds
  // the block's tag, as it is now, so the updates of blocks that were in
  // flight together add up. Otherwise a hit writes its own way and a miss
  // takes the lowest invalid way or the round-robin way.
  task automatic ref_update(clw_bp_update_t u);
    slots_t predicted;
    slots_t result;
    slots_t base;
    slots_t merged;
    logic inserted;
    logic merged_inserted;
    int position;
    int merged_position;
    int set;
    int way;
    int found;

    for (int s = 0; s < BTB_SLOTS; s++) predicted[s] = u.btb_hit ? clean(u.slots[s]) : '0;
    ref_rewrite(predicted, u, result, inserted, position);

    set = set_of(u.start_pc);
    if (result != predicted) begin
      found = -1;
      for (int w = BTB_WAYS - 1; w >= 0; w--) begin
        if (ref_valid(set, w) && ref_tag[set][w] == tag_of(u.start_pc)) found = w;
      end
      base = (found >= 0) ? ref_slots[set][found] : predicted;
      ref_rewrite(base, u, merged, merged_inserted, merged_position);
      if (found >= 0) begin
        ref_slots[set][found] = merged;
      end else if (merged[0].valid || merged[1].valid) begin
        way = u.btb_hit ? int'(u.btb_way) : -1;
        if (way < 0) for (int w = BTB_WAYS - 1; w >= 0; w--) if (!ref_valid(set, w)) way = w;
        if (way < 0) begin
          way = int'(ref_victim);
          ref_victim = ref_victim + 2'd1;
        end
        ref_slots[set][way] = merged;
        ref_tag[set][way]   = tag_of(u.start_pc);
      end
    end

    for (int s = 0; s < BTB_SLOTS; s++) begin
      if (u.slots[s].valid && u.slots[s].kind == CTI_COND && u.slot_exec[s]) begin
        int index;
        index = counter_index(u.start_pc, s);
        ref_counter[index] = step(ref_counter[index], u.slot_taken[s]);
      end
    end
    if (inserted && u.end_kind == CTI_COND) ref_counter[counter_index(u.start_pc, position)] = 2'd2;
  endtask

  // A correction finds the entry by its tag and changes the slot at its
  // offset only: it is removed for CTI_NONE and otherwise takes the kind and
  // target. The remaining slot moves to slot 0.
  task automatic ref_fix(input clw_btb_fix_t f, output logic changed);
    logic hit;
    int way;
    slots_t slots;
    int set;
    changed = 1'b0;
    ref_lookup(f.start_pc, hit, way, slots);
    if (!hit) return;
    set = set_of(f.start_pc);
    for (int s = 0; s < BTB_SLOTS; s++) begin
      if (slots[s].valid && slots[s].offset == f.offset) begin
        if (f.kind == CTI_NONE) begin
          slots[s] = '0;
        end else begin
          slots[s].kind   = f.kind;
          slots[s].target = f.target;
        end
      end
    end
    if (!slots[0].valid) begin
      slots[0] = slots[1];
      slots[1] = '0;
    end
    changed = slots != ref_slots[set][way];
    ref_slots[set][way] = slots;
  endtask

  // STIMULUS
  clw_pc_t pool[POOL];
  int errors;
  int forced;
  int bypass_reads;
  int hits;
  int inserts;
  int replacements;
  int fixes_changed;
  int fixes_unchanged;
  int fixes_dropped;
  int copies_compared;
  int pairs_taken[3];

  function automatic clw_pc_t canonical(logic [63:0] value);
    return {{16{value[47]}}, value[47:1], 1'b0};
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR %0t: %s", $time, message);
  endtask

  // The bench drives on the falling edge and samples one time unit later, so
  // the DUT sees settled inputs and the bench sees settled outputs.
  task automatic predict(input clw_pc_t a, output logic hit, output logic [1:0] way,
                         output slots_t slots, output logic [BTB_SLOTS-1:0][1:0] counters,
                         output logic [BTB_SLOTS-1:0][7:0] writes);
    @(negedge clk);
    req_s0 = 1'b1;
    pc_s0  = a;
    pc_s1  = a;
    @(negedge clk);
    req_s0 = 1'b0;
    hit = btb_bp_hit_s1;
    way = btb_bp_way_s1;
    slots = btb_bp_slots_s1;
    counters = tage_bp_ctr_s1;
    writes = tage_bp_writes_s1;
  endtask

  // BUSY PREDICTION PORT
  // While stall_mode is set the prediction port reads a block in every cycle
  // that no update is forced, either the block being updated or another one
  // of the pool. With check_reads set, every counter it reads must already
  // match the reference, which holds the update by then.
  logic stall_mode;
  logic check_reads;
  clw_pc_t stall_pc;
  logic read_valid;
  clw_pc_t read_pc;

  // COPY B READS
  // With copy_b_mode set, copy B is read in every cycle of stall mode at
  // the block being updated, so its lag register waits for the force, and
  // otherwise in one cycle of two at random. It is left free in the cycle
  // after a force, as clw_bp holds a search one cycle ahead of copy B.
  logic copy_b_mode;
  logic forced_before;
  int copy_b_reads;
  int lag_forced;

  always @(negedge clk) begin
    if (copy_b_mode) begin
      copy_b_req_s0 = !forced_before && (stall_mode || $urandom_range(0, 1) == 1);
      copy_b_pc_s0 = (stall_mode || $urandom_range(0, 1) == 1) ? stall_pc :
          pool[$urandom_range(0, POOL-1)];
      copy_b_pc_s1 = copy_b_pc_s0;
      if (copy_b_req_s0) copy_b_reads++;
      // Read from the design for this count only
      if (u_btb.lag_late != '0) lag_forced++;
    end
    forced_before = btb_bp_force || tage_bp_force;
  end

  // WATCHDOG
  // An update waits for its set read, its write to copy A and the lag
  // register of its bank, and each wait raises the force at 16 cycles. Units
  // that stay busy for BUSY_LIMIT cycles have stopped, so the bench ends.
  localparam int BUSY_LIMIT = 200;
  int busy_cycles;
  int longest_busy;

  always @(negedge clk) begin
    if (!(btb_ifu_init_done && tage_ifu_init_done) || (btb_bp_update_ready && tage_bp_update_ready))
    begin
      busy_cycles = 0;
    end else begin
      busy_cycles++;
      if (busy_cycles > longest_busy) longest_busy = busy_cycles;
      if (busy_cycles == BUSY_LIMIT) begin
        $display("FAIL tb_btb: the units took no update for %0d cycles", BUSY_LIMIT);
        $fatal(1, "watchdog");
      end
    end
  end

  always @(negedge clk) begin
    if (read_valid && check_reads) begin
      for (int s = 0; s < BTB_SLOTS; s++) begin
        if (tage_bp_ctr_s1[s] != ref_counter[counter_index(read_pc, s)]) begin
          fail($sformatf(
               "counter %0d of %h read during an update is %0d, expected %0d",
               s,
               read_pc,
               tage_bp_ctr_s1[s],
               ref_counter[counter_index(
                   read_pc, s
               )]
               ));
        end
      end
      bypass_reads++;
    end
    read_valid = 1'b0;
    if (stall_mode) begin
      read_pc = ($urandom_range(0, 1) == 1) ? stall_pc : pool[$urandom_range(0, POOL-1)];
      req_s0 = !(btb_bp_force || tage_bp_force);
      pc_s0 = read_pc;
      pc_s1 = read_pc;
      read_valid = req_s0;
    end
    if (btb_bp_force || tage_bp_force) forced++;
  end

  // Read one block from both copies in the same cycle. Copy B must give what
  // copy A gives, and both what the reference holds.
  task automatic compare_copies(clw_pc_t a);
    logic ref_hit;
    int ref_way;
    slots_t ref_found;
    ref_lookup(a, ref_hit, ref_way, ref_found);
    @(negedge clk);
    req_s0 = 1'b1;
    pc_s0 = a;
    pc_s1 = a;
    copy_b_req_s0 = 1'b1;
    copy_b_pc_s0 = a;
    copy_b_pc_s1 = a;
    @(negedge clk);
    req_s0 = 1'b0;
    copy_b_req_s0 = 1'b0;
    copies_compared++;
    if (copy_b_hit_s1 != btb_bp_hit_s1 || copy_b_way_s1 != btb_bp_way_s1 ||
        copy_b_slots_s1 != btb_bp_slots_s1) begin
      fail($sformatf(
           "copy B of %h: hit %b way %0d %p, copy A %b %0d %p",
           a,
           copy_b_hit_s1,
           copy_b_way_s1,
           copy_b_slots_s1,
           btb_bp_hit_s1,
           btb_bp_way_s1,
           btb_bp_slots_s1
           ));
    end
    if (copy_b_hit_s1 != ref_hit || (ref_hit && (int'(copy_b_way_s1) != ref_way ||
                                                 copy_b_slots_s1 != ref_found))) begin
      fail($sformatf(
           "copy B of %h: hit %b way %0d, expected %b %0d",
           a,
           copy_b_hit_s1,
           copy_b_way_s1,
           ref_hit,
           ref_way
           ));
    end
  endtask

  // Wait until both units are idle again, let the lag register pass its
  // last write with copy B left alone for a cycle, and compare the copies at
  // the block and at a random one.
  task automatic drain_and_compare(clw_pc_t a);
    int cycles;
    cycles = 0;
    while (!(btb_bp_update_ready && tage_bp_update_ready) || cycles < 3) begin
      @(negedge clk);
      cycles++;
    end
    stall_mode = 1'b0;
    copy_b_mode = 1'b0;
    req_s0 = 1'b0;
    copy_b_req_s0 = 1'b0;
    @(negedge clk);
    compare_copies(a);
    compare_copies(pool[$urandom_range(0, POOL-1)]);
    copy_b_mode = 1'b1;
    if (cycles > 80) fail($sformatf("update took %0d cycles", cycles));
  endtask

  // Send one update, and with drain set wait until both units are idle again.
  task automatic send(clw_bp_update_t u, logic stall, logic drain, logic check);
    stall_pc = u.start_pc;
    check_reads = check;
    @(negedge clk);
    stall_mode = stall;
    ftq_bp_update = u;
    ftq_bp_update_second = '0;
    update_valid = 2'b01;
    #1;
    while (!update_fire) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    update_valid = 2'b00;
    if (drain) drain_and_compare(u.start_pc);
  endtask

  // Offer two updates of one block as a pair once both units are idle. The
  // BTB must take the second with the first exactly when the second's
  // rewrite as predicted changes nothing, and otherwise takes it alone
  // later. The reference applies both in order either way.
  task automatic send_pair(clw_bp_update_t first, clw_bp_update_t second);
    slots_t predicted;
    slots_t result;
    logic inserted;
    int position;
    logic quiet;
    for (int s = 0; s < BTB_SLOTS; s++) begin
      predicted[s] = second.btb_hit ? clean(second.slots[s]) : '0;
    end
    ref_rewrite(predicted, second, result, inserted, position);
    quiet = result == predicted;
    stall_pc = first.start_pc;
    check_reads = 1'b0;
    @(negedge clk);
    ftq_bp_update = first;
    ftq_bp_update_second = second;
    update_valid = 2'b11;
    #1;
    if (btb_bp_update_take != (quiet ? 2'd2 : 2'd1)) begin
      fail($sformatf(
           "pair of %h: take %0d, expected %0d", first.start_pc, btb_bp_update_take, quiet ? 2 : 1
           ));
    end
    if (btb_bp_insert[1] != inserted || (inserted && btb_bp_insert_slot[1] != 1'(position))) begin
      fail($sformatf(
           "pair of %h: second insert %b at %b, expected %b at %0d",
           first.start_pc,
           btb_bp_insert[1],
           btb_bp_insert_slot[1],
           inserted,
           position
           ));
    end
    if (update_accepted == 2'd0) fail("pair offered to idle units was not taken");
    ref_update(first);
    ref_update(second);
    pairs_taken[update_accepted]++;
    if (update_accepted == 2'd2) begin
      @(negedge clk);
      update_valid = 2'b00;
      ftq_bp_update_second = '0;
      drain_and_compare(first.start_pc);
    end else begin
      send(second, 1'b0, 1'b1, 1'b0);
    end
  endtask

  // Drive a correction for one cycle and wait until it has been written.
  task automatic send_fix(clw_btb_fix_t f);
    int cycles;
    @(negedge clk);
    fix = f;
    fix.valid = 1'b1;
    @(negedge clk);
    fix = '0;
    cycles = 0;
    while (!btb_bp_update_ready || cycles < 3) begin
      @(negedge clk);
      cycles++;
    end
    if (cycles > 80) fail($sformatf("correction took %0d cycles", cycles));
  endtask

  // A correction for one of the block's slots, or now and then for an offset
  // that holds no slot, with a kind that removes the slot half the time.
  function automatic clw_btb_fix_t random_fix(clw_pc_t a, slots_t slots);
    clw_btb_fix_t f;
    f = '0;
    f.start_pc = a;
    f.offset = slots[$urandom_range(0, slots[1].valid?1 : 0)].offset;
    if ($urandom_range(0, 5) == 0) f.offset = 5'($urandom_range(0, 16));
    f.kind   = ($urandom_range(0, 1) == 1) ? CTI_NONE : clw_cti_kind_e'($urandom_range(1, 7));
    f.target = canonical({$urandom, $urandom});
    return f;
  endfunction

  task automatic check_prediction(int n, clw_pc_t a, logic hit, logic [1:0] way, slots_t slots,
                                  logic [BTB_SLOTS-1:0][1:0] counters);
    logic ref_hit;
    int ref_way;
    slots_t ref_found;
    ref_lookup(a, ref_hit, ref_way, ref_found);
    if (hit != ref_hit || (hit && (int'(way) != ref_way || slots != ref_found))) begin
      fail($sformatf(
           "prediction %0d of %h: hit %b way %0d %p, expected %b %0d %p",
           n,
           a,
           hit,
           way,
           slots,
           ref_hit,
           ref_way,
           ref_found
           ));
    end
    for (int s = 0; s < BTB_SLOTS; s++) begin
      if (counters[s] != ref_counter[counter_index(a, s)]) begin
        fail($sformatf(
             "prediction %0d of %h: counter %0d is %0d, expected %0d",
             n,
             a,
             s,
             counters[s],
             ref_counter[counter_index(
                 a, s
             )]
             ));
      end
    end
    if (hit) hits++;
  endtask

  // A random outcome for the block as predicted.
  function automatic clw_bp_update_t random_update(
      clw_pc_t a, logic hit, logic [1:0] way, slots_t slots, logic [BTB_SLOTS-1:0][1:0] counters,
      logic [BTB_SLOTS-1:0][7:0] writes);
    clw_bp_update_t u;
    u = '0;
    u.start_pc = a;
    u.meta.tage.base_ctr = counters;
    u.meta.tage.base_writes = writes;
    u.slots = slots;
    u.btb_hit = hit;
    u.btb_way = way;
    for (int s = 0; s < BTB_SLOTS; s++) begin
      u.slot_false[s] = slots[s].valid && $urandom_range(0, 9) == 0;
      u.slot_exec[s]  = slots[s].valid && !u.slot_false[s] && $urandom_range(0, 1) == 1;
      u.slot_taken[s] = u.slot_exec[s] && $urandom_range(0, 2) != 0;
    end
    u.end_taken = $urandom_range(0, 9) < 6;
    if (u.end_taken) begin
      if (slots[0].valid && $urandom_range(0, 1) == 1) begin
        u.end_offset = slots[$urandom_range(0, slots[1].valid?1 : 0)].offset;
      end else begin
        u.end_offset = 5'($urandom_range(int'(a[4:1]), 16));
      end
      u.end_kind = clw_cti_kind_e'($urandom_range(1, 7));
      if ($urandom_range(0, 1) == 1) u.end_kind = CTI_COND;
      u.end_target = canonical({$urandom, $urandom});
    end else begin
      u.end_offset = 5'd15;
      u.end_kind   = CTI_NONE;
    end
    if (!hit && u.end_taken) begin
      inserts++;
      if (ref_valid(
              set_of(a), 0
          ) && ref_valid(
              set_of(a), 1
          ) && ref_valid(
              set_of(a), 2
          ) && ref_valid(
              set_of(a), 3
          )) begin
        replacements++;
      end
    end
    return u;
  endfunction

  initial begin
    logic hit;
    logic [1:0] way;
    slots_t slots;
    logic [BTB_SLOTS-1:0][1:0] counters;
    logic [BTB_SLOTS-1:0][7:0] writes;
    clw_bp_update_t batch[3];
    logic dropped[3];
    int last_sent;
    int group;
    logic stall;
    clw_pc_t a;
    int base_set;

    errors = 0;
    forced = 0;
    bypass_reads = 0;
    stall_mode = 1'b0;
    check_reads = 1'b0;
    read_valid = 1'b0;
    stall_pc = '0;
    read_pc = '0;
    hits = 0;
    inserts = 0;
    replacements = 0;
    fixes_changed = 0;
    fixes_unchanged = 0;
    fixes_dropped = 0;
    fix = '0;
    req_s0 = 1'b0;
    pc_s0 = '0;
    pc_s1 = '0;
    update_valid = 2'b00;
    ftq_bp_update = '0;
    ftq_bp_update_second = '0;
    copy_b_mode = 1'b0;
    forced_before = 1'b0;
    copy_b_req_s0 = 1'b0;
    copy_b_pc_s0 = '0;
    copy_b_pc_s1 = '0;
    copy_b_reads = 0;
    lag_forced = 0;
    copies_compared = 0;
    pairs_taken = '{0, 0, 0};
    ref_victim = '0;
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < BTB_WAYS; w++) begin
        ref_tag[s][w]   = '0;
        ref_slots[s][w] = '0;
      end
    end
    for (int i = 0; i < 8192; i++) ref_counter[i] = 2'd1;

    // Most of the pool shares one set of one bank so that ways run out.
    base_set = $urandom_range(0, SETS - 1);
    for (int i = 0; i < POOL; i++) begin
      logic [9:0] high;
      logic [9:0] set;
      logic [3:0] offset;
      high = 10'($urandom);
      set = (i < 14) ? 10'(base_set) : 10'($urandom);
      offset = 4'(i % 3 == 0 ? 0 : $urandom_range(0, 15));
      a = {25'h0, 14'($urandom), high, set ^ high ^ {offset, 6'b0}, offset, 1'b0};
      pool[i] = a;
    end

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    while (!(btb_ifu_init_done && tage_ifu_init_done)) @(negedge clk);
    copy_b_mode = 1'b1;

    // Blocks are predicted one at a time, and in the last third in groups of
    // three before any of their updates, so that updates meet counters and
    // entries written after their prediction. The updates of a group follow
    // each other without waiting for the units to drain.
    for (int n = 0; n < TRANSACTIONS; n += group) begin
      group = (n >= 2 * TRANSACTIONS / 3) ? 3 : 1;
      for (int g = 0; g < group; g++) begin
        a = (g > 0 && $urandom_range(0, 1) == 1) ? batch[0].start_pc :
            pool[$urandom_range(0, POOL-1)];
        predict(a, hit, way, slots, counters, writes);
        check_prediction(n + g, a, hit, way, slots, counters);
        batch[g]   = random_update(a, hit, way, slots, counters, writes);
        dropped[g] = 1'b0;

        // An early redirect corrects a slot of the block as predicted, and
        // a dropped block then sends no update.
        if (hit && $urandom_range(0, 7) == 0) begin
          clw_btb_fix_t f;
          logic changed;
          f = random_fix(a, slots);
          ref_fix(f, changed);
          send_fix(f);
          dropped[g] = f.kind == CTI_NONE && $urandom_range(0, 1) == 1;
          if (changed) fixes_changed++;
          else fixes_unchanged++;
          if (dropped[g]) fixes_dropped++;
          predict(a, hit, way, slots, counters, writes);
          check_prediction(n + g, a, hit, way, slots, counters);
        end
      end
      last_sent = -1;
      for (int g = 0; g < group; g++) if (!dropped[g]) last_sent = g;
      for (int g = 0; g < group; g++) begin
        if (dropped[g]) continue;
        ref_update(batch[g]);
        stall = (group == 1) ? (n >= TRANSACTIONS / 3 && n % 4 == 0) : (n % 2 == 0);
        send(batch[g], stall, g == last_sent, group == 1);
      end
    end

    // UPDATE PAIRS
    // Two outcomes of one prediction of a block, so both name one entry. The
    // second trains no counter, because the base table takes one block a
    // cycle. Half of the second blocks leave the entry as predicted: not
    // taken with no false slot, or taken at a slot with its own kind and
    // target.
    for (int n = 0; n < PAIRS; n++) begin
      clw_bp_update_t first;
      clw_bp_update_t second;
      a = pool[$urandom_range(0, POOL-1)];
      predict(a, hit, way, slots, counters, writes);
      check_prediction(TRANSACTIONS + n, a, hit, way, slots, counters);
      first = random_update(a, hit, way, slots, counters, writes);
      second = random_update(a, hit, way, slots, counters, writes);
      second.slot_exec = '0;
      second.slot_taken = '0;
      if ($urandom_range(0, 1) == 1) begin
        second.slot_false = '0;
        if (hit && $urandom_range(0, 1) == 1) begin
          int s;
          s = $urandom_range(0, slots[1].valid ? 1 : 0);
          second.end_taken = 1'b1;
          second.end_offset = slots[s].offset;
          second.end_kind = slots[s].kind;
          second.end_target = slots[s].target;
        end else begin
          second.end_taken  = 1'b0;
          second.end_offset = 5'd15;
          second.end_kind   = CTI_NONE;
          second.end_target = '0;
        end
      end
      send_pair(first, second);
    end

    // Every block of the pool through both copies
    copy_b_mode = 1'b0;
    for (int i = 0; i < POOL; i++) compare_copies(pool[i]);

    $display("transactions %0d, hits %0d, inserts %0d, replacements %0d, forced cycles %0d",
             TRANSACTIONS, hits, inserts, replacements, forced);
    $display("copy B reads %0d, cycles with a lag write forced %0d, copy compares %0d",
             copy_b_reads, lag_forced, copies_compared);
    $display("update pairs %0d, taken two %0d, taken one %0d", PAIRS, pairs_taken[2],
             pairs_taken[1]);
    $display("counter reads during an update %0d, longest busy stretch %0d cycles", bypass_reads,
             longest_busy);
    $display("corrections %0d that changed a slot, %0d that found none, %0d of dropped blocks",
             fixes_changed, fixes_unchanged, fixes_dropped);
    if (replacements < 20) fail("too few round-robin replacements");
    if (fixes_changed < 50 || fixes_unchanged < 10 || fixes_dropped < 20) begin
      fail("too few corrections of each kind");
    end
    if (forced == 0) fail("no update was ever forced");
    if (lag_forced < 20 || copies_compared < 2000 || pairs_taken[2] < 200 || pairs_taken[1] < 200)
    begin
      fail("too few lag forces, copy compares or pairs of each kind");
    end
    if (errors == 0) begin
      $display("PASS tb_btb");
      $finish;
    end else begin
      $fatal(1, "FAIL tb_btb: %0d errors", errors);
    end
  end

endmodule
