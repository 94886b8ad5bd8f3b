// Row-hammer tracker with flat per-lane issue ports for the unit testbench.
module qdc_rh_tracker_tb
  import qdc_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       enable_i,
    input  logic [               13:0] rh_threshold_i,
    input  logic [       NUM_LANE-1:0] issue_valid_i,
    input  logic [     NUM_LANE*4-1:0] issue_cmd_i,
    input  logic [NUM_LANE*SLOT_W-1:0] issue_slot_i,
    input  logic [NUM_LANE*RANK_W-1:0] issue_rank_i,
    input  logic [  NUM_LANE*BG_W-1:0] issue_bg_i,
    input  logic [  NUM_LANE*BA_W-1:0] issue_ba_i,
    input  logic [ NUM_LANE*ROW_W-1:0] issue_row_i,
    input  logic [ NUM_LANE*COL_W-1:0] issue_col_i,
    input  logic [NUM_LANE*PART_W-1:0] issue_part_i,
    output logic [       NUM_BANK-1:0] rh_ref_rfm_pending_o
);

  qdc_cfg_t          cfg;
  qdc_issue_t        tc_issue          [NUM_LANE];
  logic       [31:0] rh_threshold_wide;

  assign rh_threshold_wide = 32'(rh_threshold_i);

  // CONFIGURATION
  always_comb begin
    cfg = '0;
    cfg.enable = enable_i;
    cfg.map.two_ranks = 1'b1;
    cfg.map.row_bits = 5'd16;
    cfg.refresh.rh_threshold = rh_threshold_wide[$bits(cfg.refresh.rh_threshold)-1:0];
  end

  // ISSUE LANES
  for (genvar lane = 0; lane < NUM_LANE; lane++) begin : g_lane
    always_comb begin
      tc_issue[lane] = '0;
      tc_issue[lane].valid = issue_valid_i[lane];
      tc_issue[lane].cmd = qdc_cmd_e'(issue_cmd_i[lane*4+:4]);
      tc_issue[lane].slot = issue_slot_i[lane*SLOT_W+:SLOT_W];
      tc_issue[lane].rank = issue_rank_i[lane*RANK_W+:RANK_W];
      tc_issue[lane].bg = issue_bg_i[lane*BG_W+:BG_W];
      tc_issue[lane].ba = issue_ba_i[lane*BA_W+:BA_W];
      tc_issue[lane].row = issue_row_i[lane*ROW_W+:ROW_W];
      tc_issue[lane].col = issue_col_i[lane*COL_W+:COL_W];
      tc_issue[lane].part = issue_part_i[lane*PART_W+:PART_W];
    end
  end

  qdc_rh_tracker u_tracker (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cfg_i               (cfg),
      .tc_issue_i          (tc_issue),
      .rh_ref_rfm_pending_o(rh_ref_rfm_pending_o)
  );

endmodule
