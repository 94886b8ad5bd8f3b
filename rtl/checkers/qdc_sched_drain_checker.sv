// Assertions for the write batch bound and minimum of the scheduler's direction unit.
/* verilator lint_off UNUSEDSIGNAL */
module qdc_sched_drain_checker
  import qdc_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                enable_i,
    input logic [QCOUNT_W-1:0] wm_high_i,
    input logic [QCOUNT_W-1:0] wm_low_i,
    input logic [QCOUNT_W-1:0] wq_sched_progress_count_i,
    input logic                wq_sched_force_write_i,
    input logic                read_pending_s1a_i,
    input logic                write_pending_s1a_i,
    input logic                fill_pending_s1a_i,
    input logic                wr_issued_i,
    input logic                write_mode_o,
    input logic                write_hold_o
);

  // START OF CHECKS
  // Every variable, the ports of this checker included, starts from a random
  // value, so a clock edge can be seen before the testbench drives the reset.
  // Checks start after the first clock edge in reset.
  logic checks_on;

  initial checks_on = 1'b0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checks_on <= 1'b1;
    end
  end

  // The properties are disabled by the reset that the design uses asynchronously.
  /* verilator lint_off SYNCASYNCNET */

  // WRS WHILE A READ WAITS
  // A watermark write restarts the count, because the bound is taken from the current ones.
  localparam int unsigned COUNT_W = QCOUNT_W + 1;

  logic                read_waits;
  logic                wm_written;
  logic [QCOUNT_W-1:0] batch_limit;
  logic [QCOUNT_W-1:0] wm_high_q;
  logic [QCOUNT_W-1:0] wm_low_q;
  logic [ COUNT_W-1:0] waited_wrs_q;

  assign read_waits  = write_mode_o && read_pending_s1a_i && !wq_sched_force_write_i;
  assign batch_limit = (wm_high_i > wm_low_i) ? wm_high_i - wm_low_i : '0;
  assign wm_written  = wm_high_i != wm_high_q || wm_low_i != wm_low_q;

  always_ff @(posedge clk_i) begin
    wm_high_q <= wm_high_i;
    wm_low_q  <= wm_low_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waited_wrs_q <= '0;
    end else if (!read_waits || wm_written) begin
      waited_wrs_q <= '0;
    end else if (wr_issued_i && waited_wrs_q != '1) begin
      waited_wrs_q <= waited_wrs_q + COUNT_W'(1);
    end
  end

  a_wrs_within_batch :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    !read_waits || wm_written || waited_wrs_q <= COUNT_W'(batch_limit));

  // BATCH MINIMUM
  // A batch ends with no WR sent only when no write is left to pick, when a read waits at
  // WM_LOW, or when the controller is disabled. A forced batch never holds its WRs.
  logic write_mode_q;
  logic sent_q;
  logic empty_end_ok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_mode_q   <= 1'b0;
      sent_q         <= 1'b0;
      empty_end_ok_q <= 1'b0;
    end else begin
      write_mode_q   <= write_mode_o;
      sent_q         <= write_mode_o && (sent_q || wr_issued_i);
      empty_end_ok_q <= !enable_i || !(write_pending_s1a_i || fill_pending_s1a_i)
          || (read_pending_s1a_i && !wq_sched_force_write_i
              && wq_sched_progress_count_i <= wm_low_i);
    end
  end

  a_batch_sends_wr :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    !(write_mode_q && !write_mode_o) || sent_q || empty_end_ok_q);

  a_forced_batch_not_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    !(write_mode_o && wq_sched_force_write_i && write_hold_o));

endmodule
/* verilator lint_on UNUSEDSIGNAL */
