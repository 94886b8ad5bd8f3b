module qdc_regs_formal
  import qdc_pkg::*;
  import qdc_obs_pkg::*;
(
    input logic                    clk_i,
    input logic                    core_rst_ni,
    input logic                    pclk_i,
    input logic                    prst_ni,
    input logic                    psel_i,
    input logic                    penable_i,
    input logic                    pwrite_i,
    input logic [  APB_ADDR_W-1:0] paddr_i,
    input logic [  APB_DATA_W-1:0] pwdata_i,
    input logic [APB_DATA_W/8-1:0] pstrb_i,
    input logic [             2:0] pprot_i,
    input logic                    init_done_i,
    input logic                    phy_fatal_i,
    input logic                    ue_event_i,
    input logic                    poisoned_fill_i,
    input logic                    acct_regs_window_end_i,
    input qdc_log_t                log_regs_i,
    input logic                    log_regs_ce_threshold_i,
    input qdc_scrub_status_t       scrub_regs_status_i,
    input logic [  APB_DATA_W-1:0] perf_regs_rdata_i
);

  logic                   rst_n;
  logic [ APB_DATA_W-1:0] prdata;
  logic                   pready;
  logic                   pslverr;
  qdc_log_clear_t         regs_log_clear;
  logic [ECC_COUNT_W-1:0] regs_log_threshold;
  qdc_scrub_cfg_t         regs_scrub_cfg;
  logic                   regs_perf_clear;
  logic [ APB_ADDR_W-1:0] regs_perf_addr;
  logic                   regs_perf_sample;
  logic                   regs_perf_read_low;
  qdc_cfg_t               cfg;
  qdc_part_cfg_t          part_cfg        [NUM_PART];
  logic                   irq;

  // The core reset reaches the unit through its synchronizer, as in the top level.
  qdc_reset_sync u_core_reset_sync (
      .clk_i (clk_i),
      .rst_ni(core_rst_ni),
      .rst_no(rst_n)
  );

  qdc_regs u_dut (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_n),
      .pclk_i                 (pclk_i),
      .prst_ni                (prst_ni),
      .psel_i                 (psel_i),
      .penable_i              (penable_i),
      .pwrite_i               (pwrite_i),
      .paddr_i                (paddr_i),
      .pwdata_i               (pwdata_i),
      .pstrb_i                (pstrb_i),
      .pprot_i                (pprot_i),
      .prdata_o               (prdata),
      .pready_o               (pready),
      .pslverr_o              (pslverr),
      .init_done_i            (init_done_i),
      .phy_fatal_i            (phy_fatal_i),
      .ue_event_i             (ue_event_i),
      .poisoned_fill_i        (poisoned_fill_i),
      .acct_regs_window_end_i (acct_regs_window_end_i),
      .log_regs_i             (log_regs_i),
      .log_regs_ce_threshold_i(log_regs_ce_threshold_i),
      .regs_log_clear_o       (regs_log_clear),
      .regs_log_threshold_o   (regs_log_threshold),
      .regs_scrub_cfg_o       (regs_scrub_cfg),
      .scrub_regs_status_i    (scrub_regs_status_i),
      .regs_perf_clear_o      (regs_perf_clear),
      .regs_perf_addr_o       (regs_perf_addr),
      .regs_perf_sample_o     (regs_perf_sample),
      .regs_perf_read_low_o   (regs_perf_read_low),
      .perf_regs_rdata_i      (perf_regs_rdata_i),
      .cfg_o                  (cfg),
      .part_cfg_o             (part_cfg),
      .irq_o                  (irq)
  );

  // START IN RESET
  // Both resets are held over two edges of each clock, so every flop of both domains
  // starts from its reset value.
  logic [1:0] apb_reset_edges_q = '0;
  logic [1:0] core_reset_edges_q = '0;
  logic       starting;

  always_ff @(posedge pclk_i) begin
    if (apb_reset_edges_q != 2'd2) begin
      apb_reset_edges_q <= apb_reset_edges_q + 2'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (core_reset_edges_q != 2'd2) begin
      core_reset_edges_q <= core_reset_edges_q + 2'd1;
    end
  end

  assign starting = apb_reset_edges_q != 2'd2 || core_reset_edges_q != 2'd2;

  always_comb begin
    if (starting) assume (!prst_ni && !core_rst_ni);
  end

  // APB RULES
  // A transfer holds PSEL and its request fields until PREADY, and the master drives
  // PSEL low while PRESETn is asserted.
  logic                    held_q;
  logic                    held_write_q;
  logic [  APB_ADDR_W-1:0] held_addr_q;
  logic [  APB_DATA_W-1:0] held_wdata_q;
  logic [APB_DATA_W/8-1:0] held_strb_q;

  always_ff @(posedge pclk_i) begin
    held_q       <= prst_ni && psel_i && !pready;
    held_write_q <= pwrite_i;
    held_addr_q  <= paddr_i;
    held_wdata_q <= pwdata_i;
    held_strb_q  <= pstrb_i;
  end

  always_comb begin
    if (!prst_ni) assume (!psel_i);
    if (held_q && prst_ni) begin
      assume (psel_i && pwrite_i == held_write_q && paddr_i == held_addr_q
              && pwdata_i == held_wdata_q && pstrb_i == held_strb_q);
    end
  end

  // REQUEST TAGS
  // Every handed request gets a new tag, held like its fields until the next start. An
  // APB reset abandons a transfer, but a request already handed over may still complete
  // in the core, so accesses are matched to requests by tag rather than to transfers.
  logic                  start;
  logic [           1:0] request_tag_q;
  logic                  request_write_q;
  logic [APB_ADDR_W-1:0] request_addr_q;
  logic [APB_DATA_W-1:0] request_wdata_q;
  logic                  accessed_q;
  logic [           1:0] access_tag_q;

  assign start = u_dut.u_apb_slave.start;

  // A tag two ahead of the last access steps back by one rather than on, so starts that
  // are never accessed (each abandoned by an APB reset) cannot wrap it around to the tag
  // of that access.
  logic [1:0] next_tag;

  assign next_tag = (request_tag_q == access_tag_q + 2'd2) ? access_tag_q + 2'd1
                                                            : request_tag_q + 2'd1;

  always_ff @(posedge pclk_i) begin
    if (start) begin
      request_tag_q   <= next_tag;
      request_write_q <= pwrite_i;
      request_addr_q  <= paddr_i;
      request_wdata_q <= pwdata_i;
    end
  end

  // Cleared only at the start, because a core reset may fall between an access and its
  // response.
  always_ff @(posedge clk_i) begin
    if (starting) begin
      accessed_q <= 1'b0;
    end else if (u_dut.access) begin
      accessed_q   <= 1'b1;
      access_tag_q <= request_tag_q;
    end
  end

  // PROPERTIES
  always_ff @(posedge clk_i) begin
    if (!starting && rst_n && u_dut.access) begin
      apb_access_not_replayed : assert (!accessed_q || access_tag_q != request_tag_q);
      apb_access_fields_held : assert (u_dut.apb_regs_write == request_write_q
                                        && u_dut.apb_regs_addr == request_addr_q
                                        && u_dut.apb_regs_wdata == request_wdata_q);
    end
  end

  always_ff @(posedge pclk_i) begin
    if (!starting && u_dut.prst_sync_n && pready && !pslverr) begin
      apb_okay_after_access : assert (accessed_q && access_tag_q == request_tag_q);
    end
  end

endmodule
