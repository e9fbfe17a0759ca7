// Reports to the harness every early redirect that predecode raises, with the start PC of its block.
module clw_early_redirect_observer
  import clw_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic accept_block,
    // Only the FTQ index and start PC of the block are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input clw_fetch_block_t fetch_block,
    input clw_early_redirect_t pd_rec_early,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic rec_ifu_kill
);

  import "DPI-C" function void clw_early_redirect(
    input longint unsigned start_pc,
    input bit empty
  );

  // Reset is flopped so that the bound unit's reset lint rule sees no synchronous use of rst_n.
  logic active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // START PC BY FTQ ENTRY
  // A redirect names its block by FTQ index only, so the start PC is kept from
  // the block's acceptance. The table is testbench state.
  /* verilator lint_off BLKSEQ */
  clw_pc_t start_pc[FTQ_ENTRIES];

  always @(posedge clk) begin
    if (active_q && pd_rec_early.valid && !rec_ifu_kill) begin
      clw_early_redirect(start_pc[pd_rec_early.ftq_idx], pd_rec_early.empty);
    end
    if (active_q && accept_block) begin
      start_pc[fetch_block.block.ftq_idx] = fetch_block.block.start_pc;
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule

bind clw_predecode clw_early_redirect_observer u_early_redirect_observer (
    .clk         (clk),
    .rst_n       (rst_n),
    .accept_block(accept_block),
    .fetch_block (fetch_q),
    .pd_rec_early(pd_rec_early),
    .rec_ifu_kill(rec_ifu_kill)
);
