// Assertions on the statistical corrector's table arbitration and update order.
module clw_sc_checker
  import clw_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // Lint without --assert does not count reads inside assertions.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic sc_ifu_init_done,
    input logic bp_sc_req_s0,
    input logic bp_sc_advance_s1,
    input logic [BTB_SLOTS-1:0] sc_bp_reverse_s2,
    input logic bp_sc_update,
    input logic sc_bp_update_ready,
    input logic sc_bp_force,
    input logic job_start,
    input logic job_busy,
    input logic job_write,
    input logic grant,
    input logic [4:0] job_wait
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned WAIT_LIMIT = 16;

  // Assertions sample a flopped copy of reset, as in the other checkers.
  logic active_q;
  logic advance_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q  <= 1'b0;
      advance_q <= 1'b0;
    end else begin
      active_q  <= 1'b1;
      advance_q <= bp_sc_advance_s1;
    end
  end

  // SWEEP
  a_no_read_in_sweep :
  assert property (@(posedge clk) disable iff (!active_q) bp_sc_req_s0 |-> sc_ifu_init_done)
  else $error("clw_sc was read before its sweep ended");

  a_no_update_in_sweep :
  assert property (@(posedge clk) disable iff (!active_q) sc_bp_update_ready |-> sc_ifu_init_done)
  else $error("clw_sc was ready for an update during its sweep");

  // UPDATE ORDER
  // One job at a time keeps the table updates in commit order. A new job may
  // only start when none runs or in the cycle the running one writes.
  a_update_ready :
  assert property (@(posedge clk) disable iff (!active_q) bp_sc_update |-> sc_bp_update_ready)
  else $error("clw_sc took an update without ready");

  a_job_in_order :
  assert property (@(posedge clk) disable iff (!active_q)
    job_start |-> !job_busy || (job_write && grant))
  else $error("a corrector job started while another was running");

  // FORCE
  a_force_frees_tables :
  assert property (@(posedge clk) disable iff (!active_q) sc_bp_force |-> !bp_sc_req_s0)
  else $error("s0 read the corrector tables in a forced cycle");

  a_wait_bounded :
  assert property (@(posedge clk) disable iff (!active_q) job_wait <= 5'(WAIT_LIMIT))
  else $error("a corrector job waited past the force limit");

  // S2 RESULT
  a_reverse_known :
  assert property (@(posedge clk) disable iff (!active_q) advance_q |-> !$isunknown(
      sc_bp_reverse_s2
  ))
  else $error("the corrector result of an s2 block is unknown");

endmodule

bind clw_sc clw_sc_checker u_sc_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .sc_ifu_init_done  (sc_ifu_init_done),
    .bp_sc_req_s0      (bp_sc_req_s0),
    .bp_sc_advance_s1  (bp_sc_advance_s1),
    .sc_bp_reverse_s2  (sc_bp_reverse_s2),
    .bp_sc_update      (bp_sc_update),
    .sc_bp_update_ready(sc_bp_update_ready),
    .sc_bp_force       (sc_bp_force),
    .job_start         (job_start),
    .job_busy          (job_state_q != JOB_IDLE),
    .job_write         (job_state_q == JOB_WRITE),
    .grant             (grant),
    .job_wait          (job_wait_q)
);
