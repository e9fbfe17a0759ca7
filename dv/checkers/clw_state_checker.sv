// Reports the predictor state seen by the s0 block to the harness, which compares it with the model.
module clw_state_checker
  import clw_pkg::*;
#(
    parameter bit RAS_VIEW = 1'b0,  // bound into clw_ras rather than clw_bp
    parameter bit LOOP_VIEW = 1'b0,  // bound into clw_loop
    localparam int unsigned LOOP_ENTRY_WIDTH = $clog2(LOOP_ENTRIES),
    localparam int unsigned LOOP_SLOT_BITS = 2 + LOOP_ENTRY_WIDTH + LOOP_TAG_WIDTH + LOOP_COUNT_WIDTH,
    localparam int unsigned LOOP_OVERLAY_BITS = LOOP_OVERLAY_SLOTS * LOOP_SLOT_BITS
) (
    input logic clk,
    input logic rst_n,
    input logic restart_s0,
    input clw_pc_t start_pc_s0,
    input logic [GHIST_MAX_LENGTH-1:0] ghist_s0,
    input logic [PATH_WIDTH-1:0] path_s0,
    input logic [4:0] ras_tos,
    input logic [XLEN-1:0] ras_stack[32],
    input logic [LOOP_OVERLAY_BITS-1:0] loop_overlay  // slot 0 in the low bits
);

  import "DPI-C" function void clw_state_restart(
    input longint unsigned start_pc,
    input bit [GHIST_MAX_LENGTH-1:0] ghist,
    input shortint unsigned path
  );

  import "DPI-C" function void clw_state_ras(
    input byte unsigned tos,
    input bit [32*XLEN-1:0] entries
  );

  import "DPI-C" function void clw_state_loop(input bit [LOOP_OVERLAY_BITS-1:0] overlay);

  // Reset is flopped so that the bound unit's reset lint rule sees no synchronous use of rst_n.
  logic active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  logic [31:0][XLEN-1:0] ras_stack_packed;

  for (genvar entry = 0; entry < 32; entry++) begin : g_pack
    assign ras_stack_packed[entry] = ras_stack[entry];
  end

  // REPORTS
  // The RAS and loop views are sent every cycle, because only clw_bp knows when a
  // restart block sits in s0. The harness pairs the two by clock edge.
  always @(posedge clk) begin
    if (active_q && RAS_VIEW) begin
      clw_state_ras({3'b000, ras_tos}, ras_stack_packed);
    end
    if (active_q && LOOP_VIEW) begin
      clw_state_loop(loop_overlay);
    end
    if (active_q && !RAS_VIEW && restart_s0) begin
      clw_state_restart(start_pc_s0, ghist_s0, path_s0);
    end
  end

endmodule

bind clw_bp clw_state_checker #(
    .RAS_VIEW(1'b0)
) u_state_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .restart_s0  (bp_obs_restart_s0),
    .start_pc_s0 (bp_obs_start_pc_s0),
    .ghist_s0    (bp_obs_ghist_s0),
    .path_s0     (bp_obs_path_s0),
    .ras_tos     (5'd0),
    .ras_stack   ('{default: '0}),
    .loop_overlay('0)
);

bind clw_ras clw_state_checker #(
    .RAS_VIEW(1'b1)
) u_state_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .restart_s0  (1'b0),
    .start_pc_s0 ('0),
    .ghist_s0    ('0),
    .path_s0     (16'd0),
    .ras_tos     (ras_obs_tos),
    .ras_stack   (ras_obs_stack),
    .loop_overlay('0)
);

bind clw_loop clw_state_checker #(
    .LOOP_VIEW(1'b1)
) u_state_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .restart_s0  (1'b0),
    .start_pc_s0 ('0),
    .ghist_s0    ('0),
    .path_s0     (16'd0),
    .ras_tos     (5'd0),
    .ras_stack   ('{default: '0}),
    .loop_overlay(loop_obs_overlay)
);
