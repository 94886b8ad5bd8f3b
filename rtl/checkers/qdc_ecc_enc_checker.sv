// Assertions for the RS(10,8) encoder pipeline.
// Checkers take whole structs and read only the fields their properties need.
/* verilator lint_off UNUSEDSIGNAL */
module qdc_ecc_enc_checker
  import qdc_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input qdc_wr_data_t wq_enc_data_i,
    input logic         enc_phy_valid_o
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

  logic [STAGES-1:0] valid_shadow_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_shadow_q <= '0;
    end else begin
      valid_shadow_q <= {valid_shadow_q[STAGES-2:0], wq_enc_data_i.valid};
    end
  end

  a_two_stage_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) enc_phy_valid_o == valid_shadow_q[STAGES-1]);

endmodule
/* verilator lint_on UNUSEDSIGNAL */
