// Port rules and pointer order of the FTQ, for the SymbiYosys proof.
module clw_ftq_order_formal
  import clw_pkg::*;
#(
    parameter int unsigned ENTRIES = 4
) (
    input logic clk,
    input logic rst_n,
    input logic ifu_init_done,

    input logic         [     FTQ_IDX_WIDTH:0] update_ptr,
    input logic         [     FTQ_IDX_WIDTH:0] commit_ptr,
    input logic         [     FTQ_IDX_WIDTH:0] fetch_ptr,
    input logic         [         ENTRIES-1:0] fetch_row,
    input logic         [     FTQ_IDX_WIDTH:0] prefetch_ptr,
    input logic         [     FTQ_IDX_WIDTH:0] alloc_ptr,
    input logic         [BLOCKS_PER_CYCLE-1:0] alloc_write,
    input logic         [         ENTRIES-1:0] entry_final,
    input logic         [BLOCKS_PER_CYCLE-1:0] commit_fire,
    input clw_ftq_idx_t [BLOCKS_PER_CYCLE-1:0] commit_pair_idx,
    input logic                                last_live,
    input clw_ftq_idx_t                        last_idx,
    input logic                                last_live_next,
    input clw_ftq_idx_t                        last_idx_next,

    input clw_ftq_pred_t       [BLOCKS_PER_CYCLE-1:0] bp_ftq_pred_s2,
    input clw_ftq_alloc_pair_t                        bp_ftq_alloc_s0,
    input clw_retire_t         [    RETIRE_LANES-1:0] retire,
    input logic                                       rec_ftq_flush,
    input logic                                       rec_ftq_drop_valid,
    input clw_ftq_idx_t                               rec_ftq_drop_idx,
    input clw_early_redirect_t                        rec_ftq_early
);

  localparam int unsigned COUNT_WIDTH = FTQ_IDX_WIDTH + 1;

  typedef logic [COUNT_WIDTH-1:0] count_t;

  function automatic count_t ptr_distance(logic [FTQ_IDX_WIDTH:0] younger,
                                          logic [FTQ_IDX_WIDTH:0] older);
    count_t y;
    count_t o;
    y = COUNT_WIDTH'(younger[FTQ_IDX_WIDTH-1:0]);
    o = COUNT_WIDTH'(older[FTQ_IDX_WIDTH-1:0]);
    if (younger[FTQ_IDX_WIDTH] == older[FTQ_IDX_WIDTH]) return y - o;
    return y + COUNT_WIDTH'(ENTRIES) - o;
  endfunction

  function automatic count_t age(clw_ftq_idx_t idx, clw_ftq_idx_t base);
    if (idx >= base) return COUNT_WIDTH'(idx) - COUNT_WIDTH'(base);
    return COUNT_WIDTH'(idx) + COUNT_WIDTH'(ENTRIES) - COUNT_WIDTH'(base);
  endfunction

  clw_ftq_idx_t commit_idx;
  count_t fetched;
  clw_ftq_idx_t fetch_idx;
  count_t prefetch_ahead;
  logic started = 1'b0;
  logic redirect_q = 1'b0;

  assign commit_idx = commit_ptr[FTQ_IDX_WIDTH-1:0];
  assign fetched = ptr_distance(fetch_ptr, commit_ptr);
  assign fetch_idx = fetch_ptr[FTQ_IDX_WIDTH-1:0];
  assign prefetch_ahead = ptr_distance(prefetch_ptr, fetch_ptr);

  // Reset in the first cycle only
  always_ff @(posedge clk) started <= 1'b1;

  always_ff @(posedge clk) redirect_q <= rst_n && (rec_ftq_flush || rec_ftq_drop_valid);

  always_comb begin
    if (!started)
      assume (!rst_n);
      else assume (rst_n);
  end

  // PORT RULES
  // Retirements name fetched blocks in order, and a redirect never names a
  // block older than the last retired micro-op.
  always_comb begin
    if (rst_n) begin
      for (int lane = 0; lane < RETIRE_LANES; lane++) begin
        if (retire[lane].valid) begin
          assume (retire[lane].ftq_idx < FTQ_IDX_WIDTH'(ENTRIES));
          assume (age(retire[lane].ftq_idx, commit_idx) < fetched);
          if (last_live)
            assume (age(retire[lane].ftq_idx, commit_idx) >= age(last_idx, commit_idx));
          // A block commits only after its last micro-op retired
          for (int b = 0; b < BLOCKS_PER_CYCLE; b++) begin
            if (commit_fire[b]) assume (retire[lane].ftq_idx != commit_pair_idx[b]);
          end
          for (int later = lane + 1; later < RETIRE_LANES; later++) begin
            if (retire[later].valid) begin
              assume (age(retire[later].ftq_idx, commit_idx) >=
                      age(retire[lane].ftq_idx, commit_idx));
            end
          end
        end
      end
      if (rec_ftq_drop_valid) begin
        assume (rec_ftq_drop_idx < FTQ_IDX_WIDTH'(ENTRIES));
        assume (age(rec_ftq_drop_idx, commit_idx) < fetched);
        if (last_live_next)
          assume (age(rec_ftq_drop_idx, commit_idx) >= age(last_idx_next, commit_idx));
        // Also when both commits of the cycle take every retired block
        if (last_live) assume (age(rec_ftq_drop_idx, commit_idx) >= age(last_idx, commit_idx));
        assume (!rec_ftq_flush);
      end
      for (int b = 0; b < BLOCKS_PER_CYCLE; b++) begin
        if (bp_ftq_pred_s2[b].valid) assume (bp_ftq_pred_s2[b].ftq_idx < FTQ_IDX_WIDTH'(ENTRIES));
        if (bp_ftq_alloc_s0.ckpt[b].valid)
          assume (bp_ftq_alloc_s0.ckpt[b].ftq_idx < FTQ_IDX_WIDTH'(ENTRIES));
      end
      if (rec_ftq_early.valid) begin
        assume (rec_ftq_drop_valid && rec_ftq_early.ftq_idx == rec_ftq_drop_idx);
        // An empty block has no micro-op, so it is younger than every retired one
        if (rec_ftq_early.empty && last_live)
          assume (age(rec_ftq_drop_idx, commit_idx) > age(last_idx, commit_idx));
        if (rec_ftq_early.empty && last_live_next)
          assume (age(rec_ftq_drop_idx, commit_idx) > age(last_idx_next, commit_idx));
      end
    end
  end

  // POINTER ORDER
  always_comb begin
    if (started) begin
      assert (update_ptr[FTQ_IDX_WIDTH-1:0] < FTQ_IDX_WIDTH'(ENTRIES));
      assert (commit_ptr[FTQ_IDX_WIDTH-1:0] < FTQ_IDX_WIDTH'(ENTRIES));
      assert (fetch_ptr[FTQ_IDX_WIDTH-1:0] < FTQ_IDX_WIDTH'(ENTRIES));
      assert (prefetch_ptr[FTQ_IDX_WIDTH-1:0] < FTQ_IDX_WIDTH'(ENTRIES));
      assert (alloc_ptr[FTQ_IDX_WIDTH-1:0] < FTQ_IDX_WIDTH'(ENTRIES));
      assert (ptr_distance(commit_ptr, update_ptr) <= ptr_distance(fetch_ptr, update_ptr));
      assert (ptr_distance(fetch_ptr, update_ptr) <= ptr_distance(prefetch_ptr, update_ptr));
      assert (ptr_distance(prefetch_ptr, update_ptr) <= ptr_distance(alloc_ptr, update_ptr));
      assert (ptr_distance(alloc_ptr, update_ptr) <= COUNT_WIDTH'(ENTRIES));
      if (alloc_write[0]) assert (ptr_distance(alloc_ptr, update_ptr) < COUNT_WIDTH'(ENTRIES));
      if (alloc_write[1]) begin
        assert (alloc_write[0]);
        assert (ptr_distance(alloc_ptr, update_ptr) < COUNT_WIDTH'(ENTRIES - 1));
      end
      if (last_live) begin
        assert (last_idx < FTQ_IDX_WIDTH'(ENTRIES));
        assert (age(last_idx, commit_idx) < fetched);
      end
    end
  end

  // RETIRED BEFORE COMMIT
  // A committing block, or a block younger than it, has a retired micro-op.
  // An entry's mark is cleared when it is allocated again.
  logic [ENTRIES-1:0] entry_retired = '0;
  logic [BLOCKS_PER_CYCLE-1:0] commit_after_retire;
  count_t alloc_ahead;
  clw_ftq_idx_t alloc_after;  // B's entry

  assign alloc_ahead = ptr_distance(alloc_ptr, commit_ptr);
  assign alloc_after = (alloc_ptr[FTQ_IDX_WIDTH-1:0] == FTQ_IDX_WIDTH'(ENTRIES - 1)) ? '0 :
      alloc_ptr[FTQ_IDX_WIDTH-1:0] + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_retired <= '0;
    end else begin
      if (alloc_write[0]) entry_retired[alloc_ptr[FTQ_IDX_WIDTH-1:0]] <= 1'b0;
      if (alloc_write[1]) entry_retired[alloc_after] <= 1'b0;
      for (int lane = 0; lane < RETIRE_LANES; lane++) begin
        if (ifu_init_done && retire[lane].valid) entry_retired[retire[lane].ftq_idx] <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int b = 0; b < BLOCKS_PER_CYCLE; b++) begin
      commit_after_retire[b] = 1'b0;
      for (int e = 0; e < ENTRIES; e++) begin
        if (age(
                FTQ_IDX_WIDTH'(e), commit_idx
            ) >= count_t'(b) && age(
                FTQ_IDX_WIDTH'(e), commit_idx
            ) < alloc_ahead && entry_retired[e]) begin
          commit_after_retire[b] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (started) begin
      if (commit_fire[1]) assert (commit_fire[0]);
      if (last_live) assert (entry_retired[last_idx]);
      for (int b = 0; b < BLOCKS_PER_CYCLE; b++) begin
        if (commit_fire[b]) assert (commit_after_retire[b]);
      end
    end
  end

  // FETCH ROW
  always_comb begin
    if (started) assert (fetch_row == ENTRIES'(1) << fetch_idx);
  end

  // PREFETCHED BLOCKS
  // Prefetch passes only blocks whose s2 prediction is written, and s2
  // writes only blocks that are not final, so an s2 override that moves the
  // allocation pointer back never leaves it behind the prefetch pointer.
  always_comb begin
    if (started) begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (age(FTQ_IDX_WIDTH'(e), fetch_idx) < prefetch_ahead) assert (entry_final[e]);
      end
    end
  end

  // RESTART
  // A redirect puts fetch and prefetch at the restart block, which is the
  // next one allocated.
  always_comb begin
    if (started && redirect_q) begin
      assert (fetch_ptr == alloc_ptr);
      assert (prefetch_ptr == alloc_ptr);
    end
  end

endmodule

bind clw_ftq clw_ftq_order_formal #(
    .ENTRIES(ENTRIES)
) u_order_formal (
    .clk               (clk),
    .rst_n             (rst_n),
    .ifu_init_done     (ifu_init_done),
    .update_ptr        (update_ptr),
    .commit_ptr        (commit_ptr),
    .fetch_ptr         (fetch_ptr),
    .fetch_row         (fetch_row),
    .prefetch_ptr      (prefetch_ptr),
    .alloc_ptr         (alloc_ptr),
    .alloc_write       (alloc_write),
    .entry_final       (entry_final),
    .commit_fire       (commit_fire),
    .commit_pair_idx   (commit_pair_idx),
    .last_live         (last_live),
    .last_idx          (last_idx),
    .last_live_next    (last_live_next),
    .last_idx_next     (last_idx_next),
    .bp_ftq_pred_s2    (bp_ftq_pred_s2),
    .bp_ftq_alloc_s0   (bp_ftq_alloc_s0),
    .retire            (retire),
    .rec_ftq_flush     (rec_ftq_flush),
    .rec_ftq_drop_valid(rec_ftq_drop_valid),
    .rec_ftq_drop_idx  (rec_ftq_drop_idx),
    .rec_ftq_early     (rec_ftq_early)
);
