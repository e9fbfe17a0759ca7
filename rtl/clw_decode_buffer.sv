// Instruction buffer between predecode and the decoders, 16 banks of 2 rows.
module clw_decode_buffer
  import clw_pkg::*;
  import clw_decode_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic buf_clear,
    input clw_slot_count_t buf_push_count,
    input clw_pd_inst_t [PD_SLOTS-1:0] buf_push_inst,
    input logic [IBUF_COUNT_WIDTH-1:0] buf_pop_count,
    output clw_pd_select_t [DECODE_WIDTH-1:0] buf_head_select,
    output clw_pd_inst_t [DECODE_WIDTH-1:0] buf_head_inst,
    output logic [IBUF_COUNT_WIDTH-1:0] buf_count
);

  localparam int unsigned BANKS = PD_SLOTS;
  localparam int unsigned ROWS = IBUF_ENTRIES / BANKS;
  localparam int unsigned BANK_WIDTH = $clog2(BANKS);
  localparam int unsigned STAGES = BANK_WIDTH;
  localparam int unsigned POP_WIDTH = $clog2(DECODE_WIDTH + 1);

  // Entry e sits in bank e % 16, row e / 16. Slot k of a write goes to
  // entry tail + k, so a rotation by the tail's bank lines slots up with
  // banks, and a rotation by the head's bank lines banks up with lanes.
  // Both rotations are log-depth shifters rather than 16-way muxes.

  clw_pd_inst_t [ROWS-1:0][BANKS-1:0] entry_q;
  logic [IBUF_PTR_WIDTH-1:0] head_q;
  logic [IBUF_ENTRIES-1:0] head_onehot_q;  // copy of head_q for the selection fields
  logic [IBUF_COUNT_WIDTH-1:0] count_q;
  logic [IBUF_PTR_WIDTH-1:0] tail;

  assign tail = head_q + IBUF_PTR_WIDTH'(count_q);
  assign buf_count = count_q;

  // WRITE ROTATION
  clw_pd_inst_t [STAGES:0][BANKS-1:0] write_stage;
  logic [BANK_WIDTH-1:0] tail_bank;

  assign tail_bank = tail[BANK_WIDTH-1:0];
  assign write_stage[0] = buf_push_inst;

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_write_stage
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      assign write_stage[stage+1][bank] = tail_bank[stage] ?
          write_stage[stage][(bank+BANKS-(1<<stage))%BANKS] : write_stage[stage][bank];
    end
  end

  // BANK WRITES
  logic [BANKS-1:0][BANK_WIDTH-1:0] write_slot;
  logic [BANKS-1:0][BANK_WIDTH:0] write_entry;  // tail bank plus slot, the top bit is the row wrap
  logic write_enable;
  logic [BANKS-1:0] write_row;

  // Every bank is written whenever 16 entries are free, whatever the push
  // count. Slots past the count land in free entries that are written again
  // before they are read, and the enable does not wait for the count.
  assign write_enable = !buf_clear && (count_q <= IBUF_COUNT_WIDTH'(IBUF_ENTRIES - PD_SLOTS));

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_write
    assign write_slot[bank]  = BANK_WIDTH'(bank) - tail_bank;
    assign write_entry[bank] = {1'b0, tail_bank} + {1'b0, write_slot[bank]};
    assign write_row[bank]   = tail[BANK_WIDTH] ^ write_entry[bank][BANK_WIDTH];
  end

  always_ff @(posedge clk) begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (write_enable) begin
        entry_q[write_row[bank]][bank] <= write_stage[STAGES][bank];
      end
    end
  end

  // READ ROTATION
  logic [BANK_WIDTH-1:0] head_bank;
  clw_pd_inst_t [STAGES:0][BANKS-1:0] read_stage;

  assign head_bank = head_q[BANK_WIDTH-1:0];

  logic [BANKS-1:0][BANK_WIDTH:0] read_entry;  // head bank plus distance, the top bit is the row wrap

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_read_row
    assign read_entry[bank] = {1'b0, head_bank} + {1'b0, BANK_WIDTH'(bank) - head_bank};
    assign read_stage[0][bank] = entry_q[head_q[BANK_WIDTH]^read_entry[bank][BANK_WIDTH]][bank];
  end

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_read_stage
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      assign read_stage[stage+1][bank] = head_bank[stage] ?
          read_stage[stage][(bank+(1<<stage))%BANKS] : read_stage[stage][bank];
    end
  end

  for (genvar lane = 0; lane < DECODE_WIDTH; lane++) begin : g_lane
    assign buf_head_inst[lane] = read_stage[STAGES][lane];
  end

  // SELECTION FIELDS
  // The run selection loops from the head pointer back to itself within one
  // cycle, so its fields are read through a one-hot copy of the head and a
  // flat AND-OR over all 32 entries instead of the shifter.
  clw_pd_select_t [IBUF_ENTRIES-1:0] entry_select;

  for (genvar entry = 0; entry < IBUF_ENTRIES; entry++) begin : g_entry_select
    assign entry_select[entry] = '{
            hint: entry_q[entry/BANKS][entry%BANKS].hint,
            eob: entry_q[entry/BANKS][entry%BANKS].eob,
            exc_valid: entry_q[entry/BANKS][entry%BANKS].exc_valid
        };
  end

  always_comb begin
    for (int unsigned lane = 0; lane < DECODE_WIDTH; lane++) begin
      buf_head_select[lane] = '0;
      for (int unsigned entry = 0; entry < IBUF_ENTRIES; entry++) begin
        if (head_onehot_q[(entry+IBUF_ENTRIES-lane)%IBUF_ENTRIES]) begin
          buf_head_select[lane] = buf_head_select[lane] | entry_select[entry];
        end
      end
    end
  end

  // POINTERS
  logic [POP_WIDTH:0][IBUF_ENTRIES-1:0] head_rotate;
  logic [POP_WIDTH-1:0] pop;

  assign pop = POP_WIDTH'(buf_pop_count);
  assign head_rotate[0] = head_onehot_q;

  for (genvar stage = 0; stage < POP_WIDTH; stage++) begin : g_head_rotate
    localparam int unsigned STEP = 1 << stage;
    assign head_rotate[stage+1] = pop[stage] ?
        {head_rotate[stage][IBUF_ENTRIES-1-STEP:0], head_rotate[stage][IBUF_ENTRIES-1-:STEP]} :
        head_rotate[stage];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
      head_onehot_q <= IBUF_ENTRIES'(1);
      count_q <= '0;
    end else if (buf_clear) begin
      head_q <= '0;
      head_onehot_q <= IBUF_ENTRIES'(1);
      count_q <= '0;
    end else begin
      head_q <= head_q + IBUF_PTR_WIDTH'(buf_pop_count);
      head_onehot_q <= head_rotate[POP_WIDTH];
      count_q <= count_q - buf_pop_count + IBUF_COUNT_WIDTH'(buf_push_count);
    end
  end

endmodule
