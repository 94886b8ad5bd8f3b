// Bank-group and rank timers of one rank: ACT spacing, four-activate window,
// column spacing, precharge spacing and refresh busy time.
module qdc_rank_timer
  import qdc_pkg::*;
  import qdc_tc_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // constraints less one cycle
    input  offset_t                         rrd_s_i,
    input  offset_t                         rrd_l_i,
    input  offset_t                         faw_i,
    input  offset_t                         ccd_s_i,
    input  offset_t                         ccd_l_i,
    input  offset_t                         wr_to_rd_s_i,
    input  offset_t                         wr_to_rd_l_i,
    input  offset_t                         rtw_i,
    input  offset_t                         ppd_i,
    input  offset_t                         rfc_i,
    input  offset_t                         rfcsb_i,
    // ACTs of the two row lanes, the second one later when both are here
    input  logic       [               1:0] act_i,
    input  logic       [          BG_W-1:0] act_bg_i          [     2],
    input  slot_mask_t                      act_slot_i        [     2],
    // RD or WR
    input  logic                            column_i,
    input  logic                            column_write_i,
    input  logic       [          BG_W-1:0] column_bg_i,
    input  slot_mask_t                      column_slot_i,
    // PRE, PREab and PREsb in slot order: maintenance lane, row lane 0, row lane 1
    input  logic       [               2:0] pre_i,
    input  slot_mask_t                      pre_slot_i        [     3],
    // REF and RFM
    input  logic                            refresh_i,
    input  logic                            refresh_all_bank_i,
    input  logic       [          BA_W-1:0] refresh_ba_i,
    input  slot_mask_t                      refresh_slot_i,
    // codes
    output logic       [        CODE_W-1:0] bg_act_code_o     [NUM_BG],
    output logic       [        CODE_W-1:0] bg_rd_code_o      [NUM_BG],
    output logic       [        CODE_W-1:0] bg_wr_code_o      [NUM_BG],
    output logic       [        CODE_W-1:0] act_code_o,
    output logic       [        CODE_W-1:0] faw_code_o        [     2],
    output logic       [        CODE_W-1:0] rd_code_o,
    output logic       [        CODE_W-1:0] wr_code_o,
    output logic       [        CODE_W-1:0] ppd_code_o,
    output logic       [        CODE_W-1:0] busy_code_o,
    output logic       [        CODE_W-1:0] bank_set_code_o   [NUM_BA],
    // rank part of the bank state flags, bank index {bg, ba}
    output logic       [BANKS_PER_RANK-1:0] act_ok_next_o,
    output logic       [BANKS_PER_RANK-1:0] pre_ok_next_o,
    output logic       [BANKS_PER_RANK-1:0] rd_ok_next_o,
    output logic       [BANKS_PER_RANK-1:0] wr_ok_next_o
);

  localparam int unsigned FAW_DEPTH = 4;

  logic two_acts;
  logic any_act;
  slot_table_t rrd_s_table;
  slot_table_t rrd_l_table;
  slot_table_t faw_table;
  slot_table_t ccd_s_table;
  slot_table_t ccd_l_table;
  slot_table_t ppd_table;
  slot_table_t wr_to_rd_s_table;
  slot_table_t wr_to_rd_l_table;
  slot_table_t rtw_table;

  assign two_acts = &act_i;
  assign any_act = |act_i;
  assign rrd_s_table = slot_table(rrd_s_i);
  assign rrd_l_table = slot_table(rrd_l_i);
  assign faw_table = slot_table(faw_i);
  assign ccd_s_table = slot_table(ccd_s_i);
  assign ccd_l_table = slot_table(ccd_l_i);
  assign ppd_table = slot_table(ppd_i);
  assign wr_to_rd_s_table = slot_table(wr_to_rd_s_i);
  assign wr_to_rd_l_table = slot_table(wr_to_rd_l_i);
  assign rtw_table = slot_table(rtw_i);

  // BANK-GROUP TIMERS
  logic [TIMER_W-1:0] bg_rd_decay[NUM_BG];
  logic [CODE_W-1:0] bg_rd_decay_code[NUM_BG];
  logic [CODE_W-1:0] bg_act_next[NUM_BG];
  logic [CODE_W-1:0] bg_rd_next[NUM_BG];
  logic [CODE_W-1:0] bg_wr_next[NUM_BG];
  timer_load_t bg_rd_after_wr;

  assign bg_rd_after_wr = later_load_at(
      bg_rd_decay[column_bg_i], bg_rd_decay_code[column_bg_i], wr_to_rd_l_table, column_slot_i
  );

  /* verilator lint_off PINCONNECTEMPTY */
  // Only decayed copies of a few timers are read, the other outputs stay open.
  for (genvar bg = 0; bg < NUM_BG; bg++) begin : g_bg
    logic [1:0] act_here;
    logic column_here;
    timer_load_t act_load;
    timer_load_t rd_load_value;
    timer_load_t wr_load_value;
    timer_load_t column_load;

    assign act_here = {act_i[1] && act_bg_i[1] == BG_W'(bg), act_i[0] && act_bg_i[0] == BG_W'(bg)};
    assign act_load = act_here[1] ? load_at(
        rrd_l_table, act_slot_i[1]
    ) : load_at(
        rrd_l_table, act_slot_i[0]
    );
    assign column_here = column_i && column_bg_i == BG_W'(bg);
    assign column_load = load_at(ccd_l_table, column_slot_i);
    assign rd_load_value = column_write_i ? bg_rd_after_wr : column_load;
    assign wr_load_value = column_load;

    qdc_slot_timer #(
        .WIDTH(TIMER_W)
    ) u_act_timer (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .load_i       (|act_here),
        .load_value_i (act_load.value),
        .load_code_i  (act_load.code),
        .value_o      (),
        .code_o       (bg_act_code_o[bg]),
        .decay_value_o(),
        .decay_code_o (),
        .next_code_o  (bg_act_next[bg])
    );

    qdc_slot_timer #(
        .WIDTH(TIMER_W)
    ) u_rd_timer (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .load_i       (column_here),
        .load_value_i (rd_load_value.value),
        .load_code_i  (rd_load_value.code),
        .value_o      (),
        .code_o       (bg_rd_code_o[bg]),
        .decay_value_o(bg_rd_decay[bg]),
        .decay_code_o (bg_rd_decay_code[bg]),
        .next_code_o  (bg_rd_next[bg])
    );

    qdc_slot_timer #(
        .WIDTH(TIMER_W)
    ) u_wr_timer (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .load_i       (column_here && column_write_i),
        .load_value_i (wr_load_value.value),
        .load_code_i  (wr_load_value.code),
        .value_o      (),
        .code_o       (bg_wr_code_o[bg]),
        .decay_value_o(),
        .decay_code_o (),
        .next_code_o  (bg_wr_next[bg])
    );
  end

  // RANK ACT SPACING
  timer_load_t act_load;
  logic [CODE_W-1:0] act_next;

  assign act_load = act_i[1] ? load_at(
      rrd_s_table, act_slot_i[1]
  ) : load_at(
      rrd_s_table, act_slot_i[0]
  );

  qdc_slot_timer #(
      .WIDTH(TIMER_W)
  ) u_act_timer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .load_i       (any_act),
      .load_value_i (act_load.value),
      .load_code_i  (act_load.code),
      .value_o      (),
      .code_o       (act_code_o),
      .decay_value_o(),
      .decay_code_o (),
      .next_code_o  (act_next)
  );

  // FOUR-ACTIVATE WINDOW
  // Timer 0 holds the oldest of the last four ACTs plus tFAW. One ACT shifts
  // the window by one, two ACTs by two.
  logic [TIMER_W-1:0] faw_decay[FAW_DEPTH];
  logic [CODE_W-1:0] faw_decay_code[FAW_DEPTH];
  logic [CODE_W-1:0] faw_code[FAW_DEPTH];
  logic [CODE_W-1:0] faw_next[FAW_DEPTH];
  timer_load_t faw_first_load;
  timer_load_t faw_last_load;

  assign faw_first_load = load_at(faw_table, act_slot_i[0]);
  assign faw_last_load  = act_i[1] ? load_at(faw_table, act_slot_i[1]) : faw_first_load;

  for (genvar entry = 0; entry < FAW_DEPTH; entry++) begin : g_faw
    timer_load_t shift_load;
    timer_load_t one_load;
    timer_load_t two_load;

    if (entry + 1 < FAW_DEPTH) begin : g_shift_one
      assign one_load = '{value: faw_decay[entry+1], code: faw_decay_code[entry+1]};
    end else begin : g_new_one
      assign one_load = faw_last_load;
    end

    if (entry + 2 < FAW_DEPTH) begin : g_shift_two
      assign two_load = '{value: faw_decay[entry+2], code: faw_decay_code[entry+2]};
    end else if (entry + 2 == FAW_DEPTH) begin : g_new_first
      assign two_load = faw_first_load;
    end else begin : g_new_last
      assign two_load = faw_last_load;
    end

    assign shift_load = two_acts ? two_load : one_load;

    qdc_slot_timer #(
        .WIDTH(TIMER_W)
    ) u_faw_timer (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .load_i       (any_act),
        .load_value_i (shift_load.value),
        .load_code_i  (shift_load.code),
        .value_o      (),
        .code_o       (faw_code[entry]),
        .decay_value_o(faw_decay[entry]),
        .decay_code_o (faw_decay_code[entry]),
        .next_code_o  (faw_next[entry])
    );
  end

  assign faw_code_o[0] = faw_code[0];
  assign faw_code_o[1] = faw_code[1];

  // RANK COLUMN SPACING
  logic [TIMER_W-1:0] rd_decay;
  logic [CODE_W-1:0] rd_decay_code;
  logic [TIMER_W-1:0] wr_decay;
  logic [CODE_W-1:0] wr_decay_code;
  logic [CODE_W-1:0] rd_next;
  logic [CODE_W-1:0] wr_next;
  timer_load_t same_load;
  timer_load_t rd_after_wr;
  timer_load_t wr_after_rd;
  timer_load_t rd_load;
  timer_load_t wr_load;

  assign same_load = load_at(ccd_s_table, column_slot_i);
  assign rd_after_wr = later_load_at(rd_decay, rd_decay_code, wr_to_rd_s_table, column_slot_i);
  assign wr_after_rd = later_load_at(wr_decay, wr_decay_code, rtw_table, column_slot_i);
  assign rd_load = column_write_i ? rd_after_wr : same_load;
  assign wr_load = column_write_i ? same_load : wr_after_rd;

  qdc_slot_timer #(
      .WIDTH(TIMER_W)
  ) u_rd_timer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .load_i       (column_i),
      .load_value_i (rd_load.value),
      .load_code_i  (rd_load.code),
      .value_o      (),
      .code_o       (rd_code_o),
      .decay_value_o(rd_decay),
      .decay_code_o (rd_decay_code),
      .next_code_o  (rd_next)
  );

  qdc_slot_timer #(
      .WIDTH(TIMER_W)
  ) u_wr_timer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .load_i       (column_i),
      .load_value_i (wr_load.value),
      .load_code_i  (wr_load.code),
      .value_o      (),
      .code_o       (wr_code_o),
      .decay_value_o(wr_decay),
      .decay_code_o (wr_decay_code),
      .next_code_o  (wr_next)
  );

  // PRECHARGE SPACING
  timer_load_t ppd_load;
  logic [CODE_W-1:0] ppd_next;

  assign ppd_load = pre_i[2] ? load_at(
      ppd_table, pre_slot_i[2]
  ) : pre_i[1] ? load_at(
      ppd_table, pre_slot_i[1]
  ) : load_at(
      ppd_table, pre_slot_i[0]
  );

  qdc_slot_timer #(
      .WIDTH(TIMER_W)
  ) u_ppd_timer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .load_i       (|pre_i),
      .load_value_i (ppd_load.value),
      .load_code_i  (ppd_load.code),
      .value_o      (),
      .code_o       (ppd_code_o),
      .decay_value_o(),
      .decay_code_o (),
      .next_code_o  (ppd_next)
  );

  // REFRESH BUSY
  offset_t rfc_offset;
  offset_t rfcsb_offset;
  logic [CODE_W-1:0] busy_next;
  logic [CODE_W-1:0] bank_set_next[NUM_BA];

  assign rfc_offset   = select_slot(slot_table(rfc_i), refresh_slot_i);
  assign rfcsb_offset = select_slot(slot_table(rfcsb_i), refresh_slot_i);

  qdc_slot_timer #(
      .WIDTH(BUSY_W)
  ) u_busy_timer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .load_i       (refresh_i && refresh_all_bank_i),
      .load_value_i (busy_of(rfc_offset)),
      .load_code_i  (code_of(rfc_offset)),
      .value_o      (),
      .code_o       (busy_code_o),
      .decay_value_o(),
      .decay_code_o (),
      .next_code_o  (busy_next)
  );

  for (genvar ba = 0; ba < NUM_BA; ba++) begin : g_bank_set
    qdc_slot_timer #(
        .WIDTH(BUSY_W)
    ) u_busy_timer (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .load_i       (refresh_i && !refresh_all_bank_i && refresh_ba_i == BA_W'(ba)),
        .load_value_i (busy_of(rfcsb_offset)),
        .load_code_i  (code_of(rfcsb_offset)),
        .value_o      (),
        .code_o       (bank_set_code_o[ba]),
        .decay_value_o(),
        .decay_code_o (),
        .next_code_o  (bank_set_next[ba])
    );
  end
  /* verilator lint_on PINCONNECTEMPTY */

  // STATE FLAGS
  // A timer code of 8 has bit 3 set, which is the only bit the flags need.
  for (genvar bank = 0; bank < BANKS_PER_RANK; bank++) begin : g_flags
    localparam int unsigned BG = bank / NUM_BA;
    localparam int unsigned BA = bank % NUM_BA;
    logic busy_next_cycle;

    assign busy_next_cycle = busy_next[SLOT_W] || bank_set_next[BA][SLOT_W];
    assign act_ok_next_o[bank] = !(bg_act_next[BG][SLOT_W] || act_next[SLOT_W] ||
                                   faw_next[0][SLOT_W] || busy_next_cycle);
    assign pre_ok_next_o[bank] = !(ppd_next[SLOT_W] || busy_next_cycle);
    assign rd_ok_next_o[bank] = !(bg_rd_next[BG][SLOT_W] || rd_next[SLOT_W] || busy_next_cycle);
    assign wr_ok_next_o[bank] = !(bg_wr_next[BG][SLOT_W] || wr_next[SLOT_W] || busy_next_cycle);
  end

  // Only the two oldest window entries gate an ACT.
  logic unused_faw;
  assign unused_faw = ^{faw_code[2], faw_code[3], faw_next[1], faw_next[2], faw_next[3]};

endmodule
