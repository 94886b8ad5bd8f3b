// Read queue with host and internal fill entries, exported to the scheduler.
module qdc_read_queue
  import qdc_pkg::*;
#(
    parameter int unsigned DEPTH = qdc_pkg::RQ_DEPTH
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  qdc_rd_install_t                 fe_rq_install_i,
    input  qdc_wq_lookup_t                  wq_rq_lookup_i,
    input  qdc_fill_req_t                   wq_rq_fill_req_i,
    output logic                            rq_wq_fill_ready_o,
    input  logic             [WQ_DEPTH-1:0] wq_rq_fill_full_i,
    input  logic             [WQ_DEPTH-1:0] wq_rq_fill_foreign_i,
    input  logic          [RQ_INTERNAL-1:0] sched_rq_grant_owner_i,  // fills only
    input  logic             [NUM_PART-1:0] part_capped_i,
    input  logic             [NUM_PART-1:0] part_act_limited_i,
    output qdc_fill_abort_t                 rq_wq_fill_withdraw_o,
    input  logic                            scrub_rq_valid_i,
    input  qdc_dram_addr_t                  scrub_rq_addr_i,
    output logic                            rq_scrub_accept_o,
    input  qdc_issue_t                      tc_issue_i                [NUM_LANE],
    input  qdc_bank_state_t                 tc_bank_state_i           [NUM_BANK],
    input  logic                            phy_fatal_i,
    output qdc_sched_entry_t                rq_sched_entry_o          [   DEPTH],
    output logic             [   DEPTH-1:0] rq_sched_older_same_part_o[   DEPTH],
    output logic             [   DEPTH-1:0] rq_sched_cap_exempt_o,
    output logic             [   DEPTH-1:0] rq_wq_pending_o,
    output qdc_dram_addr_t                  rq_wq_addr_o              [   DEPTH],
    output qdc_rd_cpl_t                     rq_rb_cpl_o,
    output qdc_fill_abort_t                 rq_wq_fill_abort_o
);

  // These hide the package sizes on purpose, so that a formal run can shrink the queue. The
  // internal indexes stay four and always sit at the top.
  /* verilator lint_off VARHIDDEN */
  localparam int unsigned RQ_DEPTH = DEPTH;
  localparam int unsigned RQ_HOST = DEPTH - RQ_INTERNAL;
  /* verilator lint_on VARHIDDEN */
  localparam logic [RQ_DEPTH-1:0] HOST_MASK = {{RQ_INTERNAL{1'b0}}, {RQ_HOST{1'b1}}};
  localparam int unsigned SCRUB_IDX = RQ_DEPTH - 1;  // shared by the scrub read and fills

  qdc_fill_abort_t                fill_abort_q;

  // ENTRY STATE
  logic            [RQ_DEPTH-1:0] valid_q;
  logic            [RQ_DEPTH-1:0] valid_d;
  logic            [RQ_DEPTH-1:0] lookup_wait_q;  // host read whose lookup result is due
  logic            [RQ_DEPTH-1:0] lookup_wait_d;
  logic            [RQ_DEPTH-1:0] candidate_q;  // wants its RD
  logic            [RQ_DEPTH-1:0] candidate_d;
  logic            [RQ_DEPTH-1:0] pending_q;
  logic            [RQ_DEPTH-1:0] pending_d;
  qdc_dram_addr_t                 addr_q                                                 [RQ_DEPTH];
  logic            [  PART_W-1:0] part_q                                                 [RQ_DEPTH];
  qdc_rd_tag_t                    tag_q                                                  [RQ_DEPTH];
  logic            [RQ_DEPTH-1:0] hit;

  // EVENTS
  logic            [RQ_DEPTH-1:0] install_onehot;
  logic            [RQ_DEPTH-1:0] fill_onehot;
  logic            [RQ_DEPTH-1:0] lookup_onehot;
  logic            [RQ_DEPTH-1:0] rd_issue_onehot;
  logic            [RQ_DEPTH-1:0] complete_onehot;
  logic            [RQ_DEPTH-1:0] abort_onehot;
  logic                           fill_accept;
  logic            [RQ_IDX_W-1:0] fill_idx;
  logic                           fill_ready_q;
  logic            [RQ_DEPTH-1:0] scrub_onehot;
  logic                           scrub_accept;
  logic                           scrub_ready_q;
  logic            [RQ_DEPTH-1:0] scrub_drop_onehot;
  logic            [RQ_DEPTH-1:0] withdraw_onehot;

  // FATAL DRAIN
  logic            [RQ_DEPTH-1:0] complete_request;
  logic            [RQ_DEPTH-1:0] complete_oldest;
  logic                           complete_valid;
  logic            [RQ_IDX_W-1:0] complete_idx;
  logic                           abort_valid;
  logic            [RQ_IDX_W-1:0] abort_idx;
  qdc_rd_cpl_t                    rb_cpl_q;

  // INTERNAL INDEX ALLOCATION
  always_comb begin
    fill_idx = RQ_IDX_W'(RQ_HOST);
    for (int k = RQ_INTERNAL - 1; k >= 0; k--) begin
      if (!valid_q[RQ_HOST+k]) begin
        fill_idx = RQ_IDX_W'(RQ_HOST + k);
      end
    end
  end

  assign fill_accept  = wq_rq_fill_req_i.valid && fill_ready_q;

  // SCRUB READ
  // The scrub read takes only index 63, which fills take last, and only in a cycle without a fill
  // install, whose load port it shares. A scrub read waiting at the lowest priority therefore
  // leaves fills three indexes, and a waiting fill always goes first.
  assign scrub_accept = scrub_rq_valid_i && scrub_ready_q && !fill_accept && !phy_fatal_i;
  assign scrub_onehot = scrub_accept ? (RQ_DEPTH'(1) << SCRUB_IDX) : '0;

  // EVENT DECODE
  always_comb begin
    install_onehot  = '0;
    fill_onehot     = '0;
    lookup_onehot   = '0;
    rd_issue_onehot = '0;
    if (fe_rq_install_i.valid) begin
      install_onehot[fe_rq_install_i.idx] = 1'b1;
    end
    if (fill_accept) begin
      fill_onehot[fill_idx] = 1'b1;
    end
    if (wq_rq_lookup_i.valid) begin
      lookup_onehot[wq_rq_lookup_i.idx] = 1'b1;
    end
    if (tc_issue_i[LANE_COL].valid && (tc_issue_i[LANE_COL].cmd == CMD_RD)) begin
      rd_issue_onehot[tc_issue_i[LANE_COL].idx] = 1'b1;
    end
  end

  // FATAL DRAIN PICKS
  // Reads still without their RD complete here one per cycle, the oldest first. An RD on
  // tc_issue in the first fatal cycle left before the error and is answered by the PHY drain.
  assign complete_request = valid_q & candidate_q & HOST_MASK & ~rd_issue_onehot
      & {RQ_DEPTH{phy_fatal_i}};

  always_comb begin
    complete_valid = |complete_request;
    complete_idx   = '0;
    for (int e = 0; e < RQ_DEPTH; e++) begin
      if (complete_oldest[e]) begin
        complete_idx |= RQ_IDX_W'(e);
      end
    end
    complete_onehot = complete_oldest;
  end

  always_comb begin
    abort_valid  = 1'b0;
    abort_idx    = '0;
    abort_onehot = '0;
    for (int k = RQ_INTERNAL - 1; k >= 0; k--) begin
      if (phy_fatal_i && valid_q[RQ_HOST+k] && candidate_q[RQ_HOST+k]
          && (tag_q[RQ_HOST+k].kind == RTAG_FILL) && !rd_issue_onehot[RQ_HOST+k]) begin
        abort_valid = 1'b1;
        abort_idx   = RQ_IDX_W'(RQ_HOST + k);
      end
    end
    if (abort_valid) begin
      abort_onehot[abort_idx] = 1'b1;
    end
  end

  // A scrub read without its RD is dropped after the error. No one waits for it.
  always_comb begin
    scrub_drop_onehot = '0;
    scrub_drop_onehot[SCRUB_IDX] = phy_fatal_i && candidate_q[SCRUB_IDX]
        && (tag_q[SCRUB_IDX].kind == RTAG_SCRUB) && !rd_issue_onehot[SCRUB_IDX];
  end

  // FILL WITHDRAWAL
  // A fill that can no longer make progress gives its index back: its write entry was filled
  // by host bytes, or its partition is capped, or ACT-limited with the row closed. The scrub
  // write-back's fill is held by no partition. The entry is first hidden from the scheduler
  // and retired three cycles later, because an RD picked before it was hidden can still reach
  // tc_issue two cycles after the hiding. Such an RD completes the fill as usual.
  // A fill that a read of another partition waits on, or that owns a row-miss grant, is not
  // held by its partition and is kept.
  localparam int unsigned HIDE_WAIT = 2;

  logic            [RQ_INTERNAL-1:0] fill_foreign;
  logic            [RQ_INTERNAL-1:0] exempt_q;

  logic            [RQ_INTERNAL-1:0] hidden_q;
  logic            [RQ_INTERNAL-1:0] hidden_d;
  logic            [            1:0] hide_count_q    [RQ_INTERNAL];
  logic            [RQ_INTERNAL-1:0] withdraw_want;
  logic            [RQ_INTERNAL-1:0] withdraw_ready;
  logic                              withdraw_valid;
  logic            [   RQ_IDX_W-1:0] withdraw_idx;
  qdc_fill_abort_t                   fill_withdraw_q;

  always_comb begin
    for (int k = 0; k < RQ_INTERNAL; k++) begin
      logic              is_fill;
      logic              scrub_owned;
      logic [PART_W-1:0] part;
      is_fill = valid_q[RQ_HOST+k] && candidate_q[RQ_HOST+k]
          && (tag_q[RQ_HOST+k].kind == RTAG_FILL);
      scrub_owned = tag_q[RQ_HOST+k].idx == RQ_IDX_W'(WQ_SCRUB_IDX);
      part = part_q[RQ_HOST+k];
      fill_foreign[k] = wq_rq_fill_foreign_i[tag_q[RQ_HOST+k].idx[WQ_IDX_W-1:0]];
      withdraw_want[k] = is_fill && !phy_fatal_i && !rd_issue_onehot[RQ_HOST+k]
          && (wq_rq_fill_full_i[tag_q[RQ_HOST+k].idx[WQ_IDX_W-1:0]]
              || (!scrub_owned && !fill_foreign[k] && !sched_rq_grant_owner_i[k]
                  && (part_capped_i[part] || (part_act_limited_i[part] && !hit[RQ_HOST+k]))));
      withdraw_ready[k] = hidden_q[k] && (hide_count_q[k] == 2'(HIDE_WAIT))
          && !rd_issue_onehot[RQ_HOST+k] && !phy_fatal_i;
    end
  end

  always_comb begin
    withdraw_valid  = 1'b0;
    withdraw_idx    = '0;
    withdraw_onehot = '0;
    for (int k = RQ_INTERNAL - 1; k >= 0; k--) begin
      if (withdraw_ready[k]) begin
        withdraw_valid = 1'b1;
        withdraw_idx   = RQ_IDX_W'(RQ_HOST + k);
      end
    end
    if (withdraw_valid) begin
      withdraw_onehot[withdraw_idx] = 1'b1;
    end
  end

  always_comb begin
    for (int k = 0; k < RQ_INTERNAL; k++) begin
      hidden_d[k] = (hidden_q[k] || withdraw_want[k]) && valid_q[RQ_HOST+k]
          && !rd_issue_onehot[RQ_HOST+k] && !withdraw_onehot[RQ_HOST+k]
          && !abort_onehot[RQ_HOST+k];
    end
  end

  // The scheduler copy is registered, and a new fill takes its flag from the request.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exempt_q <= '0;
    end else begin
      for (int k = 0; k < RQ_INTERNAL; k++) begin
        if (fill_onehot[RQ_HOST+k]) begin
          exempt_q[k] <= wq_rq_fill_foreign_i[wq_rq_fill_req_i.wq_idx];
        end else begin
          exempt_q[k] <= fill_foreign[k] && (tag_q[RQ_HOST+k].kind == RTAG_FILL);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hidden_q <= '0;
      for (int k = 0; k < RQ_INTERNAL; k++) begin
        hide_count_q[k] <= '0;
      end
    end else begin
      hidden_q <= hidden_d;
      for (int k = 0; k < RQ_INTERNAL; k++) begin
        if (!hidden_q[k]) begin
          hide_count_q[k] <= '0;
        end else if (hide_count_q[k] != 2'(HIDE_WAIT)) begin
          hide_count_q[k] <= hide_count_q[k] + 2'd1;
        end
      end
    end
  end

  // NEXT STATE
  always_comb begin
    logic [RQ_DEPTH-1:0] retire;
    logic [RQ_DEPTH-1:0] forwarded;
    forwarded = wq_rq_lookup_i.forwarded ? lookup_onehot : '0;
    retire = rd_issue_onehot | complete_onehot | abort_onehot | forwarded | scrub_drop_onehot
        | withdraw_onehot;

    valid_d = (valid_q & ~retire) | install_onehot | fill_onehot | scrub_onehot;
    lookup_wait_d = (lookup_wait_q & ~lookup_onehot) | install_onehot;
    candidate_d = (candidate_q & ~retire) | (lookup_onehot & lookup_wait_q & ~forwarded)
        | fill_onehot | scrub_onehot;
    pending_d = (pending_q & ~retire) | install_onehot;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q       <= '0;
      lookup_wait_q <= '0;
      candidate_q   <= '0;
      pending_q     <= '0;
      fill_ready_q  <= 1'b0;
      scrub_ready_q <= 1'b0;
    end else begin
      valid_q       <= valid_d;
      lookup_wait_q <= lookup_wait_d;
      candidate_q   <= candidate_d;
      pending_q     <= pending_d;
      fill_ready_q  <= ~&valid_d[RQ_DEPTH-1:RQ_HOST];
      scrub_ready_q <= !valid_d[SCRUB_IDX];
    end
  end

  // ENTRY TAGS
  for (genvar e = 0; e < RQ_DEPTH; e++) begin : gen_tag
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        addr_q[e] <= '0;
        part_q[e] <= '0;
        tag_q[e]  <= '0;
      end else if (install_onehot[e]) begin
        addr_q[e] <= fe_rq_install_i.addr;
        part_q[e] <= fe_rq_install_i.part;
        tag_q[e]  <= '{kind: RTAG_HOST, idx: RQ_IDX_W'(e)};
      end else if (fill_onehot[e]) begin
        addr_q[e] <= wq_rq_fill_req_i.addr;
        part_q[e] <= wq_rq_fill_req_i.part;
        tag_q[e]  <= '{kind: RTAG_FILL, idx: wq_rq_fill_req_i.wq_idx};
      end else if (scrub_onehot[e]) begin
        addr_q[e] <= scrub_rq_addr_i;
        part_q[e] <= '0;
        tag_q[e]  <= '{kind: RTAG_SCRUB, idx: RQ_IDX_W'(e)};
      end
    end
  end

  // ROW HIT
  qdc_row_hit #(
      .DEPTH(RQ_DEPTH)
  ) u_row_hit (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .tc_issue_i        (tc_issue_i),
      .tc_bank_state_i   (tc_bank_state_i),
      .load_i            (install_onehot),
      .load_addr_i       (fe_rq_install_i.addr),
      .load_second_i     (fill_onehot | scrub_onehot),
      .load_second_addr_i(fill_accept ? wq_rq_fill_req_i.addr : scrub_rq_addr_i),
      .entry_addr_i      (addr_q),
      .hit_o             (hit)
  );

  // AGE
  // A host install and a fill or scrub install of one cycle are ordered host first.
  qdc_age_matrix #(
      .DEPTH(RQ_DEPTH)
  ) u_age_matrix (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .valid_i          (valid_q),
      .part_i           (part_q),
      .first_alloc_i    (fe_rq_install_i.valid),
      .first_idx_i      (fe_rq_install_i.idx),
      .first_part_i     (fe_rq_install_i.part),
      .second_alloc_i   (fill_accept || scrub_accept),
      .second_idx_i     (fill_accept ? fill_idx : RQ_IDX_W'(SCRUB_IDX)),
      .second_part_i    (fill_accept ? wq_rq_fill_req_i.part : '0),
      .request_i        (complete_request),
      .oldest_o         (complete_oldest),
      .older_same_part_o(rq_sched_older_same_part_o)
  );

  // DRAIN OUTPUTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rb_cpl_q        <= '0;
      fill_abort_q    <= '0;
      fill_withdraw_q <= '0;
    end else begin
      rb_cpl_q.valid         <= complete_valid;
      rb_cpl_q.idx           <= complete_idx;
      fill_abort_q.valid     <= abort_valid;
      fill_abort_q.wq_idx    <= tag_q[abort_idx].idx;
      fill_withdraw_q.valid  <= withdraw_valid;
      fill_withdraw_q.wq_idx <= tag_q[withdraw_idx].idx;
    end
  end

  // EXPORTS
  logic [RQ_DEPTH-1:0] hidden_all;

  assign hidden_all = {hidden_q, RQ_HOST'(0)};

  always_comb begin
    for (int e = 0; e < RQ_DEPTH; e++) begin
      rq_sched_entry_o[e] = '{
          valid: candidate_q[e] && !hidden_all[e],
          hit: hit[e],
          bank: bank_of(addr_q[e]),
          row: addr_q[e].row,
          col: addr_q[e].col,
          part: part_q[e],
          tag: tag_q[e]
      };
    end
  end

  assign rq_wq_pending_o       = pending_q;
  assign rq_wq_addr_o          = addr_q;
  assign rq_wq_fill_ready_o    = fill_ready_q;
  assign rq_scrub_accept_o     = scrub_accept;
  assign rq_rb_cpl_o           = rb_cpl_q;
  assign rq_wq_fill_abort_o    = fill_abort_q;
  assign rq_wq_fill_withdraw_o = fill_withdraw_q;
  assign rq_sched_cap_exempt_o = {exempt_q, RQ_HOST'(0)};

endmodule
