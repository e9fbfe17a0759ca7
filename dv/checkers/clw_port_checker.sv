// Back-end port rules and top-level handshakes of the front end.
module clw_port_checker
  import clw_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ifu_init_done,

    input logic [RENAME_LANES-1:0] rename_valid,
    input clw_uop_t [RENAME_LANES-1:0] rename_uop,
    input logic rename_ready,
    input clw_resolve_t [RESOLVE_PORTS-1:0] resolve,
    input clw_retire_t [RETIRE_LANES-1:0] retire,
    input logic flush_valid,

    input logic axi_arvalid,
    input logic axi_arready,
    input logic [AXI_ID_WIDTH-1:0] axi_arid,
    input clw_paddr_t axi_araddr,
    input logic [7:0] axi_arlen,
    input logic [2:0] axi_arsize,
    input logic [1:0] axi_arburst,
    input logic axi_rvalid,
    input logic axi_rready,
    input logic [AXI_ID_WIDTH-1:0] axi_rid,
    input logic [1:0] axi_rresp,
    input logic axi_rlast,

    input logic ptw_req_valid,
    input logic ptw_req_ready,
    input clw_ptw_req_t ptw_req,
    input logic ptw_resp_valid
);

  localparam int unsigned IDS = 1 << AXI_ID_WIDTH;

  typedef struct packed {
    clw_ftq_idx_t ftq_idx;
    clw_offset_t offset;
    logic eob;
    logic cti;
    logic exception;
    logic resolved;
  } held_uop_t;

  // Reset is flopped so that the bound unit's reset lint rule sees no synchronous use of rst_n.
  logic active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // KILL
  logic kill;
  logic [RESOLVE_PORTS-1:0] mispredict;
  logic backend_any;

  for (genvar port = 0; port < RESOLVE_PORTS; port++) begin : g_mispredict
    assign mispredict[port] = resolve[port].valid && resolve[port].mispredict;
  end

  assign kill = flush_valid || |mispredict;

  always_comb begin
    backend_any = flush_valid;
    for (int port = 0; port < RESOLVE_PORTS; port++) begin
      backend_any |= resolve[port].valid;
    end
    for (int lane = 0; lane < RETIRE_LANES; lane++) begin
      backend_any |= retire[lane].valid;
    end
  end

  // RENAME HANDSHAKE
  rename_contiguous :
  assert property (@(posedge clk) disable iff (!active_q)
      (rename_valid & (rename_valid + 1'b1)) == '0)
  else $error("rename lanes not contiguous from lane 0: %b", rename_valid);

  rename_after_init :
  assert property (@(posedge clk) disable iff (!active_q) |rename_valid |-> ifu_init_done)
  else $error("rename valid before the init sweep ended");

  rename_quiet_after_kill :
  assert property (@(posedge clk) disable iff (!active_q) kill |=> rename_valid == '0)
  else $error("rename valid in the cycle after a mispredict or flush");

  for (genvar lane = 0; lane < RENAME_LANES; lane++) begin : g_rename_hold
    rename_hold :
    assert property (@(posedge clk) disable iff (!active_q)
        rename_valid[lane] && !rename_ready && !kill |=> rename_valid[lane] && $stable(
        rename_uop[lane]
    ))
    else $error("rename lane %0d changed or dropped before ready", lane);
  end

  // EXCEPTION MICRO-OPS
  // Interface, Exceptions: after an exception micro-op nothing more is
  // fetched on its path until a flush or a mispredict older than it. The
  // lanes of the cycle that brings the flush or mispredict are still on that
  // path, so they must be empty as well.
  logic [RENAME_LANES-1:0] rename_exception;
  logic exception_wait_q;  // set from the procedural list below

  for (genvar lane = 0; lane < RENAME_LANES; lane++) begin : g_exception
    localparam logic [RENAME_LANES-1:0] YOUNGER = ~RENAME_LANES'((1 << (lane + 1)) - 1);

    assign rename_exception[lane] = rename_valid[lane] && rename_uop[lane].exc_valid;

    exception_last_lane :
    assert property (@(posedge clk) disable iff (!active_q)
        rename_exception[lane] |-> (rename_valid & YOUNGER) == '0)
    else $error("rename lane after the exception micro-op in lane %0d is valid", lane);
  end

  exception_ends_path :
  assert property (@(posedge clk) disable iff (!active_q) exception_wait_q |-> rename_valid == '0)
  else $error("rename valid after an exception micro-op, before a flush or an older mispredict");

  // BACK-END QUIET DURING THE SWEEP
  backend_after_init :
  assert property (@(posedge clk) disable iff (!active_q) backend_any |-> ifu_init_done)
  else $error("resolution, retirement or flush sent during the init sweep");

  // AXI AR
  logic [IDS-1:0] ar_outstanding_q;
  logic [IDS-1:0][1:0] r_beats_q;
  logic ar_fire;
  logic r_fire;

  assign ar_fire = axi_arvalid && axi_arready;
  assign r_fire  = axi_rvalid && axi_rready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_outstanding_q <= '0;
      r_beats_q <= '0;
    end else begin
      if (r_fire) begin
        r_beats_q[axi_rid] <= r_beats_q[axi_rid] + 2'd1;
      end
      if (r_fire && axi_rlast) begin
        ar_outstanding_q[axi_rid] <= 1'b0;
      end
      if (ar_fire) begin
        ar_outstanding_q[axi_arid] <= 1'b1;
      end
    end
  end

  ar_stable :
  assert property (@(posedge clk) disable iff (!active_q)
      axi_arvalid && !axi_arready |=> axi_arvalid && $stable(
      {axi_arid, axi_araddr, axi_arlen, axi_arsize, axi_arburst}
  ))
  else $error("AR changed or dropped before arready");

  ar_wrap_line :
  assert property (@(posedge clk) disable iff (!active_q)
      axi_arvalid |-> axi_arlen == 8'd3 && axi_arsize == 3'd4 && axi_arburst == 2'b10
      && axi_araddr[3:0] == 4'd0)
  else $error("AR 0x%0h is not a wrapping burst of 4 beats of 16 bytes", axi_araddr);

  ar_id_free :
  assert property (@(posedge clk) disable iff (!active_q) axi_arvalid |-> !ar_outstanding_q[axi_arid])
  else $error("ARID %0d reused before its last beat", axi_arid);

  ar_after_init :
  assert property (@(posedge clk) disable iff (!active_q) axi_arvalid |-> ifu_init_done)
  else $error("ARVALID before the init sweep ended");

  r_ready_high :
  assert property (@(posedge clk) disable iff (!active_q) axi_rready)
  else $error("RREADY low after reset");

  r_expected :
  assert property (@(posedge clk) disable iff (!active_q) axi_rvalid |-> ar_outstanding_q[axi_rid])
  else $error("R beat for ID %0d with no burst outstanding", axi_rid);

  r_last_fourth :
  assert property (@(posedge clk) disable iff (!active_q)
      axi_rvalid |-> axi_rlast == (r_beats_q[axi_rid] == 2'd3))
  else $error("RLAST does not mark the fourth beat of ID %0d", axi_rid);

  r_resp_known :
  assert property (@(posedge clk) disable iff (!active_q) axi_rvalid |-> !$isunknown(axi_rresp))
  else $error("RRESP unknown");

  // L2 TLB
  logic ptw_outstanding_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ptw_outstanding_q <= 1'b0;
    end else if (ptw_req_valid && ptw_req_ready) begin
      ptw_outstanding_q <= 1'b1;
    end else if (ptw_resp_valid) begin
      ptw_outstanding_q <= 1'b0;
    end
  end

  ptw_stable :
  assert property (@(posedge clk) disable iff (!active_q)
      ptw_req_valid && !ptw_req_ready |=> ptw_req_valid && $stable(
      ptw_req
  ))
  else $error("L2 TLB request changed or dropped before ready");

  ptw_one_outstanding :
  assert property (@(posedge clk) disable iff (!active_q)
      ptw_outstanding_q |-> !(ptw_req_valid && ptw_req_ready))
  else $error("second L2 TLB request accepted while one is outstanding");

  ptw_resp_expected :
  assert property (@(posedge clk) disable iff (!active_q)
      ptw_resp_valid |-> ptw_outstanding_q && !(ptw_req_valid && ptw_req_ready))
  else $error("L2 TLB response with no request outstanding");

  ptw_after_init :
  assert property (@(posedge clk) disable iff (!active_q) ptw_req_valid |-> ifu_init_done)
  else $error("L2 TLB request before the init sweep ended");

  // MICRO-OPS HELD BY THE BACK END
  // Every micro-op accepted outside a kill cycle is held until it retires,
  // a mispredict older than it is sent, or a flush. Resolutions and
  // retirements are matched against this list in the order the interface
  // applies them: resolutions see the list before the cycle's retirements.
  held_uop_t held_q[$];

  function automatic int find_held(clw_ftq_idx_t ftq_idx, clw_offset_t offset);
    for (int position = 0; position < held_q.size(); position++) begin
      if (held_q[position].cti && held_q[position].ftq_idx == ftq_idx
          && held_q[position].offset == offset) begin
        return position;
      end
    end
    return -1;
  endfunction

  // The list is testbench state with no hardware meaning, so it is updated
  // with blocking assignments in program order.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    int position[RESOLVE_PORTS];
    int cut;
    int retired;
    int exception_at;

    if (!active_q) begin
      held_q.delete();
      exception_wait_q <= 1'b0;
    end else begin

      exception_at = -1;
      for (int held = held_q.size() - 1; held >= 0; held--) begin
        if (held_q[held].exception) exception_at = held;
      end

      // Resolutions
      cut = -1;
      for (int port = 0; port < RESOLVE_PORTS; port++) begin
        position[port] = -1;
        if (resolve[port].valid) begin
          position[port] = find_held(resolve[port].ftq_idx, resolve[port].offset);
          resolve_held :
          assert (position[port] >= 0)
          else
            $error(
                "port %0d resolves ftq %0d offset %0d, which is retired, dropped or was never delivered",
                port,
                resolve[port].ftq_idx,
                resolve[port].offset
            );
        end
        if (mispredict[port] && position[port] >= 0 && (cut < 0 || position[port] < cut)) begin
          cut = position[port];
        end
      end
      // A younger resolution of the same cycle is on the wrong path of the
      // older mispredict and is dropped with it.
      for (int port = 0; port < RESOLVE_PORTS; port++) begin
        if (position[port] >= 0) begin
          held_q[position[port]].resolved = 1'b1;
        end
      end

      // Retirements
      retired = 0;
      for (int lane = 0; lane < RETIRE_LANES; lane++) begin
        if (retire[lane].valid) begin
          retire_in_order :
          assert (retired < held_q.size() && held_q[retired].ftq_idx == retire[lane].ftq_idx
                  && held_q[retired].offset == retire[lane].offset
                  && held_q[retired].eob == retire[lane].eob)
          else
            $error(
                "retire lane %0d (ftq %0d, offset %0d, eob %0b) is not the oldest held micro-op",
                lane,
                retire[lane].ftq_idx,
                retire[lane].offset,
                retire[lane].eob
            );
          if (retired < held_q.size()) begin
            retire_resolved :
            assert (!held_q[retired].cti || held_q[retired].resolved)
            else
              $error(
                  "retire lane %0d retires a control transfer that was never resolved (ftq %0d, offset %0d)",
                  lane,
                  retire[lane].ftq_idx,
                  retire[lane].offset
              );
            retire_not_younger :
            assert (cut < 0 || retired <= cut)
            else $error("retire lane %0d retires a micro-op younger than a mispredict", lane);
          end
          retired++;
        end
      end
      for (int count = 0; count < retired && held_q.size() > 0; count++) begin
        void'(held_q.pop_front());
      end

      // Flush and mispredict drop younger micro-ops. The mispredicting
      // micro-op may itself have retired in this cycle.
      if (flush_valid) begin
        held_q.delete();
      end else if (cut >= 0) begin
        while (held_q.size() > 0 && held_q.size() > cut + 1 - retired) begin
          void'(held_q.pop_back());
        end
      end

      // The wait ends with a flush or with a mispredict held before the
      // exception micro-op. Once that micro-op has retired only a flush can.
      if (flush_valid || (cut >= 0 && cut < exception_at)) begin
        exception_wait_q <= 1'b0;
      end else if (rename_ready && !kill && rename_exception != '0) begin
        exception_wait_q <= 1'b1;
      end

      // Lanes taken in a kill cycle belong to the old path
      if (rename_ready && !kill) begin
        for (int lane = 0; lane < RENAME_LANES; lane++) begin
          if (rename_valid[lane]) begin
            held_q.push_back(
                '{ftq_idx: rename_uop[lane].ftq_idx, offset: rename_uop[lane].offset,
                eob: rename_uop[lane].eob,
                cti: rename_uop[lane].cti_kind != CTI_NONE && !rename_uop[lane].exc_valid,
                exception: rename_uop[lane].exc_valid, resolved: 1'b0});
          end
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule

bind clw_ifu clw_port_checker u_port_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .ifu_init_done (ifu_init_done),
    .rename_valid  (rename_valid),
    .rename_uop    (rename_uop),
    .rename_ready  (rename_ready),
    .resolve       (resolve),
    .retire        (retire),
    .flush_valid   (flush.valid),
    .axi_arvalid   (axi_arvalid),
    .axi_arready   (axi_arready),
    .axi_arid      (axi_arid),
    .axi_araddr    (axi_araddr),
    .axi_arlen     (axi_arlen),
    .axi_arsize    (axi_arsize),
    .axi_arburst   (axi_arburst),
    .axi_rvalid    (axi_rvalid),
    .axi_rready    (axi_rready),
    .axi_rid       (axi_rid),
    .axi_rresp     (axi_rresp),
    .axi_rlast     (axi_rlast),
    .ptw_req_valid (ptw_req_valid),
    .ptw_req_ready (ptw_req_ready),
    .ptw_req       (ptw_req),
    .ptw_resp_valid(ptw_resp_valid)
);
