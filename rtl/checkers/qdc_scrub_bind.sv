// Attaches the scrub checker.
bind qdc_scrub qdc_scrub_checker u_scrub_checker (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_ni),
    .regs_scrub_cfg_i        (regs_scrub_cfg_i),
    .regs_scrub_ctrl_enable_i(regs_scrub_ctrl_enable_i),
    .ref_scrub_init_done_i   (ref_scrub_init_done_i),
    .phy_fatal_i             (phy_fatal_i),
    .scrub_rq_valid_o        (scrub_rq_valid_o),
    .scrub_rq_addr_o         (scrub_rq_addr_o),
    .rq_scrub_accept_i       (rq_scrub_accept_i),
    .scrub_wq_valid_o        (scrub_wq_valid_o),
    .scrub_wq_addr_o         (scrub_wq_addr_o),
    .wq_scrub_accept_i       (wq_scrub_accept_i),
    .start                   (start),
    .wrap                    (wrap),
    .result                  (result),
    .line                    (line),
    .pos_q                   (pos_q),
    .capacity_mask_q         (capacity_mask_q),
    .passes_q                (passes_q)
);
