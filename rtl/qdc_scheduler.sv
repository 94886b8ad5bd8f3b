// Command scheduler: one column and two row picks per cycle in partition order.
module qdc_scheduler
  import qdc_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Only the enable bit and the scheduler fields of the configuration are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  qdc_cfg_t                        cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  qdc_part_order_t                 part_order_i,
    input  qdc_sched_entry_t                rq_sched_entry_i          [RQ_DEPTH],
    input  logic             [RQ_DEPTH-1:0] rq_sched_older_same_part_i[RQ_DEPTH],
    input  logic             [RQ_DEPTH-1:0] rq_sched_cap_exempt_i,
    input  qdc_sched_entry_t                wq_sched_entry_i          [WQ_DEPTH],
    input  logic             [WQ_DEPTH-1:0] wq_sched_older_same_part_i[WQ_DEPTH],
    input  logic             [QCOUNT_W-1:0] wq_sched_progress_count_i,
    input  logic                            wq_sched_force_write_i,
    input  qdc_bank_state_t                 tc_bank_state_i           [NUM_BANK],
    input  qdc_issue_t                      tc_issue_i                [NUM_LANE],
    input  logic             [NUM_BANK-1:0] ref_sched_block_i,
    input  logic                            ref_sched_init_done_i,
    output qdc_col_pick_t                   sched_col_pick_o,
    output qdc_row_pick_t                   sched_row_pick_o          [       2],
    output logic                            sched_acct_write_mode_o,
    output logic          [RQ_INTERNAL-1:0] sched_rq_grant_owner_o  // fill indexes
);

  localparam int unsigned ROW_PICKS = 2;

  function automatic logic [NUM_BANK-1:0] bank_onehot(input logic valid,
                                                      input logic [BANK_W-1:0] bank);
    logic [NUM_BANK-1:0] onehot;
    onehot = '0;
    onehot[bank] = valid;
    return onehot;
  endfunction

  // Lowest set bit, with a log-depth prefix OR.
  function automatic logic [NUM_BANK-1:0] lowest_set(input logic [NUM_BANK-1:0] bits);
    logic [NUM_BANK-1:0] below;
    below = bits << 1;
    for (int step = 1; step < NUM_BANK; step = step * 2) begin
      below = below | (below << step);
    end
    return bits & ~below;
  endfunction

  qdc_col_pick_t sched_col_pick_q;
  qdc_row_pick_t sched_row_pick_q [ROW_PICKS];
  logic          pick_enable;

  assign pick_enable = cfg_i.enable && ref_sched_init_done_i;

  // PARTITION ORDER
  // Positions are compared with the partition number as tie-break, so the order stays total
  // even if the order vector is not a permutation.
  logic [NUM_PART-1:0][  PART_W-1:0] part_position;
  logic [NUM_PART-1:0][NUM_PART-1:0] part_ahead;
  logic [NUM_PART-1:0][NUM_PART-1:0] part_ahead_s1a_q;

  always_comb begin
    part_position = '0;
    for (int k = 0; k < NUM_PART; k++) begin
      part_position[part_order_i.order[k]] |= PART_W'(k);
    end
    for (int q = 0; q < NUM_PART; q++) begin
      for (int p = 0; p < NUM_PART; p++) begin
        part_ahead[q][p] = (part_position[q] < part_position[p])
            || ((part_position[q] == part_position[p]) && (q < p));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_ahead_s1a_q <= '0;
    end else begin
      part_ahead_s1a_q <= part_ahead;
    end
  end

  // OFFER PHASE
  // Rules that offer a candidate only in every other cycle all take their cycles from this flop,
  // because two such rules with phases of their own can settle in opposite cycles and block
  // the candidate for good.
  logic offer_phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_phase_q <= 1'b0;
    end else begin
      offer_phase_q <= !offer_phase_q;
    end
  end

  // DIRECTION
  logic write_mode;
  logic write_hold;
  logic write_lag_exempt;
  logic rq_host_pending_s1a;
  logic rq_row_has_s1a;
  logic wq_row_has_s1a;
  logic rq_fill_pending_s1a;
  logic rq_urgent_pending_s1a;
  logic wq_host_pending_s1a;
  logic wq_fill_pending_s1a;
  logic wq_urgent_pending_s1a;

  qdc_sched_drain u_drain (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .enable_i                 (cfg_i.enable),
      .wm_high_i                (cfg_i.sched.wm_high),
      .wm_low_i                 (cfg_i.sched.wm_low),
      .min_wr_batch_i           (cfg_i.sched.min_wr_batch),
      .wq_sched_progress_count_i(wq_sched_progress_count_i),
      .wq_sched_force_write_i   (wq_sched_force_write_i),
      .read_pending_s1a_i       (rq_host_pending_s1a),
      .urgent_read_s1a_i        (rq_urgent_pending_s1a | wq_urgent_pending_s1a),
      .write_pending_s1a_i      (wq_host_pending_s1a),
      .fill_pending_s1a_i       (rq_fill_pending_s1a | wq_fill_pending_s1a),
      .rd_picked_i              (sched_col_pick_q.valid && !sched_col_pick_q.write),
      .wr_picked_i              (sched_col_pick_q.valid && sched_col_pick_q.write),
      .rd_issued_i              (tc_issue_i[LANE_COL].valid && tc_issue_i[LANE_COL].cmd == CMD_RD),
      .wr_issued_i              (tc_issue_i[LANE_COL].valid && tc_issue_i[LANE_COL].cmd == CMD_WR),
      .offer_phase_i            (offer_phase_q),
      .write_mode_o             (write_mode),
      .write_hold_o             (write_hold),
      .write_lag_exempt_o       (write_lag_exempt)
  );

  assign sched_acct_write_mode_o = write_mode;

  // BANK STATE
  logic [NUM_BANK-1:0] bank_rd_ok;
  logic [NUM_BANK-1:0] bank_wr_ok;
  logic [NUM_BANK-1:0] bank_act_ok;
  logic [NUM_BANK-1:0] bank_pre_ok;
  logic [NUM_BANK-1:0] bank_pre_ok_urgent;
  logic [NUM_BANK-1:0] bank_pre_ok_urgent_read;
  logic                sched_col_ap;
  logic [NUM_BANK-1:0] bank_idle_s1a;
  logic [NUM_BANK-1:0] rq_bank_reserved_act_ok;
  logic [NUM_BANK-1:0] wq_bank_reserved_act_ok;
  logic                reserved_act_ready;
  logic [RQ_DEPTH-1:0] rq_reserve_owner;
  logic [WQ_DEPTH-1:0] wq_reserve_owner;
  logic [RQ_DEPTH-1:0] rq_grant_owner;
  logic [WQ_DEPTH-1:0] wq_grant_owner;
  logic [NUM_BANK-1:0] bank_protected;
  logic [RQ_DEPTH-1:0] rq_entry_valid;
  logic [WQ_DEPTH-1:0] wq_entry_valid;
  logic                rq_free_work_s1a;
  logic                rq_protected_work_s1a;
  logic                wq_free_work_s1a;
  logic                wq_protected_work_s1a;
  logic                protect_yield;

  always_comb begin
    for (int j = 0; j < RQ_DEPTH; j++) begin
      rq_entry_valid[j] = rq_sched_entry_i[j].valid;
    end
    for (int j = 0; j < WQ_DEPTH; j++) begin
      wq_entry_valid[j] = wq_sched_entry_i[j].valid;
    end
  end

  // Protected rows yield in forced write mode, where the read that forced it cannot issue, and
  // when every request of the current direction waits on one.
  assign protect_yield = wq_sched_force_write_i || ((rq_protected_work_s1a || wq_protected_work_s1a)
      && !rq_free_work_s1a && !wq_free_work_s1a);
  logic [NUM_BANK-1:0] rq_bank_hit_live_s1a;
  logic [NUM_BANK-1:0] rq_bank_hit_urgent_s1a;
  logic [NUM_BANK-1:0] rq_bank_miss_s1a;
  logic [NUM_BANK-1:0] rq_bank_hit_any_s1a;
  logic [NUM_BANK-1:0] rq_bank_hit_multi_s1a;
  logic [NUM_BANK-1:0] rq_bank_miss_any_s1a;
  logic [NUM_BANK-1:0] wq_bank_hit_live_s1a;
  logic [NUM_BANK-1:0] wq_bank_hit_urgent_s1a;
  logic [NUM_BANK-1:0] wq_bank_miss_s1a;
  logic [NUM_BANK-1:0] wq_bank_hit_any_s1a;
  logic [NUM_BANK-1:0] wq_bank_hit_multi_s1a;
  logic [NUM_BANK-1:0] wq_bank_miss_any_s1a;

  qdc_sched_bank u_bank (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .write_mode_i             (write_mode),
      .part_urgent_i            (part_order_i.urgent),
      .rq_entry_valid_i         (rq_entry_valid),
      .wq_entry_valid_i         (wq_entry_valid),
      .protect_yield_i          (protect_yield),
      .hit_cap_i                (cfg_i.sched.hit_cap),
      .idle_timeout_i           (cfg_i.sched.idle_timeout),
      .auto_precharge_i         (cfg_i.sched.auto_precharge),
      .offer_phase_i            (offer_phase_q),
      .tc_bank_state_i          (tc_bank_state_i),
      .tc_issue_i               (tc_issue_i),
      .ref_sched_block_i        (ref_sched_block_i),
      .sched_col_pick_i         (sched_col_pick_q),
      .sched_row_pick_i         (sched_row_pick_q),
      .bank_hit_live_s1a_i      (rq_bank_hit_live_s1a | wq_bank_hit_live_s1a),
      .bank_hit_urgent_s1a_i    (rq_bank_hit_urgent_s1a | wq_bank_hit_urgent_s1a),
      .bank_miss_s1a_i          (rq_bank_miss_s1a | wq_bank_miss_s1a),
      .rq_bank_hit_any_s1a_i    (rq_bank_hit_any_s1a),
      .rq_bank_hit_multi_s1a_i  (rq_bank_hit_multi_s1a),
      .wq_bank_hit_any_s1a_i    (wq_bank_hit_any_s1a),
      .wq_bank_hit_multi_s1a_i  (wq_bank_hit_multi_s1a),
      .bank_miss_any_s1a_i      (rq_bank_miss_any_s1a | wq_bank_miss_any_s1a),
      .bank_rd_ok_o             (bank_rd_ok),
      .bank_wr_ok_o             (bank_wr_ok),
      .bank_act_ok_o            (bank_act_ok),
      .bank_pre_ok_o            (bank_pre_ok),
      .bank_pre_ok_urgent_o     (bank_pre_ok_urgent),
      .bank_pre_ok_urgent_read_o(bank_pre_ok_urgent_read),
      .rq_bank_reserved_act_ok_o(rq_bank_reserved_act_ok),
      .wq_bank_reserved_act_ok_o(wq_bank_reserved_act_ok),
      .reserved_act_ready_o     (reserved_act_ready),
      .rq_reserve_owner_o       (rq_reserve_owner),
      .wq_reserve_owner_o       (wq_reserve_owner),
      .rq_grant_owner_o         (rq_grant_owner),
      .wq_grant_owner_o         (wq_grant_owner),
      .bank_protected_o         (bank_protected),
      .sched_col_ap_o           (sched_col_ap),
      .bank_idle_s1a_o          (bank_idle_s1a)
  );

  // LOCKED WRITE ENTRIES
  // Copy of the write queue's lock bits. A WR pick that S2 dropped leaves its entry locked, and the
  // entry is picked again whatever the cap, because a read waiting on its successor would
  // otherwise hold write mode until the window ends.
  logic [WQ_DEPTH-1:0] wq_locked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wq_locked_q <= '0;
    end else begin
      for (int j = 0; j < WQ_DEPTH; j++) begin
        wq_locked_q[j] <= (wq_locked_q[j] || (sched_col_pick_q.valid && sched_col_pick_q.write
            && (sched_col_pick_q.idx == RQ_IDX_W'(j)))) && wq_sched_entry_i[j].valid;
      end
    end
  end

  // ENTRIES NOT HELD BY CAPS
  // Owners of row-miss grants finish their row miss under a cap or ACT limit, and the read queue
  // names the fills that a read of another partition waits on.
  logic [RQ_DEPTH-1:0] rq_unheld;
  logic [WQ_DEPTH-1:0] wq_unheld;

  assign rq_unheld = rq_grant_owner | rq_sched_cap_exempt_i;
  assign wq_unheld = wq_locked_q | wq_grant_owner;
  assign sched_rq_grant_owner_o = rq_grant_owner[RQ_DEPTH-1:RQ_HOST];

  // S1A CANDIDATES
  logic [RQ_DEPTH-1:0] rq_col_oldest_s1a;
  logic [RQ_DEPTH-1:0] rq_col_second_s1a;
  logic [NUM_PART-1:0] rq_col_has_s1a;
  logic [NUM_PART-1:0] rq_col_has_two_s1a;
  logic [RQ_DEPTH-1:0] rq_act_oldest_s1a;
  logic [RQ_DEPTH-1:0] rq_pre_oldest_s1a;
  logic [WQ_DEPTH-1:0] wq_col_oldest_s1a;
  logic [WQ_DEPTH-1:0] wq_col_second_s1a;
  logic [NUM_PART-1:0] wq_col_has_s1a;
  logic [NUM_PART-1:0] wq_col_has_two_s1a;
  logic [WQ_DEPTH-1:0] wq_act_oldest_s1a;
  logic [WQ_DEPTH-1:0] wq_pre_oldest_s1a;

  qdc_sched_select #(
      .DEPTH      (RQ_DEPTH),
      .WRITE_QUEUE(1'b0)
  ) u_rq_select (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .pick_enable_i         (pick_enable),
      .write_mode_i          (write_mode),
      .entry_i               (rq_sched_entry_i),
      .older_same_part_i     (rq_sched_older_same_part_i),
      .locked_i              (rq_unheld),
      .part_capped_i         (part_order_i.capped),
      .part_act_limited_i    (part_order_i.act_limited),
      .part_urgent_i         (part_order_i.urgent),
      .part_lag_held_i       (part_order_i.lag_held),
      .part_lag_stopped_i    (part_order_i.lag_stopped),
      .bank_col_ok_i         (bank_rd_ok),
      .bank_act_ok_i         (bank_act_ok),
      .bank_reserved_act_ok_i(rq_bank_reserved_act_ok),
      .reserved_act_ready_i  (reserved_act_ready),
      .reserve_owner_i       (rq_reserve_owner),
      .bank_protected_i      (bank_protected),
      .bank_pre_ok_i         (bank_pre_ok),
      .bank_pre_ok_urgent_i  (bank_pre_ok_urgent),
      .bank_pre_ok_urgent_read_i(bank_pre_ok_urgent_read),
      .bank_hit_live_i       (rq_bank_hit_live_s1a | wq_bank_hit_live_s1a),
      .sched_col_pick_i      (sched_col_pick_q),
      .tc_issue_col_i        (tc_issue_i[LANE_COL]),
      .col_oldest_s1a_o      (rq_col_oldest_s1a),
      .col_second_s1a_o      (rq_col_second_s1a),
      .col_has_s1a_o         (rq_col_has_s1a),
      .col_has_two_s1a_o     (rq_col_has_two_s1a),
      .act_oldest_s1a_o      (rq_act_oldest_s1a),
      .pre_oldest_s1a_o      (rq_pre_oldest_s1a),
      .bank_hit_live_s1a_o   (rq_bank_hit_live_s1a),
      .bank_urgent_s1a_o     (rq_bank_hit_urgent_s1a),
      .bank_miss_s1a_o       (rq_bank_miss_s1a),
      .bank_hit_any_s1a_o    (rq_bank_hit_any_s1a),
      .bank_hit_multi_s1a_o  (rq_bank_hit_multi_s1a),
      .bank_miss_any_s1a_o   (rq_bank_miss_any_s1a),
      .row_has_s1a_o         (rq_row_has_s1a),
      .free_work_s1a_o       (rq_free_work_s1a),
      .protected_work_s1a_o  (rq_protected_work_s1a),
      .host_pending_s1a_o    (rq_host_pending_s1a),
      .fill_pending_s1a_o    (rq_fill_pending_s1a),
      .urgent_pending_s1a_o  (rq_urgent_pending_s1a)
  );

  logic [NUM_PART-1:0] wq_lag_held;
  logic [NUM_PART-1:0] wq_lag_stopped;

  assign wq_lag_held = (wq_sched_force_write_i || write_lag_exempt) ? '0 : part_order_i.lag_held;
  assign wq_lag_stopped = (wq_sched_force_write_i || write_lag_exempt) ? '0
      : part_order_i.lag_stopped;

  qdc_sched_select #(
      .DEPTH      (WQ_DEPTH),
      .WRITE_QUEUE(1'b1)
  ) u_wq_select (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .pick_enable_i         (pick_enable),
      .write_mode_i          (write_mode),
      .entry_i               (wq_sched_entry_i),
      .older_same_part_i     (wq_sched_older_same_part_i),
      .locked_i              (wq_unheld),
      .part_capped_i         (part_order_i.capped),
      .part_act_limited_i    (part_order_i.act_limited),
      .part_urgent_i         (part_order_i.urgent),
      .part_lag_held_i       (wq_lag_held),
      .part_lag_stopped_i    (wq_lag_stopped),
      .bank_col_ok_i         (bank_wr_ok & ~{NUM_BANK{write_hold}}),
      .bank_act_ok_i         (bank_act_ok),
      .bank_reserved_act_ok_i(wq_bank_reserved_act_ok),
      .reserved_act_ready_i  (reserved_act_ready),
      .reserve_owner_i       (wq_reserve_owner),
      .bank_protected_i      (bank_protected),
      .bank_pre_ok_i         (bank_pre_ok),
      .bank_pre_ok_urgent_i  (bank_pre_ok_urgent),
      .bank_pre_ok_urgent_read_i(bank_pre_ok_urgent_read),
      .bank_hit_live_i       (rq_bank_hit_live_s1a | wq_bank_hit_live_s1a),
      .sched_col_pick_i      (sched_col_pick_q),
      .tc_issue_col_i        (tc_issue_i[LANE_COL]),
      .col_oldest_s1a_o      (wq_col_oldest_s1a),
      .col_second_s1a_o      (wq_col_second_s1a),
      .col_has_s1a_o         (wq_col_has_s1a),
      .col_has_two_s1a_o     (wq_col_has_two_s1a),
      .act_oldest_s1a_o      (wq_act_oldest_s1a),
      .pre_oldest_s1a_o      (wq_pre_oldest_s1a),
      .bank_hit_live_s1a_o   (wq_bank_hit_live_s1a),
      .bank_urgent_s1a_o     (wq_bank_hit_urgent_s1a),
      .bank_miss_s1a_o       (wq_bank_miss_s1a),
      .bank_hit_any_s1a_o    (wq_bank_hit_any_s1a),
      .bank_hit_multi_s1a_o  (wq_bank_hit_multi_s1a),
      .bank_miss_any_s1a_o   (wq_bank_miss_any_s1a),
      .row_has_s1a_o         (wq_row_has_s1a),
      .free_work_s1a_o       (wq_free_work_s1a),
      .protected_work_s1a_o  (wq_protected_work_s1a),
      .host_pending_s1a_o    (wq_host_pending_s1a),
      .fill_pending_s1a_o    (wq_fill_pending_s1a),
      .urgent_pending_s1a_o  (wq_urgent_pending_s1a)
  );

  // S1A SCRUB CANDIDATES
  qdc_sched_entry_t scrub_rq_entry[RQ_INTERNAL];
  qdc_col_pick_t    scrub_col_s1a;
  qdc_row_pick_t    scrub_row_s1a;

  always_comb begin
    for (int k = 0; k < RQ_INTERNAL; k++) begin
      scrub_rq_entry[k] = rq_sched_entry_i[RQ_HOST+k];
    end
  end

  qdc_sched_scrub u_scrub (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .pick_enable_i   (pick_enable),
      .write_mode_i    (write_mode),
      .rq_entry_i      (scrub_rq_entry),
      .wq_entry_i      (wq_sched_entry_i[WQ_SCRUB_IDX]),
      .bank_rd_ok_i    (bank_rd_ok),
      .bank_wr_ok_i    (bank_wr_ok),
      .bank_act_ok_i   (bank_act_ok),
      .bank_pre_ok_i   (bank_pre_ok),
      .sched_col_pick_i(sched_col_pick_q),
      .tc_issue_col_i  (tc_issue_i[LANE_COL]),
      .col_pick_s1a_o  (scrub_col_s1a),
      .row_pick_s1a_o  (scrub_row_s1a)
  );

  // S1B PER-QUEUE PICKS
  logic                                       rq_col_substitute;
  logic          [NUM_PART-1:0]               rq_col_has;
  logic          [NUM_PART-1:0]               rq_col_has_substitute;
  logic          [NUM_RANK-1:0][NUM_PART-1:0] rq_act_has;
  logic          [NUM_PART-1:0]               rq_pre_has;
  logic                                       wq_col_substitute;
  logic          [NUM_PART-1:0]               wq_col_has;
  logic          [NUM_PART-1:0]               wq_col_has_substitute;
  logic          [NUM_RANK-1:0][NUM_PART-1:0] wq_act_has;
  logic          [NUM_PART-1:0]               wq_pre_has;
  logic          [NUM_PART-1:0]               rq_col_select;
  logic          [NUM_RANK-1:0][NUM_PART-1:0] rq_act_select;
  logic          [NUM_PART-1:0]               rq_pre_select;
  logic          [NUM_PART-1:0]               wq_col_select;
  logic          [NUM_RANK-1:0][NUM_PART-1:0] wq_act_select;
  logic          [NUM_PART-1:0]               wq_pre_select;
  qdc_col_pick_t                              rq_col_pick;
  qdc_row_pick_t                              rq_act_pick           [NUM_RANK];
  qdc_row_pick_t                              rq_pre_pick;
  qdc_col_pick_t                              wq_col_pick;
  qdc_row_pick_t                              wq_act_pick           [NUM_RANK];
  qdc_row_pick_t                              wq_pre_pick;

  qdc_sched_pick #(
      .DEPTH      (RQ_DEPTH),
      .WRITE_QUEUE(1'b0)
  ) u_rq_pick (
      .entry_i             (rq_sched_entry_i),
      .col_oldest_s1a_i    (rq_col_oldest_s1a),
      .col_second_s1a_i    (rq_col_second_s1a),
      .col_has_s1a_i       (rq_col_has_s1a),
      .col_has_two_s1a_i   (rq_col_has_two_s1a),
      .act_oldest_s1a_i    (rq_act_oldest_s1a),
      .pre_oldest_s1a_i    (rq_pre_oldest_s1a),
      .sched_col_pick_i    (sched_col_pick_q),
      .sched_row_pick_i    (sched_row_pick_q),
      .col_substitute_o    (rq_col_substitute),
      .col_has_o           (rq_col_has),
      .col_has_substitute_o(rq_col_has_substitute),
      .act_has_o           (rq_act_has),
      .pre_has_o           (rq_pre_has),
      .col_select_i        (rq_col_select),
      .act_select_i        (rq_act_select),
      .pre_select_i        (rq_pre_select),
      .col_pick_o          (rq_col_pick),
      .act_pick_o          (rq_act_pick),
      .pre_pick_o          (rq_pre_pick)
  );

  qdc_sched_pick #(
      .DEPTH      (WQ_DEPTH),
      .WRITE_QUEUE(1'b1)
  ) u_wq_pick (
      .entry_i             (wq_sched_entry_i),
      .col_oldest_s1a_i    (wq_col_oldest_s1a),
      .col_second_s1a_i    (wq_col_second_s1a),
      .col_has_s1a_i       (wq_col_has_s1a),
      .col_has_two_s1a_i   (wq_col_has_two_s1a),
      .act_oldest_s1a_i    (wq_act_oldest_s1a),
      .pre_oldest_s1a_i    (wq_pre_oldest_s1a),
      .sched_col_pick_i    (sched_col_pick_q),
      .sched_row_pick_i    (sched_row_pick_q),
      .col_substitute_o    (wq_col_substitute),
      .col_has_o           (wq_col_has),
      .col_has_substitute_o(wq_col_has_substitute),
      .act_has_o           (wq_act_has),
      .pre_has_o           (wq_pre_has),
      .col_select_i        (wq_col_select),
      .act_select_i        (wq_act_select),
      .pre_select_i        (wq_pre_select),
      .col_pick_o          (wq_col_pick),
      .act_pick_o          (wq_act_pick),
      .pre_pick_o          (wq_pre_pick)
  );

  // S1B PARTITION CHOICE
  // S1a has already left out capped partitions, and ACT-limited ones from the row picks. Within
  // the winning partition a write-queue entry goes before a fill read.
  logic [NUM_PART-1:0] col_first;
  logic [NUM_PART-1:0] act_first            [NUM_RANK];
  logic [NUM_PART-1:0] pre_first;

  logic [NUM_PART-1:0] col_first_plain;
  logic [NUM_PART-1:0] col_first_substitute;
  logic                col_substitute;
  logic [NUM_PART-1:0] wq_col_has_effective;

  qdc_sched_first u_col_first (
      .has_i  (rq_col_has | wq_col_has),
      .ahead_i(part_ahead_s1a_q),
      .first_o(col_first_plain)
  );

  qdc_sched_first u_col_first_substitute (
      .has_i  (rq_col_has_substitute | wq_col_has_substitute),
      .ahead_i(part_ahead_s1a_q),
      .first_o(col_first_substitute)
  );

  assign col_substitute = rq_col_substitute || wq_col_substitute;
  assign col_first = col_substitute ? col_first_substitute : col_first_plain;
  assign wq_col_has_effective = col_substitute ? wq_col_has_substitute : wq_col_has;

  for (genvar r = 0; r < NUM_RANK; r++) begin : gen_act_first
    qdc_sched_first u_act_first (
        .has_i  (rq_act_has[r] | wq_act_has[r]),
        .ahead_i(part_ahead_s1a_q),
        .first_o(act_first[r])
    );

    assign wq_act_select[r] = act_first[r] & wq_act_has[r];
    assign rq_act_select[r] = act_first[r] & ~wq_act_has[r];
  end

  qdc_sched_first u_pre_first (
      .has_i  (rq_pre_has | wq_pre_has),
      .ahead_i(part_ahead_s1a_q),
      .first_o(pre_first)
  );

  assign wq_col_select = col_first & wq_col_has_effective;
  assign rq_col_select = col_first & ~wq_col_has_effective;
  assign wq_pre_select = pre_first & wq_pre_has;
  assign rq_pre_select = pre_first & ~wq_pre_has;

  // SCRUB PICKS
  // The scrub requester takes the column lane only when S1a found no column candidate of a
  // partition that is not capped, and a row lane only when it found no row candidate of a
  // partition that is neither capped nor ACT-limited. S1b only removes candidates, so a scrub
  // pick never meets a request pick, and both decisions come from flops beside the partition
  // choice. No partition's cap or ACT limit holds the requester itself.
  logic          scrub_col_go;
  logic          scrub_row_go;
  logic          request_col_any;
  logic          scrub_col_last;
  logic          scrub_bank_last;
  qdc_col_pick_t scrub_col_pick;
  qdc_row_pick_t scrub_row_pick;

  always_comb begin
    scrub_col_last = sched_col_pick_q.valid && (sched_col_pick_q.write == scrub_col_s1a.write)
        && (sched_col_pick_q.idx == scrub_col_s1a.idx);
    scrub_bank_last = 1'b0;
    for (int lane = 0; lane < ROW_PICKS; lane++) begin
      scrub_bank_last |= sched_row_pick_q[lane].valid
          && (sched_row_pick_q[lane].bank == scrub_row_s1a.bank);
    end
    // The request side is judged after S1b stepped past the last pick, so a cycle whose only
    // request candidate was that pick goes to scrub.
    request_col_any = col_substitute
        ? |((rq_col_has_substitute | wq_col_has_substitute))
        : |((rq_col_has | wq_col_has));
    scrub_col_go = scrub_col_s1a.valid && !scrub_col_last && !request_col_any;
    scrub_row_go = scrub_row_s1a.valid && !scrub_bank_last && !rq_row_has_s1a && !wq_row_has_s1a;

    scrub_col_pick = scrub_col_s1a;
    scrub_col_pick.valid = scrub_col_go;
    scrub_row_pick = scrub_row_s1a;
    scrub_row_pick.valid = scrub_row_go;
  end

  // COLUMN PICK
  // The read-queue pick is all zeros when the scrub pick goes, so the two are ORed.
  qdc_col_pick_t col_pick;

  always_comb begin
    col_pick = wq_col_pick.valid ? wq_col_pick
        : qdc_col_pick_t'(rq_col_pick | (scrub_col_go ? scrub_col_pick : '0));
    col_pick.valid = col_pick.valid && pick_enable;
  end

  // IDLE PRECHARGE
  logic [NUM_BANK-1:0] idle_avail;
  logic [NUM_BANK-1:0] idle_onehot;
  logic [  BANK_W-1:0] idle_bank;

  always_comb begin
    idle_avail = bank_idle_s1a;
    for (int lane = 0; lane < ROW_PICKS; lane++) begin
      idle_avail &= ~bank_onehot(sched_row_pick_q[lane].valid, sched_row_pick_q[lane].bank);
    end
    idle_onehot = lowest_set(idle_avail);
    idle_bank   = '0;
    for (int b = 0; b < NUM_BANK; b++) begin
      idle_bank |= idle_onehot[b] ? BANK_W'(b) : '0;
    end
  end

  // PRECHARGE LANE
  // A PRE names the open row it closes. It never goes with a column pick to the same bank. The
  // scrub read's ACT or PRE takes the place of an idle precharge, because it goes only when no
  // request has a row pick.
  qdc_row_pick_t pre_pick;

  always_comb begin
    if (wq_pre_pick.valid) begin
      pre_pick = wq_pre_pick;
    end else if (rq_pre_pick.valid) begin
      pre_pick = rq_pre_pick;
    end else if (scrub_row_go) begin
      pre_pick = scrub_row_pick;
    end else begin
      pre_pick = '0;
      pre_pick.valid = |idle_avail;
      pre_pick.pre = 1'b1;
      pre_pick.bank = idle_bank;
    end
    // A scrub ACT names its own row. The select is early, because a scrub row pick goes only
    // when neither queue has one.
    if (scrub_row_go && !scrub_row_s1a.pre) begin
      pre_pick.row = scrub_row_s1a.row;
    end else begin
      pre_pick.row = tc_bank_state_i[pre_pick.bank].row;
    end
    pre_pick.valid = pre_pick.valid && pick_enable
        && !(col_pick.valid && (col_pick.bank == pre_pick.bank));
  end

  // ACTIVATE RANK ORDER
  // Ranks whose best ACTs come from one partition take turns. The turn passes on each such tie
  // rather than every cycle, so a tie that comes only in alternate cycles still alternates.
  qdc_row_pick_t act_pick    [NUM_RANK];
  logic          rank_turn_q;
  logic          rank_tie;
  logic          rank0_ahead;
  logic          rank0_first;
  qdc_row_pick_t act_best;
  qdc_row_pick_t act_other;

  always_comb begin
    for (int r = 0; r < NUM_RANK; r++) begin
      act_pick[r] = wq_act_pick[r].valid ? wq_act_pick[r] : rq_act_pick[r];
      act_pick[r].valid = act_pick[r].valid && pick_enable;
    end

    rank0_ahead = 1'b0;
    for (int q = 0; q < NUM_PART; q++) begin
      for (int p = 0; p < NUM_PART; p++) begin
        rank0_ahead |= act_first[0][q] && act_first[1][p] && part_ahead_s1a_q[q][p];
      end
    end
    rank_tie = |(act_first[0] & act_first[1]);
    if (rank_tie) begin
      rank0_ahead = !rank_turn_q;
    end

    rank0_first = act_pick[0].valid && (!act_pick[1].valid || rank0_ahead);
    act_best = rank0_first ? act_pick[0] : act_pick[1];
    act_other = rank0_first ? act_pick[1] : act_pick[0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rank_turn_q <= 1'b0;
    end else if (rank_tie && pick_enable) begin
      rank_turn_q <= !rank_turn_q;
    end
  end

  // ROW LANES
  qdc_row_pick_t row_pick[ROW_PICKS];

  always_comb begin
    if (act_best.valid) begin
      row_pick[0] = act_best;
      row_pick[1] = pre_pick.valid ? pre_pick : act_other;
    end else begin
      row_pick[0] = pre_pick;
      row_pick[1] = '0;
    end
  end

  // S1B FLOPS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sched_col_pick_q <= '0;
    end else begin
      sched_col_pick_q.valid <= col_pick.valid;
      if (col_pick.valid) begin
        sched_col_pick_q <= col_pick;
      end
    end
  end

  for (genvar lane = 0; lane < ROW_PICKS; lane++) begin : gen_row_flop
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sched_row_pick_q[lane] <= '0;
      end else begin
        sched_row_pick_q[lane].valid <= row_pick[lane].valid;
        if (row_pick[lane].valid) begin
          sched_row_pick_q[lane] <= row_pick[lane];
        end
      end
    end
  end

  // OUTPUTS
  // The auto-precharge bit of the column pick is settled in S2 by the bank unit.
  always_comb begin
    sched_col_pick_o    = sched_col_pick_q;
    sched_col_pick_o.ap = sched_col_ap;
  end
  assign sched_row_pick_o = sched_row_pick_q;

endmodule
