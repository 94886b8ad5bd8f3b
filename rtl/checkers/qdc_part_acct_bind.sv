// Attaches the partition accounting checker.
bind qdc_part_acct qdc_part_acct_checker #(
    .VT_W(VT_W)
) u_part_acct_checker (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .cfg_i                 (cfg_i),
    .part_cfg_i            (part_cfg_i),
    .tc_issue_i            (tc_issue_i),
    .ref_acct_init_done_i  (ref_acct_init_done_i),
    .acct_regs_window_end_o(acct_regs_window_end_o),
    .acct_part_order_o     (acct_part_order_o),
    .vt_i                  (vt_q),
    .vmin_i                (vmin),
    .lag_i                 (acct_q.lag),
    .lag_contending_i      (lag_contending),
    .lag_vmin_i            (vmin)
);
