// Assertions on the FTQ pointers, its handshakes and the recovery requests.
module clw_ftq_checker
  import clw_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // Lint without --assert does not count reads inside assertions.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic ifu_init_done,

    input logic         [FTQ_IDX_WIDTH:0] update_ptr,
    input logic         [FTQ_ENTRIES-1:0] update_row,
    input logic         [FTQ_IDX_WIDTH:0] commit_ptr,
    input logic         [FTQ_IDX_WIDTH:0] fetch_ptr,
    input logic         [FTQ_ENTRIES-1:0] fetch_row,
    input logic         [FTQ_IDX_WIDTH:0] prefetch_ptr,
    input logic         [FTQ_IDX_WIDTH:0] alloc_ptr,
    input logic         [FTQ_ENTRIES-1:0] entry_final,
    input logic                           last_live,
    input clw_ftq_idx_t                   last_idx,
    input logic                           last_live_next,
    input clw_ftq_idx_t                   last_idx_next,

    input clw_ftq_alloc_pair_t                        bp_ftq_alloc_s0,
    input clw_block_count_t                           ftq_bp_room,
    input logic                [BLOCKS_PER_CYCLE-1:0] alloc_write,
    input logic                [BLOCKS_PER_CYCLE-1:0] ckpt_write,
    input clw_ftq_pred_t       [BLOCKS_PER_CYCLE-1:0] bp_ftq_pred_s2,
    input logic                [BLOCKS_PER_CYCLE-1:0] pred_write,
    input logic                [BLOCKS_PER_CYCLE-1:0] ftq_bp_update_valid,
    input clw_bp_update_t      [BLOCKS_PER_CYCLE-1:0] ftq_bp_update,
    input clw_block_count_t                           bp_ftq_update_take,
    input clw_bp_commit_t      [BLOCKS_PER_CYCLE-1:0] ftq_bp_commit,
    input logic                                       ftq_fetch_valid,
    input clw_ftq_fetch_t                             ftq_fetch_block,
    input logic                                       fetch_ftq_ready,
    input logic                                       ftq_icache_prefetch_valid,
    input clw_ftq_idx_t                               ftq_icache_prefetch_idx,

    input clw_retire_t [RETIRE_LANES-1:0] retire,

    input logic rec_ftq_hold,
    input logic rec_ftq_flush,
    input logic rec_ftq_drop_valid,
    input clw_ftq_idx_t rec_ftq_drop_idx,
    input clw_early_redirect_t rec_ftq_early
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned COUNT_WIDTH = FTQ_IDX_WIDTH + 1;

  function automatic logic [COUNT_WIDTH-1:0] ptr_distance(logic [FTQ_IDX_WIDTH:0] younger,
                                                          logic [FTQ_IDX_WIDTH:0] older);
    logic [COUNT_WIDTH-1:0] y;
    logic [COUNT_WIDTH-1:0] o;
    y = COUNT_WIDTH'(younger[FTQ_IDX_WIDTH-1:0]);
    o = COUNT_WIDTH'(older[FTQ_IDX_WIDTH-1:0]);
    if (younger[FTQ_IDX_WIDTH] == older[FTQ_IDX_WIDTH]) return y - o;
    return y + COUNT_WIDTH'(FTQ_ENTRIES) - o;
  endfunction

  function automatic logic [COUNT_WIDTH-1:0] age(clw_ftq_idx_t idx, clw_ftq_idx_t base);
    if (idx >= base) return COUNT_WIDTH'(idx) - COUNT_WIDTH'(base);
    return COUNT_WIDTH'(idx) + COUNT_WIDTH'(FTQ_ENTRIES) - COUNT_WIDTH'(base);
  endfunction

  // Assertions sample a flopped copy of reset, because a synchronous use of
  // rst_n itself trips the asynchronous-reset lint rule in the bound unit.
  logic active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) active_q <= 1'b0;
    else active_q <= 1'b1;
  end

  logic [COUNT_WIDTH-1:0] commit_count;
  logic [COUNT_WIDTH-1:0] fetch_count;
  logic [COUNT_WIDTH-1:0] prefetch_count;
  logic [COUNT_WIDTH-1:0] alloc_count;
  logic pointers_in_range;
  logic pointers_ordered;
  logic [COUNT_WIDTH-1:0] prefetch_ahead;
  logic prefetched_final;  // every block from fetch to prefetch is final

  assign commit_count = ptr_distance(commit_ptr, update_ptr);
  assign fetch_count = ptr_distance(fetch_ptr, update_ptr);
  assign prefetch_count = ptr_distance(prefetch_ptr, update_ptr);
  assign alloc_count = ptr_distance(alloc_ptr, update_ptr);
  assign pointers_in_range = update_ptr[FTQ_IDX_WIDTH-1:0] < FTQ_IDX_WIDTH'(FTQ_ENTRIES)
      && commit_ptr[FTQ_IDX_WIDTH-1:0] < FTQ_IDX_WIDTH'(FTQ_ENTRIES)
      && fetch_ptr[FTQ_IDX_WIDTH-1:0] < FTQ_IDX_WIDTH'(FTQ_ENTRIES)
      && prefetch_ptr[FTQ_IDX_WIDTH-1:0] < FTQ_IDX_WIDTH'(FTQ_ENTRIES)
      && alloc_ptr[FTQ_IDX_WIDTH-1:0] < FTQ_IDX_WIDTH'(FTQ_ENTRIES);

  assign prefetch_ahead = ptr_distance(prefetch_ptr, fetch_ptr);

  always_comb begin
    prefetched_final = 1'b1;
    for (int e = 0; e < FTQ_ENTRIES; e++) begin
      if (age(FTQ_IDX_WIDTH'(e), fetch_ptr[FTQ_IDX_WIDTH-1:0]) < prefetch_ahead) begin
        if (!entry_final[e]) prefetched_final = 1'b0;
      end
    end
  end

  assign pointers_ordered = commit_count <= fetch_count && fetch_count <= prefetch_count
      && prefetch_count <= alloc_count
      && alloc_count <= COUNT_WIDTH'(FTQ_ENTRIES);

  // POINTER ORDER
  a_pointers_in_range :
  assert property (@(posedge clk) disable iff (!active_q) pointers_in_range)
  else $error("FTQ pointer index past the last entry");

  a_pointers_ordered :
  assert property (@(posedge clk) disable iff (!active_q) pointers_ordered)
  else $error("FTQ pointers out of order (update, commit, fetch, prefetch, allocation)");

  a_prefetched_final :
  assert property (@(posedge clk) disable iff (!active_q) prefetched_final)
  else $error("FTQ prefetch pointer passed a block before its s2 prediction");

  a_restart_pointers :
  assert property (@(posedge clk) disable iff (!active_q)
    rec_ftq_flush || rec_ftq_drop_valid |=> fetch_ptr == alloc_ptr && prefetch_ptr == alloc_ptr)
  else $error("FTQ fetch or prefetch pointer not at the restart block after a redirect");

  a_last_retired_fetched :
  assert property (@(posedge clk) disable iff (!active_q)
    last_live |-> last_idx < FTQ_IDX_WIDTH'(FTQ_ENTRIES)
        && age(
      last_idx, commit_ptr[FTQ_IDX_WIDTH-1:0]
  ) < fetch_count - commit_count)
  else $error("last retired micro-op outside the fetched uncommitted blocks");

  // FREEING
  a_alloc_free_entry :
  assert property (@(posedge clk) disable iff (!active_q)
    alloc_write[0] |-> alloc_count < COUNT_WIDTH'(FTQ_ENTRIES))
  else $error("FTQ entry reused before its update was accepted");

  a_alloc_pair_free :
  assert property (@(posedge clk) disable iff (!active_q)
    alloc_write[1] |-> alloc_write[0] && alloc_count < COUNT_WIDTH'(FTQ_ENTRIES - 1))
  else $error("FTQ allocated B without a second free entry");

  logic [COUNT_WIDTH-1:0] update_step;

  assign update_step = ftq_bp_update_valid[0] && bp_ftq_update_take != '0 ?
      COUNT_WIDTH'(bp_ftq_update_take) : '0;

  a_update_moves_on_take :
  assert property (@(posedge clk) disable iff (!active_q) ptr_distance(
      update_ptr, $past(update_ptr)
  ) == $past(
      update_step
  ))
  else $error("FTQ update pointer moved by other than the accepted updates");

  a_update_take_offered :
  assert property (@(posedge clk) disable iff (!active_q)
    bp_ftq_update_take <= 2'd2 && (bp_ftq_update_take != 2'd2 || ftq_bp_update_valid[1])
        && (bp_ftq_update_take == '0 || ftq_bp_update_valid[0]))
  else $error("update take past the blocks the FTQ offered");

  a_update_row :
  assert property (@(posedge clk) disable iff (!active_q)
    update_row == FTQ_ENTRIES'(1) << update_ptr[FTQ_IDX_WIDTH-1:0])
  else $error("FTQ one-hot update row does not match the update pointer");

  a_fetch_row :
  assert property (@(posedge clk) disable iff (!active_q)
    fetch_row == FTQ_ENTRIES'(1) << fetch_ptr[FTQ_IDX_WIDTH-1:0])
  else $error("FTQ one-hot fetch row does not match the fetch pointer");

  a_update_pending :
  assert property (@(posedge clk) disable iff (!active_q)
    ftq_bp_update_valid[0] == (update_ptr != commit_ptr)
        && ftq_bp_update_valid[1] == (commit_count >= COUNT_WIDTH'(2)))
  else $error("FTQ update valid does not match the committed blocks");

  a_update_pair_order :
  assert property (@(posedge clk) disable iff (!active_q)
    ftq_bp_update_valid[0] |-> ftq_bp_update[0].ftq_idx == update_ptr[FTQ_IDX_WIDTH-1:0]
        && ftq_bp_update[1].ftq_idx == clw_ftq_idx_next(
      ftq_bp_update[0].ftq_idx
  ))
  else $error("FTQ update pair is not the update entry and the one after it");

  logic [COUNT_WIDTH-1:0] commit_step;

  assign commit_step = COUNT_WIDTH'(ftq_bp_commit[0].valid) + COUNT_WIDTH'(ftq_bp_commit[1].valid);

  a_commit_step :
  assert property (@(posedge clk) disable iff (!active_q) ptr_distance(
      commit_ptr, $past(commit_ptr)
  ) == $past(
      commit_step
  ))
  else $error("FTQ commit pointer moved by other than its commits");

  a_commit_in_order :
  assert property (@(posedge clk) disable iff (!active_q)
    ftq_bp_commit[1].valid |-> ftq_bp_commit[0].valid)
  else $error("FTQ committed the second block without the first");

  a_commit_live :
  assert property (@(posedge clk) disable iff (!active_q)
    ftq_bp_commit[0].valid |-> last_live && commit_ptr != alloc_ptr)
  else $error("FTQ committed with no retired block");

  // RETIRED BEFORE COMMIT
  // An entry is marked when a micro-op of it retires and cleared when it is
  // allocated again. A committing block must be marked, or a younger one.
  logic [FTQ_ENTRIES-1:0] entry_retired;
  logic [BLOCKS_PER_CYCLE-1:0] commit_after_retire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_retired <= '0;
    end else begin
      if (alloc_write[0]) entry_retired[alloc_ptr[FTQ_IDX_WIDTH-1:0]] <= 1'b0;
      if (alloc_write[1]) entry_retired[clw_ftq_idx_next(alloc_ptr[FTQ_IDX_WIDTH-1:0])] <= 1'b0;
      for (int lane = 0; lane < RETIRE_LANES; lane++) begin
        if (ifu_init_done && retire[lane].valid) entry_retired[retire[lane].ftq_idx] <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int b = 0; b < BLOCKS_PER_CYCLE; b++) begin
      commit_after_retire[b] = 1'b0;
      for (int e = 0; e < FTQ_ENTRIES; e++) begin
        if (age(
                FTQ_IDX_WIDTH'(e), commit_ptr[FTQ_IDX_WIDTH-1:0]
            ) >= COUNT_WIDTH'(b) && age(
                FTQ_IDX_WIDTH'(e), commit_ptr[FTQ_IDX_WIDTH-1:0]
            ) < alloc_count - commit_count && entry_retired[e]) begin
          commit_after_retire[b] = 1'b1;
        end
      end
    end
  end

  a_commit_after_retire :
  assert property (@(posedge clk) disable iff (!active_q)
    ftq_bp_commit[0].valid |-> commit_after_retire[0])
  else $error("FTQ committed a block before a micro-op of it or a younger block retired");

  a_second_commit_after_retire :
  assert property (@(posedge clk) disable iff (!active_q)
    ftq_bp_commit[1].valid |-> commit_after_retire[1])
  else $error("FTQ committed a second block before a micro-op of it or a younger block retired");

  // HANDSHAKES
  a_fetch_final :
  assert property (@(posedge clk) disable iff (!active_q)
    ftq_fetch_valid |-> entry_final[ftq_fetch_block.ftq_idx] && fetch_ptr != alloc_ptr)
  else $error("FTQ offered a block before its s2 prediction");

  a_prefetch_final :
  assert property (@(posedge clk) disable iff (!active_q)
    ftq_icache_prefetch_valid |-> entry_final[ftq_icache_prefetch_idx]
        && prefetch_ptr != alloc_ptr)
  else $error("FTQ offered a prefetch block before its s2 prediction");

  a_fetch_hold :
  assert property (@(posedge clk) disable iff (!active_q)
    ftq_fetch_valid && !fetch_ftq_ready && !rec_ftq_flush && !rec_ftq_drop_valid
    |=> ftq_fetch_valid && $stable(
      ftq_fetch_block
  ))
  else $error("FTQ withdrew or changed a fetch block that was not taken");

  a_update_hold :
  assert property (@(posedge clk) disable iff (!active_q)
    ftq_bp_update_valid[0] && bp_ftq_update_take == '0 |=> ftq_bp_update_valid[0] && $stable(
      ftq_bp_update[0]
  ))
  else $error("FTQ withdrew or changed an update that was not accepted");

  a_update_second_hold :
  assert property (@(posedge clk) disable iff (!active_q)
    ftq_bp_update_valid[1] && bp_ftq_update_take == 2'd1 |=> ftq_bp_update_valid[0]
        && ftq_bp_update[0] == $past(
      ftq_bp_update[1]
  ))
  else $error("FTQ changed the second update of a pair that took one block");

  // ALLOCATION PAIR
  logic [COUNT_WIDTH-1:0] free_count;

  assign free_count = COUNT_WIDTH'(FTQ_ENTRIES) - alloc_count;

  a_room :
  assert property (@(posedge clk) disable iff (!active_q)
    ftq_bp_room == (!ifu_init_done || rec_ftq_hold || free_count == '0 ? 2'd0 :
        free_count == COUNT_WIDTH'(1) ? 2'd1 : 2'd2))
  else $error("FTQ room does not match its free entries");

  a_alloc_respects_room :
  assert property (@(posedge clk) disable iff (!active_q)
    alloc_write[0] |-> bp_ftq_alloc_s0.count != '0 && ftq_bp_room != '0
        && (alloc_write[1] == (bp_ftq_alloc_s0.count >= 2'd2 && ftq_bp_room == 2'd2)))
  else $error("FTQ allocated past its room or the entries asked for");

  a_alloc_count_legal :
  assert property (@(posedge clk) disable iff (!active_q) bp_ftq_alloc_s0.count <= 2'd2)
  else $error("allocation count above two");

  a_ckpt_row_a :
  assert property (@(posedge clk) disable iff (!active_q)
    bp_ftq_alloc_s0.ckpt[1].valid && alloc_write[0] |->
      bp_ftq_alloc_s0.ckpt[1].ftq_idx == alloc_ptr[FTQ_IDX_WIDTH-1:0])
  else $error("checkpoint row of A does not name the allocated entry");

  a_ckpt_banks :
  assert property (@(posedge clk) disable iff (!active_q)
    ckpt_write == 2'b11 |->
      bp_ftq_alloc_s0.ckpt[0].ftq_idx[0] != bp_ftq_alloc_s0.ckpt[1].ftq_idx[0])
  else $error("two checkpoint rows of a cycle meet on one bank");

  a_pred_pair :
  assert property (@(posedge clk) disable iff (!active_q)
    pred_write == 2'b11 |->
      bp_ftq_pred_s2[1].ftq_idx == clw_ftq_idx_next(
      bp_ftq_pred_s2[0].ftq_idx
  ))
  else $error("two s2 records of a cycle are not consecutive entries");

  a_pred_drop_younger :
  assert property (@(posedge clk) disable iff (!active_q)
    bp_ftq_pred_s2[0].valid && bp_ftq_pred_s2[0].drop_younger |-> !pred_write[1])
  else $error("FTQ wrote the younger s2 record beside an older override");

  a_nothing_before_init :
  assert property (@(posedge clk) disable iff (!active_q)
    !ifu_init_done |-> alloc_write == '0 && !ftq_bp_commit[0].valid && !ftq_fetch_valid)
  else $error("FTQ moved before the init sweep ended");

  a_hold_stops_alloc :
  assert property (@(posedge clk) disable iff (!active_q) rec_ftq_hold |-> alloc_write == '0)
  else $error("FTQ allocated during recovery");

  // An empty block has no micro-op, so it is younger than every retired one
  logic [COUNT_WIDTH-1:0] empty_age;
  logic [COUNT_WIDTH-1:0] retired_age;

  assign empty_age   = age(rec_ftq_drop_idx, commit_ptr[FTQ_IDX_WIDTH-1:0]);
  assign retired_age = age(last_idx_next, commit_ptr[FTQ_IDX_WIDTH-1:0]);

  a_empty_unretired :
  assert property (@(posedge clk) disable iff (!active_q)
    rec_ftq_early.valid && rec_ftq_early.empty |->
      rec_ftq_drop_valid && rec_ftq_drop_idx == rec_ftq_early.ftq_idx
      && (!last_live_next || empty_age > retired_age))
  else $error("FTQ dropped an empty block that holds a retired micro-op");

  // COVERAGE
  c_full :
  cover property (@(posedge clk) disable iff (!active_q) alloc_count == COUNT_WIDTH'(FTQ_ENTRIES));
  c_full_flush :
  cover property (@(posedge clk) disable iff (!active_q)
    alloc_count == COUNT_WIDTH'(FTQ_ENTRIES) && rec_ftq_flush);
  c_update_stall :
  cover property (@(posedge clk) disable iff (!active_q)
    ftq_bp_update_valid[0] && bp_ftq_update_take == '0 && ftq_bp_room == '0);
  c_alloc_pair :
  cover property (@(posedge clk) disable iff (!active_q) alloc_write[1]);
  c_alloc_one_free :
  cover property (@(posedge clk) disable iff (!active_q)
    bp_ftq_alloc_s0.count == 2'd2 && alloc_write == 2'b01);
  c_pred_pair :
  cover property (@(posedge clk) disable iff (!active_q) pred_write == 2'b11);
  c_update_pair :
  cover property (@(posedge clk) disable iff (!active_q)
    ftq_bp_update_valid[1] && bp_ftq_update_take == 2'd2);
  c_empty_drop :
  cover property (@(posedge clk) disable iff (!active_q) rec_ftq_early.valid && rec_ftq_early.empty);
  c_two_commits :
  cover property (@(posedge clk) disable iff (!active_q) ftq_bp_commit[1].valid);
  c_two_commits_flush :
  cover property (@(posedge clk) disable iff (!active_q) ftq_bp_commit[1].valid && rec_ftq_flush);

endmodule

bind clw_ftq clw_ftq_checker u_ftq_checker (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .ifu_init_done            (ifu_init_done),
    .update_ptr               (update_ptr),
    .update_row               (update_row),
    .commit_ptr               (commit_ptr),
    .fetch_ptr                (fetch_ptr),
    .fetch_row                (fetch_row),
    .prefetch_ptr             (prefetch_ptr),
    .alloc_ptr                (alloc_ptr),
    .entry_final              (entry_final),
    .last_live                (last_live),
    .last_idx                 (last_idx),
    .last_live_next           (last_live_next),
    .last_idx_next            (last_idx_next),
    .bp_ftq_alloc_s0          (bp_ftq_alloc_s0),
    .ftq_bp_room              (ftq_bp_room),
    .alloc_write              (alloc_write),
    .ckpt_write               (ckpt_write),
    .bp_ftq_pred_s2           (bp_ftq_pred_s2),
    .pred_write               (pred_write),
    .ftq_bp_update_valid      (ftq_bp_update_valid),
    .ftq_bp_update            (ftq_bp_update),
    .bp_ftq_update_take       (bp_ftq_update_take),
    .ftq_bp_commit            (ftq_bp_commit),
    .ftq_fetch_valid          (ftq_fetch_valid),
    .ftq_fetch_block          (ftq_fetch_block),
    .fetch_ftq_ready          (fetch_ftq_ready),
    .ftq_icache_prefetch_valid(ftq_icache_prefetch_valid),
    .ftq_icache_prefetch_idx  (ftq_icache_prefetch_idx),
    .retire                   (retire),
    .rec_ftq_hold             (rec_ftq_hold),
    .rec_ftq_flush            (rec_ftq_flush),
    .rec_ftq_drop_valid       (rec_ftq_drop_valid),
    .rec_ftq_drop_idx         (rec_ftq_drop_idx),
    .rec_ftq_early            (rec_ftq_early)
);
