// RAM wrapper testbench over flop and macro sizes.
module tb_ram;

  localparam int CASES = 11;

  logic clk = 1'b0;
  logic [CASES-1:0] done;
  int errors[CASES];

  always #5 clk = ~clk;

  // ONE-PORT CASES
  tb_ram_1p_case #(
      .DEPTH(64),
      .WIDTH(32)
  ) u_1p_flops (
      .clk(clk),
      .done(done[0]),
      .errors(errors[0])
  );
  tb_ram_1p_case #(
      .DEPTH(48),
      .WIDTH(300)
  ) u_1p_64x28 (
      .clk(clk),
      .done(done[1]),
      .errors(errors[1])
  );
  tb_ram_1p_case #(
      .DEPTH(64),
      .WIDTH(256)
  ) u_1p_64x256 (
      .clk(clk),
      .done(done[2]),
      .errors(errors[2])
  );
  tb_ram_1p_case #(
      .DEPTH(128),
      .WIDTH(100)
  ) u_1p_128x64 (
      .clk(clk),
      .done(done[3]),
      .errors(errors[3])
  );
  tb_ram_1p_case #(
      .DEPTH(1024),
      .WIDTH(131)
  ) u_1p_256x32 (
      .clk(clk),
      .done(done[4]),
      .errors(errors[4])
  );
  tb_ram_1p_case #(
      .DEPTH(256),
      .WIDTH(256)
  ) u_1p_256x256 (
      .clk(clk),
      .done(done[5]),
      .errors(errors[5])
  );
  tb_ram_1p_case #(
      .DEPTH (8192),
      .WIDTH (40),
      .CYCLES(8000)
  ) u_1p_2048x39 (
      .clk(clk),
      .done(done[6]),
      .errors(errors[6])
  );

  // ONE-READ ONE-WRITE CASES
  tb_ram_1r1w_case #(
      .DEPTH(16),
      .WIDTH(20)
  ) u_1r1w_flops (
      .clk(clk),
      .done(done[7]),
      .errors(errors[7])
  );
  tb_ram_1r1w_case #(
      .DEPTH(32),
      .WIDTH(200)
  ) u_1r1w_32x46 (
      .clk(clk),
      .done(done[8]),
      .errors(errors[8])
  );
  tb_ram_1r1w_case #(
      .DEPTH(48),
      .WIDTH(300)
  ) u_1r1w_64x64 (
      .clk(clk),
      .done(done[9]),
      .errors(errors[9])
  );
  tb_ram_1r1w_case #(
      .DEPTH(512),
      .WIDTH(70)
  ) u_1r1w_128x64 (
      .clk(clk),
      .done(done[10]),
      .errors(errors[10])
  );

  initial begin
    int total;
    wait (&done);
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total == 0) $display("PASS test_ram");
    else $display("FAIL test_ram: %0d errors", total);
    $finish;
  end

endmodule
