// Fully associative instruction TLB with its L2 TLB request port.
module clw_itlb
  import clw_pkg::*;
#(
    parameter  int unsigned ENTRIES       = 48,
    localparam int unsigned ENTRY_WIDTH   = $clog2(ENTRIES),
    localparam int unsigned PAGE_PN_WIDTH = PA_WIDTH - 12
) (
    input logic clk,
    input logic rst_n,
    input logic ifu_init_done,

    // CSR STATE AND FLUSH
    input clw_priv_e     csr_priv,
    input clw_satp_t     csr_satp,
    input clw_flush_t    flush,
    input logic          rec_ifu_kill,
    input clw_redirect_t rec_ifu_redirect,

    // LOOKUP
    input  logic                               icache_itlb_valid_f0,
    input  clw_pc_t                            icache_itlb_vaddr_f0,
    output logic                               itlb_icache_miss_f1,
    output logic           [PAGE_PN_WIDTH-1:0] itlb_icache_ppn_f1,        // PA[47:12]
    output logic                               itlb_icache_exc_valid_f1,
    output clw_exc_cause_e                     itlb_icache_exc_cause_f1,
    output logic                               itlb_icache_busy,

    // PREFETCH PROBE
    input  logic                        icache_itlb_probe_valid_p0,
    input  clw_pc_t                     icache_itlb_probe_vaddr_p0,
    output logic                        itlb_icache_probe_hit_p1,
    output logic    [PAGE_PN_WIDTH-1:0] itlb_icache_probe_ppn_p1,

    // L2 TLB
    output logic          ptw_req_valid,
    input  logic          ptw_req_ready,
    output clw_ptw_req_t  ptw_req,
    input  logic          ptw_resp_valid,
    input  clw_ptw_resp_t ptw_resp,

    output logic perf_itlb_miss
);

  localparam int unsigned LEVEL_BITS = 9;

  typedef struct packed {
    logic [VPN_WIDTH-1:0]  vpn;
    logic [ASID_WIDTH-1:0] asid;
    logic [3:0]            mode;
    logic [1:0]            level;
    logic [PPN_WIDTH-1:0]  ppn;
    logic                  g;
    logic                  u;
    logic                  x;
    logic                  a;
  } entry_t;

  typedef enum logic [1:0] {
    WALK_IDLE,
    WALK_REQ,   // request driven, not yet accepted
    WALK_WAIT   // accepted, waiting for the response
  } walk_state_e;

  logic [ENTRIES-1:0] entry_valid_q;
  entry_t [ENTRIES-1:0] entry_q;
  logic [ENTRY_WIDTH-1:0] replace_ptr_q;

  walk_state_e walk_state_q;
  clw_ptw_req_t walk_req_q;
  logic walk_stale_q;  // sfence.vma or satp write since the miss
  logic walk_killed_q;  // redirect since the miss

  logic fault_valid_q;
  clw_ptw_req_t fault_key_q;
  clw_exc_cause_e fault_cause_q;

  logic miss_q;
  logic [PAGE_PN_WIDTH-1:0] ppn_q;
  logic exc_valid_q;
  clw_exc_cause_e exc_cause_q;
  logic perf_miss_q;

  // FLUSH DECODE
  logic flush_sfence;
  logic flush_satp;
  logic flush_any;
  logic redirect_any;

  assign flush_sfence = flush.valid && flush.kind == FLUSH_SFENCE_VMA;
  assign flush_satp = flush.valid && flush.kind == FLUSH_SATP;
  assign flush_any = flush.valid;
  assign redirect_any = rec_ifu_kill || rec_ifu_redirect.valid;

  // PAGE MATCH
  function automatic logic [VPN_WIDTH-1:0] level_mask(logic [1:0] level);
    logic [VPN_WIDTH-1:0] mask;
    mask = '1;
    for (int unsigned l = 1; l < 4; l++) begin
      if (level >= 2'(l)) mask[l*LEVEL_BITS-1-:LEVEL_BITS] = '0;
    end
    return mask;
  endfunction

  function automatic logic page_match(logic [VPN_WIDTH-1:0] entry_vpn, logic [VPN_WIDTH-1:0] vpn,
                                      logic [1:0] level);
    return ((entry_vpn ^ vpn) & level_mask(level)) == '0;
  endfunction

  // LOOKUP
  // The demand port and the prefetch probe each get their own comparators.
  typedef struct packed {
    logic                     miss;
    logic [PAGE_PN_WIDTH-1:0] ppn;
    logic                     exc_valid;
    clw_exc_cause_e           exc_cause;
  } lookup_t;

  logic translate;

  // satp.MODE is WARL and holds only Bare, Sv39 or Sv48.
  assign translate = csr_priv != PRIV_M && csr_satp.mode != SATP_MODE_BARE;

  function automatic lookup_t lookup(logic [XLEN-1:12] va, logic [ENTRIES-1:0] valid,
                                     entry_t [ENTRIES-1:0] entries, logic fault_valid,
                                     clw_ptw_req_t fault_key, clw_exc_cause_e fault_cause);
    lookup_t result;
    logic [VPN_WIDTH-1:0] page;
    logic canonical;
    logic [ENTRIES-1:0] hit_vec;
    logic [ENTRIES-1:0] hit_first;
    entry_t hit_entry;
    logic fault_hit;

    page = va[PA_WIDTH-1:12];
    if (csr_satp.mode == SATP_MODE_SV39) begin
      canonical = &va[XLEN-1:38] || ~|va[XLEN-1:38];
    end else begin
      canonical = &va[XLEN-1:47] || ~|va[XLEN-1:47];
    end

    for (int unsigned i = 0; i < ENTRIES; i++) begin
      hit_vec[i] = valid[i] && entries[i].mode == csr_satp.mode
          && (entries[i].g || entries[i].asid == csr_satp.asid)
          && page_match(entries[i].vpn, page, entries[i].level);
    end

    // Two entries can match only after software changed a mapping without
    // sfence.vma, so the lowest one is taken rather than an OR of both.
    hit_first = hit_vec & (~hit_vec + 1'b1);
    hit_entry = '0;
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      if (hit_first[i]) hit_entry = hit_entry | entries[i];
    end

    fault_hit = fault_valid && fault_key.vpn == page && fault_key.asid == csr_satp.asid
        && fault_key.mode == csr_satp.mode;

    result.miss = 1'b0;
    result.ppn = page;
    result.exc_valid = 1'b0;
    result.exc_cause = EXC_INST_PAGE_FAULT;

    if (!translate) begin
      if (|va[XLEN-1:PA_WIDTH]) begin
        result.exc_valid = 1'b1;
        result.exc_cause = EXC_INST_ACCESS_FAULT;
      end
    end else if (!canonical) begin
      result.exc_valid = 1'b1;
    end else if (|hit_vec) begin
      result.ppn = (hit_entry.ppn[PAGE_PN_WIDTH-1:0] & level_mask(hit_entry.level)) |
          (page & ~level_mask(hit_entry.level));
      if (!hit_entry.x || !hit_entry.a
          || (csr_priv == PRIV_U && !hit_entry.u)
          || (csr_priv == PRIV_S && hit_entry.u)) begin
        result.exc_valid = 1'b1;
      end else if (|hit_entry.ppn[PPN_WIDTH-1:PAGE_PN_WIDTH]) begin
        result.exc_valid = 1'b1;
        result.exc_cause = EXC_INST_ACCESS_FAULT;
      end
    end else if (fault_hit) begin
      result.exc_valid = 1'b1;
      result.exc_cause = fault_cause;
    end else begin
      result.miss = 1'b1;
    end
    return result;
  endfunction

  clw_pc_t vaddr;
  logic [VPN_WIDTH-1:0] vpn;
  lookup_t demand;
  lookup_t probe;
  logic lookup_miss;

  assign vaddr = icache_itlb_vaddr_f0;
  assign vpn   = vaddr[PA_WIDTH-1:12];

  // always_comb, not assign, so that the CSR state read inside the function
  // is in the sensitivity list.
  always_comb begin
    demand =
        lookup(vaddr[XLEN-1:12], entry_valid_q, entry_q, fault_valid_q, fault_key_q, fault_cause_q);
    probe = lookup(
      icache_itlb_probe_vaddr_p0[XLEN-1:12],
      entry_valid_q,
      entry_q,
      fault_valid_q,
      fault_key_q,
      fault_cause_q
    );
  end

  assign lookup_miss = demand.miss;

  // F1 RESULT
  always_ff @(posedge clk) begin
    if (icache_itlb_valid_f0) begin
      miss_q <= demand.miss;
      ppn_q <= demand.ppn;
      exc_valid_q <= demand.exc_valid;
      exc_cause_q <= demand.exc_cause;
    end
  end

  assign itlb_icache_miss_f1 = miss_q;
  assign itlb_icache_ppn_f1 = ppn_q;
  assign itlb_icache_exc_valid_f1 = exc_valid_q;
  assign itlb_icache_exc_cause_f1 = exc_cause_q;

  // PROBE RESULT
  logic probe_hit_q;
  logic [PAGE_PN_WIDTH-1:0] probe_ppn_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_hit_q <= 1'b0;
    end else if (icache_itlb_probe_valid_p0) begin
      probe_hit_q <= !probe.miss && !probe.exc_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (icache_itlb_probe_valid_p0) probe_ppn_q <= probe.ppn;
  end

  assign itlb_icache_probe_hit_p1 = probe_hit_q;
  assign itlb_icache_probe_ppn_p1 = probe_ppn_q;

  // WALK REQUEST
  logic walk_start;
  logic walk_fill;
  logic walk_fault;

  assign walk_start = icache_itlb_valid_f0 && lookup_miss && walk_state_q == WALK_IDLE
      && ifu_init_done;
  assign walk_fill = walk_state_q == WALK_WAIT && ptw_resp_valid && !walk_stale_q
      && !flush_sfence && !flush_satp && !ptw_resp.page_fault && !ptw_resp.access_fault;
  assign walk_fault = walk_state_q == WALK_WAIT && ptw_resp_valid && !walk_killed_q
      && !redirect_any && !flush_any && (ptw_resp.page_fault || ptw_resp.access_fault);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_state_q  <= WALK_IDLE;
      walk_stale_q  <= 1'b0;
      walk_killed_q <= 1'b0;
    end else begin
      case (walk_state_q)
        WALK_IDLE: if (walk_start) walk_state_q <= WALK_REQ;
        WALK_REQ:  if (ptw_req_ready) walk_state_q <= WALK_WAIT;
        WALK_WAIT: if (ptw_resp_valid) walk_state_q <= WALK_IDLE;
        // The fourth encoding is never entered.
        /* verilator coverage_off */
        default:   walk_state_q <= WALK_IDLE;
        /* verilator coverage_on */
      endcase

      if (walk_start) begin
        walk_stale_q  <= flush_sfence || flush_satp;
        walk_killed_q <= redirect_any || flush_any;
      end else begin
        if (flush_sfence || flush_satp) walk_stale_q <= 1'b1;
        if (redirect_any || flush_any) walk_killed_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (walk_start) begin
      walk_req_q.vpn  <= vpn;
      walk_req_q.asid <= csr_satp.asid;
      walk_req_q.mode <= csr_satp.mode;
    end
  end

  assign ptw_req_valid = walk_state_q == WALK_REQ;
  assign ptw_req = walk_req_q;
  assign itlb_icache_busy = walk_state_q != WALK_IDLE;

  // FAULT RECORD
  // A faulting walk is not cached as an entry. Its cause is kept only until
  // the next redirect or flush, long enough for the waiting block to replay.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_valid_q <= 1'b0;
    end else if (walk_fault) begin
      fault_valid_q <= 1'b1;
    end else if (redirect_any || flush_any) begin
      fault_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_fault) begin
      fault_key_q   <= walk_req_q;
      fault_cause_q <= ptw_resp.page_fault ? EXC_INST_PAGE_FAULT : EXC_INST_ACCESS_FAULT;
    end
  end

  // REPLACEMENT
  logic free_found;
  logic [ENTRY_WIDTH-1:0] free_idx;
  logic [ENTRY_WIDTH-1:0] victim;

  always_comb begin
    free_found = 1'b0;
    free_idx   = '0;
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      if (!free_found && !entry_valid_q[i]) begin
        free_found = 1'b1;
        free_idx   = ENTRY_WIDTH'(i);
      end
    end
  end

  assign victim = free_found ? free_idx : replace_ptr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replace_ptr_q <= '0;
    end else if (walk_fill && !free_found) begin
      replace_ptr_q <= (replace_ptr_q == ENTRY_WIDTH'(ENTRIES - 1)) ? '0 : replace_ptr_q + 1'b1;
    end
  end

  // ENTRY VALID BITS
  logic [ENTRIES-1:0] sfence_match;

  for (genvar i = 0; i < ENTRIES; i++) begin : g_sfence
    assign sfence_match[i] = (!flush.vaddr_valid || page_match(
        entry_q[i].vpn, flush.vaddr[PA_WIDTH-1:12], entry_q[i].level
    )) && (!flush.asid_valid || (!entry_q[i].g && entry_q[i].asid == flush.asid));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
    end else begin
      for (int unsigned i = 0; i < ENTRIES; i++) begin
        if (flush_sfence && sfence_match[i]) begin
          entry_valid_q[i] <= 1'b0;
        end else if (walk_fill && victim == ENTRY_WIDTH'(i)) begin
          entry_valid_q[i] <= 1'b1;
        end
      end
    end
  end

  entry_t fill_entry;

  always_comb begin
    fill_entry.vpn = walk_req_q.vpn;
    fill_entry.asid = walk_req_q.asid;
    fill_entry.mode = walk_req_q.mode;
    fill_entry.level = ptw_resp.level;
    fill_entry.ppn = ptw_resp.ppn;
    fill_entry.g = ptw_resp.g;
    fill_entry.u = ptw_resp.u;
    fill_entry.x = ptw_resp.x;
    fill_entry.a = ptw_resp.a;
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      if (walk_fill && victim == ENTRY_WIDTH'(i)) entry_q[i] <= fill_entry;
    end
  end

  // PERFORMANCE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      perf_miss_q <= 1'b0;
    end else begin
      perf_miss_q <= walk_start;
    end
  end

  assign perf_itlb_miss = perf_miss_q;

  // Dirty, writable and readable bits play no part in instruction fetch.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_fields;
  assign unused_fields = ^{ptw_resp.d, ptw_resp.w, ptw_resp.r, flush.pc, flush.vaddr[11:0],
                           flush.vaddr[XLEN-1:PA_WIDTH], vaddr[11:0], csr_satp.ppn,
                           rec_ifu_redirect.src, rec_ifu_redirect.ftq_idx,
                           rec_ifu_redirect.keep_none, rec_ifu_redirect.pc, probe.exc_cause,
                           icache_itlb_probe_vaddr_p0[11:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
