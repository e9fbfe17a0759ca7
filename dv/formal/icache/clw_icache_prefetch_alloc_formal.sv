// Prefetch buffer allocation on the ports of clw_icache_prefetch, for SymbiYosys and Verilator.
module clw_icache_prefetch_alloc_formal
  import clw_pkg::*;
#(
    localparam int unsigned FILL_BUFFERS     = 4,
    localparam int unsigned PREFETCH_BUFFERS = 2,
    localparam int unsigned BUFFERS          = FILL_BUFFERS + PREFETCH_BUFFERS,
    localparam int unsigned SETS             = 64,
    localparam int unsigned WAYS             = 8,
    localparam int unsigned WAY_WIDTH        = $clog2(WAYS),
    localparam int unsigned PAGE_PN_WIDTH    = PA_WIDTH - 12,
    localparam int unsigned LINE_ADDR_WIDTH  = PA_WIDTH - 6
) (
    input logic clk,
    input logic rst_n,

    // Free choices of the environment
    input logic                                  env_init_done,
    input logic                                  env_kill,
    input logic                                  env_offer,
    input logic [                 3:0]           env_offer_line,
    input logic [   FTQ_IDX_WIDTH-1:0]           env_offer_idx,
    input logic                                  env_probe_hit,
    input logic [                 1:0]           env_probe_ppn,
    input logic [            SETS-1:0][WAYS-1:0] env_line_valid,
    input logic                                  env_write,
    input logic [                 3:0]           env_write_line,
    input logic [       WAY_WIDTH-1:0]           env_write_way,
    input logic [         BUFFERS-1:0]           env_buf_live,
    input logic [         BUFFERS-1:0][     3:0] env_buf_line,
    input logic [PREFETCH_BUFFERS-1:0]           env_buf_valid,
    input logic [PREFETCH_BUFFERS-1:0]           env_buf_done,
    input logic [PREFETCH_BUFFERS-1:0]           env_buf_clean,
    input logic                                  env_fill_alloc,
    input logic [                 3:0]           env_fill_line,
    input logic [PREFETCH_BUFFERS-1:0]           env_take,
    input logic                                  env_fetch_go,
    input logic [   FTQ_IDX_WIDTH-1:0]           env_fetch_idx,
    input logic                                  env_served,
    input logic [   FTQ_IDX_WIDTH-1:0]           env_served_idx
);

  // Lines are 16 pages of one line each: PPN bits 1 and 0 and set bits 1 and 0
  function automatic logic [LINE_ADDR_WIDTH-1:0] line_of(logic [3:0] short_line);
    return LINE_ADDR_WIDTH'({short_line[3:2], 4'd0, short_line[1:0]});
  endfunction

  // ENVIRONMENT
  // The init sweep ends once. Buffer state comes from clw_icache_fill: done
  // only while valid, and a clean flag only on a done buffer.
  logic active_q;
  logic init_done_q;
  logic [PREFETCH_BUFFERS-1:0] buf_valid;
  logic [PREFETCH_BUFFERS-1:0] buf_done;
  logic [PREFETCH_BUFFERS-1:0] buf_clean;
  logic [BUFFERS-1:0][LINE_ADDR_WIDTH-1:0] buf_line;
  logic [PREFETCH_BUFFERS-1:0] take;
  clw_pc_t offer_pc;

  assign buf_valid = env_buf_valid;
  assign buf_done = env_buf_valid & env_buf_done;
  assign buf_clean = env_buf_valid & env_buf_done & env_buf_clean;
  assign take = env_take & buf_valid;
  assign offer_pc = XLEN'({env_offer_line[3:2], 4'd0, env_offer_line[1:0], 6'd0});

  for (genvar k = 0; k < BUFFERS; k++) begin : g_line
    assign buf_line[k] = line_of(env_buf_line[k]);
  end

  // DESIGN
  logic icache_ftq_prefetch_ready;
  logic probe_valid_p0;
  clw_pc_t probe_vaddr_p0;
  logic [PREFETCH_BUFFERS-1:0] alloc;
  logic [LINE_ADDR_WIDTH-1:0] alloc_line;
  logic [PREFETCH_BUFFERS-1:0] taken;
  logic perf_prefetch_hit;

  clw_icache_prefetch #(
      .FILL_BUFFERS    (FILL_BUFFERS),
      .PREFETCH_BUFFERS(PREFETCH_BUFFERS)
  ) u_prefetch (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .ifu_init_done             (init_done_q),
      .icache_prefetch_kill      (env_kill),
      .ftq_icache_prefetch_valid (env_offer),
      .ftq_icache_prefetch_pc    (offer_pc),
      .ftq_icache_prefetch_idx   (env_offer_idx),
      .icache_ftq_prefetch_ready (icache_ftq_prefetch_ready),
      .icache_itlb_probe_valid_p0(probe_valid_p0),
      .icache_itlb_probe_vaddr_p0(probe_vaddr_p0),
      .itlb_icache_probe_hit_p1  (env_probe_hit),
      .itlb_icache_probe_ppn_p1  (PAGE_PN_WIDTH'(env_probe_ppn)),
      .icache_prefetch_line_valid(env_line_valid),
      .icache_prefetch_write     (env_write),
      .icache_prefetch_write_line(line_of(env_write_line)),
      .icache_prefetch_write_way (env_write_way),
      .icache_prefetch_buf_live  (env_buf_live),
      .icache_prefetch_buf_line  (buf_line),
      .icache_prefetch_buf_valid (buf_valid),
      .icache_prefetch_buf_done  (buf_done),
      .icache_prefetch_buf_clean (buf_clean),
      .icache_prefetch_fill_alloc(env_fill_alloc),
      .icache_prefetch_fill_line (line_of(env_fill_line)),
      .icache_prefetch_take      (take),
      .icache_prefetch_fetch_go  (env_fetch_go),
      .icache_prefetch_fetch_idx (env_fetch_idx),
      .icache_prefetch_served    (env_served),
      .icache_prefetch_served_idx(env_served_idx),
      .prefetch_icache_alloc     (alloc),
      .prefetch_icache_alloc_line(alloc_line),
      .prefetch_icache_taken     (taken),
      .perf_prefetch_hit         (perf_prefetch_hit)
  );

  // MODEL STATE
  // The block in p1 is the one p0 took in the cycle before
  logic p1_valid_q;
  logic [LINE_ADDR_WIDTH-1:0] p1_line_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      init_done_q <= 1'b0;
      p1_valid_q <= 1'b0;
      p1_line_q <= '0;
    end else begin
      active_q <= 1'b1;
      if (env_init_done) init_done_q <= 1'b1;
      p1_valid_q <= env_offer && icache_ftq_prefetch_ready;
      p1_line_q  <= offer_pc[PA_WIDTH-1:6];
    end
  end

  // PROPERTIES
  logic [PREFETCH_BUFFERS-1:0] alloc_allowed;
  logic lower_free;
  logic line_held;
  logic [LINE_ADDR_WIDTH-1:0] probed_line;

  assign probed_line = {PAGE_PN_WIDTH'(env_probe_ppn), p1_line_q[5:0]};

  always_comb begin
    lower_free = 1'b0;
    for (int k = 0; k < PREFETCH_BUFFERS; k++) begin
      alloc_allowed[k] = (!buf_valid[k] || (buf_clean[k] && !taken[k] && !take[k])) && !lower_free
          && !(buf_valid[k] && !(&buf_valid));
      lower_free = lower_free || !buf_valid[k];
    end
    line_held = env_fill_alloc && line_of(env_fill_line) == alloc_line;
    for (int j = 0; j < BUFFERS; j++) begin
      if (env_buf_live[j] && buf_line[j] == alloc_line) line_held = 1'b1;
    end
  end

`ifdef FORMAL

  // RESET
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started)
      assume (!rst_n);
      else assume (rst_n);
  end

  always_comb begin
    if (active_q) begin
      if (icache_ftq_prefetch_ready) assert (init_done_q && !env_kill);
      assert ((alloc & (alloc - 1'b1)) == '0);
      if (|alloc) begin
        assert (init_done_q && !env_kill);
        assert ((alloc & ~alloc_allowed) == '0);
        assert (!line_held);
        assert (p1_valid_q && env_probe_hit && alloc_line == probed_line);
      end
    end
  end

`else

  ready_when_idle :
  assert property (@(posedge clk) disable iff (!active_q)
      icache_ftq_prefetch_ready |-> init_done_q && !env_kill)
  else $error("prefetch offer taken before init or in a kill cycle");

  alloc_one :
  assert property (@(posedge clk) disable iff (!active_q) $onehot0(alloc))
  else $error("two prefetch buffers allocated in one cycle");

  alloc_free_or_done :
  assert property (@(posedge clk) disable iff (!active_q)
      |alloc |-> init_done_q && !env_kill && (alloc & ~alloc_allowed) == '0)
  else $error("prefetch buffer %b allocated while in flight, taken or not the first free", alloc);

  alloc_new_line :
  assert property (@(posedge clk) disable iff (!active_q) |alloc |-> !line_held)
  else $error("prefetch of line %h that a live buffer or a fill holds", alloc_line);

  alloc_probed :
  assert property (@(posedge clk) disable iff (!active_q)
      |alloc |-> p1_valid_q && env_probe_hit && alloc_line == probed_line)
  else $error("prefetch of line %h that p1 did not probe", alloc_line);

`endif

endmodule

`ifndef FORMAL

// Random environment for the Verilator run of the same properties.
module clw_icache_prefetch_alloc_sim;

  localparam int unsigned CYCLES = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic env_init_done;
  logic env_kill;
  logic env_offer;
  logic [3:0] env_offer_line;
  logic [clw_pkg::FTQ_IDX_WIDTH-1:0] env_offer_idx;
  logic env_probe_hit;
  logic [1:0] env_probe_ppn;
  logic [63:0][7:0] env_line_valid;
  logic env_write;
  logic [3:0] env_write_line;
  logic [2:0] env_write_way;
  logic [5:0] env_buf_live;
  logic [5:0][3:0] env_buf_line;
  logic [1:0] env_buf_valid;
  logic [1:0] env_buf_done;
  logic [1:0] env_buf_clean;
  logic env_fill_alloc;
  logic [3:0] env_fill_line;
  logic [1:0] env_take;
  logic env_fetch_go;
  logic [clw_pkg::FTQ_IDX_WIDTH-1:0] env_fetch_idx;
  logic env_served;
  logic [clw_pkg::FTQ_IDX_WIDTH-1:0] env_served_idx;

  clw_icache_prefetch_alloc_formal u_proof (
      .clk           (clk),
      .rst_n         (rst_n),
      .env_init_done (env_init_done),
      .env_kill      (env_kill),
      .env_offer     (env_offer),
      .env_offer_line(env_offer_line),
      .env_offer_idx (env_offer_idx),
      .env_probe_hit (env_probe_hit),
      .env_probe_ppn (env_probe_ppn),
      .env_line_valid(env_line_valid),
      .env_write     (env_write),
      .env_write_line(env_write_line),
      .env_write_way (env_write_way),
      .env_buf_live  (env_buf_live),
      .env_buf_line  (env_buf_line),
      .env_buf_valid (env_buf_valid),
      .env_buf_done  (env_buf_done),
      .env_buf_clean (env_buf_clean),
      .env_fill_alloc(env_fill_alloc),
      .env_fill_line (env_fill_line),
      .env_take      (env_take),
      .env_fetch_go  (env_fetch_go),
      .env_fetch_idx (env_fetch_idx),
      .env_served    (env_served),
      .env_served_idx(env_served_idx)
  );

  always #5 clk = ~clk;

  // Inputs change on the falling edge. Few lines are valid and few buffers
  // live, so that probes reach p1 and allocate.
  always @(negedge clk) begin
    env_init_done  <= $urandom_range(0, 31) == 0;
    env_kill       <= $urandom_range(0, 15) == 0;
    env_offer      <= 1'($urandom);
    env_offer_line <= 4'($urandom);
    env_offer_idx  <= 6'($urandom_range(0, 47));
    env_probe_hit  <= $urandom_range(0, 3) != 0;
    env_probe_ppn  <= 2'($urandom);
    for (int set = 0; set < 64; set++) env_line_valid[set] <= 8'($urandom) & 8'($urandom);
    env_write      <= $urandom_range(0, 7) == 0;
    env_write_line <= 4'($urandom);
    env_write_way  <= 3'($urandom);
    env_buf_live   <= 6'($urandom) & 6'($urandom);
    for (int k = 0; k < 6; k++) env_buf_line[k] <= 4'($urandom);
    env_buf_valid  <= 2'($urandom);
    env_buf_done   <= 2'($urandom);
    env_buf_clean  <= 2'($urandom);
    env_fill_alloc <= $urandom_range(0, 3) == 0;
    env_fill_line  <= 4'($urandom);
    env_take       <= $urandom_range(0, 3) == 0 ? 2'($urandom) : 2'b00;
    env_fetch_go   <= 1'($urandom);
    env_fetch_idx  <= 6'($urandom_range(0, 47));
    env_served     <= 1'($urandom);
    env_served_idx <= 6'($urandom_range(0, 47));
  end

  // Events counted, so that a run that reaches none of them shows it
  int allocations = 0;
  int reuses = 0;

  always @(posedge clk) begin
    if (rst_n && u_proof.active_q) begin
      allocations <= allocations + int'(|u_proof.alloc);
      reuses <= reuses + int'(|(u_proof.alloc & u_proof.buf_valid));
    end
  end

  // Reset falls after time zero, so every asynchronous reset sees an edge
  initial begin
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (CYCLES) @(negedge clk);
    if (allocations == 0 || reuses == 0) begin
      $display("FAIL clw_icache_prefetch_alloc_sim: %0d allocations, %0d reuses", allocations,
               reuses);
    end else begin
      $display(
          "PASS clw_icache_prefetch_alloc_sim: %0d cycles, %0d allocations, %0d reuses of a done buffer",
          CYCLES, allocations, reuses);
    end
    $finish;
  end

endmodule

`endif
