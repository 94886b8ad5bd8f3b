module qdc_write_queue_formal
  import qdc_pkg::*;
#(
    parameter bit READ_MODEL = 1'b0  // reads and WR issues follow the read queue and scheduler
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic            [NUM_PART-1:0] part_capped_i,
    input logic            [NUM_PART-1:0] part_act_limited_i,
    input qdc_wr_install_t                fe_wq_install_i,
    input logic                           scrub_wq_valid_i,
    input qdc_dram_addr_t                 scrub_wq_addr_i,
    input qdc_rd_install_t                fe_rq_install_i,
    input logic            [RQ_DEPTH-1:0] rq_wq_pending_i,
    input qdc_dram_addr_t  [RQ_DEPTH-1:0] rq_wq_addr_i,
    input logic                           rq_wq_fill_ready_i,
    input qdc_fill_abort_t                rq_wq_fill_abort_i,
    input qdc_fill_abort_t                rq_wq_fill_withdraw_i,  // free, ownership holds for any
    input qdc_dec_out_t                   dec_out_i,
    input qdc_col_pick_t                  sched_col_pick_i,
    input qdc_issue_t      [NUM_LANE-1:0] tc_issue_i,
    input qdc_bank_state_t [NUM_BANK-1:0] tc_bank_state_i,
    input qdc_wdb_rd_t                    phy_wq_wdb_rd_i,
    input logic                           rb_wq_fwd_ready_i,
    input logic                           phy_fatal_i,
    input logic                           track_read_i,  // follow the read installed now
    input logic                           track_entry_i  // follow the entry allocated now
);

  localparam logic [WQ_DEPTH-1:0] HOST_MASK = {{(WQ_DEPTH - WQ_HOST) {1'b0}}, {WQ_HOST{1'b1}}};
  localparam int unsigned COUNT_W = $clog2(WQ_DEPTH + 1);

  qdc_dram_addr_t                  rq_wq_addr              [RQ_DEPTH];
  logic             [RQ_DEPTH-1:0] rq_wq_pending;
  logic             [RQ_DEPTH-1:0] read_pending_q;  // read model: installed, no RD, not forwarded
  qdc_dram_addr_t                  read_addr_q             [RQ_DEPTH];
  qdc_issue_t                      tc_issue                [NUM_LANE];
  qdc_bank_state_t                 tc_bank_state           [NUM_BANK];
  logic                            wq_fe_install_ready;
  logic                            wq_scrub_accept;
  qdc_wq_lookup_t                  wq_rq_lookup;
  qdc_fill_req_t                   wq_rq_fill_req;
  logic             [WQ_DEPTH-1:0] wq_rq_fill_full;
  logic             [WQ_DEPTH-1:0] wq_rq_fill_foreign;
  qdc_wr_data_t                    wq_enc_data;
  qdc_fwd_t                        wq_rb_fwd;
  qdc_sched_entry_t                wq_sched_entry          [WQ_DEPTH];
  logic             [WQ_DEPTH-1:0] wq_sched_older          [WQ_DEPTH];
  logic             [QCOUNT_W-1:0] wq_sched_progress_count;
  logic                            wq_sched_force_write;
  qdc_wq_release_t                 wq_fe_release;
  logic                            wq_regs_poisoned_fill;

  always_comb begin
    for (int read = 0; read < RQ_DEPTH; read++) begin
      rq_wq_addr[read] = READ_MODEL ? read_addr_q[read] : rq_wq_addr_i[read];
    end
    for (int lane = 0; lane < NUM_LANE; lane++) begin
      tc_issue[lane] = tc_issue_i[lane];
    end
    for (int bank = 0; bank < NUM_BANK; bank++) begin
      tc_bank_state[bank] = tc_bank_state_i[bank];
    end
  end

  qdc_write_queue u_dut (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .part_capped_i             (part_capped_i),
      .part_act_limited_i        (part_act_limited_i),
      .fe_wq_install_i           (fe_wq_install_i),
      .wq_fe_install_ready_o     (wq_fe_install_ready),
      .scrub_wq_valid_i          (scrub_wq_valid_i),
      .scrub_wq_addr_i           (scrub_wq_addr_i),
      .wq_scrub_accept_o         (wq_scrub_accept),
      .fe_rq_install_i           (fe_rq_install_i),
      .wq_rq_lookup_o            (wq_rq_lookup),
      .rq_wq_pending_i           (rq_wq_pending),
      .rq_wq_addr_i              (rq_wq_addr),
      .wq_rq_fill_req_o          (wq_rq_fill_req),
      .rq_wq_fill_ready_i        (rq_wq_fill_ready_i),
      .rq_wq_fill_abort_i        (rq_wq_fill_abort_i),
      .rq_wq_fill_withdraw_i     (rq_wq_fill_withdraw_i),
      .wq_rq_fill_full_o         (wq_rq_fill_full),
      .wq_rq_fill_foreign_o      (wq_rq_fill_foreign),
      .dec_out_i                 (dec_out_i),
      .sched_col_pick_i          (sched_col_pick_i),
      .tc_issue_i                (tc_issue),
      .tc_bank_state_i           (tc_bank_state),
      .phy_wq_wdb_rd_i           (phy_wq_wdb_rd_i),
      .wq_enc_data_o             (wq_enc_data),
      .wq_rb_fwd_o               (wq_rb_fwd),
      .rb_wq_fwd_ready_i         (rb_wq_fwd_ready_i),
      .phy_fatal_i               (phy_fatal_i),
      .wq_sched_entry_o          (wq_sched_entry),
      .wq_sched_older_same_part_o(wq_sched_older),
      .wq_sched_progress_count_o (wq_sched_progress_count),
      .wq_sched_force_write_o    (wq_sched_force_write),
      .wq_fe_release_o           (wq_fe_release),
      .wq_regs_poisoned_fill_o   (wq_regs_poisoned_fill)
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

  // SHADOW OWNERS AND CREDITS
  logic [WQ_DEPTH-1:0] owned_q;
  logic [ COUNT_W-1:0] credits_out_q;  // host installs not yet given back
  logic                host_install;
  logic                settled_q;  // a cycle out of reset, the offered index is loaded

  assign host_install = fe_wq_install_i.valid && wq_fe_install_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q       <= '0;
      credits_out_q <= '0;
      settled_q     <= 1'b0;
    end else begin
      settled_q <= 1'b1;
      owned_q <= (owned_q & ~u_dut.free_onehot) | u_dut.alloc_onehot;
      credits_out_q <= credits_out_q + COUNT_W'(host_install)
          - COUNT_W'(wq_fe_release.free_valid) - COUNT_W'(wq_fe_release.merge_valid);
    end
  end

  // FRONT END RULE
  // The front end sends a write only on a credit of its pool, which holds one per host entry.
  // Its install comes from a flop behind the AW handshake, so none arrives in the first cycle
  // after reset.
  always_comb begin
    if (checking && fe_wq_install_i.valid) begin
      assume (settled_q && credits_out_q < COUNT_W'(WQ_HOST));
    end
  end

  // INVARIANTS
  // Induction steps start from any state, so the proofs carry the offered index and the count.
  logic [COUNT_W-1:0] host_entries;
  logic               offer_ok;

  always_comb begin
    host_entries = '0;
    for (int entry = 0; entry < WQ_DEPTH; entry++) begin
      host_entries += COUNT_W'(u_dut.valid_q[entry] && HOST_MASK[entry]);
    end
    offer_ok = (u_dut.alloc_onehot_q & (u_dut.alloc_onehot_q - WQ_DEPTH'(1))) == '0
        && (u_dut.alloc_onehot_q & ~(~u_dut.valid_q & HOST_MASK)) == '0
        && u_dut.alloc_valid_q == (u_dut.alloc_onehot_q != '0)
        && (u_dut.alloc_onehot_q == '0
            || u_dut.alloc_onehot_q == WQ_DEPTH'(1) << u_dut.alloc_idx_q)
        && (u_dut.alloc_valid_q || !settled_q
            || host_entries + COUNT_W'(u_dut.release_q.free_valid) == COUNT_W'(WQ_HOST));
  end

  // READ MODEL
  // A host read waits for its RD from the cycle after its install until the RD issues, unless
  // the write queue forwards it. The error path is left out, as no WR issues after it.
  logic                rd_issue;
  logic                wr_issue;
  logic [RQ_IDX_W-1:0] rd_read;
  logic [WQ_IDX_W-1:0] wr_entry;

  assign rd_issue = tc_issue_i[LANE_COL].valid && tc_issue_i[LANE_COL].cmd == CMD_RD
      && tc_issue_i[LANE_COL].tag.kind == RTAG_HOST;
  assign wr_issue = tc_issue_i[LANE_COL].valid && tc_issue_i[LANE_COL].cmd == CMD_WR;
  assign rd_read = tc_issue_i[LANE_COL].tag.idx;
  assign wr_entry = tc_issue_i[LANE_COL].idx[WQ_IDX_W-1:0];
  assign rq_wq_pending = READ_MODEL ? read_pending_q : rq_wq_pending_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q <= '0;
    end else begin
      if (rd_issue) begin
        read_pending_q[rd_read] <= 1'b0;
      end
      if (wq_rq_lookup.valid && wq_rq_lookup.forwarded) begin
        read_pending_q[wq_rq_lookup.idx] <= 1'b0;
      end
      if (fe_rq_install_i.valid) begin
        read_pending_q[fe_rq_install_i.idx] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fe_rq_install_i.valid) begin
      read_addr_q[fe_rq_install_i.idx] <= fe_rq_install_i.addr;
    end
  end

  // PICK PIPELINE
  // A WR reaches tc_issue three cycles after S1a saw its entry exported, and S1a and S1b step
  // past an entry whose WR is in S2 or S3.
  localparam int unsigned PICK_LAG = 3;

  logic [WQ_DEPTH-1:0] exported;
  logic [WQ_DEPTH-1:0] exported_q [PICK_LAG];
  logic [WQ_DEPTH-1:0] wr_issued_q[PICK_LAG];

  always_comb begin
    for (int entry = 0; entry < WQ_DEPTH; entry++) begin
      exported[entry] = wq_sched_entry[entry].valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exported_q  <= '{default: '0};
      wr_issued_q <= '{default: '0};
    end else begin
      exported_q[0]  <= exported;
      wr_issued_q[0] <= wr_issue ? WQ_DEPTH'(1) << wr_entry : '0;
      for (int lag = 1; lag < PICK_LAG; lag++) begin
        exported_q[lag]  <= exported_q[lag-1];
        wr_issued_q[lag] <= wr_issued_q[lag-1];
      end
    end
  end

  // The PHY reads a WR's data once, after the WR has issued.
  logic [WQ_DEPTH-1:0] data_due_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_due_q <= '0;
    end else begin
      if (phy_wq_wdb_rd_i.valid) begin
        data_due_q[phy_wq_wdb_rd_i.idx] <= 1'b0;
      end
      if (wr_issue) begin
        data_due_q[wr_entry] <= 1'b1;
      end
    end
  end

  always_comb begin
    if (READ_MODEL && checking) begin
      assume (!phy_fatal_i);
      if (phy_wq_wdb_rd_i.valid) begin
        assume (data_due_q[phy_wq_wdb_rd_i.idx]);
      end
      if (fe_rq_install_i.valid) begin
        assume (32'(fe_rq_install_i.idx) < RQ_HOST && !read_pending_q[fe_rq_install_i.idx]
                && !(u_dut.lookup_q.valid && u_dut.lookup_q.idx == fe_rq_install_i.idx));
      end
      if (rd_issue) begin
        assume (read_pending_q[rd_read]);
      end
      if (wr_issue) begin
        assume (exported_q[PICK_LAG-1][wr_entry] && !wr_issued_q[0][wr_entry]
                && !wr_issued_q[1][wr_entry] && !wr_issued_q[2][wr_entry]);
      end
    end
  end

  // TRACKED READ AND ENTRY
  // A read chosen at its install, and an entry of its line allocated while it waits for its RD
  // (a read looked up in the allocation cycle counts as older). The entry's WR must not issue
  // before the read's RD.
  logic                read_tracked_q;
  logic [RQ_IDX_W-1:0] tracked_read_q;
  logic                entry_tracked_q;
  logic [WQ_IDX_W-1:0] tracked_entry_q;
  logic                read_waits;
  logic                read_looked_up_now;
  logic [WQ_IDX_W-1:0] alloc_idx;

  assign read_looked_up_now = fe_rq_install_i.valid && fe_rq_install_i.idx == tracked_read_q;
  assign read_waits = read_tracked_q && (read_pending_q[tracked_read_q]
      && !(wq_rq_lookup.valid && wq_rq_lookup.forwarded && wq_rq_lookup.idx == tracked_read_q));

  always_comb begin
    alloc_idx = '0;
    for (int entry = 0; entry < WQ_DEPTH; entry++) begin
      if (u_dut.alloc_onehot[entry]) begin
        alloc_idx |= WQ_IDX_W'(entry);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_tracked_q  <= 1'b0;
      entry_tracked_q <= 1'b0;
    end else if (!read_tracked_q) begin
      read_tracked_q  <= fe_rq_install_i.valid && track_read_i;
      entry_tracked_q <= 1'b0;
    end else if (!read_pending_q[tracked_read_q] && !(u_dut.lookup_q.valid
                                                      && u_dut.lookup_q.idx == tracked_read_q)) begin
      read_tracked_q  <= 1'b0;
      entry_tracked_q <= 1'b0;
    end else if (entry_tracked_q && u_dut.free_onehot[tracked_entry_q]) begin
      entry_tracked_q <= 1'b0;
    end else if (!entry_tracked_q && u_dut.install_alloc && track_entry_i
                 && u_dut.install_addr == read_addr_q[tracked_read_q]
                 && !(u_dut.lookup_q.valid && u_dut.lookup_q.idx == tracked_read_q
                      && u_dut.lookup_q.forwarded)) begin
      entry_tracked_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!read_tracked_q && fe_rq_install_i.valid && track_read_i) begin
      tracked_read_q <= fe_rq_install_i.idx;
    end
    if (read_tracked_q && !entry_tracked_q && u_dut.install_alloc) begin
      tracked_entry_q <= alloc_idx;
    end
  end

  // INDUCTION INVARIANTS
  // A pick is in flight from its export until its WR issues or three cycles have passed. The
  // last check ties the wrapper's own PHY and tracking models to the queue, so it has no twin
  // in the checker.
  logic [WQ_DEPTH-1:0] pick_in_flight[PICK_LAG];
  logic [WQ_DEPTH-1:0] pick_any;
  logic [WQ_DEPTH-1:0] pick_ready;
  logic                wait_ok;
  logic                pick_ok;
  logic                sent_ok;
  logic                model_ok;

  always_comb begin
    pick_any = u_dut.sched_valid_q;
    for (int lag = 0; lag < PICK_LAG; lag++) begin
      pick_in_flight[lag] = exported_q[lag];
      for (int issued = 0; issued <= lag; issued++) begin
        pick_in_flight[lag] &= ~wr_issued_q[issued];
      end
      pick_any |= pick_in_flight[lag];
    end
    for (int entry = 0; entry < WQ_DEPTH; entry++) begin
      pick_ready[entry] = u_dut.valid_q[entry] && !u_dut.wr_sent_q[entry]
          && !u_dut.buf_read_q[entry] && u_dut.wait_q[entry] == '0
          && (u_dut.full_q[entry] || u_dut.fill_done_q[entry])
          && !(entry == WQ_SCRUB_IDX && u_dut.scrub_void_q);
    end

    wait_ok = !entry_tracked_q || !read_waits || u_dut.wait_q[tracked_entry_q][tracked_read_q];
    pick_ok = (pick_any & ~pick_ready) == '0;
    sent_ok = (u_dut.buf_read_q & ~u_dut.wr_sent_q) == '0
        && (u_dut.wr_sent_q & ~(u_dut.full_q | u_dut.fill_done_q)) == '0
        && !(u_dut.scrub_void_q && u_dut.wr_sent_q[WQ_SCRUB_IDX]);
    model_ok = (data_due_q & ~(u_dut.valid_q & u_dut.wr_sent_q & ~u_dut.buf_read_q)) == '0
        && (!entry_tracked_q || (read_tracked_q && u_dut.valid_q[tracked_entry_q]
            && u_dut.addr_q[tracked_entry_q] == read_addr_q[tracked_read_q]));
  end

  // PROPERTIES
  logic alloc_ok;
  logic free_ok;
  logic credit_ok;
  logic state_ok;

  always_comb begin
    alloc_ok = (u_dut.alloc_onehot & owned_q) == '0
        && (u_dut.alloc_onehot & (u_dut.alloc_onehot - WQ_DEPTH'(1))) == '0
        && u_dut.install_alloc == (u_dut.alloc_onehot != '0);
    free_ok = (u_dut.free_onehot & ~owned_q) == '0
        && (u_dut.free_onehot & (u_dut.free_onehot - WQ_DEPTH'(1))) == '0;
    credit_ok = credits_out_q == host_entries + COUNT_W'(u_dut.release_q.free_valid)
        + COUNT_W'(u_dut.release_q.merge_valid);
    state_ok = u_dut.valid_q == owned_q && offer_ok && credit_ok;
  end

  always_ff @(posedge clk_i) begin
    if (checking) begin
      wq_owner_invariant : assert (state_ok);
      wq_alloc_free_entry : assert (alloc_ok);
      wq_release_once : assert (free_ok && credit_ok);
      wq_older_read_waits : assert (!READ_MODEL || wait_ok);
      wq_wr_pick_ready : assert (!READ_MODEL || pick_ok);
      wq_wr_sent_state : assert (!READ_MODEL || sent_ok);
      wq_order_model : assert (!READ_MODEL || model_ok);
      wq_wr_after_older_rd : assert (!(READ_MODEL && entry_tracked_q && read_waits && wr_issue
                                       && wr_entry == tracked_entry_q));
    end
  end

endmodule
