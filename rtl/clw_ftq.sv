// Fetch target queue with commit tracking and in-order predictor update.
module clw_ftq
  import clw_pkg::*;
#(
    parameter int unsigned ENTRIES = FTQ_ENTRIES  // smaller only for the formal proof
) (
    input logic clk,
    input logic rst_n,
    input logic ifu_init_done,

    // PREDICTOR
    input  clw_ftq_alloc_pair_t                        bp_ftq_alloc_s0,
    output clw_ftq_idx_t                               ftq_bp_alloc_idx,     // A's entry
    output clw_block_count_t                           ftq_bp_room,
    input  clw_ftq_pred_t       [BLOCKS_PER_CYCLE-1:0] bp_ftq_pred_s2,
    output logic                [BLOCKS_PER_CYCLE-1:0] ftq_bp_update_valid,
    output clw_bp_update_t      [BLOCKS_PER_CYCLE-1:0] ftq_bp_update,
    input  clw_block_count_t                           bp_ftq_update_take,
    output clw_bp_commit_t      [BLOCKS_PER_CYCLE-1:0] ftq_bp_commit,
    output clw_btb_fix_t                               ftq_bp_fix,

    // FETCH
    output logic           ftq_fetch_valid,
    output clw_ftq_fetch_t ftq_fetch_block,
    input  logic           fetch_ftq_ready,
    output logic           ftq_fetch_alloc,       // the fetch entry holds its start PC
    output logic           ftq_fetch_next_valid,
    output clw_pc_t        ftq_fetch_next_pc,

    // PREFETCH
    output logic         ftq_icache_prefetch_valid,
    output clw_pc_t      ftq_icache_prefetch_pc,
    output clw_ftq_idx_t ftq_icache_prefetch_idx,
    input  logic         icache_ftq_prefetch_ready,

    // BACK END
    input clw_resolve_t [RESOLVE_PORTS-1:0] resolve,
    input clw_retire_t  [ RETIRE_LANES-1:0] retire,

    // RECOVERY
    input  logic                                  rec_ftq_hold,
    input  logic                                  rec_ftq_flush,
    input  logic                                  rec_ftq_drop_valid,
    input  clw_ftq_idx_t                          rec_ftq_drop_idx,
    input  clw_early_redirect_t                   rec_ftq_early,
    input  logic                                  rec_ftq_ckpt_read,
    input  clw_ftq_idx_t                          rec_ftq_ckpt_idx,
    output clw_hist_ckpt_t                        ftq_rec_ckpt,
    output logic                [       XLEN-1:5] ftq_rec_window,
    output clw_ftq_idx_t                          ftq_rec_commit_idx,
    output logic                [FTQ_IDX_WIDTH:0] ftq_rec_fetched,
    output logic                                  ftq_rec_flush_keep,
    output clw_ftq_idx_t                          ftq_rec_flush_idx,
    output clw_offset_t                           ftq_rec_end_offset,
    output logic                                  ftq_rec_end_taken,
    output clw_cti_kind_e                         ftq_rec_end_kind,
    output clw_pc_t                               ftq_rec_end_target,

    // RETURN STACK
    output clw_ftq_idx_t                        ftq_ras_oldest_idx,
    output logic         [BLOCKS_PER_CYCLE-1:0] ftq_ras_commit_valid,
    output clw_ftq_idx_t [BLOCKS_PER_CYCLE-1:0] ftq_ras_commit_idx,
    output logic         [BLOCKS_PER_CYCLE-1:0] ftq_ras_commit_push,
    output logic         [BLOCKS_PER_CYCLE-1:0] ftq_ras_commit_pop,
    output clw_pc_t      [BLOCKS_PER_CYCLE-1:0] ftq_ras_commit_ret_addr
);

  // POINTERS
  // A pointer is the entry index with a wrap bit above it, so a full queue
  // and an empty one differ.
  typedef struct packed {
    logic wrap;
    clw_ftq_idx_t idx;
  } ftq_ptr_t;
  typedef logic [FTQ_IDX_WIDTH:0] ftq_count_t;

  localparam clw_ftq_idx_t LAST_IDX = clw_ftq_idx_t'(ENTRIES - 1);
  localparam ftq_count_t FULL_COUNT = ftq_count_t'(ENTRIES);

  function automatic ftq_ptr_t ptr_inc(ftq_ptr_t ptr);
    if (ptr.idx == LAST_IDX) return '{wrap: ~ptr.wrap, idx: '0};
    return '{wrap: ptr.wrap, idx: ptr.idx + 1'b1};
  endfunction

  function automatic ftq_count_t ptr_dist(ftq_ptr_t younger, ftq_ptr_t older);
    if (younger.wrap == older.wrap) return ftq_count_t'(younger.idx) - ftq_count_t'(older.idx);
    return ftq_count_t'(younger.idx) + FULL_COUNT - ftq_count_t'(older.idx);
  endfunction

  // Pointer of an index that lies at or after base in queue order.
  function automatic ftq_ptr_t ptr_from(clw_ftq_idx_t idx, ftq_ptr_t base);
    if (idx >= base.idx) return '{wrap: base.wrap, idx: idx};
    return '{wrap: ~base.wrap, idx: idx};
  endfunction

  function automatic ftq_count_t idx_dist(clw_ftq_idx_t idx, clw_ftq_idx_t base);
    if (idx >= base) return ftq_count_t'(idx) - ftq_count_t'(base);
    return ftq_count_t'(idx) + FULL_COUNT - ftq_count_t'(base);
  endfunction

  // Address of a halfword of the aligned window
  function automatic clw_pc_t halfword_pc(logic [XLEN-1:5] window, clw_offset_t offset);
    return {window, 5'b0} + {{(XLEN - 6) {1'b0}}, offset, 1'b0};
  endfunction

  ftq_ptr_t update_ptr;
  ftq_ptr_t commit_ptr;
  ftq_ptr_t fetch_ptr;
  ftq_ptr_t prefetch_ptr;
  ftq_ptr_t alloc_ptr;
  ftq_ptr_t update_ptr_next;
  ftq_ptr_t commit_ptr_next;
  ftq_ptr_t fetch_ptr_next;
  ftq_ptr_t prefetch_ptr_next;
  ftq_ptr_t alloc_ptr_next;

  // ENTRY STATE
  clw_pc_t [ENTRIES-1:0] entry_start_pc;
  clw_offset_t [ENTRIES-1:0] entry_end_offset;
  logic [ENTRIES-1:0] entry_end_taken;
  clw_cti_kind_e [ENTRIES-1:0] entry_end_kind;
  clw_pc_t [ENTRIES-1:0] entry_end_target;
  logic [ENTRIES-1:0] entry_final;  // s2 prediction written
  logic [ENTRIES-1:0] entry_cut;  // complete once its end offset retires
  logic [ENTRIES-1:0][BTB_SLOTS-1:0] slot_exec;
  logic [ENTRIES-1:0][BTB_SLOTS-1:0] slot_taken;
  logic [ENTRIES-1:0][BTB_SLOTS-1:0] slot_false;

  // LAST RETIRED MICRO-OP
  logic last_live;  // retired but its block not yet committed
  clw_ftq_idx_t last_idx;
  clw_offset_t last_offset;
  logic last_eob;
  logic last_live_next;
  clw_ftq_idx_t last_idx_next;
  clw_offset_t last_offset_next;
  logic last_eob_next;
  logic retire_any;

  always_comb begin
    retire_any = 1'b0;
    last_idx_next = last_idx;
    last_offset_next = last_offset;
    last_eob_next = last_eob;
    for (int lane = 0; lane < RETIRE_LANES; lane++) begin
      if (ifu_init_done && retire[lane].valid) begin
        retire_any = 1'b1;
        last_idx_next = retire[lane].ftq_idx;
        last_offset_next = retire[lane].offset;
        last_eob_next = retire[lane].eob;
      end
    end
  end

  // COMMIT
  // The block after the commit pointer commits beside it only when the
  // tracked micro-op lies in a younger block than the first. Either commit
  // that takes the tracked block clears its flag.
  ftq_ptr_t [BLOCKS_PER_CYCLE-1:0] commit_pair_ptr;
  clw_ftq_idx_t [BLOCKS_PER_CYCLE-1:0] commit_pair_idx;
  logic [BLOCKS_PER_CYCLE-1:0] commit_done;
  logic [BLOCKS_PER_CYCLE-1:0] commit_fire;
  logic [BLOCKS_PER_CYCLE-1:0] commit_takes_last;
  clw_ftq_idx_t commit_idx;

  assign commit_pair_ptr[0] = commit_ptr;
  assign commit_pair_ptr[1] = ptr_inc(commit_ptr);
  assign commit_idx = commit_ptr.idx;

  always_comb begin
    for (int b = 0; b < BLOCKS_PER_CYCLE; b++) begin
      commit_pair_idx[b] = commit_pair_ptr[b].idx;
      commit_done[b] = last_eob || (entry_cut[commit_pair_idx[b]]
          && last_offset >= entry_end_offset[commit_pair_idx[b]]);
    end
  end

  assign commit_fire[0] = last_live && (commit_pair_ptr[0] != alloc_ptr)
      && (last_idx != commit_pair_idx[0] || commit_done[0]);
  assign commit_fire[1] = last_live && (commit_pair_ptr[0] != alloc_ptr)
      && (commit_pair_ptr[1] != alloc_ptr) && last_idx != commit_pair_idx[0]
      && (last_idx != commit_pair_idx[1] || commit_done[1]);
  assign commit_takes_last[0] = commit_fire[0] && last_idx == commit_pair_idx[0];
  assign commit_takes_last[1] = commit_fire[1] && last_idx == commit_pair_idx[1];
  assign last_live_next = retire_any || (last_live && commit_takes_last == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_live <= 1'b0;
      last_idx <= '0;
      last_offset <= '0;
      last_eob <= 1'b0;
    end else begin
      last_live <= last_live_next;
      if (retire_any) begin
        last_idx <= last_idx_next;
        last_offset <= last_offset_next;
        last_eob <= last_eob_next;
      end
    end
  end

  always_comb begin
    for (int b = 0; b < BLOCKS_PER_CYCLE; b++) begin
      logic [XLEN-1:5] window;
      clw_offset_t end_offset;
      clw_cti_kind_e end_kind;
      logic end_taken;

      window = entry_start_pc[commit_pair_idx[b]][XLEN-1:5];
      end_offset = entry_end_offset[commit_pair_idx[b]];
      end_kind = entry_end_kind[commit_pair_idx[b]];
      end_taken = entry_end_taken[commit_pair_idx[b]];

      ftq_bp_commit[b].valid = commit_fire[b];
      ftq_bp_commit[b].taken = end_taken;
      ftq_bp_commit[b].branch_pc = halfword_pc(window, end_offset);
      ftq_bp_commit[b].target = entry_end_target[commit_pair_idx[b]];

      ftq_ras_commit_valid[b] = commit_fire[b];
      ftq_ras_commit_idx[b] = commit_pair_idx[b];
      ftq_ras_commit_push[b] = end_taken && clw_cti_push(end_kind);
      ftq_ras_commit_pop[b] = end_taken && clw_cti_pop(end_kind);
      ftq_ras_commit_ret_addr[b] = halfword_pc(window, end_offset + 1'b1);
    end
  end

  assign ftq_ras_oldest_idx = commit_idx;

  // ALLOCATION
  ftq_count_t used_count;
  logic full;
  logic alloc_open;
  logic [BLOCKS_PER_CYCLE-1:0] alloc_write;
  ftq_ptr_t [BLOCKS_PER_CYCLE-1:0] alloc_pair_ptr;
  clw_ftq_idx_t [BLOCKS_PER_CYCLE-1:0] alloc_pair_idx;
  clw_ftq_idx_t alloc_idx;

  assign alloc_pair_ptr[0] = alloc_ptr;
  assign alloc_pair_ptr[1] = ptr_inc(alloc_ptr);
  assign alloc_pair_idx[0] = alloc_pair_ptr[0].idx;
  assign alloc_pair_idx[1] = alloc_pair_ptr[1].idx;
  assign alloc_idx = alloc_ptr.idx;
  assign used_count = ptr_dist(alloc_ptr, update_ptr);
  assign full = (used_count == FULL_COUNT);
  assign alloc_open = ifu_init_done && !rec_ftq_hold && !full;
  assign ftq_bp_alloc_idx = alloc_idx;

  always_comb begin
    ftq_bp_room = '0;
    if (alloc_open) ftq_bp_room = (used_count == FULL_COUNT - 1'b1) ? 2'd1 : 2'd2;
  end

  assign alloc_write[0] = alloc_open && bp_ftq_alloc_s0.count != '0;
  assign alloc_write[1] = alloc_write[0] && bp_ftq_alloc_s0.count >= 2'd2 && ftq_bp_room == 2'd2;

  // CHECKPOINT ROWS
  // A's row comes with its allocation and B's a cycle later. A B whose
  // entry was dropped, or whose allocation an override discarded, lies past
  // the allocation pointer, so its row is skipped. It would otherwise meet
  // the row of a new A on one bank.
  logic [BLOCKS_PER_CYCLE-1:0] ckpt_write;

  assign ckpt_write[0] = bp_ftq_alloc_s0.ckpt[0].valid && idx_dist(
      bp_ftq_alloc_s0.ckpt[0].ftq_idx, update_ptr.idx
  ) < used_count;
  assign ckpt_write[1] = bp_ftq_alloc_s0.ckpt[1].valid && alloc_write[0];

  // S2 RECORDS
  // Stale s2 records from a killed predictor pipeline land outside the
  // unfetched range or on a final entry and are ignored. The younger record
  // is not written beside an older one that overrides.
  ftq_count_t unfetched_count;
  ftq_count_t [BLOCKS_PER_CYCLE-1:0] pred_age;
  logic [BLOCKS_PER_CYCLE-1:0] pred_live;
  logic [BLOCKS_PER_CYCLE-1:0] pred_write;
  logic [BLOCKS_PER_CYCLE-1:0] pred_override;

  assign unfetched_count = ptr_dist(alloc_ptr, fetch_ptr);

  always_comb begin
    for (int b = 0; b < BLOCKS_PER_CYCLE; b++) begin
      pred_age[b]   = idx_dist(bp_ftq_pred_s2[b].ftq_idx, fetch_ptr.idx);
      pred_live[b]  = pred_age[b] < unfetched_count && !entry_final[bp_ftq_pred_s2[b].ftq_idx];
      pred_write[b] = ifu_init_done && !rec_ftq_hold && bp_ftq_pred_s2[b].valid && pred_live[b];
    end
    if (bp_ftq_pred_s2[0].valid && bp_ftq_pred_s2[0].drop_younger) pred_write[1] = 1'b0;
    for (int b = 0; b < BLOCKS_PER_CYCLE; b++) begin
      pred_override[b] = pred_write[b] && bp_ftq_pred_s2[b].drop_younger;
    end
  end

  // FETCH
  // The fetch block feeds the micro-op cache lookup and its hit rule in the
  // same cycle, so its start, end and final bit are read through a one-hot
  // copy of the fetch pointer, as the update row is. The target stays on
  // the binary index.
  clw_ftq_idx_t fetch_idx;
  logic [ENTRIES-1:0] fetch_row;  // one-hot, bit fetch_idx set
  logic [ENTRIES-1:0] fetch_next_row;
  logic [ENTRIES-1:0] fetch_row_next;
  logic fetch_fire;
  clw_pc_t fetch_start_pc;
  clw_offset_t fetch_end_offset;
  logic fetch_end_taken;
  clw_cti_kind_e fetch_end_kind;
  clw_pc_t fetch_next_start_pc;

  assign fetch_idx = fetch_ptr.idx;
  assign fetch_next_row = {fetch_row[ENTRIES-2:0], fetch_row[ENTRIES-1]};

  always_comb begin
    fetch_start_pc = '0;
    fetch_end_offset = '0;
    fetch_end_taken = 1'b0;
    fetch_end_kind = CTI_NONE;
    fetch_next_start_pc = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (fetch_row[e]) begin
        fetch_start_pc   = fetch_start_pc | entry_start_pc[e];
        fetch_end_offset = fetch_end_offset | entry_end_offset[e];
        fetch_end_taken  = fetch_end_taken | entry_end_taken[e];
        fetch_end_kind   = clw_cti_kind_e'(fetch_end_kind | entry_end_kind[e]);
      end
      if (fetch_next_row[e]) fetch_next_start_pc = fetch_next_start_pc | entry_start_pc[e];
    end
  end

  assign ftq_fetch_alloc = fetch_ptr != alloc_ptr;
  assign ftq_fetch_valid = ftq_fetch_alloc && (|(fetch_row & entry_final));
  assign fetch_fire = ftq_fetch_valid && fetch_ftq_ready;

  // The entry after the fetch entry, for the look-ahead of the micro-op
  // cache. Its start PC is written at allocation, at least two cycles before
  // the entry turns final, so no bypass of the allocation is needed.
  ftq_ptr_t fetch_next_ptr;

  assign fetch_next_ptr = ptr_inc(fetch_ptr);
  assign ftq_fetch_next_valid = ftq_fetch_alloc && (fetch_next_ptr != alloc_ptr);
  assign ftq_fetch_next_pc = fetch_next_start_pc;

  always_comb begin
    ftq_fetch_block.ftq_idx = fetch_idx;
    ftq_fetch_block.start_pc = fetch_start_pc;
    ftq_fetch_block.end_offset = fetch_end_offset;
    ftq_fetch_block.taken = fetch_end_taken;
    ftq_fetch_block.taken_kind = fetch_end_kind;
    ftq_fetch_block.target = entry_end_target[fetch_idx];
  end

  // PREFETCH
  clw_ftq_idx_t prefetch_idx;
  logic prefetch_fire;

  assign prefetch_idx = prefetch_ptr.idx;
  assign ftq_icache_prefetch_valid = (prefetch_ptr != alloc_ptr) && entry_final[prefetch_idx];
  assign ftq_icache_prefetch_pc = entry_start_pc[prefetch_idx];
  assign ftq_icache_prefetch_idx = prefetch_idx;
  assign prefetch_fire = ftq_icache_prefetch_valid && icache_ftq_prefetch_ready;

  // RESOLUTIONS
  logic [RESOLVE_PORTS-1:0] resolve_fire;
  logic [RESOLVE_PORTS-1:0] mispredict_fire;

  always_comb begin
    for (int port = 0; port < RESOLVE_PORTS; port++) begin
      resolve_fire[port] = ifu_init_done && resolve[port].valid;
      mispredict_fire[port] = resolve_fire[port] && resolve[port].mispredict;
    end
  end

  // FLUSH CUT
  // The block of the last retired micro-op keeps its end when that micro-op
  // completes it, or when it is a branch that mispredicts in this cycle,
  // whose resolution then sets the end. Otherwise it is cut after it.
  logic flush_complete;
  logic flush_cut;
  logic flush_mispredict_match;
  logic [XLEN-1:5] flush_window;
  clw_pc_t flush_target;

  always_comb begin
    flush_mispredict_match = 1'b0;
    for (int port = 0; port < RESOLVE_PORTS; port++) begin
      if (mispredict_fire[port] && resolve[port].ftq_idx == last_idx_next
          && resolve[port].offset == last_offset_next) begin
        flush_mispredict_match = 1'b1;
      end
    end
  end

  assign flush_complete = last_eob_next || flush_mispredict_match
      || (entry_cut[last_idx_next] && last_offset_next >= entry_end_offset[last_idx_next]);
  assign flush_cut = rec_ftq_flush && last_live_next && !flush_complete;
  assign flush_window = entry_start_pc[last_idx_next][XLEN-1:5];
  assign flush_target = halfword_pc(flush_window, last_offset_next + 1'b1);

  // EARLY REDIRECT CUT
  logic [ENTRIES-1:0] entry_early_cut;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      logic early_hit;
      early_hit = rec_ftq_early.valid && rec_ftq_early.ftq_idx == clw_ftq_idx_t'(e);
      entry_early_cut[e] = early_hit && !rec_ftq_early.empty;  // an empty block is dropped
    end
  end

  // ENTRY FIELDS
  clw_ftq_entries #(
      .ENTRIES(ENTRIES)
  ) u_entries (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc_write     (alloc_write),
      .alloc_idx       (alloc_pair_idx),
      .alloc_start_pc  (bp_ftq_alloc_s0.start_pc),
      .pred_write      (pred_write),
      .pred            (bp_ftq_pred_s2),
      .resolve         (resolve),
      .resolve_fire    (resolve_fire),
      .mispredict_fire (mispredict_fire),
      .rec_ftq_early   (rec_ftq_early),
      .entry_early_cut (entry_early_cut),
      .flush_cut       (flush_cut),
      .flush_idx       (last_idx_next),
      .flush_offset    (last_offset_next),
      .flush_target    (flush_target),
      .entry_start_pc  (entry_start_pc),
      .entry_end_offset(entry_end_offset),
      .entry_end_taken (entry_end_taken),
      .entry_end_kind  (entry_end_kind),
      .entry_end_target(entry_end_target),
      .entry_final     (entry_final),
      .entry_cut       (entry_cut),
      .slot_exec       (slot_exec),
      .slot_taken      (slot_taken),
      .slot_false      (slot_false)
  );

  // BTB SLOT CORRECTION
  // The slot an early redirect found wrong is corrected apart from the
  // block's update, because a dropped block never updates, and its slot
  // would redirect every later pass that reaches it.
  clw_btb_fix_t fix_next;

  always_comb begin
    clw_ftq_idx_t idx;
    idx = rec_ftq_early.ftq_idx;
    fix_next = '0;
    fix_next.valid = rec_ftq_early.valid && rec_ftq_early.fix_slot && entry_end_taken[idx];
    fix_next.start_pc = entry_start_pc[idx];
    fix_next.offset = entry_end_offset[idx];
    fix_next.kind = rec_ftq_early.kind;
    fix_next.target = rec_ftq_early.target;
  end

  logic fix_valid_q;
  clw_btb_fix_t fix_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fix_valid_q <= 1'b0;
    else fix_valid_q <= fix_next.valid;
  end

  always_ff @(posedge clk) begin
    if (fix_next.valid) fix_q <= fix_next;
  end

  always_comb begin
    ftq_bp_fix = fix_q;
    ftq_bp_fix.valid = fix_valid_q;
  end

  // POINTER UPDATE
  // An early redirect for an empty block drops that block too, so no entry
  // is left that fetch never delivers.
  ftq_ptr_t [BLOCKS_PER_CYCLE-1:0] update_pair_ptr;
  logic [BLOCKS_PER_CYCLE-1:0] update_step;
  logic drop_empty;

  assign drop_empty = rec_ftq_early.valid && rec_ftq_early.empty;

  assign update_pair_ptr[0] = update_ptr;
  assign update_pair_ptr[1] = ptr_inc(update_ptr);
  assign ftq_bp_update_valid[0] = (update_pair_ptr[0] != commit_ptr);
  assign ftq_bp_update_valid[1] = ftq_bp_update_valid[0] && (update_pair_ptr[1] != commit_ptr);
  assign update_step[0] = ftq_bp_update_valid[0] && bp_ftq_update_take != '0;
  assign update_step[1] = ftq_bp_update_valid[1] && bp_ftq_update_take >= 2'd2;

  always_comb begin
    update_ptr_next = update_ptr;
    if (update_step[1]) update_ptr_next = ptr_inc(update_pair_ptr[1]);
    else if (update_step[0]) update_ptr_next = update_pair_ptr[1];
    commit_ptr_next = commit_ptr;
    if (commit_fire[1]) commit_ptr_next = ptr_inc(commit_pair_ptr[1]);
    else if (commit_fire[0]) commit_ptr_next = commit_pair_ptr[1];
    alloc_ptr_next = alloc_ptr;
    fetch_ptr_next = fetch_ptr;
    prefetch_ptr_next = prefetch_ptr;
    if (rec_ftq_flush) begin
      alloc_ptr_next = last_live_next ? ptr_inc(ptr_from(last_idx_next, commit_ptr)) :
          commit_ptr_next;
      fetch_ptr_next = alloc_ptr_next;
      prefetch_ptr_next = alloc_ptr_next;
    end else if (rec_ftq_drop_valid) begin
      alloc_ptr_next = ptr_from(rec_ftq_drop_idx, commit_ptr);
      if (!drop_empty) alloc_ptr_next = ptr_inc(alloc_ptr_next);
      fetch_ptr_next = alloc_ptr_next;
      prefetch_ptr_next = alloc_ptr_next;
    end else begin
      // The older override wins, and the pointer moves to the entry after it
      if (pred_override[0]) begin
        alloc_ptr_next = ptr_inc(ptr_from(bp_ftq_pred_s2[0].ftq_idx, commit_ptr));
      end else if (pred_override[1]) begin
        alloc_ptr_next = ptr_inc(ptr_from(bp_ftq_pred_s2[1].ftq_idx, commit_ptr));
      end else if (alloc_write[1]) begin
        alloc_ptr_next = ptr_inc(alloc_pair_ptr[1]);
      end else if (alloc_write[0]) begin
        alloc_ptr_next = alloc_pair_ptr[1];
      end
      if (fetch_fire) fetch_ptr_next = ptr_inc(fetch_ptr);
      // Fetch drags the prefetch pointer along when both point at its block.
      if (prefetch_fire || (fetch_fire && prefetch_ptr == fetch_ptr)) begin
        prefetch_ptr_next = ptr_inc(prefetch_ptr);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_ptr <= '0;
      commit_ptr <= '0;
      fetch_ptr <= '0;
      prefetch_ptr <= '0;
      alloc_ptr <= '0;
    end else begin
      update_ptr <= update_ptr_next;
      commit_ptr <= commit_ptr_next;
      fetch_ptr <= fetch_ptr_next;
      prefetch_ptr <= prefetch_ptr_next;
      alloc_ptr <= alloc_ptr_next;
    end
  end

  // FETCH ROW
  always_comb begin
    fetch_row_next = fetch_row;
    if (rec_ftq_flush || rec_ftq_drop_valid) fetch_row_next = ENTRIES'(1) << alloc_ptr_next.idx;
    else if (fetch_fire) fetch_row_next = fetch_next_row;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fetch_row <= ENTRIES'(1);
    else fetch_row <= fetch_row_next;
  end

  assign ftq_rec_commit_idx = commit_idx;
  assign ftq_rec_fetched = ptr_dist(fetch_ptr, commit_ptr);

  // The block a flush keeps, with this cycle's retirements and commits applied
  assign ftq_rec_flush_keep = last_live_next;
  assign ftq_rec_flush_idx = last_idx_next;

  // HISTORY CHECKPOINTS
  clw_ftq_idx_t ckpt_idx_q;
  logic [BLOCKS_PER_CYCLE-1:0][$bits(clw_hist_ckpt_t)-1:0] ckpt_write_data;
  clw_ftq_idx_t [BLOCKS_PER_CYCLE-1:0] ckpt_write_idx;
  // A recovery reads one checkpoint, so the second read port stays idle.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BLOCKS_PER_CYCLE-1:0][$bits(clw_hist_ckpt_t)-1:0] ckpt_read_data;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int b = 0; b < BLOCKS_PER_CYCLE; b++) begin
      ckpt_write_idx[b]  = bp_ftq_alloc_s0.ckpt[b].ftq_idx;
      ckpt_write_data[b] = bp_ftq_alloc_s0.ckpt[b].ckpt;
    end
  end

  clw_ftq_bank_ram #(
      .ENTRIES(ENTRIES),
      .WIDTH  ($bits(clw_hist_ckpt_t))
  ) u_ckpt_ram (
      .clk    (clk),
      .wr_en  (ckpt_write),
      .wr_idx (ckpt_write_idx),
      .wr_data(ckpt_write_data),
      .rd_en  ({1'b0, rec_ftq_ckpt_read}),
      .rd_idx ({clw_ftq_idx_t'(0), rec_ftq_ckpt_idx}),
      .rd_data(ckpt_read_data)
  );

  assign ftq_rec_ckpt = ckpt_read_data[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ckpt_idx_q <= '0;
    else if (rec_ftq_ckpt_read) ckpt_idx_q <= rec_ftq_ckpt_idx;
  end

  // Block end after the cut of the request cycle
  assign ftq_rec_window = entry_start_pc[ckpt_idx_q][XLEN-1:5];
  assign ftq_rec_end_offset = entry_end_offset[ckpt_idx_q];
  assign ftq_rec_end_taken = entry_end_taken[ckpt_idx_q];
  assign ftq_rec_end_kind = entry_end_kind[ckpt_idx_q];
  assign ftq_rec_end_target = entry_end_target[ckpt_idx_q];

  // UPDATE PAYLOAD
  // Fields that only the update reads sit in the banked RAM. Each bank reads
  // its entry of the next update pair in every cycle, so the rows of the
  // update pointer and of the entry after it are always on the outputs.
  typedef struct packed {
    clw_slot_t [BTB_SLOTS-1:0] slots;
    clw_bp_meta_t meta;
    logic btb_hit;
    logic [1:0] btb_way;
  } ftq_payload_t;

  ftq_payload_t [BLOCKS_PER_CYCLE-1:0] payload_write;
  ftq_payload_t [BLOCKS_PER_CYCLE-1:0] payload_read;
  clw_ftq_idx_t [BLOCKS_PER_CYCLE-1:0] payload_write_idx;
  clw_ftq_idx_t [BLOCKS_PER_CYCLE-1:0] payload_read_idx;
  clw_ftq_idx_t [BLOCKS_PER_CYCLE-1:0] update_pair_idx;

  always_comb begin
    for (int b = 0; b < BLOCKS_PER_CYCLE; b++) begin
      payload_write[b].slots = bp_ftq_pred_s2[b].slots;
      payload_write[b].meta = bp_ftq_pred_s2[b].meta;
      payload_write[b].btb_hit = bp_ftq_pred_s2[b].btb_hit;
      payload_write[b].btb_way = bp_ftq_pred_s2[b].btb_way;
      payload_write_idx[b] = bp_ftq_pred_s2[b].ftq_idx;
      update_pair_idx[b] = update_pair_ptr[b].idx;
    end
  end

  assign payload_read_idx[0] = update_ptr_next.idx;
  assign payload_read_idx[1] = ptr_inc(update_ptr_next).idx;

  clw_ftq_bank_ram #(
      .ENTRIES(ENTRIES),
      .WIDTH  ($bits(ftq_payload_t))
  ) u_payload_ram (
      .clk    (clk),
      .wr_en  (pred_write),
      .wr_idx (payload_write_idx),
      .wr_data(payload_write),
      .rd_en  ('1),
      .rd_idx (payload_read_idx),
      .rd_data(payload_read)
  );

  // UPDATE ROWS
  // The block ends and slot outcomes of the update pair decide the
  // predictor's update take in the same cycle, so they are read through a
  // one-hot copy of the update pointer and the same row rotated by one. The
  // binary index fans out to every field of the row and cost that path its
  // slack.
  typedef struct packed {
    logic [BTB_SLOTS-1:0] slot_exec;
    logic [BTB_SLOTS-1:0] slot_taken;
    logic [BTB_SLOTS-1:0] slot_false;
    clw_offset_t end_offset;
    logic end_taken;
    clw_cti_kind_e end_kind;
  } update_end_t;

  logic [ENTRIES-1:0] update_row;  // one-hot, the update pointer
  logic [BLOCKS_PER_CYCLE-1:0][ENTRIES-1:0] update_pair_row;
  update_end_t [ENTRIES-1:0] entry_update_end;
  update_end_t [BLOCKS_PER_CYCLE-1:0] update_end;

  assign update_pair_row[0] = update_row;
  assign update_pair_row[1] = {update_row[ENTRIES-2:0], update_row[ENTRIES-1]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) update_row <= ENTRIES'(1);
    else if (update_step[1])
      update_row <= {update_row[ENTRIES-3:0], update_row[ENTRIES-1:ENTRIES-2]};
    else if (update_step[0]) update_row <= update_pair_row[1];
  end

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      entry_update_end[e].slot_exec  = slot_exec[e];
      entry_update_end[e].slot_taken = slot_taken[e];
      entry_update_end[e].slot_false = slot_false[e];
      entry_update_end[e].end_offset = entry_end_offset[e];
      entry_update_end[e].end_taken  = entry_end_taken[e];
      entry_update_end[e].end_kind   = entry_end_kind[e];
    end
    for (int p = 0; p < BLOCKS_PER_CYCLE; p++) begin
      for (int b = 0; b < $bits(update_end_t); b++) begin
        logic [ENTRIES-1:0] column;
        for (int e = 0; e < ENTRIES; e++)
        column[e] = update_pair_row[p][e] && entry_update_end[e][b];
        update_end[p][b] = |column;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < BLOCKS_PER_CYCLE; p++) begin
      ftq_bp_update[p].ftq_idx = update_pair_idx[p];
      ftq_bp_update[p].start_pc = entry_start_pc[update_pair_idx[p]];
      ftq_bp_update[p].meta = payload_read[p].meta;
      ftq_bp_update[p].slots = payload_read[p].slots;
      ftq_bp_update[p].btb_hit = payload_read[p].btb_hit;
      ftq_bp_update[p].btb_way = payload_read[p].btb_way;
      ftq_bp_update[p].slot_exec = update_end[p].slot_exec;
      ftq_bp_update[p].slot_taken = update_end[p].slot_taken;
      ftq_bp_update[p].slot_false = update_end[p].slot_false;
      ftq_bp_update[p].end_offset = update_end[p].end_offset;
      ftq_bp_update[p].end_taken = update_end[p].end_taken;
      ftq_bp_update[p].end_kind = update_end[p].end_kind;
      ftq_bp_update[p].end_target = entry_end_target[update_pair_idx[p]];
    end
  end

endmodule
