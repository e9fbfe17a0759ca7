// Assertions on the indirect table banks, their waiting writes and the lag registers of copy B.
module clw_ittage_checker
  import clw_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // Lint without --assert does not count reads inside assertions.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic sweep,
    input logic read_s0,
    input logic [ITTAGE_INDEX_WIDTH-1:0] index_s0,
    input logic copy_b_read_s0,
    input logic [ITTAGE_INDEX_WIDTH-1:0] copy_b_index_s0,
    input logic write_valid,
    input logic write_go,
    input logic pending,
    input logic [ITTAGE_INDEX_WIDTH-1:0] pending_index,
    input logic [4:0] wait_count,
    input logic [1:0] lag_valid,
    input logic [1:0] lag_go,
    input logic [1:0][4:0] lag_wait_count
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned WAIT_LIMIT = 16;

  logic active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) active_q <= 1'b0;
    else active_q <= 1'b1;
  end

  // WRITES OF COPY A
  a_one_waiting :
  assert property (@(posedge clk) disable iff (!active_q) write_valid |-> !pending)
  else $error("an indirect write joined a table whose write still waits");

  a_bank_free :
  assert property (@(posedge clk) disable iff (!active_q) write_go |->
      !(read_s0 && index_s0[0] == pending_index[0]) && !sweep)
  else $error("an indirect write met a read or the sweep on its bank");

  a_lag_empty :
  assert property (@(posedge clk) disable iff (!active_q) write_go |-> !lag_valid[pending_index[0]])
  else $error("an indirect write went to copy A while the lag register of its bank was full");

  a_forced_write_goes :
  assert property (@(posedge clk) disable iff (!active_q) (pending && wait_count == 5'(WAIT_LIMIT)
      && !read_s0 && !sweep && !lag_valid[pending_index[0]]) |-> write_go)
  else $error("a forced indirect write did not go");

  // LAG WRITES OF COPY B
  for (genvar b = 0; b < 2; b++) begin : g_lag
    a_lag_bank_free :
    assert property (@(posedge clk) disable iff (!active_q) lag_go[b] |->
        lag_valid[b] && !(copy_b_read_s0 && copy_b_index_s0[0] == b[0]) && !sweep)
    else $error("a lag write of bank %0d met a copy B read or the sweep", b);

    a_lag_goes :
    assert property (@(posedge clk) disable iff (!active_q) lag_valid[b] && !sweep &&
        !(copy_b_read_s0 && copy_b_index_s0[0] == b[0]) |-> lag_go[b])
    else $error("a lag write of bank %0d did not go to a free bank", b);

    a_lag_bounded :
    assert property (@(posedge clk) disable iff (!active_q) lag_wait_count[b] <= 5'(WAIT_LIMIT))
    else $error("a lag write of bank %0d waited past the limit", b);
  end

endmodule

bind clw_ittage_table clw_ittage_checker u_ittage_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .sweep          (sweep),
    .read_s0        (read_s0),
    .index_s0       (index_s0),
    .copy_b_read_s0 (copy_b_read_s0),
    .copy_b_index_s0(copy_b_index_s0),
    .write_valid    (write_valid),
    .write_go       (write_go),
    .pending        (pending_q),
    .pending_index  (pending_index_q),
    .wait_count     (wait_q),
    .lag_valid      (lag_valid_q),
    .lag_go         (lag_go),
    .lag_wait_count (lag_wait_q)
);
