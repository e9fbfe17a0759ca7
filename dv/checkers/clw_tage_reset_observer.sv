// Reports the useful reset sweeps of the tagged tables to the harness.
module clw_tage_reset_observer (
    input logic clk,
    input logic rst_n,
    input logic sweep_start,
    input logic sweep_active,
    input logic reset_pending
);

  import "DPI-C" function void clw_useful_reset_cycle(
    input bit start,
    input bit active,
    input bit held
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
    if (active_q && (sweep_start || sweep_active || reset_pending)) begin
      clw_useful_reset_cycle(sweep_start, sweep_active, reset_pending);
    end
  end

endmodule

bind clw_tage_update clw_tage_reset_observer u_reset_observer (
    .clk          (clk),
    .rst_n        (rst_n),
    .sweep_start  (sweep_start),
    .sweep_active (sweep_active),
    .reset_pending(reset_pending_q)
);
