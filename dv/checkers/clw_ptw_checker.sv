// Assertions on the ITLB port to the L2 TLB.
module clw_ptw_checker
  import clw_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         ifu_init_done,
    input logic         ptw_req_valid,
    input logic         ptw_req_ready,
    input clw_ptw_req_t ptw_req,
    input logic         ptw_resp_valid
);

  logic outstanding_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= 1'b0;
    end else if (ptw_req_valid && ptw_req_ready) begin
      outstanding_q <= 1'b1;
    end else if (ptw_resp_valid) begin
      outstanding_q <= 1'b0;
    end
  end

  // Assertions sample a flopped copy of reset, because a synchronous use of
  // rst_n itself trips the asynchronous-reset lint rule in the bound unit.
  logic active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  one_outstanding :
  assert property (@(posedge clk) disable iff (!active_q) outstanding_q |-> !ptw_req_valid)
  else $error("second L2 TLB request while one is outstanding");

  resp_expected :
  assert property (@(posedge clk) disable iff (!active_q) ptw_resp_valid |-> outstanding_q)
  else $error("L2 TLB response with no request outstanding");

  req_stable :
  assert property (@(posedge clk) disable iff (!active_q)
      ptw_req_valid && !ptw_req_ready |=> ptw_req_valid && $stable(
      ptw_req
  ))
  else $error("L2 TLB request changed or dropped before ready");

  req_after_init :
  assert property (@(posedge clk) disable iff (!active_q) ptw_req_valid |-> ifu_init_done)
  else $error("L2 TLB request before the init sweep ended");

  req_translated_mode :
  assert property (@(posedge clk) disable iff (!active_q)
      ptw_req_valid |-> ptw_req.mode == SATP_MODE_SV39 || ptw_req.mode == SATP_MODE_SV48)
  else $error("L2 TLB request in a mode without translation");

endmodule

bind clw_itlb clw_ptw_checker u_ptw_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .ifu_init_done (ifu_init_done),
    .ptw_req_valid (ptw_req_valid),
    .ptw_req_ready (ptw_req_ready),
    .ptw_req       (ptw_req),
    .ptw_resp_valid(ptw_resp_valid)
);
