// The micro-BTB as the predictor drives it, with the younger record never valid.
module clw_npc_idle_younger
  import clw_pkg::*;
#(
    parameter logic YOUNGER_TAKEN = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic             ifu_init_done,
    input clw_pc_t          boot_pc,
    input logic             bp_npc_restart,
    input clw_pc_t          bp_npc_restart_pc,
    input logic             bp_npc_override_s2,
    input clw_pc_t          bp_npc_override_pc_s2,
    input clw_block_count_t bp_npc_advance_s0,

    output clw_pc_t       [BLOCKS_PER_CYCLE-1:0]                 npc_bp_pc_s0,
    output logic          [BLOCKS_PER_CYCLE-1:0]                 npc_bp_hit_s0,
    output clw_offset_t   [BLOCKS_PER_CYCLE-1:0]                 npc_bp_end_s0,
    output clw_cti_kind_e [BLOCKS_PER_CYCLE-1:0]                 npc_bp_kind_s0,
    output clw_pc_t       [BLOCKS_PER_CYCLE-1:0]                 npc_bp_target_s0,
    output logic          [BLOCKS_PER_CYCLE-1:0][PATH_WIDTH-1:0] npc_bp_branch_s0,

    // OLDER RECORD FREE, YOUNGER RECORD TIED AS IN THE PREDICTOR
    input logic                                 bp_npc_train_older_s2,
    input logic                                 bp_npc_train_older_taken_s2,
    input clw_pc_t       [BLOCKS_PER_CYCLE-1:0] bp_npc_train_pc_s2,
    input clw_offset_t   [BLOCKS_PER_CYCLE-1:0] bp_npc_train_end_s2,
    input clw_cti_kind_e [BLOCKS_PER_CYCLE-1:0] bp_npc_train_kind_s2,
    input clw_pc_t       [BLOCKS_PER_CYCLE-1:0] bp_npc_train_target_s2,

    input logic        bp_npc_fix,
    input clw_pc_t     bp_npc_fix_pc,
    input clw_offset_t bp_npc_fix_end
);

  clw_npc u_npc (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ifu_init_done         (ifu_init_done),
      .boot_pc               (boot_pc),
      .bp_npc_restart        (bp_npc_restart),
      .bp_npc_restart_pc     (bp_npc_restart_pc),
      .bp_npc_override_s2    (bp_npc_override_s2),
      .bp_npc_override_pc_s2 (bp_npc_override_pc_s2),
      .bp_npc_advance_s0     (bp_npc_advance_s0),
      .npc_bp_pc_s0          (npc_bp_pc_s0),
      .npc_bp_hit_s0         (npc_bp_hit_s0),
      .npc_bp_end_s0         (npc_bp_end_s0),
      .npc_bp_kind_s0        (npc_bp_kind_s0),
      .npc_bp_target_s0      (npc_bp_target_s0),
      .npc_bp_branch_s0      (npc_bp_branch_s0),
      .bp_npc_train_s2       ({1'b0, bp_npc_train_older_s2}),
      .bp_npc_train_pc_s2    (bp_npc_train_pc_s2),
      .bp_npc_train_taken_s2 ({YOUNGER_TAKEN, bp_npc_train_older_taken_s2}),
      .bp_npc_train_end_s2   (bp_npc_train_end_s2),
      .bp_npc_train_kind_s2  (bp_npc_train_kind_s2),
      .bp_npc_train_target_s2(bp_npc_train_target_s2),
      .bp_npc_fix            (bp_npc_fix),
      .bp_npc_fix_pc         (bp_npc_fix_pc),
      .bp_npc_fix_end        (bp_npc_fix_end)
  );

endmodule
