// Owed refresh count and refresh cooldown of one rank or bank set.
module qdc_refresh_owed
  import qdc_pkg::*;
#(
    localparam int unsigned OWED_W = 5,
    localparam int unsigned COOL_W = TRFC_W - SLOT_W + 1
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     hold_i,          // held at the start of counting
    input  logic                     active_i,        // rank or set in use
    input  logic                     tick_i,          // tREFI boundary
    input  logic                     slot_reached_i,  // its own slot in the interval has come
    input  logic        [       2:0] postpone_max_i,
    input  logic        [       2:0] pullin_max_i,
    input  logic                     refreshed_i,     // its REFab or REFsb shows on tc_issue
    input  logic                     cool_load_i,     // a refresh or RFM over its banks issued
    input  logic        [COOL_W-1:0] cool_cycles_i,
    output logic signed [OWED_W-1:0] owed_o,
    output logic                     urgent_o,
    output logic                     at_budget_o,
    output logic                     pull_ok_o,
    output logic                     cooling_o
);

  localparam logic signed [OWED_W-1:0] OWED_TOP = {1'b0, {(OWED_W - 1) {1'b1}}};
  localparam logic signed [OWED_W-1:0] OWED_BOTTOM = {1'b1, {(OWED_W - 1) {1'b0}}};

  // OWED COUNT
  // One refresh is owed when counting starts. The count saturates rather than wraps when the
  // maintenance lane is stalled for several intervals.
  logic signed [OWED_W-1:0] owed_q;
  logic signed [OWED_W-1:0] owed_d;
  logic signed [OWED_W-1:0] postpone_limit;
  logic signed [OWED_W-1:0] pullin_limit;
  logic                     owed_en;
  logic                     counting;

  assign owed_en = hold_i || (tick_i != refreshed_i);

  always_comb begin
    if (hold_i) begin
      owed_d = active_i ? OWED_W'(1) : '0;
    end else if (tick_i) begin
      owed_d = (owed_q == OWED_TOP) ? owed_q : owed_q + OWED_W'(1);
    end else begin
      owed_d = (owed_q == OWED_BOTTOM) ? owed_q : owed_q - OWED_W'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else if (owed_en) begin
      owed_q <= owed_d;
    end
  end

  // Under load a unit is refreshed at its own slot once its count has reached the budget, so the
  // units of a rank do not all turn urgent at the same boundary.
  assign counting = active_i && !hold_i;
  assign postpone_limit = $signed({2'b00, postpone_max_i});
  assign pullin_limit = -$signed({2'b00, pullin_max_i});

  assign owed_o = owed_q;
  assign urgent_o = counting && (owed_q > postpone_limit);
  assign at_budget_o = counting && slot_reached_i && (postpone_max_i != '0) &&
      (owed_q == postpone_limit);
  assign pull_ok_o = counting && (owed_q > pullin_limit);

  // COOLDOWN
  // A refresh that is not urgent waits until the previous refresh or RFM over the same banks has
  // finished, so that it does not hold the maintenance lane for tRFC ahead of other banks.
  logic [COOL_W-1:0] cool_q;
  logic              cool_en;

  assign cool_en = hold_i || cool_load_i || (cool_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cool_q <= '0;
    end else if (cool_en) begin
      if (hold_i) begin
        cool_q <= '0;
      end else if (cool_load_i) begin
        cool_q <= cool_cycles_i;
      end else begin
        cool_q <= cool_q - 1'b1;
      end
    end
  end

  assign cooling_o = (cool_q != '0);

endmodule
