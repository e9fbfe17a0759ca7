// Random fetch, fill, eviction and flush traffic on clw_uopc against a model of its tags.
module tb_uopc;
  import clw_pkg::*;
  import tb_icache_pkg::mix;

  localparam int CYCLES = 100000;
  localparam int PHASE_CYCLES = 600;
  localparam int WATCHDOG_CYCLES = 300;
  localparam int ERROR_LIMIT = 1000;
  localparam int SETS = 64;
  localparam int WAYS = 8;
  localparam int LINE_UOPS = 8;
  localparam int BLOCK_UOPS = 16;
  localparam int FILL_LANES = 8;
  localparam int FILL_QUEUE_BLOCKS = 2;
  localparam int FLUSH_KINDS = 6;
  localparam int BUFFERS = 6;  // fill and prefetch buffers of the I-cache

  localparam logic [63:0] CODE_BASE = 64'h0000_0000_8000_0000;
  localparam logic [63:0] HIGH_BASE = 64'hffff_8000_0000_0000;  // in range, bit 47 set
  localparam logic [63:0] WILD_BASE = 64'h0001_0000_0000_0000;  // never looked up

  logic clk = 1'b0;
  logic rst_n;
  clw_priv_e csr_priv;
  clw_flush_t flush;
  logic rec_ifu_kill;
  clw_redirect_t rec_ifu_redirect;
  logic ftq_fetch_valid;
  clw_ftq_fetch_t ftq_fetch_block;
  logic fetch_ftq_ready;
  logic ftq_fetch_alloc;
  logic ftq_fetch_next_valid;
  clw_pc_t ftq_fetch_next_pc;
  logic uopc_icache_valid;
  clw_ftq_fetch_t uopc_icache_block;
  logic icache_uopc_ready;
  logic pd_uopc_valid;
  clw_ftq_idx_t pd_uopc_ftq_idx;
  logic pd_uopc_skip;
  logic pd_uopc_carry;
  logic icache_uopc_evict_valid;
  logic [5:0] icache_uopc_evict_set;
  logic [2:0] icache_uopc_evict_way;
  logic icache_uopc_write_valid;
  logic [2:0] icache_uopc_write_buffer;
  logic icache_uopc_link_valid;
  clw_ftq_idx_t icache_uopc_link_idx;
  logic icache_uopc_link_next;
  logic [5:0] icache_uopc_link_set;
  logic icache_uopc_link_pending;
  logic [2:0] icache_uopc_link_id;
  logic uopc_wr_valid;
  clw_uopc_block_t uopc_wr_block;
  clw_ftq_idx_t uopc_wr_fetch_idx;
  logic wr_uopc_ready;
  logic [FILL_LANES-1:0] wr_uopc_fill_valid;
  clw_uop_t [FILL_LANES-1:0] wr_uopc_fill_uop;
  logic perf_uopc_hit;
  logic perf_uopc_miss;

  always #5 clk = ~clk;

  clw_uopc u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .csr_priv                (csr_priv),
      .flush                   (flush),
      .rec_ifu_kill            (rec_ifu_kill),
      .rec_ifu_redirect        (rec_ifu_redirect),
      .ftq_fetch_valid         (ftq_fetch_valid),
      .ftq_fetch_block         (ftq_fetch_block),
      .fetch_ftq_ready         (fetch_ftq_ready),
      .ftq_fetch_alloc         (ftq_fetch_alloc),
      .ftq_fetch_next_valid    (ftq_fetch_next_valid),
      .ftq_fetch_next_pc       (ftq_fetch_next_pc),
      .uopc_icache_valid       (uopc_icache_valid),
      .uopc_icache_block       (uopc_icache_block),
      .icache_uopc_ready       (icache_uopc_ready),
      .pd_uopc_valid           (pd_uopc_valid),
      .pd_uopc_ftq_idx         (pd_uopc_ftq_idx),
      .pd_uopc_skip            (pd_uopc_skip),
      .pd_uopc_carry           (pd_uopc_carry),
      .icache_uopc_evict_valid (icache_uopc_evict_valid),
      .icache_uopc_evict_set   (icache_uopc_evict_set),
      .icache_uopc_evict_way   (icache_uopc_evict_way),
      .icache_uopc_write_valid (icache_uopc_write_valid),
      .icache_uopc_write_buffer(icache_uopc_write_buffer),
      .icache_uopc_link_valid  (icache_uopc_link_valid),
      .icache_uopc_link_idx    (icache_uopc_link_idx),
      .icache_uopc_link_next   (icache_uopc_link_next),
      .icache_uopc_link_set    (icache_uopc_link_set),
      .icache_uopc_link_pending(icache_uopc_link_pending),
      .icache_uopc_link_id     (icache_uopc_link_id),
      .uopc_wr_valid           (uopc_wr_valid),
      .uopc_wr_block           (uopc_wr_block),
      .uopc_wr_fetch_idx       (uopc_wr_fetch_idx),
      .wr_uopc_ready           (wr_uopc_ready),
      .wr_uopc_fill_valid      (wr_uopc_fill_valid),
      .wr_uopc_fill_uop        (wr_uopc_fill_uop),
      .perf_uopc_hit           (perf_uopc_hit),
      .perf_uopc_miss          (perf_uopc_miss)
  );

  // CODE MODEL
  // Length, kind and cracking are fixed per halfword, so the instruction
  // boundaries of a window follow from the halfword where decoding starts,
  // and whether a window ends across its last halfword depends on the path
  // into it. The content of an instruction changes with the global version
  // (fence.i, sfence.vma, satp) and with the versions of the I-cache lines
  // its halfwords sit in, which an eviction of the line bumps, so a micro-op
  // delivered from evicted bytes differs.
  int unsigned global_version;
  int unsigned line_version[logic [63:0]];

  function automatic int unsigned version_of(logic [63:0] address);
    logic [63:0] line;
    line = {address[63:6], 6'b0};
    return line_version.exists(line) ? line_version[line] : 0;
  endfunction

  function automatic bit window_straddles(logic [63:0] window);
    return mix(window ^ 64'h5a5a) % 2 == 0;
  endfunction

  typedef struct {
    int count;
    int start[16];
    int halfwords[16];
    clw_cti_kind_e kind[16];
    bit cracked[16];
  } layout_t;

  function automatic layout_t layout_of(logic [63:0] window, int first);
    layout_t layout;
    int position;
    logic [63:0] bits;
    layout.count = 0;
    position = first;
    while (position <= 15) begin
      int halfwords;
      int pick;
      bits = mix(window + 64'(position));
      if (position == 15) halfwords = window_straddles(window) ? 2 : 1;
      else halfwords = bits[0] ? 2 : 1;
      pick = int'(bits[15:8]) % 100;
      layout.start[layout.count] = position;
      layout.halfwords[layout.count] = halfwords;
      layout.kind[layout.count] = pick < 8 ? CTI_COND : pick < 11 ? CTI_JUMP : pick < 13 ? CTI_CALL :
          pick < 16 ? CTI_IND : pick < 18 ? CTI_RET : pick < 19 ? CTI_IND_CALL :
          pick < 20 ? CTI_RET_CALL : CTI_NONE;
      // Only AMOs crack, so a control transfer never does
      layout.cracked[layout.count] = layout.kind[layout.count] == CTI_NONE &&
          int'(bits[23:16]) % 10 == 0;
      layout.count++;
      position += halfwords;
    end
    return layout;
  endfunction

  function automatic int set_of(logic [63:0] address);
    return int'(address[11:6]);
  endfunction

  function automatic clw_uop_t make_uop(logic [63:0] window, int index, layout_t layout, int part);
    clw_uop_t uop;
    logic [63:0] pc;
    logic [63:0] last;
    logic [63:0] seed;
    logic [63:0] bits;
    pc = window + 64'(2 * layout.start[index]);
    last = window + 64'(2 * (layout.start[index] + layout.halfwords[index] - 1));
    seed = mix(
        pc ^ (64'(global_version) << 40) ^ (64'(version_of(
            pc
        )) << 20) ^ 64'(version_of(
            last)) ^ 64'(part)
    );
    bits = mix(seed);
    uop = '0;
    uop.pc = pc;
    uop.offset = clw_offset_t'(layout.start[index] + layout.halfwords[index] - 1);
    uop.inst_count = layout.cracked[index] && part == 1 ? 2'd0 : 2'd1;
    uop.inst = seed[31:0];
    uop.uop_class = clw_uop_class_e'(seed[35:32] % 13);
    uop.rd = clw_reg_t'(seed[42:36]);
    uop.rs1 = clw_reg_t'(seed[49:43]);
    uop.rs2 = clw_reg_t'(seed[56:50]);
    uop.rs3 = clw_reg_t'(seed[63:57]);
    uop.imm = bits;
    uop.cti_kind = part == 0 || !layout.cracked[index] ? layout.kind[index] : CTI_NONE;
    return uop;
  endfunction

  // Micro-ops of a block as the decoders deliver them, with the FTQ fields
  // set, into decoded
  clw_uop_t decoded[$];

  function automatic void decode_block(clw_ftq_fetch_t block, bit skip);
    logic [63:0] window;
    layout_t layout;
    int first;
    window = {block.start_pc[63:5], 5'b0};
    first  = int'(block.start_pc[4:1]) + (skip ? 1 : 0);
    layout = layout_of(window, first);
    decoded.delete();
    for (int index = 0; index < layout.count; index++) begin
      int end_halfword;
      end_halfword = layout.start[index] + layout.halfwords[index] - 1;
      if (block.taken && layout.start[index] > int'(block.end_offset)) break;
      for (int part = 0; part < (layout.cracked[index] ? 2 : 1); part++) begin
        clw_uop_t uop;
        uop = make_uop(window, index, layout, part);
        uop.ftq_idx = block.ftq_idx;
        decoded.push_back(uop);
      end
      if (block.taken && end_halfword >= int'(block.end_offset)) break;
    end
    if (decoded.size() != 0) begin
      decoded[$].eob = 1'b1;
      if (block.taken) begin
        decoded[$].pred_taken  = 1'b1;
        decoded[$].pred_target = block.target;
      end
    end
  endfunction

  // TAG MODEL
  // A link names the I-cache way of a block's bytes, or the buffer that
  // holds them until the I-cache writes the line.
  typedef struct packed {
    bit pending;
    int id;
  } link_t;

  // A transfer that a line records: every transfer of its slots other than
  // the last own micro-op, own or in the shared head, except at offset 16
  typedef struct {
    bit cont;  // in the head of the next block
    int index;  // block index of the micro-op
    int offset;
    clw_cti_kind_e kind;
  } record_t;

  typedef struct {
    bit valid;
    bit hidden;  // written while an older copy of the start was in place
    logic [63:0] key;
    clw_priv_e priv;
    int base;
    int count;
    bit cont;
    logic [63:0] cont_key;  // key of the block whose head fills the free slots
    bit last;
    int end_offset;  // of the last own micro-op
    clw_cti_kind_e kind;
    bit [15:0] starts;  // halfwords where a later start may enter
    record_t records[$];
    int rrpv;
    link_t main;
    bit next_valid;
    link_t next;  // the next window, for a spilling line
  } line_t;

  typedef struct {
    logic [63:0] key;
    clw_priv_e priv;
    clw_ftq_idx_t ftq_idx;
    int set;
    int count;
    int first;  // index of the micro-op in the first own line
    int end_offset;
    clw_cti_kind_e kind;
    bit taken;
    int offsets[BLOCK_UOPS];
    clw_cti_kind_e kinds[BLOCK_UOPS];
    int positions[BLOCK_UOPS];
    bit begins[BLOCK_UOPS];  // first micro-op of its instruction
    bit hidden;  // an older copy of the start was in place at the first line
    int next_line;
    int first_cycle;  // first cycle the block may write a line
    bit [WAYS-1:0] used;  // ways written by the block so far
    bit alone;  // the owner's last line may no longer be shared
    link_t main;
    bit next_valid;
    link_t next;
    bit dead;  // an eviction took the bytes of the block
  } fill_t;

  line_t lines[SETS][WAYS];

  // How a start's copy lost its last line while its first line stayed
  typedef enum {
    TAIL_BYPASSED,
    TAIL_SPILL_EVICTED
  } tail_loss_e;
  tail_loss_e tail_lost[logic [63:0]];
  bit bypass_bit[SETS];
  fill_t line_queue[$];

  // LINE WRITE STAGE
  // A line is decided on the set as the coming edge leaves it, and written
  // at the edge after, from this record. Its decision waits for the row of
  // the head's set, read in the cycle before from the queue entry that is
  // head then, or from the next entry when the head decides its last line.
  typedef struct {
    bit valid;  // a line write, otherwise a bypass when bypass is set
    bit bypass;
    bit live;  // no eviction of its bytes in the write cycle
    int set;
    int victim;
    line_t line;
    bit [WAYS-1:0] reveal;
    int removes;  // copies whose other lines the write clears
    logic [63:0] remove_key[2];
    clw_priv_e remove_priv[2];
    bit [WAYS-1:0] remove_keep[2];
    bit [WAYS-1:0] drop;  // own lines of later starts that the window copy takes over
  } pending_t;

  pending_t pending;  // decided in the cycle before, written at this edge
  bit row_loaded;
  int row_set;
  bit evict_cycle;  // an eviction in this cycle, of set evict_cycle_set
  int evict_cycle_set;

  // The head is decided only on the row of its set, and never in a cycle
  // whose eviction names its set or the set after it.
  function automatic bit row_ready(int set);
    return row_loaded && row_set == set &&
        !(evict_cycle && (evict_cycle_set == set || evict_cycle_set == (set + 1) % SETS));
  endfunction

  task automatic clear_set(int set);
    for (int way = 0; way < WAYS; way++) begin
      lines[set][way].valid  = 1'b0;
      lines[set][way].hidden = 1'b0;
      lines[set][way].cont   = 1'b0;
    end
  endtask

  function automatic bit spills(line_t line);
    return line.valid && line.last && line.end_offset == 16 && line.key[5];
  endfunction

  function automatic bit key_in_range(logic [63:0] key);
    return key[63:48] == {16{key[47]}};
  endfunction

  // Hit rule of the notes, with the ways read in hit_ways and the rule that
  // refused a copy in miss_reason. A taken end needs a recorded transfer of
  // the predicted offset and kind, a not-taken end the copy's last line at
  // the window end, and every micro-op of the block up to the end must be
  // held by a visible line of the start.
  typedef enum {
    MISS_NONE,
    MISS_END,
    MISS_KIND,
    MISS_JUMP
  } miss_reason_e;

  int hit_ways[$];
  int hit_count;
  bit hit_shared;
  bit hit_longer;  // the copy holds micro-ops past the end
  bit hit_late_record;  // the end is the third or later record of its line
  bit hit_no_last;  // the copy has lost its last line
  bit copy_seen;  // a visible line of the start is in the set
  miss_reason_e miss_reason;

  // LOOK-AHEAD MODEL
  // The matches of one block are read a cycle ahead and kept until it is
  // taken. The head block is read when the matches held are not its own,
  // and the block after it once they are.
  bit ahead_valid;
  clw_ftq_idx_t ahead_idx;
  logic [63:0] ahead_pc;
  clw_priv_e ahead_priv;

  function automatic bit ahead_holds(clw_ftq_fetch_t block);
    return ahead_valid && ahead_idx == block.ftq_idx && ahead_pc == block.start_pc;
  endfunction

  // The tag compare covers VA bits 47 to 12 and 5 to 1 within the set.
  function automatic logic [40:0] key_bits(logic [63:0] key);
    return {key[47:12], key[5:1]};
  endfunction

  function automatic bit usable(int set, int way, clw_priv_e priv);
    return lines[set][way].valid && !lines[set][way].hidden && lines[set][way].priv == priv;
  endfunction

  // Lines that the held look-ahead matched for one key
  function automatic bit [WAYS-1:0] ahead_key_ways(logic [63:0] key);
    bit [WAYS-1:0] ways;
    int set;
    ways = '0;
    if (!ahead_valid) return ways;
    set = set_of(ahead_pc);
    for (int way = 0; way < WAYS; way++) begin
      line_t line;
      line = lines[set][way];
      if (!line.valid || line.hidden || line.priv != ahead_priv) continue;
      if (key_bits(line.key) == key_bits(key)) ways[way] = 1'b1;
      if (line.cont && key_bits(line.cont_key) == key_bits(key)) ways[way] = 1'b1;
    end
    return ways;
  endfunction

  // Lines that a key without lines of its own takes from its window copy,
  // when an own line of that copy has an entry point at the key's halfword.
  // The window copy starts at halfword 0 when a line of that copy is in the
  // set, and at halfword 1 otherwise.
  function automatic bit [WAYS-1:0] ahead_block_ways(logic [63:0] key);
    bit [WAYS-1:0] ways;
    logic [63:0] window_key;
    int set;
    bit entry;
    ways = ahead_key_ways(key);
    if (ways != '0 || key[4:1] == 4'd0 || !ahead_valid) return ways;
    window_key = {key[63:5], 5'b0};
    if (ahead_key_ways(window_key) == '0) window_key = window_key + 64'd2;
    set = set_of(ahead_pc);
    entry = 1'b0;
    for (int way = 0; way < WAYS; way++) begin
      line_t line;
      line = lines[set][way];
      if (line.valid && !line.hidden && line.priv == ahead_priv && key_bits(
              line.key
          ) == key_bits(
              window_key
          ) && line.starts[key[4:1]])
        entry = 1'b1;
    end
    return entry ? ahead_key_ways(window_key) : '0;
  endfunction

  // Ways the data macros read: every line that the held look-ahead matched
  // for the key with and without the skip, before this cycle's eviction
  function automatic bit [WAYS-1:0] ahead_ways();
    return ahead_block_ways(ahead_pc) | ahead_block_ways(ahead_pc | 64'd2);
  endfunction

  // An eviction in the decision cycle that removes any line matched for the
  // block's key makes the lookup miss.
  bit ahead_lost;

  function automatic bit copy_hit(int set, logic [63:0] key, clw_priv_e priv, bit taken,
                                  int end_offset, clw_cti_kind_e kind);
    bit held[BLOCK_UOPS];
    int end_index;
    bit kind_seen;
    bit jump_seen;
    end_index = -1;
    kind_seen = 1'b0;
    jump_seen = 1'b0;
    copy_seen = 1'b0;
    hit_ways.delete();
    hit_count   = 0;
    hit_shared  = 1'b0;
    miss_reason = MISS_NONE;
    foreach (held[index]) held[index] = 1'b0;
    hit_late_record = 1'b0;
    for (int way = 0; way < WAYS; way++) begin
      line_t line;
      if (!usable(set, way, priv)) continue;
      line = lines[set][way];
      if (line.key == key) begin
        copy_seen = 1'b1;
        for (int index = line.base; index < line.base + line.count; index++) held[index] = 1'b1;
        if (!taken && line.last && line.end_offset >= 15) begin
          if (line.kind inside {CTI_JUMP, CTI_CALL}) jump_seen = 1'b1;
          else end_index = line.base + line.count - 1;
        end
        if (taken && line.end_offset == end_offset && line.kind != CTI_NONE) begin
          if (line.kind == kind) end_index = line.base + line.count - 1;
          else kind_seen = 1'b1;
        end
        foreach (line.records[index]) begin
          if (taken && !line.records[index].cont && line.records[index].offset == end_offset) begin
            if (line.records[index].kind == kind) begin
              end_index = line.records[index].index;
              if (index >= 2) hit_late_record = 1'b1;
            end else kind_seen = 1'b1;
          end
        end
      end
      if (line.cont && line.cont_key == key) begin
        copy_seen = 1'b1;
        for (int index = 0; index < LINE_UOPS - line.count; index++) held[index] = 1'b1;
        foreach (line.records[index]) begin
          if (taken && line.records[index].cont && line.records[index].offset == end_offset) begin
            if (line.records[index].kind == kind) begin
              end_index = line.records[index].index;
              if (index >= 2) hit_late_record = 1'b1;
            end else kind_seen = 1'b1;
          end
        end
      end
    end
    if (end_index < 0) begin
      if (copy_seen) miss_reason = jump_seen ? MISS_JUMP : kind_seen ? MISS_KIND : MISS_END;
      return 0;
    end
    for (int index = 0; index <= end_index; index++) begin
      if (!held[index]) begin
        if (copy_seen) miss_reason = MISS_END;
        return 0;
      end
    end
    hit_count   = end_index + 1;
    hit_longer  = end_index < BLOCK_UOPS - 1 && held[end_index+1];
    hit_no_last = 1'b1;
    for (int way = 0; way < WAYS; way++) begin
      if (!usable(set, way, priv)) continue;
      if (lines[set][way].key == key && lines[set][way].last) hit_no_last = 1'b0;
      if (lines[set][way].key == key && lines[set][way].base <= end_index) hit_ways.push_back(way);
      if (lines[set][way].cont && lines[set][way].cont_key == key) begin
        hit_ways.push_back(way);
        hit_shared = 1'b1;
      end
    end
    return 1;
  endfunction

  // Key of the window copy of a key, at halfword 0 when a visible line of
  // that copy is in the set, at halfword 1 otherwise
  function automatic logic [63:0] window_copy_key(int set, logic [63:0] key, clw_priv_e priv);
    logic [63:0] window_key;
    window_key = {key[63:5], 5'b0};
    for (int way = 0; way < WAYS; way++) begin
      if (!usable(set, way, priv)) continue;
      if (lines[set][way].key == window_key) return window_key;
      if (lines[set][way].cont && lines[set][way].cont_key == window_key) return window_key;
    end
    return window_key + 64'd2;
  endfunction

  // A key without lines of its own enters the window copy at the own line
  // with an entry point at the key's halfword, and delivers from there.
  bit hit_entered;
  bit hit_entered_second;  // the window copy entered starts at halfword 1
  bit entry_end_early;  // the window copy holds the end, but before the entry

  function automatic bit model_hit(int set, logic [63:0] key, clw_ftq_fetch_t block);
    logic [63:0] window_key;
    int position;
    int entry_index;
    hit_entered = 1'b0;
    hit_entered_second = 1'b0;
    entry_end_early = 1'b0;
    if (copy_hit(set, key, csr_priv, block.taken, int'(block.end_offset), block.taken_kind))
      return 1;
    position = int'(key[4:1]);
    if (copy_seen || position == 0) return 0;
    window_key  = window_copy_key(set, key, csr_priv);
    entry_index = -1;
    for (int way = 0; way < WAYS; way++) begin
      if (!usable(
              set, way, csr_priv
          ) || lines[set][way].key != window_key || !lines[set][way].starts[position])
        continue;
      entry_index = lines[set][way].base;
      for (int below = 0; below < position; below++)
      if (lines[set][way].starts[below]) entry_index++;
    end
    if (entry_index < 0) return 0;
    if (!copy_hit(set, window_key, csr_priv, block.taken, int'(block.end_offset), block.taken_kind))
      return 0;
    if (block.taken && int'(block.end_offset) < position) begin
      entry_end_early = 1'b1;
      hit_ways.delete();
      return 0;
    end
    hit_count   = hit_count - entry_index;
    hit_entered = 1'b1;
    hit_entered_second = window_key[4:1] == 4'd1;
    return 1;
  endfunction

  // +trace_set=N prints the model's view of set N at each of its lookups and
  // line writes, for comparing with the design's own state
  int trace_set = -1;

  task automatic trace(int set, string event_text);
    if (set != trace_set) return;
    $display("cycle %0d: set %0d %0s", cycle, set, event_text);
    if (event_text.substr(0, 2) == "eob") return;
    for (int way = 0; way < WAYS; way++) begin
      if (lines[set][way].valid)
        $display(
            "  way %0d key %h priv %0d base %0d count %0d cont %0d %h last %0d end %0d kind %0d rrpv %0d hidden %0d",
            way,
            lines[set][way].key,
            lines[set][way].priv,
            lines[set][way].base,
            lines[set][way].count,
            lines[set][way].cont,
            lines[set][way].cont_key,
            lines[set][way].last,
            lines[set][way].end_offset,
            lines[set][way].kind,
            lines[set][way].rrpv,
            lines[set][way].hidden
        );
    end
  endtask

  function automatic int own_lines(fill_t fill);
    return (fill.count - fill.first + LINE_UOPS - 1) / LINE_UOPS;
  endfunction

  // Line sharing conditions on the owner and on the block queued after it
  function automatic bit may_own(fill_t fill);
    return fill.first == 0 && !fill.key[5] && fill.end_offset >= 15 && !fill.taken &&
        fill.count % LINE_UOPS != 0;
  endfunction

  function automatic bit may_follow(fill_t owner, fill_t next);
    int free;
    free = LINE_UOPS - owner.count % LINE_UOPS;
    return !next.dead && next.main == owner.main && next.key[47:6] == owner.key[47:6] && next.key[5] &&
        int'(next.key[4:1]) == (owner.end_offset == 16 ? 1 : 0) && next.priv == owner.priv &&
        next.end_offset >= 15 && next.count > free;
  endfunction

  // Every other visible line of a start, and the head another line holds
  // for it
  task automatic remove_copy(int set, bit [WAYS-1:0] keep, logic [63:0] key, clw_priv_e priv);
    for (int way = 0; way < WAYS; way++) begin
      if (keep[way] || !lines[set][way].valid || lines[set][way].priv != priv) continue;
      if (lines[set][way].key == key && !lines[set][way].hidden) lines[set][way].valid = 1'b0;
      if (lines[set][way].cont && lines[set][way].cont_key == key) lines[set][way].cont = 1'b0;
    end
  endtask

  // A visible own line of a later start of the window, at one of the
  // window copy's entry points
  function automatic bit later_start(fill_t fill, bit [15:0] entries, int way);
    line_t line;
    line = lines[fill.set][way];
    return line.valid && !line.hidden && line.priv == fill.priv && line.key[47:5] == fill.key[47:5] &&
        line.key[4:1] > fill.key[4:1] && entries[line.key[4:1]];
  endfunction

  // One line of the queue head in this cycle. leaves is set when the head
  // leaves the queue at the edge, after its last line or a bypass.
  task automatic write_head_line(bit [WAYS-1:0] read_mask, output bit leaves);
    fill_t fill;
    bit [WAYS-1:0] blocked;
    bit window_copy;  // whole copy of the window from its first halfword
    bit [15:0] entries;
    bit is_last;
    bit shared;
    int victim;
    int line;
    int base;
    leaves = 1'b0;
    fill   = line_queue[0];
    if (fill.dead) begin
      trace(fill.set, $sformatf("evicted block %h leaves the queue", fill.key));
      dead_heads++;
      leaves = 1'b1;
      return;
    end
    if (!row_ready(fill.set)) return;
    line = fill.next_line;
    base = fill.first + LINE_UOPS * line;
    is_last = line == own_lines(fill) - 1;
    shared = 1'b0;

    // Owner's last line waits for the next queued block
    if (is_last && may_own(fill)) begin
      if (line_queue.size() > 1) shared = !fill.alone && may_follow(fill, line_queue[1]);
      else if (!fill.alone) return;
    end
    // A block that the start's copy already serves is not written
    if (line == 0 && fill.first == 0) begin
      if (copy_hit(fill.set, fill.key, fill.priv, fill.taken, fill.end_offset, fill.kind)) begin
        trace(fill.set, $sformatf("covered block %h leaves the queue", fill.key));
        covered_drops++;
        leaves = 1'b1;
        return;
      end
      line_queue[0].hidden = copy_seen;
      fill.hidden = copy_seen;
    end

    if (shared) line_queue[1].first = LINE_UOPS - fill.count % LINE_UOPS;

    // Entry points of a whole window copy, whose last line removes the own
    // lines of later starts at them. A copy at halfword 1 is the window copy
    // only when no line of the copy at halfword 0 is in the set.
    window_copy = !fill.taken && fill.end_offset >= 15 && (fill.key[4:1] == 0 ||
        (fill.key[4:1] == 1 && window_copy_key(fill.set, fill.key, fill.priv) == fill.key));
    entries = '0;
    if (window_copy) begin
      bit entering;
      entering = 1'b1;
      for (int index = 0; index < fill.count; index++) begin
        if (!fill.begins[index]) entering = 1'b0;
        if (entering && index >= fill.first) entries[fill.positions[index]] = 1'b1;
      end
    end

    // Victim
    // Every way is its own single-port macro, so a way number that the data
    // macros read in any set is passed over.
    blocked = read_mask | fill.used;
    victim  = -1;
    for (int way = 0; way < WAYS && victim < 0; way++)
      if (!blocked[way] && (!lines[fill.set][way].valid || lines[fill.set][way].hidden))
        victim = way;
    // Then a line of the copy that the block replaces, the one holding the
    // latest micro-ops first
    if (victim < 0 && fill.hidden) begin
      int top;
      top = -1;
      for (int way = 0; way < WAYS; way++) begin
        if (blocked[way] || !usable(
                fill.set, way, fill.priv
            ) || lines[fill.set][way].key != fill.key)
          continue;
        if (lines[fill.set][way].base > top) begin
          top = lines[fill.set][way].base;
          victim = way;
        end
      end
    end
    // Then a line of a later start that the window copy removes anyway
    for (int way = 0; way < WAYS && victim < 0; way++)
      if (!blocked[way] && later_start(fill, entries, way)) begin
        victim = way;
        later_victims++;
      end
    for (int way = 0; way < WAYS && victim < 0; way++)
      if (!blocked[way] && lines[fill.set][way].rrpv == 3) victim = way;
    // The last line of a hidden block rather takes a line that has not hit
    // since its write or the last ageing than leave its lines hidden
    if (victim < 0 && fill.hidden && fill.used != 0) begin
      for (int way = 0; way < WAYS && victim < 0; way++)
        if (!blocked[way] && lines[fill.set][way].rrpv != 0) begin
          victim = way;
          idle_victims++;
        end
    end

    if (victim < 0) begin
      trace(fill.set, $sformatf("bypass of line %0d of %h", line, fill.key));
      bypasses++;
      if (line != 0 && !fill.hidden) begin
        tail_bypasses++;
        tail_lost[fill.key] = TAIL_BYPASSED;
      end
      if (shared) line_queue[1].first = 0;
      pending.bypass = 1'b1;
      pending.set = fill.set;
      leaves = 1'b1;
      return;
    end

    // The last line of a block written while an older copy was in place
    // shows its lines and removes the older copy
    if (is_last && fill.hidden) begin
      for (int way = 0; way < WAYS; way++) begin
        if (!fill.used[way] && way != victim && usable(
                fill.set, way, fill.priv
            ) && lines[fill.set][way].key == fill.key)
          replaced_copies++;
      end
      pending.reveal = fill.used;
      pending.remove_key[pending.removes] = fill.key;
      pending.remove_priv[pending.removes] = fill.priv;
      pending.remove_keep[pending.removes] = fill.used | (WAYS'(1) << victim);
      pending.removes++;
    end
    // The last line of a whole window copy removes the own lines of later
    // starts in the window at which the copy can be entered
    if (is_last && window_copy) begin
      for (int way = 0; way < WAYS; way++) begin
        if (fill.used[way] || way == victim || !later_start(fill, entries, way)) continue;
        pending.drop[way] = 1'b1;
        window_drops++;
        if (fill.key[4:1] == 1) second_window_drops++;
      end
    end
    if (shared) begin
      pending.remove_key[pending.removes]  = line_queue[1].key;
      pending.remove_priv[pending.removes] = line_queue[1].priv;
      pending.remove_keep[pending.removes] = WAYS'(1) << victim;
      pending.removes++;
    end
    trace(fill.set, $sformatf(
          "before line %0d of %h into way %0d%0s", line, fill.key, victim, shared ? " shared" : ""
          ));
    if (lines[fill.set][victim].valid) replacements++;
    pending.valid = 1'b1;
    pending.live = 1'b1;
    pending.set = fill.set;
    pending.victim = victim;
    if (shared) shared_writes++;
    if (is_last) tail_lost.delete(fill.key);
    pending.line.valid = 1'b1;
    pending.line.hidden = !is_last && fill.hidden;
    pending.line.key = fill.key;
    pending.line.priv = fill.priv;
    pending.line.base = base;
    pending.line.count = is_last ? fill.count - base : LINE_UOPS;
    pending.line.cont = shared;
    pending.line.cont_key = shared ? line_queue[1].key : '0;
    pending.line.last = is_last;
    begin
      int own_count;
      own_count = is_last ? fill.count - base : LINE_UOPS;
      pending.line.end_offset = fill.offsets[base+own_count-1];
      pending.line.kind = fill.kinds[base+own_count-1];
      pending.line.starts = '0;
      for (int slot = 0; slot < own_count; slot++) begin
        if (!fill.begins[base+slot]) break;
        pending.line.starts[fill.positions[base+slot]] = 1'b1;
      end
      pending.line.records.delete();
      for (int slot = 0; slot < LINE_UOPS; slot++) begin
        record_t record;
        if (slot == own_count - 1) continue;
        if (slot < own_count) begin
          record = '{
              cont: 1'b0,
              index: base + slot,
              offset: fill.offsets[base+slot],
              kind: fill.kinds[base+slot]
          };
        end else if (shared) begin
          record = '{
              cont: 1'b1,
              index: slot - own_count,
              offset: line_queue[1].offsets[slot-own_count],
              kind: line_queue[1].kinds[slot-own_count]
          };
        end else begin
          continue;
        end
        if (record.kind != CTI_NONE && record.offset != 16) pending.line.records.push_back(record);
      end
    end
    pending.line.rrpv = 1;
    pending.line.main = fill.main;
    pending.line.next_valid = fill.next_valid;
    pending.line.next = fill.next;
    if (fill.main.pending) pending_line_writes++;
    line_queue[0].used[victim] = 1'b1;
    line_queue[0].next_line++;
    leaves = is_last;
  endtask

  // The line decided in the cycle before lands at this edge. A line whose
  // bytes an eviction of this cycle took is written invalid.
  task automatic apply_pending();
    if (pending.bypass) begin
      if (bypass_bit[pending.set]) begin
        for (int way = 0; way < WAYS; way++)
        if (lines[pending.set][way].rrpv < 3) lines[pending.set][way].rrpv++;
      end
      bypass_bit[pending.set] = !bypass_bit[pending.set];
    end
    if (pending.valid) begin
      for (int way = 0; way < WAYS; way++)
      if (pending.reveal[way]) lines[pending.set][way].hidden = 1'b0;
      for (int copy = 0; copy < pending.removes; copy++)
      remove_copy(pending.set, pending.remove_keep[copy], pending.remove_key[copy],
                  pending.remove_priv[copy]);
      for (int way = 0; way < WAYS; way++) if (pending.drop[way]) lines[pending.set][way].valid = 1'b0;
      if (!pending.live) written_dead++;
      lines[pending.set][pending.victim] = pending.line;
      lines[pending.set][pending.victim].valid = pending.live;
    end
    clear_pending();
  endtask

  task automatic clear_pending();
    pending.valid = 1'b0;
    pending.bypass = 1'b0;
    pending.live = 1'b0;
    pending.reveal = '0;
    pending.removes = 0;
    pending.drop = '0;
  endtask

  // BENCH STATE
  typedef struct {
    clw_ftq_fetch_t block;
    clw_uop_t uops[$];
    int report_cycle;
    bit skip_next;
    bit carry_next;
    int pass_cycle;
    bit exception;
    bit successor_hit;  // the block after it in fetch order was a hit
    bit skip;  // decoded from its second halfword
  } job_t;

  clw_ftq_fetch_t ftq[$];
  job_t jobs[$];  // missed blocks from I-cache to fill lanes, in FTQ order
  job_t lane_jobs[$];  // blocks that ended on the registered fill lanes
  job_t held_jobs[$];  // blocks that ended behind another in one writer cycle
  int reported;  // jobs whose predecode report was sent
  int lanes_sent;  // micro-ops of jobs[0] already on the fill lanes
  clw_ftq_idx_t next_idx;
  logic [63:0] walk_pc;
  bit walk_skip;  // the walk enters walk_pc behind an instruction across the window end
  logic [63:0] hot[$];
  int errors;
  int cycle;
  int seed;

  // I-CACHE MODEL
  // Lines are placed in a way only when a buffer is written, and every way
  // link the bench reports comes from this model.
  bit icache_valid[SETS][WAYS];
  logic [63:0] icache_line[SETS][WAYS];
  bit buffer_busy[BUFFERS];
  logic [63:0] buffer_line[BUFFERS];

  // Link records by FTQ entry, as the notes keep them for the fill permission
  bit ftq_ok[FTQ_ENTRIES];
  bit ftq_follow[FTQ_ENTRIES];  // the entry after it was taken straight after it
  int ftq_set[FTQ_ENTRIES];
  link_t ftq_main[FTQ_ENTRIES];
  bit ftq_next_valid[FTQ_ENTRIES];
  link_t ftq_next[FTQ_ENTRIES];

  // Next-window link of the block taken in the cycle before
  bit next_report;
  clw_ftq_idx_t next_report_idx;
  link_t next_report_link;
  int next_report_set;

  function automatic int way_of(logic [63:0] line);
    for (int way = 0; way < WAYS; way++)
    if (icache_valid[set_of(line)][way] && icache_line[set_of(line)][way] == line) return way;
    return -1;
  endfunction

  function automatic int buffer_of(logic [63:0] line);
    for (int buffer = 0; buffer < BUFFERS; buffer++)
    if (buffer_busy[buffer] && buffer_line[buffer] == line) return buffer;
    return -1;
  endfunction

  function automatic int free_buffers();
    int count;
    count = 0;
    for (int buffer = 0; buffer < BUFFERS; buffer++) if (!buffer_busy[buffer]) count++;
    return count;
  endfunction

  // Lines a block reads, its own line and the next one for an extra access
  function automatic int lines_missing(clw_ftq_fetch_t block);
    logic [63:0] line;
    int count;
    line  = {block.start_pc[63:6], 6'b0};
    count = way_of(line) < 0 && buffer_of(line) < 0 ? 1 : 0;
    if (block.end_offset == 5'd16 && block.start_pc[5] && way_of(
            line + 64
        ) < 0 && buffer_of(
            line + 64
        ) < 0)
      count++;
    return count;
  endfunction

  // The way of a line, or a buffer that is taken for it
  function automatic link_t link_line(logic [63:0] line);
    link_t link;
    int buffer;
    if (way_of(line) >= 0) return '{pending: 1'b0, id: way_of(line)};
    buffer = buffer_of(line);
    if (buffer < 0) begin
      for (int index = BUFFERS - 1; index >= 0; index--) if (!buffer_busy[index]) buffer = index;
      buffer_busy[buffer] = 1'b1;
      buffer_line[buffer] = line;
    end
    link = '{pending: 1'b1, id: buffer};
    return link;
  endfunction

  function automatic link_t resolve(link_t link, int buffer, int way);
    if (link.pending && link.id == buffer) return '{pending: 1'b0, id: way};
    return link;
  endfunction

  function automatic bit evicts(link_t link, int way);
    return !link.pending && link.id == way;
  endfunction

  // State of the previous block taken, for the skip rule
  bit prev_valid;
  bit prev_taken;
  bit prev_hit;
  bit prev_end16;
  bit prev_missed_report;  // previous block missed, not taken, and is waiting for its report
  bit prev_straddles;  // and predecode leaves a skip or carry after it
  bit prev_late;  // the previous block starts in halfword 13 to 15 of an upper window
  clw_ftq_idx_t prev_idx;
  bit after_early;
  bit pd_skip_seen;
  bit pd_carry_seen;
  bit pd_state_ready;

  // Expected hit block in u1
  bit expect_delivery;
  clw_uopc_block_t staged_block;

  // PHASE KNOBS
  int hot_sets;
  int hot_size;
  int taken_percent;
  int icache_ready_percent;
  int staging_ready_percent;
  int fill_percent;
  int evict_per_mille;
  int flush_per_mille;
  int kill_per_mille;
  int early_per_mille;
  int reset_per_mille;
  bit high_priv_switch;

  // STATISTICS
  int lookups;
  int hits;
  int misses;
  int fills;
  int evictions;
  int spill_clears;
  int flushes_mid_fill[FLUSH_KINDS];  // by kind, a block in the fill buffer or line queue
  int flushes_mid_delivery[FLUSH_KINDS];  // by kind, a hit block in u1
  int flushes_with_queue;
  int queue_drops;
  int held_fills;  // blocks queued after ending behind another in one cycle
  int held_drops;  // held blocks given up at the next end
  int late_record_hits;  // hits at the third or later record of a line
  int kept_queues;  // kills that leave blocks in the line queue
  int kill_fills;  // blocks queued in a kill cycle
  int unfollowed_spills;  // the next entry was taken again after a redirect
  int evictions_mid_fill;
  int evictions_mid_delivery;
  int evictions_of_delivery;  // the set of the hit block in u1
  int evictions_with_queue;
  int evicted_lookups;  // a lookup that would hit but for the eviction in its cycle
  int kills_mid_fill;
  int early_redirects;
  int carry_skips;
  int cache_skips;
  int replacements;
  int written_dead;  // lines whose bytes an eviction took in their write cycle
  int write_waits;  // hits that wait on a line write of one of their ways
  int kill_writes;  // line writes in a kill cycle
  int flush_writes;  // line writes in an invalidating flush
  int decided_on_buffer_writes;  // lines decided as the buffer they name is written
  int evicted_reports;  // next-line link reports in the cycle that evicts their way
  int evicted_decisions;  // decisions held by an eviction of the head's set
  int bypasses;
  int shared_writes;
  int shared_hits;
  int wild_lookups;
  int reported_hits;
  int report_misses;
  int late_misses;
  int refusals[4];  // misses on a whole copy, by the rule that refused it
  int resets;
  int lookups_after_reset;  // blocks presented in the first cycle after rst_n rises
  int kept_lines;  // lines an eviction of their set leaves in place
  int kept_spills;  // spilling lines an eviction of the next set leaves in place
  int dead_heads;  // queued blocks that leave after an eviction of their bytes
  int pending_line_writes;  // lines written while their bytes sit in a buffer
  int buffer_writes;
  int successor_links;  // spilling blocks linked through the next FTQ entry
  int extra_links;  // blocks linked to the next line by their own access
  int covered_drops;  // queued blocks that the start's copy already serves
  int replaced_copies;  // older copies removed by a last line
  int window_drops;  // lines of later starts removed by a window copy
  int later_victims;  // lines of later starts taken by a window copy
  int idle_victims;  // ways with rrpv 1 or 2 taken by the last line of a hidden block
  int second_window_drops;  // the same by a window copy at halfword 1
  int tail_bypasses;  // bypasses after the first line of a visible copy
  int longer_hits;  // hits on a copy that holds micro-ops past the end
  int entered_hits;  // hits that enter the window copy at a later start
  int second_entered_hits;  // the same into a window copy at halfword 1
  int early_entry_ends;  // misses whose window copy holds the end before the entry
  int prefix_hits[2];  // hits on a copy without its last line, by how it was lost
  int same_start_queued[2];  // a block queued behind one of its start, shorter then longer
  int empty_lookups;  // taken ends before the first instruction
  int plain_end_lookups;  // taken ends on an instruction that is no transfer
  int forced_end;  // 0 normal, 1 empty range, 2 end on a plain instruction

  task automatic error(string message);
    errors++;
    if (errors <= 20 || $test$plusargs("all_errors")) $display("cycle %0d: %s", cycle, message);
  endtask

  task automatic count_event(string name, int count);
    $display("uopc: %-44s %0d", name, count);
    if (count == 0) error($sformatf("random traffic never reached: %0s", name));
  endtask

  // PROGRAM WALK
  // The last instruction of the window before, decoded from its first
  // halfword, ends in this window
  function automatic bit entered_behind(logic [63:0] window);
    layout_t previous;
    previous = layout_of(window - 64'd32, 0);
    return previous.start[previous.count-1] + previous.halfwords[previous.count-1] == 17;
  endfunction

  function automatic logic [63:0] random_start();
    logic [63:0] window;
    layout_t layout;
    int pick;
    pick = $urandom_range(99);
    if (pick < 1) window = WILD_BASE + (64'($urandom_range(63)) << 5);
    else if (pick < 8) window = HIGH_BASE + (64'($urandom_range(255)) << 5);
    else if (hot.size() != 0 && pick < 90) return hot[$urandom_range(hot.size()-1)];
    else
      window = CODE_BASE + (64'($urandom_range(
          3
      )) << 12) + (64'(($urandom_range(
          hot_sets - 1
      ) * 7) % SETS) << 6) + (64'($urandom_range(
          1
      )) << 5);
    // A window that the window before runs into is decoded from halfword 1
    // on the sequential path. Half the branches into it land on instruction
    // starts of that decode, as real code would, and half on those of the
    // decode from halfword 0.
    layout = layout_of(window, 0);
    if (entered_behind(window)) begin
      int steer;
      steer = $urandom_range(3);
      if (steer == 0) return window;
      if (steer >= 2) layout = layout_of(window, 1);
    end
    return window + 64'(2 * layout.start[$urandom_range(layout.count-1)]);
  endfunction

  task automatic new_hot_list();
    hot.delete();
    repeat (hot_size) hot.push_back(random_start());
  endtask

  // Taken end of a block at key: 1 before the first instruction, 2 on an
  // instruction that is no transfer, 0 otherwise
  function automatic int end_case(logic [63:0] key, clw_ftq_fetch_t block);
    layout_t layout;
    if (!block.taken) return 0;
    layout = layout_of({key[63:5], 5'b0}, int'(key[4:1]));
    if (layout.count == 0 || int'(block.end_offset) < layout.start[0]) return 1;
    for (int index = 0; index < layout.count; index++) begin
      if (layout.start[index] + layout.halfwords[index] - 1 == int'(block.end_offset))
        return layout.kind[index] == CTI_NONE ? 2 : 0;
    end
    return 0;
  endfunction

  // The next FTQ block from walk_pc. A block may not run past a jump or call
  // that predecode would find, so it ends at the first one it covers.
  task automatic push_block();
    clw_ftq_fetch_t block;
    logic [63:0] window;
    layout_t layout;
    int ctis[$];
    bit last_jump;
    bit early_transfer;
    window = {walk_pc[63:5], 5'b0};
    layout = layout_of(window, int'(walk_pc[4:1]) + (walk_skip ? 1 : 0));
    for (int index = 0; index < layout.count; index++) begin
      if (layout.kind[index] == CTI_NONE) continue;
      ctis.push_back(index);
      if (layout.kind[index] inside {CTI_JUMP, CTI_CALL}) break;
    end
    block = '0;
    block.ftq_idx = next_idx;
    block.start_pc = walk_pc;
    next_idx = next_idx == FTQ_ENTRIES - 1 ? '0 : next_idx + 1'b1;
    // A jump or call that ends the window may be left not taken, which the
    // hit rule must then refuse
    last_jump = ctis.size() != 0 && layout.kind[ctis[$]] inside {CTI_JUMP, CTI_CALL};
    if (last_jump && ctis[$] == layout.count - 1 && $urandom_range(1) == 0) last_jump = 1'b0;
    // Now and then a taken end that predecode rejects: before the first
    // instruction, or on an instruction that is no transfer
    forced_end = $urandom_range(49) == 0 ? $urandom_range(2, 1) : 0;
    if (forced_end == 1 && layout.start[0] == 0) forced_end = 0;
    early_transfer = forced_end == 1 && $urandom_range(1) == 0;
    if (forced_end == 0 && layout.start[0] != 0 && $urandom_range(9) == 0) begin
      forced_end = 1;
      early_transfer = 1'b1;
    end
    if (forced_end == 2 && !last_jump) begin
      int plain[$];
      for (int index = 0; index < layout.count; index++)
      if (layout.kind[index] == CTI_NONE) plain.push_back(index);
      if (plain.size() == 0) begin
        forced_end = 0;
      end else begin
        int index;
        index = plain[$urandom_range(plain.size()-1)];
        block.end_offset = clw_offset_t'(layout.start[index] + layout.halfwords[index] - 1);
      end
    end else if (forced_end == 2) begin
      forced_end = 0;
    end
    if (forced_end == 1) block.end_offset = clw_offset_t'(layout.start[0] - 1);
    if (forced_end != 0) begin
      block.taken = 1'b1;
      block.taken_kind = CTI_COND;
      walk_pc = random_start();
      walk_skip = 1'b0;
      block.target = walk_pc;
    end else if (ctis.size() != 0 && ($urandom_range(99) < taken_percent || last_jump)) begin
      int index;
      index = ($urandom_range(3) == 0) ? ctis[$urandom_range(ctis.size()-1)] : ctis[$];
      block.taken = 1'b1;
      block.end_offset = clw_offset_t'(layout.start[index] + layout.halfwords[index] - 1);
      block.taken_kind = layout.kind[index];
      if ($urandom_range(19) == 0)
        block.taken_kind = block.taken_kind == CTI_COND ? CTI_RET : CTI_COND;
      walk_pc = random_start();
      walk_skip = 1'b0;
      block.target = walk_pc;
    end else begin
      block.end_offset = 5'd15;
      walk_pc = window + 64'd32;
      walk_skip = layout.start[layout.count-1] + layout.halfwords[layout.count-1] == 17;
    end
    // Some empty ranges end at a transfer that the window copy holds
    // before the block's first instruction, which an entry must refuse
    if (early_transfer) begin
      layout_t whole;
      int earlier[$];
      whole = layout_of(window, 0);
      for (int index = 0; index < whole.count; index++) begin
        if (whole.kind[index] != CTI_NONE &&
            whole.start[index] + whole.halfwords[index] - 1 < layout.start[0])
          earlier.push_back(index);
      end
      if (earlier.size() != 0) begin
        int index;
        index = earlier[$urandom_range(earlier.size()-1)];
        block.end_offset = clw_offset_t'(whole.start[index] + whole.halfwords[index] - 1);
        block.taken_kind = whole.kind[index];
      end
    end
    ftq.push_back(block);
  endtask

  task automatic restart_walk();
    ftq.delete();
    walk_pc   = random_start();
    walk_skip = 1'b0;
  endtask

  // Quiet phases keep sets known long enough to fill them past their ways
  task automatic new_phase();
    int pick;
    bit quiet;
    pick = $urandom_range(5);
    quiet = $urandom_range(2) == 0;
    hot_sets = quiet ? $urandom_range(2, 1) : pick == 0 ? 1 : pick == 1 ? 2 : pick == 2 ? 4 : 32;
    hot_size = quiet ? $urandom_range(40, 12) :
        pick < 2 ? $urandom_range(24, 10) : $urandom_range(60, 4);
    taken_percent = $urandom_range(90, 20);
    icache_ready_percent = $urandom_range(3) == 0 ? 30 : 90;
    staging_ready_percent = $urandom_range(3) == 0 ? 40 : 95;
    fill_percent = $urandom_range(100, 40);
    evict_per_mille = quiet || $urandom_range(2) == 0 ? 0 : $urandom_range(40, 2);
    flush_per_mille = quiet ? 0 : $urandom_range(1) == 0 ? 2 : $urandom_range(15);
    kill_per_mille = quiet ? 0 : $urandom_range(12);
    early_per_mille = $urandom_range(60);
    reset_per_mille = quiet ? 0 : $urandom_range(2) == 0 ? 1 : 0;
    high_priv_switch = $urandom_range(3) == 0;
    new_hot_list();
  endtask

  // EVENTS OF ONE CYCLE
  bit do_kill;
  bit do_flush;
  clw_flush_kind_e flush_kind;
  bit redirect_next;
  clw_redirect_src_e redirect_next_src;
  clw_ftq_idx_t redirect_next_idx;
  int ftq_hold;

  task automatic reset_bench();
    ftq.delete();
    jobs.delete();
    lane_jobs.delete();
    held_jobs.delete();
    line_queue.delete();
    clear_pending();
    row_loaded = 1'b0;
    reported   = 0;
    lanes_sent = 0;
    for (int set = 0; set < SETS; set++) begin
      clear_set(set);
      bypass_bit[set] = 1'b0;
    end
    prev_valid = 1'b0;
    after_early = 1'b0;
    pd_state_ready = 1'b0;
    expect_delivery = 1'b0;
    ahead_valid = 1'b0;
    prev_missed_report = 1'b0;
    redirect_next = 1'b0;
    next_report = 1'b0;
    foreach (ftq_ok[entry]) ftq_ok[entry] = 1'b0;
    foreach (ftq_follow[entry]) ftq_follow[entry] = 1'b0;
    foreach (buffer_busy[buffer]) buffer_busy[buffer] = 1'b0;
    ftq_hold = $urandom_range(2) == 0 ? 2 : 0;
    restart_walk();
  endtask

  task automatic drive_idle();
    flush = '0;
    rec_ifu_kill = 1'b0;
    rec_ifu_redirect = '0;
    ftq_fetch_valid = 1'b0;
    ftq_fetch_block = '0;
    ftq_fetch_alloc = 1'b0;
    ftq_fetch_next_valid = 1'b0;
    ftq_fetch_next_pc = '0;
    icache_uopc_ready = 1'b0;
    pd_uopc_valid = 1'b0;
    pd_uopc_ftq_idx = '0;
    pd_uopc_skip = 1'b0;
    pd_uopc_carry = 1'b0;
    icache_uopc_evict_valid = 1'b0;
    icache_uopc_evict_set = '0;
    icache_uopc_evict_way = '0;
    icache_uopc_write_valid = 1'b0;
    icache_uopc_write_buffer = '0;
    icache_uopc_link_valid = 1'b0;
    icache_uopc_link_idx = '0;
    icache_uopc_link_next = 1'b0;
    icache_uopc_link_set = '0;
    icache_uopc_link_pending = 1'b0;
    icache_uopc_link_id = '0;
    wr_uopc_ready = 1'b0;
    wr_uopc_fill_valid = '0;
    wr_uopc_fill_uop = '0;
  endtask

  int handed_jobs[$];
  bit mid_fill;

  // Hands the next decoder micro-ops to the fill lanes, only of jobs whose
  // predecode report was sent
  task automatic drive_fill_lanes();
    int lane;
    int job;
    handed_jobs.delete();
    mid_fill = lanes_sent != 0;
    wr_uopc_fill_valid = '0;
    wr_uopc_fill_uop = '0;
    if ($urandom_range(99) >= fill_percent) return;
    lane = 0;
    job  = 0;
    while (lane < FILL_LANES && job < jobs.size() && job < reported) begin
      int take;
      take = $urandom_range(FILL_LANES - lane, 1);
      if (take > jobs[job].uops.size() - lanes_sent) take = jobs[job].uops.size() - lanes_sent;
      for (int index = 0; index < take; index++) begin
        wr_uopc_fill_valid[lane] = 1'b1;
        wr_uopc_fill_uop[lane]   = jobs[job].uops[lanes_sent+index];
        lane++;
      end
      lanes_sent += take;
      if (lanes_sent == jobs[job].uops.size()) begin
        handed_jobs.push_back(job);
        lanes_sent = 0;
        job++;
      end else begin
        break;
      end
      if ($urandom_range(1) == 0) break;
    end
  endtask

  // A block whose eob reached the fill buffer is queued at the edge when the
  // queue holds fewer than two blocks or its head writes its last line now
  // A block that ends without being queued ends the wait of the last owner.
  task automatic fill_block(job_t job, bit head_done, bit first_in_cycle);
    fill_t fill;
    fill.key = job.uops[0].pc;
    fill.priv = csr_priv;
    fill.ftq_idx = job.block.ftq_idx;
    fill.set = set_of(fill.key);
    fill.count = job.uops.size();
    fill.first = 0;
    fill.end_offset = int'(job.uops[$].offset);
    fill.kind = job.uops[$].cti_kind;
    fill.taken = job.uops[$].pred_taken;
    foreach (job.uops[index]) begin
      if (index < BLOCK_UOPS) begin
        fill.offsets[index] = int'(job.uops[index].offset);
        fill.kinds[index] = job.uops[index].cti_kind;
        fill.positions[index] = int'(job.uops[index].pc[4:1]);
        fill.begins[index] = job.uops[index].inst_count != 2'd0;
      end
    end
    fill.hidden = 1'b0;
    fill.next_line = 0;
    fill.first_cycle = cycle + 1;
    fill.used = '0;
    fill.alone = job.successor_hit;
    fill.main = ftq_main[fill.ftq_idx];
    fill.next_valid = ftq_next_valid[fill.ftq_idx];
    fill.next = ftq_next[fill.ftq_idx];
    fill.dead = 1'b0;
    // A spilling block without a next-window access of its own is linked to
    // the fetch of the entry after it when it is not taken and that entry
    // was taken straight after it, and is not filled without a link.
    if (fill.end_offset == 16 && fill.key[5] && !fill.taken && !fill.next_valid) begin
      int successor;
      successor = (int'(fill.ftq_idx) + 1) % FTQ_ENTRIES;
      fill.next_valid = ftq_follow[fill.ftq_idx] && ftq_ok[successor] &&
          ftq_set[successor] == (fill.set + 1) % SETS;
      if (!ftq_follow[fill.ftq_idx] && ftq_ok[successor] && first_in_cycle) unfollowed_spills++;
      fill.next = ftq_main[successor];
      if (fill.next_valid && first_in_cycle) successor_links++;
    end
    if (fill.end_offset == 16 && fill.key[5] && ftq_next_valid[fill.ftq_idx] && first_in_cycle)
      extra_links++;
    if (first_in_cycle && !job.exception && fill.count <= BLOCK_UOPS && key_in_range(
            fill.key
        ) && ftq_ok[fill.ftq_idx] &&
            !(fill.end_offset == 16 && fill.key[5] && !fill.next_valid)) begin
      if (line_queue.size() < FILL_QUEUE_BLOCKS || head_done) begin
        fills++;
        if (rec_ifu_kill) kill_fills++;
        if (line_queue.size() != 0 && line_queue[$].key == fill.key &&
            line_queue[$].priv == fill.priv && line_queue[$].count != fill.count)
          same_start_queued[line_queue[$].count<fill.count?0 : 1]++;
        line_queue.push_back(fill);
        trace(fill.set, $sformatf("eob of %h queued behind %0d", fill.key, line_queue.size() - 1));
        return;
      end
      queue_drops++;
    end
    trace(fill.set, $sformatf("eob of %h not filled", fill.key));
    if (line_queue.size() != 0) line_queue[$].alone = 1'b1;
  endtask

  // EXPECTED OUTCOME OF THE BLOCK AT THE FTQ HEAD
  // After a hit that ran into the window the key and the I-cache record start
  // 2 bytes in. After a missed not-taken block the lookup uses no skip, and a
  // hit waits for predecode, whose straddle state turns it into a miss. After
  // a block that starts in the last three halfwords of an upper window the
  // block misses instead of waiting.
  typedef struct {
    bit lookup;
    bit skip;
    logic [63:0] key;
    bit hit;
    bit waits;
    bit after_miss;
    miss_reason_e reason;
    bit decode_skip;
    bit report_miss;  // a hit that the predecode report turned into a miss
    bit ahead_wait;  // the look-ahead does not hold the block's matches yet
    bit late_miss;  // not looked up, as the report of a late-starting block is not in
    bit write_wait;  // a hit on a way whose macro the line write of this cycle takes
  } outcome_t;

  function automatic outcome_t expected_outcome(clw_ftq_fetch_t block);
    outcome_t outcome;
    int set;
    bit after_miss;
    outcome.lookup = !after_early;
    entry_end_early = 1'b0;
    outcome.skip = prev_valid && !prev_taken && prev_hit && prev_end16;
    after_miss = prev_valid && !prev_taken && !prev_hit;
    outcome.key = block.start_pc + (outcome.skip ? 64'd2 : 64'd0);
    outcome.late_miss = after_miss && prev_late && !pd_state_ready;
    if (!key_in_range(outcome.key) || outcome.late_miss) outcome.lookup = 1'b0;
    set = set_of(outcome.key);
    outcome.hit = outcome.lookup && !ahead_lost && model_hit(set, outcome.key, block);
    outcome.reason = outcome.lookup ? miss_reason : MISS_NONE;
    outcome.waits = outcome.hit && after_miss && !pd_state_ready;
    outcome.after_miss = after_miss;
    outcome.report_miss = outcome.hit && after_miss && pd_state_ready &&
        (pd_skip_seen || pd_carry_seen);
    if (outcome.report_miss) outcome.hit = 1'b0;
    outcome.write_wait = outcome.hit && pending.valid &&
        ahead_block_ways(outcome.key) [pending.victim];
    outcome.decode_skip = outcome.skip || (after_miss && prev_straddles);
    outcome.ahead_wait = outcome.lookup && !ahead_holds(block) &&
        !(after_miss && pd_state_ready && (pd_skip_seen || pd_carry_seen));
    return outcome;
  endfunction

  // Predecode completes an instruction across the window end with the bytes
  // of the next block's fetch, so a straddling micro-op not yet handed to the
  // fill lanes takes the bytes of the next line as they are after an
  // eviction. A block whose next fetch came before the eviction is not
  // filled, as the eviction removes its link.
  task automatic refresh_straddles(logic [63:0] line);
    foreach (jobs[job]) begin
      for (int index = (job == 0 ? lanes_sent : 0); index < jobs[job].uops.size(); index++) begin
        clw_uop_t uop;
        uop = jobs[job].uops[index];
        if (uop.offset != 5'd16 || {uop.pc[63:5] + 59'd1, 5'b0} >> 6 != line >> 6) continue;
        decode_block(jobs[job].block, jobs[job].skip);
        jobs[job].uops[index] = decoded[index];
        jobs[job].uops[index].exc_valid = uop.exc_valid;
        jobs[job].uops[index].exc_cause = uop.exc_cause;
      end
    end
  endtask

  // EVICTION
  // Applied before the lookup of its cycle, which must not hit the lines it
  // removes. A hit can never need the bumped version, since its lines would go.
  task automatic apply_eviction(int set, int way);
    int previous;
    int next;
    previous = (set + SETS - 1) % SETS;
    evictions++;
    trace(set, $sformatf("eviction of way %0d", way));
    trace(previous, $sformatf("eviction of way %0d of the next set", way));
    if (icache_valid[set][way]) begin
      line_version[icache_line[set][way]]++;
      refresh_straddles(icache_line[set][way]);
    end
    icache_valid[set][way] = 1'b0;
    for (int other = 0; other < WAYS; other++) begin
      if (!lines[set][other].valid) continue;
      if (evicts(lines[set][other].main, way)) lines[set][other].valid = 1'b0;
      else kept_lines++;
    end
    for (int other = 0; other < WAYS; other++) begin
      if (!spills(lines[previous][other])) continue;
      if (lines[previous][other].next_valid && evicts(lines[previous][other].next, way)) begin
        lines[previous][other].valid = 1'b0;
        if (lines[previous][other].base != 0)
          tail_lost[lines[previous][other].key] = TAIL_SPILL_EVICTED;
        spill_clears++;
      end else begin
        kept_spills++;
      end
    end
    if (pending.valid && ((pending.set == set && evicts(
            pending.line.main, way
        )) || (previous == pending.set && spills(
            pending.line
        ) && pending.line.next_valid && evicts(
            pending.line.next, way
        ))))
      pending.live = 1'b0;
    foreach (line_queue[index]) begin
      next = (line_queue[index].set + 1) % SETS;
      if ((line_queue[index].set == set && evicts(
              line_queue[index].main, way
          )) || (next == set && line_queue[index].next_valid && evicts(
              line_queue[index].next, way
          )))
        line_queue[index].dead = 1'b1;
    end
    for (int entry = 0; entry < FTQ_ENTRIES; entry++) begin
      next = (ftq_set[entry] + 1) % SETS;
      if ((ftq_set[entry] == set && evicts(
              ftq_main[entry], way
          )) || (next == set && ftq_next_valid[entry] && evicts(
              ftq_next[entry], way
          )))
        ftq_ok[entry] = 1'b0;
    end
  endtask

  // The I-cache writes a buffer's line into a way at the clock edge, and
  // every link to the buffer moves to the way.
  task automatic resolve_buffer(int buffer, int way);
    for (int set = 0; set < SETS; set++) begin
      for (int other = 0; other < WAYS; other++) begin
        lines[set][other].main = resolve(lines[set][other].main, buffer, way);
        lines[set][other].next = resolve(lines[set][other].next, buffer, way);
      end
    end
    foreach (line_queue[index]) begin
      line_queue[index].main = resolve(line_queue[index].main, buffer, way);
      line_queue[index].next = resolve(line_queue[index].next, buffer, way);
    end
    if (pending.valid) begin
      if (pending.line.main.pending && pending.line.main.id == buffer) decided_on_buffer_writes++;
      pending.line.main = resolve(pending.line.main, buffer, way);
      pending.line.next = resolve(pending.line.next, buffer, way);
    end
    for (int entry = 0; entry < FTQ_ENTRIES; entry++) begin
      ftq_main[entry] = resolve(ftq_main[entry], buffer, way);
      ftq_next[entry] = resolve(ftq_next[entry], buffer, way);
    end
  endtask

  task automatic compare_block(clw_uopc_block_t actual, clw_uopc_block_t expected);
    bit differs;
    differs = actual.ftq_idx !== expected.ftq_idx || actual.count !== expected.count ||
        actual.wait_valid !== expected.wait_valid ||
        (expected.wait_valid && actual.wait_idx !== expected.wait_idx) ||
        actual.uops !== expected.uops;
    if (!differs) return;
    error($sformatf(
          "hit block %0d delivered as block %0d with %0d micro-ops, wait %0b %0d; expected %0d, wait %0b %0d",
          expected.ftq_idx,
          actual.ftq_idx,
          actual.count,
          actual.wait_valid,
          actual.wait_idx,
          expected.count,
          expected.wait_valid,
          expected.wait_idx
          ));
    for (int index = 0; index < BLOCK_UOPS; index++) begin
      if (actual.uops[index] !== expected.uops[index])
        error($sformatf(
              "  micro-op %0d pc %h inst %h offset %0d eob %0b, expected pc %h inst %h offset %0d eob %0b",
              index,
              actual.uops[index].pc,
              actual.uops[index].inst,
              actual.uops[index].offset,
              actual.uops[index].eob,
              expected.uops[index].pc,
              expected.uops[index].inst,
              expected.uops[index].offset,
              expected.uops[index].eob
              ));
    end
  endtask

  // A missed block goes to the decoders. Predecode reports the straddle state
  // it leaves, and a not-taken block that ends across the window leaves either
  // a carried half or, when it had the next halfword, a skip.
  task automatic start_job(clw_ftq_fetch_t block, bit skip);
    job_t job;
    job.block = block;
    decode_block(block, skip);
    job.uops = decoded;
    job.report_cycle = cycle + $urandom_range(6, 1);
    job.pass_cycle = cycle;
    job.exception = $urandom_range(29) == 0;
    job.carry_next = 1'b0;
    job.skip_next = 1'b0;
    job.successor_hit = 1'b0;
    job.skip = skip;
    if (!block.taken && job.uops.size() != 0 && job.uops[$].offset == 5'd16) begin
      if ($urandom_range(1) == 0) job.carry_next = 1'b1;
      else job.skip_next = 1'b1;
    end
    if (job.exception && job.uops.size() != 0) begin
      job.uops[$].exc_valid = 1'b1;
      job.uops[$].exc_cause = EXC_INST_PAGE_FAULT;
    end
    // A block with no instruction reaches no decoder
    if (job.uops.size() == 0) begin
      if (!block.taken || int'(block.end_offset) >= int'(block.start_pc[4:1]) + (skip ? 1 : 0))
        error($sformatf("block %0d at %h has no instruction", block.ftq_idx, block.start_pc));
      return;
    end
    jobs.push_back(job);
  endtask

  // CHECK AND STEP
  // Inputs change on the falling edge. Outputs are compared with the model
  // just before the rising edge, then both advance together.
  initial begin
    int head_wait;
    bit ftq_full;
    bit invalidating;
    bit head_done;
    int hit_set;
    bit [WAYS-1:0] hit_mask;
    bit evict_now;
    int evict_set;
    int evict_way;
    bit write_now;
    int write_buffer;
    bit report_next_now;
    bit take_now;
    clw_ftq_idx_t take_idx;
    bit take_link_now;
    bit take_follows;  // the block taken before it is the entry before it
    link_t take_link;
    int take_set;
    bit hit_in_u1;
    bit redirect_now;
    bit hit_taken;
    bit successor_hit_now;
    bit first_after_reset;
    bit lookup_could_hit;
    clw_ftq_idx_t successor_hit_idx;
    clw_uopc_block_t next_staged;
    bit [WAYS-1:0] read_mask;
    bit [WAYS-1:0] lost_ways;
    int target_set;
    int target_way;
    bit ahead_ready_now;
    clw_ftq_fetch_t next_block;

    errors = 0;
    cycle  = 0;
    foreach (refusals[index]) refusals[index] = 0;
    void'($value$plusargs("trace_set=%d", trace_set));
    seed = 0;
    void'($value$plusargs("seed=%d", seed));
    global_version = 0;
    foreach (icache_valid[set, way]) icache_valid[set][way] = 1'b0;
    next_idx = '0;
    csr_priv = PRIV_M;
    {lookups, hits, misses, fills, evictions, spill_clears} = '0;
    {flushes_with_queue, evictions_mid_fill, evictions_with_queue, queue_drops} = '0;
    {held_fills, held_drops, late_record_hits} = '0;
    {evictions_mid_delivery, evictions_of_delivery, kills_mid_fill, early_redirects} = '0;
    {carry_skips, cache_skips, evicted_lookups, report_misses, late_misses} = '0;
    foreach (flushes_mid_fill[kind]) begin
      flushes_mid_fill[kind] = 0;
      flushes_mid_delivery[kind] = 0;
    end
    {replacements, wild_lookups, resets, lookups_after_reset, kept_queues, reported_hits} = '0;
    {kill_fills, unfollowed_spills} = '0;
    {written_dead, write_waits, kill_writes, flush_writes} = '0;
    {decided_on_buffer_writes, evicted_reports, evicted_decisions} = '0;
    {bypasses, shared_writes, shared_hits} = '0;
    {kept_lines, kept_spills, dead_heads, pending_line_writes, buffer_writes} = '0;
    {successor_links, extra_links, covered_drops, replaced_copies, tail_bypasses} = '0;
    {window_drops, later_victims, idle_victims} = '0;
    second_window_drops = 0;
    {longer_hits, empty_lookups, plain_end_lookups} = '0;
    prefix_hits = '{0, 0};
    same_start_queued = '{0, 0};
    rst_n = 1'b0;
    drive_idle();
    new_phase();
    reset_bench();
    head_wait = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      outcome_t outcome;
      bit taken;
      clw_ftq_fetch_t head;
      int report_job;

      @(negedge clk);
      if (cycle % PHASE_CYCLES == 0) new_phase();
      drive_idle();

      // RESET IN MID-TRAFFIC
      first_after_reset = 1'b0;
      if ($urandom_range(999) < reset_per_mille) begin
        first_after_reset = 1'b1;
        rst_n = 1'b0;
        resets++;
        reset_bench();
        repeat ($urandom_range(3, 1)) @(negedge clk);
        rst_n = 1'b1;
      end

      // BACK-END EVENTS
      // A flush or mispredict kills in its cycle and redirects in the next.
      hit_in_u1 = expect_delivery;
      redirect_now = redirect_next;
      do_kill = !redirect_now && $urandom_range(999) < kill_per_mille + flush_per_mille;
      do_flush = do_kill && $urandom_range(kill_per_mille + flush_per_mille) < flush_per_mille;
      flush_kind = clw_flush_kind_e'($urandom_range(FLUSH_KINDS - 1));
      invalidating = do_flush && flush_kind inside {FLUSH_FENCE_I, FLUSH_SFENCE_VMA, FLUSH_SATP};
      if (redirect_now) begin
        rec_ifu_redirect.valid = 1'b1;
        rec_ifu_redirect.src = redirect_next_src;
        rec_ifu_redirect.ftq_idx = redirect_next_idx;
        rec_ifu_redirect.pc = walk_pc;
        redirect_next = 1'b0;
      end
      if (do_kill) begin
        rec_ifu_kill = 1'b1;
        if (do_flush) begin
          flush.valid = 1'b1;
          flush.kind  = flush_kind;
          if (flush_kind == FLUSH_PRIV)
            csr_priv = high_priv_switch ? PRIV_S : (csr_priv == PRIV_M ? PRIV_U : PRIV_M);
        end
      end

      // EVICTION AND BUFFER WRITE
      // The cycle after a block that reads the next line carries that link,
      // with no eviction or new block, as the I-cache reports it from f1.
      report_next_now = next_report;
      next_report = 1'b0;
      write_now = 1'b0;
      evict_now = 1'b0;
      evict_way = 0;
      // One pick in four takes the set after a hot start, where its
      // spilling lines lose their next window
      evict_set = set_of(hot.size() != 0 ? hot[$urandom_range(hot.size()-1)] : CODE_BASE);
      case ($urandom_range(
          3
      ))
        0: evict_set = $urandom_range(SETS - 1);
        1: evict_set = (evict_set + 1) % SETS;
        default: ;
      endcase
      if (report_next_now && !do_kill && !redirect_now) begin
        icache_uopc_link_valid = 1'b1;
        icache_uopc_link_idx = next_report_idx;
        icache_uopc_link_next = 1'b1;
        icache_uopc_link_set = 6'(next_report_set);
        icache_uopc_link_pending = next_report_link.pending;
        icache_uopc_link_id = 3'(next_report_link.id);
        // One report in four meets the eviction of the way it names, as an
        // f1 hit on the line that the I-cache replaces in that cycle, and
        // the block loses its fill permission.
        if ($urandom_range(
                3
            ) == 0 && !next_report_link.pending &&
                icache_valid[next_report_set][next_report_link.id]) begin
          evict_set = next_report_set;
          evict_way = next_report_link.id;
          evict_now = 1'b1;
          evicted_reports++;
        end
      end else if (!report_next_now && $urandom_range(999) < evict_per_mille) begin
        int occupied[$];
        int spilling[$];
        // One eviction in eight takes the next window of a two-line copy
        // that spills, and the copy's start turns hot, so its first line is
        // looked up without the lost tail.
        if ($urandom_range(7) == 0) begin
          for (int set = 0; set < SETS; set++) begin
            for (int way = 0; way < WAYS; way++) begin
              if (spills(
                      lines[set][way]
                  ) && !lines[set][way].hidden && lines[set][way].base != 0 &&
                      lines[set][way].next_valid && !lines[set][way].next.pending &&
                      icache_valid[(set+1)%SETS][lines[set][way].next.id])
                spilling.push_back(set * WAYS + way);
            end
          end
        end
        // One eviction in four takes the way that the queued head block or
        // the copy of the FTQ head block is linked to, so that queued blocks
        // and lookups meet evictions of their own bytes.
        target_way = -1;
        target_set = 0;
        if ($urandom_range(3) == 0) begin
          if (line_queue.size() != 0 && $urandom_range(1) == 0) begin
            if (!line_queue[0].main.pending) begin
              target_set = line_queue[0].set;
              target_way = line_queue[0].main.id;
            end
          end else if (ftq.size() != 0) begin
            logic [40:0] head_key;
            head_key   = key_bits(ftq[0].start_pc);
            target_set = set_of(ftq[0].start_pc);
            for (int way = 0; way < WAYS; way++) begin
              line_t line;
              line = lines[target_set][way];
              if (usable(
                      target_set, way, csr_priv
                  ) && !line.main.pending && key_bits(
                      line.key
                  ) == head_key)
                target_way = line.main.id;
            end
          end
          if (target_way >= 0 && !icache_valid[target_set][target_way]) target_way = -1;
        end
        if (target_way >= 0) begin
          evict_set = target_set;
          evict_way = target_way;
          evict_now = 1'b1;
        end else if (spilling.size() != 0) begin
          int pick;
          pick = spilling[$urandom_range(spilling.size()-1)];
          evict_set = (pick / WAYS + 1) % SETS;
          evict_way = lines[pick/WAYS][pick%WAYS].next.id;
          evict_now = 1'b1;
          if (hot.size() != 0) hot[$urandom_range(hot.size()-1)] = lines[pick/WAYS][pick%WAYS].key;
        end else begin
          for (int way = 0; way < WAYS; way++)
          if (icache_valid[evict_set][way]) occupied.push_back(way);
          if (occupied.size() != 0) begin
            evict_now = 1'b1;
            evict_way = occupied[$urandom_range(occupied.size()-1)];
          end
        end
      end else if (!report_next_now && free_buffers() < BUFFERS && $urandom_range(3) == 0) begin
        do write_buffer = $urandom_range(BUFFERS - 1); while (!buffer_busy[write_buffer]);
        write_now = 1'b1;
        evict_set = set_of(buffer_line[write_buffer]);
        evict_way = -1;
        for (int way = WAYS - 1; way >= 0; way--)
        if (!icache_valid[evict_set][way]) evict_way = way;
        if (evict_way < 0) evict_way = $urandom_range(WAYS - 1);
        evict_now = icache_valid[evict_set][evict_way];
      end
      if (evict_now || write_now) begin
        icache_uopc_evict_valid  = evict_now;
        icache_uopc_evict_set    = 6'(evict_set);
        icache_uopc_evict_way    = 3'(evict_way);
        icache_uopc_write_valid  = write_now;
        icache_uopc_write_buffer = 3'(write_buffer);
      end

      // PREDECODE REPORT
      report_job = -1;
      if (!do_kill && !redirect_now && reported < jobs.size() && jobs[reported].report_cycle <= cycle) begin
        report_job = reported;
        pd_uopc_valid = 1'b1;
        pd_uopc_ftq_idx = jobs[reported].block.ftq_idx;
        pd_uopc_skip = jobs[reported].skip_next;
        pd_uopc_carry = jobs[reported].carry_next;
      end

      // FETCH TARGET QUEUE AND READY INPUTS
      while (ftq.size() < 3) push_block();
      // The oldest block in the decoders holds its FTQ entry and every younger
      // one, so the FTQ stops 40 entries past it
      ftq_full = jobs.size() != 0 &&
          (int'(next_idx) - int'(jobs[0].block.ftq_idx) + FTQ_ENTRIES) % FTQ_ENTRIES >= 40;
      if (ftq_hold > 0) ftq_hold--;
      else if (!do_kill && !ftq_full) begin
        ftq_fetch_valid = 1'b1;
        ftq_fetch_block = ftq[0];
      end
      head = ftq[0];
      next_block = ftq[1];
      if (next_block.ftq_idx != (head.ftq_idx == FTQ_ENTRIES - 1 ? '0 : head.ftq_idx + 1'b1))
        error("bench FTQ entries out of order");
      ftq_fetch_block = head;
      ftq_fetch_alloc = 1'b1;
      ftq_fetch_next_valid = 1'b1;
      ftq_fetch_next_pc = next_block.start_pc;
      read_mask = ahead_ways();
      ahead_lost = 1'b0;
      ahead_ready_now = ahead_holds(head);
      if (first_after_reset && ftq_fetch_valid) lookups_after_reset++;
      // No miss is taken in an eviction or buffer write cycle, where the notes
      // leave open whether the block counts as passed before the eviction, or
      // while its lines find no free buffer
      icache_uopc_ready = !evict_now && !write_now && !report_next_now &&
          lines_missing(ftq[0]) <= free_buffers() && $urandom_range(99) < icache_ready_percent;
      wr_uopc_ready = $urandom_range(99) < staging_ready_percent;
      if (!do_kill && !redirect_now) drive_fill_lanes();
      else begin
        handed_jobs.delete();
        mid_fill = lanes_sent != 0;
      end
      #1;

      // STATE SEEN BY THE LOOKUP
      if (evict_now) begin
        if (mid_fill || line_queue.size() != 0) evictions_mid_fill++;
        outcome = expected_outcome(ftq[0]);
        lookup_could_hit = ftq_fetch_valid && (outcome.hit || outcome.waits);
        if (hit_in_u1) evictions_mid_delivery++;
        if (hit_in_u1 && evict_set == set_of(staged_block.uops[0].pc)) evictions_of_delivery++;
        if (line_queue.size() != 0) evictions_with_queue++;
        lost_ways = ahead_block_ways(outcome.key);
        apply_eviction(evict_set, evict_way);
        ahead_lost = (lost_ways & ~ahead_block_ways(outcome.key)) != '0;
        outcome = expected_outcome(ftq[0]);
        if (lookup_could_hit && !outcome.hit && !outcome.waits) evicted_lookups++;
      end
      if (report_job >= 0 && prev_missed_report && prev_idx == jobs[report_job].block.ftq_idx) begin
        pd_state_ready = 1'b1;
        pd_skip_seen   = jobs[report_job].skip_next;
        pd_carry_seen  = jobs[report_job].carry_next;
      end

      // HIT BLOCK IN U1
      if (uopc_wr_valid && !hit_in_u1) error("uopc_wr_valid without a hit in the cycle before");
      if (hit_in_u1 && !do_kill && !redirect_now) begin
        if (!uopc_wr_valid)
          error($sformatf("hit block %0d not delivered in u1", staged_block.ftq_idx));
        else compare_block(uopc_wr_block, staged_block);
      end
      if (hit_in_u1 && invalidating) flushes_mid_delivery[flush_kind]++;

      // TAKE
      taken = fetch_ftq_ready;
      hit_taken = 1'b0;
      hit_set = -1;
      hit_mask = '0;
      successor_hit_now = 1'b0;
      if (taken && !ftq_fetch_valid) error("fetch_ftq_ready without a block");
      if (taken && (do_kill || redirect_now)) error("block taken in a kill or redirect cycle");
      if ((perf_uopc_hit || perf_uopc_miss) != (taken && ftq_fetch_valid))
        error($sformatf(
              "event pulses hit %0b miss %0b for take %0b", perf_uopc_hit, perf_uopc_miss, taken));
      if (perf_uopc_hit && perf_uopc_miss) error("hit and miss pulse together");
      if (taken && perf_uopc_hit && uopc_icache_valid) error("a hit offered to the I-cache");
      if (uopc_icache_valid && (do_kill || redirect_now))
        error("a block offered to the I-cache in a kill or redirect cycle");
      if (taken && perf_uopc_miss && !uopc_icache_valid)
        error("a missed block not offered to the I-cache");
      if (taken && perf_uopc_miss && !icache_uopc_ready)
        error("a miss taken while the I-cache is not ready");
      if (taken && perf_uopc_hit && !wr_uopc_ready)
        error("a hit taken while the staging buffer is full");

      // The lookup may wait only for a predecode report, a full staging buffer
      // on a hit and the I-cache on a miss
      outcome = expected_outcome(head);
      if (uopc_icache_valid && (outcome.hit || outcome.waits || outcome.ahead_wait))
        error($sformatf(
              "block %0d key %h offered to the I-cache, the model has a hit",
              head.ftq_idx,
              outcome.key
              ));
      if (uopc_icache_valid && !do_kill && !redirect_now && (uopc_icache_block.ftq_idx != head.ftq_idx ||
          uopc_icache_block.start_pc != head.start_pc + (outcome.skip ? 64'd2 : 64'd0) ||
          uopc_icache_block.end_offset != head.end_offset || uopc_icache_block.taken != head.taken ||
          uopc_icache_block.taken_kind != head.taken_kind || uopc_icache_block.target != head.target))
        error($sformatf(
              "I-cache record of block %0d differs from the FTQ record%0s",
              head.ftq_idx,
              outcome.skip ? " moved 2 bytes in" : ""
              ));
      if (!taken && ftq_fetch_valid && !do_kill && !redirect_now && !outcome.waits &&
          !outcome.ahead_wait && !outcome.write_wait &&
          (outcome.hit ? wr_uopc_ready : icache_uopc_ready))
        error($sformatf(
              "block %0d key %h not taken, the model has a %0s with its path ready",
              head.ftq_idx,
              outcome.key,
              outcome.hit ? "hit" : "miss"
              ));

      if (!taken && ftq_fetch_valid && !do_kill && !redirect_now && !outcome.waits &&
          !outcome.ahead_wait && outcome.write_wait)
        write_waits++;

      take_now = 1'b0;
      take_link_now = 1'b0;
      if (taken && ftq_fetch_valid && !do_kill && !redirect_now) begin
        take_now = 1'b1;
        take_idx = head.ftq_idx;
        take_follows = prev_valid && prev_idx == (head.ftq_idx == 0 ? FTQ_ENTRIES - 1 : head.ftq_idx - 1);
        lookups++;
        if (outcome.waits) begin
          error($sformatf(
                "block %0d taken before the predecode report of block %0d", head.ftq_idx, prev_idx
                ));
        end
        if (outcome.ahead_wait)
          error($sformatf("block %0d taken before its look-ahead read", head.ftq_idx));
        if (outcome.write_wait)
          error($sformatf(
                "block %0d hit taken while way %0d is written", head.ftq_idx, pending.victim));
        if (!key_in_range(outcome.key)) wild_lookups++;
        trace(set_of(outcome.key), $sformatf(
              "lookup %h %0s end %0d kind %0d: design %0s%0s",
              outcome.key,
              head.taken ? "taken" : "not taken",
              head.end_offset,
              head.taken_kind,
              perf_uopc_hit ? "hit" : "miss",
              outcome.lookup ? "" : ", not looked up"
              ));
        if (perf_uopc_hit != outcome.hit)
          error($sformatf(
                "block %0d at %h key %h %0s: %0s, the model has %0s",
                head.ftq_idx,
                head.start_pc,
                outcome.key,
                head.taken ? "taken" : "not taken",
                perf_uopc_hit ? "hit" : "miss",
                outcome.hit ? "hit" : "miss"
                ));
        if (outcome.lookup && end_case(outcome.key, head) == 1) empty_lookups++;
        if (outcome.lookup && end_case(outcome.key, head) == 2) plain_end_lookups++;
        if (outcome.skip && prev_hit) cache_skips++;
        if (perf_uopc_miss && outcome.decode_skip && !outcome.skip) carry_skips++;
        if (perf_uopc_hit && outcome.after_miss) reported_hits++;
        if (perf_uopc_miss && outcome.report_miss) report_misses++;
        if (perf_uopc_miss && outcome.late_miss) late_misses++;
        if (perf_uopc_miss && outcome.lookup) refusals[outcome.reason]++;
        if (perf_uopc_miss && outcome.lookup && entry_end_early) early_entry_ends++;

        if (perf_uopc_hit) begin
          int set;
          hits++;
          if (prev_valid && !prev_hit) begin
            successor_hit_now = 1'b1;
            successor_hit_idx = prev_idx;
          end
          hit_taken = 1'b1;
          decode_block(head, outcome.decode_skip);
          next_staged = '0;
          next_staged.ftq_idx = head.ftq_idx;
          next_staged.wait_valid = prev_valid && !prev_hit;
          next_staged.wait_idx = prev_valid && !prev_hit ? prev_idx : '0;
          next_staged.count = 5'(decoded.size());
          foreach (decoded[index]) next_staged.uops[index] = decoded[index];
          set = set_of(outcome.key);
          if (model_hit(set, outcome.key, head)) begin
            hit_set = set;
            foreach (hit_ways[index]) hit_mask[hit_ways[index]] = 1'b1;
            if (hit_shared) shared_hits++;
            if (hit_entered) entered_hits++;
            if (hit_entered_second) second_entered_hits++;
            if (hit_longer) longer_hits++;
            if (hit_late_record) late_record_hits++;
            if (hit_no_last && tail_lost.exists(outcome.key)) prefix_hits[tail_lost[outcome.key]]++;
          end
        end else if (perf_uopc_miss) begin
          logic [63:0] line;
          misses++;
          start_job(head, outcome.decode_skip);

          // Way links, the own line now and the next line in the next cycle
          line = {head.start_pc[63:6], 6'b0};
          take_link_now = 1'b1;
          take_link = link_line(line);
          take_set = set_of(line);
          icache_uopc_link_valid = 1'b1;
          icache_uopc_link_idx = head.ftq_idx;
          icache_uopc_link_next = 1'b0;
          icache_uopc_link_set = 6'(take_set);
          icache_uopc_link_pending = take_link.pending;
          icache_uopc_link_id = 3'(take_link.id);
          if (head.end_offset == 5'd16 && head.start_pc[5]) begin
            next_report = 1'b1;
            next_report_idx = head.ftq_idx;
            next_report_link = link_line(line + 64);
            next_report_set = set_of(line + 64);
          end
        end

        prev_valid = 1'b1;
        prev_taken = head.taken;
        prev_hit = perf_uopc_hit;
        prev_end16 = hit_taken && next_staged.count != 0 && next_staged.uops[next_staged.count-1].offset == 5'd16;
        prev_idx = head.ftq_idx;
        prev_missed_report = perf_uopc_miss && !head.taken;
        prev_straddles = perf_uopc_miss && jobs.size() != 0 && (jobs[$].skip_next || jobs[$].carry_next);
        prev_late = outcome.key[5] && (outcome.key[4:1] >= 4'd13);
        pd_state_ready = 1'b0;
        pd_skip_seen = 1'b0;
        pd_carry_seen = 1'b0;
        after_early = 1'b0;
        void'(ftq.pop_front());
        head_wait = 0;
      end else if (ftq_fetch_valid && !do_kill && !redirect_now) begin
        head_wait++;
      end else if (ftq_full) begin
        head_wait++;
      end
      expect_delivery = hit_taken;
      staged_block = next_staged;

      // PREDECODE REPORT TAKEN
      // An early redirect from predecode for the reported block follows in the
      // next cycle and drops every younger block.
      if (report_job >= 0) begin
        reported++;
        if ($urandom_range(999) < early_per_mille) begin
          redirect_next = 1'b1;
          redirect_next_src = REDIRECT_EARLY;
          redirect_next_idx = jobs[report_job].block.ftq_idx;
        end
      end

      // LINE WRITE AND QUEUE AT THE EDGE
      // An invalidating flush decides no line and empties the queue, but the
      // line decided in the cycle before is still written. Any other kill
      // keeps the queue, and its blocks are written alone from the next
      // cycle on. The head is decided on the set as this edge leaves it, so
      // the write of this cycle lands first. The hit of this cycle resets its
      // rrpv after any ageing.
      if (do_kill) begin
        if (!invalidating && line_queue.size() != 0) kept_queues++;
        if (invalidating && line_queue.size() != 0) flushes_with_queue++;
        if (invalidating && (mid_fill || line_queue.size() != 0)) flushes_mid_fill[flush_kind]++;
        if (invalidating) line_queue.delete();
      end
      evict_cycle = evict_now;
      evict_cycle_set = evict_set;
      if (line_queue.size() != 0 && row_loaded && row_set == line_queue[0].set && !row_ready(
              line_queue[0].set
          ))
        evicted_decisions++;
      if (pending.valid && do_kill) kill_writes++;
      if (pending.valid && invalidating) flush_writes++;
      apply_pending();
      begin
        bit next_row_loaded;
        int next_row_set;
        next_row_loaded = line_queue.size() != 0;
        next_row_set = row_set;
        if (next_row_loaded) begin
          fill_t fill;
          fill = line_queue[0];
          next_row_set = fill.set;
          if (line_queue.size() > 1 && fill.next_line == own_lines(fill) - 1 && row_ready(fill.set))
            next_row_set = line_queue[1].set;
        end
        head_done = 1'b0;
        if (line_queue.size() != 0 && line_queue[0].first_cycle <= cycle)
          write_head_line(read_mask, head_done);
        row_loaded = next_row_loaded;
        row_set = next_row_set;
      end
      if (hit_set >= 0) begin
        for (int way = 0; way < WAYS; way++) if (hit_mask[way]) lines[hit_set][way].rrpv = 0;
      end

      // A hit is recorded against the missed block before it at the edge, so
      // a waiting owner writes alone from the next cycle
      if (successor_hit_now) begin
        foreach (jobs[index])
        if (jobs[index].block.ftq_idx == successor_hit_idx) jobs[index].successor_hit = 1'b1;
        foreach (lane_jobs[index])
        if (lane_jobs[index].block.ftq_idx == successor_hit_idx)
          lane_jobs[index].successor_hit = 1'b1;
        foreach (held_jobs[index])
        if (held_jobs[index].block.ftq_idx == successor_hit_idx)
          held_jobs[index].successor_hit = 1'b1;
        foreach (line_queue[index])
        if (line_queue[index].ftq_idx == successor_hit_idx) line_queue[index].alone = 1'b1;
      end

      // The fill lanes are registered, so blocks reach the fill buffer a
      // cycle after the writer hands them over. The first block to end in a
      // fill buffer cycle is offered at once and the others are held, one
      // offered in each cycle without an end. The next end gives up the held
      // blocks that are left, which ends the wait of the block queued last.
      // A block offered in a kill cycle is queued unless a flush comes with
      // the kill, and the kill drops the rest.
      if (lane_jobs.size() != 0 && !do_flush) begin
        bit given_up;
        given_up = held_jobs.size() != 0;
        foreach (held_jobs[index]) begin
          trace(set_of(held_jobs[index].uops[0].pc), $sformatf(
                "eob of %h given up", held_jobs[index].uops[0].pc));
          held_drops++;
        end
        held_jobs.delete();
        foreach (lane_jobs[index]) begin
          if (index == 0) fill_block(lane_jobs[index], head_done, 1'b1);
          else held_jobs.push_back(lane_jobs[index]);
        end
        if (given_up && line_queue.size() != 0) line_queue[$].alone = 1'b1;
      end else if (held_jobs.size() != 0 && !do_flush) begin
        int queued;
        queued = line_queue.size();
        fill_block(held_jobs.pop_front(), head_done, 1'b1);
        if (line_queue.size() != queued) held_fills++;
      end
      lane_jobs.delete();
      foreach (handed_jobs[index]) begin
        lane_jobs.push_back(jobs[0]);
        void'(jobs.pop_front());
        reported--;
      end
      if (do_kill) foreach (line_queue[index]) line_queue[index].alone = 1'b1;
      if (head_done) begin
        void'(line_queue.pop_front());
        if (line_queue.size() != 0 && line_queue[0].first_cycle <= cycle)
          line_queue[0].first_cycle = cycle + 1;
      end

      // LINK RECORDS AT THE EDGE
      // Taking a block clears the fill permission of its entry and of the
      // one after it, and the link report of a miss sets it again.
      if (take_now) begin
        ftq_ok[take_idx] = 1'b0;
        ftq_ok[(int'(take_idx)+1)%FTQ_ENTRIES] = 1'b0;
        ftq_next_valid[take_idx] = 1'b0;
        ftq_follow[take_idx] = 1'b0;
        ftq_follow[(int'(take_idx)+FTQ_ENTRIES-1)%FTQ_ENTRIES] = take_follows;
      end
      if (take_link_now) begin
        ftq_ok[take_idx]   = 1'b1;
        ftq_set[take_idx]  = take_set;
        ftq_main[take_idx] = take_link;
      end
      if (icache_uopc_link_valid && icache_uopc_link_next) begin
        ftq_next_valid[next_report_idx] = 1'b1;
        ftq_next[next_report_idx] = next_report_link;
        if (evict_now && evict_set == next_report_set && evicts(next_report_link, evict_way))
          ftq_ok[next_report_idx] = 1'b0;
      end
      if (write_now) begin
        buffer_writes++;
        icache_valid[evict_set][evict_way] = 1'b1;
        icache_line[evict_set][evict_way] = buffer_line[write_buffer];
        buffer_busy[write_buffer] = 1'b0;
        resolve_buffer(write_buffer, evict_way);
      end

      // LOOK-AHEAD AT THE EDGE
      if (do_kill || redirect_now) begin
        ahead_valid = 1'b0;
      end else if (take_now || !ahead_ready_now) begin
        clw_ftq_fetch_t look;
        look = ahead_valid && ahead_idx == head.ftq_idx ? next_block : head;
        ahead_valid = 1'b1;
        ahead_idx = look.ftq_idx;
        ahead_pc = look.start_pc;
        ahead_priv = csr_priv;
      end

      // KILL, FLUSH AND REDIRECT AT THE EDGE
      if (do_kill) begin
        if (mid_fill || jobs.size() != 0) kills_mid_fill++;
        if (invalidating) begin
          global_version++;
          for (int set = 0; set < SETS; set++) clear_set(set);
        end
        jobs.delete();
        held_jobs.delete();
        reported = 0;
        lanes_sent = 0;
        prev_valid = 1'b0;
        prev_missed_report = 1'b0;
        after_early = 1'b0;
        expect_delivery = 1'b0;
        redirect_next = 1'b1;
        redirect_next_src = do_flush ? REDIRECT_FLUSH : REDIRECT_MISPREDICT;
        redirect_next_idx = head.ftq_idx;
        restart_walk();
        ftq_hold = $urandom_range(4);
      end
      if (redirect_now) begin
        expect_delivery = 1'b0;
        if (rec_ifu_redirect.src == REDIRECT_EARLY) begin
          int keep;
          early_redirects++;
          keep = 0;
          foreach (jobs[index])
          if (jobs[index].block.ftq_idx == rec_ifu_redirect.ftq_idx) keep = index + 1;
          while (jobs.size() > keep) void'(jobs.pop_back());
          if (reported > jobs.size()) reported = jobs.size();
          if (lanes_sent != 0 && jobs.size() == 0) lanes_sent = 0;
          next_idx = rec_ifu_redirect.ftq_idx == FTQ_ENTRIES - 1 ? '0 : rec_ifu_redirect.ftq_idx + 1'b1;
          restart_walk();
          after_early = 1'b1;
          prev_valid = 1'b0;
          prev_missed_report = 1'b0;
        end
      end

      // ERROR LIMIT
      // A run past this many errors tells nothing more, and a planted fault
      // would otherwise spend the mutant time limit on printing them.
      if (errors >= ERROR_LIMIT && !$test$plusargs("all_errors")) break;

      // WATCHDOG
      if (head_wait > WATCHDOG_CYCLES) begin
        $display(
            "cycle %0d: block %0d at the FTQ head not taken for %0d cycles, %0d jobs, %0d reported",
            cycle, head.ftq_idx, head_wait, jobs.size(), reported);
        errors++;
        break;
      end
    end

    // EVENT COUNTS
    // Every event counted here must occur in a run, or the run fails.
    $display("uopc: %0d cycles", cycle);
    count_event("lookups", lookups);
    count_event("hits", hits);
    count_event("misses", misses);
    count_event("blocks filled", fills);
    count_event("valid lines replaced", replacements);
    count_event("lines written invalid after an eviction in their write cycle", written_dead);
    count_event("hits that wait on a line write of their way", write_waits);
    count_event("line writes in a kill cycle", kill_writes);
    count_event("line writes in an invalidating flush", flush_writes);
    count_event("lines decided as the buffer of their bytes is written", decided_on_buffer_writes);
    count_event("link reports that meet the eviction of their way", evicted_reports);
    count_event("line decisions held by an eviction of their set", evicted_decisions);
    count_event("bypassed line writes", bypasses);
    count_event("shared line writes", shared_writes);
    count_event("hits through a shared line", shared_hits);
    count_event("hits on a longer copy", longer_hits);
    count_event("hits entering the window copy at a later start", entered_hits);
    count_event("hits entering a window copy at halfword 1", second_entered_hits);
    count_event("misses on a window copy ending before the entry", early_entry_ends);
    count_event("prefix hits after a bypassed tail", prefix_hits[TAIL_BYPASSED]);
    count_event("prefix hits after a spill eviction of the tail", prefix_hits[TAIL_SPILL_EVICTED]);
    count_event("blocks queued behind a shorter block of their start", same_start_queued[0]);
    count_event("blocks queued behind a longer block of their start", same_start_queued[1]);
    count_event("queued blocks dropped as covered", covered_drops);
    count_event("older copies removed by a last line", replaced_copies);
    count_event("lines of later starts removed by a window copy", window_drops);
    count_event("lines removed by a window copy at halfword 1", second_window_drops);
    count_event("lines of later starts taken as victims by a window copy", later_victims);
    count_event("last lines of a hidden block in a way not hit since its write", idle_victims);
    count_event("bypasses after a first line", tail_bypasses);
    count_event("lookups with an empty range", empty_lookups);
    count_event("lookups ending on a plain instruction", plain_end_lookups);
    count_event("hits after a predecode report", reported_hits);
    count_event("hits that a predecode report turns into misses", report_misses);
    count_event("misses after a late start without a report", late_misses);
    count_event("skips after a hit", cache_skips);
    count_event("blocks decoded after a straddle", carry_skips);
    count_event("out-of-range keys", wild_lookups);
    count_event("copies refused for their end", refusals[MISS_END]);
    count_event("copies refused for their kind", refusals[MISS_KIND]);
    count_event("copies refused for a jump at the window end", refusals[MISS_JUMP]);
    count_event("blocks dropped at a full line queue", queue_drops);
    count_event("blocks queued after ending behind another", held_fills);
    count_event("held blocks given up at the next end", held_drops);
    count_event("hits at the third or later transfer record of a line", late_record_hits);
    count_event("evictions", evictions);
    count_event("spilling lines cleared by way", spill_clears);
    count_event("lines kept by an eviction of their set", kept_lines);
    count_event("spilling lines kept by an eviction of the next set", kept_spills);
    count_event("queued blocks dropped by an eviction", dead_heads);
    count_event("lines written from a buffer", pending_line_writes);
    count_event("buffer writes", buffer_writes);
    count_event("spills linked through the next entry", successor_links);
    count_event("spills refused as the next entry was taken again", unfollowed_spills);
    count_event("spills linked by their own access", extra_links);
    count_event("evictions in mid-fill", evictions_mid_fill);
    count_event("evictions with a line queued", evictions_with_queue);
    count_event("evictions in mid-delivery", evictions_mid_delivery);
    count_event("evictions of the set in mid-delivery", evictions_of_delivery);
    count_event("lookups that lose their hit to an eviction", evicted_lookups);
    for (int kind = FLUSH_FENCE_I; kind <= FLUSH_SATP; kind++) begin
      string name;
      name = kind == FLUSH_FENCE_I ? "fence.i" : kind == FLUSH_SFENCE_VMA ? "sfence.vma" : "satp writes";
      count_event({name, " in mid-fill"}, flushes_mid_fill[kind]);
      count_event({name, " in mid-delivery"}, flushes_mid_delivery[kind]);
    end
    count_event("invalidating flushes with a line queued", flushes_with_queue);
    count_event("kills in mid-fill", kills_mid_fill);
    count_event("kills that leave blocks queued", kept_queues);
    count_event("blocks queued in a kill cycle", kill_fills);
    count_event("early redirects", early_redirects);
    count_event("resets", resets);
    count_event("blocks presented in the first cycle after a reset", lookups_after_reset);

    if (errors != 0) begin
      $display("FAIL test_uopc_seed%0d: %0d errors", seed, errors);
      $fatal(1);
    end
    $display("PASS test_uopc_seed%0d", seed);
    $finish;
  end

endmodule
