// Update record of one retired block from flat testbench inputs, metadata left zero.
module tb_update_record
  import clw_pkg::*;
(
    input  clw_pc_t                        pc,
    input  logic           [BTB_SLOTS-1:0] valid,
    input  logic           [BTB_SLOTS-1:0] conditional,
    input  logic           [          4:0] offset0,
    input  logic           [          4:0] offset1,
    input  logic           [BTB_SLOTS-1:0] exec,
    input  logic           [BTB_SLOTS-1:0] taken,
    input  logic           [          4:0] end_offset,
    input  logic                           end_taken,
    input  logic                           end_conditional,
    output clw_bp_update_t                 record
);

  always_comb begin
    record = '0;
    record.start_pc = pc;
    record.slots[0].valid = valid[0];
    record.slots[0].offset = offset0;
    record.slots[0].kind = conditional[0] ? CTI_COND : CTI_JUMP;
    record.slots[1].valid = valid[1];
    record.slots[1].offset = offset1;
    record.slots[1].kind = conditional[1] ? CTI_COND : CTI_JUMP;
    record.slot_exec = exec;
    record.slot_taken = taken;
    record.end_offset = end_offset;
    record.end_taken = end_taken;
    record.end_kind = end_conditional ? CTI_COND : CTI_JUMP;
  end

endmodule
