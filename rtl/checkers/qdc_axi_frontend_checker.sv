// Assertions for the AXI port, the ready-bit promise and B order of the host front end.
// Checkers take whole structs and read only the fields their properties need.
/* verilator lint_off UNUSEDSIGNAL */
module qdc_axi_frontend_checker
  import qdc_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             enable,
    input logic                             accept,
    input logic                             phy_fatal_i,
    input logic            [  AXI_ID_W-1:0] s_axi_awid,
    input logic            [AXI_ADDR_W-1:0] s_axi_awaddr,
    input logic            [           7:0] s_axi_awlen,
    input logic            [           2:0] s_axi_awsize,
    input logic            [           1:0] s_axi_awburst,
    input logic            [AXI_USER_W-1:0] s_axi_awuser,
    input logic                             s_axi_awvalid,
    input logic                             s_axi_awready,
    input logic            [AXI_DATA_W-1:0] s_axi_wdata,
    input logic            [AXI_STRB_W-1:0] s_axi_wstrb,
    input logic                             s_axi_wlast,
    input logic                             s_axi_wvalid,
    input logic                             s_axi_wready,
    input logic            [  AXI_ID_W-1:0] s_axi_bid,
    input logic            [           1:0] s_axi_bresp,
    input logic                             s_axi_bvalid,
    input logic                             s_axi_bready,
    input logic            [  AXI_ID_W-1:0] s_axi_arid,
    input logic            [AXI_ADDR_W-1:0] s_axi_araddr,
    input logic            [           7:0] s_axi_arlen,
    input logic            [           2:0] s_axi_arsize,
    input logic            [           1:0] s_axi_arburst,
    input logic            [AXI_USER_W-1:0] s_axi_aruser,
    input logic                             s_axi_arvalid,
    input logic                             s_axi_arready,
    input logic            [  AXI_ID_W-1:0] s_axi_rid,
    input logic            [AXI_DATA_W-1:0] s_axi_rdata,
    input logic            [           1:0] s_axi_rresp,
    input logic                             s_axi_rlast,
    input logic                             s_axi_rvalid,
    input logic                             s_axi_rready,
    input logic            [  NUM_PART-1:0] rd_part_ready_o,
    input logic            [  NUM_PART-1:0] wr_part_ready_o,
    input qdc_wr_install_t                  fe_wq_install_o,
    input logic                             wq_fe_install_ready_i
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

  // The reset both clears the shadow flops and disables the properties.
  /* verilator lint_off SYNCASYNCNET */

  // MASTER SIDE
  m_ar_held :
  assume property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (s_axi_arvalid && !s_axi_arready) |=> s_axi_arvalid
        && $stable(
      {s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst, s_axi_aruser}
  ));

  m_aw_held :
  assume property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (s_axi_awvalid && !s_axi_awready) |=> s_axi_awvalid
        && $stable(
      {s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst, s_axi_awuser}
  ));

  m_w_held :
  assume property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (s_axi_wvalid && !s_axi_wready) |=> s_axi_wvalid
        && $stable(
      {s_axi_wdata, s_axi_wstrb, s_axi_wlast}
  ));

  // SLAVE SIDE
  a_r_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (s_axi_rvalid && !s_axi_rready) |=> s_axi_rvalid
        && $stable(
      {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast}
  ));

  a_b_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (s_axi_bvalid && !s_axi_bready) |=> s_axi_bvalid && $stable(
      {s_axi_bid, s_axi_bresp}
  ));

  a_install_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (fe_wq_install_o.valid && !wq_fe_install_ready_i) |=> fe_wq_install_o.valid
        && $stable(
      fe_wq_install_o
  ));

  // ENABLE
  a_idle_when_disabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    !enable |=> !s_axi_arready && !s_axi_awready && !s_axi_wready
        && rd_part_ready_o == '0 && wr_part_ready_o == '0);

  a_no_read_when_disabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    !accept |-> !s_axi_arready && rd_part_ready_o == '0 && wr_part_ready_o == '0);

  // READY-BIT PROMISE
  a_rd_promise :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (s_axi_arvalid && rd_part_ready_o[s_axi_aruser]) |-> s_axi_arready);

  a_wr_promise :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (s_axi_awvalid && s_axi_wvalid && wr_part_ready_o[s_axi_awuser]) |-> s_axi_awready);

  // FATAL PHY ERROR
  logic r_stalled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_stalled_q <= 1'b0;
    end else begin
      r_stalled_q <= s_axi_rvalid && !s_axi_rready;
    end
  end

  a_fatal_slverr :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (s_axi_rvalid && phy_fatal_i && !r_stalled_q) |-> s_axi_rresp == AXI_RESP_SLVERR);

  // B ORDER
  // A shadow FIFO of accepted write IDs, so B must come back in acceptance order. A
  // write accepted after the fatal PHY error must complete with SLVERR.
  localparam int unsigned SHADOW_DEPTH = 2 * BFIFO_DEPTH;
  localparam int unsigned SHADOW_W = $clog2(SHADOW_DEPTH);

  logic [SHADOW_DEPTH-1:0][AXI_ID_W-1:0] shadow_id_q;
  logic [SHADOW_DEPTH-1:0]               shadow_fatal_q;
  logic [    SHADOW_W-1:0]               shadow_head_q;
  logic [    SHADOW_W-1:0]               shadow_tail_q;
  logic [      SHADOW_W:0]               shadow_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_head_q  <= '0;
      shadow_tail_q  <= '0;
      shadow_count_q <= '0;
    end else begin
      if (s_axi_awvalid && s_axi_awready) begin
        shadow_id_q[shadow_tail_q] <= s_axi_awid;
        shadow_fatal_q[shadow_tail_q] <= phy_fatal_i;
        shadow_tail_q <= shadow_tail_q + SHADOW_W'(1);
      end
      if (s_axi_bvalid && s_axi_bready) begin
        shadow_head_q <= shadow_head_q + SHADOW_W'(1);
      end
      shadow_count_q <= shadow_count_q + (SHADOW_W + 1)'(s_axi_awvalid && s_axi_awready)
          - (SHADOW_W + 1)'(s_axi_bvalid && s_axi_bready);
    end
  end

  a_b_has_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) s_axi_bvalid |-> shadow_count_q != '0);

  a_b_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (s_axi_bvalid && s_axi_bready) |-> s_axi_bid == shadow_id_q[shadow_head_q]);

  a_b_after_fatal :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (s_axi_bvalid && s_axi_bready && shadow_fatal_q[shadow_head_q]) |-> s_axi_bresp == AXI_RESP_SLVERR);

  // One accepted write may wait at the head of the channel beside a full B FIFO.
  a_b_fifo_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    shadow_count_q <= (SHADOW_W + 1)'(BFIFO_DEPTH + 1));

endmodule
/* verilator lint_on UNUSEDSIGNAL */
