module qdc_sched_drain_formal
  import qdc_pkg::*;
#(
    parameter bit FAIR = 1'b0  // every offered WR picked and issued, for the bounded batch
) (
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
    input logic                rd_picked_i,
    input logic                wr_picked_i,
    input logic                rd_issued_i,
    input logic                wr_issued_i
);

  logic write_mode;
  logic write_hold;
  logic write_lag_exempt;
  logic offer_phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_phase_q <= 1'b0;
    end else begin
      offer_phase_q <= !offer_phase_q;
    end
  end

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
      .rd_picked_i              (rd_picked_i),
      .wr_picked_i              (wr_picked_i),
      .rd_issued_i              (rd_issued_i),
      .wr_issued_i              (wr_issued_i),
      .offer_phase_i            (offer_phase_q),
      .write_mode_o             (write_mode),
      .write_hold_o             (write_hold),
      .write_lag_exempt_o       (write_lag_exempt)
  );

  // RESET
  logic reset_seen_q = 1'b0;
  logic checking;

  always_ff @(posedge clk_i) begin
    reset_seen_q <= 1'b1;
  end

  assign checking = reset_seen_q && rst_ni;

  always_comb begin
    if (!reset_seen_q) assume (!rst_ni);
  end

  // PICK PIPELINE
  // WR candidates are offered in S1a, picked in S1b, seen here in S2 and issued in S3.
  logic wr_offered;
  logic wr_offered_q;
  logic wr_offered_q2;
  logic rd_in_s3_q;
  logic wr_in_s3_q;

  assign wr_offered = write_mode && !write_hold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_offered_q  <= 1'b0;
      wr_offered_q2 <= 1'b0;
      rd_in_s3_q    <= 1'b0;
      wr_in_s3_q    <= 1'b0;
    end else begin
      wr_offered_q  <= wr_offered;
      wr_offered_q2 <= wr_offered_q;
      rd_in_s3_q    <= rd_picked_i;
      wr_in_s3_q    <= wr_picked_i;
    end
  end

  // SCHEDULER RULES
  // One column pick per cycle, a WR pick only from candidates offered two cycles earlier, and
  // an issue only for the pick of the cycle before. The scrub write-back's WR is picked without
  // the write hold, and picked again after S2 drops it, but issues at most once in each write
  // mode, because the next write-back needs a scrub RD and those go only in read mode.
  logic scrub_wr_in_s3_q;
  logic scrub_wr_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_wr_in_s3_q <= 1'b0;
      scrub_wr_seen_q  <= 1'b0;
    end else begin
      scrub_wr_in_s3_q <= wr_picked_i && !wr_offered_q2;
      if (!write_mode) begin
        scrub_wr_seen_q <= 1'b0;
      end else if (wr_issued_i && scrub_wr_in_s3_q) begin
        scrub_wr_seen_q <= 1'b1;
      end
    end
  end

  always_comb begin
    if (checking) begin
      assume (!(rd_picked_i && wr_picked_i));
      if (wr_picked_i && !wr_offered_q2) assume (!scrub_wr_seen_q);
      if (wr_issued_i) assume (wr_in_s3_q);
      if (rd_issued_i) assume (rd_in_s3_q);
    end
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

  // WATERMARK RULE
  // The register file takes only legal watermarks: WM_HIGH from 1 to 63, WM_LOW below it and
  // MIN_WR_BATCH at most WM_HIGH - WM_LOW.
  always_comb begin
    assume (wm_high_i >= QCOUNT_W'(1) && wm_high_i <= QCOUNT_W'(WQ_HOST));
    assume (wm_low_i < wm_high_i);
    assume (min_wr_batch_i <= wm_high_i - wm_low_i);
  end

  // BATCH COUNT AT THE WAIT START
  // The WRs issued while a read waits, with the pick in S3, are the batch count less its
  // value when the wait started. That value can be -1, when a WR picked in the cycle that
  // entered write mode was not counted.
  localparam int unsigned SIGNED_W = COUNT_W + 3;
  localparam int unsigned QCOUNT_MAX = (1 << QCOUNT_W) - 1;

  logic                       counting_q;
  logic signed [SIGNED_W-1:0] base_now;
  logic signed [SIGNED_W-1:0] base_q;
  logic signed [SIGNED_W-1:0] batch_now;
  logic signed [SIGNED_W-1:0] waited_now;

  assign batch_now  = $signed(SIGNED_W'(u_dut.batch_count_q));
  assign waited_now = $signed(SIGNED_W'(waited_wrs_q));
  assign base_now   = counting_q ? base_q : batch_now - $signed(SIGNED_W'(wr_in_s3_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counting_q <= 1'b0;
      base_q     <= '0;
    end else begin
      counting_q <= read_waits && !wm_written;
      base_q     <= base_now;
    end
  end

  // BATCH END
  // With every offered WR picked and issued, write mode ends within 3 x (WM_HIGH - WM_LOW) + 3
  // cycles of a read starting to wait. WR candidates are held only while a pick is on its way
  // from S1a to S2, or in the off phase once one more pick could end the batch, so at least
  // one WR is picked in every three cycles.
  localparam int unsigned WAIT_W = QCOUNT_W + 1;

  logic [  WAIT_W-1:0] wait_cycles_q;
  logic [QCOUNT_W-1:0] min_wr_batch_q;
  logic                sched_wm_written;  // any field of SCHED_WM

  always_ff @(posedge clk_i) begin
    min_wr_batch_q <= min_wr_batch_i;
  end

  assign sched_wm_written = wm_written || min_wr_batch_i != min_wr_batch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_cycles_q <= '0;
    end else if (!read_waits || sched_wm_written || !enable_i) begin
      wait_cycles_q <= '0;
    end else if (wait_cycles_q != '1) begin
      wait_cycles_q <= wait_cycles_q + WAIT_W'(1);
    end
  end

  always_comb begin
    if (FAIR && checking) begin
      assume (wr_picked_i == wr_offered_q2);
      assume (wr_issued_i == wr_in_s3_q);
    end
  end

  // BATCH MINIMUM
  // A batch ends with no WR sent only when no write is left to pick, when a read waits at
  // WM_LOW, or when the controller is disabled. The batch count holds only the pick in S3
  // until a WR has issued, which carries the proof through induction.
  logic write_mode_q;
  logic sent_q;
  logic empty_end_ok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_mode_q   <= 1'b0;
      sent_q         <= 1'b0;
      empty_end_ok_q <= 1'b0;
    end else begin
      write_mode_q   <= write_mode;
      sent_q         <= write_mode && (sent_q || wr_issued_i);
      empty_end_ok_q <= !enable_i || !(write_pending_s1a_i || fill_pending_s1a_i)
          || (read_pending_s1a_i && !wq_sched_force_write_i
              && wq_sched_progress_count_i <= wm_low_i);
    end
  end

  // PROPERTIES
  always_ff @(posedge clk_i) begin
    if (checking) begin
      drain_count_invariant : assert (!counting_q || !write_mode
                                      || (waited_now + $signed(SIGNED_W'(wr_in_s3_q)) + base_q
                                          <= batch_now && base_q >= -$signed(SIGNED_W'(1))
                                          && base_q <= $signed(SIGNED_W'(QCOUNT_MAX))));
      drain_wrs_within_batch : assert (!read_waits || wm_written
                                       || waited_wrs_q <= COUNT_W'(batch_limit));
      drain_batch_ends : assert (!read_waits || sched_wm_written
                                 || 32'(wait_cycles_q) <= 3 * 32'(batch_limit) + 3);
      drain_sent_count : assert (!write_mode || sent_q
                                 || u_dut.batch_count_q <= QCOUNT_W'(wr_in_s3_q));
      drain_batch_sends_wr : assert (!(write_mode_q && !write_mode) || sent_q || empty_end_ok_q);
      drain_forced_not_held : assert (!(write_mode && wq_sched_force_write_i && write_hold));
    end
  end

endmodule
