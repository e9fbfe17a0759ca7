// Random hit and decoder blocks through clw_uopc_writer against a stream model.
module tb_uopc_writer;
  import clw_pkg::*;
  import tb_uop_pkg::*;

  localparam int unsigned LANES = RENAME_LANES;
  localparam int CYCLES = 60000;
  localparam int PHASE_CYCLES = 500;
  localparam int DRAIN_CYCLES = 400;
  localparam int WATCHDOG_CYCLES = 64;
  localparam int DECODE_DELAY = 2;  // cycles from FTQ take to the decoder lanes, at least
  localparam int FLIGHT_BLOCKS = 24;

  logic clk = 1'b0;
  logic rst_n;
  logic rec_ifu_kill;
  clw_redirect_t rec_ifu_redirect;
  logic pd_rec_early_valid;
  logic uopc_wr_valid;
  clw_uopc_block_t uopc_wr_block;
  clw_ftq_idx_t uopc_wr_fetch_idx;
  logic wr_uopc_ready;
  logic [LANES-1:0] wr_uopc_fill_valid;
  clw_uop_t [LANES-1:0] wr_uopc_fill_uop;
  logic [LANES-1:0] dec_uopq_valid;
  clw_uop_t [LANES-1:0] dec_uopq_uop;
  logic uopq_dec_ready;
  logic [LANES-1:0] wr_uopq_valid;
  clw_uop_rec_t [LANES-1:0] wr_uopq_uop;
  logic uopq_wr_ready;

  always #5 clk = ~clk;

  clw_uopc_writer u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .rec_ifu_kill      (rec_ifu_kill),
      .rec_ifu_redirect  (rec_ifu_redirect),
      .pd_rec_early_valid(pd_rec_early_valid),
      .uopc_wr_valid     (uopc_wr_valid),
      .uopc_wr_block     (uopc_wr_block),
      .uopc_wr_fetch_idx (uopc_wr_fetch_idx),
      .wr_uopc_ready     (wr_uopc_ready),
      .wr_uopc_fill_valid(wr_uopc_fill_valid),
      .wr_uopc_fill_uop  (wr_uopc_fill_uop),
      .dec_uopq_valid    (dec_uopq_valid),
      .dec_uopq_uop      (dec_uopq_uop),
      .uopq_dec_ready    (uopq_dec_ready),
      .wr_uopq_valid     (wr_uopq_valid),
      .wr_uopq_uop       (wr_uopq_uop),
      .uopq_wr_ready     (uopq_wr_ready)
  );

  // EXPECTED STREAM
  // Every micro-op of every block taken from the FTQ, in FTQ order, with the
  // block's sequence number and its source.
  clw_uop_t expected[$];
  int expected_block[$];
  bit expected_decoded[$];

  // DECODER PATH
  clw_uop_t decode_uop[$];
  int decode_block[$];
  int decode_due[$];  // first cycle the micro-op may reach a decoder lane

  // FTQ AND HIT STATE
  clw_ftq_idx_t take_idx;
  int take_block;
  bit last_decoded;
  clw_ftq_idx_t last_idx;
  bit restart_decode;  // the block after an early redirect goes to the decoders
  bit stopped;  // an exception micro-op was taken, fetch waits for a kill
  bit hit_pending;
  clw_uopc_block_t hit_block;
  bit early_pending;
  bit lanes_free;
  int early_block;
  clw_ftq_idx_t early_idx;

  // PHASE KNOBS
  int take_percent;
  int hit_percent;
  int ready_percent;
  int max_lanes;
  int kill_per_mille;
  int early_percent;
  int reset_per_mille;
  int long_percent;
  int stray_percent;
  bit draining;

  // STATISTICS
  int seed;
  bit trace;
  int cycle;
  int errors;
  int written;
  int hit_blocks;
  int decoded_blocks;
  int waiting_hits;
  int early_redirects;
  int dropped_hits;
  int kills;
  int resets;
  int exceptions;
  int stray_hits;  // hit blocks taken after an exception micro-op
  int full_writes;
  int crossings;  // writes with an eob before their last lane
  int fill_ends;  // fill writes that end two or more decoded blocks
  int stall;

  function automatic clw_ftq_idx_t next_idx(input clw_ftq_idx_t idx);
    return (idx == clw_ftq_idx_t'(FTQ_ENTRIES - 1)) ? '0 : idx + 1'b1;
  endfunction

  task automatic error(input string message);
    errors++;
    if (errors <= 10) $display("%0t: cycle %0d: %s", $time, cycle, message);
  endtask

  function automatic int random_count();
    return ($urandom_range(99) < long_percent) ? $urandom_range(16, 9) : $urandom_range(8, 1);
  endfunction

  // A hit block shares one window, and its positions rise through it.
  function automatic clw_uopc_block_t make_hit(input clw_ftq_idx_t idx, input int count);
    clw_uopc_block_t block;
    clw_pc_t window;
    logic taken;
    clw_pc_t target;
    int position;
    block = '0;
    window = random_pc() & ~XLEN'(BLOCK_BYTES - 1);
    taken = 1'($urandom);
    target = random_pc();
    position = $urandom_range(BLOCK_HALFWORDS - 1);
    block.ftq_idx = idx;
    block.wait_valid = last_decoded;
    block.wait_idx = last_idx;
    block.count = 5'(count);
    for (int slot = 0; slot < count; slot++) begin
      block.uops[slot] = random_body(idx);
      block.uops[slot].from_uopc = 1'($urandom);
      block.uops[slot].pc = window | XLEN'(position * 2);
      block.uops[slot].eob = slot == count - 1;
      if (slot == count - 1 && taken) begin
        block.uops[slot].pred_taken  = 1'b1;
        block.uops[slot].pred_target = target;
      end
      if (position < BLOCK_HALFWORDS - 1 && $urandom_range(3) != 0) position++;
    end
    return block;
  endfunction

  // Blocks taken and not yet written in full, each holding an FTQ entry
  function automatic int blocks_in_flight();
    return (expected_block.size() == 0) ? 0 : take_block - expected_block[0];
  endfunction

  // A fill copy's source bit is free
  function automatic bit fill_matches(input clw_uop_t fill, input clw_uop_t uop);
    fill.from_uopc = uop.from_uopc;
    return fill === uop;
  endfunction

  // The source bit of the input is random, and the writer sets it by path.
  task automatic push_expected(input clw_uop_t uop, input int block, input bit decoded);
    uop.from_uopc = !decoded;
    expected.push_back(uop);
    expected_block.push_back(block);
    expected_decoded.push_back(decoded);
  endtask

  task automatic take_decoded(input clw_ftq_idx_t idx, input int count);
    clw_uop_t uop;
    for (int slot = 0; slot < count; slot++) begin
      uop = random_body(idx);
      uop.from_uopc = 1'($urandom);
      uop.pc = random_pc();
      uop.eob = slot == count - 1;
      if (uop.eob && $urandom_range(1) == 0) begin
        uop.pred_taken  = 1'b1;
        uop.pred_target = random_pc();
      end
      if (uop.eob && $urandom_range(49) == 0) begin
        uop = exception_of(uop);
        stopped = 1'b1;
        exceptions++;
      end
      decode_uop.push_back(uop);
      decode_block.push_back(take_block);
      decode_due.push_back(cycle + DECODE_DELAY + $urandom_range(3));
      push_expected(uop, take_block, 1'b1);
    end
  endtask

  task automatic drop_all();
    expected.delete();
    expected_block.delete();
    expected_decoded.delete();
    decode_uop.delete();
    decode_block.delete();
    decode_due.delete();
    hit_pending = 1'b0;
    early_pending = 1'b0;
    last_decoded = 1'b0;
    restart_decode = 1'b0;
    stopped = 1'b0;
  endtask

  task automatic new_phase();
    int pick;
    pick = $urandom_range(5);
    take_percent = (pick == 0) ? 100 : $urandom_range(100, 30);
    hit_percent = (pick == 1) ? 100 : (pick == 2) ? 0 : $urandom_range(90, 10);
    ready_percent = (pick == 3) ? 100 : (pick == 4) ? 15 : $urandom_range(100, 40);
    max_lanes = ($urandom_range(2) == 0) ? LANES : $urandom_range(LANES, 1);
    kill_per_mille = ($urandom_range(2) == 0) ? 0 : $urandom_range(20);
    early_percent = ($urandom_range(2) == 0) ? 0 : $urandom_range(10);
    reset_per_mille = ($urandom_range(4) == 0) ? 2 : 0;
    long_percent = $urandom_range(60);
    stray_percent = ($urandom_range(2) == 0) ? 0 : $urandom_range(100, 20);
  endtask

  // CHECK
  // Outputs are read just before the rising edge, with the inputs that the
  // falling edge drove.
  task automatic check_write();
    bit write_fire;
    bit first_decoded;
    int count;
    write_fire = uopq_wr_ready && wr_uopq_valid[0] && !rec_ifu_kill;
    count = $countones(wr_uopq_valid);
    if ((wr_uopq_valid & (wr_uopq_valid + 1'b1)) != '0) begin
      error($sformatf("write lanes %b are not packed from lane 0", wr_uopq_valid));
    end
    if (!write_fire) begin
      if (wr_uopc_fill_valid != '0) error("fill lanes valid without a queue write");
      return;
    end
    first_decoded = expected_decoded.size() > 0 ? expected_decoded[0] : 1'b0;
    for (int lane = 0; lane < count; lane++) begin
      if (expected.size() == 0) begin
        error($sformatf("lane %0d writes block %0d, nothing is due", lane,
                        wr_uopq_uop[lane].ftq_idx));
        return;
      end
      if (wr_uopq_uop[lane].from_uopc !== expected[0].from_uopc) begin
        error($sformatf("lane %0d source bit is %b for a %s micro-op", lane,
                        wr_uopq_uop[lane].from_uopc, expected_decoded[0] ? "decoded" : "hit"));
      end
      if (wr_uopq_uop[lane] !== record_of(expected[0])) begin
        error($sformatf(
              "lane %0d writes block %0d pc %h, expected block %0d pc %h (%s)", lane,
              wr_uopq_uop[lane].ftq_idx, wr_uopq_uop[lane].pc, expected[0].ftq_idx,
              expected[0].pc, expected_decoded[0] ? "decoded" : "hit"));
      end
      if (expected_decoded[0] != first_decoded) error("one write mixes hit and decoded micro-ops");
      if (wr_uopc_fill_valid[lane] != expected_decoded[0]) begin
        error($sformatf("fill lane %0d is %0b for a %s micro-op", lane, wr_uopc_fill_valid[lane],
                        expected_decoded[0] ? "decoded" : "hit"));
      end else if (wr_uopc_fill_valid[lane] &&
                   !fill_matches(wr_uopc_fill_uop[lane], expected[0])) begin
        error($sformatf("fill lane %0d differs from the decoded micro-op", lane));
      end
      if (lane < count - 1 && expected[0].eob) crossings++;
      void'(expected.pop_front());
      void'(expected_block.pop_front());
      void'(expected_decoded.pop_front());
    end
    if ((wr_uopc_fill_valid & ~wr_uopq_valid) != '0) error("fill lanes valid past the write lanes");
    begin
      int ends;
      ends = 0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (wr_uopc_fill_valid[lane] && wr_uopc_fill_uop[lane].eob) ends++;
      end
      if (ends >= 2) fill_ends++;
    end
    written += count;
    if (count == LANES) full_writes++;
    stall = 0;
  endtask

  // ENVIRONMENT STEP
  task automatic step_environment();
    bit redirect;
    bit hit_ready;
    bit want_take;

    redirect = rec_ifu_redirect.valid && (rec_ifu_redirect.src == REDIRECT_EARLY) && !rec_ifu_kill;
    hit_ready = wr_uopc_ready;

    // The hit presented this cycle has been taken by the writer
    hit_pending = 1'b0;

    // Decoder lanes are replaced once the writer takes them
    lanes_free = uopq_dec_ready || dec_uopq_valid == '0 || rec_ifu_kill;

    if (rec_ifu_kill) begin
      drop_all();
      kills++;
      return;
    end

    // An early redirect drops every hit taken after its block
    if (redirect) begin
      while (expected_block.size() > 0 && expected_block[$] > early_block) begin
        if (expected_decoded[$]) error("an early redirect found a younger decoded block");
        if (expected[$].eob) dropped_hits++;
        void'(expected.pop_back());
        void'(expected_block.pop_back());
        void'(expected_decoded.pop_back());
      end
      take_idx = next_idx(early_idx);
      last_decoded = 1'b0;
      restart_decode = 1'b1;
      early_pending = 1'b0;
      early_redirects++;
      return;
    end

    // STRAY HITS
    // The micro-op cache may go on taking hit blocks after an exception
    // micro-op, the first of them waiting for the exception's block. None of
    // them may be written, so they never join the expected stream.
    if (stopped && !draining && !restart_decode && !early_pending && hit_ready &&
        $urandom_range(99) < stray_percent) begin
      hit_block = make_hit(take_idx, random_count());
      hit_pending = 1'b1;
      stray_hits++;
      last_decoded = 1'b0;
      last_idx = take_idx;
      take_block++;
      take_idx = next_idx(take_idx);
      return;
    end

    // FTQ
    want_take = !draining && !stopped && !early_pending && $urandom_range(99) < take_percent &&
        blocks_in_flight() < FLIGHT_BLOCKS;
    if (want_take) begin
      int count;
      count = random_count();
      if (!restart_decode && hit_ready && $urandom_range(99) < hit_percent) begin
        hit_block = make_hit(take_idx, count);
        hit_pending = 1'b1;
        for (int slot = 0; slot < count; slot++) push_expected(hit_block.uops[slot], take_block, 1'b0);
        if (hit_block.wait_valid) waiting_hits++;
        hit_blocks++;
        last_decoded = 1'b0;
        last_idx = take_idx;
        take_block++;
        take_idx = next_idx(take_idx);
      end else if (restart_decode || $urandom_range(99) >= hit_percent) begin
        take_decoded(take_idx, count);
        decoded_blocks++;
        last_decoded = 1'b1;
        last_idx = take_idx;
        restart_decode = 1'b0;
        take_block++;
        take_idx = next_idx(take_idx);
      end
    end
  endtask

  // DECODER LANES
  task automatic load_lanes();
    int lanes;
    if (!lanes_free) return;
    dec_uopq_valid = '0;
    dec_uopq_uop = '0;
    lanes = $urandom_range(max_lanes);
    for (int lane = 0; lane < lanes; lane++) begin
      if (decode_uop.size() == 0 || decode_due[0] > cycle) break;
      dec_uopq_valid[lane] = 1'b1;
      dec_uopq_uop[lane] = decode_uop.pop_front();
      void'(decode_block.pop_front());
      void'(decode_due.pop_front());
    end
  endtask

  // EARLY REDIRECT
  // Raised for the youngest decoded block while some of its micro-ops have
  // not reached a decoder lane, and followed by the redirect a cycle later.
  task automatic raise_early();
    if (draining || early_pending || decode_uop.size() == 0) return;
    if ($urandom_range(99) >= early_percent) return;
    early_pending = 1'b1;
    early_block = decode_block[$];
    early_idx = decode_uop[$].ftq_idx;
  endtask

  initial begin
    bit early_now;
    bit redirect_next;
    bit kill_next;

    if (!$value$plusargs("seed=%d", seed)) seed = 0;
    trace = $test$plusargs("trace");
    errors = 0;
    written = 0;
    hit_blocks = 0;
    decoded_blocks = 0;
    waiting_hits = 0;
    early_redirects = 0;
    dropped_hits = 0;
    kills = 0;
    resets = 0;
    exceptions = 0;
    stray_hits = 0;
    full_writes = 0;
    crossings = 0;
    stall = 0;
    take_idx = '0;
    take_block = 0;
    last_idx = '0;
    draining = 1'b0;
    drop_all();
    lanes_free = 1'b1;
    new_phase();

    rst_n = 1'b0;
    rec_ifu_kill = 1'b0;
    rec_ifu_redirect = '0;
    pd_rec_early_valid = 1'b0;
    uopc_wr_valid = 1'b0;
    uopc_wr_block = '0;
    uopc_wr_fetch_idx = '0;
    dec_uopq_valid = '0;
    dec_uopq_uop = '0;
    uopq_wr_ready = 1'b0;
    early_now = 1'b0;
    redirect_next = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (cycle = 0; cycle < CYCLES + DRAIN_CYCLES; cycle++) begin
      if (cycle % PHASE_CYCLES == 0 && cycle < CYCLES) new_phase();
      if (cycle == CYCLES) begin
        draining = 1'b1;
        ready_percent = 100;
        max_lanes = LANES;
      end

      // RESET IN MID-TRAFFIC
      if (!draining && $urandom_range(999) < reset_per_mille) begin
        rst_n = 1'b0;
        drop_all();
        early_now = 1'b0;
        redirect_next = 1'b0;
        uopc_wr_valid = 1'b0;
        dec_uopq_valid = '0;
        lanes_free = 1'b1;
        pd_rec_early_valid = 1'b0;
        rec_ifu_redirect = '0;
        rec_ifu_kill = 1'b0;
        resets++;
        repeat ($urandom_range(3, 1)) @(negedge clk);
        rst_n = 1'b1;
      end

      // DRIVE
      kill_next = !draining && ((stopped && expected.size() == 0) ? $urandom_range(3) == 0 :
          $urandom_range(999) < kill_per_mille);
      rec_ifu_kill = kill_next;
      rec_ifu_redirect = '0;
      if (kill_next) begin
        rec_ifu_redirect.valid = 1'b1;
        rec_ifu_redirect.src = ($urandom_range(1) == 0) ? REDIRECT_FLUSH : REDIRECT_MISPREDICT;
        rec_ifu_redirect.ftq_idx = clw_ftq_idx_t'($urandom_range(FTQ_ENTRIES - 1));
      end else if (redirect_next) begin
        rec_ifu_redirect.valid = 1'b1;
        rec_ifu_redirect.src = REDIRECT_EARLY;
        rec_ifu_redirect.ftq_idx = early_idx;
      end
      pd_rec_early_valid = early_now && !kill_next;
      // The micro-op cache drops its u1 block in a redirect cycle
      uopc_wr_valid = hit_pending && !rec_ifu_redirect.valid;
      uopc_wr_block = hit_block;
      uopc_wr_fetch_idx = take_idx;
      uopq_wr_ready = $urandom_range(99) < ready_percent;

      // SAMPLE
      @(posedge clk);
      check_write();
      if (expected.size() > 0 && uopq_wr_ready && !wr_uopq_valid[0]) stall++;
      if (stall > WATCHDOG_CYCLES) begin
        error($sformatf("watchdog: no queue write for %0d cycles with %0d micro-ops due", stall,
                        expected.size()));
        break;
      end

      if (trace) begin
        $display("c%0d kill %0b redir %0b early %0b hitv %0b idx %0d wait %0b/%0d cnt %0d | dec %b | wr %b rdy %0b wrrdy %0b | take %0d blk %0d exp %0d",
                 cycle, rec_ifu_kill, rec_ifu_redirect.valid, pd_rec_early_valid, uopc_wr_valid,
                 uopc_wr_block.ftq_idx, uopc_wr_block.wait_valid, uopc_wr_block.wait_idx,
                 uopc_wr_block.count, dec_uopq_valid, wr_uopq_valid, uopq_wr_ready, wr_uopc_ready,
                 take_idx, take_block, expected.size());
      end
      redirect_next = pd_rec_early_valid;
      if (rec_ifu_kill) redirect_next = 1'b0;
      step_environment();
      early_now = 1'b0;
      if (!rec_ifu_kill && !rec_ifu_redirect.valid) begin
        raise_early();
        early_now = early_pending;
      end

      @(negedge clk);
      load_lanes();
    end

    #1;
    $display("uopc_writer: %0d micro-ops written, %0d hit blocks (%0d behind a decoded block)",
             written, hit_blocks, waiting_hits);
    $display("uopc_writer: %0d decoded blocks, %0d exceptions, %0d early redirects dropping %0d hits",
             decoded_blocks, exceptions, early_redirects, dropped_hits);
    $display("uopc_writer: %0d hit blocks taken after an exception micro-op", stray_hits);
    $display("uopc_writer: %0d kills, %0d resets, %0d full writes, %0d writes across a block end",
             kills, resets, full_writes, crossings);
    $display("uopc_writer: %0d fill writes ending two or more decoded blocks", fill_ends);
    if (expected.size() != 0) error($sformatf("%0d micro-ops never written", expected.size()));
    if (hit_blocks == 0 || decoded_blocks == 0 || waiting_hits == 0 || dropped_hits == 0 ||
        kills == 0 || resets == 0 || exceptions == 0 || stray_hits == 0 || full_writes == 0 ||
        crossings == 0 || fill_ends == 0) begin
      error({"random traffic missed a hit, decoded block, wait, dropped hit, kill, reset, ",
             "exception, hit after an exception, full write or fill write of several block ends"});
    end
    if (errors == 0) $display("PASS test_uopc_writer_seed%0d", seed);
    else $display("FAIL test_uopc_writer_seed%0d: %0d errors", seed, errors);
    $finish;
  end

endmodule
