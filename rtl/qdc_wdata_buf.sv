// Write data buffer, one line per write-queue entry, with a registered write stage.
module qdc_wdata_buf
  import qdc_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  wr_valid_i,
    input  logic [  WQ_IDX_W-1:0] wr_idx_i,
    input  logic [AXI_DATA_W-1:0] wr_data_i,
    input  logic [AXI_STRB_W-1:0] wr_byte_mask_i,
    input  logic                  rd_en_i,
    input  logic [  WQ_IDX_W-1:0] rd_idx_i,
    output logic                  wr_valid_o,      // staged write reaches the RAM this cycle
    output logic [  WQ_IDX_W-1:0] wr_idx_o,
    output logic [AXI_DATA_W-1:0] rd_data_o
);

  logic                  wr_valid_q;
  logic [  WQ_IDX_W-1:0] wr_idx_q;
  logic [AXI_DATA_W-1:0] wr_data_q;
  logic [AXI_STRB_W-1:0] wr_byte_mask_q;
  logic [AXI_DATA_W-1:0] wr_bit_mask;

  // WRITE STAGE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
      wr_idx_q   <= '0;
    end else begin
      wr_valid_q <= wr_valid_i;
      if (wr_valid_i) begin
        wr_idx_q <= wr_idx_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_valid_i) begin
      wr_data_q      <= wr_data_i;
      wr_byte_mask_q <= wr_byte_mask_i;
    end
  end

  always_comb begin
    for (int b = 0; b < AXI_STRB_W; b++) begin
      wr_bit_mask[8*b+:8] = {8{wr_byte_mask_q[b]}};
    end
  end

  // RAM
  qdc_ram_1r1w #(
      .DEPTH(WQ_DEPTH),
      .WIDTH(AXI_DATA_W)
  ) u_ram (
      .clk_i    (clk_i),
      .wr_en_i  (wr_valid_q),
      .wr_addr_i(wr_idx_q),
      .wr_data_i(wr_data_q),
      .wr_mask_i(wr_bit_mask),
      .rd_en_i  (rd_en_i),
      .rd_addr_i(rd_idx_i),
      .rd_data_o(rd_data_o)
  );

  assign wr_valid_o = wr_valid_q;
  assign wr_idx_o   = wr_idx_q;

endmodule
