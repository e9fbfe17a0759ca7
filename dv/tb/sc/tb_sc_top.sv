// Flat ports around clw_sc, so the C++ bench never depends on struct packing.
module tb_sc_top
  import clw_pkg::*;
#(
    localparam int unsigned META_BITS = $bits(clw_sc_meta_t)
) (
    input logic clk,
    input logic rst_n,

    output logic init_done,

    // PREDICTION
    input  logic                         req_s0,
    input  clw_pc_t                      pc_s0,
    input  logic    [    PATH_WIDTH-1:0] path_s0,
    input  logic    [SC_RECENT_BITS-1:0] recent_s0,
    input  logic                         advance_s1,
    input  logic    [     BTB_SLOTS-1:0] tage_dir_s2,
    input  logic    [               3:0] tage_conf_s2,  // slot 1 in bits 3:2
    output logic    [     BTB_SLOTS-1:0] reverse_s2,
    output logic    [     META_BITS-1:0] meta_s2,
    output logic    [  SC_SUM_WIDTH-1:0] sum0_s2,
    output logic    [  SC_SUM_WIDTH-1:0] sum1_s2,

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
    output logic                    update_ready,
    output logic                    force_read_off
);

  clw_hist_ckpt_t ckpt;
  clw_bp_update_t record;
  clw_sc_meta_t   meta;

  // CHECKPOINT
  always_comb begin
    ckpt = '0;
    ckpt.path = path_s0;
    ckpt.recent = recent_s0;
  end

  // UPDATE RECORD
  // The corrector reads no end fields, so every block runs to the window end.
  clw_bp_update_t slots_only;

  tb_update_record u_record (
      .pc             (update_pc),
      .valid          (update_valid),
      .conditional    (update_conditional),
      .offset0        (update_offset0),
      .offset1        (update_offset1),
      .exec           (update_exec),
      .taken          (update_taken),
      .end_offset     (5'd15),
      .end_taken      (1'b0),
      .end_conditional(1'b0),
      .record         (slots_only)
  );

  always_comb begin
    record = slots_only;
    record.meta.sc = clw_sc_meta_t'(update_meta);
  end

  clw_sc u_sc (
      .clk               (clk),
      .rst_n             (rst_n),
      .sc_ifu_init_done  (init_done),
      .bp_sc_req_s0      (req_s0),
      .bp_sc_pc_s0       (pc_s0),
      .bp_sc_ckpt_s0     (ckpt),
      .bp_sc_advance_s1  (advance_s1),
      .tage_sc_dir_s2    (tage_dir_s2),
      .tage_sc_conf_s2   (tage_conf_s2),
      .sc_bp_reverse_s2  (reverse_s2),
      .sc_bp_meta_s2     (meta),
      .bp_sc_update      (update),
      .ftq_bp_update     (record),
      .sc_bp_update_ready(update_ready),
      .sc_bp_force       (force_read_off)
  );

  assign meta_s2 = meta;
  assign sum0_s2 = meta.centered_sum[0];
  assign sum1_s2 = meta.centered_sum[1];

endmodule
