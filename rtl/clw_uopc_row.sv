// Registered tag row of the micro-op cache set that the line queue decides on next.
module clw_uopc_row
  import clw_pkg::*;
  import clw_uopc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic invalidate_all,
    input clw_uopc_icache_t icache,

    // ROW READ
    input logic read_enable,  // the queue holds a head block
    input clw_uopc_set_t read_set,
    input clw_uopc_tag_row_t read_row,
    input clw_uopc_ways_t read_valid,
    input clw_uopc_link_row_t read_links,
    input clw_uopc_rrpv_row_t read_rrpv,
    input logic read_bypass_odd,

    // LINE WRITE IN FLIGHT
    input logic write_valid,
    input logic write_bypass,
    input logic write_live,  // the written line stays valid
    input clw_uopc_set_t write_set,
    input clw_uopc_way_t write_victim,
    input clw_uopc_tag_t write_tag,
    input clw_uopc_links_t write_links,  // moved by the buffer write of this cycle
    input clw_uopc_links_t write_held_links,  // as held in this cycle
    input clw_uopc_ways_t write_clear_own,
    input clw_uopc_ways_t write_clear_cont,
    input clw_uopc_ways_t write_reveal,

    // HIT
    input logic hit_take,
    input clw_uopc_set_t hit_set,
    input clw_uopc_ways_t hit_ways,

    // ROW FOR THE DECISION
    output logic row_loaded,
    output clw_uopc_set_t row_set,
    output clw_uopc_tag_row_t row_tags,
    output clw_uopc_ways_t row_valid,
    output clw_uopc_link_row_t row_links,
    output clw_uopc_rrpv_row_t row_rrpv,

    // Checker view, the row before the line write in flight
    output clw_uopc_tag_row_t held_tags,
    output clw_uopc_ways_t held_valid,
    output clw_uopc_link_row_t held_links,
    output clw_uopc_rrpv_row_t held_rrpv,
    output logic held_bypass_odd
);

  typedef struct packed {
    clw_uopc_tag_row_t tags;
    clw_uopc_ways_t valid;
    clw_uopc_link_row_t links;
    clw_uopc_rrpv_row_t rrpv;
    logic bypass_odd;
  } row_t;

  // LINE WRITE AT THE EDGE
  // The same update as the tag bank makes for a line write or a bypass of
  // the set, so a row corrected by it equals the row read after the edge.
  function automatic row_t written(input row_t row, input clw_uopc_set_t set,
                                   input clw_uopc_links_t links, input logic live);
    row_t result;
    clw_uopc_ways_t victim_way;
    result = row;
    victim_way = clw_uopc_ways_t'(1) << write_victim;
    if (write_valid && (write_set == set)) begin
      for (int way = 0; way < UOPC_WAYS; way++) begin
        if (write_clear_cont[way]) result.tags[way].cont = 1'b0;
        if (write_reveal[way]) result.tags[way].hidden = 1'b0;
      end
      result.tags[write_victim] = write_tag;
      result.valid = (result.valid & ~write_clear_own & ~victim_way) | (live ? victim_way : '0);
      result.links[write_victim] = links;
      result.rrpv[write_victim] = 2'd1;
    end
    if (write_bypass && (write_set == set)) begin
      result.bypass_odd = !row.bypass_odd;
      if (row.bypass_odd) begin
        for (int way = 0; way < UOPC_WAYS; way++) begin
          if (row.rrpv[way] != 2'd3) result.rrpv[way] = row.rrpv[way] + 2'd1;
        end
      end
    end
    return result;
  endfunction

  // READ CORRECTION
  // The row is registered as the set will be after this edge: evictions,
  // buffer writes, the line write and an invalidating flush of this cycle
  // are applied. A hit of this cycle is registered on its own, because its
  // decision is the lookup's longest path.
  row_t read_now;
  row_t read_next;

  always_comb begin
    read_now.tags = read_row;
    read_now.valid = read_valid;
    read_now.rrpv = read_rrpv;
    read_now.bypass_odd = read_bypass_odd;
    for (int way = 0; way < UOPC_WAYS; way++) begin
      read_now.links[way] = clw_uopc_resolve_links(read_links[way], icache);
      if (clw_uopc_line_evicted(read_row[way], read_links[way], read_set, icache)) begin
        read_now.valid[way] = 1'b0;
      end
    end
    read_next = written(read_now, read_set, write_links, write_live);
    if (invalidate_all) read_next.valid = '0;
  end

  row_t row_q;
  clw_uopc_set_t set_q;
  logic loaded_q;
  logic hit_take_q;
  clw_uopc_set_t hit_set_q;
  clw_uopc_ways_t hit_ways_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q   <= 1'b0;
      hit_take_q <= 1'b0;
    end else begin
      loaded_q   <= read_enable;
      hit_take_q <= hit_take;
    end
  end

  always_ff @(posedge clk) begin
    row_q <= read_next;
    set_q <= read_set;
    if (hit_take) begin
      hit_set_q  <= hit_set;
      hit_ways_q <= hit_ways;
    end
  end

  // ROW OF THE DECISION CYCLE
  // The hit of the cycle before sets its ways to 0 after any ageing of that
  // edge, and the line write in flight lands at the coming edge. The line
  // is taken as valid, because the decision waits out any eviction of its
  // set or of the set after it, and a flush empties the queue.
  row_t hit_row;
  // The bypass bit after the write in flight is not read.
  /* verilator lint_off UNUSEDSIGNAL */
  row_t decide_row;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    hit_row = row_q;
    if (hit_take_q && (hit_set_q == set_q)) begin
      for (int way = 0; way < UOPC_WAYS; way++) begin
        if (hit_ways_q[way]) hit_row.rrpv[way] = 2'd0;
      end
    end
    decide_row = written(hit_row, set_q, write_held_links, 1'b1);
  end

  assign row_loaded = loaded_q;
  assign row_set = set_q;
  assign row_tags = decide_row.tags;
  assign row_valid = decide_row.valid;
  assign row_links = decide_row.links;
  assign row_rrpv = decide_row.rrpv;
  assign held_tags = hit_row.tags;
  assign held_valid = hit_row.valid;
  assign held_links = hit_row.links;
  assign held_rrpv = hit_row.rrpv;
  assign held_bypass_odd = hit_row.bypass_odd;

endmodule
