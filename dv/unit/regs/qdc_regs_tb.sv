// Testbench top for the register file with flat ports for cocotb.
module qdc_regs_tb
  import qdc_pkg::*;
  import qdc_obs_pkg::*;
(
    input logic clk,
    input logic rst_ni,
    input logic pclk,
    input logic prst_ni,

    input  logic                    s_apb_psel,
    input  logic                    s_apb_penable,
    input  logic                    s_apb_pwrite,
    input  logic [  APB_ADDR_W-1:0] s_apb_paddr,
    input  logic [  APB_DATA_W-1:0] s_apb_pwdata,
    input  logic [APB_DATA_W/8-1:0] s_apb_pstrb,
    input  logic [             2:0] s_apb_pprot,
    output logic [  APB_DATA_W-1:0] s_apb_prdata,
    output logic                    s_apb_pready,
    output logic                    s_apb_pslverr,

    input logic init_done,
    input logic phy_fatal,
    input logic ue_event,
    input logic poisoned_fill,
    input logic window_end,

    input logic                              dec_valid,
    input logic                              dec_ce,
    input logic                              dec_ue,
    input logic                              dec_lost,
    input logic [                       1:0] dec_kind,
    input logic [              DEVICE_W-1:0] dec_device,
    input logic [            SYNDROME_W-1:0] dec_syndrome,
    input logic [$bits(qdc_dram_addr_t)-1:0] dec_addr,

    input logic                         rd_accept,
    input logic [           PART_W-1:0] rd_part,
    input logic                         wr_accept,
    input logic [           PART_W-1:0] wr_part,
    input logic [         NUM_PART-1:0] capped,
    input logic [         NUM_LANE-1:0] issue_valid,
    input logic [       NUM_LANE*4-1:0] issue_cmd,
    input logic [  NUM_LANE*PART_W-1:0] issue_part,
    input logic [         NUM_LANE-1:0] issue_charged,
    input logic [       NUM_LANE*2-1:0] issue_kind,
    input logic [NUM_LANE*RQ_IDX_W-1:0] issue_idx,

    input logic                ar_handshake,
    input logic                alloc_valid,
    input logic [RQ_IDX_W-1:0] alloc_idx,
    input logic                r_done,
    input logic [RQ_IDX_W-1:0] r_done_idx,
    input logic [  PART_W-1:0] r_done_part,

    input  logic                        scrub_step,
    input  logic [  SCRUB_PASSES_W-1:0] scrub_passes,
    output logic                        scrub_enable,
    output logic [SCRUB_INTERVAL_W-1:0] scrub_interval,
    output logic                        scrub_pos_write,
    output logic [     LINE_ADDR_W-1:0] scrub_pos_out,

    output logic [              $bits(qdc_cfg_t)-1:0] cfg,
    output logic [NUM_PART*$bits(qdc_part_cfg_t)-1:0] part_cfg,
    output logic                                      irq
);

  logic                                           rst_core_n;
  qdc_cfg_t                                       cfg_struct;
  qdc_part_cfg_t                                  part_cfg_array        [NUM_PART];

  qdc_log_t                                       log_regs;
  logic                                           log_regs_ce_threshold;
  qdc_log_clear_t                                 regs_log_clear;
  logic                         [ECC_COUNT_W-1:0] regs_log_threshold;
  logic                                           regs_perf_clear;
  qdc_regs_pkg::qdc_perf_load_t                   regs_perf_load;
  logic                         [ APB_ADDR_W-1:0] regs_perf_addr;
  logic                                           regs_perf_sample;
  logic                                           regs_perf_read_low;
  logic                         [ APB_DATA_W-1:0] perf_regs_rdata;
  qdc_dec_out_t                                   dec_out;
  qdc_issue_t                                     issue                 [NUM_LANE];
  qdc_rd_lat_t                                    rb_perf_rd_lat;
  qdc_scrub_cfg_t                                 regs_scrub_cfg;
  qdc_scrub_status_t                              scrub_regs_status;

  qdc_reset_sync u_core_reset_sync (
      .clk_i (clk),
      .rst_ni(rst_ni),
      .rst_no(rst_core_n)
  );

  qdc_regs u_regs (
      .clk_i                  (clk),
      .rst_ni                 (rst_core_n),
      .pclk_i                 (pclk),
      .prst_ni                (prst_ni),
      .psel_i                 (s_apb_psel),
      .penable_i              (s_apb_penable),
      .pwrite_i               (s_apb_pwrite),
      .paddr_i                (s_apb_paddr),
      .pwdata_i               (s_apb_pwdata),
      .pstrb_i                (s_apb_pstrb),
      .pprot_i                (s_apb_pprot),
      .prdata_o               (s_apb_prdata),
      .pready_o               (s_apb_pready),
      .pslverr_o              (s_apb_pslverr),
      .init_done_i            (init_done),
      .phy_fatal_i            (phy_fatal),
      .ue_event_i             (ue_event || (dec_valid && dec_ue)),
      .poisoned_fill_i        (poisoned_fill),
      .acct_regs_window_end_i (window_end),
      .log_regs_i             (log_regs),
      .log_regs_ce_threshold_i(log_regs_ce_threshold),
      .regs_log_clear_o       (regs_log_clear),
      .regs_log_threshold_o   (regs_log_threshold),
      .regs_scrub_cfg_o       (regs_scrub_cfg),
      .scrub_regs_status_i    (scrub_regs_status),
      .regs_perf_clear_o      (regs_perf_clear),
      .regs_perf_load_o       (regs_perf_load),
      .regs_perf_addr_o       (regs_perf_addr),
      .regs_perf_sample_o     (regs_perf_sample),
      .regs_perf_read_low_o   (regs_perf_read_low),
      .perf_regs_rdata_i      (perf_regs_rdata),
      .cfg_o                  (cfg_struct),
      .part_cfg_o             (part_cfg_array),
      .irq_o                  (irq)
  );

  assign cfg = cfg_struct;

  // SCRUB UNIT STAND-IN
  // Takes a written position as the scrub unit would and steps it on request.
  logic [LINE_ADDR_W-1:0] scrub_pos_q;

  always_ff @(posedge clk or negedge rst_core_n) begin
    if (!rst_core_n) begin
      scrub_pos_q <= '0;
    end else if (regs_scrub_cfg.pos_write) begin
      scrub_pos_q <= regs_scrub_cfg.pos;
    end else if (scrub_step) begin
      scrub_pos_q <= scrub_pos_q + LINE_ADDR_W'(1);
    end
  end

  assign scrub_regs_status = '{pos: scrub_pos_q, passes: scrub_passes};
  assign scrub_enable = regs_scrub_cfg.enable;
  assign scrub_interval = regs_scrub_cfg.interval;
  assign scrub_pos_write = regs_scrub_cfg.pos_write;
  assign scrub_pos_out = regs_scrub_cfg.pos;

  // ERROR LOG
  always_comb begin
    dec_out          = '0;
    dec_out.valid    = dec_valid;
    dec_out.tag.kind = qdc_rtag_kind_e'(dec_kind);
    dec_out.ce       = dec_ce;
    dec_out.ue       = dec_ue;
    dec_out.device   = dec_device;
    dec_out.syndrome = dec_syndrome;
  end

  qdc_ecc_log u_ecc_log (
      .clk_i                  (clk),
      .rst_ni                 (rst_core_n),
      .dec_out_i              (dec_out),
      .dec_log_addr_i         (qdc_dram_addr_t'(dec_addr)),
      .dec_log_lost_i         (dec_lost),
      .regs_log_clear_i       (regs_log_clear),
      .regs_log_threshold_i   (regs_log_threshold),
      .log_regs_o             (log_regs),
      .log_regs_ce_threshold_o(log_regs_ce_threshold)
  );

  // COUNTERS
  always_comb begin
    for (int unsigned lane = 0; lane < NUM_LANE; lane++) begin
      issue[lane]          = '0;
      issue[lane].valid    = issue_valid[lane];
      issue[lane].cmd      = qdc_cmd_e'(issue_cmd[lane*4+:4]);
      issue[lane].part     = issue_part[lane*PART_W+:PART_W];
      issue[lane].charged  = issue_charged[lane];
      issue[lane].tag.kind = qdc_rtag_kind_e'(issue_kind[lane*2+:2]);
      issue[lane].idx      = issue_idx[lane*RQ_IDX_W+:RQ_IDX_W];
    end
  end

  qdc_rd_latency u_rd_latency (
      .clk_i              (clk),
      .rst_ni             (rst_core_n),
      .ar_handshake_i     (ar_handshake),
      .fe_rb_alloc_valid_i(alloc_valid),
      .fe_rb_alloc_idx_i  (alloc_idx),
      .r_done_valid_i     (r_done),
      .r_done_idx_i       (r_done_idx),
      .r_done_part_i      (r_done_part),
      .rb_perf_rd_lat_o   (rb_perf_rd_lat)
  );

  qdc_perf_counters u_perf_counters (
      .clk_i                 (clk),
      .rst_ni                (rst_core_n),
      .cfg_i                 (cfg_struct),
      .acct_perf_window_end_i(window_end),
      .fe_perf_rd_accept_i   (rd_accept),
      .fe_perf_rd_part_i     (rd_part),
      .fe_perf_wr_accept_i   (wr_accept),
      .fe_perf_wr_part_i     (wr_part),
      .tc_issue_i            (issue),
      .part_capped_i         (capped),
      .rb_perf_rd_lat_i      (rb_perf_rd_lat),
      .regs_perf_clear_i     (regs_perf_clear),
      .regs_perf_load_i      (regs_perf_load),
      .regs_perf_addr_i      (regs_perf_addr),
      .regs_perf_sample_i    (regs_perf_sample),
      .regs_perf_read_low_i  (regs_perf_read_low),
      .perf_regs_rdata_o     (perf_regs_rdata)
  );

  for (genvar part = 0; part < NUM_PART; part++) begin : g_part
    assign part_cfg[part*$bits(qdc_part_cfg_t)+:$bits(qdc_part_cfg_t)] = part_cfg_array[part];
  end

endmodule
