// Assertions for the register file, its core-side handshake and the APB port.
module qdc_regs_checker
  import qdc_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             pclk_i,
    input logic                             prst_sync_n,
    input logic                             psel_i,
    input logic                             penable_i,
    input logic                             pwrite_i,
    input logic          [  APB_ADDR_W-1:0] paddr_i,
    input logic          [  APB_DATA_W-1:0] pwdata_i,
    input logic          [APB_DATA_W/8-1:0] pstrb_i,
    input logic                             pready_o,
    input logic                             req_sync,
    input logic                             alive_sync,
    input logic                             access,
    input logic                             regs_apb_ack_q,
    input logic                             regs_apb_ready_q,
    input logic                             regs_apb_need_low_q,
    input logic                             regs_apb_err_q,
    input logic          [  APB_DATA_W-1:0] regs_apb_rdata_q,
    // Only the fields with range rules are checked here.
    /* verilator lint_off UNUSEDSIGNAL */
    input qdc_cfg_t                         cfg_o,
    /* verilator lint_on UNUSEDSIGNAL */
    input qdc_part_cfg_t                    part_cfg_o             [NUM_PART],
    input qdc_part_cfg_t                    part_staged_q          [NUM_PART],
    input logic          [             9:0] reserve_sum_q,
    input logic          [     NUM_INT-1:0] int_status_q,
    input logic          [     NUM_INT-1:0] int_enable_q,
    input logic                             log_regs_ce_threshold_i,
    input logic                             ue_event_i,
    input logic                             poisoned_fill_i,
    input logic                             irq_o
);

  // START OF CHECKS
  // Every variable, the ports of this checker included, starts from a random
  // value, so a clock edge can be seen before the testbench drives the reset.
  // Checks start after the first clock edge in reset.
  logic core_checks_on;

  initial core_checks_on = 1'b0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_checks_on <= 1'b1;
    end
  end

  logic apb_checks_on;

  initial apb_checks_on = 1'b0;

  always @(posedge pclk_i or negedge prst_sync_n) begin
    if (!prst_sync_n) begin
      apb_checks_on <= 1'b1;
    end
  end

  localparam int unsigned RESERVE_SUM_W = 10;
  localparam int unsigned RESERVE_SUM_MAX = RQ_HOST;

  // APB PORT
  a_apb_access_follows_setup :
  assert property (@(posedge pclk_i) disable iff (!prst_sync_n || !apb_checks_on)
    (psel_i && !penable_i) |=> psel_i && penable_i);

  a_apb_held_until_ready :
  assert property (@(posedge pclk_i) disable iff (!prst_sync_n || !apb_checks_on)
    (psel_i && penable_i && !pready_o) |=>
        psel_i && penable_i && $stable(
      pwrite_i
  ) && $stable(
      paddr_i
  ) && $stable(
      pwdata_i
  ) && $stable(
      pstrb_i
  ));

  a_apb_ready_in_access :
  assert property (@(posedge pclk_i) disable iff (!prst_sync_n || !apb_checks_on) pready_o |-> psel_i && penable_i);

  // CORE HANDSHAKE
  a_access_needs_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !core_checks_on)
    access |-> regs_apb_ready_q && alive_sync && req_sync && !regs_apb_ack_q);

  a_ack_from_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !core_checks_on) $rose(
      regs_apb_ack_q
  ) |-> $past(
      access
  ));

  a_ack_held_while_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !core_checks_on)
    (regs_apb_ack_q && req_sync && alive_sync) |=> regs_apb_ack_q);

  a_response_stable_under_ack :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !core_checks_on) (regs_apb_ack_q && $past(
      regs_apb_ack_q
  )) |-> $stable(
      regs_apb_err_q
  ) && $stable(
      regs_apb_rdata_q
  ));

  a_ready_only_after_low_seen :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !core_checks_on) $rose(
      regs_apb_ready_q
  ) |-> $past(
      alive_sync && !regs_apb_need_low_q && !req_sync
  ));

  // CONFIGURATION
  a_timing_locked_while_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !core_checks_on) (cfg_o.enable && $past(
      cfg_o.enable
  )) |-> $stable(
      cfg_o.tim
  ) && $stable(
      cfg_o.map
  ));

  a_cl_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !core_checks_on)
    (cfg_o.tim.cl >= 8'd32) && (cfg_o.tim.cl <= 8'd80) && (cfg_o.tim.cwl >= 8'd32) &&
        (cfg_o.tim.cwl <= 8'd72));

  a_row_bits_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !core_checks_on)
    (cfg_o.map.row_bits >= 5'(ROW_BITS_MIN)) && (cfg_o.map.row_bits <= 5'(ROW_W)));

  // PARTITIONS
  logic [RESERVE_SUM_W-1:0] active_reserve_sum;
  logic [RESERVE_SUM_W-1:0] staged_reserve_sum;

  always_comb begin
    active_reserve_sum = '0;
    staged_reserve_sum = '0;
    for (int part = 0; part < NUM_PART; part++) begin
      active_reserve_sum = active_reserve_sum + RESERVE_SUM_W'(part_cfg_o[part].reserve);
      staged_reserve_sum = staged_reserve_sum + RESERVE_SUM_W'(part_staged_q[part].reserve);
    end
  end

  a_reserve_sum_tracks_staged :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !core_checks_on) reserve_sum_q == staged_reserve_sum);

  a_active_reserves_fit :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !core_checks_on)
    active_reserve_sum <= RESERVE_SUM_W'(RESERVE_SUM_MAX));

  // INTERRUPTS
  a_events_set_status :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !core_checks_on)
    (log_regs_ce_threshold_i || ue_event_i || poisoned_fill_i) |=>
        (!$past(
      log_regs_ce_threshold_i
  ) || int_status_q[INT_CE_THRESHOLD]) && (!$past(
      ue_event_i
  ) || int_status_q[INT_UE]) && (!$past(
      poisoned_fill_i
  ) || int_status_q[INT_POISONED_FILL]));

  a_status_clears_only_by_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !core_checks_on)
    !access |=> ((int_status_q & $past(
      int_status_q
  )) == $past(
      int_status_q
  )));

  a_irq_follows_status :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !core_checks_on) irq_o == $past(
      |(int_status_q & int_enable_q)
  ));

endmodule
