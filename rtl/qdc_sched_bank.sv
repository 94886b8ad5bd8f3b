// Per-bank scheduler state: pick masks, hit streaks, idle timers and candidate flags.
module qdc_sched_bank
  import qdc_pkg::*;
#(
    localparam int unsigned STREAK_W = 6,
    localparam int unsigned IDLE_W   = 8
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic            [STREAK_W-1:0] hit_cap_i,
    input  logic            [  IDLE_W-1:0] idle_timeout_i,
    input  logic                           auto_precharge_i,
    input  qdc_bank_state_t                tc_bank_state_i        [NUM_BANK],
    // Only the command, bank and auto-precharge fields of issues and picks are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  qdc_issue_t                     tc_issue_i             [NUM_LANE],
    input  logic            [NUM_BANK-1:0] ref_sched_block_i,
    input  qdc_col_pick_t                  sched_col_pick_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  qdc_row_pick_t                  sched_row_pick_i       [       2],
    input  logic            [NUM_BANK-1:0] bank_hit_live_s1a_i,
    input  logic            [NUM_BANK-1:0] bank_hit_urgent_s1a_i,
    input  logic            [NUM_BANK-1:0] bank_miss_s1a_i,
    input  logic            [NUM_BANK-1:0] rq_bank_hit_any_s1a_i,
    input  logic            [NUM_BANK-1:0] rq_bank_hit_multi_s1a_i,
    input  logic            [NUM_BANK-1:0] wq_bank_hit_any_s1a_i,
    input  logic            [NUM_BANK-1:0] wq_bank_hit_multi_s1a_i,
    output logic            [NUM_BANK-1:0] bank_rd_ok_o,
    output logic            [NUM_BANK-1:0] bank_wr_ok_o,
    output logic            [NUM_BANK-1:0] bank_act_ok_o,
    output logic            [NUM_BANK-1:0] bank_pre_ok_o,
    output logic            [NUM_BANK-1:0] bank_pre_ok_urgent_o,
    output logic                           sched_col_ap_o,
    output logic            [NUM_BANK-1:0] bank_idle_s1a_o
);

  function automatic logic [NUM_BANK-1:0] bank_onehot(input logic valid,
                                                      input logic [BANK_W-1:0] bank);
    logic [NUM_BANK-1:0] onehot;
    onehot = '0;
    onehot[bank] = valid;
    return onehot;
  endfunction

  logic [BANK_W-1:0] issue_bank[NUM_LANE];

  always_comb begin
    for (int lane = 0; lane < NUM_LANE; lane++) begin
      issue_bank[lane] = {tc_issue_i[lane].rank, tc_issue_i[lane].bg, tc_issue_i[lane].ba};
    end
  end

  // ISSUE EVENTS
  logic                issue_col_valid;
  logic [NUM_BANK-1:0] issue_col_bank;
  logic [NUM_BANK-1:0] issue_ap_bank;
  logic [NUM_BANK-1:0] issue_row_bank;

  assign issue_col_valid = tc_issue_i[LANE_COL].valid
      && (tc_issue_i[LANE_COL].cmd == CMD_RD || tc_issue_i[LANE_COL].cmd == CMD_WR);
  assign issue_col_bank = bank_onehot(issue_col_valid, issue_bank[LANE_COL]);
  assign issue_ap_bank = bank_onehot(
      issue_col_valid && tc_issue_i[LANE_COL].ap, issue_bank[LANE_COL]
  );

  always_comb begin
    issue_row_bank = '0;
    for (int lane = LANE_ROW0; lane <= LANE_ROW1; lane++) begin
      issue_row_bank |= bank_onehot(
          tc_issue_i[lane].valid
          && (tc_issue_i[lane].cmd == CMD_ACT || tc_issue_i[lane].cmd == CMD_PRE),
          issue_bank[lane]
      );
    end
  end

  // AUTO-PRECHARGE OF THE PICK IN S2
  // The hit summaries were taken in the cycle of this pick, with the two picks before it masked,
  // so a request still behind it shows as a second hit.
  logic [NUM_BANK-1:0] bank_ap_ok;

  assign sched_col_ap_o = bank_ap_ok[sched_col_pick_i.bank];

  // PICK MASKS
  // Picks in S2 are masked through the pick flops and picks of the cycle before through the
  // issue lanes, because the queues and the hit bits show an issued command one cycle after
  // tc_issue does.
  logic [NUM_BANK-1:0] pick_row_bank;
  logic [NUM_BANK-1:0] pick_col_bank;
  logic [NUM_BANK-1:0] pick_ap_bank;
  logic [NUM_BANK-1:0] col_mask;
  logic [NUM_BANK-1:0] row_mask;

  assign pick_row_bank = bank_onehot(
      sched_row_pick_i[0].valid, sched_row_pick_i[0].bank
  ) | bank_onehot(
      sched_row_pick_i[1].valid, sched_row_pick_i[1].bank
  );
  assign pick_col_bank = bank_onehot(sched_col_pick_i.valid, sched_col_pick_i.bank);
  assign pick_ap_bank = bank_onehot(
      sched_col_pick_i.valid && sched_col_ap_o, sched_col_pick_i.bank
  );
  assign col_mask = pick_row_bank | issue_row_bank | pick_ap_bank | issue_ap_bank;
  assign row_mask = pick_row_bank | issue_row_bank | pick_col_bank;

  // HIT STREAK
  // The streak counts column picks, so the pick in S2 is added to the count. S1a cannot see the
  // pick that S1b makes in its own cycle, so with one column left a bank is offered only every
  // other cycle, and the last pick is never doubled.
  logic [STREAK_W-1:0] streak_q      [NUM_BANK];
  logic [NUM_BANK-1:0] col_offered_q;
  logic [NUM_BANK-1:0] cap_reached;
  logic [NUM_BANK-1:0] cap_col_block;

  for (genvar b = 0; b < NUM_BANK; b++) begin : gen_streak
    logic              streak_clear;
    logic              streak_step;
    logic [STREAK_W:0] picks;
    logic              one_left;

    assign streak_clear = !tc_bank_state_i[b].open || issue_row_bank[b] || !bank_miss_s1a_i[b];
    assign streak_step = pick_col_bank[b] && (streak_q[b] != '1);
    assign picks = {1'b0, streak_q[b]} + (STREAK_W + 1)'(pick_col_bank[b]);
    assign one_left = picks == {1'b0, hit_cap_i} - 1'b1;
    assign cap_reached[b] = (hit_cap_i != '0) && (picks >= {1'b0, hit_cap_i});
    assign cap_col_block[b] = cap_reached[b] || ((hit_cap_i != '0) && one_left && col_offered_q[b]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        streak_q[b] <= '0;
      end else if (streak_clear) begin
        streak_q[b] <= '0;
      end else if (streak_step) begin
        streak_q[b] <= streak_q[b] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_offered_q <= '0;
    end else begin
      col_offered_q <= bank_rd_ok_o | bank_wr_ok_o;
    end
  end

  // IDLE TIMER
  logic [IDLE_W-1:0] idle_q[NUM_BANK];
  logic [NUM_BANK-1:0] bank_hit_any;
  logic [NUM_BANK-1:0] bank_idle;

  assign bank_hit_any = rq_bank_hit_any_s1a_i | wq_bank_hit_any_s1a_i;

  for (genvar b = 0; b < NUM_BANK; b++) begin : gen_idle
    logic idle_clear;
    logic idle_step;

    assign idle_clear = !tc_bank_state_i[b].open || issue_col_bank[b] || bank_hit_any[b];
    assign idle_step = idle_q[b] != '1;
    assign bank_idle[b] = (idle_timeout_i != '0)
        && (idle_q[b] >= idle_timeout_i) && !idle_clear
        && tc_bank_state_i[b].pre_ok && !row_mask[b];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        idle_q[b] <= '0;
      end else if (idle_clear) begin
        idle_q[b] <= '0;
      end else if (idle_step) begin
        idle_q[b] <= idle_q[b] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_idle_s1a_o <= '0;
    end else begin
      bank_idle_s1a_o <= bank_idle;
    end
  end

  // CANDIDATE FLAGS
  always_comb begin
    for (int b = 0; b < NUM_BANK; b++) begin
      logic open;
      logic blocked;
      logic hit_elsewhere;
      open = tc_bank_state_i[b].open;
      blocked = ref_sched_block_i[b];
      hit_elsewhere = rq_bank_hit_multi_s1a_i[b] || wq_bank_hit_multi_s1a_i[b]
          || (rq_bank_hit_any_s1a_i[b] && wq_bank_hit_any_s1a_i[b]);

      bank_rd_ok_o[b] = open && tc_bank_state_i[b].rd_ok && !blocked && !col_mask[b]
          && !cap_col_block[b];
      bank_wr_ok_o[b] = open && tc_bank_state_i[b].wr_ok && !blocked && !col_mask[b]
          && !cap_col_block[b];
      bank_act_ok_o[b] = !open && tc_bank_state_i[b].act_ok && !blocked && !row_mask[b];
      bank_pre_ok_o[b] = open && tc_bank_state_i[b].pre_ok && !row_mask[b]
          && (!bank_hit_live_s1a_i[b] || cap_reached[b]);
      bank_pre_ok_urgent_o[b] = open && tc_bank_state_i[b].pre_ok && !row_mask[b]
          && (!bank_hit_urgent_s1a_i[b] || cap_reached[b]);
      bank_ap_ok[b] = auto_precharge_i && !hit_elsewhere;
    end
  end

endmodule
