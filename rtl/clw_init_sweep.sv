// Row counter that walks every RAM row once after reset.
module clw_init_sweep #(
    parameter  int unsigned ROWS      = 256,
    localparam int unsigned ROW_WIDTH = $clog2(ROWS)
) (
    input  logic                 clk,
    input  logic                 rst_n,
    output logic                 sweep,
    output logic [ROW_WIDTH-1:0] sweep_row
);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep <= 1'b1;
      sweep_row <= '0;
    end else if (sweep) begin
      sweep_row <= sweep_row + ROW_WIDTH'(1);
      if (sweep_row == ROW_WIDTH'(ROWS - 1)) sweep <= 1'b0;
    end
  end

endmodule
