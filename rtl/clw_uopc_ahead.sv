// Look-ahead stage of the micro-op cache: tag row read and way matches of the next lookup.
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
    input clw_uopc_ways_t write_clear_own,
    input clw_uopc_ways_t write_clear_cont,

    // DECISION
    input logic take,  // the head block leaves the FTQ this cycle
    input logic skip,  // the head block begins with a skip
    output logic ahead_ready,  // the registered matches belong to the head block
    output clw_uopc_set_t ahead_set,
    output clw_uopc_ways_t match_own,
    output clw_uopc_ways_t match_cont,
    output logic ahead_lost,  // an eviction this cycle removes a matching line
    output clw_uopc_end_row_t ahead_ends,
    output clw_uopc_ways_t read_ways  // ways the data macros read this cycle
);

  localparam int unsigned PLAIN = 0;
  localparam int unsigned SKIP = 1;

  // REGISTERED MATCHES
  logic valid_q;
  clw_ftq_idx_t idx_q;
  clw_pc_t pc_q;
  clw_uopc_set_t set_q;
  clw_uopc_ways_t [1:0] own_q;  // by key, without and with the skip
  clw_uopc_ways_t [1:0] cont_q;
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

  assign look_next = valid_q && (idx_q == ftq_fetch_idx);
  assign look_pc = look_next ? ftq_fetch_next_pc : ftq_fetch_pc;
  assign look_valid_block = look_next ? ftq_fetch_next_valid : ftq_fetch_alloc;
  assign look_idx = !look_next ? ftq_fetch_idx :
      (ftq_fetch_idx == clw_ftq_idx_t'(FTQ_ENTRIES - 1)) ? '0 : ftq_fetch_idx + 1'b1;
  assign look_set = look_pc[11:6];
  assign look_key[PLAIN] = clw_uopc_key_of(look_pc);
  assign look_key[SKIP] = clw_uopc_key_of(look_pc | XLEN'(2));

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

  // LINES REMOVED THIS CYCLE
  // A line written, cleared or evicted at this clock edge leaves the
  // registered matches. A removed line can only turn a hit into a miss,
  // because a line that stays complete keeps every line below it.
  function automatic clw_uopc_ways_t written_own(input clw_uopc_set_t set);
    if (!write_valid || (write_set != set)) return '0;
    return write_clear_own | (clw_uopc_ways_t'(1) << write_victim);
  endfunction

  function automatic clw_uopc_ways_t written_cont(input clw_uopc_set_t set);
    if (!write_valid || (write_set != set)) return '0;
    return write_clear_own | write_clear_cont | (clw_uopc_ways_t'(1) << write_victim);
  endfunction

  clw_uopc_ways_t evicted;

  always_comb begin
    for (int way = 0; way < UOPC_WAYS; way++) begin
      evicted[way] = clw_uopc_links_evicted(links_q[way], set_q, icache);
    end
  end

  // DECISION VIEW
  // An eviction in the decision cycle turns the whole lookup into a miss
  // when it removes any matching line, so the report of the I-cache only
  // meets the hit at its last gate and not ahead of the prefix sums.
  assign ahead_ready = valid_q && (idx_q == ftq_fetch_idx) && (pc_q == ftq_fetch_pc);
  assign ahead_set   = set_q;
  assign ahead_ends  = ends_q;
  assign match_own   = skip ? own_q[SKIP] : own_q[PLAIN];
  assign match_cont  = skip ? cont_q[SKIP] : cont_q[PLAIN];
  assign ahead_lost  = |((match_own | match_cont) & evicted);
  assign read_ways   = valid_q ? (own_q[PLAIN] | own_q[SKIP] | cont_q[PLAIN] | cont_q[SKIP]) : '0;

  // UPDATE
  logic load;
  logic hold;

  assign load = !ahead_drop && (take || !ahead_ready);
  assign hold = !ahead_drop && !load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      own_q   <= '0;
      cont_q  <= '0;
    end else if (ahead_drop) begin
      valid_q <= 1'b0;
    end else if (load) begin
      valid_q <= look_valid_block;
      for (int variant = 0; variant < 2; variant++) begin
        own_q[variant]  <= look_own[variant] & ~written_own(look_set);
        cont_q[variant] <= look_cont[variant] & ~written_cont(look_set);
      end
    end else begin
      for (int variant = 0; variant < 2; variant++) begin
        own_q[variant]  <= own_q[variant] & ~written_own(set_q) & ~evicted;
        cont_q[variant] <= cont_q[variant] & ~written_cont(set_q) & ~evicted;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      idx_q  <= look_idx;
      pc_q   <= look_pc;
      set_q  <= look_set;
      ends_q <= clw_uopc_ends_of(look_row);
      for (int way = 0; way < UOPC_WAYS; way++) begin
        links_q[way] <= clw_uopc_resolve_links(look_links[way], icache);
        links_q[way].next_valid <= look_links[way].next_valid && clw_uopc_spills(look_row[way]);
      end
    end else if (hold && icache.write_valid) begin
      for (int way = 0; way < UOPC_WAYS; way++) begin
        links_q[way] <= clw_uopc_resolve_links(links_q[way], icache);
      end
    end
  end

endmodule
