// Block BTB of 4,096 entries in two set banks of one-port SRAM, held as two copies.
module clw_btb
  import clw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic btb_ifu_init_done,

    // PREDICTION READ OF COPY A
    input  logic                      bp_btb_req_s0,
    input  clw_pc_t                   bp_btb_pc_s0,
    input  clw_pc_t                   bp_btb_pc_s1,
    output logic                      btb_bp_hit_s1,
    output logic      [          1:0] btb_bp_way_s1,
    output clw_slot_t [BTB_SLOTS-1:0] btb_bp_slots_s1,

    // PREDICTION READ OF COPY B
    input  logic                      bp_btb_copy_b_req_s0,
    input  clw_pc_t                   bp_btb_copy_b_pc_s0,
    input  clw_pc_t                   bp_btb_copy_b_pc_s1,
    output logic                      btb_bp_copy_b_hit_s1,
    output logic      [          1:0] btb_bp_copy_b_way_s1,
    output clw_slot_t [BTB_SLOTS-1:0] btb_bp_copy_b_slots_s1,

    // UPDATE
    input clw_block_count_t bp_btb_update,  // blocks accepted
    input logic [BLOCKS_PER_CYCLE-1:0] ftq_bp_update_valid,
    // The FTQ index of the update is read only by the checker.
    /* verilator lint_off UNUSEDSIGNAL */
    input clw_bp_update_t [BLOCKS_PER_CYCLE-1:0] ftq_bp_update,
    /* verilator lint_on UNUSEDSIGNAL */
    input clw_btb_fix_t ftq_btb_fix,  // slot correction from an early redirect
    output clw_block_count_t btb_bp_update_take,
    output logic [BLOCKS_PER_CYCLE-1:0] btb_bp_insert,  // the update inserts a transfer
    output logic [BLOCKS_PER_CYCLE-1:0] btb_bp_insert_slot,
    output logic btb_bp_force  // a write has waited too long
);

  localparam int unsigned SETS = 1024;
  localparam int unsigned BANKS = 2;
  localparam int unsigned COPIES = 2;  // copy A, then copy B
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

  typedef struct packed {
    logic hit;
    logic [1:0] way;
    clw_slot_t [BTB_SLOTS-1:0] slots;
  } lookup_t;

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

  // S1 TAG COMPARE
  function automatic lookup_t lookup(btb_entry_t [BTB_WAYS-1:0] entries, clw_pc_t pc);
    lookup_t result;
    logic [BTB_WAYS-1:0] way_match;
    result = '0;
    for (int w = 0; w < BTB_WAYS; w++) begin
      way_match[w] = entry_valid(entries[w]) && (entries[w].tag == tag_of(pc));
    end
    for (int w = BTB_WAYS - 1; w >= 0; w--) begin
      if (way_match[w]) begin
        result.hit = 1'b1;
        result.way = 2'(w);
      end
    end
    for (int s = 0; s < BTB_SLOTS; s++) begin
      result.slots[s] = result.hit ? unpack_slot(entries[result.way].slots[s]) : '0;
    end
    return result;
  endfunction

  // SRAM PORTS
  logic [COPIES-1:0][BANKS-1:0][BTB_WAYS-1:0] ram_req;
  logic [COPIES-1:0][BANKS-1:0][BTB_WAYS-1:0] ram_we;
  row_t [COPIES-1:0][BANKS-1:0] ram_addr;
  btb_entry_t [COPIES-1:0][BANKS-1:0] ram_wdata;
  btb_entry_t [COPIES-1:0][BANKS-1:0][BTB_WAYS-1:0] ram_rdata;

  for (genvar c = 0; c < COPIES; c++) begin : g_copy
    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      for (genvar w = 0; w < BTB_WAYS; w++) begin : g_way
        clw_ram_1p #(
            .DEPTH(ROWS),
            .WIDTH(ENTRY_WIDTH)
        ) u_ram (
            .clk  (clk),
            .req  (ram_req[c][b][w]),
            .we   (ram_we[c][b][w]),
            .addr (ram_addr[c][b]),
            .wdata(ram_wdata[c][b]),
            .rdata(ram_rdata[c][b][w])
        );
      end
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

  // PREDICTION BANKS
  set_t pred_set;
  logic pred_bank;
  logic pred_bank_q;
  set_t copy_b_set;
  logic copy_b_bank;
  logic copy_b_bank_q;

  assign pred_set = set_of(bp_btb_pc_s0);
  assign pred_bank = pred_set[0];
  assign copy_b_set = set_of(bp_btb_copy_b_pc_s0);
  assign copy_b_bank = copy_b_set[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pred_bank_q   <= 1'b0;
      copy_b_bank_q <= 1'b0;
    end else begin
      if (bp_btb_req_s0) pred_bank_q <= pred_bank;
      if (bp_btb_copy_b_req_s0) copy_b_bank_q <= copy_b_bank;
    end
  end

  // S1 RESULTS
  lookup_t copy_a_s1;
  lookup_t copy_b_s1;

  assign copy_a_s1 = lookup(ram_rdata[0][pred_bank_q], bp_btb_pc_s1);
  assign copy_b_s1 = lookup(ram_rdata[1][copy_b_bank_q], bp_btb_copy_b_pc_s1);

  assign btb_bp_hit_s1 = copy_a_s1.hit;
  assign btb_bp_way_s1 = copy_a_s1.way;
  assign btb_bp_slots_s1 = copy_a_s1.slots;
  assign btb_bp_copy_b_hit_s1 = copy_b_s1.hit;
  assign btb_bp_copy_b_way_s1 = copy_b_s1.way;
  assign btb_bp_copy_b_slots_s1 = copy_b_s1.slots;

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
  // the SRAM at all, and where the base table sets a new counter. The second
  // block of a pair is taken only when it needs no write.
  slots_t [BLOCKS_PER_CYCLE-1:0] pair_slots;
  btb_slot_t [BLOCKS_PER_CYCLE-1:0] pair_end;
  rewrite_t [BLOCKS_PER_CYCLE-1:0] predicted_rewrite;
  logic [BLOCKS_PER_CYCLE-1:0] pair_quiet;
  slots_t update_slots;
  btb_slot_t update_end;

  always_comb begin
    for (int k = 0; k < BLOCKS_PER_CYCLE; k++) begin
      for (int s = 0; s < BTB_SLOTS; s++) begin
        pair_slots[k][s] = ftq_bp_update[k].btb_hit ? pack_slot(ftq_bp_update[k].slots[s]) : '0;
      end
      pair_end[k].valid = 1'b1;
      pair_end[k].offset = ftq_bp_update[k].end_offset;
      pair_end[k].kind = ftq_bp_update[k].end_kind;
      pair_end[k].target = ftq_bp_update[k].end_target[VA_WIDTH-1:1];
      predicted_rewrite[k] = rewrite(pair_slots[k], ftq_bp_update[k].slot_false,
                                     ftq_bp_update[k].end_taken, pair_end[k]);
      pair_quiet[k] = predicted_rewrite[k].slots == pair_slots[k];
      btb_bp_insert[k] = predicted_rewrite[k].insert;
      btb_bp_insert_slot[k] = predicted_rewrite[k].insert_slot;
    end
  end

  assign update_slots = pair_slots[0];
  assign update_end   = pair_end[0];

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
  logic read_grant;
  logic write_grant;
  logic update_grant;
  logic ready;
  logic [BANKS-1:0] lag_valid_q;  // copy B lag register of each bank
  row_t [BANKS-1:0] lag_row_q;
  logic [BANKS-1:0][1:0] lag_way_q;
  btb_entry_t [BANKS-1:0] lag_entry_q;
  logic [BANKS-1:0][4:0] lag_wait_q;
  logic [BANKS-1:0] lag_load;
  logic [BANKS-1:0] lag_go;
  logic [BANKS-1:0] lag_late;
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

  // A write of copy A also waits until the lag register of its bank has
  // passed the last write on to copy B.
  assign update_bank = update_set_q[0];
  assign read_grant = !sweep_q && !(bp_btb_req_s0 && (pred_bank == update_bank));
  assign write_grant = read_grant && !lag_valid_q[update_bank];
  assign update_grant = (state_q == UPDATE_WRITE) ? write_grant : read_grant;
  assign ready = !sweep_q && !fix_pending_q &&
      ((state_q == UPDATE_IDLE) || ((state_q == UPDATE_WRITE) && write_grant));
  assign fix_start = !sweep_q && fix_pending_q &&
      ((state_q == UPDATE_IDLE) || ((state_q == UPDATE_WRITE) && write_grant));
  assign btb_bp_update_take = !ready ? 2'd0 :
      (ftq_bp_update_valid[1] && pair_quiet[1]) ? 2'd2 : 2'd1;
  assign btb_bp_force = (((state_q == UPDATE_READ) || (state_q == UPDATE_WRITE)) &&
      (wait_q == 5'(WAIT_LIMIT))) || (|lag_late);

  // Blocks in flight together predict from the same entry, so the entry as
  // predicted can miss the slots that older updates added. The rewrite is
  // therefore applied again to the entry as read, found by its tag, which
  // also keeps a missed block that an older update allocated from taking a
  // second way. Slots found false are matched by offset.
  always_comb begin
    for (int w = 0; w < BTB_WAYS; w++) begin
      pick_match[w] = entry_valid(ram_rdata[0][update_bank][w]) &&
          (ram_rdata[0][update_bank][w].tag == update_tag_q);
      pick_free[w] = !entry_valid(ram_rdata[0][update_bank][w]);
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

    pick_base = pick_found ? ram_rdata[0][update_bank][pick_way].slots : update_slots_q;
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

      if ((bp_btb_update != '0) && !pair_quiet[0]) state_q <= UPDATE_READ;
      if (fix_start) state_q <= UPDATE_READ;

      fix_pending_q <= ftq_btb_fix.valid || (fix_pending_q && !fix_start);

      if (((state_q == UPDATE_READ) || (state_q == UPDATE_WRITE)) && !update_grant) begin
        if (wait_q != 5'(WAIT_LIMIT)) wait_q <= wait_q + 5'd1;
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
    if (bp_btb_update != '0) begin
      update_set_q <= set_of(ftq_bp_update[0].start_pc);
      update_tag_q <= tag_of(ftq_bp_update[0].start_pc);
      update_hit_q <= ftq_bp_update[0].btb_hit;
      update_way_q <= ftq_bp_update[0].btb_way;
      update_slots_q <= update_slots;
      update_false_q <= ftq_bp_update[0].slot_false;
      update_fix_q <= 1'b0;
      update_end_taken_q <= ftq_bp_update[0].end_taken;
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

  // LAG REGISTERS OF COPY B
  // Each write of copy A waits here for a cycle in which the copy B read
  // leaves its bank free. Update reads use copy A only.
  for (genvar b = 0; b < BANKS; b++) begin : g_lag
    assign lag_load[b] = (state_q == UPDATE_WRITE) && write_grant && (update_bank == b[0]);
    assign lag_go[b] = lag_valid_q[b] && !sweep_q &&
        !(bp_btb_copy_b_req_s0 && (copy_b_bank == b[0]));
    assign lag_late[b] = lag_valid_q[b] && (lag_wait_q[b] == 5'(WAIT_LIMIT));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lag_valid_q[b] <= 1'b0;
        lag_wait_q[b]  <= '0;
      end else if (lag_load[b]) begin
        lag_valid_q[b] <= 1'b1;
        lag_wait_q[b]  <= '0;
      end else if (lag_go[b]) begin
        lag_valid_q[b] <= 1'b0;
        lag_wait_q[b]  <= '0;
      end else if (lag_valid_q[b] && !lag_late[b]) begin
        lag_wait_q[b] <= lag_wait_q[b] + 5'd1;
      end
    end

    always_ff @(posedge clk) begin
      if (lag_load[b]) begin
        lag_row_q[b]   <= update_set_q[SET_WIDTH-1:1];
        lag_way_q[b]   <= update_way_q;
        lag_entry_q[b] <= write_entry_q;
      end
    end
  end

  // BANK REQUESTS
  // The sweep owns every bank of both copies. In copy A a prediction read
  // comes next and then the update, in copy B the read and then the lag write.
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      ram_req[0][b] = '0;
      ram_we[0][b] = '0;
      ram_addr[0][b] = update_set_q[SET_WIDTH-1:1];
      ram_wdata[0][b] = write_entry_q;
      if (sweep_q) begin
        ram_req[0][b] = '1;
        ram_we[0][b] = '1;
        ram_addr[0][b] = sweep_row_q;
        ram_wdata[0][b] = '0;
      end else if (bp_btb_req_s0 && (pred_bank == 1'(b))) begin
        ram_req[0][b]  = '1;
        ram_addr[0][b] = pred_set[SET_WIDTH-1:1];
      end else if (update_bank == 1'(b)) begin
        if (state_q == UPDATE_READ) begin
          ram_req[0][b] = '1;
        end else if (lag_load[b]) begin
          ram_req[0][b][update_way_q] = 1'b1;
          ram_we[0][b][update_way_q]  = 1'b1;
        end
      end

      ram_req[1][b] = '0;
      ram_we[1][b] = '0;
      ram_addr[1][b] = lag_row_q[b];
      ram_wdata[1][b] = lag_entry_q[b];
      if (sweep_q) begin
        ram_req[1][b] = '1;
        ram_we[1][b] = '1;
        ram_addr[1][b] = sweep_row_q;
        ram_wdata[1][b] = '0;
      end else if (bp_btb_copy_b_req_s0 && (copy_b_bank == 1'(b))) begin
        ram_req[1][b]  = '1;
        ram_addr[1][b] = copy_b_set[SET_WIDTH-1:1];
      end else if (lag_go[b]) begin
        ram_req[1][b][lag_way_q[b]] = 1'b1;
        ram_we[1][b][lag_way_q[b]]  = 1'b1;
      end
    end
  end

  // Direction training belongs to the base table.
  logic unused_update;
  assign unused_update = ^{
      ftq_bp_update[0].meta,
      ftq_bp_update[0].slot_exec,
      ftq_bp_update[0].slot_taken,
      ftq_bp_update[1].meta,
      ftq_bp_update[1].slot_exec,
      ftq_bp_update[1].slot_taken,
      ftq_bp_update_valid[0]
  };

endmodule
