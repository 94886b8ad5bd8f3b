// Checker attachment for the refresh unit.
bind qdc_refresh qdc_refresh_checker u_qdc_refresh_checker (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .cfg_i                (cfg_i),
    .tc_issue_i           (tc_issue_i),
    .tc_bank_state_i      (tc_bank_state_i),
    .ref_tc_maint_o       (ref_tc_maint_o),
    .ref_sched_block_o    (ref_sched_block_o),
    .ref_sched_init_done_o(ref_sched_init_done_o),
    .seq_start_i          (seq_start),
    .seq_start_rfm_i      (seq_start_rfm),
    .seq_hold_i           (seq_hold),
    .unit_queued_i        (unit_queued_q),
    .unit_urgent_i        (unit_urgent),
    .unit_owed_i          (unit_owed)
);
