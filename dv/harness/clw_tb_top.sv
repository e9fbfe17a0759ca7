// Harness top that gives the C++ side one port per field of the front end's structs.
module clw_tb_top
  import clw_pkg::*;
#(
    parameter int unsigned USEFUL_RESET_PERIOD = 4096
) (
    input logic clk,
    input logic rst_n,
    input logic [XLEN-1:0] boot_pc,

    // CSR STATE
    input logic [1:0] csr_priv,
    input logic [3:0] csr_satp_mode,
    input logic [ASID_WIDTH-1:0] csr_satp_asid,
    input logic [PPN_WIDTH-1:0] csr_satp_ppn,

    // RENAME
    output logic [RENAME_LANES-1:0] rename_valid,
    output logic [RENAME_LANES-1:0][$bits(clw_uop_t)-1:0] rename_uop,
    input logic rename_ready,

    // RESOLUTIONS
    input logic [RESOLVE_PORTS-1:0] resolve_valid,
    input logic [RESOLVE_PORTS-1:0][FTQ_IDX_WIDTH-1:0] resolve_ftq_idx,
    input logic [RESOLVE_PORTS-1:0][4:0] resolve_offset,
    input logic [RESOLVE_PORTS-1:0][2:0] resolve_kind,
    input logic [RESOLVE_PORTS-1:0] resolve_taken,
    input logic [RESOLVE_PORTS-1:0][XLEN-1:0] resolve_target,
    input logic [RESOLVE_PORTS-1:0] resolve_mispredict,

    // RETIREMENTS
    input logic [RETIRE_LANES-1:0] retire_valid,
    input logic [RETIRE_LANES-1:0][FTQ_IDX_WIDTH-1:0] retire_ftq_idx,
    input logic [RETIRE_LANES-1:0][4:0] retire_offset,
    input logic [RETIRE_LANES-1:0] retire_eob,

    // FLUSH
    input logic flush_valid,
    input logic [2:0] flush_kind,
    input logic [XLEN-1:0] flush_pc,
    input logic flush_vaddr_valid,
    input logic [XLEN-1:0] flush_vaddr,
    input logic flush_asid_valid,
    input logic [ASID_WIDTH-1:0] flush_asid,

    // AXI4 READ
    output logic axi_arvalid,
    input logic axi_arready,
    output logic [AXI_ID_WIDTH-1:0] axi_arid,
    output logic [PA_WIDTH-1:0] axi_araddr,
    output logic [7:0] axi_arlen,
    output logic [2:0] axi_arsize,
    output logic [1:0] axi_arburst,
    input logic axi_rvalid,
    output logic axi_rready,
    input logic [AXI_ID_WIDTH-1:0] axi_rid,
    input logic [AXI_DATA_WIDTH-1:0] axi_rdata,
    input logic [1:0] axi_rresp,
    input logic axi_rlast,

    // L2 TLB
    output logic ptw_req_valid,
    input logic ptw_req_ready,
    output logic [VPN_WIDTH-1:0] ptw_req_vpn,
    output logic [ASID_WIDTH-1:0] ptw_req_asid,
    output logic [3:0] ptw_req_mode,
    input logic ptw_resp_valid,
    input logic [PPN_WIDTH-1:0] ptw_resp_ppn,
    input logic [1:0] ptw_resp_level,
    input logic [6:0] ptw_resp_perm,  // d a g u x w r
    input logic ptw_resp_page_fault,
    input logic ptw_resp_access_fault,

    // PERFORMANCE EVENTS
    output logic perf_uopc_hit,
    output logic perf_uopc_miss,
    output logic perf_icache_miss,
    output logic perf_itlb_miss,
    output logic perf_mispredict,
    output logic perf_override,
    output logic perf_early_redirect,
    output logic perf_prefetch_hit
);

  clw_satp_t csr_satp;
  clw_uop_t [RENAME_LANES-1:0] rename_uop_struct;
  clw_resolve_t [RESOLVE_PORTS-1:0] resolve;
  clw_retire_t [RETIRE_LANES-1:0] retire;
  clw_flush_t flush;
  clw_ptw_req_t ptw_req;
  clw_ptw_resp_t ptw_resp;

  // STRUCT ASSEMBLY
  assign csr_satp = '{mode: csr_satp_mode, asid: csr_satp_asid, ppn: csr_satp_ppn};

  for (genvar port = 0; port < RESOLVE_PORTS; port++) begin : g_resolve
    assign resolve[port] = '{
            valid: resolve_valid[port],
            ftq_idx: resolve_ftq_idx[port],
            offset: resolve_offset[port],
            kind: clw_cti_kind_e'(resolve_kind[port]),
            taken: resolve_taken[port],
            target: resolve_target[port],
            mispredict: resolve_mispredict[port]
        };
  end

  for (genvar lane = 0; lane < RETIRE_LANES; lane++) begin : g_retire
    assign retire[lane] = '{
            valid: retire_valid[lane],
            ftq_idx: retire_ftq_idx[lane],
            offset: retire_offset[lane],
            eob: retire_eob[lane]
        };
  end

  for (genvar lane = 0; lane < RENAME_LANES; lane++) begin : g_rename
    assign rename_uop[lane] = rename_uop_struct[lane];
  end

  assign flush = '{
          valid: flush_valid,
          kind: clw_flush_kind_e'(flush_kind),
          pc: flush_pc,
          vaddr_valid: flush_vaddr_valid,
          vaddr: flush_vaddr,
          asid_valid: flush_asid_valid,
          asid: flush_asid
      };

  assign ptw_req_vpn = ptw_req.vpn;
  assign ptw_req_asid = ptw_req.asid;
  assign ptw_req_mode = ptw_req.mode;

  assign ptw_resp = '{
          ppn: ptw_resp_ppn,
          level: ptw_resp_level,
          d: ptw_resp_perm[6],
          a: ptw_resp_perm[5],
          g: ptw_resp_perm[4],
          u: ptw_resp_perm[3],
          x: ptw_resp_perm[2],
          w: ptw_resp_perm[1],
          r: ptw_resp_perm[0],
          page_fault: ptw_resp_page_fault,
          access_fault: ptw_resp_access_fault
      };

  // DESIGN
  clw_ifu #(
      .USEFUL_RESET_PERIOD(USEFUL_RESET_PERIOD)
  ) u_ifu (
      .clk                (clk),
      .rst_n              (rst_n),
      .boot_pc            (boot_pc),
      .csr_priv           (clw_priv_e'(csr_priv)),
      .csr_satp           (csr_satp),
      .rename_valid       (rename_valid),
      .rename_uop         (rename_uop_struct),
      .rename_ready       (rename_ready),
      .resolve            (resolve),
      .retire             (retire),
      .flush              (flush),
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
      .ptw_resp           (ptw_resp),
      .perf_uopc_hit      (perf_uopc_hit),
      .perf_uopc_miss     (perf_uopc_miss),
      .perf_icache_miss   (perf_icache_miss),
      .perf_itlb_miss     (perf_itlb_miss),
      .perf_mispredict    (perf_mispredict),
      .perf_override      (perf_override),
      .perf_early_redirect(perf_early_redirect),
      .perf_prefetch_hit  (perf_prefetch_hit)
  );

endmodule
