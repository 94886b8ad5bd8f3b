// Checker attachment for the refresh unit.
bind qdc_refresh qdc_refresh_checker u_qdc_refresh_checker (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .cfg_i                (cfg_i),
    .tc_issue_i           (tc_issue_i),
    .ref_tc_maint_o       (ref_tc_maint_o),
    .ref_sched_block_o    (ref_sched_block_o),
    .ref_sched_init_done_o(ref_sched_init_done_o),
    .job_start_i          (job_start),
    .job_rfm_i            (job_next.rfm),
    .job_rank_i           (job_next.rank),
    .job_ba_i             (job_next.ba),
    .unit_queued_i        (unit_queued_q),
    .unit_urgent_i        (unit_urgent),
    .unit_owed_i          (unit_owed)
);
