// Fill buffer of the micro-op cache, which collects decoder micro-ops into blocks.
module clw_uopc_fill
  import clw_pkg::*;
  import clw_uopc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic rec_ifu_kill,
    input logic kill_last,  // a kill came in the cycle before

    // WRITER
    input logic [RENAME_LANES-1:0] wr_uopc_fill_valid,
    input clw_uop_t [RENAME_LANES-1:0] wr_uopc_fill_uop,

    // BLOCK END
    output logic done_valid,  // a block is offered to the line queue
    output logic done_shared,  // held blocks are given up unoffered
    output logic done_bad,
    output logic done_taken,  // the block's last micro-op is a taken transfer
    output clw_ftq_idx_t done_idx,
    output clw_pc_t done_pc,
    output logic [4:0] done_count,
    output clw_uopc_entry_t [UOPC_BLOCK_UOPS-1:0] done_uops,

    // Checker view
    output logic col_active_q,
    output logic col_bad_q,
    output logic [4:0] col_count_q
);

  localparam int unsigned LANES = RENAME_LANES;
  localparam int unsigned HELD_LANES = RENAME_LANES - 1;

  // COLLECTED BLOCK
  clw_ftq_idx_t col_idx_q;
  clw_pc_t col_pc_q;
  clw_uopc_entry_t [UOPC_BLOCK_UOPS-1:0] col_uops_q;

  // LANES
  // Lanes up to the first eob finish the block being collected, lanes up to
  // the last eob are whole blocks that go to the held lanes, and lanes after
  // the last eob start the next block.
  logic [LANES-1:0] lane_valid;
  logic [LANES-1:0] lane_eob;
  logic any_eob;
  logic [2:0] first_eob;
  logic [2:0] last_eob;
  logic [3:0] lane_count;
  logic [3:0] head_lanes;  // lanes that belong to the collected block

  // REGISTERED LANES
  // The writer's lanes are registered to take the kill's path through the
  // writer out of the line queue's cycle. A kill in the writer cycle clears
  // the registered valid. A kill in the next cycle is applied only at the
  // collector's flops, so it stays off the lanes' logic, and the block
  // offered in the kill cycle is still queued.
  logic [LANES-1:0] fill_valid_q;
  clw_uop_t [LANES-1:0] fill_uop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_valid_q <= '0;
    end else begin
      fill_valid_q <= rec_ifu_kill ? '0 : wr_uopc_fill_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_uopc_fill_valid != '0) fill_uop_q <= wr_uopc_fill_uop;
  end

  assign lane_valid = fill_valid_q;

  always_comb begin
    any_eob = 1'b0;
    first_eob = '0;
    last_eob = '0;
    lane_count = '0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      lane_eob[lane] = lane_valid[lane] && fill_uop_q[lane].eob;
      if (lane_eob[lane]) first_eob = 3'(lane);
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_eob[lane]) begin
        any_eob  = 1'b1;
        last_eob = 3'(lane);
      end
      lane_count = lane_count + 4'(lane_valid[lane]);
    end
    head_lanes = any_eob ? {1'b0, first_eob} + 4'd1 : lane_count;
  end

  // BLOCK FINISHED
  // Lanes are rotated once, so block index j always takes rotated lane j mod 8
  // and each collected entry has two sources.
  logic [4:0] lane_base;
  clw_uopc_entry_t [LANES-1:0] lane_entry;
  clw_uopc_entry_t [LANES-1:0] head_rotated;
  logic lane_bad;
  clw_ftq_idx_t lane_idx;
  clw_pc_t lane_pc;
  logic [4:0] lane_done_count;
  clw_uopc_entry_t [UOPC_BLOCK_UOPS-1:0] lane_uops;

  assign lane_base = col_active_q ? col_count_q : 5'd0;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_entry[lane] = clw_uopc_entry_of(fill_uop_q[lane]);
    end
    for (int slot = 0; slot < LANES; slot++) begin
      head_rotated[slot] = lane_entry[3'(slot)-lane_base[2:0]];
    end
  end

  always_comb begin
    lane_idx = col_active_q ? col_idx_q : fill_uop_q[0].ftq_idx;
    lane_pc = col_active_q ? col_pc_q : fill_uop_q[0].pc;
    lane_bad = col_active_q && col_bad_q;
    lane_done_count = lane_base + {1'b0, head_lanes};
    for (int lane = 0; lane < LANES; lane++) begin
      if ((4'(lane) < head_lanes) && fill_uop_q[lane].exc_valid) lane_bad = 1'b1;
    end
    for (int index = 0; index < UOPC_BLOCK_UOPS; index++) begin
      if ((5'(index) >= lane_base) && (5'(index) < lane_done_count)) begin
        lane_uops[index] = head_rotated[index%LANES];
      end else begin
        lane_uops[index] = col_active_q ? col_uops_q[index] : '0;
      end
    end
    if (lane_done_count > 5'(UOPC_BLOCK_UOPS)) lane_bad = 1'b1;
  end

  // BLOCK STARTED
  logic [3:0] tail_first;
  logic tail_any;
  logic tail_bad;
  clw_uopc_entry_t [UOPC_BLOCK_UOPS-1:0] tail_uops;

  assign tail_first = {1'b0, last_eob} + 4'd1;
  assign tail_any   = any_eob && (lane_count > tail_first);

  always_comb begin
    logic [3:0] lane;
    tail_bad  = 1'b0;
    tail_uops = '0;
    for (int slot = 0; slot < LANES; slot++) begin
      lane = 4'(slot) + tail_first;
      if (lane < lane_count) begin
        tail_uops[slot] = lane_entry[lane[2:0]];
        if (fill_uop_q[lane[2:0]].exc_valid) tail_bad = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_active_q <= 1'b0;
    end else if (rec_ifu_kill) begin
      col_active_q <= 1'b0;
    end else if (any_eob) begin
      col_active_q <= tail_any;
    end else if (lane_count != '0) begin
      col_active_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (tail_any) begin
      col_bad_q <= tail_bad;
      col_idx_q <= fill_uop_q[tail_first[2:0]].ftq_idx;
      col_pc_q <= fill_uop_q[tail_first[2:0]].pc;
      col_count_q <= 5'(lane_count - tail_first);
      col_uops_q <= tail_uops;
    end else if (!any_eob && (lane_count != '0)) begin
      col_bad_q <= lane_bad;
      col_idx_q <= lane_idx;
      col_pc_q <= lane_pc;
      col_count_q <= lane_done_count;
      col_uops_q <= lane_uops;
    end
  end

  // HELD BLOCKS
  // Blocks that end behind the first eob of a writer cycle wait in the held
  // lanes, the first of them at lane 0, and are offered one a cycle in cycles
  // without an eob. The next cycle with an eob gives up any that are left,
  // so blocks reach the line queue in FTQ order and one cycle's worth of
  // lanes is enough. A kill empties the held lanes from the next cycle on:
  // they are cleared at their outputs in the cycle that follows it, so the
  // kill itself reaches none of their flops.
  typedef struct packed {
    logic eob;
    logic exc;
    logic taken;
    clw_ftq_idx_t idx;
    clw_pc_t pc;
    clw_uopc_entry_t entry;
  } held_lane_t;

  logic [HELD_LANES-1:0] held_valid_q;
  logic [HELD_LANES-1:0] held_valid;
  held_lane_t [HELD_LANES-1:0] held_q;
  logic held_offer;
  logic [2:0] held_first_eob;
  logic [2:0] held_count;
  logic held_bad;
  held_lane_t [LANES-1:0] lane_held;

  assign held_valid = kill_last ? '0 : held_valid_q;

  always_comb begin
    held_first_eob = '0;
    for (int lane = HELD_LANES - 1; lane >= 0; lane--) begin
      if (held_valid[lane] && held_q[lane].eob) held_first_eob = 3'(lane);
    end
    held_count = held_first_eob + 3'd1;
    held_bad   = 1'b0;
    for (int lane = 0; lane < HELD_LANES; lane++) begin
      if ((3'(lane) < held_count) && held_q[lane].exc) held_bad = 1'b1;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      lane_held[lane] = '{
          eob: fill_uop_q[lane].eob,
          exc: fill_uop_q[lane].exc_valid,
          taken: fill_uop_q[lane].pred_taken,
          idx: fill_uop_q[lane].ftq_idx,
          pc: fill_uop_q[lane].pc,
          entry: lane_entry[lane]
      };
    end
  end

  assign held_offer = held_valid[0] && !any_eob;

  // Lanes after the first eob up to the last one are loaded from lane 0,
  // and an offered block moves the rest down by its size.
  logic [HELD_LANES-1:0] held_valid_d;
  held_lane_t [HELD_LANES-1:0] held_d;

  always_comb begin
    logic [3:0] source;
    source = '0;
    held_valid_d = held_valid;
    held_d = held_q;
    if (any_eob) begin
      for (int lane = 0; lane < HELD_LANES; lane++) begin
        source = 4'(lane) + {1'b0, first_eob} + 4'd1;
        held_valid_d[lane] = source <= {1'b0, last_eob};
        held_d[lane] = lane_held[source[2:0]];
      end
    end else if (held_offer) begin
      for (int lane = 0; lane < HELD_LANES; lane++) begin
        source = 4'(lane) + {1'b0, held_count};
        held_valid_d[lane] = (source < 4'(HELD_LANES)) && held_valid[source[2:0]];
        held_d[lane] = held_q[source[2:0]];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid_q <= '0;
    end else begin
      held_valid_q <= held_valid_d;
    end
  end

  always_ff @(posedge clk) begin
    if (any_eob || held_offer) held_q <= held_d;
  end

  // BLOCK OFFERED
  assign done_valid  = any_eob || held_offer;
  assign done_shared = any_eob && held_valid[0];

  always_comb begin
    if (any_eob) begin
      done_bad = lane_bad;
      done_taken = fill_uop_q[first_eob].pred_taken;
      done_idx = lane_idx;
      done_pc = lane_pc;
      done_count = lane_done_count;
      done_uops = lane_uops;
    end else begin
      done_bad = held_bad;
      done_taken = held_q[held_first_eob].taken;
      done_idx = held_q[0].idx;
      done_pc = held_q[0].pc;
      done_count = {2'b00, held_count};
      done_uops = '0;
      for (int lane = 0; lane < HELD_LANES; lane++) begin
        if (3'(lane) < held_count) done_uops[lane] = held_q[lane].entry;
      end
    end
  end

endmodule
