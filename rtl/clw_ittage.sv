// Indirect target predictor over four history-indexed tables.
module clw_ittage
  import clw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // LOOKUP
    input  logic             bp_ittage_req_s0,     // s0 reads the tables this cycle
    input  logic             bp_ittage_valid_s0,   // s0 block moves to s1
    // The hashes use some bits of the PC and the path and folds of the checkpoint.
    /* verilator lint_off UNUSEDSIGNAL */
    input  clw_pc_t          bp_ittage_pc_s0,
    input  clw_hist_ckpt_t   bp_ittage_hist_s0,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             bp_ittage_valid_s1,   // s1 block moves to s2
    output logic             ittage_bp_hit_s2,
    output clw_pc_t          ittage_bp_target_s2,
    output clw_ittage_meta_t ittage_bp_meta_s2,

    // UPDATE
    input  logic           bp_ittage_update,        // update accepted this cycle
    // Only the block end, the slots and this unit's metadata are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  clw_bp_update_t ftq_bp_update,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic           ittage_bp_update_ready,
    output logic           ittage_bp_force          // a write has waited too long
);

  localparam int unsigned ROWS = (1 << ITTAGE_INDEX_WIDTH) / 2;
  localparam int unsigned ROW_WIDTH = ITTAGE_INDEX_WIDTH - 1;
  localparam int unsigned ENTRIES = 1 << ITTAGE_INDEX_WIDTH;

  typedef logic [ITTAGE_INDEX_WIDTH-1:0] index_t;
  typedef logic [ITTAGE_TAG_WIDTH-1:0] tag_t;
  typedef logic [ITTAGE_TARGET_WIDTH-1:0] target_t;
  typedef logic [ROW_WIDTH-1:0] row_t;

  function automatic clw_pc_t widen(target_t target);
    return {{(XLEN - ITTAGE_TARGET_WIDTH - 1) {target[ITTAGE_TARGET_WIDTH-1]}}, target, 1'b0};
  endfunction

  // INIT SWEEP
  logic sweep_q;
  row_t sweep_row_q;

  clw_init_sweep #(
      .ROWS(ROWS)
  ) u_sweep (
      .clk      (clk),
      .rst_n    (rst_n),
      .sweep    (sweep_q),
      .sweep_row(sweep_row_q)
  );

  // S0 INDEX AND TAG
  // Table i takes the folds of tagged table 2i.
  logic read_s0;
  index_t [ITTAGE_TABLES-1:0] index_s0;
  tag_t [ITTAGE_TABLES-1:0] tag_s0;

  assign read_s0 = bp_ittage_req_s0 && !sweep_q;

  always_comb begin
    for (int i = 0; i < ITTAGE_TABLES; i++) begin
      logic [TAGE_INDEX_WIDTH-1:0] fold_index;
      fold_index = bp_ittage_hist_s0.fold_index[2*i+1];
      index_s0[i] = bp_ittage_pc_s0[9:1] ^ bp_ittage_pc_s0[18:10] ^ fold_index[8:0]
          ^ index_t'(fold_index[10:9]) ^ index_t'(bp_ittage_hist_s0.path >> i);
      tag_s0[i] = bp_ittage_pc_s0[18:10] ^ bp_ittage_hist_s0.fold_tag0[2*i+1][8:0]
          ^ {bp_ittage_hist_s0.fold_tag1[2*i+1][7:0], 1'b0};
    end
  end

  // TABLES
  clw_ittage_entry_t [ITTAGE_TABLES-1:0] entry_s1;
  logic [ITTAGE_TABLES-1:0] write_valid;
  index_t [ITTAGE_TABLES-1:0] write_index;
  clw_ittage_entry_t [ITTAGE_TABLES-1:0] write_entry;
  logic [ITTAGE_TABLES-1:0] write_waiting;
  logic [ITTAGE_TABLES-1:0] write_late;

  for (genvar i = 0; i < ITTAGE_TABLES; i++) begin : g_table
    clw_ittage_table u_table (
        .clk          (clk),
        .rst_n        (rst_n),
        .sweep        (sweep_q),
        .sweep_row    (sweep_row_q),
        .read_s0      (read_s0),
        .index_s0     (index_s0[i]),
        .entry_s1     (entry_s1[i]),
        .write_valid  (write_valid[i]),
        .write_index  (write_index[i]),
        .write_entry  (write_entry[i]),
        .write_waiting(write_waiting[i]),
        .write_late   (write_late[i])
    );
  end

  assign ittage_bp_update_ready = !sweep_q && !(|write_waiting);
  assign ittage_bp_force = |write_late;

  // S1 PROVIDER
  logic read_s1;
  index_t [ITTAGE_TABLES-1:0] index_s1;
  tag_t [ITTAGE_TABLES-1:0] tag_s1;
  clw_ittage_meta_t meta_s1;

  always_ff @(posedge clk) begin
    if (bp_ittage_valid_s0) begin
      read_s1  <= read_s0;
      index_s1 <= index_s0;
      tag_s1   <= tag_s0;
    end
  end

  always_comb begin
    meta_s1 = '0;
    for (int i = 0; i < ITTAGE_TABLES; i++) begin
      meta_s1.index[i] = index_s1[i];
      meta_s1.tag[i]   = tag_s1[i];
      meta_s1.valid[i] = read_s1 && entry_s1[i].valid;
      if (meta_s1.valid[i] && entry_s1[i].tag == tag_s1[i]) begin
        meta_s1.provider = 3'(i + 1);
        meta_s1.provider_ctr = entry_s1[i].ctr;
        meta_s1.provider_target = entry_s1[i].target;
      end
    end
  end

  // S2 TARGET
  always_ff @(posedge clk) begin
    if (bp_ittage_valid_s1) ittage_bp_meta_s2 <= meta_s1;
  end

  assign ittage_bp_hit_s2 = ittage_bp_meta_s2.provider != '0;
  assign ittage_bp_target_s2 = widen(ittage_bp_meta_s2.provider_target);

  // UPDATE
  // Useful bits sit in flops so that clearing them needs no table read.
  clw_ittage_meta_t meta_u;
  logic indirect_u;
  logic predicted_u;
  logic [BTB_SLOTS-1:0] taken_u;
  logic first_u;
  clw_pc_t predicted_target_u;
  logic correct_u;
  logic [ITTAGE_TABLES-1:0][ENTRIES-1:0] useful_q;
  logic [ITTAGE_TABLES-1:0][ENTRIES-1:0] useful_next;

  assign meta_u = ftq_bp_update.meta.ittage;
  assign indirect_u = ftq_bp_update.end_taken
      && (ftq_bp_update.end_kind == CTI_IND || ftq_bp_update.end_kind == CTI_IND_CALL);

  // First slot predicted taken, in offset order
  always_comb begin
    for (int s = 0; s < BTB_SLOTS; s++) taken_u[s] = ftq_bp_update.slots[s].taken;
    first_u = !(taken_u[0]
        && (!taken_u[1] || ftq_bp_update.slots[0].offset <= ftq_bp_update.slots[1].offset));
    predicted_u = (|taken_u) && ftq_bp_update.slots[first_u].offset == ftq_bp_update.end_offset
        && (ftq_bp_update.slots[first_u].kind == CTI_IND
        || ftq_bp_update.slots[first_u].kind == CTI_IND_CALL);
    predicted_target_u = (meta_u.provider != '0) ? widen(meta_u.provider_target) :
        ftq_bp_update.slots[first_u].target;
    correct_u = predicted_u && predicted_target_u == ftq_bp_update.end_target;
  end

  // ALLOCATION CHOICE
  // Every other allocation passes over the lowest qualifying table, so two
  // contexts that share an index there cannot keep evicting each other.
  logic skip_q;
  logic [ITTAGE_TABLES-1:0] qualifies_u;
  logic [ITTAGE_TABLES-1:0] chosen_u;
  logic allocate_u;

  always_comb begin
    int unsigned found;
    for (int i = 0; i < ITTAGE_TABLES; i++) begin
      qualifies_u[i] = 3'(i + 1) > meta_u.provider
          && (!meta_u.valid[i] || !useful_q[i][meta_u.index[i]]);
    end
    chosen_u = '0;
    found = 0;
    for (int i = 0; i < ITTAGE_TABLES; i++) begin
      if (qualifies_u[i]) begin
        if (found == 0 || (found == 1 && skip_q)) chosen_u = ITTAGE_TABLES'(1) << i;
        found++;
      end
    end
    allocate_u = !correct_u && (|qualifies_u);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) skip_q <= 1'b0;
    else if (bp_ittage_update && indirect_u && allocate_u) skip_q <= !skip_q;
  end

  always_comb begin
    clw_ittage_entry_t entry;
    write_valid = '0;
    write_index = meta_u.index;
    write_entry = '0;
    useful_next = useful_q;

    for (int i = 0; i < ITTAGE_TABLES; i++) begin
      // Provider
      entry.valid = 1'b1;
      entry.tag = meta_u.tag[i];
      entry.target = meta_u.provider_target;
      entry.ctr = meta_u.provider_ctr;
      if (3'(i + 1) == meta_u.provider) begin
        if (widen(meta_u.provider_target) == ftq_bp_update.end_target) begin
          if (meta_u.provider_ctr != 2'd3) entry.ctr = meta_u.provider_ctr + 2'd1;
          useful_next[i][meta_u.index[i]] = 1'b1;
        end else if (meta_u.provider_ctr == '0) begin
          entry.target = ftq_bp_update.end_target[ITTAGE_TARGET_WIDTH:1];
        end else begin
          entry.ctr = meta_u.provider_ctr - 2'd1;
        end
        write_entry[i] = entry;
        write_valid[i] = bp_ittage_update && indirect_u
            && (entry.ctr != meta_u.provider_ctr || entry.target != meta_u.provider_target);
      end

      // Allocation
      if (allocate_u && chosen_u[i]) begin
        write_entry[i] = '{
            valid: 1'b1,
            tag: meta_u.tag[i],
            target: ftq_bp_update.end_target[ITTAGE_TARGET_WIDTH:1],
            ctr: '0
        };
        write_valid[i] = bp_ittage_update && indirect_u;
        useful_next[i][meta_u.index[i]] = 1'b0;
      end
    end

    // Every table above the provider is useful
    if (!correct_u && !allocate_u) begin
      for (int i = 0; i < ITTAGE_TABLES; i++) begin
        if (3'(i + 1) > meta_u.provider) useful_next[i][meta_u.index[i]] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) useful_q <= '0;
    else if (bp_ittage_update && indirect_u) useful_q <= useful_next;
  end

endmodule
