// Micro-op queue between the decode paths and the rename lanes.
module clw_uopq
  import clw_pkg::*;
#(
    parameter int unsigned ENTRIES = UOPQ_ENTRIES,
    parameter int unsigned LANES   = RENAME_LANES
) (
    input logic clk,
    input logic rst_n,
    input logic ifu_init_done,
    input logic rec_ifu_kill,

    // WRITE LANES
    input  logic         [LANES-1:0] dec_uopq_valid,
    input  clw_uop_rec_t [LANES-1:0] dec_uopq_uop,
    output logic                     uopq_dec_ready,

    // RENAME LANES
    output logic     [LANES-1:0] rename_valid,
    output clw_uop_t [LANES-1:0] rename_uop,
    input  logic                 rename_ready
);

  // Entry e sits in bank e mod LANES, row e / LANES, so the lanes of one
  // cycle always fall in different banks and each bank sees one write.
  localparam int unsigned ROWS = ENTRIES / LANES;
  localparam int unsigned BANK_WIDTH = $clog2(LANES);
  localparam int unsigned ROW_WIDTH = $clog2(ROWS);
  localparam int unsigned PTR_WIDTH = BANK_WIDTH + ROW_WIDTH;
  localparam int unsigned COUNT_WIDTH = $clog2(ENTRIES + 1);

  typedef logic [PTR_WIDTH-1:0] ptr_t;
  typedef logic [COUNT_WIDTH-1:0] count_t;
  typedef logic [BANK_WIDTH-1:0] bank_t;
  typedef logic [ROW_WIDTH-1:0] row_t;

  if (ENTRIES != 2 ** PTR_WIDTH || ROWS < 2 || LANES != 2 ** BANK_WIDTH) begin : g_bad_size
    $error("clw_uopq needs power-of-two LANES and ENTRIES of at least 2 * LANES");
  end

  ptr_t   wr_ptr_q;
  ptr_t   rd_ptr_q;
  count_t count_q;

  // FLOW CONTROL
  count_t write_count;
  count_t read_count;
  logic   write_fire;
  logic   read_fire;

  // Ready looks only at the registered count, so rename_ready has no path to
  // decode in the same cycle. A queue that drains this cycle is seen full.
  assign uopq_dec_ready = ifu_init_done && (count_q <= count_t'(ENTRIES - LANES));

  always_comb begin
    write_count = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      write_count = write_count + count_t'(dec_uopq_valid[lane]);
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      rename_valid[lane] = ifu_init_done && (count_q > count_t'(lane));
    end
  end

  assign read_count = (count_q > count_t'(LANES)) ? count_t'(LANES) : count_q;
  assign write_fire = uopq_dec_ready && dec_uopq_valid[0];
  assign read_fire  = rename_ready && rename_valid[0];

  // POINTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else if (rec_ifu_kill) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (write_fire) wr_ptr_q <= wr_ptr_q + ptr_t'(write_count);
      if (read_fire) rd_ptr_q <= rd_ptr_q + ptr_t'(read_count);
      if (write_fire || read_fire) begin
        count_q <= count_q + (write_fire ? write_count : '0) - (read_fire ? read_count : '0);
      end
    end
  end

  // BANKS
  bank_t wr_bank_base;
  bank_t rd_bank_base;
  clw_uop_rec_t [LANES-1:0] bank_head;

  assign wr_bank_base = wr_ptr_q[BANK_WIDTH-1:0];
  assign rd_bank_base = rd_ptr_q[BANK_WIDTH-1:0];

  for (genvar bank = 0; bank < LANES; bank++) begin : g_bank
    bank_t wr_lane;
    bank_t rd_offset;
    row_t wr_row;
    row_t rd_row;
    logic wr_enable;
    clw_uop_rec_t [ROWS-1:0] rows_q;

    assign wr_lane = bank_t'(bank) - wr_bank_base;
    assign wr_row = row_t'((wr_ptr_q + ptr_t'(wr_lane)) >> BANK_WIDTH);
    assign wr_enable = uopq_dec_ready && dec_uopq_valid[wr_lane];

    always_ff @(posedge clk) begin
      for (int row = 0; row < ROWS; row++) begin
        if (wr_enable && wr_row == row_t'(row)) rows_q[row] <= dec_uopq_uop[wr_lane];
      end
    end

    assign rd_offset = bank_t'(bank) - rd_bank_base;
    assign rd_row = row_t'((rd_ptr_q + ptr_t'(rd_offset)) >> BANK_WIDTH);
    assign bank_head[bank] = rows_q[rd_row];
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign rename_uop[lane] = clw_uop_unpack(bank_head[bank_t'(rd_bank_base+bank_t'(lane))]);
  end

endmodule
