// Return queue and predecode handshake checks bound into clw_icache.
module clw_fetch_checker
  import clw_pkg::*;
#(
    parameter int unsigned RQ_ENTRIES = 8
) (
    input logic clk,
    input logic rst_n,
    input logic icache_pd_valid,
    input clw_fetch_block_t icache_pd_block,
    input logic pd_icache_ready,
    input logic redirect_any,
    input logic dec_icache_stop,
    input logic [RQ_ENTRIES-1:0] rq_valid_q,
    input logic [$clog2(RQ_ENTRIES):0] rq_count_q
);

  // disable iff samples the asynchronous reset, which the linter counts as a
  // synchronous use of rst_n.
  /* verilator lint_off SYNCASYNCNET */

  // HANDSHAKE
  assert property (@(posedge clk) disable iff (!rst_n)
    icache_pd_valid && !pd_icache_ready && !redirect_any && !dec_icache_stop |=> icache_pd_valid)
  else $error("offered block withdrawn before predecode took it");

  assert property (@(posedge clk) disable iff (!rst_n)
    icache_pd_valid && !pd_icache_ready && !redirect_any && !dec_icache_stop |=> $stable(
      icache_pd_block
  ))
  else $error("offered block changed before predecode took it");

  assert property (@(posedge clk) disable iff (!rst_n) dec_icache_stop |=> !icache_pd_valid)
  else $error("block offered after decode stopped");

  // RETURN QUEUE
  assert property (@(posedge clk) disable iff (!rst_n) rq_count_q <= ($clog2(
      RQ_ENTRIES
  ) + 1)'(RQ_ENTRIES))
  else $error("return queue holds %0d entries", rq_count_q);

  assert property (@(posedge clk) disable iff (!rst_n) rq_count_q == ($clog2(
      RQ_ENTRIES
  ) + 1)'($countones(
      rq_valid_q
  )))
  else $error("return queue count %0d disagrees with its valid entries", rq_count_q);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind clw_icache clw_fetch_checker #(
    .RQ_ENTRIES(RQ_ENTRIES)
) u_fetch_checker (
    .clk(clk),
    .rst_n(rst_n),
    .icache_pd_valid(icache_pd_valid),
    .icache_pd_block(icache_pd_block),
    .pd_icache_ready(pd_icache_ready),
    .redirect_any(redirect_any),
    .dec_icache_stop(dec_icache_stop),
    .rq_valid_q(rq_valid_q),
    .rq_count_q(rq_count_q)
);
