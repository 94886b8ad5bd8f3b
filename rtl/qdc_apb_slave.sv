// APB4 slave on pclk that hands each access to the core domain over a four-phase handshake.
module qdc_apb_slave
  import qdc_pkg::*;
(
    input logic pclk_i,
    input logic prst_ni, // synchronized to pclk_i

    // APB4
    input  logic                    psel_i,
    input  logic                    pwrite_i,
    input  logic [  APB_ADDR_W-1:0] paddr_i,
    input  logic [  APB_DATA_W-1:0] pwdata_i,
    input  logic [APB_DATA_W/8-1:0] pstrb_i,
    output logic [  APB_DATA_W-1:0] prdata_o,
    output logic                    pready_o,
    output logic                    pslverr_o,

    // To the core domain
    output logic                  apb_regs_req_o,
    output logic                  apb_regs_alive_o,
    output logic                  apb_regs_write_o,
    output logic [APB_ADDR_W-1:0] apb_regs_addr_o,
    output logic [APB_DATA_W-1:0] apb_regs_wdata_o,

    // From the core domain, not yet synchronized
    input logic                  regs_apb_core_up_i,
    input logic                  regs_apb_ack_i,
    input logic                  regs_apb_ready_i,
    input logic                  regs_apb_down_i,
    input logic                  regs_apb_need_low_i,
    input logic [APB_DATA_W-1:0] regs_apb_rdata_i,
    input logic                  regs_apb_err_i
);

  localparam int unsigned RESET_WAIT_CYCLES = 16;
  localparam int unsigned RESET_WAIT_W = $clog2(RESET_WAIT_CYCLES + 1);
  localparam int unsigned SYNC_W = 5;

  // SYNCHRONIZERS
  logic core_up_sync;
  logic ack_sync;
  logic ready_sync;
  logic down_sync;
  logic need_low_sync;

  qdc_sync #(
      .WIDTH(SYNC_W)
  ) u_sync (
      .clk_i(pclk_i),
      .rst_ni(prst_ni),
      .d_i({
        regs_apb_core_up_i, regs_apb_ack_i, regs_apb_ready_i, regs_apb_down_i, regs_apb_need_low_i
      }),
      .q_o({core_up_sync, ack_sync, ready_sync, down_sync, need_low_sync})
  );

  // LINK
  // After either reset the link is rebuilt before any request goes out. Alive
  // is dropped until the core reports that it has seen it low (down), and the
  // core arms only after alive has come back, so a request still travelling
  // through the core's synchronizer can never be taken for a new one. A core
  // reset shows up as need_low, which holds until alive has been low again.
  logic alive_q;
  logic linked_q;

  always_ff @(posedge pclk_i or negedge prst_ni) begin
    if (!prst_ni) begin
      alive_q  <= 1'b0;
      linked_q <= 1'b0;
    end else if (need_low_sync) begin
      alive_q  <= 1'b0;
      linked_q <= 1'b0;
    end else if (!alive_q) begin
      if (down_sync) begin
        alive_q <= 1'b1;
      end
    end else if (!linked_q && !down_sync && ready_sync) begin
      linked_q <= 1'b1;
    end
  end

  // TRANSFER
  logic                    req_q;
  logic                    pready_q;
  logic                    pslverr_q;
  logic [  APB_DATA_W-1:0] prdata_q;
  logic [RESET_WAIT_W-1:0] reset_wait_q;
  logic                    start;
  logic                    pending;
  logic                    strobe_error;
  logic                    reset_error;
  logic                    abort;
  logic                    finish;

  assign pending = psel_i && !pready_q && !req_q;
  assign strobe_error = pwrite_i && (pstrb_i != '1);
  assign reset_error = !core_up_sync && (reset_wait_q == RESET_WAIT_W'(RESET_WAIT_CYCLES));
  assign start = pending && !strobe_error && core_up_sync && linked_q && ready_sync && !ack_sync;
  assign abort = req_q && !ack_sync && (!core_up_sync || !ready_sync || down_sync);
  assign finish = req_q && ack_sync;

  // An access that finds the core in reset waits a few cycles before it
  // fails, so an access just after the core reset ends is not refused.
  always_ff @(posedge pclk_i or negedge prst_ni) begin
    if (!prst_ni) begin
      reset_wait_q <= '0;
    end else if (!pending || core_up_sync || strobe_error) begin
      reset_wait_q <= '0;
    end else if (!reset_error) begin
      reset_wait_q <= reset_wait_q + 1'b1;
    end
  end

  always_ff @(posedge pclk_i or negedge prst_ni) begin
    if (!prst_ni) begin
      req_q <= 1'b0;
    end else if (start) begin
      req_q <= 1'b1;
    end else if (finish || abort) begin
      req_q <= 1'b0;
    end
  end

  always_ff @(posedge pclk_i or negedge prst_ni) begin
    if (!prst_ni) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else if (pready_q) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else if (finish) begin
      pready_q  <= 1'b1;
      pslverr_q <= regs_apb_err_i;
      prdata_q  <= regs_apb_rdata_i;
    end else if (abort || (pending && (strobe_error || reset_error))) begin
      pready_q  <= 1'b1;
      pslverr_q <= 1'b1;
    end
  end

  // Request fields are held from start to the end of the handshake and are
  // not reset, so an APB reset cannot change them under a core sample.
  logic                  write_q;
  logic [APB_ADDR_W-1:0] addr_q;
  logic [APB_DATA_W-1:0] wdata_q;

  always_ff @(posedge pclk_i) begin
    if (start) begin
      write_q <= pwrite_i;
      addr_q  <= paddr_i;
      wdata_q <= pwdata_i;
    end
  end

  // OUTPUTS
  assign prdata_o         = prdata_q;
  assign pready_o         = pready_q;
  assign pslverr_o        = pslverr_q;
  assign apb_regs_req_o   = req_q;
  assign apb_regs_alive_o = alive_q;
  assign apb_regs_write_o = write_q;
  assign apb_regs_addr_o  = addr_q;
  assign apb_regs_wdata_o = wdata_q;

endmodule
