// Assertions for the refresh sequencer and its maintenance requests.
// Checkers take whole structs and read only the fields their properties need.
/* verilator lint_off UNUSEDSIGNAL */
module qdc_refresh_checker
  import qdc_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input qdc_cfg_t                      cfg_i,
    input qdc_issue_t                    tc_issue_i           [NUM_LANE],
    input qdc_maint_req_t                ref_tc_maint_o,
    input logic           [NUM_RANK-1:0] ref_sched_block_o,
    input logic                          ref_sched_init_done_o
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

  qdc_issue_t maint_issue;
  logic       maint_event;
  logic       refab_event;
  logic       preab_event;

  assign maint_issue = tc_issue_i[LANE_MAINT];
  assign maint_event = maint_issue.valid;
  assign refab_event = maint_event && (maint_issue.cmd == CMD_REFAB);
  assign preab_event = maint_event && (maint_issue.cmd == CMD_PREAB);

  // PRECHARGES SEEN DURING INIT
  logic [NUM_RANK-1:0] init_pre_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_pre_seen_q <= '0;
    end else if (!cfg_i.enable) begin
      init_pre_seen_q <= '0;
    end else if (preab_event && !ref_sched_init_done_o) begin
      init_pre_seen_q[maint_issue.rank] <= 1'b1;
    end
  end

  // MAINTENANCE REQUEST
  a_request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (cfg_i.enable && ref_tc_maint_o.valid && !maint_event) |=> $stable(
      ref_tc_maint_o
  ));

  a_issue_was_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    maint_event |-> ref_tc_maint_o.valid && (ref_tc_maint_o.cmd == maint_issue.cmd) &&
        (ref_tc_maint_o.rank == maint_issue.rank));

  // The request is still visible in the cycle after its issue; issuing it again there is a bug.
  a_no_repeat_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    maint_event |=> !(maint_event && (maint_issue.cmd == $past(
      maint_issue.cmd
  )) && (maint_issue.rank == $past(
      maint_issue.rank
  ))));

  a_request_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    ref_tc_maint_o.valid |->
        (ref_tc_maint_o.cmd == CMD_PREAB) || (ref_tc_maint_o.cmd == CMD_REFAB));

  a_single_rank :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (ref_tc_maint_o.valid && !cfg_i.map.two_ranks) |-> (ref_tc_maint_o.rank == '0));

  // BLOCK AROUND REFRESH
  a_refab_blocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    refab_event |-> ref_sched_block_o[maint_issue.rank]);

  a_refab_requested_blocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (ref_tc_maint_o.valid && (ref_tc_maint_o.cmd == CMD_REFAB)) |->
        ref_sched_block_o[ref_tc_maint_o.rank]);

  // INIT ORDER
  a_init_only_preab :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (ref_tc_maint_o.valid && !ref_sched_init_done_o) |-> (ref_tc_maint_o.cmd == CMD_PREAB));

  a_init_rank_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (preab_event && !ref_sched_init_done_o && (maint_issue.rank != '0)) |-> init_pre_seen_q[0]);

  a_init_done_after_precharge :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) $rose(
      ref_sched_init_done_o
  ) |-> init_pre_seen_q[0] && (init_pre_seen_q[1] || !cfg_i.map.two_ranks));

  a_no_block_before_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    !ref_sched_init_done_o |-> (ref_sched_block_o == '0));

endmodule
/* verilator lint_on UNUSEDSIGNAL */
