// Random write, read, kill and reset traffic on clw_uopq against a queue model.
module tb_uopq;
  import clw_pkg::*;
  import tb_uop_pkg::*;

  localparam int unsigned ENTRIES = UOPQ_ENTRIES;
  localparam int unsigned LANES = RENAME_LANES;
  localparam int CYCLES = 40000;
  localparam int PHASE_CYCLES = 400;
  localparam int WATCHDOG_CYCLES = 200;

  logic clk = 1'b0;
  logic rst_n;
  logic ifu_init_done;
  logic rec_ifu_kill;
  logic [LANES-1:0] dec_uopq_valid;
  clw_uop_rec_t [LANES-1:0] dec_uopq_uop;
  clw_uop_t [LANES-1:0] batch_uop;  // what rename must see for each write lane
  logic uopq_dec_ready;
  logic [LANES-1:0] rename_valid;
  clw_uop_t [LANES-1:0] rename_uop;
  logic rename_ready;

  always #5 clk = ~clk;

  clw_uopq u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .ifu_init_done (ifu_init_done),
      .rec_ifu_kill  (rec_ifu_kill),
      .dec_uopq_valid(dec_uopq_valid),
      .dec_uopq_uop  (dec_uopq_uop),
      .uopq_dec_ready(uopq_dec_ready),
      .rename_valid  (rename_valid),
      .rename_uop    (rename_uop),
      .rename_ready  (rename_ready)
  );

  // MODEL AND STATISTICS
  clw_uop_t model[$];
  longint unsigned sequence_number;
  int errors;
  int written;
  int delivered;
  int kills;
  int resets;
  int full_cycles;
  int first_cycle_writes;
  int stall_cycles;
  int lanes_taken[LANES+1];

  // PHASE KNOBS
  int ready_percent;
  int write_percent;
  int kill_per_mille;
  int reset_per_mille;
  bit full_batches;

  // The sequence number sits in pc, and the other fields are random within
  // the micro-op format.
  function automatic clw_uop_t random_uop();
    clw_uop_t uop;
    uop = random_body(clw_ftq_idx_t'($urandom_range(FTQ_ENTRIES - 1)));
    uop.pc = sequence_number << 1;
    uop.eob = 1'($urandom);
    uop.from_uopc = 1'($urandom);
    if (uop.eob && $urandom_range(1) == 0) begin
      uop.pred_taken  = 1'b1;
      uop.pred_target = random_pc();
    end
    if (uop.eob && $urandom_range(15) == 0) uop = exception_of(uop);
    sequence_number++;
    return uop;
  endfunction

  task automatic error(string message);
    errors++;
    if (errors <= 10) $display("%0t: %s", $time, message);
  endtask

  task automatic new_batch();
    int count;
    count = full_batches ? LANES : $urandom_range(LANES, 1);
    dec_uopq_valid = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      batch_uop[lane] = random_uop();
      dec_uopq_uop[lane] = record_of(batch_uop[lane]);
      if (lane < count) dec_uopq_valid[lane] = 1'b1;
    end
  endtask

  task automatic new_phase();
    int pick;
    pick = $urandom_range(5);
    ready_percent = (pick == 0) ? 100 : (pick == 1) ? 0 : (pick == 2) ? 20 : $urandom_range(100);
    write_percent = (pick == 3) ? 100 : $urandom_range(100, 10);
    kill_per_mille = ($urandom_range(2) == 0) ? 0 : $urandom_range(30);
    reset_per_mille = ($urandom_range(3) == 0) ? 2 : 0;
    full_batches = $urandom_range(1) == 1;
  endtask

  // CHECK AND STEP
  // Inputs change on the falling edge. Outputs are compared with the model
  // just before the rising edge, then both advance together.
  initial begin
    int init_delay;
    int batch_pending;
    int ready_wait;
    int write_wait;
    int since_reset;

    errors = 0;
    written = 0;
    delivered = 0;
    kills = 0;
    resets = 0;
    full_cycles = 0;
    first_cycle_writes = 0;
    stall_cycles = 0;
    sequence_number = 0;
    foreach (lanes_taken[i]) lanes_taken[i] = 0;
    rst_n = 1'b0;
    ifu_init_done = 1'b0;
    rec_ifu_kill = 1'b0;
    rename_ready = 1'b0;
    dec_uopq_valid = '0;
    dec_uopq_uop = '0;
    batch_pending = 0;
    ready_wait = 0;
    write_wait = 0;
    since_reset = 0;
    init_delay = 0;
    new_phase();

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      int valid_count;
      int expected_count;
      bit write_fire;
      bit read_fire;
      bit room;

      @(negedge clk);
      if (cycle % PHASE_CYCLES == 0) new_phase();

      // RESET IN MID-TRAFFIC
      if (rst_n && $urandom_range(999) < reset_per_mille) begin
        #2 rst_n = 1'b0;
        ifu_init_done  = 1'b0;
        rec_ifu_kill   = 1'b0;
        dec_uopq_valid = '0;
        model.delete();
        batch_pending = 0;
        resets++;
        repeat ($urandom_range(3, 1)) @(negedge clk);
        rst_n = 1'b1;
        since_reset = 0;
        // A zero delay lets decode write in the first cycle after reset.
        init_delay = ($urandom_range(1) == 0) ? 0 : $urandom_range(20, 1);
      end

      // INIT SWEEP
      if (!ifu_init_done) begin
        if (init_delay == 0) ifu_init_done = 1'b1;
        else init_delay--;
      end

      // DRIVE
      rename_ready = $urandom_range(99) < ready_percent;
      rec_ifu_kill = $urandom_range(999) < kill_per_mille;
      if (!batch_pending && $urandom_range(99) < write_percent) begin
        new_batch();
        batch_pending = 1;
      end
      if (!batch_pending) dec_uopq_valid = '0;
      #1;

      // COMPARE
      valid_count = $countones(rename_valid);
      expected_count = !ifu_init_done ? 0 : (model.size() > LANES) ? LANES : model.size();
      if (valid_count != expected_count) begin
        error($sformatf("%0d rename lanes valid, model holds %0d", valid_count, model.size()));
      end
      for (int lane = 0; lane < expected_count && lane < valid_count; lane++) begin
        if (!rename_valid[lane]) error($sformatf("rename lane %0d not valid", lane));
        else if (rename_uop[lane] !== model[lane]) begin
          error($sformatf(
                "rename lane %0d pc %0d, expected %0d", lane, rename_uop[lane].pc, model[lane].pc));
        end
      end
      if (uopq_dec_ready !== (ifu_init_done && model.size() <= ENTRIES - LANES)) begin
        error($sformatf("ready %0b with %0d micro-ops held", uopq_dec_ready, model.size()));
      end

      // ADVANCE MODEL
      room = ifu_init_done && model.size() <= ENTRIES - LANES;
      read_fire = rename_ready && valid_count > 0;
      write_fire = dec_uopq_valid[0] && uopq_dec_ready;
      if (ifu_init_done && model.size() > ENTRIES - LANES) full_cycles++;
      if (write_fire && since_reset == 0) first_cycle_writes++;
      since_reset++;
      if (read_fire) begin
        lanes_taken[valid_count]++;
        repeat (valid_count) void'(model.pop_front());
        delivered += valid_count;
      end
      if (write_fire) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (dec_uopq_valid[lane]) model.push_back(batch_uop[lane]);
        end
        written += $countones(dec_uopq_valid);
        batch_pending = 0;
      end
      if (rec_ifu_kill) begin
        model.delete();
        batch_pending = 0;
        kills++;
      end

      // WATCHDOG
      ready_wait = (rename_ready && ifu_init_done && model.size() > 0 && !read_fire) ?
          ready_wait + 1 : 0;
      write_wait = (batch_pending && room && !write_fire) ? write_wait + 1 : 0;
      if (batch_pending && !write_fire) stall_cycles++;
      if (ready_wait > WATCHDOG_CYCLES || write_wait > WATCHDOG_CYCLES) begin
        error("watchdog: the queue made no progress");
        break;
      end
    end

    $display("uopq: %0d written, %0d delivered, %0d kills, %0d resets, %0d cycles full", written,
             delivered, kills, resets, full_cycles);
    $display("uopq: %0d writes in the first cycle after reset, %0d write stall cycles",
             first_cycle_writes, stall_cycles);
    $write("uopq: transfers by lanes taken");
    foreach (lanes_taken[i]) $write(" %0d", lanes_taken[i]);
    $write("\n");
    if (kills == 0 || resets == 0 || full_cycles == 0 || lanes_taken[LANES] == 0 ||
        first_cycle_writes == 0) begin
      error("random traffic missed a kill, reset, full queue, full transfer or first-cycle write");
    end
    if (errors == 0) $display("PASS test_uopq");
    else $display("FAIL test_uopq: %0d errors", errors);
    $finish;
  end

endmodule
