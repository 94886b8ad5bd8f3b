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
    input  logic                rd_issued_i,
    input  logic                wr_issued_i,
    output logic                write_mode_o
);

  logic                write_mode_q;
  logic                high_entry_q;  // batch entered at the high watermark
  logic [QCOUNT_W-1:0] batch_count_q;  // WRs of this write batch or RDs of this read phase

  // WATERMARKS
  logic                high_reached;
  logic                low_reached;
  logic [QCOUNT_W-1:0] batch_limit;
  logic                batch_done;
  logic                min_batch_done;
  logic                write_side_pending;

  assign high_reached = wq_sched_progress_count_i >= wm_high_i;
  assign low_reached = wq_sched_progress_count_i <= wm_low_i;
  assign batch_limit = (wm_high_i > wm_low_i) ? wm_high_i - wm_low_i : '0;
  assign batch_done = batch_count_q >= batch_limit;
  assign min_batch_done = !high_entry_q || (batch_count_q >= min_wr_batch_i);
  assign write_side_pending = write_pending_s1a_i || fill_pending_s1a_i;

  // MODE CHANGES
  // The high watermark re-enters write mode only after a read phase as long as a write batch,
  // because a saturating write stream would otherwise leave the reads one cycle per batch.
  // A forced drain ignores the watermarks so that it does not turn around every cycle while
  // reads are queued, but it still yields to an urgent read.
  logic enter_write;
  logic leave_write;

  assign enter_write = !write_mode_q && write_side_pending
      && ((high_reached && (batch_done || !read_pending_s1a_i)) || wq_sched_force_write_i
          || (!read_pending_s1a_i && write_pending_s1a_i));
  assign leave_write = write_mode_q
      && (!write_side_pending || (urgent_read_s1a_i && min_batch_done)
          || (read_pending_s1a_i && !wq_sched_force_write_i && (low_reached || batch_done)));

  // BATCH COUNT
  logic batch_step;

  assign batch_step = (write_mode_q ? wr_issued_i : rd_issued_i) && (batch_count_q != '1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_mode_q  <= 1'b0;
      high_entry_q  <= 1'b0;
      batch_count_q <= '0;
    end else if (!enable_i) begin
      write_mode_q  <= 1'b0;
      high_entry_q  <= 1'b0;
      batch_count_q <= '0;
    end else if (enter_write) begin
      write_mode_q  <= 1'b1;
      high_entry_q  <= high_reached;
      batch_count_q <= '0;
    end else if (leave_write) begin
      write_mode_q  <= 1'b0;
      high_entry_q  <= 1'b0;
      batch_count_q <= '0;
    end else if (batch_step) begin
      batch_count_q <= batch_count_q + 1'b1;
    end
  end

  assign write_mode_o = write_mode_q;

endmodule
