// Random traffic on one clw_ram_1p against a row model.
module tb_ram_1p_case #(
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned CYCLES = 4000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int unsigned ADDR_WIDTH = $clog2(DEPTH);

  logic req;
  logic we;
  logic [ADDR_WIDTH-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  clw_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk(clk),
      .req(req),
      .we(we),
      .addr(addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  bit expect_valid;
  logic [WIDTH-1:0] expected;
  bit have_read;
  bit read_issued;
  logic [WIDTH-1:0] last_rdata;
  int unwritten_reads;
  int unwritten_nonzero;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) word = (word << 32) | WIDTH'($urandom);
    return word;
  endfunction

  initial begin
    done = 1'b0;
    errors = 0;
    req = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    expect_valid = 1'b0;
    have_read = 1'b0;
    read_issued = 1'b0;
    unwritten_reads = 0;
    unwritten_nonzero = 0;
    foreach (written[i]) written[i] = 1'b0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // CHECK LAST OPERATION
      if (expect_valid && rdata !== expected) begin
        errors++;
        if (errors < 5)
          $display("ram_1p %0dx%0d: row data %h, expected %h", DEPTH, WIDTH, rdata, expected);
      end
      if (have_read && !read_issued && rdata !== last_rdata) begin
        errors++;
        if (errors < 5) $display("ram_1p %0dx%0d: rdata changed without a read", DEPTH, WIDTH);
      end
      last_rdata = rdata;

      // NEXT OPERATION
      req = ($urandom_range(3) != 0);
      we = $urandom_range(1) == 1;
      addr = ADDR_WIDTH'($urandom_range(DEPTH - 1));
      wdata = random_word();
      expect_valid = 1'b0;
      read_issued = req && !we;
      if (req && we) begin
        model[addr]   = wdata;
        written[addr] = 1'b1;
      end else if (req) begin
        have_read = 1'b1;
        if (written[addr]) begin
          expect_valid = 1'b1;
          expected = model[addr];
        end else begin
          unwritten_reads++;
        end
      end
      @(posedge clk);
      #1;
      if (req && !we && !written[addr] && rdata != '0) unwritten_nonzero++;
    end

    // Rows never written must come up random, not zero.
    if (unwritten_reads >= 8 && unwritten_nonzero == 0) begin
      errors++;
      $display("ram_1p %0dx%0d: %0d reads of unwritten rows all returned zero", DEPTH, WIDTH,
               unwritten_reads);
    end
    done = 1'b1;
  end

endmodule
