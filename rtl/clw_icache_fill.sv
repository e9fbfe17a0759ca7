// I-cache fill and prefetch buffers and the AXI4 read master.
module clw_icache_fill
  import clw_pkg::*;
#(
    parameter  int unsigned BUFFERS         = 6,                // AXI ID is the buffer number
    localparam int unsigned BUF_IDX_WIDTH   = $clog2(BUFFERS),
    localparam int unsigned LINE_ADDR_WIDTH = PA_WIDTH - 6,
    localparam int unsigned LINE_BITS       = LINE_BYTES * 8
) (
    input logic clk,
    input logic rst_n,

    // INVALIDATION
    input logic icache_fill_fence_i,

    // ALLOCATION AND RELEASE
    input logic [BUFFERS-1:0]                      icache_fill_alloc,
    input logic [BUFFERS-1:0][LINE_ADDR_WIDTH-1:0] icache_fill_alloc_line,
    input logic [BUFFERS-1:0][                1:0] icache_fill_alloc_beat,  // sent first
    input logic [BUFFERS-1:0]                      icache_fill_written,

    // BUFFER STATE
    output logic [BUFFERS-1:0]                      fill_icache_valid,
    output logic [BUFFERS-1:0]                      fill_icache_done,
    output logic [BUFFERS-1:0]                      fill_icache_poison,
    output logic [BUFFERS-1:0]                      fill_icache_error,
    output logic [BUFFERS-1:0][LINE_ADDR_WIDTH-1:0] fill_icache_line,
    output logic [BUFFERS-1:0][      LINE_BITS-1:0] fill_icache_data,

    // AXI4 READ
    output logic                            axi_arvalid,
    input  logic                            axi_arready,
    output logic       [  AXI_ID_WIDTH-1:0] axi_arid,
    output clw_paddr_t                      axi_araddr,
    output logic       [               7:0] axi_arlen,
    output logic       [               2:0] axi_arsize,
    output logic       [               1:0] axi_arburst,
    input  logic                            axi_rvalid,
    output logic                            axi_rready,
    input  logic       [  AXI_ID_WIDTH-1:0] axi_rid,
    input  logic       [AXI_DATA_WIDTH-1:0] axi_rdata,
    input  logic       [               1:0] axi_rresp,
    input  logic                            axi_rlast
);

  localparam int unsigned BEATS = LINE_BITS / AXI_DATA_WIDTH;
  localparam logic [7:0] AXI_LEN_LINE = 8'(BEATS - 1);
  localparam logic [2:0] AXI_SIZE_16B = 3'd4;
  localparam logic [1:0] AXI_BURST_WRAP = 2'b10;

  typedef enum logic [1:0] {
    FB_FREE,
    FB_REQ,   // waiting for the AR channel
    FB_RESP,  // AR sent, beats arriving
    FB_DONE   // every beat in, waiting to be written or dropped
  } fb_state_e;

  fb_state_e [BUFFERS-1:0] fb_state_q;
  logic [BUFFERS-1:0] fb_poison_q;
  logic [BUFFERS-1:0] fb_error_q;
  logic [BUFFERS-1:0][1:0] fb_beat_q;  // next beat position in the wrap
  logic [BUFFERS-1:0][1:0] fb_count_q;
  logic [BUFFERS-1:0][LINE_ADDR_WIDTH-1:0] fb_line_q;
  logic [BUFFERS-1:0][BEATS-1:0][AXI_DATA_WIDTH-1:0] fb_data_q;

  logic ar_valid_q;
  logic [BUF_IDX_WIDTH-1:0] ar_idx_q;
  clw_paddr_t ar_addr_q;
  logic rready_q;

  logic ar_load;
  logic ar_pick_found;
  logic [BUF_IDX_WIDTH-1:0] ar_pick_idx;
  logic beat_fire;

  // AR PICK
  // The lowest waiting buffer goes first, so fill buffers go ahead of
  // prefetch buffers.
  always_comb begin
    ar_pick_found = 1'b0;
    ar_pick_idx   = '0;
    for (int unsigned k = 0; k < BUFFERS; k++) begin
      if (!ar_pick_found && fb_state_q[k] == FB_REQ) begin
        ar_pick_found = 1'b1;
        ar_pick_idx   = BUF_IDX_WIDTH'(k);
      end
    end
  end

  assign ar_load   = ar_pick_found && (!ar_valid_q || axi_arready);
  assign beat_fire = axi_rvalid && rready_q;

  // AR REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (ar_load) begin
      ar_valid_q <= 1'b1;
    end else if (axi_arready) begin
      ar_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load) begin
      ar_idx_q  <= ar_pick_idx;
      ar_addr_q <= {fb_line_q[ar_pick_idx], fb_beat_q[ar_pick_idx], 4'b0};
    end
  end

  // R READY
  // Held low through reset and raised at the first edge after release.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rready_q <= 1'b0;
    end else begin
      rready_q <= 1'b1;
    end
  end

  // BUFFER STATE
  for (genvar k = 0; k < BUFFERS; k++) begin : g_buffer
    logic alloc;
    logic beat_here;
    logic last_beat;
    logic release_now;

    assign alloc = icache_fill_alloc[k];
    assign beat_here = beat_fire && axi_rid == AXI_ID_WIDTH'(k) && fb_state_q[k] == FB_RESP;
    assign last_beat = beat_here && fb_count_q[k] == 2'(BEATS - 1);
    assign release_now = fb_state_q[k] == FB_DONE
        && (icache_fill_written[k] || fb_error_q[k] || fb_poison_q[k]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fb_state_q[k]  <= FB_FREE;
        fb_poison_q[k] <= 1'b0;
        fb_error_q[k]  <= 1'b0;
        fb_count_q[k]  <= '0;
      end else begin
        if (alloc) begin
          fb_state_q[k]  <= FB_REQ;
          fb_poison_q[k] <= icache_fill_fence_i;
          fb_error_q[k]  <= 1'b0;
          fb_count_q[k]  <= '0;
        end else begin
          if (icache_fill_fence_i && fb_state_q[k] != FB_FREE) fb_poison_q[k] <= 1'b1;

          if (ar_load && ar_pick_idx == BUF_IDX_WIDTH'(k)) fb_state_q[k] <= FB_RESP;

          if (beat_here) begin
            fb_count_q[k] <= fb_count_q[k] + 2'd1;
            if (axi_rresp != 2'b00) fb_error_q[k] <= 1'b1;
          end

          if (last_beat) fb_state_q[k] <= FB_DONE;
          if (release_now) begin
            fb_state_q[k]  <= FB_FREE;
            fb_poison_q[k] <= 1'b0;
            fb_error_q[k]  <= 1'b0;
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (alloc) begin
        fb_line_q[k] <= icache_fill_alloc_line[k];
        fb_beat_q[k] <= icache_fill_alloc_beat[k];
      end else if (beat_here) begin
        fb_beat_q[k] <= fb_beat_q[k] + 2'd1;
      end
    end

    always_ff @(posedge clk) begin
      if (beat_here) fb_data_q[k][fb_beat_q[k]] <= axi_rdata;
    end

    assign fill_icache_valid[k]  = fb_state_q[k] != FB_FREE;
    assign fill_icache_done[k]   = fb_state_q[k] == FB_DONE;
    assign fill_icache_poison[k] = fb_poison_q[k];
    assign fill_icache_error[k]  = fb_error_q[k];
    assign fill_icache_line[k]   = fb_line_q[k];
    assign fill_icache_data[k]   = fb_data_q[k];
  end

  // AXI OUTPUTS
  assign axi_arvalid = ar_valid_q;
  assign axi_arid = AXI_ID_WIDTH'(ar_idx_q);
  assign axi_araddr = ar_addr_q;
  assign axi_arlen = AXI_LEN_LINE;
  assign axi_arsize = AXI_SIZE_16B;
  assign axi_arburst = AXI_BURST_WRAP;
  assign axi_rready = rready_q;

  // The beat count ends each burst, and the bound checker holds rlast to it.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_rlast;
  assign unused_rlast = axi_rlast;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
