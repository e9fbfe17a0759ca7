// Flat ports around clw_tage, so the C++ bench never depends on struct packing.
module tb_tage_top
  import clw_pkg::*;
#(
    parameter  int unsigned USEFUL_RESET_PERIOD = 4096,
    localparam int unsigned META_BITS           = $bits(clw_tage_meta_t)
) (
    input logic clk,
    input logic rst_n,

    output logic init_done,

    // PREDICTION
    input  logic                             req_s0,
    input  clw_pc_t                          pc_s0,
    input  logic    [        PATH_WIDTH-1:0] path_s0,
    input  logic    [  TAGE_INDEX_WIDTH-1:0] fold_index_s0[TAGE_TABLES],
    input  logic    [TAGE_TAG_MAX_WIDTH-1:0] fold_tag0_s0 [TAGE_TABLES],
    input  logic    [TAGE_TAG_MAX_WIDTH-2:0] fold_tag1_s0 [TAGE_TABLES],
    input  logic                             valid_s1,
    output logic    [         BTB_SLOTS-1:0] taken_s2,
    output logic    [                   5:0] ctr_s2,                      // slot 1 in bits 5:3
    output logic    [         BTB_SLOTS-1:0] weak_s2,
    output logic    [                   3:0] conf_s2,                     // slot 1 in bits 3:2
    output logic    [         META_BITS-1:0] meta_s2,
    output logic    [  TAGE_INDEX_WIDTH-1:0] index_s2     [TAGE_TABLES],
    output logic    [TAGE_TAG_MAX_WIDTH-1:0] tag_s2       [TAGE_TABLES],
    output logic    [         BTB_SLOTS-1:0] meta_taken_s2,
    output logic    [                   3:0] base_ctr_s2,                 // slot 1 in bits 3:2

    // UPDATE
    input  logic                    update,
    input  clw_pc_t                 update_pc,
    input  logic    [BTB_SLOTS-1:0] update_valid,
    input  logic    [BTB_SLOTS-1:0] update_conditional,
    input  logic    [          4:0] update_offset0,
    input  logic    [          4:0] update_offset1,
    input  logic    [BTB_SLOTS-1:0] update_exec,
    input  logic    [BTB_SLOTS-1:0] update_taken,
    input  logic    [META_BITS-1:0] update_meta,
    input  logic    [          4:0] update_end_offset,
    input  logic                    update_end_taken,
    input  logic                    update_end_conditional,
    input  logic                    insert,
    input  logic                    insert_slot,
    output logic                    update_ready,
    output logic                    force_read_off,
    output logic                    busy,
    output logic                    sweeping,               // coverage only
    output logic                    engine_busy,
    // Useful counters of entry I_i,s of every table, slot 1 in the upper half
    output logic    [           39:0] useful_s2
);

  clw_hist_ckpt_t                 ckpt;
  clw_bp_update_t                 record;
  clw_tage_pred_t [BTB_SLOTS-1:0] pred;
  clw_tage_meta_t                 meta;

  clw_bp_update_t                 slots_only;

  // CHECKPOINT
  always_comb begin
    ckpt = '0;
    ckpt.path = path_s0;
    for (int i = 0; i < TAGE_TABLES; i++) begin
      ckpt.fold_index[i] = fold_index_s0[i];
      ckpt.fold_tag0[i]  = fold_tag0_s0[i];
      ckpt.fold_tag1[i]  = fold_tag1_s0[i];
    end
  end

  // UPDATE RECORD
  tb_update_record u_record (
      .pc             (update_pc),
      .valid          (update_valid),
      .conditional    (update_conditional),
      .offset0        (update_offset0),
      .offset1        (update_offset1),
      .exec           (update_exec),
      .taken          (update_taken),
      .end_offset     (update_end_offset),
      .end_taken      (update_end_taken),
      .end_conditional(update_end_conditional),
      .record         (slots_only)
  );

  always_comb begin
    record = slots_only;
    record.meta.tage = clw_tage_meta_t'(update_meta);
  end

  clw_tage #(
      .USEFUL_RESET_PERIOD(USEFUL_RESET_PERIOD)
  ) u_tage (
      .clk                 (clk),
      .rst_n               (rst_n),
      .tage_ifu_init_done  (init_done),
      .bp_tage_req_s0      (req_s0),
      .bp_tage_pc_s0       (pc_s0),
      .bp_tage_hist_s0     (ckpt),
      .bp_tage_valid_s1    (valid_s1),
      .tage_bp_pred_s2     (pred),
      .tage_bp_meta_s2     (meta),
      .bp_tage_update      (update),
      .ftq_bp_update       (record),
      .btb_bp_insert       (insert),
      .btb_bp_insert_slot  (insert_slot),
      .tage_bp_update_ready(update_ready),
      .tage_bp_force       (force_read_off),
      .tage_bp_busy        (busy)
  );

  // OUTPUTS
  assign sweeping  = u_tage.u_update.sweep_active;
  assign engine_busy = u_tage.u_update.update_tage_busy;
  assign useful_s2 = u_tage.useful_s2;
  assign taken_s2 = {pred[1].taken, pred[0].taken};
  assign ctr_s2   = {pred[1].ctr, pred[0].ctr};
  assign weak_s2  = {pred[1].weak_ctr, pred[0].weak_ctr};
  assign conf_s2  = {pred[1].conf, pred[0].conf};
  assign meta_s2  = meta;
  always_comb begin
    for (int i = 0; i < TAGE_TABLES; i++) begin
      index_s2[i] = meta.index[i];
      tag_s2[i]   = meta.tag[i];
    end
  end
  assign meta_taken_s2 = meta.taken;
  assign base_ctr_s2   = meta.base_ctr;

endmodule
