// Assertions for the pclk side of the register crossing.
module qdc_apb_slave_checker
  import qdc_pkg::*;
(
    input logic                  pclk_i,
    input logic                  prst_ni,
    input logic                  psel_i,
    input logic                  pready_o,
    input logic                  pslverr_o,
    input logic                  start,
    input logic                  retry,
    input logic                  req_q,
    input logic                  alive_q,
    input logic                  phase_q,
    input logic                  linked_q,
    input logic                  ack_sync,
    input logic                  link_sync,
    input logic                  link_phase_sync,
    input logic                  sync_valid,
    input logic                  core_lost,
    input logic                  apb_regs_write_o,
    input logic [APB_ADDR_W-1:0] apb_regs_addr_o,
    input logic [APB_DATA_W-1:0] apb_regs_wdata_o
);

  // START OF CHECKS
  // Every variable, the ports of this checker included, starts from a random
  // value, so a clock edge can be seen before the testbench drives the reset.
  // Checks start after the first clock edge in reset.
  logic checks_on;

  initial checks_on = 1'b0;

  always @(posedge pclk_i or negedge prst_ni) begin
    if (!prst_ni) begin
      checks_on <= 1'b1;
    end
  end

  // HANDSHAKE
  a_start_when_linked :
  assert property (@(posedge pclk_i) disable iff (!prst_ni || !checks_on)
    start |-> linked_q && alive_q && !core_lost && !ack_sync && !req_q);

  a_req_held_for_answer :
  assert property (@(posedge pclk_i) disable iff (!prst_ni || !checks_on)
    (req_q && !ack_sync && !core_lost) |=> req_q);

  a_req_ends_with_response :
  assert property (@(posedge pclk_i) disable iff (!prst_ni || !checks_on) $fell(
      req_q
  ) |-> pready_o || $past(
      retry
  ));

  // A request given again was lost before the core could have seen it.
  a_retry_only_when_new :
  assert property (@(posedge pclk_i) disable iff (!prst_ni || !checks_on)
    retry |-> $past(start) || $past(start, 2));

  a_fields_stable_outside_start :
  assert property (@(posedge pclk_i) disable iff (!prst_ni || !checks_on) !start |=> $stable(
      apb_regs_write_o
  ) && $stable(
      apb_regs_addr_o
  ) && $stable(
      apb_regs_wdata_o
  ));

  // LINK
  a_linked_is_alive :
  assert property (@(posedge pclk_i) disable iff (!prst_ni || !checks_on) linked_q |-> alive_q);

  a_alive_after_core_down :
  assert property (@(posedge pclk_i) disable iff (!prst_ni || !checks_on) $rose(
      alive_q
  ) |-> $past(
      sync_valid && !link_sync && link_phase_sync == phase_q
  ));

  a_linked_on_own_phase :
  assert property (@(posedge pclk_i) disable iff (!prst_ni || !checks_on) $rose(
      linked_q
  ) |-> $past(
      sync_valid && link_sync && link_phase_sync == phase_q
  ));

  a_phase_flips_on_drop :
  assert property (@(posedge pclk_i) disable iff (!prst_ni || !checks_on) $fell(
      alive_q
  ) |-> phase_q != $past(
      phase_q
  ));

  // RESPONSE
  a_pready_one_cycle :
  assert property (@(posedge pclk_i) disable iff (!prst_ni || !checks_on) pready_o |=> !pready_o);

  a_pready_in_transfer :
  assert property (@(posedge pclk_i) disable iff (!prst_ni || !checks_on) pready_o |-> psel_i);

  a_slverr_with_pready :
  assert property (@(posedge pclk_i) disable iff (!prst_ni || !checks_on) pslverr_o |-> pready_o);

endmodule
