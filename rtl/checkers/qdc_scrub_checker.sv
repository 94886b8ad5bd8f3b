// Assertions for patrol scrub.
module qdc_scrub_checker
  import qdc_pkg::*;
  import qdc_obs_pkg::*;
(
    // Assertions read only some fields of the structs they are given
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                clk_i,
    input logic                                rst_ni,
    input qdc_scrub_cfg_t                      regs_scrub_cfg_i,
    input logic                                regs_scrub_ctrl_enable_i,
    input logic                                ref_scrub_init_done_i,
    input logic                                phy_fatal_i,
    input logic                                scrub_rq_valid_o,
    input qdc_dram_addr_t                      scrub_rq_addr_o,
    input logic                                rq_scrub_accept_i,
    input logic                                scrub_wq_valid_o,
    input qdc_dram_addr_t                      scrub_wq_addr_o,
    input logic                                wq_scrub_accept_i,
    input logic                                start,
    input logic                                wrap,
    input logic                                result,
    input logic           [   LINE_ADDR_W-1:0] line,
    input logic           [   LINE_ADDR_W-1:0] pos_q,
    input logic           [   LINE_ADDR_W-1:0] capacity_mask_q,
    input logic           [SCRUB_PASSES_W-1:0] passes_q
    /* verilator lint_on UNUSEDSIGNAL */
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

  // The reset also disables the properties
  /* verilator lint_off SYNCASYNCNET */

  // ONE SCRUB AT A TIME
  a_one_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    !(scrub_rq_valid_o && scrub_wq_valid_o));

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    start |-> !scrub_rq_valid_o && !scrub_wq_valid_o);

  a_start_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    start |-> regs_scrub_cfg_i.enable && regs_scrub_ctrl_enable_i && ref_scrub_init_done_i
        && !phy_fatal_i);

  // HANDSHAKES
  a_rq_accept_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    rq_scrub_accept_i |-> scrub_rq_valid_o);

  a_wq_accept_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    wq_scrub_accept_i |-> scrub_wq_valid_o);

  a_rq_request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (scrub_rq_valid_o && !rq_scrub_accept_i && !phy_fatal_i) |=>
        (scrub_rq_valid_o && $stable(
      scrub_rq_addr_o
  )) || phy_fatal_i);

  a_wq_request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (scrub_wq_valid_o && !wq_scrub_accept_i && !phy_fatal_i) |=>
        (scrub_wq_valid_o && $stable(
      scrub_wq_addr_o
  )) || phy_fatal_i);

  a_no_request_after_fatal :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    phy_fatal_i |-> !scrub_rq_valid_o && !scrub_wq_valid_o);

  a_result_after_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    rq_scrub_accept_i |=> !result);

  // WALK
  a_line_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    start |-> (line & capacity_mask_q) == '0);

  a_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (start && !regs_scrub_cfg_i.pos_write) |=> pos_q == $past(
      line
  ) + 1'b1);

  a_pos_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    regs_scrub_cfg_i.pos_write |=> pos_q == $past(
      regs_scrub_cfg_i.pos
  ));

  a_passes_on_wrap :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) (passes_q != $past(
      passes_q
  )) |-> $past(
      start && wrap
  ));

  /* verilator lint_on SYNCASYNCNET */

endmodule
