// Loop predictor testbench against a reference of the prediction notes.
module tb_loop;
  import clw_pkg::*;

  localparam int BLOCKS = 16;
  localparam int SLOTS = 2;
  localparam int OVERLAY = 4;
  localparam int ENTRIES = 64;
  localparam int COUNT_MAX = 1023;
  localparam int ROUNDS = 2000;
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
    bit younger;  // second block of its s2 pair, beside an older one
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
  logic [1:0] bp_loop_valid_s0;
  clw_pc_t [1:0] bp_loop_pc_s0;
  logic [1:0] bp_loop_valid_s1;
  logic [1:0] btb_bp_hit_s1;
  clw_slot_t [1:0][SLOTS-1:0] btb_bp_slots_s1;
  clw_loop_pred_t [1:0][SLOTS-1:0] loop_bp_pred_s2;
  clw_assumed_end_t bp_loop_assumed_s2;
  logic [1:0] bp_loop_live_s2;
  clw_ftq_idx_t [1:0] bp_loop_ftq_idx_s2;
  logic [1:0][SLOTS-1:0] bp_loop_taken_s2;
  clw_block_count_t bp_loop_update;
  clw_bp_update_t [1:0] ftq_bp_update;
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
      .bp_loop_assumed_s2       (bp_loop_assumed_s2),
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
  int stage1[2];  // blocks in s0 this cycle by pair index, -1 for none
  int stage2[2];  // blocks in s1 this cycle
  int stage1_idx[2];
  int stage2_idx[2];
  int next_idx;
  int last_issued;
  int single_block;  // the block of a single-block loop burst, or -1
  bit restart_now;
  bit restart_committed;
  int restart_idx;
  clw_offset_t restart_end;
  bit restart_taken;
  bit restart_dropped;
  bit restore_next;
  bit override_now;
  ref_overlay_t restored;

  int pairs;
  int younger_checked;
  int older_overrides;
  int direction_overrides;
  int kept_on_btb_miss;
  int exits_older;
  int exits_younger;
  int younger_restarts;
  int update_pairs;
  int update_pairs_one_set;
  int update_pairs_one_block;

  task automatic clear_inputs();
    bp_loop_valid_s0 = '0;
    bp_loop_pc_s0 = '0;
    bp_loop_valid_s1 = '0;
    btb_bp_hit_s1 = '0;
    btb_bp_slots_s1 = '0;
    bp_loop_assumed_s2 = '0;
    bp_loop_live_s2 = '0;
    bp_loop_ftq_idx_s2 = '0;
    bp_loop_taken_s2 = '0;
    bp_loop_update = '0;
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

  // One block applied to the overlay with the given taken slots
  function automatic void block_step(ref ref_overlay_t overlay, input flight_t f,
                                     input bit [SLOTS-1:0] taken);
    block_desc_t d = blocks[f.desc];
    int last = 16;
    int counted[$];
    for (int t = 0; t < SLOTS; t++) begin
      if (taken[t] && int'(d.slots[t].offset) < last) last = int'(d.slots[t].offset);
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (f.hit[s] && int'(d.slots[s].offset) <= last) begin
        advance(overlay, f.entry[s], table_ref[f.entry[s]].tag, table_ref[f.entry[s]].iteration,
                taken[s]);
        counted.push_back(f.entry[s]);
      end
    end
    unseen(overlay, d.pc, last, counted);
  endfunction

  function automatic bit [SLOTS-1:0] seen_of(block_desc_t d);
    bit [SLOTS-1:0] seen;
    for (int s = 0; s < SLOTS; s++) begin
      seen[s] = d.btb_hit && d.slots[s].valid && d.slots[s].offset >= {1'b0, d.pc[4:1]};
    end
    return seen;
  endfunction

  // Checks the s2 predictions of the block at pair index i against the
  // overlay it reads, and picks its final directions.
  task automatic check_block(ref flight_t f, input int i, input ref_overlay_t overlay,
                             input bit single);
    block_desc_t d = blocks[f.desc];
    bit [SLOTS-1:0] seen = seen_of(d);
    bit [SLOTS-1:0] final_taken;
    f.hit = '0;
    f.exec = '0;
    f.outcome = '0;
    f.end_offset = 5'd15;
    f.end_taken = 0;
    for (int s = 0; s < SLOTS; s++) begin
      bit want_confident = 0;
      bit want_taken;
      int base;
      f.entry[s] = tracked(d, s) ? find_entry(d.pc, d.slots[s].offset) : -1;
      f.hit[s]   = f.entry[s] >= 0;
      if (f.hit[s]) begin
        ref_entry_t e = table_ref[f.entry[s]];
        base = e.iteration;
        for (int k = 0; k < OVERLAY; k++) begin
          if (overlay[k].valid && overlay[k].entry == f.entry[s]) base = overlay[k].iteration;
        end
        want_confident = e.confidence == 3;
        want_taken = base != e.trip;
        checked_predictions++;
        if (i == 1) younger_checked++;
        if (single && want_confident && !want_taken) begin
          if (i == 0) exits_older++;
          else exits_younger++;
        end
        if (loop_bp_pred_s2[i][s].taken != want_taken) begin
          errors++;
          if (errors < 10)
            $display(
                "ERROR %0t: block %0d index %0d slot %0d direction %0d, expected %0d",
                $time,
                f.desc,
                i,
                s,
                loop_bp_pred_s2[i][s].taken,
                want_taken
            );
        end
      end
      if (loop_bp_pred_s2[i][s].confident != want_confident) begin
        errors++;
        if (errors < 10)
          $display(
              "ERROR %0t: block %0d index %0d slot %0d confident %0d, expected %0d",
              $time,
              f.desc,
              i,
              s,
              loop_bp_pred_s2[i][s].confident,
              want_confident
          );
      end
      if (want_confident) confident_predictions++;
      if (d.slots[s].kind != CTI_COND) final_taken[s] = 1;
      else if (want_confident) final_taken[s] = want_taken;
      else if (f.desc == LONG_BLOCK && s == 0) final_taken[s] = 1;
      else if ($urandom_range(0, 9) < 8) final_taken[s] = truth_taken(f.desc, s);
      else final_taken[s] = $urandom_range(0, 1);
      f.predicted[s] = seen[s] && final_taken[s];
    end
  endtask

  // Walks the truth in offset order and finds where it leaves the predicted
  // path. Returns whether it does.
  function automatic bit walk(ref flight_t f);
    block_desc_t d = blocks[f.desc];
    bit [SLOTS-1:0] seen = seen_of(d);
    int order[SLOTS];
    bit stop = 0;
    bit mispredict = 0;
    order[0] = (seen[1] && (!seen[0] || d.slots[1].offset < d.slots[0].offset)) ? 1 : 0;
    order[1] = 1 - order[0];
    for (int i = 0; i < SLOTS; i++) begin
      int s = order[i];
      bit real_taken;
      if (stop || !seen[s]) continue;
      real_taken = truth_taken(f.desc, s);
      truth_step(f.desc, s, real_taken);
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
    return mispredict;
  endfunction

  // The two blocks in s2: the older reads the overlay, the younger reads it
  // after the older's assumed end, and one write takes both steps unless the
  // older's final end differs from its assumption.
  task automatic predict_pair();
    flight_t older;
    flight_t younger;
    bit [1:0] present;
    bit single;
    bit mispredict_older;
    bit mispredict_younger;
    bit override;
    bit final_taken;
    int final_end;
    bit assumed_taken;
    int assumed_end;
    bit [SLOTS-1:0] seen;
    bit [SLOTS-1:0] assumed_slots;
    ref_overlay_t assumed_overlay;
    int older_place;

    present[0] = stage2[0] >= 0;
    present[1] = stage2[1] >= 0;
    single = present == 2'b11 && stage2[0] == stage2[1];
    if (present == 2'b11) pairs++;
    mispredict_older = 0;
    mispredict_younger = 0;
    override = 0;
    older_place = -1;
    assumed_overlay = overlay_ref;

    if (present[0]) begin
      block_desc_t d = blocks[stage2[0]];
      older.idx = stage2_idx[0];
      older.desc = stage2[0];
      older.younger = 0;
      older.prior = overlay_ref;
      check_block(older, 0, overlay_ref, single);
      seen = seen_of(d);

      final_taken = 0;
      final_end = 15;
      for (int s = 0; s < SLOTS; s++) begin
        if (older.predicted[s] && (!final_taken || int'(d.slots[s].offset) < final_end)) begin
          final_taken = 1;
          final_end   = int'(d.slots[s].offset);
        end
      end

      // The assumption is mostly the final end. A micro-BTB block that the
      // BTB misses stands, and otherwise a different end overrides.
      assumed_taken = final_taken;
      assumed_end   = final_end;
      if (!d.btb_hit) begin
        if ($urandom_range(0, 1) == 0) begin
          assumed_taken = 1;
          assumed_end   = $urandom_range(0, 15);
          kept_on_btb_miss++;
        end
      end else if (present[1] && $urandom_range(0, 5) == 0) begin
        int pick = $urandom_range(0, SLOTS - 1);
        if (!final_taken || $urandom_range(0, 1) == 0) begin
          assumed_taken = !final_taken;
        end
        if (assumed_taken) begin
          assumed_end = seen[pick] ? int'(d.slots[pick].offset) : $urandom_range(0, 15);
        end else begin
          assumed_end = 15;
        end
      end
      if (d.btb_hit) begin
        override = assumed_taken != final_taken || (final_taken && assumed_end != final_end);
      end
      if (override) begin
        older_overrides++;
        if (assumed_taken != final_taken) direction_overrides++;
      end

      for (int s = 0; s < SLOTS; s++) begin
        assumed_slots[s] = assumed_taken && seen[s] && int'(d.slots[s].offset) == assumed_end;
      end
      block_step(assumed_overlay, older, assumed_slots);

      bp_loop_assumed_s2.valid = 1;
      bp_loop_assumed_s2.taken = assumed_taken;
      bp_loop_assumed_s2.end_offset = clw_offset_t'(assumed_end);
      bp_loop_assumed_s2.kind = assumed_taken ? CTI_COND : CTI_NONE;
      bp_loop_live_s2[0] = 1;
      bp_loop_ftq_idx_s2[0] = clw_ftq_idx_t'(older.idx);
      bp_loop_taken_s2[0] = older.predicted;

      mispredict_older = walk(older);
      block_step(overlay_ref, older, older.predicted);
      flights.push_back(older);
      older_place = flights.size() - 1;
    end

    // The younger block's predictions follow the assumption just driven.
    #1;
    if (present[1]) begin
      younger.idx = stage2_idx[1];
      younger.desc = stage2[1];
      younger.younger = present[0];
      check_block(younger, 1, assumed_overlay, single);
      if (!override) begin
        younger.prior = assumed_overlay;
        overlay_ref   = assumed_overlay;
        block_step(overlay_ref, younger, younger.predicted);
        bp_loop_live_s2[1] = 1;
        bp_loop_ftq_idx_s2[1] = clw_ftq_idx_t'(younger.idx);
        bp_loop_taken_s2[1] = younger.predicted;
        mispredict_younger = walk(younger);
        flights.push_back(younger);
      end
    end

    // An override drops the younger block and every block behind it.
    if (override) begin
      override_now = 1;
      next_idx = (older.idx + 1) % FTQ_ENTRIES;
    end

    if (mispredict_older || mispredict_younger || $urandom_range(0, 59) == 0) begin
      int pick;
      if (mispredict_older) pick = older_place;
      else if (mispredict_younger) pick = flights.size() - 1;
      else pick = $urandom_range(0, flights.size() - 1);
      restart_now = 1;
      restart_committed = 0;
      restart_dropped = !(mispredict_older || mispredict_younger) && $urandom_range(0, 2) == 0;
      restart_idx = flights[pick].idx;
      restart_end = flights[pick].end_offset;
      restart_taken = flights[pick].end_taken;
      if (flights[pick].younger) younger_restarts++;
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

  // The oldest blocks in flight, up to two a cycle, the second trained on
  // the table as the first leaves it. Both records are offered, as the FTQ
  // offers them, also when fewer are taken.
  task automatic update_oldest(int count);
    for (int i = 0; i < 2 && i < flights.size(); i++) begin
      flight_t f = flights[i];
      block_desc_t d = blocks[f.desc];
      ftq_bp_update[i] = '0;
      ftq_bp_update[i].start_pc = d.pc;
      ftq_bp_update[i].btb_hit = d.btb_hit;
      ftq_bp_update[i].slots = d.slots;
      for (int s = 0; s < SLOTS; s++) ftq_bp_update[i].slots[s].taken = f.predicted[s];
      ftq_bp_update[i].slot_exec  = f.exec;
      ftq_bp_update[i].slot_taken = f.outcome;
    end
    for (int i = 0; i < count; i++) begin
      flight_t f = flights.pop_front();
      block_desc_t d = blocks[f.desc];
      int changed;
      ftq_bp_update[i] = '0;
      ftq_bp_update[i].start_pc = d.pc;
      ftq_bp_update[i].btb_hit = d.btb_hit;
      ftq_bp_update[i].slots = d.slots;
      for (int s = 0; s < SLOTS; s++) ftq_bp_update[i].slots[s].taken = f.predicted[s];
      ftq_bp_update[i].slot_exec  = f.exec;
      ftq_bp_update[i].slot_taken = f.outcome;
      ftq_bp_update[i].end_offset = f.end_offset;
      ftq_bp_update[i].end_taken  = f.end_taken;
      for (int s = 0; s < SLOTS; s++) begin
        if (tracked(d, s) && f.exec[s]) begin
          changed = train(d.pc, d.slots[s].offset, f.outcome[s], f.predicted[s]);
          if (changed >= 0) drop_entry(changed);
        end
      end
      truth_updated = f.truth_after;
      updates++;
    end
    bp_loop_update = clw_block_count_t'(count);
    if (count == 2) begin
      update_pairs++;
      if (ftq_bp_update[0].start_pc[8:5] == ftq_bp_update[1].start_pc[8:5]) update_pairs_one_set++;
      if (ftq_bp_update[0].start_pc == ftq_bp_update[1].start_pc) update_pairs_one_block++;
    end
  endtask

  // A block with a counted loop in slot 0, for a single-block loop burst
  function automatic int loop_block();
    int b = $urandom_range(0, BLOCKS - 1);
    if (b == LONG_BLOCK || b == 15 || !blocks[b].btb_hit || blocks[b].slots[0].kind != CTI_COND
        || blocks[b].trip[0] < 2)
      return -1;
    return b;
  endfunction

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
    stage1 = '{-1, -1};
    stage2 = '{-1, -1};
    next_idx = 0;
    restart_now = 0;
    restore_next = 0;
    override_now = 0;

    for (round = 0; round < ROUNDS; round++) begin
      int burst;
      burst = $urandom_range(4, 30);
      single_block = ($urandom_range(0, 2) == 0) ? loop_block() : -1;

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
          stage1 = '{-1, -1};
          stage2 = '{-1, -1};
          continue;
        end
        if (restore_next) begin
          overlay_ref  = restored;
          restore_next = 0;
        end

        if (stage2[0] >= 0 || stage2[1] >= 0) predict_pair();
        if (restart_now || override_now) begin
          override_now = 0;
          stage1 = '{-1, -1};
          stage2 = '{-1, -1};
          continue;
        end

        stage2 = stage1;
        stage2_idx = stage1_idx;
        for (int i = 0; i < 2; i++) begin
          if (stage1[i] >= 0) begin
            bp_loop_valid_s1[i] = 1;
            btb_bp_hit_s1[i] = blocks[stage1[i]].btb_hit;
            btb_bp_slots_s1[i] = blocks[stage1[i]].slots;
          end
        end

        // One block goes at either index, and two go as a pair
        stage1 = '{-1, -1};
        if (cycle < burst && flights.size() < MAX_IN_FLIGHT && $urandom_range(0, 9) < 8) begin
          int count;
          int first;
          count = $urandom_range(0, 3) == 0 ? 1 : 2;
          first = count == 2 ? 0 : $urandom_range(0, 1);
          for (int i = first; i < first + count; i++) begin
            int b;
            // Block 15 often follows block 13 while its loop is in the overlay
            if (single_block >= 0) b = single_block;
            else if (last_issued == 13 && $urandom_range(0, 1) == 0) b = 15;
            else b = $urandom_range(0, 4) == 0 ? LONG_BLOCK : $urandom_range(0, BLOCKS - 1);
            last_issued = b;
            stage1[i] = b;
            stage1_idx[i] = next_idx;
            next_idx = (next_idx + 1) % FTQ_ENTRIES;
            bp_loop_valid_s0[i] = 1;
            bp_loop_pc_s0[i] = blocks[b].pc;
          end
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
      stage1 = '{-1, -1};
      stage2 = '{-1, -1};

      // UPDATES, OLDEST FIRST, SOME LEFT IN FLIGHT
      begin
        int keep;
        keep = $urandom_range(0, 12);
        while (flights.size() > keep) begin
          int count;
          @(negedge clk);
          check_overlay("update");
          clear_inputs();
          count = $urandom_range(0, 3) == 0 ? 0 : $urandom_range(1, 2);
          if (count > flights.size() - keep) count = flights.size() - keep;
          update_oldest(count);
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
    $display(
        "pairs in s2 %0d, younger slots checked %0d, older overrides %0d (%0d of direction), kept on a BTB miss %0d",
        pairs, younger_checked, older_overrides, direction_overrides, kept_on_btb_miss);
    $display(
        "single-block loop exits in the older block %0d and in the younger %0d, restarts at a younger block %0d",
        exits_older, exits_younger, younger_restarts);
    $display("update pairs %0d, in one set %0d, of one block %0d", update_pairs,
             update_pairs_one_set, update_pairs_one_block);
    if (checked_predictions < 1000 || confident_predictions < 500 || allocations < 15 || no_victim < 5
        || overflows < 1 || committed_restarts < 5 || dropped_restarts < 5 || unseen_clears < 20
        || pairs < 1000 || younger_checked < 1000 || older_overrides < 50
        || direction_overrides < 20 || kept_on_btb_miss < 20 || exits_older < 20
        || exits_younger < 20 || younger_restarts < 50 || update_pairs < 1000
        || update_pairs_one_set < 200 || update_pairs_one_block < 50) begin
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
