// Checker attachment for the scheduler's oldest-first column pick.
bind qdc_scheduler qdc_sched_pick_order_checker u_qdc_sched_pick_order_checker (
    .clk_i                     (clk_i),
    .rst_ni                    (rst_ni),
    .write_mode_i              (write_mode),
    .pick_enable_i             (pick_enable),
    .rq_sched_entry_i          (rq_sched_entry_i),
    .rq_sched_older_same_part_i(rq_sched_older_same_part_i),
    .rq_col_cand_i             (u_rq_select.col_cand),
    .part_ahead_i              (part_ahead),
    .col_pick_i                (col_pick)
);
