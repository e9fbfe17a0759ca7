// Micro-op cache: lookup filter in front of the I-cache, fill and line write.
module clw_uopc
  import clw_pkg::*;
  import clw_uopc_pkg::*;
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
    input  logic           ftq_fetch_alloc,
    input  logic           ftq_fetch_next_valid,
    input  clw_pc_t        ftq_fetch_next_pc,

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

  clw_uopc_icache_t icache;
  logic invalidate_all;

  assign icache = '{
          evict_valid: icache_uopc_evict_valid,
          evict_set: icache_uopc_evict_set,
          way: icache_uopc_evict_way,
          write_valid: icache_uopc_write_valid,
          write_buffer: icache_uopc_write_buffer
      };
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
  logic prev_late_q;  // started in halfword 13 to 15 of an upper window
  clw_ftq_idx_t prev_idx_q;
  logic pd_done_q;
  logic pd_skip_q;
  logic pd_carry_q;
  logic force_miss_q;  // first block after an early redirect
  clw_ftq_idx_t fetch_idx_q;

  logic need_pd;
  logic wait_pd;
  logic late_miss;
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
  assign pd_skip = pd_done_q ? pd_skip_q : pd_now && pd_uopc_skip;
  assign pd_carry = pd_done_q ? pd_carry_q : pd_now && pd_uopc_carry;
  assign skip = prev_valid_q && prev_hit_q && !prev_taken_q && prev_straddle_q;

  // The first instruction of a block that starts in the last three halfwords
  // of an upper window may need the next window, as a straddle or as the
  // carried tail of its fusion pair. The block after it misses rather than
  // wait, because the wait would delay that instruction by a cycle.
  assign late_miss = need_pd && prev_late_q && !pd_done_q && !pd_now;

  // LOOKUP
  // The tag row and the way matches come from the look-ahead stage, read a
  // cycle before. A head block that must be looked up waits until the stage
  // holds its matches.
  clw_ftq_fetch_t block;
  clw_pc_t look_pc;
  logic look_in_range;
  clw_uopc_set_t look_set;
  clw_uopc_key_t look_key;
  clw_uopc_set_t row_set_ahead;
  clw_uopc_tag_row_t look_row;
  clw_uopc_ways_t look_valid;
  clw_uopc_link_row_t look_links;
  logic ahead_drop;
  logic ahead_ready;
  clw_uopc_set_t ahead_set;
  clw_uopc_ways_t match_own;
  clw_uopc_ways_t match_cont;
  logic ahead_lost;
  logic ahead_enter;
  clw_uopc_ways_t ahead_entry_way;
  logic [3:0] ahead_entry_index;
  logic [2:0] ahead_entry_slot;
  clw_uopc_end_row_t ahead_ends;
  clw_uopc_ways_t read_ways;
  clw_uopc_ways_t match;
  clw_uopc_ways_t look_head;
  clw_uopc_ways_t look_middle;
  clw_uopc_ways_t look_tail;
  logic look_hit;
  logic look_straddle;
  logic [4:0] look_count;
  clw_uopc_ways_t look_first;
  clw_uopc_ways_t look_second;
  clw_uopc_ways_t look_third;
  logic [2:0] look_shift;
  logic wait_ahead;
  logic hit;
  logic decide;
  logic take;
  logic take_hit;
  clw_uopc_ways_t hit_ways;

  // Line write stage, declared here for the look-ahead corrections
  logic write_valid;
  logic write_live;
  clw_uopc_set_t write_set;
  clw_uopc_way_t victim;
  clw_uopc_ways_t clear_own;
  clw_uopc_ways_t clear_cont;
  clw_uopc_tag_t write_tag;
  clw_uopc_links_t write_links;
  clw_uopc_links_t write_held_links;
  clw_uopc_ways_t reveal;
  logic wait_write;
  logic kill_last;  // a kill came in the cycle before

  assign block = ftq_fetch_block;
  assign look_pc = skip ? (block.start_pc | XLEN'(2)) : block.start_pc;
  assign look_set = look_pc[11:6];
  assign look_key = clw_uopc_key_of(look_pc);
  assign look_in_range = clw_uopc_in_range(look_pc);
  assign no_lookup = force_miss_q || (need_pd && (pd_skip || pd_carry)) || late_miss ||
      !look_in_range;
  assign ahead_drop = rec_ifu_kill || rec_ifu_redirect.valid || flush.valid;

  // The cycle after a kill carries its flush or mispredict redirect from the
  // recovery's registered request. The held lanes and the line queue's
  // release take the kill from there, a cycle late, which keeps their loads
  // off the kill net that starts the hit stage's path.
  assign kill_last = rec_ifu_redirect.valid && (rec_ifu_redirect.src != REDIRECT_EARLY);

  clw_uopc_ahead u_ahead (
      .clk                 (clk),
      .rst_n               (rst_n),
      .csr_priv            (csr_priv),
      .icache              (icache),
      .ahead_drop          (ahead_drop),
      .ftq_fetch_alloc     (ftq_fetch_alloc),
      .ftq_fetch_idx       (block.ftq_idx),
      .ftq_fetch_pc        (block.start_pc),
      .ftq_fetch_next_valid(ftq_fetch_next_valid),
      .ftq_fetch_next_pc   (ftq_fetch_next_pc),
      .look_set            (row_set_ahead),
      .look_row            (look_row),
      .look_valid          (look_valid),
      .look_links          (look_links),
      .write_valid         (write_valid),
      .write_set           (write_set),
      .write_victim        (victim),
      .write_live          (write_live),
      .write_tag           (write_tag),
      .write_links         (write_links),
      .write_clear_own     (clear_own),
      .write_clear_cont    (clear_cont),
      .write_reveal        (reveal),
      .take                (take),
      .skip                (skip),
      .ahead_ready         (ahead_ready),
      .ahead_set           (ahead_set),
      .match_own           (match_own),
      .match_cont          (match_cont),
      .ahead_lost          (ahead_lost),
      .ahead_enter         (ahead_enter),
      .ahead_entry_way     (ahead_entry_way),
      .ahead_entry_index   (ahead_entry_index),
      .ahead_entry_slot    (ahead_entry_slot),
      .ahead_ends          (ahead_ends),
      .read_ways           (read_ways)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  clw_uopc_lookup u_lookup (
      .look_taken      (block.taken),
      .look_end_offset (block.end_offset),
      .look_taken_kind (block.taken_kind),
      .look_start      (look_pc[4:1]),
      .look_enter      (ahead_enter),
      .look_entry_way  (ahead_entry_way),
      .look_entry_index(ahead_entry_index),
      .look_entry_slot (ahead_entry_slot),
      .match_own       (match_own),
      .match_cont      (match_cont),
      .look_row        (ahead_ends),
      .look_any        (),
      .look_head       (look_head),
      .look_middle     (look_middle),
      .look_tail       (look_tail),
      .look_hit        (look_hit),
      .look_straddle   (look_straddle),
      .look_count      (look_count),
      .match           (match),
      .look_first      (look_first),
      .look_second     (look_second),
      .look_third      (look_third),
      .look_shift      (look_shift)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign hit = !no_lookup && look_hit && !ahead_lost;
  assign wait_ahead = !no_lookup && !ahead_ready;

  // The macro of the way being written cannot be read, so a hit on any of
  // its lines, in any set, waits a cycle. The look-ahead takes the write at
  // this edge, and the block is decided again on the new contents.
  assign wait_write = hit && write_valid &&
      |((match_own | match_cont) & (clw_uopc_ways_t'(1) << victim));
  assign wait_pd = need_pd && !prev_late_q && !pd_done_q && !pd_now && look_hit && !ahead_lost &&
      look_in_range;

  assign decide = ftq_fetch_valid && !wait_ahead && !wait_pd && !wait_write && !rec_ifu_kill &&
      !rec_ifu_redirect.valid;
  assign fetch_ftq_ready = decide && (hit ? wr_uopc_ready : icache_uopc_ready);
  assign take = fetch_ftq_ready;
  assign take_hit = take && hit;
  assign hit_ways = take_hit ? match : '0;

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
      prev_late_q <= 1'b0;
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
      prev_straddle_q <= hit && look_straddle;
      prev_late_q <= look_pc[5] && (look_pc[4:1] >= 4'd13);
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

  // FILL BUFFER
  logic done_valid;
  logic done_shared;
  logic done_bad;
  logic done_taken;
  clw_ftq_idx_t done_idx;
  clw_pc_t done_pc;
  logic [4:0] done_count;
  clw_uopc_entry_t [UOPC_BLOCK_UOPS-1:0] done_uops;
  logic col_active_q;
  logic col_bad_q;
  logic [4:0] col_count_q;

  clw_uopc_fill u_fill (
      .clk               (clk),
      .rst_n             (rst_n),
      .rec_ifu_kill      (rec_ifu_kill),
      .kill_last         (kill_last),
      .wr_uopc_fill_valid(wr_uopc_fill_valid),
      .wr_uopc_fill_uop  (wr_uopc_fill_uop),
      .done_valid        (done_valid),
      .done_shared       (done_shared),
      .done_bad          (done_bad),
      .done_taken        (done_taken),
      .done_idx          (done_idx),
      .done_pc           (done_pc),
      .done_count        (done_count),
      .done_uops         (done_uops),
      .col_active_q      (col_active_q),
      .col_bad_q         (col_bad_q),
      .col_count_q       (col_count_q)
  );

  // FTQ ENTRY RECORDS
  logic done_spills;
  logic done_fill_ok;
  logic done_evicted;
  clw_uopc_links_t done_links;
  clw_ftq_idx_t head_idx;
  logic head_next_hit;

  clw_uopc_links u_links (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .icache                  (icache),
      .icache_uopc_link_valid  (icache_uopc_link_valid),
      .icache_uopc_link_idx    (icache_uopc_link_idx),
      .icache_uopc_link_next   (icache_uopc_link_next),
      .icache_uopc_link_set    (icache_uopc_link_set),
      .icache_uopc_link_pending(icache_uopc_link_pending),
      .icache_uopc_link_id     (icache_uopc_link_id),
      .take                    (take),
      .take_hit                (hit),
      .take_idx                (block.ftq_idx),
      .prev_valid              (prev_valid_q),
      .prev_miss               (prev_valid_q && !prev_hit_q),
      .prev_idx                (prev_idx_q),
      .done_idx                (done_idx),
      .done_set                (done_pc[11:6]),
      .done_spills             (done_spills),
      .done_taken              (done_taken),
      .done_fill_ok            (done_fill_ok),
      .done_evicted            (done_evicted),
      .done_links              (done_links),
      .head_idx                (head_idx),
      .head_next_hit           (head_next_hit)
  );

  // BLOCK QUEUE AND LINE DECISION
  // The head is decided on the registered row of its set, and the line it
  // decides is written in the next cycle from the write stage registers.
  logic queue_drop;
  clw_uopc_set_t read_set;
  logic row_loaded;
  clw_uopc_set_t row_set;
  clw_uopc_set_t decide_set;
  clw_uopc_tag_row_t decide_row;
  clw_uopc_ways_t decide_row_valid;
  clw_uopc_link_row_t decide_row_links;
  clw_uopc_rrpv_row_t decide_row_rrpv;
  logic decide_valid;
  clw_uopc_way_t decide_victim;
  clw_uopc_tag_t decide_tag;
  clw_uopc_links_t decide_links;
  clw_uopc_line_t decide_line;
  clw_uopc_ways_t decide_clear_own;
  clw_uopc_ways_t decide_clear_cont;
  clw_uopc_ways_t decide_reveal;
  logic decide_bypass;
  logic bypass;
  logic push;
  logic push_ok;
  logic [UOPC_QUEUE_BLOCKS-1:0] queue_valid_q;
  logic [UOPC_QUEUE_BLOCKS-1:0] queue_alone;
  logic write_done;
  logic [4:0] queue_used_q;
  // The bound checker reads a few fields of these, and the shared write
  // reaches the tags through the line tag.
  /* verilator lint_off UNUSEDSIGNAL */
  clw_uopc_fill_block_t head;
  clw_uopc_fill_block_t next;
  clw_uopc_fill_block_t push_block;
  logic merge_write;
  /* verilator lint_on UNUSEDSIGNAL */

  assign queue_drop = invalidate_all;

  clw_uopc_queue u_queue (
      .clk            (clk),
      .rst_n          (rst_n),
      .csr_priv       (csr_priv),
      .kill_last      (kill_last),
      .flush_valid    (flush.valid),
      .queue_drop     (queue_drop),
      .icache         (icache),
      .done_valid     (done_valid),
      .done_shared    (done_shared),
      .done_bad       (done_bad),
      .done_taken     (done_taken),
      .done_idx       (done_idx),
      .done_pc        (done_pc),
      .done_count     (done_count),
      .done_uops      (done_uops),
      .done_spills    (done_spills),
      .done_fill_ok   (done_fill_ok),
      .done_evicted   (done_evicted),
      .done_links     (done_links),
      .head_idx       (head_idx),
      .head_next_hit  (head_next_hit),
      .read_ways      (read_ways),
      .read_set       (read_set),
      .row_loaded     (row_loaded),
      .row_set        (row_set),
      .write_set      (decide_set),
      .write_row      (decide_row),
      .write_row_valid(decide_row_valid),
      .write_row_links(decide_row_links),
      .write_row_rrpv (decide_row_rrpv),
      .write_valid    (decide_valid),
      .victim         (decide_victim),
      .write_tag      (decide_tag),
      .write_links    (decide_links),
      .write_line     (decide_line),
      .clear_own      (decide_clear_own),
      .clear_cont     (decide_clear_cont),
      .reveal         (decide_reveal),
      .bypass         (decide_bypass),
      .push           (push),
      .push_ok        (push_ok),
      .queue_valid_q  (queue_valid_q),
      .queue_alone    (queue_alone),
      .write_done     (write_done),
      .queue_used_q   (queue_used_q),
      .head           (head),
      .next           (next),
      .push_block     (push_block),
      .merge_write    (merge_write)
  );

  // ROW OF THE NEXT DECISION
  clw_uopc_tag_row_t read_row;
  clw_uopc_ways_t read_valid;
  clw_uopc_link_row_t read_links;
  clw_uopc_rrpv_row_t read_rrpv;
  logic read_bypass_odd;
  // Checker view of the registered row
  /* verilator lint_off UNUSEDSIGNAL */
  clw_uopc_tag_row_t held_tags;
  clw_uopc_ways_t held_valid;
  clw_uopc_link_row_t held_links;
  clw_uopc_rrpv_row_t held_rrpv;
  logic held_bypass_odd;
  /* verilator lint_on UNUSEDSIGNAL */

  clw_uopc_row u_row (
      .clk             (clk),
      .rst_n           (rst_n),
      .invalidate_all  (invalidate_all),
      .icache          (icache),
      .read_enable     (queue_valid_q[0]),
      .read_set        (read_set),
      .read_row        (read_row),
      .read_valid      (read_valid),
      .read_links      (read_links),
      .read_rrpv       (read_rrpv),
      .read_bypass_odd (read_bypass_odd),
      .write_valid     (write_valid),
      .write_bypass    (bypass),
      .write_live      (write_live),
      .write_set       (write_set),
      .write_victim    (victim),
      .write_tag       (write_tag),
      .write_links     (write_links),
      .write_held_links(write_held_links),
      .write_clear_own (clear_own),
      .write_clear_cont(clear_cont),
      .write_reveal    (reveal),
      .hit_take        (take_hit),
      .hit_set         (ahead_set),
      .hit_ways        (hit_ways),
      .row_loaded      (row_loaded),
      .row_set         (row_set),
      .row_tags        (decide_row),
      .row_valid       (decide_row_valid),
      .row_links       (decide_row_links),
      .row_rrpv        (decide_row_rrpv),
      .held_tags       (held_tags),
      .held_valid      (held_valid),
      .held_links      (held_links),
      .held_rrpv       (held_rrpv),
      .held_bypass_odd (held_bypass_odd)
  );

  // LINE WRITE AND DATA MACROS
  // The macros of every way are read whenever the look-ahead may hold a
  // block in the next cycle, at the set it will hold, so their enables and
  // addresses come from flops. The set follows the look-ahead's own load.
  logic read_next;
  clw_uopc_set_t read_next_set;
  clw_uopc_line_t [UOPC_WAYS-1:0] ram_rdata;
  // Checker view of the macro reads
  /* verilator lint_off UNUSEDSIGNAL */
  clw_uopc_ways_t ram_read;
  clw_uopc_set_t ram_read_set[UOPC_WAYS];
  /* verilator lint_on UNUSEDSIGNAL */

  assign read_next = !ahead_drop && (ahead_ready || ftq_fetch_alloc || ftq_fetch_next_valid);
  assign read_next_set = (take || !ahead_ready) ? row_set_ahead : ahead_set;

  clw_uopc_write u_write (
      .clk              (clk),
      .rst_n            (rst_n),
      .invalidate_all   (invalidate_all),
      .icache           (icache),
      .decide_valid     (decide_valid),
      .decide_bypass    (decide_bypass),
      .decide_set       (decide_set),
      .decide_victim    (decide_victim),
      .decide_tag       (decide_tag),
      .decide_links     (decide_links),
      .decide_clear_own (decide_clear_own),
      .decide_clear_cont(decide_clear_cont),
      .decide_reveal    (decide_reveal),
      .decide_line      (decide_line),
      .write_valid      (write_valid),
      .write_bypass     (bypass),
      .write_live       (write_live),
      .write_set        (write_set),
      .write_victim     (victim),
      .write_tag        (write_tag),
      .write_links      (write_links),
      .write_held_links (write_held_links),
      .write_clear_own  (clear_own),
      .write_clear_cont (clear_cont),
      .write_reveal     (reveal),
      .read_next        (read_next),
      .read_next_set    (read_next_set),
      .ram_rdata        (ram_rdata),
      .ram_read         (ram_read),
      .ram_read_set     (ram_read_set)
  );

  // TAGS
  clw_uopc_ways_t valid_q[UOPC_SETS];
  clw_uopc_ways_t valid_d[UOPC_SETS];

  clw_uopc_tags u_tags (
      .clk             (clk),
      .rst_n           (rst_n),
      .invalidate_all  (invalidate_all),
      .icache          (icache),
      .look_set        (row_set_ahead),
      .look_row        (look_row),
      .look_valid      (look_valid),
      .look_links      (look_links),
      .hit_take        (take_hit),
      .hit_set         (ahead_set),
      .hit_ways        (hit_ways),
      .read_set        (read_set),
      .read_row        (read_row),
      .read_valid      (read_valid),
      .read_links      (read_links),
      .read_rrpv       (read_rrpv),
      .read_bypass_odd (read_bypass_odd),
      .write_set       (write_set),
      .write_valid     (write_valid),
      .write_live      (write_live),
      .write_victim    (victim),
      .write_tag       (write_tag),
      .write_links     (write_links),
      .write_clear_own (clear_own),
      .write_clear_cont(clear_cont),
      .write_reveal    (reveal),
      .write_bypass    (bypass),
      .valid_q         (valid_q),
      .valid_d         (valid_d)
  );

  // HIT BLOCK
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
      .look_count            (look_count),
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

endmodule
