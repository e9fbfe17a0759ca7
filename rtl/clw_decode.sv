// Six decoders behind the instruction buffer, with AMO cracking and fusion.
module clw_decode
  import clw_pkg::*;
  import clw_decode_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // PREDECODE
    input clw_slot_count_t pd_dec_count,
    input clw_pd_inst_t [PD_SLOTS-1:0] pd_dec_inst,
    output logic dec_pd_ready,
    output logic dec_pd_stop,
    output logic dec_pd_drained,

    // MICRO-OP QUEUE
    output logic [UOP_LANES-1:0] dec_uopq_valid,
    output clw_uop_t [UOP_LANES-1:0] dec_uopq_uop,
    input logic uopq_dec_ready,

    // RECOVERY
    input logic rec_ifu_kill
);

  localparam int unsigned LANE_SUM_WIDTH = 4;  // up to 12 micro-ops from six AMOs

  // INSTRUCTION BUFFER
  logic [IBUF_COUNT_WIDTH-1:0] ibuf_count;
  clw_pd_select_t [DECODE_WIDTH-1:0] ibuf_head_select;
  clw_pd_inst_t [DECODE_WIDTH-1:0] ibuf_head_inst;
  logic [IBUF_COUNT_WIDTH-1:0] pop_count;
  logic stopped_q;  // an exception micro-op went out, wait for a kill
  logic ibuf_clear;

  // The predecode slot count is registered, so ready only needs the count.
  assign dec_pd_ready = stopped_q || (ibuf_count <= IBUF_COUNT_WIDTH'(IBUF_ENTRIES - PD_SLOTS));

  clw_decode_buffer u_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .buf_clear(ibuf_clear || stopped_q),
      .buf_push_count(pd_dec_count),
      .buf_push_inst(pd_dec_inst),
      .buf_pop_count(pop_count),
      .buf_head_select(ibuf_head_select),
      .buf_head_inst(ibuf_head_inst),
      .buf_count(ibuf_count)
  );

  // SELECTION FIELDS
  logic [DECODE_WIDTH-1:0] lane_avail;
  logic [DECODE_WIDTH-1:0] lane_eob;
  logic [DECODE_WIDTH-1:0] lane_cracked;
  clw_fusion_e [DECODE_WIDTH-1:0] lane_fuse_head;
  clw_fusion_e [DECODE_WIDTH-1:0] lane_fuse_tail;
  logic [DECODE_WIDTH-1:0][4:0] lane_rd_index;
  logic [DECODE_WIDTH-1:0][4:0] lane_rs1_index;

  for (genvar lane = 0; lane < DECODE_WIDTH; lane++) begin : g_lane
    clw_pd_select_t head;

    assign head = ibuf_head_select[lane];
    assign lane_avail[lane] = (ibuf_count > IBUF_COUNT_WIDTH'(lane));
    assign lane_eob[lane] = head.eob;
    assign lane_cracked[lane] = head.hint.cracked && !head.exc_valid;
    assign lane_fuse_head[lane] = head.exc_valid ? FUSE_NONE : head.hint.fuse_head;
    assign lane_fuse_tail[lane] = head.exc_valid ? FUSE_NONE : head.hint.fuse_tail;
    assign lane_rd_index[lane] = head.hint.rd;
    assign lane_rs1_index[lane] = head.hint.rs1;
  end

  // FUSION
  logic [DECODE_WIDTH-1:0] fuse_pair;  // lane and the next one form a pair
  logic [DECODE_WIDTH-1:0] fuse_second;
  logic [DECODE_WIDTH-1:0] hold_head;

  always_comb begin
    fuse_pair   = '0;
    fuse_second = '0;
    for (int unsigned lane = 0; lane + 1 < DECODE_WIDTH; lane++) begin
      if (lane_avail[lane+1] && !lane_eob[lane] && !fuse_second[lane] &&
          (lane_fuse_head[lane] != FUSE_NONE) &&
          (lane_fuse_tail[lane+1] == lane_fuse_head[lane]) &&
          (lane_rd_index[lane+1] == lane_rd_index[lane]) &&
          (lane_rs1_index[lane+1] == lane_rd_index[lane])) begin
        fuse_pair[lane] = 1'b1;
        fuse_second[lane+1] = 1'b1;
      end
    end
  end

  // A possible pair head waits until its successor is visible, so the split
  // of a group over cycles never changes what fuses.
  for (genvar lane = 0; lane < DECODE_WIDTH; lane++) begin : g_hold
    if (lane + 1 < DECODE_WIDTH) begin : g_inner
      assign hold_head[lane] = (lane_fuse_head[lane] != FUSE_NONE) && !lane_eob[lane] &&
          !lane_avail[lane+1];
    end else begin : g_last
      assign hold_head[lane] = (lane_fuse_head[lane] != FUSE_NONE) && !lane_eob[lane];
    end
  end

  // RUN SELECTION
  // Illegal instructions are only found by the decoders a cycle later, so a
  // run may reach past one. Decode drops the rest of the run and clears the
  // buffer when it sends the exception micro-op.
  logic [DECODE_WIDTH-1:0][LANE_SUM_WIDTH-1:0] lane_uops;
  logic [DECODE_WIDTH-1:0][LANE_SUM_WIDTH-1:0] lane_first;  // output lane of the first micro-op
  logic [DECODE_WIDTH-1:0] lane_take;
  logic output_free;
  logic stage_free;  // the decode stage can take a new run

  assign output_free = !(|dec_uopq_valid) || uopq_dec_ready;

  always_comb begin
    logic [LANE_SUM_WIDTH-1:0] sum;
    logic open;
    sum  = '0;
    open = stage_free && !stopped_q;
    for (int unsigned lane = 0; lane < DECODE_WIDTH; lane++) begin
      lane_uops[lane] = fuse_second[lane] ? 4'd0 : (lane_cracked[lane] ? 4'd2 : 4'd1);
      lane_first[lane] = sum;
      open = open && lane_avail[lane] && !(hold_head[lane] && !fuse_pair[lane]) &&
          (sum + lane_uops[lane] <= LANE_SUM_WIDTH'(UOP_LANES));
      lane_take[lane] = open;
      if (open) begin
        sum = sum + lane_uops[lane];
      end
    end
  end

  always_comb begin
    pop_count = '0;
    for (int unsigned lane = 0; lane < DECODE_WIDTH; lane++) begin
      pop_count = pop_count + IBUF_COUNT_WIDTH'(lane_take[lane]);
    end
  end

  // DECODE STAGE REGISTER
  logic stage_valid_q;
  clw_pd_inst_t [DECODE_WIDTH-1:0] stage_inst_q;
  logic [DECODE_WIDTH-1:0] stage_take_q;
  logic [DECODE_WIDTH-1:0][LANE_SUM_WIDTH-1:0] stage_first_q;
  logic [DECODE_WIDTH-1:0] stage_pair_q;
  logic [DECODE_WIDTH-1:0] stage_second_q;
  logic [DECODE_WIDTH-1:0] stage_cracked_q;
  logic take_exception;

  assign stage_free = !stage_valid_q || output_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
    end else if (rec_ifu_kill || take_exception) begin
      stage_valid_q <= 1'b0;
    end else if (stage_free) begin
      stage_valid_q <= lane_take[0];
    end
  end

  always_ff @(posedge clk) begin
    if (stage_free) begin
      stage_inst_q <= ibuf_head_inst;
      stage_take_q <= lane_take;
      stage_first_q <= lane_first;
      stage_pair_q <= fuse_pair;
      stage_second_q <= fuse_second;
      stage_cracked_q <= lane_cracked;
    end
  end

  // DECODER LANES
  clw_uop_t [DECODE_WIDTH-1:0] lane_uop;
  clw_uop_t [DECODE_WIDTH-1:0] lane_uop_second;
  logic [DECODE_WIDTH-1:0] decoder_cracked;  // read by the checker only
  logic [DECODE_WIDTH-1:0] lane_exception;

  for (genvar lane = 0; lane < DECODE_WIDTH; lane++) begin : g_decoder
    clw_decoder u_decoder (
        .dec_inst(stage_inst_q[lane]),
        .dec_uop(lane_uop[lane]),
        .dec_uop_second(lane_uop_second[lane]),
        .dec_cracked(decoder_cracked[lane]),
        .dec_exception(lane_exception[lane])
    );
  end

  // EXCEPTION CUT
  logic [DECODE_WIDTH-1:0] lane_keep;  // taken and not behind an exception
  logic stage_exception;

  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int unsigned lane = 0; lane < DECODE_WIDTH; lane++) begin
      lane_keep[lane] = stage_take_q[lane] && !seen;
      seen = seen || (stage_take_q[lane] && lane_exception[lane]);
    end
    stage_exception = stage_valid_q && seen;
  end

  assign take_exception = stage_exception && output_free;
  assign ibuf_clear = rec_ifu_kill || take_exception;

  // FUSED MICRO-OPS
  clw_uop_t [DECODE_WIDTH-1:0] fused_uop;

  for (genvar lane = 0; lane < DECODE_WIDTH; lane++) begin : g_fused
    if (lane + 1 < DECODE_WIDTH) begin : g_pair
      always_comb begin
        fused_uop[lane] = lane_uop[lane];
        fused_uop[lane].offset = stage_inst_q[lane+1].offset;
        fused_uop[lane].eob = stage_inst_q[lane+1].eob;
        fused_uop[lane].inst_count = 2'd2;
        fused_uop[lane].fusion = stage_inst_q[lane].hint.fuse_head;
        // The head's U immediate has zero low bits, so the sum only
        // decrements the upper part when the tail's I immediate is negative.
        fused_uop[lane].imm = {
          lane_uop[lane].imm[XLEN-1:12] + {(XLEN - 12) {lane_uop[lane+1].imm[11]}},
          lane_uop[lane+1].imm[11:0]
        };
        if (stage_inst_q[lane].hint.fuse_head == FUSE_AUIPC_JALR) begin
          fused_uop[lane].uop_class = UC_JUMP;
          fused_uop[lane].cti_kind = lane_uop[lane+1].cti_kind;
          fused_uop[lane].pred_taken = lane_uop[lane+1].pred_taken;
          fused_uop[lane].pred_target = lane_uop[lane+1].pred_target;
        end
      end
    end else begin : g_none
      assign fused_uop[lane] = lane_uop[lane];
    end
  end

  // FEEDBACK TO PREDECODE
  // Drained means every buffered record has been through the decoders
  // without an exception. A fusion head left alone at the end of the buffer
  // counts as drained, because its successor only arrives with the next
  // block and a lui or auipc never becomes an exception micro-op.
  logic buffer_drained;
  logic stage_drained;

  assign buffer_drained = (pop_count == '0) &&
      ((ibuf_count == '0) || ((ibuf_count == IBUF_COUNT_WIDTH'(1)) && hold_head[0]));
  assign stage_drained = !stage_valid_q || (output_free && !stage_exception);
  assign dec_pd_stop = stopped_q;
  assign dec_pd_drained = !stopped_q && buffer_drained && stage_drained;

  // LANE PACKING
  // Each output lane picks one decoder lane, and the store half of an AMO
  // differs from its load half in a few fields only.
  clw_uop_t [DECODE_WIDTH-1:0] lane_out;
  logic [UOP_LANES-1:0] pack_valid;
  logic [UOP_LANES-1:0][2:0] pack_source;
  logic [UOP_LANES-1:0] pack_second;
  clw_uop_t [UOP_LANES-1:0] pack_uop;

  for (genvar lane = 0; lane < DECODE_WIDTH; lane++) begin : g_out
    assign lane_out[lane] = stage_pair_q[lane] ? fused_uop[lane] : lane_uop[lane];
  end

  always_comb begin
    pack_valid  = '0;
    pack_source = '0;
    pack_second = '0;
    for (int unsigned out = 0; out < UOP_LANES; out++) begin
      for (int unsigned lane = 0; lane < DECODE_WIDTH; lane++) begin
        if (lane_keep[lane] && !stage_second_q[lane]) begin
          if (stage_first_q[lane] == LANE_SUM_WIDTH'(out)) begin
            pack_valid[out]  = 1'b1;
            pack_source[out] = 3'(lane);
          end
          if (stage_cracked_q[lane] && (stage_first_q[lane] + 4'd1 == LANE_SUM_WIDTH'(out))) begin
            pack_valid[out]  = 1'b1;
            pack_source[out] = 3'(lane);
            pack_second[out] = 1'b1;
          end
        end
      end
    end

    for (int unsigned out = 0; out < UOP_LANES; out++) begin
      pack_uop[out] = lane_out[pack_source[out]];
      if (pack_second[out]) begin
        pack_uop[out].uop_class  = UC_AMO_STORE;
        pack_uop[out].inst_count = 2'd0;
        pack_uop[out].eob        = lane_uop_second[pack_source[out]].eob;
        pack_uop[out].rd         = lane_uop_second[pack_source[out]].rd;
        pack_uop[out].rs2        = lane_uop_second[pack_source[out]].rs2;
      end
      if (!pack_valid[out]) begin
        pack_uop[out] = '0;
      end
    end
  end

  // STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stopped_q <= 1'b0;
      dec_uopq_valid <= '0;
    end else begin
      if (rec_ifu_kill) begin
        stopped_q <= 1'b0;
      end else if (take_exception) begin
        stopped_q <= 1'b1;
      end

      if (rec_ifu_kill) begin
        dec_uopq_valid <= '0;
      end else if (output_free) begin
        dec_uopq_valid <= stage_valid_q ? pack_valid : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (output_free) begin
      dec_uopq_uop <= pack_uop;
    end
  end

endmodule
