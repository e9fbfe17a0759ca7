// Assertions on the TAGE update handshake and the tagged bank arbitration.
module clw_tage_checker
  import clw_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // Lint without --assert does not count reads inside assertions.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic tage_ifu_init_done,
    input logic bp_tage_req_s0,
    input logic bp_tage_update,
    input logic tage_bp_update_ready,
    input logic tage_bp_force,
    input logic tage_bp_busy,
    input logic update_table_req,
    input logic update_ready,
    input logic update_busy,
    input logic [TAGE_TABLES-1:0] cache_valid,
    input logic [TAGE_TABLES-1:0][BTB_SLOTS-1:0] cache_dirty
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // HANDSHAKE
  // A lane that takes an update it has not made ready for drops the one it
  // holds, so the update strobe must follow ready with the final inputs.
  a_update_when_ready :
  assert property (@(posedge clk) disable iff (!active_q) bp_tage_update |-> tage_bp_update_ready)
  else $error("clw_tage took an update while tage_bp_update_ready was low");

  a_update_after_init :
  assert property (@(posedge clk) disable iff (!active_q) bp_tage_update |-> tage_ifu_init_done)
  else $error("clw_tage took an update before its sweeps ended");

  a_read_after_init :
  assert property (@(posedge clk) disable iff (!active_q) bp_tage_req_s0 |-> tage_ifu_init_done)
  else $error("clw_tage read before its sweeps ended");

  // BANKS
  a_read_priority :
  assert property (@(posedge clk) disable iff (!active_q || !tage_ifu_init_done)
    bp_tage_req_s0 |-> !update_table_req)
  else $error("tagged update engine used a bank in a prediction read cycle");

  a_engine_one_block :
  assert property (@(posedge clk) disable iff (!active_q) update_busy |-> !update_ready)
  else $error("tagged update engine ready while a block is in progress");

  logic dirty_invalid;

  always_comb begin
    dirty_invalid = 1'b0;
    for (int i = 0; i < TAGE_TABLES; i++) begin
      if (!cache_valid[i] && (cache_dirty[i] != '0)) dirty_invalid = 1'b1;
    end
  end

  a_dirty_cached :
  assert property (@(posedge clk) disable iff (!active_q || !rst_n) !dirty_invalid)
  else $error("a dirty row sits in an invalid cache entry");

  a_busy_known :
  assert property (@(posedge clk) disable iff (!active_q) !$isunknown(
      tage_bp_busy
  ) && !$isunknown(
      tage_bp_force
  ) && !$isunknown(
      tage_bp_update_ready
  ))
  else $error("clw_tage handshake output is unknown");

endmodule

bind clw_tage clw_tage_checker u_tage_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .tage_ifu_init_done  (tage_ifu_init_done),
    .bp_tage_req_s0      (bp_tage_req_s0),
    .bp_tage_update      (bp_tage_update),
    .tage_bp_update_ready(tage_bp_update_ready),
    .tage_bp_force       (tage_bp_force),
    .tage_bp_busy        (tage_bp_busy),
    .update_table_req    (update_table_req),
    .update_ready        (update_tage_ready),
    .update_busy         (update_tage_busy),
    .cache_valid         (update_table_cache_valid),
    .cache_dirty         (u_update.cache_dirty_q)
);
