// One indirect predictor table, held as two copies of two banks, with a waiting write.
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

    // PREDICTION READ OF COPY A
    input  logic                                       read_s0,
    input  logic              [ITTAGE_INDEX_WIDTH-1:0] index_s0,
    output clw_ittage_entry_t                          entry_s1,

    // PREDICTION READ OF COPY B
    input  logic                                       copy_b_read_s0,
    input  logic              [ITTAGE_INDEX_WIDTH-1:0] copy_b_index_s0,
    output clw_ittage_entry_t                          copy_b_entry_s1,

    // UPDATE WRITE
    input  logic                                       write_valid,    // a write joins the table
    input  logic              [ITTAGE_INDEX_WIDTH-1:0] write_index,
    input  clw_ittage_entry_t                          write_entry,
    output logic                                       write_waiting,
    output logic                                       write_late      // waited the limit
);

  localparam int unsigned WAIT_LIMIT = 16;
  localparam int unsigned BANKS = 2;

  typedef logic [ROW_WIDTH-1:0] row_t;

  // WAITING WRITE
  logic pending_q;
  logic [ITTAGE_INDEX_WIDTH-1:0] pending_index_q;
  clw_ittage_entry_t pending_entry_q;
  logic [4:0] wait_q;
  logic pending_bank;
  logic write_go;
  logic pending_late;

  // LAG REGISTERS OF COPY B
  logic [BANKS-1:0] lag_valid_q;
  row_t [BANKS-1:0] lag_row_q;
  clw_ittage_entry_t [BANKS-1:0] lag_entry_q;
  logic [BANKS-1:0][4:0] lag_wait_q;
  logic [BANKS-1:0] lag_go;
  logic [BANKS-1:0] lag_late;

  // A write goes to the bank of copy A that s0 leaves alone, once the lag
  // register of that bank has passed its last write on to copy B. s0 reads
  // nothing in a forced cycle.
  assign pending_bank = pending_index_q[0];
  assign write_go = pending_q && !sweep && !(read_s0 && index_s0[0] == pending_bank)
      && !lag_valid_q[pending_bank];
  assign pending_late = pending_q && (wait_q == 5'(WAIT_LIMIT));
  assign write_waiting = pending_q;
  assign write_late = pending_late || (|lag_late);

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
    end else if (pending_q && !pending_late) begin
      wait_q <= wait_q + 5'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid) begin
      pending_index_q <= write_index;
      pending_entry_q <= write_entry;
    end
  end

  // Copy B takes the write in a later cycle in which its own read leaves
  // the bank free.
  for (genvar b = 0; b < BANKS; b++) begin : g_lag
    assign lag_go[b] = lag_valid_q[b] && !sweep && !(copy_b_read_s0 && copy_b_index_s0[0] == b[0]);
    assign lag_late[b] = lag_valid_q[b] && (lag_wait_q[b] == 5'(WAIT_LIMIT));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lag_valid_q[b] <= 1'b0;
        lag_wait_q[b]  <= '0;
      end else if (write_go && pending_bank == b[0]) begin
        lag_valid_q[b] <= 1'b1;
        lag_wait_q[b]  <= '0;
      end else if (lag_go[b]) begin
        lag_valid_q[b] <= 1'b0;
        lag_wait_q[b]  <= '0;
      end else if (lag_valid_q[b] && !lag_late[b]) begin
        lag_wait_q[b] <= lag_wait_q[b] + 5'd1;
      end
    end

    always_ff @(posedge clk) begin
      if (write_go && pending_bank == b[0]) begin
        lag_row_q[b]   <= pending_index_q[ITTAGE_INDEX_WIDTH-1:1];
        lag_entry_q[b] <= pending_entry_q;
      end
    end
  end

  // BANKS OF COPY A
  logic [BANKS-1:0] bank_req;
  logic [BANKS-1:0] bank_we;
  row_t [BANKS-1:0] bank_addr;
  clw_ittage_entry_t [BANKS-1:0] bank_wdata;
  clw_ittage_entry_t [BANKS-1:0] bank_rdata;
  logic read_bank_q;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      logic read_here;
      logic write_here;
      read_here = read_s0 && index_s0[0] == b[0];
      write_here = write_go && pending_bank == b[0];
      bank_req[b] = sweep || read_here || write_here;
      bank_we[b] = sweep || write_here;
      bank_addr[b] = sweep ? sweep_row : read_here ? index_s0[ITTAGE_INDEX_WIDTH-1:1] :
          pending_index_q[ITTAGE_INDEX_WIDTH-1:1];
      bank_wdata[b] = sweep ? '0 : pending_entry_q;
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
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

  // BANKS OF COPY B
  logic [BANKS-1:0] copy_b_req;
  logic [BANKS-1:0] copy_b_we;
  row_t [BANKS-1:0] copy_b_addr;
  clw_ittage_entry_t [BANKS-1:0] copy_b_wdata;
  clw_ittage_entry_t [BANKS-1:0] copy_b_rdata;
  logic copy_b_read_bank_q;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      logic read_here;
      read_here = copy_b_read_s0 && copy_b_index_s0[0] == b[0];
      copy_b_req[b] = sweep || read_here || lag_go[b];
      copy_b_we[b] = sweep || lag_go[b];
      copy_b_addr[b] = sweep ? sweep_row : read_here ?
          copy_b_index_s0[ITTAGE_INDEX_WIDTH-1:1] : lag_row_q[b];
      copy_b_wdata[b] = sweep ? '0 : lag_entry_q[b];
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_copy_b_bank
    clw_ram_1p #(
        .DEPTH(ROWS),
        .WIDTH($bits(clw_ittage_entry_t))
    ) u_ram (
        .clk  (clk),
        .req  (copy_b_req[b]),
        .we   (copy_b_we[b]),
        .addr (copy_b_addr[b]),
        .wdata(copy_b_wdata[b]),
        .rdata(copy_b_rdata[b])
    );
  end

  always_ff @(posedge clk) begin
    if (copy_b_read_s0) copy_b_read_bank_q <= copy_b_index_s0[0];
  end

  assign copy_b_entry_s1 = copy_b_rdata[copy_b_read_bank_q];

endmodule
