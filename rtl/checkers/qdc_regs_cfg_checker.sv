// Assertions for the configuration bank: locked timing, field ranges and partition settings.
module qdc_regs_cfg_checker
  import qdc_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    // Only the fields with range rules are checked here.
    /* verilator lint_off UNUSEDSIGNAL */
    input qdc_cfg_t            cfg_o,
    /* verilator lint_on UNUSEDSIGNAL */
    input qdc_part_cfg_t       part_cfg_o   [NUM_PART],
    input qdc_part_cfg_t       part_staged_q[NUM_PART],
    input logic          [9:0] reserve_sum_q
);

  // START OF CHECKS
  // Every variable, the ports of this checker included, starts from a random
  // value, so a clock edge can be seen before the testbench drives the reset.
  // Checks start after the first clock edge in reset.
  logic checks_on;

  initial checks_on = 1'b0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checks_on <= 1'b1;
    end
  end

  localparam int unsigned RESERVE_SUM_W = 10;
  localparam int unsigned RESERVE_SUM_MAX = RQ_HOST;

  // CONFIGURATION
  a_timing_locked_while_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) (cfg_o.enable && $past(
      cfg_o.enable
  )) |-> $stable(
      cfg_o.tim
  ) && $stable(
      cfg_o.map
  ));

  a_cl_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (cfg_o.tim.cl >= 8'd32) && (cfg_o.tim.cl <= 8'd80) && (cfg_o.tim.cwl >= 8'd32) &&
        (cfg_o.tim.cwl <= 8'd72));

  a_row_bits_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (cfg_o.map.row_bits >= 5'(ROW_BITS_MIN)) && (cfg_o.map.row_bits <= 5'(ROW_W)));

  // PARTITIONS
  logic [RESERVE_SUM_W-1:0] active_reserve_sum;
  logic [RESERVE_SUM_W-1:0] staged_reserve_sum;

  always_comb begin
    active_reserve_sum = '0;
    staged_reserve_sum = '0;
    for (int part = 0; part < NUM_PART; part++) begin
      active_reserve_sum = active_reserve_sum + RESERVE_SUM_W'(part_cfg_o[part].reserve);
      staged_reserve_sum = staged_reserve_sum + RESERVE_SUM_W'(part_staged_q[part].reserve);
    end
  end

  a_reserve_sum_tracks_staged :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) reserve_sum_q == staged_reserve_sum);

  a_active_reserves_fit :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    active_reserve_sum <= RESERVE_SUM_W'(RESERVE_SUM_MAX));

  for (genvar part = 0; part < NUM_PART; part++) begin : gen_floor
    a_active_floor_within_ceiling :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      part_cfg_o[part].floor_pct <= part_cfg_o[part].ceil_pct);
  end

endmodule
