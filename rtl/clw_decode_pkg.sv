// Records passed from predecode to decode.
package clw_decode_pkg;

  import clw_pkg::*;

  localparam int unsigned PD_SLOTS = 16;  // records predecode can write in one cycle
  localparam int unsigned IBUF_ENTRIES = 32;
  localparam int unsigned IBUF_PTR_WIDTH = 5;
  localparam int unsigned IBUF_COUNT_WIDTH = 6;
  localparam int unsigned UOP_LANES = 8;

  typedef logic [4:0] clw_slot_count_t;  // 0 to 16

  typedef struct packed {
    clw_pc_t pc;
    clw_ftq_idx_t ftq_idx;
    clw_offset_t offset;  // last halfword of the instruction
    logic eob;
    logic [31:0] raw;  // as fetched, an RVC instruction in bits 15:0
    logic pred_taken;
    clw_pc_t pred_target;
    logic exc_valid;  // fetch fault
    clw_exc_cause_e exc_cause;
    logic exc_second;  // fault on the second halfword, tval is pc + 2
  } clw_pd_inst_t;

endpackage
