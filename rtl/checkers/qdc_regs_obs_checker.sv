// Assertions for the interrupt, error log and patrol scrub registers.
module qdc_regs_obs_checker
  import qdc_pkg::*;
  import qdc_obs_pkg::*;
  import qdc_regs_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            write_i,
    input logic           [APB_ADDR_W-1:0] apb_regs_addr_i,
    input logic                            hit_o,
    input logic                            write_error_o,
    input logic           [   NUM_INT-1:0] int_status_q,
    input logic           [   NUM_INT-1:0] int_enable_q,
    input logic                            log_regs_ce_threshold_i,
    input logic                            ue_event_i,
    input logic                            poisoned_fill_i,
    input logic                            irq_o,
    input qdc_scrub_cfg_t                  regs_scrub_cfg_o,
    input qdc_perf_load_t                  regs_perf_load_o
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

  // INTERRUPTS
  a_events_set_status :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (log_regs_ce_threshold_i || ue_event_i || poisoned_fill_i) |=>
        (!$past(
      log_regs_ce_threshold_i
  ) || int_status_q[INT_CE_THRESHOLD]) && (!$past(
      ue_event_i
  ) || int_status_q[INT_UE]) && (!$past(
      poisoned_fill_i
  ) || int_status_q[INT_POISONED_FILL]));

  a_status_clears_only_by_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    !write_i |=> ((int_status_q & $past(
      int_status_q
  )) == $past(
      int_status_q
  )));

  a_irq_follows_status :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) irq_o == $past(
      |(int_status_q & int_enable_q)
  ));

  // PATROL SCRUB
  // The position reaches the scrub unit as exactly one pulse per legal
  // SCRUB_POS write, with the line held steady after it.
  a_scrub_pos_pulse_from_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    regs_scrub_cfg_o.pos_write == $past(
      write_i && apb_regs_addr_i == REG_SCRUB_POS
  ));

  a_scrub_pos_steady_without_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) !$past(
      write_i && apb_regs_addr_i == REG_SCRUB_POS
  ) |-> $stable(
      regs_scrub_cfg_o.pos
  ));

  a_scrub_settings_change_on_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) !$past(
      write_i
  ) |-> $stable(
      regs_scrub_cfg_o.enable
  ) && $stable(
      regs_scrub_cfg_o.interval
  ));

  // COUNTER PRESET
  // One load per legal low-half write of a counter, naming that counter
  logic counter_low_write;

  assign counter_low_write = write_i && perf_mapped(
      apb_regs_addr_i
  ) && (apb_regs_addr_i[PERF_INDEX_LSB+:PERF_INDEX_W] < PERF_INDEX_W'(NUM_PERF)) &&
      !apb_regs_addr_i[PERF_HALF_BIT];

  a_preset_from_low_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    regs_perf_load_o.valid == $past(
      counter_low_write
  ));

  a_preset_names_written_counter :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    counter_low_write |=> regs_perf_load_o.part == $past(
      apb_regs_addr_i[PERF_PART_LSB+:PART_W]
  ) && regs_perf_load_o.index == $past(
      apb_regs_addr_i[PERF_INDEX_LSB+:PERF_INDEX_W]
  ));

  a_max_latency_refuses_writes :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) (perf_mapped(
      apb_regs_addr_i
  ) && apb_regs_addr_i[PERF_INDEX_LSB+:PERF_INDEX_W] == PERF_INDEX_W'(PERF_MAX_RD_LAT)) |-> hit_o &&
      write_error_o);

  // DECODE
  a_write_only_to_legal_offset :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    write_i && hit_o |-> !write_error_o);

  a_passes_refuse_writes :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    apb_regs_addr_i == REG_SCRUB_PASSES |-> hit_o && write_error_o);

endmodule
