// Micro-op cache: tags, lookup filter in front of the I-cache, fill buffer.
module clw_uopc
  import clw_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input clw_priv_e csr_priv,
    // Only the valid bits and the kind or source are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input clw_flush_t flush,
    input logic rec_ifu_kill,
    input clw_redirect_t rec_ifu_redirect,
    /* verilator lint_on UNUSEDSIGNAL */

    // FTQ
    input  logic           ftq_fetch_valid,
    input  clw_ftq_fetch_t ftq_fetch_block,
    output logic           fetch_ftq_ready,

    // I-CACHE
    output logic uopc_icache_valid,
    output clw_ftq_fetch_t uopc_icache_block,
    input logic icache_uopc_ready,
    input logic icache_uopc_evict_valid,
    input logic [5:0] icache_uopc_evict_set,
    input logic [2:0] icache_uopc_evict_way,
    input logic icache_uopc_write_valid,
    input logic [2:0] icache_uopc_write_buffer,
    input logic icache_uopc_link_valid,
    input clw_ftq_idx_t icache_uopc_link_idx,
    input logic icache_uopc_link_next,
    input logic [5:0] icache_uopc_link_set,
    input logic icache_uopc_link_pending,
    input logic [2:0] icache_uopc_link_id,

    // PREDECODE
    input logic pd_uopc_valid,
    input clw_ftq_idx_t pd_uopc_ftq_idx,
    input logic pd_uopc_skip,
    input logic pd_uopc_carry,

    // WRITER
    output logic uopc_wr_valid,
    output clw_uopc_block_t uopc_wr_block,
    output clw_ftq_idx_t uopc_wr_fetch_idx,
    input logic wr_uopc_ready,
    input logic [RENAME_LANES-1:0] wr_uopc_fill_valid,
    input clw_uop_t [RENAME_LANES-1:0] wr_uopc_fill_uop,

    output logic perf_uopc_hit,
    output logic perf_uopc_miss
);

  localparam int unsigned SET_WIDTH = $clog2(UOPC_SETS);
  localparam int unsigned WAY_WIDTH = $clog2(UOPC_WAYS);
  localparam int unsigned KEY_WIDTH = VA_WIDTH - 12 + 5;  // bits 47 to 12 and 5 to 1
  localparam int unsigned LANES = RENAME_LANES;
  localparam int unsigned QUEUE_BLOCKS = 2;
  localparam clw_offset_t LAST_OFFSET = 5'd15;
  localparam clw_offset_t NEXT_WINDOW_OFFSET = 5'd16;

  typedef logic [KEY_WIDTH-1:0] key_t;
  typedef logic [SET_WIDTH-1:0] set_t;
  typedef logic [UOPC_WAYS-1:0] way_mask_t;
  typedef logic [UOPC_WAYS-1:0][1:0] rrpv_row_t;

  typedef struct packed {
    key_t key;
    clw_priv_e priv;
    logic [3:0] base;  // block index of the micro-op in slot 0
    logic [3:0] count;  // 1 to 8 micro-ops of the block
    logic cont;  // the slots after count hold the head of the next block
    logic last;
    clw_offset_t end_offset;  // offset of the block's last micro-op, with last
    clw_cti_kind_e kind;  // kind of the block's last micro-op, with last
  } tag_t;

  typedef tag_t [UOPC_WAYS-1:0] tag_row_t;

  // I-cache way of a block's bytes, or the fill or prefetch buffer that
  // holds them until the I-cache writes its line.
  typedef struct packed {
    logic pending;
    logic [2:0] id;
  } link_t;

  typedef struct packed {
    link_t main;
    logic  next_valid;  // the window after the block was read from the next line
    link_t next;
  } links_t;

  typedef links_t [UOPC_WAYS-1:0] link_row_t;

  typedef clw_uopc_entry_t entry_t;
  typedef clw_uopc_line_t line_t;

  // Helpers read only some bits of their arguments.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic key_t key_of(input clw_pc_t pc);
    return {pc[VA_WIDTH-1:12], pc[5:1]};
  endfunction

  function automatic logic in_range(input clw_pc_t pc);
    return pc[XLEN-1:VA_WIDTH] == {(XLEN - VA_WIDTH) {pc[VA_WIDTH-1]}};
  endfunction

  // The last instruction ends in the next I-cache line.
  function automatic logic spills(input tag_t tag);
    return tag.last && (tag.end_offset == NEXT_WINDOW_OFFSET) && tag.key[4];
  endfunction

  // A block keeps one copy for each predicted end: one for every taken end
  // before the window end, and one that reaches the window end.
  function automatic clw_offset_t end_class(input clw_offset_t end_offset);
    return (end_offset >= LAST_OFFSET) ? LAST_OFFSET : end_offset;
  endfunction

  // The line's last slots hold the head of the block with this key, which
  // starts in the upper half of the owner's I-cache line.
  function automatic logic continues_to(input tag_t tag, input key_t key);
    return tag.cont && (tag.key[KEY_WIDTH-1:5] == key[KEY_WIDTH-1:5]) && !tag.key[4] && key[4] &&
        (key[3:0] == {3'b000, tag.end_offset == NEXT_WINDOW_OFFSET});
  endfunction

  function automatic entry_t entry_of(input clw_uop_t uop);
    entry_t entry;
    entry.position = uop.pc[4:1];
    entry.offset = uop.offset;
    entry.inst_count = uop.inst_count;
    entry.inst = uop.inst;
    entry.uop_class = uop.uop_class;
    entry.fusion = uop.fusion;
    entry.rd = uop.rd;
    entry.rs1 = uop.rs1;
    entry.rs2 = uop.rs2;
    entry.rs3 = uop.rs3;
    entry.imm = uop.imm;
    entry.cti_kind = uop.cti_kind;
    return entry;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [WAY_WIDTH-1:0] lowest(input way_mask_t mask);
    logic [WAY_WIDTH-1:0] index;
    index = '0;
    for (int way = UOPC_WAYS - 1; way >= 0; way--) begin
      if (mask[way]) index = WAY_WIDTH'(way);
    end
    return index;
  endfunction

  // An eviction also reaches the spilling lines of the set before it.
  set_t spill_set;

  assign spill_set = icache_uopc_evict_set - 1'b1;

  // A line write of the I-cache moves the links to its buffer onto its way.
  function automatic link_t resolve_link(input link_t link);
    link_t resolved;
    resolved = link;
    if (icache_uopc_write_valid && link.pending && (link.id == icache_uopc_write_buffer)) begin
      resolved = '{pending: 1'b0, id: icache_uopc_evict_way};
    end
    return resolved;
  endfunction

  function automatic links_t resolve_links(input links_t links);
    links_t resolved;
    resolved = links;
    resolved.main = resolve_link(links.main);
    resolved.next = resolve_link(links.next);
    return resolved;
  endfunction

  function automatic logic evicts(input link_t link);
    return icache_uopc_evict_valid && !link.pending && (link.id == icache_uopc_evict_way);
  endfunction

  // Bytes of a block in this set, or of its next window in the set after,
  // are replaced in the I-cache this cycle.
  function automatic logic links_evicted(input links_t links, input set_t set);
    return ((icache_uopc_evict_set == set) && evicts(links.main)) ||
        ((icache_uopc_evict_set == set_t'(set + 1'b1)) && links.next_valid && evicts(links.next));
  endfunction

  // A line goes with the eviction of the way its bytes came from, and a
  // spilling line also with that of its next window.
  function automatic logic line_evicted(input tag_t tag, input links_t links, input set_t set);
    return ((icache_uopc_evict_set == set) && evicts(links.main)) ||
        ((spill_set == set) && spills(tag) && links.next_valid && evicts(links.next));
  endfunction

  // TAGS
  // The tags are one register per set, read through muxes, because a lookup
  // reads all eight ways of a set in the cycle a fill may clear them. An
  // unpacked array here is inferred as a memory and fails the flow's check.
  tag_row_t [UOPC_SETS-1:0] tag_q;
  tag_row_t look_row;
  tag_row_t write_row;
  way_mask_t valid_q[UOPC_SETS];
  link_row_t [UOPC_SETS-1:0] link_q;  // packed, as an unpacked array is inferred as a memory
  rrpv_row_t rrpv_q[UOPC_SETS];
  logic bypass_odd_q[UOPC_SETS];  // every second bypass ages the set

  logic invalidate_all;

  assign invalidate_all = flush.valid && ((flush.kind == FLUSH_FENCE_I) ||
      (flush.kind == FLUSH_SFENCE_VMA) || (flush.kind == FLUSH_SATP));

  // PREVIOUS BLOCK
  // The previous block decides whether this one begins with a skip. After a
  // decoder block that was not predicted taken, only predecode knows, so the
  // lookup waits for its report.
  logic prev_valid_q;
  logic prev_hit_q;
  logic prev_taken_q;
  logic prev_straddle_q;
  clw_ftq_idx_t prev_idx_q;
  logic pd_done_q;
  logic pd_skip_q;
  logic pd_carry_q;
  logic force_miss_q;  // first block after an early redirect
  clw_ftq_idx_t fetch_idx_q;

  logic need_pd;
  logic wait_pd;
  logic skip;
  logic no_lookup;

  logic pd_now;  // predecode reports the previous block in this cycle
  logic pd_skip;
  logic pd_carry;

  // A block waits only when it would hit, and it uses the report in its own
  // cycle, because the wait can delay a fusion head or a carried half of the
  // block before it. A miss needs no report, since predecode applies its
  // own straddle state.
  assign need_pd = prev_valid_q && !prev_hit_q && !prev_taken_q;
  assign pd_now = pd_uopc_valid && (pd_uopc_ftq_idx == prev_idx_q);
  assign pd_skip = pd_done_q ? pd_skip_q : pd_uopc_skip;
  assign pd_carry = pd_done_q ? pd_carry_q : pd_uopc_carry;
  assign skip = prev_valid_q && prev_hit_q && !prev_taken_q && prev_straddle_q;

  // LOOKUP
  clw_ftq_fetch_t block;
  clw_pc_t look_pc;
  set_t look_set;
  key_t look_key;
  tag_t [UOPC_WAYS-1:0] look_tag;
  way_mask_t evict_clear;
  way_mask_t match;
  way_mask_t match_own;
  way_mask_t match_cont;
  way_mask_t match_last;
  way_mask_t match_head;
  logic [6:0] have_count;  // micro-ops of the block the matching lines hold
  logic [4:0] last_total;
  clw_offset_t look_class;

  assign look_class = block.taken ? end_class(block.end_offset) : LAST_OFFSET;
  tag_t last_tag;
  logic complete;
  logic covered;
  logic hit;
  logic decide;
  logic take;
  logic take_hit;
  way_mask_t read_ways;

  assign block = ftq_fetch_block;
  assign look_pc = skip ? (block.start_pc | XLEN'(2)) : block.start_pc;
  assign look_set = look_pc[11:6];
  assign look_key = key_of(look_pc);
  assign no_lookup = force_miss_q || (need_pd && (pd_skip || pd_carry)) || !in_range(look_pc);

  assign look_row = tag_q[look_set];

  always_comb begin
    last_tag   = '0;
    have_count = '0;
    for (int way = 0; way < UOPC_WAYS; way++) begin
      look_tag[way] = look_row[way];
      evict_clear[way] = line_evicted(look_tag[way], link_q[look_set][way], look_set);
      match_own[way] = valid_q[look_set][way] && (look_tag[way].key == look_key) &&
          (look_tag[way].priv == csr_priv) && (end_class(look_tag[way].end_offset) == look_class) &&
          !evict_clear[way];
      match_cont[way] = valid_q[look_set][way] && continues_to(look_tag[way], look_key) &&
          (look_tag[way].priv == csr_priv) && (look_class == LAST_OFFSET) && !evict_clear[way];
      match[way] = match_own[way] || match_cont[way];
      match_last[way] = match_own[way] && look_tag[way].last;
      match_head[way] = (match_own[way] && (look_tag[way].base == '0)) || match_cont[way];
      if (match_last[way]) last_tag = last_tag | look_tag[way];
      if (match_own[way]) have_count = have_count + 7'(look_tag[way].count);
      if (match_cont[way]) have_count = have_count + 7'(4'd8 - look_tag[way].count);
    end
  end

  // There is one copy of a block at most, so the lines are complete when
  // they hold as many micro-ops as the last line says the block has.
  assign last_total = {1'b0, last_tag.base} + {1'b0, last_tag.count};
  assign complete = (|match_last) && (|match_head) && (have_count == 7'(last_total));
  assign covered = block.taken ?
      ((last_tag.end_offset == block.end_offset) && (last_tag.kind == block.taken_kind)) :
      ((last_tag.end_offset >= LAST_OFFSET) && (last_tag.kind != CTI_JUMP) &&
       (last_tag.kind != CTI_CALL));
  assign hit = !no_lookup && complete && covered;
  assign wait_pd = need_pd && !pd_done_q && !pd_now && complete && covered && in_range(look_pc);

  assign decide = ftq_fetch_valid && !wait_pd && !rec_ifu_kill && !rec_ifu_redirect.valid;
  assign fetch_ftq_ready = decide && (hit ? wr_uopc_ready : icache_uopc_ready);
  assign take = fetch_ftq_ready;
  assign take_hit = take && hit;
  assign read_ways = take_hit ? match : '0;

  assign uopc_icache_valid = decide && !hit;
  always_comb begin
    uopc_icache_block = block;
    uopc_icache_block.start_pc = look_pc;
  end

  assign perf_uopc_hit = take && hit;
  assign perf_uopc_miss = take && !hit;
  assign uopc_wr_fetch_idx = fetch_idx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_valid_q <= 1'b0;
      prev_hit_q <= 1'b0;
      prev_taken_q <= 1'b0;
      prev_straddle_q <= 1'b0;
      prev_idx_q <= '0;
      pd_done_q <= 1'b0;
      force_miss_q <= 1'b0;
      fetch_idx_q <= '0;
    end else if (rec_ifu_kill) begin
      prev_valid_q <= 1'b0;
      pd_done_q <= 1'b0;
      force_miss_q <= 1'b0;
    end else if (rec_ifu_redirect.valid) begin
      prev_valid_q <= 1'b0;
      pd_done_q <= 1'b0;
      force_miss_q <= rec_ifu_redirect.src == REDIRECT_EARLY;
    end else if (take) begin
      prev_valid_q <= 1'b1;
      prev_hit_q <= hit;
      prev_taken_q <= block.taken;
      prev_straddle_q <= hit && (last_tag.end_offset == NEXT_WINDOW_OFFSET);
      prev_idx_q <= block.ftq_idx;
      pd_done_q <= 1'b0;
      force_miss_q <= 1'b0;
      fetch_idx_q <= (block.ftq_idx == clw_ftq_idx_t'(FTQ_ENTRIES - 1)) ? '0 : block.ftq_idx + 1'b1;
    end else if (need_pd && pd_now) begin
      pd_done_q <= 1'b1;
    end
  end

  // The report is read only while pd_done_q is set, so it needs no reset.
  always_ff @(posedge clk) begin
    if (!pd_done_q && pd_now) begin
      pd_skip_q  <= pd_uopc_skip;
      pd_carry_q <= pd_uopc_carry;
    end
  end

  // SUCCESSOR HIT
  // Set when the block after a missed FTQ entry is taken as a hit, so that
  // entry's waiting last line is written alone. The bit is cleared when its
  // entry is taken, because a reused entry must not inherit the old record.
  logic [FTQ_ENTRIES-1:0] next_hit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_hit_q <= '0;
    end else if (take) begin
      next_hit_q[block.ftq_idx] <= 1'b0;
      if (prev_valid_q && !prev_hit_q) next_hit_q[prev_idx_q] <= hit;
    end
  end

  // FILL PERMISSION
  // A block may be filled only while the I-cache lines its bytes came from
  // stay in place, so no fill carries bytes of an evicted line. Taking a
  // block clears the permission of the entry after it, so that a spilling
  // block can trust the link of its successor's fetch.
  logic [FTQ_ENTRIES-1:0] fill_ok_q;
  links_t [FTQ_ENTRIES-1:0] ftq_links_q;
  set_t [FTQ_ENTRIES-1:0] ftq_set_q;
  link_t link_report;
  logic link_evicted;
  clw_ftq_idx_t take_next_idx;

  assign link_report = resolve_link(
      '{pending: icache_uopc_link_pending, id: icache_uopc_link_id}
  );
  assign link_evicted = (icache_uopc_evict_set == icache_uopc_link_set) && evicts(link_report);
  assign take_next_idx = (block.ftq_idx == clw_ftq_idx_t'(FTQ_ENTRIES - 1)) ? '0 :
      block.ftq_idx + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_ok_q <= '0;
    end else begin
      if (icache_uopc_evict_valid) begin
        for (int entry = 0; entry < FTQ_ENTRIES; entry++) begin
          if (links_evicted(ftq_links_q[entry], ftq_set_q[entry])) fill_ok_q[entry] <= 1'b0;
        end
      end
      if (take) begin
        fill_ok_q[block.ftq_idx] <= 1'b0;
        fill_ok_q[take_next_idx] <= 1'b0;
      end
      if (icache_uopc_link_valid && !icache_uopc_link_next) begin
        fill_ok_q[icache_uopc_link_idx] <= !link_evicted;
      end else if (icache_uopc_link_valid && link_evicted) begin
        fill_ok_q[icache_uopc_link_idx] <= 1'b0;
      end
    end
  end

  // The links are read only while fill_ok_q is set, so they need no reset.
  always_ff @(posedge clk) begin
    if (icache_uopc_write_valid) begin
      for (int entry = 0; entry < FTQ_ENTRIES; entry++) begin
        ftq_links_q[entry].main <= resolve_link(ftq_links_q[entry].main);
        ftq_links_q[entry].next <= resolve_link(ftq_links_q[entry].next);
      end
    end
    if (take) ftq_links_q[block.ftq_idx].next_valid <= 1'b0;
    if (icache_uopc_link_valid && icache_uopc_link_next) begin
      ftq_links_q[icache_uopc_link_idx].next_valid <= 1'b1;
      ftq_links_q[icache_uopc_link_idx].next <= link_report;
    end else if (icache_uopc_link_valid) begin
      ftq_links_q[icache_uopc_link_idx].main <= link_report;
      ftq_set_q[icache_uopc_link_idx] <= icache_uopc_link_set;
    end
  end

  // DATA ARRAYS
  logic [UOPC_WAYS-1:0] ram_req;
  logic [UOPC_WAYS-1:0] ram_we;
  set_t ram_addr[UOPC_WAYS];
  line_t write_line;
  set_t write_set;
  line_t [UOPC_WAYS-1:0] ram_rdata;

  for (genvar way = 0; way < UOPC_WAYS; way++) begin : g_way
    clw_ram_1p #(
        .DEPTH(UOPC_SETS),
        .WIDTH($bits(line_t))
    ) u_data (
        .clk  (clk),
        .req  (ram_req[way]),
        .we   (ram_we[way]),
        .addr (ram_addr[way]),
        .wdata(write_line),
        .rdata(ram_rdata[way])
    );
  end

  // U1
  // A hit reads at most three lines: the one holding the head (a shared line
  // or the own line of base 0), then own lines of base 1 to 8 and 9 to 15.
  way_mask_t look_first;
  way_mask_t look_second;
  way_mask_t look_third;
  logic [2:0] look_shift;  // owner count of a shared line

  always_comb begin
    look_shift = '0;
    for (int way = 0; way < UOPC_WAYS; way++) begin
      look_first[way] = match_cont[way] || (match_own[way] && (look_tag[way].base == '0));
      look_second[way] = match_own[way] && (look_tag[way].base != '0) &&
          (look_tag[way].base <= 4'd8);
      look_third[way] = match_own[way] && (look_tag[way].base > 4'd8);
      if (match_cont[way]) look_shift = look_shift | look_tag[way].count[2:0];
    end
  end

  clw_uopc_hit u_hit (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .rec_ifu_kill          (rec_ifu_kill),
      .rec_ifu_redirect_valid(rec_ifu_redirect.valid),
      .look_take_hit         (take_hit),
      .look_ftq_idx          (block.ftq_idx),
      .look_window           (look_pc[XLEN-1:5]),
      .look_wait_valid       (prev_valid_q && !prev_hit_q),
      .look_wait_idx         (prev_idx_q),
      .look_count            (last_total),
      .look_taken            (block.taken),
      .look_target           (block.target),
      .look_first            (look_first),
      .look_second           (look_second),
      .look_third            (look_third),
      .look_shift            (look_shift),
      .ram_rdata             (ram_rdata),
      .uopc_wr_valid         (uopc_wr_valid),
      .uopc_wr_block         (uopc_wr_block)
  );

  // FILL COLLECTOR
  // Lanes up to the first eob finish the block being collected, and lanes
  // after the last eob start the next one. A block that starts and ends
  // inside one cycle behind another eob is not filled.
  logic col_active_q;
  logic col_bad_q;
  clw_ftq_idx_t col_idx_q;
  clw_pc_t col_pc_q;
  logic [4:0] col_count_q;
  entry_t [UOPC_BLOCK_UOPS-1:0] col_uops_q;

  logic [LANES-1:0] lane_valid;
  logic [LANES-1:0] lane_eob;
  logic any_eob;
  logic [2:0] first_eob;
  logic [2:0] last_eob;
  logic [3:0] lane_count;
  logic [3:0] head_lanes;  // lanes that belong to the collected block
  logic [4:0] done_count;
  logic done_bad;
  logic done_taken;  // the block's last micro-op is a taken transfer
  clw_ftq_idx_t done_idx;
  clw_pc_t done_pc;
  entry_t [UOPC_BLOCK_UOPS-1:0] done_uops;

  assign lane_valid = rec_ifu_kill ? '0 : wr_uopc_fill_valid;

  always_comb begin
    any_eob = 1'b0;
    first_eob = '0;
    last_eob = '0;
    lane_count = '0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      lane_eob[lane] = lane_valid[lane] && wr_uopc_fill_uop[lane].eob;
      if (lane_eob[lane]) first_eob = 3'(lane);
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_eob[lane]) begin
        any_eob  = 1'b1;
        last_eob = 3'(lane);
      end
      lane_count = lane_count + 4'(lane_valid[lane]);
    end
    head_lanes = any_eob ? {1'b0, first_eob} + 4'd1 : lane_count;
  end

  // Lanes are rotated once, so block index j always takes rotated lane j mod 8
  // and each collected entry has two sources.
  logic [4:0] done_base;
  entry_t [LANES-1:0] lane_entry;
  entry_t [LANES-1:0] head_rotated;

  assign done_base = col_active_q ? col_count_q : 5'd0;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_entry[lane] = entry_of(wr_uopc_fill_uop[lane]);
    end
    for (int slot = 0; slot < LANES; slot++) begin
      head_rotated[slot] = lane_entry[3'(slot)-done_base[2:0]];
    end
  end

  always_comb begin
    done_idx = col_active_q ? col_idx_q : wr_uopc_fill_uop[0].ftq_idx;
    done_pc = col_active_q ? col_pc_q : wr_uopc_fill_uop[0].pc;
    done_bad = col_active_q && col_bad_q;
    done_count = done_base + {1'b0, head_lanes};
    for (int lane = 0; lane < LANES; lane++) begin
      if ((4'(lane) < head_lanes) && wr_uopc_fill_uop[lane].exc_valid) done_bad = 1'b1;
    end
    for (int index = 0; index < UOPC_BLOCK_UOPS; index++) begin
      if ((5'(index) >= done_base) && (5'(index) < done_count)) begin
        done_uops[index] = head_rotated[index%LANES];
      end else begin
        done_uops[index] = col_active_q ? col_uops_q[index] : '0;
      end
    end
    if (done_count > 5'(UOPC_BLOCK_UOPS)) done_bad = 1'b1;
    done_taken = wr_uopc_fill_uop[first_eob].pred_taken;
  end

  // Lanes after the last eob start the next block
  logic [3:0] tail_first;
  logic tail_any;
  logic tail_bad;
  entry_t [UOPC_BLOCK_UOPS-1:0] tail_uops;

  assign tail_first = {1'b0, last_eob} + 4'd1;
  assign tail_any   = any_eob && (lane_count > tail_first);

  always_comb begin
    logic [3:0] lane;
    tail_bad  = 1'b0;
    tail_uops = '0;
    for (int slot = 0; slot < LANES; slot++) begin
      lane = 4'(slot) + tail_first;
      if (lane < lane_count) begin
        tail_uops[slot] = lane_entry[lane[2:0]];
        if (wr_uopc_fill_uop[lane[2:0]].exc_valid) tail_bad = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_active_q <= 1'b0;
    end else if (rec_ifu_kill) begin
      col_active_q <= 1'b0;
    end else if (any_eob) begin
      col_active_q <= tail_any;
    end else if (lane_count != '0) begin
      col_active_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (tail_any) begin
      col_bad_q <= tail_bad;
      col_idx_q <= wr_uopc_fill_uop[tail_first[2:0]].ftq_idx;
      col_pc_q <= wr_uopc_fill_uop[tail_first[2:0]].pc;
      col_count_q <= 5'(lane_count - tail_first);
      col_uops_q <= tail_uops;
    end else if (!any_eob && (lane_count != '0)) begin
      col_bad_q <= done_bad;
      col_idx_q <= done_idx;
      col_pc_q <= done_pc;
      col_count_q <= done_count;
      col_uops_q <= done_uops;
    end
  end

  // BLOCK QUEUE
  typedef struct packed {
    set_t set;
    key_t key;
    clw_priv_e priv;
    logic [4:0] count;
    clw_offset_t end_offset;
    clw_cti_kind_e kind;
    clw_ftq_idx_t ftq_idx;
    logic share;  // its last line may take the head of the next block
    entry_t [UOPC_BLOCK_UOPS-1:0] uops;
  } fill_block_t;

  fill_block_t [QUEUE_BLOCKS-1:0] queue_q;
  links_t [QUEUE_BLOCKS-1:0] queue_links_q;
  logic [QUEUE_BLOCKS-1:0] queue_valid_q;
  logic [QUEUE_BLOCKS-1:0] queue_alone_q;  // a later block ended unqueued
  logic [QUEUE_BLOCKS-1:0] queue_dead_q;  // its I-cache bytes were replaced
  logic [QUEUE_BLOCKS-1:0] queue_valid_d;
  logic [QUEUE_BLOCKS-1:0] queue_alone_d;
  logic [QUEUE_BLOCKS-1:0] queue_dead_d;
  logic [QUEUE_BLOCKS-1:0] queue_evicted;
  logic head_dead;
  links_t push_links;
  logic [4:0] queue_used_q;  // micro-ops of the head block already written
  logic queue_started;  // a line of the head block is written
  logic queue_drop;
  logic push;
  fill_block_t push_block;
  logic write_try;  // the head block has a line to write this cycle
  logic write_valid;  // and it is written
  logic write_done;  // the head block leaves the queue this cycle

  assign queue_drop = rec_ifu_kill || invalidate_all;

  // A block whose last instruction spills takes the link of its next window
  // from its own extra access, or when it is not taken from the fetch of the
  // entry after it, and is not filled without one.
  clw_ftq_idx_t done_next_idx;
  logic done_spills;
  logic successor_ok;

  assign done_next_idx = (done_idx == clw_ftq_idx_t'(FTQ_ENTRIES - 1)) ? '0 : done_idx + 1'b1;
  assign done_spills = (push_block.end_offset == NEXT_WINDOW_OFFSET) && done_pc[5];
  assign successor_ok = fill_ok_q[done_next_idx] &&
      (ftq_set_q[done_next_idx] == set_t'(done_pc[11:6] + 1'b1)) &&
      !links_evicted(
      ftq_links_q[done_next_idx], ftq_set_q[done_next_idx]
  );

  always_comb begin
    push_links = resolve_links(ftq_links_q[done_idx]);
    if (done_spills && !done_taken && !push_links.next_valid) begin
      push_links.next_valid = successor_ok;
      push_links.next = resolve_link(ftq_links_q[done_next_idx].main);
    end
  end

  always_comb begin
    for (int entry = 0; entry < QUEUE_BLOCKS; entry++) begin
      queue_evicted[entry] = queue_valid_q[entry] &&
          links_evicted(queue_links_q[entry], queue_q[entry].set);
    end
  end

  assign head_dead = queue_dead_q[0] || queue_evicted[0];

  always_comb begin
    push_block.set = done_pc[11:6];
    push_block.key = key_of(done_pc);
    push_block.priv = csr_priv;
    push_block.count = done_count;
    push_block.end_offset = done_uops[4'(done_count-5'd1)].offset;
    push_block.kind = done_uops[4'(done_count-5'd1)].cti_kind;
    push_block.ftq_idx = done_idx;
    push_block.share = !done_pc[5] && !done_taken && (push_block.end_offset >= LAST_OFFSET) &&
        (done_count[2:0] != '0);
    push_block.uops = done_uops;
  end

  logic push_ok;  // a complete block that may be filled

  logic done_evicted;

  assign done_evicted = links_evicted(ftq_links_q[done_idx], done_pc[11:6]);
  assign push_ok = any_eob && !done_bad && fill_ok_q[done_idx] && in_range(
      done_pc
  ) && !done_evicted && !(done_spills && !push_links.next_valid) && !queue_drop;
  assign push = push_ok && !(queue_valid_q[1] && !write_done);

  // Only the first block to end in a cycle can be queued.
  logic end_unqueued;

  assign end_unqueued = any_eob && !queue_drop && (!push || (first_eob != last_eob));

  // LINE WRITE
  // The last line of a lower-half block that did not end taken waits for
  // the next block, and takes that block's head when it is the sequential
  // successor and does not end inside the line.
  fill_block_t head;
  // Only the key, count, end and micro-ops of the next block are read.
  /* verilator lint_off UNUSEDSIGNAL */
  fill_block_t next;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [4:0] write_rest;
  logic [3:0] write_count;
  logic write_last;
  logic share_wait;
  logic head_alone;
  logic merge;
  tag_t write_tag;
  way_mask_t candidate;
  way_mask_t invalid_candidate;
  way_mask_t distant;
  logic [WAY_WIDTH-1:0] victim;
  logic bypass;  // no way may be replaced, the rest of the block is not filled
  logic merge_write;

  assign head = queue_q[0];
  assign next = queue_q[1];
  assign write_rest = head.count - queue_used_q;
  assign write_last = write_rest <= 5'd8;
  assign write_count = write_last ? 4'(write_rest) : 4'd8;
  assign head_alone = queue_alone_q[0] || next_hit_q[head.ftq_idx];
  assign share_wait = head.share && write_last && !head_alone;
  // The key holds no set bits, so the same I-cache line also needs the same set.
  assign merge = share_wait && queue_valid_q[1] && (next.set == head.set) &&
      (next.key[KEY_WIDTH-1:5] == head.key[KEY_WIDTH-1:5]) && next.key[4] &&
      (next.key[3:0] == {3'b000, head.end_offset == NEXT_WINDOW_OFFSET}) &&
      (next.priv == head.priv) && (next.end_offset >= LAST_OFFSET) &&
      (next.count > 5'(4'd8 - write_count)) && !queue_dead_q[1] && !queue_evicted[1] &&
      (queue_links_q[1].main == queue_links_q[0].main);
  // A dead head leaves at once without writing, as a bypass that does not
  // age the set.
  assign write_try = queue_valid_q[0] && !queue_drop &&
      (head_dead || !(share_wait && !queue_valid_q[1]));
  assign write_set = head.set;
  assign bypass = write_try && (head_dead || (!(|invalid_candidate) && !(|distant)));
  assign write_valid = write_try && !bypass;
  assign write_done = write_try && (write_last || bypass);
  assign merge_write = merge && write_valid;

  always_comb begin
    write_tag.key = head.key;
    write_tag.priv = head.priv;
    write_tag.base = queue_used_q[3:0];
    write_tag.count = write_count;
    write_tag.cont = merge_write;
    write_tag.last = write_last;
    write_tag.end_offset = head.end_offset;
    write_tag.kind = head.kind;
    for (int slot = 0; slot < UOPC_LINE_UOPS; slot++) begin
      if (4'(slot) < write_count) begin
        write_line[slot] = head.uops[4'(queue_used_q+5'(slot))];
      end else if (merge) begin
        write_line[slot] = next.uops[3'(4'(slot)-write_count)];
      end else begin
        write_line[slot] = '0;
      end
    end
  end

  // Victims avoid the ways a hit reads this cycle in any set, because each
  // way is one single-port macro. Lines already written for the head block
  // need no mask: they stay valid below the largest re-reference value until
  // the block leaves the queue. Only an invalid way or one at the largest
  // value is taken, otherwise the line is not filled, so a loop larger than
  // a set keeps the lines that hit. A line that an eviction removes in the
  // same cycle counts as invalid.
  always_comb begin
    candidate = ~read_ways;
    for (int way = 0; way < UOPC_WAYS; way++) begin
      invalid_candidate[way] = candidate[way] &&
          (!valid_q[write_set][way] ||
           line_evicted(write_row[way], link_q[write_set][way], write_set));
      distant[way] = candidate[way] && (rrpv_q[write_set][way] == 2'd3);
    end
    victim = (|invalid_candidate) ? lowest(invalid_candidate) : lowest(distant);
  end

  always_comb begin
    for (int way = 0; way < UOPC_WAYS; way++) begin
      ram_req[way]  = read_ways[way] || (write_valid && (victim == WAY_WIDTH'(way)));
      ram_we[way]   = !read_ways[way];
      ram_addr[way] = read_ways[way] ? look_set : write_set;
    end
  end

  // A block that ends unqueued releases the block queued last, from the
  // next cycle on.
  always_comb begin
    queue_valid_d = queue_valid_q;
    queue_alone_d = queue_alone_q;
    queue_dead_d  = queue_dead_q | queue_evicted;
    if (write_done) begin
      queue_valid_d = {1'b0, queue_valid_q[1]};
      queue_alone_d = {1'b0, queue_alone_q[1]};
      queue_dead_d  = {1'b0, queue_dead_d[1]};
    end
    if (push) begin
      queue_valid_d[queue_valid_d[0]] = 1'b1;
      queue_alone_d[queue_valid_d[0]] = 1'b0;
      queue_dead_d[queue_valid_d[0]]  = 1'b0;
    end
    if (end_unqueued && queue_valid_d[0]) queue_alone_d[queue_valid_d[1]] = 1'b1;
    if (queue_drop) begin
      queue_valid_d = '0;
      queue_alone_d = '0;
      queue_dead_d  = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_valid_q <= '0;
      queue_alone_q <= '0;
      queue_dead_q  <= '0;
    end else begin
      queue_valid_q <= queue_valid_d;
      queue_alone_q <= queue_alone_d;
      queue_dead_q  <= queue_dead_d;
    end
  end

  // The next block starts after the head micro-ops the shared line took.
  // A shared line holds 1 to 7 of them, so a block has a line written
  // exactly when its count of written micro-ops is not zero.
  assign queue_started = queue_used_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_used_q <= '0;
    end else if (queue_drop) begin
      queue_used_q <= '0;
    end else if (write_done) begin
      queue_used_q <= merge_write ? 5'(4'd8 - write_count) : '0;
    end else if (write_valid) begin
      queue_used_q <= queue_used_q + 5'd8;
    end
  end

  // QUEUE ENTRIES
  // Each entry is its own register, because an unpacked array of blocks is
  // inferred as a memory over the flow's size limit.
  logic [QUEUE_BLOCKS-1:0] queue_enable;
  fill_block_t [QUEUE_BLOCKS-1:0] queue_d;

  // Entry 1 moves up as the head leaves, unless it is empty and a push
  // lands straight in entry 0.
  always_comb begin
    queue_enable[0] = write_done || (push && !queue_valid_q[0]);
    queue_d[0] = (write_done && (queue_valid_q[1] || !push)) ? queue_q[1] : push_block;
    queue_enable[1] = push && (write_done ? queue_valid_q[1] : queue_valid_q[0]);
    queue_d[1] = push_block;
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < QUEUE_BLOCKS; entry++) begin
      if (queue_enable[entry]) queue_q[entry] <= queue_d[entry];
    end
  end

  // Links follow the entries and take every I-cache line write.
  always_ff @(posedge clk) begin
    queue_links_q[0] <= resolve_links(
        queue_enable[0] ?
        ((write_done && (queue_valid_q[1] || !push)) ? queue_links_q[1] : push_links) :
        queue_links_q[0]
    );
    queue_links_q[1] <= queue_enable[1] ? push_links : resolve_links(queue_links_q[1]);
  end

  // TAG AND VALID UPDATE
  assign write_row = tag_q[write_set];

  // A block's first line write removes its older copy: its own lines, and
  // the head another line holds for it.
  way_mask_t clear_own;
  way_mask_t clear_cont;

  always_comb begin
    for (int way = 0; way < UOPC_WAYS; way++) begin
      clear_own[way]  = 1'b0;
      clear_cont[way] = 1'b0;
      if (write_valid && (WAY_WIDTH'(way) != victim)) begin
        if (!queue_started) begin
          clear_own[way] = (write_row[way].key == head.key) &&
              (write_row[way].priv == head.priv) &&
              (end_class(write_row[way].end_offset) == end_class(head.end_offset));
          clear_cont[way] = continues_to(write_row[way], head.key) &&
              (write_row[way].priv == head.priv) && (head.end_offset >= LAST_OFFSET);
        end
        if (merge_write) begin
          clear_own[way] = clear_own[way] || ((write_row[way].key == next.key) &&
              (write_row[way].priv == next.priv) &&
              (end_class(write_row[way].end_offset) == LAST_OFFSET));
          clear_cont[way] = clear_cont[way] ||
              (continues_to(write_row[way], next.key) && (write_row[way].priv == next.priv));
        end
      end
    end
  end

  way_mask_t valid_d[UOPC_SETS];

  always_comb begin
    valid_d = valid_q;
    if (icache_uopc_evict_valid) begin
      for (int set = 0; set < UOPC_SETS; set++) begin
        for (int way = 0; way < UOPC_WAYS; way++) begin
          if (line_evicted(tag_q[set][way], link_q[set][way], set_t'(set))) begin
            valid_d[set][way] = 1'b0;
          end
        end
      end
    end
    if (write_valid) begin
      valid_d[write_set] = (valid_d[write_set] & ~clear_own) | (way_mask_t'(1) << victim);
    end
  end

  always_ff @(posedge clk) begin
    if (icache_uopc_write_valid) begin
      for (int set = 0; set < UOPC_SETS; set++) begin
        for (int way = 0; way < UOPC_WAYS; way++) begin
          link_q[set][way] <= resolve_links(link_q[set][way]);
        end
      end
    end
    if (write_valid) link_q[write_set][victim] <= resolve_links(queue_links_q[0]);
  end

  tag_row_t tag_d;

  always_comb begin
    tag_d = write_row;
    for (int way = 0; way < UOPC_WAYS; way++) begin
      if (clear_cont[way]) tag_d[way].cont = 1'b0;
    end
    tag_d[victim] = write_tag;
  end

  for (genvar set = 0; set < UOPC_SETS; set++) begin : g_tag_set
    logic row_enable;
    tag_row_t row_q;

    assign row_enable = write_valid && (write_set == set_t'(set));
    assign tag_q[set] = row_q;

    always_ff @(posedge clk) begin
      if (row_enable) row_q <= tag_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int set = 0; set < UOPC_SETS; set++) begin
        valid_q[set] <= '0;
        rrpv_q[set] <= '0;
        bypass_odd_q[set] <= 1'b0;
      end
    end else begin
      // Replacement values
      if (write_valid) begin
        rrpv_q[write_set][victim] <= 2'd1;
      end
      if (bypass && !head_dead) begin
        bypass_odd_q[write_set] <= !bypass_odd_q[write_set];
        if (bypass_odd_q[write_set]) begin
          for (int way = 0; way < UOPC_WAYS; way++) begin
            if (rrpv_q[write_set][way] != 2'd3)
              rrpv_q[write_set][way] <= rrpv_q[write_set][way] + 1'b1;
          end
        end
      end
      if (take_hit) begin
        for (int way = 0; way < UOPC_WAYS; way++) begin
          if (match[way]) rrpv_q[look_set][way] <= 2'd0;
        end
      end

      // Valid bits
      for (int set = 0; set < UOPC_SETS; set++) begin
        valid_q[set] <= invalidate_all ? '0 : valid_d[set];
      end
    end
  end

endmodule
