// Staging, handshake and delivery-order checks bound into clw_uopc_writer.
module clw_uopc_writer_checker
  import clw_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic rec_ifu_kill,
    input logic uopc_wr_valid,
    input logic wr_uopc_ready,
    input logic [RENAME_LANES-1:0] dec_uopq_valid,
    input logic [RENAME_LANES-1:0] wr_uopq_valid,
    input clw_uop_t [RENAME_LANES-1:0] wr_uopq_uop,
    input logic uopq_wr_ready,
    input logic [2:0] next_keep,
    input logic [1:0] stage_valid_q
);

  localparam int unsigned LANES = RENAME_LANES;

  // DELIVERY ORDER
  // Every written micro-op continues the open block, or opens the FTQ entry
  // after the last block that ended. A block is therefore written once.
  logic order_valid_q;
  logic open_q;
  clw_ftq_idx_t idx_q;
  logic order_error;
  logic write_fire;

  assign write_fire = uopq_wr_ready && wr_uopq_valid[0] && !rec_ifu_kill;

  function automatic clw_ftq_idx_t next_idx(input clw_ftq_idx_t idx);
    return (idx == clw_ftq_idx_t'(FTQ_ENTRIES - 1)) ? '0 : idx + 1'b1;
  endfunction

  always_comb begin
    logic known;
    logic open;
    clw_ftq_idx_t idx;
    known = order_valid_q;
    open = open_q;
    idx = idx_q;
    order_error = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (write_fire && wr_uopq_valid[lane]) begin
        if (known && (wr_uopq_uop[lane].ftq_idx != (open ? idx : next_idx(idx)))) begin
          order_error = 1'b1;
        end
        known = 1'b1;
        idx   = wr_uopq_uop[lane].ftq_idx;
        open  = !wr_uopq_uop[lane].eob;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_valid_q <= 1'b0;
      open_q <= 1'b0;
      idx_q <= '0;
    end else if (rec_ifu_kill) begin
      order_valid_q <= 1'b0;
      open_q <= 1'b0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (write_fire && wr_uopq_valid[lane]) begin
          order_valid_q <= 1'b1;
          idx_q <= wr_uopq_uop[lane].ftq_idx;
          open_q <= !wr_uopq_uop[lane].eob;
        end
      end
    end
  end

  /* verilator lint_off SYNCASYNCNET */

  assert property (@(posedge clk) disable iff (!rst_n) !order_error)
  else $error("writer breaks FTQ order or writes a block twice");

  // LANES AND HANDSHAKES
  assert property (@(posedge clk) disable iff (!rst_n) (wr_uopq_valid & (wr_uopq_valid + 1'b1)) == '0)
  else $error("writer lanes are not packed from lane 0");

  assert property (@(posedge clk) disable iff (!rst_n) (dec_uopq_valid & (dec_uopq_valid + 1'b1)) == '0)
  else $error("decode lanes are not packed from lane 0");

  // STAGING
  assert property (@(posedge clk) disable iff (!rst_n) $countones(next_keep) <= 2)
  else $error("staging buffer would hold more than two blocks");

  assert property (@(posedge clk) disable iff (!rst_n) stage_valid_q != 2'b10)
  else $error("staging buffer holds a second block without a head");

  assert property (@(posedge clk) disable iff (!rst_n) uopc_wr_valid |-> $past(wr_uopc_ready))
  else $error("a hit block arrived that the staging buffer had no room for");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind clw_uopc_writer clw_uopc_writer_checker u_clw_uopc_writer_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .rec_ifu_kill  (rec_ifu_kill),
    .uopc_wr_valid (uopc_wr_valid),
    .wr_uopc_ready (wr_uopc_ready),
    .dec_uopq_valid(dec_uopq_valid),
    .wr_uopq_valid (wr_uopq_valid),
    .wr_uopq_uop   (wr_uopq_uop),
    .uopq_wr_ready (uopq_wr_ready),
    .next_keep     (next_keep),
    .stage_valid_q (stage_valid_q)
);
