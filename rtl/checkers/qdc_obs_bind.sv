// Checker attachment for the error log and the per-partition counters.
bind qdc_ecc_log qdc_ecc_log_checker u_qdc_ecc_log_checker (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .dec_out_i              (dec_out_i),
    .dec_log_lost_i         (dec_log_lost_i),
    .regs_log_clear_i       (regs_log_clear_i),
    .regs_log_threshold_i   (regs_log_threshold_i),
    .log_regs_o             (log_regs_o),
    .log_regs_ce_threshold_o(log_regs_ce_threshold_o)
);

bind qdc_perf_counters qdc_perf_counters_checker u_qdc_perf_counters_checker (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .regs_perf_clear_i   (regs_perf_clear_i),
    .regs_perf_load_i    (regs_perf_load_i),
    .regs_perf_addr_i    (regs_perf_addr_i),
    .regs_perf_sample_i  (regs_perf_sample_i),
    .regs_perf_read_low_i(regs_perf_read_low_i),
    .count_q             (count_q),
    .increment           (increment),
    .select_q            (select_q),
    .rb_perf_rd_lat_i    (rb_perf_rd_lat_i),
    .max_rd_lat_q        (max_rd_lat_q)
);

bind qdc_rd_latency qdc_rd_latency_checker #(
    .ENTRIES(ENTRIES)
) u_qdc_rd_latency_checker (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .ar_handshake_i     (ar_handshake_i),
    .fe_rb_alloc_valid_i(fe_rb_alloc_valid_i),
    .fe_rb_alloc_idx_i  (fe_rb_alloc_idx_i),
    .r_done_valid_i     (r_done_valid_i),
    .r_done_idx_i       (r_done_idx_i),
    .r_done_part_i      (r_done_part_i),
    .rb_perf_rd_lat_o   (rb_perf_rd_lat_o)
);
