// Assertions on the I-cache AXI4 read port and its fill and prefetch buffers.
module clw_axi_checker
  import clw_pkg::*;
#(
    parameter  int unsigned FILL_BUFFERS    = 4,
    parameter  int unsigned BUFFERS         = 6,
    localparam int unsigned FB_IDX_WIDTH    = $clog2(FILL_BUFFERS),
    localparam int unsigned BUF_IDX_WIDTH   = $clog2(BUFFERS),
    localparam int unsigned PB_IDX_WIDTH    = $clog2(BUFFERS - FILL_BUFFERS),
    localparam int unsigned LINE_ADDR_WIDTH = PA_WIDTH - 6
) (
    input logic clk,
    input logic rst_n,
    input logic ifu_init_done,
    input logic fence_i,

    input logic                          axi_arvalid,
    input logic                          axi_arready,
    input logic       [AXI_ID_WIDTH-1:0] axi_arid,
    input clw_paddr_t                    axi_araddr,
    input logic       [             7:0] axi_arlen,
    input logic       [             2:0] axi_arsize,
    input logic       [             1:0] axi_arburst,
    input logic                          axi_rvalid,
    input logic                          axi_rready,
    input logic       [AXI_ID_WIDTH-1:0] axi_rid,
    input logic                          axi_rlast,

    input logic                                                 fill_alloc_valid,
    input logic [        FB_IDX_WIDTH-1:0]                      fill_alloc_idx,
    input logic [             BUFFERS-1:0]                      buf_alloc,
    input logic [             BUFFERS-1:0]                      fb_valid,
    input logic [             BUFFERS-1:0]                      fb_done,
    input logic [             BUFFERS-1:0]                      fb_poison,
    input logic [             BUFFERS-1:0]                      fb_error,
    input logic [             BUFFERS-1:0][LINE_ADDR_WIDTH-1:0] fb_line,
    input logic [BUFFERS-FILL_BUFFERS-1:0]                      prefetch_taken,
    input logic                                                 write_now,
    input logic [       BUF_IDX_WIDTH-1:0]                      write_idx
);

  localparam int unsigned IDS = 1 << AXI_ID_WIDTH;

  logic [IDS-1:0] outstanding_q;
  logic [IDS-1:0][1:0] beats_q;
  logic ar_fire;
  logic r_fire;
  logic r_last_beat;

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

  assign ar_fire = axi_arvalid && axi_arready;
  assign r_fire = axi_rvalid && axi_rready;
  assign r_last_beat = r_fire && beats_q[axi_rid] == 2'd3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      beats_q <= '0;
    end else begin
      if (r_fire) beats_q[axi_rid] <= beats_q[axi_rid] + 2'd1;
      if (r_last_beat) outstanding_q[axi_rid] <= 1'b0;
      if (ar_fire) outstanding_q[axi_arid] <= 1'b1;
    end
  end

  // AR CHANNEL
  ar_stable :
  assert property (@(posedge clk) disable iff (!active_q)
      axi_arvalid && !axi_arready |=> axi_arvalid && $stable(
      axi_arid
  ) && $stable(
      axi_araddr
  ))
  else $error("AR changed or dropped before arready");

  ar_constants :
  assert property (@(posedge clk) disable iff (!active_q)
      axi_arvalid |-> axi_arlen == 8'd3 && axi_arsize == 3'd4 && axi_arburst == 2'b10
      && axi_araddr[3:0] == 4'd0)
  else $error("AR is not a wrapping 4-beat burst of 16 bytes");

  ar_buffer_id :
  assert property (@(posedge clk) disable iff (!active_q) axi_arvalid |-> 32'(axi_arid) < BUFFERS)
  else $error("ARID %0d is not a fill or prefetch buffer", axi_arid);

  ar_prefetch_beat :
  assert property (@(posedge clk) disable iff (!active_q)
      axi_arvalid && 32'(axi_arid) >= FILL_BUFFERS |-> axi_araddr[5:4] == 2'd0)
  else $error("prefetch read does not start at beat 0");

  ar_id_free :
  assert property (@(posedge clk) disable iff (!active_q) axi_arvalid |-> !outstanding_q[axi_arid])
  else $error("ARID %0d reused before its last beat", axi_arid);

  ar_after_init :
  assert property (@(posedge clk) disable iff (!active_q) axi_arvalid |-> ifu_init_done)
  else $error("ARVALID before the init sweep ended");

  ar_buffer_owner :
  assert property (@(posedge clk) disable iff (!active_q)
      axi_arvalid |-> fb_valid[axi_arid[BUF_IDX_WIDTH-1:0]]
      && !fb_done[axi_arid[BUF_IDX_WIDTH-1:0]]
      && fb_line[axi_arid[BUF_IDX_WIDTH-1:0]] == axi_araddr[PA_WIDTH-1:6])
  else $error("AR for a buffer that does not own it");

  // R CHANNEL
  r_ready_high :
  assert property (@(posedge clk) disable iff (!active_q) 1'b1 |-> axi_rready)
  else $error("RREADY low after reset");

  r_expected :
  assert property (@(posedge clk) disable iff (!active_q) axi_rvalid |-> outstanding_q[axi_rid])
  else $error("R beat for ID %0d with no burst outstanding", axi_rid);

  r_last :
  assert property (@(posedge clk) disable iff (!active_q)
      axi_rvalid |-> axi_rlast == (beats_q[axi_rid] == 2'd3))
  else $error("RLAST does not mark the fourth beat");

  // BUFFER OWNERSHIP
  // A prefetch buffer may be reused from FB_DONE, never while beats are due.
  for (genvar k = 0; k < BUFFERS; k++) begin : g_buffer
    owner_in_flight :
    assert property (@(posedge clk) disable iff (!active_q)
        outstanding_q[k] |-> fb_valid[k] && !fb_done[k])
    else $error("buffer %0d released or done with beats outstanding", k);

    free_clean :
    assert property (@(posedge clk) disable iff (!active_q)
        !fb_valid[k] |-> !fb_poison[k] && !fb_error[k])
    else $error("free buffer %0d carries a poison or error flag", k);

    alloc_idle :
    assert property (@(posedge clk) disable iff (!active_q)
        buf_alloc[k] |-> !fb_valid[k] || (k >= FILL_BUFFERS && fb_done[k]))
    else $error("buffer %0d allocated while its read is in flight", k);
  end

  for (genvar k = FILL_BUFFERS; k < BUFFERS; k++) begin : g_prefetch
    reuse_untaken :
    assert property (@(posedge clk) disable iff (!active_q)
        buf_alloc[k] && fb_valid[k] |-> !prefetch_taken[k-FILL_BUFFERS])
    else $error("prefetch buffer %0d reused after a demand access took it", k);
  end

  alloc_free :
  assert property (@(posedge clk) disable iff (!active_q)
      fill_alloc_valid |-> !fb_valid[BUF_IDX_WIDTH'(fill_alloc_idx)])
  else $error("fill buffer %0d allocated while busy", fill_alloc_idx);

  write_prefetch_taken :
  assert property (@(posedge clk) disable iff (!active_q)
      write_now && 32'(write_idx) >= FILL_BUFFERS |-> prefetch_taken[PB_IDX_WIDTH'(write_idx - BUF_IDX_WIDTH'(FILL_BUFFERS))])
  else $error("prefetch buffer written into the cache without a demand access");


  write_clean :
  assert property (@(posedge clk) disable iff (!active_q)
      write_now |-> fb_done[write_idx] && !fb_poison[write_idx] && !fb_error[write_idx] && !fence_i)
  else $error("line written from a poisoned, failed or unfinished buffer");

  // An erroneous prefetch buffer is no longer matched, so a demand fill of
  // its line may be allocated beside it.
  for (genvar a = 0; a < BUFFERS; a++) begin : g_pair
    for (genvar b = a + 1; b < BUFFERS; b++) begin : g_other
      line_unique :
      assert property (@(posedge clk) disable iff (!active_q)
          !(fb_valid[a] && fb_valid[b] && !fb_poison[a] && !fb_poison[b]
          && !(a >= FILL_BUFFERS && fb_error[a]) && !(b >= FILL_BUFFERS && fb_error[b])
          && fb_line[a] == fb_line[b]))
      else $error("buffers %0d and %0d fill the same line", a, b);
    end
  end

endmodule

bind clw_icache clw_axi_checker #(
    .FILL_BUFFERS(FILL_BUFFERS),
    .BUFFERS     (BUFFERS)
) u_axi_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .ifu_init_done   (ifu_init_done),
    .fence_i         (fence_i),
    .axi_arvalid     (axi_arvalid),
    .axi_arready     (axi_arready),
    .axi_arid        (axi_arid),
    .axi_araddr      (axi_araddr),
    .axi_arlen       (axi_arlen),
    .axi_arsize      (axi_arsize),
    .axi_arburst     (axi_arburst),
    .axi_rvalid      (axi_rvalid),
    .axi_rready      (axi_rready),
    .axi_rid         (axi_rid),
    .axi_rlast       (axi_rlast),
    .fill_alloc_valid(fill_alloc_valid),
    .fill_alloc_idx  (fill_alloc_idx),
    .buf_alloc       (buf_alloc),
    .fb_valid        (fb_valid),
    .fb_done         (fb_done),
    .fb_poison       (fb_poison),
    .fb_error        (fb_error),
    .fb_line         (fb_line),
    .prefetch_taken  (prefetch_taken),
    .write_now       (write_now),
    .write_idx       (write_idx)
);
