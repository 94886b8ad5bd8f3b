// Owed refresh count, tREFI interval and refresh cooldown of one rank or bank set.
module qdc_refresh_owed
  import qdc_pkg::*;
#(
    parameter int unsigned STAGGER = 0,  // first interval is longer by STAGGER / 32 of tREFI
    localparam int unsigned OWED_W = 5,
    localparam int unsigned COOL_W = TRFC_W - SLOT_W + 1
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      hold_i,          // held at the start of counting
    input  logic                      active_i,        // rank or set in use
    input  logic        [TREFI_W-1:0] t_refi_i,
    input  logic        [        2:0] postpone_max_i,
    input  logic        [        2:0] pullin_max_i,
    input  logic                      refreshed_i,     // its REFab or REFsb shows on tc_issue
    input  logic                      cool_load_i,     // a refresh or RFM over its banks issued
    input  logic        [ COOL_W-1:0] cool_cycles_i,
    output logic signed [ OWED_W-1:0] owed_o,
    output logic                      urgent_o,
    output logic                      pull_ok_o,
    output logic                      cooling_o
);

  localparam int unsigned LEFT_W = TREFI_W + 1;
  localparam int unsigned TICK_LOW_W = SLOT_W + 1;
  localparam int unsigned STAGGER_SHIFT = 5;
  localparam logic signed [OWED_W-1:0] OWED_TOP = {1'b0, {(OWED_W - 1) {1'b1}}};
  localparam logic signed [OWED_W-1:0] OWED_BOTTOM = {1'b1, {(OWED_W - 1) {1'b0}}};

  // INTERVAL TIMER
  // Counts DRAM clocks to the next interval boundary. The tick cycle reloads tREFI less the clocks
  // already spent, so no fraction of a cycle is lost over many intervals.
  logic [ LEFT_W-1:0] left_q;
  logic [ LEFT_W-1:0] left_d;
  logic [ LEFT_W-1:0] first_interval;
  logic [TREFI_W-1:0] stagger_step;
  logic               tick;

  assign stagger_step = t_refi_i >> STAGGER_SHIFT;
  assign first_interval = LEFT_W'(t_refi_i) + LEFT_W'(STAGGER * 32'(stagger_step));
  assign tick = (left_q[LEFT_W-1:TICK_LOW_W] == '0) &&
      (left_q[TICK_LOW_W-1:0] <= TICK_LOW_W'(SLOTS));

  always_comb begin
    if (hold_i) begin
      left_d = first_interval;
    end else if (tick) begin
      left_d = LEFT_W'(t_refi_i) - LEFT_W'(TICK_LOW_W'(SLOTS) - left_q[TICK_LOW_W-1:0]);
    end else begin
      left_d = left_q - LEFT_W'(SLOTS);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_q <= '0;
    end else begin
      left_q <= left_d;
    end
  end

  // OWED COUNT
  // One refresh is owed when counting starts. The count saturates rather than wraps when the
  // maintenance lane is stalled for several intervals.
  logic signed [OWED_W-1:0] owed_q;
  logic signed [OWED_W-1:0] owed_d;
  logic                     owed_en;

  assign owed_en = hold_i || (tick != refreshed_i);

  always_comb begin
    if (hold_i) begin
      owed_d = active_i ? OWED_W'(1) : '0;
    end else if (tick) begin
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

  assign owed_o    = owed_q;
  assign urgent_o  = active_i && !hold_i && (owed_q > $signed({2'b00, postpone_max_i}));
  assign pull_ok_o = active_i && !hold_i && (owed_q > -$signed({2'b00, pullin_max_i}));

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
