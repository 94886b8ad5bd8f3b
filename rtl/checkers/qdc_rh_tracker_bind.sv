// Checker attachment for the row-hammer tracker and its per-rank tables.
bind qdc_rh_tracker qdc_rh_tracker_checker u_qdc_rh_tracker_checker (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .cfg_i               (cfg_i),
    .tc_issue_i          (tc_issue_i),
    .rh_ref_rfm_pending_o(rh_ref_rfm_pending_o)
);

bind qdc_rh_table qdc_rh_table_checker #(
    .NUM_ENTRY(NUM_ENTRY),
    .COUNT_W  (COUNT_W)
) u_qdc_rh_table_checker (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .enable_i     (enable_i),
    .limit_i      (limit_i),
    .act_valid_i  (act_valid_i),
    .act_bank_i   (act_bank_i),
    .rfm_bank_i   (rfm_bank_i),
    .rfm_pending_o(rfm_pending_o),
    .ram_wr_en    (ram_wr_en),
    .ram_wr_addr  (ram_wr_addr),
    .cleared_q    (cleared_q),
    .valid_s1_q   (valid_s1_q),
    .cleared_s1_q (cleared_s1_q),
    .match_s1     (match_s1),
    .valid_s2_q   (valid_s2_q),
    .select_s2_q  (select_s2_q),
    .count_s2     (count_s2),
    .reach_s2     (reach_s2),
    .write_s2     (write_s2),
    .written_s2   (written_s2)
);
