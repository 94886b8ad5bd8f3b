// Assertions on the partition order, ceilings, virtual-time clamp and accounting windows.
// Checkers take whole structs and read only the fields their properties need.
/* verilator lint_off UNUSEDSIGNAL */
module qdc_part_acct_checker
  import qdc_pkg::*;
#(
    parameter int unsigned VT_W = 32
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input qdc_cfg_t                       cfg_i,
    input qdc_part_cfg_t                  part_cfg_i            [NUM_PART],
    input qdc_issue_t                     tc_issue_i            [NUM_LANE],
    input logic                           ref_acct_init_done_i,
    input logic                           acct_regs_window_end_o,
    input qdc_part_order_t                acct_part_order_o,
    input logic            [    VT_W-1:0] vt_i                  [NUM_PART],
    input logic            [    VT_W-1:0] vmin_i,
    input logic            [        15:0] lag_i,
    input logic            [NUM_PART-1:0] lag_contending_i,
    input logic            [    VT_W-1:0] lag_vmin_i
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

  localparam logic [VT_W-1:0] VT_SPAN = VT_W'(1) << (VT_W - 4);

  qdc_part_order_t order;

  assign order = acct_part_order_o;

  // PERMUTATION
  logic [NUM_PART-1:0] listed;
  logic [NUM_PART-1:0] urgent_by_position;

  always_comb begin
    listed = '0;
    for (int k = 0; k < NUM_PART; k++) begin
      listed[order.order[k]] = 1'b1;
      urgent_by_position[k]  = order.urgent[order.order[k]];
    end
  end

  a_order_permutation :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) &listed);

  // URGENT FIRST
  for (genvar k = 1; k < NUM_PART; k++) begin : gen_urgent_first
    a_urgent_first :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
        urgent_by_position[k] |-> urgent_by_position[k-1]);
  end

  // WINDOWS
  // The checker keeps its own copy of each window's length and its own count of cycles.
  logic        running_q;
  logic [19:0] window_len_q;
  logic [31:0] window_cycle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q      <= 1'b0;
      window_len_q   <= '0;
      window_cycle_q <= '0;
    end else begin
      running_q <= ref_acct_init_done_i;
      if (acct_regs_window_end_o) begin
        window_len_q   <= cfg_i.acct.window_len;
        window_cycle_q <= '0;
      end else begin
        window_cycle_q <= window_cycle_q + 1;
      end
    end
  end

  a_first_window_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      ref_acct_init_done_i && !running_q |-> acct_regs_window_end_o);

  a_window_end_on_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      running_q && ref_acct_init_done_i
      |-> acct_regs_window_end_o == (window_cycle_q == 32'(window_len_q) - 1));

  a_no_window_end_before_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      !ref_acct_init_done_i |-> !acct_regs_window_end_o);

  // CEILINGS
  // Usage is summed here from the issue lanes, apart from the unit's own pipeline.
  longint unsigned usage_q    [NUM_PART];
  longint unsigned act_cost_q;
  longint unsigned pre_cost_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      usage_q    <= '{default: 0};
      act_cost_q <= 0;
      pre_cost_q <= 0;
    end else if (acct_regs_window_end_o) begin
      usage_q    <= '{default: 0};
      act_cost_q <= longint'(cfg_i.acct.act_cost);
      pre_cost_q <= longint'(cfg_i.acct.pre_cost);
    end else begin
      for (int p = 0; p < NUM_PART; p++) begin
        longint unsigned charge;
        charge = 0;
        if (tc_issue_i[LANE_COL].valid && tc_issue_i[LANE_COL].part == PART_W'(p)
            && ((tc_issue_i[LANE_COL].cmd == CMD_RD && tc_issue_i[LANE_COL].tag.kind != RTAG_SCRUB
                 && !(tc_issue_i[LANE_COL].tag.kind == RTAG_FILL
                      && tc_issue_i[LANE_COL].tag.idx == RQ_IDX_W'(WQ_SCRUB_IDX)))
                || (tc_issue_i[LANE_COL].cmd == CMD_WR
                    && tc_issue_i[LANE_COL].idx != RQ_IDX_W'(WQ_SCRUB_IDX)))) begin
          charge += longint'(SLOTS);
        end
        for (int lane = LANE_ROW0; lane <= LANE_ROW1; lane++) begin
          if (tc_issue_i[lane].valid && tc_issue_i[lane].part == PART_W'(p)) begin
            if (tc_issue_i[lane].cmd == CMD_ACT && tc_issue_i[lane].charged) begin
              charge += act_cost_q;
            end else if (tc_issue_i[lane].cmd == CMD_PRE && tc_issue_i[lane].charged) begin
              charge += pre_cost_q;
            end
          end
        end
        usage_q[p] <= usage_q[p] + charge;
      end
    end
  end

  for (genvar p = 0; p < NUM_PART; p++) begin : gen_ceiling
    a_capped_at_limit :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
        order.capped[p] |-> (part_cfg_i[p].ceil_pct < 7'd100) && (100 * usage_q[p]
            >= longint'(part_cfg_i[p].ceil_pct) * longint'(SLOTS) * longint'(window_len_q)));
  end

  // ACTIVATION LIMITS
  // ACT windows follow back to back from the first accounting window. A length written to the
  // register is taken at the next accounting boundary, and a running ACT window keeps its own.
  logic [19:0] act_window_len_q;  // as of the last accounting boundary
  logic [19:0] act_window_run_q;  // of the running ACT window
  logic [19:0] act_window_cycle_q;
  logic [ 8:0] act_count_q                                             [NUM_PART];
  logic [19:0] act_window_len;
  logic        act_window_start;

  assign act_window_len = acct_regs_window_end_o ? cfg_i.acct.act_window : act_window_len_q;
  assign act_window_start = (ref_acct_init_done_i && !running_q)
      || (running_q && (act_window_cycle_q == act_window_run_q - 1'b1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_window_len_q   <= '0;
      act_window_run_q   <= '0;
      act_window_cycle_q <= '0;
      act_count_q        <= '{default: '0};
    end else begin
      act_window_len_q <= act_window_len;
      if (act_window_start) begin
        act_window_run_q   <= act_window_len;
        act_window_cycle_q <= '0;
        act_count_q        <= '{default: '0};
      end else begin
        act_window_cycle_q <= act_window_cycle_q + 1'b1;
        for (int p = 0; p < NUM_PART; p++) begin
          logic [8:0] count;
          count = act_count_q[p];
          for (int lane = LANE_ROW0; lane <= LANE_ROW1; lane++) begin
            if (tc_issue_i[lane].valid && tc_issue_i[lane].cmd == CMD_ACT
                && tc_issue_i[lane].charged && tc_issue_i[lane].part == PART_W'(p)
                && count != '1) begin
              count = count + 1'b1;
            end
          end
          act_count_q[p] <= count;
        end
      end
    end
  end

  logic [NUM_PART-1:0] act_at_limit;

  always_comb begin
    for (int p = 0; p < NUM_PART; p++) begin
      act_at_limit[p] = act_count_q[p] >= 9'(part_cfg_i[p].act_limit);
    end
  end

  for (genvar p = 0; p < NUM_PART; p++) begin : gen_act_limit
    a_act_limited_at_limit :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
        order.act_limited[p] |-> $past(
        act_at_limit[p]
    ));
  end

  // VIRTUAL-TIME CLAMP
  logic [VT_W-1:0] vmin_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vmin_q <= '0;
    end else begin
      vmin_q <= vmin_i;
    end
  end

  for (genvar p = 0; p < NUM_PART; p++) begin : gen_clamp
    logic [VT_W-1:0] offset;

    assign offset = vt_i[p] - vmin_q;

    a_vt_within_span :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
        offset + VT_SPAN <= (VT_SPAN << 1));
  end

  // LAG HOLD
  // The hold in cycle n was decided from the lag minimum of cycle n - 1 and the virtual times
  // of cycle n - 2.
  logic [VT_W-1:0] vt_past_q  [NUM_PART][2];
  logic [VT_W-1:0] lag_vmin_q;
  logic [    15:0] lag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vt_past_q  <= '{default: '{default: '0}};
      lag_vmin_q <= '0;
      lag_q      <= '0;
    end else begin
      for (int p = 0; p < NUM_PART; p++) begin
        vt_past_q[p][0] <= vt_i[p];
        vt_past_q[p][1] <= vt_past_q[p][0];
      end
      lag_vmin_q <= lag_vmin_i;
      lag_q      <= lag_i;
    end
  end

  a_lag_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      |lag_contending_i |-> |(lag_contending_i & ~order.lag_held));

  a_lag_none_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      !(|lag_contending_i) |-> !(|order.lag_held));

  for (genvar p = 0; p < NUM_PART; p++) begin : gen_lag
    logic [VT_W-1:0] offset;

    assign offset = vt_past_q[p][1] - lag_vmin_q;

    a_lag_held_ahead :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
        order.lag_held[p] |-> (lag_q != '0) && !offset[VT_W-1]
            && (64'(offset) > (64'(lag_q) << 12)));

    a_lag_stopped_ahead :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
        order.lag_stopped[p] |-> order.lag_held[p] && (64'(offset) > (64'(lag_q) << 13)));
  end

  // COVERAGE
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) |order.urgent);
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) |order.capped);
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) |order.act_limited);
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) |order.lag_held);
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) |order.lag_stopped);
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      running_q && acct_regs_window_end_o);

endmodule
