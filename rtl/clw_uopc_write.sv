// Line write stage of the micro-op cache and the data macros of its ways.
module clw_uopc_write
  import clw_pkg::*;
  import clw_uopc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic invalidate_all,
    input clw_uopc_icache_t icache,

    // DECISION
    input logic decide_valid,
    input logic decide_bypass,
    input clw_uopc_set_t decide_set,
    input clw_uopc_way_t decide_victim,
    input clw_uopc_tag_t decide_tag,
    input clw_uopc_links_t decide_links,
    input clw_uopc_ways_t decide_clear_own,
    input clw_uopc_ways_t decide_clear_cont,
    input clw_uopc_ways_t decide_reveal,
    input clw_uopc_line_t decide_line,

    // LINE WRITE
    output logic write_valid,
    output logic write_bypass,
    output logic write_live,  // the written line is valid after the edge
    output clw_uopc_set_t write_set,
    output clw_uopc_way_t write_victim,
    output clw_uopc_tag_t write_tag,
    output clw_uopc_links_t write_links,  // moved by the buffer write of this cycle
    output clw_uopc_links_t write_held_links,
    output clw_uopc_ways_t write_clear_own,
    output clw_uopc_ways_t write_clear_cont,
    output clw_uopc_ways_t write_reveal,

    // DATA READ
    input logic read_next,  // the look-ahead may hold a block in the next cycle
    input clw_uopc_set_t read_next_set,
    output clw_uopc_line_t [UOPC_WAYS-1:0] ram_rdata,

    // Checker view
    output clw_uopc_ways_t ram_read,
    output clw_uopc_set_t  ram_read_set[UOPC_WAYS]
);

  // STAGE REGISTERS
  logic valid_q;
  logic bypass_q;
  clw_uopc_set_t set_q;
  clw_uopc_way_t victim_q;
  clw_uopc_tag_t tag_q;
  clw_uopc_links_t links_q;
  clw_uopc_ways_t clear_own_q;
  clw_uopc_ways_t clear_cont_q;
  clw_uopc_ways_t reveal_q;
  clw_uopc_line_t line_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q  <= 1'b0;
      bypass_q <= 1'b0;
    end else begin
      valid_q  <= decide_valid;
      bypass_q <= decide_bypass;
    end
  end

  always_ff @(posedge clk) begin
    if (decide_valid || decide_bypass) begin
      set_q <= decide_set;
      tag_q <= decide_tag;
    end
    if (decide_valid) begin
      victim_q <= decide_victim;
      links_q <= decide_links;
      clear_own_q <= decide_clear_own;
      clear_cont_q <= decide_clear_cont;
      reveal_q <= decide_reveal;
      line_q <= decide_line;
    end
  end

  // An eviction in the decision cycle already stopped the line, so only the
  // report of this cycle can take it. Its macro is written anyway, which
  // removes the victim's old line, so the way is left invalid.
  assign write_valid = valid_q;
  assign write_bypass = bypass_q;
  assign write_live = !invalidate_all && !clw_uopc_line_evicted(tag_q, links_q, set_q, icache);
  assign write_set = set_q;
  assign write_victim = victim_q;
  assign write_tag = tag_q;
  assign write_links = clw_uopc_resolve_links(links_q, icache);
  assign write_held_links = links_q;
  assign write_clear_own = clear_own_q;
  assign write_clear_cont = clear_cont_q;
  assign write_reveal = reveal_q;

  // DATA MACROS
  // Each way is built from groups of 64 x 28 macros, and every group has its
  // own enable, write enable and address flops, loaded a cycle ahead, so no
  // gate drives more than a few macro pins. The keep attribute stops
  // synthesis from merging the copies.
  localparam int unsigned LINE_BITS = $bits(clw_uopc_line_t);
  localparam int unsigned GROUP_BITS = 4 * 28;
  localparam int unsigned GROUPS = LINE_BITS / GROUP_BITS;
  localparam int unsigned LAST_BITS = LINE_BITS - (GROUPS - 1) * GROUP_BITS;

  logic [LINE_BITS-1:0] line_bits;
  clw_uopc_ways_t write_next;

  assign line_bits = line_q;

  always_comb begin
    for (int way = 0; way < UOPC_WAYS; way++) begin
      write_next[way] = decide_valid && (decide_victim == clw_uopc_way_t'(way));
    end
  end

  for (genvar way = 0; way < UOPC_WAYS; way++) begin : g_way
    logic [LINE_BITS-1:0] rdata;

    for (genvar group = 0; group < GROUPS; group++) begin : g_group
      localparam int unsigned LOW = group * GROUP_BITS;
      localparam int unsigned BITS = (group == GROUPS - 1) ? LAST_BITS : GROUP_BITS;

      (* keep *) logic req_q;
      (* keep *) logic we_q;
      (* keep *) clw_uopc_set_t addr_q;

      (* keep *)
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          req_q <= 1'b0;
          we_q  <= 1'b0;
        end else begin
          req_q <= write_next[way] || read_next;
          we_q  <= write_next[way];
        end
      end

      (* keep *)
      always_ff @(posedge clk) begin
        addr_q <= write_next[way] ? decide_set : read_next_set;
      end

      clw_ram_1p #(
          .DEPTH(UOPC_SETS),
          .WIDTH(BITS)
      ) u_data (
          .clk  (clk),
          .req  (req_q),
          .we   (we_q),
          .addr (addr_q),
          .wdata(line_bits[LOW+:BITS]),
          .rdata(rdata[LOW+:BITS])
      );

      if (group == 0) begin : g_view
        assign ram_read[way] = req_q && !we_q;
        assign ram_read_set[way] = addr_q;
      end
    end

    assign ram_rdata[way] = rdata;
  end

endmodule
