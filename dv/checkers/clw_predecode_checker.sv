// Straddle, redirect and stop checks bound into clw_predecode.
module clw_predecode_checker
  import clw_pkg::*;
  import clw_decode_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic fetch_valid,
    // Only a few fields of the block and redirect records are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input clw_fetch_block_t fetch_block,
    input logic pd_icache_ready,
    input clw_slot_count_t pd_dec_count,
    input clw_early_redirect_t pd_rec_early,
    input logic rec_ifu_kill,
    input logic rec_ifu_redirect_valid,
    input logic [1:0] straddle_q,
    input clw_pc_t carry_pc_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic dec_pd_stop,
    input logic early_pending_q,
    input logic wait_redirect_q,
    input logic stopped_q,
    input logic accept_block
);

  // disable iff samples the asynchronous reset, which the linter counts as a
  // synchronous use of rst_n.
  /* verilator lint_off SYNCASYNCNET */

  // A carried or skipped halfword must be followed by the next window.
  assert property (@(posedge clk) disable iff (!rst_n)
    accept_block && !rec_ifu_kill && (straddle_q == 2'd2) |->
      (fetch_block.block.start_pc == {carry_pc_q[XLEN-1:5] + (XLEN - 5)'(1), 5'b00000}))
  else $error("block after a straddle is not the next window: %h", fetch_block.block.start_pc);

  assert property (@(posedge clk) disable iff (!rst_n)
    accept_block && !rec_ifu_kill && (straddle_q != 2'd0) |-> fetch_block.block.start_pc[4:0] == '0)
  else $error("block after a straddle does not start at its window base");

  assert property (@(posedge clk) disable iff (!rst_n)
    accept_block && fetch_block.block.taken && (fetch_block.block.end_offset == 5'd16)
      && !fetch_block.exc_valid |-> fetch_block.next_valid)
  else $error("taken block ending at halfword 16 came without the next halfword");

  // REDIRECT AND STOP
  assert property (@(posedge clk) disable iff (!rst_n) pd_rec_early.valid |=> !pd_rec_early.valid)
  else $error("two early redirects in consecutive cycles");

  assert property (@(posedge clk) disable iff (!rst_n)
    (early_pending_q || wait_redirect_q || stopped_q || dec_pd_stop || rec_ifu_redirect_valid) |->
      pd_dec_count == '0)
  else $error("predecode delivered a block it should drop");

  assert property (@(posedge clk) disable iff (!rst_n)
    (wait_redirect_q || stopped_q) && !dec_pd_stop && !rec_ifu_redirect_valid |-> pd_icache_ready)
  else $error("predecode stalls the I-cache while dropping");

  assert property (@(posedge clk) disable iff (!rst_n)
    dec_pd_stop |-> !pd_rec_early.valid && !pd_icache_ready)
  else $error("predecode redirects or takes a block after decode stopped");

  assert property (@(posedge clk) disable iff (!rst_n)
    rec_ifu_kill |=> !pd_rec_early.valid && !early_pending_q && !wait_redirect_q && !stopped_q)
  else $error("predecode state survived a kill");

  assert property (@(posedge clk) disable iff (!rst_n) !fetch_valid |-> pd_dec_count == '0)
  else $error("predecode delivered records without a block");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind clw_predecode clw_predecode_checker u_predecode_checker (
    .clk(clk),
    .rst_n(rst_n),
    .fetch_valid(fetch_valid_q),
    .fetch_block(fetch_q),
    .pd_icache_ready(pd_icache_ready),
    .pd_dec_count(pd_dec_count),
    .pd_rec_early(pd_rec_early),
    .rec_ifu_kill(rec_ifu_kill),
    .rec_ifu_redirect_valid(rec_ifu_redirect_valid),
    .straddle_q(straddle_q),
    .carry_pc_q(carry_pc_q),
    .dec_pd_stop(dec_pd_stop),
    .early_pending_q(early_pending_q),
    .wait_redirect_q(wait_redirect_q),
    .stopped_q(stopped_q),
    .accept_block(accept_block)
);
