// Random traffic on one clw_ram_1r1w against a row model.
module tb_ram_1r1w_case #(
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned CYCLES = 4000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int unsigned ADDR_WIDTH = $clog2(DEPTH);

  logic rd_en;
  logic [ADDR_WIDTH-1:0] rd_addr;
  logic [WIDTH-1:0] rd_data;
  logic wr_en;
  logic [ADDR_WIDTH-1:0] wr_addr;
  logic [WIDTH-1:0] wr_data;

  clw_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk(clk),
      .rd_en(rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en(wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );

  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  bit expect_valid;
  logic [WIDTH-1:0] expected;
  bit have_read;
  bit read_issued;
  logic [WIDTH-1:0] last_rd_data;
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
    rd_en = 1'b0;
    wr_en = 1'b0;
    rd_addr = '0;
    wr_addr = '0;
    wr_data = '0;
    expect_valid = 1'b0;
    have_read = 1'b0;
    read_issued = 1'b0;
    unwritten_reads = 0;
    unwritten_nonzero = 0;
    foreach (written[i]) written[i] = 1'b0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // CHECK LAST OPERATION
      if (expect_valid && rd_data !== expected) begin
        errors++;
        if (errors < 5)
          $display("ram_1r1w %0dx%0d: row data %h, expected %h", DEPTH, WIDTH, rd_data, expected);
      end
      if (have_read && !read_issued && rd_data !== last_rd_data) begin
        errors++;
        if (errors < 5) $display("ram_1r1w %0dx%0d: rd_data changed without a read", DEPTH, WIDTH);
      end
      last_rd_data = rd_data;

      // NEXT OPERATION
      rd_en = ($urandom_range(3) != 0);
      wr_en = ($urandom_range(1) == 1);
      rd_addr = ADDR_WIDTH'($urandom_range(DEPTH - 1));
      wr_addr = ($urandom_range(3) == 0) ? rd_addr : ADDR_WIDTH'($urandom_range(DEPTH - 1));
      wr_data = random_word();
      expect_valid = 1'b0;
      read_issued = rd_en;
      if (rd_en) begin
        have_read = 1'b1;
        if (written[rd_addr]) begin
          expect_valid = 1'b1;
          expected = model[rd_addr];
        end else begin
          unwritten_reads++;
        end
      end
      if (wr_en) begin
        model[wr_addr]   = wr_data;
        written[wr_addr] = 1'b1;
      end
      @(posedge clk);
      #1;
      if (rd_en && !expect_valid && !(wr_en && wr_addr == rd_addr) && rd_data != '0)
        unwritten_nonzero++;
    end

    // Rows never written must come up random, not zero.
    if (unwritten_reads >= 8 && unwritten_nonzero == 0) begin
      errors++;
      $display("ram_1r1w %0dx%0d: %0d reads of unwritten rows all returned zero", DEPTH, WIDTH,
               unwritten_reads);
    end
    done = 1'b1;
  end

endmodule
