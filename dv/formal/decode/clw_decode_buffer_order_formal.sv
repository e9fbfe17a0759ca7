// Instruction buffer conservation and order, for Verilator.
module clw_decode_buffer_order_formal
  import clw_pkg::*;
  import clw_decode_pkg::*;
#(
    localparam int unsigned SEQ_WIDTH = 8
) (
    input logic clk,
    input logic rst_n,

    // Free choices of the environment
    input logic                                   env_clear,
    input clw_slot_count_t                        env_push_count,
    input logic            [IBUF_COUNT_WIDTH-1:0] env_pop_count
);

  typedef logic [SEQ_WIDTH-1:0] seq_t;

  // Every field of a record follows from its place in the stream, so a lost,
  // repeated or mixed record shows.
  function automatic clw_pd_inst_t make_record(seq_t seq);
    clw_pd_inst_t record;
    record = '0;
    record.pc = XLEN'(seq);
    record.raw = {seq, ~seq, seq, ~seq};
    record.eob = seq[0] ^ seq[3];
    record.exc_valid = seq[2] & seq[5];
    record.hint.cracked = seq[1];
    record.hint.fuse_head = clw_fusion_e'(seq[5:4] == 2'd3 ? 2'd0 : seq[5:4]);
    record.hint.rd = seq[6:2];
    return record;
  endfunction

  function automatic clw_pd_select_t make_select(seq_t seq);
    clw_pd_inst_t   record;
    clw_pd_select_t select;
    record = make_record(seq);
    select.hint = record.hint;
    select.eob = record.eob;
    select.exc_valid = record.exc_valid;
    return select;
  endfunction

  // MODEL STATE
  logic active_q;
  seq_t head_q;  // oldest record held
  seq_t tail_q;  // next record written
  seq_t held;

  assign held = tail_q - head_q;

  // ENVIRONMENT
  // Predecode writes up to 16 records only while 16 fit, decode takes up to
  // six from the head of those it holds, and a clear comes alone.
  logic clear;
  clw_slot_count_t push_count;
  logic [IBUF_COUNT_WIDTH-1:0] pop_count;
  clw_pd_inst_t [PD_SLOTS-1:0] push_inst;

  assign clear = active_q && env_clear;
  assign push_count = (!active_q || clear || held > seq_t'(IBUF_ENTRIES - PD_SLOTS)) ? '0 :
      (env_push_count > clw_slot_count_t'(PD_SLOTS) ? clw_slot_count_t'(PD_SLOTS) : env_push_count);

  always_comb begin
    pop_count = env_pop_count;
    if (32'(pop_count) > DECODE_WIDTH) pop_count = IBUF_COUNT_WIDTH'(DECODE_WIDTH);
    if (seq_t'(pop_count) > held) pop_count = IBUF_COUNT_WIDTH'(held);
    if (!active_q || clear) pop_count = '0;
  end

  for (genvar slot = 0; slot < PD_SLOTS; slot++) begin : g_push
    assign push_inst[slot] = 32'(slot) < 32'(push_count) ? make_record(tail_q + seq_t'(slot)) : '0;
  end

  // DESIGN
  clw_pd_select_t [DECODE_WIDTH-1:0] head_select;
  clw_pd_inst_t [DECODE_WIDTH-1:0] head_inst;
  logic [IBUF_COUNT_WIDTH-1:0] count;

  clw_decode_buffer u_buffer (
      .clk            (clk),
      .rst_n          (rst_n),
      .buf_clear      (clear),
      .buf_push_count (push_count),
      .buf_push_inst  (push_inst),
      .buf_pop_count  (pop_count),
      .buf_head_select(head_select),
      .buf_head_inst  (head_inst),
      .buf_count      (count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      head_q   <= '0;
      tail_q   <= '0;
    end else begin
      active_q <= 1'b1;
      if (clear) begin
        head_q <= tail_q;
      end else begin
        head_q <= head_q + seq_t'(pop_count);
        tail_q <= tail_q + seq_t'(push_count);
      end
    end
  end

  // PROPERTIES
  logic [DECODE_WIDTH-1:0] head_expected;

  always_comb begin
    for (int slot = 0; slot < DECODE_WIDTH; slot++) begin
      head_expected[slot] = seq_t'(slot) >= held ||
          (head_inst[slot] == make_record(head_q + seq_t'(slot)) &&
           head_select[slot] == make_select(head_q + seq_t'(slot)));
    end
  end

  // SymbiYosys does not get past a few cycles on the buffer's 32 full
  // records, so these run in Verilator only.
  count_held :
  assert property (@(posedge clk) disable iff (!active_q) seq_t'(count) == held)
  else $error("buffer count %0d, %0d records held", count, held);

  head_order :
  assert property (@(posedge clk) disable iff (!active_q) &head_expected)
  else $error("head records %b are not records %0d on, in order", head_expected, head_q);

endmodule

// Random environment for the Verilator run of the same properties.
module clw_decode_buffer_order_sim;

  localparam int unsigned CYCLES = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic env_clear;
  logic [4:0] env_push_count;
  logic [5:0] env_pop_count;

  clw_decode_buffer_order_formal u_proof (
      .clk           (clk),
      .rst_n         (rst_n),
      .env_clear     (env_clear),
      .env_push_count(env_push_count),
      .env_pop_count (env_pop_count)
  );

  always #5 clk = ~clk;

  // Inputs change on the falling edge
  always @(negedge clk) begin
    env_clear      <= $urandom_range(0, 63) == 0;
    env_push_count <= 5'($urandom_range(0, 16));
    env_pop_count  <= 6'($urandom_range(0, 6));
  end

  // Events counted, so that a run that reaches none of them shows it
  int written = 0;
  int full = 0;
  int clears = 0;

  always @(posedge clk) begin
    if (rst_n && u_proof.active_q) begin
      written <= written + int'(u_proof.push_count);
      full <= full + int'(u_proof.held > 8'(clw_decode_pkg::IBUF_ENTRIES - clw_decode_pkg::PD_SLOTS));
      clears <= clears + int'(u_proof.clear && u_proof.held != 0);
    end
  end

  // Reset falls after time zero, so every asynchronous reset sees an edge
  initial begin
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (CYCLES) @(negedge clk);
    if (written == 0 || full == 0 || clears == 0) begin
      $display(
          "FAIL clw_decode_buffer_order_sim: %0d records written, %0d cycles without room, %0d clears",
          written, full, clears);
    end else begin
      $display(
          "PASS clw_decode_buffer_order_sim: %0d cycles, %0d records written, %0d cycles without room, %0d clears",
          CYCLES, written, full, clears);
    end
    $finish;
  end

endmodule
