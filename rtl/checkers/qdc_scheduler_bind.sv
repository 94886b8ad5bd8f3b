// Attaches the scheduler checker.
bind qdc_scheduler qdc_scheduler_checker u_scheduler_checker (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .pick_enable_i    (pick_enable),
    .write_mode_i     (write_mode),
    .part_order_i     (part_order_i),
    .rq_sched_entry_i (rq_sched_entry_i),
    .wq_sched_entry_i (wq_sched_entry_i),
    .tc_issue_i       (tc_issue_i),
    .ref_sched_block_i(ref_sched_block_i),
    .rq_col_valid_i   (rq_col_pick.valid),
    .wq_col_valid_i   (wq_col_pick.valid),
    .rq_col_win_i     (u_rq_pick.col_win),
    .wq_col_win_i     (u_wq_pick.col_win),
    .sched_col_pick_i (sched_col_pick_o),
    .sched_row_pick_i (sched_row_pick_o),
    .scrub_col_go_i   (scrub_col_go),
    .scrub_row_go_i   (scrub_row_go),
    .act_best_valid_i (act_best.valid),
    .rq_pre_valid_i   (rq_pre_pick.valid),
    .wq_pre_valid_i   (wq_pre_pick.valid)
);
