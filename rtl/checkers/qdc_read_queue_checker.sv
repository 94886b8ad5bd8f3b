// Assertions for the read queue.
module qdc_read_queue_checker
  import qdc_pkg::*;
#(
    parameter int unsigned FATAL_BOUND = 256  // cycles an entry may live after a fatal PHY error
) (
    // Assertions read only some fields of the structs and vectors they are given
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                            clk_i,
    input logic                            rst_ni,
    input qdc_rd_install_t                 fe_rq_install_i,
    input qdc_wq_lookup_t                  wq_rq_lookup_i,
    input qdc_fill_req_t                   wq_rq_fill_req_i,
    input logic                            rq_wq_fill_ready_o,
    input logic                            scrub_rq_valid_i,
    input logic                            rq_scrub_accept_o,
    input qdc_issue_t                      tc_issue_i           [NUM_LANE],
    input logic                            phy_fatal_i,
    input qdc_sched_entry_t                rq_sched_entry_o     [RQ_DEPTH],
    input qdc_rd_cpl_t                     rq_rb_cpl_o,
    input qdc_fill_abort_t                 rq_wq_fill_abort_o,
    input logic             [RQ_DEPTH-1:0] valid_q,
    input logic             [RQ_DEPTH-1:0] lookup_wait_q,
    input logic             [RQ_DEPTH-1:0] candidate_q,
    input logic             [RQ_DEPTH-1:0] pending_q,
    input logic                            fill_accept,
    input logic             [RQ_IDX_W-1:0] fill_idx,
    input logic             [RQ_DEPTH-1:0] hidden_all,
    input qdc_fill_abort_t                 rq_wq_fill_withdraw_o,
    input logic             [RQ_DEPTH-1:0] complete_onehot,
    input logic             [RQ_DEPTH-1:0] abort_onehot,
    input logic             [RQ_DEPTH-1:0] scrub_drop_onehot,
    input logic             [RQ_DEPTH-1:0] withdraw_onehot
    /* verilator lint_on UNUSEDSIGNAL */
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

  // The reset clears the shadow flops and also disables the properties
  /* verilator lint_off SYNCASYNCNET */

  localparam logic [RQ_DEPTH-1:0] HOST_MASK = {{RQ_INTERNAL{1'b0}}, {RQ_HOST{1'b1}}};
  localparam int unsigned SCRUB_IDX = RQ_DEPTH - 1;

  logic                rd_issue;
  logic [RQ_IDX_W-1:0] rd_issue_idx;

  assign rd_issue = tc_issue_i[LANE_COL].valid && (tc_issue_i[LANE_COL].cmd == CMD_RD);
  assign rd_issue_idx = tc_issue_i[LANE_COL].idx;

  // ALLOCATION
  a_host_install_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    fe_rq_install_i.valid |-> (fe_rq_install_i.idx < RQ_IDX_W'(RQ_HOST))
        && !valid_q[fe_rq_install_i.idx]);

  a_fill_install_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    fill_accept |-> (fill_idx >= RQ_IDX_W'(RQ_HOST)) && !valid_q[fill_idx]);

  a_fill_ready_means_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    rq_wq_fill_ready_o |-> !(&valid_q[RQ_DEPTH-1:RQ_HOST]));

  a_scrub_install_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    rq_scrub_accept_o |-> !valid_q[SCRUB_IDX] && !fill_accept && scrub_rq_valid_i && !phy_fatal_i);

  // LOOKUP RESULT
  a_lookup_follows_install :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    fe_rq_install_i.valid |=> wq_rq_lookup_i.valid && (wq_rq_lookup_i.idx == $past(
      fe_rq_install_i.idx
  )));

  a_lookup_only_after_install :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    wq_rq_lookup_i.valid |-> lookup_wait_q[wq_rq_lookup_i.idx]);

  a_forwarded_read_leaves :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (wq_rq_lookup_i.valid && wq_rq_lookup_i.forwarded) |=> !valid_q[$past(
      wq_rq_lookup_i.idx
  )]);

  // STATE CONSISTENCY
  a_candidate_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) (candidate_q & ~valid_q) == '0);

  a_pending_host :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (pending_q & ~(valid_q & HOST_MASK)) == '0);

  a_lookup_wait_host :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (lookup_wait_q & ~(valid_q & HOST_MASK)) == '0);

  a_candidate_after_lookup :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) (candidate_q & lookup_wait_q) == '0);

  for (genvar e = 0; e < RQ_DEPTH; e++) begin : gen_entry
    a_export_matches_state :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      rq_sched_entry_o[e].valid == (candidate_q[e] && !hidden_all[e]));

    // Only a fill waiting for its RD is hidden on its way out.
    a_hidden_fill :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      hidden_all[e] |-> valid_q[e] && candidate_q[e] && (rq_sched_entry_o[e].tag.kind == RTAG_FILL));

    if (e < RQ_HOST) begin : gen_host_tag
      a_host_tag :
      assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
        candidate_q[e] |-> (rq_sched_entry_o[e].tag.kind == RTAG_HOST)
            && (rq_sched_entry_o[e].tag.idx == RQ_IDX_W'(e)));
    end else if (e == SCRUB_IDX) begin : gen_scrub_tag
      a_scrub_tag :
      assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
        candidate_q[e] |-> (rq_sched_entry_o[e].tag.kind == RTAG_FILL)
            || ((rq_sched_entry_o[e].tag.kind == RTAG_SCRUB) && (rq_sched_entry_o[e].part == '0)));
    end else begin : gen_fill_tag
      a_fill_tag :
      assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
        candidate_q[e] |-> rq_sched_entry_o[e].tag.kind == RTAG_FILL);
    end
  end

  // A fill cut short by the fatal error is aborted, never withdrawn.
  a_withdraw_not_fatal :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    rq_wq_fill_withdraw_o.valid |-> !phy_fatal_i && !$past(
      phy_fatal_i
  ));

  // ISSUE AND DRAIN
  a_rd_issue_candidate :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) rd_issue |-> candidate_q[rd_issue_idx]);

  a_cpl_only_fatal :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) rq_rb_cpl_o.valid |-> $past(
      phy_fatal_i
  ) && (rq_rb_cpl_o.idx < RQ_IDX_W'(RQ_HOST)));

  a_abort_only_fatal :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) rq_wq_fill_abort_o.valid |-> $past(
      phy_fatal_i
  ));

  // Every entry leaves after the error, a completed or aborted read at one per cycle.
  for (genvar e = 0; e < RQ_DEPTH; e++) begin : gen_fatal
    logic [31:0] fatal_age_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fatal_age_q <= '0;
      end else if (!phy_fatal_i || !valid_q[e]) begin
        fatal_age_q <= '0;
      end else begin
        fatal_age_q <= fatal_age_q + 1;
      end
    end

    a_fatal_entry_leaves :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      fatal_age_q < FATAL_BOUND);
  end

  // FILL HANDSHAKE
  // A request not taken may be withdrawn, which is harmless while it is outside the queue.
  a_fill_request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (wq_rq_fill_req_i.valid && !rq_wq_fill_ready_o) |=> $stable(
      wq_rq_fill_req_i
  ) || !wq_rq_fill_req_i.valid);

  // ENTRY OWNERSHIP
  // Owners are kept from the allocation and release events alone, apart from the valid flags.
  logic [RQ_DEPTH-1:0] owned_q;
  logic [RQ_DEPTH-1:0] allocate_host;
  logic [RQ_DEPTH-1:0] allocate_fill;
  logic [RQ_DEPTH-1:0] allocate_scrub;
  logic [RQ_DEPTH-1:0] release_rd;
  logic [RQ_DEPTH-1:0] release_forward;
  logic [RQ_DEPTH-1:0] allocate_any;
  logic [RQ_DEPTH-1:0] allocate_twice;
  logic [RQ_DEPTH-1:0] release_any;
  logic [RQ_DEPTH-1:0] release_twice;

  always_comb begin
    allocate_host   = '0;
    allocate_fill   = '0;
    allocate_scrub  = '0;
    release_rd      = '0;
    release_forward = '0;
    if (fe_rq_install_i.valid) begin
      allocate_host[fe_rq_install_i.idx] = 1'b1;
    end
    if (fill_accept) begin
      allocate_fill[fill_idx] = 1'b1;
    end
    allocate_scrub[SCRUB_IDX] = rq_scrub_accept_o;
    if (rd_issue) begin
      release_rd[rd_issue_idx] = 1'b1;
    end
    if (wq_rq_lookup_i.valid && wq_rq_lookup_i.forwarded) begin
      release_forward[wq_rq_lookup_i.idx] = 1'b1;
    end

    allocate_any = allocate_host | allocate_fill | allocate_scrub;
    allocate_twice = (allocate_host & allocate_fill) | (allocate_host & allocate_scrub)
        | (allocate_fill & allocate_scrub);
    release_any = release_rd | release_forward | complete_onehot | abort_onehot | scrub_drop_onehot
        | withdraw_onehot;
    release_twice = (release_rd & (release_forward | complete_onehot | abort_onehot
                                   | scrub_drop_onehot | withdraw_onehot))
        | (release_forward & (complete_onehot | abort_onehot | scrub_drop_onehot | withdraw_onehot))
        | (complete_onehot & (abort_onehot | scrub_drop_onehot | withdraw_onehot))
        | (abort_onehot & (scrub_drop_onehot | withdraw_onehot))
        | (scrub_drop_onehot & withdraw_onehot);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
    end else begin
      owned_q <= (owned_q & ~release_any) | allocate_any;
    end
  end

  a_owner_matches_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) owned_q == valid_q);

  a_alloc_free_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (allocate_any & owned_q) == '0 && allocate_twice == '0);

  a_release_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (release_any & ~owned_q) == '0 && release_twice == '0);

  /* verilator lint_on SYNCASYNCNET */

endmodule
