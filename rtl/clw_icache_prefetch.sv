// Prefetch probe pipeline p0 and p1 and the choice of prefetch buffers.
module clw_icache_prefetch
  import clw_pkg::*;
#(
    parameter  int unsigned FILL_BUFFERS     = 4,
    parameter  int unsigned PREFETCH_BUFFERS = 2,
    localparam int unsigned BUFFERS          = FILL_BUFFERS + PREFETCH_BUFFERS,
    localparam int unsigned PB_IDX_WIDTH     = $clog2(PREFETCH_BUFFERS),
    localparam int unsigned SETS             = 64,
    localparam int unsigned WAYS             = 8,
    localparam int unsigned SET_WIDTH        = $clog2(SETS),
    localparam int unsigned WAY_WIDTH        = $clog2(WAYS),
    localparam int unsigned PAGE_PN_WIDTH    = PA_WIDTH - 12,
    localparam int unsigned LINE_ADDR_WIDTH  = PA_WIDTH - 6
) (
    input logic clk,
    input logic rst_n,
    input logic ifu_init_done,
    input logic icache_prefetch_kill, // kill or redirect in this cycle

    // FTQ
    input  logic         ftq_icache_prefetch_valid,
    input  clw_pc_t      ftq_icache_prefetch_pc,
    input  clw_ftq_idx_t ftq_icache_prefetch_idx,
    output logic         icache_ftq_prefetch_ready,

    // ITLB PROBE
    output logic                        icache_itlb_probe_valid_p0,
    output clw_pc_t                     icache_itlb_probe_vaddr_p0,
    input  logic                        itlb_icache_probe_hit_p1,
    input  logic    [PAGE_PN_WIDTH-1:0] itlb_icache_probe_ppn_p1,

    // CACHE STATE AND LINE WRITES
    input logic [SETS-1:0][WAYS-1:0] icache_prefetch_line_valid,
    input logic icache_prefetch_write,
    input logic [LINE_ADDR_WIDTH-1:0] icache_prefetch_write_line,
    input logic [WAY_WIDTH-1:0] icache_prefetch_write_way,

    // BUFFERS
    input logic [BUFFERS-1:0] icache_prefetch_buf_live,
    input logic [BUFFERS-1:0][LINE_ADDR_WIDTH-1:0] icache_prefetch_buf_line,
    input logic [PREFETCH_BUFFERS-1:0] icache_prefetch_buf_valid,
    input logic [PREFETCH_BUFFERS-1:0] icache_prefetch_buf_done,
    input logic [PREFETCH_BUFFERS-1:0] icache_prefetch_buf_clean,  // no error or poison

    // DEMAND FETCH
    input logic icache_prefetch_fill_alloc,
    input logic [LINE_ADDR_WIDTH-1:0] icache_prefetch_fill_line,
    input logic [PREFETCH_BUFFERS-1:0] icache_prefetch_take,  // f1 uses the buffer
    input logic icache_prefetch_fetch_go,
    input clw_ftq_idx_t icache_prefetch_fetch_idx,
    input logic icache_prefetch_served,  // any source takes a block
    input clw_ftq_idx_t icache_prefetch_served_idx,

    // ALLOCATION
    output logic [PREFETCH_BUFFERS-1:0] prefetch_icache_alloc,
    output logic [ LINE_ADDR_WIDTH-1:0] prefetch_icache_alloc_line,
    output logic [PREFETCH_BUFFERS-1:0] prefetch_icache_taken,

    output logic perf_prefetch_hit
);

  // BUFFER FLAGS
  logic [PREFETCH_BUFFERS-1:0] taken_q;
  logic [PREFETCH_BUFFERS-1:0] released_q;
  clw_ftq_idx_t [PREFETCH_BUFFERS-1:0] owner_q;  // FTQ entry that allocated the buffer
  logic [PREFETCH_BUFFERS-1:0] reusable;
  logic [PREFETCH_BUFFERS-1:0] candidate;
  logic [1:0] reusable_count;

  for (genvar k = 0; k < PREFETCH_BUFFERS; k++) begin : g_reusable
    assign reusable[k] = !icache_prefetch_buf_valid[k] || (icache_prefetch_buf_done[k]
        && icache_prefetch_buf_clean[k] && !taken_q[k] && released_q[k]);
    assign candidate[k] = reusable[k] && !icache_prefetch_take[k];
  end

  always_comb begin
    reusable_count = '0;
    for (int unsigned k = 0; k < PREFETCH_BUFFERS; k++) begin
      reusable_count = reusable_count + 2'(reusable[k]);
    end
  end

  // P0
  logic p1_valid_q;
  logic last_valid_q;
  logic [XLEN-1:6] last_line_q;
  logic p0_take;
  logic p0_same_line;
  logic p0_probe;

  // A buffer must stay free for a p1 that may allocate in this cycle.
  assign icache_ftq_prefetch_ready = ifu_init_done && !icache_prefetch_kill
      && reusable_count > 2'(p1_valid_q);
  assign p0_take = ftq_icache_prefetch_valid && icache_ftq_prefetch_ready;
  assign p0_same_line = last_valid_q && last_line_q == ftq_icache_prefetch_pc[XLEN-1:6];
  assign p0_probe = p0_take && !p0_same_line;

  assign icache_itlb_probe_valid_p0 = p0_probe;
  assign icache_itlb_probe_vaddr_p0 = ftq_icache_prefetch_pc;

  // TAG COPY
  // Line writes update this copy together with the main tags, so the probe
  // reads tags without taking an f0 cycle.
  logic [WAYS-1:0][PAGE_PN_WIDTH-1:0] tag_rdata;

  for (genvar w = 0; w < WAYS; w++) begin : g_tag_copy
    clw_ram_1r1w #(
        .DEPTH(SETS),
        .WIDTH(PAGE_PN_WIDTH)
    ) u_tag_copy (
        .clk    (clk),
        .rd_en  (p0_probe),
        .rd_addr(ftq_icache_prefetch_pc[11:6]),
        .rd_data(tag_rdata[w]),
        .wr_en  (icache_prefetch_write && icache_prefetch_write_way == WAY_WIDTH'(w)),
        .wr_addr(icache_prefetch_write_line[SET_WIDTH-1:0]),
        .wr_data(icache_prefetch_write_line[LINE_ADDR_WIDTH-1:SET_WIDTH])
    );
  end

  // P1 REGISTERS
  logic [SET_WIDTH-1:0] p1_set_q;
  clw_ftq_idx_t p1_owner_q;
  logic written_valid_q;
  logic [LINE_ADDR_WIDTH-1:0] written_line_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q <= 1'b0;
      last_valid_q <= 1'b0;
      written_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= p0_probe;
      if (icache_prefetch_kill) begin
        last_valid_q <= 1'b0;
      end else if (p0_take) begin
        last_valid_q <= 1'b1;
      end
      written_valid_q <= icache_prefetch_write;
    end
  end

  always_ff @(posedge clk) begin
    if (p0_take) last_line_q <= ftq_icache_prefetch_pc[XLEN-1:6];
    if (p0_probe) begin
      p1_set_q   <= ftq_icache_prefetch_pc[11:6];
      p1_owner_q <= ftq_icache_prefetch_idx;
    end
    if (icache_prefetch_write) written_line_q <= icache_prefetch_write_line;
  end

  // P1 CHECKS
  logic [LINE_ADDR_WIDTH-1:0] p1_line;
  logic p1_tag_hit;
  logic p1_buf_hit;
  logic p1_skip;
  logic p1_found;
  logic [PB_IDX_WIDTH-1:0] p1_pick;
  logic p1_alloc;

  assign p1_line = {itlb_icache_probe_ppn_p1, p1_set_q};

  always_comb begin
    p1_tag_hit = 1'b0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      if (icache_prefetch_line_valid[p1_set_q][w] && tag_rdata[w] == itlb_icache_probe_ppn_p1) begin
        p1_tag_hit = 1'b1;
      end
    end

    p1_buf_hit = 1'b0;
    for (int unsigned k = 0; k < BUFFERS; k++) begin
      if (icache_prefetch_buf_live[k] && icache_prefetch_buf_line[k] == p1_line) p1_buf_hit = 1'b1;
    end

    // A free buffer goes before one that still holds a line.
    p1_found = 1'b0;
    p1_pick  = '0;
    for (int unsigned k = 0; k < PREFETCH_BUFFERS; k++) begin
      if (!p1_found && candidate[k] && !icache_prefetch_buf_valid[k]) begin
        p1_found = 1'b1;
        p1_pick  = PB_IDX_WIDTH'(k);
      end
    end
    for (int unsigned k = 0; k < PREFETCH_BUFFERS; k++) begin
      if (!p1_found && candidate[k]) begin
        p1_found = 1'b1;
        p1_pick  = PB_IDX_WIDTH'(k);
      end
    end
  end

  // The line written in the previous cycle is missing from the tag copy read in p0.
  assign p1_skip = !itlb_icache_probe_hit_p1 || p1_tag_hit || p1_buf_hit
      || (icache_prefetch_fill_alloc && icache_prefetch_fill_line == p1_line)
      || (written_valid_q && written_line_q == p1_line);
  assign p1_alloc = p1_valid_q && !icache_prefetch_kill && !p1_skip && p1_found;

  always_comb begin
    prefetch_icache_alloc = '0;
    prefetch_icache_alloc[p1_pick] = p1_alloc;
  end

  assign prefetch_icache_alloc_line = p1_line;
  assign prefetch_icache_taken = taken_q;

  // FLAG UPDATE
  logic [PREFETCH_BUFFERS-1:0] first_take;

  // A buffer is released once its owner block reaches f0 or leaves the FTQ for
  // the micro-op cache, which never passes it to f0.
  for (genvar k = 0; k < PREFETCH_BUFFERS; k++) begin : g_flags
    logic owner_fetched;

    assign owner_fetched = (icache_prefetch_fetch_go && icache_prefetch_fetch_idx == owner_q[k])
        || (icache_prefetch_served && icache_prefetch_served_idx == owner_q[k]);
    assign first_take[k] = icache_prefetch_take[k] && !taken_q[k];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        taken_q[k] <= 1'b0;
        released_q[k] <= 1'b0;
      end else if (prefetch_icache_alloc[k]) begin
        taken_q[k] <= 1'b0;
        released_q[k] <= 1'b0;
      end else begin
        if (icache_prefetch_take[k]) taken_q[k] <= 1'b1;
        if (icache_prefetch_kill || owner_fetched) released_q[k] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (prefetch_icache_alloc[k]) owner_q[k] <= p1_owner_q;
    end
  end

  // PERFORMANCE
  logic perf_hit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      perf_hit_q <= 1'b0;
    end else begin
      perf_hit_q <= |first_take;
    end
  end

  assign perf_prefetch_hit = perf_hit_q;

endmodule
