// Clewiston-IFU top level, wiring only.
module clw_ifu
  import clw_pkg::*;
#(
    parameter int unsigned USEFUL_RESET_PERIOD = 4096  // tagged table allocations between useful resets
) (
    input logic clk,
    input logic rst_n,
    input clw_pc_t boot_pc,

    // CSR STATE
    input clw_priv_e csr_priv,
    input clw_satp_t csr_satp,

    // RENAME
    output logic [RENAME_LANES-1:0] rename_valid,
    output clw_uop_t [RENAME_LANES-1:0] rename_uop,
    input logic rename_ready,

    // BACK END
    input clw_resolve_t [RESOLVE_PORTS-1:0] resolve,
    input clw_retire_t [RETIRE_LANES-1:0] retire,
    input clw_flush_t flush,

    // AXI4 READ
    output logic axi_arvalid,
    input logic axi_arready,
    output logic [AXI_ID_WIDTH-1:0] axi_arid,
    output clw_paddr_t axi_araddr,
    output logic [7:0] axi_arlen,
    output logic [2:0] axi_arsize,
    output logic [1:0] axi_arburst,
    input logic axi_rvalid,
    output logic axi_rready,
    input logic [AXI_ID_WIDTH-1:0] axi_rid,
    input logic [AXI_DATA_WIDTH-1:0] axi_rdata,
    input logic [1:0] axi_rresp,
    input logic axi_rlast,

    // L2 TLB
    output logic ptw_req_valid,
    input logic ptw_req_ready,
    output clw_ptw_req_t ptw_req,
    input logic ptw_resp_valid,
    input clw_ptw_resp_t ptw_resp,

    // PERFORMANCE EVENTS
    output logic perf_uopc_hit,
    output logic perf_uopc_miss,
    output logic perf_icache_miss,
    output logic perf_itlb_miss,
    output logic perf_mispredict,
    output logic perf_override,
    output logic perf_early_redirect,
    output logic perf_prefetch_hit
);

  // LINKS BETWEEN UNITS
  clw_ftq_alloc_pair_t bp_ftq_alloc_s0;
  clw_ftq_idx_t ftq_bp_alloc_idx;
  clw_block_count_t ftq_bp_room;
  clw_ftq_pred_t [BLOCKS_PER_CYCLE-1:0] bp_ftq_pred_s2;
  clw_ras_op_t [BLOCKS_PER_CYCLE-1:0] bp_ras_op_s2;
  clw_assumed_end_t bp_ras_assumed_s2;
  clw_pc_t [BLOCKS_PER_CYCLE-1:0] ras_bp_top;
  logic [BLOCKS_PER_CYCLE-1:0] bp_ras_ckpt_valid_s2;
  clw_ftq_idx_t [BLOCKS_PER_CYCLE-1:0] bp_ras_ckpt_idx_s2;
  logic [BLOCKS_PER_CYCLE-1:0] ftq_bp_update_valid;
  clw_bp_update_t [BLOCKS_PER_CYCLE-1:0] ftq_bp_update;
  clw_block_count_t bp_ftq_update_take;
  clw_bp_commit_t [BLOCKS_PER_CYCLE-1:0] ftq_bp_commit;
  clw_btb_fix_t ftq_bp_fix;
  clw_bp_restart_t rec_bp_restart;
  logic rec_bp_hold;
  logic ftq_fetch_valid;
  clw_ftq_fetch_t ftq_fetch_block;
  logic fetch_ftq_ready;
  logic ftq_fetch_alloc;
  logic ftq_fetch_next_valid;
  clw_pc_t ftq_fetch_next_pc;
  logic uopc_icache_valid;
  clw_ftq_fetch_t uopc_icache_block;
  logic icache_uopc_ready;
  logic ftq_icache_prefetch_valid;
  clw_pc_t ftq_icache_prefetch_pc;
  clw_ftq_idx_t ftq_icache_prefetch_idx;
  logic icache_ftq_prefetch_ready;
  logic ftq_icache_served;
  logic icache_pd_valid;
  clw_fetch_block_t icache_pd_block;
  logic pd_icache_ready;
  clw_early_redirect_t pd_rec_early;
  logic [RENAME_LANES-1:0] dec_uopq_valid;
  clw_uop_t [RENAME_LANES-1:0] dec_uopq_uop;
  logic uopq_dec_ready;
  logic [RENAME_LANES-1:0] wr_uopq_valid;
  clw_uop_rec_t [RENAME_LANES-1:0] wr_uopq_uop;
  logic uopq_wr_ready;
  logic rec_ifu_kill;
  clw_redirect_t rec_ifu_redirect;
  logic ifu_init_done;

  // PREDICTION
  logic btb_ifu_init_done;
  logic tage_ifu_init_done;

  clw_bp #(
      .USEFUL_RESET_PERIOD(USEFUL_RESET_PERIOD)
  ) u_bp (
      .clk                (clk),
      .rst_n              (rst_n),
      .boot_pc            (boot_pc),
      .ifu_init_done      (ifu_init_done),
      .btb_ifu_init_done  (btb_ifu_init_done),
      .tage_ifu_init_done (tage_ifu_init_done),
      .bp_ftq_alloc_s0    (bp_ftq_alloc_s0),
      .ftq_bp_alloc_idx   (ftq_bp_alloc_idx),
      .ftq_bp_room        (ftq_bp_room),
      .bp_ftq_pred_s2     (bp_ftq_pred_s2),
      .bp_ras_op_s2       (bp_ras_op_s2),
      .bp_ras_assumed_s2  (bp_ras_assumed_s2),
      .ras_bp_top         (ras_bp_top),
      .ftq_bp_update_valid(ftq_bp_update_valid),
      .ftq_bp_update      (ftq_bp_update),
      .bp_ftq_update_take (bp_ftq_update_take),
      .ftq_bp_commit      (ftq_bp_commit),
      .ftq_bp_fix         (ftq_bp_fix),
      .rec_bp_restart     (rec_bp_restart),
      .rec_bp_hold        (rec_bp_hold),
      .perf_override      (perf_override)
  );

  // FTQ AND RECOVERY
  logic rec_ftq_hold;
  logic rec_ftq_flush;
  logic rec_ftq_drop_valid;
  clw_ftq_idx_t rec_ftq_drop_idx;
  clw_early_redirect_t rec_ftq_early;
  logic rec_ftq_ckpt_read;
  clw_ftq_idx_t rec_ftq_ckpt_idx;
  clw_hist_ckpt_t ftq_rec_ckpt;
  logic [XLEN-1:5] ftq_rec_window;
  clw_ftq_idx_t ftq_rec_commit_idx;
  logic [FTQ_IDX_WIDTH:0] ftq_rec_fetched;
  logic ftq_rec_flush_keep;
  clw_ftq_idx_t ftq_rec_flush_idx;
  clw_offset_t ftq_rec_end_offset;
  logic ftq_rec_end_taken;
  clw_cti_kind_e ftq_rec_end_kind;
  clw_pc_t ftq_rec_end_target;
  clw_ftq_idx_t ftq_ras_oldest_idx;
  logic [BLOCKS_PER_CYCLE-1:0] ftq_ras_commit_valid;
  clw_ftq_idx_t [BLOCKS_PER_CYCLE-1:0] ftq_ras_commit_idx;
  logic [BLOCKS_PER_CYCLE-1:0] ftq_ras_commit_push;
  logic [BLOCKS_PER_CYCLE-1:0] ftq_ras_commit_pop;
  clw_pc_t [BLOCKS_PER_CYCLE-1:0] ftq_ras_commit_ret_addr;
  logic rec_ras_ckpt_read;
  clw_ftq_idx_t rec_ras_ckpt_idx;
  logic rec_ras_restore_valid;
  logic rec_ras_restore_committed;
  clw_ftq_idx_t rec_ras_restore_idx;
  logic rec_ras_restore_push;
  logic rec_ras_restore_pop;
  clw_pc_t rec_ras_restore_ret_addr;

  clw_ftq u_ftq (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .ifu_init_done            (ifu_init_done),
      .bp_ftq_alloc_s0          (bp_ftq_alloc_s0),
      .ftq_bp_alloc_idx         (ftq_bp_alloc_idx),
      .ftq_bp_room              (ftq_bp_room),
      .bp_ftq_pred_s2           (bp_ftq_pred_s2),
      .ftq_bp_update_valid      (ftq_bp_update_valid),
      .ftq_bp_update            (ftq_bp_update),
      .bp_ftq_update_take       (bp_ftq_update_take),
      .ftq_bp_commit            (ftq_bp_commit),
      .ftq_bp_fix               (ftq_bp_fix),
      .ftq_fetch_valid          (ftq_fetch_valid),
      .ftq_fetch_block          (ftq_fetch_block),
      .fetch_ftq_ready          (fetch_ftq_ready),
      .ftq_fetch_alloc          (ftq_fetch_alloc),
      .ftq_fetch_next_valid     (ftq_fetch_next_valid),
      .ftq_fetch_next_pc        (ftq_fetch_next_pc),
      .ftq_icache_prefetch_valid(ftq_icache_prefetch_valid),
      .ftq_icache_prefetch_pc   (ftq_icache_prefetch_pc),
      .ftq_icache_prefetch_idx  (ftq_icache_prefetch_idx),
      .icache_ftq_prefetch_ready(icache_ftq_prefetch_ready),
      .resolve                  (resolve),
      .retire                   (retire),
      .rec_ftq_hold             (rec_ftq_hold),
      .rec_ftq_flush            (rec_ftq_flush),
      .rec_ftq_drop_valid       (rec_ftq_drop_valid),
      .rec_ftq_drop_idx         (rec_ftq_drop_idx),
      .rec_ftq_early            (rec_ftq_early),
      .rec_ftq_ckpt_read        (rec_ftq_ckpt_read),
      .rec_ftq_ckpt_idx         (rec_ftq_ckpt_idx),
      .ftq_rec_ckpt             (ftq_rec_ckpt),
      .ftq_rec_window           (ftq_rec_window),
      .ftq_rec_commit_idx       (ftq_rec_commit_idx),
      .ftq_rec_fetched          (ftq_rec_fetched),
      .ftq_rec_flush_keep       (ftq_rec_flush_keep),
      .ftq_rec_flush_idx        (ftq_rec_flush_idx),
      .ftq_rec_end_offset       (ftq_rec_end_offset),
      .ftq_rec_end_taken        (ftq_rec_end_taken),
      .ftq_rec_end_kind         (ftq_rec_end_kind),
      .ftq_rec_end_target       (ftq_rec_end_target),
      .ftq_ras_oldest_idx       (ftq_ras_oldest_idx),
      .ftq_ras_commit_valid     (ftq_ras_commit_valid),
      .ftq_ras_commit_idx       (ftq_ras_commit_idx),
      .ftq_ras_commit_push      (ftq_ras_commit_push),
      .ftq_ras_commit_pop       (ftq_ras_commit_pop),
      .ftq_ras_commit_ret_addr  (ftq_ras_commit_ret_addr)
  );

  // The one s2 record of a cycle checkpoints as the older block.
  assign bp_ras_ckpt_valid_s2 = {1'b0, bp_ftq_pred_s2[0].valid};
  assign bp_ras_ckpt_idx_s2   = {clw_ftq_idx_t'(0), bp_ftq_pred_s2[0].ftq_idx};

  clw_ras u_ras (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .bp_ras_ckpt_valid_s2     (bp_ras_ckpt_valid_s2),
      .bp_ras_ckpt_idx_s2       (bp_ras_ckpt_idx_s2),
      .bp_ras_op_s2             (bp_ras_op_s2),
      .bp_ras_assumed_s2        (bp_ras_assumed_s2),
      .ras_bp_top               (ras_bp_top),
      .ftq_ras_oldest_idx       (ftq_ras_oldest_idx),
      .ftq_ras_commit_valid     (ftq_ras_commit_valid),
      .ftq_ras_commit_idx       (ftq_ras_commit_idx),
      .ftq_ras_commit_push      (ftq_ras_commit_push),
      .ftq_ras_commit_pop       (ftq_ras_commit_pop),
      .ftq_ras_commit_ret_addr  (ftq_ras_commit_ret_addr),
      .rec_ras_ckpt_read        (rec_ras_ckpt_read),
      .rec_ras_ckpt_idx         (rec_ras_ckpt_idx),
      .rec_ras_restore_valid    (rec_ras_restore_valid),
      .rec_ras_restore_committed(rec_ras_restore_committed),
      .rec_ras_restore_idx      (rec_ras_restore_idx),
      .rec_ras_restore_push     (rec_ras_restore_push),
      .rec_ras_restore_pop      (rec_ras_restore_pop),
      .rec_ras_restore_ret_addr (rec_ras_restore_ret_addr)
  );

  clw_recover u_recover (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .ifu_init_done            (ifu_init_done),
      .resolve                  (resolve),
      .flush_valid              (flush.valid),
      .flush_pc                 (flush.pc),
      .pd_rec_early             (pd_rec_early),
      .ftq_rec_commit_idx       (ftq_rec_commit_idx),
      .ftq_rec_fetched          (ftq_rec_fetched),
      .ftq_rec_ckpt             (ftq_rec_ckpt),
      .ftq_rec_window           (ftq_rec_window),
      .ftq_rec_flush_keep       (ftq_rec_flush_keep),
      .ftq_rec_flush_idx        (ftq_rec_flush_idx),
      .ftq_rec_end_offset       (ftq_rec_end_offset),
      .ftq_rec_end_taken        (ftq_rec_end_taken),
      .ftq_rec_end_kind         (ftq_rec_end_kind),
      .ftq_rec_end_target       (ftq_rec_end_target),
      .rec_ftq_hold             (rec_ftq_hold),
      .rec_ftq_flush            (rec_ftq_flush),
      .rec_ftq_drop_valid       (rec_ftq_drop_valid),
      .rec_ftq_drop_idx         (rec_ftq_drop_idx),
      .rec_ftq_early            (rec_ftq_early),
      .rec_ftq_ckpt_read        (rec_ftq_ckpt_read),
      .rec_ftq_ckpt_idx         (rec_ftq_ckpt_idx),
      .rec_ras_ckpt_read        (rec_ras_ckpt_read),
      .rec_ras_ckpt_idx         (rec_ras_ckpt_idx),
      .rec_ras_restore_valid    (rec_ras_restore_valid),
      .rec_ras_restore_committed(rec_ras_restore_committed),
      .rec_ras_restore_idx      (rec_ras_restore_idx),
      .rec_ras_restore_push     (rec_ras_restore_push),
      .rec_ras_restore_pop      (rec_ras_restore_pop),
      .rec_ras_restore_ret_addr (rec_ras_restore_ret_addr),
      .rec_ifu_kill             (rec_ifu_kill),
      .rec_ifu_redirect         (rec_ifu_redirect),
      .rec_bp_restart           (rec_bp_restart),
      .rec_bp_hold              (rec_bp_hold),
      .perf_mispredict          (perf_mispredict),
      .perf_early_redirect      (perf_early_redirect)
  );

  // FETCH
  logic icache_itlb_valid_f0;
  clw_pc_t icache_itlb_vaddr_f0;
  logic itlb_icache_miss_f1;
  logic [PA_WIDTH-13:0] itlb_icache_ppn_f1;
  logic itlb_icache_exc_valid_f1;
  clw_exc_cause_e itlb_icache_exc_cause_f1;
  logic itlb_icache_busy;
  logic icache_itlb_probe_valid_p0;
  clw_pc_t icache_itlb_probe_vaddr_p0;
  logic itlb_icache_probe_hit_p1;
  logic [PA_WIDTH-13:0] itlb_icache_probe_ppn_p1;
  logic dec_icache_stop;
  logic icache_uopc_evict_valid;
  logic [5:0] icache_uopc_evict_set;
  logic [2:0] icache_uopc_evict_way;
  logic icache_uopc_write_valid;
  logic [2:0] icache_uopc_write_buffer;
  logic icache_uopc_link_valid;
  clw_ftq_idx_t icache_uopc_link_idx;
  logic icache_uopc_link_next;
  logic [5:0] icache_uopc_link_set;
  logic icache_uopc_link_pending;
  logic [2:0] icache_uopc_link_id;

  clw_itlb u_itlb (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .ifu_init_done             (ifu_init_done),
      .csr_priv                  (csr_priv),
      .csr_satp                  (csr_satp),
      .flush                     (flush),
      .rec_ifu_kill              (rec_ifu_kill),
      .rec_ifu_redirect          (rec_ifu_redirect),
      .icache_itlb_valid_f0      (icache_itlb_valid_f0),
      .icache_itlb_vaddr_f0      (icache_itlb_vaddr_f0),
      .itlb_icache_miss_f1       (itlb_icache_miss_f1),
      .itlb_icache_ppn_f1        (itlb_icache_ppn_f1),
      .itlb_icache_exc_valid_f1  (itlb_icache_exc_valid_f1),
      .itlb_icache_exc_cause_f1  (itlb_icache_exc_cause_f1),
      .itlb_icache_busy          (itlb_icache_busy),
      .icache_itlb_probe_valid_p0(icache_itlb_probe_valid_p0),
      .icache_itlb_probe_vaddr_p0(icache_itlb_probe_vaddr_p0),
      .itlb_icache_probe_hit_p1  (itlb_icache_probe_hit_p1),
      .itlb_icache_probe_ppn_p1  (itlb_icache_probe_ppn_p1),
      .ptw_req_valid             (ptw_req_valid),
      .ptw_req_ready             (ptw_req_ready),
      .ptw_req                   (ptw_req),
      .ptw_resp_valid            (ptw_resp_valid),
      .ptw_resp                  (ptw_resp),
      .perf_itlb_miss            (perf_itlb_miss)
  );

  // Prefetch buffers are released by blocks that either source serves.
  assign ftq_icache_served = ftq_fetch_valid && fetch_ftq_ready;

  clw_icache u_icache (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .ifu_init_done             (ifu_init_done),
      .flush                     (flush),
      .rec_ifu_kill              (rec_ifu_kill),
      .rec_ifu_redirect          (rec_ifu_redirect),
      .ftq_fetch_valid           (uopc_icache_valid),
      .ftq_fetch_block           (uopc_icache_block),
      .fetch_ftq_ready           (icache_uopc_ready),
      .ftq_icache_prefetch_valid (ftq_icache_prefetch_valid),
      .ftq_icache_prefetch_pc    (ftq_icache_prefetch_pc),
      .ftq_icache_prefetch_idx   (ftq_icache_prefetch_idx),
      .icache_ftq_prefetch_ready (icache_ftq_prefetch_ready),
      .ftq_icache_served         (ftq_icache_served),
      .ftq_icache_served_idx     (ftq_fetch_block.ftq_idx),
      .icache_pd_valid           (icache_pd_valid),
      .icache_pd_block           (icache_pd_block),
      .pd_icache_ready           (pd_icache_ready),
      .dec_icache_stop           (dec_icache_stop),
      .icache_itlb_valid_f0      (icache_itlb_valid_f0),
      .icache_itlb_vaddr_f0      (icache_itlb_vaddr_f0),
      .itlb_icache_miss_f1       (itlb_icache_miss_f1),
      .itlb_icache_ppn_f1        (itlb_icache_ppn_f1),
      .itlb_icache_exc_valid_f1  (itlb_icache_exc_valid_f1),
      .itlb_icache_exc_cause_f1  (itlb_icache_exc_cause_f1),
      .itlb_icache_busy          (itlb_icache_busy),
      .icache_itlb_probe_valid_p0(icache_itlb_probe_valid_p0),
      .icache_itlb_probe_vaddr_p0(icache_itlb_probe_vaddr_p0),
      .itlb_icache_probe_hit_p1  (itlb_icache_probe_hit_p1),
      .itlb_icache_probe_ppn_p1  (itlb_icache_probe_ppn_p1),
      .axi_arvalid               (axi_arvalid),
      .axi_arready               (axi_arready),
      .axi_arid                  (axi_arid),
      .axi_araddr                (axi_araddr),
      .axi_arlen                 (axi_arlen),
      .axi_arsize                (axi_arsize),
      .axi_arburst               (axi_arburst),
      .axi_rvalid                (axi_rvalid),
      .axi_rready                (axi_rready),
      .axi_rid                   (axi_rid),
      .axi_rdata                 (axi_rdata),
      .axi_rresp                 (axi_rresp),
      .axi_rlast                 (axi_rlast),
      .icache_uopc_evict_valid   (icache_uopc_evict_valid),
      .icache_uopc_evict_set     (icache_uopc_evict_set),
      .icache_uopc_evict_way     (icache_uopc_evict_way),
      .icache_uopc_write_valid   (icache_uopc_write_valid),
      .icache_uopc_write_buffer  (icache_uopc_write_buffer),
      .icache_uopc_link_valid    (icache_uopc_link_valid),
      .icache_uopc_link_idx      (icache_uopc_link_idx),
      .icache_uopc_link_next     (icache_uopc_link_next),
      .icache_uopc_link_set      (icache_uopc_link_set),
      .icache_uopc_link_pending  (icache_uopc_link_pending),
      .icache_uopc_link_id       (icache_uopc_link_id),
      .perf_icache_miss          (perf_icache_miss),
      .perf_prefetch_hit         (perf_prefetch_hit)
  );

  // PREDECODE AND DECODE
  clw_decode_pkg::clw_slot_count_t pd_dec_count;
  clw_decode_pkg::clw_pd_inst_t [clw_decode_pkg::PD_SLOTS-1:0] pd_dec_inst;
  logic dec_pd_ready;
  logic dec_pd_stop;
  logic dec_pd_drained;

  logic pd_uopc_valid;
  clw_ftq_idx_t pd_uopc_ftq_idx;
  logic pd_uopc_skip;
  logic pd_uopc_carry;

  assign dec_icache_stop = dec_pd_stop;

  clw_predecode u_predecode (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .icache_pd_valid       (icache_pd_valid),
      .icache_pd_block       (icache_pd_block),
      .pd_icache_ready       (pd_icache_ready),
      .pd_dec_count          (pd_dec_count),
      .pd_dec_inst           (pd_dec_inst),
      .dec_pd_ready          (dec_pd_ready),
      .dec_pd_stop           (dec_pd_stop),
      .dec_pd_drained        (dec_pd_drained),
      .pd_uopc_valid         (pd_uopc_valid),
      .pd_uopc_ftq_idx       (pd_uopc_ftq_idx),
      .pd_uopc_skip          (pd_uopc_skip),
      .pd_uopc_carry         (pd_uopc_carry),
      .pd_rec_early          (pd_rec_early),
      .rec_ifu_kill          (rec_ifu_kill),
      .rec_ifu_redirect_valid(rec_ifu_redirect.valid)
  );

  clw_decode u_decode (
      .clk           (clk),
      .rst_n         (rst_n),
      .pd_dec_count  (pd_dec_count),
      .pd_dec_inst   (pd_dec_inst),
      .dec_pd_ready  (dec_pd_ready),
      .dec_pd_stop   (dec_pd_stop),
      .dec_pd_drained(dec_pd_drained),
      .dec_uopq_valid(dec_uopq_valid),
      .dec_uopq_uop  (dec_uopq_uop),
      .uopq_dec_ready(uopq_dec_ready),
      .rec_ifu_kill  (rec_ifu_kill)
  );

  // MICRO-OP CACHE
  logic uopc_wr_valid;
  clw_uopc_block_t uopc_wr_block;
  clw_ftq_idx_t uopc_wr_fetch_idx;
  logic wr_uopc_ready;
  logic [RENAME_LANES-1:0] wr_uopc_fill_valid;
  clw_uop_t [RENAME_LANES-1:0] wr_uopc_fill_uop;

  clw_uopc u_uopc (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .csr_priv                (csr_priv),
      .flush                   (flush),
      .rec_ifu_kill            (rec_ifu_kill),
      .rec_ifu_redirect        (rec_ifu_redirect),
      .ftq_fetch_valid         (ftq_fetch_valid),
      .ftq_fetch_block         (ftq_fetch_block),
      .fetch_ftq_ready         (fetch_ftq_ready),
      .ftq_fetch_alloc         (ftq_fetch_alloc),
      .ftq_fetch_next_valid    (ftq_fetch_next_valid),
      .ftq_fetch_next_pc       (ftq_fetch_next_pc),
      .uopc_icache_valid       (uopc_icache_valid),
      .uopc_icache_block       (uopc_icache_block),
      .icache_uopc_ready       (icache_uopc_ready),
      .icache_uopc_evict_valid (icache_uopc_evict_valid),
      .icache_uopc_evict_set   (icache_uopc_evict_set),
      .icache_uopc_evict_way   (icache_uopc_evict_way),
      .icache_uopc_write_valid (icache_uopc_write_valid),
      .icache_uopc_write_buffer(icache_uopc_write_buffer),
      .icache_uopc_link_valid  (icache_uopc_link_valid),
      .icache_uopc_link_idx    (icache_uopc_link_idx),
      .icache_uopc_link_next   (icache_uopc_link_next),
      .icache_uopc_link_set    (icache_uopc_link_set),
      .icache_uopc_link_pending(icache_uopc_link_pending),
      .icache_uopc_link_id     (icache_uopc_link_id),
      .pd_uopc_valid           (pd_uopc_valid),
      .pd_uopc_ftq_idx         (pd_uopc_ftq_idx),
      .pd_uopc_skip            (pd_uopc_skip),
      .pd_uopc_carry           (pd_uopc_carry),
      .uopc_wr_valid           (uopc_wr_valid),
      .uopc_wr_block           (uopc_wr_block),
      .uopc_wr_fetch_idx       (uopc_wr_fetch_idx),
      .wr_uopc_ready           (wr_uopc_ready),
      .wr_uopc_fill_valid      (wr_uopc_fill_valid),
      .wr_uopc_fill_uop        (wr_uopc_fill_uop),
      .perf_uopc_hit           (perf_uopc_hit),
      .perf_uopc_miss          (perf_uopc_miss)
  );

  clw_uopc_writer u_uopc_writer (
      .clk               (clk),
      .rst_n             (rst_n),
      .rec_ifu_kill      (rec_ifu_kill),
      .rec_ifu_redirect  (rec_ifu_redirect),
      .pd_rec_early_valid(pd_rec_early.valid),
      .uopc_wr_valid     (uopc_wr_valid),
      .uopc_wr_block     (uopc_wr_block),
      .uopc_wr_fetch_idx (uopc_wr_fetch_idx),
      .wr_uopc_ready     (wr_uopc_ready),
      .wr_uopc_fill_valid(wr_uopc_fill_valid),
      .wr_uopc_fill_uop  (wr_uopc_fill_uop),
      .dec_uopq_valid    (dec_uopq_valid),
      .dec_uopq_uop      (dec_uopq_uop),
      .uopq_dec_ready    (uopq_dec_ready),
      .wr_uopq_valid     (wr_uopq_valid),
      .wr_uopq_uop       (wr_uopq_uop),
      .uopq_wr_ready     (uopq_wr_ready)
  );

  // MICRO-OP QUEUE
  clw_uopq u_uopq (
      .clk           (clk),
      .rst_n         (rst_n),
      .ifu_init_done (ifu_init_done),
      .rec_ifu_kill  (rec_ifu_kill),
      .dec_uopq_valid(wr_uopq_valid),
      .dec_uopq_uop  (wr_uopq_uop),
      .uopq_dec_ready(uopq_wr_ready),
      .rename_valid  (rename_valid),
      .rename_uop    (rename_uop),
      .rename_ready  (rename_ready)
  );

  // INIT SWEEP
  // Sticky until reset, so a unit that restarts a sweep later cannot stall fetch.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ifu_init_done <= 1'b0;
    else if (!ifu_init_done) ifu_init_done <= btb_ifu_init_done && tage_ifu_init_done;
  end

endmodule
