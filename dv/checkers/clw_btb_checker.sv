// Assertions on the BTB bank requests, the lag registers of copy B and the update pair.
module clw_btb_checker
  import clw_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // Lint without --assert does not count reads inside assertions.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic sweep,
    input logic copy_a_req_s0,
    input logic copy_a_bank_s0,
    input logic copy_b_req_s0,
    input logic copy_b_bank_s0,
    input logic [1:0][1:0][BTB_WAYS-1:0] ram_we,
    input logic [1:0] lag_valid,
    input logic [1:0] lag_load,
    input logic [1:0] lag_go,
    input logic [1:0][4:0] lag_wait_count,
    input logic [BLOCKS_PER_CYCLE-1:0] update_valid,
    input logic [BLOCKS_PER_CYCLE-1:0] update_quiet,
    input clw_block_count_t update_accepted,
    input clw_block_count_t update_take
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned WAIT_LIMIT = 16;

  logic active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) active_q <= 1'b0;
    else active_q <= 1'b1;
  end

  // UPDATE PAIR
  a_take_range :
  assert property (@(posedge clk) disable iff (!active_q) update_take != 2'd3)
  else $error("the BTB took three blocks");

  a_second_quiet :
  assert property (@(posedge clk) disable iff (!active_q)
      update_take == 2'd2 |-> update_valid[1] && update_quiet[1])
  else $error("the BTB took a second block that needs a write");

  a_accepted_within_take :
  assert property (@(posedge clk) disable iff (!active_q) update_accepted <= update_take)
  else $error("%0d blocks accepted against a BTB take of %0d", update_accepted, update_take);

  // BANKS
  for (genvar b = 0; b < 2; b++) begin : g_bank
    a_copy_a_write_free :
    assert property (@(posedge clk) disable iff (!active_q) (ram_we[0][b] != '0) && !sweep |->
        !(copy_a_req_s0 && copy_a_bank_s0 == b[0]) && lag_load[b])
    else $error("a write of copy A bank %0d met a read or skipped its lag register", b);

    a_lag_load_empty :
    assert property (@(posedge clk) disable iff (!active_q) lag_load[b] |-> !lag_valid[b])
    else $error("the lag register of bank %0d took a write while full", b);

    a_lag_bank_free :
    assert property (@(posedge clk) disable iff (!active_q) lag_go[b] |->
        lag_valid[b] && !(copy_b_req_s0 && copy_b_bank_s0 == b[0]) && !sweep)
    else $error("a lag write of bank %0d met a copy B read or the sweep", b);

    a_lag_goes :
    assert property (@(posedge clk) disable iff (!active_q) lag_valid[b] && !sweep &&
        !(copy_b_req_s0 && copy_b_bank_s0 == b[0]) |-> lag_go[b])
    else $error("a lag write of bank %0d did not go to a free bank", b);

    a_copy_b_write_from_lag :
    assert property (@(posedge clk) disable iff (!active_q) (ram_we[1][b] != '0) && !sweep |->
        lag_go[b] && $onehot(
        ram_we[1][b]
    ))
    else $error("copy B bank %0d was written without its lag register", b);

    a_lag_bounded :
    assert property (@(posedge clk) disable iff (!active_q) lag_wait_count[b] <= 5'(WAIT_LIMIT))
    else $error("a lag write of bank %0d waited past the limit", b);
  end

endmodule

bind clw_btb clw_btb_checker u_btb_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .sweep          (sweep_q),
    .copy_a_req_s0  (bp_btb_req_s0),
    .copy_a_bank_s0 (pred_bank),
    .copy_b_req_s0  (bp_btb_copy_b_req_s0),
    .copy_b_bank_s0 (copy_b_bank),
    .ram_we         (ram_we),
    .lag_valid      (lag_valid_q),
    .lag_load       (lag_load),
    .lag_go         (lag_go),
    .lag_wait_count (lag_wait_q),
    .update_valid   (ftq_bp_update_valid),
    .update_quiet   (pair_quiet),
    .update_accepted(bp_btb_update),
    .update_take    (btb_bp_update_take)
);
