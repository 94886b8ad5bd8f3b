// Assertions for the RS(10,8) decoder pipeline.
// Checkers take whole structs and read only the fields their properties need.
/* verilator lint_off UNUSEDSIGNAL */
module qdc_ecc_dec_checker
  import qdc_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input qdc_burst_t   phy_dec_burst_i,
    input qdc_dec_out_t dec_out_o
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

  localparam int unsigned STAGES = 2;
  localparam int unsigned DEVICE_NONE = 15;

  logic [STAGES-1:0] valid_shadow_q;
  logic [STAGES-1:0] error_shadow_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_shadow_q <= '0;
      error_shadow_q <= '0;
    end else begin
      valid_shadow_q <= {valid_shadow_q[STAGES-2:0], phy_dec_burst_i.valid};
      error_shadow_q <= {
        error_shadow_q[STAGES-2:0], phy_dec_burst_i.valid && phy_dec_burst_i.phy_error
      };
    end
  end

  a_two_stage_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) dec_out_o.valid == valid_shadow_q[STAGES-1]);

  a_phy_error_is_ue :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (dec_out_o.valid && error_shadow_q[STAGES-1]) |-> dec_out_o.ue);

  a_ce_ue_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    dec_out_o.valid |-> !(dec_out_o.ce && dec_out_o.ue));

  a_ce_names_device :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (dec_out_o.valid && dec_out_o.ce) |-> (dec_out_o.device < 4'(NUM_DEV)));

  a_clean_has_no_syndrome :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (dec_out_o.valid && !dec_out_o.ce && !dec_out_o.ue) |->
        (dec_out_o.syndrome == '0) && (dec_out_o.device == 4'(DEVICE_NONE)));

endmodule
/* verilator lint_on UNUSEDSIGNAL */
