// Assertions on the return stack checkpoints and their restore.
module clw_ras_checker
  import clw_pkg::*;
#(
    parameter int unsigned RAS_DEPTH = 32,
    parameter int unsigned TOS_WIDTH = 5
) (
    input logic                                    clk,
    input logic                                    rst_n,
    // Lint without --assert does not count reads inside assertions.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic             [BLOCKS_PER_CYCLE-1:0] bp_ras_ckpt_valid_s2,
    input clw_ftq_idx_t     [BLOCKS_PER_CYCLE-1:0] bp_ras_ckpt_idx_s2,
    input clw_ras_op_t      [BLOCKS_PER_CYCLE-1:0] bp_ras_op_s2,
    input clw_assumed_end_t                        bp_ras_assumed_s2,
    input clw_pc_t          [BLOCKS_PER_CYCLE-1:0] ras_bp_top,
    input logic                                    rec_ras_restore_valid,
    input logic                                    rec_ras_restore_committed,
    input clw_ftq_idx_t                            rec_ras_restore_idx,
    input logic                                    rec_ras_restore_push,
    input logic                                    rec_ras_restore_pop,
    input clw_pc_t                                 rec_ras_restore_ret_addr,
    input logic             [       TOS_WIDTH-1:0] committed_tos_next,
    input logic             [       TOS_WIDTH-1:0] ras_obs_tos,
    input clw_pc_t                                 ras_obs_stack            [RAS_DEPTH]
    /* verilator lint_on UNUSEDSIGNAL */
);

  typedef logic [TOS_WIDTH-1:0] tos_t;

  function automatic clw_ftq_idx_t idx_next(clw_ftq_idx_t idx);
    return (idx == clw_ftq_idx_t'(FTQ_ENTRIES - 1)) ? '0 : idx + 1'b1;
  endfunction

  logic active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) active_q <= 1'b0;
    else active_q <= 1'b1;
  end

  // SHADOW VIEWS
  // Every checkpoint write records the whole stack as seen at that moment,
  // and a restore must bring back exactly that view plus the block's op.
  clw_pc_t shadow_stack[FTQ_ENTRIES][RAS_DEPTH];
  tos_t shadow_tos[FTQ_ENTRIES];
  logic [FTQ_ENTRIES-1:0] shadow_valid;
  clw_pc_t expect_stack[RAS_DEPTH];
  tos_t expect_tos;
  logic expect_view;
  logic expect_committed;
  tos_t expect_committed_tos;

  // The older block sees the view as it stands, and the younger the view
  // after the older block's assumed op.
  logic assumed_push;
  logic assumed_pop;
  clw_pc_t block_stack[BLOCKS_PER_CYCLE][RAS_DEPTH];
  tos_t block_tos[BLOCKS_PER_CYCLE];

  assign assumed_push = bp_ras_assumed_s2.valid && bp_ras_assumed_s2.taken && clw_cti_push(
      bp_ras_assumed_s2.kind
  );
  assign assumed_pop = bp_ras_assumed_s2.valid && bp_ras_assumed_s2.taken && clw_cti_pop(
      bp_ras_assumed_s2.kind
  );

  always_comb begin
    tos_t tos;
    block_stack[0] = ras_obs_stack;
    block_tos[0] = ras_obs_tos;
    block_stack[1] = ras_obs_stack;
    tos = ras_obs_tos;
    if (assumed_pop) tos = tos - 1'b1;
    if (assumed_push) begin
      tos = tos + 1'b1;
      block_stack[1][tos] = bp_ras_assumed_s2.ret_addr;
    end
    block_tos[1] = tos;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid <= '0;
      expect_view <= 1'b0;
      expect_committed <= 1'b0;
      expect_committed_tos <= '0;
      expect_tos <= '0;
    end else begin
      expect_view <= 1'b0;
      expect_committed <= 1'b0;
      if (rec_ras_restore_valid && rec_ras_restore_committed) begin
        expect_committed <= 1'b1;
        expect_committed_tos <= committed_tos_next;
      end else if (rec_ras_restore_valid && shadow_valid[rec_ras_restore_idx]) begin
        tos_t tos;
        expect_view <= 1'b1;
        tos = shadow_tos[rec_ras_restore_idx];
        for (int p = 0; p < RAS_DEPTH; p++) begin
          expect_stack[p] <= shadow_stack[rec_ras_restore_idx][p];
        end
        if (rec_ras_restore_pop) tos = tos - 1'b1;
        if (rec_ras_restore_push) begin
          tos = tos + 1'b1;
          expect_stack[tos] <= rec_ras_restore_ret_addr;
        end
        expect_tos <= tos;
      end
      for (int b = 0; b < BLOCKS_PER_CYCLE; b++) begin
        if (bp_ras_ckpt_valid_s2[b]) begin
          shadow_valid[bp_ras_ckpt_idx_s2[b]] <= 1'b1;
          shadow_tos[bp_ras_ckpt_idx_s2[b]]   <= block_tos[b];
          for (int p = 0; p < RAS_DEPTH; p++) begin
            shadow_stack[bp_ras_ckpt_idx_s2[b]][p] <= block_stack[b][p];
          end
        end
      end
    end
  end

  logic view_match;

  always_comb begin
    view_match = (ras_obs_tos == expect_tos);
    for (int p = 0; p < RAS_DEPTH; p++) begin
      if (ras_obs_stack[p] != expect_stack[p]) view_match = 1'b0;
    end
  end

  // RESTORE
  a_restore_exact :
  assert property (@(posedge clk) disable iff (!active_q) expect_view |-> view_match)
  else $error("return stack restore differs from the checkpointed view");

  a_restore_committed :
  assert property (@(posedge clk) disable iff (!active_q)
    expect_committed |-> ras_obs_tos == expect_committed_tos)
  else $error("return stack flush restore did not take the committed pointer");

  // LINKS
  for (genvar b = 0; b < BLOCKS_PER_CYCLE; b++) begin : g_block
    a_op_has_checkpoint :
    assert property (@(posedge clk) disable iff (!active_q)
      bp_ras_op_s2[b].valid |-> bp_ras_ckpt_valid_s2[b] &&
        bp_ras_ckpt_idx_s2[b] == bp_ras_op_s2[b].ftq_idx)
    else $error("return stack op without the checkpoint of its block");

    a_top_matches_view :
    assert property (@(posedge clk) disable iff (!active_q)
      ras_bp_top[b] == block_stack[b][block_tos[b]])
    else $error("return stack top differs from the stack view");
  end

  // TWO BLOCKS
  a_younger_after_older :
  assert property (@(posedge clk) disable iff (!active_q)
    bp_ras_ckpt_valid_s2[1] |-> bp_ras_ckpt_valid_s2[0] &&
      bp_ras_ckpt_idx_s2[1] == idx_next(
      bp_ras_ckpt_idx_s2[0]
  ))
  else $error("younger return stack checkpoint does not follow the older block");

  a_younger_kept_as_assumed :
  assert property (@(posedge clk) disable iff (!active_q)
    bp_ras_op_s2[1].valid |-> bp_ras_op_s2[0].valid &&
      bp_ras_op_s2[0].push == assumed_push && bp_ras_op_s2[0].pop == assumed_pop &&
      (!assumed_push || bp_ras_op_s2[0].ret_addr == bp_ras_assumed_s2.ret_addr))
  else $error("younger return stack op kept behind an older op that differs from its assumption");

  c_restore :
  cover property (@(posedge clk) disable iff (!active_q) expect_view);

endmodule

bind clw_ras clw_ras_checker u_ras_checker (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .bp_ras_ckpt_valid_s2     (bp_ras_ckpt_valid_s2),
    .bp_ras_ckpt_idx_s2       (bp_ras_ckpt_idx_s2),
    .bp_ras_op_s2             (bp_ras_op_s2),
    .bp_ras_assumed_s2        (bp_ras_assumed_s2),
    .ras_bp_top               (ras_bp_top),
    .rec_ras_restore_valid    (rec_ras_restore_valid),
    .rec_ras_restore_committed(rec_ras_restore_committed),
    .rec_ras_restore_idx      (rec_ras_restore_idx),
    .rec_ras_restore_push     (rec_ras_restore_push),
    .rec_ras_restore_pop      (rec_ras_restore_pop),
    .rec_ras_restore_ret_addr (rec_ras_restore_ret_addr),
    .committed_tos_next       (committed_tos_next),
    .ras_obs_tos              (ras_obs_tos),
    .ras_obs_stack            (ras_obs_stack)
);
