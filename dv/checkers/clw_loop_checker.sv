// Assertions on the loop table, the overlay and its restore.
module clw_loop_checker
  import clw_pkg::*;
#(
    parameter int unsigned SLOT_WIDTH  = 35,
    parameter int unsigned ENTRY_WIDTH = 43
) (
    input logic clk,
    input logic rst_n,
    // Lint without --assert does not count reads inside assertions.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [BLOCKS_PER_CYCLE-1:0] bp_loop_live_s2,
    input clw_ftq_idx_t [BLOCKS_PER_CYCLE-1:0] bp_loop_ftq_idx_s2,
    input logic assumed_valid,
    input clw_block_count_t bp_loop_update,
    input logic [LOOP_OVERLAY_SLOTS-1:0][SLOT_WIDTH-1:0] overlay_older,
    input logic [LOOP_OVERLAY_SLOTS-1:0][SLOT_WIDTH-1:0] overlay_assumed,
    input logic bp_loop_restart,
    input logic bp_loop_restart_committed,
    input logic restore_q,
    input logic [LOOP_OVERLAY_SLOTS-1:0][SLOT_WIDTH-1:0] overlay,
    input logic [LOOP_ENTRIES-1:0][ENTRY_WIDTH-1:0] entries
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Field positions of the packed slot and entry
  localparam int unsigned SLOT_VALID = SLOT_WIDTH - 1;
  localparam int unsigned SLOT_ENTRY_LOW = LOOP_TAG_WIDTH + LOOP_COUNT_WIDTH;
  localparam int unsigned ENTRY_VALID = ENTRY_WIDTH - 1;
  localparam int unsigned ENTRY_TAG_LOW = ENTRY_WIDTH - 1 - LOOP_TAG_WIDTH;

  logic overlay_unique;

  logic active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) active_q <= 1'b0;
    else active_q <= 1'b1;
  end
  logic tags_unique;

  always_comb begin
    overlay_unique = 1'b1;
    for (int j = 0; j < LOOP_OVERLAY_SLOTS; j++) begin
      for (int k = j + 1; k < LOOP_OVERLAY_SLOTS; k++) begin
        if (overlay[j][SLOT_VALID] && overlay[k][SLOT_VALID]
            && overlay[j][SLOT_ENTRY_LOW+:6] == overlay[k][SLOT_ENTRY_LOW+:6]) begin
          overlay_unique = 1'b0;
        end
      end
    end
    tags_unique = 1'b1;
    for (int set = 0; set < LOOP_SETS; set++) begin
      for (int j = 0; j < LOOP_WAYS; j++) begin
        for (int k = j + 1; k < LOOP_WAYS; k++) begin
          if (entries[set*LOOP_WAYS+j][ENTRY_VALID] && entries[set*LOOP_WAYS+k][ENTRY_VALID]
              && entries[set*LOOP_WAYS+j][ENTRY_TAG_LOW+:LOOP_TAG_WIDTH]
              == entries[set*LOOP_WAYS+k][ENTRY_TAG_LOW+:LOOP_TAG_WIDTH]) begin
            tags_unique = 1'b0;
          end
        end
      end
    end
  end

  // TABLE AND OVERLAY
  a_overlay_unique :
  assert property (@(posedge clk) disable iff (!active_q) overlay_unique)
  else $error("two overlay slots name one loop entry");

  a_tags_unique :
  assert property (@(posedge clk) disable iff (!active_q) tags_unique)
  else $error("two ways of a loop set hold one tag");

  // RESTORE
  // A rebuild comes only in the cycle after a checkpoint restart, never out
  // of reset.
  logic restart_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) restart_q <= 1'b0;
    else restart_q <= bp_loop_restart && !bp_loop_restart_committed;
  end

  a_restore_after_restart :
  assert property (@(posedge clk) rst_n && restore_q |-> restart_q)
  else $error("the loop overlay was rebuilt without a checkpoint restart");

  // A restart and the rebuild in the next cycle have no s2 block beside them.
  a_restart_alone :
  assert property (@(posedge clk) disable iff (!active_q) (bp_loop_restart || restore_q) |->
      bp_loop_live_s2 == '0)
  else $error("an s2 block advanced the loop overlay during a restore");

  // PAIRS
  a_pair_banks :
  assert property (@(posedge clk) disable iff (!active_q) bp_loop_live_s2 == '1 |->
      bp_loop_ftq_idx_s2[0][0] != bp_loop_ftq_idx_s2[1][0])
  else $error("both s2 blocks wrote one loop checkpoint bank");

  a_younger_behind_older :
  assert property (@(posedge clk) disable iff (!active_q) bp_loop_live_s2[1] && assumed_valid |->
      bp_loop_live_s2[0])
  else $error("the younger s2 block is live beside an older one that is not");

  // The younger block was predicted on the older's assumed step, so the pair
  // is kept only when the final step is the same.
  a_assumed_is_final :
  assert property (@(posedge clk) disable iff (!active_q) bp_loop_live_s2 == '1 && assumed_valid
      |-> overlay_older == overlay_assumed)
  else
    $error(
        "the younger block was kept beside an older block whose step differs from its assumption"
    );

  a_update_count :
  assert property (@(posedge clk) disable iff (!active_q) bp_loop_update != 2'd3)
  else $error("more than two loop updates in a cycle");

endmodule

bind clw_loop clw_loop_checker #(
    .SLOT_WIDTH ($bits(overlay_slot_t)),
    .ENTRY_WIDTH($bits(entry_t))
) u_loop_checker (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .bp_loop_live_s2          (bp_loop_live_s2),
    .bp_loop_ftq_idx_s2       (bp_loop_ftq_idx_s2),
    .assumed_valid            (bp_loop_assumed_s2.valid),
    .bp_loop_update           (bp_loop_update),
    .overlay_older            (overlay_older_s2),
    .overlay_assumed          (overlay_assumed_s2),
    .bp_loop_restart          (bp_loop_restart),
    .bp_loop_restart_committed(bp_loop_restart_committed),
    .restore_q                (restore_q),
    .overlay                  (overlay_q),
    .entries                  (table_q)
);
