// ITLB walk requests and responses, for SymbiYosys and Verilator.
module clw_itlb_walk_formal
  import clw_pkg::*;
#(
    parameter  int unsigned ENTRIES       = 2,
    localparam int unsigned PAGE_PN_WIDTH = PA_WIDTH - 12,
    localparam int unsigned PAGES         = 4
) (
    input logic clk,
    input logic rst_n,

    // Free choices of the environment
    input logic       env_init_done,
    input logic       env_kill,
    input logic       env_flush,
    input logic [2:0] env_flush_kind,
    input logic       env_flush_vaddr_valid,
    input logic       env_flush_asid_valid,
    input logic [1:0] env_flush_page,
    input logic       env_flush_asid,
    input logic [1:0] env_priv,
    input logic [1:0] env_satp_mode,
    input logic       env_satp_asid,
    input logic       env_lookup,
    input logic [1:0] env_lookup_page,
    input logic       env_probe,
    input logic [1:0] env_probe_page,
    input logic       env_req_ready,
    input logic       env_resp,
    input logic [3:0] env_resp_ppn,
    input logic [3:0] env_resp_perm,
    input logic [1:0] env_resp_fault
);

  typedef logic [$clog2(PAGES)-1:0] page_t;

  // CSR STATE
  // satp and the privilege change only in the cycle of a flush that names them
  logic init_done_q;
  clw_priv_e priv_q;
  clw_satp_t satp_q;
  clw_priv_e csr_priv;
  clw_satp_t csr_satp;
  clw_flush_t flush;
  clw_redirect_t redirect;
  logic kill;
  logic [3:0] new_mode;

  assign new_mode = env_satp_mode[1] ? SATP_MODE_BARE : (env_satp_mode[0] ? SATP_MODE_SV48 : SATP_MODE_SV39);

  always_comb begin
    flush = '0;
    flush.valid = init_done_q && env_flush;
    flush.kind = env_flush_kind > 3'd5 ? FLUSH_SFENCE_VMA : clw_flush_kind_e'(env_flush_kind);
    flush.pc = XLEN'(32'h8000_0000);
    flush.vaddr_valid = env_flush_vaddr_valid;
    flush.vaddr = XLEN'({env_flush_page, 12'h000});
    flush.asid_valid = env_flush_asid_valid;
    flush.asid = ASID_WIDTH'(env_flush_asid);

    csr_priv = priv_q;
    csr_satp = satp_q;
    if (flush.valid && flush.kind inside {FLUSH_EXCEPTION, FLUSH_PRIV}) begin
      csr_priv = env_priv == 2'd2 ? PRIV_S : clw_priv_e'(env_priv);
    end
    if (flush.valid && flush.kind == FLUSH_SATP) begin
      csr_satp.mode = new_mode;
      csr_satp.asid = ASID_WIDTH'(env_satp_asid);
    end

    kill = flush.valid || (init_done_q && env_kill);
    redirect = '0;
    redirect.valid = kill;
    redirect.src = flush.valid ? REDIRECT_FLUSH : REDIRECT_MISPREDICT;
    redirect.pc = flush.pc;
  end

  // DESIGN
  logic lookup_valid;
  clw_pc_t lookup_vaddr;
  logic probe_valid;
  clw_pc_t probe_vaddr;
  logic itlb_miss;
  logic [PAGE_PN_WIDTH-1:0] itlb_ppn;
  logic itlb_exc_valid;
  clw_exc_cause_e itlb_exc_cause;
  logic itlb_busy;
  logic probe_hit;
  logic [PAGE_PN_WIDTH-1:0] probe_ppn;
  logic ptw_req_valid;
  clw_ptw_req_t ptw_req;
  logic ptw_resp_valid;
  clw_ptw_resp_t ptw_resp;
  logic perf_itlb_miss;

  // Pages 0 to 3 of the low half, so every address is canonical
  assign lookup_valid = init_done_q && env_lookup;
  assign lookup_vaddr = XLEN'({env_lookup_page, 12'h000});
  assign probe_valid  = init_done_q && env_probe;
  assign probe_vaddr  = XLEN'({env_probe_page, 12'h000});

  clw_itlb #(
      .ENTRIES(ENTRIES)
  ) u_itlb (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .ifu_init_done             (init_done_q),
      .csr_priv                  (csr_priv),
      .csr_satp                  (csr_satp),
      .flush                     (flush),
      .rec_ifu_kill              (kill),
      .rec_ifu_redirect          (redirect),
      .icache_itlb_valid_f0      (lookup_valid),
      .icache_itlb_vaddr_f0      (lookup_vaddr),
      .itlb_icache_miss_f1       (itlb_miss),
      .itlb_icache_ppn_f1        (itlb_ppn),
      .itlb_icache_exc_valid_f1  (itlb_exc_valid),
      .itlb_icache_exc_cause_f1  (itlb_exc_cause),
      .itlb_icache_busy          (itlb_busy),
      .icache_itlb_probe_valid_p0(probe_valid),
      .icache_itlb_probe_vaddr_p0(probe_vaddr),
      .itlb_icache_probe_hit_p1  (probe_hit),
      .itlb_icache_probe_ppn_p1  (probe_ppn),
      .ptw_req_valid             (ptw_req_valid),
      .ptw_req_ready             (env_req_ready),
      .ptw_req                   (ptw_req),
      .ptw_resp_valid            (ptw_resp_valid),
      .ptw_resp                  (ptw_resp),
      .perf_itlb_miss            (perf_itlb_miss)
  );

  // L2 TLB
  // A leaf of 4 KiB with a small PPN. Permissions and faults are free.
  logic outstanding_q;
  logic req_fire;

  assign req_fire = ptw_req_valid && env_req_ready;
  assign ptw_resp_valid = outstanding_q && env_resp;

  always_comb begin
    ptw_resp = '0;
    ptw_resp.ppn = PPN_WIDTH'(env_resp_ppn);
    ptw_resp.a = env_resp_perm[0];
    ptw_resp.x = env_resp_perm[1];
    ptw_resp.u = env_resp_perm[2];
    ptw_resp.g = env_resp_perm[3];
    ptw_resp.r = 1'b1;
    ptw_resp.page_fault = env_resp_fault == 2'd1;
    ptw_resp.access_fault = env_resp_fault == 2'd2;
  end

  // MODEL STATE
  logic translate;
  logic satp_or_sfence;
  logic full_sfence;
  page_t req_page;
  page_t lookup_page;

  logic f1_miss;
  logic resp_may_fill;
  logic resp_fills;

  logic active_q;
  logic lookup_valid_q;
  logic lookup_idle_q;  // f0 saw no walk in progress and no kill
  page_t lookup_page_q;
  logic [PAGES-1:0] missed_q;
  logic req_wait_q;
  clw_ptw_req_t req_q;
  logic stale_request_q;  // since the first cycle of the request
  logic stale_accept_q;  // since its acceptance
  logic satp_or_sfence_q;
  page_t walk_page_q;
  logic start_due_q;
  logic empty_q;
  logic filled_q;
  page_t filled_page_q;
  logic [PAGE_PN_WIDTH-1:0] filled_ppn_q;
  logic filled_x_q;
  logic filled_a_q;
  logic filled_u_q;
  logic check_empty_q;
  logic check_filled_q;

  assign translate = csr_priv != PRIV_M && csr_satp.mode != SATP_MODE_BARE;
  assign satp_or_sfence = flush.valid && flush.kind inside {FLUSH_SFENCE_VMA, FLUSH_SATP};
  assign full_sfence = flush.valid && flush.kind == FLUSH_SFENCE_VMA && !flush.vaddr_valid
      && !flush.asid_valid;
  assign f1_miss = lookup_valid_q && itlb_miss;

  // Where the request window begins is left open, so a response may fill
  // when the window from acceptance saw no sfence.vma or satp write, and
  // must fill when the window from the cycle before the request saw none.
  assign resp_may_fill = ptw_resp_valid && !stale_accept_q && !satp_or_sfence
      && !ptw_resp.page_fault && !ptw_resp.access_fault;
  assign resp_fills = resp_may_fill && !stale_request_q;
  assign req_page = page_t'(ptw_req.vpn);
  assign lookup_page = page_t'(lookup_vaddr[12+:$bits(page_t)]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
      priv_q <= PRIV_M;
      satp_q <= '0;
      active_q <= 1'b0;
      outstanding_q <= 1'b0;
      missed_q <= '0;
      req_wait_q <= 1'b0;
      req_q <= '0;
      stale_request_q <= 1'b0;
      stale_accept_q <= 1'b0;
      satp_or_sfence_q <= 1'b0;
      lookup_valid_q <= 1'b0;
      lookup_idle_q <= 1'b0;
      lookup_page_q <= '0;
      walk_page_q <= '0;
      start_due_q <= 1'b0;
      empty_q <= 1'b1;
      filled_q <= 1'b0;
      filled_page_q <= '0;
      filled_ppn_q <= '0;
      filled_x_q <= 1'b0;
      filled_a_q <= 1'b0;
      filled_u_q <= 1'b0;
      check_empty_q <= 1'b0;
      check_filled_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
      if (env_init_done) init_done_q <= 1'b1;
      priv_q <= csr_priv;
      satp_q <= csr_satp;

      // Walk in flight
      if (req_fire) begin
        outstanding_q <= 1'b1;
        walk_page_q   <= req_page;
      end else if (ptw_resp_valid) begin
        outstanding_q <= 1'b0;
      end
      if (ptw_req_valid && !req_wait_q) stale_request_q <= satp_or_sfence || satp_or_sfence_q;
      else if (satp_or_sfence) stale_request_q <= 1'b1;
      if (req_fire) stale_accept_q <= satp_or_sfence;
      else if (satp_or_sfence) stale_accept_q <= 1'b1;
      satp_or_sfence_q <= satp_or_sfence;
      req_wait_q <= ptw_req_valid && !env_req_ready;
      req_q <= ptw_req;

      // Misses that may start a walk
      if (ptw_req_valid) missed_q <= '0;
      if (f1_miss) missed_q[lookup_page_q] <= 1'b1;
      start_due_q <= f1_miss && lookup_idle_q && !itlb_busy && !kill && !ptw_req_valid
          && !outstanding_q;
      lookup_valid_q <= lookup_valid;
      lookup_idle_q <= !itlb_busy && !kill && !ptw_req_valid && !outstanding_q;
      lookup_page_q <= lookup_page;

      // Entries the model is sure of
      if (full_sfence) empty_q <= 1'b1;
      else if (resp_may_fill) empty_q <= 1'b0;
      // The next walk may take the filled entry as its victim
      if (satp_or_sfence || ptw_req_valid) begin
        filled_q <= 1'b0;
      end else if (ptw_resp_valid) begin
        filled_q <= resp_fills;
        filled_page_q <= walk_page_q;
        filled_ppn_q <= PAGE_PN_WIDTH'(ptw_resp.ppn);
        filled_x_q <= ptw_resp.x;
        filled_a_q <= ptw_resp.a;
        filled_u_q <= ptw_resp.u;
      end

      // Lookups checked in f1 against the state seen in f0
      check_empty_q <= lookup_valid && translate && empty_q;
      check_filled_q <= lookup_valid && translate && filled_q && !satp_or_sfence && !ptw_req_valid
          && lookup_page == filled_page_q && filled_x_q && filled_a_q
          && filled_u_q == (csr_priv == PRIV_U);
    end
  end

`ifdef FORMAL

  // RESET
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started)
      assume (!rst_n);
      else assume (rst_n);
  end

  always_comb begin
    if (active_q) begin
      // Requests
      if (ptw_req_valid) begin
        assert (!outstanding_q);
        assert (init_done_q);
        assert (ptw_req.mode == SATP_MODE_SV39 || ptw_req.mode == SATP_MODE_SV48);
        assert (ptw_req.vpn < VPN_WIDTH'(PAGES));
        assert (req_wait_q || missed_q[req_page] || (f1_miss && lookup_page_q == req_page));
        assert (itlb_busy);
      end
      if (req_wait_q) assert (ptw_req_valid && ptw_req == req_q);
      if (outstanding_q) assert (itlb_busy);
      if (start_due_q) assert (ptw_req_valid || outstanding_q);

      // Lookups
      if (check_empty_q) assert (itlb_miss || itlb_exc_valid);
      if (check_filled_q) begin
        assert (!itlb_miss && !itlb_exc_valid);
        assert (itlb_ppn == filled_ppn_q);
      end
    end
  end

`else

  req_one :
  assert property (@(posedge clk) disable iff (!active_q) ptw_req_valid |-> !outstanding_q)
  else $error("second L2 TLB request while one is outstanding");

  req_legal :
  assert property (@(posedge clk) disable iff (!active_q)
      ptw_req_valid |-> init_done_q && ptw_req.vpn < VPN_WIDTH'(PAGES)
      && (ptw_req.mode == SATP_MODE_SV39 || ptw_req.mode == SATP_MODE_SV48))
  else $error("L2 TLB request before init, out of range or without translation");

  req_missed :
  assert property (@(posedge clk) disable iff (!active_q)
      ptw_req_valid && !req_wait_q |->
      missed_q[req_page] || (f1_miss && lookup_page_q == req_page))
  else $error("L2 TLB request for page %0d that no lookup missed", req_page);

  req_stable :
  assert property (@(posedge clk) disable iff (!active_q)
      ptw_req_valid && !env_req_ready |=> ptw_req_valid && $stable(
      ptw_req
  ))
  else $error("L2 TLB request changed or dropped before ready");

  busy_walk :
  assert property (@(posedge clk) disable iff (!active_q)
      ptw_req_valid || outstanding_q |-> itlb_busy)
  else $error("walk in progress without itlb_icache_busy");

  walk_started :
  assert property (@(posedge clk) disable iff (!active_q)
      f1_miss && lookup_idle_q && !itlb_busy && !kill && !ptw_req_valid && !outstanding_q |=>
      ptw_req_valid || outstanding_q)
  else $error("a miss with no walk in progress started none");

  empty_misses :
  assert property (@(posedge clk) disable iff (!active_q)
      check_empty_q |-> itlb_miss || itlb_exc_valid)
  else $error("translation given after sfence.vma with no walk since");

  filled_hits :
  assert property (@(posedge clk) disable iff (!active_q)
      check_filled_q |-> !itlb_miss && !itlb_exc_valid && itlb_ppn == filled_ppn_q)
  else $error("lookup of page %0d after its walk did not hit", filled_page_q);

`endif

endmodule

`ifndef FORMAL

// Random environment for the Verilator run of the same properties.
module clw_itlb_walk_sim;

  localparam int unsigned CYCLES = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic env_init_done;
  logic env_kill;
  logic env_flush;
  logic [2:0] env_flush_kind;
  logic env_flush_vaddr_valid;
  logic env_flush_asid_valid;
  logic [1:0] env_flush_page;
  logic env_flush_asid;
  logic [1:0] env_priv;
  logic [1:0] env_satp_mode;
  logic env_satp_asid;
  logic env_lookup;
  logic [1:0] env_lookup_page;
  logic env_probe;
  logic [1:0] env_probe_page;
  logic env_req_ready;
  logic env_resp;
  logic [3:0] env_resp_ppn;
  logic [3:0] env_resp_perm;
  logic [1:0] env_resp_fault;

  clw_itlb_walk_formal u_proof (
      .clk                  (clk),
      .rst_n                (rst_n),
      .env_init_done        (env_init_done),
      .env_kill             (env_kill),
      .env_flush            (env_flush),
      .env_flush_kind       (env_flush_kind),
      .env_flush_vaddr_valid(env_flush_vaddr_valid),
      .env_flush_asid_valid (env_flush_asid_valid),
      .env_flush_page       (env_flush_page),
      .env_flush_asid       (env_flush_asid),
      .env_priv             (env_priv),
      .env_satp_mode        (env_satp_mode),
      .env_satp_asid        (env_satp_asid),
      .env_lookup           (env_lookup),
      .env_lookup_page      (env_lookup_page),
      .env_probe            (env_probe),
      .env_probe_page       (env_probe_page),
      .env_req_ready        (env_req_ready),
      .env_resp             (env_resp),
      .env_resp_ppn         (env_resp_ppn),
      .env_resp_perm        (env_resp_perm),
      .env_resp_fault       (env_resp_fault)
  );

  always #5 clk = ~clk;

  // Inputs change on the falling edge. Permissions are mostly granted, so
  // that walks fill entries.
  always @(negedge clk) begin
    env_init_done         <= $urandom_range(0, 7) == 0;
    env_kill              <= $urandom_range(0, 15) == 0;
    env_flush             <= $urandom_range(0, 15) == 0;
    env_flush_kind        <= 3'($urandom);
    env_flush_vaddr_valid <= $urandom_range(0, 3) == 0;
    env_flush_asid_valid  <= $urandom_range(0, 3) == 0;
    env_flush_page        <= 2'($urandom);
    env_flush_asid        <= 1'($urandom);
    env_priv              <= $urandom_range(0, 3) == 0 ? 2'd3 : 2'd1;
    env_satp_mode         <= $urandom_range(0, 3) == 0 ? 2'd2 : 2'($urandom_range(0, 1));
    env_satp_asid         <= 1'($urandom);
    env_lookup            <= 1'($urandom);
    env_lookup_page       <= 2'($urandom);
    env_probe             <= 1'($urandom);
    env_probe_page        <= 2'($urandom);
    env_req_ready         <= 1'($urandom);
    env_resp              <= $urandom_range(0, 3) == 0;
    env_resp_ppn          <= 4'($urandom);
    env_resp_perm         <= $urandom_range(0, 3) == 0 ? 4'($urandom) : 4'b0011;
    env_resp_fault        <= $urandom_range(0, 7) == 0 ? 2'($urandom_range(1, 2)) : 2'd0;
  end

  // Reset falls after time zero, so every asynchronous reset sees an edge
  // Events counted, so that a run that reaches none of them shows it
  int walks = 0;
  int stale = 0;
  int hits_checked = 0;
  int misses_checked = 0;

  always @(posedge clk) begin
    if (rst_n && u_proof.active_q) begin
      walks <= walks + int'(u_proof.req_fire);
      stale <= stale + int'(u_proof.ptw_resp_valid && !u_proof.resp_may_fill);
      hits_checked <= hits_checked + int'(u_proof.check_filled_q);
      misses_checked <= misses_checked + int'(u_proof.check_empty_q);
    end
  end

  initial begin
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (CYCLES) @(negedge clk);
    if (walks == 0 || stale == 0 || hits_checked == 0 || misses_checked == 0) begin
      $display(
          "FAIL clw_itlb_walk_sim: %0d walks, %0d without a fill, %0d hits and %0d misses checked",
          walks, stale, hits_checked, misses_checked);
    end else begin
      $display(
          "PASS clw_itlb_walk_sim: %0d cycles, %0d walks, %0d without a fill, %0d hits and %0d misses checked",
          CYCLES, walks, stale, hits_checked, misses_checked);
    end
    $finish;
  end

endmodule

`endif
