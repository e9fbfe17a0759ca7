// One tagged table of 2,048 entries in two banks, with its s1 tag compare.
module clw_tage_table
  import clw_pkg::*;
#(
    parameter  int unsigned ROWS       = 512,
    localparam int unsigned ROW_WIDTH  = $clog2(ROWS),
    localparam int unsigned ENTRY_BITS = $bits(clw_tage_entry_t)
) (
    input logic clk,

    // PREDICTION READ
    input logic                 tage_table_read_s0,
    input logic [ROW_WIDTH-1:0] tage_table_row_s0,

    // UPDATE ENGINE, ONLY IN CYCLES WITHOUT A PREDICTION READ
    input  logic                                   update_table_req,
    input  logic [BTB_SLOTS-1:0]                   update_table_we,     // by bank
    input  logic [ROW_WIDTH-1:0]                   update_table_row,
    input  logic [BTB_SLOTS-1:0][2*ENTRY_BITS-1:0] update_table_wdata,
    output logic [BTB_SLOTS-1:0][2*ENTRY_BITS-1:0] table_update_rdata,

    // ROW CACHE OF THE UPDATE ENGINE, NEWER THAN THE BANKS
    input logic                                   update_table_cache_valid,
    input logic [ROW_WIDTH-1:0]                   update_table_cache_row,
    input logic [BTB_SLOTS-1:0][2*ENTRY_BITS-1:0] update_table_cache_data,

    // S1 TAG COMPARE
    input  logic                                     update_table_halve_s1,
    input  logic            [  TAGE_INDEX_WIDTH-1:0] tage_table_index_s1,
    input  logic            [TAGE_TAG_MAX_WIDTH-1:0] tage_table_tag_s1,
    output logic            [         BTB_SLOTS-1:0] table_tage_hit_s1,
    output clw_tage_entry_t [         BTB_SLOTS-1:0] table_tage_entry_s1
);

  logic [BTB_SLOTS-1:0][1:0][ENTRY_BITS-1:0] bank_rdata;

  // BANKS
  for (genvar b = 0; b < BTB_SLOTS; b++) begin : g_bank
    logic ram_req;
    logic ram_we;
    logic [ROW_WIDTH-1:0] ram_addr;

    assign ram_req  = tage_table_read_s0 || update_table_req;
    assign ram_we   = !tage_table_read_s0 && update_table_we[b];
    assign ram_addr = tage_table_read_s0 ? tage_table_row_s0 : update_table_row;

    clw_ram_1p #(
        .DEPTH(ROWS),
        .WIDTH(2 * ENTRY_BITS)
    ) u_ram (
        .clk  (clk),
        .req  (ram_req),
        .we   (ram_we),
        .addr (ram_addr),
        .wdata(update_table_wdata[b]),
        .rdata(bank_rdata[b])
    );

    assign table_update_rdata[b] = bank_rdata[b];
  end

  // S1 ENTRY OF EACH SLOT
  // Slot s sits in bank H[0] ^ s, column H[1]. A row the update engine holds
  // is taken from its cache, because the bank copy may be older.
  logic use_cache;
  logic [BTB_SLOTS-1:0][1:0][ENTRY_BITS-1:0] row_s1;

  assign use_cache = update_table_cache_valid &&
      (update_table_cache_row == tage_table_index_s1[TAGE_INDEX_WIDTH-1:2]);
  assign row_s1 = use_cache ? update_table_cache_data : bank_rdata;

  // A bank row that the useful reset has not reached yet is halved on the way.
  for (genvar s = 0; s < BTB_SLOTS; s++) begin : g_slot
    logic bank;
    clw_tage_entry_t entry;

    assign bank  = tage_table_index_s1[0] ^ 1'(s);
    assign entry = row_s1[bank][tage_table_index_s1[1]];

    always_comb begin
      table_tage_entry_s1[s] = entry;
      if (update_table_halve_s1 && !use_cache) begin
        table_tage_entry_s1[s].useful = entry.useful >> 1;
      end
    end

    assign table_tage_hit_s1[s] = entry.tag == tage_table_tag_s1;
  end

endmodule
