// Reports to the harness every live prefetch buffer that a fence.i finds.
module clw_prefetch_observer
  import clw_pkg::*;
#(
    parameter  int unsigned FILL_BUFFERS    = 4,
    parameter  int unsigned BUFFERS         = 6,
    localparam int unsigned LINE_ADDR_WIDTH = PA_WIDTH - 6
) (
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic                                                 fence_i,
    input logic [             BUFFERS-1:0]                      fb_valid,
    input logic [             BUFFERS-1:0]                      fb_done,
    input logic [             BUFFERS-1:0]                      fb_poison,
    input logic [             BUFFERS-1:0]                      fb_error,
    input logic [BUFFERS-FILL_BUFFERS-1:0]                      prefetch_taken,
    input logic [             BUFFERS-1:0][LINE_ADDR_WIDTH-1:0] fb_line
);

  import "DPI-C" function void clw_fence_prefetch(
    input int unsigned id,
    input bit done,
    input bit taken,
    input longint unsigned line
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

  always @(posedge clk) begin
    if (active_q && fence_i) begin
      for (int unsigned k = FILL_BUFFERS; k < BUFFERS; k++) begin
        if (fb_valid[k] && !fb_poison[k] && !fb_error[k]) begin
          clw_fence_prefetch(k, fb_done[k], prefetch_taken[k-FILL_BUFFERS], 64'({fb_line[k], 6'b0
                             }));
        end
      end
    end
  end

endmodule

bind clw_icache clw_prefetch_observer #(
    .FILL_BUFFERS(FILL_BUFFERS),
    .BUFFERS     (BUFFERS)
) u_prefetch_observer (
    .clk           (clk),
    .rst_n         (rst_n),
    .fence_i       (fence_i),
    .fb_valid      (fb_valid),
    .fb_done       (fb_done),
    .fb_poison     (fb_poison),
    .fb_error      (fb_error),
    .prefetch_taken(prefetch_taken),
    .fb_line       (fb_line)
);
