// Next-PC selection and the micro-BTB, searched for two blocks a cycle.
module clw_npc
  import clw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // NEXT-PC SOURCES, HIGHEST PRIORITY FIRST
    input logic             ifu_init_done,
    input clw_pc_t          boot_pc,
    input logic             bp_npc_restart,
    input clw_pc_t          bp_npc_restart_pc,
    input logic             bp_npc_override_s2,
    input clw_pc_t          bp_npc_override_pc_s2,
    input clw_block_count_t bp_npc_advance_s0,

    // S0 BLOCKS, A AT INDEX 0
    output clw_pc_t       [BLOCKS_PER_CYCLE-1:0]                 npc_bp_pc_s0,
    output logic          [BLOCKS_PER_CYCLE-1:0]                 npc_bp_hit_s0,
    output clw_offset_t   [BLOCKS_PER_CYCLE-1:0]                 npc_bp_end_s0,
    output clw_cti_kind_e [BLOCKS_PER_CYCLE-1:0]                 npc_bp_kind_s0,
    output clw_pc_t       [BLOCKS_PER_CYCLE-1:0]                 npc_bp_target_s0,
    output logic          [BLOCKS_PER_CYCLE-1:0][PATH_WIDTH-1:0] npc_bp_branch_s0,  // b[16:1]

    // TRAINING FROM S2, OLDER AT INDEX 0
    input logic          [BLOCKS_PER_CYCLE-1:0] bp_npc_train_s2,
    // Training keeps the tag bits of the start PC and drops target bit 0.
    /* verilator lint_off UNUSEDSIGNAL */
    input clw_pc_t       [BLOCKS_PER_CYCLE-1:0] bp_npc_train_pc_s2,
    input logic          [BLOCKS_PER_CYCLE-1:0] bp_npc_train_taken_s2,
    input clw_offset_t   [BLOCKS_PER_CYCLE-1:0] bp_npc_train_end_s2,
    input clw_cti_kind_e [BLOCKS_PER_CYCLE-1:0] bp_npc_train_kind_s2,
    input clw_pc_t       [BLOCKS_PER_CYCLE-1:0] bp_npc_train_target_s2,
    /* verilator lint_on UNUSEDSIGNAL */

    // BTB SLOT CORRECTION
    input logic        bp_npc_fix,
    /* verilator lint_off UNUSEDSIGNAL */
    input clw_pc_t     bp_npc_fix_pc,
    /* verilator lint_on UNUSEDSIGNAL */
    input clw_offset_t bp_npc_fix_end
);

  localparam int unsigned ENTRIES = 32;
  localparam int unsigned INDEX_WIDTH = $clog2(ENTRIES);
  localparam int unsigned TAG_WIDTH = 23;
  localparam logic [1:0] USEFUL_MAX = 2'd3;

  typedef logic [TAG_WIDTH-1:0] tag_t;
  typedef logic [INDEX_WIDTH-1:0] index_t;

  typedef struct packed {
    clw_offset_t end_offset;
    clw_cti_kind_e kind;
    logic [XLEN-2:0] target;  // bits 63 to 1
  } block_end_t;

  // ENTRIES
  logic [ENTRIES-1:0] valid_q;
  logic [ENTRIES-1:0][1:0] useful_q;
  tag_t [ENTRIES-1:0] tag_q;
  block_end_t [ENTRIES-1:0] end_q;
  logic [ENTRIES-1:0][PATH_WIDTH-1:0] branch_q;
  index_t victim_q;

  // SEARCHES
  clw_pc_t pc_q;
  clw_pc_t pc_next;
  clw_pc_t [BLOCKS_PER_CYCLE-1:0] search_pc;
  clw_pc_t [BLOCKS_PER_CYCLE-1:0] search_next_pc;
  logic [BLOCKS_PER_CYCLE-1:0][ENTRIES-1:0] lookup_match;
  logic [BLOCKS_PER_CYCLE-1:0][BLOCKS_PER_CYCLE-1:0] search_forward;  // [search][record]

  // Training stage, one cycle after s2
  logic [BLOCKS_PER_CYCLE-1:0] train_q;
  tag_t [BLOCKS_PER_CYCLE-1:0] train_tag_q;  // start PC bits 23 to 1
  logic [BLOCKS_PER_CYCLE-1:0] train_taken_q;
  block_end_t [BLOCKS_PER_CYCLE-1:0] train_end_q;
  logic [BLOCKS_PER_CYCLE-1:0][PATH_WIDTH-1:0] train_branch;

  // Older record, on the registered table
  logic [ENTRIES-1:0] older_match;
  logic older_hit;
  logic older_same;
  logic older_free_found;
  index_t older_free_index;
  logic older_count;
  logic older_rewrite;
  logic older_allocate;
  logic victim_advance;
  logic older_drop;
  logic [ENTRIES-1:0] older_write;

  // Table as the older record leaves it
  logic [ENTRIES-1:0] middle_valid;
  logic [ENTRIES-1:0][1:0] middle_useful;
  index_t middle_victim;

  // Younger record, on that table
  logic [ENTRIES-1:0] younger_tag_match;
  logic [ENTRIES-1:0] younger_match;
  logic younger_same_tag;
  logic younger_hit;
  logic younger_same;
  block_end_t younger_found_end;
  logic younger_free_found;
  index_t younger_free_index;
  logic younger_count;
  logic younger_rewrite;
  logic younger_allocate;
  logic younger_countdown;
  logic younger_drop;
  logic [ENTRIES-1:0] younger_write;

  // Read only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BLOCKS_PER_CYCLE-1:0][ENTRIES-1:0] train_match;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [ENTRIES-1:0] fix_match;
  logic [ENTRIES-1:0] valid_next;
  logic [ENTRIES-1:0][1:0] useful_next;

  // LOWEST SET BIT
  // A five-level tree, so the search is as deep as a 32-input OR.
  function automatic logic [INDEX_WIDTH:0] lowest(logic [ENTRIES-1:0] bits);
    logic   [ENTRIES-1:0] found;
    index_t [ENTRIES-1:0] index;
    found = bits;
    for (int i = 0; i < ENTRIES; i++) index[i] = index_t'(i);
    for (int level = 0; level < INDEX_WIDTH; level++) begin
      for (int i = 0; i < ENTRIES; i += 2 << level) begin
        if (!found[i]) begin
          found[i] = found[i+(1<<level)];
          index[i] = index[i+(1<<level)];
        end
      end
    end
    return {found[0], index[0]};
  endfunction

  // Invalid entries go first, then unused ones. Taking the lowest unused
  // entry alone would let each new block evict the one allocated before it.
  function automatic logic [INDEX_WIDTH:0] free_entry(logic [ENTRIES-1:0] valid,
                                                      logic [ENTRIES-1:0][1:0] useful);
    logic [  ENTRIES-1:0] unused;
    logic [INDEX_WIDTH:0] invalid_first;
    logic [INDEX_WIDTH:0] unused_first;
    for (int i = 0; i < ENTRIES; i++) unused[i] = valid[i] && (useful[i] == 2'd0);
    invalid_first = lowest(~valid);
    unused_first  = lowest(unused);
    return invalid_first[INDEX_WIDTH] ? invalid_first : unused_first;
  endfunction

  // Entry of a one-hot match, read through an AND-OR tree.
  function automatic block_end_t read_end(logic [ENTRIES-1:0] onehot,
                                          block_end_t [ENTRIES-1:0] entries);
    block_end_t found;
    found = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (onehot[i]) found = found | entries[i];
    end
    return found;
  endfunction

  function automatic logic [PATH_WIDTH-1:0] read_branch(
      logic [ENTRIES-1:0] onehot, logic [ENTRIES-1:0][PATH_WIDTH-1:0] entries);
    logic [PATH_WIDTH-1:0] found;
    found = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (onehot[i]) found = found | entries[i];
    end
    return found;
  endfunction

  function automatic clw_pc_t sequential(logic [XLEN-1:5] window);
    return {window + 59'd1, 5'b0};
  endfunction

  // S0 SEARCHES
  // A is searched at the PC register and B at A's next PC, in series. The
  // training stage writes the table at the end of its cycle, so both of its
  // records are forwarded to both searches, the younger first. A one-block
  // loop then hits on its second iteration, after one override. A taken
  // record that finds no free entry is forwarded all the same and hits once.
  assign search_pc[0] = pc_q;
  assign search_pc[1] = search_next_pc[0];

  for (genvar s = 0; s < BLOCKS_PER_CYCLE; s++) begin : g_search
    block_end_t table_end;
    block_end_t found_end;

    always_comb begin
      for (int i = 0; i < ENTRIES; i++) begin
        lookup_match[s][i] = valid_q[i] && (tag_q[i] == search_pc[s][TAG_WIDTH:1]);
      end
      for (int r = 0; r < BLOCKS_PER_CYCLE; r++) begin
        search_forward[s][r] = train_q[r] && (train_tag_q[r] == search_pc[s][TAG_WIDTH:1]);
      end
    end

    assign table_end = read_end(lookup_match[s], end_q);

    always_comb begin
      npc_bp_hit_s0[s] = |lookup_match[s];
      found_end = table_end;
      npc_bp_branch_s0[s] = read_branch(lookup_match[s], branch_q);
      if (search_forward[s][1]) begin
        npc_bp_hit_s0[s] = train_taken_q[1];
        found_end = train_end_q[1];
        npc_bp_branch_s0[s] = train_branch[1];
      end else if (search_forward[s][0]) begin
        npc_bp_hit_s0[s] = train_taken_q[0];
        found_end = train_end_q[0];
        npc_bp_branch_s0[s] = train_branch[0];
      end
    end

    assign npc_bp_pc_s0[s] = search_pc[s];
    assign npc_bp_end_s0[s] = found_end.end_offset;
    assign npc_bp_kind_s0[s] = found_end.kind;
    assign npc_bp_target_s0[s] = {found_end.target, 1'b0};
    assign search_next_pc[s] = npc_bp_hit_s0[s] ? npc_bp_target_s0[s] : sequential(
        search_pc[s][XLEN-1:5]
    );
  end

  // NEXT PC
  always_comb begin
    if (!ifu_init_done) pc_next = boot_pc;
    else if (bp_npc_restart) pc_next = bp_npc_restart_pc;
    else if (bp_npc_override_s2) pc_next = bp_npc_override_pc_s2;
    else if (bp_npc_advance_s0[1]) pc_next = search_next_pc[1];
    else pc_next = search_next_pc[0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pc_q <= '0;
    end else if (!ifu_init_done || bp_npc_restart || bp_npc_override_s2 ||
                 (bp_npc_advance_s0 != '0)) begin
      pc_q <= pc_next;
    end
  end

  // TRAINING STAGE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      train_q <= '0;
    end else begin
      train_q <= bp_npc_train_s2;
    end
  end

  for (genvar r = 0; r < BLOCKS_PER_CYCLE; r++) begin : g_record
    always_ff @(posedge clk) begin
      if (bp_npc_train_s2[r]) begin
        train_tag_q[r] <= bp_npc_train_pc_s2[r][TAG_WIDTH:1];
        train_taken_q[r] <= bp_npc_train_taken_s2[r];
        train_end_q[r].end_offset <= bp_npc_train_end_s2[r];
        train_end_q[r].kind <= bp_npc_train_kind_s2[r];
        train_end_q[r].target <= bp_npc_train_target_s2[r][XLEN-1:1];
      end
    end

    assign train_branch[r] = {train_tag_q[r][15:4], 4'b0} + PATH_WIDTH'(train_end_q[r].end_offset);
  end

  // OLDER RECORD
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      older_match[i] = valid_q[i] && (tag_q[i] == train_tag_q[0]);
    end
  end

  assign older_hit = |older_match;
  assign older_same = read_end(older_match, end_q) == train_end_q[0];
  assign {older_free_found, older_free_index} = free_entry(valid_q, useful_q);

  assign older_count = train_q[0] && train_taken_q[0] && older_hit && older_same;
  assign older_rewrite = train_q[0] && train_taken_q[0] && older_hit && !older_same;
  assign older_allocate = train_q[0] && train_taken_q[0] && !older_hit && older_free_found;
  assign older_drop = train_q[0] && !train_taken_q[0] && older_hit;

  always_comb begin
    victim_advance = 1'b0;
    if (train_q[0] && train_taken_q[0] && !older_hit && !older_free_found) begin
      victim_advance = 1'b1;
    end
  end

  always_comb begin
    middle_valid  = valid_q;
    middle_useful = useful_q;
    older_write   = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (older_count && older_match[i] && (useful_q[i] != USEFUL_MAX)) begin
        middle_useful[i] = useful_q[i] + 2'd1;
      end
      if (older_rewrite && older_match[i]) older_write[i] = 1'b1;
      if (older_allocate && (older_free_index == index_t'(i))) begin
        older_write[i]   = 1'b1;
        middle_valid[i]  = 1'b1;
        middle_useful[i] = 2'd0;
      end
      if (victim_advance && (victim_q == index_t'(i))) middle_useful[i] = useful_q[i] - 2'd1;
      if (older_drop && older_match[i]) middle_valid[i] = 1'b0;
    end
  end

  assign middle_victim = victim_q + index_t'(victim_advance);

  // YOUNGER RECORD
  // An entry that the older record wrote holds the older's tag and end, so
  // a younger record of that tag finds it there and never takes a second.
  assign younger_same_tag = train_tag_q[1] == train_tag_q[0];

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      younger_tag_match[i] = tag_q[i] == train_tag_q[1];
      younger_match[i] = middle_valid[i] &&
          (older_write[i] ? younger_same_tag : younger_tag_match[i]);
    end
  end

  assign younger_hit = |younger_match;
  assign younger_found_end = (|(younger_match & older_write)) ? train_end_q[0] : read_end(
      younger_match, end_q
  );
  assign younger_same = younger_found_end == train_end_q[1];
  assign {younger_free_found, younger_free_index} = free_entry(middle_valid, middle_useful);

  assign younger_count = train_q[1] && train_taken_q[1] && younger_hit && younger_same;
  assign younger_rewrite = train_q[1] && train_taken_q[1] && younger_hit && !younger_same;
  assign younger_allocate = train_q[1] && train_taken_q[1] && !younger_hit && younger_free_found;
  assign younger_countdown = train_q[1] && train_taken_q[1] && !younger_hit && !younger_free_found;
  assign younger_drop = train_q[1] && !train_taken_q[1] && younger_hit;

  // A corrected BTB slot also removes the micro-BTB block that ends there,
  // which would otherwise stand on the BTB miss and predict it again.
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      fix_match[i] = bp_npc_fix && valid_q[i] && (tag_q[i] == bp_npc_fix_pc[TAG_WIDTH:1]) &&
          (end_q[i].end_offset == bp_npc_fix_end);
    end
  end

  always_comb begin
    valid_next = middle_valid;
    useful_next = middle_useful;
    younger_write = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (younger_count && younger_match[i] && (middle_useful[i] != USEFUL_MAX)) begin
        useful_next[i] = middle_useful[i] + 2'd1;
      end
      if (younger_rewrite && younger_match[i]) younger_write[i] = 1'b1;
      if (younger_allocate && (younger_free_index == index_t'(i))) begin
        younger_write[i] = 1'b1;
        valid_next[i] = 1'b1;
        useful_next[i] = 2'd0;
      end
      if (younger_countdown && (middle_victim == index_t'(i))) begin
        useful_next[i] = middle_useful[i] - 2'd1;
      end
      if (younger_drop && younger_match[i]) valid_next[i] = 1'b0;
    end
    valid_next = valid_next & ~fix_match;
  end

  assign train_match[0] = older_match;
  assign train_match[1] = younger_match;

  // TABLE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q  <= '0;
      useful_q <= '0;
      victim_q <= '0;
    end else begin
      valid_q  <= valid_next;
      useful_q <= useful_next;
      if (victim_advance || younger_countdown) begin
        victim_q <= middle_victim + index_t'(younger_countdown);
      end
    end
  end

  // The younger record's write goes last, as it is applied after the older's.
  for (genvar i = 0; i < ENTRIES; i++) begin : g_entry
    always_ff @(posedge clk) begin
      if (younger_write[i]) begin
        tag_q[i] <= train_tag_q[1];
        end_q[i] <= train_end_q[1];
        branch_q[i] <= train_branch[1];
      end else if (older_write[i]) begin
        tag_q[i] <= train_tag_q[0];
        end_q[i] <= train_end_q[0];
        branch_q[i] <= train_branch[0];
      end
    end
  end

endmodule
