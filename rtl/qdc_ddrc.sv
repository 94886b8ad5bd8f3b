// DDR5 RDIMM subchannel controller top level.
module qdc_ddrc
  import qdc_pkg::*;
  import qdc_obs_pkg::*;
(
  input  logic                              clk,
  input  logic                              rst_ni,
  input  logic                              pclk,
  input  logic                              prst_ni,

  // AXI4 WRITE ADDRESS
  input  logic [AXI_ID_W-1:0]               s_axi_awid,
  input  logic [AXI_ADDR_W-1:0]             s_axi_awaddr,
  input  logic [7:0]                        s_axi_awlen,
  input  logic [2:0]                        s_axi_awsize,
  input  logic [1:0]                        s_axi_awburst,
  input  logic [AXI_USER_W-1:0]             s_axi_awuser,
  input  logic                              s_axi_awvalid,
  output logic                              s_axi_awready,

  // AXI4 WRITE DATA
  input  logic [AXI_DATA_W-1:0]             s_axi_wdata,
  input  logic [AXI_STRB_W-1:0]             s_axi_wstrb,
  input  logic                              s_axi_wlast,
  input  logic                              s_axi_wvalid,
  output logic                              s_axi_wready,

  // AXI4 WRITE RESPONSE
  output logic [AXI_ID_W-1:0]               s_axi_bid,
  output logic [1:0]                        s_axi_bresp,
  output logic                              s_axi_bvalid,
  input  logic                              s_axi_bready,

  // AXI4 READ ADDRESS
  input  logic [AXI_ID_W-1:0]               s_axi_arid,
  input  logic [AXI_ADDR_W-1:0]             s_axi_araddr,
  input  logic [7:0]                        s_axi_arlen,
  input  logic [2:0]                        s_axi_arsize,
  input  logic [1:0]                        s_axi_arburst,
  input  logic [AXI_USER_W-1:0]             s_axi_aruser,
  input  logic                              s_axi_arvalid,
  output logic                              s_axi_arready,

  // AXI4 READ DATA
  output logic [AXI_ID_W-1:0]               s_axi_rid,
  output logic [AXI_DATA_W-1:0]             s_axi_rdata,
  output logic [1:0]                        s_axi_rresp,
  output logic                              s_axi_rlast,
  output logic                              s_axi_rvalid,
  input  logic                              s_axi_rready,

  // PARTITION READY
  output logic [NUM_PART-1:0]               rd_part_ready,
  output logic [NUM_PART-1:0]               wr_part_ready,

  // APB4
  input  logic                              s_apb_psel,
  input  logic                              s_apb_penable,
  input  logic                              s_apb_pwrite,
  input  logic [APB_ADDR_W-1:0]             s_apb_paddr,
  input  logic [APB_DATA_W-1:0]             s_apb_pwdata,
  input  logic [APB_DATA_W/8-1:0]           s_apb_pstrb,
  input  logic [2:0]                        s_apb_pprot,
  output logic [APB_DATA_W-1:0]             s_apb_prdata,
  output logic                              s_apb_pready,
  output logic                              s_apb_pslverr,

  // PHY SLOT INTERFACE
  input  logic                              phy_ready,
  output logic [NUM_LANE-1:0]               phy_cmd_valid,
  output logic [NUM_LANE*SLOT_W-1:0]        phy_cmd_slot,
  output logic [NUM_LANE*4-1:0]             phy_cmd_code,
  output logic [NUM_LANE*RANK_W-1:0]        phy_cmd_rank,
  output logic [NUM_LANE*BG_W-1:0]          phy_cmd_bg,
  output logic [NUM_LANE*BA_W-1:0]          phy_cmd_ba,
  output logic [NUM_LANE*ROW_W-1:0]         phy_cmd_row,
  output logic [NUM_LANE*DRAM_COL_W-1:0]    phy_cmd_col,
  output logic [NUM_LANE-1:0]               phy_cmd_ap,
  output logic                              phy_wrdata_valid,
  output logic [SLOT_W-1:0]                 phy_wrdata_slot,
  output logic [BURST_W-1:0]                phy_wrdata,
  input  logic                              phy_rddata_valid,
  input  logic [BURST_W-1:0]                phy_rddata,

  output logic                              irq
);

  // RESETS
  logic rst_core_n;

  qdc_reset_sync u_core_reset_sync (
    .clk_i (clk),
    .rst_ni(rst_ni),
    .rst_no(rst_core_n)
  );

  // REGISTERS
  qdc_cfg_t      cfg;
  qdc_part_cfg_t part_cfg        [NUM_PART];
  logic          ref_sched_init_done;
  logic          phy_fatal;
  logic          wq_regs_poisoned_fill;
  qdc_dec_out_t  dec_out;
  logic          acct_regs_window_end;
  qdc_log_t               log_regs;
  logic                   log_regs_ce_threshold;
  qdc_log_clear_t         regs_log_clear;
  logic [ECC_COUNT_W-1:0] regs_log_threshold;
  logic                   regs_perf_clear;
  qdc_regs_pkg::qdc_perf_load_t regs_perf_load;
  logic [APB_ADDR_W-1:0]  regs_perf_addr;
  logic                   regs_perf_sample;
  logic                   regs_perf_read_low;
  logic [APB_DATA_W-1:0]  perf_regs_rdata;
  qdc_scrub_cfg_t         regs_scrub_cfg;
  qdc_scrub_status_t      scrub_regs_status;
  qdc_rd_lat_t            rb_perf_rd_lat;

  qdc_regs u_regs (
    .clk_i                 (clk),
    .rst_ni                (rst_core_n),
    .pclk_i                (pclk),
    .prst_ni               (prst_ni),
    .psel_i                (s_apb_psel),
    .penable_i             (s_apb_penable),
    .pwrite_i              (s_apb_pwrite),
    .paddr_i               (s_apb_paddr),
    .pwdata_i              (s_apb_pwdata),
    .pstrb_i               (s_apb_pstrb),
    .pprot_i               (s_apb_pprot),
    .prdata_o              (s_apb_prdata),
    .pready_o              (s_apb_pready),
    .pslverr_o             (s_apb_pslverr),
    .init_done_i           (ref_sched_init_done),
    .phy_fatal_i           (phy_fatal),
    .ue_event_i            (dec_out.valid & dec_out.ue),
    .poisoned_fill_i       (wq_regs_poisoned_fill),
    .acct_regs_window_end_i(acct_regs_window_end),
    .log_regs_i            (log_regs),
    .log_regs_ce_threshold_i(log_regs_ce_threshold),
    .regs_log_clear_o      (regs_log_clear),
    .regs_log_threshold_o  (regs_log_threshold),
    .regs_scrub_cfg_o      (regs_scrub_cfg),
    .scrub_regs_status_i   (scrub_regs_status),
    .regs_perf_clear_o     (regs_perf_clear),
    .regs_perf_load_o      (regs_perf_load),
    .regs_perf_addr_o      (regs_perf_addr),
    .regs_perf_sample_o    (regs_perf_sample),
    .regs_perf_read_low_o  (regs_perf_read_low),
    .perf_regs_rdata_i     (perf_regs_rdata),
    .cfg_o                 (cfg),
    .part_cfg_o            (part_cfg),
    .irq_o                 (irq)
  );

  // PARTITION ORDER
  // Driven by the accounting unit below.
  qdc_part_order_t part_order;

  // FRONT END
  qdc_rd_install_t fe_rq_install;
  qdc_wr_install_t fe_wq_install;
  logic            wq_fe_install_ready;
  qdc_wq_release_t wq_fe_release;
  qdc_fwd_t        wq_rb_fwd;
  logic            rb_wq_fwd_ready;
  qdc_rd_cpl_t     rq_rb_cpl;

  qdc_axi_frontend u_frontend (
    .clk_i                (clk),
    .rst_ni               (rst_core_n),
    .cfg_i                (cfg),
    .part_cfg_i           (part_cfg),
    .part_order_i         (part_order),
    .ref_sched_init_done_i(ref_sched_init_done),
    .phy_fatal_i          (phy_fatal),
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
    .rd_part_ready_o      (rd_part_ready),
    .wr_part_ready_o      (wr_part_ready),
    .fe_rq_install_o      (fe_rq_install),
    .fe_wq_install_o      (fe_wq_install),
    .wq_fe_install_ready_i(wq_fe_install_ready),
    .wq_fe_release_i      (wq_fe_release),
    .dec_out_i            (dec_out),
    .wq_rb_fwd_i          (wq_rb_fwd),
    .rb_wq_fwd_ready_o    (rb_wq_fwd_ready),
    .rq_rb_cpl_i          (rq_rb_cpl),
    .rb_perf_rd_lat_o     (rb_perf_rd_lat)
  );

  // TRANSACTION QUEUES
  qdc_issue_t       tc_issue             [NUM_LANE];
  qdc_bank_state_t  tc_bank_state        [NUM_BANK];
  qdc_sched_entry_t rq_sched_entry       [RQ_DEPTH];
  qdc_sched_entry_t wq_sched_entry       [WQ_DEPTH];
  logic [RQ_DEPTH-1:0] rq_sched_older_same_part [RQ_DEPTH];
  logic [WQ_DEPTH-1:0] wq_sched_older_same_part [WQ_DEPTH];
  logic [QCOUNT_W-1:0] wq_sched_progress_count;
  logic                wq_sched_force_write;
  logic                sched_acct_write_mode;
  qdc_col_pick_t    sched_col_pick;
  qdc_row_pick_t    sched_row_pick       [2];
  qdc_wdb_rd_t      phy_wq_wdb_rd;
  qdc_wr_data_t     wq_enc_data;

  qdc_wq_lookup_t  wq_rq_lookup;
  qdc_fill_req_t   wq_rq_fill_req;
  logic            rq_wq_fill_ready;
  qdc_fill_abort_t rq_wq_fill_abort;
  qdc_fill_abort_t rq_wq_fill_withdraw;
  logic [WQ_DEPTH-1:0] wq_rq_fill_full;
  logic [WQ_DEPTH-1:0] wq_rq_fill_foreign;
  logic [RQ_DEPTH-1:0] rq_sched_cap_exempt;
  logic [RQ_INTERNAL-1:0] sched_rq_grant_owner;
  logic [RQ_DEPTH-1:0] rq_wq_pending;
  qdc_dram_addr_t  rq_wq_addr           [RQ_DEPTH];
  logic            scrub_rq_valid;
  qdc_dram_addr_t  scrub_rq_addr;
  logic            rq_scrub_accept;
  logic            scrub_wq_valid;
  qdc_dram_addr_t  scrub_wq_addr;
  logic            wq_scrub_accept;

  qdc_read_queue u_read_queue (
    .clk_i                     (clk),
    .rst_ni                    (rst_core_n),
    .fe_rq_install_i           (fe_rq_install),
    .wq_rq_lookup_i            (wq_rq_lookup),
    .wq_rq_fill_req_i          (wq_rq_fill_req),
    .rq_wq_fill_ready_o        (rq_wq_fill_ready),
    .wq_rq_fill_full_i         (wq_rq_fill_full),
    .wq_rq_fill_foreign_i      (wq_rq_fill_foreign),
    .sched_rq_grant_owner_i    (sched_rq_grant_owner),
    .part_capped_i             (part_order.capped),
    .part_act_limited_i        (part_order.act_limited),
    .rq_wq_fill_withdraw_o     (rq_wq_fill_withdraw),
    .scrub_rq_valid_i          (scrub_rq_valid),
    .scrub_rq_addr_i           (scrub_rq_addr),
    .rq_scrub_accept_o         (rq_scrub_accept),
    .tc_issue_i                (tc_issue),
    .tc_bank_state_i           (tc_bank_state),
    .phy_fatal_i               (phy_fatal),
    .rq_sched_entry_o          (rq_sched_entry),
    .rq_sched_older_same_part_o(rq_sched_older_same_part),
    .rq_sched_cap_exempt_o     (rq_sched_cap_exempt),
    .rq_wq_pending_o           (rq_wq_pending),
    .rq_wq_addr_o              (rq_wq_addr),
    .rq_rb_cpl_o               (rq_rb_cpl),
    .rq_wq_fill_abort_o        (rq_wq_fill_abort)
  );

  qdc_write_queue u_write_queue (
    .clk_i                     (clk),
    .rst_ni                    (rst_core_n),
    .part_capped_i             (part_order.capped),
    .part_act_limited_i        (part_order.act_limited),
    .fe_wq_install_i           (fe_wq_install),
    .wq_fe_install_ready_o     (wq_fe_install_ready),
    .scrub_wq_valid_i          (scrub_wq_valid),
    .scrub_wq_addr_i           (scrub_wq_addr),
    .wq_scrub_accept_o         (wq_scrub_accept),
    .fe_rq_install_i           (fe_rq_install),
    .wq_rq_lookup_o            (wq_rq_lookup),
    .rq_wq_pending_i           (rq_wq_pending),
    .rq_wq_addr_i              (rq_wq_addr),
    .wq_rq_fill_req_o          (wq_rq_fill_req),
    .rq_wq_fill_ready_i        (rq_wq_fill_ready),
    .rq_wq_fill_abort_i        (rq_wq_fill_abort),
    .rq_wq_fill_withdraw_i     (rq_wq_fill_withdraw),
    .wq_rq_fill_full_o         (wq_rq_fill_full),
    .wq_rq_fill_foreign_o      (wq_rq_fill_foreign),
    .dec_out_i                 (dec_out),
    .sched_col_pick_i          (sched_col_pick),
    .tc_issue_i                (tc_issue),
    .tc_bank_state_i           (tc_bank_state),
    .phy_wq_wdb_rd_i           (phy_wq_wdb_rd),
    .wq_enc_data_o             (wq_enc_data),
    .wq_rb_fwd_o               (wq_rb_fwd),
    .rb_wq_fwd_ready_i         (rb_wq_fwd_ready),
    .phy_fatal_i               (phy_fatal),
    .wq_sched_entry_o          (wq_sched_entry),
    .wq_sched_older_same_part_o(wq_sched_older_same_part),
    .wq_sched_progress_count_o (wq_sched_progress_count),
    .wq_sched_force_write_o    (wq_sched_force_write),
    .wq_fe_release_o           (wq_fe_release),
    .wq_regs_poisoned_fill_o   (wq_regs_poisoned_fill)
  );

  // DRAM-SIDE ENABLE
  // Past bring-up the DRAM side runs whatever CTRL.ENABLE is, so accepted requests drain
  // and refresh keeps its schedule. Only the front end and scrub see the register bit.
  qdc_cfg_t cfg_core;

  always_comb begin
    cfg_core = cfg;
    cfg_core.enable = cfg.enable || ref_sched_init_done;
  end

  // SCHEDULER
  logic [NUM_BANK-1:0] ref_sched_block;
  logic [NUM_BANK-1:0] sched_bank_block;

  qdc_scheduler u_scheduler (
    .clk_i                     (clk),
    .rst_ni                    (rst_core_n),
    .cfg_i                     (cfg_core),
    .part_order_i              (part_order),
    .rq_sched_entry_i          (rq_sched_entry),
    .rq_sched_older_same_part_i(rq_sched_older_same_part),
    .rq_sched_cap_exempt_i     (rq_sched_cap_exempt),
    .wq_sched_entry_i          (wq_sched_entry),
    .wq_sched_older_same_part_i(wq_sched_older_same_part),
    .wq_sched_progress_count_i (wq_sched_progress_count),
    .wq_sched_force_write_i    (wq_sched_force_write),
    .tc_bank_state_i           (tc_bank_state),
    .tc_issue_i                (tc_issue),
    .ref_sched_block_i         (sched_bank_block),
    .ref_sched_init_done_i     (ref_sched_init_done),
    .sched_col_pick_o          (sched_col_pick),
    .sched_row_pick_o          (sched_row_pick),
    .sched_acct_write_mode_o   (sched_acct_write_mode),
    .sched_rq_grant_owner_o    (sched_rq_grant_owner)
  );

  // TIMING CHECKER
  qdc_maint_req_t ref_tc_maint;

  qdc_timing_checker u_timing_checker (
    .clk_i           (clk),
    .rst_ni          (rst_core_n),
    .cfg_i           (cfg_core),
    .phy_ready_i     (phy_ready),
    .phy_fatal_i     (phy_fatal),
    .sched_col_pick_i(sched_col_pick),
    .sched_row_pick_i(sched_row_pick),
    .ref_tc_maint_i  (ref_tc_maint),
    .tc_issue_o      (tc_issue),
    .tc_bank_state_o (tc_bank_state)
  );

  // REFRESH AND ROW HAMMER
  logic [NUM_BANK-1:0] rh_ref_rfm_pending;

  qdc_rh_tracker u_rh_tracker (
    .clk_i               (clk),
    .rst_ni              (rst_core_n),
    .cfg_i               (cfg_core),
    .tc_issue_i          (tc_issue),
    .rh_ref_rfm_pending_o(rh_ref_rfm_pending)
  );

  // An RFM-pending bank is blocked from the cycle its tracker bit rises, with no register in
  // between, because the tracker latency budget counts on it.
  assign sched_bank_block = ref_sched_block | rh_ref_rfm_pending;

  // The scrub requester's entries are no queued or urgent work of refresh, so they are
  // removed from what the refresh unit sees. So are requests that cannot be served until their
  // partition's window ends: those of a capped partition and row misses of an ACT-limited one.
  qdc_sched_entry_t rq_ref_entry[RQ_DEPTH];
  qdc_sched_entry_t wq_ref_entry[WQ_DEPTH];

  function automatic logic ref_held(input logic [PART_W-1:0] part, input logic hit,
                                    input logic [NUM_PART-1:0] capped,
                                    input logic [NUM_PART-1:0] act_limited);
    return capped[part] || (act_limited[part] && !hit);
  endfunction

  always_comb begin
    for (int j = 0; j < RQ_DEPTH; j++) begin
      rq_ref_entry[j] = rq_sched_entry[j];
      rq_ref_entry[j].valid = rq_sched_entry[j].valid
          && !ref_held(rq_sched_entry[j].part, rq_sched_entry[j].hit, part_order.capped,
                       part_order.act_limited)
          && (rq_sched_entry[j].tag.kind != RTAG_SCRUB)
          && !((rq_sched_entry[j].tag.kind == RTAG_FILL)
               && (rq_sched_entry[j].tag.idx == RQ_IDX_W'(WQ_SCRUB_IDX)));
    end
    for (int j = 0; j < WQ_DEPTH; j++) begin
      wq_ref_entry[j] = wq_sched_entry[j];
      wq_ref_entry[j].valid = wq_sched_entry[j].valid && (j != WQ_SCRUB_IDX)
          && !ref_held(wq_sched_entry[j].part, wq_sched_entry[j].hit, part_order.capped,
                       part_order.act_limited);
    end
  end

  qdc_refresh u_refresh (
    .clk_i                (clk),
    .rst_ni               (rst_core_n),
    .cfg_i                (cfg_core),
    .tc_issue_i           (tc_issue),
    .tc_bank_state_i      (tc_bank_state),
    .rq_sched_entry_i     (rq_ref_entry),
    .wq_sched_entry_i     (wq_ref_entry),
    .part_urgent_i        (part_order.urgent),
    .rh_ref_rfm_pending_i (rh_ref_rfm_pending),
    .ref_tc_maint_o       (ref_tc_maint),
    .ref_sched_block_o    (ref_sched_block),
    .ref_sched_init_done_o(ref_sched_init_done)
  );

  // PARTITION ACCOUNTING
  qdc_part_acct u_part_acct (
    .clk_i                 (clk),
    .rst_ni                (rst_core_n),
    .cfg_i                 (cfg),
    .part_cfg_i            (part_cfg),
    .tc_issue_i            (tc_issue),
    .rq_sched_entry_i      (rq_sched_entry),
    .wq_sched_entry_i      (wq_sched_entry),
    .sched_acct_write_mode_i(sched_acct_write_mode),
    .ref_acct_block_i      (sched_bank_block),
    .ref_acct_init_done_i  (ref_sched_init_done),
    .acct_regs_window_end_o(acct_regs_window_end),
    .acct_part_order_o     (part_order)
  );

  // PHY INTERFACE AND ECC
  qdc_burst_t          phy_dec_burst;
  qdc_dram_addr_t      phy_dec_addr;
  qdc_dram_addr_t      dec_log_addr;
  logic                dec_log_lost;
  logic                enc_phy_valid;
  logic [BURST_W-1:0]  enc_phy_burst;

  qdc_phy_if u_phy_if (
    .clk_i             (clk),
    .rst_ni            (rst_core_n),
    .cfg_i             (cfg),
    .tc_issue_i        (tc_issue),
    .phy_cmd_valid_o   (phy_cmd_valid),
    .phy_cmd_slot_o    (phy_cmd_slot),
    .phy_cmd_code_o    (phy_cmd_code),
    .phy_cmd_rank_o    (phy_cmd_rank),
    .phy_cmd_bg_o      (phy_cmd_bg),
    .phy_cmd_ba_o      (phy_cmd_ba),
    .phy_cmd_row_o     (phy_cmd_row),
    .phy_cmd_col_o     (phy_cmd_col),
    .phy_cmd_ap_o      (phy_cmd_ap),
    .phy_wq_wdb_rd_o   (phy_wq_wdb_rd),
    .enc_phy_valid_i   (enc_phy_valid),
    .enc_phy_burst_i   (enc_phy_burst),
    .phy_wrdata_valid_o(phy_wrdata_valid),
    .phy_wrdata_slot_o (phy_wrdata_slot),
    .phy_wrdata_o      (phy_wrdata),
    .phy_rddata_valid_i(phy_rddata_valid),
    .phy_rddata_i      (phy_rddata),
    .phy_dec_burst_o   (phy_dec_burst),
    .phy_dec_addr_o    (phy_dec_addr),
    .phy_fatal_o       (phy_fatal)
  );

  qdc_ecc_enc u_ecc_enc (
    .clk_i          (clk),
    .rst_ni         (rst_core_n),
    .wq_enc_data_i  (wq_enc_data),
    .enc_phy_valid_o(enc_phy_valid),
    .enc_phy_burst_o(enc_phy_burst)
  );

  qdc_ecc_dec u_ecc_dec (
    .clk_i          (clk),
    .rst_ni         (rst_core_n),
    .phy_dec_burst_i(phy_dec_burst),
    .phy_dec_addr_i (phy_dec_addr),
    .dec_out_o      (dec_out),
    .dec_log_addr_o (dec_log_addr),
    .dec_log_lost_o (dec_log_lost)
  );

  // PATROL SCRUB
  qdc_scrub u_scrub (
    .clk_i                (clk),
    .rst_ni               (rst_core_n),
    .map_cfg_i            (cfg.map),
    .regs_scrub_cfg_i     (regs_scrub_cfg),
    .regs_scrub_ctrl_enable_i(cfg.enable),
    .ref_scrub_init_done_i(ref_sched_init_done),
    .phy_fatal_i          (phy_fatal),
    .dec_out_i            (dec_out),
    .scrub_rq_valid_o     (scrub_rq_valid),
    .scrub_rq_addr_o      (scrub_rq_addr),
    .rq_scrub_accept_i    (rq_scrub_accept),
    .scrub_wq_valid_o     (scrub_wq_valid),
    .scrub_wq_addr_o      (scrub_wq_addr),
    .wq_scrub_accept_i    (wq_scrub_accept),
    .scrub_regs_status_o  (scrub_regs_status)
  );

  // ERROR LOG AND COUNTERS
  qdc_ecc_log u_ecc_log (
    .clk_i                  (clk),
    .rst_ni                 (rst_core_n),
    .dec_out_i              (dec_out),
    .dec_log_addr_i         (dec_log_addr),
    .dec_log_lost_i         (dec_log_lost),
    .regs_log_clear_i       (regs_log_clear),
    .regs_log_threshold_i   (regs_log_threshold),
    .log_regs_o             (log_regs),
    .log_regs_ce_threshold_o(log_regs_ce_threshold)
  );

  qdc_perf_counters u_perf_counters (
    .clk_i                 (clk),
    .rst_ni                (rst_core_n),
    .cfg_i                 (cfg),
    .acct_perf_window_end_i(acct_regs_window_end),
    .fe_perf_rd_accept_i   (s_axi_arvalid && s_axi_arready),
    .fe_perf_rd_part_i     (s_axi_aruser),
    .fe_perf_wr_accept_i   (s_axi_awvalid && s_axi_awready),
    .fe_perf_wr_part_i     (s_axi_awuser),
    .tc_issue_i            (tc_issue),
    .part_capped_i         (part_order.capped),
    .rb_perf_rd_lat_i      (rb_perf_rd_lat),
    .regs_perf_clear_i     (regs_perf_clear),
    .regs_perf_load_i      (regs_perf_load),
    .regs_perf_addr_i      (regs_perf_addr),
    .regs_perf_sample_i    (regs_perf_sample),
    .regs_perf_read_low_i  (regs_perf_read_low),
    .perf_regs_rdata_o     (perf_regs_rdata)
  );

endmodule
