// Bimodal base table of the TAGE predictor, 8K two-bit counters.
module clw_tage_base
  import clw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic base_tage_init_done,

    // PREDICTION READ
    input  logic                         tage_base_req_s0,
    input  clw_pc_t                      tage_base_pc_s0,
    output logic    [BTB_SLOTS-1:0][1:0] base_tage_ctr_s1,
    output logic    [BTB_SLOTS-1:0][7:0] base_tage_writes_s1, // counter writes before the read

    // UPDATE
    input  logic           tage_base_update,        // update accepted this cycle
    // The base table reads only the direction fields of the update.
    /* verilator lint_off UNUSEDSIGNAL */
    input  clw_bp_update_t ftq_bp_update,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           btb_bp_insert,
    input  logic           btb_bp_insert_slot,
    output logic           base_tage_update_ready,
    output logic           base_tage_force,         // an update has waited too long
    output logic           base_tage_busy           // a counter is not known until a row read
);

  // Bank s holds the counters of BTB slot s, 16 to a row.
  localparam int unsigned ROWS = 256;
  localparam int unsigned COLUMNS = 16;
  localparam int unsigned ROW_WIDTH = $clog2(ROWS);
  localparam int unsigned COLUMN_WIDTH = $clog2(COLUMNS);
  localparam int unsigned WAIT_LIMIT = 16;
  localparam logic [1:0] WEAK_NOT_TAKEN = 2'd1;
  localparam logic [1:0] WEAK_TAKEN = 2'd2;
  localparam int unsigned LOG_DEPTH = 8;
  localparam int unsigned LOG_WIDTH = $clog2(LOG_DEPTH);
  localparam int unsigned WRITES_WIDTH = 8;

  typedef logic [ROW_WIDTH-1:0] row_t;
  typedef logic [COLUMN_WIDTH-1:0] column_t;
  typedef logic [COLUMNS-1:0][1:0] row_data_t;
  typedef logic [ROW_WIDTH+COLUMN_WIDTH-1:0] index_t;  // counter within its bank
  typedef logic [WRITES_WIDTH-1:0] writes_t;

  typedef enum logic [1:0] {
    LANE_IDLE,
    LANE_READ,
    LANE_MODIFY,
    LANE_WRITE
  } lane_state_e;

  // The index hash takes the whole PC and uses some bits.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic index_t index_of(clw_pc_t pc);
    return pc[12:1] ^ pc[24:13];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [1:0] step(logic [1:0] counter, logic taken);
    if (taken && (counter != 2'd3)) return counter + 2'd1;
    if (!taken && (counter != 2'd0)) return counter - 2'd1;
    return counter;
  endfunction

  // INIT SWEEP
  logic sweep_q;
  row_t sweep_row_q;

  clw_init_sweep #(
      .ROWS(ROWS)
  ) u_sweep (
      .clk      (clk),
      .rst_n    (rst_n),
      .sweep    (sweep_q),
      .sweep_row(sweep_row_q)
  );

  assign base_tage_init_done = !sweep_q;

  // PREDICTION READ
  index_t pred_index;
  index_t pred_index_q;
  row_data_t [BTB_SLOTS-1:0] ram_rdata;

  assign pred_index = index_of(tage_base_pc_s0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pred_index_q <= '0;
    end else if (tage_base_req_s0) begin
      pred_index_q <= pred_index;
    end
  end

  // UPDATE LANES
  logic [BTB_SLOTS-1:0] lane_ready;
  logic [BTB_SLOTS-1:0] lane_force;
  logic [BTB_SLOTS-1:0] lane_busy;

  for (genvar s = 0; s < BTB_SLOTS; s++) begin : g_lane
    lane_state_e state_q;
    row_t row_q;
    logic cached_q;  // data_q holds row_q as it stands, dirty in LANE_WRITE
    row_data_t data_q;
    column_t column_q;  // op waiting in LANE_READ and LANE_MODIFY
    logic set_q;  // set to weakly taken rather than step
    logic taken_q;
    logic [1:0] value_q;  // counter the waiting op will write
    logic known_q;  // value_q is final
    logic [4:0] wait_q;
    writes_t writes_q;
    index_t [LOG_DEPTH-1:0] log_q;  // last counters changed, newest at writes_q - 1

    logic grant;
    logic piggyback;
    logic train;
    logic insert;
    logic active;
    index_t update_index;
    row_t update_row;
    column_t update_column;
    logic hit;
    logic [1:0] predicted;
    logic [1:0] stepped;
    writes_t since;
    logic written;
    logic start;
    logic accept;
    logic [1:0] cached_value;
    logic [1:0] applied;
    logic apply_change;
    logic [1:0] current;
    logic [1:0] updated;
    row_data_t modified;
    logic modify_change;
    logic bypass_cached;
    logic bypass_waiting;

    logic ram_req;
    logic ram_we;
    row_t ram_addr;
    row_data_t ram_wdata;

    assign update_index = index_of(ftq_bp_update.start_pc);
    assign update_row = update_index[ROW_WIDTH+COLUMN_WIDTH-1:COLUMN_WIDTH];
    assign update_column = update_index[COLUMN_WIDTH-1:0];
    assign train = ftq_bp_update.slots[s].valid && (ftq_bp_update.slots[s].kind == CTI_COND) &&
        ftq_bp_update.slot_exec[s];
    assign insert = btb_bp_insert && (btb_bp_insert_slot == 1'(s)) &&
        (ftq_bp_update.end_kind == CTI_COND);
    assign active = train || insert;

    // CACHED ROW
    // The lane keeps the last row it read or wrote. Only this lane writes the
    // bank, so that copy is exact, and updates of the same row are applied
    // to it at once and written back together.
    assign hit = cached_q && (update_row == row_q) &&
        ((state_q == LANE_IDLE) || (state_q == LANE_WRITE));
    assign cached_value = data_q[update_column];
    assign applied = insert ? WEAK_TAKEN : step(cached_value, ftq_bp_update.slot_taken[s]);
    assign apply_change = tage_base_update && active && hit && (applied != cached_value);

    // OTHER ROWS
    // The counter read at prediction comes back in the metadata and decides
    // whether the row is read at all, so saturated counters cost no bank
    // cycle. It is trusted only if no change to it has come since, which the
    // change count taken with it and the log of recent changes show. A stale
    // counter would otherwise skip the step back up after a loop exit.
    assign predicted = ftq_bp_update.meta.tage.base_ctr[s];
    assign since = writes_q - ftq_bp_update.meta.tage.base_writes[s];

    always_comb begin
      written = since > writes_t'(LOG_DEPTH);
      for (int j = 0; j < LOG_DEPTH; j++) begin
        if ((writes_t'(j) < since) &&
            (log_q[LOG_WIDTH'(writes_q-writes_t'(j+1))] == update_index)) begin
          written = 1'b1;
        end
      end
    end

    assign stepped = step(predicted, ftq_bp_update.slot_taken[s]);
    assign start = !hit && (insert ? (written || (predicted != WEAK_TAKEN)) :
        (train && (written || (stepped != predicted))));

    // A waiting op has not changed its counter yet, so an update of that
    // counter cannot be judged from its metadata and waits.
    always_comb begin
      case (state_q)
        LANE_IDLE: accept = 1'b1;
        LANE_WRITE: accept = hit || !start;
        default: accept = !start && !(active && (update_index == {row_q, column_q}));
      endcase
    end

    assign grant = !sweep_q && !tage_base_req_s0;
    assign piggyback = tage_base_req_s0 && (pred_index[ROW_WIDTH+COLUMN_WIDTH-1:COLUMN_WIDTH] == row_q);
    assign lane_ready[s] = !sweep_q && accept;
    assign lane_busy[s] = (state_q == LANE_READ) || (state_q == LANE_MODIFY);
    assign lane_force[s] = ((state_q == LANE_READ) || (state_q == LANE_WRITE)) &&
        (wait_q == 5'(WAIT_LIMIT));

    // ROW READ
    assign current = ram_rdata[s][column_q];
    assign updated = set_q ? WEAK_TAKEN : step(current, taken_q);
    assign modify_change = updated != current;

    always_comb begin
      modified = ram_rdata[s];
      modified[column_q] = updated;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q  <= LANE_IDLE;
        cached_q <= 1'b0;
        known_q  <= 1'b0;
        wait_q   <= '0;
        writes_q <= '0;
      end else begin
        case (state_q)
          LANE_READ: if (grant || piggyback) state_q <= LANE_MODIFY;
          LANE_MODIFY: begin
            state_q  <= modify_change ? LANE_WRITE : LANE_IDLE;
            cached_q <= 1'b1;
            known_q  <= 1'b1;
          end
          LANE_WRITE: if (grant && !apply_change) state_q <= LANE_IDLE;
          default: ;
        endcase

        if (apply_change) begin
          state_q <= LANE_WRITE;
        end else if (tage_base_update && start) begin
          state_q  <= LANE_READ;
          cached_q <= 1'b0;
          known_q  <= insert || !written;
        end

        if (apply_change || ((state_q == LANE_MODIFY) && modify_change)) begin
          writes_q <= writes_q + writes_t'(1);
        end

        if (((state_q == LANE_READ) && !grant && !piggyback) ||
            ((state_q == LANE_WRITE) && !grant)) begin
          wait_q <= wait_q + 5'd1;
        end else begin
          wait_q <= '0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (tage_base_update && start) begin
        row_q <= update_row;
        column_q <= update_column;
        set_q <= insert;
        taken_q <= ftq_bp_update.slot_taken[s];
        value_q <= insert ? WEAK_TAKEN : stepped;
      end
      if (apply_change) begin
        data_q[update_column] <= applied;
        log_q[LOG_WIDTH'(writes_q)] <= update_index;
      end
      if (state_q == LANE_MODIFY) begin
        data_q  <= modified;
        value_q <= updated;
        if (modify_change) log_q[LOG_WIDTH'(writes_q)] <= {row_q, column_q};
      end
    end

    // BANK REQUEST
    always_comb begin
      ram_req   = 1'b0;
      ram_we    = 1'b0;
      ram_addr  = row_q;
      ram_wdata = data_q;
      if (sweep_q) begin
        ram_req   = 1'b1;
        ram_we    = 1'b1;
        ram_addr  = sweep_row_q;
        ram_wdata = {COLUMNS{WEAK_NOT_TAKEN}};
      end else if (tage_base_req_s0) begin
        ram_req  = 1'b1;
        ram_addr = pred_index[ROW_WIDTH+COLUMN_WIDTH-1:COLUMN_WIDTH];
      end else if (state_q == LANE_READ) begin
        ram_req = 1'b1;
      end else if (state_q == LANE_WRITE) begin
        ram_req = 1'b1;
        ram_we  = 1'b1;
      end
    end

    clw_ram_1p #(
        .DEPTH(ROWS),
        .WIDTH(2 * COLUMNS)
    ) u_ram (
        .clk  (clk),
        .req  (ram_req),
        .we   (ram_we),
        .addr (ram_addr),
        .wdata(ram_wdata),
        .rdata(ram_rdata[s])
    );

    // PREDICTION BYPASS
    // A prediction of the cached row takes the lane copy, which may not be
    // written yet, and one of the counter a waiting op will set takes that
    // value, so a new conditional does not predict from its old counter
    // until the write finds a bubble.
    assign bypass_cached = cached_q && (row_q == pred_index_q[ROW_WIDTH+COLUMN_WIDTH-1:COLUMN_WIDTH]);
    assign bypass_waiting = ((state_q == LANE_READ) || (state_q == LANE_MODIFY)) && known_q &&
        ({row_q, column_q} == pred_index_q);

    always_comb begin
      if (bypass_waiting) base_tage_ctr_s1[s] = value_q;
      else if (bypass_cached) base_tage_ctr_s1[s] = data_q[pred_index_q[COLUMN_WIDTH-1:0]];
      else base_tage_ctr_s1[s] = ram_rdata[s][pred_index_q[COLUMN_WIDTH-1:0]];
    end

    assign base_tage_writes_s1[s] = writes_q;
  end

  assign base_tage_update_ready = &lane_ready;
  assign base_tage_force = |lane_force;
  assign base_tage_busy = |lane_busy;

endmodule
