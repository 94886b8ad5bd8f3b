// Checker attachment for the ECC and PHY interface units.
bind qdc_ecc_enc qdc_ecc_enc_checker u_qdc_ecc_enc_checker (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .wq_enc_data_i  (wq_enc_data_i),
    .enc_phy_valid_o(enc_phy_valid_o)
);

bind qdc_ecc_dec qdc_ecc_dec_checker u_qdc_ecc_dec_checker (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .phy_dec_burst_i(phy_dec_burst_i),
    .dec_out_o      (dec_out_o)
);

bind qdc_phy_if qdc_phy_if_checker #(
    .EXP_DEPTH(EXP_DEPTH)
) u_qdc_phy_if_checker (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .cfg_i             (cfg_i),
    .tc_issue_i        (tc_issue_i),
    .phy_wq_wdb_rd_o   (phy_wq_wdb_rd_o),
    .enc_phy_valid_i   (enc_phy_valid_i),
    .phy_wrdata_valid_o(phy_wrdata_valid_o),
    .phy_wrdata_slot_o (phy_wrdata_slot_o),
    .phy_rddata_valid_i(phy_rddata_valid_i),
    .phy_dec_burst_o   (phy_dec_burst_o),
    .phy_fatal_o       (phy_fatal_o),
    .expect_push_i     (expect_push),
    .expect_pop_i      (expect_pop),
    .expect_count_i    (expect_count_q)
);
