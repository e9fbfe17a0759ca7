// Queue writer delivery order of hit and decoded blocks, for Verilator.
module clw_uopc_writer_order_formal
  import clw_pkg::*;
#(
    parameter  int unsigned MAX_UOPS    = 16,                // micro-ops in a block, at most
    localparam int unsigned DEC_BLOCKS  = 3,                 // decoded blocks in flight
    localparam int unsigned SEQ_WIDTH   = 8,
    localparam int unsigned COUNT_WIDTH = 5,
    localparam int unsigned LANES       = RENAME_LANES,
    localparam int unsigned LANE_WIDTH  = $clog2(LANES + 1)
) (
    input logic clk,
    input logic rst_n,

    // Free choices of the environment
    input logic                   env_take,
    input logic                   env_hit,
    input logic [COUNT_WIDTH-1:0] env_count,
    input logic [ LANE_WIDTH-1:0] env_dec_lanes,
    input logic                   env_queue_ready,
    input logic                   env_kill,
    input logic                   env_early
);

  typedef logic [SEQ_WIDTH-1:0] seq_t;
  typedef logic [COUNT_WIDTH-1:0] count_t;

  // Each micro-op carries its place in the stream in inst, and its block,
  // end and source in imm, so that a lost, repeated or mixed micro-op shows.
  // pc stays zero, so a hit block shares one window.
  function automatic clw_uop_t make_uop(seq_t seq, clw_ftq_idx_t idx, logic eob, logic decoded);
    clw_uop_t uop;
    uop = '0;
    uop.inst = 32'(seq);
    uop.ftq_idx = idx;
    uop.eob = eob;
    uop.imm = XLEN'({decoded, idx, eob});
    return uop;
  endfunction

  function automatic clw_uop_rec_t make_record(seq_t seq, clw_ftq_idx_t idx, logic eob,
                                               logic decoded);
    clw_uop_rec_t rec;
    rec = '0;
    rec.body.inst = 32'(seq);
    rec.ftq_idx = idx;
    rec.eob = eob;
    rec.body.imm = UOP_IMM_WIDTH'({decoded, idx, eob});
    rec.from_uopc = !decoded;
    return rec;
  endfunction

  function automatic clw_ftq_idx_t next_idx(clw_ftq_idx_t idx);
    return idx == clw_ftq_idx_t'(FTQ_ENTRIES - 1) ? '0 : idx + 1'b1;
  endfunction

  // MODEL STATE
  logic active_q;
  clw_ftq_idx_t take_idx_q;  // next block taken from the FTQ
  seq_t take_seq_q;  // first micro-op of that block
  seq_t write_seq_q;  // next micro-op the queue must receive
  logic last_decoded_q;  // the block taken last went to the decoders
  clw_ftq_idx_t last_idx_q;
  logic early_q;  // early redirect raised in the cycle before
  clw_ftq_idx_t early_idx_q;
  seq_t early_end_q;  // first micro-op after the redirecting block
  logic restart_q;  // the next block goes to the decoders
  logic skip_q;  // micro-ops from skip_from_q up to skip_to_q were dropped
  seq_t skip_from_q;
  seq_t skip_to_q;
  logic [5:0] stall_q;  // cycles without a write while micro-ops are due

  logic hit_q;
  clw_uopc_block_t hit_block_q;

  logic [DEC_BLOCKS-1:0] dec_valid_q;
  clw_ftq_idx_t [DEC_BLOCKS-1:0] dec_idx_q;
  seq_t [DEC_BLOCKS-1:0] dec_seq_q;
  count_t [DEC_BLOCKS-1:0] dec_count_q;
  count_t dec_sent_q;  // micro-ops of the oldest decoded block already sent

  logic [LANES-1:0] dec_lane_valid_q;
  clw_uop_t [LANES-1:0] dec_lane_uop_q;

  // DESIGN
  logic kill;
  clw_redirect_t redirect;
  logic wr_uopc_ready;
  logic [LANES-1:0] fill_valid;
  clw_uop_t [LANES-1:0] fill_uop;
  logic uopq_dec_ready;
  logic [LANES-1:0] write_valid;
  clw_uop_rec_t [LANES-1:0] write_uop;

  logic early;
  logic early_redirect;

  assign kill = active_q && env_kill;
  assign early_redirect = early_q && !kill;

  always_comb begin
    redirect = '0;
    redirect.valid = kill || early_redirect;
    redirect.src = kill ? REDIRECT_MISPREDICT : REDIRECT_EARLY;
    redirect.ftq_idx = early_idx_q;
  end

  clw_uopc_writer u_writer (
      .clk               (clk),
      .rst_n             (rst_n),
      .rec_ifu_kill      (kill),
      .rec_ifu_redirect  (redirect),
      .pd_rec_early_valid(early),
      .uopc_wr_valid     (hit_q),
      .uopc_wr_block     (hit_block_q),
      .uopc_wr_fetch_idx (take_idx_q),
      .wr_uopc_ready     (wr_uopc_ready),
      .wr_uopc_fill_valid(fill_valid),
      .wr_uopc_fill_uop  (fill_uop),
      .dec_uopq_valid    (dec_lane_valid_q),
      .dec_uopq_uop      (dec_lane_uop_q),
      .uopq_dec_ready    (uopq_dec_ready),
      .wr_uopq_valid     (write_valid),
      .wr_uopq_uop       (write_uop),
      .uopq_wr_ready     (env_queue_ready)
  );

  // ENVIRONMENT
  // The FTQ hands out one block a cycle outside a kill. A hit is taken only
  // with room in the staging buffer and reaches the writer in the next cycle.
  // A decoded block reaches the decoder lanes two cycles or more later, and
  // the lanes hold their micro-ops until the writer takes them. An early
  // redirect is raised for the youngest decoded block once none of its
  // micro-ops waits before decode, and arrives in the next cycle unless a
  // kill comes first. Blocks taken after it are dropped, and the FTQ then
  // restarts behind it with a decoded block.
  count_t count;
  logic take;
  logic take_hit;
  logic take_decoded;
  logic dec_load;
  logic [LANES-1:0] dec_next_valid;
  clw_uop_t [LANES-1:0] dec_next_uop;
  int dec_used;  // decoded blocks finished by this load
  count_t dec_sent_next;
  logic write_fire;
  seq_t write_count;

  assign count = env_count == '0 ? count_t'(1) :
      (32'(env_count) > MAX_UOPS ? count_t'(MAX_UOPS) : env_count);
  int youngest;

  always_comb begin
    youngest = -1;
    for (int block = 0; block < DEC_BLOCKS; block++) begin
      if (dec_valid_q[block]) youngest = block;
    end
  end

  assign early = active_q && env_early && !kill && !early_q && !skip_q && youngest >= 0;
  assign take = active_q && env_take && !kill && !early_redirect;
  assign take_hit = take && env_hit && !restart_q && wr_uopc_ready;
  assign take_decoded = take && (!env_hit || restart_q) && !dec_valid_q[DEC_BLOCKS-1] && !early;
  assign dec_load = !(|dec_lane_valid_q) || uopq_dec_ready;

  // Next decoder lanes, from the oldest decoded block on
  always_comb begin
    int block;
    count_t sent;
    dec_next_valid = '0;
    dec_next_uop = '0;
    block = 0;
    sent = dec_sent_q;
    for (int lane = 0; lane < LANES; lane++) begin
      if (32'(lane) < 32'(env_dec_lanes) && block < DEC_BLOCKS && dec_valid_q[block]) begin
        dec_next_valid[lane] = 1'b1;
        dec_next_uop[lane] = make_uop(dec_seq_q[block] + seq_t'(sent), dec_idx_q[block],
                                      sent + 1'b1 == dec_count_q[block], 1'b1);
        sent = sent + 1'b1;
        if (sent == dec_count_q[block]) begin
          block = block + 1;
          sent  = '0;
        end
      end
    end
    dec_used = block;
    dec_sent_next = sent;
  end

  assign write_fire = env_queue_ready && write_valid[0] && !kill;
  always_comb begin
    write_count = '0;
    for (int lane = 0; lane < LANES; lane++) write_count = write_count + seq_t'(write_valid[lane]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      take_idx_q <= '0;
      take_seq_q <= '0;
      write_seq_q <= '0;
      last_decoded_q <= 1'b0;
      last_idx_q <= '0;
      early_q <= 1'b0;
      early_idx_q <= '0;
      early_end_q <= '0;
      restart_q <= 1'b0;
      skip_q <= 1'b0;
      skip_from_q <= '0;
      skip_to_q <= '0;
      stall_q <= '0;
      hit_q <= 1'b0;
      hit_block_q <= '0;
      dec_valid_q <= '0;
      dec_idx_q <= '0;
      dec_seq_q <= '0;
      dec_count_q <= '0;
      dec_sent_q <= '0;
      dec_lane_valid_q <= '0;
      dec_lane_uop_q <= '0;
    end else begin
      active_q <= 1'b1;

      // FTQ
      if (take_hit || take_decoded) begin
        take_idx_q <= next_idx(take_idx_q);
        take_seq_q <= take_seq_q + seq_t'(count);
        last_decoded_q <= take_decoded;
        last_idx_q <= take_idx_q;
        restart_q <= 1'b0;
      end

      // Micro-op cache u1
      hit_q <= take_hit;
      if (take_hit) begin
        hit_block_q <= '0;
        hit_block_q.ftq_idx <= take_idx_q;
        hit_block_q.wait_valid <= last_decoded_q;
        hit_block_q.wait_idx <= last_idx_q;
        hit_block_q.count <= count;
        for (int entry = 0; entry < UOPC_BLOCK_UOPS; entry++) begin
          if (entry < 32'(count)) begin
            hit_block_q.uops[entry] <=
                make_uop(take_seq_q + seq_t'(entry), take_idx_q, entry + 1 == 32'(count), 1'b0);
          end
        end
      end

      // Decoders
      if (dec_load) begin
        dec_lane_valid_q <= dec_next_valid;
        dec_lane_uop_q <= dec_next_uop;
        dec_sent_q <= dec_sent_next;
      end
      begin
        logic [DEC_BLOCKS-1:0] valid;
        clw_ftq_idx_t [DEC_BLOCKS-1:0] idx;
        seq_t [DEC_BLOCKS-1:0] seq;
        count_t [DEC_BLOCKS-1:0] counts;
        int used;
        valid = dec_valid_q;
        idx = dec_idx_q;
        seq = dec_seq_q;
        counts = dec_count_q;
        used = dec_load ? dec_used : 0;
        for (int shift = 0; shift < DEC_BLOCKS; shift++) begin
          if (shift < used) begin
            for (int block = 0; block < DEC_BLOCKS - 1; block++) begin
              valid[block] = valid[block+1];
              idx[block] = idx[block+1];
              seq[block] = seq[block+1];
              counts[block] = counts[block+1];
            end
            valid[DEC_BLOCKS-1] = 1'b0;
          end
        end
        if (take_decoded) begin
          for (int block = DEC_BLOCKS - 1; block >= 0; block--) begin
            if (!valid[block] && (block == 0 || valid[block-1])) begin
              valid[block] = 1'b1;
              idx[block] = take_idx_q;
              seq[block] = take_seq_q;
              counts[block] = count;
            end
          end
        end
        dec_valid_q <= valid;
        dec_idx_q   <= idx;
        dec_seq_q   <= seq;
        dec_count_q <= counts;
      end

      // Early redirect
      early_q <= early;
      if (early) begin
        early_idx_q <= dec_idx_q[youngest];
        early_end_q <= dec_seq_q[youngest] + seq_t'(dec_count_q[youngest]);
      end
      if (early_redirect) begin
        take_idx_q <= next_idx(early_idx_q);
        last_decoded_q <= 1'b0;
        restart_q <= 1'b1;
        hit_q <= 1'b0;
        skip_q <= early_end_q != take_seq_q;
        skip_from_q <= early_end_q;
        skip_to_q <= take_seq_q;
      end

      // Queue
      if (write_fire) write_seq_q <= write_seq_next;
      if (write_fire && skip_q && skip_taken) skip_q <= 1'b0;
      stall_q <= (due && !write_fire && !kill && stall_q != '1) ? stall_q + 1'b1 : '0;

      // A kill drops every block in flight and starts a new path
      if (kill) begin
        hit_q <= 1'b0;
        last_decoded_q <= 1'b0;
        early_q <= 1'b0;
        restart_q <= 1'b0;
        skip_q <= 1'b0;
        dec_valid_q <= '0;
        dec_sent_q <= '0;
        dec_lane_valid_q <= '0;
        write_seq_q <= take_seq_q;
      end
    end
  end

  // PROPERTIES
  // Micro-ops are due when some block taken from the FTQ is not yet written.
  // Random lanes and queue readiness leave gaps, so the bound is generous.
  localparam int unsigned STALL_LIMIT = 48;

  logic due;

  assign due = ((skip_q && write_seq_q == skip_from_q) ? skip_to_q : write_seq_q) != take_seq_q;

  // The stream jumps over the micro-ops of blocks dropped by an early redirect
  seq_t [LANES-1:0] expected_seq;
  seq_t write_seq_next;
  logic skip_taken;

  always_comb begin
    seq_t seq;
    seq = write_seq_q;
    skip_taken = 1'b0;
    expected_seq = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (write_valid[lane]) begin
        if (skip_q && !skip_taken && seq == skip_from_q) begin
          seq = skip_to_q;
          skip_taken = 1'b1;
        end
        expected_seq[lane] = seq;
        seq = seq + 1'b1;
      end
    end
    write_seq_next = seq;
  end

  logic [LANES-1:0] lane_expected;
  logic [LANES-1:0] lane_mixed;
  logic [LANES-1:0] fill_expected;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_expected[lane] = !write_valid[lane] || write_uop[lane] == make_record(
          expected_seq[lane], write_uop[lane].ftq_idx, write_uop[lane].eob,
          write_uop[lane].body.imm[7]);
      lane_mixed[lane] = write_valid[lane] &&
          write_uop[lane].body.imm[7] != write_uop[0].body.imm[7];
      fill_expected[lane] = fill_valid[lane] == (write_valid[lane] && env_queue_ready
          && write_uop[0].body.imm[7]) && (!fill_valid[lane] || fill_uop[lane] == make_uop(
          expected_seq[lane], write_uop[lane].ftq_idx, write_uop[lane].eob, 1'b1));
    end
  end

  // SymbiYosys does not finish on the writer at its full micro-op width, so
  // these run in Verilator only.
  write_packed :
  assert property (@(posedge clk) disable iff (!active_q || kill)
      (write_valid & (write_valid + 1'b1)) == '0)
  else $error("queue write lanes are not packed from lane 0");

  write_order :
  assert property (@(posedge clk) disable iff (!active_q || kill) &lane_expected)
  else
    $error(
        "queue write lanes %b are not micro-ops %0d on, in FTQ order", write_valid, expected_seq[0]
    );

  write_one_source :
  assert property (@(posedge clk) disable iff (!active_q || kill) !(|lane_mixed))
  else $error("queue write mixes the cache and decoder paths");

  fill_decoded :
  assert property (@(posedge clk) disable iff (!active_q || kill) &fill_expected)
  else $error("fill lanes are not the decoded micro-ops written this cycle");

  write_progress :
  assert property (@(posedge clk) disable iff (!active_q) 32'(stall_q) < STALL_LIMIT)
  else $error("no queue write for %0d cycles while micro-op %0d is due", stall_q, write_seq_q);

endmodule

// Random environment for the Verilator run of the same properties.
module clw_uopc_writer_order_sim;

  localparam int unsigned CYCLES = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic env_take;
  logic env_hit;
  logic [4:0] env_count;
  logic [3:0] env_dec_lanes;
  logic env_queue_ready;
  logic env_kill;
  logic env_early;

  clw_uopc_writer_order_formal u_proof (
      .clk            (clk),
      .rst_n          (rst_n),
      .env_take       (env_take),
      .env_hit        (env_hit),
      .env_count      (env_count),
      .env_dec_lanes  (env_dec_lanes),
      .env_queue_ready(env_queue_ready),
      .env_kill       (env_kill),
      .env_early      (env_early)
  );

  always #5 clk = ~clk;

  // Inputs change on the falling edge
  always @(negedge clk) begin
    env_take        <= $urandom_range(0, 3) != 0;
    env_hit         <= 1'($urandom);
    env_count       <= 5'($urandom_range(1, 16));
    env_dec_lanes   <= 4'($urandom_range(0, 8));
    env_queue_ready <= $urandom_range(0, 3) != 0;
    env_kill        <= $urandom_range(0, 99) == 0;
    env_early       <= $urandom_range(0, 15) == 0;
  end

  // Events counted, so that a run that reaches none of them shows it
  int written = 0;
  int hit_blocks = 0;
  int waits = 0;
  int early_redirects = 0;
  int dropped = 0;

  always @(posedge clk) begin
    if (rst_n && u_proof.active_q && !env_kill) begin
      written <= written + (u_proof.write_fire ? int'(u_proof.write_count) : 0);
      hit_blocks <= hit_blocks + int'(u_proof.hit_q);
      waits <= waits + int'(u_proof.hit_q && u_proof.hit_block_q.wait_valid);
      early_redirects <= early_redirects + int'(u_proof.early_redirect);
      dropped <= dropped + int'(u_proof.early_redirect && u_proof.early_end_q != u_proof.take_seq_q);
    end
  end

  // Reset falls after time zero, so every asynchronous reset sees an edge
  initial begin
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (CYCLES) @(negedge clk);
    if (written == 0 || hit_blocks == 0 || waits == 0 || dropped == 0) begin
      $display(
          "FAIL clw_uopc_writer_order_sim: %0d micro-ops written, %0d hit blocks, %0d behind a decoded block, %0d early redirects, %0d dropping hits",
          written, hit_blocks, waits, early_redirects, dropped);
    end else begin
      $display(
          "PASS clw_uopc_writer_order_sim: %0d cycles, %0d micro-ops written, %0d hit blocks, %0d behind a decoded block, %0d early redirects, %0d dropping hits",
          CYCLES, written, hit_blocks, waits, early_redirects, dropped);
    end
    $finish;
  end

endmodule
