// Single-port RAM with whole-row writes, held in flops or ASAP7 macros by size.
module clw_ram_1p #(
    parameter  int unsigned DEPTH      = 64,
    parameter  int unsigned WIDTH      = 32,
    localparam int unsigned ADDR_WIDTH = $clog2(DEPTH)
) (
    input  logic                  clk,
    input  logic                  req,
    input  logic                  we,
    input  logic [ADDR_WIDTH-1:0] addr,
    input  logic [     WIDTH-1:0] wdata,
    output logic [     WIDTH-1:0] rdata
);

  localparam int unsigned FLOP_MAX_BITS = 4096;

  // MACRO SHAPE
  function automatic int unsigned padded_bits(int unsigned width, int unsigned macro_width);
    return ((width + macro_width - 1) / macro_width) * macro_width;
  endfunction

  function automatic int unsigned pick_depth(int unsigned depth);
    if (depth <= 64) return 64;
    if (depth <= 128) return 128;
    if (depth >= 2048) return 2048;
    return 256;
  endfunction

  function automatic int unsigned pick_width(int unsigned macro_depth, int unsigned width);
    case (macro_depth)
      64: return (padded_bits(width, 28) < padded_bits(width, 256)) ? 28 : 256;
      128: return 64;
      256: begin
        if ((width % 34 == 0) && (width % 32 != 0)) return 34;
        return (padded_bits(width, 32) < padded_bits(width, 256)) ? 32 : 256;
      end
      default: return 39;
    endcase
  endfunction

  if (DEPTH < 2) begin : g_bad_depth
    $error("clw_ram_1p needs DEPTH of 2 or more");
  end

  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (req && we) mem[addr] <= wdata;
    end

    always_ff @(posedge clk) begin
      if (req && !we) rdata <= mem[addr];
    end

  end else begin : g_macro

    localparam int unsigned MACRO_DEPTH = pick_depth(DEPTH);
    localparam int unsigned MACRO_WIDTH = pick_width(MACRO_DEPTH, WIDTH);
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
    localparam int unsigned PADDED_WIDTH = COLUMNS * MACRO_WIDTH;

    logic [MACRO_ADDR_WIDTH-1:0] macro_addr;
    logic [ROWS-1:0] row_select;
    logic [PADDED_WIDTH-1:0] wdata_padded;
    // Pad columns past WIDTH are written with zero and never read back.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [ROWS-1:0][PADDED_WIDTH-1:0] rdata_rows;
    /* verilator lint_on UNUSEDSIGNAL */

    always_comb begin
      wdata_padded = '0;
      wdata_padded[WIDTH-1:0] = wdata;
    end

    // ROW DECODE
    if (ROWS == 1) begin : g_one_row
      assign macro_addr = MACRO_ADDR_WIDTH'(addr);
      assign row_select = 1'b1;
      assign rdata = rdata_rows[0][WIDTH-1:0];
    end else begin : g_rows
      localparam int unsigned ROW_WIDTH = ADDR_WIDTH - MACRO_ADDR_WIDTH;

      logic [ROW_WIDTH-1:0] row;
      logic [ROW_WIDTH-1:0] read_row_q;

      assign macro_addr = addr[MACRO_ADDR_WIDTH-1:0];
      assign row = addr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];

      for (genvar r = 0; r < ROWS; r++) begin : g_select
        assign row_select[r] = (row == ROW_WIDTH'(r));
      end

      always_ff @(posedge clk) begin
        if (req && !we) read_row_q <= row;
      end

      assign rdata = rdata_rows[read_row_q][WIDTH-1:0];
    end

    // MACRO ARRAY
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        wire ce = req && row_select[r];
        wire [MACRO_WIDTH-1:0] wd = wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH];
        wire [MACRO_WIDTH-1:0] rd;

        assign rdata_rows[r][c*MACRO_WIDTH+:MACRO_WIDTH] = rd;

        if (MACRO_DEPTH == 64 && MACRO_WIDTH == 28) begin : g_64x28
          fakeram7_64x28 u_macro (
              .clk(clk),
              .ce_in(ce),
              .we_in(we),
              .addr_in(macro_addr),
              .wd_in(wd),
              .rd_out(rd)
          );
        end else if (MACRO_DEPTH == 64) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk(clk),
              .ce_in(ce),
              .we_in(we),
              .addr_in(macro_addr),
              .wd_in(wd),
              .rd_out(rd)
          );
        end else if (MACRO_DEPTH == 128) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk(clk),
              .ce_in(ce),
              .we_in(we),
              .addr_in(macro_addr),
              .wd_in(wd),
              .rd_out(rd)
          );
        end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 32) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk(clk),
              .ce_in(ce),
              .we_in(we),
              .addr_in(macro_addr),
              .wd_in(wd),
              .rd_out(rd)
          );
        end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 34) begin : g_256x34
          fakeram7_256x34 u_macro (
              .clk(clk),
              .ce_in(ce),
              .we_in(we),
              .addr_in(macro_addr),
              .wd_in(wd),
              .rd_out(rd)
          );
        end else if (MACRO_DEPTH == 256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk(clk),
              .ce_in(ce),
              .we_in(we),
              .addr_in(macro_addr),
              .wd_in(wd),
              .rd_out(rd)
          );
        end else begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk(clk),
              .ce_in(ce),
              .we_in(we),
              .addr_in(macro_addr),
              .wd_in(wd),
              .rd_out(rd)
          );
        end
      end
    end

  end

endmodule
