// Host front end: AXI4 slave, request decode, per-partition ready bits and the return buffer.
module qdc_axi_frontend
  import qdc_pkg::*;
  import qdc_obs_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // The front end uses only the enable, the address map, the reserves and the capped
    // and ACT-limited bits of these shared structures.
    /* verilator lint_off UNUSEDSIGNAL */
    input  qdc_cfg_t                         cfg_i,
    input  qdc_part_cfg_t                    part_cfg_i           [NUM_PART],
    input  qdc_part_order_t                  part_order_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             ref_sched_init_done_i,
    input  logic                             phy_fatal_i,
    input  logic            [  AXI_ID_W-1:0] s_axi_awid,
    input  logic            [AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic            [           7:0] s_axi_awlen,
    input  logic            [           2:0] s_axi_awsize,
    input  logic            [           1:0] s_axi_awburst,
    input  logic            [AXI_USER_W-1:0] s_axi_awuser,
    input  logic                             s_axi_awvalid,
    output logic                             s_axi_awready,
    input  logic            [AXI_DATA_W-1:0] s_axi_wdata,
    input  logic            [AXI_STRB_W-1:0] s_axi_wstrb,
    // Write beats are counted from AWLEN, so WLAST is never looked at.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                             s_axi_wlast,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             s_axi_wvalid,
    output logic                             s_axi_wready,
    output logic            [  AXI_ID_W-1:0] s_axi_bid,
    output logic            [           1:0] s_axi_bresp,
    output logic                             s_axi_bvalid,
    input  logic                             s_axi_bready,
    input  logic            [  AXI_ID_W-1:0] s_axi_arid,
    input  logic            [AXI_ADDR_W-1:0] s_axi_araddr,
    input  logic            [           7:0] s_axi_arlen,
    input  logic            [           2:0] s_axi_arsize,
    input  logic            [           1:0] s_axi_arburst,
    input  logic            [AXI_USER_W-1:0] s_axi_aruser,
    input  logic                             s_axi_arvalid,
    output logic                             s_axi_arready,
    output logic            [  AXI_ID_W-1:0] s_axi_rid,
    output logic            [AXI_DATA_W-1:0] s_axi_rdata,
    output logic            [           1:0] s_axi_rresp,
    output logic                             s_axi_rlast,
    output logic                             s_axi_rvalid,
    input  logic                             s_axi_rready,
    output logic            [  NUM_PART-1:0] rd_part_ready_o,
    output logic            [  NUM_PART-1:0] wr_part_ready_o,
    output qdc_rd_install_t                  fe_rq_install_o,
    output qdc_wr_install_t                  fe_wq_install_o,
    input  logic                             wq_fe_install_ready_i,
    input  qdc_wq_release_t                  wq_fe_release_i,
    input  qdc_dec_out_t                     dec_out_i,
    input  qdc_fwd_t                         wq_rb_fwd_i,
    output logic                             rb_wq_fwd_ready_o,
    input  qdc_rd_cpl_t                      rq_rb_cpl_i,
    output qdc_rd_lat_t                      rb_perf_rd_lat_o
);

  // ENABLE AND CONFIGURATION
  // Once bring-up is done the hold registers and credit keep running with CTRL.ENABLE
  // low, so requests already accepted still take their entries. The register bit
  // only gates the ready outputs.
  logic                         enable;
  logic                         accept;
  qdc_part_cfg_t [NUM_PART-1:0] part_cfg;

  assign enable = ref_sched_init_done_i;
  assign accept = cfg_i.enable;

  always_comb begin
    for (int unsigned part = 0; part < NUM_PART; part++) begin
      part_cfg[part] = part_cfg_i[part];
    end
  end

  // READ REQUESTS
  logic                fe_rb_alloc_valid;
  logic [RQ_IDX_W-1:0] fe_rb_alloc_idx;
  logic [AXI_ID_W-1:0] fe_rb_alloc_id;
  logic [  PART_W-1:0] fe_rb_alloc_part;
  logic [         1:0] fe_rb_alloc_resp;
  logic [         7:0] fe_rb_alloc_len;
  logic                rb_fe_release_valid;
  logic [RQ_IDX_W-1:0] rb_fe_release_idx;
  logic [  PART_W-1:0] rb_fe_release_part;

  qdc_fe_read u_read (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .enable_i             (enable),
      .accept_i             (accept),
      .phy_fatal_i          (phy_fatal_i),
      .map_cfg_i            (cfg_i.map),
      .part_cfg_i           (part_cfg),
      .capped_i             (part_order_i.capped),
      .act_limited_i        (part_order_i.act_limited),
      .s_axi_arid           (s_axi_arid),
      .s_axi_araddr         (s_axi_araddr),
      .s_axi_arlen          (s_axi_arlen),
      .s_axi_arsize         (s_axi_arsize),
      .s_axi_arburst        (s_axi_arburst),
      .s_axi_aruser         (s_axi_aruser),
      .s_axi_arvalid        (s_axi_arvalid),
      .s_axi_arready        (s_axi_arready),
      .rd_part_ready_o      (rd_part_ready_o),
      .fe_rq_install_o      (fe_rq_install_o),
      .fe_rb_alloc_valid_o  (fe_rb_alloc_valid),
      .fe_rb_alloc_idx_o    (fe_rb_alloc_idx),
      .fe_rb_alloc_id_o     (fe_rb_alloc_id),
      .fe_rb_alloc_part_o   (fe_rb_alloc_part),
      .fe_rb_alloc_resp_o   (fe_rb_alloc_resp),
      .fe_rb_alloc_len_o    (fe_rb_alloc_len),
      .rb_fe_release_valid_i(rb_fe_release_valid),
      .rb_fe_release_idx_i  (rb_fe_release_idx),
      .rb_fe_release_part_i (rb_fe_release_part)
  );

  // WRITE REQUESTS
  qdc_fe_write u_write (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .enable_i             (enable),
      .accept_i             (accept),
      .phy_fatal_i          (phy_fatal_i),
      .map_cfg_i            (cfg_i.map),
      .part_cfg_i           (part_cfg),
      .capped_i             (part_order_i.capped),
      .act_limited_i        (part_order_i.act_limited),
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
      .s_axi_wvalid         (s_axi_wvalid),
      .s_axi_wready         (s_axi_wready),
      .s_axi_bid            (s_axi_bid),
      .s_axi_bresp          (s_axi_bresp),
      .s_axi_bvalid         (s_axi_bvalid),
      .s_axi_bready         (s_axi_bready),
      .wr_part_ready_o      (wr_part_ready_o),
      .fe_wq_install_o      (fe_wq_install_o),
      .wq_fe_install_ready_i(wq_fe_install_ready_i),
      .wq_fe_release_i      (wq_fe_release_i)
  );

  // RETURN BUFFER
  qdc_return_buffer u_return_buffer (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .phy_fatal_i          (phy_fatal_i),
      .fe_rb_ar_handshake_i (s_axi_arvalid && s_axi_arready),
      .fe_rb_alloc_valid_i  (fe_rb_alloc_valid),
      .fe_rb_alloc_idx_i    (fe_rb_alloc_idx),
      .fe_rb_alloc_id_i     (fe_rb_alloc_id),
      .fe_rb_alloc_part_i   (fe_rb_alloc_part),
      .fe_rb_alloc_resp_i   (fe_rb_alloc_resp),
      .fe_rb_alloc_len_i    (fe_rb_alloc_len),
      .dec_out_i            (dec_out_i),
      .wq_rb_fwd_i          (wq_rb_fwd_i),
      .rb_wq_fwd_ready_o    (rb_wq_fwd_ready_o),
      .rq_rb_cpl_i          (rq_rb_cpl_i),
      .s_axi_rid            (s_axi_rid),
      .s_axi_rdata          (s_axi_rdata),
      .s_axi_rresp          (s_axi_rresp),
      .s_axi_rlast          (s_axi_rlast),
      .s_axi_rvalid         (s_axi_rvalid),
      .s_axi_rready         (s_axi_rready),
      .rb_fe_release_valid_o(rb_fe_release_valid),
      .rb_fe_release_idx_o  (rb_fe_release_idx),
      .rb_fe_release_part_o (rb_fe_release_part),
      .rb_perf_rd_lat_o     (rb_perf_rd_lat_o)
  );

endmodule
