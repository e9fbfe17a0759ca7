// Types and helpers shared by the modules of the micro-op cache.
package clw_uopc_pkg;

  import clw_pkg::*;

  localparam int unsigned UOPC_SET_WIDTH = $clog2(UOPC_SETS);
  localparam int unsigned UOPC_WAY_WIDTH = $clog2(UOPC_WAYS);
  localparam int unsigned UOPC_KEY_WIDTH = VA_WIDTH - 12 + 5;  // bits 47 to 12 and 5 to 1
  localparam int unsigned UOPC_QUEUE_BLOCKS = 2;
  localparam clw_offset_t UOPC_LAST_OFFSET = 5'd15;
  localparam clw_offset_t UOPC_NEXT_WINDOW_OFFSET = 5'd16;

  typedef logic [UOPC_KEY_WIDTH-1:0] clw_uopc_key_t;
  typedef logic [UOPC_SET_WIDTH-1:0] clw_uopc_set_t;

  // The tag store is built from banks of sets, so that synthesis maps each
  // bank alone.
  localparam int unsigned UOPC_TAG_BANKS = 4;
  localparam int unsigned UOPC_BANK_SETS = UOPC_SETS / UOPC_TAG_BANKS;
  localparam int unsigned UOPC_BANK_WIDTH = $clog2(UOPC_TAG_BANKS);
  typedef logic [UOPC_BANK_WIDTH-1:0] clw_uopc_bank_t;
  typedef logic [UOPC_SET_WIDTH-UOPC_BANK_WIDTH-1:0] clw_uopc_index_t;
  typedef logic [UOPC_WAY_WIDTH-1:0] clw_uopc_way_t;
  typedef logic [UOPC_WAYS-1:0] clw_uopc_ways_t;
  typedef logic [UOPC_WAYS-1:0][1:0] clw_uopc_rrpv_row_t;

  // Control transfer held in a slot, at offset 0 to 15 of its window
  typedef struct packed {
    clw_cti_kind_e kind;  // CTI_NONE when the slot holds no transfer
    logic [3:0] offset;
  } clw_uopc_transfer_t;

  typedef clw_uopc_transfer_t [UOPC_LINE_UOPS-1:0] clw_uopc_transfers_t;

  // Halfword positions where a block can enter the line's own micro-ops
  typedef logic [15:0] clw_uopc_starts_t;

  typedef struct packed {
    clw_uopc_key_t key;
    clw_priv_e priv;
    logic [3:0] base;  // block index of the micro-op in slot 0
    logic [3:0] count;  // 1 to 8 micro-ops of the block
    logic cont;  // the slots after count hold the head of the next block
    logic last;
    logic hidden;  // written while an older copy of the start is in place
    clw_offset_t end_offset;  // offset of the line's last own micro-op
    clw_cti_kind_e kind;  // kind of the line's last own micro-op
    clw_uopc_starts_t starts;
    clw_uopc_transfers_t transfer;
  } clw_uopc_tag_t;

  typedef clw_uopc_tag_t [UOPC_WAYS-1:0] clw_uopc_tag_row_t;

  // Fields of a line that the hit rule reads after the way matches
  typedef struct packed {
    logic [3:0] base;
    logic [3:0] count;
    logic last;
    clw_offset_t end_offset;
    clw_cti_kind_e kind;
    clw_uopc_starts_t starts;
    clw_uopc_transfers_t transfer;
  } clw_uopc_end_t;

  typedef clw_uopc_end_t [UOPC_WAYS-1:0] clw_uopc_end_row_t;

  // I-cache way of a block's bytes, or the fill or prefetch buffer that
  // holds them until the I-cache writes its line.
  typedef struct packed {
    logic pending;
    logic [2:0] id;
  } clw_uopc_link_t;

  typedef struct packed {
    clw_uopc_link_t main;
    logic next_valid;  // the window after the block was read from the next line
    clw_uopc_link_t next;
  } clw_uopc_links_t;

  typedef clw_uopc_links_t [UOPC_WAYS-1:0] clw_uopc_link_row_t;

  // I-cache line replacement. The written way is the evicted one, so a
  // write of a buffer names the way its pending links move to.
  typedef struct packed {
    logic evict_valid;
    clw_uopc_set_t evict_set;
    logic [2:0] way;
    logic write_valid;
    logic [2:0] write_buffer;
  } clw_uopc_icache_t;

  typedef struct packed {
    clw_uopc_set_t set;
    clw_uopc_key_t key;
    clw_priv_e priv;
    logic [4:0] count;
    clw_offset_t end_offset;
    clw_cti_kind_e kind;
    logic taken;
    clw_ftq_idx_t ftq_idx;
    logic share;  // its last line may take the head of the next block
    clw_uopc_entry_t [UOPC_BLOCK_UOPS-1:0] uops;
  } clw_uopc_fill_block_t;

  // Helpers read only some bits of their arguments.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic clw_uopc_key_t clw_uopc_key_of(input clw_pc_t pc);
    return {pc[VA_WIDTH-1:12], pc[5:1]};
  endfunction

  function automatic logic clw_uopc_in_range(input clw_pc_t pc);
    return pc[XLEN-1:VA_WIDTH] == {(XLEN - VA_WIDTH) {pc[VA_WIDTH-1]}};
  endfunction

  // The last instruction ends in the next I-cache line.
  function automatic logic clw_uopc_spills(input clw_uopc_tag_t tag);
    return tag.last && (tag.end_offset == UOPC_NEXT_WINDOW_OFFSET) && tag.key[4];
  endfunction

  // The line's last slots hold the head of the block with this key, which
  // starts in the upper half of the owner's I-cache line.
  function automatic logic clw_uopc_continues_to(input clw_uopc_tag_t tag,
                                                 input clw_uopc_key_t key);
    return tag.cont && (tag.key[UOPC_KEY_WIDTH-1:5] == key[UOPC_KEY_WIDTH-1:5]) && !tag.key[4] &&
        key[4] && (key[3:0] == {3'b000, tag.end_offset == UOPC_NEXT_WINDOW_OFFSET});
  endfunction

  // The line belongs to the copy of this start.
  function automatic logic clw_uopc_same_start(input clw_uopc_tag_t tag, input clw_uopc_key_t key,
                                               input clw_priv_e priv);
    return (tag.key == key) && (tag.priv == priv);
  endfunction

  // Key of the window's first halfword, whose copy a later start can enter
  function automatic clw_uopc_key_t clw_uopc_window_key(input clw_uopc_key_t key);
    return {key[UOPC_KEY_WIDTH-1:4], 4'b0000};
  endfunction

  // Slot of the micro-op at an entry point, from the entry points below it
  function automatic logic [2:0] clw_uopc_entry_slot(input clw_uopc_starts_t starts,
                                                     input logic [3:0] position);
    logic [3:0] below;
    below = '0;
    for (int bit_index = 0; bit_index < 15; bit_index++) begin
      if (4'(bit_index) < position) below = below + {3'b000, starts[bit_index]};
    end
    return below[2:0];
  endfunction

  // Every transfer of a line's slots, own or shared. Empty slots are zero
  // and hold none. Only the last instruction of a window ends at offset 16,
  // and the line's own one is served by its end fields, so that offset is
  // left out.
  function automatic clw_uopc_transfers_t clw_uopc_transfers_of(input clw_uopc_line_t line);
    clw_uopc_transfers_t transfers;
    for (int slot = 0; slot < UOPC_LINE_UOPS; slot++) begin
      transfers[slot].offset = line[slot].offset[3:0];
      transfers[slot].kind = (line[slot].offset == UOPC_NEXT_WINDOW_OFFSET) ? CTI_NONE :
          line[slot].cti_kind;
    end
    return transfers;
  endfunction

  // A transfer of the slot ends the block at this offset and kind.
  function automatic logic clw_uopc_transfer_ends(
      input clw_uopc_transfer_t transfer, input clw_offset_t end_offset, input clw_cti_kind_e kind);
    return (transfer.kind != CTI_NONE) && (transfer.kind == kind) &&
        (end_offset == {1'b0, transfer.offset});
  endfunction

  function automatic clw_uopc_end_t clw_uopc_end_of(input clw_uopc_tag_t tag);
    return
    '{
        base: tag.base,
        count: tag.count,
        last: tag.last,
        end_offset: tag.end_offset,
        kind: tag.kind,
        starts: tag.starts,
        transfer: tag.transfer
    }
    ;
  endfunction

  function automatic clw_uopc_end_row_t clw_uopc_ends_of(input clw_uopc_tag_row_t row);
    clw_uopc_end_row_t ends;
    for (int way = 0; way < UOPC_WAYS; way++) ends[way] = clw_uopc_end_of(row[way]);
    return ends;
  endfunction

  function automatic clw_uopc_entry_t clw_uopc_entry_of(input clw_uop_t uop);
    clw_uopc_entry_t entry;
    entry.position = uop.pc[4:1];
    entry.offset = uop.offset;
    entry.inst_count = uop.inst_count;
    entry.inst = uop.inst;
    entry.uop_class = uop.uop_class;
    entry.fusion = uop.fusion;
    entry.rd = uop.rd;
    entry.rs1 = uop.rs1;
    entry.rs2 = uop.rs2;
    entry.rs3 = uop.rs3;
    entry.imm = uop.imm;
    entry.cti_kind = uop.cti_kind;
    return entry;
  endfunction

  // A line write of the I-cache moves the links to its buffer onto its way.
  function automatic clw_uopc_link_t clw_uopc_resolve_link(input clw_uopc_link_t link,
                                                           input clw_uopc_icache_t icache);
    clw_uopc_link_t resolved;
    resolved = link;
    if (icache.write_valid && link.pending && (link.id == icache.write_buffer)) begin
      resolved = '{pending: 1'b0, id: icache.way};
    end
    return resolved;
  endfunction

  function automatic clw_uopc_links_t clw_uopc_resolve_links(input clw_uopc_links_t links,
                                                             input clw_uopc_icache_t icache);
    clw_uopc_links_t resolved;
    resolved = links;
    resolved.main = clw_uopc_resolve_link(links.main, icache);
    resolved.next = clw_uopc_resolve_link(links.next, icache);
    return resolved;
  endfunction

  function automatic logic clw_uopc_evicts(input clw_uopc_link_t link,
                                           input clw_uopc_icache_t icache);
    return icache.evict_valid && !link.pending && (link.id == icache.way);
  endfunction

  // Bytes of a block in this set, or of its next window in the set after,
  // are replaced in the I-cache this cycle.
  function automatic logic clw_uopc_links_evicted(
      input clw_uopc_links_t links, input clw_uopc_set_t set, input clw_uopc_icache_t icache);
    return ((icache.evict_set == set) && clw_uopc_evicts(links.main, icache)) ||
        ((icache.evict_set == clw_uopc_set_t'(set + 1'b1)) && links.next_valid &&
         clw_uopc_evicts(links.next, icache));
  endfunction

  // A line goes with the eviction of the way its bytes came from, and a
  // spilling line also with that of its next window in the set after.
  function automatic logic clw_uopc_line_evicted(
      input clw_uopc_tag_t tag, input clw_uopc_links_t links, input clw_uopc_set_t set,
      input clw_uopc_icache_t icache);
    return ((icache.evict_set == set) && clw_uopc_evicts(links.main, icache)) ||
        ((icache.evict_set == clw_uopc_set_t'(set + 1'b1)) && clw_uopc_spills(tag) &&
         links.next_valid && clw_uopc_evicts(links.next, icache));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic clw_uopc_way_t clw_uopc_lowest(input clw_uopc_ways_t mask);
    clw_uopc_way_t index;
    index = '0;
    for (int way = UOPC_WAYS - 1; way >= 0; way--) begin
      if (mask[way]) index = clw_uopc_way_t'(way);
    end
    return index;
  endfunction

endpackage
