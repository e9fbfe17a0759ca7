// Conservation, packing and init checks bound into clw_uopq.
module clw_uopq_checker
  import clw_pkg::*;
#(
    parameter int unsigned ENTRIES = UOPQ_ENTRIES,
    parameter int unsigned LANES   = RENAME_LANES
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     ifu_init_done,
    input logic                     rec_ifu_kill,
    input logic         [LANES-1:0] dec_uopq_valid,
    input clw_uop_rec_t [LANES-1:0] dec_uopq_uop,
    input logic                     uopq_dec_ready,
    input logic         [LANES-1:0] rename_valid,
    input clw_uop_t     [LANES-1:0] rename_uop,
    input logic                     rename_ready
);

  localparam int unsigned INDEX_WIDTH = $clog2(ENTRIES);

  typedef logic [31:0] seq_t;

  // SHADOW QUEUE
  // Every accepted micro-op gets a sequence number. The queue must hand them
  // out from the head in that order, each once, until a kill drops the rest.
  clw_uop_rec_t shadow_q[ENTRIES];
  seq_t head_q;
  seq_t tail_q;
  seq_t occupancy;
  seq_t write_count;
  seq_t read_count;
  seq_t expected_valid_count;
  logic write_fire;
  logic read_fire;

  assign occupancy  = tail_q - head_q;
  assign write_fire = dec_uopq_valid[0] && uopq_dec_ready;
  assign read_fire  = rename_valid[0] && rename_ready;

  always_comb begin
    write_count = '0;
    read_count  = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      write_count = write_count + seq_t'(dec_uopq_valid[lane]);
      read_count  = read_count + seq_t'(rename_valid[lane]);
    end
  end

  assign expected_valid_count = !ifu_init_done ? '0 : (occupancy > LANES) ? LANES : occupancy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
      tail_q <= '0;
    end else if (rec_ifu_kill) begin
      head_q <= tail_q;
    end else begin
      if (write_fire) tail_q <= tail_q + write_count;
      if (read_fire) head_q <= head_q + read_count;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (write_fire && dec_uopq_valid[lane]) begin
        shadow_q[INDEX_WIDTH'(tail_q+seq_t'(lane))] <= dec_uopq_uop[lane];
      end
    end
  end

  // The lint tool counts disable iff on the asynchronous reset as a
  // synchronous use of rst_n, which is harmless in a checker.
  /* verilator lint_off SYNCASYNCNET */

  // CONSERVATION
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assert property (@(posedge clk) disable iff (!rst_n) rename_valid[lane] |->
      rename_uop[lane] == clw_uop_unpack(shadow_q[INDEX_WIDTH'(head_q+seq_t'(lane))]))
    else $error("uopq lane %0d presents a micro-op out of order", lane);
  end

  assert property (@(posedge clk) disable iff (!rst_n) read_count == expected_valid_count)
  else $error("uopq presents %0d lanes with %0d micro-ops held", read_count, occupancy);

  assert property (@(posedge clk) disable iff (!rst_n)
    write_fire |-> occupancy + write_count <= ENTRIES)
  else $error("uopq accepted a write with no room");

  assert property (@(posedge clk) disable iff (!rst_n)
    uopq_dec_ready == (ifu_init_done && occupancy + LANES <= ENTRIES))
  else $error("uopq ready does not match its free entries");

  // PACKED LANES
  assert property (@(posedge clk) disable iff (!rst_n) (rename_valid & (rename_valid + 1'b1)) == '0)
  else $error("uopq rename lanes are not packed from lane 0");

  assert property (@(posedge clk) disable iff (!rst_n)
    (dec_uopq_valid & (dec_uopq_valid + 1'b1)) == '0)
  else $error("decode write lanes are not packed from lane 0");

  // RESET, INIT AND KILL
  assert property (@(posedge clk) !rst_n || !ifu_init_done |-> rename_valid == '0)
  else $error("uopq presents micro-ops before the init sweep has ended");

  assert property (@(posedge clk) disable iff (!rst_n) rec_ifu_kill |=> rename_valid == '0)
  else $error("uopq presents micro-ops in the cycle after a kill");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind clw_uopq clw_uopq_checker #(
    .ENTRIES(ENTRIES),
    .LANES  (LANES)
) u_clw_uopq_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .ifu_init_done (ifu_init_done),
    .rec_ifu_kill  (rec_ifu_kill),
    .dec_uopq_valid(dec_uopq_valid),
    .dec_uopq_uop  (dec_uopq_uop),
    .uopq_dec_ready(uopq_dec_ready),
    .rename_valid  (rename_valid),
    .rename_uop    (rename_uop),
    .rename_ready  (rename_ready)
);
