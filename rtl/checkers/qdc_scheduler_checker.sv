// Assertions on the scheduler picks.
module qdc_scheduler_checker
  import qdc_pkg::*;
#(
    localparam int unsigned OWNER_W = 2 + RQ_IDX_W + PART_W
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            pick_enable_i,
    input logic                            write_mode_i,
    // Only the capped, ACT-limited and urgent bits of the order are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input qdc_part_order_t                 part_order_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input qdc_sched_entry_t                rq_sched_entry_i    [RQ_DEPTH],
    input qdc_sched_entry_t                wq_sched_entry_i    [WQ_DEPTH],
    input qdc_issue_t                      tc_issue_i          [NUM_LANE],
    input logic             [NUM_BANK-1:0] ref_sched_block_i,
    input logic                            rq_col_valid_i,
    input logic                            wq_col_valid_i,
    input logic             [RQ_DEPTH-1:0] rq_col_win_i,
    input logic             [WQ_DEPTH-1:0] wq_col_win_i,
    input qdc_col_pick_t                   sched_col_pick_i,
    input qdc_row_pick_t                   sched_row_pick_i    [       2],
    input logic                            scrub_col_go_i,
    input logic                            scrub_row_go_i,
    input logic                            act_best_valid_i,
    input logic                            rq_pre_valid_i,
    input logic                            wq_pre_valid_i,
    input logic             [ OWNER_W-1:0] reserve_i           [NUM_BANK],
    input logic             [ OWNER_W-1:0] protect_i           [NUM_BANK],
    input logic                            protect_yield_i,
    input logic             [NUM_BANK-1:0] cap_reached_i,
    input logic                            force_write_i,
    input logic                            reserved_act_ready_i,
    input logic             [RQ_DEPTH-1:0] rq_act_plain_i,
    input logic             [WQ_DEPTH-1:0] wq_act_plain_i,
    input logic             [RQ_DEPTH-1:0] rq_unheld_i,
    input logic             [WQ_DEPTH-1:0] wq_unheld_i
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

  // The reset both clears the history flops and disables the properties.
  /* verilator lint_off SYNCASYNCNET */

  localparam int unsigned ROW_PICKS = 2;
  localparam int unsigned HISTORY = 4;  // picks 1 to 3 cycles back
  localparam int unsigned RANK_LSB = BANK_W - RANK_W;

  qdc_col_pick_t col;
  qdc_row_pick_t row [ROW_PICKS];

  assign col = sched_col_pick_i;
  assign row = sched_row_pick_i;

  // EXPORTED STATE TWO CYCLES BACK
  logic [RQ_DEPTH-1:0] rq_hit;
  logic [RQ_DEPTH-1:0] rq_miss;
  logic [WQ_DEPTH-1:0] wq_hit;
  logic [WQ_DEPTH-1:0] wq_miss;
  logic [RQ_DEPTH-1:0] rq_hit_q [2];
  logic [RQ_DEPTH-1:0] rq_miss_q[2];
  logic [WQ_DEPTH-1:0] wq_hit_q [2];
  logic [WQ_DEPTH-1:0] wq_miss_q[2];

  always_comb begin
    for (int j = 0; j < RQ_DEPTH; j++) begin
      rq_hit[j]  = rq_sched_entry_i[j].valid && rq_sched_entry_i[j].hit;
      rq_miss[j] = rq_sched_entry_i[j].valid && !rq_sched_entry_i[j].hit;
    end
    for (int j = 0; j < WQ_DEPTH; j++) begin
      wq_hit[j]  = wq_sched_entry_i[j].valid && wq_sched_entry_i[j].hit;
      wq_miss[j] = wq_sched_entry_i[j].valid && !wq_sched_entry_i[j].hit;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rq_hit_q  <= '{default: '0};
      rq_miss_q <= '{default: '0};
      wq_hit_q  <= '{default: '0};
      wq_miss_q <= '{default: '0};
    end else begin
      rq_hit_q  <= '{rq_hit, rq_hit_q[0]};
      rq_miss_q <= '{rq_miss, rq_miss_q[0]};
      wq_hit_q  <= '{wq_hit, wq_hit_q[0]};
      wq_miss_q <= '{wq_miss, wq_miss_q[0]};
    end
  end

  // PICK HISTORY
  // Entry [k] holds the picks of k cycles back. A pick is in S2 while it is at the output, so
  // the issue lanes show the pick of one cycle back.
  qdc_col_pick_t col_hist        [  HISTORY];
  qdc_row_pick_t row_hist        [  HISTORY] [ROW_PICKS];
  logic          col_prev_issued;
  logic          row_prev_issued [ROW_PICKS];

  always_comb begin
    col_hist[0] = col;
    row_hist[0] = row;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 1; k < HISTORY; k++) begin
        col_hist[k] <= '0;
        row_hist[k] <= '{default: '0};
      end
    end else begin
      for (int k = 1; k < HISTORY; k++) begin
        col_hist[k] <= col_hist[k-1];
        row_hist[k] <= row_hist[k-1];
      end
    end
  end

  always_comb begin
    col_prev_issued = col_hist[1].valid && tc_issue_i[LANE_COL].valid
        && (tc_issue_i[LANE_COL].cmd == CMD_RD || tc_issue_i[LANE_COL].cmd == CMD_WR)
        && (tc_issue_i[LANE_COL].write == col_hist[1].write)
        && (tc_issue_i[LANE_COL].idx == col_hist[1].idx);
    for (int lane = 0; lane < ROW_PICKS; lane++) begin
      row_prev_issued[lane] = row_hist[1][lane].valid && tc_issue_i[LANE_ROW0+lane].valid
          && (tc_issue_i[LANE_ROW0+lane].cmd == CMD_ACT
              || tc_issue_i[LANE_ROW0+lane].cmd == CMD_PRE)
          && ({tc_issue_i[LANE_ROW0+lane].rank, tc_issue_i[LANE_ROW0+lane].bg,
               tc_issue_i[LANE_ROW0+lane].ba} == row_hist[1][lane].bank);
    end
  end

  function automatic logic same_entry(input logic a_valid, input logic a_write,
                                      input logic [RQ_IDX_W-1:0] a_idx, input logic b_valid,
                                      input logic b_write, input logic [RQ_IDX_W-1:0] b_idx);
    return a_valid && b_valid && (a_write == b_write) && (a_idx == b_idx);
  endfunction

  // GATES TWO CYCLES BACK
  logic [NUM_PART-1:0] capped_q[2];
  logic [NUM_PART-1:0] act_limited_q[2];
  logic [NUM_BANK-1:0] block_q[2];
  logic [ROW_PICKS-1:0] row_prev_issued_vec;
  logic [ROW_PICKS-1:0] row_prev_issued_q[2];
  logic col_prev_issued_q[2];

  always_comb begin
    for (int lane = 0; lane < ROW_PICKS; lane++) begin
      row_prev_issued_vec[lane] = row_prev_issued[lane];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capped_q <= '{default: '0};
      act_limited_q <= '{default: '0};
      block_q <= '{default: '0};
      row_prev_issued_q <= '{default: '0};
      col_prev_issued_q <= '{default: '0};
    end else begin
      capped_q <= '{part_order_i.capped, capped_q[0]};
      act_limited_q <= '{part_order_i.act_limited, act_limited_q[0]};
      block_q <= '{ref_sched_block_i, block_q[0]};
      row_prev_issued_q <= '{row_prev_issued_vec, row_prev_issued_q[0]};
      col_prev_issued_q <= '{col_prev_issued, col_prev_issued_q[0]};
    end
  end

  // LOCKED WRITE ENTRIES
  // An entry whose WR was picked stays locked while it is valid, and may be picked again while its
  // partition is capped or ACT-limited.
  logic [WQ_DEPTH-1:0] locked;
  logic [WQ_DEPTH-1:0] locked_q[2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked   <= '0;
      locked_q <= '{default: '0};
    end else begin
      for (int j = 0; j < WQ_DEPTH; j++) begin
        locked[j] <= (locked[j] || (col.valid && col.write && (col.idx == RQ_IDX_W'(j))))
            && wq_sched_entry_i[j].valid;
      end
      locked_q <= '{locked, locked_q[0]};
    end
  end

  // ENTRIES NOT HELD
  // Grant owners and fills that a read of another partition waits on pass the cap and the ACT
  // limit as well.
  logic [RQ_DEPTH-1:0] rq_unheld_q[2];
  logic [WQ_DEPTH-1:0] wq_unheld_q[2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rq_unheld_q <= '{default: '0};
      wq_unheld_q <= '{default: '0};
    end else begin
      rq_unheld_q <= '{rq_unheld_i, rq_unheld_q[0]};
      wq_unheld_q <= '{wq_unheld_i, wq_unheld_q[0]};
    end
  end

  function automatic logic unheld(input logic write, input logic [RQ_IDX_W-1:0] idx);
    return write ? (locked_q[1][idx[WQ_IDX_W-1:0]] || wq_unheld_q[1][idx[WQ_IDX_W-1:0]])
        : rq_unheld_q[1][idx];
  endfunction

  // ONE COLUMN PICK
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) !(rq_col_valid_i && wq_col_valid_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) $onehot0(rq_col_win_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) $onehot0(wq_col_win_i));

  // ROW PICK BANKS
  for (genvar lane = 0; lane < ROW_PICKS; lane++) begin : gen_row_vs_col
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
        col.valid && row[lane].valid |-> col.bank != row[lane].bank);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      row[0].valid && row[1].valid |-> row[0].bank != row[1].bank);

  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      row[0].valid && row[1].valid && !row[0].pre && !row[1].pre
      |-> row[0].bank[RANK_LSB+:RANK_W] != row[1].bank[RANK_LSB+:RANK_W]);

  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) !row[0].valid |-> !row[1].valid);

  // PICKED ENTRIES WERE CANDIDATES
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      col.valid |-> (col.write ? wq_hit_q[1][col.idx] : rq_hit_q[1][col.idx]));

  for (genvar lane = 0; lane < ROW_PICKS; lane++) begin : gen_row_entry
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
        row[lane].valid && (row[lane].charged || !row[lane].pre)
        |-> (row[lane].write ? wq_miss_q[1][row[lane].idx] : rq_miss_q[1][row[lane].idx]));

    // Uncharged row commands are idle precharges and those of the scrub read, of write entry
    // 63 and of fills, one of which may be entry 63's.
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
        row[lane].valid && !row[lane].charged && !row[lane].pre
        |-> (row[lane].write ? (row[lane].idx == RQ_IDX_W'(WQ_SCRUB_IDX))
                             : (row[lane].idx >= RQ_IDX_W'(RQ_HOST))));
  end

  // SCRUB PRIORITY
  a_scrub_col_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      scrub_col_go_i |-> !rq_col_valid_i && !wq_col_valid_i);

  a_scrub_row_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      scrub_row_go_i |-> !act_best_valid_i && !rq_pre_valid_i && !wq_pre_valid_i);

  a_scrub_col_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      col.valid && (col.tag.kind == RTAG_SCRUB) |-> !col.write
          && (col.idx == RQ_IDX_W'(RQ_DEPTH - 1)));

  // ENABLE AND INIT
  logic any_pick;

  assign any_pick = col.valid || row[0].valid || row[1].valid;

  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) any_pick |-> $past(
      pick_enable_i
  ) && $past(
      pick_enable_i, 2
  ));

  // DIRECTION
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) col.valid && col.write |-> $past(
      write_mode_i, 2
  ));

  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) col.valid && !col.write && $past(
      write_mode_i, 2
  ) |-> col.tag.kind == RTAG_FILL);

  // PARTITION AND REFRESH GATES
  // The scrub requester's picks are held by no partition.
  logic col_scrub_owned;

  assign col_scrub_owned = col.write ? (col.idx == RQ_IDX_W'(WQ_SCRUB_IDX))
      : ((col.tag.kind == RTAG_SCRUB)
         || ((col.tag.kind == RTAG_FILL) && (col.tag.idx == RQ_IDX_W'(WQ_SCRUB_IDX))));

  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      col.valid && !col_scrub_owned && !unheld(col.write, col.idx) |-> !capped_q[1][col.part]);

  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      col.valid |-> !block_q[1][col.bank]);

  for (genvar lane = 0; lane < ROW_PICKS; lane++) begin : gen_row_gate
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
        row[lane].valid && !row[lane].pre && row[lane].charged
        |-> (unheld(row[lane].write, row[lane].idx)
             || (!act_limited_q[1][row[lane].part] && !capped_q[1][row[lane].part]))
            && !block_q[1][row[lane].bank]);
  end

  // MASK DEPTH
  // A column pick never repeats an entry picked one or two cycles earlier, nor one picked three
  // cycles earlier that issued. A dropped pick may come back after three cycles.
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) col.valid |-> !same_entry(
      col.valid, col.write, col.idx, col_hist[1].valid, col_hist[1].write, col_hist[1].idx
  ) && !same_entry(
      col.valid, col.write, col.idx, col_hist[2].valid, col_hist[2].write, col_hist[2].idx
  ));

  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      col.valid && col_prev_issued_q[1] |-> !same_entry(
      col.valid, col.write, col.idx, col_hist[3].valid, col_hist[3].write, col_hist[3].idx
  ));

  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      col.valid && col_hist[2].valid && col_hist[2].ap |-> col.bank != col_hist[2].bank);

  for (genvar lane = 0; lane < ROW_PICKS; lane++) begin : gen_row_mask
    for (genvar other = 0; other < ROW_PICKS; other++) begin : gen_other
      assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
          row[lane].valid && row_hist[1][other].valid
          |-> row[lane].bank != row_hist[1][other].bank);

      assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
          row[lane].valid && row_hist[2][other].valid
          |-> row[lane].bank != row_hist[2][other].bank);

      assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
          row[lane].valid && row_prev_issued_q[1][other]
          |-> row[lane].bank != row_hist[3][other].bank);
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
        row[lane].valid && col_hist[2].valid |-> row[lane].bank != col_hist[2].bank);
  end

  // ROW-MISS GRANTS
  // The reservation and protection registers of the bank unit, checked against the issue lanes.
  // A grant ends within GRANT_BOUND cycles, and only for one of the causes of the specification.
  localparam int unsigned GRANT_BOUND = 64;
  localparam int unsigned GRANT_LAPSE = 48;  // earliest end by age
  localparam int unsigned AGE_W = 7;

  typedef struct packed {
    logic                valid;
    logic                write;
    logic [RQ_IDX_W-1:0] idx;
    logic [PART_W-1:0]   part;
  } qdc_bank_owner_t;

  // Release causes, one bit each
  typedef struct packed {
    logic act;
    logic left;
    logic blocked;
    logic read_mode;
    logic lapse;
  } qdc_reserve_cause_t;

  typedef struct packed {
    logic column;
    logic precharge;
    logic left;
    logic blocked;
    logic read_mode;
    logic lapse;
  } qdc_protect_cause_t;

  qdc_bank_owner_t   reserve   [NUM_BANK];
  qdc_bank_owner_t   protect   [NUM_BANK];
  logic [BANK_W-1:0] issue_bank[NUM_LANE];

  always_comb begin
    for (int b = 0; b < NUM_BANK; b++) begin
      reserve[b] = qdc_bank_owner_t'(reserve_i[b]);
      protect[b] = qdc_bank_owner_t'(protect_i[b]);
    end
    for (int lane = 0; lane < NUM_LANE; lane++) begin
      issue_bank[lane] = {tc_issue_i[lane].rank, tc_issue_i[lane].bg, tc_issue_i[lane].ba};
    end
  end

  // Per-bank events for the covers. A release is kept only when one cause alone ended the grant.
  logic               [NUM_BANK-1:0] reserve_started;
  logic               [NUM_BANK-1:0] reserved_act_issued;
  logic               [NUM_BANK-1:0] protect_started;
  logic               [NUM_BANK-1:0] protect_owner_column;
  logic               [NUM_BANK-1:0] pre_forced;
  logic               [NUM_BANK-1:0] pre_all_protected;
  logic               [NUM_BANK-1:0] pre_hit_cap;
  qdc_reserve_cause_t                reserve_freed           [NUM_BANK];
  qdc_protect_cause_t                protect_freed           [NUM_BANK];

  // Exceptions seen in S1a, three cycles before a PRE issues
  logic               [         2:0] force_write_history_q;
  logic               [         2:0] protect_yield_history_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      force_write_history_q   <= '0;
      protect_yield_history_q <= '0;
    end else begin
      force_write_history_q   <= {force_write_history_q[1:0], force_write_i};
      protect_yield_history_q <= {protect_yield_history_q[1:0], protect_yield_i};
    end
  end

  for (genvar b = 0; b < NUM_BANK; b++) begin : gen_grant
    logic                              act_here;
    logic                              act_owner;
    logic                              pre_here;
    logic                              charged_pre_here;
    logic               [RQ_IDX_W-1:0] pre_idx;
    logic                              pre_write;
    logic                              col_here;
    logic                              col_owner;
    logic                              maint_close;
    logic                              reserve_valid;
    qdc_reserve_cause_t                reserve_cause;
    logic                              reserve_ends;
    logic                              protect_valid;
    qdc_protect_cause_t                protect_cause;
    logic                              protect_ends;
    logic               [   AGE_W-1:0] reserve_age_q;
    logic               [   AGE_W-1:0] protect_age_q;

    always_comb begin
      act_here = 1'b0;
      act_owner = 1'b0;
      pre_here = 1'b0;
      charged_pre_here = 1'b0;
      pre_idx = '0;
      pre_write = 1'b0;
      for (int lane = LANE_ROW0; lane <= LANE_ROW1; lane++) begin
        if (tc_issue_i[lane].valid && issue_bank[lane] == BANK_W'(b)) begin
          if (tc_issue_i[lane].cmd == CMD_ACT) begin
            act_here = 1'b1;
            act_owner = tc_issue_i[lane].charged && (tc_issue_i[lane].write == reserve[b].write)
                && (tc_issue_i[lane].idx == reserve[b].idx);
          end
          if (tc_issue_i[lane].cmd == CMD_PRE) begin
            pre_here = 1'b1;
            charged_pre_here = tc_issue_i[lane].charged;
            pre_idx = tc_issue_i[lane].idx;
            pre_write = tc_issue_i[lane].write;
          end
        end
      end
      col_here = tc_issue_i[LANE_COL].valid && issue_bank[LANE_COL] == BANK_W'(b)
          && (tc_issue_i[LANE_COL].cmd == CMD_RD || tc_issue_i[LANE_COL].cmd == CMD_WR);
      col_owner = col_here && (tc_issue_i[LANE_COL].write == protect[b].write)
          && (tc_issue_i[LANE_COL].idx == protect[b].idx);
      maint_close = tc_issue_i[LANE_MAINT].valid
          && (tc_issue_i[LANE_MAINT].rank == RANK_W'(b >> (BG_W + BA_W)))
          && ((tc_issue_i[LANE_MAINT].cmd == CMD_PREAB)
              || ((tc_issue_i[LANE_MAINT].cmd == CMD_PRESB)
                  && (tc_issue_i[LANE_MAINT].ba == BA_W'(b))));

      reserve_valid = reserve[b].valid;
      reserve_cause.act = act_here;
      reserve_cause.left = !(reserve[b].write ? wq_sched_entry_i[reserve[b].idx[WQ_IDX_W-1:0]].valid
                                              : rq_sched_entry_i[reserve[b].idx].valid);
      reserve_cause.blocked = ref_sched_block_i[b];
      reserve_cause.read_mode = reserve[b].write && !write_mode_i;
      reserve_cause.lapse = reserve_age_q >= AGE_W'(GRANT_LAPSE - 1);
      reserve_ends = |reserve_cause;

      protect_valid = protect[b].valid;
      protect_cause.column = col_here;
      protect_cause.precharge = pre_here || maint_close;
      protect_cause.left = !(protect[b].write ? wq_sched_entry_i[protect[b].idx[WQ_IDX_W-1:0]].valid
                                              : rq_sched_entry_i[protect[b].idx].valid);
      protect_cause.blocked = ref_sched_block_i[b];
      protect_cause.read_mode = protect[b].write && !write_mode_i;
      protect_cause.lapse = protect_age_q >= AGE_W'(GRANT_LAPSE - 1);
      protect_ends = |protect_cause;
    end

    // A bank is closed while it is reserved and open while it is protected, so a grant that stays
    // valid is one grant. The history is kept in flops of its own.
    logic                              reserve_valid_q;
    logic                              reserve_ends_q;
    qdc_reserve_cause_t                reserve_cause_q;
    logic                              protect_valid_q;
    logic                              protect_ends_q;
    qdc_protect_cause_t                protect_cause_q;
    logic                              col_owner_q;
    logic                              charged_pre_q;
    logic               [RQ_IDX_W-1:0] pre_idx_q;
    logic                              pre_write_q;
    logic               [         2:0] protect_valid_history_q;
    logic               [         2:0] protect_may_close_history_q;
    logic               [         2:0] cap_reached_history_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        reserve_age_q <= '0;
        protect_age_q <= '0;
        reserve_valid_q <= 1'b0;
        reserve_ends_q <= 1'b0;
        reserve_cause_q <= '0;
        protect_valid_q <= 1'b0;
        protect_ends_q <= 1'b0;
        protect_cause_q <= '0;
        col_owner_q <= 1'b0;
        charged_pre_q <= 1'b0;
        pre_idx_q <= '0;
        pre_write_q <= 1'b0;
        protect_valid_history_q <= '0;
        protect_may_close_history_q <= '0;
        cap_reached_history_q <= '0;
      end else begin
        reserve_age_q <= reserve_valid ? reserve_age_q + AGE_W'(reserve_age_q != '1) : '0;
        protect_age_q <= protect_valid ? protect_age_q + AGE_W'(protect_age_q != '1) : '0;
        reserve_valid_q <= reserve_valid;
        reserve_ends_q <= reserve_ends;
        reserve_cause_q <= reserve_cause;
        protect_valid_q <= protect_valid;
        protect_ends_q <= protect_ends;
        protect_cause_q <= protect_cause;
        col_owner_q <= col_owner;
        charged_pre_q <= charged_pre_here;
        pre_idx_q <= pre_idx;
        pre_write_q <= pre_write;
        protect_valid_history_q <= {protect_valid_history_q[1:0], protect_valid};
        protect_may_close_history_q <= {
          protect_may_close_history_q[1:0], protect_yield_i || cap_reached_i[b]
              || (!protect[b].write && !part_order_i.urgent[protect[b].part])
        };
        cap_reached_history_q <= {cap_reached_history_q[1:0], cap_reached_i[b]};
      end
    end

    // Cover events
    logic reserve_released;
    logic protect_released;
    logic protected_row_closed;

    assign reserve_released = reserve_valid_q && !reserve_valid;
    assign protect_released = protect_valid_q && !protect_valid;
    assign protected_row_closed = pre_here && charged_pre_here && protect_valid
        && protect_valid_history_q[2];

    assign reserve_started[b] = reserve_valid && !reserve_valid_q;
    assign reserved_act_issued[b] = act_here && act_owner && reserve_valid;
    assign protect_started[b] = protect_valid && !protect_valid_q;
    assign reserve_freed[b] = (reserve_released && $onehot(reserve_cause_q)) ? reserve_cause_q : '0;
    assign protect_freed[b] = (protect_released && $onehot(protect_cause_q)) ? protect_cause_q : '0;
    assign protect_owner_column[b] = protect_freed[b].column && col_owner_q;
    assign pre_forced[b] = protected_row_closed && force_write_history_q[2]
        && !cap_reached_history_q[2];
    assign pre_all_protected[b] = protected_row_closed && protect_yield_history_q[2]
        && !force_write_history_q[2] && !cap_reached_history_q[2];
    assign pre_hit_cap[b] = protected_row_closed && cap_reached_history_q[2]
        && !protect_yield_history_q[2];

    a_grant_reserve_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
        reserve_valid |-> reserve_age_q < AGE_W'(GRANT_BOUND));

    a_grant_protect_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
        protect_valid |-> protect_age_q < AGE_W'(GRANT_BOUND));

    a_grant_reserve_taken :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
        charged_pre_q |-> reserve_valid && (reserve[b].write == pre_write_q)
            && (reserve[b].idx == pre_idx_q));

    a_grant_act_owner :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
        act_here && reserve_valid |-> act_owner);

    a_grant_reserve_release :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
        reserve_valid_q && !reserve_valid |-> reserve_ends_q);

    a_grant_protect_release :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
        protect_valid_q && !protect_valid |-> protect_ends_q);

    // The PRE was chosen in S1a three cycles before it issued.
    a_grant_protect_pre :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
        pre_here && protect_valid && protect_valid_history_q[2]
        |-> protect_may_close_history_q[2]);
  end

  // GRANT COVERAGE
  qdc_reserve_cause_t reserve_freed_any;
  qdc_protect_cause_t protect_freed_any;

  always_comb begin
    reserve_freed_any = '0;
    protect_freed_any = '0;
    for (int b = 0; b < NUM_BANK; b++) begin
      reserve_freed_any |= reserve_freed[b];
      protect_freed_any |= protect_freed[b];
    end
  end

  c_grant_reserve_set :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) |reserve_started);
  c_grant_reserved_act :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) |reserved_act_issued);
  c_grant_protect_set :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) |protect_started);
  c_grant_protect_column :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) |protect_owner_column);

  c_grant_reserve_left :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) reserve_freed_any.left);
  c_grant_reserve_blocked :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) reserve_freed_any.blocked);
  c_grant_reserve_read_mode :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) reserve_freed_any.read_mode);
  c_grant_reserve_lapse :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) reserve_freed_any.lapse);

  c_grant_protect_left :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) protect_freed_any.left);
  c_grant_protect_blocked :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) protect_freed_any.blocked);
  c_grant_protect_read_mode :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) protect_freed_any.read_mode);
  c_grant_protect_lapse :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) protect_freed_any.lapse);

  c_grant_pre_forced :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) |pre_forced);
  c_grant_pre_all_protected :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) |pre_all_protected);
  c_grant_pre_hit_cap :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) |pre_hit_cap);

  // A priority cycle that put a plain ACT candidate aside
  c_grant_reserved_first :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      reserved_act_ready_i && (|rq_act_plain_i || |wq_act_plain_i));

  // PICK COVERAGE
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) col.valid && col.write);
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) col.valid && col.ap);
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      col.valid && !col.write && col.tag.kind == RTAG_FILL && $past(
      write_mode_i, 2
  ));
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      row[0].valid && row[1].valid && !row[0].pre && !row[1].pre);
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) row[1].valid && row[1].pre);
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) row[0].valid && !row[0].charged);
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      col.valid && col_hist[1].valid && (col.write == col_hist[1].write)
      && (col.part == col_hist[1].part));
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      col.valid && col_hist[3].valid && !col_prev_issued_q[1] && same_entry(
      col.valid, col.write, col.idx, col_hist[3].valid, col_hist[3].write, col_hist[3].idx
  ));

endmodule
