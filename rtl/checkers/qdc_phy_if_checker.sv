// Assertions for the PHY slot interface against its own launch and arrival model.
// Checkers take whole structs and read only the fields their properties need.
/* verilator lint_off UNUSEDSIGNAL */
module qdc_phy_if_checker
  import qdc_pkg::*;
#(
    parameter int unsigned EXP_DEPTH = 32
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input qdc_cfg_t                          cfg_i,
    input qdc_issue_t                        tc_issue_i        [NUM_LANE],
    input qdc_wdb_rd_t                       phy_wq_wdb_rd_o,
    input logic                              enc_phy_valid_i,
    input logic                              phy_wrdata_valid_o,
    input logic        [         SLOT_W-1:0] phy_wrdata_slot_o,
    input logic                              phy_rddata_valid_i,
    input qdc_burst_t                        phy_dec_burst_o,
    input logic                              phy_fatal_o,
    input logic                              expect_push_i,
    input logic                              expect_pop_i,
    input logic        [$clog2(EXP_DEPTH):0] expect_count_i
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

  localparam int unsigned WDB_LEAD = 3;
  localparam int unsigned CWL_MIN = 32;
  localparam int unsigned CWL_MAX = 72;
  localparam int unsigned WR_HORIZON = 10;  // (7 + 72) / 8 + 1
  localparam int unsigned RD_HORIZON = 32;
  localparam int unsigned CYCLE_SHIFT = 3;

  logic wr_event;
  logic rd_event;
  int unsigned wr_offset;
  int unsigned rd_offset;
  logic [SLOT_W-1:0] launch_slot;

  assign wr_event = tc_issue_i[LANE_COL].valid && (tc_issue_i[LANE_COL].cmd == CMD_WR);
  assign rd_event = tc_issue_i[LANE_COL].valid && (tc_issue_i[LANE_COL].cmd == CMD_RD);
  assign wr_offset = (int'(tc_issue_i[LANE_COL].slot) + int'(cfg_i.tim.cwl)) >> CYCLE_SHIFT;
  assign launch_slot = SLOT_W'(int'(tc_issue_i[LANE_COL].slot) + int'(cfg_i.tim.cwl));
  assign rd_offset = ((int'(tc_issue_i[LANE_COL].slot) + int'(cfg_i.tim.cl)) >> CYCLE_SHIFT)
                   + int'(cfg_i.tim.phy_rd_lat);

  // LAUNCH MODEL
  // Position k holds the write launched k cycles from now.
  logic [WR_HORIZON-1:0]               launch_valid_q;
  logic [WR_HORIZON-1:0][  SLOT_W-1:0] launch_slot_q;
  logic [WR_HORIZON-1:0][WQ_IDX_W-1:0] launch_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      launch_valid_q <= '0;
      launch_slot_q  <= '0;
      launch_idx_q   <= '0;
    end else begin
      launch_valid_q <= launch_valid_q >> 1;
      launch_slot_q  <= launch_slot_q >> SLOT_W;
      launch_idx_q   <= launch_idx_q >> WQ_IDX_W;
      if (wr_event && (wr_offset >= 1) && (wr_offset <= WR_HORIZON)) begin
        launch_valid_q[wr_offset-1] <= 1'b1;
        launch_slot_q[wr_offset-1]  <= launch_slot;
        launch_idx_q[wr_offset-1]   <= tc_issue_i[LANE_COL].idx;
      end
    end
  end

  // ARRIVAL MODEL
  logic [RD_HORIZON-1:0] due_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_q <= '0;
    end else begin
      due_q <= due_q >> 1;
      if (rd_event && (rd_offset >= 1) && (rd_offset <= RD_HORIZON)) begin
        due_q[rd_offset-1] <= 1'b1;
      end
    end
  end

  // CONFIGURATION RANGE
  a_cwl_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    wr_event |-> (cfg_i.tim.cwl >= TCK_W'(CWL_MIN)) && (cfg_i.tim.cwl <= TCK_W'(CWL_MAX)));

  // WRITE LAUNCH
  a_launch_collision :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) wr_event |-> !launch_valid_q[wr_offset]);

  a_wdb_read_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    phy_wq_wdb_rd_o.valid == launch_valid_q[WDB_LEAD]);

  a_wdb_read_idx :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    phy_wq_wdb_rd_o.valid |-> (phy_wq_wdb_rd_o.idx == launch_idx_q[WDB_LEAD]));

  a_launch_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) phy_wrdata_valid_o == launch_valid_q[0]);

  a_launch_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    phy_wrdata_valid_o |-> (phy_wrdata_slot_o == launch_slot_q[0]));

  a_launch_has_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) phy_wrdata_valid_o |-> enc_phy_valid_i);

  a_data_has_launch :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) enc_phy_valid_i |-> phy_wrdata_valid_o);

  // EXPECTED-READ FIFO
  a_expect_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (expect_push_i && !expect_pop_i) |-> (expect_count_i < ($clog2(
      EXP_DEPTH
  ) + 1)'(EXP_DEPTH)));

  a_expect_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) expect_pop_i |-> (expect_count_i != '0));

  a_read_horizon :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    rd_event |-> (rd_offset >= 1) && (rd_offset <= RD_HORIZON));

  // FATAL ERROR
  // Bursts count only from the first RD after reset.
  logic rd_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_seen_q <= 1'b0;
    end else if (rd_event) begin
      rd_seen_q <= 1'b1;
    end
  end

  a_fatal_on_mismatch :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (!phy_fatal_o && rd_seen_q && (phy_rddata_valid_i != due_q[0])) |=> phy_fatal_o);

  a_stale_burst_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (!rd_seen_q && !phy_fatal_o) |=> !phy_fatal_o);

  a_no_fatal_on_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (!phy_fatal_o && (phy_rddata_valid_i == due_q[0])) |=> !phy_fatal_o);

  a_fatal_sticky :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) phy_fatal_o |=> phy_fatal_o);

  a_burst_error_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    phy_dec_burst_o.valid |-> (phy_dec_burst_o.phy_error == $past(
      phy_fatal_o
  )));

  a_burst_on_arrival :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (!phy_fatal_o && phy_rddata_valid_i && due_q[0]) |=> phy_dec_burst_o.valid);

  // COVER POINTS
  c_phy_fatal :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) $rose(phy_fatal_o));

endmodule
/* verilator lint_on UNUSEDSIGNAL */
