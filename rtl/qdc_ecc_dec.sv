// RS(10,8) decoder from the PHY read burst to the corrected line.
module qdc_ecc_dec
  import qdc_pkg::*;
  import qdc_gf256::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    input  qdc_burst_t     phy_dec_burst_i,
    input  qdc_dram_addr_t phy_dec_addr_i,
    output qdc_dec_out_t   dec_out_o,
    output qdc_dram_addr_t dec_log_addr_o,
    output logic           dec_log_lost_o
);

  localparam int unsigned NIBBLE_W = GF_W / 2;
  localparam int unsigned DEVICE_W = 4;
  localparam logic [DEVICE_W-1:0] DEVICE_NONE = 4'hF;  // no single device matched

  // BURST TO SYMBOLS
  gf_t [NUM_CW-1:0][NUM_DEV-1:0] symbol_s1;

  always_comb begin
    for (int unsigned cw = 0; cw < NUM_CW; cw++) begin
      for (int unsigned dev = 0; dev < NUM_DEV; dev++) begin
        symbol_s1[cw][dev] = {
          phy_dec_burst_i.data[BEAT_W*(2*cw+1)+NIBBLE_W*dev+:NIBBLE_W],
          phy_dec_burst_i.data[BEAT_W*(2*cw)+NIBBLE_W*dev+:NIBBLE_W]
        };
      end
    end
  end

  // STAGE 1 SYNDROMES
  gf_t [NUM_CW-1:0] syndrome1_s1;
  gf_t [NUM_CW-1:0] syndrome2_s1;

  for (genvar cw = 0; cw < NUM_CW; cw++) begin : g_syndrome
    qdc_gf_dot #(
        .COUNT  (NUM_DEV),
        .WEIGHTS(rs_syndrome_weights(1))
    ) u_syndrome1 (
        .symbols_i(symbol_s1[cw]),
        .sum_o    (syndrome1_s1[cw])
    );

    qdc_gf_dot #(
        .COUNT  (NUM_DEV),
        .WEIGHTS(rs_syndrome_weights(2))
    ) u_syndrome2 (
        .symbols_i(symbol_s1[cw]),
        .sum_o    (syndrome2_s1[cw])
    );
  end

  logic                                          valid_s1_q;
  qdc_rd_tag_t                                   tag_s1_q;
  qdc_dram_addr_t                                addr_s1_q;
  logic                                          phy_error_s1_q;
  gf_t            [NUM_CW-1:0]                   syndrome1_s1_q;
  gf_t            [NUM_CW-1:0]                   syndrome2_s1_q;
  gf_t            [NUM_CW-1:0][NUM_DATA_DEV-1:0] data_s1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s1_q <= 1'b0;
    end else begin
      valid_s1_q <= phy_dec_burst_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (phy_dec_burst_i.valid) begin
      tag_s1_q       <= phy_dec_burst_i.tag;
      addr_s1_q      <= phy_dec_addr_i;
      phy_error_s1_q <= phy_dec_burst_i.phy_error;
      syndrome1_s1_q <= syndrome1_s1;
      syndrome2_s1_q <= syndrome2_s1;
      for (int unsigned cw = 0; cw < NUM_CW; cw++) begin
        data_s1_q[cw] <= symbol_s1[cw][NUM_DATA_DEV-1:0];
      end
    end
  end

  // STAGE 2 POSITION MATCH
  // S2 == S1 * alpha^p marks position p; the error value is S1 * alpha^-p.
  logic [NUM_CW-1:0][     NUM_DEV-1:0] device_match_s2;
  logic [NUM_CW-1:0]                   nonzero_s2;
  logic [NUM_CW-1:0]                   corrected_s2;
  logic [NUM_CW-1:0]                   uncorrectable_s2;
  gf_t  [NUM_CW-1:0][NUM_DATA_DEV-1:0] fixed_s2;

  for (genvar cw = 0; cw < NUM_CW; cw++) begin : g_match
    logic syndrome1_nonzero;

    assign syndrome1_nonzero = (syndrome1_s1_q[cw] != '0);
    assign nonzero_s2[cw] = syndrome1_nonzero || (syndrome2_s1_q[cw] != '0);
    assign corrected_s2[cw] = |device_match_s2[cw];
    assign uncorrectable_s2[cw] = nonzero_s2[cw] && !corrected_s2[cw];

    for (genvar dev = 0; dev < NUM_DEV; dev++) begin : g_dev
      localparam gf_t POWER = gf_alpha_pow(rs_position(dev));

      assign device_match_s2[cw][dev] = syndrome1_nonzero && (syndrome2_s1_q[cw] == gf_mul(
          syndrome1_s1_q[cw], POWER
      ));
    end

    for (genvar dev = 0; dev < NUM_DATA_DEV; dev++) begin : g_fix
      localparam gf_t INVERSE = gf_alpha_inv_pow(rs_position(dev));

      assign fixed_s2[cw][dev] = data_s1_q[cw][dev] ^ (device_match_s2[cw][dev] ? gf_mul(
          syndrome1_s1_q[cw], INVERSE
      ) : '0);
    end
  end

  // LINE CLASSIFICATION
  logic [NUM_DEV-1:0] device_union_s2;
  logic               multi_device_s2;
  logic               ue_s2;
  logic               ce_s2;

  always_comb begin
    device_union_s2 = '0;
    for (int unsigned cw = 0; cw < NUM_CW; cw++) begin
      device_union_s2 |= device_match_s2[cw];
    end
    multi_device_s2 = (device_union_s2 & (device_union_s2 - 1'b1)) != '0;
    ue_s2 = phy_error_s1_q || (|uncorrectable_s2) || multi_device_s2;
    ce_s2 = !ue_s2 && (|corrected_s2);
  end

  // FIRST CODEWORD WITH A NONZERO SYNDROME
  logic [DEVICE_W-1:0] device_s2;
  logic [  2*GF_W-1:0] syndrome_s2;

  always_comb begin
    device_s2   = DEVICE_NONE;
    syndrome_s2 = '0;
    for (int cw = NUM_CW - 1; cw >= 0; cw--) begin
      if (nonzero_s2[cw]) begin
        syndrome_s2 = {syndrome2_s1_q[cw], syndrome1_s1_q[cw]};
        device_s2   = DEVICE_NONE;
        for (int unsigned dev = 0; dev < NUM_DEV; dev++) begin
          if (device_match_s2[cw][dev]) device_s2 = DEVICE_W'(dev);
        end
      end
    end
  end

  // OUTPUT REGISTER
  // An uncorrectable line leaves with the data as read.
  logic                            dec_valid_q;
  qdc_rd_tag_t                     dec_tag_q;
  qdc_dram_addr_t                  dec_addr_q;
  logic                            dec_lost_q;
  logic                            dec_ce_q;
  logic                            dec_ue_q;
  logic           [  DEVICE_W-1:0] dec_device_q;
  logic           [    2*GF_W-1:0] dec_syndrome_q;
  logic           [AXI_DATA_W-1:0] dec_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_valid_q <= 1'b0;
    end else begin
      dec_valid_q <= valid_s1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s1_q) begin
      dec_tag_q      <= tag_s1_q;
      dec_addr_q     <= addr_s1_q;
      dec_lost_q     <= phy_error_s1_q;
      dec_ce_q       <= ce_s2;
      dec_ue_q       <= ue_s2;
      dec_device_q   <= device_s2;
      dec_syndrome_q <= syndrome_s2;
      dec_data_q     <= ue_s2 ? data_s1_q : fixed_s2;
    end
  end

  assign dec_out_o.valid    = dec_valid_q;
  assign dec_out_o.tag      = dec_tag_q;
  assign dec_out_o.ce       = dec_ce_q;
  assign dec_out_o.ue       = dec_ue_q;
  assign dec_out_o.device   = dec_device_q;
  assign dec_out_o.syndrome = dec_syndrome_q;
  assign dec_out_o.data     = dec_data_q;
  assign dec_log_addr_o     = dec_addr_q;
  assign dec_log_lost_o     = dec_lost_q;

endmodule
