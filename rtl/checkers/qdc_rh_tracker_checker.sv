// Assertions for the row-hammer tracker at its ports.
// Checkers take whole structs and read only the fields their properties need.
/* verilator lint_off UNUSEDSIGNAL */
module qdc_rh_tracker_checker
  import qdc_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input qdc_cfg_t                  cfg_i,
    input qdc_issue_t                tc_issue_i          [NUM_LANE],
    input logic       [NUM_BANK-1:0] rh_ref_rfm_pending_o
);

  // The ACT that sets a pending bit shows on tc_issue this many cycles before the bit.
  localparam int unsigned PENDING_LATENCY = 3;

  // START OF CHECKS
  // Checks start after the first clock edge in reset, because every variable starts random.
  logic checks_on;

  initial checks_on = 1'b0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checks_on <= 1'b1;
    end
  end

  // ISSUED ACTS AND RFMS AS BANK VECTORS
  qdc_issue_t                row_issue   [2];
  qdc_issue_t                maint_issue;
  logic       [         1:0] row_act;
  logic       [NUM_BANK-1:0] act_banks;
  logic       [NUM_BANK-1:0] rfm_banks;

  assign row_issue[0] = tc_issue_i[LANE_ROW0];
  assign row_issue[1] = tc_issue_i[LANE_ROW1];
  assign maint_issue  = tc_issue_i[LANE_MAINT];

  always_comb begin
    act_banks = '0;
    for (int unsigned lane = 0; lane < 2; lane++) begin
      row_act[lane] = row_issue[lane].valid && (row_issue[lane].cmd == CMD_ACT);
      if (row_act[lane]) begin
        act_banks[{row_issue[lane].rank, row_issue[lane].bg, row_issue[lane].ba}] = 1'b1;
      end
    end

    rfm_banks = '0;
    for (int unsigned bg = 0; bg < NUM_BG; bg++) begin
      for (int unsigned ba = 0; ba < NUM_BA; ba++) begin
        if (maint_issue.valid && ((maint_issue.cmd == CMD_RFMAB) ||
            ((maint_issue.cmd == CMD_RFMSB) && (maint_issue.ba == BA_W'(ba))))) begin
          rfm_banks[{maint_issue.rank, BG_W'(bg), BA_W'(ba)}] = 1'b1;
        end
      end
    end
  end

  logic [PENDING_LATENCY-1:0][NUM_BANK-1:0] act_banks_q;  // [k]: ACTs k + 1 cycles ago

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_banks_q <= '0;
    end else begin
      act_banks_q <= {act_banks_q[PENDING_LATENCY-2:0], act_banks & {NUM_BANK{cfg_i.enable}}};
    end
  end

  // INPUT RULES
  // tRRD_S keeps two ACTs of one rank out of one cycle.
  a_one_act_per_rank :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (row_act[0] && row_act[1]) |-> (row_issue[0].rank != row_issue[1].rank));

  a_no_act_to_pending_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (act_banks & rh_ref_rfm_pending_o) == '0);

  // PENDING VECTOR
  a_pending_rises_after_act :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    ((rh_ref_rfm_pending_o & ~$past(
      rh_ref_rfm_pending_o
  )) & ~act_banks_q[PENDING_LATENCY-1]) == '0);

  a_pending_cleared_by_rfm :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (rfm_banks != '0) |=> ((rh_ref_rfm_pending_o & $past(
      rfm_banks
  )) == '0));

  a_pending_holds_until_rfm :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) $past(
      cfg_i.enable
  ) |-> ((~rh_ref_rfm_pending_o & $past(
      rh_ref_rfm_pending_o
  )) & ~$past(
      rfm_banks
  )) == '0);

  a_pending_off_while_disabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) !$past(
      cfg_i.enable
  ) |-> (rh_ref_rfm_pending_o == '0));

  a_one_rank_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    !cfg_i.map.two_ranks |-> (rh_ref_rfm_pending_o[NUM_BANK-1:BANKS_PER_RANK] == '0));

endmodule
/* verilator lint_on UNUSEDSIGNAL */
