// One bank of sets of the micro-op cache tag store.
module clw_uopc_tag_bank
  import clw_pkg::*;
  import clw_uopc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic invalidate_all,
    input clw_uopc_icache_t icache,
    input clw_uopc_bank_t bank,  // bank number, the upper bits of its sets

    // LOOKUP
    input clw_uopc_index_t look_set,
    output clw_uopc_tag_row_t look_row,
    output clw_uopc_ways_t look_valid,
    output clw_uopc_link_row_t look_links,

    // HIT
    input logic hit_take,
    input clw_uopc_index_t hit_set,
    input clw_uopc_ways_t hit_ways,

    // ROW READ FOR THE LINE QUEUE
    input clw_uopc_index_t read_set,
    output clw_uopc_tag_row_t read_row,
    output clw_uopc_ways_t read_valid,
    output clw_uopc_link_row_t read_links,
    output clw_uopc_rrpv_row_t read_rrpv,
    output logic read_bypass_odd,

    // LINE WRITE
    input clw_uopc_index_t write_set,
    input logic write_valid,
    input logic write_live,
    input clw_uopc_way_t write_victim,
    input clw_uopc_tag_t write_tag,
    input clw_uopc_links_t write_links,
    input clw_uopc_ways_t write_clear_own,
    input clw_uopc_ways_t write_clear_cont,
    input clw_uopc_ways_t write_reveal,
    input logic write_bypass,

    // Observer view
    output clw_uopc_ways_t valid_q[UOPC_BANK_SETS],
    output clw_uopc_ways_t valid_d[UOPC_BANK_SETS]
);

  localparam int unsigned SETS = UOPC_BANK_SETS;

  // STATE
  // The tags are one register per set, read through muxes, because a lookup
  // reads all eight ways of a set in the cycle a fill may clear them. An
  // unpacked array here is inferred as a memory and fails the flow's check.
  clw_uopc_tag_row_t [SETS-1:0] tag_q;
  clw_uopc_link_row_t [SETS-1:0] link_q;  // packed, as an unpacked array is inferred as a memory
  clw_uopc_rrpv_row_t rrpv_q[SETS];
  logic bypass_odd_q[SETS];  // every second bypass ages the set

  // READ PORTS
  assign look_row = tag_q[look_set];
  assign look_valid = valid_q[look_set];
  assign look_links = link_q[look_set];
  assign read_row = tag_q[read_set];
  assign read_valid = valid_q[read_set];
  assign read_links = link_q[read_set];
  assign read_rrpv = rrpv_q[read_set];
  assign read_bypass_odd = bypass_odd_q[read_set];

  // VALID UPDATE
  always_comb begin
    valid_d = valid_q;
    if (icache.evict_valid) begin
      for (int set = 0; set < SETS; set++) begin
        for (int way = 0; way < UOPC_WAYS; way++) begin
          if (clw_uopc_line_evicted(
                  tag_q[set][way], link_q[set][way], {bank, clw_uopc_index_t'(set)}, icache
              )) begin
            valid_d[set][way] = 1'b0;
          end
        end
      end
    end
    if (write_valid) begin
      valid_d[write_set] = valid_d[write_set] & ~write_clear_own &
          ~(clw_uopc_ways_t'(1) << write_victim);
      valid_d[write_set][write_victim] = write_live;
    end
  end

  // LINKS
  always_ff @(posedge clk) begin
    if (icache.write_valid) begin
      for (int set = 0; set < SETS; set++) begin
        for (int way = 0; way < UOPC_WAYS; way++) begin
          link_q[set][way] <= clw_uopc_resolve_links(link_q[set][way], icache);
        end
      end
    end
    if (write_valid) link_q[write_set][write_victim] <= write_links;
  end

  // TAGS
  clw_uopc_tag_row_t tag_d;

  always_comb begin
    tag_d = tag_q[write_set];
    for (int way = 0; way < UOPC_WAYS; way++) begin
      if (write_clear_cont[way]) tag_d[way].cont = 1'b0;
      if (write_reveal[way]) tag_d[way].hidden = 1'b0;
    end
    tag_d[write_victim] = write_tag;
  end

  for (genvar set = 0; set < SETS; set++) begin : g_tag_set
    logic row_enable;
    clw_uopc_tag_row_t row_q;

    assign row_enable = write_valid && (write_set == clw_uopc_index_t'(set));
    assign tag_q[set] = row_q;

    always_ff @(posedge clk) begin
      if (row_enable) row_q <= tag_d;
    end
  end

  // VALID AND REPLACEMENT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int set = 0; set < SETS; set++) begin
        valid_q[set] <= '0;
        rrpv_q[set] <= '0;
        bypass_odd_q[set] <= 1'b0;
      end
    end else begin
      if (write_valid) begin
        rrpv_q[write_set][write_victim] <= 2'd1;
      end
      if (write_bypass) begin
        bypass_odd_q[write_set] <= !bypass_odd_q[write_set];
        if (bypass_odd_q[write_set]) begin
          for (int way = 0; way < UOPC_WAYS; way++) begin
            if (rrpv_q[write_set][way] != 2'd3)
              rrpv_q[write_set][way] <= rrpv_q[write_set][way] + 1'b1;
          end
        end
      end
      if (hit_take) begin
        for (int way = 0; way < UOPC_WAYS; way++) begin
          if (hit_ways[way]) rrpv_q[hit_set][way] <= 2'd0;
        end
      end

      for (int set = 0; set < SETS; set++) begin
        valid_q[set] <= invalidate_all ? '0 : valid_d[set];
      end
    end
  end

endmodule
