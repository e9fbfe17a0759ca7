// TAGE direction predictor: base table and ten tagged tables.
module clw_tage
  import clw_pkg::*;
#(
    parameter int unsigned USEFUL_RESET_PERIOD = 4096
) (
    input logic clk,
    input logic rst_n,

    output logic tage_ifu_init_done,

    // PREDICTION
    input  logic                           bp_tage_req_s0,
    input  clw_pc_t                        bp_tage_pc_s0,
    // Only path and folds of the checkpoint are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  clw_hist_ckpt_t                 bp_tage_hist_s0,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           bp_tage_valid_s1,
    output clw_tage_pred_t [BTB_SLOTS-1:0] tage_bp_pred_s2,
    output clw_tage_meta_t                 tage_bp_meta_s2,

    // UPDATE
    input  logic           bp_tage_update,        // update accepted this cycle
    input  clw_bp_update_t ftq_bp_update,
    input  logic           btb_bp_insert,
    input  logic           btb_bp_insert_slot,
    output logic           tage_bp_update_ready,
    output logic           tage_bp_force,         // an update has waited too long
    output logic           tage_bp_busy           // an accepted update still needs a bank
);

  localparam int unsigned HIST_LENGTH[TAGE_TABLES] = '{5, 9, 15, 25, 43, 74, 127, 218, 373, 640};
  localparam int unsigned TAG_WIDTH[TAGE_TABLES] = '{8, 8, 9, 9, 10, 10, 11, 11, 12, 12};
  localparam int unsigned ROWS = 512;
  localparam int unsigned ROW_WIDTH = $clog2(ROWS);
  localparam int unsigned ENTRY_BITS = $bits(clw_tage_entry_t);

  typedef logic [TAGE_INDEX_WIDTH-1:0] index_t;
  typedef logic [TAGE_TAG_MAX_WIDTH-1:0] tag_t;

  // The hashes take the whole PC and use some bits.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic index_t index_of(clw_pc_t pc, logic [PATH_WIDTH-1:0] path, index_t fold,
                                      int unsigned length);
    logic [PATH_WIDTH-1:0] kept;
    index_t path_term;
    kept = (length >= PATH_WIDTH) ? path : (path & ((PATH_WIDTH'(1) << length) - 1'b1));
    path_term = kept[TAGE_INDEX_WIDTH-1:0] ^ index_t'(kept >> TAGE_INDEX_WIDTH);
    return pc[11:1] ^ pc[22:12] ^ fold ^ path_term;
  endfunction

  function automatic tag_t tag_of(clw_pc_t pc, tag_t fold0, logic [TAGE_TAG_MAX_WIDTH-2:0] fold1,
                                  int unsigned width);
    tag_t mixed;
    mixed = pc[12:1] ^ fold0 ^ {fold1, 1'b0};
    return mixed & ((tag_t'(1) << width) - 1'b1);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // BASE TABLE
  logic base_tage_init_done;
  logic [BTB_SLOTS-1:0][1:0] base_tage_ctr_s1;
  logic [BTB_SLOTS-1:0][BASE_WRITES_WIDTH-1:0] base_tage_writes_s1;
  logic base_tage_update_ready;
  logic base_tage_force;
  logic base_tage_busy;

  clw_tage_base u_base (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .base_tage_init_done   (base_tage_init_done),
      .tage_base_req_s0      (bp_tage_req_s0),
      .tage_base_pc_s0       (bp_tage_pc_s0),
      .base_tage_ctr_s1      (base_tage_ctr_s1),
      .base_tage_writes_s1   (base_tage_writes_s1),
      .tage_base_update      (bp_tage_update),
      .ftq_bp_update         (ftq_bp_update),
      .btb_bp_insert         (btb_bp_insert),
      .btb_bp_insert_slot    (btb_bp_insert_slot),
      .base_tage_update_ready(base_tage_update_ready),
      .base_tage_force       (base_tage_force),
      .base_tage_busy        (base_tage_busy)
  );

  // S0 HASHES
  index_t [TAGE_TABLES-1:0] index_s0;
  tag_t   [TAGE_TABLES-1:0] tag_s0;

  for (genvar i = 0; i < TAGE_TABLES; i++) begin : g_hash
    assign index_s0[i] = index_of(
        bp_tage_pc_s0, bp_tage_hist_s0.path, bp_tage_hist_s0.fold_index[i], HIST_LENGTH[i]
    );
    assign tag_s0[i] = tag_of(
        bp_tage_pc_s0, bp_tage_hist_s0.fold_tag0[i], bp_tage_hist_s0.fold_tag1[i], TAG_WIDTH[i]
    );
  end

  // UPDATE ENGINE
  logic update_tage_init_done;
  logic update_tage_ready;
  logic update_tage_force;
  logic update_tage_busy;
  logic [TAGE_WRITES_WIDTH-1:0] update_tage_writes;
  logic update_tage_prefer_alternate;
  logic update_table_req;
  logic [TAGE_TABLES-1:0][BTB_SLOTS-1:0] update_table_we;
  logic [TAGE_TABLES-1:0][ROW_WIDTH-1:0] update_table_row;
  logic [TAGE_TABLES-1:0][BTB_SLOTS-1:0][2*ENTRY_BITS-1:0] update_table_wdata;
  logic [TAGE_TABLES-1:0][BTB_SLOTS-1:0][2*ENTRY_BITS-1:0] table_update_rdata;
  logic [TAGE_TABLES-1:0] update_table_cache_valid;
  logic [TAGE_TABLES-1:0][ROW_WIDTH-1:0] update_table_cache_row;
  logic [TAGE_TABLES-1:0][BTB_SLOTS-1:0][2*ENTRY_BITS-1:0] update_table_cache_data;
  logic [TAGE_TABLES-1:0][ROW_WIDTH-1:0] tage_update_row_s1;
  logic [TAGE_TABLES-1:0] update_table_halve_s1;

  clw_tage_update #(
      .USEFUL_RESET_PERIOD(USEFUL_RESET_PERIOD)
  ) u_update (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .tage_update_read_s0         (bp_tage_req_s0),
      .bp_tage_update              (bp_tage_update),
      .ftq_bp_update               (ftq_bp_update),
      .update_tage_init_done       (update_tage_init_done),
      .update_tage_ready           (update_tage_ready),
      .update_tage_force           (update_tage_force),
      .update_tage_busy            (update_tage_busy),
      .update_tage_writes          (update_tage_writes),
      .update_tage_prefer_alternate(update_tage_prefer_alternate),
      .tage_update_row_s1          (tage_update_row_s1),
      .update_table_halve_s1       (update_table_halve_s1),
      .update_table_req            (update_table_req),
      .update_table_we             (update_table_we),
      .update_table_row            (update_table_row),
      .update_table_wdata          (update_table_wdata),
      .table_update_rdata          (table_update_rdata),
      .update_table_cache_valid    (update_table_cache_valid),
      .update_table_cache_row      (update_table_cache_row),
      .update_table_cache_data     (update_table_cache_data)
  );

  // S1
  index_t [TAGE_TABLES-1:0] index_s1;
  tag_t [TAGE_TABLES-1:0] tag_s1;
  logic [TAGE_WRITES_WIDTH-1:0] writes_s1;
  logic [TAGE_TABLES-1:0][BTB_SLOTS-1:0] table_tage_hit_s1;
  clw_tage_entry_t [TAGE_TABLES-1:0][BTB_SLOTS-1:0] table_tage_entry_s1;

  always_ff @(posedge clk) begin
    if (bp_tage_req_s0) begin
      index_s1  <= index_s0;
      tag_s1    <= tag_s0;
      writes_s1 <= update_tage_writes;
    end
  end

  for (genvar i = 0; i < TAGE_TABLES; i++) begin : g_row_s1
    assign tage_update_row_s1[i] = index_s1[i][TAGE_INDEX_WIDTH-1:2];
  end

  // TABLES
  for (genvar i = 0; i < TAGE_TABLES; i++) begin : g_table
    clw_tage_table #(
        .ROWS(ROWS)
    ) u_table (
        .clk                     (clk),
        .tage_table_read_s0      (bp_tage_req_s0),
        .tage_table_row_s0       (index_s0[i][TAGE_INDEX_WIDTH-1:2]),
        .update_table_req        (update_table_req),
        .update_table_we         (update_table_we[i]),
        .update_table_row        (update_table_row[i]),
        .update_table_wdata      (update_table_wdata[i]),
        .table_update_rdata      (table_update_rdata[i]),
        .update_table_cache_valid(update_table_cache_valid[i]),
        .update_table_cache_row  (update_table_cache_row[i]),
        .update_table_cache_data (update_table_cache_data[i]),
        .update_table_halve_s1   (update_table_halve_s1[i]),
        .tage_table_index_s1     (index_s1[i]),
        .tage_table_tag_s1       (tag_s1[i]),
        .table_tage_hit_s1       (table_tage_hit_s1[i]),
        .table_tage_entry_s1     (table_tage_entry_s1[i])
    );
  end

  // S2
  index_t [TAGE_TABLES-1:0] index_s2;
  tag_t [TAGE_TABLES-1:0] tag_s2;
  logic [TAGE_WRITES_WIDTH-1:0] writes_s2;
  logic [BTB_SLOTS-1:0][1:0] base_ctr_s2;
  logic [BTB_SLOTS-1:0][BASE_WRITES_WIDTH-1:0] base_writes_s2;
  logic [BTB_SLOTS-1:0][TAGE_TABLES-1:0] hit_s2;
  logic [BTB_SLOTS-1:0][TAGE_TABLES-1:0][TAGE_CTR_WIDTH-1:0] ctr_s2;
  logic [BTB_SLOTS-1:0][TAGE_TABLES-1:0][TAGE_USEFUL_WIDTH-1:0] useful_s2;

  always_ff @(posedge clk) begin
    if (bp_tage_valid_s1) begin
      index_s2 <= index_s1;
      tag_s2 <= tag_s1;
      writes_s2 <= writes_s1;
      base_ctr_s2 <= base_tage_ctr_s1;
      base_writes_s2 <= base_tage_writes_s1;
      for (int s = 0; s < BTB_SLOTS; s++) begin
        for (int i = 0; i < TAGE_TABLES; i++) begin
          hit_s2[s][i] <= table_tage_hit_s1[i][s];
          ctr_s2[s][i] <= table_tage_entry_s1[i][s].ctr;
          useful_s2[s][i] <= table_tage_entry_s1[i][s].useful;
        end
      end
    end
  end

  // PROVIDER SELECTION
  logic [BTB_SLOTS-1:0][TAGE_TABLES-1:0] provider_s2;
  logic [BTB_SLOTS-1:0][1:0] quiet_s2;

  for (genvar s = 0; s < BTB_SLOTS; s++) begin : g_select
    /* verilator lint_off UNUSEDSIGNAL */
    logic [TAGE_TABLES-1:0] alternate;
    logic provider_taken;
    logic alternate_taken;
    logic provider_new;
    /* verilator lint_on UNUSEDSIGNAL */

    clw_tage_select u_select (
        .hit             (hit_s2[s]),
        .ctr             (ctr_s2[s]),
        .useful          (useful_s2[s]),
        .base_ctr        (base_ctr_s2[s]),
        .prefer_alternate(update_tage_prefer_alternate),
        .provider        (provider_s2[s]),
        .alternate       (alternate),
        .provider_taken  (provider_taken),
        .alternate_taken (alternate_taken),
        .provider_new    (provider_new),
        .pred            (tage_bp_pred_s2[s]),
        .quiet           (quiet_s2[s])
    );
  end

  // METADATA
  always_comb begin
    tage_bp_meta_s2.base_ctr = base_ctr_s2;
    tage_bp_meta_s2.base_writes = base_writes_s2;
    tage_bp_meta_s2.index = index_s2;
    tage_bp_meta_s2.tag = tag_s2;
    tage_bp_meta_s2.writes = writes_s2;
    for (int s = 0; s < BTB_SLOTS; s++) begin
      tage_bp_meta_s2.taken[s] = tage_bp_pred_s2[s].taken;
    end
    tage_bp_meta_s2.provider = provider_s2;
    tage_bp_meta_s2.quiet = quiet_s2;
  end

  // HANDSHAKE
  assign tage_ifu_init_done = base_tage_init_done && update_tage_init_done;
  assign tage_bp_update_ready = base_tage_update_ready && update_tage_ready;
  assign tage_bp_force = base_tage_force || update_tage_force;
  assign tage_bp_busy = base_tage_busy || update_tage_busy;

endmodule
