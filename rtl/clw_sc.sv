// Statistical corrector with bias and GEHL tables, local history and adaptive thresholds.
module clw_sc
  import clw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic sc_ifu_init_done,

    // PREDICTION
    input  logic                                bp_sc_req_s0,
    input  clw_pc_t                             bp_sc_pc_s0,
    // Only the newest history bits and the path are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  clw_hist_ckpt_t                      bp_sc_ckpt_s0,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                bp_sc_advance_s1,  // the s1 block moves to s2
    input  logic           [BTB_SLOTS-1:0]      tage_sc_dir_s2,
    input  logic           [BTB_SLOTS-1:0][1:0] tage_sc_conf_s2,
    output logic           [BTB_SLOTS-1:0]      sc_bp_reverse_s2,
    output clw_sc_meta_t                        sc_bp_meta_s2,

    // UPDATE
    input  logic           bp_sc_update,        // update accepted this cycle
    // The corrector reads the start PC, the conditional slots and its own metadata.
    /* verilator lint_off UNUSEDSIGNAL */
    input  clw_bp_update_t ftq_bp_update,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic           sc_bp_update_ready,
    output logic           sc_bp_force          // an update has waited too long
);

  localparam int unsigned BIAS_TABLES = 2;
  localparam int unsigned GEHL_TABLES = 7;  // four global, then three local
  localparam int unsigned LOCAL_TABLES = GEHL_TABLES - SC_GLOBAL_TABLES;
  localparam int unsigned GLOBAL_LENGTH[SC_GLOBAL_TABLES] = '{6, 11, 22, 40};
  localparam int unsigned LOCAL_LENGTH[LOCAL_TABLES] = '{5, 10, 16};
  localparam int unsigned ROWS = 256;
  localparam int unsigned ROW_WIDTH = $clog2(ROWS);
  localparam int unsigned CTR_WIDTH = 6;
  localparam int unsigned BIAS_COLUMNS = 8;  // {TAGE direction, TAGE confidence}
  localparam int unsigned GEHL_COLUMNS = 2;
  localparam int unsigned BIAS_ROW_BITS = BTB_SLOTS * BIAS_COLUMNS * CTR_WIDTH;
  localparam int unsigned GEHL_ROW_BITS = BTB_SLOTS * GEHL_COLUMNS * CTR_WIDTH;
  localparam int unsigned PAIR_WIDTH = 8;
  localparam int unsigned BUCKETS = 16;
  localparam int unsigned BUCKET_WIDTH = $clog2(BUCKETS);
  localparam int unsigned THRESHOLD_WIDTH = 8;
  localparam int unsigned COUNT_WIDTH = 7;
  localparam int unsigned WAIT_LIMIT = 16;

  typedef logic signed [CTR_WIDTH-1:0] ctr_t;
  typedef logic signed [SC_SUM_WIDTH-1:0] sum_t;
  typedef logic signed [PAIR_WIDTH-1:0] pair_t;  // two centered bias counters
  typedef logic [ROW_WIDTH-1:0] row_t;
  typedef logic [SC_INDEX_WIDTH-1:0] index_t;
  typedef logic [SC_RECENT_BITS-1:0] recent_t;
  typedef logic [SC_LOCAL_WIDTH-1:0] local_t;
  typedef logic [BIAS_ROW_BITS-1:0] bias_data_t;
  typedef logic [GEHL_ROW_BITS-1:0] gehl_data_t;
  typedef logic [BUCKET_WIDTH-1:0] bucket_t;
  typedef logic [THRESHOLD_WIDTH-1:0] threshold_t;
  typedef logic signed [COUNT_WIDTH-1:0] count_t;
  typedef logic [$clog2(BIAS_COLUMNS)-1:0] column_t;

  localparam ctr_t CTR_MAX = ctr_t'(31);
  localparam ctr_t CTR_MIN = ctr_t'(-32);
  localparam count_t COUNT_MAX = count_t'(63);
  localparam count_t COUNT_MIN = count_t'(-64);
  localparam threshold_t THRESHOLD_RESET = threshold_t'(35);
  localparam threshold_t THRESHOLD_MAX = '1;

  typedef enum logic [1:0] {
    JOB_IDLE,
    JOB_READ,
    JOB_MODIFY,
    JOB_WRITE
  } job_state_e;

  // HASHES
  // The hashes take the whole PC and use some bits.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic index_t fold(recent_t bits, int unsigned length);
    index_t folded = '0;
    for (int k = 0; k < length; k++) folded[k%SC_INDEX_WIDTH] ^= bits[k];
    return folded;
  endfunction

  function automatic index_t pc_hash(clw_pc_t pc);
    return pc[9:1] ^ pc[18:10];
  endfunction

  function automatic index_t local_index(int unsigned which, clw_pc_t pc, local_t history);
    return pc_hash(pc) ^ fold(recent_t'(history), LOCAL_LENGTH[which]);
  endfunction

  function automatic row_t local_entry(clw_pc_t pc);
    return pc[8:1] ^ pc[16:9];
  endfunction

  function automatic logic [BUCKET_WIDTH-2:0] bucket_base(clw_pc_t pc);
    return pc[7:5] ^ pc[4:2];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // COUNTERS
  function automatic ctr_t step(ctr_t counter, logic taken);
    if (taken && (counter != CTR_MAX)) return counter + ctr_t'(1);
    if (!taken && (counter != CTR_MIN)) return counter - ctr_t'(1);
    return counter;
  endfunction

  function automatic ctr_t bias_ctr(bias_data_t data, int unsigned slot, column_t column);
    return data[(slot*BIAS_COLUMNS+int'(column))*CTR_WIDTH+:CTR_WIDTH];
  endfunction

  function automatic ctr_t gehl_ctr(gehl_data_t data, int unsigned slot, logic column);
    return data[(slot*GEHL_COLUMNS+int'(column))*CTR_WIDTH+:CTR_WIDTH];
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

  assign sc_ifu_init_done = !sweep_q;

  // S0 INDICES
  local_t local_q[ROWS];
  logic local_write_q;  // a history write is held for one cycle
  row_t local_write_entry_q;
  local_t local_write_data_q;
  row_t pred_entry_s0;
  local_t local_hist_s0;
  row_t [BIAS_TABLES-1:0] bias_row_s0;
  index_t [GEHL_TABLES-1:0] gehl_index_s0;

  assign pred_entry_s0 = local_entry(bp_sc_pc_s0);
  assign local_hist_s0 = (local_write_q && (local_write_entry_q == pred_entry_s0)) ?
      local_write_data_q : local_q[pred_entry_s0];
  assign bias_row_s0[0] = bp_sc_pc_s0[8:1];
  assign bias_row_s0[1] = bp_sc_pc_s0[8:1] ^ bp_sc_ckpt_s0.path[7:0];

  always_comb begin
    for (int t = 0; t < SC_GLOBAL_TABLES; t++) begin
      gehl_index_s0[t] = pc_hash(bp_sc_pc_s0) ^ fold(bp_sc_ckpt_s0.recent, GLOBAL_LENGTH[t]);
    end
    for (int t = 0; t < LOCAL_TABLES; t++) begin
      gehl_index_s0[SC_GLOBAL_TABLES+t] = local_index(t, bp_sc_pc_s0, local_hist_s0);
    end
  end

  // S1 REGISTERS
  logic [BUCKET_WIDTH-2:0] bucket_s1_q;
  index_t [GEHL_TABLES-1:0] gehl_index_s1_q;
  row_t bias_row_s1_q;
  local_t local_hist_s1_q;

  always_ff @(posedge clk) begin
    if (bp_sc_req_s0) begin
      bucket_s1_q <= bucket_base(bp_sc_pc_s0);
      gehl_index_s1_q <= gehl_index_s0;
      bias_row_s1_q <= bias_row_s0[1];
      local_hist_s1_q <= local_hist_s0;
    end
  end

  // TABLE PORTS
  bias_data_t [BIAS_TABLES-1:0] bias_rdata;
  gehl_data_t [GEHL_TABLES-1:0] gehl_rdata;

  // S1 PARTIAL SUMS
  // Everything that does not wait for TAGE is summed here: the seven GEHL
  // counters and the two bias counters of each of the eight columns.
  threshold_t threshold_q[BUCKETS];
  count_t count_q[BUCKETS];
  sum_t [BTB_SLOTS-1:0] gehl_raw_s1;
  sum_t [BTB_SLOTS-1:0] gehl_sum_s1;
  pair_t [BTB_SLOTS-1:0][BIAS_COLUMNS-1:0] bias_pair_s1;
  threshold_t [BTB_SLOTS-1:0] threshold_s1;

  always_comb begin
    for (int s = 0; s < BTB_SLOTS; s++) begin
      gehl_raw_s1[s] = '0;
      for (int t = 0; t < GEHL_TABLES; t++) begin
        gehl_raw_s1[s] += sum_t'(gehl_ctr(gehl_rdata[t], s, gehl_index_s1_q[t][0]));
      end
      gehl_sum_s1[s] = (gehl_raw_s1[s] <<< 1) + sum_t'(GEHL_TABLES);
      for (int c = 0; c < BIAS_COLUMNS; c++) begin
        bias_pair_s1[s][c] = ((pair_t'(bias_ctr(bias_rdata[0], s, column_t'(c))) +
                               pair_t'(bias_ctr(bias_rdata[1], s, column_t'(c)))) <<< 1) +
            pair_t'(BIAS_TABLES);
      end
      threshold_s1[s] = threshold_q[{bucket_s1_q, 1'(s)}];
    end
  end

  // S2 REGISTERS
  sum_t [BTB_SLOTS-1:0] gehl_sum_s2_q;
  pair_t [BTB_SLOTS-1:0][BIAS_COLUMNS-1:0] bias_pair_s2_q;
  threshold_t [BTB_SLOTS-1:0] threshold_s2_q;
  index_t [SC_GLOBAL_TABLES-1:0] global_index_s2_q;
  row_t bias_row_s2_q;
  local_t local_hist_s2_q;

  always_ff @(posedge clk) begin
    if (bp_sc_advance_s1) begin
      gehl_sum_s2_q <= gehl_sum_s1;
      bias_pair_s2_q <= bias_pair_s1;
      threshold_s2_q <= threshold_s1;
      global_index_s2_q <= gehl_index_s1_q[SC_GLOBAL_TABLES-1:0];
      bias_row_s2_q <= bias_row_s1_q;
      local_hist_s2_q <= local_hist_s1_q;
    end
  end

  // S2 SUM AND THRESHOLD
  // All eight columns are finished and compared in parallel with the TAGE
  // provider selection, which then only picks one result.
  sum_t [BTB_SLOTS-1:0][BIAS_COLUMNS-1:0] sum_s2;
  logic [BTB_SLOTS-1:0][BIAS_COLUMNS-1:0] clears_s2;
  column_t [BTB_SLOTS-1:0] column_s2;

  always_comb begin
    sc_bp_meta_s2.dir = tage_sc_dir_s2;
    sc_bp_meta_s2.conf = tage_sc_conf_s2;
    sc_bp_meta_s2.global_index = global_index_s2_q;
    sc_bp_meta_s2.bias_row = bias_row_s2_q;
    sc_bp_meta_s2.local_hist = local_hist_s2_q;
    for (int s = 0; s < BTB_SLOTS; s++) begin
      for (int c = 0; c < BIAS_COLUMNS; c++) begin
        sum_s2[s][c] = gehl_sum_s2_q[s] + sum_t'(bias_pair_s2_q[s][c]);
        if (c >= BIAS_COLUMNS / 2) begin
          clears_s2[s][c] = sum_s2[s][c] < -sum_t'({1'b0, threshold_s2_q[s]});
        end else begin
          clears_s2[s][c] = sum_s2[s][c] > sum_t'({1'b0, threshold_s2_q[s]});
        end
      end
      column_s2[s] = {tage_sc_dir_s2[s], tage_sc_conf_s2[s]};
      sc_bp_reverse_s2[s] = clears_s2[s][column_s2[s]];
      sc_bp_meta_s2.centered_sum[s] = sum_s2[s][column_s2[s]];
    end
  end

  // UPDATE DECISION
  logic [BTB_SLOTS-1:0] train;
  logic [BTB_SLOTS-1:0] update_taken;
  logic [BTB_SLOTS-1:0] wrong;
  logic [BTB_SLOTS-1:0] under;
  logic [BTB_SLOTS-1:0] act;
  bucket_t [BTB_SLOTS-1:0] update_bucket;
  sum_t [BTB_SLOTS-1:0] magnitude;
  logic need_job;
  row_t update_entry;
  local_t local_next;

  always_comb begin
    for (int s = 0; s < BTB_SLOTS; s++) begin
      train[s] = ftq_bp_update.slots[s].valid && (ftq_bp_update.slots[s].kind == CTI_COND) &&
          ftq_bp_update.slot_exec[s];
      update_taken[s] = ftq_bp_update.slot_taken[s];
      update_bucket[s] = {bucket_base(ftq_bp_update.start_pc), 1'(s)};
      magnitude[s] = ftq_bp_update.meta.sc.centered_sum[s][SC_SUM_WIDTH-1] ?
          -ftq_bp_update.meta.sc.centered_sum[s] : ftq_bp_update.meta.sc.centered_sum[s];
      wrong[s] = ftq_bp_update.meta.sc.centered_sum[s][SC_SUM_WIDTH-1] == update_taken[s];
      under[s] = magnitude[s] <= sum_t'({1'b0, threshold_q[update_bucket[s]]});
      act[s] = train[s] && (wrong[s] || under[s]);
    end
    need_job = |act;
  end

  // LOCAL HISTORY
  // The history of an accepted update is written a cycle later, so the
  // update handshake drives one flop rather than the enables of 256 rows.
  // Both reads of the table take the held write until it lands.
  assign update_entry = local_entry(ftq_bp_update.start_pc);

  always_comb begin
    if (local_write_q && (local_write_entry_q == update_entry)) local_next = local_write_data_q;
    else local_next = local_q[update_entry];
    for (int s = 0; s < BTB_SLOTS; s++) begin
      if (train[s]) local_next = {local_next[SC_LOCAL_WIDTH-2:0], update_taken[s]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_write_q <= 1'b0;
    end else begin
      local_write_q <= bp_sc_update && |train;
    end
  end

  always_ff @(posedge clk) begin
    if (|train) begin
      local_write_entry_q <= update_entry;
      local_write_data_q  <= local_next;
    end
  end

  always_ff @(posedge clk) begin
    if (sweep_q) local_q[sweep_row_q] <= '0;
    else if (local_write_q) local_q[local_write_entry_q] <= local_write_data_q;
  end

  // THRESHOLDS
  // The bucket counter never saturates. At either end it returns to zero and
  // moves the threshold, which alone saturates.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int u = 0; u < BUCKETS; u++) begin
        threshold_q[u] <= THRESHOLD_RESET;
        count_q[u] <= '0;
      end
    end else if (bp_sc_update) begin
      for (int s = 0; s < BTB_SLOTS; s++) begin
        if (act[s] && wrong[s]) begin
          if (count_q[update_bucket[s]] == COUNT_MAX) begin
            count_q[update_bucket[s]] <= '0;
            if (threshold_q[update_bucket[s]] != THRESHOLD_MAX) begin
              threshold_q[update_bucket[s]] <= threshold_q[update_bucket[s]] + threshold_t'(1);
            end
          end else begin
            count_q[update_bucket[s]] <= count_q[update_bucket[s]] + count_t'(1);
          end
        end else if (act[s]) begin
          if (count_q[update_bucket[s]] == COUNT_MIN) begin
            count_q[update_bucket[s]] <= '0;
            if (threshold_q[update_bucket[s]] != '0) begin
              threshold_q[update_bucket[s]] <= threshold_q[update_bucket[s]] - threshold_t'(1);
            end
          end else begin
            count_q[update_bucket[s]] <= count_q[update_bucket[s]] - count_t'(1);
          end
        end
      end
    end
  end

  // TABLE UPDATE JOB
  // One job at a time reads the rows of all nine tables, steps the counters
  // and writes back the rows that changed. Prediction reads come first.
  job_state_e job_state_q;
  logic [4:0] job_wait_q;
  logic [BTB_SLOTS-1:0] job_act_q;
  logic [BTB_SLOTS-1:0] job_taken_q;
  column_t [BTB_SLOTS-1:0] job_column_q;
  row_t [BIAS_TABLES-1:0] job_bias_row_q;
  index_t [GEHL_TABLES-1:0] job_gehl_index_q;
  bias_data_t [BIAS_TABLES-1:0] job_bias_data_q;
  gehl_data_t [GEHL_TABLES-1:0] job_gehl_data_q;
  logic [BIAS_TABLES-1:0] job_bias_changed_q;
  logic [GEHL_TABLES-1:0] job_gehl_changed_q;

  logic grant;
  logic job_start;
  bias_data_t [BIAS_TABLES-1:0] bias_modified;
  gehl_data_t [GEHL_TABLES-1:0] gehl_modified;
  logic [BIAS_TABLES-1:0] bias_changed;
  logic [GEHL_TABLES-1:0] gehl_changed;

  assign grant = !sweep_q && !bp_sc_req_s0;
  assign sc_bp_update_ready = !sweep_q &&
      ((job_state_q == JOB_IDLE) || ((job_state_q == JOB_WRITE) && grant) || !need_job);
  assign job_start = bp_sc_update && need_job;
  assign sc_bp_force = ((job_state_q == JOB_READ) || (job_state_q == JOB_WRITE)) &&
      (job_wait_q == 5'(WAIT_LIMIT));

  always_comb begin
    for (int t = 0; t < BIAS_TABLES; t++) begin
      bias_modified[t] = bias_rdata[t];
      for (int s = 0; s < BTB_SLOTS; s++) begin
        if (job_act_q[s]) begin
          bias_modified[t][(s*BIAS_COLUMNS+int'(job_column_q[s]))*CTR_WIDTH+:CTR_WIDTH] =
              step(bias_ctr(bias_rdata[t], s, job_column_q[s]), job_taken_q[s]);
        end
      end
      bias_changed[t] = bias_modified[t] != bias_rdata[t];
    end
    for (int t = 0; t < GEHL_TABLES; t++) begin
      gehl_modified[t] = gehl_rdata[t];
      for (int s = 0; s < BTB_SLOTS; s++) begin
        if (job_act_q[s]) begin
          gehl_modified[t][(s*GEHL_COLUMNS+int'(job_gehl_index_q[t][0]))*CTR_WIDTH+:CTR_WIDTH] =
              step(gehl_ctr(gehl_rdata[t], s, job_gehl_index_q[t][0]), job_taken_q[s]);
        end
      end
      gehl_changed[t] = gehl_modified[t] != gehl_rdata[t];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_state_q <= JOB_IDLE;
      job_wait_q  <= '0;
    end else begin
      case (job_state_q)
        JOB_READ: if (grant) job_state_q <= JOB_MODIFY;
        JOB_MODIFY: job_state_q <= (|bias_changed || |gehl_changed) ? JOB_WRITE : JOB_IDLE;
        JOB_WRITE: if (grant) job_state_q <= JOB_IDLE;
        default: ;
      endcase
      if (job_start) job_state_q <= JOB_READ;

      if (((job_state_q == JOB_READ) || (job_state_q == JOB_WRITE)) && !grant) begin
        job_wait_q <= job_wait_q + 5'd1;
      end else begin
        job_wait_q <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_start) begin
      job_act_q   <= act;
      job_taken_q <= update_taken;
      for (int s = 0; s < BTB_SLOTS; s++) begin
        job_column_q[s] <= {ftq_bp_update.meta.sc.dir[s], ftq_bp_update.meta.sc.conf[s]};
      end
      job_bias_row_q[0] <= ftq_bp_update.start_pc[8:1];
      job_bias_row_q[1] <= ftq_bp_update.meta.sc.bias_row;
      for (int t = 0; t < SC_GLOBAL_TABLES; t++) begin
        job_gehl_index_q[t] <= ftq_bp_update.meta.sc.global_index[t];
      end
      for (int t = 0; t < LOCAL_TABLES; t++) begin
        job_gehl_index_q[SC_GLOBAL_TABLES+t] <=
            local_index(t, ftq_bp_update.start_pc, ftq_bp_update.meta.sc.local_hist);
      end
    end
    if (job_state_q == JOB_MODIFY) begin
      job_bias_data_q <= bias_modified;
      job_gehl_data_q <= gehl_modified;
      job_bias_changed_q <= bias_changed;
      job_gehl_changed_q <= gehl_changed;
    end
  end

  // TABLES
  for (genvar t = 0; t < BIAS_TABLES; t++) begin : g_bias
    clw_sc_table #(
        .ROWS (ROWS),
        .WIDTH(BIAS_ROW_BITS)
    ) u_table (
        .clk      (clk),
        .sweep    (sweep_q),
        .sweep_row(sweep_row_q),
        .pred_read(bp_sc_req_s0),
        .pred_row (bias_row_s0[t]),
        .job_read (job_state_q == JOB_READ),
        .job_write((job_state_q == JOB_WRITE) && job_bias_changed_q[t]),
        .job_row  (job_bias_row_q[t]),
        .job_data (job_bias_data_q[t]),
        .rdata    (bias_rdata[t])
    );
  end

  for (genvar t = 0; t < GEHL_TABLES; t++) begin : g_gehl
    clw_sc_table #(
        .ROWS (ROWS),
        .WIDTH(GEHL_ROW_BITS)
    ) u_table (
        .clk      (clk),
        .sweep    (sweep_q),
        .sweep_row(sweep_row_q),
        .pred_read(bp_sc_req_s0),
        .pred_row (gehl_index_s0[t][SC_INDEX_WIDTH-1:1]),
        .job_read (job_state_q == JOB_READ),
        .job_write((job_state_q == JOB_WRITE) && job_gehl_changed_q[t]),
        .job_row  (job_gehl_index_q[t][SC_INDEX_WIDTH-1:1]),
        .job_data (job_gehl_data_q[t]),
        .rdata    (gehl_rdata[t])
    );
  end

endmodule
