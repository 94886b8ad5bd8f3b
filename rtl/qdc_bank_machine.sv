// Open-row state and timers of one bank.
module qdc_bank_machine
  import qdc_pkg::*;
  import qdc_tc_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    // ACT from a row lane
    input  logic               act_i,
    input  logic [  ROW_W-1:0] act_row_i,
    input  logic [TIMER_W-1:0] act_act_value_i,
    input  logic [ CODE_W-1:0] act_act_code_i,
    input  logic [TIMER_W-1:0] act_pre_value_i,
    input  logic [ CODE_W-1:0] act_pre_code_i,
    input  logic [TIMER_W-1:0] act_cas_value_i,
    input  logic [ CODE_W-1:0] act_cas_code_i,
    input  logic [TIMER_W-1:0] act_reopen_value_i,
    input  logic [ CODE_W-1:0] act_reopen_code_i,
    // PRE from a row lane or auto-precharge, ACT timer already merged
    input  logic               close_i,
    input  logic [TIMER_W-1:0] close_act_value_i,
    input  logic [ CODE_W-1:0] close_act_code_i,
    input  logic [TIMER_W-1:0] close_ref_value_i,      // precharge + tRP
    input  logic [ CODE_W-1:0] close_ref_code_i,
    // RD or WR, PRE and reopen timers already merged
    input  logic               column_i,
    input  logic [TIMER_W-1:0] column_pre_value_i,
    input  logic [ CODE_W-1:0] column_pre_code_i,
    input  logic [TIMER_W-1:0] column_reopen_value_i,
    input  logic [ CODE_W-1:0] column_reopen_code_i,
    // PRE, PREab or PREsb from the maintenance lane, merged here
    input  logic               maint_close_i,
    input  logic [TIMER_W-1:0] maint_act_value_i,
    input  logic [ CODE_W-1:0] maint_act_code_i,
    // state
    output logic               open_o,
    output logic [  ROW_W-1:0] row_o,
    output logic [ CODE_W-1:0] act_code_o,
    output logic [ CODE_W-1:0] pre_code_o,
    output logic [ CODE_W-1:0] cas_code_o,
    output logic [TIMER_W-1:0] act_decay_o,
    output logic [ CODE_W-1:0] act_decay_code_o,
    output logic [TIMER_W-1:0] pre_decay_o,
    output logic [ CODE_W-1:0] pre_decay_code_o,
    output logic [TIMER_W-1:0] reopen_decay_o,
    output logic [ CODE_W-1:0] reopen_decay_code_o,
    output logic               open_next_o,
    output logic [  ROW_W-1:0] row_next_o,
    output logic [ CODE_W-1:0] act_code_next_o,
    output logic [ CODE_W-1:0] pre_code_next_o,
    output logic [ CODE_W-1:0] cas_code_next_o,
    output logic [ CODE_W-1:0] ref_code_next_o
);

  logic open_q;
  logic [ROW_W-1:0] row_q;
  logic open_en;
  logic [CODE_W-1:0] act_decay_code;
  logic act_timer_load;
  logic [TIMER_W-1:0] act_timer_value;
  logic [CODE_W-1:0] act_timer_code;
  logic pre_timer_load;
  logic [TIMER_W-1:0] pre_timer_value;
  logic [CODE_W-1:0] pre_timer_code;
  logic maint_keeps_own;

  // OPEN ROW
  assign open_en = act_i || close_i || maint_close_i;
  assign open_next_o = open_en ? act_i : open_q;
  assign row_next_o = act_i ? act_row_i : row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else if (open_en) begin
      open_q <= act_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_q <= '0;
    end else if (act_i) begin
      row_q <= act_row_i;
    end
  end

  // ACT TIMER
  // A maintenance precharge may reach a bank whose own timer is later, so the
  // merge with the decayed value happens here and not in the lane.
  assign maint_keeps_own = act_decay_o >= maint_act_value_i;
  assign act_timer_load  = act_i || close_i || maint_close_i;
  always_comb begin
    if (act_i) begin
      act_timer_value = act_act_value_i;
      act_timer_code  = act_act_code_i;
    end else if (close_i) begin
      act_timer_value = close_act_value_i;
      act_timer_code  = close_act_code_i;
    end else if (maint_keeps_own) begin
      act_timer_value = act_decay_o;
      act_timer_code  = act_decay_code;
    end else begin
      act_timer_value = maint_act_value_i;
      act_timer_code  = maint_act_code_i;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  // The raw timer values are read only through their decayed copies.
  qdc_slot_timer #(
      .WIDTH(TIMER_W)
  ) u_act_timer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .load_i       (act_timer_load),
      .load_value_i (act_timer_value),
      .load_code_i  (act_timer_code),
      .value_o      (),
      .code_o       (act_code_o),
      .decay_value_o(act_decay_o),
      .decay_code_o (act_decay_code),
      .next_code_o  (act_code_next_o)
  );

  // PRE TIMER
  assign pre_timer_load  = act_i || column_i;
  assign pre_timer_value = act_i ? act_pre_value_i : column_pre_value_i;
  assign pre_timer_code  = act_i ? act_pre_code_i : column_pre_code_i;

  qdc_slot_timer #(
      .WIDTH(TIMER_W)
  ) u_pre_timer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .load_i       (pre_timer_load),
      .load_value_i (pre_timer_value),
      .load_code_i  (pre_timer_code),
      .value_o      (),
      .code_o       (pre_code_o),
      .decay_value_o(pre_decay_o),
      .decay_code_o (pre_decay_code_o),
      .next_code_o  (pre_code_next_o)
  );

  // REOPEN TIMER
  // Earliest ACT after a PRE at the earliest clock the PRE timer allows, kept
  // apart so that auto-precharge needs no adder behind the slot choice.
  qdc_slot_timer #(
      .WIDTH(TIMER_W)
  ) u_reopen_timer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .load_i       (pre_timer_load),
      .load_value_i (act_i ? act_reopen_value_i : column_reopen_value_i),
      .load_code_i  (act_i ? act_reopen_code_i : column_reopen_code_i),
      .value_o      (),
      .code_o       (),
      .decay_value_o(reopen_decay_o),
      .decay_code_o (reopen_decay_code_o),
      .next_code_o  ()
  );

  // REFRESH TIMER
  // Earliest REF or RFM clock, tRP after the bank's last precharge. Unlike the ACT timer it
  // leaves out tRC, which a refresh does not have to wait for.
  logic [TIMER_W-1:0] ref_decay;
  logic [ CODE_W-1:0] ref_decay_code;
  logic               ref_timer_load;
  logic               maint_keeps_ref;
  logic [TIMER_W-1:0] ref_timer_value;
  logic [ CODE_W-1:0] ref_timer_code;

  assign maint_keeps_ref = ref_decay >= maint_act_value_i;
  assign ref_timer_load  = close_i || maint_close_i;
  always_comb begin
    if (close_i) begin
      ref_timer_value = close_ref_value_i;
      ref_timer_code  = close_ref_code_i;
    end else if (maint_keeps_ref) begin
      ref_timer_value = ref_decay;
      ref_timer_code  = ref_decay_code;
    end else begin
      ref_timer_value = maint_act_value_i;
      ref_timer_code  = maint_act_code_i;
    end
  end

  qdc_slot_timer #(
      .WIDTH(TIMER_W)
  ) u_ref_timer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .load_i       (ref_timer_load),
      .load_value_i (ref_timer_value),
      .load_code_i  (ref_timer_code),
      .value_o      (),
      .code_o       (),
      .decay_value_o(ref_decay),
      .decay_code_o (ref_decay_code),
      .next_code_o  (ref_code_next_o)
  );

  // COLUMN TIMER
  qdc_slot_timer #(
      .WIDTH(TIMER_W)
  ) u_cas_timer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .load_i       (act_i),
      .load_value_i (act_cas_value_i),
      .load_code_i  (act_cas_code_i),
      .value_o      (),
      .code_o       (cas_code_o),
      .decay_value_o(),
      .decay_code_o (),
      .next_code_o  (cas_code_next_o)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign act_decay_code_o = act_decay_code;
  assign open_o = open_q;
  assign row_o = row_q;

endmodule
