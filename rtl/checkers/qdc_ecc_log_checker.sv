// Assertions for the error log.
// Checkers take whole structs and read only the fields their properties need.
/* verilator lint_off UNUSEDSIGNAL */
module qdc_ecc_log_checker
  import qdc_pkg::*;
  import qdc_obs_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input qdc_dec_out_t                     dec_out_i,
    input logic                             dec_log_lost_i,
    input qdc_log_clear_t                   regs_log_clear_i,
    input logic           [ECC_COUNT_W-1:0] regs_log_threshold_i,
    input qdc_log_t                         log_regs_o,
    input logic                             log_regs_ce_threshold_o
);

  // START OF CHECKS
  // Checks start after the first clock edge in reset, because every variable
  // starts from a random value.
  logic checks_on;

  initial checks_on = 1'b0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checks_on <= 1'b1;
    end
  end

  localparam logic [ECC_COUNT_W-1:0] COUNT_MAX = '1;

  logic ce_event;
  logic ue_event;

  assign ce_event = dec_out_i.valid && dec_out_i.ce;
  assign ue_event = dec_out_i.valid && dec_out_i.ue;

  // COUNTS
  a_ce_count_steps :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (!ce_event && !regs_log_clear_i.ce_count) |=> $stable(
      log_regs_o.ce_count
  ));

  a_ce_count_increments :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (ce_event && !regs_log_clear_i.ce_count && (log_regs_o.ce_count != COUNT_MAX)) |=>
        log_regs_o.ce_count == $past(
      log_regs_o.ce_count
  ) + 1'b1);

  a_ue_count_steps :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (!ue_event && !regs_log_clear_i.ue_count) |=> $stable(
      log_regs_o.ue_count
  ));

  a_ue_count_increments :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (ue_event && !regs_log_clear_i.ue_count && (log_regs_o.ue_count != COUNT_MAX)) |=>
        log_regs_o.ue_count == $past(
      log_regs_o.ue_count
  ) + 1'b1);

  a_count_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (regs_log_clear_i.ce_count && !ce_event) |=> log_regs_o.ce_count == '0);

  // CAPTURE
  a_first_ue_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (log_regs_o.ue_valid && !regs_log_clear_i.ue_log) |=>
        log_regs_o.ue_valid && $stable(
      log_regs_o.ue_addr
  ) && $stable(
      log_regs_o.ue_syndrome
  ));

  a_overflow_after_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    log_regs_o.ue_overflow |-> log_regs_o.ue_valid);

  a_ue_overflow_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (ue_event && log_regs_o.ue_valid && !regs_log_clear_i.ue_log) |=> log_regs_o.ue_overflow);

  a_ce_captured :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    ce_event |=> log_regs_o.ce_valid && (log_regs_o.ce_device == $past(
      dec_out_i.device
  )) && (log_regs_o.ce_syndrome == $past(
      dec_out_i.syndrome
  )));

  a_lost_has_no_syndrome :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    log_regs_o.ue_lost |-> log_regs_o.ue_valid && (log_regs_o.ue_syndrome == '0));

  // THRESHOLD
  a_threshold_on_reach :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    log_regs_ce_threshold_o |-> $past(
      ce_event
  ) && (log_regs_o.ce_count == $past(
      regs_log_threshold_i
  )) && (log_regs_o.ce_count != '0));

  // COVER POINTS
  c_corrected :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    dec_out_i.valid && dec_out_i.ce);

  c_uncorrectable :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    dec_out_i.valid && dec_out_i.ue);

  c_lost :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) dec_log_lost_i);

  c_ce_threshold :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) $rose(
      log_regs_ce_threshold_o
  ));

endmodule
/* verilator lint_on UNUSEDSIGNAL */
