// Memory image, page tables and translation rules of the I-cache testbench.
// Hash and translation functions read only some bits of their arguments.
/* verilator lint_off UNUSEDSIGNAL */
package tb_icache_pkg;
  import clw_pkg::*;

  // HASH
  function automatic logic [63:0] mix(logic [63:0] x);
    logic [63:0] z;
    z = x + 64'h9e37_79b9_7f4a_7c15;
    z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
    return z ^ (z >> 31);
  endfunction

  // MEMORY IMAGE
  // Every halfword is a hash of its address and the image generation, so a
  // new generation changes every byte.
  function automatic logic [15:0] mem_halfword(clw_paddr_t pa, int unsigned generation);
    return 16'(mix({17'(generation), pa[PA_WIDTH-1:1]} ^ 64'h5bd1_e995));
  endfunction

  function automatic logic [AXI_DATA_WIDTH-1:0] mem_beat(clw_paddr_t pa, int unsigned generation);
    logic [AXI_DATA_WIDTH-1:0] beat;
    for (int unsigned h = 0; h < AXI_DATA_WIDTH / 16; h++) begin
      beat[h*16+:16] = mem_halfword({pa[PA_WIDTH-1:4], 4'b0} + clw_paddr_t'(2 * h), generation);
    end
    return beat;
  endfunction

  function automatic logic [BLOCK_BYTES*8-1:0] mem_window(clw_paddr_t pa, int unsigned generation);
    logic [BLOCK_BYTES*8-1:0] window;
    for (int unsigned h = 0; h < BLOCK_HALFWORDS; h++) begin
      window[h*16+:16] = mem_halfword({pa[PA_WIDTH-1:5], 5'b0} + clw_paddr_t'(2 * h), generation);
    end
    return window;
  endfunction

  // Lines whose fill returns an error on one beat.
  function automatic logic error_line(clw_paddr_t pa, logic enabled);
    return enabled && (mix({22'b0, pa[PA_WIDTH-1:6]} ^ 64'h77) % 17 == 0);
  endfunction

  // PAGE TABLES
  typedef struct {
    logic [3:0] mode;
    logic [ASID_WIDTH-1:0] asid;
    logic [1:0] level;
    logic [VPN_WIDTH-1:0] vpn;  // any address of the page
    clw_ptw_resp_t resp;
  } mapping_t;

  function automatic logic [VPN_WIDTH-1:0] page_mask(logic [1:0] level);
    return {VPN_WIDTH{1'b1}} << (9 * int'(level));
  endfunction

  function automatic logic [1:0] default_level(logic [3:0] mode, logic [VPN_WIDTH-1:0] vpn);
    if (mode == SATP_MODE_SV48) return vpn[28:27];
    return (vpn[19:18] == 2'd3) ? 2'd0 : vpn[19:18];
  endfunction

  // Default walk result, used for every page that no explicit mapping names.
  function automatic clw_ptw_resp_t default_walk(logic [3:0] mode, logic [ASID_WIDTH-1:0] asid,
                                                 logic [VPN_WIDTH-1:0] vpn, int unsigned version);
    clw_ptw_resp_t resp;
    logic [1:0] level;
    logic [VPN_WIDTH-1:0] base;
    logic [63:0] shape;
    logic [63:0] bits;
    level = default_level(mode, vpn);
    base = vpn & page_mask(level);
    shape = mix({24'b0, mode, base});
    resp = '0;
    resp.level = level;
    resp.g = shape[1:0] == 2'b00;
    bits = mix({8'(version), resp.g ? 16'b0 : asid, mode, base} ^ 64'h1234_5678);
    resp.ppn = {8'b0, bits[35:0] & page_mask(level)};
    resp.u = bits[40];
    resp.x = bits[46:41] != 0;
    resp.a = bits[52:47] != 0;
    resp.r = 1'b1;
    resp.d = bits[53];
    resp.page_fault = bits[59:54] == 0;
    resp.access_fault = bits[63:60] == 0 && bits[39:38] == 0;
    if (bits[37:36] == 2'b11 && bits[57:55] == 0) resp.ppn[PPN_WIDTH-1] = 1'b1;
    return resp;
  endfunction

  // TRANSLATION RULES
  typedef struct packed {
    logic exc_valid;
    clw_exc_cause_e exc_cause;
    clw_paddr_t pa;
  } xlate_t;

  function automatic logic translating(clw_priv_e priv, clw_satp_t satp);
    return priv != PRIV_M && (satp.mode == SATP_MODE_SV39 || satp.mode == SATP_MODE_SV48);
  endfunction

  function automatic logic canonical(clw_pc_t va, logic [3:0] mode);
    if (mode == SATP_MODE_SV39) return va[63:39] == {25{va[38]}};
    return va[63:48] == {16{va[47]}};
  endfunction

  // Checks of one walk result for a fetch at va.
  function automatic xlate_t apply_leaf(clw_pc_t va, clw_priv_e priv, clw_ptw_resp_t resp);
    xlate_t result;
    logic [VPN_WIDTH-1:0] mask;
    result = '0;
    mask   = page_mask(resp.level);
    if (resp.page_fault) begin
      result.exc_valid = 1'b1;
      result.exc_cause = EXC_INST_PAGE_FAULT;
    end else if (resp.access_fault) begin
      result.exc_valid = 1'b1;
      result.exc_cause = EXC_INST_ACCESS_FAULT;
    end else if (!resp.x || !resp.a || (priv == PRIV_U && !resp.u) || (priv == PRIV_S && resp.u)) begin
      result.exc_valid = 1'b1;
      result.exc_cause = EXC_INST_PAGE_FAULT;
    end else if (resp.ppn[PPN_WIDTH-1:VPN_WIDTH] != 0) begin
      result.exc_valid = 1'b1;
      result.exc_cause = EXC_INST_ACCESS_FAULT;
    end else begin
      result.pa = {(resp.ppn[VPN_WIDTH-1:0] & mask) | (va[47:12] & ~mask), va[11:0]};
    end
    return result;
  endfunction

endpackage
