// Assertions for the host read index free list.
/* verilator lint_off UNUSEDSIGNAL */
module qdc_fe_read_checker
  import qdc_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                ar_handshake,
    input logic [ RQ_HOST-1:0] free_q,
    input logic [ RQ_HOST-1:0] alloc_onehot,
    input logic                rb_fe_release_valid_i,
    input logic [RQ_IDX_W-1:0] rb_fe_release_idx_i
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

  a_alloc_from_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) ar_handshake |-> $onehot(
      alloc_onehot
  ) && (alloc_onehot & ~free_q) == '0);

  a_candidate_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) $onehot0(
      alloc_onehot
  ) && (alloc_onehot & ~free_q) == '0);

  // Only an index released last cycle may be free below the candidate.
  a_candidate_lowest :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    ((alloc_onehot - RQ_HOST'(1)) & free_q & $past(
      free_q
  )) == '0);

  a_release_of_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    rb_fe_release_valid_i |-> rb_fe_release_idx_i < RQ_IDX_W'(RQ_HOST)
        && !free_q[rb_fe_release_idx_i]);

endmodule
/* verilator lint_on UNUSEDSIGNAL */
