// Assertions for the refresh unit: maintenance requests, bring-up, block vector and sequence starts.
// Checkers take whole structs and read only the fields their properties need.
/* verilator lint_off UNUSEDSIGNAL */
module qdc_refresh_checker
  import qdc_pkg::*;
#(
    parameter int unsigned NUM_UNIT = NUM_RANK * NUM_BA,
    parameter int unsigned OWED_W   = 5
) (
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input qdc_cfg_t                                   cfg_i,
    input qdc_issue_t                                 tc_issue_i           [NUM_LANE],
    input qdc_bank_state_t                            tc_bank_state_i      [NUM_BANK],
    input qdc_maint_req_t                             ref_tc_maint_o,
    input logic            [NUM_BANK-1:0]             ref_sched_block_o,
    input logic                                       ref_sched_init_done_o,
    // internal state
    input logic            [NUM_UNIT-1:0]             seq_start_i,
    input logic            [NUM_UNIT-1:0]             seq_start_rfm_i,
    input logic            [NUM_UNIT-1:0]             seq_hold_i,
    input logic            [NUM_UNIT-1:0]             unit_queued_i,
    input logic            [NUM_UNIT-1:0]             unit_urgent_i,
    input logic signed     [NUM_UNIT-1:0][OWED_W-1:0] unit_owed_i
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

  function automatic logic all_bank_cmd(input qdc_cmd_e cmd);
    return (cmd == CMD_PREAB) || (cmd == CMD_REFAB) || (cmd == CMD_RFMAB);
  endfunction

  function automatic logic ref_type_cmd(input qdc_cmd_e cmd);
    return (cmd == CMD_REFAB) || (cmd == CMD_REFSB) || (cmd == CMD_RFMAB) || (cmd == CMD_RFMSB);
  endfunction

  function automatic logic [NUM_BANK-1:0] banks_of(
      input logic all_bank, input logic [RANK_W-1:0] rank, input logic [BA_W-1:0] ba);
    logic [NUM_BANK-1:0] banks;
    for (int unsigned bank = 0; bank < NUM_BANK; bank++) begin
      banks[bank] = (bank[BANK_W-1-:RANK_W] == rank) && (all_bank || (bank[BA_W-1:0] == ba));
    end
    return banks;
  endfunction

  qdc_issue_t                maint_issue;
  logic                      maint_event;
  logic                      preab_event;
  logic       [NUM_BANK-1:0] issue_banks;
  logic       [NUM_BANK-1:0] request_banks;

  assign maint_issue = tc_issue_i[LANE_MAINT];
  assign maint_event = maint_issue.valid;
  assign preab_event = maint_event && (maint_issue.cmd == CMD_PREAB);
  assign issue_banks = banks_of(all_bank_cmd(maint_issue.cmd), maint_issue.rank, maint_issue.ba);
  assign request_banks = banks_of(
      all_bank_cmd(ref_tc_maint_o.cmd), ref_tc_maint_o.rank, ref_tc_maint_o.ba
  );

  // MODES SEEN AT ENABLE
  logic enable_q;
  logic same_bank_q;
  logic rfm_all_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q       <= 1'b0;
      same_bank_q    <= 1'b0;
      rfm_all_bank_q <= 1'b0;
    end else begin
      enable_q <= cfg_i.enable;
      if (cfg_i.enable && !enable_q) begin
        same_bank_q    <= cfg_i.refresh.same_bank;
        rfm_all_bank_q <= cfg_i.refresh.rfm_all_bank;
      end
    end
  end

  // PRECHARGES SEEN DURING INIT
  logic [NUM_RANK-1:0] init_pre_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_pre_seen_q <= '0;
    end else begin
      if (!cfg_i.enable) begin
        init_pre_seen_q <= '0;
      end else if (preab_event && !ref_sched_init_done_o) begin
        init_pre_seen_q[maint_issue.rank] <= 1'b1;
      end
    end
  end

  // MAINTENANCE REQUEST
  // The command shown in cycle n + 1 is the request of cycle n.
  qdc_maint_req_t sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
    end else begin
      sent_q <= ref_tc_maint_o;
    end
  end

  a_issue_was_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    maint_event |-> sent_q.valid && (sent_q.cmd == maint_issue.cmd) &&
        (sent_q.rank == maint_issue.rank) && (sent_q.ba == maint_issue.ba));

  // The request is still visible in the cycle after its issue; issuing it again there is a bug.
  a_no_repeat_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    maint_event |=> !(maint_event && (maint_issue.cmd == $past(
      maint_issue.cmd
  )) && (maint_issue.rank == $past(
      maint_issue.rank
  ))));

  a_request_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    ref_tc_maint_o.valid |-> (ref_tc_maint_o.cmd inside {CMD_PREAB, CMD_PRESB, CMD_REFAB,
                                                         CMD_REFSB, CMD_RFMAB, CMD_RFMSB}));

  a_request_bank_group_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    ref_tc_maint_o.valid |-> (ref_tc_maint_o.bg == '0));

  a_single_rank :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (ref_tc_maint_o.valid && !cfg_i.map.two_ranks) |-> (ref_tc_maint_o.rank == '0));

  // REFRESH MODE
  a_refresh_mode :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (ref_tc_maint_o.valid && cfg_i.enable && enable_q) |->
        ((ref_tc_maint_o.cmd != CMD_REFAB) || !same_bank_q) &&
        ((ref_tc_maint_o.cmd != CMD_REFSB) || same_bank_q) &&
        ((ref_tc_maint_o.cmd != CMD_RFMAB) || rfm_all_bank_q) &&
        ((ref_tc_maint_o.cmd != CMD_RFMSB) || !rfm_all_bank_q));

  // After bring-up a precharge is asked for only while one of its banks is open, and a refresh or
  // RFM only once all of them are closed, as the bank state showed in the cycle it was formed.
  logic [NUM_BANK-1:0] bank_open;
  logic [NUM_BANK-1:0] bank_open_q;

  always_comb begin
    for (int unsigned bank = 0; bank < NUM_BANK; bank++) begin
      bank_open[bank] = tc_bank_state_i[bank].open;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_open_q <= '0;
    end else begin
      bank_open_q <= bank_open;
    end
  end

  a_precharge_of_open_banks :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (ref_tc_maint_o.valid && ref_sched_init_done_o && !ref_type_cmd(
      ref_tc_maint_o.cmd
  )) |-> ((bank_open_q & request_banks) != '0));

  a_refresh_of_closed_banks :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (ref_tc_maint_o.valid && ref_type_cmd(
      ref_tc_maint_o.cmd
  )) |-> ((bank_open_q & request_banks) == '0));

  // BLOCK AROUND REFRESH AND RFM
  a_refresh_blocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (maint_event && ref_type_cmd(
      maint_issue.cmd
  )) |-> ((ref_sched_block_o & issue_banks) == issue_banks));

  a_request_blocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (ref_tc_maint_o.valid && ref_sched_init_done_o) |->
        ((ref_sched_block_o & request_banks) == request_banks));

  // An urgent unit is blocked from the next cycle until its refresh shows on tc_issue.
  for (genvar unit = 0; unit < NUM_UNIT; unit++) begin : gen_urgent
    localparam logic [RANK_W-1:0] RANK = RANK_W'(unit >> BA_W);
    localparam logic [BA_W-1:0] BA = BA_W'(unit);
    logic [NUM_BANK-1:0] unit_banks;
    logic                unit_refreshed;

    assign unit_banks = banks_of(!same_bank_q, RANK, BA);
    assign unit_refreshed = maint_event && (maint_issue.rank == RANK) &&
        (maint_issue.cmd == (same_bank_q ? CMD_REFSB : CMD_REFAB)) &&
        (!same_bank_q || (maint_issue.ba == BA));

    a_urgent_blocked :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      (unit_urgent_i[unit] && !unit_refreshed && ref_sched_init_done_o) |=>
          !ref_sched_init_done_o || ((ref_sched_block_o & unit_banks) == unit_banks));
  end

  // SEQUENCE STARTS
  // A refresh that is not urgent starts only on a unit with nothing queued, or with its count at
  // the budget, and within the pull-in limit. An RFM never starts on a unit whose refresh is
  // urgent.
  logic signed [OWED_W-1:0] pull_in_floor;
  logic signed [OWED_W-1:0] postpone_limit;

  assign pull_in_floor  = -$signed({2'b00, cfg_i.refresh.pullin_max});
  assign postpone_limit = $signed({2'b00, cfg_i.refresh.postpone_max});

  for (genvar unit = 0; unit < NUM_UNIT; unit++) begin : gen_start
    a_postponed_while_queued :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      (seq_start_i[unit] && !seq_start_rfm_i[unit]) |->
          unit_urgent_i[unit] || !unit_queued_i[unit] ||
          ($signed(
        unit_owed_i[unit]
    ) == postpone_limit));

    a_pull_in_limit :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      (seq_start_i[unit] && !seq_start_rfm_i[unit]) |->
          ($signed(
        unit_owed_i[unit]
    ) > pull_in_floor));

    a_urgent_first :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      (seq_start_i[unit] && seq_start_rfm_i[unit]) |-> !unit_urgent_i[unit]);
  end

  // Same-bank mode never blocks a whole rank for one bank set.
  for (genvar rank = 0; rank < NUM_RANK; rank++) begin : gen_rank
    a_no_rank_block_same_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      (same_bank_q && !rfm_all_bank_q && enable_q &&
       ((ref_sched_block_o & banks_of(
        1'b1, RANK_W'(rank), '0
    )) == banks_of(
        1'b1, RANK_W'(rank), '0
    ))) |-> ((unit_urgent_i[NUM_BA*rank+:NUM_BA] | seq_hold_i[NUM_BA*rank+:NUM_BA]) == '1));
  end

  // INIT ORDER
  a_init_only_preab :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (ref_tc_maint_o.valid && !ref_sched_init_done_o) |-> (ref_tc_maint_o.cmd == CMD_PREAB));

  a_init_rank_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (preab_event && !ref_sched_init_done_o && (maint_issue.rank != '0)) |-> init_pre_seen_q[0]);

  a_init_done_after_precharge :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) $rose(
      ref_sched_init_done_o
  ) |-> init_pre_seen_q[0] && (init_pre_seen_q[1] || !cfg_i.map.two_ranks));

  a_no_block_before_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    !ref_sched_init_done_o |-> (ref_sched_block_o == '0));

  // COVER POINTS
  c_refresh_urgent :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) unit_urgent_i != '0);

  c_refresh_postponed :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    seq_start_i[0] && !seq_start_rfm_i[0] && ($signed(
      unit_owed_i[0]
  ) > 1));

  c_refresh_pulled_in :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    seq_start_i[0] && !seq_start_rfm_i[0] && ($signed(
      unit_owed_i[0]
  ) < 0));

  c_rfm :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (seq_start_i & seq_start_rfm_i) != '0);

  c_sequences_overlap :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) $countones(seq_hold_i) > 1);

endmodule
/* verilator lint_on UNUSEDSIGNAL */
