// Timing checker: S2 slot assignment and legality of the picks, S3 issue flops.
module qdc_timing_checker
  import qdc_pkg::*;
  import qdc_tc_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    // Only the enable and the timing fields of the configuration are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  qdc_cfg_t        cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            phy_ready_i,
    input  logic            phy_fatal_i,
    input  qdc_col_pick_t   sched_col_pick_i,
    input  qdc_row_pick_t   sched_row_pick_i[       2],
    input  qdc_maint_req_t  ref_tc_maint_i,
    output qdc_issue_t      tc_issue_o      [NUM_LANE],
    output qdc_bank_state_t tc_bank_state_o [NUM_BANK]
);

  localparam int unsigned ROW_LANES = 2;

  // CONFIGURATION
  // Timing registers change only while the controller is disabled, so the
  // derived offsets are captured then and held.
  logic enable_q;
  tc_delay_t delay_q;
  tc_delay_t delay_d;
  logic pick_gate_s2;

  always_comb begin
    delay_d.rcd = offset_of(cfg_i.tim.t_rcd) - offset_t'(SLOTS);
    delay_d.rp = offset_of(cfg_i.tim.t_rp) - offset_t'(SLOTS);
    delay_d.ras = offset_of(cfg_i.tim.t_ras) - offset_t'(SLOTS);
    delay_d.rc = offset_of(cfg_i.tim.t_rc) - offset_t'(SLOTS);
    delay_d.rtp = offset_of(cfg_i.tim.t_rtp) - offset_t'(SLOTS);
    delay_d.wr_to_pre = offset_of(cfg_i.tim.cwl) + offset_of(cfg_i.tim.t_wr);
    delay_d.rrd_s = offset_of(cfg_i.tim.t_rrd_s) - offset_t'(SLOTS);
    delay_d.rrd_l = offset_of(cfg_i.tim.t_rrd_l) - offset_t'(SLOTS);
    delay_d.faw = offset_of(cfg_i.tim.t_faw) - offset_t'(SLOTS);
    delay_d.ccd_s = offset_of(cfg_i.tim.t_ccd_s) - offset_t'(SLOTS);
    delay_d.ccd_l = offset_of(cfg_i.tim.t_ccd_l) - offset_t'(SLOTS);
    delay_d.wr_to_rd_s = offset_of(cfg_i.tim.cwl) + offset_of(cfg_i.tim.t_wtr_s);
    delay_d.wr_to_rd_l = offset_of(cfg_i.tim.cwl) + offset_of(cfg_i.tim.t_wtr_l);
    delay_d.rtw = offset_of(cfg_i.tim.t_rtw) - offset_t'(SLOTS);
    delay_d.ppd = offset_of(cfg_i.tim.t_ppd) - offset_t'(SLOTS);
    delay_d.rfc = long_offset_of(cfg_i.tim.t_rfc) - offset_t'(SLOTS);
    delay_d.rfcsb = long_offset_of(cfg_i.tim.t_rfcsb) - offset_t'(SLOTS);
    delay_d.ras_rp = offset_of(cfg_i.tim.t_ras) + offset_of(cfg_i.tim.t_rp) - offset_t'(SLOTS);
    delay_d.rtp_rp = offset_of(cfg_i.tim.t_rtp) + offset_of(cfg_i.tim.t_rp) - offset_t'(SLOTS);
    delay_d.wr_rp = offset_of(cfg_i.tim.cwl) + offset_of(cfg_i.tim.t_wr) +
        offset_of(cfg_i.tim.t_rp);
    delay_d.rd_to_wr_bus = offset_of(cfg_i.tim.cl) - offset_of(cfg_i.tim.cwl);
    delay_d.wr_to_rd_bus = offset_of(cfg_i.tim.cwl) - offset_of(cfg_i.tim.cl);
    delay_d.rd_to_wr_bus_rank = delay_d.rd_to_wr_bus + offset_of(cfg_i.tim.t_rtrs);
    delay_d.wr_to_rd_bus_rank = delay_d.wr_to_rd_bus + offset_of(cfg_i.tim.t_rtrs);
    delay_d.rtrs = offset_of(cfg_i.tim.t_rtrs);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_q <= '0;
    end else if (!cfg_i.enable) begin
      delay_q <= delay_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= cfg_i.enable;
    end
  end

  // The PHY takes a command in cycle n only if phy_ready was high in n-1.
  // Commands chosen here leave the S3 flops in the next cycle, so the current
  // phy_ready is the one that counts. It gates the chosen slots at the end of
  // S2 (ISSUE GATE below), not the picks: a low phy_ready drops every lane
  // alike, so the slot choice needs it nowhere, and the late input passes one
  // gate before the bank machines and timers.
  assign pick_gate_s2 = enable_q && cfg_i.enable && !phy_fatal_i;

  // SAME-CYCLE SPACING MASKS
  // Slots at least tPPD or tRRD after each slot, registered from the held
  // offsets so they are constants to the issue logic.
  slot_mask_t ppd_after  [SLOTS];
  slot_mask_t rrd_s_after[SLOTS];
  slot_mask_t rrd_l_after[SLOTS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int first = 0; first < SLOTS; first++) begin
        ppd_after[first]   <= '0;
        rrd_s_after[first] <= '0;
        rrd_l_after[first] <= '0;
      end
    end else begin
      for (int first = 0; first < SLOTS; first++) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          ppd_after[first][slot]   <= offset_t'(slot - first) >= delay_q.ppd + offset_t'(SLOTS);
          rrd_s_after[first][slot] <= offset_t'(slot - first) >= delay_q.rrd_s + offset_t'(SLOTS);
          rrd_l_after[first][slot] <= offset_t'(slot - first) >= delay_q.rrd_l + offset_t'(SLOTS);
        end
      end
    end
  end

  // BANK MACHINE VIEW
  logic bank_open[NUM_BANK];
  logic [ROW_W-1:0] bank_row[NUM_BANK];
  logic [CODE_W-1:0] bank_act_code[NUM_BANK];
  logic [CODE_W-1:0] bank_pre_code[NUM_BANK];
  logic [CODE_W-1:0] bank_cas_code[NUM_BANK];
  logic [TIMER_W-1:0] bank_act_decay[NUM_BANK];
  logic [CODE_W-1:0] bank_act_decay_code[NUM_BANK];
  logic [TIMER_W-1:0] bank_pre_decay[NUM_BANK];
  logic [CODE_W-1:0] bank_pre_decay_code[NUM_BANK];
  logic [TIMER_W-1:0] bank_reopen_decay[NUM_BANK];
  logic [CODE_W-1:0] bank_reopen_decay_code[NUM_BANK];
  logic bank_open_next[NUM_BANK];
  logic [CODE_W-1:0] bank_act_code_next[NUM_BANK];
  logic [CODE_W-1:0] bank_pre_code_next[NUM_BANK];
  logic [CODE_W-1:0] bank_ref_code_next[NUM_BANK];

  // RANK AND BUS TIMER VIEW
  logic [CODE_W-1:0] rank_bg_act_code[NUM_RANK][NUM_BG];
  logic [CODE_W-1:0] rank_bg_rd_code[NUM_RANK][NUM_BG];
  logic [CODE_W-1:0] rank_bg_wr_code[NUM_RANK][NUM_BG];
  logic [CODE_W-1:0] rank_act_code[NUM_RANK];
  logic [CODE_W-1:0] rank_faw_code[NUM_RANK][2];
  logic [CODE_W-1:0] rank_rd_code[NUM_RANK];
  logic [CODE_W-1:0] rank_wr_code[NUM_RANK];
  logic [CODE_W-1:0] rank_ppd_code[NUM_RANK];
  logic [CODE_W-1:0] rank_busy_code[NUM_RANK];
  logic [CODE_W-1:0] rank_bank_set_code[NUM_RANK][NUM_BA];
  logic [CODE_W-1:0] bus_rd_code[NUM_RANK];
  logic [CODE_W-1:0] bus_wr_code[NUM_RANK];

  // MAINTENANCE PICK
  qdc_maint_req_t maint;
  logic maint_pre_type;
  logic maint_ref_type;
  logic maint_all_bank;
  logic maint_bank_set;
  logic [NUM_BANK-1:0] maint_cover;
  logic maint_conflict;
  logic maint_closed;
  logic maint_single_pre;
  logic maint_issued_q;
  logic maint_eligible_s2;
  slot_mask_t maint_allowed_s2;

  logic [BANK_W-1:0] maint_target;

  assign maint = ref_tc_maint_i;
  assign maint_target = {maint.rank, maint.bg, maint.ba};
  assign maint_pre_type = maint.cmd inside {CMD_PRE, CMD_PREAB, CMD_PRESB};
  assign maint_ref_type = maint.cmd inside {CMD_REFAB, CMD_REFSB, CMD_RFMAB, CMD_RFMSB};
  assign maint_all_bank = maint.cmd inside {CMD_PREAB, CMD_REFAB, CMD_RFMAB};
  assign maint_bank_set = maint.cmd inside {CMD_PRESB, CMD_REFSB, CMD_RFMSB};

  // A maintenance command yields to a column command or ACT on its banks in
  // the same cycle. The request seen in the cycle after an issue is the one
  // that issued, because the refresh unit sees tc_issue only then.
  function automatic logic maint_covers(logic [BANK_W-1:0] target, logic all_bank, logic bank_set,
                                        logic [BANK_W-1:0] bank);
    logic [RANK_W-1:0] rank;
    logic [  BG_W-1:0] bg;
    logic [  BA_W-1:0] ba;
    logic [RANK_W-1:0] target_rank;
    logic [  BG_W-1:0] target_bg;
    logic [  BA_W-1:0] target_ba;
    {rank, bg, ba} = bank;
    {target_rank, target_bg, target_ba} = target;
    return target_rank == rank && (all_bank || (target_ba == ba && (bank_set || target_bg == bg)));
  endfunction

  for (genvar bank = 0; bank < NUM_BANK; bank++) begin : g_maint_cover
    assign maint_cover[bank] = maint_covers(
        maint_target, maint_all_bank, maint_bank_set, BANK_W'(bank)
    );
  end

  always_comb begin
    maint_conflict = sched_col_pick_i.valid &&
        maint_covers(maint_target, maint_all_bank, maint_bank_set, sched_col_pick_i.bank);
    for (int lane = 0; lane < ROW_LANES; lane++) begin
      maint_conflict |= sched_row_pick_i[lane].valid && !sched_row_pick_i[lane].pre &&
          maint_covers(maint_target, maint_all_bank, maint_bank_set, sched_row_pick_i[lane].bank);
    end
  end

  // MAINTENANCE VIEW, ONE CYCLE AHEAD
  // For every rank and bank set, the slots at which all its banks could take a
  // PRE or a refresh in the next cycle come from the bank timers as this cycle's
  // commands leave them and are registered, which keeps the 32-bank reduction
  // out of the issue path.
  slot_mask_t set_pre_ahead_q[NUM_RANK][NUM_BA];
  slot_mask_t set_ref_ahead_q[NUM_RANK][NUM_BA];
  logic set_closed_q[NUM_RANK][NUM_BA];
  slot_mask_t rank_pre_ahead_q[NUM_RANK];
  slot_mask_t rank_ref_ahead_q[NUM_RANK];
  logic rank_closed_q[NUM_RANK];

  for (genvar rank = 0; rank < NUM_RANK; rank++) begin : g_ahead
    slot_mask_t set_pre_ahead_d[NUM_BA];
    slot_mask_t set_ref_ahead_d[NUM_BA];
    logic set_closed_d[NUM_BA];
    slot_mask_t rank_pre_ahead_d;
    slot_mask_t rank_ref_ahead_d;
    logic rank_closed_d;

    always_comb begin
      rank_pre_ahead_d = '1;
      rank_ref_ahead_d = '1;
      rank_closed_d = 1'b1;
      for (int ba = 0; ba < NUM_BA; ba++) begin
        set_pre_ahead_d[ba] = '1;
        set_ref_ahead_d[ba] = '1;
        set_closed_d[ba] = 1'b1;
        for (int bg = 0; bg < NUM_BG; bg++) begin
          set_pre_ahead_d[ba] &= allowed_slots(
              bank_pre_code_next[{RANK_W'(rank), BG_W'(bg), BA_W'(ba)}]
          );
          set_ref_ahead_d[ba] &= allowed_slots(
              bank_ref_code_next[{RANK_W'(rank), BG_W'(bg), BA_W'(ba)}]
          );
          set_closed_d[ba] &= !bank_open_next[{RANK_W'(rank), BG_W'(bg), BA_W'(ba)}];
        end
        rank_pre_ahead_d &= set_pre_ahead_d[ba];
        rank_ref_ahead_d &= set_ref_ahead_d[ba];
        rank_closed_d &= set_closed_d[ba];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rank_pre_ahead_q[rank] <= '0;
        rank_ref_ahead_q[rank] <= '0;
        rank_closed_q[rank] <= 1'b0;
        for (int ba = 0; ba < NUM_BA; ba++) begin
          set_pre_ahead_q[rank][ba] <= '0;
          set_ref_ahead_q[rank][ba] <= '0;
          set_closed_q[rank][ba] <= 1'b0;
        end
      end else begin
        rank_pre_ahead_q[rank] <= rank_pre_ahead_d;
        rank_ref_ahead_q[rank] <= rank_ref_ahead_d;
        rank_closed_q[rank] <= rank_closed_d;
        for (int ba = 0; ba < NUM_BA; ba++) begin
          set_pre_ahead_q[rank][ba] <= set_pre_ahead_d[ba];
          set_ref_ahead_q[rank][ba] <= set_ref_ahead_d[ba];
          set_closed_q[rank][ba] <= set_closed_d[ba];
        end
      end
    end
  end

  always_comb begin
    maint_allowed_s2 = allowed_slots(rank_busy_code[maint.rank]);
    if (maint_all_bank) begin
      maint_allowed_s2 &= maint_pre_type ? rank_pre_ahead_q[maint.rank] :
                                           rank_ref_ahead_q[maint.rank];
      for (int ba = 0; ba < NUM_BA; ba++) begin
        maint_allowed_s2 &= allowed_slots(rank_bank_set_code[maint.rank][ba]);
      end
    end else if (maint_bank_set) begin
      maint_allowed_s2 &= maint_pre_type ? set_pre_ahead_q[maint.rank][maint.ba] :
                                           set_ref_ahead_q[maint.rank][maint.ba];
      maint_allowed_s2 &= allowed_slots(rank_bank_set_code[maint.rank][maint.ba]);
    end else begin
      maint_allowed_s2 &= allowed_slots(bank_pre_code[{maint.rank, maint.bg, maint.ba}]);
      maint_allowed_s2 &= allowed_slots(rank_bank_set_code[maint.rank][maint.ba]);
    end
    if (maint_pre_type) begin
      maint_allowed_s2 &= allowed_slots(rank_ppd_code[maint.rank]);
    end
  end

  assign maint_closed = maint_all_bank ? rank_closed_q[maint.rank] :
                                         set_closed_q[maint.rank][maint.ba];
  // A single-bank PRE goes out on the second row lane, so it waits for a cycle
  // without a second row pick.
  assign maint_single_pre = maint.cmd == CMD_PRE;
  assign maint_eligible_s2 = maint.valid && (maint_pre_type || maint_ref_type) && pick_gate_s2 &&
                             !maint_conflict && !maint_issued_q &&
                             !(maint_single_pre && sched_row_pick_i[1].valid) &&
                             (maint_closed || !maint_ref_type);

  // COLUMN PICK
  qdc_col_pick_t col;
  logic [RANK_W-1:0] col_rank;
  logic [BG_W-1:0] col_bg;
  logic [BA_W-1:0] col_ba;
  logic col_eligible_s2;
  slot_mask_t col_allowed_s2;

  assign col = sched_col_pick_i;
  assign {col_rank, col_bg, col_ba} = col.bank;
  assign col_eligible_s2 = col.valid && pick_gate_s2 && bank_open[col.bank] &&
                           bank_row[col.bank] == col.row;
  always_comb begin
    col_allowed_s2 = allowed_slots(bank_cas_code[col.bank]);
    if (col.write) begin
      col_allowed_s2 &= allowed_slots(rank_bg_wr_code[col_rank][col_bg]);
      col_allowed_s2 &= allowed_slots(rank_wr_code[col_rank]);
      col_allowed_s2 &= allowed_slots(bus_wr_code[col_rank]);
    end else begin
      col_allowed_s2 &= allowed_slots(rank_bg_rd_code[col_rank][col_bg]);
      col_allowed_s2 &= allowed_slots(rank_rd_code[col_rank]);
      col_allowed_s2 &= allowed_slots(bus_rd_code[col_rank]);
    end
    col_allowed_s2 &= allowed_slots(rank_busy_code[col_rank]);
    col_allowed_s2 &= allowed_slots(rank_bank_set_code[col_rank][col_ba]);
  end

  // ROW PICKS
  qdc_row_pick_t row[ROW_LANES];
  logic [RANK_W-1:0] row_rank[ROW_LANES];
  logic [BG_W-1:0] row_bg[ROW_LANES];
  logic [BA_W-1:0] row_ba[ROW_LANES];
  logic row_act[ROW_LANES];
  logic row_eligible_s2[ROW_LANES];
  slot_mask_t row_allowed_s2[ROW_LANES];
  slot_mask_t row_faw_first_s2[ROW_LANES];
  slot_mask_t row_faw_second_s2[ROW_LANES];

  for (genvar lane = 0; lane < ROW_LANES; lane++) begin : g_row_pick
    logic state_ok;
    logic col_conflict;
    logic maint_overlap;
    logic same_bank;

    assign row[lane] = sched_row_pick_i[lane];
    assign {row_rank[lane], row_bg[lane], row_ba[lane]} = row[lane].bank;
    assign row_act[lane] = !row[lane].pre;

    // A PRE names the row it closes, and a pick made on stale state is dropped.
    assign state_ok = row[lane].pre ?
        bank_open[row[lane].bank] && bank_row[row[lane].bank] == row[lane].row :
        !bank_open[row[lane].bank];
    assign col_conflict = row[lane].pre && col.valid && col.bank == row[lane].bank;
    assign maint_overlap = row[lane].pre && maint.valid && maint_pre_type && maint_covers(
        maint_target, maint_all_bank, maint_bank_set, row[lane].bank
    );
    if (lane == 0) begin : g_first
      assign same_bank = 1'b0;
    end else begin : g_second
      assign same_bank = row[0].valid && row[0].bank == row[lane].bank;
    end
    assign row_eligible_s2[lane] = row[lane].valid && pick_gate_s2 && state_ok && !col_conflict &&
                                   !maint_overlap && !same_bank;

    always_comb begin
      row_allowed_s2[lane] = allowed_slots(rank_busy_code[row_rank[lane]]);
      row_allowed_s2[lane] &= allowed_slots(rank_bank_set_code[row_rank[lane]][row_ba[lane]]);
      row_faw_first_s2[lane]  = '1;
      row_faw_second_s2[lane] = '1;
      if (row[lane].pre) begin
        row_allowed_s2[lane] &= allowed_slots(bank_pre_code[row[lane].bank]);
        row_allowed_s2[lane] &= allowed_slots(rank_ppd_code[row_rank[lane]]);
      end else begin
        row_allowed_s2[lane] &= allowed_slots(bank_act_code[row[lane].bank]);
        row_allowed_s2[lane] &= allowed_slots(rank_bg_act_code[row_rank[lane]][row_bg[lane]]);
        row_allowed_s2[lane] &= allowed_slots(rank_act_code[row_rank[lane]]);
        row_faw_first_s2[lane]  = allowed_slots(rank_faw_code[row_rank[lane]][0]);
        row_faw_second_s2[lane] = allowed_slots(rank_faw_code[row_rank[lane]][1]);
      end
    end
  end

  // COMMAND BUS
  // Lanes take the first free slot in the order maintenance, column, row 0,
  // row 1. A pick with no free slot left in the cycle is dropped.
  localparam int unsigned OUTCOMES = SLOTS + 1;  // a slot, or no command at index SLOTS

  logic carry_busy_q;
  slot_mask_t busy_start;
  // Slots chosen before phy_ready (_pick) and after it (_s2)
  slot_mask_t maint_pick_slot;
  slot_mask_t col_pick_slot;
  slot_mask_t row_pick_slot[ROW_LANES];
  logic maint_pick;
  logic col_pick;
  slot_mask_t maint_slot_s2;
  slot_mask_t col_slot_s2;
  slot_mask_t row_slot_s2[ROW_LANES];
  logic maint_issue_s2;
  logic col_issue_s2;
  logic row_issue_s2[ROW_LANES];
  slot_mask_t busy_after_maint;
  logic carry_busy_d;

  slot_mask_t maint_candidates;
  slot_mask_t col_candidates;

  assign busy_start = {{(SLOTS - 1) {1'b0}}, carry_busy_q};
  assign maint_candidates = maint_allowed_s2 & ~busy_start & {SLOTS{maint_eligible_s2}};
  assign maint_pick_slot = first_slot(maint_candidates);
  assign maint_pick = |maint_candidates;
  assign busy_after_maint = busy_start | maint_pick_slot;

  assign col_candidates = col_allowed_s2 & fitting_slots(
      busy_after_maint, 1'b1
  ) & {SLOTS{col_eligible_s2}};
  assign col_pick_slot = first_slot(col_candidates);
  assign col_pick = |col_candidates;

  // SAME-RANK ORDER OF ROW COMMANDS
  // A row PRE follows a maintenance PRE-type command of its rank by tPPD, and a
  // second row command of a rank follows the first by tRRD (two ACTs, the
  // second one held to the second-oldest ACT of the window) or by tPPD (two
  // PREs). Keeping this order fixes which command loads the rank timers.
  slot_mask_t row_maint_rule[ROW_LANES];
  slot_mask_t row0_base;
  slot_mask_t row1_base;
  slot_mask_t row1_pair_rule[ OUTCOMES];

  for (genvar lane = 0; lane < ROW_LANES; lane++) begin : g_maint_rule
    logic maint_near;
    slot_mask_t after_maint;

    always_comb begin
      after_maint = '0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        after_maint |= maint_pick_slot[slot] ? ppd_after[slot] : '0;
      end
    end

    assign maint_near = maint_pick && maint_pre_type && row[lane].pre &&
                        maint.rank == row_rank[lane];
    assign row_maint_rule[lane] = maint_near ? after_maint : '1;
  end

  assign row0_base = row_allowed_s2[0] & row_faw_first_s2[0] & row_maint_rule[0] &
                     {SLOTS{row_eligible_s2[0]}};
  assign row1_base = row_allowed_s2[1] & row_maint_rule[1] & {SLOTS{row_eligible_s2[1]}};

  always_comb begin
    logic same_rank;
    same_rank = row_rank[0] == row_rank[1];
    row1_pair_rule[SLOTS] = row_faw_first_s2[1];
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (same_rank && row_act[0] && row_act[1]) begin
        row1_pair_rule[slot] = row_faw_second_s2[1] &
            (row_bg[0] == row_bg[1] ? rrd_l_after[slot] : rrd_s_after[slot]);
      end else if (same_rank && !row_act[0] && !row_act[1]) begin
        row1_pair_rule[slot] = ppd_after[slot];
      end else begin
        row1_pair_rule[slot] = row_faw_first_s2[1];
      end
    end
  end

  // ROW LANE OUTCOMES
  // Row 0 is formed for every outcome of the column lane and row 1 for every
  // pair of outcomes of the column lane and row 0. The chosen slots then only
  // pass through two small selects, which keeps the lanes from adding up in
  // series.
  slot_mask_t row0_option[OUTCOMES];
  slot_mask_t row1_option[OUTCOMES][OUTCOMES];
  logic [OUTCOMES-1:0] col_outcome;
  logic [OUTCOMES-1:0] row0_outcome;
  slot_mask_t row1_by_row0[OUTCOMES];
  slot_mask_t row0_pick_slot;
  slot_mask_t row1_pick_slot;

  always_comb begin
    for (int col_choice = 0; col_choice < OUTCOMES; col_choice++) begin
      slot_mask_t busy_col;
      busy_col = busy_after_maint |
          occupied_slots(SLOTS'(col_choice < SLOTS ? 1 << col_choice : 0), 1'b1);
      row0_option[col_choice] = first_slot(row0_base & fitting_slots(busy_col, row_act[0]));
      for (int row0_choice = 0; row0_choice < OUTCOMES; row0_choice++) begin
        slot_mask_t busy_row0;
        busy_row0 = busy_col |
            occupied_slots(SLOTS'(row0_choice < SLOTS ? 1 << row0_choice : 0), row_act[0]);
        row1_option[col_choice][row0_choice] = first_slot(
            row1_base & row1_pair_rule[row0_choice] & fitting_slots(busy_row0, row_act[1]));
      end
    end
  end

  assign col_outcome = {!col_pick, col_pick_slot};

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      logic [OUTCOMES-1:0] terms;
      for (int col_choice = 0; col_choice < OUTCOMES; col_choice++) begin
        terms[col_choice] = col_outcome[col_choice] && row0_option[col_choice][slot];
      end
      row0_pick_slot[slot] = |terms;
      for (int row0_choice = 0; row0_choice < OUTCOMES; row0_choice++) begin
        for (int col_choice = 0; col_choice < OUTCOMES; col_choice++) begin
          terms[col_choice] = col_outcome[col_choice] && row1_option[col_choice][row0_choice][slot];
        end
        row1_by_row0[row0_choice][slot] = |terms;
      end
    end
  end

  assign row0_outcome = {!(|row0_pick_slot), row0_pick_slot};

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      logic [OUTCOMES-1:0] terms;
      for (int row0_choice = 0; row0_choice < OUTCOMES; row0_choice++) begin
        terms[row0_choice] = row0_outcome[row0_choice] && row1_by_row0[row0_choice][slot];
      end
      row1_pick_slot[slot] = |terms;
    end
  end

  assign row_pick_slot[0] = row0_pick_slot;
  assign row_pick_slot[1] = row1_pick_slot;

  // ISSUE GATE
  // Everything that changes state or leaves for the PHY takes the gated
  // slots. The timer values loaded with them take the picks, which equal the
  // gated slots whenever a load happens.
  assign maint_slot_s2 = maint_pick_slot & {SLOTS{phy_ready_i}};
  assign maint_issue_s2 = maint_pick && phy_ready_i;
  assign col_slot_s2 = col_pick_slot & {SLOTS{phy_ready_i}};
  assign col_issue_s2 = col_pick && phy_ready_i;
  for (genvar lane = 0; lane < ROW_LANES; lane++) begin : g_row_gate
    assign row_slot_s2[lane] = row_pick_slot[lane] & {SLOTS{phy_ready_i}};
    assign row_issue_s2[lane] = |row_pick_slot[lane] && phy_ready_i;
  end

  assign carry_busy_d = col_slot_s2[SLOTS-1] || (row_act[0] && row_slot_s2[0][SLOTS-1]) ||
                        (row_act[1] && row_slot_s2[1][SLOTS-1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_busy_q   <= 1'b0;
      maint_issued_q <= 1'b0;
    end else begin
      carry_busy_q   <= carry_busy_d;
      maint_issued_q <= maint_issue_s2;
    end
  end

  // LANE TIMER LOADS
  // Each lane touches one bank, so its timer values are formed once for its
  // own bank and broadcast to the bank machines.
  timer_load_t col_pre_load;
  timer_load_t col_close_load;
  timer_load_t maint_close_load;
  timer_load_t row_act_load[ROW_LANES];
  timer_load_t row_ras_load[ROW_LANES];
  timer_load_t row_rcd_load[ROW_LANES];
  timer_load_t row_reopen_load[ROW_LANES];
  timer_load_t row_close_load[ROW_LANES];
  timer_load_t row_rp_load[ROW_LANES];
  timer_load_t col_reopen_load;
  slot_table_t col_pre_table;

  assign col_pre_table = slot_table(col.write ? delay_q.wr_to_pre : delay_q.rtp);
  assign col_pre_load = later_load_at(
      bank_pre_decay[col.bank], bank_pre_decay_code[col.bank], col_pre_table, col_pick_slot
  );

  // Auto-precharge starts when the bank could take a PRE, and the next ACT
  // waits tRP from there and tRC from the last ACT.
  logic [TIMER_W-1:0] col_own_close;
  logic [CODE_W-1:0] col_own_close_code;
  slot_table_t col_reopen_table;

  assign col_reopen_table = slot_table(col.write ? delay_q.wr_rp : delay_q.rtp_rp);
  assign col_reopen_load = later_load_at(
      bank_reopen_decay[col.bank], bank_reopen_decay_code[col.bank], col_reopen_table, col_pick_slot
  );
  always_comb begin
    if (bank_act_decay[col.bank] >= bank_reopen_decay[col.bank]) begin
      col_own_close = bank_act_decay[col.bank];
      col_own_close_code = bank_act_decay_code[col.bank];
    end else begin
      col_own_close = bank_reopen_decay[col.bank];
      col_own_close_code = bank_reopen_decay_code[col.bank];
    end
  end
  assign col_close_load = later_load_at(
      col_own_close, col_own_close_code, col_reopen_table, col_pick_slot
  );

  assign maint_close_load = load_at(slot_table(delay_q.rp), maint_pick_slot);

  for (genvar lane = 0; lane < ROW_LANES; lane++) begin : g_row_load
    assign row_act_load[lane] = load_at(slot_table(delay_q.rc), row_pick_slot[lane]);
    assign row_ras_load[lane] = load_at(slot_table(delay_q.ras), row_pick_slot[lane]);
    assign row_rcd_load[lane] = load_at(slot_table(delay_q.rcd), row_pick_slot[lane]);
    assign row_reopen_load[lane] = load_at(slot_table(delay_q.ras_rp), row_pick_slot[lane]);
    assign row_rp_load[lane] = load_at(slot_table(delay_q.rp), row_pick_slot[lane]);
    assign row_close_load[lane] = later_load_at(
        bank_act_decay[row[lane].bank],
        bank_act_decay_code[row[lane].bank],
        slot_table(
            delay_q.rp
        ),
        row_pick_slot[lane]
    );
  end

  // BANK MACHINES
  logic [ROW_W-1:0] bank_row_next[NUM_BANK];
  logic [CODE_W-1:0] bank_cas_code_next[NUM_BANK];

  for (genvar bank = 0; bank < NUM_BANK; bank++) begin : g_bank
    logic row_here[ROW_LANES];
    logic row0_event;
    logic act;
    logic close;
    logic col_here;
    logic col_close;
    timer_load_t close_load;
    timer_load_t close_ref_load;

    for (genvar lane = 0; lane < ROW_LANES; lane++) begin : g_lane
      assign row_here[lane] = row_issue_s2[lane] && row[lane].bank == BANK_W'(bank);
    end
    assign row0_event = row_here[0];
    assign act = (row_here[0] && row_act[0]) || (row_here[1] && row_act[1]);
    assign col_here = col_issue_s2 && col.bank == BANK_W'(bank);
    assign col_close = col_here && col.ap;
    assign close = col_close || (row_here[0] && !row_act[0]) || (row_here[1] && !row_act[1]);
    assign close_load = col_close ? col_close_load :
                        row0_event ? row_close_load[0] : row_close_load[1];
    assign close_ref_load = col_close ? col_reopen_load :
                            row0_event ? row_rp_load[0] : row_rp_load[1];

    qdc_bank_machine u_bank_machine (
        .clk_i                (clk_i),
        .rst_ni               (rst_ni),
        .act_i                (act),
        .act_row_i            (row0_event ? row[0].row : row[1].row),
        .act_act_value_i      (row0_event ? row_act_load[0].value : row_act_load[1].value),
        .act_act_code_i       (row0_event ? row_act_load[0].code : row_act_load[1].code),
        .act_pre_value_i      (row0_event ? row_ras_load[0].value : row_ras_load[1].value),
        .act_pre_code_i       (row0_event ? row_ras_load[0].code : row_ras_load[1].code),
        .act_cas_value_i      (row0_event ? row_rcd_load[0].value : row_rcd_load[1].value),
        .act_cas_code_i       (row0_event ? row_rcd_load[0].code : row_rcd_load[1].code),
        .act_reopen_value_i   (row0_event ? row_reopen_load[0].value : row_reopen_load[1].value),
        .act_reopen_code_i    (row0_event ? row_reopen_load[0].code : row_reopen_load[1].code),
        .close_i              (close),
        .close_act_value_i    (close_load.value),
        .close_act_code_i     (close_load.code),
        .close_ref_value_i    (close_ref_load.value),
        .close_ref_code_i     (close_ref_load.code),
        .column_i             (col_here),
        .column_pre_value_i   (col_pre_load.value),
        .column_pre_code_i    (col_pre_load.code),
        .column_reopen_value_i(col_reopen_load.value),
        .column_reopen_code_i (col_reopen_load.code),
        .maint_close_i        (maint_issue_s2 && maint_pre_type && maint_cover[bank]),
        .maint_act_value_i    (maint_close_load.value),
        .maint_act_code_i     (maint_close_load.code),
        .open_o               (bank_open[bank]),
        .row_o                (bank_row[bank]),
        .act_code_o           (bank_act_code[bank]),
        .pre_code_o           (bank_pre_code[bank]),
        .cas_code_o           (bank_cas_code[bank]),
        .act_decay_o          (bank_act_decay[bank]),
        .act_decay_code_o     (bank_act_decay_code[bank]),
        .pre_decay_o          (bank_pre_decay[bank]),
        .pre_decay_code_o     (bank_pre_decay_code[bank]),
        .reopen_decay_o       (bank_reopen_decay[bank]),
        .reopen_decay_code_o  (bank_reopen_decay_code[bank]),
        .open_next_o          (bank_open_next[bank]),
        .row_next_o           (bank_row_next[bank]),
        .act_code_next_o      (bank_act_code_next[bank]),
        .pre_code_next_o      (bank_pre_code_next[bank]),
        .cas_code_next_o      (bank_cas_code_next[bank]),
        .ref_code_next_o      (bank_ref_code_next[bank])
    );
  end

  // RANK TIMERS
  logic [BANKS_PER_RANK-1:0] rank_act_ok_next[NUM_RANK];
  logic [BANKS_PER_RANK-1:0] rank_pre_ok_next[NUM_RANK];
  logic [BANKS_PER_RANK-1:0] rank_rd_ok_next [NUM_RANK];
  logic [BANKS_PER_RANK-1:0] rank_wr_ok_next [NUM_RANK];

  for (genvar rank = 0; rank < NUM_RANK; rank++) begin : g_rank
    logic [ROW_LANES-1:0] act_here;
    logic [ROW_LANES:0] pre_here;
    slot_mask_t pre_slots[ROW_LANES+1];

    for (genvar lane = 0; lane < ROW_LANES; lane++) begin : g_lane
      assign act_here[lane] = row_issue_s2[lane] && row_act[lane] &&
                              row_rank[lane] == RANK_W'(rank);
      assign pre_here[lane+1] = row_issue_s2[lane] && !row_act[lane] &&
                                row_rank[lane] == RANK_W'(rank);
      assign pre_slots[lane+1] = row_slot_s2[lane];
    end
    assign pre_here[0]  = maint_issue_s2 && maint_pre_type && maint.rank == RANK_W'(rank);
    assign pre_slots[0] = maint_slot_s2;

    qdc_rank_timer u_rank_timer (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .rrd_s_i           (delay_q.rrd_s),
        .rrd_l_i           (delay_q.rrd_l),
        .faw_i             (delay_q.faw),
        .ccd_s_i           (delay_q.ccd_s),
        .ccd_l_i           (delay_q.ccd_l),
        .wr_to_rd_s_i      (delay_q.wr_to_rd_s),
        .wr_to_rd_l_i      (delay_q.wr_to_rd_l),
        .rtw_i             (delay_q.rtw),
        .ppd_i             (delay_q.ppd),
        .rfc_i             (delay_q.rfc),
        .rfcsb_i           (delay_q.rfcsb),
        .act_i             (act_here),
        .act_bg_i          (row_bg),
        .act_slot_i        (row_slot_s2),
        .column_i          (col_issue_s2 && col_rank == RANK_W'(rank)),
        .column_write_i    (col.write),
        .column_bg_i       (col_bg),
        .column_slot_i     (col_slot_s2),
        .pre_i             (pre_here),
        .pre_slot_i        (pre_slots),
        .refresh_i         (maint_issue_s2 && maint_ref_type && maint.rank == RANK_W'(rank)),
        .refresh_all_bank_i(maint_all_bank),
        .refresh_ba_i      (maint.ba),
        .refresh_slot_i    (maint_slot_s2),
        .bg_act_code_o     (rank_bg_act_code[rank]),
        .bg_rd_code_o      (rank_bg_rd_code[rank]),
        .bg_wr_code_o      (rank_bg_wr_code[rank]),
        .act_code_o        (rank_act_code[rank]),
        .faw_code_o        (rank_faw_code[rank]),
        .rd_code_o         (rank_rd_code[rank]),
        .wr_code_o         (rank_wr_code[rank]),
        .ppd_code_o        (rank_ppd_code[rank]),
        .busy_code_o       (rank_busy_code[rank]),
        .bank_set_code_o   (rank_bank_set_code[rank]),
        .act_ok_next_o     (rank_act_ok_next[rank]),
        .pre_ok_next_o     (rank_pre_ok_next[rank]),
        .rd_ok_next_o      (rank_rd_ok_next[rank]),
        .wr_ok_next_o      (rank_wr_ok_next[rank])
    );
  end

  // DATA BUS
  logic [NUM_RANK-1:0] bus_rd_ok_next;
  logic [NUM_RANK-1:0] bus_wr_ok_next;

  qdc_bus_timer u_bus_timer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rd_to_wr_i     (delay_q.rd_to_wr_bus),
      .wr_to_rd_i     (delay_q.wr_to_rd_bus),
      .rd_to_wr_rank_i(delay_q.rd_to_wr_bus_rank),
      .wr_to_rd_rank_i(delay_q.wr_to_rd_bus_rank),
      .rtrs_i         (delay_q.rtrs),
      .column_i       (col_issue_s2),
      .column_write_i (col.write),
      .column_rank_i  (col_rank),
      .column_slot_i  (col_slot_s2),
      .rd_code_o      (bus_rd_code),
      .wr_code_o      (bus_wr_code),
      .rd_ok_next_o   (bus_rd_ok_next),
      .wr_ok_next_o   (bus_wr_ok_next)
  );

  // S3 ISSUE FLOPS
  qdc_issue_t issue_d[NUM_LANE];
  qdc_issue_t issue_q[NUM_LANE];
  logic [$clog2(NUM_LANE)-1:0] maint_lane;

  assign maint_lane = maint_single_pre ? $clog2(
      NUM_LANE
  )'(LANE_ROW1) : $clog2(
      NUM_LANE
  )'(LANE_MAINT);

  always_comb begin
    for (int lane = 0; lane < NUM_LANE; lane++) begin
      issue_d[lane] = '0;
    end

    if (col_issue_s2) begin
      issue_d[LANE_COL].valid = 1'b1;
      issue_d[LANE_COL].slot = slot_index(col_pick_slot);
      issue_d[LANE_COL].cmd = col.write ? CMD_WR : CMD_RD;
      issue_d[LANE_COL].ap = col.ap;
      issue_d[LANE_COL].rank = col_rank;
      issue_d[LANE_COL].bg = col_bg;
      issue_d[LANE_COL].ba = col_ba;
      issue_d[LANE_COL].row = col.row;
      issue_d[LANE_COL].col = col.col;
      issue_d[LANE_COL].write = col.write;
      issue_d[LANE_COL].idx = col.idx;
      issue_d[LANE_COL].part = col.part;
      issue_d[LANE_COL].tag = col.tag;
    end

    for (int lane = 0; lane < ROW_LANES; lane++) begin
      if (row_issue_s2[lane]) begin
        issue_d[LANE_ROW0+lane].valid = 1'b1;
        issue_d[LANE_ROW0+lane].slot = slot_index(row_pick_slot[lane]);
        issue_d[LANE_ROW0+lane].cmd = row[lane].pre ? CMD_PRE : CMD_ACT;
        issue_d[LANE_ROW0+lane].rank = row_rank[lane];
        issue_d[LANE_ROW0+lane].bg = row_bg[lane];
        issue_d[LANE_ROW0+lane].ba = row_ba[lane];
        issue_d[LANE_ROW0+lane].row = row[lane].row;
        issue_d[LANE_ROW0+lane].write = row[lane].write;
        issue_d[LANE_ROW0+lane].idx = row[lane].idx;
        issue_d[LANE_ROW0+lane].part = row[lane].part;
        issue_d[LANE_ROW0+lane].charged = row[lane].charged;
      end
    end

    if (maint_issue_s2) begin
      issue_d[maint_lane].valid = 1'b1;
      issue_d[maint_lane].slot = slot_index(maint_pick_slot);
      issue_d[maint_lane].cmd = maint.cmd;
      issue_d[maint_lane].rank = maint.rank;
      issue_d[maint_lane].bg = maint.bg;
      issue_d[maint_lane].ba = maint.ba;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int lane = 0; lane < NUM_LANE; lane++) begin
        issue_q[lane] <= '0;
      end
    end else begin
      issue_q <= issue_d;
    end
  end

  assign tc_issue_o = issue_q;

  // BANK STATE FLOPS
  qdc_bank_state_t bank_state_d[NUM_BANK];
  qdc_bank_state_t bank_state_q[NUM_BANK];

  for (genvar bank = 0; bank < NUM_BANK; bank++) begin : g_state
    localparam int unsigned RANK = bank / BANKS_PER_RANK;
    localparam int unsigned IN_RANK = bank % BANKS_PER_RANK;
    logic open;

    assign open = bank_open_next[bank];
    assign bank_state_d[bank].open = open;
    assign bank_state_d[bank].row = bank_row_next[bank];
    assign bank_state_d[bank].act_ok = !open && !bank_act_code_next[bank][SLOT_W] &&
                                       rank_act_ok_next[RANK][IN_RANK];
    assign bank_state_d[bank].pre_ok = open && !bank_pre_code_next[bank][SLOT_W] &&
                                       rank_pre_ok_next[RANK][IN_RANK];
    assign bank_state_d[bank].rd_ok = open && !bank_cas_code_next[bank][SLOT_W] &&
                                      rank_rd_ok_next[RANK][IN_RANK] && bus_rd_ok_next[RANK];
    assign bank_state_d[bank].wr_ok = open && !bank_cas_code_next[bank][SLOT_W] &&
                                      rank_wr_ok_next[RANK][IN_RANK] && bus_wr_ok_next[RANK];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bank_state_q[bank] <= '0;
      end else begin
        bank_state_q[bank] <= bank_state_d[bank];
      end
    end
  end

  assign tc_bank_state_o = bank_state_q;

endmodule
