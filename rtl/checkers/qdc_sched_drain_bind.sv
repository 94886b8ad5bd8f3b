// Checker attachment for the scheduler's direction unit.
bind qdc_sched_drain qdc_sched_drain_checker u_qdc_sched_drain_checker (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_ni),
    .enable_i                 (enable_i),
    .wm_high_i                (wm_high_i),
    .wm_low_i                 (wm_low_i),
    .wq_sched_progress_count_i(wq_sched_progress_count_i),
    .wq_sched_force_write_i   (wq_sched_force_write_i),
    .read_pending_s1a_i       (read_pending_s1a_i),
    .write_pending_s1a_i      (write_pending_s1a_i),
    .fill_pending_s1a_i       (fill_pending_s1a_i),
    .wr_issued_i              (wr_issued_i),
    .write_mode_o             (write_mode_o),
    .write_hold_o             (write_hold_o)
);
