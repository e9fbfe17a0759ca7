// Lane packing, back-pressure and buffer checks bound into clw_decode.
module clw_decode_checker
  import clw_pkg::*;
  import clw_decode_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input clw_slot_count_t pd_dec_count,
    input logic dec_pd_ready,
    input logic [UOP_LANES-1:0] dec_uopq_valid,
    input clw_uop_t [UOP_LANES-1:0] dec_uopq_uop,
    input logic uopq_dec_ready,
    input logic rec_ifu_kill,
    input logic [IBUF_COUNT_WIDTH-1:0] ibuf_count,
    input logic stopped_q,
    input logic stage_valid_q,
    input logic [DECODE_WIDTH-1:0] stage_take_q,
    input logic [DECODE_WIDTH-1:0] stage_cracked_q,
    input logic [DECODE_WIDTH-1:0] decoder_cracked,
    input logic [DECODE_WIDTH-1:0] lane_exception
);

  // disable iff samples the asynchronous reset, which the linter counts as a
  // synchronous use of rst_n.
  /* verilator lint_off SYNCASYNCNET */

  // LANES
  assert property (@(posedge clk) disable iff (!rst_n)
    (dec_uopq_valid & (dec_uopq_valid + UOP_LANES'(1))) == '0)
  else $error("decode lanes are not packed from lane 0: %b", dec_uopq_valid);

  assert property (@(posedge clk) disable iff (!rst_n)
    (|dec_uopq_valid) && !uopq_dec_ready && !rec_ifu_kill |=>
      (dec_uopq_valid == $past(
      dec_uopq_valid
  )) && (dec_uopq_uop == $past(
      dec_uopq_uop
  )))
  else $error("decode changed its lanes while the queue was not ready");

  assert property (@(posedge clk) disable iff (!rst_n) rec_ifu_kill |=> dec_uopq_valid == '0)
  else $error("decode presents micro-ops after a kill");

  // The store half of an AMO never waits a cycle behind its load half.
  for (genvar lane = 0; lane < UOP_LANES; lane++) begin : g_lane
    if (lane + 1 < UOP_LANES) begin : g_amo
      assert property (@(posedge clk) disable iff (!rst_n)
        dec_uopq_valid[lane] && (dec_uopq_uop[lane].uop_class == UC_AMO_LOAD) |->
          dec_uopq_valid[lane+1] && (dec_uopq_uop[lane+1].uop_class == UC_AMO_STORE))
      else $error("AMO halves split at lane %0d", lane);
    end else begin : g_last
      assert property (@(posedge clk) disable iff (!rst_n)
        dec_uopq_valid[lane] |-> dec_uopq_uop[lane].uop_class != UC_AMO_LOAD)
      else $error("AMO load half in the last lane");
    end

    assert property (@(posedge clk) disable iff (!rst_n)
      dec_uopq_valid[lane] && dec_uopq_uop[lane].exc_valid |->
        dec_uopq_uop[lane].eob && ((lane + 1 == UOP_LANES) || !dec_uopq_valid[(lane+1)%UOP_LANES]))
    else $error("micro-op after an exception in lane %0d", lane);
  end

  // INSTRUCTION BUFFER
  assert property (@(posedge clk) disable iff (!rst_n)
    ibuf_count <= IBUF_COUNT_WIDTH'(IBUF_ENTRIES))
  else $error("instruction buffer overflow: %0d", ibuf_count);

  assert property (@(posedge clk) disable iff (!rst_n) pd_dec_count <= 5'(PD_SLOTS))
  else $error("predecode wrote %0d records", pd_dec_count);

  assert property (@(posedge clk) disable iff (!rst_n) (pd_dec_count != '0) |-> dec_pd_ready)
  else $error("predecode wrote while the buffer was not ready");

  assert property (@(posedge clk) disable iff (!rst_n) stopped_q |-> ibuf_count == '0)
  else $error("instruction buffer holds records after an exception");

  // SELECTION HINTS
  // The run selection counted micro-ops from the predecode hint, so the
  // decoders must crack exactly the lanes that the hint marked.
  assert property (@(posedge clk) disable iff (!rst_n)
    stage_valid_q |-> ((stage_take_q & ~lane_exception & (stage_cracked_q ^ decoder_cracked)) == '0))
  else
    $error(
        "selection hint and decoder disagree on cracking: hint %b, decoder %b",
        stage_cracked_q,
        decoder_cracked
    );

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind clw_decode clw_decode_checker u_decode_checker (
    .clk(clk),
    .rst_n(rst_n),
    .pd_dec_count(pd_dec_count),
    .dec_pd_ready(dec_pd_ready),
    .dec_uopq_valid(dec_uopq_valid),
    .dec_uopq_uop(dec_uopq_uop),
    .uopq_dec_ready(uopq_dec_ready),
    .rec_ifu_kill(rec_ifu_kill),
    .ibuf_count(ibuf_count),
    .stopped_q(stopped_q),
    .stage_valid_q(stage_valid_q),
    .stage_take_q(stage_take_q),
    .stage_cracked_q(stage_cracked_q),
    .decoder_cracked(decoder_cracked),
    .lane_exception(lane_exception)
);
