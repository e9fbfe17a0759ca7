// Prefix check and hit rule of a micro-op cache lookup on the matching ways of one tag row.
module clw_uopc_lookup
  import clw_pkg::*;
  import clw_uopc_pkg::*;
(
    // LOOKUP
    input logic look_taken,
    input clw_offset_t look_end_offset,
    input clw_cti_kind_e look_taken_kind,
    input logic [3:0] look_start,  // halfword of the block's key

    // ENTRY AT A LATER START
    input logic look_enter,  // the matching ways are those of the window copy
    input clw_uopc_ways_t look_entry_way,
    input logic [3:0] look_entry_index,
    input logic [2:0] look_entry_slot,

    // MATCHING WAYS
    input clw_uopc_ways_t match_own,
    input clw_uopc_ways_t match_cont,
    input clw_uopc_end_row_t look_row,

    // RESULT
    output logic look_any,  // a line of the start's copy is in the set
    output clw_uopc_ways_t look_head,  // lines of the copy by position, for the checker
    output clw_uopc_ways_t look_middle,
    output clw_uopc_ways_t look_tail,
    output logic look_hit,  // the copy holds the block up to its predicted end
    output logic look_straddle,  // the block ends at offset 16
    output logic [4:0] look_count,
    output clw_uopc_ways_t match,  // lines the hit reads
    output clw_uopc_ways_t look_first,  // the line with the block's head
    output clw_uopc_ways_t look_second,  // own line of base 1 to 8
    output clw_uopc_ways_t look_third,  // own line of base 9 to 15
    output logic [2:0] look_shift  // slot of the block's first micro-op in look_first
);

  logic [UOPC_WAYS-1:0][3:0] first_index;  // block index of the line's first micro-op
  logic [UOPC_WAYS-1:0][3:0] size;  // micro-ops of the block in the line
  clw_uopc_ways_t prefix_ok;  // every micro-op before the line is held

  always_comb begin
    for (int way = 0; way < UOPC_WAYS; way++) begin
      first_index[way] = match_cont[way] ? 4'd0 : look_row[way].base;
      size[way] = match_cont[way] ? 4'd8 - look_row[way].count : look_row[way].count;
    end
  end

  assign look_any = |(match_own | match_cont);

  // PREFIX
  // The lines of one copy follow each other without overlap, so the lines
  // starting below a line hold all of its predecessors when their sizes add
  // up to its first index.
  always_comb begin
    logic [4:0] below;
    for (int way = 0; way < UOPC_WAYS; way++) begin
      below = '0;
      for (int other = 0; other < UOPC_WAYS; other++) begin
        if ((match_own[other] || match_cont[other]) && (first_index[other] < first_index[way])) begin
          below = below + 5'(size[other]);
        end
      end
      prefix_ok[way] = below == 5'(first_index[way]);
    end
  end

  // ENDS
  // A taken end hits on a transfer of the line with the predicted offset
  // and kind, in its own slots for an own line and in the shared slots for
  // a line that holds the block's head. A not-taken end needs the copy's
  // last line at the window end.
  clw_uopc_ways_t end_hit;
  logic [UOPC_WAYS-1:0][3:0] end_index;

  always_comb begin
    for (int way = 0; way < UOPC_WAYS; way++) begin
      logic [UOPC_LINE_UOPS-1:0] slot_hit;
      logic [2:0] slot_index;
      slot_index = '0;
      for (int slot = 0; slot < UOPC_LINE_UOPS; slot++) begin
        slot_hit[slot] = clw_uopc_transfer_ends(look_row[way].transfer[slot], look_end_offset,
                                                look_taken_kind) &&
            (match_own[way] ? (4'(slot) < look_row[way].count) : (4'(slot) >= look_row[way].count));
        if (slot_hit[slot]) slot_index = slot_index | 3'(slot);
      end
      end_hit[way]   = 1'b0;
      end_index[way] = look_row[way].base + look_row[way].count - 4'd1;
      if (!look_taken) begin
        end_hit[way] = match_own[way] && look_row[way].last &&
            (look_row[way].end_offset >= UOPC_LAST_OFFSET) && (look_row[way].kind != CTI_JUMP) &&
            (look_row[way].kind != CTI_CALL);
      end else if (match_own[way] && (look_row[way].end_offset == look_end_offset) &&
                   (look_row[way].kind == look_taken_kind) && (look_taken_kind != CTI_NONE)) begin
        end_hit[way] = 1'b1;
      end else if (match_own[way] && (|slot_hit)) begin
        end_hit[way]   = 1'b1;
        end_index[way] = look_row[way].base + {1'b0, slot_index};
      end else if (match_cont[way] && (|slot_hit)) begin
        end_hit[way]   = 1'b1;
        end_index[way] = {1'b0, slot_index} - look_row[way].count;
      end
      end_hit[way] = end_hit[way] && prefix_ok[way];
    end
  end

  // A copy holds one transfer at an offset, so at most one way hits.
  logic [4:0] end_count;  // micro-ops of the copy up to the end

  always_comb begin
    end_count = '0;
    look_straddle = 1'b0;
    for (int way = 0; way < UOPC_WAYS; way++) begin
      if (end_hit[way]) begin
        end_count = end_count | (5'(end_index[way]) + 5'd1);
        look_straddle = look_straddle ||
            (!look_taken && (look_row[way].end_offset == UOPC_NEXT_WINDOW_OFFSET));
      end
    end
  end

  // An entered block never ends before its entry micro-op, and it starts there.
  logic entry_end_ok;

  assign entry_end_ok = !look_enter || !look_taken || (look_end_offset >= {1'b0, look_start});
  assign look_hit = (|end_hit) && entry_end_ok;
  assign look_count = end_count - (look_enter ? {1'b0, look_entry_index} : 5'd0);

  // LINES TO READ
  // A hit reads at most three lines: the one holding the head (a shared line
  // or the own line of base 0), then own lines of base 1 to 8 and 9 to 15,
  // each only when it holds a micro-op below the end. An entered block reads
  // its entry line first and the lines after it.
  logic entry_in_head;
  logic entry_in_middle;

  always_comb begin
    look_shift = '0;
    for (int way = 0; way < UOPC_WAYS; way++) begin
      look_head[way] = match_cont[way] || (match_own[way] && (look_row[way].base == '0));
      look_middle[way] = match_own[way] && (look_row[way].base != '0) &&
          (look_row[way].base <= 4'd8);
      look_tail[way] = match_own[way] && (look_row[way].base > 4'd8);
      match[way] = (match_own[way] || match_cont[way]) && (5'(first_index[way]) < end_count);
      if (match_cont[way]) look_shift = look_shift | look_row[way].count[2:0];
    end
    entry_in_head   = |(look_entry_way & look_head);
    entry_in_middle = |(look_entry_way & look_middle);
    if (!look_enter) begin
      look_first  = look_head & match;
      look_second = look_middle & match;
      look_third  = look_tail & match;
    end else begin
      look_first = look_entry_way & match;
      look_second = entry_in_head ? (look_middle & match) :
          entry_in_middle ? (look_tail & match) : '0;
      look_third = entry_in_head ? (look_tail & match) : '0;
      look_shift = look_entry_slot;
    end
  end

endmodule
