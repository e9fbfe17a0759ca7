// Update engine of the tagged tables, with init sweep and useful reset.
module clw_tage_update
  import clw_pkg::*;
#(
    localparam int unsigned ROWS       = 512,
    localparam int unsigned ROW_WIDTH  = $clog2(ROWS),
    localparam int unsigned ENTRY_BITS = $bits(clw_tage_entry_t)
) (
    input logic clk,
    input logic rst_n,

    input logic tage_update_read_s0,  // s0 owns every bank this cycle

    // BLOCK UPDATE
    input  logic           bp_tage_update,
    // Only the direction fields of the update are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  clw_bp_update_t ftq_bp_update,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic           update_tage_init_done,
    output logic           update_tage_ready,
    output logic           update_tage_force,
    output logic           update_tage_busy,

    // STATE SEEN BY PREDICTIONS
    output logic [TAGE_WRITES_WIDTH-1:0] update_tage_writes,           // entry changes so far
    output logic                         update_tage_prefer_alternate,

    // TABLE PORTS
    output logic                                                    update_table_req,
    output logic [TAGE_TABLES-1:0][BTB_SLOTS-1:0]                   update_table_we,
    output logic [TAGE_TABLES-1:0][ROW_WIDTH-1:0]                   update_table_row,
    output logic [TAGE_TABLES-1:0][BTB_SLOTS-1:0][2*ENTRY_BITS-1:0] update_table_wdata,
    input  logic [TAGE_TABLES-1:0][BTB_SLOTS-1:0][2*ENTRY_BITS-1:0] table_update_rdata,

    // ROW CACHE, ONE ROW OF BOTH BANKS PER TABLE
    output logic [TAGE_TABLES-1:0]                                  update_table_cache_valid,
    output logic [TAGE_TABLES-1:0][ROW_WIDTH-1:0]                   update_table_cache_row,
    output logic [TAGE_TABLES-1:0][BTB_SLOTS-1:0][2*ENTRY_BITS-1:0] update_table_cache_data
);

  localparam int unsigned WAIT_LIMIT = 16;
  localparam int unsigned ALLOC_COUNT_WIDTH = 12;  // useful reset every 4,096 allocations
  localparam logic [TAGE_CTR_WIDTH-1:0] CTR_MAX = 3'b011;
  localparam logic [TAGE_CTR_WIDTH-1:0] CTR_MIN = 3'b100;
  localparam logic [TAGE_CTR_WIDTH-1:0] CTR_WEAK_TAKEN = 3'b000;
  localparam logic [TAGE_CTR_WIDTH-1:0] CTR_WEAK_NOT_TAKEN = 3'b111;
  localparam logic [3:0] USE_ALT_MAX = 4'b0111;
  localparam logic [3:0] USE_ALT_MIN = 4'b1000;

  typedef logic [1:0][ENTRY_BITS-1:0] row_t;
  typedef logic [ROW_WIDTH-1:0] row_addr_t;

  typedef enum logic [3:0] {
    UPD_INIT,
    UPD_IDLE,
    UPD_FLUSH,
    UPD_READ,
    UPD_DECIDE,
    UPD_RESET_FLUSH,
    UPD_RESET_READ,
    UPD_RESET_MODIFY,
    UPD_RESET_WRITE
  } state_e;

  function automatic logic [TAGE_CTR_WIDTH-1:0] ctr_step(logic [TAGE_CTR_WIDTH-1:0] value,
                                                         logic taken);
    if (taken && (value != CTR_MAX)) return value + 1'b1;
    if (!taken && (value != CTR_MIN)) return value - 1'b1;
    return value;
  endfunction

  function automatic logic [TAGE_USEFUL_WIDTH-1:0] useful_step(logic [TAGE_USEFUL_WIDTH-1:0] value,
                                                               logic up);
    if (up && (value != '1)) return value + 1'b1;
    if (!up && (value != '0)) return value - 1'b1;
    return value;
  endfunction

  function automatic logic [TAGE_TABLES-1:0] useful_nonzero(
      logic [TAGE_TABLES-1:0][TAGE_USEFUL_WIDTH-1:0] useful);
    logic [TAGE_TABLES-1:0] nonzero;
    for (int i = 0; i < TAGE_TABLES; i++) nonzero[i] = useful[i] != '0;
    return nonzero;
  endfunction

  state_e state_q;
  row_addr_t sweep_row_q;
  logic [4:0] wait_q;
  logic [TAGE_WRITES_WIDTH-1:0] writes_q;
  logic [3:0] use_alt_q;
  logic [ALLOC_COUNT_WIDTH-1:0] alloc_count_q;

  // Block being updated
  logic [TAGE_TABLES-1:0][TAGE_INDEX_WIDTH-1:0] index_q;
  logic [TAGE_TABLES-1:0][TAGE_TAG_MAX_WIDTH-1:0] tag_q;
  logic [BTB_SLOTS-1:0] trained_q;
  logic [BTB_SLOTS-1:0] outcome_q;
  logic [BTB_SLOTS-1:0] predicted_q;  // TAGE prediction at s2
  logic [BTB_SLOTS-1:0][TAGE_TABLES-1:0] predicted_provider_q;
  logic [BTB_SLOTS-1:0][1:0] base_ctr_q;
  logic [TAGE_TABLES-1:0] hit_q;  // the cache holds the block's row

  // Row cache
  logic [TAGE_TABLES-1:0] cache_valid_q;
  row_addr_t [TAGE_TABLES-1:0] cache_row_q;
  logic [TAGE_TABLES-1:0][BTB_SLOTS-1:0] cache_dirty_q;
  logic [TAGE_TABLES-1:0][BTB_SLOTS-1:0][2*ENTRY_BITS-1:0] cache_data_q;

  logic [TAGE_TABLES-1:0][BTB_SLOTS-1:0] we_q;
  logic [TAGE_TABLES-1:0][BTB_SLOTS-1:0][2*ENTRY_BITS-1:0] wdata_q;

  logic grant;
  logic waiting;
  logic [BTB_SLOTS-1:0] trained;
  logic block_quiet;
  logic start;
  logic [TAGE_TABLES-1:0] cache_hit;
  logic any_dirty;
  logic victim_dirty;  // a row about to be replaced holds changes
  logic clean;  // idle write-back of dirty rows this cycle

  // ACCEPT
  // A block is done at once when its metadata shows no change for the
  // outcomes and no row was written since its prediction read.
  always_comb begin
    block_quiet = ftq_bp_update.meta.tage.writes == writes_q;
    for (int s = 0; s < BTB_SLOTS; s++) begin
      trained[s] = ftq_bp_update.slots[s].valid && (ftq_bp_update.slots[s].kind == CTI_COND) &&
          ftq_bp_update.slot_exec[s];
      if (trained[s] && !ftq_bp_update.meta.tage.quiet[s][ftq_bp_update.slot_taken[s]]) begin
        block_quiet = 1'b0;
      end
    end
  end

  assign start = bp_tage_update && (state_q == UPD_IDLE) && !block_quiet;

  always_comb begin
    for (int i = 0; i < TAGE_TABLES; i++) begin
      cache_hit[i] = cache_valid_q[i] &&
          (cache_row_q[i] == ftq_bp_update.meta.tage.index[i][TAGE_INDEX_WIDTH-1:2]);
    end
  end

  assign any_dirty = |cache_dirty_q;

  always_comb begin
    victim_dirty = 1'b0;
    for (int i = 0; i < TAGE_TABLES; i++) begin
      if (!cache_hit[i] && (cache_dirty_q[i] != '0)) victim_dirty = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      index_q <= ftq_bp_update.meta.tage.index;
      tag_q <= ftq_bp_update.meta.tage.tag;
      trained_q <= trained;
      outcome_q <= ftq_bp_update.slot_taken;
      predicted_q <= ftq_bp_update.meta.tage.taken;
      predicted_provider_q <= ftq_bp_update.meta.tage.provider;
      base_ctr_q <= ftq_bp_update.meta.tage.base_ctr;
      hit_q <= cache_hit;
    end
  end

  // DECIDE FROM THE ROWS AS READ
  logic [TAGE_TABLES-1:0][BTB_SLOTS-1:0][2*ENTRY_BITS-1:0] source_rows;

  always_comb begin
    for (int i = 0; i < TAGE_TABLES; i++) begin
      source_rows[i] = hit_q[i] ? cache_data_q[i] : table_update_rdata[i];
    end
  end

  logic [BTB_SLOTS-1:0][TAGE_TABLES-1:0] slot_hit;
  clw_tage_entry_t [BTB_SLOTS-1:0][TAGE_TABLES-1:0] slot_entry;
  clw_tage_entry_t [BTB_SLOTS-1:0][TAGE_TABLES-1:0] slot_next;
  logic [BTB_SLOTS-1:0] slot_allocates;
  logic [BTB_SLOTS-1:0] slot_moves_use_alt;
  logic [BTB_SLOTS-1:0] slot_alternate_right;
  logic [3:0] use_alt_next;
  logic [ALLOC_COUNT_WIDTH:0] alloc_sum;
  logic [TAGE_TABLES-1:0][BTB_SLOTS-1:0][2*ENTRY_BITS-1:0] decided_rows;
  logic [TAGE_TABLES-1:0][BTB_SLOTS-1:0] decided_change;

  for (genvar s = 0; s < BTB_SLOTS; s++) begin : g_slot
    logic [TAGE_TABLES-1:0][TAGE_CTR_WIDTH-1:0] ctr;
    logic [TAGE_TABLES-1:0][TAGE_USEFUL_WIDTH-1:0] useful;
    logic [TAGE_TABLES-1:0] provider;
    logic [TAGE_TABLES-1:0] alternate;
    logic provider_taken;
    logic alternate_taken;
    logic provider_new;
    logic provider_unused;
    logic [TAGE_TABLES-1:0] above;
    logic [TAGE_TABLES-1:0] free;
    logic [TAGE_TABLES-1:0] chosen;
    logic outcome;
    /* verilator lint_off UNUSEDSIGNAL */
    clw_tage_pred_t pred;
    logic [1:0] quiet;
    /* verilator lint_on UNUSEDSIGNAL */

    for (genvar i = 0; i < TAGE_TABLES; i++) begin : g_table
      logic bank;
      row_t row;

      assign bank = index_q[i][0] ^ 1'(s);
      assign row = source_rows[i][bank];
      assign slot_entry[s][i] = row[index_q[i][1]];
      assign slot_hit[s][i] = slot_entry[s][i].tag == tag_q[i];
      assign ctr[i] = slot_entry[s][i].ctr;
      assign useful[i] = slot_entry[s][i].useful;
    end

    clw_tage_select u_select (
        .hit             (slot_hit[s]),
        .ctr             (ctr),
        .useful          (useful),
        .base_ctr        (base_ctr_q[s]),
        .prefer_alternate(!use_alt_q[3]),
        .provider        (provider),
        .alternate       (alternate),
        .provider_taken  (provider_taken),
        .alternate_taken (alternate_taken),
        .provider_new    (provider_new),
        .pred            (pred),
        .quiet           (quiet)
    );

    assign outcome = outcome_q[s];
    assign provider_unused = |(provider & ~(useful_nonzero(useful)));
    assign slot_allocates[s] = trained_q[s] && (predicted_q[s] != outcome) &&
        !predicted_provider_q[s][TAGE_TABLES-1];
    assign slot_moves_use_alt[s] = trained_q[s] && provider_new &&
        (provider_taken != alternate_taken);
    assign slot_alternate_right[s] = alternate_taken == outcome;

    // Allocation starts above the provider that the prediction saw. An
    // allocation made since then by an older block of the same branch must
    // not push this one a table further up.
    always_comb begin
      logic [TAGE_TABLES-1:0] at_or_below;
      at_or_below = {predicted_provider_q[s][TAGE_TABLES-2:0], 1'b0} - 1'b1;
      above = (|predicted_provider_q[s]) ? ~at_or_below : '1;
      free = above & ~useful_nonzero(useful);
      chosen = free & ~(free - 1'b1);
    end

    always_comb begin
      for (int i = 0; i < TAGE_TABLES; i++) begin
        slot_next[s][i] = slot_entry[s][i];
        if (trained_q[s]) begin
          if (provider[i]) begin
            slot_next[s][i].ctr = ctr_step(ctr[i], outcome);
            if (provider_taken != alternate_taken) begin
              slot_next[s][i].useful = useful_step(useful[i], provider_taken == outcome);
            end
          end
          if (alternate[i] && provider_unused) begin
            slot_next[s][i].ctr = ctr_step(ctr[i], outcome);
          end
          if (slot_allocates[s]) begin
            if (chosen[i]) begin
              slot_next[s][i].tag = tag_q[i];
              slot_next[s][i].ctr = outcome ? CTR_WEAK_TAKEN : CTR_WEAK_NOT_TAKEN;
              slot_next[s][i].useful = '0;
            end else if (above[i] && (free == '0)) begin
              slot_next[s][i].useful = useful[i] - 1'b1;
            end
          end
        end
      end
    end
  end

  // Slot 0 moves the counter before slot 1.
  always_comb begin
    use_alt_next = use_alt_q;
    for (int s = 0; s < BTB_SLOTS; s++) begin
      if (slot_moves_use_alt[s]) begin
        if (slot_alternate_right[s] && (use_alt_next != USE_ALT_MAX)) begin
          use_alt_next = use_alt_next + 4'd1;
        end else if (!slot_alternate_right[s] && (use_alt_next != USE_ALT_MIN)) begin
          use_alt_next = use_alt_next - 4'd1;
        end
      end
    end
  end

  assign alloc_sum = {1'b0, alloc_count_q} + (ALLOC_COUNT_WIDTH + 1)'(slot_allocates[0]) +
      (ALLOC_COUNT_WIDTH + 1)'(slot_allocates[1]);

  // Bank b of a table serves slot b ^ H[0].
  always_comb begin
    for (int i = 0; i < TAGE_TABLES; i++) begin
      for (int b = 0; b < BTB_SLOTS; b++) begin
        row_t row;
        row = source_rows[i][b];
        row[index_q[i][1]] = slot_next[b^int'(index_q[i][0])][i];
        decided_rows[i][b] = row;
        decided_change[i][b] = row != source_rows[i][b];
      end
    end
  end

  // USEFUL RESET ROWS
  logic [TAGE_TABLES-1:0][BTB_SLOTS-1:0][2*ENTRY_BITS-1:0] halved_rows;
  logic [TAGE_TABLES-1:0][BTB_SLOTS-1:0] halved_change;

  always_comb begin
    for (int i = 0; i < TAGE_TABLES; i++) begin
      for (int b = 0; b < BTB_SLOTS; b++) begin
        row_t row;
        clw_tage_entry_t entry;
        row = table_update_rdata[i][b];
        for (int c = 0; c < 2; c++) begin
          entry = row[c];
          entry.useful = entry.useful >> 1;
          row[c] = entry;
        end
        halved_rows[i][b]   = row;
        halved_change[i][b] = row != table_update_rdata[i][b];
      end
    end
  end

  // STATE
  assign grant = !tage_update_read_s0;
  assign waiting = (state_q == UPD_FLUSH) || (state_q == UPD_READ) ||
      (state_q == UPD_RESET_FLUSH) || (state_q == UPD_RESET_READ) || (state_q == UPD_RESET_WRITE);
  assign clean = (state_q == UPD_IDLE) && grant && any_dirty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= UPD_INIT;
      sweep_row_q <= '0;
      wait_q <= '0;
      writes_q <= '0;
      use_alt_q <= '0;
      alloc_count_q <= '0;
      cache_valid_q <= '0;
      cache_dirty_q <= '0;
    end else begin
      if (waiting && !grant) wait_q <= wait_q + 5'd1;
      else wait_q <= '0;

      if (clean) cache_dirty_q <= '0;

      case (state_q)
        UPD_INIT: begin
          sweep_row_q <= sweep_row_q + 1'b1;
          if (sweep_row_q == row_addr_t'(ROWS - 1)) state_q <= UPD_IDLE;
        end
        UPD_IDLE: begin
          if (start) begin
            if (&cache_hit) state_q <= UPD_DECIDE;
            else if (victim_dirty && !clean) state_q <= UPD_FLUSH;
            else state_q <= UPD_READ;
          end
        end
        UPD_FLUSH: begin
          if (grant) begin
            cache_dirty_q <= '0;
            state_q <= UPD_READ;
          end
        end
        UPD_READ: if (grant) state_q <= UPD_DECIDE;
        UPD_DECIDE: begin
          use_alt_q <= use_alt_next;
          alloc_count_q <= alloc_sum[ALLOC_COUNT_WIDTH-1:0];
          for (int i = 0; i < TAGE_TABLES; i++) begin
            cache_valid_q[i] <= 1'b1;
            cache_dirty_q[i] <= decided_change[i] | (hit_q[i] ? cache_dirty_q[i] : '0);
          end
          if (|decided_change) writes_q <= writes_q + 1'b1;
          state_q <= alloc_sum[ALLOC_COUNT_WIDTH] ? UPD_RESET_FLUSH : UPD_IDLE;
        end
        UPD_RESET_FLUSH: begin
          if (grant) begin
            cache_valid_q <= '0;
            cache_dirty_q <= '0;
            state_q <= UPD_RESET_READ;
          end
        end
        UPD_RESET_READ: if (grant) state_q <= UPD_RESET_MODIFY;
        UPD_RESET_MODIFY: begin
          if (|halved_change) begin
            state_q <= UPD_RESET_WRITE;
          end else begin
            sweep_row_q <= sweep_row_q + 1'b1;
            state_q <= UPD_RESET_READ;
            if (sweep_row_q == row_addr_t'(ROWS - 1)) begin
              state_q  <= UPD_IDLE;
              writes_q <= writes_q + 1'b1;
            end
          end
        end
        UPD_RESET_WRITE: begin
          if (grant) begin
            sweep_row_q <= sweep_row_q + 1'b1;
            state_q <= UPD_RESET_READ;
            if (sweep_row_q == row_addr_t'(ROWS - 1)) begin
              state_q  <= UPD_IDLE;
              writes_q <= writes_q + 1'b1;
            end
          end
        end
        default: state_q <= UPD_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == UPD_DECIDE) begin
      for (int i = 0; i < TAGE_TABLES; i++) begin
        cache_row_q[i] <= index_q[i][TAGE_INDEX_WIDTH-1:2];
      end
      cache_data_q <= decided_rows;
    end
    if (state_q == UPD_RESET_MODIFY) begin
      we_q <= halved_change;
      wdata_q <= halved_rows;
    end
  end

  // TABLE REQUESTS
  // Dirty rows go back to their banks at the cached row.
  always_comb begin
    update_table_req = 1'b0;
    update_table_we = '0;
    update_table_wdata = cache_data_q;
    update_table_row = cache_row_q;
    case (state_q)
      UPD_INIT: begin
        update_table_req = 1'b1;
        update_table_we = '1;
        update_table_wdata = '0;
        update_table_row = {TAGE_TABLES{sweep_row_q}};
      end
      UPD_IDLE: begin
        update_table_req = clean;
        update_table_we  = clean ? cache_dirty_q : '0;
      end
      UPD_FLUSH, UPD_RESET_FLUSH: begin
        update_table_req = grant;
        update_table_we  = cache_dirty_q;
      end
      UPD_READ: begin
        update_table_req = grant;
        for (int i = 0; i < TAGE_TABLES; i++) begin
          update_table_row[i] = index_q[i][TAGE_INDEX_WIDTH-1:2];
        end
      end
      UPD_RESET_READ: begin
        update_table_req = grant;
        update_table_row = {TAGE_TABLES{sweep_row_q}};
      end
      UPD_RESET_WRITE: begin
        update_table_req = grant;
        update_table_we = we_q;
        update_table_wdata = wdata_q;
        update_table_row = {TAGE_TABLES{sweep_row_q}};
      end
      default: ;
    endcase
  end

  // OUTPUTS
  assign update_tage_init_done = state_q != UPD_INIT;
  assign update_tage_ready = state_q == UPD_IDLE;
  assign update_tage_busy = (state_q != UPD_IDLE) && (state_q != UPD_INIT);
  assign update_tage_force = waiting && (wait_q == 5'(WAIT_LIMIT));
  assign update_tage_writes = writes_q;
  assign update_tage_prefer_alternate = !use_alt_q[3];
  assign update_table_cache_valid = cache_valid_q;
  assign update_table_cache_row = cache_row_q;
  assign update_table_cache_data = cache_data_q;

endmodule
