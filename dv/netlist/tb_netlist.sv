// Netlist bench of clw_ifu: a recorded top-level run replayed, or a reset from an unknown state.
`timescale 1ns / 1ps
module tb_netlist;

  localparam int LANES = 8;
  localparam int UOP_BITS = 346;
  localparam int MAX_ERRORS = 10;
  localparam int FIELDS = 59;  // ports in a line of the port log
  localparam int RESET_CYCLES = 4;
  localparam int SWEEP_CYCLES = 4096;  // longest init sweep of the specification
  localparam int AFTER_SWEEP_CYCLES = 256;
  localparam int PROGRESS_CYCLES = 50;

  // RECORDED INPUTS
  logic clk;
  logic rst_n;
  logic [63:0] boot_pc;
  logic [1:0] csr_priv;
  logic [3:0] satp_mode;
  logic [15:0] satp_asid;
  logic [43:0] satp_ppn;
  logic rename_ready;
  logic [1:0] resolve_valid;
  logic [11:0] resolve_ftq_idx;
  logic [9:0] resolve_offset;
  logic [5:0] resolve_kind;
  logic [1:0] resolve_taken;
  logic [127:0] resolve_target;
  logic [1:0] resolve_mispredict;
  logic [7:0] retire_valid;
  logic [47:0] retire_ftq_idx;
  logic [39:0] retire_offset;
  logic [7:0] retire_eob;
  logic flush_valid;
  logic [2:0] flush_kind;
  logic [63:0] flush_pc;
  logic flush_vaddr_valid;
  logic [63:0] flush_vaddr;
  logic flush_asid_valid;
  logic [15:0] flush_asid;
  logic axi_arready;
  logic axi_rvalid;
  logic [2:0] axi_rid;
  logic [127:0] axi_rdata;
  logic [1:0] axi_rresp;
  logic axi_rlast;
  logic ptw_req_ready;
  logic ptw_resp_valid;
  logic [43:0] ptw_resp_ppn;
  logic [1:0] ptw_resp_level;
  logic [6:0] ptw_resp_perm;
  logic ptw_resp_page_fault;
  logic ptw_resp_access_fault;

  // RECORDED OUTPUTS
  logic [7:0] expect_rename_valid;
  logic [2783:0] expect_rename_uop;  // whole words, as the harness writes it
  logic expect_arvalid;
  logic [2:0] expect_arid;
  logic [47:0] expect_araddr;
  logic [7:0] expect_arlen;
  logic [2:0] expect_arsize;
  logic [1:0] expect_arburst;
  logic expect_rready;
  logic expect_ptw_valid;
  logic [35:0] expect_ptw_vpn;
  logic [15:0] expect_ptw_asid;
  logic [3:0] expect_ptw_mode;
  logic expect_uopc_hit;
  logic expect_uopc_miss;
  logic expect_icache_miss;
  logic expect_itlb_miss;
  logic expect_mispredict;
  logic expect_override;
  logic expect_early_redirect;
  logic expect_prefetch_hit;
  logic [7:0] expect_perf;

  // DESIGN OUTPUTS
  logic [7:0] rename_valid;
  logic [2767:0] rename_uop;
  logic axi_arvalid;
  logic [2:0] axi_arid;
  logic [47:0] axi_araddr;
  logic [7:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic axi_rready;
  logic ptw_req_valid;
  logic [55:0] ptw_req;
  logic [7:0] perf;

  assign expect_perf = {
    expect_prefetch_hit,
    expect_early_redirect,
    expect_override,
    expect_mispredict,
    expect_itlb_miss,
    expect_icache_miss,
    expect_uopc_miss,
    expect_uopc_hit
  };

  // STRUCT PACKING
  // Fields go most significant first, as in the packed structs of clw_pkg.
  logic [161:0] resolve;
  logic [103:0] retire;

  for (genvar port = 0; port < 2; port++) begin : g_resolve
    assign resolve[81*port+:81] = {
      resolve_valid[port],
      resolve_ftq_idx[6*port+:6],
      resolve_offset[5*port+:5],
      resolve_kind[3*port+:3],
      resolve_taken[port],
      resolve_target[64*port+:64],
      resolve_mispredict[port]
    };
  end

  for (genvar lane = 0; lane < 8; lane++) begin : g_retire
    assign retire[13*lane+:13] = {
      retire_valid[lane], retire_ftq_idx[6*lane+:6], retire_offset[5*lane+:5], retire_eob[lane]
    };
  end

  clw_ifu u_ifu (
      .clk                (clk),
      .rst_n              (rst_n),
      .boot_pc            (boot_pc),
      .csr_priv           (csr_priv),
      .csr_satp           ({satp_mode, satp_asid, satp_ppn}),
      .rename_valid       (rename_valid),
      .rename_uop         (rename_uop),
      .rename_ready       (rename_ready),
      .resolve            (resolve),
      .retire             (retire),
      .flush              ({
        flush_valid, flush_kind, flush_pc, flush_vaddr_valid, flush_vaddr, flush_asid_valid, flush_asid
      }),
      .axi_arvalid        (axi_arvalid),
      .axi_arready        (axi_arready),
      .axi_arid           (axi_arid),
      .axi_araddr         (axi_araddr),
      .axi_arlen          (axi_arlen),
      .axi_arsize         (axi_arsize),
      .axi_arburst        (axi_arburst),
      .axi_rvalid         (axi_rvalid),
      .axi_rready         (axi_rready),
      .axi_rid            (axi_rid),
      .axi_rdata          (axi_rdata),
      .axi_rresp          (axi_rresp),
      .axi_rlast          (axi_rlast),
      .ptw_req_valid      (ptw_req_valid),
      .ptw_req_ready      (ptw_req_ready),
      .ptw_req            (ptw_req),
      .ptw_resp_valid     (ptw_resp_valid),
      .ptw_resp           ({
        ptw_resp_ppn, ptw_resp_level, ptw_resp_perm, ptw_resp_page_fault, ptw_resp_access_fault
      }),
      .perf_uopc_hit      (perf[0]),
      .perf_uopc_miss     (perf[1]),
      .perf_icache_miss   (perf[2]),
      .perf_itlb_miss     (perf[3]),
      .perf_mispredict    (perf[4]),
      .perf_override      (perf[5]),
      .perf_early_redirect(perf[6]),
      .perf_prefetch_hit  (perf[7])
  );

  int errors = 0;
  int cycle = 0;

  task automatic mismatch(input string port, input logic [2767:0] seen, input logic [2767:0] expected);
    errors++;
    if (errors <= MAX_ERRORS) begin
      $display("cycle %0d: %s is %0h, the recorded run gave %0h", cycle, port, seen, expected);
    end
  endtask

  // Data outputs are compared only where their valid was high in the record.
  task automatic compare();
    if (rename_valid !== expect_rename_valid) mismatch("rename_valid", rename_valid, expect_rename_valid);
    for (int lane = 0; lane < LANES; lane++) begin
      if (expect_rename_valid[lane] &&
          rename_uop[UOP_BITS*lane+:UOP_BITS] !== expect_rename_uop[UOP_BITS*lane+:UOP_BITS]) begin
        mismatch($sformatf("rename_uop lane %0d", lane), rename_uop[UOP_BITS*lane+:UOP_BITS],
                 expect_rename_uop[UOP_BITS*lane+:UOP_BITS]);
      end
    end
    if (axi_arvalid !== expect_arvalid) mismatch("axi_arvalid", axi_arvalid, expect_arvalid);
    if (expect_arvalid &&
        {axi_arid, axi_araddr, axi_arlen, axi_arsize, axi_arburst} !==
        {expect_arid, expect_araddr, expect_arlen, expect_arsize, expect_arburst}) begin
      mismatch("AR address, id and burst", {axi_arid, axi_araddr, axi_arlen, axi_arsize, axi_arburst},
               {expect_arid, expect_araddr, expect_arlen, expect_arsize, expect_arburst});
    end
    if (axi_rready !== expect_rready) mismatch("axi_rready", axi_rready, expect_rready);
    if (ptw_req_valid !== expect_ptw_valid) mismatch("ptw_req_valid", ptw_req_valid, expect_ptw_valid);
    if (expect_ptw_valid && ptw_req !== {expect_ptw_vpn, expect_ptw_asid, expect_ptw_mode}) begin
      mismatch("ptw_req", ptw_req, {expect_ptw_vpn, expect_ptw_asid, expect_ptw_mode});
    end
    if (perf !== expect_perf) mismatch("perf pulses", perf, expect_perf);
  endtask

  // RESET FROM AN UNKNOWN STATE
  // Inputs are idle and known, with bare translation in machine mode, and
  // every control output must be 0 or 1 in every cycle.
  int first_ar = -1;
  int pulses = 0;

  task automatic error(input string message);
    errors++;
    if (errors <= MAX_ERRORS) $display("cycle %0d: %s", cycle, message);
  endtask

  task automatic check_known();
    if ($isunknown(rename_valid)) error($sformatf("rename_valid %b", rename_valid));
    if ($isunknown(axi_arvalid)) error($sformatf("axi_arvalid %b", axi_arvalid));
    if ($isunknown(axi_rready)) error($sformatf("axi_rready %b", axi_rready));
    if ($isunknown(ptw_req_valid)) error($sformatf("ptw_req_valid %b", ptw_req_valid));
    if ($isunknown(perf)) error($sformatf("perf pulses %b (hit, miss, I-cache, ITLB, mispredict, override, early, prefetch from bit 0)", perf));
  endtask

  task automatic idle_inputs();
    boot_pc = 64'h8000_0000;
    csr_priv = 2'd3;
    {satp_mode, satp_asid, satp_ppn} = '0;
    rename_ready = 1'b1;
    {resolve_valid, resolve_ftq_idx, resolve_offset, resolve_kind, resolve_taken} = '0;
    {resolve_target, resolve_mispredict} = '0;
    {retire_valid, retire_ftq_idx, retire_offset, retire_eob} = '0;
    {flush_valid, flush_kind, flush_pc, flush_vaddr_valid, flush_vaddr, flush_asid_valid, flush_asid} = '0;
    axi_arready = 1'b1;
    {axi_rvalid, axi_rid, axi_rdata, axi_rresp, axi_rlast} = '0;
    ptw_req_ready = 1'b1;
    {ptw_resp_valid, ptw_resp_ppn, ptw_resp_level, ptw_resp_perm} = '0;
    {ptw_resp_page_fault, ptw_resp_access_fault} = '0;
  endtask

  // Outputs are sampled just before each rising edge. Reset is released
  // with the clock low, and the cycle that follows is the first after it.
  task automatic reset_check();
    idle_inputs();
    clk = 1'b0;
    #1 rst_n = 1'b0;
    for (int count = 0; count < RESET_CYCLES; count++) begin
      #3 check_known();
      if (rename_valid !== '0 || axi_arvalid !== 1'b0 || ptw_req_valid !== 1'b0 || axi_rready !== 1'b0) begin
        error("valid or ready high in reset");
      end
      #1 clk = 1'b1;
      #5 clk = 1'b0;
      #1;
      cycle++;
    end

    rst_n = 1'b1;
    for (int count = 0; count < SWEEP_CYCLES + AFTER_SWEEP_CYCLES; count++) begin
      #3 check_known();
      if (axi_arvalid === 1'b1 && first_ar < 0) first_ar = count;

      // Until the first fetch leaves, the block is in its init sweep.
      if (first_ar < 0 && (rename_valid !== '0 || ptw_req_valid !== 1'b0)) begin
        error("rename or L2 TLB request valid in the init sweep");
      end
      if (first_ar < 0 && count > 0 && axi_rready !== 1'b1) error("axi_rready low in the init sweep");
      if (!$isunknown(perf)) pulses += $countones(perf);
      #1 clk = 1'b1;
      #5 clk = 1'b0;
      #1;
      cycle++;
    end

    if (first_ar < 0) error("no AXI read after the init sweep");
    $display("first ARVALID in cycle %0d after reset, %0d performance pulses", first_ar, pulses);
    if (errors == 0) $display("PASS netlist_reset");
    else $display("FAIL netlist_reset: %0d errors", errors);
  endtask

  // Each cycle applies the recorded inputs with the clock low, compares the
  // outputs and then raises the clock, as the harness does.
  task automatic replay(input string log_name);
    int log_file;
    int fields;

    log_file = $fopen(log_name, "r");
    if (log_file == 0) $fatal(1, "cannot read %s", log_name);

    clk = 1'b0;
    rst_n = 1'b1;
    #5;
    while (errors < MAX_ERRORS) begin
      fields = $fscanf(
          log_file,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          rst_n, boot_pc, csr_priv, satp_mode, satp_asid, satp_ppn, rename_ready, resolve_valid,
          resolve_ftq_idx, resolve_offset, resolve_kind, resolve_taken, resolve_target,
          resolve_mispredict, retire_valid, retire_ftq_idx, retire_offset, retire_eob, flush_valid,
          flush_kind, flush_pc, flush_vaddr_valid, flush_vaddr, flush_asid_valid, flush_asid,
          axi_arready, axi_rvalid, axi_rid, axi_rdata, axi_rresp, axi_rlast, ptw_req_ready,
          ptw_resp_valid, ptw_resp_ppn, ptw_resp_level, ptw_resp_perm, ptw_resp_page_fault,
          ptw_resp_access_fault, expect_rename_valid, expect_rename_uop, expect_arvalid, expect_arid,
          expect_araddr, expect_arlen, expect_arsize, expect_arburst, expect_rready,
          expect_ptw_valid, expect_ptw_vpn, expect_ptw_asid, expect_ptw_mode, expect_uopc_hit,
          expect_uopc_miss, expect_icache_miss, expect_itlb_miss, expect_mispredict,
          expect_override, expect_early_redirect, expect_prefetch_hit);
      if (fields != FIELDS) break;
      cycle++;
      #4 compare();
      #1 clk = 1'b1;
      #5 clk = 1'b0;

      // A replay can take hours, so progress is flushed to the log for a
      // run that is stopped before its end.
      if (errors == 0 && cycle % PROGRESS_CYCLES == 0) begin
        $display("%0d cycles match", cycle);
        $fflush();
      end
    end

    if (fields != FIELDS && !$feof(log_file)) begin
      $display("FAIL netlist_test: line %0d of %s has %0d fields", cycle + 1, log_name, fields);
    end else if (cycle == 0) begin
      $display("FAIL netlist_test: %s holds no cycle", log_name);
    end else if (errors > 0) begin
      $display("FAIL netlist_test: outputs differ from the recorded run, stopped in cycle %0d", cycle);
    end else begin
      $display("PASS netlist_test: %0d cycles match the recorded run", cycle);
    end
  endtask

  initial begin
    string log_name;
    if ($value$plusargs("log=%s", log_name)) replay(log_name);
    else reset_check();
    $finish;
  end

endmodule
