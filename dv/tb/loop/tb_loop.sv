// Loop predictor testbench against a reference of the prediction notes.
module tb_loop;
  import clw_pkg::*;

  localparam int BLOCKS = 16;
  localparam int SLOTS = 2;
  localparam int OVERLAY = 4;
  localparam int ENTRIES = 64;
  localparam int COUNT_MAX = 1023;
  localparam int ROUNDS = 1500;
  localparam int MAX_IN_FLIGHT = 40;
  localparam int LONG_BLOCK = 12;  // its slot 0 runs past the iteration limit

  typedef struct {
    bit valid;
    bit [16:0] tag;
    int trip;
    int iteration;
    int confidence;
    int age;
  } ref_entry_t;

  typedef struct {
    bit valid;
    bit exact;
    int entry;
    bit [16:0] tag;
    int iteration;
  } ref_slot_t;

  typedef ref_slot_t ref_overlay_t[OVERLAY];

  typedef struct {
    clw_pc_t pc;
    bit btb_hit;
    clw_slot_t [SLOTS-1:0] slots;
    int trip[SLOTS];  // truth: taken this many times, then not taken once; -1 random
  } block_desc_t;

  typedef int counters_t[BLOCKS][SLOTS];

  typedef struct {
    int idx;
    int desc;
    ref_overlay_t prior;
    bit [SLOTS-1:0] hit;
    int entry[SLOTS];
    bit [SLOTS-1:0] predicted;  // seen and finally taken
    bit [SLOTS-1:0] exec;
    bit [SLOTS-1:0] outcome;
    clw_offset_t end_offset;
    bit end_taken;
    counters_t truth_after;
  } flight_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  initial #1 rst_n = 1'b0;

  // DUT
  logic bp_loop_valid_s0;
  clw_pc_t bp_loop_pc_s0;
  logic bp_loop_valid_s1;
  logic btb_bp_hit_s1;
  clw_slot_t [SLOTS-1:0] btb_bp_slots_s1;
  clw_loop_pred_t [SLOTS-1:0] loop_bp_pred_s2;
  logic bp_loop_live_s2;
  clw_ftq_idx_t bp_loop_ftq_idx_s2;
  logic [SLOTS-1:0] bp_loop_taken_s2;
  logic bp_loop_update;
  clw_bp_update_t ftq_bp_update;
  logic bp_loop_restart;
  logic bp_loop_restart_committed;
  clw_ftq_idx_t bp_loop_restart_idx;
  clw_offset_t bp_loop_restart_end;
  logic bp_loop_restart_taken;
  logic bp_loop_restart_dropped;

  clw_loop u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .bp_loop_valid_s0         (bp_loop_valid_s0),
      .bp_loop_pc_s0            (bp_loop_pc_s0),
      .bp_loop_valid_s1         (bp_loop_valid_s1),
      .btb_bp_hit_s1            (btb_bp_hit_s1),
      .btb_bp_slots_s1          (btb_bp_slots_s1),
      .loop_bp_pred_s2          (loop_bp_pred_s2),
      .bp_loop_live_s2          (bp_loop_live_s2),
      .bp_loop_ftq_idx_s2       (bp_loop_ftq_idx_s2),
      .bp_loop_taken_s2         (bp_loop_taken_s2),
      .bp_loop_update           (bp_loop_update),
      .ftq_bp_update            (ftq_bp_update),
      .bp_loop_restart          (bp_loop_restart),
      .bp_loop_restart_committed(bp_loop_restart_committed),
      .bp_loop_restart_idx      (bp_loop_restart_idx),
      .bp_loop_restart_end      (bp_loop_restart_end),
      .bp_loop_restart_taken    (bp_loop_restart_taken),
      .bp_loop_restart_dropped  (bp_loop_restart_dropped)
  );

  // REFERENCE
  ref_entry_t table_ref[ENTRIES];
  ref_overlay_t overlay_ref;

  function automatic bit [16:0] tag_of(clw_pc_t pc, clw_offset_t offset);
    return {offset, pc[20:9] ^ pc[32:21]};
  endfunction

  function automatic int find_entry(clw_pc_t pc, clw_offset_t offset);
    for (int way = 0; way < 4; way++) begin
      int e = int'(pc[8:5]) * 4 + way;
      if (table_ref[e].valid && table_ref[e].tag == tag_of(pc, offset)) return e;
    end
    return -1;
  endfunction

  function automatic bit tracked(block_desc_t d, int s);
    return d.btb_hit && d.slots[s].valid && d.slots[s].kind == CTI_COND &&
        d.slots[s].offset >= {1'b0, d.pc[4:1]};
  endfunction

  // The named slot, or else the first invalid one, or else the last, leaves
  // and everything in front of it moves back by one.
  function automatic void advance(ref ref_overlay_t overlay, input int entry, input bit [16:0] tag,
                                  input int trained, input bit taken);
    int place = OVERLAY - 1;
    bit named = 0;
    ref_slot_t slot;
    for (int k = 0; k < OVERLAY; k++) begin
      if (overlay[k].valid && overlay[k].entry == entry) begin
        place = k;
        named = 1;
        break;
      end
    end
    if (!named) begin
      for (int k = 0; k < OVERLAY; k++) begin
        if (!overlay[k].valid) begin
          place = k;
          break;
        end
      end
    end
    slot.valid = 1;
    slot.entry = entry;
    slot.tag   = tag;
    if (!taken) slot.iteration = 0;
    else begin
      int base = named ? overlay[place].iteration : trained;
      slot.iteration = base == COUNT_MAX ? COUNT_MAX : base + 1;
    end
    slot.exact = !taken || (named && overlay[place].exact);
    for (int k = place; k > 0; k--) overlay[k] = overlay[k-1];
    overlay[0] = slot;
  endfunction

  // A block that covers a slot's branch in its own window without counting
  // it clears the slot's exact bit.
  int unseen_clears;

  function automatic void unseen(ref ref_overlay_t overlay, input clw_pc_t pc, input int last,
                                 input int counted[$]);
    for (int k = 0; k < OVERLAY; k++) begin
      int offset = int'(overlay[k].tag[16:12]);
      bit same_window = overlay[k].entry / 4 == int'(pc[8:5])
          && overlay[k].tag[11:0] == (pc[20:9] ^ pc[32:21]);
      if (same_window && offset >= int'(pc[4:1]) && offset <= last
          && !(overlay[k].entry inside {counted})) begin
        if (overlay[k].valid && overlay[k].exact) unseen_clears++;
        overlay[k].exact = 0;
      end
    end
  endfunction

  int allocations;
  int no_victim;
  int overflows;

  // Returns the entry whose branch changed, or -1
  function automatic int train(clw_pc_t pc, clw_offset_t offset, bit taken, bit predicted);
    int e = find_entry(pc, offset);
    int set_base = int'(pc[8:5]) * 4;
    if (e >= 0) begin
      if (taken) begin
        if (table_ref[e].iteration == COUNT_MAX) begin
          table_ref[e].valid = 0;
          overflows++;
          return e;
        end
        table_ref[e].iteration++;
      end else begin
        if (table_ref[e].iteration == table_ref[e].trip && table_ref[e].trip != 0) begin
          if (table_ref[e].confidence < 3) table_ref[e].confidence++;
          table_ref[e].age = 7;
        end else begin
          table_ref[e].trip = table_ref[e].iteration;
          table_ref[e].confidence = 0;
        end
        table_ref[e].iteration = 0;
      end
      return -1;
    end
    if (taken || !predicted) return -1;
    for (int way = 0; way < 4; way++) begin
      if (!table_ref[set_base+way].valid) begin
        e = set_base + way;
        break;
      end
    end
    if (e < 0) begin
      for (int way = 0; way < 4; way++) begin
        if (table_ref[set_base+way].age == 0) begin
          e = set_base + way;
          break;
        end
      end
    end
    if (e < 0) begin
      for (int way = 0; way < 4; way++) table_ref[set_base+way].age--;
      no_victim++;
      return -1;
    end
    table_ref[e] = '{
        valid: 1,
        tag: tag_of(pc, offset),
        trip: 0,
        iteration: 0,
        confidence: 0,
        age: 7
    };
    allocations++;
    return e;
  endfunction

  function automatic void drop_entry(int entry);
    for (int k = 0; k < OVERLAY; k++) begin
      if (overlay_ref[k].entry == entry) overlay_ref[k].valid = 0;
    end
  endfunction

  // PROGRAM
  block_desc_t blocks[BLOCKS];
  counters_t truth;
  counters_t truth_updated;  // after the last updated block

  function automatic bit truth_taken(int b, int s);
    if (blocks[b].slots[s].kind != CTI_COND) return 1;
    if (blocks[b].trip[s] < 0) return $urandom_range(0, 1);
    return truth[b][s] < blocks[b].trip[s];
  endfunction

  function automatic void truth_step(int b, int s, bit taken);
    if (blocks[b].slots[s].kind != CTI_COND || blocks[b].trip[s] < 0) return;
    truth[b][s] = taken ? truth[b][s] + 1 : 0;
  endfunction

  task automatic make_blocks();
    for (int b = 0; b < BLOCKS; b++) begin
      clw_pc_t pc;
      int first;
      // Half of the blocks share set 3
      pc = 64'h8000_0000 + (64'(b) << 13) + (b < 8 ? 64'h60 : 64'(b) << 5);
      // Block 14 starts inside its window, and block 15 misses the BTB in the
      // window of block 13
      first = (b == 14) ? 3 : 0;
      pc[4:1] = 4'(first);
      blocks[b].pc = pc;
      blocks[b].btb_hit = b != 15;
      blocks[b].slots = '0;
      for (int s = 0; s < SLOTS; s++) begin
        int low = s == 0 ? 0 : int'(blocks[b].slots[0].offset) + 1;
        blocks[b].slots[s].valid = s == 0 || $urandom_range(0, 2) != 0;
        blocks[b].slots[s].offset = 5'($urandom_range(low, s == 0 ? 12 : 16));
        blocks[b].slots[s].kind = (s == 1 && $urandom_range(0, 3) == 0) ? CTI_JUMP : CTI_COND;
        blocks[b].trip[s] = ($urandom_range(0, 4) == 0) ? -1 : $urandom_range(0, 14);
      end
    end
    blocks[13].trip[0] = 6;
    blocks[13].pc[4:1] = 0;
    blocks[15].pc = blocks[13].pc;
    blocks[LONG_BLOCK].btb_hit = 1;
    blocks[LONG_BLOCK].pc[4:1] = 0;
    blocks[LONG_BLOCK].slots[0].valid = 1;
    blocks[LONG_BLOCK].slots[0].kind = CTI_COND;
    blocks[LONG_BLOCK].trip[0] = 1030;
  endtask

  // CHECKS
  int errors;
  int checked_predictions;
  int confident_predictions;
  int restarts;
  int committed_restarts;
  int dropped_restarts;
  int updates;
  int overlay_checks;

  task automatic check_overlay(string when);
    overlay_checks++;
    for (int k = 0; k < OVERLAY; k++) begin
      logic [34:0] got;
      got = u_dut.loop_obs_overlay[k];
      if (got[34] != overlay_ref[k].valid || (overlay_ref[k].valid && (got[33] != overlay_ref[k].exact
          || got[32:27] != 6'(overlay_ref[k].entry) || got[26:10] != overlay_ref[k].tag
          || got[9:0] != 10'(overlay_ref[k].iteration)))) begin
        errors++;
        if (errors < 10) begin
          $display(
              "ERROR %0t %s: overlay slot %0d is %h, expected valid %0d exact %0d entry %0d tag %h iteration %0d",
              $time, when, k, got, overlay_ref[k].valid, overlay_ref[k].exact,
              overlay_ref[k].entry, overlay_ref[k].tag, overlay_ref[k].iteration);
        end
      end
    end
  endtask

  // STIMULUS
  flight_t flights[$];
  int stage1;  // block number in s1, -1 for none
  int stage2;
  int stage1_idx;
  int stage2_idx;
  int next_idx;
  int last_issued;
  bit restart_now;
  bit restart_committed;
  int restart_idx;
  clw_offset_t restart_end;
  bit restart_taken;
  bit restart_dropped;
  bit restore_next;
  ref_overlay_t restored;

  task automatic clear_inputs();
    bp_loop_valid_s0 = 0;
    bp_loop_pc_s0 = '0;
    bp_loop_valid_s1 = 0;
    btb_bp_hit_s1 = 0;
    btb_bp_slots_s1 = '0;
    bp_loop_live_s2 = 0;
    bp_loop_ftq_idx_s2 = '0;
    bp_loop_taken_s2 = '0;
    bp_loop_update = 0;
    ftq_bp_update = '0;
    bp_loop_restart = 0;
    bp_loop_restart_committed = 0;
    bp_loop_restart_idx = '0;
    bp_loop_restart_end = '0;
    bp_loop_restart_taken = 0;
    bp_loop_restart_dropped = 0;
  endtask

  task automatic drive_restart();
    bp_loop_restart = 1;
    bp_loop_restart_committed = restart_committed;
    bp_loop_restart_idx = clw_ftq_idx_t'(restart_idx);
    bp_loop_restart_end = restart_end;
    bp_loop_restart_taken = restart_taken;
    bp_loop_restart_dropped = restart_dropped;
    restarts++;
    if (restart_dropped) dropped_restarts++;
    if (restart_committed) begin
      committed_restarts++;
      for (int k = 0; k < OVERLAY; k++) overlay_ref[k].valid = 0;
    end else begin
      restore_next = 1;
    end
    restart_now = 0;
  endtask

  // Checkpoint of flight record f without the entries trained away since
  function automatic ref_overlay_t checkpoint_of(flight_t f);
    ref_overlay_t overlay = f.prior;
    for (int k = 0; k < OVERLAY; k++) begin
      int e = overlay[k].entry;
      if (!(table_ref[e].valid && table_ref[e].tag == overlay[k].tag)) overlay[k].valid = 0;
    end
    return overlay;
  endfunction

  // Rebuild as a restart on flight record f does
  function automatic ref_overlay_t rebuild(flight_t f, clw_offset_t end_offset, bit end_taken);
    ref_overlay_t overlay = checkpoint_of(f);
    block_desc_t d = blocks[f.desc];
    int last = (!end_taken && end_offset == 15) ? 16 : int'(end_offset);
    int counted[$];
    for (int s = 0; s < SLOTS; s++) begin
      int e = f.entry[s];
      if (f.hit[s] && table_ref[e].valid && table_ref[e].tag == tag_of(
              d.pc, d.slots[s].offset
          ) && int'(d.slots[s].offset) <= last) begin
        advance(overlay, e, table_ref[e].tag, table_ref[e].iteration,
                end_taken && d.slots[s].offset == end_offset);
        counted.push_back(e);
      end
    end
    unseen(overlay, d.pc, last, counted);
    return overlay;
  endfunction

  // One block in s2: check the prediction, choose the final directions
  // and find where the truth leaves the predicted path.
  task automatic predict_s2(int b, int idx);
    block_desc_t d = blocks[b];
    flight_t f;
    bit [SLOTS-1:0] final_taken;
    bit [SLOTS-1:0] seen;
    int order[SLOTS];
    bit stop;
    bit mispredict;

    f.idx = idx;
    f.desc = b;
    f.prior = overlay_ref;
    f.hit = '0;
    f.exec = '0;
    f.outcome = '0;
    f.end_offset = 5'd15;
    f.end_taken = 0;

    for (int s = 0; s < SLOTS; s++) begin
      bit want_confident = 0;
      bit want_taken;
      int base;
      seen[s] = d.btb_hit && d.slots[s].valid && d.slots[s].offset >= {1'b0, d.pc[4:1]};
      f.entry[s] = tracked(d, s) ? find_entry(d.pc, d.slots[s].offset) : -1;
      f.hit[s] = f.entry[s] >= 0;
      if (f.hit[s]) begin
        ref_entry_t e = table_ref[f.entry[s]];
        base = e.iteration;
        for (int k = 0; k < OVERLAY; k++) begin
          if (overlay_ref[k].valid && overlay_ref[k].entry == f.entry[s])
            base = overlay_ref[k].iteration;
        end
        want_confident = e.confidence == 3;
        want_taken = base != e.trip;
        checked_predictions++;
        if (loop_bp_pred_s2[s].taken != want_taken) begin
          errors++;
          if (errors < 10)
            $display(
                "ERROR %0t: block %0d slot %0d direction %0d, expected %0d",
                $time,
                b,
                s,
                loop_bp_pred_s2[s].taken,
                want_taken
            );
        end
      end
      if (loop_bp_pred_s2[s].confident != want_confident) begin
        errors++;
        if (errors < 10)
          $display(
              "ERROR %0t: block %0d slot %0d confident %0d, expected %0d",
              $time,
              b,
              s,
              loop_bp_pred_s2[s].confident,
              want_confident
          );
      end
      if (want_confident) confident_predictions++;
      if (d.slots[s].kind != CTI_COND) final_taken[s] = 1;
      else if (want_confident) final_taken[s] = want_taken;
      else if (b == LONG_BLOCK && s == 0) final_taken[s] = 1;
      else if ($urandom_range(0, 9) < 8) final_taken[s] = truth_taken(b, s);
      else final_taken[s] = $urandom_range(0, 1);
      f.predicted[s] = seen[s] && final_taken[s];
    end

    // Overlay advance on the predicted path
    begin
      int last = 16;
      int counted[$];
      for (int t = 0; t < SLOTS; t++) begin
        if (f.predicted[t] && int'(d.slots[t].offset) < last) last = int'(d.slots[t].offset);
      end
      for (int s = 0; s < SLOTS; s++) begin
        if (f.hit[s] && int'(d.slots[s].offset) <= last) begin
          advance(overlay_ref, f.entry[s], table_ref[f.entry[s]].tag,
                  table_ref[f.entry[s]].iteration, f.predicted[s]);
          counted.push_back(f.entry[s]);
        end
      end
      unseen(overlay_ref, d.pc, last, counted);
    end

    // Truth walk in offset order
    order[0] = (seen[1] && (!seen[0] || d.slots[1].offset < d.slots[0].offset)) ? 1 : 0;
    order[1] = 1 - order[0];
    stop = 0;
    mispredict = 0;
    for (int i = 0; i < SLOTS; i++) begin
      int s = order[i];
      bit real_taken;
      if (stop || !seen[s]) continue;
      real_taken = truth_taken(b, s);
      truth_step(b, s, real_taken);
      f.exec[s] = 1;
      f.outcome[s] = real_taken;
      if (real_taken != f.predicted[s]) mispredict = 1;
      if (real_taken || mispredict) begin
        stop = 1;
        f.end_offset = d.slots[s].offset;
        f.end_taken = real_taken;
      end
    end
    f.truth_after = truth;
    flights.push_back(f);

    bp_loop_live_s2 = 1;
    bp_loop_ftq_idx_s2 = clw_ftq_idx_t'(idx);
    bp_loop_taken_s2 = f.predicted;

    if (mispredict || $urandom_range(0, 59) == 0) begin
      int pick = mispredict ? flights.size() - 1 : $urandom_range(0, flights.size() - 1);
      restart_now = 1;
      restart_committed = 0;
      restart_dropped = !mispredict && $urandom_range(0, 2) == 0;
      restart_idx = flights[pick].idx;
      restart_end = flights[pick].end_offset;
      restart_taken = flights[pick].end_taken;
      if (restart_dropped) begin
        // A dropped block replays none of its slots, and its end fields
        // are driven as they are and must be ignored
        restored = checkpoint_of(flights[pick]);
        truth = (pick > 0) ? flights[pick-1].truth_after : truth_updated;
        while (flights.size() > pick) void'(flights.pop_back());
        next_idx = restart_idx;
      end else begin
        restored = rebuild(flights[pick], restart_end, restart_taken);
        truth = flights[pick].truth_after;
        while (flights.size() > pick + 1) void'(flights.pop_back());
        next_idx = (restart_idx + 1) % FTQ_ENTRIES;
      end
    end else if ($urandom_range(0, 199) == 0) begin
      restart_now = 1;
      restart_committed = 1;
      restart_dropped = 0;
      truth = truth_updated;
      flights.delete();
    end
  endtask

  task automatic update_oldest();
    flight_t f = flights.pop_front();
    block_desc_t d = blocks[f.desc];
    int changed;
    ftq_bp_update = '0;
    ftq_bp_update.start_pc = d.pc;
    ftq_bp_update.btb_hit = d.btb_hit;
    ftq_bp_update.slots = d.slots;
    for (int s = 0; s < SLOTS; s++) ftq_bp_update.slots[s].taken = f.predicted[s];
    ftq_bp_update.slot_exec = f.exec;
    ftq_bp_update.slot_taken = f.outcome;
    ftq_bp_update.end_offset = f.end_offset;
    ftq_bp_update.end_taken = f.end_taken;
    bp_loop_update = 1;
    for (int s = 0; s < SLOTS; s++) begin
      if (tracked(d, s) && f.exec[s]) begin
        changed = train(d.pc, d.slots[s].offset, f.outcome[s], f.predicted[s]);
        if (changed >= 0) drop_entry(changed);
      end
    end
    truth_updated = f.truth_after;
    updates++;
  endtask

  initial begin
    int round;
    clear_inputs();
    make_blocks();
    for (int e = 0; e < ENTRIES; e++) table_ref[e] = '{default: 0};
    for (int k = 0; k < OVERLAY; k++) overlay_ref[k] = '{default: 0};
    truth = '{default: 0};
    truth_updated = truth;
    // Reset is released between clock edges, as a synchronizer's output
    // would be, so the first edge sees the reset values.
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    stage1 = -1;
    stage2 = -1;
    next_idx = 0;
    restart_now = 0;
    restore_next = 0;

    for (round = 0; round < ROUNDS; round++) begin
      int burst;
      burst = $urandom_range(4, 30);

      // A few loops change their trip count now and then
      if (round % 100 == 99) begin
        int b;
        b = $urandom_range(0, BLOCKS - 1);
        if (b != LONG_BLOCK) blocks[b].trip[0] = $urandom_range(0, 14);
      end

      // PREDICTION BURST
      for (int cycle = 0; cycle < burst + 2; cycle++) begin
        @(negedge clk);
        check_overlay("prediction");
        clear_inputs();

        if (restart_now) begin
          drive_restart();
          stage1 = -1;
          stage2 = -1;
          continue;
        end
        if (restore_next) begin
          overlay_ref  = restored;
          restore_next = 0;
        end

        if (stage2 >= 0) predict_s2(stage2, stage2_idx);
        if (restart_now) begin
          stage1 = -1;
          stage2 = -1;
          continue;
        end

        stage2 = stage1;
        stage2_idx = stage1_idx;
        if (stage1 >= 0) begin
          bp_loop_valid_s1 = 1;
          btb_bp_hit_s1 = blocks[stage1].btb_hit;
          btb_bp_slots_s1 = blocks[stage1].slots;
        end

        stage1 = -1;
        if (cycle < burst && flights.size() < MAX_IN_FLIGHT && $urandom_range(0, 9) < 8) begin
          // Block 15 often follows block 13 while its loop is in the overlay
          if (last_issued == 13 && $urandom_range(0, 1) == 0) stage1 = 15;
          else stage1 = $urandom_range(0, 4) == 0 ? LONG_BLOCK : $urandom_range(0, BLOCKS - 1);
          last_issued = stage1;
          stage1_idx = next_idx;
          next_idx = (next_idx + 1) % FTQ_ENTRIES;
          bp_loop_valid_s0 = 1;
          bp_loop_pc_s0 = blocks[stage1].pc;
        end
      end

      // Drain a restart decided in the last cycle
      while (restart_now || restore_next) begin
        @(negedge clk);
        check_overlay("drain");
        clear_inputs();
        if (restart_now) begin
          drive_restart();
        end else begin
          overlay_ref  = restored;
          restore_next = 0;
        end
      end
      stage1 = -1;
      stage2 = -1;

      // UPDATES, OLDEST FIRST, SOME LEFT IN FLIGHT
      begin
        int keep;
        keep = $urandom_range(0, 12);
        while (flights.size() > keep) begin
          @(negedge clk);
          check_overlay("update");
          clear_inputs();
          if ($urandom_range(0, 3) != 0) update_oldest();
        end
      end
    end

    @(negedge clk);
    check_overlay("end");
    clear_inputs();

    $display(
        "predictions checked %0d, confident %0d, restarts %0d (%0d from committed, %0d dropped), updates %0d",
        checked_predictions, confident_predictions, restarts, committed_restarts, dropped_restarts,
        updates);
    $display(
        "allocations %0d, allocations without a victim %0d, iteration overflows %0d, overlay checks %0d",
        allocations, no_victim, overflows, overlay_checks);
    $display("exact bits cleared by a block that covered its branch unseen %0d", unseen_clears);
    if (checked_predictions < 1000 || confident_predictions < 500 || allocations < 15 || no_victim < 5
        || overflows < 1 || committed_restarts < 5 || dropped_restarts < 5 || unseen_clears < 20) begin
      $display("ERROR: the run did not reach every case");
      errors++;
    end
    if (errors != 0) begin
      $display("FAIL tb_loop: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS tb_loop");
    $finish;
  end

endmodule
