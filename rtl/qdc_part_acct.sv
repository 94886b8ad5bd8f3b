// Partition accounting: charges, windows, floors, ceilings, ACT limits and virtual time.
module qdc_part_acct
  import qdc_pkg::*;
#(
    parameter int unsigned VT_W = 32
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Only the accounting fields of the configuration are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  qdc_cfg_t                        cfg_i,
    input  qdc_part_cfg_t                   part_cfg_i             [NUM_PART],
    input  qdc_issue_t                      tc_issue_i             [NUM_LANE],
    input  qdc_sched_entry_t                rq_sched_entry_i       [RQ_DEPTH],
    input  qdc_sched_entry_t                wq_sched_entry_i       [WQ_DEPTH],
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            sched_acct_write_mode_i,
    input  logic             [NUM_BANK-1:0] ref_acct_block_i,
    input  logic                            ref_acct_init_done_i,
    output logic                            acct_regs_window_end_o,
    output qdc_part_order_t                 acct_part_order_o
);

  localparam int unsigned WINDOW_W = 20;
  localparam int unsigned CHARGE_W = 10;  // 8 + 2 x 255 in one cycle
  localparam int unsigned COST100_W = 15;  // 100 x 255
  localparam int unsigned CHARGE100_W = 16;
  localparam int unsigned USAGE_W = 31;  // 100 x usage, saturating
  localparam int unsigned LIMIT_W = 30;  // ceiling limit and floor entitlement
  localparam int unsigned INV_W = 13;
  localparam int unsigned INC_W = CHARGE_W + INV_W;
  localparam int unsigned ACT_COUNT_W = 8;
  localparam int unsigned NUM_CHARGE_LANE = 3;  // column and both row lanes
  localparam int unsigned COL_COST = SLOTS;
  localparam logic [VT_W-1:0] VT_SPAN = VT_W'(1) << (VT_W - 4);

  // Increments reach 2^21, so narrower counters could wrap past half their range in one step.
  if (VT_W < 24 || VT_W > 32) begin : gen_vt_width_check
    $error("VT_W must lie in 24 to 32");
  end

  // round(4096 / weight), weight 0 read as 1
  function automatic logic [INV_W-1:0] inv_weight(input logic [3:0] weight);
    unique case (weight)
      4'd0, 4'd1: return 13'd4096;
      4'd2: return 13'd2048;
      4'd3: return 13'd1365;
      4'd4: return 13'd1024;
      4'd5: return 13'd819;
      4'd6: return 13'd683;
      4'd7: return 13'd585;
      4'd8: return 13'd512;
      4'd9: return 13'd455;
      4'd10: return 13'd410;
      4'd11: return 13'd372;
      4'd12: return 13'd341;
      4'd13: return 13'd315;
      4'd14: return 13'd293;
      default: return 13'd273;
    endcase
  endfunction

  // WINDOWS
  // The first boundary is the rising INIT_DONE itself, so the staged configuration is applied
  // in time for the first window. Later boundaries come from the flop.
  qdc_acct_cfg_t                 acct_q;  // configuration of the running window
  logic          [ WINDOW_W-1:0] window_len_next;
  logic          [ WINDOW_W-1:0] act_window_next;
  logic          [COST100_W-1:0] act_cost100_q;
  logic          [COST100_W-1:0] pre_cost100_q;
  logic                          running_q;
  logic                          window_end_q;
  logic                          first_cycle_q;
  logic          [ WINDOW_W-1:0] window_left_q;
  logic          [ WINDOW_W-1:0] act_window_left_q;
  logic                          window_start_first;
  logic                          window_end;
  logic                          act_window_end;

  assign window_start_first = ref_acct_init_done_i && !running_q;
  assign window_end = (window_end_q && running_q) || window_start_first;
  assign act_window_end = running_q && (act_window_left_q == '0);
  assign window_len_next = window_end ? cfg_i.acct.window_len : acct_q.window_len;
  assign act_window_next = window_end ? cfg_i.acct.act_window : acct_q.act_window;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acct_q        <= '0;
      act_cost100_q <= '0;
      pre_cost100_q <= '0;
    end else if (window_end) begin
      acct_q        <= cfg_i.acct;
      act_cost100_q <= COST100_W'(cfg_i.acct.act_cost) * COST100_W'(100);
      pre_cost100_q <= COST100_W'(cfg_i.acct.pre_cost) * COST100_W'(100);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q         <= 1'b0;
      window_end_q      <= 1'b0;
      first_cycle_q     <= 1'b0;
      window_left_q     <= '0;
      act_window_left_q <= '0;
    end else begin
      running_q     <= ref_acct_init_done_i;
      window_end_q  <= running_q && !window_end && (window_left_q == WINDOW_W'(1));
      first_cycle_q <= window_end;

      if (window_end) begin
        window_left_q <= window_len_next - 1'b1;
      end else if (running_q) begin
        window_left_q <= window_left_q - 1'b1;
      end

      if (window_start_first || act_window_end) begin
        act_window_left_q <= act_window_next - 1'b1;
      end else if (running_q) begin
        act_window_left_q <= act_window_left_q - 1'b1;
      end
    end
  end

  assign acct_regs_window_end_o = window_end;

  // LANE CHARGES
  logic [NUM_CHARGE_LANE-1:0] lane_charged;
  logic [NUM_CHARGE_LANE-1:0] lane_act;
  logic [       CHARGE_W-1:0] lane_cost    [NUM_CHARGE_LANE];
  logic [      COST100_W-1:0] lane_cost100 [NUM_CHARGE_LANE];
  logic [         PART_W-1:0] lane_part    [NUM_CHARGE_LANE];

  // Scrub reads, write entry 63 and its fill are charged to no partition. Their ACTs and PREs
  // come with the charged bit clear.
  logic                       col_scrub;

  always_comb begin
    col_scrub = (tc_issue_i[LANE_COL].tag.kind == RTAG_SCRUB)
        || ((tc_issue_i[LANE_COL].tag.kind == RTAG_FILL)
            && (tc_issue_i[LANE_COL].tag.idx == RQ_IDX_W'(WQ_SCRUB_IDX)));
    lane_charged[LANE_COL] = tc_issue_i[LANE_COL].valid
        && ((tc_issue_i[LANE_COL].cmd == CMD_RD && !col_scrub)
            || (tc_issue_i[LANE_COL].cmd == CMD_WR
                && tc_issue_i[LANE_COL].idx != RQ_IDX_W'(WQ_SCRUB_IDX)));
    lane_act[LANE_COL] = 1'b0;
    lane_cost[LANE_COL] = CHARGE_W'(COL_COST);
    lane_cost100[LANE_COL] = COST100_W'(COL_COST * 100);
    lane_part[LANE_COL] = tc_issue_i[LANE_COL].part;

    for (int lane = LANE_ROW0; lane <= LANE_ROW1; lane++) begin
      lane_act[lane] = tc_issue_i[lane].valid && (tc_issue_i[lane].cmd == CMD_ACT)
          && tc_issue_i[lane].charged;
      lane_charged[lane] = lane_act[lane] || (tc_issue_i[lane].valid
          && (tc_issue_i[lane].cmd == CMD_PRE) && tc_issue_i[lane].charged);
      lane_cost[lane] = lane_act[lane] ? CHARGE_W'(acct_q.act_cost) : CHARGE_W'(acct_q.pre_cost);
      lane_cost100[lane] = lane_act[lane] ? act_cost100_q : pre_cost100_q;
      lane_part[lane] = tc_issue_i[lane].part;
    end
  end

  logic [   CHARGE_W-1:0] charge       [NUM_PART];
  logic [CHARGE100_W-1:0] charge100    [NUM_PART];
  logic [            1:0] act_increment[NUM_PART];

  always_comb begin
    for (int p = 0; p < NUM_PART; p++) begin
      charge[p] = '0;
      charge100[p] = '0;
      act_increment[p] = '0;
      for (int lane = 0; lane < NUM_CHARGE_LANE; lane++) begin
        if (lane_charged[lane] && (lane_part[lane] == PART_W'(p))) begin
          charge[p] = charge[p] + lane_cost[lane];
          charge100[p] = charge100[p] + CHARGE100_W'(lane_cost100[lane]);
        end
        if (lane_act[lane] && (lane_part[lane] == PART_W'(p))) begin
          act_increment[p] = act_increment[p] + 2'd1;
        end
      end
    end
  end

  // BACKLOG
  // The scrub read, write entry 63 and its fill belong to no partition. A fill counts as work
  // of its write's partition in either direction, because the scheduler takes fills in both.
  // Requests to a bank set closed for a refresh or RFM are backlogged but not counted as work
  // for the lag hold.
  localparam int unsigned NUM_SET = NUM_RANK * NUM_BA;

  // Only the rank and bank bits name the set.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [RANK_W+BA_W-1:0] set_of(input logic [BANK_W-1:0] bank);
    return {bank[BANK_W-1-:RANK_W], bank[BA_W-1:0]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [ NUM_SET-1:0] set_blocked;
  logic [NUM_PART-1:0] backlogged;
  logic [NUM_PART-1:0] backlogged_q;
  logic [NUM_PART-1:0] read_work;
  logic [NUM_PART-1:0] fill_work;
  logic [NUM_PART-1:0] write_work;

  always_comb begin
    for (int r = 0; r < NUM_RANK; r++) begin
      for (int ba = 0; ba < NUM_BA; ba++) begin
        set_blocked[r*NUM_BA+ba] = 1'b1;
        for (int bg = 0; bg < NUM_BG; bg++) begin
          set_blocked[r*NUM_BA+ba] &= ref_acct_block_i[(r*NUM_BG+bg)*NUM_BA+ba];
        end
      end
    end
  end

  always_comb begin
    backlogged = '0;
    read_work  = '0;
    fill_work  = '0;
    write_work = '0;
    for (int j = 0; j < RQ_DEPTH; j++) begin
      logic scrub_owned;
      logic is_fill;
      logic [NUM_PART-1:0] part_bit;
      scrub_owned = (rq_sched_entry_i[j].tag.kind == RTAG_SCRUB)
          || ((rq_sched_entry_i[j].tag.kind == RTAG_FILL)
              && (rq_sched_entry_i[j].tag.idx == RQ_IDX_W'(WQ_SCRUB_IDX)));
      is_fill = rq_sched_entry_i[j].tag.kind == RTAG_FILL;
      part_bit = (rq_sched_entry_i[j].valid && !scrub_owned)
          ? (NUM_PART'(1) << rq_sched_entry_i[j].part) : '0;
      backlogged |= part_bit;
      if (!set_blocked[set_of(rq_sched_entry_i[j].bank)]) begin
        read_work |= is_fill ? '0 : part_bit;
        fill_work |= is_fill ? part_bit : '0;
      end
    end
    for (int j = 0; j < WQ_SCRUB_IDX; j++) begin
      logic [NUM_PART-1:0] part_bit;
      part_bit = wq_sched_entry_i[j].valid ? (NUM_PART'(1) << wq_sched_entry_i[j].part) : '0;
      backlogged |= part_bit;
      write_work |= set_blocked[set_of(wq_sched_entry_i[j].bank)] ? '0 : part_bit;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      backlogged_q <= '0;
    end else begin
      backlogged_q <= backlogged;
    end
  end

  // USAGE, FLOORS AND CEILINGS
  // Usage is held as 100 x usage and saturates, which keeps both comparisons free of a multiply.
  // The ceiling limit is a registered product, so it is not yet valid in a window's first cycle.
  // Usage is zero at the boundary and in that cycle, so there the cap follows from CEIL_PCT 0
  // alone. The first cycle sees the committed configuration and so decides the flag afresh.
  logic [ USAGE_W-1:0] usage100_q[NUM_PART];
  logic [ LIMIT_W-1:0] entitled_q[NUM_PART];
  logic [ LIMIT_W-1:0] limit_q   [NUM_PART];
  logic [NUM_PART-1:0] urgent_q;
  logic [NUM_PART-1:0] capped_q;
  logic [NUM_PART-1:0] act_limited_q;

  for (genvar p = 0; p < NUM_PART; p++) begin : gen_usage
    logic [USAGE_W:0] usage_sum;
    logic             ceiling_on;
    logic             ceiling_zero;
    logic             over_limit;

    assign usage_sum = {1'b0, usage100_q[p]} + (USAGE_W + 1)'(charge100[p]);
    assign ceiling_on = part_cfg_i[p].ceil_pct < 7'd100;
    assign ceiling_zero = part_cfg_i[p].ceil_pct == '0;
    assign over_limit = ceiling_on
        && (first_cycle_q ? ceiling_zero : (usage100_q[p] >= USAGE_W'(limit_q[p])));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        usage100_q[p] <= '0;
        entitled_q[p] <= '0;
        limit_q[p]    <= '0;
        urgent_q[p]   <= 1'b0;
        capped_q[p]   <= 1'b0;
      end else begin
        if (window_end || !running_q) begin
          usage100_q[p] <= '0;
          entitled_q[p] <= '0;
          capped_q[p]   <= window_end && ceiling_on && ceiling_zero;
        end else begin
          usage100_q[p] <= usage_sum[USAGE_W] ? '1 : usage_sum[USAGE_W-1:0];
          entitled_q[p] <= entitled_q[p] + LIMIT_W'({part_cfg_i[p].floor_pct, 3'b000});
          capped_q[p]   <= (capped_q[p] && !first_cycle_q) || over_limit;
        end
        limit_q[p] <= (LIMIT_W'(part_cfg_i[p].ceil_pct) * LIMIT_W'(acct_q.window_len)) << 3;
        // A partition that cannot be served is never urgent, so it cannot cut write batches short.
        urgent_q[p] <= running_q && backlogged_q[p] && !capped_q[p] && !act_limited_q[p]
            && (usage100_q[p] < USAGE_W'(entitled_q[p]));
      end
    end
  end

  // ACTIVATION LIMITS
  // The flag of an ACT window's first cycle is taken from the cleared count, not the old one.
  logic [ACT_COUNT_W-1:0] act_count_q[NUM_PART];
  logic                   act_count_restart;

  assign act_count_restart = act_window_end || !running_q;

  for (genvar p = 0; p < NUM_PART; p++) begin : gen_act
    logic [ACT_COUNT_W:0] act_sum;

    assign act_sum = {1'b0, act_count_q[p]} + (ACT_COUNT_W + 1)'(act_increment[p]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        act_count_q[p]   <= '0;
        act_limited_q[p] <= 1'b0;
      end else begin
        if (act_count_restart) begin
          act_count_q[p] <= '0;
        end else begin
          act_count_q[p] <= act_sum[ACT_COUNT_W] ? '1 : act_sum[ACT_COUNT_W-1:0];
        end
        act_limited_q[p] <= ref_acct_init_done_i && (act_count_restart
            ? (part_cfg_i[p].act_limit == '0) : (act_count_q[p] >= part_cfg_i[p].act_limit));
      end
    end
  end

  // VIRTUAL TIME
  // Charge, weighted increment and update each take a stage. The update clamps the new value
  // into [Vmin, Vmin + VT_SPAN], with the offset from Vmin summed beside the new value.
  logic [    VT_W-1:0] vmin;
  logic [    VT_W-1:0] vmin_top;
  logic [CHARGE_W-1:0] charge_q    [NUM_PART];
  logic [   INV_W-1:0] inv_weight_q[NUM_PART];
  logic [   INC_W-1:0] increment_q [NUM_PART];
  logic [    VT_W-1:0] vt_q        [NUM_PART];

  assign vmin_top = vmin + VT_SPAN;

  for (genvar p = 0; p < NUM_PART; p++) begin : gen_vt
    logic [VT_W-1:0] increment;
    logic [VT_W-1:0] vt_sum;
    logic [VT_W-1:0] partial_sum;
    logic [VT_W-1:0] partial_carry;
    logic [VT_W-1:0] vt_offset;
    logic            below;
    logic            above;

    assign increment = VT_W'(increment_q[p]);
    assign vt_sum = vt_q[p] + increment;

    // Offset from Vmin, vt - vmin + increment, reduced to one carry-propagate add.
    assign partial_sum = vt_q[p] ^ ~vmin ^ increment;
    assign partial_carry = {
      (vt_q[p][VT_W-2:0] & ~vmin[VT_W-2:0])
          | (vt_q[p][VT_W-2:0] & increment[VT_W-2:0])
          | (~vmin[VT_W-2:0] & increment[VT_W-2:0]),
      1'b1
    };
    assign vt_offset = partial_sum + partial_carry;
    assign below = vt_offset[VT_W-1];
    assign above = !below && (vt_offset > VT_SPAN);

    // A backlogged partition that may take row commands is raised only to 2 x LAG below Vmin.
    // It then keeps its place through a short spell outside the contending set, such as a
    // refresh of its banks, because the others may be up to 2 x LAG ahead of it.
    logic [VT_W-1:0] floor_gap;
    logic [VT_W-1:0] vmin_floor;
    logic [VT_W-1:0] floor_offset;
    logic            keeps_place;
    logic            below_floor;

    assign floor_gap = (30'({acct_q.lag, 13'h0000}) > 30'(VT_SPAN)) ? VT_SPAN
        : VT_W'({acct_q.lag, 13'h0000});
    assign vmin_floor = vmin - floor_gap;
    assign floor_offset = partial_sum + partial_carry + floor_gap;
    assign below_floor = floor_offset[VT_W-1];
    assign keeps_place = backlogged_q[p] && !capped_q[p] && !act_limited_q[p];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        charge_q[p]     <= '0;
        inv_weight_q[p] <= '0;
        increment_q[p]  <= '0;
        vt_q[p]         <= '0;
      end else begin
        charge_q[p]     <= charge[p];
        inv_weight_q[p] <= inv_weight(part_cfg_i[p].weight);
        increment_q[p]  <= charge_q[p] * inv_weight_q[p];
        if (keeps_place ? below_floor : below) begin
          vt_q[p] <= keeps_place ? vmin_floor : vmin;
        end else if (above) begin
          vt_q[p] <= vmin_top;
        end else begin
          vt_q[p] <= vt_sum;
        end
      end
    end
  end

  // CONTENDING PARTITIONS
  // Work in the current direction of a partition that may take row commands. Only these set
  // the minimum for the lag hold, so the partition at that minimum can always make progress.
  logic [NUM_PART-1:0] contending;

  assign contending = ((sched_acct_write_mode_i ? write_work : read_work) | fill_work)
      & ~capped_q & ~act_limited_q;

  // ORDER
  logic [NUM_PART-1:0][PART_W-1:0] order;
  logic [NUM_PART-1:0]             urgent_order;
  logic [NUM_PART-1:0]             lag_held;
  logic [NUM_PART-1:0]             lag_stopped;
  // Read by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_PART-1:0]             lag_contending;
  /* verilator lint_on UNUSEDSIGNAL */

  qdc_part_order #(
      .VT_W(VT_W)
  ) u_order (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .vt_i            (vt_q),
      .urgent_i        (urgent_q),
      .vmin_member_i   (contending),
      .lag_i           (acct_q.lag),
      .order_o         (order),
      .urgent_o        (urgent_order),
      .vmin_o          (vmin),
      .lag_held_o      (lag_held),
      .lag_stopped_o   (lag_stopped),
      .lag_contending_o(lag_contending)
  );

  assign acct_part_order_o = '{
          order: order,
          urgent: urgent_order,
          capped: capped_q,
          act_limited: act_limited_q,
          lag_held: lag_held,
          lag_stopped: lag_stopped
      };

endmodule
