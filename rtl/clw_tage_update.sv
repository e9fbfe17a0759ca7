// Update engine of the tagged tables, with init sweep and useful reset.
module clw_tage_update
  import clw_pkg::*;
#(
    parameter int unsigned USEFUL_RESET_PERIOD = 4096,  // allocations, a power of two
    localparam int unsigned ROWS = 512,
    localparam int unsigned ROW_WIDTH = $clog2(ROWS),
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

    // S1 ROWS THAT THE USEFUL RESET HAS NOT HALVED YET
    input  logic [TAGE_TABLES-1:0][ROW_WIDTH-1:0] tage_update_row_s1,
    output logic [TAGE_TABLES-1:0]                update_table_halve_s1,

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
  localparam int unsigned LOG_DEPTH = 8;
  localparam int unsigned ALLOC_COUNT_WIDTH = $clog2(USEFUL_RESET_PERIOD);
  localparam logic [TAGE_CTR_WIDTH-1:0] CTR_MAX = 3'b011;
  localparam logic [TAGE_CTR_WIDTH-1:0] CTR_MIN = 3'b100;
  localparam logic [TAGE_CTR_WIDTH-1:0] CTR_WEAK_TAKEN = 3'b000;
  localparam logic [TAGE_CTR_WIDTH-1:0] CTR_WEAK_NOT_TAKEN = 3'b111;
  localparam logic [3:0] USE_ALT_MAX = 4'b0111;
  localparam logic [3:0] USE_ALT_MIN = 4'b1000;

  typedef logic [1:0][ENTRY_BITS-1:0] row_t;
  typedef logic [ROW_WIDTH-1:0] row_addr_t;

  typedef enum logic [2:0] {
    UPD_INIT,
    UPD_IDLE,
    UPD_FLUSH,
    UPD_READ,
    UPD_DECIDE
  } state_e;

  typedef enum logic [1:0] {
    SWEEP_IDLE,
    SWEEP_READ,
    SWEEP_MODIFY,
    SWEEP_WRITE
  } sweep_e;

  if ((USEFUL_RESET_PERIOD < 2) || ((USEFUL_RESET_PERIOD & (USEFUL_RESET_PERIOD - 1)) != 0)) begin
    : g_bad_period
    $error("clw_tage_update needs a USEFUL_RESET_PERIOD that is a power of two");
  end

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

  function automatic logic [BTB_SLOTS-1:0][2*ENTRY_BITS-1:0] halve(
      logic [BTB_SLOTS-1:0][2*ENTRY_BITS-1:0] rows);
    logic [BTB_SLOTS-1:0][2*ENTRY_BITS-1:0] result;
    for (int b = 0; b < BTB_SLOTS; b++) begin
      row_t row;
      clw_tage_entry_t entry;
      row = rows[b];
      for (int c = 0; c < 2; c++) begin
        entry = row[c];
        entry.useful = entry.useful >> 1;
        row[c] = entry;
      end
      result[b] = row;
    end
    return result;
  endfunction

  function automatic logic [BTB_SLOTS-1:0] row_change(
      logic [BTB_SLOTS-1:0][2*ENTRY_BITS-1:0] old_rows,
      logic [BTB_SLOTS-1:0][2*ENTRY_BITS-1:0] new_rows);
    logic [BTB_SLOTS-1:0] change;
    for (int b = 0; b < BTB_SLOTS; b++) change[b] = old_rows[b] != new_rows[b];
    return change;
  endfunction

  state_e state_q;
  sweep_e sweep_state_q;
  row_addr_t sweep_row_q;
  logic reset_pending_q;  // a wrap waits for the sweep before it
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

  // Rows of the latest writes, newest first
  typedef struct packed {
    logic all;  // a useful reset, which touches every row
    logic [TAGE_TABLES-1:0] changed;
    row_addr_t [TAGE_TABLES-1:0] row;
  } write_log_t;

  write_log_t [LOG_DEPTH-1:0] log_q;

  // Row cache
  logic [TAGE_TABLES-1:0] cache_valid_q;
  row_addr_t [TAGE_TABLES-1:0] cache_row_q;
  logic [TAGE_TABLES-1:0][BTB_SLOTS-1:0] cache_dirty_q;
  logic [TAGE_TABLES-1:0][BTB_SLOTS-1:0][2*ENTRY_BITS-1:0] cache_data_q;


  logic grant;
  logic waiting;
  logic [BTB_SLOTS-1:0] trained;
  logic [TAGE_WRITES_WIDTH-1:0] missed_writes;
  logic rows_untouched;
  logic block_quiet;
  logic start;
  logic [TAGE_TABLES-1:0] cache_hit;
  logic any_dirty;
  logic victim_dirty;  // a row about to be replaced holds changes
  logic clean;  // idle write-back of dirty rows this cycle

  // ACCEPT
  // A block is done at once when it trains no slot, or when its metadata
  // shows no change for the outcomes and none of its rows was written since
  // its prediction read. Rows are checked against the last writes rather
  // than the change count, because one write in a loop pass would otherwise
  // send every block in flight through the engine.
  assign missed_writes = writes_q - ftq_bp_update.meta.tage.writes;

  always_comb begin
    rows_untouched = missed_writes <= TAGE_WRITES_WIDTH'(LOG_DEPTH);
    for (int j = 0; j < LOG_DEPTH; j++) begin
      logic hit;
      hit = log_q[j].all;
      for (int i = 0; i < TAGE_TABLES; i++) begin
        if (log_q[j].changed[i] &&
            (log_q[j].row[i] == ftq_bp_update.meta.tage.index[i][TAGE_INDEX_WIDTH-1:2])) begin
          hit = 1'b1;
        end
      end
      if (hit && (TAGE_WRITES_WIDTH'(j) < missed_writes)) rows_untouched = 1'b0;
    end
  end

  always_comb begin
    for (int s = 0; s < BTB_SLOTS; s++) begin
      trained[s] = ftq_bp_update.slots[s].valid && (ftq_bp_update.slots[s].kind == CTI_COND) &&
          ftq_bp_update.slot_exec[s];
    end
  end

  always_comb begin
    block_quiet = rows_untouched || !(|trained);
    for (int s = 0; s < BTB_SLOTS; s++) begin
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

  // USEFUL RESET MARKS
  // A row is marked once the reset in progress has halved it, by the sweep or
  // by an update that read it first. Cached rows are always marked.
  logic sweep_active;
  logic [TAGE_TABLES-1:0][ROWS-1:0] halved_q;
  logic [TAGE_TABLES-1:0] block_stale;  // the block's bank row still needs halving

  assign sweep_active = sweep_state_q != SWEEP_IDLE;

  always_comb begin
    for (int i = 0; i < TAGE_TABLES; i++) begin
      block_stale[i] = sweep_active && !halved_q[i][index_q[i][TAGE_INDEX_WIDTH-1:2]];
      update_table_halve_s1[i] = sweep_active && !halved_q[i][tage_update_row_s1[i]];
    end
  end

  // DECIDE FROM THE ROWS AS READ
  // The reset comes first on a row that an update meets before the sweep.
  logic [TAGE_TABLES-1:0][BTB_SLOTS-1:0][2*ENTRY_BITS-1:0] bank_rows;
  logic [TAGE_TABLES-1:0][BTB_SLOTS-1:0][2*ENTRY_BITS-1:0] source_rows;

  always_comb begin
    for (int i = 0; i < TAGE_TABLES; i++) begin
      bank_rows[i]   = block_stale[i] ? halve(table_update_rdata[i]) : table_update_rdata[i];
      source_rows[i] = hit_q[i] ? cache_data_q[i] : bank_rows[i];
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
  logic [TAGE_TABLES-1:0] decided_update;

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

  // Bank b of a table serves slot b ^ H[0]. A row is dirty against the bank
  // copy, which a stale row's halving also changes.
  logic [TAGE_TABLES-1:0][BTB_SLOTS-1:0][2*ENTRY_BITS-1:0] stored_rows;

  always_comb begin
    for (int i = 0; i < TAGE_TABLES; i++) begin
      stored_rows[i] = hit_q[i] ? cache_data_q[i] : table_update_rdata[i];
      for (int b = 0; b < BTB_SLOTS; b++) begin
        row_t row;
        row = source_rows[i][b];
        row[index_q[i][1]] = slot_next[b^int'(index_q[i][0])][i];
        decided_rows[i][b] = row;
      end
      decided_change[i] = row_change(stored_rows[i], decided_rows[i]);
      decided_update[i] = decided_rows[i] != source_rows[i];
    end
  end

  // USEFUL RESET SWEEP
  logic wrap;
  logic engine_port;  // the engine wants the banks this cycle
  logic sweep_port;
  logic sweep_step;  // the sweep is done with its row
  logic sweep_end;
  logic sweep_start;
  logic [TAGE_TABLES-1:0] sweep_taken;  // rows an update has halved since the sweep read them
  logic [TAGE_TABLES-1:0][BTB_SLOTS-1:0][2*ENTRY_BITS-1:0] sweep_rows;
  logic [TAGE_TABLES-1:0][BTB_SLOTS-1:0] sweep_change;
  logic [TAGE_TABLES-1:0][BTB_SLOTS-1:0] sweep_we_q;
  logic [TAGE_TABLES-1:0][BTB_SLOTS-1:0][2*ENTRY_BITS-1:0] sweep_wdata_q;
  logic [TAGE_TABLES-1:0][BTB_SLOTS-1:0][2*ENTRY_BITS-1:0] cache_halved;

  assign wrap = (state_q == UPD_DECIDE) && alloc_sum[ALLOC_COUNT_WIDTH];
  assign grant = !tage_update_read_s0;
  assign clean = (state_q == UPD_IDLE) && grant && any_dirty;
  assign engine_port = (state_q == UPD_FLUSH) || (state_q == UPD_READ) ||
      ((state_q == UPD_IDLE) && any_dirty);
  // Unlike a waiting update, the sweep never forces s0 off, because a forced
  // cycle just after a restart delays the restart block.
  assign sweep_port = grant && !engine_port &&
      ((sweep_state_q == SWEEP_READ) || (sweep_state_q == SWEEP_WRITE));

  // An update deciding on the sweep's row in the write cycle keeps the row
  // in its cache, so the sweep must not write the older copy.
  always_comb begin
    for (int i = 0; i < TAGE_TABLES; i++) begin
      sweep_taken[i] = halved_q[i][sweep_row_q] || ((state_q == UPD_DECIDE) &&
          (index_q[i][TAGE_INDEX_WIDTH-1:2] == sweep_row_q));
      sweep_rows[i] = halve(table_update_rdata[i]);
      sweep_change[i] = sweep_taken[i] ? '0 : row_change(table_update_rdata[i], sweep_rows[i]);
      cache_halved[i] = halve(cache_data_q[i]);
    end
  end

  assign sweep_step = ((sweep_state_q == SWEEP_MODIFY) && (sweep_change == '0)) ||
      ((sweep_state_q == SWEEP_WRITE) && sweep_port);
  assign sweep_end = sweep_step && (sweep_row_q == row_addr_t'(ROWS - 1));
  assign sweep_start = (wrap && (!sweep_active || sweep_end)) || (reset_pending_q && sweep_end);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_state_q   <= SWEEP_IDLE;
      reset_pending_q <= 1'b0;
    end else begin
      if (wrap && sweep_active && !sweep_end) reset_pending_q <= 1'b1;
      else if (sweep_end) reset_pending_q <= 1'b0;

      case (sweep_state_q)
        SWEEP_READ: if (sweep_port) sweep_state_q <= SWEEP_MODIFY;
        SWEEP_MODIFY: sweep_state_q <= (sweep_change == '0) ? SWEEP_READ : SWEEP_WRITE;
        SWEEP_WRITE: if (sweep_port) sweep_state_q <= SWEEP_READ;
        default: ;
      endcase
      if (sweep_end) sweep_state_q <= SWEEP_IDLE;
      if (sweep_start) sweep_state_q <= SWEEP_READ;
    end
  end

  always_ff @(posedge clk) begin
    if (sweep_state_q == SWEEP_MODIFY) begin
      sweep_we_q <= sweep_change;
      sweep_wdata_q <= sweep_rows;
    end
  end

  // Marks need no reset, because they are read only while a sweep runs and
  // every sweep starts by clearing them.
  always_ff @(posedge clk) begin
    for (int i = 0; i < TAGE_TABLES; i++) begin
      if (sweep_start) begin
        halved_q[i] <= '0;
        if (state_q == UPD_DECIDE) halved_q[i][index_q[i][TAGE_INDEX_WIDTH-1:2]] <= 1'b1;
        else if (cache_valid_q[i]) halved_q[i][cache_row_q[i]] <= 1'b1;
      end else begin
        if (state_q == UPD_DECIDE) halved_q[i][index_q[i][TAGE_INDEX_WIDTH-1:2]] <= 1'b1;
        if (sweep_step) halved_q[i][sweep_row_q] <= 1'b1;
      end
    end
  end

  // ENGINE STATE
  assign waiting = (state_q == UPD_FLUSH) || (state_q == UPD_READ);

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

      if (sweep_start) sweep_row_q <= '0;
      else if (sweep_step) sweep_row_q <= sweep_row_q + 1'b1;

      // A reset that starts while the engine is idle halves the cached rows in place.
      if (clean) cache_dirty_q <= '0;
      if (sweep_start && (state_q != UPD_DECIDE)) begin
        for (int i = 0; i < TAGE_TABLES; i++) begin
          cache_dirty_q[i] <= (clean ? '0 : cache_dirty_q[i]) |
              (cache_valid_q[i] ? row_change(cache_data_q[i], cache_halved[i]) : '0);
        end
      end
      if (sweep_start) writes_q <= writes_q + 1'b1;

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
            cache_dirty_q[i] <= decided_change[i] | (hit_q[i] ? cache_dirty_q[i] : '0) |
                (sweep_start ? row_change(
                decided_rows[i], halve(decided_rows[i])
            ) : '0);
          end
          writes_q <= writes_q + 8'(|decided_update) + 8'(sweep_start);
          state_q  <= UPD_IDLE;
        end
        default:  state_q <= UPD_IDLE;
      endcase
    end
  end

  // WRITE LOG
  // A useful reset changes every row, so it fills the log.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_q <= {LOG_DEPTH{write_log_t'{all: 1'b1, changed: '0, row: '0}}};
    end else if (sweep_start) begin
      log_q <= {LOG_DEPTH{write_log_t'{all: 1'b1, changed: '0, row: '0}}};
    end else if ((state_q == UPD_DECIDE) && (|decided_update)) begin
      log_q[LOG_DEPTH-1:1] <= log_q[LOG_DEPTH-2:0];
      log_q[0].all <= 1'b0;
      log_q[0].changed <= decided_update;
      for (int i = 0; i < TAGE_TABLES; i++) log_q[0].row[i] <= index_q[i][TAGE_INDEX_WIDTH-1:2];
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == UPD_DECIDE) begin
      for (int i = 0; i < TAGE_TABLES; i++) begin
        cache_row_q[i]  <= index_q[i][TAGE_INDEX_WIDTH-1:2];
        cache_data_q[i] <= sweep_start ? halve(decided_rows[i]) : decided_rows[i];
      end
    end else if (sweep_start) begin
      cache_data_q <= cache_halved;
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
      UPD_FLUSH: begin
        update_table_req = grant;
        update_table_we  = cache_dirty_q;
      end
      UPD_READ: begin
        update_table_req = grant;
        for (int i = 0; i < TAGE_TABLES; i++) begin
          update_table_row[i] = index_q[i][TAGE_INDEX_WIDTH-1:2];
        end
      end
      default: ;
    endcase

    if (sweep_port) begin
      update_table_req = 1'b1;
      update_table_row = {TAGE_TABLES{sweep_row_q}};
      if (sweep_state_q == SWEEP_WRITE) begin
        update_table_wdata = sweep_wdata_q;
        for (int i = 0; i < TAGE_TABLES; i++) begin
          update_table_we[i] = sweep_taken[i] ? '0 : sweep_we_q[i];
        end
      end
    end
  end

  // OUTPUTS
  assign update_tage_init_done = state_q != UPD_INIT;
  assign update_tage_ready = (state_q == UPD_IDLE) && !reset_pending_q;
  assign update_tage_busy = ((state_q != UPD_IDLE) && (state_q != UPD_INIT)) || reset_pending_q;
  assign update_tage_force = waiting && (wait_q == 5'(WAIT_LIMIT));
  assign update_tage_writes = writes_q;
  assign update_tage_prefer_alternate = !use_alt_q[3];
  assign update_table_cache_valid = cache_valid_q;
  assign update_table_cache_row = cache_row_q;
  assign update_table_cache_data = cache_data_q;

endmodule
