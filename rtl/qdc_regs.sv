// Register file in the core clock domain, reached from APB through qdc_apb_slave.
module qdc_regs
  import qdc_pkg::*;
  import qdc_obs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,  // core reset, synchronized to clk_i
    input logic pclk_i,
    input logic prst_ni, // APB reset, raw

    // APB4
    input  logic                    psel_i,
    // Decisions use psel alone, because no response is given before the
    // access phase. Protection attributes are not checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [  APB_ADDR_W-1:0] paddr_i,
    input  logic [  APB_DATA_W-1:0] pwdata_i,
    input  logic [APB_DATA_W/8-1:0] pstrb_i,
    input  logic [             2:0] pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [  APB_DATA_W-1:0] prdata_o,
    output logic                    pready_o,
    output logic                    pslverr_o,

    // Status and interrupt sources
    input logic init_done_i,
    input logic phy_fatal_i,
    input logic ue_event_i,
    input logic poisoned_fill_i,
    input logic acct_regs_window_end_i,

    // Error log
    input  qdc_log_t                         log_regs_i,
    input  logic                             log_regs_ce_threshold_i,
    output qdc_log_clear_t                   regs_log_clear_o,
    output logic           [ECC_COUNT_W-1:0] regs_log_threshold_o,

    // Patrol scrub
    output qdc_scrub_cfg_t    regs_scrub_cfg_o,
    input  qdc_scrub_status_t scrub_regs_status_i,

    // Counters
    output logic                                          regs_perf_clear_o,
    output qdc_regs_pkg::qdc_perf_load_t                  regs_perf_load_o,
    output logic                         [APB_ADDR_W-1:0] regs_perf_addr_o,
    output logic                                          regs_perf_sample_o,
    output logic                                          regs_perf_read_low_o,
    input  logic                         [APB_DATA_W-1:0] perf_regs_rdata_i,

    output qdc_cfg_t      cfg_o,
    output qdc_part_cfg_t part_cfg_o[NUM_PART],
    output logic          irq_o
);

  // RESETS AND CROSSING
  logic                  prst_sync_n;
  logic                  apb_regs_req;
  logic                  apb_regs_alive;
  logic                  apb_regs_phase;
  logic                  apb_regs_write;
  logic [APB_ADDR_W-1:0] apb_regs_addr;
  logic [APB_DATA_W-1:0] apb_regs_wdata;
  logic                  regs_apb_core_up_q;
  logic                  regs_apb_ack_q;
  logic                  regs_apb_link_q;
  logic                  regs_apb_link_phase_q;
  logic                  regs_apb_need_low_q;
  logic [APB_DATA_W-1:0] regs_apb_rdata_q;
  logic                  regs_apb_err_q;

  qdc_reset_sync u_apb_reset_sync (
      .clk_i (pclk_i),
      .rst_ni(prst_ni),
      .rst_no(prst_sync_n)
  );

  qdc_apb_slave u_apb_slave (
      .pclk_i               (pclk_i),
      .prst_ni              (prst_sync_n),
      .psel_i               (psel_i),
      .pwrite_i             (pwrite_i),
      .paddr_i              (paddr_i),
      .pwdata_i             (pwdata_i),
      .pstrb_i              (pstrb_i),
      .prdata_o             (prdata_o),
      .pready_o             (pready_o),
      .pslverr_o            (pslverr_o),
      .apb_regs_req_o       (apb_regs_req),
      .apb_regs_alive_o     (apb_regs_alive),
      .apb_regs_phase_o     (apb_regs_phase),
      .apb_regs_write_o     (apb_regs_write),
      .apb_regs_addr_o      (apb_regs_addr),
      .apb_regs_wdata_o     (apb_regs_wdata),
      .regs_apb_core_up_i   (regs_apb_core_up_q),
      .regs_apb_ack_i       (regs_apb_ack_q),
      .regs_apb_link_i      (regs_apb_link_q),
      .regs_apb_link_phase_i(regs_apb_link_phase_q),
      .regs_apb_need_low_i  (regs_apb_need_low_q),
      .regs_apb_rdata_i     (regs_apb_rdata_q),
      .regs_apb_err_i       (regs_apb_err_q)
  );

  // CORE HANDSHAKE
  localparam int unsigned HANDSHAKE_SYNC_W = 4;

  logic req_sync;
  logic alive_sync;
  logic phase_sync;
  logic sync_valid;
  logic access;
  logic req_held_q;

  // The constant bit marks when the synchronizer holds real samples again
  // after a core reset, so its reset zeros are never taken for a low alive.
  qdc_sync #(
      .WIDTH(HANDSHAKE_SYNC_W)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   ({apb_regs_req, apb_regs_alive, apb_regs_phase, 1'b1}),
      .q_o   ({req_sync, alive_sync, phase_sync, sync_valid})
  );

  // An access waits one cycle after the request is seen, so the counter
  // unit can sample the steady offset under req_sync before it.
  assign access = regs_apb_link_q && alive_sync && req_sync && req_held_q && !regs_apb_ack_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_held_q <= 1'b0;
    end else begin
      req_held_q <= req_sync;
    end
  end

  // The link follows alive and echoes its phase. After a core reset it waits
  // for a low alive, and it comes up only with the request low, so a request
  // raised before the link can never be taken.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      regs_apb_core_up_q    <= 1'b0;
      regs_apb_need_low_q   <= 1'b1;
      regs_apb_link_q       <= 1'b0;
      regs_apb_link_phase_q <= 1'b0;
    end else begin
      regs_apb_core_up_q <= 1'b1;
      if (sync_valid && !alive_sync) begin
        regs_apb_need_low_q   <= 1'b0;
        regs_apb_link_q       <= 1'b0;
        regs_apb_link_phase_q <= phase_sync;
      end else if (sync_valid && !regs_apb_need_low_q && !regs_apb_link_q && !req_sync) begin
        regs_apb_link_q       <= 1'b1;
        regs_apb_link_phase_q <= phase_sync;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      regs_apb_ack_q <= 1'b0;
    end else if (!regs_apb_link_q || !alive_sync) begin
      regs_apb_ack_q <= 1'b0;
    end else if (access) begin
      regs_apb_ack_q <= 1'b1;
    end else if (!req_sync) begin
      regs_apb_ack_q <= 1'b0;
    end
  end

  // DECODE
  // Each bank claims its own offsets and refuses its own illegal writes.
  logic                  cfg_hit;
  logic                  cfg_write_error;
  logic [APB_DATA_W-1:0] cfg_rdata;
  logic                  obs_hit;
  logic                  obs_write_error;
  logic [APB_DATA_W-1:0] obs_rdata;
  logic                  access_error;
  logic                  write;

  assign access_error = !(cfg_hit || obs_hit)
      || (apb_regs_write && (cfg_write_error || obs_write_error));
  assign write = access && apb_regs_write && !access_error;

  // REGISTER BANKS
  qdc_regs_cfg u_cfg (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .write_i               (write),
      .apb_regs_addr_i       (apb_regs_addr),
      .apb_regs_wdata_i      (apb_regs_wdata),
      .hit_o                 (cfg_hit),
      .write_error_o         (cfg_write_error),
      .rdata_o               (cfg_rdata),
      .init_done_i           (init_done_i),
      .phy_fatal_i           (phy_fatal_i),
      .acct_regs_window_end_i(acct_regs_window_end_i),
      .cfg_o                 (cfg_o),
      .part_cfg_o            (part_cfg_o)
  );

  qdc_regs_obs u_obs (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .write_i                (write),
      .apb_regs_addr_i        (apb_regs_addr),
      .apb_regs_wdata_i       (apb_regs_wdata),
      .hit_o                  (obs_hit),
      .write_error_o          (obs_write_error),
      .rdata_o                (obs_rdata),
      .phy_fatal_i            (phy_fatal_i),
      .ue_event_i             (ue_event_i),
      .poisoned_fill_i        (poisoned_fill_i),
      .log_regs_i             (log_regs_i),
      .log_regs_ce_threshold_i(log_regs_ce_threshold_i),
      .regs_log_clear_o       (regs_log_clear_o),
      .regs_log_threshold_o   (regs_log_threshold_o),
      .regs_scrub_cfg_o       (regs_scrub_cfg_o),
      .scrub_regs_status_i    (scrub_regs_status_i),
      .regs_perf_clear_o      (regs_perf_clear_o),
      .regs_perf_load_o       (regs_perf_load_o),
      .perf_regs_rdata_i      (perf_regs_rdata_i),
      .irq_o                  (irq_o)
  );

  // RESPONSE
  // Held from the ack rise until the next access, and not reset, so a core
  // reset cannot change it while the APB side samples it.
  always_ff @(posedge clk_i) begin
    if (access) begin
      regs_apb_err_q   <= access_error;
      regs_apb_rdata_q <= (apb_regs_write || access_error) ? '0 : (cfg_rdata | obs_rdata);
    end
  end

  // COUNTER READ
  assign regs_perf_addr_o = apb_regs_addr;
  assign regs_perf_sample_o = req_sync;
  assign regs_perf_read_low_o = access && !apb_regs_write && perf_mapped(
      apb_regs_addr
  ) && !apb_regs_addr[PERF_HALF_BIT];

endmodule
