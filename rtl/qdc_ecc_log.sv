// Error counts and first-UE and last-CE capture from the ECC decoder.
module qdc_ecc_log
  import qdc_pkg::*;
  import qdc_obs_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // The corrected data is not logged.
    /* verilator lint_off UNUSEDSIGNAL */
    input  qdc_dec_out_t                     dec_out_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  qdc_dram_addr_t                   dec_log_addr_i,
    input  logic                             dec_log_lost_i,
    input  qdc_log_clear_t                   regs_log_clear_i,
    input  logic           [ECC_COUNT_W-1:0] regs_log_threshold_i,
    output qdc_log_t                         log_regs_o,
    output logic                             log_regs_ce_threshold_o
);

  localparam logic [ECC_COUNT_W-1:0] COUNT_MAX = '1;

  // EVENTS
  logic                             ce_event;
  logic                             ue_event;
  logic           [ECC_COUNT_W-1:0] ce_count_base;
  logic           [ECC_COUNT_W-1:0] ue_count_base;
  logic           [ECC_COUNT_W-1:0] ce_count_next;
  logic           [ECC_COUNT_W-1:0] ue_count_next;
  logic                             ue_first;

  qdc_log_t                         log_q;

  // The fill of write entry 63 is part of a scrub write-back and logs as a scrub read.
  qdc_rtag_kind_e                   source;

  assign source = ((dec_out_i.tag.kind == RTAG_FILL)
                   && (dec_out_i.tag.idx == RQ_IDX_W'(WQ_SCRUB_IDX))) ? RTAG_SCRUB
      : dec_out_i.tag.kind;
  assign ce_event = dec_out_i.valid && dec_out_i.ce;
  assign ue_event = dec_out_i.valid && dec_out_i.ue;

  // A clear in the cycle of an event counts the event after the clear.
  assign ce_count_base = regs_log_clear_i.ce_count ? '0 : log_q.ce_count;
  assign ue_count_base = regs_log_clear_i.ue_count ? '0 : log_q.ue_count;
  assign ce_count_next = (ce_count_base == COUNT_MAX) ? COUNT_MAX : ce_count_base + 1'b1;
  assign ue_count_next = (ue_count_base == COUNT_MAX) ? COUNT_MAX : ue_count_base + 1'b1;
  assign ue_first = !log_q.ue_valid || regs_log_clear_i.ue_log;

  // COUNTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_q.ce_count <= '0;
      log_q.ue_count <= '0;
    end else begin
      if (ce_event) begin
        log_q.ce_count <= ce_count_next;
      end else if (regs_log_clear_i.ce_count) begin
        log_q.ce_count <= '0;
      end
      if (ue_event) begin
        log_q.ue_count <= ue_count_next;
      end else if (regs_log_clear_i.ue_count) begin
        log_q.ue_count <= '0;
      end
    end
  end

  // LAST CE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_q.ce_valid    <= 1'b0;
      log_q.ce_source   <= RTAG_HOST;
      log_q.ce_device   <= '0;
      log_q.ce_syndrome <= '0;
      log_q.ce_addr     <= '0;
    end else if (ce_event) begin
      log_q.ce_valid    <= 1'b1;
      log_q.ce_source   <= source;
      log_q.ce_device   <= dec_out_i.device;
      log_q.ce_syndrome <= dec_out_i.syndrome;
      log_q.ce_addr     <= dec_log_addr_i;
    end else if (regs_log_clear_i.ce_log) begin
      log_q.ce_valid    <= 1'b0;
      log_q.ce_source   <= RTAG_HOST;
      log_q.ce_device   <= '0;
      log_q.ce_syndrome <= '0;
      log_q.ce_addr     <= '0;
    end
  end

  // FIRST UE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_q.ue_valid    <= 1'b0;
      log_q.ue_overflow <= 1'b0;
      log_q.ue_lost     <= 1'b0;
      log_q.ue_source   <= RTAG_HOST;
      log_q.ue_syndrome <= '0;
      log_q.ue_addr     <= '0;
    end else if (ue_event && ue_first) begin
      log_q.ue_valid    <= 1'b1;
      log_q.ue_overflow <= 1'b0;
      log_q.ue_lost     <= dec_log_lost_i;
      log_q.ue_source   <= source;
      log_q.ue_syndrome <= dec_log_lost_i ? '0 : dec_out_i.syndrome;
      log_q.ue_addr     <= dec_log_addr_i;
    end else if (ue_event) begin
      log_q.ue_overflow <= 1'b1;
    end else if (regs_log_clear_i.ue_log) begin
      log_q.ue_valid    <= 1'b0;
      log_q.ue_overflow <= 1'b0;
      log_q.ue_lost     <= 1'b0;
      log_q.ue_source   <= RTAG_HOST;
      log_q.ue_syndrome <= '0;
      log_q.ue_addr     <= '0;
    end
  end

  // CE THRESHOLD
  // Only a count that moves onto the threshold raises it, so a threshold
  // written below the current count waits for the next clear.
  logic ce_threshold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ce_threshold_q <= 1'b0;
    end else begin
      ce_threshold_q <= ce_event && (regs_log_threshold_i != '0) &&
          (ce_count_next == regs_log_threshold_i) && (ce_count_next != ce_count_base);
    end
  end

  assign log_regs_o              = log_q;
  assign log_regs_ce_threshold_o = ce_threshold_q;

endmodule
