// PHY slot interface: command lanes, write launch and read capture.
module qdc_phy_if
  import qdc_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // Only the CL, CWL and read latency fields are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  qdc_cfg_t                                    cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  qdc_issue_t                                  tc_issue_i        [NUM_LANE],
    // command lanes
    output logic        [                 NUM_LANE-1:0] phy_cmd_valid_o,
    output logic        [          NUM_LANE*SLOT_W-1:0] phy_cmd_slot_o,
    output logic        [NUM_LANE*$bits(qdc_cmd_e)-1:0] phy_cmd_code_o,
    output logic        [          NUM_LANE*RANK_W-1:0] phy_cmd_rank_o,
    output logic        [            NUM_LANE*BG_W-1:0] phy_cmd_bg_o,
    output logic        [            NUM_LANE*BA_W-1:0] phy_cmd_ba_o,
    output logic        [           NUM_LANE*ROW_W-1:0] phy_cmd_row_o,
    output logic        [      NUM_LANE*DRAM_COL_W-1:0] phy_cmd_col_o,
    output logic        [                 NUM_LANE-1:0] phy_cmd_ap_o,
    // write launch
    output qdc_wdb_rd_t                                 phy_wq_wdb_rd_o,
    // The encoder valid is read only by the bound checker, which proves every launch carries data.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                        enc_phy_valid_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [                  BURST_W-1:0] enc_phy_burst_i,
    output logic                                        phy_wrdata_valid_o,
    output logic        [                   SLOT_W-1:0] phy_wrdata_slot_o,
    output logic        [                  BURST_W-1:0] phy_wrdata_o,
    // read capture
    input  logic                                        phy_rddata_valid_i,
    input  logic        [                  BURST_W-1:0] phy_rddata_i,
    output qdc_burst_t                                  phy_dec_burst_o,
    output logic                                        phy_fatal_o
);

  localparam int unsigned CMD_W = $bits(qdc_cmd_e);
  localparam int unsigned COL_LOW_W = DRAM_COL_W - COL_W;
  localparam int unsigned LAT_CYCLE_W = TCK_W - SLOT_W;

  // COMMAND LANES
  always_comb begin
    for (int unsigned lane = 0; lane < NUM_LANE; lane++) begin
      phy_cmd_valid_o[lane]                      = tc_issue_i[lane].valid;
      phy_cmd_slot_o[lane*SLOT_W+:SLOT_W]        = tc_issue_i[lane].slot;
      phy_cmd_code_o[lane*CMD_W+:CMD_W]          = tc_issue_i[lane].cmd;
      phy_cmd_rank_o[lane*RANK_W+:RANK_W]        = tc_issue_i[lane].rank;
      phy_cmd_bg_o[lane*BG_W+:BG_W]              = tc_issue_i[lane].bg;
      phy_cmd_ba_o[lane*BA_W+:BA_W]              = tc_issue_i[lane].ba;
      phy_cmd_row_o[lane*ROW_W+:ROW_W]           = tc_issue_i[lane].row;
      phy_cmd_col_o[lane*DRAM_COL_W+:DRAM_COL_W] = {tc_issue_i[lane].col, COL_LOW_W'(0)};
      phy_cmd_ap_o[lane]                         = tc_issue_i[lane].ap;
    end
  end

  // COLUMN EVENTS
  logic wr_event;
  logic rd_event;

  assign wr_event = tc_issue_i[LANE_COL].valid && (tc_issue_i[LANE_COL].cmd == CMD_WR);
  assign rd_event = tc_issue_i[LANE_COL].valid && (tc_issue_i[LANE_COL].cmd == CMD_RD);

  // WRITE LAUNCH
  // A WR at slot s of cycle n launches in cycle n + (s + CWL) / 8. The write data buffer is read
  // WDB_LEAD cycles before that, so its request flop loads WDB_LEAD + 1 cycles before the launch.
  localparam int unsigned WDB_LEAD = 3;
  localparam int unsigned CWL_MAX = 72;
  localparam int unsigned LAUNCH_MAX = (SLOTS - 1 + CWL_MAX) / SLOTS;
  localparam int unsigned WHEEL_DEPTH = LAUNCH_MAX - (WDB_LEAD + 1);

  typedef struct packed {
    logic                valid;
    logic [WQ_IDX_W-1:0] idx;
    logic [SLOT_W-1:0]   slot;
  } launch_t;

  logic    [     SLOT_W:0] wr_slot_sum;
  logic    [LAT_CYCLE_W:0] wr_launch_cycles;
  logic    [LAT_CYCLE_W:0] wr_wheel_offset;  // cycles from now until the request flop loads
  launch_t                 wr_launch;

  assign wr_slot_sum = {1'b0, tc_issue_i[LANE_COL].slot} + {1'b0, cfg_i.tim.cwl[SLOT_W-1:0]};
  assign wr_launch_cycles = {1'b0, cfg_i.tim.cwl[TCK_W-1:SLOT_W]} +
      {{LAT_CYCLE_W{1'b0}}, wr_slot_sum[SLOT_W]};
  assign wr_wheel_offset = wr_launch_cycles - (LAT_CYCLE_W + 1)'(WDB_LEAD + 1);

  assign wr_launch.valid = wr_event;
  assign wr_launch.idx = tc_issue_i[LANE_COL].idx;
  assign wr_launch.slot = wr_slot_sum[SLOT_W-1:0];

  // Launch wheel: entry i loads the request flop i + 1 cycles from now.
  launch_t [WHEEL_DEPTH-1:0] wheel_q;
  launch_t [WHEEL_DEPTH-1:0] wheel_d;
  launch_t                   wdb_load;

  always_comb begin
    for (int unsigned pos = 0; pos < WHEEL_DEPTH; pos++) begin
      wheel_d[pos] = (pos + 1 < WHEEL_DEPTH) ? wheel_q[pos+1] : '0;
      if (wr_event && (wr_wheel_offset == (LAT_CYCLE_W + 1)'(pos + 1))) begin
        wheel_d[pos] = wr_launch;
      end
    end
    wdb_load = wheel_q[0];
    if (wr_event && (wr_wheel_offset == '0)) begin
      wdb_load = wr_launch;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wheel_q <= '0;
    end else begin
      wheel_q <= wheel_d;
    end
  end

  // WDB read, then RAM output, encoder stage 1, launch
  qdc_wdb_rd_t              phy_wq_wdb_rd_q;
  logic        [SLOT_W-1:0] launch_slot_s0_q;
  logic                     launch_valid_s1_q;
  logic        [SLOT_W-1:0] launch_slot_s1_q;
  logic                     launch_valid_s2_q;
  logic        [SLOT_W-1:0] launch_slot_s2_q;
  logic                     phy_wrdata_valid_q;
  logic        [SLOT_W-1:0] phy_wrdata_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phy_wq_wdb_rd_q    <= '0;
      launch_slot_s0_q   <= '0;
      launch_valid_s1_q  <= 1'b0;
      launch_slot_s1_q   <= '0;
      launch_valid_s2_q  <= 1'b0;
      launch_slot_s2_q   <= '0;
      phy_wrdata_valid_q <= 1'b0;
      phy_wrdata_slot_q  <= '0;
    end else begin
      phy_wq_wdb_rd_q.valid <= wdb_load.valid;
      if (wdb_load.valid) begin
        phy_wq_wdb_rd_q.idx <= wdb_load.idx;
        launch_slot_s0_q    <= wdb_load.slot;
      end
      launch_valid_s1_q <= phy_wq_wdb_rd_q.valid;
      if (phy_wq_wdb_rd_q.valid) begin
        launch_slot_s1_q <= launch_slot_s0_q;
      end
      launch_valid_s2_q <= launch_valid_s1_q;
      if (launch_valid_s1_q) begin
        launch_slot_s2_q <= launch_slot_s1_q;
      end
      phy_wrdata_valid_q <= launch_valid_s2_q;
      if (launch_valid_s2_q) begin
        phy_wrdata_slot_q <= launch_slot_s2_q;
      end
    end
  end

  assign phy_wq_wdb_rd_o    = phy_wq_wdb_rd_q;
  assign phy_wrdata_valid_o = phy_wrdata_valid_q;
  assign phy_wrdata_slot_o  = phy_wrdata_slot_q;

  // The burst comes straight from the encoder output flop.
  assign phy_wrdata_o       = enc_phy_burst_i;

  // READ CAPTURE
  // An RD at slot s of cycle n is due in cycle n + (s + CL) / 8 + phy_rd_lat. The longest wait is
  // (7 + 80) / 8 + 15 = 25 cycles, so 32 entries and a 6-bit cycle count never alias.
  localparam int unsigned EXP_DEPTH = 32;
  localparam int unsigned EXP_PTR_W = $clog2(EXP_DEPTH);
  localparam int unsigned EXP_COUNT_W = EXP_PTR_W + 1;
  localparam int unsigned DUE_W = 6;

  typedef struct packed {
    logic [DUE_W-1:0] due;
    qdc_rd_tag_t      tag;
  } expect_t;

  logic    [DUE_W-1:0] cycle_q;
  logic    [ SLOT_W:0] rd_slot_sum;
  logic    [DUE_W-1:0] rd_latency;
  logic    [DUE_W-1:0] rd_due;
  expect_t             rd_expect;

  assign rd_slot_sum = {1'b0, tc_issue_i[LANE_COL].slot} + {1'b0, cfg_i.tim.cl[SLOT_W-1:0]};
  assign rd_latency = DUE_W'(cfg_i.tim.cl[TCK_W-1:SLOT_W]) + DUE_W'(cfg_i.tim.phy_rd_lat);
  assign rd_due = cycle_q + rd_latency + DUE_W'(rd_slot_sum[SLOT_W]);
  assign rd_expect.due = rd_due;
  assign rd_expect.tag = tc_issue_i[LANE_COL].tag;

  // Expected-read FIFO
  expect_t [  EXP_DEPTH-1:0] expect_q;
  logic    [  EXP_PTR_W-1:0] expect_head_q;
  logic    [  EXP_PTR_W-1:0] expect_tail_q;
  logic    [EXP_COUNT_W-1:0] expect_count_q;
  expect_t                   expect_head;
  logic                      expect_empty;
  logic                      expect_push;
  logic                      expect_pop;

  assign expect_head  = expect_q[expect_head_q];
  assign expect_empty = (expect_count_q == '0);
  assign expect_push  = rd_event;

  // Arrival check
  // A burst of a read issued before a core reset can still arrive after the reset ends. Bursts are
  // therefore checked only from the first RD after reset, so such a stale burst is dropped.
  logic phy_fatal_q;
  logic rd_since_reset_q;
  logic head_due;
  logic burst_accept;
  logic fatal_set;
  logic fatal_drain;

  assign head_due     = !expect_empty && (expect_head.due == cycle_q);
  assign burst_accept = !phy_fatal_q && phy_rddata_valid_i && head_due;
  assign fatal_set    = !phy_fatal_q && rd_since_reset_q && (phy_rddata_valid_i != head_due);
  assign fatal_drain  = phy_fatal_q && !expect_empty;
  assign expect_pop   = burst_accept || fatal_drain;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q          <= '0;
      expect_head_q    <= '0;
      expect_tail_q    <= '0;
      expect_count_q   <= '0;
      phy_fatal_q      <= 1'b0;
      rd_since_reset_q <= 1'b0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
      if (rd_event) begin
        rd_since_reset_q <= 1'b1;
      end
      if (expect_push) begin
        expect_tail_q <= expect_tail_q + 1'b1;
      end
      if (expect_pop) begin
        expect_head_q <= expect_head_q + 1'b1;
      end
      if (expect_push != expect_pop) begin
        expect_count_q <= expect_push ? expect_count_q + 1'b1 : expect_count_q - 1'b1;
      end
      if (fatal_set) begin
        phy_fatal_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (expect_push) begin
      expect_q[expect_tail_q] <= rd_expect;
    end
  end

  // Burst to the decoder
  logic                      dec_valid_q;
  qdc_rd_tag_t               dec_tag_q;
  logic                      dec_phy_error_q;
  logic        [BURST_W-1:0] dec_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_valid_q <= 1'b0;
    end else begin
      dec_valid_q <= expect_pop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (expect_pop) begin
      dec_tag_q       <= expect_head.tag;
      dec_phy_error_q <= fatal_drain;
    end
    if (burst_accept) begin
      dec_data_q <= phy_rddata_i;
    end
  end

  assign phy_dec_burst_o.valid     = dec_valid_q;
  assign phy_dec_burst_o.tag       = dec_tag_q;
  assign phy_dec_burst_o.phy_error = dec_phy_error_q;
  assign phy_dec_burst_o.data      = dec_data_q;
  assign phy_fatal_o               = phy_fatal_q;

endmodule
