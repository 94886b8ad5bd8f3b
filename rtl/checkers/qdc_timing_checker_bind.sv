// Attaches the timing rule checker to every timing checker instance.
bind qdc_timing_checker qdc_timing_checker_checker u_timing_checker_checker (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .cfg_i           (cfg_i),
    .phy_ready_i     (phy_ready_i),
    .phy_fatal_i     (phy_fatal_i),
    .sched_col_pick_i(sched_col_pick_i),
    .sched_row_pick_i(sched_row_pick_i),
    .ref_tc_maint_i  (ref_tc_maint_i),
    .tc_issue_o      (tc_issue_o),
    .tc_bank_state_o (tc_bank_state_o)
);
