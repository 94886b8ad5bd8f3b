// Shadow model of every DRAM timing rule, checked against the issued commands.
module qdc_timing_checker_checker
  import qdc_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    // Only the enable and the timing fields of the configuration are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input qdc_cfg_t        cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic            phy_ready_i,
    input logic            phy_fatal_i,
    input qdc_col_pick_t   sched_col_pick_i,
    input qdc_row_pick_t   sched_row_pick_i[       2],
    input qdc_maint_req_t  ref_tc_maint_i,
    input qdc_issue_t      tc_issue_o      [NUM_LANE],
    input qdc_bank_state_t tc_bank_state_o [NUM_BANK]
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

  // The assertions use the reset as their disable condition.
  /* verilator lint_off SYNCASYNCNET */

  localparam longint NEVER = -(longint'(1) << 40);
  localparam int unsigned BURSTS = 16;  // recent bursts kept for the bus rules
  localparam int unsigned FAW_ACTS = 4;

  // RULES
  typedef enum int unsigned {
    RULE_CMD_BUS,
    RULE_LANE_CMD,
    RULE_OPEN_ROW,
    RULE_ACT_CLOSED,
    RULE_RCD,
    RULE_RAS,
    RULE_RC,
    RULE_RP,
    RULE_RTP,
    RULE_WR_RECOVERY,
    RULE_RRD,
    RULE_FAW,
    RULE_CCD,
    RULE_WTR,
    RULE_RTW,
    RULE_PPD,
    RULE_REF_CLOSED,
    RULE_REF_BUSY,
    RULE_BURST_OVERLAP,
    RULE_RTRS,
    RULE_BANK_STATE,
    NUM_RULES
  } rule_e;

  logic [NUM_RULES-1:0] broken;

  // SHADOW STATE
  longint cycle_q;
  logic carry_q;
  logic open_q[NUM_BANK];
  logic [ROW_W-1:0] row_q[NUM_BANK];
  longint act_q[NUM_BANK];
  longint rd_q[NUM_BANK];
  longint wr_q[NUM_BANK];
  longint pre_q[NUM_BANK];
  longint busy_q[NUM_BANK];
  longint act_hist_q[NUM_RANK][FAW_ACTS];
  longint ppd_q[NUM_RANK];
  longint rd_bg_q[NUM_RANK][NUM_BG];
  longint wr_bg_q[NUM_RANK][NUM_BG];
  logic burst_valid_q[BURSTS];
  longint burst_start_q[BURSTS];
  logic [RANK_W-1:0] burst_rank_q[BURSTS];
  int unsigned burst_head_q;

  logic carry_d;
  logic open_d[NUM_BANK];
  logic [ROW_W-1:0] row_d[NUM_BANK];
  longint act_d[NUM_BANK];
  longint rd_d[NUM_BANK];
  longint wr_d[NUM_BANK];
  longint pre_d[NUM_BANK];
  longint busy_d[NUM_BANK];
  longint act_hist_d[NUM_RANK][FAW_ACTS];
  longint ppd_d[NUM_RANK];
  longint rd_bg_d[NUM_RANK][NUM_BG];
  longint wr_bg_d[NUM_RANK][NUM_BG];
  logic burst_valid_d[BURSTS];
  longint burst_start_d[BURSTS];
  logic [RANK_W-1:0] burst_rank_d[BURSTS];
  int unsigned burst_head_d;

  // TIMING IN DRAM CLOCKS
  longint t_rcd, t_rp, t_ras, t_rc, t_rtp, t_wr_pre, t_rrd_s, t_rrd_l, t_faw;
  longint t_ccd_s, t_ccd_l, t_wtr_s, t_wtr_l, t_rtw, t_ppd, t_rfc, t_rfcsb, t_cl, t_cwl, t_rtrs;

  assign t_rcd = longint'(cfg_i.tim.t_rcd);
  assign t_rp = longint'(cfg_i.tim.t_rp);
  assign t_ras = longint'(cfg_i.tim.t_ras);
  assign t_rc = longint'(cfg_i.tim.t_rc);
  assign t_rtp = longint'(cfg_i.tim.t_rtp);
  assign t_cl = longint'(cfg_i.tim.cl);
  assign t_cwl = longint'(cfg_i.tim.cwl);
  assign t_wr_pre = t_cwl + 8 + longint'(cfg_i.tim.t_wr);
  assign t_rrd_s = longint'(cfg_i.tim.t_rrd_s);
  assign t_rrd_l = longint'(cfg_i.tim.t_rrd_l);
  assign t_faw = longint'(cfg_i.tim.t_faw);
  assign t_ccd_s = longint'(cfg_i.tim.t_ccd_s);
  assign t_ccd_l = longint'(cfg_i.tim.t_ccd_l);
  assign t_wtr_s = t_cwl + 8 + longint'(cfg_i.tim.t_wtr_s);
  assign t_wtr_l = t_cwl + 8 + longint'(cfg_i.tim.t_wtr_l);
  assign t_rtw = longint'(cfg_i.tim.t_rtw);
  assign t_ppd = longint'(cfg_i.tim.t_ppd);
  assign t_rfc = longint'(cfg_i.tim.t_rfc);
  assign t_rfcsb = longint'(cfg_i.tim.t_rfcsb);
  assign t_rtrs = longint'(cfg_i.tim.t_rtrs);

  function automatic logic covers(qdc_cmd_e cmd, logic [BANK_W-1:0] target,
                                  logic [BANK_W-1:0] bank);
    logic [RANK_W-1:0] rank;
    logic [  BG_W-1:0] bg;
    logic [  BA_W-1:0] ba;
    logic [RANK_W-1:0] target_rank;
    logic [  BG_W-1:0] target_bg;
    logic [  BA_W-1:0] target_ba;
    {rank, bg, ba} = bank;
    {target_rank, target_bg, target_ba} = target;
    if (rank != target_rank) begin
      return 1'b0;
    end
    case (cmd)
      CMD_PREAB, CMD_REFAB, CMD_RFMAB: return 1'b1;
      CMD_PRESB, CMD_REFSB, CMD_RFMSB: return ba == target_ba;
      default: return bg == target_bg && ba == target_ba;
    endcase
  endfunction

  // COMMANDS IN CLOCK ORDER
  always_comb begin
    logic [SLOTS-1:0] bus;
    int order[NUM_LANE];
    int issued;
    order = '{default: 0};
    carry_d = 1'b0;
    open_d = open_q;
    row_d = row_q;
    act_d = act_q;
    rd_d = rd_q;
    wr_d = wr_q;
    pre_d = pre_q;
    busy_d = busy_q;
    act_hist_d = act_hist_q;
    ppd_d = ppd_q;
    rd_bg_d = rd_bg_q;
    wr_bg_d = wr_bg_q;
    burst_valid_d = burst_valid_q;
    burst_start_d = burst_start_q;
    burst_rank_d = burst_rank_q;
    burst_head_d = burst_head_q;
    broken = '0;
    bus = {{(SLOTS - 1) {1'b0}}, carry_q};

    // lanes in clock order
    issued = 0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int lane = 0; lane < NUM_LANE; lane++) begin
        if (tc_issue_o[lane].valid && int'(tc_issue_o[lane].slot) == slot) begin
          order[issued] = lane;
          issued++;
        end
      end
    end

    /*verilator unroll_disable*/
    for (int position = 0; position < NUM_LANE; position++) begin
      begin
        // The bookkeeping fields are compared with the picks further down.
        /* verilator lint_off UNUSEDSIGNAL */
        qdc_issue_t issue;
        /* verilator lint_on UNUSEDSIGNAL */
        longint now;
        int lane;
        int slot;
        int bank;
        int rank;
        int bg;
        logic two_clocks;
        lane  = order[position];
        issue = tc_issue_o[lane];
        slot  = int'(issue.slot);
        if (position < issued) begin
          now = cycle_q * SLOTS + longint'(slot);
          bank = int'({issue.rank, issue.bg, issue.ba});
          rank = int'(issue.rank);
          bg = int'(issue.bg);

          // command bus
          two_clocks = issue.cmd inside {CMD_ACT, CMD_RD, CMD_WR};
          broken[RULE_CMD_BUS] |= bus[slot];
          bus[slot] = 1'b1;
          if (two_clocks && slot == SLOTS - 1) begin
            carry_d = 1'b1;
          end else if (two_clocks) begin
            broken[RULE_CMD_BUS] |= bus[slot+1];
            bus[slot+1] = 1'b1;
          end

          // lane and command
          case (lane)
            LANE_COL: broken[RULE_LANE_CMD] |= !(issue.cmd inside {CMD_RD, CMD_WR});
            LANE_ROW0, LANE_ROW1:
            broken[RULE_LANE_CMD] |= !(issue.cmd inside {CMD_ACT, CMD_PRE}) || issue.ap;
            default:
            broken[RULE_LANE_CMD] |=
                issue.cmd inside {CMD_NOP, CMD_ACT, CMD_RD, CMD_WR, CMD_PRE} || issue.ap;
          endcase

          case (issue.cmd)
            CMD_ACT: begin
              broken[RULE_ACT_CLOSED] |= open_d[bank];
              broken[RULE_RC] |= now - act_d[bank] < t_rc;
              broken[RULE_RP] |= now - pre_d[bank] < t_rp;
              broken[RULE_REF_BUSY] |= now < busy_d[bank];
              /*verilator unroll_disable*/
              for (int in_rank = 0; in_rank < BANKS_PER_RANK; in_rank++) begin
                int other;
                other = rank * BANKS_PER_RANK + in_rank;
                if (other != bank) begin
                  broken[RULE_RRD] |=
                      now - act_d[other] < (in_rank / NUM_BA == bg ? t_rrd_l : t_rrd_s);
                end
              end
              broken[RULE_FAW] |= now - act_hist_d[rank][FAW_ACTS-1] < t_faw;
              for (int entry = FAW_ACTS - 1; entry > 0; entry--) begin
                act_hist_d[rank][entry] = act_hist_d[rank][entry-1];
              end
              act_hist_d[rank][0] = now;
              open_d[bank] = 1'b1;
              row_d[bank] = issue.row;
              act_d[bank] = now;
            end

            CMD_RD, CMD_WR: begin
              logic write;
              longint start;
              longint latest_end;
              longint earliest_start;
              logic [RANK_W-1:0] before_rank;
              logic [RANK_W-1:0] after_rank;
              write = issue.cmd == CMD_WR;
              broken[RULE_OPEN_ROW] |= !open_d[bank] || row_d[bank] != issue.row;
              broken[RULE_RCD] |= now - act_d[bank] < t_rcd;
              broken[RULE_REF_BUSY] |= now < busy_d[bank];
              for (int group = 0; group < NUM_BG; group++) begin
                if (write) begin
                  broken[RULE_CCD] |=
                      now - wr_bg_d[rank][group] < (group == bg ? t_ccd_l : t_ccd_s);
                  broken[RULE_RTW] |= now - rd_bg_d[rank][group] < t_rtw;
                end else begin
                  broken[RULE_CCD] |=
                      now - rd_bg_d[rank][group] < (group == bg ? t_ccd_l : t_ccd_s);
                  broken[RULE_WTR] |=
                      now - wr_bg_d[rank][group] < (group == bg ? t_wtr_l : t_wtr_s);
                end
              end

              // data bus: no overlap, tRTRS to the neighbours of another rank
              start = now + (write ? t_cwl : t_cl);
              latest_end = NEVER;
              earliest_start = -NEVER;
              before_rank = '0;
              after_rank = '0;
              /*verilator unroll_disable*/
              for (int entry = 0; entry < BURSTS; entry++) begin
                if (burst_valid_d[entry]) begin
                  broken[RULE_BURST_OVERLAP] |= start < burst_start_d[entry] + 8 &&
                                                burst_start_d[entry] < start + 8;
                  if (burst_start_d[entry] + 8 <= start &&
                      burst_start_d[entry] + 8 > latest_end) begin
                    latest_end  = burst_start_d[entry] + 8;
                    before_rank = burst_rank_d[entry];
                  end
                  if (burst_start_d[entry] >= start + 8 &&
                      burst_start_d[entry] < earliest_start) begin
                    earliest_start = burst_start_d[entry];
                    after_rank = burst_rank_d[entry];
                  end
                end
              end
              broken[RULE_RTRS] |= before_rank != issue.rank && start < latest_end + t_rtrs;
              broken[RULE_RTRS] |= after_rank != issue.rank && earliest_start < start + 8 + t_rtrs;
              burst_valid_d[burst_head_d] = 1'b1;
              burst_start_d[burst_head_d] = start;
              burst_rank_d[burst_head_d] = issue.rank;
              burst_head_d = (burst_head_d + 1) % BURSTS;

              if (write) begin
                wr_d[bank] = now;
                wr_bg_d[rank][bg] = now;
              end else begin
                rd_d[bank] = now;
                rd_bg_d[rank][bg] = now;
              end

              // auto-precharge
              if (issue.ap) begin
                longint precharge;
                precharge = write ? now + t_wr_pre : now + t_rtp;
                if (act_d[bank] + t_ras > precharge) begin
                  precharge = act_d[bank] + t_ras;
                end
                open_d[bank] = 1'b0;
                pre_d[bank]  = precharge;
              end
            end

            CMD_PRE, CMD_PREAB, CMD_PRESB: begin
              broken[RULE_PPD] |= now - ppd_d[rank] < t_ppd;
              ppd_d[rank] = now;
              /*verilator unroll_disable*/
              for (int in_rank = 0; in_rank < BANKS_PER_RANK; in_rank++) begin
                logic [BANK_W-1:0] other;
                other = BANK_W'(rank * BANKS_PER_RANK + in_rank);
                if (covers(issue.cmd, {issue.rank, issue.bg, issue.ba}, other)) begin
                  broken[RULE_RAS] |= now - act_d[other] < t_ras;
                  broken[RULE_RTP] |= now - rd_d[other] < t_rtp;
                  broken[RULE_WR_RECOVERY] |= now - wr_d[other] < t_wr_pre;
                  broken[RULE_REF_BUSY] |= now < busy_d[other];
                  open_d[other] = 1'b0;
                  if (now > pre_d[other]) begin
                    pre_d[other] = now;
                  end
                end
              end
            end

            CMD_REFAB, CMD_REFSB, CMD_RFMAB, CMD_RFMSB: begin
              /*verilator unroll_disable*/
              for (int in_rank = 0; in_rank < BANKS_PER_RANK; in_rank++) begin
                logic [BANK_W-1:0] other;
                other = BANK_W'(rank * BANKS_PER_RANK + in_rank);
                if (covers(issue.cmd, {issue.rank, issue.bg, issue.ba}, other)) begin
                  broken[RULE_REF_CLOSED] |= open_d[other] || now - pre_d[other] < t_rp;
                  broken[RULE_REF_BUSY] |= now < busy_d[other];
                  busy_d[other] = now + (issue.cmd inside {CMD_REFAB, CMD_RFMAB} ? t_rfc : t_rfcsb);
                end
              end
            end

            default: ;
          endcase
        end
      end
    end

    // bank state flops follow the commands shown in the same cycle
    for (int bank = 0; bank < NUM_BANK; bank++) begin
      broken[RULE_BANK_STATE] |= tc_bank_state_o[bank].open != open_d[bank] ||
          (open_d[bank] && tc_bank_state_o[bank].row != row_d[bank]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= 0;
      carry_q <= 1'b0;
      burst_head_q <= 0;
      for (int bank = 0; bank < NUM_BANK; bank++) begin
        open_q[bank] <= 1'b0;
        row_q[bank]  <= '0;
        act_q[bank]  <= NEVER;
        rd_q[bank]   <= NEVER;
        wr_q[bank]   <= NEVER;
        pre_q[bank]  <= NEVER;
        busy_q[bank] <= NEVER;
      end
      for (int rank = 0; rank < NUM_RANK; rank++) begin
        ppd_q[rank] <= NEVER;
        for (int entry = 0; entry < FAW_ACTS; entry++) begin
          act_hist_q[rank][entry] <= NEVER;
        end
        for (int bg = 0; bg < NUM_BG; bg++) begin
          rd_bg_q[rank][bg] <= NEVER;
          wr_bg_q[rank][bg] <= NEVER;
        end
      end
      for (int entry = 0; entry < BURSTS; entry++) begin
        burst_valid_q[entry] <= 1'b0;
        burst_start_q[entry] <= NEVER;
        burst_rank_q[entry]  <= '0;
      end
    end else begin
      cycle_q <= cycle_q + 1;
      carry_q <= carry_d;
      open_q <= open_d;
      row_q <= row_d;
      act_q <= act_d;
      rd_q <= rd_d;
      wr_q <= wr_d;
      pre_q <= pre_d;
      busy_q <= busy_d;
      act_hist_q <= act_hist_d;
      ppd_q <= ppd_d;
      rd_bg_q <= rd_bg_d;
      wr_bg_q <= wr_bg_d;
      burst_valid_q <= burst_valid_d;
      burst_start_q <= burst_start_d;
      burst_rank_q <= burst_rank_d;
      burst_head_q <= burst_head_d;
    end
  end

  // TIMING RULES
  a_cmd_bus :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) !broken[RULE_CMD_BUS])
  else $error("two commands share a DRAM clock");
  a_lane_cmd :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) !broken[RULE_LANE_CMD])
  else $error("command code not allowed on its lane");
  a_open_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) !broken[RULE_OPEN_ROW])
  else $error("RD or WR to a closed bank or another row");
  a_act_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) !broken[RULE_ACT_CLOSED])
  else $error("ACT to an open bank");
  a_rcd :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) !broken[RULE_RCD])
  else $error("tRCD broken");
  a_ras :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) !broken[RULE_RAS])
  else $error("tRAS broken");
  a_rc :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) !broken[RULE_RC])
  else $error("tRC broken");
  a_rp :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) !broken[RULE_RP])
  else $error("tRP broken");
  a_rtp :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) !broken[RULE_RTP])
  else $error("tRTP broken");
  a_wr_recovery :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) !broken[RULE_WR_RECOVERY])
  else $error("write recovery broken");
  a_rrd :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) !broken[RULE_RRD])
  else $error("tRRD broken");
  a_faw :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) !broken[RULE_FAW])
  else $error("tFAW broken");
  a_ccd :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) !broken[RULE_CCD])
  else $error("tCCD broken");
  a_wtr :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) !broken[RULE_WTR])
  else $error("write to read turnaround broken");
  a_rtw :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) !broken[RULE_RTW])
  else $error("tRTW broken");
  a_ppd :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) !broken[RULE_PPD])
  else $error("tPPD broken");
  a_ref_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) !broken[RULE_REF_CLOSED])
  else $error("refresh to a bank not closed for tRP");
  a_ref_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) !broken[RULE_REF_BUSY])
  else $error("command to a bank under refresh");
  a_burst_overlap :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) !broken[RULE_BURST_OVERLAP])
  else $error("data bursts overlap");
  a_rtrs :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) !broken[RULE_RTRS])
  else $error("tRTRS broken");
  a_bank_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) !broken[RULE_BANK_STATE])
  else $error("bank state differs from the issued commands");

  // ISSUE GATE
  logic issue_any;
  logic gate_open;

  always_comb begin
    issue_any = 1'b0;
    for (int lane = 0; lane < NUM_LANE; lane++) begin
      issue_any |= tc_issue_o[lane].valid;
    end
  end
  assign gate_open = cfg_i.enable && !phy_fatal_i && phy_ready_i;

  logic gate_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gate_open_q <= 1'b0;
    end else begin
      gate_open_q <= gate_open;
    end
  end

  a_issue_gate :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) issue_any |-> gate_open_q)
  else $error("command issued while disabled, fatal or PHY not ready");

  // ISSUED COMMANDS COME FROM THE PICKS
  qdc_col_pick_t  col_pick_q;
  qdc_row_pick_t  row_pick_q [2];
  qdc_maint_req_t maint_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_pick_q <= '0;
      row_pick_q[0] <= '0;
      row_pick_q[1] <= '0;
      maint_q <= '0;
    end else begin
      col_pick_q <= sched_col_pick_i;
      row_pick_q[0] <= sched_row_pick_i[0];
      row_pick_q[1] <= sched_row_pick_i[1];
      maint_q <= ref_tc_maint_i;
    end
  end

  a_col_from_pick :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    tc_issue_o[LANE_COL].valid |->
      col_pick_q.valid &&
      tc_issue_o[LANE_COL].write == col_pick_q.write &&
      tc_issue_o[LANE_COL].ap == col_pick_q.ap &&
      {tc_issue_o[LANE_COL].rank, tc_issue_o[LANE_COL].bg, tc_issue_o[LANE_COL].ba} ==
        col_pick_q.bank &&
      tc_issue_o[LANE_COL].row == col_pick_q.row &&
      tc_issue_o[LANE_COL].col == col_pick_q.col &&
      tc_issue_o[LANE_COL].idx == col_pick_q.idx &&
      tc_issue_o[LANE_COL].part == col_pick_q.part &&
      tc_issue_o[LANE_COL].tag == col_pick_q.tag)
  else $error("column issue differs from the column pick");

  // A PRE on the maintenance port goes out on the second row lane in a cycle without a second
  // row pick.
  logic maint_pre_q;

  assign maint_pre_q = maint_q.valid && maint_q.cmd == CMD_PRE && !row_pick_q[1].valid;

  a_maint_pre_on_row_lane :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (tc_issue_o[LANE_ROW1].valid && maint_pre_q) |->
      tc_issue_o[LANE_ROW1].cmd == CMD_PRE &&
      tc_issue_o[LANE_ROW1].rank == maint_q.rank &&
      tc_issue_o[LANE_ROW1].bg == maint_q.bg &&
      tc_issue_o[LANE_ROW1].ba == maint_q.ba)
  else $error("row lane PRE differs from the maintenance request");

  for (genvar lane = 0; lane < 2; lane++) begin : g_row_from_pick
    a_row_from_pick :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      (tc_issue_o[LANE_ROW0+lane].valid && !(lane == 1 && maint_pre_q)) |->
        row_pick_q[lane].valid &&
        (tc_issue_o[LANE_ROW0+lane].cmd == CMD_PRE) == row_pick_q[lane].pre &&
        {tc_issue_o[LANE_ROW0+lane].rank, tc_issue_o[LANE_ROW0+lane].bg,
         tc_issue_o[LANE_ROW0+lane].ba} == row_pick_q[lane].bank &&
        tc_issue_o[LANE_ROW0+lane].row == row_pick_q[lane].row &&
        tc_issue_o[LANE_ROW0+lane].write == row_pick_q[lane].write &&
        tc_issue_o[LANE_ROW0+lane].idx == row_pick_q[lane].idx &&
        tc_issue_o[LANE_ROW0+lane].part == row_pick_q[lane].part &&
        tc_issue_o[LANE_ROW0+lane].charged == row_pick_q[lane].charged)
    else $error("row issue differs from its row pick");
  end

  a_maint_from_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    tc_issue_o[LANE_MAINT].valid |->
      maint_q.valid &&
      tc_issue_o[LANE_MAINT].cmd == maint_q.cmd &&
      tc_issue_o[LANE_MAINT].rank == maint_q.rank &&
      tc_issue_o[LANE_MAINT].bg == maint_q.bg &&
      tc_issue_o[LANE_MAINT].ba == maint_q.ba)
  else $error("maintenance issue differs from the request");

  // A held maintenance request issues once.
  a_maint_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    tc_issue_o[LANE_MAINT].valid |=> !tc_issue_o[LANE_MAINT].valid)
  else $error("maintenance command issued in two cycles in a row");

endmodule
