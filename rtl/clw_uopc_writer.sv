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
    input logic uopc_wr_valid,
    input clw_uopc_block_t uopc_wr_block,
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
    output clw_uop_t [RENAME_LANES-1:0] wr_uopq_uop,
    input logic uopq_wr_ready
);

  localparam int unsigned LANES = RENAME_LANES;
  localparam int unsigned STAGE_BLOCKS = 2;
  localparam int unsigned SOURCES = STAGE_BLOCKS + 1;  // staged blocks and the block arriving from u1

  typedef logic [4:0] count_t;
  typedef logic [5:0] run_t;  // up to three blocks of 16

  function automatic clw_ftq_idx_t back_distance(input clw_ftq_idx_t from, input clw_ftq_idx_t idx);
    return (from >= idx) ? from - idx : from + clw_ftq_idx_t'(FTQ_ENTRIES) - idx;
  endfunction

  // STATE
  clw_uopc_block_t [STAGE_BLOCKS-1:0] stage_q;
  logic [STAGE_BLOCKS-1:0] stage_valid_q;
  logic [STAGE_BLOCKS-1:0] stage_done_q;  // the decoder block it waits for has its eob written
  count_t head_pos_q;  // micro-ops of stage 0 already written
  logic [LANES-1:0] rem_valid_q;
  clw_uop_t [LANES-1:0] rem_q;
  logic last_eob_valid_q;
  clw_ftq_idx_t last_eob_idx_q;

  logic early_hold;

  assign early_hold = pd_rec_early_valid ||
      (rec_ifu_redirect.valid && (rec_ifu_redirect.src == REDIRECT_EARLY));

  // SOURCES
  clw_uopc_block_t src_block[SOURCES];
  logic [SOURCES-1:0] src_valid;
  logic [SOURCES-1:0] src_wait;
  count_t src_pos[SOURCES];
  count_t src_avail[SOURCES];
  logic incoming_done;

  assign incoming_done = last_eob_valid_q && (last_eob_idx_q == uopc_wr_block.wait_idx);

  always_comb begin
    for (int k = 0; k < STAGE_BLOCKS; k++) begin
      src_block[k] = stage_q[k];
      src_valid[k] = stage_valid_q[k];
      src_wait[k]  = stage_q[k].wait_valid && !stage_done_q[k];
      src_pos[k]   = (k == 0) ? head_pos_q : '0;
    end
    src_block[STAGE_BLOCKS] = uopc_wr_block;
    src_valid[STAGE_BLOCKS] = uopc_wr_valid;
    src_wait[STAGE_BLOCKS]  = uopc_wr_block.wait_valid && !incoming_done;
    src_pos[STAGE_BLOCKS]   = '0;
    for (int k = 0; k < SOURCES; k++) begin
      src_avail[k] = src_block[k].count - src_pos[k];
    end
  end

  // TURN
  // The oldest source decides. A hit block that waits for a decoder block
  // gives the turn to the decoder lanes up to that block's eob.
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

  assign cache_turn = first_valid && !first_wait && !early_hold;

  // CACHE LANES
  logic [SOURCES-1:0] chained;
  run_t run_start[SOURCES];
  run_t run_total;
  count_t cache_count;
  logic [LANES-1:0] cache_valid;
  clw_uop_t [LANES-1:0] cache_uop;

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
      if (chained[k]) run_total = run_total + run_t'(src_avail[k]);
    end
    cache_count = (run_total > run_t'(LANES)) ? count_t'(LANES) : count_t'(run_total);
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      cache_valid[lane] = count_t'(lane) < cache_count;
      cache_uop[lane]   = '0;
      for (int k = 0; k < SOURCES; k++) begin
        if (chained[k] && (run_t'(lane) >= run_start[k]) &&
            (run_t'(lane) < run_start[k] + run_t'(src_avail[k]))) begin
          cache_uop[lane] = src_block[k].uops[4'(run_t'(src_pos[k])+run_t'(lane)-run_start[k])];
        end
      end
    end
  end

  // DECODER LANES
  logic [LANES-1:0] dsrc_valid;
  clw_uop_t [LANES-1:0] dsrc_uop;
  logic [LANES-1:0] dec_allowed;
  logic [3:0] dec_count;

  assign uopq_dec_ready = !(|rem_valid_q);
  assign dsrc_valid = (|rem_valid_q) ? rem_valid_q : dec_uopq_valid;
  assign dsrc_uop = (|rem_valid_q) ? rem_q : dec_uopq_uop;

  always_comb begin
    logic open;
    open = !cache_turn && !(first_valid && !first_wait);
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
  assign wr_uopc_fill_uop = dsrc_uop;

  // DECODER EOB TRACKING
  logic eob_written;
  clw_ftq_idx_t eob_written_idx;

  always_comb begin
    eob_written = 1'b0;
    eob_written_idx = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (wr_uopc_fill_valid[lane] && dsrc_uop[lane].eob) begin
        eob_written = 1'b1;
        eob_written_idx = dsrc_uop[lane].ftq_idx;
      end
    end
  end

  // NEXT STAGING STATE
  // Written micro-ops are a prefix of the run, so at most one source is
  // left part written and it becomes the head.
  clw_uopc_block_t next_block[SOURCES];
  logic [SOURCES-1:0] next_keep;
  logic [SOURCES-1:0] next_done;
  count_t next_pos[SOURCES];
  clw_uopc_block_t [STAGE_BLOCKS-1:0] stage_d;
  logic [STAGE_BLOCKS-1:0] stage_load;
  logic [STAGE_BLOCKS-1:0] stage_valid_d;
  logic [STAGE_BLOCKS-1:0] stage_done_d;
  count_t head_pos_d;
  logic [1:0] kept_count;

  always_comb begin
    for (int k = 0; k < SOURCES; k++) begin
      count_t used;
      used = '0;
      if (chained[k] && (run_t'(cache_written) > run_start[k])) begin
        used = ((run_t'(cache_written) - run_start[k]) > run_t'(src_avail[k])) ? src_avail[k] :
            count_t'(run_t'(cache_written) - run_start[k]);
      end
      next_block[k] = src_block[k];
      next_pos[k] = src_pos[k] + used;
      next_keep[k] = src_valid[k] && (used != src_avail[k]);
      next_done[k] = ((k < STAGE_BLOCKS) ? stage_done_q[k % STAGE_BLOCKS] : incoming_done) ||
          (eob_written && (eob_written_idx == src_block[k].wait_idx));
    end

    stage_valid_d = '0;
    stage_done_d = '0;
    head_pos_d = '0;
    kept_count = '0;
    stage_load = '0;
    for (int k = 0; k < STAGE_BLOCKS; k++) begin
      stage_d[k] = stage_q[k];
    end
    for (int k = 0; k < SOURCES; k++) begin
      if (next_keep[k] && (kept_count < 2'(STAGE_BLOCKS))) begin
        stage_d[kept_count[0]] = next_block[k];
        stage_load[kept_count[0]] = 1'b1;
        stage_valid_d[kept_count[0]] = 1'b1;
        stage_done_d[kept_count[0]] = next_done[k];
        if (kept_count == '0) head_pos_d = next_pos[k];
        kept_count = kept_count + 2'd1;
      end
    end

    // An early redirect drops staged blocks younger than the block it cuts
    if (rec_ifu_redirect.valid && (rec_ifu_redirect.src == REDIRECT_EARLY)) begin
      for (int k = 0; k < STAGE_BLOCKS; k++) begin
        if (back_distance(
                uopc_wr_fetch_idx, stage_d[k].ftq_idx
            ) < back_distance(
                uopc_wr_fetch_idx, rec_ifu_redirect.ftq_idx
            )) begin
          stage_valid_d[k] = 1'b0;
        end
      end
    end
  end

  assign wr_uopc_ready = kept_count < 2'(STAGE_BLOCKS);

  // REMAINDER
  logic [LANES-1:0] rem_valid_d;
  clw_uop_t [LANES-1:0] rem_d;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (4'(lane) + dec_written < 4'(LANES)) begin
        rem_valid_d[lane] = dsrc_valid[3'(4'(lane)+dec_written)];
        rem_d[lane] = dsrc_uop[3'(4'(lane)+dec_written)];
      end else begin
        rem_valid_d[lane] = 1'b0;
        rem_d[lane] = '0;
      end
    end
  end

  // REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
      stage_done_q <= '0;
      head_pos_q <= '0;
      rem_valid_q <= '0;
      last_eob_valid_q <= 1'b0;
      last_eob_idx_q <= '0;
    end else if (rec_ifu_kill) begin
      stage_valid_q <= '0;
      stage_done_q <= '0;
      head_pos_q <= '0;
      rem_valid_q <= '0;
      last_eob_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= stage_valid_d;
      stage_done_q <= stage_done_d;
      head_pos_q <= head_pos_d;
      rem_valid_q <= rem_valid_d;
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
    for (int k = 0; k < STAGE_BLOCKS; k++) begin
      if (stage_load[k]) stage_q[k] <= stage_d[k];
    end
    rem_q <= rem_d;
  end

endmodule
