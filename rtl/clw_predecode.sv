// Aligner, straddle carry, control-transfer scan and early redirect.
module clw_predecode
  import clw_pkg::*;
  import clw_decode_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // I-CACHE
    input logic icache_pd_valid,
    input clw_fetch_block_t icache_pd_block,
    output logic pd_icache_ready,

    // DECODE
    output clw_slot_count_t pd_dec_count,
    output clw_pd_inst_t [PD_SLOTS-1:0] pd_dec_inst,
    input logic dec_pd_ready,
    input logic dec_pd_stop,
    input logic dec_pd_drained,

    // MICRO-OP CACHE
    output logic pd_uopc_valid,
    output clw_ftq_idx_t pd_uopc_ftq_idx,
    output logic pd_uopc_skip,
    output logic pd_uopc_carry,

    // RECOVERY
    output clw_early_redirect_t pd_rec_early,
    input logic rec_ifu_kill,
    input logic rec_ifu_redirect_valid
);

  localparam int unsigned POSITIONS = BLOCK_HALFWORDS;
  localparam logic [3:0] LAST_POSITION = 4'(POSITIONS - 1);
  localparam clw_offset_t NEXT_WINDOW_OFFSET = clw_offset_t'(POSITIONS);  // first halfword of the next window

  typedef enum logic [1:0] {
    STRADDLE_NONE  = 2'd0,
    STRADDLE_SKIP  = 2'd1,  // next window's first halfword already used
    STRADDLE_CARRY = 2'd2   // first half held for the next block
  } straddle_e;

  typedef struct packed {
    clw_cti_kind_e kind;
    logic direct;  // jal or conditional branch
    logic jal;
    logic [20:0] offset;  // signed target offset of a direct transfer
  } cti_scan_t;

  function automatic logic is_link(input logic [4:0] index);
    return (index == 5'd1) || (index == 5'd5);
  endfunction

  function automatic clw_cti_kind_e jalr_kind(input logic [4:0] rd, input logic [4:0] rs1);
    unique case ({
      is_link(rd), is_link(rs1)
    })
      2'b00:   return CTI_IND;
      2'b01:   return CTI_RET;
      2'b10:   return CTI_IND_CALL;
      default: return (rd == rs1) ? CTI_IND_CALL : CTI_RET_CALL;
    endcase
  endfunction

  // The decoder finds the same kinds from the expanded encoding.
  function automatic cti_scan_t scan_cti(input logic [31:0] word);
    cti_scan_t scan;
    scan = '{kind: CTI_NONE, direct: 1'b0, jal: 1'b0, offset: '0};
    if (word[1:0] == 2'b11) begin
      if (word[6:0] == 7'b1101111) begin
        scan.kind = is_link(word[11:7]) ? CTI_CALL : CTI_JUMP;
        scan.direct = 1'b1;
        scan.jal = 1'b1;
        scan.offset = {word[31], word[19:12], word[20], word[30:21], 1'b0};
      end else if ((word[6:0] == 7'b1100111) && (word[14:12] == 3'b000)) begin
        scan.kind = jalr_kind(word[11:7], word[19:15]);
      end else if ((word[6:0] == 7'b1100011) && (word[14:13] != 2'b01)) begin
        scan.kind   = CTI_COND;
        scan.direct = 1'b1;
        scan.offset = {{8{word[31]}}, word[31], word[7], word[30:25], word[11:8], 1'b0};
      end
    end else if (word[1:0] == 2'b01) begin
      if (word[15:13] == 3'b101) begin
        scan.kind = CTI_JUMP;
        scan.direct = 1'b1;
        scan.jal = 1'b1;
        scan.offset = {
          {10{word[12]}}, word[8], word[10:9], word[6], word[7], word[2], word[11], word[5:3], 1'b0
        };
      end else if (word[15:14] == 2'b11) begin
        scan.kind   = CTI_COND;
        scan.direct = 1'b1;
        scan.offset = {{13{word[12]}}, word[6:5], word[2], word[11:10], word[4:3], 1'b0};
      end
    end else if ((word[1:0] == 2'b10) && (word[15:13] == 3'b100) && (word[6:2] == 5'd0) &&
                 (word[11:7] != 5'd0)) begin
      scan.kind = word[12] ? jalr_kind(5'd1, word[11:7]) : jalr_kind(5'd0, word[11:7]);
    end
    return scan;
  endfunction

  // STATE
  straddle_e straddle_q;
  logic [15:0] carry_half_q;
  clw_pc_t carry_pc_q;
  clw_ftq_idx_t carry_ftq_idx_q;
  logic early_pending_q;  // early redirect found, wait until decode drains
  clw_early_redirect_t early_q;
  logic wait_redirect_q;  // early redirect raised, drop blocks until it is applied
  logic stopped_q;  // exception delivered, drop blocks until a kill

  // INPUT REGISTER
  // The I-cache hands over its f1 result in the same cycle, so the window is
  // registered here and predecode works on it in the next cycle. Nothing is
  // loaded while a redirect is applied, because f0 and f1 still hold the old
  // path in that cycle. While an early redirect waits for decode, the
  // registered block is held rather than dropped.
  logic fetch_valid_q;
  clw_fetch_block_t fetch_q;
  logic drop_block;
  logic fetch_take;  // the registered block is processed or dropped this cycle
  logic fetch_load;
  logic accept_block;

  assign drop_block = wait_redirect_q || stopped_q || dec_pd_stop || rec_ifu_redirect_valid;
  assign fetch_take = fetch_valid_q && (drop_block || (dec_pd_ready && !early_pending_q));
  assign pd_icache_ready = !rec_ifu_redirect_valid && !dec_pd_stop && !early_pending_q &&
      (!fetch_valid_q || fetch_take);
  assign fetch_load = icache_pd_valid && pd_icache_ready;
  assign accept_block = fetch_valid_q && !drop_block && dec_pd_ready && !early_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_valid_q <= 1'b0;
    end else if (rec_ifu_kill) begin
      fetch_valid_q <= 1'b0;
    end else if (fetch_load) begin
      fetch_valid_q <= 1'b1;
    end else if (fetch_take) begin
      fetch_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_load) begin
      fetch_q <= icache_pd_block;
    end
  end

  // WINDOW
  // Predecode finds the kind of the taken transfer itself.
  /* verilator lint_off UNUSEDSIGNAL */
  clw_ftq_fetch_t block;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [POSITIONS:0][15:0] halfword;
  clw_pc_t window;
  logic [3:0] first_pos;
  logic [3:0] limit_pos;
  logic carry_in;

  assign block = fetch_q.block;
  assign window = {block.start_pc[XLEN-1:5], 5'b00000};
  assign carry_in = (straddle_q == STRADDLE_CARRY);
  assign first_pos = (straddle_q != STRADDLE_NONE) ? 4'd1 : block.start_pc[4:1];
  assign limit_pos = block.end_offset[4] ? LAST_POSITION : block.end_offset[3:0];

  for (genvar pos = 0; pos < POSITIONS; pos++) begin : g_halfword
    assign halfword[pos] = fetch_q.data[16*pos+:16];
  end
  assign halfword[POSITIONS] = fetch_q.next_data;

  // INSTRUCTION STARTS
  // Starts come from a log-depth parity scan rather than a 16-stage ripple.
  // A narrow or inactive position clears the parity and a wide one toggles it.
  localparam int unsigned SCAN_LEVELS = $clog2(POSITIONS);

  logic [POSITIONS-1:0] wide;
  logic [POSITIONS-1:0] active;
  // The set flags of the last level are not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SCAN_LEVELS:0][POSITIONS-1:0] scan_set;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SCAN_LEVELS:0][POSITIONS-1:0] scan_parity;
  logic [POSITIONS-1:0] starts;
  logic [POSITIONS-1:0] kept;
  logic [POSITIONS-1:0] last;

  assign active = {POSITIONS{1'b1}} << first_pos;

  for (genvar pos = 0; pos < POSITIONS; pos++) begin : g_scan_input
    assign wide[pos] = (halfword[pos][1:0] == 2'b11);
    assign scan_set[0][pos] = !(active[pos] && wide[pos]);
    assign scan_parity[0][pos] = active[pos] && wide[pos];
  end

  for (genvar level = 0; level < SCAN_LEVELS; level++) begin : g_scan_level
    for (genvar pos = 0; pos < POSITIONS; pos++) begin : g_pos
      if (pos >= (1 << level)) begin : g_combine
        assign scan_set[level+1][pos] = scan_set[level][pos] || scan_set[level][pos-(1<<level)];
        assign scan_parity[level+1][pos] = scan_set[level][pos] ? scan_parity[level][pos] :
            (scan_parity[level][pos] ^ scan_parity[level][pos-(1<<level)]);
      end else begin : g_pass
        assign scan_set[level+1][pos] = scan_set[level][pos];
        assign scan_parity[level+1][pos] = scan_parity[level][pos];
      end
    end
  end

  assign starts = active & ~{scan_parity[SCAN_LEVELS][POSITIONS-2:0], 1'b0};

  always_comb begin
    for (int unsigned pos = 0; pos < POSITIONS; pos++) begin
      kept[pos] = starts[pos] && (4'(pos) <= limit_pos);
    end
    for (int unsigned pos = 0; pos < POSITIONS; pos++) begin
      last[pos] = kept[pos] && ((kept >> (pos + 1)) == '0);
    end
  end

  // PER-POSITION SCAN
  logic [POSITIONS-1:0][31:0] word;
  cti_scan_t [POSITIONS-1:0] scan;
  clw_pc_t [POSITIONS-1:0] inst_pc;
  clw_pc_t [POSITIONS-1:0] direct_target;
  logic [POSITIONS-1:0][4:0] end_pos;

  for (genvar pos = 0; pos < POSITIONS; pos++) begin : g_scan
    assign word[pos] = wide[pos] ? {halfword[pos+1], halfword[pos]} : {16'd0, halfword[pos]};
    assign scan[pos] = scan_cti(word[pos]);
    assign inst_pc[pos] = window | XLEN'(2 * pos);
    assign direct_target[pos] = inst_pc[pos] + {{(XLEN - 21) {scan[pos].offset[20]}}, scan[pos].offset};
    assign end_pos[pos] = 5'(pos) + 5'(wide[pos]);
  end

  // LAST INSTRUCTION
  // Selections below use one-hot position vectors rather than encoded
  // positions, to keep the start chain off the mux select paths.
  logic any_kept;
  logic straddle_last;
  logic next_fault;
  logic [POSITIONS-1:0] slot_end;  // a transfer whose last halfword is the taken slot
  logic [POSITIONS-1:0] target_wrong;
  logic [POSITIONS-1:0] kind_wrong;
  logic slot_match;
  logic last_target_wrong;
  logic last_kind_wrong;

  assign any_kept = |kept;
  assign straddle_last = kept[POSITIONS-1] && wide[POSITIONS-1];
  assign next_fault = straddle_last && fetch_q.next_valid && fetch_q.next_exc_valid;

  always_comb begin
    for (int unsigned pos = 0; pos < POSITIONS; pos++) begin
      slot_end[pos] = block.taken && (end_pos[pos] == block.end_offset) &&
          (scan[pos].kind != CTI_NONE) && !((pos == POSITIONS - 1) && next_fault);
      target_wrong[pos] = scan[pos].direct && (direct_target[pos] != block.target);
      kind_wrong[pos] = (clw_cti_push(scan[pos].kind) != clw_cti_push(block.taken_kind)) ||
          (clw_cti_pop(scan[pos].kind) != clw_cti_pop(block.taken_kind));
    end
  end

  assign slot_match = |(last & slot_end);
  assign last_target_wrong = |(last & target_wrong);
  assign last_kind_wrong = |(last & kind_wrong);

  // UNPREDICTED JUMPS
  logic [POSITIONS-1:0] jal_found;
  logic [POSITIONS-1:0] jal_first;
  logic [POSITIONS-1:0] before_jal;  // no earlier jump cuts the block
  logic jal_any;

  always_comb begin
    for (int unsigned pos = 0; pos < POSITIONS; pos++) begin
      jal_found[pos] = kept[pos] && scan[pos].jal && !(last[pos] && slot_end[pos]) &&
          !((pos == POSITIONS - 1) && wide[pos] &&
            (!fetch_q.next_valid || fetch_q.next_exc_valid));
    end
    for (int unsigned pos = 0; pos < POSITIONS; pos++) begin
      before_jal[pos] = ((jal_found << (POSITIONS - pos)) == '0);
    end
  end

  assign jal_first = jal_found & before_jal;
  assign jal_any   = |jal_found;

  // CARRIED INSTRUCTION
  logic [31:0] carry_word;
  // A carried instruction is checked for a jump only, so its direct flag is unused.
  /* verilator lint_off UNUSEDSIGNAL */
  cti_scan_t carry_scan;
  /* verilator lint_on UNUSEDSIGNAL */
  clw_pc_t carry_target;
  logic carry_fault;
  logic carry_jal;
  logic carry_ends_block;  // nothing of the new block is delivered

  assign carry_word = {halfword[0], carry_half_q};
  assign carry_scan = scan_cti(carry_word);
  assign carry_target = carry_pc_q + {{(XLEN - 21) {carry_scan.offset[20]}}, carry_scan.offset};
  assign carry_fault = carry_in && fetch_q.exc_valid;
  assign carry_jal = carry_in && !carry_fault && carry_scan.jal;
  assign carry_ends_block = carry_fault || carry_jal;

  // BLOCK OUTCOME
  typedef enum logic [2:0] {
    END_PLAIN = 3'd0,  // nothing to redirect
    END_JAL = 3'd1,  // unpredicted jump, cut after it
    END_EMPTY = 3'd2,  // taken slot before the first instruction
    END_NO_NEXT = 3'd3,  // taken block, last instruction lacks its second half, carry it
    END_NO_CTI = 3'd4,  // taken slot holds no transfer ending there
    END_TARGET = 3'd5,  // direct transfer with a wrong predicted target
    END_KIND = 3'd6  // taken slot's stack action differs from its transfer
  } block_end_e;

  block_end_e block_end;
  logic window_fault;

  assign window_fault = fetch_q.exc_valid && !carry_in;

  always_comb begin
    block_end = END_PLAIN;
    if (jal_any) begin
      block_end = END_JAL;
    end else if (block.taken) begin
      if (!any_kept) begin
        block_end = END_EMPTY;
      end else if (straddle_last && !fetch_q.next_valid) begin
        block_end = END_NO_NEXT;
      end else if (next_fault) begin
        block_end = END_PLAIN;
      end else if (!slot_match) begin
        block_end = END_NO_CTI;
      end else if (last_target_wrong) begin
        block_end = END_TARGET;
      end else if (last_kind_wrong) begin
        block_end = END_KIND;
      end
    end
  end

  // DELIVERED POSITIONS
  logic carry_hold;  // the last instruction waits for the next block's first halfword
  logic [POSITIONS-1:0] deliver;
  logic [POSITIONS-1:0] deliver_last;
  logic slot_taken;  // last instruction is the predicted-taken transfer

  assign carry_hold = !window_fault && !carry_ends_block && !jal_any && straddle_last &&
      !fetch_q.next_valid;
  assign slot_taken = block.taken && slot_match &&
      (block_end == END_PLAIN || block_end == END_TARGET || block_end == END_KIND);

  always_comb begin
    for (int unsigned pos = 0; pos < POSITIONS; pos++) begin
      deliver[pos] = kept[pos] && before_jal[pos] && !(last[pos] && carry_hold);
    end
    if (window_fault || carry_ends_block) begin
      deliver = '0;
    end
    for (int unsigned pos = 0; pos < POSITIONS; pos++) begin
      deliver_last[pos] = deliver[pos] && ((deliver >> (pos + 1)) == '0);
    end
  end

  // FUSION HEAD BEFORE A CARRY
  // Decode holds a fusion head until its successor is buffered, and a carried
  // successor only arrives with the next block. The head loses its role when
  // the carried first halfword cannot be its tail, so that decode takes it
  // without waiting. The upper halfword of the tail is not needed for this.
  /* verilator lint_off UNUSEDSIGNAL */
  clw_pd_hint_t carry_tail_hint;  // opcode, funct3 and rd of the carried halfword
  /* verilator lint_on UNUSEDSIGNAL */
  clw_pd_hint_t [POSITIONS-1:0] position_hint;

  assign carry_tail_hint = clw_decode_hint({16'd0, halfword[POSITIONS-1]});

  always_comb begin
    for (int unsigned pos = 0; pos < POSITIONS; pos++) begin
      position_hint[pos] = clw_decode_hint(word[pos]);
      if (carry_hold && (end_pos[pos] == 5'(POSITIONS - 2)) &&
          (position_hint[pos].fuse_head != FUSE_NONE) &&
          ((carry_tail_hint.fuse_tail != position_hint[pos].fuse_head) ||
           (carry_tail_hint.rd != position_hint[pos].rd))) begin
        position_hint[pos].fuse_head = FUSE_NONE;
        position_hint[pos].rd = '0;
      end
    end
  end

  // RECORDS
  clw_pd_inst_t [POSITIONS-1:0] position_inst;
  clw_pd_inst_t carry_inst;
  clw_pd_inst_t fault_inst;

  always_comb begin
    for (int unsigned pos = 0; pos < POSITIONS; pos++) begin
      position_inst[pos] = '0;
      position_inst[pos].pc = inst_pc[pos];
      position_inst[pos].ftq_idx = block.ftq_idx;
      position_inst[pos].offset = end_pos[pos];
      position_inst[pos].eob = deliver_last[pos] && !carry_hold;
      position_inst[pos].raw = word[pos];
      position_inst[pos].hint = position_hint[pos];
      if (jal_first[pos]) begin
        position_inst[pos].pred_taken  = 1'b1;
        position_inst[pos].pred_target = direct_target[pos];
      end else if (last[pos] && slot_taken) begin
        position_inst[pos].pred_taken  = 1'b1;
        position_inst[pos].pred_target = scan[pos].direct ? direct_target[pos] : block.target;
      end
      if ((pos == POSITIONS - 1) && next_fault) begin
        position_inst[pos].exc_valid  = 1'b1;
        position_inst[pos].exc_cause  = fetch_q.next_exc_cause;
        position_inst[pos].exc_second = 1'b1;
      end
    end
  end

  always_comb begin
    carry_inst = '0;
    carry_inst.pc = carry_pc_q;
    carry_inst.ftq_idx = carry_ftq_idx_q;
    carry_inst.offset = NEXT_WINDOW_OFFSET;
    carry_inst.eob = 1'b1;
    carry_inst.raw = carry_word;
    carry_inst.hint = clw_decode_hint(carry_word);
    if (carry_fault) begin
      carry_inst.exc_valid  = 1'b1;
      carry_inst.exc_cause  = fetch_q.exc_cause;
      carry_inst.exc_second = 1'b1;
    end else if (carry_jal) begin
      carry_inst.pred_taken  = 1'b1;
      carry_inst.pred_target = carry_target;
    end
  end

  always_comb begin
    fault_inst = '0;
    fault_inst.pc = inst_pc[first_pos];
    fault_inst.ftq_idx = block.ftq_idx;
    fault_inst.offset = {1'b0, first_pos};
    fault_inst.eob = 1'b1;
    fault_inst.exc_valid = 1'b1;
    fault_inst.exc_cause = fetch_q.exc_cause;
  end

  // COMPACTION
  // Delivered positions are always a prefix of the kept ones, so the slot
  // of a position is its rank among kept instructions and does not wait for
  // the jump and slot checks. Ranks come from a log-depth prefix count, and
  // each slot ORs the one position whose rank matches.
  clw_pd_inst_t [PD_SLOTS-1:0] slot_inst;
  logic [SCAN_LEVELS:0][POSITIONS-1:0][4:0] kept_sum;  // kept positions up to and including pos
  logic [POSITIONS-1:0][4:0] rank;
  logic [PD_SLOTS-1:0][POSITIONS-1:0] slot_select;
  clw_slot_count_t record_count;

  for (genvar pos = 0; pos < POSITIONS; pos++) begin : g_rank_input
    assign kept_sum[0][pos] = 5'(kept[pos]);
  end

  for (genvar level = 0; level < SCAN_LEVELS; level++) begin : g_rank_level
    for (genvar pos = 0; pos < POSITIONS; pos++) begin : g_pos
      if (pos >= (1 << level)) begin : g_add
        assign kept_sum[level+1][pos] = kept_sum[level][pos] + kept_sum[level][pos-(1<<level)];
      end else begin : g_pass
        assign kept_sum[level+1][pos] = kept_sum[level][pos];
      end
    end
  end

  for (genvar pos = 0; pos < POSITIONS; pos++) begin : g_rank
    if (pos == 0) begin : g_first
      assign rank[pos] = 5'(carry_in);
    end else begin : g_later
      assign rank[pos] = kept_sum[SCAN_LEVELS][pos-1] + 5'(carry_in);
    end
    for (genvar slot = 0; slot < PD_SLOTS; slot++) begin : g_slot
      assign slot_select[slot][pos] = kept[pos] && (rank[pos] == 5'(slot));
    end
  end

  always_comb begin
    record_count = (window_fault || carry_in) ? 5'd1 : 5'd0;
    for (int unsigned pos = 0; pos < POSITIONS; pos++) begin
      record_count = record_count + 5'(deliver[pos]);
    end

    slot_inst = '0;
    if (window_fault) begin
      slot_inst[0] = fault_inst;
    end else begin
      if (carry_in) begin
        slot_inst[0] = carry_inst;
      end
      for (int unsigned slot = 0; slot < PD_SLOTS; slot++) begin
        for (int unsigned pos = 0; pos < POSITIONS; pos++) begin
          slot_inst[slot] = slot_inst[slot] | (slot_select[slot][pos] ? position_inst[pos] : '0);
        end
      end
    end
  end

  assign pd_dec_count = accept_block ? record_count : '0;
  assign pd_dec_inst  = slot_inst;

  // EARLY REDIRECT
  clw_early_redirect_t early;
  clw_offset_t jal_offset;
  clw_cti_kind_e jal_kind;
  clw_pc_t jal_target;
  clw_offset_t last_offset;
  clw_cti_kind_e last_kind;
  clw_pc_t last_target;
  logic exception_out;

  // Fields of the first unpredicted jump and of the last kept instruction
  always_comb begin
    jal_offset = '0;
    jal_kind = CTI_NONE;
    jal_target = '0;
    last_offset = '0;
    last_kind = CTI_NONE;
    last_target = '0;
    for (int unsigned pos = 0; pos < POSITIONS; pos++) begin
      if (jal_first[pos]) begin
        jal_offset = jal_offset | end_pos[pos];
        jal_kind   = clw_cti_kind_e'(jal_kind | scan[pos].kind);
        jal_target = jal_target | direct_target[pos];
      end
      if (last[pos]) begin
        last_offset = last_offset | end_pos[pos];
        last_kind = clw_cti_kind_e'(last_kind | scan[pos].kind);
        last_target = last_target |
            (block_end == END_TARGET ? direct_target[pos] : inst_pc[pos] + XLEN'(wide[pos] ? 4 : 2));
      end
    end
  end

  always_comb begin
    early = '0;
    early.ftq_idx = block.ftq_idx;
    if (window_fault || carry_fault) begin
      early.valid = 1'b0;
    end else if (carry_jal) begin
      early.valid = 1'b1;
      early.ftq_idx = carry_ftq_idx_q;
      early.offset = NEXT_WINDOW_OFFSET;
      early.kind = carry_scan.kind;
      early.taken = 1'b1;
      early.target = carry_target;
    end else begin
      unique case (block_end)
        END_JAL: begin
          early.valid  = 1'b1;
          early.offset = jal_offset;
          early.kind   = jal_kind;
          early.taken  = 1'b1;
          early.target = jal_target;
        end
        // The entry would get no micro-op and no eob, so it is dropped
        // rather than cut, and fetch restarts at its first instruction.
        END_EMPTY: begin
          early.valid = 1'b1;
          early.empty = 1'b1;
          early.fix_slot = 1'b1;
          early.offset = {1'b0, first_pos} - 5'd1;
          early.kind = CTI_NONE;
          early.target = inst_pc[first_pos];
        end
        END_NO_NEXT: begin
          early.valid  = 1'b1;
          early.offset = NEXT_WINDOW_OFFSET;
          early.kind   = CTI_NONE;
          early.target = window + XLEN'(BLOCK_BYTES);
        end
        END_NO_CTI: begin
          early.valid = 1'b1;
          early.fix_slot = 1'b1;
          early.offset = last_offset;
          early.kind = CTI_NONE;
          early.target = last_target;
        end
        END_TARGET: begin
          early.valid  = 1'b1;
          early.offset = last_offset;
          early.kind   = last_kind;
          early.taken  = 1'b1;
          early.target = last_target;
        end
        // An aliased BTB slot can carry the right target with the wrong
        // kind, so the stack is repaired here, as no mispredict will come.
        END_KIND: begin
          early.valid = 1'b1;
          early.fix_slot = 1'b1;
          early.offset = last_offset;
          early.kind = last_kind;
          early.taken = 1'b1;
          early.target = block.target;
        end
        default: early.valid = 1'b0;
      endcase
    end
  end

  assign exception_out = window_fault || carry_fault || (next_fault && deliver[POSITIONS-1]);

  // NEXT STRADDLE STATE
  straddle_e straddle_next;

  always_comb begin
    straddle_next = STRADDLE_NONE;
    if (carry_hold) begin
      straddle_next = STRADDLE_CARRY;
    end else if (!window_fault && !carry_ends_block && !block.taken && !jal_any &&
                 straddle_last && !next_fault) begin
      straddle_next = STRADDLE_SKIP;
    end
  end

  // The micro-op cache needs this state to key a block that follows.
  assign pd_uopc_valid = accept_block;
  assign pd_uopc_ftq_idx = block.ftq_idx;
  assign pd_uopc_skip = straddle_next == STRADDLE_SKIP;
  assign pd_uopc_carry = straddle_next == STRADDLE_CARRY;

  // REGISTERS
  // An early redirect is raised only once decode has taken every record up to
  // it without an exception micro-op. An illegal instruction is only found by
  // the decoders, and it may sit in the same block or in an older one.
  logic early_raise;

  assign early_raise = early_pending_q && dec_pd_drained;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      straddle_q <= STRADDLE_NONE;
      early_pending_q <= 1'b0;
      wait_redirect_q <= 1'b0;
      stopped_q <= 1'b0;
      pd_rec_early <= '0;
    end else if (rec_ifu_kill) begin
      straddle_q <= STRADDLE_NONE;
      early_pending_q <= 1'b0;
      wait_redirect_q <= 1'b0;
      stopped_q <= 1'b0;
      pd_rec_early <= '0;
    end else begin
      pd_rec_early <= early_raise ? early_q : '0;
      // A carry survives the redirect that predecode raised itself, because
      // that redirect restarts fetch at the next window to complete it.
      if (accept_block) begin
        straddle_q <= straddle_next;
      end else if (rec_ifu_redirect_valid && !wait_redirect_q && !early_pending_q) begin
        straddle_q <= STRADDLE_NONE;
      end
      if (accept_block && early.valid) begin
        early_pending_q <= 1'b1;
      end else if (early_raise || dec_pd_stop) begin
        early_pending_q <= 1'b0;
      end
      if (early_raise) begin
        wait_redirect_q <= 1'b1;
      end else if (rec_ifu_redirect_valid) begin
        wait_redirect_q <= 1'b0;
      end
      if (accept_block && exception_out) begin
        stopped_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept_block && early.valid) begin
      early_q <= early;
    end
    if (accept_block && (straddle_next == STRADDLE_CARRY)) begin
      carry_half_q <= halfword[POSITIONS-1];
      carry_pc_q <= inst_pc[POSITIONS-1];
      carry_ftq_idx_q <= block.ftq_idx;
    end
  end

endmodule
