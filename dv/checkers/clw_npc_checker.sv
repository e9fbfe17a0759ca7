// Assertions on the micro-BTB searches, its training and the PC register.
module clw_npc_checker
  import clw_pkg::*;
#(
    parameter int unsigned ENTRIES   = 32,
    parameter int unsigned TAG_WIDTH = 23
) (
    input logic clk,
    input logic rst_n,
    // Lint without --assert does not count reads inside assertions.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic ifu_init_done,
    input logic bp_npc_restart,
    input logic bp_npc_override_s2,
    input clw_pc_t bp_npc_override_pc_s2,
    input clw_block_count_t bp_npc_advance_s0,

    input clw_pc_t       [BLOCKS_PER_CYCLE-1:0] npc_bp_pc_s0,
    input logic          [BLOCKS_PER_CYCLE-1:0] npc_bp_hit_s0,
    input clw_offset_t   [BLOCKS_PER_CYCLE-1:0] npc_bp_end_s0,
    input clw_cti_kind_e [BLOCKS_PER_CYCLE-1:0] npc_bp_kind_s0,
    input clw_pc_t       [BLOCKS_PER_CYCLE-1:0] npc_bp_target_s0,

    input logic    [BLOCKS_PER_CYCLE-1:0] bp_npc_train_s2,
    input clw_pc_t [BLOCKS_PER_CYCLE-1:0] bp_npc_train_pc_s2,
    input logic    [BLOCKS_PER_CYCLE-1:0] bp_npc_train_taken_s2,
    input clw_pc_t [BLOCKS_PER_CYCLE-1:0] bp_npc_train_target_s2,

    input logic [BLOCKS_PER_CYCLE-1:0][ENTRIES-1:0] lookup_match,
    input logic [BLOCKS_PER_CYCLE-1:0][ENTRIES-1:0] train_match,
    input logic [ENTRIES-1:0] valid_q,
    input logic [ENTRIES-1:0][TAG_WIDTH-1:0] tag_q,
    input logic [BLOCKS_PER_CYCLE-1:0] train_q,
    input logic [BLOCKS_PER_CYCLE-1:0][TAG_WIDTH-1:0] train_tag_q,
    input logic [BLOCKS_PER_CYCLE-1:0] train_taken_q
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Assertions sample a flopped copy of reset, because a synchronous use of
  // rst_n itself trips the asynchronous-reset lint rule in the bound unit.
  logic active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Bits 4 to 0 of the start do not reach a sequential next PC.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic clw_pc_t next_pc(logic hit, clw_pc_t target, clw_pc_t pc);
    return hit ? target : {pc[XLEN-1:5] + 59'd1, 5'b0};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ONE ENTRY PER TAG
  // Both searches read the hit entry through an AND-OR tree, which needs at
  // most one matching tag. Two training records of one tag in a cycle are
  // the case that could write a tag twice.
  logic duplicate_tag;

  always_comb begin
    duplicate_tag = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      for (int j = i + 1; j < ENTRIES; j++) begin
        if (valid_q[i] && valid_q[j] && (tag_q[i] == tag_q[j])) duplicate_tag = 1'b1;
      end
    end
  end

  a_tags_unique :
  assert property (@(posedge clk) disable iff (!active_q) !duplicate_tag)
  else $error("two valid micro-BTB entries hold one tag");

  a_search_a_unique :
  assert property (@(posedge clk) disable iff (!active_q) $onehot0(lookup_match[0]))
  else $error("two micro-BTB entries match the search of A");

  a_search_b_unique :
  assert property (@(posedge clk) disable iff (!active_q) $onehot0(lookup_match[1]))
  else $error("two micro-BTB entries match the search of B");

  a_train_older_unique :
  assert property (@(posedge clk) disable iff (!active_q) $onehot0(train_match[0]))
  else $error("two micro-BTB entries match the older training record");

  a_train_younger_unique :
  assert property (@(posedge clk) disable iff (!active_q) $onehot0(train_match[1]))
  else $error("two micro-BTB entries match the younger training record");

  // SEARCHES
  a_b_start :
  assert property (@(posedge clk) disable iff (!active_q)
    ifu_init_done |-> npc_bp_pc_s0[1] == next_pc(
      npc_bp_hit_s0[0], npc_bp_target_s0[0], npc_bp_pc_s0[0]
  ))
  else $error("B does not start at A's next PC");

  a_target_even :
  assert property (@(posedge clk) disable iff (!active_q)
    ifu_init_done |-> !npc_bp_target_s0[0][0] && !npc_bp_target_s0[1][0])
  else $error("a micro-BTB target is odd");

  // The younger record is applied last, so its outcome is what a search of
  // its tag must see.
  for (genvar s = 0; s < BLOCKS_PER_CYCLE; s++) begin : g_forward
    a_younger_forward :
    assert property (@(posedge clk) disable iff (!active_q)
      ifu_init_done && train_q[1] && (train_tag_q[1] == npc_bp_pc_s0[s][TAG_WIDTH:1]) |->
        npc_bp_hit_s0[s] == train_taken_q[1])
    else $error("search %0d did not take the younger training record", s);

    a_older_forward :
    assert property (@(posedge clk) disable iff (!active_q)
      ifu_init_done && train_q[0] && (train_tag_q[0] == npc_bp_pc_s0[s][TAG_WIDTH:1]) &&
        !(train_q[1] && (train_tag_q[1] == npc_bp_pc_s0[s][TAG_WIDTH:1])) |->
        npc_bp_hit_s0[s] == train_taken_q[0])
    else $error("search %0d did not take the older training record", s);
  end

  // PC REGISTER
  logic step_q;
  clw_block_count_t step_count_q;
  clw_pc_t [BLOCKS_PER_CYCLE-1:0] step_next_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= 1'b0;
      step_count_q <= '0;
      step_next_q <= '0;
    end else begin
      step_q <= ifu_init_done && !bp_npc_restart && !bp_npc_override_s2;
      step_count_q <= bp_npc_advance_s0;
      step_next_q[0] <= npc_bp_pc_s0[1];
      step_next_q[1] <= next_pc(npc_bp_hit_s0[1], npc_bp_target_s0[1], npc_bp_pc_s0[1]);
    end
  end

  a_advance_range :
  assert property (@(posedge clk) disable iff (!active_q)
    bp_npc_advance_s0 <= clw_block_count_t'(BLOCKS_PER_CYCLE))
  else $error("bp_npc_advance_s0 is %0d", bp_npc_advance_s0);

  a_advance_one :
  assert property (@(posedge clk) disable iff (!active_q)
    step_q && (step_count_q == 2'd1) |-> npc_bp_pc_s0[0] == step_next_q[0])
  else $error("an advance of one did not take B's start");

  a_advance_two :
  assert property (@(posedge clk) disable iff (!active_q)
    step_q && (step_count_q == 2'd2) |-> npc_bp_pc_s0[0] == step_next_q[1])
  else $error("an advance of two did not take B's next PC");

  a_hold :
  assert property (@(posedge clk) disable iff (!active_q)
    ifu_init_done && !bp_npc_restart && !bp_npc_override_s2 && (bp_npc_advance_s0 == '0) |=>
      $stable(
      npc_bp_pc_s0[0]
  ))
  else $error("the PC register moved without a source");

  // TRAINING
  // A younger record is sent only when the older block does not override,
  // so in an override cycle it belongs to the overriding block.
  a_younger_not_dropped :
  assert property (@(posedge clk) disable iff (!active_q)
    bp_npc_override_s2 && bp_npc_train_s2[1] |-> bp_npc_override_pc_s2 == next_pc(
      bp_npc_train_taken_s2[1], bp_npc_train_target_s2[1], bp_npc_train_pc_s2[1]
  ))
  else $error("a younger training record arrived behind an older override");

  a_train_known :
  assert property (@(posedge clk) disable iff (!active_q) !$isunknown(bp_npc_train_s2))
  else $error("a micro-BTB training valid is unknown");

endmodule

bind clw_npc clw_npc_checker u_npc_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .ifu_init_done         (ifu_init_done),
    .bp_npc_restart        (bp_npc_restart),
    .bp_npc_override_s2    (bp_npc_override_s2),
    .bp_npc_override_pc_s2 (bp_npc_override_pc_s2),
    .bp_npc_advance_s0     (bp_npc_advance_s0),
    .npc_bp_pc_s0          (npc_bp_pc_s0),
    .npc_bp_hit_s0         (npc_bp_hit_s0),
    .npc_bp_end_s0         (npc_bp_end_s0),
    .npc_bp_kind_s0        (npc_bp_kind_s0),
    .npc_bp_target_s0      (npc_bp_target_s0),
    .bp_npc_train_s2       (bp_npc_train_s2),
    .bp_npc_train_pc_s2    (bp_npc_train_pc_s2),
    .bp_npc_train_taken_s2 (bp_npc_train_taken_s2),
    .bp_npc_train_target_s2(bp_npc_train_target_s2),
    .lookup_match          (lookup_match),
    .train_match           (train_match),
    .valid_q               (valid_q),
    .tag_q                 (tag_q),
    .train_q               (train_q),
    .train_tag_q           (train_tag_q),
    .train_taken_q         (train_taken_q)
);
