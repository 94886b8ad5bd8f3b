// Per-bank scheduler state: pick masks, hit streaks, idle timers, row-miss grants and candidate flags.
module qdc_sched_bank
  import qdc_pkg::*;
#(
    localparam int unsigned STREAK_W = 6,
    localparam int unsigned IDLE_W   = 8
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           write_mode_i,
    input  logic            [NUM_PART-1:0] part_urgent_i,
    input  logic            [RQ_DEPTH-1:0] rq_entry_valid_i,
    input  logic            [WQ_DEPTH-1:0] wq_entry_valid_i,
    input  logic                           protect_yield_i,
    input  logic            [STREAK_W-1:0] hit_cap_i,
    input  logic            [  IDLE_W-1:0] idle_timeout_i,
    input  logic                           auto_precharge_i,
    input  logic                           offer_phase_i,
    input  qdc_bank_state_t                tc_bank_state_i          [NUM_BANK],
    // Only the command, bank and auto-precharge fields of issues and picks are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  qdc_issue_t                     tc_issue_i               [NUM_LANE],
    input  logic            [NUM_BANK-1:0] ref_sched_block_i,
    input  qdc_col_pick_t                  sched_col_pick_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  qdc_row_pick_t                  sched_row_pick_i         [       2],
    input  logic            [NUM_BANK-1:0] bank_hit_live_s1a_i,
    input  logic            [NUM_BANK-1:0] bank_hit_urgent_s1a_i,
    input  logic            [NUM_BANK-1:0] bank_miss_s1a_i,
    input  logic            [NUM_BANK-1:0] rq_bank_hit_any_s1a_i,
    input  logic            [NUM_BANK-1:0] rq_bank_hit_multi_s1a_i,
    input  logic            [NUM_BANK-1:0] wq_bank_hit_any_s1a_i,
    input  logic            [NUM_BANK-1:0] wq_bank_hit_multi_s1a_i,
    input  logic            [NUM_BANK-1:0] bank_miss_any_s1a_i,
    output logic            [NUM_BANK-1:0] bank_rd_ok_o,
    output logic            [NUM_BANK-1:0] bank_wr_ok_o,
    output logic            [NUM_BANK-1:0] bank_act_ok_o,
    output logic            [NUM_BANK-1:0] bank_pre_ok_o,
    output logic            [NUM_BANK-1:0] bank_pre_ok_urgent_o,
    output logic            [NUM_BANK-1:0] bank_pre_ok_urgent_read_o,
    output logic            [NUM_BANK-1:0] rq_bank_reserved_act_ok_o,
    output logic            [NUM_BANK-1:0] wq_bank_reserved_act_ok_o,
    output logic                           reserved_act_ready_o,
    output logic            [RQ_DEPTH-1:0] rq_reserve_owner_o,
    output logic            [WQ_DEPTH-1:0] wq_reserve_owner_o,
    output logic            [RQ_DEPTH-1:0] rq_grant_owner_o,
    output logic            [WQ_DEPTH-1:0] wq_grant_owner_o,
    output logic            [NUM_BANK-1:0] bank_protected_o,
    output logic                           sched_col_ap_o,
    output logic            [NUM_BANK-1:0] bank_idle_s1a_o
);

  localparam int unsigned GRANT_TICK_W = 4;  // grant ages step every 16 cycles
  localparam logic [1:0] GRANT_AGE_MAX = 2'd3;

  typedef struct packed {
    logic                valid;
    logic                write;
    logic [RQ_IDX_W-1:0] idx;
    logic [PART_W-1:0]   part;
  } qdc_bank_owner_t;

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

  logic            [NUM_BANK-1:0] issue_pre_bank;
  logic            [NUM_BANK-1:0] issue_act_bank;
  logic            [NUM_BANK-1:0] issue_maint_close;
  qdc_bank_owner_t                issue_row_owner   [NUM_BANK];

  always_comb begin
    issue_pre_bank = '0;
    issue_act_bank = '0;
    for (int b = 0; b < NUM_BANK; b++) begin
      issue_row_owner[b] = '0;
    end
    for (int lane = LANE_ROW0; lane <= LANE_ROW1; lane++) begin
      logic request;
      request = tc_issue_i[lane].valid && tc_issue_i[lane].charged;
      issue_pre_bank |= bank_onehot(
          tc_issue_i[lane].valid && tc_issue_i[lane].cmd == CMD_PRE, issue_bank[lane]
      );
      issue_act_bank |= bank_onehot(
          tc_issue_i[lane].valid && tc_issue_i[lane].cmd == CMD_ACT, issue_bank[lane]
      );
      if (request) begin
        issue_row_owner[issue_bank[lane]] = '{
            valid: 1'b1,
            write: tc_issue_i[lane].write,
            idx: tc_issue_i[lane].idx,
            part: tc_issue_i[lane].part
        };
      end
    end

    for (int b = 0; b < NUM_BANK; b++) begin
      issue_maint_close[b] = tc_issue_i[LANE_MAINT].valid
          && (tc_issue_i[LANE_MAINT].rank == RANK_W'(b >> (BG_W + BA_W)))
          && ((tc_issue_i[LANE_MAINT].cmd == CMD_PREAB)
              || ((tc_issue_i[LANE_MAINT].cmd == CMD_PRESB)
                  && (tc_issue_i[LANE_MAINT].ba == BA_W'(b))));
    end
  end

  // AUTO-PRECHARGE OF THE PICK IN S2
  // The hit summaries were taken in the cycle of this pick, with the two picks before it masked,
  // so a request still behind it shows as a second hit. The pick just before it was masked
  // whether or not it issued, so a bank whose previous pick was dropped gets no auto-precharge.
  logic [NUM_BANK-1:0] bank_ap_ok;
  logic [NUM_BANK-1:0] col_pick_prev_q;  // bank of the last cycle's S2 pick
  logic [NUM_BANK-1:0] col_pick_dropped;

  assign col_pick_dropped = col_pick_prev_q & ~issue_col_bank;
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
  // pick that S1b makes in its own cycle, so with one column left a bank is offered only in the
  // cycles of the shared offer phase, and the last pick is never doubled. The write hold of the
  // direction unit follows the same phase, so the two never block each other's cycles for good.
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
    assign cap_col_block[b] = cap_reached[b]
        || ((hit_cap_i != '0) && one_left && (col_offered_q[b] || !offer_phase_i));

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
      col_offered_q   <= '0;
      col_pick_prev_q <= '0;
    end else begin
      col_offered_q   <= bank_rd_ok_o | bank_wr_ok_o;
      col_pick_prev_q <= pick_col_bank;
    end
  end

  // ROW-MISS GRANTS
  // A request's PRE reserves the bank's next ACT for that request, and the ACT of a request
  // protects the opened row from other PREs until a column command goes to it. Both name the
  // request by queue and entry index. The entry-side owner masks are built from the next state,
  // so S1a compares no index. Each grant lapses after three to four ticks of a shared 16-cycle
  // timer, which bounds the wait of every other request for the bank.
  // A cap or ACT limit never ends a grant. The charge of the owner's own PRE or ACT can reach
  // the ceiling, and releasing there would leave a row miss that never completes.
  qdc_bank_owner_t                    reserve_q    [NUM_BANK];
  qdc_bank_owner_t                    reserve_d    [NUM_BANK];
  logic            [             1:0] reserve_age_q[NUM_BANK];
  qdc_bank_owner_t                    protect_q    [NUM_BANK];
  qdc_bank_owner_t                    protect_d    [NUM_BANK];
  logic            [             1:0] protect_age_q[NUM_BANK];
  logic            [GRANT_TICK_W-1:0] grant_tick_q;
  logic                               grant_tick;

  assign grant_tick = grant_tick_q == '1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_tick_q <= '0;
    end else begin
      grant_tick_q <= grant_tick_q + 1'b1;
    end
  end

  for (genvar b = 0; b < NUM_BANK; b++) begin : gen_reserve
    logic reserve_set;
    logic reserve_left;
    logic reserve_expired;
    logic reserve_release;
    logic reserve_age_step;
    logic protect_set;
    logic protect_left;
    logic protect_expired;
    logic protect_release;
    logic protect_age_step;

    // Reservation
    assign reserve_set = issue_pre_bank[b] && issue_row_owner[b].valid;
    assign reserve_left = reserve_q[b].write ? !wq_entry_valid_i[reserve_q[b].idx[WQ_IDX_W-1:0]]
        : !rq_entry_valid_i[reserve_q[b].idx];
    assign reserve_expired = grant_tick && (reserve_age_q[b] == GRANT_AGE_MAX);
    assign reserve_release = issue_act_bank[b] || reserve_left || reserve_expired
        || ref_sched_block_i[b] || (reserve_q[b].write && !write_mode_i);
    assign reserve_age_step = grant_tick && (reserve_age_q[b] != GRANT_AGE_MAX);

    always_comb begin
      reserve_d[b] = reserve_q[b];
      if (reserve_set) begin
        reserve_d[b] = issue_row_owner[b];
      end else if (reserve_release) begin
        reserve_d[b].valid = 1'b0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        reserve_q[b] <= '0;
      end else if (reserve_set || reserve_release) begin
        reserve_q[b] <= reserve_d[b];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        reserve_age_q[b] <= '0;
      end else if (reserve_set) begin
        reserve_age_q[b] <= '0;
      end else if (reserve_age_step) begin
        reserve_age_q[b] <= reserve_age_q[b] + 1'b1;
      end
    end

    // Protection
    assign protect_set = issue_act_bank[b] && issue_row_owner[b].valid;
    assign protect_left = protect_q[b].write ? !wq_entry_valid_i[protect_q[b].idx[WQ_IDX_W-1:0]]
        : !rq_entry_valid_i[protect_q[b].idx];
    assign protect_expired = grant_tick && (protect_age_q[b] == GRANT_AGE_MAX);
    assign protect_release = issue_col_bank[b] || issue_pre_bank[b] || issue_maint_close[b]
        || protect_left || protect_expired || ref_sched_block_i[b]
        || (protect_q[b].write && !write_mode_i);
    assign protect_age_step = grant_tick && (protect_age_q[b] != GRANT_AGE_MAX);

    always_comb begin
      protect_d[b] = protect_q[b];
      if (protect_set) begin
        protect_d[b] = issue_row_owner[b];
      end else if (protect_release) begin
        protect_d[b].valid = 1'b0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        protect_q[b] <= '0;
      end else if (protect_set || protect_release) begin
        protect_q[b] <= protect_d[b];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        protect_age_q[b] <= '0;
      end else if (protect_set) begin
        protect_age_q[b] <= '0;
      end else if (protect_age_step) begin
        protect_age_q[b] <= protect_age_q[b] + 1'b1;
      end
    end

    assign bank_protected_o[b] = protect_q[b].valid;
  end

  // OWNER MASKS
  // The grant masks cover reservations and protections alike. Their entries are exempt from
  // the cap and the ACT limit.
  logic [RQ_DEPTH-1:0] rq_owner_d;
  logic [WQ_DEPTH-1:0] wq_owner_d;
  logic [RQ_DEPTH-1:0] rq_grant_d;
  logic [WQ_DEPTH-1:0] wq_grant_d;

  always_comb begin
    rq_owner_d = '0;
    wq_owner_d = '0;
    rq_grant_d = '0;
    wq_grant_d = '0;
    for (int b = 0; b < NUM_BANK; b++) begin
      for (int j = 0; j < RQ_DEPTH; j++) begin
        rq_owner_d[j] |= reserve_d[b].valid && !reserve_d[b].write
            && (reserve_d[b].idx == RQ_IDX_W'(j));
        rq_grant_d[j] |= protect_d[b].valid && !protect_d[b].write
            && (protect_d[b].idx == RQ_IDX_W'(j));
      end
      for (int j = 0; j < WQ_DEPTH; j++) begin
        wq_owner_d[j] |= reserve_d[b].valid && reserve_d[b].write
            && (reserve_d[b].idx[WQ_IDX_W-1:0] == WQ_IDX_W'(j));
        wq_grant_d[j] |= protect_d[b].valid && protect_d[b].write
            && (protect_d[b].idx[WQ_IDX_W-1:0] == WQ_IDX_W'(j));
      end
    end
    rq_grant_d |= rq_owner_d;
    wq_grant_d |= wq_owner_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rq_reserve_owner_o <= '0;
      wq_reserve_owner_o <= '0;
      rq_grant_owner_o   <= '0;
      wq_grant_owner_o   <= '0;
    end else begin
      rq_reserve_owner_o <= rq_owner_d;
      wq_reserve_owner_o <= wq_owner_d;
      rq_grant_owner_o   <= rq_grant_d;
      wq_grant_owner_o   <= wq_grant_d;
    end
  end

  // IDLE TIMER
  // A request for another row of the bank stops the count, in either direction. It closes the
  // row with its own PRE, which is charged, where an idle precharge would give it the PRE free.
  logic [IDLE_W-1:0] idle_q[NUM_BANK];
  logic [NUM_BANK-1:0] bank_hit_any;
  logic [NUM_BANK-1:0] bank_idle;

  assign bank_hit_any = rq_bank_hit_any_s1a_i | wq_bank_hit_any_s1a_i;

  for (genvar b = 0; b < NUM_BANK; b++) begin : gen_idle
    logic idle_clear;
    logic idle_step;

    assign idle_clear = !tc_bank_state_i[b].open || issue_col_bank[b] || bank_hit_any[b]
        || bank_miss_any_s1a_i[b];
    assign idle_step = idle_q[b] != '1;
    assign bank_idle[b] = (idle_timeout_i != '0)
        && (idle_q[b] >= idle_timeout_i) && !idle_clear
        && tc_bank_state_i[b].pre_ok && !row_mask[b] && !protect_q[b].valid;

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
  // A reserved bank takes only its owner's ACT. A request may close a protected row once the hit
  // streak has closed it to column commands, or when the scheduler has no other way to drain.
  // An urgent read may also close a row protected for a read of a partition that is not urgent,
  // because that read's RD waits on its partition's turn and often lets the grant lapse. In write
  // mode the urgent read's PRE waits on the batch's write hits instead of on urgent read hits.
  logic [NUM_BANK-1:0] bank_act_open;

  always_comb begin
    for (int b = 0; b < NUM_BANK; b++) begin
      logic open;
      logic blocked;
      logic hit_elsewhere;
      logic protected_row;
      logic read_row_other;
      open = tc_bank_state_i[b].open;
      blocked = ref_sched_block_i[b];
      hit_elsewhere = rq_bank_hit_multi_s1a_i[b] || wq_bank_hit_multi_s1a_i[b]
          || (rq_bank_hit_any_s1a_i[b] && wq_bank_hit_any_s1a_i[b]);
      protected_row = protect_q[b].valid && !protect_yield_i && !cap_reached[b];
      read_row_other = !protect_q[b].write && !part_urgent_i[protect_q[b].part];

      bank_rd_ok_o[b] = open && tc_bank_state_i[b].rd_ok && !blocked && !col_mask[b]
          && !cap_col_block[b];
      bank_wr_ok_o[b] = open && tc_bank_state_i[b].wr_ok && !blocked && !col_mask[b]
          && !cap_col_block[b];
      bank_act_open[b] = !open && tc_bank_state_i[b].act_ok && !blocked && !row_mask[b];
      bank_act_ok_o[b] = bank_act_open[b] && !reserve_q[b].valid;
      rq_bank_reserved_act_ok_o[b] = bank_act_open[b] && reserve_q[b].valid && !reserve_q[b].write;
      wq_bank_reserved_act_ok_o[b] = bank_act_open[b] && reserve_q[b].valid && reserve_q[b].write;
      bank_pre_ok_o[b] = open && tc_bank_state_i[b].pre_ok && !row_mask[b]
          && (!bank_hit_live_s1a_i[b] || cap_reached[b]) && !protected_row;
      bank_pre_ok_urgent_o[b] = open && tc_bank_state_i[b].pre_ok && !row_mask[b]
          && (!bank_hit_urgent_s1a_i[b] || cap_reached[b]) && !protected_row;
      bank_pre_ok_urgent_read_o[b] = open && tc_bank_state_i[b].pre_ok && !row_mask[b]
          && (!(write_mode_i ? bank_hit_live_s1a_i[b] : bank_hit_urgent_s1a_i[b])
              || cap_reached[b])
          && (!protected_row || read_row_other);
      bank_ap_ok[b] = auto_precharge_i && !hit_elsewhere && !col_pick_dropped[b];
    end
  end

  // RESERVED ACT PRIORITY
  // While a reserved ACT is ready, the plain ACT candidates are put aside in the cycles of the
  // shared offer phase, so every other cycle is left to them whatever the number of reserved
  // banks. Per-bank phases could cover both cycles between two banks.
  assign reserved_act_ready_o = offer_phase_i
      && |(rq_bank_reserved_act_ok_o | wq_bank_reserved_act_ok_o);

endmodule
