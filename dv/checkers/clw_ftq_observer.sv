// Reports to the harness the cycles with no free FTQ entry and the blocks committed.
module clw_ftq_observer
  import clw_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        full,        // no room after the init sweep
    input logic [BLOCKS_PER_CYCLE-1:0] commit_fire
);

  import "DPI-C" function void clw_ftq_full_cycle();
  import "DPI-C" function void clw_ftq_commit(input int unsigned count);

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
    if (active_q && full) clw_ftq_full_cycle();
    if (active_q && commit_fire != '0) clw_ftq_commit($countones(commit_fire));
  end

endmodule

bind clw_ftq clw_ftq_observer u_observer (
    .clk        (clk),
    .rst_n      (rst_n),
    .full       (ftq_bp_room == '0 && ifu_init_done),
    .commit_fire(commit_fire)
);
