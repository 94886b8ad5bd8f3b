module qdc_part_order_formal
  import qdc_pkg::*;
#(
    parameter int unsigned VT_W = 32
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic [    VT_W-1:0] vt_i          [NUM_PART],
    input logic [NUM_PART-1:0] urgent_i,
    input logic [NUM_PART-1:0] vmin_member_i,
    input logic [        15:0] lag_i,
    input logic [  PART_W-1:0] anchor_i        // a partition with the smallest virtual time
);

  logic [NUM_PART-1:0][PART_W-1:0] order;
  logic [NUM_PART-1:0]             urgent_order;
  logic [    VT_W-1:0]             vmin;
  logic [NUM_PART-1:0]             lag_held;
  logic [NUM_PART-1:0]             lag_stopped;
  logic [NUM_PART-1:0]             lag_contending;

  qdc_part_order #(
      .VT_W(VT_W)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .vt_i            (vt_i),
      .urgent_i        (urgent_i),
      .vmin_member_i   (vmin_member_i),
      .lag_i           (lag_i),
      .order_o         (order),
      .urgent_o        (urgent_order),
      .vmin_o          (vmin),
      .lag_held_o      (lag_held),
      .lag_stopped_o   (lag_stopped),
      .lag_contending_o(lag_contending)
  );

  // RESET
  logic reset_seen_q = 1'b0;
  logic checking;

  always_ff @(posedge clk_i) begin
    reset_seen_q <= 1'b1;
  end

  assign checking = reset_seen_q && rst_ni;

  always_comb begin
    if (!reset_seen_q) assume (!rst_ni);
  end

  // VIRTUAL TIME RULE
  // The accounting unit clamps every virtual time into [Vmin, Vmin + VT_SPAN], a sixteenth of
  // the range, before adding at most one increment, so all of them lie within half the range
  // above the smallest. The pair compares are then a total order.
  localparam logic [VT_W-1:0] HALF = VT_W'(1) << (VT_W - 1);

  always_comb begin
    for (int p = 0; p < NUM_PART; p++) begin
      assume (vt_i[p] - vt_i[anchor_i] < HALF);
    end
  end

  // PROPERTIES
  always_ff @(posedge clk_i) begin
    if (checking) begin
      lag_hold_leaves_one : assert (lag_contending == '0 || (lag_contending & ~lag_held) != '0);
      lag_stop_within_hold : assert ((lag_stopped & ~lag_held) == '0);
    end
  end

endmodule
