// Row-hammer tracker: per-rank ACT tables and the RFM-pending vector for refresh and the scheduler.
module qdc_rh_tracker
  import qdc_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // Only enable and the threshold are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  qdc_cfg_t                  cfg_i,
    input  qdc_issue_t                tc_issue_i          [NUM_LANE],
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       [NUM_BANK-1:0] rh_ref_rfm_pending_o
);

  localparam int unsigned NUM_ENTRY = 16;
  localparam int unsigned COUNT_W = 14;
  localparam int unsigned BANK_IDX_W = BG_W + BA_W;

  // THRESHOLD
  // Kept as RH_THRESHOLD - 1, so the update stage compares the count before its increment.
  logic [COUNT_W-1:0] limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_q <= '0;
    end else begin
      limit_q <= cfg_i.refresh.rh_threshold[COUNT_W-1:0] - 1'b1;
    end
  end

  // ACT PER RANK
  // At most one ACT per rank per cycle, because tRRD_S is at least one controller cycle.
  logic       [NUM_RANK-1:0]                 act_valid;
  logic       [NUM_RANK-1:0][BANK_IDX_W-1:0] act_bank;
  logic       [NUM_RANK-1:0][     ROW_W-1:0] act_row;
  qdc_issue_t                                row_issue [2];
  logic       [         1:0]                 row_act;

  assign row_issue[0] = tc_issue_i[LANE_ROW0];
  assign row_issue[1] = tc_issue_i[LANE_ROW1];

  always_comb begin
    for (int unsigned lane = 0; lane < 2; lane++) begin
      row_act[lane] = row_issue[lane].valid && (row_issue[lane].cmd == CMD_ACT);
    end

    for (int unsigned rank = 0; rank < NUM_RANK; rank++) begin
      act_valid[rank] = 1'b0;
      act_bank[rank]  = {row_issue[1].bg, row_issue[1].ba};
      act_row[rank]   = row_issue[1].row;
      for (int unsigned lane = 0; lane < 2; lane++) begin
        if (row_act[lane] && (row_issue[lane].rank == RANK_W'(rank))) begin
          act_valid[rank] = 1'b1;
        end
      end
      if (row_act[0] && (row_issue[0].rank == RANK_W'(rank))) begin
        act_bank[rank] = {row_issue[0].bg, row_issue[0].ba};
        act_row[rank]  = row_issue[0].row;
      end
    end
  end

  // RFM COVERAGE
  // RFMab mitigates every bank of its rank, RFMsb bank ba of every bank group.
  logic       [NUM_RANK-1:0][BANKS_PER_RANK-1:0] rfm_bank;
  // Only the command, rank and bank fields are read.
  /* verilator lint_off UNUSEDSIGNAL */
  qdc_issue_t                                    maint_issue;
  /* verilator lint_on UNUSEDSIGNAL */

  assign maint_issue = tc_issue_i[LANE_MAINT];

  always_comb begin
    for (int unsigned rank = 0; rank < NUM_RANK; rank++) begin
      for (int unsigned bank = 0; bank < BANKS_PER_RANK; bank++) begin
        rfm_bank[rank][bank] = maint_issue.valid && (maint_issue.rank == RANK_W'(rank)) &&
            ((maint_issue.cmd == CMD_RFMAB) ||
             ((maint_issue.cmd == CMD_RFMSB) && (maint_issue.ba == BA_W'(bank))));
      end
    end
  end

  // TABLES
  logic [NUM_RANK-1:0][BANKS_PER_RANK-1:0] rfm_pending;

  for (genvar rank = 0; rank < NUM_RANK; rank++) begin : g_rank
    qdc_rh_table #(
        .NUM_ENTRY(NUM_ENTRY),
        .COUNT_W  (COUNT_W)
    ) u_table (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .enable_i     (cfg_i.enable),
        .limit_i      (limit_q),
        .act_valid_i  (act_valid[rank]),
        .act_bank_i   (act_bank[rank]),
        .act_row_i    (act_row[rank]),
        .rfm_bank_i   (rfm_bank[rank]),
        .rfm_pending_o(rfm_pending[rank])
    );
  end

  assign rh_ref_rfm_pending_o = rfm_pending;

endmodule
