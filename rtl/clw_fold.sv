// Folded-history register after two history bits are shifted in.
module clw_fold #(
    parameter int unsigned LENGTH = 5,
    parameter int unsigned WIDTH  = 11
) (
    input  logic [WIDTH-1:0] fold,
    input  logic [      1:0] drop,      // h[L-1], h[L-2]
    input  logic [      1:0] bits,      // g1, g0
    output logic [WIDTH-1:0] fold_next
);

  localparam int unsigned OLDEST = (LENGTH - 1) % WIDTH;
  localparam int unsigned SECOND = (LENGTH - 2) % WIDTH;

  logic [WIDTH-1:0] trimmed;

  // REMOVE THE TWO OLDEST BITS
  always_comb begin
    trimmed = fold;
    trimmed[OLDEST] = trimmed[OLDEST] ^ drop[1];
    trimmed[SECOND] = trimmed[SECOND] ^ drop[0];
  end

  // ROTATE LEFT BY TWO, ADD THE NEW BITS
  assign fold_next = {trimmed[WIDTH-3:0], trimmed[WIDTH-1:WIDTH-2]} ^ {{(WIDTH - 2) {1'b0}}, bits};

endmodule
