// Provider and alternate selection of one slot over the tagged tables.
module clw_tage_select
  import clw_pkg::*;
(
    input logic [TAGE_TABLES-1:0] hit,
    input logic [TAGE_TABLES-1:0][TAGE_CTR_WIDTH-1:0] ctr,
    input logic [TAGE_TABLES-1:0][TAGE_USEFUL_WIDTH-1:0] useful,
    input logic [1:0] base_ctr,
    input logic prefer_alternate,  // use-alternate counter is 0 or more

    output logic           [TAGE_TABLES-1:0] provider,         // one-hot or zero
    output logic           [TAGE_TABLES-1:0] alternate,        // one-hot or zero
    output logic                             provider_taken,
    output logic                             alternate_taken,
    output logic                             provider_new,
    output clw_tage_pred_t                   pred,
    output logic           [            1:0] quiet             // by outcome
);

  localparam logic [TAGE_CTR_WIDTH-1:0] CTR_MAX = 3'b011;
  localparam logic [TAGE_CTR_WIDTH-1:0] CTR_MIN = 3'b100;
  localparam logic [TAGE_USEFUL_WIDTH-1:0] USEFUL_MAX = '1;

  logic [TAGE_TABLES-1:0] rest;
  logic [TAGE_TABLES:0] above_provider;
  logic [TAGE_TABLES:0] above_alternate;
  logic has_provider;
  logic has_alternate;
  logic [TAGE_CTR_WIDTH-1:0] provider_ctr;
  logic [TAGE_CTR_WIDTH-1:0] alternate_ctr;
  logic [TAGE_USEFUL_WIDTH-1:0] provider_useful;
  logic [TAGE_CTR_WIDTH-1:0] handed_ctr;
  logic tage_taken;

  function automatic logic is_weak(logic [TAGE_CTR_WIDTH-1:0] value);
    return (value == '0) || (value == '1);
  endfunction

  // PRIORITY ENCODE
  always_comb begin
    above_provider[TAGE_TABLES]  = 1'b0;
    above_alternate[TAGE_TABLES] = 1'b0;
    for (int i = TAGE_TABLES - 1; i >= 0; i--) begin
      above_provider[i] = above_provider[i+1] || hit[i];
      provider[i] = hit[i] && !above_provider[i+1];
    end
    rest = hit & ~provider;
    for (int i = TAGE_TABLES - 1; i >= 0; i--) begin
      above_alternate[i] = above_alternate[i+1] || rest[i];
      alternate[i] = rest[i] && !above_alternate[i+1];
    end
  end

  assign has_provider  = above_provider[0];
  assign has_alternate = above_alternate[0];

  // SELECTED FIELDS
  always_comb begin
    provider_ctr = '0;
    alternate_ctr = '0;
    provider_useful = '0;
    for (int i = 0; i < TAGE_TABLES; i++) begin
      provider_ctr = provider_ctr | (ctr[i] & {TAGE_CTR_WIDTH{provider[i]}});
      alternate_ctr = alternate_ctr | (ctr[i] & {TAGE_CTR_WIDTH{alternate[i]}});
      provider_useful = provider_useful | (useful[i] & {TAGE_USEFUL_WIDTH{provider[i]}});
    end
  end

  // PREDICTIONS
  assign provider_taken = has_provider ? !provider_ctr[TAGE_CTR_WIDTH-1] : base_ctr[1];
  assign alternate_taken = has_alternate ? !alternate_ctr[TAGE_CTR_WIDTH-1] : base_ctr[1];
  assign provider_new = has_provider && (provider_useful == '0) && is_weak(provider_ctr);
  assign tage_taken = (provider_new && prefer_alternate) ? alternate_taken : provider_taken;

  // HAND-OVER
  // A base counter b is handed on as b - 2.
  assign handed_ctr = has_provider ? provider_ctr : {!base_ctr[1], !base_ctr[1], base_ctr[0]};

  always_comb begin
    pred.taken = tage_taken;
    pred.ctr = handed_ctr;
    pred.weak_ctr = is_weak(handed_ctr);
    if (!has_provider) pred.conf = 2'd0;
    else if (is_weak(provider_ctr)) pred.conf = 2'd1;
    else if ((provider_ctr == CTR_MAX) || (provider_ctr == CTR_MIN)) pred.conf = 2'd3;
    else pred.conf = 2'd2;
  end

  // UPDATE WOULD CHANGE NOTHING
  // A new provider always steps its weak counter, so the use-alternate
  // counter never moves without a table change.
  always_comb begin
    for (int t = 0; t < 2; t++) begin
      logic outcome;
      logic provider_step;
      logic useful_step;
      logic alternate_step;
      logic allocate;
      outcome = 1'(t);
      provider_step = has_provider && (provider_ctr != (outcome ? CTR_MAX : CTR_MIN));
      useful_step = has_provider && (provider_taken != alternate_taken) &&
          (provider_useful != ((provider_taken == outcome) ? USEFUL_MAX : '0));
      alternate_step = has_alternate && (provider_useful == '0) &&
          (alternate_ctr != (outcome ? CTR_MAX : CTR_MIN));
      allocate = (tage_taken != outcome) && !provider[TAGE_TABLES-1];
      quiet[t] = !(provider_step || useful_step || alternate_step || allocate);
    end
  end

endmodule
