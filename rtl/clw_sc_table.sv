// One corrector table with its sweep, prediction and update-job port mux.
module clw_sc_table #(
    parameter  int unsigned ROWS      = 256,
    parameter  int unsigned WIDTH     = 24,
    localparam int unsigned ROW_WIDTH = $clog2(ROWS)
) (
    input  logic                 clk,
    input  logic                 sweep,
    input  logic [ROW_WIDTH-1:0] sweep_row,
    input  logic                 pred_read,
    input  logic [ROW_WIDTH-1:0] pred_row,
    input  logic                 job_read,
    input  logic                 job_write,
    input  logic [ROW_WIDTH-1:0] job_row,
    input  logic [    WIDTH-1:0] job_data,
    output logic [    WIDTH-1:0] rdata
);

  logic ram_req;
  logic ram_we;
  logic [ROW_WIDTH-1:0] ram_addr;
  logic [WIDTH-1:0] ram_wdata;

  // PORT PRIORITY
  always_comb begin
    ram_req   = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = job_row;
    ram_wdata = job_data;
    if (sweep) begin
      ram_req   = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = sweep_row;
      ram_wdata = '0;
    end else if (pred_read) begin
      ram_req  = 1'b1;
      ram_addr = pred_row;
    end else if (job_read) begin
      ram_req = 1'b1;
    end else if (job_write) begin
      ram_req = 1'b1;
      ram_we  = 1'b1;
    end
  end

  clw_ram_1p #(
      .DEPTH(ROWS),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .req  (ram_req),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(rdata)
  );

endmodule
