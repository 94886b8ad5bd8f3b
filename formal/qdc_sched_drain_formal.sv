module qdc_sched_drain_formal
  import qdc_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                enable_i,
    input logic [QCOUNT_W-1:0] wm_high_i,
    input logic [QCOUNT_W-1:0] wm_low_i,
    input logic [QCOUNT_W-1:0] min_wr_batch_i,
    input logic [QCOUNT_W-1:0] wq_sched_progress_count_i,
    input logic                wq_sched_force_write_i,
    input logic                read_pending_s1a_i,
    input logic                urgent_read_s1a_i,
    input logic                write_pending_s1a_i,
    input logic                fill_pending_s1a_i,
    input logic                rd_issued_i,
    input logic                wr_issued_i
);

  logic write_mode;

  qdc_sched_drain u_dut (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .enable_i                 (enable_i),
      .wm_high_i                (wm_high_i),
      .wm_low_i                 (wm_low_i),
      .min_wr_batch_i           (min_wr_batch_i),
      .wq_sched_progress_count_i(wq_sched_progress_count_i),
      .wq_sched_force_write_i   (wq_sched_force_write_i),
      .read_pending_s1a_i       (read_pending_s1a_i),
      .urgent_read_s1a_i        (urgent_read_s1a_i),
      .write_pending_s1a_i      (write_pending_s1a_i),
      .fill_pending_s1a_i       (fill_pending_s1a_i),
      .rd_issued_i              (rd_issued_i),
      .wr_issued_i              (wr_issued_i),
      .write_mode_o             (write_mode)
  );

  // RESET
  logic reset_seen_q = 1'b0;

  always_ff @(posedge clk_i) begin
    reset_seen_q <= 1'b1;
  end

  always_comb begin
    if (!reset_seen_q) assume (!rst_ni);
  end

  // WRS WHILE A READ WAITS
  // Counted from the cycle a read is seen waiting in write mode with no forced drain. A
  // watermark write restarts the count, because the bound is taken from the current ones.
  localparam int unsigned COUNT_W = QCOUNT_W + 1;

  logic                read_waits;
  logic [QCOUNT_W-1:0] batch_limit;
  logic [QCOUNT_W-1:0] wm_high_q;
  logic [QCOUNT_W-1:0] wm_low_q;
  logic [ COUNT_W-1:0] waited_wrs_q;
  logic                wm_written;

  assign read_waits  = write_mode && read_pending_s1a_i && !wq_sched_force_write_i;
  assign batch_limit = (wm_high_i > wm_low_i) ? wm_high_i - wm_low_i : '0;

  always_ff @(posedge clk_i) begin
    wm_high_q <= wm_high_i;
    wm_low_q  <= wm_low_i;
  end

  assign wm_written = wm_high_i != wm_high_q || wm_low_i != wm_low_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waited_wrs_q <= '0;
    end else if (!read_waits || wm_written) begin
      waited_wrs_q <= '0;
    end else if (wr_issued_i && waited_wrs_q != '1) begin
      waited_wrs_q <= waited_wrs_q + COUNT_W'(1);
    end
  end

  // PROPERTIES
  // The count is part of the batch count, which the induction needs to know.
  always_ff @(posedge clk_i) begin
    if (reset_seen_q && rst_ni) begin
      drain_count_invariant : assert (!write_mode || u_dut.batch_count_q == '1
                                      || waited_wrs_q <= COUNT_W'(u_dut.batch_count_q));
      drain_wrs_within_batch : assert (!read_waits || wm_written
                                       || waited_wrs_q <= COUNT_W'(batch_limit));
    end
  end

endmodule
