// Reports to the harness the cause of every block that misses in the micro-op cache.
module clw_uopc_miss_observer
  import clw_pkg::*;
#(
    localparam int unsigned KEY_WIDTH = VA_WIDTH - 12 + 5,
    localparam int unsigned SET_WIDTH = $clog2(UOPC_SETS),
    localparam int unsigned WAY_WIDTH = $clog2(UOPC_WAYS)
) (
    input logic clk,
    input logic rst_n,

    // LOOKUP
    input logic take,
    input logic hit,
    input logic no_lookup,
    input logic force_miss,
    input logic wait_miss,  // predecode reported a skip or carry for the block
    input logic [1:0] csr_priv,
    input logic [SET_WIDTH-1:0] look_set,
    input logic [KEY_WIDTH-1:0] look_key,
    input logic look_taken,
    input logic [4:0] look_end,

    // LINE WRITE
    input logic write_valid,
    input logic bypass,
    input logic [SET_WIDTH-1:0] write_set,
    input logic [WAY_WIDTH-1:0] victim,
    input logic [UOPC_WAYS-1:0] clear_own,
    input logic write_hidden,
    input logic [UOPC_WAYS-1:0] reveal,
    input logic [KEY_WIDTH-1:0] head_key,
    input logic [1:0] head_priv,
    input logic merge_write,
    input logic [KEY_WIDTH-1:0] next_key,
    input logic [1:0] next_priv,

    // BLOCK END
    input logic any_eob,
    input logic push,
    input logic push_ok,
    input logic done_bad,
    input logic done_fill_ok,
    input logic [XLEN-1:0] done_pc,
    input logic [4:0] done_count,

    // INVALIDATION
    input logic invalidate_all,
    input logic [UOPC_WAYS-1:0] valid_q[UOPC_SETS],
    input logic [UOPC_WAYS-1:0] valid_d[UOPC_SETS]  // before invalidate_all
);

  import "DPI-C" function void clw_uopc_miss(input int unsigned cause);

  typedef enum int unsigned {
    CAUSE_COLD,
    CAUSE_OTHER_END,
    CAUSE_NOT_FILLED,
    CAUSE_BYPASSED,
    CAUSE_REPLACED,
    CAUSE_REMOVED,
    CAUSE_FORCED,
    CAUSE_PREDECODE,
    CAUSE_OTHER
  } cause_e;

  typedef enum logic [1:0] {
    COPY_FILLED,
    COPY_BYPASSED,
    COPY_REPLACED,
    COPY_REMOVED
  } copy_e;

  // A copy is named by privilege, set and key, as a start has one copy.
  typedef logic [2+SET_WIDTH+KEY_WIDTH-1:0] copy_id_t;

  typedef struct packed {
    logic valid;
    logic hidden;
    logic cont;
    copy_id_t own;
    copy_id_t next;
  } shadow_t;

  copy_e copy_state[copy_id_t];
  bit looked_up[copy_id_t];
  shadow_t shadow[UOPC_SETS][UOPC_WAYS];

  // +uopc_miss_trace prints every miss with its cause and every block end
  // with the fill decision.
  bit trace_on;
  longint unsigned cycle;

  initial trace_on = $test$plusargs("uopc_miss_trace");

  // Reset is flopped so that the bound unit's reset lint rule sees no synchronous use of rst_n.
  logic active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  function automatic cause_e classify(input copy_id_t id);
    if (copy_state.exists(id)) begin
      case (copy_state[id])
        COPY_BYPASSED: return CAUSE_BYPASSED;
        COPY_REPLACED: return CAUSE_REPLACED;
        COPY_REMOVED: return CAUSE_REMOVED;
        default: return CAUSE_OTHER_END;
      endcase
    end
    if (looked_up.exists(id)) return CAUSE_NOT_FILLED;
    return CAUSE_COLD;
  endfunction

  task automatic lose(input shadow_t line, input copy_e reason);
    if (!line.valid || line.hidden) return;
    copy_state[line.own] = reason;
    if (line.cont) copy_state[line.next] = reason;
  endtask

  // The maps are testbench state with no hardware meaning, so they are
  // updated with blocking assignments in program order.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    copy_id_t id;
    copy_id_t head_id;
    copy_id_t next_id;
    shadow_t  old_line;

    if (!active_q) begin
      copy_state.delete();
      looked_up.delete();
      for (int set = 0; set < UOPC_SETS; set++) begin
        for (int way = 0; way < UOPC_WAYS; way++) shadow[set][way] = '0;
      end
    end else begin
      // Lookup outcome
      id = {csr_priv, look_set, look_key};
      cycle++;
      if (take && !hit) begin
        cause_e cause;
        if (force_miss) cause = CAUSE_FORCED;
        else if (wait_miss) cause = CAUSE_PREDECODE;
        else if (no_lookup) cause = CAUSE_OTHER;
        else cause = classify(id);
        clw_uopc_miss(cause);
        if (trace_on)
          $display(
              "uopc miss %0d: set %0d key %h end %0d%0s cause %0s",
              cycle,
              look_set,
              look_key,
              look_end,
              look_taken ? " taken" : "",
              cause.name()
          );
      end
      if (trace_on && any_eob)
        $display(
            "uopc eob %0d: pc %h count %0d bad %0b fill_ok %0b push_ok %0b push %0b",
            cycle,
            done_pc,
            done_count,
            done_bad,
            done_fill_ok,
            push_ok,
            push
        );
      if (take && !no_lookup) looked_up[id] = 1'b1;

      // Invalidation
      // Lines that lose their valid bit other than to a line write were
      // removed by an eviction or a flush.
      for (int set = 0; set < UOPC_SETS; set++) begin
        for (int way = 0; way < UOPC_WAYS; way++) begin
          if (valid_q[set][way] && (invalidate_all || !valid_d[set][way]) &&
              !(write_valid && (set == int'(write_set)) && (clear_own[way] || (way == int'(victim))))) begin
            lose(shadow[set][way], COPY_REMOVED);
            shadow[set][way].valid = 1'b0;
          end
        end
      end

      // Line write and bypass
      head_id = {head_priv, write_set, head_key};
      next_id = {next_priv, write_set, next_key};
      if (bypass) copy_state[head_id] = COPY_BYPASSED;
      if (trace_on && (bypass || write_valid))
        $display(
            "uopc %0s %0d: set %0d key %h way %0d%0s",
            bypass ? "bypass" : "write",
            cycle,
            write_set,
            head_key,
            victim,
            merge_write ? " shared" : ""
        );
      if (write_valid) begin
        for (int way = 0; way < UOPC_WAYS; way++) begin
          if (clear_own[way]) shadow[write_set][way].valid = 1'b0;
          if (reveal[way]) shadow[write_set][way].hidden = 1'b0;
        end
        old_line = shadow[write_set][victim];
        if (old_line.valid && (old_line.own != head_id)) lose(old_line, COPY_REPLACED);
        shadow[write_set][victim] = '{
            valid: 1'b1,
            hidden: write_hidden,
            cont: merge_write,
            own: head_id,
            next: next_id
        };
        if (!write_hidden) copy_state[head_id] = COPY_FILLED;
        if (merge_write) copy_state[next_id] = COPY_FILLED;
      end
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule

bind clw_uopc clw_uopc_miss_observer u_uopc_miss_observer (
    .clk(clk),
    .rst_n(rst_n),
    .take(take),
    .hit(hit),
    .no_lookup(no_lookup),
    .force_miss(force_miss_q),
    .wait_miss((need_pd && (pd_skip || pd_carry)) || late_miss),
    .csr_priv(csr_priv),
    .look_set(look_set),
    .look_key(look_key),
    .look_taken(block.taken),
    .look_end(block.end_offset),
    .write_valid(write_valid && write_live),
    .bypass(bypass),
    .write_set(write_set),
    .victim(victim),
    .clear_own(clear_own),
    .write_hidden(write_tag.hidden),
    .reveal(reveal),
    .head_key(write_tag.key),
    .head_priv(write_tag.priv),
    .merge_write(write_tag.cont),
    .next_key({
      write_tag.key[$bits(write_tag.key)-1:5], 2'b10, 2'b00, write_tag.end_offset == 5'd16
    }),
    .next_priv(write_tag.priv),
    .any_eob(done_valid),
    .push(push),
    .push_ok(push_ok),
    .done_bad(done_bad),
    .done_fill_ok(done_fill_ok),
    .done_pc(done_pc),
    .done_count(done_count),
    .invalidate_all(invalidate_all),
    .valid_q(valid_q),
    .valid_d(valid_d)
);
