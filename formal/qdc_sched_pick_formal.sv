module qdc_sched_pick_formal
  import qdc_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                pick_enable_i,
    input logic                                write_mode_i,
    input qdc_sched_entry_t [   DEPTH-1:0]     entry_i,
    input logic             [   DEPTH-1:0]     older_i           [DEPTH],  // [i][j]: i is older
    input logic             [NUM_PART-1:0]     part_capped_i,
    input logic             [NUM_PART-1:0]     part_act_limited_i,
    input logic             [NUM_PART-1:0]     part_urgent_i,
    input logic             [NUM_PART-1:0]     part_lag_held_i,
    input logic             [NUM_BANK-1:0]     bank_col_ok_i,
    input logic             [NUM_BANK-1:0]     bank_act_ok_i,
    input logic             [NUM_BANK-1:0]     bank_reserved_act_ok_i,
    input logic                                reserved_act_ready_i,
    input logic             [   DEPTH-1:0]     reserve_owner_i,
    input logic             [NUM_BANK-1:0]     bank_protected_i,
    input logic             [NUM_BANK-1:0]     bank_pre_ok_i,
    input logic             [NUM_BANK-1:0]     bank_pre_ok_urgent_i,
    input logic             [NUM_BANK-1:0]     bank_hit_live_i,
    input logic             [NUM_PART-1:0][PART_W-1:0] part_order_i,
    input logic                                issue_kept_i  // the S2 pick reaches tc_issue
);

  localparam int unsigned IDX_W = $clog2(DEPTH);

  qdc_sched_entry_t entry[DEPTH];

  always_comb begin
    for (int j = 0; j < DEPTH; j++) begin
      entry[j] = entry_i[j];
    end
  end

  // SCHEDULER COLUMN PATH
  // The read queue's column path of qdc_scheduler, with an empty write queue and no scrub pick:
  // partition positions, the registered "goes before" matrix, S1a, S1b and the S2 flop.
  logic [NUM_PART-1:0][  PART_W-1:0] part_position;
  logic [NUM_PART-1:0][NUM_PART-1:0] part_ahead;
  logic [NUM_PART-1:0][NUM_PART-1:0] part_ahead_s1a_q;
  qdc_col_pick_t                     sched_col_pick_q;
  qdc_issue_t                        tc_issue_col;
  qdc_col_pick_t                     col_pick;

  always_comb begin
    part_position = '0;
    for (int k = 0; k < NUM_PART; k++) begin
      part_position[part_order_i[k]] |= PART_W'(k);
    end
    for (int q = 0; q < NUM_PART; q++) begin
      for (int p = 0; p < NUM_PART; p++) begin
        part_ahead[q][p] = (part_position[q] < part_position[p])
            || ((part_position[q] == part_position[p]) && (q < p));
      end
    end
  end

  logic [DEPTH-1:0]    col_oldest_s1a;
  logic [DEPTH-1:0]    col_second_s1a;
  logic [NUM_PART-1:0] col_has_s1a;
  logic [NUM_PART-1:0] col_has_two_s1a;
  logic [DEPTH-1:0]    act_oldest_s1a;
  logic [DEPTH-1:0]    pre_oldest_s1a;
  logic [NUM_BANK-1:0] bank_hit_live_s1a;
  logic [NUM_BANK-1:0] bank_urgent_s1a;
  logic [NUM_BANK-1:0] bank_miss_s1a;
  logic [NUM_BANK-1:0] bank_hit_any_s1a;
  logic [NUM_BANK-1:0] bank_hit_multi_s1a;
  logic                row_has_s1a;
  logic                host_pending_s1a;
  logic                free_work_s1a;
  logic                protected_work_s1a;
  logic                fill_pending_s1a;
  logic                urgent_pending_s1a;

  qdc_sched_select #(
      .DEPTH      (DEPTH),
      .WRITE_QUEUE(1'b0)
  ) u_select (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .pick_enable_i       (pick_enable_i),
      .write_mode_i        (write_mode_i),
      .entry_i             (entry),
      .older_same_part_i   (older_i),
      .locked_i            ('0),
      .part_capped_i       (part_capped_i),
      .part_act_limited_i  (part_act_limited_i),
      .part_urgent_i       (part_urgent_i),
      .part_lag_held_i     (part_lag_held_i),
      .part_lag_stopped_i  (part_lag_held_i),
      .bank_col_ok_i       (bank_col_ok_i),
      .bank_act_ok_i       (bank_act_ok_i),
      .bank_reserved_act_ok_i(bank_reserved_act_ok_i),
      .reserved_act_ready_i(reserved_act_ready_i),
      .reserve_owner_i     (reserve_owner_i),
      .bank_protected_i    (bank_protected_i),
      .bank_pre_ok_i       (bank_pre_ok_i),
      .bank_pre_ok_urgent_i(bank_pre_ok_urgent_i),
      .bank_hit_live_i     (bank_hit_live_i),
      .sched_col_pick_i    (sched_col_pick_q),
      .tc_issue_col_i      (tc_issue_col),
      .col_oldest_s1a_o    (col_oldest_s1a),
      .col_second_s1a_o    (col_second_s1a),
      .col_has_s1a_o       (col_has_s1a),
      .col_has_two_s1a_o   (col_has_two_s1a),
      .act_oldest_s1a_o    (act_oldest_s1a),
      .pre_oldest_s1a_o    (pre_oldest_s1a),
      .bank_hit_live_s1a_o (bank_hit_live_s1a),
      .bank_urgent_s1a_o   (bank_urgent_s1a),
      .bank_miss_s1a_o     (bank_miss_s1a),
      .bank_hit_any_s1a_o  (bank_hit_any_s1a),
      .bank_hit_multi_s1a_o(bank_hit_multi_s1a),
      .row_has_s1a_o       (row_has_s1a),
      .free_work_s1a_o     (free_work_s1a),
      .protected_work_s1a_o(protected_work_s1a),
      .host_pending_s1a_o  (host_pending_s1a),
      .fill_pending_s1a_o  (fill_pending_s1a),
      .urgent_pending_s1a_o(urgent_pending_s1a)
  );

  logic                                     col_substitute;
  logic          [NUM_PART-1:0]             col_has;
  logic          [NUM_PART-1:0]             col_has_substitute;
  logic          [NUM_RANK-1:0][NUM_PART-1:0] act_has;
  logic          [NUM_PART-1:0]             pre_has;
  logic          [NUM_PART-1:0]             col_first_plain;
  logic          [NUM_PART-1:0]             col_first_substitute;
  logic          [NUM_PART-1:0]             col_select;
  qdc_row_pick_t                            row_pick_none [2];
  qdc_row_pick_t                            act_pick      [NUM_RANK];
  qdc_row_pick_t                            pre_pick;
  qdc_col_pick_t                            rq_col_pick;

  assign row_pick_none = '{default: '0};

  qdc_sched_pick #(
      .DEPTH      (DEPTH),
      .WRITE_QUEUE(1'b0)
  ) u_pick (
      .entry_i             (entry),
      .col_oldest_s1a_i    (col_oldest_s1a),
      .col_second_s1a_i    (col_second_s1a),
      .col_has_s1a_i       (col_has_s1a),
      .col_has_two_s1a_i   (col_has_two_s1a),
      .act_oldest_s1a_i    (act_oldest_s1a),
      .pre_oldest_s1a_i    (pre_oldest_s1a),
      .sched_col_pick_i    (sched_col_pick_q),
      .sched_row_pick_i    (row_pick_none),
      .col_substitute_o    (col_substitute),
      .col_has_o           (col_has),
      .col_has_substitute_o(col_has_substitute),
      .act_has_o           (act_has),
      .pre_has_o           (pre_has),
      .col_select_i        (col_select),
      .act_select_i        ('0),
      .pre_select_i        ('0),
      .col_pick_o          (rq_col_pick),
      .act_pick_o          (act_pick),
      .pre_pick_o          (pre_pick)
  );

  qdc_sched_first u_col_first (
      .has_i  (col_has),
      .ahead_i(part_ahead_s1a_q),
      .first_o(col_first_plain)
  );

  qdc_sched_first u_col_first_substitute (
      .has_i  (col_has_substitute),
      .ahead_i(part_ahead_s1a_q),
      .first_o(col_first_substitute)
  );

  assign col_select = col_substitute ? col_first_substitute : col_first_plain;

  always_comb begin
    col_pick = rq_col_pick;
    col_pick.valid = rq_col_pick.valid && pick_enable_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_ahead_s1a_q <= '0;
      sched_col_pick_q <= '0;
      tc_issue_col     <= '0;
    end else begin
      part_ahead_s1a_q       <= part_ahead;
      sched_col_pick_q.valid <= col_pick.valid;
      if (col_pick.valid) begin
        sched_col_pick_q <= col_pick;
      end
      tc_issue_col.valid <= sched_col_pick_q.valid && issue_kept_i;
      tc_issue_col.cmd   <= CMD_RD;
      tc_issue_col.write <= 1'b0;
      tc_issue_col.idx   <= sched_col_pick_q.idx;
    end
  end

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

  // READ QUEUE RULES
  // The age matrix orders every two valid entries of one partition, one way round and
  // transitively. An entry keeps its partition while it is valid and in the cycle after,
  // since a new read is installed only into an entry that has been free for a cycle.
  qdc_sched_entry_t [DEPTH-1:0] entry_q;

  always_ff @(posedge clk_i) begin
    entry_q <= entry_i;
  end

  always_comb begin
    if (checking) begin
      for (int i = 0; i < DEPTH; i++) begin
        assume (!older_i[i][i]);
        if (entry_q[i].valid) begin
          assume (entry_i[i].part == entry_q[i].part);
        end
        for (int j = 0; j < DEPTH; j++) begin
          if (i != j && entry_i[i].valid && entry_i[j].valid) begin
            if (entry_i[i].part != entry_i[j].part) begin
              assume (!older_i[i][j]);
            end else begin
              assume (older_i[i][j] != older_i[j][i]);
            end
          end
          for (int k = 0; k < DEPTH; k++) begin
            if (entry_i[i].valid && entry_i[j].valid && entry_i[k].valid && older_i[i][j]
                && older_i[j][k]) begin
              assume (older_i[i][k]);
            end
          end
        end
      end
    end
  end

  // OLDEST OF THE FIRST PARTITION
  // An entry that S1a finds a column candidate, the oldest of its partition, in the partition
  // first in the order among those with a candidate, is picked by S1b in that cycle or the next.
  logic [DEPTH-1:0]    leader;
  logic [DEPTH-1:0]    leader_q;
  logic [DEPTH-1:0]    picked;
  logic [DEPTH-1:0]    picked_q;
  logic [NUM_PART-1:0] has_now;

  always_comb begin
    has_now = '0;
    for (int j = 0; j < DEPTH; j++) begin
      if (u_select.col_cand[j]) begin
        has_now[entry_i[j].part] = 1'b1;
      end
    end
    for (int j = 0; j < DEPTH; j++) begin
      leader[j] = u_select.col_cand[j];
      for (int i = 0; i < DEPTH; i++) begin
        if (i != j && u_select.col_cand[i] && older_i[i][j]) begin
          leader[j] = 1'b0;
        end
      end
      for (int q = 0; q < NUM_PART; q++) begin
        if (has_now[q] && part_ahead[q][entry_i[j].part] && PART_W'(q) != entry_i[j].part) begin
          leader[j] = 1'b0;
        end
      end
      picked[j] = col_pick.valid && col_pick.idx == RQ_IDX_W'(j);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leader_q <= '0;
      picked_q <= '0;
    end else begin
      leader_q <= leader;
      picked_q <= picked;
    end
  end

  always_ff @(posedge clk_i) begin
    if (checking) begin
      pick_oldest_first : assert ((leader_q & ~picked_q & ~picked & {DEPTH{pick_enable_i}}) == '0);
    end
  end

endmodule
