// Fill and prefetch buffers against their AXI IDs, for SymbiYosys and Verilator.
module clw_icache_fill_ids_formal
  import clw_pkg::*;
#(
    parameter  int unsigned BUFFERS         = 3,
    parameter  bit          CHECK_DATA      = 1'b1,
    localparam int unsigned BUF_IDX_WIDTH   = $clog2(BUFFERS),
    localparam int unsigned LINE_ADDR_WIDTH = PA_WIDTH - 6,
    localparam int unsigned LINE_BITS       = LINE_BYTES * 8,
    localparam int unsigned BEAT_BITS       = AXI_DATA_WIDTH
) (
    input logic clk,
    input logic rst_n,

    // Free choices of the environment
    input logic [     BUFFERS-1:0]      env_alloc,
    input logic [     BUFFERS-1:0][1:0] env_line,
    input logic [     BUFFERS-1:0][1:0] env_beat,
    input logic [     BUFFERS-1:0]      env_written,
    input logic                         env_fence,
    input logic                         env_arready,
    input logic                         env_rvalid,
    input logic [AXI_ID_WIDTH-1:0]      env_rid,
    input logic [             1:0]      env_rresp,
    input logic [             3:0]      env_rnibble
);

  localparam int unsigned IDS = 1 << AXI_ID_WIDTH;

  // DESIGN
  logic [BUFFERS-1:0] alloc;
  logic [BUFFERS-1:0][LINE_ADDR_WIDTH-1:0] alloc_line;
  logic [BUFFERS-1:0] written;
  logic [BUFFERS-1:0] fill_valid;
  logic [BUFFERS-1:0] fill_done;
  logic [BUFFERS-1:0] fill_poison;
  logic [BUFFERS-1:0] fill_error;
  logic [BUFFERS-1:0][LINE_ADDR_WIDTH-1:0] fill_line;
  logic [BUFFERS-1:0][LINE_BITS-1:0] fill_data;
  logic axi_arvalid;
  logic [AXI_ID_WIDTH-1:0] axi_arid;
  clw_paddr_t axi_araddr;
  logic [7:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic axi_rvalid;
  logic axi_rready;
  logic [BEAT_BITS-1:0] axi_rdata;
  logic axi_rlast;

  clw_icache_fill #(
      .BUFFERS(BUFFERS)
  ) u_fill (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .icache_fill_fence_i   (env_fence),
      .icache_fill_alloc     (alloc),
      .icache_fill_alloc_line(alloc_line),
      .icache_fill_alloc_beat(env_beat),
      .icache_fill_written   (written),
      .fill_icache_valid     (fill_valid),
      .fill_icache_done      (fill_done),
      .fill_icache_poison    (fill_poison),
      .fill_icache_error     (fill_error),
      .fill_icache_line      (fill_line),
      .fill_icache_data      (fill_data),
      .axi_arvalid           (axi_arvalid),
      .axi_arready           (env_arready),
      .axi_arid              (axi_arid),
      .axi_araddr            (axi_araddr),
      .axi_arlen             (axi_arlen),
      .axi_arsize            (axi_arsize),
      .axi_arburst           (axi_arburst),
      .axi_rvalid            (axi_rvalid),
      .axi_rready            (axi_rready),
      .axi_rid               (env_rid),
      .axi_rdata             (axi_rdata),
      .axi_rresp             (env_rresp),
      .axi_rlast             (axi_rlast)
  );

  // MODEL STATE
  logic [IDS-1:0] outstanding_q;
  logic [IDS-1:0][1:0] beats_q;
  logic [BUFFERS-1:0] requested_q;
  logic [BUFFERS-1:0] poisoned_q;
  logic [BUFFERS-1:0] error_q;
  logic [BUFFERS-1:0] last_beat_q;
  logic [BUFFERS-1:0][1:0] line_q;
  logic [BUFFERS-1:0][1:0] first_beat_q;
  logic [BUFFERS-1:0][3:0][3:0] nibble_q;
  logic [BUFFERS-1:0] valid_q;
  logic [BUFFERS-1:0] done_q;
  logic [BUFFERS-1:0] alloc_q;
  logic [BUFFERS-1:0] fence_valid_q;
  logic ar_wait_q;
  logic [AXI_ID_WIDTH-1:0] arid_q;
  clw_paddr_t araddr_q;
  logic ar_idle_q;
  logic active_q;

  // ENVIRONMENT
  // The I-cache allocates a buffer that is free, or finished and clean, never
  // in a fence.i cycle, and frees only a finished buffer outside fence.i.
  // Lines differ only in their two low bits, which keeps the state small.
  logic ar_fire;
  logic r_fire;
  logic r_last;
  logic [1:0] r_beat;
  logic [BUF_IDX_WIDTH-1:0] r_buffer;

  for (genvar k = 0; k < BUFFERS; k++) begin : g_env
    assign written[k] = env_written[k] && fill_valid[k] && fill_done[k] && !env_fence;
    assign alloc[k] = env_alloc[k] && !env_fence && !written[k]
        && (!fill_valid[k] || (fill_done[k] && !fill_poison[k] && !fill_error[k]));
    assign alloc_line[k] = LINE_ADDR_WIDTH'(env_line[k]);
  end

  assign axi_rvalid = active_q && env_rvalid && outstanding_q[env_rid];
  assign axi_rlast = beats_q[env_rid] == 2'd3;
  assign axi_rdata = {(BEAT_BITS / 4) {env_rnibble}};
  assign ar_fire = axi_arvalid && env_arready;
  assign r_fire = axi_rvalid && axi_rready;
  assign r_last = r_fire && axi_rlast;
  assign r_buffer = BUF_IDX_WIDTH'(env_rid);
  assign r_beat = first_beat_q[r_buffer] + beats_q[env_rid];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      outstanding_q <= '0;
      beats_q <= '0;
      requested_q <= '0;
      poisoned_q <= '0;
      error_q <= '0;
      last_beat_q <= '0;
      line_q <= '0;
      first_beat_q <= '0;
      nibble_q <= '0;
      valid_q <= '0;
      done_q <= '0;
      alloc_q <= '0;
      fence_valid_q <= '0;
      ar_wait_q <= 1'b0;
      arid_q <= '0;
      araddr_q <= '0;
      ar_idle_q <= 1'b0;
    end else begin
      active_q <= 1'b1;

      // Bursts
      if (r_fire) begin
        beats_q[env_rid] <= beats_q[env_rid] + 2'd1;
        nibble_q[r_buffer][r_beat] <= env_rnibble;
        if (env_rresp != 2'b00) error_q[r_buffer] <= 1'b1;
      end
      if (r_last) outstanding_q[env_rid] <= 1'b0;
      if (ar_fire) begin
        outstanding_q[axi_arid] <= 1'b1;
        requested_q[BUF_IDX_WIDTH'(axi_arid)] <= 1'b0;
      end

      // Buffers
      for (int k = 0; k < BUFFERS; k++) begin
        last_beat_q[k] <= r_last && r_buffer == BUF_IDX_WIDTH'(k);
        if (env_fence && fill_valid[k]) poisoned_q[k] <= 1'b1;
        if (alloc[k]) begin
          requested_q[k] <= 1'b1;
          poisoned_q[k] <= 1'b0;
          error_q[k] <= 1'b0;
          line_q[k] <= env_line[k];
          first_beat_q[k] <= env_beat[k];
        end
      end
      valid_q <= fill_valid;
      done_q <= fill_done;
      alloc_q <= alloc;
      fence_valid_q <= env_fence ? fill_valid : '0;

      // AR channel
      ar_wait_q <= axi_arvalid && !env_arready;
      arid_q <= axi_arid;
      araddr_q <= axi_araddr;
      ar_idle_q <= !axi_arvalid && |requested_q;
    end
  end

  function automatic logic [LINE_BITS-1:0] expected_data(logic [3:0][3:0] nibbles);
    logic [LINE_BITS-1:0] data;
    for (int beat = 0; beat < 4; beat++) begin
      data[beat*BEAT_BITS+:BEAT_BITS] = {(BEAT_BITS / 4) {nibbles[beat]}};
    end
    return data;
  endfunction

`ifdef FORMAL

  // RESET
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started)
      assume (!rst_n);
      else assume (rst_n);
  end

  // AR CHANNEL
  always_comb begin
    if (active_q) begin
      assert (axi_rready);
      if (axi_arvalid) begin
        assert (axi_arlen == 8'd3 && axi_arsize == 3'd4 && axi_arburst == 2'b10);
        assert (32'(axi_arid) < BUFFERS);
        assert (!outstanding_q[axi_arid]);
        assert (requested_q[BUF_IDX_WIDTH'(axi_arid)]);
        assert (axi_araddr == {LINE_ADDR_WIDTH'(line_q[BUF_IDX_WIDTH'(axi_arid)]),
                               first_beat_q[BUF_IDX_WIDTH'(axi_arid)], 4'd0});
      end
      if (ar_wait_q) assert (axi_arvalid && axi_arid == arid_q && axi_araddr == araddr_q);
      if (ar_idle_q) assert (axi_arvalid || !(|requested_q));
    end
  end

  // BUFFERS
  always_comb begin
    if (active_q) begin
      for (int k = 0; k < BUFFERS; k++) begin
        if (requested_q[k] || outstanding_q[k]) assert (fill_valid[k] && !fill_done[k]);
        if (last_beat_q[k]) assert (fill_valid[k] && fill_done[k]);
        if (alloc_q[k])
          assert (fill_valid[k] && !fill_done[k] && !fill_poison[k] && !fill_error[k]);
        if (!valid_q[k] && fill_valid[k]) assert (alloc_q[k]);
        if (valid_q[k] && !fill_valid[k]) assert (done_q[k]);
        if (fence_valid_q[k]) assert (!fill_valid[k] || fill_poison[k]);
        if (fill_valid[k]) begin
          assert (fill_line[k] == LINE_ADDR_WIDTH'(line_q[k]));
          assert (fill_poison[k] == poisoned_q[k]);
        end
        if (fill_valid[k] && fill_done[k]) begin
          assert (fill_error[k] == error_q[k]);
          if (CHECK_DATA) assert (fill_data[k] == expected_data(nibble_q[k]));
        end
      end
    end
  end

`else

  // AR CHANNEL
  ar_stable :
  assert property (@(posedge clk) disable iff (!active_q)
      axi_arvalid && !env_arready |=> axi_arvalid && $stable(
      axi_arid
  ) && $stable(
      axi_araddr
  ))
  else $error("AR changed or dropped before arready");

  ar_burst :
  assert property (@(posedge clk) disable iff (!active_q)
      axi_arvalid |-> axi_arlen == 8'd3 && axi_arsize == 3'd4 && axi_arburst == 2'b10
      && 32'(axi_arid) < BUFFERS)
  else $error("AR is not a 4-beat wrapping burst of a buffer");

  ar_id_free :
  assert property (@(posedge clk) disable iff (!active_q) axi_arvalid |-> !outstanding_q[axi_arid])
  else $error("ARID %0d reused before its last beat", axi_arid);

  ar_once :
  assert property (@(posedge clk) disable iff (!active_q)
      axi_arvalid |-> requested_q[BUF_IDX_WIDTH'(axi_arid)] && axi_araddr ==
      {LINE_ADDR_WIDTH'(line_q[BUF_IDX_WIDTH'(axi_arid)]), first_beat_q[BUF_IDX_WIDTH'(axi_arid)], 4'd0})
  else $error("AR for ID %0d is not the one read of its allocation", axi_arid);

  ar_progress :
  assert property (@(posedge clk) disable iff (!active_q)
      !axi_arvalid && |requested_q |=> axi_arvalid || !(|requested_q))
  else $error("AR register idle for two cycles while a buffer waits");

  r_ready_high :
  assert property (@(posedge clk) disable iff (!active_q) axi_rready)
  else $error("RREADY low after reset");

  // BUFFERS
  for (genvar k = 0; k < BUFFERS; k++) begin : g_buffer
    in_flight :
    assert property (@(posedge clk) disable iff (!active_q)
        requested_q[k] || outstanding_q[k] |-> fill_valid[k] && !fill_done[k])
    else $error("buffer %0d freed or done before its last beat", k);

    done_at_last :
    assert property (@(posedge clk) disable iff (!active_q)
        r_last && r_buffer == BUF_IDX_WIDTH'(k) |=> fill_valid[k] && fill_done[k])
    else $error("buffer %0d not done after its last beat", k);

    alloc_fresh :
    assert property (@(posedge clk) disable iff (!active_q)
        alloc[k] |=> fill_valid[k] && !fill_done[k] && !fill_poison[k] && !fill_error[k])
    else $error("buffer %0d not fresh after its allocation", k);

    valid_by_alloc :
    assert property (@(posedge clk) disable iff (!active_q)
        !fill_valid[k] && !alloc[k] |=> !fill_valid[k])
    else $error("buffer %0d became valid without an allocation", k);

    free_from_done :
    assert property (@(posedge clk) disable iff (!active_q)
        fill_valid[k] && !fill_done[k] |=> fill_valid[k])
    else $error("buffer %0d freed before it was done", k);

    fence_poison :
    assert property (@(posedge clk) disable iff (!active_q)
        env_fence && fill_valid[k] |=> !fill_valid[k] || fill_poison[k])
    else $error("buffer %0d not poisoned by fence.i", k);

    owned_line :
    assert property (@(posedge clk) disable iff (!active_q)
        fill_valid[k] |-> fill_line[k] == LINE_ADDR_WIDTH'(line_q[k]) && fill_poison[k] == poisoned_q[k])
    else $error("buffer %0d line or poison differs from its allocation", k);

    done_data :
    assert property (@(posedge clk) disable iff (!active_q)
        fill_valid[k] && fill_done[k] |-> fill_error[k] == error_q[k]
        && fill_data[k] == expected_data(
        nibble_q[k]
    ))
    else $error("buffer %0d data or error differs from its beats", k);
  end

`endif

endmodule

`ifndef FORMAL

// Random environment for the Verilator run of the same properties.
module clw_icache_fill_ids_sim;

  localparam int unsigned BUFFERS = 3;
  localparam int unsigned CYCLES = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic [BUFFERS-1:0] env_alloc;
  logic [BUFFERS-1:0][1:0] env_line;
  logic [BUFFERS-1:0][1:0] env_beat;
  logic [BUFFERS-1:0] env_written;
  logic env_fence;
  logic env_arready;
  logic env_rvalid;
  logic [clw_pkg::AXI_ID_WIDTH-1:0] env_rid;
  logic [1:0] env_rresp;
  logic [3:0] env_rnibble;

  clw_icache_fill_ids_formal #(
      .BUFFERS(BUFFERS)
  ) u_proof (
      .clk        (clk),
      .rst_n      (rst_n),
      .env_alloc  (env_alloc),
      .env_line   (env_line),
      .env_beat   (env_beat),
      .env_written(env_written),
      .env_fence  (env_fence),
      .env_arready(env_arready),
      .env_rvalid (env_rvalid),
      .env_rid    (env_rid),
      .env_rresp  (env_rresp),
      .env_rnibble(env_rnibble)
  );

  always #5 clk = ~clk;

  // Inputs change on the falling edge
  always @(negedge clk) begin
    env_alloc   <= BUFFERS'($urandom);
    env_line    <= (2 * BUFFERS)'($urandom);
    env_beat    <= (2 * BUFFERS)'($urandom);
    env_written <= BUFFERS'($urandom);
    env_fence   <= $urandom_range(0, 31) == 0;
    env_arready <= $urandom_range(0, 2) != 0;
    env_rvalid  <= $urandom_range(0, 3) != 0;
    env_rid     <= clw_pkg::AXI_ID_WIDTH'($urandom_range(0, BUFFERS - 1));
    env_rresp   <= $urandom_range(0, 15) == 0 ? 2'b10 : 2'b00;
    env_rnibble <= 4'($urandom);
  end

  // Reset falls after time zero, so every asynchronous reset sees an edge
  // Events counted, so that a run that reaches none of them shows it
  int reads = 0;
  int poisoned = 0;
  int reused = 0;
  int failed = 0;

  always @(posedge clk) begin
    if (rst_n && u_proof.active_q) begin
      reads <= reads + int'(u_proof.ar_fire);
      poisoned <= poisoned + int'(env_fence && |(u_proof.fill_valid & ~u_proof.fill_done));
      reused <= reused + $countones(u_proof.alloc & u_proof.fill_valid);
      failed <= failed + int'(u_proof.r_last && u_proof.error_q[u_proof.r_buffer]);
    end
  end

  initial begin
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (CYCLES) @(negedge clk);
    if (reads == 0 || poisoned == 0 || reused == 0 || failed == 0) begin
      $display(
          "FAIL clw_icache_fill_ids_sim: %0d reads, %0d fence.i in flight, %0d reuses, %0d errors",
          reads, poisoned, reused, failed);
    end else begin
      $display(
          "PASS clw_icache_fill_ids_sim: %0d cycles, %0d reads, %0d fence.i in flight, %0d reuses, %0d errors",
          CYCLES, reads, poisoned, reused, failed);
    end
    $finish;
  end

endmodule

`endif
