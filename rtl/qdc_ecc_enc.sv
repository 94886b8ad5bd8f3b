// RS(10,8) encoder from the write data buffer output to the PHY write burst.
module qdc_ecc_enc
  import qdc_pkg::*;
  import qdc_gf256::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  qdc_wr_data_t               wq_enc_data_i,
    output logic                       enc_phy_valid_o,
    output logic         [BURST_W-1:0] enc_phy_burst_o
);

  localparam int unsigned NIBBLE_W = GF_W / 2;
  localparam int unsigned CHECK_DEV_X = NUM_DATA_DEV;  // device 8 holds coefficient x^1
  localparam int unsigned CHECK_DEV_ONE = NUM_DATA_DEV + 1;  // device 9 holds coefficient x^0

  // STAGE 1 CHECK SYMBOLS
  gf_t  [    NUM_CW-1:0] check_x_s1;
  gf_t  [    NUM_CW-1:0] check_one_s1;

  logic                  valid_s1_q;
  logic                  poison_s1_q;
  logic [AXI_DATA_W-1:0] data_s1_q;
  gf_t  [    NUM_CW-1:0] check_x_s1_q;
  gf_t  [    NUM_CW-1:0] check_one_s1_q;

  for (genvar cw = 0; cw < NUM_CW; cw++) begin : g_check
    gf_t [NUM_DATA_DEV-1:0] message_s1;

    assign message_s1 = wq_enc_data_i.data[GF_W*NUM_DATA_DEV*cw+:GF_W*NUM_DATA_DEV];

    qdc_gf_dot #(
        .COUNT  (NUM_DATA_DEV),
        .WEIGHTS(rs_check_weights(1'b1))
    ) u_check_x (
        .symbols_i(message_s1),
        .sum_o    (check_x_s1[cw])
    );

    qdc_gf_dot #(
        .COUNT  (NUM_DATA_DEV),
        .WEIGHTS(rs_check_weights(1'b0))
    ) u_check_one (
        .symbols_i(message_s1),
        .sum_o    (check_one_s1[cw])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s1_q <= 1'b0;
    end else begin
      valid_s1_q <= wq_enc_data_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wq_enc_data_i.valid) begin
      poison_s1_q    <= wq_enc_data_i.poison;
      data_s1_q      <= wq_enc_data_i.data;
      check_x_s1_q   <= check_x_s1;
      check_one_s1_q <= check_one_s1;
    end
  end

  // STAGE 2 POISON AND BURST LAYOUT
  logic [BURST_W-1:0] burst_s2;

  always_comb begin
    gf_t symbol;
    burst_s2 = '0;
    for (int unsigned cw = 0; cw < NUM_CW; cw++) begin
      for (int unsigned dev = 0; dev < NUM_DEV; dev++) begin
        if (dev == CHECK_DEV_X) begin
          symbol = check_x_s1_q[cw] ^ (poison_s1_q ? POISON_P0 : '0);
        end else if (dev == CHECK_DEV_ONE) begin
          symbol = check_one_s1_q[cw] ^ (poison_s1_q ? POISON_P1 : '0);
        end else begin
          symbol = data_s1_q[GF_W*(NUM_DATA_DEV*cw+dev)+:GF_W];
        end
        burst_s2[BEAT_W*(2*cw)+NIBBLE_W*dev+:NIBBLE_W]   = symbol[0+:NIBBLE_W];
        burst_s2[BEAT_W*(2*cw+1)+NIBBLE_W*dev+:NIBBLE_W] = symbol[NIBBLE_W+:NIBBLE_W];
      end
    end
  end

  logic               enc_phy_valid_q;
  logic [BURST_W-1:0] enc_phy_burst_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enc_phy_valid_q <= 1'b0;
    end else begin
      enc_phy_valid_q <= valid_s1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s1_q) begin
      enc_phy_burst_q <= burst_s2;
    end
  end

  assign enc_phy_valid_o = enc_phy_valid_q;
  assign enc_phy_burst_o = enc_phy_burst_q;

endmodule
