// Assertions on the predictor pipeline and its FTQ handshakes.
module clw_bp_checker
  import clw_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // Lint without --assert does not count reads inside assertions.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic ifu_init_done,

    input clw_ftq_alloc_pair_t                        alloc_pair,
    input clw_block_count_t                           ftq_bp_room,
    input clw_ftq_pred_t       [BLOCKS_PER_CYCLE-1:0] pred_pair,
    input clw_ras_op_t         [BLOCKS_PER_CYCLE-1:0] bp_ras_op_s2,
    input logic                [BLOCKS_PER_CYCLE-1:0] update_valid_pair,
    input clw_bp_update_t      [BLOCKS_PER_CYCLE-1:0] update_pair,
    input clw_block_count_t                           bp_ftq_update_take,
    input clw_bp_restart_t                            rec_bp_restart,
    input logic                                       rec_bp_hold,
    input logic                                       perf_override,

    input logic bp_obs_restart_s0,
    input clw_pc_t bp_obs_start_pc_s0,
    input logic [PATH_WIDTH-1:0] bp_obs_path_s0,

    input logic read_s0,
    input logic force_update,
    input logic copy_b_read_s0,

    input clw_block_count_t btb_update_take,
    input logic             tage_update_ready,
    input clw_block_count_t ittage_update_take,
    input logic             sc_update_ready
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

  // ONE BLOCK A CYCLE
  // The predictor takes one entry as A, writes one s2 record as the older
  // and takes one update until it predicts pairs.
  logic alloc_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  clw_ftq_pred_t bp_ftq_pred_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  logic ftq_bp_update_valid;
  clw_bp_update_t ftq_bp_update;

  assign alloc_valid = alloc_pair.count != '0;
  assign bp_ftq_pred_s2 = pred_pair[0];
  assign ftq_bp_update_valid = update_valid_pair[0];
  assign ftq_bp_update = update_pair[0];

  a_one_block :
  assert property (@(posedge clk) disable iff (!active_q)
    alloc_pair.count <= 2'd1 && !alloc_pair.ckpt[0].valid && alloc_pair.ckpt[1].valid == alloc_valid
        && !pred_pair[1].valid && bp_ftq_update_take <= 2'd1)
  else $error("clw_bp moved more than one block a cycle");

  // ALLOCATION
  a_alloc_not_full :
  assert property (@(posedge clk) disable iff (!active_q) alloc_valid |-> ftq_bp_room != '0)
  else $error("clw_bp allocated while the FTQ had no room");

  a_alloc_after_init :
  assert property (@(posedge clk) disable iff (!active_q) alloc_valid |-> ifu_init_done)
  else $error("clw_bp allocated before the init sweep ended");

  a_alloc_not_held :
  assert property (@(posedge clk) disable iff (!active_q) alloc_valid |-> !rec_bp_hold)
  else $error("clw_bp allocated under rec_bp_hold");

  a_alloc_not_restart :
  assert property (@(posedge clk) disable iff (!active_q) alloc_valid |-> !rec_bp_restart.valid)
  else $error("clw_bp allocated in a restart cycle");

  a_alloc_known :
  assert property (@(posedge clk) disable iff (!active_q) !$isunknown(
      alloc_valid
  ) && !$isunknown(
      bp_ftq_pred_s2.valid
  ))
  else $error("clw_bp valid is unknown");

  a_alloc_pc_known :
  assert property (@(posedge clk) disable iff (!active_q) alloc_valid |-> !$isunknown(
      alloc_pair.start_pc[0]
  ))
  else $error("clw_bp allocated an unknown start PC");

  // The history buffer reads rely on an even pointer.
  a_alloc_ptr_even :
  assert property (@(posedge clk) disable iff (!active_q)
    alloc_valid |-> !alloc_pair.ckpt[1].ckpt.ptr[0])
  else $error("odd history pointer in an allocation");

  a_restart_ptr_even :
  assert property (@(posedge clk) disable iff (!active_q)
    rec_bp_restart.valid && !rec_bp_restart.use_committed |-> !rec_bp_restart.ckpt.ptr[0])
  else $error("odd history pointer in a restart checkpoint");

  // UPDATE HANDSHAKE
  a_update_hold :
  assert property (@(posedge clk) disable iff (!active_q)
    ftq_bp_update_valid && bp_ftq_update_take == '0 |=> ftq_bp_update_valid)
  else $error("ftq_bp_update_valid dropped before bp_ftq_update_take");

  a_update_stable :
  assert property (@(posedge clk) disable iff (!active_q)
    ftq_bp_update_valid && bp_ftq_update_take == '0 |=> $stable(
      ftq_bp_update
  ))
  else $error("ftq_bp_update changed while waiting for bp_ftq_update_take");

  a_update_ready_after_init :
  assert property (@(posedge clk) disable iff (!active_q)
    bp_ftq_update_take != '0 |-> ifu_init_done && ftq_bp_update_valid)
  else $error("clw_bp took an update before the init sweep ended");

  // Every unit applies the blocks that clw_bp takes, because none of them
  // sees an update again once the FTQ has moved past it.
  a_update_taken_by_units :
  assert property (@(posedge clk) disable iff (!active_q)
    bp_ftq_update_take != '0 |-> btb_update_take >= bp_ftq_update_take && tage_update_ready
        && ittage_update_take >= bp_ftq_update_take && sc_update_ready)
  else $error("clw_bp took %0d update blocks that a table unit did not take", bp_ftq_update_take);

  // UPDATE ORDER
  // Blocks reach the predictors in FTQ order, each once after its s2
  // prediction, so the index of every update follows the one before.
  logic update_fire;
  logic seen_update_q;
  clw_ftq_idx_t last_update_q;
  clw_ftq_idx_t next_update;
  logic [FTQ_ENTRIES-1:0] predicted_q;  // written at s2, not updated since

  assign update_fire = ftq_bp_update_valid && bp_ftq_update_take != '0;
  assign next_update = (last_update_q == clw_ftq_idx_t'(FTQ_ENTRIES - 1)) ? '0 :
      last_update_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_update_q <= 1'b0;
      last_update_q <= '0;
      predicted_q   <= '0;
    end else begin
      if (update_fire) begin
        seen_update_q <= 1'b1;
        last_update_q <= ftq_bp_update.ftq_idx;
        predicted_q[ftq_bp_update.ftq_idx] <= 1'b0;
      end
      if (bp_ftq_pred_s2.valid) predicted_q[bp_ftq_pred_s2.ftq_idx] <= 1'b1;
    end
  end

  a_update_in_order :
  assert property (@(posedge clk) disable iff (!active_q)
    update_fire && seen_update_q |-> ftq_bp_update.ftq_idx == next_update)
  else $error("update of FTQ entry %0d out of order", ftq_bp_update.ftq_idx);

  a_update_once :
  assert property (@(posedge clk) disable iff (!active_q)
    update_fire |-> predicted_q[ftq_bp_update.ftq_idx])
  else $error("FTQ entry %0d updated twice or before its prediction", ftq_bp_update.ftq_idx);

  a_update_index_range :
  assert property (@(posedge clk) disable iff (!active_q)
    ftq_bp_update_valid |-> ftq_bp_update.ftq_idx < clw_ftq_idx_t'(FTQ_ENTRIES))
  else $error("update names FTQ entry %0d", ftq_bp_update.ftq_idx);

  // BANKS
  a_force_frees_banks :
  assert property (@(posedge clk) disable iff (!active_q) force_update |-> !read_s0)
  else $error("s0 read the banks in a forced update cycle");

  // Copy B is read one cycle after copy A, so a forced cycle frees it in the
  // next cycle.
  a_force_frees_copy_b :
  assert property (@(posedge clk) disable iff (!active_q) force_update |=> !copy_b_read_s0)
  else $error("copy B was read in the cycle after a forced update cycle");

  // FINAL PREDICTION
  a_pred_not_restart :
  assert property (@(posedge clk) disable iff (!active_q)
    bp_ftq_pred_s2.valid |-> !rec_bp_restart.valid)
  else $error("clw_bp wrote a prediction in a restart cycle");

  a_override_pred :
  assert property (@(posedge clk) disable iff (!active_q)
    perf_override == (bp_ftq_pred_s2.valid && bp_ftq_pred_s2.drop_younger))
  else $error("perf_override and drop_younger disagree");

  a_override_bubbles :
  assert property (@(posedge clk) disable iff (!active_q)
    perf_override |=> !bp_ftq_pred_s2.valid ##1 !bp_ftq_pred_s2.valid)
  else $error("an override left a younger block in s1 or s2");

  a_ras_with_pred :
  assert property (@(posedge clk) disable iff (!active_q)
    (bp_ras_op_s2[0].valid == pred_pair[0].valid) &&
    (!bp_ras_op_s2[0].valid || (bp_ras_op_s2[0].ftq_idx == pred_pair[0].ftq_idx)))
  else $error("bp_ras_op_s2 does not follow bp_ftq_pred_s2");

  a_ras_kind :
  assert property (@(posedge clk) disable iff (!active_q)
    (bp_ras_op_s2[0].push || bp_ras_op_s2[0].pop) |-> bp_ras_op_s2[0].valid &&
      bp_ftq_pred_s2.taken)
  else $error("RAS operation without a taken transfer");

  a_pred_end :
  assert property (@(posedge clk) disable iff (!active_q)
    bp_ftq_pred_s2.valid && !bp_ftq_pred_s2.taken |-> bp_ftq_pred_s2.end_offset == 5'd15)
  else $error("a not-taken block does not end at position 15");

  // Only an unconditional micro-BTB block survives a BTB miss.
  a_miss_taken_kind :
  assert property (@(posedge clk) disable iff (!active_q)
    bp_ftq_pred_s2.valid && bp_ftq_pred_s2.taken && !bp_ftq_pred_s2.btb_hit |->
      bp_ftq_pred_s2.taken_kind != CTI_COND && bp_ftq_pred_s2.taken_kind != CTI_NONE)
  else $error("a block predicted taken on a BTB miss has kind %0d", bp_ftq_pred_s2.taken_kind);

  // RESTART
  a_restart_pc :
  assert property (@(posedge clk) disable iff (!active_q)
    rec_bp_restart.valid |=> bp_obs_restart_s0 && bp_obs_start_pc_s0 == $past(
      rec_bp_restart.pc
  ))
  else $error("s0 did not start at the restart PC");

  a_restart_path_known :
  assert property (@(posedge clk) disable iff (!active_q) bp_obs_restart_s0 |-> !$isunknown(
      bp_obs_path_s0
  ))
  else $error("path history is unknown after a restart");

endmodule

bind clw_bp clw_bp_checker u_bp_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .ifu_init_done     (ifu_init_done),
    .alloc_pair        (bp_ftq_alloc_s0),
    .ftq_bp_room       (ftq_bp_room),
    .pred_pair         (bp_ftq_pred_s2),
    .bp_ras_op_s2      (bp_ras_op_s2),
    .update_valid_pair (ftq_bp_update_valid),
    .update_pair       (ftq_bp_update),
    .bp_ftq_update_take(bp_ftq_update_take),
    .rec_bp_restart    (rec_bp_restart),
    .rec_bp_hold       (rec_bp_hold),
    .perf_override     (perf_override),
    .bp_obs_restart_s0 (bp_obs_restart_s0),
    .bp_obs_start_pc_s0(bp_obs_start_pc_s0),
    .bp_obs_path_s0    (bp_obs_path_s0),
    .read_s0           (read_s0),
    .force_update      (force_update),
    .copy_b_read_s0    (u_btb.bp_btb_copy_b_req_s0 || u_ittage.bp_ittage_copy_b_req_s0),
    .btb_update_take   (btb_update_take),
    .tage_update_ready (tage_bp_update_ready),
    .ittage_update_take(ittage_update_take),
    .sc_update_ready   (sc_bp_update_ready)
);
