// Predictor pipeline from s0 to s2 with override and speculative history.
module clw_bp
  import clw_pkg::*;
#(
    parameter int unsigned USEFUL_RESET_PERIOD = 4096
) (
    input logic    clk,
    input logic    rst_n,
    input clw_pc_t boot_pc,

    // INIT SWEEP
    input  logic ifu_init_done,
    output logic btb_ifu_init_done,
    output logic tage_ifu_init_done,

    // FTQ ALLOCATION
    output clw_ftq_alloc_pair_t bp_ftq_alloc_s0,
    input  clw_ftq_idx_t        ftq_bp_alloc_idx,
    input  clw_block_count_t    ftq_bp_room,

    // FINAL PREDICTION
    output clw_ftq_pred_t    [BLOCKS_PER_CYCLE-1:0] bp_ftq_pred_s2,
    output clw_ras_op_t      [BLOCKS_PER_CYCLE-1:0] bp_ras_op_s2,
    output clw_assumed_end_t                        bp_ras_assumed_s2,
    // The younger block's top is unused while it stays idle.
    /* verilator lint_off UNUSEDSIGNAL */
    input  clw_pc_t          [BLOCKS_PER_CYCLE-1:0] ras_bp_top,
    /* verilator lint_on UNUSEDSIGNAL */

    // TRAINING
    input  logic             [BLOCKS_PER_CYCLE-1:0] ftq_bp_update_valid,
    input  clw_bp_update_t   [BLOCKS_PER_CYCLE-1:0] ftq_bp_update,
    output clw_block_count_t                        bp_ftq_update_take,
    input  clw_bp_commit_t   [BLOCKS_PER_CYCLE-1:0] ftq_bp_commit,
    input  clw_btb_fix_t                            ftq_bp_fix,

    // RECOVERY
    input clw_bp_restart_t rec_bp_restart,
    input logic            rec_bp_hold,

    output logic perf_override
);

  typedef struct packed {
    clw_ftq_idx_t ftq_idx;
    clw_pc_t pc;
    clw_hist_ckpt_t ckpt;
    logic [2*TAGE_TABLES-1:0] drop;  // oldest history bits of each table
    logic assumed_taken;  // s0 followed a micro-BTB hit
    clw_offset_t assumed_end;
    clw_cti_kind_e assumed_kind;
    clw_pc_t assumed_target;
  } block_t;

  localparam clw_offset_t LAST_OFFSET = 5'd15;

  // OBSERVATION POINTS
  // Read only by the bound checker and the testbench.
  /* verilator lint_off UNUSEDSIGNAL */
  logic bp_obs_restart_s0;
  clw_pc_t bp_obs_start_pc_s0;
  logic [GHIST_MAX_LENGTH-1:0] bp_obs_ghist_s0;
  logic [PATH_WIDTH-1:0] bp_obs_path_s0;
  /* verilator lint_on UNUSEDSIGNAL */

  // S0 SIGNALS
  clw_pc_t npc_bp_pc_s0;
  logic npc_bp_hit_s0;
  clw_offset_t npc_bp_end_s0;
  clw_cti_kind_e npc_bp_kind_s0;
  clw_pc_t npc_bp_target_s0;
  logic [PATH_WIDTH-1:0] npc_bp_branch_s0;
  clw_hist_ckpt_t ghist_bp_ckpt_s0;
  logic [2*TAGE_TABLES-1:0] ghist_bp_drop_s0;
  logic [GHIST_BUFFER_BITS-1:0] ghist_bp_buffer;

  logic restart;
  logic force_update;
  logic read_s0;  // s0 owns the SRAM ports this cycle
  logic alloc_s0;

  // S1 AND S2 SIGNALS
  logic s1_valid_q;
  block_t s1_q;
  logic btb_bp_hit_s1;
  logic [1:0] btb_bp_way_s1;
  clw_slot_t [BTB_SLOTS-1:0] btb_bp_slots_s1;

  logic s2_valid_q;
  block_t s2_q;
  logic s2_btb_hit_q;
  logic [1:0] s2_btb_way_q;
  clw_slot_t [BTB_SLOTS-1:0] s2_slots_q;
  clw_tage_pred_t [BTB_SLOTS-1:0] tage_bp_pred_s2;
  clw_tage_meta_t tage_bp_meta_s2;

  logic live_s2;
  logic override_s2;
  clw_pc_t window_s2;
  clw_pc_t sequential_s2;
  logic [BTB_SLOTS-1:0] slot_seen_s2;
  logic [BTB_SLOTS-1:0] slot_taken_s2;
  clw_pc_t [BTB_SLOTS-1:0] slot_target_s2;
  logic [BTB_SLOTS-1:0] slot_differs_s2;  // taking this slot would override s0
  logic keep_s2;  // the BTB missed and the micro-BTB block stands
  clw_pc_t keep_target_s2;
  logic keep_differs_s2;
  logic taken_index_s2;
  logic taken_s2;
  clw_offset_t end_s2;
  clw_cti_kind_e kind_s2;
  clw_pc_t target_s2;
  logic [PATH_WIDTH-1:0] branch_s2;  // b[16:1]
  clw_pc_t return_pc_s2;

  // LOOP AND INDIRECT PREDICTORS
  clw_loop_pred_t [BTB_SLOTS-1:0] loop_bp_pred_s2;
  logic [BTB_SLOTS-1:0] direction_s2;  // conditional slot direction after the loop override
  logic ittage_bp_hit_s2;
  clw_pc_t ittage_bp_target_s2;
  clw_ittage_meta_t ittage_bp_meta_s2;
  logic ittage_bp_update_ready;
  logic ittage_bp_force;

  // CORRECTOR SIGNALS
  logic [BTB_SLOTS-1:0] tage_dir_s2;
  logic [BTB_SLOTS-1:0][1:0] tage_conf_s2;
  logic [BTB_SLOTS-1:0] sc_bp_reverse_s2;
  clw_sc_meta_t sc_bp_meta_s2;
  logic sc_bp_update_ready;
  logic sc_bp_force;
  // The BTB sweep is the longer one, so ifu_init_done already waits for the
  // corrector. Its checker asserts that no read comes earlier.
  /* verilator lint_off UNUSEDSIGNAL */
  logic sc_ifu_init_done;
  /* verilator lint_on UNUSEDSIGNAL */

  // UPDATE SIGNALS
  logic update_ready;
  logic update_fire;
  logic btb_bp_update_ready;
  logic tage_bp_update_ready;
  logic btb_bp_insert;
  logic btb_bp_insert_slot;
  logic btb_bp_force;
  logic tage_bp_force;
  // Only the unit benches watch the busy flag.
  /* verilator lint_off UNUSEDSIGNAL */
  logic tage_bp_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  // S0 CONTROL
  // s0 gives its SRAM cycle to an update that has waited too long. A restart
  // or an override replaces the s0 block, which then allocates nothing. The
  // override comes too late to free the banks, the restart does not.
  assign restart = ifu_init_done && rec_bp_restart.valid;
  assign force_update = btb_bp_force || tage_bp_force || ittage_bp_force || sc_bp_force;
  assign read_s0 = ifu_init_done && ftq_bp_room != '0 && !rec_bp_hold && !force_update && !restart;
  assign alloc_s0 = read_s0 && !override_s2;

  // One block a search, as A with its checkpoint row in the younger place
  always_comb begin
    bp_ftq_alloc_s0 = '0;
    bp_ftq_alloc_s0.count = clw_block_count_t'(alloc_s0);
    bp_ftq_alloc_s0.start_pc[0] = npc_bp_pc_s0;
    bp_ftq_alloc_s0.ckpt[1].valid = alloc_s0;
    bp_ftq_alloc_s0.ckpt[1].ftq_idx = ftq_bp_alloc_idx;
    bp_ftq_alloc_s0.ckpt[1].ckpt = ghist_bp_ckpt_s0;
  end

  // MICRO-BTB
  // The predictor takes one block a cycle, so it reads search A alone and
  // trains through the older record only.
  /* verilator lint_off UNUSEDSIGNAL */
  clw_pc_t [BLOCKS_PER_CYCLE-1:0] npc_bp_pair_pc_s0;
  logic [BLOCKS_PER_CYCLE-1:0] npc_bp_pair_hit_s0;
  clw_offset_t [BLOCKS_PER_CYCLE-1:0] npc_bp_pair_end_s0;
  clw_cti_kind_e [BLOCKS_PER_CYCLE-1:0] npc_bp_pair_kind_s0;
  clw_pc_t [BLOCKS_PER_CYCLE-1:0] npc_bp_pair_target_s0;
  logic [BLOCKS_PER_CYCLE-1:0][PATH_WIDTH-1:0] npc_bp_pair_branch_s0;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BLOCKS_PER_CYCLE-1:0] npc_train_s2;
  clw_pc_t [BLOCKS_PER_CYCLE-1:0] npc_train_pc_s2;
  logic [BLOCKS_PER_CYCLE-1:0] npc_train_taken_s2;
  clw_offset_t [BLOCKS_PER_CYCLE-1:0] npc_train_end_s2;
  clw_cti_kind_e [BLOCKS_PER_CYCLE-1:0] npc_train_kind_s2;
  clw_pc_t [BLOCKS_PER_CYCLE-1:0] npc_train_target_s2;

  always_comb begin
    npc_train_s2 = '0;
    npc_train_pc_s2 = '0;
    npc_train_taken_s2 = '0;
    npc_train_end_s2 = '0;
    npc_train_kind_s2 = {BLOCKS_PER_CYCLE{CTI_NONE}};
    npc_train_target_s2 = '0;
    npc_train_s2[0] = live_s2;
    npc_train_pc_s2[0] = s2_q.pc;
    npc_train_taken_s2[0] = taken_s2;
    npc_train_end_s2[0] = end_s2;
    npc_train_kind_s2[0] = kind_s2;
    npc_train_target_s2[0] = target_s2;
  end

  clw_npc u_npc (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ifu_init_done         (ifu_init_done),
      .boot_pc               (boot_pc),
      .bp_npc_restart        (restart),
      .bp_npc_restart_pc     (rec_bp_restart.pc),
      .bp_npc_override_s2    (override_s2),
      .bp_npc_override_pc_s2 (target_s2),
      .bp_npc_advance_s0     (clw_block_count_t'(alloc_s0)),
      .npc_bp_pc_s0          (npc_bp_pair_pc_s0),
      .npc_bp_hit_s0         (npc_bp_pair_hit_s0),
      .npc_bp_end_s0         (npc_bp_pair_end_s0),
      .npc_bp_kind_s0        (npc_bp_pair_kind_s0),
      .npc_bp_target_s0      (npc_bp_pair_target_s0),
      .npc_bp_branch_s0      (npc_bp_pair_branch_s0),
      .bp_npc_train_s2       (npc_train_s2),
      .bp_npc_train_pc_s2    (npc_train_pc_s2),
      .bp_npc_train_taken_s2 (npc_train_taken_s2),
      .bp_npc_train_end_s2   (npc_train_end_s2),
      .bp_npc_train_kind_s2  (npc_train_kind_s2),
      .bp_npc_train_target_s2(npc_train_target_s2),
      .bp_npc_fix            (ftq_bp_fix.valid),
      .bp_npc_fix_pc         (ftq_bp_fix.start_pc),
      .bp_npc_fix_end        (ftq_bp_fix.offset)
  );

  assign npc_bp_pc_s0 = npc_bp_pair_pc_s0[0];
  assign npc_bp_hit_s0 = npc_bp_pair_hit_s0[0];
  assign npc_bp_end_s0 = npc_bp_pair_end_s0[0];
  assign npc_bp_kind_s0 = npc_bp_pair_kind_s0[0];
  assign npc_bp_target_s0 = npc_bp_pair_target_s0[0];
  assign npc_bp_branch_s0 = npc_bp_pair_branch_s0[0];

  // HISTORY
  clw_ghist u_ghist (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .bp_ghist_restart          (restart),
      .bp_ghist_restart_committed(rec_bp_restart.use_committed),
      .bp_ghist_restart_taken    (rec_bp_restart.apply_taken),
      .bp_ghist_restart_ckpt     (rec_bp_restart.ckpt),
      .bp_ghist_restart_branch   (rec_bp_restart.branch_pc[16:1]),
      .bp_ghist_restart_target   (rec_bp_restart.target[16:1]),
      .bp_ghist_override_s2      (override_s2),
      .bp_ghist_ckpt_s2          (s2_q.ckpt),
      .bp_ghist_drop_s2          (s2_q.drop),
      .bp_ghist_taken_s2         (taken_s2),
      .bp_ghist_branch_s2        (branch_s2),
      .bp_ghist_target_s2        (target_s2[16:1]),
      .bp_ghist_taken_s0         (alloc_s0 && npc_bp_hit_s0),
      .bp_ghist_branch_s0        (npc_bp_branch_s0),
      .bp_ghist_target_s0        (npc_bp_target_s0[16:1]),
      .ftq_bp_commit             (ftq_bp_commit),
      .ghist_bp_ckpt_s0          (ghist_bp_ckpt_s0),
      .ghist_bp_drop_s0          (ghist_bp_drop_s0),
      .ghist_bp_buffer           (ghist_bp_buffer)
  );

  // TABLES
  // Copy B of the BTB and the indirect tables is not read, and the second
  // block of an update pair is never offered, while the search takes one
  // block a cycle.
  clw_block_count_t btb_update_take;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BLOCKS_PER_CYCLE-1:0] btb_pair_insert;
  logic [BLOCKS_PER_CYCLE-1:0] btb_pair_insert_slot;
  logic btb_copy_b_hit_s1;
  logic [1:0] btb_copy_b_way_s1;
  clw_slot_t [BTB_SLOTS-1:0] btb_copy_b_slots_s1;
  /* verilator lint_on UNUSEDSIGNAL */

  clw_btb u_btb (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .btb_ifu_init_done     (btb_ifu_init_done),
      .bp_btb_req_s0         (read_s0),
      .bp_btb_pc_s0          (npc_bp_pc_s0),
      .bp_btb_pc_s1          (s1_q.pc),
      .btb_bp_hit_s1         (btb_bp_hit_s1),
      .btb_bp_way_s1         (btb_bp_way_s1),
      .btb_bp_slots_s1       (btb_bp_slots_s1),
      .bp_btb_copy_b_req_s0  (1'b0),
      .bp_btb_copy_b_pc_s0   ('0),
      .bp_btb_copy_b_pc_s1   ('0),
      .btb_bp_copy_b_hit_s1  (btb_copy_b_hit_s1),
      .btb_bp_copy_b_way_s1  (btb_copy_b_way_s1),
      .btb_bp_copy_b_slots_s1(btb_copy_b_slots_s1),
      .bp_btb_update         ({1'b0, update_fire}),
      .ftq_bp_update_valid   ({1'b0, ftq_bp_update_valid[0]}),
      .ftq_bp_update         ({clw_bp_update_t'(0), ftq_bp_update[0]}),
      .ftq_btb_fix           (ftq_bp_fix),
      .btb_bp_update_take    (btb_update_take),
      .btb_bp_insert         (btb_pair_insert),
      .btb_bp_insert_slot    (btb_pair_insert_slot),
      .btb_bp_force          (btb_bp_force)
  );

  assign btb_bp_update_ready = btb_update_take != '0;
  assign btb_bp_insert = btb_pair_insert[0];
  assign btb_bp_insert_slot = btb_pair_insert_slot[0];

  clw_tage #(
      .USEFUL_RESET_PERIOD(USEFUL_RESET_PERIOD)
  ) u_tage (
      .clk                 (clk),
      .rst_n               (rst_n),
      .tage_ifu_init_done  (tage_ifu_init_done),
      .bp_tage_req_s0      (read_s0),
      .bp_tage_pc_s0       (npc_bp_pc_s0),
      .bp_tage_hist_s0     (ghist_bp_ckpt_s0),
      .bp_tage_valid_s1    (s1_valid_q),
      .tage_bp_pred_s2     (tage_bp_pred_s2),
      .tage_bp_meta_s2     (tage_bp_meta_s2),
      .bp_tage_update      (update_fire),
      .ftq_bp_update       (ftq_bp_update[0]),
      .btb_bp_insert       (btb_bp_insert),
      .btb_bp_insert_slot  (btb_bp_insert_slot),
      .tage_bp_update_ready(tage_bp_update_ready),
      .tage_bp_force       (tage_bp_force),
      .tage_bp_busy        (tage_bp_busy)
  );

  // LOOP PREDICTOR
  // The one block of a cycle is the older of every stage and the younger
  // stays idle, so the block's overlay step does not sit behind the idle
  // block's assumed step. It updates as the first of a pair.
  logic [BLOCKS_PER_CYCLE-1:0] loop_valid_s0;
  clw_pc_t [BLOCKS_PER_CYCLE-1:0] loop_pc_s0;
  logic [BLOCKS_PER_CYCLE-1:0] loop_valid_s1;
  logic [BLOCKS_PER_CYCLE-1:0] loop_btb_hit_s1;
  clw_slot_t [BLOCKS_PER_CYCLE-1:0][BTB_SLOTS-1:0] loop_slots_s1;
  // The younger block's predictions are unused while it stays idle.
  /* verilator lint_off UNUSEDSIGNAL */
  clw_loop_pred_t [BLOCKS_PER_CYCLE-1:0][BTB_SLOTS-1:0] loop_pair_pred_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BLOCKS_PER_CYCLE-1:0] loop_live_s2;
  clw_ftq_idx_t [BLOCKS_PER_CYCLE-1:0] loop_ftq_idx_s2;
  logic [BLOCKS_PER_CYCLE-1:0][BTB_SLOTS-1:0] loop_taken_s2;
  clw_bp_update_t [BLOCKS_PER_CYCLE-1:0] loop_update;

  assign loop_valid_s0 = {1'b0, alloc_s0};
  assign loop_pc_s0 = {clw_pc_t'(0), npc_bp_pc_s0};
  assign loop_valid_s1 = {1'b0, s1_valid_q};
  assign loop_btb_hit_s1 = {1'b0, btb_bp_hit_s1};
  assign loop_slots_s1 = {{BTB_SLOTS{clw_slot_t'(0)}}, btb_bp_slots_s1};
  assign loop_bp_pred_s2 = loop_pair_pred_s2[0];
  assign loop_live_s2 = {1'b0, live_s2};
  assign loop_ftq_idx_s2 = {clw_ftq_idx_t'(0), s2_q.ftq_idx};
  assign loop_taken_s2 = {BTB_SLOTS'(0), slot_taken_s2};
  assign loop_update = {clw_bp_update_t'(0), ftq_bp_update[0]};

  clw_loop u_loop (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .bp_loop_valid_s0         (loop_valid_s0),
      .bp_loop_pc_s0            (loop_pc_s0),
      .bp_loop_valid_s1         (loop_valid_s1),
      .btb_bp_hit_s1            (loop_btb_hit_s1),
      .btb_bp_slots_s1          (loop_slots_s1),
      .loop_bp_pred_s2          (loop_pair_pred_s2),
      .bp_loop_assumed_s2       ('0),
      .bp_loop_live_s2          (loop_live_s2),
      .bp_loop_ftq_idx_s2       (loop_ftq_idx_s2),
      .bp_loop_taken_s2         (loop_taken_s2),
      .bp_loop_update           ({1'b0, update_fire}),
      .ftq_bp_update            (loop_update),
      .bp_loop_restart          (restart),
      .bp_loop_restart_committed(rec_bp_restart.use_committed),
      .bp_loop_restart_idx      (rec_bp_restart.ftq_idx),
      .bp_loop_restart_end      (rec_bp_restart.end_offset),
      .bp_loop_restart_taken    (rec_bp_restart.apply_taken),
      .bp_loop_restart_dropped  (rec_bp_restart.drop_block)
  );

  // INDIRECT PREDICTOR
  clw_block_count_t ittage_update_take;
  /* verilator lint_off UNUSEDSIGNAL */
  logic ittage_copy_b_hit_s2;
  clw_pc_t ittage_copy_b_target_s2;
  clw_ittage_meta_t ittage_copy_b_meta_s2;
  /* verilator lint_on UNUSEDSIGNAL */

  clw_ittage u_ittage (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .bp_ittage_req_s0          (read_s0),
      .bp_ittage_valid_s0        (alloc_s0),
      .bp_ittage_pc_s0           (npc_bp_pc_s0),
      .bp_ittage_hist_s0         (ghist_bp_ckpt_s0),
      .bp_ittage_valid_s1        (s1_valid_q),
      .ittage_bp_hit_s2          (ittage_bp_hit_s2),
      .ittage_bp_target_s2       (ittage_bp_target_s2),
      .ittage_bp_meta_s2         (ittage_bp_meta_s2),
      .bp_ittage_copy_b_req_s0   (1'b0),
      .bp_ittage_copy_b_valid_s0 (1'b0),
      .bp_ittage_copy_b_pc_s0    ('0),
      .bp_ittage_copy_b_hist_s0  ('0),
      .bp_ittage_copy_b_valid_s1 (1'b0),
      .ittage_bp_copy_b_hit_s2   (ittage_copy_b_hit_s2),
      .ittage_bp_copy_b_target_s2(ittage_copy_b_target_s2),
      .ittage_bp_copy_b_meta_s2  (ittage_copy_b_meta_s2),
      .bp_ittage_update          ({1'b0, update_fire}),
      .ftq_bp_update_valid       ({1'b0, ftq_bp_update_valid[0]}),
      .ftq_bp_update             ({clw_bp_update_t'(0), ftq_bp_update[0]}),
      .ittage_bp_update_take     (ittage_update_take),
      .ittage_bp_force           (ittage_bp_force)
  );

  assign ittage_bp_update_ready = ittage_update_take != '0;

  // STATISTICAL CORRECTOR
  always_comb begin
    for (int s = 0; s < BTB_SLOTS; s++) begin
      tage_dir_s2[s]  = tage_bp_pred_s2[s].taken;
      tage_conf_s2[s] = tage_bp_pred_s2[s].conf;
    end
  end

  clw_sc u_sc (
      .clk               (clk),
      .rst_n             (rst_n),
      .sc_ifu_init_done  (sc_ifu_init_done),
      .bp_sc_req_s0      (read_s0),
      .bp_sc_pc_s0       (npc_bp_pc_s0),
      .bp_sc_ckpt_s0     (ghist_bp_ckpt_s0),
      .bp_sc_advance_s1  (s1_valid_q),
      .tage_sc_dir_s2    (tage_dir_s2),
      .tage_sc_conf_s2   (tage_conf_s2),
      .sc_bp_reverse_s2  (sc_bp_reverse_s2),
      .sc_bp_meta_s2     (sc_bp_meta_s2),
      .bp_sc_update      (update_fire),
      .ftq_bp_update     (ftq_bp_update[0]),
      .sc_bp_update_ready(sc_bp_update_ready),
      .sc_bp_force       (sc_bp_force)
  );

  assign update_ready = ifu_init_done && btb_bp_update_ready && tage_bp_update_ready
      && ittage_bp_update_ready && sc_bp_update_ready;
  assign update_fire = ftq_bp_update_valid[0] && update_ready;
  assign bp_ftq_update_take = clw_block_count_t'(update_fire);

  // S1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= alloc_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_s0) begin
      s1_q.ftq_idx <= ftq_bp_alloc_idx;
      s1_q.pc <= npc_bp_pc_s0;
      s1_q.ckpt <= ghist_bp_ckpt_s0;
      s1_q.drop <= ghist_bp_drop_s0;
      s1_q.assumed_taken <= npc_bp_hit_s0;
      s1_q.assumed_end <= npc_bp_hit_s0 ? npc_bp_end_s0 : LAST_OFFSET;
      s1_q.assumed_kind <= npc_bp_hit_s0 ? npc_bp_kind_s0 : CTI_NONE;
      s1_q.assumed_target <= npc_bp_hit_s0 ? npc_bp_target_s0 :
          {npc_bp_pc_s0[XLEN-1:5] + 59'd1, 5'b0};
    end
  end

  // S2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q && !restart && !override_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      s2_q <= s1_q;
      s2_btb_hit_q <= btb_bp_hit_s1;
      s2_btb_way_q <= btb_bp_way_s1;
      s2_slots_q <= btb_bp_slots_s1;
    end
  end

  // BLOCK FORMATION
  assign live_s2 = s2_valid_q && !restart;
  assign window_s2 = {s2_q.pc[XLEN-1:5], 5'b0};
  assign sequential_s2 = {s2_q.pc[XLEN-1:5] + 59'd1, 5'b0};

  // The corrector may reverse TAGE, and a confident loop entry decides over both.
  always_comb begin
    for (int s = 0; s < BTB_SLOTS; s++) begin
      direction_s2[s] = loop_bp_pred_s2[s].confident ? loop_bp_pred_s2[s].taken :
          tage_dir_s2[s] ^ sc_bp_reverse_s2[s];
    end
  end

  // Each slot's target and its override compare are formed before the
  // directions are known, so the directions only pick one precomputed bit.
  always_comb begin
    for (int s = 0; s < BTB_SLOTS; s++) begin
      slot_seen_s2[s] = s2_btb_hit_q && s2_slots_q[s].valid &&
          (s2_slots_q[s].offset >= {1'b0, s2_q.pc[4:1]});
      if ((s2_slots_q[s].kind == CTI_RET) || (s2_slots_q[s].kind == CTI_RET_CALL)) begin
        slot_target_s2[s] = ras_bp_top[0];
      end else if (((s2_slots_q[s].kind == CTI_IND) || (s2_slots_q[s].kind == CTI_IND_CALL)) &&
                   ittage_bp_hit_s2) begin
        slot_target_s2[s] = ittage_bp_target_s2;
      end else begin
        slot_target_s2[s] = s2_slots_q[s].target;
      end
      slot_differs_s2[s] = !s2_q.assumed_taken || (s2_slots_q[s].offset != s2_q.assumed_end) ||
          (slot_target_s2[s] != s2_q.assumed_target);
    end
  end

  // MICRO-BTB BLOCK ON A BTB MISS
  // An unconditional micro-BTB block stands when the BTB misses, because the
  // miss says nothing about it. A conditional one is still overridden, since
  // a not-taken outcome inserts nothing into the BTB and the entry would
  // never be corrected.
  assign keep_s2 = !s2_btb_hit_q && s2_q.assumed_taken && (s2_q.assumed_kind != CTI_COND);

  always_comb begin
    if ((s2_q.assumed_kind == CTI_RET) || (s2_q.assumed_kind == CTI_RET_CALL)) begin
      keep_target_s2 = ras_bp_top[0];
    end else if (((s2_q.assumed_kind == CTI_IND) || (s2_q.assumed_kind == CTI_IND_CALL)) &&
                 ittage_bp_hit_s2) begin
      keep_target_s2 = ittage_bp_target_s2;
    end else begin
      keep_target_s2 = s2_q.assumed_target;
    end
  end

  assign keep_differs_s2 = keep_target_s2 != s2_q.assumed_target;

  always_comb begin
    for (int s = 0; s < BTB_SLOTS; s++) begin
      slot_taken_s2[s] = slot_seen_s2[s] && ((s2_slots_q[s].kind != CTI_COND) || direction_s2[s]);
    end
    taken_index_s2 = !(slot_taken_s2[0] &&
        (!slot_taken_s2[1] || (s2_slots_q[0].offset <= s2_slots_q[1].offset)));
    taken_s2 = keep_s2 || (|slot_taken_s2);
    if (keep_s2) begin
      end_s2 = s2_q.assumed_end;
      kind_s2 = s2_q.assumed_kind;
      target_s2 = keep_target_s2;
    end else begin
      end_s2 = taken_s2 ? s2_slots_q[taken_index_s2].offset : LAST_OFFSET;
      kind_s2 = taken_s2 ? s2_slots_q[taken_index_s2].kind : CTI_NONE;
      target_s2 = taken_s2 ? slot_target_s2[taken_index_s2] : sequential_s2;
    end
  end

  assign branch_s2 = end_s2[4] ? sequential_s2[16:1] : {s2_q.pc[16:5], end_s2[3:0]};
  assign return_pc_s2 = window_s2 + XLEN'({end_s2 + 5'd1, 1'b0});

  // OVERRIDE
  always_comb begin
    if (keep_s2) override_s2 = live_s2 && keep_differs_s2;
    else if (taken_s2) override_s2 = live_s2 && slot_differs_s2[taken_index_s2];
    else override_s2 = live_s2 && s2_q.assumed_taken;
  end
  assign perf_override = override_s2;

  // FINAL PREDICTION
  always_comb begin
    bp_ftq_pred_s2 = '0;  // the younger record stays idle
    bp_ftq_pred_s2[0].valid = live_s2;
    bp_ftq_pred_s2[0].ftq_idx = s2_q.ftq_idx;
    bp_ftq_pred_s2[0].drop_younger = override_s2;
    bp_ftq_pred_s2[0].end_offset = end_s2;
    bp_ftq_pred_s2[0].taken = taken_s2;
    bp_ftq_pred_s2[0].taken_kind = kind_s2;
    bp_ftq_pred_s2[0].target = target_s2;
    for (int s = 0; s < BTB_SLOTS; s++) begin
      bp_ftq_pred_s2[0].slots[s] = s2_slots_q[s];
      bp_ftq_pred_s2[0].slots[s].taken = slot_taken_s2[s];
    end
    bp_ftq_pred_s2[0].btb_hit = s2_btb_hit_q;
    bp_ftq_pred_s2[0].btb_way = s2_btb_way_q;
    bp_ftq_pred_s2[0].meta.tage = tage_bp_meta_s2;
    bp_ftq_pred_s2[0].meta.ittage = ittage_bp_meta_s2;
    bp_ftq_pred_s2[0].meta.sc = sc_bp_meta_s2;
  end

  // RETURN STACK OP
  // The one block of a cycle is the older, so its top never sits behind the
  // idle younger block's assumed op.
  always_comb begin
    bp_ras_op_s2 = '0;
    bp_ras_op_s2[0].valid = live_s2;
    bp_ras_op_s2[0].ftq_idx = s2_q.ftq_idx;
    bp_ras_op_s2[0].push = live_s2 && taken_s2 && clw_cti_push(kind_s2);
    bp_ras_op_s2[0].pop = live_s2 && taken_s2 && clw_cti_pop(kind_s2);
    bp_ras_op_s2[0].ret_addr = return_pc_s2;
  end

  assign bp_ras_assumed_s2 = '0;

  // OBSERVATION
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bp_obs_restart_s0 <= 1'b0;
    end else if (restart || alloc_s0) begin
      bp_obs_restart_s0 <= restart;
    end
  end

  assign bp_obs_start_pc_s0 = npc_bp_pc_s0;
  // The newest history bits are read here rather than in clw_ghist, so that
  // a synthesis of clw_ghist alone does not build 640 reads of the buffer.
  always_comb begin
    for (int k = 0; k < GHIST_MAX_LENGTH; k++) begin
      bp_obs_ghist_s0[k] = ghist_bp_buffer[ghist_bp_ckpt_s0.ptr-GHIST_PTR_WIDTH'(k)];
    end
  end
  assign bp_obs_path_s0 = ghist_bp_ckpt_s0.path;

endmodule
