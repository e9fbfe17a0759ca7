// Reports to the harness every cycle in which the FTQ holds no free entry.
module clw_ftq_observer (
    input logic clk,
    input logic rst_n,
    input logic full    // ftq_bp_full after the init sweep
);

  import "DPI-C" function void clw_ftq_full_cycle();

  logic active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (active_q && full) begin
      clw_ftq_full_cycle();
    end
  end

endmodule

bind clw_ftq clw_ftq_observer u_full_observer (
    .clk  (clk),
    .rst_n(rst_n),
    .full (ftq_bp_full && ifu_init_done)
);
