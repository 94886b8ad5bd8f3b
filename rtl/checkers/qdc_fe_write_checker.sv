// Assertions for the write install stage, the error-beat drain and the B FIFO.
/* verilator lint_off UNUSEDSIGNAL */
module qdc_fe_write_checker
  import qdc_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             aw_handshake,
    input logic                             aw_install,
    input logic                             s_axi_awready,
    input logic                             drain_q,
    input logic                             inst_pop,
    input logic [                      1:0] inst_valid_q,
    input logic [$clog2(BFIFO_DEPTH+1)-1:0] b_pending_q,
    input logic [$clog2(BFIFO_DEPTH+1)-1:0] b_stored_q,
    input logic [    $clog2(WQ_HOST+1)-1:0] free_count_q,
    input logic [    $clog2(WQ_HOST+1)-1:0] free_base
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

  a_install_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    aw_install |-> !inst_valid_q[1] || inst_pop);

  a_install_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) inst_valid_q[1] |-> inst_valid_q[0]);

  a_no_aw_in_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) drain_q |-> !s_axi_awready);

  a_b_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) aw_handshake |-> b_pending_q < ($clog2(
      BFIFO_DEPTH + 1
  ))'(BFIFO_DEPTH));

  a_b_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) b_stored_q <= b_pending_q);

  a_entry_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) aw_install |-> free_base != '0);

endmodule
/* verilator lint_on UNUSEDSIGNAL */
