// Testbench top for the register file with flat ports for cocotb.
module qdc_regs_tb
  import qdc_pkg::*;
(
    input logic clk,
    input logic rst_ni,
    input logic pclk,
    input logic prst_ni,

    input  logic                    s_apb_psel,
    input  logic                    s_apb_penable,
    input  logic                    s_apb_pwrite,
    input  logic [  APB_ADDR_W-1:0] s_apb_paddr,
    input  logic [  APB_DATA_W-1:0] s_apb_pwdata,
    input  logic [APB_DATA_W/8-1:0] s_apb_pstrb,
    input  logic [             2:0] s_apb_pprot,
    output logic [  APB_DATA_W-1:0] s_apb_prdata,
    output logic                    s_apb_pready,
    output logic                    s_apb_pslverr,

    input logic init_done,
    input logic phy_fatal,
    input logic ue_event,
    input logic ce_event,
    input logic poisoned_fill,
    input logic window_end,

    output logic [              $bits(qdc_cfg_t)-1:0] cfg,
    output logic [NUM_PART*$bits(qdc_part_cfg_t)-1:0] part_cfg,
    output logic                                      irq
);

  logic          rst_core_n;
  qdc_cfg_t      cfg_struct;
  qdc_part_cfg_t part_cfg_array[NUM_PART];

  qdc_reset_sync u_core_reset_sync (
      .clk_i (clk),
      .rst_ni(rst_ni),
      .rst_no(rst_core_n)
  );

  qdc_regs u_regs (
      .clk_i                 (clk),
      .rst_ni                (rst_core_n),
      .pclk_i                (pclk),
      .prst_ni               (prst_ni),
      .psel_i                (s_apb_psel),
      .penable_i             (s_apb_penable),
      .pwrite_i              (s_apb_pwrite),
      .paddr_i               (s_apb_paddr),
      .pwdata_i              (s_apb_pwdata),
      .pstrb_i               (s_apb_pstrb),
      .pprot_i               (s_apb_pprot),
      .prdata_o              (s_apb_prdata),
      .pready_o              (s_apb_pready),
      .pslverr_o             (s_apb_pslverr),
      .init_done_i           (init_done),
      .phy_fatal_i           (phy_fatal),
      .ue_event_i            (ue_event),
      .ce_event_i            (ce_event),
      .poisoned_fill_i       (poisoned_fill),
      .acct_regs_window_end_i(window_end),
      .cfg_o                 (cfg_struct),
      .part_cfg_o            (part_cfg_array),
      .irq_o                 (irq)
  );

  assign cfg = cfg_struct;

  for (genvar part = 0; part < NUM_PART; part++) begin : g_part
    assign part_cfg[part*$bits(qdc_part_cfg_t)+:$bits(qdc_part_cfg_t)] = part_cfg_array[part];
  end

endmodule
