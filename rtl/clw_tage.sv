// TAGE direction predictor, for now the 8K-entry bimodal base table.
module clw_tage
  import clw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic tage_ifu_init_done,

    // PREDICTION READ
    input  logic                         bp_tage_req_s0,
    input  clw_pc_t                      bp_tage_pc_s0,
    output logic    [BTB_SLOTS-1:0][1:0] tage_bp_ctr_s1,
    output logic    [BTB_SLOTS-1:0][7:0] tage_bp_writes_s1, // counter writes before the read

    // UPDATE
    input  logic           bp_tage_update,        // update accepted this cycle
    // The base table reads only the direction fields of the update.
    /* verilator lint_off UNUSEDSIGNAL */
    input  clw_bp_update_t ftq_bp_update,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           btb_bp_insert,
    input  logic           btb_bp_insert_slot,
    output logic           tage_bp_update_ready,
    output logic           tage_bp_force          // an update has waited too long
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q <= 1'b1;
      sweep_row_q <= '0;
    end else if (sweep_q) begin
      sweep_row_q <= sweep_row_q + row_t'(1);
      if (sweep_row_q == row_t'(ROWS - 1)) sweep_q <= 1'b0;
    end
  end

  assign tage_ifu_init_done = !sweep_q;

  // PREDICTION READ
  index_t pred_index;
  index_t pred_index_q;
  row_data_t [BTB_SLOTS-1:0] ram_rdata;

  assign pred_index = index_of(bp_tage_pc_s0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pred_index_q <= '0;
    end else if (bp_tage_req_s0) begin
      pred_index_q <= pred_index;
    end
  end

  // UPDATE LANES
  logic [BTB_SLOTS-1:0] lane_ready;
  logic [BTB_SLOTS-1:0] lane_force;

  for (genvar s = 0; s < BTB_SLOTS; s++) begin : g_lane
    lane_state_e state_q;
    row_t row_q;
    column_t column_q;
    logic set_q;  // set to weakly taken rather than step
    logic taken_q;
    row_data_t data_q;
    logic [4:0] wait_q;

    logic grant;
    logic train;
    logic insert;
    logic [1:0] predicted;
    logic [1:0] stepped;
    logic [1:0] value_q;  // counter the lane will write
    logic known_q;  // value_q is final
    logic bypass;
    writes_t since;
    logic written;
    logic start;
    logic [1:0] current;
    logic [1:0] updated;
    row_data_t modified;
    index_t update_index;
    writes_t writes_q;
    index_t [LOG_DEPTH-1:0] log_q;  // last counters written, newest at writes_q - 1

    logic ram_req;
    logic ram_we;
    row_t ram_addr;
    row_data_t ram_wdata;

    // The counter read at prediction comes back in the metadata and decides
    // whether the row is read at all, so saturated counters cost no bank
    // cycle. It is trusted only if no write to it has come since, which the
    // write count taken with it and the log of recent writes show. A stale
    // counter would otherwise skip the step back up after a loop exit.
    assign update_index = index_of(ftq_bp_update.start_pc);
    assign predicted = ftq_bp_update.meta[2*s+:2];
    assign since = writes_q - ftq_bp_update.meta[2*BTB_SLOTS+WRITES_WIDTH*s+:WRITES_WIDTH];

    always_comb begin
      written = (since > writes_t'(LOG_DEPTH)) ||
          ((state_q == LANE_WRITE) && ({row_q, column_q} == update_index));
      for (int j = 0; j < LOG_DEPTH; j++) begin
        if ((writes_t'(j) < since) && (log_q[LOG_WIDTH'(writes_q-writes_t'(j+1))] == update_index)) begin
          written = 1'b1;
        end
      end
    end

    assign train = ftq_bp_update.slots[s].valid && (ftq_bp_update.slots[s].kind == CTI_COND) &&
        ftq_bp_update.slot_exec[s];
    assign insert = btb_bp_insert && (btb_bp_insert_slot == 1'(s)) &&
        (ftq_bp_update.end_kind == CTI_COND);
    assign stepped = step(predicted, ftq_bp_update.slot_taken[s]);
    assign start = insert ? (written || (predicted != WEAK_TAKEN)) :
        (train && (written || (stepped != predicted)));

    assign grant = !sweep_q && !bp_tage_req_s0;
    assign lane_ready[s] = !sweep_q &&
        ((state_q == LANE_IDLE) || ((state_q == LANE_WRITE) && grant));
    assign lane_force[s] = ((state_q == LANE_READ) || (state_q == LANE_WRITE)) &&
        (wait_q == 5'(WAIT_LIMIT));

    assign current = ram_rdata[s][column_q];
    assign updated = set_q ? WEAK_TAKEN : step(current, taken_q);

    always_comb begin
      modified = ram_rdata[s];
      modified[column_q] = updated;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q  <= LANE_IDLE;
        wait_q   <= '0;
        writes_q <= '0;
        known_q  <= 1'b0;
      end else begin
        if ((state_q == LANE_WRITE) && grant) writes_q <= writes_q + writes_t'(1);

        case (state_q)
          LANE_READ: if (grant) state_q <= LANE_MODIFY;
          LANE_MODIFY: state_q <= (updated == current) ? LANE_IDLE : LANE_WRITE;
          LANE_WRITE: if (grant) state_q <= LANE_IDLE;
          default: ;
        endcase

        if (bp_tage_update && start) begin
          state_q <= LANE_READ;
          known_q <= insert || !written;
        end else if (state_q == LANE_MODIFY) begin
          known_q <= 1'b1;
        end

        if (((state_q == LANE_READ) || (state_q == LANE_WRITE)) && !grant) begin
          wait_q <= wait_q + 5'd1;
        end else begin
          wait_q <= '0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (bp_tage_update && start) begin
        row_q <= update_index[ROW_WIDTH+COLUMN_WIDTH-1:COLUMN_WIDTH];
        column_q <= update_index[COLUMN_WIDTH-1:0];
        set_q <= insert;
        value_q <= insert ? WEAK_TAKEN : stepped;
        taken_q <= ftq_bp_update.slot_taken[s];
      end
      if (state_q == LANE_MODIFY) begin
        data_q  <= modified;
        value_q <= updated;
      end
      if ((state_q == LANE_WRITE) && grant) log_q[LOG_WIDTH'(writes_q)] <= {row_q, column_q};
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
      end else if (bp_tage_req_s0) begin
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

    // A prediction that reads the counter of a lane still waiting for its
    // bank takes the value the lane will write. New conditionals would
    // otherwise predict from the old counter until the write finds a bubble.
    assign bypass = (state_q != LANE_IDLE) && known_q && ({row_q, column_q} == pred_index_q);
    assign tage_bp_ctr_s1[s] = bypass ? value_q : ram_rdata[s][pred_index_q[COLUMN_WIDTH-1:0]];
    assign tage_bp_writes_s1[s] = writes_q;
  end

  assign tage_bp_update_ready = &lane_ready;
  assign tage_bp_force = |lane_force;

endmodule
