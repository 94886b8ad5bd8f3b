module qdc_part_credit_formal
  import qdc_pkg::*;
#(
    parameter int unsigned SIZE = 4,
    parameter int unsigned RESERVE_W = 3,
    parameter int unsigned PARTS = 2
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               enable_i,
    input logic [   PARTS-1:0][RESERVE_W-1:0] reserve_i,
    input logic [   PARTS-1:0]                capped_i,
    input logic [   PARTS-1:0]                act_limited_i,
    input logic                               alloc_valid_i,
    input logic                               alloc_error_i,
    input logic [  PART_W-1:0]                alloc_part_i,
    input logic [         1:0]                release_valid_i,
    input logic [         1:0][   PART_W-1:0] release_part_i,
    input logic                               room_next_i,
    input logic                               port_open_next_i,
    input logic                               port_any_next_i
);

  localparam int unsigned SUM_W = QCOUNT_W + PART_W + 1;

  logic [PARTS-1:0] part_ready;
  logic [PARTS-1:0] part_open;
  logic [PARTS-1:0] port_ready;

  qdc_part_credit #(
      .SIZE     (SIZE),
      .RESERVE_W(RESERVE_W),
      .PARTS    (PARTS)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enable_i        (enable_i),
      .reserve_i       (reserve_i),
      .capped_i        (capped_i),
      .act_limited_i   (act_limited_i),
      .alloc_valid_i   (alloc_valid_i),
      .alloc_part_i    (alloc_part_i),
      .release_valid_i (release_valid_i),
      .release_part_i  (release_part_i),
      .room_next_i     (room_next_i),
      .port_open_next_i(port_open_next_i),
      .port_any_next_i (port_any_next_i),
      .part_ready_o    (part_ready),
      .part_open_o     (part_open),
      .port_ready_o    (port_ready)
  );

  // RESET
  logic reset_seen_q = 1'b0;
  logic running_q;

  always_ff @(posedge clk_i) begin
    reset_seen_q <= 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  always_comb begin
    if (!reset_seen_q) assume (!rst_ni);
  end

  // SHADOW OCCUPANCY
  logic [PARTS-1:0][ QCOUNT_W-1:0] held_q;
  logic [PARTS-1:0][ QCOUNT_W-1:0] released;
  logic [SUM_W-1:0]                held_total;
  logic [SUM_W-1:0]                reserve_total;
  logic [SUM_W-1:0]                term_total;
  logic [PARTS-1:0][RESERVE_W-1:0] reserve_last_q;
  logic [      1:0]                reserve_change_q;  // commits one and two cycles ago
  logic                            reserve_change;
  logic                            overcommit;
  logic                            overcommitted_q;

  always_comb begin
    held_total = '0;
    reserve_total = '0;
    term_total = '0;
    for (int unsigned part = 0; part < PARTS; part++) begin
      released[part] = '0;
      for (int unsigned port = 0; port < 2; port++) begin
        if (release_valid_i[port] && release_part_i[port] == PART_W'(part)) begin
          released[part] = released[part] + QCOUNT_W'(1);
        end
      end
      held_total = held_total + SUM_W'(held_q[part]);
      reserve_total = reserve_total + SUM_W'(reserve_i[part]);
      term_total = term_total + ((held_q[part] > QCOUNT_W'(reserve_i[part]))
                                 ? SUM_W'(held_q[part]) : SUM_W'(reserve_i[part]));
    end
  end

  // A commit that raises a reserve under occupancy may drive the pool negative. The ready
  // bits of the commit cycle and the next one were formed from the old reserves, so the
  // requests they let in count as occupancy at the commit.
  assign reserve_change = reserve_i != reserve_last_q;
  assign overcommit = (reserve_change || reserve_change_q != '0) && term_total > SUM_W'(SIZE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      reserve_last_q <= '0;
      reserve_change_q <= '0;
      overcommitted_q <= 1'b0;
    end else begin
      for (int unsigned part = 0; part < PARTS; part++) begin
        held_q[part] <= held_q[part] - released[part]
            + QCOUNT_W'(alloc_valid_i && alloc_part_i == PART_W'(part));
      end
      reserve_last_q <= reserve_i;
      reserve_change_q <= {reserve_change_q[0], reserve_change};
      if (overcommit) begin
        overcommitted_q <= 1'b1;
      end
    end
  end

  // FRONT-END RULES
  // The front end takes a request only against its partition's registered bit, the open
  // bit for an error read and the ready bit otherwise. Entries are released only by
  // requests that hold them, and room is reported only while a physical entry is free
  // after this cycle's allocation. A reserve commit that adds up past the entry count is
  // discarded, so the unit never sees one.
  always_comb begin
    if (reset_seen_q && rst_ni) begin
      if (alloc_valid_i) begin
        assume (alloc_part_i < PART_W'(PARTS));
        assume (alloc_error_i ? part_open[alloc_part_i] : part_ready[alloc_part_i]);
      end
      for (int unsigned port = 0; port < 2; port++) begin
        if (release_valid_i[port]) begin
          assume (release_part_i[port] < PART_W'(PARTS));
        end
      end
      for (int unsigned part = 0; part < PARTS; part++) begin
        assume (released[part] <= held_q[part]);
      end
      if (room_next_i) begin
        assume (held_total + SUM_W'(alloc_valid_i) < SUM_W'(SIZE));
      end
      assume (reserve_total <= SUM_W'(SIZE));
    end
  end

  // Reserves reset to zero with the register file.
  always_comb begin
    if (!rst_ni || !running_q) assume (reserve_i == '0);
  end

  // PROPERTIES
  always_ff @(posedge clk_i) begin
    if (reset_seen_q && rst_ni) begin
      credit_total_within_size : assert (held_total <= SUM_W'(SIZE));
      credit_counts_match : assert (u_dut.occupancy_q == held_q);
      credit_pool_not_negative : assert (overcommitted_q || overcommit
                                         || term_total <= SUM_W'(SIZE));
    end
  end

endmodule
