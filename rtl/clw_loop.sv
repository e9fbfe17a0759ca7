// Loop predictor with a trained table and a checkpointed overlay of loops in flight.
module clw_loop
  import clw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // LOOKUP
    input logic [BLOCKS_PER_CYCLE-1:0] bp_loop_valid_s0,  // s0 blocks move to s1
    input clw_pc_t [BLOCKS_PER_CYCLE-1:0] bp_loop_pc_s0,
    input logic [BLOCKS_PER_CYCLE-1:0] bp_loop_valid_s1,  // s1 blocks move to s2
    input logic [BLOCKS_PER_CYCLE-1:0] btb_bp_hit_s1,
    input clw_slot_t [BLOCKS_PER_CYCLE-1:0][BTB_SLOTS-1:0] btb_bp_slots_s1,
    output clw_loop_pred_t [BLOCKS_PER_CYCLE-1:0][BTB_SLOTS-1:0] loop_bp_pred_s2,
    // Only the direction and the end offset are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input clw_assumed_end_t bp_loop_assumed_s2,
    /* verilator lint_on UNUSEDSIGNAL */

    // FINAL PREDICTION
    // The younger block is live only when the older does not override.
    input logic [BLOCKS_PER_CYCLE-1:0] bp_loop_live_s2,
    input clw_ftq_idx_t [BLOCKS_PER_CYCLE-1:0] bp_loop_ftq_idx_s2,
    input logic [BLOCKS_PER_CYCLE-1:0][BTB_SLOTS-1:0] bp_loop_taken_s2,  // seen and finally taken

    // TRAINING
    input clw_block_count_t bp_loop_update,  // blocks of the update pair accepted
    // Only the start PC, the slots and their outcomes are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input clw_bp_update_t [BLOCKS_PER_CYCLE-1:0] ftq_bp_update,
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
  localparam int unsigned BANK_ROWS = FTQ_ENTRIES / 2;
  localparam logic [1:0] CONFIDENT = 2'd3;
  localparam logic [2:0] AGE_MAX = 3'd7;

  typedef logic [SET_WIDTH-1:0] set_t;
  typedef logic [WAY_WIDTH-1:0] way_t;
  typedef logic [ENTRY_WIDTH-1:0] entry_idx_t;
  typedef logic [LOOP_HASH_WIDTH-1:0] hash_t;
  typedef logic [LOOP_TAG_WIDTH-1:0] tag_t;
  typedef logic [LOOP_COUNT_WIDTH-1:0] count_t;
  typedef logic [FTQ_IDX_WIDTH-2:0] bank_row_t;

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

  // One s2 block applied to the overlay: its tracked hits on the path that
  // the taken bits give, then the branches it covered without a hit
  function automatic overlay_t block_step(overlay_t overlay, set_t set, hash_t hash,
                                          logic [3:0] first, slot_read_t [BTB_SLOTS-1:0] slots,
                                          logic [BTB_SLOTS-1:0] current,
                                          logic [BTB_SLOTS-1:0] taken);
    overlay_t result;
    clw_offset_t last;
    logic [BTB_SLOTS-1:0] applied;
    entry_idx_t [BTB_SLOTS-1:0] entry;

    // A block with no taken slot covers a branch at offset 16 as well.
    last = 5'd16;
    for (int t = 0; t < BTB_SLOTS; t++) begin
      if (taken[t] && slots[t].offset < last) last = slots[t].offset;
    end

    result = overlay;
    for (int s = 0; s < BTB_SLOTS; s++) begin
      entry[s]   = {set, slots[s].way};
      applied[s] = slots[s].hit && current[s] && slots[s].offset <= last;
      if (applied[s]) begin
        result = advance(result, entry[s], {slots[s].offset, hash}, slots[s].iteration, taken[s]);
      end
    end
    return unseen(result, set, hash, first, last, applied, entry);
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

  // Slot 0 and then slot 1 of one committed block
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic set_entries_t train_block(set_entries_t ways, clw_bp_update_t update);
    set_entries_t result;
    result = ways;
    for (int s = 0; s < BTB_SLOTS; s++) begin
      if (update.btb_hit && update.slots[s].valid && update.slots[s].kind == CTI_COND
          && update.slot_exec[s] && update.slots[s].offset >= {1'b0, update.start_pc[4:1]}) begin
        result = train(
            result,
            {
              update.slots[s].offset, hash_of(update.start_pc)
            },
            update.slot_taken[s],
            update.slots[s].taken
        );
      end
    end
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // TRAINED TABLE
  entry_t [LOOP_ENTRIES-1:0] table_q;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic holds(entry_t entry, tag_t tag);
    return entry.valid && entry.tag == tag;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // S0 READ
  set_t [BLOCKS_PER_CYCLE-1:0] set_s0;
  hash_t [BLOCKS_PER_CYCLE-1:0] hash_s0;
  way_read_t [BLOCKS_PER_CYCLE-1:0][LOOP_WAYS-1:0] way_s0;

  always_comb begin
    for (int b = 0; b < BLOCKS_PER_CYCLE; b++) begin
      set_s0[b]  = set_of(bp_loop_pc_s0[b]);
      hash_s0[b] = hash_of(bp_loop_pc_s0[b]);
      for (int w = 0; w < LOOP_WAYS; w++) begin
        entry_idx_t entry;
        entry = {set_s0[b], way_t'(w)};
        way_s0[b][w].match = table_q[entry].valid
            && table_q[entry].tag[LOOP_HASH_WIDTH-1:0] == hash_s0[b];
        way_s0[b][w].offset = table_q[entry].tag[LOOP_TAG_WIDTH-1-:OFFSET_WIDTH];
        way_s0[b][w].trip = table_q[entry].trip;
        way_s0[b][w].iteration = table_q[entry].iteration;
        way_s0[b][w].confidence = table_q[entry].confidence;
      end
    end
  end

  // S1 TAG COMPARE
  set_t [BLOCKS_PER_CYCLE-1:0] set_s1;
  hash_t [BLOCKS_PER_CYCLE-1:0] hash_s1;
  logic [BLOCKS_PER_CYCLE-1:0][3:0] first_s1;
  way_read_t [BLOCKS_PER_CYCLE-1:0][LOOP_WAYS-1:0] way_s1;
  slot_read_t [BLOCKS_PER_CYCLE-1:0][BTB_SLOTS-1:0] slot_s1;
  logic [BLOCKS_PER_CYCLE-1:0][BTB_SLOTS-1:0] seen_s1;  // slot valid from the block's start

  always_ff @(posedge clk) begin
    for (int b = 0; b < BLOCKS_PER_CYCLE; b++) begin
      if (bp_loop_valid_s0[b]) begin
        set_s1[b]   <= set_s0[b];
        hash_s1[b]  <= hash_s0[b];
        first_s1[b] <= bp_loop_pc_s0[b][4:1];
        way_s1[b]   <= way_s0[b];
      end
    end
  end

  always_comb begin
    for (int b = 0; b < BLOCKS_PER_CYCLE; b++) begin
      for (int s = 0; s < BTB_SLOTS; s++) begin
        logic tracked;
        seen_s1[b][s] = btb_bp_hit_s1[b] && btb_bp_slots_s1[b][s].valid
            && btb_bp_slots_s1[b][s].offset >= {1'b0, first_s1[b]};
        tracked = seen_s1[b][s] && btb_bp_slots_s1[b][s].kind == CTI_COND;
        slot_s1[b][s] = '0;
        slot_s1[b][s].offset = btb_bp_slots_s1[b][s].offset;
        for (int w = 0; w < LOOP_WAYS; w++) begin
          if (tracked && way_s1[b][w].match
              && way_s1[b][w].offset == btb_bp_slots_s1[b][s].offset) begin
            slot_s1[b][s].hit = 1'b1;
            slot_s1[b][s].way = way_t'(w);
            slot_s1[b][s].trip = way_s1[b][w].trip;
            slot_s1[b][s].iteration = way_s1[b][w].iteration;
            slot_s1[b][s].confidence = way_s1[b][w].confidence;
          end
        end
      end
    end
  end

  // S2 PREDICTION
  set_t [BLOCKS_PER_CYCLE-1:0] set_s2;
  hash_t [BLOCKS_PER_CYCLE-1:0] hash_s2;
  logic [BLOCKS_PER_CYCLE-1:0][3:0] first_s2;
  slot_read_t [BLOCKS_PER_CYCLE-1:0][BTB_SLOTS-1:0] slot_s2;
  logic [BTB_SLOTS-1:0] older_seen_s2;  // for the assumed step only
  overlay_t overlay_q;
  entry_idx_t [BLOCKS_PER_CYCLE-1:0][BTB_SLOTS-1:0] entry_s2;
  logic [BLOCKS_PER_CYCLE-1:0][BTB_SLOTS-1:0] current_s2;  // the entry still holds the branch

  always_ff @(posedge clk) begin
    for (int b = 0; b < BLOCKS_PER_CYCLE; b++) begin
      if (bp_loop_valid_s1[b]) begin
        set_s2[b]   <= set_s1[b];
        hash_s2[b]  <= hash_s1[b];
        first_s2[b] <= first_s1[b];
        slot_s2[b]  <= slot_s1[b];
      end
    end
    if (bp_loop_valid_s1[0]) older_seen_s2 <= seen_s1[0];
  end

  always_comb begin
    for (int b = 0; b < BLOCKS_PER_CYCLE; b++) begin
      for (int s = 0; s < BTB_SLOTS; s++) begin
        entry_s2[b][s]   = {set_s2[b], slot_s2[b][s].way};
        current_s2[b][s] = holds(table_q[entry_s2[b][s]], {slot_s2[b][s].offset, hash_s2[b]});
      end
    end
  end

  // ASSUMED STEP
  // The younger block reads the overlay as the older's assumed end leaves
  // it. The older overrides whenever its final end or direction differs, so
  // this equals the older's final step whenever the younger is kept.
  logic [BTB_SLOTS-1:0] assumed_taken_s2;
  overlay_t overlay_older_s2;  // after the older's final step
  overlay_t overlay_assumed_s2;  // after the older's assumed step
  overlay_t overlay_pair_s2;  // after the younger's step on top of it

  always_comb begin
    for (int s = 0; s < BTB_SLOTS; s++) begin
      assumed_taken_s2[s] = bp_loop_assumed_s2.taken && older_seen_s2[s]
          && slot_s2[0][s].offset == bp_loop_assumed_s2.end_offset;
    end
    overlay_older_s2 = block_step(overlay_q, set_s2[0], hash_s2[0], first_s2[0], slot_s2[0],
                                  current_s2[0], bp_loop_taken_s2[0]);
    overlay_assumed_s2 = overlay_q;
    if (bp_loop_assumed_s2.valid) begin
      overlay_assumed_s2 = block_step(overlay_q, set_s2[0], hash_s2[0], first_s2[0], slot_s2[0],
                                      current_s2[0], assumed_taken_s2);
    end
    overlay_pair_s2 = block_step(
      overlay_assumed_s2,
      set_s2[1],
      hash_s2[1],
      first_s2[1],
      slot_s2[1],
      current_s2[1],
      bp_loop_taken_s2[1]
    );
  end

  always_comb begin
    for (int b = 0; b < BLOCKS_PER_CYCLE; b++) begin
      for (int s = 0; s < BTB_SLOTS; s++) begin
        count_t   base;
        overlay_t seen_overlay;
        seen_overlay = (b == 0) ? overlay_q : overlay_assumed_s2;
        base = slot_s2[b][s].iteration;
        for (int k = 0; k < LOOP_OVERLAY_SLOTS; k++) begin
          if (seen_overlay[k].valid && seen_overlay[k].entry == entry_s2[b][s]) begin
            base = seen_overlay[k].iteration;
          end
        end
        loop_bp_pred_s2[b][s].confident = slot_s2[b][s].hit
            && slot_s2[b][s].confidence == CONFIDENT;
        loop_bp_pred_s2[b][s].taken = base != slot_s2[b][s].trip;
      end
    end
  end

  // CHECKPOINTS
  // FTQ entry i sits in bank i[0] at row i[5:1], so the two s2 blocks, which
  // hold consecutive entries, never meet on one bank.
  ckpt_t [BLOCKS_PER_CYCLE-1:0] ckpt_write;
  ckpt_t [1:0] bank_read;
  ckpt_t ckpt_read;
  logic [1:0] bank_write;
  ckpt_t [1:0] bank_write_data;
  bank_row_t [1:0] bank_write_row;
  logic restore_bank_q;

  always_comb begin
    for (int b = 0; b < BLOCKS_PER_CYCLE; b++) begin
      ckpt_write[b].overlay = (b == 0) ? overlay_q : overlay_assumed_s2;
      ckpt_write[b].set = set_s2[b];
      ckpt_write[b].hash = hash_s2[b];
      ckpt_write[b].first = first_s2[b];
      for (int s = 0; s < BTB_SLOTS; s++) begin
        ckpt_write[b].slots[s].hit = slot_s2[b][s].hit;
        ckpt_write[b].slots[s].way = slot_s2[b][s].way;
        ckpt_write[b].slots[s].offset = slot_s2[b][s].offset;
      end
    end
    for (int k = 0; k < 2; k++) begin
      logic older;
      older = bp_loop_live_s2[0] && bp_loop_ftq_idx_s2[0][0] == k[0];
      bank_write[k] = older || (bp_loop_live_s2[1] && bp_loop_ftq_idx_s2[1][0] == k[0]);
      bank_write_data[k] = older ? ckpt_write[0] : ckpt_write[1];
      bank_write_row[k] = older ? bp_loop_ftq_idx_s2[0][FTQ_IDX_WIDTH-1:1] :
          bp_loop_ftq_idx_s2[1][FTQ_IDX_WIDTH-1:1];
    end
  end

  for (genvar k = 0; k < 2; k++) begin : g_ckpt_bank
    clw_ram_1r1w #(
        .DEPTH(BANK_ROWS),
        .WIDTH($bits(ckpt_t))
    ) u_ckpt_ram (
        .clk    (clk),
        .rd_en  (bp_loop_restart && !bp_loop_restart_committed && bp_loop_restart_idx[0] == k[0]),
        .rd_addr(bp_loop_restart_idx[FTQ_IDX_WIDTH-1:1]),
        .rd_data(bank_read[k]),
        .wr_en  (bank_write[k]),
        .wr_addr(bank_write_row[k]),
        .wr_data(bank_write_data[k])
    );
  end

  always_ff @(posedge clk) begin
    if (bp_loop_restart) restore_bank_q <= bp_loop_restart_idx[0];
  end

  assign ckpt_read = bank_read[restore_bank_q];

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
  // The second block of an update pair trains on the table as the first
  // leaves it, as two updates in consecutive cycles would.
  logic take_first;
  logic take_second;
  set_t [BLOCKS_PER_CYCLE-1:0] set_u;
  set_entries_t [BLOCKS_PER_CYCLE-1:0] ways_u;
  set_entries_t [BLOCKS_PER_CYCLE-1:0] ways_trained;
  logic [BLOCKS_PER_CYCLE-1:0][LOOP_WAYS-1:0] replaced;  // entry valid or tag changed

  assign take_first  = bp_loop_update != '0;
  assign take_second = bp_loop_update == clw_block_count_t'(2);

  always_comb begin
    for (int b = 0; b < BLOCKS_PER_CYCLE; b++) set_u[b] = set_of(ftq_bp_update[b].start_pc);

    for (int w = 0; w < LOOP_WAYS; w++) ways_u[0][w] = table_q[{set_u[0], way_t'(w)}];
    ways_trained[0] = train_block(ways_u[0], ftq_bp_update[0]);

    for (int w = 0; w < LOOP_WAYS; w++) ways_u[1][w] = table_q[{set_u[1], way_t'(w)}];
    if (set_u[1] == set_u[0]) ways_u[1] = ways_trained[0];
    ways_trained[1] = train_block(ways_u[1], ftq_bp_update[1]);

    for (int b = 0; b < BLOCKS_PER_CYCLE; b++) begin
      for (int w = 0; w < LOOP_WAYS; w++) begin
        replaced[b][w] = (b == 0 ? take_first : take_second)
            && (ways_u[b][w].valid != ways_trained[b][w].valid
            || (ways_trained[b][w].valid && ways_u[b][w].tag != ways_trained[b][w].tag));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_q <= '0;
    end else begin
      for (int set = 0; set < LOOP_SETS; set++) begin
        for (int w = 0; w < LOOP_WAYS; w++) begin
          if (take_second && set_u[1] == set_t'(set)) begin
            table_q[{set_t'(set), way_t'(w)}] <= ways_trained[1][w];
          end else if (take_first && set_u[0] == set_t'(set)) begin
            table_q[{set_t'(set), way_t'(w)}] <= ways_trained[0][w];
          end
        end
      end
    end
  end

  // OVERLAY
  overlay_t overlay_next;

  always_comb begin
    if (bp_loop_restart && bp_loop_restart_committed) overlay_next = '0;
    else if (bp_loop_restart) overlay_next = overlay_q;
    else if (restore_q) overlay_next = overlay_restored;
    else if (bp_loop_live_s2[1]) overlay_next = overlay_pair_s2;
    else if (bp_loop_live_s2[0]) overlay_next = overlay_older_s2;
    else overlay_next = overlay_q;

    for (int k = 0; k < LOOP_OVERLAY_SLOTS; k++) begin
      for (int b = 0; b < BLOCKS_PER_CYCLE; b++) begin
        for (int w = 0; w < LOOP_WAYS; w++) begin
          if (replaced[b][w] && overlay_next[k].entry == {set_u[b], way_t'(w)}) begin
            overlay_next[k].valid = 1'b0;
          end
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
