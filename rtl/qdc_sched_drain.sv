// Read and write direction of the scheduler, with write batches between the watermarks.
module qdc_sched_drain
  import qdc_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                enable_i,
    input  logic [QCOUNT_W-1:0] wm_high_i,
    input  logic [QCOUNT_W-1:0] wm_low_i,
    input  logic [QCOUNT_W-1:0] min_wr_batch_i,
    input  logic [QCOUNT_W-1:0] wq_sched_progress_count_i,
    input  logic                wq_sched_force_write_i,
    input  logic                read_pending_s1a_i,
    input  logic                urgent_read_s1a_i,
    input  logic                write_pending_s1a_i,
    input  logic                fill_pending_s1a_i,
    input  logic                rd_picked_i,                // RD pick in S2
    input  logic                wr_picked_i,                // WR pick in S2
    input  logic                rd_issued_i,
    input  logic                wr_issued_i,
    input  logic                offer_phase_i,              // shared phase of every-other-cycle offers
    output logic                write_mode_o,
    output logic                write_hold_o,               // no WR candidates this cycle
    output logic                write_lag_exempt_o          // batch writes outside the lag hold
);

  logic                write_mode_q;
  logic                high_entry_q;  // batch entered at the high watermark
  logic                long_entry_q;  // batch entered after a long read phase
  logic [QCOUNT_W-1:0] batch_count_q;  // WRs picked in this batch or RDs in this read phase
  logic                rd_in_s3_q;
  logic                wr_in_s3_q;
  logic                write_offered_q;

  // PICK COUNT
  // A pick counts from the cycle it reaches S2 and is taken back in the next cycle if its issue
  // slot shows empty. The batch ends on resolved picks only, so a dropped last WR is picked again
  // before the mode turns.
  logic                pick_step;
  logic                pick_drop;
  logic [  QCOUNT_W:0] picks;
  logic [  QCOUNT_W:0] picks_resolved;
  logic [  QCOUNT_W:0] picks_near;

  assign pick_step = write_mode_q ? wr_picked_i : rd_picked_i;
  assign pick_drop = (batch_count_q != '0)
      && (write_mode_q ? (wr_in_s3_q && !wr_issued_i) : (rd_in_s3_q && !rd_issued_i));
  assign picks = {1'b0, batch_count_q} + (QCOUNT_W + 1)'(pick_step);
  assign picks_resolved = {1'b0, batch_count_q} - (QCOUNT_W + 1)'(pick_drop);
  assign picks_near = picks + (QCOUNT_W + 1)'(write_offered_q || !offer_phase_i);

  // WATERMARKS
  logic                high_reached;
  logic                low_reached;
  logic [QCOUNT_W-1:0] batch_limit;
  logic                batch_done;
  logic [QCOUNT_W-1:0] batch_min;
  logic                min_batch_done;
  logic                write_side_pending;

  assign high_reached = wq_sched_progress_count_i >= wm_high_i;
  assign low_reached = wq_sched_progress_count_i <= wm_low_i;
  assign batch_limit = (wm_high_i > wm_low_i) ? wm_high_i - wm_low_i : '0;
  assign batch_done = picks_resolved >= {1'b0, batch_limit};
  assign batch_min = ((high_entry_q || long_entry_q) && (min_wr_batch_i != '0)) ? min_wr_batch_i
      : QCOUNT_W'(1);
  assign min_batch_done = picks_resolved >= {1'b0, batch_min};
  assign write_side_pending = write_pending_s1a_i || fill_pending_s1a_i;

  // WR HOLD
  // S1a cannot see the pick that S1b makes in its own cycle, so WR candidates are held back
  // while that pick could be the last one needed. At that point WRs are offered only in the
  // cycles of the shared offer phase, which the bank unit's hit-streak limit also follows.
  // With a phase of its own each rule could settle in the cycles the other one blocks, and
  // no WR would ever be picked. Only flops feed the hold.
  logic length_end_near;
  logic urgent_end_near;
  logic urgent_may_end;

  assign urgent_may_end = urgent_read_s1a_i && !wq_sched_force_write_i;
  assign length_end_near = read_pending_s1a_i && !wq_sched_force_write_i
      && (picks_near >= {1'b0, batch_limit});
  assign urgent_end_near = urgent_may_end && (picks_near >= {1'b0, batch_min});
  assign write_hold_o = write_mode_q && (length_end_near || urgent_end_near);

  // MODE CHANGES
  // The high watermark re-enters write mode only after a read phase as long as a write batch,
  // because a saturating write stream would otherwise leave the reads one cycle per batch.
  // Writes left below the high watermark get a batch after 2 x WM_HIGH RDs, which runs past the
  // low watermark, so a saturating read stream cannot hold them for good.
  // A forced drain ignores the watermarks and urgent reads until the write that a read waits on
  // has sent its WR, because ending it earlier only brings it back in the next cycle.
  // Any other batch sends batch_min WRs before an urgent read ends it.
  logic enter_write;
  logic leave_write;
  logic reads_long;

  assign reads_long = picks_resolved >= {wm_high_i, 1'b0};

  assign enter_write = !write_mode_q && write_side_pending
      && ((high_reached && (batch_done || !read_pending_s1a_i)) || wq_sched_force_write_i
          || (!read_pending_s1a_i && write_pending_s1a_i) || (write_pending_s1a_i && reads_long));
  assign leave_write = write_mode_q
      && (!write_side_pending || (urgent_may_end && min_batch_done)
          || (read_pending_s1a_i && !wq_sched_force_write_i
              && ((low_reached && !long_entry_q) || batch_done)));

  // BATCH COUNT
  // The count stops one short of its top, so that adding the pick in S2 cannot wrap.
  logic [QCOUNT_W:0] count_next;

  assign count_next = picks - (QCOUNT_W + 1)'(pick_drop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_mode_q  <= 1'b0;
      high_entry_q  <= 1'b0;
      long_entry_q  <= 1'b0;
      batch_count_q <= '0;
    end else if (!enable_i) begin
      write_mode_q  <= 1'b0;
      high_entry_q  <= 1'b0;
      long_entry_q  <= 1'b0;
      batch_count_q <= '0;
    end else if (enter_write) begin
      write_mode_q  <= 1'b1;
      high_entry_q  <= high_reached;
      long_entry_q  <= !high_reached && reads_long && !wq_sched_force_write_i;
      batch_count_q <= '0;
    end else if (leave_write) begin
      write_mode_q  <= 1'b0;
      high_entry_q  <= 1'b0;
      long_entry_q  <= 1'b0;
      batch_count_q <= '0;
    end else if (count_next < (QCOUNT_W + 1)'({QCOUNT_W{1'b1}})) begin
      batch_count_q <= count_next[QCOUNT_W-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_in_s3_q      <= 1'b0;
      wr_in_s3_q      <= 1'b0;
      write_offered_q <= 1'b0;
    end else begin
      rd_in_s3_q      <= rd_picked_i;
      wr_in_s3_q      <= wr_picked_i;
      write_offered_q <= write_mode_q && !write_hold_o;
    end
  end

  // LAG EXEMPTION
  // An urgent read cannot end a batch before its minimum, so until then the batch's writes
  // leave the lag hold. Held writes would otherwise keep the urgent read waiting as well.
  logic write_lag_exempt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_lag_exempt_q <= 1'b0;
    end else begin
      write_lag_exempt_q <= write_mode_q && urgent_read_s1a_i && !min_batch_done;
    end
  end

  assign write_mode_o = write_mode_q;
  assign write_lag_exempt_o = write_lag_exempt_q;

endmodule
