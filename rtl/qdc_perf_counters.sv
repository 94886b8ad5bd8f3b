// Per-partition request, DRAM time, ACT and capped-cycle counters and the maximum read latency.
module qdc_perf_counters
  import qdc_pkg::*;
  import qdc_obs_pkg::*;
  import qdc_regs_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Only the two costs are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  qdc_cfg_t                        cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            acct_perf_window_end_i,
    // accepted requests
    input  logic                            fe_perf_rd_accept_i,
    input  logic           [    PART_W-1:0] fe_perf_rd_part_i,
    input  logic                            fe_perf_wr_accept_i,
    input  logic           [    PART_W-1:0] fe_perf_wr_part_i,
    // issued commands
    // Slots, rows and columns of the issues are not counted.
    /* verilator lint_off UNUSEDSIGNAL */
    input  qdc_issue_t                      tc_issue_i            [NUM_LANE],
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [  NUM_PART-1:0] part_capped_i,
    input  qdc_rd_lat_t                     rb_perf_rd_lat_i,
    // register access
    input  logic                            regs_perf_clear_i,
    input  qdc_perf_load_t                  regs_perf_load_i,
    // Only the partition, index and half bits of the offset are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic           [APB_ADDR_W-1:0] regs_perf_addr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            regs_perf_sample_i,
    input  logic                            regs_perf_read_low_i,
    output logic           [APB_DATA_W-1:0] perf_regs_rdata_o
);

  localparam int unsigned COST_W = 8;
  localparam int unsigned CHARGE_W = COST_W + 2;  // three lanes at most 8 + 255 + 255
  localparam int unsigned NUM_CHARGE_LANE = 3;
  localparam int unsigned HIGH_W = PERF_W - APB_DATA_W;
  localparam logic [COST_W-1:0] COST_RESET = 8'd8;

  // COSTS
  // Costs change at a window boundary, as in the accounting unit.
  logic [COST_W-1:0] act_cost_q;
  logic [COST_W-1:0] pre_cost_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_cost_q <= COST_RESET;
      pre_cost_q <= COST_RESET;
    end else if (acct_perf_window_end_i) begin
      act_cost_q <= cfg_i.acct.act_cost;
      pre_cost_q <= cfg_i.acct.pre_cost;
    end
  end

  // LANE CHARGES
  logic [NUM_CHARGE_LANE-1:0][COST_W:0] lane_charge;
  logic [NUM_CHARGE_LANE-1:0]           lane_act;

  always_comb begin
    for (int unsigned lane = 0; lane < NUM_CHARGE_LANE; lane++) begin
      lane_charge[lane] = '0;
      lane_act[lane]    = 1'b0;
      if (tc_issue_i[lane].valid) begin
        unique case (tc_issue_i[lane].cmd)
          CMD_RD: begin
            if ((tc_issue_i[lane].tag.kind != RTAG_SCRUB)
                && !((tc_issue_i[lane].tag.kind == RTAG_FILL)
                     && (tc_issue_i[lane].tag.idx == RQ_IDX_W'(WQ_SCRUB_IDX)))) begin
              lane_charge[lane] = (COST_W + 1)'(RD_WR_COST);
            end
          end
          CMD_WR: begin
            if (tc_issue_i[lane].idx != RQ_IDX_W'(WQ_SCRUB_IDX)) begin
              lane_charge[lane] = (COST_W + 1)'(RD_WR_COST);
            end
          end
          CMD_ACT: begin
            if (tc_issue_i[lane].charged) begin
              lane_charge[lane] = {1'b0, act_cost_q};
              lane_act[lane]    = 1'b1;
            end
          end
          CMD_PRE: begin
            if (tc_issue_i[lane].charged) begin
              lane_charge[lane] = {1'b0, pre_cost_q};
            end
          end
          default: ;
        endcase
      end
    end
  end

  // STAGE 1 EVENTS PER PARTITION
  logic [NUM_PART-1:0]               rd_event;
  logic [NUM_PART-1:0]               wr_event;
  logic [NUM_PART-1:0][CHARGE_W-1:0] charge;
  logic [NUM_PART-1:0][         1:0] acts;

  always_comb begin
    for (int unsigned part = 0; part < NUM_PART; part++) begin
      rd_event[part] = fe_perf_rd_accept_i && (fe_perf_rd_part_i == PART_W'(part));
      wr_event[part] = fe_perf_wr_accept_i && (fe_perf_wr_part_i == PART_W'(part));
      charge[part]   = '0;
      acts[part]     = '0;
      for (int unsigned lane = 0; lane < NUM_CHARGE_LANE; lane++) begin
        if (tc_issue_i[lane].part == PART_W'(part)) begin
          charge[part] += CHARGE_W'(lane_charge[lane]);
          acts[part] += 2'(lane_act[lane]);
        end
      end
    end
  end

  logic [NUM_PART-1:0]               rd_event_s1_q;
  logic [NUM_PART-1:0]               wr_event_s1_q;
  logic [NUM_PART-1:0][CHARGE_W-1:0] charge_s1_q;
  logic [NUM_PART-1:0][         1:0] acts_s1_q;
  logic [NUM_PART-1:0]               capped_s1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_event_s1_q <= '0;
      wr_event_s1_q <= '0;
      charge_s1_q   <= '0;
      acts_s1_q     <= '0;
      capped_s1_q   <= '0;
    end else begin
      rd_event_s1_q <= rd_event;
      wr_event_s1_q <= wr_event;
      charge_s1_q   <= charge;
      acts_s1_q     <= acts;
      capped_s1_q   <= part_capped_i;
    end
  end

  // STAGE 2 COUNTERS
  // A preset replaces the count it adds to, so events of its own cycle are kept.
  logic [NUM_PART-1:0][NUM_PERF-1:0][PERF_W-1:0] count_q;
  logic [NUM_PART-1:0][NUM_PERF-1:0][PERF_W-1:0] increment;
  logic [NUM_PART-1:0][NUM_PERF-1:0][PERF_W-1:0] count_base;
  logic [NUM_PART-1:0][NUM_PERF-1:0]             load;

  always_comb begin
    for (int unsigned part = 0; part < NUM_PART; part++) begin
      increment[part][PERF_READS]     = PERF_W'(rd_event_s1_q[part]);
      increment[part][PERF_WRITES]    = PERF_W'(wr_event_s1_q[part]);
      increment[part][PERF_DRAM_TIME] = PERF_W'(charge_s1_q[part]);
      increment[part][PERF_ACTS]      = PERF_W'(acts_s1_q[part]);
      increment[part][PERF_CAPPED]    = PERF_W'(capped_s1_q[part]);
      for (int unsigned index = 0; index < NUM_PERF; index++) begin
        load[part][index] = regs_perf_load_i.valid
            && (regs_perf_load_i.part == PART_W'(part))
            && (regs_perf_load_i.index == PERF_INDEX_W'(index));
        count_base[part][index] = load[part][index] ? regs_perf_load_i.value : count_q[part][index];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (regs_perf_clear_i) begin
      count_q <= '0;
    end else begin
      for (int unsigned part = 0; part < NUM_PART; part++) begin
        for (int unsigned index = 0; index < NUM_PERF; index++) begin
          count_q[part][index] <= count_base[part][index] + increment[part][index];
        end
      end
    end
  end

  // MAXIMUM READ LATENCY
  // One latency arrives per cycle at most, so each partition compares it with
  // its own maximum in parallel.
  logic [NUM_PART-1:0][RD_LAT_W-1:0] max_rd_lat_q;
  logic [NUM_PART-1:0]               max_rd_lat_raise;

  always_comb begin
    for (int unsigned part = 0; part < NUM_PART; part++) begin
      max_rd_lat_raise[part] = rb_perf_rd_lat_i.valid && rb_perf_rd_lat_i.part == PART_W'(part)
          && rb_perf_rd_lat_i.cycles > max_rd_lat_q[part];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      max_rd_lat_q <= '0;
    end else if (regs_perf_clear_i) begin
      max_rd_lat_q <= '0;
    end else begin
      for (int unsigned part = 0; part < NUM_PART; part++) begin
        if (max_rd_lat_raise[part]) begin
          max_rd_lat_q[part] <= rb_perf_rd_lat_i.cycles;
        end
      end
    end
  end

  // READ SELECT AND SNAPSHOT
  // The offset comes from the APB clock domain and is sampled only while the
  // synchronized request is high, when it is steady. The access follows one
  // cycle later, so the low half it returns and the high half it latches come
  // from one sample.
  logic [      PART_W-1:0] select_part;
  logic [PERF_INDEX_W-1:0] select_index;
  logic [      PERF_W-1:0] select_q;
  logic [      HIGH_W-1:0] high_q;
  logic [      PERF_W-1:0] select_max;

  assign select_part = regs_perf_addr_i[PERF_PART_LSB+:PART_W];
  assign select_index = regs_perf_addr_i[PERF_INDEX_LSB+:PERF_INDEX_W];
  assign select_max = (select_index == PERF_INDEX_W'(PERF_MAX_RD_LAT)) ?
      PERF_W'(max_rd_lat_q[select_part]) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_q <= '0;
      high_q   <= '0;
    end else begin
      if (regs_perf_sample_i) begin
        select_q <= (select_index < PERF_INDEX_W'(NUM_PERF)) ?
            count_q[select_part][select_index] : select_max;
      end
      if (regs_perf_read_low_i) begin
        high_q <= select_q[PERF_W-1:APB_DATA_W];
      end
    end
  end

  assign perf_regs_rdata_o = regs_perf_addr_i[PERF_HALF_BIT] ? APB_DATA_W'(high_q) :
      select_q[APB_DATA_W-1:0];

endmodule
