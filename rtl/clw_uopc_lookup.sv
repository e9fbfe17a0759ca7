// Way matches and hit rule of a micro-op cache lookup on one tag row.
module clw_uopc_lookup
  import clw_pkg::*;
  import clw_uopc_pkg::*;
(
    input clw_priv_e csr_priv,
    input clw_uopc_icache_t icache,

    // LOOKUP
    input clw_uopc_set_t look_set,
    input clw_uopc_key_t look_key,
    input logic look_taken,
    input clw_offset_t look_end_offset,
    input clw_cti_kind_e look_taken_kind,

    // TAG ROW
    input clw_uopc_tag_row_t look_row,
    input clw_uopc_ways_t look_valid,
    input clw_uopc_link_row_t look_links,

    // RESULT
    output clw_offset_t look_class,
    output clw_uopc_ways_t match,
    output clw_uopc_ways_t match_last,
    output clw_uopc_ways_t match_head,
    output logic look_hit,  // the lines hold the block up to its end
    output logic look_straddle,  // the block ends at offset 16
    output logic [4:0] look_count,
    output clw_uopc_ways_t look_first,  // the line with the block's head
    output clw_uopc_ways_t look_second,  // own line of base 1 to 8
    output clw_uopc_ways_t look_third,  // own line of base 9 to 15
    output logic [2:0] look_shift  // owner count of a shared line
);

  clw_uopc_ways_t evict_clear;
  clw_uopc_ways_t match_own;
  clw_uopc_ways_t match_cont;
  clw_uopc_tag_t last_tag;
  logic [6:0] have_count;  // micro-ops of the block the matching lines hold
  logic complete;
  logic covered;

  assign look_class = look_taken ? clw_uopc_end_class(look_end_offset) : UOPC_LAST_OFFSET;

  // MATCHES
  always_comb begin
    last_tag   = '0;
    have_count = '0;
    for (int way = 0; way < UOPC_WAYS; way++) begin
      evict_clear[way] = clw_uopc_line_evicted(look_row[way], look_links[way], look_set, icache);
      match_own[way] = look_valid[way] && (look_row[way].key == look_key) &&
          (look_row[way].priv == csr_priv) &&
          (clw_uopc_end_class(look_row[way].end_offset) == look_class) && !evict_clear[way];
      match_cont[way] = look_valid[way] && clw_uopc_continues_to(look_row[way], look_key) &&
          (look_row[way].priv == csr_priv) && (look_class == UOPC_LAST_OFFSET) && !evict_clear[way];
      match[way] = match_own[way] || match_cont[way];
      match_last[way] = match_own[way] && look_row[way].last;
      match_head[way] = (match_own[way] && (look_row[way].base == '0)) || match_cont[way];
      if (match_last[way]) last_tag = last_tag | look_row[way];
      if (match_own[way]) have_count = have_count + 7'(look_row[way].count);
      if (match_cont[way]) have_count = have_count + 7'(4'd8 - look_row[way].count);
    end
  end

  // HIT RULE
  // There is one copy of a block at most, so the lines are complete when
  // they hold as many micro-ops as the last line says the block has.
  assign look_count = {1'b0, last_tag.base} + {1'b0, last_tag.count};
  assign complete = (|match_last) && (|match_head) && (have_count == 7'(look_count));
  assign covered = look_taken ?
      ((last_tag.end_offset == look_end_offset) && (last_tag.kind == look_taken_kind)) :
      ((last_tag.end_offset >= UOPC_LAST_OFFSET) && (last_tag.kind != CTI_JUMP) &&
       (last_tag.kind != CTI_CALL));
  assign look_hit = complete && covered;
  assign look_straddle = last_tag.end_offset == UOPC_NEXT_WINDOW_OFFSET;

  // LINES TO READ
  // A hit reads at most three lines: the one holding the head (a shared line
  // or the own line of base 0), then own lines of base 1 to 8 and 9 to 15.
  always_comb begin
    look_shift = '0;
    for (int way = 0; way < UOPC_WAYS; way++) begin
      look_first[way] = match_cont[way] || (match_own[way] && (look_row[way].base == '0));
      look_second[way] = match_own[way] && (look_row[way].base != '0) &&
          (look_row[way].base <= 4'd8);
      look_third[way] = match_own[way] && (look_row[way].base > 4'd8);
      if (match_cont[way]) look_shift = look_shift | look_row[way].count[2:0];
    end
  end

endmodule
