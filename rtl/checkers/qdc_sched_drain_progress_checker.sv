// Assertion that a write batch ends in bounded time while a read waits.
module qdc_sched_drain_progress_checker
  import qdc_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                enable_i,
    input logic [QCOUNT_W-1:0] wm_high_i,
    input logic [QCOUNT_W-1:0] wm_low_i,
    input logic [QCOUNT_W-1:0] min_wr_batch_i,
    input logic                wq_sched_force_write_i,
    input logic                read_pending_s1a_i,
    input logic                wr_picked_i,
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

  // PICK PIPELINE
  logic offered_q;
  logic offered_q2;
  logic picked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offered_q  <= 1'b0;
      offered_q2 <= 1'b0;
      picked_q   <= 1'b0;
    end else begin
      offered_q  <= write_mode_o && !write_hold_o;
      offered_q2 <= offered_q;
      picked_q   <= wr_picked_i;
    end
  end

  // BATCH END
  // Cycles are counted while a read waits in write mode, as long as every WR offered in S1a
  // reaches S2 and every pick issues. A SCHED_WM write restarts the count. WR candidates are
  // held only while a pick is on its way from S1a to S2, so the batch's WM_HIGH - WM_LOW WRs
  // take at most three cycles each.
  localparam int unsigned WAIT_W = QCOUNT_W + 2;

  logic                read_waits;
  logic                fair;
  logic                sched_wm_written;
  logic [QCOUNT_W-1:0] batch_limit;
  logic [QCOUNT_W-1:0] wm_high_q;
  logic [QCOUNT_W-1:0] wm_low_q;
  logic [QCOUNT_W-1:0] min_wr_batch_q;
  logic [  WAIT_W-1:0] wait_cycles_q;

  assign read_waits = write_mode_o && read_pending_s1a_i && !wq_sched_force_write_i;
  assign fair = wr_picked_i == offered_q2 && wr_issued_i == picked_q;
  assign batch_limit = (wm_high_i > wm_low_i) ? wm_high_i - wm_low_i : '0;
  assign sched_wm_written = wm_high_i != wm_high_q || wm_low_i != wm_low_q
      || min_wr_batch_i != min_wr_batch_q;

  always_ff @(posedge clk_i) begin
    wm_high_q      <= wm_high_i;
    wm_low_q       <= wm_low_i;
    min_wr_batch_q <= min_wr_batch_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_cycles_q <= '0;
    end else if (!read_waits || sched_wm_written || !enable_i || !fair) begin
      wait_cycles_q <= '0;
    end else if (wait_cycles_q != '1) begin
      wait_cycles_q <= wait_cycles_q + WAIT_W'(1);
    end
  end

  a_batch_ends :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    !read_waits || sched_wm_written || 32'(wait_cycles_q) <= 3 * 32'(batch_limit) + 3);

endmodule
