// Fetch pipeline f0 and f1, 32 KiB instruction cache, in-order return queue and prefetch.
module clw_icache
  import clw_pkg::*;
#(
    localparam int unsigned SETS             = 64,
    localparam int unsigned WAYS             = 8,
    localparam int unsigned SET_WIDTH        = $clog2(SETS),
    localparam int unsigned WAY_WIDTH        = $clog2(WAYS),
    localparam int unsigned FILL_BUFFERS     = 4,
    localparam int unsigned FB_IDX_WIDTH     = $clog2(FILL_BUFFERS),
    localparam int unsigned PREFETCH_BUFFERS = 2,
    localparam int unsigned BUFFERS          = FILL_BUFFERS + PREFETCH_BUFFERS,
    localparam int unsigned BUF_IDX_WIDTH    = $clog2(BUFFERS),
    localparam int unsigned PAGE_PN_WIDTH    = PA_WIDTH - 12
) (
    input logic clk,
    input logic rst_n,
    input logic ifu_init_done,

    // FLUSH AND REDIRECT
    input clw_flush_t    flush,
    input logic          rec_ifu_kill,
    input clw_redirect_t rec_ifu_redirect,

    // FTQ
    input  logic           ftq_fetch_valid,
    input  clw_ftq_fetch_t ftq_fetch_block,
    output logic           fetch_ftq_ready,

    // PREFETCH
    input  logic         ftq_icache_prefetch_valid,
    input  clw_pc_t      ftq_icache_prefetch_pc,
    input  clw_ftq_idx_t ftq_icache_prefetch_idx,
    output logic         icache_ftq_prefetch_ready,
    input  logic         ftq_icache_served,          // fetch takes a block from either source
    input  clw_ftq_idx_t ftq_icache_served_idx,

    // PREDECODE
    output logic             icache_pd_valid,
    output clw_fetch_block_t icache_pd_block,
    input  logic             pd_icache_ready,

    // DECODE
    input logic dec_icache_stop,

    // ITLB
    output logic                               icache_itlb_valid_f0,
    output clw_pc_t                            icache_itlb_vaddr_f0,
    input  logic                               itlb_icache_miss_f1,
    input  logic           [PAGE_PN_WIDTH-1:0] itlb_icache_ppn_f1,
    input  logic                               itlb_icache_exc_valid_f1,
    input  clw_exc_cause_e                     itlb_icache_exc_cause_f1,
    input  logic                               itlb_icache_busy,
    output logic                               icache_itlb_probe_valid_p0,
    output clw_pc_t                            icache_itlb_probe_vaddr_p0,
    input  logic                               itlb_icache_probe_hit_p1,
    input  logic           [PAGE_PN_WIDTH-1:0] itlb_icache_probe_ppn_p1,

    // AXI4 READ
    output logic                            axi_arvalid,
    input  logic                            axi_arready,
    output logic       [  AXI_ID_WIDTH-1:0] axi_arid,
    output clw_paddr_t                      axi_araddr,
    output logic       [               7:0] axi_arlen,
    output logic       [               2:0] axi_arsize,
    output logic       [               1:0] axi_arburst,
    input  logic                            axi_rvalid,
    output logic                            axi_rready,
    input  logic       [  AXI_ID_WIDTH-1:0] axi_rid,
    input  logic       [AXI_DATA_WIDTH-1:0] axi_rdata,
    input  logic       [               1:0] axi_rresp,
    input  logic                            axi_rlast,

    // MICRO-OP CACHE INCLUSION
    output logic icache_uopc_evict_valid,
    output logic [SET_WIDTH-1:0] icache_uopc_evict_set,
    output logic [WAY_WIDTH-1:0] icache_uopc_evict_way,
    output logic icache_uopc_write_valid,
    output logic [BUF_IDX_WIDTH-1:0] icache_uopc_write_buffer,
    output logic icache_uopc_link_valid,
    output clw_ftq_idx_t icache_uopc_link_idx,
    output logic icache_uopc_link_next,
    output logic [SET_WIDTH-1:0] icache_uopc_link_set,
    output logic icache_uopc_link_pending,  // bytes still in a buffer
    output logic [WAY_WIDTH-1:0] icache_uopc_link_id,  // way, or buffer while pending

    output logic perf_icache_miss,
    output logic perf_prefetch_hit
);

  localparam int unsigned HALVES = 2;
  localparam int unsigned HALF_BITS = BLOCK_BYTES * 8;
  localparam int unsigned LINE_BITS = LINE_BYTES * 8;
  localparam int unsigned LINE_ADDR_WIDTH = PA_WIDTH - 6;
  localparam int unsigned RQ_ENTRIES = 8;
  localparam int unsigned RQ_IDX_WIDTH = $clog2(RQ_ENTRIES);
  localparam int unsigned PLRU_BITS = WAYS - 1;
  localparam clw_offset_t NEXT_WINDOW_OFFSET = clw_offset_t'(BLOCK_HALFWORDS);  // first halfword of the next window
  localparam clw_offset_t LAST_WINDOW_OFFSET = clw_offset_t'(BLOCK_HALFWORDS - 1);

  typedef enum logic [2:0] {
    PART_DONE,
    PART_BUSY,  // in f0 or f1
    PART_TLB,   // replays once the ITLB walk ends
    PART_NOFB,  // replays once a fill buffer is free
    PART_FILL   // waits for its fill or prefetch buffer
  } part_state_e;

  typedef struct packed {
    part_state_e              state;
    logic [BUF_IDX_WIDTH-1:0] fb;
    logic                     exc_valid;
    clw_exc_cause_e           exc_cause;
    logic                     absent;     // next window not read, its halfword left out
  } part_t;

  typedef struct packed {
    logic [RQ_IDX_WIDTH-1:0] entry;
    logic                    is_next;    // extra access for the next window
    logic [SET_WIDTH-1:0]    set;
    logic                    half;
    logic                    read_next;  // half 1 read too, for the next window
    logic                    optional;   // next window used on an ITLB and cache hit only
  } access_t;

  // FLUSH DECODE
  logic fence_i;
  logic redirect_any;

  assign fence_i = flush.valid && flush.kind == FLUSH_FENCE_I;
  assign redirect_any = rec_ifu_kill || rec_ifu_redirect.valid;

  // RETURN QUEUE STATE
  logic [RQ_ENTRIES-1:0] rq_valid_q;
  clw_ftq_fetch_t [RQ_ENTRIES-1:0] rq_block_q;
  clw_pc_t [RQ_ENTRIES-1:0] rq_next_pc_q;  // base of the next window
  logic [RQ_ENTRIES-1:0] rq_need_next_q;
  logic [RQ_ENTRIES-1:0] rq_separate_q;  // next window is in the next line
  part_t [RQ_ENTRIES-1:0] rq_main_q;
  part_t [RQ_ENTRIES-1:0] rq_next_q;
  logic [RQ_ENTRIES-1:0][HALF_BITS-1:0] rq_data_q;
  logic [RQ_ENTRIES-1:0][15:0] rq_next_data_q;
  logic [RQ_IDX_WIDTH-1:0] rq_head_q;
  logic [RQ_IDX_WIDTH-1:0] rq_tail_q;
  logic [RQ_IDX_WIDTH:0] rq_count_q;

  logic halt_q;
  logic extra_pending_q;
  logic [RQ_IDX_WIDTH-1:0] extra_entry_q;
  logic f1_valid_q;
  access_t f1_q;

  // CACHE STATE
  logic [SETS-1:0][WAYS-1:0] line_valid_q;
  logic [SETS-1:0][PLRU_BITS-1:0] plru_q;

  // FILL AND PREFETCH BUFFERS
  // Buffers 0 to 3 are fill buffers and 4 and 5 prefetch buffers. The buffer
  // number is the AXI ID.
  logic fill_alloc_valid;
  logic [FB_IDX_WIDTH-1:0] fill_alloc_idx;
  logic [LINE_ADDR_WIDTH-1:0] fill_alloc_line;
  logic [1:0] fill_alloc_beat;
  logic [PREFETCH_BUFFERS-1:0] prefetch_alloc;
  logic [LINE_ADDR_WIDTH-1:0] prefetch_alloc_line;
  logic [PREFETCH_BUFFERS-1:0] prefetch_taken;
  logic [BUFFERS-1:0] buf_alloc;
  logic [BUFFERS-1:0][LINE_ADDR_WIDTH-1:0] buf_alloc_line;
  logic [BUFFERS-1:0][1:0] buf_alloc_beat;
  logic [BUFFERS-1:0] fill_written;
  logic [BUFFERS-1:0] fb_valid;
  logic [BUFFERS-1:0] fb_done;
  logic [BUFFERS-1:0] fb_poison;
  logic [BUFFERS-1:0] fb_error;
  logic [BUFFERS-1:0][LINE_ADDR_WIDTH-1:0] fb_line;
  logic [BUFFERS-1:0][LINE_BITS-1:0] fb_data;

  always_comb begin
    for (int unsigned k = 0; k < BUFFERS; k++) begin
      if (k < FILL_BUFFERS) begin
        buf_alloc[k] = fill_alloc_valid && fill_alloc_idx == FB_IDX_WIDTH'(k);
        buf_alloc_line[k] = fill_alloc_line;
        buf_alloc_beat[k] = fill_alloc_beat;
      end else begin
        buf_alloc[k] = prefetch_alloc[k-FILL_BUFFERS];
        buf_alloc_line[k] = prefetch_alloc_line;
        buf_alloc_beat[k] = 2'd0;
      end
    end
  end

  clw_icache_fill #(
      .BUFFERS(BUFFERS)
  ) u_fill (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .icache_fill_fence_i   (fence_i),
      .icache_fill_alloc     (buf_alloc),
      .icache_fill_alloc_line(buf_alloc_line),
      .icache_fill_alloc_beat(buf_alloc_beat),
      .icache_fill_written   (fill_written),
      .fill_icache_valid     (fb_valid),
      .fill_icache_done      (fb_done),
      .fill_icache_poison    (fb_poison),
      .fill_icache_error     (fb_error),
      .fill_icache_line      (fb_line),
      .fill_icache_data      (fb_data),
      .axi_arvalid           (axi_arvalid),
      .axi_arready           (axi_arready),
      .axi_arid              (axi_arid),
      .axi_araddr            (axi_araddr),
      .axi_arlen             (axi_arlen),
      .axi_arsize            (axi_arsize),
      .axi_arburst           (axi_arburst),
      .axi_rvalid            (axi_rvalid),
      .axi_rready            (axi_rready),
      .axi_rid               (axi_rid),
      .axi_rdata             (axi_rdata),
      .axi_rresp             (axi_rresp),
      .axi_rlast             (axi_rlast)
  );

  logic [BUFFERS-1:0] fb_live;
  logic [BUFFERS-1:0] fb_clean;
  logic [BUFFERS-1:0] fb_writable;
  logic fb_free_found;
  logic [FB_IDX_WIDTH-1:0] fb_free_idx;

  // A prefetch buffer with an error is never matched, so the demand access
  // reads the line again and reports only its own error.
  always_comb begin
    for (int unsigned k = 0; k < BUFFERS; k++) begin
      fb_clean[k] = !fb_poison[k] && !fb_error[k];
      if (k < FILL_BUFFERS) begin
        fb_live[k] = fb_valid[k] && !fb_poison[k];
        fb_writable[k] = fb_done[k] && fb_clean[k];
      end else begin
        fb_live[k] = fb_valid[k] && fb_clean[k];
        fb_writable[k] = fb_done[k] && fb_clean[k] && prefetch_taken[k-FILL_BUFFERS];
      end
    end
  end

  always_comb begin
    fb_free_found = 1'b0;
    fb_free_idx   = '0;
    for (int unsigned k = 0; k < FILL_BUFFERS; k++) begin
      if (!fb_free_found && !fb_valid[k]) begin
        fb_free_found = 1'b1;
        fb_free_idx   = FB_IDX_WIDTH'(k);
      end
    end
  end

  // PSEUDO-LRU
  function automatic logic [PLRU_BITS-1:0] plru_touch(logic [PLRU_BITS-1:0] state,
                                                      logic [WAY_WIDTH-1:0] way);
    logic [PLRU_BITS-1:0] next;
    next = state;
    next[0] = ~way[2];
    if (way[2]) next[2] = ~way[1];
    else next[1] = ~way[1];
    case (way[2:1])
      2'd0: next[3] = ~way[0];
      2'd1: next[4] = ~way[0];
      2'd2: next[5] = ~way[0];
      default: next[6] = ~way[0];
    endcase
    return next;
  endfunction

  function automatic logic [WAY_WIDTH-1:0] plru_victim(logic [PLRU_BITS-1:0] state);
    logic [WAY_WIDTH-1:0] way;
    way[2] = state[0];
    way[1] = way[2] ? state[2] : state[1];
    case (way[2:1])
      2'd0: way[0] = state[3];
      2'd1: way[0] = state[4];
      2'd2: way[0] = state[5];
      default: way[0] = state[6];
    endcase
    return way;
  endfunction

  // LINE WRITE
  // A completed fill takes the arrays ahead of f0 because f0 reads every way.
  // The buffer, set and way are chosen one cycle before the write, so that
  // the write and its report to the micro-op cache start at flops. No choice
  // is made while a write is in flight, so a chosen way never goes stale.
  logic choose_found;
  logic [BUF_IDX_WIDTH-1:0] choose_idx;
  logic choose_now;
  logic [SET_WIDTH-1:0] choose_set;
  logic [WAYS-1:0] choose_set_valid;
  logic invalid_found;
  logic [WAY_WIDTH-1:0] invalid_way;
  logic [WAY_WIDTH-1:0] choose_way;

  always_comb begin
    choose_found = 1'b0;
    choose_idx   = '0;
    for (int unsigned k = 0; k < BUFFERS; k++) begin
      if (!choose_found && fb_writable[k]) begin
        choose_found = 1'b1;
        choose_idx   = BUF_IDX_WIDTH'(k);
      end
    end
  end

  assign choose_set = fb_line[choose_idx][SET_WIDTH-1:0];
  assign choose_set_valid = line_valid_q[choose_set];

  always_comb begin
    invalid_found = 1'b0;
    invalid_way   = '0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      if (!invalid_found && !choose_set_valid[w]) begin
        invalid_found = 1'b1;
        invalid_way   = WAY_WIDTH'(w);
      end
    end
  end

  assign choose_way = invalid_found ? invalid_way : plru_victim(plru_q[choose_set]);

  logic write_pending_q;
  logic [BUF_IDX_WIDTH-1:0] write_idx;
  logic [SET_WIDTH-1:0] write_set;
  logic [WAY_WIDTH-1:0] write_way;
  logic write_evicts_q;  // the way held a valid line when it was chosen
  logic write_now;

  // No write is chosen from a kill or redirect until the restart block, its
  // extra access and the block after it have passed f0, because a write
  // takes f0 for a cycle and a restart through the decoders has no cycle to
  // spare.
  localparam int unsigned RESTART_HOLD = 5;

  logic [2:0] restart_hold_q;

  assign choose_now = choose_found && !write_pending_q && !fence_i && !redirect_any &&
      (restart_hold_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pending_q <= 1'b0;
      restart_hold_q  <= '0;
    end else begin
      write_pending_q <= choose_now;
      if (redirect_any) restart_hold_q <= 3'(RESTART_HOLD);
      else if (restart_hold_q != '0) restart_hold_q <= restart_hold_q - 3'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (choose_now) begin
      write_idx <= choose_idx;
      write_set <= choose_set;
      write_way <= choose_way;
      write_evicts_q <= choose_set_valid[choose_way];
    end
  end

  // fence.i in the write cycle drops the write, and the buffer it poisons
  // is freed without one.
  assign write_now = write_pending_q && !fence_i;

  always_comb begin
    fill_written = '0;
    fill_written[write_idx] = write_now;
  end

  assign icache_uopc_evict_valid = write_now && write_evicts_q;
  assign icache_uopc_evict_set = write_set;
  assign icache_uopc_evict_way = write_way;
  assign icache_uopc_write_valid = write_now;
  assign icache_uopc_write_buffer = write_idx;

  // REPLAY PICK
  logic [RQ_ENTRIES-1:0] main_ready;
  logic [RQ_ENTRIES-1:0] next_ready;
  logic replay_found;
  logic replay_is_next;
  logic [RQ_IDX_WIDTH-1:0] replay_entry;

  for (genvar e = 0; e < RQ_ENTRIES; e++) begin : g_replay_ready
    assign main_ready[e] = rq_valid_q[e]
        && ((rq_main_q[e].state == PART_TLB && !itlb_icache_busy)
        || (rq_main_q[e].state == PART_NOFB && fb_free_found));
    assign next_ready[e] = rq_valid_q[e] && rq_separate_q[e]
        && ((rq_next_q[e].state == PART_TLB && !itlb_icache_busy)
        || (rq_next_q[e].state == PART_NOFB && fb_free_found));
  end

  always_comb begin
    logic [RQ_IDX_WIDTH-1:0] e;
    replay_found   = 1'b0;
    replay_is_next = 1'b0;
    replay_entry   = '0;
    for (int unsigned i = 0; i < RQ_ENTRIES; i++) begin
      e = rq_head_q + RQ_IDX_WIDTH'(i);
      if (!replay_found && (main_ready[e] || next_ready[e])) begin
        replay_found   = 1'b1;
        replay_is_next = !main_ready[e];
        replay_entry   = e;
      end
    end
  end

  // F0 SELECT
  logic f0_blocked;
  logic extra_go;
  logic replay_go;
  logic new_go;
  logic f0_go;
  logic [RQ_IDX_WIDTH-1:0] f0_entry;
  logic f0_is_next;
  clw_pc_t f0_start_pc;
  clw_pc_t f0_vaddr;
  access_t f0_access;
  logic new_need_next;
  logic new_separate;

  assign f0_blocked = write_pending_q || !ifu_init_done || halt_q || dec_icache_stop || redirect_any;
  assign extra_go = extra_pending_q && !f0_blocked;
  assign replay_go = replay_found && !extra_pending_q && !f0_blocked;
  assign fetch_ftq_ready = !f0_blocked && !extra_pending_q && !replay_found
      && rq_count_q != (RQ_IDX_WIDTH + 1)'(RQ_ENTRIES);
  assign new_go = ftq_fetch_valid && fetch_ftq_ready;
  assign f0_go = extra_go || replay_go || new_go;

  // Every block in the lower half also takes the next halfword, which comes
  // with the same read, so predecode completes a straddling instruction
  // without waiting for the next block. A taken block needs it when an
  // aliased slot ends at position 15, on the first half of a 32-bit one, so
  // in the upper half such a block takes the extra access as well. So does
  // the first block after a kill or redirect, because an override of that
  // block delays the next one by three cycles, and a restart at a 32-bit
  // instruction at 15 would wait for it.
  logic restart_first_q;  // no block taken since the last kill or redirect

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_first_q <= 1'b0;
    end else if (redirect_any) begin
      restart_first_q <= 1'b1;
    end else if (new_go) begin
      restart_first_q <= 1'b0;
    end
  end

  assign new_need_next = (ftq_fetch_block.end_offset == NEXT_WINDOW_OFFSET) ||
      !ftq_fetch_block.start_pc[5] ||
      ((ftq_fetch_block.taken || restart_first_q) &&
       ftq_fetch_block.end_offset == LAST_WINDOW_OFFSET);
  assign new_separate = new_need_next && ftq_fetch_block.start_pc[5];

  // The access fields select on the pending state alone, not on the go
  // signals. Kill, flush and decode stop then reach only the array enables,
  // not the array addresses, and with f0_go low the fields are never used.
  always_comb begin
    if (extra_pending_q) begin
      f0_entry   = extra_entry_q;
      f0_is_next = 1'b1;
    end else if (replay_found) begin
      f0_entry   = replay_entry;
      f0_is_next = replay_is_next;
    end else begin
      f0_entry   = rq_tail_q;
      f0_is_next = 1'b0;
    end

    if (!extra_pending_q && !replay_found) begin
      f0_start_pc = ftq_fetch_block.start_pc;
      f0_vaddr = ftq_fetch_block.start_pc;
    end else begin
      f0_start_pc = rq_block_q[f0_entry].start_pc;
      f0_vaddr = f0_is_next ? rq_next_pc_q[f0_entry] : f0_start_pc;
    end

    f0_access.entry = f0_entry;
    f0_access.is_next = f0_is_next;
    f0_access.set = f0_vaddr[11:6];
    f0_access.half = f0_vaddr[5];
    // every block in the lower half needs the next halfword
    f0_access.read_next = !f0_is_next && !f0_vaddr[5];
    f0_access.optional = f0_is_next && (rq_block_q[f0_entry].end_offset != NEXT_WINDOW_OFFSET);
  end

  assign icache_itlb_valid_f0 = f0_go;
  assign icache_itlb_vaddr_f0 = f0_vaddr;

  // ARRAYS
  logic [WAYS-1:0][PAGE_PN_WIDTH-1:0] tag_rdata;
  logic [WAYS-1:0][HALVES-1:0][HALF_BITS-1:0] data_rdata;
  logic [LINE_BITS-1:0] write_line;

  assign write_line = fb_data[write_idx];

  for (genvar w = 0; w < WAYS; w++) begin : g_way
    logic write_here;

    assign write_here = write_now && write_way == WAY_WIDTH'(w);

    clw_ram_1p #(
        .DEPTH(SETS),
        .WIDTH(PAGE_PN_WIDTH)
    ) u_tag (
        .clk  (clk),
        .req  (f0_go || write_here),
        .we   (write_here),
        .addr (write_pending_q ? write_set : f0_access.set),
        .wdata(fb_line[write_idx][LINE_ADDR_WIDTH-1:SET_WIDTH]),
        .rdata(tag_rdata[w])
    );

    for (genvar h = 0; h < HALVES; h++) begin : g_half
      logic read_here;

      assign read_here = f0_go && (f0_access.half == 1'(h) || (h == 1 && f0_access.read_next));

      clw_ram_1p #(
          .DEPTH(SETS),
          .WIDTH(HALF_BITS)
      ) u_data (
          .clk  (clk),
          .req  (read_here || write_here),
          .we   (write_here),
          .addr (write_pending_q ? write_set : f0_access.set),
          .wdata(write_line[h*HALF_BITS+:HALF_BITS]),
          .rdata(data_rdata[w][h])
      );
    end
  end

  // F1 TAG COMPARE
  logic f1_live;
  logic [WAYS-1:0] f1_way_hit;
  logic f1_hit;
  logic [WAY_WIDTH-1:0] f1_hit_way;
  logic [HALF_BITS-1:0] f1_hit_data;
  logic [15:0] f1_hit_next;
  logic [LINE_ADDR_WIDTH-1:0] f1_line;
  logic [BUFFERS-1:0] f1_fb_match;
  logic f1_fb_found;
  logic [BUF_IDX_WIDTH-1:0] f1_fb_idx;
  logic [LINE_BITS-1:0] f1_fb_line_data;
  logic f1_buffer_ready;  // the next line is complete and clean in a buffer, on the path

  assign f1_live = f1_valid_q && !redirect_any && rq_valid_q[f1_q.entry];
  assign f1_line = {itlb_icache_ppn_f1, f1_q.set};

  always_comb begin
    f1_hit = 1'b0;
    f1_hit_way = '0;
    f1_hit_data = '0;
    f1_hit_next = '0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      f1_way_hit[w] = line_valid_q[f1_q.set][w] && tag_rdata[w] == itlb_icache_ppn_f1;
      if (f1_way_hit[w]) begin
        f1_hit = 1'b1;
        f1_hit_way = WAY_WIDTH'(w);
        f1_hit_data = f1_hit_data | data_rdata[w][f1_q.half];
        f1_hit_next = f1_hit_next | data_rdata[w][1][15:0];
      end
    end
  end

  always_comb begin
    f1_fb_found = 1'b0;
    f1_fb_idx   = '0;
    for (int unsigned k = 0; k < BUFFERS; k++) begin
      f1_fb_match[k] = fb_live[k] && fb_line[k] == f1_line;
      if (!f1_fb_found && f1_fb_match[k]) begin
        f1_fb_found = 1'b1;
        f1_fb_idx   = BUF_IDX_WIDTH'(k);
      end
    end
  end

  assign f1_fb_line_data = fb_data[f1_fb_idx];
  assign f1_buffer_ready = f1_fb_found && fb_done[f1_fb_idx] && !fb_error[f1_fb_idx] &&
      !rq_block_q[f1_q.entry].taken;

  // F1 RESULT
  part_t f1_part;
  logic [HALF_BITS-1:0] f1_data;
  logic [15:0] f1_next_data;
  logic f1_touch;
  logic f1_from_buffer;

  always_comb begin
    f1_part.state = PART_DONE;
    f1_part.fb = f1_fb_idx;
    f1_part.exc_valid = 1'b0;
    f1_part.exc_cause = EXC_INST_ACCESS_FAULT;
    f1_part.absent = 1'b0;
    f1_data = f1_hit_data;
    f1_next_data = f1_hit_next;
    f1_touch = 1'b0;
    f1_from_buffer = 1'b0;
    fill_alloc_valid = 1'b0;

    // A block that ends at 15 needs its next window only for a 32-bit
    // instruction at 15. Its extra access neither waits for a walk nor fills
    // the line, so a block without one is never held back, and without the
    // halfword predecode carries the instruction as before. For a restart
    // block that is not taken a complete clean buffer serves it like a hit,
    // because the line write waits after a restart and the next block would
    // take the line from the buffer. A taken block leaves buffers alone, as
    // its next line is off the predicted path.
    if (f1_q.optional && (itlb_icache_miss_f1 ||
        (!itlb_icache_exc_valid_f1 && !f1_hit && !f1_buffer_ready))) begin
      f1_part.absent = 1'b1;
    end else if (itlb_icache_miss_f1) begin
      f1_part.state = PART_TLB;
    end else if (itlb_icache_exc_valid_f1) begin
      f1_part.exc_valid = 1'b1;
      f1_part.exc_cause = itlb_icache_exc_cause_f1;
    end else if (f1_hit) begin
      f1_touch = 1'b1;
    end else if (f1_fb_found) begin
      f1_from_buffer = 1'b1;
      f1_data = f1_q.half ? f1_fb_line_data[LINE_BITS-1-:HALF_BITS]
          : f1_fb_line_data[HALF_BITS-1:0];
      f1_next_data = f1_fb_line_data[HALF_BITS+:16];
      if (!fb_done[f1_fb_idx]) begin
        f1_part.state = PART_FILL;
      end else if (fb_error[f1_fb_idx]) begin
        f1_part.exc_valid = 1'b1;
      end
    end else if (fb_free_found) begin
      f1_part.state = PART_FILL;
      f1_part.fb = BUF_IDX_WIDTH'(fb_free_idx);
      fill_alloc_valid = f1_live;
    end else begin
      f1_part.state = PART_NOFB;
    end

    if (f1_q.is_next) f1_next_data = f1_data[15:0];
  end

  // WAY LINKS
  // Bytes served from a buffer are linked to it until its line is written.
  assign icache_uopc_link_valid = f1_live && !itlb_icache_miss_f1 && !itlb_icache_exc_valid_f1 &&
      !f1_part.absent && (f1_hit || f1_fb_found || fb_free_found);
  assign icache_uopc_link_idx = rq_block_q[f1_q.entry].ftq_idx;
  assign icache_uopc_link_next = f1_q.is_next;
  assign icache_uopc_link_set = f1_q.set;
  assign icache_uopc_link_pending = !f1_hit;
  assign icache_uopc_link_id = f1_hit ? f1_hit_way : WAY_WIDTH'(f1_part.fb);

  // A demand access that uses a prefetch buffer marks it taken, so the line
  // moves into the cache.
  logic [PREFETCH_BUFFERS-1:0] f1_take;

  always_comb begin
    for (int unsigned k = 0; k < PREFETCH_BUFFERS; k++) begin
      f1_take[k] = f1_live && f1_from_buffer && f1_fb_idx == BUF_IDX_WIDTH'(FILL_BUFFERS + k);
    end
  end

  assign fill_alloc_idx  = fb_free_idx;
  assign fill_alloc_line = f1_line;
  assign fill_alloc_beat = f1_q.is_next ? 2'd0 : {f1_q.half, rq_block_q[f1_q.entry].start_pc[4]};

  // HEAD VIEW
  // The head is delivered in the same cycle as its f1 result.
  logic [RQ_IDX_WIDTH-1:0] head;
  logic f1_at_head;
  part_t view_main;
  part_t view_next;
  logic [HALF_BITS-1:0] view_data;
  logic [15:0] view_next_data;
  logic view_ready;
  logic view_fault;
  logic pop;
  logic halt_now;
  logic clear_all;

  assign head = rq_head_q;
  assign f1_at_head = f1_live && f1_q.entry == head;

  always_comb begin
    view_main = rq_main_q[head];
    view_next = rq_next_q[head];
    view_data = rq_data_q[head];
    view_next_data = rq_next_data_q[head];
    if (f1_at_head) begin
      if (f1_q.is_next) begin
        view_next = f1_part;
        view_next_data = f1_next_data;
      end else begin
        view_main = f1_part;
        view_data = f1_data;
        if (f1_q.read_next) view_next_data = f1_next_data;
      end
    end
    if (!rq_separate_q[head]) begin
      view_next.state = PART_DONE;
      view_next.absent = 1'b0;
      view_next.exc_valid = view_main.exc_valid;
      view_next.exc_cause = view_main.exc_cause;
    end
  end

  assign view_ready = rq_valid_q[head] && view_main.state == PART_DONE
      && view_next.state == PART_DONE;
  // Only a block that ends at 16 must use the next window. A taken block
  // that ends at 15 may hold a 16-bit transfer there and go on to its
  // target, so a fault on its next window does not halt fetch. Predecode
  // turns the fault into an exception for a 32-bit instruction at 15, and
  // decode then stops fetch.
  assign view_fault = view_main.exc_valid ||
      (rq_block_q[head].end_offset == NEXT_WINDOW_OFFSET && view_next.exc_valid);

  assign icache_pd_valid = view_ready;
  assign icache_pd_block.block = rq_block_q[head];
  assign icache_pd_block.data = view_data;
  assign icache_pd_block.exc_valid = view_main.exc_valid;
  assign icache_pd_block.exc_cause = view_main.exc_cause;
  assign icache_pd_block.next_valid = rq_need_next_q[head] && !view_next.absent;
  assign icache_pd_block.next_data = view_next_data;
  assign icache_pd_block.next_exc_valid = rq_need_next_q[head] && view_next.exc_valid;
  assign icache_pd_block.next_exc_cause = view_next.exc_cause;

  assign pop = view_ready && pd_icache_ready;
  // Decode stops after an illegal instruction, which the I-cache cannot see.
  assign halt_now = (pop && view_fault) || dec_icache_stop;
  assign clear_all = redirect_any || halt_now;

  // RETURN QUEUE POINTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_head_q <= '0;
      rq_tail_q <= '0;
      rq_count_q <= '0;
      halt_q <= 1'b0;
      extra_pending_q <= 1'b0;
      f1_valid_q <= 1'b0;
    end else begin
      if (clear_all) begin
        rq_head_q <= '0;
        rq_tail_q <= '0;
        rq_count_q <= '0;
        extra_pending_q <= 1'b0;
        f1_valid_q <= 1'b0;
      end else begin
        if (pop) rq_head_q <= rq_head_q + 1'b1;
        if (new_go) rq_tail_q <= rq_tail_q + 1'b1;
        rq_count_q <= rq_count_q + (RQ_IDX_WIDTH + 1)'(new_go) - (RQ_IDX_WIDTH + 1)'(pop);
        if (new_go && new_separate) begin
          extra_pending_q <= 1'b1;
        end else if (extra_go) begin
          extra_pending_q <= 1'b0;
        end
        f1_valid_q <= f0_go;
      end

      if (redirect_any) begin
        halt_q <= 1'b0;
      end else if (halt_now) begin
        halt_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (new_go) extra_entry_q <= rq_tail_q;
    if (f0_go) f1_q <= f0_access;
  end

  // RETURN QUEUE ENTRIES
  // A part that waited on a prefetch buffer with an error replays as a new
  // demand miss, because prefetch errors are never reported.
  function automatic part_t copied_part(logic [BUF_IDX_WIDTH-1:0] fb);
    part_t part;
    part.fb = fb;
    part.exc_cause = EXC_INST_ACCESS_FAULT;
    part.exc_valid = fb_error[fb];
    part.absent = 1'b0;
    part.state = PART_DONE;
    if (32'(fb) >= FILL_BUFFERS && fb_error[fb]) begin
      part.state = PART_NOFB;
      part.exc_valid = 1'b0;
    end
    return part;
  endfunction

  for (genvar e = 0; e < RQ_ENTRIES; e++) begin : g_entry
    logic alloc_here;
    logic f1_here;
    logic replay_here;
    logic main_copy;
    logic next_copy;
    logic [LINE_BITS-1:0] main_fb_data;
    logic [15:0] next_fb_data;

    assign alloc_here = new_go && rq_tail_q == RQ_IDX_WIDTH'(e);
    assign f1_here = f1_live && f1_q.entry == RQ_IDX_WIDTH'(e);
    assign replay_here = replay_go && replay_entry == RQ_IDX_WIDTH'(e);
    assign main_copy = rq_valid_q[e] && rq_main_q[e].state == PART_FILL && fb_done[rq_main_q[e].fb];
    assign next_copy = rq_valid_q[e] && rq_next_q[e].state == PART_FILL && fb_done[rq_next_q[e].fb];
    assign main_fb_data = fb_data[rq_main_q[e].fb];
    assign next_fb_data = fb_data[rq_next_q[e].fb][15:0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rq_valid_q[e] <= 1'b0;
        rq_main_q[e]  <= '0;
        rq_next_q[e]  <= '0;
      end else if (clear_all || (pop && head == RQ_IDX_WIDTH'(e))) begin
        rq_valid_q[e] <= 1'b0;
      end else if (alloc_here) begin
        rq_valid_q[e] <= 1'b1;
        rq_main_q[e].state <= PART_BUSY;
        rq_next_q[e].state <= new_separate ? PART_BUSY : PART_DONE;
        rq_next_q[e].exc_valid <= 1'b0;
        rq_next_q[e].absent <= 1'b0;
      end else begin
        if (f1_here && !f1_q.is_next) rq_main_q[e] <= f1_part;
        if (f1_here && f1_q.is_next) rq_next_q[e] <= f1_part;

        if (replay_here && !replay_is_next) rq_main_q[e].state <= PART_BUSY;
        if (replay_here && replay_is_next) rq_next_q[e].state <= PART_BUSY;

        if (main_copy) rq_main_q[e] <= copied_part(rq_main_q[e].fb);
        if (next_copy) rq_next_q[e] <= copied_part(rq_next_q[e].fb);
      end
    end

    always_ff @(posedge clk) begin
      if (alloc_here) begin
        rq_block_q[e] <= ftq_fetch_block;
        rq_next_pc_q[e] <= {ftq_fetch_block.start_pc[XLEN-1:5] + 1'b1, 5'b0};
        rq_need_next_q[e] <= new_need_next;
        rq_separate_q[e] <= new_separate;
      end

      if (f1_here && !f1_q.is_next) rq_data_q[e] <= f1_data;
      if (f1_here && (f1_q.is_next || f1_q.read_next)) rq_next_data_q[e] <= f1_next_data;

      if (main_copy) begin
        rq_data_q[e] <= rq_block_q[e].start_pc[5] ? main_fb_data[LINE_BITS-1-:HALF_BITS]
            : main_fb_data[HALF_BITS-1:0];
        if (rq_need_next_q[e] && !rq_separate_q[e])
          rq_next_data_q[e] <= main_fb_data[HALF_BITS+:16];
      end
      if (next_copy) rq_next_data_q[e] <= next_fb_data;
    end
  end

  // LINE VALID AND REPLACEMENT
  logic [SETS-1:0][PLRU_BITS-1:0] plru_next;
  logic hit_touch;

  assign hit_touch = f1_live && f1_touch;

  always_comb begin
    for (int unsigned s = 0; s < SETS; s++) begin
      plru_next[s] = plru_q[s];
      if (hit_touch && f1_q.set == SET_WIDTH'(s)) begin
        plru_next[s] = plru_touch(plru_next[s], f1_hit_way);
      end
      if (write_now && write_set == SET_WIDTH'(s)) begin
        plru_next[s] = plru_touch(plru_next[s], write_way);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid_q <= '0;
      plru_q <= '0;
    end else begin
      if (fence_i) begin
        line_valid_q <= '0;
      end else if (write_now) begin
        line_valid_q[write_set][write_way] <= 1'b1;
      end
      if (hit_touch || write_now) plru_q <= plru_next;
    end
  end

  // PREFETCH
  clw_icache_prefetch #(
      .FILL_BUFFERS    (FILL_BUFFERS),
      .PREFETCH_BUFFERS(PREFETCH_BUFFERS)
  ) u_prefetch (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .ifu_init_done             (ifu_init_done),
      .icache_prefetch_kill      (redirect_any),
      .ftq_icache_prefetch_valid (ftq_icache_prefetch_valid),
      .ftq_icache_prefetch_pc    (ftq_icache_prefetch_pc),
      .ftq_icache_prefetch_idx   (ftq_icache_prefetch_idx),
      .icache_ftq_prefetch_ready (icache_ftq_prefetch_ready),
      .icache_itlb_probe_valid_p0(icache_itlb_probe_valid_p0),
      .icache_itlb_probe_vaddr_p0(icache_itlb_probe_vaddr_p0),
      .itlb_icache_probe_hit_p1  (itlb_icache_probe_hit_p1),
      .itlb_icache_probe_ppn_p1  (itlb_icache_probe_ppn_p1),
      .icache_prefetch_line_valid(line_valid_q),
      .icache_prefetch_write     (write_now),
      .icache_prefetch_write_line(fb_line[write_idx]),
      .icache_prefetch_write_way (write_way),
      .icache_prefetch_buf_live  (fb_live),
      .icache_prefetch_buf_line  (fb_line),
      .icache_prefetch_buf_valid (fb_valid[BUFFERS-1:FILL_BUFFERS]),
      .icache_prefetch_buf_done  (fb_done[BUFFERS-1:FILL_BUFFERS]),
      .icache_prefetch_buf_clean (fb_clean[BUFFERS-1:FILL_BUFFERS]),
      .icache_prefetch_fill_alloc(fill_alloc_valid),
      .icache_prefetch_fill_line (fill_alloc_line),
      .icache_prefetch_take      (f1_take),
      .icache_prefetch_fetch_go  (new_go),
      .icache_prefetch_fetch_idx (ftq_fetch_block.ftq_idx),
      .icache_prefetch_served    (ftq_icache_served),
      .icache_prefetch_served_idx(ftq_icache_served_idx),
      .prefetch_icache_alloc     (prefetch_alloc),
      .prefetch_icache_alloc_line(prefetch_alloc_line),
      .prefetch_icache_taken     (prefetch_taken),
      .perf_prefetch_hit         (perf_prefetch_hit)
  );

  // PERFORMANCE
  logic perf_miss_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      perf_miss_q <= 1'b0;
    end else begin
      perf_miss_q <= fill_alloc_valid;
    end
  end

  assign perf_icache_miss = perf_miss_q;

  // Flush operands and redirect fields belong to recovery and the ITLB. The
  // buffer number of a delivered part is no longer needed.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_fields;
  assign unused_fields = ^{flush.pc, flush.vaddr, flush.vaddr_valid, flush.asid, flush.asid_valid,
                           rec_ifu_redirect.src, rec_ifu_redirect.ftq_idx,
                           rec_ifu_redirect.keep_none, rec_ifu_redirect.pc, view_main.fb,
                           view_next.fb, view_main.absent};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
