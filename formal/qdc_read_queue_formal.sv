module qdc_read_queue_formal
  import qdc_pkg::*;
#(
    parameter int unsigned DEPTH = RQ_DEPTH
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input qdc_rd_install_t                fe_rq_install_i,
    input qdc_wq_lookup_t                 wq_rq_lookup_i,
    input qdc_fill_req_t                  wq_rq_fill_req_i,
    input logic            [WQ_DEPTH-1:0] wq_rq_fill_full_i,
    input logic            [WQ_DEPTH-1:0] wq_rq_fill_foreign_i,
    input logic         [RQ_INTERNAL-1:0] sched_rq_grant_owner_i,
    input logic            [NUM_PART-1:0] part_capped_i,
    input logic            [NUM_PART-1:0] part_act_limited_i,
    input logic                           scrub_rq_valid_i,
    input qdc_dram_addr_t                 scrub_rq_addr_i,
    input qdc_issue_t      [NUM_LANE-1:0] tc_issue_i,
    input qdc_bank_state_t [NUM_BANK-1:0] tc_bank_state_i,
    input logic                           phy_fatal_i
);

  localparam int unsigned HOST = DEPTH - RQ_INTERNAL;
  localparam int unsigned SCRUB_IDX = DEPTH - 1;
  localparam logic [DEPTH-1:0] HOST_MASK = {{RQ_INTERNAL{1'b0}}, {HOST{1'b1}}};

  qdc_issue_t                   tc_issue         [NUM_LANE];
  qdc_bank_state_t              tc_bank_state    [NUM_BANK];
  logic                         rq_wq_fill_ready;
  logic                         rq_scrub_accept;
  qdc_sched_entry_t             rq_sched_entry   [   DEPTH];
  logic             [DEPTH-1:0] rq_sched_older   [   DEPTH];
  logic             [DEPTH-1:0] rq_wq_pending;
  qdc_dram_addr_t               rq_wq_addr       [   DEPTH];
  qdc_rd_cpl_t                  rq_rb_cpl;
  qdc_fill_abort_t              rq_wq_fill_abort;
  qdc_fill_abort_t              rq_wq_fill_withdraw;
  logic             [DEPTH-1:0] rq_sched_cap_exempt;

  always_comb begin
    for (int lane = 0; lane < NUM_LANE; lane++) begin
      tc_issue[lane] = tc_issue_i[lane];
    end
    for (int bank = 0; bank < NUM_BANK; bank++) begin
      tc_bank_state[bank] = tc_bank_state_i[bank];
    end
  end

  qdc_read_queue #(
      .DEPTH(DEPTH)
  ) u_dut (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .fe_rq_install_i           (fe_rq_install_i),
      .wq_rq_lookup_i            (wq_rq_lookup_i),
      .wq_rq_fill_req_i          (wq_rq_fill_req_i),
      .rq_wq_fill_ready_o        (rq_wq_fill_ready),
      .wq_rq_fill_full_i         (wq_rq_fill_full_i),
      .wq_rq_fill_foreign_i      (wq_rq_fill_foreign_i),
      .sched_rq_grant_owner_i    (sched_rq_grant_owner_i),
      .part_capped_i             (part_capped_i),
      .part_act_limited_i        (part_act_limited_i),
      .rq_wq_fill_withdraw_o     (rq_wq_fill_withdraw),
      .scrub_rq_valid_i          (scrub_rq_valid_i),
      .scrub_rq_addr_i           (scrub_rq_addr_i),
      .rq_scrub_accept_o         (rq_scrub_accept),
      .tc_issue_i                (tc_issue),
      .tc_bank_state_i           (tc_bank_state),
      .phy_fatal_i               (phy_fatal_i),
      .rq_sched_entry_o          (rq_sched_entry),
      .rq_sched_older_same_part_o(rq_sched_older),
      .rq_sched_cap_exempt_o     (rq_sched_cap_exempt),
      .rq_wq_pending_o           (rq_wq_pending),
      .rq_wq_addr_o              (rq_wq_addr),
      .rq_rb_cpl_o               (rq_rb_cpl),
      .rq_wq_fill_abort_o        (rq_wq_fill_abort)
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

  // EVENTS
  logic             rd_issue;
  logic [DEPTH-1:0] allocate_host;
  logic [DEPTH-1:0] allocate_fill;
  logic [DEPTH-1:0] allocate_scrub;
  logic [DEPTH-1:0] release_rd;
  logic [DEPTH-1:0] release_forward;
  logic [DEPTH-1:0] release_complete;
  logic [DEPTH-1:0] release_abort;
  logic [DEPTH-1:0] release_scrub;
  logic [DEPTH-1:0] release_withdraw;

  assign rd_issue = tc_issue_i[LANE_COL].valid && tc_issue_i[LANE_COL].cmd == CMD_RD;

  always_comb begin
    allocate_host   = '0;
    release_rd      = '0;
    release_forward = '0;
    if (fe_rq_install_i.valid) begin
      allocate_host[fe_rq_install_i.idx] = 1'b1;
    end
    if (rd_issue) begin
      release_rd[tc_issue_i[LANE_COL].idx] = 1'b1;
    end
    if (wq_rq_lookup_i.valid && wq_rq_lookup_i.forwarded) begin
      release_forward[wq_rq_lookup_i.idx] = 1'b1;
    end
    allocate_fill    = u_dut.fill_onehot;
    allocate_scrub   = u_dut.scrub_onehot;
    release_complete = u_dut.complete_onehot;
    release_abort    = u_dut.abort_onehot;
    release_scrub    = u_dut.scrub_drop_onehot;
    release_withdraw = u_dut.withdraw_onehot;
  end

  // SHADOW OWNERS
  logic [DEPTH-1:0] owned_q;
  logic [DEPTH-1:0] lookup_due_q;  // host installs of the last cycle

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q      <= '0;
      lookup_due_q <= '0;
    end else begin
      owned_q <= (owned_q & ~(release_rd | release_forward | release_complete | release_abort
                              | release_scrub | release_withdraw))
          | allocate_host | allocate_fill | allocate_scrub;
      lookup_due_q <= allocate_host;
    end
  end

  // PICK PIPELINE
  localparam int unsigned PICK_LAG = 3;

  logic [DEPTH-1:0] offered;
  logic [DEPTH-1:0] offered_q  [PICK_LAG];  // [n]: offered n + 1 cycles ago
  logic [DEPTH-1:0] rd_issued_q[PICK_LAG];  // [n]: RD issued n + 1 cycles ago
  logic             fatal_seen_q;
  logic [DEPTH-1:0] recent_rd;

  assign recent_rd = rd_issued_q[0] | rd_issued_q[1] | rd_issued_q[2];

  always_comb begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      offered[entry] = rq_sched_entry[entry].valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offered_q    <= '{default: '0};
      rd_issued_q  <= '{default: '0};
      fatal_seen_q <= 1'b0;
    end else begin
      offered_q[0] <= offered;
      for (int lag = 1; lag < PICK_LAG; lag++) begin
        offered_q[lag] <= offered_q[lag-1];
      end
      rd_issued_q[0] <= release_rd;
      for (int lag = 1; lag < PICK_LAG; lag++) begin
        rd_issued_q[lag] <= rd_issued_q[lag-1];
      end
      fatal_seen_q   <= fatal_seen_q || phy_fatal_i;
    end
  end

  // PORT RULES
  always_comb begin
    if (checking) begin
      // The front end reuses a read index only after the return buffer released it, which
      // happens after the read has left this queue.
      if (fe_rq_install_i.valid) begin
        assume (32'(fe_rq_install_i.idx) < HOST && !owned_q[fe_rq_install_i.idx]);
      end

      // The write queue answers every lookup in the cycle after the install.
      assume (wq_rq_lookup_i.valid == (lookup_due_q != '0));
      if (wq_rq_lookup_i.valid) begin
        assume (lookup_due_q[wq_rq_lookup_i.idx]);
      end

      // An RD reaches tc_issue three cycles after S1a saw its entry offered, and never once
      // the PHY error has gated the column lane. S1a and S1b step past an entry whose RD is in
      // S2 or S3, so no second RD of an entry follows within three cycles. The error stays
      // until reset.
      if (rd_issue) begin
        assume (32'(tc_issue_i[LANE_COL].idx) < DEPTH);
        assume (offered_q[PICK_LAG-1][tc_issue_i[LANE_COL].idx] && !fatal_seen_q);
        assume (!recent_rd[tc_issue_i[LANE_COL].idx]);
      end
      if (fatal_seen_q) begin
        assume (phy_fatal_i);
      end
    end
  end

  // INVARIANTS
  // Induction steps start from any state, so the ownership proofs carry the entry flags.
  logic state_ok;
  logic hidden_ok;
  logic offer_ok;

  always_comb begin
    state_ok = u_dut.valid_q == owned_q
        && u_dut.valid_q == (u_dut.candidate_q | u_dut.lookup_wait_q)
        && (u_dut.candidate_q & u_dut.lookup_wait_q) == '0
        && u_dut.lookup_wait_q == lookup_due_q
        && (u_dut.pending_q & ~(u_dut.valid_q & HOST_MASK)) == '0
        && (!u_dut.fill_ready_q || !(&u_dut.valid_q[DEPTH-1:HOST]))
        && (!u_dut.scrub_ready_q || !u_dut.valid_q[SCRUB_IDX])
        && hidden_ok && offer_ok;
  end

  // A hidden fill is a live fill, and its wait count stops at two.
  always_comb begin
    hidden_ok = 1'b1;
    for (int k = 0; k < RQ_INTERNAL; k++) begin
      if (u_dut.hidden_q[k]) begin
        hidden_ok &= u_dut.valid_q[HOST+k] && u_dut.candidate_q[HOST+k]
            && u_dut.tag_q[HOST+k].kind == RTAG_FILL;
      end
      hidden_ok &= u_dut.hide_count_q[k] <= 2'd2;
    end
  end

  // An entry offered in the last three cycles still waits for its RD, unless its RD has issued
  // since or the PHY error has drained it. A hidden fill was last offered in the cycle before
  // its count started.
  always_comb begin
    logic [DEPTH-1:0] live;
    live = u_dut.valid_q & u_dut.candidate_q;
    offer_ok = 1'b1;
    for (int lag = 0; lag < PICK_LAG; lag++) begin
      if (!fatal_seen_q) begin
        offer_ok &= (offered_q[lag] & ~(live | recent_rd)) == '0;
      end
    end
    for (int k = 0; k < RQ_INTERNAL; k++) begin
      if (u_dut.hidden_q[k]) begin
        offer_ok &= (u_dut.hide_count_q[k] == '0 || !offered_q[0][HOST+k])
            && (u_dut.hide_count_q[k] != 2'd2 || !offered_q[1][HOST+k]);
      end
    end
  end

  // PROPERTIES
  logic [DEPTH-1:0] allocate_any;
  logic [DEPTH-1:0] allocate_twice;
  logic [DEPTH-1:0] release_any;
  logic [DEPTH-1:0] release_twice;

  always_comb begin
    allocate_any = allocate_host | allocate_fill | allocate_scrub;
    allocate_twice = (allocate_host & allocate_fill) | (allocate_host & allocate_scrub)
        | (allocate_fill & allocate_scrub);
    release_any = release_rd | release_forward | release_complete | release_abort | release_scrub
        | release_withdraw;
    release_twice = (release_rd & (release_forward | release_complete | release_abort
                                   | release_scrub | release_withdraw))
        | (release_forward & (release_complete | release_abort | release_scrub | release_withdraw))
        | (release_complete & (release_abort | release_scrub | release_withdraw))
        | (release_abort & (release_scrub | release_withdraw))
        | (release_scrub & release_withdraw);
  end

  always_ff @(posedge clk_i) begin
    if (checking) begin
      rq_owner_invariant : assert (state_ok);
      rq_alloc_free_entry : assert ((allocate_any & owned_q) == '0 && allocate_twice == '0);
      rq_release_once : assert ((release_any & ~owned_q) == '0 && release_twice == '0);
    end
  end

endmodule
