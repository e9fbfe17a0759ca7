// FTQ entry fields held in flops, with their allocation, prediction and cut writes.
module clw_ftq_entries
  import clw_pkg::*;
#(
    parameter int unsigned ENTRIES = FTQ_ENTRIES
) (
    input logic clk,
    input logic rst_n,

    // ALLOCATION AND S2 RECORDS
    input logic          [BLOCKS_PER_CYCLE-1:0] alloc_write,
    input clw_ftq_idx_t  [BLOCKS_PER_CYCLE-1:0] alloc_idx,
    input clw_pc_t       [BLOCKS_PER_CYCLE-1:0] alloc_start_pc,
    input logic          [BLOCKS_PER_CYCLE-1:0] pred_write,
    // Only the end fields and slots of a record and the cut of an early
    // redirect are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input clw_ftq_pred_t [BLOCKS_PER_CYCLE-1:0] pred,

    // CUTS
    input clw_resolve_t        [RESOLVE_PORTS-1:0] resolve,
    input logic                [RESOLVE_PORTS-1:0] resolve_fire,
    input logic                [RESOLVE_PORTS-1:0] mispredict_fire,
    input clw_early_redirect_t                     rec_ftq_early,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                [      ENTRIES-1:0] entry_early_cut,
    input logic                                    flush_cut,
    input clw_ftq_idx_t                            flush_idx,
    input clw_offset_t                             flush_offset,
    input clw_pc_t                                 flush_target,

    // FIELDS
    output clw_pc_t [ENTRIES-1:0] entry_start_pc,
    output clw_offset_t [ENTRIES-1:0] entry_end_offset,
    output logic [ENTRIES-1:0] entry_end_taken,
    output clw_cti_kind_e [ENTRIES-1:0] entry_end_kind,
    output clw_pc_t [ENTRIES-1:0] entry_end_target,
    output logic [ENTRIES-1:0] entry_final,  // s2 prediction written
    output logic [ENTRIES-1:0] entry_cut,  // complete once its end offset retires
    output logic [ENTRIES-1:0][BTB_SLOTS-1:0] slot_exec,
    output logic [ENTRIES-1:0][BTB_SLOTS-1:0] slot_taken,
    output logic [ENTRIES-1:0][BTB_SLOTS-1:0] slot_false
);

  logic [ENTRIES-1:0][BTB_SLOTS-1:0] slot_valid;
  clw_offset_t [ENTRIES-1:0][BTB_SLOTS-1:0] slot_offset;

  // NEXT STATE
  logic [ENTRIES-1:0] entry_alloc;
  logic [ENTRIES-1:0] entry_pred;
  logic [ENTRIES-1:0] entry_end_write;
  logic [ENTRIES-1:0] entry_cut_next;
  logic [ENTRIES-1:0] entry_final_next;
  logic [ENTRIES-1:0] entry_taken_next;
  clw_pc_t [ENTRIES-1:0] entry_start_next;
  clw_offset_t [ENTRIES-1:0] entry_offset_next;
  clw_cti_kind_e [ENTRIES-1:0] entry_kind_next;
  clw_pc_t [ENTRIES-1:0] entry_target_next;
  logic [ENTRIES-1:0][BTB_SLOTS-1:0] slot_valid_next;
  clw_offset_t [ENTRIES-1:0][BTB_SLOTS-1:0] slot_offset_next;
  logic [ENTRIES-1:0][BTB_SLOTS-1:0] slot_exec_next;
  logic [ENTRIES-1:0][BTB_SLOTS-1:0] slot_taken_next;
  logic [ENTRIES-1:0][BTB_SLOTS-1:0] slot_false_next;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      logic [BLOCKS_PER_CYCLE-1:0] alloc_hit;
      logic [BLOCKS_PER_CYCLE-1:0] pred_hit;
      int writer;  // record that writes the entry
      logic mispredict_hit;
      logic early_cut;
      logic flush_hit;
      clw_offset_t cut_offset;
      logic cut_taken;
      clw_cti_kind_e cut_kind;
      clw_pc_t cut_target;
      clw_offset_t clear_above;
      logic clear_slots;

      // Second write port of the allocation and s2 fields
      for (int b = 0; b < BLOCKS_PER_CYCLE; b++) begin
        alloc_hit[b] = alloc_write[b] && alloc_idx[b] == clw_ftq_idx_t'(e);
        pred_hit[b]  = pred_write[b] && pred[b].ftq_idx == clw_ftq_idx_t'(e);
      end
      entry_alloc[e] = |alloc_hit;
      entry_pred[e] = |pred_hit;
      entry_start_next[e] = alloc_hit[0] ? alloc_start_pc[0] : alloc_start_pc[1];
      writer = pred_hit[0] ? 0 : 1;
      for (int s = 0; s < BTB_SLOTS; s++) begin
        slot_valid_next[e][s]  = pred[writer].slots[s].valid;
        slot_offset_next[e][s] = pred[writer].slots[s].offset;
      end

      early_cut = entry_early_cut[e];
      flush_hit = flush_cut && flush_idx == clw_ftq_idx_t'(e);

      // Oldest mispredict of this entry
      mispredict_hit = 1'b0;
      cut_offset = resolve[0].offset;
      cut_taken = resolve[0].taken;
      cut_kind = resolve[0].kind;
      cut_target = resolve[0].target;
      for (int port = 0; port < RESOLVE_PORTS; port++) begin
        if (mispredict_fire[port] && resolve[port].ftq_idx == clw_ftq_idx_t'(e)) begin
          if (!mispredict_hit || resolve[port].offset < cut_offset) begin
            cut_offset = resolve[port].offset;
            cut_taken  = resolve[port].taken;
            cut_kind   = resolve[port].kind;
            cut_target = resolve[port].target;
          end
          mispredict_hit = 1'b1;
        end
      end

      // End of block
      entry_end_write[e]   = entry_pred[e] || mispredict_hit || early_cut || flush_hit;
      entry_offset_next[e] = pred[writer].end_offset;
      entry_taken_next[e]  = pred[writer].taken;
      entry_kind_next[e]   = pred[writer].taken_kind;
      entry_target_next[e] = pred[writer].target;
      if (flush_hit) begin
        entry_offset_next[e] = flush_offset;
        entry_taken_next[e]  = 1'b0;
        entry_kind_next[e]   = CTI_NONE;
        entry_target_next[e] = flush_target;
      end else if (early_cut) begin
        entry_offset_next[e] = rec_ftq_early.offset;
        entry_taken_next[e]  = rec_ftq_early.taken;
        entry_kind_next[e]   = rec_ftq_early.kind;
        entry_target_next[e] = rec_ftq_early.target;
      end else if (mispredict_hit) begin
        entry_offset_next[e] = cut_offset;
        entry_taken_next[e]  = cut_taken;
        entry_kind_next[e]   = cut_kind;
        entry_target_next[e] = cut_target;
      end

      entry_final_next[e] = entry_pred[e] || (entry_final[e] && !entry_alloc[e]);
      entry_cut_next[e] = mispredict_hit || flush_hit || (entry_cut[e] && !entry_alloc[e]);

      // Slot outcomes
      clear_slots = flush_hit || mispredict_hit;
      clear_above = flush_hit ? flush_offset : cut_offset;
      for (int s = 0; s < BTB_SLOTS; s++) begin
        slot_exec_next[e][s]  = slot_exec[e][s] && !entry_alloc[e];
        slot_taken_next[e][s] = slot_taken[e][s] && !entry_alloc[e];
        slot_false_next[e][s] = slot_false[e][s] && !entry_alloc[e];
        for (int port = 0; port < RESOLVE_PORTS; port++) begin
          if (resolve_fire[port] && resolve[port].ftq_idx == clw_ftq_idx_t'(e)
              && slot_valid[e][s] && slot_offset[e][s] == resolve[port].offset) begin
            slot_exec_next[e][s]  = 1'b1;
            slot_taken_next[e][s] = resolve[port].taken;
          end
        end
        if (clear_slots && slot_offset[e][s] > clear_above) begin
          slot_exec_next[e][s]  = 1'b0;
          slot_taken_next[e][s] = 1'b0;
        end
        if (early_cut && rec_ftq_early.kind == CTI_NONE && slot_valid[e][s]
            && (slot_offset[e][s] == rec_ftq_early.offset
            || (entry_end_taken[e] && slot_offset[e][s] == entry_end_offset[e]))) begin
          slot_false_next[e][s] = 1'b1;
        end
      end
    end
  end

  // CONTROL FLOPS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_final <= '0;
      entry_cut   <= '0;
      slot_exec   <= '0;
      slot_taken  <= '0;
      slot_false  <= '0;
    end else begin
      entry_final <= entry_final_next;
      entry_cut   <= entry_cut_next;
      slot_exec   <= slot_exec_next;
      slot_taken  <= slot_taken_next;
      slot_false  <= slot_false_next;
    end
  end

  // DATA FLOPS
  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (entry_alloc[e]) entry_start_pc[e] <= entry_start_next[e];
      if (entry_end_write[e]) begin
        entry_end_offset[e] <= entry_offset_next[e];
        entry_end_taken[e]  <= entry_taken_next[e];
        entry_end_kind[e]   <= entry_kind_next[e];
        entry_end_target[e] <= entry_target_next[e];
      end
      if (entry_pred[e]) begin
        slot_valid[e]  <= slot_valid_next[e];
        slot_offset[e] <= slot_offset_next[e];
      end
    end
  end

endmodule
