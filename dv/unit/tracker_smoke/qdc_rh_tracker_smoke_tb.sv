// Smoke harness for the row-hammer tracker, with the two row lanes and the maintenance lane flat.
module qdc_rh_tracker_smoke_tb
  import qdc_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                enable_i,
    input  logic [        15:0] threshold_i,    // RH_THRESHOLD field
    // row lanes
    input  logic [         1:0] act_valid_i,
    input  logic [2*RANK_W-1:0] act_rank_i,
    input  logic [  2*BG_W-1:0] act_bg_i,
    input  logic [  2*BA_W-1:0] act_ba_i,
    input  logic [ 2*ROW_W-1:0] act_row_i,
    // maintenance lane
    input  logic                maint_valid_i,
    input  logic [         3:0] maint_cmd_i,
    input  logic [  RANK_W-1:0] maint_rank_i,
    input  logic [    BA_W-1:0] maint_ba_i,
    output logic [NUM_BANK-1:0] pending_o
);

  qdc_cfg_t   cfg;
  qdc_issue_t tc_issue[NUM_LANE];

  always_comb begin
    cfg = '0;
    cfg.enable = enable_i;
    cfg.map.two_ranks = 1'b1;
    cfg.refresh.rh_threshold = threshold_i;

    for (int unsigned lane = 0; lane < NUM_LANE; lane++) begin
      tc_issue[lane] = '0;
    end
    for (int unsigned lane = 0; lane < 2; lane++) begin
      tc_issue[LANE_ROW0+lane].valid = act_valid_i[lane];
      tc_issue[LANE_ROW0+lane].cmd   = CMD_ACT;
      tc_issue[LANE_ROW0+lane].rank  = act_rank_i[lane*RANK_W+:RANK_W];
      tc_issue[LANE_ROW0+lane].bg    = act_bg_i[lane*BG_W+:BG_W];
      tc_issue[LANE_ROW0+lane].ba    = act_ba_i[lane*BA_W+:BA_W];
      tc_issue[LANE_ROW0+lane].row   = act_row_i[lane*ROW_W+:ROW_W];
    end
    tc_issue[LANE_MAINT].valid = maint_valid_i;
    tc_issue[LANE_MAINT].cmd   = qdc_cmd_e'(maint_cmd_i);
    tc_issue[LANE_MAINT].rank  = maint_rank_i;
    tc_issue[LANE_MAINT].ba    = maint_ba_i;
  end

  qdc_rh_tracker u_dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cfg_i               (cfg),
      .tc_issue_i          (tc_issue),
      .rh_ref_rfm_pending_o(pending_o)
  );

endmodule
