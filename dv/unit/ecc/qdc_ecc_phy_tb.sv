// Unit test harness for the encoder, decoder, PHY interface and refresh, with flat ports.
module qdc_ecc_phy_tb
  import qdc_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // configuration
    input  logic                                   cfg_enable_i,
    input  logic [                      TCK_W-1:0] cfg_cl_i,
    input  logic [                      TCK_W-1:0] cfg_cwl_i,
    input  logic [                  PHY_LAT_W-1:0] cfg_phy_rd_lat_i,
    input  logic [                      TCK_W-1:0] cfg_t_rc_i,
    input  logic [                    TREFI_W-1:0] cfg_t_refi_i,
    input  logic [                     TRFC_W-1:0] cfg_t_rfc_i,
    input  logic [                     TRFC_W-1:0] cfg_t_rfcsb_i,
    input  logic                                   cfg_two_ranks_i,
    input  logic                                   cfg_same_bank_i,
    input  logic                                   cfg_rfm_all_bank_i,
    input  logic [                            2:0] cfg_postpone_max_i,
    input  logic [                            2:0] cfg_pullin_max_i,
    // issued commands
    input  logic [NUM_LANE*$bits(qdc_issue_t)-1:0] tc_issue_flat_i,
    // encoder alone
    input  logic                                   enc_valid_i,
    input  logic                                   enc_poison_i,
    input  logic [                 AXI_DATA_W-1:0] enc_data_i,
    output logic                                   enc_valid_o,
    output logic [                    BURST_W-1:0] enc_burst_o,
    // decoder alone
    input  logic                                   dec_valid_i,
    input  logic [        $bits(qdc_rd_tag_t)-1:0] dec_tag_i,
    input  logic                                   dec_phy_error_i,
    input  logic [                    BURST_W-1:0] dec_data_i,
    output logic                                   dec_valid_o,
    output logic [        $bits(qdc_rd_tag_t)-1:0] dec_tag_o,
    output logic                                   dec_ce_o,
    output logic                                   dec_ue_o,
    output logic [                            3:0] dec_device_o,
    output logic [                           15:0] dec_syndrome_o,
    output logic [                 AXI_DATA_W-1:0] dec_data_o,
    // write launch through the PHY interface
    output logic                                   wdb_rd_valid_o,
    output logic [                   WQ_IDX_W-1:0] wdb_rd_idx_o,
    input  logic                                   wdb_valid_i,
    input  logic                                   wdb_poison_i,
    input  logic [                 AXI_DATA_W-1:0] wdb_data_i,
    output logic                                   phy_wrdata_valid_o,
    output logic [                     SLOT_W-1:0] phy_wrdata_slot_o,
    output logic [                    BURST_W-1:0] phy_wrdata_o,
    // command lanes
    output logic [                   NUM_LANE-1:0] phy_cmd_valid_o,
    output logic [            NUM_LANE*SLOT_W-1:0] phy_cmd_slot_o,
    output logic [  NUM_LANE*$bits(qdc_cmd_e)-1:0] phy_cmd_code_o,
    output logic [            NUM_LANE*RANK_W-1:0] phy_cmd_rank_o,
    output logic [              NUM_LANE*BG_W-1:0] phy_cmd_bg_o,
    output logic [              NUM_LANE*BA_W-1:0] phy_cmd_ba_o,
    output logic [             NUM_LANE*ROW_W-1:0] phy_cmd_row_o,
    output logic [        NUM_LANE*DRAM_COL_W-1:0] phy_cmd_col_o,
    output logic [                   NUM_LANE-1:0] phy_cmd_ap_o,
    // read capture
    input  logic                                   phy_rddata_valid_i,
    input  logic [                    BURST_W-1:0] phy_rddata_i,
    output logic                                   rd_valid_o,
    output logic [        $bits(qdc_rd_tag_t)-1:0] rd_tag_o,
    output logic                                   rd_phy_error_o,
    output logic [                    BURST_W-1:0] rd_data_o,
    output logic                                   phy_fatal_o,
    // refresh
    input  logic [                   RQ_DEPTH-1:0] rq_valid_i,
    input  logic [            RQ_DEPTH*BANK_W-1:0] rq_bank_i,
    input  logic [            RQ_DEPTH*PART_W-1:0] rq_part_i,
    input  logic [                   WQ_DEPTH-1:0] wq_valid_i,
    input  logic [            WQ_DEPTH*BANK_W-1:0] wq_bank_i,
    input  logic [                   NUM_PART-1:0] part_urgent_i,
    input  logic [                   NUM_BANK-1:0] rfm_pending_i,
    input  logic [                   NUM_BANK-1:0] bank_open_i,
    output logic                                   maint_valid_o,
    output logic [           $bits(qdc_cmd_e)-1:0] maint_cmd_o,
    output logic [                     RANK_W-1:0] maint_rank_o,
    output logic [                       BG_W-1:0] maint_bg_o,
    output logic [                       BA_W-1:0] maint_ba_o,
    output logic [                   NUM_BANK-1:0] block_o,
    output logic                                   init_done_o
);

  // CONFIGURATION
  qdc_cfg_t cfg;

  always_comb begin
    cfg                      = '0;
    cfg.enable               = cfg_enable_i;
    cfg.tim.cl               = cfg_cl_i;
    cfg.tim.cwl              = cfg_cwl_i;
    cfg.tim.phy_rd_lat       = cfg_phy_rd_lat_i;
    cfg.tim.t_rc             = cfg_t_rc_i;
    cfg.tim.t_refi           = cfg_t_refi_i;
    cfg.tim.t_rfc            = cfg_t_rfc_i;
    cfg.tim.t_rfcsb          = cfg_t_rfcsb_i;
    cfg.map.two_ranks        = cfg_two_ranks_i;
    cfg.refresh.same_bank    = cfg_same_bank_i;
    cfg.refresh.rfm_all_bank = cfg_rfm_all_bank_i;
    cfg.refresh.postpone_max = cfg_postpone_max_i;
    cfg.refresh.pullin_max   = cfg_pullin_max_i;
  end

  qdc_issue_t tc_issue[NUM_LANE];

  always_comb begin
    for (int unsigned lane = 0; lane < NUM_LANE; lane++) begin
      tc_issue[lane] = tc_issue_flat_i[lane*$bits(qdc_issue_t)+:$bits(qdc_issue_t)];
    end
  end

  // ENCODER ALONE
  qdc_wr_data_t enc_in;

  assign enc_in = '{valid: enc_valid_i, poison: enc_poison_i, data: enc_data_i};

  qdc_ecc_enc u_enc (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .wq_enc_data_i  (enc_in),
      .enc_phy_valid_o(enc_valid_o),
      .enc_phy_burst_o(enc_burst_o)
  );

  // DECODER ALONE
  qdc_burst_t   dec_in;
  qdc_dec_out_t dec_out;

  assign dec_in = '{
          valid: dec_valid_i,
          tag: dec_tag_i,
          phy_error: dec_phy_error_i,
          data: dec_data_i
      };

  qdc_ecc_dec u_dec (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .phy_dec_burst_i(dec_in),
      .dec_out_o      (dec_out)
  );

  assign dec_valid_o    = dec_out.valid;
  assign dec_tag_o      = dec_out.tag;
  assign dec_ce_o       = dec_out.ce;
  assign dec_ue_o       = dec_out.ue;
  assign dec_device_o   = dec_out.device;
  assign dec_syndrome_o = dec_out.syndrome;
  assign dec_data_o     = dec_out.data;

  // WRITE LAUNCH PATH
  qdc_wr_data_t               wdb_data;
  qdc_wdb_rd_t                wdb_rd;
  logic                       launch_valid;
  logic         [BURST_W-1:0] launch_burst;
  qdc_burst_t                 rd_burst;

  assign wdb_data = '{valid: wdb_valid_i, poison: wdb_poison_i, data: wdb_data_i};

  qdc_ecc_enc u_enc_launch (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .wq_enc_data_i  (wdb_data),
      .enc_phy_valid_o(launch_valid),
      .enc_phy_burst_o(launch_burst)
  );

  qdc_phy_if u_phy_if (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg),
      .tc_issue_i        (tc_issue),
      .phy_cmd_valid_o   (phy_cmd_valid_o),
      .phy_cmd_slot_o    (phy_cmd_slot_o),
      .phy_cmd_code_o    (phy_cmd_code_o),
      .phy_cmd_rank_o    (phy_cmd_rank_o),
      .phy_cmd_bg_o      (phy_cmd_bg_o),
      .phy_cmd_ba_o      (phy_cmd_ba_o),
      .phy_cmd_row_o     (phy_cmd_row_o),
      .phy_cmd_col_o     (phy_cmd_col_o),
      .phy_cmd_ap_o      (phy_cmd_ap_o),
      .phy_wq_wdb_rd_o   (wdb_rd),
      .enc_phy_valid_i   (launch_valid),
      .enc_phy_burst_i   (launch_burst),
      .phy_wrdata_valid_o(phy_wrdata_valid_o),
      .phy_wrdata_slot_o (phy_wrdata_slot_o),
      .phy_wrdata_o      (phy_wrdata_o),
      .phy_rddata_valid_i(phy_rddata_valid_i),
      .phy_rddata_i      (phy_rddata_i),
      .phy_dec_burst_o   (rd_burst),
      .phy_fatal_o       (phy_fatal_o)
  );

  assign wdb_rd_valid_o = wdb_rd.valid;
  assign wdb_rd_idx_o   = wdb_rd.idx;
  assign rd_valid_o     = rd_burst.valid;
  assign rd_tag_o       = rd_burst.tag;
  assign rd_phy_error_o = rd_burst.phy_error;
  assign rd_data_o      = rd_burst.data;

  // REFRESH
  qdc_sched_entry_t rq_entry  [RQ_DEPTH];
  qdc_sched_entry_t wq_entry  [WQ_DEPTH];
  qdc_maint_req_t   maint;
  qdc_bank_state_t  bank_state[NUM_BANK];

  always_comb begin
    for (int unsigned entry = 0; entry < RQ_DEPTH; entry++) begin
      rq_entry[entry]       = '0;
      rq_entry[entry].valid = rq_valid_i[entry];
      rq_entry[entry].bank  = rq_bank_i[entry*BANK_W+:BANK_W];
      rq_entry[entry].part  = rq_part_i[entry*PART_W+:PART_W];
    end
    for (int unsigned bank = 0; bank < NUM_BANK; bank++) begin
      bank_state[bank]      = '0;
      bank_state[bank].open = bank_open_i[bank];
    end
    for (int unsigned entry = 0; entry < WQ_DEPTH; entry++) begin
      wq_entry[entry]       = '0;
      wq_entry[entry].valid = wq_valid_i[entry];
      wq_entry[entry].bank  = wq_bank_i[entry*BANK_W+:BANK_W];
    end
  end

  qdc_refresh u_refresh (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .cfg_i                (cfg),
      .tc_issue_i           (tc_issue),
      .tc_bank_state_i      (bank_state),
      .rq_sched_entry_i     (rq_entry),
      .wq_sched_entry_i     (wq_entry),
      .part_urgent_i        (part_urgent_i),
      .rh_ref_rfm_pending_i (rfm_pending_i),
      .ref_tc_maint_o       (maint),
      .ref_sched_block_o    (block_o),
      .ref_sched_init_done_o(init_done_o)
  );

  assign maint_valid_o = maint.valid;
  assign maint_cmd_o   = maint.cmd;
  assign maint_rank_o  = maint.rank;
  assign maint_bg_o    = maint.bg;
  assign maint_ba_o    = maint.ba;

endmodule
