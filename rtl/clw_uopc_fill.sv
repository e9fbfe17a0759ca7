// Fill buffer of the micro-op cache, which collects decoder micro-ops into blocks.
module clw_uopc_fill
  import clw_pkg::*;
  import clw_uopc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic rec_ifu_kill,

    // WRITER
    input logic [RENAME_LANES-1:0] wr_uopc_fill_valid,
    input clw_uop_t [RENAME_LANES-1:0] wr_uopc_fill_uop,

    // BLOCK END
    output logic done_valid,  // a block ends this cycle
    output logic done_shared,  // a second block ends in the same cycle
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

  // COLLECTED BLOCK
  clw_ftq_idx_t col_idx_q;
  clw_pc_t col_pc_q;
  clw_uopc_entry_t [UOPC_BLOCK_UOPS-1:0] col_uops_q;

  // LANES
  // Lanes up to the first eob finish the block being collected, and lanes
  // after the last eob start the next one. A block that starts and ends
  // inside one cycle behind another eob is not filled.
  logic [LANES-1:0] lane_valid;
  logic [LANES-1:0] lane_eob;
  logic any_eob;
  logic [2:0] first_eob;
  logic [2:0] last_eob;
  logic [3:0] lane_count;
  logic [3:0] head_lanes;  // lanes that belong to the collected block

  assign lane_valid = rec_ifu_kill ? '0 : wr_uopc_fill_valid;

  always_comb begin
    any_eob = 1'b0;
    first_eob = '0;
    last_eob = '0;
    lane_count = '0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      lane_eob[lane] = lane_valid[lane] && wr_uopc_fill_uop[lane].eob;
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

  assign done_valid  = any_eob;
  assign done_shared = first_eob != last_eob;

  // BLOCK FINISHED
  // Lanes are rotated once, so block index j always takes rotated lane j mod 8
  // and each collected entry has two sources.
  logic [4:0] done_base;
  clw_uopc_entry_t [LANES-1:0] lane_entry;
  clw_uopc_entry_t [LANES-1:0] head_rotated;

  assign done_base = col_active_q ? col_count_q : 5'd0;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_entry[lane] = clw_uopc_entry_of(wr_uopc_fill_uop[lane]);
    end
    for (int slot = 0; slot < LANES; slot++) begin
      head_rotated[slot] = lane_entry[3'(slot)-done_base[2:0]];
    end
  end

  always_comb begin
    done_idx = col_active_q ? col_idx_q : wr_uopc_fill_uop[0].ftq_idx;
    done_pc = col_active_q ? col_pc_q : wr_uopc_fill_uop[0].pc;
    done_bad = col_active_q && col_bad_q;
    done_count = done_base + {1'b0, head_lanes};
    for (int lane = 0; lane < LANES; lane++) begin
      if ((4'(lane) < head_lanes) && wr_uopc_fill_uop[lane].exc_valid) done_bad = 1'b1;
    end
    for (int index = 0; index < UOPC_BLOCK_UOPS; index++) begin
      if ((5'(index) >= done_base) && (5'(index) < done_count)) begin
        done_uops[index] = head_rotated[index%LANES];
      end else begin
        done_uops[index] = col_active_q ? col_uops_q[index] : '0;
      end
    end
    if (done_count > 5'(UOPC_BLOCK_UOPS)) done_bad = 1'b1;
    done_taken = wr_uopc_fill_uop[first_eob].pred_taken;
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
        if (wr_uopc_fill_uop[lane[2:0]].exc_valid) tail_bad = 1'b1;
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
      col_idx_q <= wr_uopc_fill_uop[tail_first[2:0]].ftq_idx;
      col_pc_q <= wr_uopc_fill_uop[tail_first[2:0]].pc;
      col_count_q <= 5'(lane_count - tail_first);
      col_uops_q <= tail_uops;
    end else if (!any_eob && (lane_count != '0)) begin
      col_bad_q <= done_bad;
      col_idx_q <= done_idx;
      col_pc_q <= done_pc;
      col_count_q <= done_count;
      col_uops_q <= done_uops;
    end
  end

endmodule
