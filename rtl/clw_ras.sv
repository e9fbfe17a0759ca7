// Return stack with a committed copy and exact repair from per-block checkpoints.
module clw_ras
  import clw_pkg::*;
#(
    // Smaller only for the formal proof
    parameter int unsigned ENTRIES   = FTQ_ENTRIES,
    parameter int unsigned RAS_DEPTH = 32
) (
    input logic clk,
    input logic rst_n,

    // PREDICTOR
    input  logic         bp_ras_ckpt_valid_s2,
    input  clw_ftq_idx_t bp_ras_ckpt_idx_s2,
    input  clw_ras_op_t  bp_ras_op_s2,
    output clw_pc_t      ras_bp_top,

    // COMMIT
    input clw_ftq_idx_t                        ftq_ras_oldest_idx,
    input logic         [BLOCKS_PER_CYCLE-1:0] ftq_ras_commit_valid,
    input clw_ftq_idx_t [BLOCKS_PER_CYCLE-1:0] ftq_ras_commit_idx,
    input logic         [BLOCKS_PER_CYCLE-1:0] ftq_ras_commit_push,
    input logic         [BLOCKS_PER_CYCLE-1:0] ftq_ras_commit_pop,
    input clw_pc_t      [BLOCKS_PER_CYCLE-1:0] ftq_ras_commit_ret_addr,

    // RECOVERY
    input logic         rec_ras_ckpt_read,
    input clw_ftq_idx_t rec_ras_ckpt_idx,
    input logic         rec_ras_restore_valid,
    input logic         rec_ras_restore_committed,
    input clw_ftq_idx_t rec_ras_restore_idx,
    input logic         rec_ras_restore_push,
    input logic         rec_ras_restore_pop,
    input clw_pc_t      rec_ras_restore_ret_addr
);

  localparam int unsigned TOS_WIDTH = $clog2(RAS_DEPTH);
  localparam int unsigned ADDR_WIDTH = $clog2(ENTRIES);

  typedef logic [TOS_WIDTH-1:0] ras_tos_t;

  // A stack position reads either the committed copy or the push of an
  // in-flight block, named by its FTQ entry.
  typedef struct packed {
    logic in_flight;
    clw_ftq_idx_t idx;
  } ras_ref_t;

  typedef struct packed {
    ras_ref_t [RAS_DEPTH-1:0] map;
    ras_tos_t tos;
  } ras_ckpt_t;

  function automatic logic [FTQ_IDX_WIDTH-1:0] idx_dist(clw_ftq_idx_t idx, clw_ftq_idx_t base);
    if (idx >= base) return idx - base;
    return idx + clw_ftq_idx_t'(ENTRIES) - base;
  endfunction

  // COMMITTED STACK
  // The first block's op and then the second's. When both push to one
  // position the second write wins.
  clw_pc_t committed_stack[RAS_DEPTH];
  ras_tos_t committed_tos;
  ras_tos_t committed_tos_next;
  ras_tos_t [BLOCKS_PER_CYCLE:0] committed_step_tos;  // before each commit and after the last
  logic [BLOCKS_PER_CYCLE-1:0] committed_write;

  always_comb begin
    ras_tos_t step_tos;
    step_tos = committed_tos;
    committed_step_tos[0] = step_tos;
    for (int b = 0; b < BLOCKS_PER_CYCLE; b++) begin
      if (ftq_ras_commit_valid[b] && ftq_ras_commit_pop[b]) step_tos = step_tos - 1'b1;
      if (ftq_ras_commit_valid[b] && ftq_ras_commit_push[b]) step_tos = step_tos + 1'b1;
      committed_step_tos[b+1] = step_tos;
      committed_write[b] = ftq_ras_commit_valid[b] && ftq_ras_commit_push[b];
    end
  end

  assign committed_tos_next = committed_step_tos[BLOCKS_PER_CYCLE];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      committed_tos <= '0;
      for (int p = 0; p < RAS_DEPTH; p++) committed_stack[p] <= '0;
    end else begin
      committed_tos <= committed_tos_next;
      for (int b = 0; b < BLOCKS_PER_CYCLE; b++) begin
        if (committed_write[b])
          committed_stack[committed_step_tos[b+1]] <= ftq_ras_commit_ret_addr[b];
      end
    end
  end

  // SPECULATIVE PUSHES
  clw_pc_t pushed_addr[ENTRIES];
  ras_ref_t [RAS_DEPTH-1:0] map;
  ras_tos_t tos;

  // CHECKPOINTS
  ras_ckpt_t ckpt_write;
  ras_ckpt_t ckpt_read;

  always_comb begin
    ckpt_write.map = map;
    ckpt_write.tos = tos;
  end

  clw_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH($bits(ras_ckpt_t))
  ) u_ckpt_ram (
      .clk(clk),
      .rd_en(rec_ras_ckpt_read),
      .rd_addr(rec_ras_ckpt_idx[ADDR_WIDTH-1:0]),
      .rd_data(ckpt_read),
      .wr_en(bp_ras_ckpt_valid_s2),
      .wr_addr(bp_ras_ckpt_idx_s2[ADDR_WIDTH-1:0]),
      .wr_data(ckpt_write)
  );

  // NEXT VIEW
  ras_ref_t [RAS_DEPTH-1:0] map_next;
  ras_tos_t tos_next;
  logic op_apply;
  logic op_push;
  logic op_pop;
  clw_ftq_idx_t op_idx;
  clw_pc_t op_ret_addr;
  logic [FTQ_IDX_WIDTH-1:0] restore_age;

  assign restore_age = idx_dist(rec_ras_restore_idx, ftq_ras_oldest_idx);

  always_comb begin
    op_apply = 1'b0;
    op_push = 1'b0;
    op_pop = 1'b0;
    op_idx = rec_ras_restore_idx;
    op_ret_addr = rec_ras_restore_ret_addr;
    map_next = map;
    tos_next = tos;

    if (rec_ras_restore_valid && rec_ras_restore_committed) begin
      map_next = '0;
      tos_next = committed_tos_next;
    end else if (rec_ras_restore_valid) begin
      // A checkpoint names blocks that were in flight when it was taken.
      // Those now older than the oldest live block read the committed copy.
      for (int p = 0; p < RAS_DEPTH; p++) begin
        map_next[p] = ckpt_read.map[p];
        if (idx_dist(ckpt_read.map[p].idx, ftq_ras_oldest_idx) > restore_age) begin
          map_next[p].in_flight = 1'b0;
        end
      end
      tos_next = ckpt_read.tos;
      op_apply = 1'b1;
      op_push  = rec_ras_restore_push;
      op_pop   = rec_ras_restore_pop;
    end else if (bp_ras_op_s2.valid) begin
      op_apply = 1'b1;
      op_push = bp_ras_op_s2.push;
      op_pop = bp_ras_op_s2.pop;
      op_idx = bp_ras_op_s2.ftq_idx;
      op_ret_addr = bp_ras_op_s2.ret_addr;
    end

    // Pop, then push
    if (op_apply && op_pop) tos_next = tos_next - 1'b1;
    if (op_apply && op_push) begin
      tos_next = tos_next + 1'b1;
      map_next[tos_next] = '{in_flight: 1'b1, idx: op_idx};
    end

    // Committed blocks
    for (int b = 0; b < BLOCKS_PER_CYCLE; b++) begin
      if (ftq_ras_commit_valid[b]) begin
        for (int p = 0; p < RAS_DEPTH; p++) begin
          if (map_next[p].idx == ftq_ras_commit_idx[b]) map_next[p].in_flight = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map <= '0;
      tos <= '0;
    end else begin
      map <= map_next;
      tos <= tos_next;
    end
  end

  always_ff @(posedge clk) begin
    if (op_apply && op_push) pushed_addr[op_idx] <= op_ret_addr;
  end

  // TOP
  ras_ref_t top_ref;

  assign top_ref = map[tos];
  assign ras_bp_top = top_ref.in_flight ? pushed_addr[top_ref.idx] : committed_stack[tos];

  // OBSERVATION POINTS
  // Read only by the bound checker, so synthesis removes the stack view.
  /* verilator lint_off UNUSEDSIGNAL */
  ras_tos_t ras_obs_tos;
  clw_pc_t  ras_obs_stack[RAS_DEPTH];
  /* verilator lint_on UNUSEDSIGNAL */

  assign ras_obs_tos = tos;

  always_comb begin
    for (int p = 0; p < RAS_DEPTH; p++) begin
      ras_obs_stack[p] = map[p].in_flight ? pushed_addr[map[p].idx] : committed_stack[p];
    end
  end

endmodule
