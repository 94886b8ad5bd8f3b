// Partition order and smallest virtual time from a registered "goes before" matrix.
module qdc_part_order
  import qdc_pkg::*;
#(
    parameter int unsigned VT_W = 32
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [VT_W-1:0] vt_i[NUM_PART],
    input logic [NUM_PART-1:0] urgent_i,
    input logic [NUM_PART-1:0] vmin_member_i,  // contending partitions
    input logic [15:0] lag_i,
    output logic [NUM_PART-1:0][PART_W-1:0] order_o,
    output logic [NUM_PART-1:0] urgent_o,  // the urgent bits the order was built from
    output logic [VT_W-1:0] vmin_o,
    output logic [NUM_PART-1:0] lag_held_o,
    output logic [NUM_PART-1:0] lag_stopped_o,
    output logic [NUM_PART-1:0] lag_contending_o  // the set lag_held_o was built from
);

  localparam int unsigned COUNT_W = PART_W + 1;
  localparam int unsigned LAG_W = (VT_W > 29) ? VT_W : 29;

  function automatic logic [NUM_PART-1:0][NUM_PART-1:0] number_order();
    logic [NUM_PART-1:0][NUM_PART-1:0] first;
    for (int p = 0; p < NUM_PART; p++) begin
      for (int q = 0; q < NUM_PART; q++) begin
        first[p][q] = p < q;
      end
    end
    return first;
  endfunction

  // PAIR COMPARES
  // Virtual times are compared as signed differences, so the order holds across a wrap
  // while every live value stays within half the range of the others.
  logic [NUM_PART-1:0][NUM_PART-1:0] vt_first;  // [p][q]: p has the smaller virtual time, ties by number
  logic [NUM_PART-1:0][NUM_PART-1:0] goes_before;  // [p][q]: p is served before q

  always_comb begin
    vt_first = '0;
    for (int p = 0; p < NUM_PART; p++) begin
      for (int q = p + 1; q < NUM_PART; q++) begin
        logic [VT_W-1:0] difference;
        difference = vt_i[q] - vt_i[p];
        vt_first[p][q] = !difference[VT_W-1];
        vt_first[q][p] = difference[VT_W-1];
      end
    end

    goes_before = '0;
    for (int p = 0; p < NUM_PART; p++) begin
      for (int q = 0; q < NUM_PART; q++) begin
        if (p != q) begin
          goes_before[p][q] = (urgent_i[p] != urgent_i[q]) ? urgent_i[p] : vt_first[p][q];
        end
      end
    end
  end

  // MATRIX FLOPS
  // Reset to the order by partition number, so the order vector is a permutation from the start.
  localparam logic [NUM_PART-1:0][NUM_PART-1:0] NUMBER_ORDER = number_order();

  logic [NUM_PART-1:0][NUM_PART-1:0] vt_first_q;
  logic [NUM_PART-1:0][NUM_PART-1:0] goes_before_q;
  logic [NUM_PART-1:0]               urgent_q;
  logic [NUM_PART-1:0]               vmin_member_q;
  logic [    VT_W-1:0]               vt_q          [NUM_PART];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vt_first_q    <= NUMBER_ORDER;
      goes_before_q <= NUMBER_ORDER;
      urgent_q      <= '0;
      vmin_member_q <= '0;
      vt_q          <= '{default: '0};
    end else begin
      vt_first_q    <= vt_first;
      goes_before_q <= goes_before;
      urgent_q      <= urgent_i;
      vmin_member_q <= vmin_member_i;
      vt_q          <= vt_i;
    end
  end

  // POSITIONS
  logic [NUM_PART-1:0][PART_W-1:0] position;
  logic [NUM_PART-1:0][PART_W-1:0] order;

  always_comb begin
    for (int p = 0; p < NUM_PART; p++) begin
      logic [COUNT_W-1:0] count;
      count = '0;
      for (int q = 0; q < NUM_PART; q++) begin
        count = count + COUNT_W'(goes_before_q[q][p]);
      end
      position[p] = count[PART_W-1:0];
    end

    order = '0;
    for (int k = 0; k < NUM_PART; k++) begin
      for (int p = 0; p < NUM_PART; p++) begin
        order[k] |= (position[p] == PART_W'(k)) ? PART_W'(p) : '0;
      end
    end
  end

  // SMALLEST VIRTUAL TIME
  logic [NUM_PART-1:0] vmin_onehot;
  logic [    VT_W-1:0] vmin;

  always_comb begin
    vmin = '0;
    for (int p = 0; p < NUM_PART; p++) begin
      logic beaten;
      beaten = 1'b0;
      for (int q = 0; q < NUM_PART; q++) begin
        beaten |= (q != p) && vmin_member_q[q] && vt_first_q[q][p];
      end
      vmin_onehot[p] = vmin_member_q[p] && !beaten;
      vmin |= vmin_onehot[p] ? vt_q[p] : '0;
    end
  end

  // ORDER FLOPS
  logic [NUM_PART-1:0][PART_W-1:0] order_q;
  logic [NUM_PART-1:0]             urgent_order_q;
  logic [    VT_W-1:0]             vmin_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < NUM_PART; k++) begin
        order_q[k] <= PART_W'(k);
      end
      urgent_order_q <= '0;
      vmin_q         <= '0;
    end else begin
      order_q        <= order;
      urgent_order_q <= urgent_q;
      if (|vmin_member_q) begin
        vmin_q <= vmin;
      end
    end
  end

  assign order_o  = order_q;
  assign urgent_o = urgent_order_q;
  assign vmin_o   = vmin_q;

  // LAG HOLD
  // The partition that set Vmin is left out by name rather than by compare, because its
  // virtual time may have moved past the limit since the minimum was taken.
  logic [NUM_PART-1:0] lag_onehot_q;
  logic [NUM_PART-1:0] lag_contending_q;
  logic [   LAG_W-1:0] lag_limit;
  logic [   LAG_W-1:0] stop_limit;  // 2 x LAG
  logic [NUM_PART-1:0] lag_held;
  logic [NUM_PART-1:0] lag_stopped;
  logic [NUM_PART-1:0] lag_held_q;
  logic [NUM_PART-1:0] lag_stopped_q;
  logic [NUM_PART-1:0] lag_contending_out_q;

  assign lag_limit  = LAG_W'({lag_i, 12'h000});
  assign stop_limit = LAG_W'({lag_i, 13'h0000});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lag_onehot_q     <= '0;
      lag_contending_q <= '0;
    end else begin
      lag_onehot_q     <= vmin_onehot;
      lag_contending_q <= vmin_member_q;
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PART; p++) begin
      logic [VT_W-1:0] offset;
      offset = vt_q[p] - vmin_q;
      lag_held[p] = (lag_i != '0) && (|lag_contending_q) && !urgent_q[p] && !lag_onehot_q[p]
          && !offset[VT_W-1] && (LAG_W'(offset) > lag_limit);
      lag_stopped[p] = lag_held[p] && (LAG_W'(offset) > stop_limit);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lag_held_q           <= '0;
      lag_stopped_q        <= '0;
      lag_contending_out_q <= '0;
    end else begin
      lag_held_q           <= lag_held;
      lag_stopped_q        <= lag_stopped;
      lag_contending_out_q <= lag_contending_q;
    end
  end

  assign lag_held_o       = lag_held_q;
  assign lag_stopped_o    = lag_stopped_q;
  assign lag_contending_o = lag_contending_out_q;

endmodule
