// Partition accounting unit with flat ports for the testbench.
module qdc_part_acct_tb
  import qdc_pkg::*;
#(
    parameter int unsigned VT_W = 32
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       init_done_i,
    // accounting registers
    input  logic [               19:0] window_len_i,
    input  logic [               19:0] act_window_i,
    input  logic [                7:0] act_cost_i,
    input  logic [                7:0] pre_cost_i,
    input  logic [    NUM_PART*32-1:0] part_cfg_i,       // PART_CFG register words
    // issued commands per lane
    input  logic [       NUM_LANE-1:0] issue_valid_i,
    input  logic [     NUM_LANE*4-1:0] issue_cmd_i,
    input  logic [NUM_LANE*PART_W-1:0] issue_part_i,
    input  logic [       NUM_LANE-1:0] issue_charged_i,
    input  logic [       NUM_LANE-1:0] issue_scrub_i,
    // queue entries waiting for a command
    input  logic [       RQ_DEPTH-1:0] rq_valid_i,
    input  logic [RQ_DEPTH*PART_W-1:0] rq_part_i,
    input  logic [       WQ_DEPTH-1:0] wq_valid_i,
    input  logic [WQ_DEPTH*PART_W-1:0] wq_part_i,
    // order
    output logic                       window_end_o,
    output logic [NUM_PART*PART_W-1:0] order_o,
    output logic [       NUM_PART-1:0] urgent_o,
    output logic [       NUM_PART-1:0] capped_o,
    output logic [       NUM_PART-1:0] act_limited_o
);

  qdc_cfg_t cfg;
  qdc_part_cfg_t part_cfg[NUM_PART];
  qdc_issue_t tc_issue[NUM_LANE];
  qdc_sched_entry_t rq_sched_entry[RQ_DEPTH];
  qdc_sched_entry_t wq_sched_entry[WQ_DEPTH];
  qdc_part_order_t part_order;

  // CONFIGURATION
  always_comb begin
    cfg                 = '0;
    cfg.enable          = 1'b1;
    cfg.acct.window_len = window_len_i;
    cfg.acct.act_window = act_window_i;
    cfg.acct.act_cost   = act_cost_i;
    cfg.acct.pre_cost   = pre_cost_i;
  end

  for (genvar part = 0; part < NUM_PART; part++) begin : g_part_cfg
    assign part_cfg[part].weight    = part_cfg_i[part*32+0+:4];
    assign part_cfg[part].floor_pct = part_cfg_i[part*32+4+:7];
    assign part_cfg[part].ceil_pct  = part_cfg_i[part*32+11+:7];
    assign part_cfg[part].reserve   = part_cfg_i[part*32+18+:6];
    assign part_cfg[part].act_limit = part_cfg_i[part*32+24+:8];
  end

  // ISSUED COMMANDS
  for (genvar lane = 0; lane < NUM_LANE; lane++) begin : g_issue
    always_comb begin
      tc_issue[lane]          = '0;
      tc_issue[lane].valid    = issue_valid_i[lane];
      tc_issue[lane].cmd      = qdc_cmd_e'(issue_cmd_i[lane*4+:4]);
      tc_issue[lane].part     = issue_part_i[lane*PART_W+:PART_W];
      tc_issue[lane].charged  = issue_charged_i[lane];
      tc_issue[lane].tag.kind = issue_scrub_i[lane] ? RTAG_SCRUB : RTAG_HOST;
    end
  end

  // QUEUE ENTRIES
  for (genvar entry = 0; entry < RQ_DEPTH; entry++) begin : g_rq
    always_comb begin
      rq_sched_entry[entry]       = '0;
      rq_sched_entry[entry].valid = rq_valid_i[entry];
      rq_sched_entry[entry].part  = rq_part_i[entry*PART_W+:PART_W];
    end
  end

  for (genvar entry = 0; entry < WQ_DEPTH; entry++) begin : g_wq
    always_comb begin
      wq_sched_entry[entry]       = '0;
      wq_sched_entry[entry].valid = wq_valid_i[entry];
      wq_sched_entry[entry].part  = wq_part_i[entry*PART_W+:PART_W];
    end
  end

  // UNIT
  qdc_part_acct #(
      .VT_W(VT_W)
  ) u_acct (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .cfg_i                  (cfg),
      .part_cfg_i             (part_cfg),
      .ref_acct_init_done_i   (init_done_i),
      .tc_issue_i             (tc_issue),
      .rq_sched_entry_i       (rq_sched_entry),
      .wq_sched_entry_i       (wq_sched_entry),
      .sched_acct_write_mode_i(1'b0),
      .ref_acct_block_i       ('0),
      .acct_regs_window_end_o (window_end_o),
      .acct_part_order_o      (part_order)
  );

  // ORDER
  assign order_o       = part_order.order;
  assign urgent_o      = part_order.urgent;
  assign capped_o      = part_order.capped;
  assign act_limited_o = part_order.act_limited;

endmodule
