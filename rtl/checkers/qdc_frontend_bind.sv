// Checker attachment for the host front end.
bind qdc_axi_frontend qdc_axi_frontend_checker u_qdc_axi_frontend_checker (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .enable               (enable),
    .phy_fatal_i          (phy_fatal_i),
    .s_axi_awid           (s_axi_awid),
    .s_axi_awaddr         (s_axi_awaddr),
    .s_axi_awlen          (s_axi_awlen),
    .s_axi_awsize         (s_axi_awsize),
    .s_axi_awburst        (s_axi_awburst),
    .s_axi_awuser         (s_axi_awuser),
    .s_axi_awvalid        (s_axi_awvalid),
    .s_axi_awready        (s_axi_awready),
    .s_axi_wdata          (s_axi_wdata),
    .s_axi_wstrb          (s_axi_wstrb),
    .s_axi_wlast          (s_axi_wlast),
    .s_axi_wvalid         (s_axi_wvalid),
    .s_axi_wready         (s_axi_wready),
    .s_axi_bid            (s_axi_bid),
    .s_axi_bresp          (s_axi_bresp),
    .s_axi_bvalid         (s_axi_bvalid),
    .s_axi_bready         (s_axi_bready),
    .s_axi_arid           (s_axi_arid),
    .s_axi_araddr         (s_axi_araddr),
    .s_axi_arlen          (s_axi_arlen),
    .s_axi_arsize         (s_axi_arsize),
    .s_axi_arburst        (s_axi_arburst),
    .s_axi_aruser         (s_axi_aruser),
    .s_axi_arvalid        (s_axi_arvalid),
    .s_axi_arready        (s_axi_arready),
    .s_axi_rid            (s_axi_rid),
    .s_axi_rdata          (s_axi_rdata),
    .s_axi_rresp          (s_axi_rresp),
    .s_axi_rlast          (s_axi_rlast),
    .s_axi_rvalid         (s_axi_rvalid),
    .s_axi_rready         (s_axi_rready),
    .rd_part_ready_o      (rd_part_ready_o),
    .wr_part_ready_o      (wr_part_ready_o),
    .fe_wq_install_o      (fe_wq_install_o),
    .wq_fe_install_ready_i(wq_fe_install_ready_i)
);

bind qdc_fe_read qdc_fe_read_checker u_qdc_fe_read_checker (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .ar_handshake         (ar_handshake),
    .free_q               (free_q),
    .alloc_onehot         (alloc_onehot),
    .rb_fe_release_valid_i(rb_fe_release_valid_i),
    .rb_fe_release_idx_i  (rb_fe_release_idx_i)
);

bind qdc_fe_write qdc_fe_write_checker u_qdc_fe_write_checker (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .aw_handshake (aw_handshake),
    .aw_install   (aw_install),
    .s_axi_awready(s_axi_awready),
    .drain_q      (drain_q),
    .inst_pop     (inst_pop),
    .inst_valid_q (inst_valid_q),
    .b_pending_q  (b_pending_q),
    .b_stored_q   (b_stored_q),
    .free_count_q (free_count_q),
    .free_base    (free_base)
);

bind qdc_part_credit qdc_part_credit_checker #(
    .SIZE(SIZE)
) u_qdc_part_credit_checker (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .alloc_valid_i  (alloc_valid_i),
    .alloc_part_i   (alloc_part_i),
    .release_valid_i(release_valid_i),
    .release_part_i (release_part_i),
    .room_next_i    (room_next_i),
    .part_ready_o   (part_ready_o),
    .occupancy_q    (occupancy_q)
);

bind qdc_return_buffer qdc_return_buffer_checker #(
    .ENTRIES   (ENTRIES),
    .SKID_DEPTH(SKID_DEPTH)
) u_qdc_return_buffer_checker (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .fe_rb_alloc_valid_i(fe_rb_alloc_valid_i),
    .fe_rb_alloc_idx_i  (fe_rb_alloc_idx_i),
    .dec_host           (dec_host),
    .dec_out_i          (dec_out_i),
    .fwd_accept         (fwd_accept),
    .wq_rb_fwd_i        (wq_rb_fwd_i),
    .rb_wq_fwd_ready_o  (rb_wq_fwd_ready_o),
    .rq_rb_cpl_i        (rq_rb_cpl_i),
    .live_q             (live_q),
    .done_q             (done_q),
    .taken_q            (taken_q),
    .id_q               (id_q),
    .take               (take),
    .grant_idx          (grant_idx),
    .grant              (grant),
    .read_valid_q       (read_valid_q),
    .skid_valid_q       (skid_valid_q),
    .skid_idx_q         (skid_idx_q),
    .skid_pop           (skid_pop),
    .in_flight_q        (in_flight_q)
);
