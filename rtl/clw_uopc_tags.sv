// Tag, valid, link and replacement state of the micro-op cache lines, in banks of sets.
module clw_uopc_tags
  import clw_pkg::*;
  import clw_uopc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic invalidate_all,
    input clw_uopc_icache_t icache,

    // LOOKUP
    input clw_uopc_set_t look_set,
    output clw_uopc_tag_row_t look_row,
    output clw_uopc_ways_t look_valid,
    output clw_uopc_link_row_t look_links,

    // HIT
    input logic hit_take,
    input clw_uopc_set_t hit_set,
    input clw_uopc_ways_t hit_ways,

    // ROW READ FOR THE LINE QUEUE
    input clw_uopc_set_t read_set,
    output clw_uopc_tag_row_t read_row,
    output clw_uopc_ways_t read_valid,
    output clw_uopc_link_row_t read_links,
    output clw_uopc_rrpv_row_t read_rrpv,
    output logic read_bypass_odd,

    // LINE WRITE
    input clw_uopc_set_t write_set,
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
    output clw_uopc_ways_t valid_q[UOPC_SETS],
    output clw_uopc_ways_t valid_d[UOPC_SETS]
);

  // BANKS
  clw_uopc_bank_t look_bank;
  clw_uopc_bank_t hit_bank;
  clw_uopc_bank_t read_bank;
  clw_uopc_bank_t write_bank;
  clw_uopc_tag_row_t [UOPC_TAG_BANKS-1:0] bank_look_row;
  clw_uopc_ways_t [UOPC_TAG_BANKS-1:0] bank_look_valid;
  clw_uopc_link_row_t [UOPC_TAG_BANKS-1:0] bank_look_links;
  clw_uopc_tag_row_t [UOPC_TAG_BANKS-1:0] bank_read_row;
  clw_uopc_ways_t [UOPC_TAG_BANKS-1:0] bank_read_valid;
  clw_uopc_link_row_t [UOPC_TAG_BANKS-1:0] bank_read_links;
  clw_uopc_rrpv_row_t [UOPC_TAG_BANKS-1:0] bank_read_rrpv;
  logic [UOPC_TAG_BANKS-1:0] bank_read_bypass_odd;

  assign look_bank  = look_set[UOPC_SET_WIDTH-1-:UOPC_BANK_WIDTH];
  assign hit_bank   = hit_set[UOPC_SET_WIDTH-1-:UOPC_BANK_WIDTH];
  assign read_bank  = read_set[UOPC_SET_WIDTH-1-:UOPC_BANK_WIDTH];
  assign write_bank = write_set[UOPC_SET_WIDTH-1-:UOPC_BANK_WIDTH];

  for (genvar bank = 0; bank < UOPC_TAG_BANKS; bank++) begin : g_bank
    clw_uopc_tag_bank u_bank (
        .clk             (clk),
        .rst_n           (rst_n),
        .invalidate_all  (invalidate_all),
        .icache          (icache),
        .bank            (clw_uopc_bank_t'(bank)),
        .look_set        (clw_uopc_index_t'(look_set)),
        .look_row        (bank_look_row[bank]),
        .look_valid      (bank_look_valid[bank]),
        .look_links      (bank_look_links[bank]),
        .hit_take        (hit_take && (hit_bank == clw_uopc_bank_t'(bank))),
        .hit_set         (clw_uopc_index_t'(hit_set)),
        .hit_ways        (hit_ways),
        .read_set        (clw_uopc_index_t'(read_set)),
        .read_row        (bank_read_row[bank]),
        .read_valid      (bank_read_valid[bank]),
        .read_links      (bank_read_links[bank]),
        .read_rrpv       (bank_read_rrpv[bank]),
        .read_bypass_odd (bank_read_bypass_odd[bank]),
        .write_set       (clw_uopc_index_t'(write_set)),
        .write_valid     (write_valid && (write_bank == clw_uopc_bank_t'(bank))),
        .write_live      (write_live),
        .write_victim    (write_victim),
        .write_tag       (write_tag),
        .write_links     (write_links),
        .write_clear_own (write_clear_own),
        .write_clear_cont(write_clear_cont),
        .write_reveal    (write_reveal),
        .write_bypass    (write_bypass && (write_bank == clw_uopc_bank_t'(bank))),
        .valid_q         (valid_q[bank*UOPC_BANK_SETS+:UOPC_BANK_SETS]),
        .valid_d         (valid_d[bank*UOPC_BANK_SETS+:UOPC_BANK_SETS])
    );
  end

  // READ PORTS
  assign look_row = bank_look_row[look_bank];
  assign look_valid = bank_look_valid[look_bank];
  assign look_links = bank_look_links[look_bank];
  assign read_row = bank_read_row[read_bank];
  assign read_valid = bank_read_valid[read_bank];
  assign read_links = bank_read_links[read_bank];
  assign read_rrpv = bank_read_rrpv[read_bank];
  assign read_bypass_odd = bank_read_bypass_odd[read_bank];

endmodule
