// Conservation of a small micro-op queue, as immediate assertions for SymbiYosys.
module clw_uopq_conservation_formal
  import clw_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ifu_init_done,
    input logic rec_ifu_kill,
    input logic [1:0] dec_uopq_valid,
    input logic rename_ready
);

  localparam int unsigned ENTRIES = 4;
  localparam int unsigned LANES = 2;

  typedef logic [7:0] seq_t;

  clw_uop_rec_t [LANES-1:0] dec_uopq_uop;
  logic uopq_dec_ready;
  logic [LANES-1:0] rename_valid;
  clw_uop_t [LANES-1:0] rename_uop;

  clw_uopq #(
      .ENTRIES(ENTRIES),
      .LANES  (LANES)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .ifu_init_done (ifu_init_done),
      .rec_ifu_kill  (rec_ifu_kill),
      .dec_uopq_valid(dec_uopq_valid),
      .dec_uopq_uop  (dec_uopq_uop),
      .uopq_dec_ready(uopq_dec_ready),
      .rename_valid  (rename_valid),
      .rename_uop    (rename_uop),
      .rename_ready  (rename_ready)
  );

  // SEQUENCE NUMBERS
  // Each written micro-op carries its write sequence number in pc. Every
  // other field is zero, which keeps the state small.
  seq_t write_seq;
  seq_t read_seq;
  seq_t occupancy;
  seq_t write_count;
  seq_t read_count;
  seq_t expected_count;
  logic write_fire;
  logic read_fire;
  logic reset_seen = 1'b0;
  logic kill_q = 1'b0;

  // pc is the first field, so it sits in the top bits of the packed struct.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_stamp
    assign dec_uopq_uop[lane] = {
      XLEN'(seq_t'(write_seq + seq_t'(lane))), ($bits(clw_uop_rec_t) - XLEN)'(0)
    };
  end

  assign occupancy = write_seq - read_seq;
  assign write_fire = dec_uopq_valid[0] && uopq_dec_ready;
  assign read_fire = rename_valid[0] && rename_ready;
  assign write_count = seq_t'(dec_uopq_valid[0]) + seq_t'(dec_uopq_valid[1]);
  assign read_count = seq_t'(rename_valid[0]) + seq_t'(rename_valid[1]);
  assign expected_count = !ifu_init_done ? '0 : (occupancy > LANES) ? seq_t'(LANES) : occupancy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_seq <= '0;
      read_seq  <= '0;
    end else if (rec_ifu_kill) begin
      read_seq <= write_seq;
    end else begin
      if (write_fire) write_seq <= write_seq + write_count;
      if (read_fire) read_seq <= read_seq + read_count;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
    kill_q <= rst_n && rec_ifu_kill;
  end

  // PROPERTIES
  always_comb begin
    if (!reset_seen) assume (!rst_n);
    assume (dec_uopq_valid != 2'b10);
  end

  always_ff @(posedge clk) begin
    if (reset_seen && rst_n) begin
      assert (rename_valid != 2'b10);
      assert (read_count == expected_count);
      assert (uopq_dec_ready == (ifu_init_done && occupancy <= ENTRIES - LANES));
      for (int lane = 0; lane < LANES; lane++) begin
        if (rename_valid[lane])
          assert (rename_uop[lane].pc == XLEN'(seq_t'(read_seq + seq_t'(lane))));
      end
      if (kill_q) assert (rename_valid == '0);
    end
    if (!rst_n) assert (rename_valid == '0);
  end

endmodule
