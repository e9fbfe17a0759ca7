// Block queue of the micro-op cache, with the line write, line sharing and replacement.
module clw_uopc_queue
  import clw_pkg::*;
  import clw_uopc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input clw_priv_e csr_priv,
    input logic kill_last,  // a kill came in the cycle before
    input logic flush_valid,  // any flush, whose cycle may change csr_priv
    input logic queue_drop,  // invalidating flush
    input clw_uopc_icache_t icache,

    // BLOCK END
    input logic done_valid,
    input logic done_shared,
    input logic done_bad,
    input logic done_taken,
    input clw_ftq_idx_t done_idx,
    input clw_pc_t done_pc,
    input logic [4:0] done_count,
    input clw_uopc_entry_t [UOPC_BLOCK_UOPS-1:0] done_uops,
    output logic done_spills,
    input logic done_fill_ok,
    input logic done_evicted,
    input clw_uopc_links_t done_links,

    // LINE WRITE
    output clw_ftq_idx_t head_idx,
    input logic head_next_hit,
    input clw_uopc_ways_t read_ways,  // ways the look-ahead holds this cycle
    output clw_uopc_set_t read_set,  // set of the row for the next decision
    input logic row_loaded,
    input clw_uopc_set_t row_set,
    output clw_uopc_set_t write_set,
    input clw_uopc_tag_row_t write_row,  // row of write_set as the next edge leaves it
    input clw_uopc_ways_t write_row_valid,
    input clw_uopc_link_row_t write_row_links,
    input clw_uopc_rrpv_row_t write_row_rrpv,
    output logic write_valid,
    output clw_uopc_way_t victim,
    output clw_uopc_tag_t write_tag,
    output clw_uopc_links_t write_links,
    output clw_uopc_line_t write_line,
    output clw_uopc_ways_t clear_own,
    output clw_uopc_ways_t clear_cont,
    output clw_uopc_ways_t reveal,
    output logic bypass,

    // Checker and observer view
    output logic push,
    output logic push_ok,
    output logic [UOPC_QUEUE_BLOCKS-1:0] queue_valid_q,
    output logic [UOPC_QUEUE_BLOCKS-1:0] queue_alone,
    output logic write_done,
    output logic [4:0] queue_used_q,
    output clw_uopc_fill_block_t head,
    output clw_uopc_fill_block_t next,
    output clw_uopc_fill_block_t push_block,
    output logic merge_write
);

  localparam int unsigned QUEUE_BLOCKS = UOPC_QUEUE_BLOCKS;

  clw_uopc_fill_block_t [QUEUE_BLOCKS-1:0] queue_q;
  clw_uopc_links_t [QUEUE_BLOCKS-1:0] queue_links_q;
  logic [QUEUE_BLOCKS-1:0] queue_dead_q;  // its I-cache bytes were replaced
  logic [QUEUE_BLOCKS-1:0] queue_valid_d;
  logic [QUEUE_BLOCKS-1:0] queue_alone_q;
  logic [QUEUE_BLOCKS-1:0] queue_alone_d;
  logic [QUEUE_BLOCKS-1:0] queue_dead_d;
  logic [QUEUE_BLOCKS-1:0] queue_evicted;
  logic queue_started;  // a line of the head block is written
  logic head_dead;
  logic head_leave;  // the head leaves the queue without writing a line
  clw_uopc_ways_t head_ways_q;  // ways written for the head block
  logic head_hidden_q;  // its lines are hidden until its last line
  logic write_try;  // the head block has a line to write this cycle

  // BLOCK IN
  assign done_spills = (push_block.end_offset == UOPC_NEXT_WINDOW_OFFSET) && done_pc[5];

  always_comb begin
    push_block.set = done_pc[11:6];
    push_block.key = clw_uopc_key_of(done_pc);
    push_block.priv = csr_priv;
    push_block.count = done_count;
    push_block.end_offset = done_uops[4'(done_count-5'd1)].offset;
    push_block.kind = done_uops[4'(done_count-5'd1)].cti_kind;
    push_block.taken = done_taken;
    push_block.ftq_idx = done_idx;
    push_block.share = !done_pc[5] && !done_taken &&
        (push_block.end_offset >= UOPC_LAST_OFFSET) && (done_count[2:0] != '0);
    push_block.uops = done_uops;
  end

  assign push_ok = done_valid && !done_bad && done_fill_ok && clw_uopc_in_range(
      done_pc
  ) && !done_evicted && !(done_spills && !done_links.next_valid) && !flush_valid;
  assign push = push_ok && !(queue_valid_q[1] && !write_done);

  // Only the first block to end in a cycle can be queued.
  logic end_unqueued;

  assign end_unqueued = done_valid && !queue_drop && (!push || done_shared);

  always_comb begin
    for (int entry = 0; entry < QUEUE_BLOCKS; entry++) begin
      queue_evicted[entry] = queue_valid_q[entry] &&
          clw_uopc_links_evicted(queue_links_q[entry], queue_q[entry].set, icache);
    end
  end

  assign head_dead = queue_dead_q[0] || queue_evicted[0];

  // LINE WRITE
  // The last line of a lower-half block that did not end taken waits for
  // the next block, and takes that block's head when it is the sequential
  // successor and does not end inside the line.
  logic [4:0] write_rest;
  logic [3:0] write_count;
  logic write_last;
  logic share_wait;
  logic head_alone;
  logic merge;
  logic served;  // the start's copy already holds the head block's end
  logic older;  // a line of the start's copy is in the set
  logic replace;  // the head block replaces an older copy of its start
  logic hide;
  clw_uopc_ways_t candidate;
  clw_uopc_ways_t invalid_candidate;
  clw_uopc_ways_t older_candidate;  // lines of the copy the head block replaces
  clw_uopc_ways_t later_line;  // own lines of later starts that a window copy takes over
  clw_uopc_ways_t later_candidate;
  clw_uopc_ways_t distant;
  clw_uopc_ways_t idle;  // not hit since written or aged, for a hidden head's last line

  assign head = queue_q[0];
  assign next = queue_q[1];
  assign head_idx = head.ftq_idx;
  assign write_rest = head.count - queue_used_q;
  assign write_last = write_rest <= 5'd8;
  assign write_count = write_last ? 4'(write_rest) : 4'd8;
  assign head_alone = queue_alone[0] || head_next_hit;
  assign share_wait = head.share && write_last && !head_alone;
  // The key holds no set bits, so the same I-cache line also needs the same set.
  assign merge = share_wait && queue_valid_q[1] && (next.set == head.set) &&
      (next.key[UOPC_KEY_WIDTH-1:5] == head.key[UOPC_KEY_WIDTH-1:5]) && next.key[4] &&
      (next.key[3:0] == {3'b000, head.end_offset == UOPC_NEXT_WINDOW_OFFSET}) &&
      (next.priv == head.priv) && (next.end_offset >= UOPC_LAST_OFFSET) &&
      (next.count > 5'(4'd8 - write_count)) && !queue_dead_q[1] && !queue_evicted[1] &&
      (queue_links_q[1].main == queue_links_q[0].main);

  // COVERED BLOCK
  // The head block's end is looked up in its set before its first line. A
  // block that the start's copy already serves is not written. Otherwise
  // its lines stay hidden while an older copy is in place, and its last
  // line shows them and removes the older copy in the same write, so a
  // lookup never sees two copies of one start.
  clw_uopc_ways_t covered_own;
  clw_uopc_ways_t covered_cont;

  // The decision waits out an eviction of its set, so the check needs no
  // eviction term of its own.
  clw_uopc_match u_covered_match (
      .csr_priv  (head.priv),
      .icache    ('0),
      .look_set  (write_set),
      .look_key  (head.key),
      .look_row  (write_row),
      .look_valid(write_row_valid),
      .look_links(write_row_links),
      .match_own (covered_own),
      .match_cont(covered_cont)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  clw_uopc_lookup u_covered (
      .look_taken      (head.taken),
      .look_end_offset (head.end_offset),
      .look_taken_kind (head.kind),
      .look_start      (head.key[3:0]),
      .look_enter      (1'b0),
      .look_entry_way  ('0),
      .look_entry_index('0),
      .look_entry_slot ('0),
      .match_own       (covered_own),
      .match_cont      (covered_cont),
      .look_row        (clw_uopc_ends_of(write_row)),
      .look_any        (older),
      .look_head       (),
      .look_middle     (),
      .look_tail       (),
      .look_hit        (served),
      .look_straddle   (),
      .look_count      (),
      .match           (),
      .look_first      (),
      .look_second     (),
      .look_third      (),
      .look_shift      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // A dead or covered head leaves at once without writing, as a bypass
  // that does not age the set. Any other decision waits for the row of the
  // head's set, read in the cycle before.
  logic row_ready;
  logic row_evicted;  // an eviction of this cycle may remove a line of the set

  // An eviction of this cycle is not applied to the row. The decision waits
  // for the next row instead, which keeps the report off its long path.
  assign row_evicted = icache.evict_valid && ((icache.evict_set == head.set) ||
                                              (icache.evict_set == clw_uopc_set_t'(head.set + 1'b1)));
  assign row_ready = row_loaded && (row_set == head.set) && !row_evicted;
  assign write_try = queue_valid_q[0] && !queue_drop &&
      (head_dead || (row_ready && !(share_wait && !queue_valid_q[1])));

  // The next block's row is read while the head decides its last line, as
  // the head then leaves for certain.
  assign read_set = (queue_valid_q[1] && write_last && row_ready) ? next.set : head.set;
  assign head_leave = write_try && (head_dead || (!queue_started && served));
  assign write_set = head.set;
  assign bypass = write_try && !head_leave && !(|invalid_candidate) && !(|older_candidate) &&
      !(|later_candidate) && !(|distant) && !(|idle);
  assign write_valid = write_try && !head_leave && !bypass;
  assign write_done = write_try && (write_last || bypass || head_leave);
  assign merge_write = merge && write_valid;
  assign write_links = clw_uopc_resolve_links(queue_links_q[0], icache);
  assign replace = queue_started ? head_hidden_q : older;
  assign hide = !write_last && replace;
  assign reveal = (write_valid && write_last) ? head_ways_q : '0;

  always_comb begin
    logic entering;
    write_tag.key = head.key;
    write_tag.priv = head.priv;
    write_tag.base = queue_used_q[3:0];
    write_tag.count = write_count;
    write_tag.cont = merge_write;
    write_tag.last = write_last;
    write_tag.hidden = hide;
    for (int slot = 0; slot < UOPC_LINE_UOPS; slot++) begin
      if (4'(slot) < write_count) begin
        write_line[slot] = head.uops[4'(queue_used_q+5'(slot))];
      end else if (merge) begin
        write_line[slot] = next.uops[3'(4'(slot)-write_count)];
      end else begin
        write_line[slot] = '0;
      end
    end
    write_tag.end_offset = write_line[3'(write_count-4'd1)].offset;
    write_tag.kind = write_line[3'(write_count-4'd1)].cti_kind;

    // Entry points end at the second micro-op of a crack, because the slot
    // of an entry is counted from the entry points below it.
    write_tag.starts = '0;
    entering = 1'b1;
    for (int slot = 0; slot < UOPC_LINE_UOPS; slot++) begin
      if (4'(slot) < write_count) begin
        if (write_line[slot].inst_count == 2'd0) entering = 1'b0;
        if (entering) write_tag.starts[write_line[slot].position] = 1'b1;
      end
    end

    write_tag.transfer = clw_uopc_transfers_of(write_line);
  end

  // VICTIM
  // Victims avoid the ways the look-ahead holds this cycle in any set, as
  // their lines are the likely next hits, and the lines already written for
  // the head block. The victim is an invalid way, else a line of the copy
  // that the head block replaces, last line first, so the older copy keeps
  // its leading lines for as long as it can, else a line of a later start
  // that the head's last line removes anyway, else a way at the largest
  // re-reference value. Otherwise the line is not filled, so a loop larger
  // than a set keeps the lines that hit. A line that an eviction removed
  // before the decision, which the row correction clears, and a hidden line
  // of a block that left the queue unfinished, count as invalid.
  //
  // The last line of a hidden block also takes a way that has not hit
  // since it was written or aged. Its first line has often taken the older
  // copy's line already, and a bypass would leave the start with no copy.
  always_comb begin
    clw_uopc_ways_t older_line;
    logic [1:0] older_rank;  // 2 for base 9 to 15, 1 for base 1 to 8, 0 for base 0
    candidate  = ~read_ways & ~head_ways_q;
    older_rank = '0;
    for (int way = 0; way < UOPC_WAYS; way++) begin
      invalid_candidate[way] = candidate[way] && (!write_row_valid[way] || write_row[way].hidden);
      older_line[way] = candidate[way] && replace && write_row_valid[way] &&
          clw_uopc_same_start(write_row[way], head.key, head.priv);
      if (older_line[way] && (write_row[way].base > 4'd8)) older_rank = 2'd2;
      else if (older_line[way] && (write_row[way].base != '0) && (older_rank == '0))
        older_rank = 2'd1;
      later_candidate[way] = candidate[way] && later_line[way];
      distant[way] = candidate[way] && (write_row_rrpv[way] == 2'd3);
      idle[way] = candidate[way] && head_hidden_q && (write_row_rrpv[way] != 2'd0);
    end
    for (int way = 0; way < UOPC_WAYS; way++) begin
      older_candidate[way] = older_line[way] &&
          ((older_rank == 2'd2) ? (write_row[way].base > 4'd8) :
           (older_rank == 2'd1) ? ((write_row[way].base != '0) && (write_row[way].base <= 4'd8)) :
           (write_row[way].base == '0));
    end
    victim = (|invalid_candidate) ? clw_uopc_lowest(invalid_candidate) : (|older_candidate) ?
        clw_uopc_lowest(older_candidate) : (|later_candidate) ? clw_uopc_lowest(later_candidate) :
        (|distant) ? clw_uopc_lowest(distant) : clw_uopc_lowest(idle);
  end

  // WINDOW ENTRIES
  // Halfwords at which the head block's own micro-ops begin an instruction,
  // up to the second micro-op of its first crack. Every one of them is an
  // entry point of some line of the block's copy.
  clw_uopc_starts_t head_starts;
  logic window_copy;  // the head block is a whole window copy
  logic first_copy;  // a line of the copy at halfword 0 is in the set
  clw_uopc_ways_t first_own;
  clw_uopc_ways_t first_cont;
  logic [2:0] queue_first_q;  // first own micro-op, past a head in a shared line

  always_comb begin
    logic entering;
    head_starts = '0;
    entering = 1'b1;
    for (int index = 0; index < UOPC_BLOCK_UOPS; index++) begin
      if (5'(index) < head.count) begin
        if (head.uops[index].inst_count == 2'd0) entering = 1'b0;
        if (entering && (4'(index) >= {1'b0, queue_first_q})) begin
          head_starts[head.uops[index].position] = 1'b1;
        end
      end
    end
  end

  // A copy at halfword 1 is the window copy only while the set holds no
  // line of the copy at halfword 0, which lookups take first. The row is
  // read without this cycle's own write, so a line of that copy taken as
  // the victim still counts, and its later starts keep their lines.
  clw_uopc_match u_first_match (
      .csr_priv  (head.priv),
      .icache    ('0),
      .look_set  (write_set),
      .look_key  (clw_uopc_window_key(head.key)),
      .look_row  (write_row),
      .look_valid(write_row_valid),
      .look_links(write_row_links),
      .match_own (first_own),
      .match_cont(first_cont)
  );

  assign first_copy = |(first_own | first_cont);
  assign window_copy = ((head.key[3:0] == '0) || ((head.key[3:0] == 4'd1) && !first_copy)) &&
      !head.taken && (head.end_offset >= UOPC_LAST_OFFSET);

  // OLDER COPY
  // The last line of a hidden block removes every other line of its start
  // and the head that another line holds for it. A shared line removes the
  // next block's copy, so the next block's own lines remove nothing. The
  // last line of a window copy also removes the own lines of later starts
  // in the window after its own start that it can be entered at, because
  // those starts then take the window copy and their own lines would only
  // fill the set.
  always_comb begin
    for (int way = 0; way < UOPC_WAYS; way++) begin
      later_line[way] = window_copy &&
          (write_row[way].key[UOPC_KEY_WIDTH-1:4] == head.key[UOPC_KEY_WIDTH-1:4]) &&
          (write_row[way].key[3:0] > head.key[3:0]) && head_starts[write_row[way].key[3:0]] &&
          (write_row[way].priv == head.priv) && !write_row[way].hidden;
    end
  end

  always_comb begin
    for (int way = 0; way < UOPC_WAYS; way++) begin
      clear_own[way]  = 1'b0;
      clear_cont[way] = 1'b0;
      if (write_valid && (clw_uopc_way_t'(way) != victim) && !head_ways_q[way]) begin
        if (write_last && replace) begin
          clear_own[way] = clw_uopc_same_start(write_row[way], head.key, head.priv) &&
              !write_row[way].hidden;
          clear_cont[way] = clw_uopc_continues_to(write_row[way], head.key) &&
              (write_row[way].priv == head.priv);
        end
        if (write_last) clear_own[way] = clear_own[way] || later_line[way];
        if (merge_write) begin
          clear_own[way] = clear_own[way] ||
              (clw_uopc_same_start(write_row[way], next.key, next.priv) && !write_row[way].hidden);
          clear_cont[way] = clear_cont[way] || (clw_uopc_continues_to(write_row[way], next.key) &&
                                                (write_row[way].priv == next.priv));
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_ways_q   <= '0;
      head_hidden_q <= 1'b0;
    end else if (queue_drop || write_done) begin
      head_ways_q   <= '0;
      head_hidden_q <= 1'b0;
    end else if (write_valid) begin
      head_ways_q   <= head_ways_q | (clw_uopc_ways_t'(1) << victim);
      head_hidden_q <= replace;
    end
  end

  // QUEUE STATE
  // A block that ends unqueued releases the block queued last, from the
  // next cycle on. A kill keeps the queued blocks, which hold correct
  // decodes of bytes that their links still name, but releases them all,
  // because the block that a waiting last line expects may never come. The
  // release is made in the cycle after the kill, from its registered record,
  // where every block still queued was queued before the kill or in its cycle.
  assign queue_alone = kill_last ? queue_valid_q : queue_alone_q;

  always_comb begin
    queue_valid_d = queue_valid_q;
    queue_alone_d = queue_alone;
    queue_dead_d  = queue_dead_q | queue_evicted;
    if (write_done) begin
      queue_valid_d = {1'b0, queue_valid_q[1]};
      queue_alone_d = {1'b0, queue_alone[1]};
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
      queue_first_q <= '0;
    end else if (queue_drop) begin
      queue_first_q <= '0;
    end else if (write_done) begin
      queue_first_q <= merge_write ? 3'(4'd8 - write_count) : '0;
    end
  end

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
  clw_uopc_fill_block_t [QUEUE_BLOCKS-1:0] queue_d;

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
    queue_links_q[0] <= clw_uopc_resolve_links(
        queue_enable[0] ?
        ((write_done && (queue_valid_q[1] || !push)) ? queue_links_q[1] : done_links) :
        queue_links_q[0],
        icache
    );
    queue_links_q[1] <= queue_enable[1] ? done_links : clw_uopc_resolve_links(
        queue_links_q[1], icache
    );
  end

endmodule
