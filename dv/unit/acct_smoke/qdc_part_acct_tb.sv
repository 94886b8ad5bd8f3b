// Testbench top for the partition accounting unit with flat ports for cocotb.
module qdc_part_acct_tb
  import qdc_pkg::*;
#(
    parameter int unsigned VT_W = 24
) (
    input logic clk,
    input logic rst_ni,
    input logic init_done,

    input logic [19:0] window_len,
    input logic [19:0] act_window,
    input logic [ 7:0] act_cost,
    input logic [ 7:0] pre_cost,

    input logic [NUM_PART*4-1:0] weight,
    input logic [NUM_PART*7-1:0] floor_pct,
    input logic [NUM_PART*7-1:0] ceil_pct,
    input logic [NUM_PART*8-1:0] act_limit,
    input logic [  NUM_PART-1:0] backlogged,

    input logic                col_valid,
    input logic                col_write,
    input logic                col_scrub,
    input logic [  PART_W-1:0] col_part,
    input logic [         1:0] row_valid,
    input logic [         1:0] row_act,      // 1 ACT, 0 PRE
    input logic [         1:0] row_charged,
    input logic [2*PART_W-1:0] row_part,

    output logic                       window_end,
    output logic [NUM_PART*PART_W-1:0] order,
    output logic [       NUM_PART-1:0] urgent,
    output logic [       NUM_PART-1:0] capped,
    output logic [       NUM_PART-1:0] act_limited
);

  qdc_cfg_t         cfg;
  qdc_part_cfg_t    part_cfg   [NUM_PART];
  qdc_issue_t       issue      [NUM_LANE];
  qdc_sched_entry_t rq_entry   [RQ_DEPTH];
  qdc_sched_entry_t wq_entry   [WQ_DEPTH];
  qdc_part_order_t  part_order;

  // CONFIGURATION
  always_comb begin
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.acct.window_len = window_len;
    cfg.acct.act_window = act_window;
    cfg.acct.act_cost = act_cost;
    cfg.acct.pre_cost = pre_cost;
    for (int p = 0; p < NUM_PART; p++) begin
      part_cfg[p] = '{
          weight: weight[4*p+:4],
          floor_pct: floor_pct[7*p+:7],
          ceil_pct: ceil_pct[7*p+:7],
          reserve: '0,
          act_limit: act_limit[8*p+:8]
      };
    end
  end

  // ISSUE LANES
  always_comb begin
    for (int lane = 0; lane < NUM_LANE; lane++) begin
      issue[lane] = '0;
    end
    issue[LANE_COL].valid = col_valid;
    issue[LANE_COL].cmd = col_write ? CMD_WR : CMD_RD;
    issue[LANE_COL].write = col_write;
    issue[LANE_COL].part = col_part;
    issue[LANE_COL].tag.kind = col_scrub ? RTAG_SCRUB : RTAG_HOST;
    for (int row = 0; row < 2; row++) begin
      issue[LANE_ROW0+row].valid = row_valid[row];
      issue[LANE_ROW0+row].cmd = row_act[row] ? CMD_ACT : CMD_PRE;
      issue[LANE_ROW0+row].charged = row_charged[row];
      issue[LANE_ROW0+row].part = row_part[PART_W*row+:PART_W];
    end
  end

  // QUEUE ENTRIES
  always_comb begin
    for (int j = 0; j < RQ_DEPTH; j++) begin
      rq_entry[j] = '0;
      if (j < NUM_PART) begin
        rq_entry[j].valid = backlogged[j];
        rq_entry[j].part  = PART_W'(j);
      end
    end
    for (int j = 0; j < WQ_DEPTH; j++) begin
      wq_entry[j] = '0;
    end
  end

  qdc_part_acct #(
      .VT_W(VT_W)
  ) u_part_acct (
      .clk_i                  (clk),
      .rst_ni                 (rst_ni),
      .cfg_i                  (cfg),
      .part_cfg_i             (part_cfg),
      .tc_issue_i             (issue),
      .rq_sched_entry_i       (rq_entry),
      .wq_sched_entry_i       (wq_entry),
      .sched_acct_write_mode_i(1'b0),
      .ref_acct_block_i       ('0),
      .ref_acct_init_done_i   (init_done),
      .acct_regs_window_end_o (window_end),
      .acct_part_order_o      (part_order)
  );

  assign order       = part_order.order;
  assign urgent      = part_order.urgent;
  assign capped      = part_order.capped;
  assign act_limited = part_order.act_limited;

endmodule
