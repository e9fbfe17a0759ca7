// Return stack with a committed copy and exact repair from per-block checkpoints.
module clw_ras
  import clw_pkg::*;
#(
    // Smaller only for the formal proof
    parameter int unsigned ENTRIES   = FTQ_ENTRIES,
    parameter int unsigned RAS_DEPTH = 32
) (
    input logic clk,
    input logic rst_n,

    // PREDICTOR
    input  logic             [BLOCKS_PER_CYCLE-1:0] bp_ras_ckpt_valid_s2,
    input  clw_ftq_idx_t     [BLOCKS_PER_CYCLE-1:0] bp_ras_ckpt_idx_s2,
    input  clw_ras_op_t      [BLOCKS_PER_CYCLE-1:0] bp_ras_op_s2,
    input  clw_assumed_end_t                        bp_ras_assumed_s2,
    output clw_pc_t          [BLOCKS_PER_CYCLE-1:0] ras_bp_top,

    // COMMIT
    input clw_ftq_idx_t                        ftq_ras_oldest_idx,
    input logic         [BLOCKS_PER_CYCLE-1:0] ftq_ras_commit_valid,
    input clw_ftq_idx_t [BLOCKS_PER_CYCLE-1:0] ftq_ras_commit_idx,
    input logic         [BLOCKS_PER_CYCLE-1:0] ftq_ras_commit_push,
    input logic         [BLOCKS_PER_CYCLE-1:0] ftq_ras_commit_pop,
    input clw_pc_t      [BLOCKS_PER_CYCLE-1:0] ftq_ras_commit_ret_addr,

    // RECOVERY
    input logic         rec_ras_ckpt_read,
    input clw_ftq_idx_t rec_ras_ckpt_idx,
    input logic         rec_ras_restore_valid,
    input logic         rec_ras_restore_committed,
    input clw_ftq_idx_t rec_ras_restore_idx,
    input logic         rec_ras_restore_push,
    input logic         rec_ras_restore_pop,
    input clw_pc_t      rec_ras_restore_ret_addr
);

  localparam int unsigned TOS_WIDTH = $clog2(RAS_DEPTH);
  localparam int unsigned ADDR_WIDTH = $clog2(ENTRIES);
  localparam int unsigned BANK_ROWS = ENTRIES / 2;

  // A bank of one row (2 entries, in the proof) is given a one-bit row
  // address and a two-row RAM, because the RAM wrapper needs at least two.
  localparam int unsigned ROW_WIDTH = (BANK_ROWS > 1) ? $clog2(BANK_ROWS) : 1;
  localparam int unsigned RAM_ROWS = (BANK_ROWS > 1) ? BANK_ROWS : 2;

  typedef logic [TOS_WIDTH-1:0] ras_tos_t;
  typedef logic [ADDR_WIDTH-1:0] entry_t;
  typedef logic [ROW_WIDTH-1:0] bank_row_t;

  if (ENTRIES % 2 != 0) begin : g_bad_entries
    $error("clw_ras needs an even ENTRIES for its two checkpoint banks");
  end

  // A stack position reads either the committed copy or the push of an
  // in-flight block, named by its FTQ entry.
  typedef struct packed {
    logic   in_flight;
    entry_t idx;
  } ras_ref_t;

  typedef struct packed {
    ras_ref_t [RAS_DEPTH-1:0] map;
    ras_tos_t tos;
  } ras_ckpt_t;

  function automatic bank_row_t idx_row(entry_t idx);
    return bank_row_t'(idx >> 1);
  endfunction

  function automatic entry_t idx_dist(entry_t idx, entry_t base);
    if (idx >= base) return idx - base;
    return idx + entry_t'(ENTRIES) - base;
  endfunction

  // COMMITTED STACK
  // The first block's op and then the second's. When both push to one
  // position the second write wins.
  clw_pc_t committed_stack[RAS_DEPTH];
  ras_tos_t committed_tos;
  ras_tos_t committed_tos_next;
  ras_tos_t [BLOCKS_PER_CYCLE:0] committed_step_tos;  // before each commit and after the last
  logic [BLOCKS_PER_CYCLE-1:0] committed_write;

  always_comb begin
    ras_tos_t step_tos;
    step_tos = committed_tos;
    committed_step_tos[0] = step_tos;
    for (int b = 0; b < BLOCKS_PER_CYCLE; b++) begin
      if (ftq_ras_commit_valid[b] && ftq_ras_commit_pop[b]) step_tos = step_tos - 1'b1;
      if (ftq_ras_commit_valid[b] && ftq_ras_commit_push[b]) step_tos = step_tos + 1'b1;
      committed_step_tos[b+1] = step_tos;
      committed_write[b] = ftq_ras_commit_valid[b] && ftq_ras_commit_push[b];
    end
  end

  assign committed_tos_next = committed_step_tos[BLOCKS_PER_CYCLE];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      committed_tos <= '0;
      for (int p = 0; p < RAS_DEPTH; p++) committed_stack[p] <= '0;
    end else begin
      committed_tos <= committed_tos_next;
      for (int b = 0; b < BLOCKS_PER_CYCLE; b++) begin
        if (committed_write[b])
          committed_stack[committed_step_tos[b+1]] <= ftq_ras_commit_ret_addr[b];
      end
    end
  end

  // SPECULATIVE PUSHES
  clw_pc_t pushed_addr[ENTRIES];
  ras_ref_t [RAS_DEPTH-1:0] map;
  ras_tos_t tos;

  // OLDER BLOCK ASSUMED OP
  logic assumed_push;
  logic assumed_pop;
  ras_tos_t assumed_pop_tos;
  ras_tos_t assumed_tos;
  ras_ref_t [RAS_DEPTH-1:0] assumed_map;

  assign assumed_push = bp_ras_assumed_s2.valid && bp_ras_assumed_s2.taken && clw_cti_push(
      bp_ras_assumed_s2.kind
  );
  assign assumed_pop = bp_ras_assumed_s2.valid && bp_ras_assumed_s2.taken && clw_cti_pop(
      bp_ras_assumed_s2.kind
  );
  assign assumed_pop_tos = assumed_pop ? tos - 1'b1 : tos;

  always_comb begin
    assumed_map = map;
    assumed_tos = assumed_pop_tos;
    if (assumed_push) begin
      assumed_tos = assumed_pop_tos + 1'b1;
      assumed_map[assumed_tos] = '{in_flight: 1'b1, idx: bp_ras_ckpt_idx_s2[0][ADDR_WIDTH-1:0]};
    end
  end

  // CHECKPOINTS
  // FTQ entry i sits in bank i[0] at row i / 2, so the two s2 blocks, which
  // hold consecutive entries, never meet on one bank.
  ras_ckpt_t [BLOCKS_PER_CYCLE-1:0] ckpt_write;
  ras_ckpt_t [1:0] bank_read;
  ras_ckpt_t ckpt_read;
  logic [1:0] bank_write;
  ras_ckpt_t [1:0] bank_write_data;
  bank_row_t [1:0] bank_write_row;
  logic restore_bank_q;

  always_comb begin
    ckpt_write[0].map = map;
    ckpt_write[0].tos = tos;
    ckpt_write[1].map = assumed_map;
    ckpt_write[1].tos = assumed_tos;
    for (int k = 0; k < 2; k++) begin
      logic older;
      older = bp_ras_ckpt_valid_s2[0] && bp_ras_ckpt_idx_s2[0][0] == k[0];
      bank_write[k] = older || (bp_ras_ckpt_valid_s2[1] && bp_ras_ckpt_idx_s2[1][0] == k[0]);
      bank_write_data[k] = older ? ckpt_write[0] : ckpt_write[1];
      bank_write_row[k] = older ? idx_row(bp_ras_ckpt_idx_s2[0][ADDR_WIDTH-1:0]) :
          idx_row(bp_ras_ckpt_idx_s2[1][ADDR_WIDTH-1:0]);
    end
  end

  for (genvar k = 0; k < 2; k++) begin : g_ckpt_bank
    clw_ram_1r1w #(
        .DEPTH(RAM_ROWS),
        .WIDTH($bits(ras_ckpt_t))
    ) u_ckpt_ram (
        .clk    (clk),
        .rd_en  (rec_ras_ckpt_read && rec_ras_ckpt_idx[0] == k[0]),
        .rd_addr(idx_row(rec_ras_ckpt_idx[ADDR_WIDTH-1:0])),
        .rd_data(bank_read[k]),
        .wr_en  (bank_write[k]),
        .wr_addr(bank_write_row[k]),
        .wr_data(bank_write_data[k])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) restore_bank_q <= 1'b0;
    else if (rec_ras_ckpt_read) restore_bank_q <= rec_ras_ckpt_idx[0];
  end

  assign ckpt_read = bank_read[restore_bank_q];

  // NEXT VIEW
  // A restore wins over both s2 ops. Otherwise the older op is applied and
  // then the younger, whose valid is clear when the older overrides.
  ras_ref_t [RAS_DEPTH-1:0] map_next;
  ras_tos_t tos_next;
  logic [BLOCKS_PER_CYCLE-1:0] push_write;
  entry_t [BLOCKS_PER_CYCLE-1:0] push_idx;
  clw_pc_t [BLOCKS_PER_CYCLE-1:0] push_addr;
  entry_t restore_idx;
  entry_t oldest_idx;
  entry_t restore_age;

  assign restore_idx = rec_ras_restore_idx[ADDR_WIDTH-1:0];
  assign oldest_idx  = ftq_ras_oldest_idx[ADDR_WIDTH-1:0];
  assign restore_age = idx_dist(restore_idx, oldest_idx);

  always_comb begin
    map_next   = map;
    tos_next   = tos;
    push_write = '0;
    push_idx   = '0;
    push_addr  = '0;

    if (rec_ras_restore_valid && rec_ras_restore_committed) begin
      map_next = '0;
      tos_next = committed_tos_next;
    end else if (rec_ras_restore_valid) begin
      // A checkpoint names blocks that were in flight when it was taken.
      // Those now older than the oldest live block read the committed copy.
      for (int p = 0; p < RAS_DEPTH; p++) begin
        map_next[p] = ckpt_read.map[p];
        if (idx_dist(ckpt_read.map[p].idx, oldest_idx) > restore_age) begin
          map_next[p].in_flight = 1'b0;
        end
      end
      tos_next = ckpt_read.tos;
      if (rec_ras_restore_pop) tos_next = tos_next - 1'b1;
      if (rec_ras_restore_push) begin
        tos_next = tos_next + 1'b1;
        map_next[tos_next] = '{in_flight: 1'b1, idx: restore_idx};
        push_write[0] = 1'b1;
        push_idx[0] = restore_idx;
        push_addr[0] = rec_ras_restore_ret_addr;
      end
    end else begin
      for (int b = 0; b < BLOCKS_PER_CYCLE; b++) begin
        if (bp_ras_op_s2[b].valid && bp_ras_op_s2[b].pop) tos_next = tos_next - 1'b1;
        if (bp_ras_op_s2[b].valid && bp_ras_op_s2[b].push) begin
          tos_next = tos_next + 1'b1;
          map_next[tos_next] = '{in_flight: 1'b1, idx: bp_ras_op_s2[b].ftq_idx[ADDR_WIDTH-1:0]};
          push_write[b] = 1'b1;
          push_idx[b] = bp_ras_op_s2[b].ftq_idx[ADDR_WIDTH-1:0];
          push_addr[b] = bp_ras_op_s2[b].ret_addr;
        end
      end
    end

    // Committed blocks
    for (int b = 0; b < BLOCKS_PER_CYCLE; b++) begin
      if (ftq_ras_commit_valid[b]) begin
        for (int p = 0; p < RAS_DEPTH; p++) begin
          if (map_next[p].idx == ftq_ras_commit_idx[b][ADDR_WIDTH-1:0]) begin
            map_next[p].in_flight = 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map <= '0;
      tos <= '0;
    end else begin
      map <= map_next;
      tos <= tos_next;
    end
  end

  // The two s2 pushes of a cycle name consecutive entries, so they never
  // write one address.
  always_ff @(posedge clk) begin
    for (int b = 0; b < BLOCKS_PER_CYCLE; b++) begin
      if (push_write[b]) pushed_addr[push_idx[b]] <= push_addr[b];
    end
  end

  // TOP
  // The younger block sees the stack after the older's assumed op, which
  // needs a second read of the map one below tos for a pop.
  ras_ref_t top_ref;
  ras_ref_t below_ref;
  ras_tos_t below_tos;
  clw_pc_t  below_top;

  assign top_ref = map[tos];
  assign below_tos = tos - 1'b1;
  assign below_ref = map[below_tos];
  assign below_top = below_ref.in_flight ? pushed_addr[below_ref.idx] : committed_stack[below_tos];

  assign ras_bp_top[0] = top_ref.in_flight ? pushed_addr[top_ref.idx] : committed_stack[tos];

  always_comb begin
    if (assumed_push) ras_bp_top[1] = bp_ras_assumed_s2.ret_addr;
    else if (assumed_pop) ras_bp_top[1] = below_top;
    else ras_bp_top[1] = ras_bp_top[0];
  end

  // OBSERVATION POINTS
  // Read only by the bound checker, so synthesis removes the stack view.
  /* verilator lint_off UNUSEDSIGNAL */
  ras_tos_t ras_obs_tos;
  clw_pc_t  ras_obs_stack[RAS_DEPTH];
  /* verilator lint_on UNUSEDSIGNAL */

  assign ras_obs_tos = tos;

  always_comb begin
    for (int p = 0; p < RAS_DEPTH; p++) begin
      ras_obs_stack[p] = map[p].in_flight ? pushed_addr[map[p].idx] : committed_stack[p];
    end
  end

endmodule
