// Hit block of the micro-op cache, built from the data ways one cycle after the lookup.
module clw_uopc_hit
  import clw_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic rec_ifu_kill,
    input logic rec_ifu_redirect_valid,

    // LOOKUP
    input logic look_take_hit,
    input clw_ftq_idx_t look_ftq_idx,
    input logic [XLEN-1:5] look_window,
    input logic look_wait_valid,
    input clw_ftq_idx_t look_wait_idx,
    input logic [4:0] look_count,
    input logic look_taken,
    input clw_pc_t look_target,
    input logic [UOPC_WAYS-1:0] look_first,  // the line with the block's head
    input logic [UOPC_WAYS-1:0] look_second,  // own line of base 1 to 8
    input logic [UOPC_WAYS-1:0] look_third,  // own line of base 9 to 15
    input logic [2:0] look_shift,

    // DATA WAYS
    input clw_uopc_line_t [UOPC_WAYS-1:0] ram_rdata,

    // WRITER
    output logic uopc_wr_valid,
    output clw_uopc_block_t uopc_wr_block
);

  // U1
  logic valid_q;
  clw_ftq_idx_t idx_q;
  logic [XLEN-1:5] window_q;
  logic wait_valid_q;
  clw_ftq_idx_t wait_idx_q;
  logic [4:0] count_q;
  logic taken_q;
  clw_pc_t target_q;
  logic [UOPC_WAYS-1:0] first_q;
  logic [UOPC_WAYS-1:0] second_q;
  logic [UOPC_WAYS-1:0] third_q;
  logic [2:0] shift_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= look_take_hit;
    end
  end

  always_ff @(posedge clk) begin
    if (look_take_hit) begin
      idx_q <= look_ftq_idx;
      window_q <= look_window;
      wait_valid_q <= look_wait_valid;
      wait_idx_q <= look_wait_idx;
      count_q <= look_count;
      taken_q <= look_taken;
      target_q <= look_target;
      first_q <= look_first;
      second_q <= look_second;
      third_q <= look_third;
      shift_q <= look_shift;
    end
  end

  // LINES END TO END
  // The three lines laid end to end hold the block from slot shift on, so
  // each micro-op of the block has eight sources.
  clw_uopc_line_t [2:0] hit_line;
  clw_uopc_entry_t [3*UOPC_LINE_UOPS-1:0] hit_slots;
  clw_uopc_entry_t [UOPC_BLOCK_UOPS-1:0] hit_entry;

  always_comb begin
    hit_line = '0;
    for (int way = 0; way < UOPC_WAYS; way++) begin
      if (first_q[way]) hit_line[0] = hit_line[0] | ram_rdata[way];
      if (second_q[way]) hit_line[1] = hit_line[1] | ram_rdata[way];
      if (third_q[way]) hit_line[2] = hit_line[2] | ram_rdata[way];
    end
    hit_slots = hit_line;
    for (int index = 0; index < UOPC_BLOCK_UOPS; index++) begin
      hit_entry[index] = hit_slots[5'(index)+5'(shift_q)];
    end
  end

  // REBUILT FIELDS
  always_comb begin
    clw_uopc_entry_t entry;
    uopc_wr_block = '0;
    uopc_wr_block.ftq_idx = idx_q;
    uopc_wr_block.wait_valid = wait_valid_q;
    uopc_wr_block.wait_idx = wait_idx_q;
    uopc_wr_block.count = count_q;
    for (int index = 0; index < UOPC_BLOCK_UOPS; index++) begin
      entry = hit_entry[index];
      if (5'(index) < count_q) begin
        uopc_wr_block.uops[index].pc = {window_q, entry.position, 1'b0};
        uopc_wr_block.uops[index].ftq_idx = idx_q;
        uopc_wr_block.uops[index].offset = entry.offset;
        uopc_wr_block.uops[index].eob = 5'(index) == count_q - 5'd1;
        uopc_wr_block.uops[index].inst_count = entry.inst_count;
        uopc_wr_block.uops[index].inst = entry.inst;
        uopc_wr_block.uops[index].uop_class = entry.uop_class;
        uopc_wr_block.uops[index].fusion = entry.fusion;
        uopc_wr_block.uops[index].rd = entry.rd;
        uopc_wr_block.uops[index].rs1 = entry.rs1;
        uopc_wr_block.uops[index].rs2 = entry.rs2;
        uopc_wr_block.uops[index].rs3 = entry.rs3;
        uopc_wr_block.uops[index].imm = entry.imm;
        uopc_wr_block.uops[index].cti_kind = entry.cti_kind;
        if (taken_q && (5'(index) == count_q - 5'd1)) begin
          uopc_wr_block.uops[index].pred_taken  = 1'b1;
          uopc_wr_block.uops[index].pred_target = target_q;
        end
      end
    end
  end

  // A redirect in the u1 cycle drops the block, as it clears f1.
  assign uopc_wr_valid = valid_q && !rec_ifu_kill && !rec_ifu_redirect_valid;

endmodule
