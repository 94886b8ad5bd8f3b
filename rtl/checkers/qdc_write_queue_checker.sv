// Assertions for the write queue and its forwarding.
module qdc_write_queue_checker
  import qdc_pkg::*;
#(
    parameter int unsigned FWD_BOUND   = 4096,  // unheld cycles a matched read may wait for its forward
    parameter int unsigned FATAL_BOUND = 4096   // cycles an entry may live after a fatal PHY error
) (
    // Assertions read only some fields of the structs and vectors they are given
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                           clk_i,
    input logic                           rst_ni,
    input qdc_wr_install_t                fe_wq_install_i,
    input logic                           wq_fe_install_ready_o,
    input qdc_rd_install_t                fe_rq_install_i,
    input qdc_wdb_rd_t                    phy_wq_wdb_rd_i,
    input qdc_fwd_t                       wq_rb_fwd_o,
    input logic                           rb_wq_fwd_ready_i,
    input logic                           phy_fatal_i,
    input qdc_wq_release_t                wq_fe_release_o,
    input qdc_fill_abort_t                rq_wq_fill_withdraw_i,
    input logic            [WQ_DEPTH-1:0] valid_q,
    input logic            [WQ_DEPTH-1:0] newest_q,
    input logic            [WQ_DEPTH-1:0] locked_q,
    input logic            [WQ_DEPTH-1:0] wr_sent_q,
    input logic            [WQ_DEPTH-1:0] buf_read_q,
    input logic            [WQ_DEPTH-1:0] fill_busy_q,
    input logic            [WQ_DEPTH-1:0] fill_done_q,
    input logic            [WQ_DEPTH-1:0] pred_valid_q,
    input logic            [WQ_DEPTH-1:0] full_q,
    input logic            [RQ_DEPTH-1:0] wait_q               [WQ_DEPTH],
    input qdc_dram_addr_t                 addr_q               [WQ_DEPTH],
    input logic            [RQ_DEPTH-1:0] rq_wq_pending_i,
    input qdc_dram_addr_t                 rq_wq_addr_i         [RQ_DEPTH],
    input qdc_wq_lookup_t                 wq_rq_lookup_o,
    input logic            [WQ_DEPTH-1:0] sched_valid_q,
    input logic                           install,
    input logic                           scrub_install,
    input logic                           install_alloc,
    input logic            [WQ_DEPTH-1:0] install_match,
    input logic            [WQ_DEPTH-1:0] lookup_match,
    input logic            [WQ_DEPTH-1:0] merge_onehot,
    input logic            [WQ_DEPTH-1:0] alloc_onehot,
    input logic                           alloc_valid_q,
    input logic            [WQ_DEPTH-1:0] lock_onehot,
    input logic            [WQ_DEPTH-1:0] wr_issue_onehot,
    input logic            [WQ_DEPTH-1:0] buf_read_onehot,
    input logic            [WQ_DEPTH-1:0] fill_load_onehot,
    input logic            [WQ_DEPTH-1:0] fill_return_onehot,
    input logic            [WQ_DEPTH-1:0] fill_abort_onehot,
    input logic            [WQ_DEPTH-1:0] free_onehot,
    input logic            [WQ_DEPTH-1:0] fatal_discard,
    input logic                           scrub_void_q,
    input logic            [WQ_DEPTH-1:0] entry_pinned,
    input logic                           fill_req_valid,
    input logic                           fill_take,
    input logic                           fill_withdraw,
    input logic            [WQ_DEPTH-1:0] entry_held,
    input logic                           buf_stage_valid,
    input logic            [WQ_IDX_W-1:0] buf_stage_idx,
    input logic                           fwd_rd_en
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

  localparam logic [WQ_DEPTH-1:0] HOST_MASK = {{(WQ_DEPTH - WQ_HOST) {1'b0}}, {WQ_HOST{1'b1}}};
  localparam logic [WQ_DEPTH-1:0] SCRUB_ONEHOT = WQ_DEPTH'(1) << WQ_SCRUB_IDX;

  logic [WQ_DEPTH-1:0] scrub_void_ready;

  // ALLOCATION AND FREE
  a_alloc_free_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) (alloc_onehot & valid_q) == '0);

  a_alloc_has_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (install_alloc && !scrub_install) |-> alloc_valid_q && $onehot(
      alloc_onehot & HOST_MASK
  ));

  // Entry 63 is taken by the scrub write-back alone, and never returns a partition credit.
  a_scrub_entry_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (install_alloc && scrub_install) |-> (alloc_onehot == SCRUB_ONEHOT));

  a_scrub_entry_free_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    free_onehot[WQ_SCRUB_IDX] |=> !wq_fe_release_o.free_valid);

  a_scrub_merge_no_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    scrub_install |=> !wq_fe_release_o.merge_valid);

  a_one_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) $onehot0(free_onehot));

  a_free_after_data_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (free_onehot & ~(valid_q & (buf_read_q | fatal_discard | scrub_void_ready) & ~entry_pinned))
        == '0);

  // A dropped write-back leaves without a WR once its fill has ended
  assign scrub_void_ready = scrub_void_q ? (SCRUB_ONEHOT & ~fill_busy_q) : '0;

  // No host read waits on the fill of entry 63
  a_scrub_pinned_only_filled :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    entry_pinned[WQ_SCRUB_IDX] |-> full_q[WQ_SCRUB_IDX] || fill_done_q[WQ_SCRUB_IDX]);

  a_scrub_void_no_wr :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    scrub_void_q |-> !sched_valid_q[WQ_SCRUB_IDX] && !wr_issue_onehot[WQ_SCRUB_IDX]);

  a_discard_only_fatal :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (fatal_discard & ~(valid_q & ~wr_sent_q & ~wr_issue_onehot & ~fill_busy_q
        & {WQ_DEPTH{phy_fatal_i}})) == '0);

  a_release_matches_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) wq_fe_release_o.free_valid == $past(
      |(free_onehot & HOST_MASK)
  ));

  // INSTALL
  a_install_only_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (install && !scrub_install) |-> fe_wq_install_i.valid && wq_fe_install_ready_o);

  a_scrub_install_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    scrub_install |-> !fe_wq_install_i.valid && wq_fe_install_ready_o && !phy_fatal_i);

  a_install_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (fe_wq_install_i.valid && !wq_fe_install_ready_o) |=> $stable(
      fe_wq_install_i
  ));

  a_one_newest_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) $onehot0(
      install_match
  ) && $onehot0(
      lookup_match
  ));

  a_locked_never_merges :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) (merge_onehot & locked_q) == '0);

  a_merge_into_newest :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (merge_onehot & ~(valid_q & newest_q)) == '0);

  // FILL
  a_fill_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (fill_load_onehot & (fill_busy_q | fill_done_q | ~valid_q)) == '0);

  a_fill_returns_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    ((fill_return_onehot | fill_abort_onehot) & ~fill_busy_q) == '0);

  a_fill_return_or_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (fill_return_onehot & fill_abort_onehot) == '0);

  a_fill_request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (fill_req_valid && !fill_take && !fill_withdraw) |=> fill_req_valid);

  // A capped or ACT-limited partition takes no internal read index for a fill.
  a_no_fill_while_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (fill_load_onehot & entry_held) == '0);

  a_withdraw_untaken :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    fill_withdraw |-> fill_req_valid && !fill_take);

  // A fill the read queue gives back was taken, has not returned and never will.
  a_read_queue_withdraw_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    rq_wq_fill_withdraw_i.valid |-> fill_busy_q[rq_wq_fill_withdraw_i.wq_idx]
        && !fill_return_onehot[rq_wq_fill_withdraw_i.wq_idx]
        && !fill_abort_onehot[rq_wq_fill_withdraw_i.wq_idx]);

  // FATAL PHY ERROR
  a_fatal_no_lock :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    phy_fatal_i |-> (lock_onehot == '0));

  a_fatal_no_fill_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    phy_fatal_i |-> (fill_load_onehot == '0));

  a_fatal_no_export :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    phy_fatal_i |=> (sched_valid_q == '0));

  for (genvar e = 0; e < WQ_DEPTH; e++) begin : gen_fatal
    logic [31:0] fatal_age_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fatal_age_q <= '0;
      end else if (!phy_fatal_i || !valid_q[e] || free_onehot[e]) begin
        fatal_age_q <= '0;
      end else begin
        fatal_age_q <= fatal_age_q + 1;
      end
    end

    a_fatal_entry_retires :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      fatal_age_q < FATAL_BOUND);
  end

  // WR AND DATA READ
  a_lock_live_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (lock_onehot & ~(valid_q & ~wr_sent_q)) == '0);

  a_wr_issue_locked :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (wr_issue_onehot & ~(valid_q & locked_q & ~wr_sent_q)) == '0);

  a_wr_issue_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (wr_issue_onehot & (pred_valid_q | fill_busy_q | ~(full_q | fill_done_q))) == '0);

  a_buf_read_after_wr :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (buf_read_onehot & ~(valid_q & wr_sent_q & ~buf_read_q)) == '0);

  a_wr_read_not_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (phy_wq_wdb_rd_i.valid && buf_stage_valid) |-> (phy_wq_wdb_rd_i.idx != buf_stage_idx));

  a_forward_read_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) fwd_rd_en |-> !phy_wq_wdb_rd_i.valid);

  for (genvar e = 0; e < WQ_DEPTH; e++) begin : gen_entry
    a_wr_issue_no_wait :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      wr_issue_onehot[e] |-> (wait_q[e] == '0));

    a_export_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      sched_valid_q[e] |-> valid_q[e] && !wr_sent_q[e] && !pred_valid_q[e] && (wait_q[e] == '0));
  end

  // WR ORDER
  // A read is older than an entry if its lookup came no later than the entry's allocation
  // and it has not been installed again since. A pick is in flight for the three cycles from
  // S1a to the WR, unless the WR issues first or a fatal PHY error cancels it.
  localparam int unsigned PICK_LAG = 3;

  logic [RQ_DEPTH-1:0] read_older_q[WQ_DEPTH];
  logic [RQ_DEPTH-1:0] read_install_onehot;
  logic [RQ_DEPTH-1:0] read_waiting;  // pending and not forwarded by the last lookup
  logic [WQ_DEPTH-1:0] pick_flight_q[PICK_LAG];
  logic [WQ_DEPTH-1:0] pick_any;
  logic [WQ_DEPTH-1:0] pick_ready;

  always_comb begin
    read_install_onehot = '0;
    if (fe_rq_install_i.valid) begin
      read_install_onehot[fe_rq_install_i.idx] = 1'b1;
    end

    read_waiting = rq_wq_pending_i;
    if (wq_rq_lookup_o.valid && wq_rq_lookup_o.forwarded) begin
      read_waiting[wq_rq_lookup_o.idx] = 1'b0;
    end

    pick_any = sched_valid_q;
    for (int lag = 0; lag < PICK_LAG; lag++) begin
      pick_any |= pick_flight_q[lag];
    end
    for (int entry = 0; entry < WQ_DEPTH; entry++) begin
      pick_ready[entry] = valid_q[entry] && !wr_sent_q[entry] && !buf_read_q[entry]
          && (wait_q[entry] == '0) && (full_q[entry] || fill_done_q[entry])
          && !(entry == WQ_SCRUB_IDX && scrub_void_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_older_q  <= '{default: '0};
      pick_flight_q <= '{default: '0};
    end else begin
      for (int entry = 0; entry < WQ_DEPTH; entry++) begin
        if (alloc_onehot[entry]) begin
          read_older_q[entry] <= '1;
        end else begin
          read_older_q[entry] <= read_older_q[entry] & ~read_install_onehot;
        end
      end
      pick_flight_q[0] <= sched_valid_q & ~wr_issue_onehot & ~{WQ_DEPTH{phy_fatal_i}};
      for (int lag = 1; lag < PICK_LAG; lag++) begin
        pick_flight_q[lag] <= pick_flight_q[lag-1] & ~wr_issue_onehot & ~{WQ_DEPTH{phy_fatal_i}};
      end
    end
  end

  for (genvar e = 0; e < WQ_DEPTH; e++) begin : gen_order
    logic [RQ_DEPTH-1:0] wait_missing;

    always_comb begin
      for (int read = 0; read < RQ_DEPTH; read++) begin
        wait_missing[read] = read_older_q[e][read] && read_waiting[read]
            && (rq_wq_addr_i[read] == addr_q[e]) && !wait_q[e][read];
      end
    end

    a_older_read_waits :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      valid_q[e] |-> (wait_missing == '0))
    else $error("entry %0d does not wait for older reads %h", e, wait_missing);
  end

  a_wr_pick_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (pick_any & ~pick_ready) == '0);

  a_wr_sent_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    ((buf_read_q & ~wr_sent_q) == '0) && ((wr_sent_q & ~(full_q | fill_done_q)) == '0)
        && !(scrub_void_q && wr_sent_q[WQ_SCRUB_IDX]));

  // FORWARD SHADOW
  // Reads matched at lookup are tracked here from the ports alone, to check that each is
  // forwarded once, in lookup order per entry, within FWD_BOUND cycles in which its entry's
  // fill is not held.
  logic [RQ_DEPTH-1:0] shadow_pending_q;
  logic [RQ_DEPTH-1:0] shadow_older_q   [RQ_DEPTH];
  logic [WQ_DEPTH-1:0] shadow_entry_q   [RQ_DEPTH];
  logic [        31:0] shadow_age_q     [RQ_DEPTH];
  logic                lookup_hit;
  logic                fwd_done;
  logic [WQ_DEPTH-1:0] fill_held;  // partial entry of a capped or ACT-limited partition

  assign lookup_hit = fe_rq_install_i.valid && (lookup_match != '0);
  assign fwd_done   = wq_rb_fwd_o.valid && rb_wq_fwd_ready_i;

  // A capped or ACT-limited partition may wait on its own fill until its window ends, and an
  // ACT window can be far longer than FWD_BOUND. The age stops in those cycles. An entry that
  // a read of another partition waits on is never held, so those reads keep the full bound.
  assign fill_held = entry_held & valid_q & ~full_q & ~fill_done_q;

  for (genvar r = 0; r < RQ_DEPTH; r++) begin : gen_shadow
    logic [RQ_DEPTH-1:0] same_entry;
    always_comb begin
      for (int k = 0; k < RQ_DEPTH; k++) begin
        same_entry[k] = shadow_pending_q[k] && ((shadow_entry_q[k] & lookup_match) != '0)
            && !(fwd_done && (wq_rb_fwd_o.idx == RQ_IDX_W'(k)));
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        shadow_pending_q[r] <= 1'b0;
        shadow_older_q[r]   <= '0;
        shadow_entry_q[r]   <= '0;
        shadow_age_q[r]     <= '0;
      end else if (lookup_hit && (fe_rq_install_i.idx == RQ_IDX_W'(r))) begin
        shadow_pending_q[r] <= 1'b1;
        shadow_older_q[r]   <= same_entry;
        shadow_entry_q[r]   <= lookup_match;
        shadow_age_q[r]     <= '0;
      end else begin
        if (fwd_done) begin
          shadow_older_q[r][wq_rb_fwd_o.idx] <= 1'b0;
        end
        if (fwd_done && (wq_rb_fwd_o.idx == RQ_IDX_W'(r))) begin
          shadow_pending_q[r] <= 1'b0;
        end else if (shadow_pending_q[r] && ((shadow_entry_q[r] & fill_held) == '0)) begin
          shadow_age_q[r] <= shadow_age_q[r] + 1;
        end
      end
    end

    a_forward_bounded :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      shadow_pending_q[r] |-> (shadow_age_q[r] < FWD_BOUND));

    a_pinned_while_waiting :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      shadow_pending_q[r] |-> ((shadow_entry_q[r] & ~entry_pinned) == '0));
  end

  a_forward_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    fwd_done |-> shadow_pending_q[wq_rb_fwd_o.idx]);

  a_forward_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    fwd_done |-> ((shadow_older_q[wq_rb_fwd_o.idx] & shadow_pending_q) == '0))
  else
    $error(
        "read %0d forwarded before %h",
        wq_rb_fwd_o.idx,
        shadow_older_q[wq_rb_fwd_o.idx] & shadow_pending_q
    );

  a_forward_entry_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    wq_rb_fwd_o.valid |-> ((shadow_entry_q[wq_rb_fwd_o.idx] & ~(full_q | fill_done_q)) == '0));

  a_lookup_not_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    fe_rq_install_i.valid |-> !shadow_pending_q[fe_rq_install_i.idx]);

  // ENTRY OWNERS AND CREDITS
  // Owners follow the allocation and free events alone. Every host install holds a credit
  // until its entry is freed or it merged, and the release port gives it back once.
  localparam int unsigned CREDIT_W = $clog2(WQ_DEPTH + 1);

  logic [WQ_DEPTH-1:0] owned_q;
  logic [CREDIT_W-1:0] credits_out_q;
  logic [CREDIT_W-1:0] host_entries;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q       <= '0;
      credits_out_q <= '0;
    end else begin
      owned_q <= (owned_q & ~free_onehot) | alloc_onehot;
      credits_out_q <= credits_out_q + CREDIT_W'(fe_wq_install_i.valid && wq_fe_install_ready_o)
          - CREDIT_W'(wq_fe_release_o.free_valid) - CREDIT_W'(wq_fe_release_o.merge_valid);
    end
  end

  always_comb begin
    host_entries = '0;
    for (int entry = 0; entry < WQ_DEPTH; entry++) begin
      host_entries += CREDIT_W'(valid_q[entry] && HOST_MASK[entry]);
    end
  end

  a_owner_matches_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) owned_q == valid_q);

  a_alloc_owner_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (alloc_onehot & owned_q) == '0 && $onehot0(
      alloc_onehot
  ) && install_alloc == (alloc_onehot != '0));

  a_free_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (free_onehot & ~owned_q) == '0 && $onehot0(
      free_onehot
  ));

  a_credit_returned_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    credits_out_q == host_entries + CREDIT_W'(wq_fe_release_o.free_valid)
        + CREDIT_W'(wq_fe_release_o.merge_valid));

  /* verilator lint_on SYNCASYNCNET */

  // COVER POINTS
  c_merge :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    install && (merge_onehot != '0));

  c_fill :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) fill_load_onehot != '0);

  c_fill_abort :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) fill_abort_onehot != '0);

  c_forward :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    wq_rb_fwd_o.valid && rb_wq_fwd_ready_i);

  c_fatal_discard :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) fatal_discard != '0);

endmodule
