// Reports to the harness every cycle in which prefetch waits for a free buffer.
module clw_prefetch_wait_observer (
    input logic clk,
    input logic rst_n,
    input logic offered,  // the FTQ offers a block to prefetch
    input logic stopped,  // no buffer is free for it
    input logic held      // a completed line waits for the block that prefetched it
);

  import "DPI-C" function void clw_prefetch_buffer_wait(
    input bit first,
    input bit held
  );

  logic active_q;
  logic stopped_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q  <= 1'b0;
      stopped_q <= 1'b0;
    end else begin
      active_q  <= 1'b1;
      stopped_q <= offered && stopped;
    end
  end

  always @(posedge clk) begin
    if (active_q && offered && stopped) begin
      clw_prefetch_buffer_wait(!stopped_q, held);
    end
  end

endmodule

bind clw_icache_prefetch clw_prefetch_wait_observer u_wait_observer (
    .clk(clk),
    .rst_n(rst_n),
    .offered(ftq_icache_prefetch_valid && ifu_init_done && !icache_prefetch_kill),
    .stopped(reusable_count <= 2'(p1_valid_q)),
    .held   (|(icache_prefetch_buf_valid & icache_prefetch_buf_done & icache_prefetch_buf_clean
        & ~taken_q & ~released_q))
);
