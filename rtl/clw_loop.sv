// Loop predictor with a trained table and a checkpointed overlay of loops in flight.
module clw_loop
  import clw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // LOOKUP
    input  logic                           bp_loop_valid_s0,  // s0 block moves to s1
    input  clw_pc_t                        bp_loop_pc_s0,
    input  logic                           bp_loop_valid_s1,  // s1 block moves to s2
    input  logic                           btb_bp_hit_s1,
    input  clw_slot_t      [BTB_SLOTS-1:0] btb_bp_slots_s1,
    output clw_loop_pred_t [BTB_SLOTS-1:0] loop_bp_pred_s2,

    // FINAL PREDICTION
    input logic bp_loop_live_s2,
    input clw_ftq_idx_t bp_loop_ftq_idx_s2,
    input logic [BTB_SLOTS-1:0] bp_loop_taken_s2,  // slot seen and finally predicted taken

    // TRAINING
    input logic           bp_loop_update,
    // Only the start PC, the slots and their outcomes are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input clw_bp_update_t ftq_bp_update,
    /* verilator lint_on UNUSEDSIGNAL */

    // RECOVERY
    input logic         bp_loop_restart,
    input logic         bp_loop_restart_committed,  // no checkpoint, empty the overlay
    input clw_ftq_idx_t bp_loop_restart_idx,
    input clw_offset_t  bp_loop_restart_end,
    input logic         bp_loop_restart_taken,
    input logic         bp_loop_restart_dropped     // the block is dropped, replay none of it
);

  localparam int unsigned SET_WIDTH = $clog2(LOOP_SETS);
  localparam int unsigned WAY_WIDTH = $clog2(LOOP_WAYS);
  localparam int unsigned ENTRY_WIDTH = $clog2(LOOP_ENTRIES);
  localparam int unsigned OFFSET_WIDTH = $bits(clw_offset_t);
  localparam logic [1:0] CONFIDENT = 2'd3;
  localparam logic [2:0] AGE_MAX = 3'd7;

  typedef logic [SET_WIDTH-1:0] set_t;
  typedef logic [WAY_WIDTH-1:0] way_t;
  typedef logic [ENTRY_WIDTH-1:0] entry_idx_t;
  typedef logic [LOOP_HASH_WIDTH-1:0] hash_t;
  typedef logic [LOOP_TAG_WIDTH-1:0] tag_t;
  typedef logic [LOOP_COUNT_WIDTH-1:0] count_t;

  localparam count_t COUNT_MAX = '1;

  typedef struct packed {
    logic valid;
    tag_t tag;
    count_t trip;
    count_t iteration;
    logic [1:0] confidence;
    logic [2:0] age;
  } entry_t;

  typedef entry_t [LOOP_WAYS-1:0] set_entries_t;

  typedef struct packed {
    logic valid;
    logic exact;  // an exit was counted since the slot entered
    entry_idx_t entry;
    tag_t tag;
    count_t iteration;
  } overlay_slot_t;

  typedef overlay_slot_t [LOOP_OVERLAY_SLOTS-1:0] overlay_t;  // slot 0 newest

  typedef struct packed {
    logic hit;
    way_t way;
    clw_offset_t offset;
  } block_slot_t;

  typedef struct packed {
    overlay_t overlay;  // as it stood before the block
    set_t set;
    hash_t hash;
    logic [3:0] first;  // start offset of the block
    block_slot_t [BTB_SLOTS-1:0] slots;
  } ckpt_t;

  typedef struct packed {
    logic match;
    clw_offset_t offset;
    count_t trip;
    count_t iteration;
    logic [1:0] confidence;
  } way_read_t;

  typedef struct packed {
    logic hit;
    way_t way;
    clw_offset_t offset;
    count_t trip;
    count_t iteration;
    logic [1:0] confidence;
  } slot_read_t;

  // KEYS
  // The hashes take the whole PC and use some bits.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic set_t set_of(clw_pc_t pc);
    return pc[8:5];
  endfunction

  function automatic hash_t hash_of(clw_pc_t pc);
    return pc[20:9] ^ pc[32:21];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic count_t step(count_t iteration, logic taken);
    if (!taken) return '0;
    if (iteration == COUNT_MAX) return iteration;
    return iteration + count_t'(1);
  endfunction

  // One branch applied to the overlay. The slot that names the entry, or
  // else the first free slot, or else the oldest, leaves its place and the
  // result enters at the front.
  function automatic overlay_t advance(overlay_t overlay, entry_idx_t entry, tag_t tag,
                                       count_t trained, logic taken);
    overlay_t result;
    logic found;
    int unsigned place;
    overlay_slot_t front;

    found = 1'b0;
    place = LOOP_OVERLAY_SLOTS - 1;
    for (int k = LOOP_OVERLAY_SLOTS - 1; k >= 0; k--) begin
      if (!overlay[k].valid) place = k;
    end
    for (int k = LOOP_OVERLAY_SLOTS - 1; k >= 0; k--) begin
      if (overlay[k].valid && overlay[k].entry == entry) begin
        found = 1'b1;
        place = k;
      end
    end

    front.valid = 1'b1;
    front.entry = entry;
    front.tag = tag;
    front.iteration = step(found ? overlay[place].iteration : trained, taken);
    front.exact = !taken || (found && overlay[place].exact);

    result = overlay;
    for (int k = 1; k < LOOP_OVERLAY_SLOTS; k++) begin
      if (k <= place) result[k] = overlay[k-1];
    end
    result[0] = front;
    return result;
  endfunction

  // A block that covers the offset of a slot's branch in its own window
  // without applying a hit to it may have run the branch outside a BTB slot.
  // The slot then stops being exact, because the model counts that run.
  function automatic overlay_t unseen(overlay_t overlay, set_t set, hash_t hash, logic [3:0] first,
                                      clw_offset_t last, logic [BTB_SLOTS-1:0] applied,
                                      entry_idx_t [BTB_SLOTS-1:0] applied_entry);
    overlay_t result;
    result = overlay;
    for (int k = 0; k < LOOP_OVERLAY_SLOTS; k++) begin
      clw_offset_t offset;
      logic counted;
      offset  = overlay[k].tag[LOOP_TAG_WIDTH-1-:OFFSET_WIDTH];
      counted = 1'b0;
      for (int s = 0; s < BTB_SLOTS; s++) begin
        if (applied[s] && applied_entry[s] == overlay[k].entry) counted = 1'b1;
      end
      if (overlay[k].entry[ENTRY_WIDTH-1-:SET_WIDTH] == set
          && overlay[k].tag[LOOP_HASH_WIDTH-1:0] == hash && offset >= {1'b0, first}
          && offset <= last && !counted) begin
        result[k].exact = 1'b0;
      end
    end
    return result;
  endfunction

  // One retired branch applied to the ways of its set
  function automatic set_entries_t train(set_entries_t ways, tag_t tag, logic taken,
                                         logic predicted);
    set_entries_t result;
    logic hit;
    way_t hit_way;
    logic victim_found;
    way_t victim;

    result = ways;
    hit = 1'b0;
    hit_way = '0;
    for (int w = LOOP_WAYS - 1; w >= 0; w--) begin
      if (ways[w].valid && ways[w].tag == tag) begin
        hit = 1'b1;
        hit_way = way_t'(w);
      end
    end

    victim_found = 1'b0;
    victim = '0;
    for (int w = LOOP_WAYS - 1; w >= 0; w--) begin
      if (ways[w].valid && ways[w].age == '0) begin
        victim_found = 1'b1;
        victim = way_t'(w);
      end
    end
    for (int w = LOOP_WAYS - 1; w >= 0; w--) begin
      if (!ways[w].valid) begin
        victim_found = 1'b1;
        victim = way_t'(w);
      end
    end

    if (hit && taken) begin
      if (ways[hit_way].iteration == COUNT_MAX) result[hit_way].valid = 1'b0;
      else result[hit_way].iteration = ways[hit_way].iteration + count_t'(1);
    end else if (hit) begin
      if (ways[hit_way].iteration == ways[hit_way].trip && ways[hit_way].trip != '0) begin
        if (ways[hit_way].confidence != CONFIDENT) begin
          result[hit_way].confidence = ways[hit_way].confidence + 2'd1;
        end
        result[hit_way].age = AGE_MAX;
      end else begin
        result[hit_way].trip = ways[hit_way].iteration;
        result[hit_way].confidence = '0;
      end
      result[hit_way].iteration = '0;
    end else if (!taken && predicted && victim_found) begin
      result[victim] = '{
          valid: 1'b1,
          tag: tag,
          trip: '0,
          iteration: '0,
          confidence: '0,
          age: AGE_MAX
      };
    end else if (!taken && predicted) begin
      for (int w = 0; w < LOOP_WAYS; w++) result[w].age = ways[w].age - 3'd1;
    end
    return result;
  endfunction

  // TRAINED TABLE
  entry_t [LOOP_ENTRIES-1:0] table_q;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic holds(entry_t entry, tag_t tag);
    return entry.valid && entry.tag == tag;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // S0 READ
  set_t set_s0;
  hash_t hash_s0;
  way_read_t [LOOP_WAYS-1:0] way_s0;

  assign set_s0  = set_of(bp_loop_pc_s0);
  assign hash_s0 = hash_of(bp_loop_pc_s0);

  always_comb begin
    for (int w = 0; w < LOOP_WAYS; w++) begin
      entry_idx_t entry;
      entry = {set_s0, way_t'(w)};
      way_s0[w].match = table_q[entry].valid && table_q[entry].tag[LOOP_HASH_WIDTH-1:0] == hash_s0;
      way_s0[w].offset = table_q[entry].tag[LOOP_TAG_WIDTH-1-:OFFSET_WIDTH];
      way_s0[w].trip = table_q[entry].trip;
      way_s0[w].iteration = table_q[entry].iteration;
      way_s0[w].confidence = table_q[entry].confidence;
    end
  end

  // S1 TAG COMPARE
  set_t set_s1;
  hash_t hash_s1;
  logic [3:0] first_s1;
  way_read_t [LOOP_WAYS-1:0] way_s1;
  slot_read_t [BTB_SLOTS-1:0] slot_s1;

  always_ff @(posedge clk) begin
    if (bp_loop_valid_s0) begin
      set_s1   <= set_s0;
      hash_s1  <= hash_s0;
      first_s1 <= bp_loop_pc_s0[4:1];
      way_s1   <= way_s0;
    end
  end

  always_comb begin
    for (int s = 0; s < BTB_SLOTS; s++) begin
      logic tracked;
      tracked = btb_bp_hit_s1 && btb_bp_slots_s1[s].valid && btb_bp_slots_s1[s].kind == CTI_COND
          && btb_bp_slots_s1[s].offset >= {1'b0, first_s1};
      slot_s1[s] = '0;
      slot_s1[s].offset = btb_bp_slots_s1[s].offset;
      for (int w = 0; w < LOOP_WAYS; w++) begin
        if (tracked && way_s1[w].match && way_s1[w].offset == btb_bp_slots_s1[s].offset) begin
          slot_s1[s].hit = 1'b1;
          slot_s1[s].way = way_t'(w);
          slot_s1[s].trip = way_s1[w].trip;
          slot_s1[s].iteration = way_s1[w].iteration;
          slot_s1[s].confidence = way_s1[w].confidence;
        end
      end
    end
  end

  // S2 PREDICTION
  set_t set_s2;
  hash_t hash_s2;
  logic [3:0] first_s2;
  slot_read_t [BTB_SLOTS-1:0] slot_s2;
  overlay_t overlay_q;
  entry_idx_t [BTB_SLOTS-1:0] entry_s2;
  tag_t [BTB_SLOTS-1:0] tag_s2;
  logic [BTB_SLOTS-1:0] current_s2;  // the entry still holds the branch

  always_ff @(posedge clk) begin
    if (bp_loop_valid_s1) begin
      set_s2   <= set_s1;
      hash_s2  <= hash_s1;
      first_s2 <= first_s1;
      slot_s2  <= slot_s1;
    end
  end

  always_comb begin
    for (int s = 0; s < BTB_SLOTS; s++) begin
      count_t base;
      entry_s2[s] = {set_s2, slot_s2[s].way};
      tag_s2[s] = {slot_s2[s].offset, hash_s2};
      current_s2[s] = holds(table_q[entry_s2[s]], tag_s2[s]);
      base = slot_s2[s].iteration;
      for (int k = 0; k < LOOP_OVERLAY_SLOTS; k++) begin
        if (overlay_q[k].valid && overlay_q[k].entry == entry_s2[s]) base = overlay_q[k].iteration;
      end
      loop_bp_pred_s2[s].confident = slot_s2[s].hit && slot_s2[s].confidence == CONFIDENT;
      loop_bp_pred_s2[s].taken = base != slot_s2[s].trip;
    end
  end

  // SPECULATIVE ADVANCE
  overlay_t overlay_s2;

  // A slot is on the predicted path when no slot before it is taken, and a
  // block with no taken slot covers a branch at offset 16 as well.
  logic [BTB_SLOTS-1:0] applied_s2;
  clw_offset_t last_s2;

  always_comb begin
    last_s2 = 5'd16;
    for (int t = 0; t < BTB_SLOTS; t++) begin
      if (bp_loop_taken_s2[t] && slot_s2[t].offset < last_s2) last_s2 = slot_s2[t].offset;
    end
    overlay_s2 = overlay_q;
    for (int s = 0; s < BTB_SLOTS; s++) begin
      applied_s2[s] = slot_s2[s].hit && current_s2[s] && slot_s2[s].offset <= last_s2;
      if (applied_s2[s]) begin
        overlay_s2 =
            advance(overlay_s2, entry_s2[s], tag_s2[s], slot_s2[s].iteration, bp_loop_taken_s2[s]);
      end
    end
    overlay_s2 = unseen(overlay_s2, set_s2, hash_s2, first_s2, last_s2, applied_s2, entry_s2);
  end

  // CHECKPOINTS
  ckpt_t ckpt_write;
  ckpt_t ckpt_read;

  always_comb begin
    ckpt_write.overlay = overlay_q;
    ckpt_write.set = set_s2;
    ckpt_write.hash = hash_s2;
    ckpt_write.first = first_s2;
    for (int s = 0; s < BTB_SLOTS; s++) begin
      ckpt_write.slots[s].hit = slot_s2[s].hit;
      ckpt_write.slots[s].way = slot_s2[s].way;
      ckpt_write.slots[s].offset = slot_s2[s].offset;
    end
  end

  clw_ram_1r1w #(
      .DEPTH(FTQ_ENTRIES),
      .WIDTH($bits(ckpt_t))
  ) u_ckpt_ram (
      .clk    (clk),
      .rd_en  (bp_loop_restart && !bp_loop_restart_committed),
      .rd_addr(bp_loop_restart_idx),
      .rd_data(ckpt_read),
      .wr_en  (bp_loop_live_s2),
      .wr_addr(bp_loop_ftq_idx_s2),
      .wr_data(ckpt_write)
  );

  // RESTORE
  // The checkpoint is read in the restart cycle and applied in the next one,
  // which is still two cycles before the first block of the new path reaches
  // s2.
  logic restore_q;
  clw_offset_t restore_end_q;
  logic restore_taken_q;
  logic restore_dropped_q;
  overlay_t overlay_restored;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restore_q <= 1'b0;
    end else begin
      restore_q <= bp_loop_restart && !bp_loop_restart_committed;
    end
  end

  always_ff @(posedge clk) begin
    if (bp_loop_restart) begin
      restore_end_q <= bp_loop_restart_end;
      restore_taken_q <= bp_loop_restart_taken;
      restore_dropped_q <= bp_loop_restart_dropped;
    end
  end

  // An end at 15 that is not taken also covers a branch at offset 16.
  logic [BTB_SLOTS-1:0] applied_restore;
  entry_idx_t [BTB_SLOTS-1:0] entry_restore;
  clw_offset_t last_restore;

  assign last_restore = (!restore_taken_q && restore_end_q == 5'd15) ? 5'd16 : restore_end_q;

  always_comb begin
    overlay_restored = ckpt_read.overlay;
    for (int k = 0; k < LOOP_OVERLAY_SLOTS; k++) begin
      if (!holds(table_q[ckpt_read.overlay[k].entry], ckpt_read.overlay[k].tag)) begin
        overlay_restored[k].valid = 1'b0;
      end
    end
    for (int s = 0; s < BTB_SLOTS; s++) begin
      tag_t tag;
      entry_restore[s] = {ckpt_read.set, ckpt_read.slots[s].way};
      tag = {ckpt_read.slots[s].offset, ckpt_read.hash};
      applied_restore[s] = !restore_dropped_q && ckpt_read.slots[s].hit &&
          holds(table_q[entry_restore[s]], tag) && ckpt_read.slots[s].offset <= last_restore;
      if (applied_restore[s]) begin
        overlay_restored = advance(
          overlay_restored,
          entry_restore[s],
          tag,
          table_q[entry_restore[s]].iteration,
          restore_taken_q && ckpt_read.slots[s].offset == restore_end_q
        );
      end
    end
    if (!restore_dropped_q) begin
      overlay_restored = unseen(
        overlay_restored,
        ckpt_read.set,
        ckpt_read.hash,
        ckpt_read.first,
        last_restore,
        applied_restore,
        entry_restore
      );
    end
  end

  // TRAINING
  set_t set_u;
  hash_t hash_u;
  set_entries_t ways_u;
  set_entries_t ways_trained;
  logic [LOOP_WAYS-1:0] replaced;  // entry valid or tag changed

  assign set_u  = set_of(ftq_bp_update.start_pc);
  assign hash_u = hash_of(ftq_bp_update.start_pc);

  always_comb begin
    for (int w = 0; w < LOOP_WAYS; w++) ways_u[w] = table_q[{set_u, way_t'(w)}];
    ways_trained = ways_u;
    for (int s = 0; s < BTB_SLOTS; s++) begin
      if (ftq_bp_update.btb_hit && ftq_bp_update.slots[s].valid
          && ftq_bp_update.slots[s].kind == CTI_COND && ftq_bp_update.slot_exec[s]
          && ftq_bp_update.slots[s].offset >= {1'b0, ftq_bp_update.start_pc[4:1]}) begin
        ways_trained = train(
          ways_trained,
          {
            ftq_bp_update.slots[s].offset, hash_u
          },
          ftq_bp_update.slot_taken[s],
          ftq_bp_update.slots[s].taken
        );
      end
    end
    for (int w = 0; w < LOOP_WAYS; w++) begin
      replaced[w] = bp_loop_update && (ways_u[w].valid != ways_trained[w].valid
          || (ways_trained[w].valid && ways_u[w].tag != ways_trained[w].tag));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_q <= '0;
    end else if (bp_loop_update) begin
      for (int w = 0; w < LOOP_WAYS; w++) table_q[{set_u, way_t'(w)}] <= ways_trained[w];
    end
  end

  // OVERLAY
  overlay_t overlay_next;

  always_comb begin
    if (bp_loop_restart && bp_loop_restart_committed) overlay_next = '0;
    else if (bp_loop_restart) overlay_next = overlay_q;
    else if (restore_q) overlay_next = overlay_restored;
    else if (bp_loop_live_s2) overlay_next = overlay_s2;
    else overlay_next = overlay_q;

    for (int k = 0; k < LOOP_OVERLAY_SLOTS; k++) begin
      for (int w = 0; w < LOOP_WAYS; w++) begin
        if (replaced[w] && overlay_next[k].entry == {set_u, way_t'(w)}) begin
          overlay_next[k].valid = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) overlay_q <= '0;
    else overlay_q <= overlay_next;
  end

  // OBSERVATION POINTS
  // Read only by the checker and the harness.
  /* verilator lint_off UNUSEDSIGNAL */
  overlay_t loop_obs_overlay;
  /* verilator lint_on UNUSEDSIGNAL */

  assign loop_obs_overlay = overlay_q;

endmodule
