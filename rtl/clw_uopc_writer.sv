// Staging buffer and queue writer that merges the cache and decoder paths in FTQ order.
module clw_uopc_writer
  import clw_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic rec_ifu_kill,
    // The redirect target is not needed here.
    /* verilator lint_off UNUSEDSIGNAL */
    input clw_redirect_t rec_ifu_redirect,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic pd_rec_early_valid,

    // MICRO-OP CACHE
    // Hit micro-ops share their block's window, so only the first pc is
    // read whole.
    input logic uopc_wr_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input clw_uopc_block_t uopc_wr_block,
    /* verilator lint_on UNUSEDSIGNAL */
    input clw_ftq_idx_t uopc_wr_fetch_idx,
    output logic wr_uopc_ready,
    output logic [RENAME_LANES-1:0] wr_uopc_fill_valid,
    output clw_uop_t [RENAME_LANES-1:0] wr_uopc_fill_uop,

    // DECODE
    input logic [RENAME_LANES-1:0] dec_uopq_valid,
    input clw_uop_t [RENAME_LANES-1:0] dec_uopq_uop,
    output logic uopq_dec_ready,

    // MICRO-OP QUEUE
    output logic [RENAME_LANES-1:0] wr_uopq_valid,
    output clw_uop_rec_t [RENAME_LANES-1:0] wr_uopq_uop,
    input logic uopq_wr_ready
);

  localparam int unsigned LANES = RENAME_LANES;
  localparam int unsigned SLOTS = UOPC_BLOCK_UOPS;
  localparam int unsigned STAGE_BLOCKS = 2;
  localparam int unsigned SOURCES = STAGE_BLOCKS + 1;  // staged blocks and the block arriving from u1
  localparam int unsigned LANE_WIDTH = $clog2(LANES);
  localparam int unsigned SLOT_WIDTH = $clog2(SLOTS);

  typedef logic [4:0] count_t;
  typedef logic [5:0] run_t;  // up to three blocks of 16

  // A staged block keeps its window, target and FTQ fields once. Its slots
  // hold the micro-ops not yet written, from slot 0.
  typedef struct packed {
    clw_ftq_idx_t ftq_idx;
    logic wait_valid;
    clw_ftq_idx_t wait_idx;
    count_t count;
    logic [XLEN-1:5] window;
    logic taken;
    clw_pc_t target;
    logic [SLOTS-1:0][3:0] position;  // pc bits 4 to 1
    clw_uop_body_t [SLOTS-1:0] body;
  } stage_t;

  function automatic clw_ftq_idx_t back_distance(input clw_ftq_idx_t from, input clw_ftq_idx_t idx);
    return (from >= idx) ? from - idx : from + clw_ftq_idx_t'(FTQ_ENTRIES) - idx;
  endfunction

  // STATE
  stage_t [STAGE_BLOCKS-1:0] stage_q;
  logic [STAGE_BLOCKS-1:0] stage_valid_q;
  logic [STAGE_BLOCKS-1:0] stage_done_q;  // the decoder block it waits for has its eob written
  logic [LANES-1:0] rem_valid_q;
  clw_uop_rec_t [LANES-1:0] rem_q;
  logic last_eob_valid_q;
  clw_ftq_idx_t last_eob_idx_q;
  logic exception_stop_q;  // an exception micro-op was written, wait for a kill

  logic early_hold;

  assign early_hold = pd_rec_early_valid ||
      (rec_ifu_redirect.valid && (rec_ifu_redirect.src == REDIRECT_EARLY));

  // INCOMING BLOCK
  stage_t incoming;

  always_comb begin
    incoming.ftq_idx = uopc_wr_block.ftq_idx;
    incoming.wait_valid = uopc_wr_block.wait_valid;
    incoming.wait_idx = uopc_wr_block.wait_idx;
    incoming.count = uopc_wr_block.count;
    incoming.window = uopc_wr_block.uops[0].pc[XLEN-1:5];
    incoming.taken = 1'b0;
    incoming.target = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      incoming.position[slot] = uopc_wr_block.uops[slot].pc[4:1];
      incoming.body[slot] = clw_uop_body(uopc_wr_block.uops[slot]);
      incoming.taken = incoming.taken | uopc_wr_block.uops[slot].pred_taken;
      incoming.target = incoming.target | uopc_wr_block.uops[slot].pred_target;
    end
  end

  // SOURCES
  stage_t src_block[SOURCES];
  logic [SOURCES-1:0] src_valid;
  logic [SOURCES-1:0] src_wait;
  logic incoming_done;

  assign incoming_done = last_eob_valid_q && (last_eob_idx_q == uopc_wr_block.wait_idx);

  always_comb begin
    for (int k = 0; k < STAGE_BLOCKS; k++) begin
      src_block[k] = stage_q[k];
      src_valid[k] = stage_valid_q[k];
      src_wait[k]  = stage_q[k].wait_valid && !stage_done_q[k];
    end
    src_block[STAGE_BLOCKS] = incoming;
    src_valid[STAGE_BLOCKS] = uopc_wr_valid;
    src_wait[STAGE_BLOCKS]  = uopc_wr_block.wait_valid && !incoming_done;
  end

  // TURN
  // The oldest source decides. A hit block that waits for a decoder block
  // gives the turn to the decoder lanes up to that block's eob. After an
  // exception micro-op neither path writes until the kill, because the
  // micro-op cache goes on taking blocks while decode holds dec_pd_stop and
  // the exception's eob would release a hit block waiting behind it.
  logic first_valid;
  logic first_wait;
  clw_ftq_idx_t first_wait_idx;
  logic cache_turn;

  always_comb begin
    first_valid = 1'b0;
    first_wait = 1'b0;
    first_wait_idx = '0;
    for (int k = SOURCES - 1; k >= 0; k--) begin
      if (src_valid[k]) begin
        first_valid = 1'b1;
        first_wait = src_wait[k];
        first_wait_idx = src_block[k].wait_idx;
      end
    end
  end

  assign cache_turn = first_valid && !first_wait && !early_hold && !exception_stop_q;

  // CACHE RUN
  logic [SOURCES-1:0] chained;
  run_t run_start[SOURCES];
  run_t run_total;
  count_t cache_count;

  always_comb begin
    logic open;
    logic seen;
    open = cache_turn;
    seen = 1'b0;
    run_total = '0;
    for (int k = 0; k < SOURCES; k++) begin
      // A later block joins the run only when no decoder block sits between
      chained[k] = 1'b0;
      if (src_valid[k]) begin
        chained[k] = open && (seen ? !src_block[k].wait_valid : !src_wait[k]);
        open = chained[k];
        seen = 1'b1;
      end
      run_start[k] = run_total;
      if (chained[k]) run_total = run_total + run_t'(src_block[k].count);
    end
    cache_count = (run_total > run_t'(LANES)) ? count_t'(LANES) : count_t'(run_total);
  end

  // CACHE LANES
  // Every source lines its first slots up with the lanes by one rotation of
  // its run start, and each lane then picks one of the three.
  logic [SOURCES-1:0][LANES-1:0] lane_source;
  logic [SOURCES-1:0][LANES-1:0][3:0] lane_position;
  clw_uop_body_t [SOURCES-1:0][LANES-1:0] lane_body;
  logic [SOURCES-1:0][LANES-1:0] lane_eob;
  logic [LANES-1:0] cache_valid;
  clw_uop_rec_t [LANES-1:0] cache_uop;

  for (genvar k = 0; k < SOURCES; k++) begin : g_source
    logic [LANE_WIDTH-1:0] rotation;
    logic [LANE_WIDTH:0][LANES-1:0][3:0] position_stage;
    clw_uop_body_t [LANE_WIDTH:0][LANES-1:0] body_stage;

    assign rotation = run_start[k][LANE_WIDTH-1:0];

    for (genvar lane = 0; lane < LANES; lane++) begin : g_slot
      assign position_stage[0][lane] = src_block[k].position[lane];
      assign body_stage[0][lane] = src_block[k].body[lane];
    end

    for (genvar stage = 0; stage < LANE_WIDTH; stage++) begin : g_rotate
      for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
        localparam int unsigned FROM = (lane + LANES - (1 << stage)) % LANES;
        assign position_stage[stage+1][lane] = rotation[stage] ?
            position_stage[stage][FROM] : position_stage[stage][lane];
        assign body_stage[stage+1][lane] = rotation[stage] ?
            body_stage[stage][FROM] : body_stage[stage][lane];
      end
    end

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      assign lane_source[k][lane] = chained[k] && (run_t'(lane) >= run_start[k]) &&
          (run_t'(lane) < run_start[k] + run_t'(src_block[k].count));
      assign lane_position[k][lane] = position_stage[LANE_WIDTH][lane];
      assign lane_body[k][lane] = body_stage[LANE_WIDTH][lane];
      assign lane_eob[k][lane] = run_t'(lane) + 6'd1 == run_start[k] + run_t'(src_block[k].count);
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      cache_valid[lane] = count_t'(lane) < cache_count;
      cache_uop[lane]   = '0;
      for (int k = 0; k < SOURCES; k++) begin
        if (lane_source[k][lane]) begin
          cache_uop[lane].pc = {src_block[k].window, lane_position[k][lane], 1'b0};
          cache_uop[lane].ftq_idx = src_block[k].ftq_idx;
          cache_uop[lane].eob = lane_eob[k][lane];
          cache_uop[lane].body = lane_body[k][lane];
          cache_uop[lane].pred_taken = lane_eob[k][lane] && src_block[k].taken;
          cache_uop[lane].pred_target = lane_eob[k][lane] ? src_block[k].target : '0;
          cache_uop[lane].from_uopc = 1'b1;
        end
      end
    end
  end

  // DECODER LANES
  logic [LANES-1:0] dsrc_valid;
  clw_uop_rec_t [LANES-1:0] dsrc_uop;
  logic [LANES-1:0] dec_allowed;
  logic [3:0] dec_count;

  assign uopq_dec_ready = !(|rem_valid_q);
  assign dsrc_valid = (|rem_valid_q) ? rem_valid_q : dec_uopq_valid;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      dsrc_uop[lane] = (|rem_valid_q) ? rem_q[lane] : clw_uop_pack(dec_uopq_uop[lane]);
      dsrc_uop[lane].from_uopc = 1'b0;
    end
  end

  always_comb begin
    logic open;
    open = !cache_turn && !(first_valid && !first_wait) && !exception_stop_q;
    dec_count = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      dec_allowed[lane] = open && dsrc_valid[lane];
      if (dec_allowed[lane]) dec_count = dec_count + 4'd1;
      if (first_valid && dsrc_valid[lane] && dsrc_uop[lane].eob &&
          (dsrc_uop[lane].ftq_idx == first_wait_idx)) begin
        open = 1'b0;
      end
    end
  end

  // QUEUE WRITE
  logic write_fire;
  logic [3:0] dec_written;
  count_t cache_written;

  always_comb begin
    wr_uopq_valid = cache_turn ? cache_valid : dec_allowed;
    wr_uopq_uop   = cache_turn ? cache_uop : dsrc_uop;
    for (int lane = 0; lane < LANES; lane++) begin
      if (!wr_uopq_valid[lane]) wr_uopq_uop[lane] = '0;
    end
  end

  assign write_fire = uopq_wr_ready && wr_uopq_valid[0] && !rec_ifu_kill;
  assign dec_written = (write_fire && !cache_turn) ? dec_count : '0;
  assign cache_written = (write_fire && cache_turn) ? cache_count : '0;

  assign wr_uopc_fill_valid = (write_fire && !cache_turn) ? dec_allowed : '0;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      wr_uopc_fill_uop[lane] = clw_uop_unpack(dsrc_uop[lane]);
    end
  end

  // DECODER EOB TRACKING
  logic eob_written;
  clw_ftq_idx_t eob_written_idx;
  logic exception_written;

  always_comb begin
    eob_written = 1'b0;
    eob_written_idx = '0;
    exception_written = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (wr_uopc_fill_valid[lane] && dsrc_uop[lane].eob) begin
        eob_written = 1'b1;
        eob_written_idx = dsrc_uop[lane].ftq_idx;
      end
      if (wr_uopc_fill_valid[lane] && dsrc_uop[lane].exc_valid) exception_written = 1'b1;
    end
  end

  // NEXT STAGING STATE
  // Written micro-ops are a prefix of the run, so at most one source is
  // left part written. It becomes the head, shifted down by what was used.
  count_t used[SOURCES];
  logic [SOURCES-1:0] next_keep;
  logic [SOURCES-1:0] next_done;
  logic [SOURCES-1:0] head_pick;
  logic [SOURCES-1:0] second_pick;
  logic [1:0] kept_count;

  always_comb begin
    for (int k = 0; k < SOURCES; k++) begin
      used[k] = '0;
      if (chained[k] && (run_t'(cache_written) > run_start[k])) begin
        used[k] = ((run_t'(cache_written) - run_start[k]) > run_t'(src_block[k].count)) ?
            src_block[k].count : count_t'(run_t'(cache_written) - run_start[k]);
      end
      next_keep[k] = src_valid[k] && (used[k] != src_block[k].count);
      next_done[k] = ((k < STAGE_BLOCKS) ? stage_done_q[k % STAGE_BLOCKS] : incoming_done) ||
          (eob_written && (eob_written_idx == src_block[k].wait_idx));
    end

    kept_count  = '0;
    head_pick   = '0;
    second_pick = '0;
    for (int k = 0; k < SOURCES; k++) begin
      if (next_keep[k]) begin
        if (kept_count == 2'd0) head_pick[k] = 1'b1;
        if (kept_count == 2'd1) second_pick[k] = 1'b1;
        if (kept_count != 2'd2) kept_count = kept_count + 2'd1;
      end
    end
  end

  assign wr_uopc_ready = kept_count < 2'(STAGE_BLOCKS);

  // HEAD SHIFT
  // The picks are one-hot, so each field is an AND-OR over the sources.
  stage_t head_block;
  count_t head_used;
  logic head_done;
  logic [SLOT_WIDTH:0][SLOTS-1:0][3:0] head_position;
  clw_uop_body_t [SLOT_WIDTH:0][SLOTS-1:0] head_body;
  stage_t stage_head_d;
  stage_t stage_second_d;
  logic second_done;

  always_comb begin
    head_block = '0;
    head_used = '0;
    head_done = 1'b0;
    stage_second_d = '0;
    second_done = 1'b0;
    for (int k = 0; k < SOURCES; k++) begin
      head_block = head_block | (src_block[k] & {$bits(stage_t) {head_pick[k]}});
      head_used = head_used | (used[k] & {$bits(count_t) {head_pick[k]}});
      head_done = head_done | (next_done[k] & head_pick[k]);
      stage_second_d = stage_second_d | (src_block[k] & {$bits(stage_t) {second_pick[k]}});
      second_done = second_done | (next_done[k] & second_pick[k]);
    end
  end

  assign head_position[0] = head_block.position;
  assign head_body[0] = head_block.body;

  for (genvar stage = 0; stage < SLOT_WIDTH; stage++) begin : g_head_shift
    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
      if (slot + (1 << stage) < SLOTS) begin : g_move
        assign head_position[stage+1][slot] = head_used[stage] ?
            head_position[stage][slot+(1<<stage)] : head_position[stage][slot];
        assign head_body[stage+1][slot] = head_used[stage] ?
            head_body[stage][slot+(1<<stage)] : head_body[stage][slot];
      end else begin : g_keep
        assign head_position[stage+1][slot] = head_position[stage][slot];
        assign head_body[stage+1][slot] = head_body[stage][slot];
      end
    end
  end

  always_comb begin
    stage_head_d = head_block;
    stage_head_d.count = head_block.count - head_used;
    stage_head_d.position = head_position[SLOT_WIDTH];
    stage_head_d.body = head_body[SLOT_WIDTH];
  end

  // An early redirect drops staged blocks younger than the block it cuts
  logic [STAGE_BLOCKS-1:0] stage_valid_d;
  logic [STAGE_BLOCKS-1:0] stage_done_d;
  logic [STAGE_BLOCKS-1:0] stage_load;
  logic [STAGE_BLOCKS-1:0] early_drop;

  assign stage_load[0] = |head_pick;
  assign stage_load[1] = |second_pick;

  always_comb begin
    early_drop = '0;
    if (rec_ifu_redirect.valid && (rec_ifu_redirect.src == REDIRECT_EARLY)) begin
      early_drop[0] = back_distance(uopc_wr_fetch_idx, stage_head_d.ftq_idx) <
          back_distance(uopc_wr_fetch_idx, rec_ifu_redirect.ftq_idx);
      early_drop[1] = back_distance(uopc_wr_fetch_idx, stage_second_d.ftq_idx) <
          back_distance(uopc_wr_fetch_idx, rec_ifu_redirect.ftq_idx);
    end
    stage_valid_d = stage_load & ~early_drop;
    stage_done_d  = {second_done, head_done};
  end

  // REMAINDER
  // Decoder micro-ops not written this cycle move down by the written count.
  logic [LANE_WIDTH+1:0][LANES-1:0] rem_valid_stage;
  clw_uop_rec_t [LANE_WIDTH+1:0][LANES-1:0] rem_stage;

  assign rem_valid_stage[0] = dsrc_valid;
  assign rem_stage[0] = dsrc_uop;

  for (genvar stage = 0; stage <= LANE_WIDTH; stage++) begin : g_rem_shift
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      if (lane + (1 << stage) < LANES) begin : g_move
        assign rem_valid_stage[stage+1][lane] = dec_written[stage] ?
            rem_valid_stage[stage][lane+(1<<stage)] : rem_valid_stage[stage][lane];
        assign rem_stage[stage+1][lane] = dec_written[stage] ?
            rem_stage[stage][lane+(1<<stage)] : rem_stage[stage][lane];
      end else begin : g_clear
        assign rem_valid_stage[stage+1][lane] = !dec_written[stage] && rem_valid_stage[stage][lane];
        assign rem_stage[stage+1][lane] = rem_stage[stage][lane];
      end
    end
  end

  // REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
      stage_done_q <= '0;
      rem_valid_q <= '0;
      last_eob_valid_q <= 1'b0;
      last_eob_idx_q <= '0;
      exception_stop_q <= 1'b0;
    end else if (rec_ifu_kill) begin
      stage_valid_q <= '0;
      stage_done_q <= '0;
      rem_valid_q <= '0;
      last_eob_valid_q <= 1'b0;
      exception_stop_q <= 1'b0;
    end else begin
      if (exception_written) exception_stop_q <= 1'b1;
      stage_valid_q <= stage_valid_d;
      stage_done_q  <= stage_done_d;
      rem_valid_q   <= rem_valid_stage[LANE_WIDTH+1];
      // A written hit block ends the decoder run, so an older eob with the
      // same FTQ index can never release a later hit block.
      if (cache_written != '0) begin
        last_eob_valid_q <= 1'b0;
      end else if (eob_written) begin
        last_eob_valid_q <= 1'b1;
        last_eob_idx_q   <= eob_written_idx;
      end
    end
  end

  // The staged blocks are a packed array, one register per block with its
  // own load, because an unpacked array is inferred as a memory over the
  // flow's size limit.
  always_ff @(posedge clk) begin
    if (stage_load[0]) stage_q[0] <= stage_head_d;
    if (stage_load[1]) stage_q[1] <= stage_second_d;
    rem_q <= rem_stage[LANE_WIDTH+1];
  end

endmodule
