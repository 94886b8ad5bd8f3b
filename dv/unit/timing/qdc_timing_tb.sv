// Timing checker with flat ports for the unit testbench.
module qdc_timing_tb
  import qdc_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic [                $bits(qdc_cfg_t)-1:0] cfg_i,
    input  logic                                        phy_ready_i,
    input  logic                                        phy_fatal_i,
    input  logic [           $bits(qdc_col_pick_t)-1:0] sched_col_pick_i,
    input  logic [         2*$bits(qdc_row_pick_t)-1:0] sched_row_pick_i,
    input  logic [          $bits(qdc_maint_req_t)-1:0] ref_tc_maint_i,
    output logic [     NUM_LANE*$bits(qdc_issue_t)-1:0] tc_issue_o,
    output logic [NUM_BANK*$bits(qdc_bank_state_t)-1:0] tc_bank_state_o
);

  localparam int unsigned ROW_PICK_W = $bits(qdc_row_pick_t);
  localparam int unsigned ISSUE_W = $bits(qdc_issue_t);
  localparam int unsigned BANK_STATE_W = $bits(qdc_bank_state_t);

  qdc_row_pick_t   sched_row_pick[       2];
  qdc_issue_t      tc_issue      [NUM_LANE];
  qdc_bank_state_t tc_bank_state [NUM_BANK];

  // FLAT PORTS
  for (genvar pick = 0; pick < 2; pick++) begin : g_row_pick
    assign sched_row_pick[pick] = sched_row_pick_i[pick*ROW_PICK_W+:ROW_PICK_W];
  end

  for (genvar lane = 0; lane < NUM_LANE; lane++) begin : g_issue
    assign tc_issue_o[lane*ISSUE_W+:ISSUE_W] = tc_issue[lane];
  end

  for (genvar bank = 0; bank < NUM_BANK; bank++) begin : g_bank
    assign tc_bank_state_o[bank*BANK_STATE_W+:BANK_STATE_W] = tc_bank_state[bank];
  end

  // DESIGN
  qdc_timing_checker u_timing_checker (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .phy_ready_i     (phy_ready_i),
      .phy_fatal_i     (phy_fatal_i),
      .sched_col_pick_i(sched_col_pick_i),
      .sched_row_pick_i(sched_row_pick),
      .ref_tc_maint_i  (ref_tc_maint_i),
      .tc_issue_o      (tc_issue),
      .tc_bank_state_o (tc_bank_state)
  );

endmodule
