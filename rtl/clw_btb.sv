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
    input  clw_bp_update_t ftq_bp_update,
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

  typedef enum logic [1:0] {
    UPDATE_IDLE,
    UPDATE_READ,  // allocation waits to read its set
    UPDATE_PICK,  // set data returns, choose the way
    UPDATE_WRITE
  } update_state_e;

  typedef logic [SET_WIDTH-1:0] set_t;
  typedef logic [ROW_WIDTH-1:0] row_t;

  // INDEX AND TAG
  // The hashes and slot conversions take whole records and use some bits.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic set_t set_of(clw_pc_t pc);
    return pc[14:5] ^ pc[24:15];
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
  // Computed from the update record as it arrives. Predicted slots are
  // already in offset order, so the rewrite only needs one final swap.
  btb_slot_t [BTB_SLOTS-1:0] old_slots;
  btb_slot_t [BTB_SLOTS-1:0] kept_slots;
  btb_slot_t [BTB_SLOTS-1:0] new_slots;
  btb_slot_t end_slot;
  logic [BTB_SLOTS-1:0] end_match;
  logic insert;
  logic insert_slot;
  btb_entry_t new_entry;
  logic entry_changed;

  always_comb begin
    end_slot.valid  = 1'b1;
    end_slot.offset = ftq_bp_update.end_offset;
    end_slot.kind   = ftq_bp_update.end_kind;
    end_slot.target = ftq_bp_update.end_target[VA_WIDTH-1:1];

    // drop slots that predecode found empty, refresh the taken one
    for (int s = 0; s < BTB_SLOTS; s++) begin
      old_slots[s] = ftq_bp_update.btb_hit ? pack_slot(ftq_bp_update.slots[s]) : '0;
      kept_slots[s] = ftq_bp_update.slot_false[s] ? '0 : old_slots[s];
      end_match[s] = ftq_bp_update.end_taken && kept_slots[s].valid &&
          (kept_slots[s].offset == ftq_bp_update.end_offset);
      if (end_match[s]) begin
        kept_slots[s].kind   = end_slot.kind;
        kept_slots[s].target = end_slot.target;
      end
    end
    insert = ftq_bp_update.end_taken && !(|end_match);

    // pack the kept slots from slot 0
    if (!kept_slots[0].valid) begin
      kept_slots[0] = kept_slots[1];
      kept_slots[1] = '0;
    end

    // insert into a free slot, or push out slot 1
    new_slots   = kept_slots;
    insert_slot = 1'b0;
    if (insert) begin
      if (!kept_slots[0].valid) begin
        new_slots[0] = end_slot;
      end else if (end_slot.offset > kept_slots[0].offset) begin
        new_slots[1] = end_slot;
        insert_slot  = 1'b1;
      end else begin
        new_slots[0] = end_slot;
        new_slots[1] = kept_slots[0];
      end
    end

    // keep offset order
    if (new_slots[0].valid && new_slots[1].valid && (new_slots[0].offset > new_slots[1].offset)) begin
      new_slots   = {new_slots[0], new_slots[1]};
      insert_slot = !insert_slot;
    end

    new_entry = '0;
    if (new_slots[0].valid || new_slots[1].valid) begin
      new_entry.tag   = tag_of(ftq_bp_update.start_pc);
      new_entry.slots = new_slots;
    end
    entry_changed = new_slots != old_slots;
  end

  assign btb_bp_insert = insert;
  assign btb_bp_insert_slot = insert_slot;

  // UPDATE STATE
  update_state_e state_q;
  set_t update_set_q;
  logic [1:0] update_way_q;
  btb_entry_t update_entry_q;
  logic [4:0] wait_q;
  logic [1:0] victim_q;
  logic update_bank;
  logic update_grant;
  logic [BTB_WAYS-1:0] pick_match;
  logic [BTB_WAYS-1:0] pick_free;
  logic [1:0] pick_way;
  logic pick_victim;

  assign update_bank = update_set_q[0];
  assign update_grant = !sweep_q && !(bp_btb_req_s0 && (pred_bank == update_bank));
  assign btb_bp_update_ready = !sweep_q &&
      ((state_q == UPDATE_IDLE) || ((state_q == UPDATE_WRITE) && update_grant));
  assign btb_bp_force = ((state_q == UPDATE_READ) || (state_q == UPDATE_WRITE)) &&
      (wait_q == 5'(WAIT_LIMIT));

  // A missed block may have been allocated by an older update since it was
  // predicted. Its tag is then reused so that one set never holds it twice.
  always_comb begin
    pick_way = victim_q;
    pick_victim = 1'b1;
    for (int w = 0; w < BTB_WAYS; w++) begin
      pick_match[w] = entry_valid(ram_rdata[update_bank][w]) &&
          (ram_rdata[update_bank][w].tag == update_entry_q.tag);
      pick_free[w] = !entry_valid(ram_rdata[update_bank][w]);
    end
    for (int w = BTB_WAYS - 1; w >= 0; w--) begin
      if (pick_free[w]) begin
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
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q  <= UPDATE_IDLE;
      wait_q   <= '0;
      victim_q <= '0;
    end else begin
      case (state_q)
        UPDATE_READ: if (update_grant) state_q <= UPDATE_PICK;
        UPDATE_PICK: state_q <= UPDATE_WRITE;
        UPDATE_WRITE: if (update_grant) state_q <= UPDATE_IDLE;
        default: ;
      endcase

      if (bp_btb_update) begin
        if (ftq_bp_update.btb_hit && entry_changed) state_q <= UPDATE_WRITE;
        else if (!ftq_bp_update.btb_hit && insert) state_q <= UPDATE_READ;
      end

      if (((state_q == UPDATE_READ) || (state_q == UPDATE_WRITE)) && !update_grant) begin
        wait_q <= wait_q + 5'd1;
      end else begin
        wait_q <= '0;
      end

      if ((state_q == UPDATE_PICK) && pick_victim) victim_q <= victim_q + 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (bp_btb_update) begin
      update_set_q   <= set_of(ftq_bp_update.start_pc);
      update_way_q   <= ftq_bp_update.btb_way;
      update_entry_q <= new_entry;
    end else if (state_q == UPDATE_PICK) begin
      update_way_q <= pick_way;
    end
  end

  // BANK REQUESTS
  // The sweep owns both banks, then a prediction read, then the update.
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      ram_req[b] = '0;
      ram_we[b] = '0;
      ram_addr[b] = update_set_q[SET_WIDTH-1:1];
      ram_wdata[b] = update_entry_q;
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
