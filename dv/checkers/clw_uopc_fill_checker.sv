// Held-block checks of the micro-op cache fill buffer.
module clw_uopc_fill_checker
  import clw_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic rec_ifu_kill,
    input logic [RENAME_LANES-1:0] fill_valid,
    input logic [RENAME_LANES-1:0] lane_eob,
    input logic done_valid,
    input logic done_shared,
    input logic held_offer,
    input logic [RENAME_LANES-2:0] held_valid,
    input logic [RENAME_LANES-2:0] held_eob
);

  /* verilator lint_off SYNCASYNCNET */

  // ENDS IN FLIGHT
  // Every eob of a writer cycle after the first is owed an offer, until the
  // next cycle with an eob gives up those that are left.
  logic [3:0] owed_q;
  logic [3:0] lane_ends;
  logic [3:0] held_ends;
  logic [RENAME_LANES-2:0] held_last;

  always_comb begin
    lane_ends = '0;
    held_ends = '0;
    for (int lane = 0; lane < RENAME_LANES; lane++) lane_ends = lane_ends + 4'(lane_eob[lane]);
    for (int lane = 0; lane < RENAME_LANES - 1; lane++) begin
      held_ends = held_ends + 4'(held_valid[lane] && held_eob[lane]);
      held_last[lane] = held_valid[lane] &&
          ((lane == RENAME_LANES - 2) || !held_valid[(lane+1)%(RENAME_LANES-1)]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) owed_q <= '0;
    else if (rec_ifu_kill) owed_q <= '0;
    else if (lane_ends != '0) owed_q <= lane_ends - 4'd1;
    else if (held_offer) owed_q <= owed_q - 4'd1;
  end

  assert property (@(posedge clk) disable iff (!rst_n) held_ends == owed_q)
  else $error("uopc fill buffer lost or invented a block that ended behind another");

  assert property (@(posedge clk) disable iff (!rst_n) (held_valid & (held_valid + 1'b1)) == '0)
  else $error("uopc held lanes are not packed from lane 0");

  assert property (@(posedge clk) disable iff (!rst_n) (held_last & ~held_eob) == '0)
  else $error("uopc held lanes end inside a block");

  assert property (@(posedge clk) disable iff (!rst_n) held_offer |-> (lane_eob == '0))
  else $error("uopc offered a held block in a cycle that ends a block");

  assert property (@(posedge clk) disable iff (!rst_n)
    done_valid |-> ((lane_eob != '0) || held_offer) && (!done_shared || (lane_eob != '0)))
  else $error("uopc fill buffer offered a block that did not end");

  assert property (@(posedge clk) disable iff (!rst_n)
    (fill_valid == '0) && (held_valid != '0) |-> held_offer)
  else $error("uopc held block not offered in an idle writer cycle");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind clw_uopc_fill clw_uopc_fill_checker u_clw_uopc_fill_checker (
    .clk(clk),
    .rst_n(rst_n),
    .rec_ifu_kill(rec_ifu_kill),
    .fill_valid(fill_valid_q),
    .lane_eob(lane_eob),
    .done_valid(done_valid),
    .done_shared(done_shared),
    .held_offer(held_offer),
    .held_valid(held_valid),
    .held_eob({
      held_q[6].eob,
      held_q[5].eob,
      held_q[4].eob,
      held_q[3].eob,
      held_q[2].eob,
      held_q[1].eob,
      held_q[0].eob
    })
);
