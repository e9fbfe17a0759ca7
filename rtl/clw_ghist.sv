// Speculative and committed global and path history with folded registers.
module clw_ghist
  import clw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // SPECULATIVE UPDATES, HIGHEST PRIORITY FIRST
    input logic bp_ghist_restart,
    input logic bp_ghist_restart_committed,  // flush, no checkpoint
    input logic bp_ghist_restart_taken,
    input clw_hist_ckpt_t bp_ghist_restart_ckpt,
    input logic [PATH_WIDTH-1:0] bp_ghist_restart_branch,  // b[16:1]
    input logic [PATH_WIDTH-1:0] bp_ghist_restart_target,  // t[16:1]
    input logic bp_ghist_override_s2,
    input clw_hist_ckpt_t bp_ghist_ckpt_s2,
    input logic [2*TAGE_TABLES-1:0] bp_ghist_drop_s2,
    input logic bp_ghist_taken_s2,
    input logic [PATH_WIDTH-1:0] bp_ghist_branch_s2,
    input logic [PATH_WIDTH-1:0] bp_ghist_target_s2,
    input logic bp_ghist_taken_s0,  // s0 moves on, micro-BTB hit
    input logic [PATH_WIDTH-1:0] bp_ghist_branch_s0,  // b[16:1]
    input logic [PATH_WIDTH-1:0] bp_ghist_target_s0,  // t[16:1]

    // COMMITTED COPY
    input clw_bp_commit_t [BLOCKS_PER_CYCLE-1:0] ftq_bp_commit,

    output clw_hist_ckpt_t                         ghist_bp_ckpt_s0,
    output logic           [    2*TAGE_TABLES-1:0] ghist_bp_drop_s0,
    output logic           [GHIST_BUFFER_BITS-1:0] ghist_bp_buffer    // observation only
);

  localparam int unsigned HIST_LENGTH[TAGE_TABLES] = '{5, 9, 15, 25, 43, 74, 127, 218, 373, 640};

  typedef logic [GHIST_PTR_WIDTH-1:0] ptr_t;
  typedef logic [GHIST_PTR_WIDTH-2:0] pair_t;  // pointer without its bit 0

  logic [GHIST_BUFFER_BITS-1:0] buffer_q;
  clw_hist_ckpt_t spec_q;
  clw_hist_ckpt_t spec_next;
  clw_hist_ckpt_t commit_q;
  clw_hist_ckpt_t commit_next;

  logic restart;
  logic restart_shift;
  pair_t read_pair;
  clw_hist_ckpt_t front_base;
  clw_hist_ckpt_t front_shifted;
  logic [PATH_WIDTH-1:0] front_branch;
  logic [PATH_WIDTH-1:0] front_target;
  logic [2*TAGE_TABLES-1:0] front_drop;
  clw_hist_ckpt_t override_shifted;
  clw_hist_ckpt_t [BLOCKS_PER_CYCLE:0] commit_step;  // before each commit and after the last
  clw_hist_ckpt_t [BLOCKS_PER_CYCLE-1:0] commit_shifted;
  logic [BLOCKS_PER_CYCLE-1:0] commit_shift;
  logic [2*TAGE_TABLES-1:0] commit_drop;
  logic [2*TAGE_TABLES-1:0] commit_drop_ahead;
  logic [2*TAGE_TABLES-1:0] commit_second_drop;

  logic write_en;
  ptr_t write_ptr;
  logic [PATH_WIDTH-1:0] write_branch;
  logic [PATH_WIDTH-1:0] write_target;
  logic [1:0] write_bits;
  logic [PATH_WIDTH-1:0] write_mixed;

  // OLDEST BITS OF EACH TABLE
  // The pointer moves in steps of two from zero, so it is always even and
  // each read selects among 512 buffer bits of a known parity.
  function automatic ptr_t behind(pair_t pair, int unsigned distance);
    return {pair - pair_t'((distance + 1) / 2), 1'(distance % 2)};
  endfunction

  function automatic logic [2*TAGE_TABLES-1:0] drop_bits(logic [GHIST_BUFFER_BITS-1:0] buffer,
                                                         pair_t pair);
    logic [2*TAGE_TABLES-1:0] drop;
    for (int t = 0; t < TAGE_TABLES; t++) begin
      drop[2*t+1] = buffer[behind(pair, HIST_LENGTH[t]-1)];
      drop[2*t]   = buffer[behind(pair, HIST_LENGTH[t]-2)];
    end
    return drop;
  endfunction

  // S0 AND RESTART SHIFT
  // A restart never coincides with an s0 advance, so both share one set of
  // buffer read multiplexers.
  assign restart = bp_ghist_restart;
  assign restart_shift = restart && !bp_ghist_restart_committed && bp_ghist_restart_taken;
  assign read_pair = restart ? bp_ghist_restart_ckpt.ptr[GHIST_PTR_WIDTH-1:1] :
      spec_q.ptr[GHIST_PTR_WIDTH-1:1];
  assign front_drop = drop_bits(buffer_q, read_pair);
  assign front_base = restart ? bp_ghist_restart_ckpt : spec_q;
  assign front_branch = restart ? bp_ghist_restart_branch : bp_ghist_branch_s0;
  assign front_target = restart ? bp_ghist_restart_target : bp_ghist_target_s0;

  clw_hist_shift u_front_shift (
      .hist     (front_base),
      .drop     (front_drop),
      .branch   (front_branch),
      .target   (front_target),
      .hist_next(front_shifted)
  );

  // OVERRIDE SHIFT
  clw_hist_shift u_override_shift (
      .hist     (bp_ghist_ckpt_s2),
      .drop     (bp_ghist_drop_s2),
      .branch   (bp_ghist_branch_s2),
      .target   (bp_ghist_target_s2),
      .hist_next(override_shifted)
  );

  // COMMITTED COPY
  // Two transfers in order. The second block's oldest bits are read both at
  // the committed pointer and one step past it, so neither read waits for
  // the first block's shift.
  assign commit_shift[0] = ftq_bp_commit[0].valid && ftq_bp_commit[0].taken;
  assign commit_shift[1] = ftq_bp_commit[1].valid && ftq_bp_commit[1].taken;
  assign commit_drop = drop_bits(buffer_q, commit_q.ptr[GHIST_PTR_WIDTH-1:1]);
  assign commit_drop_ahead = drop_bits(buffer_q, commit_q.ptr[GHIST_PTR_WIDTH-1:1] + 1'b1);
  assign commit_second_drop = commit_shift[0] ? commit_drop_ahead : commit_drop;

  clw_hist_shift u_commit_shift (
      .hist     (commit_q),
      .drop     (commit_drop),
      .branch   (ftq_bp_commit[0].branch_pc[16:1]),
      .target   (ftq_bp_commit[0].target[16:1]),
      .hist_next(commit_shifted[0])
  );

  assign commit_step[0] = commit_q;
  assign commit_step[1] = commit_shift[0] ? commit_shifted[0] : commit_q;

  clw_hist_shift u_commit_second_shift (
      .hist     (commit_step[1]),
      .drop     (commit_second_drop),
      .branch   (ftq_bp_commit[1].branch_pc[16:1]),
      .target   (ftq_bp_commit[1].target[16:1]),
      .hist_next(commit_shifted[1])
  );

  assign commit_step[2] = commit_shift[1] ? commit_shifted[1] : commit_step[1];
  assign commit_next = commit_step[BLOCKS_PER_CYCLE];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_q <= '0;
    end else if (commit_shift != '0) begin
      commit_q <= commit_next;
    end
  end

  // SPECULATIVE STATE
  // A flush takes the committed copy including a commit of the same cycle.
  always_comb begin
    spec_next = spec_q;
    if (restart) begin
      if (bp_ghist_restart_committed) spec_next = commit_next;
      else if (bp_ghist_restart_taken) spec_next = front_shifted;
      else spec_next = bp_ghist_restart_ckpt;
    end else if (bp_ghist_override_s2) begin
      spec_next = bp_ghist_taken_s2 ? override_shifted : bp_ghist_ckpt_s2;
    end else if (bp_ghist_taken_s0) begin
      spec_next = front_shifted;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spec_q <= '0;
    end else if (restart || bp_ghist_override_s2 || bp_ghist_taken_s0) begin
      spec_q <= spec_next;
    end
  end

  // BUFFER WRITE
  always_comb begin
    write_en = 1'b0;
    write_ptr = spec_q.ptr;
    write_branch = bp_ghist_branch_s0;
    write_target = bp_ghist_target_s0;
    if (restart) begin
      write_en = restart_shift;
      write_ptr = bp_ghist_restart_ckpt.ptr;
      write_branch = bp_ghist_restart_branch;
      write_target = bp_ghist_restart_target;
    end else if (bp_ghist_override_s2) begin
      write_en = bp_ghist_taken_s2;
      write_ptr = bp_ghist_ckpt_s2.ptr;
      write_branch = bp_ghist_branch_s2;
      write_target = bp_ghist_target_s2;
    end else if (bp_ghist_taken_s0) begin
      write_en = 1'b1;
    end
  end

  assign write_mixed   = write_branch ^ write_target;
  assign write_bits[0] = ^(write_mixed & 16'h5555);
  assign write_bits[1] = ^(write_mixed & 16'haaaa);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_q <= '0;
    end else if (write_en) begin
      buffer_q[write_ptr+ptr_t'(1)] <= write_bits[1];
      buffer_q[write_ptr+ptr_t'(2)] <= write_bits[0];
    end
  end

  // OUTPUTS
  assign ghist_bp_ckpt_s0 = spec_q;
  assign ghist_bp_drop_s0 = front_drop;
  assign ghist_bp_buffer  = buffer_q;

endmodule
