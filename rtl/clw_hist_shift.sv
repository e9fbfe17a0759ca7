// History checkpoint after one taken transfer.
module clw_hist_shift
  import clw_pkg::*;
(
    input  clw_hist_ckpt_t                     hist,
    input  logic           [2*TAGE_TABLES-1:0] drop,      // per table h[L-1], h[L-2]
    input  logic           [   PATH_WIDTH-1:0] branch,    // b[16:1]
    input  logic           [   PATH_WIDTH-1:0] target,    // t[16:1]
    output clw_hist_ckpt_t                     hist_next
);

  localparam int unsigned HIST_LENGTH[TAGE_TABLES] = '{5, 9, 15, 25, 43, 74, 127, 218, 373, 640};
  localparam int unsigned TAG_WIDTH[TAGE_TABLES] = '{8, 8, 9, 9, 10, 10, 11, 11, 12, 12};

  logic [PATH_WIDTH-1:0] mixed;
  logic [1:0] bits;

  // NEW HISTORY BITS
  assign mixed = branch ^ target;
  assign bits[0] = ^(mixed & 16'h5555);
  assign bits[1] = ^(mixed & 16'haaaa);

  // POINTER AND PATH
  assign hist_next.ptr = hist.ptr + GHIST_PTR_WIDTH'(2);
  assign hist_next.path = {hist.path[PATH_WIDTH-2:0], 1'b0} ^ branch;
  assign hist_next.recent = {hist.recent[SC_RECENT_BITS-3:0], bits[1], bits[0]};

  // FOLDS
  for (genvar t = 0; t < TAGE_TABLES; t++) begin : g_table
    localparam int unsigned TAG0 = TAG_WIDTH[t];
    localparam int unsigned TAG1 = TAG_WIDTH[t] - 1;

    clw_fold #(
        .LENGTH(HIST_LENGTH[t]),
        .WIDTH (TAGE_INDEX_WIDTH)
    ) u_index (
        .fold     (hist.fold_index[t]),
        .drop     (drop[2*t+:2]),
        .bits     (bits),
        .fold_next(hist_next.fold_index[t])
    );

    clw_fold #(
        .LENGTH(HIST_LENGTH[t]),
        .WIDTH (TAG0)
    ) u_tag0 (
        .fold     (hist.fold_tag0[t][TAG0-1:0]),
        .drop     (drop[2*t+:2]),
        .bits     (bits),
        .fold_next(hist_next.fold_tag0[t][TAG0-1:0])
    );

    clw_fold #(
        .LENGTH(HIST_LENGTH[t]),
        .WIDTH (TAG1)
    ) u_tag1 (
        .fold     (hist.fold_tag1[t][TAG1-1:0]),
        .drop     (drop[2*t+:2]),
        .bits     (bits),
        .fold_next(hist_next.fold_tag1[t][TAG1-1:0])
    );

    // Bits above a narrow table's width stay zero.
    if (TAG0 < TAGE_TAG_MAX_WIDTH) begin : g_pad0
      assign hist_next.fold_tag0[t][TAGE_TAG_MAX_WIDTH-1:TAG0] = '0;
    end
    if (TAG1 < TAGE_TAG_MAX_WIDTH - 1) begin : g_pad1
      assign hist_next.fold_tag1[t][TAGE_TAG_MAX_WIDTH-2:TAG1] = '0;
    end
  end

endmodule
