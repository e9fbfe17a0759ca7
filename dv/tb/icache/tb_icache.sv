// I-cache and ITLB testbench with AXI and L2 TLB models.
// The models keep their state in variables updated with blocking assignments
// at the clock edge, start from declared values, and read only some bits of
// the addresses they are given.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module tb_icache;
  import clw_pkg::*;
  import tb_icache_pkg::*;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  // DUT PORTS
  logic ifu_init_done;
  clw_priv_e csr_priv;
  clw_satp_t csr_satp;
  clw_flush_t flush;
  logic rec_ifu_kill;
  clw_redirect_t rec_ifu_redirect;

  logic ftq_fetch_valid;
  clw_ftq_fetch_t ftq_fetch_block;
  logic fetch_ftq_ready;
  logic icache_pd_valid;
  clw_fetch_block_t icache_pd_block;
  logic pd_icache_ready;
  logic pd_ready_draw;
  logic dec_stop;

  logic axi_arvalid;
  logic axi_arready;
  logic [AXI_ID_WIDTH-1:0] axi_arid;
  clw_paddr_t axi_araddr;
  logic [7:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic axi_rvalid;
  logic axi_rready;
  logic [AXI_ID_WIDTH-1:0] axi_rid;
  logic [AXI_DATA_WIDTH-1:0] axi_rdata;
  logic [1:0] axi_rresp;
  logic axi_rlast;

  logic ptw_req_valid;
  logic ptw_req_ready;
  clw_ptw_req_t ptw_req;
  logic ptw_resp_valid;
  clw_ptw_resp_t ptw_resp;

  logic icache_itlb_valid_f0;
  clw_pc_t icache_itlb_vaddr_f0;
  logic itlb_icache_miss_f1;
  logic [PA_WIDTH-13:0] itlb_icache_ppn_f1;
  logic itlb_icache_exc_valid_f1;
  clw_exc_cause_e itlb_icache_exc_cause_f1;
  logic itlb_icache_busy;
  logic icache_uopc_evict_valid;
  logic [5:0] icache_uopc_evict_set;
  logic [2:0] icache_uopc_evict_way;
  logic perf_icache_miss;
  logic perf_itlb_miss;
  logic perf_prefetch_hit;

  logic ftq_icache_prefetch_valid;
  clw_pc_t ftq_icache_prefetch_pc;
  clw_ftq_idx_t ftq_icache_prefetch_idx;
  logic icache_ftq_prefetch_ready;
  logic icache_itlb_probe_valid_p0;
  clw_pc_t icache_itlb_probe_vaddr_p0;
  logic itlb_icache_probe_hit_p1;
  logic [PA_WIDTH-13:0] itlb_icache_probe_ppn_p1;

  // DUT
  clw_itlb u_itlb (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ifu_init_done           (ifu_init_done),
      .csr_priv                (csr_priv),
      .csr_satp                (csr_satp),
      .flush                   (flush),
      .rec_ifu_kill            (rec_ifu_kill),
      .rec_ifu_redirect        (rec_ifu_redirect),
      .icache_itlb_valid_f0    (icache_itlb_valid_f0),
      .icache_itlb_vaddr_f0    (icache_itlb_vaddr_f0),
      .itlb_icache_miss_f1     (itlb_icache_miss_f1),
      .itlb_icache_ppn_f1      (itlb_icache_ppn_f1),
      .itlb_icache_exc_valid_f1(itlb_icache_exc_valid_f1),
      .itlb_icache_exc_cause_f1(itlb_icache_exc_cause_f1),
      .itlb_icache_busy        (itlb_icache_busy),
      .icache_itlb_probe_valid_p0(icache_itlb_probe_valid_p0),
      .icache_itlb_probe_vaddr_p0(icache_itlb_probe_vaddr_p0),
      .itlb_icache_probe_hit_p1(itlb_icache_probe_hit_p1),
      .itlb_icache_probe_ppn_p1(itlb_icache_probe_ppn_p1),
      .ptw_req_valid           (ptw_req_valid),
      .ptw_req_ready           (ptw_req_ready),
      .ptw_req                 (ptw_req),
      .ptw_resp_valid          (ptw_resp_valid),
      .ptw_resp                (ptw_resp),
      .perf_itlb_miss          (perf_itlb_miss)
  );

  clw_icache u_icache (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ifu_init_done           (ifu_init_done),
      .flush                   (flush),
      .dec_icache_stop         (dec_stop),
      .rec_ifu_kill            (rec_ifu_kill),
      .rec_ifu_redirect        (rec_ifu_redirect),
      .ftq_fetch_valid         (ftq_fetch_valid),
      .ftq_fetch_block         (ftq_fetch_block),
      .fetch_ftq_ready         (fetch_ftq_ready),
      .ftq_icache_prefetch_valid(ftq_icache_prefetch_valid),
      .ftq_icache_prefetch_pc  (ftq_icache_prefetch_pc),
      .ftq_icache_prefetch_idx (ftq_icache_prefetch_idx),
      .icache_ftq_prefetch_ready(icache_ftq_prefetch_ready),
      .ftq_icache_served       (ftq_fetch_valid && fetch_ftq_ready),
      .ftq_icache_served_idx   (ftq_fetch_block.ftq_idx),
      .icache_pd_valid         (icache_pd_valid),
      .icache_pd_block         (icache_pd_block),
      .pd_icache_ready         (pd_icache_ready),
      .icache_itlb_valid_f0    (icache_itlb_valid_f0),
      .icache_itlb_vaddr_f0    (icache_itlb_vaddr_f0),
      .itlb_icache_miss_f1     (itlb_icache_miss_f1),
      .itlb_icache_ppn_f1      (itlb_icache_ppn_f1),
      .itlb_icache_exc_valid_f1(itlb_icache_exc_valid_f1),
      .itlb_icache_exc_cause_f1(itlb_icache_exc_cause_f1),
      .itlb_icache_busy        (itlb_icache_busy),
      .icache_itlb_probe_valid_p0(icache_itlb_probe_valid_p0),
      .icache_itlb_probe_vaddr_p0(icache_itlb_probe_vaddr_p0),
      .itlb_icache_probe_hit_p1(itlb_icache_probe_hit_p1),
      .itlb_icache_probe_ppn_p1(itlb_icache_probe_ppn_p1),
      .axi_arvalid             (axi_arvalid),
      .axi_arready             (axi_arready),
      .axi_arid                (axi_arid),
      .axi_araddr              (axi_araddr),
      .axi_arlen               (axi_arlen),
      .axi_arsize              (axi_arsize),
      .axi_arburst             (axi_arburst),
      .axi_rvalid              (axi_rvalid),
      .axi_rready              (axi_rready),
      .axi_rid                 (axi_rid),
      .axi_rdata               (axi_rdata),
      .axi_rresp               (axi_rresp),
      .axi_rlast               (axi_rlast),
      .icache_uopc_evict_valid (icache_uopc_evict_valid),
      .icache_uopc_evict_set   (icache_uopc_evict_set),
      .icache_uopc_evict_way   (icache_uopc_evict_way),
      .perf_icache_miss        (perf_icache_miss),
      .perf_prefetch_hit       (perf_prefetch_hit)
  );

  // TEST SETTINGS
  int unsigned errors = 0;
  int unsigned case_errors = 0;
  int unsigned mem_generation = 0;
  int unsigned pt_version = 0;
  logic errors_enabled = 1'b0;
  logic tlb_model_enabled = 1'b0;
  int unsigned axi_delay_min = 0;
  int unsigned axi_delay_max = 8;
  int unsigned ptw_delay_min = 0;
  int unsigned ptw_delay_max = 8;
  int unsigned pd_ready_percent = 85;
  logic axi_eager = 1'b0;  // AR always ready and no gaps between beats
  logic prefetch_on = 1'b0;  // the FTQ model offers blocks on the prefetch port
  logic hold_fetch = 1'b0;  // the FTQ model offers nothing on the fetch port
  logic prefetch_errors = 1'b0;  // prefetch reads of some lines fail
  clw_paddr_t prefetch_error_addr = '1;  // one more line whose prefetch reads fail
  mapping_t mappings[$];
  logic trace = 1'b0;

  function automatic void error(string message);
    errors++;
    case_errors++;
    if (errors <= 20) $display("ERROR %0t: %s", $time, message);
  endfunction

  // WALK MODEL
  function automatic clw_ptw_resp_t walk(logic [3:0] mode, logic [ASID_WIDTH-1:0] asid,
                                         logic [VPN_WIDTH-1:0] vpn);
    for (int i = mappings.size() - 1; i >= 0; i--) begin
      if (mappings[i].mode == mode && (mappings[i].resp.g || mappings[i].asid == asid)
          && ((mappings[i].vpn ^ vpn) & page_mask(
              mappings[i].level
          )) == 0) begin
        return mappings[i].resp;
      end
    end
    return default_walk(mode, asid, vpn, pt_version);
  endfunction

  // TLB CONTENTS MODEL
  // Used by the ITLB cases, which stay well below 48 pages, so that the
  // expected translation follows what the ITLB may keep across a change of
  // the page tables.
  typedef struct {
    logic [3:0] mode;
    logic [ASID_WIDTH-1:0] asid;
    logic [VPN_WIDTH-1:0] vpn;
    clw_ptw_resp_t resp;
  } tlb_entry_t;

  tlb_entry_t tlb_model[$];

  function automatic logic tlb_find(logic [3:0] mode, logic [ASID_WIDTH-1:0] asid,
                                    logic [VPN_WIDTH-1:0] vpn, output clw_ptw_resp_t resp);
    foreach (tlb_model[i]) begin
      if (tlb_model[i].mode == mode && (tlb_model[i].resp.g || tlb_model[i].asid == asid)
          && ((tlb_model[i].vpn ^ vpn) & page_mask(
              tlb_model[i].resp.level
          )) == 0) begin
        resp = tlb_model[i].resp;
        return 1'b1;
      end
    end
    resp = '0;
    return 1'b0;
  endfunction

  function automatic void tlb_sfence(clw_flush_t f);
    tlb_entry_t kept[$];
    foreach (tlb_model[i]) begin
      logic addr_match;
      logic asid_match;
      addr_match = !f.vaddr_valid ||
          ((tlb_model[i].vpn ^ f.vaddr[47:12]) & page_mask(tlb_model[i].resp.level)) == 0;
      asid_match = !f.asid_valid || (!tlb_model[i].resp.g && tlb_model[i].asid == f.asid);
      if (!(addr_match && asid_match)) kept.push_back(tlb_model[i]);
    end
    tlb_model = kept;
  endfunction

  // Whether a fetch at va needs a walk under the current CSR state.
  function automatic logic needs_walk(clw_pc_t va);
    clw_ptw_resp_t resp;
    if (!translating(csr_priv, csr_satp) || !canonical(va, csr_satp.mode)) return 1'b0;
    return !tlb_find(csr_satp.mode, csr_satp.asid, va[47:12], resp);
  endfunction

  // EXPECTED TRANSLATION
  function automatic xlate_t expect_xlate(clw_pc_t va);
    xlate_t result;
    clw_ptw_resp_t resp;
    result = '0;
    if (!translating(csr_priv, csr_satp)) begin
      if (va[63:48] != 0) begin
        result.exc_valid = 1'b1;
        result.exc_cause = EXC_INST_ACCESS_FAULT;
      end else begin
        result.pa = va[47:0];
      end
      return result;
    end
    if (!canonical(va, csr_satp.mode)) begin
      result.exc_valid = 1'b1;
      result.exc_cause = EXC_INST_PAGE_FAULT;
      return result;
    end
    if (!(tlb_model_enabled && tlb_find(csr_satp.mode, csr_satp.asid, va[47:12], resp))) begin
      resp = walk(csr_satp.mode, csr_satp.asid, va[47:12]);
    end
    return apply_leaf(va, csr_priv, resp);
  endfunction

  // L2 TLB MODEL
  int unsigned walk_count = 0;
  logic walk_busy = 1'b0;
  logic walk_seen = 1'b0;  // request valid seen, not yet answered
  logic walk_stale = 1'b0;
  int unsigned walk_timer = 0;
  clw_ptw_req_t walk_req;
  clw_ptw_resp_t walk_resp;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ptw_req_ready <= 1'b0;
      ptw_resp_valid <= 1'b0;
      ptw_resp <= '0;
      walk_busy  = 1'b0;
      walk_seen  = 1'b0;
      walk_stale = 1'b0;
    end else begin
      logic sfence_now;
      sfence_now = flush.valid && (flush.kind == FLUSH_SFENCE_VMA || flush.kind == FLUSH_SATP);

      if (ptw_req_valid && !walk_seen) begin
        walk_seen  = 1'b1;
        walk_stale = 1'b0;
      end
      if (walk_seen && sfence_now) walk_stale = 1'b1;

      if (ptw_resp_valid) begin
        if (!walk_stale && !ptw_resp.page_fault && !ptw_resp.access_fault) begin
          tlb_model.push_front('{walk_req.mode, walk_req.asid, walk_req.vpn, ptw_resp});
        end
        walk_seen = 1'b0;
      end
      ptw_resp_valid <= 1'b0;

      if (walk_busy) begin
        if (walk_timer == 0) begin
          ptw_resp_valid <= 1'b1;
          ptw_resp <= walk_resp;
          walk_busy = 1'b0;
        end else begin
          walk_timer--;
        end
      end

      if (ptw_req_valid && ptw_req_ready) begin
        walk_busy = 1'b1;
        walk_count++;
        walk_req   = ptw_req;
        walk_resp  = walk(ptw_req.mode, ptw_req.asid, ptw_req.vpn);
        walk_timer = $urandom_range(ptw_delay_max, ptw_delay_min);
      end
      ptw_req_ready <= $urandom_range(3) != 0;
    end
  end

  // AXI MODEL
  typedef struct {
    logic [AXI_ID_WIDTH-1:0] id;
    clw_paddr_t addr;
    int unsigned generation;
    int error_beat;
    int unsigned delay;
    int unsigned sent;
  } burst_t;

  burst_t bursts[$];
  int unsigned ar_count = 0;
  int unsigned demand_ar_count = 0;
  int unsigned prefetch_ar_count = 0;
  int unsigned error_fills = 0;
  int unsigned prefetch_error_fills = 0;
  time last_beat_time[8];

  // Prefetch reads of these lines fail and demand reads do not, so a fault
  // on one of them can only come from a reported prefetch error.
  function automatic logic prefetch_error_line(clw_paddr_t pa);
    return (prefetch_errors && mix({22'b0, pa[PA_WIDTH-1:6]} ^ 64'h3c) % 5 == 0 && !error_line(
        pa, errors_enabled
    )) || pa[PA_WIDTH-1:6] == prefetch_error_addr[PA_WIDTH-1:6];
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_arready <= 1'b0;
      axi_rvalid <= 1'b0;
      axi_rid <= '0;
      axi_rdata <= '0;
      axi_rresp <= '0;
      axi_rlast <= 1'b0;
      bursts.delete();
    end else begin
      int ready[$];

      if (axi_arvalid && axi_arready) begin
        burst_t burst;
        burst.id = axi_arid;
        burst.addr = axi_araddr;
        burst.generation = mem_generation;
        foreach (bursts[i]) begin
          if (bursts[i].id == axi_arid) error($sformatf("ARID %0d reused before its last beat", axi_arid));
        end
        if (axi_arid > 3'd5) error($sformatf("ARID %0d names no buffer", axi_arid));
        burst.error_beat = error_line(axi_araddr, errors_enabled) ? int'($urandom_range(3)) : -1;
        if (axi_arid >= 3'd4) begin
          prefetch_ar_count++;
          if (burst.error_beat < 0 && prefetch_error_line(axi_araddr)) begin
            burst.error_beat = int'($urandom_range(3));
            prefetch_error_fills++;
          end
        end else begin
          demand_ar_count++;
        end
        burst.delay = $urandom_range(axi_delay_max, axi_delay_min);
        burst.sent = 0;
        if (burst.error_beat >= 0) error_fills++;
        if (trace) $display("%0t AR id %0d addr %h", $time, axi_arid, axi_araddr);
        bursts.push_back(burst);
        ar_count++;
      end
      axi_arready <= axi_eager || $urandom_range(3) != 0;

      foreach (bursts[i]) if (bursts[i].delay > 0) bursts[i].delay--;

      axi_rvalid <= 1'b0;
      ready.delete();
      if (!axi_rvalid || axi_rready) begin
        foreach (bursts[i]) if (bursts[i].delay == 0) ready.push_back(i);
        if (ready.size() > 0 && (axi_eager || $urandom_range(4) != 0)) begin
          int pick;
          clw_paddr_t beat_addr;
          pick = ready[$urandom_range(ready.size()-1)];
          if (trace) $display("%0t R id %0d beat %0d", $time, bursts[pick].id, bursts[pick].sent);
          beat_addr = {
            bursts[pick].addr[PA_WIDTH-1:6], bursts[pick].addr[5:4] + 2'(bursts[pick].sent), 4'b0
          };
          axi_rvalid <= 1'b1;
          axi_rid <= bursts[pick].id;
          axi_rdata <= mem_beat(beat_addr, bursts[pick].generation);
          axi_rresp <= (int'(bursts[pick].sent) == bursts[pick].error_beat) ? 2'b10 : 2'b00;
          axi_rlast <= bursts[pick].sent == 3;
          bursts[pick].sent++;
          if (bursts[pick].sent == 4) begin
            last_beat_time[bursts[pick].id] = $time;
            bursts.delete(pick);
          end
        end
      end
    end
  end

  // FTQ AND PREDECODE MODELS
  clw_ftq_fetch_t ftq_q[$];
  clw_ftq_fetch_t expect_q[$];
  logic expect_restart_q[$];  // first block taken after a kill or redirect
  logic restart_next = 1'b0;  // the next block taken is such a block
  logic [FTQ_IDX_WIDTH-1:0] next_ftq_idx = '0;
  int unsigned delivered = 0;
  int unsigned faults_delivered = 0;
  int unsigned next_fields_checked = 0;
  logic halted = 1'b0;
  int unsigned prefetch_pos = 0;  // first block of ftq_q not yet taken by prefetch
  int unsigned prefetch_taken = 0;
  int unsigned head_age = 0;  // cycles the oldest accepted block has waited
  int unsigned head_age_max = 0;

  int unsigned cover_next_fault_narrow = 0;  // next window faults under a 16-bit end at 15
  int unsigned cover_next_fault_wide = 0;  // next window faults under a 32-bit end at 15
  logic stop_due;
  int unsigned stop_delay = 0;
  time accept_time = 0;
  int unsigned last_latency = 0;  // cycles from f0 to delivery of the last block
  logic last_next_valid = 1'b0;
  int unsigned cover_next_absent = 0;  // next halfword left out by an extra access
  int unsigned cover_extra_buffer = 0;  // extra access served by a complete buffer

  // The last instruction of a block that ends at 15 starts at 15 and is 32
  // bits long. Blocks are scanned from their start, as if nothing was carried.
  function automatic logic wide_at_last(clw_fetch_block_t got);
    int unsigned pos;
    pos = 32'(got.block.start_pc[4:1]);
    while (pos < 15) pos += (got.data[16*pos+:2] == 2'b11) ? 2 : 1;
    return pos == 15 && got.data[16*15+:2] == 2'b11;
  endfunction

  function automatic void check_delivery(clw_fetch_block_t got);
    clw_ftq_fetch_t want;
    xlate_t main;
    xlate_t next;
    logic main_fault;
    logic next_fault;
    logic want_next;
    logic optional_next;
    logic restart;
    logic next_halts;
    clw_pc_t next_va;

    if (halted) error("block delivered after a fault");
    if (expect_q.size() == 0) begin
      error("block delivered with none outstanding");
      return;
    end
    want = expect_q.pop_front();
    restart = expect_restart_q.pop_front();
    delivered++;
    if (trace)
      $display(
          "%0t deliver ftq %0d pc %h end %0d exc %0b",
          $time,
          got.block.ftq_idx,
          got.block.start_pc,
          got.block.end_offset,
          got.exc_valid
      );
    if (got.block != want) begin
      error($sformatf(
            "block out of order: got ftq %0d pc %h, want ftq %0d pc %h",
            got.block.ftq_idx,
            got.block.start_pc,
            want.ftq_idx,
            want.start_pc
            ));
      return;
    end

    main = expect_xlate(want.start_pc);
    if (!main.exc_valid && error_line(main.pa, errors_enabled)) begin
      main.exc_valid = 1'b1;
      main.exc_cause = EXC_INST_ACCESS_FAULT;
    end
    main_fault = main.exc_valid;
    if (got.exc_valid != main.exc_valid || (main.exc_valid && got.exc_cause != main.exc_cause)) begin
      error($sformatf(
            "pc %h: fault %0b cause %0d, want %0b cause %0d",
            want.start_pc,
            got.exc_valid,
            got.exc_cause,
            main.exc_valid,
            main.exc_cause
            ));
    end else if (!main.exc_valid && got.data != mem_window(main.pa, mem_generation)) begin
      error($sformatf(
            "pc %h pa %h: window data differs from memory (older generation %0b)",
            want.start_pc,
            main.pa,
            mem_generation > 0 && got.data == mem_window(
                main.pa, mem_generation - 1
            )
            ));
    end

    next_fault = 1'b0;
    // The extra access of a block that ends at 15 leaves the halfword out
    // rather than wait for a walk or a fill. Such a block in the upper half
    // takes it when it is taken or the first block after a kill or redirect.
    optional_next = (want.taken || restart) && want.end_offset == 5'd15 && want.start_pc[5];
    want_next = (want.end_offset == 5'd16) || !want.start_pc[5] || optional_next;
    last_next_valid = got.next_valid;
    if (optional_next && !got.next_valid) begin
      cover_next_absent++;
      want_next = 1'b0;
      if (got.next_exc_valid) begin
        error($sformatf("pc %h: fault on a next halfword left out", want.start_pc));
      end
    end
    if (got.next_valid != want_next) begin
      error($sformatf("pc %h end %0d taken %0b: next halfword valid %0b, want %0b", want.start_pc,
                      want.end_offset, want.taken, got.next_valid, want_next));
    end
    if (want_next) begin
      if (!main_fault) begin
        next_va = {want.start_pc[XLEN-1:5] + 1'b1, 5'b0};
        next = expect_xlate(next_va);
        if (!next.exc_valid && error_line(next.pa, errors_enabled)) begin
          next.exc_valid = 1'b1;
          next.exc_cause = EXC_INST_ACCESS_FAULT;
        end
        next_fault = next.exc_valid;
        next_fields_checked++;
        if (got.next_exc_valid != next.exc_valid
            || (next.exc_valid && got.next_exc_cause != next.exc_cause)) begin
          error($sformatf(
                "pc %h: next fault %0b cause %0d, want %0b cause %0d",
                want.start_pc,
                got.next_exc_valid,
                got.next_exc_cause,
                next.exc_valid,
                next.exc_cause
                ));
        end else if (!next.exc_valid && got.next_data != mem_halfword(
                next.pa, mem_generation
            )) begin
          error($sformatf(
                "pc %h: next halfword %h, want %h",
                want.start_pc,
                got.next_data,
                mem_halfword(
                    next.pa, mem_generation
                )
                ));
        end
      end
    end

    // A block that ends at 15 needs its next window only for a 32-bit
    // instruction at 15, which decode turns into an exception and then stops
    // fetch. Until then the I-cache must go on.
    next_halts = next_fault && want.end_offset == 5'd16;
    if (main_fault || next_halts) halted = 1'b1;
    if (main_fault || next_fault) faults_delivered++;
    if (!main_fault && next_fault && !next_halts) begin
      if (wide_at_last(got)) begin
        cover_next_fault_wide++;
        stop_due = 1'b1;
        stop_delay = $urandom_range(3);
      end else begin
        cover_next_fault_narrow++;
      end
    end
  endfunction

  // DECODE STOP MODEL
  // Decode raises its stop a few cycles after it takes an exception, and
  // drops it at the next kill. Predecode then takes no block.
  int unsigned stop_count = 0;

  assign pd_icache_ready = pd_ready_draw && !dec_stop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_stop <= 1'b0;
      stop_due = 1'b0;
    end else if (rec_ifu_kill || rec_ifu_redirect.valid) begin
      dec_stop <= 1'b0;
      stop_due = 1'b0;
    end else if (stop_due && stop_delay > 0) begin
      stop_delay--;
    end else if (stop_due && !dec_stop) begin
      dec_stop <= 1'b1;
      stop_count++;
    end
  end

  always @(posedge clk) begin
    if (rst_n && dec_stop && icache_itlb_valid_f0) error("f0 access while decode stops fetch");
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftq_fetch_valid <= 1'b0;
      ftq_fetch_block <= '0;
      ftq_icache_prefetch_valid <= 1'b0;
      ftq_icache_prefetch_pc <= '0;
      ftq_icache_prefetch_idx <= '0;
      pd_ready_draw <= 1'b0;
      ftq_q.delete();
      expect_q.delete();
      expect_restart_q.delete();
      restart_next = 1'b0;
      prefetch_pos = 0;
      halted = 1'b0;
    end else begin
      logic drop;
      drop = rec_ifu_kill || rec_ifu_redirect.valid;

      if (ftq_icache_prefetch_valid && icache_ftq_prefetch_ready) begin
        if (drop) error("prefetch block taken in a kill or redirect cycle");
        prefetch_pos++;
        prefetch_taken++;
      end

      if (ftq_fetch_valid && fetch_ftq_ready) begin
        if (drop) error("FTQ block taken in a kill or redirect cycle");
        expect_q.push_back(ftq_q.pop_front());
        expect_restart_q.push_back(restart_next);
        restart_next = 1'b0;
        accept_time = $time;
        if (prefetch_pos > 0) prefetch_pos--;
      end

      if (icache_pd_valid && pd_icache_ready && !drop) begin
        last_latency = int'(($time - accept_time) / 10);
        check_delivery(icache_pd_block);
      end

      // The stop is taken here, after the check, because a block handed over
      // in the cycle before the stop is still delivered.
      if (dec_stop && !drop) begin
        halted   = 1'b1;
        stop_due = 1'b0;
      end

      // New memory contents are visible from the fence.i onward. The bump comes
      // after the check because a block delivered in the fence.i cycle is old.
      if (flush.valid && flush.kind == FLUSH_FENCE_I) mem_generation++;

      if (drop) begin
        ftq_q.delete();
        expect_q.delete();
        expect_restart_q.delete();
        restart_next = 1'b1;
        prefetch_pos = 0;
        halted = 1'b0;
      end

      // Kills drop blocks often, so a block that is never completed would go
      // unseen without a bound on the wait of each one.
      if (expect_q.size() == 0 || (icache_pd_valid && pd_icache_ready)) head_age = 0;
      else head_age++;
      if (head_age > head_age_max) head_age_max = head_age;
      if (head_age == 400) error("oldest block not delivered within 400 cycles");

      ftq_fetch_valid <= !hold_fetch && ftq_q.size() > 0;
      ftq_fetch_block <= (ftq_q.size() > 0) ? ftq_q[0] : '0;
      ftq_icache_prefetch_valid <= prefetch_on && prefetch_pos < ftq_q.size();
      ftq_icache_prefetch_pc <= (prefetch_pos < ftq_q.size()) ? ftq_q[prefetch_pos].start_pc : '0;
      ftq_icache_prefetch_idx <= (prefetch_pos < ftq_q.size()) ? ftq_q[prefetch_pos].ftq_idx : '0;
      pd_ready_draw <= $urandom_range(99) < pd_ready_percent;
    end
  end

  // BACK-END MODEL
  typedef enum {
    CMD_FLUSH,
    CMD_MISPREDICT,
    CMD_EARLY
  } cmd_kind_e;

  typedef struct {
    cmd_kind_e  kind;
    clw_flush_t flush;
    clw_priv_e  priv;
    clw_satp_t  satp;
  } cmd_t;

  cmd_t cmd_q[$];
  logic cmd_busy = 1'b0;
  int unsigned cmds_done = 0;
  int unsigned fault_wait = 0;

  initial begin
    flush = '0;
    rec_ifu_kill = 1'b0;
    rec_ifu_redirect = '0;
    csr_priv = PRIV_M;
    csr_satp = '0;
    forever begin
      @(posedge clk);
      if (halted && cmd_q.size() == 0) begin
        fault_wait++;
        if (fault_wait > $urandom_range(6)) begin
          cmd_t cmd;
          cmd.kind = CMD_FLUSH;
          cmd.flush = '0;
          cmd.flush.kind = FLUSH_EXCEPTION;
          cmd.priv = csr_priv;
          cmd.satp = csr_satp;
          cmd_q.push_back(cmd);
          fault_wait = 0;
        end
      end
      if (cmd_q.size() > 0) begin
        cmd_t cmd;
        cmd_busy = 1'b1;
        cmd = cmd_q.pop_front();
        if (trace) $display("%0t command %s flush %0d", $time, cmd.kind.name(), cmd.flush.kind);
        if (cmd.kind == CMD_EARLY) begin
          rec_ifu_redirect.valid <= 1'b1;
          rec_ifu_redirect.src   <= REDIRECT_EARLY;
          @(posedge clk);
          rec_ifu_redirect.valid <= 1'b0;
        end else begin
          rec_ifu_kill <= 1'b1;
          if (cmd.kind == CMD_FLUSH) begin
            flush <= cmd.flush;
            flush.valid <= 1'b1;
            csr_priv <= cmd.priv;
            csr_satp <= cmd.satp;
            if (cmd.flush.kind == FLUSH_SFENCE_VMA) tlb_sfence(cmd.flush);
          end
          @(posedge clk);
          rec_ifu_kill <= 1'b0;
          flush.valid <= 1'b0;
          rec_ifu_redirect.valid <= 1'b1;
          rec_ifu_redirect.src <= (cmd.kind == CMD_FLUSH) ? REDIRECT_FLUSH : REDIRECT_MISPREDICT;
          @(posedge clk);
          rec_ifu_redirect.valid <= 1'b0;
        end
        cmds_done++;
        cmd_busy = 1'b0;
      end
    end
  end

  // EVENT COUNTS
  int unsigned cycle = 0;
  int unsigned icache_misses = 0;
  int unsigned itlb_misses = 0;
  int unsigned evictions = 0;
  int unsigned prefetch_hits = 0;

  always @(posedge clk) begin
    cycle++;
    if (perf_icache_miss) icache_misses++;
    if (perf_prefetch_hit) prefetch_hits++;
    if (perf_itlb_miss) itlb_misses++;
    if (icache_uopc_evict_valid) evictions++;
  end

  // WATCHDOG
  // A fault that stops delivery leaves the sequence in one of its wait loops,
  // so a long gap between delivered blocks ends the run as a failure.
  localparam int unsigned WATCHDOG_CYCLES = 3000;
  int unsigned delivery_gap = 0;
  int unsigned delivery_gap_max = 0;

  always @(posedge clk) begin
    if (icache_pd_valid && pd_icache_ready) delivery_gap = 0;
    else delivery_gap++;
    if (delivery_gap > delivery_gap_max) delivery_gap_max = delivery_gap;
    if (delivery_gap == WATCHDOG_CYCLES) begin
      $display("FAIL test_icache: no block delivered for %0d cycles, %0d blocks pending",
               WATCHDOG_CYCLES, ftq_q.size() + expect_q.size());
      $fatal(1, "I-cache watchdog");
    end
  end

  // Cover points read from inside the design.
  int unsigned cover_fb_serve = 0;  // f1 takes a finished fill buffer
  int unsigned cover_fb_serve_next = 0;  // the same, with the next halfword
  int unsigned cover_fb_join = 0;  // f1 waits on a fill already in flight
  int unsigned cover_no_fb = 0;  // every fill buffer busy
  int unsigned cover_tlb_replay = 0;
  int unsigned cover_extra = 0;  // extra access for the next line
  int unsigned cover_fence_fill = 0;  // fence.i with a fill buffer in use
  int unsigned cover_fence_write = 0;  // fence.i drops a pending line write
  int unsigned cover_kill_fill = 0;  // kill with a fill buffer in use
  int unsigned cover_rq_full = 0;
  int unsigned cover_extra_replay = 0;  // a replay waits behind an extra access
  int unsigned cover_pf_alloc = 0;
  int unsigned cover_pf_serve = 0;  // f1 takes a finished prefetch buffer
  int unsigned cover_pf_join = 0;  // f1 waits on a prefetch in flight
  int unsigned cover_pf_error_replay = 0;  // a waiting access sees a failed prefetch
  int unsigned cover_pf_reuse = 0;  // a released finished buffer is reused
  int unsigned cover_pf_race = 0;  // p1 and f1 miss on one line in one cycle
  int unsigned cover_pf_fence_flight = 0;  // fence.i with a prefetch read due
  int unsigned cover_pf_fence_done = 0;  // fence.i with a finished prefetch buffer
  int unsigned cover_pf_fence_write = 0;  // fence.i drops a prefetch line write
  int unsigned cover_restart_hold = 0;  // a complete buffer waits out a restart
  int unsigned since_redirect = 100;  // cycles since the last kill or redirect

  // A line write takes f0, so none may fall on the f0 cycles of a restart.
  always @(posedge clk) begin
    if (rst_n && u_icache.write_pending_q && since_redirect < 6)
      error($sformatf("line write %0d cycles after a kill or redirect", since_redirect));
    if (rst_n && u_icache.choose_found && !u_icache.write_pending_q &&
        u_icache.restart_hold_q != '0)
      cover_restart_hold++;
    if (!rst_n || u_icache.redirect_any) since_redirect = 0;
    else if (since_redirect < 100) since_redirect++;
  end

  always @(posedge clk) begin
    if (rst_n && u_icache.f1_live && !itlb_icache_miss_f1 && !itlb_icache_exc_valid_f1 && !u_icache.f1_hit) begin
      if (u_icache.f1_fb_found && u_icache.fb_done[u_icache.f1_fb_idx]) begin
        cover_fb_serve++;
        if (u_icache.f1_q.read_next) cover_fb_serve_next++;
      end
      if (u_icache.f1_fb_found && !u_icache.fb_done[u_icache.f1_fb_idx]) cover_fb_join++;
      if (!u_icache.f1_fb_found && !u_icache.fb_free_found) cover_no_fb++;
    end
    if (rst_n && u_icache.f1_live && itlb_icache_miss_f1) cover_tlb_replay++;
    if (rst_n && u_icache.extra_go) cover_extra++;
    if (rst_n && u_icache.f1_live && u_icache.f1_q.optional && !itlb_icache_miss_f1 &&
        !itlb_icache_exc_valid_f1 && !u_icache.f1_hit && u_icache.f1_buffer_ready)
      cover_extra_buffer++;
    if (rst_n && u_icache.fence_i && |u_icache.fb_valid) cover_fence_fill++;
    if (rst_n && u_icache.fence_i && (u_icache.choose_found || u_icache.write_pending_q))
      cover_fence_write++;
    if (rst_n && rec_ifu_kill && |u_icache.fb_valid) cover_kill_fill++;
    if (rst_n && u_icache.rq_count_q == 4'd8) cover_rq_full++;
    if (rst_n && u_icache.extra_go && u_icache.replay_found) cover_extra_replay++;
    for (int unsigned k = 0; k < 2; k++) begin
      if (!rst_n) continue;
      if (u_icache.prefetch_alloc[k]) cover_pf_alloc++;
      if (u_icache.prefetch_alloc[k] && u_icache.fb_valid[4+k]) cover_pf_reuse++;
      if (u_icache.f1_take[k] && u_icache.fb_done[4+k]) cover_pf_serve++;
      if (u_icache.f1_take[k] && !u_icache.fb_done[4+k]) cover_pf_join++;
      if (u_icache.fb_done[4+k] && u_icache.fb_error[4+k] && u_icache.prefetch_taken[k])
        cover_pf_error_replay++;
      if (u_icache.fence_i && u_icache.fb_valid[4+k] && !u_icache.fb_done[4+k])
        cover_pf_fence_flight++;
      if (u_icache.fence_i && u_icache.fb_done[4+k]) cover_pf_fence_done++;
    end
    if (rst_n && u_icache.fence_i && ((u_icache.choose_found && u_icache.choose_idx >= 3'd4) ||
                                      (u_icache.write_pending_q && u_icache.write_idx >= 3'd4)))
      cover_pf_fence_write++;
    if (rst_n && u_icache.u_prefetch.p1_valid_q && u_icache.fill_alloc_valid
        && u_icache.fill_alloc_line == u_icache.u_prefetch.p1_line)
      cover_pf_race++;
  end

  // TEST STEPS
  task automatic run_cmd(cmd_t cmd);
    int unsigned target;
    target = cmds_done + cmd_q.size() + 1;
    cmd_q.push_back(cmd);
    while (cmds_done < target) @(posedge clk);
    repeat (2) @(posedge clk);
  endtask

  task automatic do_flush(clw_flush_kind_e kind, clw_priv_e priv, clw_satp_t satp,
                          logic vaddr_valid = 1'b0, clw_pc_t vaddr = '0, logic asid_valid = 1'b0,
                          logic [ASID_WIDTH-1:0] asid = '0);
    cmd_t cmd;
    cmd.kind = CMD_FLUSH;
    cmd.flush = '0;
    cmd.flush.kind = kind;
    cmd.flush.vaddr_valid = vaddr_valid;
    cmd.flush.vaddr = vaddr;
    cmd.flush.asid_valid = asid_valid;
    cmd.flush.asid = asid;
    cmd.priv = priv;
    cmd.satp = satp;
    run_cmd(cmd);
  endtask

  function automatic clw_satp_t satp_of(logic [3:0] mode, logic [ASID_WIDTH-1:0] asid);
    clw_satp_t satp;
    satp.mode = mode;
    satp.asid = asid;
    satp.ppn  = '0;
    return satp;
  endfunction

  task automatic send_block(clw_pc_t pc, clw_offset_t end_offset, bit taken_at_last = 1'b0);
    clw_ftq_fetch_t block;
    block.ftq_idx = next_ftq_idx;
    block.start_pc = pc;
    block.end_offset = end_offset;
    block.taken = (end_offset != 5'd15) || taken_at_last;
    block.taken_kind = block.taken ? CTI_JUMP : CTI_NONE;
    block.target = {pc[XLEN-1:5] + 59'd7, 5'b0};
    next_ftq_idx = (next_ftq_idx == FTQ_IDX_WIDTH'(FTQ_ENTRIES - 1)) ? '0 : next_ftq_idx + 1'b1;
    ftq_q.push_back(block);
  endtask

  task automatic wait_idle();
    int unsigned guard;
    guard = 0;
    while ((ftq_q.size() > 0 || expect_q.size() > 0 || cmd_q.size() > 0 || halted || stop_due)
        && guard < 6000) begin
      @(posedge clk);
      guard++;
    end
    if (guard == 6000) error("pipeline did not drain");
    repeat (3) @(posedge clk);
  endtask

  // One block, waited for, with the walk count checked against the TLB model.
  task automatic fetch_one(clw_pc_t pc, clw_offset_t end_offset = 5'd15, bit taken_at_last = 1'b0);
    int unsigned walks_before;
    int unsigned walks_expected;
    walks_before   = walk_count;
    walks_expected = 32'(needs_walk(pc));
    if (end_offset == 5'd16 && pc[11:5] == 7'h7f) begin
      walks_expected += 32'(needs_walk({pc[XLEN-1:12] + 1'b1, 12'b0}));
    end
    send_block(pc, end_offset, taken_at_last);
    wait_idle();
    if (tlb_model_enabled && walk_count - walks_before != walks_expected) begin
      error($sformatf(
            "pc %h: %0d walks, model expects %0d", pc, walk_count - walks_before, walks_expected));
    end
  endtask

  task automatic start_case(string name);
    case_errors = 0;
    $display("case %s", name);
  endtask

  task automatic end_case(string name);
    if (case_errors == 0) $display("PASS %s", name);
    else $display("FAIL %s: %0d errors", name, case_errors);
  endtask

  task automatic clean_start(clw_priv_e priv, clw_satp_t satp);
    do_flush(FLUSH_SFENCE_VMA, priv, satp);
    do_flush(FLUSH_FENCE_I, priv, satp);
    tlb_model.delete();
  endtask

  // DIRECTED CASES
  task automatic case_flush_fill();
    int unsigned ars;
    clw_pc_t pc;
    start_case("icache_flush_during_fill");
    clean_start(PRIV_M, satp_of(SATP_MODE_BARE, 0));
    axi_delay_min = 30;
    axi_delay_max = 40;
    pc = 64'h0000_0000_0012_3440;
    ars = ar_count;
    send_block(pc, 5'd15);
    while (ar_count == ars) @(posedge clk);
    do_flush(FLUSH_EXCEPTION, PRIV_M, satp_of(SATP_MODE_BARE, 0));
    if (bursts.size() == 0) error("fill returned before the flush, case is void");
    axi_delay_min = 0;
    axi_delay_max = 8;
    for (int unsigned guard = 0; guard < 200 && bursts.size() != 0; guard++) @(posedge clk);
    if (bursts.size() != 0) error("fill still in flight after 200 cycles");
    repeat (10) @(posedge clk);
    ars = ar_count;
    fetch_one(pc);
    fetch_one(pc + 64'd32);
    if (ar_count != ars) error("line filled before the flush was not kept");
    end_case("icache_flush_during_fill");
  endtask

  task automatic case_fence_fill();
    int unsigned ars;
    clw_pc_t pc;
    start_case("icache_fence_i_during_fill");
    clean_start(PRIV_M, satp_of(SATP_MODE_BARE, 0));
    pc = 64'h0000_0000_0045_6780;
    axi_delay_min = 30;
    axi_delay_max = 40;
    ars = ar_count;
    send_block(pc, 5'd15);
    while (ar_count == ars) @(posedge clk);
    do_flush(FLUSH_FENCE_I, PRIV_M, satp_of(SATP_MODE_BARE, 0));
    axi_delay_min = 0;
    axi_delay_max = 0;
    ars = ar_count;
    fetch_one(pc);
    if (ar_count != ars + 1) error("fetch after fence.i did not refill the line");
    if (bursts.size() == 0) error("poisoned fill returned before the refetch, case is void");
    while (bursts.size() != 0) @(posedge clk);
    repeat (10) @(posedge clk);
    ars = ar_count;
    fetch_one(pc);
    fetch_one(pc + 64'd32);
    if (ar_count != ars) error("refilled line was not kept");
    axi_delay_max = 8;
    end_case("icache_fence_i_during_fill");
  endtask

  task automatic add_mapping(logic [3:0] mode, logic [ASID_WIDTH-1:0] asid, clw_pc_t va,
                             logic [1:0] level, logic [PPN_WIDTH-1:0] ppn, logic g, logic u,
                             logic x, logic a);
    mapping_t m;
    m.mode = mode;
    m.asid = asid;
    m.level = level;
    m.vpn = va[47:12];
    m.resp = '0;
    m.resp.ppn = ppn;
    m.resp.level = level;
    m.resp.g = g;
    m.resp.u = u;
    m.resp.x = x;
    m.resp.a = a;
    m.resp.r = 1'b1;
    mappings.push_back(m);
  endtask

  task automatic case_straddle();
    clw_satp_t satp;
    start_case("icache_next_halfword");
    clean_start(PRIV_M, satp_of(SATP_MODE_BARE, 0));
    fetch_one(64'h0000_0000_0001_001e, 5'd16);  // same line
    fetch_one(64'h0000_0000_0001_003e, 5'd16);  // top of a line
    fetch_one(64'h0000_0000_0001_0020, 5'd16);
    fetch_one(64'h0000_0000_0001_0ffe, 5'd16);  // end of a page
    fetch_one(64'h0000_0000_0001_105e, 5'd15);  // not taken, lower half
    fetch_one(64'h0000_0000_0001_107e, 5'd15);  // not taken, upper half
    fetch_one(64'h0000_0000_0001_109e, 5'd15, 1'b1);  // taken at 15, lower half
    fetch_one(64'h0000_0000_0001_1084, 5'd6);  // taken below 15, lower half
    fetch_one(64'h0000_0000_0001_10be, 5'd15, 1'b1);  // taken at 15, upper half

    satp = satp_of(SATP_MODE_SV39, 16'd3);
    tlb_model_enabled = 1'b1;
    clean_start(PRIV_U, satp);
    add_mapping(SATP_MODE_SV39, 3, 64'h0000_0000_4000_0000, 0, 44'h0_0000_1234, 0, 1, 1, 1);
    add_mapping(SATP_MODE_SV39, 3, 64'h0000_0000_4000_1000, 0, 44'h0_0000_8765, 0, 1, 1, 1);
    add_mapping(SATP_MODE_SV39, 3, 64'h0000_0000_4000_2000, 0, 44'h0_0000_2222, 0, 1, 1, 1);
    add_mapping(SATP_MODE_SV39, 3, 64'h0000_0000_4000_3000, 0, 44'h0_0000_3333, 0, 1, 0, 1);
    add_mapping(SATP_MODE_SV39, 3, 64'h0000_0000_4000_4000, 0, 44'h0_0000_4444, 0, 1, 1, 1);
    add_mapping(SATP_MODE_SV39, 3, 64'h0000_0000_4000_5000, 0, 44'h0_0000_5555, 0, 0, 1, 1);
    fetch_one(64'h0000_0000_4000_0010, 5'd15);
    // Second page misses in the ITLB.
    fetch_one(64'h0000_0000_4000_0ffe, 5'd16);
    // Both pages miss.
    fetch_one(64'h0000_0000_4000_2fe4, 5'd16);
    fetch_one(64'h0000_0000_4000_2fe0, 5'd16);
    // Second page not executable, then second page supervisor-only.
    fetch_one(64'h0000_0000_4000_3ffe, 5'd16);
    fetch_one(64'h0000_0000_4000_4ffe, 5'd16);
    tlb_model_enabled = 1'b0;
    mappings.delete();
    if (next_fields_checked < 8) error("too few next halfwords checked");
    end_case("icache_next_halfword");
  endtask

  // A physical page whose last halfword starts a 32-bit instruction, or
  // does not.
  function automatic logic [PPN_WIDTH-1:0] page_ending(logic wide);
    for (int unsigned k = 0; k < 256; k++) begin
      logic [PPN_WIDTH-1:0] ppn;
      ppn = PPN_WIDTH'(32'h0000_6000 + k);
      if ((mem_halfword({ppn[PA_WIDTH-13:0], 12'hffe}, mem_generation)[1:0] == 2'b11) == wide)
        return ppn;
    end
    error("no page ends as wanted");
    return '0;
  endfunction

  // A taken block that ends at 15 in the upper half of a line, followed by
  // a block on its target page. Returns the number of blocks delivered.
  task automatic taken_at_15_then_target(clw_pc_t pc, clw_pc_t target, output int unsigned count);
    int unsigned delivered_before;
    delivered_before = delivered;
    send_block(pc, 5'd15, 1'b1);
    send_block(target, 5'd15);
    wait_idle();
    count = delivered - delivered_before;
  endtask

  task automatic case_taken_at_15();
    clw_satp_t satp;
    int unsigned ars;
    int unsigned walks;
    int unsigned cmds;
    int unsigned stops;
    int unsigned count;
    int unsigned narrow;
    int unsigned wide;
    int unsigned absent;
    start_case("icache_taken_at_15");
    pd_ready_percent = 100;
    clean_start(PRIV_M, satp_of(SATP_MODE_BARE, 0));

    // Next line a hit: the halfword comes one cycle after the window.
    fetch_one(64'h0000_0000_0002_0000);
    fetch_one(64'h0000_0000_0002_0040);
    ars = ar_count;
    fetch_one(64'h0000_0000_0002_003e, 5'd15, 1'b1);
    if (!last_next_valid) error("next line a hit: no next halfword");
    if (last_latency > 2) begin
      error($sformatf("next line a hit: delivered %0d cycles after f0", last_latency));
    end
    fetch_one(64'h0000_0000_0002_0028, 5'd15, 1'b1);
    if (!last_next_valid) error("next line a hit: no next halfword");
    if (ar_count != ars) error("a next line that hits was read");

    // Next line a miss: no read and no wait, the halfword is left out.
    fetch_one(64'h0000_0000_0002_0100);
    ars = ar_count;
    fetch_one(64'h0000_0000_0002_013e, 5'd15, 1'b1);
    if (last_next_valid) error("next line a miss: next halfword delivered");
    if (last_latency > 2) begin
      error($sformatf("next line a miss: delivered %0d cycles after f0", last_latency));
    end
    if (ar_count != ars) error("a next line that misses was read for a taken block");

    // Next page without execute permission, under a 16-bit and a 32-bit
    // instruction at 15. Only the 32-bit one stops fetch, through decode.
    satp = satp_of(SATP_MODE_SV39, 16'd3);
    tlb_model_enabled = 1'b1;
    clean_start(PRIV_U, satp);
    add_mapping(SATP_MODE_SV39, 3, 64'h0000_0000_5000_0000, 0, page_ending(1'b0), 0, 1, 1, 1);
    add_mapping(SATP_MODE_SV39, 3, 64'h0000_0000_5000_1000, 0, 44'h0_0000_7001, 0, 1, 0, 1);
    add_mapping(SATP_MODE_SV39, 3, 64'h0000_0000_5000_2000, 0, page_ending(1'b1), 0, 1, 1, 1);
    add_mapping(SATP_MODE_SV39, 3, 64'h0000_0000_5000_3000, 0, 44'h0_0000_7003, 0, 1, 0, 1);
    add_mapping(SATP_MODE_SV39, 3, 64'h0000_0000_5000_8000, 0, 44'h0_0000_7008, 0, 1, 1, 1);
    fetch_one(64'h0000_0000_5000_8000);
    fetch_one(64'h0000_0000_5000_0fe0);
    fetch_one(64'h0000_0000_5000_2fe0);

    // With the next page missing in the ITLB the extra access starts a walk
    // but does not wait for it.
    absent = cover_next_absent;
    cmds = cmds_done;
    taken_at_15_then_target(64'h0000_0000_5000_2ffe, 64'h0000_0000_5000_8020, count);
    if (cover_next_absent != absent + 1) error("next page an ITLB miss: next halfword delivered");
    if (count != 2 || cmds_done != cmds) error("next page an ITLB miss: fetch halted");

    // The walks of the two pages without execute permission fill the ITLB.
    fetch_one(64'h0000_0000_5000_1000);
    fetch_one(64'h0000_0000_5000_3000);

    narrow = cover_next_fault_narrow;
    cmds = cmds_done;
    stops = stop_count;
    walks = walk_count;
    taken_at_15_then_target(64'h0000_0000_5000_0ffe, 64'h0000_0000_5000_8040, count);
    if (cover_next_fault_narrow != narrow + 1) error("16-bit at 15: no fault on the next page");
    if (count != 2) error($sformatf("16-bit at 15: %0d blocks delivered, want 2", count));
    if (cmds_done != cmds || stop_count != stops) error("16-bit at 15: fetch halted");
    if (walk_count != walks) error("16-bit at 15: a page in the ITLB was walked");

    wide = cover_next_fault_wide;
    cmds = cmds_done;
    stops = stop_count;
    taken_at_15_then_target(64'h0000_0000_5000_2ffe, 64'h0000_0000_5000_8060, count);
    if (cover_next_fault_wide != wide + 1) error("32-bit at 15: no fault on the next page");
    if (stop_count != stops + 1 || cmds_done != cmds + 1) begin
      error("32-bit at 15: fetch not stopped by decode");
    end

    tlb_model_enabled = 1'b0;
    mappings.delete();
    pd_ready_percent = 85;
    end_case("icache_taken_at_15");
  endtask

  // RESTART AT 15
  // A block that ends at 15 in the upper half of a line, not taken, sent as
  // the first block after a mispredict.
  task automatic mispredict();
    cmd_t cmd;
    cmd.kind = CMD_MISPREDICT;
    cmd.flush = '0;
    cmd.priv = csr_priv;
    cmd.satp = csr_satp;
    run_cmd(cmd);
  endtask

  task automatic case_restart_at_15();
    clw_satp_t satp;
    int unsigned ars;
    int unsigned walks;
    int unsigned count;
    int unsigned absent;
    int unsigned served;
    start_case("icache_restart_at_15");
    pd_ready_percent = 100;
    clean_start(PRIV_M, satp_of(SATP_MODE_BARE, 0));

    // Next line a hit: the halfword comes one cycle after the window. The
    // same block later in a run of blocks takes no extra access.
    fetch_one(64'h0000_0000_0003_0000);
    fetch_one(64'h0000_0000_0003_0040);
    ars = ar_count;
    mispredict();
    fetch_one(64'h0000_0000_0003_003e);
    if (!last_next_valid) error("next line a hit: no next halfword");
    if (last_latency > 2) begin
      error($sformatf("next line a hit: delivered %0d cycles after f0", last_latency));
    end
    fetch_one(64'h0000_0000_0003_003e);
    if (last_next_valid) error("second block after a restart: next halfword delivered");
    if (ar_count != ars) error("a next line that hits was read");

    // Next line a miss: no read and no wait, the halfword is left out.
    fetch_one(64'h0000_0000_0003_0100);
    ars = ar_count;
    mispredict();
    fetch_one(64'h0000_0000_0003_013e);
    if (last_next_valid) error("next line a miss: next halfword delivered");
    if (last_latency > 2) begin
      error($sformatf("next line a miss: delivered %0d cycles after f0", last_latency));
    end
    if (ar_count != ars) error("a next line that misses was read for a restart block");

    // Next line complete in a fill buffer, its write held by the mispredicts
    // sent while the read was in flight.
    fetch_one(64'h0000_0000_0003_0200);
    axi_delay_min = 10;
    axi_delay_max = 20;
    ars = ar_count;
    send_block(64'h0000_0000_0003_0240, 5'd15);
    while (ar_count == ars) @(posedge clk);
    while (!(|u_icache.fb_done[3:0])) mispredict();
    mispredict();
    axi_delay_min = 0;
    axi_delay_max = 8;
    served = cover_extra_buffer;
    ars = ar_count;
    fetch_one(64'h0000_0000_0003_023e);
    if (cover_extra_buffer != served + 1) error("next line in a buffer: buffer not used");
    if (!last_next_valid) error("next line in a buffer: no next halfword");
    if (ar_count != ars) error("next line in a buffer: line read again");

    // Next page in the ITLB, and next page missing from it. The walk that
    // the extra access starts is the one the next block needs.
    satp = satp_of(SATP_MODE_SV39, 16'd3);
    tlb_model_enabled = 1'b1;
    clean_start(PRIV_U, satp);
    add_mapping(SATP_MODE_SV39, 3, 64'h0000_0000_6000_0000, 0, page_ending(1'b1), 0, 1, 1, 1);
    add_mapping(SATP_MODE_SV39, 3, 64'h0000_0000_6000_1000, 0, 44'h0_0000_7011, 0, 1, 1, 1);
    add_mapping(SATP_MODE_SV39, 3, 64'h0000_0000_6000_2000, 0, page_ending(1'b1), 0, 1, 1, 1);
    add_mapping(SATP_MODE_SV39, 3, 64'h0000_0000_6000_3000, 0, 44'h0_0000_7013, 0, 1, 1, 1);
    fetch_one(64'h0000_0000_6000_1000);
    fetch_one(64'h0000_0000_6000_0fe0);
    fetch_one(64'h0000_0000_6000_2fe0);
    ars = ar_count;
    mispredict();
    fetch_one(64'h0000_0000_6000_0ffe);
    if (!last_next_valid) error("next page a hit: no next halfword");
    if (ar_count != ars) error("next page a hit: line read");

    absent = cover_next_absent;
    walks = walk_count;
    count = delivered;
    mispredict();
    send_block(64'h0000_0000_6000_2ffe, 5'd15);
    send_block(64'h0000_0000_6000_3000, 5'd15);
    wait_idle();
    if (cover_next_absent != absent + 1) error("next page an ITLB miss: next halfword delivered");
    if (delivered != count + 2) error("next page an ITLB miss: fetch halted");
    if (walk_count != walks + 1) begin
      error($sformatf("next page an ITLB miss: %0d walks, want 1", walk_count - walks));
    end

    tlb_model_enabled = 1'b0;
    mappings.delete();
    pd_ready_percent = 85;
    end_case("icache_restart_at_15");
  endtask

  task automatic case_ranges();
    start_case("itlb_canonical_and_range");
    tlb_model_enabled = 1'b1;
    clean_start(PRIV_M, satp_of(SATP_MODE_SV39, 1));
    fetch_one(64'h0001_0000_0000_0000);
    fetch_one(64'h8000_0000_0000_1000);
    fetch_one(64'h0000_ffff_ffff_ffe0);
    do_flush(FLUSH_SATP, PRIV_S, satp_of(SATP_MODE_BARE, 1));
    fetch_one(64'h0001_0000_0000_0000);
    fetch_one(64'h0000_8000_0000_0040);
    do_flush(FLUSH_SATP, PRIV_U, satp_of(SATP_MODE_SV39, 1));
    fetch_one(64'h0000_0080_0000_0000);
    fetch_one(64'h0000_0040_0000_0000);
    fetch_one(64'hffff_ffc0_0000_0000);
    fetch_one(64'h8000_0000_0000_0000);
    fetch_one(64'hffff_ff80_0000_1000);
    do_flush(FLUSH_SATP, PRIV_U, satp_of(SATP_MODE_SV48, 2));
    fetch_one(64'h0000_8000_0000_0000);
    fetch_one(64'h0001_0000_0000_0000);
    fetch_one(64'hffff_8000_0000_0000);
    fetch_one(64'h0000_0080_0000_0000);
    fetch_one(64'hfffe_8000_0000_0000);
    tlb_model_enabled = 1'b0;
    end_case("itlb_canonical_and_range");
  endtask

  task automatic case_page_sizes();
    clw_satp_t satp;
    start_case("itlb_page_sizes");
    tlb_model_enabled = 1'b1;
    satp = satp_of(SATP_MODE_SV39, 5);
    clean_start(PRIV_S, satp);
    add_mapping(SATP_MODE_SV39, 5, 64'h0000_0000_1000_0000, 0, 44'h0_0000_0abc, 0, 0, 1, 1);
    add_mapping(SATP_MODE_SV39, 5, 64'h0000_0000_2000_0000, 1, 44'h0_0000_3200, 0, 0, 1, 1);
    add_mapping(SATP_MODE_SV39, 5, 64'h0000_0000_8000_0000, 2, 44'h0_0004_0000, 0, 0, 1, 1);
    fetch_one(64'h0000_0000_1000_0100);
    fetch_one(64'h0000_0000_1000_0f00);
    fetch_one(64'h0000_0000_2000_0000);
    fetch_one(64'h0000_0000_201f_f7c0);
    fetch_one(64'h0000_0000_2012_3440);
    fetch_one(64'h0000_0000_8000_0020);
    fetch_one(64'h0000_0000_bfff_ffe0);
    fetch_one(64'h0000_0000_9234_5670);

    satp = satp_of(SATP_MODE_SV48, 6);
    do_flush(FLUSH_SATP, PRIV_S, satp);
    add_mapping(SATP_MODE_SV48, 6, 64'h0000_0000_1000_0000, 0, 44'h0_0000_0def, 0, 0, 1, 1);
    add_mapping(SATP_MODE_SV48, 6, 64'h0000_0000_2000_0000, 1, 44'h0_0000_5400, 0, 0, 1, 1);
    add_mapping(SATP_MODE_SV48, 6, 64'h0000_0000_8000_0000, 2, 44'h0_0008_0000, 0, 0, 1, 1);
    add_mapping(SATP_MODE_SV48, 6, 64'h0000_0100_0000_0000, 3, 44'h0_0800_0000, 0, 0, 1, 1);
    add_mapping(SATP_MODE_SV48, 6, 64'h0000_0200_0000_0000, 3, 44'h1_0000_0000, 0, 0, 1, 1);
    fetch_one(64'h0000_0000_1000_0100);
    fetch_one(64'h0000_0000_2010_0040);
    fetch_one(64'h0000_0000_2000_0fe0);
    fetch_one(64'h0000_0000_a345_6780);
    fetch_one(64'h0000_0100_0000_0000);
    fetch_one(64'h0000_017f_ffff_ffe0);
    fetch_one(64'h0000_0123_4567_89a0);
    fetch_one(64'h0000_0200_0000_0000);  // PPN above the physical range
    tlb_model_enabled = 1'b0;
    mappings.delete();
    end_case("itlb_page_sizes");
  endtask

  task automatic case_asid();
    start_case("itlb_asid_and_global");
    tlb_model_enabled = 1'b1;
    clean_start(PRIV_U, satp_of(SATP_MODE_SV39, 1));
    add_mapping(SATP_MODE_SV39, 1, 64'h0000_0000_0100_0000, 0, 44'h0_0000_0111, 0, 1, 1, 1);
    add_mapping(SATP_MODE_SV39, 2, 64'h0000_0000_0100_0000, 0, 44'h0_0000_0222, 0, 1, 1, 1);
    add_mapping(SATP_MODE_SV39, 1, 64'h0000_0000_0200_0000, 0, 44'h0_0000_0333, 1, 1, 1, 1);
    fetch_one(64'h0000_0000_0100_0000);
    fetch_one(64'h0000_0000_0200_0000);
    do_flush(FLUSH_SATP, PRIV_U, satp_of(SATP_MODE_SV39, 2));
    fetch_one(64'h0000_0000_0100_0040);
    fetch_one(64'h0000_0000_0200_0040);
    do_flush(FLUSH_SATP, PRIV_U, satp_of(SATP_MODE_SV39, 1));
    fetch_one(64'h0000_0000_0100_0080);
    fetch_one(64'h0000_0000_0200_0080);
    // Privilege change: the same entries fault in S-mode.
    do_flush(FLUSH_PRIV, PRIV_S, satp_of(SATP_MODE_SV39, 1));
    fetch_one(64'h0000_0000_0100_00c0);
    do_flush(FLUSH_PRIV, PRIV_U, satp_of(SATP_MODE_SV39, 1));
    fetch_one(64'h0000_0000_0100_00c0);
    tlb_model_enabled = 1'b0;
    mappings.delete();
    end_case("itlb_asid_and_global");
  endtask

  // Pages of the default tables that fetch can use in U-mode.
  function automatic clw_pc_t user_page(logic [ASID_WIDTH-1:0] asid, logic want_global,
                                        int unsigned seed);
    for (int unsigned i = 0; i < 100000; i++) begin
      clw_pc_t va;
      clw_ptw_resp_t resp;
      xlate_t result;
      va = {26'b0, 26'(mix(64'(seed * 100000 + i))), 12'b0};
      resp = default_walk(SATP_MODE_SV39, asid, va[47:12], pt_version);
      result = apply_leaf(va, PRIV_U, resp);
      if (!result.exc_valid && resp.g == want_global && resp.level == 0) return va;
    end
    return '0;
  endfunction

  task automatic case_sfence();
    clw_pc_t page_a;
    clw_pc_t page_b;
    clw_pc_t page_g;
    clw_pc_t page_c;
    start_case("itlb_sfence_vma");
    tlb_model_enabled = 1'b1;
    pt_version = 0;
    clean_start(PRIV_U, satp_of(SATP_MODE_SV39, 1));
    page_a = user_page(1, 0, 1);
    page_b = user_page(1, 0, 2);
    page_g = user_page(1, 1, 3);
    page_c = user_page(2, 0, 4);

    repeat (4) begin
      do_flush(FLUSH_SATP, PRIV_U, satp_of(SATP_MODE_SV39, 2));
      fetch_one(page_c);
      do_flush(FLUSH_SATP, PRIV_U, satp_of(SATP_MODE_SV39, 1));
      fetch_one(page_a);
      fetch_one(page_b);
      fetch_one(page_g);
      pt_version++;
      case (tlb_model.size() % 4)
        0: do_flush(FLUSH_SFENCE_VMA, PRIV_U, csr_satp, 1'b1, page_a, 1'b1, 16'd1);
        1: do_flush(FLUSH_SFENCE_VMA, PRIV_U, csr_satp, 1'b0, '0, 1'b1, 16'd1);
        2: do_flush(FLUSH_SFENCE_VMA, PRIV_U, csr_satp, 1'b1, page_g, 1'b0, '0);
        default: do_flush(FLUSH_SFENCE_VMA, PRIV_U, csr_satp, 1'b1, page_b, 1'b1, 16'd2);
      endcase
      fetch_one(page_a + 64'h40);
      fetch_one(page_b + 64'h40);
      fetch_one(page_g + 64'h40);
      do_flush(FLUSH_SFENCE_VMA, PRIV_U, csr_satp, 1'b0, '0, 1'b1, 16'd1);
      fetch_one(page_a + 64'h80);
      fetch_one(page_b + 64'h80);
      fetch_one(page_g + 64'h80);
      do_flush(FLUSH_SATP, PRIV_U, satp_of(SATP_MODE_SV39, 2));
      fetch_one(page_c + 64'h80);
      do_flush(FLUSH_SFENCE_VMA, PRIV_U, csr_satp);
      fetch_one(page_c + 64'hc0);
      do_flush(FLUSH_SATP, PRIV_U, satp_of(SATP_MODE_SV39, 1));
    end
    tlb_model_enabled = 1'b0;
    end_case("itlb_sfence_vma");
  endtask

  task automatic case_late_response();
    clw_pc_t page;
    int unsigned walks;
    start_case("itlb_response_after_flush");
    tlb_model_enabled = 1'b1;
    clean_start(PRIV_U, satp_of(SATP_MODE_SV39, 1));
    for (int unsigned kind = 0; kind < 4; kind++) begin
      page = user_page(1, 0, 10 + kind);
      ptw_delay_min = 30;
      ptw_delay_max = 40;
      walks = walk_count;
      send_block(page, 5'd15);
      for (int unsigned guard = 0; guard < 200 && walk_count == walks; guard++) @(posedge clk);
      if (walk_count == walks) error($sformatf("no walk for page %h", page));
      case (kind)
        0: do_flush(FLUSH_EXCEPTION, PRIV_U, csr_satp);
        1: do_flush(FLUSH_SFENCE_VMA, PRIV_U, csr_satp, 1'b1, page + 64'h1000, 1'b0, '0);
        2: do_flush(FLUSH_SFENCE_VMA, PRIV_U, csr_satp);
        default: do_flush(FLUSH_SATP, PRIV_U, csr_satp);
      endcase
      if (!walk_busy) error("walk answered before the flush, case is void");
      while (walk_busy || walk_seen) @(posedge clk);
      ptw_delay_min = 0;
      ptw_delay_max = 8;
      repeat (4) @(posedge clk);
      fetch_one(page + 64'h20);
    end
    tlb_model_enabled = 1'b0;
    end_case("itlb_response_after_flush");
  endtask

  // One block a cycle on hits, delivered in the cycle after f0.
  task automatic case_throughput();
    int unsigned first_cycle;
    int unsigned start_count;
    int unsigned blocks;
    int unsigned cycles;
    start_case("icache_hit_throughput");
    clean_start(PRIV_M, satp_of(SATP_MODE_BARE, 0));
    for (int unsigned l = 0; l < 32; l++) fetch_one(64'h0000_0000_0020_0000 + 64'(l * 64));
    pd_ready_percent = 100;
    blocks = 400;
    start_count = delivered;
    for (int unsigned b = 0; b < blocks; b++) begin
      clw_pc_t pc;
      pc = 64'h0000_0000_0020_0000 +
          64'($urandom_range(31) * 64 + $urandom_range(1) * 32 + $urandom_range(15) * 2);
      send_block(pc, (pc[5] || $urandom_range(3) != 0) ? 5'd15 : 5'd16);
    end
    while (!(ftq_fetch_valid && fetch_ftq_ready)) @(posedge clk);
    first_cycle = cycle;
    while (delivered - start_count < blocks) @(posedge clk);
    cycles = cycle - first_cycle;
    $display("icache_hit_throughput: %0d blocks in %0d cycles", blocks, cycles);
    if (cycles > blocks + 2) error($sformatf("%0d hit blocks took %0d cycles", blocks, cycles));
    wait_idle();
    pd_ready_percent = 85;
    end_case("icache_hit_throughput");
  endtask

  // A miss, then a second block on the same line after a swept gap, so that
  // the second block is in f1 in the cycle the fill buffer holds the whole
  // line and is written. Half of the second blocks also take the next
  // halfword from the buffer.
  task automatic case_buffer_serve();
    int unsigned served;
    int unsigned served_next;
    int unsigned line;
    start_case("icache_fill_buffer_serve");
    clean_start(PRIV_M, satp_of(SATP_MODE_BARE, 0));
    pd_ready_percent = 100;
    axi_eager = 1'b1;
    served = cover_fb_serve;
    served_next = cover_fb_serve_next;
    line = 0;
    for (int unsigned delay = 0; delay < 4; delay++) begin
      axi_delay_min = delay;
      axi_delay_max = delay;
      for (int unsigned gap = 0; gap < 16; gap++) begin
        for (int unsigned kind = 0; kind < 2; kind++) begin
          clw_pc_t base;
          base = 64'h0000_0000_0030_0000 + 64'(line * 64);
          line++;
          send_block(base + 64'h20 + 64'(2 * $urandom_range(15)), 5'd15);
          repeat (gap) @(posedge clk);
          if (kind == 0) send_block(base + 64'(2 * $urandom_range(15)), 5'd16);
          else send_block(base + 64'h20 + 64'(2 * $urandom_range(15)), 5'd15);
          wait_idle();
        end
      end
    end
    axi_delay_min = 0;
    axi_delay_max = 8;
    axi_eager = 1'b0;
    pd_ready_percent = 85;
    $display(
        "icache_fill_buffer_serve: %0d blocks served in f1 from a finished buffer, %0d with %s",
        cover_fb_serve - served, cover_fb_serve_next - served_next, "the next halfword");
    if (cover_fb_serve - served < 4 || cover_fb_serve_next == served_next) begin
      error("too few blocks served from a finished fill buffer in f1");
    end
    end_case("icache_fill_buffer_serve");
  endtask

  // ITLB REPLACEMENT AND FAULT RECORD
  // After a reset, 48 pages fill every entry. The 49th walk must replace one
  // of them and be kept, so a second fetch on that page takes no walk.
  task automatic case_itlb_replacement();
    clw_pc_t pages[$];
    int unsigned walks;
    start_case("itlb_replacement_after_reset");
    reset_pulse();
    tlb_model_enabled = 1'b1;
    clean_start(PRIV_U, satp_of(SATP_MODE_SV39, 4));
    for (int unsigned p = 0; p < 49; p++) pages.push_back(user_page(4, 0, 100 + p));
    for (int unsigned p = 0; p < 48; p++) fetch_one(pages[p]);
    if (walk_count == 0) error("no walk after reset");
    walks = walk_count;
    send_block(pages[48], 5'd15);
    wait_idle();
    if (walk_count != walks + 1) error("49th page did not take one walk");
    walks = walk_count;
    send_block(pages[48] + 64'h40, 5'd15);
    wait_idle();
    if (walk_count != walks) error("page filled by the 49th walk was not kept");
    tlb_model_enabled = 1'b0;
    tlb_model.delete();
    end_case("itlb_replacement_after_reset");
  endtask

  // A mispredict in the cycle a faulting walk answers drops the fault, so a
  // later fetch of that page walks again.
  task automatic case_itlb_fault_record();
    clw_pc_t page;
    cmd_t cmd;
    int unsigned walks;
    start_case("itlb_fault_dropped_by_redirect");
    tlb_model_enabled = 1'b1;
    clean_start(PRIV_U, satp_of(SATP_MODE_SV39, 5));
    page = 64'h0000_0000_7000_0000;
    add_mapping(SATP_MODE_SV39, 5, page, 0, 44'h0_0000_7777, 0, 1, 0, 1);
    mappings[mappings.size()-1].resp.page_fault = 1'b1;
    ptw_delay_min = 20;
    ptw_delay_max = 20;
    walks = walk_count;
    send_block(page, 5'd15);
    do @(negedge clk); while (!(walk_busy && walk_timer == 0));
    cmd.kind = CMD_MISPREDICT;
    cmd.flush = '0;
    cmd.priv = csr_priv;
    cmd.satp = csr_satp;
    cmd_q.push_back(cmd);
    @(posedge clk);
    #1;
    if (!(ptw_resp_valid && rec_ifu_kill)) error("mispredict missed the walk response, case is void");
    while (cmd_busy || cmd_q.size() > 0) @(posedge clk);
    repeat (4) @(posedge clk);
    ptw_delay_min = 0;
    ptw_delay_max = 8;
    fetch_one(page + 64'h20);
    if (walk_count != walks + 2) error("fault answered under a mispredict was kept");
    tlb_model_enabled = 1'b0;
    mappings.delete();
    end_case("itlb_fault_dropped_by_redirect");
  endtask

  // PREFETCH CASES
  // Blocks on distinct lines of a fresh region, all sent before fetch is let go.
  task automatic send_lines(clw_pc_t base, int unsigned lines);
    for (int unsigned l = 0; l < lines; l++) begin
      send_block(base + 64'(l * 64) + 64'(2 * $urandom_range(15)), 5'd15);
    end
  endtask

  task automatic wait_reads();
    for (int unsigned guard = 0; guard < 400 && bursts.size() != 0; guard++) @(posedge clk);
    if (bursts.size() != 0) error("reads still in flight after 400 cycles");
    repeat (4) @(posedge clk);
  endtask

  task automatic wait_prefetch_reads(int unsigned count);
    int unsigned guard;
    guard = 0;
    while (prefetch_ar_count < count && guard < 400) begin
      @(posedge clk);
      guard++;
    end
    if (prefetch_ar_count < count) error("expected prefetch read was not issued");
  endtask

  task automatic prefetch_start(string name);
    start_case(name);
    clean_start(PRIV_M, satp_of(SATP_MODE_BARE, 0));
    prefetch_on = 1'b1;
    axi_delay_min = 0;
    axi_delay_max = 8;
  endtask

  task automatic prefetch_end(string name);
    hold_fetch = 1'b0;
    wait_idle();
    axi_delay_min = 0;
    axi_delay_max = 8;
    prefetch_error_addr = '1;
    prefetch_on = 1'b0;
    end_case(name);
  endtask

  // Lines read ahead while fetch waits are delivered from the prefetch
  // buffers, moved into the cache, and never read twice.
  task automatic case_prefetch_hit();
    int unsigned demand;
    int unsigned prefetched;
    int unsigned hits;
    clw_pc_t base;
    prefetch_start("icache_prefetch_hit");
    base = 64'h0000_0000_0050_0000;
    demand = demand_ar_count;
    prefetched = prefetch_ar_count;
    hits = prefetch_hits;
    hold_fetch = 1'b1;
    send_lines(base, 6);
    wait_prefetch_reads(prefetched + 2);
    wait_reads();
    if (prefetch_ar_count - prefetched != 2) begin
      error($sformatf("%0d prefetch reads with both buffers full, want 2",
                      prefetch_ar_count - prefetched));
    end
    hold_fetch = 1'b0;
    wait_idle();
    if (demand_ar_count - demand + prefetch_ar_count - prefetched != 6) begin
      error($sformatf("6 lines took %0d demand and %0d prefetch reads", demand_ar_count - demand,
                      prefetch_ar_count - prefetched));
    end
    if (prefetch_hits - hits != prefetch_ar_count - prefetched) begin
      error($sformatf("%0d prefetch hits for %0d prefetched lines", prefetch_hits - hits,
                      prefetch_ar_count - prefetched));
    end
    demand = demand_ar_count;
    prefetched = prefetch_ar_count;
    send_lines(base, 6);
    wait_idle();
    if (demand_ar_count != demand || prefetch_ar_count != prefetched) begin
      error("lines taken from prefetch buffers were not moved into the cache");
    end
    prefetch_end("icache_prefetch_hit");
  endtask

  // A demand miss on a line whose prefetch is in flight waits for that read.
  task automatic case_prefetch_join();
    int unsigned demand;
    int unsigned hits;
    prefetch_start("icache_prefetch_join");
    axi_delay_min = 40;
    axi_delay_max = 50;
    demand = demand_ar_count;
    hits = prefetch_hits;
    for (int unsigned l = 0; l < 4; l++) begin
      hold_fetch = 1'b1;
      send_lines(64'h0000_0000_0051_0000 + 64'(l * 256), 1);
      wait_prefetch_reads(prefetch_ar_count + 1);
      repeat (l * 8) @(posedge clk);
      if (bursts.size() == 0) error("prefetch returned before the demand access, case is void");
      hold_fetch = 1'b0;
      wait_idle();
    end
    if (demand_ar_count != demand) error("demand read issued for a line being prefetched");
    if (prefetch_hits - hits != 4) error($sformatf("%0d prefetch hits, want 4", prefetch_hits - hits));
    prefetch_end("icache_prefetch_join");
  endtask

  // Prefetch reads that fail are never reported. The demand access reads the
  // line again, once after the failed read completed and once while it was
  // still in flight.
  task automatic case_prefetch_error();
    int unsigned demand;
    int unsigned faults;
    clw_pc_t pc;
    prefetch_start("icache_prefetch_error");
    faults = faults_delivered;
    for (int unsigned variant = 0; variant < 2; variant++) begin
      pc = 64'h0000_0000_0052_0000 + 64'(variant * 64);
      prefetch_error_addr = pc[47:0];
      axi_delay_min = variant == 0 ? 0 : 40;
      axi_delay_max = variant == 0 ? 4 : 50;
      demand = demand_ar_count;
      hold_fetch = 1'b1;
      send_block(pc, 5'd15);
      wait_prefetch_reads(prefetch_ar_count + 1);
      if (variant == 0) wait_reads();
      hold_fetch = 1'b0;
      wait_idle();
      if (demand_ar_count != demand + 1) error("line with a failed prefetch was not read again");
      if (faults_delivered != faults) error("a failed prefetch read was reported");
    end
    prefetch_end("icache_prefetch_error");
  endtask

  // Design review row 14: a completed prefetch buffer survives no fence.i.
  task automatic case_prefetch_fence_done();
    int unsigned demand;
    int unsigned hits;
    clw_pc_t base;
    prefetch_start("icache_prefetch_fence_done");
    base = 64'h0000_0000_0053_0000;
    hold_fetch = 1'b1;
    send_lines(base, 2);
    wait_prefetch_reads(prefetch_ar_count + 2);
    wait_reads();
    do_flush(FLUSH_FENCE_I, PRIV_M, satp_of(SATP_MODE_BARE, 0));
    demand = demand_ar_count;
    hits = prefetch_hits;
    prefetch_on = 1'b0;
    hold_fetch = 1'b0;
    send_lines(base, 2);
    wait_idle();
    if (demand_ar_count - demand != 2) error("line prefetched before fence.i was not read again");
    if (prefetch_hits != hits) error("prefetch buffer used after fence.i");
    prefetch_end("icache_prefetch_fence_done");
  endtask

  // Design review row 10: fence.i with both prefetch reads outstanding. New
  // prefetches must wait for the old last beats before their IDs are reused.
  task automatic case_prefetch_fence_flight();
    int unsigned prefetched;
    time fence_time;
    clw_pc_t base;
    prefetch_start("icache_prefetch_fence_flight");
    base = 64'h0000_0000_0054_0000;
    axi_delay_min = 60;
    axi_delay_max = 80;
    hold_fetch = 1'b1;
    send_lines(base, 2);
    wait_prefetch_reads(prefetch_ar_count + 2);
    do_flush(FLUSH_FENCE_I, PRIV_M, satp_of(SATP_MODE_BARE, 0));
    fence_time = $time;
    if (bursts.size() != 2) error("prefetch reads returned before the fence.i, case is void");
    axi_delay_min = 0;
    axi_delay_max = 4;
    prefetched = prefetch_ar_count;
    send_lines(base, 2);
    send_lines(base + 64'h100, 2);
    // The model fails any AR whose ID still has beats due.
    wait_prefetch_reads(prefetched + 2);
    if (last_beat_time[4] < fence_time || last_beat_time[5] < fence_time) begin
      error("poisoned reads did not complete");
    end
    hold_fetch = 1'b0;
    wait_idle();
    prefetch_end("icache_prefetch_fence_flight");
  endtask

  // A flush, or two, while a prefetch read is in flight. The read completes
  // into its buffer and serves the line afterwards.
  task automatic case_prefetch_flush();
    int unsigned demand;
    int unsigned hits;
    clw_pc_t pc;
    prefetch_start("icache_prefetch_flush");
    for (int unsigned flushes = 1; flushes <= 2; flushes++) begin
      pc = 64'h0000_0000_0055_0000 + 64'(flushes * 64);
      axi_delay_min = 40;
      axi_delay_max = 50;
      hold_fetch = 1'b1;
      send_block(pc, 5'd15);
      wait_prefetch_reads(prefetch_ar_count + 1);
      repeat (flushes) do_flush(FLUSH_EXCEPTION, PRIV_M, satp_of(SATP_MODE_BARE, 0));
      if (bursts.size() == 0) error("prefetch returned before the flush, case is void");
      wait_reads();
      demand = demand_ar_count;
      hits = prefetch_hits;
      axi_delay_min = 0;
      axi_delay_max = 8;
      hold_fetch = 1'b0;
      send_block(pc, 5'd15);
      wait_idle();
      if (demand_ar_count != demand) error("line prefetched before the flush was read again");
      if (prefetch_hits != hits + 1) error("line prefetched before the flush was not used");
    end
    prefetch_end("icache_prefetch_flush");
  endtask

  // The probe never walks and never faults. Pages missing from the ITLB and
  // pages without execute permission get no prefetch.
  task automatic case_prefetch_probe();
    clw_satp_t satp;
    int unsigned walks;
    int unsigned prefetched;
    start_case("icache_prefetch_probe");
    tlb_model_enabled = 1'b1;
    satp = satp_of(SATP_MODE_SV39, 16'd7);
    clean_start(PRIV_U, satp);
    prefetch_on = 1'b1;
    add_mapping(SATP_MODE_SV39, 7, 64'h0000_0000_6000_0000, 0, 44'h0_0000_6100, 0, 1, 1, 1);
    add_mapping(SATP_MODE_SV39, 7, 64'h0000_0000_6000_1000, 0, 44'h0_0000_6101, 0, 1, 0, 1);
    walks = walk_count;
    prefetched = prefetch_ar_count;
    hold_fetch = 1'b1;
    send_lines(64'h0000_0000_6000_0000, 2);
    send_lines(64'h0000_0000_6000_1000, 2);
    repeat (100) @(posedge clk);
    if (walk_count != walks) error("prefetch probe started a walk");
    if (prefetch_ar_count != prefetched) error("prefetch read without a translation");
    hold_fetch = 1'b0;
    wait_idle();
    if (walk_count - walks != 2) error($sformatf("%0d walks, want 2", walk_count - walks));
    // Both pages are in the ITLB now, the second without execute permission.
    prefetched = prefetch_ar_count;
    walks = walk_count;
    hold_fetch = 1'b1;
    send_lines(64'h0000_0000_6000_0100, 2);
    wait_prefetch_reads(prefetched + 2);
    hold_fetch = 1'b0;
    wait_idle();
    hold_fetch = 1'b1;
    send_lines(64'h0000_0000_6000_1100, 2);
    repeat (60) @(posedge clk);
    if (prefetch_ar_count != prefetched + 2) error("prefetch read for a page that faults");
    hold_fetch = 1'b0;
    wait_idle();
    if (walk_count != walks) error("walk for a page already in the ITLB");
    tlb_model_enabled = 1'b0;
    mappings.delete();
    prefetch_on = 1'b0;
    end_case("icache_prefetch_probe");
  endtask

  // RANDOM TRAFFIC
  clw_pc_t pool[$];

  function automatic void build_pool(clw_priv_e priv, clw_satp_t satp, int unsigned pages);
    pool.delete();
    for (int unsigned p = 0; p < pages; p++) begin
      clw_pc_t page;
      for (int unsigned tries = 0; tries < 1000; tries++) begin
        xlate_t result;
        page = {$urandom(), $urandom()};
        if (!translating(priv, satp)) begin
          page = {16'b0, page[47:12], 12'b0};
          if (p < pages / 2) page[47:28] = '0;
        end else if (satp.mode == SATP_MODE_SV39) begin
          page = {{26{page[38]}}, page[37:12], 12'b0};
        end else begin
          page = {{17{page[47]}}, page[46:12], 12'b0};
        end
        result = apply_leaf(page, priv, walk(satp.mode, satp.asid, page[47:12]));
        if (!translating(priv, satp) || !result.exc_valid || $urandom_range(15) == 0) break;
      end
      for (int unsigned l = 0; l < 12; l++)
      pool.push_back(page + clw_pc_t'($urandom_range(63) * 64));
    end
  endfunction

  task automatic random_block();
    clw_pc_t pc;
    int unsigned start;
    int unsigned stop;
    pc = pool[$urandom_range(pool.size()-1)];
    if ($urandom_range(31) == 0) pc[11:6] = 6'h3f;
    if ($urandom_range(63) == 0) pc = {$urandom(), $urandom()};
    start = $urandom_range(15);
    stop  = $urandom_range(15, start);
    if ($urandom_range(5) == 0) stop = 16;
    pc[5:0] = {pc[5] ^ 1'($urandom_range(1)), 4'(start), 1'b0};
    send_block(pc, 5'(stop), stop == 15 && $urandom_range(3) == 0);
  endtask

  task automatic random_event();
    int unsigned pick;
    cmd_t cmd;
    pick = $urandom_range(99);
    cmd.kind = CMD_FLUSH;
    cmd.flush = '0;
    cmd.priv = csr_priv;
    cmd.satp = csr_satp;
    if (pick < 35) begin
      cmd.kind = CMD_MISPREDICT;
    end else if (pick < 55) begin
      cmd.kind = CMD_EARLY;
    end else if (pick < 65) begin
      cmd.flush.kind = FLUSH_FENCE_I;
    end else if (pick < 75) begin
      cmd.flush.kind = FLUSH_SFENCE_VMA;
      cmd.flush.vaddr_valid = 1'($urandom_range(1));
      cmd.flush.vaddr = pool[$urandom_range(pool.size()-1)];
      cmd.flush.asid_valid = 1'($urandom_range(1));
      cmd.flush.asid = 16'($urandom_range(3));
    end else if (pick < 85) begin
      cmd.flush.kind = FLUSH_SATP;
      cmd.satp.asid  = 16'($urandom_range(3));
    end else if (pick < 90) begin
      cmd.flush.kind = FLUSH_INTERRUPT;
    end else begin
      cmd.flush.kind = FLUSH_EXCEPTION;
    end
    cmd_q.push_back(cmd);
  endtask

  int unsigned resets = 0;

  // Reset in mid-traffic. The models drop their bursts and walks with it, as
  // the L2 is reset together with the block.
  task automatic reset_pulse();
    rst_n <= 1'b0;
    ifu_init_done <= 1'b0;
    repeat ($urandom_range(4, 1)) @(posedge clk);
    tlb_model.delete();
    rst_n <= 1'b1;
    if ($urandom_range(1) == 0) repeat ($urandom_range(20, 1)) @(posedge clk);
    ifu_init_done <= 1'b1;
    resets++;
  endtask

  task automatic random_phase(string name, clw_priv_e priv, clw_satp_t satp, int unsigned blocks,
                              int unsigned pages, logic with_resets = 1'b0);
    int unsigned target;
    int unsigned faults;
    int unsigned misses;
    int unsigned ars;
    int unsigned tlb_misses;
    int unsigned walks;
    int unsigned hold_cycles;
    start_case(name);
    hold_cycles = 0;
    errors_enabled = 1'b0;
    clean_start(priv, satp);
    errors_enabled = 1'b1;
    build_pool(priv, satp, pages);
    faults = faults_delivered;
    misses = icache_misses;
    ars = demand_ar_count;
    tlb_misses = itlb_misses;
    walks = walk_count;
    target = delivered + blocks;
    prefetch_on = 1'b1;
    prefetch_errors = 1'b1;
    while (delivered < target && case_errors == 0) begin
      @(posedge clk);
      if (hold_cycles > 0) hold_cycles--;
      else if ($urandom_range(199) == 0) hold_cycles = $urandom_range(60, 5);
      hold_fetch = hold_cycles > 0;
      if (ftq_q.size() < (hold_fetch ? 6 : 3) && cmd_q.size() == 0 && !halted) random_block();
      if ($urandom_range(299) == 0 && cmd_q.size() == 0) random_event();
      if (with_resets && $urandom_range(999) == 0 && cmd_q.size() == 0 && !cmd_busy) reset_pulse();
    end
    hold_cycles = 0;
    hold_fetch = 1'b0;
    wait_idle();
    prefetch_on = 1'b0;
    while (|u_icache.fb_valid[3:0] || |(u_icache.fb_valid[5:4] & ~u_icache.fb_done[5:4])
        || walk_busy || walk_seen) begin
      @(posedge clk);
    end
    repeat (2) @(posedge clk);
    errors_enabled = 1'b0;
    prefetch_errors = 1'b0;
    $display("%s: %0d blocks, %0d faults", name, blocks, faults_delivered - faults);
    // A reset can drop a miss before its request leaves, so the counts are
    // compared only in phases without one.
    if (!with_resets && icache_misses - misses != demand_ar_count - ars) begin
      error($sformatf("%0d I-cache miss pulses for %0d demand bursts", icache_misses - misses,
                      demand_ar_count - ars));
    end
    if (!with_resets && itlb_misses - tlb_misses != walk_count - walks) begin
      error($sformatf(
            "%0d ITLB miss pulses for %0d walks", itlb_misses - tlb_misses, walk_count - walks));
    end
    end_case(name);
  endtask

  // SEQUENCE
  initial begin
    string only;
    // Start high so that reset is entered by a real edge.
    rst_n = 1'b1;
    ifu_init_done = 1'b0;
    #1 rst_n = 1'b0;
    if (!$value$plusargs("case=%s", only)) only = "";
    trace = $test$plusargs("trace");
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (20) @(posedge clk);
    ifu_init_done <= 1'b1;
    repeat (2) @(posedge clk);

    if (only == "" || only == "throughput") case_throughput();
    if (only == "" || only == "serve") case_buffer_serve();
    if (only == "" || only == "flush") case_flush_fill();
    if (only == "" || only == "fence") case_fence_fill();
    if (only == "" || only == "straddle") case_straddle();
    if (only == "" || only == "taken_at_15") case_taken_at_15();
    if (only == "" || only == "restart_at_15") case_restart_at_15();
    if (only == "" || only == "ranges") case_ranges();
    if (only == "" || only == "sizes") case_page_sizes();
    if (only == "" || only == "asid") case_asid();
    if (only == "" || only == "sfence") case_sfence();
    if (only == "" || only == "late") case_late_response();
    if (only == "" || only == "replace") case_itlb_replacement();
    if (only == "" || only == "fault_record") case_itlb_fault_record();
    if (only == "" || only == "pf_hit") case_prefetch_hit();
    if (only == "" || only == "pf_join") case_prefetch_join();
    if (only == "" || only == "pf_error") case_prefetch_error();
    if (only == "" || only == "pf_fence_done") case_prefetch_fence_done();
    if (only == "" || only == "pf_fence_flight") case_prefetch_fence_flight();
    if (only == "" || only == "pf_flush") case_prefetch_flush();
    if (only == "" || only == "pf_probe") case_prefetch_probe();
    if (only == "" || only == "random") begin
      random_phase("icache_random_bare", PRIV_M, satp_of(SATP_MODE_BARE, 0), 15000, 40);
      random_phase("icache_random_sv39", PRIV_U, satp_of(SATP_MODE_SV39, 1), 15000, 40);
      random_phase("icache_random_sv48", PRIV_S, satp_of(SATP_MODE_SV48, 2), 15000, 40);
      random_phase("icache_random_reset", PRIV_U, satp_of(SATP_MODE_SV39, 1), 15000, 40, 1'b1);
      if (resets == 0) error("random traffic saw no reset");
    end

    $display("icache: %0d cycles, %0d delivered, %0d faults, %0d AR, %0d error fills, %0d walks",
             cycle, delivered, faults_delivered, ar_count, error_fills, walk_count);
    $display("icache: %0d miss pulses, %0d ITLB miss pulses, %0d evictions", icache_misses,
             itlb_misses, evictions);
    $display("icache: cover fb_serve %0d fb_join %0d no_fb %0d tlb_replay %0d extra %0d",
             cover_fb_serve, cover_fb_join, cover_no_fb, cover_tlb_replay, cover_extra);
    $display("icache: cover fence_fill %0d fence_write %0d kill_fill %0d rq_full %0d resets %0d",
             cover_fence_fill, cover_fence_write, cover_kill_fill, cover_rq_full, resets);
    $display("icache: cover extra_replay %0d, longest wait of the oldest block %0d cycles",
             cover_extra_replay, head_age_max);
    $display("icache: longest gap between delivered blocks %0d cycles", delivery_gap_max);
    $display("icache: cover next window fault under a 16-bit end at 15 %0d, under a 32-bit one %0d",
             cover_next_fault_narrow, cover_next_fault_wide);
    $display("icache: cover next halfword left out by the extra access %0d", cover_next_absent);
    $display("icache: %0d demand AR, %0d prefetch AR, %0d failed prefetch reads, %0d prefetch hits",
             demand_ar_count, prefetch_ar_count, prefetch_error_fills, prefetch_hits);
    $display("icache: cover pf_alloc %0d pf_serve %0d pf_join %0d pf_error_replay %0d pf_reuse %0d",
             cover_pf_alloc, cover_pf_serve, cover_pf_join, cover_pf_error_replay, cover_pf_reuse);
    $display("icache: cover pf_race %0d pf_fence_flight %0d pf_fence_done %0d pf_fence_write %0d",
             cover_pf_race, cover_pf_fence_flight, cover_pf_fence_done, cover_pf_fence_write);
    $display("icache: cover restart_hold %0d", cover_restart_hold);
    if (only == "" && (cover_fb_serve == 0 || cover_fb_join == 0 || cover_no_fb == 0
        || cover_tlb_replay == 0 || cover_extra == 0 || cover_fence_fill == 0
        || cover_kill_fill == 0 || cover_rq_full == 0 || cover_pf_serve == 0 || cover_pf_join == 0
        || cover_pf_error_replay == 0 || cover_pf_reuse == 0 || cover_pf_race == 0
        || cover_pf_fence_flight == 0 || cover_pf_fence_done == 0 || cover_restart_hold == 0
        || cover_next_fault_narrow == 0 || cover_next_fault_wide == 0 || cover_next_absent == 0))
        begin
      error("a cover point was never reached");
    end
    if (errors == 0) $display("PASS test_icache");
    else $display("FAIL test_icache: %0d errors", errors);
    $finish;
  end

endmodule
