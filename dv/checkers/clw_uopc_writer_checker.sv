// Staging, handshake and delivery-order checks bound into clw_uopc_writer.
module clw_uopc_writer_checker
  import clw_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic rec_ifu_kill,
    // The redirect target and the kept flag are not needed here.
    /* verilator lint_off UNUSEDSIGNAL */
    input clw_redirect_t rec_ifu_redirect,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic uopc_wr_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input clw_uopc_block_t uopc_wr_block,
    /* verilator lint_on UNUSEDSIGNAL */
    input clw_ftq_idx_t uopc_wr_idx,
    input clw_ftq_idx_t uopc_wr_fetch_idx,
    input logic [4:0] uopc_wr_count,
    input logic wr_uopc_ready,
    input logic [RENAME_LANES-1:0] wr_uopc_fill_valid,
    input logic [RENAME_LANES-1:0] dec_uopq_valid,
    input clw_uop_t [RENAME_LANES-1:0] dec_uopq_uop,
    input logic [RENAME_LANES-1:0] wr_uopq_valid,
    input clw_uop_rec_t [RENAME_LANES-1:0] wr_uopq_uop,
    input logic uopq_wr_ready,
    input logic [2:0] next_keep,
    input logic [1:0] stage_valid_q,
    input clw_ftq_idx_t [1:0] stage_idx,
    input logic [1:0][4:0] stage_count,
    input logic cache_turn
);

  localparam int unsigned LANES = RENAME_LANES;

  // DELIVERY ORDER
  // Every written micro-op continues the open block, or opens the FTQ entry
  // after the last block that ended. A block is therefore written once.
  logic order_valid_q;
  logic open_q;
  clw_ftq_idx_t idx_q;
  logic order_error;
  logic write_fire;

  assign write_fire = uopq_wr_ready && wr_uopq_valid[0] && !rec_ifu_kill;

  function automatic clw_ftq_idx_t next_idx(input clw_ftq_idx_t idx);
    return (idx == clw_ftq_idx_t'(FTQ_ENTRIES - 1)) ? '0 : idx + 1'b1;
  endfunction

  always_comb begin
    logic known;
    logic open;
    clw_ftq_idx_t idx;
    known = order_valid_q;
    open = open_q;
    idx = idx_q;
    order_error = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (write_fire && wr_uopq_valid[lane]) begin
        if (known && (wr_uopq_uop[lane].ftq_idx != (open ? idx : next_idx(idx)))) begin
          order_error = 1'b1;
        end
        known = 1'b1;
        idx   = wr_uopq_uop[lane].ftq_idx;
        open  = !wr_uopq_uop[lane].eob;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_valid_q <= 1'b0;
      open_q <= 1'b0;
      idx_q <= '0;
    end else if (rec_ifu_kill) begin
      order_valid_q <= 1'b0;
      open_q <= 1'b0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (write_fire && wr_uopq_valid[lane]) begin
          order_valid_q <= 1'b1;
          idx_q <= wr_uopq_uop[lane].ftq_idx;
          open_q <= !wr_uopq_uop[lane].eob;
        end
      end
    end
  end

  /* verilator lint_off SYNCASYNCNET */

  assert property (@(posedge clk) disable iff (!rst_n) !order_error)
  else $error("writer breaks FTQ order or writes a block twice");

  // LANES AND HANDSHAKES
  assert property (@(posedge clk) disable iff (!rst_n) (wr_uopq_valid & (wr_uopq_valid + 1'b1)) == '0)
  else $error("writer lanes are not packed from lane 0");

  assert property (@(posedge clk) disable iff (!rst_n) (dec_uopq_valid & (dec_uopq_valid + 1'b1)) == '0)
  else $error("decode lanes are not packed from lane 0");

  // STAGING
  assert property (@(posedge clk) disable iff (!rst_n) $countones(next_keep) <= 2)
  else $error("staging buffer would hold more than two blocks");

  assert property (@(posedge clk) disable iff (!rst_n) stage_valid_q != 2'b10)
  else $error("staging buffer holds a second block without a head");

  assert property (@(posedge clk) disable iff (!rst_n) uopc_wr_valid |-> $past(wr_uopc_ready))
  else $error("a hit block arrived that the staging buffer had no room for");

  assert property (@(posedge clk) disable iff (!rst_n)
    uopc_wr_valid |-> (uopc_wr_count != '0) && (uopc_wr_count <= 5'(UOPC_BLOCK_UOPS)))
  else $error("a hit block arrived with no or more than 16 micro-ops");

  for (genvar k = 0; k < 2; k++) begin : g_count
    assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid_q[k] |-> (stage_count[k] != '0) && (stage_count[k] <= 5'(UOPC_BLOCK_UOPS)))
    else $error("staging buffer holds a block with no micro-op left or more than 16");
  end

  // QUEUE HANDSHAKE
  assert property (@(posedge clk) disable iff (!rst_n) !uopq_wr_ready |-> wr_uopc_fill_valid == '0)
  else $error("fill lanes carry micro-ops that the queue did not take");

  assert property (@(posedge clk) disable iff (!rst_n) (wr_uopc_fill_valid & ~wr_uopq_valid) == '0)
  else $error("fill lanes carry micro-ops that were not written");

  assert property (@(posedge clk) disable iff (!rst_n) cache_turn |-> wr_uopc_fill_valid == '0)
  else $error("cache micro-ops were handed to the fill buffer");

  // HIT BLOCKS ONCE
  // A hit block enters the staging buffer once and leaves it once, with its
  // eob micro-op, unless a kill or an early redirect drops it. The set of
  // blocks in flight is kept by FTQ entry and must match the staged blocks.
  logic [FTQ_ENTRIES-1:0] flight_q;
  logic [FTQ_ENTRIES-1:0] flight_d;
  logic enter;
  logic enter_again;
  logic leave_unknown;

  function automatic clw_ftq_idx_t age(input clw_ftq_idx_t from, input clw_ftq_idx_t idx);
    return (from >= idx) ? from - idx : from + clw_ftq_idx_t'(FTQ_ENTRIES) - idx;
  endfunction

  assign enter = uopc_wr_valid && !rec_ifu_kill;

  always_comb begin
    flight_d = flight_q;
    enter_again = enter && flight_q[uopc_wr_idx];
    leave_unknown = 1'b0;
    if (enter) flight_d[uopc_wr_idx] = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (write_fire && cache_turn && wr_uopq_valid[lane] && wr_uopq_uop[lane].eob) begin
        if (!flight_d[wr_uopq_uop[lane].ftq_idx]) leave_unknown = 1'b1;
        flight_d[wr_uopq_uop[lane].ftq_idx] = 1'b0;
      end
    end
    if (rec_ifu_redirect.valid && (rec_ifu_redirect.src == REDIRECT_EARLY)) begin
      for (int entry = 0; entry < FTQ_ENTRIES; entry++) begin
        if (age(
                uopc_wr_fetch_idx, clw_ftq_idx_t'(entry)
            ) < age(
                uopc_wr_fetch_idx, rec_ifu_redirect.ftq_idx
            ))
          flight_d[entry] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= '0;
    end else if (rec_ifu_kill) begin
      flight_q <= '0;
    end else begin
      flight_q <= flight_d;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !enter_again)
  else $error("a hit block entered the staging buffer twice");

  assert property (@(posedge clk) disable iff (!rst_n) !leave_unknown)
  else $error("a hit block was written that is not staged");

  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      flight_q
  ) == $countones(
      stage_valid_q
  ))
  else $error("a staged hit block was lost or kept after it was written");

  for (genvar k = 0; k < 2; k++) begin : g_staged
    assert property (@(posedge clk) disable iff (!rst_n) stage_valid_q[k] |-> flight_q[stage_idx[k]])
    else $error("staging buffer holds a block that did not enter it");
  end

  // RECORD RULES
  // The writer keeps only the internal record, so a micro-op that breaks
  // the port rules it relies on would reach rename changed.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic record_ok(input clw_uop_t uop);
    /* verilator lint_on UNUSEDSIGNAL */
    logic imm_ok;
    logic tval_ok;
    imm_ok = uop.imm == XLEN'($signed(uop.imm[UOP_IMM_WIDTH-1:0]));
    if (!uop.exc_valid) tval_ok = uop.exc_tval == '0;
    else if (uop.exc_cause == EXC_ILLEGAL_INST) tval_ok = uop.exc_tval == XLEN'(uop.inst);
    else tval_ok = (uop.exc_tval == uop.pc) || (uop.exc_tval == uop.pc + XLEN'(2));
    return imm_ok && tval_ok && (uop.pred_taken || uop.pred_target == '0);
  endfunction

  logic [LANES-1:0] decoded_ok;
  logic [UOPC_BLOCK_UOPS-1:0] hit_ok;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      decoded_ok[lane] = !dec_uopq_valid[lane] || record_ok(dec_uopq_uop[lane]);
    end
    for (int slot = 0; slot < UOPC_BLOCK_UOPS; slot++) begin
      hit_ok[slot] = (5'(slot) >= uopc_wr_block.count) ||
          (record_ok(uopc_wr_block.uops[slot]) && !uopc_wr_block.uops[slot].exc_valid &&
           (uopc_wr_block.uops[slot].pc[XLEN-1:5] == uopc_wr_block.uops[0].pc[XLEN-1:5]) &&
           (5'(slot) + 5'd1 == uopc_wr_block.count || !uopc_wr_block.uops[slot].pred_taken));
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) &decoded_ok)
  else $error("a decoder micro-op breaks the immediate, trap value or target rule");

  assert property (@(posedge clk) disable iff (!rst_n) uopc_wr_valid |-> &hit_ok)
  else $error("a hit block leaves its window, carries an exception or a target before its end");

  // SOURCE BIT
  logic [LANES-1:0] source_ok;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      source_ok[lane] = !wr_uopq_valid[lane] || (wr_uopq_uop[lane].from_uopc == cache_turn);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) &source_ok)
  else $error("a written micro-op names the wrong source");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind clw_uopc_writer clw_uopc_writer_checker u_clw_uopc_writer_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .rec_ifu_kill      (rec_ifu_kill),
    .rec_ifu_redirect  (rec_ifu_redirect),
    .uopc_wr_valid     (uopc_wr_valid),
    .uopc_wr_block     (uopc_wr_block),
    .uopc_wr_idx       (uopc_wr_block.ftq_idx),
    .uopc_wr_fetch_idx (uopc_wr_fetch_idx),
    .uopc_wr_count     (uopc_wr_block.count),
    .wr_uopc_ready     (wr_uopc_ready),
    .wr_uopc_fill_valid(wr_uopc_fill_valid),
    .dec_uopq_valid    (dec_uopq_valid),
    .dec_uopq_uop      (dec_uopq_uop),
    .wr_uopq_valid     (wr_uopq_valid),
    .wr_uopq_uop       (wr_uopq_uop),
    .uopq_wr_ready     (uopq_wr_ready),
    .next_keep         (next_keep),
    .stage_valid_q     (stage_valid_q),
    .stage_idx         ({stage_q[1].ftq_idx, stage_q[0].ftq_idx}),
    .stage_count       ({stage_q[1].count, stage_q[0].count}),
    .cache_turn        (cache_turn)
);
