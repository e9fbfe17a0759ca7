// Next-PC selection and the micro-BTB.
module clw_npc
  import clw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // NEXT-PC SOURCES, HIGHEST PRIORITY FIRST
    input logic    ifu_init_done,
    input clw_pc_t boot_pc,
    input logic    bp_npc_restart,
    input clw_pc_t bp_npc_restart_pc,
    input logic    bp_npc_override_s2,
    input clw_pc_t bp_npc_override_pc_s2,
    input logic    bp_npc_advance_s0,

    // S0 BLOCK
    output clw_pc_t                        npc_bp_pc_s0,
    output logic                           npc_bp_hit_s0,
    output clw_offset_t                    npc_bp_end_s0,
    output clw_cti_kind_e                  npc_bp_kind_s0,
    output clw_pc_t                        npc_bp_target_s0,
    output logic          [PATH_WIDTH-1:0] npc_bp_branch_s0,  // b[16:1] of the hit entry

    // TRAINING FROM S2
    input logic          bp_npc_train_s2,
    // Training keeps the tag bits of the start PC and drops target bit 0.
    /* verilator lint_off UNUSEDSIGNAL */
    input clw_pc_t       bp_npc_train_pc_s2,
    input logic          bp_npc_train_taken_s2,
    input clw_offset_t   bp_npc_train_end_s2,
    input clw_cti_kind_e bp_npc_train_kind_s2,
    input clw_pc_t       bp_npc_train_target_s2,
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

  // ENTRIES
  logic [ENTRIES-1:0] valid_q;
  logic [ENTRIES-1:0][1:0] useful_q;
  tag_t [ENTRIES-1:0] tag_q;
  clw_offset_t [ENTRIES-1:0] end_q;
  clw_cti_kind_e [ENTRIES-1:0] kind_q;
  logic [ENTRIES-1:0][XLEN-2:0] target_q;  // bits 63 to 1
  logic [ENTRIES-1:0][PATH_WIDTH-1:0] branch_q;
  index_t victim_q;

  clw_pc_t pc_q;
  clw_pc_t pc_next;
  clw_pc_t sequential_pc;

  logic [ENTRIES-1:0] lookup_match;
  logic table_hit;
  logic lookup_hit;
  clw_offset_t table_end;
  clw_cti_kind_e table_kind;
  clw_pc_t table_target;
  logic [PATH_WIDTH-1:0] table_branch;
  logic train_forward;

  // training stage, one cycle after s2
  logic train_q;
  tag_t train_tag_q;  // start PC bits 23 to 1
  logic train_taken_q;
  clw_offset_t train_end_q;
  clw_cti_kind_e train_kind_q;
  logic [XLEN-2:0] train_target_q;

  logic [ENTRIES-1:0] train_match;
  logic train_hit;
  index_t train_index;
  logic train_same;
  logic [ENTRIES-1:0] train_unused;
  logic train_invalid_found;
  index_t train_invalid_index;
  logic train_unused_found;
  index_t train_unused_index;
  logic train_any_free;
  index_t train_free_index;
  logic [PATH_WIDTH-1:0] train_branch;

  logic write_entry;
  index_t write_index;
  logic [ENTRIES-1:0] valid_next;
  logic [ENTRIES-1:0][1:0] useful_next;
  logic victim_advance;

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

  // Index of a one-hot vector.
  function automatic index_t encode(logic [ENTRIES-1:0] onehot);
    index_t index;
    index = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (onehot[i]) index = index | index_t'(i);
    end
    return index;
  endfunction

  // S0 LOOKUP
  // Training never allocates a tag that is present, so at most one entry
  // matches and the hit entry is read through an AND-OR tree.
  always_comb begin
    table_end = '0;
    table_kind = CTI_NONE;
    table_target = '0;
    table_branch = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      lookup_match[i] = valid_q[i] && (tag_q[i] == pc_q[TAG_WIDTH:1]);
      if (lookup_match[i]) begin
        table_end = table_end | end_q[i];
        table_kind = clw_cti_kind_e'(table_kind | kind_q[i]);
        table_target = table_target | {target_q[i], 1'b0};
        table_branch = table_branch | branch_q[i];
      end
    end
  end

  assign table_hit = |lookup_match;

  // TRAINING FORWARD
  // The training stage writes the table at the end of its cycle, so its
  // record is forwarded to the lookup of that cycle. A one-block loop then
  // hits on its second iteration, after one override. A taken record that
  // finds no free entry is forwarded all the same and hits once.
  assign train_forward = train_q && train_tag_q == pc_q[TAG_WIDTH:1];
  assign lookup_hit = train_forward ? train_taken_q : table_hit;

  always_comb begin
    npc_bp_end_s0 = table_end;
    npc_bp_kind_s0 = table_kind;
    npc_bp_target_s0 = table_target;
    npc_bp_branch_s0 = table_branch;
    if (train_forward) begin
      npc_bp_end_s0 = train_end_q;
      npc_bp_kind_s0 = train_kind_q;
      npc_bp_target_s0 = {train_target_q, 1'b0};
      npc_bp_branch_s0 = train_branch;
    end
  end

  assign npc_bp_pc_s0  = pc_q;
  assign npc_bp_hit_s0 = lookup_hit;

  // NEXT PC
  assign sequential_pc = {pc_q[XLEN-1:5] + 59'd1, 5'b0};

  always_comb begin
    if (!ifu_init_done) pc_next = boot_pc;
    else if (bp_npc_restart) pc_next = bp_npc_restart_pc;
    else if (bp_npc_override_s2) pc_next = bp_npc_override_pc_s2;
    else if (lookup_hit) pc_next = npc_bp_target_s0;
    else pc_next = sequential_pc;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pc_q <= '0;
    end else if (!ifu_init_done || bp_npc_restart || bp_npc_override_s2 || bp_npc_advance_s0) begin
      pc_q <= pc_next;
    end
  end

  // TRAINING STAGE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      train_q <= 1'b0;
    end else begin
      train_q <= bp_npc_train_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (bp_npc_train_s2) begin
      train_tag_q <= bp_npc_train_pc_s2[TAG_WIDTH:1];
      train_taken_q <= bp_npc_train_taken_s2;
      train_end_q <= bp_npc_train_end_s2;
      train_kind_q <= bp_npc_train_kind_s2;
      train_target_q <= bp_npc_train_target_s2[XLEN-1:1];
    end
  end

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      train_match[i] = valid_q[i] && (tag_q[i] == train_tag_q);
    end
  end

  assign train_hit   = |train_match;
  assign train_index = encode(train_match);

  // Invalid entries go first, then unused ones. Taking the lowest unused
  // entry alone would let each new block evict the one allocated before it.
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      train_unused[i] = valid_q[i] && (useful_q[i] == 2'd0);
    end
  end

  assign {train_invalid_found, train_invalid_index} = lowest(~valid_q);
  assign {train_unused_found, train_unused_index} = lowest(train_unused);
  assign train_any_free = train_invalid_found || train_unused_found;
  assign train_free_index = train_invalid_found ? train_invalid_index : train_unused_index;

  assign train_same = (end_q[train_index] == train_end_q) && (kind_q[train_index] == train_kind_q) &&
      (target_q[train_index] == train_target_q);
  assign train_branch = {train_tag_q[15:4], 4'b0} + PATH_WIDTH'(train_end_q);

  // A corrected BTB slot also removes the micro-BTB block that ends there,
  // which would otherwise stand on the BTB miss and predict it again.
  logic [ENTRIES-1:0] fix_match;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      fix_match[i] = bp_npc_fix && valid_q[i] && (tag_q[i] == bp_npc_fix_pc[TAG_WIDTH:1]) &&
          (end_q[i] == bp_npc_fix_end);
    end
  end

  // Decide the entry write and the new valid and useful state.
  always_comb begin
    valid_next = valid_q;
    useful_next = useful_q;
    write_entry = 1'b0;
    write_index = train_index;
    victim_advance = 1'b0;
    if (train_q) begin
      if (train_taken_q && train_hit) begin
        if (train_same) begin
          if (useful_q[train_index] != USEFUL_MAX) begin
            useful_next[train_index] = useful_q[train_index] + 2'd1;
          end
        end else begin
          write_entry = 1'b1;
        end
      end else if (train_taken_q) begin
        if (train_any_free) begin
          write_entry = 1'b1;
          write_index = train_free_index;
          valid_next[train_free_index] = 1'b1;
          useful_next[train_free_index] = 2'd0;
        end else begin
          useful_next[victim_q] = useful_q[victim_q] - 2'd1;
          victim_advance = 1'b1;
        end
      end else if (train_hit) begin
        valid_next[train_index] = 1'b0;
      end
    end
    valid_next = valid_next & ~fix_match;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q  <= '0;
      useful_q <= '0;
      victim_q <= '0;
    end else begin
      valid_q  <= valid_next;
      useful_q <= useful_next;
      if (victim_advance) victim_q <= victim_q + index_t'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (write_entry) begin
      tag_q[write_index] <= train_tag_q;
      end_q[write_index] <= train_end_q;
      kind_q[write_index] <= train_kind_q;
      target_q[write_index] <= train_target_q;
      branch_q[write_index] <= train_branch;
    end
  end

endmodule
