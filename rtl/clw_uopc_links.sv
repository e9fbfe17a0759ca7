// Per FTQ entry records of the micro-op cache: I-cache links, fill permission, successor hit.
module clw_uopc_links
  import clw_pkg::*;
  import clw_uopc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input clw_uopc_icache_t icache,

    // I-CACHE LINK REPORT
    input logic icache_uopc_link_valid,
    input clw_ftq_idx_t icache_uopc_link_idx,
    input logic icache_uopc_link_next,
    input clw_uopc_set_t icache_uopc_link_set,
    input logic icache_uopc_link_pending,
    input logic [2:0] icache_uopc_link_id,

    // LOOKUP
    input logic take,
    input logic take_hit,
    input clw_ftq_idx_t take_idx,
    input logic prev_valid,  // a block was taken before this one since the last kill or redirect
    input logic prev_miss,  // the block taken before this one missed
    input clw_ftq_idx_t prev_idx,

    // BLOCK END
    input clw_ftq_idx_t done_idx,
    input clw_uopc_set_t done_set,
    input logic done_spills,
    input logic done_taken,
    output logic done_fill_ok,
    output logic done_evicted,
    output clw_uopc_links_t done_links,

    // LINE WRITE
    input clw_ftq_idx_t head_idx,
    output logic head_next_hit
);

  function automatic clw_ftq_idx_t next_idx(input clw_ftq_idx_t idx);
    return (idx == clw_ftq_idx_t'(FTQ_ENTRIES - 1)) ? '0 : idx + 1'b1;
  endfunction

  function automatic clw_ftq_idx_t previous_idx(input clw_ftq_idx_t idx);
    return (idx == '0) ? clw_ftq_idx_t'(FTQ_ENTRIES - 1) : idx - 1'b1;
  endfunction

  // SUCCESSOR HIT
  // Set when the block after a missed FTQ entry is taken as a hit, so that
  // entry's waiting last line is written alone. The bit is cleared when its
  // entry is taken, because a reused entry must not inherit the old record.
  logic [FTQ_ENTRIES-1:0] next_hit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_hit_q <= '0;
    end else if (take) begin
      next_hit_q[take_idx] <= 1'b0;
      if (prev_miss) next_hit_q[prev_idx] <= take_hit;
    end
  end

  assign head_next_hit = next_hit_q[head_idx];

  // FILL PERMISSION
  // A block may be filled only while the I-cache lines its bytes came from
  // stay in place, so no fill carries bytes of an evicted line. Taking a
  // block clears the permission of the entry after it, so that a spilling
  // block can trust the link of its successor's fetch.
  logic [FTQ_ENTRIES-1:0] fill_ok_q;
  clw_uopc_links_t [FTQ_ENTRIES-1:0] ftq_links_q;
  clw_uopc_set_t [FTQ_ENTRIES-1:0] ftq_set_q;
  clw_uopc_link_t link_report;
  logic link_evicted;

  assign link_report = clw_uopc_resolve_link(
      '{pending: icache_uopc_link_pending, id: icache_uopc_link_id}, icache
  );
  assign link_evicted = (icache.evict_set == icache_uopc_link_set) && clw_uopc_evicts(
      link_report, icache
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_ok_q <= '0;
    end else begin
      if (icache.evict_valid) begin
        for (int entry = 0; entry < FTQ_ENTRIES; entry++) begin
          if (clw_uopc_links_evicted(ftq_links_q[entry], ftq_set_q[entry], icache)) begin
            fill_ok_q[entry] <= 1'b0;
          end
        end
      end
      if (take) begin
        fill_ok_q[take_idx] <= 1'b0;
        fill_ok_q[next_idx(take_idx)] <= 1'b0;
      end
      if (icache_uopc_link_valid && !icache_uopc_link_next) begin
        fill_ok_q[icache_uopc_link_idx] <= !link_evicted;
      end else if (icache_uopc_link_valid && link_evicted) begin
        fill_ok_q[icache_uopc_link_idx] <= 1'b0;
      end
    end
  end

  // The links are read only while fill_ok_q is set, so they need no reset.
  always_ff @(posedge clk) begin
    if (icache.write_valid) begin
      for (int entry = 0; entry < FTQ_ENTRIES; entry++) begin
        ftq_links_q[entry].main <= clw_uopc_resolve_link(ftq_links_q[entry].main, icache);
        ftq_links_q[entry].next <= clw_uopc_resolve_link(ftq_links_q[entry].next, icache);
      end
    end
    if (take) ftq_links_q[take_idx].next_valid <= 1'b0;
    if (icache_uopc_link_valid && icache_uopc_link_next) begin
      ftq_links_q[icache_uopc_link_idx].next_valid <= 1'b1;
      ftq_links_q[icache_uopc_link_idx].next <= link_report;
    end else if (icache_uopc_link_valid) begin
      ftq_links_q[icache_uopc_link_idx].main <= link_report;
      ftq_set_q[icache_uopc_link_idx] <= icache_uopc_link_set;
    end
  end

  // SUCCESSOR TAKE
  // Set when the entry after an FTQ entry is taken straight after it, with
  // no kill or redirect between the two takes. A redirect that keeps the
  // entry reallocates the one after it, whose new fetch may read another
  // line of the next set, so its link no longer names the bytes that
  // completed the spilling instruction.
  logic [FTQ_ENTRIES-1:0] follow_q;
  clw_ftq_idx_t take_previous_idx;

  assign take_previous_idx = previous_idx(take_idx);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      follow_q <= '0;
    end else if (take) begin
      follow_q[take_idx] <= 1'b0;
      follow_q[take_previous_idx] <= prev_valid && (prev_idx == take_previous_idx);
    end
  end

  // BLOCK END
  // A block whose last instruction spills takes the link of its next window
  // from its own extra access, or when it is not taken from the fetch of the
  // entry taken after it, and is not filled without one.
  clw_ftq_idx_t done_next_idx;
  logic successor_ok;

  assign done_next_idx = next_idx(done_idx);
  assign done_fill_ok = fill_ok_q[done_idx];
  assign done_evicted = clw_uopc_links_evicted(ftq_links_q[done_idx], done_set, icache);
  assign successor_ok = follow_q[done_idx] && fill_ok_q[done_next_idx] &&
      (ftq_set_q[done_next_idx] == clw_uopc_set_t'(done_set + 1'b1)) &&
      !clw_uopc_links_evicted(
      ftq_links_q[done_next_idx], ftq_set_q[done_next_idx], icache
  );

  always_comb begin
    done_links = clw_uopc_resolve_links(ftq_links_q[done_idx], icache);
    if (done_spills && !done_taken && !done_links.next_valid) begin
      done_links.next_valid = successor_ok;
      done_links.next = clw_uopc_resolve_link(ftq_links_q[done_next_idx].main, icache);
    end
  end

endmodule
