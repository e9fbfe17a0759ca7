// Way matches of a micro-op cache key on one tag row.
module clw_uopc_match
  import clw_pkg::*;
  import clw_uopc_pkg::*;
(
    input clw_priv_e csr_priv,
    input clw_uopc_icache_t icache,
    input clw_uopc_set_t look_set,
    input clw_uopc_key_t look_key,
    input clw_uopc_tag_row_t look_row,
    input clw_uopc_ways_t look_valid,
    input clw_uopc_link_row_t look_links,
    output clw_uopc_ways_t match_own,  // own lines of the start
    output clw_uopc_ways_t match_cont  // lines holding the start's head in their free slots
);

  // A hidden line belongs to a block still being written and never matches.
  always_comb begin
    for (int way = 0; way < UOPC_WAYS; way++) begin
      logic usable;
      usable = look_valid[way] && !look_row[way].hidden && (look_row[way].priv == csr_priv) &&
          !clw_uopc_line_evicted(look_row[way], look_links[way], look_set, icache);
      match_own[way] = usable && clw_uopc_same_start(look_row[way], look_key, csr_priv);
      match_cont[way] = usable && clw_uopc_continues_to(look_row[way], look_key);
    end
  end

endmodule
