// Lookup, fill queue and single-copy checks bound into clw_uopc.
module clw_uopc_checker
  import clw_pkg::*;
  import clw_uopc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ftq_fetch_valid,
    input logic fetch_ftq_ready,
    input logic uopc_icache_valid,
    input logic icache_uopc_ready,
    input logic perf_uopc_hit,
    input logic perf_uopc_miss,
    input logic [UOPC_WAYS-1:0] look_head,
    input logic [UOPC_WAYS-1:0] look_middle,
    input logic [UOPC_WAYS-1:0] look_tail,
    input logic ahead_ready,
    input logic ahead_enter,
    input logic [UOPC_WAYS-1:0] ahead_entry_way,
    input logic [1:0] ahead_key_enter,  // by key, without and with the skip
    input logic [1:0][UOPC_WAYS-1:0] ahead_key_ways,
    input logic [1:0][UOPC_WAYS-1:0] ahead_window_ways,  // copies at halfwords 0 and 1
    input logic [4:0] look_count,
    input logic [UOPC_WAYS-1:0] read_ways,
    input logic [UOPC_WAYS-1:0] hit_ways,
    input logic [5:0] ahead_set,
    input logic decide_valid,
    input logic decide_bypass,
    input logic [UOPC_WAYS-1:0] decide_row_valid,
    input logic [UOPC_WAYS-1:0] decide_reveal,
    input logic [5:0] head_set,
    input logic row_loaded,
    input logic [5:0] row_set,
    input logic [5:0] read_set,
    input clw_uopc_tag_row_t read_row,
    input logic [UOPC_WAYS-1:0] read_valid,
    input clw_uopc_link_row_t read_links,
    input clw_uopc_rrpv_row_t read_rrpv,
    input logic read_bypass_odd,
    input clw_uopc_tag_row_t held_tags,
    input logic [UOPC_WAYS-1:0] held_valid,
    input clw_uopc_link_row_t held_links,
    input clw_uopc_rrpv_row_t held_rrpv,
    input logic held_bypass_odd,
    input logic write_valid,
    input logic write_live,
    input logic [5:0] write_set,
    input logic [$clog2(UOPC_WAYS)-1:0] victim,
    input logic [UOPC_WAYS-1:0] valid_q[UOPC_SETS],
    input logic [UOPC_WAYS-1:0] ram_read,
    input logic [5:0] ram_read_set[UOPC_WAYS],
    input logic rec_ifu_kill,
    input logic flush_valid,
    input logic push,
    input logic [1:0] queue_valid_q,
    input logic [1:0] queue_alone,
    input logic kill_last,
    input logic write_done,
    input logic queue_drop,
    input logic [4:0] queue_used_q,
    input logic [4:0] head_count,
    input logic [4:0] push_count,
    input logic [RENAME_LANES-1:0] wr_uopc_fill_valid,
    input logic col_active_q,
    input logic col_bad_q,
    input logic [4:0] col_count_q
);

  /* verilator lint_off SYNCASYNCNET */

  // ONE PATH PER BLOCK
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_ftq_ready |-> ftq_fetch_valid && (perf_uopc_hit != perf_uopc_miss))
  else $error("uopc took a block without exactly one hit or miss event");

  assert property (@(posedge clk) disable iff (!rst_n)
    !fetch_ftq_ready |-> !perf_uopc_hit && !perf_uopc_miss)
  else $error("uopc pulsed an event for a block it did not take");

  assert property (@(posedge clk) disable iff (!rst_n)
    uopc_icache_valid && icache_uopc_ready |-> fetch_ftq_ready && perf_uopc_miss)
  else $error("uopc passed a block to the I-cache that it did not take as a miss");

  assert property (@(posedge clk) disable iff (!rst_n) perf_uopc_hit |-> !uopc_icache_valid)
  else $error("uopc offered a hit block to the I-cache");

  // SINGLE COPY
  // Each position of a copy is held by one line, so a second line at any
  // position is a second copy of the start.
  assert property (@(posedge clk) disable iff (!rst_n) ftq_fetch_valid && ahead_ready |-> $onehot0(
      look_head
  ) && $onehot0(
      look_middle
  ) && $onehot0(
      look_tail
  ))
  else $error("uopc lookup matches two copies of one start");

  // FILL QUEUE
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !(queue_valid_q[1] && !write_done))
  else $error("uopc fill queue overflows");

  // A kill keeps the queued blocks and releases them, and csr_priv may
  // change in a flush cycle, so no block is queued then.
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_valid_q[0] && !write_done && !queue_drop |=> queue_valid_q[0])
  else $error("uopc fill queue lost a block that it did not write");

  assert property (@(posedge clk) disable iff (!rst_n)
    rec_ifu_kill && !queue_drop |=> queue_alone == queue_valid_q)
  else $error("uopc queued block still waits to share a line after a kill");

  // The held lanes and the queue's release take a kill in the next cycle
  // from the flush or mispredict redirect that follows it.
  assert property (@(posedge clk) disable iff (!rst_n) rec_ifu_kill |=> kill_last)
  else $error("uopc saw no flush or mispredict redirect after a kill");

  assert property (@(posedge clk) disable iff (!rst_n) !rec_ifu_kill |=> !kill_last)
  else $error("uopc saw a flush or mispredict redirect without a kill before it");

  assert property (@(posedge clk) disable iff (!rst_n) push |-> !flush_valid)
  else $error("uopc queued a block in a flush cycle");

  // The look-ahead adds the lines that a last line shows without their
  // valid bits, so every one of them must be valid.
  assert property (@(posedge clk) disable iff (!rst_n)
    decide_valid |-> (decide_reveal & ~decide_row_valid) == '0)
  else $error("uopc last line shows a line that is not valid");

  // LINE WRITE PIPELINE
  assert property (@(posedge clk) disable iff (!rst_n)
    decide_valid || decide_bypass |-> row_loaded && (row_set == head_set))
  else $error("uopc decided a line on the row of another set");

  // A row read again in the next cycle must equal the registered row with
  // the hit of the cycle before, which checks every correction at the edge.
  assert property (@(posedge clk) disable iff (!rst_n) row_loaded && (read_set == row_set) |->
    (held_tags == read_row) && (held_valid == read_valid) && (held_links == read_links) &&
    (held_rrpv == read_rrpv) && (held_bypass_odd == read_bypass_odd))
  else $error("uopc registered row differs from the set it was read from");

  assert property (@(posedge clk) disable iff (!rst_n) write_valid |=> valid_q[$past(
      write_set
  )][$past(
      victim
  )] == $past(
      write_live
  ))
  else $error("uopc written line valid bit differs from its eviction and flush check");

  assert property (@(posedge clk) disable iff (!rst_n) decide_valid |=> write_valid)
  else $error("uopc decided line not written in the next cycle");

  assert property (@(posedge clk) disable iff (!rst_n) !decide_valid |=> !write_valid)
  else $error("uopc wrote a line that was not decided in the cycle before");

  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> !ram_read[victim])
  else $error("uopc line write meets a read of its way");

  assert property (@(posedge clk) disable iff (!rst_n) perf_uopc_hit && write_valid |-> !hit_ways[victim])
  else $error("uopc hit reads the way written in its cycle");

  for (genvar way = 0; way < UOPC_WAYS; way++) begin : g_read
    assert property (@(posedge clk) disable iff (!rst_n)
      read_ways[way] && !(write_valid && (victim == way)) |->
        ram_read[way] && (ram_read_set[way] == ahead_set))
    else $error("uopc data macro of a held way not read at the look-ahead set");
  end

  // LOOK-AHEAD
  assert property (@(posedge clk) disable iff (!rst_n) (hit_ways & ~read_ways) == '0)
  else $error("uopc hit takes a way that the data macros do not read");

  assert property (@(posedge clk) disable iff (!rst_n) perf_uopc_hit |-> ahead_ready)
  else $error("uopc hit without the look-ahead matches of the block");

  // ENTRY AT A LATER START
  assert property (@(posedge clk) disable iff (!rst_n) perf_uopc_hit && ahead_enter |-> $onehot(
      ahead_entry_way
  ) && ((ahead_entry_way & ~hit_ways) == '0) && (look_count != '0))
  else $error("uopc entered hit without one entry line among the lines it reads");

  // An entered key takes the lines of exactly one window copy, the one at
  // halfword 1 only while no line of the one at halfword 0 matches.
  for (genvar variant = 0; variant < 2; variant++) begin : g_enter
    assert property (@(posedge clk) disable iff (!rst_n) ahead_key_enter[variant] |->
      (ahead_key_ways[variant] == ahead_window_ways[0]) ||
      ((ahead_key_ways[variant] == ahead_window_ways[1]) && (ahead_window_ways[0] == '0)))
    else $error("uopc look-ahead enters lines other than those of its window copy");
  end

  assert property (@(posedge clk) disable iff (!rst_n) (queue_valid_q == 2'b10) == 1'b0)
  else $error("uopc fill queue holds a second block without a head");

  assert property (@(posedge clk) disable iff (!rst_n) (queue_alone & ~queue_valid_q) == '0)
  else $error("uopc fill queue marks an empty entry");

  assert property (@(posedge clk) disable iff (!rst_n)
    push |-> (push_count != '0) && (push_count <= 5'(UOPC_BLOCK_UOPS)))
  else $error("uopc queued a block of no or more than 16 micro-ops");

  assert property (@(posedge clk) disable iff (!rst_n) queue_valid_q[0] |-> queue_used_q < head_count)
  else $error("uopc fill queue head has written past its last micro-op");

  assert property (@(posedge clk) disable iff (!rst_n) decide_valid |-> queue_valid_q[0] && !queue_drop)
  else $error("uopc wrote a line without a head block or while the queue is emptied");

  // FILL BUFFER
  assert property (@(posedge clk) disable iff (!rst_n)
    (wr_uopc_fill_valid & (wr_uopc_fill_valid + 1'b1)) == '0)
  else $error("uopc fill lanes are not packed from lane 0");

  // The count wraps past 31, so a long block must be marked before that.
  assert property (@(posedge clk) disable iff (!rst_n)
    col_active_q && (col_count_q > 5'(UOPC_BLOCK_UOPS)) |-> col_bad_q)
  else $error("uopc fill buffer collects past 16 micro-ops without dropping the block");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind clw_uopc clw_uopc_checker u_clw_uopc_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .ftq_fetch_valid   (ftq_fetch_valid),
    .fetch_ftq_ready   (fetch_ftq_ready),
    .uopc_icache_valid (uopc_icache_valid),
    .icache_uopc_ready (icache_uopc_ready),
    .perf_uopc_hit     (perf_uopc_hit),
    .perf_uopc_miss    (perf_uopc_miss),
    .look_head         (look_head),
    .look_middle       (look_middle),
    .look_tail         (look_tail),
    .ahead_ready       (ahead_ready),
    .ahead_enter       (ahead_enter),
    .ahead_entry_way   (ahead_entry_way),
    .ahead_key_enter   (u_ahead.enter_q),
    .ahead_key_ways    (u_ahead.use_own_q | u_ahead.use_cont_q),
    .ahead_window_ways (u_ahead.window_own_q | u_ahead.window_cont_q),
    .look_count        (look_count),
    .read_ways         (read_ways),
    .hit_ways          (hit_ways),
    .ahead_set         (ahead_set),
    .decide_valid      (decide_valid),
    .decide_bypass     (decide_bypass),
    .decide_row_valid  (decide_row_valid),
    .decide_reveal     (decide_reveal),
    .head_set          (head.set),
    .row_loaded        (row_loaded),
    .row_set           (row_set),
    .read_set          (read_set),
    .read_row          (read_row),
    .read_valid        (read_valid),
    .read_links        (read_links),
    .read_rrpv         (read_rrpv),
    .read_bypass_odd   (read_bypass_odd),
    .held_tags         (held_tags),
    .held_valid        (held_valid),
    .held_links        (held_links),
    .held_rrpv         (held_rrpv),
    .held_bypass_odd   (held_bypass_odd),
    .write_valid       (write_valid),
    .write_live        (write_live),
    .write_set         (write_set),
    .victim            (victim),
    .valid_q           (valid_q),
    .ram_read          (ram_read),
    .ram_read_set      (ram_read_set),
    .rec_ifu_kill      (rec_ifu_kill),
    .flush_valid       (flush.valid),
    .push              (push),
    .queue_valid_q     (queue_valid_q),
    .queue_alone       (queue_alone),
    .kill_last         (kill_last),
    .write_done        (write_done),
    .queue_drop        (queue_drop),
    .queue_used_q      (queue_used_q),
    .head_count        (head.count),
    .push_count        (push_block.count),
    .wr_uopc_fill_valid(wr_uopc_fill_valid),
    .col_active_q      (col_active_q),
    .col_bad_q         (col_bad_q),
    .col_count_q       (col_count_q)
);
