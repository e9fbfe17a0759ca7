// Indirect target predictor over four history-indexed tables.
module clw_ittage
  import clw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // LOOKUP IN COPY A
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

    // LOOKUP IN COPY B
    input  logic             bp_ittage_copy_b_req_s0,
    input  logic             bp_ittage_copy_b_valid_s0,
    /* verilator lint_off UNUSEDSIGNAL */
    input  clw_pc_t          bp_ittage_copy_b_pc_s0,
    input  clw_hist_ckpt_t   bp_ittage_copy_b_hist_s0,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             bp_ittage_copy_b_valid_s1,
    output logic             ittage_bp_copy_b_hit_s2,
    output clw_pc_t          ittage_bp_copy_b_target_s2,
    output clw_ittage_meta_t ittage_bp_copy_b_meta_s2,

    // UPDATE
    input clw_block_count_t bp_ittage_update,  // blocks accepted
    // Only the second valid, the block end, the slots and this unit's
    // metadata are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [BLOCKS_PER_CYCLE-1:0] ftq_bp_update_valid,
    input clw_bp_update_t [BLOCKS_PER_CYCLE-1:0] ftq_bp_update,
    /* verilator lint_on UNUSEDSIGNAL */
    output clw_block_count_t ittage_bp_update_take,
    output logic ittage_bp_force  // a write has waited too long
);

  localparam int unsigned ROWS = (1 << ITTAGE_INDEX_WIDTH) / 2;
  localparam int unsigned ROW_WIDTH = ITTAGE_INDEX_WIDTH - 1;
  localparam int unsigned ENTRIES = 1 << ITTAGE_INDEX_WIDTH;

  typedef logic [ITTAGE_INDEX_WIDTH-1:0] index_t;
  typedef logic [ITTAGE_TAG_WIDTH-1:0] tag_t;
  typedef logic [ITTAGE_TARGET_WIDTH-1:0] target_t;
  typedef logic [ROW_WIDTH-1:0] row_t;
  typedef index_t [ITTAGE_TABLES-1:0] indices_t;
  typedef tag_t [ITTAGE_TABLES-1:0] tags_t;
  typedef clw_ittage_entry_t [ITTAGE_TABLES-1:0] entries_t;

  typedef struct packed {
    logic indirect;  // the block ends in a taken indirect transfer
    logic allocate;
    logic [ITTAGE_TABLES-1:0] write;
    entries_t entry;
    logic [ITTAGE_TABLES-1:0] useful_write;  // useful bit at the block's index
    logic [ITTAGE_TABLES-1:0] useful_value;
  } training_t;

  function automatic clw_pc_t widen(target_t target);
    return {{(XLEN - ITTAGE_TARGET_WIDTH - 1) {target[ITTAGE_TARGET_WIDTH-1]}}, target, 1'b0};
  endfunction

  // INDEX AND TAG
  // Table i takes the folds of tagged table 2i.
  // The hashes take whole records and use some bits.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic indices_t index_of(clw_pc_t pc, clw_hist_ckpt_t hist);
    indices_t index;
    for (int i = 0; i < ITTAGE_TABLES; i++) begin
      logic [TAGE_INDEX_WIDTH-1:0] fold_index;
      fold_index = hist.fold_index[2*i+1];
      index[i] = pc[9:1] ^ pc[18:10] ^ fold_index[8:0] ^ index_t'(fold_index[10:9])
          ^ index_t'(hist.path >> i);
    end
    return index;
  endfunction

  function automatic tags_t tag_of(clw_pc_t pc, clw_hist_ckpt_t hist);
    tags_t tag;
    for (int i = 0; i < ITTAGE_TABLES; i++) begin
      tag[i] = pc[18:10] ^ hist.fold_tag0[2*i+1][8:0] ^ {hist.fold_tag1[2*i+1][7:0], 1'b0};
    end
    return tag;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // PROVIDER
  function automatic clw_ittage_meta_t provide(logic read, indices_t index, tags_t tag,
                                               entries_t entry);
    clw_ittage_meta_t meta;
    meta = '0;
    for (int i = 0; i < ITTAGE_TABLES; i++) begin
      meta.index[i] = index[i];
      meta.tag[i]   = tag[i];
      meta.valid[i] = read && entry[i].valid;
      if (meta.valid[i] && entry[i].tag == tag[i]) begin
        meta.provider = 3'(i + 1);
        meta.provider_ctr = entry[i].ctr;
        meta.provider_target = entry[i].target;
      end
    end
    return meta;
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
  logic read_s0;
  indices_t index_s0;
  tags_t tag_s0;
  logic copy_b_read_s0;
  indices_t copy_b_index_s0;
  tags_t copy_b_tag_s0;

  assign read_s0 = bp_ittage_req_s0 && !sweep_q;
  assign index_s0 = index_of(bp_ittage_pc_s0, bp_ittage_hist_s0);
  assign tag_s0 = tag_of(bp_ittage_pc_s0, bp_ittage_hist_s0);
  assign copy_b_read_s0 = bp_ittage_copy_b_req_s0 && !sweep_q;
  assign copy_b_index_s0 = index_of(bp_ittage_copy_b_pc_s0, bp_ittage_copy_b_hist_s0);
  assign copy_b_tag_s0 = tag_of(bp_ittage_copy_b_pc_s0, bp_ittage_copy_b_hist_s0);

  // TABLES
  entries_t entry_s1;
  entries_t copy_b_entry_s1;
  logic [ITTAGE_TABLES-1:0] write_valid;
  indices_t write_index;
  entries_t write_entry;
  logic [ITTAGE_TABLES-1:0] write_waiting;
  logic [ITTAGE_TABLES-1:0] write_late;

  for (genvar i = 0; i < ITTAGE_TABLES; i++) begin : g_table
    clw_ittage_table u_table (
        .clk            (clk),
        .rst_n          (rst_n),
        .sweep          (sweep_q),
        .sweep_row      (sweep_row_q),
        .read_s0        (read_s0),
        .index_s0       (index_s0[i]),
        .entry_s1       (entry_s1[i]),
        .copy_b_read_s0 (copy_b_read_s0),
        .copy_b_index_s0(copy_b_index_s0[i]),
        .copy_b_entry_s1(copy_b_entry_s1[i]),
        .write_valid    (write_valid[i]),
        .write_index    (write_index[i]),
        .write_entry    (write_entry[i]),
        .write_waiting  (write_waiting[i]),
        .write_late     (write_late[i])
    );
  end

  assign ittage_bp_force = |write_late;

  // S1 PROVIDER
  logic read_s1;
  indices_t index_s1;
  tags_t tag_s1;
  logic copy_b_read_s1;
  indices_t copy_b_index_s1;
  tags_t copy_b_tag_s1;

  always_ff @(posedge clk) begin
    if (bp_ittage_valid_s0) begin
      read_s1  <= read_s0;
      index_s1 <= index_s0;
      tag_s1   <= tag_s0;
    end
    if (bp_ittage_copy_b_valid_s0) begin
      copy_b_read_s1  <= copy_b_read_s0;
      copy_b_index_s1 <= copy_b_index_s0;
      copy_b_tag_s1   <= copy_b_tag_s0;
    end
  end

  // S2 TARGET
  always_ff @(posedge clk) begin
    if (bp_ittage_valid_s1) ittage_bp_meta_s2 <= provide(read_s1, index_s1, tag_s1, entry_s1);
    if (bp_ittage_copy_b_valid_s1) begin
      ittage_bp_copy_b_meta_s2 <=
          provide(copy_b_read_s1, copy_b_index_s1, copy_b_tag_s1, copy_b_entry_s1);
    end
  end

  assign ittage_bp_hit_s2 = ittage_bp_meta_s2.provider != '0;
  assign ittage_bp_target_s2 = widen(ittage_bp_meta_s2.provider_target);
  assign ittage_bp_copy_b_hit_s2 = ittage_bp_copy_b_meta_s2.provider != '0;
  assign ittage_bp_copy_b_target_s2 = widen(ittage_bp_copy_b_meta_s2.provider_target);

  // TRAINING RULE
  // Every other allocation passes over the lowest qualifying table, so two
  // contexts that share an index there cannot keep evicting each other. The
  // provider's write and an allocation always fall into different tables.
  // The rule reads some fields of the record and the metadata.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic training_t train(clw_bp_update_t update, logic [ITTAGE_TABLES-1:0] useful,
                                      logic skip);
    training_t result;
    clw_ittage_meta_t meta;
    logic [BTB_SLOTS-1:0] taken;
    logic first;
    logic predicted;
    clw_pc_t predicted_target;
    logic correct;
    logic [ITTAGE_TABLES-1:0] qualifies;
    logic [ITTAGE_TABLES-1:0] chosen;
    int unsigned found;

    meta = update.meta.ittage;
    result = '0;
    result.indirect = update.end_taken
        && (update.end_kind == CTI_IND || update.end_kind == CTI_IND_CALL);

    // first slot predicted taken, in offset order
    for (int s = 0; s < BTB_SLOTS; s++) taken[s] = update.slots[s].taken;
    first = !(taken[0] && (!taken[1] || update.slots[0].offset <= update.slots[1].offset));
    predicted = (|taken) && update.slots[first].offset == update.end_offset
        && (update.slots[first].kind == CTI_IND || update.slots[first].kind == CTI_IND_CALL);
    predicted_target = (meta.provider != '0) ? widen(meta.provider_target) :
        update.slots[first].target;
    correct = predicted && predicted_target == update.end_target;

    // allocation choice
    for (int i = 0; i < ITTAGE_TABLES; i++) begin
      qualifies[i] = 3'(i + 1) > meta.provider && (!meta.valid[i] || !useful[i]);
    end
    chosen = '0;
    found  = 0;
    for (int i = 0; i < ITTAGE_TABLES; i++) begin
      if (qualifies[i]) begin
        if (found == 0 || (found == 1 && skip)) chosen = ITTAGE_TABLES'(1) << i;
        found++;
      end
    end
    result.allocate = result.indirect && !correct && (|qualifies);

    for (int i = 0; i < ITTAGE_TABLES; i++) begin
      clw_ittage_entry_t entry;

      // provider
      entry.valid  = 1'b1;
      entry.tag    = meta.tag[i];
      entry.target = meta.provider_target;
      entry.ctr    = meta.provider_ctr;
      if (3'(i + 1) == meta.provider) begin
        if (widen(meta.provider_target) == update.end_target) begin
          if (meta.provider_ctr != 2'd3) entry.ctr = meta.provider_ctr + 2'd1;
          result.useful_write[i] = result.indirect;
          result.useful_value[i] = 1'b1;
        end else if (meta.provider_ctr == '0) begin
          entry.target = update.end_target[ITTAGE_TARGET_WIDTH:1];
        end else begin
          entry.ctr = meta.provider_ctr - 2'd1;
        end
        result.entry[i] = entry;
        result.write[i] = result.indirect
            && (entry.ctr != meta.provider_ctr || entry.target != meta.provider_target);
      end

      // allocation
      if (result.allocate && chosen[i]) begin
        result.entry[i] = '{
            valid: 1'b1,
            tag: meta.tag[i],
            target: update.end_target[ITTAGE_TARGET_WIDTH:1],
            ctr: '0
        };
        result.write[i] = 1'b1;
        result.useful_write[i] = 1'b1;
        result.useful_value[i] = 1'b0;
      end

      // every table above the provider is useful
      if (result.indirect && !correct && !(|qualifies) && 3'(i + 1) > meta.provider) begin
        result.useful_write[i] = 1'b1;
        result.useful_value[i] = 1'b0;
      end
    end
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // UPDATE PAIR
  // Useful bits sit in flops so that clearing them needs no table read. The
  // second block sees them and the skip bit as the first leaves them.
  logic [ITTAGE_TABLES-1:0][ENTRIES-1:0] useful_q;
  logic skip_q;
  logic [ITTAGE_TABLES-1:0] first_useful;
  logic [ITTAGE_TABLES-1:0] second_useful;
  // Of the metadata only the indices are read here, and of the second
  // block's training only its writes and useful bits.
  /* verilator lint_off UNUSEDSIGNAL */
  clw_ittage_meta_t first_meta;
  clw_ittage_meta_t second_meta;
  training_t first_training;
  training_t second_training;
  /* verilator lint_on UNUSEDSIGNAL */
  logic ready;
  logic second_quiet;

  assign first_meta  = ftq_bp_update[0].meta.ittage;
  assign second_meta = ftq_bp_update[1].meta.ittage;

  always_comb begin
    for (int i = 0; i < ITTAGE_TABLES; i++) first_useful[i] = useful_q[i][first_meta.index[i]];
  end

  assign first_training = train(ftq_bp_update[0], first_useful, skip_q);

  always_comb begin
    for (int i = 0; i < ITTAGE_TABLES; i++) begin
      second_useful[i] = useful_q[i][second_meta.index[i]];
      if (first_training.useful_write[i] && first_meta.index[i] == second_meta.index[i]) begin
        second_useful[i] = first_training.useful_value[i];
      end
    end
  end

  assign second_training = train(ftq_bp_update[1], second_useful, skip_q ^ first_training.allocate);

  // The second block is taken only when it writes no table, so the writes of
  // a pair are always those of the first.
  assign ready = !sweep_q && !(|write_waiting);
  assign second_quiet = ftq_bp_update_valid[1] && !(|second_training.write);
  assign ittage_bp_update_take = !ready ? 2'd0 : second_quiet ? 2'd2 : 2'd1;

  assign write_valid = (bp_ittage_update != '0) ? first_training.write : '0;
  assign write_index = first_meta.index;
  assign write_entry = first_training.entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skip_q <= 1'b0;
    end else if ((bp_ittage_update != '0) && first_training.allocate) begin
      skip_q <= !skip_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      useful_q <= '0;
    end else begin
      for (int i = 0; i < ITTAGE_TABLES; i++) begin
        if ((bp_ittage_update != '0) && first_training.useful_write[i]) begin
          useful_q[i][first_meta.index[i]] <= first_training.useful_value[i];
        end
        if ((bp_ittage_update == 2'd2) && second_training.useful_write[i]) begin
          useful_q[i][second_meta.index[i]] <= second_training.useful_value[i];
        end
      end
    end
  end

endmodule
