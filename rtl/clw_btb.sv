// Block BTB of 4,096 entries in two set banks of one-port SRAM.
module clw_btb
  import clw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic btb_ifu_init_done,

    // PREDICTION READ
    input  logic                      bp_btb_req_s0,
    input  clw_pc_t                   bp_btb_pc_s0,
    input  clw_pc_t                   bp_btb_pc_s1,
    output logic                      btb_bp_hit_s1,
    output logic      [          1:0] btb_bp_way_s1,
    output clw_slot_t [BTB_SLOTS-1:0] btb_bp_slots_s1,

    // UPDATE
    input  logic           bp_btb_update,        // update accepted this cycle
    // The FTQ index of the update is read only by the checker.
    /* verilator lint_off UNUSEDSIGNAL */
    input  clw_bp_update_t ftq_bp_update,
    /* verilator lint_on UNUSEDSIGNAL */
    input  clw_btb_fix_t   ftq_btb_fix,          // slot correction from an early redirect
    output logic           btb_bp_update_ready,
    output logic           btb_bp_insert,        // the update inserts a transfer
    output logic           btb_bp_insert_slot,
    output logic           btb_bp_force          // an update has waited too long
);

  localparam int unsigned SETS = 1024;
  localparam int unsigned BANKS = 2;
  localparam int unsigned ROWS = SETS / BANKS;
  localparam int unsigned ROW_WIDTH = $clog2(ROWS);
  localparam int unsigned SET_WIDTH = $clog2(SETS);
  localparam int unsigned TAG_WIDTH = 18;
  localparam int unsigned TARGET_WIDTH = VA_WIDTH - 1;
  localparam int unsigned WAIT_LIMIT = 16;

  typedef struct packed {
    logic valid;
    clw_offset_t offset;
    clw_cti_kind_e kind;
    logic [TARGET_WIDTH-1:0] target;  // bits 47 to 1
  } btb_slot_t;

  typedef struct packed {
    logic [TAG_WIDTH-1:0] tag;
    btb_slot_t [BTB_SLOTS-1:0] slots;
  } btb_entry_t;

  localparam int unsigned ENTRY_WIDTH = $bits(btb_entry_t);

  typedef btb_slot_t [BTB_SLOTS-1:0] slots_t;

  typedef struct packed {
    slots_t slots;
    logic   insert;       // the taken transfer matched no slot
    logic   insert_slot;  // where it went
  } rewrite_t;

  typedef enum logic [1:0] {
    UPDATE_IDLE,
    UPDATE_READ,  // waits to read the set
    UPDATE_PICK,  // set data returns, rewrite and choose the way
    UPDATE_WRITE
  } update_state_e;

  typedef logic [SET_WIDTH-1:0] set_t;
  typedef logic [ROW_WIDTH-1:0] row_t;

  // INDEX AND TAG
  // The hashes and slot conversions take whole records and use some bits.
  /* verilator lint_off UNUSEDSIGNAL */
  // The start offset moves a block 64 sets away, so the blocks that start
  // at different halfwords of one window do not evict each other.
  function automatic set_t set_of(clw_pc_t pc);
    return pc[14:5] ^ pc[24:15] ^ {pc[4:1], 6'b0};
  endfunction

  function automatic logic [TAG_WIDTH-1:0] tag_of(clw_pc_t pc);
    return {pc[4:1], pc[38:25]};
  endfunction

  function automatic btb_slot_t pack_slot(clw_slot_t slot);
    btb_slot_t packed_slot;
    packed_slot = '0;
    if (slot.valid) begin
      packed_slot.valid  = 1'b1;
      packed_slot.offset = slot.offset;
      packed_slot.kind   = slot.kind;
      packed_slot.target = slot.target[VA_WIDTH-1:1];
    end
    return packed_slot;
  endfunction

  function automatic clw_slot_t unpack_slot(btb_slot_t slot);
    clw_slot_t unpacked_slot;
    unpacked_slot = '0;
    if (slot.valid) begin
      unpacked_slot.valid = 1'b1;
      unpacked_slot.offset = slot.offset;
      unpacked_slot.kind = slot.kind;
      unpacked_slot.target = {{(XLEN - VA_WIDTH) {slot.target[TARGET_WIDTH-1]}}, slot.target, 1'b0};
    end
    return unpacked_slot;
  endfunction

  function automatic logic entry_valid(btb_entry_t entry);
    return entry.slots[0].valid || entry.slots[1].valid;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // SRAM PORTS
  logic [BANKS-1:0][BTB_WAYS-1:0] ram_req;
  logic [BANKS-1:0][BTB_WAYS-1:0] ram_we;
  row_t [BANKS-1:0] ram_addr;
  btb_entry_t [BANKS-1:0] ram_wdata;
  btb_entry_t [BANKS-1:0][BTB_WAYS-1:0] ram_rdata;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    for (genvar w = 0; w < BTB_WAYS; w++) begin : g_way
      clw_ram_1p #(
          .DEPTH(ROWS),
          .WIDTH(ENTRY_WIDTH)
      ) u_ram (
          .clk  (clk),
          .req  (ram_req[b][w]),
          .we   (ram_we[b][w]),
          .addr (ram_addr[b]),
          .wdata(ram_wdata[b]),
          .rdata(ram_rdata[b][w])
      );
    end
  end

  // INIT SWEEP
  logic sweep_q;
  row_t sweep_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q <= 1'b1;
      sweep_row_q <= '0;
    end else if (sweep_q) begin
      sweep_row_q <= sweep_row_q + row_t'(1);
      if (sweep_row_q == row_t'(ROWS - 1)) sweep_q <= 1'b0;
    end
  end

  assign btb_ifu_init_done = !sweep_q;

  // PREDICTION BANK
  set_t pred_set;
  logic pred_bank;
  logic pred_bank_q;

  assign pred_set  = set_of(bp_btb_pc_s0);
  assign pred_bank = pred_set[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pred_bank_q <= 1'b0;
    end else if (bp_btb_req_s0) begin
      pred_bank_q <= pred_bank;
    end
  end

  // S1 TAG COMPARE
  logic [BTB_WAYS-1:0] way_match;

  always_comb begin
    btb_bp_hit_s1 = 1'b0;
    btb_bp_way_s1 = '0;
    for (int w = 0; w < BTB_WAYS; w++) begin
      way_match[w] = entry_valid(ram_rdata[pred_bank_q][w]) &&
          (ram_rdata[pred_bank_q][w].tag == tag_of(bp_btb_pc_s1));
    end
    for (int w = BTB_WAYS - 1; w >= 0; w--) begin
      if (way_match[w]) begin
        btb_bp_hit_s1 = 1'b1;
        btb_bp_way_s1 = 2'(w);
      end
    end
    for (int s = 0; s < BTB_SLOTS; s++) begin
      btb_bp_slots_s1[s] = btb_bp_hit_s1 ?
          unpack_slot(ram_rdata[pred_bank_q][btb_bp_way_s1].slots[s]) : '0;
    end
  end

  // ENTRY REWRITE
  // The four steps of the prediction notes, on slots kept in offset order.
  function automatic rewrite_t rewrite(slots_t base, logic [BTB_SLOTS-1:0] drop, logic end_taken,
                                       btb_slot_t end_slot);
    rewrite_t result;
    slots_t kept;
    logic [BTB_SLOTS-1:0] end_match;

    // drop slots that predecode found empty, refresh the taken one
    for (int s = 0; s < BTB_SLOTS; s++) begin
      kept[s] = drop[s] ? '0 : base[s];
      end_match[s] = end_taken && kept[s].valid && (kept[s].offset == end_slot.offset);
      if (end_match[s]) begin
        kept[s].kind   = end_slot.kind;
        kept[s].target = end_slot.target;
      end
    end
    result.insert = end_taken && !(|end_match);

    // pack the kept slots from slot 0
    if (!kept[0].valid) begin
      kept[0] = kept[1];
      kept[1] = '0;
    end

    // insert into a free slot, or push out slot 1
    result.slots = kept;
    result.insert_slot = 1'b0;
    if (result.insert) begin
      if (!kept[0].valid) begin
        result.slots[0] = end_slot;
      end else if (end_slot.offset > kept[0].offset) begin
        result.slots[1] = end_slot;
        result.insert_slot = 1'b1;
      end else begin
        result.slots[0] = end_slot;
        result.slots[1] = kept[0];
      end
    end

    // keep offset order
    if (result.slots[0].valid && result.slots[1].valid &&
        (result.slots[0].offset > result.slots[1].offset)) begin
      result.slots = {result.slots[0], result.slots[1]};
      result.insert_slot = !result.insert_slot;
    end
    return result;
  endfunction

  // UPDATE DECISION
  // The rewrite of the entry as predicted decides whether the update needs
  // the SRAM at all, and where the base table sets a new counter.
  slots_t update_slots;
  btb_slot_t update_end;
  rewrite_t predicted_rewrite;

  always_comb begin
    for (int s = 0; s < BTB_SLOTS; s++) begin
      update_slots[s] = ftq_bp_update.btb_hit ? pack_slot(ftq_bp_update.slots[s]) : '0;
    end
    update_end.valid  = 1'b1;
    update_end.offset = ftq_bp_update.end_offset;
    update_end.kind   = ftq_bp_update.end_kind;
    update_end.target = ftq_bp_update.end_target[VA_WIDTH-1:1];
  end

  assign predicted_rewrite = rewrite(
      update_slots, ftq_bp_update.slot_false, ftq_bp_update.end_taken, update_end
  );
  assign btb_bp_insert = predicted_rewrite.insert;
  assign btb_bp_insert_slot = predicted_rewrite.insert_slot;

  // SLOT CORRECTION
  // A correction waits in one register and goes ahead of the next update. A
  // second one that arrives while it waits is dropped, which only leaves
  // the slot to redirect once more.
  logic fix_pending_q;
  clw_pc_t fix_pc_q;
  btb_slot_t fix_end_q;
  logic fix_start;
  slots_t fix_slots;

  always_comb begin
    fix_slots = '0;
    fix_slots[0] = fix_end_q;
  end

  // UPDATE STATE
  update_state_e state_q;
  set_t update_set_q;
  logic [TAG_WIDTH-1:0] update_tag_q;
  logic update_hit_q;
  logic [1:0] update_way_q;
  slots_t update_slots_q;
  logic [BTB_SLOTS-1:0] update_false_q;
  logic update_fix_q;  // the rewrite is a correction
  logic update_end_taken_q;
  btb_slot_t update_end_q;
  btb_entry_t write_entry_q;
  logic [4:0] wait_q;
  logic [1:0] victim_q;
  logic update_bank;
  logic update_grant;
  logic [BTB_WAYS-1:0] pick_match;
  logic [BTB_WAYS-1:0] pick_free;
  logic pick_found;
  logic [1:0] pick_way;
  logic pick_victim;
  slots_t pick_base;
  logic [BTB_SLOTS-1:0] pick_drop;
  // The base table takes its insertion from the rewrite of the entry as
  // predicted, so the insert fields of this one go unused.
  /* verilator lint_off UNUSEDSIGNAL */
  rewrite_t pick_rewrite;
  /* verilator lint_on UNUSEDSIGNAL */
  logic pick_write;
  btb_entry_t pick_entry;

  assign update_bank = update_set_q[0];
  assign update_grant = !sweep_q && !(bp_btb_req_s0 && (pred_bank == update_bank));
  assign btb_bp_update_ready = !sweep_q && !fix_pending_q &&
      ((state_q == UPDATE_IDLE) || ((state_q == UPDATE_WRITE) && update_grant));
  assign fix_start = !sweep_q && fix_pending_q &&
      ((state_q == UPDATE_IDLE) || ((state_q == UPDATE_WRITE) && update_grant));
  assign btb_bp_force = ((state_q == UPDATE_READ) || (state_q == UPDATE_WRITE)) &&
      (wait_q == 5'(WAIT_LIMIT));

  // Blocks in flight together predict from the same entry, so the entry as
  // predicted can miss the slots that older updates added. The rewrite is
  // therefore applied again to the entry as read, found by its tag, which
  // also keeps a missed block that an older update allocated from taking a
  // second way. Slots found false are matched by offset.
  always_comb begin
    for (int w = 0; w < BTB_WAYS; w++) begin
      pick_match[w] = entry_valid(ram_rdata[update_bank][w]) &&
          (ram_rdata[update_bank][w].tag == update_tag_q);
      pick_free[w] = !entry_valid(ram_rdata[update_bank][w]);
    end
    pick_found = |pick_match;

    pick_way = update_hit_q ? update_way_q : victim_q;
    pick_victim = !update_hit_q;
    for (int w = BTB_WAYS - 1; w >= 0; w--) begin
      if (!update_hit_q && pick_free[w]) begin
        pick_way = 2'(w);
        pick_victim = 1'b0;
      end
    end
    for (int w = BTB_WAYS - 1; w >= 0; w--) begin
      if (pick_match[w]) begin
        pick_way = 2'(w);
        pick_victim = 1'b0;
      end
    end

    pick_base = pick_found ? ram_rdata[update_bank][pick_way].slots : update_slots_q;
    for (int b = 0; b < BTB_SLOTS; b++) begin
      pick_drop[b] = 1'b0;
      for (int s = 0; s < BTB_SLOTS; s++) begin
        if (update_false_q[s] && update_slots_q[s].valid && pick_base[b].valid &&
            (update_slots_q[s].offset == pick_base[b].offset)) begin
          pick_drop[b] = 1'b1;
        end
      end
    end
    pick_rewrite = rewrite(pick_base, pick_drop, update_end_taken_q, update_end_q);

    pick_entry   = '0;
    if (pick_rewrite.slots[0].valid || pick_rewrite.slots[1].valid) begin
      pick_entry.tag   = update_tag_q;
      pick_entry.slots = pick_rewrite.slots;
    end
    pick_write = pick_found ? (pick_rewrite.slots != pick_base) :
        (pick_entry.slots[0].valid || pick_entry.slots[1].valid);

    // A correction changes a slot that is still there and adds nothing
    if (update_fix_q && (!pick_found || pick_rewrite.insert)) pick_write = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= UPDATE_IDLE;
      wait_q <= '0;
      victim_q <= '0;
      fix_pending_q <= 1'b0;
    end else begin
      case (state_q)
        UPDATE_READ: if (update_grant) state_q <= UPDATE_PICK;
        UPDATE_PICK: state_q <= pick_write ? UPDATE_WRITE : UPDATE_IDLE;
        UPDATE_WRITE: if (update_grant) state_q <= UPDATE_IDLE;
        default: ;
      endcase

      if (bp_btb_update && (predicted_rewrite.slots != update_slots)) state_q <= UPDATE_READ;
      if (fix_start) state_q <= UPDATE_READ;

      fix_pending_q <= ftq_btb_fix.valid || (fix_pending_q && !fix_start);

      if (((state_q == UPDATE_READ) || (state_q == UPDATE_WRITE)) && !update_grant) begin
        wait_q <= wait_q + 5'd1;
      end else begin
        wait_q <= '0;
      end

      if ((state_q == UPDATE_PICK) && pick_write && pick_victim) victim_q <= victim_q + 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (ftq_btb_fix.valid && (!fix_pending_q || fix_start)) begin
      fix_pc_q <= ftq_btb_fix.start_pc;
      fix_end_q.valid <= 1'b1;
      fix_end_q.offset <= ftq_btb_fix.offset;
      fix_end_q.kind <= ftq_btb_fix.kind;
      fix_end_q.target <= ftq_btb_fix.target[VA_WIDTH-1:1];
    end
    if (bp_btb_update) begin
      update_set_q <= set_of(ftq_bp_update.start_pc);
      update_tag_q <= tag_of(ftq_bp_update.start_pc);
      update_hit_q <= ftq_bp_update.btb_hit;
      update_way_q <= ftq_bp_update.btb_way;
      update_slots_q <= update_slots;
      update_false_q <= ftq_bp_update.slot_false;
      update_fix_q <= 1'b0;
      update_end_taken_q <= ftq_bp_update.end_taken;
      update_end_q <= update_end;
    end else if (fix_start) begin
      update_set_q <= set_of(fix_pc_q);
      update_tag_q <= tag_of(fix_pc_q);
      update_hit_q <= 1'b0;
      update_slots_q <= fix_slots;
      update_false_q <= {1'b0, fix_end_q.kind == CTI_NONE};
      update_fix_q <= 1'b1;
      update_end_taken_q <= fix_end_q.kind != CTI_NONE;
      update_end_q <= fix_end_q;
    end
    if (state_q == UPDATE_PICK) begin
      update_way_q  <= pick_way;
      write_entry_q <= pick_entry;
    end
  end

  // BANK REQUESTS
  // The sweep owns both banks, then a prediction read, then the update.
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      ram_req[b] = '0;
      ram_we[b] = '0;
      ram_addr[b] = update_set_q[SET_WIDTH-1:1];
      ram_wdata[b] = write_entry_q;
      if (sweep_q) begin
        ram_req[b] = '1;
        ram_we[b] = '1;
        ram_addr[b] = sweep_row_q;
        ram_wdata[b] = '0;
      end else if (bp_btb_req_s0 && (pred_bank == 1'(b))) begin
        ram_req[b]  = '1;
        ram_addr[b] = pred_set[SET_WIDTH-1:1];
      end else if (update_bank == 1'(b)) begin
        if (state_q == UPDATE_READ) begin
          ram_req[b] = '1;
        end else if (state_q == UPDATE_WRITE) begin
          ram_req[b][update_way_q] = 1'b1;
          ram_we[b][update_way_q]  = 1'b1;
        end
      end
    end
  end

  // Direction training belongs to the base table.
  logic unused_update;
  assign unused_update = ^{ftq_bp_update.meta, ftq_bp_update.slot_exec, ftq_bp_update.slot_taken};

endmodule
