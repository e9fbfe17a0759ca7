// Assertions on the indirect table banks and their waiting writes.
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
    input logic write_valid,
    input logic write_go,
    input logic pending,
    input logic [ITTAGE_INDEX_WIDTH-1:0] pending_index,
    input logic [4:0] wait_count
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned WAIT_LIMIT = 16;

  logic active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) active_q <= 1'b0;
    else active_q <= 1'b1;
  end

  // WRITES
  a_one_waiting :
  assert property (@(posedge clk) disable iff (!active_q) write_valid |-> !pending)
  else $error("an indirect write joined a table whose write still waits");

  a_bank_free :
  assert property (@(posedge clk) disable iff (!active_q) write_go |->
      !(read_s0 && index_s0[0] == pending_index[0]) && !sweep)
  else $error("an indirect write met a read or the sweep on its bank");

  a_forced_write_goes :
  assert property (@(posedge clk) disable iff (!active_q) (pending && wait_count == 5'(WAIT_LIMIT)
      && !read_s0 && !sweep) |-> write_go)
  else $error("a forced indirect write did not go");

endmodule

bind clw_ittage_table clw_ittage_checker u_ittage_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .sweep        (sweep),
    .read_s0      (read_s0),
    .index_s0     (index_s0),
    .write_valid  (write_valid),
    .write_go     (write_go),
    .pending      (pending_q),
    .pending_index(pending_index_q),
    .wait_count   (wait_q)
);
