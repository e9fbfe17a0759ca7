// One-read one-write RAM, held in flops or ASAP7 register-file macros by size.
module clw_ram_1r1w #(
    parameter  int unsigned DEPTH      = 64,
    parameter  int unsigned WIDTH      = 32,
    localparam int unsigned ADDR_WIDTH = $clog2(DEPTH)
) (
    input  logic                  clk,
    input  logic                  rd_en,
    input  logic [ADDR_WIDTH-1:0] rd_addr,
    output logic [     WIDTH-1:0] rd_data,
    input  logic                  wr_en,
    input  logic [ADDR_WIDTH-1:0] wr_addr,
    input  logic [     WIDTH-1:0] wr_data
);

  localparam int unsigned FLOP_MAX_BITS = 4096;

  // MACRO SHAPE
  function automatic int unsigned pick_depth(int unsigned depth);
    if (depth <= 32) return 32;
    if (depth <= 64) return 64;
    return 128;
  endfunction

  function automatic int unsigned pick_width(int unsigned macro_depth);
    return (macro_depth == 32) ? 46 : 64;
  endfunction

  if (DEPTH < 2) begin : g_bad_depth
    $error("clw_ram_1r1w needs DEPTH of 2 or more");
  end

  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) mem[wr_addr] <= wr_data;
    end

    // A read of the row being written returns the old row.
    always_ff @(posedge clk) begin
      if (rd_en) rd_data <= mem[rd_addr];
    end

  end else begin : g_macro

    localparam int unsigned MACRO_DEPTH = pick_depth(DEPTH);
    localparam int unsigned MACRO_WIDTH = pick_width(MACRO_DEPTH);
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
    localparam int unsigned PADDED_WIDTH = COLUMNS * MACRO_WIDTH;

    logic [MACRO_ADDR_WIDTH-1:0] macro_rd_addr;
    logic [MACRO_ADDR_WIDTH-1:0] macro_wr_addr;
    logic [ROWS-1:0] rd_select;
    logic [ROWS-1:0] wr_select;
    logic [PADDED_WIDTH-1:0] wr_data_padded;
    // Pad columns past WIDTH are written with zero and never read back.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [ROWS-1:0][PADDED_WIDTH-1:0] rd_data_rows;
    /* verilator lint_on UNUSEDSIGNAL */

    always_comb begin
      wr_data_padded = '0;
      wr_data_padded[WIDTH-1:0] = wr_data;
    end

    // ROW DECODE
    if (ROWS == 1) begin : g_one_row
      assign macro_rd_addr = MACRO_ADDR_WIDTH'(rd_addr);
      assign macro_wr_addr = MACRO_ADDR_WIDTH'(wr_addr);
      assign rd_select = 1'b1;
      assign wr_select = 1'b1;
      assign rd_data = rd_data_rows[0][WIDTH-1:0];
    end else begin : g_rows
      localparam int unsigned ROW_WIDTH = ADDR_WIDTH - MACRO_ADDR_WIDTH;

      logic [ROW_WIDTH-1:0] rd_row;
      logic [ROW_WIDTH-1:0] wr_row;
      logic [ROW_WIDTH-1:0] rd_row_q;

      assign macro_rd_addr = rd_addr[MACRO_ADDR_WIDTH-1:0];
      assign macro_wr_addr = wr_addr[MACRO_ADDR_WIDTH-1:0];
      assign rd_row = rd_addr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
      assign wr_row = wr_addr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];

      for (genvar r = 0; r < ROWS; r++) begin : g_select
        assign rd_select[r] = (rd_row == ROW_WIDTH'(r));
        assign wr_select[r] = (wr_row == ROW_WIDTH'(r));
      end

      always_ff @(posedge clk) begin
        if (rd_en) rd_row_q <= rd_row;
      end

      assign rd_data = rd_data_rows[rd_row_q][WIDTH-1:0];
    end

    // MACRO ARRAY
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        wire ren = rd_en && rd_select[r];
        wire wen = wr_en && wr_select[r];
        wire [MACRO_WIDTH-1:0] wd = wr_data_padded[c*MACRO_WIDTH+:MACRO_WIDTH];
        wire [MACRO_WIDTH-1:0] rd;

        assign rd_data_rows[r][c*MACRO_WIDTH+:MACRO_WIDTH] = rd;

        if (MACRO_DEPTH == 32) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk(clk),
              .ren_in(ren),
              .raddr_in(macro_rd_addr),
              .rdata_out(rd),
              .wclk(clk),
              .wen_in(wen),
              .waddr_in(macro_wr_addr),
              .wdata_in(wd),
              .wmask_in({MACRO_WIDTH{1'b1}})
          );
        end else if (MACRO_DEPTH == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk(clk),
              .ren_in(ren),
              .raddr_in(macro_rd_addr),
              .rdata_out(rd),
              .wclk(clk),
              .wen_in(wen),
              .waddr_in(macro_wr_addr),
              .wdata_in(wd),
              .wmask_in({MACRO_WIDTH{1'b1}})
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk(clk),
              .ren_in(ren),
              .raddr_in(macro_rd_addr),
              .rdata_out(rd),
              .wclk(clk),
              .wen_in(wen),
              .waddr_in(macro_wr_addr),
              .wdata_in(wd),
              .wmask_in({MACRO_WIDTH{1'b1}})
          );
        end
      end
    end

  end

endmodule
