// Checker attachment for the register file and its APB crossing.
bind qdc_apb_slave qdc_apb_slave_checker u_qdc_apb_slave_checker (
    .pclk_i          (pclk_i),
    .prst_ni         (prst_ni),
    .psel_i          (psel_i),
    .pready_o        (pready_o),
    .pslverr_o       (pslverr_o),
    .start           (start),
    .retry           (retry),
    .req_q           (req_q),
    .alive_q         (alive_q),
    .phase_q         (phase_q),
    .linked_q        (linked_q),
    .ack_sync        (ack_sync),
    .link_sync       (link_sync),
    .link_phase_sync (link_phase_sync),
    .sync_valid      (sync_valid),
    .core_lost       (core_lost),
    .apb_regs_write_o(apb_regs_write_o),
    .apb_regs_addr_o (apb_regs_addr_o),
    .apb_regs_wdata_o(apb_regs_wdata_o)
);

bind qdc_regs qdc_regs_checker u_qdc_regs_checker (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .pclk_i             (pclk_i),
    .prst_sync_n        (prst_sync_n),
    .psel_i             (psel_i),
    .penable_i          (penable_i),
    .pwrite_i           (pwrite_i),
    .paddr_i            (paddr_i),
    .pwdata_i           (pwdata_i),
    .pstrb_i            (pstrb_i),
    .pready_o           (pready_o),
    .pslverr_o          (pslverr_o),
    .start              (u_apb_slave.start),
    .apb_regs_write     (apb_regs_write),
    .apb_regs_addr      (apb_regs_addr),
    .apb_regs_wdata     (apb_regs_wdata),
    .req_sync           (req_sync),
    .alive_sync         (alive_sync),
    .access             (access),
    .regs_apb_ack_q     (regs_apb_ack_q),
    .regs_apb_link_q    (regs_apb_link_q),
    .regs_apb_need_low_q(regs_apb_need_low_q),
    .regs_apb_err_q     (regs_apb_err_q),
    .regs_apb_rdata_q   (regs_apb_rdata_q),
    .cfg_hit            (cfg_hit),
    .obs_hit            (obs_hit)
);

bind qdc_regs_cfg qdc_regs_cfg_checker u_qdc_regs_cfg_checker (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .cfg_o        (cfg_o),
    .part_cfg_o   (part_cfg_o),
    .part_staged_q(part_staged_q),
    .reserve_sum_q(reserve_sum_q)
);

bind qdc_regs_obs qdc_regs_obs_checker u_qdc_regs_obs_checker (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .write_i                (write_i),
    .apb_regs_addr_i        (apb_regs_addr_i),
    .hit_o                  (hit_o),
    .write_error_o          (write_error_o),
    .int_status_q           (int_status_q),
    .int_enable_q           (int_enable_q),
    .log_regs_ce_threshold_i(log_regs_ce_threshold_i),
    .ue_event_i             (ue_event_i),
    .poisoned_fill_i        (poisoned_fill_i),
    .irq_o                  (irq_o),
    .regs_scrub_cfg_o       (regs_scrub_cfg_o),
    .regs_perf_load_o       (regs_perf_load_o)
);
