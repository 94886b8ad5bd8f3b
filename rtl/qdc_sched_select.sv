// Scheduler S1a for one queue: candidates and the oldest of each partition.
module qdc_sched_select
  import qdc_pkg::*;
#(
    parameter int unsigned DEPTH = RQ_DEPTH,
    parameter bit WRITE_QUEUE = 1'b0,
    localparam int unsigned IDX_W = $clog2(DEPTH)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            pick_enable_i,
    input  logic                            write_mode_i,
    input  qdc_sched_entry_t                entry_i               [DEPTH],
    input  logic             [   DEPTH-1:0] older_same_part_i     [DEPTH],
    input  logic             [   DEPTH-1:0] locked_i,
    input  logic             [NUM_PART-1:0] part_capped_i,
    input  logic             [NUM_PART-1:0] part_act_limited_i,
    input  logic             [NUM_PART-1:0] part_urgent_i,
    input  logic             [NUM_PART-1:0] part_lag_held_i,
    input  logic             [NUM_PART-1:0] part_lag_stopped_i,
    input  logic             [NUM_BANK-1:0] bank_col_ok_i,
    input  logic             [NUM_BANK-1:0] bank_act_ok_i,
    input  logic             [NUM_BANK-1:0] bank_reserved_act_ok_i,
    input  logic                            reserved_act_ready_i,
    input  logic             [   DEPTH-1:0] reserve_owner_i,
    input  logic             [NUM_BANK-1:0] bank_protected_i,
    input  logic             [NUM_BANK-1:0] bank_pre_ok_i,
    input  logic             [NUM_BANK-1:0] bank_pre_ok_urgent_i,
    input  logic             [NUM_BANK-1:0] bank_pre_ok_urgent_read_i,
    input  logic             [NUM_BANK-1:0] bank_hit_live_i,
    // Only the fields that name the last picks are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  qdc_col_pick_t                   sched_col_pick_i,
    input  qdc_issue_t                      tc_issue_col_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic             [   DEPTH-1:0] col_oldest_s1a_o,
    output logic             [   DEPTH-1:0] col_second_s1a_o,
    output logic             [NUM_PART-1:0] col_has_s1a_o,
    output logic             [NUM_PART-1:0] col_has_two_s1a_o,
    output logic             [   DEPTH-1:0] act_oldest_s1a_o,
    output logic             [   DEPTH-1:0] pre_oldest_s1a_o,
    output logic             [NUM_BANK-1:0] bank_hit_live_s1a_o,
    output logic             [NUM_BANK-1:0] bank_urgent_s1a_o,
    output logic             [NUM_BANK-1:0] bank_miss_s1a_o,
    output logic             [NUM_BANK-1:0] bank_hit_any_s1a_o,
    output logic             [NUM_BANK-1:0] bank_hit_multi_s1a_o,
    output logic             [NUM_BANK-1:0] bank_miss_any_s1a_o,  // either direction, servable
    output logic                            row_has_s1a_o,
    output logic                            free_work_s1a_o,
    output logic                            protected_work_s1a_o,
    output logic                            host_pending_s1a_o,
    output logic                            fill_pending_s1a_o,
    output logic                            urgent_pending_s1a_o
);

  localparam int unsigned RANK_LSB = BANK_W - RANK_W;

  // PICK MASK
  logic             prev_pick_here;
  logic             prev_issue_here;
  logic [DEPTH-1:0] entry_mask;

  assign prev_pick_here = sched_col_pick_i.valid && (sched_col_pick_i.write == WRITE_QUEUE);
  assign prev_issue_here = tc_issue_col_i.valid
      && (tc_issue_col_i.cmd == CMD_RD || tc_issue_col_i.cmd == CMD_WR)
      && (tc_issue_col_i.write == WRITE_QUEUE);

  always_comb begin
    for (int j = 0; j < DEPTH; j++) begin
      entry_mask[j] = (prev_pick_here && sched_col_pick_i.idx[IDX_W-1:0] == IDX_W'(j))
          || (prev_issue_here && tc_issue_col_i.idx[IDX_W-1:0] == IDX_W'(j));
    end
  end

  // LAG HOLD
  // A held partition's ACT or PRE is offered only after a cycle in which no candidate of the same
  // kind from an unheld partition was found, so the hold reorders row commands without idling a
  // row lane. A stopped partition is offered none.
  logic                act_lane_idle_q;
  logic                pre_lane_idle_q;
  logic [NUM_PART-1:0] act_part_held;
  logic [NUM_PART-1:0] pre_part_held;

  assign act_part_held = part_lag_held_i & (part_lag_stopped_i | {NUM_PART{!act_lane_idle_q}});
  assign pre_part_held = part_lag_held_i & (part_lag_stopped_i | {NUM_PART{!pre_lane_idle_q}});

  // ENTRY ELIGIBILITY
  logic [DEPTH-1:0] scrub_owned;
  logic [DEPTH-1:0] entry_valid;
  logic [DEPTH-1:0] is_fill;
  logic [DEPTH-1:0] direction_ok;
  logic [DEPTH-1:0] capped;
  logic [DEPTH-1:0] held;
  logic [DEPTH-1:0] servable;
  logic [DEPTH-1:0] lag_exempt;
  logic [DEPTH-1:0] lag_held;
  logic [DEPTH-1:0] act_lag_held;
  logic [DEPTH-1:0] pre_lag_held;
  logic [DEPTH-1:0] act_free;
  logic [DEPTH-1:0] pre_free;
  logic [DEPTH-1:0] pre_unheld;
  logic [DEPTH-1:0] urgent;
  logic [DEPTH-1:0] row_early;
  logic [DEPTH-1:0] col_cand;
  logic [DEPTH-1:0] act_cand;
  logic [DEPTH-1:0] act_plain;
  logic [DEPTH-1:0] act_reserved;
  logic [DEPTH-1:0] pre_cand;
  logic [DEPTH-1:0] work_free;
  logic [DEPTH-1:0] work_protected;
  logic [DEPTH-1:0] hit_valid;
  logic [DEPTH-1:0] hit_live;
  logic [DEPTH-1:0] miss_live;
  logic [RANK_W-1:0] rank[DEPTH];
  logic [NUM_BANK-1:0] bank_onehot[DEPTH];
  logic [NUM_PART-1:0] part_onehot[DEPTH];

  for (genvar j = 0; j < DEPTH; j++) begin : gen_entry
    logic [BANK_W-1:0] bank;
    logic              wants;
    logic              wants_row;

    assign bank = entry_i[j].bank;
    assign rank[j] = bank[RANK_LSB+:RANK_W];
    assign bank_onehot[j] = NUM_BANK'(1) << bank;
    assign part_onehot[j] = NUM_PART'(1) << entry_i[j].part;
    // The scrub read, write entry 63 and its fill have their own picks in the scheduler. They
    // are left out here except from the row-hit summaries, and the write-back counts as a
    // pending write so that a write batch can carry it.
    assign scrub_owned[j] = WRITE_QUEUE ? (j == WQ_SCRUB_IDX)
        : ((entry_i[j].tag.kind == RTAG_SCRUB)
           || ((entry_i[j].tag.kind == RTAG_FILL)
               && (entry_i[j].tag.idx == RQ_IDX_W'(WQ_SCRUB_IDX))));
    assign entry_valid[j] = entry_i[j].valid && !scrub_owned[j];
    assign is_fill[j] = !WRITE_QUEUE && (entry_i[j].tag.kind == RTAG_FILL);
    assign direction_ok[j] = WRITE_QUEUE ? write_mode_i : (!write_mode_i || is_fill[j]);
    // Neither the cap nor the ACT limit holds a locked entry: a WR already picked, the owner of a
    // row-miss grant, or a fill that a read of another partition waits on.
    assign capped[j] = |(part_capped_i & part_onehot[j]) && !locked_i[j];
    assign urgent[j] = |(part_urgent_i & part_onehot[j]);
    assign held[j] = |((part_capped_i | part_act_limited_i) & part_onehot[j]) && !locked_i[j];
    // A capped partition's entry, or an ACT-limited partition's row miss, which can take neither
    // its PRE nor its ACT, cannot be served until its window ends. Such entries are no waiting
    // work in the miss and drain summaries, so they neither end hit streaks nor keep the
    // direction.
    assign servable[j] = entry_valid[j] && !capped[j] && (entry_i[j].hit || !held[j]);
    assign wants = pick_enable_i && entry_valid[j] && direction_ok[j];
    // An urgent read opens its row during a write batch, so its RD can follow the batch's last
    // WR. In write mode its PRE gives way to the batch's queued hits like any other PRE.
    assign row_early[j] = !WRITE_QUEUE && write_mode_i && urgent[j] && !is_fill[j];
    assign wants_row = pick_enable_i && entry_valid[j] && (direction_ok[j] || row_early[j]);
    // Fills and the scrub write-back are never held, as other requests may wait on them.
    assign lag_exempt[j] = is_fill[j] || (WRITE_QUEUE && (j == WQ_SCRUB_IDX));
    assign lag_held[j] = |(part_lag_held_i & part_onehot[j]) && !lag_exempt[j];
    assign act_lag_held[j] = |(act_part_held & part_onehot[j]) && !lag_exempt[j];
    assign pre_lag_held[j] = |(pre_part_held & part_onehot[j]) && !lag_exempt[j];

    assign col_cand[j] = wants && !capped[j] && entry_i[j].hit && bank_col_ok_i[bank]
        && !entry_mask[j];
    // An ACT-limited partition's PRE would only close a row it cannot reopen. A lag-held PRE
    // still goes where live hits wait, because only a capped hit streak lets a PRE pass them, and
    // those hits need the bank closed.
    assign act_free[j] = wants_row && !held[j] && !entry_i[j].hit && bank_act_ok_i[bank];
    assign pre_free[j] = wants_row && !held[j] && !entry_i[j].hit
        && ((urgent[j] && !is_fill[j] && !WRITE_QUEUE) ? bank_pre_ok_urgent_read_i[bank]
            : (urgent[j] ? bank_pre_ok_urgent_i[bank] : bank_pre_ok_i[bank]));
    assign act_plain[j] = act_free[j] && !act_lag_held[j];
    assign pre_cand[j] = pre_free[j] && !(pre_lag_held[j] && !bank_hit_live_i[bank]);
    assign pre_unheld[j] = pre_free[j] && !(lag_held[j] && !bank_hit_live_i[bank]);
    // The ACT of a granted row miss goes in either direction and is not lag-held. In a priority
    // cycle of the bank unit the plain candidates are put aside.
    assign act_reserved[j] = pick_enable_i && entry_valid[j] && !held[j] && !entry_i[j].hit
        && reserve_owner_i[j] && bank_reserved_act_ok_i[bank];
    assign act_cand[j] = act_reserved[j] || (act_plain[j] && !reserved_act_ready_i);

    assign hit_valid[j] = entry_i[j].valid && entry_i[j].hit;
    assign hit_live[j] = hit_valid[j] && direction_ok[j] && !capped[j];
    assign miss_live[j] = servable[j] && !entry_i[j].hit && direction_ok[j];

    assign work_free[j] = entry_valid[j] && direction_ok[j] && !capped[j]
        && (entry_i[j].hit || (!held[j] && !bank_protected_i[bank]));
    assign work_protected[j] = entry_valid[j] && direction_ok[j] && !held[j] && !entry_i[j].hit
        && bank_protected_i[bank];
  end

  // OLDEST PER PARTITION
  // Row i of the age matrix holds the entries that candidate i is older than, so
  // the candidates' rows are combined as whole vectors rather than read by column.
  // The second oldest column candidate lets S1b step past the pick that S1a could
  // not yet see.
  logic [DEPTH-1:0] col_rows[DEPTH];
  logic [DEPTH-1:0] pre_rows[DEPTH];
  logic [DEPTH-1:0] act_rows[NUM_RANK][DEPTH];
  logic [DEPTH-1:0] in_rank[NUM_RANK];

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      col_rows[i] = col_cand[i] ? older_same_part_i[i] : '0;
      pre_rows[i] = pre_cand[i] ? older_same_part_i[i] : '0;
      for (int r = 0; r < NUM_RANK; r++) begin
        act_rows[r][i] = (act_cand[i] && rank[i] == RANK_W'(r)) ? older_same_part_i[i] : '0;
        in_rank[r][i]  = rank[i] == RANK_W'(r);
      end
    end
  end

  logic [DEPTH-1:0] col_blocked;
  logic [DEPTH-1:0] col_blocked_twice;
  logic [DEPTH-1:0] pre_blocked;
  logic [DEPTH-1:0] act_blocked;
  logic [DEPTH-1:0] act_blocked_rank  [NUM_RANK];

  // Only the single-blocker sets are needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DEPTH-1:0] pre_blocked_twice;
  logic [DEPTH-1:0] act_blocked_twice [NUM_RANK];
  /* verilator lint_on UNUSEDSIGNAL */

  qdc_any_two #(
      .WIDTH(DEPTH),
      .COUNT(DEPTH)
  ) u_col_older (
      .rows_i(col_rows),
      .any_o (col_blocked),
      .two_o (col_blocked_twice)
  );

  qdc_any_two #(
      .WIDTH(DEPTH),
      .COUNT(DEPTH)
  ) u_pre_older (
      .rows_i(pre_rows),
      .any_o (pre_blocked),
      .two_o (pre_blocked_twice)
  );

  for (genvar r = 0; r < NUM_RANK; r++) begin : gen_act_rank
    qdc_any_two #(
        .WIDTH(DEPTH),
        .COUNT(DEPTH)
    ) u_act_older (
        .rows_i(act_rows[r]),
        .any_o (act_blocked_rank[r]),
        .two_o (act_blocked_twice[r])
    );
  end

  always_comb begin
    act_blocked = '0;
    for (int r = 0; r < NUM_RANK; r++) begin
      act_blocked |= act_blocked_rank[r] & in_rank[r];
    end
  end

  logic [DEPTH-1:0] col_oldest;
  logic [DEPTH-1:0] col_second;
  logic [DEPTH-1:0] act_oldest;
  logic [DEPTH-1:0] pre_oldest;

  assign col_oldest = col_cand & ~col_blocked;
  assign col_second = col_cand & col_blocked & ~col_blocked_twice;
  assign act_oldest = act_cand & ~act_blocked;
  assign pre_oldest = pre_cand & ~pre_blocked;

  // PARTITION SUMMARY
  logic [NUM_PART-1:0] part_rows[DEPTH];
  logic [NUM_PART-1:0] col_has;
  logic [NUM_PART-1:0] col_has_two;

  always_comb begin
    for (int j = 0; j < DEPTH; j++) begin
      part_rows[j] = col_cand[j] ? part_onehot[j] : '0;
    end
  end

  qdc_any_two #(
      .WIDTH(NUM_PART),
      .COUNT(DEPTH)
  ) u_part_count (
      .rows_i(part_rows),
      .any_o (col_has),
      .two_o (col_has_two)
  );

  // BANK SUMMARY
  logic [NUM_BANK-1:0] hit_valid_rows      [DEPTH];
  logic [NUM_BANK-1:0] hit_live_rows       [DEPTH];
  logic [NUM_BANK-1:0] hit_urgent_rows     [DEPTH];
  logic [NUM_BANK-1:0] miss_rows           [DEPTH];
  logic [NUM_BANK-1:0] miss_any_rows       [DEPTH];
  logic [NUM_BANK-1:0] bank_hit_live;
  logic [NUM_BANK-1:0] bank_urgent;
  logic [NUM_BANK-1:0] bank_miss;
  logic [NUM_BANK-1:0] bank_hit_any;
  logic [NUM_BANK-1:0] bank_hit_multi;
  logic [NUM_BANK-1:0] bank_miss_any;

  // Only the single-entry sets are needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_BANK-1:0] bank_hit_live_multi;
  logic [NUM_BANK-1:0] bank_miss_multi;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int j = 0; j < DEPTH; j++) begin
      hit_valid_rows[j]  = (hit_valid[j] && !entry_mask[j]) ? bank_onehot[j] : '0;
      hit_live_rows[j]   = hit_live[j] ? bank_onehot[j] : '0;
      hit_urgent_rows[j] = (hit_live[j] && urgent[j]) ? bank_onehot[j] : '0;
      miss_rows[j]       = miss_live[j] ? bank_onehot[j] : '0;
      miss_any_rows[j]   = (servable[j] && !entry_i[j].hit) ? bank_onehot[j] : '0;
    end
  end

  // Hits of urgent partitions alone hold an urgent partition's PRE.
  always_comb begin
    bank_urgent = '0;
    for (int j = 0; j < DEPTH; j++) begin
      bank_urgent |= hit_urgent_rows[j];
    end
  end

  // Misses of either direction, for the idle timer
  always_comb begin
    bank_miss_any = '0;
    for (int j = 0; j < DEPTH; j++) begin
      bank_miss_any |= miss_any_rows[j];
    end
  end

  qdc_any_two #(
      .WIDTH(NUM_BANK),
      .COUNT(DEPTH)
  ) u_bank_hit (
      .rows_i(hit_valid_rows),
      .any_o (bank_hit_any),
      .two_o (bank_hit_multi)
  );

  qdc_any_two #(
      .WIDTH(NUM_BANK),
      .COUNT(DEPTH)
  ) u_bank_hit_live (
      .rows_i(hit_live_rows),
      .any_o (bank_hit_live),
      .two_o (bank_hit_live_multi)
  );

  qdc_any_two #(
      .WIDTH(NUM_BANK),
      .COUNT(DEPTH)
  ) u_bank_miss (
      .rows_i(miss_rows),
      .any_o (bank_miss),
      .two_o (bank_miss_multi)
  );

  // DRAIN SUMMARY
  logic host_pending;
  logic fill_pending;
  logic urgent_pending;

  always_comb begin
    host_pending   = 1'b0;
    fill_pending   = 1'b0;
    urgent_pending = 1'b0;
    for (int j = 0; j < DEPTH; j++) begin
      host_pending |= (servable[j] && !is_fill[j])
          || (WRITE_QUEUE && scrub_owned[j] && entry_i[j].valid);
      fill_pending |= servable[j] && is_fill[j];
      urgent_pending |= !WRITE_QUEUE && servable[j] && !is_fill[j]
          && part_urgent_i[entry_i[j].part];
    end
  end

  // ROW SUMMARY
  // Whether any partition could take a row command, for the scrub read's row pick.
  logic row_has;

  assign row_has = |((act_cand | pre_cand) & ~held);

  // IDLE ROW LANES
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_lane_idle_q <= 1'b0;
      pre_lane_idle_q <= 1'b0;
    end else begin
      act_lane_idle_q <= !(|((act_free & ~lag_held) | act_reserved));
      pre_lane_idle_q <= !(|pre_unheld);
    end
  end

  // S1A FLOPS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_oldest_s1a_o <= '0;
      col_second_s1a_o <= '0;
      col_has_s1a_o <= '0;
      col_has_two_s1a_o <= '0;
      act_oldest_s1a_o <= '0;
      pre_oldest_s1a_o <= '0;
      bank_hit_live_s1a_o <= '0;
      bank_urgent_s1a_o <= '0;
      bank_miss_s1a_o <= '0;
      bank_hit_any_s1a_o <= '0;
      bank_hit_multi_s1a_o <= '0;
      bank_miss_any_s1a_o <= '0;
      row_has_s1a_o <= 1'b0;
      free_work_s1a_o <= 1'b0;
      protected_work_s1a_o <= 1'b0;
      host_pending_s1a_o <= 1'b0;
      fill_pending_s1a_o <= 1'b0;
      urgent_pending_s1a_o <= 1'b0;
    end else begin
      col_oldest_s1a_o <= col_oldest;
      col_second_s1a_o <= col_second;
      col_has_s1a_o <= col_has;
      col_has_two_s1a_o <= col_has_two;
      act_oldest_s1a_o <= act_oldest;
      pre_oldest_s1a_o <= pre_oldest;
      bank_hit_live_s1a_o <= bank_hit_live;
      bank_urgent_s1a_o <= bank_urgent;
      bank_miss_s1a_o <= bank_miss;
      bank_hit_any_s1a_o <= bank_hit_any;
      bank_hit_multi_s1a_o <= bank_hit_multi;
      bank_miss_any_s1a_o <= bank_miss_any;
      row_has_s1a_o <= row_has;
      free_work_s1a_o <= |work_free;
      protected_work_s1a_o <= |work_protected;
      host_pending_s1a_o <= host_pending;
      fill_pending_s1a_o <= fill_pending;
      urgent_pending_s1a_o <= urgent_pending;
    end
  end

endmodule
