// Look-ahead stage of the micro-op cache, reading the tag row of the next lookup.
module clw_uopc_ahead
  import clw_pkg::*;
  import clw_uopc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input clw_priv_e csr_priv,
    input clw_uopc_icache_t icache,
    input logic ahead_drop,  // kill, redirect or invalidating flush

    // FTQ
    input logic ftq_fetch_alloc,
    input clw_ftq_idx_t ftq_fetch_idx,
    input clw_pc_t ftq_fetch_pc,
    input logic ftq_fetch_next_valid,
    input clw_pc_t ftq_fetch_next_pc,

    // TAG ROW
    output clw_uopc_set_t look_set,
    input clw_uopc_tag_row_t look_row,
    input clw_uopc_ways_t look_valid,
    input clw_uopc_link_row_t look_links,

    // LINE WRITE
    input logic write_valid,
    input clw_uopc_set_t write_set,
    input clw_uopc_way_t write_victim,
    input logic write_live,  // no eviction or flush removes the written line
    input clw_uopc_tag_t write_tag,
    input clw_uopc_links_t write_links,
    input clw_uopc_ways_t write_clear_own,
    input clw_uopc_ways_t write_clear_cont,
    input clw_uopc_ways_t write_reveal,

    // DECISION
    input logic take,  // the head block leaves the FTQ this cycle
    input logic skip,  // the head block begins with a skip
    output logic ahead_ready,  // the registered matches belong to the head block
    output clw_uopc_set_t ahead_set,
    output clw_uopc_ways_t match_own,
    output clw_uopc_ways_t match_cont,
    output logic ahead_lost,  // an eviction this cycle removes a matching line
    output logic ahead_enter,  // the block enters the window copy at a later start
    output clw_uopc_ways_t ahead_entry_way,  // the line holding the entry micro-op
    output logic [3:0] ahead_entry_index,  // block index of the entry micro-op in the copy
    output logic [2:0] ahead_entry_slot,
    output clw_uopc_end_row_t ahead_ends,
    output clw_uopc_ways_t read_ways  // ways the data macros read this cycle
);

  localparam int unsigned PLAIN = 0;
  localparam int unsigned SKIP = 1;

  // Window copies, by their halfword
  localparam int unsigned FIRST = 0;
  localparam int unsigned SECOND = 1;

  // REGISTERED MATCHES
  logic valid_q;
  clw_ftq_idx_t idx_q;
  clw_pc_t pc_q;
  clw_uopc_set_t set_q;
  clw_uopc_ways_t [1:0] own_q;  // by key, without and with the skip
  clw_uopc_ways_t [1:0] cont_q;
  clw_uopc_ways_t [1:0] window_own_q;  // lines of the copies at halfwords 0 and 1
  clw_uopc_ways_t [1:0] window_cont_q;
  clw_uopc_end_row_t ends_q;
  clw_uopc_link_row_t links_q;  // next window kept only for a spilling line

  // CANDIDATE
  // The block after the head is read once the matches of the head are in
  // place, and the head itself otherwise. The select compares registered
  // indices only, and a start PC that changed under the same index is
  // caught by the PC compare of ahead_ready, which loads the stage again.
  logic look_next;
  logic look_valid_block;
  clw_ftq_idx_t look_idx;
  clw_pc_t look_pc;
  clw_uopc_key_t [1:0] look_key;
  clw_uopc_ways_t [1:0] look_own;
  clw_uopc_ways_t [1:0] look_cont;
  clw_uopc_key_t [1:0] look_window_key;
  clw_uopc_ways_t [1:0] look_window_own;
  clw_uopc_ways_t [1:0] look_window_cont;

  assign look_next = valid_q && (idx_q == ftq_fetch_idx);
  assign look_pc = look_next ? ftq_fetch_next_pc : ftq_fetch_pc;
  assign look_valid_block = look_next ? ftq_fetch_next_valid : ftq_fetch_alloc;
  assign look_idx = !look_next ? ftq_fetch_idx :
      (ftq_fetch_idx == clw_ftq_idx_t'(FTQ_ENTRIES - 1)) ? '0 : ftq_fetch_idx + 1'b1;
  assign look_set = look_pc[11:6];
  assign look_key[PLAIN] = clw_uopc_key_of(look_pc);
  assign look_key[SKIP] = clw_uopc_key_of(look_pc | XLEN'(2));
  assign look_window_key[FIRST] = clw_uopc_window_key(look_key[PLAIN]);
  assign look_window_key[SECOND] = look_window_key[FIRST] | clw_uopc_key_t'(1);

  for (genvar variant = 0; variant < 2; variant++) begin : g_key
    clw_uopc_match u_match (
        .csr_priv  (csr_priv),
        .icache    (icache),
        .look_set  (look_set),
        .look_key  (look_key[variant]),
        .look_row  (look_row),
        .look_valid(look_valid),
        .look_links(look_links),
        .match_own (look_own[variant]),
        .match_cont(look_cont[variant])
    );
  end

  for (genvar copy = 0; copy < 2; copy++) begin : g_window
    clw_uopc_match u_match (
        .csr_priv  (csr_priv),
        .icache    (icache),
        .look_set  (look_set),
        .look_key  (look_window_key[copy]),
        .look_row  (look_row),
        .look_valid(look_valid),
        .look_links(look_links),
        .match_own (look_window_own[copy]),
        .match_cont(look_window_cont[copy])
    );
  end

  // HELD LINES
  clw_uopc_ways_t evicted;
  clw_uopc_ways_t look_evicted;
  clw_uopc_key_t [1:0] held_key;
  clw_uopc_key_t [1:0] held_window_key;

  assign held_key[PLAIN] = clw_uopc_key_of(pc_q);
  assign held_key[SKIP] = clw_uopc_key_of(pc_q | XLEN'(2));
  assign held_window_key[FIRST] = clw_uopc_window_key(held_key[PLAIN]);
  assign held_window_key[SECOND] = held_window_key[FIRST] | clw_uopc_key_t'(1);

  always_comb begin
    for (int way = 0; way < UOPC_WAYS; way++) begin
      evicted[way] = clw_uopc_links_evicted(links_q[way], set_q, icache);
      look_evicted[way] = clw_uopc_line_evicted(look_row[way], look_links[way], look_set, icache);
    end
  end

  // LINE WRITE OF THIS CYCLE
  // The matches are registered as the set will be after this clock edge. A
  // line that is written, cleared or evicted at the edge leaves them, and a
  // written line that matches, with the lines it shows, joins them. A
  // removed line can only turn a hit into a miss, because the hit rule
  // needs every line up to the end, and the lines of the one visible copy
  // of a start never overlap.
  function automatic logic written_to(input clw_uopc_set_t set);
    return write_valid && (write_set == set);
  endfunction

  function automatic clw_uopc_ways_t next_own(input clw_uopc_set_t set, input clw_uopc_key_t key,
                                              input clw_uopc_ways_t gone,
                                              input clw_uopc_ways_t own);
    clw_uopc_ways_t victim_way;
    clw_uopc_ways_t result;
    victim_way = clw_uopc_ways_t'(1) << write_victim;
    result = own & ~gone;
    if (written_to(set)) begin
      result = result & ~write_clear_own & ~victim_way;
      if (!write_tag.hidden && clw_uopc_same_start(write_tag, key, csr_priv)) begin
        result = result | (write_live ? victim_way : '0) | (write_reveal & ~gone);
      end
    end
    return result;
  endfunction

  function automatic clw_uopc_ways_t next_cont(input clw_uopc_set_t set, input clw_uopc_key_t key,
                                               input clw_uopc_ways_t gone,
                                               input clw_uopc_ways_t cont);
    clw_uopc_ways_t victim_way;
    clw_uopc_ways_t result;
    victim_way = clw_uopc_ways_t'(1) << write_victim;
    result = cont & ~gone;
    if (written_to(set)) begin
      result = result & ~write_clear_own & ~write_clear_cont & ~victim_way;
      if (write_live && !write_tag.hidden && (write_tag.priv == csr_priv) && clw_uopc_continues_to(
              write_tag, key
          )) begin
        result = result | victim_way;
      end
    end
    return result;
  endfunction

  function automatic clw_uopc_end_row_t next_ends(input clw_uopc_set_t set,
                                                  input clw_uopc_end_row_t ends);
    clw_uopc_end_row_t result;
    result = ends;
    if (written_to(set)) result[write_victim] = clw_uopc_end_of(write_tag);
    return result;
  endfunction

  function automatic clw_uopc_link_row_t next_links(input clw_uopc_set_t set,
                                                    input clw_uopc_link_row_t links);
    clw_uopc_link_row_t result;
    result = links;
    if (written_to(set)) begin
      result[write_victim] = write_links;
      result[write_victim].next_valid = write_links.next_valid && clw_uopc_spills(write_tag);
    end
    return result;
  endfunction

  clw_uopc_ways_t [1:0] load_own;
  clw_uopc_ways_t [1:0] load_cont;
  clw_uopc_end_row_t load_ends;
  clw_uopc_link_row_t load_links;
  clw_uopc_link_row_t look_links_now;
  clw_uopc_ways_t [1:0] load_window_own;
  clw_uopc_ways_t [1:0] load_window_cont;
  clw_uopc_ways_t [1:0] hold_own;
  clw_uopc_ways_t [1:0] hold_cont;
  clw_uopc_ways_t [1:0] hold_window_own;
  clw_uopc_ways_t [1:0] hold_window_cont;
  clw_uopc_end_row_t hold_ends;
  clw_uopc_link_row_t hold_links;
  clw_uopc_link_row_t held_links_now;

  always_comb begin
    for (int way = 0; way < UOPC_WAYS; way++) begin
      look_links_now[way] = clw_uopc_resolve_links(look_links[way], icache);
      look_links_now[way].next_valid = look_links[way].next_valid && clw_uopc_spills(look_row[way]);
      held_links_now[way] = clw_uopc_resolve_links(links_q[way], icache);
    end
    for (int variant = 0; variant < 2; variant++) begin
      load_own[variant] = next_own(look_set, look_key[variant], look_evicted, look_own[variant]);
      load_cont[variant] = next_cont(look_set, look_key[variant], look_evicted, look_cont[variant]);
      hold_own[variant] = next_own(set_q, held_key[variant], evicted, own_q[variant]);
      hold_cont[variant] = next_cont(set_q, held_key[variant], evicted, cont_q[variant]);
    end
    for (int copy = 0; copy < 2; copy++) begin
      load_window_own[copy] =
          next_own(look_set, look_window_key[copy], look_evicted, look_window_own[copy]);
      load_window_cont[copy] =
          next_cont(look_set, look_window_key[copy], look_evicted, look_window_cont[copy]);
      hold_window_own[copy] = next_own(set_q, held_window_key[copy], evicted, window_own_q[copy]);
      hold_window_cont[copy] =
          next_cont(set_q, held_window_key[copy], evicted, window_cont_q[copy]);
    end
    load_ends  = next_ends(look_set, clw_uopc_ends_of(look_row));
    load_links = next_links(look_set, look_links_now);
    hold_ends  = next_ends(set_q, ends_q);
    hold_links = next_links(set_q, held_links_now);
  end

  // ENTRY AT A LATER START
  // A key without a line of its own takes the window copy when an own line
  // of that copy has an entry point at the key's halfword. The window copy
  // is the one at halfword 0 while any line of it matches, and the one at
  // halfword 1 otherwise, so the lines of the two are never summed in one
  // prefix check. The choice and the lines it selects are registered, so
  // the decision reads one set of matches per key.
  typedef struct packed {
    logic [1:0] enter;
    clw_uopc_ways_t [1:0] entry_way;
    clw_uopc_ways_t [1:0] use_own;
    clw_uopc_ways_t [1:0] use_cont;
  } entry_choice_t;

  function automatic entry_choice_t entry_of(
      input logic [3:0] start_position, input clw_uopc_ways_t [1:0] own,
      input clw_uopc_ways_t [1:0] cont, input clw_uopc_ways_t [1:0] window_own,
      input clw_uopc_ways_t [1:0] window_cont, input clw_uopc_end_row_t ends);
    entry_choice_t result;
    logic [3:0] position;
    logic first_copy;
    clw_uopc_ways_t copy_own;
    clw_uopc_ways_t copy_cont;
    result = '0;
    first_copy = |(window_own[FIRST] | window_cont[FIRST]);
    copy_own = first_copy ? window_own[FIRST] : window_own[SECOND];
    copy_cont = first_copy ? window_cont[FIRST] : window_cont[SECOND];
    for (int variant = 0; variant < 2; variant++) begin
      position = (variant == SKIP) ? (start_position | 4'd1) : start_position;
      for (int way = 0; way < UOPC_WAYS; way++) begin
        result.entry_way[variant][way] = copy_own[way] && ends[way].starts[position];
      end
      result.enter[variant] = (position != '0) && !(|(own[variant] | cont[variant])) &&
          (|result.entry_way[variant]);
      result.use_own[variant] = result.enter[variant] ? copy_own : own[variant];
      result.use_cont[variant] = result.enter[variant] ? copy_cont : cont[variant];
    end
    return result;
  endfunction

  // The entry line is chosen for the read row and for the held row apart,
  // and the load select comes last, because load waits on take at the end
  // of the lookup's hit rule.
  entry_choice_t load_entry;
  entry_choice_t hold_entry;

  assign load_entry = entry_of(
      look_pc[4:1], load_own, load_cont, load_window_own, load_window_cont, load_ends
  );
  assign hold_entry = entry_of(
      pc_q[4:1], hold_own, hold_cont, hold_window_own, hold_window_cont, hold_ends
  );

  // UPDATE
  logic load;
  clw_uopc_ways_t [1:0] next_own_ways;
  clw_uopc_ways_t [1:0] next_cont_ways;
  clw_uopc_ways_t [1:0] next_window_own;
  clw_uopc_ways_t [1:0] next_window_cont;
  clw_uopc_end_row_t next_ends_row;
  entry_choice_t next_entry;

  assign load = !ahead_drop && (take || !ahead_ready);
  assign next_own_ways = load ? load_own : hold_own;
  assign next_cont_ways = load ? load_cont : hold_cont;
  assign next_window_own = load ? load_window_own : hold_window_own;
  assign next_window_cont = load ? load_window_cont : hold_window_cont;
  assign next_ends_row = load ? load_ends : hold_ends;
  assign next_entry = load ? load_entry : hold_entry;

  logic [1:0] enter_q;
  clw_uopc_ways_t [1:0] entry_way_q;
  clw_uopc_ways_t [1:0] use_own_q;  // own lines, or the window copy's when entered
  clw_uopc_ways_t [1:0] use_cont_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q       <= 1'b0;
      own_q         <= '0;
      cont_q        <= '0;
      window_own_q  <= '0;
      window_cont_q <= '0;
      enter_q       <= '0;
      use_own_q     <= '0;
      use_cont_q    <= '0;
    end else if (ahead_drop) begin
      valid_q <= 1'b0;
    end else begin
      if (load) valid_q <= look_valid_block;
      own_q         <= next_own_ways;
      cont_q        <= next_cont_ways;
      window_own_q  <= next_window_own;
      window_cont_q <= next_window_cont;
      enter_q       <= next_entry.enter;
      use_own_q     <= next_entry.use_own;
      use_cont_q    <= next_entry.use_cont;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      idx_q <= look_idx;
      pc_q  <= look_pc;
      set_q <= look_set;
    end
    if (!ahead_drop) begin
      ends_q      <= next_ends_row;
      links_q     <= load ? load_links : hold_links;
      entry_way_q <= next_entry.entry_way;
    end
  end

  // DECISION VIEW
  // An eviction in the decision cycle turns the whole lookup into a miss
  // when it removes any matching line, so the report of the I-cache only
  // meets the hit at its last gate and not ahead of the prefix sums.
  assign ahead_ready = valid_q && (idx_q == ftq_fetch_idx) && (pc_q == ftq_fetch_pc);
  assign ahead_set = set_q;
  assign ahead_ends = ends_q;
  assign match_own = skip ? use_own_q[SKIP] : use_own_q[PLAIN];
  assign match_cont = skip ? use_cont_q[SKIP] : use_cont_q[PLAIN];
  assign ahead_enter = skip ? enter_q[SKIP] : enter_q[PLAIN];
  assign ahead_entry_way = skip ? entry_way_q[SKIP] : entry_way_q[PLAIN];
  assign ahead_lost = |((match_own | match_cont) & evicted);
  assign read_ways = valid_q ? (use_own_q[PLAIN] | use_own_q[SKIP] | use_cont_q[PLAIN] |
                                use_cont_q[SKIP]) : '0;

  // ENTRY INDEX
  // The entry point count and the index add run in the decision cycle, on
  // the registered row and start, beside the lookup's prefix sums. Read in
  // the load cycle they followed the FTQ start PC through the tag row read
  // and missed the clock.
  logic [3:0] entry_position;

  assign entry_position = skip ? (pc_q[4:1] | 4'd1) : pc_q[4:1];

  always_comb begin
    logic [2:0] slot;
    ahead_entry_index = '0;
    ahead_entry_slot  = '0;
    for (int way = 0; way < UOPC_WAYS; way++) begin
      slot = clw_uopc_entry_slot(ends_q[way].starts, entry_position);
      if (ahead_entry_way[way]) begin
        ahead_entry_slot  = ahead_entry_slot | slot;
        ahead_entry_index = ahead_entry_index | (ends_q[way].base + 4'(slot));
      end
    end
  end

endmodule
