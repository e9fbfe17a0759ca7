// FTQ entry RAM split into two banks by entry parity, with a write and a read port a bank.
module clw_ftq_bank_ram
  import clw_pkg::*;
#(
    parameter int unsigned ENTRIES = FTQ_ENTRIES,  // even
    parameter int unsigned WIDTH   = 64
) (
    input logic clk,

    // Each port reaches the bank of its index parity
    input logic         [BLOCKS_PER_CYCLE-1:0]            wr_en,
    input clw_ftq_idx_t [BLOCKS_PER_CYCLE-1:0]            wr_idx,
    input logic         [BLOCKS_PER_CYCLE-1:0][WIDTH-1:0] wr_data,

    // Data of a read shows in the next cycle on the port that asked for it
    input  logic         [BLOCKS_PER_CYCLE-1:0]            rd_en,
    input  clw_ftq_idx_t [BLOCKS_PER_CYCLE-1:0]            rd_idx,
    output logic         [BLOCKS_PER_CYCLE-1:0][WIDTH-1:0] rd_data
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned BANK_DEPTH = ENTRIES / BANKS;
  localparam int unsigned ROW_WIDTH = $clog2(BANK_DEPTH);

  if (ENTRIES % BANKS != 0) begin : g_bad_entries
    $error("clw_ftq_bank_ram needs an even entry count");
  end

  // PORT TO BANK
  // Two ports of one parity are never legal, and the checker asserts it.
  // Port 0 wins should they meet.
  logic [BANKS-1:0] bank_wr_en;
  logic [BANKS-1:0][ROW_WIDTH-1:0] bank_wr_row;
  logic [BANKS-1:0][WIDTH-1:0] bank_wr_data;
  logic [BANKS-1:0] bank_rd_en;
  logic [BANKS-1:0][ROW_WIDTH-1:0] bank_rd_row;
  logic [BANKS-1:0][WIDTH-1:0] bank_rd_data;
  logic [BLOCKS_PER_CYCLE-1:0] port_bank_q;  // bank that serves each read port

  always_comb begin
    bank_wr_en   = '0;
    bank_wr_row  = '0;
    bank_wr_data = '0;
    bank_rd_en   = '0;
    bank_rd_row  = '0;
    for (int p = BLOCKS_PER_CYCLE - 1; p >= 0; p--) begin
      if (wr_en[p]) begin
        bank_wr_en[wr_idx[p][0]]   = 1'b1;
        bank_wr_row[wr_idx[p][0]]  = wr_idx[p][ROW_WIDTH:1];
        bank_wr_data[wr_idx[p][0]] = wr_data[p];
      end
      if (rd_en[p]) begin
        bank_rd_en[rd_idx[p][0]]  = 1'b1;
        bank_rd_row[rd_idx[p][0]] = rd_idx[p][ROW_WIDTH:1];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < BLOCKS_PER_CYCLE; p++) begin
      if (rd_en[p]) port_bank_q[p] <= rd_idx[p][0];
    end
  end

  always_comb begin
    for (int p = 0; p < BLOCKS_PER_CYCLE; p++) rd_data[p] = bank_rd_data[port_bank_q[p]];
  end

  // BANKS
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    clw_ram_1r1w #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk    (clk),
        .rd_en  (bank_rd_en[bank]),
        .rd_addr(bank_rd_row[bank]),
        .rd_data(bank_rd_data[bank]),
        .wr_en  (bank_wr_en[bank]),
        .wr_addr(bank_wr_row[bank]),
        .wr_data(bank_wr_data[bank])
    );
  end

endmodule
