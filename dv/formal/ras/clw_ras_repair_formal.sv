// Return stack repair against an architectural stack, for the SymbiYosys proof.
module clw_ras_repair_formal
  import clw_pkg::*;
#(
    parameter int unsigned ENTRIES   = 4,
    parameter int unsigned RAS_DEPTH = 2
) (
    input logic clk,
    input logic rst_n,

    // Free choices of the environment
    input logic    env_op,
    input logic    env_push,
    input logic    env_pop,
    input clw_pc_t env_ret_addr,
    input logic    env_op_second,
    input logic    env_push_second,
    input logic    env_pop_second,
    input clw_pc_t env_ret_addr_second,
    input clw_assumed_end_t env_assumed,
    input logic    env_commit,
    input logic    env_commit_second,
    input logic    env_read,
    input logic [$clog2(ENTRIES)-1:0] env_pick,
    input logic    env_restore_push,
    input logic    env_restore_pop,
    input clw_pc_t env_restore_ret_addr,
    input logic    env_flush
);

  localparam int unsigned TOS_WIDTH = $clog2(RAS_DEPTH);
  localparam int unsigned POS_WIDTH = $clog2(ENTRIES);

  typedef logic [TOS_WIDTH-1:0] tos_t;
  typedef logic [POS_WIDTH-1:0] pos_t;
  typedef logic [POS_WIDTH:0] count_t;
  typedef logic [3:0] addr_t;  // the bits a return address may differ in

  // RESET
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started)
      assume (!rst_n);
      else assume (rst_n);
  end

  // ENVIRONMENT STATE
  // Blocks in flight sit in FTQ order from oldest, one op each.
  pos_t oldest;
  count_t count;
  logic restore_pending;
  pos_t restore_pos;
  logic block_push[ENTRIES];
  logic block_younger[ENTRIES];  // checkpoint written by the younger op
  logic block_pop[ENTRIES];
  addr_t block_ret_addr[ENTRIES];
  addr_t model_stack[RAS_DEPTH];
  tos_t model_tos;

  function automatic pos_t at(pos_t base, count_t offset);
    return pos_t'(count_t'(base) + offset);
  endfunction

  // DRIVE
  logic [BLOCKS_PER_CYCLE-1:0] op_fire;
  count_t op_count;
  logic [BLOCKS_PER_CYCLE-1:0] env_op_push;
  logic [BLOCKS_PER_CYCLE-1:0] env_op_pop;
  clw_pc_t [BLOCKS_PER_CYCLE-1:0] env_op_ret_addr;
  pos_t [BLOCKS_PER_CYCLE-1:0] op_pos;
  logic assumed_push;
  logic assumed_pop;
  logic [BLOCKS_PER_CYCLE-1:0] commit_fire;
  count_t commit_count;
  logic read_fire;
  logic flush_fire;
  pos_t read_idx;
  pos_t restore_idx;
  pos_t [BLOCKS_PER_CYCLE-1:0] commit_idx;
  logic [BLOCKS_PER_CYCLE-1:0] commit_push;
  logic [BLOCKS_PER_CYCLE-1:0] commit_pop;
  clw_pc_t [BLOCKS_PER_CYCLE-1:0] commit_ret_addr;

  assign op_pos[0] = at(oldest, count);
  assign op_pos[1] = at(oldest, count + 1'b1);
  assign env_op_push = {env_push_second, env_push};
  assign env_op_pop = {env_pop_second, env_pop};
  assign env_op_ret_addr = {env_ret_addr_second, env_ret_addr};
  assign read_idx = at(oldest, count_t'(env_pick));
  assign restore_idx = at(oldest, count_t'(restore_pos));
  assign op_fire[0] = rst_n && !restore_pending && !flush_fire && env_op && count < count_t'(ENTRIES);
  assign op_fire[1] = op_fire[0] && env_op_second && count + 1'b1 < count_t'(ENTRIES);
  assign op_count = count_t'(op_fire[0]) + count_t'(op_fire[1]);
  assign assumed_push = env_assumed.valid && env_assumed.taken && clw_cti_push(env_assumed.kind);
  assign assumed_pop = env_assumed.valid && env_assumed.taken && clw_cti_pop(env_assumed.kind);
  // The second commit never takes a block younger than a pending restore.
  assign commit_fire[0] = rst_n && env_commit && count != '0;
  assign commit_fire[1] = commit_fire[0] && env_commit_second && count > count_t'(1)
      && !(restore_pending && restore_pos == '0);
  assign commit_count = count_t'(commit_fire[0]) + count_t'(commit_fire[1]);
  assign read_fire = rst_n && !restore_pending && env_read && count != '0;
  assign flush_fire = rst_n && !restore_pending && env_flush && count == '0;

  // Return addresses differ only in their low bits, which keeps the
  // solver small and still tells every push apart.
  always_comb begin
    assume (env_ret_addr[XLEN-1:4] == '0);
    assume (env_ret_addr_second[XLEN-1:4] == '0);
    assume (env_restore_ret_addr[XLEN-1:4] == '0);
    assume (env_assumed.ret_addr[XLEN-1:4] == '0);
  end

  // The younger block is kept only when the older block's op is the one it
  // assumed, since the older block overrides otherwise.
  always_comb begin
    if (op_fire[1]) begin
      assume (env_push == assumed_push && env_pop == assumed_pop);
      assume (!env_push || env_ret_addr == env_assumed.ret_addr);
    end
  end

  always_comb begin
    if (read_fire) begin
      assume (count_t'(env_pick) < count);
      assume (!(commit_fire[0] && env_pick == '0));
      assume (!(commit_fire[1] && count_t'(env_pick) < count_t'(2)));
    end
  end

  // The redirecting block commits with its new op
  always_comb begin
    for (int b = 0; b < BLOCKS_PER_CYCLE; b++) begin
      commit_idx[b] = at(oldest, count_t'(b));
      commit_push[b] = block_push[commit_idx[b]];
      commit_pop[b] = block_pop[commit_idx[b]];
      commit_ret_addr[b] = clw_pc_t'(block_ret_addr[commit_idx[b]]);
      if (restore_pending && count_t'(restore_pos) == count_t'(b)) begin
        commit_push[b] = env_restore_push;
        commit_pop[b] = env_restore_pop;
        commit_ret_addr[b] = env_restore_ret_addr;
      end
    end
  end

  clw_ftq_idx_t [BLOCKS_PER_CYCLE-1:0] commit_ftq_idx;

  always_comb begin
    for (int b = 0; b < BLOCKS_PER_CYCLE; b++) commit_ftq_idx[b] = clw_ftq_idx_t'(commit_idx[b]);
  end

  clw_ras_op_t [BLOCKS_PER_CYCLE-1:0] bp_ras_op_s2;
  clw_ftq_idx_t [BLOCKS_PER_CYCLE-1:0] op_ftq_idx;
  clw_pc_t [BLOCKS_PER_CYCLE-1:0] ras_bp_top;

  always_comb begin
    bp_ras_op_s2 = '0;
    for (int b = 0; b < BLOCKS_PER_CYCLE; b++) begin
      op_ftq_idx[b] = clw_ftq_idx_t'(op_pos[b]);
      bp_ras_op_s2[b].valid = op_fire[b];
      bp_ras_op_s2[b].ftq_idx = op_ftq_idx[b];
      bp_ras_op_s2[b].push = env_op_push[b];
      bp_ras_op_s2[b].pop = env_op_pop[b];
      bp_ras_op_s2[b].ret_addr = env_op_ret_addr[b];
    end
  end

  clw_ras #(
      .ENTRIES  (ENTRIES),
      .RAS_DEPTH(RAS_DEPTH)
  ) u_ras (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .bp_ras_ckpt_valid_s2     (op_fire),
      .bp_ras_ckpt_idx_s2       (op_ftq_idx),
      .bp_ras_op_s2             (bp_ras_op_s2),
      .bp_ras_assumed_s2        (env_assumed),
      .ras_bp_top               (ras_bp_top),
      .ftq_ras_oldest_idx       (clw_ftq_idx_t'(oldest)),
      .ftq_ras_commit_valid     (commit_fire),
      .ftq_ras_commit_idx       (commit_ftq_idx),
      .ftq_ras_commit_push      (commit_push),
      .ftq_ras_commit_pop       (commit_pop),
      .ftq_ras_commit_ret_addr  (commit_ret_addr),
      .rec_ras_ckpt_read        (read_fire),
      .rec_ras_ckpt_idx         (clw_ftq_idx_t'(read_idx)),
      .rec_ras_restore_valid    (restore_pending || flush_fire),
      .rec_ras_restore_committed(flush_fire),
      .rec_ras_restore_idx      (clw_ftq_idx_t'(restore_idx)),
      .rec_ras_restore_push     (env_restore_push),
      .rec_ras_restore_pop      (env_restore_pop),
      .rec_ras_restore_ret_addr (env_restore_ret_addr)
  );

  // INITIAL ADDRESS SLOTS
  // The slots have no reset. Their bits above the ones the environment
  // writes start at zero, which leaves the proof to learn less, and a read
  // of an unwritten slot is still caught through its free low bits.
  always_comb begin
    if (!started) begin
      for (int e = 0; e < ENTRIES; e++) assume (u_ras.pushed_addr[e][XLEN-1:4] == '0);
    end
  end

  // ENVIRONMENT UPDATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      oldest <= '0;
      count <= '0;
      restore_pending <= 1'b0;
      restore_pos <= '0;
      model_tos <= '0;
      for (int p = 0; p < RAS_DEPTH; p++) model_stack[p] <= '0;
    end else begin
      tos_t   tos;
      count_t remaining;

      // Committed stack follows the architectural rules, one block after
      // the other
      tos = model_tos;
      for (int b = 0; b < BLOCKS_PER_CYCLE; b++) begin
        if (commit_fire[b]) begin
          if (commit_pop[b]) tos = tos - 1'b1;
          if (commit_push[b]) begin
            tos = tos + 1'b1;
            model_stack[tos] <= addr_t'(commit_ret_addr[b]);
          end
        end
      end
      oldest <= at(oldest, commit_count);
      model_tos <= tos;

      remaining = count - commit_count + op_count;
      for (int b = 0; b < BLOCKS_PER_CYCLE; b++) begin
        if (op_fire[b]) begin
          block_push[op_pos[b]] <= env_op_push[b];
          block_pop[op_pos[b]] <= env_op_pop[b];
          block_ret_addr[op_pos[b]] <= addr_t'(env_op_ret_addr[b]);
          block_younger[op_pos[b]] <= b == 1;
        end
      end

      // A restore keeps blocks up to the redirecting one and gives it a new op
      if (restore_pending) begin
        block_push[restore_idx] <= env_restore_push;
        block_pop[restore_idx] <= env_restore_pop;
        block_ret_addr[restore_idx] <= addr_t'(env_restore_ret_addr);
        remaining = count_t'(restore_pos) + 1'b1 - commit_count;
      end
      count <= remaining;

      restore_pending <= read_fire;
      if (read_fire) restore_pos <= pos_t'(count_t'(env_pick) - commit_count);
    end
  end

  // EXPECTED VIEW
  // The committed stack with every op in flight replayed on top of it
  addr_t view_stack[RAS_DEPTH];
  tos_t  view_tos;

  always_comb begin
    view_stack = model_stack;
    view_tos   = model_tos;
    for (int i = 0; i < ENTRIES; i++) begin
      pos_t idx;
      idx = at(oldest, count_t'(i));
      if (count_t'(i) < count) begin
        if (block_pop[idx]) view_tos = view_tos - 1'b1;
        if (block_push[idx]) begin
          view_tos = view_tos + 1'b1;
          view_stack[view_tos] = block_ret_addr[idx];
        end
      end
    end
  end

  // The younger block's top is the view after the older block's assumed op
  clw_pc_t younger_top;
  tos_t younger_tos;

  always_comb begin
    younger_tos = assumed_pop ? view_tos - 1'b1 : view_tos;
    younger_top = clw_pc_t'(view_stack[younger_tos]);
    if (assumed_push) younger_top = env_assumed.ret_addr;
  end

  always_comb begin
    if (started && rst_n) begin
      assert (u_ras.ras_obs_tos == view_tos);
      for (int p = 0; p < RAS_DEPTH; p++) begin
        assert (u_ras.ras_obs_stack[p] == clw_pc_t'(view_stack[p]));
      end
      assert (ras_bp_top[0] == clw_pc_t'(view_stack[view_tos]));
      assert (ras_bp_top[1] == younger_top);
    end
  end

  // REACHED CASES
  always_comb begin
    if (started && rst_n) begin
      cover (op_fire[1] && env_push && env_pop_second);
      cover (op_fire[1] && env_pop && env_push_second);
      cover (op_fire[1] && env_pop && ras_bp_top[1] != ras_bp_top[0]);
      cover (commit_fire[1] && commit_push[0] && commit_pop[1]);
      for (int e = 0; e < ENTRIES; e++) begin
        cover (restore_pending && restore_idx == pos_t'(e) && block_younger[e]);
        cover (restore_pending && restore_idx == pos_t'(e) && commit_fire[1] && restore_pos == 1'b1);
      end
    end
  end

endmodule
