// One indirect predictor table in two banks with a waiting write.
module clw_ittage_table
  import clw_pkg::*;
#(
    localparam int unsigned ROWS = (1 << ITTAGE_INDEX_WIDTH) / 2,
    localparam int unsigned ROW_WIDTH = ITTAGE_INDEX_WIDTH - 1
) (
    input logic clk,
    input logic rst_n,

    // INIT SWEEP
    input logic                 sweep,
    input logic [ROW_WIDTH-1:0] sweep_row,

    // PREDICTION READ
    input  logic                                       read_s0,
    input  logic              [ITTAGE_INDEX_WIDTH-1:0] index_s0,
    output clw_ittage_entry_t                          entry_s1,

    // UPDATE WRITE
    input  logic                                       write_valid,    // a write joins the table
    input  logic              [ITTAGE_INDEX_WIDTH-1:0] write_index,
    input  clw_ittage_entry_t                          write_entry,
    output logic                                       write_waiting,
    output logic                                       write_late      // waited the limit
);

  localparam int unsigned WAIT_LIMIT = 16;

  typedef logic [ROW_WIDTH-1:0] row_t;

  // WAITING WRITE
  logic pending_q;
  logic [ITTAGE_INDEX_WIDTH-1:0] pending_index_q;
  clw_ittage_entry_t pending_entry_q;
  logic [4:0] wait_q;
  logic write_go;

  // A write goes to the bank that s0 leaves alone. s0 reads nothing in a
  // forced cycle.
  assign write_go = pending_q && !sweep && !(read_s0 && index_s0[0] == pending_index_q[0]);
  assign write_waiting = pending_q;
  assign write_late = pending_q && (wait_q == 5'(WAIT_LIMIT));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      wait_q <= '0;
    end else if (write_valid) begin
      pending_q <= 1'b1;
      wait_q <= '0;
    end else if (write_go) begin
      pending_q <= 1'b0;
      wait_q <= '0;
    end else if (pending_q && !write_late) begin
      wait_q <= wait_q + 5'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid) begin
      pending_index_q <= write_index;
      pending_entry_q <= write_entry;
    end
  end

  // BANKS
  logic [1:0] bank_req;
  logic [1:0] bank_we;
  row_t [1:0] bank_addr;
  clw_ittage_entry_t [1:0] bank_wdata;
  clw_ittage_entry_t [1:0] bank_rdata;
  logic read_bank_q;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      logic read_here;
      logic write_here;
      read_here = read_s0 && index_s0[0] == b[0];
      write_here = write_go && pending_index_q[0] == b[0];
      bank_req[b] = sweep || read_here || write_here;
      bank_we[b] = sweep || write_here;
      bank_addr[b] = sweep ? sweep_row : read_here ? index_s0[ITTAGE_INDEX_WIDTH-1:1] :
          pending_index_q[ITTAGE_INDEX_WIDTH-1:1];
      bank_wdata[b] = sweep ? '0 : pending_entry_q;
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    clw_ram_1p #(
        .DEPTH(ROWS),
        .WIDTH($bits(clw_ittage_entry_t))
    ) u_ram (
        .clk  (clk),
        .req  (bank_req[b]),
        .we   (bank_we[b]),
        .addr (bank_addr[b]),
        .wdata(bank_wdata[b]),
        .rdata(bank_rdata[b])
    );
  end

  always_ff @(posedge clk) begin
    if (read_s0) read_bank_q <= index_s0[0];
  end

  assign entry_s1 = bank_rdata[read_bank_q];

endmodule
